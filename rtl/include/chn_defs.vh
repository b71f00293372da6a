// Chinon-DMC shared definitions

// Not every module that includes this file uses every constant
// verilator lint_off UNUSEDPARAM

// AXI widths
localparam integer CHN_AXI_ID_W = 8;
localparam integer CHN_AXI_ADDR_W = 36;
localparam integer CHN_AXI_DATA_W = 256;
localparam integer CHN_AXI_STRB_W = 32;
localparam integer CHN_AXI_LEN_W = 8;
localparam integer CHN_AXI_SIZE_W = 3;
localparam integer CHN_AXI_BURST_W = 2;
localparam integer CHN_AXI_CACHE_W = 4;
localparam integer CHN_AXI_PROT_W = 3;
localparam integer CHN_AXI_QOS_W = 4;
localparam integer CHN_AXI_RESP_W = 2;

// APB widths
localparam integer CHN_APB_ADDR_W = 16;
localparam integer CHN_APB_DATA_W = 32;
localparam integer CHN_APB_STRB_W = 4;
localparam integer CHN_APB_PROT_W = 3;

// AXI codes
localparam [1:0] CHN_BURST_FIXED = 2'd0;
localparam [1:0] CHN_BURST_INCR = 2'd1;
localparam [1:0] CHN_BURST_WRAP = 2'd2;
localparam [1:0] CHN_RESP_OKAY = 2'd0;
localparam [1:0] CHN_RESP_EXOKAY = 2'd1;
localparam [1:0] CHN_RESP_SLVERR = 2'd2;
localparam [1:0] CHN_RESP_DECERR = 2'd3;

// Line geometry
localparam integer CHN_LINE_BYTES = 64;
localparam integer CHN_LINE_W = 512;
localparam integer CHN_LINE_BE_W = 64;
localparam integer CHN_LADDR_W = CHN_AXI_ADDR_W - 6;

// DRAM address
localparam integer CHN_BG_W = 2;
localparam integer CHN_BA_W = 2;
localparam integer CHN_BANK_W = CHN_BG_W + CHN_BA_W;
localparam integer CHN_ROW_W = 18;
localparam integer CHN_COL_W = 6;

// Ports and reorder buffer
localparam integer CHN_PORT_W = 3;
localparam integer CHN_ROB_LINES = 128;
localparam integer CHN_ROB_SLOT_W = 7;
localparam integer CHN_TAG_W = 7;

// DFI phases
localparam integer CHN_PHASES = 2;
localparam integer CHN_PH_DATA_W = 128;
localparam integer CHN_PH_BE_W = 16;
localparam integer CHN_MA_W = 8;
localparam integer CHN_OP_W = 8;
localparam integer CHN_LP_WAKE_W = 4;

// Data rates
localparam integer CHN_RATE_W = 2;
localparam [1:0] CHN_RATE_6400 = 2'd0;
localparam [1:0] CHN_RATE_3200 = 2'd1;
localparam [1:0] CHN_RATE_1600 = 2'd2;

// Signed refresh debt, in refresh ticks, and the switch sequencer's thresholds on it, one bit
// wider so that the limit less the room and its pull-in margin cannot wrap
localparam integer CHN_REF_LEVEL_W = 7;
localparam integer CHN_SW_LEVEL_W = CHN_REF_LEVEL_W + 1;

// Decoded DRAM commands
localparam integer CHN_CMD_W = 5;
localparam [4:0] CHN_CMD_NOP = 5'd0;
localparam [4:0] CHN_CMD_ACT = 5'd1;
localparam [4:0] CHN_CMD_RD = 5'd2;
localparam [4:0] CHN_CMD_WR = 5'd3;
localparam [4:0] CHN_CMD_PRE = 5'd4;
localparam [4:0] CHN_CMD_PREA = 5'd5;
localparam [4:0] CHN_CMD_REFAB = 5'd6;
localparam [4:0] CHN_CMD_REFPB = 5'd7;
localparam [4:0] CHN_CMD_RFMPB = 5'd8;
localparam [4:0] CHN_CMD_MRW = 5'd9;
localparam [4:0] CHN_CMD_MRR = 5'd10;
localparam [4:0] CHN_CMD_CASWS = 5'd11;
localparam [4:0] CHN_CMD_PDE = 5'd12;
localparam [4:0] CHN_CMD_PDX = 5'd13;
localparam [4:0] CHN_CMD_SRE = 5'd14;
localparam [4:0] CHN_CMD_SRX = 5'd15;
localparam [4:0] CHN_CMD_DSE = 5'd16;
localparam [4:0] CHN_CMD_DSX = 5'd17;
localparam [4:0] CHN_CMD_ZQSTART = 5'd18;
localparam [4:0] CHN_CMD_ZQLATCH = 5'd19;
localparam [4:0] CHN_CMD_OSCSTART = 5'd20;
localparam integer CHN_NUM_CMDS = 21;

// MRR destinations (tag field of an MRR)
localparam [6:0] CHN_MRR_DST_REFRESH = 7'd0;
localparam [6:0] CHN_MRR_DST_OSC = 7'd1;
localparam [6:0] CHN_MRR_DST_SEQ = 7'd2;

// Command descriptor, one per phase
localparam integer CHN_CD_V = 0;
localparam integer CHN_CD_CMD = 1;
localparam integer CHN_CD_BANK = CHN_CD_CMD + CHN_CMD_W;
localparam integer CHN_CD_ROW = CHN_CD_BANK + CHN_BANK_W;
localparam integer CHN_CD_COL = CHN_CD_ROW + CHN_ROW_W;
localparam integer CHN_CD_BL16 = CHN_CD_COL + CHN_COL_W;
localparam integer CHN_CD_HALF = CHN_CD_BL16 + 1;
localparam integer CHN_CD_AP = CHN_CD_HALF + 1;
localparam integer CHN_CD_MA = CHN_CD_AP + 1;
localparam integer CHN_CD_OP = CHN_CD_MA + CHN_MA_W;
localparam integer CHN_CD_PORT = CHN_CD_OP + CHN_OP_W;
localparam integer CHN_CD_TAG = CHN_CD_PORT + CHN_PORT_W;
localparam integer CHN_CD_W = CHN_CD_TAG + CHN_TAG_W;

// Line request from a port to a channel
localparam integer CHN_LR_HALF = 0;
localparam integer CHN_LR_BL16 = 1;
localparam integer CHN_LR_COL = 2;
localparam integer CHN_LR_ROW = CHN_LR_COL + CHN_COL_W;
localparam integer CHN_LR_BANK = CHN_LR_ROW + CHN_ROW_W;
localparam integer CHN_LR_W = CHN_LR_BANK + CHN_BANK_W;

// Device power states
localparam integer CHN_PST_W = 3;
localparam [2:0] CHN_PST_ACTIVE = 3'd0;
localparam [2:0] CHN_PST_PD = 3'd1;
localparam [2:0] CHN_PST_SR = 3'd2;
localparam [2:0] CHN_PST_SRPD = 3'd3;
localparam [2:0] CHN_PST_DS = 3'd4;
localparam [2:0] CHN_PST_RESET = 3'd5;

// Timing parameter indices within a rate profile
localparam integer CHN_TP_W = 16;
localparam integer CHN_TP_IDX_W = 6;
localparam integer CHN_TP_TRCD = 0;
localparam integer CHN_TP_TRPPB = 1;
localparam integer CHN_TP_TRPAB = 2;
localparam integer CHN_TP_TRAS = 3;
localparam integer CHN_TP_TRC = 4;
localparam integer CHN_TP_TRRD = 5;
localparam integer CHN_TP_TFAW = 6;
localparam integer CHN_TP_TCCDS = 7;
localparam integer CHN_TP_TCCDL = 8;
localparam integer CHN_TP_TWTRS = 9;
localparam integer CHN_TP_TWTRL = 10;
localparam integer CHN_TP_TRTW = 11;
localparam integer CHN_TP_TRTP = 12;
localparam integer CHN_TP_TWRPRE = 13;
localparam integer CHN_TP_TRFCAB = 14;
localparam integer CHN_TP_TRFCPB = 15;
localparam integer CHN_TP_TPBR2PBR = 16;
localparam integer CHN_TP_TPBR2ACT = 17;
localparam integer CHN_TP_TMRW = 18;
localparam integer CHN_TP_TMRD = 19;
localparam integer CHN_TP_TMRR = 20;
localparam integer CHN_TP_TZQLAT = 21;
localparam integer CHN_TP_TCKE = 22;
localparam integer CHN_TP_TXP = 23;
localparam integer CHN_TP_TSR = 24;
localparam integer CHN_TP_TXSR = 25;
localparam integer CHN_TP_TXDSM = 26;
localparam integer CHN_TP_TCMDPD = 27;
localparam integer CHN_TP_RL = 28;
localparam integer CHN_TP_WL = 29;
localparam integer CHN_TP_PHYRDEN = 30;
localparam integer CHN_TP_PHYWRDATA = 31;
localparam integer CHN_TP_TWCKENL = 32;
localparam integer CHN_TP_TRFMPB = 33;
localparam integer CHN_TP_TZQCAL = 34;
localparam integer CHN_TP_TFC = 35;
localparam integer CHN_TP_NUM = 36;

// Largest RL, WL, PHYRDEN and PHYWRDATA in CK. The timing engine's data-bus maps and the read
// enable ring hold 64 CK ahead of the command, and a burst with the pick's look-ahead needs 10.
localparam integer CHN_LAT_MAX = 54;

// Smallest PHYRDEN and PHYWRDATA per rate profile, in CK. A read enable is marked from the cycle
// after the command, and write data is fetched from its RAM in the two cycles after it.
localparam integer CHN_PHYRDEN_MIN_6400 = 2;
localparam integer CHN_PHYRDEN_MIN_3200 = 1;
localparam integer CHN_PHYRDEN_MIN_1600 = 1;
localparam integer CHN_PHYWRDATA_MIN_6400 = 4;
localparam integer CHN_PHYWRDATA_MIN_3200 = 2;
localparam integer CHN_PHYWRDATA_MIN_1600 = 1;

// Oscillator count registers
localparam [7:0] CHN_MR_OSC_LSB = 8'd35;
localparam [7:0] CHN_MR_OSC_MSB = 8'd36;
localparam [7:0] CHN_MR_REFRESH = 8'd4;
localparam [7:0] CHN_MR_FSP = 8'd16;

// Mode-register list per profile
localparam integer CHN_MR_ENTRIES = 16;
localparam integer CHN_MR_IDX_W = 4;
localparam integer CHN_MR_ENTRY_W = 1 + CHN_MA_W + CHN_OP_W;
localparam integer CHN_PROF_SEL_W = 2;

// Status and statistics widths
localparam integer CHN_STAT_W = 16;
localparam integer CHN_OCC_W = 8;
localparam integer CHN_TAKE_W = 2;

// verilator lint_on UNUSEDPARAM
