Olivenite logic BIST interface specification
=============================================

``ol_lbist`` is an at-speed logic BIST controller with scan compression for one core under test
(CUT). The CUT's scan chains sit outside the block behind their usual pins. The block drives the
CUT's clock and scan enable, feeds every chain from a 32-bit ring generator through a phase
shifter, and folds the chain outputs through a space compactor into a 32-bit MISR. The same
datapath serves two modes. In self-test mode, which software starts over APB at key-on, the ring
runs free from programmed seeds and each interval's signature is compared with its expected
value. In external mode, at production test, a tester drives a few scan channels, the ring
becomes a decompressor, and the compactor drives the channel outputs. Both modes capture with
launch-on-capture pulses of the 64 MHz ``clk_i``.

This document gives what is seen at the ports and registers. The design notes of the block
(``doc/lbist_design.rst``) describe how the units share the work.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Legal values
   * - ``CHAINS`` (N)
     - 64
     - 32, 64, 128
   * - ``CHANNELS`` (K)
     - 4
     - 1, 2, 4, 8, dividing N

Elaboration fails with ``ol_lbist: CHAINS must be 32, 64 or 128`` or ``ol_lbist: CHANNELS must
be 1, 2, 4 or 8 and divide CHAINS`` on other values. Chain length L, capture pulses P, scan-enable
settle S and shift divide D are register fields (see Registers).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk_i``
     - 1
     - in
     - 64 MHz clock of the block and of the CUT, also PCLK
   * - ``rst_ni``
     - 1
     - in
     - asynchronous reset of everything but the TAP, also PRESETn
   * - ``tck_i``, ``trst_ni``, ``tms_i``, ``tdi_i``
     - 1 each
     - in
     - JTAG
   * - ``tdo_o``, ``tdo_en_o``
     - 1 each
     - out
     - JTAG data out and its enable
   * - ``strap_i``
     - 2
     - in
     - low bits of the IDCODE part number, one value per TAP on a shared chain
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``,
       ``pprot_i``
     - 1, 1, 1, 12, 32, 4, 3
     - in
     - APB4 request
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - 1, 32, 1
     - out
     - APB4 response
   * - ``irq_done_o``, ``irq_fail_o``
     - 1 each
     - out
     - level interrupts
   * - ``test_mode_i``
     - 1
     - in
     - static DFT mode strap, high when the chip is on a tester
   * - ``scan_clk_i``
     - 1
     - in
     - tester shift clock, up to 32 MHz, asynchronous to ``clk_i``
   * - ``scan_en_i``
     - 1
     - in
     - tester scan enable, changes only while ``scan_clk_i`` is low
   * - ``channel_in_i``
     - K
     - in
     - tester scan channels, sampled at the rising edge of ``scan_clk_i``
   * - ``channel_out_o``
     - K
     - out
     - compacted responses, change just after a rising edge of ``scan_clk_i``
   * - ``cut_clk_o``
     - 1
     - out
     - CUT clock
   * - ``cut_scan_en_o``
     - 1
     - out
     - CUT scan enable, high to shift
   * - ``chain_si_o``
     - N
     - out
     - scan-in of chain c at bit c
   * - ``chain_so_i``
     - N
     - in
     - scan-out of chain c at bit c, the value of the chain's last cell
   * - ``iso_req_o``, ``iso_ack_i``
     - 1 each
     - out, in
     - isolation handshake: the SoC quiesces and clamps the CUT while acknowledged
   * - ``cut_rst_req_o``, ``cut_rst_ack_i``
     - 1 each
     - out, in
     - CUT reset handshake: the SoC resets the CUT while acknowledged

Both handshakes are four-phase. A request rises only while its acknowledge is low, stays high
until the acknowledge is high, and then falls. ``iso_ack_i`` and ``cut_rst_ack_i`` may come from
any clock domain and pass through two-flop synchronizers, as does ``test_mode_i``.

Clocks and resets
-----------------

The registers, the sequencer, the clock controller's fast side and APB run on ``clk_i``. The TAP
runs on ``tck_i``. The shift datapath runs on a gated branch of the test clock, which is
``clk_i`` in self-test mode and ``scan_clk_i`` while the tester shifts in external mode. There
are therefore three modes of the CUT clock:

.. list-table::
   :header-rows: 1

   * - Mode
     - ``cut_clk_o``
     - ``cut_scan_en_o``
   * - functional (out of reset, and whenever no run or external session holds the CUT)
     - every cycle of ``clk_i``
     - low
   * - self-test
     - ``clk_i`` gated: shift pulses, capture bursts, otherwise stopped
     - from the sequencer
   * - external
     - ``scan_clk_i`` gated for shift pulses, ``clk_i`` gated for capture bursts
     - ``scan_en_i`` OR the controller's own level

Every gate holds its enable in a latch that is transparent while its clock is low, so
``cut_clk_o`` never carries a pulse shorter than the high phase of its source. The CUT clock is
stopped only after the isolation handshake has completed, and it runs again before the CUT reset
handshake that ends every run and external session.

``rst_ni`` alone resets every register of the block but the TAP: configuration, table, status,
sequencer, clock controller and datapath. Its release is synchronized to ``clk_i`` and takes
effect at the second rising edge after ``rst_ni`` rises. While it is asserted:

- ``cut_clk_o`` returns to functional mode at the next low phase of ``clk_i``, so no pulse is
  cut,
- the clock multiplexer selects ``clk_i`` at once. A reset asserted in external mode while
  ``scan_clk_i`` is high can shorten that pulse, so the tester must hold ``scan_clk_i`` low
  whenever it asserts ``rst_ni`` in external mode,
- ``cut_scan_en_o``, ``cut_rst_req_o``, ``chain_si_o``, ``channel_out_o`` and both interrupts are
  low, and ``iso_req_o`` is high.

After the release the block runs the reset sequence: it waits for ``iso_ack_i`` (isolation
time-out), raises ``cut_rst_req_o``, waits for ``cut_rst_ack_i`` (CUT reset time-out), and then
lowers ``cut_rst_req_o`` and ``iso_req_o`` in the same cycle. A CUT that held scan data when the
reset came is therefore reset before the system gets it back. The time-outs have their reset
values here. A time-out ends the sequence as described in Handshakes and time-outs.

``trst_ni`` alone resets the TAP only, exactly as for ``ol_mbist`` (Olivenite-MBIST interface
specification, sections "Clocks and resets" and "JTAG"): a register access whose Update-DR has
completed still executes once with the shifted data.

No port accepts a transfer while the logic behind it is in reset. ``pready_o`` is low from the
moment ``rst_ni`` falls until the second rising edge of ``clk_i`` after its release and is high
at every other time. A TAP access started while ``rst_ni`` is asserted does nothing and reports
not-ready with the reset flag. The tester pins are ignored until external mode is entered.

Reset values of the outputs:

.. list-table::
   :header-rows: 1

   * - Output
     - During and right after ``rst_ni``
   * - ``cut_clk_o``
     - ``clk_i`` (functional)
   * - ``cut_scan_en_o``, ``chain_si_o``, ``channel_out_o``
     - 0
   * - ``iso_req_o``
     - 1
   * - ``cut_rst_req_o``
     - 0, rising in the reset sequence
   * - ``irq_done_o``, ``irq_fail_o``
     - 0
   * - ``pready_o``
     - 0 until the second edge after release, then 1
   * - ``prdata_o``, ``pslverr_o``
     - 0
   * - ``tdo_o``, ``tdo_en_o``
     - 0 while ``trst_ni`` is asserted

The shift datapath
------------------

The datapath is a chain of registers that step together at every datapath edge: the ring
generator, the chain-input register, the chain-output register, the lane register and, in
external mode, the channel register and the mask codes. Which edges are datapath edges depends
on the mode and is given in the sections on each mode. The CUT shifts only at shift edges, which
are a subset of the datapath edges. The constants below (ring polynomial, injection stages,
phase-shifter taps and MISR polynomial) are in the constant table at the end of this section.

Ring generator
~~~~~~~~~~~~~~

The ring is 32 bits, ``r[31:0]``. One step maps ``r`` to ``r'``::

    fb     = r[31]
    r'[0]  = fb
    r'[i]  = r[i-1] ^ (RING_POLY[i] & fb)        for i = 1 .. 31

In external mode, after the step, channel ``k`` is XORed into stage ``INJ_K[k]`` of the table for
the build's K: ``r'[INJ_K[k]] ^= channel_in_i[k]``. In self-test mode nothing is injected.

Phase shifter and chain inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The phase shifter gives chain ``c`` the XOR of three ring stages,
``PS(r)[c] = r[PS_TAP[c][0]] ^ r[PS_TAP[c][1]] ^ r[PS_TAP[c][2]]``. A build of N chains uses
table rows 0 to N-1. At every datapath edge the chain-input register loads ``PS(r)`` of the
ring's value before the edge, and ``chain_si_o`` is that register. So at a shift edge, each
chain takes the phase-shifter output of the ring as it stood one datapath edge earlier.

Responses, masks and compactor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At every datapath edge:

- the chain-output register ``co[c]`` loads ``chain_so_i[c]`` if the edge is a shift edge and 0
  otherwise, so it holds the response bit that left chain c at that shift,
- the lane register loads ``lane[j] = XOR over c with c mod 32 = j of (co[c] & obs[c])``, with
  ``co`` and ``obs`` as they stood before the edge,
- in external mode the channel register loads
  ``ch[k] = XOR over j with j mod K = k of lane[j]``, which is the XOR over the chains with
  ``c mod K = k``.

The observe bit ``obs[c]`` is 1 when chain c is observed: its bit of the static mask (``MASK``
registers) is 0 and, in external mode, the active mask code of its channel group selects it.
Channel group k is the N/K chains with ``c mod K = k``, and chain c is entry ``c div K`` of its
group. A group's mask code has ``G + 1`` bits, where ``G = log2(N/K)``: a select flag and a
G-bit chain index. With the flag clear every chain of the group is observed. With it set only
the indexed chain is. In self-test mode the codes are zero, so only the static mask applies.

A response bit therefore reaches the lane register one datapath edge after the shift edge that
sampled it, and the channel register or the MISR two edges after it.

MISR
~~~~

The MISR is 32 bits, ``m[31:0]``, and steps at a datapath edge when the lane register holds a
compacted response, taking the lane register's value before the edge::

    m'[0]  = m[31] ^ lane[0]
    m'[i]  = m[i-1] ^ (MISR_POLY[i] & m[31]) ^ lane[i]      for i = 1 .. 31

Each interval's signature starts from zero (see Self-test runs).

Constant table
~~~~~~~~~~~~~~

.. include:: lbist_table.rst

Self-test runs
--------------

Software writes the interval table (a 32-bit seed, a pattern count T from 1 to 65,535 and an
expected signature per interval), the first and last interval, L, P, S, D and the static mask,
and then writes START. Intervals from FIRST to LAST run in ascending order. A run:

1. raises ``iso_req_o`` and waits for ``iso_ack_i``,
2. stops ``cut_clk_o``, raises ``cut_scan_en_o`` and waits S cycles,
3. runs the intervals, each as T loads, each load followed by a capture, and then one final
   unload,
4. compares each interval's signature with its expected value when the interval's last
   response has entered the MISR, writes it into ``ACTUAL`` and records the first failing
   interval,
5. lowers ``cut_scan_en_o`` at the edge after the last shift pulse of the final unload, gives two
   more datapath edges with no CUT pulse so the last responses reach the MISR (the flush), waits
   until S cycles have passed since scan enable fell, restarts ``cut_clk_o`` in functional mode,
   raises
   ``cut_rst_req_o``, waits for ``cut_rst_ack_i``, lowers ``cut_rst_req_o`` and ``iso_req_o``
   together, and ends the run: ``STATUS`` shows the verdict and ``IRQ_STATUS`` done is set, with
   fail for a fail or time-out verdict.

Loads and seeds
~~~~~~~~~~~~~~~

A load is L shift edges. In self-test mode every datapath edge outside a seed edge, a clear edge
or a flush edge is a shift edge. The ring is loaded from an interval's seed before the first
load of the interval, at a seed edge at which the CUT does not shift: the chain-input register
takes ``PS(seed)`` and the ring takes ``step(seed)``. From then on the ring steps at every shift
edge, across the interval's loads, with no further reload. So at shift k (counted from 0) of
load m (counted from 1) of an interval with seed s, every chain c takes ``PS(step^((m-1)L+k)(s))[c]``, and after
the load cell x of chain c (cell 0 next to scan-in) holds the bit of shift ``k = L-1-x``. A run
therefore never shifts ring state from an earlier interval or an earlier run into a chain, and a
run of one interval alone loads the same patterns as that interval inside a longer run.

Each load shifts out the response of the pattern before it. Response bit j of a load (j from 0)
is the value of cell L-1-j after the capture, so bit 0 is the cell next to scan-out. The first
unload of a run is not compacted, because the CUT's state before the first load is unknown. An
interval's signature covers the unloads of its own T patterns, which are the unloads during its
loads 2 to T and the one during the next interval's first load or the final unload. The final
unload is L more shift edges after the last capture. During it the ring runs on from the last
interval.

Signatures
~~~~~~~~~~

For each interval the MISR starts at zero and steps once per shift edge of each of the
interval's T unloads, T·L steps in all, with the lane word of that shift. In the lane word of
shift j of an unload, lane l is the XOR over the chains with ``c mod 32 = l`` and a static mask
bit of 0 of their response bit j. The value after the last step is the interval's signature.
The intervals of a run thus overlap in time, since the last unload of one is the first load of
the next, and each signature depends only on its own seed, pattern count, the configuration
and the CUT.

An interval fails when its signature differs from ``EXPECTED``. The first failing interval of
the run is recorded in ``STATUS``. ``ACTUAL`` of an interval is written when its signature is
complete, and intervals that were not completed keep their old value.

Shift, capture and scan-enable timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the rules below an edge is a rising edge of ``clk_i``, a pulse at an edge is a rising edge of
``cut_clk_o`` at it, and a signal changes at an edge when it is driven from a register clocked
by it.

- At shift divide D, successive shift pulses of a load are exactly D edges apart.
- ``cut_scan_en_o`` never changes at an edge with a pulse. At the start of a run, around every
  capture and at the normal end of a run it changes at the edge right after a pulse (the last
  functional, shift or capture pulse). Only an abort can lower it later than that.
- At least S full periods of ``clk_i`` separate every change of ``cut_scan_en_o`` from the next
  pulse of any kind, at the start of a run, around every capture and at the end of a run.
- A capture is exactly P pulses at consecutive edges with ``cut_scan_en_o`` low. After the last
  shift pulse of a load at edge e, scan enable falls at edge e+1, the capture pulses are at
  edges e+1+S to e+S+P, scan enable rises at edge e+S+P+1, and the next load's first shift
  pulse is at edge e+2S+P+1 or later.
- Outside reset, ``cut_clk_o`` has no pulse at an edge where it is stopped, and is stopped only
  while ``iso_req_o`` is high and the isolation handshake has completed.

The first capture pulse follows the last shift pulse by S+1 periods, so it launches, and every
later pulse of the burst captures one ``clk_i`` period after the one before it.

Run time
~~~~~~~~

At shift divide 1, a run of T patterns in all takes at most ``T·(L + P + 2S + 2) + L + 64``
cycles of ``clk_i``, measured from the APB access cycle of START to the cycle in which
``irq_done_o`` rises (with done enabled), less the cycles from each request's rise to the edge
at which its acknowledge is first sampled high. For the key-on run of 10,240 patterns of 128-cell
chains in 16 intervals with P = 2 and S = 2 this is 1,392,832 cycles.

External mode
-------------

In external mode the tester owns scan enable, the shift clock and the channels.

Entry and exit
~~~~~~~~~~~~~~

The mode is requested by setting ``EXT.ENABLE``, which only the TAP can write and only while
``test_mode_i`` is high and no self-test run is busy. The block then runs the isolation
handshake, stops ``cut_clk_o`` after a pulse, clears the datapath (ring, chain-input,
chain-output, lane and channel registers and every mask code to zero) and, as soon as
``scan_en_i`` is low, switches the test clock to ``scan_clk_i`` and sets ``EXT.ACTIVE``. The
tester waits for ``EXT.ACTIVE`` before it raises ``scan_en_i``. ``cut_scan_en_o`` stays low
through the entry.

Clearing ``EXT.ENABLE`` over the TAP, or ``test_mode_i`` falling, ends the mode. ``EXT.ENABLE``
clears whenever the synchronized ``test_mode_i`` is low. The exit waits
until ``scan_en_i`` is low and no capture window is running: a request made while the tester
shifts takes effect in the next capture window, after that window's burst. A request made
while ``scan_en_i`` is low outside a window is taken at once, so the tester gives no further
edge of ``scan_clk_i`` after it until ``EXT.ACTIVE`` reads clear. The block sees ``scan_en_i``
through a synchronizer, and a load started within three cycles of such a request could
otherwise meet the switch of the test clock. The block then
switches the test clock back to ``clk_i``, lowers ``cut_scan_en_o`` if it is high and waits S
cycles, restarts the functional clock, runs the CUT reset handshake and lowers ``iso_req_o``,
and clears ``EXT.ACTIVE``. The datapath registers, ``chain_si_o`` among them, keep their last
values after the exit until the next clear edge of a run or an entry. An isolation time-out at
entry clears ``EXT.ENABLE`` and leaves the
block in functional mode with the time-out verdict.

Load phases
~~~~~~~~~~~

A datapath edge in external mode is a rising edge of ``scan_clk_i`` while ``scan_en_i`` is high,
after ``EXT.ACTIVE`` is set and outside a capture window. A load is a sequence of datapath edges
in three phases, counted from the first datapath edge after entry or after a capture window:

.. list-table::
   :header-rows: 1

   * - Phase
     - Edges
     - At each edge
   * - header
     - ``H = 1 + log2(N/K)`` (5 at the defaults)
     - channel k shifts into the shadow code of group k (first the select flag, then the index
       from its most significant bit), the ring is cleared, the CUT holds
   * - initialization
     - ``I = 32/K`` (8 at the defaults)
     - the ring steps with injection, the CUT holds
   * - shift
     - L
     - the ring steps with injection, the CUT shifts (one ``cut_clk_o`` pulse), at the first
       shift edge the shadow codes become the active codes

The chain-input, chain-output, lane and channel registers step at every datapath edge of every
phase as given above. An edge after the last shift edge starts the header of a new load without
a capture. At shift k of a load (k from 0), chain c takes ``PS(R_(I+k-1))[c]``, where ``R_t`` is the ring
after t steps from the cleared state, which holds the channel bits of edges 0 to t-1 of the
initialization and shift phases. The last shift takes ``R_(I+L-2)``, so the channel bits of the
last two shift edges reach no chain. A load takes ``H + I + L`` cycles of ``scan_clk_i``.

Channel output stream
~~~~~~~~~~~~~~~~~~~~~

The stream is defined by the count of datapath edges, across all phases and loads. Let
``so[c](n)`` be ``chain_so_i[c]`` sampled at datapath edge n if n is a shift edge and 0 if it is
not. After datapath edge n+2, until edge n+3, ``channel_out_o[k]`` is the XOR over the chains
with ``c mod K = k`` of ``obs[c](n+1) & so[c](n)``, where ``obs[c](n+1)`` uses the mask codes
active just before edge n+1. The tester strobes ``channel_out_o`` before the next rising edge of
``scan_clk_i``.

Response bit j of a load, sampled at its shift edge j, leaves ``channel_out_o`` after shift edge
j+2 and is compacted under the mask code loaded in this load's header. Bits L-2 and L-1 leave
during the first two header edges of the next load. After the last pattern the tester gives two
more datapath edges (a flush) so that the last two bits leave. The registers hold across a
capture window, so a bit in flight when ``scan_en_i`` falls leaves at the datapath edge that
follows the window. Before the first two datapath edges after entry the channel outputs are
zero.

Capture and the tester protocol
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every fall of ``scan_en_i`` while ``EXT.ACTIVE`` is set starts a capture window. The tester gives
at least one datapath edge between two windows. The tester ends a load by lowering ``scan_en_i``
while ``scan_clk_i`` is low after its last rising edge, and keeps both low for the window.
``cut_scan_en_o`` falls with ``scan_en_i`` when ``scan_en_i`` has been high for at least four
cycles of ``clk_i``. After a shorter raise the block's own level, which falls only once the raise
has been synchronized, is still high, and ``cut_scan_en_o`` falls at an edge of ``clk_i`` at most
three cycles after ``scan_en_i``. The settle counts from that fall. The block synchronizes the fall into ``clk_i`` (two flops, up to three cycles),
switches the test clock to ``clk_i`` (one cycle), gives S cycles of settle, exactly P capture
pulses of ``clk_i`` at consecutive edges, raises its own scan-enable level at the edge after the
last pulse, which holds ``cut_scan_en_o`` high, gives S more cycles and switches back to
``scan_clk_i`` (one cycle). The window therefore lasts at most ``2S + P + 5`` cycles of
``clk_i`` from the fall of ``scan_en_i``: 23 cycles (359 ns) at S = 7 and P = 4, which is 12
periods of a 32 MHz ``scan_clk_i``. A tester that waits 12 periods at 32 MHz (375 ns) meets every
setting. It then raises ``scan_en_i`` and gives the next load's edges. The controller's level
falls once the raised ``scan_en_i`` has been synchronized, so ``cut_scan_en_o`` stays high.

A burst once started always completes. A tester that raises ``scan_en_i`` or gives a rising
edge of ``scan_clk_i`` inside the window breaks the protocol. The burst still completes with
exactly P pulses, no shortened pulse reaches ``cut_clk_o``, the switch back waits for the end of
the window, and the sticky flag ``EXT.PROTO_ERR`` is set. The pattern's responses are void, and
the tester clears the flag over the TAP before it goes on. An edge of ``scan_clk_i`` inside the
window never reaches the datapath or the CUT. These promises and the check hold for an event
from the third edge of ``clk_i`` after the fall of ``scan_en_i`` to the switch back. An event in
the first two cycles cannot be told from the tester's last legal edge: it may go unflagged, and
a ``scan_clk_i`` pulse given after ``scan_en_i`` rose again there can be cut short by the switch
of the test clock. ``PROTO_ERR`` stays set
through an exit and a new entry, until the TAP clears it or ``rst_ni`` comes.

Handshakes and time-outs
------------------------

Every wait for an acknowledge to rise has a time-out: ``ISO_TIMEOUT`` for ``iso_ack_i``, and
``RST_TIMEOUT`` for ``cut_rst_ack_i``. Let edge 0 be the edge at which the request rises. The
wait completes if the acknowledge input is sampled high at an edge k with
``1 <= k <= TIMEOUT``. An acknowledge first sampled high at edge ``TIMEOUT`` therefore still
completes it. If the input is low at every such edge, the wait times out. A time-out ends the
run (or the reset sequence, an external-mode entry or exit) at once with the time-out verdict, sets
``STATUS.ISO_TIMEOUT`` or ``STATUS.RST_TIMEOUT``, and sets done and fail in ``IRQ_STATUS``. The
request stays high, and the rest of the sequence finishes in the background when the
acknowledge comes: after an isolation time-out in a run or at entry the block lowers
``iso_req_o``, since the CUT clock was never stopped, and after a CUT reset time-out it lowers
``cut_rst_req_o`` and ``iso_req_o`` together. The acknowledges then have to fall.

``STATUS.PENDING`` is high while a handshake is unfinished outside a busy run: during the reset
sequence, after a time-out, and after a run or an external session until both acknowledges are
sampled low. START is refused with its own code while it is high. No time-out applies to the
falling acknowledges.

Abort
-----

ABORT is accepted at any point of a busy run, and a run ends with the aborted verdict unless a
time-out gives it the time-out verdict. A burst in progress completes. A load in progress stops
at once: if the ABORT access completes at edge a, no shift pulse comes at edge a+2 or later. If the CUT clock had been stopped, ``cut_scan_en_o`` falls
(if high), S cycles pass, the functional clock restarts and the CUT reset handshake runs before
``iso_req_o`` falls. If the abort comes while the run still waits for ``iso_ack_i``, the wait
goes on (with its time-out), and ``iso_req_o`` falls as soon as the acknowledge is sampled,
with no CUT reset. During the CUT reset handshake an abort only changes the verdict. ABORT with
no run busy does nothing. An abort never changes a signature already written to ``ACTUAL``, and a signature that
completes after the abort is still written and compared, so an aborted run can report a first
failing interval. An abort between an interval's last shift and its flush may or may not write
that interval's signature.

Registers
---------

Register access from APB and from the TAP reaches the same register file with the same rules.
One access executes per cycle. An APB access executes in its access phase, and a TAP access in
the cycle after it is presented if no APB access executes then, so a TAP access waits at most
one cycle. All registers are 32 bits and word aligned. Unlisted addresses, writes to read-only
registers and refused writes complete with ``pslverr_o`` high (error flag on the TAP) and change
nothing. ``pstrb_i`` selects the bytes written in read-write registers, and a write to ``CTRL``
or ``EXT`` with ``pstrb_i`` other than ``0xF`` is refused. ``pprot_i`` is ignored. The APB slave
answers with no wait state outside reset.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x4C420101``
     - [31:16] block identifier ``0x4C42``, [15:8] major version, [7:0] minor version (1.1)
   * - 0x004
     - ``CTRL``
     - WO
     - 0
     - [0] START, [1] ABORT
   * - 0x008
     - ``STATUS``
     - RO
     - 0 (``PENDING`` is 1 during the reset sequence)
     - [0] ``BUSY``, [1] ``PENDING``, [6:4] ``VERDICT``, [8] ``FAIL_VALID``, [15:12]
       ``FAIL_INTERVAL``, [19:16] ``REFUSAL``, [20] ``ISO_TIMEOUT``, [21] ``RST_TIMEOUT``
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] done, [1] fail
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [1:0] enables, same layout
   * - 0x014
     - ``EXT``
     - TAP write, read
     - 0
     - [0] ``ENABLE`` (RW), [1] ``ACTIVE`` (RO), [2] ``PROTO_ERR`` (W1C), [3] ``TEST_MODE`` (RO,
       synchronized ``test_mode_i``)
   * - 0x018
     - ``CFG``
     - RW, busy
     - ``0x0122_0080``
     - [12:0] L, chain length, [18:16] P, capture pulses, [22:20] S, scan-enable settle,
       [27:24] D, shift divide
   * - 0x01C
     - ``RANGE``
     - RW, busy
     - 0
     - [3:0] ``FIRST``, [11:8] ``LAST`` interval
   * - 0x020
     - ``ISO_TIMEOUT``
     - RW, busy
     - ``0x10000``
     - [23:0] cycles
   * - 0x024
     - ``RST_TIMEOUT``
     - RW, busy
     - ``0x10000``
     - [23:0] cycles
   * - 0x030 + 4w
     - ``MASK0`` to ``MASK3``
     - RW, busy
     - 0
     - bit b masks chain 32w+b (1 = not observed). Bits of chains at or above N read 0 and
       ignore writes, and so do whole words above N/32-1.
   * - 0x100 + 16i
     - ``SEED[i]``
     - RW, busy
     - 0
     - interval i seed, i from 0 to 15
   * - 0x104 + 16i
     - ``COUNT[i]``
     - RW, busy
     - 0
     - [15:0] pattern count T
   * - 0x108 + 16i
     - ``EXPECTED[i]``
     - RW, busy
     - 0
     - expected signature
   * - 0x10C + 16i
     - ``ACTUAL[i]``
     - RO
     - 0
     - signature of the interval's last completed run

"RW, busy" registers refuse writes while ``STATUS.BUSY`` is high. ``CTRL``, ``IRQ_STATUS``,
``IRQ_ENABLE`` and ``EXT`` stay writable. Unused bits read 0.

A ``MASK`` or ``CFG`` write takes effect at once. In external mode the tester writes them only
while ``scan_clk_i`` is stopped, because the mask and the chain length feed the datapath on that
clock.

``EXT`` refuses every APB write. A TAP write that sets ``ENABLE`` while ``test_mode_i`` is low
(as synchronized) or while ``STATUS.BUSY`` is high is refused and changes nothing, including
``PROTO_ERR``. A TAP write with ``ENABLE`` clear requests the exit described under External
mode. Writing 1 to bit 2 clears ``PROTO_ERR``. If the protocol check sets the flag in the cycle
a write clears it, the flag stays set.

START and its refusals
~~~~~~~~~~~~~~~~~~~~~~

A write to ``CTRL`` with START set either starts a run or is refused. ``CTRL`` writes never
complete with ``pslverr_o`` (except for ``pstrb_i``), and ``STATUS.REFUSAL`` shows the result of
the most recent write with START set: 0 when it started a run, otherwise the lowest code that
applies. A refused START changes nothing else.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
   * - 1
     - a run is busy
   * - 2
     - ``EXT.ENABLE`` or ``EXT.ACTIVE`` is set
   * - 3
     - ``STATUS.PENDING`` is set
   * - 4
     - START and ABORT in the same write
   * - 5
     - L is 0 or above 4,096
   * - 6
     - P is 0 or above 4
   * - 7
     - S is 0
   * - 8
     - D is not 1, 2, 4 or 8
   * - 9
     - ``FIRST`` is above ``LAST``
   * - 10
     - an interval from ``FIRST`` to ``LAST`` has a pattern count of 0
   * - 11
     - an interval from ``FIRST`` to ``LAST`` has a seed of 0

An accepted START sets ``STATUS.BUSY`` from the next cycle, clears ``VERDICT``, ``FAIL_VALID``,
``FAIL_INTERVAL`` and both time-out bits, and leaves ``ACTUAL`` of the intervals until each is
written. ABORT in the same write as START acts as ABORT alone (on a busy run) and the START is
refused with code 4, or code 1 if a run is busy.

``VERDICT`` is 0 (none), 1 (pass), 2 (fail), 3 (aborted) or 4 (handshake time-out). A run ends
at the edge at which ``BUSY`` falls, which sets ``VERDICT`` and done. For a run that completes
its handshakes this is the edge at which ``iso_req_o`` falls. A time-out ends the run, the reset
sequence or an external-mode entry no later than edge ``TIMEOUT + 4`` of its wait.

Interrupts
~~~~~~~~~~

Each interrupt output is its ``IRQ_STATUS`` bit AND its ``IRQ_ENABLE`` bit. Done is set when a
run ends with any verdict and when the reset sequence, an external-mode entry or an exit's CUT
reset handshake times out. Fail
is set with done when the verdict is fail or time-out. If an event sets a bit in the cycle a
write clears it, the bit stays set.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - START and ABORT in one write
     - ABORT acts alone, START is refused (code 4, or 1 on a busy run)
   * - ABORT during a capture window, in its settle or its burst
     - the burst completes with P pulses, no further load starts, the run ends aborted
   * - ABORT during a load
     - no shift pulse from the second edge after the ABORT access on, the run ends aborted
   * - ABORT whose access completes at edge a, for a run that ends at edge a+1 or earlier
     - the run's own verdict stands, the abort finds no run. A run still busy after edge a+1
       ends aborted
   * - an acknowledge first sampled at edge ``TIMEOUT``
     - the wait completes, no time-out
   * - a table or configuration write in the access after an accepted START
     - refused, since ``BUSY`` is already high
   * - a table or configuration write in the same cycle as START
     - cannot happen, one access executes per cycle
   * - an APB and a TAP access presented in the same cycle
     - the APB access executes first, the TAP access in the next cycle
   * - a TAP write setting ``EXT.ENABLE`` while a run is busy
     - refused with the error flag
   * - a protocol error and a ``PROTO_ERR`` clear in one cycle
     - the flag stays set
   * - an interrupt event and its W1C in one cycle
     - the bit stays set
   * - ``rst_ni`` in mid-shift of an external load with ``scan_clk_i`` low
     - no short pulse, the datapath is cleared, ``EXT.ENABLE`` and ``EXT.ACTIVE`` clear, the
       reset sequence runs the CUT reset handshake
   * - ``test_mode_i`` falling in external mode
     - an exit, taken in the next capture window

JTAG
----

The TAP is the one of ``ol_mbist``, with the same instructions, access word and timing
(Olivenite-MBIST interface specification, section "JTAG"). Its IDCODE is
``{version 0x1, part 0xB16 followed by 2'b00 and strap_i, manufacturer 11'h000, 1}``. On the
chip it joins the four ``ol_mbist`` TAPs on one chain, with a strap value of its own.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
   * - self-test run time at shift divide 1, START to done without the handshake waits
     - at most ``T·(L + P + 2S + 2) + L + 64`` cycles, 1,392,832 for the key-on run
   * - external load
     - ``H + I + L`` cycles of ``scan_clk_i``, plus a flush of two after the last pattern
   * - capture window in external mode
     - at most ``2S + P + 5`` cycles of ``clk_i``, within 12 periods of a 32 MHz
       ``scan_clk_i``
   * - encoding
     - at least 99% of 10,000 random cubes at fixed seeds (64 chains of 128 cells, 2% of the
       cells specified) are encodable
   * - clocks
     - 64 MHz ``clk_i``, 32 MHz ``scan_clk_i``, 16 MHz ``tck_i`` at the slow corner of IHP SG13G2
