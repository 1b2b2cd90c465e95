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

The core clock runs exactly nine cycles per sample. The two clocks are unrelated in phase. A block
is 4,092 samples (100 us), so 1 ms is exactly ten blocks and one block lasts 36,828 core cycles.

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
     - two's complement I and Q per band, sampled on the rising edge of ``clk_sample``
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
     - level interrupt
   * - ``pps_out``
     - out
     - 1
     - pulse per second
   * - ``time_mark_in``
     - in
     - 1
     - asynchronous time-mark input

Both resets are asserted asynchronously and released synchronously by a synchronizer inside the
block. Each reset may be asserted alone. What a reset of each domain does is given in the sample
path and host sections. No port accepts a transfer while the logic behind it is in reset.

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
