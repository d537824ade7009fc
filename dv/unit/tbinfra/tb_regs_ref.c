// ============================================================================
// tb_regs_ref.c : register values as the C compiler sees them
// ============================================================================
#include "../../../sw/lq_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

// The text of each row is what the testbench evaluates through the header reader.
#define ROW(expression) {#expression, (long long)(expression)}

static const struct {
  const char *text;
  long long   value;
} tb_regs_rows[] = {
    ROW(LQ_ID_VALUE),
    ROW(LQ_SCRATCH),
    ROW(LQ_IRQ_GATE_ERROR),
    ROW(LQ_UNIT_EGR + LQ_UNIT_SIZE),
    ROW(LQ_MAC_PORT(9) + LQ_MAC_MAXLEN),
    ROW(LQ_MAC_PORT(3) + LQ_MAC_RMON + 4 * LQ_RMON_COUNT),
    ROW(LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(87)),
    ROW(LQ_UNIT_BUF + LQ_BUF_DROP(10, LQ_REASON_TX_ABORT)),
    ROW(LQ_UNIT_TIME + LQ_TIME_TSF(9, 1) + LQ_TIME_TSF_ID),
    ROW(LQ_GATE_PORT(10) + LQ_GATE_LIST_STATUS),
    ROW(LQ_TSEL_PORT(2) + LQ_TSEL_SHAPER(7) + LQ_TSEL_SH_M),
    ROW(LQ_EGR_PORT(10) + LQ_EGR_ABORTS),
};

int tb_regs_count(void) { return (int)(sizeof tb_regs_rows / sizeof tb_regs_rows[0]); }

const char *tb_regs_text(int index) { return tb_regs_rows[index].text; }

long long tb_regs_value(int index) { return tb_regs_rows[index].value; }

#ifdef __cplusplus
}
#endif
