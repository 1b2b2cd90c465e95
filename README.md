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
- Per band: asynchronous FIFOs popped together on all bands, DC removal, pulse blanking, AGC power
  and histogram statistics, two adaptive complex notch filters, requantization to 3 bits.
- Sample rings of three 4,092-sample blocks per band, replayed in eight rounds per block, with
  lossless context save and restore, per-round overrun decisions and closed-form coasting.
- Per channel: 48-bit carrier NCO with a 32-bit cycle count, code NCO with exact code-carrier
  aiding (q + r/D), BPSK, BOC(1,1), BOC(6,1), time-multiplexed (TMBOC, TM6(α)), CBOC and
  half-chip-gated replicas, overlays, and eight complex correlators (very early, early, prompt,
  late, very late, data prompt, BOC(6,1) prompt, noise).
- A time-shared loop engine with a CORDIC, arctan, atan2 and coherent pilot discriminators,
  FLL-assisted second- and third-order carrier filters, a carrier-aided DLL, generation-tagged
  commands and a 32-entry dump queue. A lock engine with C/N0, phase and code lock and slip flags.
- A 16,384-point radix-2^2 FFT acquisition engine with block floating point, one or two paths,
  81 Doppler bins and noncoherent accumulation over five 4 ms blocks.
- A 64-bit sample time base, a common measurement latch for every channel, PPS and time mark.
- Whole-record DMA into a circular buffer, with drops counted by type and tracking never stalled.

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the large, small and one-band builds, and a compile check of `include/bbp_regs.h` |
| `make elab` | Yosys elaboration of every build, failing on latches, combinational loops and driver faults |
| `make test` | every unit testbench and the top-level cases on the one-band build |
| `make test-long` | the long unit runs (50 acquisition seeds, the 20,000-epoch loop targets) |
| `make mutants` | the mutant table run against each unit's own testbench |
| `make coverage` | line and branch coverage of the unit testbenches and the top-level cases (outside CI) |
| `make formal` | SymbiYosys proofs of the code arbiter, the band FIFO, the record FIFO and the dump queue (outside CI) |
| `make synth` | Yosys synthesis of the full large build |
| `make pnr` | the OpenROAD flow on the small build (outside CI) |

CI runs `.ci/run`, which installs the Debian packages it uses and then runs `make lint`,
`make elab`, `make test` and `make mutants`. Verilator 5.052, slang and Yosys with `read_slang` are
expected on the path. The register header for software is `include/bbp_regs.h`.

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
| Scheduler overhead, large build at full load (128 channels, three bands, 20 blocks) | at most 11% of slice cycles (506 cycles a round) | 3.81% (1,403 cycles a block), worst round 207 cycles; idle 7.30% reported apart | `make test-top` (case `capacity`) |
| Loop engine throughput | one update per 255 cycles at most | 142 to 145 cycles an update with a full queue | `make test-units` (`tb_loop`), `make test-top` (case `capacity`) |
| Carrier phase jitter, coherent pilot PLL, B_PLL 10 Hz, 45 dB-Hz, 20,000 1-ms epochs | within 10% of formula (13) of the RTK tracking paper | 0.961 of formula (13) on CBOC with TM6(0.5), C/N0 taken at the pilot prompt; 1.062 on a data-free BPSK signal | `make test-long` (`tb_loop_targets`); `make test-units` (`tb_loop_track`) |
| Cycle slips at 27 dB-Hz, 20,000 epochs | none | none in either run | as above |
| DLL bias on CBOC with TM6(0.5), one 3 dB reflection at 12 delays, against the model's floating-point envelope | within 2 cm | worst 1.2 mm (1.1 mm in the quick run) | `make test-long` (`tb_loop_targets`); `make test-units` (`tb_loop_track`) |
| E1 pilot search, 81 bins, five 4 ms blocks, two FFT paths | at most 10 ms | 3,623,656 cycles (9.84 ms) | `make test-units` (`tb_acq`) |
| The same search with one FFT path (small build) | at most 10 ms | 7,244,520 cycles (19.67 ms), missed | `make test-units` (`tb_acq_one`) |
| Acquisition hits at 40 dB-Hz | 48 of 50 seeds | 46 of 50, missed | `make test-long` (`long_acq`) |
| Records against the C model, 8 channels tracked for 50 ms | bit for bit | every correlation and measurement record matched | `make test-top` (case `track_one`) |
| Formal proofs at small sizes | proved or bounded with stated depth | full proofs of the code arbiter (grant, wait bound, return latency), the dump queue (order, no loss) and the record FIFO admission; record FIFO order bounded to depth 10; band FIFO order and no loss bounded to depth 36, run task by task | `make formal` |
| Unit timing at 2,715 ps, ASAP7 slow corner, after pre-placement buffering, no wires | no negative slack | every register-to-register path met; two port feedthroughs miss a 30% port budget (see known issues) | `make synth` |

The carrier-phase figure compares the jitter with formula (13) evaluated at the C/N0 of the
signal the coherent PLL correlates, the pilot prompt. Read as the total CBOC signal C/N0 instead,
the same run gives 1.47 times the formula.

## Known issues

Every failing test, missed target, unbuilt feature and known weakness is listed here, a line each.
The failing tests are also named in `dv/known_failures.txt`, so CI reports them without failing.

- The top-level case `restart` fails: for a stop written before the block of the channel's first
  boundary has ended, the reference model keeps the channel running while the design stops it at
  once, as the loop section states, so the model expects measurement records that never come.
- `long_acq` fails its target: 46 of 50 seeds find the right code phase and Doppler bin at
  40 dB-Hz, against 48 required. Three misses are Dopplers within 13 Hz of a bin edge and one is a
  code phase 1.02 samples off.
- The one-path acquisition search of the small build takes 19.67 ms, against the 10 ms target,
  because one path needs twice the transform time.
- `make formal` and `make coverage` run outside CI, because acquisition is not yet exercised by a
  top-level case. The last coverage run gave 99.5% of lines and 97.7% of branches with the
  exclusions in `dv/coverage/exclusions.txt`, which include function arms ending in `return`
  that Verilator 5.052 never counts.
- Not built: the secondary-index command (refused with result 3), bit and symbol
  synchronization, the CBOC-weighted prompt in the loop (the pilot PLL uses the pilot prompt),
  and the acquisition surface records with their wait for the DMA.
- Not covered at the top level: acquisition, tracking on L5 and L2 (BPSK(10), L2C CM) and with
  CBOC or TMBOC replicas, and ring overrun (a fast sample clock only overflows the band FIFOs,
  because the core pops at most once every nine cycles). These are covered by unit testbenches.
- The reference model does not predict acquisition records, and it estimates when a dump reaches
  the loop and when a stop takes effect, so the top-level cases keep command writes away from
  round restores.
- Timing was run unit by unit without wires. Two port feedthroughs miss a 30% port budget by
  about 90 ps: the loop's dump arbitration (`dump.valid` to `dump.ready`) and the scheduler's
  coast decision (`replay.writer_block` to `round.coast`). Full-top timing, the fast corner,
  `make pnr` and the gate-level run were not run.
- The scheduler keeps its shadow and configuration entries in flop banks, about 61,000 flops in
  the large build, because each bank is under the 4,096-bit macro threshold.
- The `loop_profile` and `corr_rec_en` fields of the channel configuration duplicate the loop's
  own copies written with the start command, and nothing reads them.
- The ring replays only the first and the last break of a block, so a break between them flags the
  integration only through the first or last one.
- `done_block` from the lock engine waits for an idle moment of the dump queue and has no proven
  bound under continuous dumping.
- `rtl/loop/bbp_loop_engine.sv` is 910 lines, over the split guide.
- The FFT halves at every stage. The block exponent is chosen only at the transform input and
  when spectra are stored.
- The data overlay is indexed with the pilot overlay counter, so a shorter data secondary code
  must be stored repeated to the pilot length.
