Measurements, time base and PPS
===============================

The measurement unit (``bbp_meas``) keeps the sample time base, schedules the common measurement
latch, joins the channel snapshots with the lock state into measurement sets, and generates the PPS
output and the time-mark capture.

Time base
---------

The time base is a 64-bit count of the samples taken from the front end. It is 0 after a core reset
and is incremented once for every ``fe_in.valid`` strobe, so the sample that arrives while the time
base reads N has time index N. The block of time index N is N / 4092 (integer division) and its
position in the block is N mod 4092.

A cycle with ``fe_in.discontinuity`` high sets the sticky ``STATUS.DISC`` bit. The time base itself
goes on counting without a gap.

Reading ``TIME_LO`` copies bits 63:32 of the same value into a holding register, which ``TIME_HI``
returns. Read ``TIME_LO`` first to get a consistent 64-bit value.

Measurement latch
-----------------

Latches are placed on a fixed grid of blocks. With a period of P milliseconds (``MEAS_PERIOD``),
which is 10P blocks, and an offset of ``OFFSET_BLOCKS`` blocks and ``OFFSET_SAMPLE`` samples
(``MEAS_OFFSET``), the grid holds the blocks B = ``OFFSET_BLOCKS`` + 10Pk for k = 0, 1, 2 and so on,
and the latch of block B is at time index T = 4092B + ``OFFSET_SAMPLE``.

The unit arms a latch when ``MEAS_CTRL.ENABLE`` is written to 1, and again after each set has been
emitted while ``ENABLE`` is still 1. Arming takes the current block C and picks the first grid block
B with B >= C + 2. After about 60 cycles of arithmetic the latch is broadcast on the latch
interface: ``armed`` rises and ``time_index`` holds T. ``time_index`` does not change while
``armed`` is high. ``LATCH_LO`` and ``LATCH_HI`` show T from then on.

In normal operation each latch is 10P blocks after the previous one. If a set took so long that this
block is no longer at least two blocks ahead, the grid points in between are skipped, the sticky
``STATUS.LATE`` bit is set, ``LATE_ARMS`` is incremented and the next set header carries the late
flag.

Every slice captures a snapshot of each of its eight channels, active or not, at sample T of its
round, and offers it with ``valid`` and ``snap`` held until ``ready``. The unit takes at most one
snapshot per cycle, in round-robin order over the slices, so a slice waits at most ``NUM_SLICES``
cycles. Each channel must deliver exactly one snapshot per latch. ``armed`` falls in the cycle after
the last of the 8 x ``NUM_SLICES`` snapshots has been taken, and ``ready`` is low while ``armed`` is
low.

Clearing ``ENABLE`` stops further arming. A latch that is already armed is completed and its set is
emitted.

Set assembly
------------

A set is assembled once both of these hold:

* all 8 x ``NUM_SLICES`` snapshots of the latch have been taken, and
* the lock engine reports ``done_valid`` with ``done_block`` at or past the latch block B. The
  comparison is made modulo 2\ :sup:`32`: ``done_block`` - B, taken as a signed 32-bit number,
  must be 0 or more.

Because of the second condition every dump whose boundary lies at or before the latch has reached
the lock state, so the content of a set does not depend on the round in which a channel runs or on
the depth of the dump queue.

The unit then emits one ``REC_MEAS_HEADER`` record followed by one ``REC_MEAS_CHANNEL`` record for
every channel whose snapshot has ``active`` set, in ascending channel order. For each such channel
the unit queries the lock engine before it builds the record. The query holds ``req``, ``channel``
and ``time_index`` (T) until ``ack``, which is high for one cycle with ``state`` valid. ``state`` is
the newest lock result of that channel whose boundary time is at or before T. The next query is
raised at the earliest in the cycle after ``ack``.

The unit is record producer 1. Each record is offered whole, with ``valid`` high from the header to
the last beat. ``irq_meas_set`` pulses for one cycle after the last beat of a set has been taken.
``SETS`` counts the sets emitted. A set whose records are dropped by the host still counts.

Record layouts
~~~~~~~~~~~~~~

Bits not listed are 0. The sample time of both records is the latch time index T.

``REC_MEAS_HEADER`` has one beat.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - type, 0x02
   * - 15:8
     - length, 1
   * - 23:16
     - 0
   * - 24
     - discontinuity: ``fe_in.discontinuity`` was seen after the previous latch sample (after
       reset for the first set) and up to and including the cycle of sample T
   * - 25
     - late: grid latches were skipped before this one
   * - 26
     - overrun: at least one active channel's snapshot has ``overrun`` set
   * - 39:32
     - number of channel records that follow
   * - 63:40
     - set sequence number, 0 for the first set after reset, wraps
   * - 127:64
     - latch time index T

``REC_MEAS_CHANNEL`` has three beats.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - type, 0x03
   * - 0
     - 15:8
     - length, 3
   * - 0
     - 23:16
     - channel
   * - 0
     - 24
     - snapshot ``overrun``
   * - 0
     - 25
     - snapshot ``discontinuity``
   * - 0
     - 26
     - lock ``phase_lock``
   * - 0
     - 27
     - lock ``code_lock``
   * - 0
     - 28
     - lock ``bit_sync``
   * - 0
     - 29
     - lock ``slip``
   * - 0
     - 47:32
     - lock ``cn0``
   * - 0
     - 51:48
     - snapshot ``gen``
   * - 0
     - 127:64
     - latch time index T
   * - 1
     - 47:0
     - snapshot ``carr_frac``
   * - 1
     - 79:48
     - snapshot ``carr_cycles``
   * - 1
     - 127:80
     - snapshot ``carr_fcw``
   * - 2
     - 47:0
     - snapshot ``code_frac``
   * - 2
     - 61:48
     - snapshot ``code_chip``
   * - 2
     - 74:64
     - snapshot ``ovl_index``
   * - 2
     - 95:80
     - lock ``pli``
   * - 2
     - 127:96
     - snapshot ``epoch``

A full set of 128 channels takes 385 beats.

PPS output
----------

``pps_out`` is a registered output. Let c be the core cycle in which the sample with time index N
arrives (``fe_in.valid`` high while the time base reads N). For a pulse due at sample N, ``pps_out``
is high from cycle c + 1 + F, where F is ``PPS_CTRL.FINE`` (0 to 8). It falls in the same way at
sample N + ``PPS_WIDTH``, so the pulse lasts exactly ``PPS_WIDTH`` samples on a regular sample
stream. ``irq_pps`` pulses in the first cycle in which ``pps_out`` is high.

The first pulse is due at sample ``PPS_START`` and each later one ``PPS_PERIOD`` samples after the
previous. ``PPS_START`` is read when ``ENABLE`` is written from 0 to 1, and ``PPS_PERIOD``,
``PPS_WIDTH`` and ``FINE`` are read at each rising edge. If ``PPS_START`` is below the time base in
the cycle after the enabling write, no pulse is produced and ``STATUS.PPS_LATE`` is set.
``PPS_WIDTH`` must be at least 1 and below ``PPS_PERIOD``. Clearing ``ENABLE`` forces ``pps_out``
low in the next cycle.

Time mark
---------

``time_mark_in`` is asynchronous and passes a two-flop synchronizer. Let d be the first cycle in
which the synchronizer output is high after being low, which is two clock edges after the first edge
that sees the input high. In cycle d the unit captures:

* ``MARK`` (64 bits), the time base at the end of cycle d, that is, the number of samples that
  have arrived up to and including cycle d, and
* ``MARK_PHASE``, the number of core cycles since the most recent ``fe_in.valid``: 0 if
  ``fe_in.valid`` is high in cycle d, otherwise 1 to 8 (it saturates at 8).

The capture sets ``STATUS.MARK_VALID`` and ``irq_time_mark`` pulses for one cycle. The mark
registers then hold their value until firmware clears ``MARK_VALID``. A mark that arrives while
``MARK_VALID`` is set is not captured and sets ``STATUS.MARK_MISSED``.

Registers
---------

Offsets are from 0x02000. Other offsets answer SLVERR, and so does a write to a register marked RO,
which changes nothing. Write strobes are honoured byte by byte, and the range checks below apply to
the value after the strobes have merged it with the current contents. An event in the same cycle as
a write that clears its status bit wins, so the bit stays set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``TIME_LO``
     - RO
     - 0
     - time base bits 31:0, the read copies bits 63:32 to ``TIME_HI``
   * - 0x004
     - ``TIME_HI``
     - RO
     - 0
     - time base bits 63:32 as copied by the last ``TIME_LO`` read
   * - 0x008
     - ``STATUS``
     - W1C, RO
     - 0
     - bit 0 ``DISC``, 1 ``LATE``, 2 ``PPS_LATE``, 3 ``MARK_VALID``, 4 ``MARK_MISSED`` (all W1C),
       8 ``ARMED``, 9 ``BUSY`` (a latch is armed or its set is being assembled)
   * - 0x010
     - ``MEAS_CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``
   * - 0x014
     - ``MEAS_PERIOD``
     - RW
     - 1
     - bits 15:0, period P in ms (0 acts as 1)
   * - 0x018
     - ``MEAS_OFFSET``
     - RW
     - 0
     - bits 11:0 ``OFFSET_SAMPLE`` (0 to 4091), bits 31:16 ``OFFSET_BLOCKS``
   * - 0x01C
     - ``LATCH_LO``
     - RO
     - 0
     - time index T of the latest armed latch, bits 31:0
   * - 0x020
     - ``LATCH_HI``
     - RO
     - 0
     - bits 63:32 of T
   * - 0x024
     - ``SETS``
     - RO
     - 0
     - sets emitted since reset
   * - 0x028
     - ``LATE_ARMS``
     - RO
     - 0
     - arms that skipped grid latches
   * - 0x030
     - ``PPS_CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``, bits 11:8 ``FINE`` (0 to 8)
   * - 0x034
     - ``PPS_START_LO``
     - RW
     - 0
     - sample index of the first pulse, bits 31:0
   * - 0x038
     - ``PPS_START_HI``
     - RW
     - 0
     - bits 63:32
   * - 0x03C
     - ``PPS_PERIOD``
     - RW
     - 40920000
     - samples between rising edges
   * - 0x040
     - ``PPS_WIDTH``
     - RW
     - 4092000
     - samples from rising to falling edge
   * - 0x050
     - ``MARK_LO``
     - RO
     - 0
     - captured time base, bits 31:0
   * - 0x054
     - ``MARK_HI``
     - RO
     - 0
     - captured time base, bits 63:32
   * - 0x058
     - ``MARK_PHASE``
     - RO
     - 0
     - bits 3:0, core cycle within the sample

``MEAS_PERIOD`` and ``MEAS_OFFSET`` can be written only while ``STATUS.BUSY`` is 0 and ``ENABLE`` is
0. A write at other times, an ``OFFSET_SAMPLE`` above 4091 and a ``FINE`` above 8 answer SLVERR and
change nothing.
