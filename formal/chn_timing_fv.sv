// Timing and power-state rule proof

module chn_timing_fv #(
    parameter integer NUM_BANKS = 2,
    parameter integer BANK_STEP = 1,
    parameter integer RATE = -1,
    parameter integer PAR_MAX = 15,
    parameter integer LAT_MAX = 15,
    parameter integer XDSM_MAX = 3,
    parameter integer WCK_IDLE_MAX = 7,
    parameter integer SWAP = 0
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

  // Power settings fixed after reset, and the rate changes only in the cycle after a swap
  reg [CHN_RATE_W-1:0] rate_q;
  reg [CHN_CW_WCK_IDLE_W-1:0] wck_idle_q;
  wire [CHN_CW_WCK_IDLE_W-1:0] wck_idle = cfg_pwr[CHN_CW_WCK_IDLE+:CHN_CW_WCK_IDLE_W];
  always @(posedge clk) begin
    rate_q <= cur_rate;
    wck_idle_q <= wck_idle;
  end

  // Active set and the swap of the previous cycle
  reg set_q;
  reg swap_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q  <= 1'b0;
      swap_q <= 1'b0;
    end else begin
      set_q  <= set_q ^ sw_swap;
      swap_q <= sw_swap;
    end
  end

  always @(*) begin
    assume (cur_rate == CHN_RATE_6400 || cur_rate == CHN_RATE_3200 || cur_rate == CHN_RATE_1600);
    if (RATE >= 0) assume (cur_rate == RATE);
    assume (wck_idle <= WCK_IDLE_MAX);
    if (!init_q) begin
      assume ((cur_rate == rate_q) != (SWAP != 0 && swap_q));
      assume (wck_idle == wck_idle_q);
    end
  end

  // The timing sets are cut to arbitrary constants in the script, so nothing is loaded. Every
  // parameter lies in 0 to PAR_MAX CK, the latencies in 0 to LAT_MAX and tXDSM in 0 to
  // XDSM_MAX units of 16 CK. Without SWAP no swap happens and set 1 is never read.
  integer k;
  always @(*) begin
    assume (!tset_wr_en);
    if (SWAP == 0) assume (!sw_swap);
    for (k = 0; k < CHN_TP_NUM; k = k + 1) begin
      if (k == CHN_TP_RL || k == CHN_TP_WL || k == CHN_TP_PHYRDEN || k == CHN_TP_PHYWRDATA) begin
        assume (dut.tset0[k] <= LAT_MAX);
        if (SWAP != 0) assume (dut.tset1[k] <= LAT_MAX);
      end else if (k == CHN_TP_TXDSM) begin
        assume (dut.tset0[k] <= XDSM_MAX);
        if (SWAP != 0) assume (dut.tset1[k] <= XDSM_MAX);
      end else begin
        assume (dut.tset0[k] <= PAR_MAX);
        if (SWAP != 0) assume (dut.tset1[k] <= PAR_MAX);
      end
    end
  end

  // Parameter of set s, the set that was active at the event a rule counts from
  function automatic [EW-1:0] pset(input s, input integer idx);
    pset = (SWAP != 0 && s) ? dut.tset1[idx][EW-1:0] : dut.tset0[idx][EW-1:0];
  endfunction

  function automatic [XW-1:0] xdsm_of(input s);
    xdsm_of = {((SWAP != 0 && s) ? dut.tset1[CHN_TP_TXDSM][XW-5:0] :
        dut.tset0[CHN_TP_TXDSM][XW-5:0]), 4'b0000};
  endfunction

  function automatic [EW-1:0] par(input integer idx);
    par = pset(set_q, idx);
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
  wire [XW-1:0] t_xdsm = xdsm_of(set_q);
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
  wire [1:0] step = (cur_rate == CHN_RATE_6400) ? 2'd2 :
      ((cur_rate == CHN_RATE_1600) && odd_q) ? 2'd0 : 2'd1;

  // Decode the picked commands, which the issue register below holds for the next cycle
  wire [1:0] pv;
  wire [CHN_CMD_W-1:0] pcmd[0:1];
  wire [CHN_BANK_W-1:0] pbank_full[0:1];
  wire [BI_W-1:0] pbank[0:1];
  reg [2*CHN_CD_W-1:0] hold_cd;
  genvar gq;
  generate
    for (gq = 0; gq < 2; gq = gq + 1) begin : g_pick
      wire [CHN_CD_W-1:0] cd = env_cd[gq*CHN_CD_W+:CHN_CD_W];
      assign pv[gq] = cd[CHN_CD_V] & (cd[CHN_CD_CMD+:CHN_CMD_W] != CHN_CMD_NOP);
      assign pcmd[gq] = cd[CHN_CD_CMD+:CHN_CMD_W];
      assign pbank_full[gq] = cd[CHN_CD_BANK+:CHN_BANK_W];
      wire [CHN_BANK_W-1:0] index = cd[CHN_CD_BANK+:CHN_BANK_W] / BANK_STEP;
      assign pbank[gq] = index[BI_W-1:0];
    end
  endgenerate

  // Issue register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_cd <= {2 * CHN_CD_W{1'b0}};
    end else begin
      hold_cd <= {pv[1] ? env_cd[CHN_CD_W+:CHN_CD_W] : {CHN_CD_W{1'b0}},
                  pv[0] ? env_cd[0+:CHN_CD_W] : {CHN_CD_W{1'b0}}};
    end
  end

  // Decode the issued commands
  wire [1:0] v;
  wire [CHN_CMD_W-1:0] cmd[0:1];
  wire [CHN_BANK_W-1:0] bank_full[0:1];
  wire [BI_W-1:0] bank[0:1];
  wire [CHN_BG_W-1:0] group[0:1];
  wire [1:0] ap;
  wire [1:0] bl16;
  wire [CHN_MA_W-1:0] ma[0:1];
  generate
    for (gq = 0; gq < 2; gq = gq + 1) begin : g_dec
      wire [CHN_CD_W-1:0] cd = hold_cd[gq*CHN_CD_W+:CHN_CD_W];
      assign v[gq] = cd[CHN_CD_V] & (cd[CHN_CD_CMD+:CHN_CMD_W] != CHN_CMD_NOP);
      assign cmd[gq] = cd[CHN_CD_CMD+:CHN_CMD_W];
      assign bank_full[gq] = cd[CHN_CD_BANK+:CHN_BANK_W];
      wire [CHN_BANK_W-1:0] index = cd[CHN_CD_BANK+:CHN_BANK_W] / BANK_STEP;
      assign bank[gq] = index[BI_W-1:0];
      assign group[gq] = cd[CHN_CD_BANK+CHN_BA_W+:CHN_BG_W];
      assign ap[gq] = cd[CHN_CD_AP];
      assign bl16[gq] = cd[CHN_CD_BL16];
      assign ma[gq] = cd[CHN_CD_MA+:CHN_MA_W];
      assign iss_cd[gq*CHN_CD_W+:CHN_CD_W] = cd;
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

  // Pick only what the engine declares ready for the next cycle, with the scheduler's
  // same-cycle pair rules; the pick issues from the issue register
  integer q;
  reg [1:0] ready;
  always @(*) begin
    for (q = 0; q < 2; q = q + 1) begin
      case (pcmd[q])
        CHN_CMD_ACT: ready[q] = tm_act_ok[q*NB+pbank[q]];
        CHN_CMD_RD: ready[q] = tm_rd_ok[q*NB+pbank[q]];
        CHN_CMD_WR: ready[q] = tm_wr_ok[q*NB+pbank[q]];
        CHN_CMD_PRE: ready[q] = tm_pre_ok[q*NB+pbank[q]];
        CHN_CMD_REFPB: ready[q] = tm_refpb_ok[q*NB+pbank[q]];
        CHN_CMD_RFMPB: ready[q] = tm_rfm_ok[q*NB+pbank[q]];
        default: ready[q] = (pcmd[q] < CHN_NUM_CMDS) ? tm_cmd_ok[q*CHN_NUM_CMDS+pcmd[q]] : 1'b0;
      endcase
      if (pv[q]) begin
        assume (ready[q]);
        if (is_bank_cmd(pcmd[q]))
          assume (pbank_full[q] / BANK_STEP < NB && pbank_full[q] % BANK_STEP == 0);
      end
    end
    if (pv[0] && pv[1]) begin
      assume ((is_col(pcmd[0]) && is_row(pcmd[1])) || (is_row(pcmd[0]) && is_col(pcmd[1])));
      assume (pcmd[0] == CHN_CMD_CASWS || pcmd[1] == CHN_CMD_CASWS || pbank[0] != pbank[1]);
      // ACT takes two phases
      assume (pcmd[0] != CHN_CMD_ACT);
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

  // Elapsed CK since the last event of each kind under each timing set, from the event to
  // phase 0 of this cycle, saturating. Within one set the last event decides every rule, so
  // keeping the last one of each set checks every earlier command across swaps.
  localparam integer NS = (SWAP != 0) ? 2 : 1;
  reg [EW-1:0] s_act[0:NS*NB-1];
  reg [EW-1:0] s_rd[0:NS*NB-1];
  reg [EW-1:0] s_wr[0:NS*NB-1];
  reg [EW-1:0] s_pre[0:NS*NB-1];
  reg [EW-1:0] s_refpb[0:NS*NB-1];
  reg [EW-1:0] s_rfm[0:NS*NB-1];
  reg [EW-1:0] s_rd_bg[0:NS*NBG-1];
  reg [EW-1:0] s_wr_bg[0:NS*NBG-1];
  reg [EW-1:0] s_prea[0:NS-1];
  reg [EW-1:0] s_refab[0:NS-1];
  reg [EW-1:0] s_refpb_any[0:NS-1];
  reg [EW-1:0] s_pde[0:NS-1];
  reg [EW-1:0] s_pdx[0:NS-1];
  reg [EW-1:0] s_sre[0:NS-1];
  reg [EW-1:0] s_srx[0:NS-1];
  reg [EW-1:0] s_mrw[0:NS-1];
  reg [EW-1:0] s_mrr[0:NS-1];
  reg [EW-1:0] s_zqs[0:NS-1];
  reg [EW-1:0] s_zql[0:NS-1];
  reg [EW-1:0] s_cas[0:NS-1];
  reg [EW-1:0] s_fc[0:NS-1];
  reg [EW-1:0] s_any[0:NS-1];
  reg [XW-1:0] s_dsx[0:NS-1];

  // The last four ACTs of any set, youngest first, the last ACT and the set of each
  reg [EW-1:0] s_faw[0:3];
  reg [3:0] k_faw;
  reg [EW-1:0] s_act_any;
  reg k_act_any;
  reg [NB-1:0] k_act;
  reg swap_fast_q;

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
      integer si;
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

          // Every rule against the last event of each set
          for (si = 0; si < NS; si = si + 1) begin
            // Channel-wide minimums after REFAB, PDX, SRX, DSX, MRR, ZQ latch and MRW
            assert (el(s_refab[si], refab_at[0] && si == set_q, P) >= pset(si, CHN_TP_TRFCAB));
            assert (el(s_pdx[si], pdx_at[0] && si == set_q, P) >= pset(si, CHN_TP_TXP));
            assert (el(s_srx[si], srx_at[0] && si == set_q, P) >= pset(si, CHN_TP_TXSR));
            assert (el(s_mrr[si], mrr_at[0] && si == set_q, P) >= pset(si, CHN_TP_TMRR));
            assert (el(s_zql[si], zql_at[0] && si == set_q, P) >= pset(si, CHN_TP_TZQLAT));
            assert (((P == 1) ? ((dsx_at[0] && si == set_q) ? 1 : s_dsx[si] + 1) : s_dsx[si]) >=
                    xdsm_of(si));
            if (cmd[P] == CHN_CMD_MRW)
              assert (el(s_mrw[si], mrw_at[0] && si == set_q, P) >= pset(si, CHN_TP_TMRW));
            else assert (el(s_mrw[si], mrw_at[0] && si == set_q, P) >= pset(si, CHN_TP_TMRD));

            // Power-state entry and exit
            if (cmd[P] == CHN_CMD_PDE || cmd[P] == CHN_CMD_SRE || cmd[P] == CHN_CMD_DSE)
              assert (el(s_any[si], v[0] && si == set_q, P) >= pset(si, CHN_TP_TCMDPD));
            if (cmd[P] == CHN_CMD_PDX)
              assert (el(s_pde[si], pde_at[0] && si == set_q, P) >= pset(si, CHN_TP_TCKE));
            if (cmd[P] == CHN_CMD_SRX || (cmd[P] == CHN_CMD_PDE && pst_q == CHN_PST_SR))
              assert (el(s_sre[si], sre_at[0] && si == set_q, P) >= pset(si, CHN_TP_TSR));
            if (cmd[P] == CHN_CMD_SRX)
              assert (el(s_fc[si], fc_at[0] && si == set_q, P) >= pset(si, CHN_TP_TFC));
            if (cmd[P] == CHN_CMD_ZQLATCH)
              assert (el(s_zqs[si], zqs_at[0] && si == set_q, P) >= pset(si, CHN_TP_TZQCAL));

            // Row commands
            if (cmd[P] == CHN_CMD_ACT) begin
              assert (el(s_act[si*NB+bank[P]], 1'b0, P) >= pset(si, CHN_TP_TRC));
              assert (el(s_pre[si*NB+bank[P]], 1'b0, P) >= pset(si, CHN_TP_TRPPB));
              assert (el(s_prea[si], prea_at[0] && si == set_q, P) >= pset(si, CHN_TP_TRPAB));
              assert (el(s_refpb[si*NB+bank[P]], 1'b0, P) >= pset(si, CHN_TP_TRFCPB));
              // Only column commands since the bank's last ACT decide its precharge point. Without
              // a swap an earlier one holds too, which strengthens the induction.
              if (ap_closed_q[bank[P]]) begin
                if (SWAP == 0 || s_rd[si*NB+bank[P]] < s_act[k_act[bank[P]]*NB+bank[P]])
                  assert (past(el(s_rd[si*NB+bank[P]], 1'b0, P), pset(si, CHN_TP_TRTP)) >=
                          $signed({2'b00, pset(si, CHN_TP_TRPPB)}));
                if (SWAP == 0 || s_wr[si*NB+bank[P]] < s_act[k_act[bank[P]]*NB+bank[P]])
                  assert (past(el(s_wr[si*NB+bank[P]], 1'b0, P), pset(si, CHN_TP_TWRPRE)) >=
                          $signed({2'b00, pset(si, CHN_TP_TRPPB)}));
              end
              for (c = 0; c < NB; c = c + 1) begin
                if (c != bank[P]) begin
                  assert (el(s_act[si*NB+c], 1'b0, P) >= pset(si, CHN_TP_TRRD));
                  assert (el(s_refpb[si*NB+c], P == 1 && refpb_at[0] && bank[0] == c && si == set_q, P) >=
                          pset(si, CHN_TP_TPBR2ACT));
                end
              end
            end
            if (cmd[P] == CHN_CMD_PRE) begin
              assert (el(s_act[si*NB+bank[P]], 1'b0, P) >= pset(si, CHN_TP_TRAS));
              assert (el(s_rd[si*NB+bank[P]], 1'b0, P) >= pset(si, CHN_TP_TRTP));
              assert (el(s_wr[si*NB+bank[P]], 1'b0, P) >= pset(si, CHN_TP_TWRPRE));
            end
            if (cmd[P] == CHN_CMD_PREA) begin
              for (c = 0; c < NB; c = c + 1) begin
                if (open_q[c]) begin
                  assert (el(s_act[si*NB+c], 1'b0, P) >= pset(si, CHN_TP_TRAS));
                  assert (el(s_rd[si*NB+c], 1'b0, P) >= pset(si, CHN_TP_TRTP));
                  assert (el(s_wr[si*NB+c], 1'b0, P) >= pset(si, CHN_TP_TWRPRE));
                end
              end
            end
            if (cmd[P] == CHN_CMD_REFPB) begin
              assert (el(s_refpb[si*NB+bank[P]], 1'b0, P) >= pset(si, CHN_TP_TRFCPB));
              assert (el(s_refpb_any[si], refpb_at[0] && si == set_q, P) >= pset(si, CHN_TP_TPBR2PBR));
            end
            if (is_bank_cmd(cmd[P]))
              assert (el(s_rfm[si*NB+bank[P]], 1'b0, P) >= pset(si, CHN_TP_TRFMPB));

            // Column commands by bank group
            if (cmd[P] == CHN_CMD_RD || cmd[P] == CHN_CMD_WR) begin
              assert (el(s_act[si*NB+bank[P]], 1'b0, P) >= pset(si, CHN_TP_TRCD));
              assert (el(s_cas[si], 1'b0, P) >= pset(si, CHN_TP_TWCKENL));
              for (c = 0; c < NBG; c = c + 1) begin
                if (cmd[P] == CHN_CMD_RD) begin
                  if (c == group[P]) begin
                    assert (el(s_rd_bg[si*NBG+c], 1'b0, P) >= pset(si, CHN_TP_TCCDL));
                    assert (el(s_wr_bg[si*NBG+c], 1'b0, P) >= pset(si, CHN_TP_TWTRL));
                  end else begin
                    assert (el(s_rd_bg[si*NBG+c], 1'b0, P) >= pset(si, CHN_TP_TCCDS));
                    assert (el(s_wr_bg[si*NBG+c], 1'b0, P) >= pset(si, CHN_TP_TWTRS));
                  end
                end else begin
                  if (c == group[P]) begin
                    assert (el(s_wr_bg[si*NBG+c], 1'b0, P) >= pset(si, CHN_TP_TCCDL));
                  end else begin
                    assert (el(s_wr_bg[si*NBG+c], 1'b0, P) >= pset(si, CHN_TP_TCCDS));
                  end
                  assert (el(s_rd_bg[si*NBG+c], 1'b0, P) >= pset(si, CHN_TP_TRTW));
                end
              end
            end
          end

          // Four-activate window from the fourth ACT before, and the tRAS of the last one
          if (cmd[P] == CHN_CMD_ACT) begin
            a_tfaw : assert (el(s_faw[3], 1'b0, P) >= pset(k_faw[3], CHN_TP_TFAW));
            if (ap_closed_q[bank[P]])
              a_tras_ap :
              assert (past(el(s_act[k_act[bank[P]]*NB+bank[P]], 1'b0, P),
                           pset(k_act[bank[P]], CHN_TP_TRAS)) >=
                      $signed({2'b00, pset(k_act[bank[P]], CHN_TP_TRPPB)}));
          end

          // WCK running from its CASWS
          if (cmd[P] == CHN_CMD_RD || cmd[P] == CHN_CMD_WR)
            a_wck_on : assert (wck_live_q && tm_wck_on);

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

  // Counter of set si after this cycle's events, which belong to the active set
  function automatic [EW-1:0] nxs(input [EW-1:0] s, input [1:0] a, input integer si);
    nxs = nxt(s, (si == set_q) ? a : 2'b00, step);
  endfunction

  integer sb;
  reg [XW:0] dsx_sum;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NS * NB; b = b + 1) begin
        s_act[b] <= SAT;
        s_rd[b] <= SAT;
        s_wr[b] <= SAT;
        s_pre[b] <= SAT;
        s_refpb[b] <= SAT;
        s_rfm[b] <= SAT;
      end
      for (b = 0; b < NS * NBG; b = b + 1) begin
        s_rd_bg[b] <= SAT;
        s_wr_bg[b] <= SAT;
      end
      for (b = 0; b < NS; b = b + 1) begin
        s_prea[b] <= SAT;
        s_refab[b] <= SAT;
        s_refpb_any[b] <= SAT;
        s_pde[b] <= SAT;
        s_pdx[b] <= SAT;
        s_sre[b] <= SAT;
        s_srx[b] <= SAT;
        s_mrw[b] <= SAT;
        s_mrr[b] <= SAT;
        s_zqs[b] <= SAT;
        s_zql[b] <= SAT;
        s_cas[b] <= SAT;
        s_fc[b] <= SAT;
        s_any[b] <= SAT;
        s_dsx[b] <= XSAT;
      end
      for (b = 0; b < 4; b = b + 1) s_faw[b] <= SAT;
      k_faw <= 4'b0000;
      s_act_any <= SAT;
      k_act_any <= 1'b0;
      k_act <= {NB{1'b0}};
      swap_fast_q <= 1'b0;
      open_q <= {NB{1'b0}};
      ap_closed_q <= {NB{1'b0}};
      pst_q <= CHN_PST_ACTIVE;
      wck_live_q <= 1'b0;
      occ_dev_q <= {HM{1'b0}};
      occ_dfi_q <= {HM{1'b0}};
    end else begin
      for (sb = 0; sb < NS; sb = sb + 1) begin
        for (b = 0; b < NB; b = b + 1) begin
          s_act[sb*NB+b] <= nxs(s_act[sb*NB+b], at_bank(CHN_CMD_ACT, b), sb);
          s_rd[sb*NB+b] <= nxs(s_rd[sb*NB+b], at_bank(CHN_CMD_RD, b), sb);
          s_wr[sb*NB+b] <= nxs(s_wr[sb*NB+b], at_bank(CHN_CMD_WR, b), sb);
          s_pre[sb*NB+b] <= nxs(s_pre[sb*NB+b], at_bank(CHN_CMD_PRE, b), sb);
          s_refpb[sb*NB+b] <= nxs(s_refpb[sb*NB+b], at_bank(CHN_CMD_REFPB, b), sb);
          s_rfm[sb*NB+b] <= nxs(s_rfm[sb*NB+b], at_bank(CHN_CMD_RFMPB, b), sb);
        end
        for (b = 0; b < NBG; b = b + 1) begin
          s_rd_bg[sb*NBG+b] <= nxs(s_rd_bg[sb*NBG+b], rd_at & {group[1] == b, group[0] == b}, sb);
          s_wr_bg[sb*NBG+b] <= nxs(s_wr_bg[sb*NBG+b], wr_at & {group[1] == b, group[0] == b}, sb);
        end
        s_prea[sb] <= nxs(s_prea[sb], prea_at, sb);
        s_refab[sb] <= nxs(s_refab[sb], refab_at, sb);
        s_refpb_any[sb] <= nxs(s_refpb_any[sb], refpb_at, sb);
        s_pde[sb] <= nxs(s_pde[sb], pde_at, sb);
        s_pdx[sb] <= nxs(s_pdx[sb], pdx_at, sb);
        s_sre[sb] <= nxs(s_sre[sb], sre_at, sb);
        s_srx[sb] <= nxs(s_srx[sb], srx_at, sb);
        s_mrw[sb] <= nxs(s_mrw[sb], mrw_at, sb);
        s_mrr[sb] <= nxs(s_mrr[sb], mrr_at, sb);
        s_zqs[sb] <= nxs(s_zqs[sb], zqs_at, sb);
        s_zql[sb] <= nxs(s_zql[sb], zql_at, sb);
        s_cas[sb] <= nxs(s_cas[sb], cas_at, sb);
        s_fc[sb] <= nxs(s_fc[sb], fc_at, sb);
        // The swap starts tCMDPD of the new set, which the device runs at since the frequency
        // change, because the SRX and ZQLATCH before it are timed with the old set
        if (sw_swap && sb != set_q) s_any[sb] <= {EW{1'b0}};
        else s_any[sb] <= nxs(s_any[sb], v, sb);
        dsx_sum = {1'b0, s_dsx[sb]} + {{(XW - 1) {1'b0}}, step};
        if (dsx_at[1] && sb == set_q) s_dsx[sb] <= 1;
        else if (dsx_at[0] && sb == set_q) s_dsx[sb] <= {{(XW - 2) {1'b0}}, step};
        else s_dsx[sb] <= dsx_sum[XW] ? XSAT : dsx_sum[XW-1:0];
      end
      // Keep the ages of the last four ACTs, youngest first
      if (|act_at) begin
        s_faw[0] <= nxt(SAT, act_at, step);
        s_faw[1] <= adv(s_faw[0], step);
        s_faw[2] <= adv(s_faw[1], step);
        s_faw[3] <= adv(s_faw[2], step);
        k_faw <= {k_faw[2:0], set_q};
      end else begin
        for (b = 0; b < 4; b = b + 1) s_faw[b] <= adv(s_faw[b], step);
      end
      s_act_any <= nxt(s_act_any, act_at, step);
      if (|act_at) k_act_any <= set_q;
      if (sw_swap) swap_fast_q <= (cur_rate == CHN_RATE_6400);
      for (b = 0; b < NB; b = b + 1) if (|at_bank(CHN_CMD_ACT, b)) k_act[b] <= set_q;
      open_q <= open_d;
      ap_closed_q <= ap_closed_d;
      pst_q <= pst_d;
      // WCK stays live from a CASWS while the engine keeps it on and no power-down starts
      wck_live_q <= (|cas_at) | (wck_live_q & tm_wck_on & ~|pdent_at);
      occ_dev_q <= (occ_dev_q | dev_new[0] | dev_new[1]) >> step;
      occ_dfi_q <= (occ_dfi_q | dfi_new[0] | dfi_new[1]) >> step;
    end
  end

  // The sequencer swaps with no command in the cycle, every bank closed, WCK stopped and no data
  // transfer booked, since the device has been through self-refresh and a ZQ latch before it
  always @(*) begin
    if (rst_n && sw_swap) begin
      assume (v == 2'b00);
      assume (banks_closed);
      assume (!tm_wck_on);
      assume (occ_dev_q == {HM{1'b0}} && occ_dfi_q == {HM{1'b0}});
    end
  end

  // Induction invariants: the engine's remaining time of every counter covers each rule that
  // loads it, counted from the harness's own elapsed time of each set, and the engine's state
  // matches the harness's reference state
  function automatic covers(input [WL_W-1:0] remain, input [XW-1:0] e, input [XW-1:0] t);
    covers = ({1'b0, remain} + {{(WL_W - XW + 1) {1'b0}}, e}) >= {{(WL_W - XW + 1) {1'b0}}, t};
  endfunction

  function automatic [XW-1:0] x(input [EW-1:0] e);
    x = {{(XW - EW) {1'b0}}, e};
  endfunction

  function automatic [XW-1:0] xp(input s, input integer idx);
    xp = x(pset(s, idx));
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
  integer n;
  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      i_odd : assert (dut.odd_q == odd_q && (!odd_q || rate_q == CHN_RATE_1600));
      i_act_age : assert (s_act_any != 0);
      i_rate : assert (dut.u_ready.rate_q == rate_q || !run_q);
      i_rate_reset :
      assert (run_q || (dut.rate_6400_q && dut.two_ck_q && !dut.rate_1600_q &&
                        dut.u_ready.rate_q == CHN_RATE_6400));
      i_rate_decode :
      assert (!run_q || (dut.rate_6400_q == (rate_q == CHN_RATE_6400) &&
                         dut.two_ck_q == (rate_q == CHN_RATE_6400 && !swap_q) &&
                         dut.rate_1600_q == (rate_q == CHN_RATE_1600)));
      i_set :
      assert (dut.active_set == set_q &&
              (SWAP != 0 || (!set_q && !swap_q && k_act == 0 && k_faw == 0 && !k_act_any)));
      i_pst : assert (dut.pst_q == pst_q);
      i_spill : assert (dut.spill_q == (s_act_any == 1));
      i_lost : assert (!dut.bus_lost_q);
      i_closed : assert (banks_closed == ~|(dut.u_banks.bank_closing | open_q));
      i_ap_closed : assert ((ap_closed_q & open_q) == 0);
      i_wck : assert (tm_wck_on == dut.wck_on_q && (!tm_wck_on || wck_live_q));
      i_dev_map : assert ((occ_dev_q & ~dut.u_bus.busy_q[HM-1:0]) == 0);
      i_dfi_map : assert ((occ_dfi_q & ~dut.u_dfi_bus.busy_q[HM-1:0]) == 0);
      for (j = 0; j < 4; j = j + 1) begin
        assert (covers(faw_remain[(faw_ptr-1-j)&3], x(s_faw[j]), xp(k_faw[j], CHN_TP_TFAW)));
        if (j < 3) assert (s_faw[j] <= s_faw[j+1]);
      end
      i_faw_young : assert (s_faw[0] == s_act_any && k_faw[0] == k_act_any);

      for (n = 0; n < NS; n = n + 1) begin
        assert (covers(dut.u_glob.u_any.remain_q, x(s_refab[n]), xp(n, CHN_TP_TRFCAB)));
        assert (covers(dut.u_glob.u_any.remain_q, x(s_mrr[n]), xp(n, CHN_TP_TMRR)));
        assert (covers(dut.u_glob.u_any.remain_q, x(s_zql[n]), xp(n, CHN_TP_TZQLAT)));
        assert (covers(dut.u_glob.u_any.remain_q, x(s_pdx[n]), xp(n, CHN_TP_TXP)));
        assert (covers(dut.u_glob.u_any.remain_q, x(s_srx[n]), xp(n, CHN_TP_TXSR)));
        assert (covers(dut.u_glob.u_any.remain_q, s_dsx[n], xdsm_of(n)));
        assert (covers(dut.u_glob.u_mrd.remain_q, x(s_mrw[n]), xp(n, CHN_TP_TMRD)));
        assert (covers(dut.u_glob.u_mrw.remain_q, x(s_mrw[n]), xp(n, CHN_TP_TMRW)));
        assert (covers(dut.u_glob.u_zq.remain_q, x(s_zqs[n]), xp(n, CHN_TP_TZQCAL)));
        assert (covers(dut.u_glob.u_cke.remain_q, x(s_pde[n]), xp(n, CHN_TP_TCKE)));
        assert (covers(dut.u_glob.u_sr.remain_q, x(s_sre[n]), xp(n, CHN_TP_TSR)));
        assert (covers(dut.u_glob.u_fc.remain_q, x(s_fc[n]), xp(n, CHN_TP_TFC)));
        assert (covers(dut.u_glob.u_cmdpd.remain_q, x(s_any[n]), xp(n, CHN_TP_TCMDPD)));
        assert (covers(dut.u_glob.u_pbr.remain_q, x(s_refpb_any[n]), xp(n, CHN_TP_TPBR2PBR)));
        assert (covers(dut.u_glob.u_wck.remain_q, x(s_cas[n]), xp(n, CHN_TP_TWCKENL)));
        for (j = 0; j < NB; j = j + 1) begin
          assert (covers(dut.u_glob.u_rrd.remain_q, x(s_act[n*NB+j]), xp(n, CHN_TP_TRRD)));
          assert (s_act_any <= s_act[n*NB+j]);
          assert (s_refpb_any[n] <= s_refpb[n*NB+j]);
        end
      end
    end
  end

  generate
    genvar gb;
    for (gb = 0; gb < NB; gb = gb + 1) begin : g_inv_bank
      integer o;
      integer m;
      wire [EW-1:0] last_act = s_act[k_act[gb]*NB+gb];
      always @(posedge clk) begin
        if (rst_n && !init_q) begin
          i_open : assert (dut.u_banks.g_bank[gb].u_bank.bank_open == open_q[gb]);
          i_closing : assert (!dut.u_banks.g_bank[gb].u_bank.bank_closing || !open_q[gb]);
          // A bank is open only in the set it was opened in, and its last ACT is the youngest
          i_act_set :
          assert (k_act[gb] == set_q || !(open_q[gb] || dut.u_banks.g_bank[gb].u_bank.bank_closing));
          for (m = 0; m < NS; m = m + 1) begin
            assert (last_act <= s_act[m*NB+gb]);
            // Column commands since the last ACT belong to its set
            assert (m == k_act[gb] || (s_rd[m*NB+gb] >= last_act && s_wr[m*NB+gb] >= last_act));
            assert (!open_q[gb] || s_rfm[m*NB+gb] >= pset(m, CHN_TP_TRFMPB));
            assert (covers(dut.u_banks.g_bank[gb].u_bank.u_act.remain_q, x(s_act[m*NB+gb]), xp(m, CHN_TP_TRC)));
            for (o = 0; o < NB; o = o + 1) begin
              if (o != gb)
                assert (covers(dut.u_banks.g_bank[gb].u_bank.u_act.remain_q, x(s_refpb[m*NB+o]), xp(m, CHN_TP_TPBR2ACT)));
            end
            assert (covers(dut.u_banks.g_bank[gb].u_bank.u_prech.remain_q, x(s_pre[m*NB+gb]), xp(m, CHN_TP_TRPPB)));
            assert (covers(dut.u_banks.g_bank[gb].u_bank.u_prech.remain_q, x(s_prea[m]), xp(m, CHN_TP_TRPAB)));
            if (ap_closed_q[gb] && !dut.u_banks.g_bank[gb].u_bank.bank_closing) begin
              if (SWAP == 0 || s_rd[m*NB+gb] < last_act)
                assert (covers(dut.u_banks.g_bank[gb].u_bank.u_prech.remain_q, x(s_rd[m*NB+gb]),
                               xp(m, CHN_TP_TRTP) + xp(m, CHN_TP_TRPPB)));
              if (SWAP == 0 || s_wr[m*NB+gb] < last_act)
                assert (covers(dut.u_banks.g_bank[gb].u_bank.u_prech.remain_q, x(s_wr[m*NB+gb]),
                               xp(m, CHN_TP_TWRPRE) + xp(m, CHN_TP_TRPPB)));
            end
            assert (covers(dut.u_banks.g_bank[gb].u_bank.u_busy.remain_q, x(s_rfm[m*NB+gb]), xp(m, CHN_TP_TRFMPB)));
            assert (covers(dut.u_banks.g_bank[gb].u_bank.u_busy.remain_q, x(s_refpb[m*NB+gb]), xp(m, CHN_TP_TRFCPB)));
            assert (covers(dut.u_banks.g_bank[gb].u_bank.u_rcd.remain_q, x(s_act[m*NB+gb]), xp(m, CHN_TP_TRCD)));
            assert (covers(dut.u_banks.g_bank[gb].u_bank.u_pre.remain_q, x(s_act[m*NB+gb]), xp(m, CHN_TP_TRAS)));
            assert (covers(dut.u_banks.g_bank[gb].u_bank.u_pre.remain_q, x(s_rd[m*NB+gb]), xp(m, CHN_TP_TRTP)));
            assert (covers(dut.u_banks.g_bank[gb].u_bank.u_pre.remain_q, x(s_wr[m*NB+gb]), xp(m, CHN_TP_TWRPRE)));
          end
          if (ap_closed_q[gb] && !dut.u_banks.g_bank[gb].u_bank.bank_closing)
            i_prech_ras :
            assert (covers(dut.u_banks.g_bank[gb].u_bank.u_prech.remain_q, x(last_act),
                           xp(k_act[gb], CHN_TP_TRAS) + xp(k_act[gb], CHN_TP_TRPPB)));
        end
      end
    end
    for (gb = 0; gb < NBG; gb = gb + 1) begin : g_inv_bg
      integer o;
      integer m;
      always @(posedge clk) begin
        if (rst_n && !init_q) begin
          for (m = 0; m < NS; m = m + 1) begin
            for (o = 0; o < NBG; o = o + 1) begin
              if (o == gb) begin
                assert (covers(dut.u_banks.g_bg[gb].u_rdbg.remain_q, x(s_rd_bg[m*NBG+o]), xp(m, CHN_TP_TCCDL)));
                assert (covers(dut.u_banks.g_bg[gb].u_rdbg.remain_q, x(s_wr_bg[m*NBG+o]), xp(m, CHN_TP_TWTRL)));
                assert (covers(dut.u_banks.g_bg[gb].u_wrbg.remain_q, x(s_wr_bg[m*NBG+o]), xp(m, CHN_TP_TCCDL)));
              end else begin
                assert (covers(dut.u_banks.g_bg[gb].u_rdbg.remain_q, x(s_rd_bg[m*NBG+o]), xp(m, CHN_TP_TCCDS)));
                assert (covers(dut.u_banks.g_bg[gb].u_rdbg.remain_q, x(s_wr_bg[m*NBG+o]), xp(m, CHN_TP_TWTRS)));
                assert (covers(dut.u_banks.g_bg[gb].u_wrbg.remain_q, x(s_wr_bg[m*NBG+o]), xp(m, CHN_TP_TCCDS)));
              end
              assert (covers(dut.u_banks.g_bg[gb].u_wrbg.remain_q, x(s_rd_bg[m*NBG+o]), xp(m, CHN_TP_TRTW)));
            end
          end
        end
      end
    end
  endgenerate

  // Reach commands at exactly their minimum distance, at each rate. The swap cover run reaches
  // only the covers of one bank group and of a swap, and a cover run at one rate only those of
  // one bank group.
  generate
    if (SWAP == 0 && RATE < 0) begin : g_cover_rates
      always @(posedge clk) begin
        if (rst_n) begin
          c_rd_at_trcd :
          cover (v[0] && cmd[0] == CHN_CMD_RD && t_rcd > 2 && s_act[set_q*NB+bank[0]] == t_rcd);
          c_act_at_trp :
          cover (v[0] && cmd[0] == CHN_CMD_ACT && t_rppb > 2 &&
             s_pre[set_q*NB+bank[0]] == t_rppb && s_act[set_q*NB+bank[0]] != SAT);
          c_srx_at_tsr : cover (v[0] && cmd[0] == CHN_CMD_SRX && t_sr > 2 && s_sre[set_q] == t_sr);
          c_rd_1600 :
          cover (v[0] && cmd[0] == CHN_CMD_RD && cur_rate == CHN_RATE_1600 && t_rcd > 1);
          c_act_phase1 : cover (v[1] && cmd[1] == CHN_CMD_ACT && cur_rate == CHN_RATE_6400);
          c_rd_after_wr_slot :
          cover (v[0] && cmd[0] == CHN_CMD_RD && occ_dev_q != 0 && l_rl > l_wl + 2);
          c_cmd_after_dsx :
          cover (v[0] && pst_q == CHN_PST_SR && s_dsx[set_q] == t_xdsm && t_xdsm != 0);
        end
      end
    end

    if (NBG > 1) begin : g_cover_groups
      always @(posedge clk) begin
        if (rst_n) begin
          c_rd_other_group_at_tccds :
          cover (v[0] && cmd[0] == CHN_CMD_RD && t_ccds > 1 && t_ccds < t_ccdl &&
                 s_rd_bg[set_q*NBG+(group[0]^1)] == t_ccds);
          c_rd_other_group_at_twtrs :
          cover (v[0] && cmd[0] == CHN_CMD_RD && t_wtrs > 1 && t_wtrs < t_wtrl &&
                 s_wr_bg[set_q*NBG+(group[0]^1)] == t_wtrs);
        end
      end
    end else begin : g_cover_group
      always @(posedge clk) begin
        if (rst_n) begin
          c_rd_same_group_at_tccdl :
          cover (v[0] && cmd[0] == CHN_CMD_RD && t_ccdl > t_ccds + 1 &&
                 s_rd[set_q*NB+(bank[0]^1)] == t_ccdl && s_rd_bg[set_q*NBG] == t_ccdl);
          c_rd_same_group_at_twtrl :
          cover (v[0] && cmd[0] == CHN_CMD_RD && t_wtrl > t_wtrs + 1 &&
                 s_wr[set_q*NB+(bank[0]^1)] == t_wtrl && s_wr_bg[set_q*NBG] == t_wtrl);
          c_act_same_group_at_trrd :
          cover (v[0] && cmd[0] == CHN_CMD_ACT && t_rrd > 2 && s_act[set_q*NB+(bank[0]^1)] == t_rrd);
        end
      end
    end

    // An ACT at exactly tRC of the old set after a swap from 6400, so the old counter decides it
    if (SWAP != 0) begin : g_cover_swap
      always @(posedge clk) begin
        if (rst_n) begin
          c_act_at_trc_after_swap :
          cover (swap_fast_q && v[0] && cmd[0] == CHN_CMD_ACT && s_act[(!set_q)*NB+bank[0]] == pset(
              !set_q, CHN_TP_TRC
          ) && pset(
              !set_q, CHN_TP_TRC
          ) > 6 && pset(
              !set_q, CHN_TP_TRC
          ) > pset(
              set_q, CHN_TP_TRC
          ) && cur_rate != CHN_RATE_6400);
        end
      end
    end
  endgenerate

endmodule
