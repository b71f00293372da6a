// Layout harness of the timing engine

module chn_pnr_timing #(
    parameter integer NUM_BANKS = 16,
    parameter integer BANK_STEP = 1
) (
    clk,
    rst_n,
    cur_rate,
    tset_wr_en,
    tset_wr_idx,
    tset_wr_data,
    sw_swap,
    cfg_pwr,
    iss_cd,
    tm_act_ok,
    tm_rd_ok,
    tm_wr_ok,
    tm_pre_ok,
    tm_refpb_ok,
    tm_rfm_ok,
    tm_cmd_ok,
    tm_bank_open,
    tm_bank_row,
    tm_phase_mask,
    tm_wck_on,
    tm_wck_synced,
    tm_bus_idle,
    tm_data_slots,
    tm_rd_lat,
    tm_wr_lat,
    banks_closed
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NB = NUM_BANKS;

  input wire clk;
  input wire rst_n;
  input wire [CHN_RATE_W-1:0] cur_rate;
  input wire tset_wr_en;
  input wire [CHN_TP_IDX_W-1:0] tset_wr_idx;
  input wire [CHN_TP_W-1:0] tset_wr_data;
  input wire sw_swap;
  input wire [CHN_CW_W-1:0] cfg_pwr;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  output wire [2*NB-1:0] tm_act_ok;
  output wire [2*NB-1:0] tm_rd_ok;
  output wire [2*NB-1:0] tm_wr_ok;
  output wire [2*NB-1:0] tm_pre_ok;
  output wire [2*NB-1:0] tm_refpb_ok;
  output wire [2*NB-1:0] tm_rfm_ok;
  output wire [2*CHN_NUM_CMDS-1:0] tm_cmd_ok;
  output wire [NB-1:0] tm_bank_open;
  output wire [NB*CHN_ROW_W-1:0] tm_bank_row;
  output wire [1:0] tm_phase_mask;
  output wire tm_wck_on;
  output wire tm_wck_synced;
  output wire tm_bus_idle;
  output wire [1:0] tm_data_slots;
  output wire [CHN_TP_W-1:0] tm_rd_lat;
  output wire [CHN_TP_W-1:0] tm_wr_lat;
  output wire banks_closed;

  // This register stands for the scheduler's issue register, which the power manager's registered
  // command joins in phase 0, so that the held command's paths start at a register here as they
  // do in the channel
  reg [2*CHN_CD_W-1:0] iss_cd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_cd_q <= {2 * CHN_CD_W{1'b0}};
    end else begin
      iss_cd_q <= iss_cd;
    end
  end

  // Timing engine
  chn_timing #(
      .NUM_BANKS(NB),
      .BANK_STEP(BANK_STEP)
  ) u_timing (
      .clk(clk),
      .rst_n(rst_n),
      .cur_rate(cur_rate),
      .tset_wr_en(tset_wr_en),
      .tset_wr_idx(tset_wr_idx),
      .tset_wr_data(tset_wr_data),
      .sw_swap(sw_swap),
      .cfg_pwr(cfg_pwr),
      .iss_cd(iss_cd_q),
      .tm_act_ok(tm_act_ok),
      .tm_rd_ok(tm_rd_ok),
      .tm_wr_ok(tm_wr_ok),
      .tm_pre_ok(tm_pre_ok),
      .tm_refpb_ok(tm_refpb_ok),
      .tm_rfm_ok(tm_rfm_ok),
      .tm_cmd_ok(tm_cmd_ok),
      .tm_bank_open(tm_bank_open),
      .tm_bank_row(tm_bank_row),
      .tm_phase_mask(tm_phase_mask),
      .tm_wck_on(tm_wck_on),
      .tm_wck_synced(tm_wck_synced),
      .tm_bus_idle(tm_bus_idle),
      .tm_data_slots(tm_data_slots),
      .tm_rd_lat(tm_rd_lat),
      .tm_wr_lat(tm_wr_lat),
      .banks_closed(banks_closed)
  );

endmodule
