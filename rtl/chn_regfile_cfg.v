// Configuration registers

module chn_regfile_cfg #(
    parameter integer NUM_PORTS = 6,
    parameter integer RQ_DEPTH  = 64,
    parameter integer WQ_DEPTH  = RQ_DEPTH / 2,
    parameter integer CAP_RESET = 16
) (
    clk,
    rst_n,
    reg_addr,
    reg_wdata,
    wr_en,
    word_hit,
    map_hit,
    switch_hit,
    port_hit,
    cap_hit,
    rd_data,
    int_enable,
    sw_target,
    cfg_map,
    cfg_port,
    cfg_sched,
    cfg_ref,
    cfg_pwr,
    cfg_phy,
    cfg_gov,
    cfg_init
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NP = NUM_PORTS;

  input wire clk;
  input wire rst_n;

  // Register access
  input wire [15:0] reg_addr;
  input wire [31:0] reg_wdata;
  input wire wr_en;
  output wire word_hit;
  output wire map_hit;
  output wire switch_hit;
  output wire port_hit;
  output wire cap_hit;
  output wire [31:0] rd_data;

  // Interrupt enables and switch target
  output wire [CHN_INT_W-1:0] int_enable;
  output wire [CHN_RATE_W-1:0] sw_target;

  // Configuration buses
  output wire [CHN_CM_W-1:0] cfg_map;
  output wire [NP*CHN_CP_W-1:0] cfg_port;
  output wire [CHN_CS_W-1:0] cfg_sched;
  output wire [CHN_CR_W-1:0] cfg_ref;
  output wire [CHN_CW_W-1:0] cfg_pwr;
  output wire [CHN_CY_W-1:0] cfg_phy;
  output wire [CHN_CG_W-1:0] cfg_gov;
  output wire [CHN_CI_W-1:0] cfg_init;

  // Global read-write registers, one word each
  localparam integer RW_INT_ENABLE = 0;
  localparam integer RW_SWITCH = 1;
  localparam integer RW_INIT_CFG = 2;
  localparam integer RW_INIT_TRESET = 3;
  localparam integer RW_INIT_TWAIT = 4;
  localparam integer RW_HS_TIMEOUT = 5;
  localparam integer RW_MAP_CH = 6;
  localparam integer RW_MAP_BG0 = 7;
  localparam integer RW_MAP_BG1 = 8;
  localparam integer RW_MAP_BA0 = 9;
  localparam integer RW_MAP_BA1 = 10;
  localparam integer RW_MAP_POS = 11;
  localparam integer RW_MAP_CAPACITY = 12;
  localparam integer RW_SCHED_WMARK = 13;
  localparam integer RW_SCHED_BATCH = 14;
  localparam integer RW_SCHED_STARVE = 15;
  localparam integer RW_SCHED_POLICY = 16;
  localparam integer RW_REF_CTRL = 17;
  localparam integer RW_REF_INTERVAL = 18;
  localparam integer RW_REF_LIMITS = 19;
  localparam integer RW_MR4_INTERVAL = 20;
  localparam integer RW_RFM_RAA = 21;
  localparam integer RW_PWR_CTRL = 22;
  localparam integer RW_PWR_PD_IDLE = 23;
  localparam integer RW_PWR_SR_IDLE = 24;
  localparam integer RW_PWR_SRPD_IDLE = 25;
  localparam integer RW_PWR_DS_IDLE = 26;
  localparam integer RW_PWR_WAKE = 27;
  localparam integer RW_PWR_WCK_IDLE = 28;
  localparam integer RW_PHY_CTRLUPD = 29;
  localparam integer RW_PHY_OSC_INTERVAL = 30;
  localparam integer RW_PHY_OSC_THRESH = 31;
  localparam integer RW_PHY_OSC_RUNTIME = 32;
  localparam integer RW_GOV_CTRL = 33;
  localparam integer RW_GOV_WINDOW = 34;
  localparam integer RW_GOV_THRESH = 35;
  localparam integer NUM_RW = 36;

  // Per-port read-write registers
  localparam integer PW_CLASS = 0;
  localparam integer PW_RD_RATE = 1;
  localparam integer PW_RD_BURST = 2;
  localparam integer PW_WR_RATE = 3;
  localparam integer PW_WR_BURST = 4;
  localparam integer PW_AGE_BOUND = 5;
  localparam integer PW_CAP = 6;
  localparam integer NUM_PW = 7;
  localparam integer PW_IDX_W = $clog2(NP * NUM_PW);

  // Cap reset values clamped to the queue depths
  localparam integer RD_CAP_RESET = (CAP_RESET > RQ_DEPTH) ? RQ_DEPTH : CAP_RESET;
  localparam integer WR_CAP_RESET = (CAP_RESET > WQ_DEPTH) ? WQ_DEPTH : CAP_RESET;

  // Offset of each global register
  function [15:0] rw_offset;
    input integer index;
    begin
      case (index)
        RW_INT_ENABLE: rw_offset = CHN_REG_INT_ENABLE;
        RW_SWITCH: rw_offset = CHN_REG_SWITCH;
        RW_INIT_CFG: rw_offset = CHN_REG_INIT_CFG;
        RW_INIT_TRESET: rw_offset = CHN_REG_INIT_TRESET;
        RW_INIT_TWAIT: rw_offset = CHN_REG_INIT_TWAIT;
        RW_HS_TIMEOUT: rw_offset = CHN_REG_HS_TIMEOUT;
        RW_MAP_CH: rw_offset = CHN_REG_MAP_CH_MASK;
        RW_MAP_BG0: rw_offset = CHN_REG_MAP_BG0_MASK;
        RW_MAP_BG1: rw_offset = CHN_REG_MAP_BG1_MASK;
        RW_MAP_BA0: rw_offset = CHN_REG_MAP_BA0_MASK;
        RW_MAP_BA1: rw_offset = CHN_REG_MAP_BA1_MASK;
        RW_MAP_POS: rw_offset = CHN_REG_MAP_POS;
        RW_MAP_CAPACITY: rw_offset = CHN_REG_MAP_CAPACITY;
        RW_SCHED_WMARK: rw_offset = CHN_REG_SCHED_WMARK;
        RW_SCHED_BATCH: rw_offset = CHN_REG_SCHED_BATCH;
        RW_SCHED_STARVE: rw_offset = CHN_REG_SCHED_STARVE;
        RW_SCHED_POLICY: rw_offset = CHN_REG_SCHED_POLICY;
        RW_REF_CTRL: rw_offset = CHN_REG_REF_CTRL;
        RW_REF_INTERVAL: rw_offset = CHN_REG_REF_INTERVAL;
        RW_REF_LIMITS: rw_offset = CHN_REG_REF_LIMITS;
        RW_MR4_INTERVAL: rw_offset = CHN_REG_MR4_INTERVAL;
        RW_RFM_RAA: rw_offset = CHN_REG_RFM_RAA;
        RW_PWR_CTRL: rw_offset = CHN_REG_PWR_CTRL;
        RW_PWR_PD_IDLE: rw_offset = CHN_REG_PWR_PD_IDLE;
        RW_PWR_SR_IDLE: rw_offset = CHN_REG_PWR_SR_IDLE;
        RW_PWR_SRPD_IDLE: rw_offset = CHN_REG_PWR_SRPD_IDLE;
        RW_PWR_DS_IDLE: rw_offset = CHN_REG_PWR_DS_IDLE;
        RW_PWR_WAKE: rw_offset = CHN_REG_PWR_WAKE;
        RW_PWR_WCK_IDLE: rw_offset = CHN_REG_PWR_WCK_IDLE;
        RW_PHY_CTRLUPD: rw_offset = CHN_REG_PHY_CTRLUPD;
        RW_PHY_OSC_INTERVAL: rw_offset = CHN_REG_PHY_OSC_INTERVAL;
        RW_PHY_OSC_THRESH: rw_offset = CHN_REG_PHY_OSC_THRESH;
        RW_PHY_OSC_RUNTIME: rw_offset = CHN_REG_PHY_OSC_RUNTIME;
        RW_GOV_CTRL: rw_offset = CHN_REG_GOV_CTRL;
        RW_GOV_WINDOW: rw_offset = CHN_REG_GOV_WINDOW;
        default: rw_offset = CHN_REG_GOV_THRESH;
      endcase
    end
  endfunction

  // Writable bits of each global register
  function [31:0] rw_mask;
    input integer index;
    begin
      case (index)
        RW_INT_ENABLE: rw_mask = 32'h0000_001F;
        RW_SWITCH: rw_mask = 32'h0000_0003;
        RW_INIT_CFG: rw_mask = 32'h0000_0033;
        RW_INIT_TRESET: rw_mask = 32'h000F_FFFF;
        RW_INIT_TWAIT: rw_mask = 32'h000F_FFFF;
        RW_HS_TIMEOUT: rw_mask = 32'h0000_FFFF;
        RW_MAP_CH: rw_mask = 32'h3FFF_FFFF;
        RW_MAP_BG0: rw_mask = 32'h3FFF_FFFF;
        RW_MAP_BG1: rw_mask = 32'h3FFF_FFFF;
        RW_MAP_BA0: rw_mask = 32'h3FFF_FFFF;
        RW_MAP_BA1: rw_mask = 32'h3FFF_FFFF;
        RW_MAP_POS: rw_mask = 32'h0000_1F1F;
        RW_MAP_CAPACITY: rw_mask = 32'h7FFF_FFFF;
        RW_SCHED_WMARK: rw_mask = 32'h0000_7F7F;
        RW_SCHED_BATCH: rw_mask = 32'hFFFF_FFFF;
        RW_SCHED_STARVE: rw_mask = 32'h0000_0FFF;
        RW_SCHED_POLICY: rw_mask = 32'h0000_0003;
        RW_REF_CTRL: rw_mask = 32'h0000_000F;
        RW_REF_INTERVAL: rw_mask = 32'h0000_FFFF;
        RW_REF_LIMITS: rw_mask = 32'h0000_0F0F;
        RW_MR4_INTERVAL: rw_mask = 32'h00FF_FFFF;
        RW_RFM_RAA: rw_mask = 32'hFFFF_FFFF;
        RW_PWR_CTRL: rw_mask = 32'h0000_001F;
        RW_PWR_PD_IDLE: rw_mask = 32'h0000_FFFF;
        RW_PWR_SR_IDLE: rw_mask = 32'h00FF_FFFF;
        RW_PWR_SRPD_IDLE: rw_mask = 32'h00FF_FFFF;
        RW_PWR_DS_IDLE: rw_mask = 32'h00FF_FFFF;
        RW_PWR_WAKE: rw_mask = 32'h000F_0FFF;
        RW_PWR_WCK_IDLE: rw_mask = 32'h0000_0FFF;
        RW_PHY_CTRLUPD: rw_mask = 32'h00FF_FFFF;
        RW_PHY_OSC_INTERVAL: rw_mask = 32'h00FF_FFFF;
        RW_PHY_OSC_THRESH: rw_mask = 32'h0000_FFFF;
        RW_PHY_OSC_RUNTIME: rw_mask = 32'h0000_FFFF;
        RW_GOV_CTRL: rw_mask = 32'h0000_01FF;
        RW_GOV_WINDOW: rw_mask = 32'h0000_FFFF;
        default: rw_mask = 32'h007F_FFFF;
      endcase
    end
  endfunction

  // Reset value of each global register
  function [31:0] rw_reset;
    input integer index;
    begin
      case (index)
        RW_INIT_CFG: rw_reset = 32'h0000_0010;
        RW_INIT_TRESET: rw_reset = 32'd200;
        RW_INIT_TWAIT: rw_reset = 32'd2000;
        RW_HS_TIMEOUT: rw_reset = 32'd4096;
        RW_MAP_CH: rw_reset = 32'h0000_0004;
        RW_MAP_BG0: rw_reset = 32'h0000_0001;
        RW_MAP_BG1: rw_reset = 32'h0000_0002;
        RW_MAP_BA0: rw_reset = 32'h0000_0008;
        RW_MAP_BA1: rw_reset = 32'h0000_0010;
        RW_MAP_POS: rw_reset = 32'h0000_0B05;
        RW_MAP_CAPACITY: rw_reset = 32'h0200_0000;
        RW_SCHED_WMARK: rw_reset = 32'h0000_0410;
        RW_SCHED_BATCH: rw_reset = 32'h2008_4008;
        RW_SCHED_STARVE: rw_reset = 32'd1024;
        RW_SCHED_POLICY: rw_reset = 32'h0000_0003;
        RW_REF_INTERVAL: rw_reset = 32'd1560;
        RW_REF_LIMITS: rw_reset = 32'h0000_0808;
        RW_MR4_INTERVAL: rw_reset = 32'd400000;
        RW_RFM_RAA: rw_reset = 32'h4020_C040;
        RW_PWR_PD_IDLE: rw_reset = 32'd64;
        RW_PWR_SR_IDLE: rw_reset = 32'd20000;
        RW_PWR_SRPD_IDLE: rw_reset = 32'd4000;
        RW_PWR_DS_IDLE: rw_reset = 32'd400000;
        RW_PWR_WAKE: rw_reset = 32'h0001_0000;
        RW_PWR_WCK_IDLE: rw_reset = 32'd32;
        RW_PHY_OSC_THRESH: rw_reset = 32'd16;
        RW_PHY_OSC_RUNTIME: rw_reset = 32'd256;
        RW_GOV_CTRL: rw_reset = 32'h0000_0084;
        RW_GOV_WINDOW: rw_reset = 32'd10000;
        RW_GOV_THRESH: rw_reset = 32'h0020_A010;
        default: rw_reset = 32'd0;
      endcase
    end
  endfunction

  // Writable bits and reset values of the port registers
  function [31:0] pw_mask;
    input integer index;
    begin
      case (index)
        PW_CLASS: pw_mask = 32'h0000_0007;
        PW_RD_RATE: pw_mask = 32'h0000_FFFF;
        PW_RD_BURST: pw_mask = 32'h0000_00FF;
        PW_WR_RATE: pw_mask = 32'h0000_FFFF;
        PW_WR_BURST: pw_mask = 32'h0000_00FF;
        PW_AGE_BOUND: pw_mask = 32'h0000_0FFF;
        default: pw_mask = 32'h0000_7F7F;
      endcase
    end
  endfunction

  function [31:0] pw_reset;
    input integer index;
    begin
      case (index)
        PW_RD_RATE: pw_reset = 32'h0000_8000;
        PW_RD_BURST: pw_reset = 32'd64;
        PW_WR_RATE: pw_reset = 32'h0000_8000;
        PW_WR_BURST: pw_reset = 32'd64;
        PW_AGE_BOUND: pw_reset = 32'd512;
        PW_CAP: pw_reset = (WR_CAP_RESET << 8) | RD_CAP_RESET;
        default: pw_reset = 32'd0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------

  wire aligned = (reg_addr[1:0] == 2'b00);

  // Global words
  reg [NUM_RW-1:0] rw_hit;
  integer h;

  always @* begin
    for (h = 0; h < NUM_RW; h = h + 1) begin
      rw_hit[h] = (reg_addr == rw_offset(h));
    end
  end

  assign word_hit = |rw_hit;
  assign map_hit = |rw_hit[RW_MAP_CAPACITY:RW_MAP_CH];
  assign switch_hit = rw_hit[RW_SWITCH];

  // Port words
  wire port_space = aligned && (reg_addr[15:11] == CHN_REG_PORT_BASE[15:11]);
  wire [4:0] port_idx = reg_addr[10:6];
  wire [3:0] port_word = reg_addr[5:2];
  assign port_hit = port_space && ({27'd0, port_idx} < NP) && ({28'd0, port_word} < NUM_PW);
  // Only the low bits of the flat index are ever nonzero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] port_flat = port_idx * NUM_PW + {28'd0, port_word};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PW_IDX_W-1:0] port_sel = port_flat[PW_IDX_W-1:0];

  // Cap word of a port
  assign cap_hit = ({28'd0, port_word} == PW_CAP);

  // ---------------------------------------------------------------------
  // Read value
  // ---------------------------------------------------------------------

  reg [31:0] rw_q[0:NUM_RW-1];
  reg [31:0] pw_q[0:NP*NUM_PW-1];
  reg [31:0] rd_value;
  integer r;

  always @* begin
    rd_value = 32'd0;
    if (|rw_hit) begin
      for (r = 0; r < NUM_RW; r = r + 1) begin
        if (rw_hit[r]) begin
          rd_value = rw_q[r];
        end
      end
    end else if (port_hit) begin
      rd_value = pw_q[port_sel];
    end
  end

  assign rd_data = rd_value;

  // ---------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------

  // Global words
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_RW; k = k + 1) begin
        rw_q[k] <= rw_reset(k);
      end
    end else if (wr_en) begin
      for (k = 0; k < NUM_RW; k = k + 1) begin
        if (rw_hit[k]) begin
          rw_q[k] <= reg_wdata & rw_mask(k);
        end
      end
    end
  end

  // Port words
  integer w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (w = 0; w < NP * NUM_PW; w = w + 1) begin
        pw_q[w] <= pw_reset(w % NUM_PW);
      end
    end else if (wr_en && port_hit) begin
      pw_q[port_sel] <= reg_wdata & pw_mask({28'd0, port_word});
    end
  end

  // Interrupt enables and switch target
  assign int_enable = rw_q[RW_INT_ENABLE][CHN_INT_W-1:0];
  assign sw_target = rw_q[RW_SWITCH][CHN_RATE_W-1:0];

  // ---------------------------------------------------------------------
  // Configuration buses
  // ---------------------------------------------------------------------

  // Address map
  assign cfg_map[CHN_CM_CH_MASK+:CHN_LADDR_W] = rw_q[RW_MAP_CH][CHN_LADDR_W-1:0];
  assign cfg_map[CHN_CM_BG0_MASK+:CHN_LADDR_W] = rw_q[RW_MAP_BG0][CHN_LADDR_W-1:0];
  assign cfg_map[CHN_CM_BG1_MASK+:CHN_LADDR_W] = rw_q[RW_MAP_BG1][CHN_LADDR_W-1:0];
  assign cfg_map[CHN_CM_BA0_MASK+:CHN_LADDR_W] = rw_q[RW_MAP_BA0][CHN_LADDR_W-1:0];
  assign cfg_map[CHN_CM_BA1_MASK+:CHN_LADDR_W] = rw_q[RW_MAP_BA1][CHN_LADDR_W-1:0];
  assign cfg_map[CHN_CM_COL_LSB+:5] = rw_q[RW_MAP_POS][4:0];
  assign cfg_map[CHN_CM_ROW_LSB+:5] = rw_q[RW_MAP_POS][12:8];
  assign cfg_map[CHN_CM_CAPACITY+:CHN_CM_CAPACITY_W] = rw_q[RW_MAP_CAPACITY][CHN_CM_CAPACITY_W-1:0];

  // Port regulators and caps
  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_port_cfg
      wire [CHN_CP_W-1:0] port_cfg;
      assign port_cfg[CHN_CP_GUARANTEED] = pw_q[gp*NUM_PW+PW_CLASS][0];
      assign port_cfg[CHN_CP_LAT_CRIT] = pw_q[gp*NUM_PW+PW_CLASS][1];
      assign port_cfg[CHN_CP_HARD_LIMIT] = pw_q[gp*NUM_PW+PW_CLASS][2];
      assign port_cfg[CHN_CP_RD_RATE+:CHN_CP_RATE_W] =
          pw_q[gp*NUM_PW+PW_RD_RATE][CHN_CP_RATE_W-1:0];
      assign port_cfg[CHN_CP_RD_BURST+:CHN_CP_BURST_W] =
          pw_q[gp*NUM_PW+PW_RD_BURST][CHN_CP_BURST_W-1:0];
      assign port_cfg[CHN_CP_WR_RATE+:CHN_CP_RATE_W] =
          pw_q[gp*NUM_PW+PW_WR_RATE][CHN_CP_RATE_W-1:0];
      assign port_cfg[CHN_CP_WR_BURST+:CHN_CP_BURST_W] =
          pw_q[gp*NUM_PW+PW_WR_BURST][CHN_CP_BURST_W-1:0];
      assign port_cfg[CHN_CP_AGE_BOUND+:CHN_CP_AGE_W] =
          pw_q[gp*NUM_PW+PW_AGE_BOUND][CHN_CP_AGE_W-1:0];
      assign port_cfg[CHN_CP_RD_CAP+:CHN_CP_CAP_W] = pw_q[gp*NUM_PW+PW_CAP][CHN_CP_CAP_W-1:0];
      assign port_cfg[CHN_CP_WR_CAP+:CHN_CP_CAP_W] = pw_q[gp*NUM_PW+PW_CAP][8+:CHN_CP_CAP_W];
      assign cfg_port[gp*CHN_CP_W+:CHN_CP_W] = port_cfg;
    end
  endgenerate

  // Scheduler
  assign cfg_sched[CHN_CS_WR_HI+:CHN_CS_WM_W] = rw_q[RW_SCHED_WMARK][6:0];
  assign cfg_sched[CHN_CS_WR_LO+:CHN_CS_WM_W] = rw_q[RW_SCHED_WMARK][14:8];
  assign cfg_sched[CHN_CS_RD_MIN+:CHN_CS_BATCH_W] = rw_q[RW_SCHED_BATCH][7:0];
  assign cfg_sched[CHN_CS_RD_MAX+:CHN_CS_BATCH_W] = rw_q[RW_SCHED_BATCH][15:8];
  assign cfg_sched[CHN_CS_WR_MIN+:CHN_CS_BATCH_W] = rw_q[RW_SCHED_BATCH][23:16];
  assign cfg_sched[CHN_CS_WR_MAX+:CHN_CS_BATCH_W] = rw_q[RW_SCHED_BATCH][31:24];
  assign cfg_sched[CHN_CS_STARVE+:CHN_CS_STARVE_W] = rw_q[RW_SCHED_STARVE][11:0];
  assign cfg_sched[CHN_CS_CLOSE_PAGE] = rw_q[RW_SCHED_POLICY][0];
  assign cfg_sched[CHN_CS_BG_INTERLEAVE] = rw_q[RW_SCHED_POLICY][1];

  // Refresh
  assign cfg_ref[CHN_CR_ENABLE] = rw_q[RW_REF_CTRL][0];
  assign cfg_ref[CHN_CR_PER_BANK] = rw_q[RW_REF_CTRL][1];
  assign cfg_ref[CHN_CR_MR4_EN] = rw_q[RW_REF_CTRL][2];
  assign cfg_ref[CHN_CR_RFM_EN] = rw_q[RW_REF_CTRL][3];
  assign cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = rw_q[RW_REF_INTERVAL][15:0];
  assign cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W] = rw_q[RW_REF_LIMITS][3:0];
  assign cfg_ref[CHN_CR_CREDIT+:CHN_CR_DEBT_W] = rw_q[RW_REF_LIMITS][11:8];
  assign cfg_ref[CHN_CR_MR4_INTERVAL+:CHN_CR_MR4_INTERVAL_W] = rw_q[RW_MR4_INTERVAL][23:0];
  assign cfg_ref[CHN_CR_RAA_IMT+:CHN_CR_RAA_W] = rw_q[RW_RFM_RAA][7:0];
  assign cfg_ref[CHN_CR_RAA_MMT+:CHN_CR_RAA_W] = rw_q[RW_RFM_RAA][15:8];
  assign cfg_ref[CHN_CR_RAA_DEC_REF+:CHN_CR_RAA_W] = rw_q[RW_RFM_RAA][23:16];
  assign cfg_ref[CHN_CR_RAA_DEC_RFM+:CHN_CR_RAA_W] = rw_q[RW_RFM_RAA][31:24];

  // Power
  assign cfg_pwr[CHN_CW_PD_EN] = rw_q[RW_PWR_CTRL][0];
  assign cfg_pwr[CHN_CW_SR_EN] = rw_q[RW_PWR_CTRL][1];
  assign cfg_pwr[CHN_CW_SRPD_EN] = rw_q[RW_PWR_CTRL][2];
  assign cfg_pwr[CHN_CW_DS_EN] = rw_q[RW_PWR_CTRL][3];
  assign cfg_pwr[CHN_CW_CG_EN] = rw_q[RW_PWR_CTRL][4];
  assign cfg_pwr[CHN_CW_PD_IDLE+:CHN_CW_PD_IDLE_W] = rw_q[RW_PWR_PD_IDLE][15:0];
  assign cfg_pwr[CHN_CW_SR_IDLE+:CHN_CW_IDLE_W] = rw_q[RW_PWR_SR_IDLE][23:0];
  assign cfg_pwr[CHN_CW_SRPD_IDLE+:CHN_CW_IDLE_W] = rw_q[RW_PWR_SRPD_IDLE][23:0];
  assign cfg_pwr[CHN_CW_DS_IDLE+:CHN_CW_IDLE_W] = rw_q[RW_PWR_DS_IDLE][23:0];
  assign cfg_pwr[CHN_CW_WAKE_AGE+:CHN_CW_WAKE_AGE_W] = rw_q[RW_PWR_WAKE][11:0];
  assign cfg_pwr[CHN_CW_WAKE_COUNT+:CHN_CW_WAKE_COUNT_W] = rw_q[RW_PWR_WAKE][19:16];
  assign cfg_pwr[CHN_CW_WCK_IDLE+:CHN_CW_WCK_IDLE_W] = rw_q[RW_PWR_WCK_IDLE][11:0];

  // PHY maintenance
  assign cfg_phy[CHN_CY_CTRLUPD+:CHN_CY_INTERVAL_W] = rw_q[RW_PHY_CTRLUPD][23:0];
  assign cfg_phy[CHN_CY_OSC_INTERVAL+:CHN_CY_INTERVAL_W] = rw_q[RW_PHY_OSC_INTERVAL][23:0];
  assign cfg_phy[CHN_CY_OSC_THRESH+:16] = rw_q[RW_PHY_OSC_THRESH][15:0];
  assign cfg_phy[CHN_CY_OSC_RUNTIME+:16] = rw_q[RW_PHY_OSC_RUNTIME][15:0];
  assign cfg_phy[CHN_CY_HS_TIMEOUT+:16] = rw_q[RW_HS_TIMEOUT][15:0];

  // Governor
  assign cfg_gov[CHN_CG_ENABLE] = rw_q[RW_GOV_CTRL][0];
  assign cfg_gov[CHN_CG_FLOOR+:2] = rw_q[RW_GOV_CTRL][2:1];
  assign cfg_gov[CHN_CG_CEILING+:2] = rw_q[RW_GOV_CTRL][4:3];
  assign cfg_gov[CHN_CG_QUIET+:4] = rw_q[RW_GOV_CTRL][8:5];
  assign cfg_gov[CHN_CG_WINDOW+:16] = rw_q[RW_GOV_WINDOW][15:0];
  assign cfg_gov[CHN_CG_LOW+:8] = rw_q[RW_GOV_THRESH][7:0];
  assign cfg_gov[CHN_CG_HIGH+:8] = rw_q[RW_GOV_THRESH][15:8];
  assign cfg_gov[CHN_CG_QUEUE_HI+:7] = rw_q[RW_GOV_THRESH][22:16];

  // Initialization
  assign cfg_init[CHN_CI_TRESET+:20] = rw_q[RW_INIT_TRESET][19:0];
  assign cfg_init[CHN_CI_TWAIT+:20] = rw_q[RW_INIT_TWAIT][19:0];
  assign cfg_init[CHN_CI_BOOT_PROF+:2] = rw_q[RW_INIT_CFG][1:0];
  assign cfg_init[CHN_CI_FSP1_PROF+:2] = rw_q[RW_INIT_CFG][5:4];

endmodule
