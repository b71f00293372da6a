// APB to core clock bridge

module chn_apb_bridge (
    pclk,
    apb_rst_n,
    clk,
    core_rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    reg_req,
    reg_write,
    reg_addr,
    reg_wdata,
    reg_ack,
    reg_rdata,
    reg_err
);

  localparam integer ADDR_W = 16;
  localparam integer DATA_W = 32;
  localparam integer SETTLE_W = 4;
  localparam integer ALIVE_W = 2;

  // APB side
  input wire pclk;
  input wire apb_rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [ADDR_W-1:0] paddr;
  input wire [DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes carry no meaning for this block
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire pready;
  output wire [DATA_W-1:0] prdata;
  output wire pslverr;

  // Core side
  input wire clk;
  input wire core_rst_n;
  output wire reg_req;
  output wire reg_write;
  output wire [ADDR_W-1:0] reg_addr;
  output wire [DATA_W-1:0] reg_wdata;
  input wire reg_ack;
  input wire [DATA_W-1:0] reg_rdata;
  input wire reg_err;

  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_WAIT = 2'd1;
  localparam [1:0] APB_RESP = 2'd2;

  // Crossing flags
  wire ack_apb;
  wire alive_apb;
  wire req_core;
  wire alive_echo_core;
  reg  req_q;
  reg  ack_q;
  reg  alive_q;

  // ---------------------------------------------------------------------
  // APB clock domain
  // ---------------------------------------------------------------------

  chn_sync u_ack_sync (
      .clk(pclk),
      .rst_n(apb_rst_n),
      .d(ack_q),
      .q(ack_apb)
  );

  chn_sync u_alive_sync (
      .clk(pclk),
      .rst_n(apb_rst_n),
      .d(alive_q),
      .q(alive_apb)
  );

  // Hold off after an APB reset until any request the core side may still
  // capture from before the reset has been taken, and until the alive flag has
  // passed its synchronizer. The payload registers are not reset, so such a
  // request is always whole. Eight pclk cycles cover the core-side capture
  // while pclk runs no faster than clk.
  reg [SETTLE_W-1:0] settle_q;
  wire settled = settle_q[SETTLE_W-1];

  always @(posedge pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      settle_q <= {SETTLE_W{1'b0}};
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Transfer state
  reg [1:0] apb_state_q;
  reg pready_q;
  reg pslverr_q;
  reg [DATA_W-1:0] prdata_q;
  wire access = psel & penable;
  wire strobe_bad = pwrite & (pstrb != 4'hF);
  wire can_send = ~ack_apb;
  reg [DATA_W-1:0] core_rdata_q;
  reg core_err_q;

  always @(posedge pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_state_q <= APB_IDLE;
      req_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= {DATA_W{1'b0}};
    end else begin
      case (apb_state_q)
        APB_IDLE: begin
          if (access && settled) begin
            if (!alive_apb || strobe_bad) begin
              apb_state_q <= APB_RESP;
              pready_q <= 1'b1;
              pslverr_q <= 1'b1;
              prdata_q <= {DATA_W{1'b0}};
            end else if (can_send) begin
              apb_state_q <= APB_WAIT;
              req_q <= 1'b1;
            end
          end
        end
        APB_WAIT: begin
          if (!alive_apb) begin
            apb_state_q <= APB_RESP;
            req_q <= 1'b0;
            pready_q <= 1'b1;
            pslverr_q <= 1'b1;
            prdata_q <= {DATA_W{1'b0}};
          end else if (ack_apb) begin
            apb_state_q <= APB_RESP;
            req_q <= 1'b0;
            pready_q <= 1'b1;
            pslverr_q <= core_err_q;
            prdata_q <= core_err_q ? {DATA_W{1'b0}} : core_rdata_q;
          end
        end
        default: begin
          apb_state_q <= APB_IDLE;
          pready_q <= 1'b0;
          pslverr_q <= 1'b0;
        end
      endcase
    end
  end

  // Request payload, held from request to acknowledge
  reg [ADDR_W-1:0] pay_addr_q;
  reg [DATA_W-1:0] pay_wdata_q;
  reg pay_write_q;

  always @(posedge pclk) begin
    if (apb_state_q == APB_IDLE && access && settled && alive_apb && !strobe_bad && can_send) begin
      pay_addr_q  <= paddr;
      pay_wdata_q <= pwdata;
      pay_write_q <= pwrite;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // ---------------------------------------------------------------------
  // Core clock domain
  // ---------------------------------------------------------------------

  chn_sync u_req_sync (
      .clk(clk),
      .rst_n(core_rst_n),
      .d(req_q),
      .q(req_core)
  );

  // The echo resets to one, so the core cannot come alive before the APB
  // side has really seen it in reset. Otherwise a slow pclk could see the
  // core down after raising a request, refuse the transfer, and still have
  // the core execute it.
  chn_sync #(
      .RESET_VALUE(1'b1)
  ) u_echo_sync (
      .clk(clk),
      .rst_n(core_rst_n),
      .d(alive_apb),
      .q(alive_echo_core)
  );

  // Come alive only once the APB side has seen the core in reset and has
  // dropped its request. Both conditions must hold for a few cycles, because
  // a request raised in the same pclk cycle as the echo can arrive one cycle
  // later through its own synchronizer.
  reg [ALIVE_W-1:0] quiet_count_q;
  wire apb_quiet = ~alive_echo_core & ~req_core;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      quiet_count_q <= {ALIVE_W{1'b0}};
      alive_q <= 1'b0;
    end else if (!alive_q) begin
      if (!apb_quiet) begin
        quiet_count_q <= {ALIVE_W{1'b0}};
      end else if (quiet_count_q == {ALIVE_W{1'b1}}) begin
        alive_q <= 1'b1;
      end else begin
        quiet_count_q <= quiet_count_q + 1'b1;
      end
    end
  end

  // Detect a new request, only once alive
  reg  req_prev_q;
  reg  reg_req_q;
  reg  pending_q;
  wire req_rise = req_core & ~req_prev_q & alive_q;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      req_prev_q <= 1'b0;
      reg_req_q <= 1'b0;
      pending_q <= 1'b0;
      ack_q <= 1'b0;
    end else begin
      req_prev_q <= req_core;
      reg_req_q  <= req_rise;
      if (req_rise) begin
        pending_q <= 1'b1;
      end else if (reg_ack) begin
        pending_q <= 1'b0;
      end
      if (reg_ack && pending_q) begin
        ack_q <= 1'b1;
      end else if (!req_core && !pending_q) begin
        ack_q <= 1'b0;
      end
    end
  end

  // Capture the payload with the request
  reg [ADDR_W-1:0] reg_addr_q;
  reg [DATA_W-1:0] reg_wdata_q;
  reg reg_write_q;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reg_addr_q  <= {ADDR_W{1'b0}};
      reg_wdata_q <= {DATA_W{1'b0}};
      reg_write_q <= 1'b0;
    end else if (req_rise) begin
      reg_addr_q  <= pay_addr_q;
      reg_wdata_q <= pay_wdata_q;
      reg_write_q <= pay_write_q;
    end
  end

  // Hold the response for the APB side. These are left out of the core reset
  // because an acknowledge raised just before the reset may still be crossing,
  // and its data must survive until the APB side samples it.
  always @(posedge clk) begin
    if (reg_ack && pending_q) begin
      core_rdata_q <= reg_rdata;
      core_err_q   <= reg_err;
    end
  end

  assign reg_req   = reg_req_q;
  assign reg_write = reg_write_q;
  assign reg_addr  = reg_addr_q;
  assign reg_wdata = reg_wdata_q;

endmodule
