// Register header constants for the register testbench
#include "../../../sw/wf_home_regs.h"

// Keys must match the HDR_* values in tb_wf_regs_env.sv
extern "C" unsigned tb_hdr(int key, int index) {
  const unsigned i = static_cast<unsigned>(index);
  switch (key) {
    case 0: return WF_HOME_ID;
    case 1: return WF_HOME_ID_IDENT_SHIFT;
    case 2: return WF_HOME_ID_IDENT_MASK;
    case 3: return WF_HOME_ID_IDENT_VALUE;
    case 4: return WF_HOME_ID_VARIANT_SHIFT;
    case 5: return WF_HOME_ID_VARIANT_MASK;
    case 6: return WF_HOME_ID_SLICE_ID_SHIFT;
    case 7: return WF_HOME_ID_SLICE_ID_MASK;
    case 8: return WF_HOME_ID_VARIANT_MD;
    case 10: return WF_HOME_CONTROL;
    case 11: return WF_HOME_CONTROL_MD_ENABLE_MASK;
    case 20: return WF_HOME_STATUS;
    case 21: return WF_HOME_STATUS_INIT_DONE_MASK;
    case 22: return WF_HOME_STATUS_REQ_CREDITS_MASK;
    case 23: return WF_HOME_STATUS_ACTIVE_SHIFT;
    case 24: return WF_HOME_STATUS_ACTIVE_MASK;
    case 30: return WF_HOME_INJECT;
    case 31: return WF_HOME_INJECT_CE_MASK;
    case 32: return WF_HOME_INJECT_UE_MASK;
    case 33: return WF_HOME_INJECT_BUF_MASK;
    case 34: return WF_HOME_INJECT_PARK_MASK;
    case 35: return WF_HOME_INJECT_IO_BE_MASK;
    case 36: return WF_HOME_INJECT_WQ_BE_MASK;
    case 37: return WF_HOME_INJECT_COMMIT_MASK;
    case 38: return WF_HOME_INJECT_DMETA_MASK;
    case 39: return WF_HOME_INJECT_WAIT_MASK;
    case 44: return WF_HOME_INJECT_PWT_META_MASK;
    case 40: return WF_HOME_IRQ_STATUS;
    case 41: return WF_HOME_IRQ_STATUS_MASK;
    case 42: return WF_HOME_IRQ_ENABLE;
    case 43: return WF_HOME_IRQ_ENABLE_MASK;
    case 50: return WF_HOME_ERR_ADDR_LO(i);
    case 51: return WF_HOME_ERR_ADDR_HI(i);
    case 52: return WF_HOME_ERR_INFO(i);
    case 53: return WF_HOME_ERR_COUNT(i);
    case 54: return WF_HOME_ERR_ADDR_LO_MASK;
    case 55: return WF_HOME_ERR_ADDR_HI_MASK;
    case 56: return WF_HOME_ERR_INFO_VALID_MASK;
    case 57: return WF_HOME_ERR_INFO_OVERFLOW_MASK;
    case 58: return WF_HOME_ERR_INFO_AGENT_MASK;
    case 59: return WF_HOME_ERR_COUNT_MASK;
    case 60: return WF_HOME_NUM_ERR_CLASSES;
    case 61: {
      static const unsigned classes[] = {
          WF_HOME_ERR_SLICE,  WF_HOME_ERR_PROTO,  WF_HOME_ERR_DIR_CE,  WF_HOME_ERR_DIR_UE,
          WF_HOME_ERR_AXI_RD, WF_HOME_ERR_AXI_WR, WF_HOME_ERR_BUF_PAR, WF_HOME_ERR_META};
      return i < 8 ? classes[i] : ~0u;
    }
    case 70: return WF_HOME_EVT_COUNT(i);
    case 71: return WF_HOME_NUM_EVENTS;
    case 72: {
      static const unsigned events[] = {
          WF_HOME_EVT_REQ_ACCEPT, WF_HOME_EVT_REQ_RETRY, WF_HOME_EVT_CREDIT_GRANT,
          WF_HOME_EVT_DIR_HIT,    WF_HOME_EVT_DIR_MISS,  WF_HOME_EVT_SNP_FWD,
          WF_HOME_EVT_SNP_INV,    WF_HOME_EVT_MEM_READ,  WF_HOME_EVT_MEM_WRITE,
          WF_HOME_EVT_SPEC_DROP,  WF_HOME_EVT_DIR_PARK,  WF_HOME_EVT_EVICT,
          WF_HOME_EVT_DIR_PASS};
      return i < 13 ? events[i] : ~0u;
    }
    case 80: return WF_HOME_REG_SPAN;
    default: return ~0u;
  }
}
