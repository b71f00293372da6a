// LPDDR5 PHY model for one channel

// Knobs: HS_LAT_MAX bounds every handshake answer, RD_DELAY_MAX the read return (cycles after
// the enable, at most 16), RELOCK_MIN/MAX the relock of a frequency change (+PHY_RELOCK_MIN=N
// and +PHY_RELOCK_MAX=N set them at run time). +PHY_CTRLUPD_ACK_MIN=N and +PHY_CTRLUPD_ACK_MAX=N
// bound the wait from dfi_ctrlupd_req to dfi_ctrlupd_ack, and +PHY_RD_DELAY=N fixes the read
// return at N cycles after the enable. PHYUPD_INTERVAL > 0
// (or set_phyupd()) raises PHY updates about that often, request_phyupd() raises one at once, and
// set_phyupd_window() sets the cycles from dfi_phyupd_ack to the drop of the request. LP_NOACK_PCT
// leaves that share of low-power requests unanswered. START_INIT starts the PHY and device initialized at START_RATE.
module chn_phy_model
  import chn_dv_pkg::*;
#(
    parameter int CH = 0,
    parameter int SEED = 1,
    parameter bit START_INIT = 1'b1,
    parameter int START_RATE = 0,
    parameter int HS_LAT_MAX = 8,
    parameter int RD_DELAY_MAX = 16,
    parameter int RELOCK_MIN = 20,
    parameter int RELOCK_MAX = 200,
    parameter int PHYUPD_INTERVAL = 0,
    parameter int LP_NOACK_PCT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic dfi_reset_n,
    input logic [CHN_PHASES*CHN_CMD_W-1:0] dfi_cmd,
    input logic [CHN_PHASES*CHN_BG_W-1:0] dfi_bg,
    input logic [CHN_PHASES*CHN_BA_W-1:0] dfi_ba,
    input logic [CHN_PHASES*CHN_ROW_W-1:0] dfi_row,
    input logic [CHN_PHASES*CHN_COL_W-1:0] dfi_col,
    input logic [CHN_PHASES-1:0] dfi_bl16,
    input logic [CHN_PHASES-1:0] dfi_half,
    input logic [CHN_PHASES-1:0] dfi_ap,
    input logic [CHN_PHASES*CHN_MA_W-1:0] dfi_ma,
    input logic [CHN_PHASES*CHN_OP_W-1:0] dfi_op,
    input logic [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_wrdata,
    input logic [CHN_PHASES*CHN_PH_BE_W-1:0] dfi_wrdata_be,
    input logic [CHN_PHASES-1:0] dfi_wrdata_en,
    input logic [CHN_PHASES-1:0] dfi_rddata_en,
    output logic [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_rddata,
    output logic [CHN_PHASES-1:0] dfi_rddata_valid,
    input logic dfi_init_start,
    output logic dfi_init_complete,
    input logic [CHN_RATE_W-1:0] dfi_frequency,
    input logic dfi_lp_req,
    input logic [CHN_LP_WAKE_W-1:0] dfi_lp_wakeup,
    output logic dfi_lp_ack,
    output logic dfi_phyupd_req,
    input logic dfi_phyupd_ack,
    input logic dfi_ctrlupd_req,
    output logic dfi_ctrlupd_ack,
    input logic dfi_retrain_req,
    output logic dfi_retrain_ack,
    input logic dfi_wck_en
);

  localparam int MAX_PRINT = 40;
  localparam int PHYUPD_WAIT_MAX = 20000;

  typedef struct {
    longint dev_tick;
    longint en_cycle;
  } rd_enable_t;

  typedef struct {
    logic [CHN_PH_DATA_W-1:0] data;
    longint cycle;
    longint dev_tick;
  } rd_beat_t;

  typedef struct {
    logic [CHN_PH_DATA_W-1:0] data;
    logic [CHN_PH_BE_W-1:0]   be;
  } wr_beat_t;

  logic [63:0] cycle;
  logic [1:0] rate_q;
  int errors;
  logic [31:0] rng;
  logic [31:0] rng_switch;

  // Expected DFI data slots and data on its way
  bit wr_expect[longint];
  bit rd_expect[longint];
  wr_beat_t wr_pending[longint];
  rd_enable_t rd_enables[$];
  rd_beat_t rd_out[$];
  longint last_return;
  int last_return_count;

  // Device data lanes
  logic [1:0] dev_wr_valid;
  logic [2*CHN_PH_DATA_W-1:0] dev_wr_data;
  logic [2*CHN_PH_BE_W-1:0] dev_wr_be;
  logic [1:0] dev_rd_valid;
  logic [2*CHN_PH_DATA_W-1:0] dev_rd_data;
  logic [2*64-1:0] dev_rd_tick;

  // Handshake state
  int init_wait;
  int relock_wait;
  int relock_min;
  int relock_max;
  int ctrlupd_ack_min;
  int ctrlupd_ack_max;
  int rd_delay_fixed;
  bit freq_change;
  logic [1:0] freq_target;
  logic init_start_q;
  logic [CHN_RATE_W-1:0] frequency_q;
  int lp_wait;
  bit lp_answer;
  logic lp_req_q;
  int ctrlupd_wait;
  logic ctrlupd_req_q;
  int retrain_wait;
  logic retrain_req_q;
  int phyupd_interval;
  int phyupd_timer;
  int phyupd_wait;
  int phyupd_drop;
  int phyupd_hold_min;
  int phyupd_hold_max;
  bit phyupd_now;
  logic phyupd_ack_q;

  // Utilization
  longint busy_slots;
  longint elapsed_ticks;

  function automatic void set_phyupd(int interval);
    phyupd_interval = interval;
    phyupd_timer = interval;
  endfunction

  // Raise a PHY update in the next cycle unless one is already requested
  function automatic void request_phyupd();
    phyupd_now = 1'b1;
  endfunction

  function automatic void set_phyupd_window(int hold_min, int hold_max);
    phyupd_hold_min = hold_min;
    phyupd_hold_max = hold_max;
  endfunction

  function automatic void util_reset();
    busy_slots = 0;
    elapsed_ticks = 0;
  endfunction

  // Busy data slots per elapsed slot, in percent
  function automatic real util_percent();
    real slots_elapsed;
    slots_elapsed = real'(elapsed_ticks) / real'(ticks_per_ck(int'(rate_q)));
    if (slots_elapsed == 0.0) return 0.0;
    return 100.0 * real'(busy_slots) / slots_elapsed;
  endfunction

  function automatic int error_count();
    return errors + u_device.error_count();
  endfunction

  function automatic int rate();
    return int'(rate_q);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_PRINT) $error("phy ch%0d @cycle %0d: %s", CH, cycle, msg);
  endfunction

  // Frequency changes draw from a generator without the channel number, so every channel relocks alike
  function automatic int rnd_switch(int lo, int hi);
    rng_switch ^= rng_switch << 13;
    rng_switch ^= rng_switch >> 17;
    rng_switch ^= rng_switch << 5;
    if (hi <= lo) return lo;
    return lo + int'(rng_switch % (hi - lo + 1));
  endfunction

  function automatic int rnd(int lo, int hi);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    if (hi <= lo) return lo;
    return lo + int'(rng % (hi - lo + 1));
  endfunction

  function automatic bit data_in_flight();
    return wr_expect.size() != 0 || rd_expect.size() != 0 || wr_pending.size() != 0 ||
        rd_enables.size() != 0 || rd_out.size() != 0;
  endfunction

  function automatic bit any_command();
    for (int p = 0; p < CHN_PHASES; p++)
    if (dfi_cmd[p*CHN_CMD_W+:CHN_CMD_W] != CHN_CMD_NOP) return 1'b1;
    return 1'b0;
  endfunction

  // Expected DFI slots of a column command
  function automatic void expect_slots(longint tick, bit is_write, bit is_bl16);
    int step[4];
    int lat;
    int tpc;
    step[0] = 0;
    step[1] = 1;
    step[2] = 4;
    step[3] = 5;
    tpc = ticks_per_ck(int'(rate_q));
    lat = tp(int'(rate_q), is_write ? CHN_TP_PHYWRDATA : CHN_TP_PHYRDEN);
    for (int k = 0; k < (is_bl16 ? 2 : 4); k++) begin
      longint s;
      s = tick + longint'(lat + step[k]) * tpc;
      if (wr_expect.exists(s) || rd_expect.exists(s))
        fail($sformatf("DFI data slot at tick %0d claimed twice", s));
      if (is_write) wr_expect[s] = 1'b1;
      else rd_expect[s] = 1'b1;
    end
  endfunction

  chn_lpddr5_model #(
      .CH(CH),
      .START_INIT(START_INIT),
      .START_RATE(START_RATE),
      .FSP1_RATE(START_RATE == 1 ? 0 : 1)
  ) u_device (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .rate(rate_q),
      .reset_n(dfi_reset_n),
      .wck_en(dfi_wck_en),
      .cmd(dfi_cmd),
      .bg(dfi_bg),
      .ba(dfi_ba),
      .row(dfi_row),
      .col(dfi_col),
      .bl16(dfi_bl16),
      .half(dfi_half),
      .upd_open(dfi_phyupd_ack || dfi_ctrlupd_req || dfi_ctrlupd_ack),
      .ap(dfi_ap),
      .ma(dfi_ma),
      .op(dfi_op),
      .wr_valid(dev_wr_valid),
      .wr_data(dev_wr_data),
      .wr_be(dev_wr_be),
      .rd_valid(dev_rd_valid),
      .rd_data(dev_rd_data),
      .rd_tick(dev_rd_tick)
  );

  initial begin
    ensure_sets();
    errors = 0;
    rng = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9) ^ (CH * 32'h85EB_CA6B);
    if (rng == 0) rng = 1;
    rng_switch = 32'h0BAD_5EED ^ (SEED * 32'h9E37_79B9);
    if (rng_switch == 0) rng_switch = 1;
    relock_min = RELOCK_MIN;
    void'($value$plusargs("PHY_RELOCK_MIN=%d", relock_min));
    relock_max = RELOCK_MAX;
    void'($value$plusargs("PHY_RELOCK_MAX=%d", relock_max));
    ctrlupd_ack_min = 2;
    ctrlupd_ack_max = HS_LAT_MAX + 1;
    void'($value$plusargs("PHY_CTRLUPD_ACK_MIN=%d", ctrlupd_ack_min));
    void'($value$plusargs("PHY_CTRLUPD_ACK_MAX=%d", ctrlupd_ack_max));
    rd_delay_fixed = 0;
    void'($value$plusargs("PHY_RD_DELAY=%d", rd_delay_fixed));
    phyupd_interval = PHYUPD_INTERVAL;
    phyupd_timer = PHYUPD_INTERVAL;
    phyupd_hold_min = 1;
    phyupd_hold_max = HS_LAT_MAX;
    phyupd_now = 1'b0;
    busy_slots = 0;
    elapsed_ticks = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      rate_q <= 2'(START_RATE);
      dfi_init_complete <= START_INIT;
      dfi_lp_ack <= 1'b0;
      dfi_phyupd_req <= 1'b0;
      dfi_ctrlupd_ack <= 1'b0;
      dfi_retrain_ack <= 1'b0;
      dfi_rddata <= '0;
      dfi_rddata_valid <= '0;
      dev_wr_valid <= '0;
      dev_wr_data <= '0;
      dev_wr_be <= '0;
      init_start_q <= 1'b0;
      frequency_q <= '0;
      lp_req_q <= 1'b0;
      ctrlupd_req_q <= 1'b0;
      retrain_req_q <= 1'b0;
      phyupd_ack_q <= 1'b0;
      init_wait = -1;
      relock_wait = -1;
      freq_change = 1'b0;
      lp_wait = -1;
      lp_answer = 1'b0;
      ctrlupd_wait = -1;
      retrain_wait = -1;
      phyupd_wait = -1;
      phyupd_drop = -1;
      wr_expect.delete();
      rd_expect.delete();
      wr_pending.delete();
      rd_enables.delete();
      rd_out.delete();
      last_return = -1;
      last_return_count = 0;
    end else begin
      longint base;
      int tpc;
      logic [CHN_PHASES*CHN_PH_DATA_W-1:0] rdata;
      logic [CHN_PHASES-1:0] rvalid;
      base = longint'(cycle) * 2;
      tpc  = ticks_per_ck(int'(rate_q));
      elapsed_ticks += 2;

      // Commands: record the data slots the PHY must see
      for (int p = 0; p < CHN_PHASES; p++) begin
        int c;
        c = int'(dfi_cmd[p*CHN_CMD_W+:CHN_CMD_W]);
        if (c == CHN_CMD_WR) expect_slots(base + p, 1'b1, dfi_bl16[p]);
        else if (c == CHN_CMD_RD) expect_slots(base + p, 1'b0, dfi_bl16[p]);
        else if (c == CHN_CMD_MRR) expect_slots(base + p, 1'b0, 1'b1);
      end
      // Same-cycle pairs: column command with a bank-wide or maintenance command
      for (int p = 0; p < CHN_PHASES; p++) begin
        int c;
        int o;
        c = int'(dfi_cmd[p*CHN_CMD_W+:CHN_CMD_W]);
        o = int'(dfi_cmd[(1-p)*CHN_CMD_W+:CHN_CMD_W]);
        if (c == CHN_CMD_RD || c == CHN_CMD_WR) begin
          if (o inside {CHN_CMD_MRR, CHN_CMD_MRW, CHN_CMD_PREA, CHN_CMD_REFAB, CHN_CMD_ZQSTART, CHN_CMD_ZQLATCH,
                        CHN_CMD_PDE, CHN_CMD_PDX, CHN_CMD_SRE, CHN_CMD_SRX, CHN_CMD_DSE, CHN_CMD_DSX})
            fail($sformatf("%s in one cycle with %s", cmd_name(o), cmd_name(c)));
          if (o inside {CHN_CMD_ACT, CHN_CMD_PRE, CHN_CMD_REFPB, CHN_CMD_RFMPB} &&
              dfi_bg[p*CHN_BG_W+:CHN_BG_W] == dfi_bg[(1-p)*CHN_BG_W+:CHN_BG_W] &&
              dfi_ba[p*CHN_BA_W+:CHN_BA_W] == dfi_ba[(1-p)*CHN_BA_W+:CHN_BA_W])
            fail($sformatf("%s to the bank of the %s in the same cycle", cmd_name(o), cmd_name(c)));
        end
        if (c inside {CHN_CMD_PDX, CHN_CMD_SRX, CHN_CMD_DSX} && dfi_lp_req)
          fail($sformatf("%s while dfi_lp_req is high", cmd_name(c)));
      end

      if (any_command()) begin
        if (dfi_init_start || !dfi_init_complete)
          fail("command during the init or frequency-change handshake");
        if (dfi_phyupd_ack) fail("command while PHY update is acknowledged");
        if (dfi_ctrlupd_req || dfi_ctrlupd_ack) fail("command during a controller update");
      end

      // Write data: exactly on the expected slots, then on to the device
      for (int p = 0; p < CHN_PHASES; p++) begin
        longint s;
        s = base + p;
        if (dfi_wrdata_en[p]) begin
          wr_beat_t w;
          busy_slots++;
          if (!wr_expect.exists(s))
            fail($sformatf("write data enable on phase %0d without a write", p));
          w.data = dfi_wrdata[p*CHN_PH_DATA_W+:CHN_PH_DATA_W];
          w.be = dfi_wrdata_be[p*CHN_PH_BE_W+:CHN_PH_BE_W];
          wr_pending[
              s+longint'(tp(int'(rate_q), CHN_TP_WL)-tp(int'(rate_q), CHN_TP_PHYWRDATA))*tpc] = w;
        end else if (wr_expect.exists(s)) fail($sformatf("write data missing on phase %0d", p));
        if (wr_expect.exists(s)) wr_expect.delete(s);

        if (dfi_rddata_en[p]) begin
          rd_enable_t e;
          busy_slots++;
          if (!rd_expect.exists(s))
            fail($sformatf("read data enable on phase %0d without a read", p));
          e.dev_tick = s +
              longint'(tp(int'(rate_q), CHN_TP_RL) - tp(int'(rate_q), CHN_TP_PHYRDEN)) * tpc;
          e.en_cycle = longint'(cycle);
          rd_enables.push_back(e);
        end else if (rd_expect.exists(s))
          fail($sformatf("read data enable missing on phase %0d", p));
        if (rd_expect.exists(s)) rd_expect.delete(s);
        if (dfi_rddata_en[p] && dfi_wrdata_en[p]) fail("read and write data enables on one phase");
      end

      // Present the device write slots of the next cycle
      for (int p = 0; p < CHN_PHASES; p++) begin
        longint s;
        s = base + 2 + p;
        if (wr_pending.exists(s)) begin
          dev_wr_valid[p] <= 1'b1;
          dev_wr_data[p*CHN_PH_DATA_W+:CHN_PH_DATA_W] <= wr_pending[s].data;
          dev_wr_be[p*CHN_PH_BE_W+:CHN_PH_BE_W] <= wr_pending[s].be;
          wr_pending.delete(s);
        end else begin
          dev_wr_valid[p] <= 1'b0;
          dev_wr_be[p*CHN_PH_BE_W+:CHN_PH_BE_W] <= '0;
        end
      end
      foreach (wr_pending[s])
      if (s < base + 2) begin
        fail($sformatf("write data for device slot %0d arrived too late for the device", s));
        wr_pending.delete(s);
      end

      // Device read beats: pair each with its enable and schedule the return
      for (int p = 0; p < CHN_PHASES; p++)
      if (dev_rd_valid[p]) begin
        longint t;
        t = longint'(dev_rd_tick[p*64+:64]);
        while (rd_enables.size() != 0 && rd_enables[0].dev_tick < t) begin
          fail($sformatf("read enable for device slot %0d got no data", rd_enables[0].dev_tick));
          void'(rd_enables.pop_front());
        end
        if (rd_enables.size() == 0 || rd_enables[0].dev_tick != t)
          fail($sformatf("device read slot %0d has no read enable", t));
        else begin
          rd_beat_t b;
          longint   lo;
          longint   hi;
          longint   r;
          lo = rd_enables[0].en_cycle + 1;
          if (lo < longint'(cycle) + 1) lo = longint'(cycle) + 1;
          hi = rd_enables[0].en_cycle + RD_DELAY_MAX;
          r  = rd_enables[0].en_cycle + (rd_delay_fixed > 0 ? rd_delay_fixed : rnd(1, RD_DELAY_MAX));
          if (r < lo) r = lo;
          if (r < last_return) r = last_return;
          if (r == last_return && last_return_count == 2) r = last_return + 1;
          if (r > hi) begin
            fail($sformatf(
                 "read return of the enable in cycle %0d cannot be met within %0d cycles",
                 rd_enables[0].en_cycle,
                 RD_DELAY_MAX
                 ));
          end
          if (r == last_return) last_return_count++;
          else last_return_count = 1;
          last_return = r;
          b.data = dev_rd_data[p*CHN_PH_DATA_W+:CHN_PH_DATA_W];
          b.cycle = r;
          b.dev_tick = t;
          rd_out.push_back(b);
          void'(rd_enables.pop_front());
        end
      end
      while (rd_enables.size() != 0 && rd_enables[0].dev_tick < base) begin
        fail($sformatf("read enable for device slot %0d got no data", rd_enables[0].dev_tick));
        void'(rd_enables.pop_front());
      end

      // Return read beats, phase 0 first
      rdata  = '0;
      rvalid = '0;
      for (int p = 0; p < CHN_PHASES; p++)
      if (rd_out.size() != 0 && rd_out[0].cycle == longint'(cycle) + 1) begin
        rvalid[p] = 1'b1;
        rdata[p*CHN_PH_DATA_W+:CHN_PH_DATA_W] = rd_out[0].data;
        u_device.read_returned(rd_out[0].dev_tick, longint'(cycle) + 1);
        void'(rd_out.pop_front());
      end
      dfi_rddata <= rdata;
      dfi_rddata_valid <= rvalid;

      // Init and frequency-change handshake
      init_start_q <= dfi_init_start;
      frequency_q <= dfi_frequency;
      if (dfi_init_start && !init_start_q) begin
        if (!dfi_init_complete) begin
          init_wait   = rnd(1, HS_LAT_MAX);
          freq_target = dfi_frequency;
          freq_change = 1'b0;
        end else begin
          if (u_device.pstate != CHN_PST_SR)
            fail($sformatf(
                 "frequency change requested with the device in %s",
                 u_device.pstate_name(
                     u_device.pstate
                 )
                 ));
          if (data_in_flight()) fail("frequency change requested with data in flight");
          freq_target = dfi_frequency;
          freq_change = 1'b1;
          init_wait   = rnd_switch(1, HS_LAT_MAX);
        end
      end
      if (dfi_init_start && init_start_q && dfi_frequency != frequency_q)
        fail("dfi_frequency changed during the handshake");
      if (!dfi_init_start && init_start_q && (!dfi_init_complete || init_wait >= 0 || relock_wait >= 0))
        fail("dfi_init_start dropped before dfi_init_complete");
      if (init_wait > 0) init_wait--;
      else if (init_wait == 0) begin
        init_wait = -1;
        if (freq_change) begin
          dfi_init_complete <= 1'b0;
          relock_wait = rnd_switch(relock_min, relock_max);
        end else begin
          rate_q <= freq_target;
          dfi_init_complete <= 1'b1;
        end
      end
      if (relock_wait > 0) relock_wait--;
      else if (relock_wait == 0) begin
        relock_wait = -1;
        rate_q <= freq_target;
        dfi_init_complete <= 1'b1;
      end

      // Low-power handshake
      lp_req_q <= dfi_lp_req;
      if (dfi_lp_req && !lp_req_q) begin
        if (dfi_lp_ack) fail("dfi_lp_req raised while dfi_lp_ack is still high");
        lp_answer = (rnd(0, 99) >= LP_NOACK_PCT);
        lp_wait   = rnd(1, HS_LAT_MAX);
      end
      if (!dfi_lp_req && lp_req_q) lp_wait = rnd(1, HS_LAT_MAX);
      if (lp_wait > 0) lp_wait--;
      else if (lp_wait == 0) begin
        lp_wait = -1;
        if (dfi_lp_req && lp_answer) dfi_lp_ack <= 1'b1;
        if (!dfi_lp_req) dfi_lp_ack <= 1'b0;
      end

      // Controller update handshake
      ctrlupd_req_q <= dfi_ctrlupd_req;
      if (dfi_ctrlupd_req && !ctrlupd_req_q) begin
        if (data_in_flight() || u_device.last_data_tick >= base)
          fail("dfi_ctrlupd_req raised with data in flight");
        // Cycles from the rise of the request to the rise of the acknowledge
        ctrlupd_wait = rnd(ctrlupd_ack_min, ctrlupd_ack_max) - 1;
      end
      if (!dfi_ctrlupd_req && ctrlupd_req_q) begin
        if (!dfi_ctrlupd_ack) fail("dfi_ctrlupd_req dropped before dfi_ctrlupd_ack");
        ctrlupd_wait = rnd(1, HS_LAT_MAX);
      end
      if (ctrlupd_wait > 0) ctrlupd_wait--;
      else if (ctrlupd_wait == 0) begin
        ctrlupd_wait = -1;
        dfi_ctrlupd_ack <= dfi_ctrlupd_req;
      end

      // Retraining handshake
      retrain_req_q <= dfi_retrain_req;
      if (dfi_retrain_req != retrain_req_q) begin
        if (!dfi_retrain_req && !dfi_retrain_ack)
          fail("dfi_retrain_req dropped before dfi_retrain_ack");
        retrain_wait = rnd(1, HS_LAT_MAX);
      end
      if (retrain_wait > 0) retrain_wait--;
      else if (retrain_wait == 0) begin
        retrain_wait = -1;
        dfi_retrain_ack <= dfi_retrain_req;
      end

      // PHY update requests
      phyupd_ack_q <= dfi_phyupd_ack;
      if (dfi_phyupd_ack && !dfi_phyupd_req && !phyupd_ack_q)
        fail("dfi_phyupd_ack without dfi_phyupd_req");
      if (dfi_phyupd_ack && !phyupd_ack_q && (data_in_flight() || u_device.last_data_tick >= base))
        fail("dfi_phyupd_ack raised with data in flight");
      if (!dfi_phyupd_ack && phyupd_ack_q && dfi_phyupd_req)
        fail("dfi_phyupd_ack dropped while dfi_phyupd_req is high");
      if (dfi_phyupd_ack && (dfi_wrdata_en != 0 || dfi_rddata_en != 0))
        fail("data enable while PHY update is acknowledged");
      if ((dfi_ctrlupd_req || dfi_ctrlupd_ack) && (dfi_wrdata_en != 0 || dfi_rddata_en != 0))
        fail("data enable during a controller update");
      if (phyupd_now && !dfi_phyupd_req && !dfi_phyupd_ack && dfi_init_complete && !dfi_init_start) begin
        dfi_phyupd_req <= 1'b1;
        phyupd_wait = 0;
      end else if (phyupd_interval > 0 && !dfi_phyupd_req && !dfi_phyupd_ack && dfi_init_complete &&
                   !dfi_init_start) begin
        if (phyupd_timer > 0) phyupd_timer--;
        else begin
          dfi_phyupd_req <= 1'b1;
          phyupd_wait  = 0;
          phyupd_timer = rnd(phyupd_interval / 2, phyupd_interval + phyupd_interval / 2);
        end
      end
      phyupd_now = 1'b0;
      if (dfi_phyupd_req) begin
        if (dfi_phyupd_ack && phyupd_drop < 0) phyupd_drop = rnd(phyupd_hold_min, phyupd_hold_max);
        if (!dfi_phyupd_ack) begin
          phyupd_wait++;
          if (phyupd_wait == PHYUPD_WAIT_MAX)
            fail($sformatf("PHY update not acknowledged in %0d cycles", PHYUPD_WAIT_MAX));
        end
        if (phyupd_drop > 0) phyupd_drop--;
        else if (phyupd_drop == 0) begin
          phyupd_drop = -1;
          dfi_phyupd_req <= 1'b0;
        end
      end

      cycle <= cycle + 1;
    end
  end

endmodule
