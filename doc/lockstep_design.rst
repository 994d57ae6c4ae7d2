Olivenite lockstep design notes
===============================

These notes explain how ``ol_lockstep`` is built from its units, as to a colleague who will
change it. What is seen at the ports and registers is in the interface specification.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
   * - ``ol_lockstep``
     - top: parameter checks, reset synchronizer, the output samples, both delay lines, stage U
       gating, wiring
   * - ``ol_ls_delay``
     - ``D`` registers of a packed struct, used for the shadow's inputs, its interrupt lines and
       the primary's output samples
   * - ``ol_ls_cmp``
     - compare per group (stage C), the ignore window, injection, the first mismatch record,
       and the stage U register of the primary's sample
   * - ``ol_ls_ckpt``
     - W state words and the PC with parity, written by verified records, read by the restore
       and the software window
   * - ``ol_ls_fetch``
     - fetch port: output and skid registers, owed count, device-region fetches answered with an
       error after verification
   * - ``ol_ls_commit``
     - data port: held queue, release, load slot, kind FIFO, fence answers, replay register,
       pairing checks
   * - ``ol_ls_ctrl``
     - modes, the rollback sequence, retry and progress counters, alarms
   * - ``ol_ls_regs``
     - APB registers, commands and refusals, counters, interrupt

Every unit takes the synchronized reset. The cores' resets are outputs of ``ol_ls_ctrl``
flops, so both cores stay in reset from ``rst_ni`` until software starts them.

The compare pipeline
--------------------

Think of the primary's outputs in cycle t. At the edge that ends cycle t they are sampled into
``primary_sample_q`` together with the two readies that the block gave in that cycle, so the
sample also says which requests were accepted. The sample then passes ``D`` registers of
``ol_ls_delay`` and reaches the comparator in cycle t + 1 + D, beside the shadow's outputs of
cycle t + D, which have been sampled once. The comparator registers its group mask and flag
(stage C), and in cycle t + D + 2 it presents the flag beside its own copy of the primary's
sample (stage U). Everything that makes work permanent happens there: the checkpoint write,
the release of a store, the verification of a device load, a fence or a device-region fetch.

.. code-block:: text

   cycle      t          t+1        ...   t+D+1            t+D+2
   primary    outputs    sample           delayed sample    stage U sample
   shadow                                 outputs sampled   
   compare                                XOR, OR tree      flag, mask

The sample also carries ``under_reset``, which is set when the primary's reset was low in the
cycle before. The comparator ignores differences after a flag until it compares a sample with
that bit set, since from then on both cores have seen the same reset.

Stage U is open only in RUN, with no flag, no STOP command and no fatal condition in the same
cycle. The top forms this in two steps. ``ol_ls_ctrl`` gives ``u_run`` from its mode, the flag
and the STOP pulse, all of them register outputs. The data port computes its fatal conditions
(the pairing checks and the configuration check) from ``u_run`` and the stage U sample, and the
top then forms ``u_open`` from ``u_run`` and every fatal condition. A unit never computes a fatal
condition from ``u_open``, which would be a combinational loop.

Rollback timing
---------------

A flag in cycle f is seen by the controller in the same cycle. It moves to RECOVER, and
``p_rst_no`` and the alarm pulse follow at the edge that ends cycle f. While the primary is in
reset the controller holds ``flush`` high, and both ports discard what was not released and stop
accepting. The drain ends when the primary has been in reset for two cycles and neither port
owes anything. The controller then releases the primary's reset, reads the checkpoint one entry
per cycle and registers each entry onto ``p_restore_o``, and raises ``p_fetch_en_o`` after the
PC. With nothing owed, the fetch enable rises about W + 5 cycles after the flag, well inside the
W + 24 cycles of the specification. The shadow sees the same reset, restore and fetch enable
``D`` cycles later through ``u_shadow_in``, so its state matches the primary's at every
compare cycle after the ignore window.

Data port
---------

``ol_ls_commit`` keeps its queue as a ring of ``COMMIT_DEPTH`` entries with a head and a tail
pointer. Verification and release always move from the head in program order, so instead of a
flag per entry we keep two counts from the head: entries verified and stores released. The
release of a store record targets the entry just after the released ones, and if that entry is
not a verified store the record is ``STORE_UNPAIRED``. That is a little stricter than the
specification's wording (a device load or fence in that place also counts), but under the core
contract the two never differ, and it keeps the released stores at the front. A flush then only
has to cut the tail back to the released stores.

Memory loads never enter the queue. A load goes straight into the SoC request register when
nothing stops it, or into the one-entry load slot, which remembers which queue entries it
overlapped when it arrived. A counter of the device accesses and fences in the queue holds every
younger load back, which covers both the unsent device loads and the unanswered fences of the
specification and the device stores that the review added (LS-07). The request register takes,
in this order, a load from the port or the slot, then the queue head, except that a head that
has lost four cycles in a row goes first. A small FIFO of transaction kinds beside the request
register routes the in-order SoC answers, and the same count gives the owed transactions that
``OUTSTANDING`` bounds.

The replay register is a packed struct with its own parity bit. ``armed_q`` is set while the
primary is held with the register valid, and the first request after the release is compared
against it. An equal request is answered at once from the register and marked
``answered_q``, so that its verification in stage U is not taken for a queue entry's. A
different one is marked ``held_q`` and raises ``REPLAY_MISMATCH`` when it is checked.

At a one-cycle SoC, one store per cycle needs ``COMMIT_DEPTH`` of at least ``DELAY`` + 4
entries, because each store waits from its acceptance until its record has passed stage U.

Fetch port
----------

``ol_ls_fetch`` is a request register with a skid register behind it, so its ready comes from
flops. A fetch into a device region is kept in a waiting flag rather than sent, and a count of
accepted but unverified fetches tells when it has been verified. The port accepts nothing while
it waits, so the count reaching zero means that the device fetch itself was verified.

Controller
----------

``ol_ls_ctrl`` steps through DRAIN, RESTORE and release inside RECOVER with one phase register
and one step counter, which also indexes the restore reads. START and RESUME spend one cycle in
DRAIN first, so that START's checkpoint clear has landed before the first read. The retry
counter is compared with ``>=``, so a limit lowered in STOPPED cannot let it wrap.

Timing
------

Every path is flop to flop inside the block except the stage U gate. A fatal condition closes
stage U in its own cycle, so the checkpoint's parity check on a restore read, the data port's
checks of the stage U sample and the top's gate sit in one cycle with the checkpoint's write
enables. Synthesis puts this path near the top of its list at both sizes, with about a quarter
of a nanosecond left in its layout estimate. The core's data request reaches the queue through
the region compare and the entry's parity tree in the same cycle, which comes next.
