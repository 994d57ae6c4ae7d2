Olivenite-MBIST verification
============================

We verify ``ol_mbist`` at the top level with a SystemVerilog testbench. The expected results
come from a transaction-level reference model in C, which the simulator calls through DPI-C. The
model is written from the interface specification, the register header and the two reference documents,
"March algorithms: element operation sequences and SAF/TF/CF fault coverage" (the March
algorithm article) and "MBIST test principles, Part 1", and never from the RTL. The SRAM macros
with their redundancy and the fuse box are behavioural testbench models behind the same digital
pins that the real parts have. Faults are injected into the macro models and into the reference
model from one plain-text fault list, so both see the same defective array.

Reference model
---------------

The model lives in ``dv/model/ol_model.c`` with its prototypes in ``dv/model/ol_model.h``. It is
C99 that also compiles as C++, because Verilator builds DPI sources with its C++ compiler. It
includes ``sw/ol_regs.h`` and builds the March C- ROM, the retention pass and every register
address from the header's constants, so a header that drifts from the specification breaks the
model's self-test or the top-level tests.

For every memory the model keeps the geometry, the array contents, the two spare rows and the
spare I/O column, the repair and the injected faults. It does not count cycles. A call to
``olm_run`` executes one batch of one algorithm as the specification describes it: one index
sequence sized for the largest memory of the batch, every index at or above a memory's own word
count skipped for that memory, the slots of an element on one index before the next index, the
row-fast map and the backgrounds per memory. The memories of a batch advance in lockstep, and
within one operation the lower memory index goes first. The retention pass pauses before each of
its read elements, and the pause is where retention faults act (see below).

Each run starts a new record for the memories of its mask: verdict, first-fail record, signature
and fail map. Memories outside the mask keep their records. In MISR mode no compare is made, so
the verdict is pass and the testbench compares ``olm_misr`` with ``MISR_EXP`` itself when the run
checks the signature. A run with logging clears the fail log first and appends every failing
compare. The hardware logs only single-memory batches, but the model accepts more and then orders
entries by operation and then by memory.

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``olm_reset(num_mems)``, ``olm_set_geom(mem, addr_bits, width, col_bits)``
     - Clear everything and size the build. A memory without geometry makes ``olm_run`` fail.
   * - ``olm_load_faults(path)``, ``olm_clear_faults()``
     - Add the faults of a list, or drop them all. ``olm_load_faults`` returns the number of faults
       added, or -1 for a missing file or a bad line, in which case nothing is added.
   * - ``olm_poke(mem, addr, data)``, ``olm_peek(mem, addr)``
     - Backdoor access to the array word at a physical address, past the repair and the faults.
   * - ``olm_write(mem, addr, data, bmask)``, ``olm_read(mem, addr)``
     - One macro write or read with the current repair and every fault applied.
   * - ``olm_set_repair(mem, row0_en, row0, row1_en, row1, io_en, io)``
     - The repair that runs, writes and reads see.
   * - ``olm_set_ucode(bank, elem, word)``, ``olm_program_word(alg, elem)``
     - Load the microcode RAM, and read back any program word (ROM, RAM banks, retention pass).
   * - ``olm_set_retention_delay(cycles)``
     - The retention pause, ``RET_DELAY``. A negative value is refused with -1.
   * - ``olm_run(mem_mask, alg, background, either_down, addr_mode, misr, log_en)``
     - Run one batch. Returns -1 for a bad argument.
   * - ``olm_verdict``, ``olm_ff_valid``, ``olm_ff_addr``, ``olm_ff_element``, ``olm_ff_step``,
       ``olm_ff_expected``, ``olm_ff_actual``, ``olm_misr``
     - The record of one memory. Verdicts use the codes of ``VERDICT_LO``.
   * - ``olm_log_count``, ``olm_log_mem``, ``olm_log_addr``, ``olm_log_element``,
       ``olm_log_step``, ``olm_log_mask``
     - The fail log, oldest entry first.
   * - ``olm_failmap_clear(mem)``, ``olm_failmap_add(mem, addr, mask)``
     - Edit the fail map of a memory, for BIRA checks on maps that no run produced.
   * - ``olm_bira_exhaustive(mem)``, ``olm_bira_row(k)``, ``olm_bira_io()``
     - Exact repairability of the fail map with at most two rows and one I/O, and the assignment
       found (-1 for an unused spare).
   * - ``olm_fuse_word(index, valid_record, ...)``
     - Word 0 or 1 of a fuse record, with a parity that is wrong when ``valid_record`` is 0.
   * - ``olm_reg(name)``
     - A register address by its header name without ``OL_REG_``. Indexed registers are written
       ``MEM_CFG(3)`` or ``MEM_CFG[3]``. An unknown name gives ``0xFFFFFFFF``.
   * - ``olm_run_infield(mem, alg, background, either_down)``
     - One in-field walk over a memory, without soft repair.
   * - ``olm_run_infield_soft(mem, alg, background, either_down, enable)``
     - The same walk with soft repair when ``enable`` is 1, changing the model's repair register.
   * - ``olm_soft_status``, ``olm_soft_count``, ``olm_soft_row``, ``olm_soft_entry``,
       ``olm_soft_reruns``, ``olm_soft_rerun_fails``
     - The soft repair of a memory's last walk: ``MEM_STATUS`` bits 14 and 15, the rows taken in
       order with their entries, and the reruns and how many of them failed.
   * - ``olm_repair_word(mem, index)``
     - The model's repair register as ``REPAIR_W0`` (index 0) or ``REPAIR_W1`` shows it.
   * - ``olm_sw_repair_free(mem, row)``
     - A free-row software repair of a memory in service. Returns the entry taken, -1 when both
       are in use, or else -2 when an enabled entry already names the row. A row named while
       both entries are in use gives -1, because the repair interrupt follows -1 alone.
   * - ``olm_fault_word(mem, addr)``
     - 1 when a fault sits on the word's array cells or on the spare cells it maps to now.
   * - ``olm_set_infield_log(enable)``
     - Later walks append their failing compares to the fail log, which they do not clear.
   * - ``olm_live_begin(mem)``, ``olm_live_end(mem)``
     - Start and stop following a memory operation by operation (see Followed walks).
       ``olm_live_end`` returns -1 while a word is still redirected or a request is waiting.
   * - ``olm_live_walk(mem, alg, background, either_down, soft)``, ``olm_live_walk_end(mem)``
     - Start a followed walk, clearing the memory's record as ``olm_run_infield_soft`` does, and
       end it. ``olm_live_walk_end`` returns the number of passes, or -1 when words are left
       redirected.
   * - ``olm_live_test_op(mem, addr, we, data, mask)``
     - One test-side macro operation as the pins show it. Returns -1 when it is not the one the
       model expects.
   * - ``olm_live_write(mem, addr, data, bmask)``, ``olm_live_read(mem, addr)``
     - A functional write or read of a followed memory, to the shadow entry of a redirected word
       and to the array otherwise.
   * - ``olm_live_cut(mem)``
     - Let the pass in progress end early, for an abort or a controller reset.
   * - ``olm_live_drop(mem)``
     - Drop the window of a followed memory without a restore, as a collar reset does.
   * - ``olm_live_sw_repair(mem, row)``, ``olm_live_sw_result(mem)``
     - A free-row software request on a followed memory, and the entry it took (-1 none free, -2
       row already in a spare, -3 not served yet).
   * - ``olm_select(index)``
     - Switch to the model state of instance 0 to 3 of the chain testbench. Every state holds
       all of the above. State 0 is the one in use at start, and a state selected for the first
       time is empty, as after ``olm_reset`` with no memory.

A bad argument also prints a line starting with ``error:`` on the standard error, which the test
runner counts as a failure.

In-field walks
~~~~~~~~~~~~~~

A walk saves the words that enter each window, runs every element over the window's eight words
and restores the words that leave it, all at transaction level. With soft repair, a window whose
compares failed handles its failing rows in ascending order. A row that an enabled entry already
names, or a row with no free entry left, marks the memory exhausted. Otherwise the lowest free
entry takes the row. If the window took a spare, its elements run once more, and any fail of that
rerun marks the memory exhausted too. The restore then writes the saved words through the new
mapping, so they land in the spare row. A free-row software repair does the same for one row:
it reads the row's words through the old mapping and writes them back through the new one, which
is what the repair window does and what the slide or close does when the row sits in the live
window.

Functional reads are predicted from the same arrays. The testbench applies every accepted
functional write with ``olm_write`` and compares every accepted read with ``olm_read``, bit by
bit where the word's last write is known. The model runs a whole walk at once when the testbench
starts it, so a word that a repair moves between two differently faulty places can read its old
value until the hardware has moved it. The testbench takes a snapshot of every word before the
prediction, and a word whose predicted value differs afterwards may read the old value until the
new one has been seen once. Random writes keep off such words and off every word that
``olm_fault_word`` names while a run can move them, so the expected values stay exact. The
followed walks below lift that restriction.

Followed walks
~~~~~~~~~~~~~~

The prediction above runs the whole walk before the hardware starts it, so it cannot know
whether a functional write reaches a word before its save, while it is redirected or after its
restore. The tests named ``*_writes`` and ``infield_repair_write_sweep`` therefore let the model
follow the memory instead. The testbench hands every test-side macro operation to
``olm_live_test_op`` in the cycle order of the macro pins, and every functional write and read in
between to ``olm_live_write`` and ``olm_live_read``. The model keeps its own redirect state and
shadow entry per word:

- A test read of a word in service is its save. The shadow entry takes the value read through the
  current mapping and every fault.
- A pass starts once exactly the eight words of a new window are redirected. Its operations must
  then come in the order the program gives, and the model checks each one (address, read or
  write, and the data of a write) before it applies it and makes the compares.
- At the end of a pass with failing compares and soft repair on, the failing rows take their
  spares as in the whole walk, and a rerun pass is expected.
- A test write of a redirected word outside a pass is its restore. Its data must equal the shadow
  entry with a full mask, and it is written through the mapping of that moment.
- A functional write of a redirected word updates the shadow entry with its bit mask, and any
  other functional access goes to the array with every fault.

Only the interleaving of functional and test operations comes from the hardware, which the
specification leaves free. The data, the order of the test operations, the compares, the
verdict, the first-fail record and the soft repair come from the model, and the testbench reads
them once the walk has ended. Because the model follows the pins in order, it is exact also for
a fault whose effect depends on the interleaving. The in-field section of the interface
specification keeps such faults (coupling across a window edge) to offline tests, so the new
tests place none. Their fault lists couple cells of one row at most, and a row always sits in
one window.

Random writes of the followed tests keep off no word. A third of them go to the rows that hold a
fault, so the faulty rows and the rows that a repair moves are written before their save, while
they are redirected and after their restore.

A free-row software request is handed to the model with ``olm_live_sw_repair`` when the testbench
writes ``SW_REPAIR``, and a third of the traffic then goes to the requested row too. The model
takes the entry where the specification changes the register: at the end of a pass while the
row is redirected by the live window, or at the first restore of a repair window that holds the
row alone. The tests therefore write a request while the row is being saved or well before the
walk reaches it. A request that reached the block between the last operation of a pass and the
window boundary would be served by the block at that boundary and by the model one window later.

Before an abort or a ``rst_ni`` pulse the testbench calls ``olm_live_cut``. The cut lasts until
the walk ends, because an abort can meet the saves of a window whose pass then never runs. After
a cut, a pass write whose data equals the word's shadow entry may also be the first restore of
the close. The model takes it as a pass write and lets the next operation decide, which is exact
unless a functional access reaches that word in between.

At the fall of ``mem_rst_ni`` the testbench drops the window in the model with
``olm_live_drop`` and sets the model's repair to the fuse image. No test operation reaches the
model from then on, because the collar drops those still in flight at a point the pins do not
show. Once ``func_ready_o`` is high again the testbench copies every array word from the macro
model into the reference model, and reads are compared only on bits written since the reset, as
the specification voids functional data at a collar reset.

The collar's unit testbench (``dv/unit/ol_collar_tb.sv``) follows its own soft walk in the same
way without the C model. In ``soft_walk_writes`` it places one stuck-at cell in each of six rows
of the walk, in the macro model and in a reference of its own that routes every word through
the repair register it loaded. Each window command marks the words it will save and restore, so
a test read of a word due for its save is the save, a test write of a word due for its restore
is the restore, and any other test access is an element operation. A window that holds a faulty
row repairs it while a spare is free, which takes both spares, and reruns its elements. The
random traffic reaches every word of the walk, faulty and repaired rows included. Every
functional read, every test read returning to the engine and, after the close, every word of
the macro are checked against the reference.

The fail map of a memory collects, per row, the bits that failed in its last run. The exhaustive
search tries no spare I/O and then every bit in ascending order, and takes the first choice that
leaves at most two rows with fails. This is the same as trying every pair of rows, because only
rows that still hold a fail can help. The block's own analysis is allowed to return any covering
assignment, so the block's verdict is compared with this search and its assignment is checked by
applying it to the fail map.

Macro model
-----------

``dv/tb/ol_mem_model.sv`` is one single-port macro with redundancy. Its parameters are
``MEM_INDEX``, ``ADDR_BITS``, ``WIDTH`` and ``COL_BITS``, and the testbench sets them from
``GEOM``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - macro clock
   * - ``men_i``, ``wen_i``, ``ren_i``
     - in
     - 1
     - enable, write and read
   * - ``addr_i``
     - in
     - 13
     - address, bits at and above ``ADDR_BITS`` ignored
   * - ``din_i``, ``bm_i``
     - in
     - 64
     - write data and bit mask (1 writes the bit)
   * - ``dout_o``
     - out
     - 64
     - read data in the cycle after the read, zero above ``WIDTH``, held when not reading
   * - ``rep_row_en_i``, ``rep_row_i``
     - in
     - 2, 2 x 12
     - spare row enables and the rows they replace, compared on the row bits only
   * - ``rep_io_en_i``, ``rep_io_i``
     - in
     - 1, 6
     - spare I/O enable and the bit it replaces (an index at or above ``WIDTH`` replaces nothing)

The testbench reaches the model through these functions.

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``load_faults(path)``
     - Add the lines of a list whose memory field is ``MEM_INDEX``. Every line is checked, and a
       bad line or a missing file stops the simulation with ``$fatal``.
   * - ``clear_faults()``
     - Drop all faults.
   * - ``poke(addr, data)``, ``peek(addr)``
     - Backdoor access to the array word, as in the reference model. A poke counts as a write
       for retention.

A concurrent assertion checks that ``wen_i`` and ``ren_i`` are never high together and that
``men_i`` is high exactly when one of them is. In a four-state simulator it also fails on
unknown values, which a real macro would not accept either.

Both models start with every spare cell at zero. The specification leaves spare contents
undefined until written, and zero keeps the two models in step.

Both models let a retention cell decay only while its macro is idle. The macro model counts the
cycles since the macro's last access or poke (or since the fault was loaded, if that is later),
and flips every retention cell that holds its ``VALUE`` before the access of the cycle in which
the count reaches ``T``. The reference model has no clock. The only idle stretches it knows are
the pauses of the retention pass, where the macro has seen no access for ``RET_DELAY`` cycles
plus the few cycles that the engine takes to drain its writes, so it flips the cells whose ``T``
is at most ``RET_DELAY``. The two therefore agree when every ``T`` is either at most
``RET_DELAY``, or longer than the drain and than any other idle stretch of the test. Functional
traffic in service and the walk's own operations keep an in-field macro busy, so retention cells
never decay in a window. The case files use 40,000 cycles.

Fuse box model
--------------

``dv/tb/ol_fuse_model.sv`` holds 32 words, set by ``set_word(index, data)``, and zero until set.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock and asynchronous active-low reset
   * - ``req_i``, ``addr_i``
     - in
     - 1, 5
     - request and word address
   * - ``ack_o``, ``data_o``
     - out
     - 1, 32
     - one-cycle acknowledge with the word

Each request is answered after a latency drawn with ``$urandom`` from 1 to 16 cycles, counted
from the first cycle the request is seen to the acknowledge cycle, so the testbench's seed fixes
the sequence. A test can set another range with ``set_latency(low, high)``, for example 18 to 32
cycles for a box slower than the one the ready bound assumes. The box answers the word whose
address it took with the request, and it finishes a request it has taken even when the
requester has dropped it since. Outside the acknowledge cycle ``data_o`` carries random noise.
Assertions check that the request stays high with a stable address until its acknowledge, and
that it is low in the cycle after the acknowledge.

The testbench resets the box with the controller by default, following the internal reset as
the interface specification times it: at the fourth rising edge after ``rst_ni`` falls alone, at
once when both core resets fall together, and released at the third edge after ``rst_ni``
rises. A test that clears ``fuse_reset_with_rst`` before power-up gets a box that only both core
resets low together reset, which is all the specification asks of a fuse box. Such a box keeps
its handshake and its assertions running through ``rst_ni`` alone.

Fault model
-----------

Faults sit on cells. A cell is one bit of an array word, one bit of a spare-row word, or one cell
of the spare I/O column, which has a cell for every array word and every spare-row word. Each
bit of an access is routed in this order:

#. Bit ``rep_io`` of every word, array or spare row, goes to the spare I/O cell of that word
   when the spare I/O is enabled.
#. Otherwise a word whose row is replaced goes to its spare row (entry 0 when both entries name
   the row), and the spare rows never see decoder faults.
#. Otherwise the address decoder applies. A no-cell address reaches nothing, a shared-cell
   address ``a`` reaches the cell of ``b``, and an extra-cell address ``a`` reaches its own cell
   and that of ``b``.

A write of data ``d`` with mask ``m`` then acts in three steps:

#. Every written bit updates its cells. A stuck-at cell keeps its value, and a transition fault
   blocks a change in its direction. The value a cell held before decides whether the write is
   a transition (up or down) or a non-transition write. Bits with a zero mask are not written.
#. Idempotent and write-disturb coupling faults act, in list order, when their aggressor saw the
   matching event in this write. An idempotent fault forces its victim to the given value, and a
   write-disturb fault inverts it. These effects do not trigger further coupling.
#. Every state coupling fault whose aggressor now holds its state forces its victim, in list
   order.

A stuck-at victim never changes. A read returns the value of each cell, zero for a bit that
reaches no cell, and the AND of both cells for an extra-cell address. Reads have no side
effects. Backdoor pokes apply no fault, so a preload can break a state coupling until the next write
to a word that holds a fault.

A retention fault turns its cell from ``v`` to ``!v`` once its macro has been idle for the hold
time ``T`` (see Macro model for the exact rule).

Fault lists
-----------

A fault list has one fault a line, in the form ``MEMORY KIND FIELDS``, with fields separated by
blanks. Text after ``#`` is a comment. Numbers are decimal or hexadecimal with ``0x``. The memory
index is 0 to 15, and lines for memories beyond the build are checked for syntax and skipped. The
reference model takes lines of up to 511 characters and up to 256 faults per memory.

Cells are written as follows:

.. list-table::
   :header-rows: 1

   * - Form
     - Cell
     - Example
   * - ``ADDR.BIT``
     - bit of an array word
     - ``0x123.7``
   * - ``sK.COL.BIT``
     - bit of column ``COL`` of spare row ``K``
     - ``s1.2.17``
   * - ``io.ADDR``
     - spare I/O cell of an array word
     - ``io.0x0F0``
   * - ``io.sK.COL``
     - spare I/O cell of a spare-row word
     - ``io.s0.1``

.. list-table::
   :header-rows: 1

   * - Kind
     - Fields
     - Fault
   * - ``sa0``, ``sa1``
     - ``CELL``
     - stuck at 0 or 1
   * - ``tf_up``, ``tf_down``
     - ``CELL``
     - the cell cannot rise (0 to 1) or cannot fall
   * - ``cfid``
     - ``AGGRESSOR up|down VICTIM VALUE``
     - a rise or fall of the aggressor forces the victim to ``VALUE``
   * - ``cfst``
     - ``AGGRESSOR STATE VICTIM VALUE``
     - while the aggressor holds ``STATE`` the victim is forced to ``VALUE``
   * - ``cfwd``
     - ``AGGRESSOR STATE VICTIM``
     - a non-transition write of ``STATE`` to the aggressor inverts the victim, which may be the
       aggressor itself
   * - ``af_none``
     - ``ADDR``
     - the address reaches no cell
   * - ``af_extra``
     - ``ADDR OTHER``
     - the address also writes the word of ``OTHER``
   * - ``af_shared``
     - ``ADDR OTHER``
     - the address reaches the word of ``OTHER`` instead of its own
   * - ``ret``
     - ``CELL VALUE CYCLES``
     - the cell loses ``VALUE`` after ``CYCLES`` (at least 1) without a write

For example, ``0 cfid 0x100.4 up 0x180.4 1`` makes every rise of bit 4 at address 0x100 of
memory 0 set bit 4 at address 0x180. A list is refused if a cell has two stuck-at faults, an
address has two decoder faults, a coupling fault other than ``cfwd`` names one cell twice, or a
decoder fault names one address twice.

The case files in ``dv/tests/cases`` each begin with a short summary of this syntax and say what
March C- shows. They are placed on memory 0 of the default build (4,096 words of 32 bits, 2
column bits), except ``mixed.faults``. The results below are for March C- with the solid
background and column-fast addressing on a zero preload.

.. list-table::
   :header-rows: 1

   * - File
     - Fault
     - First fail (element, step, address)
   * - ``sa0.faults``, ``sa1.faults``
     - stuck-at 0 and 1
     - 2, 0, 0x123 and 1, 0, 0xA5C
   * - ``tf_up.faults``, ``tf_down.faults``
     - transition faults
     - 2, 0, 0x2B1 and 3, 0, 0x7E0
   * - ``cfid_up.faults``, ``cfid_down.faults``
     - idempotent coupling
     - 1, 0, 0x180 and 2, 0, 0x400
   * - ``cfst.faults``
     - state coupling
     - 2, 0, 0x300
   * - ``cfwd_w0.faults``
     - w0 write disturb on itself
     - 1, 0, 0x055
   * - ``cfwd_w1.faults``
     - w1 write disturb on itself
     - none, while ⇑(r1,w1,r1) after initialization fails at its step 2
   * - ``af_none.faults``, ``af_extra.faults``, ``af_shared.faults``
     - decoder faults
     - 2, 0, 0x321 and 1, 0, 0x011 and 1, 0, 0x0A0
   * - ``retention.faults``
     - two retention faults of 40,000 cycles
     - none, while the retention pass fails at element 1 at 0x444
   * - ``spare_row.faults``, ``spare_io.faults``
     - stuck-at cells in the spares
     - seen only through a repair that uses them
   * - ``mixed.faults``
     - one fault on each of the sixteen memories of ``GEOM_MIXED``
     - memories 11, 12 and 14 pass, every other one fails
   * - ``bira.faults``
     - a two-bit word, bit 17 failing in four rows and one more single-bit fail
     - repairable with rows 0x010 and 0x1FC and the spare I/O on bit 17
   * - ``soft_two_rows.faults``
     - a state coupling in row 0x080 and a stuck-at in row 0x297
     - 2, 0, 0x201, and in-field soft repair takes both spares
   * - ``soft_spare_fail.faults``
     - a stuck-at in row 0x297 and one in spare row 0
     - 1, 0, 0xA5C, and the in-field rerun fails on the spare
   * - ``soft_two_in_window.faults``
     - stuck-at cells in rows 0, 1 and 2
     - 1, 0, 0x001, two spares in the first window and none left for row 2
   * - ``soft_first_window.faults``
     - a stuck-at in row 1
     - 1, 0, 0x005, in the first in-field window
   * - ``window_edge.faults``
     - a falling write at 0x400 sets bit 5 at 0x403
     - 5, 0, 0x403, the last read of the in-field window at 0x3FC
   * - ``fifo_fill.faults``
     - bit 0 stuck at 1 in the eight words from 0x010
     - 1, 0, 0x010, and 48 failing compares in-field

March C- writes 0 over a 0 only in its first element, and only where the preload or an earlier
run left a 0. The w0 write disturb is therefore caught on a zero preload or from the second run
on, and the w1 write disturb never, as the March algorithm article explains in its Section 4.
Retention faults need the retention pass for the same reason. ``tf_down.faults`` fails already in
element 1 when the preload left the cell at 1.

Model self-test
---------------

``dv/model/ol_model_test.c`` checks the model against results worked out by hand from the
specification and the March algorithm article: the ROM words, register addresses, fuse words and
parity, every fault kind under March C- and under a read-write-read RAM program, backgrounds,
row-fast order, the signature, repair and faults in the spares, retention pauses, the order of
effects within one write, the fault-list checks, the exhaustive search on hand-made maps and the
separation of the instance states. The in-field cases cover the spare taken per failing row, two
rows in one window, both entries in use, a fail in a spare row in use, a failing rerun, the
window-edge fault, the retention program in a window and free-row software repair, each with the
repair words and the functional values before and after. A free-row request for a row already in a
spare gives -2 while the other entry is free, and -1 once both entries are in use. Followed walks
are checked against the whole walk on ``soft_two_rows`` with no traffic, and by hand on ``sa1`` and
``tf_down`` for writes before the save, while redirected (with a bit mask) and after the restore,
with and without soft repair, and for refused operations. Followed software requests are checked
for a repair window alone (the stuck value saved into the spare), a row already in a spare and a
row of the live window, and a dropped window and a cut that meets the saves of the next window are
checked as well. It also runs every case file. It is built with any C99 compiler and takes the case
folder as its argument, for example:

.. code-block:: sh

   gcc -std=c99 -O2 -Wall -o build/model/ol_model_test dv/model/ol_model_test.c dv/model/ol_model.c
   build/model/ol_model_test dv/tests/cases

It writes its scratch lists to ``$TMPDIR`` (``/tmp`` by default), prints each failed check and
ends with the line ``N passed, N failed``. The exit code is 1 when a check failed. The self-test
passes with GCC 12, and the macro and fuse box models compile and run in the simulator and in
Verilator 5.

What is not built yet
---------------------

The model covers offline runs of one batch, in-field walks with soft repair, free-row software
repair, the fail log, the signature, the fault kinds above, repair, fuse words and the exhaustive
BIRA search. It does not yet model the following, and tests
that need them take their expected values from elsewhere or wait:

- the block's own redundancy analysis (must-repair rules and the four-entry table) and the
  repair register it loads,
- the boot run that reloads repair from the fuse box, with ``FUSE_ERR`` for bad records,
- batch formation under the power budget, and the skipped, cancelled and aborted verdicts, which
  the testbench derives from the registers it wrote.

Window protocol models
----------------------

We checked the collar's in-field window protocol with two small Murphi models
before the window logic of the collar was written. The message model
(``dv/murphi/ol_window_msg.m``) lets every agent move in any order and checks
what each side may receive in each state. The pipeline model
(``dv/murphi/ol_collar_pipe.m``) steps the collar one clock at a time, with its
queue, per-word window state, save data in flight, restore, steal rule and
nothing else. ``make model`` runs both with rumur outside CI. A run fails on a
failed assertion or invariant, on a deadlock (rumur's default stuttering
check), on a cover point that is never reached, and in the message model on
its liveness property.

Both models track data by freshness rather than by value. Every copy of a word
(the macro word, the spare-row word, the shadow entry and save data in flight)
carries one bit that is set when the copy equals the last functional write to
that word. A functional write sets the copy it writes and clears every other
copy of the word, and a test write clears the macro copy. A functional read of
a word whose last write is known must return a fresh copy. After mem_rst_ni
alone no word has a known last write, so its reads are not checked until it
is written again. Idle fields are undefined, and reading one is an error, so a
restore from an empty shadow entry shows up at once.

Models and results
~~~~~~~~~~~~~~~~~~

Both models use a memory of 6 one-bit words, a window of 4 words sliding by 2
(two windows per walk, shadow entry = address modulo 4), rows of 2 aligned
words, one spare row and a collar queue of 2 entries with 2 credits. The
pipeline model sends up to 2 test reads or writes per pass over a window, and
the message model sends one. The engine chooses every test address inside the
window, when to fence, whether the window fails and in which row, and when to
abort. Functional reads and writes go to any word at any time. The runs below
used rumur 2025.02.02 from Debian, the C output built with ``cc -O2 -mcx16``
and 8 threads.

The message model was cut to one test op per pass when the collar's view of the
controller reset became a step of its own. With two, ``make model-ol_window_msg``
explored 3,040,000 states in 192 s on a machine with a load average near 70 and
was stopped at the 300-second limit while it proved the liveness property. With
one test op per pass the message model never has two test ops of one pass in
the collar queue together, nor two read beats of one pass on the return channel.
The pipeline model still covers both, clocked and without the resets' message
orders.

.. list-table::
   :header-rows: 1

   * - Model
     - Contents
     - States
     - Run time
   * - ``ol_window_msg.m``
     - Engine (OPEN, test ops, FENCE, SLIDE, CLOSE, abort, fail with soft
       repair and one rerun), request and return channels with credits,
       collar queue and window, save data returning in any order, own restore,
       spare-row update through the repair chain, boot load, rst_ni alone,
       mem_rst_ni alone, functional reads and writes
     - 1,132,439
     - 110 s for the checker, 141 s for the whole ``make model-ol_window_msg``
   * - ``ol_collar_pipe.m``
     - Same engine, clocked. Collar queue, per-word state, one save read in
       flight with one-cycle latency, restore, steal rule with STEAL_LIMIT 2,
       FENCE beats and credits returned one cycle after issue, soft repair,
       rst_ni alone with the collar's own restore
     - 258,052
     - 34 s for the checker, 41 s for the whole ``make model-ol_collar_pipe``

.. list-table::
   :header-rows: 1

   * - Property
     - Message model
     - Pipeline model
   * - Every functional read returns the last functional write
     - assertion on every read
     - assertion on every read
   * - Test and functional sides never use the macro together
     - test ops only on words not in service, functional accesses to the
       macro only on words in service
     - assertion on the port in every cycle
   * - Test ops never reach a word that is not redirected
     - assertion at issue
     - assertion at issue
   * - A message that the state does not expect is an error
     - assertions on every receive (save data, restore, OPEN, SLIDE, CLOSE,
       read and fence beats, credits, spare-row update, channel overflow)
     - same checks where the pipeline has the message
   * - No deadlock
     - liveness: from every state the run can end with the queue empty and
       the window closed
     - a queued op waits at most 3 cycles, and the engine never waits more
       than 2 cycles without progress
   * - A functional request waits at most four cycles
     - not applicable (no timing)
     - assertion with WAIT_LIMIT 4

With the limits lowered we found the tight bounds of the pipeline model. A
functional request waits at most 2 cycles, which is one steal cycle followed
by one cycle for save data in flight. A queued op waits at most 2 cycles in
normal operation and 3 after rst_ni, when the own restore first waits for save
data. The RTL assertions can use these numbers, since the four-cycle bound of
the specification leaves room for the register stages that the model lacks.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- One collar, so batches of several memories and their credit lockstep are
  not checked.
- One-bit words, so a bit mask is either all or nothing and a masked merge is
  not exercised. The wait for save data removes the only place a merge could
  meet data in flight.
- One spare row and no spare I/O, and the fuse image holds no repair. A fail
  in the rerun, or with the spare row in use, carries on like a pass.
- Test data, compares and fault models. Fails are chosen freely by the engine.
- The offline claim and its error responses.
- Overlapping resets. Each core reset is asserted only while the other is
  released.
- In the message model a functional access is one atomic step, so waiting is
  a guard and not a count.
- In the pipeline model there are no register stages between engine and
  collar, there is no mem_rst_ni (the message model covers it), and the
  spare-row update takes effect in the cycle the engine decides it.
- Throughput. The in-field cycle target under 50% load is not addressed.

Counterexamples
~~~~~~~~~~~~~~~

Each trace is the shortest one that the checker printed, trimmed to the steps
that matter.

**Counterexample 1: own restore before the save data arrives.** Both models
found it first. In the pipeline model:

::

   cycle 1   engine pushes OPEN
   cycle 2   save read of word 0 issues, word 0 saving, data due in cycle 3
             rst_ni asserts, queue dropped, own restore starts
   cycle 3   own restore of word 0 writes the macro from its shadow entry,
             which is still empty (the save data lands at the end of cycle 3)

The word then returns to service with whatever the empty shadow entry held.
The message model gives the same trace without cycles. The first rule (restore waits for save data) fixed it.

**Counterexample 2: a test op reaches a live word after mem_rst_ni alone.** In
the first message model the collar raised a resync flag after a reset, dropped
ops while it was set, and the controller cleared it from the side once the
collar was idle.

::

   engine sends OPEN
   mem_rst_ni asserts, collar and its queue cleared, window gone
   engine, unaware, sends a test read of word 0
   mem_rst_ni releases, controller sees test-idle and resynchronizes
   collar issues the test read of word 0, which is in service

A test write in its place corrupts live data. The stale return beats and
credits of the aborted run cause the same kind of failure on the way back.
The second rule (either reset clears queue and stages) fixed it.

**Counterexample 3: abort during a soft repair.**

::

   OPEN, window passes its reads, FENCE beat and compares back
   fail in row 0, spare-row update for row 0 requested
   abort, engine sends CLOSE
   CLOSE restores word 0 to the original row, word 0 in service
   spare-row update for row 0 lands, row 0 now reads the empty spare row

With the assertion on the update removed, the next functional read of word 0
returns stale data. The third rule (abort waits for the update) fixed it.

**Counterexample 4: a spare-row update lands after mem_rst_ni.**

::

   OPEN, window passes its reads, FENCE beat and compares back
   fail in row 0, spare-row update for row 0 requested
   mem_rst_ni asserts and releases, window dropped, repair cleared
   spare-row update for row 0 lands on the cleared collar, row 0 in service

In the model the boot load follows and overwrites the repair register before
any functional access, so no read returned stale data. The update still
remapped a row in service, which the protocol forbids, and a boot load
served before it would leave that row remapped under traffic. The fourth rule (update only to a loaded collar) fixed
it.

While building the models we also checked that each property can fail. We
took one rule out at a time and ran the model again. Each run failed as
listed below. The first round of these runs found a gap in the models
themselves: a functional write did not clear the freshness bit of save data
in flight. We fixed that before the runs reported above.

.. list-table::
   :header-rows: 1

   * - Rule taken out
     - Model
     - First failure
   * - Functional access to a word waits for its save data (without it the
       access goes to the macro, as if the word were redirected only when
       its save data lands)
     - both
     - stale functional read
   * - Test ops only in cycles with no functional request (DR-07), relaxed
       to allow them beside a shadow access
     - pipeline
     - stale read after a restore that met a shadow write
   * - Steal rule
     - pipeline
     - queued op waits past its bound
   * - Slide or close only after the fence beat and all compares (DR-06)
     - message
     - spare-row update of a row in service

Tests from the models
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Must be observed
   * - ``infield_rst_during_save``
     - In-field run under functional writes to every word of the first
       window. rst_ni alone is asserted for one cycle at each offset from the
       OPEN to four cycles after its last save read, with a functional
       request in every cycle after the release.
     - No restore write of a word issues before that word's save data has
       landed. The collar reports test-idle only after every window word is
       back in service, and every functional read matches the reference
       model, including one in the first cycle after the reset ends.
   * - ``infield_mem_rst_mid_window``
     - In-field run with two request and two return stages, queue full and
       reads in flight. mem_rst_ni alone is asserted for one cycle.
       Functional writes and reads of the window words follow as soon as
       ready rises, and then a new in-field run.
     - No test op reaches the macro between the reset and the next run.
       The controller counts no beat or credit of the aborted run, the run
       ends aborted, the credit count equals the queue depth when the new
       run starts, and the new run matches the model.
   * - ``infield_abort_during_repair``
     - Stuck-at fault in a row of the first window with soft repair enabled.
       Abort at each cycle from the spare-row request to two cycles after
       the update.
     - CLOSE reaches the collar only after the repair register shows the row
       remapped. Functional reads of the row return the last write both
       before and after the close.
   * - ``infield_mem_rst_during_repair``
     - Same fault. mem_rst_ni alone is asserted during the repair chain's
       shift, and again in the update cycle.
     - The reset collar never takes the soft update. After the boot load its
       repair register equals the fuse image, ready rises within the reload
       bound, and reads after writes are correct.

Formal proofs
-------------

We prove the unit contracts that random simulation reaches least easily with SymbiYosys, which
reads the RTL through the slang front end built into Yosys. Each proved unit has a checker and a
proof harness in ``dv/formal/<unit>_check.sv`` and a job file ``dv/formal/<unit>.sby``. ``make
formal`` runs every job file in that folder from the repository root, which the paths in the job
files assume. It keeps one work folder and log per job in ``build/formal``, prints one line per
job and fails unless every job ends in PASS. An error, a time-out or an undecided proof is a
failure. ``make ci`` runs it. The folder also holds the logic BIST's jobs (``ol_lbist_*``), which
the logic BIST verification document describes.

A job that ``dv/formal/known.list`` names, with its reason, has already run out of its 1800 s
undecided. ``make formal`` starts such a job first and stops it after ``FORMAL_KNOWN_LIMIT``
(300 s), so that two of them do not take the CI budget. If it then ends in a time-out it is
printed as not decided with its reason and does not fail the target. Any other result of a
listed job (an error, a counterexample) still fails it. ``make formal-long`` gives every job the
full 1800 s of its job file.

Checkers and harnesses
~~~~~~~~~~~~~~~~~~~~~~

A checker watches the unit's ports and keeps small models of its own next to it: the collar's
mode, the kinds of the queued ops, the credits out per memory, or the sequence that a program
must produce. Every property is one expression over the current cycle and these models, written
as a clocked concurrent assertion such as ``assert property (@(posedge clk_i) disable iff
(!rst_ni) !func_access || !test_access)``. The proof tool accepts no implication or delay in a
property, so the past values that a property needs are registers of the checker. The same
statements run in the simulator when a testbench binds the checker to its unit, and the
assumptions are then checked as assertions of the environment. For example, the checkers bind
to the top-level testbench as follows.

.. code-block:: systemverilog

   bind ol_resp ol_resp_check #(.MEM_INDEX(MEM_INDEX), .GEOM(GEOM)) u_formal_check (
       .queue_count_i(queue_count), .track_i(1'b1), .*);

The ``ol_bira`` checker is the exception. It reads the capture slices inside the unit, and its
invariants run in simulation as the unit's own assertions of the same names.

The collar, comparator, fail FIFO, engine and stage checkers are bound into every simulation
that holds their unit by ``dv/formal/ol_collar_bind.sv``, ``ol_resp_bind.sv``,
``ol_diag_bind.sv``, ``ol_march_bind.sv`` and ``ol_stage_bind.sv``, which the file lists of the
top-level testbench name. The collar and engine unit testbenches bind their own unit's checker
too. Every top-level test therefore runs their properties, at ``NUM_MEMS`` 1 and 16, on the
simulator and in the coverage build. Each checker takes the real sizes from the unit it is bound
to: the engine checker gets the build's ``NUM_MEMS`` and accepts every index of a 13-bit
address, and each stage gets a checker with its own width and stage count. The small sizes in
the table below belong to the proof harnesses alone. In simulation ``track_i`` is tied high, so
the collar checker follows each op in turn and the comparator and FIFO checkers follow the first
entry after the controller reset.

Properties about one op or entry among many follow a single one, picked by a free input
(``track_i``) at its push and never again. Because the pick is free, the proof covers every op.
The harness instantiates the unit and its checker, leaves every other input free and assumes
reset in the first cycle. The slang front end defines ``SYNTHESIS``, so the units' own
``OL_ASSERT`` checks are not part of the proofs.

Proofs by k-induction need invariants that tie a checker's model to the unit's registers. The
harness states them as assertions named ``l_*``, which are proved along with the properties.
They name internal registers of the unit, so a renamed register fails the job at elaboration
and the invariant must follow it. The window harness has four proof jobs: order, restore,
progress and data. The order and restore jobs prove the queue invariants (``l_count``,
``l_head``, ``l_head_flags``, ``l_window``, ``l_word_state``) by k-induction. The progress and
data jobs take them as assumptions, which is sound because their harnesses only narrow the
order job's inputs. They send ops on the memory's own addresses with one test pattern, and the
progress job also keeps the repair register empty, which none of its properties reads. The
progress and data jobs prove the window invariants themselves (save order, live words and
window address), and the data job adds the invariants of the watched word.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Assumed of the environment
   * - ``ol_collar``
     - 256 words of 8 bits, 1 column bit
     - No op is sent while the checker counts ``QUEUE_DEPTH`` ops without a credit back. No
       window command is sent. At most one of claim, finish and ``release_svc`` per cycle.
   * - ``ol_march``
     - ``NUM_MEMS`` = 2, indices 0 to 3, microcode words 0 to 3 of each bank writable
     - At most one credit back per op on the bus. A start only when idle, with the base index
       at or below the last. ``resync_i`` only while idle or aborted. A mask write only at the
       boundary and only to remove memories. No write to the running program's bank.
   * - ``ol_resp``
     - 256 words of 8 bits, 1 column bit
     - Beats come back in issue order for in-range reads and fences, with the fence flag of
       the op. At most 16 expectations are outstanding. Delay is free.
   * - ``ol_diag``
     - ``NUM_MEMS`` = 2
     - With logging, at most one failing compare per cycle and none while the FIFO is full.
   * - ``ol_stage`` with ``ol_collar``
     - two stages each way, the collar as above
     - The engine sends an op only while it has fewer than ``QUEUE_DEPTH`` ops out on its own
       side of the stages, and none during resync. No window command is sent.
   * - ``ol_rst_ctrl``
     - both reset inputs change at any time, and the clock is free
     - Both inputs low at the start. No input changes in the solver step of a rising clock
       edge, as setup and hold would have it.
   * - ``ol_bira``
     - ``NUM_MEMS`` = 2, 256 words of 8 bits, 2 column bits (64 rows)
     - Memories that are not built compare nothing. Compares, run starts and analysis requests
       are otherwise free.
   * - ``ol_collar`` with in-field windows (``ol_collar_order_check.sv``)
     - 16 words of 2 bits, 1 column bit (rows of two words)
     - The controller sends ops as it would: no more than ``QUEUE_DEPTH`` without a credit,
       none in a cycle of claim, finish or ``release_svc`` and none after a flush until the
       collar is test-idle. In service an open is aligned and in range while no window is
       open, and so is a row open (``OP_ROW_OPEN``) on the first word of any row. A slide keeps
       the window in range and never follows a row open, and a close follows an open of either
       kind. Indexed ops and fences go only to an open window, indexed ops only to its eight
       words, or to the row's words after a row open. In claimed mode only indexed ops and
       fences are sent. A claim comes only while the collar is test-idle with nothing queued,
       and a finish only with nothing queued. ``ctrl_reset_i``, ``resync``, the functional
       port and the repair chain are free.

The microcode words above 3 stay at zero, an ascending ``w0`` element, so RAM programs without
a last bit still run to element 15.

The window harness drives the collar's own ports, so it carries over if the collar's
surroundings change. It relies on their present timing: an op on ``op_i`` enters the queue in
the cycle it is valid, ``ret_o.credit`` comes in the cycle the op leaves the queue, claim,
finish, ``release_svc``, ``resync`` and ``ctrl_reset_i`` act in the cycle they are high, and
``mem_dout_i`` carries a read's data in the next cycle. If a register is put into the
controller-to-collar path inside ``ol_collar``, the harness's own copies of the controller's
state (ops without a credit, the window it believes open, the tracked op) must be taken one
cycle later, or the assumptions must move to the register's input. The invariants named
``l_*`` also read the collar's queue and window registers by name.

The data job of the window harness (``ol_collar_data.sby``) checks the words themselves. It
watches one word, picked by a free input at reset and held, so the proof covers every word.
Next to the collar it models the macro cells where that word can live: its array word and the
word of its column in each of the two spare rows. A write lands in the cell that the collar's
repair outputs select for its address (spare row 0 first), and a read of a modelled cell returns
that cell in the next cycle. Reads of other words return free data. The harness keeps the last
functional write of the watched word bit by bit, as a value and a known mask. A claim voids it,
because the test then owns the word, and so does any repair update that is not one the
controller makes in service. In service the controller either changes nothing or takes one free
row entry for a row of the window it has open, after every op it sent has left the queue (the
fence beat) and before it sends the slide or close. The harness decides this from what it sent
the collar, not from the collar's word states, so a collar that failed to redirect a word of
that row is caught. Any other update (a boot load, a BIRA load, a change while claimed or
dirty, a spare I/O change) is allowed but voids the known bits, as the specification leaves the
data of such remapped rows undefined.

We prove ``a_data_read`` by k-induction with invariants that say where the watched word is
kept. While the word is live in the window and redirected, its shadow entry holds the known
bits of the last write (``l_data_shadow``). While it is saving, the cell that the save read in
flight addresses holds them (``l_data_saving``), and otherwise the cell that the repair outputs
select for it does (``l_data_cell``). No bit is known while the collar is claimed
(``l_data_claimed``). A row repair in service keeps the known bits only for a row of the window
that the controller has open, so the job also needs the words of that window to be the live
ones. The harness therefore follows the window address through the queue next to its kind
(``l_bases``), and ``l_window_base`` ties it to the base register of the window part. A cover
run with each job's own settings (progress at depth 40, data at depth 24) reaches every cover
statement of the harness. A shadow write without its bit mask fails the data job at cycle 7 and
a row open that saves one word fewer at cycle 4, and an inverted shadow read fails
``a_data_read`` at cycle 7.

Results
~~~~~~~

``make formal`` runs half as many jobs side by side as there are cores, because an induction
job runs two solvers, and every job file allows 1800 s. The times below are wall-clock times of
each job in one run of ``make formal JOBS=8``, four jobs side by side, on a machine shared with
other work (load average 22 to 45). The whole run took 7 min 42 s. The progress and data jobs
were undecided in that run. Their times below come from a later run of ``make formal JOBS=4``
(6 min 11 s in all, load average 35 to 60), after the invariants described below were added.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Method
     - Result
     - Time
     - What it leaves out
   * - Test and functional side never drive the macro in the same cycle, and every macro
       access is exactly one side's with that side's fields (``a_port_*``)
     - ``ol_collar``
     - prove (PDR)
     - pass
     - 171 s, one job for every collar row
     - In-field windows. Address and data of test ops at the macro.
   * - No test op reaches the macro unless the collar is claimed and owns the port, and
       ``owned`` rises as specified after a read in the claim cycle (``a_port_owned``,
       ``a_credit_owned``, ``a_owned``, ``a_mode``)
     - ``ol_collar``
     - prove (PDR)
     - pass
     -
     - In-field windows
   * - Every functional transfer gets its response exactly one cycle later, a refused read
       returns zero, and no response comes without a transfer (``a_rvalid``, ``a_err``,
       ``a_rdata``, ``a_refused_flag``, ``a_ready``)
     - ``ol_collar``
     - prove (PDR)
     - pass
     -
     - Collar reset with a read in flight
   * - Credits equal dequeued ops, the queue never overflows, and beats follow reads and
       fences (``a_credit_queued``, ``a_queue_count``, ``a_beat``, ``a_beat_data``,
       ``a_test_idle``)
     - ``ol_collar``
     - prove (PDR)
     - pass
     -
     - Register stages
   * - With no functional request, a queued op leaves within ``QUEUE_DEPTH`` owned cycles
       (``a_progress``)
     - ``ol_collar``
     - prove (PDR)
     - pass
     -
     - Progress in service with a window open
   * - The engine's credit count is ``QUEUE_DEPTH`` less the ops in flight and never above it,
       no op issues without a credit, and ``inflight_o`` and ``credits_home_o`` agree
       (``a_credit_*``, ``a_inflight``, ``a_credits_home``)
     - ``ol_march``
     - prove (k-induction, depth 4)
     - pass
     - 92 s, one job for every engine row
     - Memories 2 to 15
   * - Every op of a run follows the program: element, index, step, kind, polarity, mode,
       background and mask, and injected ops pass unchanged (``a_order_*``, ``a_inject``)
     - ``ol_march``
     - prove (k-induction, depth 4)
     - pass
     -
     - Indices above 3. The fail FIFO reservation.
   * - No op after an abort (``a_abort_quiet``, ``a_order_run``)
     - ``ol_march``
     - prove (k-induction, depth 4)
     - pass
     -
     -
   * - ``done_o`` pulses once per run, when it has ended or been aborted and every credit is
       home (``a_done``, ``a_done_once``)
     - ``ol_march``
     - prove (k-induction, depth 4)
     - pass
     -
     - Hold and pause timing
   * - Every expectation is taken by exactly one beat in order, one compare comes per read
       beat with the fields and expected word of its own op (retention mark included), a fence
       beat pulses ``fence_o`` once, and the signature folds the raw reads in order
       (``a_queue_count``, ``a_compare_count``, ``a_idle``, ``a_tracked_compare``, ``a_fence``,
       ``a_misr*``)
     - ``ol_resp``
     - prove (k-induction, depth 4)
     - pass
     - 8 s
     -
   * - Entries pop in push order, count, free and empty agree, and no fail is lost
       (``a_order``, ``a_count``, ``a_free``, ``a_empty``, ``a_retire``)
     - ``ol_diag``
     - prove (k-induction, depth 4)
     - pass
     - 89 s
     - First-fail records and the first failing memory
   * - Each stage delays by its stage count and clears on resync. Behind two stages each way
       the collar's queue never overflows and no credit comes back that the engine did not
       spend, with the credit discipline counted on the engine's side (``a_stage_delay``,
       ``a_staged_queue``, ``a_staged_credit``)
     - ``ol_stage``
     - prove (PDR)
     - pass
     - 16 s
     - Other stage counts. The controller reset. The seven-cycle credit round trip.
   * - Isolation is high in the cycle before either internal reset asserts, except at
       power-up, and each internal reset releases before its isolation drops
       (``a_*_iso_first``, ``a_*_iso_in_reset``, ``a_*_release_first``)
     - ``ol_rst_ctrl``
     - prove (PDR, asynchronous inputs)
     - pass
     - 2 s
     - Metastability, and pulses shorter than a flop can take, which a model without delays
       cannot show.
   * - Both inputs low, also between two edges, find both internal resets asserted and both
       sides isolated at the next edge (``a_powerup_at_once``). Each internal reset is released
       at the third edge after its input rises and never earlier, power-up included
       (``a_*_release_not_early``, ``a_*_release_due``)
     - ``ol_rst_ctrl``
     - prove (PDR, asynchronous inputs)
     - pass
     - 2 s
     - The assertion at the fourth edge.
   * - The capture table never holds a row twice or a must row, no bit in more than two of its
       rows, and no entry on the forced I/O bit. The must rows fill in order, differ, and
       overflow only when both are taken (``a_row_once``, ``a_row_not_must``,
       ``a_bit_two_rows``, ``a_forced_purged``, ``a_must_order``, ``a_must_distinct``,
       ``a_must_over_full``)
     - ``ol_bira``
     - prove (k-induction, depth 3)
     - pass
     - 17 s
     - The search and its verdicts. Other geometries.
   * - With in-field windows, the macro port has one user in every cycle and mode. A
       functional access carries the request's own fields, test ops take the port only in
       service or once owned, and window saves and restores only in service, row opens of a
       repair window included (``a_port_*`` of ``ol_collar_order_check``)
     - ``ol_collar`` with windows
     - prove (k-induction, depth 6)
     - pass
     - 11 s, one job for these three rows
     - Rows of four words, register stages
   * - Ops reach the macro in queue order. At its credit every op accesses the macro exactly
       when it is an in-range read or write, at its own mapped address, in its direction and
       with a full mask (``a_order_access``, ``a_order_addr``)
     - ``ol_collar`` with windows
     - prove (k-induction, depth 6)
     - pass
     -
     - Test data values
   * - One credit per queued op and never more, the queue count equals the ops not yet
       credited, and the queue is empty whenever the collar is test-idle
       (``a_credit_queued``, ``a_queue_count``, ``a_idle_empty``)
     - ``ol_collar`` with windows
     - prove (k-induction, depth 6)
     - pass
     -
     - Register stages
   * - A restore, from a close at the queue head (of a window or a row open) or the collar's
       own after a flush, goes at most 3 cycles without a write whatever the functional side
       requests, and every word of the window is back in service within 32 cycles of its start
       (``a_restore_*`` with ``STALL_LIMIT`` 3, ``ol_collar_restore.sby``)
     - ``ol_collar`` with windows
     - prove (k-induction, depth 6)
     - pass
     - 14 s
     - Slides, whose restores share the bound but are not counted
   * - The steal rule's own bound: a restore, also the first half of a slide, goes at most 2
       cycles without a write, and a full window is back in service within 24 cycles of its
       start (``a_restore_*`` with ``STALL_LIMIT`` 2, ``ol_collar_progress.sby``). The save
       order that this needs holds in every state (``l_span``, ``l_save_top``,
       ``l_save_alone``, ``l_restore_ready``), and so do the live words and the base of the
       window at every step of the window command at the queue head (``l_live_run``,
       ``l_kinds``, ``l_bases``, ``l_window_base``)
     - ``ol_collar`` with windows
     - prove (k-induction, depth 6)
     - pass
     - 14 s
     - The saves of an open or slide, which no property times
   * - Every functional read of a word in service returns the last functional write of each
       of its bits, through opens, row opens, slides, closes, the collar's own restore after a
       flush, and a row repair taken while the window holds the row (``a_data_read``,
       ``ol_collar_data.sby``)
     - ``ol_collar`` with windows and a macro model
     - prove (k-induction, depth 6)
     - pass
     - 31 s
     - Spare I/O changes in service, which the controller never makes. Reads while claimed or
       dirty, which are refused.
   * - During a soft or row repair, the image that holds every slot equals the image kept by the
       earlier rule, which wrote the chain's bits into every slot but the target's new field, for
       every collar with its repair loaded and for the memory of every row request it chooses an
       entry for (``a_image_same``, ``a_row_pick_same``). Between operations the image of a
       loaded collar is its register (``l_image_register``)
     - ``ol_repair`` with two collars, their chain stages and the scheduler's view
       (``ol_repair_image``)
     - prove (k-induction, depth 6)
     - pass
     - 56 s
     - More than two memories. The reset sequencer is replaced by its contract, and the
       scheduler, walk and BIRA by the assumptions listed below
   * - Every cover statement of a checker and harness is reached (``*_cover.sby``)
     - all eight, the window harness twice (with and without the macro model)
     - cover (depth 12 to 30)
     - pass
     - 3 to 47 s, the window harness 234 and 360 s
     -

Together these cover what random simulation reaches least easily. In-order delivery through
the collar queue is ``a_order_*`` of the window harness, and the engine's own order is
``a_order_*`` of ``ol_march``. Exclusive ownership of the macro port is ``a_port_*`` of both
collar jobs. Nothing is lost or duplicated in the credits (``a_credit_*`` of ``ol_march`` and of
the collar jobs, ``a_staged_credit``), in the expectation queue (``a_queue_count``,
``a_compare_count`` and ``a_tracked_compare`` of ``ol_resp``) or in the fail FIFO (``a_order``,
``a_count`` and ``a_retire`` of ``ol_diag``). That no functional write is lost or served
twice through a window is ``a_data_read``. The repair window of a
software repair in service is part of each window job, because the harness sends
``OP_ROW_OPEN`` like any other window command, and the data job lets the controller take a
spare for the row while it is open. Its cover job reaches a checked read of a word that the
repair window moved into a spare row at cycle 11 (``c_data_spare``).

Progress of a window's restore under a functional request in every cycle is ``a_restore_*``.
The bound follows from the steal rule: a restore that is ready is blocked for at most two
cycles and issues in the third. It holds only if a restore is always ready, that is, if the
lowest live word of the window, which a restore takes first, already has its save data. Saves
run upwards from the base, so the one word whose data can be in flight is the highest live word
(``l_save_top``). It is also the lowest only right after the first save of an open, while the
open is still at the queue head and no restore can be due (``l_save_alone``). With every live
word within eight words of the base (``l_span``), a due restore is therefore always ready
(``l_restore_ready``), no more than 2 cycles pass between restore writes, and a restore takes
at most 3 cycles per word, 24 for a full window. The length is stated as the number of cycles
in which the restore is pending (``a_restore_length``), because a close whose eight words are
each blocked twice takes exactly 24 cycles. A cover run of the progress harness at depth 48
reaches it at cycle 35, which showed that an earlier form of the property, which also checked
the count in the cycle after the last write, could never pass.

k-induction at depth 6 did not close on the four save-order invariants alone. Its
counterexample started from a state that no run reaches, a slide at the queue head with its
step count at 2 while all eight words are live. We therefore give the live words of every
window command at every step (``l_live_run``). They form one run of offsets from the base. An
open has saved the words below its step, a slide has restored the words below its step and
then saved up to it, and a close or the collar's own restore takes the run from the bottom.
Between commands the run is the window last opened (none, all eight words or one row), and a
model of the window before each queued op (``l_kinds``) tells which. For example, a slide at
the head at step 2 has offsets 2 to 7 live, and at step 5 offsets 0 to 4 of the new base.
These invariants alone were still not inductive. Each counterexample to induction started from
a state that the controller never makes: the collar's own restore with ops queued behind it, a
slide or close queued with no window open, a row open at its fourth step, or an open at an
unaligned base. The job therefore also proves that from a flush until the collar is test-idle
nothing is queued and the controller has no window open (``l_settle_empty``). It also proves
that the own restore runs with the step count at zero (``l_own_restore``), that the step count
is zero unless a window command is at the queue head (``l_step_head``), and that only service
has a window open and only claimed mode owns the port (``l_mode``). ``l_kinds`` also requires
every queued window command to be one the controller may send after the ops ahead of it, and an
open to be aligned and in range. For an open at the head, ``l_live_run`` also holds its base
and, for a row open, a step below two. With these, k-induction at depth 6 closes. Bitwuzla
decides it in seconds, while Yices did not finish the induction step within 10 minutes on the
loaded machine. A planted steal after three blocked cycles fails the job, and bounded checking
reaches the failure at cycle 8. The restore job (``ol_collar_restore``) still proves the looser
bound of 3 cycles and 32 for a full window without the save order.

The image harness wires ``ol_repair`` to two collars as the top does. The capture, shift and
update strobes pass two stages per collar, which clear while the collars are isolated, and each
collar has its chain input flop and closes its own chain inputs on the controller's isolation.
The controller sees the repair-loaded flags through the collar's status register and the
scheduler's view, which is cleared while the collars are isolated and valid ``VIEW_FILL``
cycles after a controller reset. The resets and isolation levels are inputs held to the
sequencer's contract from the design notes: each reset follows a cycle of isolation unless both
assert together, isolation that rises alone is followed by the reset, and a collar reset lasts
at least two cycles. ``ol_repair`` gets the power-up reset too, the OR of the two resets here,
because it keeps a fuse request through a reset of either side until its acknowledge. The fuse acknowledge and data are free,
and the harness's own image takes a fuse answer only while the sequencer waits in
``ST_FUSE_REQ``, as the unit does, so an answer still owed from before a controller reset loads
neither image. The other inputs are free except for what the rest of the controller
guarantees. A boot request rises only in the cycle after the valid view shows a collar without
its repair, and falls in the cycle after a collar reset. No BIRA load or row repair comes
before the view is valid, because both follow a run or walk that waits for it. BIRA results
stand still during their load, and BIRA loads and row repairs name memories of the build. A
row repair names a memory with a valid image and its repair loaded, except in the isolation
cycle before a collar reset and the first cycle of the reset, which the walk needs to see it. The ``l_*`` invariants carry the induction. The main one states that,
while a rotation runs undisturbed, the loop of ``34*N+1`` flops holds the captured registers
still to come below the bits already shifted in, with the pads of the captured part left open.
It is written in collar time, on the sequencer step that reaches the collars three cycles after
the state that sends it, and further invariants tie the strobes in flight, the steps and the
settle count to that state. Unlike the other jobs, this one has not been shown to fail on a planted
fault yet. The shortest trace that reaches a repair with loaded collars is about 90 cycles long,
and bounded checking of a copy that took a row repair's new field into the image during the
rotation reached cycle 48 before the 1800 s time-out of its job file.

The done check found that an abort arriving in the drain phase, in the cycle the last credit
came home, raised ``done_o`` twice, the first time with ``busy_o`` still high. The scheduler
sends such an abort when software aborts in the last cycles of a batch. The engine now takes an
abort only in its fetch and run phases.

Each proof was shown to fail. We planted one fault at a time in a copy of the unit and ran its
job. For the k-induction jobs we ran 24 cycles of bounded checking instead, with the ``l_*``
invariants left out, so that the properties themselves catch the fault. The faults in the
window's progress and data ran as 16 cycles of bounded checking of their own job. Every run
gave a counterexample.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Failed
   * - ``ol_collar`` owns the port in the cycle after a claim that met a read
     - ``a_owned``, ``a_port_owned``
   * - ``ol_collar`` issues test ops in dirty mode
     - ``a_port_exclusive``
   * - ``ol_collar`` lets a claimed memory's functional request reach the macro
     - ``a_port_test``, ``a_owned``
   * - ``ol_collar`` drops the credit of an op that follows a read
     - ``a_queue_count``
   * - ``ol_collar`` does not count a dequeue in a cycle with an enqueue
     - ``a_queue_count``, ``a_credit_queued``
   * - ``ol_collar`` leaves a bubble after each read
     - ``a_progress``
   * - ``ol_collar`` gives no ``rvalid`` to refused reads
     - ``a_rvalid``
   * - ``ol_march`` issues without a credit
     - ``a_credit_bound``
   * - ``ol_march`` always steps the index up
     - ``a_order_index``
   * - ``ol_march`` skips a slot in four-op elements
     - ``a_order_step``
   * - ``ol_march`` ignores ``abort_i`` in the cycle it arrives
     - ``a_abort_quiet``
   * - ``ol_march`` takes an abort in its drain phase
     - ``a_done``
   * - ``ol_resp`` pops twice on a fence
     - ``a_compare_count``
   * - ``ol_resp`` pushes reads beyond the memory's size
     - ``a_queue_count``
   * - ``ol_resp`` takes the signature feedback from the wrong bit
     - ``a_misr``
   * - ``ol_diag`` pops the newest entry first
     - ``a_order``
   * - ``ol_diag`` counts one entry too few as free
     - ``a_free``
   * - ``ol_diag`` drops a fail that meets a pop
     - ``a_count``
   * - ``ol_stage`` clears only its first register
     - ``a_stage_delay``
   * - ``ol_collar`` returns a credit when an op enters an empty queue
     - ``a_staged_queue``, ``a_staged_credit``
   * - ``ol_rst_ctrl`` asserts reset together with isolation
     - ``a_*_iso_first``
   * - ``ol_rst_ctrl`` drops isolation together with the release
     - ``a_*_release_first``
   * - ``ol_collar`` loads the queue head from two entries past the one dequeued
     - ``a_order_access`` (24 cycles of bounded checking)
   * - ``ol_collar`` steals the port only after three blocked cycles
     - ``a_restore_stall`` (16 cycles of bounded checking, failed at cycle 8)
   * - ``ol_collar_window`` writes a functional write into its shadow entry without the bit
       mask
     - ``a_data_read`` (16 cycles of bounded checking, failed at cycle 8)
   * - ``ol_collar_window`` saves one word fewer for a row open
     - ``a_data_read`` (16 cycles of bounded checking, failed at cycle 12, after the controller
       took a spare for the row)
   * - ``ol_rst_ctrl`` takes its request from the first synchronizer flop
     - ``a_ctrl_release_not_early``
   * - ``ol_rst_ctrl`` holds a side in reset one edge longer while the other side enters reset
     - ``a_ctrl_release_due``
   * - ``ol_bira`` inserts a second bit of a table row as a new entry
     - ``a_row_not_must``
   * - ``ol_bira`` keeps the table entry of a row that becomes a must row
     - ``a_row_not_must``
   * - ``ol_bira`` never finds two table rows on one bit
     - ``a_bit_two_rows``
   * - ``ol_bira`` keeps the entries of the bit it forces onto the spare I/O
     - ``a_forced_purged``

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/`` and reports every cover point.
The simulator counts no line or branch coverage, so the target builds the testbenches with
Verilator instead. ``dv/coverage/run.py`` builds each testbench of ``dv/coverage/coverage.list``
once: the top-level testbench at ``NUM_MEMS`` 16, the chain of four instances and the three unit
testbenches. Every run of the list then starts the build of its testbench with ``+test=`` and
``+seed=``. A unit testbench also gets ``+verilator+rand+reset+2``, so that its registers and
memories start from values drawn from the seed. The top-level testbench and the chain start
from zeros (``+verilator+rand+reset+0``). Their ``rst_ni`` is low from time zero, and Verilator
sees no falling edge there, so a reset synchronizer that starts at one leaves reset at the first
clock edge and the assertions fire on random state. The runs go in parallel, one per core. A
run passes as it does in the simulator, by its ``TEST PASSED`` line and no error.

The list holds the unit-testbench tests of the test list but ``bira_entry_zero`` and the three
``soft_walk_writes`` runs, nine top-level tests at ``NUM_MEMS`` 16 and two chain tests,
each with the seed of its first line in ``dv/tests/tests.list``. The top-level
tests were picked to reach every block of the design: the March engine and its faults,
microcode, registers over APB and JTAG, resets, the fuse load, BIRA, in-field runs with soft
repair, software repair and the soak test. The chain tests add the TAP in BYPASS and IDCODE
with four instances on one chain. The one-memory build is left out. Its RTL is the same code at
a smaller size, and a second top-level build would add its whole build time. A second block of
the list holds the directed corner tests (``tap_state_walk`` to ``fifo_pop_gaps`` in the table
of tests, but ``infield_walk_aborts``) and seven short tests that reach the meeting of APB and
TAP accesses, a full fail FIFO, software repair paths and an in-field member skipped for its
weight (``infield_group_budget``). A third block holds three short tests of the reset and
repair ports: ``fuse_slow_rst``, ``sw_repair_no_free_irq`` and ``release_wait_sw_repair``, which
alone reach the wait on a fuse answer owed from before a controller reset, the refusal of a
free-row request with no free entry and ``c_release_wait_taken``. Ten long runs whose lines,
branches and cover points the
other runs of the list all reach were taken out of it, and its header names them. They still
run in the test list.

The logic BIST is measured in the same target with runs of its own. The runner takes it as a
second suite, given after ``--suite`` with its list ``dv/coverage/lbist_coverage.list``, its RTL
list, its top-level testbench ``tb_lbist`` with the parameters ``CHAINS`` and ``CHANNELS`` and
its C files, and builds and runs it with the same flags. Its runs and figures are described in
the logic BIST verification document, section "Coverage".

``verilator_coverage`` merges the runs' data into ``build/coverage/merged.dat`` and writes
annotated sources to ``build/coverage/annotated``. The script reads the merged file and folds
all instances of a module together: a line counts as hit when any block that contains it ran
in any instance, and a branch is each arm of an ``if`` or ``case`` that Verilator counts. The
testbenches, models and bound checkers are excluded in ``dv/coverage/ol_coverage.vlt``, so
the figures are of ``rtl/`` only. Each line listed in ``dv/coverage/exclusions.tsv`` leaves the
counts, with its reason. Only lines that no input reaches in the measured build are listed: the
two constant functions that build ``GEOM_MIXED`` and the ROM banks at elaboration, default arms
of cases that name every value of their state register, and the test for unused memories, which
is constant at ``NUM_MEMS`` 16.

An exclusion names exactly one line of one file of ``rtl/``, by its text and, where that text is
not unique in the file, by an anchor. The anchor is the text of a line above it that stands
once in the file, and the excluded line is then the only line of its text within the twelve
lines after the anchor. For example, the assignment in the default arm of ``ol_online`` has the
text ``state_d = OL_IDLE;``, which also ends the walk in ``OL_END``, so it is listed with the
anchor ``default: begin``. The script resolves every exclusion before it builds anything, and an
exclusion whose file is gone, whose text or anchor stands on no line or on several, or that names
a line already excluded fails the run. Line numbers are not used, so an edit above a listed line
does not move it, and an edit of the line itself fails the run until the list follows. The
report lists the excluded lines by number.

The target is 90% of lines and 90% of branches in every
file and in total. A figure below it must be named in the known-issues list, or the target
fails. A missing tool, a failed build, a failed or timed-out run, a run that left no data file,
a failed merge or annotation, or a line of the merged file that the script cannot read also
fails it. The report ends with every cover statement, the ``OL_COVER`` properties of the RTL and
the cover statements of the bound checkers, as hit or missed, and a missed one that the
known-issues list does not name fails the target too. The testbenches have no covergroups.

Runs that differed from the simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Six runs passed in the simulator and failed in the Verilator build. Each came down to one
construct, and none was in the RTL.

.. list-table::
   :header-rows: 1

   * - Runs
     - Cause
     - Change
   * - ``fault_cfid_up``, ``infield_fault``, ``boot_fuse_load``, ``rst_mid_batch`` ("no
       functional read was checked") and ``march_cm_basic`` ("no refused read on the dirty
       memory")
     - ``tb_setup`` forked ``monitors[k].run()`` and ``traffic[k].run()`` in a loop over the
       memories, with ``k`` an automatic copy of the loop index. With Verilator's ``-O0`` the
       forked processes share one copy of ``k`` and read it after the loop has ended, so every
       monitor and traffic generator ran on memory 15 and the other memories had no functional
       traffic. This is a limitation of Verilator 5.052 at ``-O0``. The same fork in a small
       example runs correctly without ``-O0``.
     - Each monitor and traffic object forks its own ``run()`` through ``start()``. The
       simulator's output of ``march_cm_basic`` is unchanged by this, down to the per-memory
       counts.
   * - ``soft_walk`` of the collar unit testbench at seed 4
     - The traffic block (``always @(negedge clk)``) and the test thread drew from one random
       state at the same falling edges, so their order in the time step decided every number
       after it, and the two simulators ran different stimulus from one seed.
     - The traffic block has a random stream of its own. Both builds then print the same
       counts for seeds 1 to 16.
   * - ``soft_walk`` of the collar unit testbench at seed 40, found while checking the above
     - The testbench preloaded the macro at time zero through the backdoor, which follows the
       macro's repair inputs. In the simulator those are unknown at time zero and remap nothing.
       In Verilator the collar's repair register holds random bits until the first clock edge in
       reset, so a preload could land in a spare row.
     - The preload waits three clock edges in reset.

Note that ``watch_members`` in the in-field tests still forks in a loop the same way. It works
only because the coverage build no longer uses Verilator's ``-O0`` (see below), so that option
must not come back.

Build time
~~~~~~~~~~

The full Verilator build of the top-level testbench took about twenty minutes before this
target existed. We tried the following on the 16-memory build. The machine was heavily loaded
by other jobs during these runs (load average above 100 on eight cores), so the times are long
and only the sizes compare well.

.. list-table::
   :header-rows: 1

   * - Change
     - Result
   * - Verilator's ``-O0``, ``-O0`` for the C++ compiler, line and user coverage
     - Verilator wrote a C++ file of 67 MB whose 882,117 lines are a single function, the
       initial block that runs the tests. Every task and function of the testbench was inlined
       at each call, for example the failure report 6,278 times. The compiler had used 4
       minutes of CPU and 5 GB after 22 minutes and was stopped. ``--output-split`` splits
       files and so leaves this function whole. ``--output-split-cfuncs`` was not tried.
   * - ``no_inline -task`` in a configuration file
     - Refused by Verilator 5.052 ("Unsupported: no_inline for tasks").
   * - ``public -module "tb" -task "*"``
     - Refused, because the pattern also takes the DPI imports of the testbench.
   * - ``public`` by name for every task and function of ``tb`` and every function of
       ``ol_tb_pkg``, which keeps them out of line
     - Verilator itself had not finished after 5 minutes of CPU and 2.8 GB, against about a
       minute and a half for the default build, and the 1800 s build time-out ended it. Not
       kept.
   * - ``--x-assign unique --x-initial unique``
     - Kept, so that ``+verilator+rand+reset+2`` draws the initial values of a unit testbench
       from the seed. No effect on the build time was measured.
   * - One build per configuration shared by every test through ``+test=``
     - The testbench already chose its test at run time, so every run of a build reuses it.
   * - ``/*verilator no_inline_task*/`` in every task and function of the testbench that does
       not fork, with ``-Wno-IMPURE``
     - Verilator refuses the comment in a task that uses module variables (``IMPURE``) unless
       that warning is turned off. With it off, the largest C++ file is 3 MB and the build
       compiled. Tasks that fork, and every task that calls one, were left inline, so each test
       task is still inlined into the test dispatch but the helpers it calls are not.
   * - ``--output-split 20000 --output-split-cfuncs 2000``
     - Kept together with the comment, so the C++ is spread over many files that compile in
       parallel.
   * - Verilator's default optimisation, ``OPT_FAST=-O1 OPT_GLOBAL=-O1`` and ``OPT_SLOW=-O0``
       for the C++ compiler
     - Kept. With ``-O0`` everywhere five runs hit the 600 s run limit. Now the longest
       top-level run (``infield_soft_repair_exhausted``) takes 215 s and ``soak`` 78 s at a load
       average near 100. The build of the march unit testbench took 172 s against 89 s, and the
       top-level build about 30 minutes at that load.
   * - ``bira_random_short``, the first 2,000 of the 20,000 maps of ``bira_random``
     - ``bira_random`` of the BIRA unit testbench still passed 600 s, so the list runs this
       shorter variant. The agreement figure over all maps stays with the simulator's run.

``make coverage`` therefore builds with Verilator's default optimisation, compiles the code that
runs every cycle with ``-O1`` and the rest with ``-O0``, keeps the testbench's helpers out of
line and splits the C++. The coverage counters are inserted before Verilator optimises, and
they survive it. The ``march_cm_up`` and ``abort`` runs of the march unit testbench gave the
same line, branch and cover-point figures in both builds, and the same hit or missed state for
each of the 415 points. Ten counts of combinational blocks differed, because ``-O0`` evaluates
them more often.

Two further things in the testbench had to change for the Verilator build, without touching a
check. Verilator 5.052 cannot format an unpacked struct with ``%p``, so repairs, fail-log
entries and expected results are printed field by field through ``repair_text``, ``log_text``
and ``result_text``. And the forked counting loop of ``count_macro_accesses`` waited on an event
of ``func_vifs[m]`` with ``m`` a task argument, which Verilator evaluated before the fork had
copied it and stopped on a null pointer. The memory index is now a module variable. Note that
``-Wno-IMPURE`` leaves Verilator free to order a module variable written by an out-of-line task
differently from the simulator. Every run must still pass its own checks, so such a difference
would show as a failed run and not as a wrong figure.

The chain bench did not compile in the optimised build. Verilator inlines each macro model into
its node, and the node has four parameterisations in the chain (``INDEX`` 0 to 3). The
``fault_t`` struct declared inside ``ol_mem_model`` then came out once per node, in four headers
under one C++ name, and the compiler refused the second definition. The top-level testbench has
one node, so it never showed there. ``dv/coverage/ol_coverage.vlt`` keeps ``ol_mem_model`` out of
line (``no_inline``), which writes the struct once per macro geometry, and the four chain tests
are in the list again.

Results
~~~~~~~

``make coverage`` ran in the ``.ci/run`` of the released tree with every run of the present list,
and all 94 runs of the three blocks passed in 557 s. The figures below are from the merge of all
runs, with every instance folded together and the exclusions of ``dv/coverage/exclusions.tsv``
applied. The report also lists the files of ``ol_lbist``, its clock cells and ``ol_lockstep``.
They are left out of the table and of its total, which are those of ``ol_mbist``.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``rtl/ol_apb.sv``
     - 155 of 155 (100.0%)
     - 51 of 52 (98.1%)
   * - ``rtl/ol_apb_cfg.sv``
     - 21 of 21 (100.0%)
     - 30 of 30 (100.0%)
   * - ``rtl/ol_apb_view.sv``
     - 19 of 19 (100.0%)
     - 6 of 6 (100.0%)
   * - ``rtl/ol_bira.sv``
     - 114 of 114 (100.0%)
     - 42 of 42 (100.0%)
   * - ``rtl/ol_collar.sv``
     - 144 of 144 (100.0%)
     - 65 of 66 (98.5%)
   * - ``rtl/ol_collar_window.sv``
     - 55 of 55 (100.0%)
     - 32 of 32 (100.0%)
   * - ``rtl/ol_diag.sv``
     - 31 of 31 (100.0%)
     - 12 of 12 (100.0%)
   * - ``rtl/ol_fifo.sv``
     - 13 of 13 (100.0%)
     - 8 of 8 (100.0%)
   * - ``rtl/ol_march.sv``
     - 114 of 114 (100.0%)
     - 56 of 56 (100.0%)
   * - ``rtl/ol_mbist.sv``
     - 7 of 7 (100.0%)
     - 8 of 8 (100.0%)
   * - ``rtl/ol_online.sv``
     - 137 of 138 (99.3%)
     - 80 of 88 (90.9%)
   * - ``rtl/ol_pkg.sv``
     - 34 of 34 (100.0%)
     - 6 of 6 (100.0%)
   * - ``rtl/ol_repair.sv``
     - 200 of 209 (95.7%)
     - 83 of 90 (92.2%)
   * - ``rtl/ol_resp.sv``
     - 17 of 17 (100.0%)
     - 10 of 10 (100.0%)
   * - ``rtl/ol_retain.sv``
     - 23 of 23 (100.0%)
     - 13 of 14 (92.9%)
   * - ``rtl/ol_rst_ctrl.sv``
     - 22 of 22 (100.0%)
     - 10 of 10 (100.0%)
   * - ``rtl/ol_rst_sync.sv``
     - 4 of 4 (100.0%)
     - 4 of 4 (100.0%)
   * - ``rtl/ol_sched.sv``
     - 116 of 116 (100.0%)
     - 61 of 64 (95.3%)
   * - ``rtl/ol_sched_collars.sv``
     - 74 of 74 (100.0%)
     - 30 of 30 (100.0%)
   * - ``rtl/ol_sched_fit.sv``
     - 24 of 24 (100.0%)
     - 14 of 14 (100.0%)
   * - ``rtl/ol_sched_requests.sv``
     - 11 of 11 (100.0%)
     - 11 of 12 (91.7%)
   * - ``rtl/ol_sched_results.sv``
     - 14 of 14 (100.0%)
     - 26 of 26 (100.0%)
   * - ``rtl/ol_stage.sv``
     - 10 of 10 (100.0%)
     - 2 of 2 (100.0%)
   * - ``rtl/ol_sync.sv``
     - 4 of 4 (100.0%)
     - 4 of 4 (100.0%)
   * - ``rtl/ol_tap.sv``
     - 78 of 78 (100.0%)
     - 64 of 64 (100.0%)
   * - total
     - 1,441 of 1,451 (99.3%)
     - 728 of 750 (97.1%)

Every file reaches 90% of lines and of branches. ``rtl/ol_online.sv`` reaches 99.3% of its lines
and 90.9% of its branches. Its eight branches that no run takes are the waits of ``OL_OPEN``,
``OL_FENCE``, ``OL_SLIDE``, ``OL_CLOSE``, ``SV_OPEN``, ``SV_FENCE`` and ``SV_CLOSE`` for the engine to
take a window command, and a collar reset while the walk selects or ends or while a repair
window runs with no walk. The walk sends a window command only with the engine idle, after a
state that waits for the memory's credits or its fence beat, and in every run the engine took
the command in its first cycle. These arms are no defaults, so they stay in the counts. The one
line it misses is the empty default arm of the row result, the arm of a row update cancelled by
a collar reset, which the walk ignores.

The runs hit every one of the 79 cover points that simulation can reach, and ``make formal``
reaches the four that stand in the proof harnesses (see below). The full list is at the end of
``build/coverage/report.txt``.

Cover points
~~~~~~~~~~~~

The cover points of the report are those that a simulation can reach: the ``OL_COVER``
properties of the RTL and the cover statements of the checkers bound into the testbenches. A
cover that only a free environment reaches stands in the proof harness of its unit instead
(``ol_diag_formal``, ``ol_resp_formal``), where the cover job of ``make formal`` must reach it like
every other cover of that harness. Thirteen points were missed before this list had its present
tests. They came out as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Outcome
   * - ``c_pop_empty`` of ``ol_diag``
     - Moved to the ``ol_diag`` harness and reached at step 2 of ``ol_diag_cover``. The
       register file pops the fail FIFO only while it holds an entry (``a_pop_nonempty``), so
       no top-level input reaches it, and ``ol_diag`` has no unit testbench.
   * - ``c_inject_held`` of ``ol_march``
     - Hit by the engine unit test ``inject``, which injects at a held boundary. At the top
       level the walk injects only while the engine is idle (``a_inject_idle`` of
       ``ol_online``).
   * - ``c_exhausted`` of ``ol_repair``
     - Hit by ``infield_walk_corners``, whose last free-row request finds both entries in use.
   * - ``c_queue_full`` of ``ol_resp``
     - Removed. The expectation queue holds 16, and the engine's eight credits, two request
       stages, the macro and two return stages keep at most 13 expectations of a memory
       outstanding. It named the same state as ``c_full`` of the comparator checker below.
   * - ``c_full`` and ``c_tracked_late`` of the comparator checker
     - Moved to the ``ol_resp`` harness and reached at steps 18 and 6 of ``ol_resp_cover``.
       ``c_full`` is the full queue above. In simulation the checker follows the first
       expectation after reset, which has none ahead of it, so no tracked expectation has three
       ahead.
   * - ``c_late_pop`` of the fail FIFO checker
     - Moved to the ``ol_diag`` harness and reached at step 18. In simulation the checker
       follows the first entry after reset, which sits in slot 0, so the write pointer never
       wraps below it.
   * - ``c_push_pop_nearly_full`` of the fail FIFO checker
     - Hit by ``fifo_pop_gaps``, where a pop meets the push of the entry that the pop before
       it freed.
   * - ``c_retention_head`` of the fail FIFO checker
     - Hit by ``fifo_pop_gaps``, whose first two entries after power-up are retention fails.
   * - ``c_down``, ``c_four_slots`` and ``c_mask_shrunk`` of the engine checker
     - These were written for the harness's four indices and two memories. They now state what
       they mean at any size: a descending element reaching the base index of a run over more
       than one index, the fourth slot of an element in a batch of more than one memory, and an
       operation of a run that has lost a memory at a boundary. ``ol_march_cover`` still
       reaches them (steps 6, 8 and 7). In simulation every March C- run hits ``c_down``,
       ``ram_program`` hits ``c_four_slots`` and ``hold_mask`` hits ``c_mask_shrunk``.
   * - ``c_injected_idle`` of the engine checker
     - Hit by ``inject`` and by ``infield_walk_corners``, whose walk of memory 15 sends its
       window commands while the engine is idle.

Mutants
-------

A mutant is a one-line fault of the RTL that some test must catch. ``dv/mutants/mutants.tsv``
holds one row per mutant with its unit, file, line, old and new text and the test that is to
catch it. ``dv/mutants/draw.py`` drew the first thirty lines with ``shuf`` from a fixed seed,
half of them from control logic (assignments in ``always`` blocks and ``if`` and ``case``
conditions) and half from the rest, and picked each fault from a fixed list of operators:
inverted condition, swapped ``==`` and ``!=``, a constant off by one, swapped ``&&`` and ``||``,
a dropped term, a bit stuck at one and a swapped state name. A later draw only adds rows. It can
be limited to some units and to the lines changed since a commit, for example::

   python3 dv/mutants/draw.py --count 6 --seed olivenite-2 --units ol_bira --since 54e0b37

``make mutants`` applies each row of a unit listed in ``dv/mutants/units_enabled`` to a copy
of ``rtl/`` under ``build/mutants`` and runs the row's test in every configuration that the
test list gives it. Every line of that test runs, so a row names the shortest test that we have
seen kill it, which need not be the test it was first judged with. First it runs every named
test on the unchanged RTL, and stops if one of them fails. A row is killed when its test fails
by its own check, an assertion (the bound formal checkers included) or the testbench's cycle
watchdog. A row that survives without a waiver fails the target. So does a row that cannot be judged: its line is gone, the copy does
not build, or the runner's wall-clock time-out ended the test. Such a row leaves the table. A
line that moved is found by its text if that text is unique in the file, and otherwise its line
number must be updated. At most two rows may be waived, each with its reason in the status
column. A survivor that has no test yet and no waiver left is marked ``known`` with its reason
and listed in the known-issues list, and the target reports it apart without failing.

A row whose test column says ``eqy`` is not simulated. The script reads the unit and its
mutated copy as synthesis reads them, so the assertion code leaves both, and eqy must prove the
two equivalent. Row 37 changes only a term of a window assertion, so no test can catch it and it
is proved this way instead.

A row whose test column says ``miter`` is not simulated either. The script reads the unit and
its mutated copy from the block's file list as synthesis reads them and joins them in a miter,
where both share every input and an assertion requires every output to be equal.
``rst_ni`` is held low in the first cycle, so both start from reset, and SymbiYosys must prove
the assertion unbounded (``abc lcorr`` then ``pdr``) within 600 s. Only a pass counts, and a counterexample, an
undecided proof or the time limit fails the row. Rows 10 and 36 change only code that feeds
assertions, so their proofs show that the unit's logic is untouched. Row 86 holds because the
skid register of ``ol_ls_fetch`` is loaded only while its output register is full.

Results
~~~~~~~

The rows below were judged by ``make mutants``, on the whole table before the soft-repair
changes merged, on subsets of rows afterwards and on the whole table again once row 99 joined.
The runs before row 99 raised the test time-out to 1500 s on the loaded machine. Rows 10 and
36 were waived with their reasons until the miter route proved both equivalent.

.. list-table::
   :header-rows: 1

   * - Rows
     - Result
   * - The thirty rows of the first draw, before the soft-repair merge
     - 29 killed, row 10 waived
   * - ``ol_sched`` rows 6, 8, 9, 11, 12, 13 and 20, after the merge
     - all killed
   * - Row 33 (``sw_repair_in_service``) and row 38 (``sw_repair_offline``)
     - killed
   * - Row 35
     - did not build (a stuck bit on an enumerated result) and left the table, and row 39
       was drawn in its place
   * - Row 37
     - proved equivalent by eqy (102 partitions)
   * - Row 36
     - waived as equivalent at first. eqy had proved 664 of about 4,000 partitions of
       ``ol_bira`` when it was stopped, and a run with every partition merged into one did not
       finish in 900 s. The loop only feeds the slice invariants, and both of its results stay
       the same for every table state (see below), so ``bira_entry_zero`` survives it as
       expected
   * - Rows 10 and 36
     - proved equivalent by the miter route (111 s and 311 s on the loaded machine), so neither
       is waived any longer
   * - Row 34
     - killed by ``rst_first_cycle`` at both configurations, in a run with ``ol_online`` added to
       a copy of the units list. It had survived ``rst_first_cycle`` before that test read
       ``IRQ_STATUS``, and ``infield_soft_repair_after_rst``, ``rst_mid_batch``,
       ``infield_rst_ctrl`` and ``bira_status_clear``
   * - Row 39
     - survived ``infield_soft_repair``, ``sw_repair_in_service`` and
       ``boot_during_soft_repair``, ``infield_soft_repair_in_spare``,
       ``infield_soft_repair_exhausted``, ``infield_soft_repair_spare_fail``,
       ``infield_window_edge_soft_repair``, ``sw_repair_live_window``,
       ``infield_cm_time_soft_repair``, ``infield_soft_repair_after_rst`` and
       ``infield_mem_rst_during_repair``, and then ``repair_words_sw_repair`` at both
       configurations. eqy found the unit and the mutant different within 2 cycles from a free
       start, where the chain can return any bits
   * - Rows 2, 6, 11, 13, 20, 23, 27 and 33, after the two-stage fit, the collar's elaboration
       checks, the geometry lookup and the repair image change moved their lines
     - all killed
   * - Rows 5, 6, 7, 8, 11, 13, 14, 15, 16, 17, 20, 23, 25, 27, 28, 29, 31, 32 and 33, each
       against the shorter test that now stands in its test column, to cut the time of
       ``make mutants`` (the tests they had before also kill them)
     - all killed
   * - Row 99
     - killed by ``infield_soft_repair_in_spare`` at both configurations. It survived
       ``sw_repair_free_row_named``, ``sw_repair_no_free_irq``, ``fuse_slow_rst`` and
       ``infield_soft_repair_spare_fail``, because a software free-row request is refused for
       either answer, and only the in-field walk marks the memory exhausted for a row already
       in a spare
   * - Rows 5, 6, 11, 13, 15, 20, 27, 33 and 99, after the fuse request, free-row and TAP
       changes
     - all killed
   * - The whole table, after row 99 joined
     - 28 killed, and rows 10, 36 and 37 proved equivalent

Rows 9, 12 and 34 then left the table, because their lines are gone: the scheduler's and the
in-field walk's registers were packed into structs when ``ol_sched`` was split, so each of them
is now one assignment of a whole struct. Row 11's line is the same assignment under the packed
name (``run_d.hold``), so its text follows the new name, and row 8's line moved with the BIRA
bookkeeping to ``ol_sched_results.sv``. Row 38 left later, because the geometry lookups of
``ol_repair`` and ``ol_online`` now go through the package function ``ol_geom``, which indexes
the geometry array instead of looping over the memories. The table keeps 32 rows.

The two results of the row 36 loop are the same with the loop starting at 1. A pair of entries
that share a row is still found, because entry 0 is still compared with every other entry while
it is the outer index. A bit held by three entries still gives its lowest
entry a count of two, because that entry's count only lacks entry 0 when entry 0 is not among
the three.

Row 39 held the image of every slot during a soft or row repair, where the unit then held only
the target's new field, and it survived every test. ``ol_repair`` now holds every slot during
those repairs, so the term the row changed is gone and the row left the table. The image of a
loaded collar already equals its register when such a repair starts, because the scan after
``rst_ni`` refills it and, after ``mem_rst_ni``, the boot run writes every memory's image from
its fuse record, so the bits the chain would write are the bits the image holds. The job
``ol_repair_image`` of ``make formal`` proves this in the system (see "Formal proofs"), and the
table keeps 31 rows.

Row 23 left because its line is gone: ``fuse_req_o`` no longer follows the sequencer's state,
since the request is now held through a reset until its acknowledge. Row 99 was drawn in its
place from the changed lines of ``ol_repair`` and ``ol_sched_collars``::

   python3 dv/mutants/draw.py --count 1 --seed olivenite-3 --units ol_repair ol_sched_collars --since 56652cf

Test plan
---------

The top-level testbench (``dv/tb/tb.sv``) holds ``ol_mbist`` with the default ``GEOM``, one
macro model per memory with that memory's geometry, and the fuse box model. ``clk_i`` runs at
64 MHz. TCK runs free just under 16 MHz, with its period and phase drawn from the seed, so the
two clocks meet at a different point in every run. Each test is a task of the testbench, chosen
with ``+test=NAME`` and seeded once from ``+seed=N``. ``dv/tests/tests.list`` gives every run
with its build (``NUM_MEMS`` of 1 or 16) and seed. A run prints ``TEST PASSED`` at the end, or a
``TEST FAILED:`` line with the reason and the cycle for each failed check.

Every test starts from random macro contents, poked into the macro models and the reference
model alike. At start the testbench takes every register address from the model by its header
name and checks its own field constants against what the model exposes: the March C- and
retention words and the fuse record layout.

Tests that write a fault list at run time (random fail maps, stuck cells placed by the test, the
soak's lists) write it into the folder that ``+scratch=DIR`` names. The test runner and the
coverage script pass the run's own folder under ``BUILD``, for example ``build/test/c16``, and a
test that needs the folder and is not given one fails.

Expected results come from the reference model or from the testbench's own records, never from
the design. For each batch that the budget rule gives, the testbench calls ``olm_run`` and
takes the verdicts, first-fail records, fail log and signatures from it. The batch plan, the
skipped, cancelled and aborted verdicts and the first failing memory are worked out by the
testbench from the registers it wrote, the rule of the specification and the issue order of the
lockstep batch. Verdicts of every memory, ``STATUS``, ``IRQ_STATUS`` and the interrupt outputs
are checked after every run, and the records through the ``MEM_SEL`` view.

These checks run in every test:

- A scoreboard per memory keeps its own copy of every functional write with its bit mask, and
  checks every accepted read against it. Bits written by the test side of an offline run stay
  marked until ``RELEASE``, and an accepted read of such a bit fails. Words behind a spare that
  was never written, and all words after a collar reset, are unknown and not compared. The soft
  repair and window tests compare the reads of their in-field memories with the reference model
  instead (see "In-field walks"), because they read words that sit on injected faults.
- One functional monitor per memory watches the functional port and the macro pins of every
  memory in every test, in and out of service. Its rules are listed below.
- Concurrent assertions: ``func_rvalid_o`` exactly one cycle after a read transfer, no response
  without a transfer, zero data on a refused read, no read and write together at a macro, and
  the fuse handshake.
- An APB transfer outside reset has no wait state.
- A watchdog ends a run after 2,000,000 cycles (3,000,000 in ``soak``).

The monitor sees only pins, so it works out the collar's state from what it sees and from the
runs that the testbench starts. A production start, written over APB or through the TAP, lets
the memories of its group refuse requests from that write on, and a commit during the run does
the same for memories that it moves into the group. They return to service at ``RELEASE`` or a
collar reset. An in-field
window is inferred from the macro: a word of a memory in service counts as redirected from a
test-side read of it (its save read comes first) until a functional transfer to it is next seen
at the macro.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Rule
     - Check
   * - Read data
     - Every accepted read returns the last functional write, through windows, aborts and
       resets. Functional data is void from the fall of ``mem_rst_ni``.
   * - Refusals
     - A refused request to a memory in service fails. After ``RELEASE`` the memory is in
       service from the ``R + 3``-th cycle after the APB access cycle of the write, as the
       interface specification gives, where ``R`` is its request stages. With one cycle less,
       six runs failed on a refusal in that cycle (``collar_if_latency`` in both builds,
       ``collar_if_release_before_rst``, ``claim_under_traffic``, ``rst_mid_batch`` and
       ``soak`` seed 1), so the figure is exact.
   * - Ownership
     - A macro access in the cycle of an accepted transfer must be that transfer, with its
       address, data and mask, so no test operation meets a functional access.
   * - Shadow buffer
     - An accepted transfer that the macro does not see must be to a redirected word, and a
       test-side write to a memory in service must be too. Test writes in service do not mark
       the scoreboard, because the restore puts the functional data back.
   * - Wait bound
     - A request to a memory in service is held at most four cycles with ``func_ready_o`` low.
   * - Collar reset
     - From the fall of ``mem_rst_ni`` until ``func_ready_o`` is high again nothing is checked,
       because test operations still in the collar may reach the macro until the internal reset
       asserts four edges later.

Note that the inferred window is looser than the collar's own. A word that stays redirected
after its restore is not seen until a later read returns stale data.

We checked that the checks can fail by breaking the testbench on purpose: a fault list loaded
into the macros but not into the model, a preloaded word that differs between the two models,
and a backdoor write behind the scoreboard each failed the run at once. On a copy of the
testbench, a monitor with a wait limit of zero and one that never marks a word redirected each
failed ``infield_fault`` at once. The refusal and window rules also fired while the soak was
written, on a run started through the TAP and on test operations in the collar's reset
sequence, before the monitor was taught both. The scoreboard caught a read that met a BIRA
claim, first in soak seed 6 and then in ``bira_claim_reads``, before the collar was fixed. The ownership rule
has not fired.

Illegal builds
~~~~~~~~~~~~~~

``ol_mbist`` checks ``NUM_MEMS`` at elaboration and each collar checks its own geometry, so an
illegal build stops with an error that names the parameter. ``make lint`` elaborates the top with
``NUM_MEMS = 17`` in slang and passes only if slang refuses it with the top's own message. The
geometry checks were tried by hand in slang on collars with a bad geometry of each kind, and no
make target runs them.

Four instances on one JTAG chain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The chip has four instances of ``ol_mbist`` on one JTAG chain, and the chain testbench
(``dv/tb/tb_chain.sv``) builds that chain. Each instance sits in ``dv/tb/ol_tb_node.sv`` with
everything the top-level testbench gives one instance: its own APB master, macro models, fuse
box, functional traffic, scoreboards and register tasks. TDO of instance ``i`` drives TDI of
instance ``i + 1``, and ``strap_i`` is the instance number. A TDO that is not enabled reads as
1, as a pull-up on the board would give. TCK runs at 16 MHz. Every instance has ``NUM_MEMS`` = 2
to keep the build and the runs short, so memory 0 (4,096 words of 32 bits) carries the long runs
and memory 1 (256 words of 8 bits) the short ones.

On the chip the logic BIST (``ol_lbist``) shares the chain, so the testbench puts one instance
of it, at 64 chains and 4 channels, after the four memory BIST instances, next to TDO, with its
strap drawn from the seed. It sits in ``dv/tb/ol_tb_lbist_node.sv`` with the CUT and SoC models
of the logic BIST testbench, an APB master of its own and the logic BIST reference model.

The chain host loads all five instruction registers in one 20-bit scan. An access puts ACCESS
in the TAP it addresses and BYPASS in the others, so its data scan is 46 + 4 = 50 bits long.
Bit 0 of a scan reaches the logic BIST first, because it sits next to TDO.

The reference model keeps one state per instance, and ``olm_select`` switches between them. An
instance selects its own state at the start of each stretch of model calls. Two such stretches
must not overlap in simulation time, so steps that call the model across clock edges (setup,
fault lists, preloads and microcode writes) run one instance after the other. A prediction
that holds no timing control can run at any time, which lets the runs of different instances
overlap.

The test list names the configuration ``tb_chain``. The runner builds it once like a unit
testbench, with the file list ``dv/tb/tb_chain.f`` and ``tb_chain`` as top module.

We checked that the chain checks can fail by breaking the testbench on purpose: two straps
swapped in the expected IDCODEs, a FIFO pop cut by ``trst_ni`` after its Update-DR left
uncounted, and one cut before it counted each failed the run.

Tests
~~~~~

Status is that of the last run of the list. A failing run stays in the list until the design is
fixed.

.. list-table::
   :header-rows: 1
   :widths: 22 8 52 18

   * - Test
     - Builds
     - What it checks
     - Status
   * - ``march_cm_basic``
     - 1, 16
     - March C- on memory 0 with traffic on every memory: pass, no record, dirty memory refuses
       reads until ``RELEASE``.
     - passing
   * - ``march_cm_each_geometry``
     - 16
     - March C- on each of the sixteen memories alone.
     - passing
   * - ``fault_<kind>``
     - 1, 16
     - One run per case file on memory 0 (``sa0``, ``sa1``, ``tf_up``, ``tf_down``, ``cfid_up``,
       ``cfid_down``, ``cfst``, ``cfwd_w0``, ``cfwd_w1``, ``af_none``, ``af_extra``,
       ``af_shared``, ``retention``): March C-, then a random background, direction and address
       order with fail logging. Verdict, first-fail record and log against the model.
     - passing
   * - ``fault_multi``
     - 16
     - ``mixed.faults`` on eight memories in one batch, then the same group with logging, one
       memory per batch. First failing memory over the batches.
     - passing
   * - ``first_fail_tie``
     - 16
     - ``first_fail_tie.faults`` with March C- on memories 0 and 1 in one batch, which fail on
       the same op, then on memories 0 and 13, where memory 13 fails two ops later. Memory 0 has
       four stages and the others none. The first failing memory is 0 in both runs, as the model
       gives.
     - passing
   * - ``ucode_rwr_wdf``
     - 1, 16
     - March C- misses the w1 write disturb of ``cfwd_w1``. A RAM program with
       ⇑(r1,w1,r1) finds it at step 2.
     - passing
   * - ``either_order``
     - 1, 16
     - A read-only either-order element on placed contents finds its first fail at the low end
       ascending and the high end descending, then March C- descending.
     - passing
   * - ``addr_modes``
     - 1, 16
     - First fail column-fast and row-fast on placed contents, and ``cfid_down``, whose
       aggressor is visited before the victim in one order and after it in the other.
     - passing
   * - ``backgrounds``
     - 1, 16
     - Each background against our own table (one flipped bit on a filled memory), then
       March C- with faults under all four backgrounds.
     - passing
   * - ``mixed_batch_time``
     - 16
     - Nine memories of 256 to 1,024 words with 0 to 2 stages each way in one batch, within 10
       times the largest size plus 64 cycles.
     - passing (10,263 of 10,304 cycles)
   * - ``budget_skip``
     - 16
     - Random weights and budget: a memory over the budget is skipped and sees no test
       operation, the rest run in several batches in index order, and the weights of memories
       with test operations in one cycle never exceed the budget.
     - passing
   * - ``abort_mid_element``
     - 1, 16
     - Abort at a random cycle under traffic: aborted verdict, no test operation after the
       drain, dirty memory, ``REFUSED`` set and cleared, reads back after ``RELEASE``, then a
       new run.
     - passing
   * - ``ucode_reload_mid_element``
     - 1, 16
     - Random RAM program. The other bank is rewritten during the run without effect, a write
       to the active bank is refused, and the new bank runs next.
     - passing
   * - ``fifo_full_last_address``
     - 1, 16
     - Sixteen fails end on the last address of an element (a read element, and a read-write
       element). The engine stops with the FIFO full and resumes, and the slowly popped log
       matches the model entry for entry.
     - passing
   * - ``misr_preloaded``
     - 1, 16
     - Read-only program on preloaded contents: signature against the model and against our
       own computation, with the check on, with a wrong expected signature, and off.
     - passing
   * - ``retention_drf``
     - 1, 16
     - ``retention.faults`` with the retention pass alone (short pause passes, long pause fails
       with the logged records of the case file), then March C- with the retention option.
     - passing
   * - ``bira_runs_random``
     - 1, 16
     - Twelve fail maps per seed on memory 0 (six in the 16-memory build), each a list of stuck-at
       cells written to a fault list at run time. The first map has rows 7 and 40 failing on four distinct bits, one per word,
       and row 90 failing on bit 5. The others come in turn from six classes: single cells, words
       with several failing bits, rows failing on a different bit in each word, partial I/O columns,
       9 to 14 fails in distinct rows on distinct bits, and mixtures. Every map gets a BIRA run
       (March C- on every sixth map, else w0, r0 w1, r1), and a repairable map then gets a retest
       with the loaded repair that must pass. The verdict and record are checked against the model,
       the repairable bit against the exhaustive search, the overflow bit on the distinct-fails
       class, and the repair interrupt. ``REPAIR_W0`` and ``REPAIR_W1`` must form a valid record
       that covers every failing cell and matches the repair outputs, or keep the old repair after
       an unrepairable map. The test prints per class how many maps were repairable, overflowed and
       agreed.
     - passing
   * - ``bira_existing_repair``
     - 1, 16
     - ``bira.faults`` under a fuse repair that hides two of its fails. The BIRA run sees every
       fail with the repair outputs off, loads rows 0x010 and 0x1FC with the spare I/O on bit
       17, which cover every logged fail, and a second run passes. With ``sa1`` added the map is
       unrepairable, the repair stays and the repair interrupt rises.
     - passing
   * - ``commit_random``
     - 1, 16
     - A budget, group, weight or algorithm commit at a random point of a run, away from
       element boundaries: pending bits, refused writes to the pending groups and the microcode,
       the cancelled member, and the new algorithm at the next run.
     - passing
   * - ``commit_pending_refusal``
     - 1, 16
     - An idle commit applies at once. During a run each group is committed in turn, its writes
       are refused and the other groups' writes are not, and the pending bits clear at their
       boundary.
     - passing
   * - ``jtag_access_16mhz``
     - 1, 16
     - IDCODE, Capture-IR and BYPASS, then random accesses with exactly four cycles in
       Run-Test/Idle: ready at every capture, data through the TAP and APB alike, error flag on
       refused accesses, polls that repeat the result.
     - passing
   * - ``jtag_fifo_poll_once``
     - 1, 16
     - Each TAP read of ``FIFO_POP`` pops once however often its result is polled, in model
       order.
     - passing
   * - ``jtag_trst_offsets``
     - 1, 16
     - ``trst_ni`` at sixteen offsets after the Update-DR of a write: the data lands, and a
       ``CMD`` start runs exactly once. ``ol_tap`` also checks that every request rises with the
       write flag, address and data of the Update-DR that raised it (``a_data_with_req``).
     - passing
   * - ``apb_tap_same_cycle``
     - 1, 16
     - TAP accesses among back-to-back APB writes: both land, and a TAP read returns a value
       that APB wrote.
     - passing
   * - ``apb_errors``
     - 1, 16
     - Unlisted addresses, writes to read-only registers, write-only reads, byte strobes,
       partial strobes on ``CMD``, ``RELEASE``, ``SW_REPAIR`` and microcode, run value 3, a
       second pending start, the active bank and a pending group.
     - passing
   * - ``claim_under_traffic``
     - 1, 16
     - A request in every cycle: refused responses start within 64 cycles of the start, no
       transfer is accepted while claimed, and the run still meets 10n + 64.
     - passing
   * - ``rst_mid_batch``
     - 1, 16
     - ``rst_ni`` alone during a batch: traffic to memories in service stays correct within
       its wait bound, configuration and verdicts reset, the batch becomes dirty, and a new run
       matches the model.
     - passing
   * - ``memrst_alone_traffic``
     - 1, 16
     - ``mem_rst_ni`` alone during a run and again for one to three cycles: ready low from the
       fall and high again once, within 2,048 cycles, aborted verdict, repair reloaded, reads
       after writes correct.
     - passing
   * - ``rst_first_cycle``
     - 1, 16
     - An APB access and a functional write and read in the first cycle after ``rst_ni``,
       ``mem_rst_ni``, both, and a TAP access after ``trst_ni``. ``IRQ_STATUS`` reads zero
       after power-up, after ``rst_ni`` alone and after both resets, before anything clears it.
     - passing
   * - ``dirty_after_run``
     - 1, 16
     - Writes to a dirty memory reach the macro, reads are refused with zero data and set
       ``REFUSED``, ``RELEASE`` returns the written data, a second ``RELEASE`` changes nothing.
     - passing
   * - ``sw_repair_offline``
     - 1, 16
     - Row repair of the dirty memory hides ``sa1``, and a spare I/O onto the stuck spare cell
       of ``spare_io`` fails, as the model predicts. Repair outputs and ``REPAIR_W0``/``W1``.
     - passing
   * - ``repair_words_sw_repair``
     - 1, 16
     - Every memory boots with a random fuse repair. Six random entry writes and two clears on a
       dirty memory, a free row taken in service, and a free-row request after a ``rst_ni``
       pulse (entry or refusal from the model) are each followed by a check of the repair
       outputs and ``REPAIR_W0``/``W1`` of every memory.
     - passing
   * - ``sw_repair_mid_run``
     - 1, 16
     - A row repair written during the memory's batch leaves the run unchanged and reaches the
       macro only after its last test operation.
     - passing
   * - ``sw_repair_in_service_refused``
     - 1, 16
     - Rewrite, clear, a named free entry and spare I/O changes of a memory in service are
       refused (status field) and leave the mapping and the data in the repaired row as they
       were.
     - passing
   * - ``boot_fuse_load``
     - 1, 16
     - Random fuse records with repairs and one bad record: ``FUSE_ERR``, repair outputs,
       ``REPAIR_W0``/``W1``, traffic on the repaired rows, a good record at the next key-on, and
       ``spare_row`` faults seen through the repair.
     - passing
   * - ``boot_rst_during_load``
     - 1, 16
     - ``rst_ni`` during a fuse read and after the last one, and both release orders at
       power-up: every collar loads the current records and becomes ready.
     - passing
   * - ``offline_cm_time``
     - 1, 16
     - March C- on memory 0 alone within 41,024 cycles from the ``CMD`` access cycle to the
       first cycle of ``irq_done_o``. The run prints ``MEASURED offline_cm_cycles=N``.
     - passing (40,983 cycles)
   * - ``infield_cm_time``
     - 1, 16
     - In-field March C- over memory 0 alone in the in-field group under 50% random load, within
       220,000 cycles from the ``CMD`` access cycle to the first cycle of ``irq_done_o``. No
       request waits more than four cycles, and exactly one save and one restore per word plus
       80 operations per window reach the macro. The run prints ``MEASURED
       infield_cm_cycles=N max_wait=W``.
     - passing (186,391 cycles at 1 and 186,478 at 16, longest wait 1)
   * - ``infield_fault``
     - 1, 16
     - The ``sa0`` list with traffic on every word of memory 0 but the faulty one, random
       background and order: fail verdict, fail interrupt, first failing memory and first-fail
       record as ``olm_run_infield`` predicts, and the memory stays in service.
     - passing
   * - ``infield_abort``
     - 1, 16
     - Abort at a random point of an in-field run under traffic: aborted verdict, done
       interrupt, no record, no test operation 200 cycles after the abort, and a new run passes.
     - passing
   * - ``infield_rst_ctrl``
     - 1, 16
     - ``rst_ni`` alone while a window is open under 50% load: reads stay correct and waits
       within four cycles, the collar writes back at most its eight words and then stays quiet,
       verdicts and ``MODE`` return to reset, and a new run passes.
     - passing
   * - ``infield_memrst``
     - 1, 16
     - ``mem_rst_ni`` alone while a window is open: aborted verdict with the done interrupt,
       ``func_ready_o`` low during the reset and back after the repair reload, new writes read
       back, and a new run passes.
     - passing
   * - ``infield_group_budget``
     - 16
     - Memories 1, 5, 7, 11 and 14 in the in-field group with a budget of 6. Memory 5 (weight 9)
       is skipped and never touched, the others pass one after another in index order, and no
       memory outside the group sees a test operation.
     - passing
   * - ``bira_status_clear``
     - 1, 16
     - ``MEM_STATUS`` bits 13 to 11 read zero after reset, after a run without BIRA, after an
       aborted BIRA run and after ``rst_ni`` alone, and are set by a complete BIRA run.
     - passing
   * - ``commit_last_element``
     - 1, 16
     - A budget commit during the last element of a batch: the power group is pending until
       the run ends, the run executes exactly 10n operations and the verdict matches the model.
     - passing
   * - ``misr_exp_strobes``
     - 1, 16
     - Byte-strobed writes to ``MISR_EXP_LO`` and ``MISR_EXP_HI`` merge as the strobes select, and
       leave other memories' values alone.
     - passing
   * - ``soak``
     - 1, 16
     - Random microcode, faults, runs, repairs, commits, aborts and resets under traffic,
       described below.
     - passing, except seed 3 at 16 (a known issue)
   * - ``retention_fail_marks``
     - 1, 16
     - A RAM program whose elements 1 and 3 read, then the retention option with
       ``retention_marks.faults``: fails of the algorithm's elements 1 and 3 carry no retention
       bit in ``FF_INFO`` or ``FIFO_POP``, fails of the pass's elements 1 and 3 do, and a run
       whose algorithm passes shows the pass's first fail with the bit. With the retention
       program selected, the option adds no second pass.
     - passing
   * - ``bira_claim_reads``
     - 1, 16
     - Fuse repair with the spare I/O on a random bit, every word written under it, then four
       BIRA runs with a read in every cycle across the claim, each after ``mem_rst_ni`` reloads
       the repair that the run before cleared.
     - passing
   * - ``repair_image_after_rst``
     - 1, 16
     - Random fuse repair on every memory, ``rst_ni`` alone under traffic, then ``REPAIR_W0``,
       ``REPAIR_W1`` and the repair outputs of every memory once an offline run of one memory
       is active (the chain capture comes before it) and after the run.
     - passing
   * - ``log_start_clears_fifo``
     - 1, 16
     - A logging run of a memory with 32 stuck-at cells leaves entries in the fail FIFO, by
       ending without a final drain, by an abort or by ``mem_rst_ni``. A logging run of the same
       memory without faults then pops at once after its start and must log nothing.
     - passing
   * - ``first_fail_tie_pairs``
     - 16
     - A RAM program ``{⇑(w0); ⇑(r1)}`` on memories 0 and 1, then 3 and 10, then 12 and 14, each
       pair alone in a batch. Both fail on the first read, and the first failing memory in
       ``STATUS`` must be the lower index, whose compare comes back later because it has more
       request stages.
     - passing

   * - ``infield_soft_repair``
     - 1, 16
     - ``soft_two_rows`` on memory 0 under 50% random load with soft repair on. Rows 0x080 and
       0x297 take entries 0 and 1, two reruns add 80 operations each, fail verdict with the
       model's record, soft-repaired bit, no repair interrupt, ``REPAIR_W0``/``W1`` and repair
       outputs as the model gives, every functional read as the model predicts. A second walk
       passes and takes no spare. Prints the run time and the longest wait.
     - passing (191,855 cycles at 1, 193,941 at 16, longest wait 2)
   * - ``infield_soft_repair_exhausted``
     - 1, 16
     - Both entries fuse-loaded on other rows, then ``sa1``: exhausted bit, repair interrupt and
       output, fail verdict, repair unchanged and no rerun.
     - passing
   * - ``infield_soft_repair_spare_fail``
     - 1, 16
     - ``soft_spare_fail``: row 0x297 takes the defective spare row 0, the rerun fails, both soft
       bits and the interrupt are set, entry 1 stays free, and reads of the row return what the
       defective spare holds.
     - passing
   * - ``infield_soft_repair_in_spare``
     - 1, 16
     - A fuse repair of row 0x010 in entry 0 onto the defective spare row 0 of ``spare_row``. The
       window fails in the spare, which sets the exhausted bit and the repair interrupt, takes
       no spare and runs no rerun.
     - passing
   * - ``infield_soft_repair_after_rst``
     - 1, 16
     - A fuse repair in entry 0, ``rst_ni`` alone, then ``sa1`` with soft repair. ``REPAIR_W0``
       shows the fuse repair again after resynchronization, and the soft repair takes entry 1
       while entry 0 stays.
     - passing
   * - ``infield_window_edge_soft_repair``
     - 1, 16
     - ``window_edge``, ascending: the fault is seen only by the last read of the window at
       0x3FC. Row 0x100 is repaired before the slide, and its reads return the functional data.
     - passing
   * - ``infield_abort_during_repair``
     - 1, 16
     - ``soft_first_window``. An undisturbed walk measures the time from the first window's last
       operation to the update on the repair outputs. Four more walks are aborted between 10
       cycles after that operation and 2 cycles after the update time. The update still lands,
       no test write reaches the row before it, the verdict is aborted with the record kept, and
       the row reads back correctly from the spare.
     - passing
   * - ``infield_mem_rst_during_repair``
     - 1, 16
     - Same fault and timing, with ``mem_rst_ni`` alone for one to three cycles instead of the
       abort. Aborted verdict, repair outputs and ``REPAIR_W0``/``W1`` equal the fuse image after
       the boot, no ``FUSE_ERR``, and no test operation after the reset.
     - passing
   * - ``boot_during_soft_repair``
     - 1, 16
     - As ``infield_mem_rst_during_repair`` with a fuse record holding entry 1 and the spare I/O,
       so the boot load that follows the collar reset has something to restore. A last walk
       then takes entry 0.
     - passing
   * - ``sw_repair_in_service``
     - 1, 16
     - Free-row software repairs of memory 0 under traffic: with no run (exactly one save and one
       restore per word of the row), during a walk on memory 3 (sixteen-memory build), and
       during a walk on memory 0 on a row outside the live window (in the sixteen-memory build
       both entries are in use by then, so it is refused with the repair interrupt). Status, repair outputs, ``REPAIR_W0``/``W1`` and every read against the model.
     - passing
   * - ``sw_repair_live_window``
     - 1, 16
     - A free-row repair of a row that the live window holds. It is done, the walk runs exactly
       its own operations with no repair window and no rerun, passes, and the row reads back
       from the spare.
     - passing
   * - ``infield_rst_during_save``
     - 1, 16
     - ``rst_ni`` alone for one cycle at each offset 0 to 11 from the first save read, under
       functional requests to the first window's words. No test operation after the reset, the
       memory in service, and every read, including the window words, against the model.
     - passing
   * - ``infield_mem_rst_mid_window``
     - 1, 16
     - ``mem_rst_ni`` alone for one cycle inside the first windows of memory 0 (two stages each
       way). Aborted verdict, no test operation after the internal reset, window words written
       and read back, and a new walk as the model predicts with exactly its operations.
     - passing
   * - ``infield_busy_abort``
     - 1, 16
     - A functional request in every cycle on the window's memory, then an abort, and in a
       second walk ``rst_ni`` alone. The restore still reaches the macro by stealing cycles, the
       test side then goes quiet, no request waits more than four cycles, and every read matches
       the model.
     - passing
   * - ``infield_restore_collision``
     - 1, 16
     - 70% load, 60% writes, with the hot words following the live window. Counts functional
       writes within one cycle of a restore write of the same word (at least one needed), and
       checks every read against the model. With the solid background a test write of any data
       other than all zeros or all ones is a restore.
     - passing
   * - ``infield_rowfast_commit``
     - 1, 16
     - A row-fast ``MODE`` commit during a column-fast walk: the run group is pending, the walk
       runs exactly its operations inside a window that moves up column-fast, and so does the
       next walk.
     - passing
   * - ``infield_abort_fifo_full``
     - 1, 16
     - ``fifo_fill`` with fail logging and nobody popping: the FIFO fills to 16 in the window at
       0x010 and the walk waits. The abort closes the window within 4,000 cycles. Aborted verdict
       with the record kept, no test operation after it, and the 16 entries are the model's first
       16.
     - passing
   * - ``infield_retention_select``
     - 1, 16
     - ``ALG.select = 3`` with ``RET_DELAY`` above 40,000, soft repair on, ``retention`` and
       ``sa1``. Each window runs w0, r0, w1, r1 without a pause, so the retention faults stay
       hidden, ``sa1`` fails at element 1 and row 0x297 is repaired with one rerun of 32
       operations, within 220,000 cycles. Reads of the two words of the retention list are
       compared too, since neither model lets a busy macro's cells decay.
     - passing
   * - ``infield_cm_time_soft``, ``infield_cm_time_soft_repair``
     - 1, 16
     - ``infield_cm_time`` with soft repair on, fault-free and with ``sa1`` (one repaired row and
       one rerun). Within 220,000 cycles and a wait of four. The runs print ``MEASURED
       infield_cm_soft_cycles=N max_wait=W repaired_rows=R``.
     - passing (fault-free 191,744 at 1 and 191,417 at 16, one row 192,626 and 192,383, longest
       wait 2)
   * - ``infield_soft_repair_column_time``
     - 1, 16
     - Bit 9 of column 1 stuck in every fourth row of memory 0 (256 faults, written by the test),
       soft repair on, 50% load. Both spares go in the first windows, every later failing
       window finds no free entry, and the walk stays within 220,000 cycles and a wait of four.
       Prints ``MEASURED infield_soft_column_cycles=N max_wait=W``.
     - passing (193,262 cycles at 1, 194,394 at 16, longest wait 1)
   * - ``infield_soft_repair_writes``, ``infield_soft_repair_exhausted_writes``,
       ``infield_soft_repair_spare_fail_writes``, ``infield_soft_repair_in_spare_writes``,
       ``infield_soft_repair_after_rst_writes``, ``infield_window_edge_soft_repair_writes``,
       ``infield_retention_select_writes``, ``infield_cm_time_soft_repair_writes``,
       ``infield_soft_repair_column_time_writes``
     - 1, 16
     - The test without ``_writes``, with the memory followed by the model (see Followed walks).
       Random writes reach every word, a third of them in the rows that hold a fault. Every
       test-side operation is checked against the model, and so are every functional read, the
       verdict, the record, the soft repair and the repair outputs.
     - passing
   * - ``infield_repair_write_sweep``
     - 1, 16
     - ``soft_first_window`` with soft repair, followed, in 12 walks with ``mem_rst_ni`` between
       them. From the first save read to the restore of row 1 in the slide to base 8, a write goes
       to row 1 or to the words on either side of it every 12 cycles, at a phase that moves by one
       cycle per walk, so every cycle offset of the save, the update, the rerun and the restore
       gets a write. A third of the writes are followed by a read. The writes to row 1 are
       counted before its save, in the save's cycles, before the update, in the rerun, after it
       and after the restore, and each count must be above zero. Row 1 reads back after every
       walk.
     - passing
   * - ``sw_repair_in_service_writes``
     - 1, 16
     - ``sw_repair_in_service`` with memory 0 followed and the requests handed to the model. The
       row of ``sa1`` is repaired by a repair window under writes to it, so a write before its
       save leaves the stuck value in the spare. The same row again is refused, and the rows
       0x300 (walk on memory 3) and the third row from the top (walk on memory 0) follow. Entry
       or refusal, status and interrupt, repair outputs, ``REPAIR_W0``/``W1`` and every read
       against the model.
     - passing
   * - ``sw_repair_live_window_writes``
     - 1, 16
     - ``sw_repair_live_window`` with a stuck-at cell, written at run time, in the requested row,
       and the memory followed. The request is written while the live window saves the row.
       Verdict and record, exactly the walk's own operations, and every read of the row before,
       during and after its move into the spare against the model.
     - passing
   * - ``infield_abort_writes``, ``infield_rst_ctrl_writes``, ``infield_memrst_writes``
     - 1, 16
     - ``infield_abort``, ``infield_rst_ctrl`` and ``infield_memrst`` on memory 3 (memory 0 in
       the one-memory build), followed, with stuck-at cells in 12 random words written to a
       fault list at run time. The aborted walk keeps the model's record, ``rst_ni`` leaves no
       word redirected after the collar's own restore, and after ``mem_rst_ni`` reads are
       compared once their word is written again. A followed walk to the end follows each.
     - passing
   * - ``infield_abort_during_repair_writes``, ``infield_mem_rst_during_repair_writes``,
       ``infield_rst_during_save_writes``, ``infield_mem_rst_mid_window_writes``
     - 1, 16
     - The test without ``_writes``, followed. The last two add stuck-at cells in the first
       window's words.
     - passing
   * - ``infield_busy_abort_writes``, ``infield_restore_collision_writes``,
       ``infield_rowfast_commit_writes``, ``infield_abort_fifo_full_writes``,
       ``infield_rerun_ucode_write_writes``, ``infield_soft_repair_commit_writes``,
       ``infield_sw_repair_staying_row_writes``, ``infield_sw_repair_after_boundary_writes``
     - 1, 16
     - The test without ``_writes``, followed. Stuck-at cells written at run time go where the
       test's traffic goes: in words 1 to 13 of memory 3 (memory 0 in the one-memory build), the
       first windows, which half of the full load hits, for the busy abort, in 12 random words
       for the restore collision and the row-fast commit, and in the requested row for the two
       software repairs. The other three use their case files. The requests are handed to the
       model at the save of the row or after the walk has passed it, and the full FIFO is
       compared with the start of the log that the model writes while it follows the walk. A
       copy of the collar window that writes a functional write into the shadow entry without
       its bit mask passed ``infield_busy_abort`` and failed ``infield_busy_abort_writes`` at
       once, on a restore the model did not expect.
     - passing
   * - ``infield_save_sweep_writes``
     - 1, 16
     - Stuck-at cells in words 3 to 7, then walks aborted in their first window. From the first
       save read, a request to one of words 3 to 7 is presented in three cycles of four (seven
       in ten are writes), so the saves issue in free cycles and by stealing. For every write
       the first cycle of its request is counted from the save read of its word, and each offset
       from -2 to +2 must occur: before the save, in the save's own cycle, while its data returns
       and after. Memory 0 (two stages each way) and, in the sixteen-memory build, memory 1 (no
       stage) each take at least 20 walks. The window's words are read back after each walk.
     - passing
   * - ``soft_walk_writes``
     - ``ol_collar_tb``
     - The collar's soft walk with six stuck rows under traffic that reaches them, checked
       against the testbench's own reference (see Followed walks), on the 4,096 x 32,
       8,192 x 64 and 256 x 8 collars.
     - passing
   * - ``infield_sw_repair_staying_row``
     - 1, 16
     - A free-row request issued when the walk saves the row as entering words, then an abort
       once the next window saves. The request is done with entry 0, the row is restored once
       (no second repair window), and it reads back from the spare.
     - passing
   * - ``infield_sw_repair_after_boundary``
     - 1, 16
     - A request for row 0x010 of memory 0 just after the slide from the window at 0x040 has
       restored it. It runs as a row outside the window, with one repair window, and every read
       of 0x040 to 0x043 matches the model.
     - passing
   * - ``infield_dirty_member``
     - 1, 16
     - A production run leaves memory 1 dirty (0 in the one-memory build), and an in-field run
       covers its group (with memory 3 in the sixteen-memory build). The walk passes over the
       dirty member with no test operation and the verdict none, and tests memory 3 as the
       model predicts.
     - passing
   * - ``sw_repair_release_busy``
     - 1, 16
     - A dirty memory with a fuse repair of row 0x010 in entry 0. ``SW_REPAIR`` clears the entry
       and the ``RELEASE`` right after it is refused with ``pslverr_o``. Once done, the outputs
       and ``REPAIR_W0``/``W1`` show no row, the memory is still dirty, and after ``RELEASE`` a
       rewritten word of the row reads back.
     - passing
   * - ``sw_repair_over_budget``
     - 1, 16
     - A free-row request for a memory of weight 8 under a budget of 4 is refused with no test
       operation. With a budget of 8 the same kind of request runs its repair window.
     - passing
   * - ``sw_repair_row_range``
     - 1, 16
     - Free-row requests for the first row beyond the memory and a random one above it are
       refused without the repair interrupt and without a test operation. Entry 0 of a dirty
       memory beyond its rows is refused too. Outputs, ``REPAIR_W0``/``W1`` and traffic on row 0
       stay unchanged.
     - passing
   * - ``infield_rerun_ucode_write``
     - 1, 16
     - ``soft_first_window`` from microcode bank 0, with an ``ALG`` commit to bank 1 (the same
       program) during the first window. A write to ``UCODE0[0]`` during the repair is refused,
       and the rerun passes.
     - passing
   * - ``infield_soft_repair_commit``
     - 1, 16
     - A commit that clears ``SOFT_REPAIR`` during the failing first window. The window still
       repairs its row, as ``SOFT_REPAIR`` stood at its open.
     - passing
   * - ``sw_repair_rst_ctrl``
     - 1, 16
     - ``rst_ni`` at six offsets across a free-row repair window under traffic. The status reads
       idle after the reset, the repair outputs show the row either written or not, and
       ``REPAIR_W0``/``W1`` agree after the refresh. When the row was written, the model moves
       its data into the spare row as the collar's own restore does. Every word of the row is
       then read back, and every read matches the model.
     - passing
   * - ``infield_memrst_row_repair``
     - 1, 16
     - As ``infield_mem_rst_during_repair`` with a fuse repair in entry 0, so the soft repair
       goes to entry 1 and the reset meets a rotation of a non-empty image.
     - passing
   * - ``collar_if_sw_repair_after_rst``
     - 1, 16
     - A dirty memory with its repair loaded, then ``SW_REPAIR`` of entry 0 as the first access
       after a short ``rst_ni`` pulse, written 0 to 12 cycles after the release. ``STATUS`` shows
       busy, then done, its boot-pending bit stays clear, entry 0 is written and the other
       entries are kept. Runs on memories 1, 11 and 12 (no, one and two stages each way) of the
       sixteen-memory build and on memory 0 of the one-memory build, as do the other tests below
       unless they say otherwise.
     - passing
   * - ``collar_if_status_two_batches``
     - 1, 16
     - A second production ``CMD`` pending while the first batch runs, with a functional write
       in every cycle and ``MEM_STATUS`` read back to back. Claimed is shown before offline in
       both batches, offline follows it by ``R + S + 4`` cycles and the first refused write by
       ``R + 1``. Writes are taken between the batches only once the collar is dirty.
     - passing
   * - ``collar_if_refused_before_memrst``
     - 1, 16
     - A refused read of a dirty memory, then ``mem_rst_ni`` falling 1 to 13 cycles after
       ``func_err_o``. ``REFUSED`` shows exactly that memory's bit after the reset.
     - passing
   * - ``collar_if_release_before_rst``
     - 1, 16
     - ``RELEASE`` of a dirty memory, then ``rst_ni`` falling 1 to 13 cycles after its access
       cycle. The memory is in service after the reset, and no transfer is refused from the
       ``R + 3``-th cycle after the ``RELEASE``.
     - passing
   * - ``collar_if_release_in_memrst``
     - 1, 16
     - ``mem_rst_ni`` falling 1 to 13 cycles after ``MEM_STATUS`` first shows dirty at the end of
       a batch, and ``RELEASE`` of the memory as the next access. ``MEM_STATUS`` reads repairing
       from the fifth cycle after the fall and service from ``S + 3`` cycles after
       ``func_ready_o`` rises, never dirty.
     - passing
   * - ``collar_if_row_repair_memrst``
     - 1, 16
     - ``SW_REPAIR`` target 3 on a memory in service with a fuse repair in entry 0, cut by
       ``mem_rst_ni`` 0 to 12 cycles after the write and at five points across the request.
       ``func_ready_o`` rises within 2,048 cycles of the release, the request ends refused
       without the repair interrupt, the repair is the fuse record again, the boot load drives
       it in the cycle ``func_ready_o`` rises, and the verdicts of every memory stay none.
     - passing
   * - ``collar_if_claim_at_rst``
     - 1, 16
     - ``rst_ni`` swept over 13 cycles around a claim, with a request in every cycle. In the
       sixteen-memory build another memory's batch goes first, so the claim does not follow the
       ``CMD`` write. A memory that refused a transfer is dirty after the reset and one that did
       not is in service with its data. Verdicts read none, and no test operation reaches a macro
       from the fourth cycle after the fall.
     - passing
   * - ``collar_if_release_then_repair``
     - 1, 16
     - ``RELEASE`` of a dirty memory and ``SW_REPAIR`` 2 to 14 cycles after it, with target 0 and
       target 3. The memory counts as in service from the ``RELEASE``, so target 0 is refused and
       target 3 takes entry 1 through a repair window whose operations start no earlier than
       the collar's return to service. The row's data written while dirty is read back.
     - passing
   * - ``collar_if_single_boot``
     - 1, 16
     - Fuse requests counted at the fuse port. One request per record word at power-up and after
       ``mem_rst_ni`` alone, none after ``rst_ni`` alone or in the 4,000 cycles after a load.
       ``rst_ni`` swept over 13 cycles around the end of a load gives one more load for the
       collars still without their repair, and none otherwise.
     - passing
   * - ``collar_if_latency``
     - 1, 16
     - The interface's figures at the ports on memories 1, 11, 12, 3 and 4 (both stage counts
       from 0 to 2, and the mixed cases), four runs each with reads or writes in every cycle and
       two read phases: the first refused transfer ``R + 1`` cycles after claimed is first shown,
       offline ``R + S + 4`` (or 5) cycles after it, writes taken ``R + 1`` cycles after dirty,
       ``REFUSED`` ``S + 3`` cycles after ``func_err_o``, ``STATUS`` done 4 cycles after a
       software repair changes the outputs, service two cycles after ``RELEASE`` with reads
       taken from the ``R + 3``-th cycle, and a boot load on the outputs in the cycle
       ``func_ready_o`` rises.
     - passing
   * - ``chain_idcode``
     - ``tb_chain``
     - After power-up, the five IDCODEs in one scan, each with its own strap (the logic BIST's
       with part ``0xB16``), followed by the bits shifted in. A 20-bit instruction chain that
       captures ``0101`` in every TAP and a 5-bit BYPASS chain. The same after ``trst_ni`` of
       all five, and after ``trst_ni`` of each alone, which selects IDCODE there and leaves the
       others in BYPASS.
     - passing
   * - ``chain_access``
     - ``tb_chain``
     - Forty random writes and reads through the chain, each to one instance with the others
       in BYPASS, the logic BIST included: data through the TAP and APB alike, polls that repeat the result,
       refused accesses with the error flag, and no change in the other instances. Then a
       logged run on every instance, whose fail FIFOs are popped in random order through the
       chain. Each pop takes exactly one entry, checked against the model's log.
     - passing
   * - ``chain_concurrent_runs``
     - ``tb_chain``
     - An in-field run of memory 1 on one instance under 50% traffic, started over APB, and
       while it runs an offline March C- of memory 0 with ``sa0.faults`` on another instance,
       started by a TAP write of ``CMD``. Both results against the model, the fail verdict also
       read through the chain, no refused or slow functional request, and every functional read
       of the four instances checked.
     - passing
   * - ``chain_reset_one``
     - ``tb_chain``
     - ``rst_ni`` of one instance from the middle of a TAP write until after its capture, while
       another instance runs March C- of memory 0. The capture shows not-ready with the reset
       flag, the write is lost, the configuration reads its reset values and the next access
       works. Then ``trst_ni`` of one instance during six ``FIFO_POP`` reads, either before or
       after the Update-DR. The pop is lost before the Update-DR, and after it exactly one
       entry goes. The other instances keep their registers and their run throughout. Then
       ``rst_ni`` of the logic BIST during a TAP write of ``CFG``, with the same checks.
     - passing
   * - ``chain_lbist_concurrent``
     - ``tb_chain``
     - An offline March C- of memory 0 with ``sa0.faults`` on one memory BIST instance, started
       by a TAP write of ``CMD``, and while it runs a logic BIST self-test run of 120 to 240
       patterns with random L, P, S and D and up to two stuck-at faults, configured, started
       and polled through the chain. The two runs must overlap. The logic BIST's verdict, first
       failing interval, every ``ACTUAL`` and its interrupts read back through the chain against
       the logic BIST model, and the offline run against the memory BIST model.
     - passing
   * - ``tap_state_walk``
     - 1, 16
     - A reference TAP in the testbench follows every TCK cycle and predicts ``tdo_en_o`` and
       TDO. Each of the sixteen instruction codes is loaded once, with a stop in Pause-IR, and
       its data register is scanned past its length with a stop in Pause-DR (IDCODE, the ACCESS
       capture, BYPASS for the other fourteen). Then 2,500 cycles of random TMS with runs of five
       ones, and ``trst_ni`` now and then in the last part. Every state and code must be reached,
       and an access works afterwards.
     - passing
   * - ``tap_overrun_reset``
     - 1, 16
     - A write, then a second Update-DR five TCK cycles later that carries a read of ``ID``. Either
       the capture shows overrun and the second access was dropped, or it read the ID. The flag
       clears at that capture, and the write landed. Then ``trst_ni`` half a TCK cycle to two
       cycles after the Update-DR of a write, which still lands. Finally a write and a read while
       ``rst_ni`` is low report not-ready with the reset flag, and the write is lost.
     - passing
   * - ``infield_walk_aborts``
     - 1, 16
     - A whole walk of memory 1 (memory 0 in the one-memory build) under traffic checked by the
       model, then eight walks aborted at points spread over its length. Each gives the aborted
       verdict with the memory in service and every read correct.
     - passing
   * - ``infield_walk_interrupts``
     - 1, 16
     - The same memory: a power commit in the walk that keeps it in the budget (pass) and one
       that puts it over (cancelled), then ``rst_ni`` and ``mem_rst_ni`` in a walk, and a whole
       walk at the end.
     - passing
   * - ``retention_pause_cuts``
     - 1, 16
     - The retention program on a small memory with two retention cells: pauses of 0 and 1 cycle
       pass, a pause past the hold time fails with a fail log. March C- with the retention option
       and a checked signature, and with a fail log. Then abort, ``rst_ni`` and ``mem_rst_ni``
       inside a pause of 8,000 cycles.
     - passing
   * - ``cmd_refusals``
     - 1, 16
     - While ``mem_rst_ni`` is low, a production and an in-field start stay pending, a second
       start of each and a run value of 3 are refused. An abort clears both, and no run follows.
       During a retention run, writes that combine a commit or an abort with a run value of 3 or
       a pending start, or lack a strobe, are refused and neither commit nor abort takes effect.
     - passing
   * - ``budget_fit_cases``
     - 16
     - Memories 1, 5, 7, 11 and 14 with weights 2, 9, 3, 1 and 4 under a budget of 6: memory 5 is
       skipped and the others run in two batches. Then a power commit in the first batch lowers
       the budget, moves memory 7 out of the group, or raises the budget. Members that no longer
       fit in index order or have left the group are cancelled.
     - passing
   * - ``apb_register_sweep``
     - 1, 16
     - Every read-write register, reset values first, then four rounds of random data with random
       byte strobes, read back field by field. Misaligned addresses are refused and change
       nothing, a microcode write without every strobe is refused, and the write-one-to-clear
       registers clear nothing that is not set.
     - passing
   * - ``infield_soft_small``
     - 1, 16
     - Soft repair on memory 1: two failing rows in one window take both spares, a stuck cell in
       spare row 0 fails the rerun and later windows, and a third row finds no spare left. The
       verdict, soft-repair bits, interrupt and repair against the model, and a second walk that
       takes no spare.
     - passing
   * - ``bira_small_cuts``
     - 1, 16
     - A BIRA run of a small memory with a two-bit word and two cells on one bit, whose repair
       must cover the model's fail map, then a run that passes under it. Six more BIRA runs cut by
       abort, ``rst_ni`` or ``mem_rst_ni`` between the last compare and the end of the load. Each
       keeps the old repair with the analysed bits clear or loads a covering one with them set,
       and ``mem_rst_ni`` brings back the fuse repair. Last, a map with three two-bit rows is
       unrepairable and the repair stays.
     - passing
   * - ``reset_sequences``
     - 1, 16
     - Pulses of 0.3 to 9 ns on ``rst_ni`` reset the controller, with ``pready_o`` low at the next
       edge and high again within six cycles of the pulse. ``rst_ni`` falling again one to four
       cycles after its release, an APB read whose setup phase falls into the reset and which
       completes with the ID after the release, ``rst_ni`` rising as ``mem_rst_ni`` falls, and
       short pulses on ``mem_rst_ni`` after which every collar is ready within 2,048 cycles.
     - passing
   * - ``commit_burst_boundaries``
     - 1, 16
     - Commits written back to back through a walk of memory 1 and an offline run, each after a
       change to ``SOFT_REPAIR``, the background or ``BUDGET`` of a group that is not pending, so
       commits meet the applies at window and element boundaries. Both runs pass and no group
       stays pending.
     - passing
   * - ``infield_sw_repair_small``
     - 1, 16
     - A walk of memory 1 under traffic checked by the model. A free-row request for memory 11 is
       served at a window boundary of the walk, and then one for row 4 of memory 1 once the walk
       has passed it, which runs its own repair window. Both end done, the rows read back and
       the walk passes.
     - passing
   * - ``first_fail_same_op``
     - 16
     - Memories 1 and 10, both without register stages, in one batch with a stuck cell at the same
       address, so their first fails come back in the same cycle. ``STATUS`` names memory 1, the
       lower index.
     - passing
   * - ``abort_at_start``
     - 1, 16
     - An abort written zero to three cycles after a production start, twelve times. A memory
       that was claimed ends aborted and dirty, one that was not keeps the none verdict in
       service, and the done interrupt comes either way. In the last run of the list the abort
       right behind the start met the batch before its claim, and the later ones after it.
     - passing
   * - ``infield_walk_corners``
     - 1, 16
     - Four corners of the walk. Aborts written 0 to 23 cycles behind an in-field start on the
       last memory, which the walk reaches after passing over every lower one. A member that
       saw no test operation must keep the none verdict and one that did must end aborted (16
       and 8 of the 24 in the sixteen-memory build). Then aborts 0 to 23 cycles after the last
       operation of the small memory's first pass, across its fence, boundary and slide, each
       ending aborted with the memory in service. Then one stuck cell with soft repair on, so
       the row takes entry 0 and the rerun passes, and a free-row request for row 2 written
       while the last window runs, which the walk serves at its last boundary with a close,
       the repair window and no reopen (exactly ``2 << col_bits`` test operations more than the
       walk). A last request with both entries taken is refused with the repair interrupt. A
       copy of ``ol_online`` that ignores an abort while it selects failed the test on its own
       check, and one that reopens after the repair window at the last boundary failed on
       ``a_start_range``.
     - passing
   * - ``fifo_pop_gaps``
     - 1, 16
     - First, right after power-up, a logging run with the retention option over two retention
       cells in neighbouring words, so the first entry of the FIFO is a retention fail with a
       second one behind it, and the marks must be the model's. Then a single read element over
       the small memory whose last 48 words fail, with fail logging,
       so the fail FIFO fills and each pop frees room for one more read. Thirteen runs pop by
       ``FIFO_POP`` reads alone, three cycles each, with 0 to 12 cycles between them, which
       moves a pop across the push of the entry that the last pop freed. Each popped log must
       be the model's in every field but the mask, which these runs do not read.
     - passing
   * - ``sw_repair_free_row_named``
     - 1, 16
     - Free-row requests for a row that an enabled entry already names while the other entry is
       free. On memory 1 in service a target 0 write is refused, and the row then takes entry 0
       through a repair window. On memory 5, dirty after a production run, target 0 puts the
       row in entry 0. The one-memory build uses memory 0 for both. A free-row request for that
       row is then refused in service, dirty and claimed (written while the memory's batch
       runs), without the repair interrupt, and the repair outputs keep the register in every
       cycle until the request ends. A new row then takes the free entry 1. The entry or
       refusal comes from the model (``olm_sw_repair_free``), the interrupt from the
       specification's rule, and the status, repair outputs and ``REPAIR_W0``/``W1`` are
       checked after every request.
     - passing
   * - ``sw_repair_no_free_irq``
     - 1, 16
     - Every memory boots with a fuse record that enables both row entries. Free-row requests
       for the row of entry 0, the row of entry 1 and a row that no entry names, on memory 1 in
       service and on memory 5 dirty after a production run (memory 0 for both in the
       one-memory build), then for the row of entry 0 and another row while memory 5's batch
       runs. Each must be
       refused by the model and by the block, raise the repair interrupt, since no entry is
       free, and leave the repair outputs and ``REPAIR_W0``/``W1`` as they were in every cycle.
     - passing
   * - ``fuse_slow_rst``
     - 1, 16
     - A fuse box that answers 18 to 32 cycles after it takes a request and that ``rst_ni`` alone
       does not reset, with a good random record for every memory. In the boot run of power-up
       (the core resets released in random order) and again, with new records, in the boot run
       after ``mem_rst_ni`` alone, ``rst_ni`` falls 0 to 2 cycles after the first cycle of a fuse
       request and stays low for 1 to 3 cycles. The request is for memory 0's word 1 on every
       third seed and for any word but word 0 otherwise. Every acknowledge must meet its request
       still held. After each boot ``func_ready_o`` is high within 2,048 cycles plus 16 for
       each of the 2n + 1 requests that can be answered late (2,576 cycles at sixteen
       memories), ``FUSE_ERR`` is clear, the repair outputs and ``REPAIR_W0``/``W1`` hold the
       records' repair, and stuck cells placed by the test in every word of the fused rows read
       back the data written over them. ``ol_repair`` checks its side of the handshake in every
       test. Outside the power-up reset the request holds its word until its acknowledge,
       every acknowledge meets a request, and the request is low in the cycle after it
       (``a_fuse_hold``, ``a_fuse_ack_req``, ``a_fuse_gap``). The sequencer takes an
       acknowledge only once the port has been low since the controller's reset
       (``a_fuse_take_own``), and waits in ``ST_FUSE_REQ`` only with the request up
       (``a_fuse_own_held``).
     - passing
   * - ``release_after_rst``
     - 1, 16
     - Memory 1 (memory 0 in the one-memory build) alone in its group with a read in every cycle,
       dirty after a production run when ``rst_ni`` falls for 5 cycles, with ``RELEASE`` held
       from the rise until the port is ready or written with its access 5 to 10 cycles after
       the rise, and once claimed 300 cycles into a batch with ``RELEASE`` held from the rise.
       Cycles after the release of the internal reset are counted as the interface
       specification defines them. ``MEM_STATUS``, read every other cycle, must show state 0 in
       the first four, claimed in the fifth to the eighth for the claimed memory, dirty after
       that, and service from the second cycle after the cycle the ``RELEASE`` counts as (the
       fourth for a dirty memory, the eighth for a claimed one, or the write itself when it
       comes later). Every transfer must be refused before ``R + 3`` cycles after that cycle and
       served from then on.
     - passing
   * - ``release_claimed_after_rst``
     - 1, 16
     - The same memory claimed 300 cycles into its batch when ``rst_ni`` falls for 5 cycles, 17
       times, with ``RELEASE`` held from the rise or written with its access 5 to 20 cycles after
       it, and the same checks of ``MEM_STATUS`` and of the first served transfer in every round.
       A ``RELEASE`` written while the memory is claimed waits for its move to dirty and is sent
       with it (``c_release_wait_taken``). ``ol_sched_collars`` checks in every test that a
       waiting release never meets a batch or a claim (``a_release_wait_outside_batch``), waits
       only for a claimed collar once the view is valid (``a_release_wait_claimed``), is sent
       with the collar's move to dirty (``a_release_wait_taken``) and never outlives that move or
       a collar reset (``a_release_wait_once``).
     - passing
   * - ``fuse_slow_memrst``
     - 1, 16
     - The slow fuse box of ``fuse_slow_rst``. ``mem_rst_ni`` alone falls 0 to 2 cycles after the
       first cycle of a fuse request in the boot run of power-up and again in the boot run after
       a collar reset, and in a third round ``rst_ni`` cuts a request and ``mem_rst_ni`` pulses 1
       to 4 cycles after ``rst_ni`` rises, while the old acknowledge is still owed. A watcher
       checks in every cycle that the request holds its word until its acknowledge, drops after
       it, and that no acknowledge comes without it. After each boot, within the bound of
       ``fuse_slow_rst`` plus one more pass over every fuse word (the cut run reads its remaining
       words before it runs again), every collar holds its record's repair, ``FUSE_ERR`` is
       clear and the fused rows read back what was written.
     - passing
   * - ``release_wait_sw_repair``
     - 1, 16
     - The memory of ``release_after_rst`` claimed through ``rst_ni``, a ``RELEASE`` that waits,
       and in the next transfer a ``SW_REPAIR`` of the same memory, once with target 0 and the
       enable and once with target 3. ``MEM_STATUS`` and the first served transfer follow the
       waiting ``RELEASE``, both requests end refused without the repair interrupt, the repair
       outputs and ``REPAIR_W0``/``W1`` never change, no test operation reaches the memory, and
       the row named in the request keeps what functional traffic wrote, before and after 1,000
       cycles of random traffic on it.
     - passing

Soak
~~~~

``soak`` combines the features that the directed tests take one at a time. A seed draws a random
fuse repair for some memories and then runs 10 rounds (8 in the sixteen-memory build, to keep
each run short). Each round may load a new fault list, sends a software repair with no run
active in one round of five, and then does one of these:

- an offline run of one to four memories (memory 0 in the one-memory build, the memories of up
  to 1,024 words in the other) with BIRA, fail logging, the retention option and MISR each drawn
  on its own, so MISR also meets BIRA and fail logging,
- an in-field run of one or two memories,
- ``rst_ni`` or ``mem_rst_ni`` alone under traffic.

Half of the runs go to their end. The others are cut by an abort, ``rst_ni`` or ``mem_rst_ni``
at a random cycle, once ``STATUS`` shows the run active and no longer pending. A start that is
still pending behind the resynchronization after ``rst_ni`` outlives ``mem_rst_ni`` and runs
after the boot load, which the soak does not predict. Before each run the budget, weights, groups, background, direction, address
mode, ``SOFT_REPAIR`` (on in half of the runs) and ``RET_DELAY`` are drawn and committed, and a
random legal program goes into a random RAM bank: a write-only first element, then up to three
elements of one to four operations in any order, sometimes with random bits in the unused
slots. In the sixteen-memory build some offline runs use March C- from the ROM instead. Every
memory carries traffic at a load of 0.1 to 0.5 throughout, and the monitor above checks all of
it. Of the offline runs that go to their end, a third take a power commit of the memories
outside the run, and two in five take a software repair of a memory outside the run's group at
a random cycle. Two in five of the in-field runs that go to their end take a software repair of
any memory at a random cycle, a member of the walk included.

A complete run is checked as in the directed tests: verdicts, ``STATUS``, the interrupts, the
first-fail records, the fail log and the signatures against the model. The signature of a
member skipped for its weight is not checked, because the specification clears the signature at
the run start without saying whether a skipped member takes part. The repair interrupt
must be set exactly when the model gives a reason for it in the round (an unrepairable BIRA
result, an exhausted soft repair, or a free-row request with no free entry).

- BIRA: the repairable bit must match the model's exhaustive search over the fail map of both
  programs of the batch. A repairable memory must show, in ``REPAIR_W0`` and ``REPAIR_W1`` and
  at its repair outputs, an assignment that covers every fail of that map, and an unrepairable
  one must keep its repair. A member skipped for its weight must show the BIRA bits clear.
- BIRA with MISR: the signature is the model's, taken with the repair outputs off, and the
  BIRA bits and the repair must stay as the last BIRA run left them. With fail logging and
  MISR the log must stay empty, as the model gives.
- In-field: each member goes through the model's soft-repair walk with the window's
  ``SOFT_REPAIR`` value. The soft-repaired and exhausted bits of ``MEM_STATUS``, ``REPAIR_W0``,
  ``REPAIR_W1`` and the repair outputs must show the register that the model ends with.
- Software repair: the outcome code in ``STATUS[13:12]``, the repair interrupt, ``REPAIR_W0``,
  ``REPAIR_W1`` and the repair outputs must match ``olm_sw_repair_free`` once the request has
  settled.

A cut run leaves every member with the model's verdict, aborted or none (none after
``rst_ni``), and the fail log popped before the cut must be the start of the model's log. After
``mem_rst_ni`` the soak pops what the run left in the FIFO and checks it the same way, before
the next logging start empties it. A BIRA run cut short must leave each collar with its old
repair or a covering one (its old one with MISR). An in-field run cut short must leave each
member with its old register plus the first few of the model's soft repairs, in the model's
order.

Software repairs are drawn in these shares. One request in ten names a target other than any
free row, and one in ten a row past the memory's rows. A memory heavier than the active budget
is refused whatever the request. Those must be refused at the write. The other requests ask for
a free row, and outside a walk a fifth of all requests name a row that a fault or a spare
already holds. Three in ten of
the requests that are taken are followed at once by a second ``SW_REPAIR`` write, which must be
refused with ``pslverr_o`` and leave the code alone. The power commit of a run never changes the
weight of the memory being repaired, because that weight decides the refusal. A request for a
member of the walk must not change the walk's compares, so it names a row without faults whose
spare has none either. When the model's walk of that member takes a soft repair, the request is
one of the kinds refused at the write, because the soft repair and the request would race for
the free entry.

Fault lists are written at run time to ``soak_<build>_<seed>_<round>.faults`` in the run's folder.
A list puts
one to three faults on about half of the eligible memories, each on words of its own. Array
cells take every kind, and spare-row and spare I/O cells take stuck-at faults (see the known
issues for why). The second word of a coupling or decoder fault
lies, in half of the pairs, in the same aligned group of four words as the first. A window
always holds such a group whole, so no effect crosses a window edge and the model's walk
predicts the run exactly. A memory with a pair across groups takes part in offline runs only,
as the specification asks in its section on in-field windows. Retention cells take part in
in-field runs too, because a window writes each word before it reads it and finishes long
before the hold time. We keep the model exact in these ways:

- Traffic avoids every row that a fault names and every repaired row, so functional data never
  meets a faulty cell. It also leaves, before the run, every row that the model's soft repairs
  of the walk will move, and, before the request, a row that a software repair moves during an
  in-field run or onto a spare with a faulty cell. A word that traffic may use again is treated
  as unknown.
- Every program writes each word before it reads it, because the model does not follow
  functional writes.
- After a cut run, after an in-field run and after loading a list, the model takes the macro's
  contents of the words that faults reach.
- Retention cells hold for twice the largest word count times the operations per index, plus
  12,000 cycles. ``RET_DELAY`` is either that hold time, so the cells decay in both models, or
  at most 2,000 cycles, so they decay in neither. Offline runs of memories with retention faults
  do not log fails, because a random program can fail on most reads and the full FIFO would
  stretch the gap between a write and a read past the hold time.

The retention program is selected in one run of ten, offline or in-field, and the retention
marks of every record and log entry are checked against the model. What the soak still leaves
out is listed under Weaknesses in the known issues.

``make soak SEEDS=N`` runs seeds 1 to N of ``soak`` in both builds through the test runner, with
the same pass and fail rules as ``make test`` (a time-out, a crash or a missing ``TEST PASSED``
fails). ``SOAK_FIRST=S`` starts at seed S, so ``make soak SEEDS=1 SOAK_FIRST=137`` reruns seed
137 in both builds. Logs go to ``build/soak/c1`` and ``build/soak/c16``. CI runs seeds 1 to 8.

Before the run below the soak failed on these, each fixed or reduced to a directed test:

- A ``FIFO_POP`` just after a logging start returned the oldest entry of the run before
  (one-memory seeds 4 and 14 of an earlier version, after a cut by ``mem_rst_ni``). This is a
  design fault, reduced to ``log_start_clears_fifo`` and fixed (the design review record,
  case CI-10).
- The model's soft-repair walk kept the retention flag of the run before, so an in-field walk
  of the retention program expected no retention bit in ``FF_INFO``. The model now sets it as
  its plain walk does.
- Four testbench faults were fixed in the soak. The ready watcher of a collar reset took a
  repair window's one-cycle drop of ``func_ready_o`` as a failure. A logging run of a memory
  with retention faults stalled long enough for a cell to decay outside a pause. Soft repairs
  of a failing random program moved rows that traffic used onto a faulty spare. A cut by
  ``mem_rst_ni`` met a start that was still pending, which then ran after the boot load.

``make soak SEEDS=200`` with ``JOBS=4`` was run again on the RTL of commit ``c45be8a`` (the
release RTL but for the collar's status reset value, since moved into the package unchanged),
with the fixes listed below in place. All 400 runs passed, seeds 1 to 200 in
both builds.

The first run of ``make soak SEEDS=200``, described next, was made on an earlier tree.

``make soak SEEDS=200`` with ``JOBS=4`` ran seeds 1 to 200 in both builds, 400 runs in 54
minutes of wall-clock time on a shared machine (one seed took 5.5 s in the one-memory build and
20 s in the sixteen-memory build on an idle machine, and about four times that under the load
of the run). All 200 one-memory runs passed. Of the sixteen-memory runs 184 passed and 16
failed, in three groups:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Seeds (16)
     - Failure and cause
   * - 65, 75, 95, 109, 148, 181, 190, 198
     - The first failing memory in ``STATUS`` is the higher index of a batch pair. At seed 65
       (round 3, cycle 15,177) memories 3 and 10 both fail first on element 1, step 2, address
       0x0, so the model expects memory 3 and the design shows memory 10. The specification
       gives a tie to the lower index (interface specification, section Response analysis and
       diagnosis), but memory 10 has no request stage and memory 3 has two, so the design
       takes the compare that comes back first. Seed 75 shows the same for memories 12 and 14
       at element 2, step 0, address 0x0, and the other seeds pair a memory with fewer request
       stages above one with more. This is a design fault, reduced to ``first_fail_tie_pairs`` and
       fixed in ``ol_diag`` (design review case CI-7).
   * - 73, 84, 117, 124, 152, 158, 177
     - ``REPAIR_W0`` and ``REPAIR_W1`` read zero about 110 cycles after ``rst_ni``, checked after
       a software repair refused at the write. The specification lets the image fill during
       the resynchronization until a run or a taken request starts, so the check was wrong. The
       soak now reads the image only after a request that was taken.
   * - 32
     - Memory 11's first fail is at 0xff in element 2, where the model gives 0xfd in element 1
       (cycle 127,174). A down-transition fault on a spare-row cell met a different old value
       in the two models after a cut run, because the testbench cannot resynchronize spare
       cells. Spare cells now take stuck-at faults only.

After these fixes the 16 failing seeds and the CI seeds 1 to 8 of both builds were run again.
All passed except two, both on a tie of the first failing memory (memories 5 and 10, the
design showing memory 10): seed 75 and CI seed 3 of the sixteen-memory build. Both pass once
the tie fix of ``ol_diag`` is in.

Unit testbench of the redundancy analysis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/ol_bira_tb.sv`` drives ``ol_bira`` directly, in a one-memory build and in a
sixteen-memory build with the default geometry. It writes each fail map into the reference model
with ``olm_failmap_add`` and takes the expected verdict and an assignment from
``olm_bira_exhaustive``. The testbench runs its own search over every spare I/O choice as well,
and a map on which the two searches differ fails the run. The compares of a map come in random
order with random gaps. Each failing word is read one to three times, a read can show part of
the word's failing bits, and passing reads are mixed in. In the batch test the bits above each
memory's width carry noise.

For every map the testbench checks that the verdict matches the exhaustive search, that a repairable
verdict comes with an assignment that covers every fail and lies inside the memory, and that no
repairable verdict comes with a table overflow. Any disagreement is an error, which is stricter than
the 99.5% target, because the capture rule claims an exact verdict. With the earlier rule, which
made a row a must-repair row only for a word with two or more failing bits, ``bira_random`` at seed
1 agreed on 99.795% of the maps (41 disagreements, all in the row-bits and mixed classes), so the
target alone would not have caught it.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - What it checks
     - Status
   * - ``bira_random``
     - 20,000 maps of the specification's distribution on memory 0. It prints, with the seed,
       every class's share of unrepairable maps, of maps with more than four failing (row, bit)
       pairs, its overflows and its agreement, and fails if the whole is below 99.5% or outside
       the distribution's bounds.
     - passing
   * - ``bira_row_bits``
     - Rows 7 and 40 failing on four bits across their words with row 90 on bit 5, and its
       neighbours: a third row on bit 5, a second single bit, a third row with two bits, rows
       with two bits each and a forced spare I/O, a row failing on the spare I/O's bit and on
       another, and a two-bit word next to single bits of the same row. Each map runs in twelve
       orders, and none overflows except one unrepairable neighbour, whose overflow depends on
       the order.
     - passing
   * - ``bira_overflow``
     - Four rows on two bits fill the table and are repairable, a second bit of one of them frees
       an entry, and a fifth row on a third bit overflows in every order. Must-repair rows that
       arrive first keep three later single cells out of overflow.
     - passing
   * - ``bira_forced_io``
     - A bit failing in five rows takes the spare I/O next to two must-repair rows, and a second
       such bit makes the memory unrepairable.
     - passing
   * - ``bira_fuse_must3``
     - Three rows with two-bit words, as a fuse-repaired memory shows with its repair disabled.
     - passing
   * - ``bira_entry_zero``
     - Maps whose first fail takes table entry 0: a second bit in that row makes it a
       must-repair row, a third row on the bit of entries 0 and 1 forces the spare I/O (with and
       without one row too many), and a second bit in the row of entry 0 frees it when the table
       is full, so a sixth fail fits without an overflow in that feed order.
     - passing
   * - ``bira_batch``
     - 300 batches of random memories of the sixteen-memory build, fed in parallel, with maps
       drawn from the classes of ``bira_random`` on every geometry. Memories outside a batch keep
       their results.
     - passing

``make test`` (``bira_random``, seed 1) measured the following.

.. list-table::
   :header-rows: 1
   :widths: 24 12 18 18 12 16

   * - Class
     - Maps
     - Unrepairable
     - Over four pairs
     - Overflows
     - Agreement
   * - Single cells
     - 3,637
     - 31.8%
     - 39.0%
     - 897
     - 100%
   * - Multi-bit words
     - 3,637
     - 41.0%
     - 74.2%
     - 1
     - 100%
   * - Row bits
     - 3,636
     - 40.5%
     - 83.4%
     - 9
     - 100%
   * - Partial column
     - 3,636
     - 36.7%
     - 93.1%
     - 40
     - 100%
   * - Whole column
     - 1,818
     - 34.4%
     - 100%
     - 0
     - 100%
   * - Mixed
     - 3,636
     - 51.3%
     - 86.3%
     - 298
     - 100%
   * - All
     - 20,000
     - 39.7%
     - 77.5%
     - 1,245
     - 100%

Not covered yet
~~~~~~~~~~~~~~~

These cases have no test: ``SW_REPAIR`` refused while a repair is busy (busy only on the repair
window path), and ``MEM_CFG`` or ``MEM_SEL`` beyond ``NUM_MEMS`` in the one-memory build, whose
behaviour the specification leaves open. The TAP overrun flag is reached by
``tap_overrun_reset``, because a second Update-DR five TCK cycles after the first meets the
access in flight, and an abort with no run active by ``cmd_refusals``, whose starts stay pending
while ``mem_rst_ni`` holds the collars.
