Design review record
====================

The architecture was reviewed before design work by reviewers who had no part in it and read only
the requirements and the plan. Each finding below was shown with a concrete failing case, and the
plan was fixed before the RTL was written. A second reading of the plan added the cases R2-1 to
R2-6. The last column names the test or run that covers each case (see the test plan in
the verification document, and the known-issues list for tests not yet written or passing).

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
     - ``boot_rst_during_load``, ``fuse_slow_rst``
   * - DR-04
     - Software enables a spare for a row of a memory in service, and the next read of that row
       returns the empty spare.
     - high
     - In service only a new row repair in a free entry is accepted, through a repair window.
       Rewrites, clears and spare I/O changes need a claimed or dirty memory.
     - ``sw_repair_in_service_refused``, ``sw_repair_in_service``, ``sw_repair_live_window``,
       ``sw_repair_free_row_named``, ``sw_repair_no_free_irq``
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
     - The crossing's request is reset by the core reset synchronized into TCK, not by
       ``trst_ni``. Its address and data copy shift stages that ``trst_ni`` does not clear, so a
       TAP reset at the update edge can catch only the request bit, and the access runs whole or
       not at all.
     - ``jtag_trst_offsets`` (the ordered cases only, since zero-delay simulation cannot place
       ``trst_ni`` inside the edge's setup and hold window)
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
     - ``dirty_after_run``, ``rst_mid_batch``, ``release_after_rst``,
       ``release_claimed_after_rst``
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

Soft repair and software repair
-------------------------------

A third reading covered the change that added soft repair in operation and software repair of
memories in service. It worked cases through the specification and the unit contracts of the
repair chain, ``ol_repair``, ``ol_online`` and the collar's window and repair windows, and added
the cases R3-1 to R3-12. The fix column gives the fix as it was built, except for R3-12, whose
fix is still the proposal.

We also recomputed the in-field budget. With the steal rule and a refused request held into the
next cycle, a window access takes 1.86 cycles on average at 50 % load, so a fault-free walk over
memory 0 takes about 1,023 windows of 88 accesses and some 17 idle cycles each, or 184,000
cycles. That leaves about 36,000 cycles of the 220,000-cycle target. Each spare taken adds one
chain rotation (528 shifts in the sixteen-memory build) and one rerun of about 180 cycles.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R3-1
     - Memory 2 is dirty with entry 0 on row 0x10. Software clears entry 0 through ``SW_REPAIR``,
       writes word 0x40 and writes ``RELEASE`` while the chain operation is still busy. The
       update then remaps a row of a memory in service with no window, and the next read of
       0x40 returns the array row instead of the write.
     - high
     - ``RELEASE`` naming the memory of a busy software repair is refused with ``pslverr_o``
       (``ol_apb``). The specification says that a change to a dirty memory moves no data, so
       software rewrites the remapped rows once ``STATUS`` shows done.
     - ``sw_repair_release_busy``
   * - R3-2
     - The specification picks the software repair case by the activity when the request
       arrives. A request for row 0x10 (two column bits) arrives just after the boundary of the
       window at 0x40. It counts as inside the live window, so the register changes at the next
       boundary, after the slide to 0x44 has put the row back in service, and a read of 0x40
       returns the spare row.
     - medium
     - The specification now picks the case at the window boundary that serves the request, as
       ``ol_online`` already did. A request that arrives after the walk's last boundary runs
       once the walk has ended.
     - ``infield_sw_repair_after_boundary``, without the request after the walk's last
       boundary
   * - R3-3
     - ``SW_REPAIR`` asks for row 0x100 of a memory with 64 rows. The row open's index lies
       above the word count, so the collar may drop it, while the macro compares only its own
       row bits and remaps row 0 without redirecting it. ``REPAIR_W0`` shows a row the memory
       does not have.
     - medium
     - ``ol_repair`` refuses a request that enables a row entry with a row at or above the
       memory's row count, without the repair interrupt, in and out of service.
     - ``sw_repair_row_range``
   * - R3-4
     - A request for row 0x11 is served at the boundary of the window at 0x40 and takes entry 0,
       but the row stays redirected until the slide to 0x48. At the boundary of 0x44 the request
       is still valid, is served again, gets ``ROW_IN_SPARE`` and ends as refused. An abort in
       the window at 0x44 does the same, because an aborted walk runs the request again after
       the walk.
     - medium
     - No change to the RTL: ``ol_online`` keeps ``svc_inside`` from the update until the
       restoring slide or close, serves no request while it is set, and ``ol_repair`` ends the
       request with the update's result. The specification now says that such a request is
       served once and is done by that slide or close, also under an abort.
     - ``sw_repair_live_window``, and ``infield_sw_repair_staying_row`` with the abort
   * - R3-5
     - A window runs from microcode bank 0 while an ``ALG`` commit to bank 1 is pending. The
       window fails and the commit applies at its fence wait, so bank 0 is writable again during
       the spare-row update. A write to ``UCODE0[0]`` then changes the rerun, which runs the
       window's algorithm from bank 0 and fails on a good repair.
     - medium
     - The walk moves the algorithm and window groups at the boundary only once the window's
       repair and rerun are done, so the rerun's bank is still the active one and writes to it
       are refused.
     - ``infield_rerun_ucode_write``
   * - R3-6
     - Memory 3 has weight 8 and the budget is 4. A software repair of memory 3 in service runs a
       repair window at once, so a memory whose weight alone exceeds the budget has save and
       restore operations in flight, and the weight-sum assertion fires.
     - medium
     - A repair window counts the memory's weight. A request for a memory whose weight alone
       exceeds the active budget is refused when written, or while it waits for its window, and
       with no run active a power commit waits for the end of a repair window.
     - ``sw_repair_over_budget``
   * - R3-7
     - An in-field run reaches memory 5, left dirty by a production run, since nothing says the
       walk skips it. A software repair of the dirty memory has no batch to wait for and remaps
       row 0x10 in the middle of an element of the window at 0x40. A functional write to a
       redirected word of a dirty memory may also go to the macro and be overwritten by the
       close.
     - medium
     - The walk passes over a member that is not in service and leaves its verdict at none
       (``ol_online`` ``in_service_i``), so no window is ever open on a claimed or dirty
       collar.
     - ``infield_dirty_member``
   * - R3-8
     - Memory 0 has a bit stuck in every word and soft repair is on. The first window takes both
       spares, and every later window has two failing rows with no free entry. ``ol_repair``
       still runs a capture and a rotation for each, about 1.09 million cycles in all, and even
       the one-memory build needs about 257,000 cycles for the walk.
     - medium
     - ``ROW_NO_FREE`` and ``ROW_IN_SPARE`` are answered from the image within two cycles and
       without a chain operation. The target stays unconditional, since a memory takes at most
       two spares and so at most two rotations and reruns.
     - ``infield_soft_repair_column_time``, with a stuck cell in every fourth row because a
       fault list holds at most 256 faults a memory
   * - R3-9
     - ``SOFT_REPAIR`` is set, and a commit that clears it arrives during a window that then
       fails. The walk applies the commit at the fence wait and repairs nothing, but the
       specification's "enabled for the window" repairs the window.
     - low
     - The window keeps the ``SOFT_REPAIR`` value that was active at its open or slide, as its
       rerun keeps the window's algorithm, and the specification says so.
     - ``infield_soft_repair_commit``
   * - R3-10
     - ``rst_ni`` pulses while a software repair is busy. The specification gives neither the
       request's outcome in ``STATUS`` nor whether the entry was written, which depends on the
       step the reset met.
     - low
     - The specification states that ``rst_ni`` drops a busy request without an outcome, that
       the update is applied whole or not at all, and that ``REPAIR_W0`` and ``REPAIR_W1`` show
       after the image refresh whether the entry was written.
     - ``sw_repair_rst_ctrl``
   * - R3-11
     - ``mem_rst_ni`` arrives after ``ol_repair`` has decided a row repair from an image with
       entry 0 enabled. The reset segments return zero bits, so ``a_image_tracks_chain`` fires
       in a legal reset test even though the update is cancelled.
     - low
     - No change was needed: the assertion already compares only while the target's
       repair-loaded flag is set and no cancel has been latched, and the flag falls with the
       isolation, before the collars' segments are reset.
     - ``infield_memrst_row_repair``
   * - R3-12
     - A test cannot check the codes of ``STATUS[13:12]``, the states offline and repairing in
       ``MEM_STATUS``, or ``SW_REPAIR`` target 3 with enable clear. A failing fuse-repaired row
       raises the repair interrupt under Soft repair but is missing from the interrupt table.
     - low
     - The specification gives every code and state with the event that sets it, and the
       interrupt table lists a fail in a row that an enabled entry already names.
     - ``infield_soft_repair_in_spare`` (repair interrupt of a fail in a spare row), and the
       done and refused codes in the software repair tests. The offline and repairing states and
       target 3 with enable clear are not checked.

Registered collar interface
---------------------------

A fourth reading covered the plan for the registered controller-to-collar interface, in which
every control, status bit and chain strobe between the controller and a collar passes through
flops. It worked concrete cases cycle by cycle through the plan and the latencies of the RTL as it
was before the change, and added the cases CI-1 to CI-6. CI-7 comes from a failing run of the
test list on the changed RTL. The collar interface tests then found CI-8 and CI-9, two faults that
were already in the RTL before the change. The soak found CI-10. ``R`` and ``S`` are the request
and return stages of the memory, and memory 0 of the default build has two of each.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - CI-1
     - Memory 0 is dirty with its repair loaded. ``SW_REPAIR`` (target 0, enable, row 0x10) is
       the first access after a short ``rst_ni`` pulse. It reaches ``ol_repair`` two cycles after
       the controller's release, while the status view still holds its reset value (service,
       repair not loaded), so the request is refused. In the same cycles ``MEM_STATUS`` shows
       repairing and the boot-pending bit of ``STATUS`` is set for every memory.
     - medium
     - A view-valid flag rises four cycles after the controller's release. Until then
       ``ol_repair`` holds a software request as busy and decides it once the view is valid,
       ``MEM_STATUS`` holds its reset value and the boot-pending bit is masked. The interface
       specification gives the four cycles.
     - ``collar_if_sw_repair_after_rst``
   * - CI-2
     - A second production ``CMD`` for memory 0's group waits while a batch runs. The next batch
       claims memory 0 four cycles after the finish, while the view still shows the old claim as
       owned, so ``MEM_STATUS`` shows offline while the collar is dirty and executes functional
       writes, and claimed is never shown.
     - medium
     - The view's ``owned`` reads as 0 while a settle count runs, so offline is shown only once
       the view shows the new claim's ownership, ``R + S + 4`` cycles after claimed.
     - ``collar_if_status_two_batches``
   * - CI-3
     - The plan cleared the status stages on ``mem_iso`` but left the view register loading
       through it. Either the view's repair-loaded flag fell two cycles late, after the collars'
       segments were reset, so ``a_image_tracks_chain`` fired during a row repair cut by
       ``mem_rst_ni``, or a refused pulse already in the stages was lost and ``REFUSED`` missed a
       refused read.
     - medium
     - The view clears its mode, owned, idle, window and repair-loaded flags on ``mem_iso``, so
       they read zero from the cycle after it rises for every ``S``. ``refused`` is never cleared
       on ``mem_iso``.
     - ``infield_memrst_row_repair`` for the flag, ``collar_if_refused_before_memrst`` for
       ``REFUSED``
   * - CI-4
     - A ``RELEASE`` of dirty memory 0 executes in the last access before ``rst_ni`` falls. It
       reaches the collar input in the cycle the controller's isolation rises and is dropped, so
       the memory stays dirty although the write completed without an error.
     - medium
     - ``RELEASE`` is decided in the access cycle, so its sending flop is one cycle earlier and
       it reaches ``ctrl_q`` of a two-stage collar in the cycle the isolation rises, the last
       cycle a control is still taken. The specification says that a completed ``RELEASE``
       always takes effect.
     - ``collar_if_release_before_rst``
   * - CI-5
     - A finish leaves for memory 0 and ``mem_rst_ni`` resets the collar to service before the
       settle count ends. ``MEM_STATUS`` shows dirty for seven cycles, and a ``RELEASE`` sends a
       release to a collar in service. The plan also did not say in which cycle the sent mode
       changes, and taking it from the ``_d`` side would enqueue a window command ahead of the
       release or send a release together with a finish.
     - low
     - Every settle count ends on ``mem_iso``. The sent mode and the count change in the cycle
       the control is on its sending flop, and ``release_d`` uses the mode of the cycle before the
       release leaves.
     - the collar's ``a_window_in_service`` in every walk test, and
       ``collar_if_release_in_memrst``
   * - CI-6
     - The plan gave about 1,100 cycles for the worst case of the 2,048-cycle reload bound. A
       rotation in progress when ``mem_rst_ni`` arrives is cancelled but runs to its end before
       the boot load, which makes about 1,646 cycles.
     - low
     - The design notes give the corrected count. The bound still holds with about 400 cycles
       to spare.
     - the reload bound test, and ``collar_if_row_repair_memrst``
   * - CI-7
     - An offline run of a batch with memories 7 (``R + S = 3``) and 11 (``R + S = 2``) fails on
       both at element 2, index 0xFF, step 0. The compare of memory 11 comes one cycle earlier,
       so ``STATUS`` gives memory 11 as the first failing memory where the specification asks for
       the lower index on a tie. Any two memories whose stage paths differ by more than the
       distance between their failing ops are put in the wrong order in the same way. The stages
       are not new, but the soak test found the case only on this branch (``soak``, sixteen
       memories, seed 8).
     - medium
     - ``ol_diag`` delays each memory's fail flag by ``4 - R - S`` cycles before it picks the
       first failing memory, so the fails of one op arrive together. The records and the fail
       FIFO keep the undelayed compares.
     - ``first_fail_tie``
   * - CI-8
     - ``mem_rst_ni`` pulses for two cycles with every collar loaded and the scheduler idle. The
       view's repair-loaded flags clear in the cycle after ``mem_iso`` rises, but readiness falls
       only a cycle later, so the scheduler sees a due boot and enters ``ST_BOOT``. The collar
       reset cancels that load at once, yet it still reads every fuse word and rotates the chain
       before the real load, so every word is requested twice. By reasoning, two loads of
       sixteen memories with a fuse box that answers after 16 cycles exceed the 2,048-cycle
       reload bound.
     - medium
     - ``ready_q`` also clears on ``mem_iso``, so it falls together with the view's flags and no
       boot, run or repair window starts from the cleared flags. ``a_ready_not_isolated`` checks
       it.
     - ``collar_if_single_boot``
   * - CI-9
     - ``SW_REPAIR`` target 3 on memory 0 in service with no run since power-up, cut by
       ``mem_rst_ni`` one cycle after the write. The walk runs the repair window from
       ``OL_IDLE``, and its collar-reset branch writes the aborted verdict to ``walk_q.mem``, which
       still names the memory of the last walk (0 after a controller reset). ``MEM_STATUS`` of
       memory 0 then reads aborted although none of its batches ran. In the sixteen-memory build
       the repaired memory keeps none and memory 0 gets aborted instead.
     - low
     - A repair window started from ``OL_IDLE`` belongs to no run, so a collar reset there writes
       no verdict. The request itself ends refused, as the specification gives for a collar reset.
       ``a_svc_alone_verdict`` checks it.
     - ``collar_if_row_repair_memrst``, which now reads the verdicts of every memory
   * - CI-10
     - A logging run of memory 0 leaves entries in the fail FIFO, because it ends without a final
       drain, is aborted or is cut by ``mem_rst_ni``. The next logging start on the memory comes
       with the block idle (cycle 284950 of ``log_start_clears_fifo``, one memory, seed 1), and a
       ``FIFO_POP`` read right after it returns address 0xDB, element 5, step 0, mask 0x20000
       from the run before. The scheduler cleared the FIFO only in ``ST_START``, three cycles
       after the ``CMD`` access, and a pop in the same cycle as that clear still read the head.
     - medium
     - ``ol_apb`` empties the FIFO in the ``CMD`` access of a logging start when no production or
       in-field run is active, and holds it empty until a run starts. A start queued behind a
       run is still cleared in ``ST_START``, and ``ol_diag`` shows the FIFO empty in any clear
       cycle, so a pop there reads zero. The interface specification (Response analysis and
       diagnosis) now gives both cases.
     - ``log_start_clears_fifo``, and the ``ol_diag`` proof

Logic BIST plan
---------------

The plan of ``ol_lbist`` was reviewed once before its RTL was written, by a reviewer who had no
part in it and read only the requirements and the plan. Each case below was shown with a
concrete failing case and fixed in the plan, and the logic BIST interface specification carries
each fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - LR-01
     - 64 chains, 4 channels, 128 cells. A response passes the chain-output, lane and channel
       registers, which also step in header and initialization cycles, so bits 126 and 127 of
       every unload reach ``channel_out_o`` during the next load's header. A tester that masks
       the header never observes the two cells next to scan-in, and at a chain length of 2 it
       observes nothing.
     - high
     - The channel output stream is defined by the count of datapath edges across all phases,
       the reference model predicts every edge, the last pattern is followed by a flush of two
       edges, and in self-test the interval boundary follows the last response bit into the
       MISR.
     - ``ext_lengths`` (chain lengths 1, 2, 3 and 128, a fault next to scan-in, the flush), ``ct_ext_pattern``, ``st_len1``
   * - LR-02
     - With S = 3, scan enable rose in the last non-shift cycle and the first shift pulse came
       one cycle later, so flops behind a slow scan-enable tree captured instead of shifting.
     - medium
     - Scan enable never changes at an edge with a pulse, and at least S periods separate every
       change from the next pulse of any kind, at the start and end of a run too. The cycle
       count is unchanged.
     - the CUT model's settle check in every run, ``st_sweep_len1`` to ``st_sweep_len128`` (S of 1 and 7 at P of 1 to 4), ``ext_capture``
   * - LR-03
     - Intervals 0 and 1 run, then interval 1 alone. The first bit of every chain came from the
       chain-input register, which still held the last ring state of the previous interval, so
       the rerun's signature differed and a good part read as failing. Two key-on runs without
       a reset between them disagreed the same way.
     - medium
     - At a seed edge the chain-input register takes the phase-shifter output of the seed and
       the ring its next state, at one edge with no CUT pulse, so the first bit of every
       interval comes from its own seed.
     - ``st_intervals``
   * - LR-04
     - START at key-on with ``iso_ack_i`` stuck low. The run waited for ever, ABORT could not
       withdraw the request, START was refused while busy, and done never rose. The same held
       for ``cut_rst_ack_i``, also after ``rst_ni``.
     - medium
     - Every wait for an acknowledge has a programmable time-out that ends the run with the
       time-out verdict, done and fail. The request stays up until the handshake completes in
       the background, and START is refused with its own code meanwhile.
     - ``ct_timeout_iso_run``, ``ct_timeout_rst_run``, ``ct_timeout_iso_reset``, ``ct_timeout_rst_reset``, ``ct_timeout_edge``
   * - LR-05
     - ``rst_ni`` asserted 3 ns after a rising edge of a 32 MHz ``scan_clk_i`` switched the
       clock multiplexer to the closed ``clk_i`` branch and cut the pulse. Clearing external
       mode over the TAP while the tester shifted did the same.
     - medium
     - Every change of the multiplexer's select, mode entry and exit included, waits until
       ``scan_en_i`` is low and no burst runs, when the tester holds ``scan_clk_i`` low.
       ``rst_ni`` alone acts at once, the specification says that a reset while
       ``scan_clk_i`` is high may shorten that pulse and asks the tester to hold it low, and
       the datapath and the CUT are reset before use.
     - ``ext_exit``, ``ext_rst``, ``ct_rst_ext_shift``

Smaller corrections from the same pass: the interval table holds the actual signature too, the
external capture window is sized at the fastest ``scan_clk_i`` with up to three cycles for the
synchronizer, the encoding has 536 usable channel bits, and the channel XOR depth is
``log2(32/K)`` levels.

Lockstep block
--------------

The plan of ``ol_lockstep`` was reviewed once before its RTL was written, by a reviewer who had
no part in it and read only the requirements and the plan, and found LS-01 to LS-04. The
interface specification then added decisions of its own (the load slot, the data ready, the
replay check, the rollback cycles, the refusals), and a second reviewer who had no part in it
read the requirements, the plan and that specification and found LS-05 to LS-21. Each case was
fixed in the specification before the RTL of the data port was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - LS-01
     - A device load to a popping FIFO is sent, an interrupt is then taken at that load and
       flushes it, and the trap entry's verified record moves the checkpoint past it, so the
       re-issued load pops the FIFO twice with no fault at all. A store accepted behind a load
       that returns a bus error is flushed, and the handler's first store record releases it.
     - high
     - The contract says when a core may issue stores, device accesses and fences, that an
       accepted one always retires, and that interrupts are taken only at an instruction that
       has issued none. The block makes a store record with no unreleased store held, and a
       first verified record after a device load that is not that load's, fatal.
     - ``contract_store``, ``contract_device``, ``irq_device_load``, ``bus_errors``, ``random_errors``
   * - LS-02
     - A store is accepted, STOP resets the primary and the drain discards the store, while stage
       U, which only a mismatch closed, verifies the store's record from the compare pipeline and
       moves the checkpoint past it. RESUME continues after a store that was never written.
     - high
     - Stage U acts only in RUN, and every way out of RUN closes it in the same cycle, before
       anything is discarded.
     - ``stop_offsets`` (D = 1, 2 and 4, and OUTSTANDING = 1), ``stop_resume_quick``, ``regs_events``
   * - LS-03
     - A fetch goes to a target that answers after 400 cycles, a drain times out into FATAL, and
       START boots at once. The old response arrives in the boot fetch's place and both cores
       execute it without a mismatch.
     - high
     - Both ports count and route what they owe in every mode, and START and RESUME are refused
       while a port owes anything. After a drain time-out only ``rst_ni`` clears a SoC that never
       answers.
     - ``owed_fatal_fetch``, ``owed_fatal_load``, ``owed_fatal_store``, ``owed_stopped_fetch``, ``owed_stopped_load``, ``owed_stopped_store``, ``drain_timeout``, ``fatal_released_store``, the message model
   * - LS-04
     - The core writes an instruction word and jumps to it. The store is held for D + 3 cycles,
       the fetch goes out at once, and both cores execute the old word while the model executes
       the new one.
     - medium
     - The data port takes a fence request, answered once every store ahead of it is sent and
       acknowledged. The barrier instruction uses it and refetches, and the contract says that
       code written through the data port is fetched only after a barrier.
     - ``code_write``, ``fence_acks``
   * - LS-05
     - A transient flips the primary's fetch address into a device region. The fetch waits for
       its verification, which the flag in its own stage U cycle blocks. Counted as owed it
       holds the drain until the time-out, and not counted it survives the restore and stalls
       both cores for ever.
     - high
     - A waiting device fetch is discarded whenever the primary is reset. It is not owed.
     - ``fault_fetch_device``, ``fetch_device``
   * - LS-06
     - Region 0 is left disabled and the core loads from a popping FIFO with its device
       attribute set. By the region rule it is a memory load, so it pops the FIFO before its
       verification raises the configuration error.
     - medium
     - A load or store is held as a device access when either the region or the attribute says
       so. A disagreement is still a configuration error, and the access is never sent.
     - ``config_error_device``, ``config_error_memory``
   * - LS-07
     - A device store to the trace register is held for its record while a younger memory load
       passes it to the SoC, against the rule that a device access orders everything before it.
     - medium
     - A memory load also waits while the queue holds a device store not yet sent.
     - ``device_store_order``
   * - LS-08
     - With ``OUTSTANDING`` = 1 eight held stores are sent to a SoC that acknowledges after ten
       cycles, or a second fetch is accepted while the first is back-pressured and has nowhere to
       go.
     - medium
     - A transaction is owed from its SoC request register to its answer, a request enters that
       register only below ``OUTSTANDING``, and a load or fetch that cannot enter waits in a
       one-entry slot that closes the port's ready.
     - ``outstanding_data``, ``outstanding_loads``, ``outstanding_fetch``, ``backpressure_fetch``, ``store_burst_full``, each also at OUTSTANDING = 1
   * - LS-09
     - Released stores won the SoC port over memory loads, so loads took two cycles and the port
       stalled while stores were released, against the latency and throughput targets.
     - medium
     - A memory load goes first, and a released head that has lost four cycles in a row goes
       first once.
     - ``target_load_throughput``, ``target_latency``, ``release_starvation``
   * - LS-10
     - Sixteen released stores at ``OUTSTANDING`` = 1 take 32 cycles to drain, so the rollback
       bound of W + 24 cycles is missed with nothing owed at the flag.
     - medium
     - The bound is stated with no released store held at the flag, and each one adds its send
       and acknowledge.
     - ``target_rollback_time``, ``fault_released_primary``, ``fault_released_shadow``
   * - LS-11
     - A released device store waits at the queue head when a configuration error enters FATAL.
       Whether it is sent was not stated, and a dropped one leaves the checkpoint past a store
       that never happened.
     - medium
     - Entering FATAL discards only what is not released, released stores are still sent, a
       queue parity error empties the queue, and START is refused while a released store is
       held.
     - ``fatal_released_store``, ``parity_queue``
   * - LS-12
     - A verified device load sits in the SoC request register under back-pressure when a
       mismatch is flagged. Whether it is withdrawn decides whether the replay register fills.
     - low
     - A presented SoC request keeps its valid and fields until accepted in every mode.
     - ``fault_device_backpressure``
   * - LS-13
     - The record of an older store and a device load with the wrong attribute reach stage U in
       one cycle. Verification depended on the absence of the fatal condition that the verified
       load itself raised.
     - low
     - Checks look at checked items (matched, in RUN), and an item is verified only when no check
       of that cycle failed.
     - ``config_error_coincide``
   * - LS-14
     - A device load is in the replay register, software disables its region in STOPPED and
       resumes. The load answered from the register then fails the configuration check.
     - low
     - A load answered from the replay register is not checked against the regions.
     - ``replay_region_off``
   * - LS-15
     - A fetch is owed to a slow SoC when ``rst_ni`` resets the block alone. The stale response
       answers the boot fetch.
     - low
     - The specification requires the SoC to share ``rst_ni`` and no longer claims that a stale
       response cannot reach a core.
     - none, a requirement on the SoC
   * - LS-16
     - The mode during STOP's drain and during the restore of START and RESUME was not stated, so
       a config write or a second STOP there had no stated outcome.
     - low
     - Both run in RECOVER.
     - ``stop_drain``, ``stop_resume_quick``
   * - LS-17
     - At D = 4 a mismatch and STOP meet, and INJECT in the third cycle of STOPPED compares the
       flipped bit against samples from before the reset, so a good comparator fails its test.
     - low
     - INJECT is refused with ``BUSY`` until STOPPED has lasted eight cycles.
     - ``inject_settle``, ``inject_walk``
   * - LS-18
     - RESUME after ``rst_ni`` with no START restored undefined checkpoint contents.
     - low
     - ``rst_ni`` clears the checkpoint as START does, with good parity.
     - ``resume_after_reset``
   * - LS-19
     - ``alarm_fatal_o`` after START from FATAL was not stated.
     - low
     - START sets it back to ``01``.
     - ``fatal_released_store``, ``drain_short``
   * - LS-20
     - ``DRAIN_TIMEOUT`` below the two-cycle drain, and ``PROGRESS`` of zero, had no stated
       outcome.
     - low
     - The drain count starts with the first cycle of reset, so a time-out below 2 ends every
       drain in FATAL, and a ``PROGRESS`` of zero clears the retry counter at the first verified
       record. The specification says why ``PROGRESS`` must exceed what a faulty core can retire.
     - ``drain_short``, ``progress_zero``
   * - LS-21
     - CLEAR against a counted event, a write-one-to-clear against a new interrupt, STOP against
       a fatal condition, and writes to read-only registers had no stated order or outcome.
     - low
     - The event wins over CLEAR and over the write-one-to-clear, FATAL wins over STOP,
       read-only registers ignore writes, ``CMD`` reads as zero, and the checks see the cycle in
       which ``pready_o`` is high.
     - ``regs_events``, ``clear_at_mismatch``, ``regs_map``, ``regs_refusals``

Port mends after release 1.2
----------------------------

Five defects at the ports of ``ol_mbist`` and ``ol_lockstep`` were mended after release 1.2, and
the changed text of both interface specifications was read once more by a reviewer who had no
part in the change, against the documents alone. PM-01 to PM-05 are the defects, PM-06 to
PM-20 are the review's cases, and PM-21 to PM-23 come from the tests written for them. Cycle ``k`` is the ``k``-th cycle after the release of the
controller's internal reset.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - PM-01
     - ``rst_ni`` falls while a boot run waits for a slow fuse box. The request drops without its
       acknowledge, the new boot requests word 0, and the late answer is taken as memory 0's
       first word: no repair and ``FUSE_ERR`` set, or a wrong repair that passes parity.
     - high
     - The request and its address sit in a register on the power-up reset (PM-21), and the
       controller takes an acknowledge only for a request it raised since its own reset.
     - ``fuse_slow_rst``, ``fuse_slow_memrst``
   * - PM-02
     - A ``RELEASE`` of a memory claimed through ``rst_ni``, written before the controller's view
       of the collars is valid or before the memory's move to dirty, is lost, and every read is
       refused until a second ``RELEASE``.
     - high
     - The release waits while its collar is claimed outside a batch and goes out with the move
       to dirty. The specification gives the cycles.
     - ``release_after_rst``, ``release_claimed_after_rst``
   * - PM-03
     - A free-row software repair of a claimed or dirty memory, for a row already in a spare,
       takes the second spare and ends done.
     - medium
     - Both paths choose in one function: no free entry, then a row already in a spare, then the
       lowest free entry.
     - ``sw_repair_free_row_named``
   * - PM-04
     - A free-row request in service with both entries enabled, one of them on the row, is
       refused without the repair interrupt.
     - low
     - As PM-03, so no free entry ranks first and raises the interrupt on both paths.
     - ``sw_repair_no_free_irq``
   * - PM-05
     - A CLEAR whose access is in the cycle a mismatch is acted on erases the first mismatch
       record, while the counters keep the mismatch.
     - low
     - The comparator spares a record captured in the cycle before the CLEAR pulse.
     - ``clear_at_mismatch``, ``first_clear`` of the comparator's unit testbench, the
       ``ol_ls_cmp_clear`` proof
   * - PM-06
     - A ``RELEASE`` waits after ``rst_ni`` and a ``SW_REPAIR`` of the same memory follows. A
       ``RELEASE`` written in the eighth cycle would be refused for the busy repair, so the text
       gave the waiting one two outcomes.
     - high
     - A software repair starts only after the capture that follows the reset, long after the
       waiting ``RELEASE`` has taken effect. The specification now says that the request is
       taken as one for a claimed memory and ends refused (PM-22).
     - ``release_wait_sw_repair``
   * - PM-07
     - The ``MEM_STATUS`` table showed a memory claimed through a reset as claimed until the
       collar's move to dirty, three cycles into the time the text shows it dirty.
     - medium
     - The table row now gives the fifth to the eighth cycle.
     - ``release_claimed_after_rst``
   * - PM-08
     - "From the first of those cycles" could mean the fifth cycle, leaving a ``RELEASE`` in the
       first four cycles to a rule that loses it.
     - medium
     - The text names every cycle from the first after the release of the internal reset.
     - ``release_claimed_after_rst``
   * - PM-09
     - A ``RELEASE`` of a dirty memory in the first four cycles and a second ``rst_ni`` before the
       fourth: the text did not say whether it still waits.
     - low
     - The sentence on a ``RELEASE`` before ``rst_ni`` now names both waits.
     - Not tested. The known-issues list keeps the lost ``RELEASE``.
   * - PM-10
     - ``mem_rst_ni`` pulses while a ``RELEASE`` waits for a memory claimed through ``rst_ni``.
     - low
     - The text says that a ``mem_rst_ni`` in that time drops the waiting ``RELEASE``, and the
       memory follows the ``mem_rst_ni`` rules.
     - Not tested. The assertion ``a_release_wait_once`` of ``ol_sched_collars`` checks that no
       waiting release outlives a collar reset.
   * - PM-11
     - A ``RELEASE`` of a dirty memory in the cycle a batch claims it, which the text did not
       order against the claim.
     - medium
     - None in this change, since the text is older than it. The controller sends no release to
       a collar of a running batch or of the next claim, and the text is left to state it.
     - Not tested directly.
   * - PM-12
     - A fuse box reset with ``rst_ni`` alone leaves reset with the request still high, and a box
       that waits for a rising request never answers.
     - medium
     - The specification now says that a box leaving a reset of its own with the request high
       takes it as a new request.
     - The testbench's default fuse box is reset with ``rst_ni``, so ``boot_rst_during_load``
       and every reset test run this case.
   * - PM-13
     - Both inputs low together for a moment may or may not act as a power-up reset, so "both
       inputs low drop a request" and "a request stays up through either reset alone" gave two
       outcomes, and a box that was not reset could answer into the next boot.
     - medium
     - The drop is now defined by both internal resets asserting at once, and the box must
       abandon a request that falls before its acknowledge or be reset whenever both inputs are
       low together.
     - Not tested, since the overlap's outcome is free. Listed among the known issues.
   * - PM-14
     - ``mem_rst_ni`` alone between a fuse request and its acknowledge: the text did not say
       which word the acknowledge answers.
     - medium
     - The controller takes it as the answer to its request, and the cut boot run starts again
       after it.
     - ``fuse_slow_memrst``
   * - PM-15
     - The lockstep record holds "the first mismatch acted on after each release into RUN",
       which a reader can take for the latest one.
     - medium
     - None in this change, since the text is older than it and the behaviour is unchanged.
     - ``regs_irq_first``
   * - PM-16
     - The register table gave ``FIRST_CYCLE`` counted from ``rst_ni``, against the text.
     - low
     - The row now refers to the text.
     - ``clear_at_mismatch``
   * - PM-17
     - ``FIRST_CYCLE`` past 2^32 cycles has no stated outcome.
     - low
     - None in this change, since the text is older than it.
     - Not tested.
   * - PM-18
     - A response in the last cycle of ``DRAIN_TIMEOUT``: the text did not say whether that cycle
       is still owed.
     - low
     - None in this change, since the text is older than it.
     - ``drain_short``, ``owed_fatal_load``
   * - PM-19
     - A load or fetch issued in the flag cycle is owed through the drain, so the rollback time
       bound of W + 24 cycles does not hold for a slow SoC.
     - low
     - None in this change. The bound is stated with nothing owed.
     - ``target_rollback_time``
   * - PM-20
     - The event cycle of the fatal bit, and whether a mismatch that enters FATAL counts as acted
       on, are not stated.
     - low
     - None in this change, since the text is older than it.
     - ``permanent_campaign``
   * - PM-21
     - ``rst_ni`` cuts a fuse request and ``mem_rst_ni`` falls a few cycles after ``rst_ni``
       rises, while the answer is still owed. The two internal resets overlap, both copies of
       the request are in reset, and the request drops without its acknowledge (one-memory
       build, seed 461).
     - high
     - One register on the synchronized power-up reset replaces the two copies, so only both
       inputs low together can clear it.
     - ``fuse_slow_memrst``
   * - PM-22
     - The specification gave a free-row request written while the memory's ``RELEASE`` waits
       as one that meets the memory in service and goes through a repair window, while the block
       takes it as a request for a claimed memory and refuses it when it starts.
     - low
     - The specification now gives the refusal, which leaves the register unchanged and tells
       software to ask again.
     - ``release_wait_sw_repair``
   * - PM-23
     - "The fourth cycle after the release of the internal reset" could start at the release
       edge or at the edge after it, one cycle apart, and the tests and the block counted
       differently.
     - low
     - "Clocks and resets" now defines the count from the releasing edge, and a ``RELEASE`` of a
       dirty memory in the first four cycles counts as one written in the fourth.
     - ``release_after_rst``, ``release_claimed_after_rst``
