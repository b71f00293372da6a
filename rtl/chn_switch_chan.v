// Frequency switch channel steps

module chn_switch_chan #(
    parameter integer NUM_CH = 2
) (
    clk,
    rst_n,
    state,
    prep_mode,
    step_gate,
    uniform_cmd,
    uniform_need,
    step_ma,
    step_op,
    ref_enable,
    per_bank,
    credit,
    floors_ok,
    sre_thr,
    pay_thr,
    rfcab_cycles,
    rfcpb_cycles,
    rfcab_late,
    rfcpb_late,
    seq_cmd_valid,
    seq_cmd_cd,
    seq_cmd_ready,
    ch_active_empty,
    ch_banks_closed,
    ch_banks_open,
    ch_ref_clear,
    ch_ref_level,
    ch_ref_bank,
    ch_ref_busy,
    ch_pstate,
    ch_data_busy,
    slot_pairs,
    ch_refab_issued,
    ch_refpb_issued,
    ch_ref_late,
    ch_seq_timing_ok,
    all_active,
    step_done,
    pay_done,
    drain_done,
    seq_hold,
    bo_count
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"
  `include "chn_switch_states.vh"

  localparam integer NC = NUM_CH;
  localparam integer CYC_W = CHN_TP_W + 2;
  localparam integer LEVEL_W = CHN_SW_LEVEL_W;

  input wire clk;
  input wire rst_n;
  input wire [ST_W-1:0] state;
  input wire prep_mode;
  input wire step_gate;
  input wire [NC*CHN_CMD_W-1:0] uniform_cmd;
  input wire [NC-1:0] uniform_need;
  input wire [CHN_MA_W-1:0] step_ma;
  input wire [CHN_OP_W-1:0] step_op;
  input wire ref_enable;
  input wire per_bank;
  input wire [CHN_CR_DEBT_W-1:0] credit;
  input wire floors_ok;
  input wire [LEVEL_W-1:0] sre_thr;
  input wire [LEVEL_W-1:0] pay_thr;
  input wire [CYC_W-1:0] rfcab_cycles;
  input wire [CYC_W-1:0] rfcpb_cycles;
  input wire rfcab_late;
  input wire rfcpb_late;
  output wire [NC-1:0] seq_cmd_valid;
  output wire [NC*CHN_CD_W-1:0] seq_cmd_cd;
  input wire [NC-1:0] seq_cmd_ready;
  input wire [NC-1:0] ch_active_empty;
  input wire [NC-1:0] ch_banks_closed;
  input wire [NC-1:0] ch_banks_open;
  input wire [NC-1:0] ch_ref_clear;
  input wire [NC*CHN_REF_LEVEL_W-1:0] ch_ref_level;
  input wire [NC*CHN_BANK_W-1:0] ch_ref_bank;
  input wire [NC-1:0] ch_ref_busy;
  input wire [NC*CHN_PST_W-1:0] ch_pstate;
  input wire [NC-1:0] ch_data_busy;
  input wire slot_pairs;
  input wire [NC-1:0] ch_refab_issued;
  input wire [NC-1:0] ch_refpb_issued;
  input wire [NC-1:0] ch_ref_late;
  input wire [NC-1:0] ch_seq_timing_ok;
  output wire all_active;
  output wire step_done;
  output wire pay_done;
  output wire drain_done;
  output wire [NC-1:0] seq_hold;
  output wire [15:0] bo_count;

  reg [NC-1:0] cmd_done_q;
  reg [NC-1:0] settle_q;
  reg [NC-1:0] sre_q;

  // Refresh still running, per channel
  reg [NC*CYC_W-1:0] pay_rfc_q;
  wire [NC-1:0] pay_rfc_run;

  // Blackout meter
  reg bo_run_q;
  reg bo_first_q;
  reg [15:0] bo_count_q;
  reg [NC-1:0] bo_mand_q;
  reg [NC*CYC_W-1:0] bo_rfc_q;
  reg [NC-1:0] bo_busy_q;

  // Per-channel views. The preparation owes a refresh while the debt lies above its floor.
  // The drain pulls refresh in between the last requests while the debt lies above the
  // preparation's floor, two ticks below the self-refresh threshold (minus 3 with PER_BANK set
  // where that is lower), because no refresh that is not mandatory starts once the active copy
  // has emptied, and a refresh that turns urgent after the last data lands in the blackout.
  // Below zero, a REFAB is pulled in only while the debt stays within CREDIT, and with PER_BANK
  // set, where it pays a whole round, only from a debt of minus 2 or more.
  // Below minus 2 the drain pays with REFPB to the refresh manager's next bank instead, within
  // CREDIT while requests remain, so that no REFAB of the drain or of self-refresh entry takes
  // the debt below minus 18. The preparation keeps to REFAB, because a REFPB after every tick
  // could keep it from ending.
  // While ENABLE is clear the refresh manager holds the debt at zero, so both floors count as met
  // and no refresh of the sequencer is owed.
  localparam signed [LEVEL_W-1:0] ROUND_FLOOR = -3;
  wire signed [LEVEL_W-1:0] credit_floor = -$signed({{(LEVEL_W - CHN_CR_DEBT_W) {1'b0}}, credit});
  wire signed [LEVEL_W-1:0] pay_floor = pay_thr;
  wire signed [LEVEL_W-1:0] sre_floor = sre_thr;
  wire [NC-1:0] ch_active;
  wire [NC-1:0] ch_sr;
  wire [NC-1:0] ch_pay_owed;
  wire [NC-1:0] ch_pull_owed;
  wire [NC-1:0] ch_debt_ok;
  wire [NC-1:0] ch_ahead_done;
  wire [NC*CHN_CMD_W-1:0] ch_ref_cmd;
  reg [NC-1:0] sre_reached_q;
  reg [NC-1:0] sre_returned_q;
  reg [NC-1:0] sre_ahead_q;
  reg [NC*LEVEL_W-1:0] sre_target_q;
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_view
      wire [CHN_PST_W-1:0] pst = ch_pstate[c*CHN_PST_W+:CHN_PST_W];
      wire signed [CHN_REF_LEVEL_W-1:0] ref_level =
          ch_ref_level[c*CHN_REF_LEVEL_W+:CHN_REF_LEVEL_W];
      wire signed [LEVEL_W-1:0] level = {
        {(LEVEL_W - CHN_REF_LEVEL_W) {ref_level[CHN_REF_LEVEL_W-1]}}, ref_level
      };
      wire round_ok = per_bank && (level > ROUND_FLOOR);
      wire credit_ok = level > credit_floor;
      wire within_credit = per_bank ? round_ok : credit_ok;

      assign ch_active[c] = (pst == CHN_PST_ACTIVE);
      assign ch_sr[c] = (pst == CHN_PST_SR);
      assign ch_pay_owed[c] = ref_enable && (level > pay_floor) && ((level > 0) || within_credit);
      assign ch_pull_owed[c] = ref_enable && (level > pay_floor) && (level <= 0) &&
          (round_ok || credit_ok);
      wire signed [LEVEL_W-1:0] target = sre_target_q[c*LEVEL_W+:LEVEL_W];
      assign ch_debt_ok[c] = !ref_enable || (level <= sre_floor);
      assign ch_ahead_done[c] = !ref_enable || (level <= target);
      assign ch_ref_cmd[c*CHN_CMD_W+:CHN_CMD_W] = (per_bank && !round_ok) ? CHN_CMD_REFPB :
          CHN_CMD_REFAB;
    end
  endgenerate

  // Command of the current step, per channel. The preparation's refresh and the drain depend
  // on each channel's state, and every other step comes from the sequencer alike for all.
  reg [NC*CHN_CMD_W-1:0] step_cmd;
  reg [NC-1:0] step_need;
  integer i;

  always @(*) begin
    step_cmd  = uniform_cmd;
    step_need = uniform_need;
    for (i = 0; i < NC; i = i + 1) begin
      case (state)
        // Stand aside for an urgent refresh, which page hits to other banks could keep behind a
        // PREA of the sequencer
        ST_PAY: begin
          step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = ch_banks_closed[i] ? CHN_CMD_REFAB : CHN_CMD_PREA;
          step_need[i] = ch_pay_owed[i] & ch_ref_clear[i];
        end
        // Banks still closing by auto-precharge need no PREA, whose tCMDPD would delay SRE
        ST_DRAIN: begin
          if (!ch_active_empty[i]) begin
            step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = ch_banks_closed[i] ?
                ch_ref_cmd[i*CHN_CMD_W+:CHN_CMD_W] : CHN_CMD_PREA;
          end else if (ch_banks_open[i]) begin
            step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_PREA;
          end else if (!ch_debt_ok[i] || (sre_ahead_q[i] && !ch_ahead_done[i])) begin
            step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = ch_ref_cmd[i*CHN_CMD_W+:CHN_CMD_W];
          end else begin
            step_cmd[i*CHN_CMD_W+:CHN_CMD_W] = CHN_CMD_SRE;
          end
          step_need[i] = ~ch_sr[i] & ~sre_q[i] & ch_active_empty[i] & ch_ref_clear[i];
          // Let a waiting request of the refresh manager go first, so that a pull-in's PREA held
          // back by page hits does not keep an MR4 read past its bound
          if (!ch_active_empty[i]) begin
            step_need[i] = ch_pull_owed[i] & ch_ref_clear[i] & ~ch_ref_busy[i];
          end
          if (step_cmd[i*CHN_CMD_W+:CHN_CMD_W] == CHN_CMD_SRE) begin
            step_need[i] = step_need[i] & ~ch_data_busy[i];
          end
        end
        default: ;
      endcase

      // Once the active copy has emptied, ask for the maintenance slot in the preparation and
      // the drain only when the timing allows the command, so that a ready MR4 read is not held
      // behind it. A refresh between requests keeps asking, because its hold counts the cycles
      // it waits.
      if (((state == ST_PAY) || (state == ST_DRAIN)) && ch_active_empty[i]) begin
        step_need[i] = step_need[i] & ch_seq_timing_ok[i];
      end
    end
  end

  // Hold the mode-register writes of a switch's preparation on a channel whose refresh is
  // mandatory. The sequencer's request takes the maintenance slot first, so a pending MRW would
  // otherwise keep the refresh back and let the debt pass DEBT_LIMIT.
  wire mr_step = (state == ST_MR16) || (state == ST_MR_WRITE);
  wire [NC-1:0] ref_yield = {NC{mr_step & prep_mode}} & ~ch_ref_clear;

  // Present a mode-register write of the preparation only once tMRW and tMRD allow it, so that
  // a due MR4 read is not held behind it. The step still counts as owed meanwhile.
  wire [NC-1:0] mr_wait = {NC{mr_step & prep_mode}} & ~ch_seq_timing_ok;

  // Present the step on every channel that still owes it. The preparation and the drain wait
  // while the floors catch up with a refresh write.
  wire multi_issue = (state == ST_PAY) || (state == ST_DRAIN);
  wire floor_wait = multi_issue && !floors_ok;
  wire [NC-1:0] cmd_valid = step_need & ~cmd_done_q & ~settle_q & {NC{step_gate}} & ~ref_yield &
      ~mr_wait & ~{NC{floor_wait}};
  wire [NC-1:0] cmd_fire = cmd_valid & seq_cmd_ready;

  // Self-refresh entries of the drain, tracked here so that the FSP-OP write need not wait for
  // the channel status
  reg [NC-1:0] sre_fire;
  integer k;
  always @(*) begin
    for (k = 0; k < NC; k = k + 1) begin
      sre_fire[k] = cmd_fire[k] & (state == ST_DRAIN) &
          (step_cmd[k*CHN_CMD_W+:CHN_CMD_W] == CHN_CMD_SRE);
    end
  end

  reg [NC*CHN_CD_W-1:0] cmd_cd;
  always @(*) begin
    cmd_cd = {NC * CHN_CD_W{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      cmd_cd[i*CHN_CD_W+CHN_CD_V] = cmd_valid[i];
      cmd_cd[i*CHN_CD_W+CHN_CD_CMD+:CHN_CMD_W] = step_cmd[i*CHN_CMD_W+:CHN_CMD_W];
      cmd_cd[i*CHN_CD_W+CHN_CD_MA+:CHN_MA_W] = step_ma;
      cmd_cd[i*CHN_CD_W+CHN_CD_OP+:CHN_OP_W] = step_op;
      cmd_cd[i*CHN_CD_W+CHN_CD_TAG+:CHN_TAG_W] = CHN_MRR_DST_SEQ;
      if (step_cmd[i*CHN_CMD_W+:CHN_CMD_W] == CHN_CMD_REFPB) begin
        cmd_cd[i*CHN_CD_W+CHN_CD_BANK+:CHN_BANK_W] = ch_ref_bank[i*CHN_BANK_W+:CHN_BANK_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_done_q <= {NC{1'b0}};
      settle_q <= {NC{1'b0}};
      sre_q <= {NC{1'b0}};
    end else begin
      // Collect step completions
      if (step_done) begin
        cmd_done_q <= {NC{1'b0}};
      end else begin
        cmd_done_q <= cmd_done_q | (cmd_fire & ~{NC{multi_issue}});
      end

      // Let channel status catch up after each issue
      settle_q <= cmd_fire & {NC{multi_issue}} & ~sre_fire;
      if (state != ST_DRAIN) begin
        sre_q <= {NC{1'b0}};
      end else begin
        sre_q <= sre_q | sre_fire;
      end
    end
  end

  // Time each refresh from its REFAB or REFPB on the channel's command path, whether the
  // sequencer or the refresh manager issued it, so that the preparation ends with the last one
  reg [NC*CYC_W-1:0] pay_rfc_new;
  integer u;

  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_pay
      assign pay_rfc_run[g] = (pay_rfc_q[g*CYC_W+:CYC_W] != {CYC_W{1'b0}});
    end
  endgenerate

  // Take the longer refresh time when both kinds issue in one cycle
  always @(*) begin
    for (u = 0; u < NC; u = u + 1) begin
      pay_rfc_new[u*CYC_W+:CYC_W] = {CYC_W{1'b0}};
      if (ch_refab_issued[u]) begin
        pay_rfc_new[u*CYC_W+:CYC_W] = rfcab_cycles;
      end
      if (ch_refpb_issued[u] && (rfcpb_cycles > pay_rfc_new[u*CYC_W+:CYC_W])) begin
        pay_rfc_new[u*CYC_W+:CYC_W] = rfcpb_cycles;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_rfc_q <= {NC * CYC_W{1'b0}};
    end else begin
      for (u = 0; u < NC; u = u + 1) begin
        if (pay_rfc_new[u*CYC_W+:CYC_W] >= pay_rfc_q[u*CYC_W+:CYC_W]) begin
          pay_rfc_q[u*CYC_W+:CYC_W] <= pay_rfc_new[u*CYC_W+:CYC_W];
        end else if (pay_rfc_run[u]) begin
          pay_rfc_q[u*CYC_W+:CYC_W] <= pay_rfc_q[u*CYC_W+:CYC_W] - 1'b1;
        end
      end
    end
  end

  // Hold the scheduler's column commands and ACTs on a channel whose PREA or REFAB of the
  // preparation or of the drain's pull-in has waited eight cycles, until that REFAB has issued.
  // Page hits would otherwise keep the PREA back until the queue runs dry, and the debt would be
  // paid after the last data.
  // After three holds that an urgent refresh has ended, no hold is taken before the REFAB,
  // because urgent REFPBs that fall due faster than tRFCpb keep the PREA back and would
  // otherwise hold the queue for good.
  localparam integer HOLD_WAIT_W = 3;
  localparam [HOLD_WAIT_W-1:0] HOLD_WAIT = 7;
  localparam integer HOLD_ENDS_W = 2;
  localparam [HOLD_ENDS_W-1:0] HOLD_ENDS_MAX = 3;
  reg [NC*HOLD_WAIT_W-1:0] hold_wait_q;
  reg [NC*HOLD_ENDS_W-1:0] hold_ends_q;
  reg [NC-1:0] hold_q;
  reg [NC-1:0] pay_owed;
  reg [NC-1:0] pay_ref_fire;
  integer h;

  always @(*) begin
    for (h = 0; h < NC; h = h + 1) begin
      pay_owed[h] = ((state == ST_PAY) || ((state == ST_DRAIN) && !ch_active_empty[h])) &
          step_need[h];
      pay_ref_fire[h] = cmd_fire[h] & ((step_cmd[h*CHN_CMD_W+:CHN_CMD_W] == CHN_CMD_REFAB) ||
          (step_cmd[h*CHN_CMD_W+:CHN_CMD_W] == CHN_CMD_REFPB));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wait_q <= {NC * HOLD_WAIT_W{1'b0}};
      hold_ends_q <= {NC * HOLD_ENDS_W{1'b0}};
      hold_q <= {NC{1'b0}};
    end else begin
      for (h = 0; h < NC; h = h + 1) begin
        // Count the holds that an urgent refresh ended
        if (((state != ST_PAY) && (state != ST_DRAIN)) || pay_ref_fire[h]) begin
          hold_ends_q[h*HOLD_ENDS_W+:HOLD_ENDS_W] <= {HOLD_ENDS_W{1'b0}};
        end else if (hold_q[h] && !pay_owed[h] &&
                     (hold_ends_q[h*HOLD_ENDS_W+:HOLD_ENDS_W] != HOLD_ENDS_MAX)) begin
          hold_ends_q[h*HOLD_ENDS_W+:HOLD_ENDS_W] <= hold_ends_q[h*HOLD_ENDS_W+:HOLD_ENDS_W] + 1'b1;
        end

        if (!pay_owed[h] || pay_ref_fire[h]) begin
          hold_wait_q[h*HOLD_WAIT_W+:HOLD_WAIT_W] <= {HOLD_WAIT_W{1'b0}};
          hold_q[h] <= 1'b0;
        end else if (cmd_valid[h] && !cmd_fire[h]) begin
          if (hold_wait_q[h*HOLD_WAIT_W+:HOLD_WAIT_W] == HOLD_WAIT) begin
            hold_q[h] <= (hold_ends_q[h*HOLD_ENDS_W+:HOLD_ENDS_W] != HOLD_ENDS_MAX);
          end else begin
            hold_wait_q[h*HOLD_WAIT_W+:HOLD_WAIT_W] <=
                hold_wait_q[h*HOLD_WAIT_W+:HOLD_WAIT_W] + 1'b1;
          end
        end
      end
    end
  end

  // Floors of the cycle before
  reg floors_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floors_ok_q <= 1'b0;
    end else begin
      floors_ok_q <= floors_ok;
    end
  end

  // Pay ahead of the intervals that end in the wait for SRE. With PER_BANK set, each interval
  // after the first that takes the debt back above the threshold, once the refresh of step 4 has
  // reached it, moves the target of the REFPB commands that follow one further below the
  // threshold. Intervals shorter than tRFCpb would otherwise undo every REFPB before SRE.
  // A refresh write that moves the threshold starts the target again from it.
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sre_reached_q <= {NC{1'b0}};
      sre_returned_q <= {NC{1'b0}};
      sre_ahead_q <= {NC{1'b0}};
      sre_target_q <= {NC * LEVEL_W{1'b0}};
    end else begin
      for (e = 0; e < NC; e = e + 1) begin
        if ((state != ST_DRAIN) || !ch_active_empty[e] || !floors_ok || !floors_ok_q) begin
          sre_reached_q[e] <= 1'b0;
          sre_returned_q[e] <= 1'b0;
          sre_ahead_q[e] <= 1'b0;
          sre_target_q[e*LEVEL_W+:LEVEL_W] <= sre_floor;
        end else begin
          if (ch_debt_ok[e]) begin
            sre_reached_q[e] <= 1'b1;
          end
          if (per_bank && pay_ref_fire[e] && sre_reached_q[e] && !sre_ahead_q[e] &&
              !ch_debt_ok[e]) begin
            sre_returned_q[e] <= 1'b1;
            if (sre_returned_q[e]) begin
              sre_ahead_q[e] <= 1'b1;
              sre_target_q[e*LEVEL_W+:LEVEL_W] <= sre_target_q[e*LEVEL_W+:LEVEL_W] - 1'b1;
            end
          end else if (ch_ahead_done[e]) begin
            sre_ahead_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // Measure the blackout from the last old-rate transfer, or from the end of a refresh that was
  // mandatory at arming, to the swap. Arming is the first cycle of sw_armed, when admission has
  // moved. That refresh is the channel's first REFAB or REFPB from arming on, and it ends tRFC of
  // the active set after its command, counted in CK from the command's phase.
  reg [NC-1:0] bo_rfc_run;
  reg [NC*CYC_W-1:0] bo_rfc_len;
  reg [CYC_W-1:0] bo_rfc_base;
  reg bo_rfc_extra;
  integer r;
  integer t;
  wire [NC-1:0] bo_mand = bo_first_q ? ~ch_ref_clear : bo_mand_q;
  wire [NC-1:0] bo_ref_fire = bo_mand & (ch_refab_issued | ch_refpb_issued);

  always @(*) begin
    for (r = 0; r < NC; r = r + 1) begin
      bo_rfc_run[r] = (bo_rfc_q[r*CYC_W+:CYC_W] != {CYC_W{1'b0}});
      bo_rfc_base = ch_refab_issued[r] ? rfcab_cycles : rfcpb_cycles;
      bo_rfc_extra = ch_ref_late[r] & (ch_refab_issued[r] ? rfcab_late : rfcpb_late);
      bo_rfc_len[r*CYC_W+:CYC_W] = bo_rfc_base + {{(CYC_W - 1) {1'b0}}, bo_rfc_extra};
    end
  end

  // At 1600 a CK spans two cycles and the channel marks a data slot in the first one only, so
  // the transfer is taken to last one cycle longer
  wire [NC-1:0] bo_busy = ch_data_busy | (bo_busy_q & {NC{slot_pairs}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bo_busy_q <= {NC{1'b0}};
    end else begin
      bo_busy_q <= ch_data_busy;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bo_run_q   <= 1'b0;
      bo_first_q <= 1'b0;
      bo_count_q <= 16'd0;
      bo_mand_q  <= {NC{1'b0}};
      bo_rfc_q   <= {NC * CYC_W{1'b0}};
    end else begin
      // Time the refresh that was mandatory at arming, holding the count up to its last cycle
      for (t = 0; t < NC; t = t + 1) begin
        if (bo_run_q && bo_ref_fire[t]) begin
          bo_rfc_q[t*CYC_W+:CYC_W] <= (bo_rfc_len[t*CYC_W+:CYC_W] != {CYC_W{1'b0}}) ?
              bo_rfc_len[t*CYC_W+:CYC_W] - 1'b1 : {CYC_W{1'b0}};
        end else if (bo_rfc_run[t]) begin
          bo_rfc_q[t*CYC_W+:CYC_W] <= bo_rfc_q[t*CYC_W+:CYC_W] - 1'b1;
        end
      end

      bo_first_q <= (state == ST_ARM);
      if (state == ST_ARM) begin
        bo_run_q   <= 1'b1;
        bo_count_q <= 16'd0;
        bo_mand_q  <= {NC{1'b0}};
      end else if (state == ST_SWAP) begin
        bo_run_q <= 1'b0;
      end else if (bo_run_q) begin
        // Drop a mandatory refresh that the refresh manager gave up without a command
        bo_mand_q <= bo_mand & ~bo_ref_fire & ~ch_ref_clear;
        if ((|bo_busy) || (|bo_mand) || (|bo_rfc_run)) begin
          bo_count_q <= 16'd0;
        end else if (bo_count_q != 16'hFFFF) begin
          bo_count_q <= bo_count_q + 1'b1;
        end
      end
    end
  end

  // Outputs
  assign seq_cmd_valid = cmd_valid;
  assign seq_cmd_cd = cmd_cd;
  assign all_active = &ch_active;
  assign step_done = &(cmd_done_q | cmd_fire | ~step_need);
  // The debt is paid and its last refresh is over, so that its tRFC does not fall inside the
  // blackout
  assign pay_done = ~(|ch_pay_owed) & ~(|settle_q) & ~(|pay_rfc_run) & floors_ok;
  assign drain_done = (&(ch_sr | sre_q | sre_fire)) & ~(|settle_q);
  assign seq_hold = hold_q;
  assign bo_count = bo_count_q;

endmodule
