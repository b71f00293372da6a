// Register map and register file testbench

module tb_regmap #(
    parameter int NUM_CH = 2,
    parameter int NUM_PORTS = 6,
    parameter int RQ_DEPTH = 64,
    parameter int WQ_DEPTH = 32,
    parameter int CAP_RESET = 16
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NP = NUM_PORTS;
  localparam integer NC = NUM_CH;
  localparam integer APB_TIMEOUT = 400;

  // The header always lists the large build
  localparam integer HDR_PORTS = 6;
  localparam integer HDR_CH = 2;

  // Port caps: reset values and the largest read cap the reorder buffer allows
  localparam integer RD_CAP_RESET = (CAP_RESET < RQ_DEPTH) ? CAP_RESET : RQ_DEPTH;
  localparam integer WR_CAP_RESET = (CAP_RESET < WQ_DEPTH) ? CAP_RESET : WQ_DEPTH;
  localparam integer ROB_CAP = (128 - 64) / (2 * NUM_CH);
  localparam integer RD_CAP_MAX = (ROB_CAP < RQ_DEPTH) ? ROB_CAP : RQ_DEPTH;

  import "DPI-C" function int header_count();
  import "DPI-C" function int header_value(input int idx);
  import "DPI-C" function string header_name(input int idx);
  import "DPI-C" function int header_fixed_count();

  // Clocks, deliberately unrelated
  logic clk = 1'b0;
  logic pclk = 1'b0;
  realtime pclk_half = 3.55ns;
  always #1.25 clk = ~clk;
  always #(pclk_half) pclk = ~pclk;

  // Optional APB clock half period in picoseconds
  initial begin
    int half_ps;
    if ($value$plusargs("pclk_half_ps=%d", half_ps)) pclk_half = half_ps * 1ps;
    $display("tb_regmap: pclk half period %0d ps", int'(pclk_half / 1ps));
  end

  // Resets
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  wire  core_rst_n;
  wire  apb_rst_n;

  chn_reset_sync u_core_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(core_rst_n)
  );

  chn_reset_sync u_apb_reset (
      .clk(pclk),
      .rst_in_n(presetn),
      .rst_out_n(apb_rst_n)
  );

  // APB bus
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = 16'd0;
  logic [31:0] pwdata = 32'd0;
  logic [3:0] pstrb = 4'd0;
  logic [2:0] pprot = 3'd0;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;

  // Core-side request
  wire reg_req;
  wire reg_write;
  wire [15:0] reg_addr;
  wire [31:0] reg_wdata;
  wire reg_ack;
  wire [31:0] reg_rdata;
  wire reg_err;

  // Register file outputs
  wire [CHN_CM_W-1:0] cfg_map;
  wire [NP*CHN_CP_W-1:0] cfg_port;
  wire [CHN_CS_W-1:0] cfg_sched;
  wire [CHN_CR_W-1:0] cfg_ref;
  wire [CHN_CW_W-1:0] cfg_pwr;
  wire [CHN_CY_W-1:0] cfg_phy;
  wire [CHN_CG_W-1:0] cfg_gov;
  wire [CHN_CI_W-1:0] cfg_init;
  wire ctl_init_start;
  wire ctl_sw_req;
  wire [CHN_RATE_W-1:0] ctl_sw_target;
  wire [CHN_TP_W-1:0] prof_tp_data;
  wire [16:0] prof_mr_data;
  wire [CHN_NUM_PROFILES-1:0] prof_committed;
  wire irq;

  // Register file inputs
  logic [1:0] prof_sel = 2'd0;
  logic [CHN_TP_IDX_W-1:0] prof_tp_idx = '0;
  logic [CHN_MR_IDX_W-1:0] prof_mr_idx = '0;
  logic prof_loading = 1'b0;
  logic st_init_done = 1'b0;
  logic st_sw_busy = 1'b0;
  logic st_sw_pending = 1'b0;
  logic [1:0] st_sw_pending_target = 2'd0;
  logic [CHN_RATE_W-1:0] st_cur_rate = 2'd0;
  logic st_quiescent = 1'b1;
  logic [NC-1:0] st_mr4_alarm = '0;
  logic [NC-1:0] st_drift_alarm = '0;
  logic [NC:0] st_hs_timeout = '0;
  logic st_sw_done = 1'b0;
  logic [15:0] st_blackout = 16'd0;
  logic [NP-1:0] stat_rd_beat = '0;
  logic [NP-1:0] stat_wr_beat = '0;
  logic [NP-1:0] stat_lat_valid = '0;
  logic [NP*16-1:0] stat_lat_value = '0;
  logic [NC*CHN_PST_W-1:0] stat_pstate = {NC{CHN_PST_RESET}};

  chn_apb_bridge u_bridge (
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
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .reg_req(reg_req),
      .reg_write(reg_write),
      .reg_addr(reg_addr),
      .reg_wdata(reg_wdata),
      .reg_ack(reg_ack),
      .reg_rdata(reg_rdata),
      .reg_err(reg_err)
  );

  chn_regfile #(
      .NUM_CH(NC),
      .NUM_PORTS(NP),
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH),
      .CAP_RESET(CAP_RESET)
  ) u_regfile (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_req(reg_req),
      .reg_write(reg_write),
      .reg_addr(reg_addr),
      .reg_wdata(reg_wdata),
      .reg_ack(reg_ack),
      .reg_rdata(reg_rdata),
      .reg_err(reg_err),
      .cfg_map(cfg_map),
      .cfg_port(cfg_port),
      .cfg_sched(cfg_sched),
      .cfg_ref(cfg_ref),
      .cfg_pwr(cfg_pwr),
      .cfg_phy(cfg_phy),
      .cfg_gov(cfg_gov),
      .cfg_init(cfg_init),
      .ctl_init_start(ctl_init_start),
      .ctl_sw_req(ctl_sw_req),
      .ctl_sw_target(ctl_sw_target),
      .prof_sel(prof_sel),
      .prof_tp_idx(prof_tp_idx),
      .prof_tp_data(prof_tp_data),
      .prof_mr_idx(prof_mr_idx),
      .prof_mr_data(prof_mr_data),
      .prof_committed(prof_committed),
      .prof_loading(prof_loading),
      .st_init_done(st_init_done),
      .st_sw_busy(st_sw_busy),
      .st_sw_pending(st_sw_pending),
      .st_sw_pending_target(st_sw_pending_target),
      .st_cur_rate(st_cur_rate),
      .st_quiescent(st_quiescent),
      .st_mr4_alarm(st_mr4_alarm),
      .st_drift_alarm(st_drift_alarm),
      .st_hs_timeout(st_hs_timeout),
      .st_sw_done(st_sw_done),
      .st_blackout(st_blackout),
      .stat_rd_beat(stat_rd_beat),
      .stat_wr_beat(stat_wr_beat),
      .stat_lat_valid(stat_lat_valid),
      .stat_lat_value(stat_lat_value),
      .stat_pstate(stat_pstate),
      .irq(irq)
  );

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------

  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_regmap: FAIL %s", what);
    end
  endtask

  // ---------------------------------------------------------------------
  // Expected register contents, written from the register map
  // ---------------------------------------------------------------------

  localparam int K_RW = 0;
  localparam int K_QUIET = 1;
  localparam int K_CAP = 2;
  localparam int K_LAT = 3;

  typedef struct {
    int offset;
    int mask;
    int reset;
    int kind;
  } reg_desc_t;

  reg_desc_t regs[$];
  int model[int];

  function automatic void add_reg(int offset, int mask, int reset, int kind);
    reg_desc_t r;
    r.offset = offset;
    r.mask   = mask;
    r.reset  = reset;
    r.kind   = kind;
    regs.push_back(r);
  endfunction

  function automatic void build_regs();
    regs.delete();
    add_reg('h0010, 'h1F, 0, K_RW);
    add_reg('h0014, 'h3, 0, K_RW);
    add_reg('h0018, 'h33, 1 << 4, K_RW);
    add_reg('h001C, 'hFFFFF, 200, K_RW);
    add_reg('h0020, 'hFFFFF, 2000, K_RW);
    add_reg('h0024, 'hFFFF, 4096, K_RW);
    add_reg('h0100, 'h3FFFFFFF, 'h4, K_QUIET);
    add_reg('h0104, 'h3FFFFFFF, 'h1, K_QUIET);
    add_reg('h0108, 'h3FFFFFFF, 'h2, K_QUIET);
    add_reg('h010C, 'h3FFFFFFF, 'h8, K_QUIET);
    add_reg('h0110, 'h3FFFFFFF, 'h10, K_QUIET);
    add_reg('h0114, 'h1F1F, (11 << 8) | 5, K_QUIET);
    add_reg('h0118, 'h7FFFFFFF, 'h02000000, K_QUIET);
    add_reg('h0200, 'h7F7F, (4 << 8) | 16, K_RW);
    add_reg('h0204, 'hFFFFFFFF, (32 << 24) | (8 << 16) | (64 << 8) | 8, K_RW);
    add_reg('h0208, 'hFFF, 1024, K_RW);
    add_reg('h020C, 'h3, 3, K_RW);
    add_reg('h0300, 'hF, 0, K_RW);
    add_reg('h0304, 'hFFFF, 1560, K_RW);
    add_reg('h0308, 'hF0F, (8 << 8) | 8, K_RW);
    add_reg('h030C, 'hFFFFFF, 400000, K_RW);
    add_reg('h0310, 'hFFFFFFFF, (64 << 24) | (32 << 16) | (192 << 8) | 64, K_RW);
    add_reg('h0400, 'h1F, 0, K_RW);
    add_reg('h0404, 'hFFFF, 64, K_RW);
    add_reg('h0408, 'hFFFFFF, 20000, K_RW);
    add_reg('h040C, 'hFFFFFF, 4000, K_RW);
    add_reg('h0410, 'hFFFFFF, 400000, K_RW);
    add_reg('h0414, 'hF0FFF, 1 << 16, K_RW);
    add_reg('h0418, 'hFFF, 32, K_RW);
    add_reg('h0480, 'hFFFFFF, 0, K_RW);
    add_reg('h0484, 'hFFFFFF, 0, K_RW);
    add_reg('h0488, 'hFFFF, 16, K_RW);
    add_reg('h048C, 'hFFFF, 256, K_RW);
    add_reg('h0500, 'h1FF, (4 << 5) | (0 << 3) | (2 << 1), K_RW);
    add_reg('h0504, 'hFFFF, 10000, K_RW);
    add_reg('h0508, 'h7FFFFF, (32 << 16) | (160 << 8) | 16, K_RW);
    for (int p = 0; p < NP; p++) begin
      int base = 'h0800 + 'h40 * p;
      add_reg(base + 'h00, 'h7, 0, K_RW);
      add_reg(base + 'h04, 'hFFFF, 'h8000, K_RW);
      add_reg(base + 'h08, 'hFF, 64, K_RW);
      add_reg(base + 'h0C, 'hFFFF, 'h8000, K_RW);
      add_reg(base + 'h10, 'hFF, 64, K_RW);
      add_reg(base + 'h14, 'hFFF, 512, K_RW);
      add_reg(base + 'h18, 'h7F7F, (WR_CAP_RESET << 8) | RD_CAP_RESET, K_CAP);
    end
    for (int n = 0; n < 3; n++) begin
      int base = 'h1000 + 'h100 * n;
      for (int i = 0; i < 36; i++)
        add_reg(base + 4 * i, 'hFFFF, lat_min(base + 4 * i),
                (i >= CHN_TP_RL && i <= CHN_TP_PHYWRDATA) ? K_LAT : K_RW);
      add_reg(base + 'hA0, 'h1, 0, K_RW);
      for (int k = 0; k < 16; k++) add_reg(base + 'hC0 + 4 * k, 'h8000FFFF, 0, K_RW);
    end
  endfunction

  // Smallest latency a profile register takes: PHYRDEN and PHYWRDATA by the profile's rate
  function automatic int lat_min(int offset);
    int n = (offset - 'h1000) / 'h100;
    int i = (offset % 'h100) / 4;
    if (i == CHN_TP_PHYRDEN)
      return (n == 0) ? CHN_PHYRDEN_MIN_6400 : (n == 1) ? CHN_PHYRDEN_MIN_3200 : CHN_PHYRDEN_MIN_1600;
    if (i == CHN_TP_PHYWRDATA)
      return (n == 0) ? CHN_PHYWRDATA_MIN_6400 : (n == 1) ? CHN_PHYWRDATA_MIN_3200 : CHN_PHYWRDATA_MIN_1600;
    return 0;
  endfunction

  function automatic void model_reset();
    model.delete();
    foreach (regs[i]) model[regs[i].offset] = regs[i].reset;
  endfunction

  // ---------------------------------------------------------------------
  // Request monitor: every core-side request must be one the APB side sent
  // ---------------------------------------------------------------------

  int issued[logic [48:0]];
  int seen  [logic [48:0]];

  always @(posedge clk) begin
    if (core_rst_n && reg_req) begin
      logic [48:0] key;
      key = {reg_write, reg_addr, reg_write ? reg_wdata : 32'd0};
      if (!issued.exists(key)) begin
        errors++;
        $error("tb_regmap: FAIL core saw a request never sent: write=%0d addr=%h data=%h",
               reg_write, reg_addr, reg_wdata);
      end else begin
        if (!seen.exists(key)) seen[key] = 0;
        seen[key]++;
        if (seen[key] > issued[key]) begin
          errors++;
          $error("tb_regmap: FAIL request executed twice: addr=%h", reg_addr);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            output bit aborted);
    int waits;
    logic [48:0] key;
    aborted = 0;
    err = 0;
    rdata = '0;
    key = {write, addr, write ? wdata : 32'd0};
    if (!issued.exists(key)) issued[key] = 0;
    issued[key]++;
    @(posedge pclk);
    #0.5;
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    @(posedge pclk);
    #0.5;
    penable = 1;
    waits   = 0;
    forever begin
      @(posedge pclk);
      if (!presetn) begin
        aborted = 1;
        break;
      end
      if (pready) begin
        rdata = prdata;
        err   = pslverr;
        break;
      end
      waits++;
      if (waits > APB_TIMEOUT) begin
        errors++;
        $error("tb_regmap: FAIL APB transfer to %h timed out", addr);
        aborted = 1;
        break;
      end
    end
    #0.5;
    psel = 0;
    penable = 0;
  endtask

  // Back-to-back transfers: each setup phase follows the previous pready at once
  task automatic apb_back_to_back(input logic [15:0] addrs[$], input bit writes[$],
                                  input logic [31:0] wdatas[$], output logic [31:0] rdatas[$],
                                  output bit errs[$]);
    rdatas.delete();
    errs.delete();
    @(posedge pclk);
    #0.5;
    foreach (addrs[i]) begin
      int waits = 0;
      logic [48:0] key;
      key = {writes[i], addrs[i], writes[i] ? wdatas[i] : 32'd0};
      if (!issued.exists(key)) issued[key] = 0;
      issued[key]++;
      psel = 1;
      penable = 0;
      pwrite = writes[i];
      paddr = addrs[i];
      pwdata = wdatas[i];
      pstrb = writes[i] ? 4'hF : 4'h0;
      @(posedge pclk);
      #0.5;
      penable = 1;
      forever begin
        @(posedge pclk);
        if (pready) break;
        waits++;
        if (waits > APB_TIMEOUT) begin
          errors++;
          $error("tb_regmap: FAIL back-to-back transfer to %h timed out", addrs[i]);
          break;
        end
      end
      rdatas.push_back(prdata);
      errs.push_back(pslverr);
      #0.5;
    end
    psel = 0;
    penable = 0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] wdata, output bit err);
    logic [31:0] unused;
    bit aborted;
    apb_access(1, addr, wdata, 4'hF, unused, err, aborted);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata, output bit err);
    bit aborted;
    apb_access(0, addr, 32'd0, 4'h0, rdata, err, aborted);
  endtask

  // Write and expect success
  task automatic wr_ok(input logic [15:0] addr, input logic [31:0] wdata);
    bit err;
    apb_write(addr, wdata, err);
    check(!err, $sformatf("write %h = %h refused", addr, wdata));
    if (!err && model.exists(addr)) model[addr] = wdata & regs_mask(addr);
  endtask

  // Write and expect PSLVERR with no effect
  task automatic wr_refused(input logic [15:0] addr, input logic [31:0] wdata, input string why);
    bit err;
    logic [31:0] value;
    apb_write(addr, wdata, err);
    check(err, $sformatf("write %h (%s) not refused", addr, why));
    if (model.exists(addr)) begin
      apb_read(addr, value, err);
      check(!err && value == model[addr], $sformatf(
            "refused write %h (%s) changed it: %h", addr, why, value));
    end
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] expected, input string what);
    bit err;
    logic [31:0] value;
    apb_read(addr, value, err);
    check(!err && value == expected, $sformatf(
          "%s: read %h = %h err %0d, expected %h", what, addr, value, err, expected));
  endtask

  function automatic int regs_mask(int addr);
    foreach (regs[i]) if (regs[i].offset == addr) return regs[i].mask;
    return 0;
  endfunction

  function automatic int regs_kind(int addr);
    foreach (regs[i]) if (regs[i].offset == addr) return regs[i].kind;
    return -1;
  endfunction

  // ---------------------------------------------------------------------
  // Header against the RTL constants
  // ---------------------------------------------------------------------

  string exp_names[$];
  int exp_values[$];

  function automatic void expect_value(string name, int value);
    exp_names.push_back(name);
    exp_values.push_back(value);
  endfunction

  function automatic void build_header_expectations();
    expect_value("ID", CHN_REG_ID);
    expect_value("CTRL", CHN_REG_CTRL);
    expect_value("STATUS", CHN_REG_STATUS);
    expect_value("INT_STATUS", CHN_REG_INT_STATUS);
    expect_value("INT_ENABLE", CHN_REG_INT_ENABLE);
    expect_value("SWITCH", CHN_REG_SWITCH);
    expect_value("INIT_CFG", CHN_REG_INIT_CFG);
    expect_value("INIT_TRESET", CHN_REG_INIT_TRESET);
    expect_value("INIT_TWAIT", CHN_REG_INIT_TWAIT);
    expect_value("HS_TIMEOUT", CHN_REG_HS_TIMEOUT);
    expect_value("MAP_CH_MASK", CHN_REG_MAP_CH_MASK);
    expect_value("MAP_BG0_MASK", CHN_REG_MAP_BG0_MASK);
    expect_value("MAP_BG1_MASK", CHN_REG_MAP_BG1_MASK);
    expect_value("MAP_BA0_MASK", CHN_REG_MAP_BA0_MASK);
    expect_value("MAP_BA1_MASK", CHN_REG_MAP_BA1_MASK);
    expect_value("MAP_POS", CHN_REG_MAP_POS);
    expect_value("MAP_CAPACITY", CHN_REG_MAP_CAPACITY);
    expect_value("SCHED_WMARK", CHN_REG_SCHED_WMARK);
    expect_value("SCHED_BATCH", CHN_REG_SCHED_BATCH);
    expect_value("SCHED_STARVE", CHN_REG_SCHED_STARVE);
    expect_value("SCHED_POLICY", CHN_REG_SCHED_POLICY);
    expect_value("REF_CTRL", CHN_REG_REF_CTRL);
    expect_value("REF_INTERVAL", CHN_REG_REF_INTERVAL);
    expect_value("REF_LIMITS", CHN_REG_REF_LIMITS);
    expect_value("MR4_INTERVAL", CHN_REG_MR4_INTERVAL);
    expect_value("RFM_RAA", CHN_REG_RFM_RAA);
    expect_value("PWR_CTRL", CHN_REG_PWR_CTRL);
    expect_value("PWR_PD_IDLE", CHN_REG_PWR_PD_IDLE);
    expect_value("PWR_SR_IDLE", CHN_REG_PWR_SR_IDLE);
    expect_value("PWR_SRPD_IDLE", CHN_REG_PWR_SRPD_IDLE);
    expect_value("PWR_DS_IDLE", CHN_REG_PWR_DS_IDLE);
    expect_value("PWR_WAKE", CHN_REG_PWR_WAKE);
    expect_value("PWR_WCK_IDLE", CHN_REG_PWR_WCK_IDLE);
    expect_value("PHY_CTRLUPD", CHN_REG_PHY_CTRLUPD);
    expect_value("PHY_OSC_INTERVAL", CHN_REG_PHY_OSC_INTERVAL);
    expect_value("PHY_OSC_THRESH", CHN_REG_PHY_OSC_THRESH);
    expect_value("PHY_OSC_RUNTIME", CHN_REG_PHY_OSC_RUNTIME);
    expect_value("GOV_CTRL", CHN_REG_GOV_CTRL);
    expect_value("GOV_WINDOW", CHN_REG_GOV_WINDOW);
    expect_value("GOV_THRESH", CHN_REG_GOV_THRESH);
    expect_value("CNT_SWITCHES", CHN_REG_CNT_SWITCHES);
    expect_value("CNT_BLACKOUT_MAX", CHN_REG_CNT_BLACKOUT_MAX);
    expect_value("CNT_CTRL", CHN_REG_CNT_CTRL);
    expect_value("ID_VALUE", CHN_ID_VALUE);
    expect_value("ST_INIT_DONE", CHN_ST_INIT_DONE);
    expect_value("ST_SWITCH_BUSY", CHN_ST_SWITCH_BUSY);
    expect_value("ST_RATE", CHN_ST_RATE);
    expect_value("ST_QUIESCENT", CHN_ST_QUIESCENT);
    expect_value("ST_MR4_ALARM", CHN_ST_MR4_ALARM);
    expect_value("ST_DRIFT", CHN_ST_DRIFT);
    expect_value("ST_HS_TIMEOUT", CHN_ST_HS_TIMEOUT);
    expect_value("INT_INIT_DONE", CHN_INT_INIT_DONE);
    expect_value("INT_SWITCH_DONE", CHN_INT_SWITCH_DONE);
    expect_value("INT_MR4", CHN_INT_MR4);
    expect_value("INT_DRIFT", CHN_INT_DRIFT);
    expect_value("INT_HS_TIMEOUT", CHN_INT_HS_TIMEOUT);
    expect_value("RATE_6400", CHN_RATE_6400);
    expect_value("RATE_3200", CHN_RATE_3200);
    expect_value("RATE_1600", CHN_RATE_1600);
    expect_value("TP_TRCD", CHN_TP_TRCD);
    expect_value("TP_TRPPB", CHN_TP_TRPPB);
    expect_value("TP_TRPAB", CHN_TP_TRPAB);
    expect_value("TP_TRAS", CHN_TP_TRAS);
    expect_value("TP_TRC", CHN_TP_TRC);
    expect_value("TP_TRRD", CHN_TP_TRRD);
    expect_value("TP_TFAW", CHN_TP_TFAW);
    expect_value("TP_TCCDS", CHN_TP_TCCDS);
    expect_value("TP_TCCDL", CHN_TP_TCCDL);
    expect_value("TP_TWTRS", CHN_TP_TWTRS);
    expect_value("TP_TWTRL", CHN_TP_TWTRL);
    expect_value("TP_TRTW", CHN_TP_TRTW);
    expect_value("TP_TRTP", CHN_TP_TRTP);
    expect_value("TP_TWRPRE", CHN_TP_TWRPRE);
    expect_value("TP_TRFCAB", CHN_TP_TRFCAB);
    expect_value("TP_TRFCPB", CHN_TP_TRFCPB);
    expect_value("TP_TPBR2PBR", CHN_TP_TPBR2PBR);
    expect_value("TP_TPBR2ACT", CHN_TP_TPBR2ACT);
    expect_value("TP_TMRW", CHN_TP_TMRW);
    expect_value("TP_TMRD", CHN_TP_TMRD);
    expect_value("TP_TMRR", CHN_TP_TMRR);
    expect_value("TP_TZQLAT", CHN_TP_TZQLAT);
    expect_value("TP_TCKE", CHN_TP_TCKE);
    expect_value("TP_TXP", CHN_TP_TXP);
    expect_value("TP_TSR", CHN_TP_TSR);
    expect_value("TP_TXSR", CHN_TP_TXSR);
    expect_value("TP_TXDSM", CHN_TP_TXDSM);
    expect_value("TP_TCMDPD", CHN_TP_TCMDPD);
    expect_value("TP_RL", CHN_TP_RL);
    expect_value("TP_WL", CHN_TP_WL);
    expect_value("TP_PHYRDEN", CHN_TP_PHYRDEN);
    expect_value("TP_PHYWRDATA", CHN_TP_PHYWRDATA);
    expect_value("TP_TWCKENL", CHN_TP_TWCKENL);
    expect_value("TP_TRFMPB", CHN_TP_TRFMPB);
    expect_value("TP_TZQCAL", CHN_TP_TZQCAL);
    expect_value("TP_TFC", CHN_TP_TFC);
    expect_value("TP_NUM", CHN_TP_NUM);
    expect_value("MR_ENTRIES", CHN_MR_ENTRIES);
    expect_value("NUM_PROFILES", CHN_NUM_PROFILES);
    expect_value("LAT_MAX", CHN_LAT_MAX);
    expect_value("PHYRDEN_MIN_6400", CHN_PHYRDEN_MIN_6400);
    expect_value("PHYRDEN_MIN_3200", CHN_PHYRDEN_MIN_3200);
    expect_value("PHYRDEN_MIN_1600", CHN_PHYRDEN_MIN_1600);
    expect_value("PHYWRDATA_MIN_6400", CHN_PHYWRDATA_MIN_6400);
    expect_value("PHYWRDATA_MIN_3200", CHN_PHYWRDATA_MIN_3200);
    expect_value("PHYWRDATA_MIN_1600", CHN_PHYWRDATA_MIN_1600);
    for (int p = 0; p < HDR_PORTS; p++) begin
      int base = CHN_REG_PORT_BASE + CHN_REG_PORT_STRIDE * p;
      expect_value("", base + CHN_REG_PORT_CLASS);
      expect_value("", base + CHN_REG_PORT_RD_RATE);
      expect_value("", base + CHN_REG_PORT_RD_BURST);
      expect_value("", base + CHN_REG_PORT_WR_RATE);
      expect_value("", base + CHN_REG_PORT_WR_BURST);
      expect_value("", base + CHN_REG_PORT_AGE_BOUND);
      expect_value("", base + CHN_REG_PORT_CAP);
    end
    for (int n = 0; n < CHN_NUM_PROFILES; n++) begin
      int base = CHN_REG_PROF_BASE + CHN_REG_PROF_STRIDE * n;
      expect_value("", base + CHN_REG_PROF_TP);
      expect_value("", base + CHN_REG_PROF_TP + 4 * (CHN_TP_NUM - 1));
      expect_value("", base + CHN_REG_PROF_CTRL);
      expect_value("", base + CHN_REG_PROF_MR);
      expect_value("", base + CHN_REG_PROF_MR + 4 * (CHN_MR_ENTRIES - 1));
    end
    for (int p = 0; p < HDR_PORTS; p++) begin
      int base = CHN_REG_CNT_PORT_BASE + CHN_REG_CNT_PORT_STRIDE * p;
      expect_value("", base + CHN_REG_CNT_RD_BYTES_LO);
      expect_value("", base + CHN_REG_CNT_RD_BYTES_HI);
      expect_value("", base + CHN_REG_CNT_WR_BYTES_LO);
      expect_value("", base + CHN_REG_CNT_WR_BYTES_HI);
      expect_value("", base + CHN_REG_CNT_LAT_SUM_LO);
      expect_value("", base + CHN_REG_CNT_LAT_SUM_HI);
      expect_value("", base + CHN_REG_CNT_LAT_COUNT);
      expect_value("", base + CHN_REG_CNT_LAT_MAX);
    end
    for (int c = 0; c < HDR_CH; c++) begin
      int base = CHN_REG_CNT_CH_BASE + CHN_REG_CNT_CH_STRIDE * c;
      expect_value("", base + CHN_REG_CNT_RES_ACTIVE);
      expect_value("", base + CHN_REG_CNT_RES_PD);
      expect_value("", base + CHN_REG_CNT_RES_SR);
      expect_value("", base + CHN_REG_CNT_RES_SRPD);
      expect_value("", base + CHN_REG_CNT_RES_DS);
    end
  endfunction

  task automatic test_header();
    int count;
    $display("tb_regmap: header offsets and fields against the RTL constants");
    build_header_expectations();
    count = header_count();
    check(count == exp_values.size(), $sformatf(
          "header lists %0d values, RTL %0d", count, exp_values.size()));
    begin
      int named = 0;
      foreach (exp_names[i]) if (exp_names[i] != "") named++;
      check(header_fixed_count() == named, $sformatf(
            "header has %0d named values, RTL %0d", header_fixed_count(), named));
    end
    for (int i = 0; i < exp_values.size() && i < count; i++) begin
      string name = header_name(i);
      check(name == exp_names[i], $sformatf(
            "header entry %0d is %s, expected %s", i, name, exp_names[i]));
      check(header_value(i) == exp_values[i], $sformatf(
            "header entry %0d (%s) = %h, RTL %h", i, exp_names[i], header_value(i), exp_values[i]));
    end
  endtask

  // ---------------------------------------------------------------------
  // Configuration bus fields against the register fields
  // ---------------------------------------------------------------------

  typedef struct {
    int offset;
    int lsb;
    int width;
    int bus;
    int pos;
  } field_t;

  field_t fields[$];

  localparam int B_MAP = 0;
  localparam int B_SCHED = 1;
  localparam int B_REF = 2;
  localparam int B_PWR = 3;
  localparam int B_PHY = 4;
  localparam int B_GOV = 5;
  localparam int B_INIT = 6;
  localparam int B_PORT = 7;

  function automatic void add_field(int offset, int lsb, int width, int bus, int pos);
    field_t f;
    f.offset = offset;
    f.lsb = lsb;
    f.width = width;
    f.bus = bus;
    f.pos = pos;
    fields.push_back(f);
  endfunction

  function automatic void build_fields();
    add_field('h100, 0, 30, B_MAP, CHN_CM_CH_MASK);
    add_field('h104, 0, 30, B_MAP, CHN_CM_BG0_MASK);
    add_field('h108, 0, 30, B_MAP, CHN_CM_BG1_MASK);
    add_field('h10C, 0, 30, B_MAP, CHN_CM_BA0_MASK);
    add_field('h110, 0, 30, B_MAP, CHN_CM_BA1_MASK);
    add_field('h114, 0, 5, B_MAP, CHN_CM_COL_LSB);
    add_field('h114, 8, 5, B_MAP, CHN_CM_ROW_LSB);
    add_field('h118, 0, 31, B_MAP, CHN_CM_CAPACITY);
    add_field('h200, 0, 7, B_SCHED, CHN_CS_WR_HI);
    add_field('h200, 8, 7, B_SCHED, CHN_CS_WR_LO);
    add_field('h204, 0, 8, B_SCHED, CHN_CS_RD_MIN);
    add_field('h204, 8, 8, B_SCHED, CHN_CS_RD_MAX);
    add_field('h204, 16, 8, B_SCHED, CHN_CS_WR_MIN);
    add_field('h204, 24, 8, B_SCHED, CHN_CS_WR_MAX);
    add_field('h208, 0, 12, B_SCHED, CHN_CS_STARVE);
    add_field('h20C, 0, 1, B_SCHED, CHN_CS_CLOSE_PAGE);
    add_field('h20C, 1, 1, B_SCHED, CHN_CS_BG_INTERLEAVE);
    add_field('h300, 0, 1, B_REF, CHN_CR_ENABLE);
    add_field('h300, 1, 1, B_REF, CHN_CR_PER_BANK);
    add_field('h300, 2, 1, B_REF, CHN_CR_MR4_EN);
    add_field('h300, 3, 1, B_REF, CHN_CR_RFM_EN);
    add_field('h304, 0, 16, B_REF, CHN_CR_INTERVAL);
    add_field('h308, 0, 4, B_REF, CHN_CR_DEBT_LIMIT);
    add_field('h308, 8, 4, B_REF, CHN_CR_CREDIT);
    add_field('h30C, 0, 24, B_REF, CHN_CR_MR4_INTERVAL);
    add_field('h310, 0, 8, B_REF, CHN_CR_RAA_IMT);
    add_field('h310, 8, 8, B_REF, CHN_CR_RAA_MMT);
    add_field('h310, 16, 8, B_REF, CHN_CR_RAA_DEC_REF);
    add_field('h310, 24, 8, B_REF, CHN_CR_RAA_DEC_RFM);
    add_field('h400, 0, 1, B_PWR, CHN_CW_PD_EN);
    add_field('h400, 1, 1, B_PWR, CHN_CW_SR_EN);
    add_field('h400, 2, 1, B_PWR, CHN_CW_SRPD_EN);
    add_field('h400, 3, 1, B_PWR, CHN_CW_DS_EN);
    add_field('h400, 4, 1, B_PWR, CHN_CW_CG_EN);
    add_field('h404, 0, 16, B_PWR, CHN_CW_PD_IDLE);
    add_field('h408, 0, 24, B_PWR, CHN_CW_SR_IDLE);
    add_field('h40C, 0, 24, B_PWR, CHN_CW_SRPD_IDLE);
    add_field('h410, 0, 24, B_PWR, CHN_CW_DS_IDLE);
    add_field('h414, 0, 12, B_PWR, CHN_CW_WAKE_AGE);
    add_field('h414, 16, 4, B_PWR, CHN_CW_WAKE_COUNT);
    add_field('h418, 0, 12, B_PWR, CHN_CW_WCK_IDLE);
    add_field('h480, 0, 24, B_PHY, CHN_CY_CTRLUPD);
    add_field('h484, 0, 24, B_PHY, CHN_CY_OSC_INTERVAL);
    add_field('h488, 0, 16, B_PHY, CHN_CY_OSC_THRESH);
    add_field('h48C, 0, 16, B_PHY, CHN_CY_OSC_RUNTIME);
    add_field('h024, 0, 16, B_PHY, CHN_CY_HS_TIMEOUT);
    add_field('h500, 0, 1, B_GOV, CHN_CG_ENABLE);
    add_field('h500, 1, 2, B_GOV, CHN_CG_FLOOR);
    add_field('h500, 3, 2, B_GOV, CHN_CG_CEILING);
    add_field('h500, 5, 4, B_GOV, CHN_CG_QUIET);
    add_field('h504, 0, 16, B_GOV, CHN_CG_WINDOW);
    add_field('h508, 0, 8, B_GOV, CHN_CG_LOW);
    add_field('h508, 8, 8, B_GOV, CHN_CG_HIGH);
    add_field('h508, 16, 7, B_GOV, CHN_CG_QUEUE_HI);
    add_field('h01C, 0, 20, B_INIT, CHN_CI_TRESET);
    add_field('h020, 0, 20, B_INIT, CHN_CI_TWAIT);
    add_field('h018, 0, 2, B_INIT, CHN_CI_BOOT_PROF);
    add_field('h018, 4, 2, B_INIT, CHN_CI_FSP1_PROF);
    for (int p = 0; p < NP; p++) begin
      int base = 'h800 + 'h40 * p;
      add_field(base + 'h00, 0, 1, B_PORT + p, CHN_CP_GUARANTEED);
      add_field(base + 'h00, 1, 1, B_PORT + p, CHN_CP_LAT_CRIT);
      add_field(base + 'h00, 2, 1, B_PORT + p, CHN_CP_HARD_LIMIT);
      add_field(base + 'h04, 0, 16, B_PORT + p, CHN_CP_RD_RATE);
      add_field(base + 'h08, 0, 8, B_PORT + p, CHN_CP_RD_BURST);
      add_field(base + 'h0C, 0, 16, B_PORT + p, CHN_CP_WR_RATE);
      add_field(base + 'h10, 0, 8, B_PORT + p, CHN_CP_WR_BURST);
      add_field(base + 'h14, 0, 12, B_PORT + p, CHN_CP_AGE_BOUND);
      add_field(base + 'h18, 0, 7, B_PORT + p, CHN_CP_RD_CAP);
      add_field(base + 'h18, 8, 7, B_PORT + p, CHN_CP_WR_CAP);
    end
  endfunction

  function automatic logic [255:0] bus_value(int bus);
    case (bus)
      B_MAP:   return 256'(cfg_map);
      B_SCHED: return 256'(cfg_sched);
      B_REF:   return 256'(cfg_ref);
      B_PWR:   return 256'(cfg_pwr);
      B_PHY:   return 256'(cfg_phy);
      B_GOV:   return 256'(cfg_gov);
      B_INIT:  return 256'(cfg_init);
      default: return 256'(cfg_port >> ((bus - B_PORT) * CHN_CP_W)) & ((256'd1 << CHN_CP_W) - 1);
    endcase
  endfunction

  task automatic check_fields(input string when);
    foreach (fields[i]) begin
      logic [255:0] bus;
      logic [ 31:0] field_mask;
      logic [ 31:0] from_bus;
      logic [ 31:0] from_reg;
      bus = bus_value(fields[i].bus);
      field_mask = (fields[i].width == 32) ? 32'hFFFF_FFFF : ((32'd1 << fields[i].width) - 1);
      from_bus = 32'(bus >> fields[i].pos) & field_mask;
      from_reg = (model[fields[i].offset] >> fields[i].lsb) & field_mask;
      check(from_bus == from_reg, $sformatf(
            "%s: field %h[%0d+:%0d] on bus %0d bit %0d is %h, expected %h",
            when,
            fields[i].offset,
            fields[i].lsb,
            fields[i].width,
            fields[i].bus,
            fields[i].pos,
            from_bus,
            from_reg
            ));
    end
    check(ctl_sw_target == model['h14][1:0], $sformatf("%s: switch target output", when));
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  // Poll until the core domain answers; refused polls must read zero
  task automatic wait_alive(input string when);
    logic [31:0] value;
    bit err;
    int refused = 0;
    do begin
      apb_read(CHN_REG_ID, value, err);
      if (err) begin
        refused++;
        check(value == 0, "refused read returned data");
      end
    end while (err && refused < 20);
    check(!err && value == CHN_ID_VALUE, $sformatf("core domain never answered after %s", when));
    $display("tb_regmap: %0d accesses refused after %s before the core answered", refused, when);
  endtask

  task automatic test_reset_values(input string when);
    $display("tb_regmap: reset values of every register (%s)", when);
    rd_expect(CHN_REG_ID, CHN_ID_VALUE, "ID");
    foreach (regs[i]) rd_expect(regs[i].offset[15:0], regs[i].reset, "reset value");
    rd_expect(CHN_REG_INT_STATUS, 0, "INT_STATUS reset");
    rd_expect(CHN_REG_CTRL, 0, "CTRL reads zero");
    rd_expect(CHN_REG_CNT_CTRL, 0, "CNT_CTRL reads zero");
    rd_expect(CHN_REG_CNT_SWITCHES, 0, "switch count reset");
    check_fields(when);
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    $display("tb_regmap: write and read back every read-write register");
    st_quiescent = 1;
    for (int pass = 0; pass < 3; pass++) begin
      foreach (regs[i]) begin
        case (pass)
          0: value = 32'hFFFF_FFFF;
          1: value = 32'h0000_0000;
          default: value = $urandom;
        endcase
        if (regs[i].kind == K_CAP) begin
          value[6:0]  = 7'($urandom_range(1, RD_CAP_MAX));
          value[14:8] = 7'($urandom_range(1, WQ_DEPTH));
        end
        if (regs[i].kind == K_LAT) begin
          int low = lat_min(regs[i].offset);
          value[15:0] = (pass == 0) ? 16'(CHN_LAT_MAX) : (pass == 1) ? 16'(low) : 16'($urandom_range(low, CHN_LAT_MAX));
        end
        wr_ok(regs[i].offset[15:0], value);
      end
      foreach (regs[i]) rd_expect(regs[i].offset[15:0], model[regs[i].offset], "read back");
      check_fields($sformatf("read-write pass %0d", pass));
    end
  endtask

  task automatic test_errors();
    $display("tb_regmap: PSLVERR cases");
    st_quiescent = 1;

    // Unmapped addresses
    begin
      logic [15:0] bad_addrs[] = '{
          16'h0028,
          16'h00FC,
          16'h011C,
          16'h0210,
          16'h0314,
          16'h041C,
          16'h0490,
          16'h050C,
          16'h081C,
          16'h0980,
          16'h0F00,
          16'h1090,
          16'h10A4,
          16'h10BC,
          16'h1300,
          16'h1400,
          16'h20C0,
          16'h2214,
          16'h2240,
          16'h230C,
          16'h3000,
          16'hFFFC,
          16'h0102,
          16'h0011,
          16'(32'h0800 + 32'h40 * NP),
          16'(32'h2000 + 32'h20 * NP),
          16'(32'h2200 + 32'h20 * NC)
      };
      foreach (bad_addrs[i]) begin
        bit err;
        logic [31:0] value;
        apb_read(bad_addrs[i], value, err);
        check(err && value == 0, $sformatf("read of unmapped %h not refused", bad_addrs[i]));
        apb_write(bad_addrs[i], 32'hFFFF_FFFF, err);
        check(err, $sformatf("write of unmapped %h not refused", bad_addrs[i]));
      end
    end

    // Read-only registers
    wr_refused(CHN_REG_ID, 32'h1, "ID is read-only");
    wr_refused(CHN_REG_STATUS, 32'hFFFF_FFFF, "STATUS is read-only");
    wr_refused(CHN_REG_CNT_SWITCHES, 32'h1, "counter is read-only");
    wr_refused(CHN_REG_CNT_PORT_BASE + CHN_REG_CNT_LAT_MAX, 32'h1, "counter is read-only");
    wr_refused(CHN_REG_CNT_CH_BASE + CHN_REG_CNT_RES_DS, 32'h1, "counter is read-only");

    // Partial strobes
    begin
      logic [31:0] unused;
      bit err;
      bit aborted;
      logic [31:0] value;
      logic [3:0] strobes[] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8};
      foreach (strobes[i]) begin
        apb_access(1, CHN_REG_SCHED_STARVE, 32'h0000_0ABC, strobes[i], unused, err, aborted);
        check(err, "partial strobe write not refused");
        apb_read(CHN_REG_SCHED_STARVE, value, err);
        check(!err && value == model['h208], "partial strobe write changed the register");
      end
    end

    // Address map only while quiescent
    st_quiescent = 0;
    for (int a = 'h100; a <= 'h118; a += 4) wr_refused(a[15:0], 32'h0000_0155, "not quiescent");
    wr_ok(CHN_REG_SCHED_STARVE, 32'h123);
    st_quiescent = 1;
    wr_ok(CHN_REG_MAP_CH_MASK, 32'h0000_0400);

    // Cap rule
    for (int p = 0; p < NP; p += NP - 1) begin
      int cap = 'h800 + 'h40 * p + 'h18;
      wr_refused(cap[15:0], (8 << 8) | 0, "read cap zero");
      wr_refused(cap[15:0], (0 << 8) | 8, "write cap zero");
      wr_refused(cap[15:0], (8 << 8) | (RQ_DEPTH + 1), "read cap above queue depth");
      wr_refused(cap[15:0], ((WQ_DEPTH + 1) << 8) | 8, "write cap above queue depth");
      wr_refused(cap[15:0], (8 << 8) | (RD_CAP_MAX + 1), "read cap one past the limit");
      wr_refused(cap[15:0], (8 << 8) | 127, "read cap 127");
      wr_ok(cap[15:0], (WQ_DEPTH << 8) | RD_CAP_MAX);
      wr_ok(cap[15:0], (1 << 8) | 1);
    end
  endtask

  task automatic test_profiles();
    logic [31:0] value;
    bit err;
    $display("tb_regmap: profile storage, read port and loading refusal");
    for (int n = 0; n < 3; n++) begin
      for (int i = 0; i < 36; i++)
      wr_ok(16'(32'h1000 + 'h100 * n + 4 * i),
            (i >= CHN_TP_RL && i <= CHN_TP_PHYWRDATA) ? 16 * n + i - 20 : (n << 12) | (i << 4) | 5);
      for (int k = 0; k < 16; k++) begin
        wr_ok(16'(32'h1000 + 'h100 * n + 'hC0 + 4 * k),
              ((k & 1) << 31) | ((k + 16 * n) << 8) | (k ^ 'h5A));
      end
      wr_ok(16'(32'h1000 + 'h100 * n + 'hA0), n != 1);
    end

    // Sequencer read port
    for (int n = 0; n < 3; n++) begin
      prof_sel = 2'(n);
      for (int i = 0; i < 36; i++) begin
        prof_tp_idx = 6'(i);
        #1;
        check(prof_tp_data == 16'(model['h1000+'h100*n+4*i]), $sformatf(
              "profile %0d parameter %0d on the read port", n, i));
      end
      for (int k = 0; k < 16; k++) begin
        logic [31:0] word;
        prof_mr_idx = 4'(k);
        #1;
        word = model['h1000+'h100*n+'hC0+4*k];
        check(prof_mr_data == {word[31], word[15:8], word[7:0]}, $sformatf(
              "profile %0d mode register %0d on the read port", n, k));
      end
      check(prof_committed[n] == model['h1000+'h100*n+'hA0][0], $sformatf(
            "profile %0d commit bit", n));
    end
    prof_sel = 2'd3;
    prof_tp_idx = 0;
    #1;
    check(prof_tp_data == 0, "profile 3 reads zero on the read port");

    // The read port follows a write with the index held
    prof_sel = 2'd0;
    prof_tp_idx = 6'd5;
    prof_mr_idx = 4'd3;
    wr_ok(16'h1014, 32'h0000_BEEF);
    wr_ok(16'h10CC, 32'h8000_A5C3);
    #1;
    check(prof_tp_data == 16'hBEEF, "read port did not follow a parameter write");
    check(prof_mr_data == {1'b1, 8'hA5, 8'hC3}, "read port did not follow a mode-register write");

    // Refuse latencies outside their limits, in every profile and with the upper bits ignored
    for (int n = 0; n < 3; n++)
      for (int i = CHN_TP_RL; i <= CHN_TP_PHYWRDATA; i++) begin
        logic [15:0] addr = 16'(32'h1000 + 'h100 * n + 4 * i);
        int low = lat_min(int'(addr));
        wr_ok(addr, low);
        if (low > 0) wr_refused(addr, low - 1, "latency below the limit");
        if (low > 0) wr_refused(addr, 32'hFFFF_0000, "latency below the limit");
        wr_ok(addr, CHN_LAT_MAX);
        wr_refused(addr, CHN_LAT_MAX + 1, "latency past the limit");
        wr_refused(addr, 32'h0000_FFFF, "latency past the limit");
        wr_refused(addr, 32'hFFFF_0100, "latency past the limit");
        wr_ok(addr, 32'hFFFF_0000 | 32'(n + i));
        rd_expect(addr, 32'(n + i), "latency written with the upper bits set");
      end
    wr_ok(16'h1000 + 4 * CHN_TP_TRCD, 32'hFFFF);
    wr_ok(16'h1000 + 4 * CHN_TP_TWCKENL, CHN_LAT_MAX + 1);

    // Refuse writes to the profile being loaded
    prof_sel = 2'd1;
    prof_loading = 1;
    wr_refused(16'h1100, 32'h7777, "profile 1 loading");
    wr_refused(16'h1100 + 4 * 35, 32'h7777, "profile 1 loading");
    wr_refused(16'h11A0, 32'h1, "profile 1 loading");
    wr_refused(16'h11C0, 32'h8000_1234, "profile 1 loading");
    wr_refused(16'h11FC, 32'h8000_1234, "profile 1 loading");
    wr_ok(16'h1000, 32'h4321);
    wr_ok(16'h1200, 32'h4321);
    wr_ok(16'h12A0, 32'h1);
    apb_read(16'h1100, value, err);
    check(!err && value == model['h1100], "profile 1 readable while loading");
    prof_loading = 0;
    wr_ok(16'h1100, 32'h7777);
    rd_expect(16'h1100, 32'h7777, "profile 1 written after loading");
  endtask

  task automatic test_strobes();
    int init_pulses;
    int sw_pulses;
    $display("tb_regmap: start and switch strobes");
    init_pulses = 0;
    sw_pulses   = 0;
    fork
      begin : count_pulses
        forever begin
          @(posedge clk);
          if (ctl_init_start) init_pulses++;
          if (ctl_sw_req) begin
            sw_pulses++;
            check(ctl_sw_target == 2'd2, "switch target with the request");
          end
        end
      end
      begin
        wr_ok(CHN_REG_SWITCH, 32'h0000_0102);
        repeat (4) @(posedge clk);
        check(sw_pulses == 0, "switch request before init done was not ignored");
        wr_ok(CHN_REG_CTRL, 32'h1);
        repeat (4) @(posedge clk);
        check(init_pulses == 1, $sformatf("init start pulses %0d, expected 1", init_pulses));
        wr_ok(CHN_REG_CTRL, 32'h1);
        repeat (4) @(posedge clk);
        check(init_pulses == 1, "second init start not ignored");
        rd_expect(CHN_REG_CTRL, 0, "CTRL reads zero");
        st_init_done = 1;
        wr_ok(CHN_REG_SWITCH, 32'h0000_0102);
        repeat (4) @(posedge clk);
        check(sw_pulses == 1, $sformatf("switch pulses %0d, expected 1", sw_pulses));
        rd_expect(CHN_REG_SWITCH, 32'h2, "SWITCH reads target only");
        wr_ok(CHN_REG_SWITCH, 32'h0000_0002);
        repeat (4) @(posedge clk);
        check(sw_pulses == 1, "switch write without REQ pulsed");
      end
    join_any
    disable count_pulses;
  endtask

  task automatic test_status_interrupts();
    logic [31:0] value;
    bit err;
    $display("tb_regmap: status and interrupts");
    st_init_done = 0;
    repeat (3) @(posedge clk);
    wr_ok(CHN_REG_INT_ENABLE, 32'h0);
    wr_ok(CHN_REG_INT_STATUS, 32'h1F);
    rd_expect(CHN_REG_INT_STATUS, 32'h0, "INT_STATUS cleared");
    st_init_done = 1;
    st_sw_busy = 1;
    st_cur_rate = 2'd2;
    st_quiescent = 0;
    st_mr4_alarm = '0;
    st_mr4_alarm[NC-1] = 1'b1;
    st_drift_alarm = '0;
    st_hs_timeout = '0;
    st_sw_pending = 1;
    st_sw_pending_target = 2'd1;
    repeat (3) @(posedge clk);
    rd_expect(CHN_REG_STATUS, 32'h0000_052B, "STATUS fields");
    st_quiescent = 1;
    st_sw_busy = 0;
    st_cur_rate = 2'd1;
    st_mr4_alarm = 0;
    st_drift_alarm = '0;
    st_drift_alarm[0] = 1'b1;
    st_hs_timeout = '0;
    st_hs_timeout[NC] = 1'b1;
    st_sw_pending = 0;
    st_sw_pending_target = 2'd2;
    repeat (3) @(posedge clk);
    rd_expect(CHN_REG_STATUS, 32'h0000_02D5, "STATUS fields");
    st_drift_alarm = 0;
    st_hs_timeout  = 0;

    // Sticky bits from rising edges
    apb_read(CHN_REG_INT_STATUS, value, err);
    check(!err && value == 5'b11101, $sformatf("INT_STATUS after edges is %h", value));
    check(!irq, "irq without enables");
    wr_ok(CHN_REG_INT_ENABLE, 32'h04);
    repeat (3) @(posedge clk);
    check(irq, "irq with MR4 enabled");
    wr_ok(CHN_REG_INT_STATUS, 32'h04);
    repeat (3) @(posedge clk);
    check(!irq, "irq after clearing MR4");
    rd_expect(CHN_REG_INT_STATUS, 32'h19, "W1C clears only the written bit");

    // A level held high sets the bit once
    st_mr4_alarm = '0;
    st_mr4_alarm[0] = 1'b1;
    repeat (3) @(posedge clk);
    wr_ok(CHN_REG_INT_STATUS, 32'h1F);
    repeat (5) @(posedge clk);
    rd_expect(CHN_REG_INT_STATUS, 32'h0, "held level does not set again");
    st_mr4_alarm = 0;

    // Switch done pulse
    @(negedge clk);
    st_sw_done  = 1;
    st_blackout = 16'd77;
    @(negedge clk);
    st_sw_done = 0;
    wr_ok(CHN_REG_INT_ENABLE, 32'h02);
    repeat (3) @(posedge clk);
    check(irq, "irq on switch done");
    rd_expect(CHN_REG_INT_STATUS, 32'h02, "switch done bit");
    rd_expect(CHN_REG_CNT_SWITCHES, 32'd1, "switch count");
    rd_expect(CHN_REG_CNT_BLACKOUT_MAX, 32'd77, "blackout max");
    wr_ok(CHN_REG_INT_STATUS, 32'h02);
    wr_ok(CHN_REG_INT_ENABLE, 32'h00);
  endtask

  // Counter model
  longint m_rd_bytes[NP];
  longint m_wr_bytes[NP];
  longint m_lat_sum[NP];
  longint m_lat_count[NP];
  longint m_lat_max[NP];
  longint m_res[NC][5];
  longint m_switches;
  longint m_blackout;
  bit model_counting = 0;

  always @(posedge clk) begin
    if (model_counting && core_rst_n) begin
      for (int p = 0; p < NP; p++) begin
        if (stat_rd_beat[p]) m_rd_bytes[p] += 32;
        if (stat_wr_beat[p]) m_wr_bytes[p] += 32;
        if (stat_lat_valid[p]) begin
          m_lat_sum[p] += stat_lat_value[p*16+:16];
          m_lat_count[p]++;
          if (stat_lat_value[p*16+:16] > m_lat_max[p]) m_lat_max[p] = stat_lat_value[p*16+:16];
        end
      end
      for (int c = 0; c < NC; c++) begin
        int s;
        s = int'(stat_pstate[c*CHN_PST_W+:CHN_PST_W]);
        if (s < 5) m_res[c][s]++;
      end
      if (st_sw_done) begin
        m_switches++;
        if (st_blackout > m_blackout) m_blackout = st_blackout;
      end
    end
  end

  task automatic clear_model();
    for (int p = 0; p < NP; p++) begin
      m_rd_bytes[p]  = 0;
      m_wr_bytes[p]  = 0;
      m_lat_sum[p]   = 0;
      m_lat_count[p] = 0;
      m_lat_max[p]   = 0;
    end
    for (int c = 0; c < NC; c++) for (int s = 0; s < 5; s++) m_res[c][s] = 0;
    m_switches = 0;
    m_blackout = 0;
  endtask

  task automatic test_counters();
    $display("tb_regmap: traffic, latency, residency and switch counters");
    wr_ok(CHN_REG_CNT_CTRL, 32'h1);
    rd_expect(CHN_REG_CNT_SWITCHES, 0, "counters cleared");
    clear_model();
    @(negedge clk);
    model_counting = 1;
    for (int cycle = 0; cycle < 3000; cycle++) begin
      stat_rd_beat   = NP'($urandom);
      stat_wr_beat   = NP'($urandom);
      stat_lat_valid = NP'($urandom) & NP'($urandom);
      for (int p = 0; p < NP; p++) stat_lat_value[p*16+:16] = 16'($urandom);
      for (int c = 0; c < NC; c++) stat_pstate[c*CHN_PST_W+:CHN_PST_W] = 3'($urandom_range(0, 5));
      st_sw_done  = ($urandom_range(0, 49) == 0);
      st_blackout = 16'($urandom_range(0, 300));
      @(negedge clk);
    end
    stat_rd_beat = 0;
    stat_wr_beat = 0;
    stat_lat_valid = 0;
    st_sw_done = 0;
    for (int c = 0; c < NC; c++) stat_pstate[c*CHN_PST_W+:CHN_PST_W] = CHN_PST_RESET;
    @(negedge clk);
    model_counting = 0;
    for (int p = 0; p < NP; p++) begin
      int base = 'h2000 + 'h20 * p;
      rd_expect(16'(base + 'h00), 32'(m_rd_bytes[p]), $sformatf("port %0d read bytes", p));
      rd_expect(16'(base + 'h04), 32'(m_rd_bytes[p] >> 32), $sformatf("port %0d read bytes hi", p));
      rd_expect(16'(base + 'h08), 32'(m_wr_bytes[p]), $sformatf("port %0d write bytes", p));
      rd_expect(16'(base + 'h0C), 32'(m_wr_bytes[p] >> 32), $sformatf("port %0d write bytes hi", p
                ));
      rd_expect(16'(base + 'h10), 32'(m_lat_sum[p]), $sformatf("port %0d latency sum", p));
      rd_expect(16'(base + 'h14), 32'(m_lat_sum[p] >> 32), $sformatf("port %0d latency sum hi", p));
      rd_expect(16'(base + 'h18), 32'(m_lat_count[p]), $sformatf("port %0d latency count", p));
      rd_expect(16'(base + 'h1C), 32'(m_lat_max[p]), $sformatf("port %0d latency max", p));
    end
    for (int c = 0; c < NC; c++) begin
      for (int s = 0; s < 5; s++) begin
        rd_expect(16'('h2200 + 'h20 * c + 4 * s), 32'(m_res[c][s]), $sformatf(
                  "channel %0d residency %0d", c, s));
      end
    end
    rd_expect(CHN_REG_CNT_SWITCHES, 32'(m_switches), "switch count");
    rd_expect(CHN_REG_CNT_BLACKOUT_MAX, 32'(m_blackout), "longest blackout");

    // High words across a carry, latched by the low read. The counters are
    // preloaded just below the carry because 2^32 bytes take too long to move.
    @(negedge clk);
    u_regfile.u_cnt.rd_beats_q[2] = 59'h7FF_FFFE;
    u_regfile.u_cnt.wr_beats_q[1] = 59'h7FF_FFFF;
    u_regfile.u_cnt.lat_sum_q[0] = 64'h0000_0001_FFFF_FFF0;
    stat_rd_beat = NP'(3'b100);
    stat_wr_beat = NP'(3'b010);
    stat_lat_valid = NP'(3'b001);
    stat_lat_value = '0;
    stat_lat_value[0+:16] = 16'h0020;
    @(negedge clk);
    stat_wr_beat   = 0;
    stat_lat_valid = 0;
    repeat (2) @(negedge clk);
    stat_rd_beat = 0;
    rd_expect(16'h2044, 32'h0, "read high word before its low word is read");
    rd_expect(16'h2040, 32'h0000_0020, "read low word after the carry");
    rd_expect(16'h2044, 32'h1, "read high word latched by the low read");
    rd_expect(16'h202C, 32'h0, "write high word before its low word is read");
    rd_expect(16'h2028, 32'h0, "write low word after the carry");
    rd_expect(16'h202C, 32'h1, "write high word latched by the low read");
    rd_expect(16'h2014, 32'h0, "latency sum high word before its low word is read");
    rd_expect(16'h2010, 32'h0000_0010, "latency sum low word after the carry");
    rd_expect(16'h2014, 32'h2, "latency sum high word latched by the low read");
    wr_ok(CHN_REG_CNT_CTRL, 32'h1);
    rd_expect(16'h2044, 32'h0, "latched high word cleared");
    rd_expect(16'h2040, 32'h0, "low word cleared");
  endtask

  // APB reset alone, in the middle of a write
  task automatic test_apb_reset();
    logic [31:0] value;
    bit err;
    int took_effect = 0;
    int aborted_count = 0;
    $display("tb_regmap: APB reset alone in mid-transfer and first access after it");
    for (int trial = 0; trial < 24; trial++) begin
      logic [15:0] addr;
      logic [31:0] old_value;
      logic [31:0] new_value;
      bit aborted;
      logic [31:0] unused;
      int hold;
      addr = 16'h0504;
      old_value = model[addr];
      new_value = (old_value + 32'h111 * (trial + 1)) & 32'hFFFF;
      hold = trial % 12;
      fork
        apb_access(1, addr, new_value, 4'hF, unused, err, aborted);
        begin
          repeat (hold + 1) @(posedge pclk);
          #0.3;
          presetn = 0;
          repeat (1 + trial % 3) @(posedge pclk);
          #0.3;
          presetn = 1;
        end
      join

      // Access in the first cycle after reset
      apb_read(addr, value, err);
      check(!err, $sformatf("first read after APB reset refused (trial %0d)", trial));
      check(value == old_value || value == new_value, $sformatf(
            "register after APB reset is %h, neither %h nor %h", value, old_value, new_value));
      model[addr] = value;
      if (value == new_value) took_effect++;
      if (aborted) aborted_count++;
      wr_ok(16'h0508, 32'h0012_3456 + trial);
      rd_expect(16'h0508, 32'h0012_3456 + trial, "bridge works after APB reset");
      rd_expect(CHN_REG_ID, CHN_ID_VALUE, "ID after APB reset");
    end
    $display("tb_regmap: %0d of 24 interrupted writes took effect, %0d transfers abandoned",
             took_effect, aborted_count);
    check(took_effect > 0 && took_effect < 24, "APB reset trials never split both ways");
    check_fields("after APB resets");
  endtask

  // Core reset alone, during and between transfers
  task automatic test_core_reset();
    logic [31:0] value;
    bit err;
    bit aborted;
    int refused_count = 0;
    int applied_after = 0;
    bit cross_write_err = 0;
    $display("tb_regmap: core reset alone, PSLVERR while in reset, no stale acknowledge");
    for (int trial = 0; trial < 16; trial++) begin
      int delay;
      delay = trial * 3;
      fork
        begin
          if (trial % 2 == 0) begin
            apb_access(0, CHN_REG_ID, 32'd0, 4'h0, value, err, aborted);
            check(err ? value == 0 : value == CHN_ID_VALUE, $sformatf(
                  "read across a core reset returned %h err %0d", value, err));
          end else begin
            apb_access(1, CHN_REG_PWR_PD_IDLE, 32'h0000_0BAD + trial, 4'hF, value, err, aborted);
            cross_write_err = err;
          end
          if (err) refused_count++;
        end
        begin
          repeat (delay) @(posedge clk);
          #0.2;
          rst_n = 0;
          repeat ((trial < 8) ? 1 + trial % 3 : 5 + trial) @(posedge clk);
          #0.2;
          rst_n = 1;
        end
      join
      model_reset();

      // Access in the first cycle after the core reset ends
      apb_write(CHN_REG_GOV_WINDOW, 32'h0000_1234, err);
      if (!err) model['h504] = 32'h1234;
      wait_alive("a core reset");
      rd_expect(CHN_REG_GOV_WINDOW, model['h504], "first write after core reset");
      rd_expect(CHN_REG_INIT_TWAIT, 2000, "no stale acknowledge after core reset");
      if (trial % 2 == 1) begin
        logic [31:0] pd_idle;
        apb_read(CHN_REG_PWR_PD_IDLE, pd_idle, err);
        check(!err && (pd_idle == 64 || (!cross_write_err && pd_idle == 32'h0BAD + trial)),
              $sformatf(
              "write across a core reset: PD_IDLE %h after %s",
              pd_idle,
              cross_write_err ? "PSLVERR" : "OKAY"
              ));
        if (!err && pd_idle != 64) applied_after++;
        wr_ok(CHN_REG_PWR_PD_IDLE, 64);
      end
      rd_expect(CHN_REG_SCHED_POLICY, 3, "registers back at reset values");
    end

    $display(
        "tb_regmap: %0d of 16 accesses across a core reset were refused, %0d writes landed after it",
        refused_count, applied_after);
    check(refused_count > 0, "no read across a core reset was refused");

    // Every access while the core is held in reset is refused
    rst_n = 0;
    repeat (10) @(posedge pclk);
    apb_read(CHN_REG_ID, value, err);
    check(err && value == 0, "read while core in reset not refused");
    apb_write(CHN_REG_GOV_WINDOW, 32'h55, err);
    check(err, "write while core in reset not refused");
    rst_n = 1;
    model_reset();
    apb_read(CHN_REG_GOV_WINDOW, value, err);
    if (!err) check(value == 10000, "write during core reset took effect");
    wait_alive("a long core reset");
    rd_expect(CHN_REG_GOV_WINDOW, 10000, "write during core reset took effect");
  endtask

  // Back-to-back traffic, so an acknowledge still crossing meets the next setup
  task automatic test_back_to_back();
    logic [15:0] addrs[$];
    bit writes[$];
    logic [31:0] wdatas[$];
    logic [31:0] rdatas[$];
    bit errs[$];
    logic [15:0] targets[] = '{16'h0404, 16'h0504, 16'h0208, 16'h0304, 16'h0488};
    logic [31:0] expect_q[$];
    $display("tb_regmap: back-to-back transfers");
    for (int i = 0; i < 200; i++) begin
      logic [15:0] addr;
      logic [31:0] value;
      addr = targets[$urandom_range(0, targets.size()-1)];
      if ($urandom_range(0, 1)) begin
        value = 32'($urandom) & regs_mask(addr);
        addrs.push_back(addr);
        writes.push_back(1);
        wdatas.push_back(value);
        model[addr] = value;
        expect_q.push_back(32'd0);
      end else begin
        addrs.push_back(addr);
        writes.push_back(0);
        wdatas.push_back(32'd0);
        expect_q.push_back(model[addr]);
      end
    end
    apb_back_to_back(addrs, writes, wdatas, rdatas, errs);
    foreach (addrs[i]) begin
      check(!errs[i] && (writes[i] || rdatas[i] == expect_q[i]), $sformatf(
            "back-to-back transfer %0d to %h: data %h err %0d, expected %h",
            i,
            addrs[i],
            rdatas[i],
            errs[i],
            expect_q[i]
            ));
    end
  endtask

  // Random resets of either domain against random transfers
  task automatic test_reset_stress();
    int core_resets = 0;
    int apb_resets = 0;
    int trials = 200;
    void'($value$plusargs("reset_trials=%d", trials));
    $display("tb_regmap: %0d random resets of one domain at a time against transfers", trials);
    for (int trial = 0; trial < trials; trial++) begin
      bit core_side;
      bit do_write;
      bit err;
      bit aborted;
      logic [31:0] value;
      logic [31:0] old_value;
      logic [31:0] new_value;
      int delay;
      int hold;
      core_side = $urandom_range(0, 1);
      do_write = $urandom_range(0, 2) != 0;
      delay = $urandom_range(0, 40);
      hold = $urandom_range(1, 6);
      old_value = model['h404];
      new_value = 32'($urandom) & 32'hFFFF;
      fork
        begin
          if (do_write) apb_access(1, 16'h0404, new_value, 4'hF, value, err, aborted);
          else apb_access(0, CHN_REG_ID, 32'd0, 4'h0, value, err, aborted);
        end
        begin
          if (core_side) begin
            repeat (delay) @(posedge clk);
            #0.2;
            rst_n = 0;
            repeat (hold) @(posedge clk);
            #0.2;
            rst_n = 1;
          end else begin
            repeat (delay / 3) @(posedge pclk);
            #0.3;
            presetn = 0;
            repeat (hold) @(posedge pclk);
            #0.3;
            presetn = 1;
          end
        end
      join

      // Outcome of the interrupted transfer
      if (!do_write && !aborted) begin
        check(err ? value == 0 : value == CHN_ID_VALUE, $sformatf(
              "stress trial %0d: read returned %h err %0d", trial, value, err));
      end
      if (core_side) begin
        core_resets++;
        model_reset();
        for (int attempt = 0; attempt < 20; attempt++) begin
          apb_read(16'h0404, value, err);
          if (!err) break;
          check(value == 0, "refused read returned data");
        end
        check(!err && (value == 64 || (do_write && !aborted && !err && value == new_value)),
              $sformatf("stress trial %0d: PD_IDLE %h after core reset", trial, value));
        model['h404] = value;
      end else begin
        apb_resets++;
        apb_read(16'h0404, value, err);
        check(!err, $sformatf("stress trial %0d: first read after APB reset refused", trial));
        check(value == old_value || (do_write && value == new_value), $sformatf(
              "stress trial %0d: PD_IDLE %h after APB reset, old %h new %h",
              trial,
              value,
              old_value,
              new_value
              ));
        model['h404] = value;
      end
      rd_expect(CHN_REG_ID, CHN_ID_VALUE, "ID after a stress trial");
    end
    $display("tb_regmap: %0d core resets and %0d APB resets survived", core_resets, apb_resets);
  endtask

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  initial begin
    build_regs();
    build_fields();
    model_reset();
    test_header();

    repeat (3) @(posedge pclk);
    presetn = 1;
    rst_n   = 1;
    wait_alive("power-on");

    test_reset_values("after power-on");
    test_read_write();
    test_errors();
    test_profiles();
    test_strobes();
    test_status_interrupts();
    test_counters();
    test_back_to_back();
    test_apb_reset();
    st_init_done = 0;
    test_core_reset();
    test_reset_stress();
    rst_n = 0;
    repeat (4) @(posedge clk);
    rst_n = 1;
    model_reset();
    wait_alive("the final core reset");
    test_reset_values("after core reset");

    $display("tb_regmap: %0d checks, %0d failed", checks, errors);
    if (errors == 0) $display("PASS tb_regmap");
    else begin
      $display("FAIL tb_regmap: %0d errors", errors);
      $error("tb_regmap failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #20ms;
    $display("FAIL tb_regmap: watchdog expired");
    $error("tb_regmap watchdog expired");
    $finish;
  end

endmodule
