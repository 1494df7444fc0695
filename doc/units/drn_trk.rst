drn_trk
=======

``drn_trk`` closes the carrier and code loops of every channel and owns every
channel command. One loop processor serves all channels. It runs a fixed
sequence of steps for each correlator dump on a datapath made of one pipelined
CORDIC, one two-stage multiplier (``drn_mult``, 24 x 24 bits signed, which
reduces its partial products to a carry-save pair in the first stage and adds
the pair in the second) and a few adders, and it keeps the loop state of each
channel in a single-port RAM of one word per channel. The same sequencer
executes channel commands between dump updates, so the loop-state RAM, the
generations and the mailbox writes have a single owner. A small converter with
a multiplier of its own turns acquisition handovers into armed starts.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Use
   * - ``tick``
     - in
     - Sample count. ``tick.count`` is latched on every ``tick.valid`` and is
       the time base of the handover arithmetic.
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - Host channel command (``drn_chan_cmd_t``). One command is held at a
       time. ``cmd_ready`` is low from acceptance until the command's
       ``cmd_done``.
   * - ``cmd_done_valid``, ``cmd_done``
     - out
     - One-cycle completion report (``drn_cmd_done_t``).
   * - ``handover_valid``, ``handover_ready``, ``handover``
     - in, out, in
     - Handover record from ``drn_acq``, a start or the failed outcome of a
       re-search (see Re-search outcomes). One record is held at a time.
   * - ``research_valid``, ``research_ready``, ``research``
     - out, in, out
     - Re-search request to ``drn_acq``. Held stable until accepted.
       ``drn_acq`` takes it into an input register, so it is normally
       accepted in the cycle in which ``research_valid`` rises.
   * - ``dump_valid``, ``dump_ready``, ``dump``
     - in, out, in
     - Correlator dumps. ``dump_ready`` is high while the sequencer can take
       a dump (see Sequencer).
   * - ``mbox_valid``, ``mbox``
     - out
     - Mailbox writes to ``drn_corr``. Held stable until accepted.
   * - ``mbox_empty[c]``
     - in
     - Mailbox flags of ``drn_corr``. A word is accepted in the cycle in
       which the flag of its own channel is high.
   * - ``mbox_ack_valid``, ``mbox_ack``
     - in
     - One acknowledge per mailbox word read by the slot.
   * - ``sym_valid``, ``sym``
     - out
     - Soft prompt of every completed update to ``drn_fsync`` (section Soft
       prompt), one-cycle pulse.
   * - ``slip_valid``, ``slip``
     - in
     - Half-cycle slip reported by ``drn_fsync``.
   * - ``init_valid``, ``init``
     - out
     - Channel start notice to ``drn_fsync`` and ``drn_msg``, one-cycle pulse.
   * - ``chan_gen``
     - out
     - Current generation of every channel, from flops.
   * - ``carrier_sense``
     - out
     - Carrier sense bit of every channel (bit c for channel c), straight
       from the channel flops, so the value in force.
   * - ``reg_req``, ``reg_rsp``
     - in, out
     - Register region 8 (see the register chapter).
   * - ``evt_lock_lost``, ``evt_released``
     - out
     - One-cycle interrupt events.

Channel state
-------------

Each channel has a few bits in reset flops and one word in the loop-state RAM.
The flops are the generation (8 bits, 0 after reset), the active bit, the code
lock and phase lock bits, the carrier sense bit, the latest C/N0, the
re-search attempt count, a re-search pending bit, a re-search outstanding bit,
a loss pending bit, the outcome of the last re-search (a ``drn_ho_status_e``),
a released bit and a two-bit count of mailbox words written but not yet
acknowledged. All of them are 0 after reset. The RAM word is read only while
the active bit is set or the re-search pending bit is set, and both are set
only by a step that has written the word first, so no RAM content from before
reset or from an older assignment is ever used.

The RAM word holds the input, PRN, code parameters and spacing of the
assignment, the loop filter state, the C/N0 and lock filters, the lock
counters, the update count, the pull-in count and the held bit (section
Lock detectors), the FLL gate bit (section Gains), a primed bit, the soft
amplitude (section Soft prompt), the last code word and the sample count of
the last dump's epoch.

Sequencer
---------

The sequencer takes one job at a time and runs it to the end. When it is idle
it picks the first ready job in this order:

1. a host stop,
2. a channel whose loss pending bit is set (lowest channel number first),
3. a host start,
4. a handover,
5. a host update or a host command with op ``CMD_NONE``,
6. a dump,
7. a channel whose re-search pending bit is set (lowest channel number first),
   when the re-search output is empty.

A job is not picked while a completion report of the sequencer is still
waiting for the ``cmd_done`` port. ``dump_ready`` is high exactly when the
sequencer is idle, has no such report waiting and has no command, handover or
loss to run, so it never depends on ``dump_valid``. The mailbox word is
accepted when ``mbox_empty`` of its channel is high. The unit selects that
flag itself with the channel of the held word, so the job step that waits for
the mailbox sees a flop of ``drn_corr`` through one multiplexer and no logic
of ``drn_corr`` that depends on this unit. No state RAM enable depends on the
flag, because a dump update writes its RAM word back before the mailbox word
is offered.

A dump update has a fixed length. The mailbox word is offered 86 cycles after
the cycle in which the dump is taken, and ``sym_valid`` pulses in the cycle
after the mailbox accepts it, so an update whose channel has an empty mailbox
takes 87 cycles. That is well inside the budget of 1,000 cycles per update, and 80
dumps of one epoch clear in 6,960 cycles when the mailboxes do not stall
(deadline test of ``make test-trk``). The square root of the normalized Costas
error takes one cycle per result bit and runs on every update, whether or not
its result is used, so the length does not depend on the lock state. A stale
dump takes one cycle.

The lowest pending channel of a loss or re-search job is registered in the
job's first cycle, and the job acts on it from the next cycle. A loss job
therefore writes its stop one cycle after it is picked. A re-search job reads
the RAM word in its second cycle, registers it in its third, and forms
``doppler`` and the low and high halves of ``phase_count`` in its fourth and
fifth, so ``research_valid`` rises five cycles after the job is picked.

Dump update
-----------

A dump is stale when its channel is not active or when ``dump.gen`` differs
from the channel's generation. A stale dump is counted (``STALE_DUMPS``) and
dropped without touching the RAM. Otherwise the update below runs on the
channel's RAM word. All arithmetic is two's complement. ``>>>`` is an
arithmetic shift right (floor), and ``rnd(x, s)`` is ``(x + 2^(s-1)) >>> s``
for s > 0 and x for s = 0. ``sat(x, n)`` clamps x to the n-bit signed range.
The steps are listed in their order of dependence, and the result does not
depend on how the hardware overlaps them.

Host update folding
~~~~~~~~~~~~~~~~~~~

If a host update is pending for the channel, it is folded in first:
``F = sext48((carrier_word - IF[input]) mod 2^32 as signed 32 bits,
clamped to 24 bits) << 24`` and ``A = 0``, where F and A are the frequency and
rate state below. The loop then runs normally on the folded state, so the
mailbox word of this update already contains the host's frequency.

Discriminators
~~~~~~~~~~~~~~

The correlator forms the prompt as the signal times the conjugate of the
replica, so a positive angle means that the signal leads the replica. The
second half of the prompt is ``i2 = ip - ip_half`` and ``q2 = qp - qp_half``
(25 bits).

The CORDIC (section CORDIC) gives:

* ``phi = angle_costas(ip, qp)``, the Costas phase error, 20 bits in units of
  2^-20 cycle, within +/-0.25 cycle,
* ``t1 = angle(ip_half, qp_half)`` and ``t2 = angle(i2, q2)``, four-quadrant
  angles, 20 bits in units of 2^-20 cycle,
* ``me = mag(ie, qe)`` and ``ml = mag(il, ql)``, magnitudes,
* ``dll = ratio((me - ml) >>> 1, (me + ml) >>> 1)``, 20 bits in units of
  2^-16, the normalized early-minus-late envelope. When ``me + ml`` is 0,
  ``dll`` is 0.

The FLL discriminator is ``dt = (t2 - t1) mod 2^20`` as a signed 20-bit
value, the angle turned in half an integration (0.5 ms), so one LSB is
2,000 x 2^-20 Hz and the range is +/-1 kHz.

Normalized Costas error
~~~~~~~~~~~~~~~~~~~~~~~

A weak channel in phase lock uses a decision-directed Costas error
normalized by the signal amplitude in place of the atan angle. The channel
is weak when its cn0 flop, the C/N0 of its previous update, is below
``WEAK_CN0``. With ``S = avg_p - avg_n`` taken from the stored averages (the
values before this update, section Power and C/N0) and the phase lock bit
from before this update:

.. code-block:: text

   if phase lock bit and cn0 flop < WEAK_CN0 and S > 0:
     a   = isqrt(S)                       (floor of the square root, 24 bits)
     y   = qp if ip >= 0 else -qp         (25 bits signed)
     r   = ratio(y, a)                    (units of 2^-16 rad)
     phi = sat(rnd(r * 41,722, 14), 20)

41,722 is 2^14 x 16 / (2 pi) rounded, which turns 2^-16 rad into units of
2^-20 cycle. ``ratio`` is the linear vectoring of the CORDIC with ``a``
entered as x and y as y, so r follows the iteration exactly even where
``|y| > a``, and it stays within about +/-2 rad. When the condition does
not hold, phi is the angle ``angle_costas(ip, qp)`` above.

The atan angle uses the noisy ip as its reference, and near 0 dB SNR per
integration (30 dB-Hz) its variance is well above the linear thermal-noise
figure. The normalized error takes its reference from the 2^CN0_K-dump
power averages instead, so its slope stays close to one and its variance
close to the linear figure. Its S-curve is sin(phi) within +/-0.25 cycle,
and the atan angle is kept for pull-in and for strong channels, where its
variance is already close to the linear figure.

Gains
~~~~~

A gain G is a 16-bit unsigned mantissa ``G.m`` and a 5-bit shift ``G.s`` and
is applied as ``G(x) = rnd(x * G.m, G.s)``, where x is a signed value of at
most 24 bits and the product is exact (48 bits). The PLL, FLL and DLL gains
come from set 0 while the channel's phase lock bit is 0 and from set 1 while
it is 1. The phase lock bit used is the one from before this update.

The FLL terms ``FLL_A(dt)`` and ``FLL_W(dt)`` below are 0 unless the FLL is
engaged, and the PLL rate term ``PLL_A(phi)`` is 0 while the channel pulls
in. With the phase lock bit and the phase lock counter ``pl_count`` from
before this update, u the update count from before this update, c the
channel's cn0 flop (the C/N0 of its previous update, 0 at the first update
after a start) and g the FLL gate bit of the RAM word (0 after a start), the
new gate bit g' is written back and:

.. code-block:: text

   pulling = (phase lock bit = 0) and (pl_count = 0)
   g'      = 0   if u < B
             1   if c + 4 >= WEAK_CN0
             0   if c + 12 < WEAK_CN0
             g   otherwise
   engaged = phase lock bit or (pulling and g')
   B = 2^(CN0_K + 1), or 255 when CN0_K is 7 or more

The sums ``c + 4`` and ``c + 12`` are taken at 9 bits.

A channel pulls in from its first update until the phase lock detector starts
a confirmation run, and again whenever a run fails before lock is declared.
While it pulls in, the set-0 FLL draws the frequency in, and the PLL acts with
its proportional and frequency terms only, so it cannot wind the rate state up
while it still slips cycles. During a confirmation run the FLL is out and the
full third-order PLL settles alone, because the noise of the 0.5 ms FLL
discriminator would disturb a loop that is close to lock. The set-1 FLL gains
are 0 at reset, so no FLL acts while phase lock holds. A channel whose gate
bit is off pulls in with the PLL alone, because near 30 dB-Hz the FLL noise
moves the frequency by tens of hertz and keeps the PLL from locking even when
the start is on frequency. The gate turns on when the C/N0 reads at most 1 dB
below ``WEAK_CN0`` and off only when it reads more than 3 dB below it, so a
channel near the threshold does not switch the FLL on and off from one update
to the next. With the reset ``WEAK_CN0`` of 35 dB-Hz the gate turns on at 34
dB-Hz and off below 32 dB-Hz. The estimate of a 35 dB-Hz channel reads 32 to
35 dB-Hz, so such a channel keeps the FLL once its gate is on. The gate stays
off for B updates, the bound from which code lock trusts the C/N0 averages,
because an estimate primed from a few dumps can read high on a weak channel
and let the FLL kick its frequency by tens of hertz.

The reset values make set 0 a 20 Hz third-order PLL, set 1 a 10 Hz third-order
PLL, the set-0 FLL a first-order loop of about 2.7 Hz and the set-0 DLL a 4 Hz
first-order loop (register page). The set-0 proportional gain is the largest
mantissa at shift 0 (about 58.5 Hz per cycle), a little below the usual
third-order value for 20 Hz. The wide set-0 loop keeps the error of the
pulling loop under an acceleration of 1 g along the line of sight near 20
degrees, and during the confirmation run its rate term picks up that
acceleration, so the set-1 loop takes over with the rate already in A. The
set-0 FLL has no rate term because its slow integration of a decaying
frequency error wound a false rate of several hertz per second into A, which
the narrow set-1 loop then had to unwind in lock. The 4 Hz DLL has a time
constant of 62.5 updates by its gain. The code word of an update acts two
dumps later, which shortens it to about 61, so a start error of a quarter
chip falls to 0.095 chip in 60 updates and to 0.024 chip in 144. Until then the
prompt loses up to 2.5 dB, and a 35 dB-Hz channel would read below the point
at which its FLL gate turns off. A confirmation run starts while a few hertz
of frequency error are left, and the rate term of the 20 Hz loop overshoots on
it. The reset ``PL_CONFIRM`` of 180 gives that overshoot time to decay before
set 1 takes over, because the narrow loop would otherwise carry it beyond 45
degrees. The margin is small. A run at 80 dB-Hz under 1 g that starts
4.75 Hz off with a quarter cycle of phase error peaks at about 44 degrees
after set 1 takes over. With the FLL gate off, as in a noise-free run whose
C/N0 reads 0, the same start peaks at about 49 degrees. With noise some runs
pass 45 degrees after the declaration without losing lock, 12 of 30 seeds
at 45 dB-Hz (``trk/takeover_overshoot_1g``).

Loop filter
~~~~~~~~~~~

F is the frequency state, 48 bits signed, and A the rate state, 40 bits
signed, both in units of 2^-24 of a carrier NCO LSB (one NCO LSB is
61.38 MHz / 2^32, about 0.01429 Hz). The update is:

.. code-block:: text

   A'  = sat(A + PLL_A(phi) + FLL_A(dt), 40)
   F1  = sat(F + A' + PLL_W(phi) + FLL_W(dt), 48)
   F'  = sat(F1 + step, 48)
   C   = sat(F' + PLL_P(phi), 48)
   d   = sat(rnd(C, 24), 24)
   carrier_word = (IF[input] + sext32(d)) mod 2^32

step is the false-lock correction (section Lock detectors) and is 0 in
normal operation. The sums inside one ``sat`` are taken at full width and
saturated once. An update whose step is not 0 writes the rate state back as
0 instead of A', while its own F1 still uses A'. The rate state winds up
while the loop sits on a sideband, and if it were kept it would pull the
frequency away again after the step.

An update that ends a confirmation run without a declaration writes the
rate state back as 0 in the same way. Such an update has the phase lock bit
at 0 before it, a phase lock counter above 0 before it and at 0 after it, and
leaves the phase lock bit at 0. The rate that the third-order loop wound up
during the failed run is not the signal's, and the pull-in that follows has
no PLL rate term to remove it, so the next run would start from it.

The code loop is a first-order DLL aided by the carrier:

.. code-block:: text

   aid = rnd(d * 35,545, 22)                (d / 118 in code NCO LSBs)
   code_word = (CODE_NOMINAL + aid + DLL[set](dll)) mod 2^32

where 118 is the ratio of the carrier frequency (1,207.14 MHz) to the chip
rate (10.23 Mcps).

Power and C/N0
~~~~~~~~~~~~~~

The powers of this dump are ``P = ip^2 + qp^2``, ``D = ip^2 - qp^2`` and
``N = inoise^2 + qnoise^2``, exact (49 bits signed). The filters use the
shifts ``CN0_K`` and ``PL_K``:

.. code-block:: text

   if not primed:
     avg_p = P; avg_n = N; lp_d = D; lp_p = P; primed = 1
   else:
     avg_p = avg_p + ((P - avg_p) >>> CN0_K)
     avg_n = avg_n + ((N - avg_n) >>> CN0_K)
     lp_d  = lp_d  + ((D - lp_d)  >>> PL_K)
     lp_p  = lp_p  + ((P - lp_p)  >>> PL_K)

The stored filter values are 48 bits (``lp_d`` signed, the others
unsigned) and the differences are taken at 49 bits.

``log2q(v)`` for v > 0 is a 14-bit value in units of 2^-8. With e the index of
the most significant one of v and m the 8 bits of v just below it (zero-filled
when e < 8), ``log2q(v) = 256 e + m + LOG_CORR[m >> 4]``, with
``LOG_CORR = {3, 9, 14, 17, 20, 21, 22, 22, 21, 20, 18, 16, 13, 10, 6, 2}``.

C/N0 is kept in units of 0.25 dB-Hz (8 bits):

.. code-block:: text

   if avg_n == 0 or avg_p <= avg_n:
     cn0 = 0
   else:
     x   = log2q(avg_p - avg_n) - log2q(avg_n)      (15 bits signed)
     cn0 = clamp(rnd(x * 3,083, 16) + 120, 0, 255)

3,083 is 10 log10(2) x 4 x 256 and 120 adds 30 dB for the 1 ms integration.

Lock detectors
~~~~~~~~~~~~~~

Phase lock compares the filtered ``lp_d`` (this update's value) with two
fractions of the filtered ``lp_p``, ``PL_THRESH`` to declare lock and the
lower ``PL_HOLD`` to keep it (both unsigned, units of 2^-16). With e the
index of the most significant one of ``lp_p`` and ``sh = max(e - 22, 0)``:

.. code-block:: text

   pl_ok   = ((lp_d >>> sh) << 16) > ((lp_p >> sh) * PL_THRESH)
   pl_hold = ((lp_d >>> sh) << 16) > ((lp_p >> sh) * PL_HOLD)

Both are 0 when ``lp_p`` is 0, and also while the update count u (see code
lock below) is below ``2^(PL_K + 1)`` (255 when ``PL_K`` is 7 or more),
because the filters are primed from a single dump. The ratio ``lp_d /
lp_p`` estimates cos(2 phi) times S / (S + noise power), so it is about 0.9
for a channel locked at 40 dB-Hz and 0.5 at 30 dB-Hz, and near 0 while the
phase still turns.

The phase lock counter (8 bits) is first brought down to C =
``PL_CONFIRM`` if it is above it (after a register write). With the phase
lock bit from before this update:

.. code-block:: text

   if phase lock bit == 0:
     count' = min(count + 1, C) if pl_ok   else 0
   else:
     count' = min(count + 1, C) if pl_hold else max(count - 1, 0)
   phase lock bit' = 1              if count' == C
                     0              if count' == 0 (and C != 0)
                     unchanged      otherwise

Lock is therefore declared only after C updates in a row with ``pl_ok``. A
phase that turns slowly can still complete such a run, and the true error at
the declaration then lies beyond the angle at which ``pl_ok`` first failed by
the lag of the ``PL_K`` filter. The reset ``PL_K`` of 4 and ``PL_THRESH`` of
0.25 keep the filter short and the angle wide enough that this error stays
below 45 degrees on a noise-free phase (at most 43.8 degrees, at 1.164 Hz,
and no run completes from 1.165 Hz up). With noise, about a quarter of the
declarations on a phase turning at 1.18 Hz at 40 dB-Hz lie beyond 45 degrees,
at most 47 degrees (``trk/pl_declare_turning_phase_noise``).

A start does not set the carrier phase of the replica, so a channel starts
with a Costas phase error anywhere within a quarter cycle, and ``pl_ok`` holds
only once the PLL has pulled that error below about 38 degrees at a high C/N0.
The declaration therefore comes at update 2^(``PL_K`` + 1) + C at the earliest
and later by the time the loop needs for that error. A 48 dB-Hz host start on
frequency with ``CN0_K`` and ``PL_K`` of 2, a C of 6 and the reset gains
declared lock on updates 14 to 29 in the ten start phases of
``trk/start_phase_pull_in``, one run each. Once declared, lock is dropped only
after the ratio has stayed below ``PL_HOLD`` for C more updates than it has
been above it. A ``PL_CONFIRM`` of 0 keeps the bit set. The counter is 0
exactly when no confirmation is under way, which the FLL gate uses (section
Gains).

Code lock uses the cn0 of this update and the update count u (8 bits, the
number of earlier updates of this assignment, saturating at 255). Because the
averages are primed from a single dump, cn0 counts as high only when ``cn0 >=
CL_THRESH`` and u is at least ``2^(CN0_K + 1)`` (255 when ``CN0_K`` is 7 or
more). When it is high, the code lock bit is set and the low C/N0 counter (10
bits) is cleared. The counter also stays 0 while u is below that bound.
Otherwise the counter is incremented (saturating at 1,023), and when it is at
or above ``CL_LIMIT`` the channel has lost lock (section Loss of lock). A
channel is therefore stopped by the first run of ``CL_LIMIT`` updates in a row
whose cn0 counts as low, and one whose cn0 never counts as high is stopped
after ``2^(CN0_K + 1) + CL_LIMIT`` updates. A ``CL_LIMIT`` of 0 is treated as
1. The code lock bit stays set until the channel stops. u is incremented at
the end of every update.

On noise alone the C/N0 estimate reaches ``CL_THRESH`` now and then and
clears the low C/N0 counter, so that rule alone gives no fixed bound. A
second bound applies until the channel first declares phase lock. The RAM
word holds a pull-in count (11 bits) and a held bit, both 0 after a start.
Every update of a channel whose held bit is 0 increments the pull-in count
(saturating at 2,047), and an update whose new phase lock bit is 1 sets the
held bit. With ``PULL_LIMIT`` not 0, the bound is

.. code-block:: text

   L = max(PULL_LIMIT, E + PL_CONFIRM)
   E = 2^(PL_K + 1), or 255 when PL_K is 7 or more

and an update that leaves the held bit at 0 and the pull-in count at or
above L has lost lock, exactly as one that reaches ``CL_LIMIT``. E +
``PL_CONFIRM`` is the earliest update at which phase lock can be declared,
so a smaller ``PULL_LIMIT`` would stop every channel before it could lock.
A channel that never declares phase lock is therefore stopped by its update
number L (counting from 1) at the latest, or earlier by the low C/N0 rule. A
``PULL_LIMIT`` of 0 turns the bound off. Once the held bit is set, only the
low C/N0 rule stops the channel, whatever happens to the phase lock bit
later.

The channel's re-search attempt count is cleared by an update that sets the
phase lock bit. Code lock alone does not clear it, because noise alone
reaches the C/N0 threshold now and then.

False lock on a 500 Hz sideband shows as a persistent bias of ``dt``. The
detector filters it and counts persistent bias while the phase lock bit is
set:

.. code-block:: text

   fl_avg = fl_avg + ((sext24(dt) - fl_avg) >>> FL_K)      (24 bits signed)
   if phase lock bit (before this update) and |fl_avg| > FL_THRESH:
     fl_count = min(fl_count + 1, 255)
   else:
     fl_count = 0
   if fl_count == FL_CONFIRM and FL_CONFIRM != 0:
     step = +FL_STEP if fl_avg > 0 else -FL_STEP
     fl_avg = 0; fl_count = 0; phase lock counter = 0; phase lock bit = 0
   else:
     step = 0

``FL_STEP`` is 586,979,423,574 (500 Hz in units of 2^-24 NCO LSB). The
estimated offset is the sideband itself (half the 1 kHz symbol rate) with the
sign of the bias. A positive bias means that the signal is above the replica,
so the frequency moves up. The phase lock counter and bit cleared by a step
are the new values of this update and also take effect for the gain set of
the next update.

Soft prompt
~~~~~~~~~~~

The prompt sent to ``drn_fsync`` is ``ip`` scaled by the channel's own
amplitude, so that a noise-free prompt of any C/N0 reaches the decoder at the
same scale. The amplitude is the soft amplitude ``b`` of the RAM word (24
bits, 0 after a start), an average of ``a = isqrt(S)``, the value that the
normalized Costas error uses (S from the stored averages before this update,
a = 0 when S is 0 or less). It is updated on every update, whatever the lock
state, before the prompt is scaled:

.. code-block:: text

   k  = min(SOFT_K, msb(u + 1))        (SOFT_K = 8, u as in Gains)
   b' = b + ((a - b) >>> k)            (25 bits signed, arithmetic shift)

msb(x) is the index of the most significant one of x. The shift grows with
the update count, so b is about the mean of the roots since the start until
u reaches 255, and from then on an average over 2^SOFT_K = 256 updates. The
new value b' lies between b and a and is written back with the rest of the
word. With e the index of the most significant one of b' and m the 5 bits of
b' just below it (zero-filled when e < 5):

.. code-block:: text

   if b' == 0:
     soft_prompt = 0
   else:
     soft_prompt = sat(rnd(ip * SOFT_NORM[m], e + 6), 24)

   SOFT_NORM[m] = round(10,240 x 2^12 / (65 + 2 m)),  m = 0 to 31
               = {645278, 626016, 607870, 590747, 574562, 559241, 544715,
                  530925, 517815, 505338, 493448, 482104, 471270, 460913,
                  451000, 441506, 432402, 423667, 415278, 407214, 399458,
                  391991, 384799, 377865, 371177, 364722, 358488, 352463,
                  346637, 341000, 335544, 330260}

The product is exact (45 bits signed). The factor divides by the middle of
the interval of amplitudes that share e and m, so a noise-free prompt of
amplitude b' comes out at 10,240 within 1.6 %, and at 10 after the reset
``SOFT_SHIFT`` of 10 in ``drn_fsync``, which is the scale at which the
decoder's frame error rate is specified (``drn_ldpc`` chapter, Operating
point).

The root a follows the 2^CN0_K-dump C/N0 averages, so near the decoder's
operating point (about 2 dB Eb/N0, 29 dB-Hz) it varies by roughly 15 % from
one group of about 32 updates to the next. The soft amplitude averages a
once more over 256 updates, because a scale that moves within a codeword
weights its symbols wrongly against each other, which cost the decoder
about 0.12 dB when the prompt was scaled by a itself. Every prompt is 0
while b' is 0. This holds for the first prompt after a start and at least
until S has been above 0 once, which needs the averages primed by one
update. The running mean includes the zero root of the first update, so b
reads low and the prompts high at first (by a factor of two on the second
update), until the weight of that root has decayed.

Outputs of an update
~~~~~~~~~~~~~~~~~~~~

An update that does not end in a loss of lock writes one mailbox word
(``MBOX_UPDATE`` with channel, generation, input, code, ``carrier_word``,
``code_word``, spacing, cn0 and lock, with ``start_count`` and
``code_fraction`` 0). The RAM word is written back in the last cycle of the
update, the cycle before the mailbox word is offered, and no other job runs
until the mailbox accepts the word. In the cycle after the acceptance
``sym_valid`` pulses with ``prompt = soft_prompt``, the new lock state and
``epoch_count`` of the dump. The lock field is bit 0 code lock, bit 1 phase
lock. The status flops (cn0, lock bits) are written at the acceptance.

Channel commands
----------------

Host commands come one at a time through ``cmd``. Handovers come one at a
time through ``handover``. Both are held in their own input register and
executed by the sequencer between dump updates in the order of the
sequencer's list. A start, stop or update with a channel number at or above
the build's channel count completes at once with ``CMD_BAD_CHANNEL``. A
command with op ``CMD_NONE`` acts on no channel and completes at once with
``CMD_OK``, whatever its channel number.

Start
~~~~~

A host start bumps the channel's generation, sets the active bit, clears the
lock bits, the carrier sense bit, the cn0, the attempt count, the re-search
pending and outstanding bits and the loss pending bit, and writes the RAM word
with the assignment from the command and an initial loop state: ``F`` from the
command's carrier word as in host update folding, ``A = 0``, every filter and
counter 0, held bit 0, FLL gate bit 0, primed 0, ``code_word`` from the
command and the last epoch equal to ``start_count``. It then pulses
``init_valid`` (channel, new generation, PRN) and writes an ``MBOX_START``
word with the command's carrier word, code word, start count, code fraction,
code and spacing. The command completes when the slot acknowledges that word,
with ``CMD_OK``, or with ``CMD_START_LATE`` when ``mbox_ack.late`` is 1, in
which case the active bit is cleared.

A start retires a pending host update of the same channel with
``CMD_STALE``, which can only happen for a handover because the host holds
one command at a time.

Stop
~~~~

A host stop bumps the generation, clears the active bit, the lock bits, the
cn0, the re-search pending and outstanding bits and the loss pending bit and
writes ``MBOX_STOP`` (channel and new generation, other fields 0). It
completes with ``CMD_OK`` when the slot acknowledges that word. A stop of a
channel that is not running does the same.

Update
~~~~~~

A host update to a channel that is not active completes at once with
``CMD_NOT_RUNNING``. Otherwise it is held as the pending update and is
folded into the channel's next dump update. It completes with ``CMD_OK`` when
the slot acknowledges the mailbox word of that update. To match that
acknowledge among earlier ones of the same generation, the sequencer notes
how many words of the channel were still unacknowledged when it wrote the
update and skips that many acknowledges. Only the carrier word of an update
is used. The other fields are ignored.

A pending update is retired with ``CMD_NOT_RUNNING`` when its channel loses
lock or its handover start fails before the update is folded, and with
``CMD_STALE`` when a handover restarts the channel. An update that is folded
into the dump update that loses lock also completes with
``CMD_NOT_RUNNING``, because that dump update writes no mailbox word. The
loss job retires it, and the folded frequency stays in the RAM word, so the
re-search request of the loss carries it as its doppler.

Handover
~~~~~~~~

A handover record with status ``HO_FOUND`` is a start. Records with any
other status are failed re-searches (section Re-search outcomes). When the
sequencer picks a record, it discards it if any of these holds:

* the channel number is out of range,
* the generation differs from the channel's generation,
* the status is not ``HO_FOUND`` and the channel is active.

A discarded record is counted in ``HO_DISCARDED`` and reported on
``cmd_done`` with ``host = 0`` and ``CMD_STALE``. A ``HO_FOUND`` record that
is kept then has its age checked against the latched sample count. If its
capture is 2^25 samples (about 0.55 s) or more older than that count, or its
``capture_count`` is later than it, the record is discarded the same way but
counted in ``HO_TOO_OLD`` instead. The age checks apply to ``HO_FOUND``
records only. A failed record carries ``capture_count`` 0 and is never
counted in ``HO_TOO_OLD``.

A ``HO_FOUND`` record that passes both checks becomes a start as above, with
these values:

* ``code_phase``, ``code_fine`` and ``capture_count`` name the first sample of
  the code's chip 0, at sample count ``E0 = capture_count + 3 code_phase +
  code_fine + SNAP_GROUP_DELAY`` (64 bits). ``code_fine`` is a 3-bit two's
  complement step of -2 to +2 input samples, sign-extended. ``capture_count``
  is one less than the capture's start count (drn_acq, Passes). The code epoch
  is taken half a sample before it (section Start convention).
* ``d = sat(doppler, 24)``, ``carrier_word = (IF[input] + doppler) mod
  2^32`` and ``code_word = (CODE_NOMINAL + rnd(d * 35,545, 22)) mod 2^32``.
* The code period in samples, in units of 2^-32 sample, is
  ``period = 61,380 x 2^32 - rnd(d * 798,980, 8)``. 798,980 is
  61,380 x 3 / 59 x 256 rounded, and 3/59 is 61.38 MHz over the carrier
  frequency, so the code Doppler shortens the period.
* With ``now`` the ``tick.count`` latched when the conversion starts, the
  target is ``now + HO_MARGIN`` and ``r = target - E0`` (32 bits signed). The
  converter finds the smallest n >= 0 with ``n x period - 2^31 >= r x 2^32``
  by adding ``period`` to an accumulator that starts at -2^31 (half a sample
  before E0), one addition per two cycles, so a conversion takes 2n + 11
  cycles. With ``acc = n x period - 2^31 = acc_int x 2^32 + acc_frac``
  (``acc_int`` signed, ``0 <= acc_frac < 2^32``), the start is
  ``S = E0 + acc_int + (acc_frac != 0) - s``, where s is ``HO_SPACING``
  (0 counts as 1). The correlator's generator starts at S and its prompt
  replica trails it by s samples, so the prompt meets the signal's code
  phase.
* ``code_fraction`` is 0 when ``acc_frac`` is 0 and otherwise
  ``(((2^32 - acc_frac) >> 9) * (code_word >> 9)) >> 14``, the code phase
  that the signal has reached at sample S + s, in units of 2^-32 chip.

The start keeps the channel's re-search attempt count. The loop state is
initialized from the handover's doppler as in host update folding (``F =
sat(doppler, 24) << 24``) and the spacing is ``HO_SPACING``. The handover
start completes silently on ``CMD_OK``. A late handover start
(``mbox_ack.late`` = 1) reports ``CMD_START_LATE`` with ``host = 0`` and is
treated as a loss of lock.

Start convention
~~~~~~~~~~~~~~~~

A record names E0, the first input sample of the code's chip 0, to within
one sample. The code epoch itself lies between sample E0 - 1 and sample E0,
and the conversion places it at E0 - 1/2, the middle of that interval. From
sample S + s on, the prompt replica then has the code phase of a signal
whose epoch n periods later lies at ``E0 - 1/2 + n x period``, to within
the resolution of ``code_fraction``, and the prompt's chip 0 begins on
sample S + s, the first sample at or after that epoch.

The start error of a handover is the code phase of the prompt minus the
code phase of the signal at the same sample, in chips, so it is positive
when the replica leads. The prompt's code phase at sample n is the phase that
the correlator latches for a measurement at n (E, chip index and code
fraction) less ``s x code_word x 2^-32`` chip. A record that names the first
sample of chip 0 exactly gives a start error within +/-1/12 chip (half an
input sample), 0 on average over the place of the epoch between two
samples. A record that names the sample k samples after the first sample
of chip 0 lowers the start error by k/6 chip.

A record's phase lies on the half-chip lane grid, and its code-phase step
moves the named sample to the whole input sample nearest to the first sample
of chip 0 (acquisition chapter, Code-phase refinement). Noise and the code
drift within a pass leave k at -1, 0 or 1. The start error e of one handover
is therefore bounded by

.. code-block:: text

   |e| <= 1/6 + 1/12 + |df| x r / (118 x 61,380,000)   chip

where df is the record's Doppler minus the signal's carrier Doppler in
hertz, taken as constant, and r is the offset of the conversion above in
samples. The first two terms make 1/4 chip. The last term is the code drift
of the frequency error over r, for example 0.033 chip for a 1/8-bin error
(78 Hz) over 50 ms. A signal with a Doppler rate adds the drift of that
rate over r. Every check of a single handover start against the
synthesized signal uses this definition and this bound. Over many starts
whose epochs are spread evenly between two samples, and whose records name
the noise-free lane, the mean start error is 0 apart from the drift term.

Outcomes when requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A stop and a start for the same channel wait together
     - The stop runs first, then the start, which gets the generation after
       the stop's.
   * - A host start and a handover for the same channel
     - The host start runs first and bumps the generation, so the handover
       is then discarded as stale.
   * - A dump and a command for the same channel
     - The command runs first, so the dump is stale if the command changed
       the generation.
   * - A slip and an update of the same channel in one cycle
     - The slip toggles the sense flop and the update does not use it, so
       the order is free.
   * - An acknowledge completion and a sequencer completion in one cycle
     - The acknowledge completion goes out first and the other one cycle
       later.

Loss of lock and re-search
--------------------------

A dump update that loses lock (``CL_LIMIT`` or ``PULL_LIMIT``) writes its
RAM word back (including the last epoch and F), clears the active bit and
sets the channel's loss pending bit instead of writing a mailbox word or a
symbol. The loss job then bumps the generation, clears the lock bits and
the cn0, writes ``MBOX_STOP``, pulses ``evt_lock_lost``, counts the loss
(``LOSSES``) and retires a pending update of the channel. If the
attempt count is below ``MAX_ATTEMPTS`` the count is incremented and the
re-search pending bit is set, otherwise the channel is released.

A release sets the channel's released bit, pulses ``evt_released`` in the
cycle after the step that decides it and counts ``RELEASES``. The channel
stays inactive with its generation until software starts it again. The
released bit and the outcome are cleared by the next start of the channel
(host or handover) and kept by a stop.

The re-search job reads the RAM word and sends ``drn_research_t`` with the
channel, its current generation, input, PRN, code, ``centre_phase = 0``,
``doppler = rnd(F, 24)`` (sign-extended to 32 bits) and ``phase_count`` equal
to the last epoch minus ``SNAP_GROUP_DELAY``. The last epoch is the
``epoch_count`` of the channel's last dump, or the start count when no dump has
been processed. A code epoch of the signal is expected there, and in the
snapshot convention of the handover (code epoch at ``capture_count + 3
code_phase + SNAP_GROUP_DELAY``) that is a centre phase of 0 at
``phase_count``. A start or stop of the channel clears the re-search pending
bit, so a request is never sent for an older
assignment. The resulting handover carries the generation of the request and
therefore matches unless the channel was commanded in between.

The channel's re-search outstanding bit shows that ``drn_acq`` holds a
request of the channel's current generation and has not yet returned its
record. It is set in the cycle in which ``drn_acq`` accepts the request
(``research_valid`` and ``research_ready`` high) if the request's generation
is still the channel's. It is cleared in the cycle in which the sequencer
picks a record of that channel whose generation is the channel's, whatever
its status and whether the record is applied or discarded, and by a start,
stop or loss of the channel, which all change the generation. When an
acceptance and such a record meet in one cycle, the bit is set, and when a
start or stop meets an acceptance, the bit is cleared. Between the pick of
the re-search job and the acceptance of its request, neither the pending
nor the outstanding bit is set.

Re-search outcomes
~~~~~~~~~~~~~~~~~~

Every re-search returns one handover record with the generation of its
request. A record with status ``HO_FOUND`` starts the channel (section
Handover). A record with any other status is a failed attempt:
``HO_NOT_FOUND`` when no candidate passed, ``HO_REJECTED`` when ``drn_acq``
refused the request, and ``HO_ABORTED`` when ``drn_acq`` aborted the
search. A failed record that is not discarded (section Handover) is
applied by the sequencer in the cycle in which it picks it, without a job
and without a ``cmd_done`` report.

* The channel's outcome takes the record's status.
* With ``HO_NOT_FOUND`` or ``HO_ABORTED``, if the attempt count is below
  ``MAX_ATTEMPTS``, the count is incremented and the re-search pending bit
  is set, so a new request goes out.
* Otherwise the channel is released (``evt_released``, ``RELEASES``).

A ``HO_REJECTED`` record therefore releases the channel at once, whatever
its attempt count. A rejection depends only on the request (its code length,
or a propagation from ``phase_count`` that ``drn_acq`` cannot reach), and a
retry would send the same code and the same ``phase_count``, so it would be
rejected again.

The generation is not changed and no mailbox word is written, because the
loss already stopped the slot. The attempt count is not changed by a
release. A channel that loses lock with an attempt count of 0 is
re-searched at most ``MAX_ATTEMPTS`` times before it is released, and exactly
that many times when every attempt ends ``HO_NOT_FOUND`` or ``HO_ABORTED``,
unless a re-search hands over and the restarted channel reaches phase lock,
which clears the count.

Slips
-----

A slip whose generation is the channel's current one and whose channel is
active toggles the channel's carrier sense bit and is counted (``SLIPS``). The
sense bit shows that the carrier phase of the channel has moved by half a
cycle an odd number of times since its start. It is cleared by a start of
the channel and kept by a stop. The loops are not disturbed, because the
Costas discriminator is blind to a half-cycle turn. Other slips are ignored.

The bits of all channels leave on ``carrier_sense``. A slip accepted in
cycle n shows on the port from cycle n + 1, the same cycle in which
``CHAN_STATUS`` shows it. The correlator adds half a cycle to the carrier
phase of a channel's measurement entry when the bit is set in the cycle in
which it latches the entry.

CORDIC
------

The CORDIC has 16 iterations, one per pipeline stage, after one input stage,
so a result appears 17 cycles after its operands. It works on 30-bit signed
x and y. An input (at most 26 bits signed) enters as ``x0 = X << 2`` and
``y0 = Y << 2``.

In circular vectoring the input stage turns a vector with ``x0 < 0`` by half a
cycle (``x0 = -x0``, ``y0 = -y0``) and starts the angle at ``z0 = -2^19``
(0.5 cycle), or at 0 for the Costas angle, which ignores the half cycle. It
starts at ``z0 = 0`` when ``x0 >= 0``. Iteration i (0 to 15) then does, with
``>>>`` on x and y:

.. code-block:: text

   if y >= 0: x' = x + (y >>> i); y' = y - (x >>> i); z' = z + ATAN[i]
   else:      x' = x - (y >>> i); y' = y + (x >>> i); z' = z - ATAN[i]

with z 20 bits wrapping and ``ATAN = {131072, 77376, 40884, 20753, 10417,
5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5}``
(``round(atan(2^-i) / 2 pi x 2^20)``). The angle is z and the magnitude is
``x >>> 2`` after iteration 15 (about 1.6468 times the true magnitude).

Linear vectoring (ratio) starts with ``z0 = 0`` and does:

.. code-block:: text

   if y >= 0: y' = y - (x >>> i); z' = z + (2^16 >> i)
   else:      y' = y + (x >>> i); z' = z - (2^16 >> i)

and the ratio is z, which is y0 / x0 in units of 2^-16 for ``|y0| <= x0``.

Reset
-----

``rst_n`` clears every flop listed under Channel state, the input registers,
the pending update, the sequencer, the output valids and the counters, and
sets the registers to their reset values. RAM content is kept but never read
before it is written again. ``cmd_ready``, ``handover_ready`` and
``dump_ready`` are low while ``rst_n`` is low and go high after the first
clock edge that follows its release, so that edge accepts nothing. The latched
sample count is 0 after reset, and ``handover_ready`` also stays low until the
first ``tick.valid`` after reset has been latched, because the age and the
start of a handover are taken against that count. A handover offered earlier
waits at the port, is taken in the cycle after that tick at the earliest and
is then executed like any other, so it either starts its channel or completes
with one of the outcomes of section Handover. It is never dropped and never
checked against the count of 0. Host commands and dumps do not wait for a
tick. A register request is answered in the cycle after it is first seen, also
right after reset.

Assertions
----------

The RTL checks these properties in simulation:

* every mailbox word is written by the sequencer with the channel's current
  generation and is held stable until accepted,
* every mailbox word names a channel of the build, so its ready is one of
  the ``mbox_empty`` flags,
* an update's mailbox word is accepted before the sample count reaches the
  dump's ``epoch_count`` plus 61,380 (the channel's next epoch),
* ``cmd_valid`` and ``handover_valid`` payloads are stable until accepted,
  and the research output is stable until accepted,
* ``cmd_done_valid`` is never raised for a host command that is not in
  flight,
* no channel is active while its re-search outstanding bit is set.

Lock targets
------------

The lock detectors and the shipped register values must meet these targets.
They are judged on the model of this chapter over 100 handover starts at
each of 35, 40 and 45 dB-Hz, once with a constant Doppler and once with an
acceleration of 1 g along the line of sight, each run lasting 5 s. The
true phase error is the carrier phase of the replica minus that of the
signal, taken modulo half a cycle, because the Costas loop cannot tell the
two data signs apart.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Requirement
     - Target
   * - Runs at 40 and 45 dB-Hz that declare phase lock within 1 s of the
       start and keep it, with no slip, to the end of the run
     - at least 99 %
   * - The same at 35 dB-Hz
     - at least 95 %
   * - Updates that set the phase lock bit while the true phase error
       exceeds 45 degrees
     - none
   * - Declared locks dropped in a run with no slip and no change of the
       signal
     - none

A slip here is a change of the true phase error by half a cycle or more.

Known issues
------------

The lock targets are met at 40 and 45 dB-Hz and missed at 35 dB-Hz.
``dv/scripts/run_loop_stats.sh`` (part of ``make measure``) runs 200 handover
starts per case on the model, 5 s each. Each run draws its code and carrier
start errors together from one record of the detected 40 dB-Hz searches of
the acquisition statistic (468 records, 97.2 % within 160 Hz, the largest
453.7 Hz off and 0.25 chip), chosen by its seed with replacement, and the
same records serve at every C/N0. The runs that declared phase lock within
1 s and then held it with no slip were:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - C/N0
     - Constant Doppler
     - 1 g along the line of sight
   * - 45 dB-Hz
     - 200 (100.0 %)
     - 200 (100.0 %)
   * - 40 dB-Hz
     - 199 (99.5 %)
     - 199 (99.5 %)
   * - 35 dB-Hz
     - 179 (89.5 %)
     - 174 (87.0 %)

No run set the lock bit beyond 45 degrees, and no run dropped its lock
without a slip. The two failing runs at 40 dB-Hz declare lock and keep it,
but 1.04 and 1.25 s after their start. One run at 35 dB-Hz in each case,
whose record is 453.7 Hz off, is stopped before the end. The start error of a
record is the one at its capture, without the code drift of its frequency
error up to the start. The RTL has not run these cases. ``make test-trk``
runs it bit-exact against the model on shorter ones.

Settling for 10 s at 30 dB-Hz from the right frequency, which
``run_loop_stats.sh`` also runs, is met on seeds 2 and 3 and missed on seed
1, where the channel never declares lock and is stopped by ``PULL_LIMIT`` at
2 s. It was met on all three seeds with the former 10 Hz set 0, ``PL_K`` of
5 and ``PL_THRESH`` of 0.3. No slip there is a settling aim, not a stated
target.

``drn_trk`` has been synthesized as its own top at 80 channels
(``syn/run_synth.sh <folder> drn_trk``) and timed at the slow corner before
placement with the port delays of ``syn/constraints.sdc``. It has 108,190
cells, 17,288 um^2 and 10 macros, and it met 613.8 MHz with a worst slack
of +147.7 ps, from the ``slip`` port to an event counter of
``drn_trk_regs`` (18 levels). The next paths, at +157.1 ps, run from the
``dump`` port through the stale check of the dump to the address of the
state RAM (16 levels). The mailbox flag no longer reaches the RAM enables,
because the state word is written back in the cycle the update ends. The
loop processor keeps single-cycle additions of up to 50 bits. The unit has
not been placed or routed. Inside the whole large build of ``make synth``
(README), in a run that predates the mailbox flags, the unit met 613.8 MHz
with +47.2 ps, on the path from the sequencer through the correlator's slot
logic to the state RAM enable.

Not built
---------

* The carrier sense bit is only exported. Applying it to the measurement
  entries belongs to the correlator.
