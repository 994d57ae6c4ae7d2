Known issues
============

Each line is a feature not yet built, a test that fails, a missed target or a weakness found by
reasoning, with its reason. A release has none of the first three kinds.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and state
   * - Coverage and layout targets
     - ``make coverage`` and ``make pnr`` do not exist yet, so the 90% line and branch figure and
       the routed, timed and equivalence-checked layout are not measured. ``make formal`` exists
       and passes but is not part of ``make ci``.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Spares are not tested during a BIRA run
     - Repair is bypassed during the run, so a defective spare row or I/O shows only in the next
       run.
   * - The BIRA capture invariants are checked in simulation only
     - The search counts every row of a slice once because the table's rows are distinct and none
       is a must-repair row. Assertions in ``ol_bira`` check this in the unit and top-level tests,
       and no formal proof covers the unit.
   * - The power-up reset is the OR of the two reset inputs
     - It can glitch when both inputs change together, and synthesis flags the reset gating.
   * - The multi-bit TCK-to-core crossing relies on its handshake
     - The timing constraints give the crossing's data no maximum-delay bound, because the clock
       groups are asynchronous.
   * - The functional monitor infers in-field windows from the macro pins
     - A word counts as redirected from a test-side read of it until a functional transfer to it
       next reaches the macro. A collar that kept serving a restored word from its shadow buffer
       is caught only when a later read returns stale data.
   * - The soak leaves some combinations out
     - Memories with coupling, decoder or retention faults never run in-field, MISR is never
       combined with BIRA or fail logging, and soft repair and software repair in service are
       not drawn.
   * - Full Verilator build of the testbench
     - It takes about twenty minutes and hits an internal error with ``--debug``, which the
       coverage step will have to work around.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - State
   * - ``soak`` seed 6 (sixteen-memory build, marked ``known``)
     - Memory 14 has a fuse repair with the spare I/O on bit 13. A BIRA run of it starts at
       cycle 71,727 under traffic, and the functional read of 0x85 accepted at cycle 71,732
       returns bit 13 from the array instead of the spare I/O (0xC543, last write 0xE543). The
       repair outputs seem to be disabled for the claim before the last functional read has used
       them, which breaks the rule that a functional read returns the last functional write.
   * - ``repair_image_after_rst`` (both configurations, marked ``known``)
     - ``REPAIR_W0`` and ``REPAIR_W1`` read zero after ``rst_ni`` alone, and still after an
       offline run without BIRA, while the collars drive their fuse repair. The refreshed
       repair image is specified but not yet in the RTL.

Mutants not yet caught
----------------------

Row 13 of the mutant table (the hold state entering the retention pass instead of the drain)
names ``commit_last_element``, which now passes on the unchanged design. The row has not been run
yet, so ``ol_sched`` is not yet enabled in ``make mutants``. Its other rows (6, 8, 9, 11, 12 and
20) were each killed in a run outside CI.
