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
   * - The multi-bit TCK-to-core crossing relies on its handshake
     - The timing constraints give the crossing's data no maximum-delay bound, because the clock
       groups are asynchronous.
   * - The proved restore bound is looser than the steal rule gives
     - ``make formal`` proves at most 3 cycles between restore writes and 32 cycles for a full
       window, over closes (row opens included) and the collar's own restore
       (``ol_collar_restore``). The steal rule gives 2 and 24, and the job that states them is
       undecided (see Failing tests).
   * - The window data is checked in simulation only
     - Until ``ol_collar_data`` is decided, functional data through windows and repair windows
       is checked by the testbench against the reference model, and at protocol level by the
       Murphi models.
   * - The window proofs cover one small collar
     - The window harness of ``ol_collar`` has 16 words of 2 bits, one column bit and no
       register stage, so repair windows over rows of four words, wider words and the stages
       between controller and collar are checked in simulation only, by the bound checker and
       the tests.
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

No test of the list is marked ``known`` at present. Two formal jobs are listed in
``dv/formal/known.list``, so ``make formal`` reports them apart.

.. list-table::
   :header-rows: 1

   * - Job
     - State
   * - ``ol_collar_progress``, the steal rule's restore bound (2 cycles between restore
       writes, 24 for a full window, slides counted) with the save-order invariants
     - Undecided. PDR did not finish within the job's 1800 s in ``make formal JOBS=8`` at a
       load average of 60 to 105, nor in a run of its own of 25 minutes. No
       counterexample was found, and a planted steal after three blocked cycles fails it at
       cycle 8. k-induction does not close on the save-order invariants, because it would also
       need the live words of every window command at every step.
   * - ``ol_collar_data``, every functional read in service returns the last functional write,
       through windows, repair windows and soft repairs
     - Undecided for the same reason. Its cover job reaches a checked read from a spare row
       after a repair window, and two planted faults (a shadow write without its bit mask, a
       row open that saves one word fewer) fail it at cycles 8 and 12.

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
