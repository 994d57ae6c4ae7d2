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
   * - Coverage figures
     - ``make coverage`` has not completed on this tree, so the 90% line and branch figures of
       ``rtl/`` and the hit or missed state of the top-level cover points are not measured.
       Verilator inlines every task of the top-level testbench into one function, now a C++
       file of 139 MB, whose compile did not finish on a machine shared with other jobs. Keeping
       the busiest tasks out of line with ``no_inline_task`` comments in the testbench is the
       next step. Until then ``make coverage``, and with it ``make ci``, can run past CI's time
       limit. The chain bench is left out of the coverage runs, because Verilator's C++ for it
       does not compile.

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

.. list-table::
   :header-rows: 1

   * - Row
     - State
   * - 39, the repair image held for every slot during a soft or row repair
     - Survives every soft-repair and in-service repair test tried, and eqy finds it different
       from the unit. A test that reads back the repair words of the other memories and fields
       after a soft repair is needed. Until then ``make mutants`` fails.
   * - 36, a loop bound of the BIRA slice checks
     - Changes only code that feeds assertions, so its row names eqy, but the proof did not
       finish here (see "Mutants" in the verification document). ``make mutants`` runs it again.
   * - 34, the reset value of the in-field repair event
     - Waived. No listed test reads ``IRQ_STATUS`` straight after ``rst_ni`` before clearing it.
