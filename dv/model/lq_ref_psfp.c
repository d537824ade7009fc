/* ============================================================================
 * lq_ref_psfp.c : stream filters, stream gates and flow meters of the model
 * ============================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lq_ref.h"
#include "../../sw/lq_regs.h"

/* ============================================================================
 * Sizes and windows
 * ============================================================================
 */
#define FILTERS      256
#define SGATES       128
#define POOL         1024
#define METERS       256
#define REG_WORDS    0x400

#define CORE_PS      3003
#define PPM_TOL      2e-4
#define SET_PS       (40 * CORE_PS)    /* command write to the set or step */
#define STAMP_PS     4000              /* ingress stamp against the true SFD instant */

enum { KIND_NONE, KIND_RW, KIND_CONST, KIND_COUNTER, KIND_STATE, KIND_WO };
enum { CNT_MATCH, CNT_PASS, CNT_SDU, CNT_GATE, CNT_METER, CNT_COUNT };

/* ============================================================================
 * State
 * ============================================================================
 */
typedef struct {
  uint32_t data0;
  uint32_t data1;
  int64_t  count_lo[CNT_COUNT];
  int64_t  count_hi[CNT_COUNT];
  int64_t  last_end_ps;
} filter_t;

typedef struct {
  int      handle;
  int      filter;
  int      meter;
  int      drop;
  int      reasons;
  int      yellow;
  int      colours;
  int      gate;
  int      settled;
} record_t;

static int        has_psfp;
static int        tally[4];
static uint32_t   regs[REG_WORDS];
static uint8_t    unknown_now[REG_WORDS];
static uint32_t   dont_care[REG_WORDS];
static int64_t    snapshot_lo;
static int64_t    snapshot_hi;
static int64_t    filter_snapshot_lo;
static int64_t    filter_snapshot_hi;
static filter_t   filters[FILTERS];
static record_t  *records;
static int        record_capacity;

/* time base as the testbench set it */
static int        time_known;
static uint64_t   time_set_ns;
static int64_t    time_set_lo_ps;
static int64_t    time_set_hi_ps;
static uint32_t   time_regs[0x40];

static uint32_t reg(uint32_t offset) { return regs[(offset & 0xFFFu) >> 2]; }

static void unmodelled(const char *format, ...) __attribute__((format(printf, 1, 2)));

#include <stdarg.h>
static void unmodelled(const char *format, ...) {
  char    text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  lq_ref_unmodelled(text);
}

static record_t *record_of(int id) {
  if (id < 0) return NULL;
  if (id >= record_capacity) {
    int capacity = record_capacity ? record_capacity : 1024;
    while (capacity <= id) capacity *= 2;
    records = (record_t *)realloc(records, sizeof *records * (size_t)capacity);
    memset(records + record_capacity, 0, sizeof *records * (size_t)(capacity - record_capacity));
    for (int i = record_capacity; i < capacity; i++) records[i].handle = -1;
    record_capacity = capacity;
  }
  return &records[id];
}

/* counter ranges: a sure event raises both bounds, a free one the upper */
static void count_add(int64_t *lo, int64_t *hi, int tri) {
  if (tri == LQ_REF_YES) (*lo)++;
  if (tri != LQ_REF_NO) (*hi)++;
}


/* ============================================================================
 * Schedule count of a simulation time
 * ============================================================================
 * The testbench sets the time base before it runs a stream gate. The set
 * takes effect at a cycle between the command write and its mirror here, and
 * the core clock runs within the tolerance of the addend's nominal period.
 */
static double addend_ns(void) {
  uint32_t whole = time_regs[LQ_TIME_ADDEND_NS >> 2] & 0xFFu;
  uint32_t frac  = time_regs[LQ_TIME_ADDEND_FRAC >> 2];
  return (double)whole + (double)frac / 4294967296.0;
}

static int sched_window(int64_t t_ps, int64_t *lo_ns, int64_t *hi_ns) {
  if (!time_known) return 0;
  double rate = addend_ns() * 333.0 / 1000.0;
  double early = (double)(t_ps - time_set_hi_ps) / 1000.0;
  double late  = (double)(t_ps - time_set_lo_ps) / 1000.0;
  double lo = early * rate * (1.0 - PPM_TOL) - STAMP_PS / 1000.0;
  double hi = late * rate * (1.0 + PPM_TOL) + STAMP_PS / 1000.0;
  *lo_ns = (int64_t)time_set_ns + (int64_t)lo - 1;
  *hi_ns = (int64_t)time_set_ns + (int64_t)hi + 1;
  return 1;
}

/* Monotonic count of a simulation time in u, following every addend change
 * from the instant it is mirrored. Only differences are used. */
static int64_t mono_base_ps;
static double  mono_base_u;
static double  mono_rate;

static int64_t lq_psfp_units(int64_t t_ps) { return (int64_t)(mono_base_u + (double)(t_ps - mono_base_ps) * mono_rate); }

static void mono_rate_update(int64_t now_ps) {
  mono_base_u  = (double)lq_psfp_units(now_ps);
  mono_base_ps = now_ps;
  mono_rate    = addend_ns() * 333.0 / 1000.0 * 65536.0 / 1000.0;
}

static void sgate_step(int64_t delta, int64_t now_ps);
static int  sgates_configured(void);

static void time_command(uint32_t data, int64_t now_ps) {
  uint64_t seconds = (uint64_t)(time_regs[LQ_TIME_SET_SEC_HI >> 2] & 0xFFFFu) << 32 |
                     time_regs[LQ_TIME_SET_SEC_LO >> 2];
  uint32_t ns = time_regs[LQ_TIME_SET_NS >> 2];
  if (data & 4u) {
    if (sgates_configured()) unmodelled("time set with a stream gate list installed");
    time_known     = 1;
    time_set_ns    = seconds * 1000000000ull + (ns & 0x3FFFFFFFu);
    time_set_lo_ps = now_ps - SET_PS;
    time_set_hi_ps = now_ps;
  } else if (data & 2u) {
    int64_t delta = (int64_t)(seconds * 1000000000ull + (ns & 0x3FFFFFFFu));
    sgate_step((ns >> 31) & 1u ? -delta : delta, now_ps);
  }
}

static void meter_command(uint32_t data, int64_t now_ps);
static void meter_counter_read(int64_t now_ps);
static void sgate_command(uint32_t data, int64_t now_ps);
static void pool_command(uint32_t data);
static void sgate_status(int64_t now_ps, int64_t *value, uint32_t *free_bits);
static int64_t expect_now_ps;

/* ============================================================================
 * Register map of the unit
 * ============================================================================
 */
int lq_psfp_reg_kind(uint32_t address, uint32_t *mask, uint32_t *reset) {
  uint32_t offset = address & 0xFFFu;
  *reset = 0;
  if ((address & 0xF000u) != LQ_UNIT_PSFP) return -1;
  if (!has_psfp) return KIND_NONE;
  switch (offset) {
    case LQ_FLT_ADDR:     *mask = 0xFFu;       return KIND_RW;
    case LQ_FLT_DATA0:    *mask = 0xFF0107FFu; return KIND_RW;
    case LQ_FLT_DATA1:    *mask = 0x77Fu;      return KIND_RW;
    case LQ_FLT_CMD:      *mask = 0;           return KIND_WO;
    case LQ_FLT_STATUS:   *mask = 1u;          return KIND_CONST;
    case LQ_FLT_CNT_ADDR: *mask = 0x7FFu;      return KIND_RW;
    case LQ_FLT_CNT_DATA: *mask = ~0u;         return KIND_STATE;
    case LQ_MTR_ADDR:     *mask = 0xFFu;       return KIND_RW;
    case LQ_MTR_CIR:
    case LQ_MTR_CBS:
    case LQ_MTR_EIR:
    case LQ_MTR_EBS:      *mask = 0xFFFFFFu;   return KIND_RW;
    case LQ_MTR_CFG:      *mask = 0x3Fu;       return KIND_RW;
    case LQ_MTR_CMD:      *mask = 0;           return KIND_WO;
    case LQ_MTR_STATUS:   *mask = 1u;          return KIND_CONST;
    case LQ_MTR_CNT_ADDR: *mask = 0x3FFu;      return KIND_RW;
    case LQ_MTR_CNT_DATA: *mask = ~0u;         return KIND_STATE;
    case LQ_SG_ADDR:      *mask = 0x7Fu;       return KIND_RW;
    case LQ_SG_CTRL:      *mask = 0x7Fu; *reset = 0x2u; return KIND_RW;
    case LQ_SG_BASE_LO:
    case LQ_SG_BASE_HI:
    case LQ_SG_CYCLE:
    case LQ_SG_CHANGE_LO:
    case LQ_SG_CHANGE_HI:
    case LQ_SG_EXT:
    case LQ_SGP_DATA1:    *mask = ~0u;         return KIND_RW;
    case LQ_SG_LIST:      *mask = 0x07FF03FFu; return KIND_RW;
    case LQ_SG_CMD:
    case LQ_SGP_CMD:      *mask = 0;           return KIND_WO;
    case LQ_SG_STATUS:    *mask = 0xFu;        return KIND_STATE;
    case LQ_SGP_ADDR:     *mask = 0x3FFu;      return KIND_RW;
    case LQ_SGP_DATA0:    *mask = 0x1Fu;       return KIND_RW;
    case LQ_SGP_STATUS:   *mask = 1u;          return KIND_CONST;
    default:              break;
  }
  *mask = 0;
  return KIND_NONE;
}

/* The counter as of the address write. A count is certain only for frames
 * resolved and committed well before, so a filter with frames in the last
 * 2 us is not predicted. */
static void filter_counter_read(int64_t now_ps) {
  uint32_t select = reg(LQ_FLT_CNT_ADDR);
  int      which = (int)((select >> 8) & 7u);
  filter_t *filter = &filters[select & 0xFFu];
  filter_snapshot_lo = filter_snapshot_hi = 0;
  unknown_now[LQ_FLT_CNT_DATA >> 2] = filter->last_end_ps != 0 && now_ps - filter->last_end_ps < 2000000;
  if (which >= CNT_COUNT) return;
  filter_snapshot_lo = filter->count_lo[which];
  filter_snapshot_hi = filter->count_hi[which];
}

static void filter_command(uint32_t data) {
  int index = (int)(reg(LQ_FLT_ADDR) & 0xFFu);
  if (data & 1u) {
    filters[index].data0 = reg(LQ_FLT_DATA0) & 0xFF0107FFu;
    filters[index].data1 = reg(LQ_FLT_DATA1) & 0x77Fu;
  } else {
    regs[LQ_FLT_DATA0 >> 2] = filters[index].data0;
    regs[LQ_FLT_DATA1 >> 2] = filters[index].data1;
  }
}

int lq_psfp_write(uint32_t address, uint32_t data, int64_t now_ps) {
  uint32_t mask, reset;
  uint32_t offset = address & 0xFFFu;

  if ((address & 0xF000u) == LQ_UNIT_TIME) {
    if (offset < sizeof time_regs) time_regs[offset >> 2] = data;
    if (offset == LQ_TIME_CMD) time_command(data, now_ps);
    if (offset == LQ_TIME_ADDEND_NS || offset == LQ_TIME_ADDEND_FRAC) mono_rate_update(now_ps);
    return 0;
  }
  if ((address & 0xF000u) != LQ_UNIT_PSFP || !has_psfp) return 0;

  int kind = lq_psfp_reg_kind(address, &mask, &reset);
  if (kind == KIND_RW) {
    if (offset == LQ_MTR_CFG) mask &= ~LQ_MTR_CFG_MARKED;
    regs[offset >> 2] = data & mask;
    unknown_now[offset >> 2] = 0;
    dont_care[offset >> 2] = 0;
    if (offset == LQ_MTR_CNT_ADDR) meter_counter_read(now_ps);
    if (offset == LQ_FLT_CNT_ADDR) filter_counter_read(now_ps);
    return 1;
  }
  switch (offset) {
    case LQ_FLT_CMD: filter_command(data); break;
    case LQ_MTR_CMD: meter_command(data, now_ps); break;
    case LQ_SG_CMD:  sgate_command(data, now_ps); break;
    case LQ_SGP_CMD: pool_command(data); break;
    default:         break;
  }
  return 1;
}

int lq_psfp_known(uint32_t address) {
  uint32_t mask, reset;
  int      kind = lq_psfp_reg_kind(address, &mask, &reset);
  if (kind <= KIND_NONE || kind == KIND_WO) return 0;
  return !unknown_now[(address & 0xFFFu) >> 2];
}

int lq_psfp_expect(uint32_t address, int64_t *lo, int64_t *hi, uint32_t *mask) {
  uint32_t reset;
  uint32_t offset = address & 0xFFFu;
  int      kind = lq_psfp_reg_kind(address, mask, &reset);
  *lo = *hi = 0;
  if (kind <= KIND_NONE) return 0;
  *mask &= ~dont_care[offset >> 2];
  switch (kind) {
    case KIND_RW:    *lo = *hi = reg(offset); return 1;
    case KIND_CONST: *lo = *hi = reset; return 1;
    default:         break;
  }
  if (offset == LQ_FLT_CNT_DATA) {
    *lo = filter_snapshot_lo;
    *hi = filter_snapshot_hi;
    return 1;
  }
  if (offset == LQ_MTR_CNT_DATA) {
    *lo = snapshot_lo;
    *hi = snapshot_hi;
    return 1;
  }
  if (offset == LQ_SG_STATUS) {
    uint32_t free_bits;
    sgate_status(expect_now_ps, lo, &free_bits);
    *hi = *lo;
    *mask &= ~free_bits;
    return 1;
  }
  return 1;
}

/* ============================================================================
 * Flow meters
 * ============================================================================
 * Theoretical arrival times are kept as ranges in u = 2^-16 ns of unbounded
 * model time. A frame is metered at a commit instant known only to a window,
 * and frames of two ports that end close together commit in either order, so
 * a colour is free where the window straddles a limit. A frame is resolved
 * once every frame that may commit before it has been reported.
 */
#define ORDER_PS     (25 * CORE_PS)      /* commit order of two ports is free */
#define METER_PS     300000              /* last byte to the commit cycle */
#define FULL_U       (-((int64_t)1 << 60))
#define CAP_46       ((int64_t)1 << 46)
#define RECENT       16

enum { GREEN, YELLOW, RED };

typedef struct {
  int64_t lo;
  int64_t hi;
} range_t;

typedef struct {
  range_t tat[2];
  int     marked;
} meter_state_t;

typedef struct {
  int64_t       end;
  int           port;
  meter_state_t before;
} recent_t;

typedef struct {
  uint32_t      cir, cbs, eir, ebs, cfg;
  int64_t       written_ps;
  meter_state_t state;
  recent_t      recent[RECENT];
  int           recent_count;
  int64_t       colour_lo[3];
  int64_t       colour_hi[3];
} meter_t;

typedef struct {
  int     id;
  int     meter;
  int     port;
  int     length;
  int     dei;
  int     gate;
  int64_t end;
} pending_t;

static meter_t    meters[METERS];
static pending_t *pending;
static int        pending_count;
static int        pending_capacity;

static void meter_reset_state(meter_t *meter) {
  meter->state.tat[0].lo = meter->state.tat[0].hi = FULL_U;
  meter->state.tat[1].lo = meter->state.tat[1].hi = FULL_U;
  meter->state.marked    = LQ_REF_NO;
  meter->recent_count    = 0;
}

static void meters_init(void) {
  memset(meters, 0, sizeof meters);
  for (int i = 0; i < METERS; i++) meter_reset_state(&meters[i]);
  free(pending);
  pending = NULL;
  pending_count = pending_capacity = 0;
}

static int64_t min_i64(int64_t a, int64_t b) { return a < b ? a : b; }
static int64_t max_i64(int64_t a, int64_t b) { return a > b ? a : b; }

static range_t range_union(range_t a, range_t b) {
  range_t r = {min_i64(a.lo, b.lo), max_i64(a.hi, b.hi)};
  return r;
}

static meter_state_t state_union(meter_state_t a, meter_state_t b) {
  meter_state_t r;
  r.tat[0] = range_union(a.tat[0], b.tat[0]);
  r.tat[1] = range_union(a.tat[1], b.tat[1]);
  r.marked = a.marked == b.marked ? a.marked : LQ_REF_MAYBE;
  return r;
}

/* ----------------------------------------------------------------------------
 * Derived values and one exact update, shared with the unit testbench
 * ------------------------------------------------------------------------- */
static uint32_t effective_rate(uint32_t rate) {
  rate &= 0xFFFFFFu;
  return rate == 0 ? 0 : rate < 128 ? 128 : rate;
}

uint32_t lq_ref_meter_increment(uint32_t rate) {
  uint32_t effective = effective_rate(rate);
  return effective == 0 ? 0 : (uint32_t)(524288000000ull / effective);
}

int64_t lq_ref_meter_tolerance(uint32_t burst, uint32_t rate) {
  uint64_t product = (uint64_t)(burst & 0xFFFFFFu) * lq_ref_meter_increment(rate);
  return (int64_t)(product < (uint64_t)CAP_46 - 1 ? product : (uint64_t)CAP_46 - 1);
}

uint32_t lq_ref_meter_ratio(uint32_t cir, uint32_t eir) {
  uint64_t committed = effective_rate(cir);
  uint64_t excess = effective_rate(eir);
  if (committed == 0 || excess == 0) return 0;
  uint64_t ratio = (committed << 16) / excess;
  return (uint32_t)(ratio < 0xFFFFFFFFull ? ratio : 0xFFFFFFFFull);
}

/* coupling credit for a committed bucket full for delta u */
static int64_t coupling_credit(int64_t delta, uint32_t ratio) {
  if (ratio == 0 || delta <= 0) return 0;
  if (delta >= CAP_46) return CAP_46;
  return min_i64((delta >> 16) * (int64_t)ratio, CAP_46);
}

/* One frame on exact state; times in u, FULL_U for a full bucket. Returns the
 * colour and updates the two TATs and the marked flag. */
int lq_ref_meter_update(uint32_t cir, uint32_t cbs, uint32_t eir, uint32_t ebs, uint32_t cfg, int length,
                        int dei, int64_t t, int64_t *tat_c, int64_t *tat_e, int *marked) {
  int64_t inc_c = (int64_t)length * lq_ref_meter_increment(cir);
  int64_t inc_e = (int64_t)length * lq_ref_meter_increment(eir);
  int64_t dc = max_i64(0, *tat_c - t);
  int64_t de = max_i64(0, *tat_e - t);
  int     coupled = (cfg >> 2) & 1u;
  int     colour;

  if (coupled) de = max_i64(0, de - coupling_credit(t - *tat_c, lq_ref_meter_ratio(cir, eir)));
  if (((cfg >> 4) & 1u) && *marked) colour = RED;
  else if (!(((cfg >> 1) & 1u) && dei) && effective_rate(cir) != 0 && dc + inc_c <= lq_ref_meter_tolerance(cbs, cir))
    colour = GREEN;
  else if (effective_rate(eir) != 0 && de + inc_e <= lq_ref_meter_tolerance(ebs, eir))
    colour = YELLOW;
  else
    colour = RED;

  if (colour == RED) {
    if ((cfg >> 4) & 1u) *marked = 1;
    return colour;
  }
  if (colour == GREEN || coupled) *tat_c = t + dc + (colour == GREEN ? inc_c : 0);
  if (colour == YELLOW || coupled) *tat_e = t + de + (colour == YELLOW ? inc_e : 0);
  return colour;
}

/* ----------------------------------------------------------------------------
 * The same update on ranges
 * ------------------------------------------------------------------------- */
static int tri_of(int sure_true, int sure_false) {
  return sure_true ? LQ_REF_YES : sure_false ? LQ_REF_NO : LQ_REF_MAYBE;
}

/* Possible colours (a bit each) of a frame at t_lo to t_hi, and the union of
 * the states after it. */
static int meter_colours(const meter_t *meter, const meter_state_t *prior, int length, int dei, int64_t t_lo,
                         int64_t t_hi, meter_state_t *after) {
  uint32_t cfg = meter->cfg;
  int      coupled = (cfg >> 2) & 1u;
  int64_t  inc_c = (int64_t)length * lq_ref_meter_increment(meter->cir);
  int64_t  inc_e = (int64_t)length * lq_ref_meter_increment(meter->eir);
  int64_t  limit_c = lq_ref_meter_tolerance(meter->cbs, meter->cir);
  int64_t  limit_e = lq_ref_meter_tolerance(meter->ebs, meter->eir);
  uint32_t ratio = lq_ref_meter_ratio(meter->cir, meter->eir);
  range_t  xc = prior->tat[0];
  range_t  xe = prior->tat[1];

  /* deficits, the excess one after the coupling credit */
  int64_t credit_lo = coupled ? coupling_credit(t_lo - xc.hi, ratio) : 0;
  int64_t credit_hi = coupled ? coupling_credit(t_hi - xc.lo, ratio) : 0;
  int64_t dc_lo = max_i64(0, xc.lo - t_hi);
  int64_t dc_hi = max_i64(0, xc.hi - t_lo);
  int64_t de_lo = max_i64(0, max_i64(0, xe.lo - t_hi) - credit_hi);
  int64_t de_hi = max_i64(0, max_i64(0, xe.hi - t_lo) - credit_lo);

  int marked = ((cfg >> 4) & 1u) ? prior->marked : LQ_REF_NO;
  int arrives_green = !(((cfg >> 1) & 1u) && dei);
  int green = arrives_green && effective_rate(meter->cir) != 0
                  ? tri_of(dc_hi + inc_c <= limit_c, dc_lo + inc_c > limit_c)
                  : LQ_REF_NO;
  int excess = effective_rate(meter->eir) != 0 ? tri_of(de_hi + inc_e <= limit_e, de_lo + inc_e > limit_e) : LQ_REF_NO;
  int colours = 0;

  if (marked == LQ_REF_YES) green = excess = LQ_REF_NO;
  if (marked == LQ_REF_MAYBE) colours |= 1 << RED;
  if (green != LQ_REF_NO) colours |= 1 << GREEN;
  if (green != LQ_REF_YES && excess != LQ_REF_NO) colours |= 1 << YELLOW;
  if (green != LQ_REF_YES && excess != LQ_REF_YES) colours |= 1 << RED;

  /* t + D is max(X, t), and for the coupled excess bucket max(X - C, t) */
  int first = 1;
  for (int colour = GREEN; colour <= RED; colour++) {
    meter_state_t next = *prior;
    if (!((colours >> colour) & 1)) continue;
    if (colour == RED) {
      if ((cfg >> 4) & 1u) next.marked = LQ_REF_YES;
    } else {
      int64_t add_c = colour == GREEN ? inc_c : 0;
      int64_t add_e = colour == YELLOW ? inc_e : 0;
      if (colour == GREEN || coupled) {
        next.tat[0].lo = max_i64(xc.lo, t_lo) + add_c;
        next.tat[0].hi = max_i64(xc.hi, t_hi) + add_c;
      }
      if (colour == YELLOW || coupled) {
        next.tat[1].lo = max_i64(xe.lo - credit_hi, t_lo) + add_e;
        next.tat[1].hi = max_i64(xe.hi - credit_lo, t_hi) + add_e;
      }
    }
    *after = first ? next : state_union(*after, next);
    first = 0;
  }
  return colours;
}

/* ----------------------------------------------------------------------------
 * Frames in commit order
 * ------------------------------------------------------------------------- */
static void pending_add(const pending_t *entry) {
  if (pending_count == pending_capacity) {
    pending_capacity = pending_capacity ? 2 * pending_capacity : 256;
    pending = (pending_t *)realloc(pending, sizeof *pending * (size_t)pending_capacity);
  }
  pending[pending_count++] = *entry;
}

/* Model time of a commit instant, widened by the core clock's tolerance
 * since the meter was written and by the whole-ns truncation. */
static void commit_window(const pending_t *entry, const meter_t *meter, int64_t *t_lo, int64_t *t_hi) {
  int64_t drift = (int64_t)((double)(entry->end + METER_PS - meter->written_ps) * PPM_TOL) + 1000;
  *t_lo = lq_psfp_units(entry->end - drift);
  *t_hi = lq_psfp_units(entry->end + METER_PS + drift);
}

static void meter_resolve(int index) {
  pending_t    *entry = &pending[index];
  meter_t      *meter = &meters[entry->meter];
  record_t     *record = record_of(entry->id);

  filter_t     *filter = &filters[record->filter];
  meter_state_t prior = meter->state;
  meter_state_t after;
  int64_t       t_lo, t_hi;

  commit_window(entry, meter, &t_lo, &t_hi);

  /* frames of other ports that may commit before this one */
  for (int i = meter->recent_count - 1; i >= 0; i--) {
    if (meter->recent[i].port == entry->port || entry->end - meter->recent[i].end > ORDER_PS) break;
    prior = state_union(prior, meter->recent[i].before);
  }
  for (int i = index + 1; i < pending_count; i++) {
    const pending_t *later = &pending[i];
    meter_state_t    ahead;
    int64_t          later_lo, later_hi;
    if (later->end - entry->end > ORDER_PS) break;
    if (later->meter != entry->meter || later->port == entry->port) continue;
    commit_window(later, meter, &later_lo, &later_hi);
    (void)meter_colours(meter, &prior, later->length, later->dei, later_lo, later_hi, &ahead);
    prior = state_union(prior, ahead);
  }

  int colours = meter_colours(meter, &prior, entry->length, entry->dei, t_lo, t_hi, &after);
  tally[0]++;
  tally[1] += (colours & (colours - 1)) != 0;
  if (entry->gate == LQ_REF_MAYBE) after = state_union(after, meter->state);
  if (meter->recent_count == RECENT) {
    memmove(meter->recent, meter->recent + 1, sizeof meter->recent[0] * (RECENT - 1));
    meter->recent_count--;
  }
  meter->recent[meter->recent_count].end    = entry->end;
  meter->recent[meter->recent_count].port   = entry->port;
  meter->recent[meter->recent_count].before = meter->state;
  meter->recent_count++;
  meter->state = after;

  /* colour, drop and the counters */
  int yellow_drop = (meter->cfg >> 3) & 1u;
  int can_pass = ((colours >> GREEN) & 1) || (((colours >> YELLOW) & 1) && !yellow_drop);
  int can_drop = ((colours >> RED) & 1) || (((colours >> YELLOW) & 1) && yellow_drop);
  int drop = can_pass ? (can_drop ? LQ_REF_MAYBE : LQ_REF_NO) : LQ_REF_YES;
  int yellow = LQ_REF_NO;
  if (((colours >> YELLOW) & 1) && !yellow_drop) yellow = colours == 1 << YELLOW ? LQ_REF_YES : LQ_REF_MAYBE;

  int counted = entry->gate == LQ_REF_MAYBE || (colours & (colours - 1)) ? LQ_REF_MAYBE : LQ_REF_YES;
  for (int colour = GREEN; colour <= RED; colour++)
    if ((colours >> colour) & 1) count_add(&meter->colour_lo[colour], &meter->colour_hi[colour], counted);

  int reasons = drop != LQ_REF_NO ? 1 << LQ_REASON_METER : 0;
  int meter_drop = drop;
  if (entry->gate == LQ_REF_MAYBE) {
    reasons |= 1 << LQ_REASON_SGATE;
    if (drop != LQ_REF_YES) drop = LQ_REF_MAYBE;
    if (meter_drop == LQ_REF_YES) meter_drop = LQ_REF_MAYBE;
  }
  count_add(&filter->count_lo[CNT_METER], &filter->count_hi[CNT_METER], meter_drop);

  record->drop    = drop;
  record->reasons = reasons;
  record->yellow  = drop == LQ_REF_YES ? LQ_REF_NO : yellow;
  record->colours = colours;
  record->gate    = entry->gate;
  record->settled = drop != LQ_REF_MAYBE && record->yellow != LQ_REF_MAYBE && counted == LQ_REF_YES;
  lq_ref_psfp_resolve(entry->id, drop, reasons, record->yellow);
}

void lq_psfp_time(int64_t now_ps) {
  int done = 0;
  expect_now_ps = now_ps;
  while (done < pending_count && pending[done].end + ORDER_PS < now_ps) meter_resolve(done++);
  if (done == 0) return;
  memmove(pending, pending + done, sizeof *pending * (size_t)(pending_count - done));
  pending_count -= done;
}

/* A frame for the meter: its outcome is free until it is resolved. */
static int meter_frame(const lq_psfp_frame_t *frame, int meter, int gate, int *yellow) {
  pending_t entry;
  if (!(meters[meter].cfg & 1u)) {
    *yellow = LQ_REF_NO;
    return gate;
  }
  entry.id     = frame->id;
  entry.meter  = meter;
  entry.port   = frame->port;
  entry.length = frame->stored_len;
  entry.dei    = frame->dei;
  entry.gate   = gate;
  entry.end    = frame->end_ps;
  pending_add(&entry);
  *yellow = LQ_REF_MAYBE;
  return LQ_REF_MAYBE;
}

/* ----------------------------------------------------------------------------
 * Commands
 * ------------------------------------------------------------------------- */
static void meter_command(uint32_t data, int64_t now_ps) {
  meter_t *meter = &meters[reg(LQ_MTR_ADDR) & 0xFFu];
  if (data & 1u) {
    for (int i = 0; i < pending_count; i++)
      if (&meters[pending[i].meter] == meter) unmodelled("meter %u written with a frame on its way", reg(LQ_MTR_ADDR) & 0xFFu);
    if (meter->recent_count > 0 && now_ps - meter->recent[meter->recent_count - 1].end < METER_PS + 100 * CORE_PS)
      unmodelled("meter %u written with a frame on its way", reg(LQ_MTR_ADDR) & 0xFFu);
    meter->cir = reg(LQ_MTR_CIR);
    meter->cbs = reg(LQ_MTR_CBS);
    meter->eir = reg(LQ_MTR_EIR);
    meter->ebs = reg(LQ_MTR_EBS);
    meter->cfg = reg(LQ_MTR_CFG) & 0x1Fu;
    meter->written_ps = now_ps;
    meter_reset_state(meter);
    return;
  }
  regs[LQ_MTR_CIR >> 2] = meter->cir;
  regs[LQ_MTR_CBS >> 2] = meter->cbs;
  regs[LQ_MTR_EIR >> 2] = meter->eir;
  regs[LQ_MTR_EBS >> 2] = meter->ebs;
  regs[LQ_MTR_CFG >> 2] = meter->cfg | (meter->state.marked == LQ_REF_YES ? LQ_MTR_CFG_MARKED : 0);
  dont_care[LQ_MTR_CFG >> 2] = meter->state.marked == LQ_REF_MAYBE ? LQ_MTR_CFG_MARKED : 0;
}

/* The counter as of the address write; frames still unresolved may count. */
static void meter_counter_read(int64_t now_ps) {
  uint32_t select = reg(LQ_MTR_CNT_ADDR);
  int      index = (int)(select & 0xFFu);
  int      colour = (int)((select >> 8) & 3u);
  (void)now_ps;
  snapshot_lo = snapshot_hi = 0;
  if (colour > RED) return;
  snapshot_lo = meters[index].colour_lo[colour];
  snapshot_hi = meters[index].colour_hi[colour];
  for (int i = 0; i < pending_count; i++) snapshot_hi += pending[i].meter == index;
}

/* A free colour settled by what was seen: a frame on the wire was not red
 * (nor a dropped yellow), and a drop-eligible tag shows yellow. */
static void meter_settle(record_t *record, int passed, int yellow) {
  if (record->meter < 0 || record->gate == LQ_REF_MAYBE) return;
  meter_t *meter = &meters[record->meter];
  int      possible = record->colours;
  int      yellow_drop = (meter->cfg >> 3) & 1u;

  if (passed) {
    possible &= ~(1 << RED);
    if (yellow_drop) possible &= ~(1 << YELLOW);
    if (yellow == LQ_REF_YES) possible &= 1 << YELLOW;
    if (yellow == LQ_REF_NO) possible &= ~(1 << YELLOW);
  } else {
    possible &= 1 << RED | (yellow_drop ? 1 << YELLOW : 0);
  }
  if (possible == 0 || possible == record->colours) return;
  for (int colour = GREEN; colour <= RED; colour++) {
    if (((record->colours >> colour) & 1) && !((possible >> colour) & 1)) meter->colour_hi[colour]--;
  }
  if (!(possible & (possible - 1)))
    for (int colour = GREEN; colour <= RED; colour++)
      if ((possible >> colour) & 1) meter->colour_lo[colour]++;
  record->colours = possible;
}

/* ============================================================================
 * Stream gates
 * ============================================================================
 * A gate's history is a run of epochs in the schedule count: closed, or a
 * list from its start. A change ends the old epoch at S (with the old cycle
 * extended or cut), and a time step starts a new history.
 */
#define EPOCHS       8
#define NEVER        ((int64_t)1 << 62)
#define RESTART_NS   65536
#define EXACT_NS     1000
#define NEAR_NS      2000
#define SWEEP_NS     1000

enum { EPOCH_CLOSED, EPOCH_LIST };

typedef struct {
  int      kind;
  int64_t  start;
  int64_t  end;
  int64_t  hold_from;  /* from here the final segment of the cycle before holds */
  int64_t  base;
  uint32_t cycle;
  uint32_t ext;
  int      first;
  int      count;
} epoch_t;

typedef struct {
  uint32_t ctrl;
  uint32_t ctrl_before;
  int64_t  ctrl_ps;
  int64_t  base;
  int64_t  change;
  uint32_t cycle;
  uint32_t ext;
  uint32_t list;
  epoch_t  epochs[EPOCHS];
  int      epoch_count;
  int      pending;
  int64_t  switch_at;
  int      latch;
  int64_t  latch_ps;
} sgate_t;

typedef struct {
  int open;
  int ipv;   /* -1 none */
} gate_state_t;

static sgate_t  sgates[SGATES];
static sgate_t  sgates_before_step[SGATES];
static uint32_t pool_data0[POOL];
static uint32_t pool_data1[POOL];

/* time steps: the schedule count moves by delta from an instant in the window */
static int64_t  step_delta;
static int64_t  step_lo_ps = -NEVER;
static int64_t  step_hi_ps = -NEVER;

static void sgates_init(void) {
  memset(sgates, 0, sizeof sgates);
  memset(pool_data0, 0, sizeof pool_data0);
  memset(pool_data1, 0, sizeof pool_data1);
  for (int i = 0; i < SGATES; i++) sgates[i].ctrl = sgates[i].ctrl_before = 0x2u;
  regs[LQ_SG_CTRL >> 2] = 0x2u;
  step_delta = 0;
  step_lo_ps = step_hi_ps = -NEVER;
}

static int sgates_configured(void) {
  for (int i = 0; i < SGATES; i++)
    if (sgates[i].epoch_count > 0) return 1;
  return 0;
}

static int64_t floor_div(int64_t a, int64_t b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

/* first cycle start at or after t */
static int64_t cycle_at_or_after(int64_t base, uint32_t cycle, int64_t t) {
  if (t <= base) return base;
  return base + floor_div(t - base + cycle - 1, cycle) * cycle;
}

/* Entry of a list at t and the segment around it. */
static int list_entry(const epoch_t *epoch, int64_t t, int64_t *seg_start, int64_t *seg_end) {
  int64_t n = floor_div(t - epoch->base, epoch->cycle);
  int64_t cycle_start = epoch->base + n * epoch->cycle;
  int64_t offset = t - cycle_start;
  int64_t position = 0;
  for (int i = 0; i < epoch->count; i++) {
    int      entry = (epoch->first + i) % POOL;
    uint32_t interval = pool_data1[entry];
    int      last = i == epoch->count - 1 || position + interval >= epoch->cycle;
    if (!last && interval == 0) continue;
    if (last || offset < position + (int64_t)interval) {
      *seg_start = cycle_start + position;
      *seg_end = last ? cycle_start + epoch->cycle : cycle_start + position + interval;
      return entry;
    }
    position += interval;
  }
  *seg_start = cycle_start;
  *seg_end = cycle_start + epoch->cycle;
  return epoch->first;
}

static gate_state_t entry_state(int entry) {
  gate_state_t state;
  state.open = (int)(pool_data0[entry] & 1u);
  state.ipv  = state.open && ((pool_data0[entry] >> 4) & 1u) ? (int)((pool_data0[entry] >> 1) & 7u) : -1;
  return state;
}

/* State of an epoch at t, with the segment it belongs to. */
static gate_state_t epoch_state(const epoch_t *epoch, int64_t t, int64_t *seg_start, int64_t *seg_end) {
  gate_state_t closed = {0, -1};
  if (epoch->kind == EPOCH_CLOSED) {
    *seg_start = epoch->start;
    *seg_end = epoch->end;
    return closed;
  }
  if (t >= epoch->hold_from) {
    int entry = list_entry(epoch, epoch->hold_from - 1, seg_start, seg_end);
    *seg_end = epoch->end;
    return entry_state(entry);
  }
  int entry = list_entry(epoch, t, seg_start, seg_end);
  if (*seg_start < epoch->start) *seg_start = epoch->start;
  if (*seg_end > epoch->hold_from) *seg_end = epoch->hold_from;
  return entry_state(entry);
}

static const epoch_t *epoch_at(const sgate_t *gate, int64_t t) {
  for (int i = gate->epoch_count - 1; i >= 0; i--)
    if (gate->epochs[i].start <= t && t < gate->epochs[i].end) return &gate->epochs[i];
  return NULL;
}

static void epoch_push(sgate_t *gate, const epoch_t *epoch) {
  if (gate->epoch_count == EPOCHS) {
    memmove(gate->epochs, gate->epochs + 1, sizeof gate->epochs[0] * (EPOCHS - 1));
    gate->epoch_count--;
  }
  gate->epochs[gate->epoch_count++] = *epoch;
}

static int list_installed(const sgate_t *gate) {
  return gate->epoch_count > 0 && gate->epochs[gate->epoch_count - 1].kind == EPOCH_LIST;
}

/* Schedule count of a simulation time, through a time step */
static int sched_at(int64_t t_ps, int64_t *lo_ns, int64_t *hi_ns) {
  if (!sched_window(t_ps, lo_ns, hi_ns)) return 0;
  if (t_ps > step_hi_ps) {
    *lo_ns += step_delta;
    *hi_ns += step_delta;
  } else if (t_ps >= step_lo_ps - NEAR_NS * 1000) {
    return 0;
  }
  return 1;
}

/* Every state a gate can show when the outcome is free: closed, and every
 * entry of its current and previous lists. */
static int all_states(const sgate_t *gate, gate_state_t *states, int limit) {
  int count = 0;
  states[count].open = 0;
  states[count++].ipv = -1;
  for (int k = gate->epoch_count - 1; k >= 0 && k >= gate->epoch_count - 2; k--) {
    const epoch_t *epoch = &gate->epochs[k];
    if (epoch->kind != EPOCH_LIST) continue;
    for (int i = 0; i < epoch->count && count < limit; i++) states[count++] = entry_state((epoch->first + i) % POOL);
  }
  return count;
}

/* States a frame can find at an ingress time between t_lo and t_hi. */
static int gate_states(const sgate_t *gate, int64_t t_lo, int64_t t_hi, gate_state_t *states, int limit) {
  int     count = 0;
  int64_t t = t_lo - NEAR_NS;
  while (t <= t_hi + NEAR_NS) {
    const epoch_t *epoch = epoch_at(gate, t);
    int64_t        seg_start, seg_end;
    gate_state_t   state = {0, -1};
    if (epoch == NULL) {
      seg_start = t;
      seg_end = NEVER;
      for (int i = 0; i < gate->epoch_count; i++)
        if (gate->epochs[i].start > t && gate->epochs[i].start < seg_end) seg_end = gate->epochs[i].start;
    } else {
      state = epoch_state(epoch, t, &seg_start, &seg_end);
    }
    if (seg_end - seg_start < EXACT_NS && seg_end < NEVER) return all_states(gate, states, limit);
    if (seg_end > t_lo && t <= t_hi) {
      int seen = 0;
      for (int i = 0; i < count; i++) seen |= states[i].open == state.open && states[i].ipv == state.ipv;
      if (!seen && count < limit) states[count++] = state;
    }
    if (seg_end <= t) seg_end = t + 1;
    t = seg_end;
  }
  return count;
}

/* States under one control word. */
static int states_under(const sgate_t *gate, const sgate_t *history, uint32_t ctrl, const lq_psfp_frame_t *frame,
                        gate_state_t *states, int limit) {
  int64_t t_lo, t_hi;
  if (!(ctrl & 1u)) {
    states[0].open = (int)((ctrl >> 1) & 1u);
    states[0].ipv  = states[0].open && ((ctrl >> 5) & 1u) ? (int)((ctrl >> 2) & 7u) : -1;
    return 1;
  }
  if (!sched_at(frame->sfd_ps, &t_lo, &t_hi)) {
    if (!time_known) unmodelled("frame %d reaches a running stream gate before the time base was set", frame->id);
    return all_states(history, states, limit);
  }
  (void)gate;
  return gate_states(history, t_lo, t_hi, states, limit);
}

/* Drop tri of a frame at its gate, and its class. The gate is evaluated
 * within 1 us of the SFD, which may be before the model hears of the frame. */
static int sgate_frame(const lq_psfp_frame_t *frame, int index, int *klass) {
  sgate_t       *gate = &sgates[index];
  const sgate_t *history = frame->sfd_ps < step_lo_ps - NEAR_NS * 1000 ? &sgates_before_step[index] : gate;
  gate_state_t   states[64];
  int            count = 0;
  int64_t        eval_lo = frame->sfd_ps;
  int64_t        eval_hi = frame->sfd_ps + 1000000;
  int64_t        ctrl_lo = gate->ctrl_ps - SET_PS - 8 * CORE_PS;
  int64_t        ctrl_hi = gate->ctrl_ps + 8 * CORE_PS;

  if (gate->latch == LQ_REF_YES && eval_lo > gate->latch_ps + 1000000) {
    states[count].open = 0;
    states[count++].ipv = -1;
  } else {
    if (eval_hi >= ctrl_lo) count += states_under(gate, history, gate->ctrl, frame, states + count, 32);
    if (eval_lo <= ctrl_hi) count += states_under(gate, history, gate->ctrl_before, frame, states + count, 32);
    if (gate->latch != LQ_REF_NO && count < 64) {
      states[count].open = 0;
      states[count++].ipv = -1;
    }
  }

  int open = 0, closed = 0, ipv = -2;
  for (int i = 0; i < count; i++) {
    if (!states[i].open) {
      closed = 1;
      continue;
    }
    open = 1;
    if (ipv == -2) ipv = states[i].ipv;
    else if (ipv != states[i].ipv) unmodelled("frame %d: the class its stream gate %d gives is free", frame->id, index);
  }
  if (open && ipv >= 0) *klass = ipv;

  int drop = open ? (closed ? LQ_REF_MAYBE : LQ_REF_NO) : LQ_REF_YES;
  tally[2]++;
  tally[3] += drop == LQ_REF_MAYBE;
  if (drop != LQ_REF_NO && ((gate->ctrl >> 6) & 1u) && gate->latch != LQ_REF_YES) {
    gate->latch    = drop;
    gate->latch_ps = frame->sfd_ps;
  }
  return drop;
}

/* ----------------------------------------------------------------------------
 * Commands
 * ------------------------------------------------------------------------- */
static void sgate_request(sgate_t *gate, int index, int64_t now_ps) {
  int64_t  q_lo, q_hi;
  uint32_t first = gate->list & 0x3FFu;
  uint32_t count = (gate->list >> 16) & 0x7FFu;
  uint32_t old_cycle = list_installed(gate) ? gate->epochs[gate->epoch_count - 1].cycle : 0;

  if (!sched_at(now_ps, &q_lo, &q_hi) || !sched_at(now_ps - SET_PS, &q_lo, &q_hi)) {
    unmodelled("stream gate %d change requested with the schedule count unknown", index);
    return;
  }
  sched_at(now_ps, &q_lo, &q_hi);
  int64_t q_early, q_late;
  sched_at(now_ps - SET_PS, &q_early, &q_late);
  int64_t t_lo = gate->change > q_early + RESTART_NS + 2 * (int64_t)old_cycle ? gate->change
                                                                               : q_early + RESTART_NS + 2 * (int64_t)old_cycle;
  int64_t t_hi = gate->change > q_hi + RESTART_NS + 2 * (int64_t)old_cycle ? gate->change
                                                                            : q_hi + RESTART_NS + 2 * (int64_t)old_cycle;
  int64_t distance = t_hi > gate->base ? t_hi - gate->base : gate->base - t_lo;
  if (gate->cycle == 0 || count == 0 || first + count > POOL || distance >= ((int64_t)1 << 62)) return;

  int64_t s_lo = cycle_at_or_after(gate->base, gate->cycle, t_lo);
  int64_t s_hi = cycle_at_or_after(gate->base, gate->cycle, t_hi);
  if (s_lo != s_hi) unmodelled("stream gate %d: the change instant is free", index);

  epoch_t next;
  next.kind      = EPOCH_LIST;
  next.start     = s_lo;
  next.end       = NEVER;
  next.hold_from = NEVER;
  next.base      = gate->base;
  next.cycle     = gate->cycle;
  next.ext       = gate->ext;
  next.first     = (int)first;
  next.count     = (int)count;

  if (gate->epoch_count > 0) {
    epoch_t *old = &gate->epochs[gate->epoch_count - 1];
    old->end = s_lo;
    if (old->kind == EPOCH_LIST) {
      int64_t b = old->base + floor_div(s_lo - 1 - old->base, old->cycle) * old->cycle;
      old->hold_from = s_lo;
      if (s_lo - b < (int64_t)old->ext && s_lo - b < (int64_t)old->cycle) old->hold_from = b;
    }
  } else {
    epoch_t closed = {EPOCH_CLOSED, -NEVER, s_lo, NEVER, 0, 1, 0, 0, 1};
    epoch_push(gate, &closed);
  }
  epoch_push(gate, &next);
  gate->pending   = 1;
  gate->switch_at = s_lo;
}

static void sgate_command(uint32_t data, int64_t now_ps) {
  int      index = (int)(reg(LQ_SG_ADDR) & 0x7Fu);
  sgate_t *gate = &sgates[index];
  int64_t  now_lo, now_hi;

  /* a change pending until S has passed */
  if (gate->pending && sched_at(now_ps, &now_lo, &now_hi) && now_lo > gate->switch_at + SWEEP_NS) gate->pending = 0;

  if (data & 4u) gate->latch = LQ_REF_NO;
  if (gate->pending && !(sched_at(now_ps, &now_lo, &now_hi) && now_hi < gate->switch_at))
    unmodelled("stream gate %d command while its change may be completing", index);
  if (data & 3u) {
    gate->ctrl_before = gate->ctrl;
    gate->ctrl = reg(LQ_SG_CTRL) & 0x7Fu;
    gate->ctrl_ps = now_ps;
    if (gate->pending) return;
    gate->base   = (int64_t)((uint64_t)reg(LQ_SG_BASE_HI) << 32 | reg(LQ_SG_BASE_LO));
    gate->change = (int64_t)((uint64_t)reg(LQ_SG_CHANGE_HI) << 32 | reg(LQ_SG_CHANGE_LO));
    gate->cycle  = reg(LQ_SG_CYCLE);
    gate->ext    = reg(LQ_SG_EXT);
    gate->list   = reg(LQ_SG_LIST);
    if (data & 2u) sgate_request(gate, index, now_ps);
    return;
  }
  regs[LQ_SG_CTRL >> 2]      = gate->ctrl;
  regs[LQ_SG_BASE_LO >> 2]   = (uint32_t)gate->base;
  regs[LQ_SG_BASE_HI >> 2]   = (uint32_t)((uint64_t)gate->base >> 32);
  regs[LQ_SG_CHANGE_LO >> 2] = (uint32_t)gate->change;
  regs[LQ_SG_CHANGE_HI >> 2] = (uint32_t)((uint64_t)gate->change >> 32);
  regs[LQ_SG_CYCLE >> 2]     = gate->cycle;
  regs[LQ_SG_EXT >> 2]       = gate->ext;
  regs[LQ_SG_LIST >> 2]      = gate->list;
}

static void pool_command(uint32_t data) {
  int entry = (int)(reg(LQ_SGP_ADDR) & 0x3FFu);
  if (data & 1u) {
    pool_data0[entry] = reg(LQ_SGP_DATA0) & 0x1Fu;
    pool_data1[entry] = reg(LQ_SGP_DATA1);
    return;
  }
  regs[LQ_SGP_DATA0 >> 2] = pool_data0[entry];
  regs[LQ_SGP_DATA1 >> 2] = pool_data1[entry];
}

/* LQ_SG_STATUS of the addressed gate. Bits that depend on when S passed are
 * left free for 1 us. */
static void sgate_status(int64_t now_ps, int64_t *value, uint32_t *free_bits) {
  sgate_t *gate = &sgates[reg(LQ_SG_ADDR) & 0x7Fu];
  int64_t  lo, hi;
  int      known = sched_at(now_ps, &lo, &hi);
  *value = 0;
  *free_bits = 0;
  if (gate->latch == LQ_REF_YES) *value |= 4;
  if (gate->latch == LQ_REF_MAYBE) *free_bits |= 4;
  if (gate->pending) {
    if (known && hi < gate->switch_at) *value |= 2;
    else if (!known || lo <= gate->switch_at + SWEEP_NS) *free_bits |= 2;
    else gate->pending = 0;
  }
  for (int i = 0; i < gate->epoch_count; i++) {
    const epoch_t *epoch = &gate->epochs[i];
    if (epoch->kind != EPOCH_LIST) continue;
    if (known && epoch->start + SWEEP_NS < lo) *value |= 8;
    else if (!known || epoch->start <= hi) *free_bits |= 8;
  }
  if (*value & 8) *free_bits &= ~8u;
}

/* A time step or set restarts every list: closed until the first cycle start
 * at or after X + 65,536 ns, and a pending change computed again as if it had
 * been requested at X. */
static void sgate_step(int64_t delta, int64_t now_ps) {
  int64_t x_lo, x_hi;
  int     known = sched_window(now_ps, &x_lo, &x_hi);
  memcpy(sgates_before_step, sgates, sizeof sgates);
  x_lo += step_delta + delta;
  x_hi += step_delta + delta;
  x_lo -= (int64_t)(SET_PS / 1000);
  x_hi += (int64_t)(SET_PS / 1000);
  step_delta += delta;
  step_lo_ps = now_ps - SET_PS;
  step_hi_ps = now_ps + SET_PS;

  for (int i = 0; i < SGATES; i++) {
    sgate_t *gate = &sgates[i];
    const epoch_t *running = NULL;
    for (int k = gate->epoch_count - 1; k >= 0; k--) {
      if (gate->epochs[k].kind != EPOCH_LIST) continue;
      if (gate->pending && k == gate->epoch_count - 1) continue;
      running = &gate->epochs[k];
      break;
    }
    if (running == NULL && !gate->pending) continue;
    if (!known) {
      unmodelled("time step with stream gate %d running and the schedule count unknown", i);
      continue;
    }
    epoch_t oper = running != NULL ? *running : gate->epochs[gate->epoch_count - 1];
    int     had_list = running != NULL;
    int     pending = gate->pending;
    epoch_t change = gate->epochs[gate->epoch_count - 1];

    gate->epoch_count = 0;
    if (!had_list) {
      epoch_t closed = {EPOCH_CLOSED, -NEVER, NEVER, NEVER, 0, 1, 0, 0, 1};
      epoch_push(gate, &closed);
    } else {
      int64_t r_lo = cycle_at_or_after(oper.base, oper.cycle, x_lo + RESTART_NS);
      int64_t r_hi = cycle_at_or_after(oper.base, oper.cycle, x_hi + RESTART_NS);
      if (r_lo != r_hi || x_lo + RESTART_NS < oper.base) unmodelled("stream gate %d: the restart instant is free", i);
      epoch_t closed = {EPOCH_CLOSED, -NEVER, r_lo, NEVER, 0, 1, 0, 0, 1};
      epoch_push(gate, &closed);
      oper.start = r_lo;
      oper.end = NEVER;
      oper.hold_from = NEVER;
      epoch_push(gate, &oper);
    }
    if (pending) {
      int64_t c_old = had_list ? oper.cycle : 0;
      int64_t t_lo = gate->change > x_lo + RESTART_NS + 2 * c_old ? gate->change : x_lo + RESTART_NS + 2 * c_old;
      int64_t t_hi = gate->change > x_hi + RESTART_NS + 2 * c_old ? gate->change : x_hi + RESTART_NS + 2 * c_old;
      int64_t s_lo = cycle_at_or_after(change.base, change.cycle, t_lo);
      int64_t s_hi = cycle_at_or_after(change.base, change.cycle, t_hi);
      if (s_lo != s_hi) unmodelled("stream gate %d: the change instant after the step is free", i);
      epoch_t *old = &gate->epochs[gate->epoch_count - 1];
      old->end = s_lo;
      if (old->kind == EPOCH_LIST) {
        int64_t b = old->base + floor_div(s_lo - 1 - old->base, old->cycle) * old->cycle;
        old->hold_from = s_lo;
        if (s_lo - b < (int64_t)old->ext && s_lo - b < (int64_t)old->cycle) old->hold_from = b;
      }
      change.start = s_lo;
      change.end = NEVER;
      change.hold_from = NEVER;
      epoch_push(gate, &change);
      gate->switch_at = s_lo;
    }
  }
}

/* ============================================================================
 * Frames
 * ============================================================================
 */
void lq_psfp_init(int psfp) {
  has_psfp = psfp;
  memset(regs, 0, sizeof regs);
  memset(unknown_now, 0, sizeof unknown_now);
  memset(dont_care, 0, sizeof dont_care);
  memset(filters, 0, sizeof filters);
  snapshot_lo = snapshot_hi = 0;
  filter_snapshot_lo = filter_snapshot_hi = 0;
  memset(time_regs, 0, sizeof time_regs);
  time_regs[LQ_TIME_ADDEND_NS >> 2]   = 3u;
  time_regs[LQ_TIME_ADDEND_FRAC >> 2] = 0x00C4CE08u;
  time_known = 0;
  mono_base_ps = 0;
  mono_base_u  = 0;
  mono_rate_update(0);
  memset(tally, 0, sizeof tally);
  free(records);
  records = NULL;
  record_capacity = 0;
  meters_init();
  sgates_init();
}

/* Frames metered, of those with a free colour, frames at a stream gate, of
 * those with a free outcome. */
int lq_ref_psfp_tally(int which) { return which >= 0 && which < 4 ? tally[which] : 0; }

void lq_psfp_pass(int filter, int lo, int hi) {
  if (filter < 0 || filter >= FILTERS) return;
  filters[filter].count_lo[CNT_PASS] += lo;
  filters[filter].count_hi[CNT_PASS] += hi;
}

/* Yellow frames leave drop eligible in every egress tag. */
void lq_psfp_mark_yellow(uint8_t *bytes, int length, int tags) {
  for (int tag = 0; tag < tags && 14 + 4 * tag < length; tag++) bytes[14 + 4 * tag] |= 0x10u;
}

void lq_psfp_frame(const lq_psfp_frame_t *frame, int count_only, lq_psfp_verdict_t *verdict) {
  filter_t *filter = &filters[frame->handle & 0xFF];
  record_t *record = record_of(frame->id);
  int       max_sdu = (int)(filter->data0 & 0x7FFu);
  int       gate_drop = LQ_REF_NO;

  verdict->drop    = LQ_REF_NO;
  verdict->reasons = 0;
  verdict->klass   = frame->klass;
  verdict->yellow  = LQ_REF_NO;
  record->handle   = frame->handle;
  record->filter   = frame->handle & 0xFF;
  record->meter    = -1;
  record->settled  = 1;

  filter->count_lo[CNT_MATCH]++;
  filter->count_hi[CNT_MATCH]++;
  filter->last_end_ps = frame->end_ps;
  if (count_only) return;

  /* stream gate, in the header pipeline */
  if ((filter->data1 >> 8) & 1u) {
    gate_drop = sgate_frame(frame, (int)(filter->data1 & 0x7Fu), &verdict->klass);
    count_add(&filter->count_lo[CNT_GATE], &filter->count_hi[CNT_GATE], gate_drop);
    if (gate_drop == LQ_REF_YES) {
      verdict->drop    = LQ_REF_YES;
      verdict->reasons = 1 << LQ_REASON_SGATE;
      return;
    }
  }

  /* maximum SDU and the blocked stream, sure outcomes */
  if (((filter->data1 >> 10) & 1u) || (max_sdu != 0 && frame->stored_len > max_sdu)) {
    if (gate_drop == LQ_REF_MAYBE) {
      unmodelled("frame %d: stream gate free and SDU drop on filter %d", frame->id, record->filter);
      return;
    }
    filter->count_lo[CNT_SDU]++;
    filter->count_hi[CNT_SDU]++;
    if (max_sdu != 0 && frame->stored_len > max_sdu && ((filter->data1 >> 9) & 1u)) filter->data1 |= 1u << 10;
    verdict->drop    = LQ_REF_YES;
    verdict->reasons = 1 << LQ_REASON_SDU;
    return;
  }

  /* flow meter at commit, resolved once the commit order is known */
  if ((filter->data0 >> 16) & 1u) {
    record->meter   = (int)(filter->data0 >> 24);
    record->settled = 0;
    record->drop    = LQ_REF_MAYBE;
    verdict->drop    = meter_frame(frame, record->meter, gate_drop, &verdict->yellow);
    verdict->reasons = 1 << LQ_REASON_METER | (gate_drop == LQ_REF_MAYBE ? 1 << LQ_REASON_SGATE : 0);
    return;
  }

  verdict->drop    = gate_drop;
  verdict->reasons = gate_drop == LQ_REF_NO ? 0 : 1 << LQ_REASON_SGATE;
  record->drop    = verdict->drop;
  record->reasons = verdict->reasons;
  record->settled = verdict->drop != LQ_REF_MAYBE;
}

/* A free outcome seen on the wire (passed) or proved dropped. */
void lq_psfp_settle(int id, int passed, int yellow) {
  record_t *record = record_of(id);
  if (record == NULL || record->handle < 0 || record->settled) return;
  filter_t *filter = &filters[record->filter];

  if (record->drop == LQ_REF_MAYBE) {
    int single = (record->reasons & (record->reasons - 1)) == 0;
    if (passed) {
      if ((record->reasons >> LQ_REASON_SGATE) & 1) filter->count_hi[CNT_GATE]--;
      if ((record->reasons >> LQ_REASON_METER) & 1) filter->count_hi[CNT_METER]--;
    } else if (single) {
      if ((record->reasons >> LQ_REASON_SGATE) & 1) filter->count_lo[CNT_GATE]++;
      if ((record->reasons >> LQ_REASON_METER) & 1) filter->count_lo[CNT_METER]++;
    }
    record->drop = passed ? LQ_REF_NO : LQ_REF_YES;
  }
  meter_settle(record, passed, yellow);
  record->settled = record->drop != LQ_REF_MAYBE && record->yellow != LQ_REF_MAYBE;
}
