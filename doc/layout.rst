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

The wrapper ``bhm_top`` is not laid out, and the whole design (575,229 cells
in synthesis) has not been laid out in one piece. ``make pnr-bhm_pc`` lays out
one pseudo channel whole at the default sizes (16 banks, queue depth 64), so
that the paths between its queue, scheduler, tracker, cache, refresh engine,
deadline queue and PHY port are timed with their real registers. Only its own
ports take the unit budgets below. The other paths between units are covered
by those budgets, except for chains through more than one unit.

``make pnr-bhm_pc`` passes on the RTL in the tree, with the settings in the
repository, and its routed netlist was proved equal to that RTL. The table
gives that run and the six before it. The current and the sixth run had
``PNR_CORES`` at 3 on a shared machine of 8 cores, with the reset timed. The
current run met recovery with +108.8 ps at WC and +522.5 ps at BC and removal
with +167.1 ps at WC and +106.9 ps at BC (the sixth +172.4, +566.7, +186.6
and +109.7 ps). Its run time is counted to the report check, and the proof
was run again on its own after a change that only moved the tracker's
simulation checks out of synthesis, and passed. The five before had
``PNR_CORES`` at 2, the first on a
shared machine of 8 cores and the others on one of 6, and were run while the
reset was under a false path. The fifth run shared the machine with other
layouts and test runs, which shows in its run time. The run time is the wall
time of the target from synthesis to the end of the proof, or to the failed
check.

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
     - 244,434 / 370,479
     - 365,527
     - 70,678
     - +67.9
     - +74.5
     - +498.1
     - +10.6
     - 0, 0
     - proved
     - 17:18
   * - sixth
     - 244,882 / 368,361
     - 363,416
     - 70,633
     - +42.4
     - +85.4
     - +508.3
     - +17.2
     - 0, 0
     - proved
     - 16:31
   * - fifth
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
The worst setup path at WC then had +87.9 ps in the fourth run. The fifth
run follows the decoded commands in flight, the scheduler's own command
registers and the shortened paths of the queue, the cache, the deadline
queue, the PHY port, the power sequencer and the refresh engine, and has
+51.6 ps. The sixth run adds the refresh engine's urgency to ``ref_due_o``
straight from the engine's balance compare, the hold for a parity recovery in
its owed-count check, and the timed reset, and has +42.4 ps. The current run
adds the tracker's hold of a REFpb that a later REFpb's busy can extend, and
has +67.9 ps.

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
   * - data inputs, ``rst_ni`` included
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

The reset ``rst_ni`` is asserted asynchronously and released by a flop of the
system on the clock edge, so it has the delays of a data input, 1,500 ps at
most and 150 ps at least. Its release is checked at the reset pin of every
flop that has one, for recovery against the maximum delay and for removal
against the minimum, at WC and at BC. The paths from the reset through the
ready gates of the AXI splitters and the write buffer to ``s_axi_awready_o``,
``s_axi_arready_o`` and ``s_axi_wready_o`` take the 35 % of a path through the
unit, and those that go on into the FIFOs behind the ready take the 40 % of an
input path. The reset has no timing exception at any stage, and the same file
constrains synthesis, the flow and the final reports.

Synthesis does not buffer the reset net. The flow reads an input port without
a driving cell as driving its net without delay, so until the net is buffered
it costs no slack and steers no repair. The flow builds a buffer tree for it
in timing-driven global placement (187 buffers of at most 65 loads in the host
port), and the repair after the clock tree, the repair after global routing
and the final reports time that tree. Hold repair meets removal as it meets
hold at the other inputs. In the host port, whose clock tree reaches the flops
330 to 400 ps after the edge, it put seven hold buffers at the root of the
reset tree.

The whole design is only synthesized (``make synth SYNTH_TOP=bhm_top``), with
``syn/bhm.sdc``. It gives every input but the temperature code, the reset
included, a maximum delay of 30 % of the period and a minimum delay of 0. In
that netlist ``rst_ni`` drives 54,956 pins without a buffer, and the estimate
takes the port to be driven through one input buffer. The estimate therefore
times the logic behind the reset, such as the ready gates (+424.5 ps at
``s_axi_wready_o``) and the host port's paths through them into its wait-line
count (+254.5 ps), but not the tree that the net needs. Every figure of the
estimate that starts at the reset leaves out the delay of that tree, which was
698 ps at WC in the host port's layout for 5,424 loads, hold buffers included.
Removal is not checked, because synthesis has no clock tree. That the release
reaches every flop within one cycle is shown unit by unit by the layouts,
within each unit's budget, and not for the design as a whole. On the RTL of
release 1.1, synthesis with the reset timed gave 575,996 cells and an estimate
that met the clock with 18 ps to spare, against 576,198 cells and 29 ps with
the reset untimed, and its latest path ran from the queue's valid bits into
the scheduler's stage 1. On the RTL of the tree it gives 575,229 cells and
16 ps, and the latest path runs inside the scheduler from its decoded column
command in flight into its command register. No latest path starts at the
reset.

The temperature code ``temp_rate_i`` enters through its own synchronizer and
is not timed. Synthesis for layout aims 100 ps short of the clock, and repair
in the flow keeps 20 ps of setup and hold margin, except that the whole pseudo
channel keeps 120 ps of setup margin (see Units), and the host port keeps 50
ps in repair and 60 ps in its second hold repair (see Results). In a run of
the host port with its AW burst queue at 20 ps in the second hold repair, hold
buffers on the AXI input nets, which feed both the AR burst decode and flops
straight from the port, left that decode 16.4 ps short of the clock. The
scheduler is synthesized at a higher effort than the other units, which took
82 ps off its worst path in the synthesis estimate. Hold repair in the flow
stops at a fifth of the instance count, so ``pnr/repair_hold.tcl`` repairs
hold once more after the clock tree with a limit of 60 %, and with the setup
margin of the pseudo channel or the host port where it applies. Units with
wide ports take a pin on every routing track, and units with macros are placed
at 30 % core utilization with a halo of 2 µm around each macro.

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
unrouted signal nets, and writes the worst endpoint of each path group and
every failing endpoint for setup and hold at each corner. Recovery and
removal at the reset pins form the group ``asynchronous`` in these reports,
and are also written apart for each corner. ``scripts/pnr_check.py`` reads
these reports and the router's metrics, and fails on a missing report or
figure, an unrouted net, a DRC violation of the router, or a negative setup,
hold, recovery or removal slack at either corner. It takes the worst slack
over all path groups, because the asynchronous group is listed before the
clock's. A reset that is left untimed gives no recovery figure and fails the
check. ``make pnr`` then proves the routed netlist (``6_final.v``) equal to
the RTL of the unit with the equivalence checker, at the same parameters, on
three threads and within an hour. Only a proof passes.

Results
=======

The table gives the last run of each unit with the settings in ``pnr/``.
Every row was measured with the reset timed, by ``make pnr-NAME`` with
``PNR_CORES`` at 2 on a shared machine of 8 cores, two units at a time. The
rows of ``bhm_init``, ``bhm_power``, ``bhm_refresh`` and ``bhm_timing`` were
taken on the RTL of the tree, and the others on commit 918d803, whose RTL of
those units is the same. The tracker was laid out before its simulation
checks were moved out of synthesis, and its routed netlist was then proved
equal to the RTL of the tree on its own. Each of these runs went through to the end of its proof. Cells are the
placed standard cells without fill, including tap cells, buffers and hold
buffers. Slacks are in picoseconds, and the total negative slack was 0
wherever the worst slack is positive. The setup and hold columns give the
worst slack of every check, recovery and removal included, and the second
table gives recovery and removal alone. The run time is the wall time of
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
     - +390.1
     - +63.4
     - +673.0
     - +20.7
     - 0, 0
     - proved
     - 0:30
   * - ``bhm_init``
     - 623 / 1,511
     - 289
     - +527.5
     - +55.9
     - +748.9
     - +20.6
     - 0, 0
     - proved
     - 0:24
   * - ``bhm_scrub``
     - 805 / 1,578
     - 356
     - +332.7
     - +30.6
     - +655.7
     - +17.9
     - 0, 0
     - proved
     - 0:33
   * - ``bhm_power``
     - 1,200 / 1,822
     - 505
     - +333.3
     - +25.4
     - +651.2
     - +19.5
     - 0, 0
     - proved
     - 0:26
   * - ``bhm_retention``
     - 2,391 / 10,980 and 4 macros
     - 48,055
     - +64.8
     - +51.6
     - +436.4
     - +19.9
     - 0, 0
     - proved
     - 0:39
   * - ``bhm_refresh``
     - 2,978 / 5,489
     - 1,053
     - +55.4
     - +26.5
     - +263.8
     - +15.6
     - 0, 0
     - proved
     - 0:34
   * - ``bhm_errlog``
     - 5,464 / 8,849
     - 1,993
     - +517.2
     - +35.1
     - +744.3
     - +17.8
     - 0, 0
     - proved
     - 0:41
   * - ``bhm_regs``
     - 6,445 / 14,814
     - 2,425
     - +59.4
     - +29.4
     - +256.2
     - +16.1
     - 0, 0
     - proved
     - 0:40
   * - ``bhm_timing``
     - 13,460 / 17,735
     - 4,382
     - +254.2
     - +35.8
     - +608.5
     - +12.9
     - 0, 0
     - proved
     - 0:59, to the check
   * - ``bhm_dlq``
     - 18,390 / 26,417
     - 5,582
     - +213.0
     - +57.1
     - +582.7
     - +19.9
     - 0, 0
     - proved
     - 0:56
   * - ``bhm_txq``
     - 23,048 / 35,408
     - 7,666
     - +138.9
     - +38.0
     - +537.0
     - +10.3
     - 0, 0
     - proved
     - 1:12
   * - ``bhm_sched``
     - 22,858 / 34,580
     - 6,944
     - +61.5
     - +30.4
     - +508.6
     - +19.8
     - 0, 0
     - proved
     - 2:43
   * - ``bhm_host_port``
     - 34,256 / 68,058 and 18 macros
     - 33,474
     - +122.4
     - +39.9
     - +497.0
     - +18.3
     - 0, 0
     - proved
     - 2:27
   * - ``bhm_phy_port``
     - 27,996 / 49,277
     - 9,103
     - +88.8
     - +39.0
     - +506.6
     - +7.7
     - 0, 0
     - proved
     - 1:15
   * - ``bhm_rob``
     - 37,934 / 72,976 and 8 macros
     - 26,787
     - +149.1
     - +52.0
     - +576.0
     - +17.9
     - 0, 0
     - proved
     - 2:33
   * - ``bhm_cbc``
     - 46,026 / 67,518
     - 14,439
     - +133.2
     - +41.2
     - +516.2
     - +12.5
     - 0, 0
     - proved
     - 2:27

Every one of the sixteen layouts passes every check on the RTL it was run
on, and each was run on the RTL of its unit in the tree, with the reset
timed. They meet recovery and removal at both corners:

.. list-table::
   :header-rows: 1

   * - Layout
     - WC recovery
     - BC recovery
     - WC removal
     - BC removal
   * - ``bhm_temp_filter``
     - +953.5
     - +955.3
     - +63.4
     - +80.1
   * - ``bhm_init``
     - +862.6
     - +914.0
     - +58.5
     - +75.4
   * - ``bhm_power``
     - +954.7
     - +955.6
     - +34.8
     - +66.5
   * - ``bhm_refresh``
     - +849.5
     - +902.1
     - +40.2
     - +67.8
   * - ``bhm_timing``
     - +749.5
     - +866.3
     - +48.1
     - +60.4
   * - ``bhm_scrub``
     - +935.3
     - +941.9
     - +34.4
     - +65.0
   * - ``bhm_retention``
     - +407.7
     - +691.5
     - +203.4
     - +150.3
   * - ``bhm_errlog``
     - +917.4
     - +940.9
     - +64.8
     - +71.2
   * - ``bhm_regs``
     - +706.8
     - +844.9
     - +47.3
     - +60.8
   * - ``bhm_dlq``
     - +652.2
     - +828.8
     - +139.3
     - +103.9
   * - ``bhm_txq``
     - +653.5
     - +825.0
     - +54.0
     - +64.1
   * - ``bhm_sched``
     - +623.8
     - +812.3
     - +46.4
     - +54.0
   * - ``bhm_host_port``
     - +537.9
     - +772.9
     - +90.4
     - +70.2
   * - ``bhm_phy_port``
     - +696.1
     - +848.5
     - +49.8
     - +58.0
   * - ``bhm_rob``
     - +426.2
     - +702.5
     - +76.2
     - +89.6
   * - ``bhm_cbc``
     - +794.2
     - +888.7
     - +46.1
     - +55.5

In the host port's layout the paths from ``rst_ni`` through the ready gates
have +249.9 ps at WC to ``s_axi_awready_o``, +376.7 ps to
``s_axi_arready_o`` and +346.7 ps to ``s_axi_wready_o``, and at least
+199.8 ps of hold at BC. The reset's paths on into the AW burst FIFO have
+155.3 ps at WC.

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
after global routing. With the reset timed, synthesis gave 79 cells more,
and the layout has +122.4 ps at WC, with a channel's outgoing request
register as the worst endpoint.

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
200 ps. Its outputs keep at least 131 ps. With the reset timed it has
64.8 ps, on the path from ``busy_timeout_i`` into the controller's busy
count.
