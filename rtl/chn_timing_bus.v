// Timing engine data-bus slot map

module chn_timing_bus #(
    parameter integer HORIZON = 64
) (
    clk,
    rst_n,
    step,
    step_next,
    rl,
    wl,
    hit_rd,
    hit_wr,
    hit_mrr,
    hit_bl16,
    rd_rdy,
    wr_rdy,
    mrr_rdy,
    empty_next,
    slots,
    lost,
    rd_blk,
    wr_blk,
    mrr_blk
);

  `include "chn_defs.vh"

  localparam integer H = HORIZON;
  localparam integer LMAX = HORIZON - 10;
  localparam integer DW = CHN_TP_W + 2;

  input wire clk;
  input wire rst_n;
  input wire [1:0] step;
  input wire [1:0] step_next;
  input wire [CHN_TP_W-1:0] rl;
  input wire [CHN_TP_W-1:0] wl;
  input wire [1:0] hit_rd;
  input wire [1:0] hit_wr;
  input wire [1:0] hit_mrr;
  input wire [1:0] hit_bl16;
  output wire [1:0] rd_rdy;
  output wire [1:0] wr_rdy;
  output wire [1:0] mrr_rdy;
  output wire empty_next;
  output wire [1:0] slots;
  output wire lost;
  output wire [1:0] rd_blk;
  output wire [1:0] wr_blk;
  output wire [1:0] mrr_blk;

  localparam [H-1:0] PAT32 = {{(H - 6) {1'b0}}, 6'b110011};
  localparam [H-1:0] PAT16 = {{(H - 2) {1'b0}}, 2'b11};

  reg [H-1:0] busy_q;
  wire [6:0] rd_window;
  wire [6:0] wr_window;
  wire [H-1:0] mask_rd32;
  wire [H-1:0] mask_rd16;
  wire [H-1:0] mask_wr32;
  wire [H-1:0] mask_wr16;
  reg [H-1:0] mask_new;
  reg rl_fits;
  reg wr_fits;
  wire signed [DW-1:0] lat_delta;
  wire signed [DW-1:0] step_s;
  wire signed [DW-1:0] one_s;
  integer q;
  integer c;

  // Slot pair collision: offset of the checked burst minus offset of the new one
  function automatic hit_32_32;
    input signed [DW-1:0] d;
    begin
      hit_32_32 = (d >= -5) && (d <= 5) && (d != -2) && (d != 2);
    end
  endfunction

  function automatic hit_16_32;
    input signed [DW-1:0] d;
    begin
      hit_16_32 = (d >= -5) && (d <= 1) && (d != -2);
    end
  endfunction

  function automatic hit_32_16;
    input signed [DW-1:0] d;
    begin
      hit_32_16 = (d >= -1) && (d <= 5) && (d != 2);
    end
  endfunction

  function automatic hit_16_16;
    input signed [DW-1:0] d;
    begin
      hit_16_16 = (d >= -1) && (d <= 1);
    end
  endfunction

  // The latencies change only at a swap, whose next cycle carries no command, so their range
  // checks are registered off the paths into the pick
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rl_fits <= 1'b0;
      wr_fits <= 1'b0;
    end else begin
      rl_fits <= (rl <= LMAX[CHN_TP_W-1:0]);
      wr_fits <= (wl <= LMAX[CHN_TP_W-1:0]);
    end
  end
  assign lat_delta = $signed({2'b00, rl}) - $signed({2'b00, wl});
  assign step_s = $signed({{(DW - 2) {1'b0}}, step});
  assign one_s = $signed({{(DW - 1) {1'b0}}, 1'b1});

  // Age the map and look up the windows at the programmed latencies
  // The windows look one cycle further ahead than the aging, for the pick of the next cycle
  wire [2:0] reach = {1'b0, step} + {1'b0, step_next};
  wire [H-1:0] busy_ahead = busy_q >> reach;
  wire signed [DW-1:0] reach_s = $signed({{(DW - 3) {1'b0}}, reach});
  generate
    genvar k;
    for (k = 0; k < 7; k = k + 1) begin : g_window
      wire [5:0] rd_index = rl[5:0] + k[5:0];
      wire [5:0] wr_index = wl[5:0] + k[5:0];
      assign rd_window[k] = busy_ahead[rd_index];
      assign wr_window[k] = busy_ahead[wr_index];
    end
  endgenerate

  // Footprints of new bursts relative to this cycle's CK
  assign mask_rd32 = PAT32 << rl[5:0];
  assign mask_rd16 = PAT16 << rl[5:0];
  assign mask_wr32 = PAT32 << wl[5:0];
  assign mask_wr16 = PAT16 << wl[5:0];

  always @(*) begin
    mask_new = {H{1'b0}};
    for (q = 0; q < 2; q = q + 1) begin
      if (hit_rd[q]) begin
        mask_new = mask_new | ((hit_bl16[q] ? mask_rd16 : mask_rd32) << q);
      end
      if (hit_wr[q]) begin
        mask_new = mask_new | ((hit_bl16[q] ? mask_wr16 : mask_wr32) << q);
      end
      if (hit_mrr[q]) begin
        mask_new = mask_new | (mask_rd16 << q);
      end
    end
  end

  wire [H-1:0] busy_next = (busy_q | mask_new) >> step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {H{1'b0}};
    end else begin
      busy_q <= busy_next;
    end
  end

  assign slots = busy_next[1:0];

  // A burst issued at a latency past the map is not recorded
  assign lost  = (~rl_fits & (|hit_rd | |hit_mrr)) | (~wr_fits & |hit_wr);
  // Whether the map will be empty after the next cycle's aging is registered, because WCK's idle
  // stop reads it in front of the pick
  reg aged_zero_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_zero_q <= 1'b1;
    end else begin
      aged_zero_q <= ((busy_next >> step_next) == {H{1'b0}});
    end
  end

  assign empty_next = aged_zero_q & ~|hit_rd & ~|hit_wr & ~|hit_mrr;

  // Readiness per phase of the cycle after next, and the block that this cycle's bursts put on
  // the next cycle; new bursts are checked by offset difference
  generate
    genvar p;
    for (p = 0; p < 2; p = p + 1) begin : g_chk
      reg clash_rd;
      reg clash_wr;
      reg clash_mrr;
      reg ahead_rd;
      reg ahead_wr;
      reg ahead_mrr;
      reg signed [DW-1:0] d_same;
      reg signed [DW-1:0] d_rd_wr;
      reg signed [DW-1:0] d_wr_rd;
      reg signed [DW-1:0] a_same;
      reg signed [DW-1:0] a_rd_wr;
      reg signed [DW-1:0] a_wr_rd;

      always @(*) begin
        clash_rd  = 1'b0;
        clash_wr  = 1'b0;
        clash_mrr = 1'b0;
        ahead_rd  = 1'b0;
        ahead_wr  = 1'b0;
        ahead_mrr = 1'b0;
        for (c = 0; c < 2; c = c + 1) begin
          // check at next-cycle phase p, new burst at this-cycle phase c
          d_same = step_s;
          a_same = reach_s;
          if (p == 1) begin
            d_same = d_same + one_s;
            a_same = a_same + one_s;
          end
          if (c == 1) begin
            d_same = d_same - one_s;
            a_same = a_same - one_s;
          end
          d_rd_wr = d_same + lat_delta;
          d_wr_rd = d_same - lat_delta;
          a_rd_wr = a_same + lat_delta;
          a_wr_rd = a_same - lat_delta;
          if (hit_rd[c]) begin
            clash_rd  = clash_rd | (hit_bl16[c] ? hit_16_32(d_same) : hit_32_32(d_same));
            clash_wr  = clash_wr | (hit_bl16[c] ? hit_16_32(d_wr_rd) : hit_32_32(d_wr_rd));
            clash_mrr = clash_mrr | (hit_bl16[c] ? hit_16_16(d_same) : hit_32_16(d_same));
            ahead_rd  = ahead_rd | (hit_bl16[c] ? hit_16_32(a_same) : hit_32_32(a_same));
            ahead_wr  = ahead_wr | (hit_bl16[c] ? hit_16_32(a_wr_rd) : hit_32_32(a_wr_rd));
            ahead_mrr = ahead_mrr | (hit_bl16[c] ? hit_16_16(a_same) : hit_32_16(a_same));
          end
          if (hit_wr[c]) begin
            clash_rd  = clash_rd | (hit_bl16[c] ? hit_16_32(d_rd_wr) : hit_32_32(d_rd_wr));
            clash_wr  = clash_wr | (hit_bl16[c] ? hit_16_32(d_same) : hit_32_32(d_same));
            clash_mrr = clash_mrr | (hit_bl16[c] ? hit_16_16(d_rd_wr) : hit_32_16(d_rd_wr));
            ahead_rd  = ahead_rd | (hit_bl16[c] ? hit_16_32(a_rd_wr) : hit_32_32(a_rd_wr));
            ahead_wr  = ahead_wr | (hit_bl16[c] ? hit_16_32(a_same) : hit_32_32(a_same));
            ahead_mrr = ahead_mrr | (hit_bl16[c] ? hit_16_16(a_rd_wr) : hit_32_16(a_rd_wr));
          end
          if (hit_mrr[c]) begin
            clash_rd  = clash_rd | hit_16_32(d_same);
            clash_wr  = clash_wr | hit_16_32(d_wr_rd);
            clash_mrr = clash_mrr | hit_16_16(d_same);
            ahead_rd  = ahead_rd | hit_16_32(a_same);
            ahead_wr  = ahead_wr | hit_16_32(a_wr_rd);
            ahead_mrr = ahead_mrr | hit_16_16(a_same);
          end
        end
      end

      assign rd_rdy[p]  = rl_fits & ~ahead_rd & ~|(rd_window[p+:6] & 6'b110011);
      assign wr_rdy[p]  = wr_fits & ~ahead_wr & ~|(wr_window[p+:6] & 6'b110011);
      assign mrr_rdy[p] = rl_fits & ~ahead_mrr & ~|(rd_window[p+:2]);
      assign rd_blk[p]  = clash_rd;
      assign wr_blk[p]  = clash_wr;
      assign mrr_blk[p] = clash_mrr;
    end
  endgenerate

endmodule
