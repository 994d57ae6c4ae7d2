Known issues
============

Each line is a missed target, a proof that is not decided, a failing test or a weakness found by
a test, a probe or by reasoning, with its reason, for all three blocks. A feature of the
specification that is not built would be listed here too, and release 1.2 has none.

Missed targets
--------------

No target of ``ol_mbist`` is missed. ``make coverage`` measured every file of ``ol_mbist`` at
90% of lines and of branches or more, ``rtl/ol_online.sv`` at 90.9% of its branches, and hit
all 79 cover points that simulation can reach (see the verification document, section
"Coverage").

No target of ``ol_lbist`` is missed either. Every file of the logic BIST was measured at 93.9% of
lines and 94.9% of branches or more, and all 35 of its cover points were hit (see the logic BIST
verification document, section "Coverage").

No target of ``ol_lockstep`` is missed. Its throughput, latency, detection and rollback-time
tests, both fault campaigns, its synthesis at two sizes and its layout met their figures, and
``make coverage`` measured every one of its files at 100% of lines and branches with every cover
point of the measured build hit (see the README, section "Measured results of ol_lockstep", and
the lockstep verification document).

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Four cover points are reached only by the proof harnesses, and one is removed
     - The register file pops the fail FIFO only while it holds an entry (``a_pop_nonempty``), so
       ``c_pop_empty`` now stands in the ``ol_diag`` harness. The FIFO and comparator checkers
       bound in simulation follow only the first entry or expectation after reset, so their
       order checks see that one alone, and ``c_late_pop`` and ``c_tracked_late``, which need a
       later one, stand in the harnesses too. The engine's credits keep at most 13 expectations
       of a memory outstanding in a queue of 16, so ``c_full`` of the comparator checker stands
       in its harness and ``c_queue_full`` of ``ol_resp``, the same state, is removed. The
       verification document, section "Cover points", gives each outcome.
   * - ``watch_members`` relies on the coverage build's optimisation
     - It forks a watcher per member in a loop, with the member index in an automatic variable.
       Verilator 5.052 with ``-O0`` hands every such process the last index, so the coverage
       build must keep its optimisation on (see "Coverage" in the verification document).
   * - Spares are not tested during a BIRA run
     - Repair is bypassed during the run, so a defective spare row or I/O shows only in the next
       run.
   * - The TAP crossing is checked by static timing and simulation only
     - The access word and the returned data are bounded to one core clock period in the timing
       constraints, and the bound is met in synthesis and at both layout corners, but no
       structural crossing check is run. That the handshake holds the data steady while it is
       sampled is checked only by the TAP's assertions in simulation, and the bound leaves the
       two clock trees' latencies out.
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
   * - Functional writes to faulty words are not exercised in some window corner tests
     - The soft repair, software repair in service, abort, reset and window corner tests have
       followed variants (``*_writes``), and so has the collar's unit test
       (``soft_walk_writes``). Three tests have none and keep writes off the words that hold a
       fault or that a repair may move. ``boot_during_soft_repair`` and ``infield_memrst_row_repair`` use fuse repairs with the
       spare I/O or a spare row, and after ``mem_rst_ni`` the testbench copies only the array
       words from the macro model into the reference model, not the spare cells.
       ``sw_repair_rst_ctrl`` learns whether the register changed only from the repair outputs,
       so a followed variant would take that outcome from the design.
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
   * - The layout covers two memories
     - ``make pnr`` lays out memories 0 and 1 of the mixed geometry, 4,096 words of 32 bits with
       two stages each way in two SRAM macros and 256 words of 8 bits with no stage in one.
       Collars with one stage, the other geometries and the sixteen-memory build are timed only
       by ``make synth``, whose estimate of the layout leaves the sixteen-memory build 0.028 ns of
       slack on its worst path (from ``func_addr_i[196]`` to ``mem_ren_o[15]``, because memory 15
       has no request stage), measured on the RTL of commit ``c45be8a``.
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
   * - A start beside a commit in one ``CMD`` write is not tested
     - No test writes a start and a commit in one ``CMD`` write, so the rule that such a start
       runs with the committed values is untested. ``cmd_refusals`` checks the refusals of
       ``CMD`` and that a refused write applies neither its commit nor its abort.
   * - The FIFO clear of a logging start that waits for a run is not tested directly
     - ``log_start_clears_fifo`` starts every logging run with the block idle, so the clear in
       the ``CMD`` access is tested, but no directed test pops around the start of a logging run
       that waited for an active production or in-field run, or in the cycle of that start.
       Only the ``ol_diag`` proof covers a pop that meets a clear.
   * - The fuse box must be reset whenever both core resets are low together
     - A request stays up through every reset of either input, but both inputs low together
       may drop it, even for a moment as one input rises while the other falls, because only
       the power-up reset clears it. A fuse box that then answers a request it had taken would
       hand that word to the next boot as memory 0's first word. The box must abandon a request
       that falls before its acknowledge, or the integrator must reset it whenever both inputs
       are low together.
   * - A fuse box that never answers stops the controller after ``rst_ni``
     - After a controller reset ``ol_repair`` waits for the acknowledge still owed to a request
       from before the reset, and starts no boot load, software repair or soft repair until it
       comes. There is no time-out, so a broken box leaves every collar unloaded, as it would
       during any boot.
   * - A waiting ``RELEASE`` is lost by a second controller reset
     - A ``RELEASE`` written in the cycles after ``rst_ni`` waits until the controller's view of
       the collars is valid or, for a memory claimed through the reset, until its move to
       dirty, up to the eighth cycle after the internal reset's release. A second ``rst_ni`` in
       that time clears it, and no error tells software. ``MEM_STATUS`` then shows the memory
       dirty.
   * - A ``RELEASE`` of a memory claimed through ``rst_ni`` is four cycles later than one of a dirty memory
     - The collar takes its move to dirty and the release as two controls, and the move is sent
       at the end of the resynchronization, so reads are served from ``R + 3`` cycles after the
       eighth cycle after the internal reset's release rather than the fourth. Sending the move
       earlier and letting the collar take both controls in one cycle would close the gap.
   * - The soft-repair prediction can misjudge a word under a state coupling fault
     - ``predict_soft`` takes its snapshot of the words before the run after ``predict_infield``
       has already run the walk on the model's array. When the preload leaves both words of a
       state coupling fault at the value that triggers it, the model's copy of the victim
       changes in that walk, and a functional read of the victim before the first test write
       of the pair gets the preloaded value, which the block returns and the check refuses.
       ``infield_soft_repair`` at seeds 201 and 205 fails this way in the Verilator build, on
       the RTL before the port mends of 1.2 as after them. Its seeds in the test list never preload
       such a pair in the simulator. Taking the snapshot before ``predict_infield`` would mend
       it.
   * - The TAP reset at the update edge is shown by reasoning only
     - That ``trst_ni`` inside the setup and hold window of the falling TCK edge that ends
       Update-DR either starts the whole access or none of it rests on the reset structure of
       ``ol_tap``. Zero-delay simulation orders the two events, so ``jtag_trst_offsets`` tests
       the ordered cases only, and no timing simulation or proof of the window is run.

Weaknesses of the logic BIST
----------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - The APB read path leaves little margin in the synthesis estimate
     - An APB access whose setup phase fell into the reset executes from the bus in its access
       phase, so that ``pready_o`` never waits outside reset. That leaves a path from
       ``paddr_i`` and ``penable_i`` through the register decode to ``prdata_o`` with 30% of
       the period taken outside at each end. ``make lbist-synth`` estimates it at +0.05 ns
       (64x4) and +0.12 ns (128x8) after layout, and the 64x4 layout measures +0.44 ns. One wait
       state for such an access would take the path away.
   * - ``cut_clk_o`` has no port delay
     - It is the forwarded CUT clock, so the SDC times the CUT's data ports against the two test
       clocks instead, and the layout check accepts exactly this gap. The skew between
       ``cut_clk_o`` and the CUT's scan pins is the integrator's to close.
   * - ``scan_en_i`` reaches ``cut_scan_en_o`` through logic
     - In external mode ``cut_scan_en_o`` is ``scan_en_i`` OR the controller's own level, so the
       tester's scan enable passes the block combinationally. Its setup against ``scan_clk_i``
       is met with about 1.4 ns of slack in synthesis. The hold check against the fast test
       clock is false by the tester protocol, with the reason in the SDC.
   * - The synthesized netlist is simulated in self-test mode only
     - ``make lbist-pnr`` runs ``st_smoke`` on the netlist, so the multiplexer's ``scan_clk_i``
       branch and the tester pins are not simulated at gate level, and no simulation with the
       routed delays is made. The equivalence check runs with ``control_rule: off``, so
       glitches on the clock tree are not looked for there.
   * - One mutant of the compactor is waived as equivalent
     - Row 63 of the mutant table sets the compactor's last flag in reset. It is equivalent at
       the ports of ``ol_lbist``, because the first datapath edge after a reset is always a
       clear edge, but ``eqy`` on the compactor alone cannot show it, and no proof of the whole
       block was made. Row 62, the valid flag at a clear edge, was waived for the same reason
       until the compactor's checker, bound into the testbench, caught it.
   * - The clock switch of external mode relies on two tester rules
     - The decisions to open a capture window and to leave external mode read ``scan_en_i``
       through its synchronizer, two to three cycles late. The proof of the clock controller
       found two traces that cut a pulse of ``cut_clk_o`` and of the datapath clock short: an
       exit taken between loads while the tester has just raised ``scan_en_i`` and gives a
       ``scan_clk_i`` edge, and a low pulse of ``scan_en_i`` of about one cycle followed by a
       ``scan_clk_i`` edge. Both break a rule that the specification now states (no shift after
       an exit requested between loads until ``EXT.ACTIVE`` clears, and no break in the first
       two cycles of a window), and the proof assumes those rules. ``PROTO_ERR`` may stay clear
       for a break in those two cycles. A switch that waits for ``scan_clk_i`` to be seen low
       through a synchronizer of its own would remove both rules.
   * - The testbench's X checks run in the simulator only
     - Verilator has no unknown value, so ``st_x_unmasked``, whose MISR assertion is meant to
       fire, is left out of the coverage runs.
   * - The logic BIST testbench repeats the DUT hook-up of the chain testbench's node
     - ``dv/tb/ol_tb_lbist_node.sv`` connects one ``ol_lbist`` with its CUT and SoC models in
       the same lines as ``dv/tb/lbist/tb_lbist.sv``, as the ``ol_mbist`` node does with its
       testbench. ``tb_lbist.sv`` could use the node instead.

Weaknesses of the lockstep block
--------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - A core that issues a store before an older load's error is not caught in general
     - The contract forbids it, and the testbench core checks it on its own pins
       (``break_contract(3)``). The block sees it only when the handler that the load error
       enters makes no store of its own, through ``STORE_UNPAIRED``. When the handler stores,
       its first store record releases the flushed store, as LS-01 of the design review shows,
       so no fatal cause can be given for it.
   * - Full data-port rate needs a deep enough queue
     - With a one-cycle SoC, one access per cycle needs ``COMMIT_DEPTH`` of ``DELAY`` + 4 or
       more, since a store is held from its acceptance until its record leaves stage U. The
       defaults meet this. At ``DELAY`` = 1 with a queue of 4 the port stalls on long bursts of
       stores, which the throughput tests do not measure.
   * - The load latency figure leaves out loads that wait for a stated reason
     - A memory load that waits in the load slot, because the SoC port owes ``OUTSTANDING``
       transactions or is held back, or because a released queue head that had lost four cycles
       in a row goes first, reaches the SoC later than one cycle after its acceptance.
       ``target_latency`` counts and prints those loads and measures the others, and fails if
       more than half of them waited.
   * - The shared end checks follow the primary's records before their verification
     - The testbench steps the reference model on the primary's retire records. After a fault
       that ends in FATAL or STOPPED, a primary record that was never verified can make the
       model count a device access that the SoC never saw. The fault campaigns correct for it
       in their own checkpoint check, while the directed tests that end in FATAL after a fault
       use the shared checks, which have not shown it in their runs.
   * - One cover point of the checkpoint is not reached
     - ``c_index_ignored`` of ``ol_ls_ckpt`` exists only below 64 state words and needs a
       verified record that writes an index at or above W. The testbench core takes such a
       register field as an illegal instruction, and a write by one core alone is a mismatch
       and never verified, so no top-level test reaches it. The coverage runs build the block at
       64 state words, where the point does not exist. A checkpoint unit test at 16 state words
       with write indexes over the whole field would reach it.
   * - Two lockstep tests misjudge under Verilator
     - ``target_detection`` compares rings of samples that another negative-edge block writes
       in the same time step, and ``fault_restore_primary`` and ``fault_restore_shadow`` miss the
       restarted rollback on some seeds. All three pass in the simulator, which ``make test``
       uses, and stay out of the coverage runs.
   * - The checkpoint's parity check closes stage U in the same cycle
     - A fatal condition blocks the stage U actions of its own cycle, and the checkpoint's parity
       error during a restore read is one of them, so the path runs from the controller's
       restore step through the read multiplexer and the parity tree into every checkpoint
       write enable. ``make lockstep-synth`` estimates it at +0.17 ns at the defaults. Stage U
       never acts during a restore, so the parity error could be registered first, at the cost
       of a cycle in its fatal cause.
   * - The pipeline model of the data port is near its time limit on a loaded machine
     - ``ol_ls_pipe`` explored 259,983 states in about 90 s on its own and 136 s with eight
       other jobs running, against the limit of 300 s of ``make model``.

Undecided proofs
----------------

No formal job is listed in ``dv/formal/known.list``, so every job of ``make formal`` is decided.

Failing tests
-------------

No run of the test list is marked ``known``.

Mutants not yet caught
----------------------

No mutant of the table survives unless waived.
