// Refresh debt limit

module chn_refresh_formal_chk #(
    parameter int CFG_W = 84,
    parameter int LIMIT_POS = 20
) (
    input logic clk,
    input logic rst_n,
    input logic [CFG_W-1:0] cfg_ref,
    input logic [6:0] debt_q,
    input logic [3:0] ref_debt
);

  wire [3:0] limit = cfg_ref[LIMIT_POS+:4];
  wire signed [6:0] debt = $signed(debt_q);

  // The limit applies from the cycle after software rewrites it
  logic [CFG_W-1:0] cfg_prev;
  always_ff @(posedge clk) cfg_prev <= cfg_ref;
  wire stable_cfg = (cfg_prev == cfg_ref);

  a_debt_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !stable_cfg || debt <= $signed(
      {3'b000, limit}
  ))
  else $error("refresh: debt %0d above its limit %0d", debt, limit);

  a_debt_status :
  assert property (@(posedge clk) disable iff (!rst_n) !stable_cfg || ref_debt <= limit)
  else $error("refresh: reported debt %0d above its limit %0d", ref_debt, limit);

endmodule

bind chn_refresh chn_refresh_formal_chk #(
    .CFG_W(CHN_CR_W),
    .LIMIT_POS(CHN_CR_DEBT_LIMIT)
) u_refresh_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_ref(cfg_ref),
    .debt_q(debt_q),
    .ref_debt(ref_debt)
);
