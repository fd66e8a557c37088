/*
 * Driver of the Pipit-VPU control block (APB4 registers, map in pip_regs.h).
 *
 * Every access is one aligned 32-bit load or store. A 64-bit register is read low half
 * first: that read captures the whole value, and the following read of the high half
 * returns the captured upper 32 bits, so the two halves are consistent.
 */
#ifndef PIP_CTRL_DRV_H
#define PIP_CTRL_DRV_H

#include <stdint.h>

#include "pip_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#ifdef PIP_CTRL_IO_HOOKS
/* With PIP_CTRL_IO_HOOKS defined, the platform provides the 32-bit register accessors
 * (for example an APB bridge that is not memory-mapped); otherwise the driver uses
 * volatile loads and stores. */
uint32_t pip_ctrl_io_rd32(uintptr_t addr);
void pip_ctrl_io_wr32(uintptr_t addr, uint32_t val);
#endif

/* Interrupt bits of INT_STATUS and INT_ENABLE. */
#define PIP_IRQ_ECC_CE PIP_INT_STATUS_T__ECC_CE_bm
#define PIP_IRQ_ECC_UE PIP_INT_STATUS_T__ECC_UE_bm
#define PIP_IRQ_BUS_ERR PIP_INT_STATUS_T__BUS_ERR_bm
#define PIP_IRQ_CNT_OVF PIP_INT_STATUS_T__CNT_OVF_bm
#define PIP_IRQ_ALL (PIP_IRQ_ECC_CE | PIP_IRQ_ECC_UE | PIP_IRQ_BUS_ERR | PIP_IRQ_CNT_OVF)

/* Performance counters, in register map order (index k is bit k of CNT_OVF). */
enum pip_cnt {
  PIP_CNT_INSN_RETIRED = 0,
  PIP_CNT_EG_WRITES,
  PIP_CNT_STALL_IB_EMPTY,
  PIP_CNT_STALL_NOT_COMMITTED,
  PIP_CNT_STALL_UNIT_BUSY,
  PIP_CNT_STALL_SB_FULL,
  PIP_CNT_STALL_RAW,
  PIP_CNT_STALL_WAR_WAW,
  PIP_CNT_BANK_CONFLICTS,
  PIP_CNT_RD_LAT_HIST0, /* eight buckets follow */
  PIP_CNT_CG_LANE_GATED = PIP_CNT_RD_LAT_HIST0 + 8, /* closed lane clock gates per cycle */
  PIP_CNT_CG_UNIT_GATED,                            /* closed cluster-unit gates per cycle */
  PIP_CNT_NUM
};

struct pip_ctrl_config {
  uint32_t vlen;
  uint32_t lanes;
  uint32_t ib_depth;
  uint32_t axi_data_w;
  uint32_t rd_bursts;
  uint32_t sb_depth;
};

struct pip_ecc_log {
  int valid;
  uint32_t lane;
  uint32_t word;
  uint32_t syndrome;
};

struct pip_ecc_report {
  struct pip_ecc_log corrected;
  struct pip_ecc_log uncorrected;
  uint32_t corrected_cnt;
  uint32_t uncorrected_cnt;
};

struct pip_bus_log {
  int valid;
  int write;
  uint32_t resp;
  uint64_t addr;
  uint64_t pc;
};

/* Checks the ID, reads the configuration, clears counters, logs and interrupts, enables
 * the counters and the interrupts in irq_mask. Returns 0, or -1 for a wrong ID. */
int pip_ctrl_init(uintptr_t base, uint32_t irq_mask, struct pip_ctrl_config *cfg);

uint64_t pip_ctrl_read_counter(uintptr_t base, enum pip_cnt cnt);
void pip_ctrl_read_counters(uintptr_t base, uint64_t out[PIP_CNT_NUM]);
void pip_ctrl_counters_enable(uintptr_t base, int enable);
void pip_ctrl_counters_clear(uintptr_t base);

/* Reads both ECC logs and counts, then re-arms the logs that held an error. */
void pip_ctrl_ecc_report(uintptr_t base, struct pip_ecc_report *rep);
/* Reads the bus-error log, then re-arms it if it held an error. */
void pip_ctrl_bus_report(uintptr_t base, struct pip_bus_log *log);

uint32_t pip_ctrl_irq_status(uintptr_t base);
void pip_ctrl_irq_ack(uintptr_t base, uint32_t mask);
void pip_ctrl_irq_enable(uintptr_t base, uint32_t mask);

/* Corrupts the next VRF write of (lane, bank): flips codeword bit bit0, and bit1 too when
 * two_bits is set (bits 0..71). */
void pip_ctrl_ecc_inject(uintptr_t base, uint32_t lane, uint32_t bank, uint32_t bit0,
                         uint32_t bit1, int two_bits);
int pip_ctrl_ecc_inject_pending(uintptr_t base);

/* Requests quiesce and polls the acknowledge up to max_polls reads. Returns 0 when
 * acknowledged, -1 on timeout (the request stays set). */
int pip_ctrl_quiesce(uintptr_t base, uint32_t max_polls);
void pip_ctrl_resume(uintptr_t base);

/* Bit L lets lane L's clock stop whenever the lane has nothing to do (every bit is set after
 * reset); a clear bit keeps lane L clocked. A gated lane opens by itself before an instruction
 * reaches it, and keeps its VRF contents. Gated lane-cycles and cluster-unit-cycles are
 * counted in PIP_CNT_CG_LANE_GATED and PIP_CNT_CG_UNIT_GATED. */
void pip_ctrl_lane_cg(uintptr_t base, uint32_t lane_mask);
/* Lanes whose clock is gated now (bit L for lane L). */
uint32_t pip_ctrl_lane_cg_off(uintptr_t base);

#ifdef __cplusplus
}
#endif

#endif /* PIP_CTRL_DRV_H */
