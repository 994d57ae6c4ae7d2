Olivenite-MBIST design notes
============================

These notes describe how the units of ``ol_mbist`` talk to each other. What is seen at the top
ports and registers is given in the interface specification. Here we fix the contracts between units,
cycle by cycle, so that each unit can be written and tested on its own.

Every type named below lives in ``ol_pkg``. Memory ``m`` has the geometry ``GEOM[m]``: address
bits ``A`` (8 to 13), data width ``W`` (8 to 64), column bits ``C`` (1 or 2), request stages
``R`` and return stages ``S`` (0 to 2). Per-memory buses are ``MAX_DATA_W`` and
``MAX_ADDR_W`` wide and the bits above a memory's own width are driven to zero and ignored.

Resets and isolation
--------------------

``ol_rst_ctrl`` produces the controller reset ``ctrl_rst_n`` (every unit except the collars), the
collar reset ``mem_rst_n``, and two isolation levels. When ``rst_ni`` falls alone, ``ctrl_iso`` is
raised first, through a synchronizer, and the controller reset asserts one cycle after it. The
same holds for ``mem_rst_ni`` alone with ``mem_iso``. Both internal resets are released
synchronously, and the isolation drops one cycle after the release. When both inputs are low
together the internal resets assert at once, because the clock may not run at power-up. The
sequencers take that power-up reset from ``ol_rst_sync``, a two-flop reset synchronizer that
asserts with the OR of the inputs and releases at the second edge after it, so every internal
reset and isolation level is a flop output released on a clock edge. The OR itself reaches only
the flops of ``ol_rst_sync`` and of the request synchronizer. A reset input that falls is held in
a flop with an asynchronous set until its side is isolated, so a pulse shorter than a clock
period still runs the whole sequence. ``ol_rst_ctrl`` also gives a busy level per side, high from
the input's fall to the release of the internal reset. The top gates ``pready_o`` with the
controller's busy level and each collar's ``func_req_i`` and ``func_ready_o`` with the memory
side's, so the ports stop taking transfers in the cycle the reset input falls. None of this
sequencing changes with the registered collar interface.

Every signal between the controller and a collar leaves a flop and reaches a flop, with wire only
in between, so the isolation cannot sit as a gate on the wire any more. It gates the input of the
first flop on the receiving side instead:

- Toward a collar, the collar's control register ``ctrl_q``, the enqueue of its test queue, its
  chain segment and chain input flop, and the enable of its repair register all take the raw
  ``ctrl_iso`` level at their input. Nothing the controller sends is taken from the first cycle
  ``ctrl_iso`` is high until it falls, which is one cycle after the controller's release.
- Toward the controller, the first flop of the return path (the first return stage, or the
  engine's credit counter and ``ol_resp``'s beat register when ``S`` is 0) takes ``ret_o`` gated
  by ``mem_iso`` as today. The status path gates its first flop (the first status stage, or the
  scheduler's status view register when ``S`` is 0) the same way.
- The scheduler's status view clears its ``mode``, ``owned``, ``test_idle``, ``window_open`` and
  ``repair_loaded`` fields while ``mem_iso`` is high, so for every ``S`` these flags read zero
  from the cycle after ``mem_iso`` rises, together with the collar's own reset. ``refused`` is
  never cleared on ``mem_iso``, neither in the status stages nor in the view. A refused pulse
  already in the stages is a real event and ``REFUSED`` lives in the controller, so it still
  sets its bit. The status stages themselves need no clear, because their input reads zero for
  the whole isolation, which lasts longer than two stages.
- The request stages, the chain stages and ``ol_repair``'s chain register clear while
  ``mem_iso`` is high, so no op, control or chain strobe that was in flight when a collar reset
  started reaches the collar after its release.

The sending flops themselves are reset by their own side's reset. Their async reset asserts one
cycle after the isolation rose, so the receiving flops are already closed when it comes. The
collars also register ``ctrl_iso`` into ``ctrl_reset_q`` to learn that the controller is in
reset, one cycle after the isolation rises.

The returning chain bit of the last collar is not isolated, as before. It reaches only
``ol_repair``'s data side during a rotation, and a collar reset cancels that operation (see Repair
chain).

Test bus
--------

``ol_march`` drives ``op_o`` from a register. Each collar sees it ``R`` cycles later through
``ol_stage``. ``ol_resp`` of every memory sees the op in the cycle it is issued, before the
stages.

The request stages carry the collar controls (``collar_ctrl_t``) beside the op, in a payload of
``$bits(test_op_t) + $bits(collar_ctrl_t)`` bits. An op and a control that leave the controller in
the same cycle therefore reach the collar in the same cycle, and one that leaves later arrives
later. The request stages clear on ``mem_iso`` only. They no longer clear on ``resync``, because
the resync itself travels in them (see Resynchronization).

A collar enqueues every op whose mask bit is set, unless ``ctrl_iso`` is high or its own flush
(``ctrl_reset_q`` or ``ctrl_q.resync``) is set. When an indexed op (write or read) reaches the
head of the queue with an index at or above the memory's word count, it is dropped without a
macro access. Every op that leaves the queue, dropped or not, returns exactly one credit in
``ret_o.credit`` in that cycle. The engine thus decrements the credit count of every masked
memory for every op, and no op is ever lost from the count.

The queue has ``QUEUE_DEPTH`` (8) entries. With two request and two return stages the credit
round trip is at most seven cycles, so offline the engine never waits for a credit. Neither the op
path nor the return path gains a flop with the registered collar interface.

A read leaves the queue in cycle ``u`` and reaches the macro in that cycle. The macro returns
its data in ``u+1``, and the collar puts it on ``ret_o`` (valid, data) in ``u+1`` without a
register. A fence leaves the queue in ``u`` and its beat (valid, fence) appears in ``u+1``, so a
fence beat always follows the data of every read issued before it. ``ol_resp`` registers the
beat on entry.

Every input of the macro (enables, address, data, mask and the repair inputs) is a function of
the collar's own flops and its functional port only. The flush that stops test-side issue comes
from ``ctrl_reset_q`` and ``ctrl_q.resync``, and the repair bypass from ``ctrl_q``. This removes
the path from the scheduler's resync counter through the flush logic to ``mem_din_o``.

Collar interface timing
~~~~~~~~~~~~~~~~~~~~~~~

``R`` and ``S`` are the memory's request and return stages (0 to 2). ``CHAIN_STAGES`` is 2 for
every memory. A latency is counted from the cycle in which the value is on the output of its
sending flop.

.. list-table::
   :header-rows: 1
   :widths: 18 20 20 20 22

   * - Signal
     - Sending flop
     - Path
     - Receiving flop
     - Latency
   * - test op
     - ``ol_march`` op register
     - ``R`` request stages
     - collar test queue
     - at the collar input in cycle ``R``, at the queue head from ``R+1``
   * - ``claim``, ``finish``, ``release_svc``, ``repair_bypass``
     - scheduler pulse register, ``release_q``, ``run_q.bypass``
     - ``R`` request stages, beside the op
     - collar ``ctrl_q``
     - in ``ctrl_q`` in ``R+1``, mode and ``owned`` change in ``R+2``
   * - ``resync``
     - ``resync_q`` in ``ol_sched_collars``
     - ``R`` request stages, beside the op
     - collar ``ctrl_q``
     - collar flush in ``R+1``
   * - controller reset
     - ``ctrl_iso`` in ``ol_rst_ctrl``
     - wire
     - collar ``ctrl_reset_q``
     - collar flush one cycle after ``ctrl_iso`` rises
   * - chain ``capture``, ``shift``, ``update[m]``
     - ``ol_repair`` chain register, one cycle after the sequencer state
     - ``CHAIN_STAGES`` chain stages, the same for every collar
     - segment, chain input flop, repair register
     - acted on by every collar in the third cycle after the sequencer state
   * - chain data
     - ``ol_repair`` ``chain_out_q``, or the previous collar's segment bit 0
     - wire
     - collar ``chain_in_q``
     - one flop per hop, at every shift the collars see
   * - return (credit, valid, fence, data)
     - collar queue and beat registers, macro output
     - ``S`` return stages
     - engine credit counter, ``ol_resp`` beat register
     - ``S``, unchanged
   * - status (``collar_stat_t``)
     - collar ``stat_q``
     - ``S`` status stages beside the return stages
     - scheduler status view
     - the view shows in cycle ``x+S+2`` the collar state of cycle ``x``
   * - returning chain bit
     - last collar's segment bit 0
     - wire
     - ``ol_repair`` data side into ``chain_out_q``
     - same shift

As a rule of thumb, a control from the scheduler changes the collar's mode ``R+2`` cycles after
it leaves, and the scheduler sees the change ``R+S+4`` cycles after it left. A chain strobe acts
three cycles after the sequencer state that issues it, whatever ``R`` is.

Ownership and modes
-------------------

A collar is in one of three modes (``collar_mode_e``). In service it is a multiplexer. A
``claim`` in ``ctrl_q`` moves it to claimed: from the next cycle every functional request is
accepted at once and answered with an error, and ``owned_q`` rises in that cycle, or one cycle
later when a functional read was accepted in the cycle of the claim. A ``finish`` moves a claimed
collar to dirty: functional writes reach the macro again, and functional reads are answered with
an error until a ``release_svc`` returns the memory to service. The mode lives in the collar, so it
survives the controller reset.

Test ops may reach a collar before it owns the macro. They wait in the queue, because the queue
issues offline only while ``owned_q`` is set, and the claim always arrives first, because it
travels in the same stages ahead of the ops. The scheduler therefore no longer waits for
``owned`` before it starts the engine. ``ST_FORM`` pulses the claim (with ``repair_bypass`` for a
BIRA run) and ``ST_CLAIM`` lasts exactly one cycle, in which it pulses ``march_start``, or on an
abort pulses ``finish`` and goes to idle. That finish needs no wait either, since it follows the
claim through the same stages. The engine's microcode fetch and its first ops overlap the claim's
trip to the collar.

The last op of a batch always leaves the collar queue before the finish arrives. The engine
reports done only with every credit home, and the finish leaves after ``ST_DRAIN`` and
``ST_VERDICT``. Even without that, the finish would follow the op through the same stages. The
bypass is cleared in the cycle the finish pulse leaves, so both reach ``ctrl_q`` together and the
repair outputs return with the move to dirty.

The scheduler sees the collars through its status view. A mode it has just sent is not visible
there for ``R+S+4`` cycles, so ``ol_sched_collars`` keeps, per memory, the mode implied by the last
control it sent and a settle count. Both change in the cycle the control is on its sending flop
(``pulse_q.claim``, ``pulse_q.finish`` or ``release_q``), never from the ``_d`` side: in that cycle
the sent mode is taken from the control itself, and from the next cycle on from the register, while
the count runs down from ``R+S+3``. The sent mode thus stands in for ``R+S+4`` cycles, up to the
first cycle in which the view shows the collar's own change. While it stands in, it replaces the
view's mode for every user: the scheduler's own checks, ``release_d``, ``MEM_STATUS``, the walk's
``in_service_i`` and ``ol_repair``'s ``mem_offline_i``. The view's ``owned`` reads as 0 for the same
cycles, because during them it still belongs to the previous claim. Without that, a memory claimed
again right after its last batch would show offline while its collar is still dirty and serving
functional writes, and claimed would never be shown before offline.

``release_d`` uses the mode as it stands in the cycle before the release leaves, so a release can
leave at the earliest one cycle after the finish that made the memory dirty. Both then reach
``ctrl_q`` in consecutive cycles, and the collar takes each. Had the release left with the finish,
the collar would take the finish alone and the release would be lost. With the walk, a release on
its sending flop in cycle ``t`` makes ``in_service_i`` high in ``t``, so ``OP_WIN_OPEN`` is enqueued
no earlier than ``t+2+R``, the first cycle the collar is in service.

``RELEASE`` is decided in the APB access cycle ``a`` from the write itself and the current mode, so
``release_q`` is the sending flop in ``a+1`` and the collar is in service from ``a+R+3``. A
``RELEASE`` completed in the last cycle before ``rst_ni`` falls, where ``ctrl_iso`` rises four cycles
after the access cycle, then sits in ``ctrl_q`` of a two-stage collar in the cycle ``ctrl_iso``
rises, which is the latest a control is still taken. It is never lost.

A collar reset ends every settle count. While ``mem_iso`` is high no count runs and the view, whose
flags read zero, is used, so a collar reset to service is not shown as claimed or dirty from a
control that the cleared request stages dropped, and ``release_d`` sends no release to it.

After a controller reset no count runs, and the view holds its reset value until the status of
every collar has come through, ``S+1`` cycles after the controller's release. A view-valid flag
(``view_valid``) rises ``MAX_STAGES + 2`` (4) cycles after the release, for every memory. Until
it does, ``mem_state_q`` holds its reset value, ``need_boot`` and with it the boot-pending bit of
``STATUS`` are masked, ``ol_repair`` latches a software request (showing busy) and decides it
only once the view is valid, and a ``RELEASE`` waits in ``release_wait_q`` until then, so a dirty
memory released by the first access after the reset is not taken for one in service. The resynchronization is eight cycles long, so no run, boot load or
walk is affected.

``stat_q`` is a register in the collar. It holds ``mode``, ``owned``, ``test_idle``,
``window_open``, ``repair_loaded`` and ``refused``, each one cycle after the collar's own value,
and its reset value is that of a collar just out of reset (service, not owned, idle, no window,
repair not loaded, nothing refused). ``refused`` is high for every functional request answered
with an error, one cycle after ``func_err_o``. ``test_idle`` is high when the queue is empty, no
return beat is pending and no window restore is outstanding. Neither the status stages nor the
view clear on a resync, so a resync does not blank the status.

Resynchronization
-----------------

After the release of either core reset the scheduler holds ``resync`` for ``RESYNC_CYCLES`` (8)
cycles. ``resync_q`` is now a register in ``ol_sched_collars`` with the same cycles as before: it
is set from the first cycle after a controller release, or from the second cycle after a collar
release. During it ``ol_march`` sets every credit count to ``QUEUE_DEPTH`` and issues nothing,
``ol_resp`` empties its expectation queue, the return stages clear and the engine clears its count
of reads in flight. The same level travels through the request stages, and each collar empties
its test queue (not its own window restore) and drops pending beats while ``ctrl_q.resync`` is
set, ``R+1`` cycles later than the controller. The scheduler then waits until its view shows
every collar ``test_idle`` and none claimed before it starts anything.

``ready_q`` also falls in the cycle after ``mem_iso`` rises, together with the view's flags. Had
it waited for the internal collar reset one cycle later, the scheduler would take the cleared
repair-loaded flags for a due boot in that cycle, and the load it started would be cancelled at
once but still read every fuse word and rotate the chain ahead of the real load.

No op is lost to the collar's delayed flush. If the controller's resync is high for the last time
in cycle ``c``, the engine decides its first op in ``c+1`` at the earliest and the op leaves in
``c+2``. It reaches the collar in ``c+2+R``, one cycle after ``ctrl_q.resync`` has fallen. An
assertion in the collar checks that no op with its mask bit reaches it while its flush is set.
Ops that were in the request stages when a reset started never reach the collar (see Resets and
isolation), and ops already in the queue are flushed there. Every return the collar produces
before its flush either enters a return stage that is reset or cleared, or reaches the engine and
``ol_resp`` inside their own resync.

The collar side of the scheduler (the collar status view and the settle counts, this count, the
readiness, the memory state for ``MEM_STATUS`` and the registered collar controls) sits in
``ol_sched_collars``, and the pending run requests of ``CMD`` writes sit in
``ol_sched_requests``. ``ol_sched_results`` holds the verdicts, which the batch steps write
through masks by kind (clear, skipped, cancelled, aborted, judged) and the walk through its own
write port, and the BIRA bookkeeping. ``ol_sched`` itself holds the choice of run and the batch
sequence.

The fuse box has no reset from the block and answers every request it has taken, so
``ol_repair`` keeps the request and its address in a register on the power-up reset, which
``ol_rst_ctrl`` gives out (``por_rst_no``, both inputs low together). Two copies, one on each
internal reset, would not do, because the two internal resets overlap when one input falls within
a few cycles of the other's rise. The sequencer takes an acknowledge only in ``ST_FUSE_REQ``,
which it enters from a free port. The answer to a request from before a controller reset
therefore only ends the request, and ``ST_IDLE`` starts nothing until it has come.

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
alone took 40,984 cycles from the start command to the done interrupt with this fit and the
collar controls still unregistered, one more than with a single stage. The registered collar
interface took that cycle back, and the release measures 40,983 (``make test``,
``offline_cm_time``). On the netlist of ``make synth`` at the slow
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
``run_begin_i`` (the first batch only). A compare reaches ``ol_diag`` ``R + S`` cycles after its
op left the engine, so the first failing memory is chosen from fail flags that are delayed by
``4 - R - S`` cycles each. The fails of one op then arrive in one cycle, where the lowest index
wins. Without the delay, memory 1 (no stages) failing on the same op as memory 0 (four stages)
would be taken as first, four cycles ahead of memory 0. With ``log_en_i`` it pushes one fail FIFO entry per
failing compare. The expectation queue and the fail FIFO are both ``ol_fifo``, a queue of flops
that a clear empties (``resync_i`` and ``fifo_clear_i``).

The fail FIFO is emptied only when a production run with fail logging starts, so entries of
earlier batches wait for software. When no production or in-field run is active, the clear
comes from ``ol_apb`` in the ``CMD`` access itself, where no pop can meet it, and stays asserted
until a run starts. We do not wait for the scheduler here, because its ``ST_START`` comes three
or more cycles after the access and a pop in between would still read the last run's oldest
entry. Holding the clear also keeps out any compare that returns late from a run cut by
``mem_rst_ni``. A start queued behind an active run is cleared by the scheduler in ``ST_START``
instead. In a clear cycle ``ol_diag`` reports the FIFO empty with a zero count, so a pop that
meets the clear reads zero. No compared read issues in such a cycle, so the full free count
that the engine sees then changes no reservation.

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

Each collar holds its active repair register and a chain segment of ``REPAIR_SEG_W`` (33) bits in
the ``repair_t`` layout, and one chain input flop ``chain_in_q`` in front of the segment. A
capture copies every active register into its segment. A shift moves ``chain_in_q`` into the top
of the segment, shifts the segment right by one bit and loads ``chain_in_q`` from the previous
collar's segment bit 0 (collar 0 from ``ol_repair``'s ``chain_out_q``). ``ol_repair`` reads bit 0
of the last collar and drives ``chain_out_q``, which shifts with the collars. Every hop of the
loop is therefore a wire from one flop to the next.

``ol_repair`` registers its capture, shift and update outputs, and each collar receives them
through ``CHAIN_STAGES`` (2) chain stages of its own, whatever its ``R``. The chain is a serial
shift register, so every collar must shift in the same cycles. Delaying the strobes by each
collar's request stages would skew the shifts between neighbours, while one common depth keeps
them in step, as a scan enable tree does. Two stages cover the farthest collar, which sits two
request stages away. A strobe issued in sequencer state cycle ``u`` acts in every collar in cycle
``u+3`` (collar time).

The loop now holds ``NUM_MEMS * (REPAIR_SEG_W + 1) + 1`` flops, so a rotation takes that many
shifts: 545 in the sixteen-memory build and 35 in the one-memory build. ``ol_repair`` runs its
data side in collar time. The sequencer's state, op, slot, bit and whether the update was issued
pass a three-cycle delay line, and the chain bit multiplexer, ``chain_out_q``, every image write
and ``a_image_tracks_chain`` use the delayed copy. At collar-time shift ``k`` the data side reads
loop position ``k`` and writes the bit that will end at that position:

.. list-table::
   :header-rows: 1

   * - Shift ``k``
     - Loop position
     - Data side
   * - ``34*(NUM_MEMS-1-s) + j``, ``j`` < 33
     - bit ``j`` of collar ``s``'s segment
     - image bit and new bit as before, least significant bit first
   * - ``34*(NUM_MEMS-1-s) + 33``
     - ``chain_in_q`` of collar ``s``
     - pad, feeds 0, no image write
   * - ``34*NUM_MEMS``
     - ``ol_repair``'s ``chain_out_q``
     - pad, feeds 0, no image write

So the sequencer's bit counter runs from 0 to 33 per slot, and one last shift follows slot 0.
``update[m]`` loads collar ``m``'s active register from its segment and sets its repair-loaded
flag at the end of collar-time cycle ``u+3``, so the register drives the macro from ``u+4``. Other
collars never change.

After ``ST_UPDATE`` the sequencer waits in ``ST_SETTLE`` for ``CHAIN_STAGES + MAX_STAGES + 2``
(``REPAIR_SETTLE``, 6) cycles and
then goes to ``ST_FINISH``, so ``ST_FINISH`` comes seven cycles after ``ST_UPDATE``. By then the
collar has applied the update (``u+4``), the delayed image write is done (``u+3``), and the status
view shows the new repair-loaded flag (``u+6+S``, at most ``u+8``, which is the first cycle the
scheduler acts on ``boot_done``). Without the wait the scheduler would see a boot target still
unloaded and start a second boot load, and a walk could send the close of a repair window before
the new entry reaches the collar.

A collar reset during an operation is seen through the view's repair-loaded flag, which falls one
cycle after ``mem_iso`` rises, and the sequencer latches the cancel in the next cycle. An update
strobe that has already left the sequencer is then either in ``ol_repair``'s chain register or a
chain stage, which clear on ``mem_iso``, or it has reached the collar before its reset, which
clears it. The isolation is high for at least three cycles, enough for both, even after the
shortest reset pulse. The returning bit of a collar in reset reads zero, which the cancelled
operation ignores.

``image_o`` shows a collar's image only while its repair-loaded flag is set, because a collar
reset clears the register without a chain operation. A boot load, a scan and the non-target
slots of a BIRA load write the bits that pass into the image. A soft or row repair writes none of
them, because the image of every loaded collar already equals its register, and its target
takes the new field at the update. ``make formal`` proves this in a harness of two memories
(``ol_repair_image``).

Row repairs of memories in service use one more operation. The walk holds ``row_req_i`` (memory
and row) until ``row_done_o`` pulses with ``row_result_o``. ``ol_repair`` decides from the image
when it takes the request: ``ROW_NO_FREE`` if both entries are enabled, otherwise ``ROW_IN_SPARE``
if an enabled entry already names the row (compared on the memory's own row bits), otherwise
``ROW_TAKEN`` with the lowest free entry. A software request for a claimed or dirty memory goes
through the same function (``choose_row``), so both paths refuse and raise the repair event
alike. For ``ROW_TAKEN`` it runs a capture and a rotation with the memory as the only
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
flushed and the collar drops the window itself. A repair window started from ``OL_IDLE`` belongs
to no run, so a collar reset there writes no verdict, and ``ol_repair`` refuses the request. The
guard matters because ``walk_q.mem`` still names the memory of the last walk in that case. After
a controller reset the collar restores the window on its own.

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

Registered collar interface: cases and checks
---------------------------------------------

The cases below follow the plan cycle by cycle for a memory with two stages each way (memory 0)
and one with none (memory 13 of the default build). Cycle numbers are relative to the first event
of each table.

Claim and first op
~~~~~~~~~~~~~~~~~~

``ST_FORM`` forms a batch with the memory alone in cycle ``f``. No functional read is accepted in
the cycle of the claim.

.. list-table::
   :header-rows: 1

   * - Event
     - ``R = S = 2``
     - ``R = S = 0``
   * - claim and bypass on their sending flops, scheduler in ``ST_CLAIM``
     - ``f+1``
     - ``f+1``
   * - ``march_start`` pulse, ``MEM_STATUS`` shows claimed
     - ``f+2``
     - ``f+2``
   * - claim at the collar input
     - ``f+3``
     - ``f+1``
   * - claim in ``ctrl_q``
     - ``f+4``
     - ``f+2``
   * - collar claimed and owning the macro, functional transfers refused from here
     - ``f+5``
     - ``f+3``
   * - first op on ``op_o`` (fetch in ``f+3``, issue decided in ``f+4``)
     - ``f+5``
     - ``f+5``
   * - first op at the collar input
     - ``f+7``
     - ``f+5``
   * - first op at the queue head and on the macro
     - ``f+8``
     - ``f+6``
   * - status view shows ``owned``
     - ``f+9``
     - ``f+5``
   * - ``MEM_STATUS`` shows offline
     - ``f+10``
     - ``f+6``

A functional read accepted in the cycle the claim sits in ``ctrl_q`` delays ownership, the
offline state and nothing else by one cycle. The first op still finds the macro owned. Today the
claim reaches the collar in ``f+1``, the scheduler sees ``owned`` in ``f+2`` and starts the engine
in ``f+3``, so the first op reaches memory 0's macro in ``f+9``.

Finish and last op
~~~~~~~~~~~~~~~~~~

The last op leaves on ``op_o`` in cycle ``L``. It reaches the macro in ``L+R+1`` and its credit
reaches the engine's counter in ``L+R+S+2``. Only then can the engine report done, and the
scheduler reaches ``ST_VERDICT`` in some later cycle ``v``.

.. list-table::
   :header-rows: 1

   * - Event
     - ``R = S = 2``
     - ``R = S = 0``
   * - finish on its sending flop, bypass cleared on its own
     - ``v+1``
     - ``v+1``
   * - ``MEM_STATUS`` shows dirty
     - ``v+2``
     - ``v+2``
   * - finish and cleared bypass in ``ctrl_q``, repair outputs back
     - ``v+4``
     - ``v+2``
   * - collar dirty, functional writes reach the macro from here
     - ``v+5``
     - ``v+3``
   * - status view shows dirty, settle count over
     - ``v+9``
     - ``v+5``

Between ``MEM_STATUS`` showing dirty and the collar being dirty, the collar is still claimed and
refuses writes as well as reads.

Resync after rst_ni alone
~~~~~~~~~~~~~~~~~~~~~~~~~

``ctrl_iso`` rises in cycle 0, with memory 0's queue holding op Q1, op A at the collar input, op B
in the first request stage and op C on ``op_o``. A window is open on the collar. The reset input
is a short pulse, so the controller is released in cycle 2, the shortest case.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``R = S = 2``
   * - 0
     - A is not enqueued (``ctrl_iso``). Q1 may still issue. Its credit enters the first return
       stage at the end of the cycle and is lost to the controller reset that follows.
   * - 1
     - ``ctrl_reset_q`` is set. The collar issues nothing, drops its beats, clears its queue at
       the end of the cycle and starts its own window restore. The controller is in reset, so B,
       C and the return stages are cleared.
   * - 2
     - controller released, ``resync_q`` high in 2 to 9, ``ctrl_iso`` still high
   * - 3
     - ``ctrl_iso`` low
   * - 4 to 11
     - resync at the collar input, in ``ctrl_q`` from 5 to 12. ``ctrl_reset_q`` fell in 4, so the
       collar's flush has a one-cycle gap in 4 with an empty queue and nothing arriving.
   * - 9
     - the restore of eight words without functional traffic ends (writes in 1 to 8), so
       ``test_idle`` is high in the collar from 9
   * - 10
     - resync count at zero, but the view still shows ``test_idle`` low. An op decided here at
       the earliest would be on ``op_o`` in 11 and reach the collar in 13, the first cycle
       without the resync in ``ctrl_q``.
   * - 13
     - view shows ``test_idle``, ``ready_q`` set at the end of the cycle

With ``R = S = 0`` the resync reaches ``ctrl_q`` from 4 to 10 (the resync of cycle 2 meets
``ctrl_iso``), the flush has no gap, and the view shows ``test_idle`` in 11.

Window command against the delayed window_open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller never reads ``window_open``. What matters is that no claim reaches a collar with a
window open (``a_window_claim``, now on ``ctrl_q.claim``). The walk's close leaves the queue with
its last restore write in cycle ``w``, so the window is closed from ``w+1``, and the close's
credit reaches the engine's counter in ``w+S+1``. The walk ends only with every credit home, and
the scheduler needs at least ``ST_IDLE``, ``ST_START`` and ``ST_FORM`` before it sends a claim, so
the claim leaves no earlier than ``w+S+4`` and sits in ``ctrl_q`` no earlier than ``w+R+S+5``.
That is ``w+9`` with two stages each way and ``w+5`` with none. The close and the claim also
share the request stages, so the order holds even without the credit wait.

A status the scheduler does wait for is ``test_idle`` after a reset, as in the resync case above,
where the view keeps ``ready_q`` low until ``S+2`` cycles after the collar's restore ends.

Chain operation for a soft repair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ol_repair`` takes a ``ROW_TAKEN`` request for memory 0 in ``ST_IDLE`` in cycle ``i``. The chain
timing does not depend on ``R`` or ``S``.

.. list-table::
   :header-rows: 1

   * - Event
     - Sixteen memories
     - One memory
   * - ``ST_CAPTURE``
     - ``i+1``
     - ``i+1``
   * - ``ST_SHIFT``
     - ``i+2`` to ``i+546``
     - ``i+2`` to ``i+36``
   * - ``ST_UPDATE``
     - ``i+547``
     - ``i+37``
   * - ``ST_SETTLE``
     - ``i+548`` to ``i+553``
     - ``i+38`` to ``i+43``
   * - ``ST_FINISH``, ``row_done_o``
     - ``i+554``
     - ``i+44``
   * - capture in every collar
     - ``i+4``
     - ``i+4``
   * - shifts in every collar
     - ``i+5`` to ``i+549``
     - ``i+5`` to ``i+39``
   * - memory 0's bits 0 to 32 at the data side
     - shifts 510 to 542 (``i+515`` to ``i+547``)
     - shifts 0 to 32 (``i+5`` to ``i+37``)
   * - update at the collar, new register on the macro from
     - ``i+550``, ``i+551``
     - ``i+40``, ``i+41``

Memory 13's bits pass in shifts 68 to 100 of the sixteen-memory build. The walk sends the close
after ``row_done_o``, so it reaches any collar after ``i+555+R``, behind the new register. Each
chain operation takes 23 cycles more than before in the sixteen-memory build (545 shifts instead
of 528, and six settle cycles) and eight more in the one-memory build.

Core resets in mid-operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In each case the isolation of the reset side rises in cycle 0 and its reset asserts in cycle 1.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - What happens
   * - ``rst_ni`` while a claim is in flight
     - With two request stages, a claim sent in cycle -2 meets ``ctrl_iso`` at the collar input in
       cycle 0 and is dropped, and so is every op behind it, so the memory keeps its mode and its
       data. A claim sent in cycle -3 is in ``ctrl_q`` in 0 and the collar is claimed from 1. No
       op has reached it, but it is claimed when the resynchronization ends and gets a finish, so
       it becomes dirty. Without stages the limit is a claim sent in cycle -1 (taken) or 0
       (dropped).
   * - ``rst_ni`` during a batch
     - ``ctrl_q`` reads zero from cycle 1, so the bypass ends and the repair outputs return in 1.
       The queue is flushed from 1. The collar stays claimed, the scheduler finishes it after the
       resynchronization, and it becomes dirty.
   * - ``mem_rst_ni`` during a batch
     - The request and chain stages clear at the end of cycle 0, and the view's flags read zero
       from 1 whatever ``S`` is. A refused pulse still in the status stages reaches ``REFUSED``.
       The scheduler sees the collar reset from 1, gives the batch the aborted verdict and sends
       no finish, and every settle count ends. After the release in ``r``, the resync reaches
       ``ctrl_q`` from ``r+2+R`` and the view is valid from ``r+2+S``. A boot load follows.
   * - ``rst_ni`` after a ``RELEASE``
     - A ``RELEASE`` executed in cycle -4, the last access before ``rst_ni`` falls, is on its
       sending flop in -3 and reaches ``ctrl_q`` of a two-stage collar in 0, where it is taken.
       The memory is in service after the reset.
   * - ``SW_REPAIR`` as the first access after ``rst_ni``
     - The request reaches ``ol_repair`` in ``r+2`` at the earliest, while the view still holds
       its reset value. It is latched, shows busy and is decided in ``r+4`` from the valid view,
       so a dirty memory with its repair loaded takes it.
   * - ``rst_ni`` during a rotation
     - Strobes meet ``ctrl_iso`` at the collars from cycle 0, and ``ol_repair``, its chain
       register and the chain stages are reset in 1. The segments keep a partly rotated content,
       which no update ever loads. An update that reached a collar before cycle 0 changed its
       register whole. After the release a scan refills the image.
   * - ``mem_rst_ni`` during a rotation
     - The view's repair-loaded flags fall in cycle 1 and the cancel is latched in 2. An update
       issued in ``ST_UPDATE`` up to cycle 1 is cleared in the chain register or a chain stage,
       which clear while ``mem_iso`` is high (at least cycles 0 to 2), or it reached the collar
       before its reset. The collar comes out of reset with no repair and gets a boot load.

Offline March C- budget
~~~~~~~~~~~~~~~~~~~~~~~

The target is the specification's 41,024 cycles for memory 0 (4,096 words, ``R = S = 2``), from
the ``CMD`` access cycle to the first cycle of ``irq_done_o``. ``make test`` (``offline_cm_time``)
measured 40,984 cycles before this change, with the two-stage power-budget fit.

.. list-table::
   :header-rows: 1

   * - Segment
     - Before
     - Planned
   * - ``CMD`` access to the claim on its sending flop
     - unchanged
     - unchanged
   * - claim sent to ``march_start``
     - 2
     - 1
   * - ``march_start`` to the first op, and 40,960 ops at one per cycle (credit round trip at most
       7 of 8 credits)
     - unchanged
     - unchanged
   * - last op to ``irq_done_o`` (drain, compares, verdict, finish, done event)
     - unchanged
     - unchanged
   * - total
     - 40,984
     - 40,983

The new flops add no cycle to this path. The op and return paths keep their latency, and the
finish and the done event do not wait for the collar. The collar's control and status registers
and the view do add ``R+S+3`` (7) cycles to the moment the scheduler sees ownership, which would
have made 40,991 cycles had ``ST_CLAIM`` kept waiting for it. Starting the engine in the first
cycle of ``ST_CLAIM`` takes that wait and one more cycle back. The figure is a count, not a
measurement, and ``offline_cm_time`` measures it once the RTL is changed. The mixed batch target
moves by the same cycle. Every other target is measured again as well: the in-field March C-
(unchanged window steps, 23 cycles more per spare taken), the 2,048-cycle bound from the later
release to ``func_ready_o``, the 6-cycle bound for ``pready_o`` and the four-cycle functional
wait, which this change does not touch.

The worst case of the 2,048-cycle bound has a chain operation in progress when ``mem_rst_ni``
arrives. The collar reset cancels its update but does not stop its rotation, and the boot load
waits for it. Take sixteen memories, a fuse box that acknowledges after 16 cycles, and a
``ROW_TAKEN`` operation whose ``ST_CAPTURE`` is in cycle 0, the cycle ``mem_iso`` rises, with the
shortest collar reset released in 3:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 1 to 545
     - ``ST_SHIFT`` of the cancelled operation
   * - 546 to 553
     - ``ST_UPDATE`` (cancelled), ``ST_SETTLE`` and ``ST_FINISH``
   * - 555
     - boot load starts (``ST_FUSE_REQ``), the scheduler having been in ``ST_BOOT`` since about 13
   * - 555 to about 1,098
     - 32 fuse reads of at most 17 cycles each
   * - 1,099 to 1,645
     - capture, 545 shifts and ``ST_UPDATE``
   * - 1,649
     - ``func_ready_o`` high

That is about 1,646 cycles after the release, which leaves about 400 cycles of the bound. A boot
load alone, without the cancelled operation ahead of it, takes about 1,100 cycles.

Two paths still leave the collar through logic. The credit is the queue's dequeue, and the read
data of a test read comes straight from the macro output, as in the functional port. Both go
through the collar's flush gate into the first return stage. Registering them would add a cycle
to every credit round trip and every read, so they stay as they are. Every other signal from a
collar to the controller leaves ``stat_q``.

Review cases
~~~~~~~~~~~~

Every case of the design review keeps its test. The cases the registered interface touches still
hold for these reasons:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Case
     - Why it still holds
   * - DR-01
     - The controller still clears credits, expectations and reservations during its resync and
       waits for every collar idle. The collar's flush comes ``R+1`` cycles later, and no op or
       return crosses it (see Resynchronization).
   * - DR-02
     - Soft allocation still captures the collar's own register. Only the rotation is longer.
   * - DR-03
     - Boot is still a level on the repair-loaded flags. ``ST_SETTLE`` makes the view show a
       finished load before the scheduler looks again, and readiness falls with the view's flags
       at a collar reset, so each collar reset gives one load.
   * - DR-04
     - A memory just released counts as in service for ``ol_repair`` at once, through the settle
       count, and its repair window's ops follow the release through the same stages.
   * - DR-07
     - The macro's inputs depend on collar flops and the functional port only, which removes
       more paths than before and adds no loop.
   * - DR-09
     - The boundary still waits for every credit, and a finish for a dropped member travels
       behind any op.
   * - DR-11, DR-13
     - The collar's ownership rule is unchanged. Ops sent before ownership wait in the queue.
   * - R2-1
     - The bypass leaves with the claim and clears with the finish, and the collar applies it
       only while it owns the macro.
   * - R2-2
     - The claim still lives in the collar. A claim dropped by the reset has no op behind it
       that reached the collar, and a claim that arrived turns dirty after the resync.
   * - R2-3
     - Isolation gates the receiving flops, and the sending side's reset asserts one cycle after
       the isolation, so no collar flop takes a partly reset strobe.
   * - R2-4
     - The steal rule is unchanged. After a controller reset the restore starts in cycle 1
       instead of 0, and the restore bound counts from there.
   * - R3-1
     - ``RELEASE`` is still refused for the memory of a busy software repair, and a release sent
       reaches the collar before any repair window that follows it.
   * - R3-7
     - The walk's ``in_service_i`` uses the mode last sent while its settle count runs, so a
       released memory is walked and a claimed one is passed over, as ``MEM_STATUS`` shows them.
   * - R3-10
     - An update strobe either reaches the repair register before ``ctrl_iso`` or is dropped.
   * - R3-11
     - The flag still falls one cycle after ``mem_iso``, together with the collar's reset, and
       ``a_image_tracks_chain`` compares only while it is set.

DR-05, DR-06, DR-08, DR-10, DR-12, DR-14, R2-5, R2-6, R3-2 to R3-6, R3-8, R3-9 and R3-12 do not
depend on the controller-to-collar timing.

RTL, models and proofs to change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Change
   * - ``ol_pkg``
     - ``CHAIN_STAGES``, ``MAX_STAGES``, ``REPAIR_SETTLE`` and the request payload type (op and
       ``collar_ctrl_t``)
   * - ``ol_mbist``
     - widened request stages cleared by ``mem_iso``, status stages, chain stages, raw
       ``ctrl_iso`` to the collars, the combinational isolation gates removed, the mode and
       repair-loaded users fed from the scheduler's view
   * - ``ol_collar``
     - ``ctrl_q``, ``ctrl_reset_q``, ``stat_q``, ``chain_in_q``, flush from flops, isolation at
       the receiving flops, assertions on ``ctrl_q`` and on ops during a flush
   * - ``ol_collar_window``
     - no logic change, its flush input now comes from flops
   * - ``ol_sched_collars``
     - ``resync_q``, the status view register with its ``mem_iso`` clear (``refused`` kept), the
       view-valid flag, the sent mode and the settle counts cleared on ``mem_iso``, ``owned`` read
       as 0 while a count runs, ``release_d`` from the access cycle, and assertions that account
       for controls in flight
   * - ``ol_apb``
     - ``release_o`` taken from the executing ``RELEASE`` write in its access cycle, without the
       register
   * - ``ol_sched``
     - one-cycle ``ST_CLAIM`` that starts the engine or finishes on an abort, ``a_start_owned``
       replaced by the collar's ``a_test_owned``
   * - ``ol_repair``
     - registered chain outputs cleared by ``mem_iso``, ``chain_out_q``, the three-cycle data
       side, pad bits, the new rotation length and ``ST_SETTLE``, and a software request held
       until the view is valid
   * - ``ol_online``, ``ol_march``, ``ol_resp``, ``ol_rst_ctrl``, ``ol_stage``
     - no change

The window pipeline model (``ol_collar_pipe.m``) changes in its step "rst_ni asserts": the
collar flushes its queue and starts its restore in the next cycle, and in the cycle between it may
issue its head op, whose beat and credit are lost. The message-level window model
(``ol_window_msg.m``) splits the same step into the controller's reset, which drops the stages and
the returns, and a new rule "collar sees the controller reset", which flushes the queue and starts
the restore. The collar may issue queued ops between the two, and their returns are dropped.
"controller resynchronizes" waits for the second rule. The repair update rules stay, since an
update still lands whole or not at all and the walk still waits for it.

The collar proofs (``ol_collar``, ``ol_collar_order`` and ``ol_collar_progress`` with their cover
jobs) are rerun on the new timing, with harnesses that drive the controls through ``ctrl_q`` and
the reset through ``ctrl_reset_q``. Their restore bounds count from the registered flush. The
``ol_stage`` jobs are rerun for the wider payload, and the engine, comparator, diagnosis, BIRA and
reset jobs stay as they are.

The chain bench and the C reference model take the rotation length, the pad bits and the
collar-time offset. The top-level tests that check the timing of ``MEM_STATUS``, ``REFUSED``,
the first refused transfer after a claim and ``STATUS`` after a software repair take the new
values from the interface specification. New tests cover a claim in flight at ``rst_ni``, a
``RELEASE`` followed at once by ``SW_REPAIR`` target 3, and the absence of a second boot load.
The cases CI-1 to CI-6 of the design review record add a ``SW_REPAIR`` to a dirty memory as the
first access after ``rst_ni``, ``MEM_STATUS`` over two batches in a row on one memory, a
functional read refused just before ``mem_rst_ni``, a ``RELEASE`` in the last access before
``rst_ni``, a ``RELEASE`` during a collar reset, and a row repair started just before
``mem_rst_ni`` in the reload bound test.
Mutant rows that name moved lines of the changed files get their new line numbers.
