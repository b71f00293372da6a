// Verification constants and timing sets

package chn_dv_pkg;

  `include "chn_defs.vh"
  `include "chn_regs.vh"

  // Clock periods in picoseconds
  localparam int CLK_PS = 2500;
  localparam int TICK_PS = 1250;

  // Data bus shape of one line
  localparam int BURST_CK = 8;
  localparam int SLOT_BYTES = 16;

  // Device refresh interval
  localparam longint TREFI_PS = 64'd3_900_000;

  // Register defaults the tests program
  localparam int REF_INTERVAL_CYCLES = int'(TREFI_PS / CLK_PS);
  localparam int REF_INTERVAL_PB_CYCLES = int'(TREFI_PS / CLK_PS / 16);
  localparam int REF_DEBT_LIMIT = 8;
  localparam int REF_CREDIT = 8;
  localparam int MR4_INTERVAL_CYCLES = 400000;
  localparam int RAA_IMT = 64;
  localparam int RAA_MMT = 192;
  localparam int RAA_DEC_REF = 32;
  localparam int RAA_DEC_RFM = 64;
  localparam int WR_HIGH = 16;
  localparam int WR_LOW = 4;
  localparam int RD_BATCH_MIN = 8;
  localparam int RD_BATCH_MAX = 64;
  localparam int WR_BATCH_MIN = 8;
  localparam int WR_BATCH_MAX = 32;
  localparam int STARVE_AGE = 1024;
  localparam int PD_IDLE = 64;
  localparam int SR_IDLE = 20000;
  localparam int SRPD_IDLE = 4000;
  localparam int DS_IDLE = 400000;
  localparam int WCK_IDLE = 32;
  localparam int OSC_THRESH = 16;
  localparam int OSC_RUNTIME = 256;
  localparam int HS_TIMEOUT_CYCLES = 4096;

  // Mode-register fields
  localparam int MR_WL = 1;
  localparam int MR_RL = 2;
  localparam int MR_IO = 3;
  localparam int MR_WCK = 18;

  // Active timing sets, indexed by rate code and parameter index
  int tset[CHN_NUM_PROFILES][CHN_TP_NUM];
  int prof_mr[CHN_NUM_PROFILES][CHN_MR_ENTRIES];
  bit sets_loaded = 1'b0;

  function automatic int tck_ps(int rate);
    case (rate)
      CHN_RATE_6400: return 1250;
      CHN_RATE_3200: return 2500;
      default: return 5000;
    endcase
  endfunction

  function automatic int ticks_per_ck(int rate);
    return tck_ps(rate) / TICK_PS;
  endfunction

  // Round a time up to whole clocks
  function automatic int ck(longint ps, int rate);
    longint t;
    t = tck_ps(rate);
    return int'((ps + t - 1) / t);
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Frequency bin of the rate in the latency tables (4:1, set 0)
  function automatic int freq_bin(int rate);
    case (rate)
      CHN_RATE_6400: return 11;
      CHN_RATE_3200: return 5;
      default: return 2;
    endcase
  endfunction

  function automatic int default_rl(int rate);
    case (rate)
      CHN_RATE_6400: return 17;
      CHN_RATE_3200: return 9;
      default: return 5;
    endcase
  endfunction

  function automatic int default_wl(int rate);
    case (rate)
      CHN_RATE_6400: return 9;
      CHN_RATE_3200: return 5;
      default: return 3;
    endcase
  endfunction

  // Recompute the latency-dependent parameters of one set
  function automatic void set_latency(int rate, int rl, int wl);
    int twr;
    tset[rate][CHN_TP_RL] = rl;
    tset[rate][CHN_TP_WL] = wl;
    tset[rate][CHN_TP_PHYRDEN] = rl - 2;
    tset[rate][CHN_TP_PHYWRDATA] = wl - 2;
    twr = ck(34000, rate);
    tset[rate][CHN_TP_TWRPRE] = wl + BURST_CK + twr;
    tset[rate][CHN_TP_TRTW] = max2(rl + BURST_CK - wl + 2, 2);
    tset[rate][CHN_TP_TWTRS] = wl + BURST_CK + max2(ck(6250, rate), 4);
    tset[rate][CHN_TP_TWTRL] = wl + BURST_CK + max2(ck(12000, rate), 4);
    tset[rate][CHN_TP_TMRR] = max2(rl + 2 - wl + 2, 4);
    tset[rate][CHN_TP_TCMDPD] = max2(rl, wl) + BURST_CK + 2;
  endfunction

  // Fill one set from the device's nanosecond values
  function automatic void default_set(int rate);
    tset[rate][CHN_TP_TRCD] = ck(18000, rate);
    tset[rate][CHN_TP_TRPPB] = ck(18000, rate);
    tset[rate][CHN_TP_TRPAB] = ck(21000, rate);
    tset[rate][CHN_TP_TRAS] = ck(42000, rate);
    tset[rate][CHN_TP_TRC] = ck(60000, rate);
    tset[rate][CHN_TP_TRRD] = max2(ck(5000, rate), 2);
    tset[rate][CHN_TP_TFAW] = ck(20000, rate);
    tset[rate][CHN_TP_TCCDS] = 2;
    tset[rate][CHN_TP_TCCDL] = 4;
    tset[rate][CHN_TP_TRTP] = BURST_CK - 2 + max2(ck(7500, rate), 2);
    tset[rate][CHN_TP_TRFCAB] = ck(280000, rate);
    tset[rate][CHN_TP_TRFCPB] = ck(140000, rate);
    tset[rate][CHN_TP_TPBR2PBR] = ck(90000, rate);
    tset[rate][CHN_TP_TPBR2ACT] = max2(ck(7500, rate), 2);
    tset[rate][CHN_TP_TMRW] = max2(ck(10000, rate), 5);
    tset[rate][CHN_TP_TMRD] = max2(ck(14000, rate), 5);
    tset[rate][CHN_TP_TZQLAT] = max2(ck(30000, rate), 4);
    tset[rate][CHN_TP_TCKE] = max2(ck(7500, rate), 2);
    tset[rate][CHN_TP_TXP] = max2(ck(7000, rate), 3);
    tset[rate][CHN_TP_TSR] = max2(ck(15000, rate), 2);
    tset[rate][CHN_TP_TXSR] = max2(ck(287500, rate), 2);
    tset[rate][CHN_TP_TXDSM] = (ck(64'd190_000_000, rate) + 15) / 16;
    tset[rate][CHN_TP_TWCKENL] = (rate == CHN_RATE_6400) ? 4 : ((rate == CHN_RATE_3200) ? 2 : 1);
    tset[rate][CHN_TP_TRFMPB] = ck(140000, rate);
    tset[rate][CHN_TP_TZQCAL] = ck(1_000_000, rate);
    tset[rate][CHN_TP_TFC] = ck(250000, rate);
    set_latency(rate, default_rl(rate), default_wl(rate));
    default_mrs(rate);
  endfunction

  // Mode-register list of one profile, in the PROF_MR register format
  function automatic int mr_entry(int ma, int op);
    return (1 << 31) | ((ma & 8'hFF) << 8) | (op & 8'hFF);
  endfunction

  function automatic void default_mrs(int rate);
    int bin;
    bin = freq_bin(rate);
    for (int k = 0; k < CHN_MR_ENTRIES; k++) prof_mr[rate][k] = 0;
    prof_mr[rate][0] = mr_entry(MR_WL, bin << 4);
    prof_mr[rate][1] = mr_entry(MR_RL, (bin << 4) | bin);
    prof_mr[rate][2] = mr_entry(MR_IO, 8'h31);
    prof_mr[rate][3] = mr_entry(MR_WCK, 8'h00);
  endfunction

  function automatic void load_default_sets();
    for (int r = 0; r < CHN_NUM_PROFILES; r++) default_set(r);
    sets_loaded = 1'b1;
  endfunction

  function automatic void ensure_sets();
    if (!sets_loaded) load_default_sets();
  endfunction

  // Parameter of a set in CK, tXDSM included. The sets must be loaded first (ensure_sets).
  function automatic int tp(int rate, int idx);
    if (idx == CHN_TP_TXDSM) return tset[rate][idx] * 16;
    return tset[rate][idx];
  endfunction

  // Value the device expects in an MR of a profile, -1 if the profile sets none
  function automatic int prof_mr_value(int rate, int ma);
    for (int k = 0; k < CHN_MR_ENTRIES; k++)
    if (prof_mr[rate][k][31] && ((prof_mr[rate][k] >> 8) & 8'hFF) == ma)
      return prof_mr[rate][k] & 8'hFF;
    return -1;
  endfunction

  function automatic string cmd_name(int cmd);
    case (cmd)
      CHN_CMD_NOP: return "NOP";
      CHN_CMD_ACT: return "ACT";
      CHN_CMD_RD: return "RD";
      CHN_CMD_WR: return "WR";
      CHN_CMD_PRE: return "PRE";
      CHN_CMD_PREA: return "PREA";
      CHN_CMD_REFAB: return "REFAB";
      CHN_CMD_REFPB: return "REFPB";
      CHN_CMD_RFMPB: return "RFMPB";
      CHN_CMD_MRW: return "MRW";
      CHN_CMD_MRR: return "MRR";
      CHN_CMD_CASWS: return "CASWS";
      CHN_CMD_PDE: return "PDE";
      CHN_CMD_PDX: return "PDX";
      CHN_CMD_SRE: return "SRE";
      CHN_CMD_SRX: return "SRX";
      CHN_CMD_DSE: return "DSE";
      CHN_CMD_DSX: return "DSX";
      CHN_CMD_ZQSTART: return "ZQSTART";
      CHN_CMD_ZQLATCH: return "ZQLATCH";
      CHN_CMD_OSCSTART: return "OSCSTART";
      default: return $sformatf("CMD%0d", cmd);
    endcase
  endfunction

  function automatic string tp_name(int idx);
    case (idx)
      CHN_TP_TRCD: return "tRCD";
      CHN_TP_TRPPB: return "tRPpb";
      CHN_TP_TRPAB: return "tRPab";
      CHN_TP_TRAS: return "tRAS";
      CHN_TP_TRC: return "tRC";
      CHN_TP_TRRD: return "tRRD";
      CHN_TP_TFAW: return "tFAW";
      CHN_TP_TCCDS: return "tCCD_S";
      CHN_TP_TCCDL: return "tCCD_L";
      CHN_TP_TWTRS: return "tWTR_S";
      CHN_TP_TWTRL: return "tWTR_L";
      CHN_TP_TRTW: return "tRTW";
      CHN_TP_TRTP: return "tRTP";
      CHN_TP_TWRPRE: return "tWRPRE";
      CHN_TP_TRFCAB: return "tRFCab";
      CHN_TP_TRFCPB: return "tRFCpb";
      CHN_TP_TPBR2PBR: return "tpbR2pbR";
      CHN_TP_TPBR2ACT: return "tpbR2act";
      CHN_TP_TMRW: return "tMRW";
      CHN_TP_TMRD: return "tMRD";
      CHN_TP_TMRR: return "tMRR";
      CHN_TP_TZQLAT: return "tZQLAT";
      CHN_TP_TCKE: return "tCKE";
      CHN_TP_TXP: return "tXP";
      CHN_TP_TSR: return "tSR";
      CHN_TP_TXSR: return "tXSR";
      CHN_TP_TXDSM: return "tXDSM";
      CHN_TP_TCMDPD: return "tCMDPD";
      CHN_TP_RL: return "RL";
      CHN_TP_WL: return "WL";
      CHN_TP_PHYRDEN: return "PHYRDEN";
      CHN_TP_PHYWRDATA: return "PHYWRDATA";
      CHN_TP_TWCKENL: return "tWCKENL";
      CHN_TP_TRFMPB: return "tRFMpb";
      CHN_TP_TZQCAL: return "tZQCAL";
      CHN_TP_TFC: return "tFC";
      default: return $sformatf("tp%0d", idx);
    endcase
  endfunction

  // Address map at its reset values (one XOR bit per field), bank field is {bank group, bank}
  function automatic logic [CHN_LR_W-1:0] map_line(longint laddr, bit bl16 = 1'b0, bit half = 1'b0);
    logic [CHN_LR_W-1:0] lr;
    lr = '0;
    lr[CHN_LR_HALF] = half;
    lr[CHN_LR_BL16] = bl16;
    lr[CHN_LR_COL+:CHN_COL_W] = CHN_COL_W'(laddr >> 5);
    lr[CHN_LR_ROW+:CHN_ROW_W] = CHN_ROW_W'(laddr >> 11);
    lr[CHN_LR_BANK+:CHN_BANK_W] = {laddr[1], laddr[0], laddr[4], laddr[3]};
    return lr;
  endfunction

  // Bank number is {bank group, bank}
  function automatic int bank_of(int bg, int ba);
    return (bg << CHN_BA_W) | ba;
  endfunction

  // Contents of a line never written
  function automatic logic [CHN_LINE_W-1:0] fill_line(int bank, int row, int col);
    logic [CHN_LINE_W-1:0] line;
    logic [31:0] seed;
    seed = 32'h9E37_79B9 ^ (bank << 28) ^ (row << 8) ^ col;
    for (int w = 0; w < CHN_LINE_W / 32; w++) begin
      seed = seed * 32'd1664525 + 32'd1013904223;
      line[w*32+:32] = seed ^ 32'hA5A5_0000;
    end
    return line;
  endfunction

  // Default configuration buses
  function automatic logic [CHN_CS_W-1:0] cfg_sched_default();
    logic [CHN_CS_W-1:0] c;
    c = '0;
    c[CHN_CS_WR_HI+:CHN_CS_WM_W] = CHN_CS_WM_W'(WR_HIGH);
    c[CHN_CS_WR_LO+:CHN_CS_WM_W] = CHN_CS_WM_W'(WR_LOW);
    c[CHN_CS_RD_MIN+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(RD_BATCH_MIN);
    c[CHN_CS_RD_MAX+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(RD_BATCH_MAX);
    c[CHN_CS_WR_MIN+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(WR_BATCH_MIN);
    c[CHN_CS_WR_MAX+:CHN_CS_BATCH_W] = CHN_CS_BATCH_W'(WR_BATCH_MAX);
    c[CHN_CS_STARVE+:CHN_CS_STARVE_W] = CHN_CS_STARVE_W'(STARVE_AGE);
    c[CHN_CS_CLOSE_PAGE] = 1'b1;
    c[CHN_CS_BG_INTERLEAVE] = 1'b1;
    return c;
  endfunction

  function automatic logic [CHN_CR_W-1:0] cfg_ref_default(bit per_bank = 1'b1);
    logic [CHN_CR_W-1:0] c;
    c = '0;
    c[CHN_CR_ENABLE] = 1'b1;
    c[CHN_CR_PER_BANK] = per_bank;
    c[CHN_CR_INTERVAL+:CHN_CR_INTERVAL_W] = CHN_CR_INTERVAL_W'(per_bank ? REF_INTERVAL_PB_CYCLES : REF_INTERVAL_CYCLES);
    c[CHN_CR_DEBT_LIMIT+:CHN_CR_DEBT_W] = CHN_CR_DEBT_W'(REF_DEBT_LIMIT);
    c[CHN_CR_CREDIT+:CHN_CR_DEBT_W] = CHN_CR_DEBT_W'(REF_CREDIT);
    c[CHN_CR_MR4_INTERVAL+:CHN_CR_MR4_INTERVAL_W] = CHN_CR_MR4_INTERVAL_W'(MR4_INTERVAL_CYCLES);
    c[CHN_CR_RAA_IMT+:CHN_CR_RAA_W] = CHN_CR_RAA_W'(RAA_IMT);
    c[CHN_CR_RAA_MMT+:CHN_CR_RAA_W] = CHN_CR_RAA_W'(RAA_MMT);
    c[CHN_CR_RAA_DEC_REF+:CHN_CR_RAA_W] = CHN_CR_RAA_W'(RAA_DEC_REF);
    c[CHN_CR_RAA_DEC_RFM+:CHN_CR_RAA_W] = CHN_CR_RAA_W'(RAA_DEC_RFM);
    return c;
  endfunction

  function automatic logic [CHN_CW_W-1:0] cfg_pwr_default();
    logic [CHN_CW_W-1:0] c;
    c = '0;
    c[CHN_CW_PD_IDLE+:CHN_CW_PD_IDLE_W] = CHN_CW_PD_IDLE_W'(PD_IDLE);
    c[CHN_CW_SR_IDLE+:CHN_CW_IDLE_W] = CHN_CW_IDLE_W'(SR_IDLE);
    c[CHN_CW_SRPD_IDLE+:CHN_CW_IDLE_W] = CHN_CW_IDLE_W'(SRPD_IDLE);
    c[CHN_CW_DS_IDLE+:CHN_CW_IDLE_W] = CHN_CW_IDLE_W'(DS_IDLE);
    c[CHN_CW_WAKE_COUNT+:CHN_CW_WAKE_COUNT_W] = CHN_CW_WAKE_COUNT_W'(1);
    c[CHN_CW_WCK_IDLE+:CHN_CW_WCK_IDLE_W] = CHN_CW_WCK_IDLE_W'(WCK_IDLE);
    return c;
  endfunction

  function automatic logic [CHN_CY_W-1:0] cfg_phy_default();
    logic [CHN_CY_W-1:0] c;
    c = '0;
    c[CHN_CY_OSC_THRESH+:16] = 16'(OSC_THRESH);
    c[CHN_CY_OSC_RUNTIME+:16] = 16'(OSC_RUNTIME);
    c[CHN_CY_HS_TIMEOUT+:16] = 16'(HS_TIMEOUT_CYCLES);
    return c;
  endfunction

  function automatic logic [CHN_CP_W-1:0] cfg_port_default(int rd_cap, int wr_cap);
    logic [CHN_CP_W-1:0] c;
    c = '0;
    c[CHN_CP_GUARANTEED] = 1'b1;
    c[CHN_CP_RD_RATE+:CHN_CP_RATE_W] = 16'h8000;
    c[CHN_CP_RD_BURST+:CHN_CP_BURST_W] = 8'd64;
    c[CHN_CP_WR_RATE+:CHN_CP_RATE_W] = 16'h8000;
    c[CHN_CP_WR_BURST+:CHN_CP_BURST_W] = 8'd64;
    c[CHN_CP_AGE_BOUND+:CHN_CP_AGE_W] = 12'd512;
    c[CHN_CP_RD_CAP+:CHN_CP_CAP_W] = CHN_CP_CAP_W'(rd_cap);
    c[CHN_CP_WR_CAP+:CHN_CP_CAP_W] = CHN_CP_CAP_W'(wr_cap);
    return c;
  endfunction

endpackage
