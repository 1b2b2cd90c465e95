Design review
=============

The architecture was reviewed independently before design work began. Concrete cases were worked
through it and its budgets were recomputed, and every fault that could be shown is listed below
with its fix. A second review of the architecture added cases S1 to S5. Cases S6 to S13 are design
faults found later by the top-level surface test, the band FIFO proof, the top-level reset cases,
the gate-level run from unknown values, a run of the CI cases with new seeds, a reading of the
specification against the RTL and two bug reports.

The last two columns name the unit testbenches and the top-level cases or runs that cover each
case. The build and suite of a top-level case are given in parentheses, and a case without a suite
is in the CI suite. Every test named is in the repository. Where a test does not yet pass or a
case is not yet covered, the row says so, and the README lists the same entry among its known
issues.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 22 18 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Unit tests
     - Top-level case or run
   * - R1
     - The E1 pilot is V·BOC(1,1) − W·BOC(6,1), but the time-multiplexed replica could only place
       +BOC(6,1). A TM6(0.5) early-late pair then has the wrong discriminator slope, and the DLL
       settles metres off the true peak.
     - high
     - Every replica group has its own BOC(6,1) sign bit, used in the BOC(6,1), time-multiplexed
       and CBOC modes.
     - ``tb_loop_targets_quick`` and ``long_loop_targets`` (multipath bias on CBOC with
       TM6(0.5)), ``tb_slice`` (TM6 and CBOC replicas against the reference)
     - ``sig_e1_cboc`` (small)
   * - R2
     - A stopped channel restarted on a new satellite inherited the old shadow entry, the old loop
       and lock state and a queued dump of the old satellite. The acquisition Doppler could not be
       loaded.
     - high
     - Start is a loop command served at once. It loads the Doppler, clears the loop and lock
       state, writes a start shadow entry and increments the channel's generation number, which
       tags dumps, commands and shadow entries. Older generations are dropped.
     - ``tb_loop`` (stale dump after a restart, stop cancelling a waiting start)
     - ``restart`` (one)
   * - R3
     - Overrun skipped whole blocks although replay runs in rounds. Channels of rounds already run
       coasted twice, or the writer overwrote a block under a later round with no flag.
     - high
     - Overrun is decided per round. A round starts on a block only if the writer has not entered
       its slot. Otherwise that round's channels coast.
     - ``tb_sched``, ``tb_ring``
     - ``corner_overrun`` (large, long), with the sample clock 12.4% fast
   * - R4
     - Two blocks skipped in a row, or a boundary or latch inside a skipped block, were not
       covered by a one-block coast.
     - high
     - The slice coasts any number of blocks in closed form, and every boundary and latch inside a
       coasted block gives a dump or snapshot flagged overrun.
     - ``tb_slice`` (two coasted blocks with a boundary and a latch inside)
     - ``corner_overrun`` (large, long), which coasts single blocks only, because the ring is
       written at most once every 8 cycles and a coasted round wins back more than the round
       overhead lost in a block
   * - R5
     - Each band FIFO was popped on its own, so a reset or overflow between two pops dropped a
       sample on one band only and left a permanent inter-band skew.
     - high
     - All bands are popped in the same cycle and only when all are non-empty.
     - ``tb_frontend`` (sample reset at every phase of the pop pattern)
     - ``resets`` (small)
   * - R6
     - L2 had one code divisor only, so BPSK(10) on L2 ran ten times too slow, and L2C CM had
       neither its rate nor a way to blank the CL half-chips.
     - high
     - The divisor D is set per channel (120, 1,200 or 2,400 on L2), and a half-chip gate replica
       mode blanks the CL chips.
     - ``tb_slice`` (half-gate replica)
     - ``sig_l2`` (large, long), which tracks L2C CM with the CL chips in the signal and uses
       the dividers 1,200 and 120, and ``sig_mixed`` (large)
   * - R7
     - One loop engine drains sixteen slices. With dumps at the end of one round and the start of
       the next, slice buffers overflowed and the update rate let the queue grow.
     - high
     - A central 32-entry dump queue, a separate snapshot path and one update per 255 cycles at
       most.
     - ``tb_loop`` (sixteen slices dumping in one round, cycles per update)
     - ``dump_pressure`` (small)
   * - R8
     - A secondary-index command applied at the next update lands one epoch early or late when
       written near an update, so the overlay is off by one bit.
     - medium
     - The command names the epoch count at which the index applies, and a count already past is
       refused.
     - ``tb_loop`` (secondary index waiting for its boundary, served and refused), ``tb_slice``
       (index set at a block boundary, in priming and on a short data overlay)
     - ``sec_index`` (one)
   * - R9
     - Acquisition surfaces are far larger than the record FIFO, so the drop rule made the
       diagnostic mode impossible.
     - medium
     - Acquisition waits for FIFO space rather than dropping, and only tracking producers drop.
     - ``tb_host`` (admission rules and the surface share), ``tb_acq`` (surface records)
     - ``acq_surface`` (large, long)
   * - R10
     - A 250 Hz bin can leave the handed-over Doppler 125 Hz off, beyond the pull-in of a 4 ms E1
       integration.
     - medium
     - The result carries both neighbouring bins at the peak code phase, the snapshot's start
       sample and the resampler phase.
     - ``tb_acq``
     - ``acq_handoff`` (large, long), which fails: its search hands off a Doppler 79.9 Hz off,
       and the pull-in profile settles near -123 Hz without phase lock. The case stays open and is
       listed among the known issues.
   * - R11
     - The overhead cap was stated as 11.1% of slice time, which replay spends idle by
       construction, and the prefetch cost was undercounted.
     - medium
     - Overhead counts only in-round restore, save, prefetch, priming, fill and drain cycles
       (cap 506 per round), and idle is counted apart.
     - ``tb_sched`` (counters against its model)
     - ``capacity`` (large), against 11% of a block and 506 cycles in the worst round
   * - R12
     - At exactly 40 samples per chip and zero code Doppler the replica's chip edges stay on the
       same samples, so a sample-level DLL sees a staircase and cannot reach 2 cm.
     - medium
     - The multipath target is measured in a loop-level run fed by correlator values computed from
       the band-limited correlation at the true code error. Sample-level tests use realistic
       Doppler.
     - ``tb_loop_targets_quick`` and ``long_loop_targets``
     - the signal cases (``sig_l1ca``, ``sig_e1_cboc`` and the others), which track at random
       Doppler of up to 4 kHz
   * - R13
     - Fifty 20 ms acquisition snapshots at the real sample rate exceed the test budget at top
       level.
     - medium
     - The acquisition input takes one sample per cycle, so its unit testbench runs the seeds nine
       times faster, split across jobs.
     - ``tb_acq`` and its long run ``long_acq``, which finds 47 of 50 seeds, below the required 48
     -
   * - S1
     - An overlay sign change inside a 4 ms acquisition block moves power into the neighbouring
       Doppler bins, so about 6% of searches report a bin 250 Hz off.
     - medium
     - After the search, the peak bin and both neighbours are correlated again with the normal
       replica and with one whose sign flips at the found epoch. The larger power of each block is
       kept before the bin is chosen.
     - ``tb_acq`` (overlay bits 010101 with the epoch at mid-block), which failed before the fix
     -
   * - S2
     - A disabled band's FIFO fills while the others are popped. Enabling it later pairs old
       samples with new ones, a skew of up to 16 samples.
     - high
     - Every built band is written and popped at all times, and the band enable is applied after
       the pop.
     - ``tb_frontend``
     - ``band_late_enable`` (small)
   * - S3
     - A command to a channel that is not running waits for an update that never comes, so every
       later command, start included, is refused until a core reset.
     - high
     - A command other than start to a channel that is not running completes at once with a
       rejected status, and a stop cancels a start still waiting for its block.
     - ``tb_loop``, ``tb_sched``
     - ``cmd_stopped_channel`` and ``stop_cancels_start`` (one)
   * - S4
     - A sample discontinuity flagged the integration running when the break arrived. Replay was a
       block behind, so the integration that holds the break went unflagged.
     - high
     - Every ring word carries a mark of the break it holds, the replay raises the discontinuity
       bit on that sample, and the slice flags the integration that contains it.
     - ``tb_ring``, ``tb_slice``
     - ``break_after_boundary`` (one), ``corner_three_breaks`` (small) with three breaks in one block
   * - S5
     - The lock state joined to a measurement depended on the round number and on how deep the
       loop queue was.
     - medium
     - The lock engine keeps the last two results of each channel tagged by boundary time. The
       measurement unit waits until every dump of the latch block is processed, and then reads
       the newest result at or before the latch.
     - ``tb_meas``, ``tb_lock_query`` (the older of the two results answered)
     - ``latch_every_round`` (one)
   * - S6
     - The capture mixer's phase accumulated ``CENTER`` from reset, so a ``CENTER`` written after
       the first samples turned every snapshot by a constant phase, and the surface could not be
       rebuilt from the specification.
     - medium
     - The mixer phase restarts at 0 with the first sample of the snapshot and is stated from
       ``SNAP_INDEX``, which the host can read.
     - ``tb_acq`` (``CENTER`` written 88 samples after the feed starts)
     - ``acq_surface`` (large, long), which compares every surface cell with the bit-exact model
   * - S7
     - A write reset alone cleared the read pointer only at the next read edge, while the write
       side left reset after one write edge and synchronized the old read pointer again. With a
       read clock about eight times slower than the write clock (two on a two-entry FIFO), the
       writer saw free room that was not there and overwrote unread words. The core clock reads
       the band FIFOs, so the shipped front end is not exposed.
     - medium
     - The write side's copy of the read pointer stays in reset until the read side has left
       reset, through a third reset synchronizer. The write side still leaves reset at the same
       edge as before.
     - ``tb_afifo`` (write resets with a read clock 21 times slower than the write clock)
     - ``make formal`` (``afifo resets``)
   * - S8
     - A core reset alone while a DMA burst waited for its write response left that response owed
       by the interconnect. The DMA took it after the reset, its count of outstanding bursts
       wrapped, and it stayed busy, so every later record was dropped for a full buffer.
     - high
     - A write response that arrives while no burst waits for one is taken and ignored.
     -
     - ``reset_core`` (small), which offers the owed responses after the reset
   * - S9
     - The DMA's address and write data registers had no reset, so ``m_axi_awaddr``,
       ``m_axi_awlen``, ``m_axi_awcache``, ``m_axi_awprot``, ``m_axi_wdata`` and ``m_axi_wlast``
       stayed unknown after reset in the gate-level run from unknown values.
     - low
     - These registers are reset.
     -
     - ``make gate``, whose reset check in Icarus starts from unknown values and passes on the
       netlist of the fixed RTL
   * - S10
     - With the sample clock 12.4% fast, round 7 of a block started its replay one cycle after the
       writer re-entered the block's slot, which the scheduler's registered slot check allows. The
       ring took the block distance of 3 as 2 and replayed the next block, so one dump carried
       wrong sums with no flag.
     - high
     - A request three blocks behind the writer reads the writer's own slot.
     - ``tb_ring`` (a request taken in the edge after the writer re-enters the slot)
     - ``coast_slot_reentry`` (small)
   * - S11
     - A capture write decoded in the cycle in which a queued search started was answered OKAY,
       but the controller had already left idle, so the capture was lost and the search ran on the
       old snapshot.
     - medium
     - A capture write decoded in that cycle holds the search back, and the capture runs first.
     - ``tb_acq`` (a capture write swept across a search start)
     -
   * - S12
     - Clearing ``CTRL.enable`` left the idle scheduler following the ring, so it passed over every
       block written during the pause without a round. Running channels came back behind their
       signals with unflagged dumps and a short carrier phase, and a latch whose block fell in the
       pause never got its snapshots, so the measurement unit stayed busy until a core reset.
     - high
     - The idle scheduler follows the ring only while no channel runs or waits to start and no
       latch is armed. Otherwise it keeps its block, and once enabled it runs every block in order
       and coasts those whose slots were overwritten.
     - ``tb_sched`` (pauses with channels running, with a latch armed and with nothing needed)
     - ``sched_pause`` (one), ``sched_pause_large`` (large)
   * - S13
     - A second capture never ended. In its first cycle the controller still read the five blocks
       written for the previous snapshot, because the capture buffer cleared its count one cycle
       later. It dropped ``arm`` before a sample was taken and transformed the old buffer as
       block 0, so the queued searches never ran and ``CONTROL`` was refused until a core reset.
       A capture write decoded in the cycle in which a queued search would start did the same.
     - high
     - The capture buffer's counts are cleared in the cycle in which the controller accepts the
       capture. The acquisition checker asserts that a capture transforms only blocks it has
       written, keeps ``arm`` until all five are written and holds the snapshot only after five
       transforms.
     - ``tb_acq`` (a second capture with the engine idle, and the capture that meets a search
       start fed to its end, each followed by a search of the new snapshot), ``tb_acq_one`` (the
       second capture)
     - ``acq_capture_twice``, ``acq_capture_at_start`` (one)

The overhead that ``capacity`` measures is given with the other measured results in the README.
