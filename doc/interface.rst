Olivenite-MBIST interface specification
=======================================

One instance of ``ol_mbist`` tests and repairs up to 16 single-port SRAM macros of one power
domain. Each macro sits behind a collar that owns the macro's only port and decides, cycle by
cycle, whether the functional logic or the test side uses it. A microcoded March engine issues
one memory operation per clock to a batch of memories in lockstep. Read data is compared bit by
bit, or folded into a signature, and fails are recorded for diagnosis and redundancy analysis.
Repair is held in a register per collar that drives the macro's two spare-row and one spare-I/O
inputs, loaded from the fuse box at every key-on. The same engine can test a live memory through
an eight-word window while the collar serves functional accesses to that window from a shadow
buffer.

This document says what is seen at the ports and registers. Numbers that a test needs are given
here once. The notation of the March elements is that of "March algorithms: element operation
sequences and SAF/TF/CF fault coverage" (Section 1).

Parameters and geometry
-----------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Meaning
   * - ``NUM_MEMS``
     - 1 to 16
     - number of collars and macros
   * - ``GEOM[m].addr_bits``
     - 8 to 13
     - the macro has ``2**addr_bits`` words
   * - ``GEOM[m].data_width``
     - 8 to 64
     - word width ``W``
   * - ``GEOM[m].col_bits``
     - 1 or 2
     - low address bits that select the column, so a row holds 2 or 4 words
   * - ``GEOM[m].req_stages``, ``GEOM[m].rsp_stages``
     - 0 to 2
     - register stages between the controller and the collar, each way

Elaboration refuses a build with ``NUM_MEMS`` outside its range, column bits other than 1 or 2,
more than 13 address bits, a width above 64, more than two stages either way, or fewer rows than
an eight-word window spans. The lower limits of address bits and width are not checked.

The default ``GEOM`` (``ol_pkg::GEOM_MIXED``) is the sixteen-memory build. Memory 0 of it is
4,096 words of 32 bits with 2 column bits and two stages each way. The one-memory build is
``NUM_MEMS = 1`` with that memory 0.

A physical address is ``{row, column}`` with the column in the low ``col_bits`` bits. Per-memory
buses at the top are ``MAX_DATA_W`` (64) and ``MAX_ADDR_W`` (13) bits wide. Bits above a
memory's own width or address size are ignored on inputs and driven to zero on outputs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - core clock, 64 MHz, also PCLK and the macros' clock
   * - ``rst_ni``
     - in
     - 1
     - controller reset (PRESETn), asynchronous assertion
   * - ``mem_rst_ni``
     - in
     - 1
     - memory-side key-on reset of the collars
   * - ``tck_i``, ``tms_i``, ``tdi_i``, ``trst_ni``
     - in
     - 1
     - IEEE 1149.1 test access port, TCK up to 16 MHz and asynchronous to ``clk_i``
   * - ``tdo_o``, ``tdo_en_o``
     - out
     - 1
     - TDO, changing on the falling edge of TCK, and its enable (high in Shift-IR and Shift-DR)
   * - ``strap_i``
     - in
     - 2
     - instance number, seen in the IDCODE
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - APB4
     - 12-bit address, 32-bit data
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - APB4
     -
   * - ``irq_done_o``, ``irq_fail_o``, ``irq_repair_o``
     - out
     - 1
     - level interrupts
   * - ``fuse_req_o``, ``fuse_addr_o``
     - out
     - 1, 5
     - fuse word request and word address
   * - ``fuse_ack_i``, ``fuse_data_i``
     - in
     - 1, 32
     - fuse acknowledge, a one-cycle pulse that carries the word
   * - ``func_req_i``, ``func_we_i``
     - in
     - per memory
     - functional request and write
   * - ``func_addr_i``, ``func_wdata_i``, ``func_bmask_i``
     - in
     - per memory
     - address, write data and bit write mask (1 writes the bit)
   * - ``func_ready_o``
     - out
     - per memory
     - the collar accepts the request in this cycle (may depend on the request)
   * - ``func_rvalid_o``, ``func_rdata_o``, ``func_err_o``
     - out
     - per memory
     - response, exactly one cycle after the transfer
   * - ``mem_men_o``, ``mem_wen_o``, ``mem_ren_o``
     - out
     - per memory
     - macro enable, write enable and read enable
   * - ``mem_addr_o``, ``mem_din_o``, ``mem_bm_o``
     - out
     - per memory
     - macro address, data in and bit write mask
   * - ``mem_dout_i``
     - in
     - per memory
     - macro data out, valid in the cycle after a read
   * - ``mem_rep_row_en_o``, ``mem_rep_row_o``
     - out
     - per memory, 2 each
     - spare row enables and the row addresses they replace
   * - ``mem_rep_io_en_o``, ``mem_rep_io_o``
     - out
     - per memory
     - spare I/O enable and the bit index it replaces

Repair outputs as the macro sees them
-------------------------------------

A macro with redundancy has two spare rows and one spare I/O. When ``mem_rep_row_en_o[k]`` is
high, every access whose row equals ``mem_rep_row_o[k]`` goes to spare row ``k`` instead of the
array row. Only the memory's own row bits are compared. Spare row 0 wins if both entries name
the same row. When ``mem_rep_io_en_o`` is high, bit ``mem_rep_io_o`` of every word, spare-row
words included, is stored in and read from the spare I/O column. An index at or above the width
replaces nothing. A spare holds no defined data until it is written (the testbench's macro models
start spares at zero).

The macro enable ``mem_men_o`` is high exactly when ``mem_wen_o`` or ``mem_ren_o`` is high, and
the two are never high together. The address, data and mask outputs carry meaning only while the
enable is high, and may change in other cycles.

Clocks and resets
-----------------

Everything except the TAP runs on ``clk_i``. The TAP state machine, its instruction register
and the shift stages of its data registers run on ``tck_i``.

All three resets are asserted asynchronously and released synchronously inside the block. Each
can be asserted alone.

``trst_ni`` alone puts the TAP in Test-Logic-Reset with IDCODE selected. A register access whose
Update-DR has completed still executes in the core exactly once, with the shifted data, and its
result is discarded.

``rst_ni`` alone resets the controller (every unit except the collars). Any run is aborted.
Verdicts, records and configuration return to their reset values. The collars keep their mode,
their repair registers and their repair-loaded flags, and functional traffic to memories in
service goes on within its wait bound throughout. A claimed memory stays claimed while the
controller is in reset and becomes dirty after it (see below). A collar with an open window
treats the reset as an abort: it drops its queued test operations, restores the window from its
shadow buffer on its own and returns the words to service.

``mem_rst_ni`` alone resets the collars, including their repair registers and repair-loaded
flags. Functional data is void afterwards and a live window is dropped without restore. The
controller ends a run that was using the collars with the aborted verdict for the memories of
the batch. Each collar holds ``func_ready_o`` low until its repair has been reloaded.

After the release of either core reset the controller resynchronizes with the collars before it
issues any test operation. Whenever the controller is out of reset and some collar has not
loaded its repair since its own reset, a boot run loads exactly those collars from the fuse box.
A boot run cut short by ``rst_ni`` is therefore simply run again. With a fuse box that
acknowledges every request within 16 cycles, ``func_ready_o`` of every collar is high within
2,048 cycles after the later of the two releases.

Inside the block a core reset input asserting alone first raises an isolation level between the
controller and the collars, and the internal reset follows it. The internal reset asserts at the
fourth rising edge of ``clk_i`` after the input falls and is released at the third edge after
the input rises. Where this document counts cycles after the release of an internal reset, the
edge that releases it is edge 0, and the ``n``-th cycle after the release is the one between
edges ``n`` and ``n + 1``. When ``rst_ni`` and ``mem_rst_ni`` are low together, as at power-up, both
internal resets assert at once.

The inputs are low together for a moment also when one rises as the other falls, and the block
may or may not take such an overlap as a power-up reset. Both outcomes are sequences described
above. Either both internal resets assert at once and each is released at the third edge after
its own input rises, or the side whose input fell runs its own isolated sequence and the other
side may run one too, as after a short pulse on its input. The overlap reaches only synchronizer
flops, so no internal reset pulses for less than a clock cycle.

No port accepts a transfer while the logic behind it is in reset. ``pready_o`` is low from the
moment ``rst_ni`` falls until the controller is out of reset, and rises within 6 cycles after
``rst_ni`` is released. A pulse on ``rst_ni`` shorter than a clock cycle is never lost, and a
pulse shorter than the isolation step still runs the whole sequence, which sets that bound. ``func_ready_o`` is low from the moment ``mem_rst_ni`` falls, and stays
low until the collar's repair has been reloaded. A TAP access started while the controller is in
reset does nothing and reports not-ready with the reset flag.

Functional port
---------------

A transfer is a cycle with ``func_req_i`` and ``func_ready_o`` both high. The response of a read
transfer comes exactly one cycle later with ``func_rvalid_o`` high. A refused transfer (read or
write) gets ``func_err_o`` high exactly one cycle later, and a refused read returns zero data.
Unrefused writes get no response.

.. list-table::
   :header-rows: 1

   * - Collar mode
     - Reads
     - Writes
     - ``func_ready_o``
   * - in service
     - macro data, or shadow data for a redirected window word
     - to the macro, or to the shadow entry with the bit mask
     - high, except the waits listed below
   * - claimed
     - refused
     - refused
     - high
   * - dirty
     - refused
     - to the macro
     - high
   * - collar reset or repair not loaded
     - none
     - none
     - low

In service with no window the collar is a multiplexer: a transfer reaches the macro in the
cycle it is accepted and read data returns from the macro in the next cycle.

A memory is claimed when it joins an offline batch. The claim takes effect at the collar
``R + 1`` cycles after ``MEM_STATUS`` first shows the memory claimed, where ``R`` is the memory's
request stages (``GEOM[m].req_stages``), and every functional transfer from that cycle on is
refused, with ``func_err_o`` one cycle later. Transfers before it are served as in service. The
test side owns the macro from the cycle the claim takes effect, or one cycle later if a functional
read was accepted in the cycle before, so a claim never waits on traffic. When the batch ends the
memory becomes dirty, because the test has overwritten it. The collar moves to dirty ``R + 1``
cycles after ``MEM_STATUS`` first shows dirty, and until then it still refuses writes. Dirty
memories accept functional writes and refuse reads until software writes ``RELEASE``, which
returns them to service from the ``R + 3``-th cycle after the APB access cycle of the write. A
``RELEASE`` that completes before ``rst_ni`` falls takes effect, unless it still waits for the
controller's view of the collars, or for a memory claimed through a controller reset to become
dirty (as described below), when ``rst_ni`` falls. A memory claimed when the controller reset
asserts becomes dirty after the controller reset, in the cycle given below. Every refused request
sets the memory's bit in ``REFUSED``, ``S + 3`` cycles after the cycle in which ``func_err_o`` is
high, where ``S`` is the memory's return stages (``GEOM[m].rsp_stages``). This holds also for a
request refused just before ``mem_rst_ni`` falls.

For example, memory 0 of the default build (``R = S = 2``) shows claimed in cycle ``t``, refuses
the transfers of cycle ``t+3`` onwards, and shows offline from cycle ``t+8``. A ``RELEASE`` of
that memory executed in cycle ``a`` shows service from ``a+2``, and the collar serves functional
reads from ``a+5``.

``MEM_STATUS`` shows each memory's state. A state that the controller sets (claimed when the
batch is formed, dirty when it ends, window) is shown one cycle after the change, and service
after ``RELEASE`` from the second cycle after the APB access cycle of the write. A state that the
collar reports is shown ``S + 3`` cycles after the collar changes: offline from ``R + S + 4``
cycles after claimed is first shown (one more after a functional read in the cycle before the
claim took effect), and service after a repair reload ``S + 3`` cycles after ``func_ready_o``
rises. This holds also when a memory is claimed again right after its last batch, so claimed is
always shown before offline. After ``mem_rst_ni`` falls, the memory shows repairing from the
fifth cycle on, whatever the controller had sent to the collar just before. After ``rst_ni`` the controller needs four cycles after the release
of its internal reset to read the collars' state, and until then ``MEM_STATUS`` shows state 0
for every memory and the boot-pending bit of ``STATUS`` is clear. A ``RELEASE`` of a dirty memory
written in those cycles takes effect as one written in the fourth. A memory that was claimed
when the controller reset asserted shows claimed from the fifth to the eighth cycle after the
release of the internal reset, and dirty from the ninth. A ``RELEASE`` of that memory written in
any cycle from the first after the release of the internal reset to the eighth waits, and takes
effect as one written in the eighth: ``MEM_STATUS`` shows dirty for one cycle and service from
the tenth, and reads are served from ``R + 3`` cycles after the eighth. A ``mem_rst_ni`` in that
time drops a waiting ``RELEASE``. A software repair of the memory written while its ``RELEASE``
waits is taken as one for a claimed memory, but it starts only after the capture that follows the
reset, when the memory is in service, so it ends refused without the repair interrupt. Where more than one row applies,
the first one in the table is shown.

.. list-table::
   :header-rows: 1

   * - State
     - Shown while
   * - 2 offline
     - the memory is in the running batch and its test side owns the macro, until the batch ends
   * - 1 claimed
     - the memory is in the running batch and the test side does not own the macro yet
   * - 3 window
     - the in-field walk is on the memory
   * - 1 claimed
     - the collar is claimed outside a batch, from the fifth to the eighth cycle after the
       release of the controller's internal reset
   * - 5 dirty
     - the memory's batch has ended and software has not written ``RELEASE`` for it
   * - 4 repairing
     - the memory is in service and its collar has no repair loaded, from ``mem_rst_ni`` until a
       boot run has reloaded it
   * - 0 service
     - otherwise

In service with a live window, ``func_ready_o`` can be low in three cases:

- the request addresses a word whose save read has been issued and whose data has not yet
  arrived (one cycle, because the shadow buffer sits in the collar),
- the collar takes one cycle for a test-side operation that functional requests have blocked for
  two consecutive cycles (see the window protocol),
- the collar is in reset or has no repair loaded.

No functional request to a memory in service waits more than four cycles.

Test operations
---------------

Address map
~~~~~~~~~~~

The engine steps a linear index. Column-fast addressing uses the index as the physical address.
Row-fast addressing rotates it so that the row changes fastest. With ``A`` address bits and ``C``
column bits, the row-fast address is ``{index[A-C-1:0], index[A-1:A-C]}``. A batch shares one
index sequence sized for its largest memory, and a collar drops every index at or above its own
word count.

Data backgrounds
~~~~~~~~~~~~~~~~

Bit ``i`` of the background word at row ``r`` and column ``c`` is:

.. list-table::
   :header-rows: 1

   * - Background
     - Code
     - Bit ``i``
   * - solid
     - 0
     - 0
   * - checkerboard
     - 1
     - ``r[0] ^ c[0] ^ i[0]``
   * - row stripes
     - 2
     - ``r[0]``
   * - column stripes
     - 3
     - ``c[0] ^ i[0]``

A ``w0`` or ``r0`` writes or expects the background, and ``w1`` or ``r1`` its complement.

Microcode
~~~~~~~~~

One 13-bit microcode word describes one March element.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - order
     - 0 ascending, 1 descending, 2 either (3 is treated as ascending)
   * - 3:2
     - count
     - number of operations minus one (1 to 4 operations)
   * - 4
     - last
     - last element of the algorithm
   * - 5 + 2k
     - kind of slot ``k``
     - 0 write, 1 read
   * - 6 + 2k
     - polarity of slot ``k``
     - 0 for the background, 1 for its complement

An element runs its slots 0 to count on one index before it moves to the next index. Either-order
elements run ascending when ``ALG.either_down`` is 0 and descending otherwise. The algorithm ends
after the element whose last bit is set, or after element 15. Elements are numbered by their
microcode address, and operations by their slot number (the step).

The ROM holds March C- exactly as the March algorithm article gives it in its Section 3,
``{⇕(w0); ⇑(r0,w1); ⇑(r1,w0); ⇓(r0,w1); ⇓(r1,w0); ⇕(r0)}``:

.. list-table::
   :header-rows: 1

   * - Element
     - Notation
     - Word
   * - 0
     - ⇕(w0)
     - ``0x0002``
   * - 1
     - ⇑(r0,w1)
     - ``0x0124``
   * - 2
     - ⇑(r1,w0)
     - ``0x0064``
   * - 3
     - ⇓(r0,w1)
     - ``0x0125``
   * - 4
     - ⇓(r1,w0)
     - ``0x0065``
   * - 5
     - ⇕(r0)
     - ``0x0032``

The "MBIST test principles, Part 1" primer (Section 2.2) writes the first element as ascending
and the last as descending. We follow the March algorithm article and leave both to the
either-order bit. A second ROM program, the retention pass, is ``{⇕(w0); ⇕(r0); ⇕(w1); ⇕(r1)}``.
Before each of its read elements the engine stops, waits until every write has executed, and
then pauses for ``RET_DELAY`` cycles. RAM programs never pause. A production run with the
retention option runs the retention pass on each batch after the selected algorithm, and
``ALG.select = 3`` runs the retention pass alone. The retention option adds nothing to such a run, so the pass runs once per batch.

The microcode RAM has two banks of 16 words. ``ALG.select`` picks the ROM (0), RAM bank 0 (1),
RAM bank 1 (2) or the retention pass (3).

Runs
----

Run types and arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Started by
     - Effect
   * - boot
     - hardware, whenever a collar has no repair loaded
     - loads repair from the fuse box into those collars
   * - production
     - ``CMD`` with run 1
     - offline, destructive test of a group, optionally with BIRA, fail logging, retention and
       MISR
   * - in-field
     - ``CMD`` with run 2
     - window walk over the in-field group's memories, one memory at a time

An in-field run takes only the fail logging bit of ``CMD``. With it, every failing window
compare enters the fail FIFO as in a production run, and the engine holds window reads while the
FIFO is full. An in-field start leaves the FIFO as it is. The BIRA, retention and MISR bits apply
to production runs only.

One run executes at a time. One request per type can be pending, and a second start of a pending
type is refused. When the block is idle, boot goes first, then production, then in-field.

Batches and the power budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every memory has a group number and a power weight. A production run for group ``g`` takes the
group's untested memories in index order into a batch while the sum of their weights stays within
the budget, and stops at the first memory that does not fit. A memory whose weight alone exceeds
the budget is not tested and gets the skipped verdict. With fail logging on, every batch holds
one memory. A batch runs the whole algorithm in lockstep, so the batch takes as long as its
largest memory. The sum of the weights of memories that have test operations in flight never
exceeds the active budget.

Verdicts
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Verdict
     - Meaning
   * - 0
     - none
     - not tested since reset or since its group's run started
   * - 1
     - pass
     - no compare failed (and in MISR mode with checking, the signature matched)
   * - 2
     - fail
     - at least one compare failed, or the signature did not match
   * - 3
     - skipped
     - its weight alone exceeds the budget
   * - 4
     - cancelled
     - taken out of its batch by a power or group commit
   * - 5
     - aborted
     - its batch was aborted, or ``mem_rst_ni`` asserted during it

Abort
~~~~~

``CMD.abort`` ends the active run at its next safe point. Offline, no operation reaches a macro later
than ``R + 3`` cycles after the APB access cycle of the abort, the operations already issued
complete, and the batch's memories get the aborted verdict.
In-field, the engine skips the window's remaining test operations (operations already in the
collar's test queue, at most eight, still execute) and closes the window, so an
abort never waits on a full fail FIFO. An abort with no run active clears the pending requests.
The done interrupt is raised at the end of every production or in-field run, aborted or not.

Response analysis and diagnosis
-------------------------------

Each returning word is compared bit by bit with the expected word, and the fail mask is their
XOR within the word width. The first failing compare of each memory in a run is kept as its
first-fail record: physical address, expected word, actual word, element and step. The first
failing memory of the run, over all its batches, is kept too. The first failing memory is the one
that fails on the earliest operation issued, the lowest index winning among memories that fail on
the same operation.
With the retention option the records and the signature cover both the selected algorithm and
the retention pass of each batch. Fails of the retention pass report the retention program's
own element numbers (1 for its r0 element, 3 for its r1 element) with the retention bit set in
``FF_INFO`` and in the fail FIFO entry, so they cannot be mistaken for elements 1 and 3 of the
selected algorithm.

With fail logging on, every failing compare also enters the fail FIFO (16 entries): memory,
physical address, element, step and fail mask. The FIFO keeps its entries across the run's
batches, and software pops it through ``FIFO_POP``. The engine issues a read only while the
FIFO's free entries exceed the reads in flight, so no fail is ever lost. When the FIFO fills,
the engine stops and resumes at exactly the operation it stopped at once software pops, also
when the FIFO fills on the last address of an element.

A production start with fail logging empties the FIFO. If no production or in-field run is
active in the cycle of its ``CMD`` access, the FIFO is emptied in that cycle and stays empty
until a production or in-field run starts, so no ``FIFO_POP`` read after the access returns an
entry of an earlier run. A start that has to wait for an active production or in-field run
leaves that run's entries to software until the new run starts, and the FIFO is emptied in the
new run's first cycle. A ``FIFO_POP`` read in a cycle in which the FIFO is emptied returns zero
and pops nothing, and a fail compared in that cycle is not logged.

In MISR mode reads are not compared. Each returned word ``d`` updates a ``W``-bit signature
``S``, cleared at the run start: ``S' = ({S[W-2:0], 0} ^ (S[W-1] ? 0x1B : 0) ^ d)`` within ``W``
bits. With checking on, a signature that differs from the memory's ``MISR_EXP`` at the end of
the run gives the fail verdict.

Redundancy analysis
-------------------

A production run with BIRA disables the repair outputs of each batch's memories from the claim
to the end of the batch, so the analysis sees every original fault, including those that the old repair
covered. Each batch is analysed once its last compare has been made, which with the retention
option is after the retention pass.

The analysis works per memory and sorts the fails as the compares arrive. A row becomes a
must-repair row when a word of it fails on two or more bits, or when it has a table entry on one
bit and then fails on another, in the same word or in a different one. Either way two distinct
bits have failed in the row, and the spare I/O covers one bit only. Any other single-bit fail
that no must-repair row, spare I/O or entry covers yet becomes a new (row, bit) entry of a table
with four entries. The exception is a third row on a bit that already has two entries, which
makes that bit need the spare I/O. The bit's entries are then removed, as is the entry of a row
that becomes a must-repair row, so every entry is a row that has failed on one bit only and no
bit has more than two entries. Covered fails are dropped, so a cell that fails in several
elements takes no more room than one that fails once.

Every must-repair row and the bit that needs the spare I/O belong to every repair of the memory.
Of the entries, the spare I/O can cover the two of one bit at most, and every other entry needs a
spare row of its own, so a repairable memory never holds more than four entries. The fails seen
at any point of the run are part of the final map and are repaired with it, so this holds at
every point. A fifth entry is recorded as a table overflow, and the memory is unrepairable.
Once a memory is unrepairable for another reason, the overflow bit is free. So is a memory with a third
must-repair row or with a second bit that needs the spare I/O. The verdict therefore does not
depend on the order in which the fails arrive or on how often a cell fails.

At the end of the batch the spare I/O candidates are tried in order: the bit that needs it if
any, else none, then each bit of the table in table order. The table has four slots, a new entry takes the
lowest free slot, and table order is slot order. For each candidate the must-repair
rows and the rows of the entries on other bits are counted, and the first candidate that leaves
at most two rows is taken. The memory is repairable if one is found.

For example, rows 7 and 40 fail on four bits each, one bit in each of their four words, and
row 90 fails on bit 5 once. Rows 7 and 40 become must-repair rows at their second failing bit,
their first entries are removed, and the table ends with the entry (90, 5) alone. No spare I/O
leaves three rows, and bit 5 leaves two, so the repair is rows 7 and 40 and I/O 5.

For every repairable memory of the batch the whole repair register, both row entries and the I/O
entry, is then replaced with the assignment found. The batch's new repairs are loaded together in
one pass of the repair chain, and no other collar changes. A memory without fails is repairable
with an empty assignment, so a repair it no longer needs is cleared. An unrepairable memory keeps
its old repair and raises the repair interrupt. The batch ends, and its memories become dirty,
only once the load is complete. ``REPAIR_W0`` and ``REPAIR_W1`` then show the new repair for fuse
programming. The macro sees it when the batch ends and its repair outputs are enabled again.

The verdict still comes from the compares alone. A memory that failed keeps the fail verdict
after its repair has been loaded, and a second run shows whether the repair works.

``MEM_STATUS`` shows the result of the selected memory's last BIRA run (analysed, repairable and
table overflow). A BIRA run clears these bits for the memories of its group when it starts. It
sets them for a batch once the batch's repair is loaded, or once the batch is analysed when no
memory of it is repairable. Runs without BIRA leave the bits unchanged.

An abort during the analysis lets the analysis finish, drops its result and loads nothing, so the
batch keeps its old repair and its analysed bits stay clear. A load that has been requested
always completes, and an abort then only gives the batch the aborted verdict. A collar reset
during the load cancels it, and the boot run then restores the fuse repair. A controller reset
leaves every collar with the repair it had. MISR mode makes no compares, so a run with both BIRA
and MISR analyses nothing, loads nothing and leaves the BIRA bits unchanged. Its repair outputs
are still disabled during each batch.

The analysis takes a few cycles per memory, and the load shifts 33 bits per memory of the build,
so each batch of a BIRA run ends up to a few hundred cycles later than it would without BIRA. A
run without BIRA takes no extra cycle.

The target is measured on random fail maps of a 4,096-word, 32-bit memory with 4 words per row,
drawn at fixed seeds from the classes below. The classes take turns in a fixed rotation of eleven
maps, in which whole columns have one place and every other class two. Each failing word is read
one to three times in random order among passing reads, and a read can show part of the word's
failing bits, as the elements of a March test do. A map with more than 256 failing words has one
read per word. Between a third and a half of the maps must be
unrepairable, and at least a tenth must hold more than four distinct failing (row, bit) pairs.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Fails of one map
   * - Single cells
     - 1 to 8 single-bit fails, at uniform cells or, in half of the maps, within three rows and
       three bits
   * - Multi-bit words
     - 1 to 3 words with 2 to 4 failing bits each, adjacent or anywhere in the word, and in half
       of the maps 1 or 2 single cells
   * - Row bits
     - 1 to 3 rows, each failing on 2 to 6 distinct bits, one bit a word over the row's words in
       turn, and in half of the maps 1 or 2 single cells
   * - Partial column
     - one bit failing in 1 to 64 words, consecutive or spread, in half of the maps a second bit in
       1 to 12 words, and in half of the maps 1 or 2 single cells
   * - Whole column
     - one bit failing in every word, in half of the maps 1 to 4 single cells, and in a third of
       them a second bit in 1 to 8 words
   * - Mixed
     - 2 to 4 parts, each with equal odds one of: 1 to 3 single cells, a multi-bit word, a row
       failing on 2 to 4 bits, a partial column of 1 to 16 words, and a fifth kind that is a whole
       column one time in four and one single cell otherwise

The verdict must match an exhaustive search over every choice of at most two rows and at most one
I/O, and a repairable verdict must come with an assignment that covers every fail, on at least
99.5% of 20,000 maps.

Repair
------

Repair register and fuse record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each collar holds a repair register with two row entries (enable, row) and one I/O entry
(enable, bit index). The fuse box stores one record per memory, word ``2m`` and word ``2m+1``:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 11:0
     - row of entry 0
   * - 0
     - 12
     - entry 0 enable
   * - 0
     - 24:13
     - row of entry 1
   * - 0
     - 25
     - entry 1 enable
   * - 0
     - 31:26
     - spare I/O bit index
   * - 1
     - 0
     - spare I/O enable
   * - 1
     - 23:1
     - zero
   * - 1
     - 31:24
     - parity, the XOR of the other seven bytes of the record

A record whose parity does not match, or whose zero field is not zero, is bad: that memory gets
no repair and its bit in ``FUSE_ERR`` is set. An all-zero record is a valid record without
repair. A row at or above the memory's row count is loaded as it stands: ``REPAIR_W0`` shows all 12
bits, and ``mem_rep_row_o`` carries the memory's own row bits. ``REPAIR_W0`` and ``REPAIR_W1`` show the selected memory's repair register in this
format, ready for fuse programming. The controller keeps an image of every collar's register,
which each chain operation refreshes. After a controller reset the image is empty, and it fills
while the controller captures and rotates the chain during resynchronization, so a read in those
few hundred cycles can show part of a record. The capture ends before any run or software repair
starts. When a boot run is due at that point, its own rotation refreshes the
image. From then on the two registers always show what the collar holds. A memory whose repair
is not loaded (from ``mem_rst_ni`` until its boot load) holds no repair and reads zero in both.

A software repair of a claimed or dirty memory changes the macro's repair outputs four cycles
before ``STATUS[13:12]`` shows done. A boot load changes them in the cycle ``func_ready_o``
rises.

The fuse box interface is a request held high with a stable word address until a one-cycle
acknowledge carries the data. The request then drops for at least one cycle. A request stays
high with its address until its acknowledge through every reset of ``rst_ni`` or ``mem_rst_ni``,
also when the two follow each other closely, as long as the two inputs are never low together.
After a controller reset the controller raises no request of its own until an acknowledge still
owed to an earlier request has come, and it takes that acknowledge as no word. Through
``mem_rst_ni`` alone the controller takes the acknowledge as the answer to its request, and the
boot run that the collar reset has cut short reads its remaining words, loads no collar and runs
again. A fuse box that leaves a reset of its own with the request high takes it as a new request.
Both inputs low together, even for a moment as one rises while the other falls, may drop a
request in flight. The fuse box must then send no acknowledge for it, so it must either abandon a
request that falls before its acknowledge or be reset whenever both reset inputs are low
together.

Software repair
~~~~~~~~~~~~~~~

``SW_REPAIR`` writes one entry of one memory's repair register. For a memory that is claimed or
dirty any entry can be written. If a run is testing that memory, the change waits until its batch
has ended, so a remap never appears in the middle of an element. Such a change moves no data, so
the rows it remaps hold no defined data afterwards, and software rewrites them once ``STATUS``
shows done. A ``RELEASE`` write that names the memory of a busy software repair is refused with
``pslverr_o``.

For a memory in service only a new row repair in a free entry (target 3, "any free row") is
accepted. Target 3 always enables the entry it takes, whatever the enable bit holds. Rewriting or
clearing an enabled entry, and any spare I/O change, are refused for a memory in service. The
free entry is chosen from the collar's own register, read by a chain capture, entry 0 before
entry 1. A request for a free row when both entries are enabled is refused and raises the repair
interrupt.

The ``SW_REPAIR`` write itself completes without an error, and the outcome of the request shows
in ``STATUS[13:12]``. Only a write while a request is still busy is refused with ``pslverr_o``,
and it leaves the code alone. A memory in reset or without its repair loaded refuses the
request, and so does a ``mem_rst_ni`` that arrives while the request is still busy. A request
written in the first cycles after ``rst_ni``, before the controller has read the collars' state,
shows busy until it has, and is then taken or refused by the same rules. A request
that enables a row entry (targets 0 and 1 with the enable bit, and target 3) with a row at or
above the memory's row count is refused without the repair interrupt, on every path.

.. list-table::
   :header-rows: 1

   * - Code
     - Meaning
     - Set when
   * - 0 idle
     - no request since the controller reset
     - the controller reset
   * - 1 busy
     - a request has been taken and has not ended
     - the request is taken
   * - 2 done
     - the last request changed the repair register
     - the update, for a claimed or dirty memory, or the restore of the row's words, for a memory
       in service
   * - 3 refused
     - the last request ended without a change
     - the write, for a request that cannot be taken (for example a target other than 3 for a
       memory in service), or the end of a taken request that found no free entry, a row already
       in a spare, a collar reset, or a power commit that put the memory over the budget before
       its repair window

A code stays until the next request is taken, so software can poll for busy to clear. Only the
controller reset returns it to idle.

A row repair of a memory in service is applied through a repair window, because the spare row
holds no data yet. The collar saves the row's words (``2**col_bits`` consecutive words starting
at the row's first word) into its shadow buffer, so they are redirected, the repair register
changes while they are redirected, and a close restores their data, which now lands in the spare
row. Functional traffic goes on throughout under the window rules below. The request is busy
until the close has restored every word of the row. The free entry is taken at the update, from
the register as it is then, because a soft repair may have taken a spare since the request was
written. If no entry is free at that point, or an enabled entry already names the row, the
register is left alone and the close still restores the words. The request is then refused once
the close is done, and only the case without a free entry raises the repair interrupt. A
software repair does not depend on ``SOFT_REPAIR``.

``rst_ni`` alone drops a busy software repair without an outcome, and ``STATUS`` then shows no
request. The collar's register holds either the old or the new entry, because an update is
applied whole or not at all, and ``REPAIR_W0`` and ``REPAIR_W1`` show which once the image has
been refreshed after the reset. A repair window that was open is restored by the collar on its
own, into the row's place under the register as it is then. If the new entry was written, the
row's data therefore lands in the spare row, and every functional read of the row still returns
the last functional write.

A repair window counts under the power budget with the memory's weight. A request for a memory
whose weight alone exceeds the active budget is refused, when it is written or when a power
commit puts the memory over the budget before its repair window has started. With no run active,
a power commit waits until the repair window has ended.

The repair window needs the test bus, so it starts at a point where no test operation is being
issued:

.. list-table::
   :header-rows: 1

   * - Activity at the point that serves the request
     - When the repair window runs
   * - no run
     - at once
   * - production run
     - after the current batch has ended, before the next batch is claimed
   * - in-field walk on another memory
     - at the walk's next window boundary (after the fence and the window's compares, before the
       slide or close), after which the walk goes on with its slide or close
   * - in-field walk on the same memory, row outside the live window
     - at the walk's next window boundary. The walk closes its window instead of sliding, runs
       the repair window, and opens a fresh window at the next base
   * - in-field walk on the same memory, row inside the live window
     - no repair window. At the walk's next window boundary the register changes while the
       row is still redirected by the live window, and the walk's slide or close writes the
       row's data into the spare row. The request is done once those words are restored

The last case is a soft repair of a word inside the live window. The window's elements are not
run again for a software repair, and its compares keep counting toward the memory's verdict. A
row is inside the live window when its words lie between the window's base and base+7. If a
slide follows, a row among the four leaving words is restored by that slide, and a row among the
four staying words by the next slide or by the close. For example, with two column bits and the
window at base 0x40, a request for row 0x11 (words 0x44 to 0x47) is done after the slide to base
0x48, not after the slide to 0x44. The case is decided at the window boundary that serves the
request, not when the request arrives, so a row that a slide has already restored counts as
outside the window. A window boundary serves the window's own soft repair first, then the
software request. A walk that is being aborted serves no new software request, which then runs
once the walk has ended, as does a request that arrives after the walk's last boundary. A
request whose register change was already made inside the live window is done by the slide or
close that restores its row, also when the walk is aborted, and is not served a second time.

In-field windows
----------------

An in-field run walks the in-field group's memories one at a time in index order, skipping a
memory whose weight alone exceeds the budget. A member that is not in service when the walk
reaches it (claimed or dirty) is passed over and keeps the none verdict, so no window is ever
open on a memory out of service. It always uses column-fast addressing. For a memory
of ``n`` words it tests windows of eight consecutive words at bases 0, 4, 8 and so on up to
``n-8``, so consecutive windows overlap by half and coupling across a window edge is exercised.

The engine sends window commands in the collar's in-order test queue: open (save words base to
base+7), slide (restore the four leaving words, then save the four entering words) and close
(restore all). Each window runs the active algorithm's elements on its eight words and ends with
a fence, whose beat comes back once everything before it has reached the macro. The slide or
close is sent only after the fence beat and the compares of all the window's reads have come
back.

Each window word has its own state. It is redirected from the cycle its save read is issued. A
functional access to it waits while the save data is in flight, and afterwards the shadow entry
is the master copy: reads return it and writes update it with their bit mask. The word returns
to service in the cycle its restore write is issued, and later accesses reach the macro behind
that write. Test operations only reach redirected words. Save, restore and test operations use
the macro only in a cycle with no functional request at the collar. When functional requests
have blocked a pending test-side operation for two consecutive cycles, the collar holds
``func_ready_o`` low for one cycle and issues that operation.

A functional write to a window word is never lost. A write accepted before the word's save read
is issued reaches the macro and is saved with the word. A write accepted after it updates the
shadow entry once the save data has arrived, and the restore carries it. Faulty cells act on the save read and the restore write as on any
macro access, and never on the shadow entry. So a redirected word reads back exactly what was
written to it, and after a soft repair the spare row receives the shadow entry as it stands at
the restore. For example, a word on a cell stuck at 1 that is written with 0 before its save is
saved with the 1, and the spare row then holds the 1 until the word is written again. Written
with 0 after its save, the same word reads 0 while redirected and keeps the 0 in the spare.

Soft repair
~~~~~~~~~~~

With soft repair enabled for the window (``SOFT_REPAIR`` applies at each window boundary), a
window whose compares failed is repaired before it slides or closes. Its failing rows (the rows
of the failing compares' physical addresses) are still redirected, because the slide or close
waits for the window's fence and compares. The rows are handled in ascending order. For each
one the repair controller captures the chain, takes the lowest free row entry of that collar's
own register, and updates that collar's register alone while the row is redirected. A row that
an enabled entry already names, or that finds no free entry, is answered from the controller's
image of the register within a few cycles and without a chain operation. Fuse-loaded
and earlier soft repairs therefore stay, because the collar's register is the only record of
which spares are in use. Once every failing row has been handled, and if at least one spare was
taken, the window's elements are run once more on the same eight words (the rerun). The slide or
close that follows writes each repaired row's functional data from the shadow buffer into its
spare row.

A window has at most four rows, so it can take both spares. A failing row that an enabled entry
already names (a fail in a spare row), a failing row with no free entry left, and any fail in the
rerun each raise the repair interrupt and set the memory's soft-repair-exhausted bit in
``MEM_STATUS``. Nothing already repaired changes, no spare is taken after a rerun, and the walk
goes on with the next window. A memory that had any failing compare keeps the fail verdict, even
when its rows were repaired and the rerun passed. ``MEM_STATUS`` shows whether a spare was taken
(soft repaired) and whether one was missing or failed (exhausted) in the memory's last in-field
run. Both bits of the in-field group's memories clear when the run starts. ``REPAIR_W0`` and
``REPAIR_W1`` show the register after the repair.

A window uses the ``SOFT_REPAIR`` value, algorithm, background and direction that were active
when it opened or slid into place, and so does its rerun. At a window boundary the algorithm and
window groups move to the active copy only once the window's repair and rerun are done, so the
microcode bank of the rerun stays protected from writes, and new values apply from the next
window.
An abort that arrives during the repair lets the update in progress complete. The remaining
failing rows then get no spare, the rerun is skipped and the window closes.

The repair changes a memory's mapping only for rows whose words are redirected, so every
functional read of a repaired row returns the last functional write, and the functional wait
bound holds through the capture, the chain rotation and the update. An in-field run with
``ALG.select = 3`` runs the retention program's four elements on each window without their
pauses, since a window's words cannot be held out of service for a retention delay.

The window protocol was model-checked before the collar's window logic was written (``make
model``, described in the verification document, section "Window protocol models"). Writing the models settled these rules, and the
first four were each forced by a counterexample:

- A restore of a word, whether from a slide or close or from the collar's own restore after
  ``rst_ni``, issues only once that word's save data is in the shadow buffer.
- Either core reset clears the collar's test queue and the request and return stage registers,
  so no operation, beat or credit outlives it. On ``mem_rst_ni`` the controller ends the run at
  once and issues nothing until both resets are released, every collar is test-idle and its
  repair is loaded. The credit counts then restart at the queue depth.
- An abort during a soft repair waits until the spare-row update has been applied, and only then
  closes the window.
- A spare-row update from a soft repair reaches only a collar whose repair-loaded flag is set.
  An update for a collar that went through ``mem_rst_ni`` after the chain capture is dropped.
- The rerun after a soft repair starts once the update has been applied. A boot load waits for a
  soft update in progress.
- Test operations may reach a word whose save data is still in flight, because the macro returns
  reads in order.
- A fence uses no macro access, so it leaves the queue even in a cycle with a functional request.
- The steal counter counts a cycle only when the head operation could issue and a functional
  request blocked it. A restore waiting for save data does not count.
- A slide restores the leaving words in ascending order and then saves the entering words. The
  collar's own restore also runs in ascending order.
- A functional write to a redirected word updates only the shadow entry.

A memory's in-field verdict is fail if any compare in any of its windows failed. The in-field
group's verdicts are cleared when the run starts, and each memory's group and weight are read
from the active configuration when the walk reaches it. The algorithm, background, direction and
soft-repair groups apply at each window boundary. A power commit is applied with no window open:
the walk closes the current window after its fence, applies the new values, and opens a fresh
window at the next base if the memory still fits, or gives the memory the cancelled verdict. An
abort fences and closes the open window, and memories not yet reached keep the none verdict. Faults whose
effect in an in-field run depends on how functional and test operations interleave (coupling
across a window edge) are used only in offline tests.

Configuration changes in operation
----------------------------------

Software writes a shadow copy of every configuration field. Writing ``CMD.commit`` marks each
field group whose shadow differs from its active copy as pending, and the group moves to the
active copy at its boundary. While a group is pending, writes to its shadow registers are
refused with ``pslverr_o``, and while the algorithm group is pending, writes to the microcode RAM
are refused too. A commit with no run active applies at once.
An algorithm, run or window group still pending when a run ends moves to the active copy then.

.. list-table::
   :header-rows: 1

   * - Group
     - Registers
     - Boundary
   * - power
     - ``BUDGET``, ``MEM_CFG`` (weights and groups)
     - next element boundary of an offline batch, next window in-field. The engine stops issuing
       and waits until every issued operation has executed, then the new values apply. A batch
       member that has left the group, or no longer fits in index order, stops with the
       cancelled verdict.
   * - algorithm
     - ``ALG``
     - next run start offline, next window in-field
   * - run
     - ``MODE``, ``RET_DELAY``
     - next run start
   * - window
     - ``SOFT_REPAIR``
     - next window

Writes to the microcode RAM bank that the active ``ALG.select`` names are refused while a run is
active. A repair written by software applies as described under Software repair.

Registers
---------

All registers are 32 bits wide and word aligned. Unlisted addresses, writes to read-only
registers and refused writes complete with ``pslverr_o`` high and change nothing. Reads of
write-only registers return zero. ``pstrb_i`` selects the bytes written in read-write registers.
A write to ``CMD``, ``RELEASE``, ``SW_REPAIR`` or a microcode word with ``pstrb_i`` other than
``0xF`` is refused. ``pprot_i`` is ignored. The APB slave answers with no wait state outside
reset.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x4F4C0100``
     - [31:16] block identifier ``0x4F4C``, [15:8] major version, [7:0] minor version (1.0)
   * - 0x004
     - ``CMD``
     - WO
     - 0
     - [1:0] run (1 production, 2 in-field), [7:4] group for production, [8] BIRA, [9] fail
       logging, [10] retention, [11] MISR, [12] MISR check, [16] abort, [24] commit
   * - 0x008
     - ``STATUS``
     - RO
     - ``0x00010000``
     - [0] run active, [2:1] active run type, [3] boot pending, [4] production pending, [5]
       in-field pending, [8] power pending, [9] algorithm pending, [10] run pending, [11] window
       pending, [13:12] software repair status, [16] fail FIFO empty, [21:17] fail FIFO count,
       [24] first failing memory valid, [31:28] first failing memory
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] done, [1] fail, [2] repair exhausted
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [2:0] enables, same layout
   * - 0x014
     - ``BUDGET``
     - RW, power
     - ``0xFF``
     - [7:0] power budget
   * - 0x018
     - ``ALG``
     - RW, algorithm
     - 0
     - [1:0] select, [3:2] background, [4] either_down
   * - 0x01C
     - ``MODE``
     - RW, run
     - 0
     - [0] address mode (0 column-fast, 1 row-fast), [7:4] in-field group
   * - 0x020
     - ``SOFT_REPAIR``
     - RW, window
     - 0
     - [0] soft repair enable
   * - 0x024
     - ``RET_DELAY``
     - RW, run
     - 0
     - [31:0] retention pause in cycles
   * - 0x028
     - ``MEM_SEL``
     - RW
     - 0
     - [3:0] memory shown at 0x100 to 0x12C
   * - 0x02C
     - ``RELEASE``
     - WO
     - 0
     - [15:0] 1 returns a dirty memory to service
   * - 0x030
     - ``REFUSED``
     - W1C
     - 0
     - [15:0] a functional request to the memory was refused
   * - 0x034
     - ``VERDICT_LO``
     - RO
     - 0
     - verdict of memory ``m`` (0 to 7) in bits [4m+2:4m]
   * - 0x038
     - ``VERDICT_HI``
     - RO
     - 0
     - verdict of memory ``m`` (8 to 15) in bits [4(m-8)+2:4(m-8)]
   * - 0x03C
     - ``FIFO_POP``
     - RO, pops
     - 0
     - reading pops the oldest entry: [12:0] address, [16:13] element, [18:17] step, [19]
       retention pass, [23:20] memory, [31] valid. An empty FIFO reads zero and pops nothing.
   * - 0x040
     - ``FIFO_MASK_LO``
     - RO
     - 0
     - fail mask [31:0] of the entry last popped
   * - 0x044
     - ``FIFO_MASK_HI``
     - RO
     - 0
     - fail mask [63:32] of the entry last popped
   * - 0x048
     - ``FUSE_ERR``
     - RO
     - 0
     - [15:0] the memory's fuse record was bad at its last boot
   * - 0x04C
     - ``SW_REPAIR``
     - WO
     - 0
     - [3:0] memory, [5:4] target (0 row entry 0, 1 row entry 1, 2 spare I/O, 3 any free row),
       [6] enable, [19:8] row or, for the I/O, bit index in [13:8]. Refused while a software
       repair is busy.
   * - 0x080 + 4m
     - ``MEM_CFG[m]``
     - RW, power
     - 0
     - [3:0] power weight, [11:8] group
   * - 0x100
     - ``MEM_STATUS``
     - RO
     - 0
     - selected memory: [2:0] verdict, [6:4] state (0 service, 1 claimed, 2 offline, 3 window,
       4 repairing, 5 dirty), [9] fuse error, [10] signature matches ``MISR_EXP``, [11] analysed
       in its last BIRA run, [12] repairable, [13] table overflow, [14] soft repaired in its last
       in-field run, [15] soft repair exhausted in its last in-field run
   * - 0x104
     - ``FF_INFO``
     - RO
     - 0
     - first-fail record: [12:0] address, [19:16] element, [21:20] step, [22] retention pass,
       [31] valid
   * - 0x108, 0x10C
     - ``FF_EXP_LO``, ``FF_EXP_HI``
     - RO
     - 0
     - expected word of the first fail
   * - 0x110, 0x114
     - ``FF_ACT_LO``, ``FF_ACT_HI``
     - RO
     - 0
     - actual word of the first fail
   * - 0x118, 0x11C
     - ``MISR_LO``, ``MISR_HI``
     - RO
     - 0
     - signature
   * - 0x120, 0x124
     - ``MISR_EXP_LO``, ``MISR_EXP_HI``
     - RW
     - 0
     - expected signature, read at the end of the run
   * - 0x128, 0x12C
     - ``REPAIR_W0``, ``REPAIR_W1``
     - RO
     - 0
     - repair last written to the memory, in fuse record format
   * - 0x200 + 4e
     - ``UCODE0[e]``
     - RW
     - 0
     - microcode RAM bank 0, element ``e`` (0 to 15), bits [12:0]
   * - 0x240 + 4e
     - ``UCODE1[e]``
     - RW
     - 0
     - microcode RAM bank 1

A ``CMD`` write is handled in this order: commit, abort, start. A start of a run type that is
already pending and a run value of 3 are refused with ``pslverr_o``. A start beside a commit runs
with the committed values. ``sw/ol_regs.h`` gives every address and field for software.

Register accesses from APB and from the TAP reach the same register file, one access per cycle.
When both arrive in the same cycle the APB access goes first and the TAP access takes the next
free cycle. An APB transfer leaves at least its setup cycle free, so a TAP access never waits
more than one cycle.

Interrupts
----------

Each interrupt output is its ``IRQ_STATUS`` bit AND its ``IRQ_ENABLE`` bit. The status bits are
set by events and cleared by writing one. An event in the same cycle as the write that clears its
bit, in ``IRQ_STATUS`` or ``REFUSED``, leaves the bit set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - done
     - a production or in-field run ended, normally or by abort
   * - fail
     - a production or in-field run ended with a fail verdict
   * - repair exhausted
     - a free spare row was needed and none was left, a window failed in a row that an enabled
       entry already names (a fail in a spare row), a soft-repaired window failed again, or BIRA
       found a memory unrepairable

JTAG
----

The TAP follows IEEE 1149.1 with a 4-bit instruction register. Capture-IR loads ``0101``.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Code
     - Data register
   * - IDCODE
     - ``0001``
     - 32-bit IDCODE, selected in Test-Logic-Reset
   * - ACCESS
     - ``1000``
     - 46-bit register access word
   * - BYPASS
     - ``1111`` and every other code
     - one-bit bypass

The IDCODE is ``{version 0x1 (the major version), part 0xB15 followed by 2'b00 and strap_i, manufacturer 11'h000,
1}``. The SoC integrator replaces the manufacturer field with its own JEDEC code.

The access word is shifted least significant bit first: [31:0] write data, [43:32] register
address, [44] write, [45] valid. Update-DR of a word with valid set starts one register access,
handed to the core through a four-phase request and acknowledge with the data held stable. A word
with valid clear starts nothing, so a host can poll. Capture-DR loads: [31:0] read data of the
last completed access, [32] ready (the last access has completed), [33] overrun (an Update-DR
with valid set arrived while an access was in flight and was dropped, cleared by this capture),
[34] error (the last access was refused), [35] the controller is in reset, [45:36] zero. Bits
[31:0] and [34] count only while [32] is set, and after a TAP or controller reset they are
undefined until an access completes.

At TCK up to 16 MHz with ``clk_i`` at 64 MHz, the result of an access is ready at a Capture-DR
that follows its Update-DR after at least 4 TCK cycles in Run-Test/Idle.

Four instances share one JTAG chain by connecting each TDO to the next TDI, each with its own
strap value.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Measured between
   * - Offline March C- on memory 0 (4,096 words, two stages each way) within 10n + 64 = 41,024
       cycles
     - the APB access cycle of the ``CMD`` start write and the first cycle ``irq_done_o`` is high,
       the memory alone in its group, repair loaded and the block idle
   * - A mixed batch within 10 times its largest word count plus 64 cycles
     - the same events
   * - In-field March C- over the same memory within 220,000 cycles, under 50% random functional
       load, and no functional request waiting more than four cycles
     - the same events. Load: in each cycle a request with probability 0.5, half reads and half
       writes, at uniform addresses. The wait of a request is the number of cycles it is held
       with ``func_ready_o`` low.
   * - BIRA verdict and covering assignment agree with exhaustive search on at least 99.5% of
       20,000 random fail maps
     - the fail-map distribution given under Redundancy analysis
