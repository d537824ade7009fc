/* ============================================================================
 * lq_ref_sched.c : gate lists, time steps and launch windows
 * ============================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "lq_ref.h"
#include "lq_ref_sched.h"
#include "../../sw/lq_regs.h"

/* ============================================================================
 * Sizes and the model's own bounds
 * ============================================================================
 */
#define PORTS          11
#define HOST           10
#define CLASSES        8
#define ENTRIES        128
#define LISTS          16
#define SEGMENTS       64
#define ANCHORS        8192
#define KINDS          2

#define T_END          ((int64_t)1 << 61)
#define CORE_PS        3003.003
#define STEP_CYCLES    41        /* a step or set lands within 40 cycles of its write */
#define COMMAND_PS     1000000   /* enable, disable and fixed states take effect */
#define PRESENT_PS     1000000   /* commit to the earliest presentation, at most */
#define LEAD_MARGIN_PS 300000    /* around the look-ahead and the launch interval */
#define LAUNCHED_PS    96000     /* a held frame counts as launched this long before its start */
#define RESTART_NS     8192
#define CHANGE_LEAD_NS 36864     /* section 10.2 */
#define EXTEND_NS      34816     /* section 10.2, earliest old cycle start that can be extended */
#define RECOMPUTE_PS   5000000   /* a pending change is computed again this long after a step */
#define SETTLE_PS      10000000  /* after a restart, a request may take a later change time */
#define BUS_CYCLES     10        /* bvalid rise to the mirrored write, bready delay included */
#define PRIOR_HI_PS    2000000   /* search range before the SFD */

/* Launch latency from a held frame's start time to its SFD, interface
 * specification, section 12.3. Those figures are to the edge at which the
 * switch drives the SFD, and the transmit models record the edge at which
 * they sample it, one port clock later. The 10G figure is to the word
 * holding the SFD in lane 7, and the models add the seven lanes before it. */
#define LAUNCH_1G_PS   (85500 + 8000)
#define LAUNCH_10G_PS  (30300 + 6400 + 7 * 800)
#define SPREAD_1G_PS   5500
#define SPREAD_10G_PS  4700

/* Section 12.3 gives the launch crossing as 0 to 3 ns late, where a core
 * cycle is 3.003 ns, so 3 ps are added to every launch bound. Clocks may run
 * 100 ppm off nominal, and the model places bytes at nominal byte times, so
 * each bound is also widened by 100 ppm of the span it covers. */
#define ROUNDING_PS    3
#define DRIFT_PER_PS   10000

enum { SEG_FIXED, SEG_LIST, SEG_CLOSED, SEG_FREE, SEG_HOLD };
enum { GATE_CLOSED, GATE_OPEN, GATE_FREE };

typedef struct {
  int      length;
  int64_t  base;
  int64_t  cycle;
  int64_t  extension;
  uint8_t  mask[ENTRIES];
  uint32_t interval[ENTRIES];
} gate_list_t;

typedef struct {
  int64_t from_ps;
  int     kind;
  int     list;
  int     mask;                 /* gate states held by an extension */
} segment_t;

typedef struct {
  int64_t ps;
  double  ns;
  int     jump;
} anchor_t;

typedef struct {
  gate_list_t admin;
  gate_list_t lists[LISTS];
  int         list_count;
  int         oper;             /* running list, -1 before the first change */
  segment_t   segments[SEGMENTS];
  int         segment_count;
  uint32_t    control;
  int64_t     change_ns;
  int         pending;          /* list index of a change not yet in effect */
  int64_t     pending_ns;       /* latest change time used, schedule count */
  int64_t     pending_lo_ns;    /* earliest change time used */
  int64_t     written_ns;       /* change time as written */
  int64_t     extend_lo_ns;     /* an old cycle start before this is never extended */
  int64_t     extend_hi_ns;     /* one at or after this surely is, where the rule says so */
  int64_t     replaced_ps;      /* earliest instant a replaced change may have altered */
  int64_t     entered_ps;       /* earliest instant the last change entered alters */
  int64_t     restart_ps;       /* latest restart after the last step or set */
  int64_t     last_start_ps;
  int64_t     last_end_ps;
  int         last_step_free;   /* the last frame waited only for the wire after a step */
  int64_t     step_land_lo_ps;  /* earliest landing of the last step or set */
  int64_t     step_land_ps;     /* latest landing of the last step or set */
} port_sched_t;

typedef struct {
  int     count;
  int64_t min_ps;
  int64_t max_ps;
  double  sum_ps;
  double  square_ps;            /* sum of squared errors against the nominal latency */
} launch_stats_t;

static port_sched_t   ports[PORTS];
static anchor_t       anchors[ANCHORS];
static int            anchor_count;
static int            anchor_first;
static double         rate = 3.003 / CORE_PS;   /* schedule ns per simulation ps */
static launch_stats_t stats[KINDS];
static uint32_t       time_regs[0x80];
static int64_t        step_ps = -1;

/* Launch bound widening for a span of span_ps from the start time */
static int64_t launch_tolerance(int64_t span_ps) { return (span_ps + DRIFT_PER_PS - 1) / DRIFT_PER_PS + ROUNDING_PS; }

/* Rounding without libm, which a file list does not link. */
static int64_t round_ps(double x) { return (int64_t)(x >= 0 ? x + 0.5 : x - 0.5); }

static int64_t floor_ns(double x) {
  int64_t whole = (int64_t)x;
  return (double)whole > x ? whole - 1 : whole;
}

/* ============================================================================
 * Time base: simulation time to schedule count
 * ============================================================================
 * The testbench counts core edges from the last set and reports the schedule
 * count it expects every few hundred cycles and at every step or set. Between
 * anchors the count runs at the addend per nominal cycle.
 */
void lq_ref_sched_anchor(int64_t sim_ps, int64_t sched_ns, int sched_frac, int jump) {
  anchor_t *anchor;
  if (anchor_count == ANCHORS) {
    memmove(anchors, anchors + ANCHORS / 2, sizeof anchors[0] * (ANCHORS / 2));
    anchor_count = ANCHORS / 2;
    anchor_first = anchor_first > ANCHORS / 2 ? anchor_first - ANCHORS / 2 : 0;
  }
  anchor       = &anchors[anchor_count++];
  anchor->ps   = sim_ps;
  anchor->ns   = (double)sched_ns + (double)(uint32_t)sched_frac / 4294967296.0;
  anchor->jump = jump;
  if (jump) anchor_first = anchor_count - 1;
}

/* Latest anchor at or before ps, ignoring those from index limit on. */
static const anchor_t *anchor_at(int64_t ps, int limit) {
  int low = 0;
  int high = limit - 1;
  if (limit <= 0) return NULL;
  if (anchors[0].ps > ps) return &anchors[0];
  while (low < high) {
    int middle = (low + high + 1) / 2;
    if (anchors[middle].ps <= ps) low = middle;
    else high = middle - 1;
  }
  return &anchors[low];
}

static double sched_of_limited(int64_t ps, int limit) {
  const anchor_t *anchor = anchor_at(ps, limit);
  if (anchor == NULL) return (double)ps * rate;
  return anchor->ns + (double)(ps - anchor->ps) * rate;
}

static double sched_of(int64_t ps) { return sched_of_limited(ps, anchor_count); }

/* Index of the first anchor after ps, anchor_count when there is none. */
static int anchor_after(int64_t ps) {
  int low = 0;
  int high = anchor_count;
  while (low < high) {
    int middle = (low + high) / 2;
    if (anchors[middle].ps <= ps) low = middle + 1;
    else high = middle;
  }
  return low;
}

/* Simulation time at which the count reaches ns, searched from near ps. The
 * count is linear between two anchors, so the search moves from anchor to
 * anchor and solves within the span. Stepping one picosecond at a time took
 * hours where a set had moved the count by seconds. */
static int64_t ps_of(double ns, int64_t near_ps) {
  int64_t ps = near_ps + round_ps((ns - sched_of(near_ps)) / rate);
  for (int pass = 0; pass < 3; pass++) ps += round_ps((ns - sched_of(ps)) / rate);
  while (sched_of(ps) < ns) {
    int     next = anchor_after(ps);
    int64_t reach = ps + (int64_t)((ns - sched_of(ps)) / rate);
    if (next < anchor_count && reach >= anchors[next].ps) {
      ps = anchors[next].ps;
      continue;
    }
    if (reach > ps) ps = reach;
    while (sched_of(ps) < ns) ps++;
  }
  return ps;
}

/* ============================================================================
 * Lists
 * ============================================================================
 */
static int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

static int64_t cycle_start_at(const gate_list_t *list, double ns) {
  return list->base + floor_div(floor_ns(ns) - list->base, list->cycle) * list->cycle;
}

static int64_t cycle_start_from(const gate_list_t *list, double ns) {
  int64_t start = cycle_start_at(list, ns);
  if ((double)start < ns) start += list->cycle;
  return start;
}

/* Gate mask at ns and the count at which the entry in force ends. */
static int list_mask(const gate_list_t *list, double ns, double *until) {
  int64_t start = cycle_start_at(list, ns);
  double  offset = ns - (double)start;
  double  sum = 0;
  int     mask = 0;
  int     last = -1;
  for (int i = 0; i < list->length; i++) {
    if (list->interval[i] == 0) continue;
    last = i;
    if (offset < sum + list->interval[i]) {
      mask = list->mask[i];
      *until = (double)start + (sum + list->interval[i] < (double)list->cycle ? sum + list->interval[i] : (double)list->cycle);
      return mask;
    }
    sum += list->interval[i];
    if (sum >= (double)list->cycle) break;
  }
  *until = (double)(start + list->cycle);
  return last >= 0 ? list->mask[last] : 0;
}

static int list_valid(const gate_list_t *list) { return list->length > 0 && list->cycle > 0; }

/* Whether a class has the same state in every entry that applies, so that
 * its gate never changes while the list runs. */
static int list_steady(const gate_list_t *list, int klass) {
  double sum = 0;
  int    first = -1;
  for (int i = 0; i < list->length; i++) {
    int state;
    if (list->interval[i] == 0) continue;
    state = (list->mask[i] >> klass) & 1;
    if (first < 0) first = state;
    else if (state != first) return 0;
    sum += list->interval[i];
    if (sum >= (double)list->cycle) break;
  }
  return 1;
}

/* ============================================================================
 * Segments of a port's timeline
 * ============================================================================
 */
static void truncate_after(port_sched_t *port, int64_t ps) {
  while (port->segment_count > 0 && port->segments[port->segment_count - 1].from_ps >= ps) port->segment_count--;
}

static void append(port_sched_t *port, int64_t from_ps, int kind, int list) {
  truncate_after(port, from_ps);
  if (port->segment_count == SEGMENTS) {
    memmove(port->segments, port->segments + 1, sizeof port->segments[0] * (SEGMENTS - 1));
    port->segment_count--;
  }
  port->segments[port->segment_count].from_ps = from_ps;
  port->segments[port->segment_count].kind    = kind;
  port->segments[port->segment_count].list    = list;
  port->segments[port->segment_count].mask    = 0;
  port->segment_count++;
}

static const segment_t *segment_at(const port_sched_t *port, int64_t ps, int64_t *until) {
  const segment_t *found = NULL;
  *until = T_END;
  for (int i = 0; i < port->segment_count; i++) {
    if (port->segments[i].from_ps <= ps) found = &port->segments[i];
    else {
      *until = port->segments[i].from_ps;
      break;
    }
  }
  return found;
}

/* Gate state of a class at ps and the next instant it may change. */
static int gate_state(const port_sched_t *port, int klass, int64_t ps, int64_t *next_ps) {
  int64_t          until;
  const segment_t *segment = segment_at(port, ps, &until);
  double           ns;
  double           entry_end;
  int              mask;

  *next_ps = until;
  if (segment == NULL) return GATE_FREE;
  switch (segment->kind) {
    case SEG_FIXED:
      return (port->control >> (8 + klass)) & 1u ? GATE_OPEN : GATE_CLOSED;
    case SEG_CLOSED:
      return GATE_CLOSED;
    case SEG_FREE:
      return GATE_FREE;
    case SEG_HOLD:
      return (segment->mask >> klass) & 1 ? GATE_OPEN : GATE_CLOSED;
    default:
      break;
  }
  ns   = sched_of(ps);
  mask = list_mask(&port->lists[segment->list], ns, &entry_end);

  /* A steady class keeps its state to the segment's end, so the window of a
   * class that never closes is found in one step, not one per entry. */
  if (list_steady(&port->lists[segment->list], klass)) return (mask >> klass) & 1 ? GATE_OPEN : GATE_CLOSED;
  {
    int64_t change = ps_of(entry_end, ps);
    if (change <= ps) change = ps + 1;
    if (change < *next_ps) *next_ps = change;
  }
  return (mask >> klass) & 1 ? GATE_OPEN : GATE_CLOSED;
}

/* Window of a class open at or after from_ps: open and close instants, and
 * whether it opens from a surely closed gate. A free state counts as open. */
static int window_after(const port_sched_t *port, int klass, int64_t from_ps, int64_t *open_ps, int64_t *close_ps,
                        int *true_open, int *any_free) {
  int64_t ps = from_ps;
  int64_t next;
  int     state = gate_state(port, klass, ps, &next);
  int     steps = 0;

  *true_open = 0;
  *any_free  = 0;
  while (state == GATE_CLOSED) {
    if (next >= T_END || ++steps > 100000) return 0;
    ps         = next;
    state      = gate_state(port, klass, ps, &next);
    *true_open = 1;
  }
  *open_ps = ps;
  while (state != GATE_CLOSED) {
    if (state == GATE_FREE) *any_free = 1;
    if (next >= T_END || ++steps > 100000) {
      *close_ps = T_END;
      return 1;
    }
    ps    = next;
    state = gate_state(port, klass, ps, &next);
  }
  *close_ps = ps;
  if (*any_free && *true_open) *true_open = 0;
  return 1;
}

static int running_at(const port_sched_t *port, int64_t ps) {
  int64_t          until;
  const segment_t *segment = segment_at(port, ps, &until);
  return segment != NULL && segment->kind != SEG_FIXED;
}

/* ============================================================================
 * Changes
 * ============================================================================
 */
static int store_list(port_sched_t *port, const gate_list_t *list) {
  if (port->list_count == LISTS) {
    /* keep the running one and the pending one, reuse the oldest others */
    port->list_count = 2;
    port->lists[0]   = port->oper >= 0 ? port->lists[port->oper] : port->lists[0];
    port->lists[1]   = port->pending >= 0 ? port->lists[port->pending] : port->lists[1];
    port->oper       = port->oper >= 0 ? 0 : -1;
    port->pending    = port->pending >= 0 ? 1 : -1;
    for (int i = 0; i < port->segment_count; i++)
      if (port->segments[i].kind == SEG_LIST) port->segments[i].list = 0;
  }
  port->lists[port->list_count] = *list;
  return port->list_count++;
}

/* Enters a change into the timeline (section 10.2). The change time used
 * lies between change_lo and change_hi, and the new list starts at its first
 * cycle start S at or after it. The old list runs until S. Its cycle that
 * would start at B, the last old cycle start before S, is cut at S, or the
 * cycle before it is extended with its last gate states from B to S when
 * S - B is below the old extension and B is not the first start of the old
 * list's run. Where S, the extension or a replaced change is uncertain, the
 * states from the earliest instant they can differ up to the latest S are
 * free. */
static void enter_change(port_sched_t *port, int list_index, int64_t change_lo, int64_t change_hi, int64_t now_ps) {
  const gate_list_t *list = &port->lists[list_index];
  double             now_ns = sched_of(now_ps);
  double             change = (double)change_lo < now_ns ? now_ns : (double)change_lo;
  int64_t            start_lo = cycle_start_from(list, change);
  int64_t            start = cycle_start_from(list, (double)change_hi);
  int64_t            start_lo_ps = ps_of((double)start_lo, now_ps);
  int64_t            start_ps = ps_of((double)start, now_ps);
  int64_t            change_ps = ps_of(change, now_ps);
  int64_t            free_ps = start_lo < start ? start_lo_ps : T_END;
  int64_t            hold_ps = T_END;
  int                hold_mask = 0;
  int64_t            look_ps = start_lo_ps;
  int64_t            until;
  const segment_t   *old;

  if (port->replaced_ps < T_END) {
    int64_t replaced = port->replaced_ps > now_ps ? port->replaced_ps : now_ps;
    if (replaced < look_ps) look_ps = replaced;
    if (replaced < free_ps) free_ps = replaced;
  }
  old = segment_at(port, look_ps - 1, &until);

  /* no list ran before: the gates are free up to the new list */
  if (old == NULL || old->kind != SEG_LIST) {
    int64_t from_ps = look_ps < change_ps ? look_ps : change_ps;
    if (running_at(port, change_ps) || old == NULL || port->replaced_ps < T_END) append(port, from_ps, SEG_FREE, -1);
    append(port, start_ps, SEG_LIST, list_index);
    port->entered_ps = from_ps;
    return;
  }

  {
    const gate_list_t *previous = &port->lists[old->list];
    int64_t            boundary = cycle_start_at(previous, (double)start_lo);
    double             run_from = sched_of(old->from_ps);
    int                full_sure, full_maybe;
    if (boundary >= start_lo) boundary -= previous->cycle;
    full_sure  = (double)(boundary - previous->cycle) >= run_from - 0.5;
    full_maybe = full_sure || (old > port->segments && (old - 1)->kind == SEG_FREE);
    if (start_lo - boundary < previous->extension && start_lo - boundary < previous->cycle && full_maybe &&
        boundary >= port->extend_lo_ns) {
      int64_t boundary_ps = ps_of((double)boundary, now_ps);
      if (full_sure && boundary >= port->extend_hi_ns && free_ps == T_END) {
        double entry_end;
        hold_ps   = boundary_ps;
        hold_mask = list_mask(previous, (double)boundary - 0.5, &entry_end);
      } else if (boundary_ps < free_ps) {
        free_ps = boundary_ps > now_ps ? boundary_ps : now_ps;
      }
    }
  }

  if (hold_ps < T_END) {
    append(port, hold_ps, SEG_HOLD, -1);
    port->segments[port->segment_count - 1].mask = hold_mask;
  }
  if (free_ps < start_ps) append(port, free_ps, SEG_FREE, -1);
  append(port, start_ps, SEG_LIST, list_index);
  port->entered_ps = hold_ps < free_ps ? hold_ps : free_ps;
  if (start_lo_ps < port->entered_ps) port->entered_ps = start_lo_ps;
}

/* Change time of a request (section 10.2). The request time R is the count
 * four core cycles before bvalid rose, which lies up to BUS_CYCLES before
 * the mirrored write. A request that replaces a pending one, or comes
 * within 10 us of a restart, may take a later time up to the range the
 * gates had scanned, at most one lead beyond. */
static void change_request(port_sched_t *port, int64_t now_ps) {
  int64_t request_lo = floor_ns(sched_of(now_ps - (int64_t)((4 + BUS_CYCLES) * CORE_PS)));
  int64_t request_hi = floor_ns(sched_of(now_ps - (int64_t)(4 * CORE_PS))) + 1;
  int     replaces = port->pending >= 0 &&
                 (double)cycle_start_from(&port->lists[port->pending], (double)port->pending_ns) > sched_of(now_ps);
  int     settling = port->restart_ps > 0 && now_ps < port->restart_ps + SETTLE_PS;

  port->pending_lo_ns = port->written_ns > request_lo + CHANGE_LEAD_NS ? port->written_ns : request_lo + CHANGE_LEAD_NS;
  port->pending_ns    = port->written_ns > request_hi + CHANGE_LEAD_NS ? port->written_ns : request_hi + CHANGE_LEAD_NS;
  if (replaces || settling) port->pending_ns = request_hi + 2 * CHANGE_LEAD_NS > port->pending_ns
                                                   ? request_hi + 2 * CHANGE_LEAD_NS : port->pending_ns;

  /* Old cycle starts the gates may have scanned at the request are never
   * extended. After a restart the scan can begin beyond the request's reach. */
  port->extend_lo_ns = request_lo + EXTEND_NS;
  port->extend_hi_ns = request_hi + EXTEND_NS;
  if (settling) {
    int64_t restart_reach = floor_ns(sched_of(port->restart_ps)) + 4 * 512;
    if (restart_reach > port->extend_hi_ns) port->extend_hi_ns = restart_reach;
  }
  port->replaced_ps = replaces ? port->entered_ps : T_END;
}

/* A base 2^62 ns or more before, or more than 2^62 ns after, the change
 * time used is refused, as the stream gates refuse it. The difference is
 * taken modulo 2^64 like the count. */
static int change_refused(const gate_list_t *list, int64_t change_ns, int64_t now_ps) {
  int64_t used = floor_ns(sched_of(now_ps)) + CHANGE_LEAD_NS;
  int64_t ahead;
  if (list->cycle == 0 || list->length == 0) return 1;
  if (change_ns > used) used = change_ns;
  ahead = (int64_t)((uint64_t)list->base - (uint64_t)used);
  return ahead > ((int64_t)1 << 62) || ahead <= -((int64_t)1 << 62);
}

/* A pending list whose latest start lies at or before ns is the running
 * list. A request that follows it must not drop it, or a later step would
 * have no list to restart. */
static void take_started(port_sched_t *port, double ns) {
  if (port->pending < 0) return;
  if ((double)cycle_start_from(&port->lists[port->pending], (double)port->pending_ns) > ns) return;
  port->oper    = port->pending;
  port->pending = -1;
}

/* ============================================================================
 * Register writes
 * ============================================================================
 */
void sched_init(void) {
  memset(ports, 0, sizeof ports);
  memset(stats, 0, sizeof stats);
  memset(time_regs, 0, sizeof time_regs);
  anchor_count = anchor_first = 0;
  step_ps = -1;
  for (int p = 0; p < PORTS; p++) {
    ports[p].control      = 0xFF00u;
    ports[p].oper         = -1;
    ports[p].pending      = -1;
    ports[p].extend_lo_ns = T_END;
    ports[p].extend_hi_ns = T_END;
    ports[p].replaced_ps  = T_END;
    ports[p].entered_ps   = T_END;
    append(&ports[p], -T_END, SEG_FIXED, -1);
  }
}

int sched_running(int port) {
  if (port < 0 || port >= PORTS) return 0;
  return (ports[port].control & 1u) != 0;
}

static void gate_write(int p, uint32_t offset, uint32_t data, int64_t now_ps) {
  port_sched_t *port = &ports[p];
  gate_list_t  *admin = &port->admin;
  static int    entry[PORTS];
  static uint32_t mask[PORTS], interval[PORTS];

  switch (offset) {
    case LQ_GATE_CTRL: {
      uint32_t old = port->control;
      port->control = data & 0xFF01u;
      if (old == port->control) return;
      append(port, now_ps, SEG_FREE, -1);
      if (!(port->control & 1u)) append(port, now_ps + COMMAND_PS, SEG_FIXED, -1);
      else if (port->oper >= 0) append(port, now_ps + COMMAND_PS, SEG_LIST, port->oper);
      if ((port->control & 1u) && port->pending >= 0)
        enter_change(port, port->pending, port->pending_lo_ns, port->pending_ns, now_ps);
      return;
    }
    case LQ_GATE_ADMIN_LEN:     admin->length = (int)(data & 0xFFu); return;
    case LQ_GATE_ADMIN_BASE_LO: admin->base = (int64_t)(((uint64_t)admin->base & ~0xFFFFFFFFull) | data); return;
    case LQ_GATE_ADMIN_BASE_HI: admin->base = (int64_t)(((uint64_t)admin->base & 0xFFFFFFFFull) | (uint64_t)data << 32); return;
    case LQ_GATE_ADMIN_CYCLE:   admin->cycle = data; return;
    case LQ_GATE_ADMIN_EXT:     admin->extension = data; return;
    case LQ_GATE_CHANGE_LO:     port->change_ns = (int64_t)(((uint64_t)port->change_ns & ~0xFFFFFFFFull) | data); return;
    case LQ_GATE_CHANGE_HI:     port->change_ns = (int64_t)(((uint64_t)port->change_ns & 0xFFFFFFFFull) | (uint64_t)data << 32); return;
    case LQ_GATE_LIST_ADDR:     entry[p] = (int)(data & 0x7Fu); return;
    case LQ_GATE_LIST_MASK:     mask[p] = data & 0xFFu; return;
    case LQ_GATE_LIST_IVL:      interval[p] = data; return;
    case LQ_GATE_LIST_CMD:
      if (data & 1u) {
        admin->mask[entry[p]]     = (uint8_t)mask[p];
        admin->interval[entry[p]] = interval[p];
      }
      return;
    case LQ_GATE_CMD:
      if (!(data & 1u)) return;
      if (admin->length > ENTRIES) admin->length = ENTRIES;
      if (change_refused(admin, port->change_ns, now_ps)) return;
      port->written_ns = port->change_ns;
      take_started(port, sched_of(now_ps));
      change_request(port, now_ps);
      port->pending = store_list(port, admin);
      if (port->control & 1u) enter_change(port, port->pending, port->pending_lo_ns, port->pending_ns, now_ps);
      return;
    default:
      return;
  }
}

/* A pending change becomes the running list once its time has passed. */
static void settle_changes(int64_t now_ps) {
  for (int p = 0; p < PORTS; p++) {
    port_sched_t *port = &ports[p];
    if (port->pending < 0) continue;
    if (sched_of(now_ps) < (double)port->pending_ns + 2.0 * (double)port->lists[port->pending].cycle +
                               (double)(port->oper >= 0 ? port->lists[port->oper].cycle : 0))
      continue;
    port->oper    = port->pending;
    port->pending = -1;
  }
}

/* After a step or set every running list restarts from its first cycle start
 * at or after the new time plus 8,192 ns. The instant the step lands is only
 * known to within the 40 cycles of the interface specification, section 16,
 * so that stretch and the restart candidates are free. */
static void step_apply(int64_t now_ps) {
  int64_t land_lo = now_ps - (int64_t)(10 * CORE_PS);
  int64_t land_hi = now_ps + (int64_t)(STEP_CYCLES * CORE_PS);
  int64_t jump_ps = land_lo;

  /* The jump anchor can lie after land_lo, because the write is mirrored
   * once the bus has answered. The new time is read from the anchor on,
   * or the count before the jump would start the restart and recompute. */
  if (anchor_count > 0 && anchors[anchor_first].jump && anchors[anchor_first].ps > jump_ps)
    jump_ps = anchors[anchor_first].ps;

  for (int p = 0; p < PORTS; p++) {
    port_sched_t *port = &ports[p];
    if (!(port->control & 1u)) continue;
    port->step_land_lo_ps = land_lo;
    port->step_land_ps    = land_hi;
    port->extend_lo_ns    = T_END;
    port->extend_hi_ns    = T_END;
    port->replaced_ps     = T_END;
    append(port, land_lo, SEG_FREE, -1);

    /* a change whose new list had surely started is the running list now */
    take_started(port, sched_of(land_lo - 1));
    /* a pending request keeps its written time, computed again after the restart */
    if (port->pending >= 0) {
      int64_t computed_lo = floor_ns(sched_of(jump_ps)) + RESTART_NS;
      int64_t computed_hi = floor_ns(sched_of(land_hi + RECOMPUTE_PS)) + 1 + RESTART_NS;
      port->pending_lo_ns = port->written_ns > computed_lo ? port->written_ns : computed_lo;
      port->pending_ns    = port->written_ns > computed_hi ? port->written_ns : computed_hi;
    }
    if (port->oper < 0 || !list_valid(&port->lists[port->oper])) {
      port->restart_ps = land_hi;
      if (port->pending >= 0) enter_change(port, port->pending, port->pending_lo_ns, port->pending_ns, now_ps);
      continue;
    }
    {
      const gate_list_t *list = &port->lists[port->oper];
      int64_t            restart_lo = cycle_start_from(list, sched_of(jump_ps) + RESTART_NS);
      int64_t            restart_hi = cycle_start_from(list, sched_of(land_hi) + RESTART_NS);
      append(port, land_hi, SEG_CLOSED, -1);
      if (restart_hi > restart_lo) append(port, ps_of((double)restart_lo, now_ps), SEG_FREE, -1);
      append(port, ps_of((double)restart_hi, now_ps), SEG_LIST, port->oper);
      port->restart_ps = ps_of((double)restart_hi, now_ps);
    }
    if (port->pending >= 0) enter_change(port, port->pending, port->pending_lo_ns, port->pending_ns, now_ps);
  }
}

int sched_reg_write(uint32_t address, uint32_t data, int64_t now_ps) {
  uint32_t unit = address & 0xF000u;
  uint32_t offset = address & 0x0FFFu;
  settle_changes(now_ps);
  if (unit == LQ_UNIT_GATE) {
    int port = (int)(offset >> 7);
    if (port < PORTS) gate_write(port, offset & 0x7Fu, data, now_ps);
    return 0;
  }
  if (unit == LQ_UNIT_TIME && offset < 0x200u) {
    time_regs[offset >> 2] = data;
    if (offset == LQ_TIME_CMD && (data & 6u)) {
      step_ps = now_ps;
      return (data & 2u) ? 1 : 2;
    }
  }
  return 0;
}

/* ============================================================================
 * Held frames at a step
 * ============================================================================
 * The step was written at now_ps, and the anchors already carry the new
 * time, so the old timeline is read with the anchors before the jump.
 */
static int hold_range(int port, int klass, int64_t commit_lo_ps, int64_t commit_hi_ps, int egress_len, int *sure) {
  port_sched_t *sched = &ports[port];
  int           saved = anchor_count;
  int64_t       now_ps = step_ps;
  int64_t       landed_ps = now_ps + LAUNCHED_PS + (int64_t)(STEP_CYCLES * CORE_PS) + LEAD_MARGIN_PS;
  int64_t       open_ps, close_ps, rest_ps, next;
  int           true_open, any_free, state, result = 0;
  int64_t       lead_ps = 2000000;

  *sure = 0;
  if (anchor_first > 0) anchor_count = anchor_first;
  state = gate_state(sched, klass, now_ps, &next);
  if (state == GATE_FREE) {
    result = 1;
  } else if (state == GATE_CLOSED && window_after(sched, klass, now_ps, &open_ps, &close_ps, &true_open, &any_free)) {
    int64_t eligible = open_ps - lead_ps > commit_hi_ps + PRESENT_PS ? open_ps - lead_ps : commit_hi_ps + PRESENT_PS;
    if (open_ps <= now_ps + lead_ps + 1000000 + LEAD_MARGIN_PS) result = 1;
    *sure = result && true_open && !any_free && eligible < now_ps - LEAD_MARGIN_PS && open_ps > landed_ps;
  } else if (state == GATE_OPEN && window_after(sched, klass, now_ps, &open_ps, &rest_ps, &true_open, &any_free)) {
    int64_t wire_ps = 2 * lq_ref_sched_occupancy(port, 2047) + LEAD_MARGIN_PS;
    int64_t began_ps = now_ps - wire_ps;
    int64_t search = began_ps;
    int     rest_free = any_free;

    /* held for the open window, start set by the wire */
    while (window_after(sched, klass, search, &open_ps, &close_ps, &true_open, &any_free) && open_ps <= now_ps) {
      if (close_ps > now_ps) {
        began_ps = open_ps;
        break;
      }
      search = close_ps;
    }
    if (began_ps > now_ps - wire_ps && commit_lo_ps < began_ps) result = 1;

    /* A head that does not fit the rest of the open window is held for the
     * next one. The wire may delay its start, so it surely misses the rest
     * only from a commit inside the open window, and only a lone head is
     * surely chosen before the step. */
    if (rest_ps < T_END && !rest_free &&
        window_after(sched, klass, rest_ps, &open_ps, &close_ps, &true_open, &any_free)) {
      int64_t eligible = open_ps - lead_ps > commit_hi_ps + PRESENT_PS ? open_ps - lead_ps : commit_hi_ps + PRESENT_PS;
      int64_t occupancy = egress_len > 0 ? lq_ref_sched_occupancy(port, egress_len) : 0;
      int     next = open_ps <= now_ps + lead_ps + 1000000 + LEAD_MARGIN_PS;
      *sure = next && occupancy > 0 && true_open && !any_free && eligible < now_ps - LEAD_MARGIN_PS &&
              open_ps > landed_ps && sched_surely_open(port, klass, commit_lo_ps, now_ps) &&
              commit_lo_ps + occupancy > rest_ps + LEAD_MARGIN_PS && open_ps + occupancy <= close_ps;
      if (next) result = 1;
    }
  }
  anchor_count = saved;
  return result;
}

int sched_step_candidate(int port, int klass, int64_t commit_lo_ps, int64_t commit_hi_ps) {
  int sure;
  if (port < 0 || port >= HOST || !sched_running(port)) return 0;
  return hold_range(port, klass, commit_lo_ps, commit_hi_ps, 0, &sure);
}

int sched_step_fate(int port, int klass, int64_t commit_lo_ps, int64_t commit_hi_ps, int egress_len, int queue_alone,
                    int port_candidates) {
  int sure;
  if (port < 0 || port >= HOST || !sched_running(port)) return SCHED_NONE;
  if (!hold_range(port, klass, commit_lo_ps, commit_hi_ps, egress_len, &sure)) return SCHED_NONE;
  return sure && queue_alone && port_candidates == 1 ? SCHED_SURE : SCHED_MAYBE;
}

void sched_step_done(int64_t now_ps) { step_apply(now_ps); }

/* ============================================================================
 * Launch window of a frame seen at the pins
 * ============================================================================
 * A held frame's SFD leaves the launch latency L after its window opens,
 * within the spread of section 12.3, and every frame's bytes, planned from
 * its start time SFD - L, lie inside an open window of its class for some L
 * of that band. The model also keeps the range of SFD less window open seen
 * on held frames for the report.
 */
int sched_launch_check(int port, int klass, int64_t commit_hi_ps, int nbytes, int64_t sfd_ps, char *text,
                       int text_size) {
  port_sched_t   *sched;
  launch_stats_t *stat;
  int64_t         byte_ps, clock_ps, tolerance, held_tolerance, latency_lo, latency_hi, start_ps, end_ps, search;
  int64_t         previous_start, previous_end, nominal, spread;
  int             kind, previous_free, result = 0;

  if (port < 0 || port >= HOST) return 0;
  sched           = &ports[port];
  kind            = port < 8 ? 0 : 1;
  byte_ps         = port < 8 ? 8000 : 800;
  clock_ps        = port < 8 ? 8000 : 6400;
  nominal         = port < 8 ? LAUNCH_1G_PS : LAUNCH_10G_PS;
  spread          = port < 8 ? SPREAD_1G_PS : SPREAD_10G_PS;
  latency_lo      = nominal - spread;
  latency_hi      = nominal + spread;
  held_tolerance  = launch_tolerance(latency_hi);
  tolerance       = launch_tolerance(latency_hi + (int64_t)(nbytes + 8) * byte_ps);
  stat            = &stats[kind];
  start_ps        = sfd_ps - 7 * byte_ps;
  end_ps          = sfd_ps + (int64_t)(nbytes + 1) * byte_ps;
  previous_start  = sched->last_start_ps;
  previous_end    = sched->last_end_ps;
  previous_free   = sched->last_step_free;
  sched->last_start_ps  = start_ps;
  sched->last_end_ps    = end_ps;
  sched->last_step_free = 0;
  settle_changes(sfd_ps);
  if (!running_at(sched, sfd_ps - PRIOR_HI_PS) && !running_at(sched, sfd_ps)) return 0;

  /* held frame: the last window opening before its SFD opened after the
   * frame could be presented, and the wire was idle for longer than a gap */
  {
    int64_t open_ps, close_ps, last_open = -1;
    int     true_open, any_free, last_true = 0;
    search = sfd_ps - PRIOR_HI_PS;
    while (window_after(sched, klass, search, &open_ps, &close_ps, &true_open, &any_free) && open_ps <= sfd_ps) {
      last_open = open_ps;
      last_true = true_open && !any_free;
      if (close_ps >= T_END) break;
      search = close_ps;
    }
    if (last_open >= 0 && last_true && last_open >= commit_hi_ps + PRESENT_PS &&
        start_ps - previous_end >= 15 * byte_ps + 2 * clock_ps) {
      int64_t latency = sfd_ps - last_open;
      if (stat->count == 0 || latency < stat->min_ps) stat->min_ps = latency;
      if (stat->count == 0 || latency > stat->max_ps) stat->max_ps = latency;
      stat->count++;
      stat->sum_ps += (double)latency;
      stat->square_ps += (double)(latency - nominal) * (double)(latency - nominal);
      if (latency < latency_lo - held_tolerance || latency > latency_hi + held_tolerance) {
        snprintf(text, (size_t)text_size,
                 "port %d: held frame of class %d launched %lld ps after its window opened, %lld ps off %lld ps "
                 "against a spread of %lld ps",
                 port, klass, (long long)latency, (long long)(latency - nominal), (long long)nominal,
                 (long long)(spread + held_tolerance));
        result = 1;
      }
    }
  }

  /* every byte inside an open window, delayed by the launch latency */
  {
    int64_t open_ps, close_ps;
    int     true_open, any_free, fits = 0;
    int64_t first_open = -1, first_close = -1, miss = -1;
    search = sfd_ps - latency_hi - (int64_t)(nbytes + 8) * byte_ps - tolerance;
    while (window_after(sched, klass, search, &open_ps, &close_ps, &true_open, &any_free) &&
           open_ps <= sfd_ps - latency_lo + tolerance) {
      int64_t need_lo = sfd_ps + (int64_t)(nbytes + 8) * byte_ps - close_ps - tolerance;
      int64_t need_hi = sfd_ps - open_ps + tolerance;
      if (need_lo < latency_lo) need_lo = latency_lo;
      if (need_hi > latency_hi) need_hi = latency_hi;
      if (first_open < 0 || need_lo - need_hi < miss) {
        first_open  = open_ps;
        first_close = close_ps;
        miss        = need_lo - need_hi;
      }
      if (need_lo <= need_hi) {
        fits = 1;
        break;
      }
      if (close_ps >= T_END) break;
      search = close_ps;
    }
    /* Frames on the wire at a step complete, and a frame chosen before the
     * step without being held starts once the wire is free (interface
     * specification, section 11.3). The frames after the landing that may
     * do so are those that follow the frame on the wire at the landing, or
     * one such frame, after no more than a gap, and a frame whose start
     * falls within the presentation window of a choice made before the
     * landing. */
    if (!fits && sched->step_land_ps > 0 && end_ps >= sched->step_land_lo_ps) {
      int on_wire = previous_start <= sched->step_land_ps && previous_end >= sched->step_land_lo_ps;
      int behind  = (on_wire || previous_free) && start_ps - previous_end < 15 * byte_ps + 2 * clock_ps;
      if (behind || sfd_ps - latency_hi - tolerance <= sched->step_land_ps + PRESENT_PS) {
        fits                  = 1;
        sched->last_step_free = 1;
      }
    }
    if (!fits && first_open < 0) {
      int64_t open_ps, close_ps;
      int     true_open, any_free;
      search = sfd_ps - 20000000;
      while (window_after(sched, klass, search, &open_ps, &close_ps, &true_open, &any_free) &&
             open_ps <= sfd_ps + 20000000) {
        first_open  = open_ps;
        first_close = close_ps;
        if (close_ps >= sfd_ps || close_ps >= T_END) break;
        search = close_ps;
      }
    }
    if (!fits && result == 0) {
      char missed[48] = "none in reach";
      if (miss >= 0) snprintf(missed, sizeof missed, "missed by %lld ps", (long long)miss);
      snprintf(text, (size_t)text_size,
               "port %d: frame of class %d, %d bytes, SFD at %lld ps is on the wire while its gate is closed "
               "(launch latency %lld to %lld ps, tolerance %lld ps; nearest window %lld to %lld ps, %s)",
               port, klass, nbytes, (long long)sfd_ps, (long long)latency_lo, (long long)latency_hi,
               (long long)tolerance, (long long)first_open, (long long)first_close, missed);
      result = 1;
    }
  }
  return result;
}

/* ============================================================================
 * Results for the testbench
 * ============================================================================
 */
int lq_ref_sched_launches(int kind, int64_t *min_ps, int64_t *max_ps, int64_t *mean_ps, int64_t *nominal_ps) {
  if (kind < 0 || kind >= KINDS) return 0;
  *nominal_ps = kind == 0 ? LAUNCH_1G_PS : LAUNCH_10G_PS;
  *min_ps  = stats[kind].min_ps;
  *max_ps  = stats[kind].max_ps;
  *mean_ps = stats[kind].count ? round_ps(stats[kind].sum_ps / stats[kind].count) : 0;
  return stats[kind].count;
}

/* Sample variance of the held launches of a port kind, in ps squared. The
 * squares are taken about the nominal latency, so the sums stay small. */
double lq_ref_sched_launch_variance(int kind) {
  double count, error_sum;
  if (kind < 0 || kind >= KINDS || stats[kind].count < 2) return 0.0;
  count     = (double)stats[kind].count;
  error_sum = stats[kind].sum_ps - count * (double)(kind == 0 ? LAUNCH_1G_PS : LAUNCH_10G_PS);
  return (stats[kind].square_ps - error_sum * error_sum / count) / (count - 1.0);
}

/* Allowed error of a held launch against the nominal latency of a port
 * kind, in ps. */
int64_t lq_ref_sched_launch_spread(int kind) {
  int64_t spread = kind == 0 ? SPREAD_1G_PS : SPREAD_10G_PS;
  return spread + launch_tolerance((kind == 0 ? LAUNCH_1G_PS : LAUNCH_10G_PS) + spread);
}

int sched_surely_open(int port, int klass, int64_t from_ps, int64_t to_ps) {
  int64_t ps = from_ps;
  int64_t next;
  if (port < 0 || port >= PORTS || klass < 0 || klass >= CLASSES) return 0;
  while (ps < to_ps) {
    if (gate_state(&ports[port], klass, ps, &next) != GATE_OPEN || next <= ps) return 0;
    ps = next;
  }
  return 1;
}

/* Gate state of a class at ps, as the model sees it: 0 closed, 1 open, 2 free. */
int lq_ref_sched_gate(int port, int klass, int64_t ps) {
  int64_t next;
  if (port < 0 || port >= PORTS || klass < 0 || klass >= CLASSES) return 2;
  return gate_state(&ports[port], klass, ps, &next);
}

/* Simulation time at which the schedule count reaches count_ns, searched
 * from near_ps. */
int64_t lq_ref_sched_ps_of(int64_t count_ns, int64_t near_ps) { return ps_of((double)count_ns, near_ps); }

/* Schedule count the model holds for ps, whole nanoseconds. */
int64_t lq_ref_sched_count(int64_t ps) { return floor_ns(sched_of(ps)); }

/* Planned wire occupancy of a frame of egress_len stored bytes after tag
 * edits, in ps: preamble and SFD, the length but at least 60, FCS, gap and
 * on XGMII the deficit idle count, at the byte times of section 11.1 in
 * 2^-16 ns, rounded up to the nanosecond. The host port counts calendar
 * turns of 42 core cycles, one per 32-byte chunk of the length but at least
 * 60, plus the 4 bytes of a removed tag. */
#define OCC_1G_PER_BYTE   524393
#define OCC_10G_PER_BYTE  52440
#define OCC_HOST_PER_TURN 8265802

int64_t lq_ref_sched_occupancy(int port, int egress_len) {
  int64_t length = egress_len < 60 ? 60 : egress_len;
  int64_t bytes  = 8 + length + 4 + 12;
  int64_t scaled;
  if (port < 8) {
    scaled = bytes * OCC_1G_PER_BYTE;
  } else if (port < HOST) {
    scaled = (bytes + 3) * OCC_10G_PER_BYTE;
  } else {
    scaled = (length + 4 + 31) / 32 * OCC_HOST_PER_TURN;
  }
  return (scaled + 65535) / 65536 * 1000;
}

/* Open and close instants of the window of a class at or after from_ps,
 * without the launch latency; -1 when none. */
int64_t lq_ref_sched_window(int port, int klass, int64_t from_ps, int64_t *close_ps) {
  int64_t open_ps;
  int     true_open, any_free;
  *close_ps = -1;
  if (port < 0 || port >= PORTS || klass < 0 || klass >= CLASSES) return -1;
  if (!window_after(&ports[port], klass, from_ps, &open_ps, close_ps, &true_open, &any_free)) return -1;
  return open_ps;
}
