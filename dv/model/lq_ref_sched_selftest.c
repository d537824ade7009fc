/* ============================================================================
 * lq_ref_sched_selftest.c : hand-checked gate list and launch cases
 * ============================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <zlib.h>

#include "lq_ref.h"
#include "../../sw/lq_regs.h"

/* The self-test passes a plain byte pointer as the open array handle. */
void *svGetArrayPtr(const svOpenArrayHandle handle) { return (void *)handle; }
int svLow(const svOpenArrayHandle handle, int dimension) {
  (void)handle;
  (void)dimension;
  return 0;
}
void *svGetArrElemPtr1(const svOpenArrayHandle handle, int index) { return (uint8_t *)handle + index; }

/* ============================================================================
 * Checks and helpers
 * ============================================================================
 */
static int checks;
static int failures;

static void check(int ok, const char *what) {
  checks++;
  if (ok) return;
  failures++;
  printf("FAIL: %s\n", what);
}

static void check_value(long long got, long long want, const char *what) {
  char text[300];
  snprintf(text, sizeof text, "%s: got %lld, expected %lld", what, got, want);
  check(got == want, text);
}

static void check_near(long long got, long long want, long long tolerance, const char *what) {
  char text[300];
  snprintf(text, sizeof text, "%s: got %lld, expected %lld within %lld", what, got, want, tolerance);
  check(got >= want - tolerance && got <= want + tolerance, text);
}

#define BASE_NS   1000000000LL
#define ORIGIN_NS (BASE_NS - 40000)

static int64_t now;
static int64_t anchor_ps;
static int64_t anchor_ns;

static void reg_write(uint32_t address, uint32_t data) { lq_ref_reg_write((int)address, (int)data); }

/* The count runs at one ns per 1,000 ps from ORIGIN_NS at time 0, reported to
 * the model every microsecond as the testbench does. */
static void advance_to(int64_t ps) {
  while (anchor_ps + 1000000 <= ps) {
    anchor_ps += 1000000;
    anchor_ns += 1000;
    lq_ref_sched_anchor(anchor_ps, anchor_ns, 0, 0);
  }
  now = ps;
  lq_ref_time(now);
}

/* A step of offset ns written now: the count jumps at once. */
static void step(int64_t offset) {
  anchor_ns += (now - anchor_ps) / 1000 + offset;
  anchor_ps = now;
  lq_ref_sched_anchor(anchor_ps, anchor_ns, 0, 1);
  reg_write(LQ_UNIT_TIME + LQ_TIME_SET_NS, (offset < 0 ? 0x80000000u : 0) | (uint32_t)(offset < 0 ? -offset : offset));
  reg_write(LQ_UNIT_TIME + LQ_TIME_CMD, 2);
}

/* A set to count written now: the count jumps at once. */
static void set_time(int64_t count) {
  anchor_ns = count;
  anchor_ps = now;
  lq_ref_sched_anchor(anchor_ps, anchor_ns, 0, 1);
  reg_write(LQ_UNIT_TIME + LQ_TIME_SET_SEC_HI, (uint32_t)(count / 1000000000LL >> 32));
  reg_write(LQ_UNIT_TIME + LQ_TIME_SET_SEC_LO, (uint32_t)(count / 1000000000LL));
  reg_write(LQ_UNIT_TIME + LQ_TIME_SET_NS, (uint32_t)(count % 1000000000LL));
  reg_write(LQ_UNIT_TIME + LQ_TIME_CMD, 4);
}

static int64_t ps_at(int64_t count) { return (count - ORIGIN_NS) * 1000; }

/* Simulation time of a count after the last set or step. */
static int64_t ps_after_set(int64_t count) { return anchor_ps + (count - anchor_ns) * 1000; }

static uint32_t gate(int port, uint32_t offset) { return LQ_UNIT_GATE + LQ_GATE_PORT(port) + offset; }

static void gate_list(int port, const uint8_t *masks, const uint32_t *intervals, int length, int64_t base,
                      uint32_t cycle, uint32_t extension, int64_t change) {
  for (int i = 0; i < length; i++) {
    reg_write(gate(port, LQ_GATE_LIST_ADDR), (uint32_t)i);
    reg_write(gate(port, LQ_GATE_LIST_MASK), masks[i]);
    reg_write(gate(port, LQ_GATE_LIST_IVL), intervals[i]);
    reg_write(gate(port, LQ_GATE_LIST_CMD), 1);
  }
  reg_write(gate(port, LQ_GATE_ADMIN_LEN), (uint32_t)length);
  reg_write(gate(port, LQ_GATE_ADMIN_BASE_LO), (uint32_t)base);
  reg_write(gate(port, LQ_GATE_ADMIN_BASE_HI), (uint32_t)(base >> 32));
  reg_write(gate(port, LQ_GATE_ADMIN_CYCLE), cycle);
  reg_write(gate(port, LQ_GATE_ADMIN_EXT), extension);
  reg_write(gate(port, LQ_GATE_CHANGE_LO), (uint32_t)change);
  reg_write(gate(port, LQ_GATE_CHANGE_HI), (uint32_t)(change >> 32));
  reg_write(gate(port, LQ_GATE_CMD), 1);
}

typedef struct {
  uint8_t bytes[256];
  int     length;
} frame_t;

/* Frame from port 0 to the station on port 1 in VLAN 1 at PCP pcp, with
 * FCS; the egress copy has the tag removed. */
static frame_t class_frame(int pcp, int stored, int serial, frame_t *egress) {
  static const uint8_t header[12] = {0x02, 0, 0, 0, 0, 0x01, 0x02, 0, 0, 0, 0, 0x00};
  frame_t  frame;
  uint32_t fcs;
  memset(&frame, 0, sizeof frame);
  memcpy(frame.bytes, header, 12);
  frame.bytes[12] = 0x81;
  frame.bytes[13] = 0x00;
  frame.bytes[14] = (uint8_t)(pcp << 5);
  frame.bytes[15] = 0x01;
  frame.bytes[16] = 0x88;
  frame.bytes[17] = 0xB5;
  frame.length    = 18;
  while (frame.length < stored) frame.bytes[frame.length] = (uint8_t)(serial + frame.length), frame.length++;
  memset(egress, 0, sizeof *egress);
  memcpy(egress->bytes, frame.bytes, 12);
  memcpy(egress->bytes + 12, frame.bytes + 16, (size_t)(frame.length - 16));
  egress->length = frame.length - 4;
  fcs = (uint32_t)crc32(0L, frame.bytes, (uInt)frame.length);
  for (int i = 0; i < 4; i++) frame.bytes[frame.length++] = (uint8_t)(fcs >> (8 * i));
  fcs = (uint32_t)crc32(0L, egress->bytes, (uInt)egress->length);
  for (int i = 0; i < 4; i++) egress->bytes[egress->length++] = (uint8_t)(fcs >> (8 * i));
  return frame;
}

static void rx(const frame_t *frame) {
  int64_t sfd = now;
  int64_t end = sfd + (int64_t)frame->length * 8000;
  advance_to(end);
  lq_ref_rx_frame(0, (svOpenArrayHandle)frame->bytes, frame->length, 0, sfd, end, 0);
}

/* Switch with ports 0 and 1 in VLAN 1, untagged, station 02:00:00:00:00:01
 * on port 1, and port 1 running the list (0x80 1,000 ns, 0x01 4,000 ns)
 * from count BASE_NS + 20 us. */
static void start(void) {
  static const uint8_t  masks[2] = {0x80, 0x01};
  static const uint32_t intervals[2] = {1000, 4000};
  lq_ref_init(1, 1);
  now       = 0;
  anchor_ps = 0;
  anchor_ns = ORIGIN_NS;
  lq_ref_sched_anchor(0, anchor_ns, 0, 1);
  lq_ref_time(0);
  reg_write(LQ_UNIT_FWD + LQ_VLAN_ADDR, 1);
  reg_write(LQ_UNIT_FWD + LQ_VLAN_DATA, 0x3u | 0x3u << 16);
  reg_write(LQ_UNIT_FWD + LQ_VLAN_CMD, 1);
  reg_write(LQ_UNIT_FWD + LQ_MACT_KEY0, 0x00000001u);
  reg_write(LQ_UNIT_FWD + LQ_MACT_KEY1, 0x0200u | 1u << 16);
  reg_write(LQ_UNIT_FWD + LQ_MACT_DATA, 1u | 0x2000u | 0x8000u);
  reg_write(LQ_UNIT_FWD + LQ_MACT_CMD, LQ_TBL_OP_INSERT);
  gate_list(1, masks, intervals, 2, BASE_NS + 20000, 5000, 0, BASE_NS + 20000);
  reg_write(gate(1, LQ_GATE_CTRL), 0xFF01u);
}

/* ============================================================================
 * Cases
 * ============================================================================
 */
static void case_gate_states(void) {
  int64_t close_ps;
  int64_t open_ps;
  start();
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 10000)), 2, "before the first change: free");
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 20500)), 1, "class 7 open in entry 0");
  check_value(lq_ref_sched_gate(1, 0, ps_at(BASE_NS + 20500)), 0, "class 0 closed in entry 0");
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 21500)), 0, "class 7 closed in entry 1");
  check_value(lq_ref_sched_gate(1, 0, ps_at(BASE_NS + 24900)), 1, "class 0 open to the cycle end");
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 125200)), 1, "class 7 open in cycle 21");
  check_value(lq_ref_sched_gate(0, 7, ps_at(BASE_NS + 21500)), 1, "port 0 fixed open");
  /* ahead of the last anchor the model runs at the nominal addend, 1 ppm
   * slower than this count */
  advance_to(ps_at(BASE_NS + 21500));
  open_ps = lq_ref_sched_window(1, 7, ps_at(BASE_NS + 21500), &close_ps);
  check_near(open_ps, ps_at(BASE_NS + 25000), 50, "next class 7 window opens");
  check_near(close_ps, ps_at(BASE_NS + 26000), 50, "and closes 1 us later");
  /* 120 bytes at 8.0016 ns are 960.19 ns, 123 at 0.80016 ns are 98.42 ns
   * and 84 at 8.0016 ns are 672.13 ns, each rounded up */
  check_value(lq_ref_sched_occupancy(1, 96), 961000, "1G occupancy of 96 stored bytes");
  check_value(lq_ref_sched_occupancy(8, 96), 99000, "10G occupancy of 96 stored bytes");
  check_value(lq_ref_sched_occupancy(1, 40), 673000, "1G occupancy of a short frame");
  /* The host port counts turns of 42 x 3.003003 ns = 126.126126 ns (8,265,802
   * x 2^-16 ns), one per chunk of the length plus 4. 1,000 bytes are 32
   * chunks, 4,036.04 ns. 92 bytes are 3 chunks, 378.38 ns, and 93 bytes 4
   * chunks, 504.50 ns. A short frame counts as 60 bytes, 2 chunks, 252.25 ns. */
  check_value(lq_ref_sched_occupancy(10, 1000), 4037000, "host occupancy of 1,000 stored bytes");
  check_value(lq_ref_sched_occupancy(10, 92), 379000, "host occupancy of 92 stored bytes");
  check_value(lq_ref_sched_occupancy(10, 93), 505000, "host occupancy of 93 stored bytes");
  check_value(lq_ref_sched_occupancy(10, 40), 253000, "host occupancy of a short frame");
}

/* A change at BASE_NS + 62,500 to (0x40 2,000, 0x01 1,000) with a 1 us
 * extension, cut in mid-cycle because the old list has none. Both later
 * changes meet that list. One starts at 110,000, 2,500 ns after its last
 * cycle start at 107,500, so that cycle is cut. The other starts at 108,100,
 * 600 ns after it, so the cycle before is extended from 107,500 with its
 * last states (0x01). Every request lies more than 36,864 ns ahead, so the
 * written change times are used. */
static void case_change(void) {
  static const uint8_t  masks[2] = {0x40, 0x01};
  static const uint32_t intervals[2] = {2000, 1000};
  int64_t               close_ps;
  start();
  advance_to(ps_at(BASE_NS + 21000));
  gate_list(1, masks, intervals, 2, BASE_NS + 62500, 3000, 1000, BASE_NS + 62500);
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 60500)), 1, "old list before the change");
  check_value(lq_ref_sched_gate(1, 0, ps_at(BASE_NS + 62000)), 1, "old list up to the change");
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 63000)), 1, "new list from the change");
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 63000)), 0, "class 7 closed in the new list");
  check_value(lq_ref_sched_gate(1, 0, ps_at(BASE_NS + 65000)), 1, "new list entry 1");
  check_near(lq_ref_sched_window(1, 6, ps_at(BASE_NS + 65000), &close_ps), ps_at(BASE_NS + 65500), 50,
             "next class 6 window in the new list");

  advance_to(ps_at(BASE_NS + 66000));
  gate_list(1, masks, intervals, 2, BASE_NS + 11000, 3000, 1000, BASE_NS + 110000);
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 109000)), 1, "old list in the cycle it cuts");
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 109800)), 0, "old list up to the new start");
  check_value(lq_ref_sched_gate(1, 0, ps_at(BASE_NS + 109800)), 1, "old entry 1 up to the new start");
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 110500)), 1, "new list from its first cycle start");

  start();
  advance_to(ps_at(BASE_NS + 21000));
  gate_list(1, masks, intervals, 2, BASE_NS + 62500, 3000, 1000, BASE_NS + 62500);
  advance_to(ps_at(BASE_NS + 66000));
  gate_list(1, masks, intervals, 2, BASE_NS + 108100, 3000, 1000, BASE_NS + 108100);
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 107400)), 0, "old entry 1 before the boundary");
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 107800)), 0, "extension holds the last states");
  check_value(lq_ref_sched_gate(1, 0, ps_at(BASE_NS + 108000)), 1, "extension to the new start");
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 108500)), 1, "new list from its first cycle start");
}

/* Changes to (0x40 2,000, 0x01 1,000) with a 3 us cycle from BASE_NS + 1,000
 * requested with change times in the past. A request at BASE_NS + 56,000
 * has R between 42 and 11 ns earlier, so the change time used lies between
 * 92,822 and 92,853, and the new list starts at 94,000. The old list runs up
 * to that start. A request at 57,160 puts 94,000 between the earliest and
 * latest change time, so the gates are free from 94,000 up to 97,000. */
static void case_past_change(void) {
  static const uint8_t  masks[2] = {0x40, 0x01};
  static const uint32_t intervals[2] = {2000, 1000};
  start();
  advance_to(ps_at(BASE_NS + 56000));
  gate_list(1, masks, intervals, 2, BASE_NS + 1000, 3000, 0, BASE_NS + 30000);
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 55500)), 1, "old list just before the request");
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 90500)), 1, "old list before the change time");
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 93200)), 0, "old list after the change time");
  check_value(lq_ref_sched_gate(1, 0, ps_at(BASE_NS + 93500)), 1, "old list up to the new start");
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 93500)), 0, "new list not before its start");
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 94500)), 1, "new list from its first cycle start");
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 95500)), 0, "old class 7 window gone");
  check_value(lq_ref_sched_gate(1, 0, ps_at(BASE_NS + 96500)), 1, "new list entry 1");

  start();
  advance_to(ps_at(BASE_NS + 57160));
  gate_list(1, masks, intervals, 2, BASE_NS + 1000, 3000, 0, BASE_NS + 57000);
  check_value(lq_ref_sched_gate(1, 0, ps_at(BASE_NS + 93500)), 1, "old list before the range");
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 94500)), 2, "cycle start inside the request range free");
  check_value(lq_ref_sched_gate(1, 6, ps_at(BASE_NS + 97500)), 1, "new list from the next cycle start");
}

/* A change 3 s ahead to (0x80 50 us, 0x01 2.2 s) is pending when the time
 * is set 30 us before its change time. The gates are closed up to the
 * restart of the old list 20 us before the change time, and the new list
 * starts at the written change time, since the recomputation plus 8,192 ns
 * lies well before it. The change is requested once 1 us after the old
 * list started and once 21 us after. */
static void case_set_pending(void) {
  static const uint8_t  masks[2] = {0x80, 0x01};
  static const uint32_t intervals[2] = {50000, 2200000000u};
  static const int64_t  request[2] = {21000, 41000};
  static const struct {
    int         klass;
    int64_t     offset;
    int         state;
    const char *what;
  } expected[] = {
      {7, -29000, 0, "class 7 closed for the restart"},
      {0, -21000, 0, "class 0 closed for the restart"},
      {7, -20300, 0, "class 7 closed up to the restart"},
      {7, -19500, 1, "old list restarted 20 us before"},
      {0, -18000, 1, "old list entry 1 after the restart"},
      {0, -500,   1, "old list up to the change time"},
      {7, -500,   0, "old class 7 closed up to the change time"},
      {7, 1000,   1, "new list from the change time"},
      {7, 49000,  1, "new class 7 window"},
      {7, 51000,  0, "new class 7 closed after 50 us"},
      {0, 100000, 1, "new class 0 open for 2.2 s"},
  };
  int64_t far = BASE_NS + 3000020000LL;
  char    what[120];
  for (int pass = 0; pass < 2; pass++) {
    start();
    advance_to(ps_at(BASE_NS + request[pass]));
    gate_list(1, masks, intervals, 2, far, 2200050000u, 0, far);
    advance_to(now + 5000000);
    set_time(far - 30000);
    for (size_t i = 0; i < sizeof expected / sizeof expected[0]; i++) {
      snprintf(what, sizeof what, "request at %lld, %s", (long long)request[pass], expected[i].what);
      check_value(lq_ref_sched_gate(1, expected[i].klass, ps_after_set(far + expected[i].offset)), expected[i].state,
                  what);
    }
  }
}

/* A change whose base lies more than 2^62 ns after, or 2^62 ns or more
 * before, its change time is refused and the old list runs on, at 2^62 +
 * 2^40, 2^63 - 2^40 and -2^62. Bases 2^40 ns inside either bound are taken. */
static void case_far_base(void) {
  static const uint8_t  masks[2] = {0x40, 0x01};
  static const uint32_t intervals[2] = {2000, 1000};
  static const int64_t  ahead[3] = {((int64_t)1 << 62) + ((int64_t)1 << 40), INT64_MAX - ((int64_t)1 << 40) + 1,
                                    -((int64_t)1 << 62)};
  for (int i = 0; i < 3; i++) {
    start();
    advance_to(ps_at(BASE_NS + 21000));
    gate_list(1, masks, intervals, 2, BASE_NS + 62500 + ahead[i], 3000, 0, BASE_NS + 62500);
    check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 100500)), 1, "far base refused, old list runs on");
  }
  start();
  advance_to(ps_at(BASE_NS + 21000));
  gate_list(1, masks, intervals, 2, BASE_NS + 62500 + ((int64_t)1 << 62) - ((int64_t)1 << 40), 3000, 0,
            BASE_NS + 62500);
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 100500)), 0, "base inside the bound taken");
  start();
  advance_to(ps_at(BASE_NS + 21000));
  gate_list(1, masks, intervals, 2, BASE_NS + 62500 - ((int64_t)1 << 62) + 3000 * ((int64_t)1 << 28), 3000, 0,
            BASE_NS + 62500);
  check_value(lq_ref_sched_gate(1, 7, ps_at(BASE_NS + 100500)), 0, "past base inside the bound taken");
}

/* A frame cut by clearing the transmit enable counts in TX_ABORT and
 * LQ_EGR_ABORTS, and a disabled transmitter holds its queues. A frame queued
 * while the enable is cleared may be discarded, counting in LQ_EGR_ABORTS
 * only, and a later one must still leave. */
static void case_tx_cut(void) {
  frame_t  frame;
  frame_t  egress;
  uint32_t mac_ctrl = LQ_UNIT_MAC + LQ_MAC_PORT(1) + LQ_MAC_CTRL;
  uint32_t tx_abort = LQ_UNIT_MAC + LQ_MAC_PORT(1) + LQ_MAC_RMON + 4 * LQ_RMON_TX_ABORT;
  uint32_t tx_frames = LQ_UNIT_MAC + LQ_MAC_PORT(1) + LQ_MAC_RMON + 4 * LQ_RMON_TX_FRAMES;
  uint32_t egr_aborts = LQ_UNIT_EGR + LQ_EGR_PORT(1) + LQ_EGR_ABORTS;
  start();
  advance_to(ps_at(BASE_NS + 26000));
  reg_write(mac_ctrl, 1);
  frame = class_frame(0, 200, 12, &egress);
  rx(&frame);
  advance_to(ps_at(BASE_NS + 30000));
  check_value(lq_ref_pending(1), 0, "disabled transmitter owes nothing");
  check_value(lq_ref_held(1), 1, "and holds the frame");
  reg_write(mac_ctrl, 3);
  check_value(lq_ref_pending(1), 1, "enabled again, the frame is owed");
  advance_to(ps_at(BASE_NS + 32000));
  check_value(lq_ref_tx_cut(1, (svOpenArrayHandle)egress.bytes, 40), 0, "cut prefix of the frame accepted");
  check_value(lq_ref_pending(1), 0, "cut frame taken");
  check(lq_ref_reg_check((int)tx_abort, 1) && !lq_ref_reg_check((int)tx_abort, 0), "TX_ABORT counts the cut");
  check(lq_ref_reg_check((int)tx_frames, 0) && !lq_ref_reg_check((int)tx_frames, 1), "TX_FRAMES does not");
  check(lq_ref_reg_check((int)egr_aborts, 1) && !lq_ref_reg_check((int)egr_aborts, 0),
        "LQ_EGR_ABORTS counts the cut");

  frame = class_frame(0, 200, 13, &egress);
  rx(&frame);
  egress.bytes[20] ^= 0xFF;
  check(lq_ref_tx_cut(1, (svOpenArrayHandle)egress.bytes, 40) != 0, "cut prefix of other bytes refused");

  /* a class 7 frame whose window opens while the transmitter is off leaves
   * once it is enabled, 300 ns into the window, and is not a late launch */
  start();
  advance_to(ps_at(BASE_NS + 26000));
  reg_write(mac_ctrl, 1);
  frame = class_frame(7, 64, 14, &egress);
  rx(&frame);
  advance_to(ps_at(BASE_NS + 30200));
  reg_write(mac_ctrl, 3);
  advance_to(ps_at(BASE_NS + 32000));
  check_value(lq_ref_tx_bytes(1, egress.bytes, egress.length, ps_at(BASE_NS + 30300), 0), 0,
              "frame of a released queue in its open window");

  /* frame A queued before the clear may be discarded, B queued while the
   * transmitter is off is held for the class 0 window at 31,000, and once B
   * has left, A surely counts in LQ_EGR_ABORTS */
  start();
  advance_to(ps_at(BASE_NS + 26000));
  frame = class_frame(0, 200, 15, &egress);
  rx(&frame);
  reg_write(mac_ctrl, 1);
  check_value(lq_ref_pending(1), 0, "frame queued before the clear may be discarded");
  check(lq_ref_reg_check((int)egr_aborts, 0) && lq_ref_reg_check((int)egr_aborts, 1), "LQ_EGR_ABORTS 0 or 1");
  frame = class_frame(0, 200, 16, &egress);
  rx(&frame);
  reg_write(mac_ctrl, 3);
  check_value(lq_ref_pending(1), 1, "frame queued while off is owed");
  advance_to(ps_at(BASE_NS + 33000));
  check_value(lq_ref_tx_bytes(1, egress.bytes, egress.length, ps_at(BASE_NS + 31000) + 93500, 0), 0,
              "frame after the discarded one at its window");
  check(lq_ref_reg_check((int)egr_aborts, 1) && !lq_ref_reg_check((int)egr_aborts, 0),
        "LQ_EGR_ABORTS counts the discarded frame");
  check(lq_ref_reg_check((int)tx_abort, 0) && !lq_ref_reg_check((int)tx_abort, 1), "TX_ABORT does not");
}

/* Class 7 frames launched at window open plus the 1G launch latency, at the
 * edges of its spread of 5.5 ns and just outside them, then best-effort
 * frames inside their window, ending at its close at the latest latency,
 * 2 ns later, and across the close. */
static void case_launch(void) {
  static const int64_t offsets[5] = {0, 5500, -5500, 5600, -5600};
  frame_t frame;
  frame_t egress;
  int64_t open_sfd = ps_at(BASE_NS + 30000) + 93500;
  int64_t close_ps;
  char    what[80];
  start();
  advance_to(ps_at(BASE_NS + 26000));
  for (int i = 0; i < 5; i++) {
    int64_t sfd = open_sfd + 5000000 * i + offsets[i];
    frame = class_frame(7, 100, 1 + i, &egress);
    rx(&frame);
    advance_to(sfd + 2000000);
    snprintf(what, sizeof what, "held launch %lld ps off nominal %s", (long long)offsets[i],
             i < 3 ? "accepted" : "refused");
    check((lq_ref_tx_bytes(1, egress.bytes, egress.length, sfd, 0) == 0) == (i < 3), what);
  }

  advance_to(ps_at(BASE_NS + 56200));
  frame = class_frame(0, 200, 11, &egress);
  rx(&frame);
  advance_to(ps_at(BASE_NS + 59000));
  check_value(lq_ref_tx_bytes(1, egress.bytes, egress.length, ps_at(BASE_NS + 57000), 0), 0,
              "best-effort frame inside its window");

  /* 200 bytes with FCS end 208 byte times after the start time */
  frame = class_frame(0, 200, 12, &egress);
  rx(&frame);
  close_ps = ps_at(BASE_NS + 65000);
  advance_to(close_ps + 1000000);
  check_value(lq_ref_tx_bytes(1, egress.bytes, egress.length, close_ps - 208 * 8000 + 99000, 0), 0,
              "best-effort frame ending at its gate's close");
  frame = class_frame(0, 200, 13, &egress);
  rx(&frame);
  close_ps = ps_at(BASE_NS + 70000);
  advance_to(close_ps + 1000000);
  check(lq_ref_tx_bytes(1, egress.bytes, egress.length, close_ps - 208 * 8000 + 99000 + 2000, 0) != 0,
        "best-effort frame ending 2 ns after its gate's close refused");
  frame = class_frame(0, 200, 14, &egress);
  rx(&frame);
  advance_to(ps_at(BASE_NS + 76000));
  check(lq_ref_tx_bytes(1, egress.bytes, egress.length, ps_at(BASE_NS + 74900), 0) != 0,
        "best-effort frame across its gate's close refused");
}

/* A frame held for a window 1.2 us after a step is surely discarded; with a
 * best-effort frame queued as well both outcomes are free. */
static void case_step(void) {
  frame_t  frame;
  frame_t  egress;
  uint32_t drops = LQ_UNIT_EGR + LQ_EGR_PORT(1) + LQ_EGR_STEP_DROPS;
  start();
  advance_to(ps_at(BASE_NS + 36000));
  frame = class_frame(7, 100, 5, &egress);
  rx(&frame);
  advance_to(ps_at(BASE_NS + 38800));
  step(-5000);
  check_value(lq_ref_drops(LQ_REASON_TIME_STEP), 1, "held frame surely discarded");
  check(lq_ref_reg_check((int)drops, 1), "step drop counter 1 accepted");
  check(!lq_ref_reg_check((int)drops, 0), "step drop counter 0 refused");
  check_value(lq_ref_pending(1), 0, "nothing left to send");

  start();
  advance_to(ps_at(BASE_NS + 36000));
  frame = class_frame(7, 100, 6, &egress);
  rx(&frame);
  frame = class_frame(0, 100, 7, &egress);
  rx(&frame);
  advance_to(ps_at(BASE_NS + 38800));
  step(-5000);
  check_value(lq_ref_drops(LQ_REASON_TIME_STEP), 0, "no sure drop with two frames queued");
  check(lq_ref_reg_check((int)drops, 0) && lq_ref_reg_check((int)drops, 1), "step drop counter 0 or 1");
}

/* Class 0 is open at the step, 100 ns before its window closes. A lone
 * frame committed 1.8 us before the close with 2.16 us of occupancy was
 * held for the next window at 41 us and is surely discarded. With a second
 * frame behind it both may be, and a step early in the window discards
 * nothing. */
static void case_step_open(void) {
  frame_t  frame;
  frame_t  egress;
  uint32_t drops = LQ_UNIT_EGR + LQ_EGR_PORT(1) + LQ_EGR_STEP_DROPS;
  start();
  advance_to(ps_at(BASE_NS + 36168));
  frame = class_frame(0, 250, 30, &egress);
  rx(&frame);
  check_value(now, ps_at(BASE_NS + 38200), "long frame committed 1.8 us before the close");
  advance_to(ps_at(BASE_NS + 39900));
  step(-5000);
  check_value(lq_ref_drops(LQ_REASON_TIME_STEP), 1, "frame held for the next window surely discarded");
  check(lq_ref_reg_check((int)drops, 1), "step drop counter 1 accepted");
  check(!lq_ref_reg_check((int)drops, 0), "step drop counter 0 refused");
  check_value(lq_ref_pending(1), 0, "nothing left to send");

  start();
  advance_to(ps_at(BASE_NS + 36168));
  frame = class_frame(0, 250, 31, &egress);
  rx(&frame);
  frame = class_frame(0, 100, 32, &egress);
  rx(&frame);
  advance_to(ps_at(BASE_NS + 39900));
  step(-5000);
  check_value(lq_ref_drops(LQ_REASON_TIME_STEP), 0, "no sure drop with two frames queued");
  check(lq_ref_reg_check((int)drops, 0) && lq_ref_reg_check((int)drops, 1) && lq_ref_reg_check((int)drops, 2),
        "step drop counter 0 to 2");

  start();
  advance_to(ps_at(BASE_NS + 36100));
  frame = class_frame(0, 100, 33, &egress);
  rx(&frame);
  advance_to(ps_at(BASE_NS + 37200));
  step(-5000);
  check_value(lq_ref_drops(LQ_REASON_TIME_STEP), 0, "step early in the window");
  check(lq_ref_reg_check((int)drops, 0) && !lq_ref_reg_check((int)drops, 1), "step drop counter exactly 0");
}

/* Class 0 frames A and C are committed before their window opens at 41 us.
 * A leaves at the open, and C may be held behind it with its start set by
 * the wire, so a step written after the SFD of A may discard C. */
static void case_step_behind_held(void) {
  frame_t  a_frame, a_egress, c_frame, c_egress;
  uint32_t drops = LQ_UNIT_EGR + LQ_EGR_PORT(1) + LQ_EGR_STEP_DROPS;
  int64_t  a_sfd = ps_at(BASE_NS + 41000) + 93500;
  start();
  advance_to(ps_at(BASE_NS + 39800));
  a_frame = class_frame(0, 64, 34, &a_egress);
  c_frame = class_frame(0, 64, 35, &c_egress);
  rx(&a_frame);
  rx(&c_frame);
  check_value(now, ps_at(BASE_NS + 40888), "second frame committed before the window");
  advance_to(ps_at(BASE_NS + 41200));
  check_value(lq_ref_tx_bytes(1, a_egress.bytes, a_egress.length, a_sfd, 0), 0, "first frame at the open");
  advance_to(ps_at(BASE_NS + 41300));
  step(-5000);
  check_value(lq_ref_drops(LQ_REASON_TIME_STEP), 0, "no sure drop behind a frame on the wire");
  check(lq_ref_reg_check((int)drops, 0) && lq_ref_reg_check((int)drops, 1) && !lq_ref_reg_check((int)drops, 2),
        "step drop counter 0 or 1");
}

/* Best-effort frames around a step written 200 ns after the SFD of P: P
 * completes, F and F2 follow it back to back while the gates are closed
 * for the restart and are accepted, and G, which starts after 2 us of idle
 * wire in the same closed stretch, is refused. */
static void case_step_wire(void) {
  frame_t p_frame, p_egress, f_frame, f_egress, f2_frame, f2_egress, g_frame, g_egress;
  int64_t p_sfd = ps_at(BASE_NS + 41300);
  int64_t f_sfd = p_sfd + (200 + 12 + 8) * 8000;
  int64_t f2_sfd = f_sfd + (100 + 12 + 8) * 8000;
  int64_t g_sfd = f2_sfd + (100 + 12 + 8) * 8000 + 2000000;
  start();
  advance_to(ps_at(BASE_NS + 35200));
  p_frame  = class_frame(0, 200, 8, &p_egress);
  f_frame  = class_frame(0, 100, 9, &f_egress);
  f2_frame = class_frame(0, 100, 10, &f2_egress);
  g_frame  = class_frame(0, 100, 11, &g_egress);
  rx(&p_frame);
  rx(&f_frame);
  rx(&f2_frame);
  rx(&g_frame);
  advance_to(p_sfd + 200000);
  step(-5000);

  advance_to(g_sfd + 1000000);
  check_value(lq_ref_tx_bytes(1, p_egress.bytes, p_egress.length, p_sfd, 0), 0, "frame on the wire at the step");
  check_value(lq_ref_tx_bytes(1, f_egress.bytes, f_egress.length, f_sfd, 0), 0,
              "frame behind it after the minimum gap, 1.6 us after the step");
  check_value(lq_ref_tx_bytes(1, f2_egress.bytes, f2_egress.length, f2_sfd, 0), 0, "next frame back to back");
  check(lq_ref_tx_bytes(1, g_egress.bytes, g_egress.length, g_sfd, 0) != 0,
        "frame after 2 us of idle wire in the restart refused");
}

/* Selection between heads on port 1 with its gates fixed open. Class 0
 * frames A and B wait, A leaves, and class 1 frame C, whose last byte came
 * while A was on the wire, leaves 3 us after A with B still waiting. The
 * idle wire is refused, and B right behind A is accepted. */
static void case_select(void) {
  for (int pass = 0; pass < 2; pass++) {
    frame_t a, a_out, b, b_out, c, c_out;
    int64_t a_sfd, a_end;
    start();
    advance_to(ps_at(BASE_NS + 21000));
    reg_write(gate(1, LQ_GATE_CTRL), 0xFF00u);
    advance_to(ps_at(BASE_NS + 24000));
    a = class_frame(0, 200, 23 + 3 * pass, &a_out);
    rx(&a);
    b = class_frame(0, 200, 24 + 3 * pass, &b_out);
    rx(&b);
    a_sfd = now + 1500000;
    a_end = a_sfd + (int64_t)a_out.length * 8000;
    advance_to(a_sfd + 500000);
    c = class_frame(1, 100, 25 + 3 * pass, &c_out);
    rx(&c);
    advance_to(a_end + 4000000);
    check_value(lq_ref_tx_bytes(1, a_out.bytes, a_out.length, a_sfd, 0), 0, "first frame of the port");
    if (pass == 1)
      check_value(lq_ref_tx_bytes(1, b_out.bytes, b_out.length, a_end + 20 * 8000, 0), 0,
                  "a class 0 head right behind the last frame");
    else
      check(lq_ref_tx_bytes(1, c_out.bytes, c_out.length, a_end + 3000000, 0) != 0,
            "the wire idle while a class 0 head could start refused");
  }
}

int main(void) {
  case_gate_states();
  case_change();
  case_launch();
  case_step();
  case_step_open();
  case_step_behind_held();
  case_step_wire();
  case_past_change();
  case_far_base();
  case_set_pending();
  case_tx_cut();
  case_select();
  printf("summary: %d checks, %d failures\n", checks, failures);
  printf(failures == 0 && checks > 0 ? "TEST PASSED\n" : "TEST FAILED\n");
  return failures == 0 ? 0 : 1;
}
