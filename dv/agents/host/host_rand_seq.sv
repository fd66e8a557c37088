// host_rand_seq: constrained-random program over the instructions the RTL builds: the VALU
// integer instructions of pip_valu_op_e in every form, at every SEW and LMUL (fractional
// included), masked and unmasked; vle/vse 8..64, vlm/vsm and whole-register loads and stores;
// the shared cluster's ARITH1 and ARITH2 instructions in groups with one weight each
// (integer multiply, multiply-add, widening multiply, vsmul, divide/remainder, FP divide and
// square root; FP add/sub/mul with min/max and sign injection, fused multiply-adds, widening
// FP, compares with classify, merge and moves, conversions of every kind, vfrec7/vfrsqrt7)
// in their .vv/.vx/.vf forms; the permute and reduction unit's instructions (slides, gathers,
// vcompress, integer and FP reductions, mask operations, scalar moves; w_perm with sub-weights),
// some right after an instruction that writes their source so that they chain on it; strided,
// fault-only-first and indexed loads and stores (w_stride, w_fof, w_index) with strides of
// every kind, page-edge placements that make fault-only-first loads trim, and index values
// written just before by VALU instructions (duplicates included); segment loads and stores of
// every kind (w_seg, drawn by host_seg_gen); scalar F, D and M
// instructions for the scalar arithmetic port
// between them (w_sreq; the request itself is drawn by the port's driver with
// host_sreq_gen); random vl, vstart, policies, vxrm and frm (p_badfrm percent
// of the cluster's instructions get a reserved frm, which makes those that round illegal:
// they must resolve as illegal-instruction traps); legal register
// choices, dependent registers (accumulators too), and a share of illegal encodings. FP
// scalar operands come from host_isa (NaNs, infinities, subnormals, zeros; single
// precision NaN-boxed or, rarely, not). The object is randomized once (knobs); the
// instructions are drawn with $urandom in post_randomize. Legality of every candidate is
// asked of the reference model's decoder with the RTL's built classes, so the program is
// legal exactly where intended; the operand shapes (EMUL of each operand) of the cluster's
// instructions are taken from the same decoder.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
typedef class host_seg_gen;
class host_rand_seq extends host_seq;
  // Operand shapes of the VALU table
  typedef enum int {
    SH_NONE,
    SH_S,  // SEW, EMUL = LMUL
    SH_W,  // 2 * SEW
    SH_M,  // mask layout, one register
    SH_ONE,  // single element (vmv.s.x)
    SH_F2,  // SEW / 2 (vzext.vf2 source)
    SH_F4,
    SH_F8,
    SH_NR  // whole-register move: nr registers
  } shape_e;

  // Form bits
  localparam int unsigned F_VV = 1;
  localparam int unsigned F_VX = 2;
  localparam int unsigned F_VI = 4;
  localparam int unsigned F_MVV = 8;
  localparam int unsigned F_MVX = 16;
  localparam int unsigned F_FVV = 32;
  localparam int unsigned F_FVF = 64;

  // Instruction groups of the shared cluster, one weight each (env_cfg w_*)
  typedef enum int {
    G_IMUL,
    G_IMACC,
    G_IWMUL,
    G_SMUL,
    G_IDIV,
    G_FDIV,
    G_FARITH,
    G_FFMA,
    G_FWIDE,
    G_FCMP,
    G_FCVT,
    G_FEST,
    // Permute and reduction unit (w_perm, shared out by the pw_* sub-weights)
    G_PSLIDE,
    G_PGATHER,
    G_PCOMPRESS,
    G_PRED,
    G_PFRED,
    G_PMASK,
    G_PMOVE,
    // Element and fault-only-first memory accesses
    G_STRIDE,
    G_FOF,
    G_INDEX
  } grp_e;
  localparam int unsigned NCGRP = 12;  // groups of the shared cluster: G_IMUL .. G_FEST
  localparam int unsigned NGRP = 22;

  typedef struct {
    string       name;
    logic [5:0]  f6;
    int unsigned forms;
    int          vm_fix;    // -1 any, 0 or 1 fixed
    int          vs1_fix;   // -1: operand, else the sub-code in the vs1 field
    bit          vs2_zero;  // vs2 field must be 0
    bit          acc;       // vd is also a source (multiply-add): may be a recent destination
    grp_e        grp;
  } crow_t;

  typedef struct {
    string       name;
    logic [5:0]  f6;
    int unsigned forms;
    int          vm_fix;    // -1 any, 0 or 1 fixed
    int          vs1_fix;   // -1: operand, else the sub-code in the vs1 field
    bit          vs2_zero;  // vs2 field must be 0 (vs2 not read)
    shape_e      vd;
    shape_e      vs2;
    bit          vs1_mask;
  } op_t;

  op_t ops[$];
  crow_t crows[$];
  env_cfg cfg;
  int unsigned n_grp[NGRP];  // instructions generated per cluster group
  int unsigned n_sreq;  // scalar arithmetic instructions generated
  int unsigned n_badfrm;  // cluster instructions made illegal by a reserved frm
  int unsigned n_perm_chain;  // PERM instructions right after a writer of their source
  int unsigned n_idx_prep;  // index operands brought into range (gathers, indexed accesses)
  int unsigned n_stride_kind[8];  // strided accesses per stride kind (stride_kind_e)
  int unsigned n_fof_edge[2];  // fault-only-first loads with element 0 / k > 0 at a page start
  bit stalled;  // generation stopped: no candidate was legal for a long time
  int mh;  // model instance used as decoder (no state)
  host_seg_gen seg;  // segment loads and stores (w_seg)
  int unsigned recent[$];  // recent destination registers

  // Knobs randomized once
  rand int unsigned n;
  rand int unsigned w_valu;
  rand int unsigned w_load;
  rand int unsigned w_store;
  rand int unsigned w_mask_ldst;
  rand int unsigned w_whole;
  rand int unsigned w_illegal;
  rand int unsigned w_scalar;

  constraint c_knobs {
    n inside {[cfg.n_insns * 3 / 4 : cfg.n_insns]};
    w_valu inside {[cfg.w_valu * 3 / 4 : cfg.w_valu]};
    w_load inside {[cfg.w_load * 3 / 4 : cfg.w_load]};
    w_store inside {[cfg.w_store * 3 / 4 : cfg.w_store]};
    w_mask_ldst == cfg.w_mask_ldst;
    w_whole == cfg.w_whole;
    w_illegal == cfg.w_illegal;
    w_scalar == cfg.w_scalar;
  }

  // Current snapshot
  logic [2:0] sew;
  logic [2:0] lmul;
  bit vma;
  bit vta;
  logic [1:0] vxrm;
  logic [2:0] frm;
  int unsigned vl;

  function new(env_cfg c, int model_handle);
    cfg = c;
    mh  = model_handle;
    build_table();
    build_cluster_table();
    build_perm_table();
    seg = new(this, c);
  endfunction

  // Weight of a cluster group.
  function int unsigned grp_w(int unsigned g);
    case (grp_e'(g))
      G_IMUL:   return cfg.w_imul;
      G_IMACC:  return cfg.w_imacc;
      G_IWMUL:  return cfg.w_iwmul;
      G_SMUL:   return cfg.w_smul;
      G_IDIV:   return cfg.w_idiv;
      G_FDIV:   return cfg.w_fdiv;
      G_FARITH: return cfg.w_farith;
      G_FFMA:   return cfg.w_ffma;
      G_FWIDE:  return cfg.w_fwide;
      G_FCMP:   return cfg.w_fcmp;
      G_FCVT:   return cfg.w_fcvt;
      G_FEST:   return cfg.w_fest;
      G_STRIDE: return cfg.w_stride;
      G_FOF:    return cfg.w_fof;
      G_INDEX:  return cfg.w_index;
      default:  return (cfg.w_perm != 0) ? perm_sub_w(grp_e'(g)) : 0;
    endcase
  endfunction

  // Sub-weight of a PERM group (its share of w_perm).
  function int unsigned perm_sub_w(grp_e g);
    case (g)
      G_PSLIDE:    return cfg.pw_slide;
      G_PGATHER:   return cfg.pw_gather;
      G_PCOMPRESS: return cfg.pw_compress;
      G_PRED:      return cfg.pw_red;
      G_PFRED:     return cfg.pw_fred;
      G_PMASK:     return cfg.pw_mask;
      G_PMOVE:     return cfg.pw_move;
      default:     return 0;
    endcase
  endfunction

  function string grp_name(int unsigned g);
    case (grp_e'(g))
      G_IMUL:   return "integer multiply";
      G_IMACC:  return "integer multiply-add";
      G_IWMUL:  return "widening integer multiply";
      G_SMUL:   return "vsmul";
      G_IDIV:   return "integer divide/remainder";
      G_FDIV:   return "FP divide/square root";
      G_FARITH: return "FP add/sub/mul/min/max/sgnj";
      G_FFMA:   return "FP fused multiply-add";
      G_FWIDE:  return "widening FP";
      G_FCMP:   return "FP compare/classify/merge/move";
      G_FCVT:   return "FP conversion";
      G_FEST:   return "FP estimate";
      G_PSLIDE: return "PERM slide";
      G_PGATHER: return "PERM gather";
      G_PCOMPRESS: return "PERM vcompress";
      G_PRED:   return "PERM integer reduction";
      G_PFRED:  return "PERM FP reduction";
      G_PMASK:  return "PERM mask operation";
      G_PMOVE:  return "PERM scalar move";
      G_STRIDE: return "strided load/store";
      G_FOF:    return "fault-only-first load";
      default:  return "indexed load/store";
    endcase
  endfunction

  function int unsigned cluster_w();
    int unsigned t = 0;
    for (int unsigned g = 0; g < NCGRP; g++) t += grp_w(g);
    return t;
  endfunction

  local function void op(string name, logic [5:0] f6, int unsigned forms, shape_e vd,
                         shape_e vs2 = SH_S, int vm_fix = -1, logic [4:0] vs1_code = '0,
                         bit has_code = 0, bit vs2_zero = 0, bit vs1_mask = 0);
    op_t o;
    o.name = name;
    o.f6 = f6;
    o.forms = forms;
    o.vd = vd;
    o.vs2 = vs2;
    o.vm_fix = vm_fix;
    o.vs1_fix = has_code ? int'(vs1_code) : -1;
    o.vs2_zero = vs2_zero;
    o.vs1_mask = vs1_mask;
    ops.push_back(o);
  endfunction

  // The ARITH0 instructions of doc/units/dec.rst (table ARITH0), one row per funct6.
  local function void build_table();
    int unsigned i3 = F_VV | F_VX | F_VI;
    int unsigned i2 = F_VV | F_VX;
    int unsigned m2 = F_MVV | F_MVX;
    op("vadd", 6'b000000, i3, SH_S);
    op("vsub", 6'b000010, i2, SH_S);
    op("vrsub", 6'b000011, F_VX | F_VI, SH_S);
    op("vminu", 6'b000100, i2, SH_S);
    op("vmin", 6'b000101, i2, SH_S);
    op("vmaxu", 6'b000110, i2, SH_S);
    op("vmax", 6'b000111, i2, SH_S);
    op("vand", 6'b001001, i3, SH_S);
    op("vor", 6'b001010, i3, SH_S);
    op("vxor", 6'b001011, i3, SH_S);
    op("vadc", 6'b010000, i3, SH_S, SH_S, 0);
    op("vmadc", 6'b010001, i3, SH_M);
    op("vsbc", 6'b010010, i2, SH_S, SH_S, 0);
    op("vmsbc", 6'b010011, i2, SH_M);
    op("vmerge", 6'b010111, i3, SH_S, SH_S, 0);
    op("vmv.v", 6'b010111, i3, SH_S, SH_NONE, 1, '0, 0, 1);
    op("vmseq", 6'b011000, i3, SH_M);
    op("vmsne", 6'b011001, i3, SH_M);
    op("vmsltu", 6'b011010, i2, SH_M);
    op("vmslt", 6'b011011, i2, SH_M);
    op("vmsleu", 6'b011100, i3, SH_M);
    op("vmsle", 6'b011101, i3, SH_M);
    op("vmsgtu", 6'b011110, F_VX | F_VI, SH_M);
    op("vmsgt", 6'b011111, F_VX | F_VI, SH_M);
    op("vsaddu", 6'b100000, i3, SH_S);
    op("vsadd", 6'b100001, i3, SH_S);
    op("vssubu", 6'b100010, i2, SH_S);
    op("vssub", 6'b100011, i2, SH_S);
    op("vsll", 6'b100101, i3, SH_S);
    op("vsrl", 6'b101000, i3, SH_S);
    op("vsra", 6'b101001, i3, SH_S);
    op("vssrl", 6'b101010, i3, SH_S);
    op("vssra", 6'b101011, i3, SH_S);
    op("vnsrl", 6'b101100, i3, SH_S, SH_W);
    op("vnsra", 6'b101101, i3, SH_S, SH_W);
    op("vnclipu", 6'b101110, i3, SH_S, SH_W);
    op("vnclip", 6'b101111, i3, SH_S, SH_W);
    op("vmvnr", 6'b100111, F_VI, SH_NR, SH_NR, 1, '0, 1);
    op("vaaddu", 6'b001000, m2, SH_S);
    op("vaadd", 6'b001001, m2, SH_S);
    op("vasubu", 6'b001010, m2, SH_S);
    op("vasub", 6'b001011, m2, SH_S);
    op("vwaddu", 6'b110000, m2, SH_W);
    op("vwadd", 6'b110001, m2, SH_W);
    op("vwsubu", 6'b110010, m2, SH_W);
    op("vwsub", 6'b110011, m2, SH_W);
    op("vwaddu.w", 6'b110100, m2, SH_W, SH_W);
    op("vwadd.w", 6'b110101, m2, SH_W, SH_W);
    op("vwsubu.w", 6'b110110, m2, SH_W, SH_W);
    op("vwsub.w", 6'b110111, m2, SH_W, SH_W);
    op("vzext.vf8", 6'b010010, F_MVV, SH_S, SH_F8, -1, 5'b00010, 1);
    op("vsext.vf8", 6'b010010, F_MVV, SH_S, SH_F8, -1, 5'b00011, 1);
    op("vzext.vf4", 6'b010010, F_MVV, SH_S, SH_F4, -1, 5'b00100, 1);
    op("vsext.vf4", 6'b010010, F_MVV, SH_S, SH_F4, -1, 5'b00101, 1);
    op("vzext.vf2", 6'b010010, F_MVV, SH_S, SH_F2, -1, 5'b00110, 1);
    op("vsext.vf2", 6'b010010, F_MVV, SH_S, SH_F2, -1, 5'b00111, 1);
    op("vmandn", 6'b011000, F_MVV, SH_M, SH_M, 1, '0, 0, 0, 1);
    op("vmand", 6'b011001, F_MVV, SH_M, SH_M, 1, '0, 0, 0, 1);
    op("vmor", 6'b011010, F_MVV, SH_M, SH_M, 1, '0, 0, 0, 1);
    op("vmxor", 6'b011011, F_MVV, SH_M, SH_M, 1, '0, 0, 0, 1);
    op("vmorn", 6'b011100, F_MVV, SH_M, SH_M, 1, '0, 0, 0, 1);
    op("vmnand", 6'b011101, F_MVV, SH_M, SH_M, 1, '0, 0, 0, 1);
    op("vmnor", 6'b011110, F_MVV, SH_M, SH_M, 1, '0, 0, 0, 1);
    op("vmxnor", 6'b011111, F_MVV, SH_M, SH_M, 1, '0, 0, 0, 1);
    op("vid.v", 6'b010100, F_MVV, SH_S, SH_NONE, -1, 5'b10001, 1, 1);
    op("vmv.s.x", 6'b010000, F_MVX, SH_ONE, SH_NONE, 1, '0, 0, 1);
  endfunction

  local function void cop(string name, logic [5:0] f6, int unsigned forms, grp_e g,
                          int vs1_code = -1, int vm_fix = -1, bit vs2_zero = 0, bit acc = 0);
    crow_t o;
    o.name = name;
    o.f6 = f6;
    o.forms = forms;
    o.vm_fix = vm_fix;
    o.vs1_fix = vs1_code;
    o.vs2_zero = vs2_zero;
    o.acc = acc;
    o.grp = g;
    crows.push_back(o);
  endfunction

  // The ARITH1 and ARITH2 instructions of doc/units/dec.rst (tables ARITH1 and ARITH2),
  // RISC-V "V" Vector Extension 1.0, sections 11.10 to 11.14, 12.3 and 13.
  local function void build_cluster_table();
    int unsigned m2 = F_MVV | F_MVX;
    int unsigned f2 = F_FVV | F_FVF;
    cop("vmul", 6'b100101, m2, G_IMUL);
    cop("vmulh", 6'b100111, m2, G_IMUL);
    cop("vmulhu", 6'b100100, m2, G_IMUL);
    cop("vmulhsu", 6'b100110, m2, G_IMUL);
    cop("vmacc", 6'b101101, m2, G_IMACC, -1, -1, 0, 1);
    cop("vnmsac", 6'b101111, m2, G_IMACC, -1, -1, 0, 1);
    cop("vmadd", 6'b101001, m2, G_IMACC, -1, -1, 0, 1);
    cop("vnmsub", 6'b101011, m2, G_IMACC, -1, -1, 0, 1);
    cop("vwmul", 6'b111011, m2, G_IWMUL);
    cop("vwmulu", 6'b111000, m2, G_IWMUL);
    cop("vwmulsu", 6'b111010, m2, G_IWMUL);
    cop("vwmaccu", 6'b111100, m2, G_IWMUL, -1, -1, 0, 1);
    cop("vwmacc", 6'b111101, m2, G_IWMUL, -1, -1, 0, 1);
    cop("vwmaccsu", 6'b111111, m2, G_IWMUL, -1, -1, 0, 1);
    cop("vwmaccus", 6'b111110, F_MVX, G_IWMUL, -1, -1, 0, 1);
    cop("vsmul", 6'b100111, F_VV | F_VX, G_SMUL);
    cop("vdivu", 6'b100000, m2, G_IDIV);
    cop("vdiv", 6'b100001, m2, G_IDIV);
    cop("vremu", 6'b100010, m2, G_IDIV);
    cop("vrem", 6'b100011, m2, G_IDIV);
    cop("vfdiv", 6'b100000, f2, G_FDIV);
    cop("vfrdiv", 6'b100001, F_FVF, G_FDIV);
    cop("vfsqrt", 6'b010011, F_FVV, G_FDIV, 'b00000);
    cop("vfadd", 6'b000000, f2, G_FARITH);
    cop("vfsub", 6'b000010, f2, G_FARITH);
    cop("vfrsub", 6'b100111, F_FVF, G_FARITH);
    cop("vfmul", 6'b100100, f2, G_FARITH);
    cop("vfmin", 6'b000100, f2, G_FARITH);
    cop("vfmax", 6'b000110, f2, G_FARITH);
    cop("vfsgnj", 6'b001000, f2, G_FARITH);
    cop("vfsgnjn", 6'b001001, f2, G_FARITH);
    cop("vfsgnjx", 6'b001010, f2, G_FARITH);
    cop("vfmadd", 6'b101000, f2, G_FFMA, -1, -1, 0, 1);
    cop("vfnmadd", 6'b101001, f2, G_FFMA, -1, -1, 0, 1);
    cop("vfmsub", 6'b101010, f2, G_FFMA, -1, -1, 0, 1);
    cop("vfnmsub", 6'b101011, f2, G_FFMA, -1, -1, 0, 1);
    cop("vfmacc", 6'b101100, f2, G_FFMA, -1, -1, 0, 1);
    cop("vfnmacc", 6'b101101, f2, G_FFMA, -1, -1, 0, 1);
    cop("vfmsac", 6'b101110, f2, G_FFMA, -1, -1, 0, 1);
    cop("vfnmsac", 6'b101111, f2, G_FFMA, -1, -1, 0, 1);
    cop("vfwadd", 6'b110000, f2, G_FWIDE);
    cop("vfwsub", 6'b110010, f2, G_FWIDE);
    cop("vfwadd.w", 6'b110100, f2, G_FWIDE);
    cop("vfwsub.w", 6'b110110, f2, G_FWIDE);
    cop("vfwmul", 6'b111000, f2, G_FWIDE);
    cop("vfwmacc", 6'b111100, f2, G_FWIDE, -1, -1, 0, 1);
    cop("vfwnmacc", 6'b111101, f2, G_FWIDE, -1, -1, 0, 1);
    cop("vfwmsac", 6'b111110, f2, G_FWIDE, -1, -1, 0, 1);
    cop("vfwnmsac", 6'b111111, f2, G_FWIDE, -1, -1, 0, 1);
    cop("vmfeq", 6'b011000, f2, G_FCMP);
    cop("vmfle", 6'b011001, f2, G_FCMP);
    cop("vmflt", 6'b011011, f2, G_FCMP);
    cop("vmfne", 6'b011100, f2, G_FCMP);
    cop("vmfgt", 6'b011101, F_FVF, G_FCMP);
    cop("vmfge", 6'b011111, F_FVF, G_FCMP);
    cop("vfclass", 6'b010011, F_FVV, G_FCMP, 'b10000);
    cop("vfmerge", 6'b010111, F_FVF, G_FCMP, -1, 0);
    cop("vfmv.v.f", 6'b010111, F_FVF, G_FCMP, -1, 1, 1);
    cop("vfmv.s.f", 6'b010000, F_FVF, G_FCMP, -1, 1, 1);
    cop("vfcvt.xu.f", 6'b010010, F_FVV, G_FCVT, 'b00000);
    cop("vfcvt.x.f", 6'b010010, F_FVV, G_FCVT, 'b00001);
    cop("vfcvt.f.xu", 6'b010010, F_FVV, G_FCVT, 'b00010);
    cop("vfcvt.f.x", 6'b010010, F_FVV, G_FCVT, 'b00011);
    cop("vfcvt.rtz.xu.f", 6'b010010, F_FVV, G_FCVT, 'b00110);
    cop("vfcvt.rtz.x.f", 6'b010010, F_FVV, G_FCVT, 'b00111);
    cop("vfwcvt.xu.f", 6'b010010, F_FVV, G_FCVT, 'b01000);
    cop("vfwcvt.x.f", 6'b010010, F_FVV, G_FCVT, 'b01001);
    cop("vfwcvt.f.xu", 6'b010010, F_FVV, G_FCVT, 'b01010);
    cop("vfwcvt.f.x", 6'b010010, F_FVV, G_FCVT, 'b01011);
    cop("vfwcvt.f.f", 6'b010010, F_FVV, G_FCVT, 'b01100);
    cop("vfwcvt.rtz.xu.f", 6'b010010, F_FVV, G_FCVT, 'b01110);
    cop("vfwcvt.rtz.x.f", 6'b010010, F_FVV, G_FCVT, 'b01111);
    cop("vfncvt.xu.f", 6'b010010, F_FVV, G_FCVT, 'b10000);
    cop("vfncvt.x.f", 6'b010010, F_FVV, G_FCVT, 'b10001);
    cop("vfncvt.f.xu", 6'b010010, F_FVV, G_FCVT, 'b10010);
    cop("vfncvt.f.x", 6'b010010, F_FVV, G_FCVT, 'b10011);
    cop("vfncvt.f.f", 6'b010010, F_FVV, G_FCVT, 'b10100);
    cop("vfncvt.rod.f.f", 6'b010010, F_FVV, G_FCVT, 'b10101);
    cop("vfncvt.rtz.xu.f", 6'b010010, F_FVV, G_FCVT, 'b10110);
    cop("vfncvt.rtz.x.f", 6'b010010, F_FVV, G_FCVT, 'b10111);
    cop("vfrsqrt7", 6'b010011, F_FVV, G_FEST, 'b00100);
    cop("vfrec7", 6'b010011, F_FVV, G_FEST, 'b00101);
  endfunction

  // The PERM instructions of doc/units/dec.rst (table PERM), RISC-V "V" Vector Extension 1.0,
  // sections 14 (reductions), 15 (mask instructions) and 16 (permutations). vmv.s.x, vid.v
  // and vmv<nr>r.v are ARITH0 instructions (VALU table), vfmv.s.f an ARITH2 one (G_FCMP).
  local function void build_perm_table();
    cop("vslideup", 6'b001110, F_VX | F_VI, G_PSLIDE);
    cop("vslidedown", 6'b001111, F_VX | F_VI, G_PSLIDE);
    cop("vslide1up", 6'b001110, F_MVX, G_PSLIDE);
    cop("vslide1down", 6'b001111, F_MVX, G_PSLIDE);
    cop("vfslide1up", 6'b001110, F_FVF, G_PSLIDE);
    cop("vfslide1down", 6'b001111, F_FVF, G_PSLIDE);
    cop("vrgather", 6'b001100, F_VV | F_VX | F_VI, G_PGATHER);
    cop("vrgatherei16", 6'b001110, F_VV, G_PGATHER);
    cop("vcompress", 6'b010111, F_MVV, G_PCOMPRESS, -1, 1);
    cop("vredsum", 6'b000000, F_MVV, G_PRED);
    cop("vredand", 6'b000001, F_MVV, G_PRED);
    cop("vredor", 6'b000010, F_MVV, G_PRED);
    cop("vredxor", 6'b000011, F_MVV, G_PRED);
    cop("vredminu", 6'b000100, F_MVV, G_PRED);
    cop("vredmin", 6'b000101, F_MVV, G_PRED);
    cop("vredmaxu", 6'b000110, F_MVV, G_PRED);
    cop("vredmax", 6'b000111, F_MVV, G_PRED);
    cop("vwredsumu", 6'b110000, F_VV, G_PRED);
    cop("vwredsum", 6'b110001, F_VV, G_PRED);
    cop("vfredusum", 6'b000001, F_FVV, G_PFRED);
    cop("vfredosum", 6'b000011, F_FVV, G_PFRED);
    cop("vfredmin", 6'b000101, F_FVV, G_PFRED);
    cop("vfredmax", 6'b000111, F_FVV, G_PFRED);
    cop("vfwredusum", 6'b110001, F_FVV, G_PFRED);
    cop("vfwredosum", 6'b110011, F_FVV, G_PFRED);
    cop("vcpop.m", 6'b010000, F_MVV, G_PMASK, 'b10000);
    cop("vfirst.m", 6'b010000, F_MVV, G_PMASK, 'b10001);
    cop("vmsbf.m", 6'b010100, F_MVV, G_PMASK, 'b00001);
    cop("vmsof.m", 6'b010100, F_MVV, G_PMASK, 'b00010);
    cop("vmsif.m", 6'b010100, F_MVV, G_PMASK, 'b00011);
    cop("viota.m", 6'b010100, F_MVV, G_PMASK, 'b10000);
    cop("vmv.x.s", 6'b010000, F_MVV, G_PMOVE, 'b00000, 1);
    cop("vfmv.f.s", 6'b010000, F_FVV, G_PMOVE, 'b00000, 1);
  endfunction

  // ---- random helpers
  static function int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  static function bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function logic [63:0] rand_scalar();
    case ($urandom % 6)
      0: return 64'(urange(0, 31));
      1: return '1;
      2: return 64'h8000_0000_0000_0000 >> (8 * ($urandom % 8));
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // A new vtype and vl: every legal (SEW, LMUL) pair, vl mostly VLMAX or a tail.
  function void new_vtype();
    do begin
      sew = 3'(urange(0, 3));
      case ($urandom % 7)
        0: lmul = pip_isa_pkg::LMUL_F8;
        1: lmul = pip_isa_pkg::LMUL_F4;
        2: lmul = pip_isa_pkg::LMUL_F2;
        3: lmul = pip_isa_pkg::LMUL_1;
        4: lmul = pip_isa_pkg::LMUL_2;
        5: lmul = pip_isa_pkg::LMUL_4;
        default: lmul = pip_isa_pkg::LMUL_8;
      endcase
    end while (!host_isa::vtype_ok(
        sew, lmul
    ));
    vma  = 1'($urandom);
    vta  = 1'($urandom);
    vxrm = 2'($urandom);
    // frm is drawn only for programs with cluster or PERM instructions, so that the random
    // streams of the other programs do not change.
    if (cluster_w() != 0 || cfg.w_perm != 0) frm = 3'(urange(0, 4));
    case ($urandom % 10)
      0: vl = 0;
      1, 2, 3: vl = urange(1, host_isa::vlmax(sew, lmul));
      default: vl = host_isa::vlmax(sew, lmul);
    endcase
  endfunction

  function int unsigned pick_vstart(int unsigned evl);
    if (evl == 0 || !chance(cfg.p_vstart)) return 0;
    return urange(0, evl - 1);
  endfunction

  // A register aligned to a group of g registers; with p_dep percent a recent destination.
  function int unsigned pick_reg(int unsigned g, bit allow_dep = 1);
    int unsigned r;
    if (allow_dep && recent.size() != 0 && chance(cfg.p_dep)) begin
      r = recent[$urandom%recent.size()];
      return r - (r % g);
    end
    return (($urandom % 32) / g) * g;
  endfunction

  function void note_dest(int unsigned r);
    recent.push_back(r);
    if (recent.size() > 4) void'(recent.pop_front());
  endfunction

  function int unsigned shape_regs(shape_e s);
    int l = host_isa::lmul_l2(lmul);
    case (s)
      SH_S: return host_isa::group_regs(l);
      SH_W: return host_isa::group_regs(l + 1);
      SH_F2: return host_isa::group_regs(l - 1);
      SH_F4: return host_isa::group_regs(l - 2);
      SH_F8: return host_isa::group_regs(l - 3);
      default: return 1;
    endcase
  endfunction

  // Legal under the RTL's built set with the current snapshot (reference model decoder).
  function bit legal(host_item it);
    void'(pip_model_dpi_pkg::pip_model_decode(
        mh,
        it.disp.insn,
        int'(it.disp.vtype),
        longint'(it.disp.vl),
        longint'(it.disp.vstart),
        int'(it.disp.frm)
    ));
    return pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_LEGAL) != 0;
  endfunction

  function host_item snap_item(string name, logic [31:0] insn, logic [63:0] opa,
                               int unsigned vstart);
    host_item it = new();
    it.name = name;
    it.disp = '0;
    it.disp.insn = insn;
    it.disp.pc = pc;
    it.disp.opa = opa;
    it.disp.vtype.vsew = sew;
    it.disp.vtype.vlmul = lmul;
    it.disp.vtype.vma = vma;
    it.disp.vtype.vta = vta;
    it.disp.vl = pip_pkg::pip_vl_t'(vl);
    it.disp.vstart = pip_pkg::pip_vl_t'(vstart);
    it.disp.vxrm = vxrm;
    it.disp.frm = frm;
    it.disp.priv = 2'd3;
    return it;
  endfunction

  // ---- shared cluster instructions (ARITH1, ARITH2)
  // Scalar operand of an .vf form: f[rs1] at SEW (binary32 NaN-boxed).
  function logic [63:0] rand_fscalar();
    return host_isa::fp_reg((sew == pip_isa_pkg::SEW_64) ? 64 : 32, cfg.p_nobox);
  endfunction

  function int dec(pip_model_dpi_pkg::pip_model_dec_e f);
    return int'(pip_model_dpi_pkg::pip_model_dec(mh, f));
  endfunction

  // Registers of an operand from the decoder's record of the last legal() call.
  function int unsigned dec_regs(pip_model_dpi_pkg::pip_model_dec_e emul, bit mask);
    return mask ? 1 : host_isa::group_regs(dec(emul));
  endfunction

  // One instruction of group g. A probe with non-overlapping, aligned operand groups
  // (vd v24, vs2 v8, vs1 v16) asks the decoder whether the row is legal at the current
  // snapshot (SEW, LMUL, frm) and for the EMUL of every operand; registers are then drawn at
  // those alignments and the candidate is checked again (overlap and v0 rules).
  function host_item gen_cluster(grp_e g);
    crow_t rows[$] = crows.find with (item.grp == g);
    for (int attempt = 0; attempt < 32; attempt++) begin
      crow_t o = rows[$urandom%rows.size()];
      int unsigned forms[$];
      int unsigned form;
      logic [2:0] f3;
      bit vm;
      int unsigned gd, g2, g1;
      host_item it;
      if (attempt % 8 == 7) new_vtype();
      for (int b = 0; b < 7; b++) if (o.forms[b]) forms.push_back(1 << b);
      form = forms[$urandom%forms.size()];
      case (form)
        F_VV: f3 = pip_isa_pkg::F3_OPIVV;
        F_VX: f3 = pip_isa_pkg::F3_OPIVX;
        F_MVV: f3 = pip_isa_pkg::F3_OPMVV;
        F_MVX: f3 = pip_isa_pkg::F3_OPMVX;
        F_FVV: f3 = pip_isa_pkg::F3_OPFVV;
        default: f3 = pip_isa_pkg::F3_OPFVF;
      endcase
      vm = (o.vm_fix >= 0) ? 1'(o.vm_fix) : !chance(cfg.p_masked);
      it = snap_item(
          o.name,
          host_isa::opv(
              o.f6, f3, vm, o.vs2_zero ? 0 : 8, (o.vs1_fix >= 0) ? o.vs1_fix : 16, 24
          ),
          0,
          0
      );
      if (!legal(it)) continue;
      gd = dec_regs(pip_model_dpi_pkg::DEC_EMUL_VD, dec(pip_model_dpi_pkg::DEC_VD_MASK) != 0);
      g2 = dec_regs(pip_model_dpi_pkg::DEC_EMUL_VS2, dec(pip_model_dpi_pkg::DEC_VS2_MASK) != 0);
      g1 = dec_regs(pip_model_dpi_pkg::DEC_EMUL_VS1, dec(pip_model_dpi_pkg::DEC_VS1_MASK) != 0);
      for (int r = 0; r < 16; r++) begin
        int unsigned vd = pick_reg(gd, o.acc);
        int unsigned vs2 = o.vs2_zero ? 0 : pick_reg(g2);
        int unsigned vs1;
        logic [63:0] opa = '0;
        if (o.vs1_fix >= 0) vs1 = o.vs1_fix;
        else if (form == F_VV || form == F_MVV || form == F_FVV) vs1 = pick_reg(g1);
        else vs1 = urange(0, 31);  // rs1 number (unused)
        if (form == F_VX || form == F_MVX) opa = rand_scalar();
        if (form == F_FVF) opa = rand_fscalar();
        it = snap_item(o.name, host_isa::opv(o.f6, f3, vm, vs2, vs1, vd), opa, 0);
        it.disp.vstart = pip_pkg::pip_vl_t'(pick_vstart(vl));
        if (legal(it)) begin
          note_dest(vd);
          n_grp[g]++;
          // A reserved frm (5..7): illegal for an instruction that rounds, legal otherwise.
          if (chance(cfg.p_badfrm)) begin
            it.disp.frm = 3'(urange(5, 7));
            if (!legal(it)) n_badfrm++;
          end
          return it;
        end
      end
    end
    return null;
  endfunction

  // ---- permute and reduction unit (PERM)
  function logic [2:0] form_f3(int unsigned form);
    case (form)
      F_VV: return pip_isa_pkg::F3_OPIVV;
      F_VX: return pip_isa_pkg::F3_OPIVX;
      F_VI: return pip_isa_pkg::F3_OPIVI;
      F_MVV: return pip_isa_pkg::F3_OPMVV;
      F_MVX: return pip_isa_pkg::F3_OPMVX;
      F_FVV: return pip_isa_pkg::F3_OPFVV;
      default: return pip_isa_pkg::F3_OPFVF;
    endcase
  endfunction

  // Offset of vslideup/vslidedown.vx, or index of vrgather.vx: zero, one, small, whole EGs,
  // around VLMAX (last element, first one past it), and huge values (the offset is an XLEN
  // unsigned value: a slide by more than VLMAX moves nothing in, a gather index past VLMAX
  // reads zero).
  function logic [63:0] perm_xoffset();
    int unsigned vlm = host_isa::vlmax(sew, lmul);
    int unsigned epe = pip_pkg::DLEN_BYTES >> sew;
    case ($urandom % 10)
      0: return 64'd0;
      1: return 64'd1;
      2: return 64'(urange(2, 9));
      3: return 64'(epe * urange(1, 4));
      4: return 64'(vlm - 1);
      5: return 64'(vlm + urange(0, 3));
      6: return {$urandom, $urandom};
      7: return 64'h8000_0000_0000_0000 | 64'(urange(0, 3));
      default: return 64'(urange(0, vlm));
    endcase
  endfunction

  // An instruction that writes register group r (g registers) right before a PERM instruction
  // that reads it, so that the PERM instruction chains on it: a unit-stride load, a VALU or a
  // multiply instruction at the current vtype; for a mask source a compare (VALU) or vlm.v.
  // A single-element source (reductions' vs1, the scalar moves' vs2) is written at LMUL 1.
  function void perm_producer(int unsigned r, bit mask, int unsigned g);
    host_item it = null;
    int unsigned esz = 1 << sew;
    int unsigned src;
    bit one = !mask && g != shape_regs(SH_S);
    int unsigned nel = one ? host_isa::vlmax(sew, pip_isa_pkg::LMUL_1) : vl;
    for (int t = 0; t < 8 && it == null; t++) begin
      if (mask) begin
        if (chance(70)) begin
          // vmsltu.vx r, src, threshold: a mask of random density (sparse ones too)
          src = pick_reg(shape_regs(SH_S), 0);
          it = snap_item(
              "vmsltu.vx",
              host_isa::opv(
                  6'b011010, pip_isa_pkg::F3_OPIVX, 1, src, 11, r
              ),
              {$urandom, $urandom} >> urange(
                  0, 63
              ),
              0
          );
        end else begin
          it = snap_item(
              "vlm",
              host_isa::mem(
                  0, 0, 1, pip_isa_pkg::UMOP_MASK, 10, pip_isa_pkg::MW_E8, r
              ),
              pick_addr(
                  (vl + 7) / 8, 1
              ),
              0
          );
        end
      end else begin
        case ($urandom % 3)
          0:
          it = snap_item(
              $sformatf(
                  "vle%0d", 8 * esz
              ),
              host_isa::mem(
                  0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(esz), r
              ),
              pick_addr(
                  nel * esz, esz
              ),
              0
          );
          1:
          it = snap_item(
              "vadd.vx",
              host_isa::opv(
                  6'b000000, pip_isa_pkg::F3_OPIVX, 1, r, 11, r
              ),
              rand_scalar(),
              0
          );
          default:
          it = snap_item(
              "vmul.vx",
              host_isa::opv(
                  6'b100101, pip_isa_pkg::F3_OPMVX, 1, r, 11, r
              ),
              rand_scalar(),
              0
          );
        endcase
        if (one) begin
          it.disp.vtype.vlmul = pip_isa_pkg::LMUL_1;
          it.disp.vl = pip_pkg::pip_vl_t'(nel);
        end
      end
      if (!legal(it)) it = null;
    end
    if (it == null) return;
    push(it);
    note_dest(r);
    n_perm_chain++;
  endfunction

  // vand.vx that brings the index operand of a vector gather (g registers at index EEW 8 <<
  // ieew) into [0, 2 * VLMAX): about half the indices select an element, the others read
  // zero.
  function void gather_index_prep(int unsigned r, int ieew_l2, int emul_l2);
    host_item it;
    int unsigned vlm = host_isa::vlmax(sew, lmul);
    if (emul_l2 < -3 || emul_l2 > 3) return;
    it = snap_item("vand.vx", host_isa::opv(6'b001001, pip_isa_pkg::F3_OPIVX, 1, r, 11, r),
                   64'(2 * vlm - 1), 0);
    it.disp.vtype.vsew = 3'(ieew_l2);
    it.disp.vtype.vlmul = host_isa::lmul_enc(emul_l2);
    if (!legal(it)) return;
    push(it);
    n_idx_prep++;
  endfunction

  // One PERM instruction of group g. As for the cluster, a probe with non-overlapping aligned
  // operands asks the decoder whether the row is legal at this snapshot and for the operand
  // shapes; registers are then drawn at those alignments and the candidate is checked again
  // (overlap, v0 and vstart rules: a vstart the instruction does not allow is dropped).
  function host_item gen_perm(grp_e g);
    crow_t rows[$] = crows.find with (item.grp == g);
    for (int attempt = 0; attempt < 32; attempt++) begin
      crow_t o = rows[$urandom%rows.size()];
      int unsigned forms[$];
      int unsigned form;
      logic [2:0] f3;
      bit vm;
      bit vv;
      int unsigned gd, g2, g1;
      bit vd_wr, vs2_mask;
      int emul1, eew1;
      host_item it;
      forms.delete();
      if (attempt % 8 == 7) new_vtype();
      for (int b = 0; b < 7; b++) if (o.forms[b]) forms.push_back(1 << b);
      form = forms[$urandom%forms.size()];
      f3 = form_f3(form);
      vv = (form == F_VV || form == F_MVV || form == F_FVV);
      vm = (o.vm_fix >= 0) ? 1'(o.vm_fix) : !chance(cfg.p_masked);
      it = snap_item(o.name, host_isa::opv(o.f6, f3, vm, 8, (o.vs1_fix >= 0) ? o.vs1_fix : 16, 24),
                     0, 0);
      if (!legal(it)) continue;
      gd = dec_regs(pip_model_dpi_pkg::DEC_EMUL_VD, dec(pip_model_dpi_pkg::DEC_VD_MASK) != 0);
      g2 = dec_regs(pip_model_dpi_pkg::DEC_EMUL_VS2, dec(pip_model_dpi_pkg::DEC_VS2_MASK) != 0);
      g1 = dec_regs(pip_model_dpi_pkg::DEC_EMUL_VS1, dec(pip_model_dpi_pkg::DEC_VS1_MASK) != 0);
      vd_wr = dec(pip_model_dpi_pkg::DEC_VD_WR) != 0;
      vs2_mask = dec(pip_model_dpi_pkg::DEC_VS2_MASK) != 0;
      emul1 = dec(pip_model_dpi_pkg::DEC_EMUL_VS1);
      eew1 = dec(pip_model_dpi_pkg::DEC_EEW_VS1);
      for (int r = 0; r < 16; r++) begin
        int unsigned vd = pick_reg(gd, 1'($urandom));
        int unsigned vs2 = pick_reg(g2);
        int unsigned vs1;
        logic [63:0] opa = '0;
        if (o.vs1_fix >= 0) vs1 = o.vs1_fix;
        else if (vv) vs1 = pick_reg(g1);
        else vs1 = urange(0, 31);  // immediate (offset or index), or rs1 number (unused)
        if (form == F_VX) opa = perm_xoffset();
        if (form == F_MVX) opa = rand_scalar();
        if (form == F_FVF) opa = rand_fscalar();
        it = snap_item(o.name, host_isa::opv(o.f6, f3, vm, vs2, vs1, vd), opa, 0);
        it.disp.vstart = pip_pkg::pip_vl_t'(pick_vstart(vl));
        if (it.disp.vstart != 0 && !legal(it)) it.disp.vstart = '0;
        if (legal(it)) begin
          // Registers the instruction reads are written right before it (chaining).
          if (o.grp == G_PGATHER && vv && chance(cfg.p_perm_idx)) begin
            gather_index_prep(vs1, eew1, emul1);
          end
          if (chance(cfg.p_perm_chain)) perm_producer(vs2, vs2_mask, g2);
          if (vd_wr) note_dest(vd);
          n_grp[g]++;
          // A reserved frm makes the FP sums illegal; min/max and the other PERM
          // instructions do not round.
          if (o.grp == G_PFRED && chance(cfg.p_badfrm)) begin
            it.disp.frm = 3'(urange(5, 7));
            if (!legal(it)) n_badfrm++;
          end
          return it;
        end
      end
    end
    return null;
  endfunction

  // A PERM instruction of a group drawn by the sub-weights: half the time at random, half
  // the time the group furthest behind its share (fewest instructions per unit of weight),
  // so that a small w_perm still reaches every group with a weight.
  function host_item gen_perm_any();
    int unsigned tot = 0;
    int unsigned p;
    int best = -1;
    for (int g = G_PSLIDE; g <= G_PMOVE; g++) tot += perm_sub_w(grp_e'(g));
    if (tot == 0) return null;
    if (chance(50)) begin
      for (int g = G_PSLIDE; g <= G_PMOVE; g++) begin
        if (perm_sub_w(grp_e'(g)) == 0) continue;
        if (best < 0 || longint'(n_grp[g]) * longint'(perm_sub_w(
                grp_e'(best)
            )) < longint'(n_grp[best]) * longint'(perm_sub_w(
                grp_e'(g)
            ))) begin
          best = g;
        end
      end
      return gen_perm(grp_e'(best));
    end
    p = $urandom % tot;
    for (int g = G_PSLIDE; g <= G_PMOVE; g++) begin
      if (p < perm_sub_w(grp_e'(g))) return gen_perm(grp_e'(g));
      p -= perm_sub_w(grp_e'(g));
    end
    return null;
  endfunction

  // ---- VALU instruction
  function host_item gen_valu();
    for (int attempt = 0; attempt < 64; attempt++) begin
      op_t o = ops[$urandom%ops.size()];
      int unsigned forms[$];
      int unsigned form;
      logic [2:0] f3;
      bit vm;
      int unsigned vd, vs2, vs1, nr;
      logic [63:0] opa = '0;
      host_item it;
      for (int b = 0; b < 5; b++) if (o.forms[b]) forms.push_back(1 << b);
      form = forms[$urandom%forms.size()];
      case (form)
        F_VV: f3 = pip_isa_pkg::F3_OPIVV;
        F_VX: f3 = pip_isa_pkg::F3_OPIVX;
        F_VI: f3 = pip_isa_pkg::F3_OPIVI;
        F_MVV: f3 = pip_isa_pkg::F3_OPMVV;
        default: f3 = pip_isa_pkg::F3_OPMVX;
      endcase
      vm = (o.vm_fix >= 0) ? 1'(o.vm_fix) : !chance(cfg.p_masked);
      nr = 1 << urange(0, 3);
      for (int r = 0; r < 16; r++) begin
        int unsigned gd = (o.vd == SH_NR) ? nr : shape_regs(o.vd);
        int unsigned g2 = (o.vs2 == SH_NR) ? nr : shape_regs(o.vs2);
        int unsigned g1 = o.vs1_mask ? 1 : shape_regs(SH_S);
        vd  = pick_reg(gd, 0);
        vs2 = o.vs2_zero ? 0 : pick_reg(g2);
        if (o.vs1_fix >= 0) vs1 = (o.name == "vmvnr") ? nr - 1 : o.vs1_fix;
        else if (form == F_VV || form == F_MVV) vs1 = pick_reg(g1);
        else vs1 = urange(0, 31);  // immediate, or rs1 number (unused)
        if (form == F_VX || form == F_MVX) opa = rand_scalar();
        it = snap_item(o.name, host_isa::opv(o.f6, f3, vm, vs2, vs1, vd), opa, 0);
        if (o.name == "vmvnr") begin
          it.disp.vl = 0;  // evl = nr * VLEN / SEW, vl is not used
          it.disp.vstart = pip_pkg::pip_vl_t'(pick_vstart(nr * pip_cfg_pkg::VLEN / (8 << sew)));
        end else begin
          it.disp.vstart = pip_pkg::pip_vl_t'(pick_vstart(vl));
        end
        if (legal(it)) begin
          note_dest(vd);
          return it;
        end
      end
    end
    return null;
  endfunction

  // ---- memory instructions
  // Base address for an access of nbytes from element 0, inside the data region.
  function logic [63:0] pick_addr(int unsigned nbytes, int unsigned eew);
    longint unsigned lo = cfg.data_base;
    longint unsigned span = longint'(cfg.data_pages) * 4096;
    longint unsigned a;
    if (longint'(nbytes) >= span) nbytes = int'(span) - 1;
    if (chance(cfg.p_cross) && nbytes > eew) begin
      longint unsigned pg = lo + 4096 * longint'(urange(1, cfg.data_pages - 1));
      a = pg - longint'(urange(1, nbytes - 1));
    end else begin
      a = lo + (longint'($urandom) % (span - longint'(nbytes)));
    end
    a = a - (a % longint'(eew));
    if (a < lo) a = lo;
    if (eew > 1 && chance(cfg.p_misalign)) a = a + 1;
    return a;
  endfunction

  function host_item gen_unit(bit store);
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned eew = 1 << urange(0, 3);
      int emul = host_isa::lmul_l2(lmul) + $clog2(eew) - int'(sew);
      int unsigned g;
      int unsigned vd;
      bit vm;
      host_item it;
      if (emul < -3 || emul > 3) continue;
      g = host_isa::group_regs(emul);
      vm = !chance(cfg.p_masked);
      vd = store ? pick_reg(g) : pick_reg(g, 0);
      it = snap_item(
          store ? $sformatf(
              "vse%0d", 8 * eew
          ) : $sformatf(
              "vle%0d", 8 * eew
          ),
          host_isa::mem(
              store, 0, vm, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(eew), vd
          ),
          pick_addr(
              vl * eew, eew
          ),
          pick_vstart(
              vl)
      );
      if (legal(it)) begin
        if (!store) note_dest(vd);
        return it;
      end
    end
    return null;
  endfunction

  function host_item gen_mask_ldst(bit store);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int unsigned evl = (vl + 7) / 8;
      int unsigned vd = store ? pick_reg(1) : pick_reg(1, 0);
      host_item it = snap_item(
          store ? "vsm" : "vlm",
          host_isa::mem(
              store, 0, 1, pip_isa_pkg::UMOP_MASK, 10, pip_isa_pkg::MW_E8, vd
          ),
          pick_addr(
              evl, 1
          ),
          pick_vstart(
              evl)
      );
      if (legal(it)) begin
        if (!store) note_dest(vd);
        return it;
      end
    end
    return null;
  endfunction

  function host_item gen_whole(bit store);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int unsigned nreg = 1 << urange(0, 3);
      int unsigned eew = store ? 1 : (1 << urange(0, 3));
      int unsigned evl = nreg * pip_cfg_pkg::VLEN / (8 * eew);
      int unsigned vd = store ? pick_reg(nreg) : pick_reg(nreg, 0);
      host_item it = snap_item(
          store ? $sformatf(
              "vs%0dr", nreg
          ) : $sformatf(
              "vl%0dre%0d", nreg, 8 * eew
          ),
          host_isa::mem(
              store, nreg - 1, 1, pip_isa_pkg::UMOP_WHOLE, 10, host_isa::mem_width(eew), vd
          ),
          pick_addr(
              evl * eew, eew
          ),
          pick_vstart(
              evl)
      );
      if (legal(it)) begin
        if (!store) note_dest(vd);
        return it;
      end
    end
    return null;
  endfunction

  // ---- strided, fault-only-first and indexed accesses
  // Stride kinds (counted per kind in n_stride_kind)
  typedef enum int {
    SK_ZERO,   // every element at the same address
    SK_UNIT,   // stride = element size
    SK_SMALL,  // a few elements apart, up or down
    SK_BEAT,   // one element per AXI beat or further, up or down
    SK_PAGE,   // about a page per element: a page crossing at every element
    SK_LARGE,  // large multiples of the element size, up or down
    SK_MIS,    // not a multiple of the element size (misaligned elements)
    SK_RAND    // any multiple of the element size in [-1024, 1024]
  } stride_kind_e;

  function longint pick_stride(int unsigned eew, output stride_kind_e kind);
    longint s;
    bit neg = 1'($urandom);
    if (eew > 1 && chance(cfg.p_stride_mis)) begin
      kind = SK_MIS;
      s = longint'(eew) * longint'(urange(0, 8)) + longint'(urange(1, eew - 1));
    end else begin
      kind = stride_kind_e'($urandom % 8);
      if (kind == SK_MIS) kind = SK_RAND;
      case (kind)
        SK_ZERO:  s = 0;
        SK_UNIT:  s = longint'(eew);
        SK_SMALL: s = longint'(eew) * longint'(urange(2, 8));
        SK_BEAT:  s = longint'(pip_pkg::DLEN_BYTES) * longint'(urange(1, 3));
        SK_PAGE:  s = 4096 + longint'(eew) * longint'(urange(0, 4)) - (neg ? 0 : longint'(eew));
        SK_LARGE: s = longint'(eew) * longint'(urange(9, 700));
        default:  s = longint'(eew) * longint'(urange(0, 1024 / eew));
      endcase
    end
    if (kind != SK_UNIT && kind != SK_ZERO && neg) s = -s;
    return s;
  endfunction

  // Base of a strided access whose elements 0 .. nel-1 all lie in the data region; the stride
  // is first reduced (to a multiple of the element size) when they would not fit.
  function logic [63:0] stride_base(int unsigned eew, int unsigned nel, inout longint s);
    longint unsigned lo = cfg.data_base;
    longint unsigned rsz = longint'(cfg.data_pages) * 4096;
    longint unsigned mag = (s < 0) ? longint'(-s) : longint'(s);
    longint unsigned span;
    longint unsigned room;
    longint unsigned a;
    if (nel > 1 && mag * (longint'(nel) - 1) + longint'(eew) > rsz) begin
      mag = (rsz - longint'(eew)) / (longint'(nel) - 1);
      mag = mag - (mag % longint'(eew));
      s   = (s < 0) ? -longint'(mag) : longint'(mag);
    end
    span = ((nel > 1) ? mag * (longint'(nel) - 1) : 0) + longint'(eew);
    room = (rsz - span) / longint'(eew);
    a = lo + longint'(eew) * (64'({$urandom, $urandom}) % (room + 1));
    if (s < 0 && nel > 1) a = a + mag * (longint'(nel) - 1);
    if (eew > 1 && chance(cfg.p_misalign)) a = a + 1;
    return a;
  endfunction

  function host_item gen_strided(bit store);
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned eew = 1 << urange(0, 3);
      int emul = host_isa::lmul_l2(lmul) + $clog2(eew) - int'(sew);
      int unsigned g;
      int unsigned vd;
      bit vm;
      longint s;
      stride_kind_e kind;
      logic [63:0] base;
      host_item it;
      if (emul < -3 || emul > 3) continue;
      g = host_isa::group_regs(emul);
      vm = !chance(cfg.p_masked);
      vd = store ? pick_reg(g) : pick_reg(g, 0);
      s = pick_stride(eew, kind);
      base = stride_base(eew, vl, s);
      it = snap_item(
          store ? $sformatf(
              "vsse%0d", 8 * eew
          ) : $sformatf(
              "vlse%0d", 8 * eew
          ),
          host_isa::mem_mop(
              store, pip_isa_pkg::MOP_STRIDED, vm, 11, 10, host_isa::mem_width(eew), vd
          ),
          base,
          pick_vstart(
              vl)
      );
      it.disp.opb = s;
      if (legal(it)) begin
        if (!store) note_dest(vd);
        n_grp[G_STRIDE]++;
        n_stride_kind[kind]++;
        return it;
      end
    end
    return null;
  endfunction

  // vle<eew>ff.v. With p_fof_edge percent the base puts element 0 (a third of them) or an
  // element k in [1, vl) (the others) at the start of a page of the data region: on a page
  // with a load fault (fault_pages) the first traps, the second trims vl to k; masked-off
  // elements move the trap or trim point to the first active element at or after it.
  function host_item gen_fof();
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned eew = 1 << urange(0, 3);
      int emul = host_isa::lmul_l2(lmul) + $clog2(eew) - int'(sew);
      int unsigned vd;
      int edge_k = -1;
      bit vm;
      logic [63:0] base;
      host_item it;
      if (emul < -3 || emul > 3) continue;
      vm   = !chance(cfg.p_masked);
      vd   = pick_reg(host_isa::group_regs(emul), 0);
      base = pick_addr(vl * eew, eew);
      if (cfg.data_pages > 1 && vl != 0 && chance(cfg.p_fof_edge)) begin
        longint unsigned pg = cfg.data_base + 4096 * longint'(urange(1, cfg.data_pages - 1));
        edge_k = (vl > 1 && $urandom % 3 != 0) ? int'(urange(1, vl - 1)) : 0;
        base   = pg - longint'(edge_k) * longint'(eew);
        if (eew > 1 && chance(cfg.p_misalign)) base = base + 1;
      end
      it = snap_item(
          $sformatf(
              "vle%0dff", 8 * eew
          ),
          host_isa::mem(
              0, 0, vm, pip_isa_pkg::UMOP_FOF, 10, host_isa::mem_width(eew), vd
          ),
          base,
          pick_vstart(
              vl)
      );
      if (legal(it)) begin
        note_dest(vd);
        n_grp[G_FOF]++;
        if (edge_k >= 0) n_fof_edge[(edge_k==0)?0 : 1]++;
        return it;
      end
    end
    return null;
  endfunction

  // Indexed load or store (ordered or unordered), data at SEW, index EEW from the width
  // field. The index group is written right before it, at the index EEW, by VALU
  // instructions, so that every element address base + index lies in the data region:
  // random offsets below a power-of-two range (small ranges give many duplicate indices),
  // ascending offsets (vid.v, vsll.vi), one offset for all elements (vmv.v.x), or offsets
  // made odd (misaligned elements).
  function host_item gen_indexed(bit store);
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned ieew = 1 << urange(0, 3);
      int unsigned esz = 1 << sew;
      int emul_i = host_isa::lmul_l2(lmul) + $clog2(ieew) - int'(sew);
      int unsigned gi;
      int unsigned gd;
      int unsigned vd;
      int unsigned vs2;
      bit vm;
      bit ord;
      longint unsigned rsz = longint'(cfg.data_pages) * 4096;
      longint unsigned imax = (ieew == 8) ? 64'hFFFF_FFFF_FFFF_FFFF : (64'd1 << (8 * ieew)) - 1;
      longint unsigned range;
      longint unsigned mask;
      longint unsigned top;
      logic [63:0] base;
      host_item it;
      host_item prep[$];
      int unsigned k = $urandom % 20;
      prep.delete();
      if (emul_i < -3 || emul_i > 3) continue;
      gi = host_isa::group_regs(emul_i);
      gd = shape_regs(SH_S);
      vm = !chance(cfg.p_masked);
      ord = 1'($urandom);
      vd = store ? pick_reg(gd) : pick_reg(gd, 0);
      vs2 = pick_reg(gi, 0);
      range = 64'd1 << urange(3, 14);
      if (range > rsz / 2) range = rsz / 2;
      mask = (range - 1) & ~(longint'(esz) - 1) & imax;
      it = snap_item(
          $sformatf(
              "%s%sxei%0d", store ? "vs" : "vl", ord ? "o" : "u", 8 * ieew
          ),
          host_isa::mem_mop(
              store,
              ord ? pip_isa_pkg::MOP_IDX_ORD : pip_isa_pkg::MOP_IDX_UNORD,
              vm,
              vs2,
              10,
              host_isa::mem_width(
                  ieew
              ),
              vd
          ),
          0,
          pick_vstart(
              vl)
      );
      if (!legal(it)) continue;
      // Index values: top is the largest one the preparation can write.
      if (k < 10) begin
        prep.push_back(idx_item(
                       "vand.vx", 6'b001001, pip_isa_pkg::F3_OPIVX, vs2, vs2, mask, ieew, emul_i));
        top = mask;
      end else if (k < 14) begin
        prep.push_back(
            idx_item("vid.v", 6'b010100, pip_isa_pkg::F3_OPMVV, 0, vs2, 0, ieew, emul_i, 5'b10001));
        prep.push_back(
            idx_item(
            "vsll.vi", 6'b100101, pip_isa_pkg::F3_OPIVI, vs2, vs2, 0, ieew, emul_i, 5'($clog2(esz))
            ));
        top = (longint'(vl) << $clog2(esz)) & imax;
        if (top > rsz / 2) continue;
      end else if (k < 18) begin
        prep.push_back(idx_item(
                       "vmv.v.x",
                       6'b010111,
                       pip_isa_pkg::F3_OPIVX,
                       0,
                       vs2,
                       longint'({$urandom, $urandom}) & mask,
                       ieew,
                       emul_i
                       ));
        top = mask;
      end else begin
        prep.push_back(idx_item(
                       "vand.vx", 6'b001001, pip_isa_pkg::F3_OPIVX, vs2, vs2, mask, ieew, emul_i));
        prep.push_back(
            idx_item("vor.vi", 6'b001010, pip_isa_pkg::F3_OPIVI, vs2, vs2, 0, ieew, emul_i, 5'd1));
        top = mask | 1;
      end
      base = cfg.data_base + longint'(esz) * (64'({$urandom, $urandom}) %
                                              ((rsz - top - longint'(esz)) / longint'(esz) + 1));
      it.disp.opa = base;
      begin
        bit ok = 1;
        foreach (prep[i]) if (prep[i] == null || !legal(prep[i])) ok = 0;
        if (!ok) continue;
      end
      foreach (prep[i]) push(prep[i]);
      n_idx_prep++;
      if (!store) note_dest(vd);
      n_grp[G_INDEX]++;
      return it;
    end
    return null;
  endfunction

  // A VALU instruction that writes index values at EEW 8 << ieew_l2 (bytes ieew), EMUL
  // 2^emul_l2, unmasked, over the current vl.
  function host_item idx_item(string name, logic [5:0] f6, logic [2:0] f3, int unsigned vs2,
                              int unsigned vd, logic [63:0] opa, int unsigned ieew, int emul_l2,
                              logic [4:0] vs1 = 5'd11);
    host_item it = snap_item(name, host_isa::opv(f6, f3, 1, vs2, int'(vs1), vd), opa, 0);
    it.disp.vtype.vsew  = 3'($clog2(ieew));
    it.disp.vtype.vlmul = host_isa::lmul_enc(emul_l2);
    return it;
  endfunction

  // ---- illegal instructions: each must resolve as an illegal-instruction trap
  function host_item gen_illegal();
    for (int attempt = 0; attempt < 16; attempt++) begin
      host_item it;
      int unsigned k = $urandom % 8;
      case (k)
        0:
        it = snap_item(
            "rsvd-funct6",
            host_isa::opv(
                6'b000001, pip_isa_pkg::F3_OPIVV, 1, pick_reg(8), pick_reg(8), 8
            ),
            0,
            0
        );
        1:
        it = snap_item(
            "vsetvli",
            {
              1'b0, 11'($urandom), 5'd10, pip_isa_pkg::F3_OPCFG, 5'd11, pip_isa_pkg::OPC_OP_V
            },
            0,
            0
        );
        2: begin
          it = snap_item("vadd-vill", host_isa::opv(6'b000000, pip_isa_pkg::F3_OPIVV, 1, 8, 16, 24),
                         0, 0);
          it.disp.vtype = '0;
          it.disp.vtype.vill = 1'b1;
          it.disp.vl = 0;
        end
        3:
        it = snap_item(
            "vadd-misaligned-group",
            host_isa::opv(
                6'b000000, pip_isa_pkg::F3_OPIVV, 1, 8, 16, 2 * urange(0, 15) + 1
            ),
            0,
            0
        );
        4: begin
          // PERM encodings that break a PERM rule: vd overlapping vs2 of vslideup, a
          // reduction with vstart != 0, a masked vcompress (decoder specification, "PERM")
          int unsigned r = pick_reg(8);
          case ($urandom % 3)
            0:
            it = snap_item(
                "vslideup-overlap",
                host_isa::opv(
                    6'b001110, pip_isa_pkg::F3_OPIVX, 1, r, 5, r
                ),
                1,
                0
            );
            1:
            it = snap_item(
                "vredsum-vstart",
                host_isa::opv(
                    6'b000000, pip_isa_pkg::F3_OPMVV, 1, 8, 16, 24
                ),
                0,
                urange(
                    1, 7)
            );
            default:
            it = snap_item(
                "vcompress-masked",
                host_isa::opv(
                    6'b010111, pip_isa_pkg::F3_OPMVV, 0, 8, 16, 24
                ),
                0,
                0
            );
          endcase
        end
        5:
        it = snap_item(
            "segment-load",
            host_isa::mem(
                0, 1, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E8, 8
            ),
            cfg.data_base,
            0
        );
        6: begin
          it = snap_item(
              "vadd-vstart-vlmax",
              host_isa::opv(
                  6'b000000, pip_isa_pkg::F3_OPIVV, 1, 8, 16, 24
              ),
              0,
              0
          );
          if (host_isa::vlmax(sew, lmul) >= (1 << pip_pkg::VL_W)) continue;
          it.disp.vstart = pip_pkg::pip_vl_t'(host_isa::vlmax(sew, lmul));
        end
        default: it = snap_item("not-vector", 32'h0000_0013, 0, 0);
      endcase
      if (!legal(it)) return it;
    end
    return null;
  endfunction

  function void post_randomize();
    int unsigned total = w_valu + w_load + w_store + w_mask_ldst + w_whole + w_illegal + w_scalar +
        cfg.w_sreq + cluster_w() + cfg.w_perm + cfg.w_stride + cfg.w_fof + cfg.w_index + cfg.w_seg;
    int unsigned n0;
    int unsigned misses = 0;
    items.delete();
    recent.delete();
    foreach (n_grp[g]) n_grp[g] = 0;
    foreach (n_stride_kind[k]) n_stride_kind[k] = 0;
    n_fof_edge[0] = 0;
    n_fof_edge[1] = 0;
    n_perm_chain = 0;
    n_idx_prep = 0;
    n_sreq = 0;
    n_badfrm = 0;
    seg.clear();
    stalled = 0;
    frm = '0;
    new_vtype();
    // Preamble: every register from random memory (whole-register loads of 8 registers), or
    // from random scalars (vmv.v.x at SEW 64, then vxor.vx at SEW 8 with a random byte)
    for (int r = 0; r < 32; r += 8) begin
      if (cfg.preamble != 1) break;
      push(snap_item(
           "vl8re64",
           host_isa::mem(
               0, 7, 1, pip_isa_pkg::UMOP_WHOLE, 10, pip_isa_pkg::MW_E64, r
           ),
           cfg.data_base + longint'(r) * pip_cfg_pkg::VLEN / 8,
           0
           ));
    end
    for (int r = 0; r < 32; r++) begin
      host_item it;
      if (cfg.preamble != 2) break;
      it = snap_item(
          "vmv.v.x",
          host_isa::opv(
              6'b010111, pip_isa_pkg::F3_OPIVX, 1, 0, 10, r
          ),
          {
            $urandom, $urandom
          },
          0
      );
      it.disp.vtype = '0;
      it.disp.vtype.vsew = pip_isa_pkg::SEW_64;
      it.disp.vl = pip_pkg::pip_vl_t'(host_isa::vlmax(pip_isa_pkg::SEW_64, pip_isa_pkg::LMUL_1));
      push(it);
      it = snap_item(
          "vid.v", host_isa::opv(6'b010100, pip_isa_pkg::F3_OPMVV, 0, 0, int'(5'b10001), r), 0, 0);
      it.disp.vtype = '0;
      it.disp.vtype.vsew = 3'(r % 4);
      it.disp.vtype.vma = 1'($urandom);
      it.disp.vl = pip_pkg::pip_vl_t'(host_isa::vlmax(3'(r % 4), pip_isa_pkg::LMUL_1));
      if (r != 0) push(it);
    end
    n0 = items.size();
    while (items.size() < n0 + n) begin
      int unsigned pick = $urandom % (total == 0 ? 1 : total);
      host_item it = null;
      if (chance(cfg.p_newvtype)) new_vtype();
      if (pick < w_valu) it = gen_valu();
      else if ((pick -= w_valu) < w_load) it = gen_unit(0);
      else if ((pick -= w_load) < w_store) it = gen_unit(1);
      else if ((pick -= w_store) < w_mask_ldst) it = gen_mask_ldst(1'($urandom));
      else if ((pick -= w_mask_ldst) < w_whole) it = gen_whole(1'($urandom));
      else if ((pick -= w_whole) < w_illegal) it = gen_illegal();
      else if ((pick -= w_illegal) < w_scalar) begin
        void'(add_scalar(1'($urandom)));
        continue;
      end else if ((pick -= w_scalar) < cfg.w_sreq) begin
        void'(add_sreq('0, "", 1));
        n_sreq++;
        continue;
      end else if ((pick -= cfg.w_sreq) < cluster_w()) begin
        for (int unsigned g = 0; g < NCGRP; g++) begin
          if (pick < grp_w(g)) begin
            it = gen_cluster(grp_e'(g));
            break;
          end
          pick -= grp_w(g);
        end
      end else if ((pick -= cluster_w()) < cfg.w_perm) it = gen_perm_any();
      else if ((pick -= cfg.w_perm) < cfg.w_stride) it = gen_strided(1'($urandom));
      else if ((pick -= cfg.w_stride) < cfg.w_fof) it = gen_fof();
      else if ((pick -= cfg.w_fof) < cfg.w_index) it = gen_indexed(1'($urandom));
      else it = seg.gen();
      if (it != null) begin
        push(it);
        misses = 0;
      end else if (++misses == 2000) begin
        // No candidate was legal for a long time (classes not built): stop here.
        stalled = 1;
        break;
      end
    end
    if (cfg.w_perm != 0 || cfg.w_stride != 0 || cfg.w_fof != 0 || cfg.w_index != 0) begin
      tb_log::info($sformatf(
                   {
                     "program: %0d PERM instructions after a writer of their source, %0d index ",
                     "operands prepared; strides zero/unit/small/beat/page/large/misaligned/",
                     "random %0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d; fault-only-first with element 0 ",
                     "/ k > 0 at a page start %0d/%0d"
                   },
                   n_perm_chain,
                   n_idx_prep,
                   n_stride_kind[SK_ZERO],
                   n_stride_kind[SK_UNIT],
                   n_stride_kind[SK_SMALL],
                   n_stride_kind[SK_BEAT],
                   n_stride_kind[SK_PAGE],
                   n_stride_kind[SK_LARGE],
                   n_stride_kind[SK_MIS],
                   n_stride_kind[SK_RAND],
                   n_fof_edge[0],
                   n_fof_edge[1]
                   ));
    end
    // Postamble: every register to the dump area after the data region
    for (int r = 0; r < 32; r += 8) begin
      if (!cfg.postamble) break;
      push(snap_item(
           "vs8r",
           host_isa::mem(
               1, 7, 1, pip_isa_pkg::UMOP_WHOLE, 10, pip_isa_pkg::MW_E8, r
           ),
           dump_base() + longint'(r) * pip_cfg_pkg::VLEN / 8,
           0
           ));
    end
  endfunction

  function longint unsigned dump_base();
    return cfg.data_base + longint'(cfg.data_pages) * 4096;
  endfunction

  function void push(host_item it);
    it.id = items.size();
    it.disp.pc = pc;
    pc += 4;
    items.push_back(it);
  endfunction
endclass : host_rand_seq
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
