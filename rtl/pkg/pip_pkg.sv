// pip_pkg: shared types and derived constants of Pipit-VPU.
//
// Every width is derived from pip_cfg_pkg, so the same source serves every configuration.
// The structs below are the contracts between units; their meaning is specified in
// "Pipit-VPU architecture" (data flow), "Host interface" (host-facing structs) and the unit
// specifications. Word addresses of the VRF are absolute element-group (EG) indices:
// word = register * EGS_PER_REG + eg.
package pip_pkg;

  import pip_cfg_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Derived constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned XLEN = 64;
  localparam int unsigned LANE_W = 64;  // bits per lane word
  localparam int unsigned LANE_BYTES = LANE_W / 8;
  localparam int unsigned ECC_W = 72;  // SECDED (72,64) lane word
  localparam int unsigned ECC_SYN_W = ECC_W - LANE_W;  // SECDED check bits and syndrome
  localparam int unsigned DLEN = NLANES * LANE_W;  // bits per element group
  localparam int unsigned DLEN_BYTES = DLEN / 8;
  localparam int unsigned EGS_PER_REG = VLEN / DLEN;
  localparam int unsigned NVREGS = 32;
  localparam int unsigned VRF_WORDS = NVREGS * EGS_PER_REG;  // words per lane
  localparam int unsigned VRF_WORD_W = $clog2(VRF_WORDS);
  localparam int unsigned NBANKS = 4;
  localparam int unsigned BANK_W = $clog2(NBANKS);
  localparam int unsigned BANK_ROWS = VRF_WORDS / NBANKS;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned NLANES_W = (NLANES > 1) ? $clog2(NLANES) : 1;

  // vl, vstart and element indices: the largest VLMAX is VLEN (SEW=8, LMUL=8), and the
  // largest evl of a whole-register access is also VLEN (8 registers at EEW=8).
  localparam int unsigned VL_W = $clog2(VLEN) + 1;

  localparam int unsigned IB_IDX_W = $clog2(IB_DEPTH);
  localparam int unsigned IB_TAG_W = IB_IDX_W + 1;  // index plus wrap bit
  localparam int unsigned SB_IDX_W = $clog2(SB_DEPTH);

  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = ($clog2(
      RT_ENTRIES
  ) > $clog2(
      WR_BURSTS
  )) ? $clog2(
      RT_ENTRIES
  ) : $clog2(
      WR_BURSTS
  );
  localparam int unsigned AXI_ADDR_W = PADDR_W;
  localparam int unsigned PAGE_OFS_W = 12;  // 4 KiB pages
  localparam int unsigned VPN_W = XLEN - PAGE_OFS_W;
  localparam int unsigned PPN_W = PADDR_W - PAGE_OFS_W;

  localparam int unsigned SCALAR_ID_W = 4;  // tag width of the scalar arithmetic port

  // MBIST port: one port for every RAM; RAM select values 0 .. NLANES*NBANKS-1 are the VRF
  // banks (lane * NBANKS + bank), NLANES*NBANKS is the LSU read data buffer.
  localparam int unsigned MBIST_W = (AXI_DATA_W > 72) ? AXI_DATA_W : 72;
  localparam int unsigned MBIST_SEL_RDB = NLANES * NBANKS;
  localparam int unsigned CAUSE_W = 5;  // exception cause code of a resolution
  localparam int unsigned FFLAGS_W = 5;  // accrued FP exception flags (NV, DZ, OF, UF, NX)
  // Top-level MBIST port: RAM select and row address
  localparam int unsigned MBIST_SEL_W = 8;
  localparam int unsigned MBIST_ADDR_W = 8;

  // ---------------------------------------------------------------------------------------
  // Units, result sources, hazard-check ports, VRF read requesters
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    UNIT_ARITH0 = 3'd0,  // VALU
    UNIT_ARITH1 = 3'd1,  // integer multiply, iterative divide / square root
    UNIT_ARITH2 = 3'd2,  // remaining floating point
    UNIT_PERM   = 3'd3,  // permutes, reductions, cross-lane mask ops, scalar reads
    UNIT_LSU    = 3'd4   // all memory instructions
  } pip_unit_e;
  localparam int unsigned NUNITS = 5;

  // Result sources of the writeback share the unit numbering.
  localparam int unsigned NRES = NUNITS;
  localparam int unsigned NWCH = 4;  // VRF write channels

  // Hazard-check ports of the scoreboard, one per micro-op requester.
  localparam int unsigned HZ_ARITH0 = 0;
  localparam int unsigned HZ_ARITH1 = 1;
  localparam int unsigned HZ_ARITH2 = 2;
  localparam int unsigned HZ_PERM = 3;
  localparam int unsigned HZ_LSU_LD = 4;  // load data written into the VRF
  localparam int unsigned HZ_LSU_ST = 5;  // store data and index operands read from the VRF
  localparam int unsigned NHZ = 6;

  // Operand roles of a read; the scoreboard keeps one read-progress pointer per role.
  typedef enum logic [1:0] {
    ROLE_VS2 = 2'd0,
    ROLE_VS1 = 2'd1,  // also the index operand of indexed accesses
    ROLE_VS3 = 2'd2   // vd read as a source: accumulator, store data, old destination
  } pip_role_e;
  localparam int unsigned NROLES = 3;

  // VRF read requesters and the logical read port each belongs to (architecture section 5).
  localparam int unsigned RQ_A0_VS2 = 0;
  localparam int unsigned RQ_A0_VS1 = 1;
  localparam int unsigned RQ_A1_VS2 = 2;
  localparam int unsigned RQ_A1_VS1 = 3;
  localparam int unsigned RQ_A2_VS2 = 4;
  localparam int unsigned RQ_A2_VS1 = 5;
  localparam int unsigned RQ_A0_VD = 6;  // logical port 6: third operand, shared by channels
  localparam int unsigned RQ_A1_VD = 7;
  localparam int unsigned RQ_A2_VD = 8;
  localparam int unsigned RQ_PERM = 9;  // logical port 7: shared by PERM and the LSU
  localparam int unsigned RQ_LSU_ST = 10;  // store data
  localparam int unsigned RQ_LSU_LD = 11;  // old destination of undisturbed loads
  localparam int unsigned RQ_LSU_IX = 12;  // index operand
  localparam int unsigned NRQ = 13;
  localparam int unsigned NRPORTS = 8;

  function automatic int unsigned rq_port(int unsigned rq);
    if (rq < 6) return rq;
    else if (rq < 9) return 6;
    else return 7;
  endfunction

  // Fixed VRF read latency: data is valid VRF_RD_LAT cycles after the grant cycle (3: grant
  // registered, RAM read, SECDED correction; 2 reads the RAM in the grant cycle).
  localparam int unsigned VRF_RD_LAT = 3;

  // ---------------------------------------------------------------------------------------
  // Basic types
  // ---------------------------------------------------------------------------------------
  typedef logic [IB_TAG_W-1:0] pip_tag_t;
  typedef logic [SB_IDX_W-1:0] pip_sbid_t;
  typedef logic [VRF_WORD_W-1:0] pip_word_t;
  typedef logic [VL_W-1:0] pip_vl_t;
  typedef logic [NLANES-1:0][LANE_W-1:0] pip_eg_t;  // one element group, lane-indexed
  typedef logic [NLANES-1:0][ECC_W-1:0] pip_eg_ecc_t;
  typedef logic [NLANES-1:0][LANE_BYTES-1:0] pip_eg_be_t;  // one bit per byte of an EG

  typedef struct packed {
    logic       vill;
    logic       vma;
    logic       vta;
    logic [2:0] vsew;
    logic [2:0] vlmul;
  } pip_vtype_t;

  // ---------------------------------------------------------------------------------------
  // Host interface (the host interface specification)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0]     insn;
    logic [XLEN-1:0] pc;
    logic [XLEN-1:0] opa;     // rs1 or fs1 value (base address of memory accesses)
    logic [XLEN-1:0] opb;     // rs2 value (stride of strided accesses)
    pip_vtype_t      vtype;
    pip_vl_t         vl;
    pip_vl_t         vstart;
    logic [2:0]      frm;
    logic [1:0]      vxrm;
    logic [1:0]      priv;    // effective privilege of memory accesses (0 U, 1 S, 3 M)
  } pip_disp_t;

  typedef enum logic [1:0] {
    RESOL_OK   = 2'd0,  // cannot trap
    RESOL_TRAP = 2'd1,  // trap at element elem (cause, tval)
    RESOL_TRIM = 2'd2   // fault-only-first: vl trimmed to elem, no trap
  } pip_resol_kind_e;

  typedef struct packed {
    pip_tag_t           tag;
    pip_resol_kind_e    kind;
    logic [CAUSE_W-1:0] cause;
    logic [XLEN-1:0]    tval;
    pip_vl_t            elem;   // trap element index, or the trimmed vl
  } pip_resol_t;

  typedef struct packed {
    pip_tag_t            tag;
    logic                partial;     // trapped instruction: elements [vstart, elem) executed
    logic [FFLAGS_W-1:0] fflags;
    logic                vxsat;
    logic                xres_valid;
    logic [XLEN-1:0]     xres;        // vmv.x.s, vfmv.f.s, vcpop.m, vfirst.m
  } pip_cpl_t;

  // Translation port
  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic             store;
    logic [1:0]       priv;
  } pip_xreq_t;

  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    logic             page_fault;
    logic             access_fault;
    logic             idempotent;    // 0: device page, accessed after commit in element order
    logic             cacheable;     // AxCACHE attribute
  } pip_xrsp_t;

  // Scalar arithmetic port: every F, D and M computational instruction of the host.
  typedef enum logic [5:0] {
    SOP_FADD,
    SOP_FSUB,
    SOP_FMUL,
    SOP_FDIV,
    SOP_FSQRT,
    SOP_FMADD,
    SOP_FMSUB,
    SOP_FNMSUB,
    SOP_FNMADD,
    SOP_FSGNJ,
    SOP_FSGNJN,
    SOP_FSGNJX,
    SOP_FMIN,
    SOP_FMAX,
    SOP_FEQ,
    SOP_FLT,
    SOP_FLE,
    SOP_FCLASS,
    SOP_FCVT_F2I,  // to integer; int_fmt selects W, WU, L, LU
    SOP_FCVT_I2F,  // from integer
    SOP_FCVT_F2F,  // S <-> D (fmt is the destination format)
    SOP_MUL,
    SOP_MULH,
    SOP_MULHSU,
    SOP_MULHU,
    SOP_DIV,
    SOP_DIVU,
    SOP_REM,
    SOP_REMU
  } pip_sop_e;

  typedef struct packed {
    logic [SCALAR_ID_W-1:0] id;
    pip_sop_e               op;
    logic                   fmt_d;    // FP: 1 = double, 0 = single
    logic [1:0]             int_fmt;  // conversions: 0 W, 1 WU, 2 L, 3 LU
    logic                   word;     // M: 32-bit (*W) form, result sign-extended
    logic [2:0]             rm;       // resolved rounding mode (never DYN)
    logic [XLEN-1:0]        a;
    logic [XLEN-1:0]        b;
    logic [XLEN-1:0]        c;
  } pip_sreq_t;

  typedef struct packed {
    logic [SCALAR_ID_W-1:0] id;
    logic [XLEN-1:0]        result;
    logic [FFLAGS_W-1:0]    fflags;
  } pip_srsp_t;

  // ---------------------------------------------------------------------------------------
  // Decoded instruction (decoder output, kept in the IB with its entry)
  // ---------------------------------------------------------------------------------------
  // ARITH0 (VALU) operations. Operand shapes (widening, narrowing, .w forms, mask layouts,
  // vector/scalar/immediate first operand) are given by the other fields of pip_dec_t.
  typedef enum logic [6:0] {
    VALU_ADD,
    VALU_SUB,
    VALU_RSUB,
    VALU_ADC,
    VALU_SBC,
    VALU_MADC,   // carry-out to mask; uses v0 carry-in when vm = 0
    VALU_MSBC,
    VALU_AND,
    VALU_OR,
    VALU_XOR,
    VALU_SLL,
    VALU_SRL,
    VALU_SRA,
    VALU_MSEQ,
    VALU_MSNE,
    VALU_MSLTU,
    VALU_MSLT,
    VALU_MSLEU,
    VALU_MSLE,
    VALU_MSGTU,
    VALU_MSGT,
    VALU_MINU,
    VALU_MIN,
    VALU_MAXU,
    VALU_MAX,
    VALU_MERGE,  // vmerge (vm = 0) and vmv.v.* (vm = 1)
    VALU_WADDU,  // vwaddu.vv/.vx and, with vs2 at 2*SEW, vwaddu.wv/.wx
    VALU_WADD,
    VALU_WSUBU,
    VALU_WSUB,
    VALU_ZEXT,   // vzext.vf2/4/8 (factor from eew_vs2)
    VALU_SEXT,
    VALU_NSRL,
    VALU_NSRA,
    VALU_SADDU,
    VALU_SADD,
    VALU_SSUBU,
    VALU_SSUB,
    VALU_AADDU,
    VALU_AADD,
    VALU_ASUBU,
    VALU_ASUB,
    VALU_SSRL,
    VALU_SSRA,
    VALU_NCLIPU,
    VALU_NCLIP,
    VALU_MAND,
    VALU_MNAND,
    VALU_MANDN,
    VALU_MXOR,
    VALU_MOR,
    VALU_MNOR,
    VALU_MORN,
    VALU_MXNOR,
    VALU_ID,     // vid.v
    VALU_MV_SX,  // vmv.s.x
    VALU_MV_NR   // vmv<nr>r.v
  } pip_valu_op_e;

  // ARITH1 operations: integer multiply (pip_imul, 3 cycles) and the iterative operations
  // (pip_div). Operand roles: a = vs2, b = vs1 or the scalar, c = vd (shared cluster
  // specification, "Operations").
  typedef enum logic [6:0] {
    MUL_MUL     = 7'd0,   // low half of a * b
    MUL_MULH    = 7'd1,   // high half, signed x signed
    MUL_MULHU   = 7'd2,   // high half, unsigned x unsigned
    MUL_MULHSU  = 7'd3,   // high half, signed a x unsigned b
    MUL_WMUL    = 7'd4,   // widening, signed x signed
    MUL_WMULU   = 7'd5,
    MUL_WMULSU  = 7'd6,   // signed a x unsigned b
    MUL_MACC    = 7'd7,   // c + a * b
    MUL_NMSAC   = 7'd8,   // c - a * b
    MUL_MADD    = 7'd9,   // a + b * c
    MUL_NMSUB   = 7'd10,  // a - b * c
    MUL_WMACC   = 7'd11,  // widening c + a * b, signed x signed
    MUL_WMACCU  = 7'd12,
    MUL_WMACCSU = 7'd13,  // signed b x unsigned a
    MUL_WMACCUS = 7'd14,  // unsigned b x signed a
    MUL_SMUL    = 7'd15,  // fractional multiply with vxrm rounding and saturation
    MUL_DIV     = 7'd16,  // a / b, signed
    MUL_DIVU    = 7'd17,
    MUL_REM     = 7'd18,
    MUL_REMU    = 7'd19,
    MUL_FDIV    = 7'd20,  // a / b
    MUL_FRDIV   = 7'd21,  // b / a
    MUL_FSQRT   = 7'd22   // sqrt(a)
  } pip_mul_op_e;

  // ARITH2 operations: FMA-class (pip_fma, 5 cycles) up to FP_WNMSAC, FP miscellaneous
  // (pip_fpmisc) from FP_MIN on. Conversions name source and destination as the
  // instructions do (x: signed integer, xu: unsigned, f: FP); FP_WCVT_* widen (a holds
  // elements of half the micro-op width), FP_NCVT_* narrow (result packed in [31:0]).
  typedef enum logic [6:0] {
    FP_ADD           = 7'd0,   // a + b
    FP_SUB           = 7'd1,   // a - b
    FP_RSUB          = 7'd2,   // b - a
    FP_MUL           = 7'd3,   // a * b
    FP_MADD          = 7'd4,   // +(b * c) + a
    FP_NMADD         = 7'd5,   // -(b * c) - a
    FP_MSUB          = 7'd6,   // +(b * c) - a
    FP_NMSUB         = 7'd7,   // -(b * c) + a
    FP_MACC          = 7'd8,   // +(b * a) + c
    FP_NMACC         = 7'd9,   // -(b * a) - c
    FP_MSAC          = 7'd10,  // +(b * a) - c
    FP_NMSAC         = 7'd11,  // -(b * a) + c
    FP_WADD          = 7'd12,  // widening forms of ADD, SUB, MUL, MACC, NMACC, MSAC, NMSAC
    FP_WSUB          = 7'd13,
    FP_WMUL          = 7'd14,
    FP_WMACC         = 7'd15,
    FP_WNMACC        = 7'd16,
    FP_WMSAC         = 7'd17,
    FP_WNMSAC        = 7'd18,
    FP_MIN           = 7'd19,
    FP_MAX           = 7'd20,
    FP_SGNJ          = 7'd21,  // magnitude of a, sign of b
    FP_SGNJN         = 7'd22,
    FP_SGNJX         = 7'd23,
    FP_MEQ           = 7'd24,  // compares: a op b, one result bit per element in ebit
    FP_MNE           = 7'd25,
    FP_MLT           = 7'd26,
    FP_MLE           = 7'd27,
    FP_MGT           = 7'd28,
    FP_MGE           = 7'd29,
    FP_CLASS         = 7'd30,
    FP_MERGE         = 7'd31,  // ebit ? b : a (vfmerge; vfmv.v.f with ebit all ones)
    FP_MV_SF         = 7'd32,  // b (vfmv.s.f)
    FP_RSQRT7        = 7'd33,
    FP_REC7          = 7'd34,
    FP_CVT_XU_F      = 7'd35,
    FP_CVT_X_F       = 7'd36,
    FP_CVT_RTZ_XU_F  = 7'd37,
    FP_CVT_RTZ_X_F   = 7'd38,
    FP_CVT_F_XU      = 7'd39,
    FP_CVT_F_X       = 7'd40,
    FP_WCVT_XU_F     = 7'd41,
    FP_WCVT_X_F      = 7'd42,
    FP_WCVT_RTZ_XU_F = 7'd43,
    FP_WCVT_RTZ_X_F  = 7'd44,
    FP_WCVT_F_XU     = 7'd45,
    FP_WCVT_F_X      = 7'd46,
    FP_WCVT_F_F      = 7'd47,
    FP_NCVT_XU_F     = 7'd48,
    FP_NCVT_X_F      = 7'd49,
    FP_NCVT_RTZ_XU_F = 7'd50,
    FP_NCVT_RTZ_X_F  = 7'd51,
    FP_NCVT_F_XU     = 7'd52,
    FP_NCVT_F_X      = 7'd53,
    FP_NCVT_F_F      = 7'd54,
    FP_NCVT_ROD_F_F  = 7'd55
  } pip_fp_op_e;

  // PERM operations (permute and reduction unit). Integer reductions PERM_REDSUM ..
  // PERM_REDMAX are in funct6 order (vredsum, vredand, vredor, vredxor, vredminu, vredmin,
  // vredmaxu, vredmax).
  typedef enum logic [6:0] {
    PERM_SLIDEUP     = 7'd0,
    PERM_SLIDEDOWN   = 7'd1,
    PERM_SLIDE1UP    = 7'd2,
    PERM_SLIDE1DOWN  = 7'd3,
    PERM_FSLIDE1UP   = 7'd4,
    PERM_FSLIDE1DOWN = 7'd5,
    PERM_RGATHER     = 7'd6,
    PERM_RGATHEREI16 = 7'd7,
    PERM_COMPRESS    = 7'd8,
    PERM_REDSUM      = 7'd9,
    PERM_REDAND      = 7'd10,
    PERM_REDOR       = 7'd11,
    PERM_REDXOR      = 7'd12,
    PERM_REDMINU     = 7'd13,
    PERM_REDMIN      = 7'd14,
    PERM_REDMAXU     = 7'd15,
    PERM_REDMAX      = 7'd16,
    PERM_WREDSUMU    = 7'd17,
    PERM_WREDSUM     = 7'd18,
    PERM_FREDUSUM    = 7'd19,
    PERM_FREDOSUM    = 7'd20,
    PERM_FREDMIN     = 7'd21,
    PERM_FREDMAX     = 7'd22,
    PERM_FWREDUSUM   = 7'd23,
    PERM_FWREDOSUM   = 7'd24,
    PERM_CPOP        = 7'd25,  // vcpop.m: scalar result
    PERM_FIRST       = 7'd26,  // vfirst.m: scalar result
    PERM_MSBF        = 7'd27,
    PERM_MSIF        = 7'd28,
    PERM_MSOF        = 7'd29,
    PERM_IOTA        = 7'd30,
    PERM_MV_XS       = 7'd31,  // vmv.x.s: scalar result
    PERM_FMV_FS      = 7'd32   // vfmv.f.s: scalar result
  } pip_perm_op_e;

  typedef enum logic [1:0] {
    SRC1_NONE = 2'd0,
    SRC1_VREG = 2'd1,  // vs1 vector register
    SRC1_XREG = 2'd2,  // scalar operand A (rs1 or fs1 value)
    SRC1_IMM  = 2'd3   // 5-bit immediate in the vs1 field (sign- or zero-extended by op)
  } pip_src1_e;

  typedef struct packed {
    logic              legal;
    pip_unit_e         unit;
    logic [6:0]        op;          // unit operation (pip_valu_op_e for ARITH0)
    logic              vm;          // 1: unmasked
    logic [4:0]        vd;          // destination, or store data register (vs3)
    logic [4:0]        vs1;         // also the immediate / vs1 sub-code field
    logic [4:0]        vs2;
    pip_src1_e         src1;
    logic              vs2_rd;      // vs2 is read
    logic              vd_rd;       // vd is read as a true source (accumulator, store data)
    logic              vd_wr;       // vd is written
    logic              vd_mask;     // vd has mask layout (one bit per element)
    logic              vs1_mask;    // vs1 has mask layout
    logic              vs2_mask;    // vs2 has mask layout
    logic              v0_rd;       // v0 is read as mask or carry-in
    logic [1:0]        eew_vd;      // log2 of the element width in bytes
    logic [1:0]        eew_vs1;
    logic [1:0]        eew_vs2;
    logic signed [3:0] emul_vd;     // log2 EMUL, -3 .. 3 (1/8 .. 8)
    logic signed [3:0] emul_vs1;
    logic signed [3:0] emul_vs2;
    logic              nonseq_vs1;  // vs1 read out of element order
    logic              nonseq_vs2;  // vs2 read out of element order
    pip_vl_t           evl;         // effective vl: vl, or evl of whole-register / mask access
    logic              vxsat_wr;    // may set vxsat
    logic              fp;          // uses frm and may set fflags
    logic              xres;        // produces a scalar result on completion
    // Memory accesses (unit = UNIT_LSU)
    logic              mem_store;
    logic [1:0]        mem_mop;
    logic [4:0]        mem_umop;
    logic [2:0]        mem_nf;
  } pip_dec_t;

  // An IB entry as the scheduler and the LSU front end see it.
  typedef struct packed {
    pip_disp_t disp;
    pip_dec_t  dec;
  } pip_ibent_t;

  // Instruction classes of the decoder's built set (decoder specification, "Built classes"):
  // the unit for ARITH0 .. PERM, the access type for memory instructions. An instruction whose
  // class is not in CLS_BUILT is illegal; enabling a unit or an access type is one change to
  // CLS_BUILT. The test benches give the same set to the reference model.
  localparam int unsigned CLS_W = 5;
  localparam logic [CLS_W-1:0] CLS_ARITH0 = CLS_W'(0);
  localparam logic [CLS_W-1:0] CLS_ARITH1 = CLS_W'(1);
  localparam logic [CLS_W-1:0] CLS_ARITH2 = CLS_W'(2);
  localparam logic [CLS_W-1:0] CLS_PERM = CLS_W'(3);
  localparam logic [CLS_W-1:0] CLS_LD_UNIT = CLS_W'(4);
  localparam logic [CLS_W-1:0] CLS_LD_FOF = CLS_W'(5);
  localparam logic [CLS_W-1:0] CLS_LD_MASK = CLS_W'(6);
  localparam logic [CLS_W-1:0] CLS_LD_WHOLE = CLS_W'(7);
  localparam logic [CLS_W-1:0] CLS_LD_STRIDED = CLS_W'(8);
  localparam logic [CLS_W-1:0] CLS_LD_INDEXED = CLS_W'(9);
  localparam logic [CLS_W-1:0] CLS_ST_UNIT = CLS_W'(10);
  localparam logic [CLS_W-1:0] CLS_ST_MASK = CLS_W'(11);
  localparam logic [CLS_W-1:0] CLS_ST_WHOLE = CLS_W'(12);
  localparam logic [CLS_W-1:0] CLS_ST_STRIDED = CLS_W'(13);
  localparam logic [CLS_W-1:0] CLS_ST_INDEXED = CLS_W'(14);
  localparam logic [CLS_W-1:0] CLS_SEGMENT = CLS_W'(15);  // unit-stride (and fof) segments
  localparam logic [CLS_W-1:0] CLS_SEG_STRIDED = CLS_W'(16);
  localparam logic [CLS_W-1:0] CLS_SEG_INDEXED = CLS_W'(17);
  localparam int unsigned NCLS = 18;
  localparam logic [NCLS-1:0] CLS_BUILT = (NCLS'(1) << CLS_ARITH0) | (NCLS'(1) << CLS_ARITH1) |
      (NCLS'(1) << CLS_ARITH2) | (NCLS'(1) << CLS_PERM) | (NCLS'(1) << CLS_LD_UNIT) |
      (NCLS'(1) << CLS_LD_FOF) | (NCLS'(1) << CLS_LD_MASK) | (NCLS'(1) << CLS_LD_WHOLE) |
      (NCLS'(1) << CLS_LD_STRIDED) | (NCLS'(1) << CLS_ST_UNIT) | (NCLS'(1) << CLS_ST_MASK) |
      (NCLS'(1) << CLS_ST_WHOLE) | (NCLS'(1) << CLS_ST_STRIDED) |
      (NCLS'(1) << CLS_LD_INDEXED) | (NCLS'(1) << CLS_ST_INDEXED) | (NCLS'(1) << CLS_SEGMENT) |
      (NCLS'(1) << CLS_SEG_STRIDED) | (NCLS'(1) << CLS_SEG_INDEXED);

  // ---------------------------------------------------------------------------------------
  // Issue (scheduler to units): one payload, one valid per unit
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    pip_sbid_t       sb_id;
    pip_tag_t        tag;
    logic [XLEN-1:0] pc;
    pip_dec_t        dec;
    logic [XLEN-1:0] opa;
    logic [XLEN-1:0] opb;
    pip_vl_t         vl;       // effective vl: evl, trimmed to the trap element if partial
    pip_vl_t         vstart;
    logic [2:0]      vsew;
    logic [2:0]      vlmul;
    logic            vta;      // forced to 0 (undisturbed) when partial
    logic            vma;
    logic [1:0]      vxrm;
    logic [2:0]      frm;
    logic            partial;
  } pip_iss_t;

  // ---------------------------------------------------------------------------------------
  // Scoreboard hazard check (one request per micro-op requester and cycle)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic                              valid;
    pip_sbid_t                         sb_id;     // requesting instruction
    logic [NROLES-1:0]                 rd_valid;  // per role: this micro-op reads rd_word[role]
    logic [NROLES-1:0][VRF_WORD_W-1:0] rd_word;
    logic                              wr_valid;
    pip_word_t                         wr_word;
  } pip_hz_req_t;

  // ---------------------------------------------------------------------------------------
  // VRF read and write
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic      valid;
    pip_sbid_t sb_id;  // age for arbitration, read progress for the scoreboard
    pip_role_e role;
    pip_word_t word;
  } pip_vrf_rreq_t;

  // Read progress reported to the scoreboard: one per granted request.
  typedef pip_vrf_rreq_t pip_rprog_t;

  typedef struct packed {
    logic    valid;
    pip_eg_t data;  // corrected data, VRF_RD_LAT cycles after the grant
  } pip_vrf_rrsp_t;

  typedef struct packed {
    logic              valid;
    pip_word_t         word;
    logic [NLANES-1:0] lane_we;
    pip_eg_ecc_t       data;     // ECC-encoded lane words
  } pip_vrf_wr_t;

  // ---------------------------------------------------------------------------------------
  // Results (units to writeback): credit-reserved, never back-pressured
  // ---------------------------------------------------------------------------------------
  // Merge rule per byte: be_new ? data : (be_one ? 8'hFF : old). lane_we clear in every lane
  // means no VRF write (a completion token). last marks the instruction's final result.
  typedef struct packed {
    logic                valid;
    pip_sbid_t           sb_id;
    pip_word_t           word;
    logic [NLANES-1:0]   lane_we;
    pip_eg_t             data;
    pip_eg_t             old;
    pip_eg_be_t          be_new;
    pip_eg_be_t          be_one;
    logic                last;
    logic [FFLAGS_W-1:0] fflags;
    logic                vxsat;
    logic [XLEN-1:0]     xres;
  } pip_res_t;
  // Result queue entries (= result credits) per source, each the length of the source's credit
  // loop (the writeback specification, "Result queues and credits"): a credit taken in cycle t
  // is usable again in t + loop. Sequencers: FU latency + 5 (VALU 2, multiplier 3, FMA 5); PERM:
  // VRF_RD_LAT + 9 for slides and vcompress; LSU: 4 (token registered after its credit).
  localparam int unsigned RESQ_DEPTH_A0 = 7;  // ARITH0: VALU
  localparam int unsigned RESQ_DEPTH_A1 = 8;  // ARITH1: 3-cycle multiplier
  localparam int unsigned RESQ_DEPTH_A2 = 10;  // ARITH2: 5-cycle FMA and FP misc
  localparam int unsigned RESQ_DEPTH_PERM = VRF_RD_LAT + 9;  // PERM: slides, vcompress
  localparam int unsigned RESQ_DEPTH_LSU = 4;  // LSU
  localparam int unsigned RESQ_DEPTH_MAX = RESQ_DEPTH_PERM;
  function automatic int unsigned resq_depth(int unsigned src);
    case (src)
      32'(UNIT_ARITH0): return RESQ_DEPTH_A0;
      32'(UNIT_ARITH1): return RESQ_DEPTH_A1;
      32'(UNIT_ARITH2): return RESQ_DEPTH_A2;
      32'(UNIT_PERM):   return RESQ_DEPTH_PERM;
      default:          return RESQ_DEPTH_LSU;
    endcase
  endfunction
  // Token fields a source can set: fflags (FP: ARITH1 divide/square root, ARITH2, PERM FP
  // reductions) and vxsat (fixed point: ARITH0, ARITH1 vsmul). The writeback stores a field only
  // for the sources that set it; a source outside the list must send it as zero.
  function automatic bit res_has_fflags(int unsigned src);
    return (src == 32'(UNIT_ARITH1)) || (src == 32'(UNIT_ARITH2)) || (src == 32'(UNIT_PERM));
  endfunction
  function automatic bit res_has_vxsat(int unsigned src);
    return (src == 32'(UNIT_ARITH0)) || (src == 32'(UNIT_ARITH1));
  endfunction
  // A result token as the writeback stores it: merged data (the merge rule applied at the push)
  // and only the fields the write stage and the retirement table read. A token without lane
  // writes carries xres in lane 0 of data.
  typedef struct packed {
    pip_sbid_t           sb_id;
    pip_word_t           word;
    logic [NLANES-1:0]   lane_we;
    pip_eg_t             data;
    logic                last;
    logic [FFLAGS_W-1:0] fflags;
    logic                vxsat;
  } pip_wb_tok_t;

  // Write progress (writeback to scoreboard), one per write channel and cycle.
  typedef struct packed {
    logic      valid;
    pip_sbid_t sb_id;
    logic      we;     // a VRF word was written
    pip_word_t word;
    logic      last;   // the instruction's final result: it is done
  } pip_wprog_t;

  // Allocation broadcast (scheduler to writeback and units), one per issue.
  typedef struct packed {
    logic      valid;
    pip_sbid_t sb_id;
    pip_tag_t  tag;
    logic      xres;
    logic      partial;  // trapped instruction, reported as partial on completion
  } pip_alloc_t;

  // ---------------------------------------------------------------------------------------
  // Events for the control block
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic                 dbl;       // uncorrectable
    logic [NLANES_W-1:0]  lane;
    pip_word_t            word;
    logic [ECC_SYN_W-1:0] syndrome;
  } pip_ecc_evt_t;

  typedef struct packed {
    logic                  valid;
    logic [AXI_ADDR_W-1:0] addr;
    logic [1:0]            resp;   // AXI RRESP / BRESP
    logic                  write;
    logic [XLEN-1:0]       pc;
  } pip_buserr_t;

  typedef struct packed {
    logic ib_empty;       // nothing to issue
    logic not_committed;  // oldest entry waits for commit or resolution
    logic unit_busy;      // target unit cannot accept
    logic sb_full;        // no scoreboard entry free
    logic raw_wait;       // a micro-op waits for an older writer
    logic war_waw_wait;   // a micro-op waits for an older reader or writer of its destination
  } pip_stall_t;

endpackage : pip_pkg
