// Instruction generator of the scheduler bench.
//
// Makes IB entries (pip_ibent_t) of random RVV-legal instructions: random OP-V encodings
// (every unit class, unary sub-codes included) and vector memory accesses (unit-stride,
// fault-only-first, strided, indexed, whole-register, mask), decoded by the reference model
// with every class built, so that the operand fields (ranges, roles, EEW/EMUL, widening and
// narrowing, mask layouts, out-of-order sources, v0) are those the decoder specification
// gives. Registers
// come from a small pool of aligned bases when +pool=small (dense hazards) or from all 32;
// vl and vstart are random within VLMAX (vl = 0 and vstart >= vl included). A memory
// instruction is issued as partial (vl trimmed to a trap element k) with some probability.
// With seg_pct > 0 that share of the unit-stride, fault-only-first, strided and indexed
// accesses are segment accesses (nf 1 .. 7, legal ones as the decoder gives them), and the
// small pool also draws the field-group registers of the last segment access, so that younger
// instructions read and write its field groups f > 0 (chaining, WAR and WAW per field group).
class sched_gen;

  int h;
  bit small_pool;
  int unsigned seg_pct;
  int unsigned n_tries;
  int unsigned n_made;
  int unsigned n_seg;  // segment accesses made
  // field groups of the last segment access made: base register, NF - 1, registers per group
  int seg_vd;
  int seg_nf;
  int seg_g;

  function new(int h_i, bit small_pool_i, int unsigned seg_pct_i);
    h          = h_i;
    small_pool = small_pool_i;
    seg_pct    = seg_pct_i;
    seg_vd     = -1;
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function logic [4:0] pick_reg(int g);
    int r;
    if (small_pool) begin
      case ($urandom_range(
          5
      ))
        0: r = 0;
        1: r = 8;
        2: r = 16;
        3: r = 24;
        4: r = 8 + g;
        default: r = 2 * $urandom_range(15);
      endcase
    end else begin
      r = $urandom_range(31);
    end
    if (small_pool && seg_vd >= 0 && chance(30)) r = seg_vd + seg_g * $urandom_range(seg_nf);
    if (g > 1) r = r - (r % g);
    return 5'(r);
  endfunction

  // One legal instruction; its effective vl and partial flag as the IB gives them.
  function void make(output pip_pkg::pip_ibent_t ent, output pip_pkg::pip_vl_t vl,
                     output logic partial);
    pip_pkg::pip_disp_t d;
    pip_pkg::pip_dec_t  r;
    forever begin
      int lmul_l;
      int g;
      int vmx;
      logic [2:0] lm;
      logic [4:0] vd;
      logic [4:0] vs1;
      logic [4:0] vs2;
      n_tries++;
      d = '0;
      d.vtype.vsew = 3'($urandom_range(3));
      case ($urandom_range(
          6
      ))
        0: lm = 3'd0;
        1: lm = 3'd1;
        2: lm = 3'd2;
        3: lm = 3'd3;
        4: lm = 3'd5;
        5: lm = 3'd6;
        default: lm = 3'd7;
      endcase
      d.vtype.vlmul = lm;
      d.vtype.vma = 1'($urandom_range(1));
      d.vtype.vta = 1'($urandom_range(1));
      lmul_l = (lm < 3'd4) ? int'(lm) : int'(lm) - 8;
      if (int'(d.vtype.vsew) > lmul_l + 3) continue;
      g = (lmul_l > 0) ? (1 << lmul_l) : 1;
      vmx = (lmul_l - int'(d.vtype.vsew) >= 0) ?
          (pip_cfg_pkg::VLEN / 8) << (lmul_l - int'(d.vtype.vsew)) :
          (pip_cfg_pkg::VLEN / 8) >> (int'(d.vtype.vsew) - lmul_l);
      d.vl = chance(5) ? '0 : pip_pkg::pip_vl_t'($urandom_range(vmx, 1));
      d.vstart = chance(75) ? '0 : pip_pkg::pip_vl_t'($urandom_range(vmx - 1));
      d.frm = 3'($urandom_range(4));
      d.vxrm = 2'($urandom_range(3));
      d.priv = 2'd3;
      d.pc = {$urandom(), $urandom()} & ~64'h3;
      d.opa = {$urandom(), $urandom()};
      d.opb = {$urandom(), $urandom()};
      vd = pick_reg(chance(30) ? 2 * g : g);
      vs1 = pick_reg(g);
      vs2 = pick_reg(chance(30) ? 2 * g : g);
      if (chance(70)) begin
        logic [2:0] f3;
        logic [5:0] f6;
        f3 = 3'($urandom_range(6));
        f6 = 6'($urandom());
        if (chance(25)) begin
          // unary groups with a sub-code in the vs1 field
          case ($urandom_range(
              5
          ))
            0: f6 = pip_isa_pkg::F6_VWXUNARY0;
            1: f6 = pip_isa_pkg::F6_VXUNARY0;
            2: f6 = pip_isa_pkg::F6_VMUNARY0;
            3: f6 = pip_isa_pkg::F6_VFUNARY0;
            4: f6 = pip_isa_pkg::F6_VFUNARY1;
            default: f6 = pip_isa_pkg::F6_VSMUL;
          endcase
          vs1 = 5'($urandom());
          if (chance(50)) vs1 = 5'($urandom_range(3) * 2 + 1) & 5'h7;
        end
        if (chance(15)) vs2 = 5'd0;
        d.insn = {f6, 1'(chance(60)), vs2, vs1, f3, vd, pip_isa_pkg::OPC_OP_V};
      end else begin
        logic [1:0] mop;
        logic [4:0] umop;
        logic [2:0] w;
        logic [2:0] nf;
        bit st;
        st  = chance(40);
        mop = 2'($urandom());
        case ($urandom_range(
            3
        ))
          0: w = pip_isa_pkg::MW_E8;
          1: w = pip_isa_pkg::MW_E16;
          2: w = pip_isa_pkg::MW_E32;
          default: w = pip_isa_pkg::MW_E64;
        endcase
        nf   = 3'd0;
        umop = pip_isa_pkg::UMOP_UNIT;
        if (chance(seg_pct)) nf = 3'($urandom_range(7, 1));
        if (mop == pip_isa_pkg::MOP_UNIT) begin
          case ($urandom_range(
              4
          ))
            0: umop = pip_isa_pkg::UMOP_WHOLE;
            1: umop = pip_isa_pkg::UMOP_MASK;
            2: umop = st ? pip_isa_pkg::UMOP_UNIT : pip_isa_pkg::UMOP_FOF;
            default: umop = pip_isa_pkg::UMOP_UNIT;
          endcase
          if (umop == pip_isa_pkg::UMOP_MASK) nf = 3'd0;
          if (umop == pip_isa_pkg::UMOP_WHOLE) begin
            nf = 3'((1 << $urandom_range(3)) - 1);
            vd = 5'(8 * $urandom_range(3));
            if (st) w = pip_isa_pkg::MW_E8;
          end
          if (umop == pip_isa_pkg::UMOP_MASK) w = pip_isa_pkg::MW_E8;
          vs2 = umop;
        end
        d.insn = {
          nf,
          1'b0,
          mop,
          1'(umop != pip_isa_pkg::UMOP_UNIT || chance(60)),
          vs2,
          5'($urandom()),
          w,
          vd,
          st ? pip_isa_pkg::OPC_STORE_FP : pip_isa_pkg::OPC_LOAD_FP
        };
      end
      r = pip_model_dpi_pkg::pip_model_decode_disp(h, d);
      if (!r.legal) continue;
      ent.disp = d;
      ent.dec  = r;
      if (r.unit == pip_pkg::UNIT_LSU && r.mem_nf != 3'd0 &&
          !(r.mem_mop == pip_isa_pkg::MOP_UNIT && r.mem_umop == pip_isa_pkg::UMOP_WHOLE)) begin
        n_seg++;
        seg_vd = int'(r.vd);
        seg_nf = int'(r.mem_nf);
        seg_g  = (int'(r.emul_vd) > 0) ? (1 << int'(r.emul_vd)) : 1;
      end
      vl      = r.evl;
      partial = 1'b0;
      if (r.unit == pip_pkg::UNIT_LSU && chance(15)) begin
        // trapped at element k in [vstart, evl]: executes [vstart, k)
        partial = 1'b1;
        if (int'(d.vstart) < int'(r.evl)) begin
          vl = pip_pkg::pip_vl_t'($urandom_range(int'(r.evl), int'(d.vstart)));
        end else begin
          vl = d.vstart;
        end
      end
      n_made++;
      return;
    end
  endfunction
endclass
