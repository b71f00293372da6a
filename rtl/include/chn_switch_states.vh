// Frequency switch sequencer states

// Not every module that includes this file uses every state
// verilator lint_off UNUSEDPARAM

localparam integer ST_W = 5;
localparam [ST_W-1:0] ST_OFF = 5'd0;
localparam [ST_W-1:0] ST_INIT_DFI = 5'd1;
localparam [ST_W-1:0] ST_INIT_RESET = 5'd2;
localparam [ST_W-1:0] ST_INIT_WAIT = 5'd3;
localparam [ST_W-1:0] ST_LOAD = 5'd4;
localparam [ST_W-1:0] ST_INIT_SWAP = 5'd5;
localparam [ST_W-1:0] ST_MR16 = 5'd6;
localparam [ST_W-1:0] ST_MR_FETCH = 5'd7;
localparam [ST_W-1:0] ST_MR_WRITE = 5'd8;
localparam [ST_W-1:0] ST_ZQSTART = 5'd9;
localparam [ST_W-1:0] ST_ZQCAL = 5'd10;
localparam [ST_W-1:0] ST_INIT_ZQLATCH = 5'd11;
localparam [ST_W-1:0] ST_IDLE = 5'd12;
localparam [ST_W-1:0] ST_WAKE = 5'd13;
localparam [ST_W-1:0] ST_MARGIN = 5'd14;
localparam [ST_W-1:0] ST_PAY = 5'd15;
localparam [ST_W-1:0] ST_ARM = 5'd16;
localparam [ST_W-1:0] ST_DRAIN = 5'd17;
localparam [ST_W-1:0] ST_FSP = 5'd18;
localparam [ST_W-1:0] ST_FREQ = 5'd19;
localparam [ST_W-1:0] ST_SRX = 5'd20;
localparam [ST_W-1:0] ST_XSR = 5'd21;
localparam [ST_W-1:0] ST_ZQLATCH = 5'd22;
localparam [ST_W-1:0] ST_ZQLAT = 5'd23;
localparam [ST_W-1:0] ST_SWAP = 5'd24;
localparam [ST_W-1:0] ST_INIT_HOLD = 5'd25;
localparam [ST_W-1:0] ST_INIT_FSP1 = 5'd26;

// verilator lint_on UNUSEDPARAM
