// Timing and power-state rule proof

module chn_timing_fv #(
    parameter integer NUM_BANKS = 2,
    parameter integer BANK_STEP = 1,
    parameter integer RATE = -1,
    parameter integer PAR_MAX = 15,
    parameter integer LAT_MAX = 15,
    parameter integer XDSM_MAX = 3,
    parameter integer WCK_IDLE_MAX = 7
) (
    clk,
    rst_n,
    cur_rate,
    tset_wr_en,
    tset_wr_idx,
    tset_wr_data,
    sw_swap,
    cfg_pwr,
    env_cd
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = NUM_BANKS;
  localparam integer NBG = (NB - 1) * BANK_STEP / 4 + 1;
  localparam integer BI_W = (NB > 1) ? $clog2(NB) : 1;
  localparam integer EW = 6;
  localparam [EW-1:0] SAT = {EW{1'b1}};
  localparam integer XW = 8;
  localparam [XW-1:0] XSAT = {XW{1'b1}};
  localparam integer HM = LAT_MAX + 8;
  localparam integer WL_W = CHN_TP_W + 5;

  input wire clk;
  input wire rst_n;
  input wire [CHN_RATE_W-1:0] cur_rate;
  input wire tset_wr_en;
  input wire [CHN_TP_IDX_W-1:0] tset_wr_idx;
  input wire [CHN_TP_W-1:0] tset_wr_data;
  input wire sw_swap;
  input wire [CHN_CW_W-1:0] cfg_pwr;
  input wire [2*CHN_CD_W-1:0] env_cd;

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
  wire [2*CHN_CD_W-1:0] iss_cd;

  chn_timing #(
      .NUM_BANKS(NB),
      .BANK_STEP(BANK_STEP)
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

  // Start in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);
  always @(*) if (!init_q) assume (rst_n);

  // Rate and power settings fixed after reset
  reg [CHN_RATE_W-1:0] rate_q;
  reg [CHN_CW_WCK_IDLE_W-1:0] wck_idle_q;
  wire [CHN_CW_WCK_IDLE_W-1:0] wck_idle = cfg_pwr[CHN_CW_WCK_IDLE+:CHN_CW_WCK_IDLE_W];
  always @(posedge clk) begin
    rate_q <= cur_rate;
    wck_idle_q <= wck_idle;
  end
  always @(*) begin
    assume (cur_rate == CHN_RATE_6400 || cur_rate == CHN_RATE_3200 || cur_rate == CHN_RATE_1600);
    if (RATE >= 0) assume (cur_rate == RATE);
    assume (wck_idle <= WCK_IDLE_MAX);
    if (!init_q) begin
      assume (cur_rate == rate_q);
      assume (wck_idle == wck_idle_q);
    end
  end

  // The timing sets are cut to arbitrary constants in the script, so nothing is loaded and no
  // swap happens. Every parameter lies in 0 to PAR_MAX CK, the latencies in 0 to LAT_MAX and
  // tXDSM in 0 to XDSM_MAX units of 16 CK.
  integer k;
  always @(*) begin
    assume (!tset_wr_en && !sw_swap);
    for (k = 0; k < CHN_TP_NUM; k = k + 1) begin
      if (k == CHN_TP_RL || k == CHN_TP_WL || k == CHN_TP_PHYRDEN || k == CHN_TP_PHYWRDATA)
        assume (dut.tset0[k] <= LAT_MAX);
      else if (k == CHN_TP_TXDSM) assume (dut.tset0[k] <= XDSM_MAX);
      else assume (dut.tset0[k] <= PAR_MAX);
    end
  end

  function automatic [EW-1:0] par(input integer idx);
    par = dut.tset0[idx][EW-1:0];
  endfunction

  wire [EW-1:0] t_rcd = par(CHN_TP_TRCD);
  wire [EW-1:0] t_rppb = par(CHN_TP_TRPPB);
  wire [EW-1:0] t_rpab = par(CHN_TP_TRPAB);
  wire [EW-1:0] t_ras = par(CHN_TP_TRAS);
  wire [EW-1:0] t_rc = par(CHN_TP_TRC);
  wire [EW-1:0] t_rrd = par(CHN_TP_TRRD);
  wire [EW-1:0] t_faw = par(CHN_TP_TFAW);
  wire [EW-1:0] t_ccds = par(CHN_TP_TCCDS);
  wire [EW-1:0] t_ccdl = par(CHN_TP_TCCDL);
  wire [EW-1:0] t_wtrs = par(CHN_TP_TWTRS);
  wire [EW-1:0] t_wtrl = par(CHN_TP_TWTRL);
  wire [EW-1:0] t_rtw = par(CHN_TP_TRTW);
  wire [EW-1:0] t_rtp = par(CHN_TP_TRTP);
  wire [EW-1:0] t_wrpre = par(CHN_TP_TWRPRE);
  wire [EW-1:0] t_rfcab = par(CHN_TP_TRFCAB);
  wire [EW-1:0] t_rfcpb = par(CHN_TP_TRFCPB);
  wire [EW-1:0] t_pbr2pbr = par(CHN_TP_TPBR2PBR);
  wire [EW-1:0] t_pbr2act = par(CHN_TP_TPBR2ACT);
  wire [EW-1:0] t_mrw = par(CHN_TP_TMRW);
  wire [EW-1:0] t_mrd = par(CHN_TP_TMRD);
  wire [EW-1:0] t_mrr = par(CHN_TP_TMRR);
  wire [EW-1:0] t_zqlat = par(CHN_TP_TZQLAT);
  wire [EW-1:0] t_cke = par(CHN_TP_TCKE);
  wire [EW-1:0] t_xp = par(CHN_TP_TXP);
  wire [EW-1:0] t_sr = par(CHN_TP_TSR);
  wire [EW-1:0] t_xsr = par(CHN_TP_TXSR);
  wire [EW-1:0] t_cmdpd = par(CHN_TP_TCMDPD);
  wire [EW-1:0] t_wckenl = par(CHN_TP_TWCKENL);
  wire [EW-1:0] t_rfmpb = par(CHN_TP_TRFMPB);
  wire [EW-1:0] t_zqcal = par(CHN_TP_TZQCAL);
  wire [EW-1:0] t_fc = par(CHN_TP_TFC);
  wire [XW-1:0] t_xdsm = {dut.tset0[CHN_TP_TXDSM][XW-5:0], 4'b0000};
  wire [EW-1:0] l_rl = par(CHN_TP_RL);
  wire [EW-1:0] l_wl = par(CHN_TP_WL);
  wire [EW-1:0] l_rden = par(CHN_TP_PHYRDEN);
  wire [EW-1:0] l_wrdata = par(CHN_TP_PHYWRDATA);

  // First cycle after reset, which the engine computed for its reset rate
  reg run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // CK stepping of the rate
  reg odd_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) odd_q <= 1'b0;
    else odd_q <= (cur_rate == CHN_RATE_1600) & ~odd_q;
  end
  wire [1:0] step = (cur_rate == CHN_RATE_6400) ? 2'd2 : (odd_q ? 2'd0 : 2'd1);

  // Decode the offered commands
  wire [1:0] v;
  wire [CHN_CMD_W-1:0] cmd[0:1];
  wire [CHN_BANK_W-1:0] bank_full[0:1];
  wire [BI_W-1:0] bank[0:1];
  wire [CHN_BG_W-1:0] group[0:1];
  wire [1:0] ap;
  wire [1:0] bl16;
  wire [CHN_MA_W-1:0] ma[0:1];
  genvar gq;
  generate
    for (gq = 0; gq < 2; gq = gq + 1) begin : g_dec
      wire [CHN_CD_W-1:0] cd = env_cd[gq*CHN_CD_W+:CHN_CD_W];
      assign v[gq] = cd[CHN_CD_V] & (cd[CHN_CD_CMD+:CHN_CMD_W] != CHN_CMD_NOP);
      assign cmd[gq] = cd[CHN_CD_CMD+:CHN_CMD_W];
      assign bank_full[gq] = cd[CHN_CD_BANK+:CHN_BANK_W];
      wire [CHN_BANK_W-1:0] index = cd[CHN_CD_BANK+:CHN_BANK_W] / BANK_STEP;
      assign bank[gq] = index[BI_W-1:0];
      assign group[gq] = cd[CHN_CD_BANK+CHN_BA_W+:CHN_BG_W];
      assign ap[gq] = cd[CHN_CD_AP];
      assign bl16[gq] = cd[CHN_CD_BL16];
      assign ma[gq] = cd[CHN_CD_MA+:CHN_MA_W];
      assign iss_cd[gq*CHN_CD_W+:CHN_CD_W] = v[gq] ? cd : {CHN_CD_W{1'b0}};
    end
  endgenerate

  function automatic is_bank_cmd(input [CHN_CMD_W-1:0] c);
    is_bank_cmd = (c == CHN_CMD_ACT) | (c == CHN_CMD_RD) | (c == CHN_CMD_WR) |
        (c == CHN_CMD_PRE) | (c == CHN_CMD_REFPB) | (c == CHN_CMD_RFMPB);
  endfunction
  function automatic is_col(input [CHN_CMD_W-1:0] c);
    is_col = (c == CHN_CMD_RD) | (c == CHN_CMD_WR) | (c == CHN_CMD_CASWS);
  endfunction
  function automatic is_row(input [CHN_CMD_W-1:0] c);
    is_row = (c == CHN_CMD_ACT) | (c == CHN_CMD_PRE) | (c == CHN_CMD_REFPB) | (c == CHN_CMD_RFMPB);
  endfunction

  // Issue only what the engine declares ready, with the scheduler's same-cycle pair rules
  integer q;
  reg [1:0] ready;
  always @(*) begin
    for (q = 0; q < 2; q = q + 1) begin
      case (cmd[q])
        CHN_CMD_ACT: ready[q] = tm_act_ok[q*NB+bank[q]];
        CHN_CMD_RD: ready[q] = tm_rd_ok[q*NB+bank[q]];
        CHN_CMD_WR: ready[q] = tm_wr_ok[q*NB+bank[q]];
        CHN_CMD_PRE: ready[q] = tm_pre_ok[q*NB+bank[q]];
        CHN_CMD_REFPB: ready[q] = tm_refpb_ok[q*NB+bank[q]];
        CHN_CMD_RFMPB: ready[q] = tm_rfm_ok[q*NB+bank[q]];
        default: ready[q] = (cmd[q] < CHN_NUM_CMDS) ? tm_cmd_ok[q*CHN_NUM_CMDS+cmd[q]] : 1'b0;
      endcase
      if (v[q]) begin
        assume (ready[q]);
        if (is_bank_cmd(cmd[q]))
          assume (bank_full[q] / BANK_STEP < NB && bank_full[q] % BANK_STEP == 0);
      end
    end
    if (v[0] && v[1]) begin
      assume ((is_col(cmd[0]) && is_row(cmd[1])) || (is_row(cmd[0]) && is_col(cmd[1])));
      assume (cmd[0] == CHN_CMD_CASWS || cmd[1] == CHN_CMD_CASWS || bank[0] != bank[1]);
      // ACT takes two phases
      assume (cmd[0] != CHN_CMD_ACT);
    end
  end

  // Events of this cycle by phase, bit 0 phase 0
  function automatic [1:0] at(input [CHN_CMD_W-1:0] c);
    at = {v[1] & (cmd[1] == c), v[0] & (cmd[0] == c)};
  endfunction
  function automatic [1:0] at_bank(input [CHN_CMD_W-1:0] c, input integer b);
    at_bank = at(c) & {bank[1] == b, bank[0] == b};
  endfunction

  wire [1:0] act_at = at(CHN_CMD_ACT);
  wire [1:0] rd_at = at(CHN_CMD_RD);
  wire [1:0] wr_at = at(CHN_CMD_WR);
  wire [1:0] mrr_at = at(CHN_CMD_MRR);
  wire [1:0] prea_at = at(CHN_CMD_PREA);
  wire [1:0] refab_at = at(CHN_CMD_REFAB);
  wire [1:0] refpb_at = at(CHN_CMD_REFPB);
  wire [1:0] pde_at = at(CHN_CMD_PDE);
  wire [1:0] pdx_at = at(CHN_CMD_PDX);
  wire [1:0] sre_at = at(CHN_CMD_SRE);
  wire [1:0] srx_at = at(CHN_CMD_SRX);
  wire [1:0] dsx_at = at(CHN_CMD_DSX);
  wire [1:0] zqs_at = at(CHN_CMD_ZQSTART);
  wire [1:0] zql_at = at(CHN_CMD_ZQLATCH);
  wire [1:0] cas_at = at(CHN_CMD_CASWS);
  wire [1:0] mrw_at = at(CHN_CMD_MRW) | at(CHN_CMD_OSCSTART);
  wire [1:0] pdent_at = at(CHN_CMD_PDE) | at(CHN_CMD_SRE) | at(CHN_CMD_DSE);

  // Elapsed CK since each event, from the event to phase 0 of this cycle, saturating
  reg [EW-1:0] s_act[0:NB-1];
  reg [EW-1:0] s_rd[0:NB-1];
  reg [EW-1:0] s_wr[0:NB-1];
  reg [EW-1:0] s_pre[0:NB-1];
  reg [EW-1:0] s_refpb[0:NB-1];
  reg [EW-1:0] s_rfm[0:NB-1];
  reg [EW-1:0] s_rd_bg[0:NBG-1];
  reg [EW-1:0] s_wr_bg[0:NBG-1];
  reg [EW-1:0] s_faw[0:3];
  reg [EW-1:0] s_act_any;
  reg [EW-1:0] s_prea;
  reg [EW-1:0] s_refab;
  reg [EW-1:0] s_refpb_any;
  reg [EW-1:0] s_pde;
  reg [EW-1:0] s_pdx;
  reg [EW-1:0] s_sre;
  reg [EW-1:0] s_srx;
  reg [EW-1:0] s_mrw;
  reg [EW-1:0] s_mrr;
  reg [EW-1:0] s_zqs;
  reg [EW-1:0] s_zql;
  reg [EW-1:0] s_cas;
  reg [EW-1:0] s_fc;
  reg [EW-1:0] s_any;
  reg [XW-1:0] s_dsx;
  reg [NB-1:0] open_q;
  reg [NB-1:0] ap_closed_q;
  reg [2:0] pst_q;
  reg wck_live_q;
  reg [HM-1:0] occ_dev_q;
  reg [HM-1:0] occ_dfi_q;
  wire [1:0] fc_at = at(CHN_CMD_MRW) & {ma[1] == CHN_MR_FSP, ma[0] == CHN_MR_FSP} &
      {2{pst_q == CHN_PST_SR}};

  function automatic [EW-1:0] adv(input [EW-1:0] s, input [1:0] st);
    reg [EW:0] sum;
    begin
      sum = {1'b0, s} + {{(EW - 1) {1'b0}}, st};
      adv = sum[EW] ? SAT : sum[EW-1:0];
    end
  endfunction

  // Elapsed CK from an event to a command on phase ph; at0 marks the event on phase 0 now
  function automatic [EW-1:0] el(input [EW-1:0] s, input at0, input integer ph);
    el = (ph == 1) ? (at0 ? 1 : adv(s, 2'd1)) : s;
  endfunction

  // Elapsed CK past the point where an auto-precharge became legal, negative before it
  function automatic signed [EW+1:0] past(input [EW-1:0] e, input [EW-1:0] t);
    past = $signed({2'b00, e}) - $signed({2'b00, t});
  endfunction

  // Data-bus footprints of a burst on phase ph at latency lat
  function automatic [HM-1:0] foot(input short, input [EW-1:0] lat, input integer ph);
    foot = (short ? {{(HM - 2) {1'b0}}, 2'b11} : {{(HM - 6) {1'b0}}, 6'b110011}) << (lat + ph);
  endfunction

  reg [HM-1:0] dev_new[0:1];
  reg [HM-1:0] dfi_new[0:1];
  always @(*) begin
    for (q = 0; q < 2; q = q + 1) begin
      dev_new[q] = {HM{1'b0}};
      dfi_new[q] = {HM{1'b0}};
      if (rd_at[q]) begin
        dev_new[q] = foot(bl16[q], l_rl, q);
        dfi_new[q] = foot(bl16[q], l_rden, q);
      end
      if (wr_at[q]) begin
        dev_new[q] = foot(bl16[q], l_wl, q);
        dfi_new[q] = foot(bl16[q], l_wrdata, q);
      end
      if (mrr_at[q]) begin
        dev_new[q] = foot(1'b1, l_rl, q);
        dfi_new[q] = foot(1'b1, l_rden, q);
      end
    end
  end

  // Check every command of the cycle
  integer b;
  generate
    for (gq = 0; gq < 2; gq = gq + 1) begin : g_chk
      localparam integer P = gq;
      integer c;
      always @(posedge clk) begin
        if (rst_n && v[P]) begin
          // Phase and rate, and the second CK of an ACT
          a_phase : assert ((P == 0 && step != 2'd0) || (P == 1 && step == 2'd2));
          a_act_second_ck : assert (el(s_act_any, act_at[0], P) >= 2);

          // Power-state legality
          case (pst_q)
            CHN_PST_ACTIVE:
            a_pst_active :
            assert (cmd[P] != CHN_CMD_PDX && cmd[P] != CHN_CMD_SRX &&
                    cmd[P] != CHN_CMD_DSX && cmd[P] != CHN_CMD_DSE);
            CHN_PST_PD, CHN_PST_SRPD: a_pst_pd : assert (cmd[P] == CHN_CMD_PDX);
            CHN_PST_SR:
            a_pst_sr :
            assert (cmd[P] == CHN_CMD_SRX || cmd[P] == CHN_CMD_PDE ||
                    cmd[P] == CHN_CMD_DSE || cmd[P] == CHN_CMD_MRW || cmd[P] == CHN_CMD_MRR);
            CHN_PST_DS: a_pst_ds : assert (cmd[P] == CHN_CMD_DSX);
            default: a_pst_known : assert (1'b0);
          endcase

          // Bank state
          if (cmd[P] == CHN_CMD_ACT) a_act_closed : assert (!open_q[bank[P]]);
          if (cmd[P] == CHN_CMD_RD || cmd[P] == CHN_CMD_WR) a_col_open : assert (open_q[bank[P]]);
          if (cmd[P] == CHN_CMD_REFPB || cmd[P] == CHN_CMD_RFMPB)
            a_refpb_closed : assert (!open_q[bank[P]]);
          if (cmd[P] == CHN_CMD_REFAB || cmd[P] == CHN_CMD_SRE)
            a_all_closed : assert (open_q == {NB{1'b0}});

          // Channel-wide minimums after REFAB, PDX, SRX, DSX, MRR, ZQ latch and MRW
          a_trfcab : assert (el(s_refab, refab_at[0], P) >= t_rfcab);
          a_txp : assert (el(s_pdx, pdx_at[0], P) >= t_xp);
          a_txsr : assert (el(s_srx, srx_at[0], P) >= t_xsr);
          a_tmrr : assert (el(s_mrr, mrr_at[0], P) >= t_mrr);
          a_tzqlat : assert (el(s_zql, zql_at[0], P) >= t_zqlat);
          a_txdsm : assert (((P == 1) ? (dsx_at[0] ? 1 : s_dsx + 1) : s_dsx) >= t_xdsm);
          if (cmd[P] == CHN_CMD_MRW) a_tmrw : assert (el(s_mrw, mrw_at[0], P) >= t_mrw);
          else a_tmrd : assert (el(s_mrw, mrw_at[0], P) >= t_mrd);

          // Power-state entry and exit
          if (cmd[P] == CHN_CMD_PDE || cmd[P] == CHN_CMD_SRE || cmd[P] == CHN_CMD_DSE)
            a_tcmdpd : assert (el(s_any, v[0], P) >= t_cmdpd);
          if (cmd[P] == CHN_CMD_PDX) a_tcke : assert (el(s_pde, pde_at[0], P) >= t_cke);
          if (cmd[P] == CHN_CMD_SRX || (cmd[P] == CHN_CMD_PDE && pst_q == CHN_PST_SR))
            a_tsr : assert (el(s_sre, sre_at[0], P) >= t_sr);
          if (cmd[P] == CHN_CMD_SRX) a_tfc : assert (el(s_fc, fc_at[0], P) >= t_fc);
          if (cmd[P] == CHN_CMD_ZQLATCH) a_tzqcal : assert (el(s_zqs, zqs_at[0], P) >= t_zqcal);

          // Row commands
          if (cmd[P] == CHN_CMD_ACT) begin
            a_trc : assert (el(s_act[bank[P]], 1'b0, P) >= t_rc);
            a_trppb : assert (el(s_pre[bank[P]], 1'b0, P) >= t_rppb);
            a_trpab : assert (el(s_prea, prea_at[0], P) >= t_rpab);
            a_trfcpb : assert (el(s_refpb[bank[P]], 1'b0, P) >= t_rfcpb);
            a_tfaw : assert (el(s_faw[3], 1'b0, P) >= t_faw);
            if (ap_closed_q[bank[P]]) begin
              a_trtp_ap : assert (past(el(s_rd[bank[P]], 1'b0, P), t_rtp) >= $signed({2'b00, t_rppb}));
              a_twr_ap : assert (past(el(s_wr[bank[P]], 1'b0, P), t_wrpre) >= $signed({2'b00, t_rppb}));
              a_tras_ap : assert (past(el(s_act[bank[P]], 1'b0, P), t_ras) >= $signed({2'b00, t_rppb}));
            end
            for (c = 0; c < NB; c = c + 1) begin
              if (c != bank[P]) begin
                assert (el(s_act[c], 1'b0, P) >= t_rrd);
                assert (el(s_refpb[c], P == 1 && refpb_at[0] && bank[0] == c, P) >= t_pbr2act);
              end
            end
          end
          if (cmd[P] == CHN_CMD_PRE) begin
            a_tras : assert (el(s_act[bank[P]], 1'b0, P) >= t_ras);
            a_trtp : assert (el(s_rd[bank[P]], 1'b0, P) >= t_rtp);
            a_twrpre : assert (el(s_wr[bank[P]], 1'b0, P) >= t_wrpre);
          end
          if (cmd[P] == CHN_CMD_PREA) begin
            for (c = 0; c < NB; c = c + 1) begin
              if (open_q[c]) begin
                assert (el(s_act[c], 1'b0, P) >= t_ras);
                assert (el(s_rd[c], 1'b0, P) >= t_rtp);
                assert (el(s_wr[c], 1'b0, P) >= t_wrpre);
              end
            end
          end
          if (cmd[P] == CHN_CMD_REFPB) begin
            a_trfcpb_ref : assert (el(s_refpb[bank[P]], 1'b0, P) >= t_rfcpb);
            a_tpbr2pbr : assert (el(s_refpb_any, refpb_at[0], P) >= t_pbr2pbr);
          end
          if (is_bank_cmd(cmd[P])) a_trfmpb : assert (el(s_rfm[bank[P]], 1'b0, P) >= t_rfmpb);

          // Column commands by bank group
          if (cmd[P] == CHN_CMD_RD || cmd[P] == CHN_CMD_WR) begin
            a_trcd : assert (el(s_act[bank[P]], 1'b0, P) >= t_rcd);
            a_twckenl : assert (el(s_cas, 1'b0, P) >= t_wckenl);
            a_wck_on : assert (wck_live_q && tm_wck_on);
            for (c = 0; c < NBG; c = c + 1) begin
              if (cmd[P] == CHN_CMD_RD) begin
                if (c == group[P]) begin
                  assert (el(s_rd_bg[c], 1'b0, P) >= t_ccdl);
                  assert (el(s_wr_bg[c], 1'b0, P) >= t_wtrl);
                end else begin
                  assert (el(s_rd_bg[c], 1'b0, P) >= t_ccds);
                  assert (el(s_wr_bg[c], 1'b0, P) >= t_wtrs);
                end
              end else begin
                if (c == group[P]) begin
                  assert (el(s_wr_bg[c], 1'b0, P) >= t_ccdl);
                end else begin
                  assert (el(s_wr_bg[c], 1'b0, P) >= t_ccds);
                end
                assert (el(s_rd_bg[c], 1'b0, P) >= t_rtw);
              end
            end
          end

          // Data-bus slots at the device and at the DFI
          if (rd_at[P] || wr_at[P] || mrr_at[P]) begin
            a_dev_slot : assert ((dev_new[P] & (occ_dev_q | ((P == 1) ? dev_new[0] : {HM{1'b0}}))) == 0);
            a_dfi_slot : assert ((dfi_new[P] & (occ_dfi_q | ((P == 1) ? dfi_new[0] : {HM{1'b0}}))) == 0);
          end
        end
      end
    end
  endgenerate

  // Reference device state after this cycle's commands, phase 0 first
  reg [2:0] pst_d;
  reg [NB-1:0] open_d;
  reg [NB-1:0] ap_closed_d;
  always @(*) begin
    pst_d = pst_q;
    open_d = open_q;
    ap_closed_d = ap_closed_q;
    for (q = 0; q < 2; q = q + 1) begin
      if (v[q]) begin
        case (cmd[q])
          CHN_CMD_PDE: pst_d = (pst_d == CHN_PST_SR) ? CHN_PST_SRPD : CHN_PST_PD;
          CHN_CMD_PDX: pst_d = (pst_d == CHN_PST_SRPD) ? CHN_PST_SR : CHN_PST_ACTIVE;
          CHN_CMD_SRE: pst_d = CHN_PST_SR;
          CHN_CMD_SRX: pst_d = CHN_PST_ACTIVE;
          CHN_CMD_DSE: pst_d = CHN_PST_DS;
          CHN_CMD_DSX: pst_d = CHN_PST_SR;
          default: ;
        endcase
        if (cmd[q] == CHN_CMD_ACT) begin
          open_d[bank[q]] = 1'b1;
          ap_closed_d[bank[q]] = 1'b0;
        end
        if (cmd[q] == CHN_CMD_PRE) begin
          open_d[bank[q]] = 1'b0;
          ap_closed_d[bank[q]] = 1'b0;
        end
        if (cmd[q] == CHN_CMD_PREA) begin
          open_d = {NB{1'b0}};
          ap_closed_d = {NB{1'b0}};
        end
        if ((cmd[q] == CHN_CMD_RD || cmd[q] == CHN_CMD_WR) && ap[q]) begin
          open_d[bank[q]] = 1'b0;
          ap_closed_d[bank[q]] = 1'b1;
        end
      end
    end
  end

  // Counter after an event on phase 1 or 0 of this cycle, or advanced by the step
  function automatic [EW-1:0] nxt(input [EW-1:0] s, input [1:0] a, input [1:0] st);
    if (a[1]) nxt = 1;
    else if (a[0]) nxt = {{(EW - 2) {1'b0}}, st};
    else nxt = adv(s, st);
  endfunction

  reg [XW:0] dsx_sum;
  always @(*) dsx_sum = {1'b0, s_dsx} + {{(XW - 1) {1'b0}}, step};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NB; b = b + 1) begin
        s_act[b] <= SAT;
        s_rd[b] <= SAT;
        s_wr[b] <= SAT;
        s_pre[b] <= SAT;
        s_refpb[b] <= SAT;
        s_rfm[b] <= SAT;
      end
      for (b = 0; b < NBG; b = b + 1) begin
        s_rd_bg[b] <= SAT;
        s_wr_bg[b] <= SAT;
      end
      for (b = 0; b < 4; b = b + 1) s_faw[b] <= SAT;
      s_act_any <= SAT;
      s_prea <= SAT;
      s_refab <= SAT;
      s_refpb_any <= SAT;
      s_pde <= SAT;
      s_pdx <= SAT;
      s_sre <= SAT;
      s_srx <= SAT;
      s_mrw <= SAT;
      s_mrr <= SAT;
      s_zqs <= SAT;
      s_zql <= SAT;
      s_cas <= SAT;
      s_fc <= SAT;
      s_any <= SAT;
      s_dsx <= XSAT;
      open_q <= {NB{1'b0}};
      ap_closed_q <= {NB{1'b0}};
      pst_q <= CHN_PST_ACTIVE;
      wck_live_q <= 1'b0;
      occ_dev_q <= {HM{1'b0}};
      occ_dfi_q <= {HM{1'b0}};
    end else begin
      for (b = 0; b < NB; b = b + 1) begin
        s_act[b] <= nxt(s_act[b], at_bank(CHN_CMD_ACT, b), step);
        s_rd[b] <= nxt(s_rd[b], at_bank(CHN_CMD_RD, b), step);
        s_wr[b] <= nxt(s_wr[b], at_bank(CHN_CMD_WR, b), step);
        s_pre[b] <= nxt(s_pre[b], at_bank(CHN_CMD_PRE, b), step);
        s_refpb[b] <= nxt(s_refpb[b], at_bank(CHN_CMD_REFPB, b), step);
        s_rfm[b] <= nxt(s_rfm[b], at_bank(CHN_CMD_RFMPB, b), step);
      end
      for (b = 0; b < NBG; b = b + 1) begin
        s_rd_bg[b] <= nxt(s_rd_bg[b], rd_at & {group[1] == b, group[0] == b}, step);
        s_wr_bg[b] <= nxt(s_wr_bg[b], wr_at & {group[1] == b, group[0] == b}, step);
      end
      // Keep the ages of the last four ACTs, youngest first
      if (|act_at) begin
        s_faw[0] <= nxt(SAT, act_at, step);
        s_faw[1] <= adv(s_faw[0], step);
        s_faw[2] <= adv(s_faw[1], step);
        s_faw[3] <= adv(s_faw[2], step);
      end else begin
        for (b = 0; b < 4; b = b + 1) s_faw[b] <= adv(s_faw[b], step);
      end
      s_act_any <= nxt(s_act_any, act_at, step);
      s_prea <= nxt(s_prea, prea_at, step);
      s_refab <= nxt(s_refab, refab_at, step);
      s_refpb_any <= nxt(s_refpb_any, refpb_at, step);
      s_pde <= nxt(s_pde, pde_at, step);
      s_pdx <= nxt(s_pdx, pdx_at, step);
      s_sre <= nxt(s_sre, sre_at, step);
      s_srx <= nxt(s_srx, srx_at, step);
      s_mrw <= nxt(s_mrw, mrw_at, step);
      s_mrr <= nxt(s_mrr, mrr_at, step);
      s_zqs <= nxt(s_zqs, zqs_at, step);
      s_zql <= nxt(s_zql, zql_at, step);
      s_cas <= nxt(s_cas, cas_at, step);
      s_fc <= nxt(s_fc, fc_at, step);
      s_any <= nxt(s_any, v, step);
      if (dsx_at[1]) s_dsx <= 1;
      else if (dsx_at[0]) s_dsx <= {{(XW - 2) {1'b0}}, step};
      else s_dsx <= dsx_sum[XW] ? XSAT : dsx_sum[XW-1:0];
      open_q <= open_d;
      ap_closed_q <= ap_closed_d;
      pst_q <= pst_d;
      // WCK stays live from a CASWS while the engine keeps it on and no power-down starts
      wck_live_q <= (|cas_at) | (wck_live_q & tm_wck_on & ~|pdent_at);
      occ_dev_q <= (occ_dev_q | dev_new[0] | dev_new[1]) >> step;
      occ_dfi_q <= (occ_dfi_q | dfi_new[0] | dfi_new[1]) >> step;
    end
  end

  // Induction invariants: the engine's remaining time of every counter covers each rule that
  // loads it, counted from the checker's own elapsed time, and the engine's state matches
  // the checker's reference state
  function automatic covers(input [WL_W-1:0] remain, input [XW-1:0] e, input [XW-1:0] t);
    covers = ({1'b0, remain} + {{(WL_W - XW + 1) {1'b0}}, e}) >= {{(WL_W - XW + 1) {1'b0}}, t};
  endfunction

  function automatic [XW-1:0] x(input [EW-1:0] e);
    x = {{(XW - EW) {1'b0}}, e};
  endfunction

  wire [1:0] faw_ptr = dut.u_glob.faw_ptr;
  reg [WL_W-1:0] faw_remain[0:3];
  always @(*) begin
    faw_remain[0] = dut.u_glob.g_faw[0].u_faw.remain_q;
    faw_remain[1] = dut.u_glob.g_faw[1].u_faw.remain_q;
    faw_remain[2] = dut.u_glob.g_faw[2].u_faw.remain_q;
    faw_remain[3] = dut.u_glob.g_faw[3].u_faw.remain_q;
  end

  integer j;
  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      i_odd : assert (dut.odd_q == odd_q && (!odd_q || cur_rate == CHN_RATE_1600));
      i_act_age : assert (s_act_any != 0);
      i_rate : assert (dut.u_ready.rate_q == cur_rate || !run_q);
      i_rate_decode :
      assert (!run_q || (dut.rate_6400_q == (cur_rate == CHN_RATE_6400) &&
                         dut.rate_1600_q == (cur_rate == CHN_RATE_1600)));
      i_set : assert (!dut.active_set);
      i_pst : assert (dut.pst_q == pst_q);
      i_spill : assert (dut.spill_q == (s_act_any == 1));
      i_lost : assert (!dut.bus_lost_q);
      i_ap_closed : assert ((ap_closed_q & open_q) == 0);
      i_wck : assert (tm_wck_on == dut.wck_on_q && (!tm_wck_on || wck_live_q));
      i_dev_map : assert ((occ_dev_q & ~dut.u_bus.busy_q[HM-1:0]) == 0);
      i_dfi_map : assert ((occ_dfi_q & ~dut.u_dfi_bus.busy_q[HM-1:0]) == 0);

      i_any_rfcab : assert (covers(dut.u_glob.u_any.remain_q, x(s_refab), x(t_rfcab)));
      i_any_mrr : assert (covers(dut.u_glob.u_any.remain_q, x(s_mrr), x(t_mrr)));
      i_any_zqlat : assert (covers(dut.u_glob.u_any.remain_q, x(s_zql), x(t_zqlat)));
      i_any_xp : assert (covers(dut.u_glob.u_any.remain_q, x(s_pdx), x(t_xp)));
      i_any_xsr : assert (covers(dut.u_glob.u_any.remain_q, x(s_srx), x(t_xsr)));
      i_any_xdsm : assert (covers(dut.u_glob.u_any.remain_q, s_dsx, t_xdsm));
      i_mrd : assert (covers(dut.u_glob.u_mrd.remain_q, x(s_mrw), x(t_mrd)));
      i_mrw : assert (covers(dut.u_glob.u_mrw.remain_q, x(s_mrw), x(t_mrw)));
      i_zq : assert (covers(dut.u_glob.u_zq.remain_q, x(s_zqs), x(t_zqcal)));
      i_cke : assert (covers(dut.u_glob.u_cke.remain_q, x(s_pde), x(t_cke)));
      i_sr : assert (covers(dut.u_glob.u_sr.remain_q, x(s_sre), x(t_sr)));
      i_fc : assert (covers(dut.u_glob.u_fc.remain_q, x(s_fc), x(t_fc)));
      i_cmdpd : assert (covers(dut.u_glob.u_cmdpd.remain_q, x(s_any), x(t_cmdpd)));
      i_rrd : assert (covers(dut.u_glob.u_rrd.remain_q, x(s_act_any), x(t_rrd)));
      i_pbr : assert (covers(dut.u_glob.u_pbr.remain_q, x(s_refpb_any), x(t_pbr2pbr)));
      i_wckenl : assert (covers(dut.u_glob.u_wck.remain_q, x(s_cas), x(t_wckenl)));
      for (j = 0; j < 4; j = j + 1) begin
        assert (covers(faw_remain[(faw_ptr-1-j)&3], x(s_faw[j]), x(t_faw)));
        if (j < 3) assert (s_faw[j] <= s_faw[j+1]);
      end
      i_faw_young : assert (s_faw[0] == s_act_any);
      for (j = 0; j < NB; j = j + 1) begin
        assert (s_act_any <= s_act[j]);
        assert (s_refpb_any <= s_refpb[j]);
      end
    end
  end

  generate
    genvar gb;
    for (gb = 0; gb < NB; gb = gb + 1) begin : g_inv_bank
      integer o;
      always @(posedge clk) begin
        if (rst_n && !init_q) begin
          i_open : assert (dut.u_banks.g_bank[gb].u_bank.bank_open == open_q[gb]);
          i_open_rfm : assert (!open_q[gb] || s_rfm[gb] >= t_rfmpb);
          i_closing : assert (!dut.u_banks.g_bank[gb].u_bank.bank_closing || !open_q[gb]);
          i_act_rc : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_act.remain_q, x(s_act[gb]), x(t_rc)));
          for (o = 0; o < NB; o = o + 1) begin
            if (o != gb) assert (covers(dut.u_banks.g_bank[gb].u_bank.u_act.remain_q, x(s_refpb[o]), x(t_pbr2act)));
          end
          i_prech_pb : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_prech.remain_q, x(s_pre[gb]), x(t_rppb)));
          i_prech_ab : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_prech.remain_q, x(s_prea), x(t_rpab)));
          if (ap_closed_q[gb] && !dut.u_banks.g_bank[gb].u_bank.bank_closing) begin
            i_prech_rtp : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_prech.remain_q, x(s_rd[gb]), x(t_rtp) + x(t_rppb)));
            i_prech_wr : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_prech.remain_q, x(s_wr[gb]), x(t_wrpre) + x(t_rppb)));
            i_prech_ras : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_prech.remain_q, x(s_act[gb]), x(t_ras) + x(t_rppb)));
          end
          i_busy_rfm : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_busy.remain_q, x(s_rfm[gb]), x(t_rfmpb)));
          i_busy_rfc : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_busy.remain_q, x(s_refpb[gb]), x(t_rfcpb)));
          i_rcd : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_rcd.remain_q, x(s_act[gb]), x(t_rcd)));
          i_pre_ras : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_pre.remain_q, x(s_act[gb]), x(t_ras)));
          i_pre_rtp : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_pre.remain_q, x(s_rd[gb]), x(t_rtp)));
          i_pre_wr : assert (covers(dut.u_banks.g_bank[gb].u_bank.u_pre.remain_q, x(s_wr[gb]), x(t_wrpre)));
        end
      end
    end
    for (gb = 0; gb < NBG; gb = gb + 1) begin : g_inv_bg
      integer o;
      always @(posedge clk) begin
        if (rst_n && !init_q) begin
          for (o = 0; o < NBG; o = o + 1) begin
            if (o == gb) begin
              assert (covers(dut.u_banks.g_bg[gb].u_rdbg.remain_q, x(s_rd_bg[o]), x(t_ccdl)));
              assert (covers(dut.u_banks.g_bg[gb].u_rdbg.remain_q, x(s_wr_bg[o]), x(t_wtrl)));
              assert (covers(dut.u_banks.g_bg[gb].u_wrbg.remain_q, x(s_wr_bg[o]), x(t_ccdl)));
            end else begin
              assert (covers(dut.u_banks.g_bg[gb].u_rdbg.remain_q, x(s_rd_bg[o]), x(t_ccds)));
              assert (covers(dut.u_banks.g_bg[gb].u_rdbg.remain_q, x(s_wr_bg[o]), x(t_wtrs)));
              assert (covers(dut.u_banks.g_bg[gb].u_wrbg.remain_q, x(s_wr_bg[o]), x(t_ccds)));
            end
            assert (covers(dut.u_banks.g_bg[gb].u_wrbg.remain_q, x(s_rd_bg[o]), x(t_rtw)));
          end
        end
      end
    end
  endgenerate

  // Reach commands at exactly their minimum distance, at each rate
  always @(posedge clk) begin
    if (rst_n) begin
      c_rd_at_trcd : cover (v[0] && cmd[0] == CHN_CMD_RD && t_rcd > 2 && s_act[bank[0]] == t_rcd);
      c_act_at_trp :
      cover (v[0] && cmd[0] == CHN_CMD_ACT && t_rppb > 2 &&
             s_pre[bank[0]] == t_rppb && s_act[bank[0]] != SAT);
      c_srx_at_tsr : cover (v[0] && cmd[0] == CHN_CMD_SRX && t_sr > 2 && s_sre == t_sr);
      c_rd_1600 : cover (v[0] && cmd[0] == CHN_CMD_RD && cur_rate == CHN_RATE_1600 && t_rcd > 1);
      c_act_phase1 : cover (v[1] && cmd[1] == CHN_CMD_ACT && cur_rate == CHN_RATE_6400);
      c_rd_after_wr_slot :
      cover (v[0] && cmd[0] == CHN_CMD_RD && occ_dev_q != 0 && l_rl > l_wl + 2);
      c_cmd_after_dsx : cover (v[0] && pst_q == CHN_PST_SR && s_dsx == t_xdsm && t_xdsm != 0);
      c_rd_other_group_at_tccds :
      cover (v[0] && cmd[0] == CHN_CMD_RD && NBG > 1 && t_ccds > 1 && t_ccds < t_ccdl &&
             s_rd_bg[group[0]^1] == t_ccds);
      c_rd_other_group_at_twtrs :
      cover (v[0] && cmd[0] == CHN_CMD_RD && NBG > 1 && t_wtrs > 1 && t_wtrs < t_wtrl &&
             s_wr_bg[group[0]^1] == t_wtrs);
    end
  end

endmodule
