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

Requester ``i`` raises ``req[i]`` with ``addr[i]`` and holds both until ``gnt[i]``. Exactly 2
cycles after the grant cycle (``CODE_RD_LAT``), ``rvalid[i]`` is high for one cycle and ``rdata``
carries the word. A requester can raise its next request in the cycle after its grant, and
several reads can be in flight for one requester.

Requester ``i`` is slice ``i`` for ``i < NUM_SLICES``, and requester ``NUM_SLICES`` is the
acquisition engine. The register window is one more port after them. The arbiter grants at most
one port per cycle, and it grants in every cycle in which any port requests. It starts its search
at the port after the one granted last, so a request is granted at most ``NUM_REQ`` cycles after
the first cycle in which it is raised. With 17 requesters and the window this is 17 cycles, far
below the 128 cycles in which a slice uses one word of a BPSK(10) code.

A fetch of a word outside the slot map (slot 48 or more, or word 704 or more) is granted as usual,
returns zero and sets ``STATUS.address_error``.

Register window
---------------

You load the codes through the window at ``REG_CODE_WIN_BASE``. Word ``w`` of slot ``s`` is at
byte address ``0x80000 + 0x1000 s + 4 w``. An access to a word outside the slot map answers
SLVERR and is never granted. A write must carry all four byte strobes, because the macros have no
write mask, and a partial write answers SLVERR and changes nothing.

A window access waits for its grant like any requester. A write is acknowledged two cycles after
its grant, when the word is in the RAM, and a read is acknowledged three cycles after its grant
with the word. A window access answers within ``NUM_REQ + 4`` cycles of its request (21 cycles
with 17 requesters).

Accesses that meet on one word
------------------------------

The RAM sees the accesses in grant order, one per cycle, so the access granted first wins. A fetch
granted after a window write to the same word returns the new word, even in the very next cycle.
A fetch granted before the write returns the old word, even if its ``rvalid`` comes after the
write's grant. You can therefore rewrite a slot while slices fetch from it, but a channel that uses
the slot can see a mix of old and new words. Stop the channels that use a slot before you load
new codes into it.

Reset
-----

``rst_n`` clears the arbiter, the read pipeline, the counters and the status. No grant is given
while the store is in reset or in the first cycle after it, and reads in flight when reset is
asserted return no ``rvalid``. The RAM keeps its contents, so you do not need to reload the codes
after a core reset.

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
     - [0] ``address_error``, sticky; [15:8] ``NUM_REQ`` (RO); [23:16] slots, 48 (RO)
   * - 0x004
     - ``GRANTS``
     - RW
     - grants of every port, wrapping at 32 bits; any write clears it
   * - 0x008
     - ``MAX_WAIT``
     - RW
     - largest wait of any port, in cycles from the first cycle of a request to its grant; any
       write clears it

Any other offset in the region answers SLVERR.

Verification
------------

The unit testbench ``dv/units/code/tb_code.sv`` (seed ``0xC0DE5702``, 17 requesters) loads every
stored word through the window and then runs random fetches from all requesters against random
window writes and reads. A behavioural memory in the testbench, updated in grant order, gives the
expected word of every fetch and window read. Four hot words take most of the traffic in one
phase, so fetches are granted just before and just after writes to the same word. The testbench
also checks the wait bound, the grant and wait counters, the error responses and a reset in the
middle of traffic.

.. list-table:: Results
   :header-rows: 1

   * - Quantity
     - Value
   * - largest wait, every port requesting back to back
     - 17 cycles
   * - fetches checked against the behavioural memory
     - 115,750
   * - fetches granted within 2 cycles after a write to their word
     - 520
   * - fetches granted within 2 cycles before a write to their word
     - 442
