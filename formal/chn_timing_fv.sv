// Timing and power-state rule proof

module chn_timing_fv #(
    parameter integer NUM_BANKS = 2,
    parameter integer RATE = -1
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
  localparam integer BI_W = (NB > 1) ? $clog2(NB) : 1;
  localparam integer EW = 5;
  localparam [EW-1:0] SAT = {EW{1'b1}};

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

  // Start in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  // Rate and power settings fixed after reset
  reg [CHN_RATE_W-1:0] rate_q;
  reg [  CHN_CW_W-1:0] cfg_pwr_q;
  always @(posedge clk) begin
    rate_q <= cur_rate;
    cfg_pwr_q <= cfg_pwr;
  end
  always @(*) begin
    assume (cur_rate == CHN_RATE_6400 || cur_rate == CHN_RATE_3200 || cur_rate == CHN_RATE_1600);
    if (RATE >= 0) assume (cur_rate == RATE);
    if (!init_q) begin
      assume (cur_rate == rate_q);
      assume (cfg_pwr == cfg_pwr_q);
    end
  end

  // The timing sets are cut to arbitrary constants for this proof (see the script), so nothing
  // is loaded and no swap happens; every parameter of the active set stays below 16 CK
  wire run_q = 1'b1;
  integer k;
  always @(*) begin
    assume (!tset_wr_en && !sw_swap);
    for (k = 0; k < CHN_TP_NUM; k = k + 1) assume (dut.tset0[k] < 16);
    // Data latencies are fixed, since no data-bus rule is checked here
    assume (dut.tset0[CHN_TP_RL] == 16'd6 && dut.tset0[CHN_TP_WL] == 16'd4);
    assume (dut.tset0[CHN_TP_PHYRDEN] == 16'd5 && dut.tset0[CHN_TP_PHYWRDATA] == 16'd3);
  end
  wire [3:0] par_q[0:CHN_TP_NUM-1];
  genvar gk;
  generate
    for (gk = 0; gk < CHN_TP_NUM; gk = gk + 1) begin : g_par
      assign par_q[gk] = dut.tset0[gk][3:0];
    end
  endgenerate
  wire [4:0] t_rcd = {1'b0, par_q[CHN_TP_TRCD]};
  wire [4:0] t_rppb = {1'b0, par_q[CHN_TP_TRPPB]};
  wire [4:0] t_rpab = {1'b0, par_q[CHN_TP_TRPAB]};
  wire [4:0] t_ras = {1'b0, par_q[CHN_TP_TRAS]};
  wire [4:0] t_rc = {1'b0, par_q[CHN_TP_TRC]};
  wire [4:0] t_rrd = {1'b0, par_q[CHN_TP_TRRD]};
  wire [4:0] t_faw = {1'b0, par_q[CHN_TP_TFAW]};
  wire [4:0] t_ccdl = {1'b0, par_q[CHN_TP_TCCDL]};
  wire [4:0] t_wtrl = {1'b0, par_q[CHN_TP_TWTRL]};
  wire [4:0] t_rtw = {1'b0, par_q[CHN_TP_TRTW]};
  wire [4:0] t_rtp = {1'b0, par_q[CHN_TP_TRTP]};
  wire [4:0] t_wrpre = {1'b0, par_q[CHN_TP_TWRPRE]};
  wire [4:0] t_rfcab = {1'b0, par_q[CHN_TP_TRFCAB]};
  wire [4:0] t_rfcpb = {1'b0, par_q[CHN_TP_TRFCPB]};
  wire [4:0] t_pbr2pbr = {1'b0, par_q[CHN_TP_TPBR2PBR]};
  wire [4:0] t_pbr2act = {1'b0, par_q[CHN_TP_TPBR2ACT]};
  wire [4:0] t_mrw = {1'b0, par_q[CHN_TP_TMRW]};
  wire [4:0] t_mrd = {1'b0, par_q[CHN_TP_TMRD]};
  wire [4:0] t_mrr = {1'b0, par_q[CHN_TP_TMRR]};
  wire [4:0] t_zqlat = {1'b0, par_q[CHN_TP_TZQLAT]};
  wire [4:0] t_cke = {1'b0, par_q[CHN_TP_TCKE]};
  wire [4:0] t_xp = {1'b0, par_q[CHN_TP_TXP]};
  wire [4:0] t_sr = {1'b0, par_q[CHN_TP_TSR]};
  wire [4:0] t_xsr = {1'b0, par_q[CHN_TP_TXSR]};
  wire [4:0] t_cmdpd = {1'b0, par_q[CHN_TP_TCMDPD]};
  wire [4:0] t_wckenl = {1'b0, par_q[CHN_TP_TWCKENL]};
  wire [4:0] t_rfmpb = {1'b0, par_q[CHN_TP_TRFMPB]};
  wire [4:0] t_zqcal = {1'b0, par_q[CHN_TP_TZQCAL]};
  wire [4:0] t_fc = {1'b0, par_q[CHN_TP_TFC]};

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
  wire [1:0] ap;
  wire [CHN_MA_W-1:0] ma[0:1];
  genvar gq;
  generate
    for (gq = 0; gq < 2; gq = gq + 1) begin : g_dec
      wire [CHN_CD_W-1:0] cd = env_cd[gq*CHN_CD_W+:CHN_CD_W];
      assign v[gq] = cd[CHN_CD_V] & run_q & (cd[CHN_CD_CMD+:CHN_CMD_W] != CHN_CMD_NOP);
      assign cmd[gq] = cd[CHN_CD_CMD+:CHN_CMD_W];
      assign bank_full[gq] = cd[CHN_CD_BANK+:CHN_BANK_W];
      assign bank[gq] = cd[CHN_CD_BANK+:BI_W];
      assign ap[gq] = cd[CHN_CD_AP];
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
        CHN_CMD_RD: ready[q] = tm_rd_ok[q*NB+bank[q]] & tm_wck_synced;
        CHN_CMD_WR: ready[q] = tm_wr_ok[q*NB+bank[q]] & tm_wck_synced;
        CHN_CMD_PRE: ready[q] = tm_pre_ok[q*NB+bank[q]];
        CHN_CMD_REFPB: ready[q] = tm_refpb_ok[q*NB+bank[q]];
        CHN_CMD_RFMPB: ready[q] = tm_rfm_ok[q*NB+bank[q]];
        default: ready[q] = (cmd[q] < CHN_NUM_CMDS) ? tm_cmd_ok[q*CHN_NUM_CMDS+cmd[q]] : 1'b0;
      endcase
      if (v[q]) begin
        assume (ready[q]);
        if (is_bank_cmd(cmd[q])) assume (bank_full[q] < NB);
      end
    end
    if (v[0] && v[1]) begin
      assume ((is_col(cmd[0]) && is_row(cmd[1])) || (is_row(cmd[0]) && is_col(cmd[1])));
      assume (cmd[0] == CHN_CMD_CASWS || cmd[1] == CHN_CMD_CASWS || bank[0] != bank[1]);
      // ACT takes two phases
      assume (cmd[0] != CHN_CMD_ACT);
    end
  end

  // Elapsed CK since each event, saturating
  reg [EW-1:0] s_act[0:NB-1];
  reg [EW-1:0] s_rd[0:NB-1];
  reg [EW-1:0] s_wr[0:NB-1];
  reg [EW-1:0] s_pre[0:NB-1];
  reg [EW-1:0] s_refpb[0:NB-1];
  reg [EW-1:0] s_rfm[0:NB-1];
  reg [EW-1:0] s_rdap[0:NB-1];
  reg [EW-1:0] s_wrap[0:NB-1];
  reg [EW-1:0] s_faw[0:3];
  reg [EW-1:0] s_rd_any;
  reg [EW-1:0] s_wr_any;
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
  reg [NB-1:0] open_q;
  reg [NB-1:0] ap_closed_q;
  reg [2:0] pst_q;

  function automatic [EW-1:0] adv(input [EW-1:0] s, input [1:0] st);
    reg [EW:0] sum;
    begin
      sum = {1'b0, s} + {{(EW - 1) {1'b0}}, st};
      adv = sum[EW] ? SAT : sum[EW-1:0];
    end
  endfunction

  // Events of phase 0, seen from phase 1 one CK later
  wire [1:0] act_at = {v[1] & (cmd[1] == CHN_CMD_ACT), v[0] & (cmd[0] == CHN_CMD_ACT)};
  wire [1:0] rd_at = {v[1] & (cmd[1] == CHN_CMD_RD), v[0] & (cmd[0] == CHN_CMD_RD)};
  wire [1:0] wr_at = {v[1] & (cmd[1] == CHN_CMD_WR), v[0] & (cmd[0] == CHN_CMD_WR)};
  wire [1:0] pre_at = {v[1] & (cmd[1] == CHN_CMD_PRE), v[0] & (cmd[0] == CHN_CMD_PRE)};
  wire [1:0] refpb_at = {v[1] & (cmd[1] == CHN_CMD_REFPB), v[0] & (cmd[0] == CHN_CMD_REFPB)};
  wire [1:0] rfm_at = {v[1] & (cmd[1] == CHN_CMD_RFMPB), v[0] & (cmd[0] == CHN_CMD_RFMPB)};
  wire [1:0] cas_at = {v[1] & (cmd[1] == CHN_CMD_CASWS), v[0] & (cmd[0] == CHN_CMD_CASWS)};

  // Elapsed CK from an event to a command on phase q
  function automatic [EW-1:0] el(input [EW-1:0] s, input same0, input integer ph);
    el = (ph == 1) ? (same0 ? 1 : adv(s, 2'd1)) : s;
  endfunction

  // Check every command of the cycle
  integer b;
  generate
    for (gq = 0; gq < 2; gq = gq + 1) begin : g_chk
      localparam integer q = gq;
      integer c;
      always @(posedge clk) begin
        if (rst_n && run_q && v[q]) begin
          // Phase and rate
          a_phase : assert ((q == 0 && step != 2'd0) || (q == 1 && step == 2'd2));

          // Power-state legality
          case (pst_q)
            CHN_PST_ACTIVE:
            a_pst_active :
            assert (cmd[q] != CHN_CMD_PDX && cmd[q] != CHN_CMD_SRX &&
                                   cmd[q] != CHN_CMD_DSX && cmd[q] != CHN_CMD_DSE);
            CHN_PST_PD, CHN_PST_SRPD: a_pst_pd : assert (cmd[q] == CHN_CMD_PDX);
            CHN_PST_SR:
            a_pst_sr :
            assert (cmd[q] == CHN_CMD_SRX || cmd[q] == CHN_CMD_PDE ||
                               cmd[q] == CHN_CMD_DSE || cmd[q] == CHN_CMD_MRW ||
                               cmd[q] == CHN_CMD_MRR);
            CHN_PST_DS: a_pst_ds : assert (cmd[q] == CHN_CMD_DSX);
            default: a_pst_known : assert (1'b0);
          endcase

          // Bank state
          if (cmd[q] == CHN_CMD_ACT) a_act_closed : assert (!open_q[bank[q]]);
          if (cmd[q] == CHN_CMD_RD || cmd[q] == CHN_CMD_WR) a_col_open : assert (open_q[bank[q]]);
          if (cmd[q] == CHN_CMD_REFPB || cmd[q] == CHN_CMD_RFMPB)
            a_refpb_closed : assert (!open_q[bank[q]]);
          if (cmd[q] == CHN_CMD_REFAB || cmd[q] == CHN_CMD_SRE)
            a_all_closed : assert (open_q == {NB{1'b0}});

          // Channel-wide minimums after REFAB, PDX, SRX, MRR, ZQ latch and MRW
          a_trfcab : assert (el(s_refab, 1'b0, q) >= t_rfcab);
          a_txp : assert (el(s_pdx, 1'b0, q) >= t_xp);
          a_txsr : assert (el(s_srx, 1'b0, q) >= t_xsr);
          a_tmrr : assert (el(s_mrr, 1'b0, q) >= t_mrr);
          a_tzqlat : assert (el(s_zql, 1'b0, q) >= t_zqlat);
          if (cmd[q] == CHN_CMD_MRW)
            a_tmrw :
            assert (el(s_mrw, 1'b0, q) >= t_mrw);
            else a_tmrd : assert (el(s_mrw, 1'b0, q) >= t_mrd);

          // Power-state entry and exit
          if (cmd[q] == CHN_CMD_PDE || cmd[q] == CHN_CMD_SRE || cmd[q] == CHN_CMD_DSE)
            a_tcmdpd : assert (el(s_any, 1'b0, q) >= t_cmdpd);
          if (cmd[q] == CHN_CMD_PDX) a_tcke : assert (el(s_pde, 1'b0, q) >= t_cke);
          if (cmd[q] == CHN_CMD_SRX || (cmd[q] == CHN_CMD_PDE && pst_q == CHN_PST_SR))
            a_tsr : assert (el(s_sre, 1'b0, q) >= t_sr);
          if (cmd[q] == CHN_CMD_SRX) a_tfc : assert (el(s_fc, 1'b0, q) >= t_fc);
          if (cmd[q] == CHN_CMD_ZQLATCH) a_tzqcal : assert (el(s_zqs, 1'b0, q) >= t_zqcal);

          // Row commands
          if (cmd[q] == CHN_CMD_ACT) begin
            a_trc : assert (el(s_act[bank[q]], 1'b0, q) >= t_rc);
            a_trppb : assert (el(s_pre[bank[q]], 1'b0, q) >= t_rppb);
            a_trpab : assert (el(s_prea, 1'b0, q) >= t_rpab);
            a_trfcpb : assert (el(s_refpb[bank[q]], 1'b0, q) >= t_rfcpb);
            a_tfaw : assert (el(s_faw[3], 1'b0, q) >= t_faw);
            if (ap_closed_q[bank[q]]) begin
              a_trtp_ap : assert (el(s_rdap[bank[q]], 1'b0, q) >= t_rtp + t_rppb);
              a_twr_ap : assert (el(s_wrap[bank[q]], 1'b0, q) >= t_wrpre + t_rppb);
              a_tras_ap : assert (el(s_act[bank[q]], 1'b0, q) >= t_ras + t_rppb);
            end
            for (c = 0; c < NB; c = c + 1) begin
              if (c != bank[q]) begin
                assert (el(s_act[c], act_at[0] && bank[0] == c, q) >= t_rrd);
                assert (el(s_refpb[c], refpb_at[0] && bank[0] == c, q) >= t_pbr2act);
              end
            end
          end
          if (cmd[q] == CHN_CMD_PRE) begin
            a_tras : assert (el(s_act[bank[q]], 1'b0, q) >= t_ras);
            a_trtp : assert (el(s_rd[bank[q]], 1'b0, q) >= t_rtp);
            a_twrpre : assert (el(s_wr[bank[q]], 1'b0, q) >= t_wrpre);
          end
          if (cmd[q] == CHN_CMD_PREA) begin
            for (c = 0; c < NB; c = c + 1) begin
              if (open_q[c]) begin
                assert (el(s_act[c], 1'b0, q) >= t_ras);
                assert (el(s_rd[c], 1'b0, q) >= t_rtp);
                assert (el(s_wr[c], 1'b0, q) >= t_wrpre);
              end
            end
          end
          if (cmd[q] == CHN_CMD_REFPB) begin
            a_trfcpb_ref : assert (el(s_refpb[bank[q]], 1'b0, q) >= t_rfcpb);
            a_tpbr2pbr : assert (el(s_refpb_any, 1'b0, q) >= t_pbr2pbr);
          end
          if (is_bank_cmd(cmd[q])) a_trfmpb : assert (el(s_rfm[bank[q]], 1'b0, q) >= t_rfmpb);

          // Column commands, all banks in one bank group
          if (cmd[q] == CHN_CMD_RD || cmd[q] == CHN_CMD_WR) begin
            a_trcd : assert (el(s_act[bank[q]], 1'b0, q) >= t_rcd);
            a_twckenl : assert (el(s_cas, cas_at[0], q) >= t_wckenl);
          end
          if (cmd[q] == CHN_CMD_RD) begin
            a_tccd_rd : assert (el(s_rd_any, 1'b0, q) >= t_ccdl);
            a_twtr : assert (el(s_wr_any, 1'b0, q) >= t_wtrl);
          end
          if (cmd[q] == CHN_CMD_WR) begin
            a_tccd_wr : assert (el(s_wr_any, 1'b0, q) >= t_ccdl);
            a_trtw : assert (el(s_rd_any, 1'b0, q) >= t_rtw);
          end
        end
      end
    end
  endgenerate

  // Advance the elapsed counters and the reference device state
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

  // Counter for an event at phase p of this cycle, or advanced by the step
  function automatic [EW-1:0] nxt(input [EW-1:0] s, input [1:0] at, input [1:0] st);
    if (at[1]) nxt = 1;
    else if (at[0]) nxt = st;
    else nxt = adv(s, st);
  endfunction

  wire [1:0] refab_at = {v[1] & (cmd[1] == CHN_CMD_REFAB), v[0] & (cmd[0] == CHN_CMD_REFAB)};
  wire [1:0] prea_at = {v[1] & (cmd[1] == CHN_CMD_PREA), v[0] & (cmd[0] == CHN_CMD_PREA)};
  wire [1:0] pde_at = {v[1] & (cmd[1] == CHN_CMD_PDE), v[0] & (cmd[0] == CHN_CMD_PDE)};
  wire [1:0] pdx_at = {v[1] & (cmd[1] == CHN_CMD_PDX), v[0] & (cmd[0] == CHN_CMD_PDX)};
  wire [1:0] sre_at = {v[1] & (cmd[1] == CHN_CMD_SRE), v[0] & (cmd[0] == CHN_CMD_SRE)};
  wire [1:0] srx_at = {v[1] & (cmd[1] == CHN_CMD_SRX), v[0] & (cmd[0] == CHN_CMD_SRX)};
  wire [1:0] mrw_at = {
    v[1] & (cmd[1] == CHN_CMD_MRW || cmd[1] == CHN_CMD_OSCSTART),
    v[0] & (cmd[0] == CHN_CMD_MRW || cmd[0] == CHN_CMD_OSCSTART)
  };
  wire [1:0] fc_at = {
    v[1] & (cmd[1] == CHN_CMD_MRW) & (ma[1] == CHN_MR_FSP) & (pst_q == CHN_PST_SR),
    v[0] & (cmd[0] == CHN_CMD_MRW) & (ma[0] == CHN_MR_FSP) & (pst_q == CHN_PST_SR)
  };
  wire [1:0] mrr_at = {v[1] & (cmd[1] == CHN_CMD_MRR), v[0] & (cmd[0] == CHN_CMD_MRR)};
  wire [1:0] zqs_at = {v[1] & (cmd[1] == CHN_CMD_ZQSTART), v[0] & (cmd[0] == CHN_CMD_ZQSTART)};
  wire [1:0] zql_at = {v[1] & (cmd[1] == CHN_CMD_ZQLATCH), v[0] & (cmd[0] == CHN_CMD_ZQLATCH)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NB; b = b + 1) begin
        s_act[b] <= SAT;
        s_rd[b] <= SAT;
        s_wr[b] <= SAT;
        s_pre[b] <= SAT;
        s_refpb[b] <= SAT;
        s_rfm[b] <= SAT;
        s_rdap[b] <= SAT;
        s_wrap[b] <= SAT;
      end
      for (b = 0; b < 4; b = b + 1) s_faw[b] <= SAT;
      s_rd_any <= SAT;
      s_wr_any <= SAT;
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
      open_q <= {NB{1'b0}};
      ap_closed_q <= {NB{1'b0}};
      pst_q <= CHN_PST_ACTIVE;
    end else begin
      for (b = 0; b < NB; b = b + 1) begin
        s_act[b] <= nxt(s_act[b], act_at & {bank[1] == b, bank[0] == b}, step);
        s_rd[b] <= nxt(s_rd[b], rd_at & {bank[1] == b, bank[0] == b}, step);
        s_wr[b] <= nxt(s_wr[b], wr_at & {bank[1] == b, bank[0] == b}, step);
        s_pre[b] <= nxt(s_pre[b], pre_at & {bank[1] == b, bank[0] == b}, step);
        s_refpb[b] <= nxt(s_refpb[b], refpb_at & {bank[1] == b, bank[0] == b}, step);
        s_rfm[b] <= nxt(s_rfm[b], rfm_at & {bank[1] == b, bank[0] == b}, step);
        s_rdap[b] <= nxt(s_rdap[b], rd_at & ap & {bank[1] == b, bank[0] == b}, step);
        s_wrap[b] <= nxt(s_wrap[b], wr_at & ap & {bank[1] == b, bank[0] == b}, step);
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
      s_rd_any <= nxt(s_rd_any, rd_at, step);
      s_wr_any <= nxt(s_wr_any, wr_at, step);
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
      open_q <= open_d;
      ap_closed_q <= ap_closed_d;
      pst_q <= pst_d;
    end
  end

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
    end
  end

endmodule
