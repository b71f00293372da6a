// Line address map

module chn_addr_map #(
    parameter integer NUM_CH = 2
) (
    cfg_map,
    line_addr,
    ch,
    bank,
    row,
    col
);

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  input wire [CHN_CM_CAPACITY-1:0] cfg_map;
  input wire [CHN_LADDR_W-1:0] line_addr;
  output wire ch;
  output wire [CHN_BANK_W-1:0] bank;
  output wire [CHN_ROW_W-1:0] row;
  output wire [CHN_COL_W-1:0] col;

  wire [CHN_LADDR_W-1:0] ch_mask = cfg_map[CHN_CM_CH_MASK+:CHN_LADDR_W];
  wire [CHN_LADDR_W-1:0] bg0_mask = cfg_map[CHN_CM_BG0_MASK+:CHN_LADDR_W];
  wire [CHN_LADDR_W-1:0] bg1_mask = cfg_map[CHN_CM_BG1_MASK+:CHN_LADDR_W];
  wire [CHN_LADDR_W-1:0] ba0_mask = cfg_map[CHN_CM_BA0_MASK+:CHN_LADDR_W];
  wire [CHN_LADDR_W-1:0] ba1_mask = cfg_map[CHN_CM_BA1_MASK+:CHN_LADDR_W];
  wire [4:0] col_lsb = cfg_map[CHN_CM_COL_LSB+:5];
  wire [4:0] row_lsb = cfg_map[CHN_CM_ROW_LSB+:5];

  // Only the low bits of each shifted address form the field
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHN_LADDR_W-1:0] col_shift = line_addr >> col_lsb;
  wire [CHN_LADDR_W-1:0] row_shift = line_addr >> row_lsb;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hash each bank and channel bit
  assign ch = (NUM_CH > 1) ? ^(line_addr & ch_mask) : 1'b0;
  assign bank = {
    ^(line_addr & bg1_mask),
    ^(line_addr & bg0_mask),
    ^(line_addr & ba1_mask),
    ^(line_addr & ba0_mask)
  };

  // Extract row and column
  assign col = col_shift[CHN_COL_W-1:0];
  assign row = row_shift[CHN_ROW_W-1:0];

endmodule
