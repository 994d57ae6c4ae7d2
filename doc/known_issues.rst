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
   * - The 90% coverage target
     - ``make coverage`` measured 93.5% of lines and 89.1% of branches of ``rtl/``, with 46 of
       75 cover points hit, against 90% of lines and of branches in every file and in total
       (coverage total). Its 36 runs pass, so it is part of ``make ci``. The files under 90% are
       ``rtl/ol_online.sv``, ``rtl/ol_pkg.sv``, ``rtl/ol_repair.sv``, ``rtl/ol_sched.sv``,
       ``rtl/ol_sched_requests.sv``, ``rtl/ol_sched_results.sv`` and ``rtl/ol_tap.sv``. The
       missed lines, branches and cover points are in ``build/coverage/report.txt`` and its
       annotated sources.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - ``watch_members`` relies on the coverage build's optimisation
     - It forks a watcher per member in a loop, with the member index in an automatic variable.
       Verilator 5.052 with ``-O0`` hands every such process the last index, so the coverage
       build must keep its optimisation on (see "Coverage" in the verification document).
   * - Spares are not tested during a BIRA run
     - Repair is bypassed during the run, so a defective spare row or I/O shows only in the next
       run.
   * - The multi-bit TCK-to-core crossing relies on its handshake
     - The timing constraints give the crossing's data no maximum-delay bound, because the clock
       groups are asynchronous.
   * - The proved restore bound is looser than the steal rule gives
     - ``make formal`` proves at most 3 cycles between restore writes and 32 cycles for a full
       window, where reasoning over the steal rule gives 2 and 24. The tighter bound needs an
       invariant on the save order of an open that the window harness does not have yet.
   * - The window proofs leave out the repair window
     - The window harness of ``ol_collar`` sends no ``OP_ROW_OPEN``, so the row open of software
       repair in service is checked in simulation only, by the bound checker and the tests.
   * - The engine and stage checkers do not run in simulation
     - Their models are sized for the proof (indices 0 to 3, two stages each way), so they are
       not bound into the testbenches. The collar, comparator and fail FIFO checkers are.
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
   * - The layout covers one memory
     - ``make pnr`` lays out memory 0 of the mixed geometry (4,096 words of 32 bits, two request
       and two return stages) in two SRAM macros. Collars with no request or return stage, the
       other geometries and the sixteen-memory build are timed only by ``make synth``.
   * - The equivalence check of the layout does not look at glitches or crossings
     - It runs with two clocks, so glitches on clocks and resets and the crossings between
       ``clk_i`` and ``tck_i`` are not checked by it.
   * - The netlist test runs without timing
     - ``make pnr`` runs one top-level test and the reset check on the synthesized netlist with
       the cell models' timing blocks off, and none on the routed netlist with its delays.
   * - No sign-off DRC or LVS of the layout
     - ``make pnr`` checks the router's own DRC only. The PDK's DRC and LVS decks are not run on
       the merged GDS.

Failing tests
-------------

No test of the list is marked ``known`` at present.

Mutants not yet caught
----------------------

.. list-table::
   :header-rows: 1

   * - Row
     - State
   * - 39, the repair image held for every slot during a soft or row repair
     - Survives every soft-repair and software repair test tried, ``repair_words_sw_repair``
       included, and eqy finds it different from the unit. The image already equals every
       collar's register when such a repair starts, so we expect no top-level test to catch it
       (see "Mutants" in the verification document). Rows 10 and 36 already use the two waivers,
       so the row is marked ``known`` in the table, and ``make mutants`` reports it apart as a
       known survivor instead of failing on it.
