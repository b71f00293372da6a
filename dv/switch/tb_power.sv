// Power manager unit testbench

`timescale 1ns / 1ps

module tb_power;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = 16;
  localparam integer PD_IDLE = 20;
  localparam integer SR_IDLE = 200;
  localparam integer SRPD_IDLE = 400;
  localparam integer DS_IDLE = 700;
  localparam integer WAKE_AGE = 60;
  localparam integer WAKE_COUNT = 4;
  localparam integer HS_TIMEOUT = 64;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  reg [CHN_CW_W-1:0] cfg_pwr = '0;
  reg [CHN_CY_W-1:0] cfg_phy = '0;
  reg init_done = 1'b0;
  reg sw_armed = 1'b0;
  reg sw_own_power = 1'b0;
  reg q_empty = 1'b1;
  reg [7:0] q_count = 8'd0;
  reg q_latcrit_pending = 1'b0;
  reg ref_due = 1'b0;
  reg ref_wait = 1'b0;
  reg ref_urgent = 1'b0;
  reg ref_near = 1'b0;
  reg ref_busy = 1'b0;
  reg signed [CHN_REF_LEVEL_W-1:0] ref_level = '0;
  reg ref_sr_block = 1'b0;
  reg mr4_wake = 1'b0;
  reg mr4_flight = 1'b0;
  reg osc_due = 1'b0;
  reg upd_hold = 1'b0;
  reg upd_wake = 1'b0;
  reg pull_due = 1'b0;
  integer pull_period = 0;
  integer pull_count = 0;
  wire [2*CHN_CD_W-1:0] iss_cd;
  reg [2*CHN_NUM_CMDS-1:0] tm_cmd_ok = '0;
  reg [2*CHN_NUM_CMDS-1:0] tm_cmd_ok_q = '0;
  reg pwr_hold_q = 1'b0;
  reg upd_hold_q = 1'b0;
  reg [NB-1:0] tm_bank_open = '0;
  reg tm_bus_idle = 1'b1;
  wire [CHN_CD_W-1:0] pwr_cd;
  wire pwr_hold;
  wire pwr_awake;
  wire sched_clk_en;
  wire shadow_clk_en;
  wire [CHN_PST_W-1:0] pstate;
  wire dfi_lp_req;
  wire [CHN_LP_WAKE_W-1:0] dfi_lp_wakeup;
  reg dfi_lp_ack = 1'b0;
  wire lp_timeout;

  // The scheduler's issue register holds an MRR now and then, picked in a cycle without the
  // hold, beside the power command on phase 0
  reg [CHN_CD_W-1:0] sch_cd0 = '0;
  reg sch_held_q = 1'b0;
  reg [CHN_CD_W-1:0] sch_next = '0;
  assign iss_cd = {{CHN_CD_W{1'b0}}, sch_cd0 | pwr_cd};

  chn_power #(
      .NUM_BANKS(NB)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_pwr(cfg_pwr),
      .cfg_phy(cfg_phy),
      .init_done(init_done),
      .sw_armed(sw_armed),
      .sw_own_power(sw_own_power),
      .q_empty(q_empty),
      .q_count(q_count),
      .q_latcrit_pending(q_latcrit_pending),
      .ref_due(ref_due | pull_due),
      .ref_wait(ref_wait),
      .ref_urgent(ref_urgent),
      .ref_near(ref_near),
      .ref_busy(ref_busy | pull_due),
      .ref_level(ref_level),
      .ref_sr_block(ref_sr_block),
      .mr4_wake(mr4_wake),
      .mr4_flight(mr4_flight),
      .osc_due(osc_due),
      .upd_hold(upd_hold),
      .upd_wake(upd_wake | upd_hold),
      .iss_cd(iss_cd),
      .tm_cmd_ok(tm_cmd_ok),
      .tm_bank_open(tm_bank_open),
      .tm_bus_idle(tm_bus_idle),
      .pwr_cd(pwr_cd),
      .pwr_hold(pwr_hold),
      .pwr_awake(pwr_awake),
      .sched_clk_en(sched_clk_en),
      .shadow_clk_en(shadow_clk_en),
      .pstate(pstate),
      .dfi_lp_req(dfi_lp_req),
      .dfi_lp_wakeup(dfi_lp_wakeup),
      .dfi_lp_ack(dfi_lp_ack),
      .lp_timeout(lp_timeout)
  );

  integer errors = 0;
  integer cyc = 0;

  task automatic fail(input string msg);
    errors = errors + 1;
    $display("ERROR @%0d: %s", cyc, msg);
  endtask

  // Device state kept from the command rules alone
  integer dev = CHN_PST_RESET;
  integer idle_since = 0;
  integer last_cmd_cyc = 0;
  integer lp_ack_mode = 1;
  integer lp_cnt = 0;
  integer lp_acked = 0;
  integer cmd_count[CHN_NUM_CMDS];
  integer parked_cycles = 0;
  integer gated_cycles = 0;
  integer traffic_age = 0;
  integer exit_paid = 0;
  integer osc_open = 0;
  integer pull_pde = 0;

  function automatic string pst_name(input integer p);
    case (p)
      CHN_PST_ACTIVE: return "ACTIVE";
      CHN_PST_PD: return "PD";
      CHN_PST_SR: return "SR";
      CHN_PST_SRPD: return "SRPD";
      CHN_PST_DS: return "DS";
      default: return "RESET";
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      cyc <= cyc + 1;

      // Clock enables against the state of the cycle just ended
      if (!sched_clk_en && (dev == CHN_PST_ACTIVE) &&
          (!q_empty || ((ref_due || pull_due) && !ref_wait) || osc_due) && cfg_pwr[CHN_CW_CG_EN]) begin
        fail("scheduler clock off with work due and the device up");
      end

      // A refresh request that waits for its timing is the only work, so the clock is off
      if (sched_clk_en && init_done && !sw_armed && !sw_own_power && (dev == CHN_PST_ACTIVE) &&
          q_empty && ref_wait && !osc_due && cfg_pwr[CHN_CW_CG_EN]) begin
        fail("scheduler clock on for a refresh request that waits for its timing");
      end

      // Random timing readiness, every command alike. A command issues in the cycle after its
      // decision, whose readiness and holds it was decided on.
      tm_cmd_ok <= {2 * CHN_NUM_CMDS{($urandom % 4) != 0}};
      tm_cmd_ok_q <= tm_cmd_ok;
      pwr_hold_q <= pwr_hold;
      upd_hold_q <= upd_hold;

      // Hold a scheduler command in the issue register after an unheld pick, a command that a
      // step asks for first
      sch_cd0 <= '0;
      if (init_done && !pwr_hold && dev == CHN_PST_ACTIVE && sch_next[CHN_CD_V]) begin
        sch_cd0  <= sch_next;
        sch_next <= '0;
      end else if (init_done && !pwr_hold && dev == CHN_PST_ACTIVE && ($urandom % 8) == 0) begin
        sch_cd0[CHN_CD_V] <= 1'b1;
        sch_cd0[CHN_CD_CMD+:CHN_CMD_W] <= CHN_CMD_MRR;
      end
      sch_held_q <= sch_cd0[CHN_CD_V];

      // Pulled-in refresh while the device is up, as the refresh manager raises it
      if (pull_period > 0 && dev == CHN_PST_ACTIVE) begin
        pull_count++;
        pull_due <= (pull_count % pull_period) < 8;
      end else begin
        pull_count = 0;
        pull_due <= 1'b0;
      end

      // Oscillator run from its OSCSTART to the MRR of MR36
      if (sch_cd0[CHN_CD_V] && sch_cd0[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_OSCSTART) osc_open = 1;
      if (sch_cd0[CHN_CD_V] && sch_cd0[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_MRR &&
          sch_cd0[CHN_CD_MA+:CHN_MA_W] == CHN_MR_OSC_MSB &&
          sch_cd0[CHN_CD_TAG+:CHN_TAG_W] == CHN_MRR_DST_OSC)
        osc_open = 0;

      // Apply and check an issued power command
      if (pwr_cd[CHN_CD_V]) begin
        integer cmd;
        integer dev_before;
        cmd = pwr_cd[CHN_CD_CMD+:CHN_CMD_W];
        dev_before = dev;
        cmd_count[cmd]++;
        if (!pwr_hold_q)
          fail($sformatf("command %0d issued while the scheduler was not held", cmd));
        if (!tm_cmd_ok_q[cmd]) fail($sformatf("command %0d issued without timing readiness", cmd));
        if (upd_hold_q) fail("command issued during an update hold");
        if (sch_held_q) begin
          fail($sformatf("command %0d decided while the issue register held a command", cmd));
        end
        if (dfi_lp_req || dfi_lp_ack) fail("command issued inside the low-power handshake");
        case (cmd)
          CHN_CMD_PDE: begin
            if (dev == CHN_PST_ACTIVE) dev = CHN_PST_PD;
            else if (dev == CHN_PST_SR) dev = CHN_PST_SRPD;
            else fail($sformatf("PDE in %s", pst_name(dev)));
          end
          CHN_CMD_PDX: begin
            if (dev == CHN_PST_PD) dev = CHN_PST_ACTIVE;
            else if (dev == CHN_PST_SRPD) dev = CHN_PST_SR;
            else fail($sformatf("PDX in %s", pst_name(dev)));
          end
          CHN_CMD_SRE: begin
            if (dev != CHN_PST_ACTIVE) fail($sformatf("SRE in %s", pst_name(dev)));
            if (tm_bank_open != '0) fail("SRE with a bank open");
            dev = CHN_PST_SR;
          end
          CHN_CMD_SRX: begin
            if (dev != CHN_PST_SR) fail($sformatf("SRX in %s", pst_name(dev)));
            dev = CHN_PST_ACTIVE;
          end
          CHN_CMD_DSE: begin
            if (dev != CHN_PST_SR) fail($sformatf("DSE in %s", pst_name(dev)));
            dev = CHN_PST_DS;
          end
          CHN_CMD_DSX: begin
            if (dev != CHN_PST_DS) fail($sformatf("DSX in %s", pst_name(dev)));
            dev = CHN_PST_SR;
          end
          CHN_CMD_PREA: begin
            if (dev != CHN_PST_ACTIVE) fail($sformatf("PREA in %s", pst_name(dev)));
            tm_bank_open <= '0;
          end
          default: fail($sformatf("unexpected power command %0d", cmd));
        endcase
        if (!q_empty && (cmd == CHN_CMD_PDE || cmd == CHN_CMD_SRE || cmd == CHN_CMD_DSE)) begin
          fail("entry command with requests queued");
        end
        if ((ref_urgent || mr4_wake) && (cmd == CHN_CMD_PDE || cmd == CHN_CMD_SRE)) begin
          fail($sformatf("entry command %0d with an urgent refresh or MR4 read due", cmd));
        end
        if (dev_before == CHN_PST_ACTIVE && cmd == CHN_CMD_PDE && (ref_level > 0 || ref_near)) begin
          fail($sformatf("power-down entry with refresh due (debt %0d, near %0b)", ref_level,
                         ref_near));
        end
        if (dev_before == CHN_PST_ACTIVE && cmd == CHN_CMD_PDE && mr4_flight) begin
          fail("power-down entry with an MR4 read in flight");
        end
        if (ref_sr_block && cmd == CHN_CMD_SRE) fail("self-refresh entry with refresh owed");
        if (osc_due && dev_before == CHN_PST_ACTIVE && cmd == CHN_CMD_PDE) begin
          fail("power-down entry with an oscillator run due");
        end
        if (osc_open && dev_before == CHN_PST_ACTIVE && cmd == CHN_CMD_PDE) begin
          fail("power-down entry inside an oscillator run");
        end
        if ((upd_wake || upd_hold) && (cmd == CHN_CMD_PDE || cmd == CHN_CMD_SRE ||
                                       cmd == CHN_CMD_DSE)) begin
          fail($sformatf("entry command %0d with an update pending", cmd));
        end
        if (pull_due && dev_before == CHN_PST_ACTIVE && cmd == CHN_CMD_PDE) pull_pde++;
        last_cmd_cyc = cyc;
      end

      // The exit time counts as paid once the device is up and CASWS is ready in a cycle
      // without a power command
      if (pwr_cd[CHN_CD_V] || dev != CHN_PST_ACTIVE) begin
        exit_paid = 0;
      end else if (tm_cmd_ok[CHN_CMD_CASWS] || tm_cmd_ok[CHN_NUM_CMDS+CHN_CMD_CASWS]) begin
        exit_paid = 1;
      end

      // The scheduler side sees the hold and the clock enables
      if (init_done && dev == CHN_PST_RESET) dev = CHN_PST_ACTIVE;
      if (dev != CHN_PST_ACTIVE && dev != CHN_PST_RESET && !sw_own_power && !pwr_hold) begin
        fail($sformatf("scheduler released with the device in %s", pst_name(dev)));
      end
      if (dev != CHN_PST_ACTIVE && dev != CHN_PST_RESET) parked_cycles++;
      if (!sched_clk_en) gated_cycles++;
      if (shadow_clk_en != (sw_armed || !cfg_pwr[CHN_CW_CG_EN])) fail("shadow clock enable wrong");

      // PHY low-power responder
      if (dfi_lp_req && !dfi_lp_ack && lp_ack_mode) begin
        lp_cnt++;
        if (lp_cnt > 3 + (cyc % 5)) begin
          dfi_lp_ack <= 1'b1;
          lp_acked++;
          lp_cnt = 0;
        end
      end else if (!dfi_lp_req && dfi_lp_ack) begin
        lp_cnt++;
        if (lp_cnt > 2) begin
          dfi_lp_ack <= 1'b0;
          lp_cnt = 0;
        end
      end else begin
        lp_cnt = 0;
      end
      if (dfi_lp_req && (dev == CHN_PST_ACTIVE || dev == CHN_PST_RESET)) begin
        fail("low-power request with the device active");
      end
      if (dfi_lp_req && dfi_lp_wakeup != CHN_LP_WAKE_W'(dev))
        fail("wakeup code does not name the state");
    end
  end

  // Model the device state against the reported one, and let an update window open only
  // with the device up and its exit time paid
  always @(negedge clk) begin
    if (rst_n && init_done && pstate != 3'(dev)) begin
      fail($sformatf("pstate %s, expected %s", pst_name(pstate), pst_name(dev)));
    end
    if (rst_n && init_done && !sw_armed && pwr_awake &&
        (dev != CHN_PST_ACTIVE || !exit_paid || pwr_cd[CHN_CD_V])) begin
      fail($sformatf("device reported awake in %s before its exit time", pst_name(dev)));
    end
  end

  task automatic wait_state(input integer want, input integer limit, output integer took);
    took = -1;
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (dev == want) begin
        took = i + 1;
        return;
      end
    end
  endtask

  // Wait, between clock edges, for a cycle in which the power manager issues a command
  task automatic wait_cmd(input integer cmd, input integer limit, output integer took);
    took = -1;
    for (int i = 0; i < limit; i++) begin
      @(negedge clk);
      if (pwr_cd[CHN_CD_V] && pwr_cd[CHN_CD_CMD+:CHN_CMD_W] == cmd) begin
        took = i + 1;
        return;
      end
    end
  endtask

  task automatic hold_for(input integer n, input string what);
    integer start_dev;
    start_dev = dev;
    for (int i = 0; i < n; i++) begin
      @(posedge clk);
      if (dev != start_dev) begin
        fail($sformatf("%s: device left %s early", what, pst_name(start_dev)));
        return;
      end
    end
  endtask

  // Queue a request; the power manager ages it from the end of the empty queue
  task automatic queue_request(input integer count, input integer latcrit);
    @(negedge clk);
    q_empty = 1'b0;
    q_count = 8'(count);
    q_latcrit_pending = latcrit[0];
  endtask

  // Issue a command from the scheduler side at its next unheld cycle
  task automatic sched_issue(input logic [CHN_CMD_W-1:0] cmd, input logic [CHN_MA_W-1:0] ma,
                             input logic [CHN_TAG_W-1:0] tag, input integer limit,
                             output integer took);
    @(negedge clk);
    sch_next = '0;
    sch_next[CHN_CD_V] = 1'b1;
    sch_next[CHN_CD_CMD+:CHN_CMD_W] = cmd;
    sch_next[CHN_CD_MA+:CHN_MA_W] = ma;
    sch_next[CHN_CD_TAG+:CHN_TAG_W] = tag;
    took = -1;
    for (int i = 0; i < limit; i++) begin
      @(negedge clk);
      if (!sch_next[CHN_CD_V]) begin
        took = i + 1;
        return;
      end
    end
    sch_next = '0;
  endtask

  // Raise an update that waits for the device, and open its window once the device is awake
  task automatic update_from(input string what, input integer limit);
    integer took_up;
    @(negedge clk);
    upd_wake = 1'b1;
    took_up  = -1;
    for (int i = 0; i < limit; i++) begin
      @(negedge clk);
      if (pwr_awake) begin
        took_up = i + 1;
        break;
      end
    end
    if (took_up < 0) begin
      fail($sformatf("%s: device not awake for the update within %0d cycles", what, limit));
    end else begin
      $display("[%0d] %s: update window opens %0d cycles after its request, device %s", cyc, what,
               took_up, pst_name(dev));
      upd_hold = 1'b1;
      hold_for(30, what);
      @(negedge clk);
      upd_hold = 1'b0;
    end
    upd_wake = 1'b0;
  endtask

  task automatic drain_queue();
    @(negedge clk);
    q_empty = 1'b1;
    q_count = 8'd0;
    q_latcrit_pending = 1'b0;
  endtask

  integer took;
  integer t0;
  integer t_state;

  initial begin
    for (int i = 0; i < CHN_NUM_CMDS; i++) cmd_count[i] = 0;
    cfg_pwr[CHN_CW_PD_EN] = 1'b1;
    cfg_pwr[CHN_CW_SR_EN] = 1'b1;
    cfg_pwr[CHN_CW_SRPD_EN] = 1'b1;
    cfg_pwr[CHN_CW_DS_EN] = 1'b1;
    cfg_pwr[CHN_CW_CG_EN] = 1'b1;
    cfg_pwr[CHN_CW_PD_IDLE+:CHN_CW_PD_IDLE_W] = 16'(PD_IDLE);
    cfg_pwr[CHN_CW_SR_IDLE+:CHN_CW_IDLE_W] = 24'(SR_IDLE);
    cfg_pwr[CHN_CW_SRPD_IDLE+:CHN_CW_IDLE_W] = 24'(SRPD_IDLE);
    cfg_pwr[CHN_CW_DS_IDLE+:CHN_CW_IDLE_W] = 24'(DS_IDLE);
    cfg_pwr[CHN_CW_WAKE_AGE+:CHN_CW_WAKE_AGE_W] = 12'(WAKE_AGE);
    cfg_pwr[CHN_CW_WAKE_COUNT+:CHN_CW_WAKE_COUNT_W] = 4'(WAKE_COUNT);
    cfg_phy[CHN_CY_HS_TIMEOUT+:16] = 16'(HS_TIMEOUT);

    repeat (5) @(posedge clk);
    rst_n   = 1'b1;
    q_empty = 1'b0;
    q_count = 8'd1;
    repeat (20) @(posedge clk);
    if (pwr_hold || pwr_cd[CHN_CD_V]) fail("reset: activity before init_done");
    if (pstate != CHN_PST_RESET) fail("reset: pstate is not RESET before init_done");
    @(negedge clk);
    init_done = 1'b1;
    tm_bank_open = 16'h0011;
    repeat (50) @(posedge clk);
    if (dev != CHN_PST_ACTIVE) fail("init: device parked with requests queued");

    // Idle steps through every state in order, each timer from the entry of the state before
    $display("[%0d] idle: queue empties, banks open", cyc);
    drain_queue();
    t0 = cyc;
    wait_state(CHN_PST_PD, 200, took);
    if (took < 0) fail("idle: no power-down");
    else if (cyc - t0 < PD_IDLE) fail($sformatf("idle: power-down after %0d cycles", cyc - t0));
    else $display("[%0d] idle: power-down after %0d cycles", cyc, cyc - t0);
    t_state = cyc;
    wait_state(CHN_PST_SR, 1000, took);
    if (took < 0) fail("idle: no self-refresh");
    else if (cyc - t_state < SR_IDLE)
      fail($sformatf("idle: self-refresh %0d cycles after power-down", cyc - t_state));
    else
      $display(
          "[%0d] idle: self-refresh %0d cycles after power-down (PDX, PREA, SRE: %0d %0d %0d)",
          cyc,
          cyc - t_state,
          cmd_count[CHN_CMD_PDX],
          cmd_count[CHN_CMD_PREA],
          cmd_count[CHN_CMD_SRE]
      );
    if (cmd_count[CHN_CMD_PREA] != 1) fail("idle: banks not closed with one PREA before SRE");
    t_state = cyc;
    wait_state(CHN_PST_SRPD, 1000, took);
    if (took < 0) fail("idle: no self-refresh power-down");
    else if (cyc - t_state < SRPD_IDLE)
      fail($sformatf("idle: SR power-down %0d cycles after self-refresh", cyc - t_state));
    else $display("[%0d] idle: SR power-down %0d cycles after self-refresh", cyc, cyc - t_state);
    t_state = cyc;
    wait_state(CHN_PST_DS, 2000, took);
    if (took < 0) fail("idle: no deep sleep");
    else if (cyc - t_state < DS_IDLE)
      fail($sformatf("idle: deep sleep %0d cycles after SR power-down", cyc - t_state));
    else $display("[%0d] idle: deep sleep %0d cycles after SR power-down", cyc, cyc - t_state);
    repeat (20) @(posedge clk);
    if (!dfi_lp_req || !dfi_lp_ack) fail("idle: low-power handshake not held in deep sleep");
    if (lp_timeout) fail("idle: handshake timeout reported with a PHY that answers");

    // Wake hold: one request waits for its age bound
    $display("[%0d] wake hold: one request while in deep sleep", cyc);
    queue_request(1, 0);
    t0 = cmd_count[CHN_CMD_DSX];
    hold_for(WAKE_AGE - 2, "wake hold by age");
    // The release takes a cycle, the handshake's answer up to five and timing readiness the rest
    repeat (22) begin
      if (cmd_count[CHN_CMD_DSX] == t0) @(posedge clk);
    end
    if (cmd_count[CHN_CMD_DSX] == t0)
      fail($sformatf("wake hold: no DSX within %0d cycles of the request", WAKE_AGE + 20));
    else $display("[%0d] wake hold: DSX at the age bound", cyc);
    wait_state(CHN_PST_ACTIVE, 400, took);
    if (took < 0) fail("wake hold: device never woke");
    else
      $display(
          "[%0d] wake hold: active again (DSX %0d, SRX %0d)",
          cyc,
          cmd_count[CHN_CMD_DSX],
          cmd_count[CHN_CMD_SRX]
      );
    drain_queue();

    // Wake hold by count
    wait_state(CHN_PST_PD, 200, took);
    if (took < 0) fail("count: no power-down");
    queue_request(WAKE_COUNT - 1, 0);
    hold_for(20, "wake hold below the count");
    @(negedge clk);
    q_count = 8'(WAKE_COUNT);
    wait_state(CHN_PST_ACTIVE, 30, took);
    if (took < 0) fail("count: no wake at the request count");
    else $display("[%0d] wake hold: woke on the request count", cyc);
    drain_queue();

    // Latency-critical bypass
    wait_state(CHN_PST_PD, 200, took);
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 30, took);
    if (took < 0) fail("latcrit: no immediate wake");
    else $display("[%0d] latency-critical request woke the device in %0d cycles", cyc, took);
    drain_queue();

    // Refresh due wakes power-down
    wait_state(CHN_PST_PD, 200, took);
    @(negedge clk);
    ref_due = 1'b1;
    wait_state(CHN_PST_ACTIVE, 30, took);
    if (took < 0) fail("ref_due: no wake");
    else $display("[%0d] refresh due woke power-down", cyc);
    hold_for(30, "ref_due holds the device up");

    // A due refresh that waits for its timing keeps the device up with the scheduler clock off
    @(negedge clk);
    ref_wait = 1'b1;
    t0 = 0;
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      if (sched_clk_en) t0++;
      if (dev != CHN_PST_ACTIVE) fail("ref_wait: device left ACTIVE with a refresh due");
    end
    if (t0 != 0) fail($sformatf("ref_wait: scheduler clock on in %0d of 40 cycles", t0));
    else $display("[%0d] refresh waiting for its timing: device up, scheduler clock off", cyc);
    ref_wait = 1'b0;
    #0.1;
    if (!sched_clk_en) fail("ref_wait: scheduler clock still off once the refresh can issue");
    @(negedge clk);
    ref_due = 1'b0;

    // A refresh due while the device passes through ACTIVE on its way to self-refresh
    drain_queue();
    wait_state(CHN_PST_PD, 200, took);
    if (took < 0) fail("transit: no power-down");
    wait_state(CHN_PST_ACTIVE, SR_IDLE + 100, took);
    if (took < 0) begin
      fail("transit: no PDX on the way to self-refresh");
    end else begin
      @(negedge clk);
      ref_due = 1'b1;
      wait_state(CHN_PST_SR, 200, took);
      if (took < 0) fail("transit: a due refresh stopped the walk into self-refresh");
      else $display("[%0d] transit: self-refresh entered with a refresh due", cyc);
      @(negedge clk);
      ref_due = 1'b0;
    end
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 200, took);
    if (took < 0) fail("transit: no wake from self-refresh");
    drain_queue();

    // An urgent refresh stops the walk into self-refresh in the ACTIVE cycle after PDX, in which
    // SRE could otherwise issue
    wait_state(CHN_PST_PD, 200, took);
    if (took < 0) fail("urgent: no power-down");
    wait_cmd(CHN_CMD_PDX, SR_IDLE + 100, took);
    if (took < 0) begin
      fail("urgent: no PDX on the way to self-refresh");
    end else begin
      @(negedge clk);
      ref_due = 1'b1;
      ref_urgent = 1'b1;
      hold_for(100, "urgent refresh during the walk into self-refresh");
      if (pwr_hold) fail("urgent: scheduler still held with an urgent refresh");
      else $display("[%0d] urgent: the walk into self-refresh stopped, scheduler released", cyc);
      @(negedge clk);
      ref_due = 1'b0;
      ref_urgent = 1'b0;
      t_state = cyc;
      wait_state(CHN_PST_SR, SR_IDLE + PD_IDLE + 200, took);
      if (took < 0) fail("urgent: no self-refresh after the refresh was paid");
      else if (cyc - t_state < SR_IDLE)
        fail($sformatf("urgent: self-refresh %0d cycles after the refresh", cyc - t_state));
      else $display("[%0d] urgent: self-refresh %0d cycles after the refresh", cyc, cyc - t_state);
    end
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 200, took);
    if (took < 0) fail("urgent: no wake from self-refresh");
    drain_queue();

    // An urgent refresh wakes power-down
    wait_state(CHN_PST_PD, 200, took);
    @(negedge clk);
    ref_due = 1'b1;
    ref_urgent = 1'b1;
    wait_state(CHN_PST_ACTIVE, 30, took);
    if (took < 0) fail("urgent: no wake from power-down");
    hold_for(PD_IDLE + 30, "urgent refresh holds the device up");
    @(negedge clk);
    ref_due = 1'b0;
    ref_urgent = 1'b0;

    // Refresh still owed holds the walk into self-refresh in ACTIVE with the scheduler free,
    // and self-refresh follows once it is paid
    wait_state(CHN_PST_PD, 200, took);
    @(negedge clk);
    ref_sr_block = 1'b1;
    wait_cmd(CHN_CMD_PDX, SR_IDLE + 100, took);
    if (took < 0) begin
      fail("owed: no PDX on the way to self-refresh");
    end else begin
      repeat (4) @(posedge clk);
      hold_for(100, "refresh owed on the walk into self-refresh");
      if (pwr_hold) fail("owed: scheduler held while refresh is owed");
      else $display("[%0d] owed: the walk waits in ACTIVE with the scheduler free", cyc);
      @(negedge clk);
      ref_sr_block = 1'b0;
      wait_state(CHN_PST_SR, 50, took);
      if (took < 0) fail("owed: no self-refresh once the refresh was paid");
      else $display("[%0d] owed: self-refresh %0d cycles after the refresh was paid", cyc, took);
    end
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 200, took);
    if (took < 0) fail("owed: no wake from self-refresh");
    drain_queue();

    // A due MR4 read wakes self-refresh, which cannot absorb it
    wait_state(CHN_PST_SR, SR_IDLE + PD_IDLE + 200, took);
    if (took < 0) fail("MR4: no self-refresh");
    @(negedge clk);
    mr4_wake = 1'b1;
    wait_state(CHN_PST_ACTIVE, 60, took);
    if (took < 0) fail("MR4: a due read did not wake self-refresh");
    else $display("[%0d] MR4: a due read woke self-refresh in %0d cycles", cyc, took);
    hold_for(PD_IDLE + 30, "MR4 read due");
    @(negedge clk);
    mr4_wake = 1'b0;

    // A due MR4 read stops a walk into self-refresh
    wait_state(CHN_PST_PD, 200, took);
    wait_cmd(CHN_CMD_PDX, SR_IDLE + 100, took);
    if (took < 0) begin
      fail("MR4: no PDX on the way to self-refresh");
    end else begin
      @(negedge clk);
      mr4_wake = 1'b1;
      hold_for(60, "MR4 read due during the walk into self-refresh");
      @(negedge clk);
      mr4_wake = 1'b0;
    end

    // A due oscillator run wakes power-down, keeps the device out of it and enables the clock
    wait_state(CHN_PST_PD, 200, took);
    if (took < 0) fail("oscillator: no power-down");
    @(negedge clk);
    osc_due = 1'b1;
    wait_state(CHN_PST_ACTIVE, 30, took);
    if (took < 0) fail("oscillator: a due run did not wake power-down");
    else $display("[%0d] oscillator: a due run woke power-down in %0d cycles", cyc, took);
    hold_for(PD_IDLE + 50, "oscillator run due");
    if (!sched_clk_en) fail("oscillator: scheduler clock off with a run due");
    if (pwr_hold) fail("oscillator: scheduler held with a run due");
    @(negedge clk);
    osc_due = 1'b0;

    // A run that falls due once the walk into self-refresh has started waits for the next wake
    wait_state(CHN_PST_PD, 200, took);
    wait_cmd(CHN_CMD_PDX, SR_IDLE + 100, took);
    if (took < 0) begin
      fail("oscillator: no PDX on the way to self-refresh");
    end else begin
      @(negedge clk);
      osc_due = 1'b1;
      wait_state(CHN_PST_SR, 200, took);
      if (took < 0) fail("oscillator: a due run stopped the walk into self-refresh");
      else $display("[%0d] oscillator: self-refresh entered with a run due", cyc);
      @(negedge clk);
      osc_due = 1'b0;
    end
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 200, took);
    if (took < 0) fail("oscillator: no wake from self-refresh");
    drain_queue();

    // PHY that never acknowledges: the request times out and the state still changes
    @(negedge clk);
    lp_ack_mode = 0;
    wait_state(CHN_PST_PD, 200, took);
    repeat (100) @(posedge clk);
    if (dfi_lp_req) fail("lp timeout: request still raised after the timeout");
    if (!lp_timeout) fail("lp timeout: unanswered request not reported");
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 60, took);
    if (took < 0) fail("lp timeout: no wake");
    else $display("[%0d] unanswered low-power request timed out, wake still worked", cyc);
    drain_queue();
    @(negedge clk);
    lp_ack_mode = 1;
    wait_state(CHN_PST_PD, 200, took);
    repeat (40) @(posedge clk);
    if (lp_timeout) fail("lp timeout: report not cleared by an answered request");

    // Switch ownership wakes a deep-sleeping channel, then nothing is issued
    wait_state(CHN_PST_DS, 3000, took);
    if (took < 0) fail("own: no deep sleep");
    @(negedge clk);
    sw_own_power = 1'b1;
    wait_state(CHN_PST_ACTIVE, 200, took);
    if (took < 0) fail("own: parked channel not woken for the sequencer");
    else $display("[%0d] ownership: woke from deep sleep in %0d cycles", cyc, took);
    @(negedge clk);
    sw_armed = 1'b1;
    t0 = cmd_count[CHN_CMD_PDE] + cmd_count[CHN_CMD_SRE] + cmd_count[CHN_CMD_PDX] +
        cmd_count[CHN_CMD_SRX] + cmd_count[CHN_CMD_DSE] + cmd_count[CHN_CMD_DSX];
    repeat (1500) @(posedge clk);
    if (cmd_count[CHN_CMD_PDE] + cmd_count[CHN_CMD_SRE] + cmd_count[CHN_CMD_PDX] +
        cmd_count[CHN_CMD_SRX] + cmd_count[CHN_CMD_DSE] + cmd_count[CHN_CMD_DSX] != t0) begin
      fail("own: power command while the sequencer owns the state");
    end
    if (pwr_hold) fail("own: scheduler held while the sequencer owns the state");
    if (!sched_clk_en) fail("own: scheduler clock off during a switch");
    @(negedge clk);
    sw_armed = 1'b0;
    sw_own_power = 1'b0;

    // Update hold blocks commands
    wait_state(CHN_PST_PD, 200, took);
    @(negedge clk);
    upd_hold = 1'b1;
    queue_request(1, 1);
    hold_for(40, "update hold");
    @(negedge clk);
    upd_hold = 1'b0;
    wait_state(CHN_PST_ACTIVE, 40, took);
    if (took < 0) fail("upd_hold: no wake after the hold");
    drain_queue();

    // An update that meets a parked device waits for every exit, then opens with it up
    wait_state(CHN_PST_PD, 200, took);
    if (took < 0) fail("update: no power-down");
    update_from("update in PD", 100);
    wait_state(CHN_PST_SR, SR_IDLE + PD_IDLE + 300, took);
    if (took < 0) fail("update: no self-refresh");
    update_from("update in SR", 200);
    wait_state(CHN_PST_SRPD, SR_IDLE + SRPD_IDLE + PD_IDLE + 300, took);
    if (took < 0) fail("update: no SR power-down");
    update_from("update in SRPD", 200);
    wait_state(CHN_PST_DS, SR_IDLE + SRPD_IDLE + DS_IDLE + PD_IDLE + 300, took);
    if (took < 0) fail("update: no deep sleep");
    update_from("update in DS", 300);
    if (cmd_count[CHN_CMD_DSX] == 0) fail("update: no DSX");

    // An oscillator run keeps the device out of power-down from OSCSTART to the MRR of MR36
    wait_state(CHN_PST_PD, 200, took);
    if (took < 0) fail("osc run: no power-down");
    @(negedge clk);
    osc_due = 1'b1;
    wait_state(CHN_PST_ACTIVE, 30, took);
    if (took < 0) fail("osc run: a due run did not wake power-down");
    sched_issue(CHN_CMD_OSCSTART, 8'd0, CHN_MRR_DST_OSC, 100, took);
    if (took < 0) fail("osc run: OSCSTART not issued");
    osc_due = 1'b0;
    hold_for(PD_IDLE + 60, "oscillator run");
    @(negedge clk);
    osc_due = 1'b1;
    sched_issue(CHN_CMD_MRR, CHN_MR_OSC_LSB, CHN_MRR_DST_OSC, 100, took);
    if (took < 0) fail("osc run: MRR of MR35 not issued");
    hold_for(PD_IDLE + 10, "oscillator run between its reads");
    sched_issue(CHN_CMD_MRR, CHN_MR_OSC_MSB, CHN_MRR_DST_OSC, 100, took);
    if (took < 0) fail("osc run: MRR of MR36 not issued");
    osc_due = 1'b0;
    t0 = cyc;
    wait_state(CHN_PST_PD, PD_IDLE + 60, took);
    if (took < 0) fail("osc run: no power-down after the MRR of MR36");
    else $display("[%0d] osc run: power-down %0d cycles after the MRR of MR36", cyc, cyc - t0);

    // Disabled states are skipped
    @(negedge clk);
    cfg_pwr[CHN_CW_SR_EN] = 1'b0;
    cfg_pwr[CHN_CW_SRPD_EN] = 1'b0;
    cfg_pwr[CHN_CW_DS_EN] = 1'b0;
    t0 = cmd_count[CHN_CMD_SRE];
    repeat (1500) @(posedge clk);
    if (dev != CHN_PST_PD) fail("enables: device not left in power-down");
    if (cmd_count[CHN_CMD_SRE] != t0) fail("enables: self-refresh entered while disabled");

    // Without power-down and SR power-down, self-refresh follows the idle start and deep sleep
    // follows self-refresh
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 60, took);
    if (took < 0) fail("skip: no wake from power-down");
    @(negedge clk);
    cfg_pwr[CHN_CW_PD_EN] = 1'b0;
    cfg_pwr[CHN_CW_SR_EN] = 1'b1;
    cfg_pwr[CHN_CW_DS_EN] = 1'b1;
    t0 = cmd_count[CHN_CMD_PDE];
    drain_queue();
    t_state = cyc;
    wait_state(CHN_PST_SR, 1000, took);
    if (took < 0) fail("skip: no self-refresh without power-down");
    else if (cyc - t_state < SR_IDLE)
      fail($sformatf("skip: self-refresh after %0d idle cycles", cyc - t_state));
    else
      $display("[%0d] skip: self-refresh after %0d idle cycles, no power-down", cyc, cyc - t_state);
    t_state = cyc;
    wait_state(CHN_PST_DS, 2000, took);
    if (took < 0) fail("skip: no deep sleep without SR power-down");
    else if (cyc - t_state < DS_IDLE)
      fail($sformatf("skip: deep sleep %0d cycles after self-refresh", cyc - t_state));
    else $display("[%0d] skip: deep sleep %0d cycles after self-refresh", cyc, cyc - t_state);
    if (cmd_count[CHN_CMD_PDE] != t0) fail("skip: PDE issued while power-down and SRPD are off");

    // Refresh pulled in while the device counts toward self-refresh from ACTIVE, more often
    // than the idle time, neither restarts the count nor stops the entry
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 400, took);
    if (took < 0) fail("pull-in: no wake from deep sleep");
    @(negedge clk);
    cfg_pwr[CHN_CW_DS_EN] = 1'b0;
    pull_period = SR_IDLE / 3;
    drain_queue();
    t_state = cyc;
    wait_state(CHN_PST_SR, 4 * SR_IDLE, took);
    if (took < 0) fail("pull-in: no self-refresh with a pull-in every third of the idle time");
    else if (cyc - t_state < SR_IDLE)
      fail($sformatf("pull-in: self-refresh after %0d idle cycles", cyc - t_state));
    else
      $display("[%0d] pull-in: self-refresh after %0d idle cycles, pull-ins every %0d", cyc,
               cyc - t_state, pull_period);

    // With power-down on and pull-ins more often than PWR_PD_IDLE, power-down follows the idle
    // time all the same, cutting a pull-in short
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 200, took);
    if (took < 0) fail("pull-in: no wake from self-refresh");
    @(negedge clk);
    cfg_pwr[CHN_CW_PD_EN] = 1'b1;
    pull_period = PD_IDLE / 2;
    pull_pde = 0;
    for (int round = 0; round < 4; round++) begin
      if (round > 0) begin
        queue_request(1, 1);
        wait_state(CHN_PST_ACTIVE, 200, took);
        if (took < 0) fail("pull-in: no wake from power-down");
      end
      // Move the end of the traffic against the pull-ins, so that one entry meets a pull-in
      repeat (3 * round) @(posedge clk);
      drain_queue();
      t_state = cyc;
      wait_state(CHN_PST_PD, 4 * SR_IDLE, took);
      if (took < 0) begin
        fail($sformatf("pull-in: no power-down with a pull-in every %0d cycles", pull_period));
      end else if (cyc - t_state < PD_IDLE || cyc - t_state > PD_IDLE + 12) begin
        fail($sformatf("pull-in: power-down %0d idle cycles after the queue emptied, expected %0d",
                       cyc - t_state, PD_IDLE));
      end else begin
        $display("[%0d] pull-in: power-down after %0d idle cycles, pull-ins every %0d", cyc,
                 cyc - t_state, pull_period);
      end
    end
    if (pull_pde == 0) fail("pull-in: no power-down entry cut a pull-in short");
    @(negedge clk);
    pull_period = 0;

    // A refresh job at a debt above zero, or a near refresh, is due and holds power-down off
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 200, took);
    if (took < 0) fail("due job: no wake from power-down");
    @(negedge clk);
    ref_due = 1'b1;
    ref_busy = 1'b1;
    ref_level = 1;
    drain_queue();
    hold_for(3 * PD_IDLE, "refresh job at a debt above zero");
    @(negedge clk);
    ref_level = 0;
    ref_near = 1'b1;
    hold_for(3 * PD_IDLE, "near refresh job");
    @(negedge clk);
    ref_due = 1'b0;
    ref_busy = 1'b0;
    ref_near = 1'b0;
    t_state = cyc;
    wait_state(CHN_PST_PD, 4 * PD_IDLE, took);
    if (took < 0) fail("due job: no power-down once the refresh was paid");
    else if (cyc - t_state < PD_IDLE)
      fail($sformatf("due job: power-down %0d cycles after the refresh", cyc - t_state));
    else $display("[%0d] due job: power-down %0d cycles after the refresh", cyc, cyc - t_state);

    // An MR4 read in flight holds power-down off until its code applies, without restarting the
    // idle time
    queue_request(1, 1);
    wait_state(CHN_PST_ACTIVE, 200, took);
    if (took < 0) fail("MR4 flight: no wake from power-down");
    drain_queue();
    mr4_flight = 1'b1;
    hold_for(3 * PD_IDLE, "MR4 read in flight");
    @(negedge clk);
    mr4_flight = 1'b0;
    t_state = cyc;
    wait_state(CHN_PST_PD, 4 * PD_IDLE, took);
    if (took < 0) fail("MR4 flight: no power-down once the code applied");
    else if (cyc - t_state > 8)
      fail($sformatf("MR4 flight: power-down %0d cycles after the code applied", cyc - t_state));
    else $display("[%0d] MR4 flight: power-down %0d cycles after the code applied", cyc,
                  cyc - t_state);

    $display("parked %0d cycles, scheduler clock off %0d cycles of %0d", parked_cycles,
             gated_cycles, cyc);
    if (errors == 0) begin
      $display("PASS tb_power");
    end else begin
      $display("FAIL tb_power: %0d errors", errors);
      $fatal(1, "tb_power failed");
    end
    $finish;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $display("FAIL tb_power: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
