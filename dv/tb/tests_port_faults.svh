  // WRAP write lines and STATUS.QUIESCENT around maintenance reads

  // Commands of every channel on the DFI, with the byte enables of each WR's data slots, recorded
  // only while a test of this file or of the power and refresh fault files turns the record on
  typedef struct {
    longint cycle;
    int ph;
    int cmd;
    int bg;
    int ba;
    int col;
    bit bl16;
    bit half;
    bit ap;
    int ma;
    bit [63:0] be;
    int slots;
  } pf_cmd_t;

  bit pf_on = 0;
  pf_cmd_t pf_cmds[NC][$];

  // Write data slots of the WRs recorded, by DFI tick (two per cycle) and channel, at 6400 MT/s
  int pf_slot_cmd[longint];
  int pf_slot_byte[longint];

  function automatic void pf_clear();
    for (int c = 0; c < NC; c++) pf_cmds[c].delete();
    pf_slot_cmd.delete();
    pf_slot_byte.delete();
  endfunction

  function automatic longint pf_slot_key(longint tick, int c);
    return tick * 4 + longint'(c);
  endfunction

  always @(posedge clk) begin
    if (pf_on && rst_n)
      for (int c = 0; c < NC; c++) begin
        for (int ph = 0; ph < 2; ph++) begin
          automatic int s = c * 2 + ph;
          automatic logic [4:0] cmd = dfi_cmd[s*5+:5];
          automatic longint tick = 2 * cycle + ph;
          if (cmd === CHN_CMD_NOP || $isunknown(cmd)) continue;
          begin
            automatic pf_cmd_t r;
            r.cycle = cycle;
            r.ph = ph;
            r.cmd = int'(cmd);
            r.bg = int'(dfi_bg[s*2+:2]);
            r.ba = int'(dfi_ba[s*2+:2]);
            r.col = int'(dfi_col[s*6+:6]);
            r.bl16 = dfi_bl16[s];
            r.half = dfi_half[s];
            r.ap = dfi_ap[s];
            r.ma = int'(dfi_ma[s*8+:8]);
            r.be = '0;
            r.slots = 0;
            pf_cmds[c].push_back(r);
          end

          // Map the WR's data slots to the bytes of its line they carry
          if (cmd == CHN_CMD_WR) begin
            automatic int lat = chn_dv_pkg::tset[CHN_RATE_6400][CHN_TP_PHYWRDATA];
            automatic int step[4] = '{0, 1, 4, 5};
            for (int k = 0; k < (dfi_bl16[s] ? 2 : 4); k++) begin
              automatic longint key = pf_slot_key(tick + lat + step[k], c);
              pf_slot_cmd[key] = pf_cmds[c].size() - 1;
              pf_slot_byte[key] = dfi_bl16[s] ? 32 * int'(dfi_half[s]) + 16 * k : 16 * k;
            end
          end
        end

        // Gather the byte enables of the data slots
        for (int ph = 0; ph < 2; ph++) begin
          automatic int s = c * 2 + ph;
          automatic longint key = pf_slot_key(2 * cycle + ph, c);
          if (dfi_wrdata_en[s] === 1'b1 && pf_slot_cmd.exists(key)) begin
            automatic int i = pf_slot_cmd[key];
            pf_cmds[c][i].be[pf_slot_byte[key]+:16] = pf_cmds[c][i].be[pf_slot_byte[key]+:16] | dfi_wrdata_be[s*16+:16];
            pf_cmds[c][i].slots++;
            pf_slot_cmd.delete(key);
            pf_slot_byte.delete(key);
          end
        end
      end
  end

  // Commands of one code on a channel from a cycle on
  function automatic int pf_count(int c, int cmd, longint from = 0, longint upto = -1);
    int n = 0;
    foreach (pf_cmds[c][i])
      if (pf_cmds[c][i].cmd == cmd && pf_cmds[c][i].cycle >= from && (upto < 0 || pf_cmds[c][i].cycle <= upto)) n++;
    return n;
  endfunction

  // Cycle of the first command of a code on a channel at or after a cycle, or -1
  function automatic longint pf_first(int c, int cmd, longint from, int ma = -1);
    foreach (pf_cmds[c][i])
      if (pf_cmds[c][i].cmd == cmd && pf_cmds[c][i].cycle >= from && (ma < 0 || pf_cmds[c][i].ma == ma))
        return pf_cmds[c][i].cycle;
    return -1;
  endfunction

  // Cycle of the last command of a code on a channel before a cycle, or -1
  function automatic longint pf_last(int c, int cmd, longint limit, int ma = -1);
    longint found = -1;
    foreach (pf_cmds[c][i])
      if (pf_cmds[c][i].cmd == cmd && pf_cmds[c][i].cycle < limit && (ma < 0 || pf_cmds[c][i].ma == ma))
        found = pf_cmds[c][i].cycle;
    return found;
  endfunction

  // WRAP writes that leave their first line and come back to it. Each burst is written alone on
  // port 0 and read back, and every line it touches must get exactly one WR with the byte enables
  // of the bytes the burst writes there, as BL32 when the touched bytes span both halves.
  localparam bit [35:0] WL_BASE = 36'h0060_0000;

  typedef struct {
    bit [2:0] size;
    bit [7:0] len;
  } wl_shape_t;

  task automatic wl_one(int index, bit [35:0] addr, bit [2:0] size, bit [7:0] len, bit full, ref int faults);
    chn_axi_txn w = make_txn(1, 0, 8'h1, addr, len, size, BURST_WRAP, full);
    longint unsigned total = (longint'(len) + 1) << size;
    bit [35:0] region = 36'((longint'(addr) / total) * total);
    bit [63:0] touched[longint unsigned];
    bit [63:0] written[longint unsigned];
    string text = "";
    int bad = 0;

    // Bytes touched and bytes written per line, from the AXI address rules
    for (int n = 0; n <= len; n++) begin
      longint unsigned base;
      int lo, hi;
      chn_mem_model::beat_lanes(w, n, base, lo, hi);
      for (int b = lo; b <= hi; b++) begin
        longint unsigned line = (base + b) >> 6;
        int off = int'((base + b) & 63);
        if (!touched.exists(line)) begin
          touched[line] = '0;
          written[line] = '0;
        end
        touched[line][off] = 1'b1;
        if (w.wstrb[n][b]) written[line][off] = 1'b1;
      end
    end

    pf_clear();
    pf_on = 1;
    post(w);
    wait_idle(20000, "WRAP write");

    // Read the region back in line order and in the burst's own shape, so that every WR of the
    // write has issued before the reads are served
    post(make_txn(0, 0, 8'h2, region, 8'(total / 32 - 1), 3'd5, BURST_INCR));
    post(make_txn(0, 0, 8'h2, addr, len, size, BURST_WRAP));
    wait_idle(20000, "read-back");
    wait_cycles(4);
    pf_on = 0;

    // One WR per line, carrying exactly the written bytes, BL32 when both halves are touched
    foreach (touched[line]) begin
      int ch, bg, ba, col;
      int count = 0;
      bit [63:0] be = '0;
      bit bl16_seen = 0;
      bit want_bl32 = (touched[line][31:0] != 0) && (touched[line][63:32] != 0);
      line_place(36'(line << 6), ch, bg, ba, col);
      foreach (pf_cmds[ch][i]) begin
        if (pf_cmds[ch][i].cmd != CHN_CMD_WR || pf_cmds[ch][i].bg != bg || pf_cmds[ch][i].ba != ba ||
            pf_cmds[ch][i].col != col)
          continue;
        count++;
        be |= pf_cmds[ch][i].be;
        if (pf_cmds[ch][i].bl16) bl16_seen = 1;
        text = {text, $sformatf(" [line 0x%0h WR %s%s%s at %0d be %016h]", line, pf_cmds[ch][i].bl16 ? "BL16" : "BL32",
                                pf_cmds[ch][i].bl16 ? $sformatf(" half %0d", pf_cmds[ch][i].half) : "",
                                pf_cmds[ch][i].ap ? " ap" : "", pf_cmds[ch][i].cycle, pf_cmds[ch][i].be)};
      end
      if (written[line] != 0 && count != 1) bad++;
      if (written[line] == 0 && count > 1) bad++;
      if (count > 0 && be != written[line]) bad++;
      if (count > 0 && want_bl32 && bl16_seen) bad++;
    end
    $display("[%0t] wrap_write_lines: burst %0d AWADDR 0x%09h AWSIZE %0d AWLEN %0d %s strobes, %0d lines:%s", $time,
             index, addr, size, len, full ? "all" : "partial", touched.num(), text);
    if (bad > 0) begin
      faults++;
      report_error($sformatf("wrap_write_lines: burst %0d AWADDR 0x%09h AWSIZE %0d AWLEN %0d: expected one BL32 WR per line with the burst's byte enables, seen otherwise (%0d faults)",
                             index, addr, size, len, bad));
    end
  endtask

  task automatic test_wrap_write_lines();
    wl_shape_t shapes[6] = '{'{3'd5, 8'd3}, '{3'd5, 8'd7}, '{3'd5, 8'd15}, '{3'd4, 8'd3}, '{3'd4, 8'd7},
                             '{3'd4, 8'd15}};
    int index = 0;
    int faults = 0;
    $display("[%0t] wrap_write_lines: WRAP writes of 32- and 16-byte beats that leave their first line and come back",
             $time);
    bring_up();
    set_traffic_knobs(0, 100, 8);

    // Start with the burst of the fault report
    wl_one(index++, 36'h0_006e_a6e0, 3'd5, 8'd3, 1, faults);

    // Each shape from a beat in the middle of a line, from the region's last beat and from a
    // line boundary inside the region, with all and with partial strobes
    foreach (shapes[s]) begin
      longint unsigned nbytes = 64'd1 << shapes[s].size;
      longint unsigned total = (longint'(shapes[s].len) + 1) * nbytes;
      for (int k = 0; k < 3; k++) begin
        bit [35:0] region = WL_BASE + 36'(index) * 36'h1000;
        longint unsigned offset;
        case (k)
          0: offset = (longint'($urandom_range(0, int'(total / 64) - 1)) * 64) +
                      longint'($urandom_range(1, int'(64 / nbytes) - 1)) * nbytes;
          1: offset = total - nbytes;
          default: offset = (total > 64) ? 64 * longint'($urandom_range(1, int'(total / 64) - 1)) : 64 - nbytes;
        endcase
        for (int full = 1; full >= 0; full--) wl_one(index++, region + 36'(offset), shapes[s].size, shapes[s].len, full[0],
                                                     faults);
      end
    end
    $display("MEASURED wrap_write_lines %0d of %0d WRAP writes with a line split or a wrong burst", faults, index);
  endtask

  // STATUS.QUIESCENT and quiescent-only writes on an idle block with MR4 and oscillator reads
  // running. Nothing is sent on AXI, so every STATUS read must show QUIESCENT and every write of
  // MAP_CAPACITY with its own value must be taken.
  localparam int QM_CYCLES = 3000;
  localparam int QM_MR4_INTERVAL = 700;
  localparam int QM_OSC_INTERVAL = 300;

  task automatic test_quiescent_mrr();
    bit [31:0] capacity;
    bit [31:0] status;
    bit err;
    int reads = 0;
    int low = 0;
    int refused = 0;
    longint t0;
    $display("[%0t] quiescent_mrr: no AXI traffic, MR4 reads every %0d cycles and oscillator runs every %0d, STATUS reads and MAP_CAPACITY writes for %0d cycles",
             $time, QM_MR4_INTERVAL, QM_OSC_INTERVAL, QM_CYCLES);
    bring_up();
    u_apb.wr(CHN_REG_MR4_INTERVAL, 32'(QM_MR4_INTERVAL));
    u_apb.wr(CHN_REG_PHY_OSC_INTERVAL, 32'(QM_OSC_INTERVAL));
    u_apb.rd(CHN_REG_MAP_CAPACITY, capacity);
    wait_cycles(QM_OSC_INTERVAL);
    pf_clear();
    pf_on = 1;
    t0 = cycle;
    while (cycle - t0 < QM_CYCLES) begin
      u_apb.read(CHN_REG_STATUS, status, err);
      reads++;
      if (err || !status[CHN_ST_QUIESCENT]) begin
        low++;
        if (low <= 8)
          $display("[%0t] quiescent_mrr: STATUS 0x%08h%s in cycle %0d", $time, status, err ? " with PSLVERR" : "", cycle);
      end
      u_apb.write(CHN_REG_MAP_CAPACITY, capacity, err);
      if (err) begin
        refused++;
        if (refused <= 8) $display("[%0t] quiescent_mrr: MAP_CAPACITY write refused in cycle %0d", $time, cycle);
      end
    end
    pf_on = 0;
    u_apb.rd_expect(CHN_REG_MAP_CAPACITY, capacity);
    for (int c = 0; c < NC; c++) begin
      int mr4 = 0;
      int osc = 0;
      foreach (pf_cmds[c][i])
        if (pf_cmds[c][i].cmd == CHN_CMD_MRR) begin
          if (pf_cmds[c][i].ma == CHN_MR_REFRESH) mr4++;
          if (pf_cmds[c][i].ma == CHN_MR_OSC_LSB || pf_cmds[c][i].ma == CHN_MR_OSC_MSB) osc++;
        end
      $display("  channel %0d: %0d MR4 reads and %0d oscillator reads in the window", c, mr4, osc);
      if (mr4 < QM_CYCLES / QM_MR4_INTERVAL - 1 || osc < 2)
        report_error($sformatf("quiescent_mrr: channel %0d had %0d MR4 and %0d oscillator reads in %0d cycles, so the case was not reached",
                               c, mr4, osc, QM_CYCLES));
    end
    $display("MEASURED quiescent_mrr QUIESCENT 0 in %0d of %0d STATUS reads, MAP_CAPACITY write refused in %0d of %0d",
             low, reads, refused, reads);
    if (low > 0) report_error($sformatf("quiescent_mrr: STATUS.QUIESCENT read 0 in %0d of %0d reads with no request anywhere",
                                        low, reads));
    if (refused > 0)
      report_error($sformatf("quiescent_mrr: %0d of %0d quiescent-only writes refused with no request anywhere", refused, reads));
  endtask
