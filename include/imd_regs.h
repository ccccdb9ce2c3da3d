#ifndef IMD_REGS_H
#define IMD_REGS_H

#define IMD_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define IMD_FIELD_SET(name, value) (((unsigned)(value) << name##_SHIFT) & name##_MASK)

/* GLOBAL REGISTERS */
#define IMD_REG_ID            0x0000u
#define IMD_REG_CFG0          0x0004u
#define IMD_REG_CFG1          0x0008u
#define IMD_REG_STATUS        0x000Cu
#define IMD_REG_CTRL          0x0010u
#define IMD_REG_IRQ_STATUS    0x0014u
#define IMD_REG_IRQ_ENABLE    0x0018u
#define IMD_REG_BLK_SHARED    0x0020u
#define IMD_REG_REC_SHARED    0x0024u
#define IMD_REG_PIECE_SHARED  0x0028u
#define IMD_REG_CMD           0x0030u
#define IMD_REG_CMD_HOST_LO   0x0034u
#define IMD_REG_CMD_HOST_HI   0x0038u
#define IMD_REG_CMD_REGION    0x003Cu
#define IMD_REG_CMD_STATUS    0x0040u
#define IMD_REG_BAD_TENANT    0x0044u
#define IMD_REG_STOPPED_LO    0x0048u
#define IMD_REG_STOPPED_HI    0x004Cu
#define IMD_REG_RING_ERR_LO   0x0050u
#define IMD_REG_RING_ERR_HI   0x0054u
#define IMD_REG_VERSION       0x0058u
#define IMD_REG_CFG2          0x005Cu
#define IMD_REG_CFG3          0x0060u

/* TENANT REGISTERS */
#define IMD_TENANT_BASE       0x1000u
#define IMD_TENANT_STRIDE     0x80u
#define IMD_T_REG(t, off)     (IMD_TENANT_BASE + (unsigned)(t) * IMD_TENANT_STRIDE + (off))

#define IMD_T_CTRL            0x00u
#define IMD_T_STATUS          0x04u
#define IMD_T_READ_QUANTUM    0x08u
#define IMD_T_RPT_QUANTUM     0x0Cu
#define IMD_T_CTX_LIMITS      0x10u
#define IMD_T_BLK_LIMITS      0x14u
#define IMD_T_REC_LIMITS      0x18u
#define IMD_T_PIECE_LIMITS    0x1Cu
#define IMD_T_FLOW_MAX        0x20u
#define IMD_T_RING_BASE_LO    0x24u
#define IMD_T_RING_BASE_HI    0x28u
#define IMD_T_RING_SIZE       0x2Cu
#define IMD_T_RING_TAIL       0x30u
#define IMD_T_RING_HEAD       0x34u
#define IMD_T_SLOT0           0x38u
#define IMD_T_SLOT1           0x3Cu
#define IMD_T_SLOT_REGION0    0x40u
#define IMD_T_SLOT_REGION1    0x44u

/* COUNTER PAGE, 64-bit counters, low word first */
#define IMD_CNT_BASE          0x4000u
#define IMD_CNT_STRIDE        0x100u
#define IMD_CNT_REG(t, off)   (IMD_CNT_BASE + (unsigned)(t) * IMD_CNT_STRIDE + (off))
#define IMD_CNT_HI            0x4u
#define IMD_CNT_NUM           21u

#define IMD_CNT_SEGS          0x00u
#define IMD_CNT_PIECES        0x08u
#define IMD_CNT_READS         0x10u
#define IMD_CNT_REPORTS       0x18u
#define IMD_CNT_NO_RECORD     0x20u
#define IMD_CNT_BYTES         0x28u
#define IMD_CNT_WRITTEN       0x30u
#define IMD_CNT_DROPPED       0x38u
#define IMD_CNT_STATUS0       0x40u
#define IMD_CNT_STATUS(s)     (IMD_CNT_STATUS0 + 8u * (unsigned)(s))
#define IMD_CNT_STOPS         0x90u
#define IMD_CNT_LOADS         0x98u
#define IMD_CNT_LOAD_ERRS     0xA0u

/* VALUES */
#define IMD_ID_VALUE          0x494D4431u
#define IMD_RING_LOG2_MIN     4u
#define IMD_RING_LOG2_MAX     15u

/* CFG0, CFG1, CFG2, CFG3 */
#define IMD_CFG0_LANES_SHIFT     0
#define IMD_CFG0_LANES_MASK      0x000000FFu
#define IMD_CFG0_BANKS_SHIFT     8
#define IMD_CFG0_BANKS_MASK      0x0000FF00u
#define IMD_CFG0_TENANTS_SHIFT   16
#define IMD_CFG0_TENANTS_MASK    0x00FF0000u
#define IMD_CFG0_CTX_SHIFT       24
#define IMD_CFG0_CTX_MASK        0xFF000000u
#define IMD_CFG1_FLOWS_SHIFT     0
#define IMD_CFG1_FLOWS_MASK      0x0000FFFFu
#define IMD_CFG1_BLOCKS_SHIFT    16
#define IMD_CFG1_BLOCKS_MASK     0xFFFF0000u
#define IMD_CFG2_RECORDS_SHIFT   0
#define IMD_CFG2_RECORDS_MASK    0x0000FFFFu
#define IMD_CFG2_PIECES_SHIFT    16
#define IMD_CFG2_PIECES_MASK     0xFFFF0000u
#define IMD_CFG3_RM_LINES_SHIFT  0
#define IMD_CFG3_RM_LINES_MASK   0x0000FFFFu
#define IMD_CFG3_MAX_SEG_SHIFT   16
#define IMD_CFG3_MAX_SEG_MASK    0xFFFF0000u

/* VERSION */
#define IMD_VERSION_IMAGE_SHIFT  0
#define IMD_VERSION_IMAGE_MASK   0x000000FFu
#define IMD_VERSION_MAP_SHIFT    8
#define IMD_VERSION_MAP_MASK     0x0000FF00u
#define IMD_VERSION_IMAGE        2u
#define IMD_VERSION_MAP          2u

/* STATUS, CTRL */
#define IMD_STATUS_INIT_DONE_SHIFT 0
#define IMD_STATUS_INIT_DONE_MASK  0x00000001u
#define IMD_STATUS_CMD_BUSY_SHIFT  1
#define IMD_STATUS_CMD_BUSY_MASK   0x00000002u
#define IMD_CTRL_ENABLE_SHIFT      0
#define IMD_CTRL_ENABLE_MASK       0x00000001u

/* IRQ_STATUS, IRQ_ENABLE */
#define IMD_IRQ_CMD_DONE_SHIFT   0
#define IMD_IRQ_CMD_DONE_MASK    0x00000001u
#define IMD_IRQ_STOPPED_SHIFT    1
#define IMD_IRQ_STOPPED_MASK     0x00000002u
#define IMD_IRQ_RING_ERR_SHIFT   2
#define IMD_IRQ_RING_ERR_MASK    0x00000004u
#define IMD_IRQ_SLOT_FREE_SHIFT  3
#define IMD_IRQ_SLOT_FREE_MASK   0x00000008u
#define IMD_IRQ_ALL_MASK         0x0000000Fu

/* BLK_SHARED, REC_SHARED, PIECE_SHARED */
#define IMD_SHARED_SHIFT         0
#define IMD_SHARED_MASK          0x000007FFu

/* CMD */
#define IMD_CMD_OP_SHIFT         0
#define IMD_CMD_OP_MASK          0x00000007u
#define IMD_CMD_TENANT_SHIFT     8
#define IMD_CMD_TENANT_MASK      0x00003F00u
#define IMD_CMD_SLOT_SHIFT       16
#define IMD_CMD_SLOT_MASK        0x00010000u
#define IMD_CMD_SRC_TENANT_SHIFT 24
#define IMD_CMD_SRC_TENANT_MASK  0x3F000000u
#define IMD_CMD_SRC_SLOT_SHIFT   30
#define IMD_CMD_SRC_SLOT_MASK    0x40000000u

#define IMD_CMD_OP_NONE          0u
#define IMD_CMD_OP_LOAD          1u
#define IMD_CMD_OP_ACTIVATE      2u
#define IMD_CMD_OP_ATTACH        3u
#define IMD_CMD_OP_DRAIN         4u
#define IMD_CMD_OP_RESET         5u

/* CMD_HOST_LO, line aligned */
#define IMD_CMD_HOST_LO_SHIFT    6
#define IMD_CMD_HOST_LO_MASK     0xFFFFFFC0u

/* CMD_REGION, SLOT_REGION0, SLOT_REGION1 */
#define IMD_REGION_BASE_SHIFT    0
#define IMD_REGION_BASE_MASK     0x00001FFFu
#define IMD_REGION_LIMIT_SHIFT   16
#define IMD_REGION_LIMIT_MASK    0x1FFF0000u

/* CMD_STATUS */
#define IMD_CMD_STATUS_BUSY_SHIFT   0
#define IMD_CMD_STATUS_BUSY_MASK    0x00000001u
#define IMD_CMD_STATUS_RESULT_SHIFT 4
#define IMD_CMD_STATUS_RESULT_MASK  0x000000F0u

#define IMD_CMD_OK               0u
#define IMD_CMD_SLOT_BUSY        1u
#define IMD_CMD_OVERLAP          2u
#define IMD_CMD_BAD_REGION       3u
#define IMD_CMD_DMA_ERR          4u
#define IMD_CMD_BAD_HEADER       5u
#define IMD_CMD_NOT_READY        6u
#define IMD_CMD_BAD_OP           7u
#define IMD_CMD_RESET_BUSY       8u

/* T_CTRL */
#define IMD_T_CTRL_ENABLE_SHIFT  0
#define IMD_T_CTRL_ENABLE_MASK   0x00000001u
#define IMD_T_CTRL_TRUNC_SHIFT   1
#define IMD_T_CTRL_TRUNC_MASK    0x00000002u
#define IMD_T_CTRL_RING_EN_SHIFT 2
#define IMD_T_CTRL_RING_EN_MASK  0x00000004u

/* T_STATUS */
#define IMD_T_STATUS_STOPPED_SHIFT     0
#define IMD_T_STATUS_STOPPED_MASK      0x00000001u
#define IMD_T_STATUS_RING_ERR_SHIFT    1
#define IMD_T_STATUS_RING_ERR_MASK     0x00000002u
#define IMD_T_STATUS_CUR_VALID_SHIFT   2
#define IMD_T_STATUS_CUR_VALID_MASK    0x00000004u
#define IMD_T_STATUS_CUR_SLOT_SHIFT    3
#define IMD_T_STATUS_CUR_SLOT_MASK     0x00000008u

/* T_READ_QUANTUM, T_RPT_QUANTUM */
#define IMD_T_READ_QUANTUM_SHIFT 0
#define IMD_T_READ_QUANTUM_MASK  0x0000FFFFu
#define IMD_T_RPT_QUANTUM_SHIFT  0
#define IMD_T_RPT_QUANTUM_MASK   0x000000FFu

/* T_CTX_LIMITS */
#define IMD_T_CTX_MIN_SHIFT      0
#define IMD_T_CTX_MIN_MASK       0x000000FFu
#define IMD_T_CTX_MAX_SHIFT      8
#define IMD_T_CTX_MAX_MASK       0x0000FF00u

/* T_BLK_LIMITS, T_REC_LIMITS, T_PIECE_LIMITS */
#define IMD_T_FLOOR_SHIFT        0
#define IMD_T_FLOOR_MASK         0x000007FFu
#define IMD_T_CAP_SHIFT          16
#define IMD_T_CAP_MASK           0x07FF0000u

/* T_FLOW_MAX */
#define IMD_T_FLOW_MAX_SHIFT     0
#define IMD_T_FLOW_MAX_MASK      0x00007FFFu

/* T_RING_BASE_LO, line aligned */
#define IMD_T_RING_BASE_LO_SHIFT 6
#define IMD_T_RING_BASE_LO_MASK  0xFFFFFFC0u

/* T_RING_SIZE, T_RING_TAIL, T_RING_HEAD */
#define IMD_T_RING_LOG2_SHIFT    0
#define IMD_T_RING_LOG2_MASK     0x0000000Fu
#define IMD_T_RING_PTR_SHIFT     0
#define IMD_T_RING_PTR_MASK      0x0000FFFFu

/* T_SLOT0, T_SLOT1 */
#define IMD_T_SLOT_STATE_SHIFT   0
#define IMD_T_SLOT_STATE_MASK    0x00000007u
#define IMD_T_SLOT_EPOCH_SHIFT   8
#define IMD_T_SLOT_EPOCH_MASK    0x0000FF00u
#define IMD_T_SLOT_COUNT_SHIFT   16
#define IMD_T_SLOT_COUNT_MASK    0xFFFF0000u

#define IMD_SLOT_FREE            0u
#define IMD_SLOT_LOADING         1u
#define IMD_SLOT_READY           2u
#define IMD_SLOT_ACTIVE          3u
#define IMD_SLOT_DRAINING        4u
#define IMD_SLOT_FAILED          5u

/* COMPLETION RECORD, beat 0 flags [51:44] */
#define IMD_CPL_FLAGS_SHIFT      44
#define IMD_CPL_FLAG_OPEN        0x01u
#define IMD_CPL_FLAG_CLOSE       0x02u
#define IMD_CPL_FLAG_GAP         0x04u
#define IMD_CPL_FLAG_TRUNC       0x08u
#define IMD_CPL_FLAG_RING_ERR    0x10u
#define IMD_CPL_FLAG_MIGRATE     0x20u
#define IMD_CPL_FLAG_RESET       0x40u

/* COMPLETION RECORD, beats 1 and 2, masks taken after the shift */
#define IMD_CPL_BEATS            3u
#define IMD_CPL_WRITTEN_SHIFT    0
#define IMD_CPL_DROPPED_SHIFT    32
#define IMD_CPL_COUNT_MASK       0xFFFFFFFFu
#define IMD_CPL_LEN_SHIFT        0
#define IMD_CPL_HEAD_SHIFT       16
#define IMD_CPL_LEN_MASK         0xFFFFu
#define IMD_CPL_HEAD_MASK        0xFFFFu

#endif
