// Command timing and power-state rules

module chn_timing_formal_chk #(
    parameter int NUM_BANKS = 16,
    parameter int BANK_STEP = 1,
    parameter int NV = 38
) (
    clk,
    rst_n,
    cur_rate,
    iss_cd,
    tm_wck_on,
    tp
);

  `include "chn_defs.vh"

  localparam int NB = NUM_BANKS;
  localparam int BI_W = (NB > 1) ? $clog2(NB) : 1;
  localparam int NBG = (NB - 1) * BANK_STEP / 4 + 1;
  localparam longint NEVER = -64'sd1000000;

  input logic clk;
  input logic rst_n;
  input logic [CHN_RATE_W-1:0] cur_rate;
  input logic [2*CHN_CD_W-1:0] iss_cd;
  input logic tm_wck_on;
  input logic [CHN_TP_W-1:0] tp[0:NV-1];

  // CK of phase 0 in this cycle
  longint ck;
  logic odd;
  wire [1:0] step = (cur_rate == CHN_RATE_6400) ? 2'd2 :
      ((cur_rate == CHN_RATE_1600) && odd) ? 2'd0 : 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck  <= 0;
      odd <= 1'b0;
    end else begin
      ck  <= ck + step;
      odd <= (cur_rate == CHN_RATE_1600) & ~odd;
    end
  end

  // Number each timing set in force, and keep the sets of past numbers, so that a rule counts
  // from its event with the parameters that were in force at the event
  typedef logic [CHN_TP_W-1:0] tset_t[NV];
  tset_t past_sets[$];
  logic [CHN_TP_W-1:0] tp_prev[NV];
  int epoch;
  logic set_changed;
  int ep_now;

  always_comb begin
    set_changed = 1'b0;
    for (int i = 0; i < NV; i++) if (tp[i] != tp_prev[i]) set_changed = 1'b1;
    ep_now = set_changed ? epoch + 1 : epoch;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= 0;
      past_sets.delete();
    end else if (set_changed) begin
      past_sets.push_back(tp_prev);
      epoch <= epoch + 1;
    end
  end

  always_ff @(posedge clk) tp_prev <= tp;

  // Decode both phases
  logic [1:0] v;
  logic [CHN_CMD_W-1:0] cmd[2];
  logic [BI_W-1:0] bank[2];
  logic [1:0] ap;
  logic [1:0] bl16;
  logic [CHN_MA_W-1:0] ma[2];
  always_comb begin
    for (int q = 0; q < 2; q++) begin
      v[q] = iss_cd[q*CHN_CD_W+CHN_CD_V] &&
          (iss_cd[q*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] != CHN_CMD_NOP);
      cmd[q] = iss_cd[q*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W];
      bank[q] = BI_W'(iss_cd[q*CHN_CD_W+CHN_CD_BANK+:CHN_BANK_W] / BANK_STEP);
      ap[q] = iss_cd[q*CHN_CD_W+CHN_CD_AP];
      bl16[q] = iss_cd[q*CHN_CD_W+CHN_CD_BL16];
      ma[q] = iss_cd[q*CHN_CD_W+CHN_CD_MA+:CHN_MA_W];
    end
  end

  function automatic int bg_of(input int b);
    return b * BANK_STEP / 4;
  endfunction

  function automatic logic is_bank_cmd(input logic [CHN_CMD_W-1:0] c);
    return (c == CHN_CMD_ACT) || (c == CHN_CMD_RD) || (c == CHN_CMD_WR) ||
        (c == CHN_CMD_PRE) || (c == CHN_CMD_REFPB) || (c == CHN_CMD_RFMPB);
  endfunction

  function automatic logic is_col(input logic [CHN_CMD_W-1:0] c);
    return (c == CHN_CMD_RD) || (c == CHN_CMD_WR) || (c == CHN_CMD_CASWS);
  endfunction

  function automatic logic is_row(input logic [CHN_CMD_W-1:0] c);
    return (c == CHN_CMD_ACT) || (c == CHN_CMD_PRE) || (c == CHN_CMD_REFPB) || (c == CHN_CMD_RFMPB);
  endfunction

  // Last CK of every event and the number of the set in force at it, in [0] for the last event
  // of each kind and in [1] for the last one when the set in force changed
  longint t_act[2][NB], t_rd[2][NB], t_wr[2][NB], t_pre[2][NB], t_refpb[2][NB], t_rfm[2][NB];
  longint t_rd_bg[2][NBG], t_wr_bg[2][NBG];
  longint t_prea[2], t_refab[2], t_refpb_any[2], t_pde[2], t_pdx[2], t_sre[2], t_srx[2];
  longint t_mrw[2], t_mrr[2], t_zqs[2], t_zql[2], t_cas[2], t_fc[2], t_any[2], t_dsx[2];
  int e_act[2][NB], e_rd[2][NB], e_wr[2][NB], e_pre[2][NB], e_refpb[2][NB], e_rfm[2][NB];
  int e_rd_bg[2][NBG], e_wr_bg[2][NBG];
  int e_prea[2], e_refab[2], e_refpb_any[2], e_pde[2], e_pdx[2], e_sre[2], e_srx[2];
  int e_mrw[2], e_mrr[2], e_zqs[2], e_zql[2], e_cas[2], e_fc[2], e_any[2], e_dsx[2];

  // The last four ACTs and the last ACT, of any set
  longint t_faw[4];
  longint t_act_any;
  int e_faw[4];
  logic [NB-1:0] open, ap_closed;
  logic [2:0] pst;
  logic wck_live;

  // Data-bus slots in use at the device and at the DFI, by CK
  longint dev_busy[$];
  longint dfi_busy[$];

  // Rule breaches of this cycle
  typedef enum int {
    R_PHASE,
    R_PST,
    R_BANK,
    R_RCD,
    R_RP,
    R_RAS,
    R_RC,
    R_RRD,
    R_FAW,
    R_CCD,
    R_WTR,
    R_RTW,
    R_RTP,
    R_WRPRE,
    R_RFCAB,
    R_RFCPB,
    R_PBR2PBR,
    R_PBR2ACT,
    R_MRW,
    R_MRD,
    R_MRR,
    R_ZQLAT,
    R_ZQCAL,
    R_CKE,
    R_XP,
    R_SR,
    R_XSR,
    R_CMDPD,
    R_WCKENL,
    R_RFMPB,
    R_FC,
    R_PAIR,
    R_XDSM,
    R_ACT2,
    R_WCK,
    R_SLOT,
    R_NUM
  } rule_e;
  logic [R_NUM-1:0] bad;

  function automatic longint p(input int idx);
    return longint'(tp[idx]);
  endfunction

  // Parameter of the set numbered e
  function automatic longint pe(input int e, input int idx);
    if (e == ep_now) return longint'(tp[idx]);
    if (e == epoch) return longint'(tp_prev[idx]);
    return longint'(past_sets[e][idx]);
  endfunction

  function automatic longint pe_sum(input int e, input int first, input int second);
    return pe(e, first) + pe(e, second);
  endfunction

  always_comb begin
    longint now;
    longint first_dev;
    longint first_dfi;
    longint off;
    int n;
    now = 0;
    first_dev = 0;
    first_dfi = 0;
    off = 0;
    n = 0;
    bad = '0;
    for (int q = 0; q < 2; q++) begin
      for (int h = 0; h < 2; h++) begin
        if (v[q]) begin
          now = ck + q;
          if (!((q == 0 && step != 0) || (q == 1 && step == 2))) bad[R_PHASE] = 1'b1;
          if (now - t_act_any < 2) bad[R_ACT2] = 1'b1;
          if (now - t_dsx[h] < 16 * pe(e_dsx[h], CHN_TP_TXDSM)) bad[R_XDSM] = 1'b1;
          if (cmd[q] inside {CHN_CMD_RD, CHN_CMD_WR, CHN_CMD_MRR}) begin
            first_dev = now + ((cmd[q] == CHN_CMD_WR) ? p(CHN_TP_WL) : p(CHN_TP_RL));
            first_dfi = now + ((cmd[q] == CHN_CMD_WR) ? p(CHN_TP_PHYWRDATA) : p(CHN_TP_PHYRDEN));
            n = (cmd[q] == CHN_CMD_MRR || bl16[q]) ? 2 : 4;
            for (int k = 0; k < n; k++) begin
              off = (k < 2) ? k : k + 2;
              foreach (dev_busy[i]) if (dev_busy[i] == first_dev + off) bad[R_SLOT] = 1'b1;
              foreach (dfi_busy[i]) if (dfi_busy[i] == first_dfi + off) bad[R_SLOT] = 1'b1;
            end
          end
          case (pst)
            CHN_PST_ACTIVE:
            if (cmd[q] inside {CHN_CMD_PDX, CHN_CMD_SRX, CHN_CMD_DSX, CHN_CMD_DSE})
              bad[R_PST] = 1'b1;
            CHN_PST_PD, CHN_PST_SRPD: if (cmd[q] != CHN_CMD_PDX) bad[R_PST] = 1'b1;
            CHN_PST_SR:
            if (!(cmd[q] inside {CHN_CMD_SRX, CHN_CMD_PDE, CHN_CMD_DSE, CHN_CMD_MRW, CHN_CMD_MRR}))
              bad[R_PST] = 1'b1;
            CHN_PST_DS: if (cmd[q] != CHN_CMD_DSX) bad[R_PST] = 1'b1;
            default: bad[R_PST] = 1'b1;
          endcase
          if (cmd[q] == CHN_CMD_ACT && open[bank[q]]) bad[R_BANK] = 1'b1;
          if ((cmd[q] == CHN_CMD_RD || cmd[q] == CHN_CMD_WR) && !open[bank[q]]) bad[R_BANK] = 1'b1;
          if ((cmd[q] == CHN_CMD_REFPB || cmd[q] == CHN_CMD_RFMPB) && open[bank[q]])
            bad[R_BANK] = 1'b1;
          if ((cmd[q] == CHN_CMD_REFAB || cmd[q] == CHN_CMD_SRE) && open != '0) bad[R_BANK] = 1'b1;

          if (now - t_refab[h] < pe(e_refab[h], CHN_TP_TRFCAB)) bad[R_RFCAB] = 1'b1;
          if (now - t_pdx[h] < pe(e_pdx[h], CHN_TP_TXP)) bad[R_XP] = 1'b1;
          if (now - t_srx[h] < pe(e_srx[h], CHN_TP_TXSR)) bad[R_XSR] = 1'b1;
          if (now - t_mrr[h] < pe(e_mrr[h], CHN_TP_TMRR)) bad[R_MRR] = 1'b1;
          if (now - t_zql[h] < pe(e_zql[h], CHN_TP_TZQLAT)) bad[R_ZQLAT] = 1'b1;
          if (cmd[q] == CHN_CMD_MRW) begin
            if (now - t_mrw[h] < pe(e_mrw[h], CHN_TP_TMRW)) bad[R_MRW] = 1'b1;
          end else if (now - t_mrw[h] < pe(e_mrw[h], CHN_TP_TMRD)) bad[R_MRD] = 1'b1;

          if (cmd[q] inside {CHN_CMD_PDE, CHN_CMD_SRE, CHN_CMD_DSE} && now - t_any[h] < pe(
                  e_any[h], CHN_TP_TCMDPD
              ))
            bad[R_CMDPD] = 1'b1;
          if (cmd[q] == CHN_CMD_PDX && now - t_pde[h] < pe(e_pde[h], CHN_TP_TCKE))
            bad[R_CKE] = 1'b1;
          if ((cmd[q] == CHN_CMD_SRX || (cmd[q] == CHN_CMD_PDE && pst == CHN_PST_SR)) &&
            now - t_sre[h] < pe(
                  e_sre[h], CHN_TP_TSR
              ))
            bad[R_SR] = 1'b1;
          if (cmd[q] == CHN_CMD_SRX && now - t_fc[h] < pe(e_fc[h], CHN_TP_TFC)) bad[R_FC] = 1'b1;
          if (cmd[q] == CHN_CMD_ZQLATCH && now - t_zqs[h] < pe(e_zqs[h], CHN_TP_TZQCAL))
            bad[R_ZQCAL] = 1'b1;

          if (cmd[q] == CHN_CMD_ACT) begin
            if (now - t_act[h][bank[q]] < pe(e_act[h][bank[q]], CHN_TP_TRC)) bad[R_RC] = 1'b1;
            if (now - t_pre[h][bank[q]] < pe(e_pre[h][bank[q]], CHN_TP_TRPPB)) bad[R_RP] = 1'b1;
            if (now - t_prea[h] < pe(e_prea[h], CHN_TP_TRPAB)) bad[R_RP] = 1'b1;
            if (now - t_refpb[h][bank[q]] < pe(e_refpb[h][bank[q]], CHN_TP_TRFCPB))
              bad[R_RFCPB] = 1'b1;
            if (now - t_faw[3] < pe(e_faw[3], CHN_TP_TFAW)) bad[R_FAW] = 1'b1;
            if (ap_closed[bank[q]]) begin
              // Only column commands since the bank's last ACT decide its precharge point
              if (t_rd[h][bank[q]] > t_act[0][bank[q]] &&
                  now - t_rd[h][bank[q]] < pe_sum(e_rd[h][bank[q]], CHN_TP_TRTP, CHN_TP_TRPPB))
                bad[R_RTP] = 1'b1;
              if (t_wr[h][bank[q]] > t_act[0][bank[q]] &&
                  now - t_wr[h][bank[q]] < pe_sum(e_wr[h][bank[q]], CHN_TP_TWRPRE, CHN_TP_TRPPB))
                bad[R_WRPRE] = 1'b1;
              if (now - t_act[0][bank[q]] < pe_sum(e_act[0][bank[q]], CHN_TP_TRAS, CHN_TP_TRPPB))
                bad[R_RAS] = 1'b1;
            end
            for (int b = 0; b < NB; b++) begin
              if (b != bank[q]) begin
                if (now - t_act[h][b] < pe(e_act[h][b], CHN_TP_TRRD)) bad[R_RRD] = 1'b1;
                if (now - t_refpb[h][b] < pe(e_refpb[h][b], CHN_TP_TPBR2ACT)) bad[R_PBR2ACT] = 1'b1;
              end
            end
          end
          if (cmd[q] == CHN_CMD_PRE) begin
            if (now - t_act[h][bank[q]] < pe(e_act[h][bank[q]], CHN_TP_TRAS)) bad[R_RAS] = 1'b1;
            if (now - t_rd[h][bank[q]] < pe(e_rd[h][bank[q]], CHN_TP_TRTP)) bad[R_RTP] = 1'b1;
            if (now - t_wr[h][bank[q]] < pe(e_wr[h][bank[q]], CHN_TP_TWRPRE)) bad[R_WRPRE] = 1'b1;
          end
          if (cmd[q] == CHN_CMD_PREA) begin
            for (int b = 0; b < NB; b++) begin
              if (open[b]) begin
                if (now - t_act[h][b] < pe(e_act[h][b], CHN_TP_TRAS)) bad[R_RAS] = 1'b1;
                if (now - t_rd[h][b] < pe(e_rd[h][b], CHN_TP_TRTP)) bad[R_RTP] = 1'b1;
                if (now - t_wr[h][b] < pe(e_wr[h][b], CHN_TP_TWRPRE)) bad[R_WRPRE] = 1'b1;
              end
            end
          end
          if (cmd[q] == CHN_CMD_REFPB) begin
            if (now - t_refpb[h][bank[q]] < pe(e_refpb[h][bank[q]], CHN_TP_TRFCPB))
              bad[R_RFCPB] = 1'b1;
            if (now - t_refpb_any[h] < pe(e_refpb_any[h], CHN_TP_TPBR2PBR)) bad[R_PBR2PBR] = 1'b1;
          end
          if (is_bank_cmd(cmd[q]) && now - t_rfm[h][bank[q]] < pe(e_rfm[h][bank[q]], CHN_TP_TRFMPB))
            bad[R_RFMPB] = 1'b1;

          if (cmd[q] == CHN_CMD_RD || cmd[q] == CHN_CMD_WR) begin
            if (now - t_act[h][bank[q]] < pe(e_act[h][bank[q]], CHN_TP_TRCD)) bad[R_RCD] = 1'b1;
            if (now - t_cas[h] < pe(e_cas[h], CHN_TP_TWCKENL)) bad[R_WCKENL] = 1'b1;
            if (!(wck_live && tm_wck_on)) bad[R_WCK] = 1'b1;
            for (int g = 0; g < NBG; g++) begin
              if (cmd[q] == CHN_CMD_RD) begin
                if (now - t_rd_bg[h][g] < pe(
                        e_rd_bg[h][g], (g == bg_of(bank[q])) ? CHN_TP_TCCDL : CHN_TP_TCCDS
                    ))
                  bad[R_CCD] = 1'b1;
                if (now - t_wr_bg[h][g] < pe(
                        e_wr_bg[h][g], (g == bg_of(bank[q])) ? CHN_TP_TWTRL : CHN_TP_TWTRS
                    ))
                  bad[R_WTR] = 1'b1;
              end else begin
                if (now - t_wr_bg[h][g] < pe(
                        e_wr_bg[h][g], (g == bg_of(bank[q])) ? CHN_TP_TCCDL : CHN_TP_TCCDS
                    ))
                  bad[R_CCD] = 1'b1;
                if (now - t_rd_bg[h][g] < pe(e_rd_bg[h][g], CHN_TP_TRTW)) bad[R_RTW] = 1'b1;
              end
            end
          end
        end
      end
    end

    // Phase-1 checks do not see the phase-0 command, which the pair rule keeps unrelated
    if (v[0] && v[1]) begin
      if (!((is_col(cmd[0]) && is_row(cmd[1])) || (is_row(cmd[0]) && is_col(cmd[1]))))
        bad[R_PAIR] = 1'b1;
      if (cmd[0] != CHN_CMD_CASWS && cmd[1] != CHN_CMD_CASWS && bank[0] == bank[1])
        bad[R_PAIR] = 1'b1;
      if (cmd[0] == CHN_CMD_ACT) bad[R_PAIR] = 1'b1;
    end
  end

  // Record the events and the device state, phase 0 first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < 2; h++) begin
        for (int b = 0; b < NB; b++) begin
          {t_act[h][b], t_rd[h][b], t_wr[h][b], t_pre[h][b], t_refpb[h][b], t_rfm[h][b]} <= {6{NEVER}};
          {e_act[h][b], e_rd[h][b], e_wr[h][b], e_pre[h][b], e_refpb[h][b], e_rfm[h][b]} <= '0;
        end
        for (int g = 0; g < NBG; g++) begin
          {t_rd_bg[h][g], t_wr_bg[h][g]} <= {2{NEVER}};
          {e_rd_bg[h][g], e_wr_bg[h][g]} <= '0;
        end
        {t_prea[h], t_refab[h], t_refpb_any[h], t_pde[h], t_pdx[h], t_sre[h], t_srx[h]} <= {7{NEVER}};
        {t_mrw[h], t_mrr[h], t_zqs[h], t_zql[h], t_cas[h], t_fc[h], t_any[h], t_dsx[h]} <= {8{NEVER}};
        {e_prea[h], e_refab[h], e_refpb_any[h], e_pde[h], e_pdx[h], e_sre[h], e_srx[h]} <= '0;
        {e_mrw[h], e_mrr[h], e_zqs[h], e_zql[h], e_cas[h], e_fc[h], e_any[h], e_dsx[h]} <= '0;
      end
      for (int i = 0; i < 4; i++) begin
        t_faw[i] <= NEVER;
        e_faw[i] <= 0;
      end
      t_act_any <= NEVER;
      wck_live  <= 1'b0;
      dev_busy.delete();
      dfi_busy.delete();
      open <= '0;
      ap_closed <= '0;
      pst <= CHN_PST_ACTIVE;
    end else begin
      // Keep the last events of the set that goes out of force
      if (set_changed) begin
        t_act[1] <= t_act[0];
        e_act[1] <= e_act[0];
        t_rd[1] <= t_rd[0];
        e_rd[1] <= e_rd[0];
        t_wr[1] <= t_wr[0];
        e_wr[1] <= e_wr[0];
        t_pre[1] <= t_pre[0];
        e_pre[1] <= e_pre[0];
        t_refpb[1] <= t_refpb[0];
        e_refpb[1] <= e_refpb[0];
        t_rfm[1] <= t_rfm[0];
        e_rfm[1] <= e_rfm[0];
        t_rd_bg[1] <= t_rd_bg[0];
        e_rd_bg[1] <= e_rd_bg[0];
        t_wr_bg[1] <= t_wr_bg[0];
        e_wr_bg[1] <= e_wr_bg[0];
        t_prea[1] <= t_prea[0];
        e_prea[1] <= e_prea[0];
        t_refab[1] <= t_refab[0];
        e_refab[1] <= e_refab[0];
        t_refpb_any[1] <= t_refpb_any[0];
        e_refpb_any[1] <= e_refpb_any[0];
        t_pde[1] <= t_pde[0];
        e_pde[1] <= e_pde[0];
        t_pdx[1] <= t_pdx[0];
        e_pdx[1] <= e_pdx[0];
        t_sre[1] <= t_sre[0];
        e_sre[1] <= e_sre[0];
        t_srx[1] <= t_srx[0];
        e_srx[1] <= e_srx[0];
        t_mrw[1] <= t_mrw[0];
        e_mrw[1] <= e_mrw[0];
        t_mrr[1] <= t_mrr[0];
        e_mrr[1] <= e_mrr[0];
        t_zqs[1] <= t_zqs[0];
        e_zqs[1] <= e_zqs[0];
        t_zql[1] <= t_zql[0];
        e_zql[1] <= e_zql[0];
        t_cas[1] <= t_cas[0];
        e_cas[1] <= e_cas[0];
        t_fc[1] <= t_fc[0];
        e_fc[1] <= e_fc[0];
        t_any[1] <= t_any[0];
        e_any[1] <= e_any[0];
        t_dsx[1] <= t_dsx[0];
        e_dsx[1] <= e_dsx[0];

        // The new set's tCMDPD counts from the first cycle it is in force
        t_any[0] <= ck;
        e_any[0] <= ep_now;
      end

      // Keep WCK live from a CASWS while the engine holds it on and no power-down starts
      if (!tm_wck_on) wck_live <= 1'b0;
      for (int q = 0; q < 2; q++) begin
        if (v[q] && cmd[q] inside {CHN_CMD_PDE, CHN_CMD_SRE, CHN_CMD_DSE}) wck_live <= 1'b0;
      end
      for (int q = 0; q < 2; q++) begin
        if (v[q] && cmd[q] == CHN_CMD_CASWS) wck_live <= 1'b1;
      end

      // Record the slots of new bursts and drop those in the past
      for (int q = 0; q < 2; q++) begin
        if (v[q] && cmd[q] inside {CHN_CMD_RD, CHN_CMD_WR, CHN_CMD_MRR}) begin
          longint first_dev, first_dfi;
          int n;
          first_dev = ck + q + ((cmd[q] == CHN_CMD_WR) ? p(CHN_TP_WL) : p(CHN_TP_RL));
          first_dfi = ck + q + ((cmd[q] == CHN_CMD_WR) ? p(CHN_TP_PHYWRDATA) : p(CHN_TP_PHYRDEN));
          n = (cmd[q] == CHN_CMD_MRR || bl16[q]) ? 2 : 4;
          for (int k = 0; k < n; k++) begin
            dev_busy.push_back(first_dev + ((k < 2) ? k : k + 2));
            dfi_busy.push_back(first_dfi + ((k < 2) ? k : k + 2));
          end
        end
      end
      while (dev_busy.size() > 0 && dev_busy[0] < ck) void'(dev_busy.pop_front());
      while (dfi_busy.size() > 0 && dfi_busy[0] < ck) void'(dfi_busy.pop_front());

      for (int q = 0; q < 2; q++) begin
        if (v[q]) begin
          longint now;
          now = ck + q;
          t_any[0] <= now;
          e_any[0] <= ep_now;
          case (cmd[q])
            CHN_CMD_ACT: begin
              t_act[0][bank[q]] <= now;
              e_act[0][bank[q]] <= ep_now;
              t_act_any <= now;
              t_faw[0] <= now;
              e_faw[0] <= ep_now;
              t_faw[1] <= t_faw[0];
              e_faw[1] <= e_faw[0];
              t_faw[2] <= t_faw[1];
              e_faw[2] <= e_faw[1];
              t_faw[3] <= t_faw[2];
              e_faw[3] <= e_faw[2];
              open[bank[q]] <= 1'b1;
              ap_closed[bank[q]] <= 1'b0;
            end
            CHN_CMD_RD, CHN_CMD_WR: begin
              if (cmd[q] == CHN_CMD_RD) begin
                t_rd[0][bank[q]] <= now;
                e_rd[0][bank[q]] <= ep_now;
                t_rd_bg[0][bg_of(bank[q])] <= now;
                e_rd_bg[0][bg_of(bank[q])] <= ep_now;
              end else begin
                t_wr[0][bank[q]] <= now;
                e_wr[0][bank[q]] <= ep_now;
                t_wr_bg[0][bg_of(bank[q])] <= now;
                e_wr_bg[0][bg_of(bank[q])] <= ep_now;
              end
              if (ap[q]) begin
                open[bank[q]] <= 1'b0;
                ap_closed[bank[q]] <= 1'b1;
              end
            end
            CHN_CMD_PRE: begin
              t_pre[0][bank[q]] <= now;
              e_pre[0][bank[q]] <= ep_now;
              open[bank[q]] <= 1'b0;
              ap_closed[bank[q]] <= 1'b0;
            end
            CHN_CMD_PREA: begin
              t_prea[0] <= now;
              e_prea[0] <= ep_now;
              open <= '0;
              ap_closed <= '0;
            end
            CHN_CMD_REFAB: begin
              t_refab[0] <= now;
              e_refab[0] <= ep_now;
            end
            CHN_CMD_REFPB: begin
              t_refpb[0][bank[q]] <= now;
              e_refpb[0][bank[q]] <= ep_now;
              t_refpb_any[0] <= now;
              e_refpb_any[0] <= ep_now;
            end
            CHN_CMD_RFMPB: begin
              t_rfm[0][bank[q]] <= now;
              e_rfm[0][bank[q]] <= ep_now;
            end
            CHN_CMD_MRW, CHN_CMD_OSCSTART: begin
              t_mrw[0] <= now;
              e_mrw[0] <= ep_now;
              if (cmd[q] == CHN_CMD_MRW && ma[q] == CHN_MR_FSP && pst == CHN_PST_SR) begin
                t_fc[0] <= now;
                e_fc[0] <= ep_now;
              end
            end
            CHN_CMD_MRR: begin
              t_mrr[0] <= now;
              e_mrr[0] <= ep_now;
            end
            CHN_CMD_ZQSTART: begin
              t_zqs[0] <= now;
              e_zqs[0] <= ep_now;
            end
            CHN_CMD_ZQLATCH: begin
              t_zql[0] <= now;
              e_zql[0] <= ep_now;
            end
            CHN_CMD_CASWS: begin
              t_cas[0] <= now;
              e_cas[0] <= ep_now;
            end
            CHN_CMD_PDE: begin
              t_pde[0] <= now;
              e_pde[0] <= ep_now;
              pst <= (pst == CHN_PST_SR) ? CHN_PST_SRPD : CHN_PST_PD;
            end
            CHN_CMD_PDX: begin
              t_pdx[0] <= now;
              e_pdx[0] <= ep_now;
              pst <= (pst == CHN_PST_SRPD) ? CHN_PST_SR : CHN_PST_ACTIVE;
            end
            CHN_CMD_SRE: begin
              t_sre[0] <= now;
              e_sre[0] <= ep_now;
              pst <= CHN_PST_SR;
            end
            CHN_CMD_SRX: begin
              t_srx[0] <= now;
              e_srx[0] <= ep_now;
              pst <= CHN_PST_ACTIVE;
            end
            CHN_CMD_DSE: pst <= CHN_PST_DS;
            CHN_CMD_DSX: begin
              t_dsx[0] <= now;
              e_dsx[0] <= ep_now;
              pst <= CHN_PST_SR;
            end
            default: ;
          endcase
        end
      end
    end
  end

  a_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_PHASE])
  else $error("timing: command on a phase the rate does not use");
  a_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_PAIR])
  else $error("timing: two commands in one cycle that may not share it");
  a_power_state :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_PST])
  else $error("timing: command illegal in power state %0d", pst);
  a_bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_BANK])
  else $error("timing: command illegal for the bank state");
  a_trcd :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_RCD])
  else $error("timing: tRCD");
  a_trp :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_RP])
  else $error("timing: tRPpb or tRPab");
  a_tras :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_RAS])
  else $error("timing: tRAS");
  a_trc :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_RC])
  else $error("timing: tRC");
  a_trrd :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_RRD])
  else $error("timing: tRRD");
  a_tfaw :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_FAW])
  else $error("timing: tFAW");
  a_tccd :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_CCD])
  else $error("timing: tCCD");
  a_twtr :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_WTR])
  else $error("timing: tWTR");
  a_trtw :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_RTW])
  else $error("timing: tRTW");
  a_trtp :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_RTP])
  else $error("timing: tRTP");
  a_twrpre :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_WRPRE])
  else $error("timing: tWRPRE");
  a_trfcab :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_RFCAB])
  else $error("timing: tRFCab");
  a_trfcpb :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_RFCPB])
  else $error("timing: tRFCpb");
  a_tpbr2pbr :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_PBR2PBR])
  else $error("timing: tpbR2pbR");
  a_tpbr2act :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_PBR2ACT])
  else $error("timing: tpbR2act");
  a_tmrw :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_MRW])
  else $error("timing: tMRW");
  a_tmrd :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_MRD])
  else $error("timing: tMRD");
  a_tmrr :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_MRR])
  else $error("timing: tMRR");
  a_tzqlat :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_ZQLAT])
  else $error("timing: tZQLAT");
  a_tzqcal :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_ZQCAL])
  else $error("timing: tZQCAL");
  a_tcke :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_CKE])
  else $error("timing: tCKE");
  a_txp :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_XP])
  else $error("timing: tXP");
  a_tsr :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_SR])
  else $error("timing: tSR");
  a_txsr :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_XSR])
  else $error("timing: tXSR");
  a_tcmdpd :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_CMDPD])
  else $error("timing: tCMDPD");
  a_twckenl :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_WCKENL])
  else $error("timing: tWCKENL");
  a_trfmpb :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_RFMPB])
  else $error("timing: tRFMpb");
  a_tfc :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_FC])
  else $error("timing: tFC");
  a_txdsm :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_XDSM])
  else $error("timing: tXDSM");
  a_act_second_ck :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_ACT2])
  else $error("timing: command in the second CK of an ACT");
  a_wck_on :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_WCK])
  else $error("timing: RD or WR without WCK running since its CASWS");
  a_data_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !bad[R_SLOT])
  else $error("timing: two transfers in one data-bus slot");

endmodule

bind chn_timing chn_timing_formal_chk #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_STEP(BANK_STEP),
    .NV(NV)
) u_timing_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cur_rate(cur_rate),
    .iss_cd(iss_cd),
    .tm_wck_on(tm_wck_on),
    .tp(tp)
);
