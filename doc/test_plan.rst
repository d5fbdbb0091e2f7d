=========
Test plan
=========

Every test is listed in ``dv/tests.txt`` and run by ``make test``, or by
``make soak`` where its group is ``soak``. Many top-level tests take their
length from a plusarg (``+ROUNDS``, ``+COUNT``, ``+CYCLES``, ``+INTERVALS``
and the like) whose default is the full run. Their rows in ``make test`` set a
shorter length that still reaches every event the test checks, which the test
counts and fails without, and the full-length run is a soak row of the same
name with ``_long`` before the seed. A unit test
drives one unit against its own model. A top-level test drives ``bhm_top``
through the AXI4 and APB4 models, with a device model behind each pseudo
channel that checks every timing rule, parity, retention and the data path,
and a scoreboard that checks every transaction against the memory model. Most
top-level runs start from a random two-state state of the design. The two
top-level rows marked ``top:verilator`` (``top_smoke_s1`` and
``top_upd_deadline_s1``) run in Verilator, in a build of ``tb_top`` that
holds only their two tests, and give ``make coverage`` the wrappers, and the
others run in the event-driven simulator. ``make
coverage-top`` also runs the rows of ``dv/coverage_rows.txt`` in Verilator.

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
maximum. A PHY window that ends before the maximum with its request held
throughout, and a controller window that ends before the maximum and before
the acknowledgement has risen and fallen, are counted as overruns, and a REF
or REFpb must then reach the pins of either lane within 113 cycles, the
urgency lead of 16 cycles and one per-bank interval at 1X. A test
can turn on a refresh reference that counts bank intervals from the end of
initialization, taken as the second REF of the reset sequence and its wait of
16 cycles, and pays them with the refreshes on the pins. It holds at the
reference timing, 1X and without pull-in. With it every window must open with
at most one refresh owed on each lane and close within 8 cycles of the cycle
after refresh turns urgent, where an all-bank REF that still runs, also one
held by busy, keeps refresh from being urgent, and no lane may owe more than
POSTPONE_MAX refreshes except after a busy extension. A window that opens
while a refresh is held past tRFC or tRFCpb by ``dev_busy_i`` is reported with
its lanes. The specification allows such a window, and
``top_corner_upd_busy_s1`` checks the owed count at each one through
REF_STAT0. Every clear pulse after the one of initialization must follow a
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
       folding, holes and out-of-range lines, write-buffer contents, B order
       per ID, backpressure on every channel, full write buffer, reads flowing
       while W is withheld (copy engine), lines without strobes that complete
       through the last free slot and are never queued, one pseudo channel's
       queue held for 3,000 cycles while the other takes a line per cycle and
       the bursts of other IDs are answered past the held writes, the lines a
       held channel absorbs before the splitters stop, AW stopped behind the
       stopped W once four lines wait for their data (up to seven in bursts of
       four lines), AW running 16 bursts ahead of a withheld W, write lines and
       their B passing reads that wait for a reorder-buffer entry, per-channel
       insert order, reads after the B of a write to their line, reset under
       traffic, and a random map whose fields for bank and row bits beyond the
       instance's own hold random values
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
       queued hits (DR-2); against a model of the check-burst cache, fills
       ahead of their two data bursts, lone write-back bursts, blocked entries
       never picked and write-backs forced out below the watermark, the read
       and write phases of read-modify-write and scrub lines, re-reads after
       an uncorrectable result, scrub lines in same-line order, and the
       pending write count in every cycle, at four parameter sets
   * - ``unit_cbc_*``
     - check-burst cache and the ECC code
     - every lookup output of every cycle (hit and index, fill, block, stall)
       against a reference model of the cache, every check byte a decode sees
       against the newest data of its line, every valid byte through the
       lookup port, write-back requests with their byte enables and data,
       progress with every entry pinned or dirty, MC-1, MC-2, a retry that
       meets a fill skipping its bytes, a chain of two fills pending on one
       entry (step ``fill_chain``), parity replays of writes and
       write-backs, scrub entries, reset under traffic, and the code functions
       against an encoder of the testbench's own, at three parameter sets
   * - ``unit_refresh_*``
     - tracker, refresh engine, temperature filter
     - readiness against a reference model of every timing rule each cycle,
       including tRTW and power commands; both refresh modes at 1X, 2X and 4X,
       postponement and pull-in at their limits, a rise to 4X with refreshes
       owed, the pay-down of owed REFs after the urgent point at 4X and
       16X, steering under a stream, busy extension and time-out, shadow
       commit, filter stability. ``PER_BANK`` is also cleared 24 times in the
       cycle a REFpb is chosen, so that its grant arrives in all-bank refresh.
       In every phase each bank's own debt, counted from the bank intervals
       and the REF and REFpb commands on the port, must never exceed the
       balance plus the banks already refreshed in the round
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
       unmapped addresses, interrupts, the commit, the error log clear, the
       header's offsets
   * - ``unit_regs_status_*``
     - status registers
     - every word address of the map against the register reference with
       random status inputs: exactly the 27 status registers answer, each
       with its fields in place, and the default instance's PARAMS value
   * - ``unit_retention_ctrl_*``
     - weak-row table, timing wheel and retention control
     - the table window, the wheel at 1X, 2X and 4X, stalls and overflows,
       every fallback cause in modes none, message and busy, the exit after
       clean 4X sweeps at every temperature shift, with an interval count of
       0 and intervals shorter than a cycle, saturating counts, every mode
       change, writes during a change, and reset, each cycle against a
       reference model
   * - ``unit_errlog_*``
     - error log and patrol scrub
     - every logged event against a reference model: both channels in one
       cycle, counts at saturation, first and last records, bucket allocation
       and replacement, leaks, threshold crossings with their pulse, a
       threshold of 0, events around a clear; the scrub walk position, slot and
       spacing of every entry at three geometries with slots and channels that
       wait, pauses, a disable and an interval change, a pause that delays the
       next entry by exactly its length, and one whole walk of the small
       geometry past its wrap
   * - ``unit_errlog_leak_*``
     - error log
     - correctable events on two rows in every cycle around a leak, so that
       one meets it in the same cycle, and then the events that must reach
       the threshold exactly, whatever the order of an event and a leak in one
       cycle; the row and the count of every round
   * - ``unit_sb_rx_*``
     - sideband receiver
     - every outcome of every cycle against a reference receiver with its own
       CRC-8, itself checked on the nine ASCII digits (F4): good frames, every
       single-bit error, every wrong sync and type with a correct CRC, the
       zero field, one to four cycles without a strobe before every nibble,
       the discard after the fifth at every place with its event in the
       following cycle, the rest of a cut frame, sequence gaps and the wrap at
       256, resync between and inside frames and before bad frames, reset
       inside a frame, frames back to back, and random frames, errors, gaps
       and resyncs
   * - ``unit_temp_filter_*``
     - temperature filter
     - the synchronizer's output against the code of two edges before,
       every change between the four codes at small counts, the delay of a
       new code against TEMP_STABLE, codes held too briefly, the largest
       count of 65,535 and past it, and a code that takes effect at once when
       TEMP_STABLE is lowered below the time it has been stable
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
   * - ``top_init_step_wait_*``
     - the wait of every initialization step (PREA, MRS, REF and WAIT) kept as
       a lower bound between the commands on each lane, with 16 and 8 banks,
       and host traffic only after the last step
   * - ``top_reset_busy_*``
     - a reset at several points of an all-bank REF or a REFpb that
       ``dev_busy_i`` holds 100 cycles past tRFC, with training kept, so that
       initialization must wait for the running refresh, and an access in the
       first cycle after each reset
   * - ``top_refresh_pd_window_*``
     - an idle channel in all-bank refresh after eight pulled-in REFs, with
       power-down enabled, at POSTPONE_MAX 1 at 1X and 4X and at the reset
       limits at 4X, each REF checked against a model of the retention window
       limit and every row against the device's retention clock
   * - ``top_refresh_pd_idle_*``
     - an idle channel at the reset refresh settings at 2X and 4X, with 16
       and 8 banks, that must reach power-down within 8,000 cycles while its
       refreshes keep pace with the bank intervals
   * - ``top_refresh_replay_*``
     - random traffic in per-bank refresh at 4X with parity errors on one
       command cycle in 500 (POSTPONE_MAX 3) and on 5 % of them, checked by
       the scoreboard, the device's timing rules and its retention clock
   * - ``top_refresh_*``, ``top_busy_*``, ``top_irq_*``
     - refresh mode and rate switching, postponement and pull-in limits,
       busy extensions and time-outs with their status and interrupt, the
       interrupt registers
   * - ``top_refresh_urgent_fb16x_*``, ``top_refresh_urgent_ab4x_s5``,
       ``top_refresh_urgent_ab1x_s6``
     - all-bank refresh at 16X (4X and a fallback started by a busy timeout
       in busy mode), at 4X and at 1X, POSTPONE_MAX 8, no pull-in, and a
       master that keeps both queues full for 40,000 cycles (6,000 in
       ``top_refresh_urgent_fb16x_s3``), so that owed
       REFs wait until refresh is urgent. REF_STAT0.OWED, read on both lanes throughout, must
       reach 7 and stay within 8. Some read must complete in every
       2,000-cycle window with reads open, the REFs issued plus the change
       in the owed count must be within two of the REFs due, and every line
       is read back with no row lost.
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
   * - ``top_replay_states_*``
     - a first error on a WR and a second one in each step of its recovery,
       at PAR_LAT 1 to 3: on an ignored cycle while the lane drains, which
       starts nothing and is counted once, on the recovery's PREA, on a
       reopening ACT (which must be the open row of the right bank in
       ascending order) and on a replayed WR (which must carry the data the
       device ignored); each round checks STATS_PAR_ERR, PAR_REPLAY and the
       clears, and every step must be reached
   * - ``top_replay_forward_s1``
     - reads forwarded from queued full-line writes at RL 2 and PAR_LAT 8,
       with random errors on any cycle of both pseudo channels, idle cycles
       included; every line is read back, STATS_PAR_ERR must count every
       error, and PAR_REPLAY at least one and at most one per error and per
       clear
   * - ``top_stray_data_*``
     - read bursts from the PHY with no read outstanding, before the first
       read after reset (and with ``+AFTER_READ`` between reads), each counted
       in STATS_PAR_ERR bits 31:16 of its lane and otherwise dropped
   * - ``top_replay_dr6_s1``
     - PAR_LAT of 8, an error on a RD and a second one inside the report
       latency, with writes ignored in between that must be replayed (DR-6)
   * - ``top_replay_faw_partial_s1``
     - an error on a partial-strobe write with at least two ACTs in the tFAW
       window before it (requirement corner case)
   * - ``top_corner_faw_act_s1``
     - an error on an ACT with at least two ACTs before it in its tFAW window
       and partial-strobe writes in flight behind it, until three such errors
       have each left at least one partial write ignored by the device; every
       error is counted once and every line written is read back
   * - ``top_replay_random_*``
     - random errors on both pseudo channels under random traffic at three
       settings, one of them in ``make test``; STATS_PAR_ERR must count every error, and PAR_REPLAY at least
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
       self-refresh, an exit for traffic on every lane that was asleep when
       it started, the data read back, no entry once disabled, under a
       retention scaled by 256. In power-down an idle step of 2 to 4 tREFI
       runs with PULLIN_MAX 0 in all-bank refresh. Each lane must issue at
       least two REFs in it, each after a PDE and a PDX since its last
       refresh, the first within tREFI of the step's start and the others
       tREFI apart, both within tXP + tRP + 16 cycles, and none may be
       missing at the step's end.
   * - ``top_power_sr_scrub_*``
     - patrol scrub at an interval of 30 to 120 cycles: scrub entries while
       the idle count runs, self-refresh no earlier than PWR_SR_IDLE cycles
       after the last request, no scrub entry or other command in
       self-refresh, exit for traffic and scrub entries after it, under a
       retention scaled by 256
   * - ``top_ecc_empty_lines_*``
     - bursts of one or two beats per line mixing lines without strobes with
       full and partial lines: exactly two WR bursts per strobed line, the
       lines read back from the device and over AXI, same-line order around
       the empty lines; bursts of empty lines alone issue no command at all
   * - ``top_power_reset_*``
     - reset with the channel in the self-refresh or power-down it entered
       itself, and an AR in the first cycle after reset (DR-14)
   * - ``top_power_sr_supplemental_s1``
     - self-refresh entry with supplemental refreshes pending: ten frames back
       to back on one lane while the self-refresh idle time runs out. SRE must
       come at least three cycles after the last frame and after the ACT of
       every row the frames name, with no retention event and no fallback, and
       traffic then wakes the channel with the data intact.
   * - ``top_power_ref_race_*``
     - power-down and self-refresh entry swept one cycle at a time across
       the instant a REF falls due, in all-bank refresh with PULLIN_MAX 0 and
       a retention scaled by 256. The ``pd`` rows sweep power-down with the
       last request on each lane in turn, and the ``sr0`` and ``sr1`` rows
       sweep self-refresh from the active state with the last request on
       lane 0 or lane 1. The ``_s1`` rows run at POSTPONE_MAX 8, PWR_PD_IDLE
       4 and PWR_SR_IDLE 32, and the ``_s2`` rows at POSTPONE_MAX 1,
       PWR_PD_IDLE 1 and PWR_SR_IDLE 12. The device model's postponement
       allowance is set to POSTPONE_MAX.

       The due instant is taken from a REF of a quiet channel, with no
       request, no column command on either lane and no SRX for 200 cycles
       (tXS + 200 for SRX), and then every tREFI. It follows the engine's due
       instant by the REF's issue latency, which the 16 cycles of the window
       ahead of it allow for. The self-refresh sweep takes it again after
       every point. A stream of 60 reads 4 cycles apart on one
       row of the lane keeps the channel busy, and its last read is placed so
       that the entry, measured half an interval away from any due instant,
       would fall at each offset from -16 to +16 cycles. In self-refresh,
       SR_ENABLE is set during the stream and cleared 100 cycles after SRE.

       A reference count on each lane adds one refresh at every due instant,
       holds in self-refresh from 4 cycles before SRE to 4 cycles after SRX,
       and pays one with every REF on the pins, so it never exceeds the
       engine's count. A REF must not come more than 24 cycles before a due
       instant it pays, no lane may owe more than POSTPONE_MAX, no lane may
       stay in power-down with a refresh owed for more than tPD + 16 cycles,
       and no refresh may stay owed outside self-refresh for more than the
       measured entry time plus tRP + 32 cycles plus tRAS + tPD + tXP in the
       power-down sweep or tRFC + tXS in the self-refresh sweep. A lane that
       owes at a self-refresh entry waits for the entry's PREA, which a REF
       of the other lane can hold for tRFC. The device model checks every
       timing rule, including tPD, tXP, tCKSRE and tXS, and flags any command
       but PDX and SRX in a low-power state.

       Each point must enter on both lanes within the measured entry time
       plus tRFC + tRP + tRAS + tXP + 64 cycles of its last AR. In
       power-down, PWR_STATE must read 1 and REF_STAT0.OWED 0 on both lanes
       400 cycles after the due instant. In self-refresh, PWR_STATE must read
       2 and OWED at least the reference count and at most POSTPONE_MAX.
       PULLED_IN must always read 0. After the sweep the enables are
       cleared, and a tREFI later PWR_STATE must read 0, the lines written
       before the sweep must read back intact, and every offset from -16 to
       +8 must have been reached on each swept lane.
   * - ``top_power_parity_*``
     - an error on PDE, PDX, SRE or SRX, replayed as it was
   * - ``top_upd_owed_s1``
     - a PHY update requested while a busy refresh has left refreshes owed,
       all-bank mode without pull-in; REF_STAT0.OWED must be 0 when the
       window opens and every owed refresh issued before it (DR-9)
   * - ``top_upd_deadline_s1``
     - message mode with RET_WINDOW 2000 and RET_URGENT 500 at a retention
       scaled by 128, four frames to one pseudo channel during a REF held by
       busy for 1,600 cycles, and a PHY update requested while their slack is
       about 700, inside the soon band of RET_URGENT + UPD_WINDOW.MAX. Every
       weak-row ACT must be on the pins before the acknowledgement, which must
       come within the rest of the REF, tRFC + tRP for each owed refresh and
       two more, one tRC per entry and 64 cycles. No deadline may be missed
       and no retention violated (DR-9).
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
   * - ``top_upd_refresh_pb4x_s1``, ``top_upd_refresh_ab4x_s2``,
       ``top_upd_refresh_fb16x_s3``
     - a PHY update request held for four refresh budgets and 2,000 cycles
       with UPD_WINDOW.MAX at 65,535, POSTPONE_MAX 8, no pull-in and the
       retention scaled by 128, three times between bursts of traffic (once
       in ``make test``, three times in the ``_long`` rows): at 4X
       in per-bank and in all-bank refresh, and at 16X in a fallback started
       by a busy timeout in busy mode. The window must be shorter than 8
       refresh intervals of the mode in use (195.25 cycles per-bank at 4X,
       3,124 all-bank at 4X, 781 at 16X) and no shorter than the urgency rule
       allows with one bank interval ending before the acknowledgement. REF_STAT0.OWED, read on both lanes through the
       window and two intervals after it, must stay within 8. Each window
       counts one overrun and raises interrupt bit 8, no second window opens
       for the held request, and no row may be lost.
   * - ``top_upd_urgent_s1``
     - windows closed by urgent refresh at 1X without pull-in and with
       UPD_WINDOW.MAX at 65,535, checked by the refresh reference. In
       per-bank refresh a PHY window with the request held, an unanswered
       controller window and a PHY window opened while a REFpb is held by
       busy for 1,000 cycles must each last fewer than 8 bank intervals, the
       last one with busy still high at its close. In all-bank refresh with
       POSTPONE_MAX 2 a PHY window opened while a REF is held by busy for
       4,000 cycles must stay open until busy has fallen. Each window counts
       one overrun and raises interrupt bit 8, and no second window opens
       for a held request.
   * - ``top_upd_urgent_busy_long_s1``
     - as ``top_upd_urgent_s1``, with the all-bank REF held for 6,000
       cycles, so that the owed count passes POSTPONE_MAX under busy, which
       the refresh engine's assertion must allow.
   * - ``top_corner_upd_busy_s1``
     - PHY updates at random times, half of them as soon as a refresh is held
       by busy, and controller updates, under random traffic with busy-mode
       retention of a 10 % population at a retention scaled by 128. At least
       one window must open while a refresh is held by busy, with at most one
       REFpb owed on either lane when it opens (a bank interval can end during
       the drain), and no weak row may be lost.
   * - ``top_corner_reset_apb_s1``
     - four resets under AXI and register traffic, each inside the access
       phase of a register write, then a register read, an AR and a write
       presented in the first cycle after it. The read must return the reset
       value, both AXI requests must be accepted at once, and the written line
       is read back.
   * - ``top_ecc_dr3_s1``, ``top_ecc_dr4_s1``, ``top_ecc_dr5_*``,
       ``top_ecc_dr7_s1``, ``top_ecc_mc1_s1``, ``top_ecc_mc2_s1``
     - the review cases of the ECC datapath, each named after its case: a
       write to a line whose read is in flight, whole-word writes that deposit
       only their own check bytes, a line read while its dirty check burst is
       written back, an uncorrectable read-modify-write and a retried read
       ahead of a later write, a read of a line whose group entry was
       allocated by a write without a fill, and a fill issued before a
       write-back
   * - ``top_ecc_fill_chain_s1``
     - fills chained on one check-burst cache entry at RL 24, with a parity
       report on one of the first reads at RL 4, and two fills left pending on
       one entry by a report on a fill at RL 2, counted at the cache's ports
       (Cover points)
   * - ``top_hold_free_channel_s1``, ``perf_hold_free_channel``
     - one pseudo channel held by an all-bank REF that the device keeps busy
       for 4,100 cycles (8,600 in the perf row), while single-line reads and
       writes go to both pseudo channels with separate IDs. The held
       channel's open lines are capped at ``QUEUE_DEPTH`` + 1, and it gets
       writes (at most 8 open) only while fewer than half of them are open,
       so its queue fills and one more read waits behind it. Traffic stops
       and both lanes settle their refreshes before the hold, so that the
       free lane does not pay in the held window the refreshes it postponed
       in the unheld one. In a window of the hold the free channel must issue at least 75 % of
       the column commands it issued in an equal window of the same traffic
       without the hold, and the held lane must issue no command. The 25 %
       allows for the buffers that the held lines occupy and for refreshes
       and turnarounds that fall differently in the two windows. The perf
       row reports the free channel's share of column slots in the hold.
   * - ``top_hold_order_s*``
     - three holds of 1,500 to 2,500 cycles on a random lane, with bursts of
       up to 16 lines across both lanes from four IDs, whole pages of holes
       or out-of-range lines, and writes without strobes. Every B must follow
       AW order per ID with the response its burst needs, every R burst
       must follow AR order per ID with RLAST on its last beat, each exactly
       once, and every line of the pages is read back. At least 65 lines of
       a held lane must be accepted in one hold.
   * - ``top_hold_rob_full_s1``
     - R held until read bursts fill the reorder buffer (at least 128 lines
       accepted and more bursts waiting), then 24 write bursts of one to
       eight lines to other pages. Every B must return within 2,000 cycles
       while the reads still wait, in two rounds.
   * - ``top_hold_b_order_s*``
     - a lane held by a busy REF for 3,000 cycles, its queue and two entries
       of its read FIFO filled with reads, then a one-line write to the held
       lane, a write of the same ID to a hole and a write of another ID to
       the free lane. The write of the other ID must be answered during the
       hold and no B of the held write's ID may come before the hold ends.
       The scoreboard then takes each B as the oldest complete write of its
       ID, so a DECERR answered ahead of the held write fails its response
       check.
   * - ``top_hold_w_bound_s*``
     - a lane held by a busy REF for 3,000 cycles, its queue and two entries
       of its read FIFO filled with reads, then full-line INCR writes placed
       by the reset map: four lines from the held lane (two held lines), a
       free line and a hole of a second ID, a free line and a hole of the
       first ID, three lines from the held lane (two held lines) of a third
       ID, 32 single free lines of four other IDs, a fifth held line and
       eight bursts behind it. W must take exactly the beats ahead of the
       fifth held line, four of them held lines, and show that line's beat
       with WREADY low until the hold ends, and AW must stop as well. Every
       burst of free lines with no open older burst of its ID must be
       answered in the hold, and every other burst must stay open. Every
       free line taken on W must read back its data in the hold, because it
       was inserted before the read. The 32 free lines must be taken with
       WREADY high in every cycle, which is one line per cycle, and the row
       reports the rate. The handshakes are counted exactly and the master
       offers a beat in every cycle, so no stall is allowed except in a cycle
       in which the line's burst is not yet accepted and 16 bursts are open,
       a limit that the specification names. In a second hold, on the other
       lane, one held line of an ID is followed by 20 single-line bursts of
       it and of another ID. AW must stop with exactly 16 bursts open while W
       has taken every line accepted, and the bursts of the other ID must be
       answered in the hold. In both holds every B must follow AW order per
       ID with the response its burst needs (DECERR for a hole) and come after
       its last W beat, and after the hold every burst must be answered and
       every line written must read back its data.
   * - ``top_hold_aw_wait_s1``, ``top_hold_aw_wait_l4_s2``
     - the same hold, five single-line writes to the held lane and then eight
       bursts of one line (four in the ``l4`` row) that start on the free
       lane. W must stop after the four held lines, and AW must stop with
       exactly four lines accepted and not yet taken on W. A burst is taken
       whole, so with bursts of four lines the count may reach seven.
   * - ``top_aw_ahead_s*``
     - no lane held. In three rounds W is held for 400 to 600 cycles while
       18 to 22 full-line INCR writes from six IDs are offered on AW, one to
       four lines each from random lines of both pseudo channels, and in a
       fourth round 8 to 64 lines each, half of them in 32-byte beats. Eight
       single-line reads follow them, two of them of lines the bursts write.
       AW must take exactly 16 bursts, each in the cycle it is offered, and
       then refuse the next, and every read must return during the hold.
       Then W is released, every burst must be answered and read back, and
       no AW may be taken in the whole test while 16 bursts are open unless
       a B is taken in the same cycle. In 26 rounds of at least 24 lines,
       each from a drained host port, the master holds every W beat until AW
       has taken a fixed 0 to 12 lines past it (each lead twice, in an order
       drawn from the seed). AW must never be refused with fewer than 16
       bursts open, and W must take every beat whose burst was accepted two
       or more cycles before in the cycle it is offered, which is the one W
       beat per cycle that the host port promises; the row reports the rate.
       A stream of 300 bursts follows, a quarter of them reads of up to four
       lines, with the lead redrawn every 12 bursts and no drain, in which
       the master gives up its lead after AW has been refused for 200
       cycles. Every B and every read are checked against the reference
       model, every burst is read back, and the cycle watchdog catches a
       hang. On the host port before its AW burst queue, whose splitter
       stopped AW after two to four bursts while W lagged, both rows failed
       and the first lead round hung. Three faults were planted on copies of
       that RTL, each in a wrapper at the top-level ports. With AW ready also
       low while four or more beats wait for their data, both rows fail with
       AW taking one to three bursts in the hold rounds, but the lead rounds
       of 0 to 2 lines pass, because such a lead never leaves four beats
       waiting when AW is offered. With AW ready low while any beat waits,
       and with W ready low in one cycle of eight, the lead rounds of 0 to 2
       lines fail on both seeds (AW refused, then a hang, and W taking 0.87
       and 0.91 beats per cycle).
   * - ``top_hold_busy_postpone1_s1``
     - the free-channel test at POSTPONE_MAX 1 without pull-in, where the
       busy REF lets the owed count pass the limit, as the specification
       allows
   * - ``top_pipe_cbc_realloc_s1`` (DR-15)
     - on each lane, a read A whose check group was cached first and then
       followed by 15 other groups, so the cache is full with A's entry the
       oldest, and a read B of another group of A's row 0 to 24 cycles after
       A's AR. A carries a transient single-bit flip. Both must return their
       data with OKAY, ERR_COUNT must show exactly one correctable event per
       round and no uncorrectable one, the cache counters one hit and 17
       misses per round, and at least one round must put B's fill on the pins
       one or two cycles after a data burst of A.
   * - ``top_pipe_fwd_after_pick_s1`` (DR-16)
     - 56 full-line writes W to closed rows, each behind 8 to 24 other writes
       and in front of 70 more, with SCHED_WM at 1 and 0, so the write buffer
       stays full and W's slot is taken again as soon as it is freed. A read
       of W's line is sent 0 to 13 cycles after the ACT of W's row. It must
       return W's data, or the old data only if its AR came no later than W's
       B. W's first burst follows its ACT by tRCD unless a read inserted before
       its pick holds it until the read has been answered from W's slot. The
       sweep must cross that point, so some round must hold W with its AR one
       cycle before the first offset from ACT + tRCD at which W was not held,
       and rounds must cover that offset and the two after it. In the seed-1
       run 31 of the 56 writes were held, for up to 710 cycles after their
       ACT, because a write drain that ends only at zero queued writes lets
       the read run only when it starves.
   * - ``top_pipe_power_take_s1`` (DR-17)
     - message mode, PWR_PD_IDLE 8 and then PWR_SR_IDLE 60. Once the channel
       has entered on its own, a read with no stimulus measures the entry point
       from its last R beat. Each later round sends a read to one lane and then,
       around that point after the read's R beat, a read to the other lane, at 11
       offsets for PDE and 15 for SRE, where each SRE offset also gets a
       sideband frame. A read must complete within tXS + 400 cycles of its AR,
       a frame's row must be activated within 2,000 cycles, no ACT, PRE, REF,
       REFpb or column command may be issued on a lane while the other is in
       power-down or self-refresh, and every PDE and SRE must have its exit
       once both enables are cleared. Each kind of stimulus must arrive from 4 cycles
       before to 1 cycle after an entry on the other lane at least once. A
       read counts from its AR handshake and a frame from its first strobe.
       REF_STAT0.OWED, read on both lanes after every round, must stay within
       8, and the retention is scaled by 256, so a refresh lost in the
       low-power states shows in the retention checker.
   * - ``top_pipe_parity_hold_s1`` (DR-18)
     - 64 bare parity reports, alternating lanes, placed 2 to 8 cycles ahead
       under random traffic with ACTs and reads. The commands from the failed
       cycle to the clear pulse must all come back after the clear in order,
       each cycle's row and column records together with the same data and
       enables, and no write executed in the 32 cycles before the failed
       cycle may be sent again in the recovery. The run counts the reports
       with a command on the pins in every cycle from one before the report
       to two after it and fails without one. With 32 reports the run met
       that case in none on the final tree (seed 1), and with 64 in 3.
   * - ``top_pipe_exact_gaps_s1`` (DR-19)
     - the smallest gap on the pins of each rule must equal its programmed
       value. Random reads across banks drive tRRD_L, tRRD_S, tFAW, tRCD,
       tCCD_L, tCCD_S and tRFCpb. Read misses on one bank with AUTO_PRE off
       drive tRP, tRAS, tRTP and tRCD, and write misses on one bank drive tWR
       and tRP. Mixed reads and writes on the lines of four 4 KB pages, with
       SCHED_WM at 1 and 0, drive tWTR and tRTW, and random reads in all-bank
       refresh with POSTPONE_MAX 1 drive tRFC. tRC (24) is below tRAS + tRP
       (25) in the reset set, so no traffic reaches it there, and it is
       checked at 30 in a committed set. tWTR and tWR are counted from the end
       of write data (WL + 1 after the WR), and an RDA or WRA closes its bank
       at the first cycle a PRE would be legal.
   * - ``perf_*``
     - the performance figures of the README

Retention tests
===============

Each pseudo channel's device model carries a base-die model. It takes its
method from MR15 and holds a population of weak rows, each at a quarter of the
nominal retention and with its own phase, that is the age it has when it is
placed. In message mode it looks at its rows once per bucket of age and
sends a frame for every weak row that has come due, unless the sweep restores
it in time or its last frame is still unserved, so each weak row is announced
once per weak retention from the sweep refresh that restored it. In busy
mode it refreshes such rows itself and holds ``dev_busy_i`` for one tRC per row
from the cycle after the REF, within the busy limit, leaving the rest to the
next refresh. It sends no frames in self-refresh, and in none and table mode
it does nothing for weak rows. Injectors corrupt a CRC, drop a frame while
taking its sequence number, hold the strobe inside a frame (a frame held for
more than four cycles is cut short) and send frames in any mode. A row whose
frame was lost is reported without being counted or corrupted until its next
restore, because the specification accepts its loss. A reference receiver in
the testbench decodes both sidebands by the frame rules.

Long runs divide retention and ``RET_SWEEP.INTERVALS`` by 128 and scale the
window, the threshold and the slot period with them: a weak row keeps 25,000
cycles at 1X, a 4X sweep takes 24,960 cycles, a revolution 22,528 and the
window is 2,000. Populations are divided by the same factor. Rows given
``+RET_SCALE=256`` divide by 256, which halves each of these figures. Rows
that place no weak row may shorten only the sweep with ``+RET_SWEEP=16``, and
such a run fails if a weak row is placed. A weak row's
phase is its age when it is placed: the time since its last sweep refresh,
less whole periods of its retention minus the base die's lead counted from an
offset of its own. Counter positions that have not been refreshed since the
scale was set are dated as a running sweep would have left them, so a
population placed at 1X starts at the steady message rate. The DR-10 and
performance rows place a steady population instead, in which the time since
each row's sweep refresh is spread evenly over the sweep. A quarter of its
rows wait for the sweep, and the others come due at even steps over one weak
retention less the base die's lead, so every interval brings the same number
of frames. Rows that host traffic opened since their sweep refresh are passed
over for up to four draws per bank at each step. Every retention
test ends with the closing checks of every top-level test: scoreboard, timing
rules and the retention checker.

.. list-table::
   :header-rows: 1

   * - Tests
     - Checks
   * - ``top_ret_sideband_check_s1``, ``top_ret_checker_check_s1``,
       ``top_ret_busy_model_s1``, ``top_ret_message_rate_s1``
     - the base-die model itself: frame format and CRC-8 against known
       values, every injector against the reference receiver, unserved weak
       rows reported, busy mode set by an MR15 step of initialization keeping
       a 10 % population alive on the existing busy extension, and the
       message rate of a 10 % population at 1X within 0.8 to 1.3 times the
       specification's rate
   * - ``top_ret_mode_*``
     - each method with a 1 % population for three weak retentions:
       register reset values, no change for a rewrite of the mode in effect,
       the change's steps (4X for a 4X sweep with the old method, MR15 on both
       lanes, 4X for a period of the new method, the rate after it), frames,
       appended refreshes and busy extensions as the method calls for, the
       table written and read back and refused while the wheel runs, the
       deadline queue status, no fallback and no count
   * - ``top_ret_fb_*``
     - each fallback cause under traffic: CRC error, strobe gap of four
       (accepted) and five (CRC error), sequence gap, 70 frames into a full
       queue during a held REF (six overflows), a missed deadline with a
       window of 300 during a held REF, a busy timeout in busy mode after one
       in mode none that must only be logged by refresh; the exact
       counts, the first cause, the interrupt and ``irq_o``, the 4X rate in
       fallback, the exit after ``RET_EXIT`` clean 4X sweeps, CLEAR; and a
       second event in fallback restarting the clean-sweep count
   * - ``top_ret_stray_s1``
     - good and bad frames in mode none and in busy mode counted as stray,
       with no fallback and no interrupt
   * - ``top_ret_changes_*`` (DR-8)
     - all twelve mode changes over five paths, with a population from the
       first method on and at each change a weak row at the oldest age the
       old method leaves it, placed last in the table; weak rows leave with
       a change to none. One stray frame per lane is accepted for each change
       away from message mode, because a frame on the wires at the MR15 write
       can end after the switch.
   * - ``top_ret_dr10_*``, ``top_ret_dr10_half_s2``, ``top_ret_dr11_s1``
     - message mode at 32 banks of 65,536 rows with 10 % weak rows, and with
       5 %, and a window of 1,000 under the bound of 1,301, with retention
       divided by 256 in ``make test`` and by 128 in ``make soak``. The frames
       of each pseudo channel are counted over three weak retentions from one
       sweep after the population is placed, and their rate must be within
       10 % of 3 · *p* · ``NUM_BANKS`` · rows / 8,192 per tREFI. Table mode
       with 8,192 entries, retention divided by 32, and a table length of
       8,193 refused
   * - ``top_ret_temp_*`` (RC-4)
     - 2X and 4X in table and message mode for two revolutions or retentions
       each, and in busy mode a busy timeout at each rate with the exit at
       the fallback rate
   * - ``top_ret_4x_owed_s1``, ``top_ret_dr2_s1``,
       ``top_ret_crc_stretched_s1``, ``top_ret_open_row_s1``,
       ``top_ret_reset_s1``
     - the corner cases: a rise to 4X in table mode with refreshes owed
       behind a stream of row hits, RATE_SHIFT 2 after it and no more owed
       than POSTPONE_MAX; a frame for another row of a bank with a
       stream of hits and an urgent threshold 50 cycles after arrival (the
       weak-row half of DR-2), with the ACT seen within 400 cycles; a CRC
       error while busy stretches a REF by about 600 cycles, with the exact
       counts, fallback at 4X, RET_FALLBACK, the stretch in BUSY_EXT_COUNT
       and BUSY_EXT_MAX and no busy timeout; weak rows announced, and a
       frame sent for each, while a stream of reads keeps them open, with a
       window of 600 so that deadlines come inside the stream, at least one
       frame ending while the device holds its row open and no deadline
       missed; a reset with frames in flight, AR in the
       first cycle after it, stray frames until the mode is set again
   * - ``top_corner_dr6_weak_s1`` (DR-6)
     - message mode at a retention scaled by 128 with a 1 % population,
       PAR_LAT 8 and every entry urgent from its push. Frames for chosen rows
       are sent one at a time, and a bare parity report is placed one to seven
       cycles before the row's weak-row ACT, from the lag measured on the
       first frames. At least three ACTs must fall inside a report latency,
       each such row must see exactly two ACTs (the one the device ignored and
       its replay), every error must be counted once in STATS_PAR_ERR and
       PAR_REPLAY, and the deadline queue must read empty within a window
       after the traffic (frames keep arriving, so one read may find a fresh
       entry), with no missed deadline, no fallback and no weak row lost.
       Every line touched is read back.
   * - ``top_corner_sr_frames_s1`` (DR-14)
     - a frame sent by the base die while the channel is in self-refresh. In
       mode none it is counted as stray and the channel stays in
       self-refresh. In message mode it ends self-refresh with SRX on both
       lanes, and its ACT follows the exit within the window. The first frame
       after the exit is then lost, and the next good frame must set the
       expected sequence number without a gap or any other retention event.
   * - ``top_corner_bank_runs_*``
     - message mode with the frames of each pseudo channel at the steady rate
       of a 10 % population, the window at its bound, the urgent threshold at
       a quarter of it, and the frames in runs for one bank: runs of 64 at the
       default geometry, runs of 13 at 32 banks of 65,536 rows, which is the
       specification's limit of frames for one bank per window, and runs of
       1, 4, 8, 16, 32 and 64 at that geometry in ``make soak``. The run at
       the limit (``SPREAD``) lets a bank come back only after a window's
       frames without it and fails when a window holds more frames of one
       bank than a run. The least slack of an entry at its ACT, the mean and
       longest ACT spacing within a run and the most frames of one bank within
       a window are reported, and no deadline may be missed and no frame
       dropped. Runs of 64 at 32 banks fail (see the README).
   * - ``perf_ret_*``
     - message mode at the default geometry, 1X and the reference timing
       table: random 64-byte reads and sequential 4 KB streams on both
       pseudo channels, measured on one address list without weak rows and
       then with 1 % or 10 %; the loss must be at most 1 % and 4 %, and the
       frames that each pseudo channel's base die sent in the measured window
       at least 90 % of the steady rate (0.96 and 9.6 per tREFI)

Formal proofs
=============

``make formal`` runs the proofs in ``dv/formal`` with SymbiYosys, in parallel
(``JOBS``). Each proof places one unit in a harness whose inputs are free. The
unit's own input rules and a reset in the first cycle are assumed. The
properties are in a checker module per unit, written with the assertion macros
as single expressions, because the prover reads neither implications nor
sequences. The same checker is bound to every instance of its unit in the unit
tests, so the simulator checks the same properties. The host port tests carry
the FIFO, arbiter, B-table and write-buffer checkers, the reorder-buffer tests
the arbiter and reorder-buffer checkers, and the PHY port tests the FIFO and
replay checkers. The scheduler tests carry the arbiter, age-matrix,
transaction-queue, deadline-queue and scheduler checkers, the retention tests
the deadline-queue checker, and the refresh timing tests the tracker checker.

Where a property concerns order or loss, the checker follows one entry and
counts the entries ahead of it. The harness chooses that entry freely, so a
proof covers every entry. In simulation the checker follows the next entry
whenever it follows none. The deadline-queue checker follows the row of the
first push after reset, the reorder-buffer checker the ID of the first
allocation, and the write-buffer checker every slot. A proof is unbounded
(PDR) unless a depth is given. A bounded proof covers every input sequence of
that many cycles from reset. A cover task passes when every cover point of its
harness is reached within its depth. A proof that fails, stops with an error
or runs longer than 900 s (``FORMAL_TIMEOUT``) fails the target. The limit is
far above the longest proof of an idle machine (under two minutes), because a
run on a loaded machine stopped two of them at the earlier limit of 360 s.

``make formal`` also proves the loop-bound mutant waived in
``dv/mutant_waivers.tsv`` equivalent to the design (``formal-mutant_equiv``).
The mutant is applied to a copy of ``bhm_top.sv`` in the build folder, both
versions are read with every submodule as a black box, and the equivalence
commands of yosys (equiv_make, equiv_simple, equiv_induct) must prove every
output and register of the two equal, or the target fails. The same run fails
for a copy whose loop stops one index short, and for one that swaps the two
sources of the maintenance command.

.. list-table::
   :header-rows: 1

   * - Unit
     - Properties
     - Kind
     - Parameters
     - Result
   * - ``bhm_fifo``
     - The count, full and empty follow the accepted pushes and pops. The
       followed entry is at the head once every older entry has left, so
       entries leave in order, once each, and none is lost.
     - proof
     - WIDTH 2, DEPTH 3, 4 and 8
     - pass, 3 s, 2 s and 17 s
   * - ``bhm_rr_arb``
     - The grant is one-hot, goes only to a requester, is given whenever one
       requests and matches its index. A held request is granted before
       N − 1 other grants are taken.
     - proof
     - N 4, 5 and 16
     - pass, 2 s, 3 s and 9 s
   * - ``bhm_age_matrix``
     - The order is irreflexive, antisymmetric and transitive. It matches the
       allocation order of every pair allocated since reset, and of two
       allocated together the higher index is the older. The oldest request
       is one-hot and no request is older.
     - proof
     - N 4 and 8
     - pass, 2 s and 4 s
   * - ``bhm_bresp``
     - There is room while fewer than DEPTH bursts are open. The first line
       of a burst carries a tag that no open burst holds, and its other lines
       carry the same tag. Lines retire through three ports in any order. A
       response answers the oldest open burst of its ID, only once its last
       line has been split and every one of its lines has retired, and with
       DECERR exactly when one of its lines was dropped. A burst that may
       answer is shown in the next cycle, also in the cycle after another
       response is taken. A response holds until it is taken. The harness
       also proves that the table's entries, masks and split queue match the
       checker's model, which closes the induction.
     - proof
     - DEPTH 4, 2-bit line counts, four IDs
     - pass, 21 s, k-induction at 10 cycles
   * - ``bhm_dlq``
     - The count stays within DEPTH, ready is high below DEPTH and empty is
       high at zero. The count rises by at most one, and only after an
       accepted push. The entries of the followed row that have not retired
       are in use. An ACT of the followed row is requested only while one of
       its entries has neither retired nor been issued, except in the cycle
       after the ACT is acknowledged.
     - bounded, 16 cycles
     - NUM_BANKS 2, ROW_BITS 1, DEPTH 64
     - pass, 117 s
   * - ``bhm_dlq``
     - The same, without the offer property, at a depth that a full queue
       reaches (cover, 9 cycles after reset).
     - bounded, 14 cycles, and cover
     - NUM_BANKS 2, ROW_BITS 1, DEPTH 8
     - pass, 38 s alone; cover 11 s
   * - ``bhm_wdb``
     - A slot is taken only while the checker holds it free, and the
       completed line names the slot its first beat took. A slot is released
       once, after its line was queued or as an unused scrub slot, and an
       empty line gives its slot back at once. The free map marks the
       followed slot free exactly when the checker does.
     - proof
     - DEPTH 4
     - pass, 8 s alone
   * - ``bhm_replay``
     - Cycles are acknowledged in the order they reached the pins. After an
       error the replayed cycles are the unacknowledged ones, from the oldest
       and in order, and every one of them is replayed before the recovery
       ends, so no acknowledged cycle is sent again. A later error restarts
       the count from the oldest cycle then unacknowledged. PREA and the ACTs
       that reopen the acknowledged rows go out before the first replayed
       cycle that is not a power-down or self-refresh exit, and none after it.
     - bounded, 13 cycles; bounded, 16 cycles with at most two errors;
       cover, 16 cycles with at most two errors
     - NUM_BANKS 2, ROW_BITS 1, parity latency 1, one stage to the pins
     - pass at 14 cycles, 132 s alone (11 CPU-s at 13 cycles); pass, 103
       CPU-s alone; cover 4 CPU-s alone
   * - ``bhm_timing``
     - No ACT, REFpb, RD, WR or PRE is reported ready while a rule it must
       keep is unmet: tRCD, tRP, tRAS, tRC, tRRD_L, tRRD_S, tFAW, tCCD_L,
       tCCD_S, tRTP, WL + 1 + tWR, WL + 1 + tWTR and tRTW, the bank being
       closed for ACT and REFpb and open for the others, and no auto-precharge
       pending. The checker counts the cycles since each command and closes an
       auto-precharged bank at the first cycle a PRE would be legal.
     - bounded, 12 cycles
     - NUM_BANKS 8, ROW_BITS 13, the settings below
     - pass, 52 s alone
   * - ``bhm_rob``
     - No ID gets more beats than were allocated to it. The followed line
       leaves in allocation order within its ID, after its line has arrived
       and as one run of beats. It carries its data (zero for a decode
       error), the response (DECERR, SLVERR with the poison flag, or OKAY)
       and the last flag on its final beat when it ends its burst. A beat
       holds until it is taken.
     - bounded, 9 cycles
     - 128 entries, the low 4 bits of each 64-bit word free
     - pass, 210 s
   * - ``bhm_txq``
     - An entry issues only after every earlier entry of its line that is
       not a check-burst write-back has left, unless it is a read issuing
       forwarded bursts. An insert takes a free entry, the followed entry
       keeps its line, leaves only after its last write burst or its final
       read result, and leaves in the cycle after it can retire (a write
       after its last burst, a read once the earlier entries of its line
       have left). A forwarded read takes the youngest earlier write of its
       line that has a burst left, which must be full and idle and must not
       issue in the insert cycle, takes its write-buffer slot, and that
       write issues no burst before the read's last forwarded burst. The
       followed entry is starving from the cycle after its age reaches
       ``age_cap``, and not before, its first cycle excepted.
     - bounded, 16 cycles, and cover
     - NUM_BANKS 2, ROW_BITS 1, QUEUE_DEPTH 2 (10 entries), two slots,
       four write-buffer slots, strobes that make every entry type, and
       ``age_cap`` below 8
     - pass, 39 CPU-s alone; cover 27 CPU-s alone
   * - ``bhm_sched``
     - A new read or write direction is kept for a second cycle. At most one
       direction has a starving head, that direction is kept while the head
       starves, and the other direction turns to it in the first cycle that
       allows a turn. A column request that passes every check of the
       current direction issues in its cycle. The age order comes from a
       ``bhm_age_matrix`` with one allocation per cycle.
     - bounded, 12 cycles
     - NUM_BANKS 2, ROW_BITS 1, QUEUE_DEPTH 2 (10 entries)
     - pass, 90 s

The figures marked alone are single runs on the shared machine. The other
figures in the table above come from an earlier ``make formal JOBS=2`` run,
which took 210 s. ``make formal JOBS=3`` was then run three times on the
final proofs. In the first two the machine was out of memory, and several
proofs ran out of time, among them proofs that take seconds alone. The first
run used the bounds given in brackets, the others the bounds listed above.

.. list-table::
   :header-rows: 1

   * - Proof
     - First run
     - Second run
     - Third run
   * - ``replay_bmc``
     - pass, 347 s (14 cycles)
     - time-out
     - pass, 221 s
   * - ``replay_cover``
     - pass, 26 s
     - time-out
     - pass, 42 s
   * - ``timing_b8``
     - time-out (14 cycles)
     - time-out
     - pass, 48 s
   * - ``dlq_d8``
     - pass, 119 s
     - time-out
     - pass, 41 s
   * - ``dlq_full``
     - pass, 21 s
     - pass, 32 s
     - pass, 11 s
   * - ``wdb_d4``
     - pass, 193 s
     - time-out
     - pass, 8 s
   * - ``dlq_bmc``
     - time-out
     - time-out
     - time-out
   * - ``rob_bmc``
     - time-out
     - time-out
     - time-out
   * - ``bresp_d4``
     - pass, 273 s
     - time-out
     - pass, 44 s
   * - ``fifo_d3``, ``fifo_d4``, ``fifo_d8``
     - pass, pass, time-out
     - time-out, pass, pass
     - pass, 5 s, 7 s and 24 s
   * - ``rr_arb_n4``, ``rr_arb_n5``, ``rr_arb_n16``
     - time-out, time-out, pass
     - pass
     - pass, 4 s, 3 s and 12 s
   * - ``age_matrix_n4``, ``age_matrix_n8``
     - pass
     - pass
     - pass, 3 s and 4 s

The three runs in the table were taken on a machine shared with other work,
where several proofs ran past 360 s. In the clean run of CI on the final tree
all 18 proofs passed in 100 s with eight jobs, the longest being ``rob_bmc``
(100 s), ``dlq_bmc`` (57 s), ``sched_bmc`` (37 s), ``replay_bmc`` (15 s),
``bresp_d4`` (12 s) and ``timing_b8`` (11 s). The four targets added after
that run, ``replay_two``, ``txq_bmc``, ``txq_cover`` and ``mutant_equiv``,
took 103, 39, 27 and 2 CPU-s, each run alone on the shared machine, and have
not been through a clean CI run.

The replay proof at 13 cycles allows an error in every cycle. It reaches a
second error (cover, 9 cycles) and a replayed cycle acknowledged (cover, 11
cycles), but not the end of the replay that follows a second error. The proof
at 16 cycles assumes that no error is reported after the second one, which
lets it reach a cycle replayed after the second error (cover, 12 cycles) and
the end of that recovery (cover, 13 cycles), with the second error free to
come at any point of the first recovery that the bound reaches. A third error
is checked only within 13 cycles. The replay buffer depth (16) is fixed in the
unit, so neither proof reaches a full buffer.

The transaction-queue proof runs the queue at a depth of 2, below the legal
32, with its parameter checks left out in the harness, and with the 8 internal
entries of the design. The harness stands in for the scheduler and the read
return with the queue's own input rules, so every legal sequence of 16 cycles
is covered. The queue only marks a starving entry. The wait that follows is
left to the scheduler, whose proof keeps the direction of a starving head, and
no proof bounds it end to end. Unbounded proofs (PDR) of the queue did not
finish in 600 s. Within 16 cycles the proof reaches a forwarded read that
completes and leaves (cover, 11 cycles), a merge, a retry, a full host pool
and a starving entry.

The write-buffer, tracker, 8-entry deadline-queue and replay proofs were each
run once on a copy of their unit with a one-line fault, and each failed: an
empty line that freed the slot about to be allocated, ACT readiness that
ignored tFAW, ready that stayed high on a full queue, and a restart one cycle
past the oldest unacknowledged one. A restart from the replay pointer instead
of the oldest unacknowledged cycle when the error comes during a replay
passes the 13-cycle replay proof and fails the 16-cycle one
(``ReplayFollowed`` at step 13).

The transaction-queue proof was run at 10 cycles on 16 copies of the queue
with one fault each, and each failed on the property it was aimed at:

.. list-table::
   :header-rows: 1

   * - Fault
     - Failed property
   * - a write or a read that ignores its predecessor
     - ``TxqLineOrder`` (two faults)
   * - a host or an internal insert into a taken entry
     - ``TxqInsertFree``, ``TxqInternalFree``
   * - an internal insert indexed from the host allocation instead of the
       top of the host pool
     - ``TxqInsertDistinct``
   * - a write that retires after its first burst
     - ``TxqLeaveDone``
   * - a scrub line that never retires after its final result
     - ``TxqLeaveInTime``
   * - a merge result that changes the slot of the entry
     - ``TxqEntryKept``
   * - an attach to a write that is not full, or that has started
     - ``TxqForwardSource`` (two faults)
   * - an attach that is never undone when its write starts
     - ``TxqForwardSource``
   * - a read that keeps its own write-buffer slot, or an older write that
       stays the last write of its line
     - ``TxqForwardData`` (two faults)
   * - a write ready while reads are attached to it
     - ``TxqForwardFirst``
   * - the starving flag one cycle late, or one cycle early
     - ``TxqStarving``, ``TxqStarvingLate``

In simulation a copy of the queue whose reads ignore their predecessor failed
``unit_sched_small_s2`` on ``TxqLineOrder`` in the event-driven simulator.

Cover points
============

The RTL carries 92 cover properties, each in the unit it watches. The
wrappers carry none, so every one is built in a unit test. Verilator counts
them with ``--coverage-user``, and ``make coverage`` writes each with its
count to ``build/coverage/cover_points.txt``, followed by the number hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cover properties
   * - ``bhm_bresp``
     - ``FinishedBehindItsId``, ``LinesRetireTogether``, ``RetireBehindOlder``
   * - ``bhm_cbc``
     - ``FillCountFull``, ``FlushDone``
   * - ``bhm_dlq``
     - ``Full``, ``Missed``, ``Urgent``
   * - ``bhm_errlog``
     - ``BothChannels``, ``BucketReached``, ``LeakWithEvent``, ``Replacement``
   * - ``bhm_host_port``
     - ``BothChannelsInsert``, ``EmptyLineRetired``, ``HeldChannelFull``,
       ``OtherChannelHeld``, ``ReadWhileWriteWaits``, ``WriteWhileReadWaits``
   * - ``bhm_init``
     - ``BusyHoldsFirstCmd``, ``BusyLimitReached``, ``ChannelsTakeApart``,
       ``Done``, ``StepWaitCounts``, ``ValidWaits``
   * - ``bhm_phy_port``
     - ``ActAndReadSameCycle``, ``BackToBackWrites``, ``WriteFreedAfterReplay``
   * - ``bhm_power``
     - ``ChannelsTakeApart``, ``EntryWaitsForScrubOffer``, ``EntryWithdrawn``,
       ``Overrun``, ``PowerDown``, ``SelfRefresh``, ``WindowClosedByRefresh``
   * - ``bhm_rd_return``
     - ``CorrectedLine``, ``FillThenData``, ``FwdCreditLow``, ``RdCreditLow``,
       ``RetriedLine``, ``StrayData``
   * - ``bhm_regs``
     - ``CommitWhilePending``, ``EventAndClear``, ``IrqRaised``,
       ``SlaveError``, ``TableRead``, ``TableWrite``, ``WindowLocked``
   * - ``bhm_regs_ecc``
     - ``CbcFlush``, ``ErrClear``
   * - ``bhm_replay``
     - ``ErrorInDrain``, ``ErrorInReopen``, ``ErrorInReplay``,
       ``ForwardSkipped``, ``WakeIssued``
   * - ``bhm_ret_ctrl``
     - ``FallbackEntered``, ``FallbackLeft``, ``WriteDuringChange``
   * - ``bhm_rob``
     - ``BufferFull``, ``BypassTaken``, ``RStalled``, ``SuccessorPicked``
   * - ``bhm_rob_wr``
     - ``BothArrive``, ``SkidFull``
   * - ``bhm_sb_rx``
     - ``GapDiscard``, ``SequenceGap``
   * - ``bhm_sched``
     - ``DirectionSwitch``, ``FillPick``, ``IdleClose``, ``StarvingHeadTurn``,
       ``StarvingRow``, ``WeakPreGrant``, ``WeakUrgentGrant``,
       ``WriteBackForced``, ``WriteBackPick``
   * - ``bhm_scrub``
     - ``AllocWaits``, ``BothFixed``, ``LoadAtTake``, ``OfferWaits``,
       ``RowWraps``, ``SlotHeld``
   * - ``bhm_timing``
     - ``TimeoutWithLaterDue``
   * - ``bhm_txq``
     - ``ForwardAttach``, ``ForwardAttachUndone``, ``MergeDone``,
       ``QueueFull``, ``ReadRetried``, ``ScrubBehindHostWrite``,
       ``WriteBackWithHostLine``
   * - ``bhm_wdb``
     - ``BufferFull``, ``EmptyManyBeats``, ``EmptySingleBeat``,
       ``MergesBothChannels``, ``ScrubWaitsForW``
   * - ``bhm_wrt``
     - ``Revolution``, ``ScanStalled``, ``SlotOverflow``

In the last run of ``make coverage``, from the 58 unit rows that run in
Verilator, 85 of the 86 were hit.

``FillCountFull`` (seven fills pending on one cache entry, the count at which
an eighth is held back) cannot be reached in the cache's unit test. While
fills are pending on an entry, a read needs a fill of its own only for a line
whose bytes every pending fill skips. Such a line was dirty after the
youngest pending fill was chosen, was written back after that, and lost its
valid bytes to the retry of an uncorrectable read. Reads return in order, so
every read whose retry adds a fill was chosen before the oldest pending fill.
Its line was written before the read, because same-line order holds a
younger write until the read is done, and the line must stay dirty until
after the youngest pending fill. A write-back cleans every dirty byte of its
entry. The write-back that lets the second fill be needed comes after the
first fill was chosen and before the second, so it also cleans the line that
a third fill would need, and no write can dirty that line again. Only a
parity replay of an unacknowledged write deposits without a new write, and
the unit testbench replays only while no read is outstanding. At most two
fills can therefore be pending on one entry there.

The step ``fill_chain`` builds that case: a fill for a line never read, then
the retries of three lines that were dirty when it was chosen and have been
written back since. The first retry needs a fill, and the second fill covers
the other two lines. Every lookup is checked against the model, and the step
fails unless exactly two fills are chosen on the entry and the most pending at
once is two. No run
of the four ``unit_cbc_*`` rows, in either simulator, showed more than two
fills pending on one entry.

At the top level a replay deposits again the check bytes of unacknowledged
writes while reads are in flight, but the count stays below seven there too.
Let F be the oldest fill pending on an entry when a later fill is chosen on
it. The later read needs a byte that F skips, so the byte was dirty while F
was in flight, and it has since been cleaned by a write-back and has lost its
valid bit to the retry of an uncorrectable read of its line. That read
returned while F was pending, so it was chosen before F. A queue entry waits
until the one before it on its line has retired, so that line had no other
read in flight, and the read that chose F belongs to another line. Each fill
pending together with F therefore needs a line of its own among the three
other lines of the group, and at most four fills can be pending on one entry.

The timing rules allow fewer still. The write-back is a WR chosen after F and
the later fill a RD chosen after the write-back, so on the pins they follow F
by at least tRTW + WL + 1 + tWTR + 2 cycles, which is RL + 5 + tWTR when tRTW
is RL - WL + 2. A pick reaches the pins three cycles after it is made, and F's
check burst reaches the cache RL cycles after F's own record, so the later
fill is chosen after F has returned. Only a parity error on F, or on an
earlier unacknowledged cycle, keeps F pending longer, and then the later fill
must be chosen before that error is reported, at most ``PAR_LAT`` cycles after
F. With ``PAR_LAT`` at 8 this leaves room only at a read latency of a few
cycles. A third fill would need a second write-back after the second fill and
a replay of the third line's write between them, which the test does not
arrange.

``top_ecc_fill_chain_s1`` builds these cases through the ports, and a
testbench probe counts the fills pending on each entry at the cache's ports.
The probe and the write-back probe of ``top_ecc_dr5_s1`` and
``top_ecc_mc2_s1`` run only in the tests that read them.
Six chain rounds at RL 24 cache a group clean, write whole words of its four
lines, and read them with a transient double flip in three. The first line's
retry fills the byte its write left out while the other lines' bytes are
dirty, reads of other groups of the row space the picks, and a second write to
the fourth line holds the write-back until after that fill. Six rounds at RL
4 add a bare parity report on one of the first reads, so reads and fills are
replayed. Six pair rounds at RL 2 and tWTR 1 write one line whole with two
writes, read it with a flip behind reads of another group, and then read a
line of the group that was never filled. The first write is written back
before the second is sent, because a second write to one line is ready only
once the queue shows the first, and in the meantime the reads pass it. The
parity report falls on that line's fill, and the retry's fill is chosen before
the report, so two fills are pending on one entry until the replay. Every read
must return the written data, no error may be logged, every flip must be read,
every report must start one replay, and the pair rounds must leave two fills
pending on one entry. In its last run, in the event-driven simulator, at most
two fills were pending on any entry, and ``FillCountFull`` was not hit in an
earlier run in Verilator. The hold-back of an eighth fill is therefore checked
only by the unit's model and the assertion ``FillHeldBack``.

The write-back probe samples the cache's pick input, which is the command
register, together with the entry's fill count and write-back flags in the
same cycle. A write-back chosen in the cycle its entry's fill returns reaches
the cache after the return and is not counted, because it is no overlap for
the cache. At the default tRTW of 7 the first write-back after a fill is
usually chosen in that cycle, so ``top_ecc_mc2_*`` run at a write latency of
6. There tRTW is 4, and the write-back reaches the cache two cycles before the
fill returns. ``top_ecc_dr5_*`` read the written line eight times, at most 20
cycles apart, while the write-backs go out after the pressure.
