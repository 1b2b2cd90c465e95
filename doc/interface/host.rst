Host interface
==============

The host unit (``bbp_host``) owns the AXI4-Lite register port, the record FIFO, the record DMA and
the interrupt output. It decodes every register access and forwards those of other units over an
internal register bus, one access at a time. Records from the tracking loop, the measurement unit
and the acquisition engine are gathered in a 512-beat record FIFO and written by the DMA, in order,
into a circular buffer in memory.

Register port
-------------

The AXI4-Lite port has 20-bit byte addresses and 32-bit data. Addresses are word aligned and address
bits 1:0 are ignored. ``AWPROT`` and ``ARPROT`` are ignored. Write strobes are forwarded to the
units with the access and are honoured byte by byte in the host's own registers. Each unit section
states how that unit treats partial writes.

The port serves one transaction at a time, from acceptance to the response handshake. A write is
accepted when ``AWVALID`` and ``WVALID`` are both high, and ``AWREADY`` and ``WREADY`` are then
asserted together in that cycle. A read is accepted when ``ARVALID`` is high and no write is
offered. The response is held until ``BREADY`` or ``RREADY``, and the next transaction can be
accepted in the cycle after the response handshake.

When a write and a read are both offered in the same cycle, the write is served first. The read is
accepted after the write response handshake, so a read of the register just written returns the
written value. This holds for any pair of addresses, in the host's own regions and in every unit.

A register in the host's own regions answers two cycles after acceptance (the ``BVALID`` or
``RVALID`` cycle). An access forwarded to a unit is requested on the register bus in the cycle after
acceptance and answers in the cycle after the unit's acknowledge. A unit must acknowledge within 31
cycles of the request. If it does not, the host answers SLVERR with the response valid 32 cycles
after the request. This indicates a design error and fires an assertion in simulation. An address
that no region decodes, an unused offset inside a region and any access that a unit refuses answer
SLVERR. A read answered with SLVERR returns zero, and a write answered with SLVERR changes nothing.

While the core is in reset every ready output (``AWREADY``, ``WREADY``, ``ARREADY``) is low and
``BVALID`` and ``RVALID`` are low. The core reset ends two ``clk`` edges after the ``rst_n`` pin
rises, because the release passes a two-stage synchronizer. Counting the first rising edge of
``clk`` after the pin rises as edge 1, an access that is offered from the pin release on is accepted
in the cycle that begins at edge 2, the first cycle after reset ends. A transaction in progress when
reset is asserted is lost and has no response. All registers of the host return to their reset
values.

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
the final beat. The host takes one record at a time. When no record is being taken, the producers
with ``valid`` high are granted in round-robin order, starting after the producer granted last. The
granted producer's header is taken in that cycle (``ready`` high), and every later beat of the
record is taken in the cycle it is offered. Because ``valid`` stays high, this means one beat per
cycle. The header of the next record can be taken at the earliest in the cycle after the previous
record's last beat.

Admission is decided at the header from the length field. The record is admitted if its length does
not exceed the free beats of the FIFO. Beats stay in the FIFO until the DMA has written the record
and received its responses, or has dropped it. A record of the loop engine or the measurement unit
that does not fit is still taken beat by beat, but discarded, and the ``DROP_FIFO`` counter of its
type is incremented. These producers therefore never wait longer than one record of each other
producer. An acquisition record is never dropped at admission. Its ``ready`` stays low until it
fits, while records of the other producers are taken as usual, because acquisition is not real time
and waits for the DMA instead.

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

Every burst has these fixed attributes: ``AWSIZE`` 4 (16 bytes), ``AWBURST`` INCR, ``WSTRB`` all
ones, no ID. ``AWCACHE`` and ``AWPROT`` come from ``DMA_CTRL``. A record is written in one to three
bursts of at most 16 beats. A burst ends at the end of the record, before a 4 KB address boundary
and at the end of the buffer. Several records can be outstanding, and ``AWVALID`` can lead, follow
or coincide with ``WVALID``.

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
       waits to be published), bits 5:4 ``BRESP`` of the first failed response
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
     - firmware read offset, bits 31:4
   * - 0x018
     - ``DMA_WR_INDEX``
     - RO, RW when idle
     - 0
     - offset after the last published record, bits 31:4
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
     - records of type ``t`` (1 to 5) dropped at admission, saturates
   * - 0x060 + 4(t-1)
     - ``DROP_BUFFER[t]``
     - RO, write clears
     - 0
     - records of type ``t`` (1 to 5) dropped because the buffer was full, saturates
   * - 0x080
     - ``IRQ_STATUS``
     - W1C
     - 0
     - one bit per interrupt cause
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one bit per interrupt cause
   * - 0x088
     - ``IRQ_COAL_COUNT``
     - RW
     - 1
     - bits 15:0, published records per ``IRQ_RECORDS`` event (0 acts as 1)
   * - 0x08C
     - ``IRQ_COAL_TIMEOUT``
     - RW
     - 0
     - core cycles, 0 disables the timeout

Other offsets of the region answer SLVERR, and so does a write to a register marked RO, which
changes nothing. A drop in the same cycle as a write that clears its counter is counted, so the
counter then reads 1.

Interrupts
----------

Each cause has a status bit that is set by its event and cleared by writing 1. An event in the same
cycle as the clear wins, so the bit stays set. The ``irq`` output is high in every cycle in which
any status bit and its enable bit are both set.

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
     - sample stream discontinuity (front end)
   * - 4
     - ``IRQ_RING_OVERRUN``
     - ring overrun (scheduler)
   * - 5
     - ``IRQ_CMD_DONE``
     - channel command done (loop engine)
   * - 6
     - ``IRQ_START_LATE``
     - channel start index already past (scheduler)
   * - 7
     - ``IRQ_MEAS_SET``
     - measurement set emitted
   * - 8
     - ``IRQ_PPS``
     - PPS rising edge
   * - 9
     - ``IRQ_TIME_MARK``
     - time mark captured
   * - 10
     - ``IRQ_ACQ_DONE``
     - acquisition search done
   * - 11
     - ``IRQ_LOOP_LATE``
     - loop update late

The events of causes 0 to 2 are generated inside the host. The others arrive as one-cycle pulses
from their units.

Records are coalesced before they raise ``IRQ_RECORDS``. A pending count is incremented by every
published record. When it reaches ``IRQ_COAL_COUNT`` the cause is raised and the count returns to 0.
If ``IRQ_COAL_TIMEOUT`` is T > 0 and the first pending record was published in cycle c, the cause is
raised at the end of cycle c + T unless the count was reached first, and the count returns to 0 then
too.
