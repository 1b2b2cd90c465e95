Tracking slice
==============

A tracking slice integrates one channel per replay round, one sample per core cycle. It contains
the replica generator (``bbp_rep``), one correlator slice (``bbp_corr``) and a context RAM that
holds the eight channels it serves. The arithmetic below is the whole definition of a channel's
correlator sums, dumps and snapshots. It has no blocks, rounds or slices in it, so you can compute
every channel continuously from its start sample, and the slice must give the same numbers bit for
bit. Replay shows only in coasted blocks (see `Coasting`_) and in the choice of the shadow entry
that counts at a boundary.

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

Sample index ``n`` is the 64-bit time base count of the band. Block ``k`` holds samples
``4092 k`` to ``4092 k + 4091``. All fixed-point quantities are unsigned unless a table says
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
   * - ``periods``
     - 8
     - incremented. When it reaches or passes ``int_periods`` (0 is taken as 1), the step is a
       boundary step and ``periods`` returns to 0.

The values of the counters at step ``m`` include the effect of step ``m`` itself.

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
     - overlay area bit ``(ovl_data_base + ovl_index) mod 2048`` if ``ovl_data_len`` is not 0,
       else 0
   * - ``b11``
     - ``frac[47]``
   * - ``b61``
     - bit 0 of ``h = (12 * frac[47:32]) >> 16``, the BOC(6,1) half-period index (0 to 11)
   * - ``tm``
     - ``tm_mask[s]`` with slot ``s = chip mod tm_period`` (a period of 0 is taken as 1)

Note that the data overlay is indexed with the pilot's ``ovl_index``. A data secondary code that
is shorter than the pilot's must be stored repeated to the pilot overlay length (for example the
L5 data NH10 code twice in 20 bits), and ``ovl_data_len`` then only enables it. The TMBOC slot
restarts at every epoch because it is derived from ``chip``.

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
* ``ovl_index`` is the entry's, and ``epoch`` and ``periods`` are 0. Step ``s - tap_prompt`` is
  never an epoch step.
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

The replay ``discontinuity`` bit marks the first sample after a break in the sample stream. The
integration that contains that sample has ``flags.discontinuity`` set, and the channel otherwise
carries on.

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
   * - ``code_chip < code_len``, ``r < D``, ``ovl_index < ovl_pilot_len`` (if not 0),
       ``1 <= tm_period <= 33``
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
   ``shadow`` are stable from the rise of ``restore`` until the next round's ``restore``. The slice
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
``tap_very_late`` priming steps. No slice waits for a dump or snapshot to be taken before it
pulses ``saved``.

Dumps and snapshots
-------------------

Each slice holds a two-entry dump buffer toward ``bbp_dump_if`` and one snapshot register toward
``bbp_latch_if``. Both use ``valid`` and ``ready``. An entry stays valid until the cycle in which
``ready`` is high, and the oldest dump leaves first. A channel makes at most one dump per round
and at most one overrun dump per coast, so the buffer overflows only if the loop stops taking
dumps for two rounds. A dump or snapshot that finds its buffer full is dropped and counted inside
the slice (the count is not visible to firmware), and an assertion in the bound checker fails.

Reset
-----

``rst_n`` clears the round control, the dump buffer and the snapshot register. ``ready``,
``saved``, ``dump.valid`` and ``latch.valid`` stay low while the slice is in reset. The context
RAM is not cleared, so a channel that was running before a core reset must be started again.
