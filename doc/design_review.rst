=============
Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. A second review of the plan added the
cases RC-1 to RC-5. A review of a plan to register the scheduler's chosen
commands before any other unit sees them added DR-15 to DR-19, which every
such design must survive. The change was made with the fixes below, and the
tests of these cases were written before it and pass on both designs. The
protocol models added the cases MC-1 and MC-2, and top-level runs the cases
SC-1 and SC-2. Each row gives the failing case, its
severity, the fix, and the tests and runs that cover it now. A test is named
as its row in ``dv/tests.txt``, where the group tells whether ``make test`` or
``make soak`` runs it, and a unit test's phase or step is named where only
that part drives the case. A proof is named as its target in ``make formal``.
Every test named here has the status pass in ``dv/tests.txt``, except
``top_corner_bank_runs_l64_s2`` among ``top_corner_bank_runs_l*``, which is
known to fail. The Murphi models run with ``make model``, outside CI, and
every case also names a test or a proof.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Sequential streams on both pseudo channels complete lines in the same
       cycle and both write the same reorder-buffer lanes through one port.
     - high
     - Each pseudo channel assembles whole lines, and the two share one write
       port through an arbiter with a two-entry skid buffer.
     - ``unit_rob_dr1_s3``, ``perf_dr1``
   * - DR-2
     - An urgent weak-row entry or a starving miss makes the scheduler pick a
       PRE and a RD to one bank in one cycle, and a tracker fed from behind the
       port register allows two ACTs one cycle apart.
     - high
     - A bank that gets a row command is left out of that cycle's column pick,
       and the tracker sees commands as they are chosen.
     - ``unit_sched_*`` (phases ``dr2_starving_miss`` and
       ``weak_urgent_hits``), ``top_ret_dr2_s1``, ``timing_b8`` (no ACT
       ready inside tRRD or tRC)
   * - DR-3
     - A read issues, then a later write to its line issues and deposits new
       check bytes before the read's data returns, so the read decodes against
       them.
     - high
     - A read keeps its place in the queue until its data has returned, so a
       later write to its line waits.
     - ``unit_sched_*`` (same-line order), ``make model`` (pipeline),
       ``top_ecc_dr3_s1``
   * - DR-4
     - A write that strobes only word 0 skips the read but deposits all eight
       check bytes from stale buffer contents.
     - high
     - Only the check bytes of written words are deposited and written back.
     - ``make model`` (pipeline), ``unit_cbc_*`` (step ``write_alloc``),
       ``top_ecc_dr4_s1``, ``top_ecc_strobes_*``
   * - DR-5
     - A dirty check burst evicted into a queued write-back is invisible to
       lookups, and a later read refills it with old bytes.
     - high
     - The entry stays in the cache until its write-back is acknowledged, and
       write-backs are not held by the watermark while a read waits.
     - ``make model`` (pipeline), ``unit_cbc_*`` (lookups of entries being
       written back, step ``stall_dirty``), ``top_ecc_dr5_s1`` (reads picked
       while their entry is being written back, counted at the cache and
       required on each pseudo channel), ``top_ecc_dr5_small_s2`` in
       ``make soak``
   * - DR-6
     - Commands issued after a parity error are ignored by the device, but
       their clean reports would acknowledge them, so they are never replayed.
     - high
     - Reports acknowledge nothing from an error until the clear pulse, and
       only commands issued after the clear are acknowledged again.
     - ``make model`` (replay), ``unit_phy_port_*`` (errors inside the report
       latency), ``top_replay_dr6_s1``, ``top_replay_random_*``,
       ``top_corner_dr6_weak_s1`` (weak-row ACTs inside the report latency),
       ``replay_bmc`` (no acknowledged cycle sent again)
   * - DR-7
     - A retried read inserted as a new entry lands behind a later write to
       its line, and an uncorrectable read-modify-write answers SLVERR after
       B was sent.
     - high
     - The same entry retries, B stays at queue time, and old words that stay
       uncorrectable are written poisoned and logged.
     - ``unit_sched_*`` (retry by the same entry), ``top_ecc_dr7_s1`` (both
       halves), ``top_ecc_retry_s1`` (re-read by the same entry). The
       pipeline model leaves retries out.
   * - DR-8
     - A change from message mode to table mode stops messages while the 4X
       sweep and the wheel can reach a weak row 8 ms later.
     - high
     - The channel goes to 4X with the old method running for a full 4X
       sweep, switches, and stays at 4X for a period of the new method.
     - ``unit_retention_ctrl_*`` (every mode change and its 4X phases),
       ``top_ret_changes_a_s1`` to ``top_ret_changes_e_s5`` (every change
       under the retention checker, weak rows at the worst phase). Change a
       runs in ``make test`` at a retention scale of 256, and its full-length
       run ``top_ret_changes_a_long_s1`` and changes b to e run in
       ``make soak``
   * - DR-9
     - A PHY update window held for two tREFI with refreshes owed pushes rows
       past their retention.
     - high
     - Owed refreshes and soon-urgent deadline entries are served before the
       acknowledgement, and the window has a maximum that is logged on
       overrun.
     - ``unit_power_*``, ``top_upd_owed_s1`` (refreshes owed),
       ``top_upd_deadline_s1`` (deadline entries near urgent),
       ``top_upd_overrun_s1``
   * - DR-10
     - At 32 banks of 65,536 rows with 10 % weak rows a one-wire sideband
       carries 187 % of its capacity, and a table entry needs 33 bits.
     - high
     - A four-wire sideband, 39-bit table entries, deadline entries above host
       misses while the queue is more than half full, and a window bound and
       a limit of frames for one bank per window for each geometry in the
       specification.
     - ``top_corner_bank_runs_l13_s8`` in ``make test``, with the frames in
       runs for one bank at the limit, and ``top_ret_dr10_s1`` (10 %,
       retention divided by 256) in ``make test`` and
       ``top_ret_dr10_long_s1`` (10 %) and ``top_ret_dr10_half_s2`` (5 %) in
       ``make soak``, with the base die sending within 10 % of the
       specification's rate in steady state and in no bank order. Longer runs
       are measured in ``make soak``
       (``top_corner_bank_runs_l*``), where runs of 64 fail and are listed as
       a known issue.
   * - DR-11
     - 10 % weak rows at the default geometry is six times the 8,192-entry
       table.
     - high
     - The specification limits table mode to 8,192 weak rows per channel;
       larger populations use a device-initiated mode.
     - ``top_ret_dr11_s1`` (8,192 entries, retention divided by 32, with
       host traffic that fills every tFAW window, in ``make soak``), and
       ``top_ret_mode_table_s1`` in ``make test``
   * - DR-12
     - At 32 banks per-bank refresh takes 10.2 % of the ACT slots, so random
       reads cannot reach 90 % of the tFAW bound.
     - medium
     - Only the default geometry carries the targets, and random workloads at
       32 banks use all-bank refresh. No adaptive selection was added.
     - ``perf_dr12``, figure reported
   * - DR-13
     - A one-cycle walk of an ID chain takes about 3 ns, so one ID returns a
       line every two cycles.
     - medium
     - Each chain latches its successor and its data-present bit a cycle
       ahead.
     - ``unit_rob_dr13_s4``, ``perf_dr13``, ``make synth
       SYNTH_TOP=bhm_rob``
   * - DR-14
     - A frame arriving after self-refresh entry has no rule, and a reset
       after a parity error leaves the device ignoring commands.
     - medium
     - Self-refresh waits for idle receivers and empty deadline queues, and
       initialization starts with a parity-clear pulse.
     - ``unit_power_*`` (entry waits for idle receivers and empty queues),
       ``top_power_sr_supplemental_s1``, ``top_corner_sr_frames_s1`` (frames
       in self-refresh), ``unit_init_*`` (clear pulse first),
       ``top_replay_reset_s1`` (reset during a recovery)
   * - DR-15
     - A read hits a clean check-burst entry, and in the next cycle a read of
       another group misses and allocates and refills the same entry, so the
       first read decodes against the other group's check bytes.
     - high
     - The cache's lookup and allocation count the pick in the command register
       as applied, so its pin is seen in the cycle after the choice.
     - ``top_pipe_cbc_realloc_s1`` (a single-bit flip in the hit line, the
       miss swept 0 to 24 cycles behind it with the cache full and the hit
       entry the oldest, one hit and 17 misses per round counted by the cache)
   * - DR-16
     - A read of a line is inserted in one of the two cycles after the
       full-line write to that line is picked, forwards from the write's
       buffer slot, and the slot has already been given to another write.
     - high
     - The forwarding attach is undone against the write burst in the command
       register as well as against the pick of the insert cycle.
     - ``top_pipe_fwd_after_pick_s1`` (write buffer kept full, the AR swept
       over 14 cycles from the ACT of the written row, across the write's
       pick)
   * - DR-17
     - One pseudo channel takes PDE or SRE in the cycle an exit condition
       arrives on the other, so one lane stays in the low-power state while
       the other runs.
     - high
     - The power unit decides from the registered takes, and once either pseudo
       channel has taken an entry it completes it on both and then exits.
     - ``top_pipe_power_take_s1`` (a read, or for self-refresh also a
       sideband frame, swept around the entry on each lane)
   * - DR-18
     - A command is chosen in the cycle a parity error report arrives, or in
       the cycle before the controller holds, and reaches the pins outside
       the frozen unacknowledged set, so it is neither acknowledged nor
       replayed.
     - high
     - The command register is the PHY port's launch stage, so it counts in the
       drain, in idle, in the read-tag count and in the replay buffer's depth.
     - ``top_pipe_parity_hold_s1`` (64 reports swept across traffic, every
       ignored cycle replayed in order with its records together, no executed
       write sent again)
   * - DR-19
     - Readiness corrected for commands in flight is one cycle conservative,
       or one cycle early, on a timing rule.
     - high
     - The tracker times every rule from the choice and masks its readiness for
       the command in the register (``doc/microarchitecture.rst``, Command
       register).
     - ``top_pipe_exact_gaps_s1`` (the smallest gap on the pins equals the
       programmed value for every rule that host traffic drives to its limit),
       every top-level test under the device checker (no gap too small)
   * - RC-1
     - With RL 8, WL 3 and no read-to-write rule, a WR five cycles after a RD
       drives the data pins in the same cycle as the read burst.
     - high
     - tRTW (default 7, RL - WL + 1 plus a turnaround cycle) in the tracker,
       the timing table and the device checker; tWR and tWTR count from the
       end of write data.
     - ``unit_refresh_timing_*``, ``unit_dev_model_s1``, ``timing_b8``
       (tRTW), every top-level test under the device checker
   * - RC-2
     - A write waiting for its W data blocks a later read, and a copy engine
       that drives W from R data hangs.
     - high
     - A write enters the order when its data is complete, and reads have a
       path to the queues that no write waiting for data or a slot can block.
     - ``unit_host_port_*`` (copy-engine phase), ``top_copy_engine_s1``
   * - RC-3
     - A reset during self-refresh or power-down leaves the device in that
       state, and initialization issues nothing that wakes it.
     - high
     - Initialization issues PDX and SRX after the clear pulse and waits the
       longer exit time before the programmed steps.
     - ``unit_init_*``, ``top_reset_self_refresh_s1``,
       ``top_reset_power_down_s1`` (device placed in the state at the reset),
       ``top_power_reset_sr_s1`` (state entered by the controller;
       ``top_power_reset_pd_s2`` in ``make soak``)
   * - RC-4
     - At 2X or 4X the wheel keeps its slot period and fallback adds nothing at
       4X, so weak rows decay with every deadline met.
     - high
     - The wheel's slot period is divided by the temperature rate, fallback
       runs at four times the temperature rate, and the device model scales
       retention with temperature.
     - refresh engine rate shift in ``unit_refresh_engine_*``,
       ``unit_retention_ctrl_*`` (wheel at 1X, 2X and 4X),
       ``top_ret_temp_table_s1``, ``top_upd_refresh_fb16x_s3`` (fallback at
       four times the temperature rate), and ``top_ret_temp_message_s2`` and
       ``top_ret_temp_fallback_s1`` in ``make soak``
   * - RC-5
     - A second parity error during recovery loses the list of rows to reopen,
       and the replayed WR meets a closed bank.
     - high
     - The open-row table is updated only by acknowledged commands of the
       original stream and of replay, never by the recovery's own commands.
     - ``make model`` (replay), ``unit_phy_port_*`` (second errors),
       ``top_replay_rc5_act_s2``, ``top_replay_states_s1`` (second errors on
       the recovery's PREA and on a replayed WR), and
       ``top_replay_rc5_prea_s1`` and ``top_replay_rc5_wr_s3`` in
       ``make soak``
   * - MC-1
     - A write allocates a check-burst entry without a fill, and a later read
       of another line of the group hits it and decodes against bytes that
       were never filled.
     - high
     - A hit whose check bytes are not valid issues a fill, which never
       overwrites a dirty byte.
     - ``make model`` (pipeline), ``unit_cbc_*`` (step ``write_alloc``),
       ``top_ecc_mc1_s1``
   * - MC-2
     - A fill issued before a write-back's write returns after the write-back
       was acknowledged and overwrites the now-clean bytes with their old
       values.
     - high
     - A fill also skips every byte that was dirty when the fill was issued.
     - ``make model`` (pipeline), ``unit_cbc_*`` (steps
       ``fill_after_write_back``, ``retry_skipped_fill`` and ``fill_chain``),
       ``top_ecc_mc2_s1`` (write-backs picked while a fill of their entry is
       out, counted at the cache and required on each pseudo channel). At the
       default timing no fill is still out when a write-back is acknowledged,
       so the top level meets the case only at the pick, where the dirty bytes
       are cleared, and the acknowledged order is reached in ``unit_cbc_*``
       alone
   * - SC-1
     - A starving write head turns the read/write direction to writes while
       only reads have row hits, and the hand-over to the direction with hits
       turns it back in the next cycle. Stage 1 offers the candidates and
       precharge wants of the previous cycle's direction, so every pick meets
       the wants of the other direction, rows are opened for reads and
       closed for writes, and no column command issues.
     - high
     - A new direction is kept for a second cycle, and a starving head takes
       its direction and keeps it until it issues.
     - ``unit_sched_livelock_s1``, ``unit_sched_livelock_small_s2``
       (``livelock_rmw_*``), ``sched_bmc`` in ``make formal``
   * - SC-2
     - In table mode at 8,192 weak rows under host reads that fill every tFAW
       window, a REFpb chosen only in a cycle in which tRRD and tFAW allow it
       is shown a cycle later, a host ACT takes each slot first, and the
       claimed bank stays held with its weak-row entries until refresh turns
       urgent, so the wheel meets a full deadline queue and falls back to 4X.
     - medium
     - The REFpb is chosen on the bank's own state (closed, past tRP, no
       REFpb running) and shown while the tracker allows it. This needs the
       direction rule of SC-1, without which two runs hung.
     - ``top_ret_dr11_s1``, ``top_ret_fb_strobe_gap_s2``,
       ``top_corner_faw_act_s1``, ``unit_refresh_timing_*`` (the tracker's
       idle flag)
