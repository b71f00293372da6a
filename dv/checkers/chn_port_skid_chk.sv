// Register slice assertions

module chn_port_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic accepted
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire in_fire = in_valid && in_ready;
  wire out_fire = out_valid && out_ready;

  // Model of the two entries, oldest in place 0
  logic [WIDTH-1:0] held[2];
  int count;
  logic enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= 0;
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable;
      count <= count + int'(in_fire) - int'(out_fire);
      if (out_fire) begin
        held[0] <= held[1];
        if (in_fire) held[count-1] <= in_data;
      end else if (in_fire) begin
        held[count] <= in_data;
      end
    end
  end

  // Ready low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_skid_ready_reset :
      assert (!in_ready)
      else $error("chn_port_skid_chk: a_skid_ready_reset failed in %m");
    end
  end

  // Ready only after enable, and exactly when an entry is free
  a_skid_ready_enable :
  assert property (!enable_q |-> !in_ready)
  else $error("chn_port_skid_chk: a_skid_ready_enable failed in %m");
  a_skid_ready_exact :
  assert property (enable_q |-> in_ready == (count < 2))
  else $error("chn_port_skid_chk: a_skid_ready_exact failed in %m");
  a_skid_count :
  assert property (count >= 0 && count <= 2)
  else $error("chn_port_skid_chk: a_skid_count failed in %m");

  // The oldest entry is always offered and holds until taken
  a_skid_out_valid :
  assert property (out_valid == (count != 0))
  else $error("chn_port_skid_chk: a_skid_out_valid failed in %m");
  a_skid_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("chn_port_skid_chk: a_skid_out_stable failed in %m");

  // Accepted follows each handshake by one cycle
  a_skid_accepted :
  assert property (accepted == $past(in_fire))
  else $error("chn_port_skid_chk: a_skid_accepted failed in %m");

  // Entries leave in order with their data
  a_skid_out_data :
  assert property (out_valid |-> out_data === held[0])
  else $error("chn_port_skid_chk: a_skid_out_data failed in %m");

endmodule

bind chn_port_skid chn_port_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .accepted(accepted)
);
