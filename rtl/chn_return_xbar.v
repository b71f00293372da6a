// Read return crossbar

module chn_return_xbar #(
    parameter integer NUM_CH = 2,
    parameter integer NUM_PORTS = 6
) (
    clk,
    rst_n,
    ret_valid,
    ret_ready,
    ret_port,
    ret_slot,
    ret_data,
    rob_wr_valid,
    rob_wr_slot,
    rob_wr_data
);

  `include "chn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] ret_valid;
  output wire [NUM_CH-1:0] ret_ready;
  input wire [NUM_CH*CHN_PORT_W-1:0] ret_port;
  input wire [NUM_CH*CHN_ROB_SLOT_W-1:0] ret_slot;
  input wire [NUM_CH*CHN_LINE_W-1:0] ret_data;
  output wire [NUM_PORTS-1:0] rob_wr_valid;
  output wire [NUM_PORTS*CHN_ROB_SLOT_W-1:0] rob_wr_slot;
  output wire [NUM_PORTS*CHN_LINE_W-1:0] rob_wr_data;

  reg [NUM_PORTS-1:0] valid_q;
  reg [NUM_PORTS*CHN_ROB_SLOT_W-1:0] slot_q;
  reg [NUM_PORTS*CHN_LINE_W-1:0] data_q;

  // Pick a winner per port
  wire [NUM_PORTS-1:0] take;
  wire [NUM_PORTS-1:0] take_ch;

  genvar p;
  generate
    if (NUM_CH == 2) begin : g_two
      reg [(1<<CHN_PORT_W)-1:0] last_q;
      wire [CHN_PORT_W-1:0] port0 = ret_port[0+:CHN_PORT_W];
      wire [CHN_PORT_W-1:0] port1 = ret_port[CHN_PORT_W+:CHN_PORT_W];
      wire clash = ret_valid[0] & ret_valid[1] & (port0 == port1);

      // Alternate on a clash, starting from the channel that lost last time
      wire clash_ch1 = clash & ~last_q[port0];
      assign ret_ready = {~(clash & ~clash_ch1), ~clash_ch1};

      for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
        wire hit0 = ret_valid[0] & ret_ready[0] & (port0 == p);
        wire hit1 = ret_valid[1] & ret_ready[1] & (port1 == p);
        assign take[p] = hit0 | hit1;
        assign take_ch[p] = hit1;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_q <= {(1 << CHN_PORT_W) {1'b0}};
        end else if (clash) begin
          last_q[port0] <= clash_ch1;
        end
      end
    end else begin : g_one
      assign ret_ready = 1'b1;
      for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
        assign take[p] = ret_valid[0] & (ret_port[0+:CHN_PORT_W] == p);
        assign take_ch[p] = 1'b0;
      end
    end
  endgenerate

  // Register the line write per port
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {NUM_PORTS{1'b0}};
      slot_q  <= {NUM_PORTS * CHN_ROB_SLOT_W{1'b0}};
    end else begin
      valid_q <= take;
      for (k = 0; k < NUM_PORTS; k = k + 1) begin
        if (take[k]) begin
          slot_q[k*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] <= ret_slot[take_ch[k]*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < NUM_PORTS; k = k + 1) begin
      if (take[k]) begin
        data_q[k*CHN_LINE_W+:CHN_LINE_W] <= ret_data[take_ch[k]*CHN_LINE_W+:CHN_LINE_W];
      end
    end
  end

  assign rob_wr_valid = valid_q;
  assign rob_wr_slot  = slot_q;
  assign rob_wr_data  = data_q;

endmodule
