// Switch drain refresh margin checker

module chn_switch_margin_chk #(
    parameter integer NUM_CH = 2
) (
    clk,
    rst_n,
    cfg_ref,
    sw_armed,
    prof_loading,
    prof_sel,
    tset_wr_en,
    tset_wr_idx,
    tset_wr_data,
    seq_cmd_valid,
    seq_cmd_cd,
    seq_cmd_ready,
    ch_ref_level
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  localparam integer NC = NUM_CH;
  localparam integer EXIT_SLACK = 16;

  input wire clk;
  input wire rst_n;
  input wire [CHN_CR_W-1:0] cfg_ref;
  input wire sw_armed;
  input wire prof_loading;
  input wire [1:0] prof_sel;
  input wire tset_wr_en;
  input wire [CHN_TP_IDX_W-1:0] tset_wr_idx;
  input wire [CHN_TP_W-1:0] tset_wr_data;
  input wire [NC-1:0] seq_cmd_valid;
  input wire [NC*CHN_CD_W-1:0] seq_cmd_cd;
  input wire [NC-1:0] seq_cmd_ready;
  input wire [NC*CHN_REF_LEVEL_W-1:0] ch_ref_level;

  // Controller cycles of a CK count at a rate: two CK a cycle at 6400, one at 3200, a half at 1600
  function automatic integer cycles(input integer ck, input integer rate);
    case (rate)
      0: cycles = (ck + 1) / 2;
      1: cycles = ck;
      default: cycles = 2 * ck;
    endcase
  endfunction

  // Capture the exit times of the set point being loaded
  integer load_rate = 0;
  integer xsr_ck = 0;
  integer zqlat_ck = 0;
  integer checked = 0;
  integer errors = 0;

  always @(posedge clk) begin
    if (rst_n && tset_wr_en) begin
      if (tset_wr_idx == CHN_TP_IDX_W'(CHN_TP_TXSR)) xsr_ck = tset_wr_data;
      if (tset_wr_idx == CHN_TP_IDX_W'(CHN_TP_TZQLAT)) zqlat_ck = tset_wr_data;
    end
    if (rst_n && prof_loading) load_rate = prof_sel;
  end

  // A REFAB of the drain is due only while the debt leaves no room for the refresh intervals
  // that can pass from self-refresh exit to the first refresh after the swap, at the shortest
  // spacing that MR4_EN allows, at least one. The room is rounded up, which checks the drain at
  // the lower of the two debts that a rounding of the count could give.
  always @(posedge clk) begin
    integer spacing;
    integer window;
    integer room;
    integer limit;
    integer debt;
    if (rst_n && sw_armed && cfg_ref[CHN_CR_ENABLE]) begin
      spacing = cfg_ref[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W];
      if (cfg_ref[CHN_CR_MR4_EN]) spacing = spacing / 4;
      limit = cfg_ref[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W];
      window = cycles(xsr_ck, load_rate) + cycles(zqlat_ck, load_rate) + EXIT_SLACK;
      room = (spacing == 0) ? 1 : (window + spacing - 1) / spacing;
      if (room < 1) room = 1;
      for (int c = 0; c < NC; c++) begin
        logic [CHN_CD_W-1:0] cd;
        cd   = seq_cmd_cd[c*CHN_CD_W+:CHN_CD_W];
        // Count a debt at or below zero as zero, as the status does
        debt = $signed(ch_ref_level[c*CHN_REF_LEVEL_W+:CHN_REF_LEVEL_W]);
        if (debt < 0) debt = 0;
        if (seq_cmd_valid[c] && seq_cmd_ready[c] &&
            (cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_REFAB)) begin
          checked = checked + 1;
          $display("chn_switch_margin_chk: ch%0d drain REFAB at debt %0d, limit %0d, room %0d", c,
                   debt, limit, room);
          if (debt + room <= limit) begin
            errors = errors + 1;
            $display("FAIL chn_switch_margin_chk: ch%0d REFAB in a switch drain at debt %0d, %s",
                     c, debt, $sformatf("which leaves room for %0d intervals under limit %0d",
                                        room, limit));
            $error("chn_switch_margin_chk: REFAB in a switch drain with room under the limit");
          end
        end
      end
    end
  end

  final
    $display("chn_switch_margin_chk: %0d drain REFABs checked, %0d errors", checked, errors);

endmodule

bind chn_switch chn_switch_margin_chk #(
    .NUM_CH(NUM_CH)
) u_switch_margin_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_ref(cfg_ref),
    .sw_armed(sw_armed),
    .prof_loading(prof_loading),
    .prof_sel(prof_sel),
    .tset_wr_en(tset_wr_en),
    .tset_wr_idx(tset_wr_idx),
    .tset_wr_data(tset_wr_data),
    .seq_cmd_valid(seq_cmd_valid),
    .seq_cmd_cd(seq_cmd_cd),
    .seq_cmd_ready(seq_cmd_ready),
    .ch_ref_level(ch_ref_level)
);
