/* ============================================================================
 * lq_ref_selftest.c : hand-checked cases for the reference model
 * ============================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <zlib.h>

#include "lq_ref.h"
#include "../../sw/lq_regs.h"

/* ============================================================================
 * Open array access without a simulator
 * ============================================================================
 * The self-test passes a plain byte pointer as the handle.
 */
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

static void check(int ok, const char *what) {
  checks++;
  if (!ok) {
    failures++;
    printf("FAIL: %s\n", what);
  }
}

static void check_value(long long got, long long want, const char *what) {
  char text[256];
  snprintf(text, sizeof text, "%s: got %lld, expected %lld", what, got, want);
  check(got == want, text);
}

static void check_reg(uint32_t address, uint32_t want, const char *what) {
  char text[256];
  check(lq_ref_reg_known((int)address) == 1, what);
  snprintf(text, sizeof text, "%s (0x%04x): model expects 0x%x, hand value 0x%x", what, address,
           (uint32_t)lq_ref_reg_expect((int)address), want);
  check((uint32_t)lq_ref_reg_expect((int)address) == want && lq_ref_reg_check((int)address, (int)want), text);
}

static void check_clean(const char *what) {
  char text[1200];
  snprintf(text, sizeof text, "%s: model met an unmodelled condition: %s", what, lq_ref_status_text());
  check(lq_ref_status() == 0, text);
}

/* ============================================================================
 * Frames
 * ============================================================================
 */
typedef struct {
  uint8_t bytes[2100];
  int     length;
} frame_t;

static int64_t now;

static void put_mac(frame_t *frame, uint64_t mac) {
  for (int i = 5; i >= 0; i--) frame->bytes[frame->length++] = (uint8_t)(mac >> (8 * i));
}

static void put16(frame_t *frame, int value) {
  frame->bytes[frame->length++] = (uint8_t)(value >> 8);
  frame->bytes[frame->length++] = (uint8_t)value;
}

/* Header, tags given as TPID and TCI pairs, then a numbered payload up to the
 * stored length. */
static frame_t make(uint64_t destination, uint64_t source, int tag_count, const int *tags, int stored, int seed) {
  frame_t frame;
  memset(&frame, 0, sizeof frame);
  put_mac(&frame, destination);
  put_mac(&frame, source);
  for (int i = 0; i < tag_count; i++) {
    put16(&frame, tags[2 * i]);
    put16(&frame, tags[2 * i + 1]);
  }
  put16(&frame, 0x88B5);
  for (int i = 0; frame.length < stored; i++) frame.bytes[frame.length++] = (uint8_t)(seed * 7 + i);
  return frame;
}

static frame_t with_fcs(frame_t frame) {
  uint32_t fcs = (uint32_t)crc32(0L, frame.bytes, (uInt)frame.length);
  for (int i = 0; i < 4; i++) frame.bytes[frame.length++] = (uint8_t)(fcs >> (8 * i));
  return frame;
}

/* Drives a frame into a 1G port and advances time past it. */
static void rx(int port, const frame_t *frame, int phy_error) {
  int64_t sfd = now;
  int64_t end = sfd + (int64_t)frame->length * 8000;
  lq_ref_time(end);
  lq_ref_rx_frame(port, (svOpenArrayHandle)frame->bytes, frame->length, phy_error, sfd, end, 0);
  now = end + 20 * 8000;
  lq_ref_time(now);
}

static int tx(int port, const frame_t *frame) {
  int result = lq_ref_tx_bytes(port, frame->bytes, frame->length, now, 0);
  now += (int64_t)(frame->length + 20) * 8000;
  return result;
}

static void tx_expect(int port, const frame_t *frame, const char *what) {
  char text[1400];
  int  result = tx(port, frame);
  snprintf(text, sizeof text, "%s on port %d: %s", what, port, result ? lq_ref_error() : "");
  check(result == 0, text);
}

static int overtook(void) { return strstr(lq_ref_error(), "left ahead of frame") != NULL; }

static void wait_us(int us) {
  now += (int64_t)us * 1000000;
  lq_ref_time(now);
}

static void reg_write(uint32_t address, uint32_t data) { lq_ref_reg_write((int)address, (int)data); }

static void vlan_write(int vid, uint32_t members, uint32_t untagged) {
  reg_write(LQ_UNIT_FWD + LQ_VLAN_ADDR, (uint32_t)vid);
  reg_write(LQ_UNIT_FWD + LQ_VLAN_DATA, members | untagged << 16);
  reg_write(LQ_UNIT_FWD + LQ_VLAN_CMD, 1);
}

static void mac_insert(uint64_t mac, int vid, uint32_t data) {
  reg_write(LQ_UNIT_FWD + LQ_MACT_KEY0, (uint32_t)mac);
  reg_write(LQ_UNIT_FWD + LQ_MACT_KEY1, (uint32_t)(mac >> 32) | (uint32_t)vid << 16);
  reg_write(LQ_UNIT_FWD + LQ_MACT_DATA, data);
  reg_write(LQ_UNIT_FWD + LQ_MACT_CMD, LQ_TBL_OP_INSERT);
}

static uint32_t rmon_reg(int port, int index) { return LQ_UNIT_MAC + LQ_MAC_PORT(port) + LQ_MAC_RMON + 4u * (uint32_t)index; }

static void start(void) {
  lq_ref_init(1, 1);
  now = 1000000;
  lq_ref_time(now);
}

/* ============================================================================
 * MAC table set hash, bit by bit from the key layout
 * ============================================================================
 * Key bit i of {6'd0, vid, mac} goes to hash bit i mod 11.
 */
static int set_of(uint64_t mac, int vid) {
  int hash = 0;
  for (int bit = 0; bit < 66; bit++) {
    int value;
    if (bit < 48) value = (int)((mac >> bit) & 1);
    else if (bit < 60) value = (vid >> (bit - 48)) & 1;
    else value = 0;
    hash ^= value << (bit % 11);
  }
  return hash;
}

/* ============================================================================
 * Cases
 * ============================================================================
 */
#define MAC_A 0x020000000A0Aull
#define MAC_B 0x020000000B0Bull
#define MAC_C 0x020000000C0Cull

static void case_flood_learn_unicast(void) {
  start();
  vlan_write(1, 0x00F, 0x00F);

  /* unknown destination floods to the other members */
  frame_t a_to_b = with_fcs(make(MAC_B, MAC_A, 0, NULL, 60, 1));
  rx(0, &a_to_b, 0);
  check_value(lq_ref_pending(0), 0, "flood: nothing back to the ingress port");
  check_value(lq_ref_pending(1), 1, "flood: port 1");
  check_value(lq_ref_pending(2), 1, "flood: port 2");
  check_value(lq_ref_pending(3), 1, "flood: port 3");
  check_value(lq_ref_pending(4), 0, "flood: non-member port 4");
  tx_expect(2, &a_to_b, "flooded copy");
  tx_expect(1, &a_to_b, "flooded copy");
  tx_expect(3, &a_to_b, "flooded copy");
  frame_t stray = with_fcs(make(MAC_B, MAC_A, 0, NULL, 60, 9));
  check(tx(1, &stray) != 0, "a frame nobody sent is refused");
  wait_us(10);

  /* reply is unicast to the learned port */
  frame_t b_to_a = with_fcs(make(MAC_A, MAC_B, 0, NULL, 100, 2));
  rx(2, &b_to_a, 0);
  check_value(lq_ref_pending(0), 1, "unicast: port 0");
  check_value(lq_ref_pending(1) + lq_ref_pending(3), 0, "unicast: no flood");
  check(tx(1, &b_to_a) != 0, "unicast frame on a wrong port is refused");
  tx_expect(0, &b_to_a, "unicast reply");
  wait_us(10);

  frame_t a_to_b2 = with_fcs(make(MAC_B, MAC_A, 0, NULL, 200, 3));
  rx(0, &a_to_b2, 0);
  check_value(lq_ref_pending(2), 1, "unicast: port 2");
  check_value(lq_ref_pending(1) + lq_ref_pending(3), 0, "unicast after learning: no flood");
  tx_expect(2, &a_to_b2, "unicast");

  /* a source that moves is learned on its new port */
  wait_us(10);
  frame_t a_moved = with_fcs(make(MAC_C, MAC_A, 0, NULL, 60, 4));
  rx(3, &a_moved, 0);
  tx_expect(0, &a_moved, "flood after move");
  tx_expect(1, &a_moved, "flood after move");
  tx_expect(2, &a_moved, "flood after move");
  wait_us(10);
  rx(2, &b_to_a, 0);
  check_value(lq_ref_pending(3), 1, "unicast follows the move");
  tx_expect(3, &b_to_a, "unicast after move");

  /* destination on the ingress port: no destination left */
  wait_us(10);
  frame_t hairpin = with_fcs(make(MAC_B, MAC_C, 0, NULL, 60, 5));
  rx(2, &hairpin, 0);
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(2, LQ_REASON_NO_DEST), 1, "NO_DEST drop");

  /* a group source address is never learned */
  frame_t group_source = with_fcs(make(MAC_B, 0x030000000D0Dull, 0, NULL, 60, 6));
  rx(0, &group_source, 0);
  tx_expect(2, &group_source, "unicast from a group source");

  check_reg(LQ_UNIT_FWD + LQ_FWD_LEARNED, 3, "three sources learned");
  check_reg(LQ_UNIT_FWD + LQ_FWD_ENTRIES, 3, "three entries");
  check_reg(rmon_reg(0, LQ_RMON_RX_FRAMES), 3, "port 0 rx frames");
  check_reg(rmon_reg(0, LQ_RMON_RX_OCTETS), 64 + 204 + 64, "port 0 rx octets");
  check_reg(rmon_reg(0, LQ_RMON_RX_64), 2, "port 0 64-byte bin");
  check_reg(rmon_reg(0, LQ_RMON_RX_128_255), 1, "port 0 128 to 255 bin");
  check_reg(rmon_reg(2, LQ_RMON_TX_FRAMES), 4, "port 2 tx frames");
  check_reg(rmon_reg(2, LQ_RMON_TX_OCTETS), 64 + 204 + 64 + 64, "port 2 tx octets");
  check_reg(rmon_reg(0, LQ_RMON_TX_FRAMES), 2, "port 0 tx frames");
  for (int port = 0; port < 11; port++) check_value(lq_ref_pending(port), 0, "flood/learn: all sent");
  check_clean("flood/learn");
}

static void case_vlan_drop(void) {
  start();
  vlan_write(1, 0x00F, 0x00F);
  vlan_write(7, 0x003, 0x000);

  frame_t untagged = with_fcs(make(MAC_B, MAC_A, 0, NULL, 60, 5));
  rx(5, &untagged, 0);
  int tag7[2] = {0x8100, 7};
  frame_t tagged = with_fcs(make(MAC_B, MAC_A, 1, tag7, 64, 6));
  rx(2, &tagged, 0);
  for (int port = 0; port < 11; port++) check_value(lq_ref_pending(port), 0, "vlan: nothing forwarded");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(5, LQ_REASON_VLAN), 1, "port 5 VLAN drop");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(2, LQ_REASON_VLAN), 1, "port 2 VLAN drop");
  check_value(lq_ref_drops(LQ_REASON_VLAN), 2, "VLAN drop tally");

  /* ingress filtering off: port 5 floods into VLAN 1 */
  reg_write(LQ_UNIT_FWD + LQ_FWD_PORT(5), 0x3);
  rx(5, &untagged, 0);
  check_value(lq_ref_pending(0) + lq_ref_pending(1) + lq_ref_pending(2) + lq_ref_pending(3), 4,
              "filtering off: flooded to VLAN 1");
  check_value(lq_ref_pending(5), 0, "filtering off: not to itself");

  /* a member port that is not forwarding is left out */
  reg_write(LQ_UNIT_FWD + LQ_FWD_PORT(3), 0x6);
  frame_t second = with_fcs(make(MAC_C, MAC_A, 0, NULL, 60, 7));
  rx(0, &second, 0);
  check_value(lq_ref_pending(3), 1, "non-forwarding port gets no new copy");
  frame_t from_off = with_fcs(make(MAC_B, MAC_C, 0, NULL, 60, 8));
  rx(3, &from_off, 0);
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(3, LQ_REASON_PORT_OFF), 1, "port 3 PORT_OFF drop");
  check_clean("vlan");
}

static void case_receive_checks(void) {
  start();
  vlan_write(1, 0x00F, 0x00F);

  frame_t runt = with_fcs(make(MAC_B, MAC_A, 0, NULL, 59, 1));
  rx(1, &runt, 0);
  frame_t bad = with_fcs(make(MAC_B, MAC_A, 0, NULL, 60, 2));
  bad.bytes[20] ^= 0x40;
  rx(1, &bad, 0);
  frame_t bad_runt = with_fcs(make(MAC_B, MAC_A, 0, NULL, 40, 3));
  bad_runt.bytes[bad_runt.length - 1] ^= 1;
  rx(1, &bad_runt, 0);
  frame_t long_frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, 1519, 4));
  rx(1, &long_frame, 0);
  frame_t longest = with_fcs(make(MAC_B, MAC_A, 0, NULL, 1518, 5));
  frame_t phy = with_fcs(make(MAC_B, MAC_A, 0, NULL, 100, 6));
  rx(1, &phy, 1);

  for (int port = 0; port < 11; port++) check_value(lq_ref_pending(port), 0, "receive checks: nothing forwarded");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(1, LQ_REASON_RUNT), 2, "runt drops, bad FCS runt counts as runt");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(1, LQ_REASON_FCS), 1, "FCS drops");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(1, LQ_REASON_OVERSIZE), 1, "oversize drops");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(1, LQ_REASON_PHY), 1, "PHY drops");
  check_reg(rmon_reg(1, LQ_RMON_RX_RUNT), 2, "RMON runt");
  check_reg(rmon_reg(1, LQ_RMON_RX_FCS), 1, "RMON FCS");
  check_reg(rmon_reg(1, LQ_RMON_RX_OVERSIZE), 1, "RMON oversize");
  check_reg(rmon_reg(1, LQ_RMON_RX_PHY), 1, "RMON PHY");
  check_reg(rmon_reg(1, LQ_RMON_RX_FRAMES), 0, "RMON good frames");

  /* bad frames never learn: A is still unknown, 1,522 bytes is accepted */
  wait_us(10);
  frame_t to_a = with_fcs(make(MAC_A, MAC_C, 0, NULL, 60, 7));
  rx(2, &to_a, 0);
  check_value(lq_ref_pending(0) + lq_ref_pending(1) + lq_ref_pending(3), 3, "A unknown after bad frames: flood");
  rx(1, &longest, 0);
  check_value(lq_ref_pending(0), 2, "1,522-byte frame is forwarded");
  check_reg(rmon_reg(1, LQ_RMON_RX_1024_MAX), 1, "RMON 1024 to max bin");
  check_reg(LQ_UNIT_FWD + LQ_FWD_LEARNED, 2, "only the good frames learned");
  check_clean("receive checks");
}

static void case_tag_edits(void) {
  start();
  vlan_write(100, 0x003, 0x002);
  reg_write(LQ_UNIT_PARSE + LQ_PARSE_PORT(1) + LQ_PARSE_CFG, 100 | 2 << 12);

  /* double tagged in on port 0, outer S-tag removed towards port 1 */
  int two_tags[4] = {0x88A8, 3 << 13 | 100, 0x8100, 5};
  frame_t in = with_fcs(make(MAC_B, MAC_A, 2, two_tags, 80, 1));
  rx(0, &in, 0);
  frame_t built;
  memset(&built, 0, sizeof built);
  memcpy(built.bytes, in.bytes, 12);
  memcpy(built.bytes + 12, in.bytes + 16, 80 - 16);
  built.length = 76;
  built = with_fcs(built);
  check_value(lq_ref_pending(1), 1, "double tagged: one copy");
  tx_expect(1, &built, "outer tag removed, FCS recomputed");
  check_value(built.bytes[12] << 8 | built.bytes[13], 0x8100, "inner C-tag now outermost");
  check_value(built.length, 80, "four bytes shorter on the wire");

  /* untagged in on port 1, C-tag with the PVID and default PCP inserted */
  wait_us(10);
  frame_t plain = with_fcs(make(MAC_A, MAC_B, 0, NULL, 64, 2));
  rx(1, &plain, 0);
  frame_t tagged;
  memset(&tagged, 0, sizeof tagged);
  memcpy(tagged.bytes, plain.bytes, 12);
  tagged.bytes[12] = 0x81;
  tagged.bytes[13] = 0x00;
  tagged.bytes[14] = (uint8_t)(2 << 5);
  tagged.bytes[15] = 100;
  memcpy(tagged.bytes + 16, plain.bytes + 12, 64 - 12);
  tagged.length = 68;
  tagged = with_fcs(tagged);
  tx_expect(0, &tagged, "C-tag inserted");

  /* PCP rewrite: class 2 maps to PCP 6 on port 0 */
  reg_write(LQ_UNIT_EGR + LQ_EGR_PORT(0) + LQ_EGR_CFG, 1);
  reg_write(LQ_UNIT_EGR + LQ_EGR_PORT(0) + LQ_EGR_PCP_MAP, (0xFAC688u & ~(7u << 6)) | 6u << 6);
  wait_us(10);
  rx(1, &plain, 0);
  tagged.length = 68;
  tagged.bytes[14] = (uint8_t)(6 << 5);
  tagged = with_fcs(tagged);
  tx_expect(0, &tagged, "C-tag inserted with rewritten PCP");

  /* short frame with its tag removed is padded to 60 before the FCS */
  int one_tag[2] = {0x8100, 100};
  frame_t short_tagged = with_fcs(make(MAC_B, MAC_A, 1, one_tag, 60, 3));
  wait_us(10);
  rx(0, &short_tagged, 0);
  frame_t padded;
  memset(&padded, 0, sizeof padded);
  memcpy(padded.bytes, short_tagged.bytes, 12);
  memcpy(padded.bytes + 12, short_tagged.bytes + 16, 60 - 16);
  padded.length = 60;
  padded = with_fcs(padded);
  tx_expect(1, &padded, "tag removed and padded");
  check_clean("tag edits");
}

static void case_set_full(void) {
  uint64_t keys[6];
  int      found = 0;
  int      set = set_of(0x020000000001ull, 1);

  start();
  vlan_write(1, 0x00F, 0x00F);

  /* hand check of the fold: MAC 00:..:01 in VID 1 is set 0x011 */
  check_value(set_of(0x000000000001ull, 1), 0x011, "hand hash of MAC 1, VID 1");
  check_value(lq_ref_mac_hash(0x000000000001ull, 1), 0x011, "model hash of MAC 1, VID 1");
  check_value(set_of(0xFFFFFFFFFFFFull, 0xFFF), 0x7E0, "hand hash of all ones");
  check_value(lq_ref_mac_hash(0xFFFFFFFFFFFFull, 0xFFF), 0x7E0, "model hash of all ones");
  check_value(lq_ref_mac_hash(0x800000000000ull, 0x800), 0x018, "model hash of the two top key bits");

  for (uint64_t mac = 0x020000000001ull; found < 6; mac++)
    if (set_of(mac, 1) == set) keys[found++] = mac;
  for (int i = 0; i < 6; i++) check_value(lq_ref_mac_hash(keys[i], 1), set, "keys share one set");

  for (int i = 0; i < 5; i++) {
    frame_t frame = with_fcs(make(0xFFFFFFFFFFFFull, keys[i], 0, NULL, 60, i));
    rx(0, &frame, 0);
    wait_us(5);
  }
  check_reg(LQ_UNIT_FWD + LQ_FWD_LEARNED, 4, "four ways learned");
  check_reg(LQ_UNIT_FWD + LQ_FWD_LEARN_FAIL, 1, "fifth source refused");
  check_reg(LQ_UNIT_FWD + LQ_FWD_ENTRIES, 4, "four entries");

  /* read back way 3 of the set */
  reg_write(LQ_UNIT_FWD + LQ_MACT_CMD, LQ_TBL_OP_READ | (uint32_t)(set * 4 + 3) << 16);
  check_reg(LQ_UNIT_FWD + LQ_MACT_KEY0, (uint32_t)keys[3], "way 3 key");
  check_reg(LQ_UNIT_FWD + LQ_MACT_STATUS, 2u | (uint32_t)(set * 4 + 3) << 16, "read status");

  /* software insert into the full set fails, a static one after a delete sticks */
  mac_insert(keys[5], 1, 0x2000 | 2);
  check(lq_ref_reg_check(LQ_UNIT_FWD + LQ_MACT_STATUS, 4) == 1, "insert into a full set fails");
  reg_write(LQ_UNIT_FWD + LQ_MACT_KEY0, (uint32_t)keys[1]);
  reg_write(LQ_UNIT_FWD + LQ_MACT_KEY1, (uint32_t)(keys[1] >> 32) | 1u << 16);
  reg_write(LQ_UNIT_FWD + LQ_MACT_CMD, LQ_TBL_OP_DELETE);
  check_reg(LQ_UNIT_FWD + LQ_MACT_STATUS, 2u | (uint32_t)(set * 4 + 1) << 16, "delete way 1");
  mac_insert(keys[5], 1, 0x2000 | 2);
  check_reg(LQ_UNIT_FWD + LQ_MACT_STATUS, 2u | (uint32_t)(set * 4 + 1) << 16, "insert takes the lowest free way");

  /* a static entry is not moved by learning */
  wait_us(5);
  frame_t moved = with_fcs(make(0xFFFFFFFFFFFFull, keys[5], 0, NULL, 60, 9));
  rx(1, &moved, 0);
  wait_us(5);
  int before[4];
  for (int port = 0; port < 4; port++) before[port] = lq_ref_pending(port);
  frame_t to_static = with_fcs(make(keys[5], keys[0], 0, NULL, 60, 10));
  rx(0, &to_static, 0);
  check_value(lq_ref_pending(2) - before[2], 1, "frame to the static entry goes to port 2");
  check_value(lq_ref_pending(1) - before[1] + lq_ref_pending(3) - before[3], 0, "and nowhere else");
  check_reg(LQ_UNIT_FWD + LQ_FWD_LEARN_FAIL, 1, "a static hit is no learn failure");

  /* flush keeps static entries */
  reg_write(LQ_UNIT_FWD + LQ_MACT_CMD, LQ_TBL_OP_FLUSH);
  check_reg(LQ_UNIT_FWD + LQ_FWD_ENTRIES, 1, "flush leaves the static entry");
  check_clean("set full");
}

static void case_reserve_threshold(void) {
  const int stored = 2016; /* 63 chunks */
  int       class1[2] = {0x8100, 1 << 13 | 1};
  char      text[128];

  start();
  vlan_write(1, 0x00F, 0x00F);
  reg_write(LQ_UNIT_MAC + LQ_MAC_PORT(0) + LQ_MAC_MAXLEN, 2047);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(25), 126);
  reg_write(LQ_UNIT_BUF + LQ_BUF_DT_SHIFT, 7);
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFC00);
  wait_us(1);

  /* S = 16384 - 288 - 126 = 15970 and T = 128 x (S - U): class 0 takes 252
   * frames, the 253rd finds 15876 >= 128 x 94 */
  for (int i = 0; i < 253; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, i));
    rx(0, &frame, 0);
  }
  check_reg(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 252, "class 0 depth");
  check_reg(LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS(24), 252 * 63, "class 0 chunks");
  check_reg(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 15876, "shared in use");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 0), 1, "one copy refused by the threshold");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_THRESH), 1, "one THRESH drop");

  /* the refused frame's chunks are in the shared use until 30,000 cycles
   * after its commit */
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 15876 + 63), "refused frame's chunks may be in use");
  wait_us(91);
  check_reg(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 15876, "refused frame's chunks free");
  check(!lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 15876 + 63), "and no longer in use");

  /* class 1: two frames inside the reserve, a third by the threshold
   * (0 < 128 x 94), a fourth admitted (63 < 128 x 31) but 15939 + 63 > 15970 */
  for (int i = 0; i < 4; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 1, class1, stored, 1000 + i));
    rx(0, &frame, 0);
  }
  check_reg(LQ_UNIT_OQ + LQ_OQ_DEPTH(25), 3, "class 1 depth");
  check_reg(LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS(25), 189, "class 1 chunks");
  check_reg(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 15939, "shared in use after class 1");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_PPD), 1, "one PPD drop");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 2), 1, "one PPD copy");

  /* a 31-chunk frame fills the shared pool exactly once the PPD frame's
   * chunks are free again (15939 + 31 = S is no PPD), but the specification
   * gives no time for that, so its outcome is free */
  wait_us(2);
  frame_t last = with_fcs(make(MAC_B, MAC_A, 1, class1, 992, 1003));
  rx(0, &last, 0);
  check(lq_ref_reg_check(LQ_UNIT_OQ + LQ_OQ_DEPTH(25), 3) && lq_ref_reg_check(LQ_UNIT_OQ + LQ_OQ_DEPTH(25), 4),
        "class 1 depth with the exact fit is 3 or 4");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 15939) &&
            lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 15970),
        "shared pool full with or without the last frame");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_PPD), 1) &&
            lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_PPD), 2),
        "one or two PPD drops");
  check_value(lq_ref_pending(3), 0, "gates closed: nothing must leave");
  check_value(lq_ref_held(3), 256, "256 frames held");

  /* open the gates and drain, class 1 first as strict priority allows any mix */
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFF00);
  check_value(lq_ref_pending(3), 255, "gates open: all but the free one must leave");
  for (int i = 0; i < 4; i++) {
    int     length = i < 3 ? stored : 992;
    frame_t frame = make(MAC_B, MAC_A, 1, class1, length, 1000 + i);
    frame_t out;
    memset(&out, 0, sizeof out);
    memcpy(out.bytes, frame.bytes, 12);
    memcpy(out.bytes + 12, frame.bytes + 16, (size_t)(length - 16));
    out.length = length - 4;
    out = with_fcs(out);
    snprintf(text, sizeof text, "class 1 frame %d", i);
    tx_expect(3, &out, text);
  }
  frame_t skipped = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 1));
  check(tx(3, &skipped) != 0 && overtook(), "class 0 frame 1 cannot overtake frame 0 of its own port");
  for (int i = 0; i < 252; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, i));
    if (i == 1) continue;
    snprintf(text, sizeof text, "class 0 frame %d", i);
    tx_expect(3, &frame, text);
  }
  check_value(lq_ref_pending(3), 0, "drained");
  lq_ref_time(now + 1000000);
  check_reg(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 0, "shared pool empty");
  check_reg(rmon_reg(3, LQ_RMON_TX_FRAMES), 256, "tx frames");
  check_clean("reserve/threshold");
}

static void case_descriptors(void) {
  start();
  vlan_write(1, 0x00F, 0x00F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFE00);

  /* port 3 keeps 1,024 - 1,000 = 24 unreserved descriptors, 1,000 for class 7 */
  reg_write(LQ_UNIT_BUF + LQ_BUF_RES_DESC(31), 1000);
  wait_us(1);
  for (int i = 0; i < 26; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, 60, i));
    rx(0, &frame, 0);
  }
  check_reg(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 24, "24 descriptors for class 0");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 1), 2, "two refused for descriptors");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_DESC), 2, "two DESC drops");

  /* class 7 still has its own reserved descriptors */
  int pcp7[2] = {0x8100, 7 << 13 | 1};
  frame_t urgent = with_fcs(make(MAC_B, MAC_A, 1, pcp7, 60, 99));
  rx(0, &urgent, 0);
  check_value(lq_ref_pending(3), 1, "class 7 admitted from its reserve, gate open");
  frame_t urgent_out;
  memset(&urgent_out, 0, sizeof urgent_out);
  memcpy(urgent_out.bytes, urgent.bytes, 12);
  memcpy(urgent_out.bytes + 12, urgent.bytes + 16, 60 - 16);
  urgent_out.length = 60;
  urgent_out = with_fcs(urgent_out);
  tx_expect(3, &urgent_out, "class 7 frame");
  check_clean("descriptors");
}

static void case_threshold_boundary(void) {
  start();
  vlan_write(1, 0x00F, 0x00F);
  reg_write(LQ_UNIT_MAC + LQ_MAC_PORT(0) + LQ_MAC_MAXLEN, 2047);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0x0000);
  wait_us(1);

  /* 16-chunk frames, k = 0, S = 16,096: the 504th finds o = 8,048 = S - U */
  for (int i = 0; i < 504; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, 512, i));
    rx(0, &frame, 0);
  }
  check_reg(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 503, "503 admitted below T");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 0), 1, "o equal to T is refused");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_THRESH), 1, "THRESH drop at the boundary");
  check_clean("threshold boundary");

  /* same start, but frame 504 (port 1) starts 4.5 us before frame 503
   * (port 0) and ends after it. Its 16 chunks may all be charged when frame
   * 503 is decided, so that one may be refused, while frame 504 was decided
   * before frame 503 began and is admitted. */
  start();
  vlan_write(1, 0x00F, 0x00F);
  reg_write(LQ_UNIT_MAC + LQ_MAC_PORT(0) + LQ_MAC_MAXLEN, 2047);
  reg_write(LQ_UNIT_MAC + LQ_MAC_PORT(1) + LQ_MAC_MAXLEN, 2047);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0x0000);
  wait_us(1);
  for (int i = 0; i < 502; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, 512, i));
    rx(0, &frame, 0);
  }
  frame_t first = with_fcs(make(MAC_B, MAC_A, 0, NULL, 512, 1500));
  frame_t second = with_fcs(make(MAC_B, MAC_C, 0, NULL, 512, 1501));
  int64_t base = now;
  lq_ref_rx_frame(0, (svOpenArrayHandle)first.bytes, first.length, 0, base + 4500000, base + 4500000 + 516 * 8000, 0);
  lq_ref_rx_frame(1, (svOpenArrayHandle)second.bytes, second.length, 0, base, base + 516 * 8000 + 5000000, 0);
  now = base + 516 * 8000 + 6000000;
  lq_ref_time(now);
  check_value(lq_ref_held(3), 504, "both overlapping frames may be queued");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 0), 0) && lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 0), 1),
        "overlap: zero or one refused copy");
  check(lq_ref_reg_check(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 503) && lq_ref_reg_check(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 504) &&
            !lq_ref_reg_check(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 502),
        "overlap: depth 503 or 504");
  check_clean("threshold overlap");
}

static void case_aging(void) {
  /* AGE_STEP 16: sweep period 2,048 x 16 cycles = 98.4 us */
  start();
  vlan_write(1, 0x00F, 0x00F);
  reg_write(LQ_UNIT_FWD + LQ_FWD_AGE_STEP, 16);
  wait_us(1);
  frame_t from_a = with_fcs(make(MAC_B, MAC_A, 0, NULL, 60, 1));
  rx(0, &from_a, 0);
  tx_expect(1, &from_a, "flood");
  tx_expect(2, &from_a, "flood");
  tx_expect(3, &from_a, "flood");

  wait_us(50);
  frame_t to_a = with_fcs(make(MAC_A, MAC_B, 0, NULL, 60, 2));
  rx(2, &to_a, 0);
  check_value(lq_ref_pending(0), 1, "within one period: unicast");
  check_value(lq_ref_pending(1) + lq_ref_pending(3), 0, "within one period: no flood");
  tx_expect(0, &to_a, "unicast");

  /* A learned at 0, B at 52 us; 2 x 98.4 us plus the learn and sweep slack is under 199 us */
  wait_us(100);
  check(lq_ref_reg_check(LQ_UNIT_FWD + LQ_FWD_AGED, 0) && lq_ref_reg_check(LQ_UNIT_FWD + LQ_FWD_AGED, 1),
        "A between one and two periods: either count");
  wait_us(50);
  check(!lq_ref_reg_check(LQ_UNIT_FWD + LQ_FWD_AGED, 0), "A gone after two periods");
  check(lq_ref_reg_check(LQ_UNIT_FWD + LQ_FWD_AGED, 1) && lq_ref_reg_check(LQ_UNIT_FWD + LQ_FWD_AGED, 2),
        "B may be gone");
  check(lq_ref_reg_check(LQ_UNIT_FWD + LQ_FWD_ENTRIES, 0) && lq_ref_reg_check(LQ_UNIT_FWD + LQ_FWD_ENTRIES, 1) &&
            !lq_ref_reg_check(LQ_UNIT_FWD + LQ_FWD_ENTRIES, 2),
        "zero or one entry");
  frame_t to_a_again = with_fcs(make(MAC_A, MAC_C, 0, NULL, 60, 3));
  rx(3, &to_a_again, 0);
  check_value(lq_ref_pending(0) + lq_ref_pending(1) + lq_ref_pending(2), 3, "A unknown again: flood");
  wait_us(300);
  check_reg(LQ_UNIT_FWD + LQ_FWD_ENTRIES, 0, "all aged");
  check_reg(LQ_UNIT_FWD + LQ_FWD_AGED, 3, "three aged");
  check_clean("aging");
}

static uint32_t filter_count(int filter, int which) {
  reg_write(LQ_UNIT_PSFP + LQ_FLT_CNT_ADDR, (uint32_t)filter | (uint32_t)which << 8);
  return (uint32_t)lq_ref_reg_expect(LQ_UNIT_PSFP + LQ_FLT_CNT_DATA);
}

static void case_stream_filter(void) {
  start();
  vlan_write(1, 0x00F, 0x00F);
  mac_insert(MAC_B, 1, 0x2000 | 3);

  /* destination B in VID 1 is stream 5, source C in VID 1 is stream 6 */
  reg_write(LQ_UNIT_PARSE + LQ_STR_KEY0, (uint32_t)MAC_B);
  reg_write(LQ_UNIT_PARSE + LQ_STR_KEY1, (uint32_t)(MAC_B >> 32) | 1u << 16);
  reg_write(LQ_UNIT_PARSE + LQ_STR_DATA, 5);
  reg_write(LQ_UNIT_PARSE + LQ_STR_CMD, LQ_TBL_OP_INSERT);
  int set = lq_ref_str_hash(MAC_B, 1, 0);
  check(lq_ref_reg_check(LQ_UNIT_PARSE + LQ_STR_STATUS, (int)(2u | (uint32_t)(set * 4) << 16)), "stream insert");
  reg_write(LQ_UNIT_PARSE + LQ_STR_KEY0, (uint32_t)MAC_C);
  reg_write(LQ_UNIT_PARSE + LQ_STR_KEY1, (uint32_t)(MAC_C >> 32) | 1u << 16 | 1u << 28);
  reg_write(LQ_UNIT_PARSE + LQ_STR_DATA, 6);
  reg_write(LQ_UNIT_PARSE + LQ_STR_CMD, LQ_TBL_OP_INSERT);

  /* hand fold of the stream key: MAC B bytes 02 00 00 00 0B 0B, VID 1 at bit 48 */
  check_value(lq_ref_str_hash(MAC_B, 1, 0), 0x02 ^ 0x0B ^ 0x0B ^ 0x01, "stream hash of B");
  check_value(lq_ref_str_hash(MAC_C, 1, 1), 0x02 ^ 0x0C ^ 0x0C ^ 0x01 ^ 0x10, "stream hash of C as source");

  /* filter 5: maximum SDU 100, block on oversize; filter 6: SDU 200 */
  reg_write(LQ_UNIT_PSFP + LQ_FLT_ADDR, 5);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_DATA0, 100);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_DATA1, 1u << 9);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_CMD, 1);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_ADDR, 6);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_DATA0, 200);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_DATA1, 0);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_CMD, 1);
  wait_us(1);

  frame_t fits = with_fcs(make(MAC_B, MAC_A, 0, NULL, 100, 1));
  rx(0, &fits, 0);
  tx_expect(3, &fits, "stored length 100 passes SDU 100");
  frame_t over = with_fcs(make(MAC_B, MAC_A, 0, NULL, 101, 2));
  rx(0, &over, 0);
  rx(0, &fits, 0);
  check_value(lq_ref_pending(3), 0, "oversize dropped, then the stream is blocked");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_SDU), 2, "two SDU drops");
  check_value(filter_count(5, LQ_FLT_CNT_MATCH), 3, "filter 5 matched");
  check_value(filter_count(5, LQ_FLT_CNT_PASS), 1, "filter 5 passed");
  check_value(filter_count(5, LQ_FLT_CNT_SDU), 2, "filter 5 SDU drops");
  reg_write(LQ_UNIT_PSFP + LQ_FLT_ADDR, 5);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_CMD, 0);
  check_reg(LQ_UNIT_PSFP + LQ_FLT_DATA1, 1u << 9 | 1u << 10, "blocked flag set");

  /* software clears the flag; the source stream applies on a destination miss */
  reg_write(LQ_UNIT_PSFP + LQ_FLT_DATA1, 1u << 9);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_CMD, 1);
  rx(0, &fits, 0);
  tx_expect(3, &fits, "stream unblocked");
  frame_t from_c = with_fcs(make(MAC_A, MAC_C, 0, NULL, 150, 3));
  rx(2, &from_c, 0);
  check_value(filter_count(6, LQ_FLT_CNT_PASS), 1, "source stream identified and passed");
  check_value(filter_count(5, LQ_FLT_CNT_MATCH), 4, "destination stream not hit by C");
  check_clean("stream filter");
}

/* ============================================================================
 * Flow meters
 * ============================================================================
 * Values worked out from the derived-value table and the colour rules, with
 * times in u = 2^-16 ns.
 */
static void case_meter_arithmetic(void) {
  int64_t tat_c = -((int64_t)1 << 60), tat_e = -((int64_t)1 << 60);
  int     marked = 0;
  int     colour;

  check_value(lq_ref_meter_increment(1000), 524288000, "I at 1 Mbit/s, 8 us a byte");
  check_value(lq_ref_meter_increment(1), 4096000000LL, "I at 1 kbit/s, taken as 128");
  check_value(lq_ref_meter_increment(127), 4096000000LL, "I at 127 kbit/s, taken as 128");
  check_value(lq_ref_meter_increment(0xFFFFFF), 31250, "I at the largest rate");
  check_value(lq_ref_meter_increment(0), 0, "I of a zero rate");
  check_value(lq_ref_meter_increment(3), 4096000000LL, "rate 3 taken as 128");
  check_value(lq_ref_meter_increment(1000001), 524287, "I rounded down");
  check_value(lq_ref_meter_tolerance(0xFFFFFF, 1), ((int64_t)1 << 46) - 1, "tolerance capped");
  check_value(lq_ref_meter_tolerance(1500, 1000000), 1500LL * 524288, "tolerance of 1,500 bytes at 1 Gbit/s");
  check_value(lq_ref_meter_ratio(1000000, 250000), 262144, "P of 4.0");
  check_value(lq_ref_meter_ratio(1, 0xFFFFFF), 0, "P rounded down to 0");
  check_value(lq_ref_meter_ratio(0xFFFFFF, 1), 0xFFFFFFFFLL, "P capped");
  check_value(lq_ref_meter_ratio(0, 1000), 0, "P with a zero rate");

  /* 1 Gbit/s committed (8 ns a byte), CBS 200; 0.5 Gbit/s excess, EBS 100 */
  colour = lq_ref_meter_update(1000000, 200, 500000, 100, 1, 100, 0, 0, &tat_c, &tat_e, &marked);
  check_value(colour, 0, "first frame green");
  check_value(tat_c, 52428800, "TATc after 100 bytes");
  colour = lq_ref_meter_update(1000000, 200, 500000, 100, 1, 100, 0, 0, &tat_c, &tat_e, &marked);
  check_value(colour, 0, "second frame green at D + L x I = T");
  colour = lq_ref_meter_update(1000000, 200, 500000, 100, 1, 100, 0, 0, &tat_c, &tat_e, &marked);
  check_value(colour, 1, "third frame yellow");
  check_value(tat_e, 104857600, "TATe after 100 bytes");
  check_value(tat_c, 104857600, "TATc kept");
  colour = lq_ref_meter_update(1000000, 200, 500000, 100, 1, 1, 0, 0, &tat_c, &tat_e, &marked);
  check_value(colour, 2, "one byte more is red");
  colour = lq_ref_meter_update(1000000, 200, 500000, 100, 1 | 2, 100, 1, 52428800, &tat_c, &tat_e, &marked);
  check_value(colour, 2, "colour aware, DEI set: the excess bucket is not ready");
  colour = lq_ref_meter_update(1000000, 200, 500000, 100, 1, 100, 0, 52428800, &tat_c, &tat_e, &marked);
  check_value(colour, 0, "800 ns later green again");
  check_value(tat_c, 157286400, "TATc from X, not t");

  /* mark all red: one red frame marks the meter */
  tat_c = tat_e = -((int64_t)1 << 60);
  colour = lq_ref_meter_update(1000, 0, 1000, 50, 1 | 16, 100, 0, 0, &tat_c, &tat_e, &marked);
  check_value(colour, 2, "CBS 0 and too small an EBS: red");
  check_value(marked, 1, "marked");
  colour = lq_ref_meter_update(1000, 0, 1000, 50, 1 | 16, 10, 0, 0, &tat_c, &tat_e, &marked);
  check_value(colour, 2, "a frame that would be yellow is red once marked");

  /* coupling: P = 2.0; 1 Gbit/s, CBS 100; 0.5 Gbit/s, EBS 100 */
  tat_c = tat_e = -((int64_t)1 << 60);
  marked = 0;
  colour = lq_ref_meter_update(1000000, 100, 500000, 100, 1 | 4, 100, 0, 0, &tat_c, &tat_e, &marked);
  check_value(colour, 0, "coupled: green");
  check_value(tat_e, 0, "coupled: a full committed bucket writes the excess TAT to t");
  colour = lq_ref_meter_update(1000000, 100, 500000, 100, 1 | 4, 100, 0, 0, &tat_c, &tat_e, &marked);
  check_value(colour, 1, "coupled: yellow");
  check_value(tat_e, 104857600, "coupled: TATe");
  check_value(tat_c, 52428800, "coupled: TATc written as t + Dc");
  colour = lq_ref_meter_update(1000000, 100, 500000, 100, 1 | 4, 100, 0, 0, &tat_c, &tat_e, &marked);
  check_value(colour, 2, "coupled: red");
  colour = lq_ref_meter_update(1000000, 100, 500000, 100, 1 | 4, 100, 0, 65536000, &tat_c, &tat_e, &marked);
  check_value(colour, 0, "coupled: green 1 us later");
  check_value(tat_e, 78643200, "coupled: 200 ns of overflow credit 400 ns of excess");
  check_value(tat_c, 117964800, "coupled: TATc");
  colour = lq_ref_meter_update(1000000, 100, 500000, 100, 1 | 4, 50, 0, 65536000, &tat_c, &tat_e, &marked);
  check_value(colour, 1, "coupled: yellow on the credited bucket");
  check_value(tat_e, 131072000, "coupled: TATe after the credit");
}

/* Four frames of one stream through a meter of 1 Mbit/s: green, green at the
 * limit, yellow and red, with the yellow one drop eligible in its tag. */
static void case_meter_frames(void) {
  start();
  vlan_write(1, 0x00F, 0x007);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_PARSE + LQ_STR_KEY0, (uint32_t)MAC_B);
  reg_write(LQ_UNIT_PARSE + LQ_STR_KEY1, (uint32_t)(MAC_B >> 32) | 1u << 16);
  reg_write(LQ_UNIT_PARSE + LQ_STR_DATA, 5);
  reg_write(LQ_UNIT_PARSE + LQ_STR_CMD, LQ_TBL_OP_INSERT);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_ADDR, 5);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_DATA0, 1u << 16 | 3u << 24);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_DATA1, 0);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_CMD, 1);
  reg_write(LQ_UNIT_PSFP + LQ_MTR_ADDR, 3);
  reg_write(LQ_UNIT_PSFP + LQ_MTR_CIR, 1000);
  reg_write(LQ_UNIT_PSFP + LQ_MTR_CBS, 200);
  reg_write(LQ_UNIT_PSFP + LQ_MTR_EIR, 1000);
  reg_write(LQ_UNIT_PSFP + LQ_MTR_EBS, 100);
  reg_write(LQ_UNIT_PSFP + LQ_MTR_CFG, 1);
  reg_write(LQ_UNIT_PSFP + LQ_MTR_CMD, 1);
  wait_us(1);

  int     green_tag[2] = {0x8100, 0x0001};
  int     yellow_tag[2] = {0x8100, 0x1001};
  frame_t sent[4];
  for (int i = 0; i < 4; i++) {
    sent[i] = with_fcs(make(MAC_B, MAC_A, 0, NULL, 100, 10 + i));
    rx(0, &sent[i], 0);
  }
  wait_us(2);
  check_value(lq_ref_pending(3), 3, "three frames pass, one red");
  frame_t out0 = with_fcs(make(MAC_B, MAC_A, 1, green_tag, 104, 10));
  frame_t out1 = with_fcs(make(MAC_B, MAC_A, 1, green_tag, 104, 11));
  frame_t out2 = with_fcs(make(MAC_B, MAC_A, 1, yellow_tag, 104, 12));
  tx_expect(3, &out0, "green frame, DEI clear");
  tx_expect(3, &out1, "green frame at the limit");
  tx_expect(3, &out2, "yellow frame, DEI set in the inserted tag");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_METER), 1, "one METER drop");
  check_value(filter_count(5, LQ_FLT_CNT_MATCH), 4, "filter matched");
  check_value(filter_count(5, LQ_FLT_CNT_PASS), 3, "filter passed");
  check_value(filter_count(5, LQ_FLT_CNT_METER), 1, "filter meter drops");
  reg_write(LQ_UNIT_PSFP + LQ_MTR_CNT_ADDR, 3);
  check_reg(LQ_UNIT_PSFP + LQ_MTR_CNT_DATA, 2, "green count");
  reg_write(LQ_UNIT_PSFP + LQ_MTR_CNT_ADDR, 3 | 1u << 8);
  check_reg(LQ_UNIT_PSFP + LQ_MTR_CNT_DATA, 1, "yellow count");
  reg_write(LQ_UNIT_PSFP + LQ_MTR_CNT_ADDR, 3 | 2u << 8);
  check_reg(LQ_UNIT_PSFP + LQ_MTR_CNT_DATA, 1, "red count");
  check_clean("meter frames");
}

static void case_order_and_residence(void) {
  start();
  vlan_write(1, 0x00F, 0x00F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  wait_us(1);

  /* two ports ending 30 ns apart: either order */
  frame_t x = with_fcs(make(MAC_B, MAC_A, 0, NULL, 60, 1));
  frame_t y = with_fcs(make(MAC_B, MAC_C, 0, NULL, 60, 2));
  int64_t base = now;
  lq_ref_rx_frame(0, (svOpenArrayHandle)x.bytes, x.length, 0, base, base + 512000, 0);
  lq_ref_rx_frame(1, (svOpenArrayHandle)y.bytes, y.length, 0, base + 30000, base + 542000, 0);
  now = base + 600000;
  tx_expect(3, &y, "later frame of another port first");
  tx_expect(3, &x, "then the earlier one");

  /* same two ports 1 us apart: strict */
  base = now + 1000000;
  lq_ref_rx_frame(0, (svOpenArrayHandle)x.bytes, x.length, 0, base, base + 512000, 0);
  lq_ref_rx_frame(1, (svOpenArrayHandle)y.bytes, y.length, 0, base + 1000000, base + 1512000, 0);
  now = base + 1600000;
  check(tx(3, &y) != 0 && overtook(), "frames 1 us apart keep their order");
  tx_expect(3, &x, "overtaken frame, late");
  check(tx(3, &y) != 0, "the overtaking frame is taken once");

  /* last bytes 25 core cycles apart: strict */
  base = now + 1000000;
  lq_ref_rx_frame(0, (svOpenArrayHandle)x.bytes, x.length, 0, base, base + 512000, 0);
  lq_ref_rx_frame(1, (svOpenArrayHandle)y.bytes, y.length, 0, base + 75075, base + 587075, 0);
  now = base + 700000;
  check(tx(3, &y) != 0 && overtook(), "frames 25 cycles apart keep their order");
  tx_expect(3, &x, "first of 25 cycles");

  /* 24.9 cycles apart: either order */
  base = now + 1000000;
  lq_ref_rx_frame(0, (svOpenArrayHandle)x.bytes, x.length, 0, base, base + 512000, 0);
  lq_ref_rx_frame(1, (svOpenArrayHandle)y.bytes, y.length, 0, base + 74775, base + 586775, 0);
  now = base + 700000;
  tx_expect(3, &y, "later of 24.9 cycles first");
  tx_expect(3, &x, "then the earlier one");

  /* back-to-back 64-byte frames of one 10G port end 67.2 ns apart: strict */
  vlan_write(1, 0x10F, 0x10F);
  wait_us(1);
  base = now;
  lq_ref_rx_frame(8, (svOpenArrayHandle)x.bytes, x.length, 0, base, base + 51200, 0);
  lq_ref_rx_frame(8, (svOpenArrayHandle)y.bytes, y.length, 0, base + 67200, base + 118400, 0);
  now = base + 600000;
  check(tx(3, &y) != 0 && overtook(), "one port's frames never swap");
  tx_expect(3, &x, "overtaken 10G frame, late");
  vlan_write(1, 0x00F, 0x00F);

  /* residence bound of 10 x 64 ns on class 0 of port 3, gate closed */
  reg_write(LQ_UNIT_OQ + LQ_OQ_BOUND(24), 10);
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFE00);
  wait_us(5);
  rx(0, &x, 0);
  check_value(lq_ref_held(3), 1, "held");
  wait_us(5);
  check_reg(LQ_UNIT_OQ + LQ_OQ_RES_DROPS(24), 1, "removed past bound and grace");
  check_value(lq_ref_held(3), 0, "queue empty");
  check_value(lq_ref_drops(LQ_REASON_RESIDENCE), 1, "residence tally");

  /* gate open: sent 200 ns after the bound is still fine, and settles the count */
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFF00);
  wait_us(5);
  rx(1, &y, 0);
  int64_t arrival = now - 20 * 8000 - (int64_t)y.length * 8000;
  lq_ref_time(arrival + 640000 + 200000);
  check(lq_ref_reg_check(LQ_UNIT_OQ + LQ_OQ_RES_DROPS(24), 1) && lq_ref_reg_check(LQ_UNIT_OQ + LQ_OQ_RES_DROPS(24), 2),
        "inside the tolerance either count is accepted");
  now = arrival + 640000 + 200000;
  tx_expect(3, &y, "sent inside the tolerance");
  check_reg(LQ_UNIT_OQ + LQ_OQ_RES_DROPS(24), 1, "count settled by the send");
  check_clean("order/residence");
}

static void case_host_port(void) {
  start();
  vlan_write(1, 0x40F, 0x40F);

  /* flood reaches the host without FCS, with its tuser */
  frame_t frame = with_fcs(make(0xFFFFFFFFFFFFull, MAC_A, 0, NULL, 60, 1));
  rx(0, &frame, 0);
  frame_t host = make(0xFFFFFFFFFFFFull, MAC_A, 0, NULL, 60, 1);
  check_value(lq_ref_tx_bytes(10, host.bytes, host.length, now, (int64_t)0 << 32), 0, "host copy with port 0, class 0");
  check_value(lq_ref_pending(1) + lq_ref_pending(2) + lq_ref_pending(3), 3, "broadcast to the other members");
  check_reg(rmon_reg(0, LQ_RMON_RX_BCAST), 1, "broadcast counted");

  /* double-tagged PTP frame: EtherType after the inner tag, flagged on tuser */
  int stag_ctag[4] = {0x88A8, 1, 0x8100, 9};
  frame_t ptp = make(0xFFFFFFFFFFFFull, MAC_C, 2, stag_ctag, 70, 4);
  ptp.bytes[20] = 0x88;
  ptp.bytes[21] = 0xF7;
  frame_t ptp_wire = with_fcs(ptp);
  wait_us(5);
  rx(1, &ptp_wire, 0);
  rx(1, &ptp_wire, 0);
  frame_t ptp_host;
  memset(&ptp_host, 0, sizeof ptp_host);
  memcpy(ptp_host.bytes, ptp.bytes, 12);
  memcpy(ptp_host.bytes + 12, ptp.bytes + 16, 70 - 16);
  ptp_host.length = 66;
  check(lq_ref_tx_bytes(10, ptp_host.bytes, ptp_host.length, now, (int64_t)1 << 32) != 0,
        "PTP flag missing on tuser is refused");
  check_value(lq_ref_tx_bytes(10, ptp_host.bytes, ptp_host.length, now, (int64_t)1 << 32 | (int64_t)1 << 39), 0,
              "PTP frame to the host, outer tag removed, PTP flag set");

  /* direct host frame to port 5, class 6, not a VLAN member */
  frame_t direct = make(MAC_C, MAC_B, 0, NULL, 64, 2);
  int     tuser = 1 << 15 | 6 << 10 | 1 << 5;
  lq_ref_rx_frame(10, (svOpenArrayHandle)direct.bytes, direct.length, 0, now, now + 30000, tuser);
  check_value(lq_ref_pending(5), 1, "direct frame to port 5");
  frame_t direct_out;
  memset(&direct_out, 0, sizeof direct_out);
  memcpy(direct_out.bytes, direct.bytes, 12);
  direct_out.bytes[12] = 0x81;
  direct_out.bytes[13] = 0x00;
  direct_out.bytes[14] = 0x00;
  direct_out.bytes[15] = 0x01;
  memcpy(direct_out.bytes + 16, direct.bytes + 12, 64 - 12);
  direct_out.length = 68;
  direct_out = with_fcs(direct_out);
  now += 100000;
  tx_expect(5, &direct_out, "direct frame tagged for a port outside the untagged set");

  /* short host frame is a runt */
  frame_t tiny = make(MAC_C, MAC_B, 0, NULL, 59, 3);
  lq_ref_rx_frame(10, (svOpenArrayHandle)tiny.bytes, tiny.length, 0, now, now + 30000, 0);
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(10, LQ_REASON_RUNT), 1, "host runt");
  check_clean("host port");
}

/* Frames to the host while its transmit is disabled are discarded and each
 * counted once in LQ_EGR_ABORTS of port 10. Frames after the enable leave,
 * and a frame queued before a clear may be discarded. */
static void case_host_transmit_off(void) {
  uint32_t aborts = LQ_UNIT_EGR + LQ_EGR_PORT(10) + LQ_EGR_ABORTS;
  start();
  vlan_write(1, 0x401, 0x401);
  mac_insert(MAC_C, 1, 0x2000 | 10);
  reg_write(LQ_HOST_CTRL, 1);
  wait_us(2);
  for (int i = 0; i < 2; i++) {
    frame_t frame = with_fcs(make(MAC_C, MAC_A, 0, NULL, 80 + i, 40 + i));
    rx(0, &frame, 0);
  }
  check_value(lq_ref_pending(10), 0, "nothing owed to the host while disabled");
  check(lq_ref_reg_check((int)aborts, 0) && lq_ref_reg_check((int)aborts, 2), "discards not yet sure");
  wait_us(5);
  check_reg(aborts, 2, "both discards counted");
  check_reg(LQ_UNIT_OQ + LQ_OQ_DEPTH(80), 0, "host queue empty");

  reg_write(LQ_HOST_CTRL, 3);
  frame_t later = make(MAC_C, MAC_A, 0, NULL, 90, 42);
  frame_t later_wire = with_fcs(later);
  rx(0, &later_wire, 0);
  check_value(lq_ref_pending(10), 1, "owed once enabled");
  check_value(lq_ref_tx_bytes(10, later.bytes, later.length, now, 0), 0, "frame after the enable leaves");

  frame_t queued = make(MAC_C, MAC_A, 0, NULL, 100, 43);
  frame_t queued_wire = with_fcs(queued);
  rx(0, &queued_wire, 0);
  reg_write(LQ_HOST_CTRL, 1);
  check_value(lq_ref_pending(10), 0, "a frame queued before the clear is free");
  check(lq_ref_reg_check((int)aborts, 2) && lq_ref_reg_check((int)aborts, 3), "and may be counted");
  wait_us(10);
  lq_ref_buffer_idle();
  check_reg(aborts, 3, "idle: it was discarded");
  check_clean("host transmit disabled");
}

static void case_registers(void) {
  start();
  check_reg(LQ_ID, LQ_ID_VALUE, "ID");
  check_reg(LQ_CAPABILITY, 0x3 | 11 << 8 | 8 << 16, "capability");
  check_reg(LQ_UNIT_MAC + LQ_MAC_PORT(4) + LQ_MAC_MAXLEN, 1522, "MAXLEN reset");
  check_reg(LQ_UNIT_PARSE + LQ_PARSE_PORT(2) + LQ_PARSE_PCP_MAP, 0xFAC688, "PCP map reset");
  reg_write(LQ_SCRATCH, 0xDEADBEEF);
  check_reg(LQ_SCRATCH, 0xDEADBEEF, "scratch");
  reg_write(LQ_UNIT_FWD + LQ_FWD_PORT(4), 0xFFFFFFFF);
  check_reg(LQ_UNIT_FWD + LQ_FWD_PORT(4), 0x7, "reserved bits read 0");
  check_value(lq_ref_reg_known(LQ_UNIT_PSFP + LQ_MTR_CIR), 1, "meter registers predicted");
  check_reg(LQ_UNIT_PSFP + LQ_SG_CTRL, 0x2, "stream gate control reset");
  check_value(lq_ref_reg_known(LQ_UNIT_TSEL + LQ_TSEL_CTRL), 0, "shaper not predicted");
  check_value(lq_ref_reg_known(LQ_UNIT_TIME + LQ_TIME_CAP_NS), 0, "time base not predicted");
  lq_ref_init(0, 0);
  check_value(lq_ref_reg_known(LQ_UNIT_PSFP + LQ_FLT_ADDR), 0, "reduced build: no filter registers");
  check_reg(LQ_CAPABILITY, 11 << 8 | 8 << 16, "reduced capability");
}

/* A transmit reset cuts one frame and may lose the frames behind it whole. */
static void case_transmit_reset(void) {
  int cut, lost_sure, lost_free;
  start();
  vlan_write(1, 0x00F, 0x00F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  wait_us(1);

  /* first reset: x cut, y lost, z sent after the release */
  frame_t x = with_fcs(make(MAC_B, MAC_A, 0, NULL, 200, 31));
  frame_t y = with_fcs(make(MAC_B, MAC_A, 0, NULL, 200, 32));
  frame_t z = with_fcs(make(MAC_B, MAC_A, 0, NULL, 200, 33));
  rx(0, &x, 0);
  rx(0, &y, 0);
  check(lq_ref_tx_abort(3, (svOpenArrayHandle)x.bytes, 60) == 0, "cut frame matches");
  lq_ref_tx_hold(3, 1);
  check_value(lq_ref_pending(3), 0, "a frame behind the cut one may be lost");
  rx(0, &z, 0);
  check_value(lq_ref_pending(3), 0, "held port owes nothing");
  wait_us(3);
  lq_ref_tx_hold(3, 0);
  check_value(lq_ref_pending(3), 1, "a frame committed during the reset must leave");
  tx_expect(3, &z, "frame after the release");
  lq_ref_tx_losses(3, &cut, &lost_sure, &lost_free);
  check_value(cut, 1, "one frame cut");
  check_value(lost_sure, 1, "overtaken frame lost");
  check_value(lost_free, 0, "nothing left undecided");
  check(lq_ref_reg_check(LQ_UNIT_MAC + LQ_MAC_PORT(3) + LQ_MAC_RMON + 4 * LQ_RMON_TX_ABORT, 1) &&
            lq_ref_reg_check(LQ_UNIT_MAC + LQ_MAC_PORT(3) + LQ_MAC_RMON + 4 * LQ_RMON_TX_ABORT, 2) &&
            !lq_ref_reg_check(LQ_UNIT_MAC + LQ_MAC_PORT(3) + LQ_MAC_RMON + 4 * LQ_RMON_TX_ABORT, 3),
        "TX_ABORT 1 or 2 after one cut and one lost frame");
  check(lq_ref_reg_check(LQ_UNIT_EGR + LQ_EGR_PORT(3) + LQ_EGR_ABORTS, 2) &&
            !lq_ref_reg_check(LQ_UNIT_EGR + LQ_EGR_PORT(3) + LQ_EGR_ABORTS, 0),
        "LQ_EGR_ABORTS 1 or 2 after one cut and one lost frame");
  check_reg(LQ_UNIT_MAC + LQ_MAC_PORT(3) + LQ_MAC_RMON + 4 * LQ_RMON_TX_FRAMES, 1, "one frame sent");

  /* second reset: the frame behind the cut one survives and leaves */
  rx(0, &x, 0);
  rx(0, &y, 0);
  check(lq_ref_tx_abort(3, (svOpenArrayHandle)x.bytes, 90) == 0, "second cut frame matches");
  lq_ref_tx_hold(3, 1);
  wait_us(3);
  lq_ref_tx_hold(3, 0);
  tx_expect(3, &y, "frame behind the cut one not lost");
  lq_ref_tx_losses(3, &cut, &lost_sure, &lost_free);
  check_value(cut, 2, "two frames cut");
  check_value(lost_sure, 1, "still one lost");
  check(lq_ref_reg_check(LQ_UNIT_MAC + LQ_MAC_PORT(3) + LQ_MAC_RMON + 4 * LQ_RMON_TX_ABORT, 3) &&
            !lq_ref_reg_check(LQ_UNIT_MAC + LQ_MAC_PORT(3) + LQ_MAC_RMON + 4 * LQ_RMON_TX_ABORT, 4),
        "TX_ABORT at most 3 after the second reset");
  check_reg(LQ_UNIT_MAC + LQ_MAC_PORT(3) + LQ_MAC_RMON + 4 * LQ_RMON_TX_FRAMES, 2, "two frames sent");
  check_clean("transmit reset");
}

/* ============================================================================
 * Main
 * ============================================================================
 */
static void case_queue_sdu(void) {
  start();
  vlan_write(100, 0x007, 0x002);
  reg_write(LQ_UNIT_BUF + LQ_BUF_MAX_SDU(1 * 8 + 0), 96);
  reg_write(LQ_UNIT_BUF + LQ_BUF_MAX_SDU(2 * 8 + 0), 99);
  int one_tag[2] = {0x8100, 100};

  /* port 1 removes the tag (egress length 96, at its limit), port 2 keeps it (100, over) */
  frame_t at_limit = with_fcs(make(MAC_B, MAC_A, 1, one_tag, 100, 1));
  rx(0, &at_limit, 0);
  check_value(lq_ref_pending(1), 1, "egress length equal to the limit is queued");
  check_value(lq_ref_pending(2), 0, "egress length over the limit is refused");
  frame_t removed;
  memset(&removed, 0, sizeof removed);
  memcpy(removed.bytes, at_limit.bytes, 12);
  memcpy(removed.bytes + 12, at_limit.bytes + 16, 100 - 16);
  removed.length = 96;
  removed = with_fcs(removed);
  tx_expect(1, &removed, "copy within its limit");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(2, 3), 1, "one copy refused on port 2");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(1, 3), 0, "none refused on port 1");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_QUEUE_SDU), 0, "frame kept by one copy");

  /* one byte longer: both copies over, the frame counts once */
  wait_us(10);
  frame_t over = with_fcs(make(MAC_B, MAC_A, 1, one_tag, 101, 2));
  rx(0, &over, 0);
  check_value(lq_ref_pending(1) + lq_ref_pending(2), 0, "both copies refused");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(1, 3), 1, "port 1 copy refused");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(2, 3), 2, "port 2 copy refused again");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_QUEUE_SDU), 1, "frame with no copy left");
  check_value(lq_ref_drops(LQ_REASON_QUEUE_SDU), 1, "drop tally of QUEUE_SDU");

  /* another class has no limit */
  wait_us(10);
  int pcp_tag[2] = {0x8100, 3 << 13 | 100};
  frame_t other_class = with_fcs(make(MAC_B, MAC_A, 1, pcp_tag, 400, 3));
  rx(0, &other_class, 0);
  check_value(lq_ref_pending(1) + lq_ref_pending(2), 2, "class 3 has no limit");
  check_clean("queue maximum SDU");
}

/* A copy that might have been refused or lost to partial packet discard is
 * skipped at transmit. The pins cannot tell the two apart. */
static void case_refused_or_discarded(void) {
  const int stored = 1504; /* 47 chunks */
  const uint64_t MAC_D = 0x020000000D0Dull;

  start();
  vlan_write(1, 0x00F, 0x00F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(72), 14000);
  reg_write(LQ_UNIT_BUF + LQ_BUF_DT_SHIFT, 7);
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFE00);
  wait_us(1);

  /* S = 2,096 and 43 frames hold 2,021 */
  for (int i = 0; i < 43; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, i));
    rx(0, &frame, 0);
  }

  /* three overlapping frames: the second and third start 10 us before the
   * first and end after it, so the first's decision meets both charging
   * (2,021 + 94 >= S), and 2,021 + 47 fits */
  frame_t first  = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 100));
  frame_t second = with_fcs(make(MAC_B, MAC_C, 0, NULL, stored, 101));
  frame_t third  = with_fcs(make(MAC_B, MAC_D, 0, NULL, stored, 102));
  int64_t base   = now;
  int64_t span   = (int64_t)first.length * 8000;
  lq_ref_rx_frame(0, (svOpenArrayHandle)first.bytes, first.length, 0, base, base + span, 0);
  lq_ref_rx_frame(1, (svOpenArrayHandle)second.bytes, second.length, 0, base - 10000000, base + span + 400000, 0);
  lq_ref_rx_frame(2, (svOpenArrayHandle)third.bytes, third.length, 0, base - 10000000, base + span + 800000, 0);
  now = base + span + 3000000;
  lq_ref_time(now);

  /* the first one is skipped by the second */
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFF00);
  for (int i = 0; i < 43; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, i));
    tx_expect(3, &frame, "fill frame");
  }
  tx_expect(3, &second, "second overlapping frame");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_THRESH), 0) &&
            lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_THRESH), 1) &&
            !lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_THRESH), 2),
        "skipped frame: zero or one THRESH drop");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_PPD), 0) &&
            lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_PPD), 1),
        "skipped frame: zero or one PPD drop");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 0), 0) &&
            lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 2), 0),
        "skipped frame: no copy drop is sure");
  tx_expect(3, &third, "third overlapping frame");
  check_value(lq_ref_pending(3), 0, "drained");
  check_clean("refused or discarded");
}

/* ============================================================================
 * Shared pool: queue order, charges of dropped frames, idle buffer
 * ============================================================================
 */
static void rx_10g(int port, const frame_t *frame) {
  int64_t sfd = now;
  int64_t end = sfd + (int64_t)frame->length * 800;
  lq_ref_time(end);
  lq_ref_rx_frame(port, (svOpenArrayHandle)frame->bytes, frame->length, 0, sfd, end, 0);
  now = end + 20 * 800;
  lq_ref_time(now);
}

static void case_draining_order(void) {
  const int stored = 1514; /* 48 chunks */
  frame_t   frames[11];
  char      text[64];

  start();
  vlan_write(1, 0x30F, 0x30F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(72), 15000);
  wait_us(1);

  /* S = 16,384 - 288 - 15,000 = 1,096. Ten frames from the uplink fill
   * port 3 faster than it drains, all admitted with k = 0. */
  for (int i = 0; i < 10; i++) {
    frames[i] = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 100 + i));
    rx_10g(8, &frames[i]);
  }
  check(lq_ref_reg_check(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 10), "ten frames may be queued");
  check_value(lq_ref_pending(3), 10, "ten frames to send");

  /* With k = -4, T = (1,096 - U) / 16. Copies 3 to 9 cannot have left yet,
   * because copies 0 to 2 need 36.9 us of wire and a copy leaves its
   * queue at most 19.6 us before its SFD, so o >= 336 >= T: sure refusal. */
  reg_write(LQ_UNIT_BUF + LQ_BUF_DT_SHIFT, 0xC);
  frames[10] = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 110));
  rx_10g(8, &frames[10]);
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 0), 1, "refused behind a draining queue");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(8, LQ_REASON_THRESH), 1, "THRESH drop predicted");
  check_value(lq_ref_pending(3), 10, "still ten frames to send");
  for (int i = 0; i < 10; i++) {
    snprintf(text, sizeof text, "queued frame %d", i);
    tx_expect(3, &frames[i], text);
  }
  check_value(lq_ref_pending(3), 0, "drained");
  check_clean("draining order");
}

/* A 1G queue that drains at the pins: a copy releases at most 8 chunks
 * ahead of its bytes, so its charge stays near the queue's own. */
static void case_sending_release(void) {
  const int stored = 1514; /* 48 chunks */
  frame_t   frames[11];
  char      text[64];

  start();
  vlan_write(1, 0x30F, 0x30F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(72), 15000);
  wait_us(1);
  for (int i = 0; i < 10; i++) {
    frames[i] = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 400 + i));
    rx_10g(8, &frames[i]);
  }
  for (int i = 0; i < 7; i++) {
    snprintf(text, sizeof text, "draining frame %d", i);
    tx_expect(3, &frames[i], text);
  }

  /* Copy 7 may be on the wire, copy 8 has at most 175 bytes past its SFD
   * at the decision and copy 9 none, so o >= 0 + 35 + 40 = 75. With
   * k = -4 that is at least (1,096 - 75) / 16 = 63: sure refusal. */
  reg_write(LQ_UNIT_BUF + LQ_BUF_DT_SHIFT, 0xC);
  frames[10] = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 410));
  rx_10g(8, &frames[10]);
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 0), 1, "refused behind copies being sent");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(8, LQ_REASON_THRESH), 1, "THRESH drop predicted");
  for (int i = 7; i < 10; i++) {
    snprintf(text, sizeof text, "draining frame %d", i);
    tx_expect(3, &frames[i], text);
  }
  check_value(lq_ref_pending(3), 0, "drained");
  check_clean("sending release");
}

/* The chunks of a frame dropped at commit are free 30,000 cycles after its
 * commit, unless a time step comes within 6,000 cycles before. */
static void case_dropped_release(void) {
  const int stored = 1514; /* 48 chunks */
  frame_t   held = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 500));
  frame_t   bad = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 501));

  start();
  vlan_write(1, 0x00F, 0x00F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFE00);
  wait_us(1);
  rx(0, &held, 0);
  bad.bytes[bad.length - 1] ^= 0xFF;
  rx(0, &bad, 0);
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 96), "bad frame's chunks may be in use");
  wait_us(90);
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 96), "still in use 90 us after its commit");
  wait_us(1);
  check_reg(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 48, "free 30,000 cycles after its commit");
  check(!lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 96), "no longer in use");

  /* a step just after the commit lifts the bound, and the held frame keeps
   * the buffer from going quiet */
  rx(0, &bad, 0);
  reg_write(LQ_UNIT_TIME + LQ_TIME_CMD, 2);
  wait_us(200);
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 96), "a step keeps the bad frame's chunks free");
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFF00);
  tx_expect(3, &held, "held frame");
  wait_us(30);
  check_reg(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 0, "free after a quiet spell");
  check(!lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 48), "none left after a quiet spell");
  check_clean("dropped release");
}

static void case_dropped_charge(void) {
  const int stored = 1514; /* 48 chunks */
  frame_t   filled[21];
  char      text[64];

  start();
  vlan_write(1, 0x00F, 0x00F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(72), 15000);
  reg_write(LQ_UNIT_BUF + LQ_BUF_DT_SHIFT, 7);
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFE00);
  wait_us(1);

  /* 21 held frames of 48 chunks leave 1,096 - 1,008 = 88 shared chunks */
  for (int i = 0; i < 21; i++) {
    filled[i] = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 200 + i));
    rx(0, &filled[i], 0);
  }
  check_reg(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 1008, "21 frames held");

  /* A frame with a bad FCS from port 1 is charged while it is written,
   * and a good frame from port 2 ends 2 us later. With the bad frame's
   * 48 chunks, 1,008 + 48 + 48 > 1,096, so PPD of the good one is free. */
  frame_t bad = with_fcs(make(MAC_B, MAC_C, 0, NULL, stored, 300));
  frame_t good = with_fcs(make(MAC_B, MAC_C + 1, 0, NULL, stored, 301));
  bad.bytes[bad.length - 1] ^= 0xFF;
  int64_t base = now;
  lq_ref_rx_frame(1, (svOpenArrayHandle)bad.bytes, bad.length, 0, base, base + bad.length * 8000, 0);
  lq_ref_rx_frame(2, (svOpenArrayHandle)good.bytes, good.length, 0, base + 2000000,
                  base + 2000000 + good.length * 8000, 0);
  now = base + 2000000 + (good.length + 20) * 8000;
  lq_ref_time(now);
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(1, LQ_REASON_FCS), 1, "FCS drop");
  check(lq_ref_reg_check(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 21) && lq_ref_reg_check(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 22),
        "the good frame may be lost to PPD behind the bad frame's charge");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_DROP(2, LQ_REASON_PPD), 0) &&
            lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_DROP(2, LQ_REASON_PPD), 1),
        "zero or one PPD drop");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 1104), "the bad frame's chunks may still be charged");

  /* the good frame leaves, so it was kept */
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFF00);
  for (int i = 0; i < 21; i++) {
    snprintf(text, sizeof text, "held frame %d", i);
    tx_expect(3, &filled[i], text);
  }
  tx_expect(3, &good, "good frame");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(2, LQ_REASON_PPD), 0, "no PPD once the frame was seen");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 48) == 0,
        "bad frame's chunks free 30,000 cycles after its commit");
  wait_us(1);
  lq_ref_buffer_idle();
  wait_us(1);
  check_reg(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 0, "all free once the buffer reads idle");
  check_clean("dropped charge");
}

static void case_idle_settles(void) {
  char text[64];
  start();
  vlan_write(1, 0x00F, 0x00F);
  reg_write(LQ_UNIT_MAC + LQ_MAC_PORT(0) + LQ_MAC_MAXLEN, 2047);
  reg_write(LQ_UNIT_MAC + LQ_MAC_PORT(1) + LQ_MAC_MAXLEN, 2047);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0x0000);
  wait_us(1);

  /* As in the threshold boundary case, 502 frames leave room for one
   * more. The first of two overlapping frames (port 1) is decided before
   * the second (port 0) starts, so it is admitted. The second is decided
   * 4.5 us later while the first, whose last byte comes later still, may be
   * wholly charged, so its refusal is free. */
  for (int i = 0; i < 502; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, 512, i));
    rx(0, &frame, 0);
  }
  frame_t first = with_fcs(make(MAC_B, MAC_C, 0, NULL, 512, 1500));
  frame_t second = with_fcs(make(MAC_B, MAC_A, 0, NULL, 512, 1501));
  int64_t base = now;
  lq_ref_rx_frame(1, (svOpenArrayHandle)first.bytes, first.length, 0, base, base + 516 * 8000 + 2000000, 0);
  lq_ref_rx_frame(0, (svOpenArrayHandle)second.bytes, second.length, 0, base + 4500000, base + 4500000 + 516 * 8000, 0);
  now = base + 516 * 8000 + 3000000;
  lq_ref_time(now);

  /* every frame but the second leaves, and nothing follows it */
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFF00);
  for (int i = 0; i < 502; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, 512, i));
    snprintf(text, sizeof text, "frame %d", i);
    tx_expect(3, &frame, text);
  }
  tx_expect(3, &first, "first overlapping frame");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 0), 0) && lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 0), 1),
        "before idle: the second frame's refusal is free");

  /* with the buffer idle it cannot still be queued */
  wait_us(20);
  lq_ref_buffer_idle();
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 0), 1, "idle: the second frame was refused");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_THRESH), 1, "idle: THRESH drop of port 0");
  check_reg(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 0, "idle: queue empty");
  check_clean("idle settles");
}

/* Once the buffer has been quiet for 2,400 core cycles, the chunks of a
 * frame dropped for its FCS are free again, so the pool fills exactly. */
static void case_quiet_release(void) {
  const int stored = 1514; /* 48 chunks */
  char      text[64];

  start();
  vlan_write(1, 0x00F, 0x00F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(72), 15000);
  reg_write(LQ_UNIT_BUF + LQ_BUF_DT_SHIFT, 7);
  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFE00);
  wait_us(1);

  frame_t bad = with_fcs(make(MAC_B, MAC_C, 0, NULL, stored, 400));
  bad.bytes[bad.length - 1] ^= 0xFF;
  rx(1, &bad, 0);
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(1, LQ_REASON_FCS), 1, "FCS drop");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 48), "bad frame's chunks may still be charged");

  /* quiet for 2,400 cycles plus the longest frame that could have begun in it */
  wait_us(30);
  check_reg(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 0, "dropped chunks free after the quiet spell");

  /* S = 1,096: 22 held frames of 48 chunks fit, the 23rd meets PPD */
  for (int i = 0; i < 23; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 500 + i));
    rx(0, &frame, 0);
  }
  check_reg(LQ_UNIT_OQ + LQ_OQ_DEPTH(24), 22, "22 frames held");
  check_reg(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 1056, "22 frames charged");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_PPD), 1, "the 23rd frame lost to PPD");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 2), 1, "one PPD copy");

  reg_write(LQ_UNIT_GATE + LQ_GATE_PORT(3) + LQ_GATE_CTRL, 0xFF00);
  for (int i = 0; i < 22; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, stored, 500 + i));
    snprintf(text, sizeof text, "held frame %d", i);
    tx_expect(3, &frame, text);
  }
  check_value(lq_ref_pending(3), 0, "drained");
  check_clean("quiet release");
}

/* Port 3 lends class 0 no descriptors, so every copy to it is refused at
 * its decision and counted, whatever then drops the frame at commit. */
static void case_refused_then_dropped(void) {
  start();
  vlan_write(1, 0x00F, 0x00F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_BUF + LQ_BUF_RES_DESC(31), 1024);
  reg_write(LQ_UNIT_PARSE + LQ_STR_KEY0, (uint32_t)MAC_B);
  reg_write(LQ_UNIT_PARSE + LQ_STR_KEY1, (uint32_t)(MAC_B >> 32) | 1u << 16);
  reg_write(LQ_UNIT_PARSE + LQ_STR_DATA, 5);
  reg_write(LQ_UNIT_PARSE + LQ_STR_CMD, LQ_TBL_OP_INSERT);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_ADDR, 5);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_DATA0, 200);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_DATA1, 0);
  reg_write(LQ_UNIT_PSFP + LQ_FLT_CMD, 1);
  wait_us(1);

  /* receive status */
  frame_t bad = with_fcs(make(MAC_B, MAC_A, 0, NULL, 100, 600));
  bad.bytes[bad.length - 1] ^= 0xFF;
  rx(0, &bad, 0);
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_FCS), 1, "FCS drop");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 1), 1, "copy of the FCS frame refused for descriptors");
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_DESC), 0, "no DESC drop for the FCS frame");

  /* stream filter maximum SDU */
  frame_t over = with_fcs(make(MAC_B, MAC_A, 0, NULL, 201, 601));
  rx(0, &over, 0);
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_SDU), 1, "SDU drop");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 1), 2, "copy of the SDU frame refused for descriptors");

  /* a frame that only admission drops */
  frame_t fits = with_fcs(make(MAC_B, MAC_A, 0, NULL, 200, 602));
  rx(0, &fits, 0);
  check_reg(LQ_UNIT_BUF + LQ_BUF_DROP(0, LQ_REASON_DESC), 1, "DESC drop");
  check_reg(LQ_UNIT_BUF + LQ_BUF_COPY_DROP(3, 1), 3, "three copies refused");
  check_value(lq_ref_pending(3), 0, "nothing queued");
  check_clean("refused then dropped");
}

/* Frames into a 1G queue that drains unseen: the threshold of about 62
 * chunks caps its charge at 61 plus one 16-chunk frame being written,
 * however many admissions stay free. */
static void case_threshold_cap(void) {
  start();
  vlan_write(1, 0x00F, 0x00F);
  mac_insert(MAC_B, 1, 0x2000 | 3);
  reg_write(LQ_UNIT_BUF + LQ_BUF_DT_SHIFT, 8);
  wait_us(1);
  for (int i = 0; i < 20; i++) {
    frame_t frame = with_fcs(make(MAC_B, MAC_A, 0, NULL, 512, 700 + i));
    rx(0, &frame, 0);
  }
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS(24), 77), "class 0 may hold 77 chunks");
  check(!lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS(24), 78), "class 0 cannot hold 78 chunks");
  check(lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 78 + 16), "the shared use may hold a refused frame");
  wait_us(91);
  check(!lq_ref_reg_check(LQ_UNIT_BUF + LQ_BUF_SHARED_USED, 78), "nor can the shared pool once it is free");
  check_clean("threshold cap");
}

int main(void) {
  case_registers();
  case_flood_learn_unicast();
  case_vlan_drop();
  case_receive_checks();
  case_tag_edits();
  case_set_full();
  case_reserve_threshold();
  case_descriptors();
  case_threshold_boundary();
  case_refused_or_discarded();
  case_draining_order();
  case_sending_release();
  case_dropped_release();
  case_dropped_charge();
  case_idle_settles();
  case_quiet_release();
  case_refused_then_dropped();
  case_threshold_cap();
  case_aging();
  case_stream_filter();
  case_meter_arithmetic();
  case_meter_frames();
  case_order_and_residence();
  case_host_port();
  case_host_transmit_off();
  case_transmit_reset();
  case_queue_sdu();
  printf("summary: %d checks, %d failures\n", checks, failures);
  printf(failures == 0 && checks > 0 ? "TEST PASSED\n" : "TEST FAILED\n");
  return failures == 0 ? 0 : 1;
}
