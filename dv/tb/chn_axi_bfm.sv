// AXI4 master bus-functional model

module chn_axi_bfm #(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    output logic [7:0] awid,
    output logic [35:0] awaddr,
    output logic [7:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic awlock,
    output logic [3:0] awcache,
    output logic [2:0] awprot,
    output logic [3:0] awqos,
    output logic awvalid,
    input logic awready,

    output logic [255:0] wdata,
    output logic [31:0] wstrb,
    output logic wlast,
    output logic wvalid,
    input logic wready,

    input logic [7:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    output logic bready,

    output logic [7:0] arid,
    output logic [35:0] araddr,
    output logic [7:0] arlen,
    output logic [2:0] arsize,
    output logic [1:0] arburst,
    output logic arlock,
    output logic [3:0] arcache,
    output logic [2:0] arprot,
    output logic [3:0] arqos,
    output logic arvalid,
    input logic arready,

    input logic [7:0] rid,
    input logic [255:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    output logic rready
);

  import chn_tb_pkg::*;

  chn_axi_port ph;
  chn_axi_txn aw_cur;
  chn_axi_txn w_cur;
  chn_axi_txn ar_cur;
  int w_beat;
  int aw_gap;
  int ar_gap;
  int w_gap;
  bit w_fired;

  // Previous-cycle state for the stability checks
  logic b_stall;
  logic r_stall;
  logic [9:0] b_hold;
  logic [266:0] r_hold;

  initial begin
    init_ports(PORT + 1);
    ph = ports[PORT];
  end

  function automatic int outstanding();
    return ph.b_wait.size() + ph.r_wait.size() + (aw_cur != null) + (ar_cur != null);
  endfunction

  function automatic int draw_gap();
    if (ph.addr_gap_max <= 0) return 0;
    return $urandom_range(0, ph.addr_gap_max);
  endfunction

  function automatic void finish_txn(chn_axi_txn t);
    t.done = 1;
    t.t_done = $time;
    ph.finished++;
    if (ph.keep_completed) ph.completed.push_back(t);
  endfunction

  // Drop every transfer in flight when the clk domain is reset
  task automatic drop_all();
    aw_cur = null;
    w_cur = null;
    ar_cur = null;
    w_beat = 0;
    if (ph != null) ph.flush();
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    wlast = 1'b0;
  endtask

  // Write address channel
  initial begin
    awvalid = 1'b0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    awlock = 1'b0;
    awcache = 4'h3;
    awprot = '0;
    awqos = '0;
    aw_gap = 0;
    forever begin
      @(posedge clk);
      if (rst_n && awvalid && awready && aw_cur != null) begin
        aw_cur.t_addr = $time;
        mem.write_accepted(aw_cur);
        ph.b_wait.push_back(aw_cur);
        aw_cur = null;
      end
      @(negedge clk);
      if (!rst_n && !ph.present_in_reset) begin
        drop_all();
        continue;
      end
      if (aw_cur == null && ph.aw_q.size() > 0 && outstanding() < ph.max_outstanding) begin
        if (aw_gap > 0) begin
          aw_gap--;
        end else begin
          aw_cur = ph.aw_q.pop_front();
          aw_gap = draw_gap();
        end
      end
      awvalid = (aw_cur != null);
      if (aw_cur != null) begin
        awid = aw_cur.id;
        awaddr = aw_cur.addr;
        awlen = aw_cur.len;
        awsize = aw_cur.size;
        awburst = aw_cur.burst;
        awlock = aw_cur.lock;
      end
    end
  end

  // Write data channel, in AW order, possibly ahead of its AW
  initial begin
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    w_beat = 0;
    w_gap = 0;
    w_fired = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && wvalid && wready && w_cur != null) begin
        ph.wr_beats++;
        if (w_beat == int'(w_cur.len)) begin
          w_cur.t_wlast = $time;
          w_cur = null;
          w_beat = 0;
        end else begin
          w_beat++;
        end
        w_fired = 1'b1;
        w_gap = draw_gap();
      end
      @(negedge clk);
      if (!rst_n && !ph.present_in_reset) begin
        drop_all();
        w_fired = 1'b0;
        continue;
      end
      if (w_fired) begin
        wvalid = 1'b0;
        w_fired = 1'b0;
      end
      if (!wvalid) begin
        if (w_gap > 0) begin
          w_gap--;
        end else if (!ph.hold_w) begin
          if (w_cur == null && ph.w_q.size() > 0) w_cur = ph.w_q.pop_front();
          if (w_cur != null) begin
            wvalid = 1'b1;
            wdata = w_cur.wdata[w_beat];
            wstrb = w_cur.wstrb[w_beat];
            wlast = (w_beat == int'(w_cur.len));
          end
        end
      end
    end
  end

  // Write response channel
  initial begin
    bready = 1'b0;
    b_stall = 1'b0;
    b_hold = '0;
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (b_stall && (!bvalid || {bid, bresp} !== b_hold[9:0]))
          report_error($sformatf("port %0d: B changed before its handshake (valid %b, id %02h->%02h, resp %0d->%0d)",
                                 PORT, bvalid, b_hold[9:2], bid, b_hold[1:0], bresp));
        b_stall = bvalid && !bready;
        b_hold = {bid, bresp};
        if (bvalid && bready) begin
          automatic int found = -1;
          foreach (ph.b_wait[i]) begin
            if (found < 0 && ph.b_wait[i].id == bid) found = i;
          end
          if (found < 0) begin
            report_error($sformatf("port %0d: B with id 0x%02h and no write outstanding", PORT, bid));
          end else begin
            automatic chn_axi_txn t = ph.b_wait[found];
            ph.b_wait.delete(found);
            t.bresp = bresp;
            t.t_done = $time;
            mem.write_done(t);
            finish_txn(t);
          end
        end
      end else begin
        b_stall = 1'b0;
      end
      @(negedge clk);
      bready = !ph.hold_b && ($urandom_range(0, 99) < ph.ready_pct);
    end
  end

  // Read address channel
  initial begin
    arvalid = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
    arlock = 1'b0;
    arcache = 4'h3;
    arprot = '0;
    arqos = '0;
    ar_gap = 0;
    forever begin
      @(posedge clk);
      if (rst_n && arvalid && arready && ar_cur != null) begin
        ar_cur.t_addr = $time;
        mem.read_accepted(ar_cur);
        ph.r_wait.push_back(ar_cur);
        ar_cur = null;
      end
      @(negedge clk);
      if (!rst_n && !ph.present_in_reset) begin
        drop_all();
        continue;
      end
      if (ar_cur == null && ph.ar_q.size() > 0 && outstanding() < ph.max_outstanding) begin
        if (ar_gap > 0) begin
          ar_gap--;
        end else begin
          ar_cur = ph.ar_q.pop_front();
          ar_gap = draw_gap();
        end
      end
      arvalid = (ar_cur != null);
      if (ar_cur != null) begin
        arid = ar_cur.id;
        araddr = ar_cur.addr;
        arlen = ar_cur.len;
        arsize = ar_cur.size;
        arburst = ar_cur.burst;
        arlock = ar_cur.lock;
      end
    end
  end

  // Read data channel, matched to the oldest read of its ID
  initial begin
    rready = 1'b0;
    r_stall = 1'b0;
    r_hold = '0;
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (r_stall && (!rvalid || {rid, rdata, rresp, rlast} !== r_hold))
          report_error($sformatf("port %0d: R changed before its handshake (valid %b, id %02h->%02h, resp %0d->%0d, last %b->%b, data %s)",
                                 PORT, rvalid, r_hold[266:259], rid, r_hold[2:1], rresp, r_hold[0], rlast,
                                 (rdata === r_hold[258:3]) ? "same" : "changed"));
        r_stall = rvalid && !rready;
        r_hold = {rid, rdata, rresp, rlast};
        if (rvalid && rready) begin
          automatic int found = -1;
          ph.rd_beats++;
          foreach (ph.r_wait[i]) begin
            if (found < 0 && ph.r_wait[i].id == rid) found = i;
          end
          if (found < 0) begin
            report_error($sformatf("port %0d: R beat with id 0x%02h and no read outstanding", PORT,
                                   rid));
          end else begin
            automatic chn_axi_txn t = ph.r_wait[found];
            bit last_beat;
            t.rdata.push_back(rdata);
            t.rresp.push_back(rresp);
            t.rtime.push_back($time);
            last_beat = (t.rdata.size() == int'(t.len) + 1);
            if (rlast !== last_beat) t.rlast_bad = 1;
            if (last_beat || rlast === 1'b1) begin
              ph.r_wait.delete(found);
              t.t_done = $time;
              mem.read_done(t);
              finish_txn(t);
            end
          end
        end
      end else begin
        r_stall = 1'b0;
      end
      @(negedge clk);
      rready = !ph.hold_r && ($urandom_range(0, 99) < ph.ready_pct);
    end
  end

endmodule
