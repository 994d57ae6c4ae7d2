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
   * - Functional writes to faulty words are not exercised in some window corner tests
     - The soft repair, software repair in service, abort and reset tests have followed variants
       (``*_writes``), and so has the collar's unit test (``soft_walk_writes``). These tests still
       keep writes off the words that hold a fault or that a repair may move.
       ``boot_during_soft_repair`` and ``infield_memrst_row_repair`` use fuse repairs with the
       spare I/O or a spare row, and after ``mem_rst_ni`` the testbench copies only the array
       words from the macro model into the reference model, not the spare cells.
       ``sw_repair_rst_ctrl`` learns whether the register changed only from the repair outputs,
       so a followed variant would take that outcome from the design. ``infield_busy_abort``,
       ``infield_restore_collision``, ``infield_rowfast_commit``, ``infield_abort_fifo_full``,
       ``infield_rerun_ucode_write``, ``infield_soft_repair_commit``,
       ``infield_sw_repair_staying_row`` and ``infield_sw_repair_after_boundary`` have no
       followed variant yet.
   * - Followed walks guess at two points
     - After an abort or ``rst_ni``, a pass write whose data equals the word's shadow entry may
       be the first restore of the close. The model takes it as a pass write until the next test
       operation decides, so a functional access to that word in between could be predicted
       wrongly. A software request that reaches the block between the last operation of a pass
       and its window boundary is served by the block at that boundary and by the model one
       window later, so the followed tests write their requests well inside a pass.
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
   * - The repair image proof covers two memories and relies on assumptions
     - ``ol_repair_image`` proves the image rule with two collars. The reset sequencer enters as
       its contract, and the boot request, BIRA loads and row requests as the assumptions of
       the harness, which the scheduler, the walk and ``ol_bira`` are not proved to meet. The
       scheduler's view is modelled in the harness, not instantiated. The
       proof has not been shown to fail on a planted fault, because bounded checking of the
       90-cycle trace that reaches a repair did not finish.
   * - No sign-off DRC or LVS of the layout
     - ``make pnr`` checks the router's own DRC only. The PDK's DRC and LVS decks are not run on
       the merged GDS.

Failing tests
-------------

These runs of the list are marked ``known``. Each case gives the run, the cycle and the
specification's rule.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Run
     - Case
   * - ``collar_if_single_boot`` at ``NUM_MEMS`` 1 and 16, seed 309
     - After ``mem_rst_ni`` alone every fuse word is requested twice, so the boot load runs a
       second time although the first one completed. In the one-memory build ``mem_rst_ni`` is
       low in cycle 8126 and released after edge 8128, words 0 and 1 are requested in cycles
       8133 and 8136 and again in 8194 and 8201, and ``func_ready_o`` rises in 8257. The
       sixteen-memory build requests all 32 words twice (64 requests) after the ``mem_rst_ni``
       of cycle 9207. A boot at power-up and the reload after a boot cut by ``rst_ni`` request
       every word once. The specification has a boot run load the collars without their repair,
       and a second load finds none. With a fuse box that always acknowledges after 16 cycles,
       two loads of sixteen memories would take longer than the 2,048-cycle reload bound (by
       reasoning, not run).
   * - ``collar_if_row_repair_memrst`` at ``NUM_MEMS`` 1, seed 306
     - A ``SW_REPAIR`` of target 3 on memory 0 in service, written in cycle 445 with no run
       since power-up, is cut by ``mem_rst_ni`` in cycle 446. After the reload ``MEM_STATUS``
       shows verdict 5 (aborted) where the specification gives 0 (none), since no batch of the
       memory ran. All 18 offsets of the sweep show it. The sixteen-memory build keeps verdict 0
       on memories 1, 11 and 12. Every other check of the run passes.

Two formal jobs are listed in ``dv/formal/known.list``, so ``make formal`` reports them apart.

.. list-table::
   :header-rows: 1

   * - Job
     - State
   * - ``ol_collar_progress``, the steal rule's restore bound (2 cycles between restore
       writes, 24 for a full window, slides counted) with the save-order and live-run
       invariants
     - Undecided. ``make formal`` stops it at 300 s. PDR did not finish within 1800 s in
       earlier full runs, nor in a run of its own of 25 minutes. k-induction at depth 6 with
       the live words of every window command at every step (``l_live_run``, ``l_kinds``)
       stops at ``l_live_run``, whose counterexample to induction has not been analysed. No
       counterexample to the bound was found, and a planted steal after three blocked cycles
       fails it at cycle 8.
   * - ``ol_collar_data``, every functional read in service returns the last functional write,
       through windows, repair windows and soft repairs
     - Undecided. ``make formal`` stops it at 300 s, and PDR ran out of 1800 s in every full
       run so far. Its cover job reaches a checked read from a spare row
       after a repair window, and two planted faults (a shadow write without its bit mask, a
       row open that saves one word fewer) fail it at cycles 8 and 12.

Mutants not yet caught
----------------------

No mutant of the table survives unless waived.
