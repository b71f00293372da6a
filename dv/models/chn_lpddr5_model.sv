// LPDDR5 channel model

// Knobs: START_INIT = 1 starts in the initialized idle state with the mode registers of
// START_RATE (set point 0) and FSP1_RATE (set point 1). At run time: set_mr() for MR4, MR35
// and MR36, set_mr_check(), set_readback_check() for the MR4 code read-back bound, and
// set_debt_bound() in sixteenths of the fixed interval for a testbench that writes no refresh
// settings through the register file.
module chn_lpddr5_model
  import chn_dv_pkg::*;
#(
    parameter int CH = 0,
    parameter bit START_INIT = 1'b1,
    parameter int START_RATE = 0,
    parameter int FSP1_RATE = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [63:0] cycle,
    input logic [1:0] rate,
    input logic reset_n,
    input logic wck_en,
    input logic [2*CHN_CMD_W-1:0] cmd,
    input logic [2*CHN_BG_W-1:0] bg,
    input logic [2*CHN_BA_W-1:0] ba,
    input logic [2*CHN_ROW_W-1:0] row,
    input logic [2*CHN_COL_W-1:0] col,
    input logic [1:0] bl16,
    input logic [1:0] half,
    input logic upd_open,
    input logic [1:0] ap,
    input logic [2*CHN_MA_W-1:0] ma,
    input logic [2*CHN_OP_W-1:0] op,
    input logic [1:0] wr_valid,
    input logic [2*CHN_PH_DATA_W-1:0] wr_data,
    input logic [2*CHN_PH_BE_W-1:0] wr_be,
    output logic [1:0] rd_valid,
    output logic [2*CHN_PH_DATA_W-1:0] rd_data,
    output logic [2*64-1:0] rd_tick
);

  localparam int NUM_BANKS = 16;
  localparam longint NEVER = -64'sd1_000_000_000;
  localparam int MAX_PRINT = 40;

  typedef enum int {
    SLOT_RD,
    SLOT_WR,
    SLOT_MRR
  } slot_kind_e;

  typedef struct {
    slot_kind_e kind;
    int bank;
    int row;
    int col;
    int offset;
    logic [7:0] value;
    longint cmd_tick;
  } slot_t;

  // Device state
  int pstate;
  int cur_rate;
  int fsp_wr;
  int fsp_op;
  logic [7:0] mr16;
  logic [7:0] mr_fsp[2][256];
  logic [7:0] mr4_value;
  logic [7:0] osc_lsb;
  logic [7:0] osc_msb;
  bit mr_check;

  // Bank state
  bit bank_open[NUM_BANKS];
  int bank_row[NUM_BANKS];
  longint t_act[NUM_BANKS];
  longint t_pre[NUM_BANKS];
  longint t_rd_bank[NUM_BANKS];
  longint t_wr_bank[NUM_BANKS];
  longint t_refpb_bank[NUM_BANKS];
  longint t_rfm_bank[NUM_BANKS];
  longint t_rd_bg[4];
  longint t_wr_bg[4];

  // Last command times, in ticks of 1.25 ns
  longint t_act_any;
  longint t_faw[4];
  longint t_rd;
  longint t_wr;
  longint t_prea;
  longint t_refab;
  longint t_refpb;
  longint t_mrw;
  longint t_mrr;
  longint t_zqstart;
  longint t_zqlatch;
  longint t_pde;
  longint t_pdx;
  longint t_sre;
  longint t_srx;
  longint t_dsx;
  longint t_any;
  longint t_fsp_change;
  longint t_casws;
  longint t_last_cmd;
  int last_cmd;
  bit wck_synced;
  bit [15:0] refpb_round;
  bit zq_started;
  int parity_1600;

  // Data bus and storage
  slot_t slots[longint];
  logic [CHN_LINE_W-1:0] mem[int];
  longint last_data_tick;
  logic wck_en_q;

  // Refresh counted from the first ZQLATCH after initialization
  bit debt_on;

  // Fixed-interval debt in sixteenths of an interval, off unless a testbench sets its bound
  bit debt_check;
  longint debt_acc;
  int debt16;
  int debt_high;
  int debt_low;
  bit debt_over;
  int debt_max;

  // Counts
  bit trace;
  int errors;
  int cmd_count[CHN_NUM_CMDS];
  longint data_slots;

  // Refresh guarantee: refreshes owed from the programmed interval at the MR4 code last read
  bit guard_on;
  bit guard_run;
  bit guard_mr4_en;
  bit guard_per_bank;
  int guard_interval;
  int guard_limit;
  int guard_credit;
  int guard_tolerance;
  int guard_grace;
  int guard_mr4_interval;
  int guard_mr4_wait;
  longint guard_start;
  int guard_count;
  int guard_owed;
  int guard_done;
  int guard_done16;
  int guard_code;
  int guard_next_code;
  longint guard_code_at;
  localparam int MR4_APPLY_CYCLES = 3;
  longint mr4_data_tick[longint];
  longint guard_over_since;
  bit guard_credit_over;
  bit guard_credit_check;
  int guard_refab_per_bank;
  int guard_debt_max;
  int guard_credit_max;
  int guard_overruns;
  longint guard_last_mr4;
  longint temp_changed_at;
  bit temp_late;
  bit readback_check;
  bit guard_trace;
  longint guard_under_since;
  bit guard_credit_exempt;
  bit guard_refab_urgent;
  bit seq_source_known;
  bit seq_refab_seen;
  bit seq_refab_drained;
  int seq_refpb_bank;
  bit guard_seq_entry;
  int guard_seq_entry_count;
  longint guard_tick_at;
  bit guard_tick_counted;

  // Debt frozen from SRE until the last cycle before a REFAB may follow the SRX, with tXSR of
  // the set in force at the SRE
  longint guard_freeze_end;
  int guard_sre_rate;
  int guard_exit_ticks;

  // Refresh commands with the debt before each, for the testbench's blackout watch, and whether
  // the sequencer requested each, with the channel's active copy empty or not
  typedef struct {
    longint cycle;
    bit all_bank;
    int debt_before;
    bit maybe_urgent;
    bit sequencer;
    bit drained;
  } ref_entry_t;
  ref_entry_t ref_log[$];

  // MR4 read bound: states of the read that follows the last one
  localparam int MR4_IDLE = 0;
  localparam int MR4_WAIT = 1;
  localparam int MR4_PENDING = 2;
  localparam int MR4_SWITCH = 3;
  int mr4_state;
  longint mr4_prev;
  int mr4_interval_max;
  longint mr4_request;
  int mr4_used;
  int mr4_quiet_used;
  bit mr4_upd_q;
  int mr4_allow;
  int mr4_exit_state;
  longint mr4_excluded_tick;
  longint mr4_command_cycle;
  longint mr4_late_at;
  longint guard_raise_cycle;
  longint guard_urgent_from;
  int mr4_reads_checked;
  int mr4_late_reads;
  int mr4_late_max;
  int mr4_used_max;
  bit sw_running;
  longint sw_swap_cycle;

  // WCK-DQ interval oscillator with drift
  bit osc_on;
  int osc_base;
  int osc_slope;
  int osc_jitter;
  int osc_runtime;
  longint osc_acc;
  longint osc_started;
  int osc_count;
  int osc_runs;
  logic [31:0] osc_rng;

  function automatic void set_mr(int addr, int value);
    case (addr)
      4: temp_change(value[7:0]);
      35: osc_lsb = value[7:0];
      36: osc_msb = value[7:0];
      default: mr_fsp[fsp_op][addr[7:0]] = value[7:0];
    endcase
  endfunction

  // Bound on elapsed fixed intervals minus refreshes, in sixteenths of an interval
  function automatic void set_debt_bound(int high, int low, bit enable = 1'b1);
    debt_high  = high;
    debt_low   = low;
    debt_check = enable;
  endfunction

  function automatic void set_mr_check(bit enable);
    mr_check = enable;
  endfunction

  function automatic int error_count();
    return errors;
  endfunction

  function automatic int debt_intervals();
    return guard_owed - guard_done;
  endfunction

  function automatic void clear_counts();
    for (int k = 0; k < CHN_NUM_CMDS; k++) cmd_count[k] = 0;
    data_slots = 0;
  endfunction

  function automatic int command_count(int code);
    return cmd_count[code];
  endfunction

  function automatic void fail(longint tick, string msg);
    errors++;
    if (errors <= MAX_PRINT)
      $error("lpddr5 ch%0d @tick %0d (cycle %0d): %s", CH, tick, tick / 2, msg);
    else if (errors == MAX_PRINT + 1)
      $display("lpddr5 ch%0d: further violations counted but not printed", CH);
  endfunction

  function automatic int tpc();
    return ticks_per_ck(cur_rate);
  endfunction

  // Check that n CK of the active set have passed since an earlier command
  function automatic void need_from(longint tick, longint since, int idx, string what, string from);
    longint req;
    if (since == NEVER) return;
    req = longint'(tp(cur_rate, idx)) * tpc();
    if (tick - since < req)
      fail(tick, $sformatf(
           "%s after %s violates %s: %0d CK, minimum %0d",
           what,
           from,
           tp_name(
               idx
           ),
           (tick - since) / tpc(),
           tp(
               cur_rate, idx
           )
           ));
  endfunction

  function automatic string pstate_name(int s);
    case (s)
      CHN_PST_ACTIVE: return "ACTIVE";
      CHN_PST_PD: return "PD";
      CHN_PST_SR: return "SR";
      CHN_PST_SRPD: return "SRPD";
      CHN_PST_DS: return "DS";
      default: return "RESET";
    endcase
  endfunction

  function automatic void clear_banks();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = 1'b0;
      bank_row[b] = 0;
      t_act[b] = NEVER;
      t_pre[b] = NEVER;
      t_rd_bank[b] = NEVER;
      t_wr_bank[b] = NEVER;
      t_refpb_bank[b] = NEVER;
      t_rfm_bank[b] = NEVER;
    end
    for (int g = 0; g < 4; g++) begin
      t_rd_bg[g] = NEVER;
      t_wr_bg[g] = NEVER;
      t_faw[g]   = NEVER;
    end
    t_act_any = NEVER;
    t_rd = NEVER;
    t_wr = NEVER;
    t_prea = NEVER;
    t_refab = NEVER;
    t_refpb = NEVER;
    t_mrw = NEVER;
    t_mrr = NEVER;
    t_zqstart = NEVER;
    t_zqlatch = NEVER;
    t_pde = NEVER;
    t_pdx = NEVER;
    t_sre = NEVER;
    t_srx = NEVER;
    t_dsx = NEVER;
    t_any = NEVER;
    t_fsp_change = NEVER;
    t_casws = NEVER;
    t_last_cmd = NEVER;
    last_cmd = CHN_CMD_NOP;
    wck_synced = 1'b0;
    zq_started = 1'b0;
    parity_1600 = -1;
    refpb_round = '0;
  endfunction

  function automatic void load_profile_mrs(int fsp, int prof);
    for (int a = 0; a < 256; a++) mr_fsp[fsp][a] = 8'h00;
    for (int k = 0; k < CHN_MR_ENTRIES; k++)
    if (prof_mr[prof][k][31]) mr_fsp[fsp][prof_mr[prof][k][15:8]] = prof_mr[prof][k][7:0];
  endfunction

  function automatic void power_on(bit initialized);
    clear_banks();
    slots.delete();
    mem.delete();
    last_data_tick = NEVER;
    fsp_wr = 0;
    fsp_op = 0;
    mr16 = 8'h00;
    for (int a = 0; a < 256; a++) begin
      mr_fsp[0][a] = 8'h00;
      mr_fsp[1][a] = 8'h00;
    end
    debt16 = 0;
    debt_acc = 0;
    debt_over = 1'b0;
    debt_max = 0;
    guard_reset();
    if (initialized) begin
      ensure_sets();
      load_profile_mrs(0, START_RATE);
      load_profile_mrs(1, FSP1_RATE);
      mr16 = 8'h00;
      pstate = CHN_PST_ACTIVE;
      debt_on = 1'b1;
    end else begin
      pstate  = CHN_PST_RESET;
      debt_on = 1'b0;
    end
  endfunction

  function automatic int line_key(int bank, int rowv, int colv);
    return (bank << (CHN_ROW_W + CHN_COL_W)) | (rowv << CHN_COL_W) | colv;
  endfunction

  function automatic logic [CHN_LINE_W-1:0] line_at(int bank, int rowv, int colv);
    int key;
    key = line_key(bank, rowv, colv);
    if (mem.exists(key)) return mem[key];
    return fill_line(bank, rowv, colv);
  endfunction

  // Stored line of a bank, row and column, for the testbench
  function automatic logic [CHN_LINE_W-1:0] peek_line(int bank, int rowv, int colv);
    return line_at(bank, rowv, colv);
  endfunction

  // Reserve the data slots of a transfer
  function automatic void claim_slots(longint tick, slot_kind_e kind, int latency, int bank,
                                      int rowv, int colv, bit is_bl16, bit sel_half,
                                      logic [7:0] value);
    int n;
    int step[4];
    slot_t s;
    step[0] = 0;
    step[1] = 1;
    step[2] = 4;
    step[3] = 5;
    n = is_bl16 ? 2 : 4;
    for (int k = 0; k < n; k++) begin
      longint st;
      st = tick + longint'(latency + step[k]) * tpc();
      s.kind = kind;
      s.bank = bank;
      s.row = rowv;
      s.col = colv;
      s.offset = is_bl16 ? (32 * sel_half + 16 * k) : 16 * k;
      s.value = value;
      s.cmd_tick = tick;
      if (slots.exists(st))
        fail(tick, $sformatf(
             "data-bus collision: %s slot at tick %0d already used by a command at tick %0d",
             kind == SLOT_WR ? "write" : "read",
             st,
             slots[st].cmd_tick
             ));
      else slots[st] = s;
      if (st > last_data_tick) last_data_tick = st;
    end
  endfunction

  function automatic bit banks_idle(longint tick, string what);
    bit ok;
    ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_open[b]) begin
        fail(tick, $sformatf("%s with bank %0d open", what, b));
        ok = 1'b0;
      end else need_from(tick, t_pre[b], CHN_TP_TRPPB, what, $sformatf("precharge of bank %0d", b));
    end
    need_from(tick, t_prea, CHN_TP_TRPAB, what, "PREA");
    return ok;
  endfunction

  // Rules every command obeys
  function automatic void common_rules(longint tick, int c, string what);
    if (c != CHN_CMD_MRW) need_from(tick, t_mrw, CHN_TP_TMRD, what, "MRW");
    else need_from(tick, t_mrw, CHN_TP_TMRW, what, "MRW");
    need_from(tick, t_refab, CHN_TP_TRFCAB, what, "REFAB");
    need_from(tick, t_mrr, CHN_TP_TMRR, what, "MRR");
    need_from(tick, t_zqlatch, CHN_TP_TZQLAT, what, "ZQLATCH");
    need_from(tick, t_pdx, CHN_TP_TXP, what, "PDX");
    need_from(tick, t_srx, CHN_TP_TXSR, what, "SRX");
    need_from(tick, t_dsx, CHN_TP_TXDSM, what, "DSX");
    if (last_cmd == CHN_CMD_ACT && tick - t_last_cmd < 2 * tpc())
      fail(tick, $sformatf("%s on the second CK of an ACT", what));
  endfunction

  function automatic bit legal_in_state(int c);
    case (pstate)
      CHN_PST_ACTIVE: return !(c inside {CHN_CMD_PDX, CHN_CMD_SRX, CHN_CMD_DSE, CHN_CMD_DSX});
      CHN_PST_PD, CHN_PST_SRPD: return c == CHN_CMD_PDX;
      CHN_PST_SR: return c inside {CHN_CMD_SRX, CHN_CMD_PDE, CHN_CMD_DSE, CHN_CMD_MRW, CHN_CMD_MRR};
      CHN_PST_DS: return c == CHN_CMD_DSX;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void do_command(longint tick, int c, int bgv, int bav, int rowv, int colv,
                                     bit is_bl16, bit sel_half, bit auto_pre, int mav, int opv);
    int b;
    string what;
    b = bank_of(bgv, bav);
    what = $sformatf("%s(b%0d)", cmd_name(c), b);
    if (c >= CHN_NUM_CMDS) begin
      fail(tick, $sformatf("unknown command code %0d", c));
      return;
    end
    cmd_count[c]++;
    if (trace)
      $display(
          "lpddr5 ch%0d @tick %0d: %s row %0d col %0d ma %0d op 0x%02h",
          CH,
          tick,
          what,
          rowv,
          colv,
          mav,
          opv
      );

    // Check the phase and clock of the command
    if (cur_rate == CHN_RATE_3200 && tick % 2 != 0)
      fail(tick, $sformatf("%s on phase 1 at 3200", what));
    if (cur_rate == CHN_RATE_1600) begin
      if (tick % 2 != 0) fail(tick, $sformatf("%s on phase 1 at 1600", what));
      else if (parity_1600 < 0) parity_1600 = int'((tick / 2) % 2);
      else if (int'((tick / 2) % 2) != parity_1600)
        fail(tick, $sformatf("%s on a cycle without CK at 1600", what));
    end

    if (!legal_in_state(c)) begin
      fail(tick, $sformatf("%s illegal in state %s", what, pstate_name(pstate)));
      t_last_cmd = tick;
      last_cmd   = c;
      return;
    end
    common_rules(tick, c, what);

    case (c)
      CHN_CMD_ACT: begin
        if (bank_open[b]) fail(tick, $sformatf("%s to an open bank", what));
        need_from(tick, t_pre[b], CHN_TP_TRPPB, what, "PRE");
        need_from(tick, t_prea, CHN_TP_TRPAB, what, "PREA");
        need_from(tick, t_act[b], CHN_TP_TRC, what, "ACT same bank");
        need_from(tick, t_act_any, CHN_TP_TRRD, what, "ACT");
        need_from(tick, t_faw[0], CHN_TP_TFAW, what, "the fourth earlier ACT");
        need_from(tick, t_refpb_bank[b], CHN_TP_TRFCPB, what, "REFPB same bank");
        need_from(tick, t_rfm_bank[b], CHN_TP_TRFMPB, what, "RFMPB same bank");
        if (t_refpb_bank[b] != t_refpb) need_from(tick, t_refpb, CHN_TP_TPBR2ACT, what, "REFPB");
        bank_open[b] = 1'b1;
        bank_row[b] = rowv;
        t_act[b] = tick;
        t_act_any = tick;
        t_faw[0] = t_faw[1];
        t_faw[1] = t_faw[2];
        t_faw[2] = t_faw[3];
        t_faw[3] = tick;
      end

      CHN_CMD_RD, CHN_CMD_WR: begin
        bit is_rd;
        is_rd = (c == CHN_CMD_RD);
        if (!bank_open[b]) fail(tick, $sformatf("%s to a closed bank", what));
        need_from(tick, t_act[b], CHN_TP_TRCD, what, "ACT");
        if (!wck_synced) fail(tick, $sformatf("%s without WCK sync", what));
        else need_from(tick, t_casws, CHN_TP_TWCKENL, what, "CASWS");
        if (is_rd) begin
          need_from(tick, t_rd, CHN_TP_TCCDS, what, "RD");
          need_from(tick, t_rd_bg[bgv], CHN_TP_TCCDL, what, "RD same bank group");
          need_from(tick, t_wr, CHN_TP_TWTRS, what, "WR");
          need_from(tick, t_wr_bg[bgv], CHN_TP_TWTRL, what, "WR same bank group");
        end else begin
          need_from(tick, t_wr, CHN_TP_TCCDS, what, "WR");
          need_from(tick, t_wr_bg[bgv], CHN_TP_TCCDL, what, "WR same bank group");
          need_from(tick, t_rd, CHN_TP_TRTW, what, "RD");
        end
        claim_slots(tick, is_rd ? SLOT_RD : SLOT_WR, tp(cur_rate, is_rd ? CHN_TP_RL : CHN_TP_WL), b,
                    bank_open[b] ? bank_row[b] : rowv, colv, is_bl16, sel_half, 8'h00);
        if (is_rd) begin
          t_rd = tick;
          t_rd_bg[bgv] = tick;
          t_rd_bank[b] = tick;
        end else begin
          t_wr = tick;
          t_wr_bg[bgv] = tick;
          t_wr_bank[b] = tick;
        end

        // Auto-precharge takes effect at the later of tRAS and the column rule
        if (auto_pre && bank_open[b]) begin
          longint when;
          when = tick + longint'(tp(cur_rate, is_rd ? CHN_TP_TRTP : CHN_TP_TWRPRE)) * tpc();
          if (t_act[b] + longint'(tp(cur_rate, CHN_TP_TRAS)) * tpc() > when)
            when = t_act[b] + longint'(tp(cur_rate, CHN_TP_TRAS)) * tpc();
          bank_open[b] = 1'b0;
          t_pre[b] = when;
        end
      end

      CHN_CMD_PRE: begin
        if (bank_open[b]) begin
          need_from(tick, t_act[b], CHN_TP_TRAS, what, "ACT");
          need_from(tick, t_rd_bank[b], CHN_TP_TRTP, what, "RD");
          need_from(tick, t_wr_bank[b], CHN_TP_TWRPRE, what, "WR");
          bank_open[b] = 1'b0;
          t_pre[b] = tick;
        end
      end

      CHN_CMD_PREA: begin
        for (int k = 0; k < NUM_BANKS; k++)
        if (bank_open[k]) begin
          string w;
          w = $sformatf("PREA(b%0d)", k);
          need_from(tick, t_act[k], CHN_TP_TRAS, w, "ACT");
          need_from(tick, t_rd_bank[k], CHN_TP_TRTP, w, "RD");
          need_from(tick, t_wr_bank[k], CHN_TP_TWRPRE, w, "WR");
          bank_open[k] = 1'b0;
        end
        t_prea = tick;
      end

      CHN_CMD_REFAB: begin
        void'(banks_idle(tick, "REFAB"));
        for (int k = 0; k < NUM_BANKS; k++) begin
          need_from(tick, t_refpb_bank[k], CHN_TP_TRFCPB, "REFAB", $sformatf("REFPB of bank %0d", k
                    ));
          need_from(tick, t_rfm_bank[k], CHN_TP_TRFMPB, "REFAB", $sformatf("RFMPB of bank %0d", k));
        end
        t_refab = tick;
        refpb_round = '0;
        debt16 -= 16;
        guard_refresh(tick, 1'b1);
      end

      CHN_CMD_REFPB, CHN_CMD_RFMPB: begin
        if (bank_open[b]) fail(tick, $sformatf("%s to an open bank", what));
        need_from(tick, t_pre[b], CHN_TP_TRPPB, what, "PRE");
        need_from(tick, t_prea, CHN_TP_TRPAB, what, "PREA");
        need_from(tick, t_refpb_bank[b], CHN_TP_TRFCPB, what, "REFPB same bank");
        need_from(tick, t_rfm_bank[b], CHN_TP_TRFMPB, what, "RFMPB same bank");
        if (c == CHN_CMD_REFPB) begin
          need_from(tick, t_refpb, CHN_TP_TPBR2PBR, what, "REFPB");
          if (refpb_round[b])
            fail(tick, $sformatf("%s before every bank had its REFPB of the round", what));
          refpb_round[b] = 1'b1;
          if (&refpb_round) refpb_round = '0;
          t_refpb = tick;
          t_refpb_bank[b] = tick;
          debt16 -= 1;
          guard_refresh(tick, 1'b0, b);
        end else t_rfm_bank[b] = tick;
      end

      CHN_CMD_MRW: begin
        if (mav == CHN_MR_FSP) begin
          int new_wr;
          int new_op;
          new_wr = opv & 3;
          new_op = (opv >> 2) & 3;
          if (new_wr > 1 || new_op > 1)
            fail(tick, $sformatf("MRW MR16 selects set point beyond 1 (OP 0x%02h)", opv));
          if (new_op != fsp_op) begin
            if (pstate != CHN_PST_SR) fail(tick, "MRW MR16 changes FSP-OP outside self-refresh");
            t_fsp_change = tick;
          end
          fsp_wr = new_wr & 1;
          fsp_op = new_op & 1;
          mr16   = opv[7:0];
        end else if (mav == CHN_MR_OSC_LSB || mav == CHN_MR_OSC_MSB) begin
          fail(tick, $sformatf("MRW to read-only MR%0d", mav));
        end else if (mav != CHN_MR_REFRESH) begin
          mr_fsp[fsp_wr][mav] = opv[7:0];
        end
        t_mrw = tick;
      end

      CHN_CMD_MRR: begin
        logic [7:0] value;
        if (mav == CHN_MR_REFRESH) value = mr4_value;
        else if (mav == CHN_MR_OSC_LSB) value = osc_lsb;
        else if (mav == CHN_MR_OSC_MSB) value = osc_msb;
        else if (mav == CHN_MR_FSP) value = mr16;
        else value = mr_fsp[fsp_op][mav];
        if (mav == CHN_MR_REFRESH) begin
          guard_mr4_read(tick, value);
          mr4_data_tick[tick+longint'(tp(cur_rate, CHN_TP_RL))*tpc()] = tick;
          mr4_value[7] = 1'b0;
        end
        if (mav == CHN_MR_OSC_LSB || mav == CHN_MR_OSC_MSB) osc_read(tick, mav);
        claim_slots(tick, SLOT_MRR, tp(cur_rate, CHN_TP_RL), 0, 0, 0, 1'b1, 1'b0, value);
        t_mrr = tick;
      end

      CHN_CMD_CASWS: begin
        if (!wck_synced) t_casws = tick;
        wck_synced = 1'b1;
      end

      CHN_CMD_PDE: begin
        need_from(tick, t_any, CHN_TP_TCMDPD, what, "a command");
        if (last_data_tick >= tick) fail(tick, "PDE with data in flight");
        if (pstate == CHN_PST_SR) begin
          need_from(tick, t_sre, CHN_TP_TSR, what, "SRE");
          pstate = CHN_PST_SRPD;
        end else pstate = CHN_PST_PD;
        t_pde = tick;
        wck_synced = 1'b0;
      end

      CHN_CMD_PDX: begin
        need_from(tick, t_pde, CHN_TP_TCKE, what, "PDE");
        pstate = (pstate == CHN_PST_SRPD) ? CHN_PST_SR : CHN_PST_ACTIVE;
        t_pdx  = tick;
      end

      CHN_CMD_SRE: begin
        need_from(tick, t_any, CHN_TP_TCMDPD, what, "a command");
        void'(banks_idle(tick, "SRE"));
        if (last_data_tick >= tick) fail(tick, "SRE with data in flight");
        pstate = CHN_PST_SR;
        t_sre = tick;
        wck_synced = 1'b0;
        guard_sre_edge(tick);
      end

      CHN_CMD_SRX: begin
        need_from(tick, t_sre, CHN_TP_TSR, what, "SRE");
        need_from(tick, t_fsp_change, CHN_TP_TFC, what, "MRW of FSP-OP");
        t_fsp_change = NEVER;
        pstate = CHN_PST_ACTIVE;
        t_srx = tick;
        guard_srx_edge(tick);
      end

      CHN_CMD_DSE: begin
        need_from(tick, t_any, CHN_TP_TCMDPD, what, "a command");
        need_from(tick, t_sre, CHN_TP_TSR, what, "SRE");
        pstate = CHN_PST_DS;
      end

      CHN_CMD_DSX: begin
        pstate = CHN_PST_SR;
        t_dsx  = tick;
      end

      CHN_CMD_ZQSTART: begin
        t_zqstart  = tick;
        zq_started = 1'b1;
      end

      CHN_CMD_ZQLATCH: begin
        // Calibration runs in the background after the first start
        if (!zq_started) fail(tick, "ZQLATCH without ZQSTART");
        else need_from(tick, t_zqstart, CHN_TP_TZQCAL, what, "ZQSTART");
        t_zqlatch = tick;
        // The first interval of the controller starts with the ZQLATCH of initialization
        if (!debt_on) guard_start = tick / 2;
        debt_on = 1'b1;
      end

      CHN_CMD_OSCSTART: osc_start(tick);

      default: ;
    endcase
    mr4_command(tick, c, mav);
    t_any = tick;
    t_last_cmd = tick;
    last_cmd = c;
  endfunction

  // Move one data slot
  function automatic void data_slot(longint tick, bit wv, logic [CHN_PH_DATA_W-1:0] wd,
                                    logic [CHN_PH_BE_W-1:0] wbe, output bit rv,
                                    output logic [CHN_PH_DATA_W-1:0] rd);
    rv = 1'b0;
    rd = '0;
    if (!slots.exists(tick)) begin
      if (wv) fail(tick, "write data on a slot without a write");
      return;
    end
    data_slots++;
    if (slots[tick].kind == SLOT_WR) begin
      if (!wv)
        fail(tick, $sformatf("write slot of the WR at tick %0d has no data", slots[tick].cmd_tick));
      else begin
        logic [CHN_LINE_W-1:0] line;
        int key;
        key  = line_key(slots[tick].bank, slots[tick].row, slots[tick].col);
        line = line_at(slots[tick].bank, slots[tick].row, slots[tick].col);
        for (int i = 0; i < CHN_PH_BE_W; i++)
        if (wbe[i]) line[(slots[tick].offset+i)*8+:8] = wd[i*8+:8];
        mem[key] = line;
      end
    end else begin
      if (wv) fail(tick, "write data on a read slot");
      rv = 1'b1;
      if (slots[tick].kind == SLOT_MRR) begin
        if (slots[tick].offset == 0) rd[7:0] = slots[tick].value;
      end else begin
        logic [CHN_LINE_W-1:0] line;
        line = line_at(slots[tick].bank, slots[tick].row, slots[tick].col);
        rd   = line[slots[tick].offset*8+:CHN_PH_DATA_W];
      end
    end
    slots.delete(tick);
  endfunction

  // Compare the mode registers of the operating set point with the profile of the rate
  function automatic void check_profile_mrs(longint tick, int new_rate);
    for (int k = 0; k < CHN_MR_ENTRIES; k++)
    if (prof_mr[new_rate][k][31]) begin
      int a;
      a = prof_mr[new_rate][k][15:8];
      if (a != CHN_MR_FSP && mr_fsp[fsp_op][a] != prof_mr[new_rate][k][7:0])
        fail(tick, $sformatf(
             "rate %0d entered with MR%0d = 0x%02h in set point %0d, profile has 0x%02h",
             new_rate,
             a,
             mr_fsp[fsp_op][a],
             fsp_op,
             prof_mr[new_rate][k][7:0]
             ));
    end
  endfunction

  // Advance refresh debt by one controller cycle
  function automatic void refresh_time(longint tick);
    int scale;
    if (!debt_on || pstate == CHN_PST_SR || pstate == CHN_PST_SRPD || pstate == CHN_PST_DS ||
        pstate == CHN_PST_RESET)
      return;
    case (mr4_value[2:0])
      3'b000, 3'b001: scale = 16;
      3'b010: scale = 8;
      3'b011: scale = 4;
      3'b100: scale = 2;
      default: scale = 1;
    endcase
    debt_acc += 2 * 64;
    while (debt_acc >= 3120 * scale) begin
      debt_acc -= 3120 * scale;
      debt16++;
    end
    if (debt16 > debt_max) debt_max = debt16;
    if (debt_check && debt16 > debt_high) begin
      if (!debt_over)
        fail(tick, $sformatf(
             "refresh debt %0d/16 intervals exceeds the bound of %0d/16", debt16, debt_high));
      debt_over = 1'b1;
    end else if (debt_check && debt16 < debt_low) begin
      if (!debt_over)
        fail(tick, $sformatf(
             "refresh credit %0d/16 intervals beyond the bound of %0d/16", -debt16, -debt_low));
      debt_over = 1'b1;
    end else debt_over = 1'b0;
  endfunction

  // Program the refresh settings the device holds the controller to. Tolerance absorbs the
  // phase of the controller's interval timer, grace the return of an MR4 read.
  function automatic void set_ref_guard(int interval, bit per_bank, int limit, int credit,
                                        bit mr4_en, int mr4_interval, int tolerance = 16,
                                        int grace = 40);
    guard_on = (interval > 0);
    guard_per_bank = per_bank;
    guard_interval = interval;
    guard_limit = limit;
    guard_credit = credit;
    guard_mr4_en = mr4_en;
    guard_mr4_interval = mr4_interval;
    guard_tolerance = tolerance;
    guard_grace = grace;
  endfunction

  // Settings rewritten while the guard runs. A new interval or refresh mode restarts the debt at
  // zero with no credit for refresh pulled in before, and so does enabling refresh again.
  function automatic void update_ref_guard(bit enable, int interval, bit per_bank, int limit,
                                           int credit, bit mr4_en, int mr4_interval,
                                           int elapsed = 0);
    bit restart;
    restart = guard_run && (!guard_on || interval != guard_interval || per_bank != guard_per_bank);
    mr4_settings(mr4_en, mr4_interval);
    set_ref_guard(enable ? interval : 0, per_bank, limit, credit, mr4_en, mr4_interval,
                  guard_tolerance, guard_grace);
    if (!mr4_en) begin
      guard_code = 3;
      guard_code_at = -1;
    end
    // The register file took the write some cycles before the APB transfer ended
    if (restart) begin
      guard_count = (elapsed > 0 && elapsed < interval) ? elapsed : 0;
      guard_owed = 0;
      guard_done = 0;
      guard_done16 = 0;
      guard_over_since = -1;
      guard_credit_over = 1'b0;
      guard_under_since = -1;
      guard_credit_exempt = 1'b0;
      guard_refab_urgent = 1'b0;
      guard_seq_entry = 1'b0;

      // Book again, in the new units, the refresh commands that showed on the DFI from two
      // cycles after the take, because the controller counts them after its restart. One that
      // issued in the cycle of the take is lost in the controller as well.
      if (elapsed > 0)
        foreach (ref_log[k])
          if (ref_log[k].cycle >= longint'(cycle) - elapsed + 1) begin
            ref_entry_t e;
            e = ref_log[k];
            guard_book(e);
            ref_log[k] = e;
            if (guard_trace)
              $display("lpddr5 ch%0d: %s of cycle %0d booked again after the restart, debt %0d", CH,
                       e.all_bank ? "REFAB" : "REFPB", e.cycle, guard_owed - guard_done);
          end
    end
  endfunction

  // Slack of the read-back of a new MR4 code beyond one MR4 interval
  function automatic void set_mr4_wait(int cycles);
    guard_mr4_wait = cycles;
  endfunction

  // A new MR4 code must be read back within one MR4 interval plus the slack
  function automatic void set_readback_check(bit enable);
    readback_check = enable;
  endfunction

  // The testbench reports each REFAB that the sequencer requests, ahead of the command, and
  // whether the channel's active copy was empty then, as it is for the refresh commands of the
  // self-refresh entry of a switch
  function automatic void sequencer_refab(bit drained = 1'b0);
    seq_source_known = 1'b1;
    seq_refab_seen = 1'b1;
    seq_refab_drained = drained;
  endfunction

  // The testbench reports each REFPB that the sequencer requests once the channel's active copy
  // is empty, ahead of the command
  function automatic void sequencer_refpb(int bank);
    seq_source_known = 1'b1;
    seq_refpb_bank = bank;
  endfunction

  // Lowest self-refresh threshold of a switch to a rate other than the active one. The room
  // counts the intervals in tXSR plus tZQLAT of the new profile plus 16 cycles, rounded up, at
  // least one and at most 15, at REF_INTERVAL, or at REF_INTERVAL / 4 with MR4 reads on.
  function automatic int sr_threshold();
    int lowest;
    int period;
    lowest = guard_limit;
    period = guard_mr4_en ? guard_interval / 4 : guard_interval;
    if (period <= 0) return lowest;
    for (int r = 0; r < 3; r++) begin
      int span;
      int room;
      if (r == cur_rate) continue;
      span = (tp(r, CHN_TP_TXSR) * ticks_per_ck(r) + 1) / 2;
      span += (tp(r, CHN_TP_TZQLAT) * ticks_per_ck(r) + 1) / 2 + 16;
      room = (span + period - 1) / period;
      if (room < 1) room = 1;
      if (room > 15) room = 15;
      if (guard_limit - room < lowest) lowest = guard_limit - room;
    end
    return lowest;
  endfunction

  // Refreshes that may be pulled in: CREDIT, down to the self-refresh threshold after a refresh
  // command of the sequencer's self-refresh entry, or down to DEBT_LIMIT - 18 after an urgent
  // REFAB with per-bank refresh, which issues whatever the debt and pays a whole round
  function automatic int guard_credit_allowed();
    int allowed;
    allowed = guard_credit;
    if (guard_seq_entry && -sr_threshold() > allowed) allowed = -sr_threshold();
    if (guard_refab_urgent && 18 - guard_limit > allowed) allowed = 18 - guard_limit;
    return allowed;
  endfunction

  function automatic void set_sequencer_known(bit known);
    seq_source_known = known;
  endfunction

  // Pull-in past CREDIT does no harm to the data, so it is an error only where a test asks
  function automatic void set_credit_check(bit enable);
    guard_credit_check = enable;
  endfunction

  // Refresh commands of the log, oldest first
  function automatic int ref_log_size();
    return ref_log.size();
  endfunction

  function automatic void ref_log_entry(int k, output longint cycle_of, output bit all_bank,
                                        output bit maybe_urgent, output int debt_before);
    cycle_of = ref_log[k].cycle;
    all_bank = ref_log[k].all_bank;
    maybe_urgent = ref_log[k].maybe_urgent;
    debt_before = ref_log[k].debt_before;
  endfunction

  function automatic int guard_debt();
    return guard_owed - guard_done;
  endfunction

  // Cycles until the interval timer ends its running interval at the code in use
  function automatic int guard_next_tick();
    if (!guard_run || guard_interval == 0) return -1;
    return guard_period(guard_code) - guard_count;
  endfunction

  function automatic void guard_reset();
    guard_run = 1'b0;
    guard_start = -1;
    guard_count = 0;
    guard_owed = 0;
    guard_done = 0;
    guard_done16 = 0;
    guard_code = 3;
    guard_next_code = 3;
    guard_code_at = -1;
    mr4_data_tick.delete();
    guard_over_since = -1;
    guard_credit_over = 1'b0;
    guard_debt_max = 0;
    guard_credit_max = 0;
    guard_last_mr4 = -1;
    temp_late = 1'b0;
    guard_under_since = -1;
    guard_credit_exempt = 1'b0;
    guard_refab_urgent = 1'b0;
    seq_refab_seen = 1'b0;
    seq_refpb_bank = -1;
    guard_seq_entry = 1'b0;
    guard_tick_at = -1;
    guard_tick_counted = 1'b0;
    guard_freeze_end = -1;
    guard_exit_ticks = 0;
    osc_started = NEVER;
    ref_log.delete();
    mr4_state = MR4_IDLE;
    mr4_prev = -1;
    mr4_late_at = -1;
    mr4_quiet_used = 0;
    mr4_upd_q = 1'b0;
    guard_raise_cycle = -1;
    guard_urgent_from = -1;
    mr4_excluded_tick = -1;
    mr4_command_cycle = -1;
    sw_running = 1'b0;
    sw_swap_cycle = -1;
  endfunction

  // Doublings of the refresh rate over the nominal code
  function automatic int guard_speed(int code);
    case (code & 7)
      0, 1: return -2;
      2: return -1;
      3: return 0;
      4: return 1;
      default: return 2;
    endcase
  endfunction

  // Interval in cycles for an MR4 refresh-rate code, REF_INTERVAL shifted and rounded down
  function automatic int guard_period(int code);
    int speed;
    speed = guard_speed(code);
    return (speed >= 0) ? guard_interval >> speed : guard_interval << -speed;
  endfunction

  // The controller may act on a faster code only after the MR4 data has returned
  function automatic void guard_mr4_read(longint tick, logic [7:0] value);
    longint now;
    now = tick / 2;
    mr4_issue(tick);
    guard_last_mr4 = now;
    if (!guard_mr4_en) return;
    guard_next_code = int'(value[2:0]);

    // Fall back on the grace where no data returns, as after a reset
    guard_code_at = now + guard_grace;
  endfunction

  // The controller takes a new MR4 code in the third cycle after the one in which the PHY returns
  // the first beat of the read, so the model applies it then, in either direction
  function automatic void read_returned(longint dev_tick, longint at_cycle);
    if (!mr4_data_tick.exists(dev_tick)) return;
    mr4_data_tick.delete(dev_tick);
    if (guard_trace)
      $display("lpddr5 ch%0d cycle %0d: MR4 data returned, code %0d applies at cycle %0d", CH, at_cycle,
               guard_next_code, at_cycle + MR4_APPLY_CYCLES);
    if (guard_mr4_en && guard_code_at >= 0) guard_code_at = at_cycle + MR4_APPLY_CYCLES;
  endfunction

  function automatic void temp_change(logic [7:0] value);
    if (value[2:0] != mr4_value[2:0]) begin
      temp_changed_at = longint'(cycle);
      temp_late = 1'b0;
      value[7] = 1'b1;
    end
    mr4_value = value;
  endfunction

  // A new code takes over the running interval at the end of the cycle in which it applies, so
  // the first tick at the new interval comes in the cycle after. A faster code halves the whole
  // cycles that have passed, rounded down, once per doubling of the rate, and a slower one keeps
  // them.
  function automatic void guard_apply_code(longint now);
    if (guard_speed(guard_next_code) > guard_speed(guard_code))
      guard_count = guard_count >> (guard_speed(guard_next_code) - guard_speed(guard_code));
    if (guard_next_code != guard_code) guard_raise_cycle = now;
    guard_code = guard_next_code;
    guard_code_at = -1;
  endfunction

  // Advance the guard by one controller cycle
  function automatic void guard_time(longint tick);
    longint now;
    int debt;
    bit apply;
    now = tick / 2;
    if (!guard_on || !debt_on) return;
    if (!guard_run) begin
      if (guard_start < 0 || now < guard_start) return;
      guard_run = 1'b1;
    end
    apply = guard_code_at >= 0 && now >= guard_code_at;

    // Temperature read back within one MR4 interval
    if (readback_check && guard_mr4_en && !temp_late && int'(mr4_value[2:0]) != guard_code &&
        guard_code_at < 0 &&
        now - temp_changed_at > guard_mr4_interval + guard_mr4_wait + guard_grace) begin
      temp_late = 1'b1;
      fail(tick, $sformatf(
           "MR4 code %0d since cycle %0d not read back within one MR4 interval (%0d cycles)",
           mr4_value[2:0],
           temp_changed_at,
           guard_mr4_interval
           ));
    end

    // The interval timer runs on in self-refresh, but the debt is frozen while the device
    // refreshes itself and up to the last cycle before a REFAB may follow the SRX, so the
    // intervals that end then add nothing
    if (pstate == CHN_PST_RESET) begin
      if (apply) guard_apply_code(now);
      return;
    end
    guard_count++;
    if (guard_count >= guard_period(guard_code) && guard_period(guard_code) > 0) begin
      bit after_exit;
      guard_count = 0;
      guard_tick_at = now;
      after_exit = guard_freeze_end >= 0 && now <= guard_freeze_end;
      guard_tick_counted = pstate != CHN_PST_SR && pstate != CHN_PST_SRPD && pstate != CHN_PST_DS && !after_exit;
      if (after_exit) guard_exit_ticks++;
      if (guard_tick_counted) begin
        guard_owed++;
        guard_raise_cycle = now;
        if (guard_trace) $display("lpddr5 ch%0d cycle %0d: interval, debt %0d", CH, now, guard_owed - guard_done);
      end else if (guard_trace)
        $display("lpddr5 ch%0d cycle %0d: interval in self-refresh%s", CH, now, after_exit ? ", before tXSR after SRX" : "");
    end
    if (apply) guard_apply_code(now);
    if (guard_freeze_end >= 0 && now > guard_freeze_end) guard_freeze_end = -1;

    // Urgent from the cycle the debt reached the urgent level at either code in use, which for a
    // per-bank fallback REFAB can be some intervals before the debt at which it issues
    if (guard_owed - guard_done < urgent_level(guard_code) && guard_owed - guard_done < urgent_level(guard_next_code))
      guard_urgent_from = -1;
    else if (guard_urgent_from < 0) guard_urgent_from = now;
    debt = guard_owed - guard_done;
    if (debt > guard_debt_max) guard_debt_max = debt;
    if (-debt > guard_credit_max) guard_credit_max = -debt;
    if (debt > guard_limit) begin
      if (guard_over_since < 0) guard_over_since = now;
      if (now - guard_over_since == guard_tolerance + 1) begin
        guard_overruns++;
        fail(tick, $sformatf(
             "refresh postponed past the debt limit: %0d refreshes owed, DEBT_LIMIT %0d, for %0d cycles",
             debt,
             guard_limit,
             now - guard_over_since
             ));
      end
    end else guard_over_since = -1;

    // Pull-in stops at CREDIT. The sequencer's REFAB with per-bank refresh goes further, an urgent
    // one of the refresh manager to DEBT_LIMIT - 18, and the REFPB of a switch's self-refresh entry
    // go on to its threshold. One interval more covers an MR4 code that the two sides apply some
    // cycles apart.
    if (-debt > guard_credit_allowed() + 1 && !guard_credit_exempt) begin
      if (guard_under_since < 0) guard_under_since = now;
      if (now - guard_under_since == guard_tolerance + 1)
        fail(tick, $sformatf(
             "refresh pulled in past the credit: %0d refreshes ahead, CREDIT %0d, %0d allowed%s, for %0d cycles",
             -debt,
             guard_credit,
             guard_credit_allowed(),
             guard_seq_entry ? " after the sequencer's refresh before self-refresh entry" :
             guard_refab_urgent ? " after an urgent REFAB" : "",
             now - guard_under_since
             ));
    end else guard_under_since = -1;
    if (-debt > guard_credit_allowed() + 2) begin
      if (!guard_credit_over && guard_credit_check)
        fail(tick, $sformatf(
             "refresh pulled in past the credit: %0d refreshes ahead, CREDIT %0d, %0d allowed", -debt, guard_credit,
             guard_credit_allowed()
             ));
      guard_credit_over = 1'b1;
    end else guard_credit_over = 1'b0;
  endfunction

  // The controller freezes the debt from the cycle before SRE shows on the DFI, so an interval
  // that ended in that cycle adds nothing. Its freeze lasts past the SRX, as the model's own does.
  function automatic void guard_sre_edge(longint tick);
    guard_sre_rate = cur_rate;
    guard_freeze_end = -1;
    if (!guard_on || !guard_run || guard_tick_at != tick / 2 - 1 || !guard_tick_counted) return;
    guard_owed--;
    guard_tick_counted = 1'b0;
    if (guard_trace) $display("lpddr5 ch%0d cycle %0d: interval before SRE taken back", CH, tick / 2);
  endfunction

  // The freeze ends with the cycle before the first command slot at or after tXSR from the SRX,
  // with tXSR and the slots of the set and rate in force at the SRE, which for a switch are those
  // before the swap. At 1600 MT/s the slots fall on every other cycle, as the SRX did.
  function automatic void guard_srx_edge(longint tick);
    longint allowed;
    allowed = tick + longint'(tp(guard_sre_rate, CHN_TP_TXSR)) * ticks_per_ck(guard_sre_rate);
    if (guard_sre_rate == CHN_RATE_3200 && allowed % 2 != 0) allowed++;
    if (guard_sre_rate == CHN_RATE_1600) while ((allowed - tick) % 4 != 0) allowed++;
    guard_freeze_end = allowed / 2 - 1;
  endfunction

  // Debt at which refresh turns urgent under an MR4 code, by the table of the Refresh section
  function automatic int urgent_level(int code);
    if (!guard_per_bank) return guard_limit;
    if ((code & 7) >= 4) return guard_limit - 2;
    if (guard_mr4_en) return guard_limit - 3;
    return guard_limit;
  endfunction

  // Whether a refresh command can be an urgent one, at either code in use around an MR4 read.
  // With per-bank refresh at the nominal rate or slower the urgent command is REFPB, and REFAB
  // only above the urgent level, and at a faster rate it is REFAB. The controller's count may
  // lead the device's by one for the phase of its interval timer.
  function automatic bit maybe_urgent(bit all_bank, int debt);
    int codes[2];
    bit urgent;
    if (!guard_per_bank) return debt >= guard_limit - 1;
    codes[0] = guard_code;
    codes[1] = guard_next_code;
    urgent = 1'b0;
    foreach (codes[k]) begin
      if ((codes[k] & 7) <= 3 && !all_bank && debt >= urgent_level(codes[k]) - 1) urgent = 1'b1;
      if ((codes[k] & 7) <= 3 && all_bank && debt >= urgent_level(codes[k])) urgent = 1'b1;
      if ((codes[k] & 7) >= 4 && all_bank && debt >= urgent_level(codes[k]) - 1) urgent = 1'b1;
    end
    return urgent;
  endfunction

  // Book a refresh command against the debt at the settings in force
  function automatic void guard_book(inout ref_entry_t e);
    e.debt_before = guard_owed - guard_done;
    e.maybe_urgent = !(guard_on && guard_run) || maybe_urgent(e.all_bank, e.debt_before);

    // Only the sequencer's REFAB, or one at a DEBT_LIMIT that leaves no other choice, may take the
    // debt below minus CREDIT. Without word of the sequencer's commands every REFAB may.
    guard_credit_exempt = guard_per_bank && e.all_bank &&
        (!seq_source_known || e.sequencer || guard_limit + guard_credit < 16);
    guard_refab_urgent = guard_per_bank && e.all_bank && e.maybe_urgent;

    // The sequencer's refresh before self-refresh entry goes on to the threshold
    if (guard_per_bank) guard_seq_entry = !e.all_bank && e.sequencer;
    else guard_seq_entry = e.all_bank && e.sequencer && e.drained;

    // A REFAB refreshes every bank, so with per-bank refresh it is worth a whole round of REFPB
    if (guard_per_bank) guard_done16 += e.all_bank ? 256 : 16;
    else guard_done16 += e.all_bank ? 16 : 1;
    guard_done = (guard_done16 + 15) / 16;
  endfunction

  function automatic void guard_refresh(longint tick, bit all_bank, int bank = -1);
    ref_entry_t e;
    e.cycle = tick / 2;
    e.all_bank = all_bank;
    e.sequencer = all_bank ? seq_refab_seen : bank == seq_refpb_bank;
    e.drained = all_bank ? seq_refab_drained : 1'b1;
    guard_book(e);
    ref_log.push_back(e);
    if (guard_trace)
      $display("lpddr5 ch%0d cycle %0d: %s at debt %0d, %s, code %0d, interval %0d%s", CH, e.cycle,
               all_bank ? "REFAB" : "REFPB", e.debt_before, e.maybe_urgent ? "can be urgent" : "not urgent",
               guard_code, guard_interval, guard_per_bank ? " per bank" : "");
    if (ref_log.size() > 512) void'(ref_log.pop_front());
    mr4_refresh(tick, all_bank, e.maybe_urgent);
    if (guard_seq_entry) guard_seq_entry_count++;
    if (all_bank) seq_refab_seen = 1'b0;
    if (!all_bank) seq_refpb_bank = -1;
    if (guard_per_bank && all_bank) guard_refab_per_bank++;
  endfunction

  // n CK of the active rate in controller cycles, rounded up
  function automatic int ck_cycles(int n);
    return (n * tpc() + 1) / 2;
  endfunction

  function automatic int t_mr4();
    int n;
    n = tp(cur_rate, CHN_TP_TWTRL);
    if (tp(cur_rate, CHN_TP_TCCDL) > n) n = tp(cur_rate, CHN_TP_TCCDL);
    if (n < 6) n = 6;
    return 12 + ck_cycles(n);
  endfunction

  // Exit time of a parked state, with its minimum time in the state and one cycle per exit command
  function automatic int t_exit(int state);
    case (state)
      CHN_PST_PD: return ck_cycles(tp(cur_rate, CHN_TP_TCKE) + tp(cur_rate, CHN_TP_TXP)) + 1;
      CHN_PST_SR: return ck_cycles(tp(cur_rate, CHN_TP_TSR) + tp(cur_rate, CHN_TP_TXSR)) + 1;
      CHN_PST_SRPD:
      return ck_cycles(tp(cur_rate, CHN_TP_TCKE) + tp(cur_rate, CHN_TP_TXP) + tp(cur_rate, CHN_TP_TXSR)) + 2;
      CHN_PST_DS: return ck_cycles(tp(cur_rate, CHN_TP_TXDSM) + tp(cur_rate, CHN_TP_TXSR)) + 2;
      default: return 0;
    endcase
  endfunction

  // Deepest state the device is in or still leaving, exit time included
  function automatic int parked_state(longint tick);
    if (pstate == CHN_PST_SRPD || pstate == CHN_PST_DS) return pstate;
    if (pstate == CHN_PST_SR) return (t_dsx != NEVER && tick - t_dsx < longint'(tp(cur_rate, CHN_TP_TXDSM)) * tpc()) ?
        CHN_PST_DS : CHN_PST_SR;
    if (pstate == CHN_PST_PD) return CHN_PST_PD;
    if (t_srx != NEVER && tick - t_srx < longint'(tp(cur_rate, CHN_TP_TXSR)) * tpc()) return CHN_PST_SR;
    if (t_pdx != NEVER && tick - t_pdx < longint'(tp(cur_rate, CHN_TP_TXP)) * tpc()) return CHN_PST_PD;
    return CHN_PST_ACTIVE;
  endfunction

  function automatic void mr4_settings(bit enable, int interval);
    if (!enable) mr4_state = MR4_IDLE;
    else if (!guard_mr4_en) begin
      mr4_state = MR4_IDLE;
      mr4_prev  = -1;
    end
    // A shorter interval written meanwhile may apply from the next read on
    if (interval > mr4_interval_max) begin
      mr4_interval_max = interval;
      if (mr4_state == MR4_PENDING && mr4_request < mr4_prev + interval) mr4_state = MR4_WAIT;
    end
  endfunction

  function automatic void mr4_issue(longint tick);
    if (mr4_state == MR4_PENDING || mr4_state == MR4_SWITCH) begin
      mr4_reads_checked++;
      if (mr4_used > mr4_used_max) mr4_used_max = mr4_used;
    end
    mr4_report_late(tick);
    if (guard_trace)
      $display("lpddr5 ch%0d cycle %0d: MR4 read, %0d of %0d cycles counted since its request at cycle %0d", CH,
               tick / 2, mr4_used, mr4_allow, mr4_request);
    mr4_prev = tick / 2;
    mr4_interval_max = guard_mr4_interval;
    mr4_state = guard_mr4_en ? MR4_WAIT : MR4_IDLE;
  endfunction

  // A read past its bound is reported once it issues, or once it can no longer be the read that
  // an urgent refresh dropped
  function automatic void mr4_report_late(longint tick);
    if (mr4_late_at < 0) return;
    mr4_late_reads++;
    if (mr4_used - mr4_allow > mr4_late_max) mr4_late_max = mr4_used - mr4_allow;
    fail(tick, $sformatf(
         "MR4 read requested at cycle %0d, MR4_INTERVAL after the read at cycle %0d, not issued within %0d cycles (T_MR4 %0d, exit time %0d), late from cycle %0d",
         mr4_request,
         mr4_prev,
         mr4_allow,
         t_mr4(),
         mr4_allow - t_mr4(),
         mr4_late_at
         ));
    mr4_late_at = -1;
  endfunction

  // Start the count of a requested read
  function automatic void mr4_request_at(longint tick, bit may_park);
    int state;
    mr4_late_at = -1;
    mr4_state = MR4_PENDING;
    mr4_request = tick / 2;
    mr4_used = 0;
    mr4_quiet_used = 0;
    mr4_allow = t_mr4();
    mr4_exit_state = CHN_PST_ACTIVE;
    state = may_park ? parked_state(tick) : CHN_PST_ACTIVE;
    if (state != CHN_PST_ACTIVE) begin
      mr4_exit_state = state;
      mr4_allow += t_exit(state);
    end
    if (guard_trace)
      $display("lpddr5 ch%0d cycle %0d: MR4 read requested, %0d cycles allowed, state %s", CH, tick / 2, mr4_allow,
               pstate_name(pstate));
  endfunction

  // Leave out the command's cycle and the cycles in which its own spacing keeps the MRR back.
  // The spacing of a command issued just before the request holds the MRR just the same.
  function automatic void mr4_exclude(longint tick, int spacing_ck);
    longint hold_end;
    hold_end = tick + longint'(spacing_ck) * tpc();
    if (hold_end > mr4_excluded_tick) mr4_excluded_tick = hold_end;
    mr4_command_cycle = tick / 2;
  endfunction

  // An urgent refresh drops the read and requests it again after its REF command, and any other
  // refresh counts as a sequencer command
  function automatic void mr4_refresh(longint tick, bit all_bank, bit maybe_urgent);
    // The read was dropped when the refresh turned urgent, which is no earlier than the phase of
    // the controller's timer before the debt reached the urgent level, or before the device's
    // last tick or code change
    if (mr4_state == MR4_PENDING && maybe_urgent) begin
      longint urgent_at;
      urgent_at = guard_raise_cycle;
      if (guard_urgent_from >= 0 && guard_urgent_from < urgent_at) urgent_at = guard_urgent_from;
      if (mr4_late_at >= 0 && mr4_late_at < urgent_at - guard_tolerance) mr4_report_late(tick);
      mr4_request_at(tick, 1'b0);
    end
    mr4_exclude(tick, all_bank ? tp(cur_rate, CHN_TP_TRFCAB) : 0);
  endfunction

  // Oscillator and sequencer commands issued while the read waits
  function automatic void mr4_command(longint tick, int c, int mav);
    mr4_quiet_used = 0;
    if (c == CHN_CMD_MRW && mav == CHN_MR_FSP && pstate == CHN_PST_SR && t_fsp_change == tick) begin
      sw_running = 1'b1;
      sw_swap_cycle = -1;
      // A read still waiting at the switch's SRE is requested again after the swap, so only one
      // that was late before that SRE is reported
      if (mr4_state == MR4_PENDING) begin
        if (mr4_late_at >= 0 && mr4_late_at < t_sre / 2) mr4_report_late(tick);
        mr4_late_at = -1;
        mr4_state = MR4_SWITCH;
      end
    end
    if (c == CHN_CMD_ZQLATCH && sw_running)
      sw_swap_cycle = (tick + longint'(tp(cur_rate, CHN_TP_TZQLAT)) * tpc() + 1) / 2;
    case (c)
      CHN_CMD_MRW: mr4_exclude(tick, tp(cur_rate, CHN_TP_TMRD));
      CHN_CMD_MRR: if (mav != CHN_MR_REFRESH) mr4_exclude(tick, tp(cur_rate, CHN_TP_TMRR));
      CHN_CMD_OSCSTART: mr4_exclude(tick, 0);
      CHN_CMD_ZQLATCH: mr4_exclude(tick, tp(cur_rate, CHN_TP_TZQLAT));
      default: ;
    endcase
  endfunction

  // Advance the MR4 read bound by one controller cycle, after the commands of the cycle
  function automatic void mr4_time(longint tick);
    longint now;
    bit upd_rise;
    now = tick / 2;
    upd_rise = upd_open && !mr4_upd_q;
    mr4_upd_q = upd_open;
    if (sw_running && sw_swap_cycle >= 0 && now >= sw_swap_cycle) begin
      sw_running = 1'b0;
      if (mr4_state == MR4_SWITCH) mr4_request_at(tick, 1'b0);
    end
    if (!guard_mr4_en || pstate == CHN_PST_RESET) return;
    if (mr4_state == MR4_WAIT && now >= mr4_prev + mr4_interval_max) begin
      if (sw_running) mr4_state = MR4_SWITCH;
      else mr4_request_at(tick, 1'b1);
      return;
    end
    if (mr4_state != MR4_PENDING) return;

    // A state entered in the two cycles after the request was being entered at the request
    if (now <= mr4_request + 2) begin
      int state;
      state = parked_state(tick);
      if (state != CHN_PST_ACTIVE && t_exit(state) > t_exit(mr4_exit_state)) begin
        mr4_allow += t_exit(state) - t_exit(mr4_exit_state);
        mr4_exit_state = state;
      end
    end

    // An update holds the command bus from the cycle in which the controller stops issuing for
    // it, which the DFI shows only as the last command before the window opens. Take back the
    // cycles counted since that command once the window opens.
    if (upd_rise) begin
      mr4_used -= mr4_quiet_used;
      mr4_quiet_used = 0;
      if (mr4_used <= mr4_allow) mr4_late_at = -1;
    end
    if (!upd_open && tick + 1 >= mr4_excluded_tick && now != mr4_command_cycle) begin
      mr4_used++;
      mr4_quiet_used++;
    end
    if (mr4_used > mr4_allow && mr4_late_at < 0) mr4_late_at = now;
  endfunction

  // Oscillator drift in counts per 10,000 cycles, and jitter of each run
  function automatic void set_osc(int base, int slope, int jitter, int runtime);
    osc_on = 1'b1;
    osc_base = base;
    osc_slope = slope;
    osc_jitter = jitter;
    osc_runtime = runtime;
  endfunction

  function automatic void set_osc_slope(int slope);
    osc_slope = slope;
  endfunction

  function automatic int osc_now();
    return osc_base + int'(osc_acc / 10000);
  endfunction

  function automatic void osc_time();
    if (osc_on) osc_acc += osc_slope;
  endfunction

  function automatic void osc_start(longint tick);
    int count;
    if (!osc_on) return;
    count = osc_now();
    if (osc_jitter > 0) begin
      osc_rng ^= osc_rng << 13;
      osc_rng ^= osc_rng >> 17;
      osc_rng ^= osc_rng << 5;
      count += int'(osc_rng % (2 * osc_jitter + 1)) - osc_jitter;
    end
    osc_count = count;
    osc_lsb = count[7:0];
    osc_msb = count[15:8];
    osc_started = tick;
    osc_runs++;
  endfunction

  function automatic void osc_read(longint tick, int mav);
    if (!osc_on) return;
    if (osc_started == NEVER) fail(tick, $sformatf("MRR of MR%0d without OSCSTART", mav));
    else if ((tick - osc_started) / 2 < osc_runtime)
      fail(tick, $sformatf(
           "MRR of MR%0d %0d cycles after OSCSTART, before the run of %0d cycles ended",
           mav,
           (tick - osc_started) / 2,
           osc_runtime
           ));
  endfunction

  initial begin
    ensure_sets();
    trace = $test$plusargs("lpddr5_trace");
    errors = 0;
    data_slots = 0;
    for (int k = 0; k < CHN_NUM_CMDS; k++) cmd_count[k] = 0;
    mr4_value = 8'h03;
    guard_on = 1'b0;
    guard_credit_check = 1'b0;
    guard_refab_per_bank = 0;
    seq_refab_seen = 1'b0;
    seq_refpb_bank = -1;
    guard_seq_entry = 1'b0;
    guard_seq_entry_count = 0;
    guard_tolerance = 16;
    guard_grace = 40;
    guard_mr4_wait = 256;
    readback_check = 1'b0;
    guard_trace = $test$plusargs("guard_trace");
    debt_check = 1'b0;
    debt_high = 0;
    debt_low = 0;
    mr4_reads_checked = 0;
    mr4_late_reads = 0;
    mr4_late_max = 0;
    mr4_used_max = 0;
    mr4_interval_max = 0;
    guard_overruns = 0;
    temp_changed_at = 0;
    osc_on = 1'b0;
    osc_acc = 0;
    osc_count = 0;
    osc_runs = 0;
    osc_rng = 32'h2545_F491 ^ (CH * 32'h9E37_79B9);
    osc_lsb = 8'h00;
    osc_msb = 8'h00;
    mr_check = 1'b1;
    cur_rate = START_RATE;
    power_on(START_INIT);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_rate = START_RATE;
      power_on(START_INIT);
      rd_valid <= '0;
      rd_data  <= '0;
      rd_tick  <= '0;
      wck_en_q <= 1'b0;
    end else begin
      bit cas_now;
      bit rv[2];
      logic [CHN_PH_DATA_W-1:0] rdv[2];
      longint base;
      base = longint'(cycle) * 2;

      // Follow the DRAM reset pin
      if (!reset_n) begin
        if (pstate != CHN_PST_RESET) power_on(1'b0);
        for (int p = 0; p < 2; p++)
        if (cmd[p*CHN_CMD_W+:CHN_CMD_W] != CHN_CMD_NOP)
          fail(base + p, $sformatf(
               "%s while the DRAM reset is asserted", cmd_name(cmd[p*CHN_CMD_W+:CHN_CMD_W])));
      end else if (pstate == CHN_PST_RESET) begin
        pstate = CHN_PST_ACTIVE;
      end

      // Switch timing sets at the end of a frequency change
      if (int'(rate) != cur_rate) begin
        if (pstate != CHN_PST_SR && pstate != CHN_PST_RESET)
          fail(base, $sformatf("rate changed to %0d in state %s", rate, pstate_name(pstate)));
        if (mr_check && pstate != CHN_PST_RESET) check_profile_mrs(base, int'(rate));
        cur_rate = int'(rate);
        wck_synced = 1'b0;
        parity_1600 = -1;
      end

      // Track the WCK enable
      cas_now = 1'b0;
      for (int p = 0; p < 2; p++) if (cmd[p*CHN_CMD_W+:CHN_CMD_W] == CHN_CMD_CASWS) cas_now = 1'b1;
      if (!wck_en && !cas_now) wck_synced = 1'b0;
      if (!wck_en && wck_en_q && last_data_tick >= base)
        fail(base, "WCK enable dropped with data in flight");
      wck_en_q <= wck_en;

      // Commands and data slots of both CK of the cycle
      for (int p = 0; p < 2; p++) begin
        longint tick;
        tick = base + p;
        if (reset_n && cmd[p*CHN_CMD_W+:CHN_CMD_W] != CHN_CMD_NOP)
          do_command(tick, int'(cmd[p*CHN_CMD_W+:CHN_CMD_W]), int'(bg[p*CHN_BG_W+:CHN_BG_W]),
                     int'(ba[p*CHN_BA_W+:CHN_BA_W]), int'(row[p*CHN_ROW_W+:CHN_ROW_W]),
                     int'(col[p*CHN_COL_W+:CHN_COL_W]), bl16[p], half[p], ap[p],
                     int'(ma[p*CHN_MA_W+:CHN_MA_W]), int'(op[p*CHN_OP_W+:CHN_OP_W]));
        data_slot(tick, wr_valid[p], wr_data[p*CHN_PH_DATA_W+:CHN_PH_DATA_W],
                  wr_be[p*CHN_PH_BE_W+:CHN_PH_BE_W], rv[p], rdv[p]);
      end
      for (int p = 0; p < 2; p++) begin
        rd_valid[p] <= rv[p];
        rd_data[p*CHN_PH_DATA_W+:CHN_PH_DATA_W] <= rdv[p];
        rd_tick[p*64+:64] <= 64'(base + p);
      end
      refresh_time(base);
      guard_time(base);
      mr4_time(base);
      osc_time();
    end
  end

  // Residency per power state for the testbench, one count per controller cycle

  longint residency[CHN_PST_RESET+1];

  function automatic void residency_clear();
    for (int s = 0; s <= CHN_PST_RESET; s++) residency[s] = 0;
  endfunction

  function automatic longint residency_of(int state);
    return residency[state];
  endfunction

  initial residency_clear();

  always @(posedge clk) begin
    if (rst_n && pstate >= 0 && pstate <= CHN_PST_RESET) residency[pstate]++;
  end

endmodule
