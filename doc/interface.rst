=================================
Bobr-BBP interface specification
=================================

Overview
========

Bobr-BBP takes complex 4-bit samples from up to three RF bands, replays them through time-shared
correlator slices, closes the carrier and code loops in hardware and writes correlation and
measurement records to memory. Firmware programs it through a 32-bit AXI4-Lite port and reads
its records from a circular buffer written by a 128-bit AXI4 master.

Builds
------

One top module, ``bbp_top``, is built with three parameter sets. Each has its own file list.

.. list-table::
   :header-rows: 1

   * - Build
     - File list
     - ``NUM_BANDS``
     - ``NUM_SLICES``
     - Channels
     - ``FFT_PATHS``
   * - Large
     - ``rtl/bbp_large.f``
     - 3 (L1/E1, L5/E5a, L2)
     - 16
     - 128
     - 2
   * - Small
     - ``rtl/bbp_small.f``
     - 2 (L1/E1, L5/E5a)
     - 4
     - 32
     - 1
   * - One band, one slice
     - ``rtl/bbp_one.f``
     - 1 (L1/E1)
     - 1
     - 8
     - 1

Band index 0 is L1/E1, 1 is L5/E5a and 2 is L2. Channel ``c`` runs on slice ``c / 8`` in replay
round ``c % 8``. Every build holds 48 code slots.

Clocks
------

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Domain
   * - ``clk``
     - 368.28 MHz (36 x 10.23 MHz)
     - every unit, both AXI ports, ``irq``, ``pps_out``
   * - ``clk_sample``
     - 40.92 MHz (4 x 10.23 MHz)
     - ``rf_i``, ``rf_q`` and the write side of the band FIFOs

At these frequencies the core clock runs exactly nine cycles per sample. The two clocks are
unrelated in phase, and the sample clock can run almost 12.5% fast without loss (see
`Sample rate`_).
A block is 4,092 samples (100 us), so 1 ms is exactly ten blocks and one block lasts 36,828 core
cycles at the nominal rate.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and its active-low reset
   * - ``clk_sample``, ``rst_sample_n``
     - in
     - 1
     - sample clock and its active-low reset
   * - ``rf_i``, ``rf_q``
     - in
     - ``NUM_BANDS`` x 4
     - two's complement I and Q per band (band *b* in bits 4\ *b*\ +3 to 4\ *b*), sampled on
       the rising edge of ``clk_sample``
   * - ``s_axil_*``
     - in/out
     - 20-bit address, 32-bit data
     - AXI4-Lite register port (AW, W, B, AR, R)
   * - ``m_axi_*``
     - in/out
     - 40-bit address, 128-bit data
     - AXI4 write master for records (AW, W, B only; the block never reads memory)
   * - ``irq``
     - out
     - 1
     - level interrupt, active high
   * - ``pps_out``
     - out
     - 1
     - pulse per second
   * - ``time_mark_in``
     - in
     - 1
     - asynchronous time-mark input

Both resets are asserted asynchronously and released synchronously by a synchronizer inside the
block. Each reset may be asserted alone. What a reset of each domain does is given in each unit's
section. Only the front end's capture logic and the write side of the band FIFOs run in
the ``clk_sample`` domain, so every other unit sees a sample-domain reset only as a break in the
sample stream (see `Breaks in the sample stream`_). From the first clock edge at which the logic
behind a port is in reset until that reset ends, the port accepts no transfer.

Register space
--------------

The register space is 1 MiB of byte addresses, word aligned. The region map, the behaviour of the
AXI4-Lite port and the common registers are given in the host section. Each unit's section lists
its own registers.

Records
-------

Records are whole sequences of 128-bit beats. Beat 0 of every record is a header with a common
layout.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - record type (1 correlation, 2 measurement set header, 3 measurement channel entry,
       4 acquisition result, 5 acquisition surface)
   * - 15:8
     - length in beats, header included
   * - 23:16
     - channel number in correlation and measurement channel records, code slot in acquisition
       records, 0 in a measurement set header
   * - 31:24
     - flags, defined per type
   * - 63:32
     - defined per type
   * - 127:64
     - 64-bit sample time, defined per type

A beat occupies 16 bytes in memory, little endian, so bit 0 of a beat is bit 0 of its lowest byte.

Sample path
===========

The sample path carries the RF samples of every built band from the ``clk_sample`` domain into
the core, removes their DC offset, suppresses up to two continuous-wave jammers per band,
requantizes them to 3 bits and stores them in per-band rings from which the slices replay whole
blocks. It is built from ``bbp_frontend`` (capture, band
FIFOs and one ``bbp_fe`` per band) and ``bbp_ring_bank`` (one ``bbp_ring`` per band and a shared
replay controller).

Capture and band FIFOs
----------------------

On every rising edge of ``clk_sample`` the front end captures ``rf_i`` and ``rf_q`` of every band
into a register. At the next edge that register is written into the band's asynchronous FIFO
(``bbp_afifo``, 8 entries, Gray pointers). Every band is written at the same edge or none is, so
the bands cannot slip against each other.

The core pops all band FIFOs in the same cycle. A pop happens in a cycle in which every band
FIFO holds a sample and at least 8 cycles have passed since the previous pop. The core therefore
pops each sample a few cycles after it is written, and the FIFOs stay nearly empty at any sample
rate below one eighth of ``clk``. The band enable is applied after the pop, so a disabled band
still pops its sample and delivers zero in its place.

Each popped sample goes through its band's front end and appears on ``fe_out`` 4 cycles after
the pop. One ``fe_out.valid`` strobe carries one sample of every band, and strobes are at least 8
cycles apart. The time base counts these strobes, so the time index of a sample is the number of
strobes before it since the last core reset.

Samples are numbered in the ``clk_sample`` domain. Sample *n* is the one captured at the *n*-th
rising edge of ``clk_sample`` at which the front end sees ``rst_sample_n`` high, counted from 1
after the last sample-domain reset. The sample-domain reset ends at the second ``clk_sample`` edge
after ``rst_sample_n`` rises, so sample 1 is the one captured at the third. A core reset does not
restart this count. Use ``SP_RESTART_SAMPLE`` and ``SP_RESTART_INDEX`` to pair a time index with a
sample number.

Sample rate
-----------

The sample path loses no sample while ``clk_sample`` runs below one eighth of the ``clk``
frequency, which is 46.035 MHz or 12.5% above the nominal 40.92 MHz. The limit itself is
excluded because the clock crossing can delay a sample by a cycle, and the core recovers that
cycle only while samples arrive more than 8 cycles apart on average. There is no lower limit, and
a slow or stopped sample clock only delivers fewer samples. Every unit behind the FIFOs accepts a
sample every 8 cycles, as the table shows.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Unit
     - Rate at one sample every 8 cycles
   * - Front end (``bbp_fe``)
     - DC removal needs 3 cycles from one sample to the next, and blanking, AGC and
       requantization take a sample every cycle. Each notch filter needs exactly 8 cycles from
       one sample to the next, because its shared multiplier prepares the terms for the next
       sample in the 6 cycles after an update. A bound assertion checks that the terms are ready
       when the next sample arrives.
   * - Ring writer
     - A word is written every 48 cycles instead of every 54, and a finished word still waits at
       most 2 cycles for the RAM port.
   * - Time base, latch and PPS (``bbp_meas``)
     - They count ``fe_in.valid`` strobes and take one every cycle. ``MARK_PHASE`` then reaches
       at most 7, and a PPS ``FINE`` delay of 8 places the edge in the cycle in which the next
       sample arrives.
   * - Acquisition capture
     - It takes one sample per cycle.
   * - Scheduler
     - Eight rounds need 8 x 4,092 replay cycles plus the round overhead, about 34,140 cycles
       a block at full load with the overhead measured by the capacity test. A block lasts
       4,092 x ``clk`` / ``clk_sample`` cycles, which is 36,828 at the nominal rate and 32,736
       at the limit. Above roughly 7.9% fast the scheduler falls behind the writer and coasts
       rounds as described in `Overrun and coasting`_, and no sample is lost.

A faster sample clock fills the FIFOs. The core then pops every 8 cycles, and a sample that
meets full FIFOs is dropped on every band as an overflow (see `Breaks in the sample stream`_).
The samples that do arrive reach the ring at the highest rate, so the scheduler coasts rounds as
above. While breaks follow each other within a few samples, ``SP_RESTART_SAMPLE`` can change as
you read it and is then not reliable.

Front-end arithmetic
--------------------

Each band has one DC estimate per component, kept in a signed 22-bit accumulator *D* with 16
fractional bits (units of 2\ :sup:`-16` input LSB). Both are zero after a core reset. For every
popped sample of an enabled band, the I and Q components are processed alike. With *x* the 4-bit
two's complement input (-8 to 7), *k* the band's ``DC_SHIFT``, *T1*, *T2* and *T3* its
thresholds, and ``>>`` an arithmetic shift right (rounding toward minus infinity):

.. code-block:: text

   y = 16*x - ((D + 2048) >> 12)
   if k == 0:  D = 0
   else:       D = D + ((65536*x - D) >> k)
   v = output of the notch filters for the input y
   L = (|v| >= T1) + (|v| >= T2) + (|v| >= T3)
   out = -L if v < 0 else L

The DC-free value *y* has 4 fractional bits and uses the estimate from before the update. Its
magnitude never exceeds 240. The notch filters (next section) take *y* of I and Q as one complex
value, and *v* is their output in the same units. With both filters disabled, *v* = *y*. The
output is a 3-bit two's complement value from -3 to +3, and the thresholds are unsigned 8-bit
values in units of 1/16 LSB. The levels simply count the
thresholds reached, so thresholds out of order still give a defined result. The time constant
of the DC estimate is about 2\ :sup:`k` samples, and ``DC_SHIFT`` = 0 turns DC removal off.

A disabled band delivers 0 for I and Q and leaves its DC estimate unchanged.

Notch filters
-------------

Each band has two adaptive complex notch filters in cascade between DC removal and
requantization. Notch 0 filters the DC-free value *y* = *y*\ :sub:`I` + j\ *y*\ :sub:`Q`, notch 1
filters the output of notch 0, and the output of notch 1 is requantized. Both filters are
disabled after reset, and a disabled filter passes its input unchanged.

A filter places a zero *z* at the estimated jammer frequency and a pole at (1 - 2\ :sup:`-s`)\ *z*
just inside it, where *s* is ``POLE_SHIFT``. Without rounding, input *X* and output *Y* are
related by

.. code-block:: text

   Y[n] = X[n] - 2^-s * z * F[n-1]
   F[n] = Y[n] + z * F[n-1]

The zero follows the jammer by a sign-sign gradient step that reduces \|\ *Y*\ \|\ :sup:`2`.
Once it has settled, its angle gives the jammer frequency relative to the band centre as
*f* = 40.92 MHz · atan2(*z*\ :sub:`im`, *z*\ :sub:`re`) / 2π. The rejected band is about
40.92 MHz · 2\ :sup:`-s` / π wide (407 kHz at the reset value *s* = 5).

Arithmetic
~~~~~~~~~~

Every value is an integer. *X* and *Y* are in units of 1/16 LSB like *y*, and *m* is
``STEP_SHIFT``.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - State
     - Format
     - Reset
   * - Zero *z*\ :sub:`re`, *z*\ :sub:`im`
     - Signed 16 bits each, 14 fractional bits (16384 is 1.0)
     - 0
   * - Pole state *F*\ :sub:`I`, *F*\ :sub:`Q`
     - Signed 16 bits each, units of 1/16 LSB
     - 0
   * - Lock count *N*
     - Unsigned 12 bits
     - 0
   * - Lock sums *S*\ :sub:`in`, *S*\ :sub:`out`
     - Unsigned 23 bits each
     - 0
   * - ``LOCK``
     - 1 bit
     - 0

For every sample of an enabled band that is not blanked, an enabled filter takes *X* and
computes, in this order:

.. code-block:: text

   A   = zre*FI - zim*FQ
   B   = zre*FQ + zim*FI
   PI  = (A + 2^13) >> 14                   PQ  = (B + 2^13) >> 14
   CI  = (A + 2^(13+s)) >> (14+s)           CQ  = (B + 2^(13+s)) >> (14+s)
   YI  = sat(XI - CI, 10)                   YQ  = sat(XQ - CQ, 10)
   if m <= 13:
       dre = sgn(YI)*sgn(FI) + sgn(YQ)*sgn(FQ)
       dim = sgn(YQ)*sgn(FI) - sgn(YI)*sgn(FQ)
       zre = sat(zre + dre * 2^(13-m), 16)
       zim = sat(zim + dim * 2^(13-m), 16)
   FI  = sat(YI + PI, 16)                   FQ  = sat(YQ + PQ, 16)
   Sin = Sin + |XI| + |XQ|
   Sout = Sout + |YI| + |YQ|
   N   = N + 1
   if N == 4096:
       LOCK = Sout < Sin - (Sin >> 2)
       N = 0, Sin = 0, Sout = 0

Here ``>>`` is an arithmetic shift right, *A*, *B* and the intermediate sums are exact,
sat(*v*, *w*) clamps *v* to the *w*-bit two's complement range (-512 to 511 for 10 bits), and
sgn returns -1, 0 or +1. The zero update uses the pole state from before the sample, the same
one that forms *A* and *B*. The input of notch 1 is the output *Y* of notch 0, whether notch 0
is enabled or not.

Note that the sums compare amplitudes, not powers. ``LOCK`` is set for the next 4,096 updates
when the filter removed more than a quarter of the input amplitude in the last 4,096, which
takes a tone that dominates the input. With wideband input alone the zero shrinks toward
the origin, the filter output equals its input almost everywhere, and ``LOCK`` stays clear.

Control
~~~~~~~

The step moves each part of *z* by at most 2\ :sup:`14-m` per sample, so a part needs at least
2\ :sup:`m` samples to change by 1.0 (25 µs at the reset value *m* = 10). A smaller *m* follows
a moving jammer faster but leaves more jitter on the zero, and *m* of 14 or 15 freezes it. A
larger *s* gives a narrower notch that removes less of the wanted signal, but *F* grows by up to
2\ :sup:`s` at the jammer frequency and saturates beyond 16 bits.
Keep \|\ *z*\ \| at or below 1 when you write it, because the pole lies outside the unit circle
once (1 - 2\ :sup:`-s`)\ \|\ *z*\ \| exceeds 1.

Writing ``BAND_NOTCHn_ZERO`` replaces the zero, byte by byte under the strobes, and the zero then
adapts from the written value. Use it to seed a filter with a known jammer frequency, or, with
*m* of 14 or more, to hold a fixed notch. A read returns the current zero.

A disabled filter holds *F*, *N*, both sums and ``LOCK`` at 0 and keeps its zero, which you can
still read and write. After it is enabled, it starts from *F* = 0 with the zero it holds. A
blanked sample and every sample of a disabled band leave both filters unchanged. The filters add
no latency to the path.

Pulse blanking
--------------

Blanking acts on the raw input of an enabled band. A sample is a hit when ``BLANK_THRESH`` is not
zero and the magnitude of its I or Q input is at least ``BLANK_THRESH``. A hit sample and the
``BLANK_HOLD`` samples that follow it are blanked, and a new hit inside the hold restarts it. A
blanked sample is delivered as 0 for I and Q and keeps its place in the stream, so every channel
still integrates it exactly once. It leaves the DC estimate and both notch filters unchanged and
counts up ``BAND_BLANKED``. The hold count is cleared by a core reset and does not advance while the
band is disabled.

AGC statistics
--------------

Each enabled band gathers statistics over windows of 2\ :sup:`m` delivered samples, where *m*
is ``WINDOW_LOG2`` and values above 20 act as 20. Over a window the front end adds up the raw
power *x*\ :sub:`I`\ :sup:`2` + *x*\ :sub:`Q`\ :sup:`2` of every sample, blanked or not, and
counts the output magnitudes \|out\| of I and Q in four bins (0 to 3), so every sample adds 2 to
the histogram and a blanked sample adds to bin 0. At the last sample of a window the totals are
copied to ``BAND_AGC_POWER`` and ``BAND_AGC_HIST0`` to ``BAND_AGC_HIST3``, ``BAND_AGC_WINDOWS``
counts up, and a new window starts. A window ends at the first sample at which it holds at least
2\ :sup:`m` samples, so a smaller *m* written during a window ends that window at its next
sample. A disabled band holds its open window, which continues when the band is enabled again.
The copies change together in one cycle. To read a consistent set, read ``BAND_AGC_WINDOWS``
before and after the other registers and repeat if it changed.

Configuration changes
---------------------

A configuration write applies in full to every sample popped after the cycle in which the
write is acknowledged. A sample popped up to 5 cycles before the acknowledgement can mix old and
new settings. The notch registers take longer, because each filter prepares the terms for the
next sample in the cycles after the previous one. A write to ``BAND_NOTCHn_CTRL`` or
``BAND_NOTCHn_ZERO`` applies in full to every sample popped at least 5 cycles after the
acknowledgement, and a sample popped from 4 cycles before to 4 cycles after it can mix old and
new values. If the write lands in the same cycle as an update of the zero, the written value
wins. Change a band's settings while it is disabled, or while ``clk_sample`` is stopped, when you
need every sample to be exact.

Breaks in the sample stream
---------------------------

A break is any loss of samples between two delivered samples. The first sample delivered after a
break carries ``fe_out.discontinuity``. In the cycle after that strobe ``irq_disc`` is high for one
cycle (interrupt cause ``IRQ_SAMPLE_DISC``, see `Interrupts`_), the ``DISCONTINUITY`` status bit is
set, ``SP_DISCONTINUITIES`` counts up and ``SP_RESTART_INDEX`` takes the time index of the flagged
sample. ``SP_RESTART_SAMPLE`` holds its sample number. The time base does not jump at a break. It
keeps counting delivered samples, and the lost samples are simply not counted.

A break has one of three causes.

Overflow
   When the FIFOs are full at a ``clk_sample`` edge, the captured sample is dropped on every band.
   This happens only when the sample clock runs faster than one eighth of ``clk``. The next sample
   written carries an overflow mark. When it is popped, the ``OVERFLOW`` status bit is set and
   ``SP_OVERFLOWS`` counts up. It is then delivered with the discontinuity flag as above.

Sample-domain reset
   While ``rst_sample_n`` is low no sample is written. The reset empties every band FIFO,
   including samples written before it that the core has not yet popped. The core keeps running
   and delivers nothing until samples arrive again. The first sample after the reset is flagged,
   and it is sample 1 for any reset length and any phase of the two clocks, because the sample
   captured in the first edge after the reset is written in the next one. ``SP_RESTART_SAMPLE``
   reports the number as well.

Core reset
   While ``rst_n`` is low the unit does not answer the register bus, delivers nothing, and every
   register returns to its reset value. The FIFOs are emptied and the write side refuses samples
   from the first ``clk_sample`` edge after ``rst_n`` falls. A sample written before that first
   edge is discarded. The block's core reset ends at the second ``clk`` edge after ``rst_n`` rises,
   and the write side takes samples again from the third ``clk_sample`` edge after that. The first
   sample delivered is therefore the one captured at the second ``clk_sample`` edge after the end
   of the core reset, or sample 1 of a sample-domain reset that ends later. It has time index 0 and
   carries no discontinuity flag, because the time base starts there. ``SP_RESTART_SAMPLE`` gives
   its sample number.

   This holds when a sample-domain reset comes with the core reset or ends before that first
   sample is delivered. The first sample delivered after a core reset is never flagged, does not
   count in ``SP_DISCONTINUITIES`` and sets no status or interrupt bit. A sample-domain reset that
   ends after it flags the next sample delivered, as above.

Two breaks with no sample delivered between them produce one flag.

FIFO resets
-----------

``bbp_afifo`` has a synchronous reset per side, and a reset of either side resets both. Each
side's reset reaches the other side through a reset synchronizer, which asserts at once and
releases two edges of the other clock after the reset ends, so it takes effect at the other side's
next edge. The read side also stays in reset until two of its own edges after the write side has
left reset. The write side's copy of the read pointer stays at zero until two of its own edges
after the read side has left reset, because a write reset alone clears the read pointer only at
the next read edge. Both pointers and both pointer synchronizers therefore restart at zero, the
write side first, and no pointer ever moves by more than one step. The FIFO is empty after any
reset, of any length, on either side. The write side refuses writes (``wbusy`` high) while it is
in reset.

Ring
----

Each band has one ring of 2,048 words of 39 bits in a one-port RAM (``bbp_ram_sp``). Six
consecutive samples form a word, sample *p* of the word in bits 6\ *p*\ +5 to 6\ *p* as I in the
upper three bits and Q in the lower three. Bits 38 to 36 hold the word's break mark. A block of
4,092 samples fills 682 words. Block numbers count from 0 at core reset, and block *b* contains
the samples with time indices 4,092\ *b* to 4,092\ *b* + 4,091. Block *b* is stored in slot
*b* mod 3 at word addresses 682·(*b* mod 3) to 682·(*b* mod 3) + 681.

Block numbers are 32 bits wide. Block 2\ :sup:`32` comes about 4.97 days after a core reset at
40.92 Msps, and from then on the slices' boundary times and latch matches no longer follow the
64-bit time base, so dump records carry wrong boundary times and measurement sets lose their
channel entries. Reset the core before that time. A wider block number is not built.

The writer writes a word every 6 samples, which is every 54 cycles at the nominal rate and never
more often than every 48 cycles. The replay reads one word every 6 cycles. Replay reads take the
port first, and a finished word waits at most 2 cycles for it.

The break mark records which samples of the word arrived with ``fe_in.discontinuity``. Every
band's word carries the same mark.

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Mark
     - Breaks in the word
     - Samples replayed with ``replay.discontinuity``
   * - 0
     - none
     - none
   * - 1 to 6
     - exactly one, on sample *p* = mark - 1
     - sample *p*
   * - 7
     - two or more
     - all six samples of the word

Every break is therefore replayed, in every round, and an integration that holds a break is
always flagged. A word with two or more breaks is marked as a whole because 3 bits cannot name
their positions, so a channel can see the flag up to 5 samples before or after such a break.
This needs two breaks within 6 samples of each other, which the sample path produces only
beyond its rate limit or with sample-domain resets that come close together.

``replay.writer_block`` is the block that the writer is filling. It counts up when the word
holding position 4,091 of a block reaches the RAM, within 4 cycles of that sample's
``fe_in.valid`` strobe and before the next strobe. ``replay.blocks_complete`` is the number of
blocks whose last word is in the RAM, which is always equal to ``writer_block``.

Replay
------

A replay is requested by holding ``replay.start`` high for one cycle with ``replay.block`` while
``replay.busy`` is low. A start while ``busy`` is high is ignored. If the start is in cycle *S*,
``busy`` is high from cycle *S* + 1, and the 4,092 samples of the block appear in cycles *S* + 5
to *S* + 4,096, one per cycle with no gap, on every band in the same cycle. ``replay.pos`` runs
from 0 to 4,091 and ``replay.last`` is high with position 4,091. ``busy`` falls in cycle
*S* + 4,097, and a new start in that cycle is accepted.

The replay of block *k* returns block *k* only if *k* is less than ``blocks_complete`` in the start
cycle and ``writer_block`` - *k* is at most 2 two cycles before it. A writer that has just entered
the slot needs six more samples before it writes the slot's first word, so the start may lag the
check by those two cycles. The ring does not check this, so the scheduler must. Once such a replay
has started it stays ahead of the writer, even if the writer enters the block's slot during it. A
replay started later would return samples of a newer block, and the bound checker flags the start as
an error.

A replay raises ``replay.discontinuity`` on the samples that each word's break mark names, in
the cycle in which it streams them.

A core reset returns ``writer_block`` and ``blocks_complete`` to 0, drops a partly written word and
ends a replay in progress without ``last``. The RAM is not cleared, and the writer starts again at
slot 0 with the first sample delivered after the reset.

Registers
---------

The front end answers the register region at ``REG_BAND_BASE``. Band *b* has a page at offset
0x100·\ *b*, and the sample-path page is at offset 0xF00. The register bus is acknowledged one cycle
after the request. An offset that is not listed, or a page of a band that is not built, answers
SLVERR. Writes to read-only registers are ignored and answered without error. Byte strobes apply to
every writable field. Bits outside the listed fields read as 0. The reset values below are those
of a core reset. A sample-domain reset alone resets only ``SP_RESTART_SAMPLE``, and the status and
counters record it as a break when the next sample is delivered.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 12 46

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x100·b + 0x00
     - ``BAND_CTRL``
     - RW
     - 0x0000_0A01
     - [0] ``ENABLE``. [11:8] ``DC_SHIFT`` (*k*).
   * - 0x100·b + 0x04
     - ``BAND_THRESH``
     - RW
     - 0x0028_1808
     - [7:0] *T1*. [15:8] *T2*. [23:16] *T3*.
   * - 0x100·b + 0x08
     - ``BAND_DC_I``
     - RO
     - 0
     - DC estimate *D* of I, sign-extended to 32 bits.
   * - 0x100·b + 0x0C
     - ``BAND_DC_Q``
     - RO
     - 0
     - DC estimate *D* of Q, sign-extended to 32 bits.
   * - 0x100·b + 0x10
     - ``BAND_BLANK``
     - RW
     - 0
     - [3:0] ``BLANK_THRESH`` (0 turns blanking off). [15:8] ``BLANK_HOLD``.
   * - 0x100·b + 0x14
     - ``BAND_BLANKED``
     - RO
     - 0
     - Blanked samples, modulo 2\ :sup:`32`.
   * - 0x100·b + 0x18
     - ``BAND_AGC_CTRL``
     - RW
     - 0x0000_000C
     - [4:0] ``WINDOW_LOG2`` (*m*).
   * - 0x100·b + 0x1C
     - ``BAND_AGC_POWER``
     - RO
     - 0
     - Raw power of the last complete window.
   * - 0x100·b + 0x20 + 4·j
     - ``BAND_AGC_HISTj``
     - RO
     - 0
     - Output magnitudes equal to *j* (0 to 3) in the last complete window, I and Q together.
   * - 0x100·b + 0x30
     - ``BAND_AGC_WINDOWS``
     - RO
     - 0
     - Complete windows, modulo 2\ :sup:`32`.
   * - 0x100·b + 0x40 + 8·n
     - ``BAND_NOTCHn_CTRL``
     - RW
     - 0x000A_0500
     - [0] ``ENABLE``. [10:8] ``POLE_SHIFT`` (*s*). [19:16] ``STEP_SHIFT`` (*m*). [24] ``LOCK``,
       read only.
   * - 0x100·b + 0x44 + 8·n
     - ``BAND_NOTCHn_ZERO``
     - RW
     - 0
     - [15:0] *z*\ :sub:`re`. [31:16] *z*\ :sub:`im`. Reads the current zero of notch *n*.
   * - 0xF00
     - ``SP_STATUS``
     - W1C
     - 0
     - [0] ``OVERFLOW``. [1] ``DISCONTINUITY``. Writing 1 clears a bit. A new event in the same
       cycle as the clear wins.
   * - 0xF04
     - ``SP_OVERFLOWS``
     - RO
     - 0
     - Breaks caused by an overflow, modulo 2\ :sup:`32`.
   * - 0xF08
     - ``SP_DISCONTINUITIES``
     - RO
     - 0
     - Samples delivered with the discontinuity flag, modulo 2\ :sup:`32`.
   * - 0xF0C
     - ``SP_SAMPLES``
     - RO
     - 0
     - Samples delivered since core reset, modulo 2\ :sup:`32`.
   * - 0xF10
     - ``SP_CONFIG``
     - RO
     - build
     - [1:0] number of built bands.
   * - 0xF14
     - ``SP_RESTART_SAMPLE``
     - RO
     - 0
     - Sample number of the first sample delivered after the last break or core reset, modulo
       2\ :sup:`32`. Read it after the flag or the first sample has been delivered. A
       sample-domain reset sets it to 0 at the next ``clk_sample`` edge, and it stays 0 until the
       first sample after the reset is written.
   * - 0xF18
     - ``SP_RESTART_INDEX``
     - RO
     - 0
     - Time index of the last sample delivered with the discontinuity flag, modulo 2\ :sup:`32`.

Checks and tests
----------------

The bound checkers ``bbp_afifo_sva``, ``bbp_frontend_sva`` and ``bbp_ring_sva`` assert that no
FIFO is written when full or read when empty, that all bands are popped and delivered together
and pops are at least 8 cycles apart, that each notch filter has its terms ready before the next
sample reaches it, that replay requests meet the rule above, that no replay reads a word after
the writer has overwritten it, that every band reads back the same break mark, and that every
replay stream starts 5 cycles after its start, runs in order without a gap and ends with ``last``
on position 4,091. ``bbp_afifo_sva`` also counts the words written and read since the latest
restart. It asserts that a read never passes the writes (``a_read_written``), that the FIFO never
holds more than its depth (``a_write_room``), and that a followed word, taken at the first write
after the previous one has been read, comes out at its own place with its own data
(``a_read_order``).

``make formal`` proves the band FIFO unbounded (PDR) on two entries, the smallest size at which
the pointers wrap, with free clocks and the synchronizers as two-edge delays. The solver picks
two words freely and every other word carries the same value, which stands for every pair of
words because the FIFO never looks at its data.

.. list-table::
   :header-rows: 1
   :widths: 15 30 55

   * - Task
     - Resets
     - Properties
   * - ``afifo order``
     - both sides released after power-up and never reset again
     - Every word read was written and is read once, in the order written, and none is lost.
       No word is written while the FIFO holds two.
   * - ``afifo resets``
     - either side asserted at any edge, for any length, alone or together
     - Every word read was written and is read once, in the order written. A word is lost only
       if a reset of either side comes after it is written, and such a word is never read.

Their cover tasks run to a depth of 48 steps, which is the longest sequence (the sixth read,
after the read pointer has wrapped) with both clocks rising together. They reach a full FIFO, that
read, each reset synchronizer half released, a write in the first write cycle after a reset,
writes while the read side is still in reset (one of them while it still holds its pointer from
before a write reset), and a word read after an earlier one was lost to a reset.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Testbench
     - What it shows
   * - ``tb_afifo``
     - Every word read was written, in order, and a word is lost only if it was written before
       the latest restart. Covers unrelated clocks in both ratios, a full FIFO, resets of each
       side alone and together in mid-traffic, and one-cycle resets.
   * - ``tb_lib``
     - The reset synchronizer asserts without a clock and releases on the second edge, the level
       synchronizer has two edges of latency and its reset value, and both RAM wrappers read
       first and hold their output, against a model under random traffic. The 1R1W wrapper
       writes only the bits set in its write mask.
   * - ``tb_ram_macro``
     - The 1R1W wrapper used for synthesis, built on simulation models of its fakeregfile
       macros, reads first, holds its output and writes only the masked bits, against a model
       under random traffic. It is run in flops and on each of the three macro shapes, with
       tilings of two rows and of padded columns.
   * - ``tb_frontend``
     - Every band output matches a behavioural model of the arithmetic above, bit for bit, under
       several configurations, a disabled band and pulse blanking with and without hold. The DC
       estimates, blanking counts and AGC statistics read back equal to the model.
       Sample-domain resets at every phase of the 9-cycle pattern (with sample periods of 9 to 17
       cycles), and core resets in mid-traffic each give the flags, counters, interrupts and
       restart registers given above, with the bands still aligned. A sample clock at 8.02
       cycles per sample loses nothing over 16,000 samples and brings deliveries down to 8
       cycles apart, and one at 7.9 cycles per sample overflows, with every overflow flagged
       and counted. The register bus
       answers in the first cycle after a core reset. ``tb_frontend_one`` runs the same test on
       a one-band build.
   * - ``tb_notch``
     - Every band output of a three-band build matches a behavioural model of the notch
       arithmetic, bit for bit, and the zeros and lock bits read back equal to the model. The
       sample clock runs at 8.02 cycles per sample, so most samples are popped 8 cycles apart. The
       jammers are fixed tones with and without noise, a sweeping tone, a hopping tone and two
       tones at once, mixed (except in the noise-free case) with a wideband sequence of ±1 LSB
       chips. Seeded and frozen zeros, pole shifts 0 and 3 to 7, blanking, disabling and
       enabling the filters, and a core reset are covered too. Over the second half of each
       phase the test requires the jammer tone in the output to fall by at least 20 dB against
       the same input with the filters disabled, the correlation with the chips to lose at most
       1 dB against the jammer-free input without filters, the output power without a jammer to
       change by at most 0.5 dB, and every settled zero to lie within 0.002 cycles per sample of
       its jammer.
   * - ``tb_ring``
     - Eight replays of every block return the written samples with the stated latency and break
       flags, while the writer takes a sample every 8 cycles with a few gaps of 9 and 10. The
       breaks include three in one block, each seen in its own integration window, two and three
       in one word, and breaks on the first and last sample of a word and of a block. Blocks two
       behind the writer replay correctly, one started
       just before the writer enters its slot still returns the old block, and blocks three behind
       are seen as overrun from ``writer_block``. A core reset in mid-replay leaves the ring idle,
       and writing resumes in the first cycle after it.

The table below gives the figures measured by ``tb_notch`` (seeds 0x0A0F0101 to 0x0A0F0303),
with the filters at the reset step shift or close to it. The values depend on the sample clock
only through where each phase starts in the noise sequence. Frequencies are in cycles per sample
and amplitudes in LSB of the 4-bit input. Every phase runs for 16,000 samples, except the
frozen seed with 8,000.

.. list-table::
   :header-rows: 1
   :widths: 22 30 12 18 18

   * - Case
     - Jammer
     - Noise σ
     - Tone reduction
     - Wideband loss
   * - Fixed, no noise
     - 0.05, amplitude 5
     - 0
     - output 0
     - no signal
   * - Fixed
     - -0.17, amplitude 5
     - 2.0
     - 38.1 dB
     - 0.16 dB
   * - Fixed
     - 0.31, amplitude 4
     - 1.5
     - 35.2 dB
     - 0.08 dB
   * - Sweep
     - from 0.02, rising by 4·10\ :sup:`-6` per sample
     - 1.0
     - 36.7 dB
     - -0.04 dB
   * - Hop
     - -0.17 to 0.23, amplitude 5
     - 2.0
     - 42.3 dB
     - 0.21 dB
   * - Two tones
     - 0.11 at 4 and -0.27 at 3
     - 1.5
     - 30.5 and 34.7 dB
     - 0.31 dB
   * - No jammer
     - none
     - 1.5 to 2.5
     - none
     - 0.00 dB
   * - Frozen seed, *s* = 7
     - 0.13, amplitude 5
     - 1.5
     - 41.6 dB
     - not measured

Scheduling
==========

The scheduler (``bbp_sched``) replays every block of samples in eight rounds, and all slices run
each round in lockstep. Channel ``c`` runs on slice ``c / 8`` in round ``c % 8``, so a round
serves one channel per slice. Before each round the scheduler reads the channel configuration,
the replica profile and the shadow entry of every channel in that round and hands them to the
slices. It also decides which channels start, stop or coast. The scheduler never stalls the
sample stream. When the ring writer is about to overwrite a block that a round still needs, that
round coasts instead.

``bbp_sched`` holds the round sequencer, the start, stop and coast decisions and the state of
every channel. Its registers and counters are placed in ``bbp_sched_regs``, and the shadow and
configuration RAMs in ``bbp_sched_store``. Configuration accesses from the register bus pass
between the two through ``bbp_sched_cfg_if``.

Rounds
------

You enable the scheduler with ``CTRL.enable``. Block ``k`` is replayed once
``replay.blocks_complete - k`` is not 0 and the rounds of block ``k - 1`` have ended. The
scheduler's block never runs ahead of the ring, so the difference is taken as an unsigned 32-bit
number. Clearing ``CTRL.enable`` takes effect after the current block's round 7. The scheduler
looks at ``enable`` only between blocks, so clearing it and setting it again before then changes
nothing.

While the scheduler is disabled and idle, it runs no round. If no channel is running or waiting to
start and no measurement latch is armed (``latch.armed`` through ``bbp_latch_if.sched``), it
follows the ring, and once enabled it waits for the block that was being written when enable was
set. Otherwise it keeps the first block it has not run, which ``BLOCK`` shows, and once enabled it
runs every block from there in order. The rounds of a block whose slot the writer has entered
coast (see `Overrun and coasting`_), and the others are replayed. After such a pause you see the
following:

* Every running channel has advanced over its coasted rounds as over any coasted block (see
  `Coasting`_) and has integrated the replayed ones. Its dumps with a boundary in a block over
  which it coasted and the integration open after that block carry ``flags.overrun``, and its
  carrier phase follows the sample stream. A pause that ends before the writer enters a kept
  block's slot coasts nothing.
* A latch whose block fell in the pause is completed from that block's rounds (the snapshot of a
  channel whose round coasted has ``overrun`` set), and arming goes on. If the set is completed
  less than two blocks before the next latch block, that arm is late (see `Measurements, time
  base and PPS`_).
* Each coasted round pulses ``irq_overrun``, sets ``STATUS.overrun`` and counts in
  ``OVERRUN_ROUNDS``, and each block with a coasted round counts in ``COASTED_BLOCKS``. No idle
  time is counted while the scheduler is disabled.

Every round, coasted ones included, stays within the overhead limit of 506 cycles (see
`Counters`_), so a coasted block and the idle cycle after it take at most 4,049 cycles, while the
writer needs at least 32,736 cycles for a block. The scheduler therefore makes up a pause of N
blocks within N / 7 block times, and the sample stream is never stalled. The unsigned distance
wraps only after 2\ :sup:`32` blocks, beyond the time at which you must reset the core (see
`Ring`_).

Each round runs through these steps:

#. Snapshot, ``NUM_SLICES`` + 2 cycles (6 in the small build, 18 in the large one). The shadow
   and configuration RAMs hold one entry per channel, and the scheduler reads the entries of the
   round's channels one slice per cycle. It then looks up the replica profiles and makes the
   start, stop and coast decisions. ``shadow.ready`` is low during these cycles.
#. Restore. ``round.restore`` rises and stays high until every slice has raised ``ready`` at least
   once. A slice can hold ``ready`` high or pulse it, because the scheduler remembers it.
#. Run. In the cycle after the last ``ready`` is seen, ``round.run`` and ``replay.start`` pulse
   together for one cycle. A coasted round pulses ``run`` without ``replay.start``.
#. Save. The round ends in the cycle in which the scheduler has seen the replay's ``last``
   sample (not needed in a coasted round) and a ``saved`` pulse from every slice. A ``saved``
   pulse is counted from the cycle after ``run``.

The snapshot of the next round starts in the cycle after the round ends, so its restore rises
``NUM_SLICES`` + 3 cycles after that end. After round 7 the scheduler spends exactly one idle cycle
and then starts the snapshot of the next block's round 0, if the scheduler is enabled and that block
is complete. Otherwise it stays idle until both hold. ``replay.block`` carries the round's block
from the snapshot on.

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
     - the round coasts, and it can rise as late as the ``run`` cycle. It is raised for every
       slice together, so that a slice without a channel also ends the round without samples
   * - ``cfg[s]``, ``profile[s]``, ``shadow[s]``
     - configuration, replica profile and shadow entry of channel ``8 s + round``

Every field is stable from the rise of ``restore`` until the round ends, except that ``coast``
can rise in the ``run`` cycle. The fields change only during the snapshot of the next round,
while ``restore`` is low. Every field, ``coast`` included, depends only on the scheduler's
registers and never on its inputs in the same cycle. ``start[s]`` is always
accompanied by ``active[s]``. A slice that has no channel in the round must still raise ``ready``
and pulse ``saved``.

Starting and stopping channels
------------------------------

Only the loop engine writes shadow entries. It offers ``channel`` and ``entry`` on
``bbp_shadow_if`` with ``valid`` and holds them until the cycle in which ``ready`` is high. An
entry for a channel beyond the build is accepted and dropped. `Tracking slice`_ gives the units
of each field.

.. list-table:: Shadow entry
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``kind``
     - 2
     - ``SH_NONE`` 0, ``SH_START`` 1, ``SH_UPDATE`` 2, ``SH_STOP`` 3
   * - ``seq``, ``gen``
     - 8, 4
     - sequence number and channel generation
   * - ``start_block``
     - 32
     - block in which a start takes effect
   * - ``code_chip``, ``code_frac``
     - 14, 48
     - prompt code phase at the start sample
   * - ``ovl_set``, ``ovl_index``
     - 1, 11
     - overlay index to set
   * - ``carr_fcw``
     - 48, signed
     - carrier word
   * - ``code_rate_int``, ``code_rate_rem``
     - 48, 12
     - code rate ``q`` and ``r``
   * - ``code_block_int``, ``code_block_rem``
     - 60, 12
     - code advance over one block

The kind of each accepted entry updates the channel's own state as shown below. At a restore, the
shadow entry in the RAM is passed to the slice in every case. The slice applies it at the
channel's next boundary when its sequence number differs from the last applied one.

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
     - ``start`` and ``active`` are asserted and the channel runs from this block on, and a
       waiting stop is dropped
   * - start waiting, ``d`` negative
     - the start keeps waiting
   * - start waiting, ``d`` positive
     - the start is refused: the channel's start-late bit and ``STATUS.start_late`` are set,
       ``irq_start_late`` pulses, and the channel keeps its previous state, except that a waiting
       stop still stops it
   * - stop waiting, channel running, no start now
     - ``stop`` is asserted, ``active`` is low and the channel stops
   * - otherwise
     - ``active`` shows whether the channel runs

``irq_start_late`` (interrupt cause ``IRQ_START_LATE``) pulses once per round in which at least one
start is refused. A stop that meets a channel that is not running is dropped. A start that becomes
due in a coasted round is asserted together with ``coast``. If you want to start a running channel
again, stop it first, because a refused start leaves the old channel running.

Shadow entries that meet a restore
----------------------------------

``shadow.ready`` is low during the snapshot cycles of each round, and the loop holds its
entry until it is accepted. An entry accepted before the cycle in which ``round.restore`` rises
is delivered at that restore. An entry accepted in that cycle or later is delivered at the
channel's next restore, one block later. No write is lost, and a later write to the same channel
replaces an earlier one that has not been restored yet. The same rule holds for the start and stop
state, because it is updated in the cycle the entry is accepted.

Overrun and coasting
--------------------

The ring holds three blocks. A round may replay block ``k`` only while the writer has not entered
block ``k``'s slot, that is while ``replay.writer_block - k`` is less than 3. The scheduler
compares ``writer_block`` with the round's block in every cycle and registers the result. It uses
the registered result in the last snapshot cycle and again in the last restore cycle, so the
replay starts at most two cycles after the ``writer_block`` it was checked against. This is safe
because the writer needs six more samples, about 50 cycles, before it writes the first word of the
slot, and the replay reads that word within 5 cycles of its start.

* When the slot had been entered by the cycle before the last snapshot cycle, ``coast`` is shown
  at the restore for every slice.
* When the writer enters the slot during the restore, up to the third cycle before ``run``,
  ``coast`` rises for every slice in the ``run`` cycle and ``replay.start`` stays low.
* When the writer enters the slot in the last two cycles before ``run``, the round replays the
  block. The replay stays ahead of the writer.

In both cases the round coasts, so its slices advance their channels over the block without samples,
``irq_overrun`` (interrupt cause ``IRQ_RING_OVERRUN``) pulses for one cycle and ``STATUS.overrun``
is set. Rounds of the same block that have already run keep their results. A coasted round takes
only the slices' restore and save time, so the scheduler catches up with the writer after a few
rounds. A sample clock more than about 7.9% fast makes rounds coast regularly (see `Sample rate`_).

Configuration changes
---------------------

The channel configuration and the replica profiles are read in the snapshot. A register write
acknowledged before the cycle in which ``round.restore`` rises is seen at that restore, and one
acknowledged later is seen at the channel's next restore. Host accesses to the configuration RAM
wait while a snapshot reads it, for at most ``NUM_SLICES`` + 2 cycles. You should change a channel's
configuration only while it is stopped, and a profile only while no running channel names it,
because the slice takes both at every restore.

Counters
--------

A round occupies the slices from the first cycle of its snapshot to the cycle in which it ends.
Overhead is every cycle of a round in which ``replay.valid`` is low. It includes the snapshot,
restore, code prefetch, priming, pipeline fill and drain, and the save. Idle time is every cycle
in which the scheduler is enabled and no round is in progress. Both counters are 64 bits wide, so
you read the low word first, which latches the high word, and then the high word. The two counters
share one holding register, so do not read the other counter between the two words of one.

The overhead target is 11% of slice cycles, which is 4,051 cycles per block or 506 cycles per
round. ``MAX_OVERHEAD`` holds the largest overhead of any single round.

Reset
-----

``rst_n`` clears the sequencer, the counters, the profiles and the state of every channel, so no
channel runs after a core reset until it is started again. The configuration and shadow RAMs keep
their contents and have no reset value, so a channel's configuration reads back undefined until you
write it. Write every configuration register of a channel before you start it. ``shadow.ready`` is
low while the scheduler is in reset and in the first cycle after it, and the register bus is not
acknowledged during reset.

Registers
---------

Writes must carry all four byte strobes. A partial write answers SLVERR and changes nothing, as does
any offset not listed below. A write to a read-only register is ignored and answered without error.
Apart from ``BUILD``, the registers of the scheduler region and ``CHAN_STATE`` read 0 after reset.
The ``CFG_*`` registers are held in the configuration RAM, which a reset does not clear, so they
have no reset value.

.. list-table:: Scheduler region (``REG_SCHED_BASE`` = 0x03000)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``CTRL``
     - RW
     - [0] ``enable``; [1] ``clear``, write 1 to clear every counter and ``MAX_OVERHEAD``
       (reads 0). Every write also sets ``enable`` from bit 0, so write 0x3 to clear the
       counters of a running scheduler.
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
     - [7:0] ``NUM_SLICES``; [15:8] ``NUM_BANDS`` (note the order, which is the reverse of the
       global ``BUILD`` register)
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
     - rounds ended, 32 bits, wraps
   * - 0x024
     - ``OVERRUN_ROUNDS``
     - RO
     - rounds that coasted because of an overrun, 32 bits, wraps
   * - 0x028
     - ``COASTED_BLOCKS``
     - RO
     - blocks in which at least one round coasted, 32 bits, wraps
   * - 0x02C
     - ``MAX_OVERHEAD``
     - RW
     - [15:0] largest overhead of one round in cycles, saturating at 65,535; any write clears it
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

A register write and a hardware update of the same register in one cycle resolve as follows.
An overrun or a refused start in the cycle of a write that clears its ``STATUS`` bit wins, so the
bit stays set. ``CTRL.clear`` wins over a count in the same cycle. ``MAX_OVERHEAD`` takes the overhead of a
round one cycle after the round ends, so a clear (a write to ``MAX_OVERHEAD`` or ``CTRL.clear``)
in that cycle wins and the round is not counted, while a round that ends in the cycle of the clear
is counted.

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
     - [1:0] ``band``; [13:8] ``slot``; [18:16] ``rep_profile``; [24] ``data_en``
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

A refused start in the cycle of a write that clears the channel's start-late bit wins, so the bit
stays set. A write to ``CFG_SIGNAL`` with a ``band`` outside the build answers SLVERR and changes
nothing. A ``slot`` of 48 to 63 is accepted, and the channel's code fetches then return zero and
set the code store's ``STATUS.address_error``.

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
* the writer jumping ahead during a replay, entering the slot during a restore, and entering it
  after the last slot check, when the replay still runs
* counters and status registers, with blocks of 36,828 cycles and 4,092 samples
* pauses of five and six blocks with channels running (a start and a stop written during the
  pause), with a latch armed and no channel, and with nothing that needs the blocks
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
     - 3.3%
     - 11%

The scheduler itself adds ``NUM_SLICES`` + 3 cycles to every round (the snapshot and the ``run``
cycle), which is 7 cycles in the testbench and 19 in the large build. The rest is
the slices' restore and save time and the ring's latency. The full-load top-level test measures
the overhead with the real slices and their code prefetch.

Code store
==========

The code store (``bbp_code``) holds the spreading codes and overlays that firmware loads. It has
48 slots, and each slot holds a pilot and a data primary code of up to 10,230 chips and an
overlay area of 2,048 bits. Every slice, the acquisition engine and the register window read or
write it one 32-bit word at a time through one round-robin arbiter. The store has a single port,
so every access, whether a fetch or a host access, takes one grant and one RAM cycle.

Slot map
--------

A slot spans 1,024 word addresses, of which the first 704 are stored. Requesters address word
``w`` of slot ``s`` as ``1024 s + w``.

.. list-table:: Words of one slot
   :header-rows: 1

   * - Words
     - Contents
     - Bit order
   * - 0 to 319
     - pilot primary code
     - chip ``n`` is bit ``n % 32`` of word ``n / 32``
   * - 320 to 639
     - data primary code
     - chip ``n`` is bit ``n % 32`` of word ``320 + n / 32``
   * - 640 to 703
     - overlay area (pilot and data secondary codes)
     - overlay bit ``n`` is bit ``n % 32`` of word ``640 + n / 32``
   * - 704 to 1,023
     - not stored
     -

The 33,792 stored words are packed at ``704 s + w`` into 17 banks of 2,048 words of 32 bits, and
each bank is one ``bbp_ram_sp`` that maps to a 2048x39 fakeram macro. Only the addressed bank is
enabled in a cycle.

Fetch port
----------

Requester ``i`` raises ``req[i]`` with ``addr[i]`` and holds both until it sees ``gnt[i]``. The
arbiter picks a request at the earliest in the first cycle in which it is raised, and the RAM
access follows in the next cycle. The grant is registered, so ``gnt[i]`` is high for one cycle, in
the cycle after the pick. The request is still held in that cycle, and the arbiter does not pick
it again. Exactly 2 cycles after the grant cycle (``CODE_RD_LAT``), ``rvalid[i]`` is high for one
cycle and ``rdata`` carries the word. The word is registered after the bank multiplexer, so
``rdata`` comes straight from a flop and can cross the die to every slice in a full cycle. Every
slice and the acquisition engine register ``rvalid`` and ``rdata`` again where they arrive, so
their logic uses the word 3 cycles after the grant and 4 cycles after the pick. A requester can
raise its next request in the cycle after its grant. One requester is therefore picked at most in
every other cycle, and two of its reads can be in flight.

Requester ``i`` is slice ``i`` for ``i < NUM_SLICES``, and requester ``NUM_SLICES`` is the
acquisition engine. The register window is one more port after them, and its pick is its grant.
The arbiter picks at most one port per cycle, and it picks in every cycle in which any port has a
request that is not yet granted. It starts its search at the port after the one picked last, so a
request is picked at most ``NUM_REQ`` cycles after the first cycle in which it is raised and
granted one cycle later. With 17 requesters and the window this is 17 cycles to the pick and 18 to
the grant, far below the 128 cycles in which a slice uses one word of a BPSK(10) code.

A fetch of a word outside the slot map (slot 48 or more, or word 704 or more) is granted as usual,
returns zero and sets ``STATUS.address_error``.

Register window
---------------

You load the codes through the window at ``REG_CODE_WIN_BASE``. Word ``w`` of slot ``s`` is at
byte address ``0x80000 + 0x1000 s + 4 w``. An access to a word outside the slot map answers
SLVERR and is never granted. A write must carry all four byte strobes, because the macros have no
write mask, and a partial write answers SLVERR and changes nothing.

A window access waits for its pick like any requester. A write is acknowledged two cycles after
its pick, when the word is in the RAM, and a read is acknowledged three cycles after its pick with
the word. A window access answers within ``NUM_REQ + 4`` cycles of its request (21 cycles with 17
requesters).

Accesses that meet on one word
------------------------------

The RAM sees the accesses in the order of their picks, one per cycle, so the access picked first
wins. A fetch picked after a window write to the same word returns the new word, even in the very
next cycle. A fetch picked before the write returns the old word, even if its ``rvalid`` comes
after the write's pick. You can therefore rewrite a slot while slices fetch from it, but a channel
that uses the slot can see a mix of old and new words. Stop the channels that use a slot before you
load new codes into it.

Reset
-----

``rst_n`` clears the arbiter, the grants, the read pipeline, the counters and the status. The
arbiter picks nothing while the store is in reset or in the first cycle after it, and reads in
flight when reset is asserted return no ``rvalid``. Because the grant is registered, ``gnt`` can
still show the pick of the last cycle before reset in the first cycle of reset. Every requester is
reset on the same edge and ignores it, and its read returns no ``rvalid``. The RAM keeps its
contents, so you do not need to reload the codes after a core reset. Its contents are undefined at
power-up, so load every slot before a channel or a search uses it.

Registers
---------

.. list-table:: Code store control region (``REG_CODE_CTRL_BASE`` = 0x07000)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``STATUS``
     - RW1C, RO
     - [0] ``address_error``, sticky; [15:8] ``NUM_REQ``, which is ``NUM_SLICES`` + 1 (RO);
       [23:16] slots, 48 (RO)
   * - 0x004
     - ``GRANTS``
     - RW
     - picks of every port, wrapping at 32 bits; any write clears it
   * - 0x008
     - ``MAX_WAIT``
     - RW
     - [7:0] largest wait of any port, in cycles from the first cycle of a request to its pick,
       saturating at 255; any write clears it

Any other offset in the region answers SLVERR. Writes must carry all four byte strobes, and a
partial write answers SLVERR. Every field that is not read-only resets to 0. An address error in
the cycle of a write that clears ``address_error`` wins, so the bit stays set. A write to
``GRANTS`` or ``MAX_WAIT`` wins over a pick in the same cycle, which is then not counted.

Verification
------------

The unit testbench ``dv/units/code/tb_code.sv`` (seed ``0xC0DE5702``, 17 requesters) loads every
stored word through the window and then runs random fetches from all requesters against random
window writes and reads. A behavioural memory in the testbench, updated in pick order, gives the
expected word of every fetch and window read. Four hot words take most of the traffic in one
phase, so fetches are picked just before and just after writes to the same word. The testbench
also checks that no grant shows in the first cycle of a request, the wait bound, the grant and
wait counters, the error responses and a reset in the middle of traffic.

.. list-table:: Results
   :header-rows: 1

   * - Quantity
     - Value
   * - largest wait to the pick, every port requesting back to back
     - 17 cycles
   * - fetches checked against the behavioural memory
     - 115,727
   * - fetches picked within 2 cycles after a write to their word
     - 500
   * - fetches picked within 2 cycles before a write to their word
     - 514

Tracking slice
==============

A tracking slice integrates one channel per replay round, one sample per core cycle. It contains the
round sequencer (``bbp_slice``), the replica generator (``bbp_rep``), one correlator slice
(``bbp_corr``), the context store (``bbp_slice_context``) whose RAM holds the eight channels it
serves, and the output stage (``bbp_slice_output``) that buffers dumps and snapshots. The arithmetic
below is the whole definition of a channel's correlator sums, dumps and snapshots. It has no blocks,
rounds or slices in it, so you can compute every channel continuously from its start sample, and the
slice must give the same numbers bit for bit. Replay shows only in coasted blocks (see `Coasting`_)
and in the choice of the shadow entry that counts at a boundary.

.. list-table::
   :header-rows: 1

   * - Parameter or port
     - Meaning
   * - ``SLICE_INDEX``
     - slice number, also its requester index on ``bbp_code_if``
   * - ``NUM_BANDS``, ``NUM_SLICES``, ``NUM_REQ``
     - sizes of the shared interfaces
   * - ``round`` (``bbp_round_if.slice``)
     - round control, see `Round protocol`_
   * - ``replay`` (``bbp_replay_if.slice``)
     - sample stream of every band
   * - ``code`` (``bbp_code_if.requester``)
     - code and overlay word fetches, one outstanding request per slice
   * - ``dump`` (``bbp_dump_if.slice``)
     - integration dumps
   * - ``latch`` (``bbp_latch_if.slice``)
     - latch time in, snapshots out

Sample index ``n`` is the 64-bit time index of the sample, which all bands share. Block ``k``
holds samples ``4092 k`` to ``4092 k + 4091``. All fixed-point quantities are unsigned unless a table says
signed, and every addition wraps at the width of its result.

Samples
-------

Each band delivers a 3-bit two's complement ``I`` and ``Q`` per sample. The front end produces
values from -3 to +3, and a blanked sample is 0. The slice takes the band named in the channel
configuration and treats -4 like any other value.

Carrier wipe-off
----------------

The carrier NCO holds an 80-bit phase ``P = carr_cycles * 2^48 + carr_frac``, in cycles, which is
also the accumulated delta range. The carrier word ``FCW`` is signed, 48 bits, in units of
``2^-48`` cycle per sample.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Definition
   * - ``P(n)``
     - 80
     - phase used to wipe sample ``n``
   * - ``P(n+1)``
     - 80
     - ``P(n) + FCW(n)``, with ``FCW`` sign-extended to 80 bits
   * - ``FCW(n)``
     - 48, signed
     - carrier word in force at sample ``n`` (it changes only at an applied shadow entry)
   * - ``j``
     - 6
     - table index, ``carr_frac[47:42]`` of ``P(n)``
   * - ``C``, ``S``
     - 6, signed
     - ``COS[j]``, ``SIN[j]`` from the table below
   * - ``WI``
     - 9, signed
     - ``I * C + Q * S``
   * - ``WQ``
     - 9, signed
     - ``Q * C - I * S``

The wipe-off multiplies the sample by ``exp(-j 2 pi P(n))``, so a carrier at ``+FCW`` is brought
to zero frequency. The products are exact and nothing is rounded. The table entries are
``round(31 cos(2 pi (j + 0.5) / 64))`` and ``round(31 sin(2 pi (j + 0.5) / 64))``, listed here in
full because the model must use these integers and not recompute them.

.. list-table::
   :header-rows: 1

   * - j
     - COS
     - SIN
     - j
     - COS
     - SIN
     - j
     - COS
     - SIN
     - j
     - COS
     - SIN
   * - 0
     - 31
     - 2
     - 16
     - -2
     - 31
     - 32
     - -31
     - -2
     - 48
     - 2
     - -31
   * - 1
     - 31
     - 5
     - 17
     - -5
     - 31
     - 33
     - -31
     - -5
     - 49
     - 5
     - -31
   * - 2
     - 30
     - 8
     - 18
     - -8
     - 30
     - 34
     - -30
     - -8
     - 50
     - 8
     - -30
   * - 3
     - 29
     - 10
     - 19
     - -10
     - 29
     - 35
     - -29
     - -10
     - 51
     - 10
     - -29
   * - 4
     - 28
     - 13
     - 20
     - -13
     - 28
     - 36
     - -28
     - -13
     - 52
     - 13
     - -28
   * - 5
     - 27
     - 16
     - 21
     - -16
     - 27
     - 37
     - -27
     - -16
     - 53
     - 16
     - -27
   * - 6
     - 25
     - 18
     - 22
     - -18
     - 25
     - 38
     - -25
     - -18
     - 54
     - 18
     - -25
   * - 7
     - 23
     - 21
     - 23
     - -21
     - 23
     - 39
     - -23
     - -21
     - 55
     - 21
     - -23
   * - 8
     - 21
     - 23
     - 24
     - -23
     - 21
     - 40
     - -21
     - -23
     - 56
     - 23
     - -21
   * - 9
     - 18
     - 25
     - 25
     - -25
     - 18
     - 41
     - -18
     - -25
     - 57
     - 25
     - -18
   * - 10
     - 16
     - 27
     - 26
     - -27
     - 16
     - 42
     - -16
     - -27
     - 58
     - 27
     - -16
   * - 11
     - 13
     - 28
     - 27
     - -28
     - 13
     - 43
     - -13
     - -28
     - 59
     - 28
     - -13
   * - 12
     - 10
     - 29
     - 28
     - -29
     - 10
     - 44
     - -10
     - -29
     - 60
     - 29
     - -10
   * - 13
     - 8
     - 30
     - 29
     - -30
     - 8
     - 45
     - -8
     - -30
     - 61
     - 30
     - -8
   * - 14
     - 5
     - 31
     - 30
     - -31
     - 5
     - 46
     - -5
     - -31
     - 62
     - 31
     - -5
   * - 15
     - 2
     - 31
     - 31
     - -31
     - 2
     - 47
     - -2
     - -31
     - 63
     - 31
     - -2

Code NCO
--------

The code NCO runs at the very-early tap. Its state at step ``m`` is written ``S(m)`` and is the
code phase of the very-early replica at sample ``m``. A tap that lies ``d`` samples behind the
very-early tap uses ``S(n - d)`` at sample ``n``, so the prompt code phase at sample ``n`` is
``S(n - tap_prompt)``.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``chip``
     - 14
     - chip index, 0 to ``code_len - 1``
   * - ``frac``
     - 48
     - chip fraction in units of ``2^-48`` chip
   * - ``rem``
     - 12
     - remainder accumulator, 0 to ``D - 1``, in units of ``2^-48 / D`` chip
   * - ``q``
     - 48
     - ``code_rate_int``, whole part of the rate in ``2^-48`` chip per sample
   * - ``r``
     - 12
     - ``code_rate_rem``, 0 to ``D - 1``
   * - ``D``
     - 12
     - ``code_div`` from the channel configuration, at least 1

The rate per sample is ``q + r / D`` in units of ``2^-48`` chip. One step from ``S(m)`` to
``S(m+1)`` is computed in this order:

#. ``t = rem + r``. If ``t >= D``, then ``c = 1`` and ``rem = t - D``, else ``c = 0`` and
   ``rem = t``.
#. ``u = frac + q + c`` (49 bits). ``frac = u mod 2^48`` and ``w = u >= 2^48``.
#. If ``w`` is set, ``chip`` steps by one, and from ``code_len - 1`` it goes to 0. That last case
   is an epoch, and step ``m+1`` is called an epoch step.

Seen as one number, ``(chip * 2^48 + frac) * D + rem`` advances by exactly ``q * D + r`` each
step, modulo ``code_len * 2^48 * D``, so the code phase never drifts against the carrier.

Every epoch step also updates the channel counters, in this order:

.. list-table::
   :header-rows: 1

   * - Counter
     - Width
     - Update at an epoch step
   * - ``epoch``
     - 32
     - incremented
   * - ``ovl_index``
     - 11
     - incremented, and from ``ovl_pilot_len - 1`` it goes to 0 (it stays 0 while
       ``ovl_pilot_len`` is 0)
   * - ``ovl_data_index``
     - 11
     - incremented, and from ``ovl_data_len - 1`` it goes to 0 (it stays 0 while
       ``ovl_data_len`` is 0)
   * - ``periods``
     - 8
     - incremented. When it reaches or passes ``int_periods`` (0 is taken as 1), the step is a
       boundary step and ``periods`` returns to 0.

The values of the counters at step ``m`` include the effect of step ``m`` itself.

The pilot index ``ovl_index`` and the data index ``ovl_data_index`` step at the same epochs, and
each wraps at its own length, so the data length need not divide the pilot length. The data index
is set from a pilot index ``x`` at a channel start and whenever an entry sets ``ovl_index``, and
it then becomes ``x mod ovl_data_len``, or 0 when ``ovl_data_len`` is 0. It is kept with the code
state in the slice's channel context, so a restore continues it where the channel's previous
round left it. No register, dump, snapshot or record shows it.

Replica
-------

Every NCO step produces a set of replica bits from ``S(m)`` and the counters at ``m``. Each tap
reads the set of the step it lies on.

.. list-table::
   :header-rows: 1

   * - Bit
     - Definition
   * - pilot code
     - pilot primary code bit ``chip``
   * - data code
     - data primary code bit ``chip``
   * - pilot overlay
     - overlay area bit ``ovl_index`` if ``ovl_pilot_len`` is not 0, else 0
   * - data overlay
     - overlay area bit ``(ovl_data_base + ovl_data_index) mod 2048`` if ``ovl_data_len`` is not
       0, else 0
   * - ``b11``
     - ``frac[47]``
   * - ``b61``
     - bit 0 of ``h = (12 * frac[47:32]) >> 16``, the BOC(6,1) half-period index (0 to 11)
   * - ``tm``
     - ``tm_mask[s]`` with slot ``s = chip mod tm_period`` (a period of 0 is taken as 1)

A data secondary code is stored once, at its own length, from overlay bit ``ovl_data_base``. On
L5, for example, the NH10 data code takes 10 bits beside the 20 bits of the NH20 pilot code, and
an E5a-like channel stores a 20-bit data code beside a 100-bit pilot code. The TMBOC slot restarts
at every epoch because it is derived from ``chip``.

A code bit ``x`` and its overlay bit ``o`` give the sign ``+1`` when ``x XOR o`` is 0 and ``-1``
when it is 1. The subcarrier signs are ``s11 = +1`` when ``b11`` is 0, else ``-1``, and ``s61 = +1``
when ``b61`` is 0, else ``-1``. A replica group has a mode and a ``boc61_neg`` bit, and
``g = -1`` when ``boc61_neg`` is set, else ``+1``. The profile's CBOC weights ``V = cboc_v`` and
``W = cboc_w`` are unsigned.

.. list-table::
   :header-rows: 1

   * - Mode
     - Subcarrier value
   * - ``SC_NONE``
     - ``+1``
   * - ``SC_BOC11``
     - ``s11``
   * - ``SC_BOC61``
     - ``g * s61``
   * - ``SC_TMUX``
     - ``g * s61`` when ``tm`` is 1, else ``s11``
   * - ``SC_CBOC``
     - ``V * s11 + g * W * s61``
   * - ``SC_HALF_GATE``
     - ``+1`` when ``b11`` is 0, else 0
   * - codes 6 and 7
     - 0

The replica value ``R`` of each correlator is an integer from -30 to 30:

.. list-table::
   :header-rows: 1

   * - Correlator
     - Tap delay
     - ``R``
   * - ``CORR_VE``
     - 0
     - pilot sign times the ``early_late`` group value
   * - ``CORR_E``
     - ``tap_early``
     - pilot sign times the ``early_late`` group value
   * - ``CORR_P``
     - ``tap_prompt``
     - pilot sign times the ``prompt`` group value
   * - ``CORR_L``
     - ``tap_late``
     - pilot sign times the ``early_late`` group value
   * - ``CORR_VL``
     - ``tap_very_late``
     - pilot sign times the ``early_late`` group value
   * - ``CORR_DP``
     - ``tap_prompt``
     - data sign times the ``data`` group value, or 0 while ``data_en`` is 0
   * - ``CORR_B61``
     - ``tap_prompt``
     - pilot sign times ``s61`` (no group sign)
   * - ``CORR_N``
     - none
     - noise sign

A tap whose step lies before the first step the channel has (before its start, or before the
restart after a coasted block) gives ``R = 0`` for every correlator on that tap.

The noise sign comes from a 32-bit Galois LFSR ``L`` kept per channel. At the channel start
``L = 0x5EED0000 + channel``. For each sample the channel integrates, the noise sign is ``+1``
when ``L[0]`` is 0 and ``-1`` when it is 1, and then ``L`` becomes ``L >> 1``, XORed with
``0x80200003`` when the old ``L[0]`` was 1. Coasted samples do not advance it, so the sequence
depends only on the channel number and on which samples were integrated.

Correlators
-----------

For every integrated sample ``n`` and correlator ``k`` the slice adds ``WI * R`` to the 32-bit
signed sum ``sums[k].i`` and ``WQ * R`` to ``sums[k].q``. The sums wrap modulo ``2^32``, and
nothing saturates. The index ``k`` is the ``corr_e`` value (VE, E, P, L, VL, DP, B61, N).

Integration boundaries and shadow entries
-----------------------------------------

A boundary step ``m`` is decided at the very-early tap, and the integration boundary is the
sample ``b = m + tap_prompt``, where the prompt reaches the epoch. Sample ``b`` is the first
sample of the new integration. When sample ``b`` is integrated the sums of samples before ``b``
are dumped, and the sums restart with sample ``b`` alone.

At a boundary step ``m`` the shadow entry is applied if its ``seq`` differs from the last applied
``seq`` and its ``gen`` equals the channel's ``gen``. The entry that counts is the one presented
in the round of the block that holds sample ``m - 1``, because that round computes step ``m``
first. An applied entry takes effect at sample ``m``, which is ``tap_prompt`` samples before the
boundary:

* ``FCW(m)`` is the entry's ``carr_fcw``, so ``P(m+1) = P(m) + carr_fcw``.
* The step from ``S(m)`` to ``S(m+1)`` already uses the entry's ``code_rate_int`` and
  ``code_rate_rem``.
* The entry's ``code_block_int`` and ``code_block_rem`` replace the block terms.
* If the entry is an ``SH_UPDATE`` with ``ovl_set`` high, its ``ovl_index`` replaces the overlay
  index at step ``m``, after the epoch count of that step, and ``ovl_data_index`` becomes
  ``ovl_index mod ovl_data_len`` (0 when ``ovl_data_len`` is 0). The dump of this boundary, and
  every overlay bit from step ``m`` on, use the new indices.
* Its ``seq`` becomes the last applied one.

No entry is applied at the steps from ``s - tap_prompt`` to ``s`` of a channel started at sample
``s``, because the start entry is then the last applied one.

A dump carries these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``channel``, ``gen``
     - the channel and its generation
   * - ``seq``
     - last applied ``seq`` at step ``m`` (after the apply)
   * - ``boundary_time``
     - ``b``
   * - ``epoch``, ``ovl_index``
     - the counters at step ``m``
   * - ``flags.start``
     - the integration is the first one after the channel start
   * - ``flags.overrun``
     - the integration spans a coasted block, or its boundary lies in one
   * - ``flags.discontinuity``
     - a sample of the integration carried the replay ``discontinuity`` bit
   * - ``flags.late_code``
     - a code word was missing at a step of the integration (a design error, see `Limits`_)
   * - ``sums``
     - the eight sums of samples up to ``b - 1``

Channel start
-------------

The scheduler starts a channel at sample ``s = 4092 * start_block`` from the start entry. The
state is set up as follows:

* ``S(s - tap_prompt)`` has ``chip = code_chip``, ``frac = code_frac`` and ``rem = 0``, so the
  prompt code phase at sample ``s`` is the entry's code phase.
* ``ovl_index`` is the entry's, ``ovl_data_index`` is ``ovl_index mod ovl_data_len`` (0 when
  ``ovl_data_len`` is 0), and ``epoch`` and ``periods`` are 0. Step ``s - tap_prompt`` is never an
  epoch step.
* ``P(s) = 0``, and ``FCW``, ``q``, ``r`` and the block terms are the entry's.
* The entry's ``seq`` is taken as the last applied one, and its ``gen`` is the channel's.
* The noise LFSR is seeded and the sums are 0.

Steps before ``s - tap_prompt`` do not exist, so the late and very-late taps give 0 during their
first ``tap_late - tap_prompt`` and ``tap_very_late - tap_prompt`` samples. The first integration
runs from sample ``s`` to the ``int_periods``-th epoch after it, and its dump has
``flags.start`` set.

A stop takes effect at the first sample of its block. The integration in progress is dropped and
no dump is made for it.

Measurement latch
-----------------

When the latch time ``L`` lies in the block of a round, the slice sends one snapshot for the
round's channel at sample ``L``, whether the channel is active or not. Every field describes
sample ``L`` itself.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``channel``, ``gen``
     - the channel and its generation (``gen`` is 0 when not active)
   * - ``active``
     - the channel is running in this block
   * - ``overrun``
     - ``L`` lies in a coasted block, or within ``tap_prompt`` samples after one
   * - ``discontinuity``
     - the current integration's discontinuity flag, including sample ``L``
   * - ``carr_cycles``, ``carr_frac``
     - ``P(L)``, the phase used to wipe sample ``L``
   * - ``carr_fcw``
     - ``FCW(L)``
   * - ``code_chip``, ``code_frac``
     - ``S(L - tap_prompt)``, the prompt code phase
   * - ``ovl_index``, ``epoch``
     - the counters at step ``L - tap_prompt``

A snapshot of an inactive channel has every field but ``channel`` at 0. A snapshot with
``overrun`` set has ``channel``, ``gen``, ``active`` and ``overrun`` only, and every other field
0.

Coasting
--------

When the scheduler coasts a channel over block ``k`` (first sample ``s0``), the samples of that
block are not integrated and the channel advances in closed form:

#. The code NCO steps normally up to step ``s0``. Entries are applied at boundary steps up to
   ``s0`` as usual, so an entry applied at ``s0`` sets ``FCW(s0)``.
#. It then jumps from ``S(s0)`` to ``S(s0 + 4092)`` with the block terms. ``rem`` is added to
   ``code_block_rem`` with the same wrap at ``D`` and carry ``c``, and
   ``chip * 2^48 + frac + code_block_int + c`` is reduced by ``code_len * 2^48`` once if it
   reaches it. That reduction is an epoch and updates the counters as above.
#. ``P(s0 + 4092) = P(s0) + 4092 * FCW(s0)``.
#. No entry is applied at steps ``s0 + 1`` to ``s0 + 4092``.
#. A boundary at any step from ``s0 - tap_prompt`` to ``s0 + 4092`` produces one dump with
   ``flags.overrun`` set, zero sums, ``boundary_time = s0``, and the counters after that epoch.
   The sums restart from 0.
#. The integration that is open after the coast has ``flags.overrun`` set.

The code NCO restarts at step ``s0 + 4092`` at the very-early tap of the next processed sample,
with no events at that step. As at a start, the other taps give 0 until they reach it, and the
prompt code fields of a snapshot in that span are not available (see above). Any number of blocks
in a row can be coasted.

The block terms come from the loop with the rate: ``code_block_rem`` and ``code_block_int`` are
``(4092 r) mod D`` and ``4092 q + (4092 r) div D``, so the jump equals 4,092 steps exactly.

Discontinuities
---------------

The replay ``discontinuity`` bit marks the first sample after every break in the sample stream
(and, rarely, its neighbours, see `Ring`_). The integration that contains a marked sample has
``flags.discontinuity`` set, however many breaks the block holds, and the channel otherwise carries
on. A snapshot at sample ``L`` has ``discontinuity`` set when a marked sample lies in the current
integration at or before ``L``.

Limits
------

The slice relies on these rules. A configuration outside them gives undefined sums.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - ``tap_early <= tap_prompt <= tap_late <= tap_very_late <= 127``
     - the tap line holds 128 steps
   * - ``1 <= code_len <= 10,230``
     - a slot holds 320 words of each primary code
   * - ``ovl_pilot_len <= 2,048`` and ``ovl_data_len <= 2,048``
     - the overlay area of a slot holds 2,048 bits
   * - the code period is at least 8,192 samples
     - at most one epoch falls in a block and its tap span
   * - the code rate is below 0.3 chip per sample
     - the code word window is refilled in time
   * - ``code_len`` is a multiple of 32 or its last word holds at least 16 chips
     - the word after the code end is fetched in time
   * - ``code_chip < code_len``, ``r < D``, ``ovl_index < ovl_pilot_len`` (if not 0) in the
       start entry and in every entry with ``ovl_set``, ``1 <= tm_period <= 33``
     - the counters start in range

Every signal the block supports (codes of at least 1 ms, up to 10.23 Mcps) meets them.

Round protocol
--------------

The scheduler runs the rounds through ``bbp_round_if``, and every slice follows the same sequence.
Each signal below with a slice index is read or driven at the bit of the slice's
``SLICE_INDEX``. The round's channel is ``8 * SLICE_INDEX + round``, and it runs in the round when
``(active | start) & ~stop``.

#. The scheduler raises ``restore`` and holds it until every slice has raised ``ready``. The
   fields ``round``, ``block``, ``active``, ``start``, ``stop``, ``cfg``, ``profile`` and
   ``shadow`` are stable from the rise of ``restore`` until the round ends. The slice
   samples ``latch.armed`` and ``latch.time_index`` when it sees ``restore``.
#. A slice whose channel runs reads its context (or builds it from the start entry), fetches its
   code words and primes its tap line up to the block start. Then it raises ``ready`` and holds it
   until ``run``. A slice whose channel does not run raises ``ready`` a few cycles after
   ``restore``.
#. The scheduler pulses ``run`` for one cycle once it has seen every ``ready``. The slice samples
   ``coast`` in that cycle, and ``coast`` may rise as late as that cycle.
#. Without ``coast``, the replay stream then delivers positions 0 to 4,091 of the block in order,
   one per cycle in which ``valid`` is high. Gaps are allowed, and ``last`` marks position 4,091.
   At most 64 cycles after the last sample the slice pulses ``saved`` for one cycle.
#. With ``coast``, the slice ignores the stream, advances the channel as described in `Coasting`_
   and pulses ``saved`` within 32 cycles of ``run``.

A start together with ``coast`` builds the context from the start entry and then coasts it. The
time from ``restore`` to ``ready`` is about 25 cycles plus the waits for eight code words plus
``tap_very_late`` priming steps. When a boundary of the round can set the overlay index (an
unapplied ``SH_UPDATE`` entry with ``ovl_set`` is presented, or the set is repeated in priming),
the slice also fetches the overlay bits of the new indices and the ones after them for the pilot
and the data overlay before it raises ``ready``, which adds up to four code words. The slice finds
the data index of a start or of such a set with an 11-cycle division that runs beside its 14-cycle
slot division, so it adds no time. No slice waits for a dump or snapshot to be taken before it
pulses ``saved``.

Each slice registers its ``cfg``, ``profile`` and ``shadow`` fields and the replay stream where
they arrive, because they cross the die from the scheduler and the ring. The fields are used from
the slice's load step on, at least four cycles after ``restore``, and every sample keeps its
position, so the copies change no sum, snapshot or record. They delay ``saved`` by one cycle,
which the 64-cycle bound above includes.

Dumps and snapshots
-------------------

Each slice holds a two-entry dump buffer toward ``bbp_dump_if`` and one snapshot register toward
``bbp_latch_if``. Both use ``valid`` and ``ready``. An entry stays valid until the cycle in which
``ready`` is high, and the oldest dump leaves first. On the dump port ``ready`` comes from a
register in the loop engine and may be high in a cycle in which ``valid`` is low, in which case
nothing is transferred (see `Dump queue`_). A channel makes at most one dump per round
and at most one overrun dump per coast, so the buffer overflows only if the loop stops taking
dumps for two rounds. A new entry is taken when the buffer has room or an entry leaves in the same
cycle. Otherwise it is dropped and counted inside the slice (the count is not visible to
firmware), and an assertion in the bound checker fails.

Reset
-----

``rst_n`` clears the round control, the dump buffer and the snapshot register. ``ready``,
``saved``, ``dump.valid`` and ``latch.valid`` stay low while the slice is in reset. The context
RAM is not cleared, so a channel that was running before a core reset must be started again.

Loop and lock engines
=====================

The loop engine (``bbp_loop``) closes the carrier and code loops of every channel. It is one
time-shared engine: a central dump queue of 32 entries, fed by a round-robin arbiter over the
slices' dump ports, and a fixed sequencer over one datapath (a 16x16 multiplier, an adder and
shifter, a CORDIC and a shift-subtract divider). Per-channel loop state is held in RAM. For every
dump it computes the discriminators, runs the carrier and code filters, computes the code rate
with exact code-carrier aiding, writes a shadow entry to the scheduler, offers a correlation
record and passes the results to the lock engine. Firmware commands also pass through it, so it
is the only writer of NCO rates.

The lock engine (``bbp_lock``) keeps the C/N0 estimate, the phase and code lock indicators and the
cycle-slip flag of every channel, answers the measurement unit's lock queries and serves the
channel status registers.

.. list-table::
   :header-rows: 1

   * - Parameter or port
     - Meaning
   * - ``NUM_SLICES``
     - slices served, eight channels each
   * - ``PROD_INDEX``, ``NUM_PROD``
     - record producer number of the loop engine (0) and the number of producers
   * - ``regs`` (``bbp_regbus_if.unit``), both engines
     - register bus from the host, see `Register port`_
   * - ``dump`` (``bbp_dump_if.loop``)
     - dumps of every slice, see `Dump queue`_
   * - ``shadow`` (``bbp_shadow_if.loop``)
     - shadow entries to the scheduler
   * - ``round`` (``bbp_round_if.monitor``)
     - restores and block ends of the scheduler, used for late updates, start checks and
       ``done_block``
   * - ``lock`` (``bbp_lock_if``)
     - updates from the loop engine to the lock engine, and the drained block
   * - ``records`` (``bbp_record_if.producer``)
     - correlation records
   * - ``query`` (``bbp_lockq_if.lock``)
     - lock queries and ``done_block`` toward the measurement unit
   * - ``irq_cmd_done``, ``irq_loop_late``
     - interrupt events of the loop engine, one cycle each

In this section, ``floor`` rounds toward minus infinity, ``>>>`` is an arithmetic right shift
(which equals ``floor`` of a division by a power of two), and every quantity called signed is two's
complement. ``S[n]`` denotes a value taken modulo 2^n and read as an n-bit signed number.

Normal operation
----------------

Firmware starts a channel with the start command after it has written the channel
configuration to the scheduler. From then on every dump of the channel gives one update, and the
rates computed from the dump at boundary i are applied by the slice at boundary i+1. The loop
delay is therefore exactly one integration. The engine must write the shadow entry of an update
before the channel's next round is restored, which it does in normal operation with wide margin
(one round against 32 queue entries at about 140 cycles each).

Channel states
~~~~~~~~~~~~~~

A channel is in one of three states, kept in the loop engine with its generation number.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - stopped
     - 0
     - no dump is processed, every command except start is rejected
   * - starting
     - 1
     - a start has been served and no dump of the new generation has been processed yet
   * - running
     - 2
     - at least one dump of the current generation has been processed

Reset puts every channel in the stopped state with generation 0.

Dump queue
~~~~~~~~~~

The queue takes one dump per cycle from the slices' ports. In every cycle the arbiter picks the
next slice after the last one granted, in round-robin order, among the slices whose ``valid`` is
high, and raises that slice's ``ready`` in the following cycle from a register. A dump is
transferred in a cycle in which ``valid[s]`` and ``ready[s]`` are both high. The arbiter never
picks the slice whose ``ready`` is high in the same cycle, so no slice sees ``ready`` in two
cycles in a row, and it picks none while the queue, counting the slice that holds ``ready`` in
that cycle, is full. A slice that holds ``valid`` until ``ready``, as the slice does, therefore
always has ``valid`` high when ``ready`` arrives. Note that ``ready`` comes straight from the
grant register, so it never depends on ``valid`` or ``rst_n`` in the same cycle. The reset clears
the register at its first edge, so ``ready`` is low from the cycle after that edge until the first
grant after the reset. A transfer in the first cycle of a reset is lost on both sides, because the
slice and the queue are reset on the same edge.

Dump processing
~~~~~~~~~~~~~~~

The dumps are taken from the queue in order. A dump is handled as follows.

1. A dump whose generation differs from the channel's, or whose channel is stopped, is stale. It
   is dropped and counted in ``STALE_COUNT``. It gives no shadow entry, no record and no lock
   update.
2. A dump with any of the flags ``overrun``, ``discontinuity`` or ``late_code`` gives a
   correlation record (when enabled) and nothing else. The loop and lock state stay unchanged and
   pending commands wait.
3. Any other dump gives a full update, described below. The channel becomes running.

CORDIC
~~~~~~

The CORDIC runs in vectoring mode on one complex sum (I, Q), each a 32-bit signed value, and
gives a phase and a magnitude. It is run on the prompt (P), early (E), late (L) and noise (N)
sums of every update.

The working registers ``x`` and ``y`` are 36-bit signed and ``z`` is a 20-bit angle in units of
2^-20 cycle, taken modulo 2^20.

1. Load ``x = 4 I``, ``y = 4 Q``, ``z = 0``. If ``x < 0``, negate both ``x`` and ``y`` and set
   ``z = 2^19`` (half a cycle).
2. For i = 0 to 15: if ``y >= 0``, then ``x' = x + (y >>> i)``, ``y' = y - (x >>> i)``,
   ``z' = z + A[i]``. Otherwise ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)``,
   ``z' = z - A[i]``. All three use the old values of ``x`` and ``y``.
3. The magnitude is the final ``x`` (36-bit unsigned). It includes the CORDIC gain of about
   1.6468 and the factor 4 of step 1. No gain correction is applied, because every use of a
   magnitude is a ratio of two magnitudes.
4. The phase is ``phi = S16[floor((z + 8) / 16)]``, in units of 2^-16 cycle.

The angle table ``A[i] = round(2^20 atan(2^-i) / (2 pi))`` is:

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - A[i]
     - 131072
     - 77376
     - 40884
     - 20753
     - 10417
     - 5213
     - 2607
     - 1304
   * - i
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - A[i]
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5

Discriminators
~~~~~~~~~~~~~~

Let ``phi_p`` and ``mag_p`` be the CORDIC outputs for the prompt that the profile selects for the
PLL, and ``mag_e``, ``mag_l`` and ``mag_n`` the magnitudes of E, L and N. The loop profile selects
the phase discriminator. The function
``fold(a)`` maps a 16-bit phase to the half-cycle range: it returns ``a - 2^15`` if
``a >= 2^14``, ``a + 2^15`` if ``a < -2^14``, and ``a`` otherwise.

.. list-table::
   :header-rows: 1

   * - Discriminator
     - Formula
     - Use
   * - phase, atan2 (mode 0)
     - ``ph = phi_p``
     - coherent pilot PLL, the default for data-free signals
   * - phase, arctan (mode 1)
     - ``ph = fold(phi_p)``
     - Costas PLL for a prompt that carries data bits
   * - frequency
     - ``dph = S16[phi_p - prev]``, folded in mode 1, and 0 when no previous phase is held
     - FLL, equal to the angle of P times the conjugate of the previous P
   * - code
     - ``e`` as below
     - normalized early-minus-late envelope DLL

``prev`` is the unfolded ``phi_p`` of the channel's previous full update, in both modes. It is
invalid after a start and after a retune, and the update that finds it invalid uses ``dph = 0``.

CBOC-matched prompt
~~~~~~~~~~~~~~~~~~~

The prompt correlator of an E1 channel tracked with TM6 carries the pure BOC(1,1) prompt ``P``, and
``CORR_B61`` carries the BOC(6,1) prompt ``B``. The engine forms the prompt matched to the CBOC
pilot from the two with the profile's signed weights ``V`` and ``W`` (``PROF_CBOC``), for I and Q
alike:

``C = S32[floor((V P + W B) / 2^15)]``

The products and the sum are exact. The E1 pilot is V' BOC(1,1) - W' BOC(6,1) with
V' = sqrt(10/11) and W' = sqrt(1/11), so for it you set ``V = 31243`` and ``W = -9880``. Keep ``V^2 + W^2`` close to 2^30,
because the noise in ``C`` then has the power of the noise in one correlator, which the C/N0
estimate assumes.

Two bits of ``PROF_MODE`` choose the prompt. ``prompt_pll`` selects ``C`` instead of ``P`` for the
phase and frequency discriminators, so ``phi_p`` and ``prev`` are angles of ``C``. ``prompt_cn0``
selects ``C`` instead of ``P`` for the magnitude passed to the lock engine. The CORDIC runs on
``C`` only when one of the bits is set, and ``C`` is then run directly after ``P``. Because the
filters wait for the phase of ``C``, an update whose PLL uses ``C`` takes longer (see
`Special cases`_).

The code discriminator is ``e = (mag_e - mag_l) / (mag_e + mag_l)`` in units of 2^-15, truncated
toward zero. With ``num = mag_e - mag_l`` and ``den = mag_e + mag_l``: ``e = 0`` if ``den = 0``,
``e = 32767`` or ``-32767`` (sign of ``num``) if ``|num| >= den``, and otherwise
``e = sign(num) floor(|num| 2^15 / den)``.

Filters
~~~~~~~

Each filter coefficient is a 16-bit signed value ``c`` with a 5-bit shift ``s`` from the loop
profile. The scaled term of a 16-bit discriminator value ``d`` is

``T(d, c, s) = S48[floor(d c 2^(s - 16))]``

so a shift of 16 gives one FCW unit (2^-48 cycle per sample) per unit of ``d c``. The carrier
filter is an FLL-assisted PLL with two integrators, the frequency ``w`` and the frequency rate
``v`` (both 48-bit signed, in FCW units). It is of third order, and of second order when
``c_pll_a`` is 0, because ``v`` then stays 0. The DLL is first order and carrier aided:

``v' = S48[v + T(ph, c_pll_a, s_pll_a)]``

``w' = S48[w + v' + T(ph, c_pll_i, s_pll_i) + T(dph, c_fll, s_fll)]``

``fcw = S48[w' + T(ph, c_pll_p, s_pll_p)]``

``dll = T(e, c_dll, s_dll)``

A positive ``ph`` raises the carrier FCW and a positive ``e`` raises the code rate. A profile
whose coefficients are all zero keeps the channel on its start or retune rates.

Code-carrier aiding
~~~~~~~~~~~~~~~~~~~

The code rate follows the RF-referred carrier exactly. With the band's ``K`` (154 for L1/E1, 115
for L5/E5a, 120 for L2), the band's ``FCW_IF`` register and the channel's code divider ``D``:

``Y = (K 2^46 + fcw - FCW_IF) mod 2^54``, read as unsigned

``(q, r) = divmod(Y, D)``

``code_rate_int = S48[q + dll]`` (written unsigned), ``code_rate_rem = r``

``(bq, br) = divmod(4092 r, D)``

``code_block_int = (4092 code_rate_int + bq) mod 2^60``, ``code_block_rem = br``

The slice advances the code phase by ``code_rate_int`` plus one LSB whenever its remainder
accumulator reaches ``D``, and coasts a whole block with the two block terms. Both divisions are
done by a restoring shift-subtract divider that produces one quotient bit per cycle.

Shadow entries
~~~~~~~~~~~~~~

Every served update writes one ``SH_UPDATE`` entry to the scheduler with the channel's
generation, a sequence number one above the channel's previous entry (modulo 256), ``carr_fcw =
fcw`` and the four code rate terms. Its ``start_block``, ``code_chip`` and ``code_frac`` are
zero. ``ovl_set`` and ``ovl_index`` are zero unless the update serves a secondary-index command
(see `Secondary index`_). A start writes sequence number 0, and every later entry of that
generation counts up from it.

An update is late if, between the dump's arrival in the queue and the cycle its entry is
accepted, the scheduler has begun a restore of the dump's round (``round`` equal to the channel
number modulo 8). A late update is discarded: no shadow entry is written, the loop state is left
as it was (so the slice keeps its previous rates), the ``LATE_COUNT`` register and the channel's
late counter count it, ``irq_loop_late`` pulses for one cycle, and a pending command stays
pending. The lock update and the correlation record of a late update are still made.

At the top level no update is late while the sample clock stays below its limit (see `Sample
rate`_), every round stays within the overhead limit of 506 cycles (see `Counters`_), and the
scheduler idles for one cycle after round 7 when the next block is complete. Pops are at
least 8 cycles apart, so the writer needs at least 8 x 4,092 = 32,736 cycles for a block, which is
exactly the replay time of the eight rounds of a block. In one block the scheduler therefore falls
behind the writer by no more than its overhead and idle cycles, at most 4,048 + 1 cycles, which is
less than the 4,092 cycles of one replay. The writer can then enter the slot of the block in replay
no earlier than during round 6, so only round 7 of a block can coast, and a coasted round 7 gives
back more time than the block lost. Of the seven rounds between a dump and the next restore of its
round, at least six replay a whole block, which takes at least 24,552 cycles. From the cycle it is
made, a dump waits for at most the older dump of its own slice, one grant to each other slice, the
32 queue entries and the update in progress, which in the large build is 49 entries or 12,495 cycles
at the update budget of 255 cycles, and the commands served in between. Late updates are therefore
tested in the loop engine's unit testbench, and a top-level case fails if the loop engine passes a
late update to the lock engine.

The engine drives ``shadow.valid`` from its registers alone, so a restore that rises in the cycle
of an offer cannot withdraw it. The engine therefore withholds the entry of a dump in a cycle that
follows one in which ``shadow.ready`` was low while ``round`` named the dump's round. The scheduler
lowers ``ready`` only during a snapshot and in the cycle after its reset, and it raises the restore
of that round right after the snapshot, so a withheld entry could only have been accepted late.
Lateness itself is still judged from the restore in the same cycle, as stated above.

Commands
--------

Each channel page has command argument registers, a command register whose write issues the
command, and a status register. Channel ``c`` has its page at ``0x10000 + 512 c``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits
   * - 0x100
     - ``ARG_START_BLOCK``
     - RW
     - 31:0 start block index
   * - 0x104
     - ``ARG_CODE``
     - RW
     - 13:0 code chip at the prompt, 26:16 overlay index
   * - 0x108
     - ``ARG_FRAC_LO``
     - RW
     - 31:0 code chip fraction bits 31:0
   * - 0x10C
     - ``ARG_FRAC_HI``
     - RW
     - 15:0 code chip fraction bits 47:32
   * - 0x110
     - ``ARG_FCW_LO``
     - RW
     - 31:0 carrier FCW bits 31:0
   * - 0x114
     - ``ARG_FCW_HI``
     - RW
     - 15:0 carrier FCW bits 47:32 (signed)
   * - 0x118
     - ``ARG_CONFIG``
     - RW
     - 11:0 code divider ``D``, 17:16 band, 26:24 loop profile
   * - 0x11C
     - ``ARG_EPOCH``
     - RW
     - 31:0 epoch count of the secondary-index command
   * - 0x120
     - ``ARG_OVERLAY``
     - RW
     - 11:0 pilot overlay length ``L``, 23:16 integration periods ``N``
   * - 0x140
     - ``CMD``
     - WO
     - 2:0 opcode, reads as 0
   * - 0x144
     - ``CMD_STATUS``
     - RO
     - see below
   * - 0x148
     - ``CHAN_CTRL``
     - RW
     - 0 ``corr_rec_en``
   * - 0x14C
     - ``CMD_EPOCH``
     - RO
     - 31:0 epoch count of the dump whose update completed the last command

The argument registers keep their values after a command. They are not reset, so a read before the
first write returns an undefined value. Every bit of an argument register is stored and read back,
including the bits outside its fields, which the engine ignores. The argument store has one port,
shared with the engine, which has priority while it reads a command's arguments (eight cycles at a
time), so an access to an argument register can answer later than other registers. ``CMD_STATUS``
and ``CMD_EPOCH`` read 0 after reset (nothing pending, no result, generation 0, stopped).
``ARG_OVERLAY`` must hold the ``ovl_pilot_len`` and ``int_periods`` of the channel configuration
when you issue a secondary-index command. Offsets 0x124 to 0x13C and 0x150 to 0x17C answer SLVERR.
The loop engine takes the channel's band and ``D`` from ``ARG_CONFIG`` at the start, so you must
write the same values there as in the channel configuration. ``CHAN_CTRL`` resets to 0, reads 0 in
bits 31:1 and can be written at any time. It is the loop engine's own copy of ``corr_rec_en`` and
decides whether correlation records are written. The engine reads it when it offers a dump's record,
at the end of the dump's processing, so a write can already apply to the dump in progress. A write
to ``CMD_STATUS`` or ``CMD_EPOCH`` answers SLVERR.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Arguments
     - Served
   * - 1
     - start
     - all except ``ARG_EPOCH`` and ``ARG_OVERLAY``
     - at once
   * - 2
     - stop
     - none
     - at once if starting, otherwise at the next update
   * - 3
     - retune
     - ``ARG_FCW``
     - at the next update
   * - 4
     - secondary index
     - ``ARG_CODE`` bits 26:16, ``ARG_EPOCH`` and ``ARG_OVERLAY``
     - at the update before the boundary it names
   * - 5
     - profile switch
     - ``ARG_CONFIG`` bits 26:24
     - at the next update

Write strobes are honoured byte by byte. A write to ``CMD`` without byte 0 or with opcode 0, 6
or 7, and any write to ``CMD`` or to an argument register while the channel has a command
pending, answers SLVERR and changes nothing. The pending bit counts as the unit sees it when it
decodes the write, so a write decoded in the cycle in which the command completes is still refused.
Otherwise the write is acknowledged and the command becomes pending. A command other than start to
a stopped channel completes at once with result rejected. When a command completes, its result is
written to ``CMD_STATUS``, the pending bit clears and ``irq_cmd_done`` pulses for one cycle. A
command rejected at its write and a command of another channel completed by the engine in the same
cycle give a single pulse. A read of ``CMD_STATUS`` or ``CMD_EPOCH`` shows every field as it stood
in one cycle, either before or after a completion.

.. list-table::
   :header-rows: 1

   * - ``CMD_STATUS`` bits
     - Field
   * - 0
     - command pending
   * - 3:1
     - opcode of the pending command
   * - 6:4
     - opcode of the last completed command
   * - 9:8
     - result of the last completed command: 0 none, 1 done, 2 rejected (channel stopped),
       3 refused
   * - 19:16
     - generation number
   * - 21:20
     - channel state
   * - 22
     - the last command was completed by the update of a dump
   * - 31:24
     - sequence number of the shadow entry written when the last command completed

Start
~~~~~

A start is served by the engine before it takes the next dump from the queue. The start is refused
(result 3, nothing else changes) if ``D`` is 0, if the band is 3, or if a restore has been seen
since reset and ``ARG_START_BLOCK`` is less than the block of the latest restore plus 2. That
comparison takes the difference modulo 2^32 as a signed number. A band that
the build does not have is not checked by the loop engine, because the scheduler refuses it in the
channel configuration. Otherwise the engine:

1. increments the generation number (modulo 16) and sets the channel to starting,
2. loads ``w = fcw`` from ``ARG_FCW``, clears ``v``, marks the previous phase invalid and takes
   band, ``D`` and loop profile from ``ARG_CONFIG``,
3. computes the code rate terms as in code-carrier aiding, with ``dll = 0``,
4. writes an ``SH_START`` entry with sequence number 0, the new generation, ``start_block``,
   ``code_chip``, ``code_frac``, ``ovl_index`` and ``carr_fcw`` from the arguments and the code
   rate terms,
5. clears the channel's lock state.

Dumps of the old generation still in the queue are stale from then on. A start is accepted in
every state, so a start to a running channel restarts it.

Stop, retune and profile switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stop to a starting channel is served at once: the engine writes an ``SH_STOP`` entry (sequence
number one above the start's, rates zero) and the channel becomes stopped. If the start block has
not been restored yet, the scheduler never starts the channel. Otherwise the slice stops at the
channel's next restore, and any dump it still produces is stale in the loop engine, because the
channel is stopped there. A stop to a running channel is served at the next update, which writes
``SH_STOP`` instead of ``SH_UPDATE``, and the channel is stopped from that update on. In both
cases no shadow entry, record or lock result of the channel follows the stop.

A retune replaces the filter result of its update: ``w' = fcw = ARG_FCW`` and ``v' = 0``, and the
previous phase is marked invalid. The DLL term of that update still applies. A profile switch applies from the
update after the one that serves it.

Secondary index
~~~~~~~~~~~~~~~

The secondary-index command sets the pilot overlay index of a running channel, and the slice
sets the data index from it (see `Integration boundaries and shadow entries`_). ``ARG_EPOCH``
names an epoch count ``E`` of the channel and ``ARG_CODE`` bits 26:16 the overlay index ``I``
that the channel must have at that epoch. ``L`` and ``N`` come from ``ARG_OVERLAY``, and ``N = 0``
is taken as 1. The engine checks the command at every full, on-time update while it is pending.
With ``e`` the epoch count of the update's dump, the entry lands at the next boundary, whose epoch
count is ``e + N``, and ``d = S32[E - e - N]``:

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - ``L = 0``, ``I >= L``, ``d < 0`` or ``d >= 65536``
     - refused (result 3), the entry is an ordinary update
   * - ``N <= d < 65536``
     - the command stays pending, the entry is an ordinary update
   * - ``0 <= d < N``
     - done (result 1), the entry has ``ovl_set = 1`` and ``ovl_index = (I - d) mod L``

The index therefore changes at the last boundary at or before epoch ``E``, and the channel has
index ``I`` at epoch ``E`` whenever the command is issued. When ``ovl_data_len`` divides ``L``,
as on L5 (NH10 data, NH20 pilot) and E5a (20-bit data, 100-bit pilot), the data index at epoch
``E`` is then ``I mod ovl_data_len``. A data length that does not divide ``L`` follows the same
rule, but the data index it gives need not match the signal, because such a data code has no fixed
phase against the pilot index. Only the refusal depends on the time of the write. The command is
refused if the update of the boundary before that one was made before the write, was late, or was
skipped because its dump carried a flag. While the command waits, the
channel accepts no other command, so name an epoch no more than a few integrations ahead.

When the landing boundary falls in a coasted block, the slice applies the entry at its next
boundary instead, and the index is then ``N`` epochs behind. The dump of the coasted boundary has
``flags.overrun`` set, so you can detect this and issue the command again.

Command timing
~~~~~~~~~~~~~~

The table gives, for each command, the update that serves it and the point at which it takes
effect. Block ``k_w`` is the block of the time base in which the ``CMD`` write is acknowledged.

.. list-table::
   :header-rows: 1

   * - Command
     - Served by
     - Takes effect
   * - start
     - the engine, before it takes the next dump from the queue
     - at the first sample of block ``ARG_START_BLOCK``
   * - stop of a starting channel
     - the engine, before it takes the next dump from the queue
     - the start is cancelled if its block has not been restored, otherwise the channel stops at
       its next restore
   * - stop, retune or profile switch of a running channel
     - the first full, on-time update of the channel whose processing starts after the write
     - stop at the channel's next restore, retune at the next boundary (the entry's rates), profile
       switch from the next update on
   * - secondary index
     - the full, on-time update whose next boundary is the last one at or before ``E``
     - at that boundary

Replay of a block ends one to three blocks after the time base has left it, and its dumps can wait
in the queue for up to two rounds. The update that serves a stop, retune or profile switch
therefore belongs to a boundary in block ``k_w - 3`` or later, and at the latest to the first
boundary in block ``k_w`` or later whose dump gives a full, on-time update. Write a command in
the middle of an integration, at least four blocks after the channel's previous boundary, when
you need it served at the next boundary.

When a command completes, ``CMD_STATUS`` bits 31:24 give the sequence number of the shadow entry
written at that point (0 for a start, that of the ``SH_STOP`` entry for a stop) and bit 22 is set
if a dump's update completed it. ``CMD_EPOCH`` then holds the dump's epoch count, which with the
generation in ``CMD_STATUS`` identifies the boundary, and it reads 0 after a start or a stop
served at once. A command rejected at its write and a refused start clear bit 22 and both values.
A secondary-index command refused at an update is completed by that update like any other, so it
sets bit 22 and reports the update's entry and epoch. The correlation record of the serving update
also carries the command (see `Correlation records`_), so a scoreboard can apply it in a model at
the same boundary.

Correlation records
-------------------

When ``corr_rec_en`` is set, every dump that is not stale gives one correlation record of six
beats (type 1) from producer 0. The engine holds one record in its own buffer and waits for the
buffer to be empty before it offers the next record. The host takes every record within a bounded
time (it discards a record that does not fit its FIFO), so the wait is short and dumps meanwhile
wait in the queue. The loop engine itself never drops a record.

.. list-table::
   :header-rows: 1

   * - Beat and bits
     - Content
   * - 0, 7:0
     - type 1
   * - 0, 15:8
     - length 6
   * - 0, 23:16
     - channel
   * - 0, 31:24
     - flags (below)
   * - 0, 63:32
     - epoch count of the dump
   * - 0, 127:64
     - boundary time of the dump
   * - 1 to 4
     - beat n holds sums 2n-2 and 2n-1 in correlator order (VE, E, P, L, VL, DP, B61, N): bits
       31:0 I and 63:32 Q of the first, 95:64 I and 127:96 Q of the second
   * - 5, 7:0
     - sequence number of the shadow entry written by this update, 0 if none was written
   * - 5, 11:8
     - generation of the dump
   * - 5, 23:16
     - ``seq`` of the dump (the last entry applied at its boundary)
   * - 5, 26:24
     - opcode of the command this update completed, 0 if none
   * - 5, 29:28
     - result of that command
   * - 5, 42:32
     - ``ovl_index`` of the dump
   * - 5, 95:64 and 127:96
     - I and Q of the CBOC-matched prompt ``C`` when the profile selects it for either use and the
       dump gives an update (late or not), else 0

Bits not listed are 0.

.. list-table::
   :header-rows: 1

   * - Flag bit
     - Meaning
   * - 0
     - dump flag ``start``
   * - 1
     - dump flag ``overrun``
   * - 2
     - dump flag ``discontinuity``
   * - 3
     - dump flag ``late_code``
   * - 4
     - the update of this dump was late and discarded
   * - 5
     - a command was completed by this update
   * - 6
     - no update was made (any of bits 1 to 3 set)
   * - 7
     - 0

Lock engine
-----------

The loop engine passes every full update (late or not) to the lock engine with the channel, the
boundary time, ``ph``, ``dph`` with its validity, ``mag_p``, ``mag_n`` and the lock settings of the
channel's profile. The ``mag_prompt`` field of ``bbp_lock_if`` carries the magnitude of the prompt
that the profile selects for C/N0 (``P`` or ``C``), and ``phase`` the ``ph`` of the prompt selected
for the PLL. For bit and symbol synchronization it also passes the dump's ``epoch`` and
``ovl_index`` and the sign bits (bit 31) of the I sums of P and DP, called ``sign_p`` and
``sign_dp`` (1 for a negative sum). A start passes a clear, which zeroes every field below, the
synchronization state, both results and the channel's ``COUNTS``. It does not change the
synchronization settings.

The update is held on ``bbp_lock_if`` with ``valid`` until ``ready``. ``ready`` comes from a
register and never depends on an input in the same cycle. It is high in every cycle in which the
lock engine is idle, except the first cycle after a reset. The reset clears it, so it is low from
the first clock edge at which ``rst_n`` is low until the reset ends.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``, ``ready``
     - 1 each
     - handshake of one update or clear
   * - ``clear``
     - 1
     - the clear of a start, only ``channel`` is used
   * - ``channel``
     - 7
     - channel number
   * - ``boundary_time``
     - 64
     - boundary time of the dump
   * - ``phase``
     - 16, signed
     - ``ph`` in 2^-16 cycle
   * - ``dphase``, ``dphase_valid``
     - 16 signed, 1
     - ``dph`` and its validity
   * - ``mag_prompt``, ``mag_noise``
     - 36 each
     - CORDIC magnitudes ``mag_p`` and ``mag_n``
   * - ``late``
     - 1
     - the update was late
   * - ``epoch``, ``ovl_index``
     - 32, 11
     - epoch count and overlay index of the dump
   * - ``sign_p``, ``sign_dp``
     - 1 each
     - sign bits of the I sums of P and DP
   * - ``avg_shift``, ``cn0_offset``
     - 4, 16 signed
     - ``k`` and ``cn0_offset`` of the profile
   * - ``cn0_threshold``, ``pli_threshold``, ``slip_threshold``
     - 16 each
     - thresholds of the profile, unsigned
   * - ``done_valid``, ``done_block``
     - 1, 32
     - drained block, see `Results and queries`_

C/N0
~~~~

The estimator compares the prompt power with the noise correlator power. The noise correlator
sees the same noise as the prompt and no signal, so the prompt signal-to-noise ratio over one
integration is ``(Pp - Pn) / Pn``. The averages are kept in magnitude with 4 fraction bits,
``k`` being the averaging shift of the profile:

``avg_p' = avg_p + ((16 mag_p - avg_p) >>> k)``, and ``avg_n`` likewise from ``mag_n``

The first update after a clear loads ``avg_p = 16 mag_p`` and ``avg_n = 16 mag_n``. Both are
40-bit unsigned. The powers are formed from 16-bit values:

1. ``m = max(avg_p, avg_n)``, ``sh = max(0, bitlen(m) - 16)``, ``a = avg_p >> sh``,
   ``b = avg_n >> sh``.
2. ``b2 = floor(b 18487 / 2^14)``. The factor is sqrt(4/pi) in Q14 and turns the mean noise
   magnitude into its RMS value.
3. ``Pp = a^2``, ``Pn = b2^2``.
4. If ``Pp <= Pn`` the result is 0. Otherwise, if ``Pn = 0`` it is 65535. Otherwise
   ``snr = L(Pp - Pn) - L(Pn)`` and ``cn0 = clamp(((771 snr) >>> 8) + cn0_offset, 0, 65535)``.

``L(x)`` is a base-2 logarithm in units of 1/256. With ``e = bitlen(x) - 1``, the index ``j`` is
the five bits below the leading one (``(x >> (e - 5)) & 31`` for ``e >= 5``, and
``(x << (5 - e)) & 31`` otherwise), and ``L(x) = 256 e + LT[j]``, where
``LT[j] = round(256 log2(1 + j/32))``:

``0, 11, 22, 33, 44, 54, 63, 73, 82, 92, 100, 109, 118, 126, 134, 142, 150, 157, 165, 172, 179,
186, 193, 200, 207, 213, 220, 226, 232, 238, 244, 250``

771 is 10 log10(2) in units of 1/256. ``cn0`` is in units of 1/256 dB-Hz, and ``cn0_offset``
(signed, in the profile) must be set to -10 log10(T) for the integration time T in seconds, for
example 7680 (30 dB) for 1 ms.

The estimate refers to the power seen by the prompt correlator, so on a signal with a pilot and a
data component it reads the pilot share. In the unit testbench, with ``k = 5`` and 1 ms
integrations of the model's band-limited correlator sums, the mean of ten readings was within
0.4 dB of the simulated C/N0 at 35, 45 and 55 dB-Hz, and single readings had a standard
deviation of 0.6 to 0.8 dB. Below about 30 dB-Hz at 1 ms the magnitude averages are biased and a reading can be 0, so use a
longer integration or a larger ``k`` there.

With ``k = 3`` and 4 ms integrations on a tracked BOC(1,1) channel of the model, front end
included, the long-run mean agrees within 0.2 dB with the C/N0 formed from the prompt and noise
correlator powers. Single readings then have a standard deviation of 1.0 to 1.5 dB, and means
over 94 ms vary by 0.5 to 1.1 dB (``make cn0-track``), so judge the estimate over a few hundred
milliseconds.

Phase lock, code lock and slips
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The phase lock indicator ``pli`` is the averaged absolute phase discriminator output ``ph``
(folded in mode 1). Its average is kept with 4 fraction bits,
``avg_ph' = avg_ph + ((16 |ph| - avg_ph) >>> k)``, loaded on the first update like the powers,
and ``pli = min(avg_ph >> 4, 32767)`` in units of 2^-16 cycle. It is small when the loop is locked
and near 16384 (a quarter cycle) for a uniform phase.

``phase_lock`` is ``pli < pli_threshold`` and ``code_lock`` is ``cn0 >= cn0_threshold``, both
decided at every update from the values of that update.

A slip is detected at an update if the previous update was in phase lock and either this update
has lost phase lock, or ``dph`` is valid and ``|dph| > slip_threshold``. A detected slip
increments the channel's 8-bit slip count, and every result keeps the slip count as it stands
after its update. With the arctan discriminator, a half-cycle slip is folded away and not seen.

The slip flag is decided when a result is read. A query answer has ``slip`` set when the slip
count of the answered result differs from the slip count of the result answered by the channel's
previous query (zero after a start). A slip is therefore reported once, by the first query whose
answer is at or after the update that detected it, whatever the order of queries and later
updates. The ``slip`` bit of the ``LOCK`` register compares the newest result with the last
answered count in the same way and does not change it.

Bit synchronization
~~~~~~~~~~~~~~~~~~~

Bit synchronization finds the 20 ms data bit edges of a signal with 1 ms code periods (GPS L1
C/A). It needs ``int_periods`` = 1 and a phase-locked Costas loop (mode 1) on the prompt that
carries the data. ``BIT_SOURCE`` selects the sign: ``sign_p`` when 0, ``sign_dp`` when 1.

Every full update records its sign and ``epoch``. A comparison is made at an update with bit
synchronization enabled whose ``epoch`` is exactly one above that of the channel's previous full
update, so a gap (a flagged, stale or missing dump) gives no comparison at the update after it.
A comparison adds 1 to the bin ``j = epoch mod 20`` of a 20-bin histogram when the sign differs
from the previous one, and it always adds 1 to the window count. The bins are 7 bits wide and
saturate at 127.

The window ends at the comparison at which the window count reaches ``BIT_WINDOW`` (0 acts as 1).
The engine then takes ``best``, the largest bin (the lowest index among equal bins), and
``second``, the largest of the other 19 bins. The channel is in bit sync when
``best >= BIT_MIN`` and ``best - second >= BIT_MARGIN``, and ``bit_offset`` becomes the index
of ``best`` whether or not the test passes. The histogram and the window count then restart
from 0. A window that fails the test clears ``bit_sync``, which is how sync is lost. An update with
``BIT_EN`` at 0 clears the histogram, the window count, ``bit_sync`` and ``bit_offset``.

With ``bit_sync`` set, every data bit begins with the integration whose dump carries an ``epoch``
``e`` with ``e mod 20 = bit_offset``. The unit testbench finds the edge with a window of 1,000
comparisons (50 bits), ``BIT_MIN`` = 15 and ``BIT_MARGIN`` = 8 on signs with 3% errors.

Symbol synchronization
~~~~~~~~~~~~~~~~~~~~~~

Symbol synchronization finds the phase of a secondary code (overlay) of ``N`` bits, 1 to 32, for
example the L5 and E5a NH10 on the data component, NH20 on the pilot or the E1-C CS25. It needs
``int_periods`` = 1. The channel must run with the overlay in its replica, with
``ovl_pilot_len`` = ``N``, and ``SYNC_PATTERN`` must hold the overlay bits that the replica applies
to the selected prompt over one index period (bit ``i`` for ``ovl_index`` = ``i``). For the data
overlay, pattern bit ``i`` is bit ``i mod ovl_data_len`` of the stored data code, which needs
``ovl_data_len`` to divide ``N``. A data code shorter than ``N`` gives equal scores to offsets that
differ by its length, so you search it with ``ovl_data_len`` = ``N``. The replica's own index may
start anywhere.
``SYM_SOURCE`` selects the sign as for bit synchronization. An ``ovl_index`` of ``N`` or more gives
undefined symbol results. Overlays longer than 32 bits (the 100-bit E5a pilot code and the
1,800-bit L1C overlay) are not searched. You align them with the secondary-index command from
the time of week.

The integration of a dump with overlay index ``x_d`` was made with the replica index
``x = x_d - 1``, or ``N - 1`` when ``x_d`` is 0. The engine removes the replica's overlay bit
again, ``r = sign XOR SYNC_PATTERN[x]``, and compares ``r`` with every cyclic offset ``k`` from 0
to ``N - 1`` in parallel. Offset ``k`` states that the signal's overlay index is ``(x + k) mod N``
while the replica's index is ``x``.

Each offset ``k`` keeps a period sum ``v[k]`` and a score ``S[k]``. At every update with symbol
synchronization enabled:

1. ``v[k]`` gains +1 when ``r`` equals ``SYNC_PATTERN[(x + k) mod N]`` and -1 otherwise, saturating
   at +63 and -63.
2. For the offset ``k = N - 1 - x``, whose overlay period ends with this integration,
   ``|v[k]|`` is added to ``S[k]`` (saturating at 2,047) and ``v[k]`` returns to 0.
3. The window count is incremented. When it reaches ``SYM_WINDOW`` (0 acts as 1), the window ends.

Because ``S[k]`` adds the magnitudes of whole overlay periods, a data bit that changes at a period
boundary (the NH10 on L5 data) does not cancel the score. At the end of a window the engine takes
``best`` and ``second`` over ``S[0]`` to ``S[N - 1]`` as for bit synchronization (``second`` is 0
when ``N`` is 1). The channel is in symbol lock when ``best >= SYM_MIN`` and
``best - second >= SYM_MARGIN``, and ``sym_offset`` becomes the index of ``best``. Every ``v[k]``,
``S[k]`` and the window count restart from 0. A window that fails the test clears ``sym_lock``.
An update with ``SYM_EN`` at 0 clears the symbol state, ``sym_lock`` and ``sym_offset``. At a
window end the engine also stores the update's ``epoch`` in ``SYM_EPOCH`` and
``(x_d + sym_offset) mod N`` in ``SYM_INDEX``, which is the signal's overlay index while the
channel's epoch count reads ``SYM_EPOCH``. Both keep their values until the next window end or
the next start, also while ``SYM_EN`` is 0.

A period contributes ``N`` to its offset when every sign is right, so a window of ``W`` updates
gives at most ``W`` (less the first partial period) to the right offset. The unit testbench finds
the NH20 offset with a window of 200 updates, ``SYM_MIN`` = 120 and ``SYM_MARGIN`` = 40 on signs
with 10% errors.

To align the replica, read ``SYNC_STATUS``, ``SYM_EPOCH`` and ``SYM_INDEX`` while ``sym_lock`` is
set. A window end changes both values, so read ``SYM_EPOCH`` again last and repeat if it changed.
Then choose an epoch count ``E`` that the channel has not reached yet, and issue the
secondary-index command with ``ARG_EPOCH`` = ``E`` and the overlay index
``(SYM_INDEX + E - SYM_EPOCH) mod N`` in ``ARG_CODE`` bits 26:16. Once the command has been served
the engine reports ``sym_offset`` = 0 from the next window on, which confirms the alignment. The
command also sets the data index from the pilot's, so aligning the pilot aligns a data overlay
whose length divides ``N``.

Results and queries
~~~~~~~~~~~~~~~~~~~

Every update gives a result (``lock_state_t``) tagged with the boundary time of its dump. The
engine keeps the newest two results per channel. A result holds the fields below, each as it stands
after its update.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``cn0``
     - 16
     - C/N0 in 1/256 dB-Hz
   * - ``pli``
     - 16
     - phase lock indicator
   * - ``phase_lock``, ``code_lock``
     - 1 each
     - lock flags
   * - ``bit_sync``, ``bit_offset``
     - 1, 5
     - bit sync and its epoch offset (0 to 19)
   * - ``sym_lock``, ``sym_offset``
     - 1, 5
     - symbol lock and its overlay offset (0 to 31)
   * - ``slip``
     - 1
     - decided at the query, see above
   * - ``boundary_time``
     - 64
     - boundary time of the dump

A query on ``bbp_lockq_if`` names a channel and a latch time. ``req``, ``channel`` and
``time_index`` are held from ``req`` until ``ack``. The answer is the newest result whose boundary
time is at or before the latch time, and all zeros if neither kept result qualifies or the channel
has not been started since reset. ``ack`` is high for one cycle with ``state``, four cycles after
the cycle in which ``req`` rises (``LOCK_QUERY_LATENCY`` in ``bbp_pkg``). A new query is accepted
from the cycle after ``ack``.

The lock engine registers ``channel`` and ``time_index`` in the cycle in which ``req`` rises and
reads the store in the next cycle, the read cycle. The answer is taken from the channel's kept
results, started flag and last answered slip count as they stood before the writes of the read
cycle. A result written or a start of the channel from that cycle on affects only later answers.
The answer of a query whose channel was started from the read cycle on is not kept as the last
answered count, which stays at zero.

``done_valid`` rises, and ``done_block`` moves, when every dump whose boundary lies in a block up
to ``done_block`` has been processed and its result written. ``done_block`` never moves backward.
A measurement that waits for ``done_block`` to reach its latch block therefore sees the same
results whatever the round number or queue depth.

The loop engine follows the order of the dumps, not an idle moment of its queue, so the value
moves under continuous dumping too. It takes the end of block ``k`` from the round monitor (a
change of ``block`` to ``k + 1``). From the next cycle on it watches each slice's dump port. A slice
is clear once its port offers no dump or offers a dump whose boundary lies at or after the first
sample of block ``k + 1``. The boundary is compared modulo 2^24 with ``4092 (k + 1)``, which is
exact while dumps in flight lie within 2,048 blocks of the current one. Every slice empties its
dump buffer in order, so once all slices are clear every dump of block ``k`` or earlier has
entered the queue. The engine marks the queue position at that cycle and publishes ``k`` when it
has finished every entry before the mark. A block that ends while the previous one is still being
followed is taken up as soon as the previous one has been published, and only the newest ended
block is kept waiting.

The lock engine passes a new value on in the cycle after it arrives if no update is in progress,
and otherwise when the update in progress is written. It accepts one update at a time, so it
delays the value by at most one update.

The bound is counted in dump entries. When the loop engine starts to follow block ``k`` it holds
at most one entry in progress and 32 in its queue, and each slice at most two dumps of block
``k``. The round-robin grant serves every slice at least once in ``NUM_SLICES`` grants, so all of
them enter the queue within ``2 NUM_SLICES`` grants, and one more grant can land before the mark
is taken. ``done_block`` therefore reaches ``k`` once the loop engine has finished at most
``34 + 2 NUM_SLICES`` entries after it started to follow block ``k`` (66 in the large build), with
commands served in between and one lock update on top. At the update budget of 255 cycles that is
16,830 cycles, less than half a block, so in normal operation every block is followed from its
end. If blocks end faster than that, the bound from the end of a block is twice as large. The bound checker of the loop engine
asserts the entry bound and the lock engine's checker asserts the delay of one update. Both are
also proved with SymbiYosys (see `Lock engine verification`_).

The lock engine takes an update every 24 cycles at most, from the cycle it accepts the update to
the write of its result. Bit and symbol synchronization run beside the C/N0 estimator in 10 of
those cycles, so they add none.

Registers
---------

Loop profiles and global loop registers are in the region at 0x04000. Every field resets to 0,
which leaves the loops open. Unused offsets answer SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits
   * - 0x000, 0x004
     - ``FCW_IF0_LO``, ``FCW_IF0_HI``
     - RW
     - band 0 ``FCW_IF``, bits 31:0 and bits 47:32 in 15:0 (signed)
   * - 0x008, 0x00C
     - ``FCW_IF1_LO``, ``FCW_IF1_HI``
     - RW
     - band 1
   * - 0x010, 0x014
     - ``FCW_IF2_LO``, ``FCW_IF2_HI``
     - RW
     - band 2
   * - 0x020
     - ``UPDATE_COUNT``
     - RO
     - full updates, late ones included
   * - 0x024
     - ``STALE_COUNT``
     - RO
     - stale dumps dropped
   * - 0x028
     - ``LATE_COUNT``
     - RO
     - late updates
   * - 0x030
     - ``UPDATE_CYCLES``
     - RO
     - 15:0 cycles of the last full update, 31:16 the largest since reset
   * - 0x034
     - ``QUEUE_PEAK``
     - RO
     - 5:0 highest queue occupancy since reset
   * - 0x100 + 0x20 p
     - ``PROF_MODE``
     - RW
     - 0 phase discriminator (0 atan2, 1 arctan), 1 ``prompt_pll``, 2 ``prompt_cn0``,
       12:8 ``s_pll_a``, 31:16 ``c_pll_a``
   * - 0x104 + 0x20 p
     - ``PROF_PLL_P``
     - RW
     - 15:0 ``c_pll_p``, 20:16 ``s_pll_p``
   * - 0x108 + 0x20 p
     - ``PROF_PLL_I``
     - RW
     - 15:0 ``c_pll_i``, 20:16 ``s_pll_i``
   * - 0x10C + 0x20 p
     - ``PROF_FLL``
     - RW
     - 15:0 ``c_fll``, 20:16 ``s_fll``
   * - 0x110 + 0x20 p
     - ``PROF_DLL``
     - RW
     - 15:0 ``c_dll``, 20:16 ``s_dll``
   * - 0x114 + 0x20 p
     - ``PROF_CN0``
     - RW
     - 3:0 averaging shift ``k``, 31:16 ``cn0_offset``
   * - 0x118 + 0x20 p
     - ``PROF_LOCK``
     - RW
     - 15:0 ``cn0_threshold``, 31:16 ``pli_threshold``
   * - 0x11C + 0x20 p
     - ``PROF_SLIP``
     - RW
     - 15:0 ``slip_threshold``
   * - 0x200 + 4 p
     - ``PROF_CBOC``
     - RW
     - 15:0 ``V``, 31:16 ``W`` (both signed)

``UPDATE_COUNT``, ``STALE_COUNT`` and ``LATE_COUNT`` are 32 bits and wrap. Profile p runs from 0
to 7. Writes to the profiles and to ``FCW_IF`` are honoured byte by byte, and a write to a
read-only register answers SLVERR and changes nothing. Bits outside the listed fields read as 0.
Every build has all three ``FCW_IF`` pairs. The pair of a band that the build lacks is plain
storage, which answers OKAY and reads back what was written.
``cn0_offset`` and ``cn0_threshold`` are in 1/256 dB-Hz like ``cn0``. ``pli_threshold`` and
``slip_threshold`` are unsigned and in 2^-16 cycle, like ``pli`` and ``|dph|``.

Each update takes a copy of its channel's loop profile when it starts and reads ``FCW_IF`` once,
when it computes the code rate, so a profile write never takes effect in the middle of an update.
The two halves of ``FCW_IF`` are separate writes, and an update between them uses one new half and
one old half. Change ``FCW_IF`` while no channel of the band is running when every update must
see one value.

The status registers are served by the lock engine. They are read-only, writes answer SLVERR, and
every register reads 0 after reset and for a channel not started since reset. Offsets of the lock
part that are not listed answer SLVERR. A read of ``BOUNDARY_LO`` latches the high half of the same
boundary time, which the next read of ``BOUNDARY_HI`` returns, so read the low half first. One latch
serves every channel, so ``BOUNDARY_HI`` returns the half latched by the last ``BOUNDARY_LO`` read
of any channel, also on the page of a channel not started. Every read shows the newest result at the
time of that read, so a result written between two reads separates them. To read a consistent set,
read ``BOUNDARY_LO`` before and after the others and repeat if it changed.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
   * - 0x180
     - ``CN0``
     - 15:0 ``cn0`` of the newest result
   * - 0x184
     - ``LOCK``
     - 0 phase lock, 1 code lock, 2 a slip not yet reported to a query, 3 a result exists
   * - 0x188
     - ``PLI``
     - 15:0 ``pli`` of the newest result
   * - 0x18C
     - ``COUNTS``
     - 15:0 updates, 23:16 late updates, 31:24 slips (each wraps, and a start clears them)
   * - 0x190, 0x194
     - ``BOUNDARY_LO``, ``BOUNDARY_HI``
     - boundary time of the newest result, bits 31:0 and 63:32
   * - 0x1B4
     - ``SYNC_STATUS``
     - 0 ``bit_sync``, 1 ``sym_lock``, 12:8 ``bit_offset``, 20:16 ``sym_offset``, of the newest
       result
   * - 0x1B8
     - ``SYM_EPOCH``
     - ``epoch`` of the update that ended the last symbol window
   * - 0x1BC
     - ``SYM_INDEX``
     - 10:0 the signal's overlay index while the epoch count reads ``SYM_EPOCH``

The synchronization settings are read and written in the same page. Writes must carry all four
byte strobes, and a partial write answers SLVERR and changes nothing. ``BIT_EN`` and ``SYM_EN``
reset to 0. The other fields have no reset value, so write them before you set an enable. An update
uses either the old or the new settings in full. It uses the new ones when the engine takes it in
or after the cycle in which the unit acknowledges the write on the register bus (one cycle before
``BVALID``), and it can already use them when taken in the cycle before. Bits outside the listed
fields read as 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
   * - 0x1A0
     - ``SYNC_CTRL``
     - 0 ``BIT_EN``, 1 ``BIT_SOURCE``, 2 ``SYM_EN``, 3 ``SYM_SOURCE``, 12:8 ``SYM_LENGTH``
       (``N`` - 1)
   * - 0x1A4
     - ``SYNC_PATTERN``
     - 31:0 overlay bits, bit ``i`` for overlay index ``i``
   * - 0x1A8
     - ``SYNC_BIT``
     - 10:0 ``BIT_WINDOW``, 22:16 ``BIT_MIN``, 30:24 ``BIT_MARGIN``
   * - 0x1AC
     - ``SYNC_SYM_WINDOW``
     - 10:0 ``SYM_WINDOW``
   * - 0x1B0
     - ``SYNC_SYM_THRESH``
     - 10:0 ``SYM_MIN``, 26:16 ``SYM_MARGIN``

Special cases
-------------

Core reset clears every channel to stopped, every pending command, the queue, the lock results
and every counter. While ``rst_n`` is low, no dump, lock update or register access is accepted.
The loop and lock state RAMs are not cleared, because a start clears the channel's own state
before use. A command written while the block is in reset is lost. A reset of the sample domain
alone resets neither engine. The break it causes reaches them as dumps with the ``discontinuity``
flag, which give no update (see `Breaks in the sample stream`_ and `Discontinuities`_).

The queue grants one slice per cycle, in round-robin order, while it has room. A slice whose
dump is not granted keeps offering it, so no dump is lost. Sixteen slices can dump in one round
while the previous round's dumps are still queued, and a full queue only delays the slices'
buffers.

The engine takes 145 cycles per full update in a full queue, and 160 cycles for an update whose
PLL uses the CBOC-matched prompt (both measured in the unit testbench). It shows the figure of the
last update in ``UPDATE_CYCLES``. The budget is 255 and the target 200.

Lock engine verification
------------------------

The unit testbench ``dv/units/lock/tb_lock.sv`` (seed ``0x10C45EED00000001``, four slices) drives
the lock engine as the loop engine does. A reference model in the testbench, written from this
section, predicts ``bit_sync``, ``bit_offset``, ``sym_lock``, ``sym_offset``, ``SYM_EPOCH`` and
``SYM_INDEX``, which the testbench compares through queries and the status registers. Independent
of the model, it also checks that the found offsets are the true ones. It covers these cases:

* 20 ms bits with 3% sign errors and gaps of dropped dumps, then random signs until sync is lost,
  then a disabled channel
* the NH20 pilot, the NH10 data overlay with a data bit per overlay period, the CS25 pilot and a
  32-bit pattern, each from a random replica index and offset
* the hand-off of each overlay: the index computed from ``SYM_INDEX`` and ``SYM_EPOCH`` is set at
  the named epoch, after which the engine reports offset 0
* settings read-back, partial writes, read-only and unlisted offsets and a channel beyond the build
* drained blocks against an idle engine, an update in progress and updates back to back

The testbench ``dv/units/lock/tb_lock_query.sv`` (seed ``0x51A7E0F500000003``, two slices) sends
20,000 queries to the results store and compares each answer, its latency, every channel's started
flag and last answered count, and every status read with a model of this section. Result writes,
starts and status reads hit the queried channel in each cycle from the one in which ``req`` rises
to the ``ack`` cycle (at least 2,600 writes, 1,100 starts and 2,900 reads in each), and 11 answers
come from a channel that was first started during its own query. The bound checker of the store
asserts that a channel not started in the read cycle answers zeros and that a start from the read
cycle on leaves the last answered count at zero.

The testbench ``dv/units/lock/tb_lock_done.sv`` (seed ``0xD0E5B10C00000001``) runs the dump queue
and the drained block tracker of the loop engine with 16 slices, an engine of 240 to 290 cycles
per entry and 120 blocks, half with dumps spread over each round and half in a burst at its end.
It checks that no block is published while a dump of it or an earlier block is in flight.

.. list-table:: Results
   :header-rows: 1

   * - Quantity
     - Value
     - Limit
   * - longest wait of a drained block in the lock engine, updates back to back
     - 11 cycles
     - 24 cycles
   * - longest wait of a block in the tracker, from the block end
     - 15 entries, 3,839 cycles
     - 66 entries

``make formal`` runs two proofs of the drained block hand-over.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size and depth
     - Properties
   * - ``lock_done``
     - the lock engine with one slice and free update handshakes, unbounded (PDR)
     - a waiting block is passed on within 24 cycles, a block that finds the engine idle is passed
       on in the next cycle, and a block waits only while an update is in progress
   * - ``loop_done``
     - the dump queue and the tracker with two slices of two dumps, a queue of two entries and an
       engine of one cycle per entry, bounded to 30 cycles
     - no block is published while a dump of it or an earlier block is unfinished, the tracker's
       counts match the queue, and a followed block is published within 8 entries (the queue
       depth plus 2 plus ``2 NUM_SLICES``) and 24 cycles

Each proof has a cover task that reaches a block waiting for an update (``lock_done``) and a
publication while a slice still holds a dump (``loop_done``). The bounded proof fails within its
depth on a tracker that takes its mark before the slices are clear, and on one that waits for an
empty queue instead of following the dump order.

Measurements, time base and PPS
===============================

The measurement unit (``bbp_meas``) keeps the sample time base, schedules the common measurement
latch, joins the channel snapshots with the lock state into measurement sets, and generates the PPS
output and the time-mark capture.

.. list-table::
   :header-rows: 1

   * - Parameter or port
     - Meaning
   * - ``NUM_SLICES``
     - slices that deliver snapshots, eight channels each
   * - ``PROD_INDEX``, ``NUM_PROD``
     - record producer number of the unit (1) and the number of producers
   * - ``regs`` (``bbp_regbus_if.unit``)
     - register bus from the host
   * - ``fe_in`` (``bbp_fe_if.sink``)
     - sample strobe and discontinuity flag from the front end, the samples are not used
   * - ``latch`` (``bbp_latch_if.meas``)
     - latch time out, snapshots in
   * - ``query`` (``bbp_lockq_if.meas``)
     - lock queries and ``done_block``
   * - ``records`` (``bbp_record_if.producer``)
     - measurement records
   * - ``pps_out``, ``time_mark_in``
     - the block's ports of the same name
   * - ``irq_meas_set``, ``irq_pps``, ``irq_time_mark``
     - interrupt events, one cycle each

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
``armed`` is high. ``LATCH_LO`` and ``LATCH_HI`` show T from then on. T changes only when the
next latch is armed, and unlike ``TIME_LO`` a read of ``LATCH_LO`` does not hold ``LATCH_HI``.

In normal operation each latch is 10P blocks after the previous one. If a set took so long that this
block is no longer at least two blocks ahead, the grid points in between are skipped, the sticky
``STATUS.LATE`` bit is set, ``LATE_ARMS`` is incremented and the next set header carries the late
flag.

Every slice captures a snapshot of each of its eight channels, active or not, at sample T of its
round, and offers it with ``valid`` and ``snap`` held until ``ready``. While a latch is armed, the
unit picks in every cycle the next slice after the last one granted, in round-robin order, among
the slices whose ``valid`` is high and whose ``ready`` is low, and raises that slice's ``ready`` in
the following cycle from a register. A snapshot is taken in a cycle in which ``valid[s]`` and
``ready[s]`` are both high, so at most one is taken per cycle and no slice sees ``ready`` in two
cycles in a row. A slice that raises ``valid`` in cycle t sees ``ready`` by cycle t +
``NUM_SLICES`` at the latest. The unit grants no more slices than it has snapshots left to take,
and ``ready`` is never a function of ``valid`` in the same cycle.

Each channel must deliver exactly one snapshot per latch. ``armed`` falls in the cycle after the
last of the 8 x ``NUM_SLICES`` snapshots has been taken. ``ready`` is low while ``armed`` is low.
The reset clears the register that drives ``ready``, so it is low from the first clock edge at
which ``rst_n`` is low until the reset ends.

Clearing ``ENABLE`` stops further arming. A latch that is already armed, or whose arithmetic has
begun (``STATUS.BUSY`` is 1), is completed and its set is emitted.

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
     - 30
     - lock ``sym_lock``
   * - 0
     - 47:32
     - lock ``cn0``
   * - 0
     - 51:48
     - snapshot ``gen``
   * - 0
     - 56:52
     - lock ``bit_offset``
   * - 0
     - 61:57
     - lock ``sym_offset``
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
previous. ``PPS_START`` is read when ``ENABLE`` is written from 0 to 1, ``PPS_PERIOD`` and ``PPS_WIDTH``
are read at each rising edge, and ``FINE`` is read at each rising and each falling edge. A
``FINE`` written while ``pps_out`` is high therefore changes the width of that pulse, so write it
while the output is low. If ``PPS_START`` is below the time base in
the cycle after the enabling write, no pulse is produced and ``STATUS.PPS_LATE`` is set.
``PPS_WIDTH`` must be at least 1 and below ``PPS_PERIOD``. Clearing ``ENABLE`` forces ``pps_out``
low in the next cycle.

Time mark
---------

``time_mark_in`` is asynchronous and passes a two-flop synchronizer. Let d be the first cycle in
which the synchronizer output is high after being low. It is the cycle that begins at the edge after
the first edge that sees the input high. In cycle d the unit captures:

* ``MARK`` (64 bits), the time base at the end of cycle d, that is, the number of samples that
  have arrived up to and including cycle d, and
* ``MARK_PHASE``, the number of core cycles since the most recent ``fe_in.valid``: 0 if
  ``fe_in.valid`` is high in cycle d, otherwise 1 to 8 (it saturates at 8). Before the first
  sample after a core reset ``MARK`` is 0 and ``MARK_PHASE`` counts core cycles instead. It is 0 in
  the cycle that begins at the edge that ends the core reset, counts up by one a cycle and
  saturates at 8.

The capture sets ``STATUS.MARK_VALID`` and ``irq_time_mark`` pulses for one cycle. The mark
registers then hold their value until firmware clears ``MARK_VALID``. A mark that arrives while
``MARK_VALID`` is set is not captured and sets ``STATUS.MARK_MISSED``. This includes a mark in the
cycle in which a write clears ``MARK_VALID``, so that write leaves ``MARK_VALID`` clear,
``MARK_MISSED`` set and the previous mark in the registers.

Reset
-----

A core reset clears the time base, so the first sample after it has time index 0, and returns
every register in the table below to its reset value. An armed latch and a set that has not been
emitted in full are dropped without a record, and the set sequence number starts again at 0.
``pps_out`` is low while the unit is in reset and stays low until PPS is enabled again. The
time-mark synchronizer is cleared too, so a ``time_mark_in`` that is high when the reset ends is
captured as a mark. The unit does not answer the register bus while it is in reset.

A reset of the sample domain alone does not reset the unit. No sample arrives while it lasts, so
the time base stands still and PPS edges and latches wait for their samples. The first sample after
it sets ``STATUS.DISC`` and the discontinuity flag of the next set header (see `Breaks in the sample
stream`_).

Registers
---------

Offsets are from 0x02000. Other offsets answer SLVERR, and so does a write to a register marked RO,
which changes nothing. Bits not listed read as 0. Write strobes are honoured byte by byte, and the
range checks below apply to the value after the strobes have merged it with the current contents. An
event in the same cycle as a write that clears its status bit wins, so the bit stays set.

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
     - sets emitted since reset, 32 bits, wraps
   * - 0x028
     - ``LATE_ARMS``
     - RO
     - 0
     - arms that skipped grid latches, 32 bits, wraps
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

Host interface
==============

The host unit (``bbp_host``) owns the AXI4-Lite register port, the record FIFO, the record DMA and
the interrupt output. It decodes every register access and forwards those of other units over an
internal register bus, one access at a time. Records from the tracking loop, the measurement unit
and the acquisition engine are gathered in a 512-beat record FIFO and written by the DMA, in order,
into a circular buffer in memory.

.. list-table::
   :header-rows: 1

   * - Parameter or port
     - Meaning
   * - ``NUM_PROD``
     - record producers, 3
   * - ``NUM_BANDS``, ``NUM_SLICES``, ``FFT_PATHS``
     - build sizes, reported in ``BUILD``
   * - ``HAS_ACQ``
     - 0 for a build without the acquisition engine
   * - ``s_axil_*``, ``m_axi_*``, ``irq``
     - the block's ports of the same name
   * - ``rb_fe``, ``rb_time``, ``rb_sched``, ``rb_loop``, ``rb_lock``, ``rb_code``, ``rb_acq``
       (``bbp_regbus_if.host``)
     - register buses of the units
   * - ``records`` (``bbp_record_if.host``)
     - records of every producer
   * - ``irq_event``
     - one bit per interrupt cause, one-cycle events of the units (see `Interrupts`_)

Register port
-------------

The AXI4-Lite port has 20-bit byte addresses and 32-bit data. Addresses are word aligned and address
bits 1:0 are ignored. ``AWPROT`` and ``ARPROT`` are ignored. Write strobes are forwarded to the
units with the access and are honoured byte by byte in the host's own registers. Each unit section
states how that unit treats partial writes.

The port serves one transaction at a time, from the start of its access to the response
handshake. Each of the AW, W and AR channels has a one-entry holding register, and its ready output
is a register that is high while that holding register is empty, so ``AWREADY``, ``WREADY`` and
``ARREADY`` never depend on a valid input in the same cycle. The address and the data of a write
are accepted independently, in the same cycle or in different cycles, and the write can start once
both are accepted. A read can start once its address is accepted.

An access starts in the cycle in which its last part is accepted if the port is free then, and
otherwise in the cycle after the response handshake of the access before it. The response is held
until ``BREADY`` or ``RREADY``. Because the next request is accepted into the holding registers
while the current access is served, a master that keeps its requests and ``BREADY`` or ``RREADY``
high gets one access every three cycles on the host's own registers, the same rate as a port
without holding registers.

When the port becomes free and holds both a whole write and a read, it starts the kind that did not
start last, so writes and reads take turns. After reset the write goes first. A request that is
held therefore waits for at most the access in service and one access of the other kind: while a
read is held, at most one write starts, and while a whole write is held, at most one read starts.
On the host's own registers with ``BREADY`` and ``RREADY`` held high, every access takes three
cycles, so a request is answered within seven cycles of its acceptance even while the master keeps
the other kind of request offered back to back.

A write and a read offered in the same cycle are both accepted, and the one of the kind that did not
start last goes first. If you need a read to return the value of a write, wait for the write's
``BVALID`` before you offer the read.

A register in the host's own regions answers two cycles after its access starts (the ``BVALID`` or
``RVALID`` cycle). An access forwarded to a unit is requested on the register bus in the cycle
after it starts and answers in the cycle after the unit's acknowledge. A unit must acknowledge
within 31 cycles of the request. If it does not, the host answers SLVERR with the response valid 32
cycles after the request. This indicates a design error and fires an assertion in simulation. An
address that no region decodes, an unused offset inside a region and any access that a unit refuses
answer SLVERR. A read answered with SLVERR returns zero, and a write answered with SLVERR changes
nothing.

On the register bus (``bbp_regbus_if``, 20-bit ``addr``, 32-bit ``wdata`` and ``rdata``) the host
raises ``req`` for one cycle and holds ``we``, ``addr``, ``wdata`` and ``wstrb`` from that cycle
until its response. The unit raises ``ack`` for one cycle, with ``err`` and, for a read, ``rdata``
valid in that cycle. The host starts no other access on any bus before that answer.

From the first ``clk`` edge at which the core is in reset, every ready output (``AWREADY``,
``WREADY``, ``ARREADY``) is low and ``BVALID`` and ``RVALID`` are low. The core reset ends two
``clk`` edges after the ``rst_n`` pin rises, because the release passes a two-stage synchronizer,
and the ready outputs rise at the first edge after that. Counting the first rising edge of ``clk``
after the pin rises as edge 1, an access that is offered from the pin release on is accepted in the
cycle that begins at edge 3, the second cycle after reset ends. A transaction in progress when
reset is asserted, including a request in a holding register, is lost and has no response. All
registers of the host return to their reset values. A reset of the sample domain alone does not
reach the host.

Region map
----------

.. list-table::
   :header-rows: 1

   * - Address range
     - Region
     - Served by
   * - 0x00000-0x00FFF
     - global registers
     - host
   * - 0x01000-0x01FFF
     - band registers
     - front end
   * - 0x02000-0x02FFF
     - time base, measurements, PPS, time mark
     - measurement unit
   * - 0x03000-0x03FFF
     - scheduler and replica profiles
     - scheduler
   * - 0x04000-0x04FFF
     - loop profiles
     - loop engine
   * - 0x05000-0x05FFF
     - acquisition
     - acquisition engine, SLVERR in a build without it
   * - 0x06000-0x06FFF
     - DMA and interrupt registers
     - host
   * - 0x07000-0x07FFF
     - code store control
     - code store
   * - 0x08000-0x0FFFF
     - unmapped
     - SLVERR
   * - 0x10000 + 512c + 0x000-0x0FF
     - channel ``c`` configuration
     - scheduler
   * - 0x10000 + 512c + 0x100-0x17F
     - channel ``c`` commands
     - loop engine
   * - 0x10000 + 512c + 0x180-0x1FF
     - channel ``c`` status
     - lock engine
   * - 0x10000 + 512c for c >= channels, up to 0x7FFFF
     - unmapped
     - SLVERR
   * - 0x80000-0xFFFFF
     - code store window
     - code store

The number of channels is eight times ``NUM_SLICES``. The host parameter ``HAS_ACQ`` is 1 in every
build of the overview. It can be set to 0 for a build without the acquisition engine, and the
acquisition region then answers SLVERR and ``BUILD`` reads 0 in its ``FFT_PATHS`` field. Units
receive the full 20-bit address and decode their own offsets.

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x424F4252
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - major version in bits 31:16, minor in 15:0
   * - 0x008
     - ``BUILD``
     - RO
     - build
     - bits 7:0 ``NUM_BANDS``, 15:8 ``NUM_SLICES``, 23:16 ``FFT_PATHS`` (0 in a build without
       acquisition), 31:24 number of channels
   * - 0x00C
     - ``SCRATCH``
     - RW
     - 0
     - no function, free for software

Other offsets of the region answer SLVERR. A write to a register marked RO answers SLVERR and
changes nothing.

Record FIFO
-----------

The record FIFO holds 512 beats of 128 bits, enough for a full 128-channel measurement set (385
beats) and a round of correlation records. The three producers are numbered 0 (loop engine,
correlation records), 1 (measurement unit) and 2 (acquisition engine).

A producer offers a record with ``valid`` high from the header beat to the last beat and ``last`` on
the final beat. It must hold ``valid``, ``data`` and ``last`` while ``ready`` is low. The host
admits one record at a time. When no record is being admitted, the offered headers are granted in
round-robin order, starting after the producer granted last, and the granted header is admitted in
that cycle. Every later beat of the record is taken in the cycle it is offered. Because ``valid``
stays high, this means one beat per cycle. The next header can be admitted at the earliest in the
cycle after the previous record's last beat.

Each ``ready`` is a register, so it never depends on ``valid`` or ``data`` in the same cycle. The
host raises ``ready`` ahead of admission from what it already knows:

.. list-table::
   :header-rows: 1

   * - Producer in the cycle before
     - ``ready``
   * - admitted, record not yet complete
     - high, and low for every other producer
   * - offering a header that was not taken
     - high if its header wins the grant among the headers already known, else low
   * - not offering a header
     - high unless a header already known wins the grant
   * - header held by the host
     - low

A header can therefore be taken while another header wins the grant in the same cycle. The host
then holds it in a one-beat register per producer and offers it in the following grants exactly as
if it were still on the wire. The producer sees its header taken and waits on its second beat, with
``ready`` low, until the held header is admitted. Its second beat is then taken in the cycle after
the admission, which is the cycle in which it would have been taken had the header waited on the
wire. Admission, drops and the cycles of every later beat are the same as with a ``ready`` that
followed ``valid`` in the same cycle. Only a one-beat record that is held ends early for its
producer, because its only beat is taken before it is admitted.

Every producer is reset with the host, so ``ready`` is low from the first edge in reset to the first
edge after it. No producer offers a record in that cycle.

Admission is decided at the header from the length field. The record is admitted if its length does
not exceed the free beats of the FIFO. Beats stay in the FIFO until the DMA has written the record
and received its responses, or has dropped it. A record of the loop engine or the measurement unit
that does not fit is still taken beat by beat, but discarded, and the ``DROP_FIFO`` counter of its
type is incremented. These producers therefore never wait longer than one record of each other
producer. An acquisition record is never dropped at admission. It waits until it fits, while
records of the other producers are taken as usual, because acquisition is not real time
and waits for the DMA instead. An acquisition surface record (type 0x05) is admitted only if its
length does not exceed the free beats less 448. Surface records therefore never hold more than 64
beats, and at least 448 beats stay free for tracking records while surface records wait.

Record DMA
----------

The DMA writes records into a circular buffer given by ``DMA_BASE`` (40-bit byte address) and
``DMA_SIZE`` (bytes). Both must be multiples of 16. Positions in the buffer are byte offsets from
``DMA_BASE``, also multiples of 16. Firmware owns the read index (``DMA_RD_INDEX``) and the DMA owns
the write index (``DMA_WR_INDEX``). The buffer is empty when the two are equal, and the DMA always
keeps at least 16 bytes free, so a buffer of ``DMA_SIZE`` bytes holds at most ``DMA_SIZE`` - 16
bytes of records.

Records are written in the order they were admitted. A record of length L beats occupies 16 x L
bytes from the current write position and wraps to offset 0 at the end of the buffer. It is written
only if 16 x L is at most the free space ``(DMA_RD_INDEX - position - 16) mod DMA_SIZE``. Otherwise
it is dropped, and the ``DROP_BUFFER`` counter of its type is incremented. The DMA does not wait for
firmware to free space. If ``DMA_SIZE`` is 0, or ``DMA_RD_INDEX`` or the write position is not below
``DMA_SIZE``, every record is dropped this way and nothing is written.

The DMA reads ``DMA_RD_INDEX`` once per record, in the cycle after it takes up the record and
two cycles before it decides whether the record fits. A write of ``DMA_RD_INDEX`` that lands
later counts from the next record on. ``DMA_WR_INDEX`` moves in one step from the start to the
end of a record, so every value you read is the end of a published record.

Every burst has these fixed attributes: ``AWSIZE`` 4 (16 bytes), ``AWBURST`` INCR, ``WSTRB`` all
ones, no ID. ``AWCACHE`` and ``AWPROT`` come from ``DMA_CTRL`` as it stands when the burst's address
is loaded, so a write to ``DMA_CTRL`` applies from the next burst. A record is written in one to
three bursts of at most 16 beats. A burst ends at the end of the record, before a 4 KB address
boundary and at the end of the buffer. Several records can be outstanding, and ``AWVALID`` can lead,
follow or coincide with ``WVALID``.

The write data leaves through a two-entry skid buffer, so ``WVALID``, ``WDATA`` and ``WLAST`` are
driven from registers and ``WREADY`` reaches nothing but that buffer. A beat reaches the port at
the earliest in the cycle after it leaves the record FIFO, and the DMA sends one beat per cycle
while ``WREADY`` stays high. ``BREADY`` is a register that is high in every cycle from the first
edge after reset, so every write response is taken in the cycle it is offered. A response that
arrives while no accepted burst is waiting for one is taken and ignored. This is what happens to a
response owed for a burst that was accepted before a core reset, so the DMA starts from an empty
state after every core reset whether or not the interconnect was reset with it.

``DMA_WR_INDEX`` moves past a record only when every write response of that record has returned
OKAY, and only after every earlier record has been published or dropped. The record is then
published in the cycle after its last write response, or in the cycle after the previous record was
published or dropped, whichever is later. Once the index has moved, firmware can read the record.

Tracking never waits for the DMA. When memory applies backpressure, records collect in the FIFO and,
once it is full, are dropped at admission.

Write errors
~~~~~~~~~~~~

A write response other than OKAY sets ``DMA_STATUS.ERROR`` and the ``IRQ_DMA_ERROR`` cause and stops
the DMA. The record being sent is completed on the bus, no further record is started, and the
outstanding responses are collected. ``DMA_STATUS.STOPPED`` is then set. The failed record and every
later record stay in the FIFO, unpublished, and ``DMA_WR_INDEX`` stays at the end of the last good
record.

To restart, write 1 to ``DMA_STATUS.ERROR`` once ``STOPPED`` is set. A write of 1 before that is
ignored. The DMA then rewinds to the failed record and writes it and the records after it again,
starting at ``DMA_WR_INDEX``. To reprogram the buffer instead, clear ``DMA_CTRL.ENABLE`` first, then
clear the error and write the buffer registers. The records still in the FIFO are written when the
DMA is enabled again.

Enabling and reprogramming
~~~~~~~~~~~~~~~~~~~~~~~~~~

``DMA_BASE_LO``, ``DMA_BASE_HI``, ``DMA_SIZE`` and ``DMA_WR_INDEX`` can be written only while
``DMA_CTRL.ENABLE`` is 0 and ``DMA_STATUS.BUSY`` is 0. Otherwise the write answers SLVERR and
changes nothing. Writing ``DMA_WR_INDEX`` sets the position of the next record. After reset both
indices are 0. Clearing ``ENABLE`` lets the record being sent complete and starts no further record.
``DMA_RD_INDEX`` can be written at any time.

DMA and interrupt registers
---------------------------

Offsets are from 0x06000.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``DMA_CTRL``
     - RW
     - 0x00000030
     - bit 0 ``ENABLE``, bits 7:4 ``AWCACHE``, bits 10:8 ``AWPROT``
   * - 0x004
     - ``DMA_STATUS``
     - W1C, RO
     - 0
     - bit 0 ``ERROR`` (W1C), bit 1 ``STOPPED``, bit 2 ``BUSY`` (a record is in flight or
       waits to be published), bits 5:4 ``BRESP`` of the first failed response, kept until the
       next error
   * - 0x008
     - ``DMA_BASE_LO``
     - RW
     - 0
     - buffer address bits 31:4 in bits 31:4, bits 3:0 read as 0
   * - 0x00C
     - ``DMA_BASE_HI``
     - RW
     - 0
     - buffer address bits 39:32 in bits 7:0
   * - 0x010
     - ``DMA_SIZE``
     - RW
     - 0
     - buffer size in bytes, bits 31:4, bits 3:0 read as 0
   * - 0x014
     - ``DMA_RD_INDEX``
     - RW
     - 0
     - firmware read offset, bits 31:4, bits 3:0 read as 0
   * - 0x018
     - ``DMA_WR_INDEX``
     - RO, RW when idle
     - 0
     - offset after the last published record, bits 31:4, bits 3:0 read as 0
   * - 0x01C
     - ``FIFO_LEVEL``
     - RO
     - 0
     - beats held in the record FIFO, bits 9:0
   * - 0x020
     - ``RECORDS``
     - RO
     - 0
     - records published since reset, wraps
   * - 0x040 + 4(t-1)
     - ``DROP_FIFO[t]``
     - RO, write clears
     - 0
     - records of type ``t`` (1 to 5) dropped at admission, 32 bits, saturates
   * - 0x060 + 4(t-1)
     - ``DROP_BUFFER[t]``
     - RO, write clears
     - 0
     - records of type ``t`` (1 to 5) dropped because the buffer was full, 32 bits, saturates
   * - 0x080
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bits 11:0, one bit per interrupt cause
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - 0
     - bits 11:0, one bit per interrupt cause
   * - 0x088
     - ``IRQ_COAL_COUNT``
     - RW
     - 1
     - bits 15:0, published records per ``IRQ_RECORDS`` event (0 acts as 1)
   * - 0x08C
     - ``IRQ_COAL_TIMEOUT``
     - RW
     - 0
     - bits 31:0, core cycles, 0 disables the timeout

Other offsets of the region answer SLVERR, and so does a write to a register marked RO, which
changes nothing. Bits not listed read as 0. Any write to a drop counter clears it, whatever its data
and strobes. A drop in the same cycle as a write that clears its counter is counted, so the
counter then reads 1.

Interrupts
----------

Each cause has a status bit that is set by its event and cleared by writing 1. An event in the same
cycle as the clear wins, so the bit stays set. The ``irq`` output is high in every cycle in which
any status bit and its enable bit are both set. A core reset clears every status and enable bit,
so ``irq`` is low from the first ``clk`` edge of the reset.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Event
   * - 0
     - ``IRQ_RECORDS``
     - records published, after coalescing
   * - 1
     - ``IRQ_DMA_ERROR``
     - write response other than OKAY
   * - 2
     - ``IRQ_DMA_DROP``
     - any record dropped, at admission or for a full buffer
   * - 3
     - ``IRQ_SAMPLE_DISC``
     - sample stream discontinuity (front end, ``irq_disc``)
   * - 4
     - ``IRQ_RING_OVERRUN``
     - ring overrun (scheduler, ``irq_overrun``)
   * - 5
     - ``IRQ_CMD_DONE``
     - channel command done (loop engine, ``irq_cmd_done``)
   * - 6
     - ``IRQ_START_LATE``
     - channel start index already past (scheduler, ``irq_start_late``)
   * - 7
     - ``IRQ_MEAS_SET``
     - measurement set emitted (``irq_meas_set``)
   * - 8
     - ``IRQ_PPS``
     - PPS rising edge (``irq_pps``)
   * - 9
     - ``IRQ_TIME_MARK``
     - time mark captured (``irq_time_mark``)
   * - 10
     - ``IRQ_ACQ_DONE``
     - acquisition search done (``irq_acq_done``)
   * - 11
     - ``IRQ_LOOP_LATE``
     - loop update late (``irq_loop_late``)

The events of causes 0 to 2 are generated inside the host. The others arrive as one-cycle pulses
from their units.

Records are coalesced before they raise ``IRQ_RECORDS``. A pending count is incremented by every
published record. When it reaches ``IRQ_COAL_COUNT`` the cause is raised and the count returns to 0.
If ``IRQ_COAL_TIMEOUT`` is T > 0 and the first pending record was published in cycle c, the cause is
raised at the end of cycle c + T unless the count was reached first, and the count returns to 0 then
too. A record published in that cycle is included in the event.

Both settings are compared with the pending count and the time waited in every cycle. If you write
an ``IRQ_COAL_COUNT`` at or below the pending count, the cause is raised by the next published
record, and if you write an ``IRQ_COAL_TIMEOUT`` that the time waited has already reached, the cause
is raised right after the write.

Acquisition engine
==================

The acquisition engine (``bbp_acq``) captures a 20 ms snapshot of one band and searches it for
one code slot at a time. The snapshot is resampled to 4.096 Msps, so one 4,092-chip E1 code
period is 16,384 samples, and is held as the spectra of five 4 ms blocks. A search
correlates those spectra with the spectrum of a local replica over up to 81 Doppler bins of
250 Hz, adds the five blocks noncoherently and reports the strongest cell as a result record and
in registers. Searches are queued and run against the held snapshot until you capture a new one.

.. list-table::
   :header-rows: 1

   * - Parameter or port
     - Meaning
   * - ``FFT_PATHS``
     - 1 or 2 parallel FFT paths
   * - ``NUM_BANDS``
     - bands of ``fe_in``
   * - ``PROD_INDEX``, ``NUM_PROD``
     - record producer number of the engine (2) and the number of producers
   * - ``NUM_REQ``
     - requesters on ``bbp_code_if``, the engine being the last
   * - ``regs`` (``bbp_regbus_if.unit``)
     - register bus from the host
   * - ``fe_in`` (``bbp_fe_if.sink``)
     - front-end samples of every band
   * - ``code`` (``bbp_code_if.requester``)
     - code word fetches
   * - ``records`` (``bbp_record_if.producer``)
     - result and surface records
   * - ``irq_acq_done``
     - interrupt event, one cycle

The engine is built around one 16,384-point FFT. The large build uses two parallel paths
(``FFT_PATHS`` = 2) and the small build one path. Both forms give bit-identical spectra and
surfaces, and only the search time differs.

Snapshot capture
----------------

Writing 1 to bit 0 of ``CONTROL`` arms the capture. The engine takes the band named in
``CONFIG`` from ``fe_in`` and counts the ``fe_in.valid`` strobes from core reset, so sample
index k below is the same count that the time base keeps. It accepts one sample per cycle.

Each input sample x(k) = i + jq (the 3-bit front-end levels, -3 to 3) is mixed to baseband with a
64-phase table:

* p(k) is bits 31:26 of (k − ``SNAP_INDEX``) × ``CENTER`` modulo 2^32, so the mixer starts
  every snapshot at phase 0 (``SNAP_INDEX`` is the first sample of the snapshot, see below).
* c = round(31 cos(2πp/64)) and s = round(31 sin(2πp/64)), rounded half up.
* The mixed sample is (i c + q s) + j (q c − i s).

Write ``CENTER`` before you arm the capture. A value written during a capture is added from the
next sample on, and p(k) then no longer follows the formula above. ``CONFIG`` is not held either,
so a band or shift written during a capture takes effect at once and the snapshot mixes both
settings.

The resampler keeps a phase φ in 0 to 5,114. Each input sample is added to the running sum and
φ advances by 512. When φ + 512 reaches 5,115, the sum including that sample is dumped as one
output sample, φ wraps by 5,115 and the next sum starts at zero. This gives 512 outputs
per 5,115 inputs (4.096 Msps from 40.92 Msps), with 9 or 10 inputs per output.

Each dumped sum S is requantized to 4-bit I and Q as clamp(floor(S / 2^shift + 1/2), −7, 7),
with shift from ``CONFIG`` (6 after reset).

The snapshot begins with the first input sample that starts a new sum after the capture is armed.
Its sample index and its φ (before that sample's step) are kept in ``SNAP_INDEX`` and
``SNAP_PHASE``. Note that φ is always below 512 at that point. The snapshot is 81,920 output
samples, five blocks of 16,384. Each block is transformed as soon as it is complete, while the
next block is being written, and ``STATUS.snapshot`` is set when the fifth spectrum is stored.
At 9 core cycles per input sample a capture takes about 20 ms.

If ``fe_in.discontinuity`` is seen while ``STATUS.capturing`` is set, which includes the samples
before the snapshot begins and after its last sample, ``STATUS.discontinuity`` is set and the result
records of that snapshot carry flag bit 1. Arming the next capture clears it. A reset of the sample
domain alone does not reset the engine, and the break it causes reaches a capture in progress as
such a discontinuity.

The FFT
-------

The transform is a radix-2^2 single-path delay feedback (SDF) pipeline of 14 radix-2 stages,
decimation in frequency, with natural input order. The data path is 18 bits per component. In the
one-path form each stage has a delay feedback loop (8,192 down to 1). In the two-path form the
first stage is a feed-forward butterfly on x[t] and x[t + 8,192], presented in the same cycle,
and each path runs the remaining 13 stages on 8,192-point frames. Path 0 then produces the even
bins and path 1 the odd bins. Both forms perform the same butterflies with the same operands,
which is why they agree bit for bit.

Scaling is block floating point with a fixed step:

* The block exponent is chosen once, at the transform input, by where the source places its data
  in the 18-bit word (see the table below).
* Each radix-2 stage halves its outputs, so the block exponent grows by one per stage
  and by 14 per transform. The halving rounds half to even: with s = a ± b, the output is
  (s + s[1]) >> 1, where s[1] is bit 1 of s.
* A twiddle multiply uses 17-bit twiddles scaled by 2^15 and rounds half to even: with
  p = x w, the output is (p + 2^14 − 1 + p[15]) >> 15.
* Because the stages halve and twiddles have unit magnitude, magnitudes do not grow. Any input
  with magnitude below 2^17 therefore cannot overflow, and no saturation is needed inside the
  core.

Twiddles come from a 2,049-entry first-octant table (``bbp_acq_twiddle_rom``), generated with the
mixer table by ``rtl/acq/gen_acq_tables.py``. The inverse transform runs on the same core by
swapping real and imaginary parts at its input, which yields the inverse (times N) with its real
and imaginary parts swapped, so the squared magnitude needs no swap back.

Output slot t of a frame holds bin bitrev14(t) (one path). With two paths, path p at slot t
holds bin 2·bitrev13(t) + p. Against NumPy's FFT divided by 16,384, the core stays within
1 LSB RMS and 8 LSB peak per component.

Because every rounding is half to even, the rounding errors have zero mean. Each halving adds an
error of 0 or ±1/2 LSB per component (variance 1/8), and each twiddle product adds one of
variance 1/12. Every later stage halves the variance again, so a transform adds a variance of
about 0.28 LSB² per component wherever its input comes from. Rounding half up would instead add
a quarter of an LSB to every halving on average. The stages that only add would carry these
offsets to bin 0 and its neighbours, about 3.5 LSB per component at bin 0, which in a correlation
raises the surface at code phases near 0.

.. list-table:: FFT input placement
   :header-rows: 1

   * - Frame
     - Input
     - Scale
   * - snapshot block
     - 4-bit samples
     - × 2^13
   * - replica
     - ±1
     - × 2^16
   * - correlation
     - Y conj(R), at most 2 × 127^2 in magnitude
     - × 4, after the block alignment shift

Stored spectra
--------------

A transform output passes through a reorder buffer of 16 banks, which turns the bit-reversed
slots into natural-order words of 16 bins. The largest component M of the frame is tracked on the
way in. The spectrum is stored with 8-bit mantissas and one exponent e per block:

* e = max(0, L − 7), where L is the bit length of M.
* mantissa = clamp(floor(x / 2^e + 1/2), −127, 127).

The five snapshot spectra and the replica spectrum are stored this way. The replica spectrum is
rebuilt for each search.

Search
------

A write to ``SEARCH`` queues one search (slot, replica options, first bin and bin count). The
queue holds four searches besides the one that runs. It counts as full until the cycle after a
search has left it, so a write that meets the start of a search can still be refused. A search
starts when the snapshot is held and the engine is idle, and it proceeds as follows:

1. The pilot code words of the slot are fetched over ``bbp_code_if`` as requester
   ``NUM_REQ`` − 1, 128 words for a 4,092-chip code or 32 for a 1,023-chip code.
2. The replica sample s (0 to 16,383) lies in half-chip h = floor(s × 1,023 / 2,048). Its chip is
   floor(h / 2), folded modulo 1,023 for a short code. It is −1 for a code bit of 1, and with
   BOC(1,1) it is negated again when h is odd. The replica is transformed and stored.
3. For each bin b from the first bin on, and each block, the correlation spectrum
   Z[k] = Y[k] conj(R[(k − b) mod 16,384]) is formed. Rotating the replica rather than the
   snapshot leaves the surface values unchanged. Each product is shifted right, rounding half
   to even, by the difference between the largest block exponent and the exponent of that block,
   so that all blocks are added at one scale. It is then inverse-transformed.
4. The squared magnitude of each output is saturated to 32 bits and added, saturating, into a
   16,384-entry accumulator, which the first block of each bin overwrites.
5. On the last block of each bin the bin's largest cell is found. The search peak is the largest
   of these. Ties go to the lower code phase within a bin and to the earlier bin across bins.
6. The peak bin b* and its neighbours b* − 1 and b* + 1 are correlated again at the peak code
   phase n*. This gives the neighbour values, and for b* the second peak and the surface sum.
7. The overlay rule below is applied, the code phase and Doppler are refined (see below), and
   the result record is sent.

The code phase n is the lag of the circular correlation, so the received primary-code epoch lies
at resampled sample n of each block. The epoch is close to input sample
``SNAP_INDEX`` + (n × 5,115 − ``SNAP_PHASE``) / 512. The integrate-and-dump window places the
peak about half a resampled sample early.

The second peak is the largest cell of bin b* whose code phase differs from n* by more than 4
samples (one chip), circularly. The surface sum is the 48-bit sum of all cells of bin b*.

With a short code the replica repeats every 4,096 samples, so the surface does too. The code
phase is then meaningful modulo 4,096, any of the four copies of the peak can be reported, and the
second peak is normally another copy of it.

Overlay rule
~~~~~~~~~~~~

An overlay (secondary-code) sign change inside a 4 ms block splits the block's coherent sum. With
the epoch at mid-block and overlay bits 010101, the true bin sums to nearly zero and about 0.41 of
its power appears in each neighbour, so the plain surface reports a bin 250 Hz off. To avoid
this, the engine re-correlates the three bins b* − 1, b*, b* + 1 at n* with the replica and with
a copy of it negated from the epoch to the end of the replica (samples below 16,384 − n*, taken
modulo 16,384). Both powers of each block are brought to one exponent and the larger is kept. The
five kept powers are summed per bin. A neighbour's sum must beat that of b* outright to be
chosen, and if both neighbours tie, b* − 1 is taken. When the rule moves the bin, flag bit 2 of
the record is set. The peak value and the neighbour values stay those of the plain surface at
b*, and the code phase is refined from it as described next.

Refined code phase and Doppler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reported code phase and bin are chosen from refined estimates rather than from the surface
cell alone. Let P0 be the peak value at n*, and P− and P+ the values of bin b* at n* − 1 and
n* + 1 (modulo 16,384). The code phase offset is

  q = floor(128 × abs(P+ − P−) / (P0 − min(P−, P+))), or 0 when the divisor is 0.

The refined code phase C, in units of 1/256 sample, is 256 n* + 128 + q when P+ ≥ P− and
256 n* + 128 − q otherwise, modulo 2^22. The term 128 moves the estimate half a sample later to
undo the delay of the integrate-and-dump window. The reported code phase is
floor((C + 128) / 256) modulo 16,384, which is n* + 1 or n*.

The refined Doppler starts from the reported bin c (after the overlay rule) and uses the overlay
metrics M of the three bins, the sums of the five kept block powers described in the overlay
rule. Let s = +1 when the offset lies above c and −1 when it lies below. When c = b*, both
neighbours are used. With Ma the larger and Mb the smaller of M(b* − 1) and M(b* + 1), s = +1
when M(b* + 1) ≥ M(b* − 1), and the offset is

  d = min(128, floor(256 × (isqrt(Ma) − isqrt(Mb)) / (isqrt(Ma) + isqrt(Mb)))), or 0 when the
  divisor is 0.

When the overlay rule moved c away from b*, the other bin is b*, s = +1 when b* lies above c, and
the offset is

  d = floor(256 × isqrt(M(b*)) / (isqrt(M(c)) + isqrt(M(b*)))), or 0 when the divisor is 0.

Here isqrt is the integer square root (floor). The refined Doppler is 256 c + s d, a 16-bit two's
complement number in units of 1/256 bin (about 0.98 Hz), so it always rounds to the reported bin.

A signal at δ bins above a bin centre has coherent magnitudes proportional to 1/\|k − δ\| in the
bins k = −1, 0 and 1 around it, so both forms return δ exactly without noise. The two-neighbour
form gives the noise of both neighbours the same weight, so near the centre of a bin, where both
neighbours hold mostly noise, it does not lean toward the stronger one. Its measured accuracy is
given under Timing.

Result record
-------------

A search sends one ``REC_ACQ_RESULT`` record of four beats as producer 2.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - type, ``REC_ACQ_RESULT`` (0x04)
   * - 0
     - 15:8
     - length, 4
   * - 0
     - 23:16
     - code slot
   * - 0
     - 31:24
     - flags: bit 0 accumulator saturated, bit 1 discontinuity in the snapshot, bit 2 bin moved
       by the overlay rule
   * - 0
     - 45:32
     - reported code phase, floor((C + 128) / 256) (samples at 4.096 Msps)
   * - 0
     - 55:48
     - reported bin, two's complement (Doppler = bin × 250 Hz from the center frequency)
   * - 0
     - 63:56
     - surface exponent, 2 × (largest block exponent + replica exponent)
   * - 0
     - 127:64
     - snapshot start sample index
   * - 1
     - 31:0
     - peak value
   * - 1
     - 63:32
     - value of bin b* − 1 at n*
   * - 1
     - 95:64
     - value of bin b* + 1 at n*
   * - 1
     - 127:96
     - second peak value
   * - 2
     - 47:0
     - surface sum of bin b*
   * - 2
     - 61:48
     - code phase of the second peak
   * - 2
     - 76:64
     - resampler phase at the snapshot start
   * - 2
     - 127:96
     - search cycles, from the start of the search to the record
   * - 3
     - 31:0
     - value of bin b* at n* − 1 (P−)
   * - 3
     - 63:32
     - value of bin b* at n* + 1 (P+)
   * - 3
     - 85:64
     - refined code phase C, 1/256 sample
   * - 3
     - 111:96
     - refined Doppler, two's complement, 1/256 bin
   * - 3
     - 125:112
     - code phase n* of the surface peak

Bits not listed are 0.

Surface values of one search share the surface exponent, so ratios between them need no
scaling. ``irq_acq_done`` pulses for one cycle when the last beat of the record is taken.

Surface records
---------------

When bit 23 of ``SEARCH`` is set, the search also writes the surface of every scanned bin as
``REC_ACQ_SURFACE`` records. The accumulator holds the surface in FFT output order, and the
records copy it in that order: slot t (0 to 16,383) holds the cell of code phase bitrev14(t),
where bitrev14 reverses the 14 bits of t. Each record carries 32 cells, so a bin takes 512
records, sent in slot order.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - type, ``REC_ACQ_SURFACE`` (0x05)
   * - 0
     - 15:8
     - length, 9
   * - 0
     - 23:16
     - code slot
   * - 0
     - 31:24
     - flags: bit 0 accumulator saturated in this search so far, bit 1 discontinuity in the
       snapshot
   * - 0
     - 45:32
     - first slot t0 of the record, a multiple of 32
   * - 0
     - 55:48
     - bin, two's complement
   * - 0
     - 63:56
     - surface exponent, as in the result record
   * - 0
     - 127:64
     - snapshot start sample index
   * - 1 to 8
     - 32k + 31:32k
     - cell of slot t0 + 4 (beat − 1) + k, for k = 0 to 3

Bits not listed are 0.

After the last block of a bin the engine sends the bin's 512 records before it starts the next
bin. It does not drop them. It waits whenever the record FIFO refuses a record, so the scan runs
at the pace of the DMA. The records of a search come in bin order and before its result record.
Records of the other producers can be taken between any two surface records. The three bins of
the overlay rerun are not sent. The host admits a surface record only while 448 beats of the
record FIFO stay free after it (see the record FIFO), so surface records never hold more than 64
beats and tracking records keep the rest.

Surface accuracy
----------------

The surface differs from that of an ideal floating-point search on the same requantized snapshot,
with unscaled forward FFTs, no stored mantissas and no rounding. The difference comes from the
8-bit mantissas of the stored spectra, the alignment of the block products and the roundings in
the core. These errors are independent. The alignment and the core round half to even, so their
errors have zero mean. The mantissas round half up, but the mean this leaves is common to every
bin of a spectrum, so the correlation spreads it over all code phases like the rest of the error.
A cell is the sum over the five blocks of ``|z|^2``, where z is one output of the inverse
transform in core LSBs. The error of z has the variance

  σ² = (16 / 16,384) × (S_R v_Y + S_Y v_R + v_Y v_R + v_A) + 0.56

with these terms:

* S_Y and S_R are the mean squared magnitudes of the snapshot mantissas (at the largest block
  exponent e_top) and of the replica mantissas.
* v_Y = (1/6 + 0.56 / 4^e) / 4^(e_top − e) is the error variance of a snapshot mantissa of block
  exponent e. The 1/6 is the rounding of both parts and 0.56 / 4^e the forward transform's own.
* v_R = 1/6 + 0.56 / 4^e_R likewise for the replica mantissas, of exponent e_R.
* v_A is 1/4 when the block's products are shifted for alignment, and 0 otherwise. A shift of k
  adds 1/6 + 1/(3 × 4^k) when the dropped bits are evenly spread, which is at most 1/4.
* 16 / 16,384 is the gain from the core input (products times 4) to one output, and 0.56 the
  inverse transform's own rounding (0.28 for each part).

σ² is the largest of the five blocks' values. With m the ideal cell value in cell units, the
cell's error then has a mean of 5σ² and a standard deviation of √(2σ²m + 5σ⁴), and the design
keeps every cell within

  E(m) = 5σ² + 6 √(2σ²m + 5σ⁴)

of m. Six standard deviations of a near-Gaussian error are exceeded by chance at fewer than one
cell in 10^8. A worst-case sum of the same roundings would exceed the peak itself and is not
given. In ratios to the peak, with d the design's cells, p the design's peak cell and m the
ideal cells, every cell c meets

  \|d_c / d_p − m_c / m_p\| ≤ (E(m_c) + (m_c / m_p) E(m_p)) / (m_p − E(m_p)).

The ideal cells are converted to cell units by the factor 2^(6 − x), where x is the surface
exponent, because a cell holds 64 / 4^(e_top + e_R) times ``|ifft(fft(y) conj(fft(r)))|^2``
summed over the blocks. For example, at 40 dB-Hz with a peak of about 19,500 cell units and
σ² = 0.73, a cell at half the peak may differ by 0.066 of the peak and a cell at 0.05 of it by
0.015.

Registers
---------

The registers sit at offsets from ``REG_ACQ_BASE`` (0x05000). A register answers in the cycle
after the request. An offset not listed, and the refusals given below, answer SLVERR and change
nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``CONTROL``
     - W
     - bit 0: arm a capture. Refused while a capture or a search runs. Reads 0.
   * - 0x004
     - ``STATUS``
     - R
     - bit 0 capturing, bit 1 snapshot held, bit 2 searching, bit 3 queue full, bits 6:4 queued
       searches, bit 7 discontinuity in the snapshot, bit 8 last search saturated, bits 31:16
       completed searches
   * - 0x008
     - ``CONFIG``
     - RW
     - bits 1:0 band, bits 7:4 requantization shift (reset 6). Written when byte 0 is enabled.
       A band number of ``NUM_BANDS`` or more is refused.
   * - 0x00C
     - ``CENTER``
     - RW
     - mixer frequency word, cycles per input sample × 2^32 (reset 0)
   * - 0x010
     - ``SEARCH``
     - W
     - queue a search: bits 5:0 slot, bit 6 BOC(1,1), bit 7 short code (1,023 chips repeated
       four times), bits 15:8 first bin (two's complement), bits 22:16 bin count (1 to 81),
       bit 23 write surface records. Refused when the queue is full or the count is 0 or
       above 81.
   * - 0x014
     - ``SNAP_INDEX_LO``
     - R
     - snapshot start sample index, bits 31:0
   * - 0x018
     - ``SNAP_INDEX_HI``
     - R
     - snapshot start sample index, bits 63:32
   * - 0x01C
     - ``SNAP_PHASE``
     - R
     - bits 12:0 resampler phase at the snapshot start
   * - 0x020
     - ``RESULT_POSITION``
     - R
     - bits 13:0 reported code phase, bits 23:16 reported bin, bits 29:24 slot
   * - 0x024
     - ``RESULT_PEAK``
     - R
     - peak value
   * - 0x028
     - ``RESULT_PREVIOUS``
     - R
     - value of bin b* − 1 at the peak code phase
   * - 0x02C
     - ``RESULT_NEXT``
     - R
     - value of bin b* + 1 at the peak code phase
   * - 0x030
     - ``RESULT_SECOND``
     - R
     - second peak value
   * - 0x034
     - ``RESULT_SECOND_PHASE``
     - R
     - bits 13:0 second-peak code phase, bits 23:16 surface exponent
   * - 0x038
     - ``RESULT_SUM_LO``
     - R
     - surface sum, bits 31:0
   * - 0x03C
     - ``RESULT_SUM_HI``
     - R
     - surface sum, bits 47:32
   * - 0x040
     - ``RESULT_CYCLES``
     - R
     - search cycles of the last result
   * - 0x044
     - ``RESULT_REFINED_PHASE``
     - R
     - bits 21:0 refined code phase C
   * - 0x048
     - ``RESULT_REFINED_DOPPLER``
     - R
     - bits 15:0 refined Doppler, two's complement, 1/256 bin

``CONFIG`` resets to 0x60, and every other register reads 0 after reset. Bits not listed read as
0. The completed-search count in ``STATUS`` wraps at 16 bits. ``CONTROL`` and ``SEARCH`` act on any
write, whatever its strobes, and a write to ``CONTROL`` with bit 0 clear is acknowledged and does
nothing. ``CENTER`` honours the strobes byte by byte. A write to a register marked R and a read of
``SEARCH`` answer SLVERR.

Bin numbers are 8-bit two's complement and the Doppler wraps with them, so the bin after 127 is
−128. A search with first bin 126 and count 4, for example, covers bins 126, 127, −128 and −127
(+31.5, +31.75, −32 and −31.75 kHz), and every reported bin number names the Doppler that was
searched. Keep the first bin plus the count less one within −128 to 127.

The result registers change together, in the cycle in which the last record beat is taken, and
the completed-search count in ``STATUS`` counts up in the same cycle. To read a consistent result,
read ``STATUS`` before and after the result registers and repeat if the count changed.

Order, resets and limits
------------------------

Searches run in the order they were queued. A capture command is refused while a search runs or
waits to start its record, so a queued search always uses the snapshot that was held when it
started. A capture discards the held snapshot at once, and searches queued behind it wait for the
new one. A capture write decoded in the cycle in which a queued search would start is accepted, and
the search waits for the new snapshot. A core reset empties the queue, drops the snapshot and any
search in progress without a result record or further surface records, and returns the registers to
their reset values. The register bus answers from the first cycle after reset. The engine needs
32,768 cycles after reset before it can transform, which is far less than one captured block.

The result record and every surface record are offered as whole records, and the engine waits
for the host to take each one. It drops neither.

Timing
------

A search on a held snapshot takes 437 transforms (405 for the scan, 15 for the rerun of three
bins, one replica, one flipped replica and 15 for the flipped rerun) plus pipeline fill, the
code fetch and about 50 cycles of refinement. With two paths a transform takes 8,192 cycles and
with one path 16,384. With surface records each bin also waits for the FFT pipeline to drain
and for its 512 records (4,608 beats) to be taken, so the search time then depends on the DMA.

.. list-table:: Measured in the unit testbench
   :header-rows: 1

   * - Figure
     - Result
     - Target
   * - search time, two paths, 81 bins
     - 3,623,720 cycles (9.84 ms)
     - 3,682,800 cycles (10 ms)
   * - search time, one path, 81 bins
     - 7,244,586 cycles (19.67 ms)
     - 3,682,800 cycles (10 ms), missed
   * - search time with surface records, two paths, 81 bins
     - 4,921,233 cycles (13.36 ms)
     - none
   * - seeds right at 40 dB-Hz (seeds 1001 to 1050)
     - 47 of 50 (ideal search 47 of 50)
     - 48 of 50, missed
   * - refined code phase error, same seeds
     - 0.131 sample RMS, 0.347 largest
     - none
   * - refined Doppler error, same seeds
     - 33.2 Hz RMS, 106.5 Hz largest
     - none

The surface figure was measured with a record host that takes a header in three cycles of four
and never waits for memory.

A search counts as right when it reports the bin nearest the true Doppler and a code phase
within one sample of the true one. The reported bin agreed with the NumPy model of this
specification for all 50 seeds, and the reported code phase within one sample. The three misses (seeds 1012, 1044 and 1049) have a Doppler
within 13 Hz of a bin edge, where the overlay rule picked the other bin. The ideal search of the
model also misses three seeds of this kind (1012, 1044 and 1047), so these misses are not a loss of
the fixed-point steps. When the FFT still rounded half up, the model showed that neither the
requantization, the 8-bit spectra with their exponents nor the halving at every FFT stage changes
the reported bin or the peak code phase n* of any of the 50 seeds. That comparison has not been
repeated with the present rounding, which left the hits and misses unchanged. Before the code phase was refined, one more seed (1026) reported n* 1.02 samples before
the truth, because of the half-sample delay of the integrate-and-dump window.

Memories
--------

Each memory is a one-port ``bbp_ram_sp``, tiled by ``bbp_acq_ram`` so that each instance over
4,096 bits is one fakeram shape.

.. list-table::
   :header-rows: 1

   * - Memory
     - Words × bits
     - Tiles
   * - capture buffer, two halves
     - 2 × 256 × 256
     - 2 of 256x256
   * - reorder buffer, 16 banks
     - 16 × 1,024 × 36
     - 16 of 2048x39
   * - snapshot spectra, two halves
     - 2 × 2,560 × 256
     - 20 of 256x256
   * - replica spectrum, two halves
     - 2 × 512 × 256
     - 4 of 256x256
   * - accumulator, two banks
     - 2 × 1,024 × 256
     - 8 of 256x256
   * - FFT delay lines per path (8,192 to 128)
     - two entries of 39 bits per word
     - 2048x39, 256x128, 128x64 and 64x28

Verification
------------

The unit testbenches sit in ``dv/units/acq``. They call ``dv/units/acq/acq_model.py`` (Python
with NumPy) to make their stimulus and expected values, and they find it from the repository root
or from a build folder up to five levels below it (the plusarg ``+acq_root=DIR`` names the root).
They write their files under ``build/acq`` in the folder they run in, and the plusarg
``+acq_work=DIR`` moves them. Seeds are fixed in the testbenches.

.. list-table::
   :header-rows: 1

   * - File list
     - What it checks
   * - ``tb_acq_fft.f``
     - Five frames (uniform and Gaussian noise, a tone, an impulse, an inverse transform) through
       both FFT forms: bit-identical results, equal to the bit-exact model of the core in
       ``acq_model.py``, within 1 LSB RMS and 8 LSB peak of NumPy, and a mean error within
       0.05 LSB per component
   * - ``tb_acq.f``
     - Two paths. Seed 1001 at 40 dB-Hz over 81 bins against the NumPy surface model and the
       truth, the 10 ms search time, surface records over three bins, plain and with a gain
       step inside the snapshot, register refusals, the
       queue, a reset in mid-search with an access in the first cycle after it, the overlay 010101
       case and a short BPSK code on band 1 with a discontinuity in the snapshot. The plusarg
       ``+acq_surface_full`` adds a surface search over all 81 bins and prints its time.
   * - ``tb_acq_one.f``
     - One path. Seed 1001 at 40 dB-Hz over 81 bins with its search time, and the surface records
       over three bins, plain and with a gain step inside the snapshot
   * - ``long_acq.f``
     - Seeds 1001 to 1050 at 40 dB-Hz, the hit count and the ideal search's hit count.
       ``dv/units/acq/run_long.sh`` builds it and runs it as parallel jobs.

The NumPy model applies this specification (mixer table, resampler, requantization, overlay rule,
refinement) in floating point from the samples the testbench feeds. The testbench writes
``CENTER`` 88 samples after its feed starts, so the mixer phase must count from the snapshot start
rather than from reset. The design must report the
same bin and a code phase within one sample. Its neighbour ratios to the peak must agree within
0.05, its second-peak ratio within 10 % plus 0.02 and its sum ratio within 5 %. When the surface
peak lies at the same n*, the refined code phase must agree within 0.1 sample and the refined
Doppler within 0.05 bin. When the two neighbour metrics of b* differ by less than 0.05 of the
largest of the three metrics, the fixed-point and NumPy metrics may order them differently, so
the offset may take either sign and only its size is compared. The stimulus is an E1-like signal with a random 4,092-chip code,
BOC(1,1), a 25-bit overlay, Doppler, code delay and noise at the set C/N0, quantized to the 3-bit
front-end levels. These comparisons, and the overlay flag, are made only when NumPy's surface
peak exceeds the largest cell of every other bin by more than a factor of 1.1. In a closer tie the
fixed-point surface may peak in the other bin.

The surface records are checked for their count, order and header fields. The largest cell over
all bins must equal the peak value of the result record at n*, and its neighbours must equal P−
and P+. For this stimulus (seed 1001 at 40 dB-Hz, bins −14 to −12), every cell of the middle
bin, divided by the peak value, must lie within 0.03 of the NumPy surface divided by its peak.
This is a tolerance of the testbench. The same cells must also lie within the bound given under
Surface accuracy, which holds for every signal, and must equal bit for bit the cells that the
model computes with every fixed-point step of this specification (core transforms, stored
mantissas and product alignment). The gain-step search repeats these checks on seed 1001 with
the input scaled by 0.25 from input sample 400,000, so that the last blocks of the snapshot carry
smaller exponents and their products are shifted for alignment. It must shift at least two
blocks.

The top-level case ``acq_surface`` runs a 21-bin search with surface records under DMA
backpressure. The testbench keeps the band's samples from the front-end interface by strobe count
since core reset, and they must equal the C model's front-end samples over the snapshot input. The
snapshot is rebuilt from them as specified here. Every cell of every bin must equal the cell of
the bit-exact model and lie within the bound of Surface accuracy against the floating-point
surface of that snapshot.

The model also runs an ideal search for each seed, with a true exponential mixer, an
integrate-and-dump window centred on each output instant, no requantization and floating-point
transforms, on the same bin grid, blocks and decision rule. Its command ``losses`` repeats a
seed's search with one fixed-point step at a time (requantization, resampling, stored 8-bit
spectra and exponents, halving at every FFT stage) to find the step that loses a seed.

