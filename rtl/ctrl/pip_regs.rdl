// pip_regs: register map of the Pipit-VPU control block (SystemRDL 2.0).
//
// Generated from this file by rtl/ctrl/gen_regs.sh (run from the repository root), which runs
//   peakrdl regblock rtl/ctrl/pip_regs.rdl -o rtl/ctrl --cpuif apb4-flat --addr-width 12
//     --default-reset rst_n --err-if-bad-addr --module-name pip_ctrl_regs
//     --package-name pip_ctrl_regs_pkg
//   peakrdl c-header rtl/ctrl/pip_regs.rdl -o sw/pip_regs.h
// and marks the generated SystemVerilog with its source and its Verilator waivers.
// The register block (rtl/ctrl/pip_ctrl_regs.sv, rtl/ctrl/pip_ctrl_regs_pkg.sv) holds the
// software-written fields; the counters, error logs and configuration values are driven by
// pip_ctrl through the hardware interface (fields with hw = w have no storage here).
// The map is the same in every configuration. Read-only fields sized for the largest
// configuration read zero in their unused upper bits; writable ones (LANE_CG.EN, EINJ.LANE)
// store every bit, and bits naming no lane have no effect.

// Register-block property of PeakRDL-regblock: a read of the low half of a wide register
// captures the whole register.
property buffer_reads {
  type = boolean;
  component = reg;
};

// 64-bit counter: two 32-bit halves; reading the low half (offset 0) captures the whole
// value, reading the high half (offset 4) returns the captured upper 32 bits.
reg pip_cnt64_t {
  regwidth = 64;
  accesswidth = 32;
  buffer_reads = true;
  field {
    sw = r;
    hw = w;
    desc = "Count (low half at offset 0 captures, high half at offset 4 reads the capture).";
  } COUNT[63:0];
};

// ECC error log of one kind (corrected or uncorrected).
reg pip_ecc_log_t {
  field {
    sw = r;
    hw = w;
    desc = "SECDED syndrome of the logged error.";
  } SYNDROME[7:0];
  field {
    sw = r;
    hw = w;
    desc = "VRF word (register * EGs per register + EG) of the logged read.";
  } WORD[15:8];
  field {
    sw = r;
    hw = w;
    desc = "Lane of the logged error.";
  } LANE[18:16];
  field {
    sw = r;
    hw = w;
    desc = "The log holds an error (set by the first error after reset or clear).";
  } VALID[31:31];
};

// Saturating 32-bit error count.
reg pip_err_cnt_t {
  field {
    sw = r;
    hw = w;
    desc = "Errors counted, saturating at 0xFFFFFFFF.";
  } COUNT[31:0];
};

// Interrupt bits: the same layout in the status and the enable register.
reg pip_int_status_t {
  default sw = rw;
  default hw = r;
  default onwrite = woclr;
  default hwset = true;
  default precedence = hw;
  field {desc = "A corrected (single-bit) VRF ECC error was detected.";} ECC_CE[0:0] = 0;
  field {desc = "An uncorrectable (double-bit) VRF ECC error was detected.";} ECC_UE[1:1] = 0;
  field {desc = "An AXI read or write returned SLVERR or DECERR.";} BUS_ERR[2:2] = 0;
  field {desc = "A performance counter wrapped to zero (see CNT_OVF).";} CNT_OVF[3:3] = 0;
};

reg pip_int_enable_t {
  default sw = rw;
  default hw = r;
  field {desc = "Enable of INT_STATUS.ECC_CE on o_irq.";} ECC_CE[0:0] = 0;
  field {desc = "Enable of INT_STATUS.ECC_UE on o_irq.";} ECC_UE[1:1] = 0;
  field {desc = "Enable of INT_STATUS.BUS_ERR on o_irq.";} BUS_ERR[2:2] = 0;
  field {desc = "Enable of INT_STATUS.CNT_OVF on o_irq.";} CNT_OVF[3:3] = 0;
};

addrmap pip_regs {
  name = "Pipit-VPU control block";
  desc = "APB4 registers of the control block: identification, configuration, performance
    counters, error logs, error injection, interrupts, quiesce and clock-gate enables.";
  default regwidth = 32;
  default accesswidth = 32;

  reg {
    field {
      sw = r;
      hw = na;
      desc = "Block identifier, ASCII PIPV.";
    } ID[31:0] = 32'h50495056;
  } ID @0x000;

  reg {
    field {
      sw = r;
      hw = na;
      desc = "Minor version.";
    } MINOR[7:0] = 8'h00;
    field {
      sw = r;
      hw = na;
      desc = "Major version.";
    } MAJOR[15:8] = 8'h01;
  } VERSION @0x004;

  reg {
    field {
      sw = r;
      hw = w;
      desc = "VLEN in bits.";
    } VLEN[15:0];
    field {
      sw = r;
      hw = w;
      desc = "Number of 64-bit lanes.";
    } LANES[23:16];
    field {
      sw = r;
      hw = w;
      desc = "Instruction buffer entries.";
    } IB_DEPTH[31:24];
  } CONFIG0 @0x008;

  reg {
    field {
      sw = r;
      hw = w;
      desc = "AXI4 data width in bits.";
    } AXI_DATA_W[15:0];
    field {
      sw = r;
      hw = w;
      desc = "Read bursts in flight (read table entries).";
    } RD_BURSTS[23:16];
    field {
      sw = r;
      hw = w;
      desc = "Scoreboard entries (instructions executing).";
    } SB_DEPTH[31:24];
  } CONFIG1 @0x00C;

  reg {
    field {
      sw = rw;
      hw = r;
      desc = "Performance counters count while set.";
    } EN[0:0] = 1;
    field {
      sw = rw;
      hw = r;
      singlepulse = true;
      desc = "Write 1: clear every performance counter (reads 0).";
    } CLR[1:1] = 0;
  } CNT_CTRL @0x010;

  // Bit k: performance counter k (in address order from 0x100) wrapped to zero.
  reg {
    default sw = rw;
    default hw = r;
    default onwrite = woclr;
    default hwset = true;
    default precedence = hw;
    field {desc = "INSN_RETIRED wrapped to zero.";} INSN_RETIRED[0:0] = 0;
    field {desc = "EG_WRITES wrapped to zero.";} EG_WRITES[1:1] = 0;
    field {desc = "STALL_IB_EMPTY wrapped to zero.";} STALL_IB_EMPTY[2:2] = 0;
    field {desc = "STALL_NOT_COMMITTED wrapped to zero.";} STALL_NOT_COMMITTED[3:3] = 0;
    field {desc = "STALL_UNIT_BUSY wrapped to zero.";} STALL_UNIT_BUSY[4:4] = 0;
    field {desc = "STALL_SB_FULL wrapped to zero.";} STALL_SB_FULL[5:5] = 0;
    field {desc = "STALL_RAW wrapped to zero.";} STALL_RAW[6:6] = 0;
    field {desc = "STALL_WAR_WAW wrapped to zero.";} STALL_WAR_WAW[7:7] = 0;
    field {desc = "BANK_CONFLICTS wrapped to zero.";} BANK_CONFLICTS[8:8] = 0;
    field {desc = "RD_LAT_HIST0 wrapped to zero.";} RD_LAT_HIST0[9:9] = 0;
    field {desc = "RD_LAT_HIST1 wrapped to zero.";} RD_LAT_HIST1[10:10] = 0;
    field {desc = "RD_LAT_HIST2 wrapped to zero.";} RD_LAT_HIST2[11:11] = 0;
    field {desc = "RD_LAT_HIST3 wrapped to zero.";} RD_LAT_HIST3[12:12] = 0;
    field {desc = "RD_LAT_HIST4 wrapped to zero.";} RD_LAT_HIST4[13:13] = 0;
    field {desc = "RD_LAT_HIST5 wrapped to zero.";} RD_LAT_HIST5[14:14] = 0;
    field {desc = "RD_LAT_HIST6 wrapped to zero.";} RD_LAT_HIST6[15:15] = 0;
    field {desc = "RD_LAT_HIST7 wrapped to zero.";} RD_LAT_HIST7[16:16] = 0;
    field {desc = "CG_LANE_GATED wrapped to zero.";} CG_LANE_GATED[17:17] = 0;
    field {desc = "CG_UNIT_GATED wrapped to zero.";} CG_UNIT_GATED[18:18] = 0;
  } CNT_OVF @0x014;

  reg {
    default sw = rw;
    default hw = r;
    default singlepulse = true;
    field {desc = "Write 1: re-arm the corrected-error log (clear VALID).";} CE_LOG_CLR[0:0] = 0;
    field {desc = "Write 1: re-arm the uncorrectable-error log.";} UE_LOG_CLR[1:1] = 0;
    field {desc = "Write 1: re-arm the bus-error log.";} BUS_LOG_CLR[2:2] = 0;
    field {desc = "Write 1: clear ECC_CE_CNT and ECC_UE_CNT.";} ECC_CNT_CLR[3:3] = 0;
  } ERR_CTRL @0x018;

  pip_int_status_t INT_STATUS @0x020;
  pip_int_enable_t INT_ENABLE @0x024;

  reg {
    field {
      sw = rw;
      hw = r;
      desc = "Quiesce request (ORed with the quiesce pin).";
    } REQ[0:0] = 0;
    field {
      sw = r;
      hw = w;
      desc = "Quiesce acknowledge: dispatch stopped and the block drained.";
    } ACK[1:1];
  } QUIESCE @0x030;

  reg {
    field {
      sw = rw;
      hw = r;
      desc = "Bit L: the clock of lane L is gated whenever no instruction needs the lane (and,
        for lane 0, no scalar request is pending); clear to keep the lane clocked.";
    } EN[7:0] = 8'hFF;
    field {
      sw = r;
      hw = w;
      desc = "Bit L: the clock of lane L is gated now.";
    } OFF[15:8];
  } LANE_CG @0x034;

  reg {
    field {
      sw = rw;
      hw = r;
      hwclr = true;
      desc = "Armed: corrupt the next VRF write of LANE and BANK; cleared by that write.";
    } ARM[0:0] = 0;
    field {
      sw = rw;
      hw = r;
      desc = "0: flip bit BIT0 only; 1: flip bits BIT0 and BIT1.";
    } DOUBLE[1:1] = 0;
    field {
      sw = rw;
      hw = r;
      desc = "Lane of the corrupted write.";
    } LANE[10:8] = 0;
    field {
      sw = rw;
      hw = r;
      desc = "Bank of the corrupted write.";
    } BANK[13:12] = 0;
    field {
      sw = rw;
      hw = r;
      desc = "First flipped bit of the 72-bit codeword (values above 71 flip nothing).";
    } BIT0[22:16] = 0;
    field {
      sw = rw;
      hw = r;
      desc = "Second flipped bit (used when DOUBLE is set).";
    } BIT1[30:24] = 0;
  } EINJ @0x040;

  pip_ecc_log_t ECC_CE_LOG @0x050;
  pip_ecc_log_t ECC_UE_LOG @0x054;
  pip_err_cnt_t ECC_CE_CNT @0x058;
  pip_err_cnt_t ECC_UE_CNT @0x05C;

  reg {
    field {
      sw = r;
      hw = w;
      desc = "AXI response of the logged error (2: SLVERR, 3: DECERR).";
    } RESP[1:0];
    field {
      sw = r;
      hw = w;
      desc = "0: read (RRESP), 1: write (BRESP).";
    } WRITE[4:4];
    field {
      sw = r;
      hw = w;
      desc = "The log holds an error (set by the first error after reset or clear).";
    } VALID[31:31];
  } BUS_LOG @0x060;

  reg {
    regwidth = 64;
    accesswidth = 32;
    buffer_reads = true;
    field {
      sw = r;
      hw = w;
      desc = "Physical address of the errored burst.";
    } ADDR[55:0];
  } BUS_ADDR @0x068;

  reg {
    regwidth = 64;
    accesswidth = 32;
    buffer_reads = true;
    field {
      sw = r;
      hw = w;
      desc = "PC of the memory instruction of the errored burst.";
    } PC[63:0];
  } BUS_PC @0x070;

  // Performance counters: index k of CNT_OVF.WRAPPED is (address - 0x100) / 8.
  pip_cnt64_t INSN_RETIRED @0x100;
  pip_cnt64_t EG_WRITES @0x108;
  pip_cnt64_t STALL_IB_EMPTY @0x110;
  pip_cnt64_t STALL_NOT_COMMITTED @0x118;
  pip_cnt64_t STALL_UNIT_BUSY @0x120;
  pip_cnt64_t STALL_SB_FULL @0x128;
  pip_cnt64_t STALL_RAW @0x130;
  pip_cnt64_t STALL_WAR_WAW @0x138;
  pip_cnt64_t BANK_CONFLICTS @0x140;
  pip_cnt64_t RD_LAT_HIST[8] @0x148 += 0x8;
  // Clock gating: lane-cycles with a closed lane gate, and unit-cycles with a closed gate of
  // one of a lane's four cluster units (FMA, FP miscellaneous, multiplier, divider; a unit of
  // a closed lane counts as closed). Each adds the number of closed gates per cycle.
  pip_cnt64_t CG_LANE_GATED @0x188;
  pip_cnt64_t CG_UNIT_GATED @0x190;
};
