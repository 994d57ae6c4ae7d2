Release notes
=============

Release 1.2
-----------

Release 1.2 adds the second companion block, ``ol_lockstep``, and mends the ports of
``ol_mbist`` and ``ol_lbist`` where they did not follow their specifications. The lockstep
block's ``ID`` register reads ``0x4C530102`` (block ``0x4C53``, major version 1, minor version 2).
It has no TAP. ``ol_mbist``'s ``ID`` stays ``0x4F4C0100`` and ``ol_lbist``'s ``0x4C420101``. Their
mends change behaviour at the ports to what the specifications give and add no register, field
or feature, but they do change the synthesized logic, so the ``ID`` registers do not tell a
netlist of 1.2 from one of the earlier releases.

Contents of 1.2
~~~~~~~~~~~~~~~

``ol_lockstep`` holds every unit of its specification, each running at the top level:

- ``ol_lockstep`` with the ports of the lockstep interface specification, parameter checks, the
  reset synchronizer, the output samples and both delay lines (``ol_ls_delay``).
- ``ol_ls_cmp``, the compare of the four groups with the ignore window, the injection test and
  the first mismatch record.
- ``ol_ls_ckpt``, the checkpoint with parity, its restore read and the software window.
- ``ol_ls_fetch`` and ``ol_ls_commit``, the fetch and data ports, with the held queue, the load
  slot, fence answers, the replay register and the run-time pairing checks.
- ``ol_ls_ctrl``, the modes and the rollback sequence, the retry and progress counters and the
  alarms, and ``ol_ls_regs``, the APB4 registers with the header ``sw/ol_lockstep_regs.h``.

Its data-port rules were model-checked in two Murphi models before the data port's RTL was
written, and its specification was reviewed twice, with the cases LS-01 to LS-21 of the design
review record fixed before the RTL. The testbench holds a C reference model over DPI, a
pipelined testbench core with a fault injector and contract checks, and a SoC model.

The mends, each a case of the design review record (group PM) with its tests:

- A fuse request of ``ol_mbist`` stays up until its acknowledge through every reset but the
  power-up one, and the controller takes an acknowledge only for a request it raised since its
  own reset, so a controller reset during a boot with a slow fuse box no longer loads a wrong
  repair.
- A ``RELEASE`` written in the first cycles after ``rst_ni`` for a memory claimed through the
  reset waits for the memory's move to dirty instead of being lost.
- A free-row software repair of a claimed or dirty memory is refused for a row already in a
  spare, and a free-row request raises the repair interrupt whenever both entries are enabled,
  in service too.
- A TAP reset at the falling TCK edge that ends Update-DR starts the whole access or none of it,
  in ``ol_mbist`` and ``ol_lbist``.
- A CLEAR of ``ol_lockstep`` in the cycle a mismatch is acted on keeps the first mismatch record,
  as the counters keep the mismatch.

The TAP and logic BIST synchronizers are cut in the SDCs at their asynchronous pins only, so the
path between their two flops and their reset pins are timed, synthesis fails on a negative slack
of its estimate of the layout, and the layout checks the synchronizer paths at both corners. The
interface specifications now also state a number of points that a reader had to guess before,
among them the count of cycles after a reset release.

For the other two blocks: the mutant table names shorter killing tests for nineteen memory BIST
rows, ten coverage runs whose every line, branch and cover point the others reach left the
memory BIST's coverage list, and the tools notes give the reasons behind three race warnings of
synthesis lint, each now guarded by an assertion.

What was run for 1.2
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Tree
     - Result
   * - ``.ci/run`` (``make ci``), from a fresh clone with an empty home folder, eight cores
     - commit ``31d5831``
     - passed in 27 min 36 s: lint and elab of the three blocks at every build; model
       self-tests (938, 703, the encoding measurement's 6 checks and 2,850 of the lockstep
       model) passed; ``make test`` ran 387 ``ol_mbist`` runs, 143 ``ol_lbist`` runs, 265
       ``ol_lockstep`` runs and the 31 runs of the lockstep campaign subset with none failing
       and none marked known; all 31 formal jobs passed; mutants: ``ol_mbist`` 28 killed and 3
       proved equivalent, ``ol_lbist`` 29 killed and 1 waived, ``ol_lockstep`` 29 killed and 1
       proved equivalent; coverage: 94 runs, 99.0% of lines and 97.4% of branches of ``rtl/``,
       179 of 179 cover points
   * - ``make synth``, ``make lbist-synth`` and ``make lockstep-synth``
     - the RTL of commit ``b0ae36c``, which later commits leave unchanged
     - met at 64 MHz with both figures positive: sixteen memories +1.28 ns static and +0.02 ns
       estimated; logic BIST +1.37 ns and +0.05 ns at 64x4, +1.06 ns and +0.12 ns at 128x8;
       lockstep +1.93 ns and +0.17 ns at the defaults, +1.44 ns and +0.18 ns at ``DELAY`` 4
       with a queue of 16
   * - ``make pnr``
     - the RTL of commit ``b0ae36c``
     - all three layouts passed their checks, equivalence, netlist test and reset check, in
       about 5 min 25 s: ``ol_mbist_macro`` setup +1.05/+4.10 ns and hold +0.46/+0.19 ns,
       ``ol_lbist`` setup +0.44/+1.31 ns and hold +0.47/+0.20 ns, ``ol_lockstep`` setup
       +4.19/+5.39 ns and hold +0.45/+0.18 ns (slow and fast corner), every synchronizer path
       at +14.90 ns setup and +0.22 ns hold or more
   * - ``make lockstep-faults``
     - the RTL of commit ``c4174c0``, before both comparator changes that order the first
       mismatch record against a CLEAR
     - 5,000 transient faults recovered (1,513 with no rollback, 3,487 with one), 200 stuck
       outputs: 167 FATAL after exactly ``RETRY`` rollbacks and 33 never shown. The campaigns
       use no CLEAR, and their fixed subset passed in the ``.ci/run`` above
   * - ``make lockstep-soak SEEDS=40``
     - the same RTL
     - 120 of 120 passed at the three parameter sets
   * - ``make model``
     - the data-port models as committed
     - ``ol_ls_msg`` 1,141,915 states and ``ol_ls_pipe`` 259,983 states, no error, no deadlock,
       each within the limit of 300 s. The window models of ``ol_mbist`` were not run again,
       since they and the window logic are unchanged

The test figures of the README were printed again by the ``make test`` of that ``.ci/run``, and
are those of the earlier releases.

Not run for 1.2: the PDK's DRC and LVS decks, a timing simulation of a routed netlist, the
lockstep testbench's fault campaigns on the synthesized netlist or on the released RTL in full,
``make soak`` of ``ol_mbist`` on the mended RTL, ``make formal-long``, and ``make ci`` on two
cores.

Release 1.1
-----------

Release 1.1 adds the first companion block, ``ol_lbist``, and keeps ``ol_mbist`` as released in
1.0. The logic BIST's ``ID`` register reads ``0x4C420101`` (block ``0x4C42``, major version 1,
minor version 1) and its IDCODE carries part ``0xB16`` and version 1. ``ol_mbist``'s ``ID`` stays
``0x4F4C0100`` and its IDCODE version 1: its synthesized logic is the same as in 1.0. The one
change in its RTL files is that ``ol_tap`` takes its part number and version as parameters, with
the values of 1.0 as defaults, and two cover statements of ``ol_diag`` and ``ol_resp`` moved into
their proof harnesses, which synthesis does not read. ``make pnr`` proved the routed netlist of
``ol_mbist_macro`` equal to that RTL.

Contents of 1.1
~~~~~~~~~~~~~~~

``ol_lbist`` holds every unit of its specification, each running at the top level:

- ``ol_lbist`` with the ports of the logic BIST interface specification, parameters ``CHAINS``
  and ``CHANNELS`` with elaboration checks, ``ol_tap`` with its own part number, and the reset
  and input synchronizers.
- ``ol_lbist_regs``, the APB4 slave and register file that the TAP also reaches, with the
  16-entry interval table, the START refusal codes, ``EXT`` for the tester and two interrupts.
- ``ol_lbist_seq``, the sequencer of the reset sequence, self-test runs and external sessions,
  with both handshakes and their time-outs, abort at every step and the verdicts.
- ``ol_lbist_occ``, the clock controller with the clock gate and multiplexer wrappers
  (``ol_clk_gate``, ``ol_clk_mux``, mapped to IHP SG13G2 cells in ``syn/``), shift divide, bursts
  of exactly P pulses, the scan-enable settle, external capture windows and the protocol check.
- ``ol_lbist_decomp``, ``ol_lbist_compact`` and ``ol_lbist_misr``, the shift datapath, with the
  constant table generated by ``rtl/ol_lbist_table.py``.

For ``ol_mbist``, the two window proofs that were undecided in 1.0 (the steal rule's restore bound
and the window data) are proved by k-induction, the branch coverage of ``rtl/ol_online.sv`` meets
its target, every cover point is hit in simulation or in a proof harness, eight window corner
tests have variants with functional writes, and the functional monitor holds a memory to the
specification's ``R + 3`` cycles after ``RELEASE``. The JTAG chain testbench holds the four
``ol_mbist`` instances and one ``ol_lbist``.

What was run for 1.1
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Tree
     - Result
   * - ``.ci/run`` (``make ci``), from a fresh clone with an empty home folder, eight cores
     - commit ``fc2b1fc``
     - lint and elab of both blocks at every build; model self-tests (937, 703 and the encoding
       measurement's 6 checks) passed; ``make test`` ran 357 ``ol_mbist`` runs and 143
       ``ol_lbist`` runs with none failing and none marked known; all 25 formal jobs passed;
       mutants: ``ol_mbist`` 28 killed, 1 proved equivalent and 2 waived, ``ol_lbist`` 29
       killed and 1 waived. ``make coverage`` then failed on ten logic BIST runs, at a sequence
       assertion of the bound sequencer checker that Verilator misjudges (it passes in the
       simulator). The run stopped there after 32 min 35 s.
   * - ``make coverage`` alone, in the same clone after the fix
     - commit ``9ea42f5`` (the checker's sequence forms left out of the Verilator build)
     - passed in 681 s: 98.5% of lines and 97.0% of branches of ``rtl/`` in total, every file at
       90% of both or more (the logic BIST's at 93.9% of lines and 94.9% of branches or more),
       119 of 119 cover points hit
   * - ``make lbist-synth``
     - commit ``d5bf3d4``'s RTL, and the SDC of the release
     - met at 64 MHz: +1.34 ns static and +0.09 ns estimated at 64x4, +1.18 ns and +0.01 ns at
       128x8
   * - ``make lbist-pnr``
     - RTL of commit ``d5bf3d4``, SDC of commit ``38a4eff``
     - passed: setup +0.81 ns and +1.30 ns, hold +0.45 ns and +0.19 ns at the slow and fast
       corners, no router DRC violation, routed netlist proved equal to the RTL, ``st_smoke`` on
       the netlist and the reset check passed
   * - ``make pnr`` (``ol_mbist_macro``)
     - RTL of commit ``0021421``
     - passed with the figures of release 1.0, routed netlist proved equal to the RTL
   * - ``make synth`` (``ol_mbist``, sixteen memories)
     - the release tree
     - the figures of release 1.0: +1.07 ns static and +0.03 ns estimated
   * - ``make formal`` with the two window proofs of ``ol_mbist`` that 1.0 left undecided
     - part of the ``.ci/run`` above
     - both pass by k-induction at depth 6

No file of ``rtl/`` has changed since ``d5bf3d4``, so the synthesis and layout figures stand for
the release RTL. The layout's pass check was later merged into one script for both layouts, and
that script was run on the same reports with the same verdicts. The stopped ``.ci/run`` had run every step of ``make ci``, coverage's
builds and runs included, so a passing run takes about 33 minutes on this eight-core machine.
The two-core figure was not measured.

What was not run for 1.1
~~~~~~~~~~~~~~~~~~~~~~~~

The PDK's DRC and LVS decks were not run on either layout, and no simulation of a routed netlist
with its delays was made. The logic BIST's netlist was simulated in self-test mode only.
``make model`` and ``make soak`` were not rerun, because the window protocol and the ``ol_mbist``
RTL they exercise have not changed since 1.0. The
known-issues list holds every weakness that stays open in this release, and no target is missed,
no proof undecided and no test failing.

Release 1.0
-----------

Release 1.0 is the first release of ``ol_mbist``. The ``ID`` register reads ``0x4F4C0100``
(major version 1, minor version 0) and the IDCODE carries version 1, as the interface
specification gives in its register and TAP sections.

Contents of 1.0
~~~~~~~~~~~~~~~

The release holds every unit of the specification, each running at the top level:

- ``ol_tap`` with BYPASS, IDCODE and the register-access data register, and the TCK-to-core
  crossing, for four instances on one JTAG chain.
- ``ol_apb``, the APB4 register file with shadow and active configuration, three level
  interrupts and the version in ``ID``.
- ``ol_sched`` with its request, fit, collar and result parts: batches under the power budget
  with a two-stage fit, run arbitration, abort, boot as a level and the status view of the
  registered collar interface.
- ``ol_march`` with March C- in ROM and a two-bank microcode RAM, and ``ol_retain``.
- ``ol_resp``, ``ol_diag`` and ``ol_bira``.
- ``ol_repair`` with fuse reload, the registered repair chain and soft repair in operation.
- ``ol_online``, the in-field window walk with soft repair, and ``ol_collar`` with its window
  logic, shadow buffer and repair register.

Since the last tree before the release, the controller-to-collar interface is registered for
a floorplan with the macros spread around the controller. Every control to a collar leaves a
flop and travels with the test operations, status returns from a flop at the collar, and the
repair chain is registered at each collar. The power-budget fit is pipelined in two stages, a
fail FIFO is emptied in the access cycle of a logging start, the first failing memory of a tie
is the lower index whatever the stage paths, a collar reset no longer starts a second boot load,
and a cut repair window leaves the verdicts alone. The design review record holds each case
with its test (group CI).

What was run for 1.0
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Tree
     - Result
   * - ``.ci/run`` (``make ci``: lint, test, elab, formal, mutants and coverage), from a clean
       clone with an empty home folder
     - the release tree as merged, commit ``15b25d6``, before the status reset constant moved
       into the package (after the move, lint, elab, three collar and repair proofs and ten
       tests were run, and passed)
     - passed in 31 min 28 s: lint and elab at both builds, model self-test, 334 simulation runs
       with none failing, 19 of 21 formal jobs passed and the 2 listed jobs stopped undecided at
       300 s, mutants 28 killed, 1 proved equivalent and 2 waived, coverage 98.3% of lines and
       96.5% of branches (``rtl/ol_online.sv`` at 86.4% of branches, listed)
   * - ``make synth``, sixteen memories
     - RTL of commit ``c45be8a``, from which the release differs only by the collar's status
       reset value, moved into the package as a named constant
     - met at 64 MHz, +1.07 ns by static timing and +0.03 ns by the synthesis's estimate of the
       layout
   * - ``make pnr``, two memories
     - RTL of commit ``c45be8a``
     - passed: setup slack +1.00 ns and +4.09 ns, hold slack +0.45 ns and +0.18 ns at the slow
       and fast corners, no router DRC violation, routed netlist proved equal to the RTL,
       netlist test and reset check passed
   * - ``make model``
     - the window models of the release tree, run at commit ``8b70d47`` (the models have not
       changed since)
     - both models pass, 1,132,439 and 258,052 states
   * - ``make soak SEEDS=200``
     - RTL of commit ``c45be8a``
     - 400 of 400 runs passed, seeds 1 to 200 in both builds

What was not run for 1.0
~~~~~~~~~~~~~~~~~~~~~~~~

The PDK's DRC and LVS decks were not run on the layout, and no simulation of the routed netlist
with its delays was made. ``make formal-long`` was not run on the release tree, so the two
undecided proofs stayed at the 300 s limit of ``make formal``. The known-issues list holds
every missed target, undecided proof and weakness that stays open in this release.
