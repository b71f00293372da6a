// Queue swap proof: no entry lost or duplicated

module chn_cmdq_fv #(
    parameter integer NUM_PORTS = 2,
    parameter integer RQ_DEPTH  = 4,
    parameter integer WQ_DEPTH  = 4,
    parameter integer NUM_BANKS = 2,
    parameter integer FIXED_CFG = 1
) (
    clk,
    rst_n,
    rd_req_valid,
    rd_req_lr,
    rd_req_slot,
    wr_req_valid,
    wr_req_lr,
    wr_req_data,
    wr_req_be,
    port_rd_hi,
    port_wr_hi,
    port_rd_limited,
    port_wr_limited,
    cfg_port,
    cfg_sched,
    sw_armed,
    sw_swap,
    seq_req_valid,
    seq_req_cd,
    ref_req_valid,
    ref_req_cd,
    ref_wait,
    osc_req_valid,
    osc_req_cd,
    ref_block_act,
    pwr_hold,
    upd_hold,
    sched_clk_en,
    shadow_clk_en,
    tm_act_ok,
    tm_rd_ok,
    tm_wr_ok,
    tm_pre_ok,
    tm_refpb_ok,
    tm_rfm_ok,
    tm_cmd_ok,
    tm_bank_open,
    tm_bank_row,
    tm_phase_mask,
    tm_wck_synced,
    rrb_avail,
    rrb_avail2,
    wd_rd_en,
    wd_rd_row,
    wd_release,
    wd_release_row,
    watch_rd_port,
    watch_rd_slot,
    watch_wr_line
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NP = NUM_PORTS;
  localparam integer NB = NUM_BANKS;
  localparam integer RQ = RQ_DEPTH;
  localparam integer WQ = WQ_DEPTH;
  localparam integer RQ_IDX_W = $clog2(RQ);
  localparam integer WQ_IDX_W = $clog2(WQ);
  localparam integer WD_ROWS = 2 * WQ;
  localparam integer WD_ROW_W = $clog2(WD_ROWS);
  localparam integer LINE_W = CHN_BANK_W + CHN_ROW_W + CHN_COL_W;

  input wire clk;
  input wire rst_n;
  input wire [NP-1:0] rd_req_valid;
  input wire [NP*CHN_LR_W-1:0] rd_req_lr;
  input wire [NP*CHN_ROB_SLOT_W-1:0] rd_req_slot;
  input wire [NP-1:0] wr_req_valid;
  input wire [NP*CHN_LR_W-1:0] wr_req_lr;
  input wire [NP*CHN_LINE_W-1:0] wr_req_data;
  input wire [NP*CHN_LINE_BE_W-1:0] wr_req_be;
  input wire [NP-1:0] port_rd_hi;
  input wire [NP-1:0] port_wr_hi;
  input wire [NP-1:0] port_rd_limited;
  input wire [NP-1:0] port_wr_limited;
  input wire [NP*CHN_CP_W-1:0] cfg_port;
  input wire [CHN_CS_W-1:0] cfg_sched;
  input wire sw_armed;
  input wire sw_swap;
  input wire seq_req_valid;
  input wire [CHN_CD_W-1:0] seq_req_cd;
  input wire ref_req_valid;
  input wire [CHN_CD_W-1:0] ref_req_cd;
  input wire ref_wait;
  input wire osc_req_valid;
  input wire [CHN_CD_W-1:0] osc_req_cd;
  input wire [NB-1:0] ref_block_act;
  input wire pwr_hold;
  input wire upd_hold;
  input wire [2*NB-1:0] tm_act_ok;
  input wire [2*NB-1:0] tm_rd_ok;
  input wire [2*NB-1:0] tm_wr_ok;
  input wire [2*NB-1:0] tm_pre_ok;
  input wire [2*NB-1:0] tm_refpb_ok;
  input wire [2*NB-1:0] tm_rfm_ok;
  input wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  input wire [NB-1:0] tm_bank_open;
  input wire [NB*CHN_ROW_W-1:0] tm_bank_row;
  input wire [1:0] tm_phase_mask;
  input wire tm_wck_synced;
  input wire rrb_avail;
  input wire rrb_avail2;
  input wire wd_rd_en;
  input wire [WD_ROW_W-1:0] wd_rd_row;
  input wire wd_release;
  input wire [WD_ROW_W-1:0] wd_release_row;
  input wire [CHN_PORT_W-1:0] watch_rd_port;
  input wire [CHN_ROB_SLOT_W-1:0] watch_rd_slot;
  input wire [LINE_W-1:0] watch_wr_line;

  // The power manager may open or close either clock gate in any cycle
  input wire sched_clk_en;
  input wire shadow_clk_en;

  wire [NB-1:0] ref_block_col = {NB{1'b0}};

  `include "cmdq_dut.svh"

  // Scheduler output is the issued command, as with no power-manager command
  assign iss_cd = sch_cd;

  // Start in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  // Settings and the watched request are fixed after reset
  reg [NP*CHN_CP_W-1:0] cfg_port_q;
  reg [CHN_CS_W-1:0] cfg_sched_q;
  reg [CHN_PORT_W-1:0] watch_rd_port_q;
  reg [CHN_ROB_SLOT_W-1:0] watch_rd_slot_q;
  reg [LINE_W-1:0] watch_wr_line_q;
  always @(posedge clk) begin
    cfg_port_q <= cfg_port;
    cfg_sched_q <= cfg_sched;
    watch_rd_port_q <= watch_rd_port;
    watch_rd_slot_q <= watch_rd_slot;
    watch_wr_line_q <= watch_wr_line;
  end
  always @(*) begin
    if (!init_q) begin
      assume (cfg_port == cfg_port_q);
      assume (cfg_sched == cfg_sched_q);
      assume (watch_rd_port == watch_rd_port_q);
      assume (watch_rd_slot == watch_rd_slot_q);
      assume (watch_wr_line == watch_wr_line_q);
    end
    assume (watch_rd_port < NP);
  end

  // With FIXED_CFG the scheduler and port settings are concrete small values (the class
  // bits stay free), which keeps the age and batch comparisons cheap for the solver
  localparam [CHN_CS_W-1:0] SCHED_FIXED = (7'd2 << CHN_CS_WR_HI) | (7'd1 << CHN_CS_WR_LO) |
      (8'd1 << CHN_CS_RD_MIN) | (8'd4 << CHN_CS_RD_MAX) | (8'd1 << CHN_CS_WR_MIN) |
      (8'd4 << CHN_CS_WR_MAX) | (12'd16 << CHN_CS_STARVE) | (1'b1 << CHN_CS_CLOSE_PAGE) |
      (1'b1 << CHN_CS_BG_INTERLEAVE);
  genvar gc;
  generate
    for (gc = 0; gc < NP; gc = gc + 1) begin : g_cfg
      wire [CHN_CP_W-1:0] cp = cfg_port[gc*CHN_CP_W+:CHN_CP_W];
      always @(*) begin
        if (FIXED_CFG != 0) begin
          assume (cp[CHN_CP_RD_RATE+:CHN_CP_RATE_W] == 16'h4000);
          assume (cp[CHN_CP_RD_BURST+:CHN_CP_BURST_W] == 8'd4);
          assume (cp[CHN_CP_WR_RATE+:CHN_CP_RATE_W] == 16'h4000);
          assume (cp[CHN_CP_WR_BURST+:CHN_CP_BURST_W] == 8'd4);
          assume (cp[CHN_CP_AGE_BOUND+:CHN_CP_AGE_W] == 12'd8);
          assume (cp[CHN_CP_RD_CAP+:CHN_CP_CAP_W] == 7'd4);
          assume (cp[CHN_CP_WR_CAP+:CHN_CP_CAP_W] == 7'd4);
        end
      end
    end
  endgenerate
  always @(*) if (FIXED_CFG != 0) assume (cfg_sched == SCHED_FIXED);

  // Line requests on two banks, two rows and two columns, so that lines collide
  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_port
      wire [CHN_LR_W-1:0] rlr = rd_req_lr[gp*CHN_LR_W+:CHN_LR_W];
      wire [CHN_LR_W-1:0] wlr = wr_req_lr[gp*CHN_LR_W+:CHN_LR_W];
      always @(*) begin
        assume (rlr[CHN_LR_BANK+:CHN_BANK_W] < NB && rlr[CHN_LR_ROW+:CHN_ROW_W] < 2 &&
                rlr[CHN_LR_COL+:CHN_COL_W] < 2);
        assume (wlr[CHN_LR_BANK+:CHN_BANK_W] < NB && wlr[CHN_LR_ROW+:CHN_ROW_W] < 2 &&
                wlr[CHN_LR_COL+:CHN_COL_W] < 2);
      end
    end
  endgenerate

  // Maintenance requests carry no column command
  wire [CHN_CMD_W-1:0] seq_cmd = seq_req_cd[CHN_CD_CMD+:CHN_CMD_W];
  wire [CHN_CMD_W-1:0] ref_cmd = ref_req_cd[CHN_CD_CMD+:CHN_CMD_W];
  wire [CHN_CMD_W-1:0] osc_cmd = osc_req_cd[CHN_CD_CMD+:CHN_CMD_W];
  always @(*) begin
    assume (seq_cmd != CHN_CMD_RD && seq_cmd != CHN_CMD_WR && seq_cmd < CHN_NUM_CMDS);
    assume (ref_cmd != CHN_CMD_RD && ref_cmd != CHN_CMD_WR && ref_cmd < CHN_NUM_CMDS);
    assume (osc_cmd != CHN_CMD_RD && osc_cmd != CHN_CMD_WR && osc_cmd < CHN_NUM_CMDS);
  end

  // Write rows are released only once held
  always @(*) if (wd_release) assume (dut.wd_held_q[wd_release_row]);

  // Switch: armed until the swap, and the swap only with the active copy empty
  reg armed_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_q <= 1'b0;
    else armed_q <= sw_armed & ~sw_swap;
  end
  always @(*) begin
    if (!rst_n) assume (!sw_armed && !sw_swap);
    if (armed_q) assume (sw_armed);
    if (sw_swap) assume (active_empty);
  end

  // Decode the issued column commands
  integer ph;
  reg rd_watch_iss;
  reg wr_watch_iss;
  reg [1:0] rd_col_count;
  reg [1:0] wr_col_count;
  reg [CHN_CD_W-1:0] rd_col_cd;
  reg [CHN_CD_W-1:0] wr_col_cd;
  reg [CHN_CD_W-1:0] cd;
  always @(*) begin
    rd_watch_iss = 1'b0;
    wr_watch_iss = 1'b0;
    rd_col_count = 2'd0;
    wr_col_count = 2'd0;
    rd_col_cd = {CHN_CD_W{1'b0}};
    wr_col_cd = {CHN_CD_W{1'b0}};
    for (ph = 0; ph < 2; ph = ph + 1) begin
      cd = iss_cd[ph*CHN_CD_W+:CHN_CD_W];
      if (cd[CHN_CD_V] && cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_RD) begin
        rd_col_count = rd_col_count + 2'd1;
        rd_col_cd = cd;
        if (cd[CHN_CD_PORT+:CHN_PORT_W] == watch_rd_port &&
            cd[CHN_CD_TAG+:CHN_ROB_SLOT_W] == watch_rd_slot) begin
          rd_watch_iss = 1'b1;
        end
      end
      if (cd[CHN_CD_V] && cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_WR) begin
        wr_col_count = wr_col_count + 2'd1;
        wr_col_cd = cd;
        if (cd[CHN_CD_BANK+:CHN_BANK_W] == watch_wr_line[CHN_LR_BANK-CHN_LR_COL+:CHN_BANK_W] &&
            cd[CHN_CD_ROW+:CHN_ROW_W] == watch_wr_line[CHN_LR_ROW-CHN_LR_COL+:CHN_ROW_W] &&
            cd[CHN_CD_COL+:CHN_COL_W] == watch_wr_line[0+:CHN_COL_W]) begin
          wr_watch_iss = 1'b1;
        end
      end
    end
  end

  // Admission of the watched requests
  integer p;
  reg rd_watch_adm;
  reg wr_watch_adm;
  reg rd_watch_offer;
  reg wr_watch_offer;
  always @(*) begin
    rd_watch_adm   = 1'b0;
    wr_watch_adm   = 1'b0;
    rd_watch_offer = 1'b0;
    wr_watch_offer = 1'b0;
    for (p = 0; p < NP; p = p + 1) begin
      if (rd_req_valid[p] && p == watch_rd_port &&
          rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] == watch_rd_slot) begin
        rd_watch_offer = 1'b1;
        rd_watch_adm   = rd_req_ready[p];
      end
      if (wr_req_valid[p] && wr_req_lr[p*CHN_LR_W+CHN_LR_COL+:LINE_W] == watch_wr_line) begin
        wr_watch_offer = 1'b1;
        wr_watch_adm   = wr_watch_adm | wr_req_ready[p];
      end
    end
  end

  // Outstanding watched requests, admitted and not yet issued
  reg [1:0] rd_pend_q;
  reg [1:0] wr_pend_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_q <= 2'd0;
      wr_pend_q <= 2'd0;
    end else begin
      rd_pend_q <= rd_pend_q + {1'b0, rd_watch_adm} - {1'b0, rd_watch_iss};
      wr_pend_q <= wr_pend_q + {1'b0, wr_watch_adm} - {1'b0, wr_watch_iss};
    end
  end

  // A reorder slot and a watched line are offered again only once issued
  always @(*) begin
    if (rd_pend_q != 2'd0) assume (!rd_watch_offer);
    if (wr_pend_q != 2'd0) assume (!wr_watch_offer);
  end

  // Count copies of the watched requests held in each queue copy
  wire a = dut.active_sel_q;
  integer c;
  integer i;
  reg [2:0] rd_held[0:1];
  reg [2:0] wr_held[0:1];
  always @(*) begin
    for (c = 0; c < 2; c = c + 1) begin
      rd_held[c] = 3'd0;
      wr_held[c] = 3'd0;
      for (i = 0; i < RQ; i = i + 1) begin
        if (dut.copy_rd_valid[c*RQ+i] &&
            dut.copy_rd_port[(c*RQ+i)*CHN_PORT_W+:CHN_PORT_W] == watch_rd_port &&
            dut.copy_rd_tag[(c*RQ+i)*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] == watch_rd_slot) begin
          rd_held[c] = rd_held[c] + 3'd1;
        end
      end
      for (i = 0; i < WQ; i = i + 1) begin
        if (dut.copy_wr_valid[c*WQ+i] &&
            dut.copy_wr_bank[(c*WQ+i)*CHN_BANK_W+:CHN_BANK_W] ==
            watch_wr_line[CHN_LR_BANK-CHN_LR_COL+:CHN_BANK_W] &&
            dut.copy_wr_row[(c*WQ+i)*CHN_ROW_W+:CHN_ROW_W] ==
            watch_wr_line[CHN_LR_ROW-CHN_LR_COL+:CHN_ROW_W] &&
            dut.copy_wr_col[(c*WQ+i)*CHN_COL_W+:CHN_COL_W] == watch_wr_line[0+:CHN_COL_W]) begin
          wr_held[c] = wr_held[c] + 3'd1;
        end
      end
    end
  end

  // Entry at the issued slots of the active copy
  wire [RQ_IDX_W-1:0] rd_slot = dut.sch_iss_rd_slot;
  wire [WQ_IDX_W-1:0] wr_slot = dut.sch_iss_wr_slot;
  wire rd_slot_valid = dut.copy_rd_valid[a*RQ+rd_slot];
  wire wr_slot_valid = dut.copy_wr_valid[a*WQ+wr_slot];
  wire [CHN_ROB_SLOT_W-1:0] rd_slot_tag =
      dut.copy_rd_tag[(a*RQ+rd_slot)*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W];
  wire [CHN_PORT_W-1:0] rd_slot_port = dut.copy_rd_port[(a*RQ+rd_slot)*CHN_PORT_W+:CHN_PORT_W];
  wire [CHN_BANK_W-1:0] wr_slot_bank = dut.copy_wr_bank[(a*WQ+wr_slot)*CHN_BANK_W+:CHN_BANK_W];
  wire [CHN_ROW_W-1:0] wr_slot_row = dut.copy_wr_row[(a*WQ+wr_slot)*CHN_ROW_W+:CHN_ROW_W];
  wire [CHN_COL_W-1:0] wr_slot_col = dut.copy_wr_col[(a*WQ+wr_slot)*CHN_COL_W+:CHN_COL_W];

  always @(posedge clk) begin
    if (rst_n) begin
      // The watched read issues once, from the active copy, after its admission
      a_rd_once : assert (!rd_watch_iss || rd_pend_q == 2'd1);
      a_rd_held : assert ({2'b0, rd_pend_q} == {1'b0, rd_held[0]} + {1'b0, rd_held[1]});
      a_rd_active : assert (!rd_watch_iss || rd_held[a] == 3'd1);

      // The watched write likewise
      a_wr_once : assert (!wr_watch_iss || wr_pend_q == 2'd1);
      a_wr_held : assert ({2'b0, wr_pend_q} == {1'b0, wr_held[0]} + {1'b0, wr_held[1]});
      a_wr_active : assert (!wr_watch_iss || wr_held[a] == 3'd1);

      // Every column command matches one valid entry of the active copy
      a_rd_count : assert (rd_col_count == {1'b0, dut.sch_iss_rd_en});
      a_wr_count : assert (wr_col_count == {1'b0, dut.sch_iss_wr_en});
      a_rd_entry :
      assert (!dut.sch_iss_rd_en || (rd_slot_valid &&
          rd_col_cd[CHN_CD_TAG+:CHN_ROB_SLOT_W] == rd_slot_tag &&
          rd_col_cd[CHN_CD_PORT+:CHN_PORT_W] == rd_slot_port));
      a_wr_entry :
      assert (!dut.sch_iss_wr_en || (wr_slot_valid &&
          wr_col_cd[CHN_CD_TAG+:CHN_TAG_W] == {{(CHN_TAG_W - WQ_IDX_W - 1) {1'b0}}, a, wr_slot} &&
          wr_col_cd[CHN_CD_BANK+:CHN_BANK_W] == wr_slot_bank &&
          wr_col_cd[CHN_CD_ROW+:CHN_ROW_W] == wr_slot_row &&
          wr_col_cd[CHN_CD_COL+:CHN_COL_W] == wr_slot_col));
    end
  end

  // Strengthen the induction: each copy's counts match its valid bits, the per-port
  // counts lag an issue by one cycle, and the shadow copy holds nothing unless armed
  integer ci;
  integer ei;
  integer pi;
  reg [3:0] rd_valid_count[0:1];
  reg [3:0] wr_valid_count[0:1];
  reg [3:0] rd_port_valid[0:1][0:NP-1];
  reg [3:0] wr_port_valid[0:1][0:NP-1];
  always @(*) begin
    for (ci = 0; ci < 2; ci = ci + 1) begin
      rd_valid_count[ci] = 4'd0;
      wr_valid_count[ci] = 4'd0;
      for (pi = 0; pi < NP; pi = pi + 1) begin
        rd_port_valid[ci][pi] = 4'd0;
        wr_port_valid[ci][pi] = 4'd0;
      end
      for (ei = 0; ei < RQ; ei = ei + 1) begin
        if (dut.copy_rd_valid[ci*RQ+ei]) begin
          rd_valid_count[ci] = rd_valid_count[ci] + 4'd1;
          for (pi = 0; pi < NP; pi = pi + 1) begin
            if (dut.copy_rd_port[(ci*RQ+ei)*CHN_PORT_W+:CHN_PORT_W] == pi) begin
              rd_port_valid[ci][pi] = rd_port_valid[ci][pi] + 4'd1;
            end
          end
        end
      end
      for (ei = 0; ei < WQ; ei = ei + 1) begin
        if (dut.copy_wr_valid[ci*WQ+ei]) begin
          wr_valid_count[ci] = wr_valid_count[ci] + 4'd1;
          for (pi = 0; pi < NP; pi = pi + 1) begin
            if (dut.copy_wr_port[(ci*WQ+ei)*CHN_PORT_W+:CHN_PORT_W] == pi) begin
              wr_port_valid[ci][pi] = wr_port_valid[ci][pi] + 4'd1;
            end
          end
        end
      end
    end
  end

  localparam integer CNT_W = $clog2(RQ + 1);
  localparam integer WCNT_W = $clog2(WQ + 1);

  // Issues of the last cycle by copy and port, which the per-port counts still hold
  wire [CHN_PORT_W-1:0] wr_slot_port = dut.copy_wr_port[(a*WQ+wr_slot)*CHN_PORT_W+:CHN_PORT_W];
  reg [2*NP-1:0] rd_take_d;
  reg [2*NP-1:0] wr_take_d;
  reg [2*NP-1:0] rd_take_q;
  reg [2*NP-1:0] wr_take_q;
  always @(*) begin
    for (ci = 0; ci < 2; ci = ci + 1) begin
      for (pi = 0; pi < NP; pi = pi + 1) begin
        rd_take_d[ci*NP+pi] = dut.sch_iss_rd_en && a == ci && rd_slot_port == pi;
        wr_take_d[ci*NP+pi] = dut.sch_iss_wr_en && a == ci && wr_slot_port == pi;
      end
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_take_q <= {2 * NP{1'b0}};
      wr_take_q <= {2 * NP{1'b0}};
    end else begin
      rd_take_q <= rd_take_d;
      wr_take_q <= wr_take_d;
    end
  end

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_inv_copy
      always @(posedge clk) begin
        if (rst_n) begin
          i_rd_count : assert (dut.copy_rd_count[gi*CNT_W+:CNT_W] == rd_valid_count[gi]);
          i_wr_count : assert (dut.copy_wr_count[gi*WCNT_W+:WCNT_W] == wr_valid_count[gi]);
        end
      end
      for (gj = 0; gj < NP; gj = gj + 1) begin : g_inv_port
        always @(posedge clk) begin
          if (rst_n) begin
            i_rd_port_count :
            assert (dut.copy_rd_port_count[(gi*NP+gj)*CNT_W+:CNT_W] ==
                    rd_port_valid[gi][gj] + rd_take_q[gi*NP+gj]);
            i_wr_port_count :
            assert (dut.copy_wr_port_count[(gi*NP+gj)*CNT_W+:CNT_W] ==
                    wr_port_valid[gi][gj] + wr_take_q[gi*NP+gj]);
          end
        end
      end
    end
  endgenerate

  // Live hazard links name an entry of the same line in the same copy, never the entry itself
  localparam integer SLOT_W = (RQ_IDX_W > WQ_IDX_W) ? RQ_IDX_W : WQ_IDX_W;
  genvar ge;
  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_inv_link
      wire [RQ-1:0] rd_v = dut.copy_rd_valid[gi*RQ+:RQ];
      wire [WQ-1:0] wr_v = dut.copy_wr_valid[gi*WQ+:WQ];
      wire [RQ-1:0] rd_gen = dut.g_copy[gi].u_queue.u_rd.gen_q;
      wire [WQ-1:0] wr_gen = dut.g_copy[gi].u_queue.u_wr.gen_q;
      wire [RQ-1:0] rd_link_v = dut.g_copy[gi].u_queue.u_rd.link_v_q;
      wire [WQ-1:0] wr_link_v = dut.g_copy[gi].u_queue.u_wr.link_v_q;
      wire [RQ-1:0] rd_link_wr = dut.g_copy[gi].u_queue.u_rd.link_wr_q;
      wire [WQ-1:0] wr_link_wr = dut.g_copy[gi].u_queue.u_wr.link_wr_q;
      wire [RQ*SLOT_W-1:0] rd_link_slot = dut.g_copy[gi].u_queue.u_rd.link_slot_q;
      wire [WQ*SLOT_W-1:0] wr_link_slot = dut.g_copy[gi].u_queue.u_wr.link_slot_q;
      wire [RQ-1:0] rd_link_gen = dut.g_copy[gi].u_queue.u_rd.link_gen_q;
      wire [WQ-1:0] wr_link_gen = dut.g_copy[gi].u_queue.u_wr.link_gen_q;
      wire [RQ-1:0] rd_tail = ~dut.copy_rd_follow[gi*RQ+:RQ];
      wire [WQ-1:0] wr_tail = ~dut.copy_wr_follow[gi*WQ+:WQ];
      wire [RQ-1:0] rd_pend_oh = {{(RQ - 1) {1'b0}}, dut.g_copy[gi].u_queue.u_rd.pend_q} <<
          dut.g_copy[gi].u_queue.u_rd.pend_slot_q;
      wire [WQ-1:0] wr_pend_oh = {{(WQ - 1) {1'b0}}, dut.g_copy[gi].u_queue.u_wr.pend_q} <<
          dut.g_copy[gi].u_queue.u_wr.pend_slot_q;
      wire [RQ*LINE_W-1:0] rd_line;
      wire [WQ*LINE_W-1:0] wr_line;

      for (ge = 0; ge < RQ; ge = ge + 1) begin : g_rd_line
        assign rd_line[ge*LINE_W+:LINE_W] = {
          dut.copy_rd_bank[(gi*RQ+ge)*CHN_BANK_W+:CHN_BANK_W],
          dut.copy_rd_row[(gi*RQ+ge)*CHN_ROW_W+:CHN_ROW_W],
          dut.copy_rd_col[(gi*RQ+ge)*CHN_COL_W+:CHN_COL_W]
        };
      end
      for (ge = 0; ge < WQ; ge = ge + 1) begin : g_wr_line
        assign wr_line[ge*LINE_W+:LINE_W] = {
          dut.copy_wr_bank[(gi*WQ+ge)*CHN_BANK_W+:CHN_BANK_W],
          dut.copy_wr_row[(gi*WQ+ge)*CHN_ROW_W+:CHN_ROW_W],
          dut.copy_wr_col[(gi*WQ+ge)*CHN_COL_W+:CHN_COL_W]
        };
      end

      // Find two youngest entries of one line, over both directions
      wire [(RQ+WQ)-1:0] youngest = {wr_v & wr_tail, rd_v & rd_tail};
      wire [(RQ+WQ)*LINE_W-1:0] all_line = {wr_line, rd_line};
      reg tail_twice;
      integer ea;
      integer eb;
      always @(*) begin
        tail_twice = 1'b0;
        for (ea = 0; ea < RQ + WQ; ea = ea + 1) begin
          for (eb = ea + 1; eb < RQ + WQ; eb = eb + 1) begin
            if (youngest[ea] && youngest[eb] &&
                all_line[ea*LINE_W+:LINE_W] == all_line[eb*LINE_W+:LINE_W]) begin
              tail_twice = 1'b1;
            end
          end
        end
      end
      always @(posedge clk) begin
        if (rst_n) begin
          i_tail_once : assert (!tail_twice);
        end
      end

      for (ge = 0; ge < RQ; ge = ge + 1) begin : g_rd
        wire [SLOT_W-1:0] slot = rd_link_slot[ge*SLOT_W+:SLOT_W];
        wire [RQ_IDX_W-1:0] rd_slot = slot[RQ_IDX_W-1:0];
        wire [WQ_IDX_W-1:0] wr_slot = slot[WQ_IDX_W-1:0];
        wire live = rd_link_wr[ge] ? (wr_v[wr_slot] && wr_gen[wr_slot] == rd_link_gen[ge]) :
            (rd_v[rd_slot] && rd_gen[rd_slot] == rd_link_gen[ge]);
        wire [LINE_W-1:0] target = rd_link_wr[ge] ? wr_line[wr_slot*LINE_W+:LINE_W] :
            rd_line[rd_slot*LINE_W+:LINE_W];
        wire linked = rd_v[ge] && rd_link_v[ge] && !rd_pend_oh[ge] && live;
        always @(posedge clk) begin
          if (rst_n) begin
            i_rd_link_line : assert (!linked || target == rd_line[ge*LINE_W+:LINE_W]);
            i_rd_link_self : assert (!linked || rd_link_wr[ge] || rd_slot != ge);
          end
        end
      end
      for (ge = 0; ge < WQ; ge = ge + 1) begin : g_wr
        wire [SLOT_W-1:0] slot = wr_link_slot[ge*SLOT_W+:SLOT_W];
        wire [RQ_IDX_W-1:0] rd_slot = slot[RQ_IDX_W-1:0];
        wire [WQ_IDX_W-1:0] wr_slot = slot[WQ_IDX_W-1:0];
        wire live = wr_link_wr[ge] ? (wr_v[wr_slot] && wr_gen[wr_slot] == wr_link_gen[ge]) :
            (rd_v[rd_slot] && rd_gen[rd_slot] == wr_link_gen[ge]);
        wire [LINE_W-1:0] target = wr_link_wr[ge] ? wr_line[wr_slot*LINE_W+:LINE_W] :
            rd_line[rd_slot*LINE_W+:LINE_W];
        wire linked = wr_v[ge] && wr_link_v[ge] && !wr_pend_oh[ge] && live;
        always @(posedge clk) begin
          if (rst_n) begin
            i_wr_link_line : assert (!linked || target == wr_line[ge*LINE_W+:LINE_W]);
            i_wr_link_self : assert (!linked || !wr_link_wr[ge] || wr_slot != ge);
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      i_shadow_empty :
      assert (armed_q || (dut.copy_rd_valid[(1-a)*RQ+:RQ] == 0 &&
                          dut.copy_wr_valid[(1-a)*WQ+:WQ] == 0));
      i_rd_last : assert (dut.u_admit.u_rd.last_q < NP);
      i_wr_last : assert (dut.u_admit.u_wr.last_q < NP);
      i_rd_pend : assert (rd_pend_q <= 2'd1);
      i_wr_pend : assert (wr_pend_q <= 2'd1);
    end
  end

  // Line of the watched read, for the cross-copy cover
  reg [LINE_W-1:0] rd_line_q;
  always @(posedge clk) begin
    for (p = 0; p < NP; p = p + 1) begin
      if (rd_req_valid[p] && rd_req_ready[p] && p == watch_rd_port &&
          rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] == watch_rd_slot) begin
        rd_line_q <= rd_req_lr[p*CHN_LR_W+CHN_LR_COL+:LINE_W];
      end
    end
  end

  // Reach an issue of each watched request after a swap
  reg swapped_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) swapped_q <= 1'b0;
    else if (sw_swap) swapped_q <= 1'b1;
  end
  // Note a cycle with the scheduler gate closed and one with the shadow copy's gate closed
  reg sched_gated_q;
  reg shadow_gated_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_gated_q  <= 1'b0;
      shadow_gated_q <= 1'b0;
    end else begin
      if (!dut.u_ctrl.sched_en) sched_gated_q <= 1'b1;
      if (!dut.u_ctrl.copy_en[~a]) shadow_gated_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_rd_after_gating : cover (sched_gated_q && shadow_gated_q && swapped_q && rd_watch_iss);
      c_rd_after_swap : cover (swapped_q && rd_watch_iss);
      c_wr_after_swap : cover (swapped_q && wr_watch_iss);
      c_shadow_held : cover (sw_armed && rd_held[~a] == 3'd1 && wr_held[~a] == 3'd1);
      c_both_copies :
      cover (sw_armed && rd_held[~a] == 3'd1 && wr_held[a] == 3'd1 && watch_wr_line == rd_line_q);
    end
  end

endmodule
