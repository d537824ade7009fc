/* ============================================================================
 * lq_ref.c : transaction-level reference model of the switch
 * ============================================================================
 */
#include <dlfcn.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lq_ref.h"
#include "lq_ref_sched.h"
#include "lq_ref_shaper.h"
#include "../../sw/lq_regs.h"

/* ============================================================================
 * Assumptions where the interface specification is silent
 * ============================================================================
 * The reference model description, section 5, gives the question behind
 * each switch.
 */
#ifndef LQ_REF_SHIFT_EXACT
#define LQ_REF_SHIFT_EXACT 0 /* 1: negative k compares o x 2^-k < S - U instead of o < (S - U) >> -k */
#endif
#ifndef LQ_REF_DESC_BEFORE_THRESH
#define LQ_REF_DESC_BEFORE_THRESH 0 /* 1: a copy refused by both counts as DESC */
#endif
#ifndef LQ_REF_LEARN_WHEN_PORT_OFF
#define LQ_REF_LEARN_WHEN_PORT_OFF 1 /* frames of a non-forwarding port still issue learn requests */
#endif
#ifndef LQ_REF_FILTER_COUNT_AFTER_HEADER
#define LQ_REF_FILTER_COUNT_AFTER_HEADER 1 /* filter counters see only frames past PORT_OFF, VLAN, NO_DEST */
#endif
#ifndef LQ_REF_TX_DISABLE_HOLDS
#define LQ_REF_TX_DISABLE_HOLDS 1 /* a disabled transmit MAC keeps its queues like a transmit reset */
#endif

/* ============================================================================
 * Sizes and timing windows
 * ============================================================================
 */
#define PORTS        11
#define ETH_PORTS    10
#define HOST         10
#define CLASSES      8
#define QUEUES       88
#define CHUNKS       16384
#define CHUNK_BYTES  32
#define HELD_BACK    288
#define MAC_SETS     2048
#define MAC_WAYS     4
#define STR_SETS     256
#define STR_WAYS     4
#define GROUPS       256
#define VIDS         4096
#define REG_WORDS    0x4000
#define MAX_BYTES    4096
#define MAC_RUNT_MAX 36 /* longest runt, with FCS, that the MAC drops itself */

#define T_INF        ((int64_t)1 << 61)
#define CORE_PS      3003
#define PPM_TOL      2e-4
#define ORDER_PS     (25 * CORE_PS)       /* pins closer than this can be 24 cycles apart in the core */
#define COMMIT_PS    (80 * CORE_PS)       /* last byte to commit */
#define LEARN_PS     2000000              /* commit to table update, learn queue included */
#define HEADER_PS    (100 * CORE_PS)      /* header bytes to decision */
#define CHARGE_PS    (24 * CORE_PS)       /* last byte to the last chunk charged */
#define WALKED       T_INF                /* dropped chunks free again: unknown until the buffer is quiet */
#define QUIET_PS     ((int64_t)(2400 * CORE_PS * (1.0 + PPM_TOL))) /* quiet buffer to every dropped chunk free */
#define RX_LONGEST_PS ((int64_t)((8 + 2047) * 8000 * (1.0 + PPM_TOL)) + 1000000) /* SFD to report, any port */
#define RES_GRACE_PS 2000000              /* removal after the age passes the bound */
#define TX_SEEN_PS   (10 * CORE_PS)       /* transmit reset assertion until selection stops */
#define LEAD_PS      2000000              /* reset of LQ_TSEL_LEAD */
#define FREE_PS      ((int64_t)(30000 * CORE_PS * (1.0 + PPM_TOL))) /* commit to every chunk of a dropped frame free */
#define HAZARD_PS    ((int64_t)(6000 * CORE_PS * (1.0 + PPM_TOL)) + 64 * CORE_PS) /* events before that spoil it */
#define DESC_FREE_PS (3 * CORE_PS)        /* dequeue to the descriptor free, one cycle of margin */
#define KEEP_PS      1000000000           /* released copies and frames kept this long for past windows */
#define NARROW_PS    900000000            /* free admissions decided again up to this long after */
#define WRITTEN_PS   600000               /* last byte to the last chunk written */
#define TX_REPORT_PS 1000000              /* frame end at the pins until the model has it */
#define HOST_OFF_PS  1000000              /* host transmit enable write until the egress sees it */
#define HOST_HAND_PS 2000000              /* last byte to the host port, per copy queued ahead */

enum { ADM_NO, ADM_YES, ADM_MAYBE };
enum { FATE_QUEUED, FATE_SENT, FATE_RESDROP, FATE_ABORTED, FATE_GONE, FATE_STEPDROP, FATE_TXLOST, FATE_REFUSED };
enum { TX_KEPT, TX_RESET, TX_DISABLE };
enum { TRI_NO = 0, TRI_YES = 1, TRI_MAYBE = 2 };
enum { KIND_NONE, KIND_RW, KIND_CONST, KIND_COUNTER, KIND_STATE, KIND_WO };

/* ============================================================================
 * Records
 * ============================================================================
 */
struct frame;

typedef struct copy {
  struct frame *frame;
  int           port;
  int           queue;
  int           adm;
  int           refuse_mask; /* bit 0 threshold, bit 1 descriptors */
  int           egress_len;  /* stored length after the tag edit, before padding */
  int           over_sdu;    /* longer than its queue maximum SDU: never appended */
  int           fate;
  int           res_optional;
  int           step_drop; /* SCHED_MAYBE or SCHED_SURE: discarded by a time step */
  int           tx_lost;   /* may have been lost whole: TX_RESET or TX_DISABLE */
  int           charge_only; /* of a frame dropped at commit: charged while written, never queued */
  int           sent_known;
  int           overtaken; /* passed out of order by a later copy, already reported */
  int64_t       sent_sfd;
  int64_t       order_lo;  /* earliest release from the queue order, valid for order_pass */
  int64_t       order_sfd; /* earliest SFD from the queue order, valid for order_pass */
  int           lead_ok;   /* sent with no time step or hold change since its commit */
  int           order_pass;
  int64_t       release_lo;
  int64_t       release_hi;
  uint8_t      *expect;
  uint8_t      *expect_yellow; /* the same copy marked drop eligible, while the colour is free */
  int           expect_len;
  struct copy  *next; /* queue order */
} copy_t;

typedef struct {
  uint32_t address;
  int32_t  lo;
  int32_t  hi;
} contrib_t;

typedef struct frame {
  int       id;
  int       port;
  int64_t   sfd;
  int64_t   end;
  int64_t   commit_lo;
  int64_t   commit_hi;
  int64_t   decide_lo;
  int64_t   decide_hi;
  int       stored_len;
  uint8_t  *stored;
  int       tags;
  int       vid;
  int       pcp;
  int       dei;
  int       klass;
  int       ptp;
  int       chunks;
  int       ppd;
  int       rx_drop;    /* dropped at commit for its receive status */
  int       header_drop; /* dropped for PORT_OFF, VLAN or NO_DEST, or a runt of no header */
  int64_t   drop_free_hi; /* latest instant its chunks can still be charged once dropped */
  int       unsure_set; /* destination lookup raced a table change */
  int       handle;
  int       psfp_drop;
  int       psfp_reasons;
  int       yellow;
  int       pass_lo;
  int       pass_hi;
  int       copy_count;
  copy_t   *copies[PORTS];
  int       contrib_count;
  contrib_t contrib[4 * PORTS + 4];
} frame_t;

typedef struct {
  int      valid;
  uint64_t mac;
  int      vid;
  int      data; /* [3:0] port [11:4] group [12] is group [13] static [14] age */
  int64_t  last_refresh;
  int64_t  change_lo;
  int64_t  change_hi;
  int      prev_valid;
  int      prev_data;
  int      learned;
} mac_entry_t;

typedef struct {
  int      valid;
  uint64_t mac;
  int      vid;
  int      source;
  int      handle;
} str_entry_t;

typedef struct {
  copy_t *head;
  copy_t *tail;
  int     held;
} queue_t;

/* ============================================================================
 * State
 * ============================================================================
 */
static int          has_psfp;
static int          has_cbs;
static uint32_t     regs[REG_WORDS];
static uint32_t     dont_care[REG_WORDS];
static uint8_t      unknown_now[REG_WORDS];
static int64_t      rx_busy_ps; /* latest commit of a frame in, or a receive loss */
static int64_t      pool_set_ps; /* last change of LQ_BUF_DT_SHIFT or a reserve */
static int64_t      count_lo[REG_WORDS];
static int64_t      count_hi[REG_WORDS];
static int64_t      now_ps;
static int64_t      last_age_scan;
static mac_entry_t  mac_table[MAC_SETS * MAC_WAYS];
static str_entry_t  str_table[STR_SETS * STR_WAYS];
static uint32_t     vlan_table[VIDS];
static uint32_t     group_table[GROUPS];
static queue_t      queues[QUEUES];
static int          tx_hold[PORTS];
static int          tx_cut[PORTS];
static int          tx_lost_sure[PORTS];
static int64_t      fwd_learned_lo, fwd_learned_hi;
static int64_t      fwd_aged_lo, fwd_aged_hi;
static int64_t      fwd_learn_fail;
static uint32_t     shaper_enable[PORTS];
static int64_t      lead_max_ps[PORTS];
static int          order_pass;
static frame_t    **frames;
static int          frame_count;
static int          frame_capacity;
static copy_t     **live;
static int          live_count;
static int          live_capacity;
static int64_t      tx_last_end[PORTS];
static int64_t      tx_hold_changed[PORTS];
static int64_t      lead_break_ps[PORTS]; /* last time step, set or hold change seen by the port */
static int64_t      drop_hazard_ps;       /* last time step, set, 1G transmit reset or enable clear */
static int64_t      step_seen_ps;         /* last time step or set */
static frame_t    **dropping;             /* frames whose chunks may go to the shared use as dropped */
static int          dropping_count;
static int          dropping_capacity;
static int64_t      host_off_since;
static char         error_text[1024];
static char         status_text[1024];
static int          status_count;

/* ============================================================================
 * Helpers
 * ============================================================================
 */
static void set_error(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(error_text, sizeof error_text, format, args);
  va_end(args);
}

/* A condition the model cannot predict is reported, never guessed. */
static void unmodelled(const char *format, ...) {
  va_list args;
  status_count++;
  if (status_count > 1) return;
  va_start(args, format);
  vsnprintf(status_text, sizeof status_text, format, args);
  va_end(args);
}

void lq_ref_unmodelled(const char *text) { unmodelled("%s", text); }

static uint32_t reg(uint32_t address) { return regs[(address >> 2) & (REG_WORDS - 1)]; }

static void count(uint32_t address, int lo, int hi) {
  count_lo[address >> 2] += lo;
  count_hi[address >> 2] += hi;
}

static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }
static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }

static int port_byte_ps(int port) {
  if (port < 8) return 8000;
  if (port < HOST) return 800;
  return CORE_PS / 8;
}

static uint32_t mac_port_reg(int port, uint32_t offset) { return LQ_UNIT_MAC + LQ_MAC_PORT(port) + offset; }
static uint32_t parse_reg(int port, uint32_t offset) { return LQ_UNIT_PARSE + LQ_PARSE_PORT(port) + offset; }
static uint32_t fwd_port_cfg(int port) { return reg(LQ_UNIT_FWD + LQ_FWD_PORT(port)); }
static uint32_t egr_reg(int port, uint32_t offset) { return LQ_UNIT_EGR + LQ_EGR_PORT(port) + offset; }

/* zlib is loaded on first use, so a file list needs no linker option */
typedef unsigned long (*crc32_function_t)(unsigned long crc, const unsigned char *buffer, unsigned int length);

static uint32_t fcs_of(const uint8_t *bytes, int length) {
  static crc32_function_t function;
  if (function == NULL) {
    void *library = dlopen("libz.so.1", RTLD_NOW | RTLD_GLOBAL);
    if (library == NULL) library = dlopen("libz.so", RTLD_NOW | RTLD_GLOBAL);
    if (library != NULL) function = (crc32_function_t)dlsym(library, "crc32");
    if (function == NULL) {
      fprintf(stderr, "lq_ref: zlib crc32 not found: %s\n", dlerror());
      exit(2);
    }
  }
  return (uint32_t)function(0, bytes, (unsigned int)length);
}

static uint64_t read_mac(const uint8_t *bytes) {
  uint64_t value = 0;
  for (int i = 0; i < 6; i++) value = value << 8 | bytes[i];
  return value;
}

/* ============================================================================
 * Table hashes, from the set hash definitions
 * ============================================================================
 */
int lq_ref_mac_hash(uint64_t mac, int vid) {
  uint64_t low = (mac & 0xFFFFFFFFFFFFull) | ((uint64_t)(vid & 0xFFF) << 48);
  int      hash = 0;
  for (int i = 0; i < 6; i++) hash ^= (int)((low >> (11 * i)) & 0x7FF);
  return hash;
}

int lq_ref_str_hash(uint64_t mac, int vid, int source) {
  uint64_t key = (mac & 0xFFFFFFFFFFFFull) | ((uint64_t)(vid & 0xFFF) << 48) | ((uint64_t)(source & 1) << 60);
  int      hash = 0;
  for (int i = 0; i < 8; i++) hash ^= (int)((key >> (8 * i)) & 0xFF);
  return hash;
}

/* ============================================================================
 * Register map
 * ============================================================================
 */
typedef struct {
  int      kind;
  uint32_t mask;
  uint32_t reset;
} reg_info_t;

static reg_info_t info(int kind, uint32_t mask, uint32_t reset) {
  reg_info_t result = {kind, mask, reset};
  return result;
}

static reg_info_t reg_lookup(uint32_t address) {
  uint32_t unit   = address & 0xF000u;
  uint32_t offset = address & 0x0FFFu;
  if (address & 3u) return info(KIND_NONE, 0, 0);

  switch (unit) {
    case LQ_UNIT_CSR:
      switch (offset) {
        case LQ_ID:         return info(KIND_CONST, ~0u, LQ_ID_VALUE);
        case LQ_CAPABILITY: return info(KIND_STATE, ~0u, 0);
        case LQ_STATUS:     return info(KIND_CONST, 1u, 1u);
        case LQ_SCRATCH:    return info(KIND_RW, ~0u, 0);
        case LQ_IRQ_MASK:   return info(KIND_RW, 0x1FFFu, 0);
        case LQ_HOST_CTRL:  return info(KIND_RW, 0x3u, 0x3u);
        default:            return info(KIND_NONE, 0, 0);
      }

    case LQ_UNIT_MAC: {
      int port = (int)(offset >> 8);
      uint32_t local = offset & 0xFFu;
      if (port >= ETH_PORTS) return info(KIND_NONE, 0, 0);
      if (local == LQ_MAC_CTRL) return info(KIND_RW, 0x3u, 0x3u);
      if (local == LQ_MAC_MAXLEN) return info(KIND_RW, 0x7FFu, 1522u);
      if (local == LQ_MAC_STATUS) return info(KIND_STATE, 0x3u, 0);
      if (local >= LQ_MAC_RMON && local < LQ_MAC_RMON + 4u * LQ_RMON_COUNT) {
        int index = (int)(local - LQ_MAC_RMON) >> 2;
        if (index == LQ_RMON_RX_OVERFLOW || index == LQ_RMON_RX_PREAMBLE || index <= LQ_RMON_TX_ABORT)
          return info(KIND_COUNTER, ~0u, 0);
      }
      return info(KIND_NONE, 0, 0);
    }

    case LQ_UNIT_PARSE:
      if (offset < 0x10u * PORTS) {
        uint32_t local = offset & 0xFu;
        if (local == LQ_PARSE_CFG) return info(KIND_RW, 0x7FFFu, 0x0001u);
        if (local == LQ_PARSE_PCP_MAP) return info(KIND_RW, 0xFFFFFFu, 0xFAC688u);
        return info(KIND_NONE, 0, 0);
      }
      switch (offset) {
        case LQ_PARSE_PTP_ETYPE: return info(KIND_RW, 0xFFFFu, 0x88F7u);
        case LQ_PARSE_STAG_TPID: return info(KIND_RW, 0xFFFFu, 0x88A8u);
        default: break;
      }
      if (!has_psfp) return info(KIND_NONE, 0, 0);
      switch (offset) {
        case LQ_STR_KEY0:   return info(KIND_RW, ~0u, 0);
        case LQ_STR_KEY1:   return info(KIND_RW, 0x1FFFFFFFu, 0);
        case LQ_STR_DATA:   return info(KIND_RW, 0xFFu, 0);
        case LQ_STR_CMD:    return info(KIND_WO, 0, 0);
        case LQ_STR_STATUS: return info(KIND_STATE, 0x03FF0007u, 0);
        default:            return info(KIND_NONE, 0, 0);
      }

    case LQ_UNIT_FWD:
      if (offset >= LQ_FWD_PORT(0) && offset < LQ_FWD_PORT(PORTS)) return info(KIND_RW, 0x7u, 0x7u);
      switch (offset) {
        case LQ_FWD_CTRL:       return info(KIND_RW, 0x3u, 0x3u);
        case LQ_FWD_AGE_STEP:   return info(KIND_RW, 0xFFFFFFu, 0x10000u);
        case LQ_MACT_KEY0:      return info(KIND_RW, ~0u, 0);
        case LQ_MACT_KEY1:      return info(KIND_RW, 0x0FFFFFFFu, 0);
        case LQ_MACT_DATA:      return info(KIND_RW, 0xFFFFu, 0);
        case LQ_MACT_CMD:       return info(KIND_WO, 0, 0);
        case LQ_MACT_STATUS:    return info(KIND_STATE, 0x1FFF0007u, 0);
        case LQ_VLAN_ADDR:      return info(KIND_RW, 0xFFFu, 0);
        case LQ_VLAN_DATA:      return info(KIND_RW, 0x07FF07FFu, 0);
        case LQ_VLAN_CMD:       return info(KIND_WO, 0, 0);
        case LQ_VLAN_STATUS:    return info(KIND_CONST, 1u, 0);
        case LQ_GRP_ADDR:       return info(KIND_RW, 0xFFu, 0);
        case LQ_GRP_DATA:       return info(KIND_RW, 0x7FFu, 0);
        case LQ_GRP_CMD:        return info(KIND_WO, 0, 0);
        case LQ_GRP_STATUS:     return info(KIND_CONST, 1u, 0);
        case LQ_FWD_LEARNED:    return info(KIND_STATE, ~0u, 0);
        case LQ_FWD_LEARN_FAIL: return info(KIND_STATE, ~0u, 0);
        case LQ_FWD_ENTRIES:    return info(KIND_STATE, ~0u, 0);
        case LQ_FWD_AGED:       return info(KIND_STATE, ~0u, 0);
        default:                return info(KIND_NONE, 0, 0);
      }

    case LQ_UNIT_PSFP: {
      uint32_t mask, reset;
      int      kind = lq_psfp_reg_kind(address, &mask, &reset);
      return info(kind < 0 ? KIND_NONE : kind, mask, reset);
    }

    case LQ_UNIT_BUF:
      if (offset >= LQ_BUF_RES_CHUNK(0) && offset < LQ_BUF_RES_CHUNK(QUEUES)) return info(KIND_RW, 0x7FFFu, 0);
      if (offset >= LQ_BUF_RES_DESC(0) && offset < LQ_BUF_RES_DESC(QUEUES)) return info(KIND_RW, 0x7FFu, 0);
      if (offset >= LQ_BUF_Q_CHUNKS(0) && offset < LQ_BUF_Q_CHUNKS(QUEUES)) return info(KIND_STATE, 0x7FFFu, 0);
      if (offset >= LQ_BUF_MAX_SDU(0) && offset < LQ_BUF_MAX_SDU(QUEUES)) return info(KIND_RW, 0x7FFu, 0);
      if (offset >= LQ_BUF_DROP(0, 0) && offset < LQ_BUF_DROP(PORTS, 0)) {
        int reason = (int)((offset - LQ_BUF_DROP(0, 0)) & 0x7Fu) >> 2;
        if (reason >= (int)LQ_REASON_FCS && reason <= (int)LQ_REASON_PPD) return info(KIND_COUNTER, ~0u, 0);
        if (reason == (int)LQ_REASON_QUEUE_SDU) return info(KIND_COUNTER, ~0u, 0);
        return info(KIND_NONE, 0, 0);
      }
      if (offset >= LQ_BUF_COPY_DROP(0, 0) && offset < LQ_BUF_COPY_DROP(PORTS, 0)) return info(KIND_COUNTER, ~0u, 0);
      switch (offset) {
        case LQ_BUF_SHARED_USED: return info(KIND_STATE, 0x7FFFu, 0);
        case LQ_BUF_DT_SHIFT:    return info(KIND_RW, 0xFu, 0);
        case LQ_BUF_LOW_MARK:    return info(KIND_RW, 0x7FFFu, 256u);
        default:                 return info(KIND_NONE, 0, 0); /* LQ_BUF_FREE: prefetched chunks unknown */
      }

    case LQ_UNIT_OQ:
      if (offset < LQ_OQ_BOUND(QUEUES)) return info(KIND_RW, 0xFFFFFFu, 0);
      if (offset >= LQ_OQ_RES_DROPS(0) && offset < LQ_OQ_RES_DROPS(QUEUES)) return info(KIND_COUNTER, ~0u, 0);
      if (offset >= LQ_OQ_DEPTH(0) && offset < LQ_OQ_DEPTH(QUEUES)) return info(KIND_STATE, 0xFFFu, 0);
      return info(KIND_NONE, 0, 0);

    case LQ_UNIT_GATE: {
      /* gate lists are not modelled yet, only the fixed states */
      int port = (int)(offset >> 7);
      if (port < PORTS && (offset & 0x7Fu) == LQ_GATE_CTRL) return info(KIND_RW, 0xFF01u, 0xFF00u);
      return info(KIND_NONE, 0, 0);
    }

    case LQ_UNIT_EGR: {
      int port = (int)(offset >> 4);
      uint32_t local = offset & 0xFu;
      if (port >= PORTS) return info(KIND_NONE, 0, 0);
      if (local == LQ_EGR_CFG) return info(KIND_RW, 0x1u, 0);
      if (local == LQ_EGR_PCP_MAP) return info(KIND_RW, 0xFFFFFFu, 0xFAC688u);
      if (local == LQ_EGR_STEP_DROPS) return info(KIND_COUNTER, ~0u, 0);
      if (local == LQ_EGR_ABORTS) return info(KIND_COUNTER, ~0u, 0);
      return info(KIND_NONE, 0, 0);
    }

    default:
      /* time base and timestamps, shaper: not modelled */
      return info(KIND_NONE, 0, 0);
  }
}

/* ============================================================================
 * Queues, copies and holding
 * ============================================================================
 */
static int gate_fixed_closed(int port, int klass) {
  uint32_t control = reg(LQ_UNIT_GATE + LQ_GATE_PORT(port) + LQ_GATE_CTRL);
  if (control & 1u) return 0;
  return ((control >> (8 + klass)) & 1u) == 0;
}

/* The host port drains its queues while its transmit is disabled, and the
 * egress discards what it hands over (section 14.2). */
static int port_tx_held(int port) {
  if (tx_hold[port]) return 1;
  if (LQ_REF_TX_DISABLE_HOLDS && port != HOST) return (reg(mac_port_reg(port, LQ_MAC_CTRL)) & 2u) == 0;
  return 0;
}

static int host_tx_off(void) { return (reg(LQ_HOST_CTRL) & 2u) == 0; }

static int queue_held(int queue) { return port_tx_held(queue / CLASSES) || gate_fixed_closed(queue / CLASSES, queue % CLASSES); }

static int copy_in_queue(const copy_t *copy) {
  return copy->adm != ADM_NO && copy->fate == FATE_QUEUED && copy->frame->ppd != TRI_YES &&
         copy->frame->psfp_drop != TRI_YES;
}

static int copy_optional(const copy_t *copy) {
  return copy->adm == ADM_MAYBE || copy->frame->ppd == TRI_MAYBE || copy->res_optional ||
         copy->frame->psfp_drop == TRI_MAYBE || copy->step_drop == SCHED_MAYBE || copy->tx_lost;
}

/* Called after any register write or hold change: a queue that starts to
 * drain lets its copies be released from now on. */
static void update_holds(void) {
  for (int queue = 0; queue < QUEUES; queue++) {
    int held = queue_held(queue);
    if (queues[queue].held != held) tx_hold_changed[queue / CLASSES] = lead_break_ps[queue / CLASSES] = now_ps;
    if (queues[queue].held && !held) {
      for (copy_t *copy = queues[queue].head; copy != NULL; copy = copy->next)
        if (copy->release_lo >= T_INF) copy->release_lo = now_ps;
    }
    queues[queue].held = held;
  }
}

static void live_add(copy_t *copy) {
  if (live_count == live_capacity) {
    live_capacity = live_capacity ? 2 * live_capacity : 1024;
    live = (copy_t **)realloc(live, sizeof *live * (size_t)live_capacity);
  }
  live[live_count++] = copy;
}

/* Insert in commit order, so a frame whose outcome became free later still
 * sits where it would have been appended. */
static void queue_insert(copy_t *copy) {
  queue_t *queue = &queues[copy->queue];
  copy->next = NULL;
  if (queue->tail == NULL) {
    queue->head = queue->tail = copy;
    return;
  }
  if (queue->tail->frame->commit_lo <= copy->frame->commit_lo) {
    queue->tail->next = copy;
    queue->tail       = copy;
    return;
  }
  copy_t **link = &queue->head;
  while (*link != NULL && (*link)->frame->commit_lo <= copy->frame->commit_lo) link = &(*link)->next;
  copy->next = *link;
  *link      = copy;
  if (copy->next == NULL) queue->tail = copy;
}

static void queue_remove(copy_t *copy) {
  queue_t *queue = &queues[copy->queue];
  copy_t **link  = &queue->head;
  copy_t  *prev  = NULL;
  while (*link != NULL && *link != copy) {
    prev = *link;
    link = &(*link)->next;
  }
  if (*link == NULL) return;
  *link = copy->next;
  if (queue->tail == copy) queue->tail = prev;
  copy->next = NULL;
}

/* ============================================================================
 * Counter contributions of one frame's outcome
 * ============================================================================
 * Outcomes that are still free widen only the upper bound. When an outcome is
 * settled the frame's contributions are taken back and recomputed.
 */
static void contrib_add(frame_t *frame, uint32_t address, int lo, int hi) {
  for (int i = 0; i < frame->contrib_count; i++) {
    if (frame->contrib[i].address == address) {
      frame->contrib[i].lo += lo;
      frame->contrib[i].hi += hi;
      return;
    }
  }
  if (frame->contrib_count == (int)(sizeof frame->contrib / sizeof frame->contrib[0])) return;
  frame->contrib[frame->contrib_count].address = address;
  frame->contrib[frame->contrib_count].lo      = lo;
  frame->contrib[frame->contrib_count].hi      = hi;
  frame->contrib_count++;
}

static void frame_account(frame_t *frame) {
  int      admitted = 0;
  int      maybe    = 0;
  int      last_sure_reason = 0;
  int      maybe_reasons = 0;
  uint32_t drop_base = LQ_UNIT_BUF + LQ_BUF_DROP(frame->port, 0);

  for (int i = 0; i < frame->contrib_count; i++)
    count(frame->contrib[i].address, -frame->contrib[i].lo, -frame->contrib[i].hi);
  frame->contrib_count = 0;

  /* a filter's PASS counts the frames it keeps */
  if (frame->handle >= 0) {
    lq_psfp_pass(frame->handle, -frame->pass_lo, -frame->pass_hi);
    frame->pass_lo = frame->pass_hi = 0;
    if (frame->psfp_drop != TRI_YES) {
      int kept_lo = frame->psfp_drop == TRI_NO && frame->ppd == TRI_NO, kept_hi = frame->ppd != TRI_YES;
      int any_lo = 0, any_hi = 0;
      for (int i = 0; i < frame->copy_count; i++) {
        any_lo |= frame->copies[i]->adm == ADM_YES;
        any_hi |= frame->copies[i]->adm != ADM_NO;
      }
      frame->pass_lo = kept_lo && any_lo;
      frame->pass_hi = kept_hi && any_hi;
    }
    lq_psfp_pass(frame->handle, frame->pass_lo, frame->pass_hi);
  }

  /* A refused copy counts at the decision, also when the frame is then
   * dropped for its receive status, SDU or METER. A frame that its stream
   * gate may drop, or whose destinations are free, may never be decided. */
  int undecided = frame->unsure_set || (frame->psfp_drop != TRI_NO && ((frame->psfp_reasons >> LQ_REASON_SGATE) & 1));
  for (int i = 0; i < frame->copy_count; i++) {
    copy_t  *copy = frame->copies[i];
    uint32_t copy_base = LQ_UNIT_BUF + LQ_BUF_COPY_DROP(copy->port, 0);
    int      sure = copy->adm == ADM_NO && (copy->refuse_mask & 3) != 3 && !undecided;
    if (copy->adm == ADM_YES) continue;
    if (copy->refuse_mask & 1) contrib_add(frame, copy_base + 0, sure, 1);
    if (copy->refuse_mask & 2) contrib_add(frame, copy_base + 4, sure, 1);
  }
  int decided = frame->contrib_count;
  if (frame->rx_drop) {
    for (int i = 0; i < frame->contrib_count; i++)
      count(frame->contrib[i].address, frame->contrib[i].lo, frame->contrib[i].hi);
    return;
  }

  /* a stream gate or meter drop comes before admission */
  if (frame->psfp_drop != TRI_NO) {
    int single = (frame->psfp_reasons & (frame->psfp_reasons - 1)) == 0;
    for (int reason = 1; reason < 32; reason++)
      if ((frame->psfp_reasons >> reason) & 1)
        contrib_add(frame, drop_base + 4u * (uint32_t)reason, frame->psfp_drop == TRI_YES && single, 1);
    if (frame->psfp_drop == TRI_YES) {
      for (int i = 0; i < frame->contrib_count; i++)
        count(frame->contrib[i].address, frame->contrib[i].lo, frame->contrib[i].hi);
      return;
    }
  }

  for (int i = 0; i < frame->copy_count; i++) {
    copy_t  *copy = frame->copies[i];
    uint32_t copy_base = LQ_UNIT_BUF + LQ_BUF_COPY_DROP(copy->port, 0);
    int      mask = copy->refuse_mask;
    int      sure = copy->adm == ADM_NO;

    if (copy->adm == ADM_YES) admitted = 1;
    if (copy->adm == ADM_MAYBE) maybe = 1;
    if (copy->adm != ADM_YES) {
      int both = (mask & 3) == 3;
      if (sure && !both) last_sure_reason = (mask & 1) ? LQ_REASON_THRESH : LQ_REASON_DESC;
      if (sure && both) last_sure_reason = -1;
      if (!sure) maybe_reasons |= mask;
    }
    if (copy->adm != ADM_NO && frame->ppd != TRI_NO)
      contrib_add(frame, copy_base + 8, frame->ppd == TRI_YES && copy->adm == ADM_YES, 1);
    if (copy->over_sdu && copy->adm != ADM_NO && frame->ppd != TRI_YES)
      contrib_add(frame, copy_base + 12, frame->ppd == TRI_NO && copy->adm == ADM_YES, 1);
    if (copy->fate == FATE_RESDROP) contrib_add(frame, LQ_UNIT_OQ + LQ_OQ_RES_DROPS(copy->queue), 1, 1);
    else if (copy->res_optional && copy->fate == FATE_QUEUED)
      contrib_add(frame, LQ_UNIT_OQ + LQ_OQ_RES_DROPS(copy->queue), 0, 1);
    if (copy->fate == FATE_STEPDROP) contrib_add(frame, egr_reg(copy->port, LQ_EGR_STEP_DROPS), 1, 1);
    else if (copy->step_drop == SCHED_MAYBE && copy->fate == FATE_QUEUED)
      contrib_add(frame, egr_reg(copy->port, LQ_EGR_STEP_DROPS), 0, 1);

    /* A copy lost at a transmit reset was whole in the transmit FIFO
     * (TX_ABORT), still being handed over by egress (LQ_EGR_ABORTS), or
     * both. The testbench checks that each is counted at least once. One
     * discarded at a transmit disable counts in LQ_EGR_ABORTS only. */
    if (copy->fate == FATE_TXLOST || (copy->tx_lost && copy->fate == FATE_QUEUED)) {
      contrib_add(frame, egr_reg(copy->port, LQ_EGR_ABORTS), copy->fate == FATE_TXLOST && copy->tx_lost == TX_DISABLE, 1);
      if (copy->port < ETH_PORTS && copy->tx_lost == TX_RESET)
        contrib_add(frame, mac_port_reg(copy->port, LQ_MAC_RMON + 4u * LQ_RMON_TX_ABORT), 0, 1);
    }
  }

  /* frame drop: no copy admitted, reason of the last refused destination */
  if (frame->copy_count > 0 && !admitted) {
    if (!maybe && last_sure_reason > 0) {
      contrib_add(frame, drop_base + 4u * (uint32_t)last_sure_reason, 1, 1);
    } else {
      int reasons = maybe_reasons | (last_sure_reason == LQ_REASON_THRESH ? 1 : 0) |
                    (last_sure_reason == LQ_REASON_DESC ? 2 : 0) | (last_sure_reason < 0 ? 3 : 0);
      if (reasons & 1) contrib_add(frame, drop_base + 4u * LQ_REASON_THRESH, 0, 1);
      if (reasons & 2) contrib_add(frame, drop_base + 4u * LQ_REASON_DESC, 0, 1);
    }
  }
  if ((admitted || maybe) && frame->ppd != TRI_NO)
    contrib_add(frame, drop_base + 4u * LQ_REASON_PPD, frame->ppd == TRI_YES && admitted, 1);

  /* every admitted copy longer than its queue maximum SDU */
  int kept_sure = 0, kept_maybe = 0, over_sure = 0, over_maybe = 0;
  for (int i = 0; i < frame->copy_count; i++) {
    copy_t *copy = frame->copies[i];
    if (copy->adm == ADM_NO) continue;
    if (copy->over_sdu) {
      over_maybe = 1;
      over_sure |= copy->adm == ADM_YES;
    } else {
      kept_maybe = 1;
      kept_sure |= copy->adm == ADM_YES;
    }
  }
  if (over_maybe && !kept_sure && frame->ppd != TRI_YES)
    contrib_add(frame, drop_base + 4u * LQ_REASON_QUEUE_SDU, over_sure && !kept_maybe && frame->ppd == TRI_NO, 1);

  /* admission outcomes count only if the frame passed its meter and gate */
  if (frame->psfp_drop == TRI_MAYBE)
    for (int i = decided; i < frame->contrib_count; i++) frame->contrib[i].lo = 0;

  for (int i = 0; i < frame->contrib_count; i++)
    count(frame->contrib[i].address, frame->contrib[i].lo, frame->contrib[i].hi);
}

/* ============================================================================
 * Buffer occupancy bounds at a time window
 * ============================================================================
 */
typedef struct {
  int64_t chunks_lo[QUEUES];
  int64_t chunks_hi[QUEUES];
  int64_t depth_lo[QUEUES];
  int64_t depth_hi[QUEUES];
  int64_t dropped_hi; /* chunks of dropped frames in the shared use */
} occupancy_t;

static int frame_may_drop(const frame_t *frame);

static void prune_live(void) {
  int kept = 0;
  for (int i = 0; i < live_count; i++) {
    copy_t *copy = live[i];
    if (copy->release_hi < now_ps - KEEP_PS) continue;
    live[kept++] = copy;
  }
  live_count = kept;
  kept = 0;
  for (int i = 0; i < dropping_count; i++) {
    frame_t *frame = dropping[i];
    if (frame->drop_free_hi < now_ps - KEEP_PS) continue;
    if (frame->end < now_ps - 2000000 && !frame_may_drop(frame)) continue;
    dropping[kept++] = frame;
  }
  dropping_count = kept;
}

/* A copy that surely exists and must leave before the copies committed
 * after it */
static int copy_sure_queued(const copy_t *copy) {
  return copy->adm == ADM_YES && copy->fate == FATE_QUEUED && !copy->charge_only && !copy->over_sdu &&
         !copy->overtaken &&
         copy->frame->ppd == TRI_NO && copy->frame->psfp_drop == TRI_NO && !copy_optional(copy);
}

/* Most lead from dequeue to SFD of the admission rules. LQ_TSEL_LEAD is
 * taken as the largest ever written, and the fixed part 200 ppm long. */
static int64_t most_lead_ps(int port) {
  if (port < 8) return max64(lead_max_ps[port], 2400000) + (int64_t)(17200000 * (1.0 + PPM_TOL));
  return max64(lead_max_ps[port], 600000) + (int64_t)(2200000 * (1.0 + PPM_TOL));
}

static int64_t least_lead_ps(int port) { return port < 8 ? 100000 : 75000; }

/* the lead holds only with no step, set or hold change since the commit */
static int lead_holds(const copy_t *copy) {
  int64_t since = copy->frame->commit_lo - 64 * CORE_PS;
  return lead_break_ps[copy->port] < since && step_seen_ps < since;
}

static int64_t port_clock_ps(int port) { return port < 8 ? 8000 : 6400; }

/* Chunks of a copy released at most by t, its SFD not before sfd_lo */
static int64_t released_most(const copy_t *copy, int64_t sfd_lo, int64_t t) {
  int64_t bytes = 0;
  if (t > sfd_lo) bytes = (int64_t)((double)(t - sfd_lo) * (1.0 + PPM_TOL) / port_byte_ps(copy->port)) + 1;
  return min64(copy->frame->chunks, (copy->port < 8 ? 8 : 9) + bytes / CHUNK_BYTES);
}

/* Chunks of a sent copy released at least by t. The recorded SFD is one
 * port clock after the true one, so counting from it is safe. */
static int64_t released_least(const copy_t *copy, int64_t t) {
  if (t < copy->sent_sfd) return 0;
  int64_t bytes = (int64_t)((double)(t - copy->sent_sfd) * (1.0 - PPM_TOL) / port_byte_ps(copy->port));
  return min64(copy->frame->chunks, 1 + bytes / CHUNK_BYTES);
}

static int copy_seen(const copy_t *copy) {
  return copy->fate == FATE_SENT && copy->sent_known && copy->port < ETH_PORTS;
}

static int64_t wire_ps(const copy_t *copy, int longest) {
  int     port  = copy->port;
  int64_t bytes = 8 + (copy->egress_len < 60 ? 60 : copy->egress_len) + 4;
  if (longest) return (int64_t)(bytes * port_byte_ps(port) * (1.0 + PPM_TOL));
  bytes += port < 8 ? 12 : 5;
  return (int64_t)(bytes * port_byte_ps(port) * (1.0 - PPM_TOL));
}

/* Earliest SFD and release of every sure copy still queued on an Ethernet
 * port. A copy not yet seen at the pins has not ended, and it starts only
 * after the sure copies committed well before it in its queue have been on
 * the wire. It is dequeued at most the most lead before its SFD, and its
 * chunks are not released before its dequeue. */
static void order_bounds(void) {
  order_pass++;
  for (int queue = 0; queue < HOST * CLASSES; queue++) {
    int64_t lead   = most_lead_ps(queue / CLASSES);
    int64_t ahead  = 0;
    int64_t first  = -1;
    copy_t *prefix = queues[queue].head;
    for (copy_t *copy = queues[queue].head; copy != NULL; copy = copy->next) {
      while (prefix != copy && prefix->frame->end <= copy->frame->end - ORDER_PS) {
        if (copy_sure_queued(prefix)) {
          if (first < 0) first = wire_ps(prefix, 1);
          ahead += wire_ps(prefix, 0);
        }
        prefix = prefix->next;
      }
      int64_t start = now_ps - TX_REPORT_PS - wire_ps(copy, 1);
      if (first >= 0) start = max64(start, now_ps - TX_REPORT_PS - first + ahead);
      copy->order_sfd  = start;
      copy->order_lo   = lead_holds(copy) ? start - lead : -T_INF;
      copy->order_pass = order_pass;
    }
  }
}

/* Residence removal, which frees a queued copy whole, no earlier than this */
static int64_t residence_floor(const copy_t *copy) {
  int64_t bound = (int64_t)(reg(LQ_UNIT_OQ + LQ_OQ_BOUND(copy->queue)) & 0xFFFFFFu) * 64000;
  if (bound == 0 || copy->fate != FATE_QUEUED) return T_INF;
  return max64(copy->release_lo, copy->frame->sfd + bound - (int64_t)(bound * PPM_TOL) - 10000);
}

/* No chunk of the copy is released before this */
static int64_t release_floor(const copy_t *copy) {
  int64_t floor = copy->release_lo;
  /* m_axis may stall a frame for any time, so a host copy has no floor */
  if (copy_seen(copy) && copy->lead_ok)
    floor = max64(floor, copy->sent_sfd - port_clock_ps(copy->port) - most_lead_ps(copy->port));
  else if (copy->order_pass == order_pass && copy_sure_queued(copy))
    floor = max64(floor, copy->order_lo);
  return min64(floor, residence_floor(copy));
}

/* Earliest SFD of a copy whose chunks leave only as its bytes are sent, or
 * -T_INF where the copy may be freed whole (host port, possible removal) */
static int64_t sending_sfd_lo(const copy_t *copy, int64_t t) {
  if (copy_seen(copy)) return copy->sent_sfd - 2 * port_clock_ps(copy->port);
  if (copy->port >= ETH_PORTS || copy->order_pass != order_pass || !copy_sure_queued(copy)) return -T_INF;
  if (residence_floor(copy) <= t) return -T_INF;
  return copy->order_sfd - 2 * port_clock_ps(copy->port);
}

/* Chunks a frame can have written by t: none ahead of its bytes */
static int64_t written_chunks(const frame_t *frame, int64_t t) {
  if (t >= frame->end) return frame->chunks;
  int64_t bytes = (int64_t)((double)(t - frame->sfd) * (1.0 + PPM_TOL) / port_byte_ps(frame->port)) + 8;
  return min64(frame->chunks, max64(0, (bytes + CHUNK_BYTES - 1) / CHUNK_BYTES));
}

/* A frame that may be dropped at commit, for any reason */
static int frame_may_drop(const frame_t *frame) {
  if (frame->rx_drop || frame->header_drop || frame->psfp_drop != TRI_NO || frame->ppd != TRI_NO) return 1;
  for (int i = 0; i < frame->copy_count; i++)
    if (frame->copies[i]->adm == ADM_YES && !frame->copies[i]->over_sdu && !frame->copies[i]->charge_only) return 0;
  return 1;
}

/* A copy whose charge, once it is dropped, is that of a frame dropped at
 * commit. Copies removed from a queue later have no release bound. */
static int copy_dropped_whole(const copy_t *copy) {
  const frame_t *frame = copy->frame;
  if (copy->fate == FATE_RESDROP || copy->fate == FATE_STEPDROP || copy->fate == FATE_TXLOST) return 0;
  if (copy->charge_only || frame->psfp_drop == TRI_YES || frame->ppd == TRI_YES || copy->fate == FATE_GONE) return 1;
  if (copy->fate != FATE_REFUSED) return 0;
  for (int i = 0; i < frame->copy_count; i++)
    if (frame->copies[i]->adm != ADM_NO && !frame->copies[i]->over_sdu) return 0;
  return 1;
}

static int64_t release_hi_of(const copy_t *copy) {
  if (copy_dropped_whole(copy)) return min64(copy->release_hi, copy->frame->drop_free_hi);
  return copy->release_hi;
}

static void threshold_cap(int64_t t_lo, int64_t t_hi, const frame_t *exclude, occupancy_t *occupancy);

static void occupancy_at(int64_t t_lo, int64_t t_hi, const frame_t *exclude, occupancy_t *occupancy) {
  memset(occupancy, 0, sizeof *occupancy);
  order_bounds();
  for (int i = 0; i < live_count; i++) {
    copy_t *copy = live[i];
    if (copy->frame == exclude || copy->adm == ADM_NO) continue;

    /* upper: charged from the decision, released at least as the bytes leave */
    if (copy->frame->decide_lo <= t_hi && release_hi_of(copy) >= t_lo) {
      int64_t chunks = written_chunks(copy->frame, t_hi);
      int     desc   = !copy->charge_only;
      if (copy_seen(copy)) {
        chunks = min64(chunks, copy->frame->chunks - released_least(copy, t_lo));
        if (t_lo > copy->sent_sfd - least_lead_ps(copy->port) + DESC_FREE_PS) desc = 0;
      }
      occupancy->chunks_hi[copy->queue] += chunks;
      occupancy->depth_hi[copy->queue] += desc;
    }

    /* lower: whole until its dequeue, then released at most as the bytes leave */
    if (copy->adm != ADM_YES || copy->frame->ppd != TRI_NO || copy->frame->psfp_drop != TRI_NO ||
        copy->charge_only || copy->overtaken || copy->frame->end + CHARGE_PS >= t_lo)
      continue;
    if (release_floor(copy) > t_hi) {
      occupancy->chunks_lo[copy->queue] += copy->frame->chunks;
      occupancy->depth_lo[copy->queue]++;
    } else {
      int64_t sfd_lo = sending_sfd_lo(copy, t_hi);
      if (sfd_lo > -T_INF) occupancy->chunks_lo[copy->queue] += copy->frame->chunks - released_most(copy, sfd_lo, t_hi);
    }
  }

  /* chunks of dropped frames, in the shared use from the last byte */
  for (int i = 0; i < dropping_count; i++) {
    frame_t *frame = dropping[i];
    if (frame == exclude || frame->end > t_hi || frame->drop_free_hi < t_lo || !frame_may_drop(frame)) continue;
    occupancy->dropped_hi += frame->chunks;
  }
  threshold_cap(t_lo, t_hi, exclude, occupancy);
}

static int64_t reserve_chunks(int queue) { return reg(LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(queue)) & 0x7FFFu; }
static int64_t reserve_desc(int queue) { return reg(LQ_UNIT_BUF + LQ_BUF_RES_DESC(queue)) & 0x7FFu; }

static int64_t shared_size(void) {
  int64_t reserved = 0;
  for (int queue = 0; queue < QUEUES; queue++) reserved += reserve_chunks(queue);
  return CHUNKS - HELD_BACK - reserved;
}

static int64_t shared_used(const int64_t *chunks) {
  int64_t used = 0;
  for (int queue = 0; queue < QUEUES; queue++) used += max64(0, chunks[queue] - reserve_chunks(queue));
  return used;
}

static int64_t port_desc_pool(int port) {
  int64_t pool = (port == 8 || port == 9) ? 2048 : 1024;
  for (int klass = 0; klass < CLASSES; klass++) pool -= reserve_desc(port * CLASSES + klass);
  return pool;
}

static int64_t port_desc_used(int port, const int64_t *depth) {
  int64_t used = 0;
  for (int klass = 0; klass < CLASSES; klass++) {
    int queue = port * CLASSES + klass;
    used += max64(0, depth[queue] - reserve_desc(queue));
  }
  return used;
}

/* shared occupancy o against T = 2^k x (S - U) */
static int below_threshold(int64_t occupancy, int64_t free_shared) {
  int shift = (int)(reg(LQ_UNIT_BUF + LQ_BUF_DT_SHIFT) & 0xFu);
  if (shift & 8) shift -= 16;
  if (free_shared < 0) free_shared = 0;
  if (shift >= 0) return occupancy < (free_shared << shift);
  if (LQ_REF_SHIFT_EXACT) return (occupancy << -shift) < free_shared;
  return occupancy < (free_shared >> -shift);
}

/* Largest shared occupancy o that the threshold admits at, with U >= o */
static int64_t admitted_shared_max(void) {
  int64_t S = shared_size(), low = 0, high = S;
  if (S <= 0 || !below_threshold(0, S)) return 0;
  while (low < high) {
    int64_t middle = (low + high + 1) / 2;
    if (below_threshold(middle, S - middle)) low = middle;
    else high = middle - 1;
  }
  return low;
}

typedef struct {
  int64_t at;
  int64_t chunks;
} edge_t;

static int edge_order(const void *a, const void *b) {
  const edge_t *x = (const edge_t *)a, *y = (const edge_t *)b;
  if (x->at != y->at) return x->at < y->at ? -1 : 1;
  return x->chunks < y->chunks ? -1 : x->chunks > y->chunks;
}

/* A queue holds at most what it held at the decision of its latest admitted
 * copy, which the threshold or the reserve bounds, plus the chunks still to
 * be charged then. Those belong to copies whose charging spans that
 * decision, so their sum is at most the largest overlap of charging spans.
 * Copies whose admission is free would otherwise pile up in the upper bound
 * of a queue held at its threshold. */
static void threshold_cap(int64_t t_lo, int64_t t_hi, const frame_t *exclude, occupancy_t *occupancy) {
  static edge_t *edges;
  static int     edge_capacity;
  int64_t        shared_max = -1;

  for (int queue = 0; queue < QUEUES; queue++) {
    int64_t reserve = reserve_chunks(queue);
    if (shared_max < 0 && occupancy->chunks_hi[queue] > reserve) shared_max = admitted_shared_max();
    if (occupancy->chunks_hi[queue] <= reserve + max64(0, shared_max)) continue;

    /* charging spans of every copy that may hold chunks in the window */
    int count = 0, settled = 1;
    for (int i = 0; i < live_count && settled; i++) {
      copy_t *copy = live[i];
      if (copy->queue != queue || copy->frame == exclude || copy->adm == ADM_NO) continue;
      if (copy->frame->decide_lo > t_hi || copy->release_hi < t_lo) continue;
      if (copy->frame->decide_lo <= pool_set_ps + HEADER_PS) settled = 0;
      if (count + 2 > edge_capacity) {
        edge_capacity = edge_capacity ? 2 * edge_capacity : 1024;
        edges = (edge_t *)realloc(edges, sizeof *edges * (size_t)edge_capacity);
      }
      edges[count].at       = copy->frame->decide_lo;
      edges[count++].chunks = copy->frame->chunks;
      edges[count].at       = copy->frame->end + CHARGE_PS;
      edges[count++].chunks = -copy->frame->chunks;
    }
    if (!settled) continue;

    int64_t spanning = 0, widest = 0;
    qsort(edges, (size_t)count, sizeof *edges, edge_order);
    for (int i = 0; i < count; i++) {
      spanning += edges[i].chunks;
      widest = max64(widest, spanning);
    }
    int64_t cap = reserve + shared_max + widest;
    if (cap < occupancy->chunks_hi[queue]) occupancy->chunks_hi[queue] = max64(cap, occupancy->chunks_lo[queue]);
  }
}

static int tri_or(int a, int b) {
  if (a == TRI_YES || b == TRI_YES) return TRI_YES;
  if (a == TRI_NO && b == TRI_NO) return TRI_NO;
  return TRI_MAYBE;
}

static int tri_of(int sure_true, int sure_false) { return sure_true ? TRI_YES : sure_false ? TRI_NO : TRI_MAYBE; }

/* Once nothing is received, committed or queued, every dropped chunk is free
 * within QUIET_PS (interface specification, section 8.3). The quiet spell
 * is taken only once a frame that began inside it would have been reported,
 * so a spell is never cut short afterwards. */
static void quiet_release(void) {
  int64_t quiet_from = rx_busy_ps;
  for (int queue = 0; queue < QUEUES; queue++)
    for (copy_t *copy = queues[queue].head; copy != NULL; copy = copy->next)
      if (copy_in_queue(copy)) return;
  for (int i = 0; i < live_count; i++)
    if (live[i]->release_hi < WALKED) quiet_from = max64(quiet_from, live[i]->release_hi);
  if (quiet_from + QUIET_PS + RX_LONGEST_PS > now_ps) return;
  for (int i = 0; i < live_count; i++)
    if (live[i]->release_hi == WALKED) live[i]->release_hi = quiet_from + QUIET_PS;
  for (int i = 0; i < dropping_count; i++)
    if (dropping[i]->drop_free_hi == WALKED) dropping[i]->drop_free_hi = quiet_from + QUIET_PS;
}

/* A time step or set, or a transmit reset or enable clear of a 1G port,
 * lifts the release bound of every dropped frame whose bound has not
 * passed, because the rules keep the bound only clear of such events. */
static void drop_hazard(void) {
  drop_hazard_ps = now_ps;
  for (int i = 0; i < dropping_count; i++)
    if (dropping[i]->drop_free_hi >= now_ps - 64 * CORE_PS) dropping[i]->drop_free_hi = WALKED;
}

/* ============================================================================
 * Admission and partial packet discard
 * ============================================================================
 */
static void admit(frame_t *frame) {
  occupancy_t occupancy;
  int64_t     S = shared_size();

  occupancy_at(frame->decide_lo, frame->decide_hi, frame, &occupancy);
  int64_t used_lo = shared_used(occupancy.chunks_lo);
  int64_t used_hi = shared_used(occupancy.chunks_hi) + occupancy.dropped_hi;

  for (int i = 0; i < frame->copy_count; i++) {
    copy_t *copy  = frame->copies[i];
    int     queue = copy->queue;
    int64_t R     = reserve_chunks(queue);
    int64_t c_lo  = occupancy.chunks_lo[queue];
    int64_t c_hi  = occupancy.chunks_hi[queue];

    int in_reserve = tri_of(c_hi < R, c_lo >= R);
    int threshold  = tri_of(below_threshold(max64(0, c_hi - R), S - used_hi),
                            !below_threshold(max64(0, c_lo - R), S - used_lo));
    int by_chunks  = tri_or(in_reserve, threshold);

    int64_t RD = reserve_desc(queue);
    int64_t pool = port_desc_pool(copy->port);
    int own_desc  = tri_of(occupancy.depth_hi[queue] < RD, occupancy.depth_lo[queue] >= RD);
    int pool_desc = tri_of(port_desc_used(copy->port, occupancy.depth_hi) < pool,
                           port_desc_used(copy->port, occupancy.depth_lo) >= pool);
    int by_desc   = tri_or(own_desc, pool_desc);

    int first  = LQ_REF_DESC_BEFORE_THRESH ? by_desc : by_chunks;
    int second = LQ_REF_DESC_BEFORE_THRESH ? by_chunks : by_desc;
    int first_bit  = LQ_REF_DESC_BEFORE_THRESH ? 2 : 1;
    int second_bit = LQ_REF_DESC_BEFORE_THRESH ? 1 : 2;

    copy->refuse_mask = 0;
    if (first == TRI_NO) {
      copy->adm         = ADM_NO;
      copy->refuse_mask = first_bit;
    } else if (first == TRI_YES && second == TRI_YES) {
      copy->adm = ADM_YES;
    } else if (first == TRI_YES && second == TRI_NO) {
      copy->adm         = ADM_NO;
      copy->refuse_mask = second_bit;
    } else {
      copy->adm = ADM_MAYBE;
      if (first == TRI_MAYBE) copy->refuse_mask |= first_bit;
      if (second != TRI_YES) copy->refuse_mask |= second_bit;
    }
  }

  /* partial packet discard at the last byte */
  occupancy_at(frame->end, frame->end + CHARGE_PS, frame, &occupancy);
  used_lo = shared_used(occupancy.chunks_lo);
  used_hi = shared_used(occupancy.chunks_hi) + occupancy.dropped_hi;
  int64_t grow_lo = 0;
  int64_t grow_hi = 0;
  int     any = 0;
  for (int i = 0; i < frame->copy_count; i++) {
    copy_t *copy = frame->copies[i];
    if (copy->adm == ADM_NO) continue;
    any = 1;
    int64_t R    = reserve_chunks(copy->queue);
    int64_t c_lo = occupancy.chunks_lo[copy->queue];
    int64_t c_hi = occupancy.chunks_hi[copy->queue];
    int64_t g_lo = max64(0, c_lo + frame->chunks - R) - max64(0, c_lo - R);
    int64_t g_hi = max64(0, c_hi + frame->chunks - R) - max64(0, c_hi - R);
    if (copy->adm == ADM_YES) grow_lo += min64(g_lo, g_hi);
    grow_hi += max64(g_lo, g_hi);
  }
  frame->ppd = TRI_NO;
  if (any && grow_hi > 0) {
    if (used_lo + grow_lo > S) frame->ppd = TRI_YES;
    else if (used_hi + grow_hi > S) frame->ppd = TRI_MAYBE;
  }
}

/* ============================================================================
 * MAC table
 * ============================================================================
 */
static int64_t age_period_ps(void) {
  int64_t step = reg(LQ_UNIT_FWD + LQ_FWD_AGE_STEP) & 0xFFFFFFu;
  if (!(reg(LQ_UNIT_FWD + LQ_FWD_CTRL) & 2u) || step == 0) return 0;
  return (int64_t)MAC_SETS * step * CORE_PS;
}

/* 1 sure present, 0 sure gone, 2 either */
static int entry_alive(const mac_entry_t *entry, int64_t t_lo, int64_t t_hi) {
  int64_t period = age_period_ps();
  if (!entry->valid) return 0;
  if (period == 0 || (entry->data & (1 << 13))) return 1;
  int64_t slack = (int64_t)(period * PPM_TOL) + (period / MAC_SETS) + LEARN_PS;
  if (t_hi < entry->last_refresh + period - slack) return 1;
  if (t_lo > entry->last_refresh + 2 * period + slack) return 0;
  return 2;
}

static mac_entry_t *mac_find(uint64_t mac, int vid, int *index) {
  int set = lq_ref_mac_hash(mac, vid);
  for (int way = 0; way < MAC_WAYS; way++) {
    mac_entry_t *entry = &mac_table[set * MAC_WAYS + way];
    if (entry->valid && entry->mac == mac && entry->vid == vid) {
      if (index) *index = set * MAC_WAYS + way;
      return entry;
    }
  }
  return NULL;
}

static mac_entry_t *mac_free_way(uint64_t mac, int vid, int *index) {
  int set = lq_ref_mac_hash(mac, vid);
  for (int way = 0; way < MAC_WAYS; way++) {
    mac_entry_t *entry = &mac_table[set * MAC_WAYS + way];
    if (!entry->valid) {
      if (index) *index = set * MAC_WAYS + way;
      return entry;
    }
  }
  return NULL;
}

static int mac_valid_count(void) {
  int total = 0;
  for (int i = 0; i < MAC_SETS * MAC_WAYS; i++) total += mac_table[i].valid;
  return total;
}

static void mac_mark_change(mac_entry_t *entry, int64_t lo, int64_t hi) {
  entry->prev_valid = entry->valid;
  entry->prev_data  = entry->data;
  entry->change_lo  = lo;
  entry->change_hi  = hi;
}

/* Aged entries leave the model once surely gone. */
static void age_scan(void) {
  if (age_period_ps() == 0) return;
  for (int i = 0; i < MAC_SETS * MAC_WAYS; i++) {
    mac_entry_t *entry = &mac_table[i];
    if (entry->valid && entry_alive(entry, now_ps, now_ps) == 0) {
      entry->valid = 0;
      fwd_aged_lo++;
      fwd_aged_hi++;
    }
  }
}

static int aging_undecided(void) {
  int total = 0;
  if (age_period_ps() == 0) return 0;
  for (int i = 0; i < MAC_SETS * MAC_WAYS; i++)
    if (mac_table[i].valid && entry_alive(&mac_table[i], now_ps, now_ps) == 2) total++;
  return total;
}

static void learn(frame_t *frame, uint64_t source) {
  int          index;
  int64_t      lo = frame->commit_lo;
  int64_t      hi = frame->commit_hi + LEARN_PS;
  mac_entry_t *entry = mac_find(source, frame->vid, &index);

  if (entry != NULL && entry_alive(entry, lo, hi) == 0) {
    entry->valid = 0;
    fwd_aged_lo++;
    fwd_aged_hi++;
    entry = NULL;
  }
  if (entry != NULL) {
    int alive = entry_alive(entry, lo, hi);
    if (entry->data & (1 << 13)) return;
    if (alive == 2) {
      /* may have aged and been learned again */
      fwd_aged_hi++;
      fwd_learned_hi++;
    }
    if ((entry->data & 0x100F) != frame->port) {
      mac_mark_change(entry, lo, hi);
      entry->data = (entry->data & ~0x1FFF) | frame->port;
    }
    entry->data |= 1 << 14;
    entry->last_refresh = frame->commit_hi;
    return;
  }

  entry = mac_free_way(source, frame->vid, &index);
  if (entry == NULL) {
    fwd_learn_fail++;
    return;
  }
  mac_mark_change(entry, lo, hi);
  entry->prev_valid   = 0;
  entry->valid        = 1;
  entry->mac          = source;
  entry->vid          = frame->vid;
  entry->data         = frame->port | (1 << 14);
  entry->last_refresh = frame->commit_hi;
  entry->learned      = 1;
  fwd_learned_lo++;
  fwd_learned_hi++;
}

/* Destination entry seen by a lookup in the window; -1 when timing decides. */
static int lookup_data(uint64_t mac, int vid, int64_t t_lo, int64_t t_hi, int *found) {
  mac_entry_t *entry = mac_find(mac, vid, NULL);
  *found = 0;
  if (entry == NULL) return 0;
  int now_valid = 1;
  int now_data  = entry->data;
  if (t_hi < entry->change_lo) {
    now_valid = entry->prev_valid;
    now_data  = entry->prev_data;
  } else if (t_lo <= entry->change_hi) {
    if (entry->prev_valid != 1 || (entry->prev_data & 0x1FFF) != (entry->data & 0x1FFF)) return -1;
  }
  int alive = entry_alive(entry, t_lo, t_hi);
  if (alive == 2) return -1;
  *found = now_valid && alive;
  return now_data;
}

/* ============================================================================
 * Table operations through registers
 * ============================================================================
 */
static void set_dont_care(uint32_t address, uint32_t mask) { dont_care[address >> 2] = mask; }

static void mac_table_command(uint32_t command) {
  uint32_t     op = command & 7u;
  int          index = (int)((command >> 16) & 0x1FFFu);
  uint64_t     mac = reg(LQ_UNIT_FWD + LQ_MACT_KEY0) | ((uint64_t)(reg(LQ_UNIT_FWD + LQ_MACT_KEY1) & 0xFFFFu) << 32);
  int          vid = (int)((reg(LQ_UNIT_FWD + LQ_MACT_KEY1) >> 16) & 0xFFFu);
  uint32_t     data = reg(LQ_UNIT_FWD + LQ_MACT_DATA);
  uint32_t     status_address = LQ_UNIT_FWD + LQ_MACT_STATUS;
  uint32_t     status = 0;
  int          aging = age_period_ps() != 0;
  mac_entry_t *entry;
  int          where = 0;

  set_dont_care(status_address, 0);
  switch (op) {
    case LQ_TBL_OP_INSERT:
      entry = mac_find(mac, vid, &where);
      if (entry != NULL && entry_alive(entry, now_ps, now_ps) == 2)
        unmodelled("MAC table insert of an entry that may have aged");
      if (entry == NULL) entry = mac_free_way(mac, vid, &where);
      if (entry == NULL) {
        status = 4u;
        set_dont_care(status_address, 0x1FFF0000u);
        break;
      }
      mac_mark_change(entry, now_ps, now_ps);
      entry->valid        = 1;
      entry->mac          = mac;
      entry->vid          = vid;
      entry->data         = (int)(data & 0x7FFFu);
      entry->last_refresh = now_ps;
      entry->learned      = 0;
      status = 2u | (uint32_t)where << 16;
      break;

    case LQ_TBL_OP_DELETE:
      entry = mac_find(mac, vid, &where);
      if (entry != NULL && entry_alive(entry, now_ps, now_ps) == 2)
        unmodelled("MAC table delete of an entry that may have aged");
      if (entry != NULL) {
        mac_mark_change(entry, now_ps, now_ps);
        entry->valid = 0;
        status = 2u | (uint32_t)where << 16;
      } else {
        set_dont_care(status_address, 0x1FFF0000u);
      }
      break;

    case LQ_TBL_OP_LOOKUP:
      entry = mac_find(mac, vid, &where);
      if (entry != NULL && entry_alive(entry, now_ps, now_ps) == 2)
        unmodelled("MAC table lookup of an entry that may have aged");
      if (entry != NULL) {
        regs[(LQ_UNIT_FWD + LQ_MACT_DATA) >> 2] = (uint32_t)entry->data | 0x8000u;
        set_dont_care(LQ_UNIT_FWD + LQ_MACT_DATA, aging && !(entry->data & (1 << 13)) ? 0x4000u : 0);
        status = 2u | (uint32_t)where << 16;
      } else {
        unknown_now[(LQ_UNIT_FWD + LQ_MACT_DATA) >> 2] = 1;
        set_dont_care(status_address, 0x1FFF0000u);
      }
      break;

    case LQ_TBL_OP_READ:
      entry = &mac_table[index];
      if (entry_alive(entry, now_ps, now_ps) == 2) unmodelled("MAC table read of an entry that may have aged");
      if (entry->valid) {
        regs[(LQ_UNIT_FWD + LQ_MACT_KEY0) >> 2] = (uint32_t)entry->mac;
        regs[(LQ_UNIT_FWD + LQ_MACT_KEY1) >> 2] = (uint32_t)(entry->mac >> 32) | (uint32_t)entry->vid << 16;
        regs[(LQ_UNIT_FWD + LQ_MACT_DATA) >> 2] = (uint32_t)entry->data | 0x8000u;
        set_dont_care(LQ_UNIT_FWD + LQ_MACT_DATA, aging && !(entry->data & (1 << 13)) ? 0x4000u : 0);
      } else {
        /* an invalid way keeps whatever key it last held */
        unknown_now[(LQ_UNIT_FWD + LQ_MACT_KEY0) >> 2] = 1;
        unknown_now[(LQ_UNIT_FWD + LQ_MACT_KEY1) >> 2] = 1;
        regs[(LQ_UNIT_FWD + LQ_MACT_DATA) >> 2] = 0;
        set_dont_care(LQ_UNIT_FWD + LQ_MACT_DATA, 0x7FFFu);
      }
      status = 2u | (uint32_t)index << 16;
      break;

    case LQ_TBL_OP_FLUSH:
      for (int i = 0; i < MAC_SETS * MAC_WAYS; i++) {
        if (mac_table[i].valid && !(mac_table[i].data & (1 << 13))) {
          mac_mark_change(&mac_table[i], now_ps, now_ps);
          mac_table[i].valid = 0;
        }
      }
      status = 2u;
      set_dont_care(status_address, 0x1FFF0000u);
      break;

    default:
      unknown_now[status_address >> 2] = 1;
      return;
  }
  regs[status_address >> 2] = status;
  unknown_now[status_address >> 2] = 0;
}

static str_entry_t *str_find(uint64_t mac, int vid, int source, int *index) {
  int set = lq_ref_str_hash(mac, vid, source);
  for (int way = 0; way < STR_WAYS; way++) {
    str_entry_t *entry = &str_table[set * STR_WAYS + way];
    if (entry->valid && entry->mac == mac && entry->vid == vid && entry->source == source) {
      if (index) *index = set * STR_WAYS + way;
      return entry;
    }
  }
  return NULL;
}

static void str_table_command(uint32_t command) {
  uint32_t     op = command & 7u;
  int          index = (int)((command >> 16) & 0x3FFu);
  uint32_t     key1 = reg(LQ_UNIT_PARSE + LQ_STR_KEY1);
  uint64_t     mac = reg(LQ_UNIT_PARSE + LQ_STR_KEY0) | ((uint64_t)(key1 & 0xFFFFu) << 32);
  int          vid = (int)((key1 >> 16) & 0xFFFu);
  int          source = (int)((key1 >> 28) & 1u);
  uint32_t     status_address = LQ_UNIT_PARSE + LQ_STR_STATUS;
  uint32_t     status = 0;
  int          where = 0;
  str_entry_t *entry;

  set_dont_care(status_address, 0);
  switch (op) {
    case LQ_TBL_OP_INSERT: {
      entry = str_find(mac, vid, source, &where);
      if (entry == NULL) {
        int set = lq_ref_str_hash(mac, vid, source);
        for (int way = 0; way < STR_WAYS && entry == NULL; way++) {
          if (!str_table[set * STR_WAYS + way].valid) {
            entry = &str_table[set * STR_WAYS + way];
            where = set * STR_WAYS + way;
          }
        }
      }
      if (entry == NULL) {
        status = 4u;
        set_dont_care(status_address, 0x03FF0000u);
        break;
      }
      entry->valid  = 1;
      entry->mac    = mac;
      entry->vid    = vid;
      entry->source = source;
      entry->handle = (int)(reg(LQ_UNIT_PARSE + LQ_STR_DATA) & 0xFFu);
      status = 2u | (uint32_t)where << 16;
      break;
    }
    case LQ_TBL_OP_DELETE:
      entry = str_find(mac, vid, source, &where);
      if (entry != NULL) {
        entry->valid = 0;
        status = 2u | (uint32_t)where << 16;
      } else {
        set_dont_care(status_address, 0x03FF0000u);
      }
      break;
    case LQ_TBL_OP_LOOKUP:
      entry = str_find(mac, vid, source, &where);
      if (entry != NULL) {
        regs[(LQ_UNIT_PARSE + LQ_STR_DATA) >> 2] = (uint32_t)entry->handle;
        status = 2u | (uint32_t)where << 16;
      } else {
        unknown_now[(LQ_UNIT_PARSE + LQ_STR_DATA) >> 2] = 1;
        set_dont_care(status_address, 0x03FF0000u);
      }
      break;
    case LQ_TBL_OP_READ:
      entry = &str_table[index];
      if (entry->valid) {
        regs[(LQ_UNIT_PARSE + LQ_STR_KEY0) >> 2] = (uint32_t)entry->mac;
        regs[(LQ_UNIT_PARSE + LQ_STR_KEY1) >> 2] =
            (uint32_t)(entry->mac >> 32) | (uint32_t)entry->vid << 16 | (uint32_t)entry->source << 28;
        regs[(LQ_UNIT_PARSE + LQ_STR_DATA) >> 2] = (uint32_t)entry->handle;
        status = 2u | (uint32_t)index << 16;
      } else {
        unknown_now[(LQ_UNIT_PARSE + LQ_STR_KEY0) >> 2] = 1;
        unknown_now[(LQ_UNIT_PARSE + LQ_STR_KEY1) >> 2] = 1;
        unknown_now[(LQ_UNIT_PARSE + LQ_STR_DATA) >> 2] = 1;
        unknown_now[status_address >> 2] = 1;
        return;
      }
      break;
    default:
      /* flush is not an operation of the stream table */
      unknown_now[status_address >> 2] = 1;
      return;
  }
  regs[status_address >> 2] = status;
  unknown_now[status_address >> 2] = 0;
}

static void direct_table_command(uint32_t command_address, uint32_t data) {
  int write = (int)(data & 1u);
  switch (command_address) {
    case LQ_UNIT_FWD + LQ_VLAN_CMD: {
      int vid = (int)(reg(LQ_UNIT_FWD + LQ_VLAN_ADDR) & 0xFFFu);
      if (write) vlan_table[vid] = reg(LQ_UNIT_FWD + LQ_VLAN_DATA) & 0x07FF07FFu;
      else regs[(LQ_UNIT_FWD + LQ_VLAN_DATA) >> 2] = vlan_table[vid];
      break;
    }
    case LQ_UNIT_FWD + LQ_GRP_CMD: {
      int group = (int)(reg(LQ_UNIT_FWD + LQ_GRP_ADDR) & 0xFFu);
      if (write) group_table[group] = reg(LQ_UNIT_FWD + LQ_GRP_DATA) & 0x7FFu;
      else regs[(LQ_UNIT_FWD + LQ_GRP_DATA) >> 2] = group_table[group];
      break;
    }
    default:
      break;
  }
}

/* ============================================================================
 * Initialisation and register mirror
 * ============================================================================
 */
static void free_frame(frame_t *frame) {
  for (int i = 0; i < frame->copy_count; i++) {
    free(frame->copies[i]->expect_yellow);
    free(frame->copies[i]->expect);
    free(frame->copies[i]);
  }
  free(frame->stored);
  free(frame);
}

void lq_ref_init(int psfp, int cbs) {
  for (int i = 0; i < frame_count; i++) free_frame(frames[i]);
  free(frames);
  free(live);
  free(dropping);
  frames   = NULL;
  live     = NULL;
  dropping = NULL;
  frame_count = frame_capacity = live_count = live_capacity = 0;
  dropping_count = dropping_capacity = 0;

  has_psfp = psfp;
  has_cbs  = cbs;
  memset(regs, 0, sizeof regs);
  memset(dont_care, 0, sizeof dont_care);
  memset(unknown_now, 0, sizeof unknown_now);
  memset(count_lo, 0, sizeof count_lo);
  memset(count_hi, 0, sizeof count_hi);
  memset(mac_table, 0, sizeof mac_table);
  memset(str_table, 0, sizeof str_table);
  memset(vlan_table, 0, sizeof vlan_table);
  memset(group_table, 0, sizeof group_table);
  memset(queues, 0, sizeof queues);
  memset(tx_hold, 0, sizeof tx_hold);
  memset(tx_cut, 0, sizeof tx_cut);
  memset(tx_lost_sure, 0, sizeof tx_lost_sure);
  memset(tx_last_end, 0, sizeof tx_last_end);
  memset(tx_hold_changed, 0, sizeof tx_hold_changed);
  for (int port = 0; port < PORTS; port++) lead_break_ps[port] = -T_INF;
  drop_hazard_ps = step_seen_ps = -T_INF;
  host_off_since = -1;
  now_ps = last_age_scan = 0;
  rx_busy_ps = pool_set_ps = 0;
  fwd_learned_lo = fwd_learned_hi = fwd_aged_lo = fwd_aged_hi = fwd_learn_fail = 0;
  memset(shaper_enable, 0, sizeof shaper_enable);
  for (int port = 0; port < PORTS; port++) lead_max_ps[port] = LEAD_PS;
  sched_init();
  shaper_init(cbs);
  error_text[0] = status_text[0] = '\0';
  status_count = 0;

  for (uint32_t address = 0; address < 0x10000u; address += 4) {
    reg_info_t entry = reg_lookup(address);
    if (entry.kind == KIND_RW) regs[address >> 2] = entry.reset & entry.mask;
  }
  for (int queue = 0; queue < QUEUES; queue++) queues[queue].held = queue_held(queue);
  lq_psfp_init(psfp);
}

/* Held frames at a time step: a queue head that is surely the one held frame
 * of its port is discarded, and every head that may be held may be. A set
 * leaves all of them free (the reference model description, section 5). */
static void time_step_drops(int kind) {
  for (int port = 0; port < ETH_PORTS; port++) {
    int candidates = 0;
    int queued = 0;
    if (!sched_running(port)) continue;
    for (int klass = 0; klass < CLASSES; klass++)
      for (copy_t *copy = queues[port * CLASSES + klass].head; copy != NULL; copy = copy->next)
        if (copy_in_queue(copy)) {
          queued++;
          candidates += sched_step_candidate(port, klass, copy->frame->commit_lo, copy->frame->commit_hi);
        }
    for (int klass = 0; klass < CLASSES; klass++) {
      int     rank = 0;
      copy_t *next;
      for (copy_t *copy = queues[port * CLASSES + klass].head; copy != NULL && rank < 2; copy = next) {
        int fate;
        next = copy->next;
        if (!copy_in_queue(copy)) continue;
        rank++;
        fate = sched_step_fate(port, klass, copy->frame->commit_lo, copy->frame->commit_hi, copy->egress_len,
                               queued == 1, candidates);
        if (kind != 1 && fate == SCHED_SURE) fate = SCHED_MAYBE;
        if (fate == SCHED_NONE) continue;
        copy->step_drop  = fate;
        copy->release_lo = min64(copy->release_lo, now_ps);
        if (fate == SCHED_SURE) {
          copy->fate       = FATE_STEPDROP;
          copy->release_hi = WALKED;
          queue_remove(copy);
        }
        frame_account(copy->frame);
      }
    }
  }
  sched_step_done(now_ps);
}

/* Clearing the transmit enable discards up to two frames that selection
 * had handed to the egress and that had not reached the MAC. Which ones is
 * not known, so the first two of every queue that could send may be lost. */
static void tx_disable_losses(int port) {
  if (port < 0 || port >= ETH_PORTS || tx_hold[port]) return;
  for (int klass = 0; klass < CLASSES; klass++) {
    int queue = port * CLASSES + klass;
    int marked = 0;
    if (queues[queue].held) continue;
    for (copy_t *copy = queues[queue].head; copy != NULL && marked < 2; copy = copy->next) {
      if (!copy_in_queue(copy) || copy->frame->commit_lo > now_ps + TX_SEEN_PS) continue;
      if (copy->tx_lost == TX_KEPT) copy->tx_lost = TX_DISABLE;
      marked++;
      frame_account(copy->frame);
    }
  }
}

/* Clearing the host transmit enable may discard every copy still queued
 * for the host, because the egress may already have taken it. */
static void host_disable_losses(void) {
  host_off_since = now_ps;
  for (int queue = HOST * CLASSES; queue < QUEUES; queue++) {
    for (copy_t *copy = queues[queue].head; copy != NULL; copy = copy->next) {
      if (!copy_in_queue(copy) || copy->tx_lost != TX_KEPT) continue;
      copy->tx_lost = TX_DISABLE;
      frame_account(copy->frame);
    }
  }
}

/* A host copy whose frame ended after the host transmit enable was cleared
 * is surely handed over and discarded once the enable has stayed clear for
 * the hand-over window of each host copy up to it. */
static void host_disable_settle(void) {
  if (host_off_since < 0) return;
  for (int queue = HOST * CLASSES; queue < QUEUES; queue++) {
    copy_t *copy = queues[queue].head;
    while (copy != NULL) {
      copy_t  *next = copy->next;
      frame_t *frame = copy->frame;
      int      ahead = 0;
      if (!copy_in_queue(copy) || copy->tx_lost != TX_DISABLE || copy->adm != ADM_YES || frame->ppd != TRI_NO ||
          frame->psfp_drop != TRI_NO || copy->res_optional || copy->step_drop != 0 ||
          frame->end < host_off_since + HOST_OFF_PS) {
        copy = next;
        continue;
      }
      for (int other = HOST * CLASSES; other < QUEUES; other++)
        for (copy_t *earlier = queues[other].head; earlier != NULL; earlier = earlier->next)
          if (earlier != copy && copy_in_queue(earlier) && earlier->frame->end <= frame->end) ahead++;
      if (now_ps >= frame->end + (int64_t)(ahead + 1) * HOST_HAND_PS) {
        copy->fate       = FATE_TXLOST;
        copy->release_hi = WALKED;
        tx_lost_sure[HOST]++;
        queue_remove(copy);
        frame_account(frame);
      }
      copy = next;
    }
  }
}

void lq_ref_reg_write(int address_in, int data_in) {
  uint32_t   address = (uint32_t)address_in & 0xFFFFu;
  uint32_t   data = (uint32_t)data_in;
  reg_info_t entry = reg_lookup(address);
  int        step = sched_reg_write(address, data, now_ps);

  if (lq_psfp_write(address, data, now_ps)) return;
  if ((address & 0xF000u) == LQ_UNIT_TSEL && (address & 0xFFu) == LQ_TSEL_LEAD && ((address >> 8) & 0xFu) < PORTS)
    lead_max_ps[(address >> 8) & 0xFu] = max64(lead_max_ps[(address >> 8) & 0xFu], (int64_t)data * 1000);
  if (entry.kind == KIND_RW) {
    uint32_t old = regs[address >> 2];
    if ((address & 0xF000u) == LQ_UNIT_MAC && (address & 0xFFu) == LQ_MAC_CTRL && (old & 2u) && !(data & 2u)) {
      tx_disable_losses((int)((address & 0xFFFu) >> 8));
      if (((address & 0xFFFu) >> 8) < 8) drop_hazard();
    }
    if (address == LQ_HOST_CTRL && (old & 2u) && !(data & 2u)) host_disable_losses();
    if (address == LQ_HOST_CTRL && !(old & 2u) && (data & 2u)) host_off_since = -1;
    regs[address >> 2] = data & entry.mask;
    if (old != regs[address >> 2] && (address == LQ_UNIT_BUF + LQ_BUF_DT_SHIFT ||
                                      (address >= LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(0) &&
                                       address < LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(QUEUES))))
      pool_set_ps = now_ps;
    unknown_now[address >> 2] = 0;
    dont_care[address >> 2] = 0;

    /* aging switched on: entries start their lifetime from now */
    if (address == LQ_UNIT_FWD + LQ_FWD_CTRL && !(old & 2u) && (data & 2u)) {
      int64_t period = age_period_ps();
      for (int i = 0; i < MAC_SETS * MAC_WAYS; i++)
        if (mac_table[i].valid) mac_table[i].last_refresh = min64(mac_table[i].last_refresh, now_ps - period);
    }
    if (address == LQ_UNIT_FWD + LQ_FWD_AGE_STEP && old != regs[address >> 2] && mac_valid_count() != 0)
      unmodelled("aging step changed while entries age");
    update_holds();
    return;
  }

  switch (address) {
    case LQ_UNIT_FWD + LQ_MACT_CMD:
      mac_table_command(data);
      return;
    case LQ_UNIT_PARSE + LQ_STR_CMD:
      if (has_psfp) str_table_command(data);
      return;
    case LQ_UNIT_FWD + LQ_VLAN_CMD:
    case LQ_UNIT_FWD + LQ_GRP_CMD:
      direct_table_command(address, data);
      return;
    case LQ_UNIT_TIME + LQ_TIME_CMD:
      if (step) {
        step_seen_ps = now_ps;
        for (int port = 0; port < PORTS; port++) lead_break_ps[port] = now_ps;
        drop_hazard();
        time_step_drops(step);
      }
      return;
    default:
      break;
  }

  /* the shaper changes only when a queue may send, which the model leaves
   * free except for the residence bound */
  if (has_cbs && (address & 0xF000u) == LQ_UNIT_TSEL && (address & 0xFFu) == LQ_TSEL_CTRL) {
    int port = (int)((address & 0xFFFu) >> 8);
    if (port < PORTS) shaper_enable[port] = data & 0xFFu;
  }
  shaper_reg_write(address, data, now_ps);
}

/* ============================================================================
 * Stubs: flow meters, stream gates, credit shaper, timestamps, gate lists
 * ============================================================================
 * None of these is predicted. Their registers are unknown to the model, a
 * frame that reaches a meter or a stream gate is reported as unmodelled, and
 * so is a running gate list.
 */
static int shaper_active(int queue) { return (int)((shaper_enable[queue / CLASSES] >> (queue % CLASSES)) & 1u); }

/* Launch window and gate check of a frame seen while a gate list runs. A
 * queue that was held (transmit disabled or in reset) presents its frames
 * only once released, so the release counts as their commit. */
static int launch_window(const copy_t *copy, int nbytes, int64_t sfd_ps) {
  char    text[512];
  int64_t ready = max64(copy->frame->commit_hi, tx_hold_changed[copy->port]);
  if (!sched_launch_check(copy->port, copy->queue % CLASSES, ready, nbytes, sfd_ps, text, (int)sizeof text))
    return 0;
  set_error("frame %d: %s", copy->frame->id, text);
  return 1;
}

int lq_ref_reg_known(int address_in) {
  uint32_t   address = (uint32_t)address_in & 0xFFFFu;
  reg_info_t entry = reg_lookup(address);
  if (entry.kind == KIND_NONE || entry.kind == KIND_WO) return 0;
  if (unknown_now[address >> 2]) return 0;
  if ((address & 0xF000u) == LQ_UNIT_PSFP) return lq_psfp_known(address);
  return 1;
}

/* Expected value and its range for counters; dont care bits are masked. */
static void expect_range(uint32_t address, int64_t *lo, int64_t *hi, uint32_t *mask) {
  reg_info_t entry = reg_lookup(address);
  *mask = entry.mask & ~dont_care[address >> 2];
  *lo = *hi = 0;
  if ((address & 0xF000u) == LQ_UNIT_PSFP) {
    lq_psfp_expect(address, lo, hi, mask);
    return;
  }

  switch (entry.kind) {
    case KIND_RW:
      *lo = *hi = regs[address >> 2];
      return;
    case KIND_CONST:
      *lo = *hi = entry.reset;
      return;
    case KIND_COUNTER:
      *lo = count_lo[address >> 2];
      *hi = count_hi[address >> 2];
      return;
    default:
      break;
  }

  /* computed state */
  if (address == LQ_CAPABILITY) {
    *lo = *hi = (has_psfp ? 1 : 0) | (has_cbs ? 2 : 0) | (PORTS << 8) | (CLASSES << 16);
    return;
  }
  if ((address & 0xF000u) == LQ_UNIT_MAC) {
    int port = (int)((address >> 8) & 0xFu);
    *lo = *hi = tx_hold[port] ? 1 : 3;
    return;
  }
  switch (address) {
    case LQ_UNIT_FWD + LQ_FWD_LEARNED:
      *lo = fwd_learned_lo;
      *hi = fwd_learned_hi;
      return;
    case LQ_UNIT_FWD + LQ_FWD_LEARN_FAIL:
      *lo = *hi = fwd_learn_fail;
      return;
    case LQ_UNIT_FWD + LQ_FWD_ENTRIES: {
      int valid = mac_valid_count();
      *hi = valid;
      *lo = valid - aging_undecided();
      return;
    }
    case LQ_UNIT_FWD + LQ_FWD_AGED:
      *lo = fwd_aged_lo;
      *hi = fwd_aged_hi + aging_undecided();
      return;
    case LQ_UNIT_FWD + LQ_MACT_STATUS:
    case LQ_UNIT_PARSE + LQ_STR_STATUS:
      *lo = *hi = regs[address >> 2];
      return;
    default:
      break;
  }

  if ((address & 0xF000u) == LQ_UNIT_BUF || (address & 0xF000u) == LQ_UNIT_OQ) {
    occupancy_t occupancy;
    occupancy_at(now_ps, now_ps, NULL, &occupancy);
    if (address == LQ_UNIT_BUF + LQ_BUF_SHARED_USED) {
      *lo = shared_used(occupancy.chunks_lo);
      *hi = shared_used(occupancy.chunks_hi) + occupancy.dropped_hi;
      return;
    }
    if (address >= LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS(0) && address < LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS(QUEUES)) {
      int queue = (int)(address - (LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS(0))) >> 2;
      *lo = occupancy.chunks_lo[queue];
      *hi = occupancy.chunks_hi[queue];
      return;
    }
    if (address >= LQ_UNIT_OQ + LQ_OQ_DEPTH(0) && address < LQ_UNIT_OQ + LQ_OQ_DEPTH(QUEUES)) {
      int queue = (int)(address - (LQ_UNIT_OQ + LQ_OQ_DEPTH(0))) >> 2;
      *lo = occupancy.depth_lo[queue];
      *hi = occupancy.depth_hi[queue];
      return;
    }
  }
}

int lq_ref_reg_expect(int address) {
  int64_t  lo, hi;
  uint32_t mask;
  expect_range((uint32_t)address & 0xFFFFu, &lo, &hi, &mask);
  return (int)((uint32_t)lo & mask);
}

int lq_ref_reg_check(int address_in, int value_in) {
  uint32_t address = (uint32_t)address_in & 0xFFFFu;
  uint32_t value = (uint32_t)value_in;
  int64_t  lo, hi;
  uint32_t mask;
  if (!lq_ref_reg_known(address_in)) return 1;
  expect_range(address, &lo, &hi, &mask);
  if (lo == hi || mask != reg_lookup(address).mask) {
    if ((value & mask) == ((uint32_t)lo & mask)) return 1;
    set_error("register 0x%04x read 0x%08x, expected 0x%08x under mask 0x%08x", address, value, (uint32_t)lo,
              mask);
    return 0;
  }
  if ((int64_t)(value & mask) >= lo && (int64_t)(value & mask) <= hi) return 1;
  set_error("register 0x%04x read %u, expected %lld to %lld", address, value, (long long)lo, (long long)hi);
  return 0;
}

/* ============================================================================
 * Time: residence bound and aging
 * ============================================================================
 */
static int64_t selection_slack_ps(int port) {
  int64_t lead = 2000000;
  if (port == HOST) return T_INF;
  return lead + (int64_t)(2047 + 24) * port_byte_ps(port) + 1000000;
}

static void resolve_residence(copy_t *copy) {
  copy->fate         = FATE_RESDROP;
  copy->release_hi   = WALKED;
  queue_remove(copy);
  frame_account(copy->frame);
}

void lq_ref_time(int64_t t) {
  if (t < now_ps) return;
  now_ps = t;
  quiet_release();

  for (int queue = 0; queue < QUEUES; queue++) {
    int64_t bound = (int64_t)(reg(LQ_UNIT_OQ + LQ_OQ_BOUND(queue)) & 0xFFFFFFu) * 64000;
    if (bound == 0) continue;
    int64_t tolerance = (int64_t)(bound * PPM_TOL) + 10000;
    int64_t slack = queues[queue].held ? 1000000 : selection_slack_ps(queue / CLASSES);
    if (shaper_active(queue) && queues[queue].head != NULL) {
      unmodelled("residence bound on queue %d behind an enabled credit shaper", queue);
      continue;
    }
    copy_t *copy = queues[queue].head;
    while (copy != NULL) {
      copy_t *next = copy->next;
      int64_t arrival = copy->frame->sfd;
      if (arrival + bound - tolerance > now_ps) {
        if (arrival > now_ps - bound + 50000000) break;
        copy = next;
        continue;
      }
      if (copy->fate == FATE_QUEUED && copy_in_queue(copy)) {
        if (!copy->res_optional) {
          copy->res_optional = 1;
          copy->release_lo   = min64(copy->release_lo, arrival + bound - tolerance);
          frame_account(copy->frame);
        }
        if (slack < T_INF && now_ps > arrival + bound + tolerance + RES_GRACE_PS + slack) resolve_residence(copy);
      }
      copy = next;
    }
  }

  lq_psfp_time(now_ps);
  host_disable_settle();

  if (now_ps - last_age_scan > 1000000) {
    last_age_scan = now_ps;
    age_scan();
  }
  prune_live();
}

/* ============================================================================
 * Receive: checks, classification, forwarding, commit
 * ============================================================================
 */
static const uint8_t *dpi_bytes(const svOpenArrayHandle handle, int count, uint8_t *scratch) {
  uint8_t *direct = (uint8_t *)svGetArrayPtr(handle);
  if (direct != NULL) return direct;
  int low = svLow(handle, 1);
  for (int i = 0; i < count && i < MAX_BYTES; i++) scratch[i] = *(uint8_t *)svGetArrElemPtr1(handle, low + i);
  return scratch;
}

static void rmon(int port, int index, int amount) {
  if (port < ETH_PORTS) count(mac_port_reg(port, LQ_MAC_RMON + 4u * (uint32_t)index), amount, amount);
}

static void drop_frame(int port, int reason) { count(LQ_UNIT_BUF + LQ_BUF_DROP(port, (uint32_t)reason), 1, 1); }

static int size_bin(int length, int base) {
  if (length <= 64) return base;
  if (length <= 127) return base + 1;
  if (length <= 255) return base + 2;
  if (length <= 511) return base + 3;
  if (length <= 1023) return base + 4;
  return base + 5;
}

static void classify(frame_t *frame) {
  const uint8_t *bytes = frame->stored;
  uint32_t       stag = reg(LQ_UNIT_PARSE + LQ_PARSE_STAG_TPID) & 0xFFFFu;
  uint32_t       config = reg(parse_reg(frame->port, LQ_PARSE_CFG));
  int            tpid = bytes[12] << 8 | bytes[13];
  int            offset = 12;

  frame->tags = 0;
  frame->vid  = (int)(config & 0xFFFu);
  frame->pcp  = (int)((config >> 12) & 7u);
  frame->dei  = 0;
  if (frame->stored_len >= 18 && (tpid == 0x8100 || (uint32_t)tpid == stag)) {
    int vid = (bytes[14] & 0xF) << 8 | bytes[15];
    frame->tags = 1;
    frame->pcp  = bytes[14] >> 5;
    frame->dei  = (bytes[14] >> 4) & 1;
    if (vid != 0) frame->vid = vid;
    offset = 16;
    if (frame->stored_len >= 22 && (bytes[16] << 8 | bytes[17]) == 0x8100) {
      frame->tags = 2;
      offset      = 20;
    }
  }
  int ethertype = bytes[offset] << 8 | bytes[offset + 1];
  frame->ptp    = (uint32_t)ethertype == (reg(LQ_UNIT_PARSE + LQ_PARSE_PTP_ETYPE) & 0xFFFFu);
  frame->klass  = (int)((reg(parse_reg(frame->port, LQ_PARSE_PCP_MAP)) >> (3 * frame->pcp)) & 7u);
}

/* Bytes a copy carries on its egress port. */
static void edit_for_port(const frame_t *frame, int port, copy_t *copy) {
  uint8_t  buffer[MAX_BYTES + 8];
  int      length = frame->stored_len;
  uint32_t untagged = (vlan_table[frame->vid] >> 16) & 0x7FFu;
  int      out_tags = frame->tags;

  memcpy(buffer, frame->stored, (size_t)length);
  if (((untagged >> port) & 1u) && frame->tags > 0) {
    memmove(buffer + 12, buffer + 16, (size_t)(length - 16));
    length -= 4;
    out_tags--;
  } else if (!((untagged >> port) & 1u) && frame->tags == 0) {
    memmove(buffer + 16, buffer + 12, (size_t)(length - 12));
    buffer[12] = 0x81;
    buffer[13] = 0x00;
    buffer[14] = (uint8_t)(frame->pcp << 5 | frame->dei << 4 | (frame->vid >> 8));
    buffer[15] = (uint8_t)(frame->vid & 0xFF);
    length += 4;
    out_tags = 1;
  }
  copy->egress_len = length;
  if (out_tags > 0 && (reg(egr_reg(port, LQ_EGR_CFG)) & 1u)) {
    int pcp = (int)((reg(egr_reg(port, LQ_EGR_PCP_MAP)) >> (3 * frame->klass)) & 7u);
    buffer[14] = (uint8_t)((buffer[14] & 0x1F) | pcp << 5);
  }
  while (length < 60) buffer[length++] = 0;

  copy->expect_len = length + (port != HOST ? 4 : 0);
  copy->expect = (uint8_t *)malloc((size_t)copy->expect_len);
  copy->expect_yellow = NULL;
  for (int colour = 0; colour < 2; colour++) {
    uint8_t *target = copy->expect;
    if (colour == 0 && frame->yellow == TRI_YES) lq_psfp_mark_yellow(buffer, length, out_tags);
    if (colour == 1) {
      if (frame->yellow != TRI_MAYBE) break;
      lq_psfp_mark_yellow(buffer, length, out_tags);
      if (memcmp(buffer, copy->expect, (size_t)length) == 0) break;
      target = copy->expect_yellow = (uint8_t *)malloc((size_t)copy->expect_len);
    }
    memcpy(target, buffer, (size_t)length);
    if (port != HOST) {
      uint32_t fcs = fcs_of(buffer, length);
      for (int i = 0; i < 4; i++) target[length + i] = (uint8_t)(fcs >> (8 * i));
    }
  }
}

/* Stream filter, stream gate and flow meter of an identified frame. */
static void stream_filter(frame_t *frame, int count_only) {
  const uint8_t    *bytes = frame->stored;
  str_entry_t      *entry = str_find(read_mac(bytes), frame->vid, 0, NULL);
  lq_psfp_frame_t   info;
  lq_psfp_verdict_t verdict;
  if (entry == NULL) entry = str_find(read_mac(bytes + 6), frame->vid, 1, NULL);
  if (entry == NULL) return;

  info.id           = frame->id;
  info.port         = frame->port;
  info.handle       = entry->handle;
  frame->handle     = count_only ? -1 : entry->handle;
  info.sfd_ps       = frame->sfd;
  info.end_ps       = frame->end;
  info.commit_lo_ps = frame->commit_lo;
  info.commit_hi_ps = frame->commit_hi;
  info.stored       = frame->stored;
  info.stored_len   = frame->stored_len;
  info.vid          = frame->vid;
  info.dei          = frame->dei;
  info.klass        = frame->klass;
  lq_psfp_frame(&info, count_only, &verdict);
  if (count_only) return;
  frame->psfp_drop    = verdict.drop;
  frame->psfp_reasons = verdict.reasons;
  frame->klass        = verdict.klass;
  frame->yellow       = verdict.yellow;
}

static frame_t *new_frame(int port, const uint8_t *bytes, int stored_len, int64_t sfd, int64_t end) {
  frame_t *frame = (frame_t *)calloc(1, sizeof *frame);
  frame->id         = frame_count;
  frame->port       = port;
  frame->sfd        = sfd;
  frame->end        = end;
  frame->commit_lo  = end;
  frame->commit_hi  = end + COMMIT_PS;
  frame->stored_len = stored_len;
  frame->stored     = (uint8_t *)malloc((size_t)stored_len + 1);
  memcpy(frame->stored, bytes, (size_t)stored_len);
  frame->chunks     = (stored_len + CHUNK_BYTES - 1) / CHUNK_BYTES;
  frame->handle     = -1;
  int64_t header_end = sfd + (int64_t)min64(stored_len, 96) * port_byte_ps(port) + HEADER_PS;
  frame->decide_lo  = sfd + 14LL * port_byte_ps(port);
  frame->decide_hi  = min64(header_end, frame->commit_hi);
  frame->drop_free_hi = drop_hazard_ps >= frame->commit_lo - HAZARD_PS ? WALKED : frame->commit_hi + FREE_PS;
  if (dropping_count == dropping_capacity) {
    dropping_capacity = dropping_capacity ? 2 * dropping_capacity : 1024;
    dropping = (frame_t **)realloc(dropping, sizeof *dropping * (size_t)dropping_capacity);
  }
  dropping[dropping_count++] = frame;
  if (frame_count == frame_capacity) {
    frame_capacity = frame_capacity ? 2 * frame_capacity : 1024;
    frames = (frame_t **)realloc(frames, sizeof *frames * (size_t)frame_capacity);
  }
  frames[frame_count++] = frame;
  return frame;
}

/* A frame reported now may have been charging while an earlier-reported frame
 * of another port was decided or reached its last byte. Outcomes of that
 * earlier frame which the new charges could change become free. */
static void reconsider(const frame_t *later) {
  for (int i = frame_count - 2; i >= 0; i--) {
    frame_t *frame = frames[i];
    int      old_adm[PORTS];
    int      old_mask[PORTS];
    int      old_ppd = frame->ppd;
    if (frame->end + COMMIT_PS < later->decide_lo) break;

    /* the later frame's charges meet the earlier one's decision, or its
     * charge at the last byte when that comes after the later decision */
    if (frame->port == later->port || frame->copy_count == 0) continue;
    if (frame->decide_hi < later->decide_lo && frame->end + CHARGE_PS < later->decide_lo) continue;

    for (int k = 0; k < frame->copy_count; k++) {
      old_adm[k]  = frame->copies[k]->adm;
      old_mask[k] = frame->copies[k]->refuse_mask;
    }
    admit(frame);

    /* charges of a frame dropped at commit: only the upper bounds move */
    if (frame->copies[0]->charge_only) {
      int changed_charge = 0;
      frame->ppd = old_ppd;
      for (int k = 0; k < frame->copy_count; k++) {
        copy_t *copy  = frame->copies[k];
        int     fresh = copy->adm;
        int     fresh_mask = copy->refuse_mask;
        copy->adm         = old_adm[k];
        copy->refuse_mask = old_mask[k];
        if (fresh == old_adm[k] || old_adm[k] == ADM_MAYBE) continue;
        if (old_adm[k] == ADM_NO) {
          copy->release_hi = WALKED;
          live_add(copy);
        }
        copy->adm         = ADM_MAYBE;
        copy->refuse_mask = old_mask[k] | fresh_mask;
        changed_charge = 1;
      }
      if (changed_charge) frame_account(frame);
      continue;
    }
    int changed = frame->ppd != old_ppd;
    frame->ppd = frame->ppd == old_ppd ? old_ppd : TRI_MAYBE;
    if (old_ppd == TRI_NO && changed) {
      for (int k = 0; k < frame->copy_count; k++)
        if (frame->copies[k]->fate == FATE_SENT) frame->ppd = TRI_NO;
    }

    /* a frame taken for dropped at its last byte may have been kept after all */
    if (old_ppd == TRI_YES && frame->ppd == TRI_MAYBE) {
      for (int k = 0; k < frame->copy_count; k++) {
        copy_t *copy = frame->copies[k];
        if (old_adm[k] == ADM_NO || copy->over_sdu) continue;
        copy->release_hi = T_INF;
        copy->release_lo = queues[copy->queue].held ? T_INF : frame->commit_lo;
        queue_insert(copy);
      }
    }
    for (int k = 0; k < frame->copy_count; k++) {
      copy_t *copy = frame->copies[k];
      int     fresh = copy->adm;
      copy->adm         = old_adm[k];
      copy->refuse_mask = old_mask[k] | copy->refuse_mask;
      if ((copy->fate != FATE_QUEUED && copy->fate != FATE_REFUSED) || fresh == old_adm[k]) {
        copy->refuse_mask = old_mask[k];
        continue;
      }
      changed = 1;
      if (old_adm[k] == ADM_NO && copy->over_sdu) {
        copy->fate       = FATE_REFUSED;
        copy->release_hi = WALKED;
        copy->release_lo = frame->commit_lo;
        live_add(copy);
      } else if (old_adm[k] == ADM_NO) {
        copy->release_hi = T_INF;
        copy->release_lo = queues[copy->queue].held ? T_INF : frame->commit_lo;
        queue_insert(copy);
        live_add(copy);
      }
      copy->adm = ADM_MAYBE;
    }
    if (changed) frame_account(frame);
  }
}

/* Destination set and header pipeline reason. Without unsure, a lookup
 * that races a table change is reported as unmodelled. With it, the set
 * is every VLAN member, which holds every outcome of the race, and *unsure
 * is set. */
static uint32_t destinations(frame_t *frame, int direct, int tuser, int *reason, int *unsure) {
  int      port = frame->port;
  uint32_t port_cfg = fwd_port_cfg(port);
  uint32_t members = vlan_table[frame->vid] & 0x7FFu;
  uint32_t forwarding = 0;
  uint32_t set = 0;
  for (int p = 0; p < PORTS; p++) forwarding |= (fwd_port_cfg(p) & 1u) << p;
  if (!(port_cfg & 1u)) {
    *reason = LQ_REASON_PORT_OFF;
  } else if (!direct && (port_cfg & 4u) && !((members >> port) & 1u)) {
    *reason = LQ_REASON_VLAN;
  } else if (direct) {
    set = (uint32_t)tuser & 0x3FFu & forwarding;
  } else {
    uint64_t destination = read_mac(frame->stored);
    int      found;
    int      data = lookup_data(destination, frame->vid, frame->decide_lo, frame->decide_hi, &found);
    int      multicast = frame->stored[0] & 1;
    if (data < 0 && unsure != NULL) {
      *unsure = 1;
      set     = members;
    } else {
      if (data < 0) {
        unmodelled("frame %d: destination lookup races a learn or an aging visit", frame->id);
        data  = 0;
        found = 0;
      }
      if (found && !multicast) {
        set = (1u << (data & 0xF)) & members;
      } else if (found && multicast && (data & (1 << 12))) {
        set = group_table[(data >> 4) & 0xFF] & members;
      } else {
        set = members;
      }
    }
    set &= forwarding;
  }
  set &= ~(1u << port);
  if (!*reason && set == 0) *reason = LQ_REASON_NO_DEST;
  return set;
}

/* A frame dropped at commit, for its receive status or by its stream
 * filter, gate or meter, was decided and charged while it was written
 * (interface specification, section 8.3). Its copies count in the upper
 * bounds of occupancy until the buffer reads idle, never in the lower
 * ones, and are never queued. */
static void charge_dropped(frame_t *frame, uint32_t set, int unsure) {
  for (int p = 0; p < PORTS; p++) {
    if (!((set >> p) & 1u)) continue;
    copy_t *copy = (copy_t *)calloc(1, sizeof *copy);
    copy->frame       = frame;
    copy->port        = p;
    copy->queue       = p * CLASSES + frame->klass;
    copy->fate        = FATE_GONE;
    copy->charge_only = 1;
    copy->release_lo  = frame->commit_lo;
    copy->release_hi  = WALKED;
    frame->copies[frame->copy_count++] = copy;
  }
  int ppd = frame->ppd;
  admit(frame);
  frame->ppd = ppd;
  for (int i = 0; i < frame->copy_count; i++) {
    copy_t *copy = frame->copies[i];
    if (unsure && copy->adm == ADM_YES) copy->adm = ADM_MAYBE;
    if (copy->adm == ADM_NO) copy->release_hi = -T_INF;
    else live_add(copy);
  }
  frame_account(frame);
  reconsider(frame);
}

/* A frame with a receive status other than OK from a port that passes it
 * to the buffer. A frame over the maximum is stored up to the maximum. */
static void charge_rx_dropped(int port, const uint8_t *bytes, int stored_len, int64_t sfd, int64_t end, int tuser) {
  int reason = 0;
  int unsure = 0;
  frame_t *frame = new_frame(port, bytes, stored_len, sfd, end);
  if (stored_len < 18) {
    frame->header_drop = 1;
    reconsider(frame);
    return;
  }
  int      direct = port == HOST && ((tuser >> 15) & 1);
  classify(frame);
  if (direct) frame->klass = (tuser >> 10) & 7;
  uint32_t set = destinations(frame, direct, tuser, &reason, &unsure);
  if (reason) {
    frame->header_drop = 1;
    reconsider(frame);
    return;
  }
  frame->rx_drop    = 1;
  frame->unsure_set = unsure;
  charge_dropped(frame, set, unsure);
}

static void receive(int port, const uint8_t *bytes, int nbytes, int phy_error, int64_t sfd, int64_t end, int tuser) {
  int reason = 0;
  int stored_len;

  if (nbytes > MAX_BYTES) nbytes = MAX_BYTES;
  if (port < 0 || port >= PORTS) {
    unmodelled("frame reported on port %d", port);
    return;
  }
  if (end > now_ps) lq_ref_time(end);
  rx_busy_ps = max64(rx_busy_ps, end + COMMIT_PS);

  /* receive checks */
  if (port < ETH_PORTS) {
    int      maxlen = (int)(reg(mac_port_reg(port, LQ_MAC_MAXLEN)) & 0x7FFu);
    uint32_t fcs = nbytes >= 4 ? fcs_of(bytes, nbytes - 4) : 0;
    uint32_t seen = nbytes >= 4 ? (uint32_t)bytes[nbytes - 4] | (uint32_t)bytes[nbytes - 3] << 8 |
                                      (uint32_t)bytes[nbytes - 2] << 16 | (uint32_t)bytes[nbytes - 1] << 24
                                : ~fcs;
    if (!(reg(mac_port_reg(port, LQ_MAC_CTRL)) & 1u)) return;
    if (phy_error) {
      reason = LQ_REASON_PHY;
      rmon(port, LQ_RMON_RX_PHY, 1);
    } else if (nbytes > maxlen) {
      reason = LQ_REASON_OVERSIZE;
      rmon(port, LQ_RMON_RX_OVERSIZE, 1);
    } else if (nbytes < 64) {
      rmon(port, LQ_RMON_RX_RUNT, 1);
      /* a runt of MAC_RUNT_MAX bytes or fewer never leaves the MAC */
      if (nbytes <= MAC_RUNT_MAX) return;
      reason = LQ_REASON_RUNT;
    } else if (fcs != seen) {
      reason = LQ_REASON_FCS;
      rmon(port, LQ_RMON_RX_FCS, 1);
    } else {
      rmon(port, LQ_RMON_RX_FRAMES, 1);
      rmon(port, LQ_RMON_RX_OCTETS, nbytes);
      rmon(port, size_bin(nbytes, LQ_RMON_RX_64), 1);
      if (read_mac(bytes) == 0xFFFFFFFFFFFFull) rmon(port, LQ_RMON_RX_BCAST, 1);
      else if (bytes[0] & 1) rmon(port, LQ_RMON_RX_MCAST, 1);
    }
    stored_len = nbytes - 4;
  } else {
    int maxlen = (int)(reg(mac_port_reg(0, LQ_MAC_MAXLEN)) & 0x7FFu);
    if (nbytes < 60) reason = LQ_REASON_RUNT;
    else if (nbytes > maxlen - 4) reason = LQ_REASON_OVERSIZE;
    stored_len = nbytes;
  }
  if (reason) {
    int maxlen = (int)(reg(mac_port_reg(port < ETH_PORTS ? port : 0, LQ_MAC_MAXLEN)) & 0x7FFu);
    drop_frame(port, reason);
    charge_rx_dropped(port, bytes, stored_len < maxlen - 4 ? stored_len : maxlen - 4, sfd, end, tuser);
    return;
  }

  frame_t *frame = new_frame(port, bytes, stored_len, sfd, end);
  int      direct = port == HOST && ((tuser >> 15) & 1);
  classify(frame);
  if (direct) frame->klass = (tuser >> 10) & 7;

  /* learning, issued at commit for every good frame */
  uint64_t source = read_mac(frame->stored + 6);
  uint32_t port_cfg = fwd_port_cfg(port);
  if (!direct && !(frame->stored[6] & 1) && (reg(LQ_UNIT_FWD + LQ_FWD_CTRL) & 1u) && (port_cfg & 2u) &&
      (LQ_REF_LEARN_WHEN_PORT_OFF || (port_cfg & 1u)))
    learn(frame, source);

  /* header pipeline */
  uint32_t set = destinations(frame, direct, tuser, &reason, NULL);

  /* stream filtering */
  if (!reason && has_psfp) {
    stream_filter(frame, 0);
    if (frame->psfp_drop == TRI_YES) {
      frame_account(frame);
      charge_dropped(frame, set, 0);
      return;
    }
  } else if (has_psfp && !LQ_REF_FILTER_COUNT_AFTER_HEADER) {
    stream_filter(frame, 1);
  }
  if (reason) {
    drop_frame(port, reason);
    frame->header_drop = 1;
    reconsider(frame);
    return;
  }

  /* copies, admission, append */
  for (int p = 0; p < PORTS; p++) {
    if (!((set >> p) & 1u)) continue;
    copy_t *copy = (copy_t *)calloc(1, sizeof *copy);
    copy->frame      = frame;
    copy->port       = p;
    copy->queue      = p * CLASSES + frame->klass;
    copy->fate       = FATE_QUEUED;
    copy->release_hi = T_INF;
    copy->release_lo = queues[copy->queue].held && frame->psfp_drop == TRI_NO ? T_INF : frame->commit_lo;
    edit_for_port(frame, p, copy);
    uint32_t max_sdu = reg(LQ_UNIT_BUF + LQ_BUF_MAX_SDU((uint32_t)copy->queue)) & 0x7FFu;
    copy->over_sdu   = max_sdu != 0 && copy->egress_len > (int)max_sdu;
    frame->copies[frame->copy_count++] = copy;
  }
  admit(frame);
  for (int i = 0; i < frame->copy_count; i++) {
    copy_t *copy = frame->copies[i];
    if (copy->adm == ADM_NO) {
      copy->release_hi = -T_INF;
      continue;
    }
    if (frame->ppd == TRI_YES) {
      /* dropped at the last byte, charged until its chunks are freed */
      copy->release_hi = WALKED;
      live_add(copy);
      continue;
    }
    if (copy->over_sdu) {
      /* refused at commit, charged until the walker has released it */
      copy->fate       = FATE_REFUSED;
      copy->release_lo = frame->commit_lo;
      copy->release_hi = WALKED;
      live_add(copy);
      continue;
    }
    if (copy->port == HOST && host_tx_off()) copy->tx_lost = TX_DISABLE;
    queue_insert(copy);
    live_add(copy);
  }
  frame_account(frame);
  reconsider(frame);
}

/* The meter outcome of a frame, once every frame that may commit before it
 * is known. A frame dropped by its meter leaves its queues. */
void lq_ref_psfp_resolve(int id, int drop, int reasons, int yellow) {
  if (id < 0 || id >= frame_count) return;
  frame_t *frame = frames[id];
  int      sent = 0;
  for (int i = 0; i < frame->copy_count; i++) sent |= frame->copies[i]->fate == FATE_SENT;
  if (sent && drop == TRI_YES) {
    unmodelled("frame %d left before its meter outcome was known", id);
    drop = TRI_MAYBE;
  }
  frame->psfp_drop    = drop;
  frame->psfp_reasons = reasons;
  frame->yellow       = yellow;
  for (int i = 0; i < frame->copy_count; i++) {
    copy_t *copy = frame->copies[i];
    if (yellow == TRI_YES && copy->expect_yellow != NULL)
      memcpy(copy->expect, copy->expect_yellow, (size_t)copy->expect_len);
    if (yellow != TRI_MAYBE) {
      free(copy->expect_yellow);
      copy->expect_yellow = NULL;
    }
    if (drop == TRI_YES && copy->adm != ADM_NO && copy->fate == FATE_QUEUED) {
      copy->fate       = FATE_GONE;
      copy->release_hi = WALKED;
      queue_remove(copy);
    }
  }
  frame_account(frame);
}

void lq_ref_rx_frame(int port, const svOpenArrayHandle bytes, int nbytes, int phy_error, int64_t sfd_ps,
                     int64_t end_ps, int host_tuser) {
  static uint8_t scratch[MAX_BYTES];
  receive(port, dpi_bytes(bytes, nbytes, scratch), nbytes, phy_error, sfd_ps, end_ps, host_tuser);
}

void lq_ref_rx_lost(int port, int kind) {
  if (port < 0 || port >= PORTS) return;
  rx_busy_ps = max64(rx_busy_ps, now_ps + COMMIT_PS);
  switch (kind) {
    case LQ_REF_LOST_ABORT:    drop_frame(port, LQ_REASON_RX_ABORT); break;
    case LQ_REF_LOST_PREAMBLE: rmon(port, LQ_RMON_RX_PREAMBLE, 1); break;
    case LQ_REF_LOST_RESTART:  break; /* discarded before the crossing is usable, not counted */
    default: break;
  }
}

/* ============================================================================
 * Transmit: matching against the queues
 * ============================================================================
 */
static int swappable(const copy_t *earlier, const copy_t *later) {
  if (earlier->frame->port == later->frame->port) return 0;
  return later->frame->end - earlier->frame->end < ORDER_PS;
}

/* Settles a copy skipped by a later frame of its queue: it was not sent. */
static int settle_skipped(copy_t *copy) {
  frame_t *frame = copy->frame;
  if (frame->psfp_drop == TRI_MAYBE && copy->adm == ADM_YES && frame->ppd == TRI_NO && !copy->res_optional) {
    for (int i = 0; i < frame->copy_count; i++)
      if (frame->copies[i]->fate == FATE_SENT) return 0;
    frame->psfp_drop = TRI_YES;
    lq_psfp_settle(frame->id, 0, TRI_NO);
    for (int i = 0; i < frame->copy_count; i++) {
      copy_t *other = frame->copies[i];
      if (other->adm == ADM_NO) continue;
      other->release_hi = WALKED;
      other->fate       = FATE_GONE;
      if (other != copy) queue_remove(other);
    }
  } else if (copy->adm == ADM_MAYBE && frame->ppd == TRI_MAYBE) {
    /* Refused by admission, or admitted and then lost to partial packet
     * discard. Neither can be told from the pins, so both reasons stay open
     * and the chunks stay charged until the buffer reads idle. */
    copy->fate       = FATE_GONE;
    copy->release_hi = WALKED;
  } else if (copy->adm == ADM_MAYBE) {
    copy->adm  = ADM_NO;
    copy->fate = FATE_GONE;
    copy->release_hi = -T_INF;
  } else if (frame->ppd == TRI_MAYBE) {
    for (int i = 0; i < frame->copy_count; i++)
      if (frame->copies[i]->fate == FATE_SENT) return 0;
    frame->ppd = TRI_YES;
    for (int i = 0; i < frame->copy_count; i++) {
      copy_t *other = frame->copies[i];
      if (other->adm == ADM_NO) continue;
      other->release_hi = WALKED;
      if (other != copy) queue_remove(other);
    }
  } else if (copy->res_optional) {
    copy->fate       = FATE_RESDROP;
    copy->release_hi = WALKED;
  } else if (copy->step_drop == SCHED_MAYBE) {
    copy->fate       = FATE_STEPDROP;
    copy->release_hi = WALKED;
  } else if (copy->tx_lost) {
    copy->fate       = FATE_TXLOST;
    copy->release_hi = WALKED;
    tx_lost_sure[copy->port]++;
  } else {
    return 0;
  }
  queue_remove(copy);
  frame_account(frame);
  return 1;
}

/* 1 for the copy's bytes, 2 for its drop-eligible variant, 0 for neither */
static int copy_matches(const copy_t *copy, const uint8_t *bytes, int nbytes, int prefix) {
  if (prefix ? nbytes > copy->expect_len : nbytes != copy->expect_len) return 0;
  if (memcmp(bytes, copy->expect, (size_t)nbytes) == 0) return 1;
  if (copy->expect_yellow != NULL && memcmp(bytes, copy->expect_yellow, (size_t)nbytes) == 0) return 2;
  return 0;
}

static int matched_yellow;

static copy_t *find_match(int port, const uint8_t *bytes, int nbytes, int prefix, char *heads, size_t heads_size) {
  size_t used = 0;
  heads[0] = '\0';
  for (int klass = CLASSES - 1; klass >= 0; klass--) {
    copy_t *first_mandatory = NULL;
    int     shown = 0;
    for (copy_t *copy = queues[port * CLASSES + klass].head; copy != NULL; copy = copy->next) {
      if (first_mandatory != NULL && copy->frame->end - first_mandatory->frame->end >= ORDER_PS) break;

      /* every earlier mandatory copy must be free to follow this one */
      int allowed = 1;
      for (copy_t *earlier = queues[port * CLASSES + klass].head; earlier != copy; earlier = earlier->next)
        if (!copy_optional(earlier) && !earlier->overtaken && !swappable(earlier, copy)) allowed = 0;

      if (allowed) {
        int same = copy_matches(copy, bytes, nbytes, prefix);
        if (same) {
          matched_yellow = same == 2 ? TRI_YES : copy->expect_yellow != NULL ? TRI_NO : TRI_MAYBE;
          return copy;
        }
        if (shown++ < 3 && used + 64 < heads_size)
          used += (size_t)snprintf(heads + used, heads_size - used, " [class %d frame %d len %d]", klass,
                                   copy->frame->id, copy->expect_len);
      }
      if (first_mandatory == NULL && !copy_optional(copy) && !copy->overtaken) first_mandatory = copy;
    }
  }
  return NULL;
}

/* Bytes that differ from the copy, and from its drop-eligible variant
 * (variant 1) */
static int copy_differs(const copy_t *copy, const uint8_t *bytes, int nbytes, int *first, int *variant) {
  int best = nbytes + 1;
  if (nbytes != copy->expect_len) return best;
  for (int kind = 0; kind < 2; kind++) {
    const uint8_t *expect = kind ? copy->expect_yellow : copy->expect;
    int            count = 0;
    int            at = -1;
    if (expect == NULL) continue;
    for (int i = 0; i < nbytes; i++)
      if (bytes[i] != expect[i]) {
        if (at < 0) at = i;
        count++;
      }
    if (count < best) {
      best     = count;
      *first   = at;
      *variant = kind;
    }
  }
  return best;
}

/* Resynchronisation after a frame that no head explains. The frame is
 * matched anywhere in the port's queues, exactly or else as a copy of the
 * same length with at most an eighth of its bytes changed. The mandatory
 * copies ahead of it that it may not pass are marked overtaken, are not
 * owed any more and no longer hold back their queue. One lost, late or
 * corrupted frame so gives one error, and the later frames of the queue are
 * still matched. */
static char resync_text[512];

static copy_t *resync(int port, const uint8_t *bytes, int nbytes) {
  copy_t *found = NULL;
  int     fewest = nbytes / 8 + 1;
  int     first = -1;
  int     variant = 0;
  int     passed = 0;
  size_t  used;

  for (int klass = CLASSES - 1; klass >= 0 && fewest > 0; klass--)
    for (copy_t *copy = queues[port * CLASSES + klass].head; copy != NULL && fewest > 0; copy = copy->next) {
      int at = -1;
      int kind = 0;
      int count = copy_differs(copy, bytes, nbytes, &at, &kind);
      if (count < fewest) {
        fewest  = count;
        first   = at;
        variant = kind;
        found   = copy;
      }
    }
  if (found == NULL) return NULL;
  matched_yellow = found->expect_yellow == NULL ? TRI_MAYBE : variant ? TRI_YES : TRI_NO;

  used = (size_t)snprintf(resync_text, sizeof resync_text, "port %d class %d: frame %d (ended %.1f ns)", port,
                          found->queue % CLASSES, found->frame->id, found->frame->end / 1000.0);
  if (fewest > 0)
    used += (size_t)snprintf(resync_text + used, sizeof resync_text - used,
                             " has %d bytes changed, the first at byte %d (0x%02x, expected 0x%02x)", fewest, first,
                             bytes[first], (variant ? found->expect_yellow : found->expect)[first]);
  for (copy_t *earlier = queues[found->queue].head; earlier != found; earlier = earlier->next) {
    if (copy_optional(earlier) || earlier->overtaken || swappable(earlier, found)) continue;
    earlier->overtaken = 1;
    passed++;
    if (passed <= 3 && used + 80 < sizeof resync_text)
      used += (size_t)snprintf(resync_text + used, sizeof resync_text - used, "%s frame %d (ended %.1f ns)",
                               passed > 1 ? "," : fewest > 0 ? " and left ahead of" : " left ahead of",
                               earlier->frame->id, earlier->frame->end / 1000.0);
  }
  if (passed > 3 && used + 20 < sizeof resync_text)
    snprintf(resync_text + used, sizeof resync_text - used, " and %d more", passed - 3);
  return found;
}

/* A free admission of a copy still queued is decided again once copies seen
 * at the pins, settled outcomes and time passed may have tightened its
 * bounds. Only free outcomes are narrowed, and the frame's PPD is kept. The
 * window stays well inside KEEP_PS, so no copy that it meets is pruned. */
static void narrow_free(int queue) {
  int budget = 64;
  for (copy_t *copy = queues[queue].head; copy != NULL && budget > 0;) {
    copy_t  *next  = copy->next;
    frame_t *frame = copy->frame;
    int      old_adm[PORTS];
    int      old_mask[PORTS];
    int      old_ppd = frame->ppd;
    int      changed = 0;
    if (copy->adm != ADM_MAYBE || copy->fate != FATE_QUEUED || copy->charge_only || copy->overtaken ||
        frame->decide_lo < now_ps - NARROW_PS) {
      copy = next;
      continue;
    }
    budget--;
    for (int k = 0; k < frame->copy_count; k++) {
      old_adm[k]  = frame->copies[k]->adm;
      old_mask[k] = frame->copies[k]->refuse_mask;
    }
    admit(frame);
    frame->ppd = old_ppd;
    for (int k = 0; k < frame->copy_count; k++) {
      copy_t *other = frame->copies[k];
      int     fresh = other->adm;
      int     fresh_mask = other->refuse_mask;
      other->adm         = old_adm[k];
      other->refuse_mask = old_mask[k];
      if (old_adm[k] != ADM_MAYBE || fresh == ADM_MAYBE || other->fate != FATE_QUEUED || other->charge_only ||
          other->overtaken)
        continue;
      changed = 1;
      other->adm = fresh;
      if (fresh == ADM_NO) {
        other->refuse_mask = fresh_mask;
        other->fate        = FATE_GONE;
        other->release_hi  = -T_INF;
        queue_remove(other);
      }
    }
    if (changed) frame_account(frame);
    copy = next;
  }
}

static void take(copy_t *copy, int sent, int64_t end) {
  queue_t *queue = &queues[copy->queue];
  frame_t *frame = copy->frame;

  /* earlier copies that this one overtook without the freedom to */
  for (copy_t *earlier = queue->head; earlier != NULL && earlier != copy;) {
    copy_t *next = earlier->next;
    if (!swappable(earlier, copy)) settle_skipped(earlier);
    earlier = next;
  }
  if (frame->psfp_drop == TRI_MAYBE || (frame->yellow == TRI_MAYBE && matched_yellow != TRI_MAYBE)) {
    int yellow = frame->yellow == TRI_MAYBE ? matched_yellow : frame->yellow;
    lq_psfp_settle(frame->id, 1, yellow);
    frame->psfp_drop = TRI_NO;
    if (yellow != TRI_MAYBE) frame->yellow = yellow;
    for (int i = 0; i < frame->copy_count; i++)
      if (frame->copies[i]->fate == FATE_QUEUED && frame->yellow != TRI_MAYBE) {
        copy_t *other = frame->copies[i];
        if (frame->yellow == TRI_YES && other->expect_yellow != NULL) memcpy(other->expect, other->expect_yellow, (size_t)other->expect_len);
        free(other->expect_yellow);
        other->expect_yellow = NULL;
      }
  }
  copy->adm        = ADM_YES;
  copy->fate       = sent ? FATE_SENT : FATE_ABORTED;
  copy->lead_ok    = lead_holds(copy);
  copy->release_hi = end;
  copy->res_optional = 0;
  copy->step_drop    = 0;
  copy->tx_lost      = 0;
  if (frame->ppd == TRI_MAYBE) {
    frame->ppd = TRI_NO;
    for (int i = 0; i < frame->copy_count; i++) {
      copy_t *other = frame->copies[i];
      if (other->fate != FATE_GONE || other->adm != ADM_MAYBE) continue;
      other->adm        = ADM_NO;
      other->release_hi = -T_INF;
    }
  }
  queue_remove(copy);
  frame_account(frame);
  narrow_free(copy->queue);
}

/* ============================================================================
 * Selection between the heads of a port
 * ============================================================================
 * Interface specification, section 11.1. Only heads that can start compete,
 * so the wire never idles while a head could go.
 */
#define SELECT_PRESENT_PS 1000000 /* commit to surely presentable, the model's own bound */
#define SELECT_HOLD_PS    4000000 /* a held frame is chosen at most this long before its start */
#define SELECT_MARGIN_PS  100000

static copy_t *first_queued(int queue) {
  for (copy_t *copy = queues[queue].head; copy != NULL; copy = copy->next)
    if (copy_in_queue(copy)) return copy;
  return NULL;
}

/* The wire of port was idle before next started. A head that was surely
 * presentable and surely inside an open window of its class for its whole
 * occupancy, from a point that leaves the longest choice-to-SFD time of
 * sections 13.4 and 13.6 before next's start, should have gone first,
 * unless a frame may have been held for its window, the transmitter was
 * off or a shaper runs on the port. */
static int select_idle_error(int port, const copy_t *next, int64_t sfd_ps) {
  int64_t byte_ps = port_byte_ps(port);
  int64_t clock_ps = port < 8 ? 8000 : 6400;
  int64_t latency_ps = (port < 8 ? 265000 : 124000) + 27 * CORE_PS;
  int64_t start_ps = sfd_ps - 8 * byte_ps;
  int64_t idle_from = tx_last_end[port] + 15 * byte_ps + 2 * clock_ps;
  int64_t hold_from = idle_from - SELECT_HOLD_PS;

  if (port >= ETH_PORTS || tx_last_end[port] <= 0) return 0;
  if (start_ps <= idle_from + SELECT_MARGIN_PS) return 0;
  if (has_cbs && shaper_enable[port] != 0) return 0;
  if (tx_hold[port] || tx_hold_changed[port] >= hold_from) return 0;
  for (int klass = 0; klass < CLASSES; klass++)
    for (copy_t *copy = queues[port * CLASSES + klass].head; copy != NULL; copy = copy->next)
      if (copy_in_queue(copy) && copy->frame->commit_lo <= start_ps &&
          !sched_surely_open(port, klass, hold_from, start_ps))
        return 0;

  for (int klass = 0; klass < CLASSES; klass++) {
    int      queue = port * CLASSES + klass;
    copy_t  *head = first_queued(queue);
    int64_t  begin;
    if (head == NULL || head == next || copy_optional(head) || head->overtaken || queues[queue].held) continue;
    begin = max64(head->frame->commit_hi + SELECT_PRESENT_PS + latency_ps, idle_from);
    if (begin + SELECT_MARGIN_PS > start_ps) continue;
    if (!sched_surely_open(port, klass, begin - 2 * SELECT_MARGIN_PS,
                           start_ps + lq_ref_sched_occupancy(port, head->egress_len) + 2 * SELECT_MARGIN_PS))
      continue;
    set_error("port %d: the wire was idle %lld ps before frame %d of class %d while frame %d of class %d could start",
              port, (long long)(start_ps - idle_from), next->frame->id, next->queue % CLASSES, head->frame->id,
              klass);
    return 1;
  }
  return 0;
}

int lq_ref_tx_frame(int port, const svOpenArrayHandle bytes_handle, int nbytes, int64_t sfd_ps, int64_t host_tuser) {
  static uint8_t scratch[MAX_BYTES];
  const uint8_t *bytes = dpi_bytes(bytes_handle, nbytes, scratch);
  return lq_ref_tx_bytes(port, bytes, nbytes, sfd_ps, host_tuser);
}

static int tx_bytes(int port, const uint8_t *bytes, int nbytes, int64_t sfd_ps, int64_t host_tuser);

/* A resynchronised frame fails with its resync text ahead of any other error */
int lq_ref_tx_bytes(int port, const uint8_t *bytes, int nbytes, int64_t sfd_ps, int64_t host_tuser) {
  char text[sizeof resync_text + sizeof error_text + 2];
  int  result;

  resync_text[0] = '\0';
  result = tx_bytes(port, bytes, nbytes, sfd_ps, host_tuser);
  if (resync_text[0] == '\0') return result;
  if (result != 0) snprintf(text, sizeof text, "%s; %s", resync_text, error_text);
  else snprintf(text, sizeof text, "%s", resync_text);
  set_error("%s", text);
  return 5;
}

static int tx_bytes(int port, const uint8_t *bytes, int nbytes, int64_t sfd_ps, int64_t host_tuser) {
  char    heads[512];
  int64_t end = sfd_ps + (int64_t)nbytes * port_byte_ps(port);
  int     launch_error;

  if (port < 0 || port >= PORTS) {
    set_error("frame seen on port %d", port);
    return 1;
  }
  if (end > now_ps) lq_ref_time(end);
  if (nbytes > MAX_BYTES) nbytes = MAX_BYTES;

  copy_t *copy = find_match(port, bytes, nbytes, 0, heads, sizeof heads);
  if (copy == NULL) copy = resync(port, bytes, nbytes);
  if (copy == NULL) {
    set_error("port %d: unexpected frame of %d bytes at %lld ps (dst %02x%02x%02x%02x%02x%02x); may leave now:%s",
              port, nbytes, (long long)sfd_ps, bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5],
              heads[0] ? heads : " nothing");
    return 1;
  }

  frame_t *frame = copy->frame;
  int64_t  bound = (int64_t)(reg(LQ_UNIT_OQ + LQ_OQ_BOUND(copy->queue)) & 0xFFFFFFu) * 64000;
  launch_error = launch_window(copy, nbytes, sfd_ps);
  if (!launch_error) launch_error = select_idle_error(port, copy, sfd_ps);
  tx_last_end[port] = end;
  if (port != HOST) {
    char text[512];
    if (shaper_frame(port, copy->queue % CLASSES, nbytes, sfd_ps, frame->end, text, (int)sizeof text) &&
        !launch_error) {
      set_error("frame %d: %s", frame->id, text);
      launch_error = 1;
    }
  }
  if (bound != 0 && port != HOST) {
    int64_t limit = frame->sfd + bound + (int64_t)(bound * PPM_TOL) + 10000 + RES_GRACE_PS + selection_slack_ps(port);
    if (sfd_ps > limit) {
      set_error("port %d: frame %d sent %lld ps after arrival, past its residence bound of %lld ps", port, frame->id,
                (long long)(sfd_ps - frame->sfd), (long long)bound);
      take(copy, 1, end);
      return 2;
    }
  }

  if (port == HOST) {
    uint64_t tuser = (uint64_t)host_tuser;
    uint64_t want = (uint64_t)frame->port << 32 | (uint64_t)frame->klass << 36 | (uint64_t)frame->ptp << 39;
    if ((tuser & ~0xFFFFFFFFull) != want) {
      set_error("port 10: frame %d tuser[63:32] 0x%08llx, expected 0x%08llx", frame->id,
                (unsigned long long)(tuser >> 32), (unsigned long long)(want >> 32));
      take(copy, 1, end);
      return 3;
    }
  } else {
    rmon(port, LQ_RMON_TX_FRAMES, 1);
    rmon(port, LQ_RMON_TX_OCTETS, nbytes);
    rmon(port, size_bin(nbytes, LQ_RMON_TX_64), 1);
    if (read_mac(bytes) == 0xFFFFFFFFFFFFull) rmon(port, LQ_RMON_TX_BCAST, 1);
    else if (bytes[0] & 1) rmon(port, LQ_RMON_TX_MCAST, 1);
  }
  copy->sent_known = 1;
  copy->sent_sfd   = sfd_ps;
  take(copy, 1, end);
  return launch_error ? 4 : 0;
}

/* A frame cut off by a transmit reset: the bytes seen before the cut. */
int lq_ref_tx_abort(int port, const svOpenArrayHandle bytes_handle, int nbytes) {
  static uint8_t scratch[MAX_BYTES];
  char           heads[512];
  const uint8_t *bytes = dpi_bytes(bytes_handle, nbytes, scratch);
  if (port < 0 || port >= PORTS) return 1;
  copy_t *copy = find_match(port, bytes, nbytes, 1, heads, sizeof heads);
  if (copy == NULL) {
    set_error("port %d: cut-off frame of %d bytes matches no frame that may leave:%s", port, nbytes,
              heads[0] ? heads : " nothing");
    return 1;
  }
  count(egr_reg(port, LQ_EGR_ABORTS), 1, 1);
  rmon(port, LQ_RMON_TX_ABORT, 1);
  tx_cut[port]++;
  tx_last_end[port] = now_ps;
  shaper_lost(port, copy->queue % CLASSES);
  take(copy, 0, now_ps);
  return 0;
}

/* A frame cut off by clearing the transmit enable (section 11.5). It counts
 * in TX_ABORT and in LQ_EGR_ABORTS. */
int lq_ref_tx_cut(int port, const svOpenArrayHandle bytes_handle, int nbytes) {
  static uint8_t scratch[MAX_BYTES];
  char           heads[512];
  const uint8_t *bytes = dpi_bytes(bytes_handle, nbytes, scratch);
  if (port < 0 || port >= ETH_PORTS) return 1;
  copy_t *copy = find_match(port, bytes, nbytes, 1, heads, sizeof heads);
  if (copy == NULL) {
    set_error("port %d: frame cut by the transmit enable, %d bytes, matches no frame that may leave:%s", port,
              nbytes, heads[0] ? heads : " nothing");
    return 1;
  }
  count(egr_reg(port, LQ_EGR_ABORTS), 1, 1);
  rmon(port, LQ_RMON_TX_ABORT, 1);
  tx_cut[port]++;
  tx_last_end[port] = now_ps;
  shaper_lost(port, copy->queue % CLASSES);
  take(copy, 0, now_ps);
  return 0;
}

/* At the assertion of a transmit reset, every copy that selection may
 * already have taken can be lost whole (section 3). Queues that could not
 * send are left alone. */
void lq_ref_tx_hold(int port, int hold) {
  if (port < 0 || port >= PORTS) return;
  if (hold && !tx_hold[port]) {
    for (int klass = 0; klass < CLASSES; klass++) {
      int queue = port * CLASSES + klass;
      if (queues[queue].held) continue;
      for (copy_t *copy = queues[queue].head; copy != NULL; copy = copy->next) {
        if (!copy_in_queue(copy) || copy->frame->commit_lo > now_ps + TX_SEEN_PS) continue;
        copy->tx_lost = TX_RESET;
        frame_account(copy->frame);
      }
    }
  }
  if (tx_hold[port] != (hold != 0)) tx_hold_changed[port] = lead_break_ps[port] = now_ps;
  if (hold && !tx_hold[port] && port < 8) drop_hazard();
  tx_hold[port] = hold != 0;
  update_holds();
}

/* Every chunk is free again, so every dropped copy has been walked, and no
 * queue holds a frame: a copy the model still keeps as free was not
 * queued, exactly as if a later frame of its queue had overtaken it. */
void lq_ref_buffer_idle(void) {
  for (int queue = 0; queue < QUEUES; queue++) {
    copy_t *copy = queues[queue].head;
    while (copy != NULL) {
      copy_t *next = copy->next;
      if (copy_in_queue(copy) && copy_optional(copy)) settle_skipped(copy);
      copy = next;
    }
  }
  for (int i = 0; i < live_count; i++) {
    copy_t *copy = live[i];
    if (copy->release_hi == WALKED && copy->fate != FATE_QUEUED) copy->release_hi = now_ps;
    else if (copy->release_hi == WALKED && (copy->frame->ppd == TRI_YES || copy->frame->psfp_drop == TRI_YES))
      copy->release_hi = now_ps;
  }
  for (int i = 0; i < dropping_count; i++) dropping[i]->drop_free_hi = min64(dropping[i]->drop_free_hi, now_ps);
}

void lq_ref_tx_losses(int port, int *cut, int *lost_sure, int *lost_free) {
  *cut = *lost_sure = *lost_free = 0;
  if (port < 0 || port >= PORTS) return;
  *cut       = tx_cut[port];
  *lost_sure = tx_lost_sure[port];
  for (int klass = 0; klass < CLASSES; klass++)
    for (copy_t *copy = queues[port * CLASSES + klass].head; copy != NULL; copy = copy->next)
      if (copy->tx_lost && copy_in_queue(copy)) (*lost_free)++;
}

const char *lq_ref_error(void) { return error_text; }

int lq_ref_status(void) { return status_count; }

const char *lq_ref_status_text(void) { return status_text; }

/* Frames that must still leave the port. Held queues and free outcomes do not count. */
int lq_ref_pending(int port) {
  int total = 0;
  if (port < 0 || port >= PORTS) return 0;
  for (int klass = 0; klass < CLASSES; klass++) {
    int queue = port * CLASSES + klass;
    if (queues[queue].held) continue;
    for (copy_t *copy = queues[queue].head; copy != NULL; copy = copy->next)
      if (copy_in_queue(copy) && !copy_optional(copy) && !copy->overtaken) total++;
  }
  return total;
}

int lq_ref_held(int port) {
  int total = 0;
  if (port < 0 || port >= PORTS) return 0;
  for (int klass = 0; klass < CLASSES; klass++)
    for (copy_t *copy = queues[port * CLASSES + klass].head; copy != NULL; copy = copy->next)
      if (copy_in_queue(copy)) total++;
  return total;
}

/* Sure drops of a reason over all ports, or all copies for the egress reasons. */
int lq_ref_drops(int reason) {
  int64_t total = 0;
  if ((reason >= (int)LQ_REASON_FCS && reason <= (int)LQ_REASON_PPD) || reason == (int)LQ_REASON_QUEUE_SDU) {
    for (int port = 0; port < PORTS; port++) total += count_lo[(LQ_UNIT_BUF + LQ_BUF_DROP(port, (uint32_t)reason)) >> 2];
  } else if (reason == (int)LQ_REASON_RESIDENCE) {
    for (int queue = 0; queue < QUEUES; queue++) total += count_lo[(LQ_UNIT_OQ + LQ_OQ_RES_DROPS(queue)) >> 2];
  } else if (reason == (int)LQ_REASON_TIME_STEP) {
    for (int port = 0; port < PORTS; port++) total += count_lo[egr_reg(port, LQ_EGR_STEP_DROPS) >> 2];
  } else if (reason == (int)LQ_REASON_TX_ABORT) {
    for (int port = 0; port < PORTS; port++) total += count_lo[egr_reg(port, LQ_EGR_ABORTS) >> 2];
  }
  return (int)total;
}

/* Copy drops of one kind of LQ_BUF_COPY_DROP over all ports: sure, and the most. */
void lq_ref_copy_drops(int kind, int *lo, int *hi) {
  int64_t sure = 0, most = 0;
  for (int port = 0; port < PORTS; port++) {
    uint32_t word = (LQ_UNIT_BUF + LQ_BUF_COPY_DROP((uint32_t)port, (uint32_t)kind)) >> 2;
    sure += count_lo[word];
    most += count_hi[word];
  }
  *lo = (int)sure;
  *hi = (int)most;
}
