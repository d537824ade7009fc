/* ============================================================================
 * lq_regs.h : Lacquer-TSN register map for software
 * ============================================================================
 * Every register offset is relative to its unit window: the byte address on
 * the AXI4-Lite slave is LQ_UNIT_<unit> plus the offset. Every register is 32
 * bits wide and word aligned. Addresses outside the map return SLVERR.
 */
#ifndef LQ_REGS_H
#define LQ_REGS_H

/* ---------------------------------------------------------------------------
 * Unit windows
 * ------------------------------------------------------------------------- */
#define LQ_UNIT_CSR                0x0000u
#define LQ_UNIT_MAC                0x1000u
#define LQ_UNIT_PARSE              0x2000u
#define LQ_UNIT_FWD                0x3000u
#define LQ_UNIT_PSFP               0x4000u
#define LQ_UNIT_BUF                0x5000u
#define LQ_UNIT_OQ                 0x6000u
#define LQ_UNIT_TIME               0x7000u
#define LQ_UNIT_GATE               0x8000u
#define LQ_UNIT_TSEL               0x9000u
#define LQ_UNIT_EGR                0xA000u
#define LQ_UNIT_SIZE               0x1000u

/* ---------------------------------------------------------------------------
 * Global
 * ------------------------------------------------------------------------- */
#define LQ_ID                      0x0000u  /* RO 0x4C510100 */
#define LQ_ID_VALUE                0x4C510100u
#define LQ_CAPABILITY              0x0004u  /* RO [0] psfp [1] shaper [15:8] ports [23:16] classes */
#define LQ_STATUS                  0x0008u  /* RO [0] init done */
#define LQ_SCRATCH                 0x000Cu  /* RW */
#define LQ_IRQ_STATUS              0x0010u  /* W1C sticky causes */
#define LQ_IRQ_MASK                0x0014u  /* RW 1 = cause drives irq */
#define LQ_IRQ_RAW                 0x0018u  /* RO causes seen this cycle */
#define LQ_HOST_CTRL               0x0020u  /* RW [0] host rx enable [1] host tx enable, reset 0x3 */

#define LQ_IRQ_INIT_DONE           (1u << 0)
#define LQ_IRQ_LEARN_FAIL          (1u << 1)
#define LQ_IRQ_RX_OVERFLOW         (1u << 2)
#define LQ_IRQ_BUF_LOW             (1u << 3)
#define LQ_IRQ_RESIDENCE           (1u << 4)
#define LQ_IRQ_TIME_STEP           (1u << 5)
#define LQ_IRQ_GATE_SWITCH         (1u << 6)
#define LQ_IRQ_EVENT_TS            (1u << 7)
#define LQ_IRQ_PTP_TS              (1u << 8)
#define LQ_IRQ_PPS                 (1u << 9)
#define LQ_IRQ_SLEW_DONE           (1u << 10)
#define LQ_IRQ_PSFP_DROP           (1u << 11)
#define LQ_IRQ_GATE_ERROR          (1u << 12)

/* ---------------------------------------------------------------------------
 * MAC, ports 0 to 9, stride 0x100
 * ------------------------------------------------------------------------- */
#define LQ_MAC_PORT(p)             (0x100u * (p))
#define LQ_MAC_CTRL                0x000u   /* RW [0] rx enable [1] tx enable, reset 0x3 */
#define LQ_MAC_MAXLEN              0x004u   /* RW [10:0] longest frame with FCS, 64 to 2047, reset 1522 */
#define LQ_MAC_STATUS              0x008u   /* RO [0] rx domain up [1] tx domain up */
#define LQ_MAC_RMON                0x080u   /* RO 32 counters, 4 bytes apart */

#define LQ_RMON_RX_FRAMES          0
#define LQ_RMON_RX_OCTETS          1
#define LQ_RMON_RX_BCAST           2
#define LQ_RMON_RX_MCAST           3
#define LQ_RMON_RX_FCS             4
#define LQ_RMON_RX_RUNT            5
#define LQ_RMON_RX_OVERSIZE        6
#define LQ_RMON_RX_PHY             7
#define LQ_RMON_RX_OVERFLOW        8
#define LQ_RMON_RX_64              9
#define LQ_RMON_RX_65_127          10
#define LQ_RMON_RX_128_255         11
#define LQ_RMON_RX_256_511         12
#define LQ_RMON_RX_512_1023        13
#define LQ_RMON_RX_1024_MAX        14
#define LQ_RMON_TX_FRAMES          15
#define LQ_RMON_TX_OCTETS          16
#define LQ_RMON_TX_BCAST           17
#define LQ_RMON_TX_MCAST           18
#define LQ_RMON_TX_64              19
#define LQ_RMON_TX_65_127          20
#define LQ_RMON_TX_128_255         21
#define LQ_RMON_TX_256_511         22
#define LQ_RMON_TX_512_1023        23
#define LQ_RMON_TX_1024_MAX        24
#define LQ_RMON_TX_ABORT           25
#define LQ_RMON_RX_PREAMBLE        26
#define LQ_RMON_RX_NOSTAMP         27
#define LQ_RMON_RX_ABORT           28
#define LQ_RMON_COUNT              32

/* ---------------------------------------------------------------------------
 * Parser and stream identification
 * ------------------------------------------------------------------------- */
#define LQ_PARSE_PORT(p)           (0x10u * (p))   /* ports 0 to 10 */
#define LQ_PARSE_CFG               0x000u   /* RW [11:0] PVID [14:12] default PCP, reset PVID 1 PCP 0 */
#define LQ_PARSE_PCP_MAP           0x004u   /* RW class of PCP i in [3i+2:3i], reset identity 0xFAC688 */
#define LQ_PARSE_PTP_ETYPE         0x100u   /* RW [15:0] reset 0x88F7 */
#define LQ_PARSE_STAG_TPID         0x104u   /* RW [15:0] reset 0x88A8 */
#define LQ_STR_KEY0                0x200u   /* RW MAC [31:0] */
#define LQ_STR_KEY1                0x204u   /* RW [15:0] MAC [47:32] [27:16] VID [28] 0 = destination, 1 = source */
#define LQ_STR_DATA                0x208u   /* RW [7:0] stream handle; read result after lookup or read */
#define LQ_STR_CMD                 0x20Cu   /* WO [2:0] op [25:16] index; a write starts the op */
#define LQ_STR_STATUS              0x210u   /* RO [0] busy [1] ok or found [2] failed (set full) [25:16] index */

/* table operations, shared by every hashed table */
#define LQ_TBL_OP_INSERT           1u       /* insert or update by key */
#define LQ_TBL_OP_DELETE           2u       /* delete by key */
#define LQ_TBL_OP_LOOKUP           3u       /* find by key, data and index returned */
#define LQ_TBL_OP_READ             4u       /* read by index, key and data returned */
#define LQ_TBL_OP_FLUSH            5u       /* remove every non-static entry */

/* ---------------------------------------------------------------------------
 * Forwarding: MAC table, VLAN table, group masks
 * ------------------------------------------------------------------------- */
#define LQ_FWD_CTRL                0x000u   /* RW [0] learning [1] aging, reset 0x3 */
#define LQ_FWD_AGE_STEP            0x004u   /* RW [23:0] core cycles between two set visits of the sweep, reset 0x10000 */
#define LQ_FWD_PORT(p)             (0x010u + 4u * (p))   /* ports 0 to 10 */
                                            /* RW [0] forwarding [1] learning [2] ingress filtering, reset 0x7 */
#define LQ_MACT_KEY0               0x100u   /* RW MAC [31:0] */
#define LQ_MACT_KEY1               0x104u   /* RW [15:0] MAC [47:32] [27:16] VID */
#define LQ_MACT_DATA               0x108u   /* RW [3:0] port [11:4] group [12] is group [13] static [14] age [15] valid */
#define LQ_MACT_CMD                0x10Cu   /* WO [2:0] op [28:16] index */
#define LQ_MACT_STATUS             0x110u   /* RO [0] busy [1] ok or found [2] failed [28:16] index */
#define LQ_VLAN_ADDR               0x200u   /* RW [11:0] VID */
#define LQ_VLAN_DATA               0x204u   /* RW [10:0] member ports [26:16] untagged ports */
#define LQ_VLAN_CMD                0x208u   /* WO [0] 1 = write, 0 = read */
#define LQ_VLAN_STATUS             0x20Cu   /* RO [0] busy */
#define LQ_GRP_ADDR                0x300u   /* RW [7:0] group */
#define LQ_GRP_DATA                0x304u   /* RW [10:0] port mask */
#define LQ_GRP_CMD                 0x308u   /* WO [0] 1 = write, 0 = read */
#define LQ_GRP_STATUS              0x30Cu   /* RO [0] busy */
#define LQ_FWD_LEARNED             0x400u   /* RO entries inserted by learning */
#define LQ_FWD_LEARN_FAIL          0x404u   /* RO learn requests refused: set full or learn queue full */
#define LQ_FWD_ENTRIES             0x408u   /* RO valid entries */
#define LQ_FWD_AGED                0x40Cu   /* RO entries removed by aging */

/* ---------------------------------------------------------------------------
 * Per-stream filtering and policing
 * ------------------------------------------------------------------------- */
#define LQ_FLT_ADDR                0x100u   /* RW [7:0] filter */
#define LQ_FLT_DATA0               0x104u   /* RW [10:0] max SDU, 0 = none [16] meter enable [31:24] meter */
#define LQ_FLT_DATA1               0x108u   /* RW [6:0] stream gate [8] gate enable [9] block stream on oversize [10] blocked */
#define LQ_FLT_CMD                 0x10Cu   /* WO [0] 1 = write, 0 = read */
#define LQ_FLT_STATUS              0x110u   /* RO [0] busy */
#define LQ_FLT_CNT_ADDR            0x180u   /* RW [7:0] filter [10:8] counter */
#define LQ_FLT_CNT_DATA            0x184u   /* RO counter selected by LQ_FLT_CNT_ADDR, valid when not busy */
#define LQ_FLT_CNT_MATCH           0u
#define LQ_FLT_CNT_PASS            1u
#define LQ_FLT_CNT_SDU             2u
#define LQ_FLT_CNT_GATE            3u
#define LQ_FLT_CNT_METER           4u
#define LQ_MTR_ADDR                0x200u   /* RW [7:0] meter */
#define LQ_MTR_CIR                 0x204u   /* RW [23:0] committed rate, kbit/s, 1 to 127 act as 128 */
#define LQ_MTR_CBS                 0x208u   /* RW [23:0] committed burst, bytes */
#define LQ_MTR_EIR                 0x20Cu   /* RW [23:0] excess rate, kbit/s, 1 to 127 act as 128 */
#define LQ_MTR_EBS                 0x210u   /* RW [23:0] excess burst, bytes */
#define LQ_MTR_CFG                 0x214u   /* RW [0] enable [1] colour aware [2] coupling [3] drop on yellow [4] mark all red [5] marked (RO) */
#define LQ_MTR_CMD                 0x218u   /* WO [0] 1 = write, 0 = read; a write starts the op */
#define LQ_MTR_STATUS              0x21Cu   /* RO [0] busy: command or counter read in progress */
#define LQ_MTR_CNT_ADDR            0x220u   /* RW [7:0] meter [9:8] colour; a write starts a counter read */
#define LQ_MTR_CNT_DATA            0x224u   /* RO counter selected by LQ_MTR_CNT_ADDR, valid when not busy */
#define LQ_MTR_CFG_ENABLE          (1u << 0)
#define LQ_MTR_CFG_AWARE           (1u << 1)
#define LQ_MTR_CFG_COUPLING        (1u << 2)
#define LQ_MTR_CFG_DROP_YELLOW     (1u << 3)
#define LQ_MTR_CFG_MARK_RED        (1u << 4)
#define LQ_MTR_CFG_MARKED          (1u << 5)
#define LQ_MTR_CNT_GREEN           0u
#define LQ_MTR_CNT_YELLOW          1u
#define LQ_MTR_CNT_RED             2u
#define LQ_SG_ADDR                 0x300u   /* RW [6:0] stream gate */
#define LQ_SG_CTRL                 0x304u   /* RW [0] enable [1] initial open [4:2] initial IPV [5] IPV valid [6] close on invalid receive, reset 0x2 */
#define LQ_SG_BASE_LO              0x308u   /* RW admin base time in the schedule count [31:0] */
#define LQ_SG_BASE_HI              0x30Cu   /* RW [63:32] */
#define LQ_SG_CYCLE                0x310u   /* RW admin cycle time, ns */
#define LQ_SG_LIST                 0x314u   /* RW [9:0] admin first pool entry [26:16] entry count, 1 to 1024 */
#define LQ_SG_CHANGE_LO            0x318u   /* RW change time [31:0] */
#define LQ_SG_CHANGE_HI            0x31Cu   /* RW [63:32] */
#define LQ_SG_CMD                  0x320u   /* WO [0] 1 = write, 0 = read [1] write and request a change [2] clear invalid-receive latch */
#define LQ_SG_STATUS               0x324u   /* RO [0] busy [1] change pending [2] invalid-receive latch [3] operational list installed; [3:1] of the gate in LQ_SG_ADDR */
#define LQ_SG_EXT                  0x328u   /* RW admin cycle extension, ns */
#define LQ_SGP_ADDR                0x380u   /* RW [9:0] pool entry */
#define LQ_SGP_DATA0               0x384u   /* RW [0] open [3:1] IPV [4] IPV valid */
#define LQ_SGP_DATA1               0x388u   /* RW interval, ns */
#define LQ_SGP_CMD                 0x38Cu   /* WO [0] 1 = write, 0 = read */
#define LQ_SGP_STATUS              0x390u   /* RO [0] busy */

/* ---------------------------------------------------------------------------
 * Shared buffer and admission
 * ------------------------------------------------------------------------- */
#define LQ_BUF_FREE                0x000u   /* RO [14:0] chunks in the free FIFO or never used */
#define LQ_BUF_SHARED_USED         0x004u   /* RO [14:0] shared chunks in use */
#define LQ_BUF_DT_SHIFT            0x008u   /* RW [3:0] signed k of T = 2^k x (S - U), reset 0 */
#define LQ_BUF_LOW_MARK            0x00Cu   /* RW [14:0] free count below which BUF_LOW is raised, reset 256 */
#define LQ_BUF_RES_CHUNK(q)        (0x100u + 4u * (q))   /* RW [14:0] reserved chunks, q = port x 8 + class */
#define LQ_BUF_RES_DESC(q)         (0x300u + 4u * (q))   /* RW [10:0] reserved descriptors */
#define LQ_BUF_Q_CHUNKS(q)         (0x500u + 4u * (q))   /* RO [14:0] chunks charged to the queue */
#define LQ_BUF_DROP(p, r)          (0x800u + 0x80u * (p) + 4u * (r))  /* RO ingress drops of port p, reason r */
#define LQ_BUF_MAX_SDU(q)          (0x660u + 4u * (q))   /* RW [10:0] longest egress length of a copy, bytes, 0 = no limit, reset 0 */
#define LQ_BUF_COPY_DROP(p, k)     (0xE00u + 0x10u * (p) + 4u * (k))  /* RO copies refused at egress port p, k 0 thresh 1 desc 2 ppd 3 queue SDU */

/* drop reasons */
#define LQ_REASON_FCS                1u
#define LQ_REASON_RUNT               2u
#define LQ_REASON_OVERSIZE           3u
#define LQ_REASON_PHY                4u
#define LQ_REASON_OVERFLOW           5u
#define LQ_REASON_RX_ABORT           6u
#define LQ_REASON_PORT_OFF           7u
#define LQ_REASON_VLAN               8u
#define LQ_REASON_NO_DEST            9u
#define LQ_REASON_SDU                10u
#define LQ_REASON_SGATE              11u
#define LQ_REASON_METER              12u
#define LQ_REASON_THRESH             13u
#define LQ_REASON_DESC               14u
#define LQ_REASON_PPD                15u
#define LQ_REASON_RESIDENCE          16u
#define LQ_REASON_TIME_STEP          17u
#define LQ_REASON_TX_ABORT           18u
#define LQ_REASON_QUEUE_SDU          19u

/* ---------------------------------------------------------------------------
 * Output queues
 * ------------------------------------------------------------------------- */
#define LQ_OQ_BOUND(q)             (0x000u + 4u * (q))   /* RW [23:0] residence bound, 64 ns units, 0 = none */
#define LQ_OQ_RES_DROPS(q)         (0x200u + 4u * (q))   /* RO residence drops of the queue */
#define LQ_OQ_DEPTH(q)             (0x400u + 4u * (q))   /* RO [11:0] frames in the queue */

/* ---------------------------------------------------------------------------
 * Time base
 * ------------------------------------------------------------------------- */
#define LQ_TIME_ADDEND_NS          0x000u   /* RW [7:0] whole ns per core cycle, reset 3 */
#define LQ_TIME_ADDEND_FRAC        0x004u   /* RW fraction of a ns per cycle / 2^32, reset 0x00C4CE08 */
#define LQ_TIME_CMD                0x008u   /* WO [0] capture [1] step [2] set [3] slew */
#define LQ_TIME_STATUS             0x00Cu   /* RO [0] step busy [1] slew busy */
#define LQ_TIME_CAP_SEC_HI         0x010u   /* RO [15:0] seconds [47:32] at capture */
#define LQ_TIME_CAP_SEC_LO         0x014u   /* RO seconds [31:0] */
#define LQ_TIME_CAP_NS             0x018u   /* RO [29:0] nanoseconds */
#define LQ_TIME_CAP_SCHED_LO       0x01Cu   /* RO schedule count [31:0] */
#define LQ_TIME_CAP_SCHED_HI       0x020u   /* RO schedule count [63:32] */
#define LQ_TIME_CAP_MONO           0x024u   /* RO monotonic count */
#define LQ_TIME_SET_SEC_HI         0x030u   /* RW operand of set and step: seconds [47:32] */
#define LQ_TIME_SET_SEC_LO         0x034u   /* RW seconds [31:0] */
#define LQ_TIME_SET_NS             0x038u   /* RW [29:0] nanoseconds, [31] step backward */
#define LQ_TIME_SLEW_NS            0x040u   /* RW signed offset to spread, ns */
#define LQ_TIME_SLEW_RATE          0x044u   /* RW [15:0] largest change of the addend fraction */
#define LQ_TIME_PPS_CTRL           0x050u   /* RW [0] enable [31:8] pulse width in core cycles */
#define LQ_TIME_COMP_RX_1G         0x060u   /* RW [15:0] ns subtracted from 1G receive stamps, reset 27 */
#define LQ_TIME_COMP_TX_1G         0x064u   /* RW [15:0] ns subtracted from 1G transmit stamps, reset 11 */
#define LQ_TIME_COMP_RX_10G        0x068u   /* RW [15:0] ns subtracted from 10G receive stamps, reset 23 */
#define LQ_TIME_COMP_TX_10G        0x06Cu   /* RW [15:0] ns subtracted from 10G transmit stamps, reset 11 */
#define LQ_TIME_COMP_RX_1G_RESET   27u      /* reset of LQ_TIME_COMP_RX_1G, ns */
#define LQ_TIME_COMP_TX_1G_RESET   11u      /* reset of LQ_TIME_COMP_TX_1G, ns */
#define LQ_TIME_COMP_RX_10G_RESET  23u      /* reset of LQ_TIME_COMP_RX_10G, ns */
#define LQ_TIME_COMP_TX_10G_RESET  11u      /* reset of LQ_TIME_COMP_TX_10G, ns */
#define LQ_TIME_EVT(k)             (0x100u + 0x10u * (k))   /* events 0 to 3 */
#define LQ_TIME_EVT_CTRL           0x000u   /* RW [0] enable [1] falling edge */
#define LQ_TIME_EVT_SEC            0x004u   /* RO seconds [31:0] of the oldest entry */
#define LQ_TIME_EVT_NS             0x008u   /* RO [29:0] ns [31] valid; reading pops the entry */
#define LQ_TIME_TSF(p, tx)         (0x400u + 0x20u * (p) + 0x10u * (tx))   /* ports 0 to 9 */
#define LQ_TIME_TSF_SEC            0x000u   /* RO seconds [31:0] */
#define LQ_TIME_TSF_NS             0x004u   /* RO [29:0] ns */
#define LQ_TIME_TSF_ID             0x008u   /* RO [15:0] sequence id [19:16] message type [31] valid; reading pops */

/* ---------------------------------------------------------------------------
 * Gate control lists, ports 0 to 10, stride 0x80
 * ------------------------------------------------------------------------- */
#define LQ_GATE_PORT(p)            (0x80u * (p))
#define LQ_GATE_CTRL               0x000u   /* RW [0] gates enabled [15:8] admin gate states when disabled, reset 0xFF00 */
#define LQ_GATE_ADMIN_LEN          0x004u   /* RW [7:0] admin list length, 1 to 128 */
#define LQ_GATE_ADMIN_BASE_LO      0x008u   /* RW base time in the schedule count [31:0] */
#define LQ_GATE_ADMIN_BASE_HI      0x00Cu   /* RW [63:32] */
#define LQ_GATE_ADMIN_CYCLE        0x010u   /* RW cycle time, ns */
#define LQ_GATE_ADMIN_EXT          0x014u   /* RW cycle extension, ns */
#define LQ_GATE_CHANGE_LO          0x018u   /* RW change time [31:0] */
#define LQ_GATE_CHANGE_HI          0x01Cu   /* RW [63:32] */
#define LQ_GATE_CMD                0x020u   /* WO [0] change request */
#define LQ_GATE_STATUS             0x024u   /* RO [0] change pending [1] operational list running [15:8] current gate states */
#define LQ_GATE_OPER_LEN           0x028u   /* RO [7:0] */
#define LQ_GATE_OPER_BASE_LO       0x02Cu   /* RO */
#define LQ_GATE_OPER_BASE_HI       0x030u   /* RO */
#define LQ_GATE_OPER_CYCLE         0x034u   /* RO */
#define LQ_GATE_LIST_ADDR          0x040u   /* RW [6:0] entry [8] 0 = admin, 1 = operational (read only) */
#define LQ_GATE_LIST_MASK          0x044u   /* RW [7:0] gate states, bit c = class c open */
#define LQ_GATE_LIST_IVL           0x048u   /* RW interval, ns */
#define LQ_GATE_LIST_CMD           0x04Cu   /* WO [0] 1 = write, 0 = read */
#define LQ_GATE_LIST_STATUS        0x050u   /* RO [0] busy */

/* ---------------------------------------------------------------------------
 * Transmission selection and credit shaper, ports 0 to 10, stride 0x100
 * ------------------------------------------------------------------------- */
#define LQ_TSEL_PORT(p)            (0x100u * (p))
#define LQ_TSEL_CTRL               0x000u   /* RW [7:0] shaper enable per class, reset 0 */
#define LQ_TSEL_LEAD               0x004u   /* RW look-ahead L_lead, ns, reset 2000 */
#define LQ_TSEL_SHAPER(c)          (0x010u + 0x10u * (c))
#define LQ_TSEL_SH_TA              0x000u   /* RW average-rate interval per byte, ns x 2^-16, reset 0 */
#define LQ_TSEL_SH_TP              0x004u   /* RW peak-rate interval per byte, ns x 2^-16, reset 0 */
#define LQ_TSEL_SH_M               0x008u   /* RW burst M, bytes, above 65535 used as 65535, reset 0 */

/* ---------------------------------------------------------------------------
 * Egress, ports 0 to 10, stride 0x10
 * ------------------------------------------------------------------------- */
#define LQ_EGR_PORT(p)             (0x10u * (p))
#define LQ_EGR_CFG                 0x000u   /* RW [0] PCP rewrite enable */
#define LQ_EGR_PCP_MAP             0x004u   /* RW PCP for class c in [3c+2:3c], reset identity 0xFAC688 */
#define LQ_EGR_STEP_DROPS          0x008u   /* RO held frames discarded by a time step */
#define LQ_EGR_ABORTS              0x00Cu   /* RO frames cut off by a transmit reset or disable */

#endif /* LQ_REGS_H */
