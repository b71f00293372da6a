// Transaction-level memory model

package chn_tb_pkg;

  localparam int BUS_BYTES = 32;
  localparam int LINE_BYTES = 64;
  localparam int MAX_PORTS = 8;

  localparam bit [1:0] BURST_FIXED = 2'd0;
  localparam bit [1:0] BURST_INCR = 2'd1;
  localparam bit [1:0] BURST_WRAP = 2'd2;
  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_EXOKAY = 2'd1;
  localparam bit [1:0] RESP_SLVERR = 2'd2;
  localparam bit [1:0] RESP_DECERR = 2'd3;

  // Shared error count of every checker in the testbench
  int unsigned errors = 0;
  int unsigned max_error_prints = 40;

  function automatic void report_error(string text);
    errors++;
    if (errors <= max_error_prints) $display("ERROR [%0t] %s", $time, text);
    if (errors == max_error_prints) $display("ERROR further errors are counted only");
  endfunction

  // One AXI burst with its stimulus and what the bus returned
  class chn_axi_txn;
    int unsigned uid;
    bit is_write;
    int port;
    bit [7:0] id;
    bit [35:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit lock;
    int addr_delay;
    bit [255:0] wdata[$];
    bit [31:0] wstrb[$];

    // Results
    logic [255:0] rdata[$];
    logic [1:0] rresp[$];
    longint rtime[$];
    logic [1:0] bresp;
    bit rlast_bad;
    longint t_addr = -1;
    longint t_wlast = -1;
    longint t_done = -1;
    bit done;

    function string describe();
      return $sformatf("%s uid %0d port %0d id 0x%02h addr 0x%09h len %0d size %0d burst %0d",
                       is_write ? "write" : "read", uid, port, id, addr, len, size, burst);
    endfunction
  endclass

  // Work list of one AXI port, filled by the tests and drained by its bus-functional model
  class chn_axi_port;
    int index;
    chn_axi_txn aw_q[$];
    chn_axi_txn w_q[$];
    chn_axi_txn ar_q[$];
    chn_axi_txn b_wait[$];
    chn_axi_txn r_wait[$];
    chn_axi_txn completed[$];
    int unsigned issued = 0;
    int unsigned finished = 0;
    int max_outstanding = 32;
    int addr_gap_max = 0;
    int ready_pct = 100;
    bit hold_b = 0;
    bit hold_w = 0;
    bit hold_r = 0;
    bit present_in_reset = 0;
    bit keep_completed = 0;
    int unsigned rd_beats = 0;
    int unsigned wr_beats = 0;

    function new(int index);
      this.index = index;
    endfunction

    function bit idle();
      return issued == finished;
    endfunction

    // Drop bursts not yet started on the bus
    function void cancel_queued();
      chn_axi_txn keep[$];
      foreach (aw_q[i]) begin
        int w_index[$] = w_q.find_first_index(x) with (x == aw_q[i]);
        if (w_index.size() > 0) begin
          w_q.delete(w_index[0]);
          issued--;
        end else begin
          keep.push_back(aw_q[i]);
        end
      end
      aw_q = keep;
      issued -= ar_q.size();
      ar_q.delete();
    endfunction

    function void flush();
      aw_q.delete();
      w_q.delete();
      ar_q.delete();
      b_wait.delete();
      r_wait.delete();
      finished = issued;
    endfunction
  endclass

  // Write record kept in a line history
  typedef struct {
    int unsigned uid;
    bit [511:0] data;
    bit [63:0] mask;
  } line_write_t;

  typedef line_write_t line_hist_t[$];

  class chn_mem_model;
    longint unsigned capacity_lines = 64'h0200_0000;
    int unsigned next_uid = 1;

    chn_axi_txn writes[int unsigned];
    line_hist_t lines[longint unsigned];
    longint read_ar[int unsigned];

    // Statistics
    longint unsigned bytes_checked = 0;
    longint unsigned bytes_free = 0;
    longint unsigned reads_checked = 0;
    longint unsigned writes_checked = 0;
    longint unsigned ambiguous_bytes = 0;

    function void invalidate_all();
      lines.delete();
      writes.delete();
      read_ar.delete();
    endfunction

    // Address of beat n and its byte lanes, after the AXI address rules
    static function void beat_lanes(chn_axi_txn t, int n, output longint unsigned base, output int lo,
                                    output int hi);
      longint unsigned nbytes = 64'd1 << t.size;
      longint unsigned start = t.addr;
      longint unsigned aligned = (start / nbytes) * nbytes;
      longint unsigned total = nbytes * (longint'(t.len) + 1);
      longint unsigned wrap_lo = (start / total) * total;
      longint unsigned a;
      if (t.burst == BURST_FIXED || n == 0) begin
        a = start;
      end else if (t.burst == BURST_WRAP) begin
        a = aligned + longint'(n) * nbytes;
        if (a >= wrap_lo + total) a = a - total;
      end else begin
        a = aligned + longint'(n) * nbytes;
      end
      base = (a / BUS_BYTES) * BUS_BYTES;
      lo = int'(a - base);
      if (t.burst == BURST_FIXED || n == 0) hi = int'(((a / nbytes) * nbytes) + nbytes - 1 - base);
      else hi = lo + int'(nbytes) - 1;
      if (hi > BUS_BYTES - 1) hi = BUS_BYTES - 1;
    endfunction

    // Lowest and highest byte addresses the burst touches
    static function void burst_span(chn_axi_txn t, output longint unsigned first,
                                    output longint unsigned last);
      longint unsigned base;
      int lo, hi;
      first = '1;
      last = 0;
      for (int n = 0; n <= t.len; n++) begin
        beat_lanes(t, n, base, lo, hi);
        if (base + lo < first) first = base + lo;
        if (base + hi > last) last = base + hi;
      end
    endfunction

    // Response the specification requires for a burst
    function bit [1:0] expected_resp(chn_axi_txn t);
      longint unsigned first, last;
      if (t.size > 3'd5) return RESP_SLVERR;
      if (t.burst == BURST_WRAP && !(t.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return RESP_SLVERR;
      burst_span(t, first, last);
      if (t.burst == BURST_INCR && (first >> 12) != (last >> 12)) return RESP_SLVERR;
      if ((last >> 6) >= capacity_lines) return RESP_DECERR;
      return RESP_OKAY;
    endfunction

    function void register_txn(chn_axi_txn t);
      t.uid = next_uid++;
    endfunction

    static function bit write_before(chn_axi_txn a, chn_axi_txn b);
      if (a.t_done >= 0 && a.t_done < b.t_addr) return 1;
      if (a.port == b.port && a.id == b.id && a.t_addr < b.t_addr) return 1;
      return 0;
    endfunction

    function longint oldest_read();
      longint oldest = -1;
      foreach (read_ar[k]) if (oldest < 0 || read_ar[k] < oldest) oldest = read_ar[k];
      return oldest;
    endfunction

    // Drop writes that no present or future read can see
    function void prune_line(longint unsigned line);
      longint oldest = oldest_read();
      line_hist_t hist = lines[line];
      line_hist_t kept;
      foreach (hist[i]) begin
        bit hidden = 0;
        chn_axi_txn wi = writes[hist[i].uid];
        foreach (hist[j]) begin
          chn_axi_txn wj;
          if (j == i || hidden) continue;
          wj = writes[hist[j].uid];
          if (wj.t_done < 0) continue;
          if (oldest >= 0 && wj.t_done >= oldest) continue;
          if ((hist[i].mask & ~hist[j].mask) != 0) continue;
          if (wi.t_done >= 0 && wi.t_done < wj.t_addr) hidden = 1;
        end
        if (!hidden) kept.push_back(hist[i]);
      end
      lines[line] = kept;
    endfunction

    // Record a write at its AW handshake
    function void write_accepted(chn_axi_txn t);
      longint unsigned base;
      int lo, hi;
      bit [511:0] data[longint unsigned];
      bit [63:0] mask[longint unsigned];
      writes[t.uid] = t;
      if (expected_resp(t) != RESP_OKAY) return;
      for (int n = 0; n <= t.len; n++) begin
        beat_lanes(t, n, base, lo, hi);
        for (int b = lo; b <= hi; b++) begin
          longint unsigned a = base + b;
          longint unsigned line = a >> 6;
          int off = int'(a & 63);
          if (!t.wstrb[n][b]) continue;
          if (!data.exists(line)) begin
            data[line] = '0;
            mask[line] = '0;
          end
          data[line][off*8+:8] = t.wdata[n][b*8+:8];
          mask[line][off] = 1'b1;
        end
      end
      foreach (data[line]) begin
        line_write_t rec;
        rec.uid = t.uid;
        rec.data = data[line];
        rec.mask = mask[line];
        if (!lines.exists(line)) lines[line] = {};
        prune_line(line);
        lines[line].push_back(rec);
      end
    endfunction

    // Check a B response
    function void write_done(chn_axi_txn t);
      bit [1:0] exp = expected_resp(t);
      writes_checked++;
      if (t.bresp !== exp)
        report_error($sformatf("%s: BRESP %0d, expected %0d", t.describe(), t.bresp, exp));
      if (t.t_wlast < 0 || t.t_done <= t.t_wlast)
        report_error($sformatf("%s: B before the last W beat", t.describe()));
      if (t.t_done <= t.t_addr) report_error($sformatf("%s: B before AW", t.describe()));
    endfunction

    function void read_accepted(chn_axi_txn t);
      read_ar[t.uid] = t.t_addr;
    endfunction

    // Values byte a may hold for a read accepted at t_ar and returned at t_beat
    function void allowed_values(longint unsigned a, longint t_ar, longint t_beat, output bit any,
                                 output bit [7:0] vals[$]);
      longint unsigned line = a >> 6;
      int off = int'(a & 63);
      chn_axi_txn committed[$];
      bit [7:0] committed_val[$];
      line_hist_t hist;
      vals.delete();
      any = 1;
      if (!lines.exists(line)) return;
      hist = lines[line];
      foreach (hist[i]) begin
        chn_axi_txn w;
        if (!hist[i].mask[off]) continue;
        w = writes[hist[i].uid];
        if (w.t_done >= 0 && w.t_done < t_ar) begin
          committed.push_back(w);
          committed_val.push_back(hist[i].data[off*8+:8]);
        end else if (w.t_addr < t_beat) begin
          vals.push_back(hist[i].data[off*8+:8]);
        end
      end

      // Keep only the newest committed writes, which mask the older value
      if (committed.size() > 0) begin
        any = 0;
        foreach (committed[i]) begin
          bit newer = 0;
          foreach (committed[j]) if (j != i && write_before(committed[i], committed[j])) newer = 1;
          if (!newer) vals.push_back(committed_val[i]);
        end
      end
    endfunction

    // Check a completed read burst beat by beat
    function void read_done(chn_axi_txn t);
      bit [1:0] exp = expected_resp(t);
      longint unsigned base;
      int lo, hi;
      int bad = 0;
      bit bad_beat[256];
      reads_checked++;
      read_ar.delete(t.uid);
      if (t.rdata.size() != int'(t.len) + 1) begin
        report_error($sformatf("%s: %0d R beats, expected %0d", t.describe(), t.rdata.size(),
                               int'(t.len) + 1));
        return;
      end
      if (t.rlast_bad) report_error($sformatf("%s: RLAST on the wrong beat", t.describe()));
      for (int n = 0; n <= t.len; n++) begin
        if (t.rresp[n] !== exp) begin
          report_error($sformatf("%s: beat %0d RRESP %0d, expected %0d", t.describe(), n,
                                 t.rresp[n], exp));
          return;
        end
        beat_lanes(t, n, base, lo, hi);
        for (int b = lo; b <= hi; b++) begin
          logic [7:0] got = t.rdata[n][b*8+:8];
          bit any;
          bit [7:0] vals[$];
          bit ok = 0;
          if (exp != RESP_OKAY) begin
            ok = (got === 8'h00);
            bytes_checked++;
          end else begin
            allowed_values(base + b, t.t_addr, t.rtime[n], any, vals);
            if (any) begin
              ok = 1;
              bytes_free++;
            end else begin
              foreach (vals[k]) if (got === vals[k]) ok = 1;
              bytes_checked++;
              if (vals.size() > 1) ambiguous_bytes++;
            end
          end
          if (!ok) begin
            string allowed = "";
            foreach (vals[k]) allowed = {allowed, $sformatf(" %02h", vals[k])};
            if (exp != RESP_OKAY) allowed = " 00";
            bad_beat[n] = 1;
            if (bad < 4 && errors < max_error_prints)
              $display("  beat %0d byte 0x%09h read %02h, allowed%s", n, base + b, got, allowed);
            bad++;
          end
        end
      end
      if (bad > 0) begin
        string beats = "";
        for (int n = 0; n <= t.len; n++) if (bad_beat[n]) beats = {beats, $sformatf(" %0d", n)};
        report_error($sformatf("%s: %0d bytes differ from the model, in beats%s", t.describe(), bad, beats));
      end
    endfunction

    function string summary();
      return $sformatf("model: %0d reads, %0d writes, %0d bytes checked (%0d with several allowed values), %0d bytes never written",
                       reads_checked, writes_checked, bytes_checked, ambiguous_bytes, bytes_free);
    endfunction
  endclass

  chn_mem_model mem = new();
  chn_axi_port ports[MAX_PORTS];

  function automatic void init_ports(int count);
    for (int p = 0; p < count; p++) if (ports[p] == null) ports[p] = new(p);
  endfunction

  // Build a burst with random data and strobes on its active lanes
  function automatic chn_axi_txn make_txn(bit is_write, int port, bit [7:0] id, bit [35:0] addr,
                                          bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                          bit full_strobe = 1);
    chn_axi_txn t = new();
    longint unsigned base;
    int lo, hi;
    t.is_write = is_write;
    t.port = port;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    mem.register_txn(t);
    if (is_write) begin
      for (int n = 0; n <= len; n++) begin
        bit [255:0] d;
        bit [31:0] s = '0;
        for (int w = 0; w < 8; w++) d[w*32+:32] = $urandom();
        chn_mem_model::beat_lanes(t, n, base, lo, hi);
        for (int b = lo; b <= hi; b++) s[b] = full_strobe ? 1'b1 : 1'($urandom_range(0, 3) != 0);
        t.wdata.push_back(d);
        t.wstrb.push_back(s);
      end
    end
    return t;
  endfunction

  // Queue a burst on a port
  function automatic void post(chn_axi_txn t);
    chn_axi_port p = ports[t.port];
    p.issued++;
    if (t.is_write) begin
      p.aw_q.push_back(t);
      p.w_q.push_back(t);
    end else begin
      p.ar_q.push_back(t);
    end
  endfunction

  function automatic bit all_idle(int count);
    for (int p = 0; p < count; p++) if (!ports[p].idle()) return 0;
    return 1;
  endfunction

endpackage
