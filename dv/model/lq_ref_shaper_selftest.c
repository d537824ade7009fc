/* ============================================================================
 * lq_ref_shaper_selftest.c : hand-checked credit shaper cases
 * ============================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "lq_ref.h"
#include "lq_ref_shaper.h"
#include "../../sw/lq_regs.h"

void *svGetArrayPtr(const svOpenArrayHandle handle) { return (void *)handle; }
int svLow(const svOpenArrayHandle handle, int dimension) {
  (void)handle;
  (void)dimension;
  return 0;
}
void *svGetArrElemPtr1(const svOpenArrayHandle handle, int index) { return (uint8_t *)handle + index; }

/* ============================================================================
 * Checks
 * ============================================================================
 */
static int checks;
static int failures;

static void check_value(long long got, long long want, const char *what) {
  checks++;
  if (got == want) return;
  failures++;
  printf("FAIL: %s: got %lld, expected %lld\n", what, got, want);
}

#define NS 65536ull

/* ============================================================================
 * Arithmetic
 * ============================================================================
 */
static void test_bucket(void) {
  /* 100 Mbit/s average, 400 Mbit/s peak, 300 bytes: 60 ns a byte for 300 bytes */
  check_value((long long)lq_ref_shaper_bucket(5242880u, 1310720u, 300u), 18000ll * (long long)NS, "bucket size");
  check_value((long long)lq_ref_shaper_bucket(5242880u, 1310720u, 70000u), 65535ll * 3932160ll, "burst above 65,535");
  check_value((long long)lq_ref_shaper_bucket(1310720u, 5242880u, 300u), 0, "peak interval above average");
  check_value(lq_ref_shaper_length(40), 84, "short frame charged as 60 bytes");
  check_value(lq_ref_shaper_length(100), 124, "100-byte frame");
  check_value(lq_ref_shaper_length(1514), 1538, "1,518-byte frame");
}

/* The example of the interface specification, section 13.3: M = 300 and
 * 100-byte frames, each leaving at its due time. */
static void test_burst(void) {
  lq_shaper_state_t state = {123, 456, 7, 8, 1};
  uint32_t          ta = 80 * NS, tp = 20 * NS;
  uint64_t          bucket = lq_ref_shaper_bucket(ta, tp, 300);
  uint32_t          expected[5] = {2480, 4960, 11760, 21680, 31600};
  uint32_t          depart = 0;

  for (int i = 0; i < 5; i++) {
    char what[80];
    lq_ref_shaper_update(&state, ta, tp, bucket, 124, depart);
    snprintf(what, sizeof what, "due time after departure %d", i + 1);
    check_value(state.due, expected[i], what);
    depart = state.due;
  }
  check_value((long long)state.level_average, 27920ll * (long long)NS, "average level after five");
  check_value((long long)state.level_peak, 2480ll * (long long)NS, "peak level after five");
  check_value(state.expired, 0, "flag cleared by a departure");
}

/* Levels keep their fraction and the due time is rounded up. */
static void test_rounding(void) {
  lq_shaper_state_t state = {0, 0, 0, 0, 1};
  uint32_t          ta = 3 * NS + 1;

  lq_ref_shaper_update(&state, ta, 0, 0, 84, 1000);
  check_value((long long)state.level_average, 16515156ll, "level of 84 bytes at 3 ns and 1 u");
  check_value(state.due, 1253, "wait of 252.0013 ns rounded up");

  lq_ref_shaper_update(&state, ta, 0, 0, 84, 1100);
  check_value((long long)state.level_average, 16515156ll - 6553600ll + 16515156ll, "drained 100 ns, charged again");
  check_value(state.due, 1100 + 405, "wait of 404.0025 ns rounded up");
}

/* Levels saturate at 2^47 - 1. */
static void test_saturation(void) {
  lq_shaper_state_t state = {0, 0, 0, 0, 1};
  for (int i = 0; i < 20; i++) lq_ref_shaper_update(&state, 0xFFFFFFFFu, 0, 0, 1600, 5000);
  check_value((long long)state.level_average, 20ll * 1600ll * 4294967295ll, "twenty charges below the limit");
  lq_ref_shaper_update(&state, 0xFFFFFFFFu, 0, 0, 1600, 5000);
  check_value((long long)state.level_average, (1ll << 47) - 1, "twenty-first charge saturates");
}

/* Times wrap at 2^32 ns and the conformance test is modular. */
static void test_wrap(void) {
  lq_shaper_state_t state = {0, 0, 0, 0, 1};
  check_value(lq_ref_shaper_conforms(&state, 12345), 1, "expired shaper conforms");
  lq_ref_shaper_update(&state, 0, NS, 0, 1000, 0xFFFFFF00u);
  check_value(state.due, 0x2E8, "due time wraps");
  check_value(lq_ref_shaper_conforms(&state, 0xFFFFFFF0u), 0, "before a wrapped due time");
  check_value(lq_ref_shaper_conforms(&state, 0x2E7), 0, "one ns before the due time");
  check_value(lq_ref_shaper_conforms(&state, 0x2E8), 1, "at the due time");
  check_value(lq_ref_shaper_conforms(&state, 0x2E8 + 0x7FFFFFFFu), 1, "2^31 - 1 ns after");
  lq_ref_shaper_update(&state, 0, NS, 0, 84, 0x2E8);
  check_value((long long)state.level_peak, 84ll * (long long)NS, "drained across the wrap");
}

/* ============================================================================
 * Frames at the pins
 * ============================================================================
 */
static void shaper_write(int port, int klass, uint32_t offset, uint32_t data, int64_t now_ps) {
  shaper_reg_write(LQ_UNIT_TSEL + LQ_TSEL_PORT(port) + LQ_TSEL_SHAPER(klass) + offset, data, now_ps);
}

/* Port 2 class 3 with the burst of the example. Each frame's SFD, as the
 * transmit model records it, lies 192.5 ns after its departure plus one port
 * clock. */
static void test_pins(void) {
  char    text[512];
  int64_t sfd_shift = 192500 + 8000;
  int64_t depart[5] = {10000000, 12480000, 14960000, 21760000, 31680000};
  int64_t arrival = depart[0] - 200000;
  int     errors = 0;

  lq_ref_init(1, 1);
  shaper_write(2, 3, LQ_TSEL_SH_TA, 80 * NS, 0);
  shaper_write(2, 3, LQ_TSEL_SH_TP, 20 * NS, 0);
  shaper_write(2, 3, LQ_TSEL_SH_M, 300, 0);
  shaper_reg_write(LQ_UNIT_TSEL + LQ_TSEL_PORT(2) + LQ_TSEL_CTRL, 0x08, 0);
  for (int i = 0; i < 4; i++) errors += shaper_frame(2, 3, 104, depart[i] + sfd_shift, arrival, text, 512);
  check_value(errors, 0, "burst at its due times");
  check_value(lq_ref_shaper_tally(2, 3, 0), 4, "shaped frames seen");
  check_value(lq_ref_shaper_tally(2, 3, 1), 3, "earliest instants checked");

  /* the fifth frame 400 ns before its due time is refused */
  check_value(shaper_frame(2, 3, 104, depart[4] - 400000 + sfd_shift, arrival, text, 512), 1, "early frame");
  if (strstr(text, "before the earliest") == NULL) printf("FAIL: early frame text: %s\n", text);

  /* 2 us late is refused once the frame had arrived, and accepted when it
   * arrived late */
  lq_ref_init(1, 1);
  shaper_write(2, 3, LQ_TSEL_SH_TA, 80 * NS, 0);
  shaper_write(2, 3, LQ_TSEL_SH_TP, 20 * NS, 0);
  shaper_write(2, 3, LQ_TSEL_SH_M, 300, 0);
  shaper_reg_write(LQ_UNIT_TSEL + LQ_TSEL_PORT(2) + LQ_TSEL_CTRL, 0x08, 0);
  for (int i = 0; i < 3; i++) errors += shaper_frame(2, 3, 104, depart[i] + sfd_shift, arrival, text, 512);
  check_value(errors, 0, "burst again");
  check_value(shaper_frame(2, 3, 104, depart[3] + 2000000 + sfd_shift, arrival, text, 512), 1, "late frame");
  if (strstr(text, "after the latest") == NULL) printf("FAIL: late frame text: %s\n", text);

  lq_ref_init(1, 1);
  shaper_write(2, 3, LQ_TSEL_SH_TA, 80 * NS, 0);
  shaper_write(2, 3, LQ_TSEL_SH_TP, 20 * NS, 0);
  shaper_write(2, 3, LQ_TSEL_SH_M, 300, 0);
  shaper_reg_write(LQ_UNIT_TSEL + LQ_TSEL_PORT(2) + LQ_TSEL_CTRL, 0x08, 0);
  for (int i = 0; i < 3; i++) errors += shaper_frame(2, 3, 104, depart[i] + sfd_shift, arrival, text, 512);
  check_value(shaper_frame(2, 3, 104, depart[3] + 2000000 + sfd_shift, depart[3] + 1800000, text, 512), 0,
              "late arrival");

  /* a disabled shaper passes every head, checked on a watched port */
  lq_ref_init(1, 1);
  lq_ref_shaper_watch(2, 1);
  check_value(shaper_frame(2, 3, 104, 5000000, 4600000, text, 512), 0, "unshaped frame in time");
  check_value(shaper_frame(2, 3, 104, 9000000, 4600000, text, 512), 1, "unshaped frame held 4 us");
  check_value(lq_ref_shaper_tally(2, 3, 3), 2, "unshaped frames checked");
}

int main(void) {
  test_bucket();
  test_burst();
  test_rounding();
  test_saturation();
  test_wrap();
  test_pins();
  printf("%d checks, %d failures\n", checks, failures);
  printf("%s\n", failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
