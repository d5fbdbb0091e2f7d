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

The check-burst cache still has 46,699 cells at these sizes. Its 16 entries
are fixed by the package, and each holds a check burst of 32 bytes with a
valid, a dirty and a write-back bit and a 3-bit skip count per byte, which
makes 7,168 of its 8,634 registers. The queue depth only sets how many queue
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

The wrapper ``bhm_top`` is not laid out, and the whole design (576,198 cells
in synthesis) has not been laid out in one piece. ``make pnr-bhm_pc`` lays out
one pseudo channel whole at the default sizes (16 banks, queue depth 64), so
that the paths between its queue, scheduler, tracker, cache, refresh engine,
deadline queue and PHY port are timed with their real registers. Only its own
ports take the unit budgets below. The other paths between units are covered
by those budgets, except for chains through more than one unit.

``make pnr-bhm_pc`` passes on the RTL in the tree, with the settings in the
repository, and its routed netlist was proved equal to that RTL. The table
gives that run and the four before it, all with ``PNR_CORES`` at 2 and with
the same constraints, the first on a shared machine of 8 cores and the others
on one of 6. The current run shared the machine with other layouts and test
runs, which shows in its run time. The run time is the wall time of the
target from synthesis to the end of the proof, or to the failed check.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells (synthesis / layout)
     - Routed nets
     - Die area (µm²)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Router DRC, unrouted nets
     - Equivalence
     - Run time (min:s)
   * - current
     - 244,364 / 362,564
     - 357,620
     - 70,557
     - +51.6
     - +60.7
     - +509.7
     - +12.9
     - 0, 0
     - proved
     - 46:09
   * - fourth
     - 240,321 / 352,907
     - 347,743
     - 68,729
     - +87.9
     - +52.5
     - +489.5
     - +14.9
     - 0, 0
     - proved
     - 16:46
   * - third
     - 241,451 / 364,321
     - 359,144
     - 68,933
     - -29.9
     - +84.9
     - +422.1
     - +17.7
     - 0, 0
     - proved
     - 22:22, without the proof
   * - second
     - 241,321 / 358,474
     - 353,306
     - 68,778
     - +28.5
     - +64.4
     - +487.0
     - +13.7
     - 0, 0
     - proved
     - 19:51
   * - first
     - 238,724 / 358,201
     - 353,051
     - 68,294
     - -428.1
     - +55.0
     - +234.1
     - +15.6
     - 0, 0
     - not run
     - about 25:00, without a proof

In the third run the worst path starts at the input ``refresh_enable_i``
and runs through the refresh engine's request and the scheduler's row pick
into bit 23 of the scheduler's command register (-29.9 ps). Bits 10, 22 and 7
of that register miss by 16.3, 15.8 and 0.4 ps, bit 2 of the tracker's
``limit_hit`` register by 12.7 ps, and the outputs ``ref_status_o[86]`` and
``ref_status_o[84]`` by 10.1 and 9.9 ps. That run followed a change to the refresh engine's balance and round
registers, which none of these endpoints reaches. Synthesis gave 130 cells
more than in the second run, and the layout 5,847 more. The RTL of the second
run laid out again on the same machine gave its figures exactly, so the flow
repeats a run, and the miss follows from the changed netlist. For the current
run the refresh enable (the end of initialization, which never falls again
before a reset) is registered inside ``bhm_pc``, so the refresh engine starts
a cycle later and the port no longer reaches the command register in one
cycle. The repair passes of this layout keep 120 ps of setup slack (below).
The worst setup path at WC then had +87.9 ps in the fourth run. The current
run follows the decoded commands in flight, the scheduler's own command
registers and the shortened paths of the queue, the cache, the deadline
queue, the PHY port, the power sequencer and the refresh engine, and has
+51.6 ps.

In the first run the outputs ``ref_due_o`` (-428.1 ps) and ``ref_urgent_o``
(-249.5 ps) were driven from the refresh engine's urgent request, whose path
starts at a queue entry and runs through the engine's per-bank summaries of
queued hits. The urgent request is now registered in ``bhm_pc`` before it
leaves, and the two outputs have +182.9 ps and +390.0 ps. The other 93
endpoints that missed, by up to 36 ps, did not run between registers, as this
section said before. Every one started at an input port of the pseudo channel:
78 at ``scrub_ins_req_i`` into queue entries through the insert mux, 5 at
``self_refresh_i``, 4 at ``dev_busy_i``, 3 at ``sched_enable_i``, 2 at
``wdb_rd_data_i`` and 1 at ``refresh_enable_i``. Most of them carried 290 to
440 ps of hold buffers, and the worst 790 ps. The clock tree of the pseudo
channel has about 340 ps of insertion delay at WC, and an input is taken to
change 150 ps after the edge, so hold repair pads every input path, at the
input pin and at the register. Hold repair on global routes padded these paths
until the setup margin of 20 ps was reached. On these paths, the global route
estimate of the routed netlist was up to 57 ps faster than its extracted
wires. The repair passes of this layout therefore kept 80 ps of setup slack in
the second and third runs, and keep 120 ps since the third run, whose worst
path came out 110 ps slower than repair saw it, while the other units keep
20 ps. In the second run the worst setup path at WC started at ``wdb_rd_data_i`` (+28.5 ps into the PHY port's dependency
check), and 9 endpoints had less than 60 ps.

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
margin, except that the whole pseudo channel keeps 120 ps of setup margin
(see Units), and the host port keeps 50 ps in repair and 60 ps in its second
hold repair (see Results). In a run of the host port with its AW burst queue
at 20 ps in the second hold repair, hold buffers on the AXI input nets, which
feed both the AR burst decode and flops straight from the port, left that
decode 16.4 ps short of the clock. The scheduler is synthesized at a higher effort than the other
units, which took 82 ps off its worst path in the synthesis estimate. Hold
repair in the flow stops at a fifth of the instance count, so
``pnr/repair_hold.tcl`` repairs hold once more after the clock tree with a
limit of 60 %, and with the setup margin of the pseudo channel or the host
port where it applies. Units with wide ports take a pin on every routing track, and
units with macros are placed at 30 % core utilization with a halo of 2 µm
around each macro.

The eight register files of ``bhm_rob`` are placed by
``pnr/bhm_rob_macros.tcl``, in two columns of four at the sides of the core
with their pins facing inward and on M4 tracks. Where the placer arranged
them itself, at halos of 2, 4 and 10 µm, the router left 326, 779 and 1,087
spacing faults and shorts on M4 at the pins of some of them, and at 2 µm the
final report stopped on the shorts, because no parasitics could be
extracted. The right column's pins lie on its left edge, which is placed on
an M5 track. A run with that edge between two M5 tracks, where a smaller
netlist had moved the core's edge, left 1,437 faults, 1,379 of them at those
pins.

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

The table gives the last run of each unit with the settings in ``pnr/``.
The rows of ``bhm_temp_filter``, ``bhm_scrub``, ``bhm_retention``,
``bhm_errlog`` and ``bhm_regs`` were measured on one tree (commit 9f3fa41),
one unit at a time, by ``make pnr-NAME`` with ``PNR_CORES`` at 2 on a shared
machine of 6 cores. The row of ``bhm_init`` was taken the same way after the
change to its done flag, with ``PNR_CORES`` at 1. The other rows were
measured the same way on the RTL of their units in the tree, while the
machine was heavily loaded, which shows in the run times. Each of these runs
went through to the end of its proof. Cells are the placed standard cells
without fill, including tap cells, buffers and hold buffers. Slacks are in
picoseconds, and the total negative slack was 0 wherever the worst slack is
positive. The run time is the wall time of ``make pnr-NAME`` from synthesis
to the end of the proof, and it changed with the load of the machine.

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
     - 0:25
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
     - 0:28
   * - ``bhm_power``
     - 1,206 / 1,836
     - 506
     - +338.6
     - +25.0
     - +659.8
     - +18.1
     - 0, 0
     - proved
     - 1:52
   * - ``bhm_retention``
     - 2,391 / 10,829 and 4 macros
     - 48,055
     - +92.1
     - +51.7
     - +435.2
     - +19.8
     - 0, 0
     - proved
     - 1:03
   * - ``bhm_refresh``
     - 2,964 / 5,349
     - 1,049
     - +48.2
     - +24.7
     - +258.6
     - +16.2
     - 0, 0
     - proved
     - 2:47
   * - ``bhm_errlog``
     - 5,464 / 8,866
     - 1,993
     - +538.4
     - +36.1
     - +749.2
     - +16.3
     - 0, 0
     - proved
     - 0:51
   * - ``bhm_regs``
     - 6,442 / 14,983
     - 2,424
     - +51.6
     - +29.6
     - +250.1
     - +16.9
     - 0, 0
     - proved
     - 0:59
   * - ``bhm_timing``
     - 13,211 / 17,518
     - 4,313
     - +245.0
     - +36.8
     - +593.5
     - +11.7
     - 0, 0
     - proved
     - 1:17
   * - ``bhm_dlq``
     - 18,390 / 26,357
     - 5,582
     - +229.1
     - +62.9
     - +589.2
     - +19.1
     - 0, 0
     - proved
     - 5:33
   * - ``bhm_txq``
     - 23,048 / 35,088
     - 7,666
     - +115.3
     - +33.8
     - +538.7
     - +12.7
     - 0, 0
     - proved
     - 2:11
   * - ``bhm_sched``
     - 22,858 / 34,286
     - 6,944
     - +52.1
     - +27.3
     - +495.2
     - +18.3
     - 0, 0
     - proved
     - 8:57
   * - ``bhm_host_port``
     - 34,177 / 74,368 and 18 macros
     - 33,454
     - +13.4
     - +56.1
     - +480.5
     - +18.4
     - 0, 0
     - proved
     - 9:52
   * - ``bhm_phy_port``
     - 27,580 / 48,506
     - 9,056
     - +84.9
     - +44.2
     - +472.8
     - +9.6
     - 0, 0
     - proved
     - 7:20
   * - ``bhm_rob``
     - 37,934 / 72,682 and 8 macros
     - 26,787
     - +165.4
     - +51.7
     - +568.2
     - +18.1
     - 0, 0
     - proved
     - 9:35
   * - ``bhm_cbc``
     - 46,026 / 67,637
     - 14,439
     - +155.1
     - +41.3
     - +509.1
     - +11.8
     - 0, 0
     - proved
     - 5:58

Every one of the sixteen layouts passes every check on the RTL it was run
on, and each was run on the RTL of its unit in the tree.

The reorder buffer's layout lost 76 ps of WC setup to the new head flag taken
off the pick (+49.3 ps against +125.1 ps), and won it back when the
round-robin arbiter took its next mask from the prefix of its pick instead
of from the grant (+165.4 ps). A first form of the head flag looked the tail
match up under the index of each of the three write sources. It left 689
router DRC violations after five rounds, most of them spacing and shorts on
M4, so it was not kept. The form in the tree takes the match under the
one-hot vector of the written line instead.

The host port's row was taken after the AW burst queue and the registered
line count were added. Its clock tree reaches the flops 330 to 400 ps after
the edge, which counts against every output path. With 20 ps of repair
margin the layout missed WC setup by 25.7 ps at ``rob_alloc_valid_o``, on
the path from the AR splitter's burst FIFO through the address map and the
read room of the line's channel, and by 23.4 ps at the write buffer's lowest
free slot. At 80 ps of margin the same RTL was still 3.2 ps short on that
path after global routing. The splitter now holds the line address in one
register, which takes the FIFO's read mux and the burst select off the map,
and the path no longer shows among the worst. At 80 ps of margin that RTL
left a write-buffer output 22.4 ps short after global routing, where
repair was taken back, and at 50 ps it passed with the write buffer's
strobe flags as the worst endpoint. The two runs at 80 ps were stopped
after global routing.

``bhm_sched`` meets setup at WC because its commands leave it from the
command register (``doc/microarchitecture.rst``, Command register). Before
the register, with the column pick driving ``col_issue_o`` from the age
compare and the command mux, it missed setup at WC by 114.9 ps on a path that
arrived 1,065 ps after the edge where 950 ps are allowed, after registering
the other sources of the bank mask, the bank of the waiting bursts and the
activation hold had taken the miss from 178.2 ps.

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
