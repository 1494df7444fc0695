drn_acq: acquisition engine
===========================

drn_acq searches one PRN at a time over code phase and Doppler with a
PMF-FFT. A search fills a code RAM from its own drn_cgen instance, has
drn_snap capture (or reuse) a snapshot, and then replays the snapshot once per
pass. Every pass correlates L code-phase lanes (L = ``Cfg.num_lanes``, 1,024 on
the large build and 256 on the small build) against the replayed samples,
forms 1,023-sample partial correlations, transforms each 1 ms window of 20
partials with two streaming 32-point FFTs, and adds the squared magnitudes of
up to 10 windows into a noncoherent RAM. Detection runs while the last window
is added. The best candidate of all passes can be confirmed by a verification
dwell on a fresh capture, and the result is handed to drn_trk as a
``drn_handover_t`` record.

The unit is built from these modules: ``drn_acq_regs`` (registers and request
queue), ``drn_acq_ctrl`` (search sequence) with ``drn_acq_pass`` (pass
sequencer), ``drn_acq_prop`` (phase propagation to a new capture) and
``drn_acq_refine`` (frequency and code-phase refinement), ``drn_acq_eval``
(pass tests), ``drn_acq_code`` (code RAM fill), ``drn_acq_lanes`` (lane
correlators), ``drn_acq_pbuf`` (partial buffer and FFT feed), ``drn_acq_fft``
with ``drn_acq_fft_stage``, ``drn_acq_ncoh`` (noncoherent RAM and the code
rates of the bins) and ``drn_acq_detect``. Private types and constants are in
``drn_acq_pkg``.

Requests
--------

A request enters a queue of eight entries. Host requests are written through
the staging registers of the acquisition region and submitted with
``CMD.SUBMIT``. Re-search requests come from drn_trk on the ``research``
port and pass through an input register of two entries (``drn_skid``).
``research_ready`` is high while the input register has room. It is a flop of
the register and does not depend on ``research_valid``, ``research`` or
``reg_req``, so a request is normally accepted in the cycle in which it is
offered. The request at the output of the input register arrives at the queue
from the cycle after its acceptance, and the rules below apply to it in the
cycle in which it arrives. Both kinds share the queue and are served in
arrival order. When a host submit and a re-search arrive in the same cycle,
the host request is queued and the re-search stays in the input register. A
duplicate re-search (see below) takes no place in the queue, so it leaves the
input register and is dropped even in a cycle in which a host submit is
queued. drn_trk holds ``research_valid`` and ``research`` unchanged until
``research_ready`` is high, and an assertion checks this.

The head is the oldest entry. An entry is the head from the cycle after it is
queued into an empty queue, or from the cycle after the entries ahead of it
have left or been flushed. A request at the head leaves the queue in the
first cycle in which the sequencer is idle (at the earliest the cycle after
the ``evt_done`` of the running search), or at once when it is a stale
re-search.

.. list-table:: Request checks
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Outcome
   * - ``CMD.SUBMIT`` while the queue holds eight entries
     - The write is refused with ``reg_rsp.error`` and nothing is queued.
   * - ``CMD.SUBMIT`` with N of 0 or above 10, a start phase of 20,460 or
       more, zero passes on a ranged search, handover to a channel at or above
       ``Cfg.num_channels``, a code length other than 10,230, or FLUSH set in
       the same write
     - The write is refused with ``reg_rsp.error`` and nothing is queued.
   * - Re-search that arrives while the queue is full and is not a
       duplicate
     - Stays in the input register. A second request can be accepted
       behind it, and ``research_ready`` is then low until the first one
       is queued.
   * - Re-search offered during reset or in the first cycle after it
     - ``research_ready`` is low.
   * - Re-search whose generation equals its channel's pending generation
       (a duplicate) when it arrives
     - Leaves the input register, also with a full queue, and is dropped.
       ``DROPS.DUPLICATE`` counts it.
   * - Re-search at the head of the queue whose generation differs from
       ``chan_gen`` of its channel, checked in every cycle, also while a
       search runs
     - Leaves the queue in that cycle without a search. ``DROPS.STALE``
       counts it.
   * - Re-search with a code length other than 10,230, when it leaves the
       queue
     - Ends as REJECTED without a code fill or a capture. Its record with
       status ``HO_REJECTED`` is offered to drn_trk, and then the result
       registers are written and ``evt_done`` pulses, with
       ``RESULT.RESEARCH`` set and the channel in ``RESULT.CHANNEL``.

A host request with handover is stamped with ``chan_gen[channel]`` in the
cycle it is queued. A re-search keeps the generation that drn_trk gave it.
The generation is copied into the handover record, and drn_trk discards a
handover whose generation is no longer current.

Every channel has a pending generation, which is either empty or holds the
generation of the channel's latest queued re-search. A re-search whose
generation equals the pending one is a duplicate. Any other re-search is
queued when the queue allows it, and its generation becomes the pending one,
even when an older re-search of the channel is still queued. When a re-search
leaves the queue, to run or to be dropped as stale, the pending generation of
its channel becomes empty if it equals the generation of that entry, and is
kept otherwise. When a re-search arrives in the cycle in which an entry of the
same channel leaves, the duplicate test uses the pending generation at the
start of the cycle, and a queued arrival's generation is the pending one after
the cycle, whatever the leaving entry was. An arrival with the generation of
the leaving entry is therefore dropped as a duplicate, and the leaving entry
answers for both.

A re-search becomes a one-pass search on a fresh capture. The capture's
``nco_offset`` is ``research.doppler`` without the half bin, so bin 0 is
centred on the channel's own frequency, and the pass is centred on
``centre_phase`` propagated from ``phase_count`` to the new capture as
described under Verification. It uses ``RESEARCH.NONCOH`` and the thresholds
in ``RESEARCH_THRESH`` (both taken when the re-search is queued), has no
verification dwell and refines its peak as a dwell does. Every re-search
that leaves the queue and is not stale ends with a record to its channel,
whatever its outcome (see Results and handover).

The code RAM holds exactly 10,230 chips. A host submit with another code
length is refused, and a re-search with another length is rejected when it
leaves the queue, because drn_trk can track shorter codes.

Search sequence
---------------

#. The request leaves the queue and the cycle counter starts. A re-search
   whose code length is not 10,230 ends here as REJECTED. Its record is
   offered in the next cycle, and its result is written in the cycle after
   drn_trk accepts it (``CYCLES`` = 1).
#. drn_cgen is loaded with the request's code parameters and advanced one chip
   per cycle for 10,230 cycles while the chips are written to the code RAM,
   16 chips per word.
#. A capture is requested (``cap_req``). The search waits for ``cap_done``
   and keeps ``cap_rsp.start_count`` minus one as the reference count C0
   (see Passes).
#. The passes run. Each pass asks drn_snap to replay from snapshot sample
   tau0 for N x 20,460 + L - 1 samples. The transform of a pass's last window
   overlaps the next pass's replay.
#. When every pass has reported, the best candidate goes to the verification
   dwell if the request asks for one, and otherwise directly to the result.
#. A handover record is offered when the outcome allows it. The result
   registers are written and ``evt_done`` pulses.

.. list-table:: Capture requests
   :header-rows: 1
   :widths: 18 22 12 48

   * - Capture
     - ``noncoh``
     - ``fresh``
     - ``nco_offset``
   * - Search
     - N
     - ``REQ_CTRL.FRESH``
     - F0 + 21,866
   * - Re-search
     - ``RESEARCH.NONCOH``
     - 1
     - ``research.doppler``, without the half bin
   * - Verification
     - N, or ``EDGE.NONCOH`` for an edge candidate
     - 1
     - frequency under test, without the half bin

F0 is the request's ``nco_offset`` (``REQ_NCO``). Frequencies are 32-bit words
in units of 2^-32 cycles per sample at 61.38 MS/s, the carrier NCO unit. One
bin (625 Hz) is 43,733, half a bin is 21,866 and a quarter bin is 10,933. All
frequency sums wrap modulo 2^32. ``cap_req.prn`` and ``cap_req.input_sel``
come from the request.

Passes
~~~~~~

Phases are in half-chips, 0 to 20,459. Pass p starts at
tau0(p) = (start + p x (L - 8)) mod 20,460, where start is the request's
start phase. A full search (``FULL`` = 1) uses start = 0 and
ceil(20,460 / (L - 8)) passes, which is 21 on the large build and 83 on the
small build. A ranged search runs ``num_passes`` passes.

Lane j of a pass tests the hypothesis that the code epoch (chip 0) falls on
snapshot sample tau0 + j, modulo 20,460, so the phase it reports is
(tau0 + j) mod 20,460.

Phase p of a capture with start count S names input sample S + 3p + 1 as
the first sample of the code's chip 0. drn_fe centres snapshot sample k on
input sample S + 3k + ``SNAP_GROUP_DELAY`` (S + 3k + 2), so it stands for
input samples S + 3k + 1 to S + 3k + 3, and chip 0 of lane p spans snapshot
samples p and p + 1, which stand for input samples S + 3p + 1 to S + 3p + 6.
Without noise, lane p gives the largest correlation when chip 0 starts on
input sample S + 3p, S + 3p + 1 or S + 3p + 2, so the phase names the start to
within one input sample either way, without bias. Every count that the unit
reports or propagates is therefore the reference count C = S - 1 of its
capture, and phase p of C names input sample C + 3p + ``SNAP_GROUP_DELAY``,
the convention of the handover record.

Lane correlators
----------------

Replay sample r (r = 0 for the first sample of the pass) is snapshot sample
tau0 + r. A snapshot sample holds two-bit I and Q codes v, each read as the
level 2v + 1 with v in two's complement, so the codes 10, 11, 00 and 01 are
-3, -1, +1 and +3.

Tap 0 of the code delay line carries chip floor((r mod 20,460) / 2) at replay
sample r, and tap j carries tap 0 delayed by j samples, so lane j multiplies
sample r by chip floor(((r - j) mod 20,460) / 2). A chip value of 0
multiplies by +1 and a chip value of 1 by -1.

Lane j starts its first partial at replay sample j and closes partial m
after sample j + 1,023 m + 1,022, for m = 0 to 20 N - 1. A partial is the sum
of its 1,023 products, separately for I and Q, in 13-bit signed accumulators,
which cannot overflow. Each partial is then scaled with the shift s_p
(``SCALE.PARTIAL_SHIFT``):

``y = sat8((x + h) >> s_p)``

where h is 2^(s_p - 1) for s_p > 0 and 0 otherwise, ``>>`` is an arithmetic
shift and sat8 clamps to -128 to +127. The partial of lane j is the complex
value y_I + i y_Q. Lanes close one partial per replay sample, except that
lanes 0 and 1,023 close together on the large build, and the closing lane is
selected from the accumulators through two register stages, so no lane needs
a shadow copy.

Partial buffer
~~~~~~~~~~~~~~

Partials are stored in a single-port ring of 40 slots of L lanes, 16 lanes of
16 bits per 256-bit word (lane 16g + n in bits 16n + 15 to 16n, Q in the high
byte). Window w (counted from the start of the search, across passes) uses
slots 20 (w mod 2) to 20 (w mod 2) + 19, so the first window of a pass never
overwrites the last window of the previous pass while it is transformed.

The port is shared on a free-running 32-cycle grid. Transform reads take grid
cycles 0 to 19 of every active block and writes take any other cycle. A word
completes at most once every 16 replay samples, so writes wait in a queue of
two entries, which cannot overflow. A transform block for a lane pair of word
group g of window w starts only after the word of that group holding the
window's last partial has been written, so replay gaps only delay the
transform.

The code RAM has one port as well. The fill and the replay of a search never
overlap, so it needs no schedule.

FFT
---

Two FFTs run in lockstep on lanes 2i (FFT A) and 2i + 1 (FFT B). Each block
of 32 grid cycles transforms the 20 partials of one lane of window w,
followed by 12 zeros. Blocks go in order of i, from 0 to L/2 - 1, and are
separated by idle blocks only while the partial buffer is not ready.

The transform is a radix-2 decimation-in-frequency FFT of 32 points (radix-2
single-path delay feedback in hardware). For stage s = 0 to 4, with
h = 16 / 2^s, every block of 2h values x is replaced by

* ``x'[n] = x[n] + x[n + h]``
* ``x'[n + h] = T(x[n] - x[n + h], 2^s n)``

for n = 0 to h - 1. ``T(v, k)`` multiplies by the twiddle (c_k, d_k) with
c_k = round(16,384 cos(2 pi k / 32)) and d_k = round(-16,384 sin(2 pi k / 32)):

* real part ``(re(v) c_k - im(v) d_k + 8,192) >> 14``
* imaginary part ``(re(v) d_k + im(v) c_k + 8,192) >> 14``

with arithmetic shifts. This rounding is exact for k = 0 and k = 8. All values
are 14-bit signed, and the bounds of the input make overflow impossible.
Output position n of a block carries bin b = bitrev5(n), the five-bit reversal
of n. Bin b is the frequency index k = b for b < 16 and k = b - 32 for
b >= 16.

Bin k of a search capture is centred on F0 + (k + 1/2) x 625 Hz, because the
capture NCO carries half a bin. Bin k of a re-search or a dwell is centred k x
625 Hz from its capture's ``nco_offset``. Bin distances are taken modulo 32.

Noncoherent accumulation
------------------------

Each output becomes a 24-bit cell value

``c = min((re^2 + im^2 + g) >> s_w, 16,777,215)``

where s_w is ``SCALE.POWER_SHIFT`` and g is 2^(s_w - 1) for s_w > 0 and 0
otherwise.

The noncoherent RAM holds L x 32 cells of 24 bits. In window w of a pass
(w from 0), the output of lane j and bin b goes to address a = j + s(b, w)
with

``s(b, w) = clamp((R_b x D_w + 2^35) >> 36, -2, +2)``

where D_w = w x DRIFT is accumulated once per window and the shift is
arithmetic. R_b is the code rate of the bin's own frequency F_b = F_c + k x
43,733, with F_c the capture's ``nco_offset`` and k the signed bin, converted
as in the propagation (Verification): R_b = (F_b x 853,079) >> 20, with F_b
clamped to the 24-bit signed range. The code of a signal at F_b drifts by R_b
x 2^-36 input samples per input sample, so R_b x DRIFT x 2^-36 is its drift in
half-chips over one window when ``DRIFT`` holds 20,460, its reset value. The
shift therefore follows the true frequency of the bin on a search, a re-search
and a dwell alike. The 32 values of R_b are computed within 36 cycles after
``cap_req`` is accepted and are held until the next capture request. The
sequencer raises that request only after every window of the capture has been
added and the refinement of its winning cell, drift correction included, has
ended. The first dwell of an edge candidate is therefore shifted and corrected
with its own rates, and the second dwell's ``cap_req`` follows them. An output
whose address falls outside 0 to L - 1 is dropped. In window 0 every cell is
written with c. In later windows a cell becomes min(cell + c, 16,777,215).

An FFT output sums 20 partials of magnitude at most 128 x sqrt(2), so re^2 +
im^2 stays below 13.2 million, and with s_w of 3 or more (the reset value is
5) ten windows of that bound stay below 2^24. No pass has more than ten
windows, because a submit with N above 10 is refused and ``RESEARCH.NONCOH``
and ``EDGE.NONCOH`` are clamped to 1 to 10 when written. No cell can
saturate at those shifts whatever the signal level, so the floor, the
thresholds, the peak-to-second-peak test, the refinement and the phase never
see a clipped value.

The RAM is four single-port banks selected by address parity and by bit 4 of
the bin (the parity of the output position). A bank word of 384 bits holds 16
cells of one bin and one address parity, address a in slot n = (a >> 1) mod 16
(bits 24n + 23 to 24n) of word (b mod 16) x L / 32 + (a >> 5). A
read-modify-write reads in cycle t and writes back in cycle t + 3. FFT A and
FFT B use the same shift, so in every cycle their cells differ in address
parity, and the odd latency puts every write-back in the other half of the
banks from the reads of that cycle. Every bank therefore sees at most one
access per cycle. The same word is read again only by the next lane pair, 32
cycles later.

Detection
---------

Detection watches the cells written in the last window of a pass, two per
cycle (addresses a and a + 1 of one bin).

* The floor sum adds every cell written in the last window. The floor is the
  sum shifted right by log2(32 L) bits.
* A cell qualifies for the peak list only if 4 <= a <= L - 5. Of the two
  cells of a cycle, the larger qualifying cell goes on (the lower address on
  a tie).
* The peak list has four entries E0 to E3, empty at the start of the last
  window. Each qualifying cell passes E0, E1, E2 and E3 in turn. Two cells are
  near when their addresses differ by at most 2 and their bins by at most 1
  modulo 32. At each entry:

  - an empty entry takes the cell and the cell stops,
  - a near entry keeps the larger of the two (the entry on a tie) and the
    cell stops,
  - an entry smaller than the cell is swapped with it and the former entry
    goes on,
  - otherwise the cell goes on.

  A cell or entry that leaves E3 is discarded. The hardware pipelines the
  list one entry per cycle, and the outcome equals this sequential rule with
  cells taken in output order (pair i, then position n).
* At the end of the pass the peak is E0, and the second is the largest of
  E0 to E3 that is not near the reference (0 when there is none). The
  reference is E0 on a search pass and the box peak on a dwell.

A search pass passes when ``256 x peak > alpha x floor`` and
``256 x peak > beta x second``, where alpha and beta are the request's
unsigned Q8.8 values, and a pass with an empty list fails. The search keeps
the passing pass with the largest peak, the earlier pass on a tie. Its
candidate phase is (tau0 + a) mod 20,460 and its candidate frequency is
F_k = F_c + k x 43,733, with F_c the capture's ``nco_offset`` and k the
signed bin of the peak. F_c is F0 + 21,866 on a search and
``research.doppler`` on a re-search.

Verification
------------

A verification dwell tests one frequency F_v on a fresh capture whose
``nco_offset`` is F_v, so bin 0 of the dwell is centred on F_v. The candidate
phase tau_c at the reference count C0 of the search capture is propagated to
the reference count C1 of the dwell's capture:

#. dt = C1 - C0, which equals the difference of the two start counts. A dwell
   with dt of 2^32 or more fails without a pass.
#. R = (F x 853,079) >> 20, with F the frequency under test clamped to the
   24-bit signed range and an arithmetic shift.
#. drift = (dt x R + 2^35) >> 36.
#. e = (3 tau_c - dt - drift) mod 61,380, in the range 0 to 61,379.
#. tau' = ((e + 1) x 43,691) >> 17, and tau' = 20,460 becomes 0.

The dwell runs one pass with tau0 = (tau' - L/2) mod 20,460. Its box is the
cells of the last window with L/2 - 2 <= a <= L/2 + 2 and bin index 31, 0
or 1. The box peak is the largest box cell, the first in output order on a
tie. The dwell passes when ``256 x box peak > alpha_v x floor``, with alpha_v
from ``VERIFY.ALPHA`` (``VERIFY.EDGE_ALPHA`` for an edge dwell), and fails
when the box is empty.

A candidate in bin -16 or +15 is an edge candidate and gets two dwells, first
at F_k and then at F_k + 32 x 43,733 (bin -16) or F_k - 32 x 43,733 (bin +15),
each with its own capture and ``EDGE.NONCOH`` windows. When both pass, the one
with the larger box peak wins, and the first on a tie. Any other candidate
gets one dwell at F_k with the search's N.

The frequency and the code phase of a passing dwell are refined as described
under Frequency refinement and Code-phase refinement, from its box peak and
with F_c = F_v.

A re-search uses the same propagation with tau_c = ``centre_phase``, C0 =
``phase_count`` and F = ``research.doppler``, and C1 the reference count of
its own capture (its start count minus one). A re-search whose dt is 2^32 or
more ends as REJECTED without a pass. A passing re-search is refined from its
peak E0 with F_c = ``research.doppler``.

Frequency refinement
--------------------

Every handed-over frequency is refined. A passing dwell, a passing re-search
and the best pass of a host search move their frequency by up to half a bin,
in quarter-bin steps, towards the stronger of the two bins beside their
winning cell. The winning cell (the box peak of a dwell, the peak E0 of a
search pass or a re-search) has value P, address a and bin b. The cells L at
address a and bin b - 1 and R at address a and bin b + 1, bins modulo 32, are
read back from the noncoherent RAM after the pass, and F is the floor of the
same pass. All values are unsigned 24-bit cells and every step below is exact
integer arithmetic:

#. P' = max(P - F, 0), L' = max(L - F, 0) and R' = max(R - F, 0).
#. D = abs(R' - L'), with the sign s = +1 when R' > L' and s = -1 otherwise.
#. The step q is 2s when 64 D > 44 P', s when 64 D > 13 P' and not
   64 D > 44 P', and 0 otherwise.

The refined frequency is F_c + k x 43,733 + q x 10,933 modulo 2^32, with
F_c the ``nco_offset`` of the pass's capture and k the signed bin of the
winning cell. For a host search F_c is F0 + 21,866, so its refined frequency
is F_k + q x 10,933.

A host search refines a pass as soon as the pass becomes the search's best
one, because the next pass overwrites the cells. The read-back falls between
the last transform of that pass and the first transform of the next, which
cannot start before the next replay has delivered a whole window. The
refined frequency is used only by a search without a dwell. A dwell is
still centred on the unrefined F_k.

Without noise, (R' - L') / P' is 0 for a signal at the centre of bin b and
grows to about 1 at the edge of the bin. It reaches 13 / 64 about an eighth of
a bin from the centre and 44 / 64 about three eighths of a bin from it, so q
is the quarter-bin step nearest to the signal. The half-bin step covers a
signal near the edge of the bin whose neighbour came out slightly lower than
the winning cell. The floor adds the same amount to every cell and is removed
so that the thresholds do not depend on the noise level.

Code-phase refinement
---------------------

Every handed-over code phase is refined in the same three cases as the
frequency, and from the same winning cell (value P, address a, bin b) and
floor F. The refinement chooses a step h of -4 to +4 half input samples
towards the stronger of the two cells beside the winning cell in code phase.
The cells E at address a - 1 and T at address a + 1, both in bin b, are read
back from the noncoherent RAM after the pass, together with L and R. A
neighbour address outside 0 to L - 1 is not read and its value is taken as F.
Every step below is exact integer arithmetic on unsigned 24-bit cells:

#. P' = max(P - F, 0), E' = max(E - F, 0) and T' = max(T - F, 0).
#. D_c = abs(T' - E'), with the sign s_c = +1 when T' > E' and s_c = -1
   otherwise.
#. The step h is s_c times the number of the limits 7 P', 22 P', 43 P' and
   74 P' that 64 D_c exceeds.

The cells of a pass peak where the code lay on average over its windows,
while the record names the start at the capture's reference count. Window w
sees the code of bin b drift by (w + 1/2) x R_b x DRIFT x 2^-36 half-chips on
average, of which s(b, w) has been taken out, so the step is corrected by the
mean of the remainder over the N windows of the pass, in input samples, and
the sum is rounded once. With K = R_b x DRIFT, R_b from the capture of the
pass and b the bin of the winning cell:

#. Q = N^2 x K - 2^37 x (s(b, 0) + ... + s(b, N - 1)), which is 2^37 times
   the sum of the remainders in half-chips. For a wrapped cell
   (tau0 + a >= 20,460) 2 N K is added to Q.
#. X = h x N x 2^36 + 3 Q, which is N x 2^37 times h / 2 + 3 Q / (N x 2^37),
   the step plus the mean remainder in input samples.
#. ``code_fine`` is +2 when X >= 3 N x 2^36, +1 when N x 2^36 <= X < 3 N x
   2^36, 0 when -N x 2^36 <= X < N x 2^36, -1 when -3 N x 2^36 <= X < -N x
   2^36, and -2 otherwise. This is the sum rounded half up and limited to -2
   to +2, the range that drn_trk accepts.

The drift correction c of a cell is the same rounding with h = 0. For example,
a cell at 9,800 Hz with N = 10 has shifts of 0 in windows 0 to 3 and +1 in
windows 4 to 9, a mean remainder of 0.69 input samples and c = +1. At 8,000 Hz
the mean remainder is 0.23 samples with N = 10 and 0.61 samples with N = 3. A
wrapped cell names phase tau0 + a - 20,460, whose chip 0 lies one code period
before the pass's first replay sample. Its windows see the code one window
later after that start than the windows of an unwrapped cell, so every
remainder grows by K x 2^-36 half-chips and Q by 2 N K. The cell is wrapped
exactly when its phase is below its address.

``code_fine`` goes into the record and into ``RESULT_FINE``, so the
code's chip 0 starts on input sample ``capture_count + 3 code_phase +
code_fine + SNAP_GROUP_DELAY`` modulo 61,380.

A host search without a dwell reports the ``code_fine`` of its best pass,
which is refined as soon as it becomes the best one. A dwell is centred on the
unrefined candidate phase, and a verified search reports the ``code_fine`` of
its winning dwell. A re-search reports that of its own pass.

The neighbours never reach the edge of a pass. A search peak lies at 4 <= a
<= L - 5 and a dwell box at L/2 - 2 <= a <= L/2 + 2, so E and T lie at 3 <= a
<= L - 4, where the drift shift of at most two addresses lets every window of
the pass add its output. The cells near lanes 0 and L - 1 can miss windows,
which is why the peak list skips them and why consecutive passes overlap by
eight phases. E and T are always taken from the pass of the winning cell,
never from the overlapping part of a neighbouring pass.

The thresholds follow from the correlation shape of the replayed samples. A
chip of the replica covers two snapshot samples, and drn_fe forms each of them
from five input samples weighted 1, 2, 3, 2 and 1, so the replica weighs the
input samples from one before a chip to one after it with 1, 2, 3, 3, 3, 3, 2
and 1. A signal whose chip 0 starts d input samples after the start named by a
lane therefore gives that lane a correlation amplitude of 16, 15, 12, 9, 6, 3,
1 and 0 for abs(d) = 0 to 7, and a cell grows with its square. The winning
lane sees d and its neighbours see d - 3 and d + 3, so D_c / P' is 0 at d = 0,
0.48 at abs(d) = 1 and 1.5 at abs(d) = 2, the last being a lane that lost to
noise. Code Doppler moves the start during a window, which interpolates the
amplitude between whole samples, and D_c / P' is then 0.225 at abs(d) = 0.5
and 0.889 at abs(d) = 1.5. Between whole samples it is 0.109, 0.348, 0.665 and
1.163 at abs(d) = 0.25, 0.75, 1.25 and 1.75, which give the limits 7 / 64, 22
/ 64, 43 / 64 and 74 / 64, so h / 2 is the half-sample step nearest to d and
has the sign of d. Rounding the step and the drift once, rather than each to
whole samples, keeps their two rounding errors from adding. The 2-bit
quantizer and the loss of an off-centre bin scale every lane alike and leave
the ratio unchanged at acquisition signal levels.

Results and handover
--------------------

.. list-table:: Outcomes (``RESULT.OUTCOME``)
   :header-rows: 1
   :widths: 8 16 76

   * - Code
     - Name
     - Meaning
   * - 0
     - NONE
     - No search has finished since reset.
   * - 1
     - NOT_FOUND
     - No pass passed its thresholds.
   * - 2
     - FOUND
     - A candidate passed and there was no dwell.
   * - 3
     - VERIFIED
     - A verification dwell passed.
   * - 4
     - REJECTED
     - Every verification dwell failed, a re-search was too old to
       propagate, or a re-search had a code length other than 10,230.
   * - 5
     - STALE
     - FOUND on a host search with handover, but the capture was older than
       ``MAX_AGE``. A re-search is never STALE.
   * - 6
     - ABORTED
     - The search was aborted.

A record with status ``HO_FOUND`` is offered for VERIFIED, and for FOUND
when the capture age is at most ``MAX_AGE``, if the request asks for one.
Re-searches always ask for one, and a FOUND re-search offers its record
whatever its age, because its capture is fresh and drn_trk checks the age
itself. The record holds:

.. list-table:: Handover record
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``status``
     - ``HO_FOUND`` (0)
   * - ``channel``, ``gen``
     - from the request
   * - ``input_sel``, ``prn``, ``code``
     - from the request
   * - ``code_phase``
     - phase of the reported cell
   * - ``code_fine``
     - code-phase step of the reported cell with its drift correction, in
       input samples, as a 3-bit two's complement value. The
       code's chip 0 starts on input sample ``capture_count + 3 code_phase +
       code_fine + SNAP_GROUP_DELAY`` modulo 61,380.
   * - ``doppler``
     - refined frequency of the winning dwell, of a re-search or of the best
       pass of a search without a dwell
   * - ``capture_count``
     - reference count C1 of the winning dwell's capture, or C0 of the
       search capture without a dwell, one less than that capture's start
       count
   * - ``age``
     - ``tick.count - capture_count``, with ``tick.count`` sampled three
       cycles before ``handover_valid`` rises, saturated to 32 bits
   * - ``peak``, ``second``, ``floor``
     - box peak (or peak), second and floor of the pass that produced the
       cell, zero-extended

A re-search that ends NOT_FOUND, REJECTED or ABORTED also offers a record,
so drn_trk takes the channel back as a failed attempt. REJECTED covers a
propagation of 2^32 counts or more and a code length other than 10,230.

.. list-table:: Status of a failed re-search record
   :header-rows: 1
   :widths: 30 20 50

   * - Outcome
     - ``status``
     - Code
   * - NOT_FOUND
     - ``HO_NOT_FOUND``
     - 1
   * - REJECTED
     - ``HO_REJECTED``
     - 2
   * - ABORTED
     - ``HO_ABORTED``
     - 3

In a failed record ``channel``, ``gen``, ``input_sel``, ``prn`` and ``code``
are taken from the request, and every other field is 0, also when the abort
came after a candidate was chosen. The record is offered through the same
handshake as a found record, after the last step of the search (for an
abort, after the drain).

A host search never offers a record with any other status than
``HO_FOUND``. A host search with handover that ends NOT_FOUND, REJECTED,
STALE or ABORTED offers none, because no channel of drn_trk waits for it, and
software learns the outcome from ``evt_done`` and ``RESULT``.

``evt_handover`` pulses, and ``RESULT.HANDED_OVER`` is set, in the cycle
drn_trk accepts a record with status ``HO_FOUND``. A record of a failed
re-search is accepted without either. The result registers are written and
``evt_done`` pulses once at the end of every search, after its record (if
any) has been accepted.

Cycle count
-----------

``CYCLES`` counts clock cycles from the cycle the request leaves the queue up
to the cycle before the result is written, both included. Two kinds of cycle
are left out: every cycle in which a capture is waited for (from the first
cycle of ``cap_req_valid`` up to and including the cycle of ``cap_done``, or
up to the cycle before ``cap_abort`` of an aborted capture), and every cycle
in which a record is offered (``handover_valid`` high, the cycle of
acceptance included). A re-search rejected for its code length therefore
counts only the cycle in which it leaves the queue (``CYCLES`` = 1).

A full search with verification on the large build must end within 4.6
million cycles. Its cycle budget is 4,566,704 cycles for a non-edge candidate
and 4,584,111 cycles for an edge candidate.

Soft controls and reset
-----------------------

A ``CMD`` write takes effect in the cycle in which it is presented on
``reg_req``, one cycle before its answer on ``reg_rsp``. That cycle is called
t below, and each control acts on the state of the unit in cycle t.

``CMD.ABORT`` ends the running search. It is ignored when, in cycle t, the
unit is idle (even if a request leaves the queue in that cycle), a handover
record is offered (``handover_valid`` is high) or the result is written
(``evt_done`` pulses). In every other cycle it takes effect, including the
steps after the last pass or dwell up to the cycle before a record is
offered or a result without a record is written. An aborted search proceeds
as follows:

* A capture request that drn_snap has not accepted by the end of cycle t is
  held until it is accepted, so the handshake is never withdrawn, and
  ``cap_abort`` pulses for one cycle in the cycle after the acceptance.
* A capture whose request was accepted in cycle t or earlier ends normally
  when its ``cap_done`` arrives in cycle t or t + 1, and no ``cap_abort`` is
  sent. Otherwise ``cap_abort`` pulses for one cycle in cycle t + 2, also
  when ``cap_done`` arrives in that cycle, and that ``cap_done`` is ignored.
* A replay that has been requested is read to its end and discarded, the FFT
  feed stops and the pipeline drains with its results ignored.
* The outcome becomes ABORTED. A re-search offers its ``HO_ABORTED``
  record, and a host search offers none. The result registers are written
  and ``evt_done`` pulses. The queue is kept.

``CMD.FLUSH`` removes every host request from the queue at the end of cycle
t and keeps the queued re-searches, in their order and with their pending
generations, so every re-search still ends in a record. Cycle t is otherwise
an ordinary cycle. The head leaves the queue as it would without the flush (a
request that leaves in cycle t still runs, and a stale re-search is dropped
and counted), and a re-search that arrives in cycle t is a duplicate, queued
or kept in the input register by the same rules as in any other cycle. A
queued one goes behind the kept re-searches. The running search is not
affected. A write with both ABORT and FLUSH does both, and one with SUBMIT
and FLUSH is refused.

``rst_n`` clears the queue, the pending generations, the controller, the
counters, the input register and the result registers. ``research_ready`` is
low during reset and in the first cycle after it. RAM contents are not reset
and every RAM word a search reads has been written earlier in the same
search.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 12 52

   * - Port
     - Dir
     - Use
   * - ``tick``
     - in
     - sample count for capture ages
   * - ``research_valid``, ``research_ready``, ``research``
     - in, out, in
     - re-search requests from drn_trk
   * - ``chan_gen``
     - in
     - current generation of every channel
   * - ``cap_req_valid``, ``cap_req_ready``, ``cap_req``
     - out, in, out
     - capture request to drn_snap
   * - ``cap_abort``
     - out
     - one-cycle pulse ending a capture in progress
   * - ``cap_done``, ``cap_rsp``
     - in
     - capture finished or reused, with its start count
   * - ``replay_req_valid``, ``replay_req_ready``, ``replay_req``
     - out, in, out
     - replay of ``length`` samples from ``start``
   * - ``replay_valid``, ``replay_sample``
     - in
     - replayed samples in order, gaps allowed
   * - ``handover_valid``, ``handover_ready``, ``handover``
     - out, in, out
     - handover to drn_trk
   * - ``reg_req``, ``reg_rsp``
     - in, out
     - register region 6, answered in the cycle after the request
   * - ``evt_done``, ``evt_handover``
     - out
     - interrupt pulses

Assertions
----------

Each module ends with concurrent assertions: stable requests on every outgoing
handshake, one register answer per request, no push into a full queue, no
overflow of the partial write queue or the block and pass queues, no transform
block before its word group was written, no transform block or refinement
while the bin rates are computed, at most one access per noncoherent bank per
cycle, FFT lanes in different address parities, no replay sample outside a
pass, a sorted peak list, a winning cell that stays unchanged while the
refinement reads its neighbours, a step h within -4 to +4 and a
``code_fine`` within -2 to +2, both settled when the refinement ends, and no
capture request while a window, a pass test or a refinement of the previous
capture is still running.

Synthesis
---------

``drn_acq`` has been synthesized as its own top at 1,024 lanes with
``syn/run_synth.sh <folder> drn_acq``, the script behind ``make synth``, and
timed whole at the slow corner before placement with the port delays of
``syn/constraints.sdc``. Nets were buffered by ``repair_design`` and only
data pins were timed. On the present RTL the unit has 542,906 cells,
126,817 um^2 and 38 macros, and it meets 613.8 MHz with a worst setup slack
of +171.5 ps, from the ``cap_rsp`` port to the capture count of
``drn_acq_ctrl`` (11 levels). The only path through the unit from an input
to an output is ``handover_ready`` to ``evt_handover`` (+581.9 ps).

The refinement holds the winning cell and the floor of its pass in
registers of ``drn_acq_refine``, loaded in the cycle of the first neighbour
read. The floor step starts from these registers, so the selection of the
dwell by ``dwell_index`` ends at them. The floor step comes after the four
read-backs, so the register adds no cycle, and ``make test-acq_cycles``
still counts 4,565,170 and 4,581,695 cycles. The re-search input register
removed the two paths from the input ports to ``research_ready``.

.. list-table:: Worst setup paths of the unit runs
   :header-rows: 1
   :widths: 52 16 16 16

   * - Path
     - Before both registers (ps)
     - Held winning cell (ps)
     - Present RTL (ps)
   * - ``reg_req`` port to ``research_ready`` (``drn_acq_regs``)
     - -46.8
     - -46.8
     - no path
   * - ``research`` port to ``research_ready``
     - +10.3
     - +10.3
     - no path
   * - Dwell index of ``drn_acq_ctrl`` to the cleared cells of
       ``drn_acq_refine``, later the held winning cell to the cleared cells
     - +79.2
     - +413.1
     - not read
   * - Worst endpoint of ``drn_acq_ctrl`` (from the ``cap_rsp`` port)
     - above +79.2
     - +171.5
     - +171.5
   * - Worst endpoint of ``drn_acq_regs``
     - +223.0
     - +223.0
     - +284.9
   * - Every endpoint of the lanes, the partial buffer, the FFTs, the
       noncoherent RAM, the code RAM and the pass test
     - above +440
     - above +440
     - above +440

In the first two runs the figures of the cleared cells and the
``research`` port are not in the report of the script and were read from
its netlist with an OpenSTA query under the same constraints.

Inside the whole large build of ``make synth`` (README), which ran before
the register was added, the unit met 613.8 MHz with +7.7 ps on the path from
the dwell index to the cleared cells. The whole build has not been
synthesized again.

Not built
---------

Every part of the search described above is built. The reset values of
``REQ_THRESH`` and ``VERIFY`` are the thresholds with which the detection
figure is measured on the model (``make measure``), so a search that leaves
them unchanged runs at that operating point. The reset values of
``RESEARCH_THRESH`` and ``SCALE`` have not been tuned.
