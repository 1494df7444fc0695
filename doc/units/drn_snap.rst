drn_snap
========

``drn_snap`` records a snapshot of 2-bit I/Q samples from one front end at
20.46 MS/s and replays it to drn_acq at one sample per cycle. The store
holds 229,376 samples (11.2 ms) in fourteen single-port RAMs of 256 words of
256 bits (``drn_ram_sp``), 64 samples to a word. Snapshot sample a is held
in word a / 64, which is row (a / 64) mod 256 of RAM a / 16,384, in bits
4(a mod 64) + 3 to 4(a mod 64) of the word, as a ``drn_snap_sample_t``
(I in bits 3:2, Q in bits 1:0). Capture and replay share the RAM ports and
never overlap.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Use
   * - ``tick``
     - in
     - Sample count from drn_time.
   * - ``snap_valid``, ``snap_sample``
     - in
     - Snapshot samples of every front end.
   * - ``if_write``
     - in
     - ``if_write`` of every front end (a write of its ``IF_WORD``). The
       port reads 0 where it is left unconnected.
   * - ``cap_ctl``
     - out
     - Capture start to the front ends. ``start`` pulses in the tick cycle
       of the first sample, with ``input_sel`` and ``nco_offset``.
   * - ``cap_req_valid``, ``cap_req_ready``, ``cap_req``
     - in, out, in
     - Capture request (``drn_cap_req_t``).
   * - ``cap_abort``
     - in
     - One-cycle abort.
   * - ``cap_done``, ``cap_rsp``
     - out
     - One-cycle completion of a capture request, with ``drn_cap_rsp_t``
       (held until the next completion).
   * - ``replay_req_valid``, ``replay_req_ready``, ``replay_req``
     - in, out, in
     - Replay request (``drn_replay_req_t``).
   * - ``replay_valid``, ``replay_sample``
     - out
     - Replayed samples, one per cycle.
   * - ``reg_req``, ``reg_rsp``
     - in, out
     - Register region 5.

Capture description
-------------------

The unit keeps one description of the stored capture: valid, input, N, length,
NCO offset and start count. It is cleared by reset, by ``cap_abort``, by
``CTRL.INVALIDATE``, by a write of its input's ``IF_WORD`` and at the start of
every capture, and becomes valid when a capture completes. Beside it the unit
keeps a 64-bit map of the PRNs served from the capture and the capture's age,
the number of ticks since its first sample (``tick.count`` - start, saturating
at 2^32 - 1).

Capture requests
----------------

A request is accepted while the unit is idle (no capture or replay in
progress) and ``cap_abort`` is low. N is ``cap_req.noncoh``, and a value
above 10 is taken as 10. An input number the build does not have is taken as
input 0. Two cycles after acceptance the request is served by reuse when all
of the following hold, and by a new capture otherwise:

* the description is valid,
* ``fresh`` is 0,
* the input and ``nco_offset`` equal the description's,
* N is at most the description's N,
* the age is at most ``MAX_AGE``,
* the PRN's bit in the map is 0.

A reuse sets the PRN's bit, and ``cap_done`` pulses three cycles after
acceptance with ``reused`` = 1 and the description's start count.

A new capture clears the description and the map. On the next tick it
asserts ``cap_ctl.start`` for the selected input, records the tick's count
as the start count S0, restarts the age and sets the PRN's bit. The front
end restarts its snapshot NCO on that sample (see drn_fe), so the next
``snap_valid`` of the selected input is snapshot sample 0, centred on input
sample S0 + ``SNAP_GROUP_DELAY``. The capture stores (N + 1) x 20,460 +
1,023 samples at addresses 0 upwards. Each word is written when its 64th
sample or the capture's last sample arrives, and lanes after the last sample
of the last word keep old contents. Three cycles after the last sample's
``snap_valid`` the description becomes valid and ``cap_done`` pulses with
``reused`` = 0 and S0. A capture of N = 10 takes 226,083 samples, 11.05 ms.

Two ``snap_valid`` pulses of the selected input must be at least three cycles
apart, because the capture's last word is read back and written in the two
cycles after a sample. The front end's spacing of 30 cycles meets this.
Closer samples are outside this specification. The assertion on the last
word's read-back then fires, and the stored capture is undefined.

IF changes
----------

The stored samples were mixed with the NCO word ``IF_WORD`` + offset of
their input, and only the offset is part of the description. A write of
``IF_WORD`` therefore ends reuse of that input's samples. In the cycle in
which ``if_write`` of input n is high:

* a valid description of input n is cleared together with the map, as by
  ``CTRL.INVALIDATE``,
* a request for input n accepted in that cycle or in one of the two
  cycles before it (its decision is not yet made) is served by a new
  capture,
* a capture of input n in progress (the cycles after the decision up to
  the one before ``cap_done``) still completes with ``cap_done`` and
  ``reused`` = 0, but its description stays invalid and the map is cleared
  at completion, so the next request captures again.

Writes of ``IF_WORD`` of other inputs have no effect on the unit.

Replay
------

A replay request names the first snapshot sample and a length (0 to
262,143). It is accepted while the unit is idle, ``cap_abort`` is low and no
capture request is valid. Words are read ahead into a two-word prefetch
FIFO, and the stream starts once two words (or every word of the replay)
are in it. From then on ``replay_valid`` is high for exactly ``length``
consecutive cycles, carrying samples start, start + 1, and so on. The first
sample appears five cycles after acceptance, or four when the replay spans
one word. Addresses wrap from 229,375 to 0. A replay reads whatever is
stored at its addresses, so the requester keeps it within the capture's
length. A replay of length 0 produces no samples.

Requests that meet
------------------

* A capture request that arrives during a replay, or a replay request that
  arrives during a capture or a reuse decision, waits (ready low) until the
  unit is idle.
* When both requests are valid in an idle cycle the capture request is
  accepted and the replay request waits.
* A request in the cycle of ``cap_abort`` is not accepted in that cycle.

Abort
-----

``cap_abort`` ends a capture in progress (including the reuse decision and
the wait for the first tick) without ``cap_done``, ends a replay in progress
(``replay_valid`` is low from the next cycle), clears the description and
the map, and counts in ``ABORTS``. The unit is idle in the next cycle.

Soft controls
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Control
     - Effect
   * - ``CTRL.INVALIDATE``
     - Clears the description and the map. Refused with an error unless
       the unit is idle or replaying.
   * - ``MAX_AGE``
     - Oldest capture, in samples, that may be reused (default 500 ms).
   * - write of a counter
     - Clears it (an event of the same cycle counts 1).

Reset
-----

Reset clears the description, the map, the age, the capture and replay
state, the prefetch FIFO and the counters. ``cap_req_ready`` and
``replay_req_ready`` are low during reset and in the first cycle after it.
RAM contents are kept and are never read as part of a valid capture before
they are written.

Errors and counters
-------------------

``CAPTURES`` counts completed captures, ``REUSES`` requests served by reuse
and ``ABORTS`` cycles with ``cap_abort`` high. They are 32-bit and wrap. A
read of an unmapped offset or of ``CTRL``, a write to a read-only register
and a refused write return an error and have no effect. Every access is
answered in the cycle after it is seen.
