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
   * - The functional monitor infers in-field windows from the macro pins
     - A word counts as redirected from a test-side read of it until a functional transfer to it
       next reaches the macro. A collar that kept serving a restored word from its shadow buffer
       is caught only when a later read returns stale data.
   * - The soak leaves some combinations out
     - Memories with coupling, decoder or retention faults never run in-field, MISR is never
       combined with BIRA or fail logging, and soft repair and software repair in service are
       not drawn.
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

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - State
   * - ``sw_repair_rst_ctrl`` (both configurations, marked ``known``)
     - With the testbench's random draws of this tree, round 2 cuts a software repair with
       ``rst_ni`` 60 cycles after the request and the row (0x3D) is written. A later read of
       0xF5 in the one-memory build returns 0xAF428FD5 where the model expects 0 (cycle 856).
       The same seed passes with other draws. The cause is not yet found.

Mutants not yet caught
----------------------

Row 13 of the mutant table (the hold state entering the retention pass instead of the drain)
names ``commit_last_element``, which now passes on the unchanged design. The row has not been run
yet, so ``ol_sched`` is not yet enabled in ``make mutants``. Its other rows (6, 8, 9, 11, 12 and
20) were each killed in a run outside CI.
