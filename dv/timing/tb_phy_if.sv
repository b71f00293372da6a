// PHY interface unit testbench

`timescale 1ns / 1ps

module tb_phy_if;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam int WD_ROWS = 64;
  localparam int WD_ROW_W = 6;
  localparam int RRB_LINES = 32;
  localparam int CYCLES = 8000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CHN_CY_W-1:0] cfg_phy;
  logic [CHN_RATE_W-1:0] cur_rate;
  logic init_done;
  logic sw_own_power = 1'b0;
  logic sw_swap = 1'b0;
  logic active_empty = 1'b1;
  logic mr4_flight = 1'b0;
  logic [2*CHN_CD_W-1:0] iss_cd;
  logic [CHN_TP_W-1:0] tm_rd_lat;
  logic [CHN_TP_W-1:0] tm_wr_lat;
  logic tm_bus_idle;
  logic tm_wck_on;
  wire wd_rd_en;
  wire [WD_ROW_W-1:0] wd_rd_row;
  logic [CHN_LINE_W-1:0] wd_rd_data;
  logic [CHN_LINE_BE_W-1:0] wd_rd_be;
  wire wd_release;
  wire [WD_ROW_W-1:0] wd_release_row;
  wire rrb_avail;
  wire osc_req_valid;
  wire [CHN_CD_W-1:0] osc_req_cd;
  logic osc_req_ready;
  wire upd_hold;
  wire mrr_valid;
  wire [CHN_TAG_W-1:0] mrr_tag;
  wire [CHN_OP_W-1:0] mrr_data;
  wire drift_alarm;
  wire hs_timeout;
  wire ret_valid;
  logic ret_ready;
  wire [CHN_PORT_W-1:0] ret_port;
  wire [CHN_ROB_SLOT_W-1:0] ret_slot;
  wire [CHN_LINE_W-1:0] ret_data;
  wire [2*CHN_CMD_W-1:0] dfi_cmd;
  wire [2*CHN_BG_W-1:0] dfi_bg;
  wire [2*CHN_BA_W-1:0] dfi_ba;
  wire [2*CHN_ROW_W-1:0] dfi_row;
  wire [2*CHN_COL_W-1:0] dfi_col;
  wire [1:0] dfi_bl16;
  wire [1:0] dfi_half;
  wire [1:0] dfi_ap;
  wire [2*CHN_MA_W-1:0] dfi_ma;
  wire [2*CHN_OP_W-1:0] dfi_op;
  wire [2*CHN_PH_DATA_W-1:0] dfi_wrdata;
  wire [2*CHN_PH_BE_W-1:0] dfi_wrdata_be;
  wire [1:0] dfi_wrdata_en;
  wire [1:0] dfi_rddata_en;
  logic [2*CHN_PH_DATA_W-1:0] dfi_rddata;
  logic [1:0] dfi_rddata_valid;
  logic dfi_phyupd_req;
  wire dfi_phyupd_ack;
  wire dfi_ctrlupd_req;
  logic dfi_ctrlupd_ack;
  wire dfi_retrain_req;
  logic dfi_retrain_ack;
  wire dfi_wck_en;
  wire phy_idle;

  chn_phy_if #(
      .NUM_BANKS(16),
      .WD_ROWS  (WD_ROWS),
      .RRB_LINES(RRB_LINES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_phy(cfg_phy),
      .cur_rate(cur_rate),
      .init_done(init_done),
      .sw_own_power(sw_own_power),
      .sw_swap(sw_swap),
      .active_empty(active_empty),
      .iss_cd(iss_cd),
      .tm_rd_lat(tm_rd_lat),
      .tm_wr_lat(tm_wr_lat),
      .tm_bus_idle(tm_bus_idle),
      .tm_wck_on(tm_wck_on),
      .wd_rd_en(wd_rd_en),
      .wd_rd_row(wd_rd_row),
      .wd_rd_data(wd_rd_data),
      .wd_rd_be(wd_rd_be),
      .wd_release(wd_release),
      .wd_release_row(wd_release_row),
      .rrb_avail(rrb_avail),
      .rrb_avail2(),
      .iss_busy(1'b0),
      .osc_req_valid(osc_req_valid),
      .osc_req_cd(osc_req_cd),
      .osc_req_ready(osc_req_ready),
      .ref_near(1'b0),
      .mr4_flight(mr4_flight),
      .pwr_awake(1'b1),
      .upd_hold(upd_hold),
      .upd_want(),
      .upd_wake(),
      .mrr_valid(mrr_valid),
      .mrr_tag(mrr_tag),
      .mrr_data(mrr_data),
      .drift_alarm(drift_alarm),
      .hs_timeout(hs_timeout),
      .ret_valid(ret_valid),
      .ret_ready(ret_ready),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data),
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
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_retrain_req(dfi_retrain_req),
      .dfi_retrain_ack(dfi_retrain_ack),
      .dfi_wck_en(dfi_wck_en),
      .phy_idle(phy_idle)
  );

  always #1.25 clk = ~clk;

  int errors = 0;
  // Both latencies of every segment when +lat is given, random otherwise
  int fixed_lat = -1;
  int lines_checked = 0;
  int writes_checked = 0;
  int mrr_checked = 0;
  int reads_issued = 0;
  int writes_issued = 0;
  int phyupd_done = 0;
  int ctrlupd_done = 0;
  int retrains = 0;
  int timeouts_seen = 0;
  int full_cycles = 0;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, msg);
  endtask

  // Position bookkeeping, in CK of the current rate
  longint cyc;
  longint pos;
  longint pos_prev;
  bit cmd_cyc;
  bit cmd_cyc_prev;

  // Write-data RAM model
  logic [CHN_LINE_W-1:0] wd_mem[WD_ROWS];
  logic [CHN_LINE_BE_W-1:0] wd_be[WD_ROWS];
  bit row_busy[WD_ROWS];
  bit row_fetched[WD_ROWS];

  // Expected DFI write slots: data and enables by absolute slot
  logic [CHN_PH_DATA_W-1:0] exp_wdata[longint];
  logic [CHN_PH_BE_W-1:0] exp_wbe[longint];

  // Expected read slots: which line and part each carries
  typedef struct {
    int line_id;
    int part;
    bit mrr;
    bit first;
  } rslot_t;
  rslot_t exp_rslot[longint];
  bit rd_busy[longint];
  bit wr_busy[longint];

  // Lines in reservation order
  typedef struct {
    int port;
    int slot;
    bit bl16;
    bit half;
    logic [CHN_LINE_W-1:0] data;
  } line_t;
  line_t lines[$];
  int next_line_id = 0;
  logic [CHN_LINE_W-1:0] line_data[int];
  int mrr_expect_tag[$];
  int mrr_expect_data[$];
  int mrr_value[int];

  // PHY model read return queue
  typedef struct {
    longint due;
    logic [CHN_PH_DATA_W-1:0] data;
  } beat_t;
  beat_t beats[$];

  // Oscillator count the PHY model reports
  int osc_count;
  int osc_reads;

  function automatic logic [CHN_LINE_W-1:0] rand_line();
    logic [CHN_LINE_W-1:0] v;
    for (int i = 0; i < CHN_LINE_W / 32; i++) v[i*32+:32] = $urandom;
    return v;
  endfunction

  function automatic bit slots_free(ref bit map[longint], input longint first, input bit bl16);
    for (int k = 0; k < 6; k++) begin
      if ((k < 2 || (!bl16 && k >= 4)) && map.exists(first + k)) return 0;
    end
    return 1;
  endfunction

  function automatic int part_of(int k, bit bl16, bit half);
    if (bl16) return half * 2 + k;
    return (k < 2) ? k : k - 2;
  endfunction

  // Oscillator request times: the interval runs from OSCSTART to OSCSTART, the next OSCSTART
  // also waits for the count of the run before, and the first MRR follows the run
  int osc_interval;
  int osc_runtime;
  longint osc_start_cyc;
  bit osc_start_now;
  longint osc_count_cyc;
  int osc_bytes;
  bit start_req_q;
  bit lsb_req_q;
  int osc_starts_checked;

  task automatic check_osc();
    bit start_req;
    bit lsb_req;
    longint expect_cyc;
    start_req = osc_req_valid && osc_req_cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_OSCSTART;
    lsb_req = osc_req_valid && osc_req_cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_MRR &&
        osc_req_cd[CHN_CD_MA+:CHN_MA_W] == CHN_MR_OSC_LSB;
    if (start_req && !start_req_q && osc_start_cyc >= 0) begin
      expect_cyc = osc_start_cyc + osc_interval;
      if (osc_count_cyc + 3 > expect_cyc) expect_cyc = osc_count_cyc + 3;
      if (osc_count_cyc < osc_start_cyc) fail("OSCSTART requested before the last count returned");
      else if (cyc != expect_cyc)
        fail($sformatf("OSCSTART requested %0d cycles after the last one, expected %0d", cyc -
                       osc_start_cyc, expect_cyc - osc_start_cyc));
      osc_starts_checked++;
    end
    if (lsb_req && !lsb_req_q) begin
      expect_cyc = osc_start_cyc + ((osc_runtime > 1) ? osc_runtime + 1 : 2);
      if (cyc != expect_cyc)
        fail($sformatf("oscillator MRR requested %0d cycles after OSCSTART, expected %0d",
                       cyc - osc_start_cyc, expect_cyc - osc_start_cyc));
    end
    start_req_q = start_req;
    lsb_req_q = lsb_req;
    if (osc_start_now) osc_start_cyc = cyc;
    osc_start_now = 1'b0;
  endtask

  // Scheduler stand-in: one column command per cycle, MRR and osc requests alone
  logic [CHN_CD_W-1:0] cd;
  int stim_mode;
  bit osc_taken;
  // Only oscillator requests are served, for the switch hold segments
  bit osc_only = 1'b0;

  // An MR4 read is in flight from its MRR for a random time, standing in for its data and code
  int flight_left = 0;
  int flight_holds = 0;

  task automatic issue_mrr(int q);
    int first, k;
    bit mr4;
    first = pos + q + tm_rd_lat;
    if (!slots_free(rd_busy, first, 1)) return;
    cd = '0;
    cd[CHN_CD_V] = 1'b1;
    cd[CHN_CD_CMD+:CHN_CMD_W] = CHN_CMD_MRR;
    cd[CHN_CD_MA+:CHN_MA_W] = 8'd5;
    cd[CHN_CD_TAG+:CHN_TAG_W] = CHN_MRR_DST_SEQ;
    for (k = 0; k < 2; k++) begin
      rd_busy[first+k]   = 1;
      exp_rslot[first+k] = '{line_id: -1, part: k, mrr: 1, first: (k == 0)};
    end
    mrr_value[first] = $urandom_range(0, 255);
    iss_cd[q*CHN_CD_W+:CHN_CD_W] = cd;
    mr4 = $urandom_range(0, 1);
    if (mr4) flight_left = $urandom_range(4, 40);
  endtask

  // The stand-in's commands are those of the issue register, picked in the cycle before, which
  // an update hold of that cycle stopped
  bit upd_hold_q = 1'b0;
  always @(posedge clk) upd_hold_q <= upd_hold;

  task automatic drive_cycle();
    int q, b, row, k, first, lat;
    bit bl16, half;
    iss_cd = '0;
    osc_req_ready = 1'b0;
    if (flight_left > 0) flight_left--;
    mr4_flight = (flight_left > 0);
    if (!cmd_cyc || upd_hold_q) return;
    q = (cur_rate == CHN_RATE_6400) ? $urandom_range(0, 1) : 0;

    // A read picked in the cycle before the hold issues in its first cycle
    if (upd_hold) begin
      if (!osc_only && $urandom_range(0, 1) == 0) begin
        issue_mrr(q);
        mr4_flight = (flight_left > 0);
      end
      return;
    end

    // Oscillator requests go first when present
    if (osc_req_valid && $urandom_range(0, 3) == 0) begin
      cd = osc_req_cd;
      if (cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_MRR) begin
        first = pos + q + tm_rd_lat;
        if (!slots_free(rd_busy, first, 1)) return;
        for (k = 0; k < 2; k++) begin
          rd_busy[first+k]   = 1;
          exp_rslot[first+k] = '{line_id: -1, part: k, mrr: 1, first: (k == 0)};
        end
        mrr_value[first] = (cd[CHN_CD_MA+:CHN_MA_W] == CHN_MR_OSC_LSB) ? osc_count[7:0] :
            osc_count[15:8];
        osc_reads++;
      end
      iss_cd[q*CHN_CD_W+:CHN_CD_W] = cd;
      osc_req_ready = 1'b1;
      if (cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_OSCSTART) osc_start_now = 1'b1;
      return;
    end
    if (osc_only) return;

    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: begin
        // Read
        bl16  = ($urandom_range(0, 3) == 0);
        half  = $urandom_range(0, 1);
        first = pos + q + tm_rd_lat;
        if (!rrb_avail || !slots_free(rd_busy, first, bl16)) return;
        cd = '0;
        cd[CHN_CD_V] = 1'b1;
        cd[CHN_CD_CMD+:CHN_CMD_W] = CHN_CMD_RD;
        cd[CHN_CD_BL16] = bl16;
        cd[CHN_CD_HALF] = half;
        cd[CHN_CD_PORT+:CHN_PORT_W] = $urandom_range(0, 5);
        cd[CHN_CD_TAG+:CHN_TAG_W] = $urandom_range(0, 127);
        line_data[next_line_id] = rand_line();
        lines.push_back('{port: cd[CHN_CD_PORT+:CHN_PORT_W], slot: cd[CHN_CD_TAG+:CHN_TAG_W],
                        bl16: bl16, half: half, data: line_data[next_line_id]});
        for (k = 0; k < 6; k++) begin
          if (k < 2 || (!bl16 && k >= 4)) begin
            rd_busy[first+k] = 1;
            exp_rslot[first+k] = '{
                line_id: next_line_id,
                part: part_of((k < 2) ? k : k - 2 + 2, bl16, half),
                mrr: 0,
                first: (k == 0)
            };
          end
        end
        next_line_id++;
        reads_issued++;
        iss_cd[q*CHN_CD_W+:CHN_CD_W] = cd;
      end
      4, 5, 6: begin
        // Write from a free data row
        bl16  = ($urandom_range(0, 3) == 0);
        half  = $urandom_range(0, 1);
        first = pos + q + tm_wr_lat;
        row   = $urandom_range(0, WD_ROWS - 1);
        if (row_busy[row] || !slots_free(wr_busy, first, bl16)) return;
        row_busy[row] = 1;
        row_fetched[row] = 0;
        wd_mem[row] = rand_line();
        wd_be[row] = {$urandom, $urandom};
        cd = '0;
        cd[CHN_CD_V] = 1'b1;
        cd[CHN_CD_CMD+:CHN_CMD_W] = CHN_CMD_WR;
        cd[CHN_CD_BL16] = bl16;
        cd[CHN_CD_HALF] = half;
        cd[CHN_CD_TAG+:CHN_TAG_W] = row;
        for (k = 0; k < 6; k++) begin
          if (k < 2 || (!bl16 && k >= 4)) begin
            int p;
            p = bl16 ? (half * 2 + k) : ((k < 2) ? k : k - 2);
            wr_busy[first+k] = 1;
            exp_wdata[first+k] = wd_mem[row][p*CHN_PH_DATA_W+:CHN_PH_DATA_W];
            exp_wbe[first+k] = wd_be[row][p*CHN_PH_BE_W+:CHN_PH_BE_W];
          end
        end
        writes_issued++;
        iss_cd[q*CHN_CD_W+:CHN_CD_W] = cd;
      end
      7: begin
        // Mode-register read, half of them MR4 reads that are in flight for a while
        issue_mrr(q);
        mr4_flight = (flight_left > 0);
      end
      default: begin
        // A row command goes to the pins only
        cd = '0;
        cd[CHN_CD_V] = 1'b1;
        cd[CHN_CD_CMD+:CHN_CMD_W] = CHN_CMD_ACT;
        cd[CHN_CD_BANK+:CHN_BANK_W] = $urandom_range(0, 15);
        cd[CHN_CD_ROW+:CHN_ROW_W] = $urandom_range(0, 1000);
        iss_cd[q*CHN_CD_W+:CHN_CD_W] = cd;
      end
    endcase
  endtask

  // Observe the DFI and play the PHY
  logic [2*CHN_CD_W-1:0] iss_prev;
  int mrr_pending_value[$];

  task automatic check_dfi();
    longint slot;
    // Command pins carry last cycle's commands
    for (int q = 0; q < 2; q++) begin
      logic [CHN_CD_W-1:0] p;
      int code;
      p = iss_prev[q*CHN_CD_W+:CHN_CD_W];
      code = p[CHN_CD_V] ? p[CHN_CD_CMD+:CHN_CMD_W] : CHN_CMD_NOP;
      if (dfi_cmd[q*CHN_CMD_W+:CHN_CMD_W] !== code[CHN_CMD_W-1:0]) fail("command pins");
      if (code == CHN_CMD_ACT && dfi_row[q*CHN_ROW_W+:CHN_ROW_W] !== p[CHN_CD_ROW+:CHN_ROW_W])
        fail("row pins");
    end

    for (int q = 0; q < 2; q++) begin
      slot = pos_prev + q;
      if (!(cmd_cyc_prev && (q == 0 || cur_rate == CHN_RATE_6400))) begin
        if (dfi_wrdata_en[q] || dfi_rddata_en[q]) fail("data enable on a phase without a slot");
        continue;
      end

      // Write data on exactly its slots
      if (dfi_wrdata_en[q] !== exp_wdata.exists(slot)) begin
        fail($sformatf("write enable %0b at slot %0d", dfi_wrdata_en[q], slot));
      end else if (dfi_wrdata_en[q]) begin
        if (dfi_wrdata[q*CHN_PH_DATA_W+:CHN_PH_DATA_W] !== exp_wdata[slot] ||
            dfi_wrdata_be[q*CHN_PH_BE_W+:CHN_PH_BE_W] !== exp_wbe[slot])
          fail($sformatf("write data at slot %0d", slot));
        writes_checked++;
      end
      exp_wdata.delete(slot);
      exp_wbe.delete(slot);
      wr_busy.delete(slot);

      // Read enables, answered later in slot order
      if (dfi_rddata_en[q] !== exp_rslot.exists(slot)) begin
        fail($sformatf("read enable %0b at slot %0d", dfi_rddata_en[q], slot));
      end else if (dfi_rddata_en[q]) begin
        rslot_t r;
        beat_t  bt;
        r = exp_rslot[slot];
        if (r.mrr) begin
          bt.data = {$urandom, $urandom, $urandom, $urandom};
          if (r.first) begin
            bt.data[7:0] = mrr_value[slot];
            mrr_pending_value.push_back(mrr_value[slot]);
          end
        end else begin
          bt.data = line_data[r.line_id][r.part*CHN_PH_DATA_W+:CHN_PH_DATA_W];
        end
        bt.due = cyc + $urandom_range(1, 16);
        if (beats.size() > 0 && beats[$].due > bt.due) bt.due = beats[$].due;
        beats.push_back(bt);
      end
      exp_rslot.delete(slot);
      rd_busy.delete(slot);
    end
  endtask

  // Return up to two beats in order
  task automatic drive_beats();
    dfi_rddata_valid = 2'b00;
    dfi_rddata = '0;
    for (int q = 0; q < 2; q++) begin
      if (beats.size() > 0 && beats[0].due <= cyc && $urandom_range(0, 4) != 0) begin
        dfi_rddata_valid[q] = 1'b1;
        dfi_rddata[q*CHN_PH_DATA_W+:CHN_PH_DATA_W] = beats[0].data;
        void'(beats.pop_front());
      end
    end
  endtask

  // Returned lines in reservation order
  task automatic check_return();
    if (ret_valid && ret_ready) begin
      line_t l;
      logic [CHN_LINE_W-1:0] mask;
      if (lines.size() == 0) begin
        fail("line returned with none expected");
        return;
      end
      l = lines.pop_front();
      mask = l.bl16 ? (l.half ? {{256{1'b1}}, {256{1'b0}}} : {{256{1'b0}}, {256{1'b1}}}) :
          {512{1'b1}};
      if (ret_port !== l.port[CHN_PORT_W-1:0] || ret_slot !== l.slot[CHN_ROB_SLOT_W-1:0] ||
          ((ret_data ^ l.data) & mask) !== '0)
        fail($sformatf(
             "returned line port %0d/%0d slot %0d/%0d bl16 %0b half %0b diff parts %b",
             ret_port,
             l.port,
             ret_slot,
             l.slot,
             l.bl16,
             l.half,
             {
               |(ret_data[383:256] ^ l.data[383:256]),
               |(ret_data[511:384] ^ l.data[511:384]),
               |(ret_data[255:128] ^ l.data[255:128]),
               |(ret_data[127:0] ^ l.data[127:0])
             }
             ));
      lines_checked++;
    end
    if (mrr_valid && mrr_tag == CHN_MRR_DST_SEQ) begin
      if (mrr_pending_value.size() == 0) fail("MRR data with none expected");
      else if (mrr_data !== mrr_pending_value.pop_front()) fail("MRR data");
      mrr_checked++;
    end else if (mrr_valid && mrr_tag == CHN_MRR_DST_OSC) begin
      if (mrr_pending_value.size() == 0 || mrr_data !== mrr_pending_value.pop_front())
        fail("oscillator MRR data");
      mrr_checked++;
      osc_bytes++;
      if (osc_bytes % 2 == 0) osc_count_cyc = cyc;
    end else if (mrr_valid) begin
      fail("MRR with an unknown tag");
    end
  endtask

  // Write-data RAM with registered output, and release bookkeeping
  always @(posedge clk) begin
    if (rst_n && wd_rd_en) begin
      wd_rd_data <= wd_mem[wd_rd_row];
      wd_rd_be   <= wd_be[wd_rd_row];
      if (!row_busy[wd_rd_row]) fail("write-data RAM read of a free row");
      row_fetched[wd_rd_row] = 1;
    end
    if (rst_n && wd_release) begin
      if (!row_busy[wd_release_row] || !row_fetched[wd_release_row])
        fail($sformatf(
             "release of row %0d before its read (busy %0b)",
             wd_release_row,
             row_busy[wd_release_row]
             ));
      row_busy[wd_release_row] = 0;
    end
  end

  // PHY side of the handshakes
  int phyupd_timer;
  int ctrl_delay;
  int retrain_delay;
  bit slow_ctrl;

  // The PHY draws its update requests from a stream of its own, so that they do not move with
  // the number of draws of the scheduler stand-in
  int unsigned phy_rng = 1;

  function automatic int unsigned phy_draw(int unsigned range);
    phy_rng = phy_rng * 32'd1664525 + 32'd1013904223;
    return (phy_rng >> 8) % range;
  endfunction

  task automatic phy_handshakes();
    // PHY update: data must be idle when acknowledged
    if (!dfi_phyupd_req && phyupd_timer == 0 && phy_draw(2000) == 0) begin
      dfi_phyupd_req = 1'b1;
    end
    if (dfi_phyupd_req && dfi_phyupd_ack) begin
      if (beats.size() != 0 || exp_rslot.size() != 0 || exp_wdata.size() != 0)
        fail("PHY update acknowledged with data in flight");
      dfi_phyupd_req = 1'b0;
      phyupd_done++;
      phyupd_timer = 20;
    end
    if (phyupd_timer > 0) phyupd_timer--;

    // Controller update
    if (dfi_ctrlupd_req && !dfi_ctrlupd_ack) begin
      if (beats.size() != 0 || exp_rslot.size() != 0 || exp_wdata.size() != 0)
        fail("controller update requested with data in flight");
      if (ctrl_delay == 0) ctrl_delay = slow_ctrl ? 60 : $urandom_range(1, 8);
      else if (ctrl_delay == 1) begin
        dfi_ctrlupd_ack = 1'b1;
        ctrl_delay = 0;
      end else ctrl_delay--;
    end
    if (!dfi_ctrlupd_req && dfi_ctrlupd_ack) begin
      dfi_ctrlupd_ack = 1'b0;
      ctrlupd_done++;
    end

    // Retraining
    if (dfi_retrain_req && !dfi_retrain_ack) begin
      if (retrain_delay == 0) retrain_delay = $urandom_range(2, 10);
      else if (retrain_delay == 1) begin
        dfi_retrain_ack = 1'b1;
        retrain_delay   = 0;
        retrains++;
      end else retrain_delay--;
    end
    if (!dfi_retrain_req && dfi_retrain_ack) dfi_retrain_ack = 1'b0;
    if (hs_timeout) timeouts_seen++;
  endtask

  // No update window is open while an MR4 read is in flight
  task automatic check_flight();
    if (mr4_flight && (dfi_phyupd_ack || dfi_ctrlupd_req))
      fail($sformatf("update window open with an MR4 read in flight (ack %0b, ctrlupd %0b)",
                     dfi_phyupd_ack, dfi_ctrlupd_req));
    if (mr4_flight && upd_hold) flight_holds++;
  endtask

  task automatic run_segment(int seg, int rate);
    int e0;
    int drift_seen;
    e0 = errors;
    rst_n = 1'b0;
    cur_rate = rate[CHN_RATE_W-1:0];
    init_done = 1'b0;
    iss_cd = '0;
    iss_prev = '0;
    osc_req_ready = 1'b0;
    flight_left = 0;
    mr4_flight = 1'b0;
    dfi_rddata_valid = '0;
    dfi_rddata = '0;
    dfi_phyupd_req = 1'b0;
    dfi_ctrlupd_ack = 1'b0;
    dfi_retrain_ack = 1'b0;
    tm_bus_idle = 1'b1;
    tm_wck_on = 1'b0;
    ret_ready = 1'b1;
    slow_ctrl = (seg == 1);
    tm_rd_lat = (rate == CHN_RATE_6400) ? $urandom_range(2, 24) : $urandom_range(1, 24);
    tm_wr_lat = (rate == CHN_RATE_6400) ? $urandom_range(4, 24) :
        ((rate == CHN_RATE_3200) ? $urandom_range(2, 24) : $urandom_range(1, 24));
    if (fixed_lat >= 0) begin
      tm_rd_lat = fixed_lat[CHN_TP_W-1:0];
      tm_wr_lat = fixed_lat[CHN_TP_W-1:0];
    end
    cfg_phy = '0;
    cfg_phy[CHN_CY_CTRLUPD+:CHN_CY_INTERVAL_W] = 700;
    // Odd segments run the oscillator with an interval shorter than the run and its reads
    osc_interval = (seg % 2 == 1) ? 40 : 400;
    osc_runtime = 30;
    osc_start_cyc = -1;
    osc_start_now = 1'b0;
    osc_count_cyc = -1;
    osc_bytes = 0;
    start_req_q = 1'b0;
    lsb_req_q = 1'b0;
    cfg_phy[CHN_CY_OSC_INTERVAL+:CHN_CY_INTERVAL_W] = osc_interval[CHN_CY_INTERVAL_W-1:0];
    cfg_phy[CHN_CY_OSC_THRESH+:16] = 16;
    cfg_phy[CHN_CY_OSC_RUNTIME+:16] = osc_runtime[15:0];
    cfg_phy[CHN_CY_HS_TIMEOUT+:16] = 40;
    osc_count = 1000;
    osc_reads = 0;
    drift_seen = 0;
    lines.delete();
    beats.delete();
    exp_wdata.delete();
    exp_wbe.delete();
    exp_rslot.delete();
    rd_busy.delete();
    wr_busy.delete();
    mrr_pending_value.delete();
    for (int r = 0; r < WD_ROWS; r++) row_busy[r] = 0;
    phyupd_timer = 0;
    ctrl_delay = 0;
    retrain_delay = 0;
    timeouts_seen = 0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    init_done = 1'b1;
    cyc = 0;
    pos = 0;
    cmd_cyc = 1;
    for (int n = 0; n < CYCLES; n++) begin
      // Inputs of this cycle
      drive_cycle();
      check_flight();
      drive_beats();
      tm_bus_idle = (exp_wdata.size() == 0 && exp_rslot.size() == 0);
      // Odd segments hold the return path back so the buffer fills
      ret_ready   = (seg % 2 == 1) ? ($urandom_range(0, 7) == 0) : ($urandom_range(0, 3) != 0);
      if (n > CYCLES / 2 && osc_reads >= 2 && drift_seen == 0) osc_count = 1100;
      check_return();
      check_osc();
      @(posedge clk);
      #0.1;
      iss_prev = iss_cd;
      pos_prev = pos;
      cmd_cyc_prev = cmd_cyc;
      if (cur_rate == CHN_RATE_6400) pos += 2;
      else if (cur_rate == CHN_RATE_3200) pos += 1;
      else if (cmd_cyc) pos += 1;
      cyc++;
      cmd_cyc = (cur_rate != CHN_RATE_1600) || (cyc % 2 == 0);
      check_dfi();
      phy_handshakes();
      if (drift_alarm) drift_seen++;
      if (!rrb_avail) full_cycles++;
    end

    // Drain and check nothing is left behind
    iss_cd = '0;
    flight_left = 0;
    mr4_flight = 1'b0;
    for (int n = 0; n < 200; n++) begin
      drive_beats();
      ret_ready = 1'b1;
      check_return();
      @(posedge clk);
      #0.1;
      iss_prev = '0;
      pos_prev = pos;
      cmd_cyc_prev = cmd_cyc;
      if (cur_rate == CHN_RATE_6400) pos += 2;
      else if (cur_rate == CHN_RATE_3200) pos += 1;
      else if (cmd_cyc) pos += 1;
      cyc++;
      cmd_cyc = (cur_rate != CHN_RATE_1600) || (cyc % 2 == 0);
      check_dfi();
      phy_handshakes();
    end
    if (lines.size() != 0) fail($sformatf("%0d lines never returned", lines.size()));
    if (mrr_pending_value.size() != 0) fail("MRR data never delivered");
    if (exp_wdata.size() != 0) fail("write data never driven");
    if (phyupd_done == 0 || ctrlupd_done == 0) fail("no update handshake completed");
    if (drift_seen == 0 || retrains == 0) fail("oscillator drift not reported");
    if (slow_ctrl && timeouts_seen == 0) fail("slow controller-update answer not reported");
    if (osc_starts_checked == 0) fail("no OSCSTART interval checked");
    $display(
        "segment %0d rate %0d (running totals): %0d reads, %0d writes, %0d lines, %0d write slots, %0d MRR, %0d OSCSTART intervals, %0d/%0d updates, %0d retrains, %0d buffer-full cycles, %0d errors",
        seg, rate, reads_issued, writes_issued, lines_checked, writes_checked, mrr_checked,
        osc_starts_checked,
        phyupd_done, ctrlupd_done, retrains, full_cycles, errors - e0);
  endtask

  // A switch holds oscillator runs and controller updates from its start until the first queue
  // command after the swap, an empty active copy then, or 64 cycles after the swap. Both fall
  // due during the switch and must be requested once the hold ends. Variant 0 issues nothing
  // after the swap, variant 1 an ACT 10 cycles after it, and variant 2 empties the active copy
  // 5 cycles after it.
  localparam int HOLD_START = 30;
  localparam int HOLD_SWAP = 430;
  localparam int HOLD_LIMIT = 64;

  task automatic run_hold_segment(int variant);
    int e0;
    int first_osc;
    int first_ctl;
    int hold_end;
    e0 = errors;
    rst_n = 1'b0;
    cur_rate = CHN_RATE_6400;
    init_done = 1'b0;
    iss_cd = '0;
    iss_prev = '0;
    osc_req_ready = 1'b0;
    flight_left = 0;
    mr4_flight = 1'b0;
    dfi_rddata_valid = '0;
    dfi_rddata = '0;
    dfi_phyupd_req = 1'b0;
    dfi_ctrlupd_ack = 1'b0;
    dfi_retrain_ack = 1'b0;
    tm_bus_idle = 1'b1;
    tm_wck_on = 1'b0;
    ret_ready = 1'b1;
    slow_ctrl = 1'b0;
    tm_rd_lat = 8;
    tm_wr_lat = 8;
    cfg_phy = '0;
    cfg_phy[CHN_CY_CTRLUPD+:CHN_CY_INTERVAL_W] = 150;
    cfg_phy[CHN_CY_OSC_INTERVAL+:CHN_CY_INTERVAL_W] = 100;
    cfg_phy[CHN_CY_OSC_THRESH+:16] = 16;
    cfg_phy[CHN_CY_OSC_RUNTIME+:16] = 30;
    cfg_phy[CHN_CY_HS_TIMEOUT+:16] = 40;
    exp_rslot.delete();
    rd_busy.delete();
    beats.delete();
    mrr_pending_value.delete();
    phyupd_timer = 1 << 30;
    ctrl_delay = 0;
    osc_only = 1'b1;
    sw_own_power = 1'b0;
    sw_swap = 1'b0;
    active_empty = 1'b0;
    first_osc = -1;
    first_ctl = -1;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    init_done = 1'b1;
    cyc = 0;
    pos = 0;
    cmd_cyc = 1;
    for (int n = 0; n < HOLD_SWAP + 400; n++) begin
      sw_own_power = (n >= HOLD_START && n <= HOLD_SWAP);
      sw_swap = (n == HOLD_SWAP);
      if (variant == 2 && n == HOLD_SWAP + 5) active_empty = 1'b1;
      drive_cycle();
      if (variant == 1 && n == HOLD_SWAP + 10) begin
        iss_cd = '0;
        iss_cd[CHN_CD_V] = 1'b1;
        iss_cd[CHN_CD_CMD+:CHN_CMD_W] = CHN_CMD_ACT;
        osc_req_ready = 1'b0;
      end
      if (n > HOLD_START && first_osc < 0 && osc_req_valid) first_osc = n;
      if (n > HOLD_START && first_ctl < 0 && dfi_ctrlupd_req) first_ctl = n;
      drive_beats();
      tm_bus_idle = (exp_rslot.size() == 0);
      check_return();
      @(posedge clk);
      #0.1;
      iss_prev = iss_cd;
      pos_prev = pos;
      cmd_cyc_prev = 1'b1;
      pos += 2;
      cyc++;
      check_dfi();
      phy_handshakes();
    end
    osc_only = 1'b0;
    sw_own_power = 1'b0;
    sw_swap = 1'b0;
    active_empty = 1'b1;
    phyupd_timer = 0;

    // The hold ends in the cycle after the ACT, the cycle after the empty copy, or 64 cycles
    // after the swap. The oscillator request follows a cycle later, and the controller update
    // after its drain.
    hold_end = (variant == 1) ? HOLD_SWAP + 11 : (variant == 2) ? HOLD_SWAP + 6 :
        HOLD_SWAP + HOLD_LIMIT;
    if (first_osc < 0) fail($sformatf("hold %0d: no oscillator request after the swap", variant));
    else if (first_osc < hold_end || first_osc > hold_end + 2)
      fail($sformatf("hold %0d: oscillator request %0d cycles after the swap, expected %0d",
                     variant, first_osc - HOLD_SWAP, hold_end + 1 - HOLD_SWAP));
    if (first_ctl < 0) fail($sformatf("hold %0d: no controller update after the swap", variant));
    else if (first_ctl < hold_end || first_ctl > hold_end + 8)
      fail($sformatf("hold %0d: controller update %0d cycles after the swap, expected %0d to %0d",
                     variant, first_ctl - HOLD_SWAP, hold_end - HOLD_SWAP,
                     hold_end + 8 - HOLD_SWAP));
    $display("hold segment %0d: oscillator request %0d and controller update %0d cycles after the swap, %0d errors",
             variant, first_osc - HOLD_SWAP, first_ctl - HOLD_SWAP, errors - e0);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("lat=%d", fixed_lat))
      $display("tb_phy_if: PHYRDEN and PHYWRDATA %0d CK in every segment", fixed_lat);
    void'($urandom(seed));
    phy_rng = seed;
    for (int s = 0; s < 6; s++) begin
      run_segment(s, (s % 3 == 0) ? CHN_RATE_6400 : ((s % 3 == 1) ? CHN_RATE_3200 : CHN_RATE_1600));
    end
    $display("update windows held %0d cycles by an MR4 read in flight", flight_holds);
    if (flight_holds == 0) fail("no update window met an MR4 read in flight");
    for (int v = 0; v < 3; v++) run_hold_segment(v);
    if (errors == 0) begin
      $display("PASS tb_phy_if: %0d lines, %0d write slots", lines_checked, writes_checked);
    end else begin
      $display("FAIL tb_phy_if: %0d errors", errors);
      $fatal(1, "tb_phy_if failed");
    end
    $finish;
  end

  initial begin
    #(2.5 * 6 * (CYCLES + 400) * 1.5);
    $fatal(1, "tb_phy_if watchdog");
  end

endmodule
