======
Layout
======

The design is laid out unit by unit on the ASAP7 platform of
OpenROAD-flow-scripts. Each unit is synthesized alone at the slow corner, and
the flow takes that netlist from floorplan to routing, fill and the final
report. ``make pnr`` runs every unit in turn, and ``make pnr-NAME`` runs one
(for example ``make pnr-bhm_retention``). Both run outside CI. The results of a
unit are in ``build/pnr/NAME``.

Units
=====

Every unit of ``rtl/`` is in exactly one layout. Shared building blocks
(``bhm_fifo``, ``bhm_rr_arb``, ``bhm_ram_1r1w``, ``bhm_ram_sp``, ``bhm_sync``
and the packages) are laid out in every unit that instantiates them. The
scheduler, the transaction queue and the check-burst cache pass 40,000 cells
at the default sizes, so they are laid out at 8 banks, 13 row bits and a queue
depth of 32.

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

The wrappers ``bhm_pc`` and ``bhm_top`` hold the connections between units and
a few gates of their own. They are not laid out.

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
     - 20 % (500 ps)
     - 80 % from the port to a register
   * - configuration outputs of the register block (``cfg*_o``)
     - 85 % (2,125 ps)
     - 15 % from its register to the port
   * - a path from an input straight to an output
     - by ``set_max_delay``
     - 35 % (875 ps)

A path from a register of one unit to a register of another therefore uses at
most 40 % of the period on each side and leaves 20 % (500 ps) for the wires
between the units. A configuration port is driven straight from a flop of the
register block, which must reach its port by 15 % of the period, so the
receiving unit sees it by 20 %. A path that passes through a unit from port to
port (a ready that steers a valid, or a configuration field that steers a
request) is given 35 % of the period. The unit budgets do not cover a chain
of three units through such a path, and only the assembled design can time
it.

The reset ``rst_ni`` is not buffered by synthesis, so it is not timed
(``set_false_path``). The temperature code ``temp_rate_i`` enters through its
own synchronizer and is not timed either. Synthesis for layout aims 100 ps
short of the clock, and repair in the flow keeps 20 ps of setup and hold
margin. Hold repair in the flow stops at a fifth of the instance count, so
``pnr/repair_hold.tcl`` repairs hold once more after the clock tree with a
limit of 60 %. Units with wide ports take a pin on every routing track.

Checks
======

After the final report, ``pnr/unit_report.tcl`` counts the routed and
unrouted signal nets, and writes the worst endpoint and every failing one for
setup and hold at each corner. ``scripts/pnr_check.py`` reads these reports
and the router's metrics, and fails on a missing report or figure, an
unrouted net, a DRC violation of the router, or a negative slack at either
corner. ``make pnr`` then proves the routed netlist (``6_final.v``) equal to
the RTL of the unit with the equivalence checker, at the same parameters.
Only a proof passes.

Results
=======

The table gives the last run of each unit with the settings in ``pnr/``.
Cells are the placed standard cells without fill, including tap cells,
buffers and hold buffers. Slacks are in picoseconds, and the total negative
slack was 0 wherever the worst slack is positive.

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
     - Check
   * - ``bhm_temp_filter``
     - 120 / 242
     - 101
     - +391.3
     - +101.4
     - +673.6
     - +20.4
     - 0, 0
     - proved
     - pass
   * - ``bhm_scrub``
     - 815 / 1,593
     - 357
     - +321.4
     - +35.1
     - +652.8
     - +17.9
     - 0, 0
     - proved
     - pass
   * - ``bhm_init``
     - 559 / 1,372
     - 257
     - +379.5
     - +101.9
     - +682.0
     - +21.3
     - 0, 0
     - proved
     - pass
   * - ``bhm_power``
     - 1,190 / 1,829
     - 502
     - +271.7
     - +36.8
     - +624.9
     - +19.8
     - 0, 0
     - proved
     - pass
   * - ``bhm_errlog``
     - 5,497 / 8,910
     - 1,998
     - +545.7
     - +33.8
     - +752.5
     - +14.0
     - 0, 0
     - proved
     - pass
   * - ``bhm_timing``
     - 13,274 / 17,470
     - 4,256
     - +222.0
     - +38.6
     - +585.3
     - +9.0
     - 0, 0
     - proved
     - pass
   * - ``bhm_dlq``
     - 17,765 / 25,705
     - 5,442
     - +159.6
     - +42.3
     - +557.5
     - +19.1
     - 0, 0
     - proved
     - pass
   * - ``bhm_phy_port``
     - 27,995 / 49,812
     - 9,166
     - +99.4
     - +38.5
     - +509.9
     - +10.1
     - 0, 0
     - not ended after 6 minutes
     - timing and routing pass
   * - ``bhm_retention``
     - 2,389 / 10,949 and 4 macros
     - 48,051
     - +90.0
     - +83.4
     - +474.6
     - +19.6
     - 0, 0
     - proved
     - pass
   * - ``bhm_refresh``
     - 3,027 / 5,105
     - 1,066
     - +6.7
     - +26.8
     - +172.2
     - -19.8 (total -2,214.8)
     - 0, 0
     - proved
     - fails on hold
   * - ``bhm_regs``
     - 6,440 / 13,202
     - 2,422
     - +4.8
     - +32.3
     - +160.6
     - -22.1 (total -9,632.1)
     - 0, 0
     - proved
     - fails on hold

The proof of ``bhm_phy_port`` had not ended when these figures were taken,
so that layout is not yet shown equal to its RTL.

In ``bhm_refresh`` and ``bhm_regs`` every failing hold endpoint is an output,
and in ``bhm_regs`` every one is a configuration output (``cfg*_o``). Such an
output must leave the unit within 15 % of the period and hold until 150 ps,
and hold repair stopped short of the minimum at BC, because the padding would
break setup at WC.

The other units were not laid out with these settings in the time
available: ``bhm_host_port``, ``bhm_rob``,
``bhm_txq``, ``bhm_sched`` and ``bhm_cbc``. Under an earlier budget, which gave
port-to-port paths 10 to 20 % of the period, the synthesis estimate missed
the clock for ``bhm_host_port`` (from ``cfg_map_i`` to
``rob_alloc_decerr_o``) and ``bhm_sched`` (from ``wr_ok_i`` to ``col_issue_o``),
all port-to-port paths. At the reduced sizes ``bhm_cbc`` still has 46,530
cells.
