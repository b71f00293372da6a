// Bank-open checker of the timing engine readiness

module chn_timing_open_chk #(
    parameter integer NB = 16
) (
    clk,
    rst_n,
    tm_rd_ok,
    tm_wr_ok,
    tm_bank_open
);

  input wire clk;
  input wire rst_n;
  input wire [2*NB-1:0] tm_rd_ok;
  input wire [2*NB-1:0] tm_wr_ok;
  input wire [NB-1:0] tm_bank_open;

  integer checked = 0;
  integer errors = 0;

  // Check that a column command is ready only to an open bank, from the first cycle out of reset
  always @(posedge clk) begin
    if (rst_n) begin
      checked = checked + 1;
      for (int q = 0; q < 2; q++) begin
        for (int b = 0; b < NB; b++) begin
          if ((tm_rd_ok[q*NB+b] || tm_wr_ok[q*NB+b]) && !tm_bank_open[b] && errors < 10) begin
            errors = errors + 1;
            $display("FAIL chn_timing_open_chk: column command ready to closed bank %0d phase %0d",
                     b, q);
            $error("chn_timing_open_chk: column command ready to a closed bank");
          end
        end
      end
    end
  end

  final $display("chn_timing_open_chk: %0d cycles checked, %0d errors", checked, errors);

endmodule

bind chn_timing chn_timing_open_chk #(
    .NB(NB)
) u_timing_open_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tm_rd_ok(tm_rd_ok),
    .tm_wr_ok(tm_wr_ok),
    .tm_bank_open(tm_bank_open)
);
