Olivenite lockstep verification
===============================

``ol_lockstep`` is verified at the top level against a C reference model over DPI. The
testbench holds two copies of a small pipelined DSP core (the testbench core), a SoC model
for both ports, and an APB host. The C model executes the same instruction set at
transaction level from the boot state and knows nothing of cycles. It predicts the memory
image, the ordered device accesses with their data, and the architectural state after every
instruction. Expected values come from the model, never from the design.

Testbench core instruction set
------------------------------

The core is a 32-bit machine whose architectural state is the PC and ``W`` state words of
32 bits (``STATE_WORDS``). Every state word is a register. Four of them have a fixed use:

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Use
   * - 12
     - ``ACC_LO``
     - low half of the accumulator
   * - 13
     - ``ACC_HI``
     - high half of the accumulator
   * - 14
     - ``EPC``
     - PC to return to after a trap
   * - 15
     - ``STATUS``
     - bit 0 ``IE`` (interrupts enabled), bits 7:4 the cause of the last trap

The other words are general registers. At boot every word is zero, so interrupts are
disabled until the program sets ``IE``.

Every instruction is one 32-bit word at a word-aligned address. The fields are the opcode
``op = [31:26]``, ``a = [25:20]``, ``b = [19:14]``, ``c = [13:8]``, ``imm14 = [13:0]`` and
``imm20 = [19:0]``. A register field names a state word, and a field at or above ``W`` makes
the instruction illegal. ``sx`` is sign extension to 32 bits and ``zx`` zero extension.
Arithmetic wraps modulo 2^32.

.. list-table::
   :header-rows: 1

   * - op
     - Name
     - Effect
   * - 0x00
     - ``NOP``
     - nothing
   * - 0x01
     - ``ADD a, b, c``
     - ``r[a] = r[b] + r[c]``
   * - 0x02
     - ``SUB a, b, c``
     - ``r[a] = r[b] - r[c]``
   * - 0x03
     - ``AND a, b, c``
     - ``r[a] = r[b] & r[c]``
   * - 0x04
     - ``OR a, b, c``
     - ``r[a] = r[b] | r[c]``
   * - 0x05
     - ``XOR a, b, c``
     - ``r[a] = r[b] ^ r[c]``
   * - 0x06
     - ``SLL a, b, c``
     - ``r[a] = r[b] << r[c][4:0]``
   * - 0x07
     - ``SRL a, b, c``
     - ``r[a] = r[b] >> r[c][4:0]`` (logical)
   * - 0x08
     - ``SLT a, b, c``
     - ``r[a] = (signed r[b] < signed r[c]) ? 1 : 0``
   * - 0x09
     - ``MUL a, b, c``
     - ``r[a]`` = low 32 bits of ``r[b] * r[c]``
   * - 0x0A
     - ``MAC b, c``
     - ``{ACC_HI, ACC_LO} += sx64(r[b]) * sx64(r[c])`` (signed, modulo 2^64); ``a`` is ignored
   * - 0x0B
     - ``MACZ``
     - ``ACC_LO = 0``, ``ACC_HI = 0``
   * - 0x10
     - ``ADDI a, b, imm14``
     - ``r[a] = r[b] + sx(imm14)``
   * - 0x11
     - ``ANDI a, b, imm14``
     - ``r[a] = r[b] & zx(imm14)``
   * - 0x12
     - ``ORI a, b, imm14``
     - ``r[a] = r[b] | zx(imm14)``
   * - 0x13
     - ``XORI a, b, imm14``
     - ``r[a] = r[b] ^ zx(imm14)``
   * - 0x14
     - ``LUI a, imm20``
     - ``r[a] = imm20 << 12``
   * - 0x18
     - ``LW a, b, imm14``
     - ``r[a]`` = word at ``r[b] + sx(imm14)``, which must be word-aligned
   * - 0x19
     - ``LBU a, b, imm14``
     - ``r[a]`` = ``zx`` of the byte at ``r[b] + sx(imm14)``
   * - 0x1A
     - ``SW a, b, imm14``
     - word at ``r[b] + sx(imm14)`` = ``r[a]``, which must be word-aligned
   * - 0x1B
     - ``SB a, b, imm14``
     - byte at ``r[b] + sx(imm14)`` = ``r[a][7:0]``
   * - 0x20
     - ``BEQ a, b, imm14``
     - if ``r[a] == r[b]`` then ``PC = PC + 4 * sx(imm14)``
   * - 0x21
     - ``BNE a, b, imm14``
     - if ``r[a] != r[b]`` then ``PC = PC + 4 * sx(imm14)``
   * - 0x22
     - ``BLT a, b, imm14``
     - if ``signed r[a] < signed r[b]`` then ``PC = PC + 4 * sx(imm14)``
   * - 0x23
     - ``BGE a, b, imm14``
     - if ``signed r[a] >= signed r[b]`` then ``PC = PC + 4 * sx(imm14)``
   * - 0x24
     - ``JAL a, imm20``
     - ``r[a] = PC + 4``, ``PC = PC + 4 * sx(imm20)``
   * - 0x25
     - ``JALR a, b, imm14``
     - ``r[a] = PC + 4``, ``PC = (r[b] + sx(imm14)) & ~3`` (the target uses ``r[b]`` before the write)
   * - 0x28
     - ``FENCE``
     - a fence request on the data port, then the next instruction
   * - 0x29
     - ``IBAR``
     - a fence request, then the core discards what it has fetched and fetches ``PC + 4`` again
   * - 0x2A
     - ``TRAP``
     - a trap with cause 6 and ``EPC = PC + 4``
   * - 0x2B
     - ``ERET``
     - ``PC = EPC``, ``STATUS.IE = 1`` (the cause field is kept)
   * - 0x3F
     - ``HALT``
     - the core stops fetching and raises ``sleep``; its next PC is its own address

Every other opcode is illegal. A branch or jump that is not taken continues at ``PC + 4``.

Memory accesses
~~~~~~~~~~~~~~~

A data request carries the word address (bits 1:0 zero) and byte enables. ``LW`` and ``SW``
use all four byte enables. ``LBU`` and ``SB`` enable byte ``addr[1:0]``, and ``SB`` repeats its
byte in all four lanes of the write data. An ``LW`` or ``SW`` whose address is not
word-aligned traps with cause 5 before it issues anything. The core's own memory attributes
make every address at or above ``0x8000_0000`` a device address, and its requests carry that
attribute. Write data of a load or fence request is zero, and so are the fields of an idle
request.

Traps and interrupts
~~~~~~~~~~~~~~~~~~~~

A trap replaces the instruction that caused it. It writes ``EPC`` and ``STATUS`` (``IE = 0``,
cause in bits 7:4) and continues at the trap vector ``0x0000_0100``.

.. list-table::
   :header-rows: 1

   * - Cause
     - Source
     - ``EPC``
   * - 1
     - interrupt: some interrupt line is high and ``IE`` is 1
     - the instruction that was not executed
   * - 2
     - a load answered with an error
     - the load
   * - 3
     - a fetch answered with an error
     - the instruction that was not fetched
   * - 4
     - an illegal instruction
     - the instruction
   * - 5
     - a misaligned ``LW`` or ``SW``
     - the instruction
   * - 6
     - ``TRAP``
     - the instruction after it

An interrupt is taken only before an instruction that has not issued a store, a device
access or a fence, which the core meets by deciding at the instruction boundary.

Retire records
~~~~~~~~~~~~~~

Every instruction gives exactly one retire record, and a trap gives the record of its trap
entry in place of the instruction's. ``next_pc`` is the PC of the next instruction. The
writes are:

.. list-table::
   :header-rows: 1

   * - Instruction
     - ``write0``
     - ``write1``
     - Flags
   * - ALU, ``LUI``, ``JAL``, ``JALR``
     - ``r[a]``
     - none
     - none
   * - ``MAC``, ``MACZ``
     - ``ACC_LO`` (12)
     - ``ACC_HI`` (13)
     - none
   * - ``LW``, ``LBU``
     - ``r[a]``
     - none
     - load, device if a device address
   * - ``SW``, ``SB``
     - none
     - none
     - store, device if a device address
   * - ``ERET``
     - ``STATUS`` (15)
     - none
     - none
   * - trap entry
     - ``EPC`` (14)
     - ``STATUS`` (15)
     - those of the load, for cause 2, and none otherwise
   * - others
     - none
     - none
     - none

A write of a record is made even when it leaves the word unchanged, and writes of an unused
port are zero in every field.

SoC model
---------

The SoC model answers both ports with a latency and back-pressure drawn at random per test,
and answers every request in order. Its address map is:

.. list-table::
   :header-rows: 1

   * - Address
     - Target
     - Read
     - Write
   * - ``0x0000_0000`` to ``0x0000_FFFF``
     - memory, 64 KiB
     - the word
     - the enabled bytes
   * - other addresses below ``0x8000_0000``
     - none
     - error response
     - error acknowledge
   * - ``0x8000_0000``
     - FIFO
     - pops: the k-th read (k from 0) returns ``(k * 0x9E37_79B9) ^ 0x5A5A_0000``
     - traced
   * - ``0x8000_0004``
     - trace
     - the number of device writes so far
     - traced
   * - ``0x8000_0008``
     - interrupt status
     - the interrupt lines
     - traced
   * - ``0x8000_000C``
     - interrupt clear
     - zero
     - traced, clears the lines whose bits are 1
   * - ``0x8000_0010``
     - slow target
     - the number of earlier reads of this address, after a latency set by the test
     - traced, after the same latency
   * - ``0x8000_0020`` to ``0x8000_003F``
     - error target
     - error response
     - error acknowledge, not traced
   * - other addresses from ``0x8000_0000``
     - device
     - zero
     - traced

Every device access that the SoC model accepts is logged in order with its address, byte
enables and data (read data for a read), and a test can also set memory words that answer
with an error. The interrupt lines are raised by the test and cleared only by writes to the
interrupt clear register.

Reference model
---------------

The model (``dv/model/ol_ls_model.c``, entry points in ``ol_ls_model.h``) holds one instance
per testbench: the architectural state, the 64 KiB memory image and the device region's
state. ``lsm_init`` sets W and the boot address and clears everything, and each
``lsm_step`` executes one instruction, or the trap entry that replaces it, as instruction
n + 1. Instruction 0 is the boot state. For every n the model keeps the retire record, the
data-port access, the number of stores and device accesses up to n, and enough history to
give the state after n, so the testbench can step the model on the primary's records and
still answer questions about earlier points.

Where the instruction set leaves a detail open, the model decides as follows, and the
testbench core must agree:

- A trap clears ``IE``, writes the cause into bits 7:4 of ``STATUS`` and keeps its other
  bits.
- Only the register fields that an instruction uses are checked against W. ``MAC`` ignores
  ``a``, and ``NOP``, ``MACZ``, ``FENCE``, ``IBAR``, ``TRAP``, ``ERET`` and ``HALT`` ignore
  every field.
- A fetch outside ``0x0000_0000`` to ``0x0000_FFFF`` or of an error word traps with cause 3,
  whether the block answers it (a device region) or the SoC does.
- The error words set by the test answer with an error on both ports.
- Device targets are decoded on the word address, so an ``LBU`` of any byte of the FIFO pops
  it and returns that byte of the popped word. The interrupt clear register clears only the
  lines in its enabled bytes.
- A store to an error word, to the error target or to an address between ``0x0001_0000``
  and ``0x7FFF_FFFF`` is complete for the core, writes nothing, and counts as a store bus
  error with its word address. The device log lists error target accesses with their error,
  and a read that answers with an error has data zero.
- ``HALT`` leaves the state of the instruction before it, so a restore that matches the state
  after ``HALT`` also matches the one before.

Checks against the model
~~~~~~~~~~~~~~~~~~~~~~~~

Every restore is collected as W words and the PC and given to the state query, which
returns the first n at or after a given one whose state equals it. The check then asks that
exactly ``lsm_stores_upto(n)`` stores and ``lsm_devices_upto(n)`` device accesses have
reached the SoC, allowing one more device access when instruction n + 1 is a device load
(the replay register may hold it). Between two STARTs, successive restores give
non-decreasing n.

After a rollback the testbench rewinds the model to the checkpoint's n. Stores, device
writes and the device reads of later instructions are undone, with one exception: a device
load of instruction n + 1 that the model had executed was sent, since the core retires a
device load only after its response. That load stays done at the SoC. When instruction
n + 1 is executed again with the same address and byte enables, the model answers it with
the same data and error and marks the access as replayed, which the SoC must not see again.

The model does not predict interrupts. When the primary's verified records show a trap
entry with cause 1, the testbench calls ``lsm_interrupt`` before stepping on, and the model
refuses the call when ``IE`` is 0. The interrupt lines that the model keeps only serve
reads of the interrupt status register, so a program checked against the model does not
read that register while the test raises lines at random.

At the end the testbench compares the SoC model's memory with ``lsm_mem_image``, its device
log with ``lsm_dev_at``, its FIFO pops and trace with the model's, the block's
``BUS_ERROR`` and ``BUS_ERROR_ADDR`` with ``lsm_bus_errors``, and the checkpoint with the
model's state.

The self-test ``dv/model/ol_ls_model_test.c`` checks the model against hand-worked results:
every instruction, each trap cause, the carry and borrow of ``MAC`` between the accumulator
halves with signed operands, byte stores and loads, the FIFO values and the other device
targets, rewind and replay of device reads, and the final state of a small loop. It also
checks the radar program against its own arithmetic and runs every program builder at each
W and several boot addresses to ``HALT``. It ends with a line such as ``2850 passed, 0
failed`` and exits non-zero on a failure.

Programs
--------

The builders in ``dv/model/ol_ls_programs.c`` write a program from a seed into the model's
own image, for a given W and boot address, and set any error words it needs. The testbench
then loads the image and the error words into the SoC model. Code stays below
``0x0000_8000`` and data above it. When the program does not fit at the boot address, the
word there branches to ``0x0000_0200``, and a boot address inside the handler
(``0x100`` to ``0x1FF``) is refused.

Every program has the same trap handler at ``0x100``. An interrupt writes all ones to the
interrupt clear register, counts in ``r8`` and returns. Any other trap logs ``EPC`` and
``STATUS`` in a ring of 32 entries at ``0x0000_8000`` (offset in ``r11``), skips the faulting
instruction for causes 2, 4 and 5, and returns to the address in ``r3`` after a fetch error.
The handler uses ``r8`` to ``r11`` only. The programs keep ``r0`` at zero and use ``r5`` as
the loop counter.

.. list-table::
   :header-rows: 1

   * - Builder
     - Program
   * - ``lsp_radar``
     - 8 to 32 complex butterflies with ``MAC`` (inputs in Q15, x in Q30), both outputs
       stored, then a 64-bit dot product of 32 full-range words
   * - ``lsp_polling``
     - FIFO pops by word and by byte, trace writes of a running mix, trace count and slow
       target reads, other device reads and writes
   * - ``lsp_interrupt``
     - ``IE`` set around a loop of memory loads, FIFO pops, ``MAC`` and stores, whose results
       do not depend on where interrupts are taken; the count is stored at the end
   * - ``lsp_store_load``
     - 32 store-then-load pairs of every width to the same word, and loads passing a store
   * - ``lsp_store_burst``
     - runs of 40, 20 and 3 times 20 stores, and 18 device stores, back to back
   * - ``lsp_load_burst``
     - runs of 40 loads and 16 byte loads, 16 loads into ``r16`` up when W is 32 or more,
       and loads while stores to other words are held
   * - ``lsp_fence``
     - ``FENCE`` behind ten held stores, ahead of loads of the same words and of device
       accesses, and in a loop
   * - ``lsp_code_write``
     - code copied and built through the data port, ``IBAR``, then called, and the word
       right after an ``IBAR`` patched before it; the old code gives other results
   * - ``lsp_fetch_error``
     - ``JALR`` to ``0x8000_0100``, ``0x8000_0000``, the memory hole, the top of it and an
       error word, each a fetch error
   * - ``lsp_load_error``
     - a memory load, a device load and byte loads answered with an error, each followed by
       stores, and stores to an error word, the error target and the hole
   * - ``lsp_traps``
     - ``TRAP``, illegal opcodes and fields, misaligned ``LW`` and ``SW``, each followed by a
       store, three times round
   * - ``lsp_long_loop``
     - a loop of three loads, a ``MAC`` and four stores over a 64-word window, up to
       100,000 times, for throughput and rollback measurements
   * - ``lsp_random``
     - a random program, below

The random program mixes ALU, ``LUI``, ``MAC``, memory loads and stores, ``FENCE`` and
``IBAR``, forward branches and jumps, calls of one subroutine, and loops of 2 to 6 rounds
that are never nested. Half of its memory accesses go to a pool of eight words, so stores
and loads to the same word are frequent. Options add device accesses (FIFO, trace, slow
target and the rest of the region), traps (``TRAP``, illegal instructions, misaligned
accesses, the error target, an error word and the memory hole) and ``IE`` set for the whole
run. It ends by storing every state word but ``EPC`` and ``STATUS`` at ``0x0000_C000``. A
length of 1,000 words gives about 3,000 to 5,000 instructions.

Testbench
---------

The top-level testbench ``tb_lockstep`` (``dv/tb/lockstep``) connects the block to two
instances of the testbench core, ``u_primary`` and ``u_shadow``, to the SoC model ``u_soc`` on
both SoC ports and the interrupt lines, and to an APB host. Its parameters are those of the
block. The runner sets ``DELAY``, ``STATE_WORDS`` and ``COMMIT_DEPTH`` from the configuration
name (``d2w64c8`` is the default, ``d1w16c4`` and ``d4w64c16`` the two ends), and a suffix
``o1`` sets ``OUTSTANDING`` to 1 (``d2w64c8o1``). Otherwise ``OUTSTANDING`` and ``IRQS`` stay at
4 and 8. A test is chosen with ``+test=NAME`` and seeded with ``+seed=N``. It prints ``TEST
PASSED`` at the end, or ``TEST FAILED`` with a reason for every failed check, and a watchdog
fails a run that is still going after two million cycles.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``tb_lockstep.sv``
     - the top: clock, ``rst_ni``, the block, both cores, the SoC model, watchdog and test
       selection
   * - ``ol_ls_core.sv``
     - the testbench core, with its contract checks and fault injector
   * - ``ol_ls_soc_model.sv``
     - both SoC ports: memory, the device region, error words, interrupt lines, latency and
       back-pressure per port, and logs of every accepted transaction
   * - ``ol_ls_host.svh``
     - APB accesses, register fields, commands, configuration, the checkpoint window and
       ``rst_ni``
   * - ``ol_ls_checks.svh``
     - the model's entry points, the histories of both cores and the checks of every run
   * - ``ol_ls_*_tests.svh``
     - the tests, by subject: program runs, ports, faults, control, targets and the fault
       campaigns

The SoC model answers each port in order. A request that is accepted in cycle c with latency
L is answered in cycle c + L, and never before the answer to the request ahead of it, so a
latency of 1 answers in the next cycle. Each test draws a latency range and a percentage of
cycles with ready low for each port, and can hold a port's ready or its answers for as long
as it likes. The slow target answers after its own latency (40 cycles unless the test sets
it). Side effects (memory writes, FIFO pops, the trace count, interrupt clears) take place
when a request is accepted. The model shares ``rst_ni`` unless a test clears
``shares_reset``, in which case what it owes survives the reset and is answered afterwards.
It also checks the block's side of both ports: a request that is withdrawn or changed before
it is accepted, an unknown valid, a fetch into the device range and more than
``OUTSTANDING`` transactions owed on a port are all errors.

Programs come from the builders. A test builds one in the model, copies the model's memory
image and error words into the SoC model, sets the device regions (region 0 at
``0x8000_0000`` with mask ``0x8000_0000`` unless the test says otherwise) and gives START.
A directed test that needs an exact instruction sequence (a store two instructions ahead of a
load, say) writes a short program into the model word by word with the model's encoders
(``asm_begin`` to ``asm_end`` in ``ol_ls_run_tests.svh``), with a ``HALT`` at the trap vector
to end any trap it did not plan. Interrupt lines are raised in the SoC model and in the model
together, and reach the block at the next clock edge, as from a flop.

The testbench samples every signal at the falling edge of ``clk_i``, where the values of
cycle c are stable, and numbers cycles by the rising edges since time zero. It keeps the
primary's and the shadow's outputs of the last 256 cycles, so that it can repeat the block's
compare (the primary's outputs of cycle t against the shadow's of cycle t + D) without
looking inside the block. An APB access is said to be in the cycle in which ``pready_o`` is
high. The block acts on a STOP in a later cycle than that, so the tests that need the cycle
of a STOP take the cycle before the primary's reset is first low.

The fault tests call the cores' injection tasks, and mute the checks of the other core until
its next reset, since that core then sees a recovery rather than a contract partner. The
parity tests corrupt one bit of ``u_dut.u_ckpt.word_q[i]``, ``u_dut.u_ckpt.pc_q``, every entry
of ``u_dut.u_commit.queue_q`` or ``u_dut.u_commit.replay_q`` with a force that is released at
once, so the flop keeps the wrong value until it is written again. Verilator takes a force of a
packed flop for a second driver, so under Verilator ``parity_ckpt_pc`` and ``parity_replay``
fail at once and say so.

Checks
------

These checks run in every test, and each failure is reported with its cycle.

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - restores
     - The primary's restore writes must be words 0 to W - 1 and then the PC, in consecutive
       cycles from the cycle after its reset rises, with the fetch enable in the cycle after
       the last. The words and PC must be the model's state after some instruction n at or
       after the last restore's, with exactly ``lsm_stores_upto(n)`` stores accepted by the
       SoC since START. The model is then rewound to n, and every record of the primary up to
       n, now verified, must equal the model's record.
   * - stores
     - The j-th store that the SoC accepts must be the model's j-th store (address, byte
       enables, data). The primary must have retired that instruction in some cycle t, the
       shadow must have given the same record in t + D with its whole compare cycle equal,
       and the store must reach the SoC no earlier than t + D + 3.
   * - device accesses
     - The SoC model's device log must equal the model's, entry by entry, as far as both
       go, and at a restore the SoC may be at most one device load ahead. A device read
       must follow a device load of the primary in cycle t, to the same address, whose
       shadow twin was equal in t + D, and reach the SoC no earlier than t + D + 3.
   * - shadow inputs
     - Every input of the shadow (reset, fetch enable, restore, readies, responses, interrupt
       lines) equals the primary's of D cycles before.
   * - reset
     - While ``rst_ni`` is low every output has its reset value, and until the second edge
       after its release no ready, SoC request valid or ``pready_o`` is high. No response
       reaches the primary while it is in reset.
   * - alarms
     - ``alarm_fatal_o`` is always 01 or 10, and 10 whenever a test finds the block FATAL.
       The rollback alarm pulses are counted, and ``ROLLBACKS`` must equal their number.
   * - end of run
     - After STOP (or in FATAL), the checkpoint read through ``CKPT_INDEX`` and ``CKPT_DATA``
       must match the model as a restore does, and, for a program that ran to ``HALT``, the
       model's final state. The SoC memory must equal the model's image rewound to that
       point, and the device log, the trace count, the FIFO pops and ``BUS_ERROR`` must
       equal the model's.
   * - SoC ports and cores
     - The SoC model's port errors (above), and the testbench cores' own contract checks,
       which report as errors.

The model does not predict where interrupts are taken. The testbench steps the model on
each record of the primary. When the record is a trap entry with cause 1, the model takes
an interrupt at that point instead of executing the instruction. If the record is later
undone by a rollback, the rewind undoes the model's interrupt too, so only the records that
end up verified decide where the model takes them. Every run works this way, but only the
tests whose programs set ``IE`` take interrupts: ``interrupts``, ``irq_device_load``,
``random_irq`` and, through the core switch that takes an interrupt in place of a device load,
``contract_device``.

A few tests add checks of their own on top of these. ``device_store_order`` notes for every
memory load of the primary how many device stores came before it in program order, and
requires that many device stores at the SoC before the load is first presented there.
``config_error_coincide`` watches for a store record of the primary in the cycle of a request
into the disputed region. The target tests keep the cycles of every transfer on both sides of
the block, and ``target_load_throughput`` also counts the memory loads that reach the SoC
while the oldest unsent store is released and free to go. That store is taken as free from
D + 4 cycles after its record, one cycle after the earliest the specification allows, so the
count of cycles it lost is never too high.

Tests
-----

Every test runs from ``power_up`` (``rst_ni``, the ID and reset values of the configuration
registers), builds its program with the test's seed and ends with the end-of-run checks
unless it says otherwise. The list is ``dv/tests/lockstep_tests.list``, where each test is
run at the configurations named there. Most tests run at all three configurations, and a set
of program, port and fault tests also runs at ``d2w64c8o1``, where each port owes one
transaction at most.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does and expects
   * - ``boot``, ``radar``, ``polling``, ``long_loop``, ``traps``
     - one program to ``HALT``, with a SoC that answers in one cycle (``boot``) or random
       latency and back-pressure
   * - ``interrupts``
     - the interrupt program, with lines raised at random until the program halts, and at
       least one interrupt taken
   * - ``irq_device_load``
     - the interrupt program, with a line raised in the cycle the SoC accepts each device load,
       while the load is in flight
   * - ``store_load``
     - stores followed by loads of the same word, every load reaching the SoC once and in
       program order
   * - ``store_burst_full``
     - runs of stores against a slow, stalling SoC, until ``COMMIT_DEPTH`` stores are held
   * - ``outstanding_data``, ``outstanding_loads``, ``outstanding_fetch``
     - answers after 24 to 30 cycles, so that each port reaches ``OUTSTANDING`` transactions
       owed, and never more
   * - ``backpressure_fetch``
     - the radar program with the fetch ready low in 75 % of cycles and the data ready in 20 %
   * - ``device_load_order``
     - device loads with a slow target ahead of memory loads, loads in program order
   * - ``device_store_order``
     - trace writes, each followed at once by a memory load of another word: every load
       reaches the SoC after the device stores ahead of it, and at least one load is issued
       while such a store is still held in the block
   * - ``fence_acks``
     - fences behind held stores, each answered only when the SoC owes nothing and every
       older store was sent
   * - ``code_write``
     - code written through the data port, a barrier, and the new code run
   * - ``fetch_device``
     - fetches into the device region, the memory hole and an error word, each trapping,
       and none sent into the device range
   * - ``config_error_device``, ``config_error_memory``
     - regions off, or a region over the data area: FATAL with ``CONFIG`` and no SoC
       transaction in the disputed range
   * - ``config_error_coincide``
     - a store, 0 to 3 other instructions and a load from region 1 (``0x9000``, one page),
       which the core takes for memory, one distance per boot: FATAL with ``CONFIG`` each
       time, the load never sent, and where the store's record and the load's request are
       in one cycle the store never sent. One of the distances must give that cycle.
   * - ``replay_region_off``
     - STOP while a slow-target load is owed, so that the replay register is valid in
       STOPPED, both regions disabled, RESUME: the re-executed load is answered from the
       register without a configuration error, and the program runs to ``HALT``
   * - ``bus_errors``
     - loads and stores answered with an error: traps in the core, ``BUS_ERROR`` and its
       interrupt for the stores, no rollback
   * - ``fault_held_*``, ``fault_released_*``, ``fault_inflight_*``
     - six transient faults in the named core while stores are held, released and kept back
       by the SoC, or sent and not acknowledged, each followed by one rollback
   * - ``fault_device_inflight_*``, ``fault_device_replay_*``
     - a fault while a device load is at the SoC, or just answered, so that the re-executed
       load is answered from the replay register
   * - ``fault_device_backpressure``
     - four times, a verified device load held at the SoC port by back-pressure (stores
       ahead of it let through) when a fault is flagged: the load stays presented through
       the drain, is sent once, fills the replay register, and the re-execution is answered
       from it
   * - ``fault_replay_mismatch``
     - after such a rollback both cores change the device address: FATAL with
       ``REPLAY_MISMATCH``, nothing more at the SoC
   * - ``fault_fetch_device``
     - region 1 at ``0x4000`` (mask ``0xFFFF_C000``), never fetched, and flips of bit 14 of
       the primary's fetch PC until six have led it to fetch there: each gives exactly one
       rollback, the release within W + 24 cycles of the flag plus four for every store or
       answer that may be owed there, no drain time-out, and no fetch in region 1 reaches the
       SoC
   * - ``fault_drain_*``, ``fault_restore_*``
     - a second fault in the named core during the drain or the restore of a rollback
   * - ``fatal_released_store``
     - ``RETRY`` 0, a released device store held at the SoC port by back-pressure, then a
       mismatch: FATAL with ``RETRY``, START refused with ``BUSY`` while the store is held,
       the store sent exactly once, then ``alarm_fatal_o`` back at 01 after START and a
       clean boot
   * - ``contract_store``, ``contract_device``, ``contract_replay``
     - both cores break the contract by a switch (a store flag on a record without a store,
       an interrupt in place of an answered device load, a changed first request after a
       reset): FATAL with ``STORE_UNPAIRED``, ``DEVICE_RECORD`` or ``REPLAY_MISMATCH``
   * - ``permanent_shadow``, ``permanent_primary``
     - a stuck output: exactly ``RETRY`` rollbacks (1 to 5), FATAL with ``RETRY``, alarm 10,
       and the checkpoint matching the stores sent
   * - ``permanent_campaign``
     - twenty boots of fresh programs, each with a random output bit of a random core stuck:
       FATAL with ``RETRY`` and the checkpoint matching the stores sent, or a clean ``HALT``
       when the stuck value never shows
   * - ``progress_spaced``, ``progress_close``
     - ``RETRY`` 2 and ``PROGRESS`` 64: four faults 100 records apart all recover, three
       faults 20 cycles apart end FATAL with ``RETRY``
   * - ``progress_zero``
     - ``RETRY`` 1 and ``PROGRESS`` 0: four faults, each after a verified record, all
       recover
   * - ``parity_ckpt_word``, ``parity_ckpt_pc``, ``parity_queue``, ``parity_replay``
     - a flipped bit in a checkpoint word or the PC before RESUME, in the queue behind
       back-pressure, or in the replay register during a rollback: FATAL with its cause,
       and no corrupted store at the SoC
   * - ``drain_timeout``
     - a rollback while the SoC withholds a fetch answer: FATAL with ``DRAIN_TIMEOUT``
   * - ``drain_short``
     - ``DRAIN_TIMEOUT`` 0 and 1, each with a rollback and with STOP: every drain ends FATAL
       with ``DRAIN_TIMEOUT``, ``alarm_fatal_o`` is 01 again after each START, and a run
       with the reset value ends at ``HALT``
   * - ``stop_offsets``
     - STOP and RESUME until the block has acted on a STOP at every offset from 0 to D + 3
       cycles after a store's acceptance (half of the STOPs follow a store by a chosen delay,
       half are written at random), every restore checked, then the program's end; no
       rollback counted
   * - ``stop_resume_quick``
     - thirty short runs of the polling program, each ended by STOP 0 to D + 3 cycles after
       a store or a device load of the primary, then RESUME retried until taken, and in most
       of them a second STOP during that restore and RESUME again: every restore checked, the
       program's end, no rollback
   * - ``stop_drain``
     - a slow-target load owed: in START's restore, STOP's drain and RESUME's restore the
       mode is RECOVER and a config write is refused with ``CONFIG``, and in the drain a
       second STOP is taken and START and RESUME are refused with ``MODE``
   * - ``owed_fatal_*``, ``owed_stopped_*``
     - a fetch, a slow-target load or a slow-target store owed, then FATAL by a drain
       time-out or STOP: START or RESUME refused with ``BUSY`` until the SoC answers, then
       taken, and a clean boot (a fresh program) or the rest of the program
   * - ``inject_walk``
     - INJECT of every bit of every group in STOPPED, each flagged by its own group alone,
       refused past a group's width and in RUN, with no mismatch or rollback counted
   * - ``inject_settle``
     - three STOPs (one of them beside a mismatch), each followed by INJECT tried back to
       back: refused with ``MODE`` until STOPPED and with ``BUSY`` at least once after, then
       taken, and flagged by its own group alone
   * - ``regs_map``, ``regs_refusals``, ``regs_irq_first``
     - reset values, strobes, read-only and unmapped offsets; every refusal code and their
       order, with ``PSLVERR`` and nothing changed; the interrupts, ``FIRST_MASK``,
       ``FIRST_PC``, ``FIRST_CYCLE`` and CLEAR after a fault
   * - ``regs_events``
     - CLEAR then STOP: ``RECORDS`` counts exactly the records in stage U from the CLEAR's
       cycle to the cycle before the STOP's; a write-one-to-clear of the rollback interrupt
       from one cycle before a rollback's flag to two after it leaves the bit set when written
       up to the flag's cycle and clear from two cycles after; every read-only register
       unchanged by a write and ``CMD`` reading zero; with ``RETRY`` 0, a STOP from two cycles
       before a mismatch's flag to one after it ends FATAL with ``RETRY``, refused with
       ``MODE`` only when written after the flag
   * - ``clear_at_mismatch``
     - the long loop with the rollback interrupt enabled and nine faults, each one flipped output
       bit of the shadow in a random group. Six CLEARs have their access cycle one cycle before, in
       or one cycle after the cycle of the flag, twice each in random order. A CLEAR up to the
       flag's cycle leaves ``MISMATCHES`` and ``ROLLBACKS`` at 1 and ``FIRST_MASK``, ``FIRST_PC``
       and ``FIRST_CYCLE`` holding the fault's group, the model's PC after the last record verified
       before the flag and the flag's cycle counted from reset, and a later one leaves all five at
       zero. Then a write-one-to-clear of the rollback interrupt in the flag's cycle and one and
       two cycles after it. The bit and ``irq_o`` stay set when written up to one cycle after the
       flag and are clear at two, and the counters and the first mismatch record show the mismatch.
       Every rollback restores the last record verified before its flag, and the run ends with nine
       rollbacks
   * - ``resume_after_reset``
     - RESUME after ``rst_ni`` with no START, ``BOOT_ADDR`` written since: the checkpoint
       window and the restore show zeros and the reset value of ``BOOT_ADDR``, and the
       program runs from there to ``HALT``
   * - ``reset_traffic``, ``reset_rollback``, ``reset_fatal``
     - ``rst_ni`` in mid-traffic, mid-rollback or FATAL with a SoC that keeps answering
       across it, an APB access and SoC answers in the first cycle after it, then a clean
       boot
   * - ``target_store_throughput``, ``target_load_throughput``
     - at the defaults with a SoC that takes one request per cycle and answers in one: the
       longest run of stores, and of memory loads, in consecutive cycles at the SoC is at
       least as long as the primary's and at least 16, loads still go one per cycle while
       stores are held, and at least one memory load goes ahead of a released store
   * - ``release_starvation``
     - the load throughput run: a released store loses at most four cycles in a row to
       memory loads
   * - ``target_latency``
     - every fetch and memory load at the SoC one cycle after the primary's, and every
       answer at the primary one cycle after the SoC's
   * - ``target_detection``
     - output flips of each group in the shadow: the flag (one cycle before the alarm) no
       later than two cycles after the first difference, and the primary's reset low in the
       alarm's cycle
   * - ``target_rollback_time``
     - faults with nothing owed at the SoC: the primary's fetch enable at most W + 24 cycles
       after the flag
   * - ``random``, ``random_traps``, ``random_irq``, ``random_errors``
     - random programs with random SoC timing, traps, interrupts, or error words in the
       data area
   * - ``random_faults``, ``random_faults_traps``
     - twelve random transient faults (state word, pipeline bit or output bit) in random
       cores during a random program, with at most one rollback per fault
   * - ``transient_campaign``
     - up to 500 such faults, 150 to 300 cycles apart, during a long loop of loads, ``MAC``
       and stores

The targets print their figures in the log (lines beginning ``target``) and fail above
their bounds.

The list also runs the unit testbenches of the block's parts. A unit testbench is named by
its file list in ``dv/unit`` (``ol_ls_ctrl_tb``, ``ol_ls_cmp_tb``, ``ol_ls_ckpt_tb``,
``ol_ls_regs_tb``, ``ol_ls_commit_tb``) and takes its own test names, ``all`` running every
test of ``ol_ls_commit_tb``.

The comparator's testbench keeps its own model of the first mismatch record. ``first_clear_i``
comes one cycle after the CLEAR's access, so the model keeps a capture made in the cycle of that
pulse or in the cycle before it. Its ``first_clear`` test sets a record, then flips a shadow bit
so that a mismatch is flagged and captured in cycle f, with the CLEAR's access from two cycles
before f to one cycle after it. A CLEAR accessed up to f leaves the new record, with the group
that was flipped, the testbench's cycle count and the checkpoint PC it drove, and one accessed
in f + 1 leaves the record empty. The CLEARs accessed in f - 1 and in f reach the comparator's
cover points of a clear pulse in the capture's cycle (``c_clear_meets_capture``) and in the
cycle after it (``c_clear_after_capture``).

Testbench core
--------------

The testbench core (``dv/tb/lockstep/ol_ls_core.sv``) runs the instruction set above in a
short in-order pipeline. The fetch stage keeps up to four fetches in flight and a four-entry
instruction buffer, and it raises a fetch only while the buffer has room for every response
it owes, so it never needs to hold a response back. Execute takes the oldest buffered
instruction (or the response arriving in that cycle), reads its operands with forwarding from
the two later stages, resolves branches and takes traps. The memory stage issues the data
request from a register that holds its fields until the request is accepted, and a
four-entry writeback queue waits for the responses of loads and fences. Its head retires once
answered, and an entry further back keeps an answer that arrives before it reaches the head. The retire register and the state words are
written at the same edge, so execute always sees the state of every record already given.

Branches are predicted not taken. A taken branch, a jump, ``ERET`` or a trap redirects the
fetch, and the responses still owed for the wrong path are counted and dropped. A load result
is forwarded in the cycle its response arrives, so an instruction that uses it waits only for
that response. With a one-cycle SoC on its own pins the core retires one instruction per
cycle on straight-line code, and issues back-to-back stores and back-to-back memory loads one
per cycle, on its own pins and behind the block alike.

.. list-table::
   :header-rows: 1

   * - Request
     - Issued
   * - memory load
     - as soon as it reaches the memory stage, unless a fence is unanswered. It may be
       speculative, and when an older load traps its response is dropped.
   * - store
     - once no older load or fence is unanswered and no older load was answered with an error
   * - device access, fence
     - in the cycle after the last older record at the earliest

Interrupts are decided in execute, before an instruction issues anything, from the ``IE``
bit as forwarded from the later stages. A load answered with an error is replaced at the head
of the writeback queue by its trap entry, which flushes the rest of the queue, the memory
stage and the instruction buffer.
``IBAR`` stops the fetch when it leaves execute and fetches ``PC + 4`` once its fence is
answered. ``HALT`` stops the fetch, and ``sleep`` rises with its record and stays high until
reset. Every register is reset synchronously. After reset the core takes restore writes
until it sees ``fetch_en_i`` high, and then fetches from the restored PC.

Fault injector
~~~~~~~~~~~~~~

The testbench calls these tasks by hierarchical reference (``u_primary.flip_state(5, 3)``).
Each request takes effect at the first rising edge after the call, and a call made just
after an edge waits for the next one. One request of each kind can be made per cycle. The
injector sits beside the pipeline, and a core that is never injected is exactly the core
described above.

.. list-table::
   :header-rows: 1

   * - Task
     - Effect
   * - ``flip_state(index, bit)``
     - flips a bit of state word ``index``. Index 64 flips the PC of the fetch stage (the
       address of the next fetch), because the architectural PC is read only at start.
   * - ``flip_pipeline(stage, bit)``
     - flips a bit of a pipeline register (table below), counted from the LSB of its packed
       struct
   * - ``flip_output(group, bit)``
     - flips one output bit for one cycle (group 0 fetch, 1 data, 2 retire, 3 status, bit from
       the LSB of the group's struct). The core itself does not see the flip.
   * - ``stick_output(group, bit, value)``
     - holds one output bit at ``value`` from that edge on, through resets
   * - ``unstick()``
     - ends the stuck bit
   * - ``break_contract(item)``
     - arms one contract break (table below), and ``0`` disarms them all
   * - ``mute_checks()``
     - turns the core's checks off until its next reset
   * - ``enable_checks(mode)``
     - 0 turns the checks off, 1 (the default) turns them on except after an injection, and 2
       keeps them on even then

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Bits
   * - 0
     - instruction buffer, four entries of PC, word and fetch error, the oldest in bits 64:0
     - 260
   * - 1
     - memory stage (``stage_t``)
     - 224
   * - 2
     - oldest entry of the writeback queue (``stage_t``)
     - 224
   * - 3
     - data request (``data_req_t``)
     - 72
   * - 4
     - fetch request (``fetch_req_t``)
     - 33
   * - 5
     - addresses of the fetches in flight, the oldest in bits 31:0
     - 128

From its LSB, ``stage_t`` holds ``halt`` (bit 0), ``barrier`` (1), ``write1`` (40:2),
``write0`` (79:41), ``flags`` (82:80), ``issued`` (83), the byte lane (85:84), the
byte-load flag (86), ``wdata`` (118:87), ``be`` (122:119), ``addr`` (154:123), ``device``
(155), ``kind`` (157:156), the access flag (158), ``next_pc`` (190:159), ``pc`` (222:191)
and ``valid`` (223). A flip into an empty entry or a bit that is never read again may have no
effect at all.

.. list-table::
   :header-rows: 1

   * - Item
     - Break
     - Block's response
   * - 1
     - the next record of an instruction that is not a store carries the store flag
     - ``STORE_UNPAIRED``
   * - 2
     - the next device load answered without an error is replaced by an interrupt trap entry
       (cause 1, ``EPC`` at the load, no flags), and everything younger is flushed
     - ``DEVICE_RECORD``
   * - 3
     - the next store that waits for an older load's response is issued at once, and is
       abandoned if that load then traps
     - a store released by the wrong record
   * - 4
     - after the next reset, the first data request has address bit 2 flipped
     - ``REPLAY_MISMATCH`` after a rollback with the replay register valid

Each break acts once and then disarms, and an armed break survives reset. The shadow sees
its inputs ``D`` cycles after the primary, so items 1 to 3 are armed in the shadow ``D``
cycles after the primary, and both cores then break at the same instruction. Item 4 can be
armed in both cores at once because it waits for a reset.

A core whose output, state or pipeline has been injected leaves the contract, and so does
its partner, which then gets the responses of requests it never made until the rollback
reaches it. The injected core turns its checks off by itself until its next reset (for as
long as a bit is stuck or a break is armed). The testbench calls ``mute_checks()`` on the
partner, and ``enable_checks(0)`` on it for a stuck bit.

Hooks
~~~~~

.. list-table::
   :header-rows: 1

   * - Hook
     - Value
   * - ``state_word(index)``
     - state word ``index``, or with 64 the architectural PC (the next PC of the last record,
       or the restored PC)
   * - ``arch_pc()``
     - the architectural PC
   * - ``retired()``
     - records since the core's last reset
   * - ``retired_total``
     - records since time zero
   * - ``cycle_count``
     - rising edges of ``clk_i`` since time zero
   * - ``halted()``
     - ``sleep``
   * - ``quiet()``
     - nothing owed or waiting on either port and no instruction in the pipeline
   * - ``pipeline_bits(stage)``
     - the width of a pipeline register

Contract checks
~~~~~~~~~~~~~~~

The checks watch the core's own pins, with two internal tags per request and record (the
instruction's number, never reused, and its place in the retire order) where a pin alone
cannot tell which instruction is meant. Each failure is an ``$error`` with the cycle.

.. list-table::
   :header-rows: 1

   * - Item
     - Checks
   * - 1
     - Every output is known after the first reset edge, and so is every input valid, with
       its fields while it is valid. Every output is zero in the cycle after an edge with
       reset low, and nothing is requested or retired before fetch is enabled. The equality
       of the two cores is the testbench's compare.
   * - 2
     - A request that is valid and not ready is unchanged in the next cycle, on both ports.
       A fetch response comes only with a fetch owed, and a data response only with a load or
       fence owed. ``quiet()`` shows that nothing is still owed.
   * - 3
     - Accepted data requests follow the instruction order. Loads and stores carry the device
       attribute of their address. A device access or fence is valid only when the records of
       every older instruction have been given, in that cycle at the latest. No store is
       accepted while an older load that later retires is unanswered. Every accepted store,
       device access and fence is followed by its own record with its flags (a device load
       by its record or its cause 2 trap entry), so an abandoned request and an interrupt at
       an issued one both fail.
   * - 4
     - Each record is the instruction at the previous record's next PC (the first at the
       restored PC) and comes in retire order. Write indices are below W, an unused write
       port is zero, a record is not both store and load, and a trap entry has flags only
       for cause 2.
   * - 5
     - A record with the store flag finds its own store accepted at or before it, one per
       store instruction. That its retirement never waits for a younger instruction follows
       from the pipeline and is not checked.
   * - 6
     - Restore writes come only between reset and fetch enable, with an index below W. The
       first fetch is at the restored PC.
   * - 7
     - Not visible at one core's pins. The SoC model holds the lines until they are cleared.
   * - 8
     - A fence or barrier retires only after its response. No fetch is raised while a
       barrier's fence is owed, and the first one after it is at the barrier's ``PC + 4``.
       No fetch is raised after ``HALT``, and ``sleep`` stays high until reset.

Three assertions also guard the core's own bookkeeping: the instruction buffer never
overflows, it never drops more fetch responses than it owes, and every data response it
keeps belongs to an entry of the writeback queue.

Protocol models
---------------

The data port's commit, release, fence, replay and rollback rules were model-checked in Murphi
before its RTL was written. ``make model`` runs both models beside those of the memory BIST's
window, and a model that runs past five minutes fails the target.

.. list-table::
   :header-rows: 1

   * - Model
     - What it covers
     - States
   * - ``dv/murphi/ol_ls_msg.m``
     - the messages: requests, records, verification and release, SoC transactions and their
       in-order answers, a fence, an interrupt, device and memory loads answered with an error,
       rollback, STOP, RESUME and START with answers still owed, a misconfigured region. A
       message that a state does not expect is an error.
     - 1,141,915
   * - ``dv/murphi/ol_ls_pipe.m``
     - the data port cycle by cycle at D = 1: sample register, delay, stage C, stage U, the queue
       with its marks, the load slot, the SoC request register, the kind FIFO, the replay
       register, and stage U closing on every way out of RUN
     - 259,983

Both check that no store of an unverified instruction is sent, that each device access is sent
exactly once over the whole run with rollbacks included, that every load and fence returns
what a sequential execution would, that the checkpoint always matches what was sent, that
answers are routed in order, and that nothing deadlocks. Both also check that from every state
the run can still end, with the program complete and nothing owed, or in FATAL for a
misconfigured run. Each check was seen to fail on a copy of the model with one rule broken (a
load not waiting behind an overlapping store, the replay register unused, interrupts not
masked while it is valid, stage U not closed).

The models found two cases, both of stage U acting on a sample from before a core reset: a
device load accepted just before STOP whose sample reaches stage U after a quick RESUME, and a
STOP, RESUME, STOP sequence in which the ``under_reset`` bit of an older sample would reopen the
stage too early. In the block the restore takes W + 1 cycles, so RUN comes at least W + 3 cycles
after the reset and every old sample has left. The specification states this, and the top
asserts it (``a_no_stale_sample``). The tests ``stop_resume_quick`` and ``stop_offsets`` run both
sequences.

What the models leave out:

- the fetch port, parity errors, the drain time-out, ``rst_ni`` and the comparator's injection
- a retry limit and a progress count above 1
- partial byte enables: there is one memory word with one byte lane, and data values are the
  number of the store that wrote them, which tells values apart at least as well as one-bit
  data
- more than two faults, interrupts, load errors and STOPs in one run, and programs longer than
  three instructions (two in the pipeline model)
- in the message model, the restore and release as separate steps, and memory loads sent
  without passing the load slot (a superset of the orders the block can make)
- in the pipeline model, DELAY above 1, a multi-cycle restore, response registers, a faulty
  primary (a fault acts only as a flag), and the configuration error
- the arbitration of the block: the pipeline model sends the queue head before a waiting load,
  where the block sends the load first. Both orders are legal, since a load that overlaps a held
  store waits for it.
- STOP's drain, which the models run in STOPPED and the block runs in RECOVER, with the same
  outcome at the ports

Fault campaigns and soak
------------------------

The two fault targets of the block are measured by campaigns of numbered faults, and a soak
mixes the stimulus of the other tests in random order. The simulator compiles the testbench at
every run, so each simulation runs a chunk of faults: ``faults_transient`` runs 50 transient
faults and ``faults_permanent`` 20 stuck outputs, and the test's seed s picks faults 50 (s - 1)
to 50 s - 1 (20 for the stuck outputs). Fault k draws its program, its SoC timing and the fault
itself from a seed of its own, so it runs the same in every chunk. Between two faults the block
is left STOPPED or FATAL, and the next fault starts with CLEAR, a fresh program in the SoC model
and in the reference model, and START, so boot and recovery from FATAL are exercised hundreds of
times in one simulation.

Both campaigns also repeat the block's compare. From the fault on, the testbench compares the
shadow's outputs of every cycle with the primary's of D cycles before, from its own samples.
When they first differ in cycle t, the rollback alarm must rise in cycle t + 3, and when they
never differ, no rollback may happen. A fault that never reaches a compared output (a state
word overwritten before it is read, a flip into an empty pipeline entry) therefore ends without
a rollback, and every other fault with one.

Transient faults
~~~~~~~~~~~~~~~~

Each fault runs a random program of 200 to 400 words from ``lsp_random`` with device accesses
and interrupts, which retires about 500 to 1,800 instructions with FIFO pops, device writes,
fences and barriers. Each SoC port draws its latency and back-pressure, the slow target answers
after 5 to 60 cycles, and an interrupt line is raised every 100 to 800 cycles while the program
runs. Once the primary has retired a random number of records, up to the program's length as
the model runs it, one bit of the primary or the shadow is flipped, with equal chances for the
three kinds:

.. list-table::
   :header-rows: 1

   * - Kind
     - Task
     - Bit
   * - state
     - ``flip_state``
     - a bit of a state word, or of the fetch PC
   * - pipeline
     - ``flip_pipeline``
     - a bit of one of the six pipeline registers
   * - output
     - ``flip_output``
     - an output bit of one group, for one cycle

Every fourth fault also waits for the primary's next device load, fence or interrupt entry, the
three in turn, and lands 0 to D + 5 cycles after it. These are the cases of LS-01 and LS-04 in
the design review: a device load that was sent before its record was verified, whose
re-execution is answered from the replay register, a fence behind held stores, and an interrupt
taken in place of an instruction. A fault counts as near such an event when it takes effect
within D + 6 cycles of a device load or fence accepted from the primary, or of an interrupt
entry that the primary retired, whether it was aimed there or not.

The run ends once both cores have halted. The test gives STOP and runs the end checks of every
run (memory image, device accesses in order, trace and FIFO counts, ``BUS_ERROR`` and the
checkpoint against the model's final state), reads ``ROLLBACKS``, which must be 0 or 1, and
checks it against the alarm pulses and its own compare. A failed fault is reported with its
seed, its bit and its cycle, and the chunk goes on with the next one.

Permanent faults
~~~~~~~~~~~~~~~~

A stuck output is drawn over the 221 output bits of a random core, stuck at 0 or 1, and applied
with ``stick_output`` once the primary has retired a random number of records. The program and
the SoC are those of the transient faults, and ``RETRY`` is drawn from 1 to 6 for each fault.

We set ``PROGRESS`` to 65,535 for this campaign. A stuck bit that shows only at some
instructions lets the records before the next one through after each rollback, and with a small
``PROGRESS`` these records clear the retry counter. The fault then takes more than ``RETRY``
rollbacks, or rolls back until the program ends (at ``PROGRESS`` 0 a stuck retire bit took six
rollbacks at ``RETRY`` 3). A campaign program retires fewer than 2,000 records, so at 65,535 the
counter never clears within a run, and a stuck bit that keeps showing ends FATAL after exactly
``RETRY`` rollbacks wherever it shows.

.. list-table::
   :header-rows: 1

   * - Outcome
     - When
     - Checks
   * - FATAL
     - the outputs differed
     - cause ``RETRY``, ``alarm_fatal_o`` 10, ``ROLLBACKS`` and the alarm pulses equal to
       ``RETRY``, the first alarm three cycles after the first difference, and once the ports
       are idle the checks at rest below
   * - fault-free
     - the outputs never differed
     - ``HALT`` with no rollback, and the end checks of a clean run

Any other outcome fails, a run that ends at ``HALT`` after its outputs differed included. A
stuck-at-1 bit shows at once, because idle fields are zero. A stuck-at-0 bit stays unseen when
the program never sets it, such as an address bit above the memory or the core's error flag.

The checks at rest compare the checkpoint, read through the window in FATAL or STOPPED, with
the model, as the end checks do, and allow for two cases that only faults make. A device load
that was sent but never retired is done at the SoC and waits in the replay register, so the
model executes that instruction and rewinds again, which keeps the load done. Conversely, the
model follows the primary's records before they are verified, so after a fault its next
instruction can be a device load that the faulty primary never retired and the SoC never saw.
A rewind would keep that load as sent, so the model steps back over the checkpoint's last
instruction and executes it again.

Soak
~~~~

``soak_mix`` runs three to five episodes per seed. An episode loads a random program of 150 to
500 words with random options (device accesses, traps, interrupts) at a random boot address,
with error words in the data area half of the time, draws the SoC timing, writes the
configuration (``RETRY`` 8 to 15, ``PROGRESS`` 0 to 300) and gives START. Until the program
halts, it then takes up to 40 actions, 30 to 500 cycles apart:

.. list-table::
   :header-rows: 1

   * - Action
     - Share
     - What it does
   * - transient fault
     - 35%, at most six per episode
     - a fault as in the campaign, in a random core, and in one case of four a STOP within 40
       cycles, often during the rollback
   * - STOP and RESUME
     - 20%
     - STOP, the checks at rest, in half of the cases one to three injections of random bits
       (each flagged by its own group alone, ``MISMATCHES`` unchanged), then RESUME
   * - STOP and START
     - 7%
     - STOP and the checks at rest, then START, which runs the program again from boot on the
       memory it has written
   * - refusals
     - 13%
     - START, RESUME or INJECT refused with ``MODE``, a config write refused with ``CONFIG``
       and left unchanged, a ``CKPT_DATA`` read refused with ``WINDOW``
   * - ``rst_ni``
     - 4%, once per seed, never in the last episode
     - ``rst_ni`` in mid-run, then STOPPED with ``ROLLBACKS`` at zero. The episode ends there,
       and the next one boots a fresh program.

With at most six faults and ``RETRY`` at 8 or more, an episode never reaches FATAL. Every
restore is checked against the model as it happens, and every store and device access as it
reaches the SoC. At the end the program must have halted, the end checks of every run apply,
and there may be no more rollbacks than faults.

Running the campaigns
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Runs
   * - ``make lockstep-faults``
     - the 5,000 transient faults and 200 stuck outputs at ``d2w64c8``, in 110 chunks through the
       test runner, logs in ``build/lockstep-faults``. The figures of all chunks are summed in
       ``summary.txt``, and a chunk that fails or prints no figures fails the target.
   * - ``make lockstep-soak SEEDS=N``
     - N soak seeds from ``SOAK_FIRST`` at each of the three configurations, logs in
       ``build/lockstep-soak``
   * - ``make lockstep-test``
     - after the test list, ``dv/tests/lockstep_campaign.list``: the first 200 transient faults
       and 20 stuck outputs at ``d2w64c8``, the first 50 transient faults at ``d1w16c4`` and
       ``d4w64c16``, and soak seeds 1 to 8 at each configuration

Every log begins with its run command. Adding ``+first=K +count=1`` to it runs fault K of that
campaign alone.

Results
~~~~~~~

These are the figures of the current RTL. The runs at ``d1w16c4`` and ``d4w64c16`` were made
through the test runner with chunks 1 to 10 and 1 to 5 of each campaign, outside the make
targets.

.. list-table::
   :header-rows: 1

   * - Run
     - Faults
     - Outcome
   * - ``make lockstep-faults``, transient
     - 5,000
     - 1,517 without a rollback, 3,483 with one, none failed. 1,248 landed near a device load,
       635 near a fence and 599 near an interrupt, 2,435 near at least one (1,250 aimed).
   * - ``make lockstep-faults``, stuck outputs
     - 200
     - 167 FATAL after exactly ``RETRY`` rollbacks, 33 never seen (all stuck at 0), none failed
   * - transient at ``d1w16c4`` and ``d4w64c16``
     - 500 each
     - 126 and 144 without a rollback, the others with one, none failed
   * - stuck outputs at ``d1w16c4`` and ``d4w64c16``
     - 100 each
     - 79 and 82 FATAL after exactly ``RETRY`` rollbacks, the others never seen, none failed
   * - ``make lockstep-soak SEEDS=40``
     - 120 seeds
     - 465 episodes with 2,042 faults, 1,074 rollbacks, 4,339 STOPs, 776 restarts, 3,565
       injections, 1,227 refusals and 106 resets, all passed
   * - ``dv/tests/lockstep_campaign.list``
     - 31 runs
     - all passed, in about one minute on eight cores

Every output flip ended with one rollback. The 1,517 faults without one (703 state words, 812
pipeline bits and two flips of the fetch PC) never reached a compared output, as the
testbench's own compare confirms.

Proofs
------

Six SymbiYosys jobs in ``dv/formal`` prove the comparator, the recovery controller and the data
port at small sizes, and ``make formal`` runs them with the jobs of the other blocks. Each
checker states its properties on the unit's ports, with helper registers where a property needs
history, and writes each of them again as concurrent SVA for the simulator. The checkers are
bound into every run of the block's testbench (``ol_ls_cmp_bind.sv``, ``ol_ls_ctrl_bind.sv`` and
``ol_ls_commit_bind.sv``). The harness module at the end of each checker file drives the unit,
holds the assumptions and adds the invariants on the unit's registers that the induction needs.

.. list-table::
   :header-rows: 1

   * - Job
     - Size
     - Properties
     - Method
   * - ``ol_ls_cmp``
     - full widths
     - A mismatch is flagged one cycle after a compare cycle in which a group differs, exactly
       when that cycle is compared. After a flagged cycle the compare cycles are ignored up to
       the first one whose primary sample has ``under_reset`` set, which is compared again. The
       mask names the groups that differ, and the stage U sample is the primary's sample of the
       same compare cycle. An injection gives its result one cycle later with the mask of its
       own cycle, which is exactly the chosen group when the cores agree (the checker turns the
       chosen bit over in its own way). The first mismatch record changes only on a capture or a
       clear, a capture takes the mask, the cycle count from reset and the checkpoint PC, and a
       clear with no capture in its own cycle or the one before empties the record.
     - k-induction, depth 6
   * - ``ol_ls_cmp_clear``
     - as ``ol_ls_cmp``
     - the same, and a record captured in the cycle of the clear pulse
       (``a_first_clear_capture``) or in the cycle before it (``a_first_clear_after_capture``)
       is kept
     - k-induction, depth 6
   * - ``ol_ls_ctrl``
     - W = 16, every configuration value
     - ``u_run_o`` is high exactly in RUN without a flag or STOP, and RUN is left with it closed
       unless a fatal condition ends it. Fetch is enabled in exactly the cycles of RUN, and RUN
       starts at least W + 3 cycles after the last cycle of core reset. Restore writes come only
       in RECOVER with the core out of reset and fetch disabled: words 0 to W - 1 and then the
       PC, each once and in order, each with the checkpoint entry read in the cycle before, and
       fetch is enabled in the cycle after the PC. A rollback whose ports are idle from the 21st
       cycle after its flag enables fetch by cycle W + 24. A flag with fewer than ``RETRY``
       rollbacks since START or since ``PROGRESS`` records rolls back unless another fatal
       condition comes with it, a flag at the limit enters FATAL with cause ``RETRY``, and
       nothing else gives that cause. The cause is non-zero exactly in FATAL and kept there.
       ``alarm_fatal_o`` is ``01`` or ``10``, and ``10`` exactly in FATAL. ``alarm_rollback_o``
       pulses only after a flag below the limit. The core is held in reset in STOPPED and
       FATAL, is reset in the cycle after a flag or STOP in RUN or RECOVER, and leaves reset only
       after two cycles in it with both ports idle in the last one.
     - k-induction, depth 6
   * - ``ol_ls_ctrl_cover``
     - as ``ol_ls_ctrl``
     - the bound met exactly (fetch enabled in cycle W + 24 after a port busy up to cycle 20), a
       release after two rollbacks, FATAL at a retry limit of two
     - cover, depth 45
   * - ``ol_ls_commit``
     - ``COMMIT_DEPTH`` 4, ``OUTSTANDING`` 2, D = 1, addresses of 4 bits, data of 16 bits with
       two byte enables
     - Against a model of the specification's queue, memory loads and owed transactions: a
       store enters the SoC request register only from the head of the queue, released, with
       its own address, byte enables and data. A device load enters only from the head,
       verified, and leaves the queue, so it is sent once per verification. Memory loads go in
       program order, with no fence or device access and no overlapping store held. Every held
       request and memory load finds room, so nothing is dropped. A fence is answered (no error,
       data zero) only as the oldest held request, verified, with every store sent before it
       acknowledged and the request register empty. A SoC load response reaches the primary in
       the next cycle unless it is in reset, and a store acknowledge with an error is reported
       with that store's address. Any other response to the primary is a fence answer or the
       replay answer. The SoC never owes more than ``OUTSTANDING``, a request waits unchanged
       for its ready, and ``busy_o`` is high exactly while something is owed or a released
       store is held.
     - k-induction, depth 6
   * - ``ol_ls_commit_cover``
     - as ``ol_ls_commit``
     - a store, a device load and a fence leaving the queue, a load passing a held store,
       ``OUTSTANDING`` transactions owed, a flush keeping a released store, a replayed load
       answered
     - cover, depth 20

The comparator's harness gives injections only with a bit inside the group's width, as the
registers refuse the others, and a capture only with a flag, as the controller does.

The controller's harness gives one command at a time, changes the configuration only after a
cycle in STOPPED or FATAL, and applies a record only while ``u_run_o`` is high with no fatal
condition, as the top does. Flags, fatal conditions, the busy inputs and the checkpoint data are
free. The rollback bound needs no assumption on the ports, because it is stated for the
rollbacks whose ports are idle from the 21st cycle after the flag. From then on the drain waits
only for its two reset cycles and the restore takes W + 3 cycles, which is where W + 24 comes
from. A STOP ends the count, since that rollback ends in STOPPED.

The data port's harness stands in for the top, the controller and the primary. The job narrows
the package's address and data widths, and the harness refuses to elaborate if that did not
take. We assume:

- one region configuration for the whole trace,
- stage U sees the primary's request and ready three cycles late and opens only after three
  cycles out of reset, and a cycle with stage U closed after that, or a fatal condition in stage
  U, puts the primary into reset in the next cycle (a flag, STOP or FATAL),
- the primary leaves reset after at least two cycles in it with nothing owed, and after a fatal
  condition only once START's clear has come, which it does in reset with nothing owed,
- requests come only out of reset and wait unchanged until accepted,
- the first request after a release with the replay register valid is that load again, since
  the re-execution is deterministic and the interrupt lines are held low,
- a record with the store flag finds its store verified, by the store's own sample at the
  latest, and after a device load's sample the next record is that load's, with the device and
  load flags, at least three cycles after the primary got the response (while the replay
  register is valid every record is that load's).

The SoC's ready and responses are free, and a response with nothing taken is dropped by the
port and by the model alike. The model holds what the specification says the port holds, and
its checks look at the SoC request register one cycle after the port decides, so its head may
still hold the entry that the port sent in the cycle before.

The clear pulse ``first_clear_i`` comes one cycle after the CLEAR's access. The specification
counts or sets an event in the cycle of CLEAR after the clear, as the registers do for the
counters and ``BUS_ERROR``, so a capture in the access cycle, which is the cycle before the
pulse, is kept as well as one in the pulse's own cycle. A comparator whose pulse empties a record
captured in the cycle before it fails ``a_first_clear_after_capture`` of ``ol_ls_cmp_clear`` at
step 5.

Each proof was also run against planted RTL changes, and none of them passed: an ignore window
that never closes, an injection in the wrong group or bit, a record with the wrong cycle or
captured on every flag, one extra drain cycle, a drain that ignores the data port, the PC
written one step early, one rollback too many, stage U left open by STOP, an alarm pair of
``11`` in RECOVER, a store sent before its release, a fence answered with a transaction owed,
device-load responses kept from the primary, one transaction over ``OUTSTANDING``, a load sent
past a held fence, and a response taken with nothing owed. With all three checkers bound, the
247 runs of the block's testbench in ``dv/tests/lockstep_tests.list`` passed with no checker
failure. The six jobs take 2 s to 35 s each on eight cores.

Coverage
--------

``make coverage`` measures the lockstep block with runs of its own, in the same target as
``ol_mbist`` and the logic BIST (see "Coverage" in the verification document). The runner takes
it as a third suite: the list ``dv/coverage/lockstep_coverage.list``, ``rtl/ol_lockstep.f``, the
top-level testbench ``tb_lockstep`` built with ``-GDELAY``, ``-GSTATE_WORDS`` and
``-GCOMMIT_DEPTH`` from a configuration written ``DELAYxSTATE_WORDSxCOMMIT_DEPTH`` (``2x64x8`` is
``d2w64c8``), the unit testbenches of ``dv/unit`` and the reference model and program builders
in C. The unit testbenches start from values drawn from the seed, as those of ``ol_mbist`` do.

We build the top-level testbench at ``2x64x8`` alone. The parameters change widths, depths and
loop bounds, and builds at ``1x16x4`` and ``4x64x16`` gave Verilator the same lines and branches.
The only point that depends on them is the cover point ``c_index_ignored`` of ``ol_ls_ckpt``,
which exists below 64 state words (see below). The testbench's own files carry no coverage points
(``dv/coverage/ol_coverage.vlt``). With their points left in, the top-level runs took three times
as long.

The list holds 23 runs. Seventeen are top-level tests with the seed of their ``d2w64c8`` line in
``dv/tests/lockstep_tests.list``, and six are unit tests of the controller, the register file,
the data port, the checkpoint and the comparator. They were chosen from every passing ``d2w64c8`` run of the test
list and every unit test as a small set that gives every line, branch and cover point that all of
them give, and each line of the list says what it adds. The unit runs add what no top-level run
gives: eight cover points of the controller, among them a fatal condition in STOPPED and STOP in
the drain and in the restore, the ``REPLAY_PARITY`` arm of its cause encoder, an ``IRQ_STATUS``
write in the cycle of a new event, a stray answer at the data port, a record that writes one
index twice, and a CLEAR that meets a capture of the first mismatch record in its own cycle and
in the cycle after it (``c_clear_meets_capture``, ``c_clear_after_capture``).

The tests ``parity_ckpt_pc`` and ``parity_replay`` run only in the simulator (under Verilator
they stop with a failure) and are left out. The ``REPLAY_PARITY`` path is reached by the
controller's unit testbench and by the data port's ``replay_parity`` test, which ``all`` runs.

No line of the lockstep block is excluded in ``dv/coverage/exclusions.tsv``. Every file reaches
100% of its lines and branches:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``ol_lockstep.sv``
     - 7/7
     - 6/6
   * - ``ol_ls_ckpt.sv``
     - 28/28
     - 12/12
   * - ``ol_ls_cmp.sv``
     - 8/8
     - 10/10
   * - ``ol_ls_commit.sv``
     - 114/114
     - 46/46
   * - ``ol_ls_ctrl.sv``
     - 85/85
     - 22/22
   * - ``ol_ls_delay.sv``
     - 5/5
     - 2/2
   * - ``ol_ls_fetch.sv``
     - 35/35
     - 10/10
   * - ``ol_ls_regs.sv``
     - 159/159
     - 48/48

All 59 cover points of the ``2x64x8`` build were hit. The register file's ``c_refusal`` counts
as one point over its generate loop, so ``regs_refusals`` checks every code on its own.
``c_index_ignored`` of ``ol_ls_ckpt`` stands only in builds below 64 state words and counts a
verified record that writes an index at or above W. The testbench core treats such a register
field as an illegal instruction, and a write by one core alone is a mismatch and never
verified, so no top-level test reaches it. A checkpoint unit test at ``STATE_WORDS`` 16 with
write indexes over the whole field would.

The suite adds one top-level and five unit-testbench builds, which run beside the ``ol_mbist``
builds, and 23 runs of one to six seconds. Run alone on eight cores it took 177 s, of which
172 s was the build of the controller's unit testbench. Its tasks are inlined into one function
of about 90,000 lines, and the other builds took 31 s to 59 s. In the ``.ci/run`` of the released
tree, ``make coverage`` passed in 557 s with 94 runs and 179 of 179 cover points.
