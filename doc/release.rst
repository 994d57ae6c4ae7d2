Release 1.0
===========

Release 1.0 is the first release of ``ol_mbist``. The ``ID`` register reads ``0x4F4C0100``
(major version 1, minor version 0) and the IDCODE carries version 1, as the interface
specification gives in its register and TAP sections.

Contents
--------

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

What was run for the release
----------------------------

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

What was not run
----------------

The PDK's DRC and LVS decks were not run on the layout, and no simulation of the routed netlist
with its delays was made. ``make formal-long`` was not run on the release tree, so the two
undecided proofs stayed at the 300 s limit of ``make formal``. The known-issues list holds
every missed target, undecided proof and weakness that stays open in this release.
