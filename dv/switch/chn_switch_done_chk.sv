// Switch request and completion checker

module chn_switch_done_chk (
    clk,
    rst_n,
    ctl_sw_req,
    gov_req,
    init_done,
    sw_busy,
    sw_done,
    sw_pending
);

  input wire clk;
  input wire rst_n;
  input wire ctl_sw_req;
  input wire gov_req;
  input wire init_done;
  input wire sw_busy;
  input wire sw_done;
  input wire sw_pending;

  // Model the held request
  reg held = 1'b0;
  reg busy_prev = 1'b0;
  integer completions = 0;
  integer errors = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      busy_prev <= 1'b0;
    end else begin
      busy_prev <= sw_busy;

      // Check each switch start and each completion at once against a held request
      if (sw_busy && !busy_prev && !held) begin
        errors = errors + 1;
        $display("FAIL chn_switch_done_chk: switch started with no request held");
        $error("chn_switch_done_chk: switch started with no request held");
      end
      if (sw_done) begin
        completions = completions + 1;
        if (!busy_prev && !held) begin
          errors = errors + 1;
          $display("FAIL chn_switch_done_chk: completion %0d with no request held", completions);
          $error("chn_switch_done_chk: completion with no request held");
        end
      end

      // Check that PENDING shows only a held request once initialization is over, because
      // before that it also shows an initialization waiting for its profiles
      if (init_done && sw_pending && !held && !(sw_busy && !busy_prev)) begin
        errors = errors + 1;
        if (errors < 5) begin
          $display("FAIL chn_switch_done_chk: PENDING set with no request held");
          $error("chn_switch_done_chk: PENDING set with no request held");
        end
      end

      // Take or keep the request
      if (ctl_sw_req || gov_req) begin
        held <= 1'b1;
      end else if ((sw_busy && !busy_prev) || (sw_done && !busy_prev)) begin
        held <= 1'b0;
      end
    end
  end

  final $display("chn_switch_done_chk: %0d completions checked, %0d errors", completions, errors);

endmodule

bind chn_switch chn_switch_done_chk u_switch_done_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctl_sw_req(ctl_sw_req),
    .gov_req(gov_req),
    .init_done(init_done),
    .sw_busy(sw_busy),
    .sw_done(sw_done),
    .sw_pending(sw_pending)
);
