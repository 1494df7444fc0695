drn_ldpc registers (region 10)
------------------------------

Base address 0xA000. Offsets not listed, and offsets that are not a multiple
of 4, answer with an error. A write to a read-only register answers with an
error and changes nothing. Reserved bits read 0 and are ignored on writes.
Counters are 32 bits and wrap. Every access is answered within 4 cycles.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 9 13 42

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description and side effects
   * - 0x000
     - ``ID``
     - 31:0
     - RO
     - 0xD7A0_000A
     - Region identification.
   * - 0x004
     - ``VERSION``
     - 31:0
     - RO
     - 0x0001_0000
     - Register map version.
   * - 0x008
     - ``CTRL``
     - 0
     - RW
     - 0
     - ``ENABLE``. A write of 1 while it reads 0 starts a table check once
       the decoder is idle and ``STATUS.CHECKING`` reads 0. A write of 0
       clears ``STATUS.TABLE_READY``.
   * - 0x00C
     - ``CONFIG``
     - 5:0
     - RW
     - 32
     - ``ITER_LIMIT``, 1 to 32. A write of 0 or of 33 or more is refused
       with an error and changes neither field.
   * -
     -
     - 11:8
     - RW
     - 3
     - ``OFFSET``, added to a list's largest metric for symbols missing from
       the list.
   * - 0x010
     - ``STATUS``
     - 0
     - RO
     - 0
     - ``BUSY``. A job is being fetched, read, decoded or output, or
       outstanding codeword responses are being absorbed after a flush.
   * -
     -
     - 1
     - RO
     - 0
     - ``TABLE_READY``. The last table check passed and ``ENABLE`` is 1.
   * -
     -
     - 2
     - RO
     - 0
     - ``TABLE_ERROR``. The last table check failed.
   * -
     -
     - 3
     - RO
     - 0
     - ``CHECKING``. A table check is running. It reads 1 for 327 cycles,
       and ``TABLE_READY`` and ``TABLE_ERROR`` are final when it falls.
   * -
     -
     - 4
     - RO
     - 0
     - ``FRAME_PENDING``. ``frame_valid`` is high.
   * -
     -
     - 23:16
     - RO
     - 0
     - ``QUEUE_COUNT``. Jobs in the queue.
   * - 0x014
     - ``COMMAND``
     - 0
     - WO
     - 0
     - ``FLUSH``. Writing 1 discards the queue and the job in progress.
       Reads 0.
   * -
     -
     - 1
     - WO
     - 0
     - ``CLEAR``. Writing 1 clears all counters, ``LAST_CYCLES`` and
       ``LAST_RESULT``. Reads 0.
   * - 0x020
     - ``JOBS``
     - 31:0
     - RO
     - 0
     - Jobs accepted on ``job_valid`` and ``job_ready``.
   * - 0x024
     - ``DECODED``
     - 31:0
     - RO
     - 0
     - Frames output.
   * - 0x028
     - ``CONVERGED``
     - 31:0
     - RO
     - 0
     - Frames output with ``converged`` set.
   * - 0x02C
     - ``DROP_FULL``
     - 31:0
     - RO
     - 0
     - Jobs dropped because the queue was full.
   * - 0x030
     - ``DROP_STALE``
     - 31:0
     - RO
     - 0
     - Jobs dropped for a stale generation, at start or at output.
   * - 0x034
     - ``DROP_INVALID``
     - 31:0
     - RO
     - 0
     - Jobs dropped because a codeword response had ``intact`` at 0.
   * - 0x038
     - ``DROP_FLUSH``
     - 31:0
     - RO
     - 0
     - Jobs discarded by ``COMMAND.FLUSH``.
   * - 0x03C
     - ``LAST_CYCLES``
     - 31:0
     - RO
     - 0
     - Cycles of the last decoded job, from its first codeword request to
       its first cycle of ``frame_valid``. Updated when a decoded job leaves
       the decoder, also when it is dropped as stale.
   * - 0x040
     - ``LAST_RESULT``
     - 5:0
     - RO
     - 0
     - Iterations of the last decoded job, updated with ``LAST_CYCLES``.
   * -
     -
     - 8
     - RO
     - 0
     - Converged flag of the last decoded job.
   * - 0x400 + 4e
     - ``TABLE[e]``
     - 7:0
     - RW
     - none
     - Column of table entry e (0 to 323, row e / 4, entry e mod 4).
       Accessible only while ``ENABLE`` is 0, ``BUSY`` is 0 and
       ``CHECKING`` is 0, otherwise the access is refused with an error.
       A write of a column of 162 or more is refused with an error.
   * -
     -
     - 13:8
     - RW
     - none
     - Coefficient of table entry e. A write of 0 is refused with an error.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Job arrives while the queue is full and the head leaves in the same
       cycle
     - The job is dropped and counted in ``DROP_FULL``.
   * - Job arrives in the cycle of ``COMMAND.FLUSH``
     - The job is discarded and counted in ``DROP_FLUSH``.
   * - ``COMMAND`` written with ``FLUSH`` and ``CLEAR`` both set
     - The jobs are discarded, and every counter reads 0 afterwards, so
       ``DROP_FLUSH`` does not count them.
   * - ``COMMAND.CLEAR`` and an increment of a counter, ``LAST_CYCLES`` or
       ``LAST_RESULT`` in one cycle
     - The clear wins and the update is lost.
   * - ``LAST_CYCLES`` and ``LAST_RESULT`` read in two transfers
     - A job that leaves the decoder between the reads makes them belong
       to different jobs.
   * - ``CTRL.ENABLE`` written 0 during a job
     - The job finishes and its frame is output.
   * - ``CTRL.ENABLE`` written 0 and then 1 while a job is still running
     - The table check waits until the decoder is idle.
   * - ``CTRL.ENABLE`` written 0 and then 1 while a table check runs
     - The check ends with ``TABLE_READY`` at 0, and a second check of the
       same table starts in the first cycle in which ``CHECKING`` reads 0.
       Its outcome is the one reported.
   * - ``CTRL.ENABLE`` written 1 while it reads 1
     - No new table check starts.
   * - ``CONFIG`` written during a job
     - The job keeps the values latched at its start.
   * - Generation change while a frame waits in the output register
     - The frame is still output, and ``drn_msg`` drops it.
   * - Access to ``TABLE[e]`` while a job or a table check runs, or while
       ``ENABLE`` is 1
     - Refused with an error.
