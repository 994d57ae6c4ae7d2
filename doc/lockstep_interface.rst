Olivenite lockstep interface specification
==========================================

``ol_lockstep`` runs two identical DSP cores in lockstep and rolls them back when they
disagree. Both cores run the same program on ``clk_i``. The primary core drives the SoC
through the block, and the shadow core gets every input of the primary ``D`` cycles later.
The block compares the primary's outputs with the shadow's, delayed by the same ``D``
cycles, and only a retire record whose compare cycle matched is verified. A verified record
moves a checkpoint of the architectural state and releases the oldest held store, so nothing
with a side effect leaves the block before the instruction behind it has been verified. When
the outputs differ, both cores are reset, reloaded from the checkpoint and released again. A
fault that keeps coming back is reported as fatal to the safety manager.

The cores sit outside the block behind the contract below. Safety software controls the
block over APB. There is no TAP and no clock crossing.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Legal values
   * - ``DELAY`` (D)
     - 2
     - 1 to 4
   * - ``STATE_WORDS`` (W)
     - 64
     - 16, 32, 64
   * - ``COMMIT_DEPTH``
     - 8
     - 4, 8, 16
   * - ``OUTSTANDING``
     - 4
     - 1 to 8
   * - ``IRQS``
     - 8
     - 1 to 32

Elaboration fails with ``ol_lockstep: DELAY must be 1 to 4``, ``ol_lockstep: STATE_WORDS must
be 16, 32 or 64``, ``ol_lockstep: COMMIT_DEPTH must be 4, 8 or 16``, ``ol_lockstep:
OUTSTANDING must be 1 to 8`` or ``ol_lockstep: IRQS must be 1 to 32`` on other values. There
are two device regions.

Ports
-----

The structured types are those of ``ol_ls_pkg``. Addresses and data are 32 bits with four
byte enables.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Dir
     - Description
   * - ``clk_i``
     - 1
     - in
     - 64 MHz clock of the block, the cores and the SoC ports, also PCLK
   * - ``rst_ni``
     - 1
     - in
     - asynchronous reset, also PRESETn, released through a two-flop synchronizer
   * - ``p_rst_no``, ``s_rst_no``
     - 1
     - out
     - reset of the primary and of the shadow, low active, from flops
   * - ``p_fetch_en_o``, ``s_fetch_en_o``
     - 1
     - out
     - fetch enable
   * - ``p_restore_o``, ``s_restore_o``
     - ``restore_t``
     - out
     - restore write: a state word by ``index``, or the PC when ``pc`` is set
   * - ``p_fetch_req_i``, ``s_fetch_req_i``
     - ``fetch_req_t``
     - in
     - fetch request (valid, address)
   * - ``p_fetch_ready_o``, ``s_fetch_ready_o``
     - 1
     - out
     - fetch ready
   * - ``p_fetch_rsp_o``, ``s_fetch_rsp_o``
     - ``rsp_t``
     - out
     - fetch response (valid, error, data)
   * - ``p_data_req_i``, ``s_data_req_i``
     - ``data_req_t``
     - in
     - data request (valid, kind, device attribute, address, byte enables, write data)
   * - ``p_data_ready_o``, ``s_data_ready_o``
     - 1
     - out
     - data ready
   * - ``p_data_rsp_o``, ``s_data_rsp_o``
     - ``rsp_t``
     - out
     - load or fence response
   * - ``p_retire_i``, ``s_retire_i``
     - ``retire_t``
     - in
     - retire record
   * - ``p_status_i``, ``s_status_i``
     - ``core_status_t``
     - in
     - sleep and error
   * - ``p_irq_o``, ``s_irq_o``
     - ``IRQS``
     - out
     - interrupt lines
   * - ``soc_fetch_req_o``
     - ``fetch_req_t``
     - out
     - SoC fetch request
   * - ``soc_fetch_ready_i``
     - 1
     - in
     - SoC fetch ready
   * - ``soc_fetch_rsp_i``
     - ``rsp_t``
     - in
     - SoC fetch response
   * - ``soc_data_req_o``
     - ``soc_req_t``
     - out
     - SoC data request (valid, write, address, byte enables, write data)
   * - ``soc_data_ready_i``
     - 1
     - in
     - SoC data ready
   * - ``soc_data_rsp_i``
     - ``rsp_t``
     - in
     - SoC load response or store acknowledge
   * - ``irq_i``
     - ``IRQS``
     - in
     - level-sensitive interrupt lines from the SoC, on ``clk_i``
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i`` (12), ``pwdata_i`` (32),
       ``pstrb_i`` (4), ``pprot_i`` (3)
     - 
     - in
     - APB4 request, ``pprot_i`` is ignored
   * - ``pready_o``, ``prdata_o`` (32), ``pslverr_o``
     - 
     - out
     - APB4 response
   * - ``irq_o``
     - 1
     - out
     - interrupt to software, from a flop
   * - ``alarm_rollback_o``
     - 1
     - out
     - one-cycle pulse per rollback
   * - ``alarm_fatal_o``
     - 2
     - out
     - ``01`` while healthy, ``10`` once fatal, from two flops

Every request uses valid and ready, and a transfer takes place in a cycle with both high. A
response is a one-cycle valid with no ready. Both SoC ports answer their requests in order,
stores with an acknowledge.

The core contract
-----------------

The block relies on these properties of the cores. The testbench core checks each of them on
its own pins (see the verification document, section Testbench core).

1. The two cores are identical and deterministic. Equal inputs from reset give equal outputs
   in every cycle, and no output is X after reset. A core's reset is sampled at the clock
   edge, and from the cycle after the first edge with reset low every output is zero.
2. Each core has a fetch port and a data port. A valid request keeps its fields until it is
   accepted. Fetches, loads and fences get exactly one response each, in order, never
   back-pressured, with an error bit. Stores get no response and are complete when accepted.
3. Data requests are issued in program order, with the core's own device attribute. A memory
   load may be issued speculatively and its instruction flushed later. A store is issued only
   when no older instruction can still trap or be flushed. A device access (load or store) or
   a fence is issued only when every older instruction has retired, at the latest in the
   cycle of the request. Once accepted, a store, device access or fence always retires: its
   instruction's record follows, or, for a device load answered with an error, the record of
   the trap entry that replaces it, with the same flags. An interrupt is taken only at an
   instruction that has not issued a store, device access or fence. A request that is valid
   and still waiting for ready counts as issued, and a core issues nothing in the cycle in
   which it takes an interrupt.
4. The retire port gives at most one record per cycle, in program order. A record carries the
   next PC (a trap entry included), up to two state-word writes (index below W, 32-bit data)
   and flags for a store, a load and a device access. Every architectural change of the
   instruction is in its record, and an interrupt taken appears as the record of its trap
   entry.
5. A store is accepted at or before the cycle of its own record, one store per store
   instruction, and its retirement never waits for a younger instruction.
6. While out of reset with fetch disabled, a core takes restore writes. When fetch is enabled
   it starts at the restored PC with the restored state. Nothing else survives its reset.
7. Interrupt inputs are level-sensitive and stay high until software clears them at the
   source, so an interrupt that a rollback undoes is taken again.
8. The core's fence and instruction-barrier instructions issue a fence request on the data
   port and wait for its response, and the barrier then refetches. Code written through the
   data port is fetched only after such a barrier.

Compare and verification
------------------------

Both cores' outputs are registered at the block's ports, the primary's through ``D`` more
stages, so the primary's output of cycle t is compared beside the shadow's of cycle t + D.
The result is registered (stage C), and in the next cycle (stage U) it acts on the same
primary sample. A difference at the shadow's outputs in cycle t is flagged in cycle t + 2, and
seen at the ports in cycle t + 3 as the rollback alarm and the primary's reset. Requests and
records of the primary in cycle t are therefore in stage U in cycle t + D + 2.

.. list-table::
   :header-rows: 1

   * - Group
     - Fields
     - Bits
   * - fetch
     - ``fetch_req_t``: valid, address
     - 33
   * - data
     - ``data_req_t``: valid, kind, device, address, byte enables, write data
     - 72
   * - retire
     - ``retire_t``: valid, flags, next PC, both state writes
     - 114
   * - status
     - ``core_status_t``: sleep, error
     - 2

Every field is compared in every cycle, idle ones included. A request or record is checked
when its whole compare cycle matched and the block is in RUN with no STOP in that cycle. The
checks of the data port (configuration, replay and pairing) look at checked items. An item is
verified when it is checked and no fatal condition is raised in that cycle, so a mismatch in any
group, or a failed check of any item, blocks every action of that stage. A verified record
writes its state words and the PC into the checkpoint. If the same index is written
twice, ``write1`` wins, and a write at an index at or above W is ignored.

After a mismatch, comparisons are ignored until the first compare cycle whose primary sample
was taken after an edge with the primary in reset. From then on every cycle is compared
again, the reset and the restore of both cores included.

Data port
---------

The primary's stores, device accesses and fences are held in an in-order queue of
``COMMIT_DEPTH`` entries. Memory loads pass it. A load or store is a device access when its
address falls in a device region or the core marks it as one, so an access on which the two
disagree is held like a device access and never sent (see Configuration error). A region
matches an address when it is enabled and ``(addr & MASK) == (BASE & MASK)``.

A transaction is owed from the cycle it enters the port's SoC request register until its
response or acknowledge arrives. A request enters that register only while fewer than
``OUTSTANDING`` transactions are owed on the port, and once presented to the SoC it keeps its
valid and fields until it is accepted, in every mode.

- A store is released by the next verified record with the store flag, oldest first, and is
  sent when it reaches the head of the queue. A store accepted in cycle t with its record in
  cycle t reaches the SoC no earlier than cycle t + D + 3.
- A device load is sent once its own request has been verified and it is at the head of the
  queue. Its response goes to the primary and into the replay register.
- A fence never reaches the SoC. It is answered (valid, no error, data zero) once its request
  has been verified, it is at the head of the queue, and every data transaction sent before it
  has been answered or acknowledged. After a rollback it is simply repeated.
- A memory load goes to the SoC at once unless it overlaps a store in the queue (same word,
  any common byte enable), the queue holds a device access not yet sent or a fence not yet
  answered, or the SoC request register cannot take it in that cycle. Then it waits in a
  one-entry load slot, and the port accepts nothing else until it has gone. There is no
  forwarding: the load is sent after the store and reads its value. Loads go to the SoC in
  program order.
- A memory load (from the port or the slot) goes before a released queue head that is ready in
  the same cycle, so that loads keep their one-cycle latency while stores are released. A
  released head that has lost four cycles in a row goes first once.
- The data ready depends only on the block's state: it is high while the primary is out of
  reset, the queue is not full and the load slot is empty.

The SoC therefore sees a load pass an older held store to another word, as with any store
buffer. A fence, and every device access, orders everything before it: nothing younger
reaches the SoC before it, and a fence is answered only when everything older is complete.
Code written through the data port reaches fetches in order once the core has passed a fence
(contract item 8).

The SoC acknowledges every store. An acknowledge with the error bit is an imprecise bus error.
It is reported to software in ``BUS_ERROR`` with the store's address and raises the bus error
interrupt. It is not a lockstep fault, and the core is not told.

Configuration error
~~~~~~~~~~~~~~~~~~~

A checked load or store whose core attribute disagrees with the device regions is a
configuration error. The block enters FATAL with cause ``CONFIG``, and the request is never
sent. Fences and a load answered from the replay register are not checked against the
regions, and the reserved kind code 3 is taken as a fence.

Replay register
~~~~~~~~~~~~~~~

A device load that has been sent but whose record is not yet verified would be sent again by
the re-execution after a rollback. The replay register holds the last device load sent
(address, byte enables, response data and error, with parity) from its send until the first
verified record after it, which must carry the device and load flags. It takes the response
even while a rollback drains. When the primary is released with the register valid, the
checkpoint lies just before that load and the interrupt lines to the cores are held low until
the register clears. The first data request of the re-execution is compared when it is
accepted. If it is a load with the same address and byte enables, it is answered from the
register and does not reach the SoC. Any other first request is held, and when it is checked
the block enters FATAL with cause ``REPLAY_MISMATCH``. It is never sent. The check does not look
at the regions, so a region changed in STOPPED while the register is valid does not change the
outcome.

Pairing checks
~~~~~~~~~~~~~~

A checked record with the store flag when no unreleased store is held, and a first checked
record after a device load was sent that lacks the device and load flags, are contract
violations. The block enters FATAL with cause ``STORE_UNPAIRED`` or ``DEVICE_RECORD``.

Fetch port
----------

A fetch goes to the SoC at once through one register stage. Its response goes to the
primary one cycle after it arrives and to the shadow ``D`` cycles later. A fetch whose address
falls in a device region is not sent. Once its request is verified and every older fetch has
been answered, it is answered with an error (valid, error, data zero), and the port accepts
nothing else while it waits. A device fetch still waiting when the primary is reset is
discarded. It is not owed and does not hold a drain. Fetches are not checked against held
stores. A fetch that the SoC request register cannot take waits in a one-entry skid register.
The fetch ready is high while the primary is out of reset, the skid register is empty, no
device fetch waits, and fewer than ``OUTSTANDING`` fetches are owed or waiting to be sent, so
the port never owes more than ``OUTSTANDING``.

Added latency: a memory load or fetch of the primary in cycle t is at the SoC in cycle t + 1,
and a response at the SoC port in cycle t is at the primary in cycle t + 1. A memory load that
waits in the load slot for one of the reasons above, a released queue head going first among
them, is later by the time it waits.

Modes and rollback
------------------

.. list-table::
   :header-rows: 1

   * - Mode
     - Code
     - Cores
     - Left by
   * - STOPPED
     - 0
     - held in reset
     - START, RESUME
   * - RUN
     - 1
     - running
     - mismatch, STOP, a fatal condition
   * - RECOVER
     - 2
     - reset, then restored
     - release (RUN), a pending STOP (STOPPED), a fatal condition
   * - FATAL
     - 3
     - held in reset
     - START, ``rst_ni``

The mode after ``rst_ni`` is STOPPED. Stage U acts in RUN only. Every way out of RUN closes it
in that same cycle, before anything held is discarded.

A rollback starts when a mismatch is flagged in RUN or RECOVER (cycle f). It runs these steps.

1. ``alarm_rollback_o`` pulses and ``p_rst_no`` falls in cycle f + 1. ``s_rst_no`` falls ``D``
   cycles later.
2. Drain. While the primary is in reset, held entries that are not released, a waiting device
   fetch and the load slot are discarded. Released stores are still sent. Responses still owed are
   absorbed and not given to the cores, device-load data goes into the replay register, and
   acknowledges are checked. The drain lasts at least two cycles and ends when neither port
   owes anything and no released store is left. If it lasts more than ``DRAIN_TIMEOUT``
   cycles, the block enters FATAL with cause ``DRAIN_TIMEOUT``.
3. Restore. ``p_rst_no`` rises, and in the next W + 1 cycles ``p_restore_o`` writes state words
   0 to W - 1 and then the PC from the checkpoint. The shadow gets the same writes ``D`` cycles
   later. A checkpoint word with bad parity enters FATAL with cause ``CKPT_PARITY``.
4. Release. ``p_fetch_en_o`` rises in the cycle after the last restore write, and the mode is
   RUN from that cycle.

RUN is therefore entered at least W + 3 cycles after the primary's reset was asserted, which is
more than the ``D`` + 2 cycles that a sample takes to reach stage U. No request or record of the
cores from before the reset reaches stage U while it is open, whatever mix of STOP, RESUME and
mismatches came before.

With nothing owed at the SoC and no released store held at the flag, ``p_fetch_en_o`` rises
at most W + 24 cycles after the flag. Each released store held at the flag adds the time to
send it and have it acknowledged. A mismatch during a rollback starts it again from step 1.
STOP's drain and the restore of START and RESUME run in RECOVER too.

Each rollback counts toward the retry limit. When a mismatch arrives with the retry counter
already at ``RETRY``, the block enters FATAL with cause ``RETRY`` instead of rolling back, so a
fault that never goes away ends FATAL after exactly ``RETRY`` rollbacks. ``PROGRESS`` verified
records after the last rollback clear the counter, and a ``PROGRESS`` of zero clears it at the
first one. ``PROGRESS`` must therefore exceed the records that a faulty core can make before its
fault shows, or a permanent fault rolls back for ever. The drain counter starts with the first
cycle of reset, so a ``DRAIN_TIMEOUT`` below 2 ends every drain in FATAL.

FATAL holds both cores in reset. Its cause is the first one raised, and with several in one
cycle the lowest code. Entering FATAL discards what is not released, as a drain does, and
released stores are still sent, with no time-out. A queue parity error empties the whole queue,
so nothing more is sent from it. START leaves FATAL and sets ``alarm_fatal_o`` back to ``01``.

Commands
~~~~~~~~

- STOP, in RUN, resets the cores at once and drains like a rollback without the restore, then
  enters STOPPED. It is not counted as a rollback. In RECOVER it ends the rollback after the
  drain, or at once during the restore. The checkpoint keeps the last verified state.
- RESUME, in STOPPED, runs the restore and release from the checkpoint.
- START, in STOPPED or FATAL, clears the checkpoint (every word zero, the PC at
  ``BOOT_ADDR``), the queue, the replay register, the retry counter and the fatal cause, and
  then runs the restore and release, so boot and recovery share one path.
- INJECT, in STOPPED once STOPPED has lasted eight cycles (so that both cores' reset outputs
  are being compared), flips bit ``INJECT.BIT`` of group ``INJECT.GROUP`` on the shadow side for
  one compare cycle. The result is the group mask flagged in that cycle, and the test passes
  when exactly that group flagged. It raises the injection interrupt.
- CLEAR zeroes the counters, ``BUS_ERROR`` and the first mismatch record, in any mode.

Both ports keep counting and routing what they owe in every mode, STOPPED and FATAL included.
START and RESUME are refused while either port owes a transaction, holds a request that the
SoC has not yet accepted, or holds a released store, because the SoC matches responses by order
alone. After a drain
time-out only ``rst_ni``, which the SoC shares, clears a SoC that never answers.

Registers
---------

APB4 on ``clk_i``. Every access completes with ``pready_o`` high in its access phase or one
cycle later, counted from the edge at which the block leaves reset for an access that began in
reset, and its checks see the state of the cycle in which ``pready_o`` is high. Out of reset,
``pready_o`` is low only in the one wait state of an access phase that followed no setup
phase. Writes
honour the byte strobes, and a write to ``CMD`` needs strobe 0. Unmapped offsets read as zero
and ignore writes, read-only registers ignore writes without an error, and ``CMD`` reads as
zero. Reserved bits read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x4C53_0102``
     - block and version
   * - 0x004
     - ``CMD``
     - WO
     - 0
     - 0 START, 1 STOP, 2 RESUME, 3 INJECT, 4 CLEAR, exactly one per write
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - 1:0 mode, 7:4 fatal cause, 11:8 last refusal, 12 replay valid, 13 busy (a port owes
       something), 16 injection done, 17 injection passed, 23:20 injection group mask
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 rollback, 1 fatal, 2 bus error, 3 injection done
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - as ``IRQ_STATUS``
   * - 0x014
     - ``INJECT``
     - RW
     - 0
     - 1:0 group (0 fetch, 1 data, 2 retire, 3 status), 14:8 bit
   * - 0x020
     - ``BOOT_ADDR``
     - config
     - 0
     - 31:2 boot address, bits 1:0 read as zero
   * - 0x024
     - ``RETRY``
     - config
     - 3
     - 3:0 retry limit
   * - 0x028
     - ``PROGRESS``
     - config
     - 256
     - 15:0 verified records that clear the retry counter
   * - 0x02C
     - ``DRAIN_TIMEOUT``
     - config
     - 1024
     - 15:0 cycles
   * - 0x030
     - ``REGION_ENABLE``
     - config
     - 0
     - 0 region 0, 1 region 1
   * - 0x038, 0x040
     - ``REGIONn_BASE``
     - config
     - 0
     - 31:0 base
   * - 0x03C, 0x044
     - ``REGIONn_MASK``
     - config
     - 0
     - 31:0 mask
   * - 0x050
     - ``MISMATCHES``
     - RO
     - 0
     - mismatches acted on in RUN and RECOVER, saturating
   * - 0x054
     - ``ROLLBACKS``
     - RO
     - 0
     - rollbacks started, saturating
   * - 0x058
     - ``RECORDS``
     - RO
     - 0
     - verified records, saturating
   * - 0x060
     - ``FIRST_MASK``
     - RO
     - 0
     - 3:0 group mask, 31 valid
   * - 0x064
     - ``FIRST_CYCLE``
     - RO
     - 0
     - cycle in which the first mismatch is flagged (see below)
   * - 0x068
     - ``FIRST_PC``
     - RO
     - 0
     - checkpoint PC at the first mismatch
   * - 0x070
     - ``BUS_ERROR``
     - RO
     - 0
     - 15:0 store bus errors, saturating, 31 valid
   * - 0x074
     - ``BUS_ERROR_ADDR``
     - RO
     - 0
     - address of the last store bus error
   * - 0x078
     - ``CKPT_INDEX``
     - RW
     - 0
     - 6:0 state word, or 64 for the PC
   * - 0x07C
     - ``CKPT_DATA``
     - RO
     - 0
     - the checkpoint entry at ``CKPT_INDEX``

The first mismatch record holds the first mismatch acted on after each release into RUN.
``FIRST_CYCLE`` is the number of the cycle in which the mismatch is flagged, counted from 0 in the
first cycle after the block leaves reset.

The injection result fields of ``STATUS`` hold the last injection's result, and a new INJECT
clears them until its own result arrives. CLEAR leaves ``BUS_ERROR_ADDR`` as it is. An event in
the same cycle as CLEAR, or as a write-one-to-clear of its interrupt bit, is counted or set
after the clear. A mismatch acted on in cycle ``f`` is the event of cycle ``f`` for the counters and
the first mismatch record, and of cycle ``f + 1`` for the rollback bit of ``IRQ_STATUS``.
``irq_o`` is high while any bit of ``IRQ_STATUS`` is set with its enable bit. The fatal
interrupt is set on every entry into FATAL.

Refusals
~~~~~~~~

A refused access ends with ``pslverr_o`` high, changes nothing else, and records its code in
``STATUS``. The checks run in the order of the table, and the first that applies is
recorded.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Refused access
   * - 3
     - ``COMMAND``
     - a write to ``CMD`` with no command bit or more than one
   * - 1
     - ``MODE``
     - START outside STOPPED and FATAL, STOP outside RUN and RECOVER, RESUME or INJECT outside
       STOPPED
   * - 2
     - ``BUSY``
     - START or RESUME while a port owes something or holds a released store, INJECT before
       STOPPED has lasted eight cycles
   * - 5
     - ``INDEX``
     - INJECT with a bit at or above its group's width, a read of ``CKPT_DATA`` with an index
       that is neither below W nor 64
   * - 4
     - ``CONFIG``
     - a write to a config register in RUN or RECOVER
   * - 6
     - ``WINDOW``
     - a read of ``CKPT_DATA`` in RUN or RECOVER

A refused read returns zero.

Fatal causes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Raised when
   * - 1
     - ``RETRY``
     - a mismatch arrives with the retry counter at ``RETRY``
   * - 2
     - ``CKPT_PARITY``
     - a restore reads a checkpoint entry with bad parity
   * - 3
     - ``QUEUE_PARITY``
     - the queue's head has bad parity when it is used
   * - 4
     - ``REPLAY_PARITY``
     - the replay register has bad parity when it is used
   * - 5
     - ``REPLAY_MISMATCH``
     - the first request after a release with the replay register valid differs and is
       verified
   * - 6
     - ``CONFIG``
     - a verified data request's attribute disagrees with the regions
   * - 7
     - ``STORE_UNPAIRED``
     - a verified store record finds no unreleased store
   * - 8
     - ``DEVICE_RECORD``
     - the first verified record after a device load was sent lacks its flags
   * - 9
     - ``DRAIN_TIMEOUT``
     - a drain lasts more than ``DRAIN_TIMEOUT`` cycles

Reset
-----

``rst_ni`` resets the whole block and, through ``p_rst_no`` and ``s_rst_no``, both cores. Its
assertion takes effect at once, and the block leaves reset two edges after its release, in
STOPPED with both cores held. The checkpoint is cleared as by START with the reset value of
``BOOT_ADDR``, every entry with good parity. No port accepts a transfer while the logic behind
it is in reset: ``p_fetch_ready_o``, ``p_data_ready_o`` and ``pready_o`` are low, and so are both
SoC request valids. The SoC side of both ports must share ``rst_ni``, because a response still
owed from before the reset would otherwise be taken for the answer to a later request. A
response that arrives while a port owes nothing is dropped and does not hang the block.

.. list-table::
   :header-rows: 1

   * - Output
     - Value in reset
   * - ``p_rst_no``, ``s_rst_no``, fetch enables, readies, request valids, response valids
     - 0
   * - ``p_irq_o``, ``s_irq_o``, ``irq_o``, ``alarm_rollback_o``, ``pslverr_o``
     - 0
   * - ``alarm_fatal_o``
     - ``01``

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - mismatch and STOP in the same cycle
     - the rollback runs (counted, alarm) and stops before the restore, in STOPPED
   * - a record whose own compare cycle mismatched
     - not verified, the checkpoint does not move
   * - a mismatch and a fatal condition in the same cycle
     - FATAL, no rollback
   * - a device-load response during a drain
     - into the replay register, not to the core
   * - START or RESUME with a transaction owed
     - refused with ``BUSY``, nothing changes
   * - a config write in STOPPED or FATAL
     - taken
   * - a config write in RUN or RECOVER
     - refused with ``CONFIG``
   * - STOP during the restore
     - the cores go back into reset at once, then STOPPED
   * - a fetch into a device region behind fetches still owed
     - answered with an error after their responses, in order
   * - a memory load and a released store ready in the same cycle
     - the load goes first, unless the store has lost four cycles in a row
   * - a fatal condition and STOP in the same cycle
     - FATAL
   * - a mismatch with the retry counter at ``RETRY``, and STOP, in the same cycle
     - FATAL with cause ``RETRY``
   * - a device fetch waiting at a mismatch, STOP or FATAL
     - discarded, the core fetches it again after the restore
   * - a checked store record and a failed check of another item in the same cycle
     - nothing is verified in that cycle, the store is not released
   * - a response after ``rst_ni`` with nothing owed
     - dropped
