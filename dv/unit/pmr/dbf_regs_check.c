#include <stdint.h>

#include "dbf_regs.h"

/* verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* register order shared with the testbench table */
static const uint32_t global_offsets[] = {
    DBF_REG_ID,          DBF_REG_CONFIG,      DBF_REG_CLUSTER,     DBF_REG_CTRL,
    DBF_REG_STATUS,      DBF_REG_IRQ_STATUS,  DBF_REG_IRQ_ENABLE,  DBF_REG_IRQ_COALESCE,
    DBF_REG_CPL_BASE_LO, DBF_REG_CPL_BASE_HI, DBF_REG_CPL_SIZE,    DBF_REG_CPL_HEAD,
    DBF_REG_CPL_TAIL,    DBF_REG_ERR_STATUS,  DBF_REG_ERR_ADDR_LO, DBF_REG_ERR_ADDR_HI,
    DBF_REG_PM_CTRL,     DBF_REG_PM_STATUS,   DBF_REG_Q_TIMEOUT,   DBF_REG_XCH_TIMEOUT,
    DBF_REG_UNITS,
};

static const uint32_t global_resets[] = {
    DBF_ID_VALUE, 0, 0, DBF_CTRL_RESET, DBF_STATUS_RESET, 0, 0, 0, 0, 0, DBF_CPL_SIZE_RESET, 0,
    0, 0, 0, 0, 0, DBF_PM_RUN, DBF_Q_TIMEOUT_RESET, DBF_XCH_TIMEOUT_RESET, 0,
};

static const uint32_t ring_offsets[] = {
    DBF_RING_BASE_LO, DBF_RING_BASE_HI, DBF_RING_SIZE,   DBF_RING_HEAD,
    DBF_RING_TAIL,    DBF_RING_CTRL,    DBF_RING_STATUS, DBF_RING_RESUME,
};

static const uint32_t ring_resets[] = {0, 0, DBF_RING_SIZE_RESET, 0, 0, 0, 0, 0};

static const uint32_t status_codes[] = {
    DBF_ST_OK,          DBF_ST_CANCELLED,   DBF_ST_ILLEGAL_OPCODE, DBF_ST_ILLEGAL_FIELD,
    DBF_ST_BUFFER_RANGE, DBF_ST_LOGN_RANGE, DBF_ST_MOD_NOT_LOADED, DBF_ST_MOD_ROOT,
    DBF_ST_K_RANGE,     DBF_ST_OVERFLOW_BOUND, DBF_ST_BETA_RANGE,  DBF_ST_OVERLAP,
    DBF_ST_POISONED,    DBF_ST_AXI_SLVERR,  DBF_ST_AXI_DECERR,     DBF_ST_XCH_TIMEOUT,
    DBF_ST_XCH_PROTOCOL, DBF_ST_CHAIN,      DBF_ST_CHAIN_PARTNER,  DBF_ST_UNIT_ABSENT,
    DBF_ST_FETCH_ERROR,
};

#define GLOBAL_COUNT (int)(sizeof(global_offsets) / sizeof(global_offsets[0]))
#define RING_COUNT (int)(sizeof(ring_offsets) / sizeof(ring_offsets[0]))

int dbf_hdr_reg_count(void) { return GLOBAL_COUNT + (int)DBF_NUM_RINGS * RING_COUNT; }

int dbf_hdr_reg_offset(int index) {
  if (index < GLOBAL_COUNT) return (int)global_offsets[index];
  index -= GLOBAL_COUNT;
  return (int)DBF_REG_RING(index / RING_COUNT, ring_offsets[index % RING_COUNT]);
}

int dbf_hdr_reg_reset(int index) {
  if (index < GLOBAL_COUNT) return (int)global_resets[index];
  index -= GLOBAL_COUNT;
  return (int)ring_resets[index % RING_COUNT];
}

int dbf_hdr_status_count(void) { return (int)(sizeof(status_codes) / sizeof(status_codes[0])); }

int dbf_hdr_status_code(int index) { return (int)status_codes[index]; }

int dbf_hdr_config(int log_lanes, int log_n_max, int window, int moduli, int log_depth) {
  uint32_t value = 0;
  value |= ((uint32_t)log_lanes << DBF_CONFIG_LOG_LANES_SHIFT) & DBF_CONFIG_LOG_LANES_MASK;
  value |= ((uint32_t)log_n_max << DBF_CONFIG_LOG_N_MAX_SHIFT) & DBF_CONFIG_LOG_N_MAX_MASK;
  value |= ((uint32_t)window << DBF_CONFIG_WINDOW_SHIFT) & DBF_CONFIG_WINDOW_MASK;
  value |= ((uint32_t)moduli << DBF_CONFIG_MODULI_SHIFT) & DBF_CONFIG_MODULI_MASK;
  value |= ((uint32_t)log_depth << DBF_CONFIG_LOG_DEPTH_SHIFT) & DBF_CONFIG_LOG_DEPTH_MASK;
  return (int)value;
}

/* the bits each register field mask claims, for a check against the register map */
int dbf_hdr_mask(int which) {
  switch (which) {
    case 0: return (int)(DBF_CTRL_FETCH_ENABLE | DBF_CTRL_SOFT_RESET | DBF_CTRL_SLEEP_ENABLE |
                         DBF_CTRL_GATE_ENABLE);
    case 1: return (int)(DBF_STATUS_IDLE | DBF_STATUS_COMPUTE_RESET | DBF_STATUS_QUIESCED |
                         DBF_STATUS_WINDOW_MASK);
    case 2: return (int)(DBF_IRQ_COMPLETION | DBF_IRQ_ERROR | DBF_IRQ_CPL_WRITE_ERROR);
    case 3: return (int)(DBF_IRQ_COALESCE_COUNT_MASK | DBF_IRQ_COALESCE_TIME_MASK);
    case 4: return (int)DBF_CPL_BASE_LO_MASK;
    case 5: return (int)(DBF_ERR_CPL_WRITE_ERROR | DBF_ERR_BRESP_MASK);
    case 6: return (int)DBF_RING_BASE_LO_MASK;
    case 7: return (int)(DBF_RING_STATUS_HALTED | DBF_RING_STATUS_CODE_MASK |
                         DBF_RING_STATUS_INDEX_MASK);
    default: return 0;
  }
}

#ifdef __cplusplus
}
#endif
