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
     - Coupling and decoder faults whose two words lie in different groups of four run offline
       only, because their in-field effect crosses a window edge. A member of a walk whose
       model walk takes a soft repair gets only software repair requests that are refused at
       the write, because the two race for the free entry. Software repairs are not sent in
       runs that are cut, and no run is cut while its start is still pending, because a
       pending start outlives ``mem_rst_ni`` and the soak does not predict when it runs. In-field runs never log fails, and offline runs of memories with
       retention faults do not either, because a full FIFO stretches a write-to-read gap past
       the hold time. Traffic leaves the rows that soft and software repairs move during
       in-field runs, as in the directed in-field tests. The signature of a member skipped in
       a MISR run is not checked, because the specification does not say whether it is cleared.
   * - The soak resynchronizes array words only
     - After a cut run the model takes the macro's contents of the array words that faults
       reach, but the testbench cannot read the macro's spare cells, so a transition fault on a
       spare cell could act on different old values in the two models. Spare cells therefore take
       stuck-at faults only, after seed 32 of the sixteen-memory build failed on a transition
       fault in a spare row.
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
     - Reason
   * - ``log_start_clears_fifo`` (1 and 16, seed 1)
     - A ``FIFO_POP`` read in the first cycles after the ``CMD`` write of a logging run returns
       the oldest entry of the previous run when that run left entries in the FIFO (ended
       without a final drain, aborted, or cut by ``mem_rst_ni``). The specification empties the
       FIFO when a logging run starts, so the new run's log must not hold it. ``STATUS`` read
       a few cycles later shows the run active and the FIFO empty. Found by the soak, which
       now drains the FIFO after a cut by ``mem_rst_ni``.
   * - ``first_fail_tie`` (16, seed 1)
     - When two memories of a batch fail on the same operation, ``STATUS`` names the one whose
       compare comes back first, which is the one with fewer request stages, where the
       specification gives the tie to the lower index. Memories 0 and 1, 3 and 10, and 12 and 14
       each show the higher index. Found by the soak (eight seeds of 200 in the sixteen-memory
       build), and ``soak`` at seed 3 of that build fails on it too, so it is marked ``known``.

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
