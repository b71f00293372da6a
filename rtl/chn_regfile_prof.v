// Rate profile storage

module chn_regfile_prof (
    clk,
    rst_n,
    tp_wr_en,
    mr_wr_en,
    ctrl_wr_en,
    wr_prof,
    wr_idx,
    wr_data,
    rd_prof,
    rd_idx,
    rd_tp_data,
    rd_mr_data,
    prof_sel,
    prof_tp_idx,
    prof_tp_data,
    prof_mr_idx,
    prof_mr_data,
    prof_committed
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NPROF = CHN_NUM_PROFILES;
  localparam integer MR_W = 1 + CHN_MA_W + CHN_OP_W;
  localparam integer TP_ADDR_W = $clog2(NPROF * CHN_TP_NUM);
  localparam integer MR_ADDR_W = $clog2(NPROF * CHN_MR_ENTRIES);

  input wire clk;
  input wire rst_n;

  // Register writes
  input wire tp_wr_en;
  input wire mr_wr_en;
  input wire ctrl_wr_en;
  input wire [1:0] wr_prof;
  input wire [CHN_TP_IDX_W-1:0] wr_idx;
  // Bits 30 to 16 belong to no profile field
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register reads
  input wire [1:0] rd_prof;
  input wire [CHN_TP_IDX_W-1:0] rd_idx;
  output wire [CHN_TP_W-1:0] rd_tp_data;
  output wire [MR_W-1:0] rd_mr_data;

  // Sequencer read port
  input wire [1:0] prof_sel;
  input wire [CHN_TP_IDX_W-1:0] prof_tp_idx;
  output wire [CHN_TP_W-1:0] prof_tp_data;
  input wire [CHN_MR_IDX_W-1:0] prof_mr_idx;
  output wire [MR_W-1:0] prof_mr_data;
  output wire [NPROF-1:0] prof_committed;

  // Profile contents
  reg [CHN_TP_W-1:0] tp_q[0:NPROF*CHN_TP_NUM-1];
  reg [MR_W-1:0] mr_q[0:NPROF*CHN_MR_ENTRIES-1];
  reg [NPROF-1:0] commit_q;
  integer i;
  integer j;

  // Flat table positions
  /* verilator lint_off UNUSEDSIGNAL */
  function [TP_ADDR_W-1:0] tp_addr;
    input [1:0] prof;
    input [CHN_TP_IDX_W-1:0] idx;
    reg [31:0] flat;
    begin
      flat = prof * CHN_TP_NUM + {26'd0, idx};
      tp_addr = flat[TP_ADDR_W-1:0];
    end
  endfunction

  function [MR_ADDR_W-1:0] mr_addr;
    input [1:0] prof;
    input [CHN_MR_IDX_W-1:0] idx;
    reg [31:0] flat;
    begin
      flat = prof * CHN_MR_ENTRIES + {28'd0, idx};
      mr_addr = flat[MR_ADDR_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset value of a parameter: the PHY latencies start at their profile's lower limit, so a
  // profile committed without them never loses a read enable
  function [CHN_TP_W-1:0] tp_reset;
    input integer flat;
    integer prof;
    integer idx;
    begin
      prof = flat / CHN_TP_NUM;
      idx = flat % CHN_TP_NUM;
      tp_reset = {CHN_TP_W{1'b0}};
      if (idx == CHN_TP_PHYRDEN) begin
        tp_reset = (prof == 0) ? CHN_PHYRDEN_MIN_6400[CHN_TP_W-1:0] :
            (prof == 1) ? CHN_PHYRDEN_MIN_3200[CHN_TP_W-1:0] : CHN_PHYRDEN_MIN_1600[CHN_TP_W-1:0];
      end else if (idx == CHN_TP_PHYWRDATA) begin
        tp_reset = (prof == 0) ? CHN_PHYWRDATA_MIN_6400[CHN_TP_W-1:0] :
            (prof == 1) ? CHN_PHYWRDATA_MIN_3200[CHN_TP_W-1:0] : CHN_PHYWRDATA_MIN_1600[CHN_TP_W-1:0];
      end
    end
  endfunction

  // Write timing parameters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NPROF * CHN_TP_NUM; i = i + 1) begin
        tp_q[i] <= tp_reset(i);
      end
    end else if (tp_wr_en) begin
      tp_q[tp_addr(wr_prof, wr_idx)] <= wr_data[CHN_TP_W-1:0];
    end
  end

  // Write mode-register entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < NPROF * CHN_MR_ENTRIES; j = j + 1) begin
        mr_q[j] <= {MR_W{1'b0}};
      end
    end else if (mr_wr_en) begin
      mr_q[mr_addr(wr_prof, wr_idx[CHN_MR_IDX_W-1:0])] <=
          {wr_data[31], wr_data[15:8], wr_data[7:0]};
    end
  end

  // Write commit bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= {NPROF{1'b0}};
    end else if (ctrl_wr_en) begin
      commit_q[wr_prof] <= wr_data[0];
    end
  end

  // Look up entries, zero past the table or the profiles
  wire rd_tp_ok = ({30'd0, rd_prof} < NPROF) && ({26'd0, rd_idx} < CHN_TP_NUM);
  wire rd_mr_ok = ({30'd0, rd_prof} < NPROF);
  wire seq_tp_ok = ({30'd0, prof_sel} < NPROF) && ({26'd0, prof_tp_idx} < CHN_TP_NUM);
  wire seq_mr_ok = ({30'd0, prof_sel} < NPROF);
  wire [TP_ADDR_W-1:0] rd_tp_addr = tp_addr(rd_prof, rd_idx);
  wire [MR_ADDR_W-1:0] rd_mr_addr = mr_addr(rd_prof, rd_idx[CHN_MR_IDX_W-1:0]);
  wire [TP_ADDR_W-1:0] seq_tp_addr = tp_addr(prof_sel, prof_tp_idx);
  wire [MR_ADDR_W-1:0] seq_mr_addr = mr_addr(prof_sel, prof_mr_idx);

  assign rd_tp_data = rd_tp_ok ? tp_q[rd_tp_addr] : {CHN_TP_W{1'b0}};
  assign rd_mr_data = rd_mr_ok ? mr_q[rd_mr_addr] : {MR_W{1'b0}};
  assign prof_tp_data = seq_tp_ok ? tp_q[seq_tp_addr] : {CHN_TP_W{1'b0}};
  assign prof_mr_data = seq_mr_ok ? mr_q[seq_mr_addr] : {MR_W{1'b0}};
  assign prof_committed = commit_q;

endmodule
