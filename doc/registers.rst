Register map
============

The control block's registers, reached through the APB4 slave port of ``pip_top`` (see
:doc:`integration`). The map is generated from ``rtl/ctrl/pip_regs.rdl`` (SystemRDL 2.0),
which is its source; the C header ``sw/pip_regs.h`` is generated from the same file. The
behaviour and timing behind each register are specified in :doc:`units/ctrl`.

Conventions
-----------

- 12-bit byte address space, 32-bit registers on word addresses; address bits [1:0] are
  ignored. An access to an address not listed below completes with PSLVERR (a read returns
  zero, a write changes nothing). Listed addresses never return an error; writes to
  read-only fields are ignored.
- The map is the same in every configuration. Read-only fields sized for the largest
  configuration read zero in their unused upper bits. Bits not listed read zero.
- Access types: RO read-only; RW read-write; W1C read, write 1 to clear (a hardware set in
  the same cycle wins); W1P write 1 for a one-cycle pulse, reads zero.
- Reset "--": the value comes from the hardware: configuration values from the
  configuration; counters, logs, error counts and QUIESCE.ACK are zero after reset.
- Reset "--" of LANE_CG.OFF: zero in the first cycle after reset (every lane clocked); the
  enabled lanes close once the VRF initialization is done and the block is idle.
- 64-bit registers (offsets 0x068, 0x070 and from 0x100) occupy two words, low half first.
  Read the low half, then the high half: the low-half read captures the whole register and
  the high-half read returns the captured upper 32 bits.

Summary
-------

======= ==================== ===========================================================
offset  register             function
======= ==================== ===========================================================
0x000   ID                   block identifier 0x50495056 (ASCII PIPV)
0x004   VERSION              version 1.0
0x008   CONFIG0              VLEN, lanes, instruction buffer entries
0x00C   CONFIG1              AXI4 data width, read bursts in flight, scoreboard entries
0x010   CNT_CTRL             counter enable and clear
0x014   CNT_OVF              per-counter wrap flags
0x018   ERR_CTRL             re-arm of the error logs, clear of the ECC counts
0x020   INT_STATUS           interrupt status
0x024   INT_ENABLE           interrupt enable
0x030   QUIESCE              quiesce request and acknowledge
0x034   LANE_CG              per-lane clock-gate enables and state
0x040   EINJ                 VRF ECC error injection
0x050   ECC_CE_LOG           first corrected ECC error
0x054   ECC_UE_LOG           first uncorrectable ECC error
0x058   ECC_CE_CNT           corrected ECC errors (saturating)
0x05C   ECC_UE_CNT           uncorrectable ECC errors (saturating)
0x060   BUS_LOG              first bus error: response, direction
0x068   BUS_ADDR             first bus error: address (64-bit register)
0x070   BUS_PC               first bus error: PC of the instruction (64-bit register)
0x100   INSN_RETIRED         instructions retired (64-bit counter)
0x108   EG_WRITES            element groups written into the VRF, the VRF initialization after
                             reset not counted (64-bit counter)
0x110   STALL_IB_EMPTY       cycles with the instruction buffer empty, idle cycles included
0x118   STALL_NOT_COMMITTED  issue stall cycles: oldest entry not committed or resolved
0x120   STALL_UNIT_BUSY      issue stall cycles: target unit busy
0x128   STALL_SB_FULL        issue stall cycles: scoreboard full
0x130   STALL_RAW            cycles with a micro-op waiting on a RAW hazard
0x138   STALL_WAR_WAW        cycles with a micro-op waiting on a WAR or WAW hazard
0x140   BANK_CONFLICTS       VRF read requests that lost only to a bank conflict
0x148   RD_LAT_HIST[0..7]    AXI read latency histogram, 8 bytes apart (0x148 to 0x180):
                             0-15, 16-31, 32-63, 64-95, 96-127, 128-191, 192-255,
                             256 and more cycles
0x188   CG_LANE_GATED        lane-cycles with the lane's clock gate closed (64-bit counter)
0x190   CG_UNIT_GATED        cluster-unit-cycles with the unit's clock gate closed (64-bit
                             counter; FMA, FP miscellaneous, multiplier, divider per lane)
======= ==================== ===========================================================

Fields
------

====== =================== =================== ======= ====== ========== ==================================================
offset register            field               bits    access reset      description
====== =================== =================== ======= ====== ========== ==================================================
0x000  ID                  ID                  [31:0]  RO     0x50495056 Block identifier, ASCII PIPV.
0x004  VERSION             MINOR               [7:0]   RO     0x0        Minor version.
0x004                      MAJOR               [15:8]  RO     0x1        Major version.
0x008  CONFIG0             VLEN                [15:0]  RO     --         VLEN in bits.
0x008                      LANES               [23:16] RO     --         Number of 64-bit lanes.
0x008                      IB_DEPTH            [31:24] RO     --         Instruction buffer entries.
0x00C  CONFIG1             AXI_DATA_W          [15:0]  RO     --         AXI4 data width in bits.
0x00C                      RD_BURSTS           [23:16] RO     --         Read bursts in flight (read table entries).
0x00C                      SB_DEPTH            [31:24] RO     --         Scoreboard entries (instructions executing).
0x010  CNT_CTRL            EN                  [0]     RW     0x1        Performance counters count while set.
0x010                      CLR                 [1]     W1P    0x0        Write 1: clear every performance counter (reads
                                                                         0).
0x014  CNT_OVF             INSN_RETIRED        [0]     W1C    0x0        INSN_RETIRED wrapped to zero.
0x014                      EG_WRITES           [1]     W1C    0x0        EG_WRITES wrapped to zero.
0x014                      STALL_IB_EMPTY      [2]     W1C    0x0        STALL_IB_EMPTY wrapped to zero.
0x014                      STALL_NOT_COMMITTED [3]     W1C    0x0        STALL_NOT_COMMITTED wrapped to zero.
0x014                      STALL_UNIT_BUSY     [4]     W1C    0x0        STALL_UNIT_BUSY wrapped to zero.
0x014                      STALL_SB_FULL       [5]     W1C    0x0        STALL_SB_FULL wrapped to zero.
0x014                      STALL_RAW           [6]     W1C    0x0        STALL_RAW wrapped to zero.
0x014                      STALL_WAR_WAW       [7]     W1C    0x0        STALL_WAR_WAW wrapped to zero.
0x014                      BANK_CONFLICTS      [8]     W1C    0x0        BANK_CONFLICTS wrapped to zero.
0x014                      RD_LAT_HIST0        [9]     W1C    0x0        RD_LAT_HIST0 wrapped to zero.
0x014                      RD_LAT_HIST1        [10]    W1C    0x0        RD_LAT_HIST1 wrapped to zero.
0x014                      RD_LAT_HIST2        [11]    W1C    0x0        RD_LAT_HIST2 wrapped to zero.
0x014                      RD_LAT_HIST3        [12]    W1C    0x0        RD_LAT_HIST3 wrapped to zero.
0x014                      RD_LAT_HIST4        [13]    W1C    0x0        RD_LAT_HIST4 wrapped to zero.
0x014                      RD_LAT_HIST5        [14]    W1C    0x0        RD_LAT_HIST5 wrapped to zero.
0x014                      RD_LAT_HIST6        [15]    W1C    0x0        RD_LAT_HIST6 wrapped to zero.
0x014                      RD_LAT_HIST7        [16]    W1C    0x0        RD_LAT_HIST7 wrapped to zero.
0x014                      CG_LANE_GATED       [17]    W1C    0x0        CG_LANE_GATED wrapped to zero.
0x014                      CG_UNIT_GATED       [18]    W1C    0x0        CG_UNIT_GATED wrapped to zero.
0x018  ERR_CTRL            CE_LOG_CLR          [0]     W1P    0x0        Write 1: re-arm the corrected-error log (clear
                                                                         VALID).
0x018                      UE_LOG_CLR          [1]     W1P    0x0        Write 1: re-arm the uncorrectable-error log.
0x018                      BUS_LOG_CLR         [2]     W1P    0x0        Write 1: re-arm the bus-error log.
0x018                      ECC_CNT_CLR         [3]     W1P    0x0        Write 1: clear ECC_CE_CNT and ECC_UE_CNT.
0x020  INT_STATUS          ECC_CE              [0]     W1C    0x0        A corrected (single-bit) VRF ECC error was
                                                                         detected.
0x020                      ECC_UE              [1]     W1C    0x0        An uncorrectable (double-bit) VRF ECC error was
                                                                         detected.
0x020                      BUS_ERR             [2]     W1C    0x0        An AXI read or write returned SLVERR or DECERR.
0x020                      CNT_OVF             [3]     W1C    0x0        A performance counter wrapped to zero (see
                                                                         CNT_OVF).
0x024  INT_ENABLE          ECC_CE              [0]     RW     0x0        Enable of INT_STATUS.ECC_CE on o_irq.
0x024                      ECC_UE              [1]     RW     0x0        Enable of INT_STATUS.ECC_UE on o_irq.
0x024                      BUS_ERR             [2]     RW     0x0        Enable of INT_STATUS.BUS_ERR on o_irq.
0x024                      CNT_OVF             [3]     RW     0x0        Enable of INT_STATUS.CNT_OVF on o_irq.
0x030  QUIESCE             REQ                 [0]     RW     0x0        Quiesce request (ORed with the quiesce pin).
0x030                      ACK                 [1]     RO     --         Quiesce acknowledge: dispatch stopped and the
                                                                         block drained.
0x034  LANE_CG             EN                  [7:0]   RW     0xFF       Bit L: the clock of lane L is gated whenever no
                                                                         instruction needs the lane (and, for lane 0, no
                                                                         scalar request is pending); clear to keep the
                                                                         lane clocked.
0x034                      OFF                 [15:8]  RO     --         Bit L: the clock of lane L is gated now.
0x040  EINJ                ARM                 [0]     RW     0x0        Armed: corrupt the next VRF write of LANE and
                                                                         BANK; cleared by that write.
0x040                      DOUBLE              [1]     RW     0x0        0: flip bit BIT0 only; 1: flip bits BIT0 and BIT1.
0x040                      LANE                [10:8]  RW     0x0        Lane of the corrupted write.
0x040                      BANK                [13:12] RW     0x0        Bank of the corrupted write.
0x040                      BIT0                [22:16] RW     0x0        First flipped bit of the 72-bit codeword (values
                                                                         above 71 flip nothing).
0x040                      BIT1                [30:24] RW     0x0        Second flipped bit (used when DOUBLE is set).
0x050  ECC_CE_LOG          SYNDROME            [7:0]   RO     --         SECDED syndrome of the logged error.
0x050                      WORD                [15:8]  RO     --         VRF word (register * EGs per register + EG) of the
                                                                         logged read.
0x050                      LANE                [18:16] RO     --         Lane of the logged error.
0x050                      VALID               [31]    RO     --         The log holds an error (set by the first error
                                                                         after reset or clear).
0x054  ECC_UE_LOG          SYNDROME            [7:0]   RO     --         SECDED syndrome of the logged error.
0x054                      WORD                [15:8]  RO     --         VRF word (register * EGs per register + EG) of the
                                                                         logged read.
0x054                      LANE                [18:16] RO     --         Lane of the logged error.
0x054                      VALID               [31]    RO     --         The log holds an error (set by the first error
                                                                         after reset or clear).
0x058  ECC_CE_CNT          COUNT               [31:0]  RO     --         Errors counted, saturating at 0xFFFFFFFF.
0x05C  ECC_UE_CNT          COUNT               [31:0]  RO     --         Errors counted, saturating at 0xFFFFFFFF.
0x060  BUS_LOG             RESP                [1:0]   RO     --         AXI response of the logged error (2: SLVERR, 3:
                                                                         DECERR).
0x060                      WRITE               [4]     RO     --         0: read (RRESP), 1: write (BRESP).
0x060                      VALID               [31]    RO     --         The log holds an error (set by the first error
                                                                         after reset or clear).
0x068  BUS_ADDR            ADDR                [55:0]  RO     --         Physical byte address of the first errored element
                                                                         of the logged instruction: the first byte of the
                                                                         first active body element, in element order, with
                                                                         an errored byte.
0x070  BUS_PC              PC                  [63:0]  RO     --         PC of the memory instruction of the logged error.
0x100  INSN_RETIRED        COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x108  EG_WRITES           COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x110  STALL_IB_EMPTY      COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x118  STALL_NOT_COMMITTED COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x120  STALL_UNIT_BUSY     COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x128  STALL_SB_FULL       COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x130  STALL_RAW           COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x138  STALL_WAR_WAW       COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x140  BANK_CONFLICTS      COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x148  RD_LAT_HIST[0]      COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x150  RD_LAT_HIST[1]      COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x158  RD_LAT_HIST[2]      COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x160  RD_LAT_HIST[3]      COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x168  RD_LAT_HIST[4]      COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x170  RD_LAT_HIST[5]      COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x178  RD_LAT_HIST[6]      COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x180  RD_LAT_HIST[7]      COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x188  CG_LANE_GATED       COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
0x190  CG_UNIT_GATED       COUNT               [63:0]  RO     --         Count (low half at offset 0 captures, high half at
                                                                         offset 4 reads the capture).
====== =================== =================== ======= ====== ========== ==================================================

Lane clock gating
-----------------

``LANE_CG.EN`` bit L lets the clock of lane L stop whenever the lane has nothing to do
(specification: :doc:`units/ctrl`, "Lane clock gates"); all bits are set after reset, so idle
lanes are gated without software. A lane's gate closes two cycles after the last instruction
has retired while the instruction buffer is empty and no dispatch is offered, and opens in the
cycle after a dispatch is offered, before the instruction can reach the lane; lane 0 also stays
open while a scalar request is pending on the scalar arithmetic port. Inside every lane the
FMA, the FP miscellaneous unit, the multiplier and the divider have gates of their own, open
while their channel (or, in lane 0, the scalar port) has work.

- ``LANE_CG.OFF`` shows the lane gates closed now (``pip_ctrl_lane_off``).
- ``CG_LANE_GATED`` and ``CG_UNIT_GATED`` count closed lane gates and closed unit gates per
  cycle while ``CNT_CTRL.EN`` is set (``pip_ctrl_read_cnt``).
- Clearing a bit of ``LANE_CG.EN`` (``pip_ctrl_lane_cg``) keeps that lane clocked; the gate
  opens in the cycle after the write.

The VRF contents and every other state of a gated lane are kept. Dispatch is never held for a
gate. Scan shift and MBIST open every gate.
