Bobr-BBP test plan
==================

Bobr-BBP is verified against one transaction-level C model, called over DPI from the top-level
testbench and from the unit testbenches. Every expected record, sum and loop state comes from that
model, and acquisition surfaces are also compared with NumPy's FFT. Each feature, target,
invariant and corner case of the requirements is listed below with the tests that exercise it and
the cover points that show the case was reached.

Running the tests
-----------------

You run the tests with the make targets below. Every test prints its progress and ends with a
closing line of the form ``N passed, M failed``.

.. list-table::
   :header-rows: 1

   * - Target
     - What runs
   * - ``make test``
     - the model self-test, every unit testbench in ``dv/units`` and the top-level cases of suite
       ``ci`` on the builds one, small and large
   * - ``make test-long``
     - the long unit testbenches, and beside them the top-level cases of suite ``long`` on the
       three builds side by side
   * - ``make formal``
     - the SymbiYosys proofs in ``dv/formal``
   * - ``make coverage``
     - line, branch and user coverage, reported by ``dv/scripts/coverage_report.py --covers``
       against 90% of lines and of branches
   * - ``make mutants``
     - the mutant table against each unit's own testbench

A top-level case is a file in ``dv/tests/cases`` with its seed, build, suite (``ci`` unless stated)
and duration. To run one case by hand, give ``dv/run_top.sh`` a build folder, the file list of the
case's build and the case, for example
``dv/run_top.sh build/top rtl/bbp_one.f dv/tests/cases/smoke.case``. The script builds the harness
and then runs the case.

In the tables below a top-level case is followed by its build and, for the long suite, by
``long``. A test without a build is a unit testbench.

Cover points
------------

Cover points are of two kinds. Events that can be seen at the top-level ports, on the round and
lock interfaces that the testbench already monitors, or in the records are sampled in the
covergroups of the class ``tb_coverage`` (``dv/tb/bbp_tb_coverage.svh``). Internal events are cover
properties in the bound checkers (``rtl/**/*_sva.sv``). Verilator 5.052 returns 0 from
``get_coverage()`` and ignores ``binsof``, so every cross is plain and every count is read from the
coverage data file.

A top-level harness records user coverage when it is built with ``--coverage-user``. Run a case with
``+verilator+coverage+file+<top build dir>/cov/<case>.dat``, merge the files with
``verilator_coverage --write``, and list the points with

.. code-block:: sh

   python3 dv/scripts/coverage_report.py merged.dat dv/coverage/exclusions.txt \
       --built built.txt --expected expected.txt --gaps gaps.txt --covers

With ``--covers`` the report lists every cover property and covergroup bin with its count and
fails when one has count 0. Without it, only the line and branch figures decide the result.

The names below are those printed by the report. Covergroup bins are named
``group.point.bin``, and cover properties by their label.

Signals and replicas
--------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
     - Cover points
   * - GPS L1 C/A, BPSK(1)
     - ``sig_l1ca`` (small), ``track_one`` and ``smoke`` (one), ``tb_slice``
     - ``cg_signal_start.cp_signal.l1ca``, ``cg_signal_record.cp_signal.l1ca``
   * - Galileo E1 CBOC with TM6(0.5) early and late replicas
     - ``sig_e1_cboc`` (small), ``cboc_prompt`` (large, long), ``tb_loop_targets_quick``
     - ``cg_signal_start.cp_signal.e1_cboc_tm6``, ``cg_signal_record.cp_signal.e1_cboc_tm6``
   * - GPS L1C TMBOC with the 4/33 pilot placement
     - ``sig_l1c_tmboc`` (small), ``tb_slice``
     - ``cg_signal_start.cp_signal.l1c_tmboc``, ``cg_signal_record.cp_signal.l1c_tmboc``
   * - L5 BPSK(10) with the NH20 pilot and NH10 data overlays
     - ``sig_l5`` (small), ``sig_mixed`` (large)
     - ``cg_signal_start.cp_signal.l5_nh10_nh20``, ``cg_signal_record.cp_signal.l5_nh10_nh20``
   * - A data secondary code stored once at its own length, with its own index (NH10 beside
       NH20, and lengths that do not divide the pilot's)
     - ``sig_l5`` (small), ``sym_sync`` (small, long), ``tb_slice``, the model self-test
     - ``cg_signal_start.cp_signal.l5_nh10_nh20``
   * - L2C CM with the CL half-chips gated out
     - ``sig_mixed`` (large), ``sig_l2`` (large, long)
     - ``cg_signal_start.cp_signal.l2cm``, ``cg_signal_record.cp_signal.l2cm``
   * - The other L2 modes (C/A and BPSK(10) on band 2)
     - ``sig_mixed`` (large), ``sig_l2`` (large, long)
     - ``cg_signal_start.cp_signal.l2_other``, ``cg_signal_record.cp_signal.l2_other``
   * - BOC(6,1)-only prompt correlator
     - ``sig_l1c_tmboc`` and ``sig_e1_cboc`` (small), ``tb_slice``
     - ``cg_signal_record.cp_b61_prompt.boc61_above_noise``
   * - Noise correlator
     - every tracking case, ``tb_slice``, ``tb_lock``
     - ``cg_signal_record.cp_noise.noise_below_prompt``

A start is classified from the configuration and replica profile that the round interface
delivers with it. ``cg_signal_record`` is sampled only for correlation records that matched the
model, so each of its signal bins shows that all eight correlators of that signal were compared
bit for bit. The BOC(6,1) bin needs a B61 power above four times the noise correlator's power on
an E1 or L1C channel, and the noise bin needs a noise power below 1/16 of the prompt's.

Loop commands
-------------

Each command kind is crossed with the place where its ``CMD`` write lands, in the loop checker.
The cover properties are named ``c_<command>_<place>``, with the commands ``start``, ``stop``,
``retune``, ``secondary`` and ``profile``.

.. list-table::
   :header-rows: 1

   * - Place
     - Condition at the acknowledged write
   * - ``own_restore``
     - the scheduler is restoring the channel's own round
   * - ``dump_burst``
     - the dump queue holds two or more dumps
   * - ``block_boundary``
     - the scheduler is restoring round 0, the first round of a block
   * - ``coasted_round``
     - the round in progress is coasted
   * - ``stop_in_flight``
     - a stop of the same channel has been accepted by the scheduler and has not yet reached the
       restore that delivers it

The tests are ``cmd_random``, ``cmd_coast`` and ``retune_mid`` (small), ``sec_index``,
``cmd_stopped_channel`` and ``stop_cancels_start`` (one) and ``tb_loop``. The served commands as the
records report them are covered by ``cg_command_record`` (opcodes ``stop``, ``retune``,
``secondary`` and ``profile``, results ``done`` and ``refused``) and the correlation record flags
by ``cg_corr_flags`` (``start``, ``overrun``, ``discontinuity``, ``late_code``, ``late_update`` and
``command``).

A restore is open for about 80 cycles of a block, so a write at a random cycle rarely lands in
one. The testbench therefore aims some command writes. It writes the argument registers first and
then holds the ``CMD`` write until the place is reached, which it sees on the round interface and
the loop engine's dump and shadow ports.

* ``cmd_random`` aims the commands of each kind in turn at the channel's own restore, at the
  restore of round 0 and at no place. When the scheduler accepts a stop entry, the case at once
  writes a profile switch or a secondary-index command to that channel, before the restore that
  delivers the stop. The command is rejected because the channel is stopped.
* ``cmd_coast`` starts one L5 satellite on round 0 of every slice, so that their dumps arrive
  within a few cycles, and runs the sample clock 12.4% fast. It aims a secondary-index command at
  three dumps that arrive within 100 cycles. Once rounds coast, after about 6 ms, it aims one
  command of each kind at a coasted round of its own and then returns the clock to nominal. Every
  record and command status is compared with the model.

A command is not aimed at a channel of the coasting round itself, because the round monitor
takes a coast in the round's run cycle, after the write, and the model must know every coast of a
channel before it is told of that channel's command. While rounds coast, ``cmd_coast`` also holds
back the record checks and the update reports, which it passes to the model in order once the
clock is back at nominal.

Scheduling, queues and the memory port
--------------------------------------

.. list-table::
   :header-rows: 1

   * - Feature or case
     - Tests
     - Cover points
   * - Coasted round and coasted block
     - ``cmd_coast`` (small), ``corner_overrun`` (large, long), ``resets`` (small),
       ``sched_pause`` (one), ``sched_pause_large`` (large), ``tb_sched``, ``tb_slice``
     - ``cg_round.cp_event.coasted_round``, ``cg_round.cp_event.coasted_block``, ``c_coast``,
       ``c_coast_latch``
   * - Band FIFO at its fullest
     - ``tb_afifo``, ``tb_frontend``, ``corner_overrun`` (large, long), formal ``afifo``
     - ``c_fifo_full``
   * - Dump queue full
     - ``tb_loop``, ``dump_pressure`` (small), formal ``loop_queue``
     - ``c_queue_full``
   * - Record FIFO full, with drops of every tracking record type
     - ``dma_backpressure`` (one), ``tb_host``, formal ``recfifo``
     - ``c_record_fifo_full``, ``c_drop_correlation``, ``c_drop_meas_header``,
       ``c_drop_meas_channel``
   * - DMA backpressure and an error response
     - ``dma_backpressure`` (one), ``tb_host``
     - ``cg_dma.cp_event.aw_backpressure``, ``cg_dma.cp_event.w_backpressure``,
       ``cg_dma.cp_event.b_delayed``, ``cg_dma.cp_event.error_response``
   * - Every record type
     - ``acq_search_small`` (small), ``acq_search`` (large, long), ``track_one`` and
       ``acq_capture_twice`` (one), ``acq_surface`` (large, long)
     - ``cg_record.cp_type.*``
   * - Shadow entries held in a snapshot, fetch waits, configuration accesses
     - ``tb_sched``, ``tb_code``, every top-level case
     - ``c_shadow_held``, ``c_start``, ``c_wait``, ``c_cfg_read``, ``c_cfg_write``

Acquisition cases are counted by ``c_search_done`` in the acquisition checker.

Resets
------

Each clock domain can be reset alone. The covergroup ``cg_reset`` is sampled when a reset is
asserted while records are flowing, which means that a record was read within the last two
blocks. Its bins are ``core_mid_traffic`` and ``sample_mid_traffic``, and ``core_burst_open`` for
a core reset with a DMA burst open. ``cg_first_access`` counts a register access offered within
two cycles of the release of each domain.

The tests are ``resets``, ``reset_core``, ``reset_sample``, ``reset_both`` and
``reset_both_early_serve`` (small),
``restart`` (one), ``break_after_boundary`` (one) and the unit testbenches ``tb_afifo``,
``tb_frontend`` and ``tb_host``. ``reset_core`` and ``reset_both`` check the first sample delivered
after the core reset at its exact edge, and ``reset_both`` checks that it carries no flag.

Tracking, lock and measurements
-------------------------------

.. list-table::
   :header-rows: 1

   * - Feature or case
     - Tests
     - Cover points
   * - Bit and symbol synchronization found and lost
     - ``tb_lock``, ``bit_sync`` (one, long), ``sym_sync`` (small, long)
     - ``c_bit_sync_found``, ``c_bit_sync_lost``, ``c_sym_lock_found``, ``c_sym_lock_lost``,
       ``cg_sync.cp_event.*``
   * - PPS and time mark on a block boundary
     - ``pps_mark`` (one), ``tb_meas``
     - ``c_pps_block_boundary``, ``c_mark_block_boundary``
   * - Secondary index set while streaming and while priming
     - ``sec_index`` (one), ``tb_slice``
     - ``c_index_set_stream``, ``c_index_set_priming``

``cg_sync`` reads the lock flags of successive measurement channel records of a channel, so it is
reached only in the long cases that measure while synchronization is gained or lost.

Targets and invariants
----------------------

The targets are measured, not covered. Each test below fails when its target is missed.

.. list-table::
   :header-rows: 1

   * - Target or invariant
     - Test
   * - Scheduler overhead at most 11% of slice cycles
     - ``capacity`` (large)
   * - Carrier phase within 10% of formula (13) at 45 dB-Hz, no slip at 27 dB-Hz
     - ``long_loop_targets`` (long), and ``tb_loop_targets_quick`` within 25% over 3,000 epochs
   * - DLL bias on CBOC with TM6(0.5) within 2 cm of the envelope
     - ``long_loop_targets`` (long), and ``tb_loop_targets_quick`` at every third delay
   * - E1 pilot search in at most 10 ms, 48 of 50 seeds at 40 dB-Hz
     - ``tb_acq``, ``acq_search`` (large, long), ``long_acq`` (long)
   * - Every active channel integrates every sample of its band exactly once
     - every tracking case through the testbench's invariant checks (class ``invariants``),
       ``tb_slice``
   * - The accumulated delta range changes only by loop updates or with a slip flag
     - every tracking case through the testbench's invariant checks
   * - All channels latch on the same sample index
     - ``latch_every_round`` (one), ``corner_rollover`` (small), ``tb_meas``
   * - After a scheduler pause, channels coast the rounds whose slot was overwritten and
       integrate the replayed ones, and a latch armed in the pause completes
     - ``sched_pause`` (one), ``sched_pause_large`` (large)

``long_acq`` finds 47 of 50 seeds and is listed in ``dv/known_failures.txt``.

Corner cases
------------

.. list-table::
   :header-rows: 1

   * - Corner case
     - Tests
     - Cover points
   * - A code rollover on a secondary-code rollover and a dump
     - ``corner_rollover`` and ``sig_l5`` (small), ``tb_slice``
     - ``c_rollover_secondary_dump``
   * - The same on the first sample of a block
     - ``corner_rollover`` (small) aims at it but does not reach the point
     - ``c_rollover_secondary_dump_block``
   * - Doppler crossing zero
     - ``corner_doppler_zero`` (small)
     - ``cg_round.cp_event.doppler_through_zero``
   * - A retune written in the middle of an integration
     - ``retune_mid`` (small), ``cmd_random`` (small)
     - ``c_retune_*``
   * - A slice falling behind its ring
     - ``cmd_coast`` and ``coast_slot_reentry`` (small), ``corner_overrun`` (large, long),
       ``tb_sched``, ``tb_ring`` (a replay taken just after the writer re-enters its slot)
     - ``cg_round.cp_event.coasted_round``, ``c_coast``
   * - A pulse-blanked burst across a block boundary
     - ``corner_blank_block`` (small), ``tb_frontend``
     - ``cg_corr_flags.cp_flag.start`` with the case's own check of every blanked sample
   * - A second capture without a reset, armed with the engine idle or decoded in the cycle in
       which a queued search would start
     - ``acq_capture_twice`` and ``acq_capture_at_start`` (one)
     - ``cg_record.cp_type.acq_result`` with the cases' own checks of both snapshots

The Doppler bin is sampled when the carrier word that a restore presents for a running channel
changes the sign of its Doppler, read against the band's IF word.

Points outside the CI suite
---------------------------

Some points are reached only by cases of suite ``long``, and some by no top-level case at all. The
report of the CI runs lists them as missed, and ``make coverage`` accepts each one only while it is
listed with its reason in ``dv/coverage/known_misses.txt``. They stay in the list so that the gap
shows.

.. list-table::
   :header-rows: 1

   * - Cover points
     - Where they are reached
   * - ``cg_sync.cp_event.*``
     - ``bit_sync`` and ``sym_sync``, the only cases that measure while synchronization is found
       and lost. The checker points ``c_bit_sync_found`` to ``c_sym_lock_lost`` are reached in CI by
       ``tb_lock``.
   * - ``cg_corr_flags.cp_flag.late_code``
     - no case, because a late code word is a design error that cannot happen within the
       specified fetch bound
   * - ``cg_corr_flags.cp_flag.late_update``
     - no top-level case, because no loop update can be late within the specified rates. The late
       path is tested in ``tb_loop``.
   * - ``c_rollover_secondary_dump_block``
     - no CI case puts a code rollover, a secondary-code boundary and a dump on the first sample of
       a block
