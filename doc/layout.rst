Olivenite-MBIST layout
======================

The layout build is ``ol_mbist_macro`` in ``syn/``. It holds one ``ol_mbist`` with the first two
memories of the mixed geometry, and each collar drives real IHP SG13G2 single-port SRAM macros
from the PDK.

.. list-table::
   :header-rows: 1

   * - Memory
     - Geometry
     - Stages
     - Macros
   * - 0
     - 4,096 words of 32 bits, 2 column bits
     - two request, two return
     - two ``RM_IHPSG13_1P_4096x16_c3_bm_bist``
   * - 1
     - 256 words of 8 bits, 1 column bit
     - none
     - one ``RM_IHPSG13_1P_256x8_c3_bm_bist``

Memory 0 has the longest pipeline and memory 1 has none, so memory 1's functional accesses go
from the ports through the collar straight into the macro, and its test accesses from the
engine's registers into the macro, within one cycle. The memory wrapper
``ol_sram_sg13g2`` picks the macro by the number of words and splits the word into slices of the
macro's width that share the address and the enables. It stops the elaboration on a geometry
that has no macro. The macros have no spare rows or columns, so the repair outputs of the collars
leave the block as ports, where a macro with redundancy would take them.

The top and the wrapper sit in ``syn/`` rather than ``rtl/`` because they name PDK cells, and
``make lint`` and ``make elab`` cover the RTL alone. ``syn/ol_mbist_macro.f`` takes the RTL
from ``rtl/ol_mbist.f`` and adds these two files.

Why two memories
----------------

We lay out two memories rather than sixteen. Several geometries of the sixteen-memory build
(2,048 words of 40 bits or of 8 bits, for example) have no macro in the PDK, and a layout of
sixteen memories at two corners would take far longer than a release check should. The two
memories cover both ends of the stage range with the same controller, register file and TAP as
the full build. The controller keeps its per-memory state for sixteen memories whatever
``NUM_MEMS`` is, which is why even this build has about 38,000 cells after synthesis. Collars
with one stage and the other geometries are timed only by ``make synth`` (see the known issues,
section Weaknesses).

Macro settings
--------------

Every macro has ``A_DLY`` tied to 1, as its data sheet recommends, and its BIST port held off
(``A_BIST_EN``, the BIST enables and the BIST clock at 0), because all test accesses come through
the collar. ``syn/pnr/macros.tcl`` places the macros in one row along the top edge of the core,
sorted by instance name, with 40 um between them and their pins facing down into the logic.
Memory 0's two macros come first from the left and memory 1's macro follows, which leaves about
170 um free at the right end of the row.

The macros bring their supplies on vertical Metal4 rails named ``VDD!``, ``VDDARRAY!`` and
``VSS!``. The power grid in ``syn/pnr/pdn.tcl`` joins ``VDD!`` and ``VDDARRAY!`` to ``VDD`` and
``VSS!`` to ``VSS``, and lays horizontal Metal5 stripes over each macro that connect its rails to
the TopMetal1 stripes of the core grid. The same macro grid serves both macro types.

Flow
----

``make pnr`` runs five steps, each of which must pass:

1. Synthesis of ``ol_mbist_macro`` at the slow corner, with the macros as black boxes from their
   Liberty files.
2. Placement and routing under OpenROAD-flow-scripts for the ``ihp-sg13g2`` platform, from the
   synthesized netlist, with ``syn/pnr/config.mk`` and the same SDC as ``make synth``
   (``syn/ol_mbist.sdc``).
3. ``syn/pnr/check.py``, which reads the flow's reports and fails on any unmet criterion below or
   on any report or line it cannot read. What differs between layouts is kept in a settings file
   beside each layout's config (here ``syn/pnr/check_settings.json``), which gives the clock
   periods, the crossings that must be timed, the port gaps that are accepted with the reason for
   each, and the figures printed from the final report. A clock that the settings do not list
   fails the check. The figures per corner come from
   ``syn/pnr/signoff.tcl``, which the flow runs after its final report and which writes
   ``6_signoff.rpt``, the paths between the two clocks in full to ``6_crossing.rpt``, and the
   worst paths from the first to the second flop of the synchronizers to ``6_synchronizer.rpt``.
4. An equivalence check of the routed netlist against the RTL of ``ol_mbist_macro``, with the
   macros compared at their pins.
5. The synthesized ``ol_mbist`` at two memories (``GATE_CONFIG`` in the Makefile, which must
   match the layout) in the top-level testbench (``march_cm_basic``, seed 1, behind the shell
   ``syn/ol_mbist_gate.sv``), and ``syn/ol_mbist_reset_tb.sv``, which starts the netlist from
   unknown register values and requires every control output to be known from the last cycle of
   reset on.

``make pnr`` needs ``PDK_ROOT`` and ``FLOW_HOME`` and is not part of ``make ci``. Its outputs go
to ``build/pnr``. The tools behind each step are listed in the README of ``tools/``.

To rerun the layout after a change to ``rtl/``, ``make pnr`` is enough, since every step starts
from the sources. The results at the end of this document give the time it takes.

Pass criteria
-------------

.. list-table::
   :header-rows: 1

   * - Check
     - Criterion
   * - Clocks
     - ``clk_i`` at 64 MHz (15.625 ns), ``tck_i`` at 16 MHz (62.5 ns)
   * - Setup and hold
     - no negative slack at the slow and fast corners, as given below
   * - TAP crossing
     - paths from ``tck_i`` to ``clk_i`` and back are timed at both corners, with no negative
       setup or hold slack
   * - Synchronizers
     - the path from the first to the second flop of every two-flop synchronizer is timed at both
       corners, with no negative setup or hold slack
   * - Port constraints
     - a minimum and a maximum delay on every port, and no unconstrained endpoint
   * - Routing
     - every signal net routed, no violation left by the router's DRC
   * - Equivalence
     - routed netlist proven equal to the RTL
   * - Netlist simulation
     - the test passes, and no control output is unknown after reset

The fast corner is not the same for the standard cells and the SRAM macros, because the PDK gives
the macros a fast library at -55 C only.

.. list-table::
   :header-rows: 1

   * - Corner
     - Standard cells
     - SRAM macros
   * - Slow
     - 1.08 V, 125 C
     - 1.08 V, 125 C
   * - Fast
     - 1.32 V, -40 C
     - 1.32 V, -55 C

The fast corner therefore times the macros 15 C colder than the logic around them. The flow
repairs hold with a margin of 0.2 ns, because the macros' address and mask pins have hold times
of up to 0.85 ns at the slow corner.

Clock crossing
--------------

``tck_i`` and ``clk_i`` have no phase relation, and ``ol_tap`` holds all the logic on
``tck_i``. The request and the acknowledge of its four-phase handshake pass through two-flop
synchronizers (``u_req_sync`` and ``u_ack_sync``), and the core reset reaches the TCK side
through a third (``u_rst_sync``). The access word (``write_q``, ``addr_q``, ``wdata_q``) and the
returned result (``core_error_q``, ``core_rdata_q``) cross without a synchronizer, because the
handshake holds them steady until they are sampled. We bound those paths to one core clock period
(15.625 ns), with clock latency left out, so that static timing checks them in synthesis and in
the layout.

The SDC cuts only the inputs that a synchronizer is there to take. These are the D pins of the
first flops (``meta_q``) of ``u_req_sync`` and ``u_ack_sync``, and the reset pin of the first flop
of ``u_rst_sync``, where the core reset is released at any point of a TCK cycle. These three pins
are the only false paths of the SDC. The path from each first flop to the second is timed for
setup and hold, and every other reset pin of the three for recovery and removal. A hold failure
between the two flops would leave a single flop to resolve the crossing, and the reports would not
show it if the whole synchronizer were cut.

The bound leaves a full period of margin. The core samples the access word two core cycles after
the request reaches its synchronizer, and the TAP samples the result on a falling TCK edge after
the acknowledge has passed its own synchronizer, at least 1.5 TCK periods after it was launched.

The SDC finds these flops by their names in ``ol_tap``. A pattern that names nothing fails the
synthesis, so a rename there must be followed in the SDC.

Every other path between the clocks is timed as if the clocks were related, so a new crossing
shows up in the reports instead of being hidden. Today there are two such paths. One runs from
``strap_i`` (an input on ``clk_i``) into the IDCODE capture of the TAP's data register. The strap
pins are static in use. The other is the core reset into the reset pin of the second flop of
``u_rst_sync``, whose release needs no timing because that flop takes the first flop's zero at the
same edge. Both meet the timing as if related, so we time them rather than cut them.

Logic BIST layout
-----------------

The second layout is ``ol_lbist`` on its own, at its defaults of 64 chains and 4 channels. It
has no macro, because the interval table is built from flops. Synthesis reads
``syn/ol_lbist_synth.f``, which maps the clock gate and multiplexer wrappers onto
``sg13g2_lgcp_1`` and ``sg13g2_mux2_1``, and the same SDC as ``make lbist-synth``
(``syn/ol_lbist.sdc``). The platform marks ``sg13g2_lgcp_1`` as don't-use, so the flow never
adds or resizes a clock gate, but it places and keeps the three that the netlist holds.

The settings are in ``syn/pnr_lbist/config.mk``. The die is 800 um by 800 um with the core 20 um
inside it, which leaves room for the platform's power ring. The power grid is the platform's own,
since there is no macro to connect. Placement density is 0.60, hold is repaired with a margin of
0.2 ns, and only fill cells are used, as for ``ol_mbist_macro``. The standard cells fill about half
of the core. A die of 720 um by 720 um also routed cleanly, but with about half the setup slack at the
slow corner (both with the hold exception described below), so we kept the larger one.

``make lbist-pnr`` runs the same five steps as ``make pnr`` does for ``ol_mbist_macro``, and
``make pnr`` runs it after them. Its outputs go to ``build/lbist-pnr``.

1. Synthesis of ``ol_lbist`` at the slow corner.
2. Placement and routing from that netlist under OpenROAD-flow-scripts, with
   ``syn/pnr/signoff.tcl`` writing the figures after the final report.
3. The same pass check, ``syn/pnr/check.py``, with ``syn/pnr_lbist/check_settings.json``. These
   settings give the five clocks, the crossings the check requires and the port gap it accepts.
4. An equivalence check of the routed netlist against the RTL of ``syn/ol_lbist_synth.f``, with
   ``clk_i``, ``scan_clk_i`` and ``tck_i`` as clocks.
5. The synthesized netlist in the logic BIST testbench (``st_smoke`` at 64x4, seed 1, behind the
   shell ``syn/ol_lbist_gate.sv``), and the reset check ``syn/ol_lbist_reset_tb.sv``.

The layout is built from the RTL's defaults, so the netlist test runs the layout's own netlist
and ``LBIST_GATE_CONFIG`` in the Makefile must name those defaults. The reset check starts the
netlist from unknown register values and holds ``rst_ni`` and ``trst_ni`` low for 16 cycles of
``clk_i`` with all three clocks running. The acknowledges follow the requests one cycle later.
Every output but ``tdo_o`` must be known in both phases of ``clk_i`` for 400 cycles from the last
cycle of reset, and the reset sequence must end with ``iso_req_o`` and ``cut_rst_req_o`` low.

Pass criteria
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Criterion
   * - Clocks
     - ``clk_i`` at 64 MHz (15.625 ns), ``scan_clk_i`` at 32 MHz (31.25 ns), ``tck_i`` at 16 MHz
       (62.5 ns), and the test clocks ``test_clk_fast`` and ``test_clk_scan`` at the periods of
       their sources
   * - Setup and hold
     - no negative slack at the slow and fast corners
   * - Crossings
     - ``tck_i`` to ``clk_i`` and back, ``clk_i`` to ``test_clk_scan``, ``scan_clk_i`` to
       ``test_clk_fast`` and ``test_clk_fast`` to ``clk_i`` are timed at both corners, with no
       negative slack
   * - Synchronizers
     - as for ``ol_mbist_macro``
   * - Port constraints
     - a minimum and a maximum delay on every port but ``cut_clk_o``, and no other unconstrained
       endpoint
   * - Routing
     - every signal net routed, no violation left by the router's DRC
   * - Equivalence
     - routed netlist proven equal to the RTL
   * - Netlist simulation
     - the test passes, and no output is unknown after reset

``cut_clk_o`` carries the test clock to the CUT and has no output delay. The CUT's data ports
(``chain_si_o``, ``chain_so_i`` and ``cut_scan_en_o``) are timed against both test clocks
instead. The check accepts exactly this gap and fails on any other.

The SDC has a hold exception from ``scan_en_i`` to ``test_clk_fast``. That path runs straight
through to ``cut_scan_en_o``, and the analysis puts the rise of ``test_clk_fast`` at the same
instant as the fall of ``scan_clk_i`` that launches ``scan_en_i``. Hold repair on it adds delay
cells until the setup check of the same path against ``test_clk_scan`` runs out, which left it
0.13 ns short at the slow corner. The hold check has no meaning, since the tester holds
``scan_en_i`` low through every capture window, the only time ``test_clk_fast`` reaches the gates
and the CUT in external mode. The same reason gives the maximum delay on that pair.

The synchronizers of the logic BIST's own inputs (``u_in_sync`` and ``u_occ.u_sync``) are cut at
the D pins of their first flops, and the TAP's three are cut as in ``ol_mbist``.

Lockstep layout
---------------

The third layout is ``ol_lockstep`` as a whole, at its defaults (``DELAY`` 2, ``STATE_WORDS`` 64,
``COMMIT_DEPTH`` 8, ``OUTSTANDING`` 4 and ``IRQS`` 8). It has no macro, because the checkpoint,
the delay lines and the store queue are all built from flops. Synthesis reads ``rtl/ol_lockstep.f``
as it is, since the block places no PDK cell, and ``syn/ol_lockstep.sdc``, the same SDC as
``make lockstep-synth``.

The block has a single clock. ``clk_i`` runs at 64 MHz (15.625 ns) and also clocks both cores, the
SoC ports and APB, so every port is timed against it. The SDC sorts the ports into a core side
(the ``p_`` and ``s_`` ports) and a SoC side (``rst_ni``, both SoC ports, ``irq_i``, APB, ``irq_o``
and the alarms), so that the two can be given different budgets. Today both give the logic outside
the block 30% of the period as the maximum delay and take 0 as the minimum delay, as for the other
blocks. There is no timing exception. ``rst_ni`` reaches only the reset synchronizer, and we time
its release like any other SoC input, which is stricter than the synchronizer needs.

The settings are in ``syn/pnr_lockstep/config.mk``. The die is 1,000 um by 1,000 um with the core
20 um inside it, for the platform's power ring, and the power grid is the platform's own.
Placement density is 0.60, hold is repaired with a margin of 0.2 ns, and only fill cells are
used, as for the other two layouts.

``make lockstep-pnr`` runs the same five steps as ``make lbist-pnr``, and ``make pnr`` runs it
last. Its outputs go to ``build/lockstep-pnr``.

1. Synthesis of ``ol_lockstep`` at the slow corner.
2. Placement and routing from that netlist under OpenROAD-flow-scripts, with
   ``syn/pnr/signoff.tcl`` writing the figures after the final report.
3. The pass check ``syn/pnr/check.py`` with ``syn/pnr_lockstep/check_settings.json``, which lists
   ``clk_i`` alone, no crossing and no accepted port gap.
4. An equivalence check of the routed netlist against the RTL of ``rtl/ol_lockstep.f``, with
   ``clk_i`` as the only clock. With one clock, the checker's guard against glitches on the clock
   and the resets stays on.
5. The synthesized netlist in the top-level testbench, behind the shell
   ``syn/ol_lockstep_gate.sv``, and the reset check ``syn/ol_lockstep_reset_tb.sv``. The test is
   ``fault_held_primary`` at d2w64c8 with seed 31, which flips a bit of the primary's retire record
   six times while its stores are held, so the run holds six rollbacks as well as the boot.

The layout is built from the RTL's defaults, so the netlist test runs the layout's own netlist,
and ``LOCKSTEP_GATE_CONFIG``, ``LOCKSTEP_GATE_OUTSTANDING`` and ``LOCKSTEP_GATE_IRQS`` in the
Makefile must name those defaults. The testbench tests that force registers inside the block by
name (the parity tests) cannot be built against the netlist, so they must stay out of the build
when ``OL_GATE_DELAY`` is defined.

The reset check starts the netlist from unknown register values, with both cores' outputs held
at zero and both SoC ports ready. It holds ``rst_ni`` low for 16 cycles of ``clk_i``, and in the
last of them every control output must have its value in reset from the specification. From the
last cycle of reset on, for 400 cycles, these outputs must be known in both phases of ``clk_i``:
``p_rst_no`` and ``s_rst_no``, the fetch enables, the restore valids, the readies, the response
valids, both SoC request valids, the interrupt lines to the cores, ``irq_o``, both alarms,
``pready_o`` and ``pslverr_o``. START is written over APB about 20 cycles after the release of
``rst_ni``, so that the restore and the release of the cores also run from the unknown state, and
both cores must be released within the check.

Pass criteria
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Criterion
   * - Clock
     - ``clk_i`` at 64 MHz (15.625 ns)
   * - Setup and hold
     - no negative slack at the slow and fast corners
   * - Synchronizers
     - as for ``ol_mbist_macro`` (here the reset synchronizer alone)
   * - Port constraints
     - a minimum and a maximum delay on every port, and no unconstrained endpoint
   * - Routing
     - every signal net routed, no violation left by the router's DRC
   * - Equivalence
     - routed netlist proven equal to the RTL
   * - Netlist simulation
     - the test passes, and no control output is unknown after reset

Results
-------

The figures below were printed by one ``make pnr`` run on the released RTL, which lays out the
three blocks in turn, with ``JOBS=4`` on eight cores. It took about 5 min 25 s in all, synthesis
of the three included. The slacks are the worst of all paths at each corner, and the synchronizer
rows give the worst path from the first to the second flop of any two-flop synchronizer in the
block.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``ol_mbist_macro``
     - ``ol_lbist``
     - ``ol_lockstep``
   * - Worst setup slack, slow corner
     - +1.05 ns
     - +0.44 ns
     - +4.19 ns
   * - Worst setup slack, fast corner
     - +4.10 ns
     - +1.31 ns
     - +5.39 ns
   * - Worst hold slack, slow corner
     - +0.46 ns
     - +0.47 ns
     - +0.45 ns
   * - Worst hold slack, fast corner
     - +0.19 ns
     - +0.20 ns
     - +0.18 ns
   * - Synchronizers, setup slack at the slow and fast corners
     - +14.95 ns, +15.35 ns
     - +14.90 ns, +15.33 ns
     - +14.97 ns, +15.36 ns
   * - Synchronizers, hold slack at the slow and fast corners
     - +0.52 ns, +0.22 ns
     - +0.53 ns, +0.22 ns
     - +0.53 ns, +0.22 ns
   * - Worst setup slack from ``tck_i`` to ``clk_i``, slow and fast
     - +13.70 ns, +14.83 ns
     - +13.65 ns, +14.81 ns
     - no ``tck_i``
   * - Worst setup slack from ``clk_i`` to ``tck_i``, slow and fast
     - +10.09 ns, +10.61 ns
     - +10.21 ns, +10.64 ns
     - no ``tck_i``
   * - Worst hold slack between ``tck_i`` and ``clk_i``, slow and fast
     - +0.59 ns, +0.24 ns
     - +0.54 ns, +0.23 ns
     - no ``tck_i``
   * - Standard cells, fill excluded
     - 42,277
     - 18,939
     - 31,665
   * - Standard cell area
     - 652,641 um²
     - 296,137 um²
     - 501,420 um²
   * - SRAM macros
     - 3, 532,764 um²
     - none
     - none
   * - Die
     - 1,400 um by 1,300 um
     - 800 um by 800 um
     - 1,000 um by 1,000 um
   * - Router DRC violations, unrouted nets
     - 0, 0
     - 0, 0
     - 0, 0
   * - Equivalence of the routed netlist
     - proved equal
     - proved equal
     - proved equal
   * - Netlist test and reset check
     - both passed
     - both passed
     - both passed

The crossings of ``ol_lbist`` that involve its test clocks, which its check also requires, have
positive setup and hold slack at both corners. The netlist test of ``ol_mbist_macro`` runs
``ol_mbist`` at two memories. In ``ol_mbist_macro``,
memory 1 has no stage, so its functional accesses reach the macro from the ports within one cycle
and its read data leaves through ``func_rdata_o`` in the same cycle. Those paths are among those
of the worst setup slack.

What was not run
~~~~~~~~~~~~~~~~

The PDK's DRC and LVS decks were not run on any of the layouts. The router's own DRC is clean, but
it does not cover every rule of the PDK, such as density. The netlists run in the simulator with
zero delay. ``st_smoke`` exercises self-test mode only, so the logic BIST multiplexer's
``scan_clk_i`` branch and the tester pins are not simulated at gate level. The equivalence checks
of ``ol_mbist_macro`` and ``ol_lbist`` list several clocks, so they do not look for glitches on
clocks and resets. Timing covers the slow and fast corners alone, and no IR drop was analysed.
