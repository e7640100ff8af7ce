/* Naiad-ROC register map for software */

#ifndef ND_REGS_H
#define ND_REGS_H

/* Global registers */
#define ND_REG_CHIP_INFO        0x00u
#define ND_REG_TRIG_LATENCY     0x01u
#define ND_REG_TRIG_WINDOW      0x02u
#define ND_REG_TRIG_CONTROL     0x03u
#define ND_REG_OUTPUT_MODE      0x04u
#define ND_REG_STREAM_EVENTS    0x05u
#define ND_REG_SERVICE_RATIO    0x06u
#define ND_REG_BUILD_TIMEOUT    0x07u
#define ND_REG_RESYNC_BOUND     0x08u
#define ND_REG_COL_ENABLE_0     0x09u
#define ND_REG_COL_ENABLE_1     0x0Au
#define ND_REG_COL_ENABLE_2     0x0Bu
#define ND_REG_COL_ENABLE_3     0x0Cu
#define ND_REG_CAL_CONTROL      0x0Du
#define ND_REG_INJECT_ROW_MASK  0x0Eu
#define ND_REG_INJECT_COL_MASK  0x0Fu
#define ND_REG_PIX_ROW          0x10u
#define ND_REG_PIX_PAIR         0x11u
#define ND_REG_PIX_WRITE        0x12u
#define ND_REG_PIX_READ         0x13u
#define ND_REG_CORE_SELECT      0x14u
#define ND_REG_CORE_READ        0x15u
#define ND_REG_MON_CONTROL      0x16u
#define ND_REG_STATUS           0x17u
#define ND_REG_MERGE_CONTROL    0x18u
#define ND_REG_DATA_PACE        0x19u

/* Monitor counter k: low half, then high half. Reading a low half loads the
   one holding register that every high half reads, 0 after reset. Counter 32
   has no room above 0x7F and sits at 0x3E and 0x3F. */
#define ND_REG_MONITOR_BASE     0x40u
#define ND_REG_MONITOR_32       0x3Eu
#define ND_REG_MONITOR_LOW(k)   ((k) < 32u ? ND_REG_MONITOR_BASE + 2u * (k) : ND_REG_MONITOR_32)
#define ND_REG_MONITOR_HIGH(k)  (ND_REG_MONITOR_LOW(k) + 1u)

/* Reset values */
#define ND_RESET_TRIG_LATENCY   500u
#define ND_RESET_TRIG_WINDOW    0u
#define ND_RESET_OUTPUT_MODE    0x0060u
#define ND_RESET_STREAM_EVENTS  16u
#define ND_RESET_SERVICE_RATIO  50u
#define ND_RESET_BUILD_TIMEOUT  4095u
#define ND_RESET_RESYNC_BOUND   1024u
#define ND_RESET_CAL_CONTROL    0x0001u
#define ND_RESET_INJECT_MASK    0x00FFu
#define ND_RESET_TRIG_CONTROL   0u
#define ND_RESET_COL_ENABLE_0   0xFFFFu
#define ND_RESET_COL_ENABLE_1   0xFFFFu
#define ND_RESET_COL_ENABLE_2   0xFFFFu
#define ND_RESET_COL_ENABLE_3   0x0003u
#define ND_RESET_PIX_ROW        0u
#define ND_RESET_PIX_PAIR       0u
#define ND_RESET_CORE_SELECT    0u
#define ND_RESET_MERGE_CONTROL  0u
#define ND_RESET_DATA_PACE      0u
#define ND_CHIP_REVISION        0x01u

/* OUTPUT_MODE fields */
#define ND_MODE_RAW_MAP         (1u << 0)
#define ND_MODE_TOT_OFF         (1u << 1)
#define ND_MODE_PREFIX_SHIFT    2u
#define ND_MODE_PREFIX_MASK     (7u << ND_MODE_PREFIX_SHIFT)
#define ND_MODE_BCID_ENABLE     (1u << 5)
#define ND_MODE_L1ID_ENABLE     (1u << 6)
#define ND_MODE_LANES_SHIFT     7u
#define ND_MODE_LANES_MASK      (3u << ND_MODE_LANES_SHIFT)
#define ND_MODE_LANES_1         (0u << ND_MODE_LANES_SHIFT)
#define ND_MODE_LANES_2         (1u << ND_MODE_LANES_SHIFT)
#define ND_MODE_LANES_4         (2u << ND_MODE_LANES_SHIFT)
#define ND_MODE_FINE_TIME       (1u << 9)
#define ND_MODE_SOURCE_FIELD    (1u << 10)

/* MERGE_CONTROL: enable and output lane of input k (0 to 2), applied by
   each input at its next new-stream payload */
#define ND_MERGE_ENABLE(k)      (1u << (3u * (k)))
#define ND_MERGE_LANE_SHIFT(k)  (3u * (k) + 1u)
#define ND_MERGE_LANE_MASK(k)   (3u << ND_MERGE_LANE_SHIFT(k))
#define ND_MERGE_INPUT(k, lane) (ND_MERGE_ENABLE(k) | ((unsigned)(lane) << ND_MERGE_LANE_SHIFT(k)))
#define ND_NUM_INPUTS           3u

/* DATA_PACE: one own data frame in P frames of a lane, 0 and 1 off */
#define ND_DATA_PACE_MASK       0x000Fu

/* STATUS fields */
#define ND_STATUS_ENTRIES_MASK  0x003Fu
#define ND_STATUS_SETTLING      (1u << 6)
#define ND_STATUS_ALIGNED       (1u << 7)
#define ND_STATUS_LANE_SHIFT    8u
#define ND_STATUS_LANE_MASK     (3u << ND_STATUS_LANE_SHIFT)
#define ND_STATUS_INPUT_LOCK(k) (1u << (10u + (k)))
#define ND_STATUS_FORWARDING(k) (1u << (13u + (k)))

/* Other fields */
#define ND_TRIG_CONTROL_SELF    (1u << 0)
#define ND_CAL_WIDTH_MASK       0x000Fu
#define ND_CAL_STEP             (1u << 4)
#define ND_CAL_FINE_PHASE_SHIFT 5u
#define ND_CAL_FINE_PHASE_MASK  (0xFu << ND_CAL_FINE_PHASE_SHIFT)
#define ND_PIX_PAIR_ALL_ROWS    (1u << 15) /* PIX_WRITE only, PIX_READ ignores it */
#define ND_CORE_SELECT(col, row) (((unsigned)(row) << 6) | (unsigned)(col))
#define ND_MON_CONTROL_CLEAR    (1u << 0)

/* Pixel configuration byte */
#define ND_PIX_TRIM_MASK        0x0Fu
#define ND_PIX_MASK             (1u << 4)
#define ND_PIX_INJECT_ENABLE    (1u << 5)
#define ND_PIX_HITOR_ENABLE     (1u << 6)
#define ND_PIX_FINE_ENABLE      (1u << 7)

/* Monitor counters. The monitor frames rotate over the first ND_MON_COUNT
   while no input is enabled and over ND_MON_COUNT_MERGE while one is. */
enum nd_monitor_counter {
  ND_MON_HITS_OUT = 0,
  ND_MON_TRIGGERS_RECEIVED = 1,
  ND_MON_TRIGGERS_ACCEPTED = 2,
  ND_MON_REJECTED_FULL = 3,
  ND_MON_REJECTED_SETTLING = 4,
  ND_MON_HITS_LOST = 5,
  ND_MON_COLUMN_TIMEOUTS = 6,
  ND_MON_COLUMN_RESYNCS = 7,
  ND_MON_BUILDER_STALLS = 8,
  ND_MON_LANE_STALLS = 9,
  ND_MON_BAD_CHECK = 10,
  ND_MON_BROKEN_COMMAND = 11,
  ND_MON_UNEXPECTED_DATA = 12,
  ND_MON_LOCK_LOSS = 13,
  ND_MON_TMR_CORRECTIONS = 14,
  ND_MON_SELF_TRIGGERS = 15,
  ND_MON_IGNORED_TRIGGERS = 16,
  ND_MON_LATE_DISCARDS = 17,
  ND_MON_HITS_STORED = 18,
  ND_MON_READBACK_DROPPED = 19,
  ND_MON_HITS_DROPPED = 20,
  ND_MON_COUNT = 21,
  ND_MON_FORWARDED_0 = 21,
  ND_MON_FORWARDED_1 = 22,
  ND_MON_FORWARDED_2 = 23,
  ND_MON_FORWARD_DISCARDS_0 = 24,
  ND_MON_FORWARD_DISCARDS_1 = 25,
  ND_MON_FORWARD_DISCARDS_2 = 26,
  ND_MON_INPUT_ERRORS_0 = 27,
  ND_MON_INPUT_ERRORS_1 = 28,
  ND_MON_INPUT_ERRORS_2 = 29,
  ND_MON_INPUT_LOCK_LOSS_0 = 30,
  ND_MON_INPUT_LOCK_LOSS_1 = 31,
  ND_MON_INPUT_LOCK_LOSS_2 = 32,
  ND_MON_COUNT_MERGE = 33
};

/* Readback frame fields beside the readback source */
#define ND_READBACK_LAYOUT      (1u << 18)
#define ND_READBACK_ORIGIN_SHIFT 16u
#define ND_READBACK_ORIGIN_MASK (3u << ND_READBACK_ORIGIN_SHIFT)

/* Control frame block types */
#define ND_BLOCK_IDLE           0x1Eu
#define ND_BLOCK_READBACK       0x4Bu
#define ND_BLOCK_MONITOR        0x2Du
#define ND_BLOCK_CUT            0x55u

/* Readback sources in service frames */
enum nd_readback_source {
  ND_READBACK_REGISTER = 0,
  ND_READBACK_PIXEL = 1,
  ND_READBACK_STORED = 2,
  ND_READBACK_LOST = 3,
  ND_READBACK_DROPPED = 4
};

/* CORE_READ data: the counter to read (3 is taken as 2) */
enum nd_core_counter {
  ND_CORE_STORED = 0,
  ND_CORE_LOST = 1,
  ND_CORE_DROPPED = 2
};

#endif
