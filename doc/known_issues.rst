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
   * - In-field runs (``ol_online``) and the collar's window logic and shadow buffer
     - The window protocol is model-checked first (``make model``). In-field requests are
       accepted and stay pending, and a window command reaching a collar fires an assertion.
   * - BIRA (``ol_bira``)
     - Not written. The ``CMD.bira`` option disables the repair outputs during the run, but no
       analysis runs and no assignment is loaded.
   * - Retention pass (``ol_retain``)
     - Not written. The retention ROM program exists, but nothing pauses the engine.
   * - Software repair of a memory in service
     - Needs the repair window, so such requests are refused for now.
   * - Coverage, formal and layout targets
     - Not yet in the Makefile. They join once every unit runs at the top level.

Tests planned from the window models
------------------------------------

The window protocol models gave four counterexamples, each now a rule of the specification.
Their top-level tests need the in-field unit and the collar's window logic, which are not built,
so they are listed here until they exist: ``infield_rst_during_save``,
``infield_mem_rst_mid_window``, ``infield_abort_during_repair`` and
``infield_mem_rst_during_repair`` (stimulus and checks in ``verification.rst``).
