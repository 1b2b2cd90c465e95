Acquisition engine
==================

The acquisition engine (``bbp_acq``) captures a 20 ms snapshot of one band and searches it for
one code slot at a time. The snapshot is resampled to 4.096 Msps, so one 4,092-chip E1 code
period is 16,384 samples, and is held as the spectra of five 4 ms blocks. A search
correlates those spectra with the spectrum of a local replica over up to 81 Doppler bins of
250 Hz, adds the five blocks noncoherently and reports the strongest cell as a result record and
in registers. Searches are queued and run against the held snapshot until you capture a new one.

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

* p(k) is bits 31:26 of k × ``CENTER`` modulo 2^32.
* c = round(31 cos(2πp/64)) and s = round(31 sin(2πp/64)), rounded half up.
* The mixed sample is (i c + q s) + j (q c − i s).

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

If ``fe_in.discontinuity`` is seen during the capture, ``STATUS.discontinuity`` is set and the
result records of that snapshot carry flag bit 1.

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
  and by 14 per transform. The halving rounds half up: (a ± b + 1) >> 1.
* A twiddle multiply uses 17-bit twiddles scaled by 2^15 and rounds half up:
  (x w + 2^14) >> 15.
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
queue holds four searches besides the one that runs. A search starts when the snapshot is held
and the engine is idle, and it proceeds as follows:

1. The pilot code words of the slot are fetched over ``bbp_code_if`` as requester
   ``NUM_REQ`` − 1, 128 words for a 4,092-chip code or 32 for a 1,023-chip code.
2. The replica sample s (0 to 16,383) lies in half-chip h = floor(s × 1,023 / 2,048). Its chip is
   floor(h / 2), folded modulo 1,023 for a short code. It is −1 for a code bit of 1, and with
   BOC(1,1) it is negated again when h is odd. The replica is transformed and stored.
3. For each bin b from the first bin on, and each block, the correlation spectrum
   Z[k] = Y[k] conj(R[(k − b) mod 16,384]) is formed. Rotating the replica rather than the
   snapshot leaves the surface values unchanged. Each product is shifted right, rounding half
   up, by the difference between the largest block exponent and the exponent of that block, so that
   all blocks are added at one scale. It is then inverse-transformed.
4. The squared magnitude of each output is saturated to 32 bits and added, saturating, into a
   16,384-entry accumulator, which the first block of each bin overwrites.
5. On the last block of each bin the bin's largest cell is found. The search peak is the largest
   of these. Ties go to the lower code phase within a bin and to the earlier bin across bins.
6. The peak bin b* and its neighbours b* − 1 and b* + 1 are correlated again at the peak code
   phase n*. This gives the neighbour values, and for b* the second peak and the surface sum.
7. The overlay rule below is applied, and the result record is sent.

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
the record is set. The code phase, the peak value and the neighbour values stay those of the
plain surface at b*.

Result record
-------------

A search sends one ``REC_ACQ_RESULT`` record of three beats as producer 2.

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
     - length, 3
   * - 0
     - 23:16
     - code slot
   * - 0
     - 31:24
     - flags: bit 0 accumulator saturated, bit 1 discontinuity in the snapshot, bit 2 bin moved
       by the overlay rule
   * - 0
     - 45:32
     - code phase n* (samples at 4.096 Msps)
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

Surface values of one search share the surface exponent, so ratios between them need no
scaling. ``irq_acq_done`` pulses for one cycle when the last beat of the record is taken.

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
       four times), bits 15:8 first bin (two's complement), bits 22:16 bin count (1 to 81).
       Refused when the queue is full or the count is 0 or above 81.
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
     - bits 13:0 code phase, bits 23:16 reported bin, bits 29:24 slot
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

``CONTROL`` and ``SEARCH`` act on any write, whatever its strobes. Bin numbers are 8-bit two's
complement, so the first bin plus the count less one should stay within −128 to 127. Beyond that
the bins still advance by 250 Hz but their numbers wrap.

The result registers change together, in the cycle in which the last record beat is taken.

Order, resets and limits
------------------------

Searches run in the order they were queued. A capture command is refused while a search runs or
waits to start its record, so a queued search always uses the snapshot that was held when it
started. A capture discards the held snapshot at once, and searches queued behind it wait for the
new one. A core reset empties the queue, drops the snapshot and any search in progress without a
record, and returns the registers to their reset values. The register bus answers from the first
cycle after reset. The engine needs 32,768 cycles after reset before it can transform, which is
far less than one captured block.

The result record is offered as one whole record and the engine waits for the host to take it.
It does not drop results.

Timing
------

A search on a held snapshot takes 437 transforms (405 for the scan, 15 for the rerun of three
bins, one replica, one flipped replica and 15 for the flipped rerun) plus pipeline fill and the
code fetch. With two paths a transform takes 8,192 cycles and with one path 16,384.

.. list-table:: Measured in the unit testbench
   :header-rows: 1

   * - Figure
     - Result
     - Target
   * - search time, two paths, 81 bins
     - 3,623,656 cycles (9.84 ms)
     - 3,682,800 cycles (10 ms)
   * - search time, one path, 81 bins
     - 7,244,520 cycles (19.67 ms)
     - 3,682,800 cycles (10 ms), missed
   * - seeds right at 40 dB-Hz (seeds 1001 to 1050)
     - 46 of 50
     - 48 of 50, missed

A search counts as right when it reports the bin nearest the true Doppler and a code phase
within one sample of the true one. The reported bin and code phase agreed with the NumPy model of
this specification for all 50 seeds. Three misses had a Doppler within 13 Hz of a bin edge, where
the two bins are equally likely, and in two of them the overlay rule moved a correct bin across
the edge. The fourth reported the right bin with a code phase 1.02 samples before the truth,
which is the half-sample integrate-and-dump delay plus noise. The overlay rule moved the bin in
8 of the 50 searches and 6 of those moves were right.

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
       both FFT forms: bit-identical results, and within 1 LSB RMS and 8 LSB peak of NumPy
   * - ``tb_acq.f``
     - Two paths. Seed 1001 at 40 dB-Hz over 81 bins against the NumPy surface model and the
       truth, the 10 ms search time, register refusals, the queue, a reset in mid-search with an
       access in the first cycle after it, the overlay 010101 case and a short BPSK code on band 1
       with a discontinuity in the snapshot
   * - ``tb_acq_one.f``
     - One path. Seed 1001 at 40 dB-Hz over 81 bins, and the search time
   * - ``long_acq.f``
     - Seeds 1001 to 1050 at 40 dB-Hz and the hit count. ``dv/units/acq/run_long.sh`` builds it
       and runs it as parallel jobs.

The NumPy model applies this specification (mixer table, resampler, requantization, overlay rule)
in floating point from the samples the testbench feeds. The design must report the same bin and a
code phase within one sample. Its neighbour ratios to the peak must agree within 0.05, its
second-peak ratio within 10 % plus 0.02 and its sum ratio within 5 %. The stimulus is an E1-like signal with a random 4,092-chip code,
BOC(1,1), a 25-bit overlay, Doppler, code delay and noise at the set C/N0, quantized to the 3-bit
front-end levels.

Not built
---------

The diagnostic surface mode, which writes the surface of each bin through the DMA, is not built.
