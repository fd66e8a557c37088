// host_rand_seq: constrained-random program over the instructions the RTL builds: the VALU
// integer instructions of pip_valu_op_e in every form, at every SEW and LMUL (fractional
// included), masked and unmasked; vle/vse 8..64, vlm/vsm and whole-register loads and stores;
// random vl, vstart, policies and vxrm; legal register choices, dependent registers, and a
// share of illegal encodings. The object is randomized once (knobs); the instructions are
// drawn with $urandom in post_randomize. Legality of every candidate is asked of the
// reference model's decoder with the RTL's built classes, so the program is legal exactly
// where intended.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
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
  env_cfg cfg;
  int mh;  // model instance used as decoder (no state)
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
  int unsigned vl;

  function new(env_cfg c, int model_handle);
    cfg = c;
    mh  = model_handle;
    build_table();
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
    it.disp.priv = 2'd3;
    return it;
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
        4:
        it = snap_item(
            "vmul-not-built",
            host_isa::opv(
                6'b100101, pip_isa_pkg::F3_OPMVV, 1, pick_reg(8), pick_reg(8), 24
            ),
            0,
            0
        );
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
    int unsigned total = w_valu + w_load + w_store + w_mask_ldst + w_whole + w_illegal + w_scalar;
    int unsigned n0;
    items.delete();
    recent.delete();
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
      else begin
        void'(add_scalar(1'($urandom)));
        continue;
      end
      if (it != null) push(it);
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
