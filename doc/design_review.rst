Design review
=============

Before design work the plan was reviewed by readers who had no part in it and
who had only the requirements and the plan. They worked concrete cases through
it and kept only the faults they could show. The plan was fixed for each of
them (DR1 to DR12). A later reading of the fixed plan added five cases (DR13
to DR17), which were also fixed in the plan before the units were frozen.
The rows from DR18 on are faults found in the RTL by its own tests, by the
top-level tests and by reading the units after they ran together. Each was
fixed in the RTL, or its remaining part is a known issue of the README.
DR64 to DR67 come from a reading of the plan after the scheduler gained an
issue register between the global pick and every unit that follows the
commands, which the scheduler needs to close 2.5 ns at the shipped depth.

The last column names the tests and model runs that exercise each case. Unit
tests are named by unit and section, top-level tests by their test name, and
model runs by their name in ``model/run.sh`` (``make model``), where a fault
run plants the failing case and must be caught.

.. list-table::
   :header-rows: 1
   :widths: 4 34 6 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A write batch starts at the high watermark while its writes are all
       linked behind queued reads, so nothing issues and the batch never ends.
       A lone write below the watermark waits forever under steady reads, and
       writes arriving faster than they drain keep a batch alive while
       guaranteed reads starve.
     - high
     - Minimum and maximum batch lengths. Watermarks count eligible entries
       only. A batch ends at once when it has nothing to issue and the other
       direction has, and after its minimum when the other direction holds a
       starved, urgent or high-tier candidate.
     - Command queue test ``dr1_linked_writes``, ``dr1_blocked_reads``,
       ``dr1_high_watermark``, ``dr1_low_watermark``, ``dr1_lone_write``.
       Channel case ``dr1``. Model ``pick`` and fault
       ``batch_watermarks_only``
   * - DR2
     - The column and row commands of one cycle are not checked against each
       other: RD and PRE to one bank break tRTP, RD and MRR collide on the
       data bus and deliver mode-register data to a port, and an ACT with a
       phase-1 column command at 6400 MT/s has no legal placement.
     - high
     - Pair rules in the global pick: the row command never targets the
       column command's bank, maintenance and power commands only in cycles
       without a column command, an MRR reserves its data slots, an ACT needs
       two free consecutive phases and a spilled ACT-2 takes the next phase 0.
     - Command queue test ``dr2_pair_rules``, ``dr2_maint_bank``. Channel case
       ``dr2``. Model ``pick``
   * - DR3
     - An entry admitted in the cycle its predecessor issues misses the issue
       and waits forever, or links to a reused slot and deadlocks with it. An
       entry admitted in the cycle of an ACT gets a stale bank tag.
     - high
     - Generation bit per slot, link satisfied when its slot is empty or its
       generation changed. Admission tags include the same cycle's commands.
     - Command queue test ``dr3_admit_at_issue``, ``dr3_admit_at_act``. Channel
       case ``dr3``. Model ``pick`` and fault ``stale_admission_tag``
   * - DR4
     - Tiers are one or two cycles old and both channels take tokens, so a
       port with one token issues up to four lines. An unsigned count
       underflows or the debt is forgiven.
     - medium
     - Signed count with bounded debt of at least four lines per direction,
       tier from a count of at least one line, count never above the burst.
     - Regulator unit test (random takes of zero to two lines, debt bound)
   * - DR5
     - An in-order return FIFO per channel into a reorder buffer that takes
       one 256-bit row per cycle blocks heads of the same port and holds each
       read about 15 cycles, so sequential reads stay under 90%.
     - high
     - Reorder buffer in two banks written together, one line per cycle. A
       channel delivers at most half a line per cycle. Return buffer of at
       least 16 lines, reserved at read issue.
     - Top-level test ``seq_read_util``. Channel case ``seq_reads_refresh``
   * - DR6
     - A switch requested from deep sleep skips arming, so the set point
       selects stale mode registers, and a new read wakes the device in the
       middle of the handshake. The power manager parks a channel during the
       drain, and a request during initialization arms in the middle of it.
     - high
     - Arming always runs, after both channels are brought back to the
       active state with every exit time paid. The sequencer owns the power
       state of both channels until the swap. A request during initialization
       is held.
     - Switch unit test (deep sleep, request during initialization).
       Top-level test ``switch_deep_sleep``
   * - DR7
     - Refresh debt at its limit minus one carried across a switch at the
       x1/4 MR4 rate exceeds the limit before the first refresh after the
       exit. An interval counted in old-rate CK stretches after a 1600 to 6400
       switch.
     - high
     - Refresh pulled in from the switch on. Self-refresh entry only when the
       debt leaves room for the intervals up to the first refresh after the
       exit. Interval counted in controller cycles.
     - Switch unit test (debt at limit). Refresh unit test. Top-level test
       ``switch_refresh_debt``
   * - DR8
     - A write accepted in the first cycle after reset is decoded with the
       reset map, software then programs the real map, and a read of the same
       address goes elsewhere. The same happens with a map rewritten under
       traffic.
     - high
     - AW and AR ready low until initialization is done. Map and capacity
       writable only while the block is quiescent.
     - Top-level test ``pre_init``. Regmap unit test (PSLVERR cases)
   * - DR9
     - A SLVERR write has no lines, so its B overtakes an older good write of
       its ID. Unconsumed W beats of an error burst hang the W channel. An
       error read's zero data overtakes an older read of its ID.
     - high
     - In-order B tracker per ID for every burst, W beats of error bursts
       consumed, every error read holds a reorder slot in order.
     - Port unit test (errors on one ID). Top-level test ``errors``. Model
       ``ordering_ids`` and fault ``error_out_of_order``
   * - DR10
     - No read data returns for about 165 cycles during a switch, so a port
       reading at its peak fills a 64-line reorder buffer and AR ready falls
       while the shadow copy is half empty.
     - medium
     - 128-line reorder buffer, per-port cap per channel and copy, buffer of
       at least 2 x channels x cap + 64 lines enforced by PORT_CAP, queue full
       for a port when the copy or its cap is full.
     - Regmap unit test (PORT_CAP refusal). Port unit test (reservation
       limit). Top-level test ``switch_basic``
   * - DR11
     - At 5% random load each access keeps the device out of power-down for
       about 24 cycles against one line per 40 cycles, so residency is about
       55% and the scheduler clock is off at most half the time.
     - high
     - Wake hold (oldest request age or request count, latency-critical
       ports bypass). The power manager issues power-state commands itself.
     - Power unit test (wake hold). Top-level test ``low_power`` (residency
       and scheduler clock enable at 5% random load)
   * - DR12
     - At 1600 to 6400 with a write as the last command, the blackout counted
       from that command is about 76 cycles against 64.
     - high
     - Blackout counted from the end of the last data transfer at the old
       rate. Banks closed by auto-precharge during the drain.
     - Switch unit test (blackout of every switch). Top-level test
       ``switch_basic``
   * - DR13
     - A one-bit slot generation wraps. A request linked to slot 3 waits
       while the slot is reused twice, the second time by a request of its own
       line that links behind it, and the two wait on each other.
     - high
     - A link is cleared for good the first time it is satisfied. The
       generation covers only the cycles between admission and that check.
     - Command queue test ``case1_generation_wrap``. Channel case
       ``generation_wrap``. Model ``pick`` and fault ``link_not_cleared``
   * - DR14
     - Hard-limited entries of a port at a low or zero rate stop the drain of
       a switch, so every port waits in the shadow copies, and a guaranteed
       request linked behind such an entry is blocked without any switch.
     - high
     - The hard limit is ignored for active-copy entries from arming to swap
       and for entries another entry is linked behind. Their lines are
       charged as debt.
     - Command queue test ``case2_limit_follower``, ``case2_limit_drain``.
       Regulator unit test (debt bound). Top-level test
       ``switch_drain_hard_limit``. Model ``ordering_switch`` and fault
       ``no_limit_exception``
   * - DR15
     - The governor arms a switch to a profile that software has only half
       rewritten, so the read latency and the mode registers disagree after
       the swap. A write during the load has the same effect.
     - high
     - Commit bit per profile. A switch or initialization to an uncommitted
       profile waits, and profile writes are refused while it is loaded.
     - Switch unit test (uncommitted profile). Regmap unit test (loading
       refusal)
   * - DR16
     - A write's slot is free at issue, a new write overwrites its data row,
       and the PHY interface reads the row later and sends the new data to the
       old address.
     - high
     - The data row stays reserved until the PHY interface has read it. The
       link is still released at issue.
     - Command queue test ``case4_data_row_held``. Channel case
       ``write_row_reuse``. Model fault ``row_freed_at_issue``
   * - DR17
     - A refresh or the target mode-register writes fall inside the blackout.
       A switch armed at debt 7 of 8 needs an all-bank refresh of about 112
       cycles after the last read, so the blackout is about 155 cycles.
     - high
     - Before admission is redirected the channels are woken, the target mode
       registers written and the refresh debt paid down. No refresh that is
       not mandatory starts once a channel's active copy has emptied.
     - Switch unit test (debt at limit, blackout). Top-level test
       ``switch_refresh_debt``. The blackout still exceeds its budget when
       the PHY relocks faster than tFC, a known issue shown by
       ``switch_unit_fast_relock``
   * - DR18
     - Random reads and writes at 2:1 with both queues kept full at the
       6400 MT/s set. The writes stay above WR_HIGH, so every read batch ends
       at RD_MIN, and a write batch ends after three cycles in which its writes
       wait for tRCD. About 20 lines pass per pair of turnarounds, the
       channel serves more writes than reads, and the data bus is busy 56.5%
       of the time against the 60% target.
     - medium
     - A write batch gives way early only when none of its writes has an open
       or opening row and none can be activated. The row slot opens rows of
       the other direction when the batch has no row command of its own, and
       in the last commands of a batch. Under full queues the batch lengths
       set the mix, so the 2:1 test runs read batches of at least 32 and write
       batches of at most 16.
     - Top-level tests ``rw_util``, ``rw_util_seed2`` and ``rw_util_seed3``
       (utilization and the read to write mix of the window). Channel case
       ``random_read_write_2to1``, which prints the lost data slots by cause
   * - DR19
     - A lone read reaches a channel parked in power-down under the wake hold
       (WAKE_AGE 320, WAKE_COUNT 6). The hold compares WAKE_AGE with the
       oldest age from stage 1, which is gated while the channel is parked,
       so the age stays at zero and the channel wakes only on the sixth
       request or a due refresh. One read of 6141 took 638 cycles.
     - medium
     - The power manager counts the age of the oldest request itself, from
       the end of the empty queue. The power section states the wake bound.
     - Power unit test (wake at the age bound). Channel case
       ``exit_admit`` (wake bound). Top-level tests ``low_power`` on two
       seeds
   * - DR20
     - Requests reach a parked channel that then waits out tXP, tXSR or
       tXDSM. If admission followed the scheduler clock, ready would stay
       low for up to tXDSM (about 190 us) with the queues empty.
     - medium
     - None needed in the design, because the admission copy is clocked
       whenever a request is offered. The flow-control section states that
       the power state is no reason for ready to fall.
     - Channel case ``exit_admit``, which fails on a copy whose admission
       closes while the power manager holds the scheduler
   * - DR21
     - A switch drains a queue whose last accesses close their banks by
       auto-precharge. The sequencer still issues PREA, whose tCMDPD holds
       SRE back, and it ends the frequency handshake only once tFC has
       passed. SRE came 30 to 62 cycles after the last data.
     - low
     - PREA only for a bank left open, so SRE waits only for the timing
       parameters. The handshake ends after the relock and SRX alone waits
       for tFC. The waits after the relock take their phase margin from
       the target rate.
     - Switch unit test (banks closing by auto-precharge, step times).
       Top-level tests ``switch_basic`` on both builds. The blackout still
       exceeds its budget when the PHY relocks faster than tFC, a known
       issue shown by ``switch_unit_fast_relock``
   * - DR22
     - Two IDs read on one port. The first line of an ID 1 burst arrives and
       the burst starts, then its second line waits on a row conflict. The
       burst cannot send its next beat, and R of ID 2, whose burst is
       complete in the reorder buffer, waits behind it although AXI leaves
       the order between IDs free.
     - medium
     - A burst starts only once every line it reads is present. Per-burst
       counts of missing lines, kept in flops, give a complete bit per burst,
       and the pick takes round-robin among the oldest unstarted burst of
       each ID whose bit is set.
     - Port unit test (read return across IDs) and its checker's
       ``a_started_complete``
   * - DR23
     - The reorder buffer is full and a read burst is offered. The port takes
       it into its decode stage, where it waits for space with AR ready low,
       so an AR is accepted without its reorder reservation and ready falls
       one burst late.
     - medium
     - AR is accepted only when the unreserved lines, less those of the burst
       in the decode stage, cover the offered burst. Ready comes from
       registers, so an AR counts as the largest burst (64 lines) in its
       first cycle. The specification states each reason for AW and AR ready
       to fall, and the port checker asserts that ready falls for those
       reasons and no other.
     - Port unit test (reservation limit, write burst limit) and its
       checker's ``a_ar_room``, ``a_ar_take_exact``, ``a_aw_room`` and
       ``a_aw_take_exact``, which judge the port taking bursts from its
       slices (DR64)
   * - DR24
     - Hot lines with RFM keep one bank's page hits flowing while its refresh
       is at the debt limit. The refresh blocks only ACTs, so each RD or WR
       restarts tRTP or tWRPRE, its PRE waits past the next tick and the debt
       reaches 9 to 11 against a limit of 8.
     - high
     - An urgent refresh (debt at DEBT_LIMIT) also blocks RD and WR to its
       banks in the global pick, from the cycle after the tick, and its PRE
       or PREA issues ahead of the pick. Its REF command then issues within
       a bound W of the timing parameters, and the specification requires W
       to fit in one refresh interval.
     - Channel cases ``dr3`` (``channel_refresh_debt``) and
       ``refresh_hot_bank``. Command queue test (no column command to a
       blocked bank). Refresh checker (debt limit, urgent block) in every
       testbench with a refresh manager. Proof ``refresh``
   * - DR25
     - At a debt limit of 1, the power manager enters self-refresh in the
       cycle a tick raises the debt to the limit, because the debt was 0 and
       nothing was due in the cycle before. The device leaves self-refresh
       just before the next tick and the debt ends one over the limit.
     - high
     - The refresh manager signals a refresh due in the cycle of a tick that
       brings the debt to DEBT_LIMIT, so no self-refresh entry starts then.
     - Refresh unit test ``refresh_limit_unit`` (entries around each tick at
       limits 1 to 3). Proof ``refresh`` (every limit from 1 to 15)
   * - DR26
     - An MR4 read (or the last read of a drain) leaves the device bus quiet
       while its data is still on its way back through the PHY, which may
       take up to 16 cycles after the enable. SRE and the FSP-OP write follow
       at once and the frequency change starts with the data in flight, so
       the read data or MR4 code is lost.
     - high
     - The PHY interface reports when it holds no write data to send and no
       read or MRR data to receive. The sequencer starts the handshake only
       then. The switch checker asserts it for every handshake.
     - Switch unit test (read data returning after the device transfer),
       which fails on a copy without the wait. Top-level tests
       ``mixed_small_b`` and ``governor_large``
   * - DR27
     - Under heavy load the DFI watch of the top-level tests reported
       blackouts of 334 to 743 cycles against budgets of 243 to 272. The
       watch took the start at the self-refresh entry of channel 0 while
       channel 1 was still draining, and the relock of channel 0 while the
       handshake ends at the slower channel. From the last data on either
       channel, only the device rules remain (write recovery and tRPpb to
       SRE, tFC or the relock, tXSR, tZQLAT), and no refresh or
       mode-register write falls after the last data.
     - medium
     - None needed in the design. The watch takes the last self-refresh
       entry of any channel and the longest relock. The specification
       states both. The blackout still exceeds its budget when the PHY
       relocks faster than tFC.
     - Top-level tests ``switch_basic_large`` (step times) and
       ``governor_large``. Known issue ``switch_unit_fast_relock``
   * - DR28
     - A refresh mandatory at arming ends tRFC after its command, but the
       blackout counter started at the command. The DFI watch also read
       CNT_BLACKOUT_MAX against its own figure taken at channel 0, 362
       against 537 cycles.
     - low
     - The counter waits for tRFC of the active set after the mandatory
       refresh. The specification states that the counter runs to the swap
       and how much longer the DFI figure is.
     - Switch unit test (blackout against its reference model). Top-level
       test ``counters_large``
   * - DR29
     - PHY_OSC_INTERVAL is 2,000 cycles and PHY_OSC_RUNTIME 256. The
       interval timer starts only after the count has been read, so OSCSTART
       comes every 2,286 to 2,387 cycles at 6400 and 1600 MT/s, the interval
       plus the run plus the reads.
     - medium
     - The interval runs from one OSCSTART to the next. When the count of a
       run has not returned by the end of the interval, the next OSCSTART is
       requested 5 cycles after it returns, and the interval runs from there.
       The register table and the PHY maintenance section state the rule.
     - PHY interface unit test (exact OSCSTART and MRR request times, with an
       interval shorter than the run in odd segments). Top-level tests
       ``phy_maintenance_6400`` and ``phy_maintenance_1600``
   * - DR30
     - At 1600 MT/s under fill and write traffic, the MRR of MR35 and MR36
       comes 460 to 2,182 cycles after OSCSTART. An MRR needs a cycle without
       a column command and read timing in every bank group (tWTR_L after a
       write, 30 cycles at 1600 MT/s), which steady column traffic never
       leaves. A refresh request that waits for its own timing also keeps a
       ready OSCSTART or MRR from its slot for up to 400 cycles.
     - medium
     - Once an oscillator MRR has waited 8 cycles, the scheduler issues no
       new column command until the MRR of MR36 has issued. An oscillator
       command takes the slot of a refresh request that cannot issue in that
       cycle. The PHY maintenance section gives the bound T_OSC as a formula
       of PHY_OSC_RUNTIME, tWTR_L, tCCD_L and tMRR.
     - Top-level tests ``phy_maintenance_6400`` and ``phy_maintenance_1600``
   * - DR31
     - The governor's step down from 6400 falls due while a SWITCH write to
       1600 is still in the register file's pipeline or held in
       STATUS.PENDING, which the governor did not watch. Its request reaches
       the sequencer behind the software request, so either it replaces the
       software target (one switch to 3200) or it is held and runs after the
       swap (1600, then an unrequested step up to 3200).
     - medium
     - The governor stops for a switch from the cycle the register file takes
       a SWITCH write with REQ set, through STATUS.PENDING and
       STATUS.SWITCH_BUSY, and drops a decision that meets such a request in
       its own cycle. It then starts new windows. A tie goes to software.
     - Governor unit test (switch requests around the governor's own step
       down). ``top_governor_race_small``
   * - DR32
     - With a refresh debt at the start of a switch, the sequencer armed in
       the cycle after the REFAB that brought the debt to zero. When the
       active copies were empty then, the blackout started at arming, and
       the tRFCab of that preparation refresh (112 cycles) fell inside it
       before self-refresh entry could go. CNT_BLACKOUT_MAX read 419 to 437
       cycles against budgets of 355 to 376.
     - medium
     - The preparation ends, and the switch arms, only once the tRFC of the
       last refresh paid on each channel has passed, whether the sequencer or
       the refresh manager issued it. While the switch prepares, the refresh
       manager pulls refresh in only down to a debt of zero and drops a
       refresh job that the sequencer has already paid, so that no refresh
       starts during that wait. While a refresh is urgent, the sequencer
       withdraws its own PREA or REFAB, which page hits to other banks can
       hold off, so that the urgent refresh is not queued behind it.
       CNT_BLACKOUT_MAX now reads 312 to 356 cycles in the same runs.
     - Top-level tests ``top_refresh_guarantee_ab_s1`` and
       ``top_refresh_guarantee_pb_s1`` (CNT_BLACKOUT_MAX)
   * - DR33
     - Per-bank refresh every 97 cycles under steady traffic while MR4
       reports twice the nominal rate. The interval falls to 48 cycles, but
       an urgent REFPB can wait up to 60 cycles at 6400 MT/s (tRFMpb after an
       RFM, tWRPRE and tRPpb before it), so the next tick came first and the
       debt stood at DEBT_LIMIT + 1 for about 17 cycles. No register refused
       the setting and nothing fell back.
       Separately, the refresh manager paid back one postponed command per
       interval in self-refresh, where the device refreshes itself but makes
       up nothing postponed, so after an idle self-refresh the device was
       owed up to 3 commands more than the count (10 against 7).
     - high
     - The debt is frozen in self-refresh, as the architecture has it.
       With PER_BANK set, the urgent refresh is a REFAB, worth a whole round,
       one interval below DEBT_LIMIT at twice the rate and two below it at
       four times the rate, and once the debt has passed DEBT_LIMIT. A
       per-bank job that becomes urgent turns into a REFAB in place. An MR4
       read that returns a faster code keeps the part of the interval that
       has passed. The Refresh section gives the programming rules for each
       case.
     - Refresh unit test (fallback at twice and four times the rate, REFAB
       worth a round). Proofs ``refresh`` and ``refresh_limit2``. Top-level
       tests ``top_mixed_large_a``, ``top_mixed_small_a`` and
       ``top_mixed_small_b``
   * - DR34
     - Software switches from per-bank to all-bank refresh under traffic. The
       debt of up to DEBT_LIMIT REFPB was carried over as REFAB, and a REFAB
       with PER_BANK set was clamped at minus CREDIT although it refreshed
       every bank, so the device saw refresh pulled in past CREDIT.
     - medium
     - A change of PER_BANK or REF_INTERVAL restarts the debt at zero with a
       new interval and drops a refresh that has not issued. A REFAB with
       PER_BANK set lowers the debt by 16, and CREDIT limits only the pull-in.
       The specification tells you to make the change with no debt.
     - Refresh unit test (change of unit and of interval). Top-level test
       ``top_mixed_large_b``
   * - DR35
     - Mixed traffic with MR4_INTERVAL of 2,500 cycles. The MR4 read had no
       bounded wait for a cycle without a column command, an RFM could go
       ahead of it, and a due MR4 read neither woke self-refresh nor stopped a
       walk into it. Reads came 3,862 to 5,056 cycles apart, mostly because
       the read waited in self-refresh or deep sleep for the next traffic.
     - medium
     - The scheduler's hold of column commands for a waiting oscillator MRR
       also covers the MR4 read, which starts ahead of an RFM. A due MR4 read
       wakes the device from every parked state. The Refresh section gives
       the bound T_MR4.
     - Refresh unit test (MR4 wake from self-refresh). Power unit test (MR4
       read in self-refresh and during the walk into it). Top-level tests
       ``top_mr4_temperature`` and ``top_mixed_small_a``
   * - DR36
     - DEBT_LIMIT 1, CREDIT 0 and SR_EN set. The power manager has started
       its walk into self-refresh when a tick makes refresh urgent, and the
       walk goes on because a due refresh was ignored once it had started,
       so the device entered self-refresh at the limit. A due oscillator run
       also neither woke power-down nor enabled the scheduler clock, so its
       commands waited for the next traffic.
     - high
     - An urgent refresh stops the walk, and no PDE or SRE issues in the
       cycle in which a wake appears. A due oscillator run wakes power-down,
       keeps the channel out of it and enables the scheduler clock. The
       refresh proofs now assume only what the power manager ensures, that
       self-refresh is entered with no urgent refresh.
     - Power unit test (urgent refresh in the ACTIVE cycle after PDX,
       oscillator run in power-down and on the walk). Proofs ``refresh`` and
       ``refresh_limit2``
   * - DR37
     - A switch prepares with a refresh debt while the active copy streams
       page hits. Every new column command pushes the tRTP or tWR of the
       sequencer's PREA out, so the PREA and the REFAB after it wait until
       the queue runs dry, and the debt is paid after the last data. The data
       bus then carries nothing for 470 to 487 cycles with per-bank refresh
       and up to 1,259 cycles with all-bank refresh before the swap, against
       budgets of 355 to 376.
     - medium
     - Once the sequencer's PREA or REFAB has waited 8 cycles on a channel,
       the scheduler issues no new column command or ACT there until that
       REFAB has issued, as it does for an urgent refresh. The debt is paid
       between the queued requests, and the drain that follows ends with the
       last transfer. Switches that streamed through their preparation now
       show 339 to 358 cycles from the last transfer in the same runs.
     - Switch unit test (debt under streaming hits, bounded wait for the
       hold). Top-level tests ``top_refresh_guarantee_pb_s1``,
       ``top_refresh_guarantee_pb_s2``, ``top_refresh_guarantee_ab_s1`` and
       ``top_refresh_guarantee_ab_s2``
   * - DR38
     - The sequencer took the end of a refresh manager's refresh from a drop
       of the reported debt. A REFPB in the cycle of a refresh tick leaves
       the debt unchanged, so its tRFCpb is not timed, and the switch can arm
       while that refresh still runs.
     - low
     - The sequencer times tRFCab of the active set from every REFAB and
       tRFCpb from every REFPB on the channel's command path, whoever issued
       it, and takes the longer one when both kinds issue in one cycle.
     - Switch unit test (arming only after the last refresh, with refreshes
       that the channel pulls in itself)
   * - DR39
     - The active copies run dry on their own 31 cycles into a preparation
       that owes an all-bank debt of 8. The eight REFABs follow the last
       transfer, and the DFI shows 1,241 cycles from the last transfer to
       the first command at the new rate against a budget of 364, while
       CNT_BLACKOUT_MAX, which counts from arming, reads 316. Requests that
       arrive meanwhile wait for these refreshes.
     - low
     - None in the design. The debt must be paid before arming (DR17), and
       with empty copies the blackout starts at arming. A testbench that sees
       only the DFI cannot tell when the copies emptied, so it counts from
       the last transfer, and the run stays a known issue.
     - Top-level tests ``top_refresh_guarantee_ab_s2`` (1,241 cycles) and
       ``top_refresh_guarantee_pb_s2`` (490 cycles against 376), both known
       failures
   * - DR40
     - At 1600 MT/s with per-bank refresh, MR4 doubles the refresh rate, so a
       REFPB falls due every 48 cycles while tRFCpb is longer. A switch
       prepares with a debt of 7. The scheduler hold of DR37 is taken, the
       PREA waits for the tRFCpb of the last urgent REFPB, and the debt
       reaches its limit first. The urgent REFPB ends the hold, the hold is
       taken again 8 cycles later, and so on. The queued reads get a few
       cycles in 48 and stop returning.
     - high
     - Once urgent refreshes have ended the hold three times, no hold is
       taken on that channel before the sequencer's REFAB. With refreshes
       that fall due faster than tRFCpb the preparation then waits as it did
       before the hold, while the queue is served. Such refresh settings
       break the specification's refresh programming rule, and the
       preparation then waits for about 73,000 cycles in this run, as it did
       before the hold.
     - Top-level test ``top_mixed_large_a`` (all read data returns; the run
       stays a known failure for its refresh debt)
   * - DR41
     - With DEBT_LIMIT 1 and per-bank refresh every 100 cycles, the room for
       the intervals from self-refresh exit to the swap is larger than
       DEBT_LIMIT. The sequencer paid the debt only down to zero, because the
       refresh manager reports no debt below zero, and the debt reached 2
       between self-refresh exit and the swap.
     - high
     - The sequencer follows each channel's debt below zero from the reported
       debt, the refresh commands on the channel and REF_INTERVAL, and enters
       self-refresh only at or below DEBT_LIMIT minus the room. It pulls
       refresh in during the preparation down to two below that threshold,
       within CREDIT with all-bank refresh. The room is counted at
       REF_INTERVAL with MR4_EN clear, and up to the first refresh after the
       swap.
     - Top-level tests ``top_switch_debt_limit_pb``,
       ``top_switch_debt_limit_ab`` and ``top_switch_debt_limit_small``
       (device debt at most 1 at DEBT_LIMIT 1). Switch unit test (drain
       refresh only without room)
   * - DR42
     - With DEBT_LIMIT 1, a drain of about 1,000 cycles spans several refresh
       intervals. An interval that ends between the last data and
       self-refresh entry makes a refresh urgent, and its tRFCab lands in the
       blackout: 462 cycles against 373 with all-bank refresh.
     - medium
     - While requests remain in the active copy, the sequencer also pulls
       refresh in, between the requests, whenever one more interval could
       leave the debt less than two below the self-refresh threshold. With
       MR4_EN clear, once the sequencer has seen the debt rise, it knows when
       each interval ends, and this holds for a drain of any length. With
       MR4_EN set it cannot tell when intervals end below zero, so a drain
       that outlasts the pull-in that CREDIT allows can still end with an
       urgent refresh. The pull-in lengthens the drain at DEBT_LIMIT 1
       (1,000 to about 2,500 cycles in these runs).
     - Top-level tests ``top_switch_debt_limit_ab``,
       ``top_switch_debt_limit_pb`` and ``top_switch_debt_limit_small``
       (blackouts within budget)
   * - DR43
     - A switch from 6400 to 3200 MT/s with a PHY that relocks in 64
       cycles, shorter than tFC (100 cycles). From the last data the
       blackout takes 25 cycles to SRE (tWRPRE and tRPpb after the last
       write), 1 to the FSP-OP write, 101 to SRX (tFC and one cycle, because
       the write may sit on phase 1 at 6400), 115 to ZQLATCH (tXSR) and 15
       to the first queue command (tZQLAT and the scheduler's restart after
       the swap), 257 cycles against a budget of 243.
     - low
     - None in the design. tFC must pass between the FSP-OP write and SRX,
       so the blackout is at least tFC plus tXSR plus tZQLAT plus the drain
       tail, and a relock below about 78 cycles at these timing sets leaves
       it over budget. At most about three cycles are not set by a timing
       parameter.
     - Unit test ``switch_unit_fast_relock`` and top-level test
       ``top_counters_small``, both known failures
   * - DR44
     - After the refresh manager gained the all-bank fallback, the debt
       restart and the registered activation count, the refresh proof at
       DEBT_LIMIT 2 to 15 timed out at its 30-minute limit in ``make formal``
       in CI, where it shares the machine, and the proof at DEBT_LIMIT 1 took
       about 20 minutes there. PDR had to relate an 18-bit interval count to
       a period scaled by the MR4 code, over every debt value.
     - medium
     - The debt proofs cut the interval counter, its period, the MR4 timer and
       the activation counters to free values and assume two tick bounds in
       their place, the shortest interval between ticks and the same interval
       weighed by the MR4 code. Two tick proofs show both bounds on the real
       counter, and the bound checker checks them at the programmed interval.
       Every property, DEBT_LIMIT range and interval range is kept, and the
       proofs stay unbounded. The Formal proofs section gives the settings.
     - Proofs ``refresh``, ``refresh_limit2``, ``refresh_tick`` and
       ``refresh_tick_limit2``. Channel test ``channel_refresh_debt`` and
       every top-level test (tick bounds in ``chn_refresh_formal_chk``)
   * - DR45
     - DEBT_LIMIT 1, per-bank refresh, and tXSR plus tZQLAT longer than
       REF_INTERVAL / 4, so the switch's self-refresh room is two intervals.
       The sequencer enters self-refresh at a debt of zero, two ticks fall
       between the exit and the swap, and the debt reaches 2. The refresh
       proofs pass because their harness lets at most one tick fall in that
       window, which a room of one interval gives.
     - high
     - The Formal proofs section states the refresh proofs' assumptions on
       the sequencer, so that the debt at self-refresh entry plus the ticks
       before the swap must stay within DEBT_LIMIT. The sequencer must keep
       to that rule at a DEBT_LIMIT below its room as well, which DR41
       does. A proof of the sequencer's side of the rule is not made.
     - Top-level test ``top_switch_debt_limit_pb``
   * - DR46
     - The timing engine takes the rate from a register one cycle after the
       sequencer changes it, so that the rate decode leaves the path into the
       readiness registers. At the swap from 6400 to 3200 MT/s, the readiness
       of the first cycle at the new rate was computed for two phases per
       cycle, and the readiness registered in that cycle still used the old
       step and phase mask. A refresh on phase 1 in either cycle breaks the
       new rate's command slots, and the engine ages its counters by two CK
       in a cycle that carries one.
     - high
     - The engine blocks every command in the cycle of a rate change, as
       before, and registers no readiness in that cycle, so that the next
       cycle is blocked too. A bound assertion fails on any command in these
       two cycles. A counter still running at a swap from 6400 MT/s loses one
       CK too many in the cycle of the change. The swap follows the
       sequencer's own waits for the commands it issued, so none runs then,
       but no assertion checks this.
     - Timing unit test, proofs ``timing_6400``, ``timing_3200`` and
       ``timing_1600``, top-level tests ``top_switch_basic_large`` and
       ``top_switch_basic_small``
   * - DR47
     - AR ready is computed from registers only. With the room of the
       reorder buffer registered a cycle ahead, a burst accepted in one cycle
       would enter the decode stage before its line count is known to the
       register, and an AR of 64 lines offered in the next cycle would be
       taken with 100 lines unreserved after a 64-line burst.
     - high
     - The registered room leaves out a burst taken in its cycle. In the
       next cycle the check asks for that burst's lines and the largest
       burst's, a sum formed without a carry, and in every other cycle for
       the offered burst's count as before. AR ready still falls exactly when
       the reorder buffer cannot take the burst.
     - Port unit tests ``port_unit`` and ``port_unit_1ch`` (the port
       checker's AR ready assertions in both directions) and the top-level
       read tests
   * - DR48
     - The sequencer rebuilt each channel's debt below zero from the status,
       which shows it clamped to 0 to 15, and from the refresh commands and
       REF_INTERVAL. With MR4_EN set it could not tell when intervals end
       below zero, so a drain that outlasted the pull-in that CREDIT allows
       could end with an urgent refresh inside the blackout. With PER_BANK
       set, its lower bound could lag the debt, so a REFAB pulled in on that
       bound could take the debt below minus 18. Both cases were found by
       reading the sequencer, and no test reached them.
     - medium
     - The refresh manager gives its signed debt to the sequencer, which
       compares it where it compared the two bounds. The thresholds, the
       CREDIT floor and the per-bank floor of minus 2 are unchanged, so a
       REFAB pulled in with PER_BANK set leaves the debt at minus 18 or above.
     - Unit tests ``switch_unit``, ``switch_unit_done`` and
       ``switch_unit_margin`` (no sequencer REFAB below minus CREDIT),
       ``refresh_unit`` (signed debt against the status). Top-level tests
       ``top_switch_*``, ``top_refresh_rules_*`` and ``top_mr4_temperature``
   * - DR49
     - An MR4 read that fell due while a pulled-in per-bank refresh waited on
       tpbR2pbR went after that refresh, up to 9 cycles past its bound at
       6400 MT/s and 6 at 3200 MT/s.
     - medium
     - A due MR4 read takes the place of a refresh that is not urgent, or of
       an RFM, once that job's current command has issued, and the read is
       requested one cycle earlier.
     - Top-level tests ``top_mr4_pull_in_3200``, ``top_mr4_pull_in_6400``,
       ``top_refresh_pull_in`` and ``top_mixed_*`` (the device model's MR4
       bound)
   * - DR50
     - With PER_BANK set the fallback REFAB, which pays a whole round, could
       take the debt below minus CREDIT, so the controller pulled in more
       refresh than programmed.
     - medium
     - The REFAB waits, with its banks closed, until the debt is at least
       16 minus CREDIT, or DEBT_LIMIT where that is lower. The programming
       rules ask for DEBT_LIMIT plus CREDIT of at least 16 with PER_BANK and
       MR4_EN set. The sequencer's REFAB before a switch keeps its floor of
       minus 18, which the README lists.
     - Unit test ``refresh_unit``, the refresh checker's ``a_refab_round``
       and ``a_debt_credit`` in every top-level test, top-level test
       ``top_refresh_readme_set``
   * - DR51
     - An urgent REFAB could wait for a power-down exit or for an update
       window to close, so the window W_AB of the Refresh section exceeded
       three quarters of REF_INTERVAL at the README's settings.
     - medium
     - Refresh that is one nominal interval from urgent refuses new
       power-down entries and update windows and wakes power-down, a waiting
       update window gets the refresh paid first, and self-refresh is entered
       only with nothing owed.
     - Top-level tests ``top_refresh_readme_set`` and ``top_sr_walk_due``,
       the power checker's ``a_pde_due`` and ``a_sre_paid`` and the PHY
       interface checker's ``a_upd_near`` in every top-level test
   * - DR52
     - On switches from 1600 MT/s CNT_BLACKOUT_MAX read one cycle long,
       because a data slot at 1600 MT/s spans two cycles and the meter ended
       it after the first.
     - low
     - The meter holds a data slot busy for its second cycle at 1600 MT/s.
     - The blackout watch of every top-level switch test, which compares the
       counter with its own figure on every switch
   * - DR53
     - The mode-register writes of a switch's preparation held the
       maintenance slot ahead of a refresh that had turned mandatory, so the
       debt passed DEBT_LIMIT (seen under Verilator in
       ``top_switch_basic_large``).
     - high
     - A preparation write waits on a channel whose refresh is mandatory.
     - Top-level tests ``top_switch_basic_large`` and
       ``top_switch_debt_limit_*`` (the device model's debt limit)
   * - DR54
     - A timing counter that ran across a swap from 6400 MT/s counted two CK
       in the cycle after the swap, and tCMDPD of the commands between SRX
       and the swap was counted with the old set, so a PDE could follow a
       switch to 1600 MT/s one CK inside tCMDPD.
     - high
     - The engine's step comes from a register that counts one CK in the
       cycle after a swap, and the swap restarts tCMDPD with the new set.
     - Proofs ``timing_swap`` and ``timing_swap_group`` (a bounded run of
       their harness fails on the RTL before the fix), the timing checker's
       swap assertions in every top-level test, top-level test
       ``top_mixed_small_a``
   * - DR55
     - With PER_BANK set, the drain could not pull in at a debt between
       minus 3 and the self-refresh threshold, because a REFAB there pays a
       whole round. A drain that ended at the threshold, followed by an
       interval end while SRE waited, left the debt at minus 3, and the REFAB
       before self-refresh entry took it to minus 19. A seeded switch test
       with DEBT_LIMIT 2 and a threshold of minus 4 reached it.
     - medium
     - Below minus 2 the drain pulls in with REFPB to the refresh manager's
       next bank, within CREDIT, and self-refresh entry is preceded by one
       REFPB for each interval above the threshold. The pull-in waits while
       the refresh manager has a command waiting, so that an MR4 read is not
       held behind it.
     - Top-level test ``top_switch_debt_room`` (the refresh checker's debt
       floor of minus 18 and the device model's MR4 bound), unit tests
       ``switch_unit`` and ``refresh_unit``
   * - DR56
     - With DEBT_LIMIT 1, CREDIT 0 and an interval shorter than tXSR plus the
       urgent-refresh bound, an interval that ended right after self-refresh
       exit made refresh urgent while tXSR still held every command, and the
       next one took the debt to 2.
     - medium
     - The debt stays frozen from self-refresh entry until the first cycle
       after the exit in which a REFAB may issue. The interval timer runs on,
       so no partial interval is dropped, and the self-refresh programming
       rule that excluded such settings is gone.
     - Unit tests ``refresh_unit`` and ``refresh_limit_unit``, refresh proofs,
       top-level tests ``top_sr_exit_due_pb`` and ``top_sr_exit_due_ab``
   * - DR57
     - An interval that ended in the cycle a switch's SRE issued was added to
       the debt after the sequencer had decided the entry on the debt before
       it, so at DEBT_LIMIT 1 the debt entered self-refresh at 1 and reached 2
       after the exit.
     - high
     - The refresh manager adds nothing for an interval that ends in the
       cycle SRE issues, as the device model already counted.
     - Top-level test ``top_switch_sre_tick``, unit test ``refresh_unit``
   * - DR58
     - An RFM job whose bank a refresh had just relieved still presented its
       RFMPB for one cycle, so an RFMPB could issue below the threshold.
     - low
     - The request is withheld once the job's need is gone.
     - Unit test ``refresh_unit`` (under Verilator, where its stream reaches
       the case)
   * - DR59
     - With a refresh mandatory at arming, CNT_BLACKOUT_MAX sampled the
       mandatory state one cycle before arming and timed tRFC from the cycle
       the state cleared, so it counted two cycles short or from arming.
     - medium
     - The counter takes the state in the first armed cycle and counts from
       the end of the channel's first refresh command from then on, with the
       tRFC of its own kind and phase. The specification defines a refresh
       mandatory at arming exactly.
     - Top-level test ``top_switch_arm_mandatory``, unit test ``switch_unit``
   * - DR60
     - Where the settings left refresh to self-refresh entry (a threshold
       below minus CREDIT, or DEBT_LIMIT plus CREDIT below the room plus 2),
       the refresh commands fell inside the blackout, which then missed its
       budget by 150 to 200 cycles with no bound stated. With the README's
       settings the same could happen at a fast MR4 rate with PER_BANK set,
       because the preparation paid only down to zero.
     - medium
     - The Refresh section states the switch rules under which the budget
       holds, and Frequency switch the bound outside them, with each refresh
       command of step 4 in H. With PER_BANK set the preparation and the drain
       pull in down to minus 3, so a REFAB pays a whole round before arming.
     - Top-level tests ``top_switch_refpb_threshold`` and
       ``top_switch_sre_tick`` (the watch's bound with refresh)
   * - DR61
     - A sequencer SRE that waited for tRPpb and tCMDPD after the drain's last
       auto-precharge held the maintenance slot, so an MR4 read that was
       ready waited past T_MR4.
     - medium
     - After the drain the sequencer presents PREA, REFAB, REFPB and SRE only
       once the timing engine allows them.
     - Top-level test ``top_switch_debt_room`` (the device model's MR4 bound)
   * - DR62
     - In a switch's preparation, a channel whose active copy was empty while
       the other channel still had requests was offered the sequencer's REFAB
       during tRFCpb of the refresh manager's REFPB. The REFAB held the
       maintenance slot, so an MR4 read that fell due then waited past T_MR4
       for the REFAB and its tRFCab.
     - medium
     - The rule of DR61 covers the preparation as well. On a channel whose
       active copy is empty, the sequencer presents its PREA or REFAB of the
       preparation only once the timing engine allows it. Because the
       sequencer no longer holds the slot after the drain, an RFMPB could
       then issue after the last data and hold SRE for tRFMpb, so no RFM
       starts while a switch is armed and the active copy is empty.
     - Top-level tests ``top_switch_long_drain_ch1`` (the device model's MR4
       bound) and ``top_mixed_small_a`` (the blackout bound with RFM)
   * - DR63
     - With the rule of DR62, an idle channel in a switch's preparation at MR4
       code 4 and 3200 MT/s got a REFPB of the refresh manager after every
       refresh tick (48 cycles), sooner than tRFCpb (56 cycles), so the
       sequencer's REFAB never found its timing and the preparation waited
       41,930 cycles. With the code held it would never end.
     - high
     - The refresh manager pulls no refresh in while a switch prepares. The
       sequencer pays the debt, and with no REFPB of the refresh manager in
       the way its REFAB waits at most one tRFCpb. Urgent refresh, MR4 reads
       and RFM go on as before.
     - Top-level test ``top_mixed_small_b`` under Verilator (seed 54; the
       software request's 40,000-cycle bound)
   * - DR64
     - The small build laid out whole missed 2.5 ns by 47.2 ps on paths from
       the AW and AR inputs, with their input delay, through hold buffers
       into the ports' burst decoders. A register slice on each input mends
       the timing, but a slice whose ready is high in reset or in the first
       cycle after it takes a write before initialization, which is then
       decoded with the map that software writes later (DR8 again), and a
       request held in a slice is not seen by the quiescence check.
     - high
     - AW, AR and W each enter a two-entry slice whose ready is a register,
       reset low and set only after init done while an entry is free, so no
       AXI input of these channels reaches other logic and a master can
       still transfer in every cycle. The port's busy output, from which
       STATUS.QUIESCENT is formed, counts the slices. The AR rules of DR23
       and DR47 now decide when the port takes an AR from its slice, and the
       specification states the ready rules in terms of the slices.
     - Port unit tests ``port_unit`` and ``port_unit_1ch`` (reservation
       limit, write burst limit, the slice checker's ready assertions and the
       port checker's ``a_ready_init``, ``a_ar_take_exact`` and
       ``a_aw_take_exact``). Top-level tests ``top_pre_init_large``,
       ``top_pre_init_small``, ``top_reset_clk_large``,
       ``top_reset_clk_small``, ``top_slice_reset_ready_large`` and
       ``_small`` (requests presented in and after reset, none taken before
       init done), ``top_slice_quiesce_map_large`` and ``_small`` (map writes
       refused while a request sits in a slice) and ``top_slice_full_rate``
       (no bubble at full rate on every port). The small build's layout with
       the slices meets WC setup (``make pnr UNIT=dmc_small``).
   * - DR65
     - The mode-register writes of a switch's preparation were presented to
       the scheduler before tMRW or tMRD allowed them. The sequencer's
       request goes first, so on a channel whose active copy was empty each
       write could hold the maintenance slot for up to that wait against an
       MR4 read that was due. Found by reading the RTL.
     - low
     - The sequencer presents each write of the preparation only once the
       timing engine allows it, on every channel, and still counts it as
       owed until it has issued.
     - Top-level tests ``top_switch_mr4_during_mrw`` and
       ``top_switch_mr4_during_mrw_small`` (an MR4 read aimed to fall due
       among the preparation's writes on channels with empty active copies,
       held to T_MR4 by the device model)
   * - DR66
     - During a drain the refresh manager could issue the RFMPB of a bank
       whose last request had completed while requests to other banks still
       waited, up to the cycle in which the active copy emptied. Its tRFMpb
       (56 cycles in the README's timing sets) then still ran at the last
       data and held SRE, which the bound of the Frequency switch section
       does not count. With a write last at 6400 MT/s the wait for SRE could
       pass the 49 cycles that the budget leaves.
     - medium
     - From the start of the preparation to the swap, the refresh manager
       sends an RFMPB only to a bank with a request left in the active copy,
       whose ACT then waits for tRFMpb, and drops one whose bank has none.
       The rule of MMT for ACTs is unchanged.
     - Top-level test ``top_switch_rfm_drain_probe`` (no RFMPB running at
       the blackout start, the budget, and the count at each ACT), which
       fails on the RTL before the fix with RFMPBs that ran up to 44 cycles
       past the start of the blackout
   * - DR67
     - Readiness is still judged for the cycle of the pick while the command
       issues a cycle later. Every timing-limited gap grows by a cycle: paired
       BL32 reads come every 5 cycles instead of 4 (about 80%) and ACTs 3
       cycles apart (about 67% for random reads). At 1600 MT/s the command
       leaves the register in a cycle without a CK edge.
     - high
     - The readiness that the pick reads is for the cycle of issue. The timing
       engine compares its counters one cycle's CK advance ahead, a parameter
       that expires in the middle of that cycle allows phase 1 only, and at
       1600 MT/s the pick runs in the cycle before each cycle with a CK edge.
       The command held in the register adds its own block from the register
       and the programmed parameters, exact for other banks' column commands,
       ACTs and per-bank refresh.
     - Timing unit test (every command, bank and phase of every cycle against
       the reference model, both ways, at each rate), which catches planted
       fault 35. Timing proofs, whose
       harness picks into an issue register. Top-level tests
       ``top_seq_read_util``, ``top_rand_read_util``, ``top_rw_util``, and
       ``top_pair_bg_6400`` and ``top_pair_bg_1600`` (reads paired across bank
       groups in consecutive cycles and ACTs at tRRD, checked by the device
       model)
   * - DR68
     - The power manager's power-down entry goes out in the cycle in which a
       pulled-in REFPB or an MRR sits in the issue register, so two commands
       share the cycle and tCMDPD is broken. The sequencer's SRE follows a
       drain REFPB by one cycle. The scheduler's clock gate closes on a held
       command, which then issues again in every cycle.
     - high
     - Power-state commands, update windows and the start of the
       frequency-change handshake come only from a cycle whose issue register
       is empty, with the pick of that cycle held. A power-state entry issues
       from the power manager's own register in the next cycle and is dropped
       there if a wake or a refresh tick appears. The scheduler's clock
       enable stays on while the register holds a command.
     - Power unit test (no power command decided while the issue register
       holds a scheduler command, which catches planted fault 34). Command
       queue tests (no power command beside a held command, the register
       against the previous pick). PHY interface unit
       test and checker (no command after an update hold). The power checker
       in every top-level test (no entry with refresh due or owed). Top-level
       tests ``top_low_power``, ``top_low_power_seed35``,
       ``top_phy_maintenance_1600``, ``top_sr_exit_due_pb``, and
       ``top_pde_after_refpb``, ``top_update_after_mrr`` and
       ``top_sre_after_refpb`` with their small twins (power-down entry, an
       update window or SRE aimed to fall due in the cycle after a pulled-in
       REFPB or an MRR)
   * - DR69
     - With one free line in the read return buffer, read A is picked in one
       cycle and read B in the next. Both see the free line, because A
       reserves it only from the register, and B's data has no line.
     - high
     - A read is picked only while the free lines, less a read held in the
       register, leave one.
     - Command queue tests (return-space knob), the scheduler checker in
       every test that runs the scheduler, the PHY interface checker (no
       reservation without a line), top-level tests ``top_rrb_one_line`` and
       ``top_rrb_one_line_small`` (latencies raised so that the return buffer
       runs down to its last lines, every read checked against the memory
       model)
   * - DR70
     - In a switch the first command at the new rate reaches the DFI a cycle
       later, and sequencer steps that advance on seeing their own command in
       the register add a cycle each, against a margin of one cycle on the
       DFI.
     - high
     - The sequencer paces its steps from the readiness for the cycle of
       issue and from cycle counts that start at its pick, never from the
       register. The first pick at the new rate reaches the register as
       tZQLAT ends, and at 1600 MT/s the SRX and ZQLATCH are picked in the
       cycle before a CK edge so that the new rate keeps their CK parity.
     - Switch unit tests. The blackout watch of every top-level switch test,
       which holds each switch to the budget with the counter and the DFI
       reading
   * - DR71
     - With RL 57 CK and PHYRDEN 55 CK in the 6400 MT/s profile the
       controller issues no RD, so every read waits forever while writes go
       on. The timing engine's data-bus maps reach 64 CK ahead and refuse a
       read whose latency, with its burst and the pick's look-ahead, passes
       them. WL or PHYWRDATA above 54 CK would stop every WR by the same
       check. The specification set no limit on these registers. A reading
       of the PHY interface found the other end: a PHYRDEN shorter than one
       cycle's CK loses the read enable, so the read's data never returns,
       and a PHYWRDATA shorter than two cycles' CK sends write data late.
       Neither short case was run.
     - high
     - RL, WL, PHYRDEN and PHYWRDATA are at most 54 CK, and PHYRDEN and
       PHYWRDATA have a lower limit per profile, as the Rate profiles section
       gives with the reasons. The register file refuses a value outside them
       with PSLVERR and no effect, and PHYRDEN and PHYWRDATA reset to their
       lower limits.
     - Register map tests (every latency register of every profile at its
       reset value, at its limits, 1 CK past them, 0xFFFF and with the upper
       bits set). PHY interface unit test with PHYRDEN and PHYWRDATA at 54
       CK at every rate (``phy_if_unit_lat_max``). Top-level tests
       ``top_lat_limit_small`` and ``top_lat_limit_3200_small`` (reads and
       writes at RL, WL and PHYRDEN of 54 CK with the right data, 55 CK,
       0xFFFF and 1 CK below the lower limits refused). Their
       stimulus with RL 57 and PHYRDEN 55 CK left every read open on the RTL
       before the fix
   * - DR72
     - A 3200 to 6400 MT/s switch with RFM at IMT 1 and MMT 3, per-bank
       refresh and MR4 reads drains for about 1000 cycles with about 40
       RFMPB. An RFM is wanted after nearly every ACT and holds the refresh
       manager's single job slot, which takes an RFM ahead of a refresh that
       is owed but not urgent, and the sequencer's pull-in waits while that
       RFM waits. The debt at the last data is above the self-refresh
       threshold, and a REFAB of tRFCab (112 cycles) before SRE puts the
       blackout at 403 cycles against a budget of 326, with the switch rules
       of the Refresh section kept.
     - high
     - While a switch is armed, its active copy holds requests and the debt
       is above zero, a refresh goes ahead of an RFM whose bank is below MMT
       and takes the slot of such an RFM that has not issued. The
       sequencer's pull-in no longer waits for an RFM. An RFM to a bank at
       MMT keeps its place, and an ACT still issues only below MMT.
     - ``top_switch_rfm_drain_probe`` under Verilator (``make coverage``),
       whose random stream gave the 403-cycle blackout before the fix. The
       simulator's stream of that test, at seeds 101 to 105, did not show
       the fault. After the fix the test passes in the simulator, with every
       ``top_switch`` and ``top_refresh`` test and the refresh proofs, and
       its Verilator run was not repeated.
