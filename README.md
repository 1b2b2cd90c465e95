# Bobr-BBP

Bobr-BBP 1.0 is a multi-band GNSS acquisition and tracking engine in SystemVerilog. It takes 4-bit
complex samples from up to three RF bands at 40.92 Msps, replays them through time-shared
correlator slices at 368.28 MHz, closes the carrier and code loops in hardware, and writes
correlation and measurement records to memory through an AXI4 master. Firmware programs it through
an AXI4-Lite port.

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
| `make synth` | Yosys synthesis of every distinct unit of the large build once, with the hierarchy kept, and OpenSTA timing of the whole top at the slow corner (outside CI). With `SYNTH_REUSE=1`, a unit whose elaborated RTL is unchanged keeps its netlist. |
| `make pnr` | the OpenROAD flow on the whole small build to global placement, and its timing (outside CI) |
| `make gate` | the netlist from `make pnr` (or `NETLIST`) started from unknown values in Icarus through each reset, and one top-level case on it in Verilator (outside CI) |
| `make layout UNIT=meas` | the OpenROAD flow on one unit of the large build to the final layout, timed at both corners (outside CI) |
| `make layout-all` | the same for every unit in `LAYOUT_UNITS`, one at a time, smallest first |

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

The small build is too large to route in the 24 GB of the build machines, so `make layout` takes
the large build through the flow one unit at a time. Each unit is cut from the elaborated large
top by `syn/synth.tcl`, with its large-build parameters and its RAM wrappers mapped to the
platform's macros, and then placed, routed and timed at the slow and fast corners. The
acquisition unit (about 276,000 cells) is laid out as its submodules. The share of the clock
period that each side of a unit port gets is stated in `syn/unit.sdc`. A run does not start when
it would leave less than 4 GB of memory free.

`syn/run_layout.sh` sizes a square core for each unit. The cells take 40% of the area beside the
macros, each macro keeps a 10 um halo, the side holds the longest macro, and the perimeter gives
every pin three routing tracks. `make pnr` places the small build's macros with
`syn/macro_place.tcl`. It names each cell's unit from the instance names of the flat netlist,
gives the unnamed cells the unit of their nearest named neighbour, cuts the core into one region
per unit with neighbouring units side by side, and stacks each unit's macros in its own region
with their pins facing the unit's logic. `syn/pin_place.tcl` then places each pin on the die edge
nearest its unit's region.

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

Each figure below was measured by the make target named beside it, on the files in this
repository. A miss is stated as a miss.

| Figure | Requirement | Measured | Make target (testbench) |
| --- | --- | --- | --- |
| Scheduler overhead, large build at full load (128 channels, three bands, 20 blocks) | at most 11% of slice cycles (506 cycles a round) | 4.17% (1,534 cycles a block), worst round 222 cycles; idle reported apart | `make test-top` (case `capacity`) |
| Loop engine throughput | one update per 255 cycles at most | 145 cycles an update with a full queue, 160 when the PLL uses the CBOC-matched prompt | `make test-units` (`tb_loop`) |
| Carrier phase jitter, coherent pilot PLL, B_PLL 10 Hz, 45 dB-Hz, 20,000 1-ms epochs | within 10% of formula (13) of the RTK tracking paper | 0.961 of formula (13) on the pilot prompt and 0.959 on the CBOC-matched prompt, CBOC with TM6(0.5), C/N0 taken at the prompt the PLL correlates | `make test-long` (`tb_loop_targets`) |
| Cycle slips at 27 dB-Hz, 20,000 epochs | none | none on either prompt | as above |
| DLL bias on CBOC with TM6(0.5), one 3 dB reflection at 12 delays, against the model's floating-point envelope | within 2 cm | worst 1.2 mm; the DLL's noise bandwidth measured 1.001 Hz against its 1 Hz design | `make test-long` (`tb_loop_targets`) |
| E1 pilot search, 81 bins, five 4 ms blocks, two FFT paths | at most 10 ms | 3,623,720 cycles (9.84 ms) in the unit bench, 3,623,457 cycles at the top level | `make test-units` (`tb_acq`), `make test-top-long` (case `acq_search`) |
| The same search with one FFT path (small build) | at most 10 ms | 7,244,582 cycles (19.67 ms), missed | `make test-units` (`tb_acq_one`) |
| Acquisition hits at 40 dB-Hz, seeds 1001 to 1050 | 48 of 50 | 47 of 50, missed; an ideal floating-point search on the same inputs also finds 47 | `make test-long` (`long_acq`) |
| Refined acquisition code phase and Doppler, same seeds | none stated | 0.131 sample RMS (0.347 largest), 33.2 Hz RMS (106.5 Hz largest) | `make test-long` (`long_acq`) |
| Records against the C model | bit for bit | every record matched in every case of the CI suite, on the large build (`capacity`, `sig_mixed`), the small build (among them `cmd_random`, `cmd_coast`, `retune_mid`, the `sig_*` cases but `sig_mixed`, the `corner_*` cases and the `reset_*` cases) and the one-band build (among them `track_one`, `sec_index`, `restart`). Of the long suite, `cmd_random_large`, `sig_l2`, `cboc_prompt` and `sym_sync` matched on the RTL before this round's overlay and timing changes, and `corner_overrun`, `corner_drift` and `acq_handoff` on an earlier RTL | `make test-top`, `make test-top-long` |
| Acquisition surface, 21 bins (344,064 cells) | within the Surface accuracy bound of the specification | every cell equal to the bit-exact model, worst cell at 0.61 of the bound, 2.98% RMS from the floating-point surface | `make test-top-long` (case `acq_surface`) |
| Drained-block bound of the loop engine | stated bound of 66 entries (large build) | longest 15 entries (3,839 cycles); lock hand-over 11 cycles against 24 | `make test-units` (`tb_lock_done`, `tb_lock`) |
| Coverage of the RTL by the unit testbenches and the one-band CI cases, and the test plan's cover points over every CI case on every build | 90% of lines and of branches, every cover point hit | 99.5% of lines, 97.8% of branches, with the exclusions and their reasons in `dv/coverage/exclusions.txt`; 67 of 96 cover points hit, the other 29 listed with their reasons in `dv/coverage/known_misses.txt`; missed | `make coverage` |
| Formal proofs at small sizes | proved or bounded with stated depth | full proofs of the code arbiter, the dump queue, the record FIFO admission, the lock engine's drained-block hand-over and the band FIFO's order, no loss and reset behaviour (two entries); record FIFO order bounded to depth 10, drained-block order and bound to depth 30 | `make formal` |
| Scheduler size, large build | none stated | 53,214 cells and seven `fakeregfile_128x64` macros, from 316,522 cells and 61,287 flops with its entries in flops | `make synth` (unit `sched`) |
| Unit timing at 2,715 ps, ASAP7 slow corner, no wires, large build | no negative slack | met by every unit: scheduler +967 ps, loop +387.5 ps after its queue head register, lock +1,282 ps before its query stage (+1,035.5 ps after it on the small build), slice +1,114 ps after its input registers, ring +1,555 ps, front end +868 ps, code store +241 ps, measurement +1,012 ps after its snapshot grant register, host +445.1 ps after its output registers, acquisition synthesized whole +370 ps (275,887 cells) before its latest register stages | `syn/run_unit_timing.sh` (`make synth`) |
| Whole small build after global placement, estimated wires, ASAP7 slow corner, after the flow's buffering | no negative setup slack | 590,855 cells, 83,828 flops, 152 macros; core clock -2,411.5 ps with 6,132 failing register endpoints, sample clock +13,964 ps, input to register +135 ps, register to output -1,960 ps, input to output -1,259 ps; missed | `make pnr` |
| Measurement unit of the large build after clock tree synthesis, estimated wires, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | 16,352 cells synthesized (21,299 placed), four macros, 4,007 um^2; setup -773 ps, all of it on the port-to-port path from `latch.valid` to `latch.ready`; hold +12.4 ps; routing not finished; missed | `make layout UNIT=meas` |
| Large build synthesized unit by unit with the hierarchy kept and timed as one top, ASAP7 slow corner, no wires and no buffering, resets left out | no negative setup slack | 1,514,460 cells, 187,907 flops, 168 macros: acquisition 242,581 cells, 32,223 flops, 74 macros (its netlist of the RTL before the latest replica change); each of the 16 slices 63,820, 7,536, 1; loop 71,947, 10,785, 20; scheduler 53,457, 9,233, 7; front end 44,200, 4,410, 0; lock 40,790, 5,410, 25; measurement 20,467, 2,181, 4; host 13,965, 2,119, 2; code store 3,363, 391, 17; ring 2,560, 575, 3. The whole-top timing was stopped twice for lack of free memory on the shared machine. The same netlists timed by `syn/sta_top.tcl` on the bound top without slices 1 to 14: core clock -3,738.2 ps with 771 failing endpoints, the worst inside the acquisition replica (depth 15); sample clock +14,646.4 ps; ports +1,184.0 ps at worst (`s_axil` inputs); every unit boundary met, the least +211.1 ps (acquisition to host), measurement to lock +2,102.9 ps, host to scheduler +1,898.0 ps; missed | `make synth` |
| Small build netlist from `make pnr`, started from unknown values in Icarus with the kit's cell models, each reset held for one edge of its own clock, together and one at a time | ready and valid low from the first edge in reset, every output known by the edge at which the reset ends, the ready outputs and `m_axi_bready` high from the next edge | 586,109 cells with 84,302 flops: every output known and every stated value met, 1,541 checks with both resets together and 6,154 with each alone, 0 failed (85 s and 134 s, 2.1 GB each) | `make gate` |
| Case `gate_l1ca` (six L1 C/A channels for 4 ms) on the small build's netlist in Verilator, each cell written as its ASAP7 Liberty function | every record equal to the model's, the netlist's outputs equal to those of the RTL copy | not run; the cells as written equal the kit's models on all 2,856 values of the cell check, and the same case on the RTL passes 7,437 checks; Verilator took 499 s and 4.3 GB for this round's netlist, and its 607 C++ files (895 MB) compile at about 8 a minute at two jobs, so the case was not reached in this round; missed | `make gate` |

The carrier-phase figure compares the jitter with formula (13) evaluated at the C/N0 of the
signal the coherent PLL correlates. Read as the total CBOC signal C/N0 instead, the pilot-prompt
run gives 1.47 times the formula.

## Unit layouts

Each row is one run of `make layout UNIT=<unit>`, whose last line is the row that
`syn/layout_summary.sh` prints from the sign-off report. A unit passes when every net is routed,
the router reports no DRC violation, and no setup slack at the slow corner nor hold slack at the
fast corner is negative, at 2,715 ps for the core clock and 24,438 ps for the sample clock. Units
past about 60,000 cells (the loop engine, the acquisition engine and, at the limit, a slice) are
laid out as their submodules, because routing took about 18 GB for 60,000 cells.

| Unit | Cells | Macros | Area (um^2) | Worst setup slack, slow (ps) | Worst hold slack, fast (ps) | DRC violations | Routed | Wall time |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ring` | 2,901 | 3 | 10,795 | +466.7 | -15.1 | 0 | yes | 111 min |
| `code` | not run | | | | | | | |
| `host` | not run | | | | | | | |
| `meas` | not run | | | | | | | |
| `lock` | not run | | | | | | | |
| `fe` | not run | | | | | | | |
| `sched` | not run | | | | | | | |
| `slice` | not run | | | | | | | |
| `loop`, `acq` submodules | not run | | | | | | | |

Every row is a miss. The ring bank (core 189 um by 189 um) is routed with every net and no DRC
violation, and it meets setup at both corners, but it misses hold at the fast corner. Its worst
paths run from the write data registers to the RAM macros' `wd_in` pins (-15.1 ps, no cell between
them) and from `writer_block` to the `replay` outputs (-6.0 ps against the 2% hold budget of
`syn/unit.sdc`). The flow repairs hold at both corners with a 10 ps margin after global routing,
and the detailed routes took more than that margin. Detailed routing took 84 minutes and peaked at
9.7 GB on a loaded machine. No other unit was started, because at that rate the next unit (the
code store, 3,363 cells and 17 macros) could not have finished in the time left.

## Known issues

Every failing test, missed target, unbuilt feature and known weakness is listed here, a line each.
The failing tests are also named in `dv/known_failures.txt`, so CI reports them without failing.

- `long_acq` misses its target with 47 of 50 hits at 40 dB-Hz. The ideal floating-point search
  also finds 47, and every miss is a Doppler within 13 Hz of a bin edge.
- The one-path acquisition search of the small build takes 19.67 ms, against the 10 ms target,
  because one path needs twice the transform time.
- The long suite has not been run to its end. It ran on the RTL before this round's data overlay
  index and timing stages, and these cases had not finished:
  - `bit_sync` reached 430 of its 445 ms, in the loss test after its bit-sync offset checks, with
    every record equal to the model so far, and was then stopped with the machine's other runs.
  - `acq_handoff` was stopped during its search, at 5 of its 160 ms. The large build ran at about
    4 us of simulated time per second on the shared machine, so the case would need more than its
    4-hour limit. Its check of the mean C/N0 after the profile switch has not been run at the top
    level.
  - `acq_search`, `acq_surface`, `corner_overrun` and `corner_drift` were not started, and
    `long_acq` was not run.
  - On this round's RTL, with the data codes stored at their own lengths, `sym_sync` ran with
    every record equal to the model to 140 ms of signal and was then stopped.
- The large build ran at 4.9 us/s (`cmd_random_large`) to 22 us/s (`cboc_prompt`) while sharing
  the machine. At the lower speed `acq_search` and `acq_surface` (40 ms each) need more than
  their 1-hour limit.
- The top-level testbench derives its loop profiles from loop bandwidths and the integration time
  (`firmware::loop_design`). From a 15 Hz start error, phase lock takes 150 to 170 ms
  (`bit_sync`, seed 7753), and from the search result in `acq_handoff` 78 ms.
- In `corner_doppler_zero` the two channels whose Doppler ramps through zero run on a 40 Hz loop
  built for the case, because the designed 15 Hz loop would need well over 100 ms to follow the
  ramp. Their steady-state phase error (0.137 cycle) is above the lock threshold, so their slip
  check is the carrier NCO's phase course rather than the slip flag.
- `retune_mid` compares its slip counts with the model rather than expecting none, because the
  loops are still pulling in during its 10 ms run.
- A fast sample clock coasts single blocks only at the top level, because the ring is written at
  most once every 8 cycles. Several coasted blocks in a row are covered by `tb_sched` and
  `tb_slice` only.
- The testbench feeds the model from monitors of two internal interfaces, because the model
  cannot predict timing at the cycle level: the scheduler's round interface (coasted rounds,
  delivered stops, the latest restore) and the loop engine's hand-over to the lock engine (the
  updates made). The model takes a full update only once the design has reported it or its record
  is checked, and reports as errors a command served by an update made before its write and a
  stop outside its window.
- The model does not check that a stop, retune or profile switch is served by exactly the first
  full, on-time update whose processing starts after the write, because the testbench cannot see
  when the loop engine starts an update. It checks the window of the command timing table and
  that the serving update was not passed to the lock engine before the write response, so an
  update that started before the write and reached the lock engine after the response would be
  accepted as the serving one.
- The model is not told of late updates at the top level, because none can happen there within
  the sample rate and round overhead limits (see the loop engine's shadow entries). The monitor
  fails a case that sees one, and late updates are tested in `tb_loop` only.
- `acq_surface` compares its cells with the bit-exact model for a BOC(1,1) replica only, the one
  it uses.
- The refined acquisition Doppler has 33.2 Hz RMS error at 40 dB-Hz (106.5 Hz largest), because
  each neighbour bin value is one noisy cell.
- `tb_meas` answers the measurement unit's lock queries at the fixed four-cycle latency that its
  checker requires, so the unit is no longer tested with other latencies.
- The whole small build misses 2,715 ps after global placement (-2,411.5 ps worst, 6,132 failing
  register endpoints) in its second attempt. The worst paths were the loop's dump queue RAM output
  to the correlation record sums, the lock engine and measurement inputs (-2,411 ps to -650 ps,
  one to three gates, mostly wire from macros placed on edge shelves), the code store read data
  fanning out to the slices and acquisition (-2,065 ps), the DMA write data (-1,960 ps), the
  host's AXI4-Lite ready outputs (-1,259 ps, port to port), `m_axi_bready` (-1,092 ps), the lock
  engine's register read multiplexer (-887 ps) and query answer (-839 ps), acquisition paths
  (-957 ps to -157 ps) and two slice replica paths (-69 ps and -29 ps). Every one of these paths
  except the slice replica paths now starts at a register next to its source (the dump queue's
  head entry, the code store's returned word, the lock engine's register read and query answer,
  the slice context RAM output, the acquisition spectra, accumulator and FFT delay lines, and the
  host's ready, write data and `BREADY` outputs). Each slice now registers its round fields, the
  replay stream and the returned code word where they arrive, and its code NCO takes its
  remainder carry from a register. The acquisition engine also registers the returned code word
  where it arrives, and the measurement latch's armed flag comes from a flop. A rerun of
  `make pnr` on the RTL before these slice, acquisition and measurement registers reached the end
  of global placement (4,778 s), but its timing report did not finish, so no new slack is measured.
  The rerun on this round's RTL synthesized the small build (586,109 cells, 155 macros, with the
  region macro placement) and stopped after the power grid, because the flow's make, run inside
  the project's job pool, asked for `2_1_floorplan.sdc` before the step that writes it.
  `syn/run_pnr.sh` now runs the flow outside the pool, but the run was not repeated.
- `make pnr` stops at global placement. Detailed placement, clock tree synthesis, routing and the
  fast corner have not been run. The timed netlist predates the mapping of a 4,992-bit FFT delay
  line to one macro, so those bits were flops in that run.
- The slack figures of `make pnr` above come from macros on shelves along two core edges. The
  region placement that replaced the shelves has been run on that run's floorplan through the
  power grid and 280 iterations of global placement, where the wire length was 6.33 m against
  10.20 m for the shelves at the same overflow (0.645). That run was stopped to free memory, so
  the small build has not been timed with its macros beside their logic.
- The region placement took 148 s on its own and 392 s inside the flow on a loaded machine. The
  chain of units is greedy, so a unit that talks to many others (the slices, the scheduler) can
  sit two regions away from some of them, and unit logic is drawn to its region by its nets only,
  with no placement fence.
- Only the ring bank of the large build has been routed (see Unit layouts), and it misses hold at
  the fast corner by 15.1 ps. Its routing ran far slower and took far more memory than the
  figures that the unit order and the memory check were planned on. The measurement unit's
  earlier run stalled in global routing along the snapshot bus (`latch.snap`, 16 slices into one
  pick multiplexer) in a core of 97 um by 97 um with 4,778 pins. Its core is now sized for three
  tracks a pin (about 172 um a side), but it has not been run again.
- The layout run above predates the registered snapshot grant. In that run the round-robin pick
  went from every `latch.valid` bit straight to `latch.ready` (`bbp_meas_set`), 15 to 18 cells
  deep, and failed by 773 ps after clock tree synthesis. `latch.ready` now comes from a register
  and the picked snapshot is registered before the RAM write, but the unit has not been placed
  again, so its new slack after clock tree synthesis is not measured.
- `make synth` times the 16 slices of the large build from the netlist of slice 0, because the
  slices differ only in the constant of their index.
- The drained-block order and bound proof (`loop_done`) is bounded to depth 30. An unbounded
  attempt with 43 helper invariants closed neither with k-induction nor with PDR in 10 minutes,
  because both bounds are waiting times that need an exact measure of the work left.
- `.ci/run` took 38.9 minutes on eight cores (2,331 s, 234.1 minutes of user CPU time) from a
  clean clone with an empty `HOME`, against the aim of half an hour. Three long-suite simulations
  at nice 15 shared the machine for its first 20 minutes. On that commit `tb_loop_model` failed 10
  of 6,354 lock query checks, because the model searched 64 kept results where the design keeps
  two; the model now searches two for a direct query, `tb_loop_model` then passed 6,354 checks,
  and the coverage step rerun on that run's data passed (lines 99.2%, branches 97.1%, 87 of 96
  cover points hit and 9 listed). The whole run was not repeated after that fix.
- On two cores (`taskset -c 0,1`, before the data overlay and command changes) `.ci/run` had run
  81 minutes and was still in the one-band cases (lint, elab, 16 of 16 proofs, the large and small
  cases done; unit testbenches, mutants and coverage not started) when it was stopped, so it
  misses the one-hour aim. Most of its CPU time is in the top-level cases: the builds now take
  537, 358 and 323 CPU-seconds (large, small, one-band), against 1,093, 892 and 1,265 before.
- 9 of the 96 cover points are not hit by any CI case. They are listed with their reasons in
  `dv/coverage/known_misses.txt`: events of the long suite (surfaces, bit and symbol sync), a
  block whose eight rounds all coast, late code and late updates, which cannot happen at the top
  level, and a code rollover with a secondary-code boundary and a dump on the first sample of a
  block. The command landings are reached only because `cmd_random` and `cmd_coast` aim their
  command writes, and a change of restore or round timing can make an aim miss, which the
  coverage report then shows.
- The model answers a measurement set only after every pending command choice is known, so it
  searches up to 64 kept lock results of a channel where the design keeps two. A set that the
  design answered after its two results had moved past the latch would show as a record mismatch;
  none has been seen. A direct query of the model searches two, as the design does.
- `cmd_coast` writes no command to a channel of the round that coasts, because the round monitor
  reports a coast in the round's run cycle, after the write, and the model must know a channel's
  coasts before it is told of its command. While rounds coast, the case also holds back the update
  reports, so the model cannot tell there whether a command was served by an update made before
  its write.
- The secondary-index command sets the data overlay index from the pilot index. A data secondary
  code whose length does not divide the pilot's has no fixed phase against the pilot index, so the
  command can leave it misaligned.
- The whole large top was not timed this round. Both attempts of `make synth`'s timing step were
  stopped when the shared machine had under 350 MB of memory free, and the timing in the table
  comes from the same unit netlists with slices 1 to 14 taken out of the bound top. That top
  misses the core clock by 3,738.2 ps with 771 failing endpoints, and it understates the load of
  every net that the slices share (for example `latch.time_index`, `round.cfg` and the code
  store's read data), so the margin of those broadcasts after layout is not known.
- The acquisition engine was timed from its netlist of the RTL before the latest replica change
  (`SYNTH_KEEP=bbp_acq`), because its synthesis takes over an hour. Its replica path from
  `chip` to `negative` fails by 3,738.2 ps (depth 15) and its spectra snapshot row by 796.0 ps.
- The measurement unit's snapshot grant index failed by 1,838.8 ps (248 endpoints), because one
  register selected the 16-way snapshot multiplexer. The grant is now kept in one register copy
  per 64 snapshot bits, as in the loop's dump queue, but that RTL has not been synthesized or
  timed.
- The path from the acquisition surface's `beat` register through the record FIFO's admission to
  the measurement unit's `index_q` fails by 32.5 ps (depth 24). Its register drives 741 loads, and
  the synthesized netlist gives a 6.7 ns slew to each gate that the measurement unit's reset
  feeds, because the unbuffered reset nets keep their slew in the timing although their paths
  are false. Neither case analysis on the reset nor disabled timing on its driver removed that
  slew.
- The top-level case on the netlist in `make gate` has not been run. Verilator 5.052 takes time
  that grows with the square of the instance count in one module, whether the cells are inlined
  or not, so `make gate` writes each cell as its Liberty function instead. Verilator then takes
  499 s and 4.3 GB for the 586,109-cell netlist, but its C++ (895 MB in 607 files) compiles at
  about 8 files a minute at two jobs, so the case needs well over an hour before it starts.
- Writes to read-only registers are ignored without an error by the front end and the
  scheduler, but answered with SLVERR by the measurement, host, loop, lock and acquisition units.
  Each unit's section states its own rule.
- The register header names the channel boundary registers `BBP_CHAN_TIME_LO` and `_HI`, while
  the specification calls them `BOUNDARY_LO` and `BOUNDARY_HI`.
