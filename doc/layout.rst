======
Layout
======

The design is laid out unit by unit on the ASAP7 platform of
OpenROAD-flow-scripts. Each unit is synthesized alone at the slow corner, and
the flow takes that netlist from floorplan to routing, fill and the final
report. ``make pnr`` runs every unit in turn, and ``make pnr-NAME`` runs one
(for example ``make pnr-bhm_retention``). Both run outside CI, and
``make -k pnr`` goes on past a unit that fails. The results of a unit are in
``build/pnr/NAME``.

Units
=====

Every unit of ``rtl/`` is in exactly one layout. Shared building blocks
(``bhm_fifo``, ``bhm_rr_arb``, ``bhm_ram_1r1w``, ``bhm_ram_sp``, ``bhm_sync``
and the packages) are laid out in every unit that instantiates them. The
scheduler, the transaction queue and the check-burst cache pass 40,000 cells
at the default sizes, so they are laid out at 8 banks, 13 row bits and a queue
depth of 32, the smallest sizes the design allows.

The check-burst cache still has 45,227 cells at these sizes. Its 16 entries
are fixed by the package, and each holds a check burst of 32 bytes with a
valid, a dirty and a write-back bit and a 3-bit skip count per byte, which
makes 7,168 of its 8,653 registers. The queue depth only sets how many queue
entries keep a cache index (40 at a depth of 32), so no size parameter makes
the cache smaller, and it is laid out as it is.

.. list-table::
   :header-rows: 1

   * - Layout
     - Units inside
     - Sizes
     - Macros
   * - ``bhm_host_port``
     - ``bhm_axi_split``, ``bhm_addr_map``, ``bhm_wdb``, ``bhm_bresp``
     - default
     - 18 ``fakeregfile_64x64``
   * - ``bhm_rob``
     - ``bhm_rob_wr``
     - default
     - 8 ``fakeregfile_128x64``
   * - ``bhm_regs``
     - ``bhm_regs_map``, ``bhm_regs_status``, ``bhm_regs_ecc``
     - default
     -
   * - ``bhm_retention``
     - ``bhm_sb_rx``, ``bhm_wrt``, ``bhm_ret_ctrl``, ``bhm_sweep_timer``
     - default
     - 4 ``fakeram7_2048x39``
   * - ``bhm_scrub``, ``bhm_errlog``, ``bhm_init``, ``bhm_power``,
       ``bhm_temp_filter``
     - none besides shared blocks
     - default
     -
   * - ``bhm_timing``
     - ``bhm_timing_timer``
     - default
     -
   * - ``bhm_refresh``, ``bhm_dlq``
     - none
     - default
     -
   * - ``bhm_phy_port``
     - ``bhm_replay``, ``bhm_rd_return``
     - default
     -
   * - ``bhm_txq``
     - ``bhm_age_matrix``
     - reduced
     -
   * - ``bhm_sched``
     - ``bhm_sched_stage1``
     - reduced
     -
   * - ``bhm_cbc``
     - none
     - reduced
     -

The wrapper ``bhm_top`` is not laid out, and the whole design (560,128 cells
in synthesis) has not been laid out in one piece. ``make pnr-bhm_pc`` lays out
one pseudo channel whole at the default sizes (16 banks, queue depth 64), so
that the paths between its queue, scheduler, tracker, cache, refresh engine,
deadline queue and PHY port are timed with their real registers. Only its own
ports take the unit budgets below. The other paths between units are covered
by those budgets, except for chains through more than one unit.

The one run of ``make pnr-bhm_pc`` (``PNR_CORES`` at 2, about 25 minutes)
routed all 353,051 nets of 358,201 placed cells on a die of 68,294 µm² with no
router DRC violation, and met hold at WC (+55.0 ps) and BC (+15.6 ps) and
setup at BC (+234.1 ps). It missed setup at WC by 428.1 ps (total -1,928.5
ps). The two worst paths run from a queue entry through the refresh engine's
urgent request to the outputs ``ref_due_o`` (-428.1 ps) and ``ref_urgent_o``
(-249.5 ps), which have 30 % of the period at those ports. Among the other
paths that miss, the worst run between registers of the PHY port, the refresh
engine, the tracker, the queue and the scheduler and miss by 20 to 36 ps.
The target stops at the failed check, so the routed netlist was not proved
equal to its RTL. None of these paths was reworked.

Constraints
===========

Every unit takes ``pnr/bhm_unit.sdc``: one clock ``clk`` on ``clk_i`` with a
period of 2,500 ps and 50 ps of uncertainty. Setup is checked at the WC corner
(slow libraries) and hold at both WC and BC (fast libraries). Every port has a
maximum and a minimum delay, and both are budgets that add up across a
boundary. An output must hold its value until 150 ps after the clock edge
(a minimum output delay of -100 ps plus the 50 ps of hold uncertainty), and an
input is taken to change no earlier than 150 ps after the edge. This stands
for the clock tree of the sending unit, which the receiving unit does not
see. Without it, hold repair at BC padded the inputs of ``bhm_retention`` by
the whole clock latency of the unit, and the padding broke setup at WC.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay
     - Time left inside the unit
   * - data inputs
     - 60 % (1,500 ps)
     - 40 % from the port to a register
   * - data outputs
     - 60 % (1,500 ps)
     - 40 % from a register to the port
   * - configuration inputs (``cfg*_i``)
     - 25 % (625 ps)
     - 75 % from the port to a register
   * - configuration outputs (``cfg*_o``)
     - 80 % (2,000 ps)
     - 20 % from a register to the port
   * - a path from an input straight to an output
     - by ``set_max_delay``
     - 35 % (875 ps)

A path from a register of one unit to a register of another therefore uses at
most 40 % of the period on each side and leaves 20 % (500 ps) for the wires
between the units. A configuration port is driven straight from a flop, in
the register block or in the refresh engine (``cfg_timing_o``). It must reach
its port by 20 % of the period, and the receiving unit takes it to arrive by
25 %, which leaves 5 % for the wires. A path that passes through a unit from
port to port (a ready that steers a valid, or a configuration field that
steers a request) is given 35 % of the period. The unit budgets do not cover
a chain of three units through such a path, and only the assembled design
can time it.

The configuration outputs had 15 % of the period before, which could not be
met together with the hold budget. The delay from a flop to its port at WC is
about 2.2 times that at BC, so an output padded to hold until 150 ps at BC
arrives near 340 ps at WC, while 15 % less the uncertainty leaves 325 ps.
Hold repair stopped about 20 ps short at BC in ``bhm_refresh`` and
``bhm_regs``, because more padding would have broken setup at WC. At 20 %
the same output has 450 ps at WC.

The reset ``rst_ni`` is not buffered by synthesis, so it is not timed
(``set_false_path``). The temperature code ``temp_rate_i`` enters through its
own synchronizer and is not timed either. Synthesis for layout aims 100 ps
short of the clock, and repair in the flow keeps 20 ps of setup and hold
margin. The scheduler is synthesized at a higher effort than the other
units, which took 82 ps off its worst path in the synthesis estimate. Hold
repair in the flow stops at a fifth of the instance count, so
``pnr/repair_hold.tcl`` repairs hold once more after the clock tree with a
limit of 60 %. Units with wide ports take a pin on every routing track, and
units with macros are placed at 30 % core utilization with a halo of 2 µm
around each macro.

The eight register files of ``bhm_rob`` are placed by
``pnr/bhm_rob_macros.tcl``, in two columns of four at the sides of the core
with their pins facing inward and on M4 tracks. Where the placer arranged
them itself, at halos of 2, 4 and 10 µm, the router left 326, 779 and 1,087
spacing faults and shorts on M4 at the pins of some of them, and at 2 µm the
final report stopped on the shorts, because no parasitics could be
extracted.

Checks
======

After the final report, ``pnr/unit_report.tcl`` counts the routed and
unrouted signal nets, and writes the worst endpoint and every failing one for
setup and hold at each corner. ``scripts/pnr_check.py`` reads these reports
and the router's metrics, and fails on a missing report or figure, an
unrouted net, a DRC violation of the router, or a negative slack at either
corner. ``make pnr`` then proves the routed netlist (``6_final.v``) equal to
the RTL of the unit with the equivalence checker, at the same parameters, on
three threads and within an hour. Only a proof passes.

Results
=======

The table gives the last run of each unit with the settings in ``pnr/``, on
RTL that has not changed since, except that the deadline queue's lowest-bit
search has since moved into a package function of the same logic. Every figure in a row was measured by
``make pnr-NAME`` of that unit on a shared machine of 8 cores, with
``PNR_CORES`` at 1 for the initialization sequencer, the refresh engine and
the register block, at 2 for the retention unit and the reorder buffer, and at
3 for the others. The rows of the initialization sequencer, the host port and
the reorder buffer were taken again after the changes to the done flag, the
insert register and the new head flag, on a shared machine of 6 cores with
``PNR_CORES`` at 1, 2 and 2. Where that target stopped
at a failed check, the proof was run by ``make pnr-equiv-NAME``. Cells are the
placed standard cells without fill, including tap cells, buffers and hold
buffers. Slacks are in picoseconds, and the total negative slack was 0
wherever the worst slack is positive. The run time is the wall time of
``make pnr-NAME`` from synthesis to the end of the proof, and it changed with
the load of the machine.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells (synthesis / layout)
     - Die area (µm²)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Router DRC, unrouted nets
     - Equivalence
     - Run time (min:s)
   * - ``bhm_temp_filter``
     - 120 / 242
     - 101
     - +391.3
     - +101.4
     - +673.6
     - +20.4
     - 0, 0
     - proved
     - 0:52
   * - ``bhm_init``
     - 531 / 1,362
     - 256
     - +532.6
     - +90.9
     - +753.7
     - +20.0
     - 0, 0
     - proved
     - 0:54
   * - ``bhm_scrub``
     - 805 / 1,581
     - 356
     - +318.4
     - +27.7
     - +646.2
     - +18.2
     - 0, 0
     - proved
     - 0:57
   * - ``bhm_power``
     - 1,192 / 1,818
     - 503
     - +246.2
     - +25.9
     - +608.7
     - +18.1
     - 0, 0
     - proved
     - 1:01
   * - ``bhm_retention``
     - 2,391 / 10,829 and 4 macros
     - 48,055
     - +92.1
     - +51.7
     - +435.2
     - +19.8
     - 0, 0
     - proved
     - 3:05
   * - ``bhm_refresh``
     - 2,946 / 5,427
     - 1,047
     - +51.6
     - +26.5
     - +258.5
     - +16.3
     - 0, 0
     - proved
     - 1:58
   * - ``bhm_errlog``
     - 5,464 / 8,866
     - 1,993
     - +538.4
     - +36.1
     - +749.2
     - +16.3
     - 0, 0
     - proved
     - 1:11
   * - ``bhm_regs``
     - 6,442 / 14,983
     - 2,424
     - +51.6
     - +29.6
     - +250.1
     - +16.9
     - 0, 0
     - proved
     - 3:54
   * - ``bhm_timing``
     - 13,286 / 17,452
     - 4,263
     - +198.1
     - +42.4
     - +595.0
     - +8.3
     - 0, 0
     - proved
     - 2:26
   * - ``bhm_dlq``
     - 18,492 / 26,566
     - 5,595
     - +194.3
     - +52.8
     - +572.0
     - +17.9
     - 0, 0
     - proved
     - 2:50
   * - ``bhm_txq``
     - 21,666 / 33,610
     - 7,126
     - +100.4
     - +30.6
     - +530.9
     - +14.4
     - 0, 0
     - proved
     - 4:29
   * - ``bhm_sched``
     - not recorded / 33,131
     - 6,656
     - +38.7
     - +32.1
     - +503.0
     - +18.8
     - 0, 0
     - proved
     - under 2 min
   * - ``bhm_host_port``
     - 30,350 / 63,612 and 18 macros
     - 31,455
     - +41.2
     - +33.1
     - +465.8
     - +17.6
     - 0, 0
     - proved
     - 2:20
   * - ``bhm_phy_port``
     - 28,342 / 49,901
     - 9,203
     - +90.7
     - +39.2
     - +486.8
     - +9.4
     - 0, 0
     - proved
     - 3:45
   * - ``bhm_rob``
     - 38,203 / 73,785 and 8 macros
     - 26,813
     - +49.3
     - +75.2
     - +536.2
     - +18.8
     - 0, 0
     - proved
     - 6:28
   * - ``bhm_cbc``
     - 45,227 / 66,263
     - 14,300
     - +184.2
     - +38.2
     - +529.0
     - +14.8
     - 0, 0
     - proved
     - 7:15

Every one of the sixteen layouts passes every check on the RTL it was run
on. The layouts of the tracker, the refresh engine, the power unit, the
deadline queue, the queue, the check-burst cache and the PHY port were taken
before the scheduler's command register and the insert paths per pseudo
channel changed those units, and were not run again.

The reorder buffer's layout lost 76 ps of WC setup to the new head flag taken
off the pick (+49.3 ps against +125.1 ps). The same logic before its four
copies of the flag were marked to keep gave +74.5 ps. A first form of that
flag looked the tail match up under the index of each of the three write
sources. It left 689 router DRC violations after five rounds, most of them
spacing and shorts on M4, so it was not kept. The form in the tree takes the
match under the one-hot vector of the written line instead.

``bhm_sched`` met setup at WC with 38.7 ps to spare once its commands left it
from the command register (``doc/microarchitecture.rst``, Command register),
with 33,131 cells placed on a die of 6,656 µm², and ``make pnr-equiv-bhm_sched``
proved the routed netlist equal to its RTL. The run took less than two
minutes with ``PNR_CORES`` at 3. Before the register, with the column pick
driving ``col_issue_o`` from the age compare and the command mux, it missed
setup at WC by 114.9 ps on a path that arrived 1,065 ps after the edge where
950 ps are allowed, after registering the other sources of the bank mask,
the bank of the waiting bursts and the activation hold had taken the miss
from 178.2 ps.

``bhm_retention`` missed setup at WC by 8.9 ps on the path from the write
tracker's pointer through the table-length compare into ``dlq_push_valid_o``.
Its clock tree also reaches the four RAMs and launched that path 287 ps after
the edge. A die at 40 % utilization, a netlist synthesized at a higher effort,
sink clusters of at most 20 µm in the clock tree, and the RAMs placed by hand
in two pairs missed by 29 to 111 ps and are not kept. The end-of-table flag
is now registered with the pointer, and the clear of the cause counts selects
behind their adders. The unit then met setup at WC with 92.1 ps to spare, on
the path from ``dlq_missed_i`` into a cause count, with a clock tree of about
200 ps. Its outputs keep at least 131 ps.
