// One-channel testbench

module tb_channel
  import chn_dv_pkg::*;
#(
    parameter int RATE = 0,
    parameter int SEED = 1
);

  localparam int NUM_PORTS = 4;
  localparam int RQ_DEPTH = 64;
  localparam int WQ_DEPTH = 32;
  localparam int NUM_BANKS = 16;
  localparam int RRB_LINES = 32;
  localparam int RD_CAP = 16;
  localparam int WR_CAP = 8;
  localparam int ROB_SLOTS = 128;
  localparam int HANG_CYCLES = 20000;
  localparam int WARMUP_CYCLES = 2000;
  localparam int MEASURE_CYCLES = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1250 clk = ~clk;

  // Port side
  logic [NUM_PORTS-1:0] rd_req_valid;
  logic [NUM_PORTS-1:0] rd_req_ready;
  logic [NUM_PORTS*CHN_LR_W-1:0] rd_req_lr;
  logic [NUM_PORTS*CHN_ROB_SLOT_W-1:0] rd_req_slot;
  logic [NUM_PORTS-1:0] wr_req_valid;
  logic [NUM_PORTS-1:0] wr_req_ready;
  logic [NUM_PORTS*CHN_LR_W-1:0] wr_req_lr;
  logic [NUM_PORTS*CHN_LINE_W-1:0] wr_req_data;
  logic [NUM_PORTS*CHN_LINE_BE_W-1:0] wr_req_be;
  logic [NUM_PORTS-1:0] rd_issue;
  logic [NUM_PORTS-1:0] wr_issue;

  // Configuration and sequencer
  logic [NUM_PORTS*CHN_CP_W-1:0] cfg_port;
  logic [CHN_CS_W-1:0] cfg_sched;
  logic [CHN_CR_W-1:0] cfg_ref;
  logic [CHN_CW_W-1:0] cfg_pwr;
  logic [CHN_CY_W-1:0] cfg_phy;
  logic init_done;
  logic sw_swap;
  logic [CHN_RATE_W-1:0] cur_rate;
  logic tset_wr_en;
  logic [CHN_TP_IDX_W-1:0] tset_wr_idx;
  logic [CHN_TP_W-1:0] tset_wr_data;
  logic seq_cmd_ready;
  logic active_empty;
  logic banks_closed;
  logic banks_open;
  logic phy_idle;
  logic ref_clear;
  logic [CHN_CR_DEBT_W-1:0] ref_debt;
  logic [CHN_PST_W-1:0] pstate;
  logic data_busy;
  logic refab_issued;
  logic refpb_issued;
  logic ref_late;
  logic seq_timing_ok;
  logic mrr_seq_valid;
  logic [CHN_OP_W-1:0] mrr_seq_data;
  logic busy;
  logic mr4_alarm;
  logic drift_alarm;
  logic hs_timeout;
  logic [CHN_PHASES-1:0] bus_slots;
  logic [7:0] queue_occ;

  // Read return
  logic ret_valid;
  logic ret_ready;
  logic [CHN_PORT_W-1:0] ret_port;
  logic [CHN_ROB_SLOT_W-1:0] ret_slot;
  logic [CHN_LINE_W-1:0] ret_data;

  // DFI
  logic [CHN_PHASES*CHN_CMD_W-1:0] dfi_cmd;
  logic [CHN_PHASES*CHN_BG_W-1:0] dfi_bg;
  logic [CHN_PHASES*CHN_BA_W-1:0] dfi_ba;
  logic [CHN_PHASES*CHN_ROW_W-1:0] dfi_row;
  logic [CHN_PHASES*CHN_COL_W-1:0] dfi_col;
  logic [CHN_PHASES-1:0] dfi_bl16;
  logic [CHN_PHASES-1:0] dfi_half;
  logic [CHN_PHASES-1:0] dfi_ap;
  logic [CHN_PHASES*CHN_MA_W-1:0] dfi_ma;
  logic [CHN_PHASES*CHN_OP_W-1:0] dfi_op;
  logic [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_wrdata;
  logic [CHN_PHASES*CHN_PH_BE_W-1:0] dfi_wrdata_be;
  logic [CHN_PHASES-1:0] dfi_wrdata_en;
  logic [CHN_PHASES-1:0] dfi_rddata_en;
  logic [CHN_PHASES*CHN_PH_DATA_W-1:0] dfi_rddata;
  logic [CHN_PHASES-1:0] dfi_rddata_valid;
  logic dfi_init_complete;
  logic dfi_lp_req;
  logic [CHN_LP_WAKE_W-1:0] dfi_lp_wakeup;
  logic dfi_lp_ack;
  logic dfi_phyupd_req;
  logic dfi_phyupd_ack;
  logic dfi_ctrlupd_req;
  logic dfi_ctrlupd_ack;
  logic dfi_retrain_req;
  logic dfi_retrain_ack;
  logic dfi_wck_en;

  chn_channel #(
      .NUM_PORTS(NUM_PORTS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_BANKS(NUM_BANKS),
      .RRB_LINES(RRB_LINES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_lr(rd_req_lr),
      .rd_req_slot(rd_req_slot),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req_lr(wr_req_lr),
      .wr_req_data(wr_req_data),
      .wr_req_be(wr_req_be),
      .port_rd_hi({NUM_PORTS{1'b1}}),
      .port_wr_hi({NUM_PORTS{1'b1}}),
      .port_rd_limited({NUM_PORTS{1'b0}}),
      .port_wr_limited({NUM_PORTS{1'b0}}),
      .rd_issue(rd_issue),
      .wr_issue(wr_issue),
      .cfg_port(cfg_port),
      .cfg_sched(cfg_sched),
      .cfg_ref(cfg_ref),
      .cfg_pwr(cfg_pwr),
      .cfg_phy(cfg_phy),
      .init_done(init_done),
      .sw_armed(1'b0),
      .sw_swap(sw_swap),
      .sw_own_power(1'b0),
      .cur_rate(cur_rate),
      .tset_wr_en(tset_wr_en),
      .tset_wr_idx(tset_wr_idx),
      .tset_wr_data(tset_wr_data),
      .seq_cmd_valid(1'b0),
      .seq_cmd_cd({CHN_CD_W{1'b0}}),
      .seq_cmd_ready(seq_cmd_ready),
      .seq_hold(1'b0),
      .active_empty(active_empty),
      .banks_closed(banks_closed),
      .banks_open(banks_open),
      .phy_idle(phy_idle),
      .ref_clear(ref_clear),
      .ref_debt(ref_debt),
      .ref_level(),
      .ref_bank(),
      .ref_busy(),
      .pstate(pstate),
      .data_busy(data_busy),
      .refab_issued(refab_issued),
      .refpb_issued(refpb_issued),
      .ref_late(ref_late),
      .seq_timing_ok(seq_timing_ok),
      .mrr_seq_valid(mrr_seq_valid),
      .mrr_seq_data(mrr_seq_data),
      .busy(busy),
      .mr4_alarm(mr4_alarm),
      .drift_alarm(drift_alarm),
      .hs_timeout(hs_timeout),
      .bus_slots(bus_slots),
      .queue_occ(queue_occ),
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

  chn_phy_model #(
      .CH(0),
      .SEED(SEED),
      .START_INIT(1'b1),
      .START_RATE(RATE)
  ) u_phy (
      .clk(clk),
      .rst_n(rst_n),
      .dfi_reset_n(1'b1),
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
      .dfi_init_start(1'b0),
      .dfi_init_complete(dfi_init_complete),
      .dfi_frequency(CHN_RATE_W'(RATE)),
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

  // Requests waiting in each port
  typedef struct {
    logic [CHN_LR_W-1:0] lr;
    logic [CHN_LINE_W-1:0] data;
    logic [CHN_LINE_BE_W-1:0] be;
    longint not_before;
  } req_t;

  typedef struct {
    bit busy;
    logic [CHN_LR_W-1:0] lr;
    logic [CHN_LINE_W-1:0] expect_line;
    longint accepted;
  } outstanding_t;

  req_t rd_queue[NUM_PORTS][$];
  req_t wr_queue[NUM_PORTS][$];
  outstanding_t outstanding[NUM_PORTS][ROB_SLOTS];
  int rd_slot_held[NUM_PORTS];
  int outstanding_count;

  // Line memory of the testbench, keyed like the device's lines
  logic [CHN_LINE_W-1:0] line_mem[int];
  logic [CHN_LR_W-1:0] written_lr[int];

  // Run state
  longint cycle;
  longint last_progress;
  int valid_pct;
  int ready_pct;
  bit mix_two_to_one;
  longint offered_reads;
  longint offered_writes;
  logic [31:0] rng;
  int data_errors;
  int failures;
  int target_misses;
  longint rd_accepted;
  longint wr_accepted;
  longint rd_returned;
  longint lone_write_cycle;
  int lone_write_port;
  longint lone_write_latency;
  longint max_read_latency;
  string case_name;
  int case_errors_at_start;
  int cases_passed;
  int cases_failed;

  function automatic logic [31:0] rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int rand_below(int n);
    return int'(rand32() % n);
  endfunction

  function automatic logic [CHN_LINE_W-1:0] rand_line();
    logic [CHN_LINE_W-1:0] l;
    for (int w = 0; w < CHN_LINE_W / 32; w++) l[w*32+:32] = rand32();
    return l;
  endfunction

  function automatic int key_of(logic [CHN_LR_W-1:0] lr);
    return (int'(lr[CHN_LR_BANK+:CHN_BANK_W]) << (CHN_ROW_W + CHN_COL_W)) |
        (int'(lr[CHN_LR_ROW+:CHN_ROW_W]) << CHN_COL_W) | int'(lr[CHN_LR_COL+:CHN_COL_W]);
  endfunction

  function automatic logic [CHN_LINE_W-1:0] mem_line(logic [CHN_LR_W-1:0] lr);
    int key;
    key = key_of(lr);
    if (line_mem.exists(key)) return line_mem[key];
    return fill_line(
        int'(lr[CHN_LR_BANK+:CHN_BANK_W]),
        int'(lr[CHN_LR_ROW+:CHN_ROW_W]),
        int'(lr[CHN_LR_COL+:CHN_COL_W])
    );
  endfunction

  // Line address of channel 0 from an index (the channel bit is line address bit 2)
  function automatic longint channel_line(longint index);
    return ((index >> 2) << 3) | (index & 3);
  endfunction

  function automatic longint random_line();
    return channel_line(longint'(rand32() & 32'h007F_FFFF));
  endfunction

  function automatic void push_read(int port, longint laddr, longint not_before = 0);
    req_t r;
    r.lr = map_line(laddr);
    r.data = '0;
    r.be = '0;
    r.not_before = not_before;
    rd_queue[port].push_back(r);
  endfunction

  // Full-line or one-half write with random data and byte enables
  function automatic void push_write(int port, longint laddr, longint not_before = 0,
                                     bit partial = 1'b0);
    req_t w;
    bit   half;
    w.data = rand_line();
    w.be   = '1;
    half   = rand32() & 1;
    if (partial && rand_below(2) == 0) begin
      w.lr = map_line(laddr, 1'b1, half);
      w.be = '0;
      for (int i = 0; i < 32; i++) w.be[32*half+i] = rand32() & 1;
    end else begin
      w.lr = map_line(laddr);
      if (partial) w.be = {rand32(), rand32()};
    end
    w.not_before = not_before;
    wr_queue[port].push_back(w);
  endfunction

  function automatic int pending_requests();
    int n;
    n = 0;
    for (int p = 0; p < NUM_PORTS; p++) n += rd_queue[p].size() + wr_queue[p].size();
    return n;
  endfunction

  // True when a request is due, so an idle channel counts as a hang
  function automatic bit request_due();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_queue[p].size() != 0 && rd_queue[p][0].not_before <= cycle) return 1'b1;
      if (wr_queue[p].size() != 0 && wr_queue[p][0].not_before <= cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int free_slot(int port);
    for (int s = 0; s < ROB_SLOTS; s++) if (!outstanding[port][s].busy) return s;
    return -1;
  endfunction

  function automatic void error(string msg);
    data_errors++;
    if (data_errors <= 20) $error("tb_channel %s @cycle %0d: %s", case_name, cycle, msg);
  endfunction

  // Check one returned line against the line memory snapshot
  function automatic void check_return(int port, int slot, logic [CHN_LINE_W-1:0] data);
    logic [CHN_LR_W-1:0] lr;
    int lo;
    int hi;
    if (port >= NUM_PORTS || !outstanding[port][slot].busy) begin
      error($sformatf("line returned to port %0d slot %0d with no read outstanding", port, slot));
      return;
    end
    lr = outstanding[port][slot].lr;
    lo = 0;
    hi = CHN_LINE_BYTES;
    if (lr[CHN_LR_BL16]) begin
      lo = 32 * lr[CHN_LR_HALF];
      hi = lo + 32;
    end
    for (int b = lo; b < hi; b++)
    if (data[b*8+:8] !== outstanding[port][slot].expect_line[b*8+:8]) begin
      error($sformatf(
            "read of bank %0d row %0d col %0d (port %0d slot %0d) byte %0d is %02h, expected %02h",
            lr[CHN_LR_BANK+:CHN_BANK_W],
            lr[CHN_LR_ROW+:CHN_ROW_W],
            lr[CHN_LR_COL+:CHN_COL_W],
            port,
            slot,
            b,
            data[b*8+:8],
            outstanding[port][slot].expect_line[b*8+:8]
            ));
      break;
    end
    if (cycle - outstanding[port][slot].accepted > max_read_latency)
      max_read_latency = cycle - outstanding[port][slot].accepted;
    outstanding[port][slot].busy = 1'b0;
    outstanding_count--;
    rd_returned++;
  endfunction

  // Port driver, line memory and read checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= '0;
      wr_req_valid <= '0;
      rd_req_lr <= '0;
      rd_req_slot <= '0;
      wr_req_lr <= '0;
      wr_req_data <= '0;
      wr_req_be <= '0;
      ret_ready <= 1'b0;
      cycle <= 0;
    end else begin
      logic [NUM_PORTS-1:0] rd_valid_next;
      logic [NUM_PORTS-1:0] wr_valid_next;
      rd_valid_next = rd_req_valid;
      wr_valid_next = wr_req_valid;

      // Accept writes before reads of the same cycle
      for (int p = 0; p < NUM_PORTS; p++)
      if (wr_req_valid[p] && wr_req_ready[p]) begin
        req_t w;
        logic [CHN_LINE_W-1:0] line;
        int key;
        w = wr_queue[p].pop_front();
        key = key_of(w.lr);
        line = mem_line(w.lr);
        for (int b = 0; b < CHN_LINE_BYTES; b++) if (w.be[b]) line[b*8+:8] = w.data[b*8+:8];
        line_mem[key] = line;
        written_lr[key] = w.lr;
        wr_valid_next[p] = 1'b0;
        wr_accepted++;
        last_progress = cycle;
        if (p == lone_write_port && lone_write_cycle < 0) lone_write_cycle = cycle;
      end
      for (int p = 0; p < NUM_PORTS; p++)
      if (rd_req_valid[p] && rd_req_ready[p]) begin
        req_t r;
        int   s;
        r = rd_queue[p].pop_front();
        s = rd_slot_held[p];
        outstanding[p][s].busy = 1'b1;
        outstanding[p][s].lr = r.lr;
        outstanding[p][s].expect_line = mem_line(r.lr);
        outstanding[p][s].accepted = cycle;
        outstanding_count++;
        rd_valid_next[p] = 1'b0;
        rd_accepted++;
        last_progress = cycle;
      end

      // Returned lines
      if (ret_valid && ret_ready) begin
        check_return(int'(ret_port), int'(ret_slot), ret_data);
        last_progress = cycle;
      end

      // Lone write issue time
      if (lone_write_port >= 0 && lone_write_cycle >= 0 && lone_write_latency < 0 && wr_issue[lone_write_port])
        lone_write_latency = cycle - lone_write_cycle;

      // Offer new requests with random valid timing, two reads per write when asked
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit read_turn;
        bit write_turn;
        read_turn  = !mix_two_to_one || offered_reads < 2 * offered_writes + 16;
        write_turn = !mix_two_to_one || 2 * offered_writes < offered_reads + 16;
        if (!rd_valid_next[p] && read_turn && rd_queue[p].size() != 0 && rd_queue[p][0].not_before <= cycle &&
            rand_below(
                100
            ) < valid_pct) begin
          int s;
          s = free_slot(p);
          if (s >= 0) begin
            rd_slot_held[p]  = s;
            rd_valid_next[p] = 1'b1;
            offered_reads++;
            rd_req_lr[p*CHN_LR_W+:CHN_LR_W] <= rd_queue[p][0].lr;
            rd_req_slot[p*CHN_ROB_SLOT_W+:CHN_ROB_SLOT_W] <= CHN_ROB_SLOT_W'(s);
          end
        end
        if (!wr_valid_next[p] && write_turn && wr_queue[p].size() != 0 && wr_queue[p][0].not_before <= cycle &&
            rand_below(
                100
            ) < valid_pct) begin
          wr_valid_next[p] = 1'b1;
          offered_writes++;
          wr_req_lr[p*CHN_LR_W+:CHN_LR_W] <= wr_queue[p][0].lr;
          wr_req_data[p*CHN_LINE_W+:CHN_LINE_W] <= wr_queue[p][0].data;
          wr_req_be[p*CHN_LINE_BE_W+:CHN_LINE_BE_W] <= wr_queue[p][0].be;
        end
      end
      rd_req_valid <= rd_valid_next;
      wr_req_valid <= wr_valid_next;
      ret_ready <= (rand_below(100) < ready_pct);
      cycle <= cycle + 1;
    end
  end

  // Same-cycle command pairs seen on the DFI
  longint pair_act_col;
  longint pair_act_spill;
  longint pair_col_pre;

  always @(posedge clk) begin
    if (rst_n) begin
      int c0;
      int c1;
      c0 = int'(dfi_cmd[0+:CHN_CMD_W]);
      c1 = int'(dfi_cmd[CHN_CMD_W+:CHN_CMD_W]);
      if ((c0 == CHN_CMD_ACT && c1 inside {CHN_CMD_RD, CHN_CMD_WR}) ||
          (c1 == CHN_CMD_ACT && c0 inside {CHN_CMD_RD, CHN_CMD_WR}))
        pair_act_col++;
      if (c1 == CHN_CMD_ACT) pair_act_spill++;
      if ((c0 inside {CHN_CMD_RD, CHN_CMD_WR} && c1 == CHN_CMD_PRE) ||
          (c1 inside {CHN_CMD_RD, CHN_CMD_WR} && c0 == CHN_CMD_PRE))
        pair_col_pre++;
    end
  end

  // Lost data slots of the measurement window by cause. The monitor keeps its own record of
  // the DFI commands, the data enables and the admissions, and judges every idle data slot
  // against the timing set alone.
  typedef enum int {
    LOSS_TURNAROUND,
    LOSS_COLUMN,
    LOSS_NO_ROW,
    LOSS_NO_ROW_TURN,
    LOSS_ACT_RATE,
    LOSS_BANK_BUSY,
    LOSS_REFRESH,
    LOSS_EMPTY,
    LOSS_OTHER,
    LOSS_KINDS
  } loss_e;

  typedef struct {
    longint tick;
    int cmd;
    int bank;
  } dfi_event_t;

  bit loss_rec;
  bit loss_win;
  longint loss_cycle;
  dfi_event_t loss_cmds[$];
  longint loss_idle[$];
  longint loss_rd_adm[$];
  longint loss_wr_adm[$];
  longint loss_busy;
  longint loss_win_rd;
  longint loss_win_wr;
  longint loss_turns;
  bit loss_last_wr;
  longint loss_count[LOSS_KINDS];

  always @(posedge clk) begin
    if (!rst_n) begin
      loss_cycle <= 0;
    end else begin
      loss_cycle <= loss_cycle + 1;
      if (loss_rec) begin
        for (int ph = 0; ph < CHN_PHASES; ph++) begin
          dfi_event_t e;
          e.tick = 2 * loss_cycle + ph;
          e.cmd = int'(dfi_cmd[ph*CHN_CMD_W+:CHN_CMD_W]);
          e.bank =
              bank_of(int'(dfi_bg[ph*CHN_BG_W+:CHN_BG_W]), int'(dfi_ba[ph*CHN_BA_W+:CHN_BA_W]));
          if (e.cmd != CHN_CMD_NOP) loss_cmds.push_back(e);
          if (loss_win && (e.cmd == CHN_CMD_RD)) loss_win_rd++;
          if (loss_win && (e.cmd == CHN_CMD_WR)) loss_win_wr++;
          if (loss_win && (e.cmd == CHN_CMD_RD) && loss_last_wr) loss_turns++;
          if (e.cmd == CHN_CMD_RD || e.cmd == CHN_CMD_WR) loss_last_wr = (e.cmd == CHN_CMD_WR);
          if (loss_win && (dfi_rddata_en[ph] || dfi_wrdata_en[ph])) loss_busy++;
          else if (loss_win) loss_idle.push_back(2 * loss_cycle + ph);
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (rd_req_valid[p] && rd_req_ready[p]) loss_rd_adm.push_back(2 * loss_cycle);
          if (wr_req_valid[p] && wr_req_ready[p]) loss_wr_adm.push_back(2 * loss_cycle);
        end
      end
    end
  end

  // Refresh debt seen on the DFI, counted from the programmed interval and the REF commands
  bit debt_watch;
  longint debt_watch_start;
  longint refs_seen;
  int debt_peak;
  int debt_over;

  always @(posedge clk) begin
    if (rst_n && debt_watch) begin
      int c;
      int est;
      for (int ph = 0; ph < CHN_PHASES; ph++) begin
        c = int'(dfi_cmd[ph*CHN_CMD_W+:CHN_CMD_W]);
        if (c == CHN_CMD_REFPB) refs_seen++;
        if (c == CHN_CMD_REFAB) refs_seen += cfg_ref[CHN_CR_PER_BANK] ? NUM_BANKS : 1;
      end
      est = int'((cycle - debt_watch_start) / cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] -
                 refs_seen);
      if (est > debt_peak) debt_peak = est;
      // One interval of slack covers the phase of the controller's interval counter
      if (est > REF_DEBT_LIMIT + 1 || ref_debt > REF_DEBT_LIMIT) begin
        debt_over++;
        if (debt_over <= 5)
          error(
              $sformatf(
              "refresh debt %0d on the DFI, %0d reported, limit %0d", est, ref_debt, REF_DEBT_LIMIT
              ));
      end
    end
  end

  task automatic loss_start();
    loss_cmds.delete();
    loss_idle.delete();
    loss_rd_adm.delete();
    loss_wr_adm.delete();
    loss_busy = 0;
    loss_win_rd = 0;
    loss_win_wr = 0;
    loss_turns = 0;
    loss_win = 1'b0;
    loss_rec = 1'b1;
  endtask

  function automatic longint ck_ticks(int idx);
    return longint'(tp(RATE, idx)) * longint'(ticks_per_ck(RATE));
  endfunction

  // Entries of a sorted tick list before a tick
  function automatic int count_before(ref longint list[$], input longint tick);
    int lo;
    int hi;
    lo = 0;
    hi = list.size();
    while (lo < hi) begin
      int mid;
      mid = (lo + hi) / 2;
      if (list[mid] < tick) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  function automatic string loss_name(loss_e k);
    case (k)
      LOSS_TURNAROUND: return "read/write turnaround (tWTR, tRTW)";
      LOSS_COLUMN: return "column spacing (tCCD)";
      LOSS_NO_ROW: return "no open row, within a batch";
      LOSS_NO_ROW_TURN: return "no open row, after a turnaround";
      LOSS_ACT_RATE: return "tRRD/tFAW";
      LOSS_BANK_BUSY: return "bank busy (tRC, tRAS, tWRPRE, tRTP, tRP)";
      LOSS_REFRESH: return "refresh";
      LOSS_EMPTY: return "empty queue";
      default: return "other (row open, command not picked)";
    endcase
  endfunction

  // Judge one idle data slot by the command that next filled the bus
  function automatic loss_e judge_slot(longint slot, ref int col_idx[$],
                                       ref longint rd_issue_ticks[$], ref longint wr_issue_ticks[$],
                                       input int next);
    dfi_event_t n;
    bit n_rd;
    longint t;
    longint u;
    longint bound;
    longint turn_end;
    int ni;
    int last_act;
    int prev_act;
    int acts;
    if (next < 0) return LOSS_OTHER;
    ni = col_idx[next];
    n = loss_cmds[ni];
    n_rd = (n.cmd == CHN_CMD_RD);
    t = slot - (n_rd ? ck_ticks(CHN_TP_PHYRDEN) : ck_ticks(CHN_TP_PHYWRDATA));

    // Nothing of the filling command's direction waited at the time it was needed
    if (n_rd && count_before(loss_rd_adm, t + 1) <= count_before(rd_issue_ticks, t))
      return LOSS_EMPTY;
    if (!n_rd && count_before(loss_wr_adm, t + 1) <= count_before(wr_issue_ticks, t))
      return LOSS_EMPTY;

    // Column rules against the earlier column commands
    turn_end = -1;
    bound = -1;
    for (int k = ni - 1; k >= 0 && loss_cmds[k].tick > n.tick - 256; k--) begin
      dfi_event_t x;
      bit same_bg;
      x = loss_cmds[k];
      if (x.cmd != CHN_CMD_RD && x.cmd != CHN_CMD_WR) continue;
      same_bg = (x.bank >> CHN_BA_W) == (n.bank >> CHN_BA_W);
      if (x.cmd != n.cmd) begin
        longint e;
        e = x.tick + (x.cmd == CHN_CMD_WR ? ck_ticks(same_bg ? CHN_TP_TWTRL : CHN_TP_TWTRS) :
                      ck_ticks(CHN_TP_TRTW));
        if (e > turn_end) turn_end = e;
      end else begin
        longint e;
        e = x.tick + ck_ticks(same_bg ? CHN_TP_TCCDL : CHN_TP_TCCDS);
        if (e > bound) bound = e;
      end
    end
    if (t < turn_end) return LOSS_TURNAROUND;
    if (t < bound) return LOSS_COLUMN;

    // The row of the filling command and the ACT that opened it
    last_act = -1;
    for (int k = ni - 1; k >= 0; k--)
    if (loss_cmds[k].cmd == CHN_CMD_ACT && loss_cmds[k].bank == n.bank) begin
      last_act = k;
      break;
    end
    if (last_act < 0 || t >= loss_cmds[last_act].tick + ck_ticks(CHN_TP_TRCD)) return LOSS_OTHER;

    // Why that ACT did not come early enough, judged at the latest time it would have had to
    u = t - ck_ticks(CHN_TP_TRCD);
    prev_act = -1;
    for (int k = last_act - 1; k >= 0; k--) begin
      dfi_event_t x;
      x = loss_cmds[k];
      if ((x.cmd == CHN_CMD_REFPB || x.cmd == CHN_CMD_RFMPB) && x.bank == n.bank &&
          x.tick + ck_ticks(
              CHN_TP_TRFCPB
          ) > u)
        return LOSS_REFRESH;
      if (x.cmd == CHN_CMD_REFAB && x.tick + ck_ticks(CHN_TP_TRFCAB) > u) return LOSS_REFRESH;
      if (x.cmd == CHN_CMD_ACT && x.bank == n.bank) begin
        prev_act = k;
        break;
      end
    end
    if (prev_act >= 0) begin
      longint pre_at;
      pre_at = loss_cmds[prev_act].tick + ck_ticks(CHN_TP_TRAS);
      if (u < loss_cmds[prev_act].tick + ck_ticks(CHN_TP_TRC)) return LOSS_BANK_BUSY;
      for (int k = prev_act + 1; k < last_act; k++) begin
        dfi_event_t x;
        longint e;
        x = loss_cmds[k];
        if (x.bank != n.bank) continue;
        e = (x.cmd == CHN_CMD_RD) ? x.tick + ck_ticks(CHN_TP_TRTP) : (x.cmd == CHN_CMD_WR) ?
            x.tick + ck_ticks(CHN_TP_TWRPRE) : -1;
        if (e > pre_at) pre_at = e;
      end
      if (u < pre_at + ck_ticks(CHN_TP_TRPPB)) return LOSS_BANK_BUSY;
    end
    acts = 0;
    for (int k = last_act - 1; k >= 0 && loss_cmds[k].tick > u - ck_ticks(CHN_TP_TFAW); k--)
    if (loss_cmds[k].cmd == CHN_CMD_ACT && loss_cmds[k].tick <= u) begin
      if (loss_cmds[k].tick > u - ck_ticks(CHN_TP_TRRD)) return LOSS_ACT_RATE;
      acts++;
    end
    if (acts >= 4) return LOSS_ACT_RATE;
    if (t < turn_end + ck_ticks(CHN_TP_TRCD) + 64) return LOSS_NO_ROW_TURN;
    return LOSS_NO_ROW;
  endfunction

  // Print the breakdown of the window
  task automatic loss_report();
    int col_idx[$];
    longint col_data[$];
    longint col_tick[$];
    longint rd_issue_ticks[$];
    longint wr_issue_ticks[$];
    int next;
    longint lost;
    loss_rec = 1'b0;
    for (int k = 0; k < LOSS_KINDS; k++) loss_count[k] = 0;
    foreach (loss_cmds[k]) begin
      if (loss_cmds[k].cmd == CHN_CMD_RD) begin
        col_idx.push_back(k);
        col_tick.push_back(loss_cmds[k].tick);
        col_data.push_back(loss_cmds[k].tick + ck_ticks(CHN_TP_PHYRDEN));
        rd_issue_ticks.push_back(loss_cmds[k].tick);
      end else if (loss_cmds[k].cmd == CHN_CMD_WR) begin
        col_idx.push_back(k);
        col_tick.push_back(loss_cmds[k].tick);
        col_data.push_back(loss_cmds[k].tick + ck_ticks(CHN_TP_PHYWRDATA));
        wr_issue_ticks.push_back(loss_cmds[k].tick);
      end
    end

    // Each idle slot goes to the column command whose data starts next
    foreach (loss_idle[s]) begin
      longint best;
      next = -1;
      best = -1;
      for (int k = count_before(col_tick, loss_idle[s] - 32); k < col_data.size(); k++) begin
        if (next >= 0 && col_tick[k] > best) break;
        if (col_data[k] >= loss_idle[s] && (next < 0 || col_data[k] < best)) begin
          next = k;
          best = col_data[k];
        end
      end
      loss_count[judge_slot(loss_idle[s], col_idx, rd_issue_ticks, wr_issue_ticks, next)]++;
    end
    lost = loss_idle.size();
    $display("[tb_channel] %s: window mix %0d reads, %0d writes (%0.2f reads per write)",
             case_name, loss_win_rd, loss_win_wr,
             loss_win_wr == 0 ? 0.0 : real'(loss_win_rd) / real'(loss_win_wr));
    $display("[tb_channel] %s: %0d busy and %0d idle data slots in the window", case_name,
             loss_busy, lost);
    $display("[tb_channel] %s: %0d write batches, %0.1f writes and %0.1f reads per batch pair",
             case_name, loss_turns, real'(loss_win_wr) / real'(loss_turns > 0 ? loss_turns : 1),
             real'(loss_win_rd) / real'(loss_turns > 0 ? loss_turns : 1));
    for (int k = 0; k < LOSS_KINDS; k++) begin
      string name;
      name = loss_name(loss_e'(k));
      while (name.len() < 44) name = {name, " "};
      $display("[tb_channel] %s:   lost to %s %6d slots, %5.1f%% of the window", case_name, name,
               loss_count[k], 100.0 * real'(loss_count[k]) / real'(loss_busy + lost));
    end
  endtask

  // Configuration defaults of every case
  task automatic configure();
    for (int p = 0; p < NUM_PORTS; p++)
      cfg_port[p*CHN_CP_W+:CHN_CP_W] = cfg_port_default(RD_CAP, WR_CAP);
    cfg_sched = cfg_sched_default();
    cfg_ref = cfg_ref_default(1'b1);
    cfg_pwr = cfg_pwr_default();
    cfg_phy = cfg_phy_default();
    init_done = 1'b0;
    sw_swap = 1'b0;
    cur_rate = CHN_RATE_W'(RATE);
    tset_wr_en = 1'b0;
    tset_wr_idx = '0;
    tset_wr_data = '0;
  endtask

  task automatic write_timing_set(int rate);
    for (int i = 0; i < CHN_TP_NUM; i++) begin
      @(negedge clk);
      tset_wr_en   = 1'b1;
      tset_wr_idx  = CHN_TP_IDX_W'(i);
      tset_wr_data = CHN_TP_W'(tset[rate][i]);
    end
    @(negedge clk);
    tset_wr_en = 1'b0;
  endtask

  // Select per-bank or all-bank refresh and the debt bound of the device model.
  // The debt limit counts refresh commands, so a REFPB is one sixteenth of an interval.
  task automatic set_refresh_mode(bit per_bank);
    int unit;
    unit = per_bank ? 1 : 16;
    cfg_ref[CHN_CR_PER_BANK] = per_bank;
    cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = per_bank ? REF_INTERVAL_PB_CYCLES : REF_INTERVAL_CYCLES;
    u_phy.u_device.set_debt_bound((REF_DEBT_LIMIT + 2) * unit, -(REF_CREDIT + 2) * unit - 16);
  endtask

  // Reset both sides, load the timing set into both slots and start
  task automatic start_case(string name, int vpct = 100, int rpct = 100);
    case_name = name;
    case_errors_at_start = data_errors + u_phy.error_count() + target_misses;
    $display("[tb_channel] case %s: start", name);
    configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_queue[p].delete();
      wr_queue[p].delete();
      rd_slot_held[p] = 0;
      for (int s = 0; s < ROB_SLOTS; s++) outstanding[p][s].busy = 1'b0;
    end
    line_mem.delete();
    written_lr.delete();
    pair_act_col   = 0;
    pair_act_spill = 0;
    pair_col_pre   = 0;
    u_phy.u_device.clear_counts();
    outstanding_count = 0;
    rd_accepted = 0;
    wr_accepted = 0;
    rd_returned = 0;
    lone_write_port = -1;
    lone_write_cycle = -1;
    lone_write_latency = -1;
    valid_pct = vpct;
    ready_pct = rpct;
    mix_two_to_one = 1'b0;
    offered_reads = 0;
    offered_writes = 0;
    max_read_latency = 0;
    debt_watch = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    last_progress = 0;

    set_refresh_mode(1'b1);
    write_timing_set(RATE);
    @(negedge clk);
    sw_swap = 1'b1;
    @(negedge clk);
    sw_swap = 1'b0;
    write_timing_set(RATE);
    repeat (4) @(negedge clk);
    init_done = 1'b1;
  endtask

  // Hang bound, longer than a deep-sleep exit (tXDSM) when deep sleep is enabled
  function automatic longint hang_limit();
    if (!cfg_pwr[CHN_CW_DS_EN]) return longint'(HANG_CYCLES);
    return longint'(HANG_CYCLES) + longint'(tp(RATE, CHN_TP_TXDSM)) * ticks_per_ck(RATE) / 2;
  endfunction

  // Run until every request is done, with a hang watchdog
  task automatic drain(longint limit);
    longint start;
    start = cycle;
    while (pending_requests() != 0 || outstanding_count != 0) begin
      @(posedge clk);
      if (!request_due() && outstanding_count == 0) last_progress = cycle;
      if ((cycle - start) % 2000 == 0)
        $display(
            "[tb_channel] %s cycle %0d: reads %0d/%0d returned, writes %0d accepted, %0d waiting",
            case_name,
            cycle,
            rd_returned,
            rd_accepted,
            wr_accepted,
            pending_requests()
        );
      if (cycle - last_progress > hang_limit()) begin
        error($sformatf(
              "no progress for %0d cycles (%0d requests waiting, %0d reads outstanding)",
              hang_limit(),
              pending_requests(),
              outstanding_count
              ));
        return;
      end
      if (cycle - start > limit) begin
        error($sformatf("case did not finish in %0d cycles", limit));
        return;
      end
    end
    repeat (300) @(posedge clk);
  endtask

  // Read back every written line
  task automatic read_back();
    int n;
    n = 0;
    foreach (written_lr[key]) begin
      logic [CHN_LR_W-1:0] lr;
      lr = written_lr[key];
      lr[CHN_LR_BL16] = 1'b0;
      lr[CHN_LR_HALF] = 1'b0;
      begin
        req_t r;
        r.lr = lr;
        r.data = '0;
        r.be = '0;
        r.not_before = 0;
        rd_queue[n%NUM_PORTS].push_back(r);
      end
      n++;
    end
    $display("[tb_channel] %s: reading back %0d written lines", case_name, n);
    drain(200000);
  endtask

  task automatic end_case();
    int model_errors;
    bit ok;
    model_errors = u_phy.error_count();
    ok = (data_errors + model_errors + target_misses == case_errors_at_start);
    $display(
        "[tb_channel] %s: ACT %0d, RD %0d, WR %0d, PRE %0d, PREA %0d, REFPB %0d, REFAB %0d, MRR %0d, CASWS %0d",
        case_name, u_phy.u_device.command_count(CHN_CMD_ACT), u_phy.u_device.command_count(
        CHN_CMD_RD), u_phy.u_device.command_count(CHN_CMD_WR), u_phy.u_device.command_count(
        CHN_CMD_PRE), u_phy.u_device.command_count(CHN_CMD_PREA), u_phy.u_device.command_count(
        CHN_CMD_REFPB), u_phy.u_device.command_count(CHN_CMD_REFAB), u_phy.u_device.command_count(
        CHN_CMD_MRR), u_phy.u_device.command_count(CHN_CMD_CASWS));
    $display("[tb_channel] %s: RFMPB %0d, PDE %0d, SRE %0d, DSE %0d", case_name,
             u_phy.u_device.command_count(CHN_CMD_RFMPB), u_phy.u_device.command_count(CHN_CMD_PDE),
             u_phy.u_device.command_count(CHN_CMD_SRE), u_phy.u_device.command_count(CHN_CMD_DSE));
    $display(
        "[tb_channel] %s: cycles with ACT and a column command %0d, ACT on phase 1 %0d, column and PRE %0d",
        case_name, pair_act_col, pair_act_spill, pair_col_pre);
    $display("[tb_channel] %s: longest read latency %0d cycles", case_name, max_read_latency);
    if (ok) cases_passed++;
    else cases_failed++;
    $display(
        "[tb_channel] case %s: %s, %0d reads checked, %0d writes, %0d data errors, %0d model violations so far",
        case_name, ok ? "PASS" : "FAIL", rd_returned, wr_accepted, data_errors, model_errors);
  endtask

  // Measure data-bus utilization over a window with the queues kept full
  task automatic measure(int target);
    real util;
    loss_start();
    repeat (WARMUP_CYCLES) @(posedge clk);
    u_phy.util_reset();
    loss_win = 1'b1;
    for (int k = 0; k < MEASURE_CYCLES / 1000; k++) begin
      repeat (1000) @(posedge clk);
      $display("[tb_channel] %s cycle %0d: utilization so far %0.1f%%", case_name, cycle,
               u_phy.util_percent());
    end
    util = u_phy.util_percent();
    loss_win = 1'b0;
    if (pending_requests() == 0) error("request supply ran out inside the measurement window");

    // Let the commands that fill the last idle slots of the window issue, then judge the slots
    repeat (200) @(posedge clk);
    loss_report();
    if (RATE != CHN_RATE_6400) begin
      $display("[tb_channel] %s: utilization %0.1f%% (targets apply at 6400 only)", case_name,
               util);
    end else if (util < real'(target)) begin
      target_misses++;
      $display("[tb_channel] %s: utilization %0.1f%% MISSES the target of %0d%%", case_name, util,
               target);
    end else
      $display(
          "[tb_channel] %s: utilization %0.1f%% meets the target of %0d%%", case_name, util, target
      );
    // Keep only the requests already on the ports
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (rd_queue[p].size() > (rd_req_valid[p] ? 1 : 0)) void'(rd_queue[p].pop_back());
      while (wr_queue[p].size() > (wr_req_valid[p] ? 1 : 0)) void'(wr_queue[p].pop_back());
    end
  endtask

  // DR1: writes linked behind queued reads, then a lone write among reads
  task automatic case_dr1();
    longint lines[24];
    start_case("dr1", 100, 75);
    for (int i = 0; i < 24; i++) lines[i] = channel_line((longint'(i) << 13) | 4);
    for (int i = 0; i < 24; i++) push_read(i % 2, lines[i]);
    for (int i = 0; i < 24; i++) push_write(2 + i % 2, lines[i], cycle + 4 + i);
    drain(50000);
    read_back();

    // Lone write while three ports keep reading page hits
    lone_write_port = 3;
    for (int i = 0; i < 3000; i++) push_read(i % 3, channel_line(longint'(i) + 4096));
    push_write(3, random_line(), cycle + 200);
    drain(100000);
    if (lone_write_latency < 0) error("lone write never issued");
    else if (lone_write_latency > STARVE_AGE + 512)
      error($sformatf(
            "lone write issued %0d cycles after admission, bound %0d",
            lone_write_latency,
            STARVE_AGE + 512
            ));
    else
      $display(
          "[tb_channel] dr1: lone write issued %0d cycles after admission", lone_write_latency
      );
    read_back();

    // Writes offered at full rate on three ports must not starve the reads of the fourth
    lone_write_port  = -1;
    max_read_latency = 0;
    for (int i = 0; i < 3000; i++) push_write(i % 3, random_line());
    for (int i = 0; i < 400; i++) push_read(3, random_line(), cycle + 100);
    drain(200000);
    // A read becomes starved at STARVE_AGE, then it needs a batch turn, its ACT and its return
    if (max_read_latency > STARVE_AGE + 256)
      error($sformatf(
            "read waited %0d cycles behind writes, bound %0d", max_read_latency, STARVE_AGE + 256));
    else
      $display("[tb_channel] dr1: longest read latency behind writes %0d cycles", max_read_latency);
    end_case();
  endtask

  // DR2: same-bank RD and PRE, RD with MRR, ACT with a phase-1 column command
  task automatic case_dr2();
    start_case("dr2", 85, 80);
    for (int i = 0; i < 1500; i++)
      push_read(i % NUM_PORTS, channel_line(
                (longint'(rand_below(4)) << 11) | (rand_below(2) << 3) | rand_below(8) << 5));
    drain(100000);

    cfg_ref[CHN_CR_MR4_EN] = 1'b1;
    cfg_ref[CHN_CR_MR4_INTERVAL+:CHN_CR_MR4_INTERVAL_W] = 300;
    cfg_phy[CHN_CY_OSC_INTERVAL+:CHN_CY_INTERVAL_W] = 500;
    cfg_phy[CHN_CY_OSC_RUNTIME+:16] = 64;
    cfg_phy[CHN_CY_OSC_THRESH+:16] = 16'hFFFF;
    u_phy.u_device.set_mr(CHN_MR_OSC_LSB, 8'h40);
    u_phy.u_device.set_mr(CHN_MR_OSC_MSB, 8'h01);
    for (int i = 0; i < 3000; i++) push_read(i % NUM_PORTS, channel_line(i));
    drain(100000);
    if (u_phy.u_device.command_count(CHN_CMD_MRR) == 0)
      error("no MRR issued with MR4 and oscillator reads enabled");
    else
      $display("[tb_channel] dr2: %0d MRR among reads", u_phy.u_device.command_count(CHN_CMD_MRR));

    for (int i = 0; i < 3000; i++) begin
      if (i % 3 == 2) push_write(i % NUM_PORTS, random_line(), 0, 1'b1);
      else push_read(i % NUM_PORTS, random_line());
    end
    drain(100000);
    read_back();
    end_case();
  endtask

  // DR3: requests to a few hot lines admitted while their predecessors issue
  task automatic case_dr3();
    longint hot[4];
    start_case("dr3", 80, 90);
    cfg_ref[CHN_CR_RFM_EN] = 1'b1;
    cfg_ref[CHN_CR_RAA_IMT+:CHN_CR_RAA_W] = 8'd8;
    cfg_ref[CHN_CR_RAA_MMT+:CHN_CR_RAA_W] = 8'd24;
    cfg_ref[CHN_CR_RAA_DEC_REF+:CHN_CR_RAA_W] = 8'd4;
    cfg_ref[CHN_CR_RAA_DEC_RFM+:CHN_CR_RAA_W] = 8'd8;
    hot[0] = channel_line(100);
    hot[1] = channel_line(101);
    hot[2] = channel_line(100 + 64 * 4);
    hot[3] = channel_line(100 + 2048 * 4);
    for (int i = 0; i < 4000; i++) begin
      int p;
      p = rand_below(NUM_PORTS);
      if (rand_below(2) == 0) push_write(p, hot[rand_below(4)], 0, 1'b1);
      else push_read(p, hot[rand_below(4)]);
    end
    drain(200000);
    read_back();
    end_case();
  endtask

  // Page hits to one bank at full rate while refresh is postponed to its limit
  task automatic case_refresh_hot_bank();
    longint row_base;
    start_case("refresh_hot_bank", 100, 100);
    refs_seen = 0;
    debt_peak = 0;
    debt_over = 0;
    debt_watch_start = cycle;
    debt_watch = 1'b1;
    // Bank 5 (line address bits 4, 3, 1, 0 = 0101 in the map's order), one row, 32 columns
    row_base = (longint'(37) << 11) | 5'b01001;
    for (int i = 0; i < 6000; i++) begin
      longint laddr;
      laddr = row_base | (longint'(rand_below(32)) << 5);
      if (rand_below(2) == 0) push_write(rand_below(NUM_PORTS), laddr);
      else push_read(rand_below(NUM_PORTS), laddr);
    end
    drain(200000);
    debt_watch = 1'b0;
    $display("[tb_channel] refresh_hot_bank: %0d refreshes, peak debt %0d on the DFI, limit %0d",
             refs_seen, debt_peak, REF_DEBT_LIMIT);
    if (debt_peak < REF_DEBT_LIMIT - 1)
      error($sformatf("debt peaked at %0d, so refresh was never postponed to its limit", debt_peak
            ));
    read_back();
    end_case();
  endtask

  // Review case 1: a read slot recycled twice while a linked write waits
  task automatic case_generation_wrap();
    start_case("generation_wrap", 100, 60);
    set_refresh_mode(1'b0);
    for (int round = 0; round < 40; round++) begin
      longint hot;
      hot = channel_line(longint'(round) * 8 + 3);
      push_read(0, hot);
      push_write(1, hot);
      for (int i = 0; i < RQ_DEPTH; i++) push_read(2 + i % 2, random_line());
      push_read(0, hot);
      push_write(1, hot);
    end
    drain(400000);
    read_back();
    end_case();
  endtask

  // Review case 4: long write latency with the write queue kept full
  task automatic case_write_row_reuse();
    set_latency(RATE, default_rl(RATE), 40);
    start_case("write_row_reuse", 100, 100);
    for (int i = 0; i < 2000; i++) push_write(i % NUM_PORTS, random_line(), 0, 1'b1);
    drain(200000);
    read_back();
    end_case();
    default_set(RATE);
  endtask

  task automatic case_seq_reads();
    start_case("seq_reads_refresh", 100, 100);
    for (int i = 0; i < (WARMUP_CYCLES + MEASURE_CYCLES) * 3 / 4; i++)
      push_read(i % NUM_PORTS, channel_line(i));
    measure(90);
    drain(100000);
    end_case();
  endtask

  task automatic case_random_reads();
    start_case("random_reads", 100, 100);
    for (int i = 0; i < (WARMUP_CYCLES + MEASURE_CYCLES) * 3 / 4; i++)
      push_read(i % NUM_PORTS, random_line());
    measure(70);
    drain(100000);
    end_case();
  endtask

  task automatic case_mixed();
    start_case("random_read_write_2to1", 100, 100);
    mix_two_to_one = 1'b1;
    for (int i = 0; i < (WARMUP_CYCLES + MEASURE_CYCLES) * 3 / 4; i++)
      if (i % 3 == 2) push_write(i % NUM_PORTS, random_line());
      else push_read(i % NUM_PORTS, random_line());
    measure(60);
    drain(100000);
    end_case();
  endtask

  // PHY updates and controller updates under mixed traffic
  task automatic case_updates();
    start_case("updates", 90, 90);
    cfg_phy[CHN_CY_CTRLUPD+:CHN_CY_INTERVAL_W] = 2500;
    u_phy.set_phyupd(3000);
    for (int i = 0; i < 6000; i++)
      if (i % 3 == 2) push_write(i % NUM_PORTS, random_line(), 0, 1'b1);
      else push_read(i % NUM_PORTS, random_line());
    drain(200000);
    u_phy.set_phyupd(0);
    read_back();
    end_case();
  endtask

  // Sparse traffic with every power state enabled
  task automatic case_power();
    start_case("power", 2, 100);
    cfg_pwr[CHN_CW_PD_EN] = 1'b1;
    cfg_pwr[CHN_CW_SR_EN] = 1'b1;
    cfg_pwr[CHN_CW_SRPD_EN] = 1'b1;
    cfg_pwr[CHN_CW_DS_EN] = 1'b1;
    cfg_pwr[CHN_CW_CG_EN] = 1'b1;
    cfg_pwr[CHN_CW_PD_IDLE+:CHN_CW_PD_IDLE_W] = 16;
    cfg_pwr[CHN_CW_SR_IDLE+:CHN_CW_IDLE_W] = 400;
    cfg_pwr[CHN_CW_SRPD_IDLE+:CHN_CW_IDLE_W] = 200;
    cfg_pwr[CHN_CW_DS_IDLE+:CHN_CW_IDLE_W] = 1500;
    for (int i = 0; i < 300; i++)
      if (i % 3 == 2) push_write(i % NUM_PORTS, random_line(), 0, 1'b1);
      else push_read(i % NUM_PORTS, random_line());
    for (int i = 0; i < 12; i++) push_read(i % NUM_PORTS, random_line(), 15000 + i * 2500);
    drain(400000);
    $display("[tb_channel] power: %0d PDE, %0d SRE, %0d DSE issued", u_phy.u_device.command_count(
             CHN_CMD_PDE), u_phy.u_device.command_count(CHN_CMD_SRE), u_phy.u_device.command_count(
             CHN_CMD_DSE));

    // Idle gaps of 2500 cycles are far longer than the power-down and self-refresh timers
    if (u_phy.u_device.command_count(CHN_CMD_PDE) == 0) error("no power-down entry in idle gaps");
    if (u_phy.u_device.command_count(CHN_CMD_SRE) == 0) error("no self-refresh entry in idle gaps");
    read_back();
    end_case();
  endtask

  // Admission while a parked channel waits out its exit. From the first request offered to the
  // first ACT or column command, every cycle with an offer that the queue has room for must admit
  // one request of that direction.
  bit exit_watch;
  longint exit_cmd_cycle;
  longint exit_after;
  longint exit_stalls;
  longint exit_first_admit;
  longint exit_access;
  bit exit_ref_seen;
  bit exit_mrr_seen;
  int exit_rd_port[NUM_PORTS];
  int exit_wr_port[NUM_PORTS];
  int exit_rd_total;
  int exit_wr_total;

  always @(posedge clk) begin
    if (rst_n && exit_watch) begin
      bit rd_room;
      bit wr_room;
      bit rd_taken;
      bit wr_taken;
      bit access;
      rd_room  = 1'b0;
      wr_room  = 1'b0;
      rd_taken = 1'b0;
      wr_taken = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rd_req_valid[p] && exit_rd_port[p] < RD_CAP && exit_rd_total < RQ_DEPTH) rd_room = 1'b1;
        if (wr_req_valid[p] && exit_wr_port[p] < WR_CAP && exit_wr_total < WQ_DEPTH) wr_room = 1'b1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rd_req_valid[p] && rd_req_ready[p]) begin
          rd_taken = 1'b1;
          exit_rd_port[p]++;
          exit_rd_total++;
        end
        if (wr_req_valid[p] && wr_req_ready[p]) begin
          wr_taken = 1'b1;
          exit_wr_port[p]++;
          exit_wr_total++;
        end
        if (exit_rd_port[p] > RD_CAP || exit_wr_port[p] > WR_CAP)
          error($sformatf("exit_admit: port %0d admitted past its cap", p));
      end
      if ((rd_room && !rd_taken) || (wr_room && !wr_taken)) begin
        exit_stalls++;
        if (exit_stalls <= 5)
          error($sformatf(
                "exit_admit: a request with room in the queue was not admitted (state %0d, %0d reads and %0d writes queued)",
                pstate,
                exit_rd_total,
                exit_wr_total
                ));
      end
      if (exit_cmd_cycle >= 0 && (rd_taken || wr_taken)) exit_after++;
      if (exit_first_admit < 0 && (rd_taken || wr_taken)) exit_first_admit = cycle;
      access = 1'b0;
      for (int ph = 0; ph < CHN_PHASES; ph++) begin
        logic [CHN_CMD_W-1:0] cmd;
        cmd = dfi_cmd[ph*CHN_CMD_W+:CHN_CMD_W];
        if (cmd inside {CHN_CMD_PDX, CHN_CMD_SRX, CHN_CMD_DSX} && exit_cmd_cycle < 0)
          exit_cmd_cycle = cycle;
        if (cmd inside {CHN_CMD_REFAB, CHN_CMD_REFPB}) exit_ref_seen = 1'b1;
        if (cmd == CHN_CMD_MRR) exit_mrr_seen = 1'b1;
        if (cmd inside {CHN_CMD_ACT, CHN_CMD_RD, CHN_CMD_WR}) access = 1'b1;
      end
      if (access) begin
        exit_access = cycle;
        exit_watch  = 1'b0;
      end
    end
  end

  // CK of the test rate in whole controller cycles
  function automatic int ck_cycles(int ck);
    return (ck * ticks_per_ck(RATE) + 1) / 2;
  endfunction

  // Wake bound of the specification with WAKE_AGE 0, from the programmed times of this rate and
  // the PHY model's longest handshake answer
  function automatic int wake_bound(int state);
    int exit_time;
    int owed;
    case (state)
      CHN_PST_PD: exit_time = ck_cycles(tp(RATE, CHN_TP_TCKE)) + ck_cycles(tp(RATE, CHN_TP_TXP)) + 1;
      CHN_PST_SR: exit_time = ck_cycles(tp(RATE, CHN_TP_TSR)) + ck_cycles(tp(RATE, CHN_TP_TXSR)) + 1;
      CHN_PST_SRPD:
      exit_time = ck_cycles(tp(RATE, CHN_TP_TCKE)) + ck_cycles(tp(RATE, CHN_TP_TXP)) +
          ck_cycles(tp(RATE, CHN_TP_TXSR)) + 2;
      default:
      exit_time = ck_cycles(tp(RATE, CHN_TP_TXDSM)) + ck_cycles(tp(RATE, CHN_TP_TXSR)) + 2;
    endcase
    // A refresh in the window stands in for one owed at the exit. Its path to the command on a
    // channel with nothing else to issue is at most a PREA and tRPab.
    owed = 0;
    if (exit_ref_seen)
      owed += ck_cycles(tp(RATE, CHN_TP_TRPAB)) + 4 + ck_cycles(tp(RATE, cfg_ref[CHN_CR_PER_BANK] ?
                                                                 CHN_TP_TRFCPB : CHN_TP_TRFCAB));
    if (exit_mrr_seen) owed += ck_cycles(tp(RATE, CHN_TP_TMRR));
    return u_phy.HS_LAT_MAX + exit_time + owed + 6;
  endfunction

  // Park the channel in one state, then offer full queues of reads and writes at once
  task automatic exit_admit_state(string name, int state, bit full_before_access);
    longint waited;
    logic [CHN_PST_W-1:0] want;
    want = CHN_PST_W'(state);
    $display("[tb_channel] exit_admit: parking in %s", name);
    waited = 0;
    while (pstate != want) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        error($sformatf("exit_admit: channel never reached %s", name));
        return;
      end
    end
    repeat (20) @(posedge clk);
    exit_cmd_cycle = -1;
    exit_first_admit = -1;
    exit_access = -1;
    exit_ref_seen = 1'b0;
    exit_mrr_seen = 1'b0;
    exit_after = 0;
    exit_stalls = 0;
    exit_rd_total = 0;
    exit_wr_total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      exit_rd_port[p] = 0;
      exit_wr_port[p] = 0;
    end
    @(negedge clk);
    exit_watch = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < RD_CAP; i++) push_read(p, random_line());
      for (int i = 0; i < WR_CAP; i++) push_write(p, random_line());
    end
    waited = 0;
    while (exit_watch) begin
      @(posedge clk);
      waited++;
      if (waited > hang_limit()) begin
        error($sformatf("exit_admit: no access after waking from %s", name));
        exit_watch = 1'b0;
      end
    end
    $display(
        "[tb_channel] exit_admit: %s woken, %0d reads and %0d writes admitted before the first access, %0d cycles with an admission after the exit command",
        name, exit_rd_total, exit_wr_total, exit_after);
    if (exit_access >= 0 && exit_first_admit >= 0) begin
      if (exit_access - exit_first_admit > wake_bound(state))
        error($sformatf(
              "exit_admit: first access %0d cycles after the first admission from %s, bound %0d",
              exit_access - exit_first_admit,
              name,
              wake_bound(state)
              ));
      else
        $display("[tb_channel] exit_admit: first access %0d cycles after admission from %s, bound %0d",
                 exit_access - exit_first_admit, name, wake_bound(state));
    end
    if (exit_cmd_cycle < 0) error($sformatf("exit_admit: no exit command seen from %s", name));
    else if (exit_after == 0)
      error($sformatf("exit_admit: nothing admitted during the exit wait from %s", name));
    if (full_before_access && (exit_rd_total != RQ_DEPTH || exit_wr_total != WQ_DEPTH))
      error($sformatf(
            "exit_admit: queues not full before the first access after %s (%0d of %0d reads, %0d of %0d writes)",
            name,
            exit_rd_total,
            RQ_DEPTH,
            exit_wr_total,
            WQ_DEPTH
            ));
    drain(400000);
  endtask

  // Power-down (tXP), self-refresh (tXSR), SR power-down and deep sleep (tXDSM, then tXSR)
  task automatic case_exit_admit();
    start_case("exit_admit", 100, 100);
    set_refresh_mode(1'b0);
    cfg_pwr[CHN_CW_CG_EN] = 1'b1;
    cfg_pwr[CHN_CW_PD_IDLE+:CHN_CW_PD_IDLE_W] = 16;
    cfg_pwr[CHN_CW_SR_IDLE+:CHN_CW_IDLE_W] = 100;
    cfg_pwr[CHN_CW_SRPD_IDLE+:CHN_CW_IDLE_W] = 100;
    cfg_pwr[CHN_CW_DS_IDLE+:CHN_CW_IDLE_W] = 100;
    cfg_pwr[CHN_CW_PD_EN] = 1'b1;
    exit_admit_state("power-down", CHN_PST_PD, 1'b0);
    cfg_pwr[CHN_CW_PD_EN] = 1'b0;
    cfg_pwr[CHN_CW_SR_EN] = 1'b1;
    exit_admit_state("self-refresh", CHN_PST_SR, 1'b1);
    cfg_pwr[CHN_CW_SRPD_EN] = 1'b1;
    exit_admit_state("SR power-down", CHN_PST_SRPD, 1'b1);
    cfg_pwr[CHN_CW_SRPD_EN] = 1'b0;
    cfg_pwr[CHN_CW_DS_EN] = 1'b1;
    exit_admit_state("deep sleep", CHN_PST_DS, 1'b1);
    read_back();
    end_case();
  endtask

  // Cycle watchdog of the whole run
  initial begin
    #(64'd2500 * 64'd3_000_000);
    $display("[tb_channel] FAIL: cycle watchdog expired in case %s", case_name);
    $fatal(1, "tb_channel watchdog");
  end

  initial begin
    string only;
    int model_errors;
    load_default_sets();
    rng = 32'h2545_F491 ^ SEED;
    data_errors = 0;
    failures = 0;
    target_misses = 0;
    cases_passed = 0;
    cases_failed = 0;
    case_name = "reset";
    lone_write_port = -1;
    valid_pct = 0;
    ready_pct = 100;
    exit_watch = 1'b0;
    configure();
    if (!$value$plusargs("case=%s", only)) only = "all";

    if (only == "exit_admit") case_exit_admit();
    if (only == "all" || only == "dr1") case_dr1();
    if (only == "all" || only == "dr2") case_dr2();
    if (only == "all" || only == "dr3") case_dr3();
    if (only == "all" || only == "generation_wrap") case_generation_wrap();
    if (only == "all" || only == "write_row_reuse") case_write_row_reuse();
    if (only == "all" || only == "seq_reads") case_seq_reads();
    if (only == "all" || only == "random_reads") case_random_reads();
    if (only == "all" || only == "mixed") case_mixed();
    if (only == "all" || only == "updates") case_updates();
    if (only == "all" || only == "power") case_power();
    if (only == "all" || only == "refresh_hot_bank") case_refresh_hot_bank();

    model_errors = u_phy.error_count();
    $display("[tb_channel] %0d data errors, %0d model violations, %0d utilization targets missed",
             data_errors, model_errors, target_misses);
    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    if (data_errors != 0 || model_errors != 0 || target_misses != 0) begin
      $display("[tb_channel] FAIL");
      $fatal(1, "tb_channel failed");
    end
    $display("[tb_channel] PASS");
    $finish;
  end

endmodule
