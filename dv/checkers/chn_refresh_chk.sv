// Refresh manager checker

module chn_refresh_chk #(
    parameter integer NUM_BANKS = 16
) (
    clk,
    rst_n,
    cfg_ref,
    init_done,
    sw_armed,
    sw_own_power,
    active_empty,
    active_banks,
    pstate,
    debt_q,
    debt_d,
    tick_add,
    tick_end_q,
    mr4_code_q,
    job_q,
    job_bank_q,
    rr_bank_q,
    rr_bank_d,
    raa_block,
    tm_bank_open,
    ref_req_valid,
    ref_req_cd,
    ref_block_act,
    ref_block_col,
    ref_clear,
    ref_debt,
    ref_near,
    ref_sr_block,
    refab_seen,
    ref_req_ready,
    mrr_valid,
    mrr_tag,
    mrr_data,
    mr4_flight
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CHN_CR_W-1:0] cfg_ref;
  input wire init_done;
  input wire sw_armed;
  input wire sw_own_power;
  input wire active_empty;
  input wire [NUM_BANKS-1:0] active_banks;
  input wire [CHN_PST_W-1:0] pstate;
  input wire [6:0] debt_q;
  input wire [6:0] debt_d;
  input wire tick_add;
  input wire tick_end_q;
  input wire [2:0] mr4_code_q;
  input wire [1:0] job_q;
  input wire [$clog2(NUM_BANKS)-1:0] job_bank_q;
  input wire [$clog2(NUM_BANKS)-1:0] rr_bank_q;
  input wire [$clog2(NUM_BANKS)-1:0] rr_bank_d;
  input wire [NUM_BANKS-1:0] raa_block;
  input wire [NUM_BANKS-1:0] tm_bank_open;
  input wire ref_req_valid;
  input wire [CHN_CD_W-1:0] ref_req_cd;
  input wire [NUM_BANKS-1:0] ref_block_act;
  input wire [NUM_BANKS-1:0] ref_block_col;
  input wire ref_clear;
  input wire [CHN_CR_DEBT_W-1:0] ref_debt;
  input wire ref_near;
  input wire ref_sr_block;
  input wire refab_seen;
  input wire ref_req_ready;
  input wire mrr_valid;
  input wire [CHN_TAG_W-1:0] mrr_tag;
  input wire [CHN_OP_W-1:0] mrr_data;
  input wire mr4_flight;

  wire [CHN_CR_DEBT_W-1:0] limit = cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W];
  wire [CHN_CR_DEBT_W-1:0] credit = cfg_ref[CHN_CR_CREDIT+:CHN_CR_DEBT_W];
  wire [CHN_CMD_W-1:0] req_cmd = ref_req_cd[CHN_CD_CMD+:CHN_CMD_W];
  wire [CHN_BANK_W-1:0] req_bank = ref_req_cd[CHN_CD_BANK+:CHN_BANK_W];
  reg [CHN_CR_W-1:0] cfg_prev;
  always @(posedge clk) cfg_prev <= cfg_ref;

  // Skip the cycle in which software rewrites the limits
  wire stable_cfg = (cfg_prev == cfg_ref);
  wire signed [6:0] debt = $signed(debt_q);

  // A lower limit written under a higher debt leaves an excess that may only shrink
  wire over_limit = debt > $signed({3'b000, limit});
  reg lowered_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lowered_q <= 1'b0;
    else lowered_q <= over_limit & (lowered_q | ~stable_cfg);
  end

  // Urgent threshold: DEBT_LIMIT, or with PER_BANK set two lower at a faster MR4 rate, where a
  // REFAB replaces the REFPB, and three lower at the other codes while MR4 reads are on. Past the
  // threshold, per-bank refresh also falls back to a REFAB.
  wire enabled = init_done && cfg_ref[CHN_CR_ENABLE];
  wire per_bank = cfg_ref[CHN_CR_PER_BANK];
  wire mr4_on = cfg_ref[CHN_CR_MR4_EN];
  wire [2:0] code = mr4_on ? mr4_code_q : 3'b011;
  wire faster = code >= 3'b100;

  a_debt_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stable_cfg && over_limit) |-> (lowered_q && debt <= $past(
      debt
  )))
  else $error("refresh: debt %0d above its limit %0d", debt, limit);

  wire signed [6:0] urgent_at = $signed(
      {3'b000, limit}
  ) - (!per_bank ? 7'sd0 : faster ? 7'sd2 : mr4_on ? 7'sd3 : 7'sd0);
  wire all_bank = !per_bank || faster || debt > urgent_at;
  wire mandatory = enabled && (debt >= urgent_at);
  wire [NUM_BANKS-1:0] urgent_banks = !mandatory ? '0 :
      all_bank ? '1 : (NUM_BANKS'(1) << rr_bank_q);

  a_block_urgent :
  assert property (@(posedge clk) disable iff (!rst_n) (stable_cfg && init_done == $past(
      init_done
  ) && mr4_code_q == $past(
      mr4_code_q
  )) |-> ((ref_block_col & urgent_banks) == urgent_banks &&
          (ref_block_act & urgent_banks) == urgent_banks))
  else
    $error(
        "refresh: column block %h, ACT block %h for urgent banks %h",
        ref_block_col,
        ref_block_act,
        urgent_banks
    );

  // Column commands are blocked beyond the urgent banks only in a cycle with a tick, whose
  // refresh the block already covers
  a_block_extra :
  assert property (@(posedge clk) disable iff (!rst_n) (stable_cfg && init_done == $past(
      init_done
  ) && mr4_code_q == $past(
      mr4_code_q
  ) && (ref_block_col & ~urgent_banks) != '0) |-> tick_end_q)
  else $error("refresh: column block %h beyond urgent banks %h", ref_block_col, urgent_banks);

  // A command picked in the cycle of the tick that makes refresh urgent issues in the cycle
  // after it, so the blocks of that cycle already cover the banks the refresh needs
  wire signed [6:0] debt_next = $signed(debt_d);
  wire mrr_code_in = mrr_valid && mrr_tag == CHN_MRR_DST_REFRESH;
  wire urgent_by_tick = enabled && tick_add && !mandatory && debt_next >= urgent_at;
  wire all_bank_next = !per_bank || faster || debt_next > urgent_at;
  wire [NUM_BANKS-1:0] tick_banks = all_bank_next ? '1 : (NUM_BANKS'(1) << rr_bank_d);

  a_block_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stable_cfg && !mrr_code_in && urgent_by_tick) |->
        ((ref_block_col & tick_banks) == tick_banks &&
      (ref_block_act & tick_banks) == tick_banks))
  else
    $error(
        "refresh: column block %h, ACT block %h in the tick cycle for urgent banks %h",
        ref_block_col,
        ref_block_act,
        tick_banks
    );

  // Pull-in stops at minus CREDIT. An urgent refresh issues at whatever debt it has, so it can go
  // one below DEBT_LIMIT with PER_BANK clear, and with PER_BANK set a REFAB urgent at DEBT_LIMIT
  // - 2 can go a round below that. The sequencer's REFAB before a switch can go to minus 18.
  wire signed [6:0] limit_s = $signed({3'b000, limit});
  wire signed [6:0] credit_floor = -$signed({3'b000, credit});
  wire signed [6:0] urgent_floor = per_bank ? limit_s - $signed(NUM_BANKS + 2) : limit_s - 7'sd1;
  wire signed [6:0] debt_floor = (urgent_floor < credit_floor) ? urgent_floor : credit_floor;
  wire within_floor = debt >= debt_floor;
  reg switch_pull_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) switch_pull_q <= 1'b0;
    else switch_pull_q <= sw_own_power | (switch_pull_q & ~within_floor);
  end

  a_debt_credit :
  assert property (@(posedge clk) disable iff (!rst_n) stable_cfg |-> (within_floor ||
      (per_bank && switch_pull_q && debt >= -$signed(
      NUM_BANKS + 2
  ))))
  else $error("refresh: debt %0d below its floor %0d", debt, debt_floor);

  // A REFAB with PER_BANK set that is not urgent pulls in no more than CREDIT, or issues at
  // DEBT_LIMIT. An urgent one issues at DEBT_LIMIT - 2 or above.
  wire signed [6:0] round_floor = $signed(NUM_BANKS) - $signed({3'b000, credit});
  a_refab_round :
  assert property (@(posedge clk) disable iff (!rst_n)
    (refab_seen && per_bank && enabled && !sw_own_power && stable_cfg)
        |-> (debt >= round_floor || debt >= limit_s ||
      ((mandatory || $past(mandatory)) && debt >= limit_s - 7'sd2)))
  else $error("refresh: per-bank REFAB at debt %0d pulls in past CREDIT %0d", debt, credit);

  // Self-refresh entry is refused while anything is owed
  a_sr_block :
  assert property (@(posedge clk) disable iff (!rst_n) (enabled && debt > 0) |-> ref_sr_block)
  else $error("refresh: self-refresh entry allowed at debt %0d", debt);

  // Update windows are refused while the refresh is urgent
  a_near_urgent :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mandatory && (pstate == CHN_PST_ACTIVE || pstate == CHN_PST_PD) && stable_cfg &&
        mr4_code_q == $past(
      mr4_code_q
  )) |-> ref_near)
  else $error("refresh: update window allowed with refresh urgent at debt %0d", debt);

  a_req_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_req_valid |-> (init_done && pstate == CHN_PST_ACTIVE))
  else $error("refresh: request while the device is not active");

  a_refab_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_req_valid && req_cmd == CHN_CMD_REFAB) |-> tm_bank_open == '0)
  else $error("refresh: REFAB requested with a bank open");

  a_refpb_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_req_valid && (req_cmd == CHN_CMD_REFPB || req_cmd == CHN_CMD_RFMPB))
        |-> !tm_bank_open[req_bank[$clog2(
      NUM_BANKS
  )-1:0]])
  else $error("refresh: per-bank refresh requested to an open bank");

  // A job ends before the next starts, except that a due MR4 read takes over from a refresh
  // that is not urgent and from an RFM, and that during a drain with refresh owed a refresh
  // takes over from an RFM to a bank below MMT
  wire drain_owed = sw_armed && !active_empty && debt > 0;
  wire rfm_below_mmt = !raa_block[job_bank_q];
  a_job_step :
  assert property (@(posedge clk) disable iff (!rst_n) (job_q != $past(
      job_q
  )) |-> ($past(
      job_q
  ) == 2'd0 || job_q == 2'd0 || (job_q == 2'd3 && !$past(
      mandatory
  )) || (job_q == 2'd1 && $past(
      job_q == 2'd2 && drain_owed && rfm_below_mmt
  ))))
  else $error("refresh: job %0d replaced by job %0d", $past(job_q), job_q);

  a_drain_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_req_valid && sw_armed && active_empty && stable_cfg &&
        (req_cmd == CHN_CMD_REFAB || req_cmd == CHN_CMD_REFPB))
        |-> debt >= urgent_at)
  else $error("refresh: optional refresh after the active copy emptied (debt %0d)", debt);

  a_rfm_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_req_valid && sw_own_power && req_cmd == CHN_CMD_RFMPB) |-> active_banks[req_bank[$clog2(
      NUM_BANKS
  )-1:0]])
  else $error("refresh: RFMPB during a switch to bank %0d with no request left", req_bank);

  // An MR4 read is in flight from the handshake of its MRR, whose issue cycle comes next, to the
  // cycle in which mr4_code_q takes its code, the third after the dfi_rddata_valid of its first
  // beat. Reads are counted here from the handshake and the tagged data.
  wire mr4_sent = ref_req_valid && ref_req_ready && req_cmd == CHN_CMD_MRR &&
      ref_req_cd[CHN_CD_TAG+:CHN_TAG_W] == CHN_MRR_DST_REFRESH;
  wire mr4_back = mrr_valid && mrr_tag == CHN_MRR_DST_REFRESH;
  int mr4_pend;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mr4_pend <= 0;
    else if (!init_done) mr4_pend <= 0;
    else mr4_pend <= mr4_pend + (mr4_sent ? 1 : 0) - ((mr4_back && (mr4_pend > 0 || mr4_sent)) ? 1 : 0);
  end

  a_mr4_flight :
  assert property (@(posedge clk) disable iff (!rst_n) mr4_flight == (init_done && mr4_pend > 0))
  else $error("refresh: MR4 flight flag %0d with %0d reads in flight", mr4_flight, mr4_pend);

  a_mr4_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) mr4_pend < 15)
  else $error("refresh: %0d MR4 reads in flight, more than the flag counts", mr4_pend);

  a_mr4_code_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mr4_code_q != $past(mr4_code_q)) |-> ($past(mr4_flight) && $past(mr4_back) &&
        mr4_code_q == $past(mrr_data[2:0])))
  else $error("refresh: MR4 code changed to %0d outside a read's flight", mr4_code_q);

  a_mr4_flight_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    ($fell(mr4_flight) && $past(init_done) && init_done) |-> ($past(mr4_back) &&
        mr4_code_q == $past(mrr_data[2:0])))
  else $error("refresh: MR4 flight ended without its code applying");

  a_clear_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_clear |-> (ref_debt < limit || !init_done || !cfg_ref[CHN_CR_ENABLE]))
  else $error("refresh: clear with the debt at its limit");

endmodule

bind chn_refresh chn_refresh_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_refresh_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_ref(cfg_ref),
    .init_done(init_done),
    .sw_armed(sw_armed),
    .sw_own_power(sw_own_power),
    .active_empty(active_empty),
    .active_banks(active_banks),
    .pstate(pstate),
    .debt_q(debt_q),
    .debt_d(debt_d),
    .tick_add(tick_add),
    .tick_end_q(tick_end_q),
    .mr4_code_q(mr4_code_q),
    .job_q(job_q),
    .job_bank_q(job_bank_q),
    .rr_bank_q(rr_bank_q),
    .rr_bank_d(rr_bank_d),
    .raa_block(raa_block),
    .tm_bank_open(tm_bank_open),
    .ref_req_valid(ref_req_valid),
    .ref_req_cd(ref_req_cd),
    .ref_block_act(ref_block_act),
    .ref_block_col(ref_block_col),
    .ref_clear(ref_clear),
    .ref_debt(ref_debt),
    .ref_near(ref_near),
    .ref_sr_block(ref_sr_block),
    .refab_seen(refab_seen),
    .ref_req_ready(ref_req_ready),
    .mrr_valid(mrr_valid),
    .mrr_tag(mrr_tag),
    .mrr_data(mrr_data),
    .mr4_flight(mr4_flight)
);
