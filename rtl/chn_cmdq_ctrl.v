// Queue roles and clock gating

module chn_cmdq_ctrl #(
    parameter integer NUM_PORTS = 6
) (
    clk,
    rst_n,
    sched_clk_en,
    shadow_clk_en,
    sw_armed,
    sw_swap,
    rd_req_valid,
    wr_req_valid,
    pwr_hold,
    seq_req_valid,
    ref_req_valid,
    ref_wait,
    osc_req_valid,
    iss_busy,
    copy_nonempty,
    copy_settling,
    active_sel,
    active_nonempty,
    adm_copy,
    sched_en,
    copy_en,
    copy_clk,
    sched_clk,
    s1_fresh
);

  input wire clk;
  input wire rst_n;
  input wire sched_clk_en;
  input wire shadow_clk_en;
  input wire sw_armed;
  input wire sw_swap;
  input wire [NUM_PORTS-1:0] rd_req_valid;
  input wire [NUM_PORTS-1:0] wr_req_valid;
  input wire pwr_hold;
  input wire seq_req_valid;
  input wire ref_req_valid;
  input wire ref_wait;
  input wire osc_req_valid;
  input wire iss_busy;
  input wire [1:0] copy_nonempty;
  input wire [1:0] copy_settling;
  output wire active_sel;
  output wire active_nonempty;
  output wire adm_copy;
  output wire sched_en;
  output wire [1:0] copy_en;
  output wire [1:0] copy_clk;
  output wire sched_clk;
  output wire s1_fresh;

  genvar c;

  // Queue roles
  reg active_sel_q;
  assign adm_copy = (sw_armed | sw_swap) ? ~active_sel_q : active_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_sel_q <= 1'b0;
    end else if (sw_swap) begin
      active_sel_q <= ~active_sel_q;
    end
  end

  assign active_sel = active_sel_q;
  assign active_nonempty = copy_nonempty[active_sel_q];

  // Clock gating. Each copy's entries run on their own gate (sched_clk_en while active,
  // shadow_clk_en while shadow), kept on while the copy holds entries so that ages, tags and
  // links stay current. Stage 1 and stage 2 run on the scheduler gate, kept on while the
  // active copy holds entries or a maintenance request waits, other than a refresh request
  // that its timing holds back. Admission, the role and the write-row release state run on
  // the free clock.
  wire gate_test_en = 1'b0;
  wire adm_pending = (|rd_req_valid) | (|wr_req_valid);

  // A parked channel under the wake hold keeps admitting into its active copy, so that the
  // hold sees queue count and age, while stage 1 and stage 2 stay off until the wake.
  // The scheduler clock stays on while the issue register holds a command, which it would
  // otherwise present again in every gated cycle
  assign sched_en = sched_clk_en | (active_nonempty & ~pwr_hold) | seq_req_valid |
      (ref_req_valid & ~ref_wait) | osc_req_valid | iss_busy;
  wire active_role_en = sched_clk_en | adm_pending;
  wire [1:0] copy_role_en = active_sel_q ? {active_role_en, shadow_clk_en} :
      {shadow_clk_en, active_role_en};
  assign copy_en = copy_role_en | copy_nonempty | copy_settling;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_copy_gate
      chn_clock_gate u_gate (
          .clk(clk),
          .en(copy_en[c]),
          .test_en(gate_test_en),
          .gclk(copy_clk[c])
      );
    end
  endgenerate

  chn_clock_gate u_sched_gate (
      .clk(clk),
      .en(sched_en),
      .test_en(gate_test_en),
      .gclk(sched_clk)
  );

  // Stage-1 results are void for two cycles after a gated cycle or a swap. The flag is
  // registered from the cycle before, because it gates the whole global pick.
  reg sched_en_q;
  reg swap_q;
  reg s1_fresh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_en_q <= 1'b0;
      swap_q <= 1'b0;
      s1_fresh_q <= 1'b0;
    end else begin
      sched_en_q <= sched_en;
      swap_q <= sw_swap;
      s1_fresh_q <= sched_en & sched_en_q & ~sw_swap & ~swap_q;
    end
  end

  assign s1_fresh = s1_fresh_q;

endmodule
