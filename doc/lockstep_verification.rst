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
