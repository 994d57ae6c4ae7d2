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
``NUM_MEMS`` is, which is why even this build has about 37,000 cells after synthesis. Collars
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
   on any report or line it cannot read. The figures per corner come from
   ``syn/pnr/signoff.tcl``, which the flow runs after its final report and which writes
   ``6_signoff.rpt``, and the paths between the two clocks in full to ``6_crossing.rpt``.
4. An equivalence check of the routed netlist against the RTL of ``ol_mbist_macro``, with the
   macros compared at their pins.
5. The synthesized ``ol_mbist`` at two memories (``GATE_CONFIG`` in the Makefile, which must
   match the layout) in the top-level testbench (``march_cm_basic``, seed 1, behind the shell
   ``syn/ol_mbist_gate.sv``), and ``syn/ol_mbist_reset_tb.sv``, which starts the netlist from
   unknown register values and requires every control output to be known from the last cycle of
   reset on.

``make pnr`` needs ``PDK_ROOT`` and ``FLOW_HOME`` and is not part of ``make ci``. Its outputs go
to ``build/pnr``. The tools behind each step are listed in ``tools/README.rst``.

To rerun the layout after a change to ``rtl/``, ``make pnr`` is enough, since every step starts
from the sources. With ``JOBS=4`` on eight busy cores it took 13 minutes: 20 s for
synthesis, 7.5 minutes for placement and routing, 4.5 minutes for the equivalence check and under
a minute for the netlist tests. On a more heavily loaded machine, the same run took 19 minutes.

Pass criteria
-------------

.. list-table::
   :header-rows: 1

   * - Check
     - Criterion
   * - Clocks
     - ``clk_i`` at 64 MHz (15.625 ns), ``tck_i`` at 16 MHz (62.5 ns)
   * - Setup and hold
     - no negative slack at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners
   * - TAP crossing
     - paths from ``tck_i`` to ``clk_i`` and back are timed at both corners, with no negative
       setup or hold slack
   * - Port constraints
     - a minimum and a maximum delay on every port, and no unconstrained endpoint
   * - Routing
     - every signal net routed, no violation left by the router's DRC
   * - Equivalence
     - routed netlist proven equal to the RTL
   * - Netlist simulation
     - the test passes, and no control output is unknown after reset

The flow repairs hold with a margin of 0.2 ns, because the macros' address and mask pins have
hold times of up to 0.85 ns at the slow corner.

Clock crossing
--------------

``tck_i`` and ``clk_i`` have no phase relation, and ``ol_tap`` holds all the logic on
``tck_i``. The request and the acknowledge of its four-phase handshake pass through two-flop
synchronizers, and the core reset reaches the TCK side through a third. Paths into the flops of
these three synchronizers are the only false paths of the SDC. The access word (``write_q``, ``addr_q``, ``wdata_q``) and the returned result
(``core_error_q``, ``core_rdata_q``) cross without a synchronizer, because the handshake holds
them steady until they are sampled. We bound those paths to one core clock period (15.625 ns),
with clock latency left out, so that static timing checks them in synthesis and in the layout.

The bound leaves a full period of margin. The core samples the access word two core cycles after
the request reaches its synchronizer, and the TAP samples the result on a falling TCK edge after
the acknowledge has passed its own synchronizer, at least 1.5 TCK periods after it was launched.

The SDC finds these flops by their names in ``ol_tap``. A pattern that names nothing fails the
synthesis, so a rename there must be followed in the SDC.

Every other path between the clocks is timed as if the clocks were related, so a new crossing
shows up in the reports instead of being hidden. Today the only such path is from ``strap_i``
(an input on ``clk_i``) into the IDCODE capture of the TAP's data register. The strap pins are
static in use, and the path meets that timing with over 10 ns to spare.

Results
-------

The figures below were printed by ``make pnr`` on the RTL of commit ``38824a2``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner
     - Fast corner
   * - Worst setup slack
     - +1.18 ns
     - +4.56 ns
   * - Worst hold slack
     - +0.47 ns
     - +0.20 ns
   * - Worst setup slack from ``tck_i`` to ``clk_i``, access word
     - +13.60 ns
     - +14.79 ns
   * - Worst setup slack from ``clk_i`` to ``tck_i``, returned data
     - +14.89 ns
     - +15.33 ns
   * - Worst setup slack from ``clk_i`` to ``tck_i``, ``strap_i``
     - +10.13 ns
     - +10.62 ns
   * - Worst hold slack between the clocks
     - +0.62 ns
     - +0.25 ns

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Standard cells, fill excluded
     - 42,310
   * - Standard cell area
     - 639,520 um²
   * - SRAM macros
     - 3, 532,764 um²
   * - Die
     - 1,400 um by 1,300 um
   * - Router DRC violations, unrouted nets
     - 0, 0
   * - Equivalence of the routed netlist
     - proved equal
   * - Netlist test and reset check at two memories
     - both passed

The tightest setup path at the slow corner runs from the read data of memory 0's second macro
through the collar to ``func_rdata_o[30]``, which must follow the macro output in the same
cycle. At the same corner, memory 1 has +4.56 ns from ``func_req_i[1]`` to its macro's write
enable, +4.71 ns from a register (``u_sched.u_collars.resync_cnt_q``) to its macro, and +4.39 ns
from its read data to ``func_rdata_o[64]``. These three figures and the path names were read in
a separate timing run of the same routed layout, and ``make pnr`` does not print them.
