/* =============================================================================
 * agt_regs_dpi.c : register header offsets and fields for the testbench
 * ============================================================================= */

#include <string.h>

#include "../../sw/agt_regs.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------- */
typedef struct {
  const char *name;
  unsigned    base;
  unsigned    stride;
} agt_hdr_reg_t;

/* Indexed registers give the offsets of index 0 and 1, so the stride is the
 * header's own. */
#define AGT_REG(n)     {#n, AGT_##n, 0u}
#define AGT_REG_IX(n)  {#n, AGT_##n(0), AGT_##n(1) - AGT_##n(0)}

static const agt_hdr_reg_t agt_hdr_regs[] = {
  AGT_REG(ID),
  AGT_REG(STATUS),
  AGT_REG(IRQ_STATUS),
  AGT_REG(IRQ_ENABLE),
  AGT_REG(FLOW_COUNT),
  AGT_REG(MTU),
  AGT_REG(SHARED_CELLS),
  AGT_REG(PORT_MAX_RATE),
  AGT_REG(PORT_MAX_BURST),
  AGT_REG(FLUSH_CTRL),
  AGT_REG(ECC_CORR_COUNT),
  AGT_REG(FREE_CELLS),
  AGT_REG(SHARED_USED),
  AGT_REG(TIME),
  AGT_REG_IX(ERR_COUNT),
  AGT_REG(ECC_FATAL_COUNT),
  AGT_REG(ECC_INJECT),
  AGT_REG(ECC_CORR_CAPT),
  AGT_REG(ECC_FATAL_CAPT),
  AGT_REG(AUDIT_CTRL),
  AGT_REG(AUDIT_STATUS),
  AGT_REG(AUDIT_CELL),
  AGT_REG(AUDIT_COUNT),
  AGT_REG(AUDIT_FREE),
  AGT_REG(AUDIT_OWNED),
  AGT_REG(AUDIT_CHARGED),
  AGT_REG_IX(CLASS_CFG),
  AGT_REG_IX(MIN_CELLS),
  AGT_REG_IX(HDRM_CELLS),
  AGT_REG_IX(ECN_CELLS),
  AGT_REG_IX(XON_OFFSET),
  AGT_REG_IX(CONST_VALUE),
  AGT_REG_IX(MIN_RATE),
  AGT_REG_IX(MIN_BURST),
  AGT_REG_IX(MAX_RATE),
  AGT_REG_IX(MAX_BURST),
  AGT_REG_IX(OCC_CELLS),
  AGT_REG_IX(HDRM_USED),
  AGT_REG_IX(CLASS_PKTS_IN),
  AGT_REG_IX(CLASS_BYTES_IN),
  AGT_REG_IX(CLASS_PKTS_OUT),
  AGT_REG_IX(CLASS_BYTES_OUT),
  AGT_REG_IX(CLASS_DROPS),
  AGT_REG_IX(CLASS_CE_MARKS),
  AGT_REG_IX(CLASS_XOFF_EVENTS),
  AGT_REG_IX(SRC_PKTS_IN),
  AGT_REG_IX(SRC_BYTES_IN),
  AGT_REG_IX(SRC_DROPS),
  AGT_REG_IX(SRC_ERR_DROPS),
  AGT_REG_IX(FLOW_BYTES),
  AGT_REG_IX(FLOW_CFG),
  AGT_REG_IX(PACE_INTERVAL)
};

/* Offset of register `name`, index `index`, through the header's own macro
 * for indices 0 and 1. The tier table takes index 32c + t. Returns 0 for a
 * name the header does not define. */
int agt_hdr_addr(const char *name, int index, int *addr)
{
  unsigned i;
  if (strcmp(name, "INV_WEIGHT") == 0) {
    *addr = (int)AGT_INV_WEIGHT((unsigned)index / AGT_MAX_TIERS, (unsigned)index % AGT_MAX_TIERS);
    return 1;
  }
  for (i = 0; i < sizeof(agt_hdr_regs) / sizeof(agt_hdr_regs[0]); i++)
    if (strcmp(name, agt_hdr_regs[i].name) == 0) {
      *addr = (int)(agt_hdr_regs[i].base + agt_hdr_regs[i].stride * (unsigned)index);
      return 1;
    }
  *addr = -1;
  return 0;
}

/* -----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------- */
typedef struct {
  const char *name;
  int         shift;
  unsigned    mask;
} agt_hdr_field_t;

#define AGT_FLD(n)  {#n, AGT_##n##_SHIFT, AGT_##n##_MASK}

static const agt_hdr_field_t agt_hdr_fields[] = {
  AGT_FLD(STATUS_INIT_DONE),
  AGT_FLD(STATUS_FATAL),
  AGT_FLD(STATUS_FLUSH_BUSY),
  AGT_FLD(STATUS_FLUSH_DONE),
  AGT_FLD(IRQ_ECC_CORR),
  AGT_FLD(IRQ_ECC_FATAL),
  AGT_FLD(IRQ_FLUSH_DONE),
  AGT_FLD(IRQ_AUDIT),
  AGT_FLD(IRQ_AUDIT_DONE),
  AGT_FLD(FLOW_COUNT),
  AGT_FLD(MTU),
  AGT_FLD(SHARED_CELLS),
  AGT_FLD(PORT_MAX_RATE),
  AGT_FLD(PORT_MAX_BURST),
  AGT_FLD(FREE_CELLS),
  AGT_FLD(SHARED_USED),
  AGT_FLD(FLUSH_CTRL_FLOW),
  AGT_FLD(FLUSH_CTRL_MODE),
  AGT_FLD(ECC_INJECT_MEM),
  AGT_FLD(ECC_INJECT_DOUBLE),
  AGT_FLD(ECC_INJECT_BIT),
  AGT_FLD(ECC_INJECT_BIT2),
  AGT_FLD(ECC_INJECT_ARM),
  AGT_FLD(ECC_CAPT_ADDR),
  AGT_FLD(ECC_CAPT_SYNDROME),
  AGT_FLD(ECC_CAPT_MEM),
  AGT_FLD(ECC_CAPT_VALID),
  AGT_FLD(AUDIT_CTRL_CHECK),
  AGT_FLD(AUDIT_CTRL_IDLE),
  AGT_FLD(AUDIT_STATUS_DOUBLE_FREE),
  AGT_FLD(AUDIT_STATUS_DOUBLE_ALLOC),
  AGT_FLD(AUDIT_STATUS_LOST),
  AGT_FLD(AUDIT_STATUS_CHECK_DONE),
  AGT_FLD(AUDIT_CELL_CELL),
  AGT_FLD(AUDIT_CELL_ALLOC),
  AGT_FLD(AUDIT_CELL_VALID),
  AGT_FLD(AUDIT_COUNT_FREES),
  AGT_FLD(AUDIT_COUNT_ALLOCS),
  AGT_FLD(AUDIT_FREE),
  AGT_FLD(AUDIT_OWNED),
  AGT_FLD(AUDIT_CHARGED),
  AGT_FLD(CLASS_CFG_ENABLE),
  AGT_FLD(CLASS_CFG_PRIO),
  AGT_FLD(CLASS_CFG_LOSSLESS),
  AGT_FLD(CLASS_CFG_RANK),
  AGT_FLD(CLASS_CFG_ALPHA_SHIFT),
  AGT_FLD(CELLS),
  AGT_FLD(RATE),
  AGT_FLD(BURST),
  AGT_FLD(INV_WEIGHT),
  AGT_FLD(CNT_HI),
  AGT_FLD(FLOW_CFG_VALID),
  AGT_FLD(FLOW_CFG_CLASS),
  AGT_FLD(FLOW_CFG_TIER),
  AGT_FLD(FLOW_CFG_FLUSHING),
  AGT_FLD(PACE_INTERVAL)
};

/* Shift and mask of field `name`. Returns 0 for a name the header does not
 * define. */
int agt_hdr_field(const char *name, int *shift, int *mask)
{
  unsigned i;
  for (i = 0; i < sizeof(agt_hdr_fields) / sizeof(agt_hdr_fields[0]); i++)
    if (strcmp(name, agt_hdr_fields[i].name) == 0) {
      *shift = agt_hdr_fields[i].shift;
      *mask  = (int)agt_hdr_fields[i].mask;
      return 1;
    }
  *shift = -1;
  *mask  = 0;
  return 0;
}

/* -----------------------------------------------------------------------------
 * Constants
 * ----------------------------------------------------------------------------- */
typedef struct {
  const char *name;
  unsigned    value;
} agt_hdr_const_t;

#define AGT_CONST(n)  {#n, (unsigned)(AGT_##n)}

static const agt_hdr_const_t agt_hdr_consts[] = {
  AGT_CONST(ID_VALUE),
  AGT_CONST(MTU_RESET),
  AGT_CONST(ECN_CELLS_RESET),
  AGT_CONST(INV_WEIGHT_RESET),
  AGT_CONST(NUM_CLASS),
  AGT_CONST(NUM_SRC),
  AGT_CONST(MAX_TIERS),
  AGT_CONST(MAX_FLOWS),
  AGT_CONST(CNT_HI),
  AGT_CONST(FLUSH_DISCARD),
  AGT_CONST(FLUSH_DRAIN),
  AGT_CONST(RANK_START_TAG),
  AGT_CONST(RANK_FINISH_TAG),
  AGT_CONST(RANK_ARRIVAL),
  AGT_CONST(RANK_PACING),
  AGT_CONST(RANK_CONSTANT),
  AGT_CONST(MEM_FREE_LIST),
  AGT_CONST(MEM_CELL_LINK),
  AGT_CONST(MEM_FLOW_RECORD),
  AGT_CONST(MEM_PACKET_NEXT),
  AGT_CONST(MEM_TIER_NODE),
  AGT_CONST(MEM_WHEEL_NODE),
  AGT_CONST(MEM_WHEEL_SLOT),
  AGT_CONST(ERR_FLOW_RANGE),
  AGT_CONST(ERR_FLOW_INVALID),
  AGT_CONST(ERR_CLASS_DISABLED),
  AGT_CONST(ERR_CLASS_MISMATCH),
  AGT_CONST(ERR_FLUSHING),
  AGT_CONST(ERR_LENGTH),
  AGT_CONST(ERR_OVERLENGTH),
  AGT_CONST(ERR_EARLY_LAST),
  AGT_CONST(ERR_KEEP)
};

/* Value of constant `name`. Returns 0 for a name the header does not define. */
int agt_hdr_const(const char *name, int *value)
{
  unsigned i;
  for (i = 0; i < sizeof(agt_hdr_consts) / sizeof(agt_hdr_consts[0]); i++)
    if (strcmp(name, agt_hdr_consts[i].name) == 0) {
      *value = (int)agt_hdr_consts[i].value;
      return 1;
    }
  *value = 0;
  return 0;
}

#ifdef __cplusplus
}
#endif
