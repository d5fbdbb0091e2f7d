=========
Test plan
=========

Every test is listed in ``dv/tests.txt`` and run by ``make test``. A unit test
drives one unit against its own model. A top-level test drives ``bhm_top``
through the AXI4 and APB4 models, with a device model behind each pseudo
channel that checks every timing rule, parity, retention and the data path,
and a scoreboard that checks every transaction against the memory model. Most
top-level runs start from a random two-state state of the design.

The device model can fail the parity of a command cycle, as a flipped row or
column record or as a bare report: at a chosen cycle, on the *n*-th command of
a kind (counted from the call or from the cycle after the next clear pulse), or
at random with a given rate. It ignores the failing cycle and every later one
until the clear pulse, and a command beside the pulse. The testbench drives
``phy_upd_req_i``, answers ``ctl_upd_req_o`` after a programmable delay, and
checks every update window: it opens with no command whose parity report is
still due, no read burst outstanding and no write burst on the pins, no
command is issued inside it, a PHY window closes within four cycles of the
request falling and lasts at most UPD_WINDOW.MAX cycles, and a controller
window ends only after the acknowledgement has risen and fallen or at the
maximum. Every clear pulse after the one of initialization must follow a
parity report.

Unit tests
==========

.. list-table::
   :header-rows: 1

   * - Tests
     - Unit
     - Checks
   * - ``unit_host_port_*``
     - host port
     - every burst type and size, narrow and unaligned beats, the map with XOR
       folding, holes and out-of-range lines, write-buffer contents, B order,
       backpressure on every channel, full write buffer, reads flowing while W
       is withheld (copy engine), reset under traffic
   * - ``unit_rob_*``
     - reorder buffer and RAM wrapper
     - random completion order, many IDs, one ID at full rate (DR-13), both
       pseudo channels delivering in one cycle with R backpressure (DR-1),
       DECERR and poison lines, full buffer, reset; masked writes and the
       registered read of each RAM shape
   * - ``unit_sched_*``
     - queue, scheduler and tracker
     - every chosen command against an independent timing checker, same-line
       order with reads in flight, forwarding sources, a column command in
       every cycle of a stream, rows opened ahead, watermarks and batches, page
       closing, the age cap, a starving miss and a precharge on a bank with
       queued hits (DR-2), at four parameter sets
   * - ``unit_refresh_*``
     - tracker, refresh engine, temperature filter
     - readiness against a reference model of every timing rule each cycle,
       including tRTW and power commands; both refresh modes at 1X, 2X and 4X,
       postponement and pull-in at their limits, a rise to 4X with refreshes
       owed, steering under a stream, busy extension and time-out, shadow
       commit, filter stability
   * - ``unit_phy_port_*``
     - PHY port and read return
     - parity of every record, write data aligned with its WR, slot release,
       read return with forwarded and device bursts, credits, counters, stale
       read data after a reset
   * - ``unit_init_*``
     - initialization
     - parity-clear pulse, PDX and SRX before the sequence, default and
       programmed sequences, handshakes with random readiness, reset in
       mid-sequence
   * - ``unit_regs_*``
     - registers
     - reset values, every writable field with random strobes, read-only and
       unmapped addresses, interrupts, the commit, the header's offsets
   * - ``unit_dev_model_*``
     - device model
     - every timing and state rule is flagged when broken and only then,
       parity behaviour, retention at ACT, at REF and at the end

Top-level tests
===============

.. list-table::
   :header-rows: 1

   * - Tests
     - Checks
   * - ``top_smoke``, ``top_bursts``, ``top_narrow``
     - single accesses, every burst type and length, narrow and unaligned
       transfers with partial strobes
   * - ``top_errors``, ``top_exclusive``
     - DECERR on holes and out-of-range lines for reads and writes, exclusive
       accesses performed and answered OKAY
   * - ``top_random*``, ``top_backpressure``
     - mixed traffic from many IDs with random gaps and backpressure, at
       several parameter sets
   * - ``top_rob_full``, ``top_wdb_full``, ``top_wdb_fill``
     - 128 reads outstanding with R held, a full write buffer
   * - ``top_copy_engine``
     - AW, then AR, then W only from the returned R data (RC-2)
   * - ``top_line_race``, ``top_read_after_b``
     - racing reads and writes to one line are atomic, a read after B sees the
       write
   * - ``top_reset_traffic``
     - reset in mid-traffic and an access in the first cycle after it
   * - ``top_reset_self_refresh``, ``top_reset_power_down``
     - reset with the device in self-refresh or power-down and rows open
       (RC-3)
   * - ``top_refresh``, ``top_refresh_all_bank``
     - per-bank and all-bank refresh with the temperature rate changing at
       random times, under the retention checker with a scaled retention
   * - ``top_regs``
     - register reset values and accesses through APB4
   * - ``top_scoreboard_selfcheck``
     - a line corrupted through the device backdoor must be reported
   * - ``top_order_*``
     - forwarding races with exact expected data, narrow reads carrying the
       whole line, same-line storms from 32 IDs, WRAP bursts that revisit a
       line, 256-beat bursts, full buffers, one ID across both pseudo
       channels, a reprogrammed map with XOR folding
   * - ``top_timing_*``, ``top_init_sequence_*``
     - a shadow timing commit under traffic with the device model switching
       at the committing REF, wide timing sets, a 16-step programmed
       initialization checked in the device's mode registers
   * - ``top_refresh_*``, ``top_busy_*``, ``top_irq_*``
     - refresh mode and rate switching, postponement and pull-in limits,
       busy extensions and time-outs with their status and interrupt, the
       interrupt registers
   * - ``top_sched_*``
     - scheduler settings at their extremes under mixed traffic
   * - ``top_replay_<kind>_*``
     - one parity error on an ACT, PRE, REF, REFpb, RD, RDA, WR, WRA or
       partial-strobe WR under traffic, with a random PAR_LAT; every line
       touched is read back, and PAR_REPLAY, STATS_PAR_ERR, the stray-read
       count and the interrupt are checked
   * - ``top_replay_init_*``
     - an error on the PREA or an MRS of initialization; the device's mode
       registers must hold the programmed values
   * - ``top_replay_rc5_*``
     - a second error on the recovery's PREA, on its first ACT (which must
       reopen a row open at the first error) or on the first replayed WR
       (which must carry the data of a write the device ignored) (RC-5)
   * - ``top_replay_dr6_s1``
     - PAR_LAT of 8, an error on a RD and a second one inside the report
       latency, with writes ignored in between that must be replayed (DR-6)
   * - ``top_replay_faw_partial_s1``
     - an error on a partial-strobe write with at least two ACTs in the tFAW
       window before it (requirement corner case)
   * - ``top_replay_random_*``
     - random errors on both pseudo channels under random traffic at three
       settings; STATS_PAR_ERR must count every error, and PAR_REPLAY at least
       one and at most one per error and per clear
   * - ``top_replay_counts_s1``
     - isolated errors on alternating pseudo channels, each counted once in
       PAR_REPLAY and STATS_PAR_ERR, with its interrupt bit
   * - ``top_replay_reset_s1``
     - reset shortly after the parity report or during the replay, then an AR
       in the first cycle after reset
   * - ``top_power_down_s1``, ``top_power_self_refresh_s1``
     - entry on the idle timers no earlier than PWR_PD_IDLE or PWR_SR_IDLE
       cycles after the last request, PWR_STATE, no command and no refresh in
       self-refresh, exit for traffic with the data read back, no entry once
       disabled, under a retention scaled by 256
   * - ``top_power_reset_*``
     - reset with the channel in the self-refresh or power-down it entered
       itself, and an AR in the first cycle after reset (DR-14)
   * - ``top_power_parity_*``
     - an error on PDE, PDX, SRE or SRX, replayed as it was
   * - ``top_upd_owed_s1``
     - a PHY update requested while a busy refresh has left refreshes owed,
       all-bank mode without pull-in; REF_STAT0.OWED must be 0 when the
       window opens and every owed refresh issued before it (DR-9)
   * - ``top_upd_overrun_s1``
     - a request held past UPD_WINDOW.MAX: the window closes at the maximum,
       UPD_OVERRUN counts it, interrupt bit 8 is raised, and traffic
       completes while the request is still held; a shorter window is not
       counted
   * - ``top_upd_ctl_s1``
     - controller updates at UPD_INTERVAL under traffic, then unanswered
       windows that end at the maximum and are counted, then none with an
       interval of 0
   * - ``top_upd_traffic_s1``
     - PHY and controller updates at random times under random traffic
   * - ``perf_*``
     - the performance figures of the README

Planned tests
=============

These cover units that are not built yet, and the review cases that need them.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - DR-3, DR-4, DR-5, DR-7, MC-1, MC-2
     - read then write to one line released at once; word-granular narrow
       writes then full reads; a write to one check group evicted by reads of
       16 others, then read; a write allocating an entry followed by a read of
       another line of its group; an uncorrectable read-modify-write with a
       full write queued behind it
   * - DR-6
     - a weak-row ACT inside the report latency of a parity error
   * - DR-8, RC-4
     - every retention-mode change with a weak row at the worst phase; weak
       rows under 2X and 4X in table mode and in fallback, with the device
       model scaling retention by temperature
   * - DR-9
     - PHY update request with a deadline entry near urgent
   * - DR-10, DR-11
     - message mode at 32 banks of 65,536 rows with 10 % weak rows; table mode
       with 8,192 entries
   * - DR-14
     - self-refresh entry with supplemental refreshes pending and frames in
       flight
   * - requirement corner cases
     - a CRC error during a stretched tRFC; a weak row whose deadline comes
       while it is open with queued hits; self-refresh entry with
       supplemental refreshes pending

Cover points
============

The assertion modules carry cover properties (for example the reorder
buffer's bypass, a full buffer and a stalled R channel). Coverage is not yet
collected: the Verilator build of the testbench is not set up in the flow, so
no cover figure is claimed.
