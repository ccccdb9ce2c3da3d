#include <string.h>
#include "imd_regs.h"

/* Register header seen from the testbench. The bench checks these values
   against imd_pkg and uses the field layouts to build its model. */

typedef struct {
  const char *name;
  unsigned value;
} hdr_const_t;

typedef struct {
  const char *name;
  unsigned mask;
  unsigned shift;
} hdr_field_t;

#ifdef __cplusplus
extern "C" {
#endif

#define C(n) {#n, n}
#define F(n) {#n, n##_MASK, n##_SHIFT}

static const hdr_const_t consts[] = {
  C(IMD_REG_ID), C(IMD_REG_CFG0), C(IMD_REG_CFG1), C(IMD_REG_STATUS), C(IMD_REG_CTRL),
  C(IMD_REG_IRQ_STATUS), C(IMD_REG_IRQ_ENABLE), C(IMD_REG_BLK_SHARED), C(IMD_REG_REC_SHARED),
  C(IMD_REG_PIECE_SHARED), C(IMD_REG_CMD), C(IMD_REG_CMD_HOST_LO), C(IMD_REG_CMD_HOST_HI),
  C(IMD_REG_CMD_REGION), C(IMD_REG_CMD_STATUS), C(IMD_REG_BAD_TENANT), C(IMD_REG_STOPPED_LO),
  C(IMD_REG_STOPPED_HI), C(IMD_REG_RING_ERR_LO), C(IMD_REG_RING_ERR_HI),
  C(IMD_REG_VERSION), C(IMD_REG_CFG2), C(IMD_REG_CFG3),
  C(IMD_VERSION_IMAGE), C(IMD_VERSION_MAP),
  C(IMD_TENANT_BASE), C(IMD_TENANT_STRIDE),
  C(IMD_T_CTRL), C(IMD_T_STATUS), C(IMD_T_READ_QUANTUM), C(IMD_T_RPT_QUANTUM),
  C(IMD_T_CTX_LIMITS), C(IMD_T_BLK_LIMITS), C(IMD_T_REC_LIMITS), C(IMD_T_PIECE_LIMITS),
  C(IMD_T_FLOW_MAX), C(IMD_T_RING_BASE_LO), C(IMD_T_RING_BASE_HI), C(IMD_T_RING_SIZE),
  C(IMD_T_RING_TAIL), C(IMD_T_RING_HEAD), C(IMD_T_SLOT0), C(IMD_T_SLOT1),
  C(IMD_T_SLOT_REGION0), C(IMD_T_SLOT_REGION1),
  C(IMD_CNT_BASE), C(IMD_CNT_STRIDE), C(IMD_CNT_HI), C(IMD_CNT_NUM),
  C(IMD_CNT_SEGS), C(IMD_CNT_PIECES), C(IMD_CNT_READS), C(IMD_CNT_REPORTS),
  C(IMD_CNT_NO_RECORD), C(IMD_CNT_BYTES), C(IMD_CNT_WRITTEN), C(IMD_CNT_DROPPED),
  C(IMD_CNT_STATUS0), C(IMD_CNT_STOPS), C(IMD_CNT_LOADS), C(IMD_CNT_LOAD_ERRS),
  C(IMD_ID_VALUE), C(IMD_RING_LOG2_MIN), C(IMD_RING_LOG2_MAX),
  C(IMD_CMD_OP_NONE), C(IMD_CMD_OP_LOAD), C(IMD_CMD_OP_ACTIVATE), C(IMD_CMD_OP_ATTACH),
  C(IMD_CMD_OP_DRAIN), C(IMD_CMD_OP_RESET),
  C(IMD_CMD_OK), C(IMD_CMD_SLOT_BUSY), C(IMD_CMD_OVERLAP), C(IMD_CMD_BAD_REGION),
  C(IMD_CMD_DMA_ERR), C(IMD_CMD_BAD_HEADER), C(IMD_CMD_NOT_READY), C(IMD_CMD_BAD_OP),
  C(IMD_CMD_RESET_BUSY),
  C(IMD_SLOT_FREE), C(IMD_SLOT_LOADING), C(IMD_SLOT_READY), C(IMD_SLOT_ACTIVE),
  C(IMD_SLOT_DRAINING), C(IMD_SLOT_FAILED), C(IMD_IRQ_ALL_MASK),
  C(IMD_CPL_FLAGS_SHIFT), C(IMD_CPL_BEATS), C(IMD_CPL_WRITTEN_SHIFT), C(IMD_CPL_DROPPED_SHIFT),
  C(IMD_CPL_COUNT_MASK), C(IMD_CPL_LEN_SHIFT), C(IMD_CPL_HEAD_SHIFT), C(IMD_CPL_LEN_MASK),
  C(IMD_CPL_HEAD_MASK),
  {"T_REG_3_RING_TAIL", IMD_T_REG(3, IMD_T_RING_TAIL)},
  {"CNT_REG_5_STATUS9_HI", IMD_CNT_REG(5, IMD_CNT_STATUS(9)) + IMD_CNT_HI},
  {"FIELD_GET_TENANT", IMD_FIELD_GET(0x12345678u, IMD_CMD_TENANT)},
  {"FIELD_SET_LIMIT", IMD_FIELD_SET(IMD_REGION_LIMIT, 0x1ABCu)},
};

static const hdr_field_t fields[] = {
  F(IMD_CFG0_LANES), F(IMD_CFG0_BANKS), F(IMD_CFG0_TENANTS), F(IMD_CFG0_CTX),
  F(IMD_CFG1_FLOWS), F(IMD_CFG1_BLOCKS), F(IMD_CFG2_RECORDS), F(IMD_CFG2_PIECES),
  F(IMD_CFG3_RM_LINES), F(IMD_CFG3_MAX_SEG), F(IMD_VERSION_IMAGE), F(IMD_VERSION_MAP),
  F(IMD_STATUS_INIT_DONE), F(IMD_STATUS_CMD_BUSY), F(IMD_CTRL_ENABLE),
  F(IMD_IRQ_CMD_DONE), F(IMD_IRQ_STOPPED), F(IMD_IRQ_RING_ERR), F(IMD_IRQ_SLOT_FREE),
  F(IMD_SHARED),
  F(IMD_CMD_OP), F(IMD_CMD_TENANT), F(IMD_CMD_SLOT), F(IMD_CMD_SRC_TENANT), F(IMD_CMD_SRC_SLOT),
  F(IMD_CMD_HOST_LO), F(IMD_REGION_BASE), F(IMD_REGION_LIMIT),
  F(IMD_CMD_STATUS_BUSY), F(IMD_CMD_STATUS_RESULT),
  F(IMD_T_CTRL_ENABLE), F(IMD_T_CTRL_TRUNC), F(IMD_T_CTRL_RING_EN),
  F(IMD_T_STATUS_STOPPED), F(IMD_T_STATUS_RING_ERR), F(IMD_T_STATUS_CUR_VALID),
  F(IMD_T_STATUS_CUR_SLOT),
  F(IMD_T_READ_QUANTUM), F(IMD_T_RPT_QUANTUM), F(IMD_T_CTX_MIN), F(IMD_T_CTX_MAX),
  F(IMD_T_FLOOR), F(IMD_T_CAP), F(IMD_T_FLOW_MAX), F(IMD_T_RING_BASE_LO),
  F(IMD_T_RING_LOG2), F(IMD_T_RING_PTR),
  F(IMD_T_SLOT_STATE), F(IMD_T_SLOT_EPOCH), F(IMD_T_SLOT_COUNT),
};

/* Returns the constant, or sets *found to 0. */
unsigned hdr_const(const char *name, int *found) {
  for (unsigned i = 0; i < sizeof(consts) / sizeof(consts[0]); i++) {
    if (strcmp(consts[i].name, name) == 0) {
      *found = 1;
      return consts[i].value;
    }
  }
  *found = 0;
  return 0;
}

static const hdr_field_t *find_field(const char *name) {
  for (unsigned i = 0; i < sizeof(fields) / sizeof(fields[0]); i++) {
    if (strcmp(fields[i].name, name) == 0) {
      return &fields[i];
    }
  }
  return 0;
}

int hdr_has_field(const char *name) {
  return find_field(name) != 0;
}

unsigned hdr_mask(const char *name) {
  const hdr_field_t *f = find_field(name);
  return f ? f->mask : 0;
}

unsigned hdr_get(const char *name, unsigned reg) {
  const hdr_field_t *f = find_field(name);
  return f ? (reg & f->mask) >> f->shift : 0xDEADBEEFu;
}

unsigned hdr_set(const char *name, unsigned value) {
  const hdr_field_t *f = find_field(name);
  return f ? (value << f->shift) & f->mask : 0;
}

#ifdef __cplusplus
}
#endif
