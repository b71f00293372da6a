// Frequency switch times and handshake watch

module chn_switch_times #(
    parameter integer NUM_CH = 2
) (
    clk,
    rst_n,
    load_en,
    load_idx,
    load_data,
    swap,
    rate,
    target,
    zqcal_wait,
    fc_wait,
    xsr_wait,
    zqlat_wait,
    exit_window,
    rfcab_cycles,
    rfcpb_cycles,
    rfcab_late,
    rfcpb_late,
    hs_limit,
    hs_wait,
    hs_start,
    dfi_init_complete,
    hs_done,
    hs_timeout
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NC = NUM_CH;
  localparam integer CYC_W = CHN_TP_W + 2;

  input wire clk;
  input wire rst_n;
  input wire load_en;
  input wire [CHN_TP_IDX_W-1:0] load_idx;
  input wire [CHN_TP_W-1:0] load_data;
  input wire swap;
  input wire [CHN_RATE_W-1:0] rate;
  input wire [CHN_RATE_W-1:0] target;
  output wire [CYC_W-1:0] zqcal_wait;
  output wire [CYC_W-1:0] fc_wait;
  output wire [CYC_W-1:0] xsr_wait;
  output wire [CYC_W-1:0] zqlat_wait;
  output wire [CYC_W-1:0] exit_window;
  output wire [CYC_W-1:0] rfcab_cycles;
  output wire [CYC_W-1:0] rfcpb_cycles;
  output wire rfcab_late;
  output wire rfcpb_late;
  input wire [15:0] hs_limit;
  input wire hs_wait;
  input wire hs_start;
  input wire [NC-1:0] dfi_init_complete;
  output wire [NC-1:0] hs_done;
  output wire hs_timeout;

  // Convert a CK count of a rate into controller cycles
  function automatic [CYC_W-1:0] ck_to_cycles;
    input [CHN_TP_W-1:0] ck;
    input [CHN_RATE_W-1:0] rate_code;
    begin
      case (rate_code)
        CHN_RATE_6400: ck_to_cycles = ({2'b00, ck} + 1'b1) >> 1;
        CHN_RATE_3200: ck_to_cycles = {2'b00, ck};
        default: ck_to_cycles = {1'b0, ck, 1'b0};
      endcase
    end
  endfunction

  // Cycles to load into the wait counter so that the next command issues exactly a CK count after
  // the one just issued. The slack is the pipeline from the load to that command, and one cycle
  // more is kept at 6400, where the command just issued may sit on phase 1.
  function automatic [CYC_W-1:0] wait_load;
    input [CHN_TP_W-1:0] ck;
    input [CHN_RATE_W-1:0] rate_code;
    input phase_margin;
    input [2:0] slack;
    reg [CYC_W-1:0] full;
    begin
      full = ck_to_cycles(ck, rate_code) + {{(CYC_W - 1) {1'b0}}, phase_margin};
      wait_load = (full > {{(CYC_W - 3) {1'b0}}, slack}) ? full - {{(CYC_W - 3) {1'b0}}, slack} :
          {CYC_W{1'b0}};
    end
  endfunction

  // Captured timing parameters of the profile being loaded
  reg [CHN_TP_W-1:0] tp_xsr_q;
  reg [CHN_TP_W-1:0] tp_zqlat_q;
  reg [CHN_TP_W-1:0] tp_fc_q;
  reg [CHN_TP_W-1:0] tp_zqcal_q;

  // Refresh times of the profile being loaded and of the active set
  reg [CHN_TP_W-1:0] tp_rfcab_q;
  reg [CHN_TP_W-1:0] tp_rfcpb_q;
  reg [CHN_TP_W-1:0] act_rfcab_q;
  reg [CHN_TP_W-1:0] act_rfcpb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_xsr_q <= {CHN_TP_W{1'b0}};
      tp_zqlat_q <= {CHN_TP_W{1'b0}};
      tp_fc_q <= {CHN_TP_W{1'b0}};
      tp_zqcal_q <= {CHN_TP_W{1'b0}};
      tp_rfcab_q <= {CHN_TP_W{1'b0}};
      tp_rfcpb_q <= {CHN_TP_W{1'b0}};
      act_rfcab_q <= {CHN_TP_W{1'b0}};
      act_rfcpb_q <= {CHN_TP_W{1'b0}};
    end else begin
      // Take the parameters the sequence needs as they are copied
      if (load_en) begin
        case (load_idx)
          CHN_TP_TXSR[CHN_TP_IDX_W-1:0]: tp_xsr_q <= load_data;
          CHN_TP_TZQLAT[CHN_TP_IDX_W-1:0]: tp_zqlat_q <= load_data;
          CHN_TP_TFC[CHN_TP_IDX_W-1:0]: tp_fc_q <= load_data;
          CHN_TP_TZQCAL[CHN_TP_IDX_W-1:0]: tp_zqcal_q <= load_data;
          CHN_TP_TRFCAB[CHN_TP_IDX_W-1:0]: tp_rfcab_q <= load_data;
          CHN_TP_TRFCPB[CHN_TP_IDX_W-1:0]: tp_rfcpb_q <= load_data;
          default: ;
        endcase
      end

      // Follow the timing set into operation
      if (swap) begin
        act_rfcab_q <= tp_rfcab_q;
        act_rfcpb_q <= tp_rfcpb_q;
      end
    end
  end

  // A command issued at 6400 may sit on phase 1, so a wait that starts there keeps one cycle
  // more. Only the FSP-OP write can, because SRX and ZQLATCH still take the phase mask of the
  // old rate, which is phase 0 alone when the target is 6400.
  wire fast_margin = (rate == CHN_RATE_6400);

  // Waits of the sequence
  assign zqcal_wait = ck_to_cycles(tp_zqcal_q, rate);
  assign fc_wait = wait_load(tp_fc_q, target, fast_margin, 3'd1);
  assign xsr_wait = wait_load(tp_xsr_q, target, 1'b0, 3'd2);

  // End tZQLAT two cycles early. The timing engine blocks every command in the two cycles after
  // the rate changes, and stage 1 refills from the new active copy in the same two cycles, so
  // the first command after the swap still comes no earlier than tZQLAT allows.
  assign zqlat_wait = wait_load(tp_zqlat_q, target, 1'b0, 3'd5);

  // Self-refresh exit to the first refresh after the swap at the target rate. The slack covers
  // the command slots of the exit steps and the refresh manager's restart after the swap.
  localparam [CYC_W-1:0] EXIT_SLACK = 16;
  assign exit_window = ck_to_cycles(
      tp_xsr_q, target
  ) + ck_to_cycles(
      tp_zqlat_q, target
  ) + EXIT_SLACK;

  // Refresh times of the active set
  assign rfcab_cycles = ck_to_cycles(act_rfcab_q, rate);
  assign rfcpb_cycles = ck_to_cycles(act_rfcpb_q, rate);

  // A refresh issued on phase 1 at 6400 ends one cycle later where its tRFC is an even CK count
  assign rfcab_late = (rate == CHN_RATE_6400) & ~act_rfcab_q[0];
  assign rfcpb_late = (rate == CHN_RATE_6400) & ~act_rfcpb_q[0];

  // Record each channel's handshake progress, which ends once complete has been low and rises
  // again
  reg [NC-1:0] hs_low_q;
  reg [15:0] hs_timer_q;
  reg hs_timeout_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_low_q <= {NC{1'b0}};
    end else if (!hs_wait || !hs_start) begin
      hs_low_q <= {NC{1'b0}};
    end else begin
      hs_low_q <= hs_low_q | ~dfi_init_complete;
    end
  end

  // Flag a PHY handshake that does not answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_timer_q   <= 16'd0;
      hs_timeout_q <= 1'b0;
    end else begin
      if (!hs_wait) begin
        hs_timer_q   <= 16'd0;
        hs_timeout_q <= 1'b0;
      end else if (hs_timer_q != 16'hFFFF) begin
        hs_timer_q <= hs_timer_q + 1'b1;
      end
      if (hs_wait && hs_limit != 16'd0 && hs_timer_q >= hs_limit) begin
        hs_timeout_q <= 1'b1;
      end
    end
  end

  assign hs_done = hs_low_q & dfi_init_complete;
  assign hs_timeout = hs_timeout_q;

endmodule
