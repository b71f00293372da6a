/* Register header values for the register map testbench */

#include "../../sw/chn_dmc_regs.h"

/* Some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define NUM_PORTS 6
#define NUM_CHANNELS 2

struct header_entry {
  const char *name;
  unsigned int value;
};

static const struct header_entry fixed_entries[] = {
    {"ID", CHN_DMC_ID},
    {"CTRL", CHN_DMC_CTRL},
    {"STATUS", CHN_DMC_STATUS},
    {"INT_STATUS", CHN_DMC_INT_STATUS},
    {"INT_ENABLE", CHN_DMC_INT_ENABLE},
    {"SWITCH", CHN_DMC_SWITCH},
    {"INIT_CFG", CHN_DMC_INIT_CFG},
    {"INIT_TRESET", CHN_DMC_INIT_TRESET},
    {"INIT_TWAIT", CHN_DMC_INIT_TWAIT},
    {"HS_TIMEOUT", CHN_DMC_HS_TIMEOUT},
    {"MAP_CH_MASK", CHN_DMC_MAP_CH_MASK},
    {"MAP_BG0_MASK", CHN_DMC_MAP_BG0_MASK},
    {"MAP_BG1_MASK", CHN_DMC_MAP_BG1_MASK},
    {"MAP_BA0_MASK", CHN_DMC_MAP_BA0_MASK},
    {"MAP_BA1_MASK", CHN_DMC_MAP_BA1_MASK},
    {"MAP_POS", CHN_DMC_MAP_POS},
    {"MAP_CAPACITY", CHN_DMC_MAP_CAPACITY},
    {"SCHED_WMARK", CHN_DMC_SCHED_WMARK},
    {"SCHED_BATCH", CHN_DMC_SCHED_BATCH},
    {"SCHED_STARVE", CHN_DMC_SCHED_STARVE},
    {"SCHED_POLICY", CHN_DMC_SCHED_POLICY},
    {"REF_CTRL", CHN_DMC_REF_CTRL},
    {"REF_INTERVAL", CHN_DMC_REF_INTERVAL},
    {"REF_LIMITS", CHN_DMC_REF_LIMITS},
    {"MR4_INTERVAL", CHN_DMC_MR4_INTERVAL},
    {"RFM_RAA", CHN_DMC_RFM_RAA},
    {"PWR_CTRL", CHN_DMC_PWR_CTRL},
    {"PWR_PD_IDLE", CHN_DMC_PWR_PD_IDLE},
    {"PWR_SR_IDLE", CHN_DMC_PWR_SR_IDLE},
    {"PWR_SRPD_IDLE", CHN_DMC_PWR_SRPD_IDLE},
    {"PWR_DS_IDLE", CHN_DMC_PWR_DS_IDLE},
    {"PWR_WAKE", CHN_DMC_PWR_WAKE},
    {"PWR_WCK_IDLE", CHN_DMC_PWR_WCK_IDLE},
    {"PHY_CTRLUPD", CHN_DMC_PHY_CTRLUPD},
    {"PHY_OSC_INTERVAL", CHN_DMC_PHY_OSC_INTERVAL},
    {"PHY_OSC_THRESH", CHN_DMC_PHY_OSC_THRESH},
    {"PHY_OSC_RUNTIME", CHN_DMC_PHY_OSC_RUNTIME},
    {"GOV_CTRL", CHN_DMC_GOV_CTRL},
    {"GOV_WINDOW", CHN_DMC_GOV_WINDOW},
    {"GOV_THRESH", CHN_DMC_GOV_THRESH},
    {"CNT_SWITCHES", CHN_DMC_CNT_SWITCHES},
    {"CNT_BLACKOUT_MAX", CHN_DMC_CNT_BLACKOUT_MAX},
    {"CNT_CTRL", CHN_DMC_CNT_CTRL},
    {"ID_VALUE", CHN_DMC_ID_VALUE},
    {"ST_INIT_DONE", CHN_DMC_STATUS_INIT_DONE_SHIFT},
    {"ST_SWITCH_BUSY", CHN_DMC_STATUS_SWITCH_BUSY_SHIFT},
    {"ST_RATE", CHN_DMC_STATUS_RATE_SHIFT},
    {"ST_QUIESCENT", CHN_DMC_STATUS_QUIESCENT_SHIFT},
    {"ST_MR4_ALARM", CHN_DMC_STATUS_MR4_ALARM_SHIFT},
    {"ST_DRIFT", CHN_DMC_STATUS_DRIFT_SHIFT},
    {"ST_HS_TIMEOUT", CHN_DMC_STATUS_HS_TIMEOUT_SHIFT},
    {"INT_INIT_DONE", CHN_DMC_INT_INIT_DONE_SHIFT},
    {"INT_SWITCH_DONE", CHN_DMC_INT_SWITCH_DONE_SHIFT},
    {"INT_MR4", CHN_DMC_INT_MR4_SHIFT},
    {"INT_DRIFT", CHN_DMC_INT_DRIFT_SHIFT},
    {"INT_HS_TIMEOUT", CHN_DMC_INT_HS_TIMEOUT_SHIFT},
    {"RATE_6400", CHN_DMC_RATE_6400},
    {"RATE_3200", CHN_DMC_RATE_3200},
    {"RATE_1600", CHN_DMC_RATE_1600},
    {"TP_TRCD", CHN_DMC_TP_TRCD},
    {"TP_TRPPB", CHN_DMC_TP_TRPPB},
    {"TP_TRPAB", CHN_DMC_TP_TRPAB},
    {"TP_TRAS", CHN_DMC_TP_TRAS},
    {"TP_TRC", CHN_DMC_TP_TRC},
    {"TP_TRRD", CHN_DMC_TP_TRRD},
    {"TP_TFAW", CHN_DMC_TP_TFAW},
    {"TP_TCCDS", CHN_DMC_TP_TCCDS},
    {"TP_TCCDL", CHN_DMC_TP_TCCDL},
    {"TP_TWTRS", CHN_DMC_TP_TWTRS},
    {"TP_TWTRL", CHN_DMC_TP_TWTRL},
    {"TP_TRTW", CHN_DMC_TP_TRTW},
    {"TP_TRTP", CHN_DMC_TP_TRTP},
    {"TP_TWRPRE", CHN_DMC_TP_TWRPRE},
    {"TP_TRFCAB", CHN_DMC_TP_TRFCAB},
    {"TP_TRFCPB", CHN_DMC_TP_TRFCPB},
    {"TP_TPBR2PBR", CHN_DMC_TP_TPBR2PBR},
    {"TP_TPBR2ACT", CHN_DMC_TP_TPBR2ACT},
    {"TP_TMRW", CHN_DMC_TP_TMRW},
    {"TP_TMRD", CHN_DMC_TP_TMRD},
    {"TP_TMRR", CHN_DMC_TP_TMRR},
    {"TP_TZQLAT", CHN_DMC_TP_TZQLAT},
    {"TP_TCKE", CHN_DMC_TP_TCKE},
    {"TP_TXP", CHN_DMC_TP_TXP},
    {"TP_TSR", CHN_DMC_TP_TSR},
    {"TP_TXSR", CHN_DMC_TP_TXSR},
    {"TP_TXDSM", CHN_DMC_TP_TXDSM},
    {"TP_TCMDPD", CHN_DMC_TP_TCMDPD},
    {"TP_RL", CHN_DMC_TP_RL},
    {"TP_WL", CHN_DMC_TP_WL},
    {"TP_PHYRDEN", CHN_DMC_TP_PHYRDEN},
    {"TP_PHYWRDATA", CHN_DMC_TP_PHYWRDATA},
    {"TP_TWCKENL", CHN_DMC_TP_TWCKENL},
    {"TP_TRFMPB", CHN_DMC_TP_TRFMPB},
    {"TP_TZQCAL", CHN_DMC_TP_TZQCAL},
    {"TP_TFC", CHN_DMC_TP_TFC},
    {"TP_NUM", CHN_DMC_PROF_TP_COUNT},
    {"MR_ENTRIES", CHN_DMC_PROF_MR_COUNT},
    {"NUM_PROFILES", CHN_DMC_PROF_COUNT},
    {"LAT_MAX", CHN_DMC_PROF_LAT_MAX},
    {"PHYRDEN_MIN_6400", CHN_DMC_PROF_PHYRDEN_MIN_6400},
    {"PHYRDEN_MIN_3200", CHN_DMC_PROF_PHYRDEN_MIN_3200},
    {"PHYRDEN_MIN_1600", CHN_DMC_PROF_PHYRDEN_MIN_1600},
    {"PHYWRDATA_MIN_6400", CHN_DMC_PROF_PHYWRDATA_MIN_6400},
    {"PHYWRDATA_MIN_3200", CHN_DMC_PROF_PHYWRDATA_MIN_3200},
    {"PHYWRDATA_MIN_1600", CHN_DMC_PROF_PHYWRDATA_MIN_1600},
};

#define NUM_FIXED ((int)(sizeof(fixed_entries) / sizeof(fixed_entries[0])))
#define PORT_WORDS 7
#define PROF_WORDS 5
#define CNT_PORT_WORDS 8
#define CNT_CH_WORDS 5
#define NUM_PORT_ENTRIES (NUM_PORTS * PORT_WORDS)
#define NUM_PROF_ENTRIES (3 * PROF_WORDS)
#define NUM_CNT_PORT_ENTRIES (NUM_PORTS * CNT_PORT_WORDS)
#define NUM_CNT_CH_ENTRIES (NUM_CHANNELS * CNT_CH_WORDS)

/* Offset of an indexed register */
static unsigned int port_offset(int p, int word) {
  switch (word) {
    case 0: return CHN_DMC_PORT_CLASS(p);
    case 1: return CHN_DMC_PORT_RD_RATE(p);
    case 2: return CHN_DMC_PORT_RD_BURST(p);
    case 3: return CHN_DMC_PORT_WR_RATE(p);
    case 4: return CHN_DMC_PORT_WR_BURST(p);
    case 5: return CHN_DMC_PORT_AGE_BOUND(p);
    default: return CHN_DMC_PORT_CAP(p);
  }
}

static unsigned int prof_offset(int n, int word) {
  switch (word) {
    case 0: return CHN_DMC_PROF_TP(n, 0);
    case 1: return CHN_DMC_PROF_TP(n, CHN_DMC_PROF_TP_COUNT - 1);
    case 2: return CHN_DMC_PROF_CTRL(n);
    case 3: return CHN_DMC_PROF_MR(n, 0);
    default: return CHN_DMC_PROF_MR(n, CHN_DMC_PROF_MR_COUNT - 1);
  }
}

static unsigned int cnt_port_offset(int p, int word) {
  switch (word) {
    case 0: return CHN_DMC_CNT_RD_BYTES_LO(p);
    case 1: return CHN_DMC_CNT_RD_BYTES_HI(p);
    case 2: return CHN_DMC_CNT_WR_BYTES_LO(p);
    case 3: return CHN_DMC_CNT_WR_BYTES_HI(p);
    case 4: return CHN_DMC_CNT_LAT_SUM_LO(p);
    case 5: return CHN_DMC_CNT_LAT_SUM_HI(p);
    case 6: return CHN_DMC_CNT_LAT_COUNT(p);
    default: return CHN_DMC_CNT_LAT_MAX(p);
  }
}

static unsigned int cnt_ch_offset(int c, int word) {
  switch (word) {
    case 0: return CHN_DMC_CNT_RES_ACTIVE(c);
    case 1: return CHN_DMC_CNT_RES_PD(c);
    case 2: return CHN_DMC_CNT_RES_SR(c);
    case 3: return CHN_DMC_CNT_RES_SRPD(c);
    default: return CHN_DMC_CNT_RES_DS(c);
  }
}

/* Number of values the testbench compares */
int header_count(void) {
  return NUM_FIXED + NUM_PORT_ENTRIES + NUM_PROF_ENTRIES + NUM_CNT_PORT_ENTRIES +
         NUM_CNT_CH_ENTRIES;
}

/* Value number idx, in the testbench's order */
int header_value(int idx) {
  if (idx < 0) return -1;
  if (idx < NUM_FIXED) return (int)fixed_entries[idx].value;
  idx -= NUM_FIXED;
  if (idx < NUM_PORT_ENTRIES) return (int)port_offset(idx / PORT_WORDS, idx % PORT_WORDS);
  idx -= NUM_PORT_ENTRIES;
  if (idx < NUM_PROF_ENTRIES) return (int)prof_offset(idx / PROF_WORDS, idx % PROF_WORDS);
  idx -= NUM_PROF_ENTRIES;
  if (idx < NUM_CNT_PORT_ENTRIES)
    return (int)cnt_port_offset(idx / CNT_PORT_WORDS, idx % CNT_PORT_WORDS);
  idx -= NUM_CNT_PORT_ENTRIES;
  if (idx < NUM_CNT_CH_ENTRIES) return (int)cnt_ch_offset(idx / CNT_CH_WORDS, idx % CNT_CH_WORDS);
  return -1;
}

/* Name of a fixed value, empty for indexed registers */
const char *header_name(int idx) {
  if (idx >= 0 && idx < NUM_FIXED) return fixed_entries[idx].name;
  return "";
}

/* Number of fixed values ahead of the indexed registers */
int header_fixed_count(void) { return NUM_FIXED; }

#ifdef __cplusplus
}
#endif
