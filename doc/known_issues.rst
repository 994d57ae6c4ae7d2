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
     - ``make coverage`` is not part of ``make ci``, because many of its runs fail or time out in
       the Verilator build. There the testbench's per-memory traffic and monitor loops do not
       run: a run that counts its checked reads finds none, and a test that waits on the
       monitor's record of test operations never ends. This stops ``march_cm_basic``,
       ``rst_mid_batch`` and ``boot_fuse_load`` (marked ``known`` in the coverage list), and
       ``budget_fit_cases``, ``retention_pause_cuts``, ``reset_sequences``, ``bira_small_cuts``,
       ``infield_walk_aborts``, ``infield_walk_interrupts``, ``infield_soft_small``,
       ``commit_burst_boundaries``, ``infield_sw_repair_small``, ``sw_repair_in_service_refused``,
       ``sw_repair_rst_ctrl``, ``sw_repair_over_budget`` and ``infield_sw_repair_staying_row``,
       which all pass in the simulator. The long top-level runs (``dirty_after_run``, ``sw_repair_mid_run``,
       ``infield_fault``, ``bira_status_clear``, ``infield_soft_repair_exhausted``,
       ``sw_repair_live_window``, ``soak``) and the unit runs of ``bira_random`` and
       ``bira_batch`` hit the 600 s run limit at a load average above 50, and
       ``fault_cfid_up`` and the unit run of ``soft_walk`` (seed 4) fail. On this tree ``make
       coverage`` without the corner tests passed 18 of 32 runs and measured 80.9% of lines and
       73.9% of branches with 28 of 75 cover points (coverage total). Merged with the six
       corner runs that pass in the Verilator build, the figures are 85.7% of lines and 80.2% of
       branches with 37 of 75 cover points (see "Coverage" in the verification document). The
       files under 90% there are ``rtl/ol_apb_cfg.sv``, ``rtl/ol_online.sv``,
       ``rtl/ol_repair.sv``, ``rtl/ol_retain.sv``, ``rtl/ol_sched.sv``,
       ``rtl/ol_sched_collars.sv``, ``rtl/ol_sched_requests.sv`` and
       ``rtl/ol_sched_results.sv``. Without the corner tests ``rtl/ol_apb.sv``,
       ``rtl/ol_mbist.sv``, ``rtl/ol_pkg.sv``, ``rtl/ol_rst_ctrl.sv``, ``rtl/ol_sched_fit.sv``
       and ``rtl/ol_tap.sv`` are under 90% as well. Of the 38 missed cover points, only
       ``c_pop_empty`` of ``ol_diag`` is known to be unreachable (see below). The others lie in
       blocks whose corner tests do not pass in the Verilator build yet. The chain bench is left
       out of the coverage build, because Verilator's C++ for it does not compile.
   * - ``c_pop_empty`` of ``ol_diag`` cannot be hit in the coverage builds
     - The register file pops the fail FIFO only when it is not empty (its assertion
       ``a_pop_nonempty``), so at the top level a pop never meets an empty FIFO. ``ol_diag`` has
       no unit testbench, so only a harness that drives it directly can reach the point.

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
   * - A start beside a commit in one ``CMD`` write is not tested
     - The interface specification (Registers) refuses "a start while a commit of the same write
       is refused", which can be read as a start next to any commit or only next to a commit that
       is itself refused, and no commit refusal is described. ``cmd_refusals`` checks the other
       refusals of ``CMD`` and that a refused write applies neither its commit nor its abort.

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
