// Bank-state tag update

module chn_queue_tag (
    open_in,
    hit_in,
    bank,
    row,
    iss_cd,
    open_out,
    hit_out
);

  `include "chn_defs.vh"

  input wire open_in;
  input wire hit_in;
  input wire [CHN_BANK_W-1:0] bank;
  input wire [CHN_ROW_W-1:0] row;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  output reg open_out;
  output reg hit_out;

  integer p;
  reg [CHN_CD_W-1:0] cd;
  reg [CHN_CMD_W-1:0] cmd;
  reg same_bank;

  // Apply the commands of this cycle, phase 0 first
  always @(*) begin
    open_out = open_in;
    hit_out = hit_in;
    cd = {CHN_CD_W{1'b0}};
    cmd = CHN_CMD_NOP;
    same_bank = 1'b0;
    for (p = 0; p < 2; p = p + 1) begin
      cd = iss_cd[p*CHN_CD_W+:CHN_CD_W];
      cmd = cd[CHN_CD_CMD+:CHN_CMD_W];
      same_bank = (cd[CHN_CD_BANK+:CHN_BANK_W] == bank);
      if (cd[CHN_CD_V]) begin
        if ((cmd == CHN_CMD_ACT) && same_bank) begin
          open_out = 1'b1;
          hit_out  = (cd[CHN_CD_ROW+:CHN_ROW_W] == row);
        end else if (((cmd == CHN_CMD_PRE) && same_bank) || (cmd == CHN_CMD_PREA) ||
                     (((cmd == CHN_CMD_RD) || (cmd == CHN_CMD_WR)) && cd[CHN_CD_AP] && same_bank)) begin
          open_out = 1'b0;
          hit_out  = 1'b0;
        end
      end
    end
  end

endmodule
