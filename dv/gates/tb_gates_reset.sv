// Netlist reset check from unknown state

module tb_gates_reset #(
    parameter int NUM_CH = 2,
    parameter int NUM_PORTS = 6
);

  localparam int NC = NUM_CH;
  localparam int NP = NUM_PORTS;
  localparam int CLK_PS = 2500;
  localparam int PCLK_PS = 10000;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;

  // Clocks and resets
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  always #(CLK_PS / 2) clk = ~clk;
  always #(PCLK_PS / 2) pclk = ~pclk;

  // Idle inputs
  wire [NP*8-1:0] id_zero = '0;
  wire [NP*36-1:0] addr_zero = '0;
  wire [NP-1:0] bit_zero = '0;

  // Control outputs
  wire [NP-1:0] s_axi_awready;
  wire [NP-1:0] s_axi_wready;
  wire [NP-1:0] s_axi_bvalid;
  wire [NP-1:0] s_axi_arready;
  wire [NP-1:0] s_axi_rvalid;
  wire pready;
  wire pslverr;
  wire irq;
  wire [NC-1:0] dfi_reset_n;
  wire [NC*2*5-1:0] dfi_cmd;
  wire [NC*2-1:0] dfi_wrdata_en;
  wire [NC*2-1:0] dfi_rddata_en;
  wire [NC-1:0] dfi_init_start;
  wire [NC*2-1:0] dfi_frequency;
  wire [NC-1:0] dfi_lp_req;
  wire [NC-1:0] dfi_phyupd_ack;
  wire [NC-1:0] dfi_ctrlupd_req;
  wire [NC-1:0] dfi_retrain_req;
  wire [NC-1:0] dfi_wck_en;

  // Data outputs and rlast, which counts only with rvalid, not checked
  wire [NP-1:0] s_axi_rlast;
  wire [NP*8-1:0] s_axi_bid;
  wire [NP*2-1:0] s_axi_bresp;
  wire [NP*8-1:0] s_axi_rid;
  wire [NP*256-1:0] s_axi_rdata;
  wire [NP*2-1:0] s_axi_rresp;
  wire [31:0] prdata;
  wire [NC*2*2-1:0] dfi_bg;
  wire [NC*2*2-1:0] dfi_ba;
  wire [NC*2*18-1:0] dfi_row;
  wire [NC*2*6-1:0] dfi_col;
  wire [NC*2-1:0] dfi_bl16;
  wire [NC*2-1:0] dfi_half;
  wire [NC*2-1:0] dfi_ap;
  wire [NC*2*8-1:0] dfi_ma;
  wire [NC*2*8-1:0] dfi_op;
  wire [NC*2*128-1:0] dfi_wrdata;
  wire [NC*2*16-1:0] dfi_wrdata_be;
  wire [NC*4-1:0] dfi_lp_wakeup;

  chn_dmc #(
      .NUM_CH(NC),
      .NUM_PORTS(NP)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .s_axi_awid(id_zero),
      .s_axi_awaddr(addr_zero),
      .s_axi_awlen(id_zero),
      .s_axi_awsize({(NP * 3) {1'b0}}),
      .s_axi_awburst({(NP * 2) {1'b0}}),
      .s_axi_awlock(bit_zero),
      .s_axi_awcache({(NP * 4) {1'b0}}),
      .s_axi_awprot({(NP * 3) {1'b0}}),
      .s_axi_awqos({(NP * 4) {1'b0}}),
      .s_axi_awvalid(bit_zero),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata({(NP * 256) {1'b0}}),
      .s_axi_wstrb({(NP * 32) {1'b0}}),
      .s_axi_wlast(bit_zero),
      .s_axi_wvalid(bit_zero),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(bit_zero),
      .s_axi_arid(id_zero),
      .s_axi_araddr(addr_zero),
      .s_axi_arlen(id_zero),
      .s_axi_arsize({(NP * 3) {1'b0}}),
      .s_axi_arburst({(NP * 2) {1'b0}}),
      .s_axi_arlock(bit_zero),
      .s_axi_arcache({(NP * 4) {1'b0}}),
      .s_axi_arprot({(NP * 3) {1'b0}}),
      .s_axi_arqos({(NP * 4) {1'b0}}),
      .s_axi_arvalid(bit_zero),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(bit_zero),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .paddr(16'd0),
      .pwdata(32'd0),
      .pstrb(4'd0),
      .pprot(3'd0),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .dfi_reset_n(dfi_reset_n),
      .dfi_cmd(dfi_cmd),
      .dfi_bg(dfi_bg),
      .dfi_ba(dfi_ba),
      .dfi_row(dfi_row),
      .dfi_col(dfi_col),
      .dfi_bl16(dfi_bl16),
      .dfi_half(dfi_half),
      .dfi_ap(dfi_ap),
      .dfi_ma(dfi_ma),
      .dfi_op(dfi_op),
      .dfi_wrdata(dfi_wrdata),
      .dfi_wrdata_be(dfi_wrdata_be),
      .dfi_wrdata_en(dfi_wrdata_en),
      .dfi_rddata_en(dfi_rddata_en),
      .dfi_rddata({(NC * 2 * 128) {1'b0}}),
      .dfi_rddata_valid({(NC * 2) {1'b0}}),
      .dfi_init_start(dfi_init_start),
      .dfi_init_complete({NC{1'b0}}),
      .dfi_frequency(dfi_frequency),
      .dfi_lp_req(dfi_lp_req),
      .dfi_lp_wakeup(dfi_lp_wakeup),
      .dfi_lp_ack({NC{1'b0}}),
      .dfi_phyupd_req({NC{1'b0}}),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack({NC{1'b0}}),
      .dfi_retrain_req(dfi_retrain_req),
      .dfi_retrain_ack({NC{1'b0}}),
      .dfi_wck_en(dfi_wck_en)
  );

  // Every control output in one word
  wire [NP*5+3+NC*20-1:0] controls = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    pready,
    pslverr,
    irq,
    dfi_reset_n,
    dfi_cmd,
    dfi_wrdata_en,
    dfi_rddata_en,
    dfi_init_start,
    dfi_frequency,
    dfi_lp_req,
    dfi_phyupd_ack,
    dfi_ctrlupd_req,
    dfi_retrain_req,
    dfi_wck_en
  };

  int unknown_cycles = 0;
  int reset_unknown_cycles = 0;

  // Report which outputs are unknown
  task automatic report_unknown(string phase, int cycle);
    $display("[%0t] cycle %0d %s: unknown control outputs", $time, cycle, phase);
    for (int p = 0; p < NP; p++) begin
      if ($isunknown(s_axi_awready[p])) $display("  s_axi_awready[%0d]", p);
      if ($isunknown(s_axi_wready[p])) $display("  s_axi_wready[%0d]", p);
      if ($isunknown(s_axi_arready[p])) $display("  s_axi_arready[%0d]", p);
      if ($isunknown(s_axi_bvalid[p])) $display("  s_axi_bvalid[%0d]", p);
      if ($isunknown(s_axi_rvalid[p])) $display("  s_axi_rvalid[%0d]", p);
    end
    if ($isunknown({pready, pslverr})) $display("  APB pready or pslverr");
    if ($isunknown(irq)) $display("  irq");
    if ($isunknown({dfi_reset_n, dfi_init_start, dfi_frequency})) $display("  DFI init");
    if ($isunknown(dfi_cmd)) $display("  DFI commands");
    if ($isunknown({dfi_wrdata_en, dfi_rddata_en})) $display("  DFI data enables");
    if ($isunknown({dfi_lp_req, dfi_phyupd_ack, dfi_ctrlupd_req, dfi_retrain_req, dfi_wck_en}))
      $display("  DFI handshakes or WCK");
  endtask

  initial begin
    $display("[%0t] reset check: %0d channels, %0d ports, registers start unknown", $time, NC, NP);

    // Check every control output during reset
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        if (reset_unknown_cycles < 5) report_unknown("in reset", cycle);
        reset_unknown_cycles++;
      end
    end
    @(posedge clk);
    #100;
    rst_n   = 1'b1;
    presetn = 1'b1;
    $display("[%0t] resets released", $time);

    // Check every control output from the first cycle after reset
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        if (unknown_cycles < 5) report_unknown("after reset", cycle);
        unknown_cycles++;
      end
    end
    if (reset_unknown_cycles != 0 || unknown_cycles != 0) begin
      $error(
          "reset check: control outputs unknown on %0d of %0d cycles in reset and %0d of %0d after",
          reset_unknown_cycles, RESET_CYCLES, unknown_cycles, CHECK_CYCLES);
    end else begin
      $display("[%0t] reset check: %0d control bits known on all %0d cycles in reset and %0d after",
               $time, $bits(controls), RESET_CYCLES, CHECK_CYCLES);
      $display("PASS gates_reset");
    end
    $finish;
  end

endmodule
