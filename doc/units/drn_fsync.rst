drn_fsync: frame sync
=====================

drn_fsync turns the scaled prompt values that drn_trk sends once per channel
per millisecond into 6-bit soft symbols, stores them in a 1,000-symbol ring per
channel, finds the 16-symbol sync pattern, resolves the polarity of the
Costas loop, and hands each complete frame to drn_ldpc as a job. The decoder
then reads the codeword out of the ring. Per-channel state (ring index, hard
decision history, sync state and candidates) is kept in a RAM indexed by
channel. The generation and a started bit of every channel are kept in reset
flops, so nothing is read from the state RAM for a channel that has not been
started since reset.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``sym_valid``, ``sym``
     - in
     - One ``drn_symbol_t`` per channel update. Accepted in every cycle.
   * - ``init_valid``, ``init``
     - in
     - Channel start from drn_trk with the new generation. Accepted in every
       cycle.
   * - ``result_valid``, ``result``
     - in
     - Frame result from drn_msg. Accepted in every cycle.
   * - ``job_valid``, ``job_ready``, ``job``
     - out, in
     - Decoder jobs (``drn_job_t``), valid-ready.
   * - ``cw_rd_valid``, ``cw_rd``
     - in
     - Codeword read request (``drn_cw_rd_req_t``). Accepted in every cycle.
   * - ``cw_rsp_valid``, ``cw_rsp``
     - out
     - One response per request, in request order, 4 cycles after it.
   * - ``slip_valid``, ``slip``
     - out
     - Half-cycle slip, one-cycle pulse with channel and generation.
   * - ``evt_sync``, ``evt_slip``
     - out
     - One-cycle interrupt events for a confirmed sync and a detected slip.
   * - ``reg_req``, ``reg_rsp``
     - in, out
     - Register region 9.

Symbol counting
---------------

A start (``init``) sets the channel's symbol count to zero. Every accepted
symbol of the current generation takes the next count n, and its soft value
is stored at ring index n mod 1,000. The lap of a symbol is floor(n / 1,000)
mod 2^16. A frame whose first sync symbol has count F has the position
F mod 1,000 and the sequence number (``seq``) floor(F / 1,000) mod 2^16, so
the number of frames between two frames of one channel is the difference of
their sequence numbers. Symbols of another generation, and symbols of a
channel that has not been started, are dropped and counted in
``STALE_COUNT``. They take no count.

Soft symbols
------------

The prompt p (24-bit two's complement) arrives already scaled by drn_trk from
its channel's averaged amplitude, so that a noise-free prompt has the
magnitude 10,240 on every channel (tracking chapter, Soft prompt). It is scaled by the
shift s in ``SOFT_SHIFT`` (0 to 23) with rounding half away from zero and
saturation to the symmetric range of -31 to +31:

* m = \|p\| (exact, so p = -2^23 gives m = 2^23),
* r = m for s = 0, otherwise r = floor((m + 2^(s-1)) / 2^s),
* q = min(r, 31),
* soft = -q when p < 0, otherwise q.

The code -32 is never produced. The hard decision is 1 when soft is negative
and 0 otherwise, so a prompt that rounds to zero gives 0. The shift in force
in the cycle the symbol arrives is used. The reset shift of 10 turns 10,240
into 10, the decoder's operating point. The shift is the same for every
channel and is only a common trim, because the per-channel scale is set by
drn_trk.

Sync search
-----------

Each symbol shifts its hard decision into a 16-bit history (most recent
symbol in bit 0). The history is zero after a start. The history matches
upright when it equals ``SYNC_PATTERN`` (1110 1011 1001 0000, first symbol in
bit 15) and inverted when it equals the bitwise complement. The symbol whose
history matches is the last sync symbol of a possible frame, at frame
position 15.

While the channel is searching, a match at count n opens a candidate with
its ring index n mod 1,000 and its polarity (0 upright, 1 inverted). No
candidate is opened when:

* n is less than 15 (fewer than 16 symbols since the start),
* a candidate is open, and is being checked, at this ring index and matches
  with its own polarity (the channel confirms instead, see below),
* the ring index equals the excluded index (see Results),
* four candidates are already open.

A candidate is checked at its own ring index exactly 1,000 symbols later. If
the history then matches with the candidate's polarity, frame sync is
confirmed. Otherwise the candidate is closed, and a match of the other
polarity at that symbol opens a new candidate in its place. While a
candidate is open, its 12 status symbols (frame positions 16 to 27) are hard
decided when the symbol at frame position 27 arrives and kept with it, with
the candidate's polarity applied.

On confirmation at count n the channel becomes synced with the candidate's
polarity and frame position P = (n - 15) mod 1,000. Every candidate is
closed, the missed and failed counts are cleared, ``SYNC_COUNT`` is
incremented, ``evt_sync`` pulses, and a job is queued at once for the frame
that has just completed (first sync symbol at count n - 1,015).

Synced operation
----------------

While synced, only the symbol at frame position 15 (ring index
(P + 15) mod 1,000) is checked:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - History at frame position 15
     - Action
   * - Matches with the channel's polarity
     - Missed count cleared.
   * - Matches with the other polarity
     - Half-cycle slip. The polarity is inverted, the missed count is
       cleared, ``slip`` and ``evt_slip`` pulse, ``SLIP_COUNT`` is
       incremented.
   * - No match
     - Missed count incremented. When it reaches ``MISS_LIMIT`` the channel
       returns to searching (``MISS_LOSS_COUNT`` incremented).

The status symbols of every frame are hard decided at frame position 27,
with the channel's polarity applied. A channel that returns to searching
clears its candidates and its missed and failed counts and keeps P, which is
still shown in the channel state register.

Jobs
----

The ring RAM is written in words of 8 symbols. Word w holds ring indices 8w
to 8w + 7 and is written when the symbol of ring index 8w + 7 is processed.
Until then the RAM keeps the word of the previous lap.

A synced frame at position P is complete in the RAM when the word holding
its last symbol, ring index e = (P + 999) mod 1,000, has been written. Its
job is queued when the symbol of ring index e OR 7 is processed while synced,
which is 0 to 7 symbols after the last symbol of the frame. A job is queued
for every synced frame, including one whose following sync is later missed
or inverted. The job fields are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``channel``, ``gen``
     - The channel and its current generation.
   * - ``seq``, ``position``
     - Sequence number and position P of the frame, as defined above.
   * - ``polarity``
     - The channel's polarity when the job is queued (the candidate's for
       the confirming job).
   * - ``status``
     - The 12 status symbols, hard decided and polarity corrected, frame
       position 16 in bit 11 and position 27 in bit 0.
   * - ``rx_count``
     - ``sym.epoch_count`` of the frame's first sync symbol.

``rx_count`` is rebuilt from its low 26 bits and the epoch count of the
symbol that queues the job as rx_count = E - ((E - L) mod 2^26), with E the
current epoch count and L the stored low 26 bits. This is exact as long as
no more than 2^26 samples (1.09 s) pass between the first sync symbol and the
job, which holds for symbols 1 ms apart.

The job first passes a four-entry queue and a two-entry output register shared
with the ring writes, so it leaves after every ring word written before it,
including the last word of its own codeword. The output register drives the
ring RAM address from flops. It then enters a four-entry job FIFO towards
drn_ldpc. A job that finds the job FIFO full is dropped and counted in
``JOB_DROP_COUNT``. drn_ldpc keeps ``job_ready`` high in normal operation.

Codeword reads
--------------

Codeword bit k (0 to 971) of a frame at position P is the soft symbol at
ring index (P + 28 + k) mod 1,000. A request for GF symbol m (0 to 161)
returns bits 6m to 6m + 5, bit 6m + b in ``llr[5 - b]``, as stored (before
the polarity is applied). A request in cycle t is answered with
``cw_rsp_valid`` in cycle t + 4. Requests can be issued in every cycle.

The codeword of the channel's most recent job stays intact until the word
that holds its first symbol, ring index (P + 28) mod 1,000, is written again
in the next lap. The job is then invalidated. ``intact`` is 1 when the
request's channel has a job that is not invalidated and the request's
``seq`` equals that job's sequence number. It is 0 for any other request,
after a start of the channel, and for a request whose channel, symbol index
or position is out of range. The generation is not checked here, because
drn_ldpc compares the job's generation itself. The codeword is overwritten
at the earliest 24 symbols (24 ms) after a steady job is queued and 13
symbols after a confirming job is queued. A decoder that has read a codeword
with ``intact`` at 1 for every symbol has read exactly what was stored.
drn_ldpc drops a job when any response has ``intact`` at 0. Every response
with ``last`` set and ``intact`` at 0 is counted in ``INVALID_COUNT``.

A request whose channel is ``Cfg.num_channels`` or above, whose symbol index
is 162 or above, or whose position is 1,000 or above is a defined read. It is
answered 4 cycles later like any other request, with ``intact`` at 0 and
``llr`` unspecified, and it is counted in ``INVALID_COUNT`` when ``last`` is
set. Neither the ring nor the channel state is addressed for it, and it holds
back ring writes for one cycle like any other read. drn_ldpc never issues such
a request, because it drops jobs of an out-of-range channel before reading.

The ring is two single-port RAM banks, one for even and one for odd words.
Word 124 is kept in both banks, so the two words of any request are always in
different banks and a request reads both in the same cycle. A read has
priority, so a ring write waits until a cycle in which no read uses the RAM.
When a write and a read of the same word meet in one cycle, the read returns
the word before the write. The invalidation of a codeword takes effect before
the overwriting word reaches the RAM, so a response with ``intact`` at 1
never carries a symbol of the next lap.

Ring writes are held in the queue described under Jobs. A symbol is taken
from the input FIFO only when the queue has room for it, so reads in
consecutive cycles also delay symbol processing. A burst of 162 reads in
consecutive cycles holds writes back for 165 cycles, and every cycle without
a read lets one queued write through. While writes are held back, at least
eight further symbols are absorbed by the symbol FIFO. More symbols than
that within one read burst overflow the FIFO, and an assertion fires.

Results
-------

drn_msg returns a result for every decoded frame. A result whose generation
is current, for a synced channel, clears the failed count when ``pass`` is 1
and increments it otherwise. When the failed count reaches ``FAIL_LIMIT``,
the channel returns to searching, its frame position becomes the excluded
index (ring index (P + 15) mod 1,000 is never used to open a candidate), and
``FAIL_LOSS_COUNT`` is incremented. The exclusion lasts until the next
start. Results for a channel that is searching, not started or of another
generation are ignored, and so is a result whose channel is
``Cfg.num_channels`` or above. Such a result is discarded before the result
FIFO and takes no place in it.

Event order and timing
----------------------

Symbols, starts, results and channel-state register reads enter small FIFOs
(8, 4 and 4 entries, and one register request). One event per cycle is taken
into a three-stage read-modify-write pipeline on the state RAM, with a
register read first, then a start, then a result, then a symbol. Results and
symbols wait while a start is queued. An event waits while an event of the
same channel is in the pipeline. A start takes effect for every symbol and
result that arrives after it, and events of the old generation that are
already in the pipeline are discarded.

When nothing waits, the pulses on ``slip``, ``evt_slip`` and ``evt_sync``
come 5 cycles after the ``sym_valid`` cycle of the symbol that causes them,
and a job appears on ``job_valid`` 7 cycles after the symbol that queues it.
Both are later when events wait in the FIFOs, the pipeline or the ring
queue.

Soft controls and reset
-----------------------

A start clears the channel's state: count, history, candidates, sync state,
missed and failed counts, the excluded index and the channel's job, so reads
of an older codeword return ``intact`` at 0. There is no other soft control.
``rst_n`` clears every channel's started bit, the FIFOs, the pipeline, the
queued jobs, the counters and the registers. RAM contents are not cleared and
are never read before they are written. Symbols, starts, results and reads
that arrive during reset are ignored, and ``job_valid``, ``cw_rsp_valid``,
``slip_valid`` and the events are low. After reset every channel must be
started again, and its symbols are dropped as stale until then.

Storage layout
--------------

The layout below is needed only to preload a channel through the RAM
wrappers' backdoor. A preloaded channel must first be started with ``init``,
so that its started bit and generation are set.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - RAM
     - Content
   * - ``u_ring.u_even``, ``u_ring.u_odd``
     - Ring words of 48 bits. The symbol of ring index 8w + k is in bits
       6k + 5 to 6k of word w. Even words below 124 are in the even bank,
       odd words in the odd bank, and word 124 in both. Word w of channel c
       is at address 64c + floor(w / 2) of its bank.
   * - ``u_chan.u_state``
     - One ``chan_state_t`` (``drn_fsync_pkg``) per channel at address c.
       ``index`` and ``lap`` are those of the next symbol. ``staging`` holds
       the symbols of the current word that are not yet written, ring index
       8 floor(index / 8) + k in entry k. ``sync_index`` and the
       ``index`` of each candidate are the ring index of the last sync
       symbol, (P + 15) mod 1,000, and ``excluded_index`` is such a value.
       ``epoch_start`` and ``epoch_prev`` are the low 26 bits of the epoch
       counts of the first sync symbols of the frame in progress and of the
       frame before it, and a candidate's ``epoch`` is that of its own frame.
   * - ``u_chan.u_delay``
     - Low 26 bits of the epoch count of the channel's symbol with count n,
       at address 16c + (n mod 16).

Not built
---------

Nothing of the above is left out.

Known limits
------------

The channel-state register shows the state as stored, so a read may not yet
include a symbol that is still in the input FIFO. Its position field reads
985 after a start until the channel first syncs, because the stored last-sync
index starts at 0.

A decoder that issues reads in consecutive cycles holds back ring writes, as
described under Codeword reads. Symbols are lost only if more than eight of
them arrive while writes are held back and the ring queue is full.

The ring address of a bank fans out to every macro of that bank. A
synthesis of the unit without the output register failed timing at the slow
corner on paths from the write queue's read pointer to these addresses. The
unit has not been synthesized alone with the output register.
