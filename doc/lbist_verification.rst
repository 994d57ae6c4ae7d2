Olivenite logic BIST verification
=================================

We verify ``ol_lbist`` at the top level with a SystemVerilog testbench, ``tb_lbist``, in the
three builds 64x4 (the default), 32x1 and 128x8, written ``CHAINSxCHANNELS``. Expected values
come from the C reference model of the block (``dv/model/ol_lbist_model.c``), which the simulator
calls through DPI-C, and never from the RTL. The core under test (CUT) behind the scan pins is a
testbench model of its own. It implements the same capture rule as the reference model, but it
was written apart from it and steps on the pins, so a signature only matches when the block
loads the patterns, times the pulses and compacts the responses as the interface specification
says.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/lbist/tb_lbist.sv``
     - Top module: clocks, the block, the CUT model, the SoC handshakes, the tester pins, the
       handshake and interrupt monitor for the run-time figure, the watchdog and test selection
   * - ``dv/tb/lbist/ol_lbist_host.svh``
     - APB and JTAG host tasks, resets, the register map and the reference model's imports
   * - ``dv/tb/lbist/ol_lbist_cut_model.sv``, ``dv/tb/lbist/ol_lbist_cut.c``
     - The CUT: timing, pin checks and pulse counts in SystemVerilog, chains and capture logic
       in C
   * - ``dv/tb/lbist/ol_lbist_selftest_tests.svh``
     - Self-test runs against the model, and the scan-pin monitor
   * - ``dv/tb/lbist/ol_lbist_control_tests.svh``
     - Handshakes, time-outs, aborts, refusals, resets, the TAP and external mode
   * - ``dv/tb/lbist/ol_lbist_cov_tests.svh``
     - Directed corners: requests that meet in one cycle, an abort in the flush, external-mode
       handshakes and capture windows
   * - ``dv/tb/lbist/tb_lbist.f``
     - File list of the testbench, read after ``rtl/ol_lbist.f``
   * - ``dv/tests/lbist_tests.list``
     - Test list: ``NAME CONFIG SEED``, then ``known REASON`` or ``expect-error TEXT``

``clk_i`` has a period of 15.625 ns (7.812 ns high, 7.813 ns low) and its rising edge n falls at
7.813 ns + n·15.625 ns, which ``cycle_now()`` turns back into n. TCK runs at 62.5 ns plus up to
0.4 ns drawn from the seed, at a random phase. The host releases ``rst_ni`` and ``trst_ni`` at a
random point of the ``clk_i`` cycle, away from its edges.

The bench reads ``+test=NAME`` and ``+seed=N``, seeds ``$urandom`` with N and hands the name to
``run_selftest_test`` and then to ``run_control_test``. A name that neither knows fails the run.
The watchdog ends the run with ``TEST FAILED`` once ``cycle_now()`` passes ``watchdog_limit``,
which the tests raise for long runs. The last line is ``TEST PASSED`` only if no check failed and
the CUT model reported no pin error. Each failure prints a ``TEST FAILED:`` line with the cycle
and an ``$error``, so the simulator exits with 1 as well.

Host tasks
~~~~~~~~~~

The tests of both files share these tasks.

.. list-table::
   :header-rows: 1

   * - Task
     - Use
   * - ``reg_write(addr, data, expect_err, strb)``, ``reg_read(addr, data, expect_err)``,
       ``reg_expect(addr, expected, mask, what)``
     - One APB transfer with no wait state, checking ``pslverr_o``. The request changes at
       the falling edge of ``clk_i`` and the response is read 1 ns after it, and
       ``apb_access_edge`` holds the edge that completed the access phase.
   * - ``jtag_write``, ``jtag_read``, ``jtag_access``, ``jtag_poll``, ``jtag_reset_tap``,
       ``jtag_select``
     - Register accesses through the TAP with the ``ol_mbist`` access word, the result in
       ``jtag_rdata`` and the ready, overrun, error and reset flags
   * - ``power_up``, ``assert_rst``, ``release_rst``, ``check_pready_rise``
     - Resets, and ``pready_o`` rising at the second edge after the release
   * - ``wait_idle``
     - Poll ``STATUS`` until ``BUSY`` and ``PENDING`` are both clear
   * - ``tb_fail``, ``tb_check``, ``cycle_now``, ``wait_cycles``
     - Failure reporting and time

The CUT model
-------------

The CUT has N chains of L cells, where N is ``CHAINS`` and L is set by the test, up to 4,096.
Cell (c, x) is cell x of chain c, with cell 0 next to the scan-in ``chain_si_o[c]`` and cell L-1
driving ``chain_so_i[c]``. Its global index is g = c·L + x, and the CUT has C = N·L cells.

Capture logic
~~~~~~~~~~~~~

The capture logic is drawn from a nonzero 32-bit CUT seed with xorshift32. The state s
(unsigned, 32 bits) starts at the seed, and each draw updates it and returns it::

    s ^= s << 13
    s ^= s >> 17
    s ^= s << 5

For g from 0 to C-1 in order, four draws give the gate type t = next() mod 8 and its inputs
a = next() mod C, b = next() mod C and d = next() mod C. Cell g captures gate t of cells a, b
and d, and an input may be the cell itself:

.. list-table::
   :header-rows: 1

   * - t
     - Gate
     - t
     - Gate
   * - 0
     - AND(a, b)
     - 4
     - NOR(a, b)
   * - 1
     - OR(a, b)
     - 5
     - XNOR(a, b)
   * - 2
     - XOR(a, b)
     - 6
     - AND(a, b, d)
   * - 3
     - NAND(a, b)
     - 7
     - XOR(a, b, d)

Cells hold 0, 1 or X. An AND with a 0 input gives 0 and an OR with a 1 input gives 1, whatever
the other inputs hold. Otherwise any X input makes the output X. An XOR with an X input is X, and
the inverse of X is X.

Pulses
~~~~~~

A rising edge of ``cut_clk_o`` with ``cut_scan_en_o`` high is a shift. Every cell takes the
value of its neighbour towards scan-in, and cell 0 takes ``chain_si_o[c]``. A rising edge with
``cut_scan_en_o`` low is a capture, in which every cell takes its gate's value computed from the
values before the edge, all at once. Functional cycles are captures too. The pins are read as
they stood before the edge, and ``chain_so_i`` changes after it, as a flip-flop's output would.

A capture pulse is at speed when it comes exactly one ``clk_i`` period after the pulse before
it, of whatever kind. The model decides this from the times of the pulses, not from the
configuration. In a self-test burst the first pulse follows the last shift by S+1 periods and
is never at speed, and pulses 2 to P are. A burst of one pulse therefore launches nothing.

When the SoC side acknowledges a CUT reset, every cell becomes 0. A new chain length or CUT seed
sets every cell to X.

Faults
~~~~~~

A test places faults on single cells. They act only at capture pulses.

.. list-table::
   :header-rows: 1

   * - Fault
     - Code
     - At a capture pulse, cell g captures
   * - stuck-at-0, stuck-at-1
     - 0, 1
     - 0 or 1 whatever its gate gives
   * - slow-to-rise
     - 2
     - 0 when the pulse is at speed, the cell holds 0 and its gate gives 1, otherwise its
       gate's value
   * - slow-to-fall
     - 3
     - 1 when the pulse is at speed, the cell holds 1 and its gate gives 0, otherwise its
       gate's value
   * - X source
     - 4
     - X

The reference model uses the same codes.

Implementation
~~~~~~~~~~~~~~

``ol_lbist_cut.c`` holds the chains, the gates and the faults. A shift moves a common offset
instead of every cell, so it costs one write per chain, and a capture evaluates every gate once.
The key-on run (64 chains of 128 cells, 10,240 patterns) takes about 15 s in the simulator in
all. The SystemVerilog module decides shift or capture and at speed, calls the C functions and
drives ``chain_so_i`` with a nonblocking assignment. It also exports the capture gate of every
cell, and each test compares it with the model's ``lbm_cut_gate`` whenever the CUT is rebuilt
(every cell up to 65,536 cells, and 4,096 cells spread over a larger CUT).

Pin checks
~~~~~~~~~~

The CUT model checks the scan pins on every run of the suite, control tests included. Each
violation is an ``$error`` starting with ``CUT pins:``. The model learns the ``clk_i`` grid from
its first two edges, and an event within 2 ps of an edge counts as at that edge. No check applies
while ``rst_ni`` is low, and an event in reset does not start one.

.. list-table::
   :header-rows: 1

   * - Check
     - Error
   * - Every ``cut_clk_o`` pulse is high for at least half a ``clk_i`` period, less 2 ps
       (the high phase of ``clk_i`` is 7.812 ns)
     - ``cut_clk_o pulse of N ns``
   * - ``cut_clk_o`` and, at a pulse, ``cut_scan_en_o`` are known
     - ``cut_clk_o unknown``, ``cut_scan_en_o unknown at a pulse``
   * - Outside external mode, ``cut_scan_en_o`` changes only at the ``clk_i`` edge right after
       a pulse, and that edge has no pulse. After an ABORT it may also fall at a later edge
       without a pulse.
     - ``changed between edges``, ``with no pulse at the edge before``, ``which has a pulse``,
       ``pulse at the edge where cut_scan_en_o changed``
   * - The next pulse of any kind comes at least S periods after a change of
       ``cut_scan_en_o``, in every mode
     - ``pulse N ns after a change of cut_scan_en_o``
   * - Outside external mode, every ``clk_i`` edge has a pulse while ``iso_ack_i`` is low
     - ``clk_i edge without a cut_clk_o pulse while iso_ack_i is low``
   * - ``iso_req_o`` falls only after a CUT reset handshake (request and acknowledge both high
       at an edge) that followed the last edge without a pulse
     - ``iso_req_o fell with no CUT reset handshake``
   * - A group of capture pulses at consecutive edges that starts and ends at an edge without
       a pulse has exactly P pulses, unless ``iso_req_o`` was low or ``cut_rst_req_o`` high in
       it (the functional clock restarting)
     - ``capture burst of N pulses, P is P``

The CUT model cannot see an abort on its pins, so ``reg_write`` and the TAP host set
``cut.abort_seen`` at every write of ``CTRL`` with ABORT set. A write with START alone and the
fall of ``iso_req_o`` clear it again.

A tester that breaks the capture-window protocol can move scan enable next to a burst, so the
tests that do so on purpose set ``cut.protocol_break``, which pauses the settle and burst-length
checks.

External mode is marked by ``cut_external``, which the tests that enter it raise. Shift pulses
of ``scan_clk_i`` fall between the ``clk_i`` edges there, so a tester must keep its edges more
than 2 ps away from those of ``clk_i``.

The model also counts, from ``clear_counts``: shift pulses, loads (runs of shift pulses closed by
a capture) with their shortest and longest, capture bursts, and the shortest and longest spacing
of two shift pulses within a load in ``clk_i`` edges. A self-test run that is not aborted must
show ΣT + 1 loads of exactly L shifts (T loads and the final unload), ΣT bursts and, for L > 1,
every shift spacing equal to D.

Each check was seen to fire on a hand-made pin sequence in a scratch bench: a 3 ns pulse, a
stopped edge with ``iso_ack_i`` low, a scan-enable change with no pulse before it, one between
edges and one at a pulse, a pulse S-1 periods after a change, bursts of P+1 and P-1 pulses, and
``iso_req_o`` falling without a CUT reset. Two clean runs (L 3, T 4, P 2, S 2, D 1 and L 2, T 3,
P 4, S 7, D 4) gave no error and the expected counts, and violations made while ``rst_ni`` was
low gave none.

SoC side and tester
~~~~~~~~~~~~~~~~~~~

``ol_lbist_soc_model`` answers both handshakes with delays that the tests can set, and sends a
one-cycle pulse to the CUT model when the CUT reset acknowledge rises, which resets every cell.
``ol_lbist_tester`` drives the tester pins. The self-test tests leave both at their defaults, with
``test_mode_i`` low.

Scan-pin monitor
~~~~~~~~~~~~~~~~

During every self-test run the bench follows the scan pins on its own. At each shift it compares
``chain_si_o`` with the model's pattern (``lbm_chain_in`` aligned once per interval, then
``lbm_ring_step`` and ``lbm_phase_shift``), for runs of up to 2,000,000 chain bits. It compacts
the responses seen at ``chain_so_i`` into one signature per interval, with the lanes and the
static mask of the specification and ``lbm_misr_step``. A run then checks three things apart:
the patterns at the pins, the signatures of the responses at the pins against the model (which
tests the CUT model and the capture timing), and ``ACTUAL`` against the model (which adds the
block's compactor and MISR).

Reference model
---------------

The C reference model (``dv/model/ol_lbist_model.c``) is written from the interface
specification alone, and the testbench calls it through DPI. It builds the CUT by the rule
above with its own three-valued logic, and it models the datapath at the level of datapath
edges: the ring generator, the phase shifter behind the chain-input register, the seed edge,
the chain-output and lane registers, the MISR, and in external mode the header, initialization
and shift phases, the mask codes and the channel register. The constants come from
``dv/model/ol_lbist_model_table.h``, which ``dv/model/ol_lbist_model_table.py`` generates from the
constant table and which fails if the package and the specification's table disagree.

In self-test mode it gives the signature of one interval from its seed and pattern count, which
is all a signature depends on, and from those the verdict and first failing interval of a run.
In external mode it steps one datapath edge at a time with the tester's channel bits and gives
the channel outputs with a don't-care bit for each, so the stream is predicted across headers,
captures and the flush. Its cube encoder solves the decompressor's equations over GF(2) by
Gaussian elimination on bit-packed rows, and fills the free variables from a seed.

``make lbist-model-selftest`` checks the model against results worked by hand and against a
scalar edge-by-edge simulation written in the test itself, at eight sizes with and without
faults. ``make lbist-encode`` measures the encoding target: 10,000 random cubes at 2% care bits
(164 care bits) at 64 chains, 4 channels and 128 cells, from xorshift32 seeded with 1, of which
at least 99% must be encodable. It also prints the share at 1% and 3% and at 32 chains with one
channel and 128 chains with eight, and replays every encodable cube through the model's external
datapath, where each care bit must come out exactly.

The tests configure the model with the run's N, K, L, P, S, D, static mask and CUT seed
(``lbm_configure``), place the same faults in it as in the CUT model, load the interval table
and run the intervals from ``FIRST`` to ``LAST`` (``lbm_run``). The model gives each interval's
signature, whether an X reached it, the verdict and the first failing interval.

Self-test tests
---------------

Every self-test run goes the same way. The test draws the settings from the seed, builds the
CUT, runs the model three times (without faults, with faults, and with the chosen ``EXPECTED``
values), programs ``CFG``, ``RANGE``, the four ``MASK`` words and the table over APB, clears
``IRQ_STATUS``, sets ``IRQ_ENABLE`` (both enables in four runs of five, a random value
otherwise) and writes START. It waits for ``irq_done_o``, or polls ``STATUS`` when done is not
enabled. ``EXPECTED`` of an interval is its fault-free signature in 60% of the intervals, its
faulty signature in 25% and the faulty one with a bit flipped in 15%, so that runs pass and fail
at any interval. After the run the test checks:

- ``STATUS``: ``BUSY`` clear, ``VERDICT``, ``FAIL_VALID`` and ``FAIL_INTERVAL`` as the model
  gives, no refusal and no time-out,
- ``ACTUAL`` of every interval of the run equal to the model's, and of every other interval
  unchanged,
- ``IRQ_STATUS`` with done and with fail exactly for a failing verdict, and both interrupt
  outputs as status AND enable,
- ``CFG`` and the ``MASK`` words read back as written, with the bits of absent chains 0,
- the scan-pin monitor and the CUT model's counts as above, and no pin error,
- at D = 1 with done enabled, the run time within ``T·(L + P + 2S + 2) + L + 64``.

The test then waits for ``PENDING`` to clear before the next run.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Test
     - Runs
     - Covers
   * - ``st_smoke``
     - One fault-free run at the reset configuration (L 128, P 2, S 2, D 1), intervals 0 and 1
       of 3 and 2 patterns
     - bring-up, all three builds
   * - ``st_sweep_len1``, ``_len2``, ``_len3``, ``_len128``
     - Every P from 1 to 4, S of 1 and 7 and D of 1, 2, 4 and 8 at one chain length, 32 runs.
       In three runs of five, one to three faults of one kind drawn from stuck-at-0,
       stuck-at-1, slow-to-rise and slow-to-fall. Random ranges, tables and masks.
     - shift divide, settle, burst length, chain lengths 1, 2, 3 and 128
   * - ``st_fault_sa0``, ``_sa1``, ``_str``, ``_stf``
     - Eight runs of one to four faults of one kind, at L of 1, 2, 3 or 128 and random P, S
       and D (P from 2 for transition faults)
     - each fault kind, verdict and first failing interval
   * - ``st_at_speed``
     - Four transition faults that the model catches at speed and that the model with at-speed
       pulses off leaves at the fault-free signatures, each run at P of 2 to 4 (must fail) and
       again at P = 1 (must pass)
     - launch-on-capture at speed, burst spacing
   * - ``st_x_masked``
     - Six runs with an X source whose cone over P-1 capture pulses (found from the CUT's
       fanout) is masked in ``MASK``, half of them with a fault of another kind as well. The model must
       report no X in any signature.
     - static mask, X blocking
   * - ``st_x_unmasked``
     - An X source on an observed chain (L 3, P 1). The model must see the X in both
       signatures, and the MISR's assertion ``a_lanes_known`` must fire (``expect-error``).
     - the MISR's X assertion
   * - ``st_intervals``
     - Four to six intervals in one run, then each interval alone, then the whole run twice
       more without a reset. Every signature must equal the model's and the first run's.
     - LR-03
   * - ``st_len1``
     - Eight runs with single-cell chains, one of a single interval, at random P, S and D, every
       second one with faults
     - LR-01
   * - ``st_len4096``
     - One run of 4,096-cell chains, two intervals of up to two patterns, two faults
     - longest chain
   * - ``st_key_on``
     - The key-on run: 16 intervals of 640 patterns, L 128, P 2, S 2, D 1, no faults
     - run-time target

Every scan-pin check of the CUT model is active in all of these runs, and the counts are checked
after each of them.

Control tests
~~~~~~~~~~~~~

``ol_lbist_control_tests.svh`` holds the tests of the control paths. Their checks are described
in that file. The CUT model's pin checks run in them as well.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Subject
   * - ``ct_timeout_iso_run``, ``ct_timeout_rst_run``, ``ct_timeout_iso_reset``,
       ``ct_timeout_rst_reset``
     - Isolation and CUT reset time-outs in a run and in the reset sequence
   * - ``ct_timeout_edge``
     - An acknowledge first sampled at edge ``TIMEOUT`` completes the wait, one at
       ``TIMEOUT + 1`` does not
   * - ``ct_abort_iso``, ``_stop``, ``_settle``, ``_load``, ``_burst``, ``_unload``,
       ``_cut_rst``
     - ABORT in each state of a run
   * - ``ct_abort_end``, ``ct_abort_idle``
     - ABORT around the edge at which a run ends, and with no run busy
   * - ``ct_refusals``, ``ct_busy_writes``
     - START refusal codes, and register writes while busy
   * - ``ct_rst_shift``, ``_burst``, ``_iso``, ``_cut_rst``, ``_ext_shift``, ``ct_trst``,
       ``ct_first_access``
     - ``rst_ni`` at each point of a run and of an external load, ``trst_ni``, and the first
       accesses after a reset
   * - ``ct_regs``, ``ct_ext_access``
     - Register access rules over APB and the TAP, ``EXT`` through the TAP only
   * - ``ct_ext_pattern``
     - One encoded external pattern through the tester pins

Corner tests
~~~~~~~~~~~~

``ol_lbist_cov_tests.svh`` holds directed tests of corners that the other tests reach only by
chance or not at all. Most are cases of the table "Where requests meet" of the interface
specification, and each test expects the outcome that table gives.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Subject
   * - ``cov_requests_meet``
     - TAP reads of ``CFG`` among back-to-back APB reads of ``ID``, so that TAP requests arrive
       in setup and in access phases. Then a W1C of ``IRQ_STATUS`` and an ABORT at edges around
       the end of a run. The end is the fall of ``iso_req_o``, which comes a fixed number of
       edges after a CUT reset acknowledge given at a chosen edge, and round 0 measures it. A
       clear at the end edge or before leaves done set, and an ABORT counts only if the run is
       still busy after the edge that follows its access.
   * - ``cov_abort_flush``
     - ABORT from the edge before the last shift of the final unload to two edges after it, so
       that it lands in the flush and in the resume
   * - ``cov_ext_handshakes``
     - An isolation time-out at entry, a CUT reset time-out at exit, and an entry whose
       ``ENABLE`` is cleared while the isolation acknowledge is withheld, which must change
       neither ``STATUS`` nor ``IRQ_STATUS``
   * - ``cov_ext_windows``
     - A window after a load of one datapath edge with ``scan_en_i`` high for just over half a
       period, with ``test_mode_i`` falling zero to two cycles after its burst, so that the exit
       is taken after the burst. Then a protocol break of ``scan_clk_i`` edges at every cycle of
       a window, into which a TAP write that clears ``PROTO_ERR`` is released from Pause-DR.

Run-time target
~~~~~~~~~~~~~~~

The run time is counted in ``clk_i`` cycles from the cycle of the START access phase to the
cycle in which ``irq_done_o`` rises, so it is d - a + 1 for a START access completed at edge a
and ``irq_done_o`` rising at edge d. From this the monitor takes away, for each request of the
run, the edges from the one at which the request rose to the one at which its acknowledge was
first sampled high. The pins are read at each rising edge before any register changes, so a
request read high at edge k first rose at edge k-1. ``st_key_on`` prints the figure as
``run_time cycles=N bound=1392832`` and fails above the bound. Every other run at D = 1 with done
enabled is held to the bound of its own T, L, P and S.

Formal proofs
-------------

Four SymbiYosys jobs in ``dv/formal`` prove the logic BIST's contracts at small sizes, and
``make formal`` runs them with the ``ol_mbist`` jobs. Each property is also written as
concurrent SVA in the same checker, and the checkers are bound into every run of the logic BIST
testbench (``ol_lbist_occ_bind.sv``, ``ol_lbist_seq_bind.sv``, ``ol_lbist_compact_bind.sv``,
listed in ``tb_lbist.f``). The sequencer jobs narrow the package's counter widths at job time,
and their harness refuses to elaborate if the narrowing did not take.

.. list-table::
   :header-rows: 1

   * - Job
     - Size
     - Properties
     - Method
   * - ``ol_lbist_occ``
     - L 1 to 3, D 1 or 2, P 1 to 4, S 1 to 7, with the real clock gate, multiplexer and
       synchronizers on both clocks
     - every burst is exactly P pulses at consecutive ``clk_i`` edges with scan enable low; at
       least S edges (S + 1 after a change by the tester between edges) separate a change of
       ``cut_scan_en_o`` from the next pulse; no shift pulse after the edge that follows an
       abort; the select changes only with the fast gate closed, no pulse at that edge and the
       synchronized ``scan_en_i`` low, or after a reported protocol error; the gates stay
       closed for the edge after a switch to ``scan_clk_i``; the CUT and datapath pulses on the
       ``clk_i`` side are exactly those planned; every high phase of ``cut_clk_o`` and of the
       datapath clock is a whole high phase of its source (formal only, since it needs the
       solver's time step)
     - PDR, unbounded
   * - ``ol_lbist_seq``
     - time-out counters of 4 bits (run time-outs 0 to 15, reset sequence 6), pattern counts of
       2 bits, intervals 0 to 2, against an abstract clock controller that keeps the command
       contract of the design notes, with four-phase acknowledges through the real synchronizers
     - the CUT clock is stopped only while ``iso_req_o`` is high and its acknowledge was seen;
       ``iso_req_o`` falls only after a CUT reset handshake that started with the clock running;
       a request falls only once acknowledged; a wait ends with the time-out verdict by edge
       ``TIMEOUT + 4``, not before ``TIMEOUT + 3``, and only if no acknowledge came at edges 1
       to ``TIMEOUT``
     - PDR, unbounded
   * - ``ol_lbist_seq_loads``
     - as ``ol_lbist_seq``, pattern counts 1 to 3
     - a run that is not aborted gives exactly sum(T) + 1 loads, of which sum(T) are compacted
     - bounded, depth 48, which holds every whole run of up to about five patterns (the shortest
       of three patterns ends at step 41). PDR did not finish within 10 minutes.
   * - ``ol_lbist_compact``
     - full widths, at 64x4, 32x1 and 128x8
     - against a model of the specification's equations: an observed chain bit reaches lane
       ``c mod 32`` one edge after its shift edge and channel ``c mod K`` two edges after it, a
       masked one reaches neither, and the valid and last tags follow
     - k-induction, depth 6

The clock controller's harness assumes the tester rules of the specification: no raise of
``scan_en_i`` before external mode is active, ``scan_en_i`` changes only while ``scan_clk_i`` is
low, at most one rising edge of ``scan_clk_i`` per ``clk_i`` period, no shift after an exit
requested between loads (``m_exit_after_load_start``, ``m_no_load_at_exit``), and no low pulse
of ``scan_en_i`` shorter than four ``clk_i`` edges (``m_low_pulse_seen``). Protocol breaks later
in a window stay free. The last two assumptions were added after the job found two traces that
cut a pulse short without them, and the known-issues list holds that weakness. One planted RTL
change per job was caught: a burst one pulse too long, an abort that does not stop a load, a
time-out one edge late and one extra load per interval, and the compactor job fails on a chain
folded into the wrong lane.

Running the tests
-----------------

``make lbist-test`` runs the list through ``dv/tests/run.py`` on eight cores, with the
simulator's command line from ``tools/tools.mk``. A run by hand gives ``+test=NAME`` and
``+seed=N`` to the same command, with ``-GCHAINS`` and ``-GCHANNELS`` of its build.

The list of 76 runs takes about 25 s of wall-clock time on eight cores, of which ``st_key_on``
takes 16 s and every other run 1 to 6 s.

Coverage
--------

``make coverage`` measures the logic BIST with runs of its own, in the same target as
``ol_mbist`` (see "Coverage" in the verification document), and fails any file of ``rtl/`` under
90% of lines or branches and any missed cover point. ``dv/coverage/run.py`` takes the logic BIST
as a second suite: the list ``dv/coverage/lbist_coverage.list``, ``rtl/ol_lbist.f``, the
top-level testbench ``tb_lbist`` built with ``-GCHAINS`` and ``-GCHANNELS`` from a configuration
written ``CHAINSxCHANNELS``, and the reference model and the CUT in C. The data of both suites
are merged before the figures are taken, so the lines of ``ol_lbist`` that the chain testbench
runs count as well.

The three builds give Verilator the same coverage points, since the parameters change widths
and loop bounds but no line or branch, so we build 64x4 alone, next to the clock controller's
unit testbench. That unit testbench holds ``rst_ni`` low from time zero as the top-level
testbenches do, so it is given to the runner as a further testbench and starts from zeros. With
random initial values its planner ran on random commands until the first clock edge applied the
reset, which counted lines that no run reaches, and half of its seeds failed the settle check
there.

The list holds 16 runs, 15 at 64x4 and one of the unit testbench, each with what it adds to the
runs above it. They were chosen from the whole test list, the corner tests included, as a
smallest set that gives every line, branch and cover point that the whole list gives.
``ct_abort_stop`` runs with seed 214, the seed of its 32x1 line, because its 64x4 seed does not
place the ABORT before STOP is taken. ``st_x_unmasked`` and the known runs are left out. The
suite adds one build of about 200 s and one of about 90 s, which run beside the ``ol_mbist``
builds, and 16 runs of a few seconds each.

Eleven lines of ``ol_lbist_occ``, three of ``ol_lbist_decomp`` and two of ``ol_lbist_seq`` are
excluded in ``dv/coverage/exclusions.tsv``, each with its reason: the default arms of cases that
name every value their register takes, a capture that the sequencer never sends outside stopped
mode (``a_cmd_mode``), and a capture or load that would start with its count already reached,
which needs P or L of 0, values that START refuses. The other unreached lines stay in the
figures. For most we found no legal input either: a command that meets a scan-enable rise it
cannot follow, a resume or an external entry outside the mode the sequencer sends it in, a window
opened while the controller's own scan-enable level is still high, and the isolation wait
entered with its acknowledge still high. The CUT reset wait entered with its acknowledge still
high can be reached by ``rst_ni`` during that handshake and a slow fall of the acknowledge, which
no test does.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``ol_lbist_compact.sv``
     - 31/31, 100%
     - 8/8, 100%
   * - ``ol_lbist_decomp.sv``
     - 57/57, 100%
     - 23/24, 95.8%
   * - ``ol_lbist_misr.sv``
     - 8/8, 100%
     - 6/6, 100%
   * - ``ol_lbist_occ.sv``
     - 123/131, 93.9%
     - 74/78, 94.9%
   * - ``ol_lbist_regs.sv``
     - 139/139, 100%
     - 62/62, 100%
   * - ``ol_lbist_seq.sv``
     - 187/193, 96.9%
     - 84/88, 95.5%
   * - ``ol_clk_gate.sv``
     - 1/1, 100%
     - 4/4, 100%
   * - ``ol_clk_mux.sv``
     - no line
     - 2/2, 100%

``ol_lbist.sv``, ``ol_lbist_pkg.sv`` and ``ol_lbist_table.sv`` hold no statement that Verilator
counts. All 35 cover points of the logic BIST were hit. Verilator counts the eleven copies of
``c_refusal`` in the generate loop of ``ol_lbist_regs`` as one point, so a missed refusal code
would not show there, and ``ct_refusals`` checks every code on its own. The whole ``make
coverage`` passed on the tree of commit ``bfad394`` in 17 min 44 s with ``JOBS=4``, 78 runs and
113 cover points, of which the build of ``tb`` at ``NUM_MEMS`` 16 took 12 min.

Results
-------

The first runs of the self-test list failed at the first shift of every interval. At shift 1 of
an interval with seed s the block drove ``chain_si_o`` with PS(s), and the model took PS(step(s)),
one ring step further. The block followed the register description of the specification (the
seed edge loads PS(seed) into the chain-input register, and the first shift takes it), and the
model has since been changed to agree.

All 29 self-test runs then passed on the RTL of commit ``a0aecaa`` with the model of commit
``0bc2e47``, ``st_x_unmasked`` with ``a_lanes_known`` as its first error.

On the tree of commit ``948df02`` (RTL of ``0021421``, model of ``43f9046``) all 76 runs of the
list passed, the 29 self-test runs and the 47 control runs, in 24 s of wall-clock time on eight
cores. The key-on run took 16 s and printed ``run_time cycles=1372302 bound=1392832``: START at
edge 255, ``irq_done_o`` rising at edge 1,372,563, and 7 cycles of handshake waits. That is 134
cycles per pattern (L + P + 2S) and 142 more, 20,530 cycles inside the bound.

The testbench of commit ``5ef257f`` builds with Verilator 5.052 and ``--timing``, with the
reference model and the CUT in C. With the flags of the coverage build but without coverage the
build took 193 s, and every one of the 54 runs of the 64x4 build in the list passed there,
``st_key_on`` included. Verilator has no X, so an X at ``chain_so_i`` reaches the block as a 1 and
``st_x_unmasked`` passes without the MISR's assertion. A coverage list should leave that run
out. Verilator also stops at the first ``$error`` unless ``+verilator+error+limit`` is raised.
