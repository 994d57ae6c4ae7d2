Olivenite-MBIST design notes
============================

These notes describe how the units of ``ol_mbist`` talk to each other. What is seen at the top
ports and registers is specified in ``interface.rst``. Here we fix the contracts between units,
cycle by cycle, so that each unit can be written and tested on its own.

Every type named below lives in ``ol_pkg``. Memory ``m`` has the geometry ``GEOM[m]``: address
bits ``A`` (8 to 13), data width ``W`` (8 to 64), column bits ``C`` (1 or 2), request stages
``S_req`` and return stages ``S_rsp`` (0 to 2). Per-memory buses are ``MAX_DATA_W`` and
``MAX_ADDR_W`` wide and the bits above a memory's own width are driven to zero and ignored.

Resets and isolation
--------------------

``ol_rst_ctrl`` produces the controller reset ``ctrl_rst_n`` (every unit except the collars and
the request and return stages' far side), the collar reset ``mem_rst_n``, and two isolation
levels. When ``rst_ni`` falls alone, ``ctrl_iso`` is raised first, through a synchronizer, and
the controller reset asserts one cycle after it. The same holds for ``mem_rst_ni`` alone with
``mem_iso``. Both internal resets are released synchronously, and the isolation drops one cycle
after the release. When both inputs are low together the internal resets assert at once, because
the clock may not run at power-up. The sequencers take that power-up reset from ``ol_rst_sync``,
a two-flop reset synchronizer that asserts with the OR of the inputs and releases at the second
edge after it, so every internal reset and isolation level is a flop output released on a clock
edge. The OR itself reaches only the flops of ``ol_rst_sync`` and of the request synchronizer.
A reset input that falls is held in a flop with an
asynchronous set until its side is isolated, so a pulse shorter than a clock period still runs
the whole sequence. ``ol_rst_ctrl`` also gives a busy level per side, high from the input's fall
to the release of the internal reset. The top gates ``pready_o`` with the controller's busy level
and each collar's ``func_req_i`` and ``func_ready_o`` with the memory side's, so the ports stop
taking transfers in the cycle the reset input falls.

The top gates every controller-to-collar signal (test op valid, ``collar_ctrl_t``, chain shift,
capture and update) with ``~ctrl_iso`` and every collar-to-controller signal (``collar_ret_t``,
``collar_stat_t``) with ``~mem_iso``. A flop on one side of the boundary therefore never sees
the other side's asynchronous reset assertion. The collars also read ``ctrl_iso`` as
``ctrl_reset_i`` to learn that the controller is in reset.

Test bus
--------

``ol_march`` drives ``op_o`` from a register. Each collar sees it ``S_req`` cycles later through
``ol_stage``. ``ol_resp`` of every memory sees the op in the cycle it is issued, before the
stages.

A collar enqueues every op whose mask bit is set. When an indexed op (write or read) reaches
the head of the queue with an index at or above the memory's word count, it is dropped without
a macro access. Every op that leaves the queue, dropped or not, returns exactly one credit in
``ret_o.credit`` in that cycle. The engine thus decrements the credit count of every masked
memory for every op, and no op is ever lost from the count.

The queue has ``QUEUE_DEPTH`` (8) entries. With two request and two return stages the credit
round trip is at most seven cycles, so offline the engine never waits for a credit.

A read leaves the queue in cycle ``u`` and reaches the macro in that cycle. The macro returns
its data in ``u+1``, and the collar puts it on ``ret_o`` (valid, data) in ``u+1`` without a
register. A fence leaves the queue in ``u`` and its beat (valid, fence) appears in ``u+1``, so a
fence beat always follows the data of every read issued before it. ``ol_resp`` registers the
beat on entry.

Ownership and modes
-------------------

A collar is in one of three modes (``collar_mode_e``). In service it is a multiplexer. A
``claim`` pulse moves it to claimed: from the next cycle every functional request is accepted at
once and answered with an error, and ``stat_o.owned`` rises once the last accepted functional
read has returned its data. The scheduler starts no op toward a collar before ``owned``. A
``finish`` pulse moves a claimed collar to dirty: functional writes reach the macro again, and
functional reads are answered with an error until a ``release_svc`` pulse returns the memory to
service. The mode lives in the collar, so it survives the controller reset.

``stat_o.refused`` pulses for every functional request answered with an error.
``stat_o.test_idle`` is high when the queue is empty, no return beat is pending and no window
restore is outstanding.

Resynchronization
-----------------

After the release of either core reset the scheduler holds ``resync`` for ``RESYNC_CYCLES``
cycles. During it the collars empty their test queues (not their own window restore) and drop
pending beats, the stages clear, ``ol_march`` sets every credit count to ``QUEUE_DEPTH``,
``ol_resp`` empties its expectation queue and the engine clears its count of reads in flight. The
scheduler then waits until every collar reports ``test_idle`` before it starts anything.

The collar side of the scheduler (the collar status view, this count, the readiness, the memory
state for ``MEM_STATUS`` and the registered collar controls) sits in ``ol_sched_collars``, and
the pending run requests of ``CMD`` writes sit in ``ol_sched_requests``. ``ol_sched_results``
holds the verdicts, which the batch steps write through masks by kind (clear, skipped,
cancelled, aborted, judged) and the walk through its own write port, and the BIRA bookkeeping.
``ol_sched`` itself holds the choice of run and the batch sequence.

After a controller reset ``ol_repair`` has an empty image. As soon as it is idle and no collar
waits for a boot load, it runs a scan: one capture and one rotation with no target, which fills
the image from the bits that pass. A due boot load refreshes the image the same way, so no scan
precedes it. ``image_valid_o`` rises with the first update state after the reset, and the
scheduler starts no production or in-field run and grants no repair window before it.

Batch formation
---------------

``ol_sched_fit`` takes a candidate mask and keeps the candidates, in index order, while the sum
of their weights stays within the budget, so a batch is always a prefix of the candidates. With
fail logging the batch is the lowest candidate alone. The running sums come from a parallel
prefix sum of four adder levels, and the fit registers after the second level and at its output,
so no path through it is longer than two adder levels and a compare. Its result therefore
describes the candidates and weights of two cycles before and the budget of one cycle before.

The scheduler offers the same candidates for the two cycles before every state that takes the
result. ``ST_START`` and ``ST_FIT`` offer the group before ``ST_FORM``, and ``ST_REFIT`` offers
the batch for two cycles after a power commit before ``ST_RECALC``. The assertions
``a_fit_cand`` and ``a_fit_power`` check both windows. Between batches the candidates and power
fields stand still while the previous batch runs, so the second stage costs one cycle per
production run and one per power commit, not one per batch. For example, March C- on memory 0
alone takes 40,984 cycles from the start command to the done interrupt, one more than with a
single stage (``make test``, ``offline_cm_time``). On the netlist of ``make synth`` at the slow
corner, the longest path into the fit runs from the scheduler state through the candidate choice
and the first two adder levels and arrives after 8.5 ns of the 15.6 ns period (6.85 ns of slack),
and the second stage arrives after 6.0 ns. The single-stage fit needed about 14 ns.

Engine
------

``ol_march`` takes a ``march_run_t`` with ``start_i``. An element runs its operation slots
``0`` to ``count_m1`` on each index from ``base_index`` to ``last_index`` (ascending) or the
reverse (descending). Either order follows ``run.either_down``. The element number on the bus
is the microcode address and the step is the slot. Compared reads go out as ``OP_READ``, or as
``OP_READ_RAW`` when ``run.misr`` is set. The algorithm ends after the element whose ``last``
bit is set, or after element 15.

The engine issues an op only when every memory of the current mask has a credit. With
``run.log`` set it also issues a compared read only if ``fifo_free_i`` is larger than its count
of compared reads in flight, which rises at issue and falls with ``read_retire_i``.

``hold_i`` stops issue at the next element boundary. ``at_boundary_o`` rises once issue has
stopped there and every credit is home, and stays high until ``hold_i`` falls. While it is
high the scheduler may replace the mask with ``mask_we_i``. ``pause_i`` stops issue at the next
element boundary the same way. ``abort_i`` stops issue before the next op. ``done_o`` pulses
once the run has ended, normally or by abort, and every credit is home. ``inflight_o[m]`` is
high while memory ``m`` holds fewer than ``QUEUE_DEPTH`` credits.

Comparator and diagnosis
------------------------

``ol_resp`` pushes an expectation for each issued op with its mask bit set whose kind is
``OP_READ``, ``OP_READ_RAW`` or ``OP_FENCE``, skipping reads at an index at or above the
memory's size. Each returning beat pops one and is registered with it. A read beat is compared
with the word that ``ol_test_data`` gives for the op's physical address and produces one
``cmp_o`` two cycles after the beat, with ``fail`` set when any bit within the width differs. A raw read beat is folded into
the signature instead. ``idle_o`` is high when no expectation is queued and no compare is in the pipeline, so every
fail has reached ``ol_diag`` once it is seen.

``ol_diag`` keeps a first-fail record per memory, cleared at ``run_start_i`` (every batch) for
the memories in ``run_mask_i``, and the first failing memory of the run, cleared at
``run_begin_i`` (the first batch only). With ``log_en_i`` it pushes one fail FIFO entry per
failing compare. The scheduler empties the FIFO with ``fifo_clear_i`` at the start of a
production run with fail logging, so entries of earlier batches wait for software. The
expectation queue and the fail FIFO are both ``ol_fifo``, a queue of flops that a clear empties
(``resync_i`` and ``fifo_clear_i``).

``ol_retain`` drives the engine's ``pause_i`` during the retention pass. It raises the pause in
the cycle the engine enters element 1 or 3 of that program, holds it until every credit is home
and then for ``RET_DELAY`` more cycles. With the retention option the scheduler starts the
retention pass on the same batch after the selected algorithm, without a new ``run_start_o``, so
the records and the signature cover both passes. ``read_retire_o`` pulses for every compared read of the run.

The engine sets the ``retention`` field of every op it issues from the retention program, whether
that program runs as the retention option or is selected alone. The field rides in the
expectation with the element and step, so ``cmp_t``, the first-fail record and the FIFO entry
all carry it, and software reads it as ``FF_INFO`` bit 22 and ``FIFO_POP`` bit 19.

Repair chain
------------

Each collar holds its active repair register and a chain segment of ``REPAIR_SEG_W`` bits in
the ``repair_t`` layout. ``chain.capture`` copies every active register into its segment.
``chain.shift`` shifts every segment right by one bit, the collar taking its input bit at the
top and passing bit 0 on. ``ol_repair`` drives the input of collar 0 and reads the output of the
last collar, so a full rotation takes ``NUM_MEMS * REPAIR_SEG_W`` shifts, and the bits of collar
``m`` leave ``ol_repair``'s input side during shifts ``(NUM_MEMS-1-m) * REPAIR_SEG_W`` to
``(NUM_MEMS-m) * REPAIR_SEG_W - 1``, least significant bit first. ``chain_update[m]`` loads
collar ``m``'s active register from its segment in one cycle and sets its repair-loaded flag.
Other collars never change.

``image_o`` shows a collar's image only while its repair-loaded flag is set, because a collar
reset clears the register without a chain operation. A boot load, a scan and the non-target
slots of a BIRA load write the bits that pass into the image. A soft or row repair writes none of
them, because the image of every loaded collar already equals its register, and its target
takes the new field at the update. ``make formal`` proves this in a harness of two memories
(``ol_repair_image``).

Row repairs of memories in service use one more operation. The walk holds ``row_req_i`` (memory
and row) until ``row_done_o`` pulses with ``row_result_o``. ``ol_repair`` decides from the image
when it takes the request: ``ROW_IN_SPARE`` if an enabled entry already names the row (compared
on the memory's own row bits), otherwise ``ROW_TAKEN`` with the lowest free entry, otherwise
``ROW_NO_FREE``. For ``ROW_TAKEN`` it runs a capture and a rotation with the memory as the only
target, and the assertion ``a_image_tracks_chain`` compares the captured bits of that memory with
the image the decision came from. The other two results go straight to ``ST_FINISH`` without a
chain operation, so a walk over a column that cannot be repaired costs no rotation per window. The update is cancelled, and the
result becomes ``ROW_CANCELLED``, if the request falls or the memory loses its repair-loaded flag
before the update. Boot loads, BIRA loads and row repairs run one at a time, so a boot load that
a collar reset makes due waits for a row repair in progress.

A software request for a memory in service (target 3 with the repair loaded) does not use the
software path's own chain operation. ``ol_repair`` keeps it busy and offers it on ``svc_req_o``.
The walk runs the repair window and asks for the update through ``row_req_i`` with ``row_svc_i``
set, and ``svc_done_i`` ends the request: done if that update took a spare, refused otherwise,
with the repair event for ``ROW_NO_FREE``. A falling repair-loaded flag refuses the request at
once.

Redundancy analysis
-------------------

``ol_bira`` sees every comparator's ``cmp_o``, but the scheduler gives it a run start
(``bira_start``, with ``run_mask``) only for the batches of a BIRA run. A memory's capture slice
and result therefore always belong to its last BIRA run, and a run without BIRA leaves them
alone. MISR mode counts as no BIRA here, because raw reads carry no fail and the analysis would
clear every repair.

Each memory has its own capture slice, which takes a compare in one cycle from the fail mask, the
row and the slice's registers alone. A slice holds two must-repair rows with a flag for a third,
the spare I/O bit with a conflict flag, four (row, bit) entries and the overflow flag. A fail
matches its row and bit against every entry in parallel. A row that is in the table on another
bit becomes a must-repair row and loses its entry in the same cycle, so the table rows are
distinct and none is a must-repair row. The search relies on this and counts the rows of a
candidate without comparing them. Assertions in the slice check it, together with the limit of
two entries per bit. The search takes three cycles per memory plus two for each candidate, and
there are at most five candidates, so a memory takes at most 13 cycles.

At the end of a batch's last pass, where a run without BIRA would take the verdicts, the scheduler
goes to ``ST_ANALYZE`` and pulses ``analyze_i``. The engine has ended and every comparator of the
run is idle at that point, so no fail is still on its way to a slice. The search takes a few
cycles per memory, and the scheduler waits for ``done_o``. It then latches ``overflow_o`` of the
batch, raises the repair event if any batch member is not repairable, and goes to ``ST_LOAD``
with the mask of the repairable members. If that mask is empty it takes the verdicts at once. A
run without BIRA goes from ``ST_DRAIN`` to ``ST_VERDICT`` as before and takes no extra cycle.

In ``ST_LOAD`` the scheduler holds ``bira_load_i`` of ``ol_repair`` high with a stable mask until
``bira_done_o`` pulses, as it holds ``boot_req`` for a boot load. ``ol_repair`` runs the load
like any other operation: one capture, one rotation in which the target slots take their bits
from ``result_o`` of ``ol_bira``, and one update of exactly the targets. The results do not move
during the load, because the next BIRA start of those memories comes only after the batch has
finished. The image of a target takes its result at the update, so a cancelled load leaves no
trace. Only after ``bira_done_o`` does the scheduler take the verdicts and finish the batch.

Aborts and resets never leave part of a load behind. ``ol_bira`` has no abort, so an abort during
``ST_ANALYZE`` waits for ``done_o`` and then drops the result. An abort during ``ST_LOAD`` waits
for the load to complete. A collar reset is the only event that drops the load request, and
``ol_repair`` cancels the load when the request falls or a target loses its repair-loaded flag,
as it cancels a boot load. The scheduler then leaves the run at once, so a search may still be
running when it is idle again, and it starts no production run while ``busy_o`` is high.

The scheduler keeps an analysed bit and the latched overflow flag per memory for ``MEM_STATUS``, in
``ol_sched_results`` together with the verdicts and the load mask.
The repairable bit is ``repairable_o`` of ``ol_bira`` gated with the analysed bit. The analysed
bits of a group clear in ``ST_START`` of a BIRA run and are set for a batch after its load, or
after its analysis when nothing is loaded, so an aborted or reset batch shows no result.

Window logic
------------

``ol_collar_window`` holds the per-word window state, the eight-entry shadow buffer and each
saved word's physical address, and expands OPEN, SLIDE and CLOSE into one macro access per step.
The collar keeps the window base itself, so the index of a SLIDE or CLOSE is not used, and the
index of an OPEN is taken as the physical base. ``test_idle`` stays low while any word is out of
service. The collar's own restore starts in the cycle either flush (``ctrl_reset_i`` or
``resync``) is seen, as in the pipeline model, so it can never meet save data in flight
unnoticed.

``OP_ROW_OPEN`` opens a window over one row for a repair window. Its index is the row's first
word, aligned to ``2**C`` words, and it saves only those ``2**C`` words. The base register takes
the index with its two low bits cleared, so the row's words lie in the eight addresses from the
base and an ``OP_WIN_CLOSE`` restores them like any other window. The repair register may change
while words are redirected, and a restore then writes into the new place of the word. In service an indexed test operation outside the window stalls the queue and fires an
assertion, and a claim while a window is open is an assertion error.

In-field runs
-------------

``ol_online`` walks the in-field group while the collars stay in service, so nothing is claimed
and functional traffic goes on. The scheduler picks an in-field request in ``ST_IDLE`` when no
boot or production run is due, goes to ``ST_INFIELD`` and pulses ``infield_start``. The idle
state applies every pending field group in the cycle it leaves, so the walk starts with the
active configuration of that moment. ``ST_INFIELD`` passes ``abort_now`` on as
``infield_abort`` and returns to idle on ``infield_done``, which raises the done event, and the
fail event with ``infield_fail``. A collar reset ends the run in the scheduler as it ends a
production run.

While ``busy_o`` is high the walk owns the engine's start, run and abort inputs and the
records' ``run_start``, ``run_begin`` and ``run_mask``. The top ORs the pulses and apply bits of
both units and takes ``march_run`` from the walk. Verdicts reach the scheduler's verdict
register through ``infield_verdict_we`` and ``infield_verdict``, and ``infield_mem`` selects
``MS_WINDOW`` in ``mem_state_o`` for the memory under test.

The walk takes the memories one at a time in index order, one per cycle. A memory outside the
group or out of service (``in_service_i`` low) is passed over, and a group member in service whose
weight alone exceeds the budget gets the skipped verdict. For a memory of ``n`` words the windows start at 0, 4, ... ``n-8``, and each window goes
through the same steps:

#. inject ``OP_WIN_OPEN`` with the base as index (first window) or ``OP_WIN_SLIDE``,
#. start the engine with ``base_index`` = base, ``last_index`` = base+7, the memory alone in the
   mask, column-fast addressing, no MISR and fail logging as the ``CMD`` start asked for it, and
   wait for ``done_o``,
#. inject ``OP_FENCE`` and wait until ``fence_o`` of the memory's ``ol_resp`` has pulsed and its
   ``idle_o`` is high.

After the last window the walk injects ``OP_WIN_CLOSE`` and waits until every credit is home,
which means the close has left the collar queue. Every injection is made while the engine is
idle, and the engine returns one credit for each, as for a March op. The slide or open goes in
right behind the previous fence, so the only idle time per window is the engine's drain and the
fence round trip. Memory 0 of the default build (4,096 words, two stages each way) runs March
C- in about 185,000 cycles under 50 % random functional load.

``ol_resp`` raises ``fence_o`` for one cycle when a fence beat leaves its beat register. The
beat follows the data of every read issued before the fence, so once ``idle_o`` is high as well
every compare of the window is in ``ol_diag``.

The first window of a memory pulses ``run_start`` with that memory alone in ``run_mask``, which
clears its first-fail record. Later windows start the engine without ``run_start``, so the record
keeps the first fail over all windows. When the close is home the verdict is fail if the record
is valid and pass otherwise.

The fence wait is the window boundary. Once the window's soft repair and rerun are done, the walk
raises ``apply_o.alg`` and ``apply_o.window`` for the cycle it leaves ``OL_BOUNDARY``, and takes
the algorithm, background, ``either_down`` and ``SOFT_REPAIR`` of the next window from the
active configuration at its slide or open. A power commit is different, because it could take
the memory under test out of the group or put its weight over the budget while the window holds
ops in flight. When ``pending_i.power`` is set at the end of the fence wait, the walk closes the
window instead of sliding it, raises ``apply_o.power`` for one cycle once the close is home, and
then opens a fresh window at base+4 if the memory still fits, or gives it the cancelled verdict.
Between memories the walk applies a pending power commit before it looks at the next one.

During a walk the engine's ``busy_i`` toward ``ol_retain`` is held low, so the retention program
runs on a window without its pauses.

Soft repair
~~~~~~~~~~~

While a window is open the walk collects the rows of the failing compares of its memory as a
four-bit set, indexed by ``(addr - base) >> C``, and clears the set when the engine starts on the
window. The fence wait is followed by ``OL_BOUNDARY``, where every compare of the window is in.
With the window's own ``SOFT_REPAIR`` value (taken at its open or slide) set and a failing row,
the walk goes to ``OL_REPAIR`` and asks ``ol_repair`` for one row at a time, lowest first. ``ROW_TAKEN`` sets the memory's soft-repaired
bit, ``ROW_NO_FREE`` and ``ROW_IN_SPARE`` set its exhausted bit and pulse the repair event. Once
the set is empty, a window that took a spare runs again from ``OL_START`` with ``rerun`` set,
which keeps the first-fail record (no ``run_start``) and the window's algorithm. The next
``OL_BOUNDARY`` turns any fail of the rerun into the exhausted bit and the repair event, and takes
no spare. An abort in ``OL_REPAIR`` waits for ``row_done_i`` and then goes to the boundary, which
closes. A collar reset ends the walk as before, and ``ol_repair`` cancels the update itself.

Repair windows
~~~~~~~~~~~~~~

A software repair of a memory in service runs as a repair window in the states ``SV_OPEN``
(inject ``OP_ROW_OPEN``), ``SV_FENCE`` and ``SV_WAIT`` (the fence beat shows that every save read
has reached the macro), ``SV_UPDATE`` (``row_req_o`` with ``row_svc_o``), ``SV_CLOSE`` and
``SV_CLOSING`` (wait until every credit is home), which ends with ``svc_done_o``. Without a run,
the walk starts the sequence from ``OL_IDLE`` when the scheduler raises ``svc_grant``: in
``ST_IDLE`` once it is ready with a valid image and no boot due, or in ``ST_FORM`` between
batches. The scheduler stays in either state while ``svc_req.valid`` is high, so no batch is
claimed and no run starts under the repair window. During a walk, ``OL_BOUNDARY`` serves the
request after the window's own soft repair:

.. list-table::
   :header-rows: 1

   * - Request
     - Walk
   * - another memory
     - the repair window, then back to ``OL_BOUNDARY``
   * - same memory, row outside the window
     - close, the repair window, then ``OL_REOPEN`` at base+4 (or the verdict after the last
       window)
   * - same memory, row inside the window
     - ``OL_SVC_ROW`` asks for the update alone, then the slide or close goes on. ``svc_done_o``
       follows the fence wait after the slide that restores the row, or the close

An abort stops the engine with ``abort_i`` if it is running, and the walk then still sends the
fence and waits for it before the close. The fence costs a few cycles and keeps the rule that a
close follows the fence beat, so no expectation is left in ``ol_resp`` when the run ends. The
memory gets the aborted verdict, the group members after it stay at none, and the done event
follows. A collar reset ends the walk at once with the aborted verdict, because the queues are
flushed and the collar drops the window itself. After a controller reset the collar restores the
window on its own.

.. list-table::
   :header-rows: 1

   * - ``ol_online`` port
     - Direction
     - Meaning
   * - ``start_i``, ``log_i``, ``abort_i``
     - in
     - start pulse with the fail-logging bit of its ``CMD`` write, and abort level from
       ``ST_INFIELD``
   * - ``pending_i``, ``apply_o``
     - both
     - pending field groups and the boundaries at which they move
   * - ``busy_o``, ``done_o``, ``fail_o``
     - out
     - walk active, end pulse, and any fail verdict with the end pulse
   * - ``verdict_we_o``, ``verdict_o``
     - out
     - verdict writes, the group's clear to none at the start included
   * - ``window_mem_o``
     - out
     - memory under test, from its open to its close
   * - ``inj_valid_o``, ``inj_op_o``, ``inj_ready_i``
     - both
     - window commands and fences into the engine
   * - ``fence_i``, ``resp_idle_i``, ``cmp_i``
     - in
     - fence pulse, idle level and compare results of each comparator
   * - ``row_req_o``, ``row_svc_o``, ``row_done_i``, ``row_result_i``
     - both
     - row repairs toward ``ol_repair``, held until done
   * - ``svc_req_i``, ``svc_grant_i``, ``svc_done_o``
     - both
     - software repair of a memory in service, the scheduler's grant, and its end
   * - ``soft_repaired_o``, ``soft_exhausted_o``, ``repair_event_o``
     - out
     - ``MEM_STATUS`` bits 14 and 15 per memory, and the repair interrupt event
