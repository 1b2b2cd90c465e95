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

Let ``phi_p`` and ``mag_p`` be the CORDIC outputs for P, and ``mag_e``, ``mag_l`` and ``mag_n``
the magnitudes of E, L and N. The loop profile selects the phase discriminator. The function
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
fcw`` and the four code rate terms. Its ``start_block``, ``code_chip``, ``code_frac`` and
``ovl_index`` are zero. A start writes sequence number 0, and every later entry of that
generation counts up from it.

An update is late if, between the dump's arrival in the queue and the cycle its entry is
accepted, the scheduler has begun a restore of the dump's round (``round`` equal to the channel
number modulo 8). A late update is discarded: no shadow entry is written, the loop state is left
as it was (so the slice keeps its previous rates), the ``LATE_COUNT`` register and the channel's
late counter count it, ``irq_loop_late`` pulses for one cycle, and a pending command stays
pending. The lock update and the correlation record of a late update are still made.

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

The argument registers keep their values after a command. They are not reset, so a read before
the first write returns an undefined value. ``CMD_STATUS`` reads 0 after reset (nothing pending,
no result, generation 0, stopped). The loop engine takes
the channel's band and ``D`` from ``ARG_CONFIG`` at the start, so you must write the same values
there as in the channel configuration. ``CHAN_CTRL`` resets to 0 and can be written at any time.
It is the loop engine's own copy of ``corr_rec_en`` and decides whether correlation records are
written.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Arguments
     - Served
   * - 1
     - start
     - all except ``ARG_EPOCH``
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
     - ``ARG_CODE`` bits 26:16 and ``ARG_EPOCH``
     - not built, refused at once
   * - 5
     - profile switch
     - ``ARG_CONFIG`` bits 26:24
     - at the next update

Write strobes are honoured byte by byte. A write to ``CMD`` without byte 0 or with opcode 0, 6
or 7, and any write to ``CMD`` or to an argument register while the channel has a command
pending, answers SLVERR and changes nothing. Otherwise the write
is acknowledged and the command becomes pending. A command other than start to a stopped channel
completes at once with result rejected. When a command completes, its result is written to
``CMD_STATUS``, the pending bit clears and ``irq_cmd_done`` pulses for one cycle.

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

Start
~~~~~

A start is served by the engine before it takes the next dump from the queue. The start is refused
(result 3, nothing else changes) if ``D`` is 0, if the band is 3, or if a restore has been seen
since reset and ``ARG_START_BLOCK`` is less than the block of the latest restore plus 2. A band that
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

A deferred command is served at the first full, on-time update whose processing starts after the
command was written. Replay runs up to three blocks behind the time base, so this is the first
boundary at or after the write only if no boundary of the channel lies in the three blocks
before the write. Write commands in the middle of an integration when you need that.

Correlation records
-------------------

When ``corr_rec_en`` is set, every dump that is not stale gives one correlation record of five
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
     - length 5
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
     - a command was served by this update
   * - 6
     - no update was made (any of bits 1 to 3 set)
   * - 7
     - 0

Lock engine
-----------

The loop engine passes every full update (late or not) to the lock engine with the channel, the
boundary time, ``ph``, ``dph`` with its validity, ``mag_p``, ``mag_n`` and the lock settings of the
channel's profile. A start passes a clear, which zeroes every field below and both results.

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

Results and queries
~~~~~~~~~~~~~~~~~~~

Every update gives a result (``lock_state_t``) tagged with the boundary time of its dump. The
engine keeps the newest two results per channel. ``bit_sync`` is always 0.

A query on ``bbp_lockq_if`` names a channel and a latch time. ``req``, ``channel`` and
``time_index`` are held from ``req`` until ``ack``. The answer is the newest result whose boundary
time is at or before the latch time, and all zeros if neither kept result qualifies or the channel
has not been started since reset. ``ack`` is high for one cycle with ``state``, two cycles after
the cycle in which ``req`` rises. A new query is accepted from the cycle after ``ack``.

``done_valid`` rises, and ``done_block`` moves, when every dump whose boundary lies in a block up
to ``done_block`` has been processed and its result written. The loop engine takes the end of a
block from the round monitor (a change of ``block``) and publishes the old block as done once its
queue and datapath are empty and no slice offers a dump. The lock engine passes that value on when
its own input is empty. ``done_block`` never moves backward. A measurement that waits for
``done_block`` to reach its latch block therefore sees the same results whatever the round
number or queue depth.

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
     - 0 phase discriminator (0 atan2, 1 arctan), 12:8 ``s_pll_a``, 31:16 ``c_pll_a``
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

The counters are 32 bits and wrap. Profile p runs from 0 to 7.

The status registers are served by the lock engine. They are read-only, writes answer SLVERR,
and every register reads 0 after reset and for a channel not started since reset. A read of
``BOUNDARY_LO`` latches the high half of the same boundary time, which the next read of
``BOUNDARY_HI`` returns, so read the low half first. One latch serves every channel.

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
     - 15:0 updates, 23:16 late updates, 31:24 slips (each wraps)
   * - 0x190, 0x194
     - ``BOUNDARY_LO``, ``BOUNDARY_HI``
     - boundary time of the newest result, bits 31:0 and 63:32

Special cases
-------------

Core reset clears every channel to stopped, every pending command, the queue, the lock results
and every counter. While ``rst_n`` is low, no dump, lock update or register access is accepted.
The loop and lock state RAMs are not cleared, because a start clears the channel's own state
before use. A command written while the block is in reset is lost.

The queue grants one slice per cycle, in round-robin order, while it has room. A slice whose
dump is not granted keeps offering it, so no dump is lost. Sixteen slices can dump in one round
while the previous round's dumps are still queued, and a full queue only delays the slices'
buffers.

The engine takes 145 cycles per full update in a full queue (measured in the unit testbench) and
shows the figure of the last update in ``UPDATE_CYCLES``. The budget is 255 and the target 200.

Not built
---------

The following parts are not built: the secondary-index command (refused), bit and symbol
synchronization, and the CBOC-weighted prompt. The PLL uses the pilot
prompt in both discriminator modes.
