Scheduling
==========

The scheduler (``bbp_sched``) replays every block of samples in eight rounds, and all slices run
each round in lockstep. Channel ``c`` runs on slice ``c / 8`` in round ``c % 8``, so a round
serves one channel per slice. Before each round the scheduler reads the channel configuration,
the replica profile and the shadow entry of every channel in that round and hands them to the
slices. It also decides which channels start, stop or coast. The scheduler never stalls the
sample stream. When the ring writer is about to overwrite a block that a round still needs, that
round coasts instead.

Rounds
------

You enable the scheduler with ``CTRL.enable``. While it is disabled and idle, it follows the
ring and does nothing else. Once enabled, it waits for the block that was being written when
enable was set, and from then on it replays the blocks in order. Block ``k`` is replayed once
``replay.blocks_complete - k`` is positive (serial arithmetic on 32 bits) and the rounds of block
``k - 1`` have ended. Clearing ``CTRL.enable`` takes effect after the current block's round 7.

Each round runs through these steps:

#. Snapshot, 6 cycles. The scheduler reads the shadow RAM, the configuration RAM and the profile
   table for the round's channels and makes the start, stop and coast decisions. ``shadow.ready``
   is low during these cycles.
#. Restore. ``round.restore`` rises and stays high until every slice has raised ``ready`` at least
   once. A slice can hold ``ready`` high or pulse it, because the scheduler remembers it.
#. Run. In the cycle after the last ``ready`` is seen, ``round.run`` and ``replay.start`` pulse
   together for one cycle. A coasted round pulses ``run`` without ``replay.start``.
#. Save. The round ends in the cycle in which the scheduler has seen the replay's ``last``
   sample (not needed in a coasted round) and a ``saved`` pulse from every slice. A ``saved``
   pulse is counted from the cycle after ``run``.

The snapshot of the next round starts in the cycle after the round ends, so its restore rises 7
cycles after that end. After round 7 the scheduler spends at least one idle cycle before it
checks for the next block. ``replay.block`` carries the round's block from the snapshot on.

.. list-table:: Round interface as the scheduler drives it
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``round``, ``block``
     - round and block of the current round
   * - ``active[s]``
     - slice ``s`` has a channel that runs in this round
   * - ``start[s]``
     - the channel starts now, and the slice builds its context from ``shadow[s]``
   * - ``stop[s]``
     - the channel stops now, and ``active[s]`` is low
   * - ``coast[s]``
     - the channel coasts over the block, and it can rise as late as the ``run`` cycle
   * - ``cfg[s]``, ``profile[s]``, ``shadow[s]``
     - configuration, replica profile and shadow entry of channel ``8 s + round``

Every field is stable from the rise of ``restore`` until the round ends, except that ``coast``
can rise in the ``run`` cycle. The fields change only during the 6 snapshot cycles of the next
round, while ``restore`` is low. ``start[s]`` is always
accompanied by ``active[s]``. A slice that has no channel in the round must still raise ``ready``
and pulse ``saved``.

Starting and stopping channels
------------------------------

Only the loop engine writes shadow entries, and the kind of each accepted entry updates the
channel's own state as shown below. At a restore, the shadow entry in the RAM is passed to the
slice in every case. The slice applies it at the channel's next boundary when its sequence number
differs from the last applied one.

.. list-table:: Effect of an accepted shadow entry
   :header-rows: 1

   * - Kind
     - Effect
   * - ``SH_START``
     - a start waits for block ``entry.start_block``
   * - ``SH_STOP``
     - the channel stops at its next round, and a waiting start is cancelled
   * - ``SH_UPDATE``, ``SH_NONE``
     - a waiting start is cancelled

At the restore of channel ``c`` in block ``k`` a waiting start is resolved with the serial
difference ``d = k - start_block`` on 32 bits:

.. list-table:: Start and stop decisions at a restore
   :header-rows: 1

   * - Condition
     - Outcome
   * - start waiting, ``d = 0``
     - ``start`` and ``active`` are asserted and the channel runs from this block on
   * - start waiting, ``d`` negative
     - the start keeps waiting
   * - start waiting, ``d`` positive
     - the start is refused: the channel's start-late bit and ``STATUS.start_late`` are set,
       ``irq_start_late`` pulses, and the channel keeps its previous state
   * - stop waiting, channel running, no start now
     - ``stop`` is asserted, ``active`` is low and the channel stops
   * - otherwise
     - ``active`` shows whether the channel runs

``irq_start_late`` pulses once per round in which at least one start is refused. A stop that
meets a channel that is not running is dropped. A start that becomes due in a coasted round is
asserted together with ``coast``. If you want to start a running channel again, stop it first,
because a refused start leaves the old channel running.

Shadow entries that meet a restore
----------------------------------

``shadow.ready`` is low during the 6 snapshot cycles of each round, and the loop holds its
entry until it is accepted. An entry accepted before the cycle in which ``round.restore`` rises
is delivered at that restore. An entry accepted in that cycle or later is delivered at the
channel's next restore, one block later. No write is lost, and a later write to the same channel
replaces an earlier one that has not been restored yet. The same rule holds for the start and stop
state, because it is updated in the cycle the entry is accepted.

Overrun and coasting
--------------------

The ring holds three blocks. A round may replay block ``k`` only while the writer has not entered
block ``k``'s slot, that is while ``replay.writer_block - k`` is less than 3. The scheduler checks
this in the last snapshot cycle and again in the ``run`` cycle.

* When the slot has been entered by the last snapshot cycle, ``coast`` is shown at the restore for
  every active slice.
* When the writer enters the slot during the restore, ``coast`` rises for every active slice in
  the ``run`` cycle and ``replay.start`` stays low.

In both cases the round coasts, so its slices advance their channels over the block without
samples, ``irq_overrun`` pulses for one cycle and ``STATUS.overrun`` is set. Rounds of the same
block that have already run keep their results. A coasted round takes only the slices' restore
and save time, so the scheduler catches up with the writer after a few rounds.

Configuration changes
---------------------

The channel configuration and the replica profiles are read in the snapshot. A register write
acknowledged before the cycle in which ``round.restore`` rises is seen at that restore, and one
acknowledged later is seen at the channel's next restore. Host accesses to the configuration RAM
wait while a snapshot reads it, for at most 6 cycles. You should change a channel's configuration
only while it is stopped, and a profile only while no running channel names it, because the slice
takes both at every restore.

Counters
--------

A round occupies the slices from the first cycle of its snapshot to the cycle in which it ends.
Overhead is every cycle of a round in which ``replay.valid`` is low. It includes the snapshot,
restore, code prefetch, priming, pipeline fill and drain, and the save. Idle time is every cycle
in which the scheduler is enabled and no round is in progress. Both counters are 64 bits wide, so
you read the low word first, which latches the high word, and then the high word.

The overhead target is 11% of slice cycles, which is 4,051 cycles per block or 506 cycles per
round. ``MAX_OVERHEAD`` holds the largest overhead of any single round.

Reset
-----

``rst_n`` clears the sequencer, the counters, the profiles and the state of every channel, so no
channel runs after a core reset until it is started again. The configuration and shadow RAMs keep
their contents and have no reset value, so a channel's configuration reads back undefined until
you write it. Write every configuration register of a channel before you start it. ``shadow.ready`` is low while the scheduler is in reset and in the first cycle
after it, and the register bus is not acknowledged during reset.

Registers
---------

Writes must carry all four byte strobes. A partial write answers SLVERR and changes nothing, as
does any offset not listed below. A write to a read-only register is ignored and answered
without error. Registers without a reset value in the tables below are reset to 0.

.. list-table:: Scheduler region (``REG_SCHED_BASE`` = 0x03000)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``CTRL``
     - RW
     - [0] ``enable``; [1] ``clear``, write 1 to clear every counter (reads 0)
   * - 0x004
     - ``STATUS``
     - RW1C, RO
     - [0] ``overrun``, sticky; [1] ``start_late``, sticky; [2] round in progress (RO);
       [10:8] current round (RO)
   * - 0x008
     - ``BLOCK``
     - RO
     - block of the current or awaited round
   * - 0x00C
     - ``BUILD``
     - RO
     - [7:0] ``NUM_SLICES``; [15:8] ``NUM_BANDS``
   * - 0x010, 0x014
     - ``OVERHEAD_LO``, ``OVERHEAD_HI``
     - RO
     - overhead cycles (reading the low word latches the high word)
   * - 0x018, 0x01C
     - ``IDLE_LO``, ``IDLE_HI``
     - RO
     - idle cycles (reading the low word latches the high word)
   * - 0x020
     - ``ROUNDS``
     - RO
     - rounds ended
   * - 0x024
     - ``OVERRUN_ROUNDS``
     - RO
     - rounds that coasted because of an overrun
   * - 0x028
     - ``COASTED_BLOCKS``
     - RO
     - blocks in which at least one round coasted
   * - 0x02C
     - ``MAX_OVERHEAD``
     - RW
     - largest overhead of one round in cycles; any write clears it
   * - 0x100 + 16 p
     - ``PROFILE_MODE`` of profile ``p``
     - RW
     - [2:0] early-late mode; [3] early-late BOC(6,1) negative; [10:8] prompt mode; [11] prompt
       BOC(6,1) negative; [18:16] data mode; [19] data BOC(6,1) negative
   * - 0x104 + 16 p
     - ``PROFILE_TM_MASK``
     - RW
     - [31:0] ``tm_mask[31:0]``
   * - 0x108 + 16 p
     - ``PROFILE_TM``
     - RW
     - [0] ``tm_mask[32]``; [13:8] ``tm_period``; [19:16] ``cboc_v``; [23:20] ``cboc_w``
   * - 0x10C + 16 p
     - ``PROFILE_TAPS``
     - RW
     - [6:0] ``tap_early``; [14:8] ``tap_prompt``; [22:16] ``tap_late``; [30:24]
       ``tap_very_late``

Modes use the ``subcarrier_e`` encoding: 0 none, 1 BOC(1,1), 2 BOC(6,1), 3 time-multiplexed,
4 CBOC, 5 half-chip gate. There are 8 profiles (``p`` = 0 to 7).

Channel ``c`` has its page at ``REG_CHAN_BASE + 512 c``. The scheduler owns offsets 0x000 to
0x0FF, and a channel beyond the build answers SLVERR. Undefined bits read as zero.

.. list-table:: Channel page, scheduler part
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``CFG_SIGNAL``
     - RW
     - [1:0] ``band``; [13:8] ``slot``; [18:16] ``rep_profile``; [22:20] ``loop_profile``;
       [24] ``data_en``; [25] ``corr_rec_en``
   * - 0x004
     - ``CFG_CODE``
     - RW
     - [13:0] ``code_len``; [27:16] ``code_div``
   * - 0x008
     - ``CFG_OVERLAY``
     - RW
     - [11:0] ``ovl_pilot_len``; [27:16] ``ovl_data_len``
   * - 0x00C
     - ``CFG_INTEGRATION``
     - RW
     - [10:0] ``ovl_data_base``; [23:16] ``int_periods``
   * - 0x010
     - ``CHAN_STATE``
     - RO, RW1C
     - [0] running; [1] start waiting; [2] stop waiting; [3] start late, write 1 to clear

A write to ``CFG_SIGNAL`` with a ``band`` outside the build answers SLVERR.

Verification
------------

The unit testbench ``dv/units/sched/tb_sched.sv`` (seed ``0x5C4ED001``, four slices, two bands)
drives behavioural slices, a behavioural ring and a loop that writes shadow entries. A reference
model in the testbench, written from this section, predicts every restore (order, start, stop,
activity, configuration, profile, shadow entry), every coast and replay decision, both interrupts
and every counter. It covers these cases:

* round and block order with short blocks
* starts at a future block, a start that is already late and a start cancelled by a stop
* shadow updates held off by the snapshot and delivered one block later, with configuration and
  profile writes at random times
* stops at the next round
* the writer jumping ahead during a replay, and entering the slot during a restore
* counters and status registers, with blocks of 36,828 cycles and 4,092 samples
* a reset in the middle of a round, and an access in the first cycle after it

In the run with full blocks the behavioural slices raise ``ready`` within 120 cycles of the
restore and pulse ``saved`` within 30 cycles of the last sample, and the first sample arrives 5
cycles after ``replay.start``.

.. list-table:: Results with behavioural slices
   :header-rows: 1

   * - Quantity
     - Value
     - Limit
   * - largest overhead of one round
     - 163 cycles
     - 506 cycles
   * - overhead share of slice cycles in rounds
     - 3.2%
     - 11%

The scheduler itself adds 7 cycles to every round (the snapshot and the ``run`` cycle). The rest is
the slices' restore and save time and the ring's latency. The full-load top-level test measures
the overhead with the real slices and their code prefetch.
