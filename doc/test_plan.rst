=========
Test plan
=========

Every test is listed in ``dv/tests.txt`` and run by ``make test``. A unit test
drives one unit against its own model. A top-level test drives ``bhm_top``
through the AXI4 and APB4 models, with a device model behind each pseudo
channel that checks every timing rule, parity, retention and the data path,
and a scoreboard that checks every transaction against the memory model. Most
top-level runs start from a random two-state state of the design.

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
   * - DR-6, RC-5
     - a parity error followed by a write and a weak-row ACT inside the report
       latency; a second error on a recovery ACT, with the replayed WR checked
       against an open row
   * - DR-8, RC-4
     - every retention-mode change with a weak row at the worst phase; weak
       rows under 2X and 4X in table mode and in fallback, with the device
       model scaling retention by temperature
   * - DR-9
     - PHY update request with refreshes owed and a deadline entry near urgent
   * - DR-10, DR-11
     - message mode at 32 banks of 65,536 rows with 10 % weak rows; table mode
       with 8,192 entries
   * - DR-14
     - self-refresh entry with supplemental refreshes pending and frames in
       flight
   * - requirement corner cases
     - a CRC error during a stretched tRFC; a weak row whose deadline comes
       while it is open with queued hits; a parity error inside a tFAW window
       with a partial write in flight; self-refresh entry with supplemental
       refreshes pending

Cover points
============

The assertion modules carry cover properties (for example the reorder
buffer's bypass, a full buffer and a stalled R channel). Coverage is not yet
collected: the Verilator build of the testbench is not set up in the flow, so
no cover figure is claimed.
