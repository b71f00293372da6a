// Port front end and reorder buffer testbench

`timescale 1ns / 1ps

module tb_chn_port #(
    parameter int NUM_CH = 2
);

  localparam int CM_W = 5 * 30 + 5 + 5 + 31;
  localparam int CAP_LINES = 1024;
  localparam int COL_LSB = 0;
  // With one channel the channel bit is ignored, so the row starts one bit lower
  localparam int ROW_LSB = (NUM_CH > 1) ? 11 : 10;
  localparam int WATCHDOG = 600000;

  // Hash masks, one-to-one with the column and row fields above
  localparam bit [29:0] CH_MASK = (30'd1 << 10) | (30'd1 << 3);
  localparam bit [29:0] BG0_MASK = (30'd1 << 8) | (30'd1 << 1);
  localparam bit [29:0] BG1_MASK = (30'd1 << 9) | (30'd1 << 12);
  localparam bit [29:0] BA0_MASK = (30'd1 << 6) | (30'd1 << 2);
  localparam bit [29:0] BA1_MASK = (30'd1 << 7) | (30'd1 << 13);

  localparam bit [1:0] OKAY = 2'd0;
  localparam bit [1:0] SLVERR = 2'd2;
  localparam bit [1:0] DECERR = 2'd3;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic init_done = 1'b0;
  always #1.25 clk = ~clk;

  // AXI
  logic [7:0] awid, arid;
  logic [35:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst;
  logic awvalid, arvalid;
  logic awlock, arlock;
  wire awready, arready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic wlast, wvalid;
  wire wready;
  wire [7:0] bid;
  wire [1:0] bresp;
  wire bvalid;
  logic bready;
  wire [7:0] rid;
  wire [255:0] rdata;
  wire [1:0] rresp;
  wire rlast, rvalid;
  logic rready;

  // Channel side
  wire rd_req_valid;
  logic rd_req_ready;
  wire rd_req_ch;
  wire [29:0] rd_req_lr;
  wire [6:0] rd_req_slot;
  wire wr_req_valid;
  logic wr_req_ready;
  wire wr_req_ch;
  wire [29:0] wr_req_lr;
  wire [511:0] wr_req_data;
  wire [63:0] wr_req_be;
  logic [NUM_CH-1:0] ret_valid;
  wire [NUM_CH-1:0] ret_ready;
  logic [NUM_CH*3-1:0] ret_port;
  logic [NUM_CH*7-1:0] ret_slot;
  logic [NUM_CH*512-1:0] ret_data;
  wire rob_wr_valid;
  wire [6:0] rob_wr_slot;
  wire [511:0] rob_wr_data;
  wire busy;
  wire stat_rd_beat, stat_wr_beat, stat_lat_valid;
  wire [15:0] stat_lat_value;

  wire [CM_W-1:0] cfg_map = {
    31'(CAP_LINES), 5'(ROW_LSB), 5'(COL_LSB), BA1_MASK, BA0_MASK, BG1_MASK, BG0_MASK, CH_MASK
  };

  chn_port #(
      .NUM_CH (NUM_CH),
      .PORT_ID(0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(awid),
      .s_axi_awaddr(awaddr),
      .s_axi_awlen(awlen),
      .s_axi_awsize(awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock(awlock),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
      .s_axi_awqos(4'd0),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata(wdata),
      .s_axi_wstrb(wstrb),
      .s_axi_wlast(wlast),
      .s_axi_wvalid(wvalid),
      .s_axi_wready(wready),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock(arlock),
      .s_axi_arcache(4'd0),
      .s_axi_arprot(3'd0),
      .s_axi_arqos(4'd0),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .cfg_map(cfg_map),
      .init_done(init_done),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_ch(rd_req_ch),
      .rd_req_lr(rd_req_lr),
      .rd_req_slot(rd_req_slot),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req_ch(wr_req_ch),
      .wr_req_lr(wr_req_lr),
      .wr_req_data(wr_req_data),
      .wr_req_be(wr_req_be),
      .rob_wr_valid(rob_wr_valid),
      .rob_wr_slot(rob_wr_slot),
      .rob_wr_data(rob_wr_data),
      .busy(busy),
      .stat_rd_beat(stat_rd_beat),
      .stat_wr_beat(stat_wr_beat),
      .stat_lat_valid(stat_lat_valid),
      .stat_lat_value(stat_lat_value)
  );

  chn_return_xbar #(
      .NUM_CH(NUM_CH),
      .NUM_PORTS(1)
  ) xbar (
      .clk(clk),
      .rst_n(rst_n),
      .ret_valid(ret_valid),
      .ret_ready(ret_ready),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data),
      .rob_wr_valid(rob_wr_valid),
      .rob_wr_slot(rob_wr_slot),
      .rob_wr_data(rob_wr_data)
  );

  // Burst records
  class Burst;
    bit is_write;
    int id;
    longint addr;
    int len;
    int size;
    int burst;
    bit [1:0] resp;
    int beats_sent;
    int beats_seen;
    longint accept_cycle;
    logic [255:0] data[$];
    logic [31:0] strb[$];
    logic [31:0] lanes[$];
    longint lines[$];
  endclass

  int errors = 0;
  longint cycle = 0;

  // Reference state
  logic [7:0] model_mem[longint];
  int line_rd_busy[longint];
  int line_wr_busy[longint];
  bit line_poison[longint];
  Burst rd_q[256][$];
  Burst wr_q[256][$];
  Burst w_q[$];
  int done_ids[$];
  int rd_out = 0;
  int wr_out = 0;

  // Channel responder state
  logic [511:0] dram[int];
  int pend_slot[NUM_CH][$];
  logic [511:0] pend_data[NUM_CH][$];
  int pend_key[NUM_CH][$];
  int hold_key = -1;
  bit slot_pending[128];
  int ret_idx[NUM_CH];

  // Stimulus knobs
  int rd_left = 0;
  int wr_left = 0;
  int rd_max_out = 24;
  int wr_max_out = 16;
  int p_rready = 80;
  int p_bready = 80;
  int p_req_ready = 75;
  int p_ret = 60;
  int p_w = 85;
  int p_addr = 60;
  int err_mix = 1;
  int fixed_id = -1;
  bit drive_first_cycle = 1'b0;
  bit full_strb = 1'b0;

  // Write line requests recorded for the line checks
  bit wl_on = 1'b0;
  int wl_key[$];
  logic [63:0] wl_be[$];
  logic [1:0] wl_bl[$];

  // Counters
  int n_rd_done = 0;
  int n_wr_done = 0;
  int n_rd_err = 0;
  int n_wr_err = 0;
  int n_lat = 0;
  int n_rd_beats = 0;
  int n_wr_beats = 0;
  int n_rd_lines = 0;
  int n_wr_lines = 0;
  int n_bl16 = 0;
  int n_types[3];
  int n_clash = 0;
  int n_w_early = 0;
  longint lat_expect[$];
  int n_stat_rd = 0;
  int n_stat_wr = 0;
  int n_hs_rd = 0;
  int n_hs_wr = 0;
  int last_clash_winner = -1;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL tb_chn_port: too many errors");
      $fatal(1);
    end
  endtask

  // Address map written from the specification
  function automatic int dram_key(longint line);
    bit [29:0] la = line[29:0];
    bit ch = (NUM_CH > 1) ? ^(la & CH_MASK) : 1'b0;
    bit [3:0] bank = {^(la & BG1_MASK), ^(la & BG0_MASK), ^(la & BA1_MASK), ^(la & BA0_MASK)};
    bit [5:0] col = 6'(la >> COL_LSB);
    bit [17:0] row = 18'(la >> ROW_LSB);
    return int'({ch, bank, row, col});
  endfunction

  function automatic int lr_key(bit ch, logic [29:0] lr);
    return int'({ch, lr[29:26], lr[25:8], lr[7:2]});
  endfunction

  // Power-on contents of a DRAM line
  function automatic logic [511:0] pattern(int key);
    logic [511:0] v;
    for (int b = 0; b < 64; b++) begin
      v[8*b+:8] = 8'((key * 37) ^ (key >> 7) ^ (b * 11) ^ 8'h5A);
    end
    return v;
  endfunction

  function automatic logic [7:0] mem_byte(longint a);
    if (model_mem.exists(a)) return model_mem[a];
    else begin
      logic [511:0] v = pattern(dram_key(a >> 6));
      return v[8*(a%64)+:8];
    end
  endfunction

  function automatic logic [511:0] dram_line(int key);
    if (dram.exists(key)) return dram[key];
    return pattern(key);
  endfunction

  // Beat address and active lanes by the AXI rules
  function automatic longint beat_addr(Burst b, int i);
    longint nbytes = 64'd1 << b.size;
    longint aligned = (b.addr / nbytes) * nbytes;
    longint total = nbytes * (b.len + 1);
    longint lower = (b.addr / total) * total;
    longint a;
    if (b.burst == 0) return b.addr;
    if (i == 0) return b.addr;
    a = aligned + i * nbytes;
    if (b.burst == 2 && a >= lower + total) a = a - total;
    return a;
  endfunction

  function automatic logic [31:0] beat_lanes(Burst b, int i);
    longint a = beat_addr(b, i);
    longint nbytes = 64'd1 << b.size;
    longint hi = (a / nbytes) * nbytes + nbytes - 1;
    logic [31:0] m = '0;
    for (longint x = a; x <= hi; x++) m[x%32] = 1'b1;
    return m;
  endfunction

  // Response a burst must get
  function automatic bit [1:0] expect_resp(Burst b);
    longint nbytes = 64'd1 << b.size;
    longint aligned = (b.addr / nbytes) * nbytes;
    longint last = aligned + nbytes * (b.len + 1) - 1;
    // A reserved burst type or a beat wider than the bus is refused like a bad burst
    if (b.burst == 3 || b.size > 5) return SLVERR;
    if (b.burst == 1 && (last / 4096) != (b.addr / 4096)) return SLVERR;
    if (b.burst == 2 && !(b.len == 1 || b.len == 3 || b.len == 7 || b.len == 15)) return SLVERR;
    for (int i = 0; i <= b.len; i++) begin
      longint a = beat_addr(b, i);
      if ((a >> 6) >= CAP_LINES) return DECERR;
      if ((((a / nbytes) * nbytes + nbytes - 1) >> 6) >= CAP_LINES) return DECERR;
    end
    return OKAY;
  endfunction

  function automatic void collect_lines(Burst b);
    b.lines.delete();
    if (b.resp != OKAY) return;
    for (int i = 0; i <= b.len; i++) begin
      longint l = beat_addr(b, i) >> 6;
      bit seen = 0;
      foreach (b.lines[k]) if (b.lines[k] == l) seen = 1;
      if (!seen) b.lines.push_back(l);
    end
  endfunction

  function automatic bit conflicts(Burst b);
    foreach (b.lines[k]) begin
      longint l = b.lines[k];
      if (line_poison.exists(l)) return 1;
      if (line_wr_busy.exists(l) && line_wr_busy[l] > 0) return 1;
      if (b.is_write && line_rd_busy.exists(l) && line_rd_busy[l] > 0) return 1;
    end
    return 0;
  endfunction

  function automatic void mark_lines(Burst b, int delta);
    foreach (b.lines[k]) begin
      longint l = b.lines[k];
      if (b.is_write) begin
        if (!line_wr_busy.exists(l)) line_wr_busy[l] = 0;
        line_wr_busy[l] += delta;
      end else begin
        if (!line_rd_busy.exists(l)) line_rd_busy[l] = 0;
        line_rd_busy[l] += delta;
      end
    end
  endfunction

  // Random burst of any type, size and length
  function automatic Burst make_burst(bit is_write);
    Burst b = new();
    int   r;
    b.is_write = is_write;
    b.id = (fixed_id >= 0) ? fixed_id : (($urandom % 10) < 7 ? $urandom % 4 : $urandom % 256);
    r = $urandom % 100;
    b.burst = (r < 60) ? 1 : (r < 85) ? 2 : 0;
    b.size = (($urandom % 2) == 0) ? 5 : $urandom % 6;
    if (b.burst == 1) begin
      r = $urandom % 100;
      b.len = (r < 70) ? $urandom % 8 : (r < 90) ? 8 + $urandom % 56 : 64 + $urandom % 192;
    end else if (b.burst == 2) begin
      r = $urandom % 4;
      b.len = (1 << (r + 1)) - 1;
      if (err_mix && ($urandom % 20) == 0) b.len = 2 + 2 * ($urandom % 7);
    end else begin
      b.len = $urandom % 16;
    end
    r = $urandom % 100;
    if (err_mix && r < 8) b.addr = CAP_LINES * 64 - 2048 + ($urandom % 8192);
    else b.addr = $urandom % (CAP_LINES * 64);
    if (b.burst == 2) b.addr = (b.addr >> b.size) << b.size;
    b.resp = expect_resp(b);
    collect_lines(b);
    return b;
  endfunction

  // Expected data of a read, taken when it is issued
  function automatic void snapshot(Burst b);
    for (int i = 0; i <= b.len; i++) begin
      longint a = beat_addr(b, i);
      longint base = (a / 32) * 32;
      logic [255:0] d = '0;
      logic [31:0] m = beat_lanes(b, i);
      if (b.resp == OKAY) begin
        for (int j = 0; j < 32; j++) if (m[j]) d[8*j+:8] = mem_byte(base + j);
      end
      b.data.push_back(d);
      b.lanes.push_back(m);
    end
  endfunction

  function automatic void fill_write(Burst b);
    for (int i = 0; i <= b.len; i++) begin
      logic [ 31:0] m = beat_lanes(b, i);
      logic [255:0] d;
      for (int j = 0; j < 8; j++) d[32*j+:32] = $urandom;
      if (!full_strb && ($urandom % 4) == 0) m = m & $urandom;
      b.data.push_back(d);
      b.strb.push_back(m);
    end
  endfunction

  // Apply a completed write to the reference memory in beat order
  function automatic void apply_write(Burst b);
    for (int i = 0; i <= b.len; i++) begin
      longint base = (beat_addr(b, i) / 32) * 32;
      for (int j = 0; j < 32; j++) if (b.strb[i][j]) model_mem[base+j] = b.data[i][8*j+:8];
    end
  endfunction

  // Every byte of the write must already be in the DRAM when B is sent
  task automatic check_admitted(Burst b);
    for (int i = 0; i <= b.len; i++) begin
      longint base = (beat_addr(b, i) / 32) * 32;
      for (int j = 0; j < 32; j++) begin
        if (b.strb[i][j]) begin
          longint a = base + j;
          logic [511:0] v = dram_line(dram_key(a >> 6));
          if (v[8*(a%64)+:8] !== model_mem[a]) begin
            fail($sformatf("B id %0h before its data reached the channel (addr %0h)", b.id, a));
            return;
          end
        end
      end
    end
  endtask

  // Pending AXI drives. W beats of a write may be offered before its AW.
  Burst ar_cur = null;
  Burst aw_cur = null;
  int   w_beat = 0;

  function automatic void clear_state();
    for (int i = 0; i < 256; i++) begin
      for (int k = 0; k < rd_q[i].size(); k++) mark_lines(rd_q[i][k], -1);
      for (int k = 0; k < wr_q[i].size(); k++) begin
        foreach (wr_q[i][k].lines[n]) line_poison[wr_q[i][k].lines[n]] = 1;
        mark_lines(wr_q[i][k], -1);
      end
      rd_q[i].delete();
      wr_q[i].delete();
    end
    if (ar_cur != null) mark_lines(ar_cur, -1);
    if (aw_cur != null) begin
      foreach (aw_cur.lines[n]) line_poison[aw_cur.lines[n]] = 1;
      mark_lines(aw_cur, -1);
    end
    ar_cur = null;
    aw_cur = null;
    w_q.delete();
    w_beat = 0;
    rd_out = 0;
    wr_out = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      pend_slot[c].delete();
      pend_data[c].delete();
      pend_key[c].delete();
      ret_idx[c] = -1;
    end
    for (int s = 0; s < 128; s++) slot_pending[s] = 0;
    lat_expect.delete();
    n_stat_rd = 0;
    n_stat_wr = 0;
    n_hs_rd = 0;
    n_hs_wr = 0;
    last_clash_winner = -1;
  endfunction

  // Cycle process: observe handshakes, then plan the next cycle
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      awvalid <= 1'b0;
      arvalid <= 1'b0;
      wvalid <= 1'b0;
      ret_valid <= '0;
      if (awready || arready) fail("AW or AR ready during reset");
      if (drive_first_cycle) begin
        // Present one access in the first cycle after reset
        ar_cur = make_burst(0);
        while (ar_cur.resp != OKAY || conflicts(ar_cur)) ar_cur = make_burst(0);
        mark_lines(ar_cur, 1);
        snapshot(ar_cur);
        rd_left = (rd_left > 0) ? rd_left - 1 : 0;
        arvalid <= 1'b1;
        arid <= 8'(ar_cur.id);
        araddr <= 36'(ar_cur.addr);
        arlen <= 8'(ar_cur.len);
        arsize <= 3'(ar_cur.size);
        arburst <= 2'(ar_cur.burst);
        arlock <= 1'b1;
        aw_cur = make_burst(1);
        while (aw_cur.resp != OKAY || conflicts(aw_cur)) aw_cur = make_burst(1);
        mark_lines(aw_cur, 1);
        fill_write(aw_cur);
        w_q.push_back(aw_cur);
        wr_left = (wr_left > 0) ? wr_left - 1 : 0;
        awvalid <= 1'b1;
        awid <= 8'(aw_cur.id);
        awaddr <= 36'(aw_cur.addr);
        awlen <= 8'(aw_cur.len);
        awsize <= 3'(aw_cur.size);
        awburst <= 2'(aw_cur.burst);
        awlock <= 1'b1;
        drive_first_cycle = 0;
      end
    end else begin
      if (!init_done && (awready || arready)) fail("AW or AR ready before init_done");

      // Read address handshake
      if (arvalid && arready) begin
        ar_cur.accept_cycle = cycle;
        rd_q[ar_cur.id].push_back(ar_cur);
        rd_out++;
        ar_cur = null;
      end

      // Write address handshake
      if (awvalid && awready) begin
        wr_q[aw_cur.id].push_back(aw_cur);
        wr_out++;
        aw_cur = null;
      end

      // Write data handshake
      if (wvalid && wready) begin
        automatic Burst b = w_q[0];
        n_wr_beats++;
        if (wlast !== (w_beat == b.len)) fail("testbench WLAST");
        w_beat++;
        b.beats_sent = w_beat;
        if (w_beat > b.len) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end
      end

      // Read data
      if (rvalid && rready) begin
        n_rd_beats++;
        if (rd_q[rid].size() == 0)
          fail($sformatf("R beat for id %0h with nothing outstanding", rid));
        else begin
          automatic Burst b = rd_q[rid][0];
          automatic int   k = b.beats_seen;
          if (rresp !== b.resp)
            fail($sformatf("R id %0h beat %0d resp %0d expected %0d", rid, k, rresp, b.resp));
          if (rlast !== (k == b.len)) fail($sformatf("R id %0h beat %0d RLAST %0b", rid, k, rlast));
          if (b.resp != OKAY) begin
            if (rdata !== '0) fail($sformatf("R id %0h error beat with data", rid));
          end else begin
            for (int j = 0; j < 32; j++) begin
              if (b.lanes[k][j] && rdata[8*j+:8] !== b.data[k][8*j+:8]) begin
                fail($sformatf(
                     "R id %0h addr %0h beat %0d lane %0d data %0h expected %0h",
                     rid,
                     b.addr,
                     k,
                     j,
                     rdata[8*j+:8],
                     b.data[k][8*j+:8]
                     ));
                break;
              end
            end
          end
          b.beats_seen++;
          if (b.beats_seen > b.len) begin
            done_ids.push_back(b.id);
            lat_expect.push_back(cycle - b.accept_cycle);
            void'(rd_q[rid].pop_front());
            mark_lines(b, -1);
            rd_out--;
            n_rd_done++;
            if (b.resp != OKAY) n_rd_err++;
          end
        end
      end

      // Write response
      if (bvalid && bready) begin
        if (wr_q[bid].size() == 0) fail($sformatf("B for id %0h with nothing outstanding", bid));
        else begin
          automatic Burst b = wr_q[bid][0];
          void'(wr_q[bid].pop_front());
          if (bresp !== b.resp)
            fail($sformatf("B id %0h resp %0d expected %0d", bid, bresp, b.resp));
          if (b.beats_sent <= b.len) fail($sformatf("B id %0h before its last W beat", bid));
          if (b.resp == OKAY) begin
            apply_write(b);
            check_admitted(b);
          end else n_wr_err++;
          mark_lines(b, -1);
          wr_out--;
          n_wr_done++;
        end
      end

      // Statistics outputs, one cycle after the handshake
      if (stat_lat_valid) begin
        n_lat++;
        if (lat_expect.size() == 0) fail("latency sample without a completed read");
        else begin
          automatic longint l = lat_expect.pop_front();
          automatic int want = (l > 65535) ? 65535 : int'(l);
          if (int'(stat_lat_value) != want)
            fail($sformatf("latency %0d expected %0d", stat_lat_value, want));
        end
      end
      n_stat_rd += int'(stat_rd_beat);
      n_stat_wr += int'(stat_wr_beat);
      n_hs_rd += int'(rvalid && rready);
      n_hs_wr += int'(wvalid && wready);

      // Channel: read line requests
      if (rd_req_valid && rd_req_ready) begin
        automatic int c = NUM_CH > 1 ? int'(rd_req_ch) : 0;
        automatic int key = lr_key(rd_req_ch, rd_req_lr);
        automatic logic [511:0] v = dram_line(key);
        n_rd_lines++;
        if (NUM_CH == 1 && rd_req_ch) fail("channel bit set with one channel");
        if (rd_req_lr[1]) begin
          n_bl16++;
          // Only the selected half is read for BL16
          if (rd_req_lr[0]) v[255:0] = {32{8'hEE}};
          else v[511:256] = {32{8'hEE}};
        end
        if (slot_pending[rd_req_slot]) fail($sformatf("slot %0d requested twice", rd_req_slot));
        slot_pending[rd_req_slot] = 1;
        pend_slot[c].push_back(rd_req_slot);
        pend_data[c].push_back(v);
        pend_key[c].push_back(key);
      end

      // Channel: write line requests
      if (wr_req_valid && wr_req_ready) begin
        automatic int key = lr_key(wr_req_ch, wr_req_lr);
        automatic logic [511:0] v = dram_line(key);
        n_wr_lines++;
        if (NUM_CH == 1 && wr_req_ch) fail("channel bit set with one channel");
        if (wl_on) begin
          wl_key.push_back(key);
          wl_be.push_back(wr_req_be);
          wl_bl.push_back(wr_req_lr[1:0]);
        end
        if (wr_req_lr[1]) begin
          n_bl16++;
          if (wr_req_lr[0] ? (wr_req_be[31:0] != 0) : (wr_req_be[63:32] != 0))
            fail("BL16 write with enables outside its half");
        end
        for (int j = 0; j < 64; j++) begin
          automatic bit in_half = !wr_req_lr[1] || (wr_req_lr[0] == (j >= 32));
          if (wr_req_be[j] && in_half) v[8*j+:8] = wr_req_data[8*j+:8];
        end
        dram[key] = v;
      end

      // Crossbar alternates between channels that return to one port together
      if (NUM_CH > 1 && ret_valid[0] && ret_valid[NUM_CH-1]) begin
        n_clash++;
        if (ret_ready[0] == ret_ready[NUM_CH-1]) fail("crossbar clash without exactly one grant");
        else if (last_clash_winner == int'(ret_ready[NUM_CH-1]))
          fail("crossbar gave one channel two clashes in a row");
        last_clash_winner = int'(ret_ready[NUM_CH-1]);
      end

      // Channel: line returns through the crossbar
      for (int c = 0; c < NUM_CH; c++) begin
        if (ret_valid[c] && ret_ready[c]) begin
          pend_slot[c].delete(ret_idx[c]);
          pend_data[c].delete(ret_idx[c]);
          pend_key[c].delete(ret_idx[c]);
          ret_idx[c] = -1;
        end
      end
      if (rob_wr_valid) slot_pending[rob_wr_slot] = 0;
    end

    // Plan the next cycle
    if (rst_n) begin
      // New reads
      if (ar_cur == null && rd_left > 0 && rd_out < rd_max_out && ($urandom % 100) < p_addr) begin
        automatic Burst b = make_burst(0);
        if (!conflicts(b)) begin
          mark_lines(b, 1);
          snapshot(b);
          ar_cur = b;
          rd_left--;
          n_types[b.burst%3]++;
        end
      end
      arvalid <= (ar_cur != null);
      if (ar_cur != null) begin
        arid <= 8'(ar_cur.id);
        araddr <= 36'(ar_cur.addr);
        arlen <= 8'(ar_cur.len);
        arsize <= 3'(ar_cur.size);
        arburst <= 2'(ar_cur.burst);
        arlock <= ar_cur.id[0];
      end

      // New writes
      if (aw_cur == null && wr_left > 0 && wr_out < wr_max_out && ($urandom % 100) < p_addr) begin
        automatic Burst b = make_burst(1);
        if (!conflicts(b)) begin
          mark_lines(b, 1);
          fill_write(b);
          aw_cur = b;
          w_q.push_back(b);
          wr_left--;
          n_types[b.burst%3]++;
        end
      end
      awvalid <= (aw_cur != null);
      if (aw_cur != null) begin
        awid <= 8'(aw_cur.id);
        awaddr <= 36'(aw_cur.addr);
        awlen <= 8'(aw_cur.len);
        awsize <= 3'(aw_cur.size);
        awburst <= 2'(aw_cur.burst);
        awlock <= aw_cur.id[1];
      end

      // Write data, held once offered
      if (w_q.size() > 0 && (wvalid && !wready || ($urandom % 100) < p_w)) begin
        wvalid <= 1'b1;
        wdata  <= w_q[0].data[w_beat];
        wstrb  <= w_q[0].strb[w_beat];
        wlast  <= (w_beat == w_q[0].len);
      end else begin
        wvalid <= 1'b0;
      end

      if (wvalid && w_q.size() > 0 && w_q[0] == aw_cur) n_w_early++;

      rready <= ($urandom % 100) < p_rready;
      bready <= ($urandom % 100) < p_bready;
      rd_req_ready <= ($urandom % 100) < p_req_ready;
      wr_req_ready <= ($urandom % 100) < p_req_ready;

      // Return lines out of order, held until taken, except a line being delayed
      for (int c = 0; c < NUM_CH; c++) begin
        if (ret_idx[c] < 0 && pend_slot[c].size() > 0 && ($urandom % 100) < p_ret) begin
          automatic int pick = $urandom % pend_slot[c].size();
          if (pend_key[c][pick] != hold_key) ret_idx[c] = pick;
        end
        ret_valid[c] <= (ret_idx[c] >= 0);
        if (ret_idx[c] >= 0) begin
          ret_port[3*c+:3] <= 3'd0;
          ret_slot[7*c+:7] <= 7'(pend_slot[c][ret_idx[c]]);
          ret_data[512*c+:512] <= pend_data[c][ret_idx[c]];
        end
      end
    end

    if (cycle > WATCHDOG) begin
      $display("FAIL tb_chn_port: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Wait for every outstanding burst, with a cycle bound
  task automatic drain(input string phase, input int limit);
    int waited = 0;
    while ((rd_left > 0 || wr_left > 0 || rd_out > 0 || wr_out > 0 || ar_cur != null ||
            aw_cur != null) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "%s: not drained after %0d cycles (reads %0d, writes %0d out)",
           phase,
           limit,
           rd_out,
           wr_out
           ));
    end
    repeat (20) @(posedge clk);
    if (busy) fail($sformatf("%s: busy after drain", phase));
    if (n_stat_rd != n_hs_rd || n_stat_wr != n_hs_wr) begin
      fail($sformatf(
           "%s: beat counts R %0d/%0d W %0d/%0d", phase, n_stat_rd, n_hs_rd, n_stat_wr, n_hs_wr));
    end
    if (lat_expect.size() != 0)
      fail($sformatf("%s: %0d latency samples missing", phase, lat_expect.size()));
    $display("[%0d] %s done: reads %0d (%0d errors), writes %0d (%0d errors), errors so far %0d",
             cycle, phase, n_rd_done, n_rd_err, n_wr_done, n_wr_err, errors);
  endtask

  // Directed burst on one ID
  task automatic push_read(int id, longint addr, int len, int size, int burst);
    Burst b = new();
    b.is_write = 0;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.burst = burst;
    b.resp = expect_resp(b);
    collect_lines(b);
    while (ar_cur != null || conflicts(b)) @(posedge clk);
    mark_lines(b, 1);
    snapshot(b);
    ar_cur = b;
    @(posedge clk);
  endtask

  task automatic push_write(int id, longint addr, int len, int size, int burst);
    Burst b = new();
    b.is_write = 1;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.burst = burst;
    b.resp = expect_resp(b);
    collect_lines(b);
    while (aw_cur != null || conflicts(b)) @(posedge clk);
    mark_lines(b, 1);
    fill_write(b);
    aw_cur = b;
    w_q.push_back(b);
    @(posedge clk);
  endtask

  // Wait for the pending AR to be taken, with a cycle bound
  task automatic wait_ar_taken(input string what, input int limit);
    int waited = 0;
    while (ar_cur != null && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (ar_cur != null) fail($sformatf("%s: AR not taken after %0d cycles", what, limit));
  endtask

  // Throughput with no backpressure
  task automatic measure(input bit is_write, input int len, input int burst = 1,
                         input longint offset = 0);
    int beats0 = is_write ? n_wr_beats : n_rd_beats;
    int lines_start = is_write ? n_wr_lines : n_rd_lines;
    longint c0;
    p_rready = 100;
    p_bready = 100;
    p_req_ready = 100;
    p_ret = 100;
    p_w = 100;
    p_addr = 100;
    rd_max_out = 32;
    wr_max_out = 32;
    // Count over a window in which the stream is kept full
    for (int k = 0; k < ((len > 1) ? 50 : 500); k++) begin
      if (k == ((len > 1) ? 15 : 100)) begin
        c0 = cycle;
        beats0 = is_write ? n_wr_beats : n_rd_beats;
      end
      if (k == ((len > 1) ? 45 : 450)) begin
        int  beats = (is_write ? n_wr_beats : n_rd_beats) - beats0;
        real rate = real'(beats) / real'(cycle - c0);
        $display("[%0d] %s throughput: %0d beats in %0d cycles, %0.3f per cycle", cycle,
                 is_write ? "W" : "R", beats, cycle - c0, rate);
        if (rate < 0.95) begin
          fail($sformatf("%s throughput %0.3f below one beat per cycle", is_write ? "W" : "R", rate
               ));
        end
      end
      if (len > 1) begin
        if (is_write) push_write(5, 64'h800 * (k % 32) + offset, len, 5, burst);
        else push_read(5, 64'h800 * (k % 32) + offset, len, 5, burst);
      end else begin
        if (is_write) push_write(k % 7, 64'h40 * k, len, 5, 1);
        else push_read(k % 7, 64'h40 * k, len, 5, 1);
      end
    end

    // Full-width aligned bursts need one request per line
    drain(is_write ? "write throughput" : "read throughput", 20000);
    begin
      int lines = (is_write ? n_wr_lines : n_rd_lines) - lines_start;
      int want = ((len > 1) ? 50 : 500) * (((len + 1) * 32) / 64);
      if (lines != want) fail($sformatf("%0d line requests for %0d full lines", lines, want));
    end
  endtask

  // One WRAP write alone must make one request per line, in the order of the lines' last beats,
  // with the enables of every beat in the line, and BL32 where both halves are enabled
  int wl_bursts = 0;
  int wl_lines = 0;

  task automatic wrap_write_lines(input longint addr, input int len, input int size);
    Burst b = new();
    longint lines[$];
    int last_beat[$];
    logic [63:0] be[$];
    int order[$];
    int waited = 0;
    string what;
    b.is_write = 1;
    b.id = 8'h60;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.burst = 2;
    b.resp = expect_resp(b);
    collect_lines(b);
    what = $sformatf("WRAP write at %0h, %0d beats of %0d bytes", addr, len + 1, 1 << size);
    if (b.resp != OKAY) begin
      fail($sformatf("%s: testbench burst not OKAY", what));
      return;
    end
    while (aw_cur != null || wr_out > 0 || conflicts(b)) @(posedge clk);
    wl_key.delete();
    wl_be.delete();
    wl_bl.delete();
    wl_on = 1;
    mark_lines(b, 1);
    fill_write(b);
    aw_cur = b;
    w_q.push_back(b);
    @(posedge clk);
    while ((aw_cur != null || wr_out > 0) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    wl_on = 0;
    if (waited >= 2000) begin
      fail($sformatf("%s: no B after 2000 cycles", what));
      return;
    end

    // Lines, last beats and enables by the AXI rules
    for (int i = 0; i <= len; i++) begin
      longint a = beat_addr(b, i);
      longint base = (a / 32) * 32;
      int k = -1;
      foreach (lines[n]) if (lines[n] == (a >> 6)) k = n;
      if (k < 0) begin
        lines.push_back(a >> 6);
        last_beat.push_back(i);
        be.push_back('0);
        k = lines.size() - 1;
      end
      last_beat[k] = i;
      for (int j = 0; j < 32; j++) if (b.strb[i][j]) be[k][(base%64)+j] = 1'b1;
    end
    for (int i = 0; i <= len; i++) foreach (last_beat[n]) if (last_beat[n] == i) order.push_back(n);

    if (wl_key.size() != lines.size()) begin
      fail($sformatf("%s: %0d line requests for %0d lines", what, wl_key.size(), lines.size()));
      return;
    end
    foreach (order[n]) begin
      int k = order[n];
      bit bl16 = (be[k][31:0] == '0) || (be[k][63:32] == '0);
      if (wl_key[n] != dram_key(lines[k]))
        fail($sformatf("%s: request %0d is not for line %0h", what, n, lines[k]));
      else if (wl_be[n] !== be[k])
        fail($sformatf("%s: line %0h enables %0h expected %0h", what, lines[k], wl_be[n], be[k]));
      else if (wl_bl[n][1] !== bl16)
        fail($sformatf("%s: line %0h as %s", what, lines[k], bl16 ? "BL32" : "BL16"));
      else if (bl16 && be[k] != '0 && wl_bl[n][0] !== (be[k][31:0] == '0))
        fail($sformatf("%s: line %0h BL16 of the wrong half", what, lines[k]));
    end
    wl_bursts++;
    wl_lines += lines.size();
  endtask

  initial begin
    int seed;
    // Take +seed=N when given, otherwise the simulator's own seed
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_chn_port: seed %0d, %0d channels", seed, NUM_CH);
    end else begin
      $display("tb_chn_port: simulator seed, %0d channels", NUM_CH);
    end
    awvalid = 0;
    awlock = 0;
    arlock = 0;
    arvalid = 0;
    wvalid = 0;
    bready = 0;
    rready = 0;
    rd_req_ready = 0;
    wr_req_ready = 0;
    ret_valid = '0;
    clear_state();
    #0.5 rst_n = 1'b0;

    // Reset, then hold init_done low with requests waiting
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    rd_left = 4;
    wr_left = 4;
    repeat (50) @(posedge clk);
    if (n_rd_done + n_wr_done != 0) fail("traffic before init_done");
    init_done <= 1'b1;
    drain("init", 20000);

    // Random traffic with backpressure everywhere
    rd_left = 1500;
    wr_left = 1500;
    drain("random mixed", 300000);

    // Heavy backpressure on R and B
    p_rready = 25;
    p_bready = 25;
    p_req_ready = 40;
    p_ret = 30;
    rd_left = 300;
    wr_left = 300;
    drain("slow responses", 300000);
    p_rready = 80;
    p_bready = 80;
    p_req_ready = 75;
    p_ret = 60;

    // Good and error bursts mixed on one ID
    $display("[%0d] errors on one ID", cycle);
    push_write(8'h21, 64'h1000, 15, 5, 1);
    push_write(8'h21, 64'h1FC0, 3, 5, 1);
    push_write(8'h21, 64'h2000, 0, 5, 1);
    push_write(8'h21, CAP_LINES * 64 + 64'h40, 1, 5, 1);
    push_write(8'h21, 64'h2100, 5, 4, 2);
    push_write(8'h21, 64'h2200, 1, 5, 1);
    push_read(8'h21, 64'h3000, 63, 5, 1);
    push_read(8'h21, 64'h3FE0, 1, 5, 1);
    push_read(8'h21, 64'h3000, 0, 2, 1);
    push_read(8'h21, CAP_LINES * 64 + 64'h100, 3, 5, 1);
    push_read(8'h21, 64'h3100, 2, 5, 2);
    push_read(8'h21, 64'h3200, 7, 3, 2);
    push_read(8'h21, CAP_LINES * 64, 0, 5, 1);
    push_read(8'h21, CAP_LINES * 64 - 64'h40, 1, 5, 1);
    push_write(8'h21, CAP_LINES * 64 - 64'h20, 1, 5, 1);
    push_write(8'h21, CAP_LINES * 64 - 64'h40, 1, 5, 1);
    push_read(8'h21, 64'h3000, 1, 6, 1);
    push_write(8'h21, 64'h3000, 1, 6, 1);
    push_read(8'h21, 64'h3000, 1, 5, 3);
    push_write(8'h21, 64'h3000, 1, 5, 3);
    push_read(8'h21, 64'h3040, 0, 5, 1);
    push_write(8'h21, 64'h3080, 0, 5, 1);
    drain("errors on one ID", 20000);

    // Error burst behind a full write buffer
    p_req_ready = 0;
    push_write(8'h22, 64'h5000, 7, 5, 1);
    push_write(8'h23, CAP_LINES * 64 + 64'h200, 3, 5, 1);
    push_write(8'h22, 64'h5200, 1, 5, 1);
    repeat (100) @(posedge clk);
    p_req_ready = 75;
    drain("error behind full buffer", 20000);

    // Reservation limit with R held off: 64 and 63 lines leave one line free
    $display("[%0d] reorder buffer reservation limit", cycle);
    p_rready   = 0;
    rd_max_out = 64;
    push_read(8'h30, 64'h8000, 127, 5, 1);
    push_read(8'h31, 64'h9000, 125, 5, 1);
    push_read(8'h32, CAP_LINES * 64 + 64'h100, 3, 5, 1);
    wait_ar_taken("error read with one line free", 200);
    // The R output queue holds four beats, so at most four lines are freed while R is held. The
    // 8-line read waits at the head of the AR slice, the read behind it fills the slice and the
    // third waits on the bus.
    push_read(8'h33, 64'hA000, 15, 5, 1);
    push_read(8'h34, 64'hA400, 0, 5, 1);
    push_read(8'h35, 64'hA800, 0, 5, 1);
    repeat (200) @(posedge clk);
    if (ar_cur == null || rd_out != 5)
      fail($sformatf("AR slice not full behind an 8-line read with at most four lines free (%0d reads out)", rd_out));
    if (arready) fail("AR ready with the AR slice full behind a burst that does not fit the reorder buffer");
    $display("[%0d] held: %0d reads accepted, two of them in the AR slice, a third waiting", cycle, rd_out);
    p_rready = 80;
    drain("reservation limit", 20000);

    // AW queue limit with W held off: four bursts taken, two in the AW slice, the seventh waits
    $display("[%0d] write burst limit", cycle);
    p_w = 0;
    for (int i = 0; i < 7; i++) push_write(8'h38, 64'hB000 + 64'h40 * i, 1, 5, 1);
    repeat (100) @(posedge clk);
    if (ar_cur != null || aw_cur == null || wr_out != 6)
      fail($sformatf("%0d write bursts accepted with W held, expected 6", wr_out));
    if (awready) fail("AW ready with six write bursts waiting for W data");
    p_w = 85;
    drain("write burst limit", 20000);

    // Read bursts of other IDs overtake a burst whose second line is delayed
    $display("[%0d] read return across IDs", cycle);
    p_rready = 100;
    p_ret = 100;
    p_req_ready = 100;
    hold_key = dram_key(64'hC040 >> 6);
    done_ids.delete();
    push_read(8'h50, 64'hC000, 3, 5, 1);
    repeat (60) @(posedge clk);
    push_read(8'h50, CAP_LINES * 64 + 64'h200, 1, 5, 1);
    push_read(8'h51, 64'hD000, 1, 5, 1);
    push_read(8'h51, 64'hD040, 7, 5, 1);
    push_read(8'h52, 64'hE000, 2, 5, 2);
    begin
      automatic int waited = 0;
      while ((rd_q[8'h51].size() != 0 || rd_q[8'h52].size() != 0 || ar_cur != null) &&
             waited < 400) begin
        @(posedge clk);
        waited++;
      end
    end
    if (rd_q[8'h51].size() != 0 || rd_q[8'h52].size() != 0)
      fail("R of IDs 51 and 52 held behind an ID 50 burst that waits for a line");
    if (rd_q[8'h50].size() != 2) fail($sformatf("%0d ID 50 reads open", rd_q[8'h50].size()));
    else if (rd_q[8'h50][0].beats_seen != 0) fail("R beat of a burst whose line is still delayed");
    $display("[%0d] ID 51 and 52 done while ID 50 waits: order %p", cycle, done_ids);
    hold_key = -1;
    drain("read return across IDs", 20000);
    if (done_ids.size() != 5 || done_ids[3] != 8'h50 || done_ids[4] != 8'h50)
      fail($sformatf("completion order %p", done_ids));
    p_rready = 80;
    p_ret = 60;
    p_req_ready = 75;

    // Latency past 16 bits saturates
    $display("[%0d] latency saturation", cycle);
    p_rready = 0;
    push_read(8'h40, 64'h9000, 1, 5, 1);
    repeat (66000) @(posedge clk);
    p_rready = 80;
    drain("latency saturation", 20000);
    rd_max_out = 24;

    // WRAP writes from every beat of the wrap region, full and random strobes
    $display("[%0d] WRAP write lines", cycle);
    p_req_ready = 100;
    for (int pass = 0; pass < 2; pass++) begin
      full_strb = (pass == 0);
      for (int size = 0; size <= 5; size++) begin
        for (int lg = 1; lg <= 4; lg++) begin
          automatic int len = (1 << lg) - 1;
          automatic longint base = 64'h4000 + 64'h200 * ((size * 4 + lg) % 16);
          // Narrow bursts of one line, and those of two or more lines
          for (int k = 0; k <= len; k++) wrap_write_lines(base + (longint'(k) << size), len, size);
        end
      end
    end
    full_strb = 0;
    p_req_ready = 75;
    $display("[%0d] WRAP write lines done: %0d bursts, %0d lines checked, errors so far %0d", cycle,
             wl_bursts, wl_lines, errors);

    // Throughput
    err_mix = 0;
    measure(0, 63);
    measure(1, 63);
    measure(0, 1);
    measure(1, 1);
    // WRAP writes that come back to their first line
    measure(1, 3, 2, 64'h20);
    measure(1, 15, 2, 64'h1E0);
    p_rready = 80;
    p_bready = 80;
    p_req_ready = 75;
    p_ret = 60;
    p_w = 85;
    p_addr = 60;
    rd_max_out = 24;
    wr_max_out = 16;
    err_mix = 1;

    // Reset in mid-traffic, then an access in the first cycle after it
    for (int r = 0; r < 3; r++) begin
      $display("[%0d] reset under traffic %0d", cycle, r);
      rd_left = 200;
      wr_left = 200;
      repeat (300 + 150 * r) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      clear_state();
      rd_left = 0;
      wr_left = 0;
      repeat (3) @(posedge clk);
      drive_first_cycle = 1;
      rd_left = 1;
      @(posedge clk);
      rst_n <= 1'b1;
      drain("after reset", 20000);
    end

    // Final random round
    rd_left = 800;
    wr_left = 800;
    drain("random final", 300000);

    $display(
        "summary: %0d reads, %0d writes, %0d R beats, %0d W beats, %0d read lines, %0d write lines, %0d BL16, %0d latency samples, %0d return clashes, %0d W cycles ahead of AW, types FIXED %0d INCR %0d WRAP %0d",
        n_rd_done, n_wr_done, n_rd_beats, n_wr_beats, n_rd_lines, n_wr_lines, n_bl16, n_lat,
        n_clash, n_w_early, n_types[0], n_types[1], n_types[2]);
    if (dut.u_port_chk.failures != 0)
      fail($sformatf("%0d checker failures", dut.u_port_chk.failures));
    if (errors == 0) begin
      $display("PASS tb_chn_port");
      $finish;
    end else begin
      $display("FAIL tb_chn_port: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
