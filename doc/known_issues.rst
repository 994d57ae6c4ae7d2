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
   * - The multi-bit TCK-to-core crossing relies on its handshake
     - The timing constraints give the crossing's data no maximum-delay bound, because the clock
       groups are asynchronous.
   * - The shared functional monitor is off for memories under in-field test
     - It expects every accepted transfer at the macro in its own cycle, which a shadow-buffer
       access is not. The in-field tests check those memories with their own monitor, against
       the same scoreboard or against the reference model.
   * - Functional writes to faulty words are not exercised during in-field repairs
     - The soft repair and window tests keep random writes off every word that holds a fault or
       may be moved by a repair while a run is active, so that the reference model's values stay
       exact. Reads of those words are checked, and writes to them happen only between runs.
       Reads of words on retention cells are not compared in ``infield_retention_select``,
       because the macro model lets them decay with time and the reference model only at a
       pause.
   * - Full Verilator build of the testbench
     - It takes about twenty minutes and hits an internal error with ``--debug``, which the
       coverage step will have to work around.

Mutants not yet caught
----------------------

Row 13 of the mutant table (the hold state entering the retention pass instead of the drain)
names ``commit_last_element``, which now passes on the unchanged design. The row has not been run
yet, so ``ol_sched`` is not yet enabled in ``make mutants``. Its other rows (6, 8, 9, 11, 12 and
20) were each killed in a run outside CI.
