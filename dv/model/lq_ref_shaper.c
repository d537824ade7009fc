/* ============================================================================
 * lq_ref_shaper.c : credit shaper of the reference model
 * ============================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "lq_ref.h"
#include "lq_ref_sched.h"
#include "lq_ref_shaper.h"
#include "../../sw/lq_regs.h"

/* ============================================================================
 * Sizes and bounds
 * ============================================================================
 */
#define PORTS     11
#define HOST      10
#define CLASSES   8
#define CORE_PS   3003
#define LEVEL_MAX ((((uint64_t)1) << 47) - 1)
#define BURST_MAX 65535u
#define NEVER     (-(((int64_t)1) << 60))

#define DEPART_MIN_1G_PS  120000 /* dequeue to SFD, unheld */
#define DEPART_MAX_1G_PS  265000
#define DEPART_MIN_10G_PS 84000
#define DEPART_MAX_10G_PS 124000
#define HELD_MIN_1G_PS    80000  /* launch pulse to SFD */
#define HELD_MIN_10G_PS   26000
#define DUE_MIN_PS        6000   /* due time to the dequeue answer */
#define DUE_MAX_PS        85000  /* the same, with a re-anchor pause */
#define SPACING_PS        (10 * CORE_PS)
#define LATENCY_PS        (120 * CORE_PS + 75000)
#define WRITE_BEFORE_PS   200000
#define WRITE_AFTER_PS    (10 * CORE_PS)
#define WIRE_SLACK_PS     100000
#define WRITTEN_PS        600000 /* last byte to the last chunk written */
#define GATE_STEP_PS      25000
#define ROUND_PS          2000
#define LONGEST_BYTES     1546
#define PPM               200

/* ============================================================================
 * Exact arithmetic
 * ============================================================================
 */
uint64_t lq_ref_shaper_bucket(uint32_t ta, uint32_t tp, uint32_t burst) {
  uint64_t bytes = burst < BURST_MAX ? burst : BURST_MAX;
  return ta > tp ? bytes * (uint64_t)(ta - tp) : 0;
}

int lq_ref_shaper_length(int egress_len) { return (egress_len < 60 ? 60 : egress_len) + 24; }

static uint64_t drained(uint64_t level, uint64_t amount) { return level > amount ? level - amount : 0; }

static uint64_t charged(uint64_t level, int length, uint32_t interval) {
  uint64_t sum = level + (uint64_t)length * interval;
  return sum < LEVEL_MAX ? sum : LEVEL_MAX;
}

void lq_ref_shaper_update(lq_shaper_state_t *state, uint32_t ta, uint32_t tp, uint64_t bucket, int length,
                          uint32_t depart_ns) {
  uint64_t wait;

  if (state->expired) {
    state->level_average = 0;
    state->level_peak    = 0;
  } else {
    uint64_t elapsed = (uint64_t)(uint32_t)(depart_ns - state->last) << 16;
    state->level_average = drained(state->level_average, elapsed);
    state->level_peak    = drained(state->level_peak, elapsed);
  }

  state->level_average = charged(state->level_average, length, ta);
  state->level_peak    = charged(state->level_peak, length, tp);

  wait = state->level_peak;
  if (state->level_average > bucket && state->level_average - bucket > wait) wait = state->level_average - bucket;

  state->due     = depart_ns + (uint32_t)((wait + 0xFFFFu) >> 16);
  state->last    = depart_ns;
  state->expired = 0;
}

int lq_ref_shaper_conforms(const lq_shaper_state_t *state, uint32_t count_ns) {
  return state->expired || (uint32_t)(count_ns - state->due) < 0x80000000u;
}

/* ============================================================================
 * State
 * ============================================================================
 * Every queue runs the exact shaper twice. The low copy takes each departure
 * at its earliest estimate, the count at its fastest rate and the smallest
 * charges a register write allows, the high copy the opposite. The due time
 * only rises with each departure instant, interval and charge, so the true
 * due time lies between the two.
 */
typedef struct {
  uint32_t value;
  uint32_t old;
  int64_t  written_ps;
} param_t;

typedef struct {
  param_t           ta;
  param_t           tp;
  param_t           burst;
  lq_shaper_state_t low;
  lq_shaper_state_t high;
  int               high_known;
  int64_t           due_low_ps;
  int64_t           due_high_ps;
  int               tally[6];
} queue_shaper_t;

typedef struct {
  uint32_t enable;
  uint32_t enable_old;
  int64_t  enable_ps;
  int64_t  lead_ps;
  int      watched;
  int      seen;
  int64_t  wire_end_ps;
  int64_t  depart_low_ps;
} port_shaper_t;

static int            built;
static port_shaper_t  ports[PORTS];
static queue_shaper_t queues[PORTS][CLASSES];

void shaper_init(int has_cbs) {
  built = has_cbs;
  memset(ports, 0, sizeof ports);
  memset(queues, 0, sizeof queues);
  for (int port = 0; port < PORTS; port++) {
    ports[port].enable_ps = NEVER;
    ports[port].lead_ps   = 2000000;
    for (int klass = 0; klass < CLASSES; klass++) {
      queue_shaper_t *queue = &queues[port][klass];
      queue->ta.written_ps = queue->tp.written_ps = queue->burst.written_ps = NEVER;
      queue->low.expired = queue->high.expired = 1;
      queue->high_known                         = 1;
    }
  }
}

static void param_write(param_t *param, uint32_t data, int64_t now_ps) {
  param->old        = param->value;
  param->value      = data;
  param->written_ps = now_ps;
}

void shaper_reg_write(uint32_t address, uint32_t data, int64_t now_ps) {
  int      port   = (int)((address & 0xF00u) >> 8);
  uint32_t offset = address & 0xFFu;
  if (!built || (address & 0xF000u) != LQ_UNIT_TSEL || port >= PORTS) return;

  if (offset == LQ_TSEL_CTRL) {
    ports[port].enable_old = ports[port].enable;
    ports[port].enable     = data & 0xFFu;
    ports[port].enable_ps  = now_ps;
    return;
  }
  if (offset == LQ_TSEL_LEAD) {
    ports[port].lead_ps = (int64_t)data * 1000;
    return;
  }
  if (offset < LQ_TSEL_SHAPER(0) || offset >= LQ_TSEL_SHAPER(CLASSES)) return;

  queue_shaper_t *queue = &queues[port][(offset - LQ_TSEL_SHAPER(0)) >> 4];
  switch (offset & 0xFu) {
    case LQ_TSEL_SH_TA: param_write(&queue->ta, data, now_ps); break;
    case LQ_TSEL_SH_TP: param_write(&queue->tp, data, now_ps); break;
    case LQ_TSEL_SH_M:  param_write(&queue->burst, data, now_ps); break;
    default:            break;
  }
}

void lq_ref_shaper_watch(int port, int on) {
  if (port >= 0 && port < PORTS) ports[port].watched = on;
}

int lq_ref_shaper_tally(int port, int klass, int which) {
  if (port < 0 || port >= PORTS || klass < 0 || klass >= CLASSES || which < 0 || which >= 6) return 0;
  return queues[port][klass].tally[which];
}

/* ============================================================================
 * Time and write windows
 * ============================================================================
 */
/* Count of an instant at the fastest (low) or slowest (high) rate. */
static uint32_t count_of(int64_t ps, int high) {
  int64_t scaled = ps * (1000000 + (high ? -PPM : PPM));
  return (uint32_t)(high ? (scaled + 999999999) / 1000000000 : scaled / 1000000000);
}

static int64_t ps_after(int64_t from_ps, uint32_t from_count, uint32_t to_count, int high) {
  int64_t ns = (int32_t)(to_count - from_count);
  return from_ps + (ns * 1000000000 + (high ? 1000000 - PPM - 1 : 0)) / (1000000 + (high ? -PPM : PPM));
}

/* 0 before the write, 1 after it, 2 either */
static int side_of_write(int64_t written_ps, int64_t low_ps, int64_t high_ps) {
  if (written_ps == NEVER || low_ps > written_ps + WRITE_AFTER_PS) return 1;
  if (high_ps < written_ps - WRITE_BEFORE_PS) return 0;
  return 2;
}

static void param_range(const param_t *param, int64_t low_ps, int64_t high_ps, uint32_t *values) {
  int side = side_of_write(param->written_ps, low_ps, high_ps);
  values[0] = side == 0 ? param->old : param->value;
  values[1] = side == 1 ? param->value : param->old;
}

/* Smallest and largest charges and bucket sizes of a departure whose
 * instant lies in the window. */
static void params_of(const queue_shaper_t *queue, int64_t low_ps, int64_t high_ps, uint32_t *ta, uint32_t *tp,
                      uint64_t *bucket) {
  uint32_t tas[2], tps[2], bursts[2];
  param_range(&queue->ta, low_ps, high_ps, tas);
  param_range(&queue->tp, low_ps, high_ps, tps);
  param_range(&queue->burst, low_ps, high_ps, bursts);
  ta[0] = tas[0] < tas[1] ? tas[0] : tas[1];
  ta[1] = tas[0] < tas[1] ? tas[1] : tas[0];
  tp[0] = tps[0] < tps[1] ? tps[0] : tps[1];
  tp[1] = tps[0] < tps[1] ? tps[1] : tps[0];
  bucket[0] = UINT64_MAX;
  bucket[1] = 0;
  for (int combo = 0; combo < 8; combo++) {
    uint64_t size = lq_ref_shaper_bucket(tas[combo & 1], tps[(combo >> 1) & 1], bursts[combo >> 2]);
    if (size < bucket[0]) bucket[0] = size;
    if (size > bucket[1]) bucket[1] = size;
  }
}

/* 0 disabled, 1 enabled, 2 either, over the window */
static int enabled_in(const port_shaper_t *port, int klass, int64_t low_ps, int64_t high_ps) {
  int now = (int)((port->enable >> klass) & 1u);
  int before = (int)((port->enable_old >> klass) & 1u);
  int side = side_of_write(port->enable_ps, low_ps, high_ps);
  if (now == before || side == 1) return now;
  return side == 0 ? before : 2;
}

/* Latest instant before until_ps, from from_ps on, at which the class gate
 * of a running list is not surely open; NEVER when it is open throughout. */
static int64_t gate_wait_end(int port, int klass, int64_t from_ps, int64_t until_ps) {
  int64_t closed = NEVER;
  for (int64_t t = from_ps; t <= until_ps; t += GATE_STEP_PS)
    if (lq_ref_sched_gate(port, klass, t) != 1) closed = t;
  return closed == NEVER ? NEVER : closed + GATE_STEP_PS;
}

static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

/* ============================================================================
 * Frames at the pins
 * ============================================================================
 */
int shaper_frame(int port, int klass, int nbytes, int64_t sfd_ps, int64_t arrival_ps, char *text, int text_size) {
  port_shaper_t  *wire;
  queue_shaper_t *queue;
  int             fast = port >= 8;
  int64_t         byte_ps = fast ? 800 : 8000;
  int64_t         depart_min = fast ? DEPART_MIN_10G_PS : DEPART_MIN_1G_PS;
  int64_t         depart_max = fast ? DEPART_MAX_10G_PS : DEPART_MAX_1G_PS;
  int64_t         held_min = fast ? HELD_MIN_10G_PS : HELD_MIN_1G_PS;
  int64_t         sfd, low_ps, high_ps, latest, gate_open, first_min;
  int             listed, blocked, state, error = 0;

  text[0] = '\0';
  if (port < 0 || port >= HOST || klass < 0 || klass >= CLASSES) return 0;
  wire  = &ports[port];
  queue = &queues[port][klass];

  /* true SFD instant: the transmit models record the sampling edge */
  sfd = sfd_ps - (fast ? 6400 : 8000);

  /* Frames that nothing checks only move the port's bookkeeping, with the
   * loosest departure bound, so that no gate scan slows other tests. */
  if (!wire->watched && !(built && (((wire->enable | wire->enable_old) >> klass) & 1u))) {
    low_ps = arrival_ps;
    if (wire->seen) low_ps = max64(low_ps, wire->depart_low_ps + SPACING_PS);
    wire->seen          = 1;
    wire->wire_end_ps   = sfd + nbytes * byte_ps;
    wire->depart_low_ps = low_ps < sfd ? low_ps : sfd;
    return 0;
  }

  listed  = sched_running(port);
  blocked = wire->seen && sfd - wire->wire_end_ps <= 20 * byte_ps + WIRE_SLACK_PS;
  gate_open = listed ? gate_wait_end(port, klass, sfd - depart_max - wire->lead_ps - 1000000, sfd - held_min) : NEVER;
  first_min = listed ? held_min : depart_min;

  /* Departure window. A frame that left soon after its arrival may have
   * waited for its last chunks, so only its arrival bounds it. */
  high_ps = sfd - first_min;
  low_ps  = sfd - arrival_ps > WRITTEN_PS + depart_max ? sfd - depart_max : arrival_ps;
  if (blocked || gate_open != NEVER) low_ps -= wire->lead_ps + LONGEST_BYTES * byte_ps;
  low_ps = max64(low_ps, arrival_ps);
  if (wire->seen) low_ps = max64(low_ps, wire->depart_low_ps + SPACING_PS);
  state = built ? enabled_in(wire, klass, low_ps, high_ps) : 0;
  if (state == 1 && !queue->low.expired) low_ps = max64(low_ps, queue->due_low_ps + DUE_MIN_PS);
  if (low_ps > high_ps) low_ps = high_ps;

  /* latest SFD of a frame held back by nothing else */
  latest = arrival_ps + LATENCY_PS + 2 * (fast ? 6400 : 8000);
  if (wire->seen) latest = max64(latest, wire->wire_end_ps + 20 * byte_ps + DUE_MAX_PS + depart_max);
  if (gate_open != NEVER) latest = max64(latest, gate_open + DUE_MAX_PS + depart_max);
  if (state == 0 && wire->enable_ps != NEVER)
    latest = max64(latest, wire->enable_ps + WRITE_AFTER_PS + DUE_MAX_PS + depart_max);
  if (blocked || gate_open != NEVER) queue->tally[4]++;

  if (state == 1) {
    uint32_t ta[2], tp[2];
    uint64_t bucket[2];
    int      length = lq_ref_shaper_length(nbytes - 4);
    int64_t  earliest = queue->due_low_ps + DUE_MIN_PS + first_min - ROUND_PS;
    queue->tally[0]++;

    if (!queue->low.expired) {
      queue->tally[1]++;
      if (sfd < earliest) {
        snprintf(text, (size_t)text_size,
                 "port %d class %d: shaped frame of %d bytes at %.1f ns, %.1f ns before the earliest SFD after its "
                 "due time (%.1f to %.1f ns)",
                 port, klass, nbytes, sfd / 1000.0, (earliest - sfd) / 1000.0, queue->due_low_ps / 1000.0,
                 queue->due_high_ps / 1000.0);
        error = 1;
      }
    }
    if (queue->high_known) {
      int64_t shaper_latest = queue->high.expired ? NEVER : queue->due_high_ps + DUE_MAX_PS + depart_max + ROUND_PS;
      queue->tally[2]++;
      latest = max64(latest, shaper_latest);
      if (sfd > latest && !error) {
        snprintf(text, (size_t)text_size,
                 "port %d class %d: shaped frame of %d bytes at %.1f ns, %.1f ns after the latest SFD (due %.1f to "
                 "%.1f ns, arrival %.1f ns)",
                 port, klass, nbytes, sfd / 1000.0, (sfd - latest) / 1000.0, queue->due_low_ps / 1000.0,
                 queue->due_high_ps / 1000.0, arrival_ps / 1000.0);
        error = 1;
      }
    }

    params_of(queue, low_ps, high_ps, ta, tp, bucket);
    {
      uint32_t low_count = count_of(low_ps, 0);
      uint32_t high_count = count_of(high_ps, 1);
      lq_ref_shaper_update(&queue->low, ta[0], tp[0], bucket[1], length, low_count);
      lq_ref_shaper_update(&queue->high, ta[1], tp[1], bucket[0], length, high_count);
      queue->due_low_ps  = ps_after(low_ps, low_count, queue->low.due, 0);
      queue->due_high_ps = ps_after(high_ps, high_count, queue->high.due, 1);
    }
  } else if (state == 2) {
    /* Whether the departure was recorded is free. Not recording it is the
     * lower bound, recording it the upper one. */
    uint32_t ta[2], tp[2];
    uint64_t bucket[2];
    uint32_t high_count = count_of(high_ps, 1);
    queue->tally[5]++;
    params_of(queue, low_ps, high_ps, ta, tp, bucket);
    lq_ref_shaper_update(&queue->high, ta[1], tp[1], bucket[0], lq_ref_shaper_length(nbytes - 4), high_count);
    queue->due_high_ps = ps_after(high_ps, high_count, queue->high.due, 1);
  } else if (wire->watched) {
    queue->tally[3]++;
    if (sfd > latest) {
      snprintf(text, (size_t)text_size,
               "port %d class %d: unshaped frame of %d bytes at %.1f ns, held %.1f ns past its latest SFD (arrival "
               "%.1f ns)",
               port, klass, nbytes, sfd / 1000.0, (sfd - latest) / 1000.0, arrival_ps / 1000.0);
      error = 1;
    }
  }

  wire->seen          = 1;
  wire->wire_end_ps   = sfd + nbytes * byte_ps;
  wire->depart_low_ps = low_ps;
  return error;
}

void shaper_lost(int port, int klass) {
  if (port < 0 || port >= HOST || klass < 0 || klass >= CLASSES) return;
  if ((ports[port].enable >> klass) & 1u) queues[port][klass].high_known = 0;
}
