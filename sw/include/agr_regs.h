#ifndef AGR_REGS_H
#define AGR_REGS_H

/* register offsets and access */
#define AGR_REG_ID                 0x0000u  /* RO */
#define AGR_REG_VERSION            0x0004u  /* RO */
#define AGR_REG_NODE               0x0008u  /* RW */
#define AGR_REG_TORUS_SIZE         0x000Cu  /* RW */
#define AGR_REG_PROTOCOL           0x0010u  /* RW */
#define AGR_REG_MISROUTE_LIMIT     0x0014u  /* RW */
#define AGR_REG_BLOCKED_TIMEOUT    0x0018u  /* RW */
#define AGR_REG_HEARTBEAT          0x001Cu  /* RW */
#define AGR_REG_LINK_DOWN_TIMEOUT  0x0020u  /* RW */
#define AGR_REG_ACK_TIMEOUT        0x0024u  /* RW */
#define AGR_REG_REPLAY_LIMIT       0x0028u  /* RW */
#define AGR_REG_RESEND_TIMEOUT     0x002Cu  /* RW */
#define AGR_REG_RECOVERY_TIMEOUT   0x0030u  /* RW */
#define AGR_REG_THROTTLE           0x0034u  /* RW */
#define AGR_REG_LINK_ENABLE        0x0040u  /* RW */
#define AGR_REG_LINK_RETRAIN       0x0044u  /* WO */
#define AGR_REG_FAULT_DECLARE      0x004Cu  /* WO */
#define AGR_REG_LINK_STATUS_BASE   0x0080u  /* RO */
#define AGR_REG_TABLE_CTRL         0x0100u  /* WO */
#define AGR_REG_TABLE_DIRS         0x0104u  /* RW */
#define AGR_REG_TABLE_ADDR         0x0108u  /* RW */
#define AGR_REG_TABLE_DATA         0x010Cu  /* RW */
#define AGR_REG_COMMIT             0x0110u  /* WO */
#define AGR_REG_TABLE_STATUS       0x0114u  /* RO */
#define AGR_REG_TABLE_EPOCH        0x0118u  /* RO */
#define AGR_REG_WINDOW             0x011Cu  /* RO */
#define AGR_REG_MAP_ADDR           0x0120u  /* RW */
#define AGR_REG_MAP_DATA           0x0124u  /* RW */
#define AGR_REG_MAP_STATUS         0x0128u  /* RO */
#define AGR_REG_DEFERRED           0x012Cu  /* RO */
#define AGR_REG_TABLE_SOURCE       0x0140u  /* RW */
#define AGR_REG_COMPUTE_START      0x0144u  /* WO */
#define AGR_REG_COMPUTE_STATUS     0x0148u  /* RO */
#define AGR_REG_COMPUTE_NODES      0x014Cu  /* RO */
#define AGR_REG_COMPUTE_CYCLES     0x0150u  /* RO */
#define AGR_REG_COMPUTE_SIGNATURE  0x0154u  /* RO */
#define AGR_REG_LOAD_INTERVAL      0x0160u  /* RW */
#define AGR_REG_LOAD_MEDIUM        0x0164u  /* RW */
#define AGR_REG_LOAD_HIGH          0x0168u  /* RW */
#define AGR_REG_SEVERITY_THRESHOLD 0x016Cu  /* RW */
#define AGR_REG_PROTOCOL_POLICY    0x0170u  /* RW */
#define AGR_REG_SELECT_STATUS      0x0174u  /* RO */
#define AGR_REG_EVENT_COUNT        0x0200u  /* RO */
#define AGR_REG_EVENT_POP          0x0204u  /* WO */
#define AGR_REG_EVENT_LOST         0x0208u  /* RW */
#define AGR_REG_EVENT_DATA0        0x0210u  /* RO */
#define AGR_REG_EVENT_DATA1        0x0214u  /* RO */
#define AGR_REG_EVENT_DATA2        0x0218u  /* RO */
#define AGR_REG_EVENT_DATA3        0x021Cu  /* RO */
#define AGR_REG_IRQ_STATUS         0x0300u  /* RW1C */
#define AGR_REG_IRQ_ENABLE         0x0304u  /* RW */
#define AGR_REG_PORT_COUNTER_BASE  0x0400u  /* RO */
#define AGR_REG_NODE_COUNTER_BASE  0x0500u  /* RO */
#define AGR_REG_RING_BASE_LO       0x0600u  /* RW */
#define AGR_REG_RING_BASE_HI       0x0604u  /* RW */
#define AGR_REG_RING_SIZE          0x0608u  /* RW */
#define AGR_REG_RING_WRITE_PTR     0x060Cu  /* RO */
#define AGR_REG_RING_READ_PTR      0x0610u  /* RO */
#define AGR_REG_DRAIN_HIGH_WATER   0x0614u  /* RW */
#define AGR_REG_DRAIN_STATUS       0x0618u  /* RO */

/* indexed registers */
#define AGR_REG_LINK_STATUS(port)  (AGR_REG_LINK_STATUS_BASE + 4u * (port))
#define AGR_REG_PORT_COUNTER(port, index) \
  (AGR_REG_PORT_COUNTER_BASE + 0x20u * (port) + 4u * (index))
#define AGR_REG_NODE_COUNTER(index) (AGR_REG_NODE_COUNTER_BASE + 4u * (index))

/* reset and fixed values, registers not named here reset to zero */
#define AGR_ID_VALUE               0x41475231u
#define AGR_VERSION_VALUE          0x00010200u
#define AGR_PROTOCOL_RESET         0x00000001u
#define AGR_MISROUTE_LIMIT_RESET   0x00000002u
#define AGR_BLOCKED_TIMEOUT_RESET  0x00000020u
#define AGR_HEARTBEAT_RESET        0x00000020u
#define AGR_LINK_DOWN_TIMEOUT_RESET 0x00000400u
#define AGR_ACK_TIMEOUT_RESET      0x00000080u
#define AGR_REPLAY_LIMIT_RESET     0x00000008u
#define AGR_RESEND_TIMEOUT_RESET   0x00000100u
#define AGR_RECOVERY_TIMEOUT_RESET 0x00001000u
#define AGR_THROTTLE_RESET         0x00040010u
#define AGR_LINK_ENABLE_RESET      0x0000003Fu
#define AGR_LINK_STATUS_RESET      0x00000002u
#define AGR_LOAD_INTERVAL_RESET    0x0000000Au
#define AGR_LOAD_MEDIUM_RESET      0x00000100u
#define AGR_LOAD_HIGH_RESET        0x00000400u
#define AGR_SEVERITY_THRESHOLD_RESET 0x00000503u
#define AGR_PROTOCOL_POLICY_RESET  0x0003EFB5u

#define AGR_NUM_TORUS_PORTS        6u
#define AGR_NUM_PORTS              8u
#define AGR_TABLE_ENTRIES          4096u
#define AGR_TABLE_PAIRS            2048u
#define AGR_EVENT_DEPTH            64u

/* ports */
#define AGR_PORT_X_PLUS            0u
#define AGR_PORT_X_MINUS           1u
#define AGR_PORT_Y_PLUS            2u
#define AGR_PORT_Y_MINUS           3u
#define AGR_PORT_Z_PLUS            4u
#define AGR_PORT_Z_MINUS           5u
#define AGR_PORT_NODE              6u
#define AGR_PORT_SERVICE           7u

/* NODE and TORUS_SIZE */
#define AGR_COORD_X_SHIFT          0u
#define AGR_COORD_X_MASK           0x0000000Fu
#define AGR_COORD_Y_SHIFT          4u
#define AGR_COORD_Y_MASK           0x000000F0u
#define AGR_COORD_Z_SHIFT          8u
#define AGR_COORD_Z_MASK           0x00000F00u
#define AGR_COORD(x, y, z) \
  ((((z) & 0xFu) << AGR_COORD_Z_SHIFT) | (((y) & 0xFu) << AGR_COORD_Y_SHIFT) | \
   (((x) & 0xFu) << AGR_COORD_X_SHIFT))

/* PROTOCOL */
#define AGR_PROTOCOL_MODE_SHIFT    0u
#define AGR_PROTOCOL_MODE_MASK     0x00000003u
#define AGR_PROTOCOL_STATIC        0u
#define AGR_PROTOCOL_UD_SEL        1u
#define AGR_PROTOCOL_THROTTLE      2u
#define AGR_PROTOCOL_FA_SEL        3u
#define AGR_PROTOCOL_AUTO_SHIFT    4u
#define AGR_PROTOCOL_AUTO_MASK     0x00000010u

/* MISROUTE_LIMIT */
#define AGR_MISROUTE_LIMIT_SHIFT   0u
#define AGR_MISROUTE_LIMIT_MASK    0x00000007u

/* time-outs, in cycles */
#define AGR_TIMEOUT_SHIFT          0u
#define AGR_TIMEOUT_MASK           0x0000FFFFu
#define AGR_REPLAY_LIMIT_SHIFT     0u
#define AGR_REPLAY_LIMIT_MASK      0x0000000Fu

/* THROTTLE */
#define AGR_THROTTLE_RATE_SHIFT    0u
#define AGR_THROTTLE_RATE_MASK     0x0000FFFFu
#define AGR_THROTTLE_BURST_SHIFT   16u
#define AGR_THROTTLE_BURST_MASK    0xFFFF0000u

/* LINK_ENABLE, LINK_RETRAIN, FAULT_DECLARE, TABLE_DIRS: one bit per torus port */
#define AGR_PORT_BIT(port)         (1u << (port))
#define AGR_TORUS_PORTS_MASK       0x0000003Fu

/* LINK_STATUS */
#define AGR_LINK_STATUS_UP_SHIFT        0u
#define AGR_LINK_STATUS_UP_MASK         0x00000001u
#define AGR_LINK_STATUS_TRAINING_SHIFT  1u
#define AGR_LINK_STATUS_TRAINING_MASK   0x00000002u
#define AGR_LINK_STATUS_CAUSE_SHIFT     2u
#define AGR_LINK_STATUS_CAUSE_MASK      0x0000000Cu
#define AGR_LINK_CAUSE_LOSS_OF_SIGNAL   0u
#define AGR_LINK_CAUSE_TIMEOUT          1u
#define AGR_LINK_CAUSE_REPLAY_LIMIT     2u
#define AGR_LINK_CAUSE_SOFTWARE         3u

/* TABLE_CTRL */
#define AGR_TABLE_CTRL_BEGIN_SHIFT      0u
#define AGR_TABLE_CTRL_BEGIN_MASK       0x00000001u
#define AGR_TABLE_CTRL_FINISH_SHIFT     1u
#define AGR_TABLE_CTRL_FINISH_MASK      0x00000002u
#define AGR_TABLE_CTRL_EPOCH_SHIFT      8u
#define AGR_TABLE_CTRL_EPOCH_MASK       0x0000FF00u
#define AGR_TABLE_CTRL_BEGIN_EPOCH(epoch) \
  (AGR_TABLE_CTRL_BEGIN_MASK | (((epoch) & 0xFFu) << AGR_TABLE_CTRL_EPOCH_SHIFT))

/* TABLE_ADDR */
#define AGR_TABLE_ADDR_PAIR_SHIFT       0u
#define AGR_TABLE_ADDR_PAIR_MASK        0x000007FFu

/* TABLE_DATA */
#define AGR_TABLE_DATA_ENTRY0_SHIFT     0u
#define AGR_TABLE_DATA_ENTRY0_MASK      0x000003FFu
#define AGR_TABLE_DATA_ENTRY1_SHIFT     16u
#define AGR_TABLE_DATA_ENTRY1_MASK      0x03FF0000u

/* one table entry inside TABLE_DATA */
#define AGR_ENTRY_UP_PORT_SHIFT         0u
#define AGR_ENTRY_UP_PORT_MASK          0x007u
#define AGR_ENTRY_DOWN_PORT_SHIFT       3u
#define AGR_ENTRY_DOWN_PORT_MASK        0x038u
#define AGR_ENTRY_DOWN_VALID_SHIFT      6u
#define AGR_ENTRY_DOWN_VALID_MASK       0x040u
#define AGR_ENTRY_REACHABLE_SHIFT       7u
#define AGR_ENTRY_REACHABLE_MASK        0x080u
#define AGR_ENTRY_DRAIN_SHIFT           8u
#define AGR_ENTRY_DRAIN_MASK            0x100u
#define AGR_ENTRY_PARITY_SHIFT          9u
#define AGR_ENTRY_PARITY_MASK           0x200u
#define AGR_ENTRY_MASK                  0x3FFu
#define AGR_ENTRY(up, down, down_valid, reachable) \
  ((((up) & 0x7u) << AGR_ENTRY_UP_PORT_SHIFT) | (((down) & 0x7u) << AGR_ENTRY_DOWN_PORT_SHIFT) | \
   (((down_valid) & 0x1u) << AGR_ENTRY_DOWN_VALID_SHIFT) | \
   (((reachable) & 0x1u) << AGR_ENTRY_REACHABLE_SHIFT))
#define AGR_TABLE_DATA(entry0, entry1) \
  ((((entry0) & AGR_ENTRY_MASK) << AGR_TABLE_DATA_ENTRY0_SHIFT) | \
   (((entry1) & AGR_ENTRY_MASK) << AGR_TABLE_DATA_ENTRY1_SHIFT))

/* TABLE_EPOCH, 8-bit epoch numbers */
#define AGR_TABLE_EPOCH_ACTIVE_SHIFT    0u
#define AGR_TABLE_EPOCH_ACTIVE_MASK     0x000000FFu
#define AGR_TABLE_EPOCH_OTHER_SHIFT     8u
#define AGR_TABLE_EPOCH_OTHER_MASK      0x0000FF00u

/* WINDOW, reconfiguration window state */
#define AGR_WINDOW_OPEN_SHIFT           0u
#define AGR_WINDOW_OPEN_MASK            0x00000001u
#define AGR_WINDOW_FLOOD_BUSY_SHIFT     1u
#define AGR_WINDOW_FLOOD_BUSY_MASK      0x00000002u
#define AGR_WINDOW_PENDING_VALID_SHIFT  2u
#define AGR_WINDOW_PENDING_VALID_MASK   0x00000004u
#define AGR_WINDOW_PROTOCOL_SHIFT       4u
#define AGR_WINDOW_PROTOCOL_MASK        0x00000030u
#define AGR_WINDOW_PENDING_SHIFT        8u
#define AGR_WINDOW_PENDING_MASK         0x0000FF00u

/* MAP_ADDR, the row is a node identifier */
#define AGR_MAP_ADDR_ROW_SHIFT          0u
#define AGR_MAP_ADDR_ROW_MASK           0x00000FFFu
#define AGR_MAP_ADDR_PORT_SHIFT         16u
#define AGR_MAP_ADDR_PORT_MASK          0x00070000u
#define AGR_MAP_ADDR(row, port) \
  ((((row) & 0xFFFu) << AGR_MAP_ADDR_ROW_SHIFT) | (((port) & 0x7u) << AGR_MAP_ADDR_PORT_SHIFT))

/* MAP_DATA, one port's field of a link map row: link part (EPOCH, PENDING, DOWN) and origin
   part (ORIGIN, NOTICE_EPOCH, FAULT, LAST_SEQ, OWED) */
#define AGR_MAP_DATA_EPOCH_SHIFT        0u
#define AGR_MAP_DATA_EPOCH_MASK         0x000000FFu
#define AGR_MAP_DATA_ORIGIN_SHIFT       8u
#define AGR_MAP_DATA_ORIGIN_MASK        0x00000100u
#define AGR_MAP_DATA_PENDING_SHIFT      9u
#define AGR_MAP_DATA_PENDING_MASK       0x00000200u
#define AGR_MAP_DATA_DOWN_SHIFT         10u
#define AGR_MAP_DATA_DOWN_MASK          0x00000400u
#define AGR_MAP_DATA_NOTICE_EPOCH_SHIFT 11u
#define AGR_MAP_DATA_NOTICE_EPOCH_MASK  0x0007F800u
#define AGR_MAP_DATA_FAULT_SHIFT        19u
#define AGR_MAP_DATA_FAULT_MASK         0x00180000u
#define AGR_MAP_DATA_LAST_SEQ_SHIFT     21u
#define AGR_MAP_DATA_LAST_SEQ_MASK      0x1FE00000u
#define AGR_MAP_DATA_OWED_SHIFT         29u
#define AGR_MAP_DATA_OWED_MASK          0x20000000u
#define AGR_MAP_DATA_LINK_MASK          0x000006FFu
#define AGR_MAP_DATA_MASK               0x3FFFFFFFu

/* MAP_STATUS */
#define AGR_MAP_STATUS_SWEEP_SHIFT      0u
#define AGR_MAP_STATUS_SWEEP_MASK       0x00000001u

/* DEFERRED, notices taken into the deferral queue, wrapping */
#define AGR_DEFERRED_COUNT_SHIFT        0u
#define AGR_DEFERRED_COUNT_MASK         0xFFFFFFFFu

/* TABLE_SOURCE */
#define AGR_TABLE_SOURCE_HARDWARE_SHIFT 0u
#define AGR_TABLE_SOURCE_HARDWARE_MASK  0x00000001u

/* COMPUTE_START */
#define AGR_COMPUTE_START_EPOCH_SHIFT   0u
#define AGR_COMPUTE_START_EPOCH_MASK    0x000000FFu

/* COMPUTE_STATUS */
#define AGR_COMPUTE_STATUS_BUSY_SHIFT     0u
#define AGR_COMPUTE_STATUS_BUSY_MASK      0x00000001u
#define AGR_COMPUTE_STATUS_READY_SHIFT    1u
#define AGR_COMPUTE_STATUS_READY_MASK     0x00000002u
#define AGR_COMPUTE_STATUS_REFUSED_SHIFT  2u
#define AGR_COMPUTE_STATUS_REFUSED_MASK   0x00000004u
#define AGR_COMPUTE_STATUS_EPOCH_SHIFT    8u
#define AGR_COMPUTE_STATUS_EPOCH_MASK     0x0000FF00u
#define AGR_COMPUTE_STATUS_RESTARTS_SHIFT 16u
#define AGR_COMPUTE_STATUS_RESTARTS_MASK  0xFFFF0000u

/* COMPUTE_NODES, COMPUTE_CYCLES, COMPUTE_SIGNATURE */
#define AGR_COMPUTE_NODES_SHIFT         0u
#define AGR_COMPUTE_NODES_MASK          0x00001FFFu
#define AGR_COMPUTE_CYCLES_SHIFT        0u
#define AGR_COMPUTE_CYCLES_MASK         0x00FFFFFFu
#define AGR_COMPUTE_SIGNATURE_SHIFT     0u
#define AGR_COMPUTE_SIGNATURE_MASK      0xFFFFFFFFu

/* LOAD_INTERVAL, LOAD_MEDIUM, LOAD_HIGH */
#define AGR_LOAD_INTERVAL_K_SHIFT       0u
#define AGR_LOAD_INTERVAL_K_MASK        0x0000001Fu
#define AGR_LOAD_INTERVAL_K_MIN         8u
#define AGR_LOAD_INTERVAL_K_MAX         16u
#define AGR_LOAD_FLITS_SHIFT            0u
#define AGR_LOAD_FLITS_MASK             0x0007FFFFu

/* SEVERITY_THRESHOLD */
#define AGR_SEVERITY_MODERATE_SHIFT     0u
#define AGR_SEVERITY_MODERATE_MASK      0x000000FFu
#define AGR_SEVERITY_SEVERE_SHIFT       8u
#define AGR_SEVERITY_SEVERE_MASK        0x0000FF00u
#define AGR_NOTICE_COUNT_MAX            255u

/* PROTOCOL_POLICY, one protocol per load class and severity */
#define AGR_NUM_LOAD_CLASSES            3u
#define AGR_NUM_SEVERITIES              3u
#define AGR_POLICY_INDEX(load_class, severity) (3u * (load_class) + (severity))
#define AGR_POLICY_SHIFT(load_class, severity) (2u * AGR_POLICY_INDEX(load_class, severity))
#define AGR_POLICY_MASK(load_class, severity)  (3u << AGR_POLICY_SHIFT(load_class, severity))

/* SELECT_STATUS */
#define AGR_SELECT_STATUS_LOAD_COUNT_SHIFT  0u
#define AGR_SELECT_STATUS_LOAD_COUNT_MASK   0x0007FFFFu
#define AGR_SELECT_STATUS_LOAD_CLASS_SHIFT  20u
#define AGR_SELECT_STATUS_LOAD_CLASS_MASK   0x00300000u
#define AGR_SELECT_STATUS_SEVERITY_SHIFT    24u
#define AGR_SELECT_STATUS_SEVERITY_MASK     0x03000000u
#define AGR_SELECT_STATUS_PROTOCOL_SHIFT    28u
#define AGR_SELECT_STATUS_PROTOCOL_MASK     0x30000000u
#define AGR_SELECT_STATUS_MEASURED_SHIFT    31u
#define AGR_SELECT_STATUS_MEASURED_MASK     0x80000000u

/* protocol selector event, kind WINDOW_OPEN from source 18 */
#define AGR_CHOICE_AT_OPENING           0u
#define AGR_CHOICE_AT_RISE              1u
#define AGR_CHOICE_PROTOCOL_SHIFT       0u
#define AGR_CHOICE_PROTOCOL_MASK        0x03u
#define AGR_CHOICE_LOAD_CLASS_SHIFT     2u
#define AGR_CHOICE_LOAD_CLASS_MASK      0x0Cu
#define AGR_CHOICE_SEVERITY_SHIFT       4u
#define AGR_CHOICE_SEVERITY_MASK        0x30u
#define AGR_CHOICE_QUEUE_DEPTH          4u

/* COMMIT */
#define AGR_COMMIT_EPOCH_SHIFT          0u
#define AGR_COMMIT_EPOCH_MASK           0x000000FFu

/* TABLE_STATUS */
#define AGR_TABLE_STATUS_ACTIVE_VALID_SHIFT    0u
#define AGR_TABLE_STATUS_ACTIVE_VALID_MASK     0x00000001u
#define AGR_TABLE_STATUS_ACTIVE_BANK_SHIFT     1u
#define AGR_TABLE_STATUS_ACTIVE_BANK_MASK      0x00000002u
#define AGR_TABLE_STATUS_ACTIVE_EPOCH_SHIFT    4u
#define AGR_TABLE_STATUS_ACTIVE_EPOCH_MASK     0x00000030u
#define AGR_TABLE_STATUS_OTHER_STATE_SHIFT     8u
#define AGR_TABLE_STATUS_OTHER_STATE_MASK      0x00000300u
#define AGR_TABLE_STATUS_OTHER_EPOCH_SHIFT     12u
#define AGR_TABLE_STATUS_OTHER_EPOCH_MASK      0x00003000u
#define AGR_TABLE_STATUS_COMMIT_REFUSED_SHIFT  16u
#define AGR_TABLE_STATUS_COMMIT_REFUSED_MASK   0x00010000u
#define AGR_TABLE_STATUS_BEGIN_REFUSED_SHIFT   17u
#define AGR_TABLE_STATUS_BEGIN_REFUSED_MASK    0x00020000u
#define AGR_TABLE_STATUS_ACTIVE_DIRS_SHIFT     24u
#define AGR_TABLE_STATUS_ACTIVE_DIRS_MASK      0x3F000000u

/* bank states in TABLE_STATUS.OTHER_STATE */
#define AGR_BANK_IDLE                   0u
#define AGR_BANK_WRITING                1u
#define AGR_BANK_READY                  2u
#define AGR_BANK_ACTIVE                 3u

/* EVENT_COUNT, EVENT_LOST */
#define AGR_EVENT_COUNT_SHIFT           0u
#define AGR_EVENT_COUNT_MASK            0x0000007Fu
#define AGR_EVENT_LOST_SHIFT            0u
#define AGR_EVENT_LOST_MASK             0x0000FFFFu

/* EVENT_DATA0 */
#define AGR_EVENT_KIND_SHIFT            0u
#define AGR_EVENT_KIND_MASK             0x0000000Fu
#define AGR_EVENT_PORT_SHIFT            4u
#define AGR_EVENT_PORT_MASK             0x00000070u
#define AGR_EVENT_EPOCH_SHIFT           8u
#define AGR_EVENT_EPOCH_MASK            0x0000FF00u
#define AGR_EVENT_INFO_SHIFT            16u
#define AGR_EVENT_INFO_MASK             0x007F0000u
#define AGR_EVENT_SOURCE_SHIFT          24u
#define AGR_EVENT_SOURCE_MASK           0x1F000000u

/* event kinds */
#define AGR_EVENT_NONE                  0u
#define AGR_EVENT_LINK_DOWN             1u
#define AGR_EVENT_NOTICE                2u
#define AGR_EVENT_WINDOW_OPEN           3u
#define AGR_EVENT_WINDOW_CLOSE          4u
#define AGR_EVENT_COMMIT                5u
#define AGR_EVENT_DRAIN                 6u
#define AGR_EVENT_CUT                   7u
#define AGR_EVENT_UNREACHABLE           8u
#define AGR_EVENT_MERGE                 9u
#define AGR_EVENT_AXI_ERROR             10u
#define AGR_EVENT_POISON_DROP           11u
#define AGR_EVENT_RANGE_DROP            12u
#define AGR_EVENT_COMMIT_REFUSED        13u
#define AGR_EVENT_LINK_UP               14u
#define AGR_EVENT_BEGIN_REFUSED         15u

/* INFO of a NOTICE event */
#define AGR_NOTICE_DECLARED             0u
#define AGR_NOTICE_RECEIVED             1u
#define AGR_NOTICE_RESENT               2u
#define AGR_NOTICE_RECORD_FULL          3u
#define AGR_NOTICE_LOOKUP_BUSY          4u
#define AGR_NOTICE_RESTART              5u
#define AGR_NOTICE_DEFERRED             6u

/* event sources */
#define AGR_EVENT_SRC_LINK(port)        (0u + (port))
#define AGR_EVENT_SRC_INPUT(port)       (6u + (port))
#define AGR_EVENT_SRC_INJECT            12u
#define AGR_EVENT_SRC_EJECT             13u
#define AGR_EVENT_SRC_DRAIN             14u
#define AGR_EVENT_SRC_TABLE             15u
#define AGR_EVENT_SRC_CONTROL           16u
#define AGR_EVENT_SRC_COMPUTE           17u
#define AGR_EVENT_SRC_SELECT            18u
#define AGR_NUM_EVENT_SRCS              19u

/* IRQ_STATUS and IRQ_ENABLE */
#define AGR_IRQ_LOST_SHIFT              0u
#define AGR_IRQ_LOST_MASK               0x00000001u
#define AGR_IRQ_KIND(kind)              (1u << (kind))
#define AGR_IRQ_ALL_MASK                0x0000FFFFu

/* port counter indices */
#define AGR_PORT_COUNT_FLIT_IN          0u
#define AGR_PORT_COUNT_FLIT_OUT         1u
#define AGR_PORT_COUNT_CRC_ERROR        2u
#define AGR_PORT_COUNT_REPLAY           3u
#define AGR_PORT_COUNT_LINK_DOWN        4u
#define AGR_NUM_PORT_COUNTERS           5u

/* node counter indices */
#define AGR_NODE_COUNT_INJECTED         0u
#define AGR_NODE_COUNT_EJECTED          1u
#define AGR_NODE_COUNT_POISON_DROP      2u
#define AGR_NODE_COUNT_RANGE_DROP       3u
#define AGR_NODE_COUNT_UNREACHABLE      4u
#define AGR_NODE_COUNT_DRAINED          5u
#define AGR_NODE_COUNT_RING_LOST        6u
#define AGR_NUM_NODE_COUNTERS           7u

/* drain ring */
#define AGR_RING_BASE_LO_SHIFT          9u
#define AGR_RING_BASE_LO_MASK           0xFFFFFE00u
#define AGR_RING_BASE_HI_SHIFT          0u
#define AGR_RING_BASE_HI_MASK           0x0000FFFFu
#define AGR_RING_SIZE_SHIFT             0u
#define AGR_RING_SIZE_MASK              0x0000FFFFu
#define AGR_RING_PTR_SHIFT              0u
#define AGR_RING_PTR_MASK               0x0000FFFFu
#define AGR_RING_SLOT_BYTES             512u

/* drain buffer */
#define AGR_DRAIN_HIGH_WATER_SHIFT      0u
#define AGR_DRAIN_HIGH_WATER_MASK       0x0000FFFFu
#define AGR_DRAIN_HIGH_WATER_RESET      2048u
#define AGR_DRAIN_STATUS_FLITS_SHIFT    0u
#define AGR_DRAIN_STATUS_FLITS_MASK     0x00000FFFu
#define AGR_DRAIN_STATUS_PACKETS_SHIFT  12u
#define AGR_DRAIN_STATUS_PACKETS_MASK   0x003FF000u
#define AGR_DRAIN_STATUS_RING_FULL_SHIFT 30u
#define AGR_DRAIN_STATUS_RING_FULL_MASK 0x40000000u
#define AGR_DRAIN_STATUS_SPILL_SHIFT    31u
#define AGR_DRAIN_STATUS_SPILL_MASK     0x80000000u
#define AGR_DRAIN_FLITS                 3072u

/* INFO of DRAIN events from the drain unit */
#define AGR_DRAIN_INFO_SPILL            1u
#define AGR_DRAIN_INFO_NO_CREDIT        2u

/* INFO of LINK_DOWN events */
#define AGR_LINK_DOWN_INFO_CAUSE_SHIFT  0u
#define AGR_LINK_DOWN_INFO_CAUSE_MASK   0x03u
#define AGR_LINK_DOWN_INFO_FAR_END      0x04u

/* INFO of DRAIN, CUT and UNREACHABLE events from an input, and of CUT events from a link */
#define AGR_INFO_CHANNEL_SHIFT          0u
#define AGR_INFO_CHANNEL_MASK           0x07u
#define AGR_INPUT_DRAIN_EPOCH_RULE      0x08u
#define AGR_INPUT_DRAIN_WINDOW          0x10u
#define AGR_LINK_CUT_LOOPED_BACK        0x08u

/* INFO of COMMIT, COMMIT_REFUSED and BEGIN_REFUSED events */
#define AGR_COMMIT_INFO_BANK_SHIFT      0u
#define AGR_COMMIT_INFO_BANK_MASK       0x01u
#define AGR_COMMIT_REFUSED_STATE_SHIFT  0u
#define AGR_COMMIT_REFUSED_STATE_MASK   0x03u
#define AGR_COMMIT_REFUSED_EPOCH_SHIFT  2u
#define AGR_COMMIT_REFUSED_EPOCH_MASK   0x7Cu
#define AGR_BEGIN_REFUSED_EPOCH_SHIFT   0u
#define AGR_BEGIN_REFUSED_EPOCH_MASK    0x7Fu

/* INFO of BEGIN_REFUSED events from the compute unit, the cause of a refused start */
#define AGR_START_REFUSED_EPOCH         1u
#define AGR_START_REFUSED_BUSY          2u
#define AGR_START_REFUSED_APB_WRITING   3u

/* INFO of RANGE_DROP events */
#define AGR_RANGE_DROP_OUT_OF_RANGE     0u
#define AGR_RANGE_DROP_TOO_LONG         1u

/* INFO of AXI_ERROR events */
#define AGR_AXI_ERROR_RESP_MASK         0x03u
#define AGR_AXI_ERROR_READ              0x04u
#define AGR_AXI_ERROR_BAD_LENGTH        0x08u

/* field helpers */
#define AGR_FIELD_GET(value, name)      (((value) & name##_MASK) >> name##_SHIFT)
#define AGR_FIELD_PREP(field, name)     (((field) << name##_SHIFT) & name##_MASK)

#endif
