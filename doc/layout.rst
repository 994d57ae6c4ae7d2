Olivenite-MBIST layout
======================

The layout build is ``ol_mbist_macro`` in ``syn/``. It holds one ``ol_mbist`` with a single
memory of the mixed geometry (entry 0 of ``GEOM_MIXED``, 4,096 words of 32 bits, two request and
two return stages), and its collar drives real IHP SG13G2 single-port SRAM macros from the PDK.
The memory wrapper ``ol_sram_sg13g2`` splits the 32-bit word into two
``RM_IHPSG13_1P_4096x16_c3_bm_bist`` macros that share the address and the enables. The macros
have no spare rows or columns, so the repair outputs of the collar leave the block as ports,
where a macro with redundancy would take them.

The top and the wrapper sit in ``syn/`` rather than ``rtl/`` because they name PDK cells, and
``make lint`` and ``make elab`` cover the RTL alone. ``syn/ol_mbist_macro.f`` takes the RTL
from ``rtl/ol_mbist.f`` and adds these two files.

Why one memory
--------------

We lay out one memory rather than sixteen for two reasons. Several geometries of the
sixteen-memory build (2,048 words of 40 bits or of 8 bits, for example) have no macro in the PDK,
and its layout at two corners would take far longer than a release check should. The
single-memory build has the same controller, register file and TAP as the full one, and one
collar with two stages each way. The controller keeps its per-memory state for sixteen memories
whatever ``NUM_MEMS`` is, which is why even this build has about 31,000 cells after synthesis.
Collars of other geometries and stage counts are timed only by ``make synth`` (see
``known_issues.rst``).

Macro settings
--------------

Every macro has ``A_DLY`` tied to 1, as its data sheet recommends, and its BIST port held off
(``A_BIST_EN``, the BIST enables and the BIST clock at 0), because all test accesses come through
the collar. The macros sit in a row along the top edge of the core with their pins facing down,
placed by ``syn/pnr/macros.tcl``.

The macros bring their supplies on vertical Metal4 rails named ``VDD!``, ``VDDARRAY!`` and
``VSS!``. The power grid in ``syn/pnr/pdn.tcl`` joins ``VDD!`` and ``VDDARRAY!`` to ``VDD`` and
``VSS!`` to ``VSS``, and lays horizontal Metal5 stripes over each macro that connect its rails to
the TopMetal1 stripes of the core grid.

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
   ``6_signoff.rpt``.
4. An equivalence check of the routed netlist against the RTL of ``ol_mbist_macro``, with the
   macros compared at their pins.
5. The synthesized ``ol_mbist`` at one memory in the top-level testbench (``march_cm_basic``,
   seed 1, behind the shell ``syn/ol_mbist_gate.sv``), and ``syn/ol_mbist_reset_tb.sv``, which
   starts the netlist from unknown register values and requires every control output to be known
   from the last cycle of reset on.

``make pnr`` needs ``PDK_ROOT`` and ``FLOW_HOME`` and is not part of ``make ci``. Its outputs go
to ``build/pnr``. The tools behind each step are listed in ``tools/README.rst``.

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
   * - Port constraints
     - a minimum and a maximum delay on every port, and no unconstrained endpoint
   * - Routing
     - every signal net routed, no violation left by the router's DRC
   * - Equivalence
     - routed netlist proven equal to the RTL
   * - Netlist simulation
     - the test passes, and no control output is unknown after reset

The only timing exception is the asynchronous clock group between ``clk_i`` and ``tck_i``, whose
reason is given in the SDC. The flow repairs hold with a margin of 0.2 ns, because the macros'
address and mask pins have hold times of up to 0.85 ns at the slow corner.

Results
-------

The figures below were printed by ``make pnr``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner
     - Fast corner
   * - Worst setup slack
     - +1.20 ns
     - +4.69 ns
   * - Worst hold slack
     - +0.47 ns
     - +0.20 ns

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Standard cells, fill excluded
     - 34,443
   * - Standard cell area
     - 530,249 um²
   * - SRAM macros
     - 2, 515,217 um²
   * - Die
     - 1,400 um by 1,300 um
   * - Router DRC violations, unrouted nets
     - 0, 0

In an earlier layout of this build (worst setup slack +1.33 ns), the tightest setup path at the
slow corner ran from the macros' read data through the collar to ``func_rdata_o``, which must
follow the macro output in the same cycle, and the paths from ``func_addr_i`` ended at
``func_ready_o`` with 1.90 ns to spare and at the macro enables (``A_MEN``) with 5.34 ns. Those
path figures were read in a separate timing run of that layout, are not printed by ``make pnr``,
and were not read again for the layout above.
