drn_fe
======

One ``drn_fe`` is placed per sample input. It aligns the input's samples to
the timing master (input 0), removes DC, optionally blanks pulses and removes
up to two CW tones with adaptive notches, requantizes the result to 4-bit I/Q
for the correlators, collects statistics for gain control, and feeds the
snapshot path, which mixes with a 32-bit NCO, filters, decimates by 3 and
quantizes to 2-bit I/Q at 20.46 MS/s. A sample arrives at most once every 10
cycles, so every stage works on one sample per sample period and the two
notches share one complex multiplier.

All arithmetic below is two's complement. ``floor(x / 2^k)`` is an
arithmetic shift right. Widths are stated where a value could otherwise
overflow. Cycle numbers are clock cycles of ``clk``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Use
   * - ``in_valid``, ``in_i``, ``in_q``
     - in
     - Sample port. I and Q are 4-bit two's complement ADC codes (-8 to 7).
   * - ``master_strobe``
     - in
     - Accepted strobe of input 0 (``strobe`` of instance 0).
   * - ``strobe``
     - out
     - This input's accepted strobe, one cycle after ``in_valid``.
   * - ``sample_valid``, ``sample``
     - out
     - Aligned, DC-removed, requantized sample (``drn_sample_t``) for the
       correlators, with its blank flag.
   * - ``snap_valid``, ``snap_sample``
     - out
     - Snapshot sample (``drn_snap_sample_t``) at 20.46 MS/s.
   * - ``cap_ctl``
     - in
     - Capture start from drn_snap (restarts the snapshot NCO).
   * - ``reg_req``, ``reg_rsp``
     - in, out
     - Register region 2 + input number.
   * - ``evt_sat``
     - out
     - One-cycle pulse at the end of a statistics window whose saturation
       count exceeds ``SAT_LIMIT``.
   * - ``evt_blank_cap``
     - out
     - One-cycle pulse when a blank run reaches ``BLANK_CAP`` and blanking
       is suspended.
   * - ``if_write``
     - out
     - One-cycle pulse to drn_snap in the cycle in which a write of
       ``IF_WORD`` is answered.

Sample alignment
----------------

Every port is registered once, so a strobe seen at the port in cycle r is
handled in cycle r + 1. A strobe is accepted when it comes at least 10 cycles
after the previous accepted strobe of the same port. The first strobe after
reset is always accepted. A strobe less than 10 cycles after the previous
accepted one is dropped and counted in ``EARLY``.

Input 0 is the timing master. Each accepted strobe of input 0 (port cycle
r0) opens a window of port cycles r0 to r0 + 9, and every input pairs that
tick with the one strobe it accepted inside that window. Because the window
is fixed by the master strobe alone, the reset phase of the inputs never
decides which sample is used. For each tick:

* when the input accepted a strobe inside the window, its sample is used,
* when it accepted none, a zero sample (I = Q = 0) is used and ``UNDERRUN``
  counts it,
* an accepted strobe that falls inside no window (for example while input 0
  is silent, or in a gap when input 0's period is longer than 10 cycles) is
  discarded and counted in ``STALE`` in the cycle it is accepted.

Ports skewed by 0 to 9 cycles behind input 0 therefore line up on the same
tick. A port ahead of input 0 by k cycles lines up with a fixed offset of one
sample. Input 0 never underruns and never counts ``STALE``.

``sample_valid`` of every input pulses 14 cycles after input 0's ``in_valid``
(13 cycles after ``master_strobe``), exactly once per accepted master strobe.
All inputs present their samples in the same cycle, and ``sample`` is held
stable until the next ``sample_valid``. drn_time raises ``tick.valid`` one
cycle after input 0's ``sample_valid``.

DC removal
----------

Each component (I and Q) has its own estimate ``dc``, a 16-bit signed value
with 12 fraction bits, 0 after reset. For each aligned code x (-8 to 7,
including the zero sample of an underrun):

.. code-block:: text

   e  = x * 4096 - dc                  (17 bits, 12 fraction bits)
   dc = dc + floor(e / 2^DC_SHIFT)     (after e is taken)

``e`` is the DC-removed sample used by every later stage. While
``CTRL.DC_EN`` is 0 the estimate is held at 0, so e = x * 4096. Clearing
``DC_EN`` clears the estimate, and setting it again restarts the estimate
from 0.

Cleaned sample
--------------

The cleaned sample c, with its blank flag, feeds both the correlator output
and the snapshot path. For a sample governed by ``CLEAN_CTRL.CLEAN_EN`` = 0
(the reset state) c = e of the same sample and the flag is 0, and the pulse
blanker and the notches are cleared.

For a sample n governed by ``CLEAN_EN`` = 1, the c presented with sample n
is the result of the blanker and the two notches for sample n - 17. The
delay of 17 samples is fixed whatever the other blanker and notch settings
are, and it comes from the blanker's 16-entry delay line plus one sample of
processing. Samples before the first sample after reset enter as zero.
Setting or clearing ``CLEAN_EN`` therefore moves the stream seen by the
correlators and the snapshot path by 17 samples (about 2.8 chips), so it
should be set before channels are started. The handover is not affected,
because both paths see the same delay.

Settings per sample. ``CLEAN_CTRL`` is taken once for every sample, in the
cycle three cycles before the sample's tick, so a write answered in that
cycle or earlier is seen. The value taken with sample n governs sample
n + 1 as a whole: the choice of c or e on the correlator and snapshot paths
alike, the blanker's decision on sample n + 1 and its blank window, and
both notches. The first sample after reset is governed by the reset value.
The lag of one sample is there because the notches filter the input of
sample n + 1 while sample n is presented. A write made while no samples
arrive is therefore first used by the second sample after the gap.

A sample governed by ``BLANK_EN`` = 0 (or ``CLEAN_EN`` = 0) leaves the
blanker cleared as described under Pulse blanker, and the pulses of earlier
samples are forgotten. The first sample governed by both at 1 is decided
from that cleared state and counts as the first sample of the settle time.
Likewise a notch that is bypassed for a sample is left with f, w and d at 0,
and the first sample for which it is enabled is filtered from f = w = d = 0.

Pulse blanker
-------------

The blanker compares the instantaneous power of each DC-removed sample with
a programmable multiple of a running power estimate. Samples around a pulse
are replaced by zero and flagged. It runs while ``CLEAN_EN`` and
``BLANK_EN`` are both 1. While it is disabled its estimate, run state,
settle count, saturated-sample count, saturation rate and pending blank
windows are held at 0 and no sample is blanked, but the delay line keeps
running.

Power and threshold. For sample j with DC-removed value e:

.. code-block:: text

   a = floor(e / 64)                              (11 bits signed, I and Q)
   P = a_i^2 + a_q^2                              (22 bits unsigned)
   L = E * BLANK_THRESH                           (38 bits unsigned)
   over = P * 4096 > L

E is the power estimate (30 bits unsigned, 8 fraction bits relative to P,
readable as ``BLANK_EST``) as left by sample j - 1. ``BLANK_THRESH`` has 4
fraction bits, so the reset value 192 blanks at 12 times the mean power
(10.8 dB).

Arming. The blanker counts the samples it has seen since it was enabled
(saturating at 65,535). Sample j is armed when that count, taken before j,
is at least ``BLANK_SETTLE``, so the first ``BLANK_SETTLE`` samples after
reset or enable are never blanked while E settles. A sample is a candidate
when it is armed and over, clipped or a rare saturation.

Clipping. A pulse that drives the ADC into saturation loses most of its
power to the clipping and can stay below the threshold, so long stretches of
saturated codes count as pulses as well. A sample is saturated when its
aligned I or Q code is -8 or +7 (the zero sample of an underrun is not). The
blanker keeps the number of saturated samples in a row up to and including
sample j (8 bits, stopping at 255). A sample that is not saturated sets it
to 0. Sample j is clipped when ``BLANK_CLIP`` is not 0 and that number is at
least ``BLANK_CLIP``. The number is kept from the first sample after reset or
enable, armed or not. A pulse sample that is clipped also blanks the
saturated samples before it in its row, as far as the delay line reaches
(see Blank window), so a clipped pulse is blanked from its first saturated
sample.

Saturation rate. Around the clipped core of a pulse, where its amplitude is
near full scale, only some samples saturate. These are taken as candidates
while saturation is otherwise rare. The blanker keeps the rate R of
saturated samples (24 bits unsigned, 24 fraction bits, 0 after reset and
enable). A saturated sample j is a rare saturation when ``BLANK_CLIP`` is
not 0 and R * 64 < 2^24, with R as left by sample j - 1. After the decision
on a sample that is not clipped, with sat = 1 for a saturated sample and 0
otherwise:

.. code-block:: text

   R = R + floor((sat * 2^24 - R) / 2^14)

A clipped sample leaves R unchanged, so the cores of pulses do not count
toward the rate. R is kept from the first sample after reset or enable,
armed or not.

Runs and the cap. A run is a sequence of candidates in which at most
``BLANK_RESUME`` non-candidates separate two candidates. The run state (run
count and gap count, 16 bits each, and the suspended flag) is 0 after reset
and enable. Per sample:

.. code-block:: text

   if not candidate:
       pulse = 0
       if gap >= BLANK_RESUME: run = 0, gap = 0, suspended = 0
       else: gap = gap + 1
   else:
       gap = 0
       if suspended: pulse = 0
       else if run == BLANK_CAP:
           pulse = 0, suspended = 1, BLANK_CAPS counts, evt_blank_cap pulses
       else: pulse = 1, run = run + 1

A run therefore blanks at most ``BLANK_CAP`` pulse samples. After that,
blanking is suspended until no candidate has been seen for
``BLANK_RESUME`` + 1 samples. A CW jammer or a lasting power step is then
followed by the estimate at its normal rate instead of being blanked, and
the suspension ends once the estimate has risen far enough that the power
no longer crosses the threshold.

The reset value of ``BLANK_RESUME`` (64 samples, about 1 us) only bridges
the dips of a pulse's power around the threshold near its edges. The two
pulses of a DME pair are therefore separate runs, each with its own cap,
and so are pulses of different pairs.

In Gaussian noise a sample crosses the threshold with probability
exp(-``BLANK_THRESH`` / 16) (about 6 x 10^-6 at the reset value). At a gain
where noise saturates fewer than one sample in 64 (a quantizer step of 0.4
noise deviations or more), every saturated sample is a candidate, which
blanks the edges of clipped pulses. At a higher gain R, which follows the
rate with a time constant of 16,384 samples (0.27 ms), rises above 1/64 and
only clipped samples are taken. R starts from 0 at enable, so at such a gain
saturated noise samples are blanked for a while after the settle time (at
one saturated sample in 24, until about 7,700 samples after enable). Noise
that reaches full scale saturates samples singly or a few in a row, and a
jammer that clips only at its peaks does the same. With the reset value of
``BLANK_CLIP`` (12), noise that saturates one sample in three still makes a
clipped sample with a probability of only about 2 x 10^-6, so saturated
noise neither keeps a run alive nor joins two pulses into one run. The core
of a clipped DME pulse saturates every sample for a few microseconds and is
blanked whatever its power. A jammer that saturates nearly every sample is
clipped throughout, reaches the cap and is then left unblanked like any
lasting interferer. Writing 0 to ``BLANK_CLIP`` leaves saturation out of the
decision, rare saturations included.

Estimate. After the decision, with s = ``BLANK_SHIFT.SLOW`` when the sample
is a pulse and s = ``BLANK_SHIFT.EST`` otherwise:

.. code-block:: text

   E = E + floor((P * 256 - E) / 2^s)

The slow update lets a pulse barely raise its own threshold, while a lasting
step still moves the estimate. A candidate that is not a pulse (while
suspended or at the cap) updates at the normal rate.

Blank window. Output sample m is blanked when a pulse occurred at any sample
j with m - ``BLANK_POST`` <= j <= m + r_j. For a pulse that is not clipped
r_j = ``BLANK_PRE`` (0 to 15). For a clipped pulse r_j = max(``BLANK_PRE``,
min(s_j - 1, 15)), where s_j is the number of saturated samples in a row up
to and including j. A blanked sample leaves the blanker with I = Q = 0 and
its blank flag set. The flag travels with the sample through the notches to
``sample.blank``.

Adaptive notches
----------------

Two notches are cascaded after the blanker. Notch 0 takes the blanker
output u, and notch 1 takes the output of notch 0 (u itself when notch 0 is
bypassed). Each is the complex filter

.. code-block:: text

   H(z) = (1 - w z^-1) / (1 - rho w z^-1),   rho = 1 - 2^-K

with K = ``NOTCH_CFG.POLE`` and a zero w that adapts by LMS. Each notch
keeps a state f (I and Q, 24 bits signed, 12 fraction bits like e), a zero
w (I and Q, 18 bits signed, 16 fraction bits) and a pending step d (I and
Q). All three are 0 after reset and held at 0 while the notch is bypassed
(its ``NOTCH_EN`` bit or ``CLEAN_EN`` is 0). A bypassed notch passes its
input unchanged.

For one sample, with f, w and d as left by the previous sample:

.. code-block:: text

   p_i = floor((f_i * w_i - f_q * w_q) / 2^16)
   p_q = floor((f_i * w_q + f_q * w_i) / 2^16)
   l   = floor(p / 2^K)                            (per component)
   v   = sat17(u - l)                              (notch output)
   f   = sat24(u + (p - l))
   g_i = f_i * v_i + f_q * v_q                     (f before this update)
   g_q = f_i * v_q - f_q * v_i
   t   = sat18(w + d)                              (per component)
   w   = t  when t_i^2 + t_q^2 <= 2^32, else w is kept
   d   = floor(g / 2^(8 + M))                      (per component)

with M = ``NOTCH_CFG.STEP``. satN clamps to the N-bit two's complement
range. d is set to 0 for a blanked sample, so the zeros of a blank run do
not pull the notch. The products are exact, and every shift is an
arithmetic shift right. The cleaned sample c of the path is v of notch 1.

The step found on sample n is applied after sample n + 1 has been
filtered, so the zero used for sample n + 2 is the first to include it.
The one-sample delay leaves time to square the candidate t before it is
used.

The candidate test keeps \|w\| <= 1 at every sample. Because p - l is p
scaled by rho (to within rounding), the pole radius never exceeds rho for
any step size and input, and the filter stays stable. A candidate outside
the unit circle is dropped as a whole, so w does not move on that sample.
With a large step (small M) the candidates can stay outside and the zero
then stops where it is. With \|w\| <= 1, \|f\| stays below
2^K (\|u\| + 3), so f never saturates for ``POLE`` of 6 or less. Above
that, a tone near full scale can saturate f, and the notch then cancels
it only in part.

Each notch reports w in ``NOTCH0_ZI`` and ``NOTCH0_ZQ`` (``NOTCH1_...``
for notch 1). The notch centre is atan2(w_q, w_i) / 2 pi times 61.38 MHz,
and the attenuation at the centre is (1 - r) / (1 - rho r) with
r = \|w\|, which approaches 1 while a tone is being cancelled.

Correlator output
-----------------

With s = ``CTRL.REQ_SHIFT`` (0 to 7), from the cleaned sample c:

.. code-block:: text

   r = floor((c + 2^(11 - s)) / 2^(12 - s))
   sample.i = clamp(r, -7, +7)         (4-bit two's complement)

and likewise for Q. The output therefore rounds half up and never uses the
code -8. ``sample.blank`` is the blank flag of c.

Statistics
----------

Statistics are taken from the aligned codes x before DC removal (the zero
sample of an underrun included), over a window of L = max(``STAT_LEN``, 1)
samples. Per sample:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Quantity
     - Added per sample
   * - magnitude sum
     - \|x_i\| + \|x_q\| (\|-8\| = 8)
   * - power sum
     - x_i^2 + x_q^2
   * - saturation count
     - 1 when x_i or x_q is -8 or +7
   * - blanked count
     - ``sample.blank`` presented with the same tick
   * - histogram
     - bin (x_i mod 16) of ``HIST_I`` and bin (x_q mod 16) of ``HIST_Q``
       each count 1, so code -1 is bin 15

A sample is counted in the cycle of its tick. After the L-th sample the
totals are copied to the readable registers together, ``STAT_SEQ``
increments, the accumulators restart from 0 and, when the window's
saturation count is greater than ``SAT_LIMIT``, ``evt_sat`` pulses. Software
reads ``STAT_SEQ`` before and after reading a set to detect a window that
ended in between. The mean magnitude of a component is the magnitude sum
divided by 2L, and the mean power per component is the power sum divided by
2L.

Snapshot path
-------------

The snapshot path runs continuously on every input. Only the input selected
by a capture is recorded by drn_snap.

NCO and mixer. The input's NCO word is W = ``IF_WORD`` + O (mod 2^32), where
O is the capture offset latched from ``cap_ctl.nco_offset`` at this input's
last capture start (0 after reset, readable as ``NCO_OFFSET``). The unit is
2^-32 cycles per sample at 61.38 MS/s. For input sample n the phase is
phi_n, with phi_(n+1) = phi_n + W (mod 2^32). With p = phi_n bits 31:26 and
the quarter-wave table

.. code-block:: text

   Q[j] = round(127 cos(2 pi (j + 0.5) / 64)), j = 0 .. 15
        = 127 126 123 120 115 109 102 94 85 76 65 54 43 31 19 6

the cosine C and sine S are, with q = p bits 5:4 and j = p bits 3:0:

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - q
     - C
     - S
   * - 0
     - Q[j]
     - Q[15 - j]
   * - 1
     - -Q[15 - j]
     - Q[j]
   * - 2
     - -Q[j]
     - -Q[15 - j]
   * - 3
     - Q[15 - j]
     - -Q[j]

The mixer input is m = floor(c / 256) (9 bits signed) per component, and the
mixed sample (18 bits signed, exact) is

.. code-block:: text

   z_i = m_i * C + m_q * S
   z_q = m_q * C - m_i * S

Filter and decimation. Each input sample also has a decimation index d_n,
which counts 0, 1, 2, 0, ... A filter output is formed at sample n when
d_n = 1 and the filter is primed:

.. code-block:: text

   y = z(n-4) + 2 z(n-3) + 3 z(n-2) + 2 z(n-1) + z(n)     (22 bits signed)

The first sample with d = 1 after a restart only primes the filter and forms
no output, so the outputs after a restart at sample S0 are formed at samples
S0 + 4 + 3k and use only samples from S0 on. Snapshot sample k is centred on
input sample S0 + 3k + ``SNAP_GROUP_DELAY``, with ``SNAP_GROUP_DELAY`` = 2 in
``drn_pkg``.

Quantizer. With a = \|y\| for each component and threshold T, the 2-bit code
v is the two's complement value whose level is 2v + 1:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Condition
     - Level
     - Code
     - Bits (``i`` or ``q``)
   * - y >= 0, a >= T
     - +3
     - 1
     - 01
   * - y >= 0, a < T
     - +1
     - 0
     - 00
   * - y < 0, a < T
     - -1
     - -1
     - 11
   * - y < 0, a >= T
     - -3
     - -2
     - 10

Threshold. A magnitude estimate M (31 bits unsigned, 8 fraction bits, 0
after reset) is updated after every filter output with A = a_i + a_q:

.. code-block:: text

   M = M + floor((A * 256 - M) / 1024)
   T = floor(M / 512) + floor(M / 2048)

T is 0.625 of the mean of A, close to one standard deviation of a Gaussian
component. Output k is quantized with the T that follows the update by
output k - 1. M and T are not reset by a capture start, so they carry across
captures, and after reset the first outputs all take the larger level until
M has settled (a time constant of 1,024 outputs, 50 us).

Restart. ``cap_ctl.start`` with ``cap_ctl.input_sel`` equal to this input's
number is asserted by drn_snap in the cycle of a tick. The sample of that
tick (count S0) is the restart sample: O is latched, phi_S0 = 0, d_S0 = 0 and
the filter is unprimed. A filter output formed at sample S0 - 1 has not yet
left the pipeline at the restart and is dropped (it still updates M), so
the first ``snap_valid`` after the start carries snapshot sample 0. The
first sample after reset behaves as a restart with O = 0.

Timing. The output formed at sample n pulses ``snap_valid`` 13 cycles after
the ``sample_valid`` of sample n (12 cycles after its tick), and
``snap_sample`` holds until the next output. Outputs are 30 cycles apart.

Soft controls
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Control
     - Effect
   * - ``CTRL.DC_EN`` = 0
     - Clears both DC estimates and holds them at 0.
   * - write of ``CTRL``
     - Applies from the first sample whose tick comes three or more cycles
       after the cycle in which the write is answered. A write answered one
       or two cycles before a tick may apply in part to that sample.
   * - write of ``IF_WORD``
     - The new word is used for the phase step after sample n when the
       write is answered no later than two cycles after the tick of sample
       n, and from the following step otherwise. ``if_write`` pulses in
       the cycle in which the write is answered, whatever the value.
   * - write of ``STAT_LEN``
     - Restarts the statistics window and clears the accumulators. Samples
       whose tick comes after the cycle in which the write is answered
       count in the new window. A sample whose tick falls in that cycle is
       not counted. The readable registers keep the last complete window.
       This holds for any new length, including one below the count the
       running window has already reached.
   * - write of ``CLEAN_CTRL``
     - Taken with the next sample whose tick comes three or more cycles
       after the cycle in which the write is answered, and applied to the
       sample after it (see Settings per sample). A 0 in ``BLANK_EN``
       clears the blanker state, and a 1 starts the settle count from 0.
       A 0 in a ``NOTCH_EN`` bit clears that notch's f, w and d.
   * - write of a blanker or notch setting
     - Takes effect within one sample period. For a bit-exact comparison,
       change these settings only while the blanker or notch concerned is
       disabled.
   * - capture start (``cap_ctl``)
     - Restarts the snapshot NCO phase and decimation index as described
       above.
   * - write of a counter
     - Clears it (an event of the same cycle counts 1).

Reset
-----

Reset clears the alignment state, the DC estimates, the NCO, the offset, the
magnitude estimate, the statistics (accumulators, readable copies and
``STAT_SEQ``), the blanker's delay line, estimate, run state,
saturated-sample count and saturation rate, both
notches' state, zero and pending step, the counters and the outputs, and
loads the register reset values. The first accepted strobe of input 0
after reset opens the first window.

Errors and counters
-------------------

``EARLY``, ``STALE``, ``UNDERRUN`` and ``BLANK_CAPS`` are 32-bit counters
that wrap. A read of an unmapped offset or a write to a read-only register
returns an error and has no effect. Every access is answered in the cycle
after it is seen.