// host_rand_ctx: the state and helpers that the instruction groups of the random program share
// (host_rand_seq and its group classes host_gen_*; lsu_rand_seq of the LSU bench): the
// configuration and the reference model's decoder handle, the current snapshot (SEW, LMUL,
// policies, vxrm, frm, vl), the recent destination registers, the per-group and per-kind
// counts, the instruction-group and table-row types, the random helpers (ranges, scalar
// operands, snapshots, vstart, aligned registers, base addresses in the data region), the
// legality question to the decoder (with the RTL's built classes), and the program's
// preamble and postamble.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class host_rand_ctx extends host_seq;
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
  int unsigned recent[$];  // recent destination registers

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
  endfunction

  // Counts of a new program.
  function void clear_counts();
    recent.delete();
    foreach (n_grp[g]) n_grp[g] = 0;
    foreach (n_stride_kind[k]) n_stride_kind[k] = 0;
    n_fof_edge[0] = 0;
    n_fof_edge[1] = 0;
    n_perm_chain = 0;
    n_idx_prep = 0;
    n_sreq = 0;
    n_badfrm = 0;
    stalled = 0;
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

  // Whether form bit value form takes vs1 as a vector register (.vv, OPM .vv, OPF .vv).
  static function bit form_vv(int unsigned form);
    return form == F_VV || form == F_MVV || form == F_FVV;
  endfunction

  // log2 EMUL of an operand of eew bytes per element at the current snapshot
  // (EMUL = EEW / SEW * LMUL); host_isa::emul_legal tells whether a group can have it.
  function int emul_of(int unsigned eew);
    return host_isa::lmul_l2(lmul) + $clog2(eew) - int'(sew);
  endfunction

  // One row of group g of the common table, uniformly.
  function crow_t pick_row(grp_e g);
    crow_t rows[$] = crows.find with (item.grp == g);
    return rows[$urandom%rows.size()];
  endfunction

  // One form of the form bits forms, uniformly.
  static function int unsigned pick_form(int unsigned forms);
    int unsigned fl[$];
    for (int b = 0; b < 7; b++) if (forms[b]) fl.push_back(1 << b);
    return fl[$urandom%fl.size()];
  endfunction

  // The mask bit of a row: fixed (vm_fix 0 or 1), else masked with p_masked percent.
  function bit pick_vm(int vm_fix);
    return (vm_fix >= 0) ? 1'(vm_fix) : !chance(cfg.p_masked);
  endfunction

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

  // Mask bit and register group (g registers) of a memory access: a store's data is a recent
  // destination with p_dep percent, a load's destination never.
  function void mem_regs(int unsigned g, bit store, output bit vm, output int unsigned vd);
    vm = !chance(cfg.p_masked);
    vd = store ? pick_reg(g) : pick_reg(g, 0);
  endfunction

  // Preamble: every register from random memory (cfg.preamble 1: whole-register loads of 8
  // registers), or from random scalars (2: vmv.v.x at SEW 64, then vid.v at SEW 8 << (r % 4)
  // with a random vma).
  function void preamble();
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
  endfunction

  // Postamble: every register to the dump area after the data region.
  function void postamble();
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
endclass : host_rand_ctx
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
