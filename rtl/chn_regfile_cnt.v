// Traffic and residency counters

module chn_regfile_cnt #(
    parameter integer NUM_CH = 2,
    parameter integer NUM_PORTS = 6
) (
    clk,
    rst_n,
    clear,
    rd_en,
    rd_addr,
    rd_data,
    rd_hit,
    stat_rd_beat,
    stat_wr_beat,
    stat_lat_valid,
    stat_lat_value,
    stat_pstate,
    st_sw_done,
    st_blackout
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NP = NUM_PORTS;
  localparam integer NC = NUM_CH;
  localparam integer BEATS_W = 59;
  localparam integer NUM_RES = 5;
  localparam integer PORT_IDX_W = (NP > 1) ? $clog2(NP) : 1;
  localparam integer RES_IDX_W = $clog2(NC * NUM_RES);

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire rd_en;
  input wire [15:0] rd_addr;
  output reg [31:0] rd_data;
  output reg rd_hit;
  input wire [NP-1:0] stat_rd_beat;
  input wire [NP-1:0] stat_wr_beat;
  input wire [NP-1:0] stat_lat_valid;
  input wire [NP*16-1:0] stat_lat_value;
  input wire [NC*CHN_PST_W-1:0] stat_pstate;
  input wire st_sw_done;
  input wire [15:0] st_blackout;

  // Per-port counters
  reg [BEATS_W-1:0] rd_beats_q[0:NP-1];
  reg [BEATS_W-1:0] wr_beats_q[0:NP-1];
  reg [63:0] lat_sum_q[0:NP-1];
  reg [31:0] lat_count_q[0:NP-1];
  reg [15:0] lat_max_q[0:NP-1];
  reg [31:0] rd_hi_latch_q[0:NP-1];
  reg [31:0] wr_hi_latch_q[0:NP-1];
  reg [31:0] sum_hi_latch_q[0:NP-1];

  // Per-channel residency and switch counters
  reg [31:0] res_q[0:NC*NUM_RES-1];
  reg [31:0] switches_q;
  reg [15:0] blackout_max_q;

  // Register read decode
  wire cnt_port_space = (rd_addr[15:8] == CHN_REG_CNT_PORT_BASE[15:8]) ||
      (rd_addr[15:8] == CHN_REG_CNT_PORT_BASE[15:8] + 8'd1);
  wire [3:0] rd_port = rd_addr[8:5];
  wire [2:0] rd_word = rd_addr[4:2];
  wire cnt_ch_space = (rd_addr[15:8] == CHN_REG_CNT_CH_BASE[15:8]);
  wire [2:0] rd_ch = rd_addr[7:5];
  wire [PORT_IDX_W-1:0] port_sel = rd_port[PORT_IDX_W-1:0];
  // Only the low bits of the flat index are ever nonzero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] res_flat = rd_ch * NUM_RES + {29'd0, rd_word};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RES_IDX_W-1:0] res_sel = res_flat[RES_IDX_W-1:0];
  wire port_ok = cnt_port_space && ({28'd0, rd_port} < NP) && (rd_addr[1:0] == 2'b00);
  wire ch_ok = cnt_ch_space && ({29'd0, rd_ch} < NC) && ({29'd0, rd_word} < NUM_RES) &&
      (rd_addr[1:0] == 2'b00);
  wire [63:0] rd_bytes_sel = {rd_beats_q[port_sel], 5'd0};
  wire [63:0] wr_bytes_sel = {wr_beats_q[port_sel], 5'd0};

  always @* begin
    rd_data = 32'd0;
    rd_hit  = 1'b0;
    if (port_ok) begin
      rd_hit = 1'b1;
      case ({
        rd_word, 2'b00
      })
        CHN_REG_CNT_RD_BYTES_LO[4:0]: rd_data = rd_bytes_sel[31:0];
        CHN_REG_CNT_RD_BYTES_HI[4:0]: rd_data = rd_hi_latch_q[port_sel];
        CHN_REG_CNT_WR_BYTES_LO[4:0]: rd_data = wr_bytes_sel[31:0];
        CHN_REG_CNT_WR_BYTES_HI[4:0]: rd_data = wr_hi_latch_q[port_sel];
        CHN_REG_CNT_LAT_SUM_LO[4:0]: rd_data = lat_sum_q[port_sel][31:0];
        CHN_REG_CNT_LAT_SUM_HI[4:0]: rd_data = sum_hi_latch_q[port_sel];
        CHN_REG_CNT_LAT_COUNT[4:0]: rd_data = lat_count_q[port_sel];
        default: rd_data = {16'd0, lat_max_q[port_sel]};
      endcase
    end else if (ch_ok) begin
      rd_hit  = 1'b1;
      rd_data = res_q[res_sel];
    end else if (rd_addr == CHN_REG_CNT_SWITCHES) begin
      rd_hit  = 1'b1;
      rd_data = switches_q;
    end else if (rd_addr == CHN_REG_CNT_BLACKOUT_MAX) begin
      rd_hit  = 1'b1;
      rd_data = {16'd0, blackout_max_q};
    end
  end

  // Latch the high word when its low word is read
  wire latch_rd = rd_en && port_ok && ({rd_word, 2'b00} == CHN_REG_CNT_RD_BYTES_LO[4:0]);
  wire latch_wr = rd_en && port_ok && ({rd_word, 2'b00} == CHN_REG_CNT_WR_BYTES_LO[4:0]);
  wire latch_sum = rd_en && port_ok && ({rd_word, 2'b00} == CHN_REG_CNT_LAT_SUM_LO[4:0]);

  integer p;

  // Count port traffic and latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < NP; p = p + 1) begin
        rd_beats_q[p] <= {BEATS_W{1'b0}};
        wr_beats_q[p] <= {BEATS_W{1'b0}};
        lat_sum_q[p] <= 64'd0;
        lat_count_q[p] <= 32'd0;
        lat_max_q[p] <= 16'd0;
        rd_hi_latch_q[p] <= 32'd0;
        wr_hi_latch_q[p] <= 32'd0;
        sum_hi_latch_q[p] <= 32'd0;
      end
    end else if (clear) begin
      for (p = 0; p < NP; p = p + 1) begin
        rd_beats_q[p] <= {BEATS_W{1'b0}};
        wr_beats_q[p] <= {BEATS_W{1'b0}};
        lat_sum_q[p] <= 64'd0;
        lat_count_q[p] <= 32'd0;
        lat_max_q[p] <= 16'd0;
        rd_hi_latch_q[p] <= 32'd0;
        wr_hi_latch_q[p] <= 32'd0;
        sum_hi_latch_q[p] <= 32'd0;
      end
    end else begin
      for (p = 0; p < NP; p = p + 1) begin
        if (stat_rd_beat[p] && (rd_beats_q[p] != {BEATS_W{1'b1}})) begin
          rd_beats_q[p] <= rd_beats_q[p] + 1'b1;
        end
        if (stat_wr_beat[p] && (wr_beats_q[p] != {BEATS_W{1'b1}})) begin
          wr_beats_q[p] <= wr_beats_q[p] + 1'b1;
        end
        // Stop the sum with the count, so that their quotient stays the mean latency
        if (stat_lat_valid[p] && (lat_count_q[p] != 32'hFFFF_FFFF)) begin
          lat_sum_q[p]   <= lat_sum_q[p] + {48'd0, stat_lat_value[p*16+:16]};
          lat_count_q[p] <= lat_count_q[p] + 1'b1;
        end
        if (stat_lat_valid[p] && (stat_lat_value[p*16+:16] > lat_max_q[p])) begin
          lat_max_q[p] <= stat_lat_value[p*16+:16];
        end
      end
      if (latch_rd) begin
        rd_hi_latch_q[port_sel] <= rd_bytes_sel[63:32];
      end
      if (latch_wr) begin
        wr_hi_latch_q[port_sel] <= wr_bytes_sel[63:32];
      end
      if (latch_sum) begin
        sum_hi_latch_q[port_sel] <= lat_sum_q[port_sel][63:32];
      end
    end
  end

  integer c;
  integer s;

  // Count device power-state residency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NC * NUM_RES; c = c + 1) begin
        res_q[c] <= 32'd0;
      end
    end else if (clear) begin
      for (c = 0; c < NC * NUM_RES; c = c + 1) begin
        res_q[c] <= 32'd0;
      end
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        for (s = 0; s < NUM_RES; s = s + 1) begin
          if (({{(32 - CHN_PST_W) {1'b0}}, stat_pstate[c*CHN_PST_W+:CHN_PST_W]} == s) &&
              (res_q[c*NUM_RES+s] != 32'hFFFF_FFFF)) begin
            res_q[c*NUM_RES+s] <= res_q[c*NUM_RES+s] + 1'b1;
          end
        end
      end
    end
  end

  // Count switches and track the longest blackout
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switches_q <= 32'd0;
      blackout_max_q <= 16'd0;
    end else if (clear) begin
      switches_q <= 32'd0;
      blackout_max_q <= 16'd0;
    end else if (st_sw_done) begin
      if (switches_q != 32'hFFFF_FFFF) begin
        switches_q <= switches_q + 1'b1;
      end
      if (st_blackout > blackout_max_q) begin
        blackout_max_q <= st_blackout;
      end
    end
  end

endmodule
