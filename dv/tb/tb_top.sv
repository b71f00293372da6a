// Chinon-DMC top-level testbench

module tb_top #(
    parameter int SMALL = 0,
    parameter int SEED = 1
);

  import chn_tb_pkg::*;

`include "chn_defs.vh"
`include "chn_regs.vh"

  // Build sizes
  localparam int NUM_CH = SMALL ? 1 : 2;
  localparam int NUM_PORTS = SMALL ? 3 : 6;
  localparam int RQ_DEPTH = SMALL ? 32 : 64;
  localparam int WQ_DEPTH = SMALL ? 16 : 32;
  localparam int CAP_RESET = SMALL ? 32 : 16;
  localparam int NP = NUM_PORTS;
  localparam int NC = NUM_CH;

  localparam int CLK_PS = 2500;
  localparam int PCLK_PS = 10000;
  localparam int PCLK_FAST_PS = 5000;
  localparam int INIT_TRESET_SHORT = 50;
  localparam int INIT_TWAIT_SHORT = 80;

  // Clocks and resets
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  logic phy_rst_n = 1'b0;

  // pclk of 100 MHz, and 200 MHz, the fastest allowed, while the profiles are written
  int pclk_half_ps = PCLK_PS / 2;
  always #(CLK_PS / 2) clk = ~clk;
  initial begin
    #1300;
    forever #(pclk_half_ps) pclk = ~pclk;
  end

  // AXI
  wire [NP*8-1:0] s_axi_awid;
  wire [NP*36-1:0] s_axi_awaddr;
  wire [NP*8-1:0] s_axi_awlen;
  wire [NP*3-1:0] s_axi_awsize;
  wire [NP*2-1:0] s_axi_awburst;
  wire [NP-1:0] s_axi_awlock;
  wire [NP*4-1:0] s_axi_awcache;
  wire [NP*3-1:0] s_axi_awprot;
  wire [NP*4-1:0] s_axi_awqos;
  wire [NP-1:0] s_axi_awvalid;
  wire [NP-1:0] s_axi_awready;
  wire [NP*256-1:0] s_axi_wdata;
  wire [NP*32-1:0] s_axi_wstrb;
  wire [NP-1:0] s_axi_wlast;
  wire [NP-1:0] s_axi_wvalid;
  wire [NP-1:0] s_axi_wready;
  wire [NP*8-1:0] s_axi_bid;
  wire [NP*2-1:0] s_axi_bresp;
  wire [NP-1:0] s_axi_bvalid;
  wire [NP-1:0] s_axi_bready;
  wire [NP*8-1:0] s_axi_arid;
  wire [NP*36-1:0] s_axi_araddr;
  wire [NP*8-1:0] s_axi_arlen;
  wire [NP*3-1:0] s_axi_arsize;
  wire [NP*2-1:0] s_axi_arburst;
  wire [NP-1:0] s_axi_arlock;
  wire [NP*4-1:0] s_axi_arcache;
  wire [NP*3-1:0] s_axi_arprot;
  wire [NP*4-1:0] s_axi_arqos;
  wire [NP-1:0] s_axi_arvalid;
  wire [NP-1:0] s_axi_arready;
  wire [NP*8-1:0] s_axi_rid;
  wire [NP*256-1:0] s_axi_rdata;
  wire [NP*2-1:0] s_axi_rresp;
  wire [NP-1:0] s_axi_rlast;
  wire [NP-1:0] s_axi_rvalid;
  wire [NP-1:0] s_axi_rready;

  // APB
  wire psel;
  wire penable;
  wire pwrite;
  wire [15:0] paddr;
  wire [31:0] pwdata;
  wire [3:0] pstrb;
  wire [2:0] pprot;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;

  // DFI
  wire [NC-1:0] dfi_reset_n;
  wire [NC*2*5-1:0] dfi_cmd;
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
  wire [NC*2-1:0] dfi_wrdata_en;
  wire [NC*2-1:0] dfi_rddata_en;
  wire [NC*2*128-1:0] dfi_rddata;
  wire [NC*2-1:0] dfi_rddata_valid;
  wire [NC-1:0] dfi_init_start;
  wire [NC-1:0] dfi_init_complete;
  wire [NC*2-1:0] dfi_frequency;
  wire [NC-1:0] dfi_lp_req;
  wire [NC*4-1:0] dfi_lp_wakeup;
  wire [NC-1:0] dfi_lp_ack;
  wire [NC-1:0] dfi_phyupd_req;
  wire [NC-1:0] dfi_phyupd_ack;
  wire [NC-1:0] dfi_ctrlupd_req;
  wire [NC-1:0] dfi_ctrlupd_ack;
  wire [NC-1:0] dfi_retrain_req;
  wire [NC-1:0] dfi_retrain_ack;
  wire [NC-1:0] dfi_wck_en;

  chn_dmc #(
      .NUM_CH(NUM_CH),
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH),
      .CAP_RESET(CAP_RESET)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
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
      .dfi_rddata(dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_init_start(dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .dfi_frequency(dfi_frequency),
      .dfi_lp_req(dfi_lp_req),
      .dfi_lp_wakeup(dfi_lp_wakeup),
      .dfi_lp_ack(dfi_lp_ack),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_retrain_req(dfi_retrain_req),
      .dfi_retrain_ack(dfi_retrain_ack),
      .dfi_wck_en(dfi_wck_en)
  );

  // AXI masters
  for (genvar p = 0; p < NP; p++) begin : g_port
    chn_axi_bfm #(
        .PORT(p)
    ) u_bfm (
        .clk(clk),
        .rst_n(rst_n),
        .awid(s_axi_awid[p*8+:8]),
        .awaddr(s_axi_awaddr[p*36+:36]),
        .awlen(s_axi_awlen[p*8+:8]),
        .awsize(s_axi_awsize[p*3+:3]),
        .awburst(s_axi_awburst[p*2+:2]),
        .awlock(s_axi_awlock[p]),
        .awcache(s_axi_awcache[p*4+:4]),
        .awprot(s_axi_awprot[p*3+:3]),
        .awqos(s_axi_awqos[p*4+:4]),
        .awvalid(s_axi_awvalid[p]),
        .awready(s_axi_awready[p]),
        .wdata(s_axi_wdata[p*256+:256]),
        .wstrb(s_axi_wstrb[p*32+:32]),
        .wlast(s_axi_wlast[p]),
        .wvalid(s_axi_wvalid[p]),
        .wready(s_axi_wready[p]),
        .bid(s_axi_bid[p*8+:8]),
        .bresp(s_axi_bresp[p*2+:2]),
        .bvalid(s_axi_bvalid[p]),
        .bready(s_axi_bready[p]),
        .arid(s_axi_arid[p*8+:8]),
        .araddr(s_axi_araddr[p*36+:36]),
        .arlen(s_axi_arlen[p*8+:8]),
        .arsize(s_axi_arsize[p*3+:3]),
        .arburst(s_axi_arburst[p*2+:2]),
        .arlock(s_axi_arlock[p]),
        .arcache(s_axi_arcache[p*4+:4]),
        .arprot(s_axi_arprot[p*3+:3]),
        .arqos(s_axi_arqos[p*4+:4]),
        .arvalid(s_axi_arvalid[p]),
        .arready(s_axi_arready[p]),
        .rid(s_axi_rid[p*8+:8]),
        .rdata(s_axi_rdata[p*256+:256]),
        .rresp(s_axi_rresp[p*2+:2]),
        .rlast(s_axi_rlast[p]),
        .rvalid(s_axi_rvalid[p]),
        .rready(s_axi_rready[p])
    );
  end

  // APB master
  chn_apb_bfm u_apb (
      .pclk(pclk),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr)
  );

  // PHY and device per channel
  for (genvar c = 0; c < NC; c++) begin : g_ch
    chn_phy_model #(
        .CH(c),
        .SEED(SEED + c),
        .START_INIT(1'b0)
    ) u_phy (
        .clk(clk),
        .rst_n(rst_n),
        .dfi_reset_n(dfi_reset_n[c]),
        .dfi_cmd(dfi_cmd[c*10+:10]),
        .dfi_bg(dfi_bg[c*4+:4]),
        .dfi_ba(dfi_ba[c*4+:4]),
        .dfi_row(dfi_row[c*36+:36]),
        .dfi_col(dfi_col[c*12+:12]),
        .dfi_bl16(dfi_bl16[c*2+:2]),
        .dfi_half(dfi_half[c*2+:2]),
        .dfi_ap(dfi_ap[c*2+:2]),
        .dfi_ma(dfi_ma[c*16+:16]),
        .dfi_op(dfi_op[c*16+:16]),
        .dfi_wrdata(dfi_wrdata[c*256+:256]),
        .dfi_wrdata_be(dfi_wrdata_be[c*32+:32]),
        .dfi_wrdata_en(dfi_wrdata_en[c*2+:2]),
        .dfi_rddata_en(dfi_rddata_en[c*2+:2]),
        .dfi_rddata(dfi_rddata[c*256+:256]),
        .dfi_rddata_valid(dfi_rddata_valid[c*2+:2]),
        .dfi_init_start(dfi_init_start[c]),
        .dfi_init_complete(dfi_init_complete[c]),
        .dfi_frequency(dfi_frequency[c*2+:2]),
        .dfi_lp_req(dfi_lp_req[c]),
        .dfi_lp_wakeup(dfi_lp_wakeup[c*4+:4]),
        .dfi_lp_ack(dfi_lp_ack[c]),
        .dfi_phyupd_req(dfi_phyupd_req[c]),
        .dfi_phyupd_ack(dfi_phyupd_ack[c]),
        .dfi_ctrlupd_req(dfi_ctrlupd_req[c]),
        .dfi_ctrlupd_ack(dfi_ctrlupd_ack[c]),
        .dfi_retrain_req(dfi_retrain_req[c]),
        .dfi_retrain_ack(dfi_retrain_ack[c]),
        .dfi_wck_en(dfi_wck_en[c])
    );
  end

  // Cycle count and watchdog
  longint cycle = 0;
  longint max_cycles = 2_000_000;
  string test_name = "smoke";
  int seed = SEED;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) begin
      report_error($sformatf("watchdog: %0d cycles without the test finishing", max_cycles));
      finish_test();
    end
  end

  // DFI monitor: data-bus slots, commands of interest and handshakes per channel
  bit util_on = 0;
  bit rw_feed_on = 0;
  longint util_cycles = 0;
  longint util_busy[NC];
  longint t_last_data[NC];
  longint t_init_zq[NC];
  longint t_last_cmd[NC];
  longint t_freq_start[NC];
  longint t_data_before[NC];
  longint t_sre[NC];
  longint t_fsp_mrw[NC];
  longint t_srx[NC];
  longint t_zq_after[NC];
  longint t_relock_done[NC];
  longint t_hs_end[NC];
  longint t_first_after[NC];
  int switch_zq_seen[NC];
  int ref_count[NC];
  int rfm_count[NC];
  longint t_irq_rise = -1;
  bit irq_q = 0;
  bit init_done_seen = 0;

  function automatic int popcount2(logic [1:0] v);
    return int'(v[0] === 1'b1) + int'(v[1] === 1'b1);
  endfunction

  initial begin
    for (int c = 0; c < NC; c++) begin
      util_busy[c] = 0;
      t_last_data[c] = -1;
      t_init_zq[c] = -1;
      t_last_cmd[c] = -1;
      t_freq_start[c] = -1;
      t_relock_done[c] = -1;
      t_hs_end[c] = -1;
      t_first_after[c] = -1;
      t_sre[c] = -1;
      t_fsp_mrw[c] = -1;
      t_srx[c] = -1;
      t_zq_after[c] = -1;
      switch_zq_seen[c] = 0;
      ref_count[c] = 0;
      rfm_count[c] = 0;
    end
  end

  logic [NC-1:0] init_start_q = '0;
  logic [NC-1:0] init_complete_q = '0;

  always @(posedge clk) begin
    if (irq === 1'b1 && !irq_q) t_irq_rise = $time;
    irq_q <= (irq === 1'b1);
    if (util_on) util_cycles++;
    for (int c = 0; c < NC; c++) begin
      automatic int busy = popcount2(dfi_rddata_en[c*2+:2]) + popcount2(dfi_wrdata_en[c*2+:2]);
      if (util_on) util_busy[c] += busy;
      if (busy > 0) t_last_data[c] = $time;
      for (int ph = 0; ph < 2; ph++) begin
        automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
        if (cmd !== CHN_CMD_NOP && !$isunknown(cmd)) begin
          t_last_cmd[c] = $time;
          if (cmd == CHN_CMD_ZQLATCH && !init_done_seen) t_init_zq[c] = $time;
          if (cmd == CHN_CMD_REFAB || cmd == CHN_CMD_REFPB) ref_count[c]++;
          if (cmd == CHN_CMD_RFMPB) rfm_count[c]++;
          if (cmd == CHN_CMD_SRE) t_sre[c] = $time;
          if (cmd == CHN_CMD_MRW && dfi_ma[(c*2+ph)*8+:8] == CHN_MR_FSP) t_fsp_mrw[c] = $time;
          if (t_relock_done[c] >= 0 && cmd == CHN_CMD_SRX) t_srx[c] = $time;
          if (t_relock_done[c] >= 0 && cmd == CHN_CMD_ZQLATCH && !switch_zq_seen[c]) t_zq_after[c] = $time;
          if (t_relock_done[c] >= 0 && cmd == CHN_CMD_ZQLATCH) switch_zq_seen[c] = 1;
          if (t_relock_done[c] >= 0 && switch_zq_seen[c] && t_first_after[c] < 0 &&
              (cmd == CHN_CMD_ACT || cmd == CHN_CMD_RD || cmd == CHN_CMD_WR || cmd == CHN_CMD_PRE))
            t_first_after[c] = $time;
        end
      end
      if (dfi_init_start[c] === 1'b1 && !init_start_q[c] && init_done_seen) begin
        t_freq_start[c] = $time;
        t_data_before[c] = t_last_data[c];
        t_relock_done[c] = -1;
        t_first_after[c] = -1;
        switch_zq_seen[c] = 0;
      end
      if (dfi_init_complete[c] === 1'b1 && !init_complete_q[c] && t_freq_start[c] >= 0 &&
          t_relock_done[c] < 0)
        t_relock_done[c] = $time;
      if (dfi_init_start[c] !== 1'b1 && init_start_q[c] && t_relock_done[c] >= 0) t_hs_end[c] = $time;
      init_start_q[c] <= (dfi_init_start[c] === 1'b1);
      init_complete_q[c] <= (dfi_init_complete[c] === 1'b1);
    end
  end

  // Optional command trace for failure reports
  bit dfi_trace = 0;
  logic [NC-1:0] trace_init_start_q = '0;
  logic [NC-1:0] trace_init_complete_q = '0;

  always @(posedge clk) begin
    if (dfi_trace) begin
      for (int c = 0; c < NC; c++) begin
        for (int ph = 0; ph < 2; ph++) begin
          automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
          if (cmd !== CHN_CMD_NOP)
            $display("DFI [%0t] ch%0d ph%0d %s bg %0d ba %0d row 0x%0h col %0d bl16 %b half %b ap %b ma %0d op 0x%02h",
                     $time, c, ph, chn_dv_pkg::cmd_name(cmd), dfi_bg[(c*2+ph)*2+:2],
                     dfi_ba[(c*2+ph)*2+:2], dfi_row[(c*2+ph)*18+:18], dfi_col[(c*2+ph)*6+:6],
                     dfi_bl16[c*2+ph], dfi_half[c*2+ph], dfi_ap[c*2+ph], dfi_ma[(c*2+ph)*8+:8],
                     dfi_op[(c*2+ph)*8+:8]);
        end
        if (dfi_init_start[c] !== trace_init_start_q[c] || dfi_init_complete[c] !== trace_init_complete_q[c])
          $display("DFI [%0t] ch%0d init_start %b init_complete %b frequency %0d reset_n %b", $time, c,
                   dfi_init_start[c], dfi_init_complete[c], dfi_frequency[c*2+:2], dfi_reset_n[c]);
        trace_init_start_q[c] <= dfi_init_start[c];
        trace_init_complete_q[c] <= dfi_init_complete[c];
      end
    end
  end

  // Ready watch during a switch: a port below its cap must not be held off
  localparam int STALL_ALLOWANCE = 8;
  bit sw_watch = 0;
  bit sw_window = 0;
  bit sw_window_done = 0;
  int sw_rd_lines[NP];
  int sw_wr_lines[NP];
  int sw_rd_total;
  int sw_wr_total;
  int sw_ar_stall[NP];
  int sw_aw_stall[NP];
  int sw_cap_rd = CAP_RESET > RQ_DEPTH ? RQ_DEPTH : CAP_RESET;
  int sw_cap_wr = CAP_RESET > WQ_DEPTH ? WQ_DEPTH : CAP_RESET;
  int sw_flags = 0;

  function automatic int burst_lines(logic [7:0] len, logic [2:0] size);
    return ((int'(len) + 1) << size) / 64 + 1;
  endfunction

  task automatic sw_watch_start();
    // Bursts accepted before the request may still be admitted after arming, so they count too
    sw_rd_total = 0;
    sw_wr_total = 0;
    for (int p = 0; p < NP; p++) begin
      sw_rd_lines[p] = 0;
      sw_wr_lines[p] = 0;
      foreach (ports[p].r_wait[i]) sw_rd_lines[p] += burst_lines(ports[p].r_wait[i].len, ports[p].r_wait[i].size);
      foreach (ports[p].b_wait[i]) sw_wr_lines[p] += burst_lines(ports[p].b_wait[i].len, ports[p].b_wait[i].size);
      sw_rd_total += sw_rd_lines[p];
      sw_wr_total += sw_wr_lines[p];
      sw_ar_stall[p] = 0;
      sw_aw_stall[p] = 0;
    end
    sw_window = 0;
    sw_window_done = 0;
    sw_watch = 1;
  endtask

  // The check runs from self-refresh entry to the first command after the swap, when every new
  // request must go to the shadow copies
  always @(posedge clk) begin
    if (sw_watch && !sw_window && !sw_window_done && (dfi_cmd[4:0] == CHN_CMD_SRE || dfi_cmd[9:5] == CHN_CMD_SRE))
      sw_window = 1;
    if (sw_window && t_first_after[0] >= 0) begin
      sw_window = 0;
      sw_window_done = 1;
    end
    if (sw_watch && rst_n) begin
      for (int p = 0; p < NP; p++) begin
        if (s_axi_arvalid[p] && s_axi_arready[p]) begin
          sw_rd_lines[p] += burst_lines(s_axi_arlen[p*8+:8], s_axi_arsize[p*3+:3]);
          sw_rd_total += burst_lines(s_axi_arlen[p*8+:8], s_axi_arsize[p*3+:3]);
        end
        if (s_axi_awvalid[p] && s_axi_awready[p]) begin
          sw_wr_lines[p] += burst_lines(s_axi_awlen[p*8+:8], s_axi_awsize[p*3+:3]);
          sw_wr_total += burst_lines(s_axi_awlen[p*8+:8], s_axi_awsize[p*3+:3]);
        end
        sw_ar_stall[p] = (sw_window && s_axi_arvalid[p] && !s_axi_arready[p]) ? sw_ar_stall[p] + 1 : 0;
        sw_aw_stall[p] = (sw_window && s_axi_awvalid[p] && !s_axi_awready[p]) ? sw_aw_stall[p] + 1 : 0;
        if (sw_ar_stall[p] == STALL_ALLOWANCE + 1 && sw_rd_lines[p] < sw_cap_rd && sw_rd_total < RQ_DEPTH) begin
          sw_flags++;
          report_error($sformatf("switch: port %0d AR held off %0d cycles with only %0d of its lines (cap %0d) and %0d lines in all open at the request or accepted since",
                                 p, STALL_ALLOWANCE + 1, sw_rd_lines[p], sw_cap_rd, sw_rd_total));
        end
        if (sw_aw_stall[p] == STALL_ALLOWANCE + 1 && sw_wr_lines[p] < sw_cap_wr && sw_wr_total < WQ_DEPTH) begin
          sw_flags++;
          report_error($sformatf("switch: port %0d AW held off %0d cycles with only %0d of its lines (cap %0d) and %0d lines in all open at the request or accepted since",
                                 p, STALL_ALLOWANCE + 1, sw_wr_lines[p], sw_cap_wr, sw_wr_total));
        end
      end
    end
  end

  // Optional trace of port 0 handshakes
  bit port_trace = 0;
  always @(posedge clk) begin
    if (port_trace)
      $display("PORT0 [%0t] awv %b awr %b wv %b wr %b arv %b arr %b bv %b br %b rv %b rr %b", $time,
               s_axi_awvalid[0], s_axi_awready[0], s_axi_wvalid[0], s_axi_wready[0], s_axi_arvalid[0],
               s_axi_arready[0], s_axi_bvalid[0], s_axi_bready[0], s_axi_rvalid[0], s_axi_rready[0]);
  end

  // Power-state residency from the DFI commands, and the scheduler clock enable
  bit lp_on = 0;
  longint lp_cycles = 0;
  longint lp_low[NC];
  longint lp_low_total[NC];
  longint lp_gate_off[NC];
  int lp_state[NC];
  int lp_entries[NC];
  int lp_entries_total[NC];
  int lp_reads[NC];
  logic [NC-1:0] sched_clk_en;

  // The enable of the scheduler's clock gate is internal to the command queue, so it is read
  // by name. A synthesized netlist has no such name, and its tests measure no clock gating.
  for (genvar c = 0; c < NC; c++) begin : g_clk_en
`ifdef CHN_GATE_LEVEL
    assign sched_clk_en[c] = 1'b1;
`else
    assign sched_clk_en[c] = u_dut.g_ch[c].u_channel.u_cmdq.sched_en;
`endif
  end

  initial begin
    for (int c = 0; c < NC; c++) begin
      lp_low[c] = 0;
      lp_low_total[c] = 0;
      lp_gate_off[c] = 0;
      lp_state[c] = CHN_PST_ACTIVE;
      lp_entries[c] = 0;
      lp_entries_total[c] = 0;
      lp_reads[c] = 0;
    end
  end

  // A state counts from the cycle after its entry command up to its exit command
  always @(posedge clk) begin
    if (lp_on) lp_cycles++;
    for (int c = 0; c < NC; c++) begin
      if (!rst_n) lp_state[c] = CHN_PST_ACTIVE;
      if (lp_state[c] != CHN_PST_ACTIVE) begin
        lp_low_total[c]++;
        if (lp_on) lp_low[c]++;
      end
      if (lp_on && sched_clk_en[c] !== 1'b1) lp_gate_off[c]++;
      for (int ph = 0; ph < 2; ph++) begin
        automatic logic [4:0] cmd = dfi_cmd[(c*2+ph)*5+:5];
        if (cmd == CHN_CMD_PDE || cmd == CHN_CMD_SRE) begin
          lp_entries_total[c]++;
          if (lp_on) lp_entries[c]++;
        end
        if (cmd == CHN_CMD_RD && lp_on) lp_reads[c]++;
        case (cmd)
          CHN_CMD_PDE: lp_state[c] = (lp_state[c] == CHN_PST_SR) ? CHN_PST_SRPD : CHN_PST_PD;
          CHN_CMD_PDX: lp_state[c] = (lp_state[c] == CHN_PST_SRPD) ? CHN_PST_SR : CHN_PST_ACTIVE;
          CHN_CMD_SRE: lp_state[c] = CHN_PST_SR;
          CHN_CMD_SRX: lp_state[c] = CHN_PST_ACTIVE;
          CHN_CMD_DSE: lp_state[c] = CHN_PST_DS;
          CHN_CMD_DSX: lp_state[c] = CHN_PST_SR;
          default: ;
        endcase
      end
    end
  end

  // First WR to one bank and column of one channel after the watch is armed
  bit wr_watch = 0;
  int wr_watch_ch;
  int wr_watch_bg;
  int wr_watch_ba;
  int wr_watch_col;
  longint wr_watch_time = -1;

  always @(posedge clk) begin
    if (wr_watch && wr_watch_time < 0) begin
      for (int ph = 0; ph < 2; ph++) begin
        automatic int slice = wr_watch_ch * 2 + ph;
        if (dfi_cmd[slice*5+:5] == CHN_CMD_WR && int'(dfi_bg[slice*2+:2]) == wr_watch_bg &&
            int'(dfi_ba[slice*2+:2]) == wr_watch_ba && int'(dfi_col[slice*6+:6]) == wr_watch_col &&
            wr_watch_time < 0)
          wr_watch_time = $time;
      end
    end
  end

  // Outputs must be known and idle while the clk domain is in reset
  logic rst_q = 1'b0;
  always @(posedge clk) begin
    rst_q <= rst_n;
    if (!rst_n && !rst_q && phy_rst_n) begin
      if (s_axi_awready !== '0 || s_axi_arready !== '0 || s_axi_bvalid !== '0 ||
          s_axi_rvalid !== '0)
        report_error($sformatf("AXI ready or valid not low during clk reset: awready %b arready %b bvalid %b rvalid %b",
                               s_axi_awready, s_axi_arready, s_axi_bvalid, s_axi_rvalid));
      if (dfi_cmd !== '0 || dfi_wrdata_en !== '0 || dfi_rddata_en !== '0 || dfi_reset_n !== '0)
        report_error($sformatf("DFI not idle during clk reset: cmd %h wrdata_en %b rddata_en %b reset_n %b",
                               dfi_cmd, dfi_wrdata_en, dfi_rddata_en, dfi_reset_n));
    end
  end

  // Register addresses
  function automatic bit [15:0] port_reg(int p, bit [15:0] offset);
    return CHN_REG_PORT_BASE + 16'(p) * CHN_REG_PORT_STRIDE + offset;
  endfunction

  function automatic bit [15:0] prof_reg(int n, bit [15:0] offset);
    return CHN_REG_PROF_BASE + 16'(n) * CHN_REG_PROF_STRIDE + offset;
  endfunction

  function automatic bit [15:0] cnt_port_reg(int p, bit [15:0] offset);
    return CHN_REG_CNT_PORT_BASE + 16'(p) * CHN_REG_CNT_PORT_STRIDE + offset;
  endfunction

  // End of every test
  function automatic int model_errors();
    int n = g_ch[0].u_phy.error_count();
    if (NC > 1) n += g_ch[NC-1].u_phy.error_count();
    return n;
  endfunction

  task automatic finish_test();
    int device_errors = model_errors();
    watch_summary();
    if (device_errors > 0) report_error($sformatf("PHY and device models reported %0d errors", device_errors));
    $display("%s", mem.summary());
    for (int c = 0; c < NC; c++)
      $display("channel %0d: %0d refresh commands, %0d RFM commands", c, ref_count[c], rfm_count[c]);
    if (errors == 0) begin
      $display("PASS %s (cycle %0d)", test_name, cycle);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors (cycle %0d)", test_name, errors, cycle);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every port is idle, with a bound
  task automatic wait_idle(int limit = 200000, string what = "traffic");
    int waited = 0;
    while (!all_idle(NP) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_idle(NP)) begin
      for (int p = 0; p < NP; p++)
        if (!ports[p].idle())
          report_error($sformatf("%s: port %0d still has %0d bursts open after %0d cycles (%0d AW, %0d W, %0d AR queued, %0d B and %0d R awaited)",
                                 what, p, ports[p].issued - ports[p].finished, limit,
                                 ports[p].aw_q.size(), ports[p].w_q.size(), ports[p].ar_q.size(),
                                 ports[p].b_wait.size(), ports[p].r_wait.size()));
      finish_test();
    end
  endtask

  task automatic set_traffic_knobs(int gap, int ready, int outstanding);
    for (int p = 0; p < NP; p++) begin
      ports[p].addr_gap_max = gap;
      ports[p].ready_pct = ready;
      ports[p].max_outstanding = outstanding;
    end
  endtask

  // Program the rate profiles from the test timing sets
  task automatic program_profiles();
    chn_dv_pkg::ensure_sets();
    pclk_half_ps = PCLK_FAST_PS / 2;
    for (int n = 0; n < CHN_NUM_PROFILES; n++) begin
      for (int i = 0; i < CHN_TP_NUM; i++)
        u_apb.wr(prof_reg(n, CHN_REG_PROF_TP + 16'(4 * i)), 32'(chn_dv_pkg::tset[n][i]));
      for (int k = 0; k < CHN_MR_ENTRIES; k++)
        u_apb.wr(prof_reg(n, CHN_REG_PROF_MR + 16'(4 * k)), 32'(chn_dv_pkg::prof_mr[n][k]));
      u_apb.wr(prof_reg(n, CHN_REG_PROF_CTRL), 32'h1);
    end
    pclk_half_ps = PCLK_PS / 2;
  endtask

  // Settings of refresh, power and the scheduler
  task automatic program_settings(bit per_bank = 1, bit mr4 = 1, bit rfm = 0, bit power = 0);
    // The interval is between refresh commands, so per-bank refresh needs one sixteenth of it
    u_apb.wr(CHN_REG_REF_INTERVAL, 32'(per_bank ? chn_dv_pkg::REF_INTERVAL_CYCLES / 16 :
                                                  chn_dv_pkg::REF_INTERVAL_CYCLES));
    u_apb.wr(CHN_REG_REF_LIMITS, 32'(chn_dv_pkg::REF_DEBT_LIMIT | (chn_dv_pkg::REF_CREDIT << 8)));
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(chn_dv_pkg::MR4_INTERVAL_CYCLES));
    u_apb.wr(CHN_REG_RFM_RAA, 32'(chn_dv_pkg::RAA_IMT | (chn_dv_pkg::RAA_MMT << 8) |
                                  (chn_dv_pkg::RAA_DEC_REF << 16) | (chn_dv_pkg::RAA_DEC_RFM << 24)));
    u_apb.wr(CHN_REG_REF_CTRL, {28'h0, rfm, mr4, per_bank, 1'b1});
    u_apb.wr(CHN_REG_SCHED_WMARK, 32'(chn_dv_pkg::WR_HIGH | (chn_dv_pkg::WR_LOW << 8)));
    u_apb.wr(CHN_REG_SCHED_BATCH, 32'(chn_dv_pkg::RD_BATCH_MIN | (chn_dv_pkg::RD_BATCH_MAX << 8) |
                                      (chn_dv_pkg::WR_BATCH_MIN << 16) |
                                      (chn_dv_pkg::WR_BATCH_MAX << 24)));
    u_apb.wr(CHN_REG_SCHED_STARVE, 32'(chn_dv_pkg::STARVE_AGE));
    u_apb.wr(CHN_REG_SCHED_POLICY, 32'h3);
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'(chn_dv_pkg::PD_IDLE));
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'(chn_dv_pkg::SR_IDLE));
    u_apb.wr(CHN_REG_PWR_SRPD_IDLE, 32'(chn_dv_pkg::SRPD_IDLE));
    u_apb.wr(CHN_REG_PWR_DS_IDLE, 32'(chn_dv_pkg::DS_IDLE));
    u_apb.wr(CHN_REG_PWR_WCK_IDLE, 32'(chn_dv_pkg::WCK_IDLE));
    u_apb.wr(CHN_REG_PWR_CTRL, power ? 32'h1F : 32'h0);
    u_apb.wr(CHN_REG_PHY_OSC_THRESH, 32'(chn_dv_pkg::OSC_THRESH));
    u_apb.wr(CHN_REG_PHY_OSC_RUNTIME, 32'(chn_dv_pkg::OSC_RUNTIME));
    u_apb.wr(CHN_REG_HS_TIMEOUT, 32'(chn_dv_pkg::HS_TIMEOUT_CYCLES));
    u_apb.wr(CHN_REG_INT_ENABLE, 32'h1F);
  endtask

  // Poll STATUS until INIT_DONE
  task automatic wait_init_done(int limit_us = 400);
    bit [31:0] status;
    longint t_start = $time;
    forever begin
      u_apb.rd(CHN_REG_STATUS, status);
      if (status[CHN_ST_INIT_DONE]) break;
      if ($time - t_start > longint'(limit_us) * 1_000_000) begin
        report_error($sformatf("INIT_DONE not set %0d us after INIT_START (STATUS 0x%08h)", limit_us,
                               status));
        finish_test();
      end
      repeat (20) @(posedge pclk);
    end
    init_done_seen = 1;
    $display("[%0t] initialization done (STATUS 0x%08h)", $time, status);
  endtask

  // Shorten the DRAM reset and wait times, which no top-level check measures, unless the test
  // runs initialization itself with +REAL_INIT
  task automatic start_init();
    if (!$test$plusargs("REAL_INIT")) begin
      u_apb.wr(CHN_REG_INIT_TRESET, 32'(INIT_TRESET_SHORT));
      u_apb.wr(CHN_REG_INIT_TWAIT, 32'(INIT_TWAIT_SHORT));
    end
    init_done_seen = 0;
    t_irq_rise = -1;
    u_apb.wr(CHN_REG_CTRL, 32'h1);
  endtask

  // One-to-one map for one channel: bank bits from line address bits 0 to 3, column from bit 4
  task automatic program_map();
    if (NC == 1) begin
      u_apb.wr(CHN_REG_MAP_CH_MASK, 32'h0);
      u_apb.wr(CHN_REG_MAP_BG0_MASK, 32'h1);
      u_apb.wr(CHN_REG_MAP_BG1_MASK, 32'h2);
      u_apb.wr(CHN_REG_MAP_BA0_MASK, 32'h4);
      u_apb.wr(CHN_REG_MAP_BA1_MASK, 32'h8);
      u_apb.wr(CHN_REG_MAP_POS, 32'h0A04);
    end
  endtask

  task automatic bring_up(bit per_bank = 1, bit mr4 = 1, bit rfm = 0, bit power = 0);
    $display("[%0t] bring-up: profiles, map, settings, INIT_START", $time);
    program_profiles();
    program_map();
    program_settings(per_bank, mr4, rfm, power);
    start_init();
    wait_init_done();
  endtask

  // Release the clk reset between edges, so that the next falling edge drives the first cycle
  task automatic release_clk_reset();
    @(posedge clk);
    #(CLK_PS / 4);
    rst_n = 1'b1;
  endtask

  task automatic power_on_reset();
    rst_n = 1'b0;
    presetn = 1'b0;
    phy_rst_n = 1'b0;
    repeat (10) @(posedge clk);
    phy_rst_n = 1'b1;
    @(posedge pclk);
    #(PCLK_PS / 4);
    presetn = 1'b1;
    release_clk_reset();
    // Let the reset release cross to the APB side before the first access
    repeat (32) @(posedge clk);
  endtask

  // Random traffic generators
  function automatic bit [35:0] region_base(int p);
    return 36'h0100_0000 + 36'(p) * 36'h0010_0000;
  endfunction

  // A legal good burst inside [base, base + span)
  function automatic chn_axi_txn rand_burst(bit is_write, int p, bit [35:0] base, int span,
                                           bit narrow, bit wrap_fixed, int max_len = 15,
                                           int ids = 4);
    bit [1:0] burst = BURST_INCR;
    bit [2:0] size = 3'd5;
    bit [7:0] len;
    bit [35:0] addr;
    int kind = $urandom_range(0, 9);
    if (wrap_fixed && kind == 0) burst = BURST_FIXED;
    if (wrap_fixed && kind inside {1, 2}) burst = BURST_WRAP;
    if (narrow && $urandom_range(0, 2) == 0) size = 3'($urandom_range(0, 4));
    if (burst == BURST_WRAP) begin
      len = 8'((2 << $urandom_range(0, 3)) - 1);
      addr = base + 36'($urandom_range(0, span - 1));
      addr = (addr >> size) << size;
    end else begin
      len = 8'($urandom_range(0, burst == BURST_FIXED ? 15 : max_len));
      addr = base + 36'($urandom_range(0, span - 1));
      if (!narrow || $urandom_range(0, 1) == 0) addr = (addr >> size) << size;
      if (burst == BURST_INCR) begin
        longint unsigned last = addr + (longint'(len) + 1) * (64'd1 << size);
        if ((addr >> 12) != ((last - 1) >> 12)) addr = ((last - 1) >> 12 << 12) - ((longint'(len) + 1) << size);
        if (addr < base) addr = base;
      end
    end
    return make_txn(is_write, p, 8'($urandom_range(0, ids - 1)), addr, len, size, burst, !narrow);
  endfunction

  // Post a mixed random workload on every port
  task automatic random_traffic(int per_port, int write_pct, bit narrow, bit wrap_fixed,
                                int span = 65536, bit shared = 0, int max_len = 15);
    for (int p = 0; p < NP; p++) begin
      for (int i = 0; i < per_port; i++) begin
        bit is_write = ($urandom_range(0, 99) < write_pct);
        bit [35:0] base = shared ? region_base(0) : region_base(p);
        chn_axi_txn t = rand_burst(is_write, p, base, span, narrow, wrap_fixed, max_len);
        if (mem.expected_resp(t) != RESP_OKAY) begin
          report_error($sformatf("generator made an error burst: %s", t.describe()));
        end
        post(t);
      end
    end
  endtask

  // Fill a region with full-line writes from one port
  task automatic fill_region(int p, bit [35:0] base, int bytes);
    for (int a = 0; a < bytes; a += 512) post(make_txn(1, p, 8'(p), base + 36'(a), 8'd15, 3'd5, BURST_INCR));
  endtask

  // Tests

  task automatic test_smoke();
    chn_axi_txn t;
    bit [35:0] addr[$];
    $display("[%0t] smoke: single-line writes and reads on port 0, channel 0 only", $time);
    bring_up();
    set_traffic_knobs(0, 100, 8);
    // Line address bit 2 selects the channel at the reset map
    for (int i = 0; i < 16; i++) addr.push_back(36'h0001_0000 + 36'(i / 4) * 36'h200 + 36'(i % 4) * 36'h40);
    foreach (addr[i]) post(make_txn(1, 0, 8'(i % 2), addr[i], 8'd1, 3'd5, BURST_INCR));
    wait_idle(20000, "smoke writes");
    $display("[%0t] smoke: %0d writes done", $time, addr.size());
    foreach (addr[i]) post(make_txn(0, 0, 8'(i % 3), addr[i], 8'd1, 3'd5, BURST_INCR));
    wait_idle(20000, "smoke reads");
    $display("[%0t] smoke: %0d reads done", $time, addr.size());

    // Longer bursts, then read them back in other shapes
    post(make_txn(1, 0, 8'h10, 36'h0002_0000, 8'd7, 3'd5, BURST_INCR));
    post(make_txn(1, 0, 8'h10, 36'h0002_0100, 8'd3, 3'd5, BURST_INCR));
    wait_idle(20000, "smoke bursts");
    post(make_txn(0, 0, 8'h11, 36'h0002_0000, 8'd7, 3'd5, BURST_INCR));
    post(make_txn(0, 0, 8'h11, 36'h0002_0040, 8'd15, 3'd4, BURST_INCR));
    post(make_txn(0, 0, 8'h12, 36'h0002_0100, 8'd1, 3'd5, BURST_INCR));
    wait_idle(20000, "smoke read-back");
  endtask

  task automatic test_all_ports();
    $display("[%0t] all_ports: %0d ports, random full-width bursts on every channel", $time, NP);
    bring_up();
    set_traffic_knobs(3, 80, 16);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 16384);
    wait_idle(400000, "fill");
    $display("[%0t] all_ports: regions filled", $time);
    random_traffic(120, 40, 0, 0, 16384);
    wait_idle(800000, "mixed traffic");
    $display("[%0t] all_ports: mixed traffic done", $time);
    for (int p = 0; p < NP; p++)
      for (int a = 0; a < 16384; a += 512)
        post(make_txn(0, (p + 1) % NP, 8'h20, region_base(p) + 36'(a), 8'd15, 3'd5, BURST_INCR));
    wait_idle(400000, "read-back");
    $display("[%0t] all_ports: read-back from other ports done", $time);
  endtask

  task automatic test_bursts();
    $display("[%0t] bursts: narrow, unaligned, WRAP and FIXED with random strobes", $time);
    bring_up();
    set_traffic_knobs(2, 90, 8);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 8192);
    wait_idle(200000, "fill");
    for (int round = 0; round < 3; round++) begin
      random_traffic(60, 100, 1, 1, 8192, 0, 31);
      wait_idle(400000, "narrow writes");
      random_traffic(60, 0, 1, 1, 8192, 0, 31);
      wait_idle(400000, "narrow reads");
      $display("[%0t] bursts: round %0d done", $time, round);
    end

    // Each WRAP length and every size once, on port 0
    for (int s = 0; s <= 5; s++) begin
      for (int l = 0; l < 4; l++) begin
        bit [7:0] len = 8'((2 << l) - 1);
        bit [35:0] a = region_base(0) + 36'h800 + 36'((s * 4 + l) * 8 << s);
        post(make_txn(1, 0, 8'h30, a, len, 3'(s), BURST_WRAP, 0));
        post(make_txn(0, 0, 8'h31, a, len, 3'(s), BURST_WRAP));
      end
      post(make_txn(1, 0, 8'h32, region_base(0) + 36'h1003 + 36'(s), 8'd9, 3'(s), BURST_FIXED, 0));
      post(make_txn(0, 0, 8'h33, region_base(0) + 36'h1003 + 36'(s), 8'd9, 3'(s), BURST_FIXED));
    end
    wait_idle(200000, "wrap and fixed");

    // Exclusive accesses are done as normal accesses with OKAY
    for (int i = 0; i < 4; i++) begin
      chn_axi_txn t = make_txn(1, 0, 8'h34, region_base(0) + 36'h1800 + 36'(i * 64), 8'd1, 3'd5, BURST_INCR);
      t.lock = 1;
      post(t);
      t = make_txn(0, 0, 8'h35, region_base(0) + 36'h1800 + 36'(i * 64), 8'd1, 3'd5, BURST_INCR);
      t.lock = 1;
      post(t);
    end
    wait_idle(50000, "exclusive accesses");
    random_traffic(40, 0, 0, 0, 8192);
    wait_idle(200000, "full read-back");
  endtask

  task automatic test_same_line();
    chn_axi_txn finals[$];
    $display("[%0t] same_line: every port writes and reads the same lines", $time);
    bring_up();
    set_traffic_knobs(2, 90, 8);
    for (int round = 0; round < 20; round++) begin
      for (int p = 0; p < NP; p++) begin
        for (int i = 0; i < 4; i++) begin
          bit [35:0] a = region_base(0) + 36'($urandom_range(0, 1) * 64);
          chn_axi_txn t;
          if ($urandom_range(0, 1)) t = make_txn(1, p, 8'(i % 2), a + 36'($urandom_range(0, 15) * 4), 8'd0, 3'd2, BURST_INCR, 0);
          else if ($urandom_range(0, 1)) t = make_txn(1, p, 8'(i % 2), a, 8'd1, 3'd5, BURST_INCR, 0);
          else t = make_txn(0, p, 8'(i % 2), a, 8'd1, 3'd5, BURST_INCR);
          post(t);
        end
      end
      wait_cycles($urandom_range(0, 40));
    end
    wait_idle(200000, "same-line traffic");

    // After quiescence every port must read one value
    for (int p = 0; p < NP; p++) ports[p].keep_completed = 1;
    for (int p = 0; p < NP; p++) begin
      ports[p].completed.delete();
      post(make_txn(0, p, 8'h5, region_base(0), 8'd3, 3'd5, BURST_INCR));
    end
    wait_idle(50000, "final reads");
    for (int p = 1; p < NP; p++) begin
      if (ports[p].completed.size() == 1 && ports[0].completed.size() == 1) begin
        for (int n = 0; n < 4; n++)
          if (ports[p].completed[0].rdata[n] !== ports[0].completed[0].rdata[n])
            report_error($sformatf("same_line: port %0d and port 0 read different data for beat %0d after quiescence", p, n));
      end else begin
        report_error("same_line: final read missing");
      end
    end
    for (int p = 0; p < NP; p++) ports[p].keep_completed = 0;
  endtask

  task automatic test_backpressure();
    $display("[%0t] backpressure: R and B ready held low and toggled", $time);
    bring_up();
    set_traffic_knobs(1, 15, 24);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 8192);
    wait_idle(600000, "fill under B backpressure");
    random_traffic(60, 40, 0, 0, 8192, 0, 63);
    wait_cycles(500);

    // Hold R and B completely for a while
    for (int p = 0; p < NP; p++) begin
      ports[p].hold_b = 1;
      ports[p].hold_r = 1;
    end
    $display("[%0t] backpressure: R and B held for 3000 cycles", $time);
    wait_cycles(3000);
    for (int p = 0; p < NP; p++) begin
      ports[p].hold_b = 0;
      ports[p].hold_r = 0;
    end
    wait_idle(800000, "traffic after hold");
    set_traffic_knobs(0, 5, 32);
    random_traffic(40, 0, 0, 0, 8192, 0, 63);
    wait_idle(800000, "reads at 5% R ready");
  endtask

  task automatic test_errors();
    bit [35:0] base = region_base(0);
    bit [35:0] beyond = 36'h8000_0000;
    $display("[%0t] errors: DECERR and SLVERR mixed with good bursts on one ID", $time);
    bring_up();
    set_traffic_knobs(0, 70, 16);
    fill_region(0, base, 8192);
    wait_idle(100000, "fill");
    for (int round = 0; round < 6; round++) begin
      // Writes on ID 3: good, DECERR, good, 4 KB crossing, WRAP of three beats, good
      post(make_txn(1, 0, 8'h3, base + 36'h100, 8'd3, 3'd5, BURST_INCR));
      post(make_txn(1, 0, 8'h3, beyond + 36'(round * 64), 8'd1, 3'd5, BURST_INCR));
      post(make_txn(1, 0, 8'h3, base + 36'h200, 8'd1, 3'd5, BURST_INCR));
      post(make_txn(1, 0, 8'h3, base + 36'h0FC0, 8'd3, 3'd5, BURST_INCR));
      post(make_txn(1, 0, 8'h3, base + 36'h1040, 8'd2, 3'd5, BURST_WRAP));
      post(make_txn(1, 0, 8'h3, base + 36'h300, 8'd0, 3'd5, BURST_INCR));
      // Reads on ID 3 in the same pattern
      post(make_txn(0, 0, 8'h3, base + 36'h100, 8'd3, 3'd5, BURST_INCR));
      post(make_txn(0, 0, 8'h3, beyond + 36'(round * 64), 8'd3, 3'd5, BURST_INCR));
      post(make_txn(0, 0, 8'h3, base + 36'h200, 8'd1, 3'd5, BURST_INCR));
      post(make_txn(0, 0, 8'h3, base + 36'h0FE0, 8'd1, 3'd5, BURST_INCR));
      post(make_txn(0, 0, 8'h3, base + 36'h1040, 8'd4, 3'd5, BURST_WRAP));
      post(make_txn(0, 0, 8'h3, base + 36'h300, 8'd0, 3'd5, BURST_INCR));
      if (NP > 1) post(make_txn(0, 1, 8'h3, beyond + 36'h1000, 8'd0, 3'd5, BURST_INCR));
      // Beats wider than the bus, also beyond capacity where SLVERR wins
      post(make_txn(1, 0, 8'h3, base + 36'h400, 8'd0, 3'd6, BURST_INCR));
      post(make_txn(0, 0, 8'h3, beyond + 36'h400, 8'd1, 3'd6, BURST_INCR));
      wait_cycles($urandom_range(0, 200));
    end
    wait_idle(200000, "error mix");

    // Error writes left the lines they named alone
    post(make_txn(0, 0, 8'h7, base + 36'h0FC0, 8'd1, 3'd5, BURST_INCR));
    post(make_txn(0, 0, 8'h7, base + 36'h1000, 8'd3, 3'd5, BURST_INCR));
    wait_idle(100000, "read-back after errors");
  endtask

  task automatic test_regs();
    bit [31:0] v;
    bit [31:0] map_ch_mask;
    bit [31:0] map_pos;
    bit err;
    int cap_both = (CAP_RESET > RQ_DEPTH ? RQ_DEPTH : CAP_RESET) |
                   ((CAP_RESET > WQ_DEPTH ? WQ_DEPTH : CAP_RESET) << 8);
    $display("[%0t] regs: reset values", $time);
    u_apb.rd_expect(CHN_REG_ID, CHN_ID_VALUE);
    u_apb.rd_expect(CHN_REG_CTRL, 32'h0);
    u_apb.rd_expect(CHN_REG_STATUS, 32'h10);
    u_apb.rd_expect(CHN_REG_INT_STATUS, 32'h0);
    u_apb.rd_expect(CHN_REG_INT_ENABLE, 32'h0);
    u_apb.rd_expect(CHN_REG_SWITCH, 32'h0);
    u_apb.rd_expect(CHN_REG_INIT_CFG, 32'h10);
    u_apb.rd_expect(CHN_REG_INIT_TRESET, 32'd200);
    u_apb.rd_expect(CHN_REG_INIT_TWAIT, 32'd2000);
    u_apb.rd_expect(CHN_REG_HS_TIMEOUT, 32'd4096);
    u_apb.rd_expect(CHN_REG_MAP_CH_MASK, 32'h4);
    u_apb.rd_expect(CHN_REG_MAP_BG0_MASK, 32'h1);
    u_apb.rd_expect(CHN_REG_MAP_BG1_MASK, 32'h2);
    u_apb.rd_expect(CHN_REG_MAP_BA0_MASK, 32'h8);
    u_apb.rd_expect(CHN_REG_MAP_BA1_MASK, 32'h10);
    u_apb.rd_expect(CHN_REG_MAP_POS, 32'h0B05);
    u_apb.rd_expect(CHN_REG_MAP_CAPACITY, 32'h0200_0000);
    u_apb.rd_expect(CHN_REG_SCHED_WMARK, 32'h0410);
    u_apb.rd_expect(CHN_REG_SCHED_BATCH, 32'h2008_4008);
    u_apb.rd_expect(CHN_REG_SCHED_STARVE, 32'd1024);
    u_apb.rd_expect(CHN_REG_SCHED_POLICY, 32'h3);
    u_apb.rd_expect(CHN_REG_REF_CTRL, 32'h0);
    u_apb.rd_expect(CHN_REG_REF_INTERVAL, 32'd1560);
    u_apb.rd_expect(CHN_REG_REF_LIMITS, 32'h0808);
    u_apb.rd_expect(CHN_REG_MR4_INTERVAL, 32'd400000);
    u_apb.rd_expect(CHN_REG_RFM_RAA, 32'h4020_C040);
    u_apb.rd_expect(CHN_REG_PWR_CTRL, 32'h0);
    u_apb.rd_expect(CHN_REG_PWR_PD_IDLE, 32'd64);
    u_apb.rd_expect(CHN_REG_PWR_SR_IDLE, 32'd20000);
    u_apb.rd_expect(CHN_REG_PWR_SRPD_IDLE, 32'd4000);
    u_apb.rd_expect(CHN_REG_PWR_DS_IDLE, 32'd400000);
    u_apb.rd_expect(CHN_REG_PWR_WAKE, 32'h0001_0000);
    u_apb.rd_expect(CHN_REG_PWR_WCK_IDLE, 32'd32);
    u_apb.rd_expect(CHN_REG_PHY_CTRLUPD, 32'h0);
    u_apb.rd_expect(CHN_REG_PHY_OSC_INTERVAL, 32'h0);
    u_apb.rd_expect(CHN_REG_PHY_OSC_THRESH, 32'd16);
    u_apb.rd_expect(CHN_REG_PHY_OSC_RUNTIME, 32'd256);
    u_apb.rd_expect(CHN_REG_GOV_CTRL, 32'h84);
    u_apb.rd_expect(CHN_REG_GOV_WINDOW, 32'd10000);
    u_apb.rd_expect(CHN_REG_GOV_THRESH, 32'h0020_A010);
    for (int p = 0; p < NP; p++) begin
      u_apb.rd_expect(port_reg(p, CHN_REG_PORT_CLASS), 32'h0);
      u_apb.rd_expect(port_reg(p, CHN_REG_PORT_RD_RATE), 32'h8000);
      u_apb.rd_expect(port_reg(p, CHN_REG_PORT_RD_BURST), 32'd64);
      u_apb.rd_expect(port_reg(p, CHN_REG_PORT_WR_RATE), 32'h8000);
      u_apb.rd_expect(port_reg(p, CHN_REG_PORT_WR_BURST), 32'd64);
      u_apb.rd_expect(port_reg(p, CHN_REG_PORT_AGE_BOUND), 32'd512);
      u_apb.rd_expect(port_reg(p, CHN_REG_PORT_CAP), 32'(cap_both));
      u_apb.rd_expect(cnt_port_reg(p, CHN_REG_CNT_RD_BYTES_LO), 32'h0);
      u_apb.rd_expect(cnt_port_reg(p, CHN_REG_CNT_LAT_MAX), 32'h0);
    end
    for (int n = 0; n < CHN_NUM_PROFILES; n++) u_apb.rd_expect(prof_reg(n, CHN_REG_PROF_CTRL), 32'h0);
    u_apb.rd_expect(CHN_REG_CNT_SWITCHES, 32'h0);
    u_apb.rd_expect(CHN_REG_CNT_BLACKOUT_MAX, 32'h0);

    $display("[%0t] regs: read-write, unlisted bits and W1P reads", $time);
    u_apb.wr(CHN_REG_INT_ENABLE, 32'hFFFF_FFFF);
    u_apb.rd_expect(CHN_REG_INT_ENABLE, 32'h1F);
    u_apb.wr(CHN_REG_INT_ENABLE, 32'h0);
    u_apb.wr(CHN_REG_PWR_WAKE, 32'hFFFF_FFFF);
    u_apb.rd_expect(CHN_REG_PWR_WAKE, 32'h000F_0FFF);
    u_apb.wr(CHN_REG_PWR_WAKE, 32'h0001_0000);
    u_apb.wr(port_reg(NP - 1, CHN_REG_PORT_AGE_BOUND), 32'h0000_0ABC);
    u_apb.rd_expect(port_reg(NP - 1, CHN_REG_PORT_AGE_BOUND), 32'h0000_0ABC);
    u_apb.wr(prof_reg(2, CHN_REG_PROF_TP + 16'd4 * 16'd35), 32'h0001_2345);
    u_apb.rd_expect(prof_reg(2, CHN_REG_PROF_TP + 16'd4 * 16'd35), 32'h0000_2345);
    u_apb.wr(prof_reg(1, CHN_REG_PROF_MR + 16'd4 * 16'd15), 32'hFFFF_FFFF);
    u_apb.rd_expect(prof_reg(1, CHN_REG_PROF_MR + 16'd4 * 16'd15), 32'h8000_FFFF);
    u_apb.wr(prof_reg(1, CHN_REG_PROF_MR + 16'd4 * 16'd15), 32'h0);
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    u_apb.rd_expect(CHN_REG_CNT_CTRL, 32'h0);

    $display("[%0t] regs: refused accesses", $time);
    u_apb.read(16'h0FFC, v, err);
    if (!err) report_error("read of unmapped 0x0FFC: no PSLVERR");
    u_apb.read(16'h3000, v, err);
    if (!err) report_error("read of unmapped 0x3000: no PSLVERR");
    u_apb.wr_refused(16'h0028, 32'h1);
    u_apb.wr_refused(CHN_REG_ID, 32'h0);
    u_apb.rd_expect(CHN_REG_ID, CHN_ID_VALUE);
    u_apb.wr_refused(CHN_REG_STATUS, 32'hFFFF_FFFF);
    u_apb.wr_refused(cnt_port_reg(0, CHN_REG_CNT_RD_BYTES_LO), 32'h1234);
    u_apb.wr_refused(CHN_REG_CNT_SWITCHES, 32'h1);
    u_apb.wr_refused(CHN_REG_INT_ENABLE, 32'h1F, 4'h3);
    u_apb.rd_expect(CHN_REG_INT_ENABLE, 32'h0);
    u_apb.wr_refused(CHN_REG_SCHED_STARVE, 32'h0, 4'h0);
    u_apb.rd_expect(CHN_REG_SCHED_STARVE, 32'd1024);

    $display("[%0t] regs: PORT_CAP refusals", $time);
    u_apb.wr_refused(port_reg(0, CHN_REG_PORT_CAP), 32'h0000_1000);
    u_apb.wr_refused(port_reg(0, CHN_REG_PORT_CAP), 32'h0000_0010);
    u_apb.wr_refused(port_reg(0, CHN_REG_PORT_CAP), 32'((RQ_DEPTH + 1) | (4 << 8)));
    u_apb.wr_refused(port_reg(0, CHN_REG_PORT_CAP), 32'(4 | ((WQ_DEPTH + 1) << 8)));
    // Reorder-buffer rule: 2 x channels x RD_CAP + 64 must fit in 128 lines
    u_apb.wr_refused(port_reg(0, CHN_REG_PORT_CAP), 32'((64 / (2 * NC) + 1) | (4 << 8)));
    u_apb.rd_expect(port_reg(0, CHN_REG_PORT_CAP), 32'(cap_both));
    u_apb.wr(port_reg(0, CHN_REG_PORT_CAP), 32'((64 / (2 * NC)) | (WQ_DEPTH << 8)));
    u_apb.rd_expect(port_reg(0, CHN_REG_PORT_CAP), 32'((64 / (2 * NC)) | (WQ_DEPTH << 8)));
    u_apb.wr(port_reg(0, CHN_REG_PORT_CAP), 32'(cap_both));

    $display("[%0t] regs: quiescent-only map writes", $time);
    u_apb.wr(CHN_REG_MAP_CAPACITY, 32'h0100_0000);
    u_apb.rd_expect(CHN_REG_MAP_CAPACITY, 32'h0100_0000);
    u_apb.wr(CHN_REG_MAP_CAPACITY, 32'h0200_0000);
    bring_up();
    u_apb.rd_expect(CHN_REG_STATUS, 32'h11, 32'h1D);

    u_apb.rd(CHN_REG_MAP_CH_MASK, map_ch_mask);
    u_apb.rd(CHN_REG_MAP_POS, map_pos);

    // Hold W and B on port 0 so that writes stay in the controller
    ports[0].hold_b = 1;
    ports[0].hold_w = 1;
    for (int i = 0; i < 8; i++) post(make_txn(1, 0, 8'h1, region_base(0) + 36'(i * 64), 8'd1, 3'd5, BURST_INCR));
    wait_cycles(400);
    u_apb.rd_expect(CHN_REG_STATUS, 32'h01, 32'h11);
    u_apb.wr_refused(CHN_REG_MAP_CH_MASK, 32'h8);
    u_apb.wr_refused(CHN_REG_MAP_CAPACITY, 32'h1000);
    u_apb.wr_refused(CHN_REG_MAP_POS, 32'h0C06);
    u_apb.rd_expect(CHN_REG_MAP_CH_MASK, map_ch_mask);
    u_apb.rd_expect(CHN_REG_MAP_CAPACITY, 32'h0200_0000);
    u_apb.rd_expect(CHN_REG_MAP_POS, map_pos);
    u_apb.wr(CHN_REG_SCHED_STARVE, 32'd900);
    u_apb.rd_expect(CHN_REG_SCHED_STARVE, 32'd900);
    ports[0].hold_b = 0;
    ports[0].hold_w = 0;
    wait_idle(20000, "held writes");
    wait_cycles(50);
    u_apb.rd_expect(CHN_REG_STATUS, 32'h11, 32'h11);
    u_apb.wr(CHN_REG_MAP_POS, 32'h0C05);
    u_apb.rd_expect(CHN_REG_MAP_POS, 32'h0C05);
    u_apb.wr(CHN_REG_MAP_POS, map_pos);

    // Counters count 32 bytes per beat
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    post(make_txn(1, 1 % NP, 8'h1, region_base(1), 8'd3, 3'd5, BURST_INCR));
    post(make_txn(0, 1 % NP, 8'h1, region_base(1), 8'd5, 3'd5, BURST_INCR));
    wait_idle(20000, "counter traffic");
    u_apb.rd_expect(cnt_port_reg(1 % NP, CHN_REG_CNT_WR_BYTES_LO), 32'd128);
    u_apb.rd_expect(cnt_port_reg(1 % NP, CHN_REG_CNT_RD_BYTES_LO), 32'd192);
    u_apb.rd_expect(cnt_port_reg(1 % NP, CHN_REG_CNT_LAT_COUNT), 32'd1);
    u_apb.rd_expect(CHN_REG_INT_STATUS, 32'h1, 32'h1);
    u_apb.wr(CHN_REG_INT_STATUS, 32'h1);
    u_apb.rd_expect(CHN_REG_INT_STATUS, 32'h0, 32'h1);
  endtask

  // Drop the clk reset alone in mid-traffic, then try an access in the first cycle after it
  task automatic test_reset_clk();
    bit [31:0] v;
    bit err;
    chn_axi_txn probe_w, probe_r, probe_early;
    $display("[%0t] reset_clk: clk reset in mid-traffic", $time);
    bring_up();
    set_traffic_knobs(2, 80, 16);
    random_traffic(40, 50, 0, 0, 16384, 0, 31);
    wait_cycles(1500);
    $display("[%0t] reset_clk: asserting rst_n with %0d bursts open", $time,
             ports[0].issued - ports[0].finished);
    @(posedge clk);
    #(CLK_PS / 4);
    rst_n = 1'b0;
    mem.invalidate_all();
    wait_cycles(5);
    if (dfi_reset_n !== '0) report_error($sformatf("dfi_reset_n %b during clk reset", dfi_reset_n));
    u_apb.read(CHN_REG_ID, v, err);
    if (!err) report_error("APB read during clk reset: no PSLVERR");
    u_apb.write(CHN_REG_SCHED_STARVE, 32'd77, err);
    if (!err) report_error("APB write during clk reset: no PSLVERR");
    wait_cycles(20);

    // Present AW, W and AR in the first cycle after the release
    release_clk_reset();
    probe_w = make_txn(1, 0, 8'h9, region_base(0) + 36'h4000, 8'd1, 3'd5, BURST_INCR);
    probe_r = make_txn(0, 0, 8'h9, region_base(0) + 36'h4000, 8'd1, 3'd5, BURST_INCR);
    probe_early = make_txn(0, NP - 1, 8'h9, region_base(1) + 36'h4000, 8'd1, 3'd5, BURST_INCR);
    post(probe_w);
    post(probe_early);
    wait_cycles(400);
    if (probe_w.t_addr >= 0) report_error("AW accepted after clk reset before re-initialization");
    if (probe_early.t_addr >= 0) report_error("AR accepted after clk reset before re-initialization");
    u_apb.rd_expect(CHN_REG_STATUS, 32'h0, 32'h1);
    u_apb.rd_expect(CHN_REG_REF_CTRL, 32'h0);
    u_apb.rd_expect(CHN_REG_SCHED_STARVE, 32'd1024);
    u_apb.rd_expect(prof_reg(0, CHN_REG_PROF_CTRL), 32'h0);
    bring_up();
    if (probe_w.t_addr >= 0 && probe_w.t_addr < t_irq_rise - 2 * CLK_PS)
      report_error($sformatf("AW accepted at %0t, before INIT_DONE (interrupt at %0t)", probe_w.t_addr, t_irq_rise));
    if (probe_early.t_addr >= 0 && probe_early.t_addr < t_irq_rise - 2 * CLK_PS)
      report_error($sformatf("AR accepted at %0t, before INIT_DONE (interrupt at %0t)", probe_early.t_addr, t_irq_rise));
    for (int c = 0; c < NC; c++) begin
      if (probe_w.t_addr >= 0 && probe_w.t_addr <= t_init_zq[c])
        report_error($sformatf("AW accepted at %0t, before the ZQ latch of initialization on channel %0d (%0t)", probe_w.t_addr, c, t_init_zq[c]));
      if (probe_early.t_addr >= 0 && probe_early.t_addr <= t_init_zq[c])
        report_error($sformatf("AR accepted at %0t, before the ZQ latch of initialization on channel %0d (%0t)", probe_early.t_addr, c, t_init_zq[c]));
    end
    wait_idle(20000, "probe write");
    post(probe_r);
    wait_idle(20000, "probe read");
    $display("[%0t] reset_clk: traffic after re-initialization", $time);
    set_traffic_knobs(2, 80, 16);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 4096);
    wait_idle(200000, "fill after reset");
    random_traffic(40, 40, 0, 0, 4096, 0, 15);
    wait_idle(400000, "traffic after reset");
  endtask

  // Drop the pclk reset alone in mid-traffic and in the middle of an APB transfer
  task automatic test_reset_pclk();
    bit [31:0] v;
    bit err;
    $display("[%0t] reset_pclk: pclk reset in mid-traffic and mid-transfer", $time);
    bring_up();
    u_apb.wr(port_reg(0, CHN_REG_PORT_AGE_BOUND), 32'd300);
    set_traffic_knobs(2, 80, 16);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 8192);
    random_traffic(40, 40, 0, 0, 8192, 0, 31);
    wait_cycles(800);
    fork
      u_apb.write(port_reg(0, CHN_REG_PORT_AGE_BOUND), 32'd700, err);
      begin
        @(posedge pclk);
        @(posedge pclk);
        #(PCLK_PS / 3);
        presetn = 1'b0;
        $display("[%0t] reset_pclk: presetn asserted during an APB write", $time);
      end
    join
    if (!u_apb.last_aborted) $display("[%0t] reset_pclk: the write completed before the reset", $time);
    repeat (4) @(posedge pclk);
    #(PCLK_PS / 4);
    presetn = 1'b1;

    // First access right after the release
    u_apb.read(CHN_REG_ID, v, err);
    if (err || v !== CHN_ID_VALUE)
      report_error($sformatf("first APB read after pclk reset: 0x%08h err %0d", v, err));
    u_apb.rd(port_reg(0, CHN_REG_PORT_AGE_BOUND), v);
    if (v !== 32'd300 && v !== 32'd700)
      report_error($sformatf("PORT_AGE_BOUND 0x%08h after the abandoned write, expected 300 or 700", v));
    u_apb.rd_expect(CHN_REG_STATUS, 32'h1, 32'h1);
    u_apb.rd_expect(CHN_REG_REF_CTRL, 32'h7, 32'hF);
    wait_idle(600000, "traffic across pclk reset");

    // Second reset with APB idle
    random_traffic(30, 40, 0, 0, 8192, 0, 15);
    wait_cycles(300);
    @(posedge pclk);
    #(PCLK_PS / 3);
    presetn = 1'b0;
    repeat (3) @(posedge pclk);
    #(PCLK_PS / 4);
    presetn = 1'b1;
    u_apb.rd_expect(CHN_REG_ID, CHN_ID_VALUE);
    u_apb.wr(port_reg(0, CHN_REG_PORT_AGE_BOUND), 32'd512);
    u_apb.rd_expect(port_reg(0, CHN_REG_PORT_AGE_BOUND), 32'd512);
    wait_idle(400000, "traffic after second pclk reset");
  endtask

  // AW and AR must wait for INIT_DONE
  task automatic test_pre_init();
    chn_axi_txn tw[$];
    chn_axi_txn tr[$];
    $display("[%0t] pre_init: AW and AR held before INIT_DONE", $time);
    set_traffic_knobs(0, 100, 8);
    for (int p = 0; p < NP; p++) begin
      tw.push_back(make_txn(1, p, 8'h1, region_base(p), 8'd1, 3'd5, BURST_INCR));
      tr.push_back(make_txn(0, p, 8'h2, region_base(p) + 36'h1000, 8'd1, 3'd5, BURST_INCR));
      post(tw[p]);
      post(tr[p]);
    end
    wait_cycles(300);
    program_profiles();
    program_map();
    program_settings();
    foreach (tw[i]) if (tw[i].t_addr >= 0) report_error($sformatf("port %0d: AW accepted before INIT_START", i));
    foreach (tr[i]) if (tr[i].t_addr >= 0) report_error($sformatf("port %0d: AR accepted before INIT_START", i));
    start_init();
    wait_init_done();
    wait_idle(20000, "held bursts");
    foreach (tw[i]) begin
      if (tw[i].t_addr < t_irq_rise - 2 * CLK_PS)
        report_error($sformatf("port %0d: AW accepted at %0t, INIT_DONE interrupt at %0t", i, tw[i].t_addr, t_irq_rise));
      if (tr[i].t_addr < t_irq_rise - 2 * CLK_PS)
        report_error($sformatf("port %0d: AR accepted at %0t, INIT_DONE interrupt at %0t", i, tr[i].t_addr, t_irq_rise));
      for (int c = 0; c < NC; c++)
        if (tw[i].t_addr <= t_init_zq[c] || tr[i].t_addr <= t_init_zq[c])
          report_error($sformatf("port %0d: burst accepted before the ZQ latch of initialization", i));
    end
    if (t_irq_rise < 0) report_error("no INIT_DONE interrupt");
    foreach (tw[i]) post(make_txn(0, i, 8'h3, region_base(i), 8'd1, 3'd5, BURST_INCR));
    wait_idle(20000, "read-back");
  endtask

  // Utilization over a window on the 6400 set
  task automatic measure_util(string name, int target, int warmup, int window, int kind);
    int per_port = 0;
    int lines_per_port;
    bit pass = 1;
    longint rd_cmds[NC];
    longint wr_cmds[NC];
    longint ar_held = 0;
    longint aw_held = 0;
    longint ar_idle = 0;
    longint aw_idle = 0;
    longint rd_open = 0;
    longint wr_open = 0;
    $display("[%0t] %s: bring-up at 6400 with per-bank refresh", $time, name);
    bring_up();

    set_traffic_knobs(0, 100, 64);
    if (kind == 2) begin
      // Offer the 2:1 mix at the ports, in stream order, so the mix served follows the masters
      // and not the batch lengths
      int batch = 48 | (96 << 8) | (16 << 16) | (48 << 24);
      void'($value$plusargs("RW_BATCH=%h", batch));
      $display("[%0t] %s: read batches of %0d to %0d, write batches of %0d to %0d", $time, name, batch & 255,
               (batch >> 8) & 255, (batch >> 16) & 255, (batch >> 24) & 255);
      u_apb.wr(CHN_REG_SCHED_BATCH, 32'(batch));
      $display("[%0t] %s: each port offers a random stream of two reads per write, in stream order", $time,
               name);
      rw_feed_on = 1;
      for (int p = 0; p < NP; p++) begin
        automatic int port = p;
        fork
          feed_rw_stream(port);
        join_none
      end
    end else begin
      lines_per_port = ((warmup + window) * NC) / (2 * NP) + 400;
      for (int i = 0; i < lines_per_port; i++) begin
        for (int p = 0; p < NP; p++) begin
          chn_axi_txn t;
          if (kind == 0) begin
            // One sequential stream, line i*NP + p on port p
            t = make_txn(0, p, 8'(i % 4), 36'h0400_0000 + 36'(i * NP + p) * 36'd64, 8'd1, 3'd5, BURST_INCR);
          end else begin
            bit [35:0] a = 36'h0400_0000 + (36'($urandom_range(0, 32'h00FF_FFFF)) << 6);
            t = make_txn(0, p, 8'(i % 4), a[35:0] & 36'h0_7FFF_FFC0, 8'd1, 3'd5, BURST_INCR);
          end
          post(t);
        end
      end
    end
    wait_cycles(warmup);
    $display("[%0t] %s: measuring %0d cycles after a %0d-cycle warm-up", $time, name, window, warmup);
    util_cycles = 0;
    for (int c = 0; c < NC; c++) util_busy[c] = 0;
    for (int c = 0; c < NC; c++) ref_count[c] = 0;
    util_on = 1;

    // Count the column commands of the window on the DFI
    for (int c = 0; c < NC; c++) begin
      rd_cmds[c] = 0;
      wr_cmds[c] = 0;
    end
    for (int n = 0; n < window; n++) begin
      @(posedge clk);
      for (int c = 0; c < NC; c++)
      for (int ph = 0; ph < 2; ph++) begin
        if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_RD) rd_cmds[c]++;
        if (dfi_cmd[(c*2+ph)*5+:5] == CHN_CMD_WR) wr_cmds[c]++;
      end
      // Offered traffic: addresses held off by the design, or not offered by the ports
      for (int p = 0; p < NP; p++) begin
        if (s_axi_arvalid[p] && !s_axi_arready[p]) ar_held++;
        if (s_axi_awvalid[p] && !s_axi_awready[p]) aw_held++;
        if (!s_axi_arvalid[p]) ar_idle++;
        if (!s_axi_awvalid[p]) aw_idle++;
        rd_open += ports[p].r_wait.size();
        wr_open += ports[p].b_wait.size();
      end
      if ((n + 1) % 10000 == 0) $display("[%0t] %s: %0d of %0d window cycles", $time, name, n + 1, window);
    end
    $display("  ports: AR held off %0.1f%% and not offered %0.1f%% of port cycles, AW held off %0.1f%% and not offered %0.1f%%",
             100.0 * ar_held / (NP * window), 100.0 * ar_idle / (NP * window), 100.0 * aw_held / (NP * window),
             100.0 * aw_idle / (NP * window));
    $display("  ports: on average %0.1f read and %0.1f write bursts open per port", real'(rd_open) / (NP * window),
             real'(wr_open) / (NP * window));
    util_on = 0;
    rw_feed_on = 0;
    for (int c = 0; c < NC; c++) begin
      real pct = 100.0 * real'(util_busy[c]) / (2.0 * real'(util_cycles));
      real mix = (wr_cmds[c] == 0) ? 0.0 : real'(rd_cmds[c]) / real'(wr_cmds[c]);
      $display("MEASURED %s ch%0d %0.1f target %0d", name, c, pct, target);
      $display("  channel %0d: %0d busy data slots in %0d cycles, %0d refresh commands in the window", c,
               util_busy[c], util_cycles, ref_count[c]);
      $display("  channel %0d: %0d reads and %0d writes in the window, %0.2f reads per write", c,
               rd_cmds[c], wr_cmds[c], mix);
      if (pct < real'(target)) begin
        $display("FAIL %s ch%0d: %0.1f%% below the target of %0d%%", name, c, pct, target);
        pass = 0;
      end
      // The 2:1 figure counts only with two reads per write, within 10%
      if (kind == 2 && (mix < 1.8 || mix > 2.2)) begin
        $display("FAIL %s ch%0d: %0.2f reads per write, outside 2:1 within 10%%", name, c, mix);
        pass = 0;
      end
    end
    if (!pass) report_error($sformatf("%s: measured utilization or mix off target", name));
    wait_cycles(2);
    for (int p = 0; p < NP; p++) ports[p].cancel_queued();
    wait_idle(100000, "drain after the window");
  endtask

  // Offer one port's random stream with one write in every three requests, at a random place in
  // each group. The next request is queued only once the one before it has been accepted.
  task automatic feed_rw_stream(int port);
    int n = 0;
    int write_slot = 0;
    while (rw_feed_on) begin
      chn_axi_txn t;
      bit [35:0] a = 36'h0400_0000 + (36'($urandom_range(0, 32'h00FF_FFFF)) << 6);
      if (n % 3 == 0) write_slot = $urandom_range(0, 2);
      t = make_txn(n % 3 == write_slot, port, 8'(n % 4), a & 36'h0_7FFF_FFC0, 8'd1, 3'd5, BURST_INCR);
      post(t);
      n++;
      while (t.t_addr < 0 && rw_feed_on) @(posedge clk);
    end
  endtask

  // Frequency switch under traffic
  task automatic do_switch(int target, bit check_counter);
    bit [31:0] status;
    longint start;
    longint relock;
    longint t_req;
    int waited = 0;
    int switches_before = switches.size();
    for (int c = 0; c < NC; c++) begin
      t_freq_start[c] = -1;
      t_relock_done[c] = -1;
      t_first_after[c] = -1;
    end
    t_req = $time;
    $display("[%0t] switch: request to rate code %0d, device refresh debt %0d intervals on channel 0", $time,
             target, g_ch[0].u_phy.u_device.debt_intervals());
    sw_watch_start();
    request_switch(target);
    forever begin
      u_apb.rd(CHN_REG_STATUS, status);
      if (!status[CHN_ST_SWITCH_BUSY] && status[CHN_ST_RATE+:2] == 2'(target)) break;
      waited++;
      if (waited > 3000) begin
        report_error($sformatf("switch to rate %0d not done (STATUS 0x%08h)", target, status));
        finish_test();
      end
    end
    sw_watch = 0;
    $display("[%0t] switch: done, %0d read and %0d write lines accepted meanwhile", $time, sw_rd_total,
             sw_wr_total);
    wait_cycles(400);

    // The watch checks the blackout. Report the reading from the last data enable on the DFI, and
    // the controller's counter against the watch where asked.
    if (check_counter) check_blackout_counter($sformatf("switch to rate %0d", target), switches_before);
    start = -1;
    relock = 0;
    for (int c = 0; c < NC; c++) begin
      if (t_freq_start[c] < 0 || t_relock_done[c] < 0) begin
        report_error($sformatf("switch to rate %0d: no frequency-change handshake seen on channel %0d", target, c));
        return;
      end
      if (t_data_before[c] > start) start = t_data_before[c];
      if ((t_relock_done[c] - t_freq_start[c]) / CLK_PS > relock) relock = (t_relock_done[c] - t_freq_start[c]) / CLK_PS;
    end
    for (int c = 0; c < NC; c++) begin
      longint blackout, budget;
      int txsr_ck = chn_dv_pkg::tset[target][CHN_TP_TXSR];
      int txsr_cycles = (target == CHN_RATE_6400) ? (txsr_ck + 1) / 2 :
                        (target == CHN_RATE_3200) ? txsr_ck : 2 * txsr_ck;
      if (t_first_after[c] < 0) begin
        $display("switch channel %0d: relock %0d cycles, no command after the swap yet", c, relock);
        continue;
      end
      blackout = (t_first_after[c] - start) / CLK_PS;
      budget = 64 + txsr_cycles + relock;
      $display("BLACKOUT switch to rate %0d ch%0d DFI reading %0d cycles, budget %0d (64 + tXSR %0d + relock %0d)",
               target, c, blackout, budget, txsr_cycles, relock);
      $display("  ch%0d cycles from the last data: request %0d, SRE %0d, FSP-OP MRW %0d, handshake %0d to %0d (relock done %0d), SRX %0d, ZQLATCH %0d, first command %0d",
               c, (t_req - start) / CLK_PS, (t_sre[c] - start) / CLK_PS, (t_fsp_mrw[c] - start) / CLK_PS,
               (t_freq_start[c] - start) / CLK_PS, (t_hs_end[c] - start) / CLK_PS,
               (t_relock_done[c] - start) / CLK_PS, (t_srx[c] - start) / CLK_PS,
               (t_zq_after[c] - start) / CLK_PS, blackout);
    end
  endtask

  task automatic test_switch_basic();
    bit [31:0] v;
    int codes[4] = '{CHN_RATE_3200, CHN_RATE_1600, CHN_RATE_6400, CHN_RATE_3200};
    $display("[%0t] switch_basic: 6400 -> 3200 -> 1600 -> 6400 -> 3200 under traffic", $time);
    bring_up();
    set_traffic_knobs(2, 90, 16);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 8192);
    wait_idle(200000, "fill");
    u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
    foreach (codes[i]) begin
      random_traffic(60, 40, 0, 0, 8192, 0, 7);
      wait_cycles(300);
      do_switch(codes[i], 1);
      wait_idle(400000, "traffic across the switch");
      $display("[%0t] switch_basic: traffic after switch %0d checked", $time, i);
    end
    u_apb.rd_expect(CHN_REG_CNT_SWITCHES, 32'd4);
    u_apb.rd(CHN_REG_CNT_BLACKOUT_MAX, v);
    $display("switch_basic: CNT_BLACKOUT_MAX %0d cycles", v);
  endtask

  // Switch from deep sleep: idle timers bring the device down, then a switch is requested
  task automatic test_switch_deep_sleep();
    int dse_before;
    $display("[%0t] switch_deep_sleep: switch requested with the device in deep sleep", $time);
    // All-bank refresh, because a per-bank refresh due every 97 cycles restarts the idle timers
    bring_up(0, 1, 0, 0);
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'd16);
    u_apb.wr(CHN_REG_PWR_SR_IDLE, 32'd200);
    u_apb.wr(CHN_REG_PWR_SRPD_IDLE, 32'd100);
    u_apb.wr(CHN_REG_PWR_DS_IDLE, 32'd200);
    u_apb.wr(CHN_REG_PWR_CTRL, 32'h0F);
    set_traffic_knobs(2, 90, 16);
    fill_region(0, region_base(0), 4096);
    wait_idle(100000, "fill");
    wait_cycles(3000);
    for (int c = 0; c < NC; c++)
      if (g_ch_dse(c) == 0) report_error($sformatf("switch_deep_sleep: channel %0d never entered deep sleep", c));
    u_apb.rd_expect(CHN_REG_STATUS, 32'h0, 32'h2);
    for (int c = 0; c < NC; c++)
      if (lp_state[c] != CHN_PST_DS)
        report_error($sformatf("switch_deep_sleep: channel %0d left deep sleep before the request (state %0d on the DFI)", c,
                               lp_state[c]));
    do_switch(CHN_RATE_1600, 0);
    random_traffic(20, 40, 0, 0, 4096, 0, 7);
    wait_idle(200000, "traffic after the switch");
    wait_cycles(3000);
    do_switch(CHN_RATE_6400, 0);
    random_traffic(20, 40, 0, 0, 4096, 0, 7);
    wait_idle(200000, "traffic after the second switch");
  endtask

  function automatic int g_ch_dse(int c);
    int n = 0;
    if (c == 0) n = g_ch[0].u_phy.u_device.command_count(CHN_CMD_DSE);
    if (NC > 1 && c == 1) n = g_ch[NC-1].u_phy.u_device.command_count(CHN_CMD_DSE);
    return n;
  endfunction

  // A write to line L still in the active copy while a read of L waits in the shadow copy
  task automatic test_switch_shadow_hazard();
    bit [35:0] target_line = region_base(0) + 36'h0008_0000;
    chn_axi_txn w, r;
    $display("[%0t] switch_shadow_hazard: read of a line whose write is still queued at the switch", $time);
    bring_up();
    set_traffic_knobs(0, 100, 64);
    fill_region(1, region_base(1), 4096);
    wait_idle(100000, "fill");
    for (int round = 0; round < 3; round++) begin
      // Row conflicts in one bank keep the active copy busy
      for (int i = 0; i < 24; i++)
        post(make_txn(1, 0, 8'h1, region_base(0) + 36'(i) * 36'h0010_0000, 8'd1, 3'd5, BURST_INCR));
      w = make_txn(1, 1, 8'h2, target_line, 8'd1, 3'd5, BURST_INCR);
      post(w);
      while (!w.done) @(posedge clk);
      fork
        do_switch(round == 1 ? CHN_RATE_6400 : (round == 0 ? CHN_RATE_3200 : CHN_RATE_1600), 0);
        begin
          wait_cycles(60);
          r = make_txn(0, 2 % NP, 8'h3, target_line, 8'd1, 3'd5, BURST_INCR);
          post(r);
        end
      join
      wait_idle(200000, "hazard round");
      if (r.t_addr <= w.t_done) report_error("switch_shadow_hazard: read accepted before the write's B");
      $display("[%0t] switch_shadow_hazard: round %0d checked", $time, round);
    end
  endtask

  // RFM threshold crossed in the middle of a write batch
  task automatic test_rfm_write_batch();
    $display("[%0t] rfm_write_batch: low RAA threshold and row-missing write batches", $time);
    bring_up(1, 1, 1, 0);
    u_apb.wr(CHN_REG_RFM_RAA, 32'h0804_1004);
    set_traffic_knobs(0, 100, 32);
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < NP; p++)
        for (int i = 0; i < 40; i++)
          post(make_txn(1, p, 8'(i % 2), region_base(p) + 36'(i % 8) * 36'h0002_0000 + 36'((i / 8) % 2) * 36'h100 + 36'(round * 64), 8'd1, 3'd5, BURST_INCR));
      for (int p = 0; p < NP; p++)
        for (int i = 0; i < 10; i++)
          post(make_txn(0, p, 8'h3, region_base(p) + 36'(i % 8) * 36'h0002_0000 + 36'((i / 4) % 2) * 36'h100 + 36'(round * 64), 8'd1, 3'd5, BURST_INCR));
      wait_idle(200000, "RFM round");
    end
    for (int c = 0; c < NC; c++)
      if (rfm_count[c] == 0) report_error($sformatf("rfm_write_batch: no RFM command on channel %0d", c));
  endtask

  // Token-bucket rates and sizes rewritten under traffic
  task automatic test_bucket_reprogram();
    $display("[%0t] bucket_reprogram: rates, bursts and classes rewritten under traffic", $time);
    bring_up();
    set_traffic_knobs(1, 90, 16);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 8192);
    wait_idle(200000, "fill");
    random_traffic(150, 40, 0, 0, 8192, 0, 15);
    for (int step = 0; step < 12; step++) begin
      for (int p = 0; p < NP; p++) begin
        u_apb.wr(port_reg(p, CHN_REG_PORT_RD_RATE), 32'($urandom_range(256, 16'hFFFF)));
        u_apb.wr(port_reg(p, CHN_REG_PORT_WR_RATE), 32'($urandom_range(256, 16'hFFFF)));
        u_apb.wr(port_reg(p, CHN_REG_PORT_RD_BURST), 32'($urandom_range(1, 64)));
        u_apb.wr(port_reg(p, CHN_REG_PORT_WR_BURST), 32'($urandom_range(1, 64)));
        u_apb.wr(port_reg(p, CHN_REG_PORT_CLASS), 32'($urandom_range(0, 7)));
      end
      wait_cycles(300);
    end
    wait_idle(800000, "traffic under reprogramming");
    for (int p = 0; p < NP; p++) begin
      u_apb.wr(port_reg(p, CHN_REG_PORT_CLASS), 32'h0);
      u_apb.wr(port_reg(p, CHN_REG_PORT_RD_RATE), 32'h8000);
      u_apb.wr(port_reg(p, CHN_REG_PORT_WR_RATE), 32'h8000);
    end
    random_traffic(30, 0, 0, 0, 8192, 0, 15);
    wait_idle(400000, "read-back");
  endtask

  // Switch requested while refresh is postponed to its limit by traffic
  task automatic test_switch_refresh_debt();
    $display("[%0t] switch_refresh_debt: switch armed while refresh debt is high", $time);
    bring_up(0, 1, 0, 0);
    set_traffic_knobs(0, 100, 32);
    for (int p = 0; p < NP; p++) fill_region(p, region_base(p), 8192);
    wait_idle(200000, "fill");
    for (int round = 0; round < 3; round++) begin
      // Long read streams keep refresh postponed
      random_traffic(200, 20, 0, 0, 65536, 0, 15);
      wait_cycles(6 * chn_dv_pkg::REF_INTERVAL_CYCLES);
      for (int c = 0; c < NC; c++)
        $display("[%0t] switch_refresh_debt: channel %0d device debt %0d intervals before the request", $time, c,
                 c == 0 ? g_ch[0].u_phy.u_device.debt_intervals() : g_ch[NC-1].u_phy.u_device.debt_intervals());
      do_switch(round == 1 ? CHN_RATE_6400 : CHN_RATE_3200, 0);
      wait_idle(800000, "traffic across the switch");
    end
  endtask

  // Regulation on the 6400 set. Ports 0 to 2 are guaranteed at 0.30, 0.25 and 0.15 lines per cycle,
  // 70% of the peak of one line per cycle over both channels. Ports 3 to 5 are best-effort. Every
  // port offers sequential four-line reads without pause, so every port is oversubscribed.
  localparam int REG_WARMUP = 2000;
  localparam int REG_WINDOW = 10000;
  localparam int REG_WINDOWS = 3;
  localparam int REG_TARGET = 95;
  localparam int REG_GUARANTEED = 3;

  task automatic test_regulation();
    int rate[REG_GUARANTEED] = '{19661, 16384, 9830};
    real worst[REG_GUARANTEED];
    int next_line[NP];
    int beats_before[NP];
    bit feed_on = 1;
    bit pass = 1;
    $display("[%0t] regulation: guarantees of 0.30, 0.25 and 0.15 lines per cycle, all ports oversubscribed", $time);
    if (NP < 6) begin
      report_error("regulation: needs the six ports of the large build");
      return;
    end
    bring_up();
    for (int p = 0; p < NP; p++) begin
      bit guaranteed = (p < REG_GUARANTEED);
      u_apb.wr(port_reg(p, CHN_REG_PORT_CLASS), guaranteed ? 32'h1 : 32'h0);
      u_apb.wr(port_reg(p, CHN_REG_PORT_RD_RATE), guaranteed ? 32'(rate[p]) : 32'h8000);
      u_apb.wr(port_reg(p, CHN_REG_PORT_RD_BURST), 32'd64);
      next_line[p] = 0;
    end
    for (int g = 0; g < REG_GUARANTEED; g++) worst[g] = 1.0e9;
    set_traffic_knobs(0, 100, 32);
    fork
      // Keep eight bursts waiting on every port
      while (feed_on) begin
        for (int p = 0; p < NP; p++) begin
          while (ports[p].ar_q.size() < 8) begin
            post(make_txn(0, p, 8'(next_line[p] / 4 % 4), region_base(p) + 36'(next_line[p] % 16384) * 36'd64,
                          8'd7, 3'd5, BURST_INCR));
            next_line[p] += 4;
          end
        end
        @(posedge clk);
      end
      begin
        wait_cycles(REG_WARMUP);
        $display("[%0t] regulation: %0d windows of %0d cycles after a %0d-cycle warm-up", $time, REG_WINDOWS,
                 REG_WINDOW, REG_WARMUP);
        util_cycles = 0;
        for (int c = 0; c < NC; c++) util_busy[c] = 0;
        util_on = 1;
        for (int w = 0; w < REG_WINDOWS; w++) begin
          string text = "";
          for (int p = 0; p < NP; p++) beats_before[p] = ports[p].rd_beats;
          wait_cycles(REG_WINDOW);
          for (int p = 0; p < NP; p++) begin
            int lines = (ports[p].rd_beats - beats_before[p]) / 2;
            text = {text, $sformatf(" p%0d %0d", p, lines)};
            if (p < REG_GUARANTEED) begin
              real pct = 100.0 * real'(lines) / (real'(rate[p]) / 65536.0 * real'(REG_WINDOW));
              if (pct < worst[p]) worst[p] = pct;
              if (pct < real'(REG_TARGET))
                $display("  window %0d: port %0d got %0d lines, %0.1f%% of its rate", w, p, lines, pct);
            end
          end
          $display("[%0t] regulation: window %0d lines delivered:%s", $time, w, text);
        end
        util_on = 0;
        feed_on = 0;
      end
    join
    for (int c = 0; c < NC; c++)
      $display("  channel %0d data bus busy %0.1f%% over the windows", c,
               100.0 * real'(util_busy[c]) / (2.0 * real'(util_cycles)));
    for (int g = 0; g < REG_GUARANTEED; g++) begin
      $display("MEASURED regulation port%0d %0.1f target %0d", g, worst[g], REG_TARGET);
      if (worst[g] < real'(REG_TARGET)) begin
        $display("FAIL regulation port%0d: %0.1f%% of its rate in its worst window, below %0d%%", g,
                 worst[g], REG_TARGET);
        pass = 0;
      end
    end
    if (!pass) report_error("regulation: a guaranteed port got less than its target share of its rate");
    for (int p = 0; p < NP; p++) ports[p].cancel_queued();
    wait_idle(200000, "drain after the windows");
  endtask

  // Low-power residency at 5% random load on the 6400 set, with the README's settings of every
  // target: per-bank refresh every 97 cycles, DEBT_LIMIT and CREDIT of 8, MR4 reads on, PD_EN,
  // SR_EN and CG_EN, power-down after 8 idle cycles and a wake hold of 320 cycles or 6 requests
  // (+PD_IDLE, +WAKE_AGE and +WAKE_COUNT override the last three). The load is uniform random
  // single-line requests at 5% of the peak line rate (half a line per cycle per channel), one
  // write in every three at a random place in each group. The enable of the scheduler's clock
  // gate is read by hierarchical name (u_dut.g_ch[c].u_channel.u_cmdq.sched_en), the only
  // internal signal used. +LP_CHECK=floor judges each channel's figures against the floors of
  // lp_floor in place of the residency target, with every other check kept, the clock-off
  // target among them.
  localparam int LP_PD_IDLE = 8;
  localparam int LP_WAKE_AGE = 320;
  localparam int LP_WAKE_COUNT = 6;
  localparam int LP_SERVICE = 150;
  localparam int LP_WARMUP = 5000;
  localparam int LP_WINDOW = 60000;
  localparam int LP_RES_TARGET = 70;
  localparam int LP_GATE_TARGET = 60;
  localparam int LP_PWR_CTRL = 32'h13;
  localparam int LP_LOAD_PCT = 5;

  // Clock-off and parked floors in tenths of a percent
  // The same seed draws another random load under Verilator, so each simulator has floors of its
  // own. A seed without floors returns 0, and the floor check then fails.
  function automatic bit lp_floor(int run_seed, int channel, output int gate_floor,
                                  output int res_floor);
    gate_floor = 0;
    res_floor = 0;
    if (channel < 0 || channel > 1) return 0;
`ifdef VERILATOR
    case (run_seed)
      32: begin
        gate_floor = (channel == 0) ? 561 : 554;
        res_floor = (channel == 0) ? 516 : 518;
      end
      35: begin
        gate_floor = (channel == 0) ? 552 : 544;
        res_floor = (channel == 0) ? 504 : 509;
      end
      default: return 0;
    endcase
`else
    case (run_seed)
      32: begin
        gate_floor = (channel == 0) ? 544 : 554;
        res_floor = (channel == 0) ? 514 : 507;
      end
      35: begin
        gate_floor = (channel == 0) ? 559 : 563;
        res_floor = (channel == 0) ? 524 : 520;
      end
      default: return 0;
    endcase
`endif
    return 1;
  endfunction

  task automatic test_low_power();
    bit [31:0] v;
    bit gen_on = 1;
    bit pass = 1;
    longint clear_lo[NC];
    longint clear_hi[NC];
    longint read_lo[NC];
    longint read_hi[NC];
    int entries_clear[NC];
    longint counted[NC];
    longint active[NC];
    int posted = 0;
    int pd_idle = LP_PD_IDLE;
    int wake_age = LP_WAKE_AGE;
    int wake_count = LP_WAKE_COUNT;
    int write_slot = 0;
    int writes = 0;
    chn_axi_txn measured[$];
    longint posted_at[$];
    longint t_window_start = -1;
    longint latency_bound;
    longint latency_max = 0;
    longint latency_sum = 0;
    int late = 0;
    string check = "target";
    bit floor_check;
    bit floor_found[NC];
    int gate_floor[NC];
    int res_floor[NC];
    void'($value$plusargs("LP_CHECK=%s", check));
    void'($value$plusargs("PD_IDLE=%d", pd_idle));
    void'($value$plusargs("WAKE_AGE=%d", wake_age));
    void'($value$plusargs("WAKE_COUNT=%d", wake_count));
    $display("[%0t] low_power: uniform random single-line requests at %0d%% of the peak line rate (%0.3f lines per cycle over %0d channels), one write in three",
             $time, LP_LOAD_PCT, real'(LP_LOAD_PCT * NC) / 200.0, NC);
    $display("[%0t] low_power: per-bank refresh every %0d cycles, DEBT_LIMIT %0d, CREDIT %0d, MR4 reads on, PWR_CTRL 0x%02h, PD idle %0d, wake hold age %0d count %0d",
             $time, chn_dv_pkg::REF_INTERVAL_PB_CYCLES, chn_dv_pkg::REF_DEBT_LIMIT, chn_dv_pkg::REF_CREDIT,
             LP_PWR_CTRL, pd_idle, wake_age, wake_count);

    // Look up the floors of this seed
    if (check != "target" && check != "floor") begin
      $display("FAIL low_power: unknown LP_CHECK %s, which must be target or floor", check);
      report_error($sformatf("low_power: unknown LP_CHECK %s", check));
    end
    floor_check = (check == "floor");
    for (int c = 0; c < NC; c++) begin
      floor_found[c] = lp_floor(seed, c, gate_floor[c], res_floor[c]);
      if (floor_found[c])
        $display("[%0t] low_power: ch%0d floors at seed %0d, scheduler clock off %0.1f%%, parked %0.1f%%%s",
                 $time, c, seed, real'(gate_floor[c]) / 10.0, real'(res_floor[c]) / 10.0,
                 floor_check ? " (judged in place of the residency target)" : " (reported only)");
      else if (floor_check) begin
        $display("FAIL low_power ch%0d: no floor for seed %0d with this simulator", c, seed);
        report_error($sformatf("low_power ch%0d: no floor for seed %0d", c, seed));
      end else
        $display("[%0t] low_power: ch%0d has no floor at seed %0d with this simulator", $time, c, seed);
    end
    bring_up(1, 1, 0, 0);

    u_apb.wr(CHN_REG_PWR_CTRL, 32'(LP_PWR_CTRL));
    u_apb.wr(CHN_REG_PWR_PD_IDLE, 32'(pd_idle));
    u_apb.wr(CHN_REG_PWR_WAKE, 32'(wake_age | (wake_count << 16)));
    set_traffic_knobs(0, 100, 64);
    fork
      // A request with a probability of 5% of the peak line rate per cycle, one line per cycle
      // over two channels at 6400 MT/s
      while (gen_on) begin
        @(posedge clk);
        if ($urandom_range(0, 199) < LP_LOAD_PCT * NC) begin
          bit [35:0] a = 36'h0400_0000 + (36'($urandom_range(0, 32'h000F_FFFF)) << 6);
          bit is_write;
          chn_axi_txn t;
          if (posted % 3 == 0) write_slot = $urandom_range(0, 2);
          is_write = (posted % 3 == write_slot);
          t = make_txn(is_write, $urandom_range(0, NP - 1), 8'($urandom_range(0, 3)), a, 8'd1, 3'd5, BURST_INCR);
          post(t);
          if (is_write && lp_on) writes++;
          if (lp_on && !is_write) begin
            measured.push_back(t);
            posted_at.push_back($time);
          end
          posted++;
        end
      end
      begin
        wait_cycles(LP_WARMUP);
        for (int c = 0; c < NC; c++) clear_lo[c] = lp_low_total[c];
        u_apb.wr(CHN_REG_CNT_CTRL, 32'h1);
        for (int c = 0; c < NC; c++) begin
          clear_hi[c] = lp_low_total[c];
          entries_clear[c] = lp_entries_total[c];
          lp_low[c] = 0;
          lp_gate_off[c] = 0;
          lp_entries[c] = 0;
          lp_reads[c] = 0;
        end
        lp_cycles = 0;
        lp_on = 1;
        $display("[%0t] low_power: measuring %0d cycles after a %0d-cycle warm-up", $time, LP_WINDOW, LP_WARMUP);
        for (int step = 0; step < LP_WINDOW / 20000; step++) begin
          wait_cycles(20000);
          $display("[%0t] low_power: %0d cycles measured, ch0 %0.1f%% parked, scheduler clock off %0.1f%%",
                   $time, lp_cycles, 100.0 * real'(lp_low[0]) / real'(lp_cycles),
                   100.0 * real'(lp_gate_off[0]) / real'(lp_cycles));
        end
        lp_on = 0;

        // Residency counters, read while the counts go on
        for (int c = 0; c < NC; c++) begin
          bit [15:0] base = CHN_REG_CNT_CH_BASE + 16'(c) * CHN_REG_CNT_CH_STRIDE;
          read_lo[c] = lp_low_total[c];
          counted[c] = 0;
          u_apb.rd(base + CHN_REG_CNT_RES_PD, v);
          counted[c] += v;
          u_apb.rd(base + CHN_REG_CNT_RES_SR, v);
          counted[c] += v;
          u_apb.rd(base + CHN_REG_CNT_RES_SRPD, v);
          counted[c] += v;
          u_apb.rd(base + CHN_REG_CNT_RES_DS, v);
          counted[c] += v;
          read_hi[c] = lp_low_total[c];
          u_apb.rd(base + CHN_REG_CNT_RES_ACTIVE, v);
          active[c] = v;
        end
        gen_on = 0;
      end
    join
    wait_idle(200000, "reads of the window");

    // Bound every read by the specification's wake bound, WAKE_AGE + T_LP + T_EXIT + T_OWED + 6,
    // from the programmed 6400 set, plus LP_SERVICE for the port before admission and the access
    // and return after the first DRAM command. T_LP is the PHY model's longest handshake answer.
    // T_EXIT is that of the deepest state the device models saw entered. T_OWED counts the
    // longer of an urgent REFPB and the fallback REFAB, each the Refresh section's W with its
    // tRFC, and one MR4 read, both enabled.
    begin
      int ck2cyc[CHN_TP_NUM];
      int t_exit = 0;
      int t_owed;
      int w_ab;
      int s_ab;
      for (int i = 0; i < CHN_TP_NUM; i++) ck2cyc[i] = (chn_dv_pkg::tp(CHN_RATE_6400, i) + 1) / 2;
      for (int c = 0; c < NC; c++) begin
        int e = ck2cyc[CHN_TP_TCKE] + ck2cyc[CHN_TP_TXP] + 1;
        int sre = (c == 0) ? g_ch[0].u_phy.u_device.command_count(CHN_CMD_SRE) :
            g_ch[NC-1].u_phy.u_device.command_count(CHN_CMD_SRE);
        if (sre > 0) begin
          e = ck2cyc[CHN_TP_TSR] + ck2cyc[CHN_TP_TXSR] + 1;
          if (ck2cyc[CHN_TP_TCKE] + ck2cyc[CHN_TP_TXP] + ck2cyc[CHN_TP_TXSR] + 2 > e)
            e = ck2cyc[CHN_TP_TCKE] + ck2cyc[CHN_TP_TXP] + ck2cyc[CHN_TP_TXSR] + 2;
        end
        if (g_ch_dse(c) > 0) e = ck2cyc[CHN_TP_TXDSM] + ck2cyc[CHN_TP_TXSR] + 2;
        if (e > t_exit) t_exit = e;
      end
      s_ab = ck2cyc[CHN_TP_TRFCPB];
      if (ck2cyc[CHN_TP_TRFMPB] > s_ab) s_ab = ck2cyc[CHN_TP_TRFMPB];
      if (ck2cyc[CHN_TP_TMRR] > s_ab) s_ab = ck2cyc[CHN_TP_TMRR];
      w_ab = ck2cyc[CHN_TP_TRAS];
      if (ck2cyc[CHN_TP_TRTP] > w_ab) w_ab = ck2cyc[CHN_TP_TRTP];
      if (ck2cyc[CHN_TP_TWRPRE] > w_ab) w_ab = ck2cyc[CHN_TP_TWRPRE];
      w_ab = 4 + ((w_ab + ck2cyc[CHN_TP_TRPAB] + 1 > s_ab) ? w_ab + ck2cyc[CHN_TP_TRPAB] + 1 : s_ab);
      t_owed = urgent_ref_bound(CHN_RATE_6400, 1) + ck2cyc[CHN_TP_TRFCPB];
      if (w_ab + ck2cyc[CHN_TP_TRFCAB] > t_owed) t_owed = w_ab + ck2cyc[CHN_TP_TRFCAB];
      t_owed += ck2cyc[CHN_TP_TMRR];
      latency_bound = wake_age + g_ch[0].u_phy.HS_LAT_MAX + t_exit + t_owed + 6 + LP_SERVICE;
      $display("[%0t] low_power: read bound %0d cycles (exit %0d, owed %0d, access %0d)", $time,
               latency_bound, t_exit, t_owed, LP_SERVICE);
    end
    foreach (measured[i]) begin
      longint lat = (measured[i].t_done - posted_at[i]) / CLK_PS;
      latency_sum += lat;
      if (lat > latency_max) latency_max = lat;
      if (lat > latency_bound) late++;
    end
    $display("[%0t] low_power: %0d requests posted, %0d reads and %0d writes in the window, read latency mean %0.1f max %0d cycles",
             $time, posted, measured.size(), writes, real'(latency_sum) / real'(measured.size() > 0 ? measured.size() : 1),
             latency_max);
    if (late > 0)
      report_error($sformatf("low_power: %0d of %0d reads took longer than the wake bound plus %0d cycles (%0d), longest %0d",
                             late, measured.size(), LP_SERVICE, latency_bound, latency_max));
    for (int c = 0; c < NC; c++) begin
      real res = 100.0 * real'(lp_low[c]) / real'(lp_cycles);
      real gate = 100.0 * real'(lp_gate_off[c]) / real'(lp_cycles);
      longint lo, hi;
      int slack;
      $display("  channel %0d: %0d reads (%0.2f per 40 cycles), %0d power-down or self-refresh entries, %0d of %0d cycles parked",
               c, lp_reads[c], 40.0 * real'(lp_reads[c]) / real'(lp_cycles), lp_entries[c], lp_low[c], lp_cycles);
      $display("MEASURED low_power_residency ch%0d %0.1f target %0d", c, res, LP_RES_TARGET);
      $display("MEASURED low_power_sched_clock_off ch%0d %0.1f target %0d", c, gate, LP_GATE_TARGET);
      if (floor_found[c]) begin
        $display("MEASURED low_power_residency_floor ch%0d %0.1f floor %0.1f", c, res,
                 real'(res_floor[c]) / 10.0);
        $display("MEASURED low_power_sched_clock_off_floor ch%0d %0.1f floor %0.1f", c, gate,
                 real'(gate_floor[c]) / 10.0);
      end

      // Judge the floors at the tenth of a percent they are given in
      if (floor_check) begin
        if (floor_found[c] && int'(res * 10.0) < res_floor[c]) begin
          $display("FAIL low_power ch%0d: %0.1f%% of cycles in power-down or self-refresh, below the floor of %0.1f%%",
                   c, res, real'(res_floor[c]) / 10.0);
          pass = 0;
        end
        if (floor_found[c] && int'(gate * 10.0) < gate_floor[c]) begin
          $display("FAIL low_power ch%0d: scheduler clock enable off %0.1f%% of cycles, below the floor of %0.1f%%",
                   c, gate, real'(gate_floor[c]) / 10.0);
          pass = 0;
        end
      end else if (res < real'(LP_RES_TARGET)) begin
        $display("FAIL low_power ch%0d: %0.1f%% of cycles in power-down or self-refresh, below %0d%%", c, res,
                 LP_RES_TARGET);
        pass = 0;
      end
      if (gate < real'(LP_GATE_TARGET)) begin
        $display("FAIL low_power ch%0d: scheduler clock enable off %0.1f%% of cycles, below %0d%%", c, gate,
                 LP_GATE_TARGET);
        pass = 0;
      end
      if (late > 0)
        $display("FAIL low_power ch%0d: the figures above do not count, because reads waited past the wake hold", c);

      // Each state boundary may fall one cycle either way in the counters
      lo = read_lo[c] - clear_hi[c];
      hi = read_hi[c] - clear_lo[c];
      slack = 2 * (lp_entries_total[c] - entries_clear[c]) + 4;
      $display("  channel %0d: residency counters PD+SR+SRPD+DS %0d, ACTIVE %0d, DFI count between %0d and %0d (slack %0d)",
               c, counted[c], active[c], lo, hi, slack);
      if (counted[c] < lo - slack || counted[c] > hi + slack)
        report_error($sformatf("low_power ch%0d: residency counters give %0d parked cycles, the DFI commands %0d to %0d",
                               c, counted[c], lo, hi));
    end
    if (!pass)
      report_error($sformatf("low_power: measured residency or clock gating below %s",
                             floor_check ? "its floor" : "target"));
  endtask

  // Channel, bank group, bank and column of a line under the map that bring_up programs
  function automatic void line_place(bit [35:0] addr, output int ch, output int bg, output int ba,
                                     output int col);
    bit [29:0] line = addr[35:6];
    if (NC == 1) begin
      ch = 0;
      bg = {line[1], line[0]};
      ba = {line[3], line[2]};
      col = int'(line[9:4]);
    end else begin
      ch = line[2];
      bg = {line[1], line[0]};
      ba = {line[4], line[3]};
      col = int'(line[10:5]);
    end
  endfunction

  // A read accepted after the B of a write to its line, from another port, while reads of other
  // lines keep the read queue busy, so the write is usually still queued when the read arrives
  localparam int RAB_ROUNDS = 12;

  task automatic test_read_after_b_same_line();
    int reached = 0;
    $display("[%0t] read_after_b_same_line: read of a line right after the B of its write", $time);
    bring_up();
    set_traffic_knobs(0, 100, 32);
    for (int round = 0; round < RAB_ROUNDS; round++) begin
      bit [35:0] line = region_base(1) + 36'h0004_0000 + 36'(round) * 36'h0000_1040;
      int reader = (round % 2) ? 2 : NP - 1;
      chn_axi_txn w, r;

      // Write old data to the line first
      post(make_txn(1, 1, 8'h1, line, 8'd1, 3'd5, BURST_INCR));
      wait_idle(20000, "first write of the line");

      // Reads of other rows of the same bank and of other banks from two ports
      for (int i = 1; i <= 24; i++) begin
        post(make_txn(0, 0, 8'(i % 4), line + 36'(i) * 36'h0002_0000, 8'd1, 3'd5, BURST_INCR));
        post(make_txn(0, 3 % NP, 8'(i % 4), line + 36'(i) * 36'h0002_0000 + 36'h200, 8'd1, 3'd5, BURST_INCR));
      end
      wait_cycles(60 + $urandom_range(0, 40));

      // Partial write, then the read as soon as its B is back
      w = make_txn(1, 1, 8'h2, line, 8'd1, 3'd5, BURST_INCR, 0);
      line_place(line, wr_watch_ch, wr_watch_bg, wr_watch_ba, wr_watch_col);
      wr_watch_time = -1;
      wr_watch = 1;
      post(w);
      while (!w.done) @(posedge clk);
      wait_cycles(round % 3);
      r = make_txn(0, reader, 8'h7, line, 8'd1, 3'd5, BURST_INCR);
      post(r);
      wait_idle(50000, "read after B");
      wr_watch = 0;
      if (r.t_addr <= w.t_done) report_error("read_after_b_same_line: read accepted before the write's B");
      if (wr_watch_time < 0) begin
        report_error($sformatf("read_after_b_same_line: no WR to channel %0d bank group %0d bank %0d column %0d seen",
                               wr_watch_ch, wr_watch_bg, wr_watch_ba, wr_watch_col));
      end else begin
        if (wr_watch_time > r.t_addr) reached++;
        $display("[%0t] read_after_b_same_line: round %0d, B at %0t, read from port %0d accepted at %0t, WR issued at %0t (%s)",
                 $time, round, w.t_done, reader, r.t_addr, wr_watch_time,
                 wr_watch_time > r.t_addr ? "still queued at the read" : "already issued");
      end
    end
    $display("read_after_b_same_line: the write was still queued when the read arrived in %0d of %0d rounds",
             reached, RAB_ROUNDS);
    if (reached == 0)
      report_error("read_after_b_same_line: the write had issued before the read in every round, so the case was not reached");
  endtask

  // A best-effort port with the hard limit, a rate of one line per 65,536 cycles and an empty
  // bucket holds reads in the active copies when a switch is requested. The bound covers a drain
  // of full queues at one line per tRC, self-refresh, relock and exits, well under 3,000 cycles,
  // and is far below the 65,536 cycles that one line of the held port needs at its rate.
  localparam int HL_SWITCH_BOUND = 5000;
  localparam int HL_HELD_LINES = 16;

  function automatic bit others_idle(int held);
    for (int p = 0; p < NP; p++) if (p != held && !ports[p].idle()) return 0;
    return 1;
  endfunction

  task automatic wait_others_idle(int held, int limit, string what);
    int waited = 0;
    while (!others_idle(held) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!others_idle(held))
      report_error($sformatf("switch_drain_hard_limit: %s not finished in %0d cycles on the other ports", what, limit));
    else
      $display("[%0t] switch_drain_hard_limit: %s finished on the other ports in %0d cycles", $time, what, waited);
  endtask

  task automatic post_others(int held, int per_port);
    for (int p = 0; p < NP; p++) begin
      if (p == held) continue;
      for (int i = 0; i < per_port; i++)
        post(rand_burst($urandom_range(0, 99) < 40, p, region_base(p), 8192, 0, 0, 7));
    end
  endtask

  task automatic test_switch_drain_hard_limit();
    int held = NP - 1;
    int targets[2] = '{CHN_RATE_3200, CHN_RATE_6400};
    bit [31:0] status;
    $display("[%0t] switch_drain_hard_limit: port %0d held by its hard limit when a switch is armed", $time, held);
    bring_up();
    set_traffic_knobs(0, 100, 32);
    u_apb.wr(port_reg(held, CHN_REG_PORT_CLASS), 32'h4);
    u_apb.wr(port_reg(held, CHN_REG_PORT_RD_RATE), 32'h1);
    u_apb.wr(port_reg(held, CHN_REG_PORT_RD_BURST), 32'h1);
    for (int round = 0; round < 2; round++) begin
      chn_axi_txn reads[$];
      int served = 0;
      int allowance = (round == 0) ? 5 : 0;
      longint t_req, t_done;
      longint sw_cycles;

      // Held reads on both channels, next to traffic of the other ports
      for (int i = 0; i < HL_HELD_LINES; i++) begin
        chn_axi_txn t = make_txn(0, held, 8'(i % 4), region_base(held) + 36'(round * 4096 + i * 64), 8'd0, 3'd5,
                                 BURST_INCR);
        post(t);
        reads.push_back(t);
      end
      post_others(held, 40);
      wait_others_idle(held, 200000, "traffic beside the held port");
      wait_cycles(500);
      foreach (reads[i]) begin
        if (reads[i].done) served++;
        if (reads[i].t_addr < 0) report_error($sformatf("switch_drain_hard_limit: held read %0d not accepted before the switch", i));
      end
      $display("[%0t] switch_drain_hard_limit: round %0d, %0d of %0d held-port reads served before the switch", $time,
               round, served, HL_HELD_LINES);
      if (served > allowance)
        report_error($sformatf("switch_drain_hard_limit: %0d reads of the hard-limited port served with an empty bucket, at most %0d allowed",
                               served, allowance));
      if (served == HL_HELD_LINES) report_error("switch_drain_hard_limit: no read held, so the case was not reached");

      // Switch with more traffic on the other ports
      post_others(held, 40);
      wait_cycles(200);
      t_req = cycle;
      sw_targets.push_back(targets[round]);
      u_apb.wr(CHN_REG_SWITCH, 32'(targets[round]) | 32'h100);
      forever begin
        u_apb.rd(CHN_REG_STATUS, status);
        if (!status[CHN_ST_SWITCH_BUSY] && status[CHN_ST_RATE+:2] == 2'(targets[round])) break;
        if (cycle - t_req > 20 * HL_SWITCH_BOUND) break;
      end
      t_done = cycle;
      sw_cycles = t_done - t_req;
      $display("MEASURED switch_drain_hard_limit round%0d %0d target %0d", round, sw_cycles, HL_SWITCH_BOUND);
      if (!(!status[CHN_ST_SWITCH_BUSY] && status[CHN_ST_RATE+:2] == 2'(targets[round]))) begin
        $display("FAIL switch_drain_hard_limit: switch to rate %0d not done after %0d cycles (STATUS 0x%08h)",
                 targets[round], sw_cycles, status);
        report_error("switch_drain_hard_limit: the switch did not complete");
        finish_test();
      end
      if (sw_cycles > HL_SWITCH_BOUND) begin
        $display("FAIL switch_drain_hard_limit: switch took %0d cycles, bound %0d", sw_cycles, HL_SWITCH_BOUND);
        report_error("switch_drain_hard_limit: switch over its bound");
      end

      // The drain served the held reads, and the other ports go on
      wait_idle(20000, "held reads after the swap");
      served = 0;
      foreach (reads[i]) if (reads[i].done) served++;
      if (served != HL_HELD_LINES)
        report_error($sformatf("switch_drain_hard_limit: %0d of %0d held reads served", served, HL_HELD_LINES));
      post_others(held, 20);
      wait_others_idle(held, 200000, "traffic after the switch");
    end
  endtask

  `include "tests_watch.svh"
  `include "tests_governor.svh"
  `include "tests_counters.svh"
  `include "tests_mixed.svh"
  `include "tests_refresh_guard.svh"
  `include "tests_mr4_temp.svh"
  `include "tests_phy_maint.svh"
  `include "tests_read_order.svh"
  `include "tests_ds_admission.svh"
  `include "tests_governor2.svh"
  `include "tests_corner.svh"
  `include "tests_refresh_debt.svh"
  `include "tests_switch_arm.svh"
  `include "tests_refresh_room.svh"
  `include "tests_switch_mr4.svh"
  `include "tests_switch_rfm.svh"
  `include "tests_maint_slot.svh"
  `include "tests_switch_faults.svh"
  `include "tests_slice.svh"
  `include "tests_issue.svh"
  `include "tests_port_faults.svh"
  `include "tests_power_faults.svh"
  `include "tests_refresh_faults.svh"
  `include "tests_refab_wait.svh"
  `include "tests_switch_refresh.svh"
  `include "tests_power_hold.svh"

  // Test selection
  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    if ($test$plusargs("DFI_TRACE")) dfi_trace = 1;
    if ($test$plusargs("PORT_TRACE")) port_trace = 1;
    void'($urandom(seed));
    init_ports(NP);
    $display("tb_top: test %s, seed %0d, %0d channels, %0d ports", test_name, seed, NC, NP);
    power_on_reset();
    case (test_name)
      "smoke": test_smoke();
      "all_ports": test_all_ports();
      "bursts": test_bursts();
      "same_line": test_same_line();
      "backpressure": test_backpressure();
      "errors": test_errors();
      "regs": test_regs();
      "reset_clk": test_reset_clk();
      "reset_pclk": test_reset_pclk();
      "pre_init": test_pre_init();
      "seq_read_util": measure_util("seq_read_util", 90, 3000, 10000, 0);
      "rand_read_util": measure_util("rand_read_util", 70, 3000, 10000, 1);
      "rw_util": measure_util("rw_util", 60, 3000, 40000, 2);
      "switch_basic": test_switch_basic();
      "switch_deep_sleep": test_switch_deep_sleep();
      "switch_shadow_hazard": test_switch_shadow_hazard();
      "switch_refresh_debt": test_switch_refresh_debt();
      "rfm_write_batch": test_rfm_write_batch();
      "bucket_reprogram": test_bucket_reprogram();
      "regulation": test_regulation();
      "low_power": test_low_power();
      "read_after_b_same_line": test_read_after_b_same_line();
      "switch_drain_hard_limit": test_switch_drain_hard_limit();
      "governor": test_governor();
      "counters": test_counters();
      "mixed": test_mixed();
      "refresh_guarantee": test_refresh_guarantee();
      "mr4_temperature": test_mr4_temperature();
      "phy_maintenance": test_phy_maintenance();
      "read_order_ids": test_read_order_ids();
      "deep_sleep_admission": test_deep_sleep_admission();
      "governor_race": test_governor_race();
      "governor_ds_exit": test_governor_ds_exit();
      "governor_queue": test_governor_queue();
      "switch_debt_limit": test_switch_debt_limit();
      "switch_shadow_line": test_switch_shadow_line();
      "switch_fast_relock": test_switch_fast_relock();
      "refresh_rules": test_refresh_rules();
      "refresh_pull_in": test_refresh_pull_in();
      "mr4_pull_in": test_mr4_pull_in();
      "refresh_readme_set": test_refresh_readme_set();
      "switch_debt_room": test_switch_debt_room();
      "sr_walk_due": test_sr_walk_due();
      "switch_arm_mandatory": test_switch_arm_mandatory(0);
      "switch_sre_tick": test_switch_arm_mandatory(1);
      "switch_refpb_threshold": test_switch_refpb_threshold();
      "sr_exit_due": test_sr_exit_due();
      "switch_fast_mr4": test_switch_fast_mr4();
      "switch_long_drain": test_switch_long_drain();
      "switch_pull_in_edge": test_switch_pull_in_edge();
      "switch_rfm_drain_probe": test_switch_rfm_drain_probe();
      "switch_mr4_during_mrw": test_switch_mr4_during_mrw();
      "switch_rfm_drain": test_switch_rfm_drain();
      "switch_osc_blackout": test_switch_osc_blackout();
      "switch_ctrlupd_blackout": test_switch_ctrlupd_blackout();
      "switch_odd_tfc_phase": test_switch_odd_tfc_phase();
      "switch_rfm_preempt": test_switch_rfm_preempt();
      "switch_refpb_short_interval": test_switch_refpb_short_interval();
      "mr4_faster_debt": test_mr4_faster_debt();
      "pde_after_refpb": test_pde_after_refpb();
      "update_after_mrr": test_update_after_mrr();
      "sre_after_refpb": test_sre_after_refpb();
      "slice_reset_ready": test_slice_reset_ready();
      "slice_quiesce_map": test_slice_quiesce_map();
      "slice_full_rate": test_slice_full_rate();
      "pair_bg": test_pair_bg();
      "rrb_one_line": test_rrb_one_line();
      "lat_limit": test_lat_limit();
      "wrap_write_lines": test_wrap_write_lines();
      "quiescent_mrr": test_quiescent_mrr();
      "sr_without_pd": test_sr_without_pd();
      "update_in_pd": test_update_in_pd();
      "ref_disable_pending": test_ref_disable_pending();
      "osc_run_no_pd": test_osc_run_no_pd();
      "refab_urgent_wait": test_refab_urgent_wait();
      "upd_window_mr4": test_upd_window_mr4();
      "switch_ref_disable_prep": test_switch_ref_disable_prep();
      "switch_urgent_zero": test_switch_urgent_zero();
      "pd_idle_long": test_pd_idle_long();
      "switch_hold_rate0": test_switch_hold_rate0();
      default: report_error($sformatf("unknown test %s", test_name));
    endcase
    wait_idle(100000, "end of test");
    finish_test();
  end

endmodule
