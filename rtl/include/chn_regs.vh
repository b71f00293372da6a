// Chinon-DMC register map and configuration buses

// Not every module that includes this file uses every constant
// verilator lint_off UNUSEDPARAM

// Global registers
localparam [15:0] CHN_REG_ID = 16'h0000;
localparam [15:0] CHN_REG_CTRL = 16'h0004;
localparam [15:0] CHN_REG_STATUS = 16'h0008;
localparam [15:0] CHN_REG_INT_STATUS = 16'h000C;
localparam [15:0] CHN_REG_INT_ENABLE = 16'h0010;
localparam [15:0] CHN_REG_SWITCH = 16'h0014;
localparam [15:0] CHN_REG_INIT_CFG = 16'h0018;
localparam [15:0] CHN_REG_INIT_TRESET = 16'h001C;
localparam [15:0] CHN_REG_INIT_TWAIT = 16'h0020;
localparam [15:0] CHN_REG_HS_TIMEOUT = 16'h0024;

// Identification value
localparam [31:0] CHN_ID_VALUE = 32'h434E_0100;

// Status and interrupt bits
localparam integer CHN_ST_INIT_DONE = 0;
localparam integer CHN_ST_SWITCH_BUSY = 1;
localparam integer CHN_ST_RATE = 2;
localparam integer CHN_ST_QUIESCENT = 4;
localparam integer CHN_ST_MR4_ALARM = 5;
localparam integer CHN_ST_DRIFT = 6;
localparam integer CHN_ST_HS_TIMEOUT = 7;
localparam integer CHN_INT_INIT_DONE = 0;
localparam integer CHN_INT_SWITCH_DONE = 1;
localparam integer CHN_INT_MR4 = 2;
localparam integer CHN_INT_DRIFT = 3;
localparam integer CHN_INT_HS_TIMEOUT = 4;
localparam integer CHN_INT_W = 5;

// Address map
localparam [15:0] CHN_REG_MAP_CH_MASK = 16'h0100;
localparam [15:0] CHN_REG_MAP_BG0_MASK = 16'h0104;
localparam [15:0] CHN_REG_MAP_BG1_MASK = 16'h0108;
localparam [15:0] CHN_REG_MAP_BA0_MASK = 16'h010C;
localparam [15:0] CHN_REG_MAP_BA1_MASK = 16'h0110;
localparam [15:0] CHN_REG_MAP_POS = 16'h0114;
localparam [15:0] CHN_REG_MAP_CAPACITY = 16'h0118;

// Scheduler
localparam [15:0] CHN_REG_SCHED_WMARK = 16'h0200;
localparam [15:0] CHN_REG_SCHED_BATCH = 16'h0204;
localparam [15:0] CHN_REG_SCHED_STARVE = 16'h0208;
localparam [15:0] CHN_REG_SCHED_POLICY = 16'h020C;

// Refresh
localparam [15:0] CHN_REG_REF_CTRL = 16'h0300;
localparam [15:0] CHN_REG_REF_INTERVAL = 16'h0304;
localparam [15:0] CHN_REG_REF_LIMITS = 16'h0308;
localparam [15:0] CHN_REG_MR4_INTERVAL = 16'h030C;
localparam [15:0] CHN_REG_RFM_RAA = 16'h0310;

// Power
localparam [15:0] CHN_REG_PWR_CTRL = 16'h0400;
localparam [15:0] CHN_REG_PWR_PD_IDLE = 16'h0404;
localparam [15:0] CHN_REG_PWR_SR_IDLE = 16'h0408;
localparam [15:0] CHN_REG_PWR_SRPD_IDLE = 16'h040C;
localparam [15:0] CHN_REG_PWR_DS_IDLE = 16'h0410;
localparam [15:0] CHN_REG_PWR_WAKE = 16'h0414;
localparam [15:0] CHN_REG_PWR_WCK_IDLE = 16'h0418;

// PHY maintenance
localparam [15:0] CHN_REG_PHY_CTRLUPD = 16'h0480;
localparam [15:0] CHN_REG_PHY_OSC_INTERVAL = 16'h0484;
localparam [15:0] CHN_REG_PHY_OSC_THRESH = 16'h0488;
localparam [15:0] CHN_REG_PHY_OSC_RUNTIME = 16'h048C;

// Rate governor
localparam [15:0] CHN_REG_GOV_CTRL = 16'h0500;
localparam [15:0] CHN_REG_GOV_WINDOW = 16'h0504;
localparam [15:0] CHN_REG_GOV_THRESH = 16'h0508;

// Per-port regulator block, base plus port times stride
localparam [15:0] CHN_REG_PORT_BASE = 16'h0800;
localparam [15:0] CHN_REG_PORT_STRIDE = 16'h0040;
localparam [15:0] CHN_REG_PORT_CLASS = 16'h0000;
localparam [15:0] CHN_REG_PORT_RD_RATE = 16'h0004;
localparam [15:0] CHN_REG_PORT_RD_BURST = 16'h0008;
localparam [15:0] CHN_REG_PORT_WR_RATE = 16'h000C;
localparam [15:0] CHN_REG_PORT_WR_BURST = 16'h0010;
localparam [15:0] CHN_REG_PORT_AGE_BOUND = 16'h0014;
localparam [15:0] CHN_REG_PORT_CAP = 16'h0018;

// Rate profiles, base plus profile times stride
localparam [15:0] CHN_REG_PROF_BASE = 16'h1000;
localparam [15:0] CHN_REG_PROF_STRIDE = 16'h0100;
localparam [15:0] CHN_REG_PROF_TP = 16'h0000;
localparam [15:0] CHN_REG_PROF_CTRL = 16'h00A0;
localparam [15:0] CHN_REG_PROF_MR = 16'h00C0;
localparam integer CHN_NUM_PROFILES = 3;

// Counters, read-only
localparam [15:0] CHN_REG_CNT_PORT_BASE = 16'h2000;
localparam [15:0] CHN_REG_CNT_PORT_STRIDE = 16'h0020;
localparam [15:0] CHN_REG_CNT_RD_BYTES_LO = 16'h0000;
localparam [15:0] CHN_REG_CNT_RD_BYTES_HI = 16'h0004;
localparam [15:0] CHN_REG_CNT_WR_BYTES_LO = 16'h0008;
localparam [15:0] CHN_REG_CNT_WR_BYTES_HI = 16'h000C;
localparam [15:0] CHN_REG_CNT_LAT_SUM_LO = 16'h0010;
localparam [15:0] CHN_REG_CNT_LAT_SUM_HI = 16'h0014;
localparam [15:0] CHN_REG_CNT_LAT_COUNT = 16'h0018;
localparam [15:0] CHN_REG_CNT_LAT_MAX = 16'h001C;
localparam [15:0] CHN_REG_CNT_CH_BASE = 16'h2200;
localparam [15:0] CHN_REG_CNT_CH_STRIDE = 16'h0020;
localparam [15:0] CHN_REG_CNT_RES_ACTIVE = 16'h0000;
localparam [15:0] CHN_REG_CNT_RES_PD = 16'h0004;
localparam [15:0] CHN_REG_CNT_RES_SR = 16'h0008;
localparam [15:0] CHN_REG_CNT_RES_SRPD = 16'h000C;
localparam [15:0] CHN_REG_CNT_RES_DS = 16'h0010;
localparam [15:0] CHN_REG_CNT_SWITCHES = 16'h2300;
localparam [15:0] CHN_REG_CNT_BLACKOUT_MAX = 16'h2304;
localparam [15:0] CHN_REG_CNT_CTRL = 16'h2308;

// Address map bus
localparam integer CHN_CM_CH_MASK = 0;
localparam integer CHN_CM_BG0_MASK = CHN_CM_CH_MASK + CHN_LADDR_W;
localparam integer CHN_CM_BG1_MASK = CHN_CM_BG0_MASK + CHN_LADDR_W;
localparam integer CHN_CM_BA0_MASK = CHN_CM_BG1_MASK + CHN_LADDR_W;
localparam integer CHN_CM_BA1_MASK = CHN_CM_BA0_MASK + CHN_LADDR_W;
localparam integer CHN_CM_COL_LSB = CHN_CM_BA1_MASK + CHN_LADDR_W;
localparam integer CHN_CM_ROW_LSB = CHN_CM_COL_LSB + 5;
localparam integer CHN_CM_CAPACITY = CHN_CM_ROW_LSB + 5;
localparam integer CHN_CM_CAPACITY_W = CHN_LADDR_W + 1;
localparam integer CHN_CM_W = CHN_CM_CAPACITY + CHN_CM_CAPACITY_W;

// Per-port regulator bus
localparam integer CHN_CP_GUARANTEED = 0;
localparam integer CHN_CP_LAT_CRIT = 1;
localparam integer CHN_CP_HARD_LIMIT = 2;
localparam integer CHN_CP_RATE_W = 16;
localparam integer CHN_CP_BURST_W = 8;
localparam integer CHN_CP_AGE_W = 12;
localparam integer CHN_CP_CAP_W = 7;
localparam integer CHN_CP_RD_RATE = 3;
localparam integer CHN_CP_RD_BURST = CHN_CP_RD_RATE + CHN_CP_RATE_W;
localparam integer CHN_CP_WR_RATE = CHN_CP_RD_BURST + CHN_CP_BURST_W;
localparam integer CHN_CP_WR_BURST = CHN_CP_WR_RATE + CHN_CP_RATE_W;
localparam integer CHN_CP_AGE_BOUND = CHN_CP_WR_BURST + CHN_CP_BURST_W;
localparam integer CHN_CP_RD_CAP = CHN_CP_AGE_BOUND + CHN_CP_AGE_W;
localparam integer CHN_CP_WR_CAP = CHN_CP_RD_CAP + CHN_CP_CAP_W;
localparam integer CHN_CP_W = CHN_CP_WR_CAP + CHN_CP_CAP_W;

// Scheduler bus
localparam integer CHN_CS_WM_W = 7;
localparam integer CHN_CS_BATCH_W = 8;
localparam integer CHN_CS_STARVE_W = 12;
localparam integer CHN_CS_WR_HI = 0;
localparam integer CHN_CS_WR_LO = CHN_CS_WR_HI + CHN_CS_WM_W;
localparam integer CHN_CS_RD_MIN = CHN_CS_WR_LO + CHN_CS_WM_W;
localparam integer CHN_CS_RD_MAX = CHN_CS_RD_MIN + CHN_CS_BATCH_W;
localparam integer CHN_CS_WR_MIN = CHN_CS_RD_MAX + CHN_CS_BATCH_W;
localparam integer CHN_CS_WR_MAX = CHN_CS_WR_MIN + CHN_CS_BATCH_W;
localparam integer CHN_CS_STARVE = CHN_CS_WR_MAX + CHN_CS_BATCH_W;
localparam integer CHN_CS_CLOSE_PAGE = CHN_CS_STARVE + CHN_CS_STARVE_W;
localparam integer CHN_CS_BG_INTERLEAVE = CHN_CS_CLOSE_PAGE + 1;
localparam integer CHN_CS_W = CHN_CS_BG_INTERLEAVE + 1;

// Refresh bus
localparam integer CHN_CR_ENABLE = 0;
localparam integer CHN_CR_PER_BANK = 1;
localparam integer CHN_CR_MR4_EN = 2;
localparam integer CHN_CR_RFM_EN = 3;
localparam integer CHN_CR_INTERVAL = 4;
localparam integer CHN_CR_INTERVAL_W = 16;
localparam integer CHN_CR_DEBT_LIMIT = CHN_CR_INTERVAL + CHN_CR_INTERVAL_W;
localparam integer CHN_CR_DEBT_W = 4;
localparam integer CHN_CR_CREDIT = CHN_CR_DEBT_LIMIT + CHN_CR_DEBT_W;
localparam integer CHN_CR_MR4_INTERVAL = CHN_CR_CREDIT + CHN_CR_DEBT_W;
localparam integer CHN_CR_MR4_INTERVAL_W = 24;
localparam integer CHN_CR_RAA_IMT = CHN_CR_MR4_INTERVAL + CHN_CR_MR4_INTERVAL_W;
localparam integer CHN_CR_RAA_W = 8;
localparam integer CHN_CR_RAA_MMT = CHN_CR_RAA_IMT + CHN_CR_RAA_W;
localparam integer CHN_CR_RAA_DEC_REF = CHN_CR_RAA_MMT + CHN_CR_RAA_W;
localparam integer CHN_CR_RAA_DEC_RFM = CHN_CR_RAA_DEC_REF + CHN_CR_RAA_W;
localparam integer CHN_CR_W = CHN_CR_RAA_DEC_RFM + CHN_CR_RAA_W;

// Power bus
localparam integer CHN_CW_PD_EN = 0;
localparam integer CHN_CW_SR_EN = 1;
localparam integer CHN_CW_SRPD_EN = 2;
localparam integer CHN_CW_DS_EN = 3;
localparam integer CHN_CW_CG_EN = 4;
localparam integer CHN_CW_PD_IDLE = 5;
localparam integer CHN_CW_PD_IDLE_W = 16;
localparam integer CHN_CW_IDLE_W = 24;
localparam integer CHN_CW_SR_IDLE = CHN_CW_PD_IDLE + CHN_CW_PD_IDLE_W;
localparam integer CHN_CW_SRPD_IDLE = CHN_CW_SR_IDLE + CHN_CW_IDLE_W;
localparam integer CHN_CW_DS_IDLE = CHN_CW_SRPD_IDLE + CHN_CW_IDLE_W;
localparam integer CHN_CW_WAKE_AGE = CHN_CW_DS_IDLE + CHN_CW_IDLE_W;
localparam integer CHN_CW_WAKE_AGE_W = 12;
localparam integer CHN_CW_WAKE_COUNT = CHN_CW_WAKE_AGE + CHN_CW_WAKE_AGE_W;
localparam integer CHN_CW_WAKE_COUNT_W = 4;
localparam integer CHN_CW_WCK_IDLE = CHN_CW_WAKE_COUNT + CHN_CW_WAKE_COUNT_W;
localparam integer CHN_CW_WCK_IDLE_W = 12;
localparam integer CHN_CW_W = CHN_CW_WCK_IDLE + CHN_CW_WCK_IDLE_W;

// PHY maintenance bus
localparam integer CHN_CY_CTRLUPD = 0;
localparam integer CHN_CY_INTERVAL_W = 24;
localparam integer CHN_CY_OSC_INTERVAL = CHN_CY_CTRLUPD + CHN_CY_INTERVAL_W;
localparam integer CHN_CY_OSC_THRESH = CHN_CY_OSC_INTERVAL + CHN_CY_INTERVAL_W;
localparam integer CHN_CY_OSC_RUNTIME = CHN_CY_OSC_THRESH + 16;
localparam integer CHN_CY_HS_TIMEOUT = CHN_CY_OSC_RUNTIME + 16;
localparam integer CHN_CY_W = CHN_CY_HS_TIMEOUT + 16;

// Governor bus
localparam integer CHN_CG_ENABLE = 0;
localparam integer CHN_CG_FLOOR = 1;
localparam integer CHN_CG_CEILING = 3;
localparam integer CHN_CG_QUIET = 5;
localparam integer CHN_CG_WINDOW = 9;
localparam integer CHN_CG_LOW = CHN_CG_WINDOW + 16;
localparam integer CHN_CG_HIGH = CHN_CG_LOW + 8;
localparam integer CHN_CG_QUEUE_HI = CHN_CG_HIGH + 8;
localparam integer CHN_CG_W = CHN_CG_QUEUE_HI + 7;

// Initialization bus
localparam integer CHN_CI_TRESET = 0;
localparam integer CHN_CI_TWAIT = 20;
localparam integer CHN_CI_BOOT_PROF = 40;
localparam integer CHN_CI_FSP1_PROF = 42;
localparam integer CHN_CI_W = 44;

// verilator lint_on UNUSEDPARAM
