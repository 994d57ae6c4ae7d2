Design review record
====================

The architecture was reviewed before design work by reviewers who had no part in it and read only
the requirements and the plan. Each finding below was shown with a concrete failing case, and the
plan was fixed before the RTL was written. A second reading of the plan added the cases R2-1 to
R2-6. The last column names the test or run that covers each case (see ``verification.rst`` for
the test plan, and ``known_issues.rst`` for tests not yet written or passing).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DR-01
     - A core reset pulses while a collar queue is full. The engine still counts credits out, the
       comparator still holds expectations and the FIFO reservation still counts reads, so the
       abort hangs or the next run pops stale data.
     - high
     - After either core reset the collars empty their test queues, and the controller waits for
       both resets to end and every collar to be idle, then resets credits, expectations and
       reservations.
     - ``rst_mid_batch``, ``memrst_alone_traffic``, ``infield_rst_ctrl``, ``infield_memrst``,
       ``infield_rst_during_save``, ``infield_mem_rst_mid_window``
   * - DR-02
     - After ``rst_ni`` alone, soft allocation forgets a fuse repair held in a collar and hands
       the same spare row to a new fail.
     - high
     - The collar's repair register is the only record. Soft allocation captures the chain and
       takes a free entry from the target's own segment, or reports repair exhausted.
     - ``infield_soft_repair_after_rst``
   * - DR-03
     - ``rst_ni`` pulses during the boot load, or the two resets are released in the other order,
       and no boot follows, so ready stays low for ever.
     - high
     - Boot is a level: whenever the controller is out of reset and a collar has no repair
       loaded, a boot run loads exactly those collars.
     - ``boot_rst_during_load``
   * - DR-04
     - Software enables a spare for a row of a memory in service, and the next read of that row
       returns the empty spare.
     - high
     - In service only a new row repair in a free entry is accepted, through a repair window.
       Rewrites, clears and spare I/O changes need a claimed or dirty memory.
     - ``sw_repair_in_service_refused``, ``sw_repair_in_service``, ``sw_repair_live_window``
   * - DR-05
     - An address-mode commit takes effect at a slide, so the slide restores and saves the wrong
       words and the test writes words that were never saved.
     - high
     - In-field runs always use column-fast addressing, the address mode commits only at a run
       start, and the collar keeps the physical address of each saved word.
     - ``infield_rowfast_commit``
   * - DR-06
     - A coupling fault seen only by a window's last read reaches the controller after the slide
       has already returned the row to service.
     - high
     - Every window ends with a fence, and the slide or close waits for the fence beat and every
       compare of the window.
     - ``infield_window_edge_soft_repair``
   * - DR-07
     - A functional write meets the restore write of the same word and the port choice forms a
       combinational loop.
     - medium
     - Test-side operations use the macro only in a cycle with no functional request, and a word
       stays redirected through the cycle of its restore write.
     - window model check (``make model``), ``make elab``, ``infield_restore_collision``
   * - DR-08
     - At 16 MHz TCK the result of a JTAG access cannot be ready at the next Capture-DR, and the
       polling scan repeats the access and its side effects.
     - high
     - The access word has a valid flag, and the specification gives the Run-Test/Idle cycles
       needed.
     - ``jtag_access_16mhz``, ``jtag_fifo_poll_once``
   * - DR-09
     - A new budget applies while operations of a dropped memory are still in its stages, and no
       boundary ever comes during an in-field run.
     - medium
     - At the boundary the engine stops and waits for every credit before the new values apply.
       In-field the boundary is the next window.
     - weight-sum assertion in ``ol_sched``, ``commit_random``
   * - DR-10
     - A mixed batch of 8,192 and 4,096 words takes twice 10n + 64 for the smaller memory.
     - medium
     - No fix, because lockstep batches shorten the total time. The target takes n as the largest
       word count in the batch.
     - ``mixed_batch_time``, ``offline_cm_time``
   * - DR-11
     - After ``mem_rst_ni`` alone a request waits for the repair reload.
     - medium
     - No fix, because the key-on reset clears repair by design. The specification bounds the
       reload time.
     - ``memrst_alone_traffic``
   * - DR-12
     - An in-field abort waits for a window whose reads wait for a full fail FIFO that nobody pops.
     - medium
     - An in-field abort skips the window's remaining test operations and closes the window.
     - ``infield_abort``, ``infield_abort_fifo_full``
   * - DR-13
     - An offline claim waits for a cycle without a functional request and never gets one.
     - medium
     - Refused responses start at once, and the collar owns the macro once the last accepted
       read has returned.
     - ``claim_under_traffic``
   * - DR-14
     - ``trst_ni`` shortly after an Update-DR resets the crossing, so a completed access is lost
       or runs with reset data.
     - medium
     - The crossing's request and data registers are reset by the core reset synchronized into
       TCK, not by ``trst_ni``.
     - ``jtag_trst_offsets``
   * - R2-1
     - A BIRA run sees only the fails not already repaired, reports a memory with three bad rows
       as repairable, and loading its assignment drops an old repair.
     - high
     - The repair outputs of a BIRA run's memories are disabled from the claim to the end of the
       run, and the new assignment replaces the whole repair register.
     - ``bira_existing_repair``
   * - R2-2
     - After a production run, or ``rst_ni`` in the middle of one, a functional read returns March
       data that functional logic never wrote.
     - high
     - The claim lives in the collar and survives ``rst_ni``. A tested memory becomes dirty:
       writes are accepted and reads refused until software releases it.
     - ``dirty_after_run``, ``rst_mid_batch``
   * - R2-3
     - ``rst_ni`` asserts just before a clock edge while a repair update strobe is high, and the
       collar, still clocked, loads part of its repair register.
     - high
     - Controller-to-collar and collar-to-controller signals are isolated by a clocked enable
       before the other side's reset asserts. Both resets assert at once only at power-up.
     - isolation-order assertions in ``ol_rst_ctrl``, ``rst_mid_batch``
   * - R2-4
     - A functional request every cycle to a memory with a live window blocks its restore, so an
       abort, a controller reset or the next run never completes.
     - high
     - After two cycles of blocking, the collar holds ready low for one cycle and issues the
       pending test-side operation. The stolen cycle counts in the four-cycle wait bound.
     - window model check (``make model``), ``infield_busy_abort``
   * - R2-5
     - Software edits a shadow field or the microcode after a commit but before its boundary, and
       the engine runs half of each.
     - high
     - Writes to a pending group's shadow registers, and microcode writes while the algorithm
       group is pending, are refused with PSLVERR.
     - ``commit_pending_refusal``
   * - R2-6
     - A software repair of an offline memory applies in the middle of a March element, and the
       spare row, never written, reads as a fail.
     - medium
     - A software repair of a memory that a run is testing waits until its batch has ended.
     - ``sw_repair_mid_run``
