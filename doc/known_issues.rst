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
   * - Coverage in CI, and the 90% coverage target
     - ``make coverage`` builds the top-level testbench in Verilator in about two minutes, but
       it is not part of ``make ci``, because 11 of its 32 runs fail or time out there. Five runs
       hit the 600 s run limit in the unoptimised build (``dirty_after_run``,
       ``infield_soft_repair_exhausted``, ``sw_repair_live_window``, ``soak`` and the unit run
       of ``bira_random``). ``fault_cfid_up``, ``infield_fault`` and the unit run of
       ``soft_walk`` (seed 4) fail, and so do the three runs marked ``known`` in the coverage
       list (``boot_fuse_load`` and ``rst_mid_batch`` on "no functional read was checked",
       ``march_cm_basic`` on "no refused read on the dirty memory"). All of them pass in the
       simulator at the same seeds, so the testbench's traffic does not yet behave the same in
       the Verilator build, and the cause is not found. Two candidates are the ``-Wno-IMPURE``
       ordering of out-of-line testbench tasks and the traffic classes. From the 21 runs that
       passed, ``make coverage`` measured 83.9% of lines and 77.5% of branches of ``rtl/`` and
       32 of 75 cover points hit, against the 90% target (coverage total). The files under 90%
       are ``rtl/ol_apb.sv``, ``rtl/ol_apb_cfg.sv``, ``rtl/ol_mbist.sv``, ``rtl/ol_online.sv``,
       ``rtl/ol_pkg.sv``, ``rtl/ol_repair.sv``, ``rtl/ol_retain.sv``, ``rtl/ol_sched.sv``,
       ``rtl/ol_sched_collars.sv``, ``rtl/ol_sched_fit.sv``, ``rtl/ol_sched_requests.sv``,
       ``rtl/ol_sched_results.sv`` and ``rtl/ol_tap.sv``, mostly because the in-field,
       soft-repair, retention and soak runs are among those that did not pass. The chain bench
       is left out of the coverage build, because Verilator's C++ for it does not compile.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Spares are not tested during a BIRA run
     - Repair is bypassed during the run, so a defective spare row or I/O shows only in the next
       run.
   * - The TAP crossing is checked by static timing and simulation only
     - The access word and the returned data are bounded to one core clock period in the timing
       constraints, and the bound is met in synthesis and at both layout corners, but no
       structural crossing check is run. That the handshake holds the data steady while it is
       sampled is checked only by the TAP's assertions in simulation, and the bound leaves the
       two clock trees' latencies out.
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
   * - Functional writes to faulty words are not exercised in software repair and window corner
       tests
     - The soft repair tests have followed variants (``*_writes`` and
       ``infield_repair_write_sweep``) whose random writes reach every word. The software repair
       tests in service (``sw_repair_in_service``, ``sw_repair_live_window``), the abort and
       reset tests around a window and the collar's unit test ``soft_walk`` still keep writes off
       the words that hold a fault or that a repair may move. The model can follow a software
       request (``olm_live_sw_repair``), but no test uses it yet.
   * - The followed walks take the interleaving from the pins
     - The model applies functional and test operations in the order the macro pins show them.
       That order is free by the specification, and the model checks each test operation against
       its own sequence, but a collar that served a functional access at the wrong moment and
       showed it consistently at the pins would be followed rather than caught. The shadow and
       redirect checks of the functional monitor still apply.
   * - The message model sends one test op per pass
     - With two, ``ol_window_msg`` ran past the 300-second limit of ``make model``. What the cut
       leaves out is listed in the verification document, section "Models and results".
   * - The functional monitor allows refused reads for eight cycles after ``RELEASE``
     - The interface specification now returns a dirty memory to service ``R + 3`` cycles after
       the access cycle, at most five, but the monitor still takes refusals in the eight cycles
       after the ``RELEASE`` write completes. A collar that served reads a few cycles late would
       pass the random traffic and be caught only by a directed read such as the one in
       ``sw_repair_release_busy``.
   * - The layout covers two memories
     - ``make pnr`` lays out memories 0 and 1 of the mixed geometry, 4,096 words of 32 bits with
       two stages each way in two SRAM macros and 256 words of 8 bits with no stage in one.
       Collars with one stage, the other geometries and the sixteen-memory build are timed only
       by ``make synth``, whose estimate of the layout leaves the sixteen-memory build 0.01 ns of
       slack on its worst path (into ``mem_din_o`` of memory 4, which has no request stage).
   * - Register changes are seen to within two cycles
     - An APB transfer takes two cycles, so the collar interface tests read ``MEM_STATUS``,
       ``STATUS`` and ``REFUSED`` every second cycle. A change is placed exactly only where the
       runs read in both phases, as ``collar_if_latency`` does. There a claim shown one cycle
       late at every run would still fail, but the other tests allow one cycle either way.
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

No run of the test list is marked ``known``.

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
