/* Grassquit-PTP register map */

#ifndef GQ_PTP_REGS_H
#define GQ_PTP_REGS_H

#include <stdint.h>

/* Register offsets from the instance base */
#define GQ_PTP_REG_ID            0x000u
#define GQ_PTP_REG_VERSION       0x004u
#define GQ_PTP_REG_CTRL          0x008u
#define GQ_PTP_REG_STATUS        0x00Cu
#define GQ_PTP_REG_IRQ_EN        0x010u
#define GQ_PTP_REG_TIME_STATE    0x014u
#define GQ_PTP_REG_PORT_ID_HI    0x020u
#define GQ_PTP_REG_PORT_ID_LO    0x024u
#define GQ_PTP_REG_PORT_NUM      0x028u
#define GQ_PTP_REG_PARENT_ID_HI  0x030u
#define GQ_PTP_REG_PARENT_ID_LO  0x034u
#define GQ_PTP_REG_PARENT_NUM    0x038u
#define GQ_PTP_REG_DOMAIN        0x03Cu
#define GQ_PTP_REG_RX_LATENCY    0x040u
#define GQ_PTP_REG_TX_LATENCY    0x044u
#define GQ_PTP_REG_DELAY_ASYM_HI 0x048u
#define GQ_PTP_REG_DELAY_ASYM_LO 0x04Cu
#define GQ_PTP_REG_LANE_TIME     0x050u
#define GQ_PTP_REG_AGE_LIMIT     0x054u
#define GQ_PTP_REG_AGE_TICK      0x058u
#define GQ_PTP_REG_LOAD_PERIOD   0x05Cu
#define GQ_PTP_REG_PPS_WIDTH     0x060u
#define GQ_PTP_REG_PPS_OFFSET    0x064u
#define GQ_PTP_REG_SLEW_SHIFT    0x068u
#define GQ_PTP_REG_INCR_HI       0x070u
#define GQ_PTP_REG_INCR_LO       0x074u
#define GQ_PTP_REG_SET_SEC_HI    0x080u
#define GQ_PTP_REG_SET_SEC_LO    0x084u
#define GQ_PTP_REG_SET_NS        0x088u
#define GQ_PTP_REG_SET_FRAC      0x08Cu
#define GQ_PTP_REG_STEP_SEC_HI   0x090u
#define GQ_PTP_REG_STEP_SEC_LO   0x094u
#define GQ_PTP_REG_STEP_NS       0x098u
#define GQ_PTP_REG_STEP_FRAC     0x09Cu
#define GQ_PTP_REG_SLEW_HI       0x0A0u
#define GQ_PTP_REG_SLEW_LO       0x0A4u
#define GQ_PTP_REG_TIME_CMD      0x0A8u
#define GQ_PTP_REG_SNAP_SEC_HI   0x0B0u
#define GQ_PTP_REG_SNAP_SEC_LO   0x0B4u
#define GQ_PTP_REG_SNAP_NS       0x0B8u
#define GQ_PTP_REG_SNAP_FRAC     0x0BCu
#define GQ_PTP_REG_PPS_SEC_HI    0x0C0u
#define GQ_PTP_REG_PPS_SEC_LO    0x0C4u
#define GQ_PTP_REG_PPS_NS        0x0C8u
#define GQ_PTP_REG_PPS_FRAC      0x0CCu
#define GQ_PTP_REG_EVQ_DATA0     0x100u
#define GQ_PTP_REG_EVQ_STATUS    0x120u
#define GQ_PTP_REG_EVQ_POP       0x124u
#define GQ_PTP_REG_SERVO_PARAM0  0x180u
#define GQ_PTP_REG_SERVO_STATE0  0x1C0u
#define GQ_PTP_REG_COUNTER0      0x200u

#define GQ_PTP_REG_EVQ_DATA(i)    (GQ_PTP_REG_EVQ_DATA0 + 4u * (uint32_t)(i))
#define GQ_PTP_REG_SERVO_PARAM(i) (GQ_PTP_REG_SERVO_PARAM0 + 4u * (uint32_t)(i))
#define GQ_PTP_REG_SERVO_STATE(i) (GQ_PTP_REG_SERVO_STATE0 + 4u * (uint32_t)(i))
#define GQ_PTP_REG_COUNTER(i)     (GQ_PTP_REG_COUNTER0 + 4u * (uint32_t)(i))

#define GQ_PTP_WINDOW_SIZE   0x1000u
#define GQ_PTP_SERVO_PARAMS  8u
#define GQ_PTP_SERVO_STATES  16u

/* ID and VERSION */
#define GQ_PTP_ID_VALUE      0x47515054u
#define GQ_PTP_VERSION_VALUE 0x00010000u

/* CTRL */
#define GQ_PTP_CTRL_ROLE_SHIFT    0u
#define GQ_PTP_CTRL_ROLE_MASK     0x00000003u
#define GQ_PTP_CTRL_DRIVE_EN      (1u << 2)
#define GQ_PTP_CTRL_SERVO_EN      (1u << 3)
#define GQ_PTP_CTRL_HW_FUP_EN     (1u << 4)
#define GQ_PTP_CTRL_MASK          0x0000001Fu

#define GQ_PTP_ROLE_DISABLED 0u
#define GQ_PTP_ROLE_MASTER   1u
#define GQ_PTP_ROLE_SLAVE    2u
#define GQ_PTP_ROLE_PASSIVE  3u

/* STATUS, IRQ_EN: sticky bits are write-one-to-clear, evq_nonempty is a live level */
#define GQ_PTP_ST_HANDOVER_ERR  (1u << 0)
#define GQ_PTP_ST_ECHO_MISMATCH (1u << 1)
#define GQ_PTP_ST_EVQ_OVERFLOW  (1u << 2)
#define GQ_PTP_ST_STORE_FULL    (1u << 3)
#define GQ_PTP_ST_TEMPLATE_DROP (1u << 4)
#define GQ_PTP_ST_RX_OVERFLOW   (1u << 5)
#define GQ_PTP_ST_SERVO_STEP    (1u << 6)
#define GQ_PTP_ST_SERVO_OUTLIER (1u << 7)
#define GQ_PTP_ST_PPS_IN        (1u << 8)
#define GQ_PTP_ST_EVQ_NONEMPTY  (1u << 9)
#define GQ_PTP_ST_TIME_LOST     (1u << 10)
#define GQ_PTP_ST_MASK          0x000007FFu
#define GQ_PTP_ST_STICKY_MASK   (GQ_PTP_ST_MASK & ~GQ_PTP_ST_EVQ_NONEMPTY)

/* TIME_STATE */
#define GQ_PTP_TIME_STATE_VALID       (1u << 0)
#define GQ_PTP_TIME_STATE_DRIVING     (1u << 1)
#define GQ_PTP_TIME_STATE_SLEW_ACTIVE (1u << 2)
#define GQ_PTP_TIME_STATE_EPOCH_SHIFT 4u
#define GQ_PTP_TIME_STATE_EPOCH_MASK  0x000000F0u

/* SET_SEC_HI epoch field, read by a set-time while the local time is invalid */
#define GQ_PTP_SET_SEC_HI_EPOCH_SHIFT 16u
#define GQ_PTP_SET_SEC_HI_EPOCH_MASK  0x000F0000u

/* Field widths of the read-write registers */
#define GQ_PTP_PORT_NUM_MASK    0x0000FFFFu
#define GQ_PTP_DOMAIN_MASK      0x000000FFu
#define GQ_PTP_LANE_TIME_MASK   0x000FFFFFu
#define GQ_PTP_AGE_LIMIT_MASK   0x000000FFu
#define GQ_PTP_SLEW_SHIFT_MASK  0x0000001Fu
#define GQ_PTP_SLEW_SHIFT_MAX   24u
#define GQ_PTP_INCR_HI_MASK     0x0000FFFFu
#define GQ_PTP_SEC_HI_MASK      0x0000FFFFu
#define GQ_PTP_NS_MASK          0x3FFFFFFFu

/* Reset values */
#define GQ_PTP_LANE_TIME_RESET   0x0000A3D7u
#define GQ_PTP_AGE_LIMIT_RESET   100u
#define GQ_PTP_AGE_TICK_RESET    600000u
#define GQ_PTP_LOAD_PERIOD_RESET 1024u
#define GQ_PTP_PPS_WIDTH_RESET   60000u
#define GQ_PTP_SLEW_SHIFT_RESET  13u
#define GQ_PTP_INCR_HI_RESET     0x000001AAu
#define GQ_PTP_INCR_LO_RESET     0xAAAAAAABu

/* TIME_CMD */
#define GQ_PTP_CMD_SET_TIME (1u << 0)
#define GQ_PTP_CMD_STEP     (1u << 1)
#define GQ_PTP_CMD_SLEW     (1u << 2)
#define GQ_PTP_CMD_INCR     (1u << 3)
#define GQ_PTP_CMD_SNAPSHOT (1u << 4)

/* SNAP_NS, PPS_NS */
#define GQ_PTP_CAPTURE_NS_MASK 0x3FFFFFFFu
#define GQ_PTP_CAPTURE_VALID   (1u << 31)

/* EVQ_STATUS */
#define GQ_PTP_EVQ_COUNT_MASK 0x0000007Fu
#define GQ_PTP_EVQ_DEPTH      64u
#define GQ_PTP_EVQ_WORDS      8u

/* Counter indices, counter i at GQ_PTP_REG_COUNTER(i) */
enum gq_ptp_counter {
  GQ_PTP_CNT_RX_FRAMES = 0,
  GQ_PTP_CNT_RX_PTP,
  GQ_PTP_CNT_RX_SYNC,
  GQ_PTP_CNT_RX_DELAY_REQ,
  GQ_PTP_CNT_RX_FOLLOW_UP,
  GQ_PTP_CNT_RX_DELAY_RESP,
  GQ_PTP_CNT_RX_OTHER_PTP,
  GQ_PTP_CNT_RX_MALFORMED,
  GQ_PTP_CNT_RX_ERRORED,
  GQ_PTP_CNT_RX_OVERFLOW,
  GQ_PTP_CNT_TX_FRAMES,
  GQ_PTP_CNT_TX_PTP,
  GQ_PTP_CNT_TX_SYNC,
  GQ_PTP_CNT_TX_DELAY_REQ,
  GQ_PTP_CNT_TX_FOLLOW_UP,
  GQ_PTP_CNT_TX_DELAY_RESP,
  GQ_PTP_CNT_TX_OTHER_PTP,
  GQ_PTP_CNT_TX_MALFORMED,
  GQ_PTP_CNT_TX_ERRORED,
  GQ_PTP_CNT_TX_TEMPLATES,
  GQ_PTP_CNT_TX_TIMESTAMPS,
  GQ_PTP_CNT_SYNC_FOLLOW_UP,
  GQ_PTP_CNT_SYNC_TIMEOUT,
  GQ_PTP_CNT_SYNC_DUPLICATE,
  GQ_PTP_CNT_SYNC_STORE_FULL,
  GQ_PTP_CNT_SYNC_TX_TIMESTAMP,
  GQ_PTP_CNT_DELAY_RESP_SENT,
  GQ_PTP_CNT_MATCH_SYNC_RX,
  GQ_PTP_CNT_MATCH_DELAY_TX,
  GQ_PTP_CNT_TIMEOUT_OTHER,
  GQ_PTP_CNT_DUPLICATE_OTHER,
  GQ_PTP_CNT_STORE_FULL_OTHER,
  GQ_PTP_CNT_ORPHAN,
  GQ_PTP_CNT_ORPHAN_TEMPLATE,
  GQ_PTP_CNT_TEMPLATE_DROP,
  GQ_PTP_CNT_TEMPLATE_DUP,
  GQ_PTP_CNT_SERVO_OUTLIER,
  GQ_PTP_CNT_SERVO_STEP,
  GQ_PTP_CNT_SERVO_MEAS_DROP,
  GQ_PTP_CNT_PPS_IN,
  GQ_PTP_CNT_EVQ_DROP,
  GQ_PTP_NUM_COUNTERS
};

/* Event kinds */
enum gq_ptp_event_kind {
  GQ_PTP_EV_TIMEOUT = 1,
  GQ_PTP_EV_DUPLICATE = 2,
  GQ_PTP_EV_STORE_FULL = 3,
  GQ_PTP_EV_TEMPLATE_DROP = 4,
  GQ_PTP_EV_ORPHAN_TEMPLATE = 5,
  GQ_PTP_EV_TX_TIMESTAMP = 6,
  GQ_PTP_EV_PPS_IN = 7,
  GQ_PTP_EV_SERVO_STEP = 8,
  GQ_PTP_EV_SERVO_OUTLIER = 9,
  GQ_PTP_EV_TEMPLATE_DUP = 10
};

/* Match classes */
enum gq_ptp_match_class {
  GQ_PTP_CLS_SYNC_TX = 0,
  GQ_PTP_CLS_DREQ_RX = 1,
  GQ_PTP_CLS_SYNC_RX = 2,
  GQ_PTP_CLS_DREQ_TX = 3
};

/*
 * Event record fields as bit positions in the 256-bit record. Word i of the
 * record is EVQ_DATAi and holds record bits [32i + 31 : 32i].
 */
#define GQ_PTP_EVT_KIND_LSB      252u
#define GQ_PTP_EVT_KIND_W        4u
#define GQ_PTP_EVT_MCLS_LSB      250u
#define GQ_PTP_EVT_MCLS_W        2u
#define GQ_PTP_EVT_TS_VALID_LSB  249u
#define GQ_PTP_EVT_TS_VALID_W    1u
#define GQ_PTP_EVT_EPOCH_LSB     245u
#define GQ_PTP_EVT_EPOCH_W       4u
#define GQ_PTP_EVT_SLOT_LSB      241u
#define GQ_PTP_EVT_SLOT_W        4u
#define GQ_PTP_EVT_MSG_TYPE_LSB  237u
#define GQ_PTP_EVT_MSG_TYPE_W    4u
#define GQ_PTP_EVT_DOMAIN_LSB    229u
#define GQ_PTP_EVT_DOMAIN_W      8u
#define GQ_PTP_EVT_SEQ_ID_LSB    213u
#define GQ_PTP_EVT_SEQ_ID_W      16u
#define GQ_PTP_EVT_CLOCK_ID_LSB  149u
#define GQ_PTP_EVT_CLOCK_ID_W    64u
#define GQ_PTP_EVT_PORT_NUM_LSB  133u
#define GQ_PTP_EVT_PORT_NUM_W    16u
#define GQ_PTP_EVT_TS_SEC_LSB    85u
#define GQ_PTP_EVT_TS_SEC_W      48u
#define GQ_PTP_EVT_TS_NS_LSB     55u
#define GQ_PTP_EVT_TS_NS_W       30u
#define GQ_PTP_EVT_TS_FRAC_LSB   23u
#define GQ_PTP_EVT_TS_FRAC_W     32u

/* Extract a field of at most 64 bits from a record read as EVQ_DATA0..7 */
static inline uint64_t gq_ptp_evt_field(const uint32_t record[GQ_PTP_EVQ_WORDS], unsigned lsb,
                                        unsigned width)
{
  uint64_t value = 0u;
  unsigned i;

  for (i = 0u; i < width; i++) {
    unsigned bit = lsb + i;
    value |= (uint64_t)((record[bit / 32u] >> (bit % 32u)) & 1u) << i;
  }
  return value;
}

#define GQ_PTP_EVT_GET(record, field) \
  gq_ptp_evt_field((record), GQ_PTP_EVT_##field##_LSB, GQ_PTP_EVT_##field##_W)

#endif /* GQ_PTP_REGS_H */
