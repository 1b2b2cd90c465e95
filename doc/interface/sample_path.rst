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
FIFO holds a sample and at least 9 cycles have passed since the previous pop. With
``clk_sample`` at exactly one ninth of ``clk`` the core pops once every 9 cycles. The band enable
is applied after the pop, so a disabled band still pops its sample and delivers zero in its
place.

Each popped sample goes through its band's front end and appears on ``fe_out`` 4 cycles after
the pop. One ``fe_out.valid`` strobe carries one sample of every band, and strobes are at least 9
cycles apart. The time base counts these strobes, so the time index of a sample is the number of
strobes before it since the last core reset.

Samples are numbered in the ``clk_sample`` domain. Sample *n* is the one captured at the *n*-th
rising edge of ``clk_sample`` at which the front end sees ``rst_sample_n`` high, counted from 1
after the last sample-domain reset. A core reset does not restart this count. Use
``SP_RESTART_SAMPLE`` and ``SP_RESTART_INDEX`` to pair a time index with a sample number.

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
still integrates it exactly once. It leaves the DC estimate and both notch filters unchanged
and counts up ``BAND_BLANKED``. The hold count is cleared by a core reset and does not advance while the band
is disabled.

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
sample. The copies change together in one cycle. To read a consistent set, read
``BAND_AGC_WINDOWS`` before and after the other registers and repeat if it changed.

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
break carries ``fe_out.discontinuity``. In the cycle after that strobe ``irq_disc`` is high for
one cycle, the ``DISCONTINUITY`` status bit is set, ``SP_DISCONTINUITIES`` counts up and
``SP_RESTART_INDEX`` takes the time index of the flagged sample. ``SP_RESTART_SAMPLE`` holds its
sample number. The time base does not jump at a break. It keeps counting delivered samples, and
the lost samples are simply not counted.

A break has one of three causes.

Overflow
   When the FIFOs are full at a ``clk_sample`` edge, the captured sample is dropped on every
   band. The next sample written carries an overflow mark. When it is popped, the ``OVERFLOW``
   status bit is set and ``SP_OVERFLOWS`` counts up. It is then delivered with the discontinuity
   flag as above.

Sample-domain reset
   While ``rst_sample_n`` is low no sample is written. The reset empties every band FIFO,
   including samples written before it that the core has not yet popped. The core keeps running
   and delivers nothing until samples arrive again. The first sample after the reset is flagged,
   and it is sample 5 for any reset length and any phase of the two clocks. The FIFO restart
   starts when the reset ends, and its core-side steps take well under one sample period at the
   9 to 1 clock ratio. ``SP_RESTART_SAMPLE`` reports the number as well.

Core reset
   While ``rst_n`` is low the unit does not answer the register bus, delivers nothing, and every
   register returns to its reset value. The FIFOs are emptied and the write side refuses
   samples until the core has left reset. Samples written in the few ``clk_sample`` edges before
   the write side learns of the reset are discarded. Every sample delivered after the reset was
   captured after ``rst_n`` rose. The first one has time index 0 and carries no discontinuity
   flag, because the time base starts there. ``SP_RESTART_SAMPLE`` gives its sample number.

Two breaks with no sample delivered between them produce one flag.

FIFO reset handshake
--------------------

``bbp_afifo`` has a synchronous reset per side, and a reset of either side empties the whole
FIFO. The write side raises a restart request while its reset is low and drops it when it sees
the acknowledgement after the reset. The read side discards its contents (``rempty`` high, read
pointer following the write pointer) while its own reset is low or the request is seen, and
returns an acknowledgement until the request has dropped and it sees the write pointer at zero.
The write side sets its pointer to zero and refuses writes (``wbusy`` high) while it sees the
acknowledgement. The write pointer therefore moves by more than one step only while the read side
ignores it. A reset of any length, even one cycle, on either side completes the handshake. The
write side refuses writes while its reset is low and until the handshake has ended.

Ring
----

Each band has one ring of 2,048 words of 36 bits in a one-port RAM (``bbp_ram_sp``). Six
consecutive samples form a word, sample *p* of the word in bits 6\ *p*\ +5 to 6\ *p* as I in the
upper three bits and Q in the lower three. A block of 4,092 samples fills 682 words. Block
numbers count from 0 at core reset, and block *b* contains the samples with time indices
4,092\ *b* to 4,092\ *b* + 4,091. Block *b* is stored in slot *b* mod 3 at word addresses
682·(*b* mod 3) to 682·(*b* mod 3) + 681.

The writer writes a word every 54 cycles and the replay reads one every 6 cycles. Replay reads
take the port first, and a finished word waits at most 2 cycles for it.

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

The replay of block *k* returns block *k* only if, in the start cycle, *k* is less than
``blocks_complete`` and ``writer_block`` - *k* is at most 2. The ring does not check this, so the
scheduler must. Once such a replay has started it stays ahead of the writer, even if the writer
enters the block's slot during it. A replay started later would return samples of a newer block,
and the bound checker flags the start as an error.

Each ring keeps, per slot, the positions of the first and the last sample that arrived with
``fe_in.discontinuity`` in that block. A replay raises ``replay.discontinuity`` on exactly those
samples. Breaks between the first and the last of a block are not replayed. An integration lasts
at least 1 ms (10 blocks), so an integration that holds such a break also holds the first or the
last one and is flagged anyway.

Registers
---------

The front end answers the register region at ``REG_BAND_BASE``. Band *b* has a page at offset
0x100·\ *b*, and the sample-path page is at offset 0xF00. The register bus is acknowledged one
cycle after the request. An offset that is not listed, or a page of a band that is not built,
answers with an error. Writes to read-only registers are ignored and answered without error.
Byte strobes apply to every writable field.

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
     - Sample number of the first sample delivered after the last break or core reset. Read it
       after the flag or the first sample has been delivered.
   * - 0xF18
     - ``SP_RESTART_INDEX``
     - RO
     - 0
     - Time index of the last sample delivered with the discontinuity flag, modulo 2\ :sup:`32`.

Checks and tests
----------------

The bound checkers ``bbp_afifo_sva``, ``bbp_frontend_sva`` and ``bbp_ring_sva`` assert that no
FIFO is written when full or read when empty, that all bands are popped and delivered together,
that each notch filter has its terms ready before the next sample reaches it, that replay
requests meet the rule above, that no replay reads a word after the writer has
overwritten it, and that every replay stream starts 5 cycles after its start, runs in order
without a gap and ends with ``last`` on position 4,091.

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
       first and hold their output, against a model under random traffic.
   * - ``tb_frontend``
     - Every band output matches a behavioural model of the arithmetic above, bit for bit, under
       several configurations, a disabled band and pulse blanking with and without hold. The DC
       estimates, blanking counts and AGC statistics read back equal to the model.
       Sample-domain resets at every phase of the 9-cycle pop pattern, overflows from a sample
       clock 0.1% fast, and core resets in mid-traffic each give the flags, counters, interrupts
       and restart registers given above, with the bands still aligned. The register bus
       answers in the first cycle after a core reset. ``tb_frontend_one`` runs the same test on
       a one-band build.
   * - ``tb_notch``
     - Every band output of a three-band build matches a behavioural model of the notch
       arithmetic, bit for bit, and the zeros and lock bits read back equal to the model. The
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
     - Eight replays of every block at the sample rate return the written samples with the
       stated latency and break flags. Blocks two behind the writer replay correctly, one started
       just before the writer enters its slot still returns the old block, and blocks three behind
       are seen as overrun from ``writer_block``. A core reset in mid-replay leaves the ring idle,
       and writing resumes in the first cycle after it.

The table below gives the figures measured by ``tb_notch`` (seeds 0x0A0F0101 to 0x0A0F0303),
with the filters at the reset step shift or close to it. Frequencies are in cycles per sample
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
     - 35.1 dB
     - 0.08 dB
   * - Sweep
     - from 0.02, rising by 4·10\ :sup:`-6` per sample
     - 1.0
     - 31.8 dB
     - -0.07 dB
   * - Hop
     - -0.17 to 0.23, amplitude 5
     - 2.0
     - 46.1 dB
     - 0.10 dB
   * - Two tones
     - 0.11 at 4 and -0.27 at 3
     - 1.5
     - 36.8 and 43.7 dB
     - 0.30 dB
   * - No jammer
     - none
     - 1.5 to 2.5
     - none
     - 0.00 dB
   * - Frozen seed, *s* = 7
     - 0.13, amplitude 5
     - 1.5
     - 42.7 dB
     - not measured
