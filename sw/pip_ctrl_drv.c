/*
 * Driver of the Pipit-VPU control block: initialisation, counters, error logs, interrupts,
 * ECC error injection, quiesce and clock-gate enables. Register offsets and fields come from
 * pip_regs.h (generated from the register description).
 */
#include "pip_ctrl_drv.h"

#include <stddef.h>

#define PIP_OFS(reg) ((uintptr_t)offsetof(pip_regs_t, reg))
#define PIP_FIELD(val, prefix) (((val) & prefix##_bm) >> prefix##_bp)

#ifdef PIP_CTRL_IO_HOOKS
/* The platform reaches the APB port through its own accessors. */
static inline uint32_t rd32(uintptr_t base, uintptr_t ofs) {
  return pip_ctrl_io_rd32(base + ofs);
}

static inline void wr32(uintptr_t base, uintptr_t ofs, uint32_t val) {
  pip_ctrl_io_wr32(base + ofs, val);
}
#else
static inline uint32_t rd32(uintptr_t base, uintptr_t ofs) {
  return *(volatile const uint32_t *)(base + ofs);
}

static inline void wr32(uintptr_t base, uintptr_t ofs, uint32_t val) {
  *(volatile uint32_t *)(base + ofs) = val;
}
#endif

/* Low half first: it captures the register; the high half returns the capture. */
static uint64_t rd64(uintptr_t base, uintptr_t ofs) {
  uint32_t lo = rd32(base, ofs);
  uint32_t hi = rd32(base, ofs + 4u);
  return ((uint64_t)hi << 32) | lo;
}

int pip_ctrl_init(uintptr_t base, uint32_t irq_mask, struct pip_ctrl_config *cfg) {
  uint32_t c0;
  uint32_t c1;

  if (rd32(base, PIP_OFS(ID)) != PIP_REGS__ID__ID_reset) {
    return -1;
  }
  c0 = rd32(base, PIP_OFS(CONFIG0));
  c1 = rd32(base, PIP_OFS(CONFIG1));
  if (cfg != NULL) {
    cfg->vlen = PIP_FIELD(c0, PIP_REGS__CONFIG0__VLEN);
    cfg->lanes = PIP_FIELD(c0, PIP_REGS__CONFIG0__LANES);
    cfg->ib_depth = PIP_FIELD(c0, PIP_REGS__CONFIG0__IB_DEPTH);
    cfg->axi_data_w = PIP_FIELD(c1, PIP_REGS__CONFIG1__AXI_DATA_W);
    cfg->rd_bursts = PIP_FIELD(c1, PIP_REGS__CONFIG1__RD_BURSTS);
    cfg->sb_depth = PIP_FIELD(c1, PIP_REGS__CONFIG1__SB_DEPTH);
  }
  wr32(base, PIP_OFS(INT_ENABLE), 0);
  wr32(base, PIP_OFS(EINJ), 0);
  wr32(base, PIP_OFS(CNT_CTRL), PIP_REGS__CNT_CTRL__EN_bm | PIP_REGS__CNT_CTRL__CLR_bm);
  wr32(base, PIP_OFS(ERR_CTRL),
       PIP_REGS__ERR_CTRL__CE_LOG_CLR_bm | PIP_REGS__ERR_CTRL__UE_LOG_CLR_bm |
           PIP_REGS__ERR_CTRL__BUS_LOG_CLR_bm | PIP_REGS__ERR_CTRL__ECC_CNT_CLR_bm);
  wr32(base, PIP_OFS(CNT_OVF), 0xffffffffu);
  wr32(base, PIP_OFS(INT_STATUS), PIP_IRQ_ALL);
  wr32(base, PIP_OFS(INT_ENABLE), irq_mask & PIP_IRQ_ALL);
  return 0;
}

uint64_t pip_ctrl_read_counter(uintptr_t base, enum pip_cnt cnt) {
  return rd64(base, PIP_OFS(INSN_RETIRED) + 8u * (uintptr_t)cnt);
}

void pip_ctrl_read_counters(uintptr_t base, uint64_t out[PIP_CNT_NUM]) {
  for (int k = 0; k < PIP_CNT_NUM; k++) {
    out[k] = pip_ctrl_read_counter(base, (enum pip_cnt)k);
  }
}

void pip_ctrl_counters_enable(uintptr_t base, int enable) {
  wr32(base, PIP_OFS(CNT_CTRL), enable ? PIP_REGS__CNT_CTRL__EN_bm : 0u);
}

void pip_ctrl_counters_clear(uintptr_t base) {
  uint32_t en = rd32(base, PIP_OFS(CNT_CTRL)) & PIP_REGS__CNT_CTRL__EN_bm;
  wr32(base, PIP_OFS(CNT_CTRL), en | PIP_REGS__CNT_CTRL__CLR_bm);
}

static void ecc_log_decode(uint32_t v, struct pip_ecc_log *log) {
  log->valid = (v & PIP_ECC_LOG_T__VALID_bm) != 0u;
  log->lane = PIP_FIELD(v, PIP_ECC_LOG_T__LANE);
  log->word = PIP_FIELD(v, PIP_ECC_LOG_T__WORD);
  log->syndrome = PIP_FIELD(v, PIP_ECC_LOG_T__SYNDROME);
}

void pip_ctrl_ecc_report(uintptr_t base, struct pip_ecc_report *rep) {
  uint32_t rearm = 0;

  ecc_log_decode(rd32(base, PIP_OFS(ECC_CE_LOG)), &rep->corrected);
  ecc_log_decode(rd32(base, PIP_OFS(ECC_UE_LOG)), &rep->uncorrected);
  rep->corrected_cnt = rd32(base, PIP_OFS(ECC_CE_CNT));
  rep->uncorrected_cnt = rd32(base, PIP_OFS(ECC_UE_CNT));
  if (rep->corrected.valid) {
    rearm |= PIP_REGS__ERR_CTRL__CE_LOG_CLR_bm;
  }
  if (rep->uncorrected.valid) {
    rearm |= PIP_REGS__ERR_CTRL__UE_LOG_CLR_bm;
  }
  if (rearm != 0u) {
    wr32(base, PIP_OFS(ERR_CTRL), rearm);
  }
}

void pip_ctrl_bus_report(uintptr_t base, struct pip_bus_log *log) {
  uint32_t v = rd32(base, PIP_OFS(BUS_LOG));

  log->valid = (v & PIP_REGS__BUS_LOG__VALID_bm) != 0u;
  log->write = (v & PIP_REGS__BUS_LOG__WRITE_bm) != 0u;
  log->resp = PIP_FIELD(v, PIP_REGS__BUS_LOG__RESP);
  log->addr = rd64(base, PIP_OFS(BUS_ADDR));
  log->pc = rd64(base, PIP_OFS(BUS_PC));
  if (log->valid) {
    wr32(base, PIP_OFS(ERR_CTRL), PIP_REGS__ERR_CTRL__BUS_LOG_CLR_bm);
  }
}

uint32_t pip_ctrl_irq_status(uintptr_t base) {
  return rd32(base, PIP_OFS(INT_STATUS));
}

void pip_ctrl_irq_ack(uintptr_t base, uint32_t mask) {
  wr32(base, PIP_OFS(INT_STATUS), mask & PIP_IRQ_ALL);
}

void pip_ctrl_irq_enable(uintptr_t base, uint32_t mask) {
  wr32(base, PIP_OFS(INT_ENABLE), mask & PIP_IRQ_ALL);
}

void pip_ctrl_ecc_inject(uintptr_t base, uint32_t lane, uint32_t bank, uint32_t bit0,
                         uint32_t bit1, int two_bits) {
  uint32_t v = PIP_REGS__EINJ__ARM_bm;

  if (two_bits) {
    v |= PIP_REGS__EINJ__DOUBLE_bm;
  }
  v |= (lane << PIP_REGS__EINJ__LANE_bp) & PIP_REGS__EINJ__LANE_bm;
  v |= (bank << PIP_REGS__EINJ__BANK_bp) & PIP_REGS__EINJ__BANK_bm;
  v |= (bit0 << PIP_REGS__EINJ__BIT0_bp) & PIP_REGS__EINJ__BIT0_bm;
  v |= (bit1 << PIP_REGS__EINJ__BIT1_bp) & PIP_REGS__EINJ__BIT1_bm;
  wr32(base, PIP_OFS(EINJ), v);
}

int pip_ctrl_ecc_inject_pending(uintptr_t base) {
  return (rd32(base, PIP_OFS(EINJ)) & PIP_REGS__EINJ__ARM_bm) != 0u;
}

int pip_ctrl_quiesce(uintptr_t base, uint32_t max_polls) {
  wr32(base, PIP_OFS(QUIESCE), PIP_REGS__QUIESCE__REQ_bm);
  for (uint32_t i = 0; i < max_polls; i++) {
    if ((rd32(base, PIP_OFS(QUIESCE)) & PIP_REGS__QUIESCE__ACK_bm) != 0u) {
      return 0;
    }
  }
  return -1;
}

void pip_ctrl_resume(uintptr_t base) {
  wr32(base, PIP_OFS(QUIESCE), 0);
}

void pip_ctrl_lane_cg(uintptr_t base, uint32_t lane_mask) {
  wr32(base, PIP_OFS(LANE_CG), lane_mask & PIP_REGS__LANE_CG__EN_bm);
}

uint32_t pip_ctrl_lane_cg_off(uintptr_t base) {
  return PIP_FIELD(rd32(base, PIP_OFS(LANE_CG)), PIP_REGS__LANE_CG__OFF);
}
