// Timing engine unit testbench

`timescale 1ns / 1ps

module tb_timing;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam int NB = 16;
  localparam int NBG = 4;
  localparam int CYCLES = 6000;
  localparam longint NEVER = -1000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CHN_RATE_W-1:0] cur_rate;
  logic tset_wr_en;
  logic [CHN_TP_IDX_W-1:0] tset_wr_idx;
  logic [CHN_TP_W-1:0] tset_wr_data;
  logic sw_swap;
  logic [CHN_CW_W-1:0] cfg_pwr;
  logic [2*CHN_CD_W-1:0] iss_cd;
  wire [2*NB-1:0] tm_act_ok;
  wire [2*NB-1:0] tm_rd_ok;
  wire [2*NB-1:0] tm_wr_ok;
  wire [2*NB-1:0] tm_pre_ok;
  wire [2*NB-1:0] tm_refpb_ok;
  wire [2*NB-1:0] tm_rfm_ok;
  wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  wire [NB-1:0] tm_bank_open;
  wire [NB*CHN_ROW_W-1:0] tm_bank_row;
  wire [1:0] tm_phase_mask;
  wire tm_wck_on;
  wire tm_wck_synced;
  wire tm_bus_idle;
  wire [1:0] tm_data_slots;
  wire [CHN_TP_W-1:0] tm_rd_lat;
  wire [CHN_TP_W-1:0] tm_wr_lat;
  wire banks_closed;

  chn_timing #(
      .NUM_BANKS(NB)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cur_rate(cur_rate),
      .tset_wr_en(tset_wr_en),
      .tset_wr_idx(tset_wr_idx),
      .tset_wr_data(tset_wr_data),
      .sw_swap(sw_swap),
      .cfg_pwr(cfg_pwr),
      .iss_cd(iss_cd),
      .tm_act_ok(tm_act_ok),
      .tm_rd_ok(tm_rd_ok),
      .tm_wr_ok(tm_wr_ok),
      .tm_pre_ok(tm_pre_ok),
      .tm_refpb_ok(tm_refpb_ok),
      .tm_rfm_ok(tm_rfm_ok),
      .tm_cmd_ok(tm_cmd_ok),
      .tm_bank_open(tm_bank_open),
      .tm_bank_row(tm_bank_row),
      .tm_phase_mask(tm_phase_mask),
      .tm_wck_on(tm_wck_on),
      .tm_wck_synced(tm_wck_synced),
      .tm_bus_idle(tm_bus_idle),
      .tm_data_slots(tm_data_slots),
      .tm_rd_lat(tm_rd_lat),
      .tm_wr_lat(tm_wr_lat),
      .banks_closed(banks_closed)
  );

  always #1.25 clk = ~clk;

  // Reference model state, all times in CK
  int tp[CHN_TP_NUM];
  int wck_idle_limit;
  longint cyc;
  longint now_ck;
  bit cmd_cyc;
  longint l_act[NB], l_pre[NB], l_rd[NB], l_wr[NB], l_refpb[NB], l_rfm[NB];
  longint l_rd_bg[NBG], l_wr_bg[NBG];
  longint l_prea, l_refab, l_mrw, l_mrr, l_zqs, l_zql, l_pdx, l_srx, l_dsx;
  longint l_pde, l_sre, l_casws, l_cmd, l_fc, l_rd_any, l_wr_any, l_refpb_any, l_act_any;
  longint act_hist[4];
  longint last_act_ck;
  bit open[NB];
  int row[NB];
  bit closing[NB];
  longint ap_at[NB];
  int pst;
  bit wck_on;
  int wck_idle;
  bit busy[longint];
  bit dbusy[longint];
  bit lost;

  // Counters
  int errors = 0;
  int checks = 0;
  int issued = 0;
  int illegal_issued = 0;
  int conservative = 0;
  bit verbose = 0;
  int per_cmd[CHN_NUM_CMDS];
  int seg_now = 0;

  function automatic longint mx(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic int bg_of(int b);
    return b / 4;
  endfunction

  // Earliest CK allowed by the commands that block everything after them
  function automatic longint any_ready(bit is_mrw);
    longint t;
    t = mx(l_refab + tp[CHN_TP_TRFCAB], l_mrr + tp[CHN_TP_TMRR]);
    t = mx(t, l_zql + tp[CHN_TP_TZQLAT]);
    t = mx(t, l_pdx + tp[CHN_TP_TXP]);
    t = mx(t, l_srx + tp[CHN_TP_TXSR]);
    t = mx(t, l_dsx + 16 * tp[CHN_TP_TXDSM]);
    if (!is_mrw) t = mx(t, l_mrw + tp[CHN_TP_TMRD]);
    return t;
  endfunction

  function automatic bit slots_free(longint t, bit bl32);
    if (busy.exists(t) || busy.exists(t + 1)) return 0;
    if (bl32 && (busy.exists(t + 4) || busy.exists(t + 5))) return 0;
    return 1;
  endfunction

  // The same rule at the DFI, with the PHY latencies
  function automatic bit dfi_slots_free(longint t, bit bl32);
    if (dbusy.exists(t) || dbusy.exists(t + 1)) return 0;
    if (bl32 && (dbusy.exists(t + 4) || dbusy.exists(t + 5))) return 0;
    return 1;
  endfunction

  // A bank with no row open and its auto-precharge done in an earlier cycle
  function automatic bit bank_idle(int b, longint t);
    return !open[b] && !(closing[b] && ap_at[b] >= now_ck);
  endfunction

  function automatic longint prech_ready(int b);
    longint t;
    t = mx(l_pre[b] + tp[CHN_TP_TRPPB], l_prea + tp[CHN_TP_TRPAB]);
    if (closing[b] || ap_at[b] > NEVER) t = mx(t, ap_at[b] + tp[CHN_TP_TRPPB]);
    return t;
  endfunction

  function automatic longint busy_ready(int b);
    return mx(l_refpb[b] + tp[CHN_TP_TRFCPB], l_rfm[b] + tp[CHN_TP_TRFMPB]);
  endfunction

  function automatic longint pre_ready(int b);
    return
        mx(mx(l_act[b] + tp[CHN_TP_TRAS], l_rd[b] + tp[CHN_TP_TRTP]), l_wr[b] + tp[CHN_TP_TWRPRE]);
  endfunction

  function automatic longint span_ready();
    int rs, ws;
    rs = ((tp[CHN_TP_RL] > tp[CHN_TP_PHYRDEN]) ? tp[CHN_TP_RL] : tp[CHN_TP_PHYRDEN]) + 6;
    ws = ((tp[CHN_TP_WL] > tp[CHN_TP_PHYWRDATA]) ? tp[CHN_TP_WL] : tp[CHN_TP_PHYWRDATA]) + 6;
    return mx(l_rd_any + rs, l_wr_any + ws);
  endfunction

  function automatic bit phase_open(int q);
    if (!cmd_cyc) return 0;
    if (q == 1 && cur_rate != CHN_RATE_6400) return 0;
    if (now_ck + q == last_act_ck + 1) return 0;
    return 1;
  endfunction

  // Model legality of one command at phase q of this cycle
  function automatic bit legal(int cmd, int b, int q);
    longint t;
    bit ok;
    int g;
    t = now_ck + q;
    if (!phase_open(q)) return 0;
    ok = (t >= any_ready(cmd == CHN_CMD_MRW));
    g  = bg_of(b);
    // A burst beyond the supported latency range blocks the data bus until its span ends
    if (lost && now_ck < span_ready() && (cmd == CHN_CMD_RD || cmd == CHN_CMD_WR || cmd == CHN_CMD_MRR))
      return 0;
    case (cmd)
      CHN_CMD_ACT: begin
        ok &= (pst == CHN_PST_ACTIVE) && bank_idle(b, t);
        ok &= t >= prech_ready(b) && t >= busy_ready(b);
        ok &= t >= l_act[b] + tp[CHN_TP_TRC];
        ok &= t >= l_act_any + tp[CHN_TP_TRRD];
        ok &= t >= act_hist[3] + tp[CHN_TP_TFAW];
        for (int o = 0; o < NB; o++) begin
          if (o != b) ok &= t >= l_refpb[o] + tp[CHN_TP_TPBR2ACT];
        end
      end
      CHN_CMD_RD, CHN_CMD_WR: begin
        ok &= (pst == CHN_PST_ACTIVE) && open[b];
        ok &= t >= l_act[b] + tp[CHN_TP_TRCD];
        ok &= wck_on && t >= l_casws + tp[CHN_TP_TWCKENL];
        for (int h = 0; h < NBG; h++) begin
          if (cmd == CHN_CMD_RD) begin
            ok &= t >= l_rd_bg[h] + ((h == g) ? tp[CHN_TP_TCCDL] : tp[CHN_TP_TCCDS]);
            ok &= t >= l_wr_bg[h] + ((h == g) ? tp[CHN_TP_TWTRL] : tp[CHN_TP_TWTRS]);
          end else begin
            ok &= t >= l_wr_bg[h] + ((h == g) ? tp[CHN_TP_TCCDL] : tp[CHN_TP_TCCDS]);
          end
        end
        if (cmd == CHN_CMD_WR) ok &= t >= mx(l_rd_any, l_mrr) + tp[CHN_TP_TRTW];
        ok &= slots_free(t + ((cmd == CHN_CMD_RD) ? tp[CHN_TP_RL] : tp[CHN_TP_WL]), 1);
        ok &= ((cmd == CHN_CMD_RD) ? tp[CHN_TP_RL] : tp[CHN_TP_WL]) <= 54;
        ok &= dfi_slots_free(
            t + ((cmd == CHN_CMD_RD) ? tp[CHN_TP_PHYRDEN] : tp[CHN_TP_PHYWRDATA]), 1
        );
        ok &= ((cmd == CHN_CMD_RD) ? tp[CHN_TP_PHYRDEN] : tp[CHN_TP_PHYWRDATA]) <= 54;
      end
      CHN_CMD_PRE: begin
        ok &= (pst == CHN_PST_ACTIVE) && open[b] && t >= pre_ready(b);
      end
      CHN_CMD_REFPB, CHN_CMD_RFMPB: begin
        ok &= (pst == CHN_PST_ACTIVE) && bank_idle(b, t);
        ok &= t >= prech_ready(b) && t >= busy_ready(b);
        if (cmd == CHN_CMD_REFPB) ok &= t >= l_refpb_any + tp[CHN_TP_TPBR2PBR];
      end
      CHN_CMD_PREA: begin
        ok &= (pst == CHN_PST_ACTIVE);
        for (int o = 0; o < NB; o++) begin
          if (open[o] || (closing[o] && ap_at[o] > t - 1)) ok &= t >= pre_ready(o);
        end
      end
      CHN_CMD_REFAB, CHN_CMD_SRE: begin
        ok &= (pst == CHN_PST_ACTIVE);
        for (int o = 0; o < NB; o++) begin
          ok &= bank_idle(o, t) && t >= prech_ready(o) && t >= busy_ready(o);
        end
        if (cmd == CHN_CMD_SRE) ok &= t >= l_cmd + tp[CHN_TP_TCMDPD] && t >= span_ready();
      end
      CHN_CMD_MRW: begin
        ok &= (pst == CHN_PST_ACTIVE || pst == CHN_PST_SR) && t >= l_mrw + tp[CHN_TP_TMRW];
      end
      CHN_CMD_OSCSTART: begin
        ok &= (pst == CHN_PST_ACTIVE) && t >= l_mrw + tp[CHN_TP_TMRW];
      end
      CHN_CMD_MRR: begin
        ok &= (pst == CHN_PST_ACTIVE || pst == CHN_PST_SR);
        for (int h = 0; h < NBG; h++) begin
          ok &= t >= l_rd_bg[h] + tp[CHN_TP_TCCDL] && t >= l_rd_bg[h] + tp[CHN_TP_TCCDS];
          ok &= t >= l_wr_bg[h] + tp[CHN_TP_TWTRL] && t >= l_wr_bg[h] + tp[CHN_TP_TWTRS];
        end
        ok &= slots_free(t + tp[CHN_TP_RL], 0) && tp[CHN_TP_RL] <= 54;
        ok &= dfi_slots_free(t + tp[CHN_TP_PHYRDEN], 0) && tp[CHN_TP_PHYRDEN] <= 54;
      end
      CHN_CMD_CASWS: ok &= (pst == CHN_PST_ACTIVE) && !wck_on;
      CHN_CMD_PDE: begin
        ok &= (pst == CHN_PST_ACTIVE) || (pst == CHN_PST_SR && t >= l_sre + tp[CHN_TP_TSR]);
        ok &= t >= l_cmd + tp[CHN_TP_TCMDPD] && t >= span_ready();
      end
      CHN_CMD_PDX: begin
        ok &= (pst == CHN_PST_PD || pst == CHN_PST_SRPD) && t >= l_pde + tp[CHN_TP_TCKE];
      end
      CHN_CMD_SRX: begin
        ok &= (pst == CHN_PST_SR) && t >= l_sre + tp[CHN_TP_TSR] && t >= l_fc + tp[CHN_TP_TFC];
      end
      CHN_CMD_DSE: begin
        ok &= (pst == CHN_PST_SR) && t >= l_sre + tp[CHN_TP_TSR] && t >= l_cmd + tp[CHN_TP_TCMDPD];
      end
      CHN_CMD_DSX: ok &= (pst == CHN_PST_DS);
      CHN_CMD_ZQSTART: ok &= (pst == CHN_PST_ACTIVE);
      CHN_CMD_ZQLATCH: ok &= (pst == CHN_PST_ACTIVE) && t >= l_zqs + tp[CHN_TP_TZQCAL];
      default: ok = 0;
    endcase
    return ok;
  endfunction

  // The command held in the issue register blocks, in the next cycle, every command to its bank,
  // every command after one without a bank, and every command without a bank
  logic [2*CHN_CD_W-1:0] hold_cd;
  int hold_cmd[2];
  int hold_bank[2];
  int hold_row[2];
  bit hold_ap[2];
  bit hold_bl16[2];
  int hold_ma[2];

  function automatic bit held_block(int cmd, int b);
    for (int p = 0; p < 2; p++) begin
      if (hold_cmd[p] != CHN_CMD_NOP) begin
        if (!is_bank_cmd(hold_cmd[p]) || !is_bank_cmd(cmd)) return 1;
        if (hold_bank[p] == b) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit allowed(int cmd, int b, int q);
    return legal(cmd, b, q) && !held_block(cmd, b);
  endfunction

  // Commands a PRE-like event at CK t applies to the model
  task automatic model_issue(int cmd, int b, int q, int r, bit ap, bit bl16, int ma);
    longint t;
    int g;
    t = now_ck + q;
    g = bg_of(b);
    if (cmd != CHN_CMD_NOP) l_cmd = t;
    case (cmd)
      CHN_CMD_ACT: begin
        l_act[b] = t;
        l_act_any = t;
        last_act_ck = t;
        act_hist[3] = act_hist[2];
        act_hist[2] = act_hist[1];
        act_hist[1] = act_hist[0];
        act_hist[0] = t;
        open[b] = 1;
        row[b] = r;
      end
      CHN_CMD_RD, CHN_CMD_WR: begin
        if (((cmd == CHN_CMD_RD) ? tp[CHN_TP_RL] : tp[CHN_TP_WL]) > 54) lost = 1;
        if (((cmd == CHN_CMD_RD) ? tp[CHN_TP_PHYRDEN] : tp[CHN_TP_PHYWRDATA]) > 54) lost = 1;
        if (cmd == CHN_CMD_RD) begin
          l_rd[b] = t;
          l_rd_bg[g] = t;
          l_rd_any = t;
        end else begin
          l_wr[b] = t;
          l_wr_bg[g] = t;
          l_wr_any = t;
        end
        for (int k = 0; k < 6; k++) begin
          if (k < 2 || (!bl16 && k >= 4)) begin
            busy[t+((cmd==CHN_CMD_RD)?tp[CHN_TP_RL] : tp[CHN_TP_WL])+k] = 1;
            dbusy[t+((cmd==CHN_CMD_RD)?tp[CHN_TP_PHYRDEN] : tp[CHN_TP_PHYWRDATA])+k] = 1;
          end
        end
        if (ap && open[b]) begin
          open[b] = 0;
          closing[b] = 1;
          ap_at[b] = mx(pre_ready(b), now_ck + ((cur_rate == CHN_RATE_6400) ? 2 : 1));
        end
      end
      CHN_CMD_PRE: begin
        l_pre[b] = t;
        open[b]  = 0;
      end
      CHN_CMD_PREA: begin
        l_prea = t;
        for (int o = 0; o < NB; o++) open[o] = 0;
      end
      CHN_CMD_REFAB: l_refab = t;
      CHN_CMD_REFPB: begin
        l_refpb[b]  = t;
        l_refpb_any = t;
      end
      CHN_CMD_RFMPB: l_rfm[b] = t;
      CHN_CMD_MRW, CHN_CMD_OSCSTART: begin
        l_mrw = t;
        if (cmd == CHN_CMD_MRW && pst == CHN_PST_SR && ma == CHN_MR_FSP) l_fc = t;
      end
      CHN_CMD_MRR: begin
        if (tp[CHN_TP_RL] > 54 || tp[CHN_TP_PHYRDEN] > 54) lost = 1;
        l_mrr = t;
        l_rd_any = mx(l_rd_any, t);
        busy[t+tp[CHN_TP_RL]] = 1;
        busy[t+tp[CHN_TP_RL]+1] = 1;
        dbusy[t+tp[CHN_TP_PHYRDEN]] = 1;
        dbusy[t+tp[CHN_TP_PHYRDEN]+1] = 1;
      end
      CHN_CMD_CASWS: begin
        l_casws  = t;
        wck_on   = 1;
        wck_idle = 0;
      end
      CHN_CMD_PDE: begin
        l_pde = t;
        wck_on = 0;
        pst = (pst == CHN_PST_SR) ? CHN_PST_SRPD : CHN_PST_PD;
      end
      CHN_CMD_PDX: begin
        l_pdx = t;
        pst   = (pst == CHN_PST_SRPD) ? CHN_PST_SR : CHN_PST_ACTIVE;
      end
      CHN_CMD_SRE: begin
        l_sre = t;
        wck_on = 0;
        pst = CHN_PST_SR;
      end
      CHN_CMD_SRX: begin
        l_srx = t;
        pst   = CHN_PST_ACTIVE;
      end
      CHN_CMD_DSE: begin
        wck_on = 0;
        pst = CHN_PST_DS;
      end
      CHN_CMD_DSX: begin
        l_dsx = t;
        pst   = CHN_PST_SR;
      end
      CHN_CMD_ZQSTART: l_zqs = t;
      CHN_CMD_ZQLATCH: l_zql = t;
      default: ;
    endcase
  endtask

  // Auto-precharge completes at its CK, closing bank state
  task automatic model_retire_ap(longint upto);
    for (int o = 0; o < NB; o++) begin
      if (closing[o] && ap_at[o] < upto) closing[o] = 0;
    end
  endtask

  function automatic bit data_pending(longint from);
    foreach (busy[k]) if (k >= from) return 1;
    return 0;
  endfunction

  // Random timing set, small values so constraints interact
  task automatic pick_set(int rate);
    for (int i = 0; i < CHN_TP_NUM; i++) tp[i] = $urandom_range(0, 9);
    tp[CHN_TP_TRC] = $urandom_range(4, 20);
    tp[CHN_TP_TRAS] = $urandom_range(2, 14);
    tp[CHN_TP_TFAW] = $urandom_range(0, 24);
    tp[CHN_TP_TRFCAB] = $urandom_range(5, 40);
    tp[CHN_TP_TRFCPB] = $urandom_range(3, 25);
    tp[CHN_TP_TXSR] = $urandom_range(5, 40);
    tp[CHN_TP_TXDSM] = $urandom_range(0, 3);
    tp[CHN_TP_RL] = $urandom_range(4, 24);
    tp[CHN_TP_WL] = $urandom_range(3, 16);
    tp[CHN_TP_PHYRDEN] = $urandom_range(2, 24);
    tp[CHN_TP_PHYWRDATA] = $urandom_range(2, 24);
    if ($urandom_range(0, 7) == 0) tp[CHN_TP_PHYRDEN] = 58;
    tp[CHN_TP_TZQCAL] = $urandom_range(5, 30);
    if ($urandom_range(0, 3) == 0) tp[CHN_TP_RL] = 60;
  endtask

  task automatic model_reset();
    for (int b = 0; b < NB; b++) begin
      l_act[b] = NEVER;
      l_pre[b] = NEVER;
      l_rd[b] = NEVER;
      l_wr[b] = NEVER;
      l_refpb[b] = NEVER;
      l_rfm[b] = NEVER;
      open[b] = 0;
      closing[b] = 0;
      ap_at[b] = NEVER;
      row[b] = 0;
    end
    for (int g = 0; g < NBG; g++) begin
      l_rd_bg[g] = NEVER;
      l_wr_bg[g] = NEVER;
    end
    l_prea = NEVER;
    l_refab = NEVER;
    l_mrw = NEVER;
    l_mrr = NEVER;
    l_zqs = NEVER;
    l_zql = NEVER;
    l_pdx = NEVER;
    l_srx = NEVER;
    l_dsx = NEVER;
    l_pde = NEVER;
    l_sre = NEVER;
    l_casws = NEVER;
    l_cmd = NEVER;
    l_fc = NEVER;
    l_rd_any = NEVER;
    l_wr_any = NEVER;
    l_refpb_any = NEVER;
    l_act_any = NEVER;
    for (int i = 0; i < 4; i++) act_hist[i] = NEVER;
    last_act_ck = NEVER;
    pst = CHN_PST_ACTIVE;
    wck_on = 0;
    wck_idle = 0;
    lost = 0;
    busy.delete();
    dbusy.delete();
  endtask

  function automatic logic [CHN_CD_W-1:0] make_cd(int cmd, int b, int r, bit ap, bit bl16, int ma);
    logic [CHN_CD_W-1:0] cd;
    cd = '0;
    cd[CHN_CD_V] = 1'b1;
    cd[CHN_CD_CMD+:CHN_CMD_W] = cmd[CHN_CMD_W-1:0];
    cd[CHN_CD_BANK+:CHN_BANK_W] = b[CHN_BANK_W-1:0];
    cd[CHN_CD_ROW+:CHN_ROW_W] = r[CHN_ROW_W-1:0];
    cd[CHN_CD_AP] = ap;
    cd[CHN_CD_BL16] = bl16;
    cd[CHN_CD_MA+:CHN_MA_W] = ma[CHN_MA_W-1:0];
    return cd;
  endfunction

  function automatic bit dut_ok(int cmd, int b, int q);
    case (cmd)
      CHN_CMD_ACT: return tm_act_ok[q*NB+b];
      CHN_CMD_RD: return tm_rd_ok[q*NB+b];
      CHN_CMD_WR: return tm_wr_ok[q*NB+b];
      CHN_CMD_PRE: return tm_pre_ok[q*NB+b];
      CHN_CMD_REFPB: return tm_refpb_ok[q*NB+b];
      CHN_CMD_RFMPB: return tm_rfm_ok[q*NB+b];
      default: return tm_cmd_ok[q*CHN_NUM_CMDS+cmd];
    endcase
  endfunction

  function automatic bit is_bank_cmd(int cmd);
    return cmd == CHN_CMD_ACT || cmd == CHN_CMD_RD || cmd == CHN_CMD_WR || cmd == CHN_CMD_PRE ||
        cmd == CHN_CMD_REFPB || cmd == CHN_CMD_RFMPB;
  endfunction

  // Compare every readiness bit of this cycle with the model
  task automatic compare_all();
    bit m;
    bit d;
    int nb;
    for (int q = 0; q < 2; q++) begin
      for (int cmd = 1; cmd < CHN_NUM_CMDS; cmd++) begin
        nb = is_bank_cmd(cmd) ? NB : 1;
        for (int b = 0; b < nb; b++) begin
          m = allowed(cmd, b, q);
          d = dut_ok(cmd, b, q);
          checks++;
          if (d && !m) begin
            errors++;
            if (errors < 20)
              $display(
                  "ERROR cycle %0d ck %0d: cmd %0d bank %0d phase %0d ready but illegal (wck %0b casws %0d any %0d wrbg %0d rtw %0d slots %0b)",
                  cyc,
                  now_ck,
                  cmd,
                  b,
                  q,
                  wck_on,
                  l_casws,
                  any_ready(
                      0
                  ),
                  l_wr_bg[bg_of(
                      b
                  )],
                  mx(
                      l_rd_any, l_mrr
                  ) + tp[CHN_TP_TRTW],
                  slots_free(
                      now_ck + q + tp[CHN_TP_WL], 1
                  )
              );
          end else if (!d && m) begin
            errors++;
            if (errors < 20)
              $display(
                  "ERROR cycle %0d ck %0d: cmd %0d bank %0d phase %0d legal but not ready (closing %0b ap_at %0d prech %0d busy %0d cmdpd %0d span %0d any %0d pst %0d)",
                  cyc,
                  now_ck,
                  cmd,
                  b,
                  q,
                  closing[b],
                  ap_at[b],
                  prech_ready(
                      b
                  ),
                  busy_ready(
                      b
                  ),
                  l_cmd + tp[CHN_TP_TCMDPD],
                  span_ready(),
                  any_ready(
                      0
                  ),
                  pst
              );
          end
        end
      end
    end

    // WCK sync for the pick, in the next cycle after the held command
    checks++;
    if (tm_wck_synced !== (wck_on && now_ck >= l_casws + tp[CHN_TP_TWCKENL])) begin
      errors++;
      if (errors < 20)
        $display("ERROR cycle %0d: wck synced %b model %b", cyc, tm_wck_synced, wck_on);
    end
  endtask

  // Choose up to one row command and one column command for this cycle
  int pick_cmd [2];
  int pick_bank[2];
  int pick_row [2];
  bit pick_ap  [2];
  bit pick_bl16[2];
  int pick_ma  [2];

  // Status of this cycle, before the held command; the bus, WCK sync and phase mask are those
  // of the next cycle, for the pick
  task automatic compare_status();
    longint next_ck;
    bit next_cmd;
    if (cur_rate == CHN_RATE_6400) next_ck = now_ck + 2;
    else if (cur_rate == CHN_RATE_3200) next_ck = now_ck + 1;
    else next_ck = cmd_cyc ? now_ck + 1 : now_ck;
    next_cmd = (cur_rate != CHN_RATE_1600) || ((cyc + 1) % 2 == 0);
    // Bank and bus status
    for (int b = 0; b < NB; b++) begin
      checks++;
      if (tm_bank_open[b] !== open[b] ||
          (open[b] && tm_bank_row[b*CHN_ROW_W+:CHN_ROW_W] !== row[b][CHN_ROW_W-1:0])) begin
        errors++;
        if (errors < 20) $display("ERROR cycle %0d: bank %0d open/row mismatch", cyc, b);
      end
    end
    checks++;
    if (tm_bus_idle !== (now_ck >= span_ready())) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: bus idle %0b", cyc, tm_bus_idle);
    end
    checks++;
    if (!lost && (tm_data_slots[0] !== (cmd_cyc && busy.exists(
            now_ck
        )) || tm_data_slots[1] !== (cur_rate == CHN_RATE_6400 && busy.exists(
            now_ck + 1
        )))) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: data slots %b", cyc, tm_data_slots);
    end
    checks++;
    if (tm_wck_on !== wck_on) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: wck %b model %b", cyc, tm_wck_on, wck_on);
    end
    checks++;
    if (tm_phase_mask !== {cur_rate == CHN_RATE_6400 && next_cmd, next_cmd && next_ck != last_act_ck + 1}) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: phase mask %b", cyc, tm_phase_mask);
    end
    checks++;
    if (tm_rd_lat !== tp[CHN_TP_PHYRDEN][CHN_TP_W-1:0] || tm_wr_lat !== tp[CHN_TP_PHYWRDATA][CHN_TP_W-1:0]) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: latencies", cyc);
    end
    begin
      bit all_closed;
      all_closed = 1;
      for (int b = 0; b < NB; b++) all_closed &= !open[b] && !(closing[b] && ap_at[b] > now_ck - 1);
      checks++;
      if (banks_closed !== all_closed) begin
        errors++;
        if (errors < 20) $display("ERROR cycle %0d: banks_closed %b", cyc, banks_closed);
      end
    end
  endtask

  task automatic choose(int illegal_pct);
    int c, b, q, tries;
    bit want_illegal;
    int row_cmds[$];
    pick_cmd[0] = CHN_CMD_NOP;
    pick_cmd[1] = CHN_CMD_NOP;
    row_cmds = '{
        CHN_CMD_ACT,
        CHN_CMD_ACT,
        CHN_CMD_ACT,
        CHN_CMD_PRE,
        CHN_CMD_PRE,
        CHN_CMD_PREA,
        CHN_CMD_REFAB,
        CHN_CMD_REFPB,
        CHN_CMD_REFPB,
        CHN_CMD_RFMPB,
        CHN_CMD_MRW,
        CHN_CMD_MRR,
        CHN_CMD_CASWS,
        CHN_CMD_CASWS,
        CHN_CMD_PDE,
        CHN_CMD_PDX,
        CHN_CMD_SRE,
        CHN_CMD_SRX,
        CHN_CMD_DSE,
        CHN_CMD_DSX,
        CHN_CMD_ZQSTART,
        CHN_CMD_ZQLATCH,
        CHN_CMD_OSCSTART
    };
    if (!cmd_cyc) return;
    want_illegal = ($urandom_range(0, 99) < illegal_pct);

    // Row or maintenance command
    for (tries = 0; tries < 6; tries++) begin
      c = row_cmds[$urandom_range(0, row_cmds.size()-1)];
      b = $urandom_range(0, NB - 1);
      q = (cur_rate == CHN_RATE_6400) ? $urandom_range(0, 1) : 0;
      if (allowed(c, b, q) || (want_illegal && phase_open(q) && c != CHN_CMD_RD)) begin
        if (c == CHN_CMD_ACT && !bank_idle(b, now_ck + q)) continue;
        if ((c == CHN_CMD_PRE) && !open[b]) continue;
        if (!allowed(c, b, q) && !(pst == CHN_PST_ACTIVE)) continue;
        if (!allowed(
                c, b, q
            ) && (c == CHN_CMD_PDE || c == CHN_CMD_PDX || c == CHN_CMD_SRE || c == CHN_CMD_SRX ||
                  c == CHN_CMD_DSE || c == CHN_CMD_DSX || c == CHN_CMD_CASWS || c ==
                  CHN_CMD_REFPB || c == CHN_CMD_RFMPB || c == CHN_CMD_REFAB || c == CHN_CMD_PREA))
          continue;
        pick_cmd[q]  = c;
        pick_bank[q] = b;
        pick_row[q]  = $urandom_range(0, 1000);
        pick_ap[q]   = 0;
        pick_bl16[q] = 0;
        pick_ma[q]   = ($urandom_range(0, 3) == 0) ? CHN_MR_FSP : 5;
        break;
      end
    end

    // Column command on a free phase, never to the row command's bank
    if (pick_cmd[0] == CHN_CMD_ACT && cur_rate == CHN_RATE_6400) return;
    for (int r = 0; r < 2; r++) begin
      if (!(pick_cmd[r] inside {CHN_CMD_NOP, CHN_CMD_ACT, CHN_CMD_PRE, CHN_CMD_REFPB, CHN_CMD_RFMPB}))
        return;
    end
    for (tries = 0; tries < 6; tries++) begin
      c = ($urandom_range(0, 1) == 0) ? CHN_CMD_RD : CHN_CMD_WR;
      b = $urandom_range(0, NB - 1);
      q = (cur_rate == CHN_RATE_6400) ? $urandom_range(0, 1) : 0;
      if (pick_cmd[q] != CHN_CMD_NOP) continue;
      if (pick_cmd[1-q] != CHN_CMD_NOP && pick_bank[1-q] == b) continue;
      if (!open[b]) continue;
      if (allowed(c, b, q) || (want_illegal && phase_open(q) && pst == CHN_PST_ACTIVE)) begin
        pick_cmd[q]  = c;
        pick_bank[q] = b;
        pick_row[q]  = 0;
        pick_ap[q]   = ($urandom_range(0, 5) == 0);
        pick_bl16[q] = ($urandom_range(0, 3) == 0);
        pick_ma[q]   = 0;
        break;
      end
    end
  endtask

  // Advance the model's clock to the next cycle
  task automatic model_next_cycle();
    longint next_ck;
    bit col;
    col = (pick_cmd[0] == CHN_CMD_RD || pick_cmd[0] == CHN_CMD_WR ||
           pick_cmd[1] == CHN_CMD_RD || pick_cmd[1] == CHN_CMD_WR);
    if (cur_rate == CHN_RATE_6400) next_ck = now_ck + 2;
    else if (cur_rate == CHN_RATE_3200) next_ck = now_ck + 1;
    else next_ck = cmd_cyc ? now_ck + 1 : now_ck;

    // WCK stops once the idle time passes with no data after sync
    if (wck_on && now_ck >= l_casws + tp[CHN_TP_TWCKENL] && pick_cmd[0] != CHN_CMD_CASWS &&
        pick_cmd[1] != CHN_CMD_CASWS) begin
      if (!col && !data_pending(next_ck) && !(lost && next_ck < span_ready())) begin
        if (wck_idle >= wck_idle_limit) wck_on = 0;
        else wck_idle++;
      end else begin
        wck_idle = 0;
      end
    end else begin
      wck_idle = 0;
    end
    model_retire_ap(next_ck);
    if (lost && next_ck >= span_ready()) lost = 0;
    foreach (busy[k]) if (k < next_ck - 8) busy.delete(k);
    foreach (dbusy[k]) if (k < next_ck - 8) dbusy.delete(k);
    now_ck = next_ck;
    cyc++;
    cmd_cyc = (cur_rate != CHN_RATE_1600) || (cyc % 2 == 0);
  endtask

  task automatic load_set();
    for (int i = 0; i < CHN_TP_NUM; i++) begin
      tset_wr_en   <= 1'b1;
      tset_wr_idx  <= i[CHN_TP_IDX_W-1:0];
      tset_wr_data <= tp[i][CHN_TP_W-1:0];
      @(posedge clk);
    end
    tset_wr_en <= 1'b0;
    sw_swap <= 1'b1;
    @(posedge clk);
    sw_swap <= 1'b0;
  endtask

  // Fill the inactive set with other values, which must change nothing
  task automatic scribble_free_set();
    tset_wr_en   <= 1'b1;
    tset_wr_idx  <= CHN_TP_IDX_W'($urandom_range(0, CHN_TP_NUM - 1));
    tset_wr_data <= CHN_TP_W'($urandom_range(0, 50));
  endtask

  task automatic run_segment(int seg, int rate, int illegal_pct);
    int errors_at_start;
    errors_at_start = errors;
    seg_now = seg;
    dut.u_timing_chk.issue_check_en = (illegal_pct == 0);
    cur_rate = rate[CHN_RATE_W-1:0];
    rst_n <= 1'b0;
    iss_cd <= '0;
    tset_wr_en <= 1'b0;
    sw_swap <= 1'b0;
    pick_set(rate);
    wck_idle_limit = $urandom_range(0, 12);
    cfg_pwr <= '0;
    cfg_pwr[CHN_CW_WCK_IDLE+:CHN_CW_WCK_IDLE_W] <= wck_idle_limit[CHN_CW_WCK_IDLE_W-1:0];
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_set();

    // Let the tCMDPD that the swap starts pass, at most two cycles a CK
    repeat (2 + 2 * tp[CHN_TP_TCMDPD]) @(posedge clk);

    // The first compared cycle is even at 1600
    model_reset();
    cyc = 0;
    now_ck = 0;
    #0.1;
    if (rate == CHN_RATE_1600 && dut.odd_q) @(posedge clk);
    cmd_cyc = 1;
    hold_cmd[0] = CHN_CMD_NOP;
    hold_cmd[1] = CHN_CMD_NOP;
    hold_cd = '0;
    for (int n = 0; n < CYCLES; n++) begin
      // The issue register holds the commands chosen in the cycle before, which issue now, and
      // the readiness of this cycle is for the next one
      #0.1;
      iss_cd = hold_cd;
      #0.1;
      compare_status();
      for (int q = 0; q < 2; q++) begin
        pick_cmd[q]  = hold_cmd[q];
        pick_bank[q] = hold_bank[q];
        pick_row[q]  = hold_row[q];
        pick_ap[q]   = hold_ap[q];
        pick_bl16[q] = hold_bl16[q];
        pick_ma[q]   = hold_ma[q];
      end
      for (int q = 0; q < 2; q++) begin
        if (pick_cmd[q] != CHN_CMD_NOP)
          model_issue(pick_cmd[q], pick_bank[q], q, pick_row[q], pick_ap[q], pick_bl16[q],
                      pick_ma[q]);
      end
      model_next_cycle();
      compare_all();
      choose(illegal_pct);
      hold_cd = '0;
      for (int q = 0; q < 2; q++) begin
        if (pick_cmd[q] != CHN_CMD_NOP) begin
          if (verbose)
            $display(
                "  cycle %0d ck %0d pick cmd %0d bank %0d phase %0d legal %0b",
                cyc,
                now_ck + q,
                pick_cmd[q],
                pick_bank[q],
                q,
                legal(
                    pick_cmd[q], pick_bank[q], q
                )
            );
          if (!legal(pick_cmd[q], pick_bank[q], q)) illegal_issued++;
          issued++;
          per_cmd[pick_cmd[q]]++;
          hold_cd[q*CHN_CD_W+:CHN_CD_W] =
              make_cd(pick_cmd[q], pick_bank[q], pick_row[q], pick_ap[q], pick_bl16[q], pick_ma[q]);
        end
        hold_cmd[q]  = pick_cmd[q];
        hold_bank[q] = pick_bank[q];
        hold_row[q]  = pick_row[q];
        hold_ap[q]   = pick_ap[q];
        hold_bl16[q] = pick_bl16[q];
        hold_ma[q]   = pick_ma[q];
      end
      if ($urandom_range(0, 9) == 0) scribble_free_set();
      else tset_wr_en <= 1'b0;
      @(posedge clk);
      if (errors - errors_at_start > 40) break;
    end
    iss_cd <= '0;

    // A rate change blocks every command for the first cycle at the new rate
    @(posedge clk);
    #0.1;
    if (rate == CHN_RATE_6400) cur_rate = CHN_RATE_1600;
    else cur_rate = CHN_RATE_6400;
    #0.1;
    checks++;
    if (tm_act_ok !== '0 || tm_rd_ok !== '0 || tm_wr_ok !== '0 || tm_pre_ok !== '0 ||
        tm_refpb_ok !== '0 || tm_rfm_ok !== '0 || tm_cmd_ok !== '0 || tm_phase_mask !== '0) begin
      errors++;
      $display("ERROR: readiness in the first cycle after a rate change");
    end
    $display(
        "segment %0d rate %0d illegal %0d%%: %0d commands (%0d illegal), %0d checks, %0d errors",
        seg, rate, illegal_pct, issued, illegal_issued, checks, errors - errors_at_start);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    cur_rate = CHN_RATE_6400;
    iss_cd = '0;
    tset_wr_en = 1'b0;
    tset_wr_idx = '0;
    tset_wr_data = '0;
    sw_swap = 1'b0;
    cfg_pwr = '0;
    for (int s = 0; s < 9; s++) begin
      run_segment(s, (s % 3 == 0) ? CHN_RATE_6400 : ((s % 3 == 1) ? CHN_RATE_3200 : CHN_RATE_1600),
                  (s < 3) ? 0 : 10);
    end
    for (int c = 1; c < CHN_NUM_CMDS; c++) begin
      $display("  command %0d issued %0d times", c, per_cmd[c]);
    end
    if (errors == 0) begin
      $display("PASS tb_timing: %0d commands, %0d checks", issued, checks);
    end else begin
      $display("FAIL tb_timing: %0d errors", errors);
      $fatal(1, "tb_timing failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2.5 * (9 * (CYCLES + 100)) * 1.5);
    $fatal(1, "tb_timing watchdog");
  end

endmodule
