// APB bridge protocol checker

module chn_apb_chk (
    input logic pclk,
    input logic apb_rst_n,
    input logic clk,
    input logic core_rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic req_q,
    input logic ack_apb,
    input logic reg_req,
    input logic reg_ack,
    input logic pending_q,
    input logic ack_q
);

  // Master side of APB4
  a_setup_to_access :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) psel && !penable |=> psel && penable)
  else $error("chn_apb_chk: setup phase not followed by access phase");

  a_enable_with_select :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) penable |-> psel)
  else $error("chn_apb_chk: penable without psel");

  a_hold_in_access :
  assert property (@(posedge pclk) disable iff (!apb_rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("chn_apb_chk: transfer changed before pready");

  a_read_strobe :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) psel && !pwrite |-> pstrb == 4'h0)
  else $error("chn_apb_chk: read with byte strobes");

  // Slave side
  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) pready |-> psel && penable)
  else $error("chn_apb_chk: pready outside an access phase");

  a_ready_single :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) pready |=> !pready)
  else $error("chn_apb_chk: pready held for two cycles");

  a_error_with_ready :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) pslverr |-> pready)
  else $error("chn_apb_chk: pslverr without pready");

  a_error_reads_zero :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) pslverr |-> prdata == 32'd0)
  else $error("chn_apb_chk: refused access returned data");

  a_known_outputs :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) !$isunknown({pready, pslverr}))
  else $error("chn_apb_chk: unknown pready or pslverr");

  // Four-phase crossing
  a_request_after_ack_low :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) $rose(req_q) |-> !ack_apb)
  else $error("chn_apb_chk: request raised while the last acknowledge is still high");

  a_core_request_pulse :
  assert property (@(posedge clk) disable iff (!core_rst_n) reg_req |=> !reg_req)
  else $error("chn_apb_chk: core request longer than one cycle");

  a_core_one_outstanding :
  assert property (@(posedge clk) disable iff (!core_rst_n) reg_req |-> !$past(pending_q))
  else $error("chn_apb_chk: core request while another is outstanding");

  a_core_ack_answers :
  assert property (@(posedge clk) disable iff (!core_rst_n) $rose(ack_q) |-> $past(pending_q))
  else $error("chn_apb_chk: acknowledge without an outstanding request");

  a_core_ack_once :
  assert property (@(posedge clk) disable iff (!core_rst_n) reg_ack |-> pending_q)
  else $error("chn_apb_chk: register file answered a request it never got");

endmodule

bind chn_apb_bridge chn_apb_chk u_apb_chk (
    .pclk(pclk),
    .apb_rst_n(apb_rst_n),
    .clk(clk),
    .core_rst_n(core_rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .req_q(req_q),
    .ack_apb(ack_apb),
    .reg_req(reg_req),
    .reg_ack(reg_ack),
    .pending_q(pending_q),
    .ack_q(ack_q)
);
