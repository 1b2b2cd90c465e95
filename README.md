# Bobr-BBP

Bobr-BBP is a multi-band GNSS acquisition and tracking engine in SystemVerilog. It takes 4-bit
complex samples from up to three RF bands at 40.92 Msps, replays them through time-shared
correlator slices at 368.28 MHz, closes the carrier and code loops in hardware, and writes
correlation and measurement records to memory through an AXI4 master. Firmware programs it through
an AXI4-Lite port. The interface specification is `doc/interface.rst`, and `doc/design_review.rst`
keeps the review of the architecture.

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

- Three bands (L1/E1, L5/E5a, L2), 16 slices and 128 channels in the large build; two bands,
  4 slices and 32 channels in the small build; one band and one slice for the first tests.
- Per band: asynchronous FIFOs popped together on all bands, up to once every 8 core cycles, so a
  sample clock up to 12.5% fast loses no sample; DC removal, pulse blanking, AGC power and
  histogram statistics, two adaptive complex notch filters, requantization to 3 bits.
- Sample rings of three 4,092-sample blocks per band with a break mark in every word, replayed in
  eight rounds per block, with lossless context save and restore, registered per-round overrun
  decisions and closed-form coasting. Scheduler shadow and configuration entries in RAM.
- Per channel: 48-bit carrier NCO with a 32-bit cycle count, code NCO with exact code-carrier
  aiding (q + r/D), BPSK, BOC(1,1), BOC(6,1), time-multiplexed (TMBOC, TM6(α)), CBOC and
  half-chip-gated replicas, overlays with an index that firmware can set at a named epoch, and
  eight complex correlators (very early, early, prompt, late, very late, data prompt, BOC(6,1)
  prompt, noise).
- A time-shared loop engine with a CORDIC, arctan, atan2 and coherent pilot discriminators, a
  CBOC-matched prompt selectable per loop profile, FLL-assisted second- and third-order carrier
  filters, a carrier-aided DLL, generation-tagged commands that report the update serving them,
  the secondary-index command, and a 32-entry dump queue with a registered grant. A lock engine
  with C/N0, phase and code lock, slip flags, bit synchronization for 20 ms data bits and symbol
  synchronization against overlays of up to 32 bits.
- A 16,384-point radix-2^2 FFT acquisition engine with block floating point, one or two paths,
  81 Doppler bins, noncoherent accumulation over five 4 ms blocks, a refined code phase and
  Doppler in the result, and a diagnostic mode that writes every bin's surface through the DMA.
- A 64-bit sample time base, a common measurement latch for every channel, PPS and time mark.
- Whole-record DMA into a circular buffer, with tracking drops counted by type, a bounded share
  for acquisition surfaces, and tracking never stalled.

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the large, small and one-band builds, and a compile check of `include/bbp_regs.h` |
| `make elab` | Yosys elaboration of every build, failing on latches, combinational loops and driver faults |
| `make test` | the model's self-test, every unit testbench and the top-level cases of the CI suite on the one-band, small and large builds |
| `make test-long` | the long unit runs (50 acquisition seeds, the 20,000-epoch loop targets) and the top-level cases marked `suite long` (`make test-top-long`) |
| `make mutants` | the mutant table run against each unit's own testbench |
| `make formal` | SymbiYosys proofs of the code arbiter, the band FIFO, the record FIFO, the dump queue and the drained-block hand-over |
| `make coverage` | line and branch coverage of the unit testbenches and the one-band top-level cases of the CI suite, against 90% each |
| `make synth` | Yosys synthesis and timing of the large build unit by unit, acquisition whole |
| `make pnr` | the OpenROAD flow on the whole small build, to global placement (outside CI) |

CI runs `.ci/run`, which installs the Debian packages it uses and then runs `make lint`,
`make elab`, `make test`, `make formal`, `make mutants` and `make coverage`. It takes about an
hour on eight cores, against an aim of half an hour. Verilator 5.052, slang, SymbiYosys and
Yosys with `read_slang` are expected on the path. The register header for software is
`include/bbp_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one folder per unit, with `bbp_large.f`, `bbp_small.f`, `bbp_one.f` and the checker list `bbp_sva.f` |
| `dv/model/` | the C reference model, called over DPI |
| `dv/tb/`, `dv/tests/cases/` | the top-level testbench and its cases |
| `dv/units/` | unit testbenches |
| `dv/mutants/` | the mutant table (deliberate test bugs, applied to copies only) |
| `doc/` | the specification and the design review |
| `syn/` | synthesis and layout configuration |
| `include/` | the register header |

## Measured results

Each figure below was measured by the make target named beside it, on the files in this
repository. A miss is stated as a miss.

| Figure | Requirement | Measured | Make target (testbench) |
| --- | --- | --- | --- |
| Scheduler overhead, large build at full load (128 channels, three bands, 20 blocks) | at most 11% of slice cycles (506 cycles a round) | 4.07% (1,499 cycles a block), worst round 218 cycles; idle reported apart | `make test-top` (case `capacity`) |
| Loop engine throughput | one update per 255 cycles at most | 145 cycles an update with a full queue, 160 when the PLL uses the CBOC-matched prompt | `make test-units` (`tb_loop`) |
| Carrier phase jitter, coherent pilot PLL, B_PLL 10 Hz, 45 dB-Hz, 20,000 1-ms epochs | within 10% of formula (13) of the RTK tracking paper | 0.961 of formula (13) on the pilot prompt and 0.959 on the CBOC-matched prompt, CBOC with TM6(0.5), C/N0 taken at the prompt the PLL correlates | `make test-long` (`tb_loop_targets`) |
| Cycle slips at 27 dB-Hz, 20,000 epochs | none | none on either prompt | as above |
| DLL bias on CBOC with TM6(0.5), one 3 dB reflection at 12 delays, against the model's floating-point envelope | within 2 cm | worst 1.2 mm | `make test-long` (`tb_loop_targets`) |
| E1 pilot search, 81 bins, five 4 ms blocks, two FFT paths | at most 10 ms | 3,623,713 cycles (9.84 ms) in the unit bench, 3,623,451 cycles at the top level | `make test-units` (`tb_acq`), `make test-top` (case `acq_search`) |
| The same search with one FFT path (small build) | at most 10 ms | 7,244,575 cycles (19.67 ms), missed | `make test-units` (`tb_acq_one`) |
| Acquisition hits at 40 dB-Hz, seeds 1001 to 1050 | 48 of 50 | 47 of 50, missed; an ideal floating-point search on the same inputs also finds 47 | `make test-long` (`long_acq`) |
| Refined acquisition code phase and Doppler, same seeds | none stated | 0.133 sample RMS (0.343 largest), 47.6 Hz RMS (122.3 Hz largest) | `make test-long` (`long_acq`) |
| Records against the C model | bit for bit | every record matched in `track_one`, `capacity`, `cboc_prompt`, `sig_l1ca`, `sig_e1_cboc`, `sig_l1c_tmboc`, `sig_l2`, `sig_mixed`, `sig_l5`, `sec_index`, the `corner_*` cases except `corner_overrun`, and `acq_search` (acquisition records against the generator's truth) | `make test-top`, `make test-top-long` |
| Drained-block bound of the loop engine | stated bound of 66 entries (large build) | longest 15 entries (3,839 cycles); lock hand-over 11 cycles against 24 | `make test-units` (`tb_lock_done`, `tb_lock`) |
| Coverage of the RTL by the unit testbenches and the one-band CI cases | 90% of lines and of branches | 99.5% of lines, 97.7% of branches, with the exclusions and their reasons in `dv/coverage/exclusions.txt` | `make coverage` |
| Formal proofs at small sizes | proved or bounded with stated depth | full proofs of the code arbiter, the dump queue, the record FIFO admission and the lock engine's drained-block hand-over; record FIFO order bounded to depth 10, band FIFO order and no loss to depth 36, drained-block order and bound to depth 30 | `make formal` |
| Scheduler size, large build | none stated | 53,422 cells and 9,288 flops with seven `fakeregfile_128x64` macros, from 316,522 cells and 61,287 flops | `make synth` (unit `sched`) |
| Unit timing at 2,715 ps, ASAP7 slow corner, no wires | no negative slack | met by every unit timed after this round of changes: scheduler +999 ps, loop +450 ps (`dump.valid` to grant +924 ps), lock +1,282 ps, slice +929 ps, ring +1,555 ps, front end +854 ps, acquisition synthesized whole +525 ps; the code store, measurement and host units were last timed before it | `syn/run_unit_timing.sh` (`make synth`) |
| Whole small build, synthesis and floorplan, no wires | no negative slack after placement | 523,436 cells; +308 ps worst core setup slack (port to port), +741 ps register to register; placement not reached | `make pnr` (stopped at floorplan) |

The carrier-phase figure compares the jitter with formula (13) evaluated at the C/N0 of the
signal the coherent PLL correlates. Read as the total CBOC signal C/N0 instead, the pilot-prompt
run gives 1.47 times the formula.

## Known issues

Every failing test, missed target, unbuilt feature and known weakness is listed here, a line each.
The failing tests are also named in `dv/known_failures.txt`, so CI reports them without failing.

- `long_acq` misses its target with 47 of 50 hits at 40 dB-Hz. The ideal floating-point search
  also finds 47, and every miss is a Doppler within 13 Hz of a bin edge.
- The one-path acquisition search of the small build takes 19.67 ms, against the 10 ms target,
  because one path needs twice the transform time.
- `acq_handoff` (long suite) fails: the channel started from the search result holds frequency
  and code lock but reaches no phase lock in 25 updates of 4 ms. The cause is not found. The
  testbench's tracking profile may be too stiff for 4 ms integrations.
- `bit_sync` (long suite) fails: the design matches the model, but one channel declares a bit
  offset one epoch off the generator's bit edges and another never syncs, likely because the
  carrier loop of the test profile is not phase-locked.
- `sym_sync` (long suite) has not been run to its end at the top level.
- `corner_overrun` (long suite) fails: with the sample clock 12.4% fast, one channel's records
  run one behind the model after an unexpected record, and one E1 channel loses its prompt power.
- `cmd_random` fails 20 checks: one field of a channel 0 correlation record differs from the
  model by one, and channel 101's measurement records run one set behind it. This is not
  analysed yet; the model still estimates when a stop served by an update takes effect.
- `retune_mid` fails: one channel counts two slips while retunes are written, against the case's
  expectation of none. Records and carrier phase match the model.
- `sig_mixed` fails: the C/A channel's BOC(6,1)-only prompt reads 2.38 times the noise
  correlator, above the case's bound. Every record matches the model.
- The top-level testbench's tracking profile (`firmware::tracking_profile`) has a proportional
  PLL gain about 73 times, and an integral gain about 180 times, that of the 10 Hz loop in
  `tb_loop_targets`, so top-level channels do not hold phase lock. This is the likely cause of the
  `acq_handoff`, `bit_sync`, `retune_mid` and `sig_mixed` failures. The design and the model agree
  on every record of these cases.
- A fast sample clock coasts single blocks only at the top level, because the ring is written at
  most once every 8 cycles. Several coasted blocks in a row are covered by `tb_sched` and
  `tb_slice` only.
- Coasted rounds reach the model from a monitor of the scheduler's round interface, because the
  model cannot predict a coast that depends on cycle timing.
- In `corner_doppler_zero` the E1 channel is only required to latch at least one negative carrier
  word, because its 4 ms loop swings across zero and the specification gives no bound on it.
- The refined acquisition Doppler leans toward the stronger neighbour bin near a bin centre
  (about 48 Hz RMS at 40 dB-Hz), because each neighbour value is one noisy cell.
- The FFT rounds half up at every stage, which biases cells by about half an LSB. Surface values
  of the top-level `acq_surface` case differ from NumPy by up to 0.043 of the peak, and the case
  prints that figure rather than checking it.
- The whole small build has been synthesized but not placed, so its timing after placement and
  `make pnr` to the end have not been run. The large build was synthesized unit by unit, and only
  the scheduler and acquisition were resynthesized after this round of changes.
- The drained-block order and bound proof (`loop_done`) is bounded to depth 30; an unbounded
  attempt did not finish in 25 minutes.
- `rtl/lock/bbp_lock.sv` (775 lines of logic), `rtl/sched/bbp_sched.sv` (654),
  `rtl/loop/bbp_loop_engine.sv` (643), `rtl/slice/bbp_slice.sv` (629) and `rtl/acq/bbp_acq.sv`
  (622) are over the split guide of about 600 lines of logic.
- CI takes about an hour on eight cores (lint, elaboration and tests 31 minutes, then formal,
  coverage and mutants side by side in 27), against the aim of half an hour.
- `rtl/lib/bbp_ram_1r1w_mask.sv` and its macro wrapper in `syn/lib` repeat most of the plain
  1R1W wrapper instead of adding a write mask to it.
- The data overlay is indexed with the pilot overlay counter, so a shorter data secondary code
  must be stored repeated to the pilot length.
