// Sequencer unit testbench

`timescale 1ns / 1ps

module tb_switch;

  `include "chn_defs.vh"
  `include "chn_regs.vh"
  `include "chn_switch_states.vh"

  localparam integer NC = 2;
  localparam integer NPROF = 3;
  localparam integer REF_INTERVAL = 400;
  localparam integer REF_LIMIT = 4;
  localparam integer REF_CREDIT = 2;
  localparam integer DEBT_FLOOR = -48;
  localparam integer MAND_DELAY = 24;
  localparam integer HS_TIMEOUT = 300;
  localparam integer TRESET = 50;
  localparam integer TWAIT = 80;
  localparam integer BLACKOUT_BASE = 64;
  localparam integer HOLD_BOUND = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Sequencer ports
  wire [CHN_CI_W-1:0] cfg_init;
  wire [CHN_CR_W-1:0] cfg_ref;
  wire [CHN_CY_W-1:0] cfg_phy;
  reg ctl_init_start = 1'b0;
  reg ctl_sw_req = 1'b0;
  reg [CHN_RATE_W-1:0] ctl_sw_target = 2'd0;
  reg gov_req = 1'b0;
  reg [CHN_RATE_W-1:0] gov_target = 2'd0;
  wire [1:0] prof_sel;
  wire [CHN_TP_IDX_W-1:0] prof_tp_idx;
  wire [CHN_TP_W-1:0] prof_tp_data;
  wire [CHN_MR_IDX_W-1:0] prof_mr_idx;
  wire [16:0] prof_mr_data;
  reg [CHN_NUM_PROFILES-1:0] prof_committed = 3'b111;
  wire prof_loading;
  wire tset_wr_en;
  wire [CHN_TP_IDX_W-1:0] tset_wr_idx;
  wire [CHN_TP_W-1:0] tset_wr_data;
  wire [NC-1:0] seq_cmd_valid;
  wire [NC*CHN_CD_W-1:0] seq_cmd_cd;
  wire [NC-1:0] seq_cmd_ready;
  wire [NC-1:0] ch_active_empty;
  wire [NC-1:0] ch_banks_closed;
  wire [NC-1:0] ch_banks_open;
  wire [NC-1:0] ch_ref_clear;
  wire [NC*CHN_REF_LEVEL_W-1:0] ch_ref_level;
  // The model refreshes every bank alike, so REFPB of the sequencer may name any bank
  wire [NC*CHN_BANK_W-1:0] ch_ref_bank = '0;
  wire [NC-1:0] ch_ref_busy = '0;
  wire [NC*CHN_PST_W-1:0] ch_pstate;
  wire [NC-1:0] ch_data_busy;
  wire [NC-1:0] ch_phy_idle;
  wire [NC-1:0] ch_refab_issued;
  wire [NC-1:0] ch_refpb_issued;
  wire [NC-1:0] ch_ref_late;
  wire [NC-1:0] ch_seq_timing_ok;
  wire [NC-1:0] ch_mrr_valid = '0;
  wire [NC*CHN_OP_W-1:0] ch_mrr_data = '0;
  wire init_done;
  wire sw_busy;
  wire sw_armed;
  wire sw_swap;
  wire sw_own_power;
  wire [NC-1:0] seq_hold;
  wire [CHN_RATE_W-1:0] cur_rate;
  wire sw_done;
  wire [15:0] sw_blackout;
  wire hs_timeout;
  wire sw_pending;
  wire [CHN_RATE_W-1:0] sw_pending_target;
  wire [NC-1:0] dfi_reset_n;
  wire [NC-1:0] dfi_init_start;
  reg [NC-1:0] dfi_init_complete = '0;
  wire [NC*CHN_RATE_W-1:0] dfi_frequency;

  chn_switch #(
      .NUM_CH(NC)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_init(cfg_init),
      .cfg_ref(cfg_ref),
      .cfg_phy(cfg_phy),
      .ctl_init_start(ctl_init_start),
      .ctl_sw_req(ctl_sw_req),
      .ctl_sw_target(ctl_sw_target),
      .gov_req(gov_req),
      .gov_target(gov_target),
      .prof_sel(prof_sel),
      .prof_tp_idx(prof_tp_idx),
      .prof_tp_data(prof_tp_data),
      .prof_mr_idx(prof_mr_idx),
      .prof_mr_data(prof_mr_data),
      .prof_committed(prof_committed),
      .prof_loading(prof_loading),
      .tset_wr_en(tset_wr_en),
      .tset_wr_idx(tset_wr_idx),
      .tset_wr_data(tset_wr_data),
      .seq_cmd_valid(seq_cmd_valid),
      .seq_cmd_cd(seq_cmd_cd),
      .seq_cmd_ready(seq_cmd_ready),
      .ch_active_empty(ch_active_empty),
      .ch_banks_closed(ch_banks_closed),
      .ch_banks_open(ch_banks_open),
      .ch_ref_clear(ch_ref_clear),
      .ch_ref_level(ch_ref_level),
      .ch_ref_bank(ch_ref_bank),
      .ch_ref_busy(ch_ref_busy),
      .ch_pstate(ch_pstate),
      .ch_data_busy(ch_data_busy),
      .ch_phy_idle(ch_phy_idle),
      .ch_refab_issued(ch_refab_issued),
      .ch_refpb_issued(ch_refpb_issued),
      .ch_ref_late(ch_ref_late),
      .ch_seq_timing_ok(ch_seq_timing_ok),
      .ch_mrr_valid(ch_mrr_valid),
      .ch_mrr_data(ch_mrr_data),
      .init_done(init_done),
      .sw_busy(sw_busy),
      .sw_armed(sw_armed),
      .sw_swap(sw_swap),
      .sw_own_power(sw_own_power),
      .seq_hold(seq_hold),
      .cur_rate(cur_rate),
      .sw_done(sw_done),
      .sw_blackout(sw_blackout),
      .hs_timeout(hs_timeout),
      .sw_pending(sw_pending),
      .sw_pending_target(sw_pending_target),
      .dfi_reset_n(dfi_reset_n),
      .dfi_init_start(dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .dfi_frequency(dfi_frequency)
  );

  // Test bookkeeping
  integer errors = 0;
  integer cyc = 0;
  integer switches = 0;

  task automatic fail(input string msg);
    errors = errors + 1;
    $display("ERROR @%0d: %s", cyc, msg);
  endtask

  // Configuration
  reg [1:0] boot_prof = 2'd0;
  reg [1:0] fsp1_prof = 2'd1;
  assign cfg_init = {fsp1_prof, boot_prof, 20'(TWAIT), 20'(TRESET)};

  reg [CHN_CR_W-1:0] cfg_ref_r;
  assign cfg_ref = cfg_ref_r;
  initial begin
    cfg_ref_r = '0;
    cfg_ref_r[CHN_CR_ENABLE] = 1'b1;
    cfg_ref_r[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = 16'(REF_INTERVAL);
    cfg_ref_r[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W] = 4'(REF_LIMIT);
    cfg_ref_r[CHN_CR_CREDIT+:CHN_CR_DEBT_W] = 4'(REF_CREDIT);
  end

  // Refresh interval that the channel models count
  integer ref_interval = REF_INTERVAL;

  reg [CHN_CY_W-1:0] cfg_phy_r;
  assign cfg_phy = cfg_phy_r;
  initial begin
    cfg_phy_r = '0;
    cfg_phy_r[CHN_CY_HS_TIMEOUT+:16] = 16'(HS_TIMEOUT);
  end

  // Profiles
  reg [CHN_TP_W-1:0] prof_tp[NPROF][CHN_TP_NUM];
  reg [16:0] prof_mr[NPROF][CHN_MR_ENTRIES];
  assign prof_tp_data = prof_tp[prof_sel][prof_tp_idx];
  assign prof_mr_data = prof_mr[prof_sel][prof_mr_idx];

  // Controller cycles of a CK count at a rate
  function automatic integer cycles(input integer ck, input integer rate);
    if (rate == 0) return (ck + 1) / 2;
    if (rate == 1) return ck;
    return 2 * ck;
  endfunction

  // CK per nanosecond figure at each rate
  function automatic integer ck_of(input integer ns, input integer rate);
    if (rate == 0) return (ns * 8 + 9) / 10;
    if (rate == 1) return (ns * 4 + 9) / 10;
    return (ns * 2 + 9) / 10;
  endfunction

  task automatic fill_profiles();
    for (int p = 0; p < NPROF; p++) begin
      for (int i = 0; i < CHN_TP_NUM; i++) begin
        prof_tp[p][i] = 16'(4 + 7 * i + 3 * p);
      end
      prof_tp[p][CHN_TP_TXSR] = 16'(ck_of(290, p));
      prof_tp[p][CHN_TP_TZQLAT] = 16'(ck_of(30, p));
      prof_tp[p][CHN_TP_TFC] = 16'(ck_of(250, p));
      prof_tp[p][CHN_TP_TZQCAL] = 16'(ck_of(1000, p));
      for (int i = 0; i < CHN_MR_ENTRIES; i++) begin
        prof_mr[p][i] = 17'd0;
      end
      for (int i = 0; i < 7 + p; i++) begin
        prof_mr[p][i] = {1'b1, 8'(i == 3 ? 0 : (i > 3 ? i + 20 : i + 1)), 8'($urandom)};
      end
      // Leave a hole in the list to check that gaps are skipped
      prof_mr[p][3][16] = 1'b0;
      prof_mr[p][CHN_MR_ENTRIES-1] = {1'b1, 8'd40 + 8'(p), 8'($urandom)};
    end
  endtask

  // Change a profile between uses so that stale copies show
  task automatic refresh_profile(input integer p);
    if (prof_loading) fail("profile rewritten while it was loading");
    for (int i = 0; i < CHN_MR_ENTRIES; i++) begin
      prof_mr[p][i][7:0] = 8'($urandom);
    end
    prof_tp[p][0] = 16'(4 + ($urandom % 50));
  endtask

  // Timing-set model of the channels
  reg [CHN_TP_W-1:0] tset[2][CHN_TP_NUM];
  integer tset_active = 0;
  integer first_cmd_seen = 0;

  function automatic integer tset_matches(input integer p);
    for (int i = 0; i < CHN_TP_NUM; i++) begin
      if (tset[tset_active][i] !== prof_tp[p][i]) return 0;
    end
    return 1;
  endfunction

  // Channel models
  integer pst[NC];
  integer banks_open[NC];
  integer ap_cnt[NC];
  // The auto-precharge model draws from its own generator, leaving the stream of $urandom as it was
  reg [31:0] ap_rng = 32'h1F2E_3D4C;
  // The channel's pulled-in refreshes draw from a generator of their own
  reg [31:0] pull_rng = 32'h5C1D_93A7;
  // Read data comes back through the PHY after the device transfer, from a generator of its own
  reg [31:0] ret_rng = 32'h2D4B_6F81;
  integer ret_cnt[NC];
  integer act_q[NC];
  integer ref_busy[NC];
  integer sh_q[NC];
  integer busy_cnt[NC];
  integer debt[NC];
  integer tick_cnt[NC];
  integer mand_wait[NC];
  integer fsp_wr[NC];
  integer fsp_op[NC];
  reg [7:0] sp_mr[NC][2][256];
  bit sp_written[NC][2][256];
  reg [NC-1:0] rdy_rand = '0;
  integer t_zqstart[NC];
  integer t_complete[NC];
  integer t_reset[NC];
  integer t_srx[NC];
  integer t_sre = 0;
  integer t_fspop[NC];
  integer t_zqlatch[NC];
  integer relocked[NC];
  integer traffic_on = 0;
  integer arrivals_on = 0;

  // PHY handshake models
  integer phy_state[NC];
  integer phy_cnt[NC];
  integer phy_delay = 0;
  integer relock_fixed = -1;
  // Relock times come from a generator of their own, so that they do not depend on how many
  // cycles the sequencer took before the handshake
  reg [31:0] phy_rng = 32'h7A3C_51E9;
  integer hs_start_cyc = 0;
  integer hs_end_cyc = 0;
  integer hs_drop_cyc = 0;
  integer drain_prea = 0;
  reg [NC-1:0] init_start_prev = '0;
  integer hs_timeout_seen = 0;

  // Power manager stand-in, which wakes a parked channel when the sequencer claims it
  integer wake_cnt[NC];

  // Channel status reaches the sequencer through nonblocking updates only, to keep the edge race-free
  reg [NC-1:0] st_active_empty = '1;
  reg [NC-1:0] st_banks_closed = '1;
  reg [NC-1:0] st_banks_open = '0;
  reg [NC-1:0] st_ap_pend = '0;
  reg [NC-1:0] st_ref_clear = '1;
  reg [NC*CHN_REF_LEVEL_W-1:0] st_ref_level = '0;
  reg [NC*CHN_PST_W-1:0] st_pstate = {NC{CHN_PST_RESET}};
  reg [NC-1:0] st_data_busy = '0;
  reg [NC-1:0] st_phy_idle = '1;
  assign ch_active_empty = st_active_empty;
  assign ch_banks_closed = st_banks_closed;
  assign ch_banks_open = st_banks_open;
  assign ch_ref_clear = st_ref_clear;
  assign ch_ref_level = st_ref_level;
  assign ch_pstate = st_pstate;
  assign ch_data_busy = st_data_busy;
  assign ch_phy_idle = st_phy_idle;
  // The channel's own refresh, a REFPB, shows on its command path in the cycle after the model
  // takes it, and the debt it pays drops a cycle later, as the refresh manager reports it
  reg [NC-1:0] own_ref = '0;
  reg [NC-1:0] own_pay = '0;
  reg [NC-1:0] seq_refab;
  reg [NC-1:0] seq_refpb;
  always @(*) begin
    for (int c = 0; c < NC; c++) begin
      seq_refab[c] = seq_cmd_valid[c] & seq_cmd_ready[c] &
          (seq_cmd_cd[c*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_REFAB);
      seq_refpb[c] = seq_cmd_valid[c] & seq_cmd_ready[c] &
          (seq_cmd_cd[c*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_REFPB);
    end
  end
  assign ch_refab_issued = seq_refab;
  assign ch_refpb_issued = own_ref | seq_refpb;
  // The model issues every refresh on phase 0
  assign ch_ref_late = '0;
  // The model checks each command's timing when it takes it, so it reports every command ready
  assign ch_seq_timing_ok = '1;

  task automatic publish();
    for (int c = 0; c < NC; c++) begin
      st_active_empty[c] <= (act_q[c] == 0);
      st_banks_closed[c] <= (banks_open[c] == 0) && (ap_cnt[c] == 0);
      st_banks_open[c] <= (banks_open[c] != 0);
      st_ap_pend[c] <= (ap_cnt[c] != 0);
      st_ref_clear[c] <= (debt[c] < REF_LIMIT);
      st_ref_level[c*CHN_REF_LEVEL_W+:CHN_REF_LEVEL_W] <= CHN_REF_LEVEL_W'(debt[c]);
      st_pstate[c*CHN_PST_W+:CHN_PST_W] <= 3'(pst[c]);
      st_data_busy[c] <= (busy_cnt[c] != 0);
      st_phy_idle[c] <= (ret_cnt[c] == 0);
    end
  endtask

  // Debt of a channel as the sequencer sees it in this cycle
  function automatic integer seen_level(input integer c);
    return int'($signed(st_ref_level[c*CHN_REF_LEVEL_W+:CHN_REF_LEVEL_W]));
  endfunction

  // Self-refresh room of the running switch at the refresh settings of this cycle: the intervals
  // that fit in tXSR plus tZQLAT of the target profile plus 16 cycles, rounded up, from 1 to 15,
  // at REF_INTERVAL, or REF_INTERVAL / 4 with MR4_EN set
  function automatic integer room_now();
    integer target;
    integer spacing;
    integer window;
    integer room;
    target = u_dut.target_q;
    spacing = cfg_ref_r[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W];
    if (cfg_ref_r[CHN_CR_MR4_EN]) spacing = spacing / 4;
    window = cycles(prof_tp[target][CHN_TP_TXSR], target) +
        cycles(prof_tp[target][CHN_TP_TZQLAT], target) + 16;
    room = (spacing == 0) ? 15 : (window + spacing - 1) / spacing;
    if (room < 1) room = 1;
    if (room > 15) room = 15;
    return room;
  endfunction

  // Highest debt at which the preparation may end: its floor, or where the floor lies deeper, the
  // lowest debt from which the sequencer may still pull in (minus CREDIT, or minus 3 with PER_BANK
  // set, where a REFAB is taken only from minus 2)
  function automatic integer pay_stop_now();
    integer floor;
    integer low;
    floor = REF_LIMIT - room_now() - 2;
    if (cfg_ref_r[CHN_CR_PER_BANK]) begin
      if (floor > -3) floor = -3;
      low = -3;
    end else begin
      if (floor > 0) floor = 0;
      low = -int'(cfg_ref_r[CHN_CR_CREDIT+:CHN_CR_DEBT_W]);
    end
    return (floor > low) ? floor : low;
  endfunction

  // Timing readiness holds SRE and REFAB until every auto-precharge has closed its bank. While
  // the switch prepares, page hits of queued traffic keep pushing a PREA or REFAB out until the
  // sequencer holds the scheduler. No traffic issues while a refresh runs on the channel.
  reg [NC-1:0] ap_block;
  reg [NC-1:0] hit_block;
  always @(*) begin
    for (int c = 0; c < NC; c++) begin
      ap_block[c] = st_ap_pend[c] &
          (seq_cmd_cd[c*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] inside {CHN_CMD_SRE, CHN_CMD_REFAB});
      hit_block[c] = traffic_on && sw_own_power && !sw_armed && act_q[c] != 0 && !seq_hold[c] &&
          ref_busy[c] == 0 &&
          (seq_cmd_cd[c*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] inside {CHN_CMD_PREA, CHN_CMD_REFAB});
    end
  end
  assign seq_cmd_ready = seq_cmd_valid & rdy_rand & ~ap_block & ~hit_block;

  // Blackout reference
  integer arm_cyc = -1;
  integer last_busy = 0;
  reg [NC-1:0] mand_pend = '0;
  integer rfc_left[NC];
  integer exp_blackout = 0;
  integer swap_cyc = 0;
  integer exp_lead = 0;
  reg [NC-1:0] busy_prev = '0;
  integer held_after_hs = 0;

  // The channel's timing engine blocks every command in the two cycles after a rate change, so
  // the first pick after a swap comes three cycles after it
  localparam integer SWAP_TO_PICK = 3;
  integer armed_fsp[NC];
  integer ref_end[NC];
  integer queued_at_arm[NC];
  integer hold_wait[NC];
  integer hold_cycles = 0;

  function automatic integer max_end(input integer a, input integer b);
    return (a > b) ? a : b;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      cyc <= cyc + 1;
    end
  end

  // Check and apply one sequencer command
  task automatic apply_cmd(input integer c, input [CHN_CD_W-1:0] cd);
    integer cmd;
    integer ma;
    integer op;
    cmd = cd[CHN_CD_CMD+:CHN_CMD_W];
    ma  = cd[CHN_CD_MA+:CHN_MA_W];
    op  = cd[CHN_CD_OP+:CHN_OP_W];
    if (!first_cmd_seen) begin
      first_cmd_seen = 1;
      if (!tset_matches(boot_prof)) fail("first command before the boot timing set is active");
    end
    if (!dfi_reset_n[c] || t_reset[c] < 0 || cyc - t_reset[c] < TWAIT) begin
      fail($sformatf("ch%0d command %0d before the DRAM reset wait ended", c, cmd));
    end
    case (cmd)
      CHN_CMD_MRW: begin
        if (pst[c] != CHN_PST_ACTIVE && pst[c] != CHN_PST_SR) begin
          fail($sformatf("ch%0d MRW in power state %0d", c, pst[c]));
        end
        if (ma == CHN_MR_FSP) begin
          if (op[3:2] != fsp_op[c] && pst[c] != CHN_PST_SR && init_done) begin
            fail($sformatf("ch%0d FSP-OP changed outside self-refresh", c));
          end
          if (op[1:0] > 1 || op[3:2] > 1) fail("MR16 selects a set point above 1");
          if (op[3:2] != fsp_op[c]) t_fspop[c] = cyc;
          fsp_wr[c] = op[1:0];
          fsp_op[c] = op[3:2];
        end else begin
          sp_mr[c][fsp_wr[c]][ma] = 8'(op);
          sp_written[c][fsp_wr[c]][ma] = 1'b1;
        end
      end
      CHN_CMD_PREA: begin
        if (pst[c] != CHN_PST_ACTIVE) fail($sformatf("ch%0d PREA in power state %0d", c, pst[c]));
        if (sw_armed && banks_open[c] == 0)
          fail($sformatf("ch%0d PREA in the drain with no bank left open", c));
        drain_prea++;
        banks_open[c] = 0;
        ap_cnt[c] = 0;
      end
      CHN_CMD_REFAB: begin
        if (pst[c] != CHN_PST_ACTIVE) fail($sformatf("ch%0d REFAB in power state %0d", c, pst[c]));
        if (banks_open[c]) fail($sformatf("ch%0d REFAB with banks open", c));
        if (!cfg_ref_r[CHN_CR_ENABLE]) begin
          fail($sformatf("ch%0d sequencer REFAB with REF_CTRL.ENABLE clear", c));
        end else if (cfg_ref_r[CHN_CR_PER_BANK]) begin
          // A REFAB pays a whole round with PER_BANK set, from a debt of minus 2 or more
          if (debt[c] < -2)
            fail($sformatf("ch%0d sequencer REFAB with PER_BANK set at debt %0d", c, debt[c]));
          debt[c] = debt[c] - 16;
        end else begin
          // Pay below zero as the refresh manager does, which the sequencer may do only within
          // CREDIT
          debt[c] = debt[c] - 1;
          if (debt[c] < -REF_CREDIT)
            fail($sformatf("ch%0d sequencer REFAB takes the debt to %0d, below minus CREDIT", c,
                           debt[c]));
        end
        if (debt[c] < DEBT_FLOOR) debt[c] = DEBT_FLOOR;
      end
      CHN_CMD_REFPB: begin
        if (pst[c] != CHN_PST_ACTIVE) fail($sformatf("ch%0d REFPB in power state %0d", c, pst[c]));
        if (banks_open[c]) fail($sformatf("ch%0d REFPB with banks open", c));
        if (!cfg_ref_r[CHN_CR_ENABLE])
          fail($sformatf("ch%0d sequencer REFPB with REF_CTRL.ENABLE clear", c));
        if (!cfg_ref_r[CHN_CR_PER_BANK])
          fail($sformatf("ch%0d sequencer REFPB with PER_BANK clear", c));
        if (cfg_ref_r[CHN_CR_ENABLE]) debt[c] = debt[c] - 1;
        if (debt[c] < DEBT_FLOOR) debt[c] = DEBT_FLOOR;
      end
      CHN_CMD_SRE: begin
        if (pst[c] != CHN_PST_ACTIVE) fail($sformatf("ch%0d SRE in power state %0d", c, pst[c]));
        if (banks_open[c] || ap_cnt[c] != 0) fail($sformatf("ch%0d SRE with banks open", c));
        if (act_q[c] != 0) fail($sformatf("ch%0d SRE with the active queue busy", c));
        if (busy_cnt[c] != 0) fail($sformatf("ch%0d SRE with data in flight", c));
        if (!sw_armed) fail($sformatf("ch%0d SRE while not armed", c));
        if (cfg_ref_r[CHN_CR_ENABLE] && seen_level(c) > REF_LIMIT - room_now()) begin
          fail($sformatf("ch%0d SRE at debt %0d, above the self-refresh threshold %0d", c,
                         seen_level(c), REF_LIMIT - room_now()));
        end
        t_sre  = cyc;
        pst[c] = CHN_PST_SR;
      end
      CHN_CMD_SRX: begin
        if (pst[c] != CHN_PST_SR) fail($sformatf("ch%0d SRX in power state %0d", c, pst[c]));
        if (!relocked[c]) fail($sformatf("ch%0d SRX before the PHY relocked", c));
        if (cyc - t_fspop[c] < cycles(prof_tp[u_dut.target_q][CHN_TP_TFC], u_dut.target_q)) begin
          fail($sformatf(
               "ch%0d SRX %0d cycles after the FSP-OP write, before tFC", c, cyc - t_fspop[c]));
        end
        // The command issues from the issue register in the cycle after its handshake
        if (u_dut.target_q == CHN_RATE_1600 && ((cyc + 1) % 2) != 0) begin
          fail($sformatf("ch%0d SRX on an odd cycle at 1600", c));
        end
        pst[c]   = CHN_PST_ACTIVE;
        t_srx[c] = cyc;
      end
      CHN_CMD_ZQSTART: begin
        if (pst[c] != CHN_PST_ACTIVE)
          fail($sformatf("ch%0d ZQSTART in power state %0d", c, pst[c]));
        t_zqstart[c] = cyc;
      end
      CHN_CMD_ZQLATCH: begin
        if (pst[c] != CHN_PST_ACTIVE)
          fail($sformatf("ch%0d ZQLATCH in power state %0d", c, pst[c]));
        if (!init_done) begin
          if (cyc - t_zqstart[c] < cycles(prof_tp[boot_prof][CHN_TP_TZQCAL], boot_prof)) begin
            fail($sformatf("ch%0d ZQLATCH before tZQCAL", c));
          end
        end else begin
          t_zqlatch[c] = cyc;
          if (cyc - t_srx[c] < cycles(prof_tp[u_dut.target_q][CHN_TP_TXSR], u_dut.target_q)) begin
            fail($sformatf("ch%0d ZQLATCH before tXSR", c));
          end
          if (u_dut.target_q == CHN_RATE_1600 && ((cyc + 1) % 2) != 0) begin
            fail($sformatf("ch%0d ZQLATCH on an odd cycle at 1600", c));
          end
        end
      end
      default: fail($sformatf("ch%0d unexpected sequencer command %0d", c, cmd));
    endcase
  endtask

  // Channel, PHY and power models
  always @(posedge clk) begin
    if (rst_n) begin
      reg [NC-1:0] busy_seen;
      reg [NC-1:0] clear_seen;
      busy_seen  = ch_data_busy;
      clear_seen = ch_ref_clear;
      rdy_rand <= NC'($urandom);
      own_ref <= '0;

      // Timing-set load and swap
      if (tset_wr_en) tset[1-tset_active][tset_wr_idx] = tset_wr_data;
      if (sw_swap) begin
        tset_active = 1 - tset_active;
        for (int c = 0; c < NC; c++) begin
          if (act_q[c] != 0) fail($sformatf("ch%0d swap with %0d active entries", c, act_q[c]));
          act_q[c] = sh_q[c];
          sh_q[c]  = 0;
        end
      end

      for (int c = 0; c < NC; c++) begin
        // Debt of the channel's own refresh
        if (own_pay[c]) begin
          if (debt[c] > 0) debt[c] = debt[c] - 1;
          own_pay[c] = 1'b0;
        end

        // Sequencer commands
        if (seq_cmd_valid[c] && seq_cmd_ready[c]) begin
          apply_cmd(c, seq_cmd_cd[c*CHN_CD_W+:CHN_CD_W]);
        end

        // DRAM reset release after the init handshake and the reset time
        if (dfi_reset_n[c] && pst[c] == CHN_PST_RESET) begin
          if (t_complete[c] < 0 || cyc - t_complete[c] < TRESET) begin
            fail($sformatf(
                 "ch%0d DRAM reset released %0d cycles after the init handshake",
                 c,
                 cyc - t_complete[c]
                 ));
          end
          pst[c] = CHN_PST_ACTIVE;
          t_reset[c] = cyc;
        end
        if (dfi_init_complete[c] && t_complete[c] < 0) t_complete[c] = cyc;

        // Drain the active queue while the device is up
        if (busy_cnt[c] != 0) busy_cnt[c] = busy_cnt[c] - 1;
        if (ret_cnt[c] != 0) ret_cnt[c] = ret_cnt[c] - 1;
        if (ap_cnt[c] != 0) ap_cnt[c] = ap_cnt[c] - 1;
        if (traffic_on && act_q[c] != 0 && pst[c] == CHN_PST_ACTIVE && debt[c] < REF_LIMIT &&
            !(seq_cmd_valid[c] && seq_cmd_ready[c]) && !seq_hold[c] && ref_busy[c] == 0 &&
            ($urandom % 3) == 0) begin
          act_q[c] = act_q[c] - 1;
          busy_cnt[c] = 4 + ($urandom % 6);
          // The PHY returns read data up to 16 cycles after the transfer on the device bus
          ret_rng = ret_rng ^ (ret_rng << 13);
          ret_rng = ret_rng ^ (ret_rng >> 17);
          ret_rng = ret_rng ^ (ret_rng << 5);
          ret_cnt[c] = busy_cnt[c] + 1 + int'(ret_rng[3:0]);
          // The last access to a bank closes it by auto-precharge, other accesses leave it open
          ap_rng = ap_rng ^ (ap_rng << 13);
          ap_rng = ap_rng ^ (ap_rng >> 17);
          ap_rng = ap_rng ^ (ap_rng << 5);
          if (ap_rng[0]) banks_open[c] = 1;
          else if (banks_open[c] == 0) ap_cnt[c] = 6 + int'(ap_rng[11:8]);
        end
        if (arrivals_on && ($urandom % 8) == 0) begin
          if (sw_armed) sh_q[c] = sh_q[c] + 1;
        end

        // Refresh debt, frozen and paid back in self-refresh, held at zero while ENABLE is clear
        if (init_done && cfg_ref_r[CHN_CR_ENABLE]) begin
          tick_cnt[c] = tick_cnt[c] + 1;
          if (tick_cnt[c] >= ref_interval) begin
            tick_cnt[c] = 0;
            if (pst[c] == CHN_PST_SR || pst[c] == CHN_PST_SRPD || pst[c] == CHN_PST_DS) begin
              if (debt[c] > 0) debt[c] = debt[c] - 1;
            end else begin
              if (debt[c] >= REF_LIMIT) begin
                fail($sformatf("ch%0d refresh debt passes its limit", c));
              end
              debt[c] = debt[c] + 1;
            end
          end
        end

        // Mandatory refresh issued by the channel itself after a delay
        if (debt[c] >= REF_LIMIT && pst[c] == CHN_PST_ACTIVE) begin
          mand_wait[c] = mand_wait[c] + 1;
          if (mand_wait[c] >= MAND_DELAY) begin
            banks_open[c] = 0;
            ap_cnt[c] = 0;
            mand_wait[c] = 0;
            own_ref[c] <= 1'b1;
            own_pay[c] = 1'b1;
          end
        end else begin
          mand_wait[c] = 0;
        end

        // Refresh pulled in by the channel itself while the switch prepares with an empty queue.
        // The refresh manager takes no such job once the sequencer has moved to arm.
        if (sw_own_power && !sw_armed && u_dut.state_q != ST_ARM && act_q[c] == 0 && debt[c] > 0 && debt[c] < REF_LIMIT &&
            pst[c] == CHN_PST_ACTIVE && banks_open[c] == 0 && ap_cnt[c] == 0 && !own_pay[c] &&
            !(seq_cmd_valid[c] && seq_cmd_ready[c])) begin
          pull_rng = pull_rng ^ (pull_rng << 13);
          pull_rng = pull_rng ^ (pull_rng >> 17);
          pull_rng = pull_rng ^ (pull_rng << 5);
          if (pull_rng[1:0] == 2'd0) begin
            own_ref[c] <= 1'b1;
            own_pay[c] = 1'b1;
          end
        end

        // Wake a parked channel once the sequencer claims the power state
        if (sw_own_power && !sw_armed && pst[c] != CHN_PST_ACTIVE && pst[c] != CHN_PST_RESET) begin
          wake_cnt[c] = wake_cnt[c] + 1;
          if (wake_cnt[c] >= 12) begin
            wake_cnt[c] = 0;
            case (pst[c])
              CHN_PST_DS: pst[c] = CHN_PST_SR;
              CHN_PST_SRPD: pst[c] = CHN_PST_SR;
              default: pst[c] = CHN_PST_ACTIVE;
            endcase
          end
        end

        // PHY init and frequency handshakes
        case (phy_state[c])
          0: begin
            if (dfi_init_start[c] && !init_done) begin
              phy_state[c] = 1;
              phy_cnt[c]   = 5 + ($urandom % 30);
            end else if (dfi_init_start[c] && init_done) begin
              if (pst[c] != CHN_PST_SR)
                fail($sformatf("ch%0d frequency change out of self-refresh", c));
              if (ret_cnt[c] != 0)
                fail($sformatf("ch%0d frequency change with read data still in the PHY", c));
              if (dfi_frequency[c*CHN_RATE_W+:CHN_RATE_W] != u_dut.target_q) begin
                fail($sformatf("ch%0d frequency change to the wrong rate", c));
              end
              if (fsp_op[c] == armed_fsp[c]) begin
                fail($sformatf("ch%0d frequency change before FSP-OP was switched", c));
              end
              if (c == 0) begin
                hs_start_cyc  = cyc;
                held_after_hs = 0;
              end
              relocked[c]  = 0;
              phy_state[c] = 2;
              phy_cnt[c]   = 2 + ($urandom % 4) + phy_delay;
            end
          end
          1: begin
            phy_cnt[c] = phy_cnt[c] - 1;
            if (phy_cnt[c] <= 0) begin
              dfi_init_complete[c] <= 1'b1;
              phy_state[c] = 4;
            end
          end
          2: begin
            phy_cnt[c] = phy_cnt[c] - 1;
            if (phy_cnt[c] <= 0) begin
              dfi_init_complete[c] <= 1'b0;
              phy_state[c] = 3;
              phy_rng = phy_rng ^ (phy_rng << 13);
              phy_rng = phy_rng ^ (phy_rng >> 17);
              phy_rng = phy_rng ^ (phy_rng << 5);
              phy_cnt[c] = (relock_fixed >= 0) ? relock_fixed : 20 + int'(phy_rng % 181);
            end
          end
          3: begin
            phy_cnt[c] = phy_cnt[c] - 1;
            if (phy_cnt[c] <= 0) begin
              dfi_init_complete[c] <= 1'b1;
              relocked[c] = 1;
              if (cyc > hs_end_cyc) hs_end_cyc = cyc;
              phy_state[c] = 4;
            end
          end
          default: begin
            if (!dfi_init_start[c]) phy_state[c] = 0;
          end
        endcase
      end

      if (hs_timeout) hs_timeout_seen = 1;

      // Count the cycles that SRX and ZQLATCH wait past their first, for ready or a 1600 slot
      if (init_done && arm_cyc >= 0 && hs_start_cyc > arm_cyc && u_dut.fc_done &&
          (u_dut.state_q == ST_SRX || u_dut.state_q == ST_ZQLATCH))
        held_after_hs = held_after_hs + 1;
      if (init_done && init_start_prev[0] && !dfi_init_start[0]) hs_drop_cyc = cyc;
      init_start_prev <= dfi_init_start;

      // The hold of the scheduler comes after a bounded wait and ends with the preparation
      for (int c = 0; c < NC; c++) begin
        if (seq_cmd_valid[c] && hit_block[c]) begin
          hold_wait[c] = hold_wait[c] + 1;
          if (hold_wait[c] == HOLD_BOUND + 1)
            fail($sformatf("ch%0d PREA or REFAB held off by page hits for %0d cycles", c, hold_wait[c]));
        end else if (seq_cmd_valid[c] && seq_cmd_ready[c] || !sw_own_power) begin
          hold_wait[c] = 0;
        end
        if (seq_hold[c]) begin
          hold_cycles = hold_cycles + 1;
          if (sw_armed || !sw_own_power) fail($sformatf("ch%0d scheduler held outside the preparation", c));
        end
      end

      // The preparation ends only with each debt at or below its floor at the settings of the
      // cycle, and it pays nothing while ENABLE is clear
      if (u_dut.state_q == ST_PAY && u_dut.pay_done && cfg_ref_r[CHN_CR_ENABLE]) begin
        for (int c = 0; c < NC; c++) begin
          if (seen_level(c) > pay_stop_now())
            fail($sformatf("ch%0d preparation ends at debt %0d, above its floor %0d", c,
                           seen_level(c), pay_stop_now()));
        end
      end

      // The preparation ends only once the last refresh on each channel is over
      for (int c = 0; c < NC; c++) begin
        if (ref_busy[c] > 0) ref_busy[c] = ref_busy[c] - 1;
        if (ch_refab_issued[c])
          ref_busy[c] = max_end(ref_busy[c], cycles(tset[tset_active][CHN_TP_TRFCAB], cur_rate));
        if (ch_refpb_issued[c])
          ref_busy[c] = max_end(ref_busy[c], cycles(tset[tset_active][CHN_TP_TRFCPB], cur_rate));
        if (ch_refab_issued[c])
          ref_end[c] = max_end(ref_end[c], cyc + cycles(tset[tset_active][CHN_TP_TRFCAB], cur_rate));
        if (ch_refpb_issued[c])
          ref_end[c] = max_end(ref_end[c], cyc + cycles(tset[tset_active][CHN_TP_TRFCPB], cur_rate));
      end
      if (sw_armed && arm_cyc < 0) begin
        for (int c = 0; c < NC; c++) begin
          if (cyc - 1 < ref_end[c])
            fail($sformatf("ch%0d armed %0d cycles before its last refresh ended", c, ref_end[c] - cyc + 1));
          queued_at_arm[c] = act_q[c];
        end
      end

      // Blackout reference, from arming to the swap
      if (sw_armed && arm_cyc < 0) begin
        arm_cyc   = cyc - 1;
        last_busy = arm_cyc;
        mand_pend = ~clear_seen;
        for (int c = 0; c < NC; c++) armed_fsp[c] = fsp_op[c];
      end
      // A refresh that was mandatory in the first cycle of arming is the channel's first REFAB or
      // REFPB from then on, and it lasts tRFCab or tRFCpb of the old set from its command
      if (arm_cyc >= 0 && !sw_swap) begin
        automatic bit rfc_busy = 0;
        automatic bit [NC-1:0] ref_seen = ch_refab_issued | ch_refpb_issued;
        for (int c = 0; c < NC; c++) begin
          if (rfc_left[c] > 0) begin
            rfc_busy = 1;
            rfc_left[c] = rfc_left[c] - 1;
          end
          if (mand_pend[c] && ref_seen[c])
            rfc_left[c] = cycles(tset[tset_active][ch_refab_issued[c] ? CHN_TP_TRFCAB : CHN_TP_TRFCPB],
                                 cur_rate) - 1;
        end
        if ((|mand_pend) || (|busy_seen) || rfc_busy) last_busy = cyc;

        // A data slot at 1600 ends with the second cycle of its CK
        if (cur_rate == CHN_RATE_1600 && (|busy_prev)) last_busy = cyc;
        busy_prev = busy_seen;
        mand_pend = mand_pend & ~ref_seen & ~clear_seen;
      end
      if (sw_swap && init_done) begin
        if (u_dut.target_q == CHN_RATE_1600 && ((cyc + 1) % 2) != 0) begin
          fail("swap to 1600 leaves the first command cycle off the SRX cycle parity");
        end
        exp_blackout = cyc - last_busy;
        exp_lead = hs_start_cyc - last_busy + held_after_hs - 2;
        $display(
            "[%0d] switch steps from the last transfer (cycle %0d): arm %0d, SRE +%0d, FSP-OP MRW +%0d, handshake +%0d to +%0d (relocked +%0d), SRX +%0d, ZQLATCH +%0d, swap +%0d, first command +%0d, blackout %0d",
            cyc, last_busy, arm_cyc - last_busy, t_sre - last_busy, t_fspop[1] - last_busy,
            hs_start_cyc - last_busy, hs_drop_cyc - last_busy, hs_end_cyc - last_busy,
            t_srx[1] - last_busy, t_zqlatch[1] - last_busy, cyc - last_busy,
            cyc + SWAP_TO_PICK - last_busy, exp_blackout);

        // The first pick after the swap must lie tZQLAT past the ZQLATCH
        for (int c = 0; c < NC; c++) begin
          if (cyc + SWAP_TO_PICK - t_zqlatch[c] < cycles(
                  prof_tp[u_dut.target_q][CHN_TP_TZQLAT], u_dut.target_q
              )) begin
            fail($sformatf("ch%0d first command after the swap before tZQLAT", c));
          end
        end
        swap_cyc = cyc;
        arm_cyc  = -1;
      end
    end
    publish();
  end

  // Wait for a condition with a cycle watchdog
  task automatic wait_done(input integer limit, output integer seen);
    seen = 0;
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (sw_done) begin
        seen = 1;
        return;
      end
    end
  endtask

  // Write REF_CTRL (ENABLE, PER_BANK and MR4_EN) and REF_INTERVAL. The models' debt follows the
  // refresh manager: held at zero while ENABLE is clear, and restarted at zero with a new interval
  // when PER_BANK or REF_INTERVAL changes.
  task automatic write_ref(input bit enable, input bit per_bank, input bit mr4_en,
                           input integer interval);
    @(negedge clk);
    if (!enable || per_bank != cfg_ref_r[CHN_CR_PER_BANK] || interval != ref_interval) begin
      for (int c = 0; c < NC; c++) begin
        debt[c] = 0;
        tick_cnt[c] = 0;
        mand_wait[c] = 0;
      end
    end
    cfg_ref_r[CHN_CR_ENABLE] = enable;
    cfg_ref_r[CHN_CR_PER_BANK] = per_bank;
    cfg_ref_r[CHN_CR_MR4_EN] = mr4_en;
    cfg_ref_r[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = 16'(interval);
    ref_interval = interval;
  endtask

  // Run a switch with a refresh write made a number of cycles after the preparation's first MRW
  // of MR16
  task automatic run_switch_ref_write(input string name, input integer target, input integer delay,
                                      input bit enable, input bit per_bank, input bit mr4_en,
                                      input integer interval);
    integer seen;
    integer t_write;
    refresh_profile(target);
    request(target, 0);
    for (int i = 0; i < 2000 && !(u_dut.state_q == ST_MR16 && u_dut.step_done); i++) @(posedge clk);
    if (u_dut.state_q != ST_MR16) fail($sformatf("%s: MR16 of the preparation not seen", name));
    repeat (delay) @(posedge clk);
    write_ref(enable, per_bank, mr4_en, interval);
    t_write = cyc;
    wait_done(20000, seen);
    if (!seen) begin
      fail($sformatf("%s: no completion in 20000 cycles after the refresh write", name));
    end else begin
      $display("[%0d] %s: refresh write %0d cycles after MR16, switch done %0d cycles later", cyc,
               name, delay, cyc - t_write);
      check_switch(name, target, hs_end_cyc - hs_start_cyc);
    end
  endtask

  task automatic request(input integer target, input integer use_gov);
    @(negedge clk);
    if (use_gov) begin
      gov_req = 1'b1;
      gov_target = 2'(target);
    end else begin
      ctl_sw_req = 1'b1;
      ctl_sw_target = 2'(target);
    end
    @(negedge clk);
    gov_req = 1'b0;
    ctl_sw_req = 1'b0;
  endtask

  // Check the state after a switch to a rate
  task automatic check_switch(input string name, input integer target, input integer relock_cycles);
    integer budget;
    integer bound;
    integer fc_cycles;
    if (cur_rate != target) fail($sformatf("%s: rate %0d, expected %0d", name, cur_rate, target));
    if (!tset_matches(target))
      fail($sformatf("%s: active timing set is not profile %0d", name, target));
    for (int c = 0; c < NC; c++) begin
      if (pst[c] != CHN_PST_ACTIVE) fail($sformatf("%s: ch%0d not active after the swap", name, c));
      for (int i = 0; i < CHN_MR_ENTRIES; i++) begin
        if (prof_mr[target][i][16] &&
            (!sp_written[c][fsp_op[c]][prof_mr[target][i][15:8]] ||
             sp_mr[c][fsp_op[c]][prof_mr[target][i][15:8]] !== prof_mr[target][i][7:0])) begin
          fail($sformatf(
               "%s: ch%0d MR%0d of the operating set point is stale",
               name,
               c,
               prof_mr[target][i][15:8]
               ));
        end
      end
    end
    budget = BLACKOUT_BASE + cycles(prof_tp[target][CHN_TP_TXSR], target) + relock_cycles;
    if (sw_blackout != exp_blackout) begin
      fail($sformatf("%s: blackout reported %0d, measured %0d", name, sw_blackout, exp_blackout));
    end
    if (exp_blackout > budget) begin
      fail($sformatf("%s: blackout %0d over its budget %0d", name, exp_blackout, budget));
    end

    // Check the bound that the sequencer guarantees for any relock
    fc_cycles = cycles(prof_tp[target][CHN_TP_TFC], target);
    bound = exp_lead + ((relock_cycles > fc_cycles) ? relock_cycles : fc_cycles) +
        cycles(prof_tp[target][CHN_TP_TXSR], target) + cycles(prof_tp[target][CHN_TP_TZQLAT], target);
    if (exp_blackout > bound) begin
      fail($sformatf("%s: blackout %0d over the bound %0d (handshake at +%0d)", name, exp_blackout,
                     bound, exp_lead));
    end
    switches = switches + 1;
    $display("[%0d] %s: done, rate %0d, blackout %0d of %0d cycles (relock %0d, bound %0d)", cyc,
             name, cur_rate, exp_blackout, budget, relock_cycles, bound);
  endtask

  task automatic run_switch(input string name, input integer target, input integer use_gov);
    integer seen;
    refresh_profile(target);
    request(target, use_gov);
    wait_done(20000, seen);
    if (!seen) begin
      fail($sformatf("%s: no completion", name));
    end else begin
      check_switch(name, target, hs_end_cyc - hs_start_cyc);
    end
  endtask

  // Wait for the end of initialization and check the set points and the timing set
  task automatic check_init();
    for (int i = 0; i < 20000 && !init_done; i++) @(posedge clk);
    if (!init_done) fail("init: init_done never rose");
    if (sw_own_power) fail("init: switch started before init_done was seen");
    if (cur_rate != boot_prof) fail("init: boot rate not current");
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < CHN_MR_ENTRIES; i++) begin
        if (prof_mr[boot_prof][i][16] &&
            (!sp_written[c][0][prof_mr[boot_prof][i][15:8]] ||
             sp_mr[c][0][prof_mr[boot_prof][i][15:8]] !== prof_mr[boot_prof][i][7:0])) begin
          fail($sformatf("init: ch%0d set point 0 MR%0d wrong", c, prof_mr[boot_prof][i][15:8]));
        end
        if (prof_mr[fsp1_prof][i][16] &&
            (!sp_written[c][1][prof_mr[fsp1_prof][i][15:8]] ||
             sp_mr[c][1][prof_mr[fsp1_prof][i][15:8]] !== prof_mr[fsp1_prof][i][7:0])) begin
          fail($sformatf("init: ch%0d set point 1 MR%0d wrong", c, prof_mr[fsp1_prof][i][15:8]));
        end
        if (!prof_mr[boot_prof][i][16] && i == 3 && sp_written[c][0][0]) begin
          fail($sformatf("init: ch%0d invalid list entry was written", c));
        end
      end
      if (fsp_op[c] != 0) fail("init: FSP-OP is not set point 0");
    end
    if (!tset_matches(boot_prof)) fail("init: active timing set is not the boot profile");
  endtask

  integer seen;
  integer own_seen;
  integer t0;

  // Return the channel and PHY models to their reset state
  task automatic reset_models();
    for (int c = 0; c < NC; c++) begin
      pst[c] = CHN_PST_RESET;
      banks_open[c] = 0;
      ap_cnt[c] = 0;
      act_q[c] = 0;
      sh_q[c] = 0;
      busy_cnt[c] = 0;
      ret_cnt[c] = 0;
      rfc_left[c] = 0;
      debt[c] = 0;
      tick_cnt[c] = 0;
      mand_wait[c] = 0;
      fsp_wr[c] = 0;
      fsp_op[c] = 0;
      t_zqstart[c] = 0;
      t_complete[c] = -1;
      t_reset[c] = -1;
      t_srx[c] = 0;
      t_fspop[c] = 0;
      t_zqlatch[c] = 0;
      relocked[c] = 0;
      phy_state[c] = 0;
      phy_cnt[c] = 0;
      wake_cnt[c] = 0;
      armed_fsp[c] = 0;
      ref_end[c] = 0;
      ref_busy[c] = 0;
      queued_at_arm[c] = 0;
      hold_wait[c] = 0;
      for (int s = 0; s < 2; s++) begin
        for (int a = 0; a < 256; a++) begin
          sp_mr[c][s][a] = 8'h00;
          sp_written[c][s][a] = 1'b0;
        end
      end
    end
    for (int s = 0; s < 2; s++) for (int i = 0; i < CHN_TP_NUM; i++) tset[s][i] = 'x;
    first_cmd_seen = 0;
    dfi_init_complete = '0;
  endtask

  initial begin
    reset_models();
    // A PHY that always relocks in the given number of cycles (+relock=N)
    if (!$value$plusargs("relock=%d", relock_fixed)) relock_fixed = -1;
    if (relock_fixed >= 0) $display("PHY relock fixed at %0d cycles", relock_fixed);
    fill_profiles();

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // Initialization waits for both of its profiles to be committed
    $display("[%0d] init: start, boot profile %0d, set point 1 profile %0d", cyc, boot_prof,
             fsp1_prof);
    @(negedge clk);
    prof_committed = 3'b000;
    ctl_init_start = 1'b1;
    @(negedge clk);
    ctl_init_start = 1'b0;
    repeat (100) @(posedge clk);
    @(negedge clk);
    prof_committed[boot_prof] = 1'b1;
    for (int i = 0; i < 300; i++) begin
      @(posedge clk);
      if (dfi_init_start != '0 || seq_cmd_valid != '0 || prof_loading) begin
        fail("init: started before the set-point-1 profile was committed");
        break;
      end
      if (!sw_pending || sw_pending_target != boot_prof) begin
        fail("init: wait for the profiles not shown as pending");
        break;
      end
    end
    $display("[%0d] init: held while profile %0d is uncommitted", cyc, fsp1_prof);
    @(negedge clk);
    prof_committed = 3'b111;
    repeat (150) @(posedge clk);
    if (dfi_init_start == '0 && t_complete[0] < 0) fail("init: no DFI handshake after the commit");

    // A switch requested while initialization runs
    $display("[%0d] init: request 3200 while initialization runs", cyc);
    request(CHN_RATE_3200, 0);

    check_init();
    $display("[%0d] init: done", cyc);

    // The held request runs once initialization is over
    wait_done(20000, seen);
    if (!seen) fail("held: switch requested during init never completed");
    else check_switch("held 6400->3200", CHN_RATE_3200, hs_end_cyc - hs_start_cyc);

    // Drain of queued traffic with banks open, new requests into the shadow copies
    traffic_on  = 1;
    arrivals_on = 1;
    for (int c = 0; c < NC; c++) act_q[c] = 10 + c * 3;
    run_switch("drain 3200->1600", CHN_RATE_1600, 0);
    run_switch("up 1600->6400", CHN_RATE_6400, 1);
    for (int c = 0; c < NC; c++) act_q[c] = 0;
    arrivals_on = 0;
    repeat (50) @(posedge clk);

    // Requests made during a switch are held, and the latest target is taken afterwards
    $display("[%0d] latest target: request 3200, then 6400 and 1600 while it runs", cyc);
    refresh_profile(CHN_RATE_3200);
    refresh_profile(CHN_RATE_1600);
    request(CHN_RATE_3200, 0);
    for (int i = 0; i < 200 && !sw_armed; i++) @(posedge clk);
    request(CHN_RATE_6400, 1);
    repeat (30) @(posedge clk);
    request(CHN_RATE_1600, 0);
    wait_done(20000, seen);
    if (!seen) fail("latest: first switch never completed");
    else check_switch("latest 6400->3200", CHN_RATE_3200, hs_end_cyc - hs_start_cyc);
    wait_done(20000, seen);
    if (!seen) fail("latest: held switch never ran");
    else check_switch("latest 3200->1600", CHN_RATE_1600, hs_end_cyc - hs_start_cyc);
    repeat (50) @(posedge clk);

    // A request to the current rate completes at once
    own_seen = 0;
    request(CHN_RATE_1600, 0);
    for (int i = 0; i < 10 && !sw_done; i++) begin
      @(posedge clk);
      if (sw_own_power) own_seen = 1;
    end
    if (!sw_done || own_seen || cur_rate != CHN_RATE_1600) fail("same rate: not completed at once");
    else $display("[%0d] same rate 1600: completed at once", cyc);

    // Switch requested from deep sleep
    repeat (20) @(posedge clk);
    @(negedge clk);
    for (int c = 0; c < NC; c++) pst[c] = CHN_PST_DS;
    pst[1] = CHN_PST_SRPD;
    $display("[%0d] deep sleep: channels parked (DS, SRPD), request 3200", cyc);
    run_switch("deep sleep 1600->3200", CHN_RATE_3200, 0);

    // Switch armed with the refresh debt at its limit and traffic queued
    @(negedge clk);
    for (int c = 0; c < NC; c++) begin
      debt[c] = REF_LIMIT;
      tick_cnt[c] = 0;
      act_q[c] = 6;
    end
    $display("[%0d] debt at limit: request 1600", cyc);
    run_switch("debt limit 3200->1600", CHN_RATE_1600, 0);
    repeat (3000) @(posedge clk);

    // Switch to an uncommitted profile is held until the commit bit is set
    @(negedge clk);
    prof_committed[0] = 1'b0;
    $display("[%0d] uncommitted: request 6400 with profile 0 uncommitted", cyc);
    request(CHN_RATE_6400, 0);
    own_seen = 0;
    for (int i = 0; i < 1500; i++) begin
      @(posedge clk);
      if (sw_own_power || sw_done) own_seen = 1;
    end
    if (own_seen) fail("uncommitted: switch started before the commit bit was set");
    refresh_profile(0);
    @(negedge clk);
    prof_committed[0] = 1'b1;
    wait_done(20000, seen);
    if (!seen) fail("uncommitted: no completion after commit");
    else check_switch("uncommitted 1600->6400", CHN_RATE_6400, hs_end_cyc - hs_start_cyc);

    // A PHY that answers late raises the timeout and holds the handshake
    phy_delay = HS_TIMEOUT + 50;
    hs_timeout_seen = 0;
    run_switch("slow PHY 6400->3200", CHN_RATE_3200, 0);
    if (!hs_timeout_seen) fail("slow PHY: handshake timeout not flagged");
    if (hs_timeout) fail("slow PHY: timeout flag still set after the handshake");
    phy_delay = 0;

    // Refresh debt owed while page hits stream, paid between the hits before arming
    @(negedge clk);
    for (int c = 0; c < NC; c++) begin
      debt[c] = REF_LIMIT - 1;
      tick_cnt[c] = 0;
      act_q[c] = 300;
    end
    hold_cycles = 0;
    $display("[%0d] debt under streaming hits: request 1600", cyc);
    run_switch("debt under hits 3200->1600", CHN_RATE_1600, 0);
    for (int c = 0; c < NC; c++) begin
      if (queued_at_arm[c] == 0) fail($sformatf("debt under hits: ch%0d queue ran dry before arming", c));
    end
    if (hold_cycles == 0) fail("debt under hits: the scheduler was never held");
    $display("[%0d] debt under hits: %0d and %0d requests queued at arming, scheduler held %0d cycles",
             cyc, queued_at_arm[0], queued_at_arm[1], hold_cycles);
    repeat (3000) @(posedge clk);
    @(negedge clk);
    for (int c = 0; c < NC; c++) act_q[c] = 0;

    // REF_CTRL.ENABLE cleared during a switch's preparation, at settings where the floor of the
    // preparation lies below zero (room 3 with MR4_EN set). No refresh of the sequencer may issue
    // from the write on, and the switch must complete.
    write_ref(1, 0, 1, 240);
    repeat (600) @(posedge clk);
    for (int c = 0; c < NC; c++) act_q[c] = 20 + 5 * c;
    run_switch_ref_write("refresh off in preparation 1600->3200", CHN_RATE_3200, 0, 0, 0, 1, 240);
    write_ref(1, 0, 1, 240);
    repeat (600) @(posedge clk);
    for (int c = 0; c < NC; c++) act_q[c] = 20 + 5 * c;
    run_switch_ref_write("refresh off in preparation 3200->1600", CHN_RATE_1600, 23, 0, 0, 1, 240);
    write_ref(1, 0, 1, 240);
    repeat (600) @(posedge clk);
    for (int c = 0; c < NC; c++) act_q[c] = 0;
    run_switch_ref_write("refresh off in preparation 1600->6400", CHN_RATE_6400, 40, 0, 0, 1, 240);

    // REF_INTERVAL changed during a switch's preparation, which restarts the debt at zero and
    // lowers the floor of the preparation below zero (room 2 to 3)
    write_ref(1, 0, 1, REF_INTERVAL);
    repeat (600) @(posedge clk);
    run_switch_ref_write("interval change in preparation 6400->3200", CHN_RATE_3200, 5, 1, 0, 1,
                         240);

    // PER_BANK set during a switch's preparation, which restarts the debt at zero and takes the
    // floor of the preparation to minus 3
    write_ref(1, 0, 0, REF_INTERVAL);
    repeat (600) @(posedge clk);
    for (int c = 0; c < NC; c++) act_q[c] = 20;
    run_switch_ref_write("PER_BANK set in preparation 3200->1600", CHN_RATE_1600, 3, 1, 1, 0,
                         REF_INTERVAL);
    write_ref(1, 0, 0, REF_INTERVAL);
    repeat (600) @(posedge clk);
    for (int c = 0; c < NC; c++) act_q[c] = 0;

    // Reset, then initialize again from other profiles, with the set-point-1 profile
    // uncommitted while the boot profile loads
    repeat (100) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    reset_models();
    boot_prof = 2'd1;
    fsp1_prof = 2'd2;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    $display("[%0d] re-init: boot profile %0d, set point 1 profile %0d", cyc, boot_prof, fsp1_prof);
    @(negedge clk);
    ctl_init_start = 1'b1;
    @(negedge clk);
    ctl_init_start = 1'b0;
    // The set-point-1 profile uncommitted while the boot profile loads is waited for again
    for (int i = 0; i < 2000 && !prof_loading; i++) @(posedge clk);
    if (!prof_loading) fail("re-init: boot profile never loaded");
    @(negedge clk);
    prof_committed[fsp1_prof] = 1'b0;
    for (int i = 0; i < 2000 && prof_loading; i++) @(posedge clk);
    t0 = cyc;
    for (int i = 0; i < 200; i++) begin
      @(posedge clk);
      if (seq_cmd_valid != '0 || prof_loading || !sw_pending) begin
        fail("re-init: set-point-1 profile written while uncommitted");
        break;
      end
    end
    $display("[%0d] re-init: waited %0d cycles for the set-point-1 profile after the boot list",
             cyc, cyc - t0);
    @(negedge clk);
    prof_committed[fsp1_prof] = 1'b1;
    check_init();
    $display("[%0d] re-init: done", cyc);

    repeat (100) @(posedge clk);
    $display("switches completed: %0d", switches);
    if (errors == 0) begin
      $display("PASS tb_switch");
    end else begin
      $display("FAIL tb_switch: %0d errors", errors);
      $fatal(1, "tb_switch failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("FAIL tb_switch: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
