// Timing engine readiness tables

module chn_timing_ready #(
    parameter integer NUM_BANKS = 16,
    parameter integer BANK_STEP = 1,
    parameter integer NUM_BANK_GROUPS = 4
) (
    clk,
    rst_n,
    cur_rate,
    rate_6400,
    odd_next,
    mask_next,
    pst_next,
    any_rdy,
    mrd_rdy,
    mrw_rdy,
    zq_rdy,
    cke_rdy,
    sr_rdy,
    fc_rdy,
    cmdpd_rdy,
    rrd_rdy,
    pbr_rdy,
    faw_rdy,
    span_rdy,
    wck_rdy,
    wck_on_next,
    bus_lost_next,
    span_now,
    lost_blk,
    bus_rd_rdy,
    bus_wr_rdy,
    bus_mrr_rdy,
    bus_slots,
    rdbg_rdy,
    wrbg_rdy,
    bank_open_next,
    bank_idle_next,
    bank_closing_next,
    bank_state_closing,
    bank_act_rdy,
    bank_prech_rdy,
    bank_busy_rdy,
    bank_rcd_rdy,
    bank_pre_rdy,
    faw_rdy2,
    any_blk,
    mrd_blk,
    rrd_blk,
    pbr_blk,
    bus_rd_blk,
    bus_wr_blk,
    rdbg_blk,
    wrbg_blk,
    bank_act_blk,
    bank_prech_blk,
    bank_busy_blk,
    bank_rcd_blk,
    bank_pre_blk,
    hold_v,
    hold_all,
    hold_act,
    hold_spill,
    hold_bank,
    swap,
    tm_act_ok,
    tm_rd_ok,
    tm_wr_ok,
    tm_pre_ok,
    tm_refpb_ok,
    tm_rfm_ok,
    tm_cmd_ok,
    tm_phase_mask,
    tm_bus_idle,
    tm_data_slots,
    banks_closed
);

  `include "chn_defs.vh"

  // Tables run over bank addresses, so that bank groups follow from the address
  localparam integer NB = (NUM_BANKS - 1) * BANK_STEP + 1;
  localparam integer NK = NUM_BANKS;
  localparam integer NBG = NUM_BANK_GROUPS;

  input wire clk;
  input wire rst_n;
  input wire [CHN_RATE_W-1:0] cur_rate;
  input wire rate_6400;
  input wire odd_next;
  input wire [1:0] mask_next;
  input wire [CHN_PST_W-1:0] pst_next;
  input wire [1:0] any_rdy;
  input wire [1:0] mrd_rdy;
  input wire [1:0] mrw_rdy;
  input wire [1:0] zq_rdy;
  input wire [1:0] cke_rdy;
  input wire [1:0] sr_rdy;
  input wire [1:0] fc_rdy;
  input wire [1:0] cmdpd_rdy;
  input wire [1:0] rrd_rdy;
  input wire [1:0] pbr_rdy;
  input wire [1:0] faw_rdy;
  input wire [1:0] span_rdy;
  input wire [1:0] wck_rdy;
  input wire wck_on_next;
  input wire bus_lost_next;
  input wire span_now;
  input wire lost_blk;
  input wire [1:0] bus_rd_rdy;
  input wire [1:0] bus_wr_rdy;
  input wire [1:0] bus_mrr_rdy;
  input wire [1:0] bus_slots;
  input wire [2*NBG-1:0] rdbg_rdy;
  input wire [2*NBG-1:0] wrbg_rdy;
  input wire [NK-1:0] bank_open_next;
  input wire [NK-1:0] bank_idle_next;
  input wire [NK-1:0] bank_closing_next;
  input wire [NK-1:0] bank_state_closing;
  input wire [2*NK-1:0] bank_act_rdy;
  input wire [2*NK-1:0] bank_prech_rdy;
  input wire [2*NK-1:0] bank_busy_rdy;
  input wire [2*NK-1:0] bank_rcd_rdy;
  input wire [2*NK-1:0] bank_pre_rdy;
  input wire [1:0] faw_rdy2;
  input wire [1:0] any_blk;
  input wire [1:0] mrd_blk;
  input wire [1:0] rrd_blk;
  input wire [1:0] pbr_blk;
  input wire [1:0] bus_rd_blk;
  input wire [1:0] bus_wr_blk;
  input wire [2*NBG-1:0] rdbg_blk;
  input wire [2*NBG-1:0] wrbg_blk;
  input wire [2*NK-1:0] bank_act_blk;
  input wire [2*NK-1:0] bank_prech_blk;
  input wire [2*NK-1:0] bank_busy_blk;
  input wire [2*NK-1:0] bank_rcd_blk;
  input wire [2*NK-1:0] bank_pre_blk;
  input wire hold_v;
  input wire hold_all;
  input wire hold_act;
  input wire hold_spill;
  input wire [NK-1:0] hold_bank;
  input wire swap;
  output wire [2*NK-1:0] tm_act_ok;
  output wire [2*NK-1:0] tm_rd_ok;
  output wire [2*NK-1:0] tm_wr_ok;
  output wire [2*NK-1:0] tm_pre_ok;
  output wire [2*NK-1:0] tm_refpb_ok;
  output wire [2*NK-1:0] tm_rfm_ok;
  output wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  output wire [1:0] tm_phase_mask;
  output reg tm_bus_idle;
  output reg [1:0] tm_data_slots;
  output reg banks_closed;

  integer i;
  genvar a;
  genvar p;

  // Power state of the next cycle
  wire st_active = (pst_next == CHN_PST_ACTIVE);
  wire st_pd = (pst_next == CHN_PST_PD) | (pst_next == CHN_PST_SRPD);
  wire st_sr = (pst_next == CHN_PST_SR);
  wire st_ds = (pst_next == CHN_PST_DS);

  // Readiness registers; the first cycle at a new rate was computed for the old one
  reg [2*NB-1:0] tm_act_ok_q;
  reg [2*NB-1:0] tm_rd_ok_q;
  reg [2*NB-1:0] tm_wr_ok_q;
  reg [2*NB-1:0] tm_pre_ok_q;
  reg [2*NB-1:0] tm_refpb_ok_q;
  reg [2*NB-1:0] tm_rfm_ok_q;
  reg [2*CHN_NUM_CMDS-1:0] tm_cmd_ok_q;
  reg [1:0] tm_phase_mask_q;
  reg [1:0] faw1_q;
  reg [1:0] faw2_q;
  reg [CHN_RATE_W-1:0] rate_q;
  wire rate_changed = (cur_rate != rate_q);

  // The tables are for the cycle after next. The swap cycle's pick would issue at the new rate
  // from tables counted at the old one, so it is blocked as well.
  wire table_off = rate_changed | swap;

  // Bank state by address, with an idle, closed bank at an address between two banks
  wire [NB-1:0] open_next;
  wire [NB-1:0] idle_next;
  wire [NB-1:0] closing_next;
  wire [2*NB-1:0] act_rdy;
  wire [2*NB-1:0] prech_rdy;
  wire [2*NB-1:0] busy_rdy;
  wire [2*NB-1:0] rcd_rdy;
  wire [2*NB-1:0] pre_rdy;

  // Block of the command held in the issue register on the next cycle. A held command that
  // has a bank blocks every command to that bank, and one without a bank blocks every command.
  // Column commands of other banks follow the bank-group counters and the data-bus clash, ACTs
  // tRRD and the window of the ACT after the held one, and refresh tpbR2pbR and tpbR2act.
  wire [1:0] common_blk = any_blk | mrd_blk | {2{hold_all}} | {1'b0, hold_spill};
  wire [1:0] faw_sel = hold_act ? faw2_q : faw1_q;
  reg [2*NK-1:0] act_blk;
  reg [2*NK-1:0] rd_blk;
  reg [2*NK-1:0] wr_blk;
  reg [2*NK-1:0] pre_blk;
  reg [2*NK-1:0] rfm_blk;
  reg [2*NK-1:0] refpb_blk;
  integer hq;
  integer hk;

  always @(*) begin
    for (hq = 0; hq < 2; hq = hq + 1) begin
      for (hk = 0; hk < NK; hk = hk + 1) begin
        act_blk[hq*NK+hk] = common_blk[hq] | hold_bank[hk] | bank_act_blk[hq*NK+hk] |
            bank_prech_blk[hq*NK+hk] | bank_busy_blk[hq*NK+hk] | rrd_blk[hq] | ~faw_sel[hq];
        rd_blk[hq*NK+hk] = common_blk[hq] | hold_bank[hk] | bank_rcd_blk[hq*NK+hk] |
            rdbg_blk[2*((hk*BANK_STEP)/4)+hq] | bus_rd_blk[hq];
        wr_blk[hq*NK+hk] = common_blk[hq] | hold_bank[hk] | bank_rcd_blk[hq*NK+hk] |
            wrbg_blk[2*((hk*BANK_STEP)/4)+hq] | bus_wr_blk[hq];
        pre_blk[hq*NK+hk] = common_blk[hq] | hold_bank[hk] | bank_pre_blk[hq*NK+hk];
        rfm_blk[hq*NK+hk] = common_blk[hq] | hold_bank[hk] | bank_prech_blk[hq*NK+hk] |
            bank_busy_blk[hq*NK+hk];
        refpb_blk[hq*NK+hk] = rfm_blk[hq*NK+hk] | pbr_blk[hq];
      end
    end
  end

  // Map banks to addresses, and block every command in the first cycle after a rate change
  generate
    for (a = 0; a < NB; a = a + 1) begin : g_addr
      if (a % BANK_STEP == 0) begin : g_bank
        assign open_next[a] = bank_open_next[a/BANK_STEP];
        assign idle_next[a] = bank_idle_next[a/BANK_STEP];
        assign closing_next[a] = bank_closing_next[a/BANK_STEP];
        for (p = 0; p < 2; p = p + 1) begin : g_phase
          assign act_rdy[p*NB+a] = bank_act_rdy[p*NK+a/BANK_STEP];
          assign prech_rdy[p*NB+a] = bank_prech_rdy[p*NK+a/BANK_STEP];
          assign busy_rdy[p*NB+a] = bank_busy_rdy[p*NK+a/BANK_STEP];
          assign rcd_rdy[p*NB+a] = bank_rcd_rdy[p*NK+a/BANK_STEP];
          assign pre_rdy[p*NB+a] = bank_pre_rdy[p*NK+a/BANK_STEP];
          assign tm_act_ok[p*NK+a/BANK_STEP] = tm_act_ok_q[p*NB+a] & ~table_off &
              ~act_blk[p*NK+a/BANK_STEP];
          assign tm_rd_ok[p*NK+a/BANK_STEP] = tm_rd_ok_q[p*NB+a] & ~table_off &
              ~rd_blk[p*NK+a/BANK_STEP] & wck_on_next & ~lost_blk;
          assign tm_wr_ok[p*NK+a/BANK_STEP] = tm_wr_ok_q[p*NB+a] & ~table_off &
              ~wr_blk[p*NK+a/BANK_STEP] & wck_on_next & ~lost_blk;
          assign tm_pre_ok[p*NK+a/BANK_STEP] = tm_pre_ok_q[p*NB+a] & ~table_off &
              ~pre_blk[p*NK+a/BANK_STEP];
          assign tm_refpb_ok[p*NK+a/BANK_STEP] = tm_refpb_ok_q[p*NB+a] & ~table_off &
              ~refpb_blk[p*NK+a/BANK_STEP];
          assign tm_rfm_ok[p*NK+a/BANK_STEP] = tm_rfm_ok_q[p*NB+a] & ~table_off &
              ~rfm_blk[p*NK+a/BANK_STEP];
        end
      end else begin : g_gap
        assign open_next[a] = 1'b0;
        assign idle_next[a] = 1'b1;
        assign closing_next[a] = 1'b0;
        assign act_rdy[a] = 1'b0;
        assign act_rdy[NB+a] = 1'b0;
        assign prech_rdy[a] = 1'b1;
        assign prech_rdy[NB+a] = 1'b1;
        assign busy_rdy[a] = 1'b1;
        assign busy_rdy[NB+a] = 1'b1;
        assign rcd_rdy[a] = 1'b0;
        assign rcd_rdy[NB+a] = 1'b0;
        assign pre_rdy[a] = 1'b0;
        assign pre_rdy[NB+a] = 1'b0;
      end
    end
  endgenerate

  // A held command blocks every command without a bank in the next cycle
  wire [CHN_NUM_CMDS-1:0] cmd_blk0 = {{(CHN_NUM_CMDS - 1) {hold_v | common_blk[0]}}, 1'b0};
  wire [CHN_NUM_CMDS-1:0] cmd_blk1 = {{(CHN_NUM_CMDS - 1) {hold_v | common_blk[1]}}, 1'b0};
  // WCK state of the next cycle follows this cycle's commands and idle stop, which the column
  // commands and CAS-WS read here rather than from the tables
  wire [CHN_NUM_CMDS-1:0] wck_need = {{(CHN_NUM_CMDS - 12) {1'b0}}, wck_on_next, {11{1'b0}}};
  assign tm_cmd_ok = tm_cmd_ok_q & {2 * CHN_NUM_CMDS{~table_off}} & ~{cmd_blk1, cmd_blk0} &
      ~{wck_need, wck_need};

  // Register no readiness for the cycle after a rate change, because the engine decodes the
  // rate one cycle late
  wire [1:0] mask_live = mask_next & {2{~rate_changed}};
  assign tm_phase_mask = tm_phase_mask_q & {2{~rate_changed}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= CHN_RATE_6400;
    end else begin
      rate_q <= cur_rate;
    end
  end

  // Register next-cycle readiness
  reg [2*NB-1:0] act_ok_next;
  reg [2*NB-1:0] rd_ok_next;
  reg [2*NB-1:0] wr_ok_next;
  reg [2*NB-1:0] pre_ok_next;
  reg [2*NB-1:0] refpb_ok_next;
  reg [2*NB-1:0] rfm_ok_next;
  reg [2*CHN_NUM_CMDS-1:0] cmd_ok_next;
  reg [CHN_NUM_CMDS-1:0] cmd_ok_ph[0:1];
  reg [1:0] common;
  reg [1:0] all_idle;
  reg [1:0] prea_fit;
  reg [1:0] rdbg_all;
  reg [1:0] bus_idle_next;
  reg [1:0] wck_ready;

  // A burst missing from the map blocks the data bus until its span ends
  wire lost_ahead = bus_lost_next & ~span_rdy[0];
  integer q;
  integer bg;

  always @(*) begin
    act_ok_next = {2 * NB{1'b0}};
    rd_ok_next = {2 * NB{1'b0}};
    wr_ok_next = {2 * NB{1'b0}};
    pre_ok_next = {2 * NB{1'b0}};
    refpb_ok_next = {2 * NB{1'b0}};
    rfm_ok_next = {2 * NB{1'b0}};
    for (q = 0; q < 2; q = q + 1) begin
      cmd_ok_ph[q] = {CHN_NUM_CMDS{1'b0}};
      common[q] = mask_live[q] & any_rdy[q] & mrd_rdy[q];
      wck_ready[q] = wck_rdy[q] & ~lost_ahead;
      bus_idle_next[q] = span_rdy[q];
      all_idle[q] = 1'b1;
      prea_fit[q] = 1'b1;
      rdbg_all[q] = 1'b1;
      for (i = 0; i < NB; i = i + 1) begin
        bg = (NBG > 1) ? (i / 4) : 0;
        all_idle[q] = all_idle[q] & idle_next[i] & prech_rdy[q*NB+i] & busy_rdy[q*NB+i];
        prea_fit[q] = prea_fit[q] & (~(open_next[i] | closing_next[i]) | pre_rdy[q*NB+i]);
        act_ok_next[q*NB+i] = common[q] & st_active & idle_next[i] & act_rdy[q*NB+i] &
            prech_rdy[q*NB+i] & busy_rdy[q*NB+i] & rrd_rdy[q];
        rd_ok_next[q*NB+i] = common[q] & st_active & open_next[i] & rcd_rdy[q*NB+i] &
            rdbg_rdy[2*bg+q] & bus_rd_rdy[q] & wck_ready[q];
        wr_ok_next[q*NB+i] = common[q] & st_active & open_next[i] & rcd_rdy[q*NB+i] &
            wrbg_rdy[2*bg+q] & bus_wr_rdy[q] & wck_ready[q];
        pre_ok_next[q*NB+i] = common[q] & st_active & open_next[i] & pre_rdy[q*NB+i];
        rfm_ok_next[q*NB+i] = common[q] & st_active & idle_next[i] & prech_rdy[q*NB+i] &
            busy_rdy[q*NB+i];
        refpb_ok_next[q*NB+i] = rfm_ok_next[q*NB+i] & pbr_rdy[q];
      end
      for (i = 0; i < NBG; i = i + 1) begin
        rdbg_all[q] = rdbg_all[q] & rdbg_rdy[2*i+q];
      end
      cmd_ok_ph[q][CHN_CMD_NOP] = mask_live[q];
      cmd_ok_ph[q][CHN_CMD_PREA] = common[q] & st_active & prea_fit[q];
      cmd_ok_ph[q][CHN_CMD_REFAB] = common[q] & st_active & all_idle[q];
      cmd_ok_ph[q][CHN_CMD_MRW] = mask_live[q] & any_rdy[q] & mrw_rdy[q] & (st_active | st_sr);
      cmd_ok_ph[q][CHN_CMD_MRR] = common[q] & (st_active | st_sr) & rdbg_all[q] &
          bus_mrr_rdy[q] & ~lost_ahead;
      cmd_ok_ph[q][CHN_CMD_CASWS] = common[q] & st_active;
      cmd_ok_ph[q][CHN_CMD_PDE] = common[q] & cmdpd_rdy[q] & bus_idle_next[q] &
          (st_active | (st_sr & sr_rdy[q]));
      cmd_ok_ph[q][CHN_CMD_PDX] = common[q] & st_pd & cke_rdy[q];
      cmd_ok_ph[q][CHN_CMD_SRE] = common[q] & st_active & all_idle[q] &
          cmdpd_rdy[q] & bus_idle_next[q];
      cmd_ok_ph[q][CHN_CMD_SRX] = common[q] & st_sr & sr_rdy[q] & fc_rdy[q];
      cmd_ok_ph[q][CHN_CMD_DSE] = common[q] & st_sr & sr_rdy[q] & cmdpd_rdy[q];
      cmd_ok_ph[q][CHN_CMD_DSX] = common[q] & st_ds;
      cmd_ok_ph[q][CHN_CMD_ZQSTART] = common[q] & st_active;
      cmd_ok_ph[q][CHN_CMD_ZQLATCH] = common[q] & st_active & zq_rdy[q];
      cmd_ok_ph[q][CHN_CMD_OSCSTART] = common[q] & st_active & mrw_rdy[q];
    end
    cmd_ok_next = {cmd_ok_ph[1], cmd_ok_ph[0]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_act_ok_q <= {2 * NB{1'b0}};
      tm_rd_ok_q <= {2 * NB{1'b0}};
      tm_wr_ok_q <= {2 * NB{1'b0}};
      tm_pre_ok_q <= {2 * NB{1'b0}};
      tm_refpb_ok_q <= {2 * NB{1'b0}};
      tm_rfm_ok_q <= {2 * NB{1'b0}};
      tm_cmd_ok_q <= {2 * CHN_NUM_CMDS{1'b0}};
      tm_phase_mask_q <= 2'b00;
      faw1_q <= 2'b00;
      faw2_q <= 2'b00;
      tm_bus_idle <= 1'b1;
      tm_data_slots <= 2'b00;
      banks_closed <= 1'b1;
    end else begin
      tm_act_ok_q <= act_ok_next;
      tm_rd_ok_q <= rd_ok_next;
      tm_wr_ok_q <= wr_ok_next;
      tm_pre_ok_q <= pre_ok_next;
      tm_refpb_ok_q <= refpb_ok_next;
      tm_rfm_ok_q <= rfm_ok_next;
      tm_cmd_ok_q <= cmd_ok_next;
      tm_phase_mask_q <= mask_live;
      faw1_q <= faw_rdy;
      faw2_q <= faw_rdy2;
      tm_bus_idle <= span_now;
      tm_data_slots <= {bus_slots[1] & rate_6400, bus_slots[0] & ~odd_next};
      banks_closed <= ~|(bank_open_next | bank_state_closing);
    end
  end

endmodule
