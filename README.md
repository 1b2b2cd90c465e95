# Bobr-BBP

Bobr-BBP is a multi-band GNSS acquisition and tracking engine in SystemVerilog. It takes 4-bit
complex samples from up to three RF bands at 40.92 Msps, replays them through time-shared
correlator slices at 368.28 MHz, closes the carrier and code loops in hardware, and writes
correlation and measurement records to memory through an AXI4 master. Firmware programs it through
an AXI4-Lite port. This is the release candidate of version 1.0.

The ports, registers and records are specified in the Bobr-BBP interface specification. The design
review lists the faults found in the architecture and the design with their fixes and the tests
that cover them, and the Bobr-BBP test plan maps every requirement to its tests and cover points.
All three are in `doc/`.

```
 rf_i/rf_q[band]                                      AXI4-Lite            AXI4 write
      |                                                   |                     ^
 band FIFOs --> bbp_fe --> bbp_ring ==replay==> slices   bbp_host --regbus--> every unit
 (clk_sample)  (DC, notch,  (3 blocks   (bbp_rep +        |  record FIFO, DMA, irq
                blank, 3 b)  per band)   bbp_corr) x S    |
                   |                        | dumps       | records
                   v                        v             |
                bbp_acq                 bbp_loop <-> bbp_lock
                (FFT search)                | shadow      |
                   |                        v             v
                bbp_code <--fetch-- slices  bbp_sched   bbp_meas --> pps_out
                (48 code slots)             (rounds)    (time base, latch)
```

## Features

- Three builds. The large build has three bands (L1/E1, L5/E5a, L2), 16 slices and 128 channels,
  and the small build two bands, 4 slices and 32 channels. The one-band build has one slice and
  serves the first tests.
- Asynchronous band FIFOs, popped together on all bands at most once every 8 core cycles, so a
  sample clock up to 12.5% fast loses no sample. Each band has DC removal, pulse blanking, AGC
  power and histogram statistics, two adaptive complex notch filters and requantization to 3 bits.
- Sample rings of three 4,092-sample blocks per band with a break mark in every word. Each block
  is replayed in eight rounds, with lossless context save and restore, an overrun decision
  registered per round and closed-form coasting. The scheduler keeps its shadow and configuration
  entries in RAM.
- A 48-bit carrier NCO with a 32-bit cycle count per channel, and a code NCO with exact
  code-carrier aiding (q + r/D). The replicas are BPSK, BOC(1,1), BOC(6,1), time-multiplexed
  (TMBOC, TM6(α)), CBOC and half-chip-gated. Overlays have an index that firmware can set at a
  named epoch. Each channel has eight complex correlators (very early, early, prompt, late, very
  late, data prompt, BOC(6,1) prompt, noise).
- A time-shared loop engine with a CORDIC, arctan, atan2 and coherent pilot discriminators, a
  CBOC-matched prompt selectable per loop profile, FLL-assisted second- and third-order carrier
  filters and a carrier-aided DLL. Its commands, the secondary-index command among them, are
  tagged by generation and report the update that serves them. Dumps wait in a 32-entry queue with
  a registered grant.
- A lock engine with C/N0, phase and code lock, slip flags, bit synchronization for 20 ms data
  bits and symbol synchronization against overlays of up to 32 bits.
- A 16,384-point radix-2^2 FFT acquisition engine with block floating point and one or two paths.
  It searches 81 Doppler bins with noncoherent accumulation over five 4 ms blocks and returns a
  refined code phase and Doppler. A diagnostic mode writes every bin's surface through the DMA.
- A 64-bit sample time base, a common measurement latch for every channel, PPS and time mark.
- Whole-record DMA into a circular buffer. Tracking is never stalled, its dropped records are
  counted by type, and acquisition surfaces have a bounded share.

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the large, small and one-band builds, and a compile check of `include/bbp_regs.h` |
| `make elab` | Yosys elaboration of every build, failing on latches, combinational loops and driver faults |
| `make test` | the model's self-test, every unit testbench and the top-level cases of the CI suite on the one-band, small and large builds |
| `make test-long` | the long top-level cases (`suite long`) of the three builds side by side, and beside them the long unit testbenches (50 acquisition seeds, the 20,000-epoch loop targets) |
| `make cn0-track` | the C/N0 readings of the hand-off channel on the model alone, at the hand-off seed and ten others |
| `make mutants` | the mutant table, each mutant run against its unit's own testbench after that testbench's own run |
| `make formal` | SymbiYosys proofs of the code arbiter, the band FIFO, the record FIFO, the dump queue and the drained-block hand-over |
| `make coverage` | line and branch coverage of the unit testbenches and of the top level in the one-band CI cases, against 90% each, and every cover point of the test plan over every CI case on every build |
| `make synth` | Yosys synthesis of every distinct unit of the large build once, with the hierarchy kept, and OpenROAD timing of the whole top at the slow corner after the same pre-placement buffering as a unit gets (outside CI). The acquisition engine and its FFT are synthesized part by part, each child a unit of its own and the parent's own logic a unit around black boxes. The run fails on a unit that does not synthesize, an incomplete or unparsed timing report, or negative setup slack on any clock, crossing, port group or unit boundary. It takes about 2.5 hours and 7.6 GB at most. With `SYNTH_REUSE=1`, a unit whose elaborated RTL is unchanged keeps its netlist. |
| `make pnr` | the OpenROAD flow on every unit of the small build to the final layout, each timed at both corners, `PNR_JOBS` units at a time (1 by default). It fails when any unit misses (outside CI) |
| `make gate` | the small build synthesized whole by the flow (or `NETLIST`), started from unknown values in Icarus through each reset, and one top-level case on it in Verilator (outside CI) |
| `make layout UNIT=meas` | the same flow on one unit of the small build (or of `LAYOUT_BUILD`) (outside CI) |

CI runs `.ci/run`. Run as root, it installs the Debian packages it uses. It then runs `make lint`,
`make elab` and `make formal test mutants coverage` in one make run. Verilator 5.052, slang,
SymbiYosys and Yosys with `read_slang` must be on the path. The targets outside CI also need
`FLOW_HOME` set to the `flow` folder of OpenROAD-flow-scripts. The register header for software is
`include/bbp_regs.h`.

In one make run, every build, testbench, top-level case and mutant takes a slot from one pool of
`JOBS` slots (`nproc` by default), Verilator's C++ compiles included. `make formal` runs its proofs
one after another in one slot. `make test-long` is the exception. Each build's long cases and the
long unit testbenches run with limits of their own taken from `JOBS`, so more than `JOBS`
simulations can run at once. Each top-level harness is built once per run, with its cover points.
Only the one-band build also measures line coverage, and only of the top level
(`dv/tb/bbp_tb_coverage.vlt`), because the unit testbenches measure the lines of every other RTL
file. `make coverage` merges the data that the run's testbenches and cases wrote. Mutants reuse
their testbench's C++ objects through ccache. You can run one top-level case by hand with
`dv/run_top.sh build/top rtl/bbp_small.f sig_l5`.

`make pnr` takes the small build through the flow one unit at a time, because the whole small
build (about 590,000 cells) is far past what routes in 24 GB. Each unit is laid out once with the
small build's parameters, the four slices by one slice and the two reset synchronizers by one. The
acquisition engine is laid out by its parts (`acq_*`), because whole it is too large as well.
`make layout UNIT=...` runs one unit, and `LAYOUT_BUILD=large` (or a third argument to
`syn/run_layout.sh`) lays out a unit of the large build. `LAYOUT_STOP=grt` stops a run after
global routing, and such a run has no sign-off and fails. `syn/synth.tcl` cuts each unit from the
elaborated top of its build with its RAM wrappers mapped to the platform's macros, and
`syn/unit.sdc` gives each side of a unit port its share of the clock period. The core is sized so
that the macros with their 10 um halos fit in rows across it and leave a strip in which the cells
take 40% of the area. Hold repair may insert up to 12 buffers per output port
(`syn/hold_buffers.tcl`) where that is more than the flow's 20% of the instance count. A unit
passes when every net is routed with no DRC violation and no setup or hold slack is negative at
either corner.

Both SDCs, `syn/constraints.sdc` for the top and `syn/unit.sdc` for a unit, time `clk_sample` at
21,720 ps (8 core periods), the fastest sample clock that the specification supports. They hold
every path between `clk` and `clk_sample` to one core period instead of cutting it, because the
band FIFOs rely on that bound, and they load every output with 3.898 fF and drive every input from
a BUFx2. The timing reports of `make synth`, `make layout` and `syn/run_unit_timing.sh` print the
worst crossing path in each direction and fail when a design with the sample clock shows none.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one folder per unit, with `bbp_large.f`, `bbp_small.f`, `bbp_one.f` and the checker list `bbp_sva.f` |
| `dv/model/` | the C reference model, called over DPI |
| `dv/tb/`, `dv/tests/cases/` | the top-level testbench and its cases |
| `dv/units/` | unit testbenches |
| `dv/formal/` | the SymbiYosys proofs and their harnesses |
| `dv/scripts/` | the runners of the unit testbenches, proofs, mutants and coverage |
| `dv/mutants/` | the mutant table (deliberate test bugs, applied to copies only) |
| `dv/coverage/` | coverage exclusions and the cover points no CI run reaches yet, each with its reason |
| `dv/gate/` | the gate-level runs of the small build's netlist |
| `doc/` | the interface specification, the design review and the test plan |
| `syn/` | synthesis and layout configuration |
| `include/` | the register header |

## Measured results

Release 1.0 is not declared yet. Most of its long runs and its gate-level runs were made on commit
e972dd4 (an earlier release candidate), and the faults of design review cases S10, S12 and S13 were
fixed after that commit, so those runs must be repeated on the fixed design before the release. The
whole-build synthesis ran on ffafdce, before the outputs of the measurement unit, lock engine, host,
code store, loop engine and four acquisition parts that followed their inputs were registered. The
CI targets ran on commit ffa35bc, which differs from this commit only in the README and in the
default core count of `syn/run_pnr.sh`, neither of which CI reads. Each figure names the make target
that measured it and, where it is not ffa35bc, its commit.

| Figure | Requirement | Measured | Make target (testbench or case) |
| --- | --- | --- | --- |
| Scheduler overhead, large build at full load (128 channels, three bands, 20 blocks) | at most 11% of slice cycles (506 cycles a round) | 4.17% (1,534 cycles a block), worst round 222 cycles, idle reported apart | `make test` (`capacity`) |
| Loop engine throughput | one update per 255 cycles at most | 145.0 cycles an update with a full queue | `make test` (`tb_loop`) |
| Carrier phase jitter, coherent pilot PLL, 10 Hz, 45 dB-Hz, 20,000 epochs of 1 ms | within 10% of formula (13) of the RTK tracking paper | 0.961 of the formula on the pilot prompt, 0.959 on the CBOC-matched prompt (C/N0 of the correlated signal; 1.467 at the total C/N0) | `make test-long` (`long_loop_targets`), 276265b |
| Cycle slips at 27 dB-Hz, 20,000 epochs | none | none on either prompt with the signal generated at 27 dB-Hz total C/N0 (23.33 dB-Hz at the pilot prompt, 23.60 at the CBOC-matched prompt). Largest excursion 0.207 cycle on the pilot prompt and 0.189 cycle on the CBOC-matched prompt | as above |
| DLL bias, CBOC with TM6(0.5), one 3 dB reflection at 12 delays, against the model's floating-point envelope | within 2 cm | worst 1.2 mm, DLL noise bandwidth 1.001 Hz against 1 Hz | as above |
| E1 pilot search, 81 bins, five 4 ms blocks, two FFT paths | at most 10 ms | 3,623,720 cycles (9.84 ms) in the unit testbench, 3,623,458 cycles at the top level | `make test` (`tb_acq`), `make test-long` (`acq_search`, e972dd4) |
| The same search with one FFT path (small build) | at most 10 ms | 7,244,586 cycles (19.67 ms), missed | `make test` (`tb_acq_one`) |
| Acquisition hits at 40 dB-Hz, seeds 1001 to 1050 | 48 of 50 | 47 of 50, missed. The ideal floating-point search on the same inputs also finds 47 | `make test-long` (`long_acq`), e972dd4 |
| Refined code phase and Doppler, same seeds | none stated | 0.131 sample RMS (0.347 largest), 33.2 Hz RMS (106.5 Hz largest), from the `long_acq` log by the summary of `dv/units/acq/run_long.sh` | as above |
| Records against the C model | bit for bit | every record equal to the model in every CI case of the three builds, and in every long case on e972dd4 (`sym_sync`, `bit_sync`, `corner_drift`, `corner_overrun`, `sig_l2`, `cmd_random_large`, `cboc_prompt`, `acq_search`, `acq_surface`, `acq_handoff`). `acq_handoff` fails its tracking checks (see the known issues) | `make test`, `make test-long` (e972dd4) |
| Acquisition surface, 21 bins (344,064 cells) | within the Surface accuracy bound of the specification | every cell equal to the bit-exact model, worst cell at 0.61 of the bound, 2.98% RMS from the floating-point surface | `make test-long` (`acq_surface`), e972dd4 |
| Drained-block bound of the loop engine, large build | 66 entries | longest wait 15 entries (3,947 cycles), lock hand-over at most 11 cycles | `make test` (`tb_lock_done`, `tb_lock`) |
| Line and branch coverage of the RTL by the unit testbenches and the one-band CI cases, and the test plan's cover points over every CI case | 90% of lines and of branches, every cover point hit | lines 99.4%, branches 97.6%, with the exclusions and their reasons in `dv/coverage/exclusions.txt`. 89 of 96 cover points hit, the other 7 listed with their reasons in `dv/coverage/known_misses.txt`, missed | `make coverage` |
| Formal proofs at small sizes | proved, or bounded with its depth stated | 16 of 16 passed. Proved: the code arbiter, the band FIFO's order, no loss and reset behaviour, the record FIFO's admission, the dump queue and the lock engine's drained-block hand-over. Bounded: the code store's reset (depth 12), the record FIFO's order (depth 10) and the drained-block order and bound (depth 30). Every cover trace reached | `make formal` |
| Mutants (deliberate test bugs, applied to copies) | every mutant killed or waived with a reason | 30 run, 28 killed, 2 waived as equivalent with their reasons in `dv/mutants/waivers.txt`, 0 survived | `make mutants` |
| Large build synthesized unit by unit, ASAP7 slow corner, before placement | no negative setup slack at 2,715 ps | met after pre-placement buffering (173,138 buffers): 1,538,313 cells, 192,944 flops, 168 macros, worst setup slack +799.8 ps inside the loop engine's filter (`w_next` to `fcw`, 43 levels), 0 failing endpoints. `clk_sample` +2,495.8 ps, crossing from `clk_sample` to `clk` +1,720.6 ps and back +2,495.8 ps, ports +1,107.1 ps at worst (`s_axil` in), unit boundaries +1,134.6 ps at worst (FFT first stage into an FFT path). As synthesized, before buffering, -3,597.1 ps inside the acquisition replica. Cells, flops and macros: slice 64,662, 7,733, 1 (16 copies); loop 72,430, 10,785, 20; FFT path 76,230, 10,343, 12 (two copies); scheduler 53,350, 9,234, 7; front end 44,309, 4,410, 0; lock 40,563, 5,410, 25; replica 28,769, 4,288, 0; accumulator 20,285, 1,898, 8; spectra 19,597, 1,620, 24; measurement 15,138, 2,225, 4; host 13,965, 2,119, 2; acquisition controller 10,961, 1,657, 0; reorder 9,550, 1,058, 16; surface 5,139, 1,048, 0; capture 3,686, 826, 2; code store 3,476, 391, 17; ring bank 2,561, 575, 3; acquisition front 2,555, 385, 0; acquisition registers 2,538, 490, 0; the acquisition engine's own logic 1,582, 2, 0; the FFT's own logic 797, 105, 0. Run time 8,772 s. The run on ffafdce printed these figures and then failed its own report check on the as-synthesized line, whose label its parser did not accept; b1356b0 fixes the parser, and its check passes on the same report | `make synth`, ffafdce |
| Front end and scheduler synthesized alone, ASAP7 slow corner, before placement | no negative setup slack at 2,715 ps, and every path between `clk` and `clk_sample` within 2,715 ps | front end 44,535 cells, 4,410 flops, no macros, worst setup slack +11.3 ps from `regs.addr` into the notch registers (an input driven by a BUFx2 before the flow buffers it), +844.7 ps between registers. Its crossing from `clk_sample` to `clk`: +1,669.2 ps on the FIFO array read, +2,506.7 ps on the write pointer, +2,539.9 ps on the restart sample number, +2,545.2 ps into the reset synchronizers. From `clk` to `clk_sample`: +2,533.0 ps on the read pointer, +2,487.1 ps into the reset synchronizers. Scheduler 53,284 cells, 9,234 flops, 7 macros, +982.0 ps | `bash syn/run_unit_timing.sh fe` (7f39a14) and `sched` (81917a8), the first step of `make layout` |
| Acquisition engine synthesized part by part, ASAP7 slow corner, before placement | no negative setup slack at 2,715 ps | every part positive after the pre-placement buffering of `syn/sta.tcl`. Cells, flops, macros and worst setup slack: FFT path 76,278, 10,343, 12, +401.6 ps (one of two); replica 28,879, 4,288, 0, +969.4 ps (-3,707.6 ps before buffering, on a register with thousands of loads); accumulator 20,384, 1,898, 8, +465.4 ps; spectra 19,454, 1,620, 24, +1,327.2 ps; controller 10,749, 1,657, 0, +961.5 ps; reorder 9,570, 1,058, 16, +1,048.2 ps; surface 5,139, 1,048, 0, +1,024.8 ps; capture 3,685, 826, 2, +1,449.7 ps; registers 2,538, 490, 0, +787.3 ps; front 2,501, 385, 0, +844.2 ps. The whole engine is not bound and timed from these parts | `bash syn/run_unit_timing.sh acq_<part>`, b2db46c |
| Small build laid out unit by unit, ASAP7, both corners | every net routed, no DRC violation, no negative setup or hold slack | 6 units met, the others not routed (see Layout results and the known issues). Missed | `make pnr` (units named there) |
| Small build netlist started from unknown values in Icarus with the kit's cell models, each reset held for one edge of its own clock | ready and valid low from the first edge in reset, every output known when the reset ends, the ready outputs high from the next edge | every output known and every stated value met: 1,541 checks with both resets together and 6,154 with each alone, 0 failed | `make gate`, netlist of e972dd4 |
| Case `gate_l1ca` on the small build's netlist in Verilator | every record equal to the model's | not run: the netlist testbench did not build, because the testbench monitors the dump and shadow links by name and the gate-level top did not provide them. The gate-level top takes them from its RTL copy since cfca5e4, and a rebuild on that commit got through Verilator but had not finished compiling its C++ when these results were written. Missed | `make gate`, netlist of e972dd4 |
| CI time, eight cores, empty `HOME` | about half an hour (the project's aim) | 3,440 s (57.3 min) from a clean clone on a machine shared with layout runs and another CI run, 184.0 min of user CPU time, lint and elab clean, the model self-test 1,310 checks, 16 of 16 proofs, 23 of 23 unit testbenches, 4 of 4 large, 22 of 22 small and 13 of 13 one-band cases, each with 0 failed checks, 30 mutants run (28 killed, 2 waived) | `.ci/run` |

### Layout results

`make pnr` was not run whole. Its units were run by `make pnr` with `PNR_UNITS` naming a few of them
(`PNR_JOBS=3`, `NUM_CORES=2`) or by `syn/run_layout.sh` alone, on a machine shared with CI and other
builds, so the times are long. Each row is of the small build and names its commit, and no unit's
RTL changed after its row's commit (the shared package changed only in the code store's read
latency, which these units do not use). Slack is the worst over the clock and port groups, setup at
the slow corner (WC) and hold at the fast corner (BC). Area is the design area in um². The ring bank
ran before the core sizing and the hold buffer cap of `syn/run_layout.sh` and `syn/hold_buffers.tcl`
were changed and was not run again. The capture buffer was continued by hand from its floorplan on
1ca5ef2 and signed off by `syn/layout_report.tcl`, so its time leaves out the steps before. A first
run of the front end on b94f11a was killed in detailed routing when other builds took the machine's
memory, and is not counted.

| Unit | Commit | Cells | Macros | Area | Setup, WC (ps) | Hold, BC (ps) | DRC | Routed | Time | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| rst_sync | 2ea3947 | 27 | 0 | 3 | +414.7 | +43.7 | 0 | yes | 5 min | met |
| ring | b94f11a | 2,450 | 2 | 7,285 | +452.9 | +2.0 | 0 | yes | 99 min | met |
| acq_regs | 2ea3947 | 4,543 | 0 | 532 | +382.5 | +31.2 | 0 | yes | 34 min | met |
| acq_capture | 1ca5ef2 | 4,852 | 2 | 6,341 | +472.0 | +9.9 | 0 | yes | 36 min | met |
| acq_surface | 2ea3947 | 7,206 | 0 | 984 | +54.0 | +12.2 | 0 | yes | 68 min | met |
| acq_ctrl | 2ea3947 | 13,720 | 0 | 1,794 | +86.6 | +6.6 | 0 | yes | 88 min | met |

The code store's 17 RAMs were placed in two rows along the bottom and top edges of a 389 um core
on 1ca5ef2, where the flow had stopped with MPL-0065 before, and the run was stopped after the
floorplan. The lock engine (51,427 cells, 31 macros) was run to global routing on a 212 um core on
1ca5ef2 and routed there with no overflow, and missed setup by 258.5 ps on `lock.ready`, which has
come from a register since. Neither has a routed figure.

Earlier layouts of the large build's units, on older commits, are kept below for reference. The
code store and lock engine rows of 9ab4cef ran under earlier constraints. The host's,
measurement unit's and acquisition controller's misses are on input-to-output paths that now end
in registers.

| Unit | Commit | Cells | Macros | Area | Setup, WC (ps) | Hold, BC (ps) | DRC | Routed | Time | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| ring | 7f39a14 | 3,171 | 3 | 10,813 | +362.4 | +3.7 | 0 | yes | 8 min | met |
| host | 7f39a14 | 16,151 | 2 | 5,026 | -719.6 | +4.1 | 0 | yes | 15 min | setup missed on a port path |
| meas | 272806c | 25,789 | 4 | 4,611 | -377.5 | +26.8 | 0 | yes | 28 min | setup missed on a port path |
| acq_ctrl | b2db46c | 13,479 | 0 | 1,767 | -107.4 | +6.7 | 0 | yes | 7 min | setup missed on a port path |
| fe | b2db46c | 44,586 | 0 | 6,048 | +371.4 | +12.2 | 0 | yes | 23 min | met |
| sched | b2db46c | 53,284 (synthesized) | 7 | | -114.0 after global routing | | | no | | detailed routing killed at 24 GB |
| code | 9ab4cef | 3,478 (synthesized) | 17 | | | | | no | | stopped in macro placement |
| lock | 9ab4cef | 40,287 (synthesized) | 25 | | | | | no | | routing killed at 24 GB |

## Known issues

Every failing test, missed target, unbuilt feature and known weakness is listed here, a line each.
The failing tests are also named in `dv/known_failures.txt`, so CI reports them without failing.

Release and targets:

- Release 1.0 is not declared. Its runs of `make test-long` (but for `long_loop_targets`, run on
  276265b) and `make gate` were made on commit e972dd4, `make synth` on ffafdce, and `make pnr`
  has not been run whole. The replay fault of design review case S10 and the pause and capture
  faults of cases S12 and S13 are fixed only after e972dd4, so those runs must be repeated on the
  fixed commit.
- `acq_handoff` fails 14 of its 59,350 checks. The search hands off a Doppler 79.9 Hz from the truth
  (which lies 7.6 Hz from a bin edge), and the FLL-assisted pull-in profile on 4 ms integrations
  settles near -123 Hz, close to its -125 Hz false-lock point, so the channel never reaches phase
  lock and its C/N0 reads 34.9 dB-Hz against 41.4 expected. Every record matches the model, so the
  loop profile or the hand-off, not the datapath, must change. It passed on an earlier commit, and
  what changed its outcome has not been found.
- `long_acq` finds 47 of 50 seeds at 40 dB-Hz against the required 48. The ideal floating-point
  search also finds 47, and every miss is a Doppler within 13 Hz of a bin edge.
- The one-path search of the small build takes 19.67 ms against the 10 ms target, because one path
  needs twice the transform time.
- `make pnr` fails: it has not been run whole, and 14 of its 20 units have no routed figure (see
  Layout results). The host, scheduler, slice, loop engine, FFT path, acquisition front, reorder,
  accumulator, spectra and replica were not laid out in the small build for want of time. The
  measurement unit's run on 2ea3947 was refused twice by the free-memory check of
  `syn/run_layout.sh` while other builds ran. The front end was still in detailed routing on
  2ea3947 when this was written. The code store stopped after its floorplan and the lock engine
  after global routing (see Layout results).
- The FFT path (76,366 cells, 12 macros) and the loop engine (62,879 cells, 20 macros) are past the
  60,000 cells that route in 24 GB here, and the slice (54,123) and lock engine (51,427) near it.
  The scheduler's and lock engine's detailed routing was killed at 24 GB on earlier commits with
  their RAMs placed by the flow. They must be split into parts or floorplanned anew before `make
  pnr` can pass.
- The acquisition engine's and its FFT's own logic (the record beats and their multiplexer, and the
  FFT's input and output registers, 1,582 and 797 cells in the large build) belongs to no part, so
  `make pnr` does not lay it out.
- The host's `records.ready`, the code store's fetch grant and the loop engine's shadow offer and
  dump ready now come from registers, so none of the three units has a path from an input to an
  output left under `syn/unit.sdc` (checked by static timing of each unit's synthesized netlist),
  but none of them was laid out after the change. The record FIFO can now take a header before it
  is admitted and hold it, so a held one-beat record (the measurement set header) ends for its
  producer a few cycles earlier than before, as the interface specification states.
- `make gate` now synthesizes the small build whole itself, and was not run. On e972dd4 its
  netlist test did not build, and Verilator's C++ for the 587,600-cell netlist compiles for well
  over an hour.
- `make synth` times the large build only before placement, with the resets left out and the
  high-fanout nets buffered by `repair_design -pre_placement`. Its run on ffafdce met 2,715 ps with
  +799.8 ps, but it failed its own report check on the as-synthesized line. b1356b0 fixes the
  check, and `make synth` was not run to its end again, neither on that commit nor after the
  register changes that followed ffafdce. Its whole-top timing takes about two hours. Unbuffered,
  the acquisition replica misses by 3,597.1 ps on a register with thousands of loads.
- `.ci/run` was not timed on two cores on this commit. On two cores an earlier commit took more
  than 81 minutes (stopped in its one-band cases), against the one-hour aim.
- 7 of the 96 cover points are not hit by any CI case, each listed with its reason in
  `dv/coverage/known_misses.txt`.

Not built:

- Block numbers are 32 bits wide, so boundary times and measurement sets go wrong about 4.97 days
  after a core reset. The specification tells you to reset the core before then.
- The secondary-index command sets the data overlay index from the pilot index, so a data code whose
  length does not divide the pilot's can be left misaligned.
- The register decode of several units (front end, scheduler, code store, host, loop, lock,
  measurement, acquisition) still writes field positions, offsets and strobe masks as numbers rather
  than named constants, and some pure data registers have no reset. Naming them is not done.
- Writes to read-only registers are ignored by the front end, the scheduler and the code store but
  answered with SLVERR by the other units, each as its own section states.
- The scheduler's `BUILD` register holds its fields in the reverse order of the global `BUILD`
  register.

Verification weaknesses:

- The model takes the coasted rounds, delivered stops, restores and the updates passed to the lock
  engine from monitors of two internal interfaces, because it cannot predict cycle timing. It checks
  the window of each command rather than the exact serving update.
- Late updates cannot happen at the top level within the sample rate and round limits, so they are
  tested in `tb_loop` only, and a fast sample clock coasts single blocks only at the top level (runs
  of coasted blocks are tested in `tb_sched` and `tb_slice`, and at the top level only through the
  scheduler pauses of `sched_pause`).
- `cmd_coast` writes no command to a channel of the round that coasts and holds back the update
  reports while rounds coast.
- The model answers a measurement set from up to 64 kept lock results where the design keeps two. A
  set answered after its two results moved on would show as a record mismatch, and none has been
  seen.
- The model places every latch on its fixed grid and never arms one late, so a top-level pause
  (`sched_pause`) must end early enough that no set is completed after the next latch block less
  two. A longer pause, which the design answers with `STATUS.LATE`, is tested in `tb_meas` only.
- `tb_meas` answers lock queries at the fixed four-cycle latency that its checker requires.
- `acq_surface` compares its cells with the bit-exact model for a BOC(1,1) replica only.
- `corner_doppler_zero` runs its two zero-crossing channels on a 40 Hz loop, so their slip check is
  the carrier NCO's phase course, and `retune_mid` compares its slip counts with the model, because
  the loops are still pulling in.
- The C/N0 bounds of `acq_handoff` come from `make cn0-track`, which runs the model from the start
  Doppler and code phase that a top-level run of the design's search gave.
- The loop coefficients of `tb_loop_targets` (21053/13, 16891/7) are written as numbers, and the
  firmware loop design is checked against them rather than derived anew.
- The drained-block order and bound proof is bounded to depth 30. Unbounded attempts closed neither
  with k-induction nor with PDR in 10 minutes.
- The refined acquisition Doppler has 33.2 Hz RMS error at 40 dB-Hz (106.5 Hz largest), because each
  neighbour bin value is one noisy cell.
- The coverage exclusions and the mutant table name source lines by number, so an edit that moves
  lines must move them too.
