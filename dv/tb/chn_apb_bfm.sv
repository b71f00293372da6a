// APB4 master bus-functional model

module chn_apb_bfm (
    input logic pclk,
    input logic presetn,
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0] pstrb,
    output logic [2:0] pprot,
    input logic pready,
    input logic [31:0] prdata,
    input logic pslverr
);

  import chn_tb_pkg::*;

  int timeout_cycles = 20000;
  bit busy = 0;
  bit last_aborted = 0;
  int unsigned transfers = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // One transfer; an APB reset in its middle abandons it
  task automatic transfer(input bit write, input bit [15:0] addr, input bit [31:0] data,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    int waited = 0;
    while (busy) @(negedge pclk);
    busy = 1;
    last_aborted = 0;
    rdata = '0;
    err = 0;

    // Set up on a falling edge
    @(negedge pclk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'hDEAD_BEEF;
    pstrb = write ? strb : 4'h0;
    @(negedge pclk);
    penable = 1'b1;

    // Wait for the completer
    forever begin
      @(posedge pclk);
      if (!presetn) begin
        last_aborted = 1;
        break;
      end
      if (pready === 1'b1) begin
        rdata = prdata;
        err = (pslverr === 1'b1);
        if ($isunknown(pslverr) || (!write && !err && $isunknown(prdata)))
          report_error($sformatf("APB 0x%04h: unknown PSLVERR or PRDATA", addr));
        break;
      end
      waited++;
      if (waited > timeout_cycles) begin
        report_error($sformatf("APB 0x%04h: no PREADY in %0d cycles", addr, timeout_cycles));
        break;
      end
    end
    @(negedge pclk);
    psel = 1'b0;
    penable = 1'b0;
    transfers++;
    busy = 0;
  endtask

  task automatic write(input bit [15:0] addr, input bit [31:0] data, output bit err,
                       input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit err);
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  // Write that must succeed
  task automatic wr(input bit [15:0] addr, input bit [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) report_error($sformatf("APB write 0x%04h = 0x%08h: PSLVERR", addr, data));
  endtask

  // Read that must succeed
  task automatic rd(input bit [15:0] addr, output bit [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) report_error($sformatf("APB read 0x%04h: PSLVERR", addr));
  endtask

  // Write that must be refused
  task automatic wr_refused(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF);
    bit err;
    write(addr, data, err, strb);
    if (!err) report_error($sformatf("APB write 0x%04h = 0x%08h strobe %h: accepted, expected PSLVERR",
                                     addr, data, strb));
  endtask

  // Read compared with an expected value
  task automatic rd_expect(input bit [15:0] addr, input bit [31:0] expected,
                           input bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    rd(addr, data);
    if ((data & mask) !== (expected & mask))
      report_error($sformatf("APB read 0x%04h = 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data,
                             expected, mask));
  endtask

endmodule
