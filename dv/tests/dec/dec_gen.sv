// Instruction and snapshot generator of the decoder bench.
//
// Fills a queue of dispatch records (pip_pkg::pip_disp_t) with:
// - opv_sweep: every OP-V funct3 (OPIVV .. OPMVX and OPCFG) x funct6 x vm, each crossed with
//   every vtype (vsew 0..7, vlmul 0..7, vill 0/1);
// - unary_sweep: every vs1 sub-code of the unary groups (VWXUNARY0, VXUNARY0, VMUNARY0,
//   VRXUNARY0, VWFUNARY0, VFUNARY0, VFUNARY1, vmv<nr>r.v) x vm x every vtype;
// - mem_sweep: LOAD-FP/STORE-FP x vector width x mop x key lumop/sumop x nf x vm crossed
//   with every vtype, then every width, mop, lumop/sumop, nf, mew, vm once;
// - random_words: random instruction words (mostly vector major opcodes).
// Register fields follow rotating patterns (aligned, misaligned, overlapping in the ways the
// RVV overlap rules distinguish, v0, group past v31, random); vl and vstart are drawn around
// the VLMAX boundaries of the snapshot. Encodings are built from pip_isa_pkg constants.

class dec_gen;

  localparam int unsigned VL_MAX_FIELD = (1 << pip_pkg::VL_W) - 1;
  localparam int unsigned SEG_EVERY = 64;  // random_words: one forced segment access per 64

  pip_pkg::pip_disp_t q[$];
  int unsigned pat_cnt;

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function pip_pkg::pip_vtype_t mk_vtype(logic [2:0] sew, logic [2:0] lmul, bit vill);
    pip_pkg::pip_vtype_t vt;
    vt.vill  = vill;
    vt.vma   = 1'($urandom_range(1));
    vt.vta   = 1'($urandom_range(1));
    vt.vsew  = sew;
    vt.vlmul = lmul;
    return vt;
  endfunction

  // log2 LMUL of an encoding (reserved 4 gives 0)
  function int lmul_log2(logic [2:0] vlmul);
    if (vlmul == 3'd4) return 0;
    return (vlmul < 3'd4) ? int'(vlmul) : int'(vlmul) - 8;
  endfunction

  // VLMAX of a snapshot, or VLEN for a vtype that has none
  /* verilator lint_off UNUSEDSIGNAL */  // vma, vta do not change VLMAX
  function int unsigned vlmax(pip_pkg::pip_vtype_t vt);
    /* verilator lint_on UNUSEDSIGNAL */
    int sh;
    if (vt.vill || vt.vsew > 3'd3 || vt.vlmul == 3'd4) return pip_cfg_pkg::VLEN;
    sh = lmul_log2(vt.vlmul) - int'(vt.vsew);  // VLMAX = VLEN/8 * 2^(lmul - sew)
    if (sh >= 0) return (pip_cfg_pkg::VLEN / 8) << sh;
    return (pip_cfg_pkg::VLEN / 8) >> (-sh);
  endfunction

  function int unsigned clamp_vl(int v);
    if (v < 0) return 0;
    if (v > int'(VL_MAX_FIELD)) return VL_MAX_FIELD;
    return v;
  endfunction

  // Snapshot around the boundaries: vl 0, VLMAX, VLMAX+1, random; vstart 0, below vl, vl,
  // VLMAX-1, VLMAX (illegal), random (also past every evl).
  function void fill_snapshot(ref pip_pkg::pip_disp_t d, input pip_pkg::pip_vtype_t vt);
    int unsigned vmx;
    int unsigned r;
    vmx = vlmax(vt);
    d.vtype = vt;
    r = $urandom_range(99);
    if (r < 6) d.vl = '0;
    else if (r < 26) d.vl = pip_pkg::pip_vl_t'(clamp_vl(int'(vmx)));
    else if (r < 31) d.vl = pip_pkg::pip_vl_t'(clamp_vl(int'(vmx) + 1));
    else if (r < 91) d.vl = pip_pkg::pip_vl_t'($urandom_range(vmx, 1));
    else d.vl = pip_pkg::pip_vl_t'($urandom_range(VL_MAX_FIELD));
    r = $urandom_range(99);
    if (r < 55) d.vstart = '0;
    else if (r < 75)
      d.vstart = (d.vl == 0) ? '0 : pip_pkg::pip_vl_t'($urandom_range(int'(d.vl) - 1));
    else if (r < 80) d.vstart = d.vl;
    else if (r < 85) d.vstart = pip_pkg::pip_vl_t'(clamp_vl(int'(vmx) - 1));
    else if (r < 90) d.vstart = pip_pkg::pip_vl_t'(clamp_vl(int'(vmx)));
    else if (r < 95) d.vstart = pip_pkg::pip_vl_t'($urandom_range(VL_MAX_FIELD));
    else d.vstart = pip_pkg::pip_vl_t'($urandom_range(vmx - 1));
    // frm: the host never passes DYN; 5 and 6 are not used by the stimulus either
    d.frm  = 3'($urandom_range(4));
    d.vxrm = 2'($urandom_range(3));
    d.priv = chance(50) ? 2'd3 : 2'($urandom_range(1));
    d.pc   = {$urandom(), $urandom()} & ~64'h3;
    d.opa  = {$urandom(), $urandom()};
    d.opb  = {$urandom(), $urandom()};
  endfunction

  // Register fields by pattern; g is the register group of LMUL (1 for fractional LMUL).
  function void pick_regs(int lmul_l, output logic [4:0] vd, output logic [4:0] vs1,
                          output logic [4:0] vs2);
    int unsigned g;
    int unsigned p;
    int unsigned base[3];
    g = (lmul_l > 0) ? (1 << lmul_l) : 1;
    p = (pat_cnt++) % 10;
    if (chance(10)) p = $urandom_range(9);
    // three distinct aligned bases for any group up to 8
    base[0] = 8;
    base[1] = 16;
    base[2] = 24;
    base.shuffle();
    case (p)
      0: begin  // aligned, disjoint
        vd  = 5'(base[0]);
        vs2 = 5'(base[1]);
        vs1 = 5'(base[2]);
      end
      1: begin  // aligned to the LMUL group, possibly overlapping
        vd  = 5'($urandom_range(31 / g) * g);
        vs2 = 5'($urandom_range(31 / g) * g);
        vs1 = 5'($urandom_range(31 / g) * g);
      end
      2: begin  // misaligned (odd) registers
        vd  = 5'($urandom_range(15) * 2 + 1);
        vs2 = 5'($urandom_range(15) * 2 + 1);
        vs1 = 5'($urandom_range(15) * 2 + 1);
      end
      3: begin  // vd = vs2 (and sometimes vs1): same register number
        vd  = 5'(base[0]);
        vs2 = vd;
        vs1 = chance(50) ? vd : 5'(base[1]);
      end
      4: begin  // source in the highest-numbered half of a widened destination group
        vd  = 5'(base[0] & ~(2 * g - 1));
        vs2 = 5'((int'(vd) + g) & 31);
        vs1 = chance(50) ? vs2 : 5'(base[1]);
      end
      5: begin  // source in the lowest half, or a one-register shift of the group
        vd  = 5'(base[0]);
        vs2 = chance(50) ? 5'((int'(vd) + 1) & 31) : 5'(vd - 1);
        vs1 = chance(50) ? 5'((int'(vd) + g) & 31) : 5'(base[2]);
      end
      6: begin  // v0 as destination or source
        vd  = chance(70) ? 5'd0 : 5'(base[0]);
        vs2 = chance(30) ? 5'd0 : 5'(base[1]);
        vs1 = chance(30) ? 5'd0 : 5'(base[2]);
      end
      7: begin  // group running past v31
        vd  = 5'(32 - g + $urandom_range(g - 1));
        vs2 = 5'(31 - $urandom_range(3));
        vs1 = 5'($urandom_range(31));
      end
      8: begin  // vs1 = vd or vs1 = vs2
        vd  = 5'(base[0]);
        vs2 = 5'(base[1]);
        vs1 = chance(50) ? vd : vs2;
      end
      default: begin
        vd  = 5'($urandom_range(31));
        vs2 = 5'($urandom_range(31));
        vs1 = 5'($urandom_range(31));
      end
    endcase
  endfunction

  function logic [31:0] enc_opv(logic [5:0] f6, logic vm, logic [4:0] vs2, logic [4:0] vs1,
                                logic [2:0] f3, logic [4:0] vd);
    return {f6, vm, vs2, vs1, f3, vd, pip_isa_pkg::OPC_OP_V};
  endfunction

  function logic [31:0] enc_mem(bit st, logic [2:0] nf, bit mew, logic [1:0] mop, logic vm,
                                logic [4:0] vs2, logic [4:0] rs1, logic [2:0] width,
                                logic [4:0] vd);
    return {
      nf,
      mew,
      mop,
      vm,
      vs2,
      rs1,
      width,
      vd,
      st ? pip_isa_pkg::OPC_STORE_FP : pip_isa_pkg::OPC_LOAD_FP
    };
  endfunction

  // One OP-V instruction with a pattern of registers; the vs1 field is a sub-code when
  // sub >= 0, the vs2 field is forced to 0 with some probability (encodings that fix it).
  function void push_opv(logic [2:0] f3, logic [5:0] f6, logic vm, pip_pkg::pip_vtype_t vt,
                         int sub);
    pip_pkg::pip_disp_t d;
    logic [4:0] vd;
    logic [4:0] vs1;
    logic [4:0] vs2;
    pick_regs(lmul_log2(vt.vlmul), vd, vs1, vs2);
    if (sub >= 0) vs1 = 5'(sub);
    if (chance(15)) vs2 = 5'd0;
    fill_snapshot(d, vt);
    d.insn = enc_opv(f6, vm, vs2, vs1, f3, vd);
    q.push_back(d);
  endfunction

  function void opv_sweep();
    for (int f3 = 0; f3 < 8; f3++) begin
      for (int f6 = 0; f6 < 64; f6++) begin
        for (int vm = 0; vm < 2; vm++) begin
          for (int vt = 0; vt < 128; vt++) begin
            push_opv(3'(f3), 6'(f6), 1'(vm), mk_vtype(3'(vt % 8), 3'(vt / 8), vt >= 64), -1);
          end
        end
      end
    end
  endfunction

  // Every OP-V funct3/funct6/vm and unary sub-code again, with each vtype that has a VLMAX,
  // disjoint aligned registers, vl <= VLMAX and vstart = 0: the encodings that are legal
  // reach the full-record comparison at every SEW and LMUL.
  function void opv_legal_sweep();
    for (int f3 = 0; f3 < 7; f3++) begin
      for (int f6 = 0; f6 < 64; f6++) begin
        for (int vm = 0; vm < 2; vm++) begin
          for (int sub = -1; sub < ((f6 >= 16 && f6 <= 20) || f6 == 39 ? 32 : 0); sub++) begin
            for (int vt = 0; vt < 32; vt++) begin
              pip_pkg::pip_vtype_t t;
              pip_pkg::pip_disp_t d;
              logic [4:0] vs1;
              t = mk_vtype(3'(vt % 4), 3'(vt / 4), 1'b0);
              if (t.vlmul == 3'd4 || int'(t.vsew) > lmul_log2(t.vlmul) + 3) continue;
              fill_snapshot(d, t);
              d.vl     = pip_pkg::pip_vl_t'($urandom_range(vlmax(t)));
              d.vstart = '0;
              vs1      = (sub >= 0) ? 5'(sub) : 5'd16;
              d.insn   = enc_opv(6'(f6), 1'(vm), chance(20) ? 5'd0 : 5'd8, vs1, 3'(f3), 5'd24);
              q.push_back(d);
            end
          end
        end
      end
    end
  endfunction

  // Unary groups: funct3, funct6 and every value of the vs1 sub-code field.
  function void unary_sweep();
    logic [2:0] f3s[8];
    logic [5:0] f6s[8];
    f3s = '{
        pip_isa_pkg::F3_OPMVV,
        pip_isa_pkg::F3_OPMVV,
        pip_isa_pkg::F3_OPMVV,
        pip_isa_pkg::F3_OPMVX,
        pip_isa_pkg::F3_OPFVV,
        pip_isa_pkg::F3_OPFVV,
        pip_isa_pkg::F3_OPFVV,
        pip_isa_pkg::F3_OPIVI
    };
    f6s = '{
        pip_isa_pkg::F6_VWXUNARY0,
        pip_isa_pkg::F6_VXUNARY0,
        pip_isa_pkg::F6_VMUNARY0,
        pip_isa_pkg::F6_VRXUNARY0,
        pip_isa_pkg::F6_VWFUNARY0,
        pip_isa_pkg::F6_VFUNARY0,
        pip_isa_pkg::F6_VFUNARY1,
        pip_isa_pkg::F6_VSMUL
    };
    for (int k = 0; k < 8; k++) begin
      for (int sub = 0; sub < 32; sub++) begin
        for (int vm = 0; vm < 2; vm++) begin
          for (int vt = 0; vt < 128; vt++) begin
            push_opv(f3s[k], f6s[k], 1'(vm), mk_vtype(3'(vt % 8), 3'(vt / 8), vt >= 64), sub);
          end
        end
      end
    end
  endfunction

  function void push_mem(bit st, logic [2:0] nf, bit mew, logic [1:0] mop, logic vm,
                         logic [4:0] umop, logic [2:0] width, pip_pkg::pip_vtype_t vt);
    pip_pkg::pip_disp_t d;
    logic [4:0] vd;
    logic [4:0] vs1;
    logic [4:0] vs2;
    pick_regs(lmul_log2(vt.vlmul), vd, vs1, vs2);
    if (mop == pip_isa_pkg::MOP_UNIT) vs2 = umop;
    fill_snapshot(d, vt);
    d.insn = enc_mem(st, nf, mew, mop, vm, vs2, vs1, width, vd);
    q.push_back(d);
  endfunction

  function void mem_sweep();
    logic [2:0] widths[4];
    int umops[5];
    widths = '{pip_isa_pkg::MW_E8, pip_isa_pkg::MW_E16, pip_isa_pkg::MW_E32, pip_isa_pkg::MW_E64};
    // every vtype with every vector width, mop, key lumop/sumop (unit, whole, mask,
    // fault-only-first, one reserved value), nf and vm
    for (int st = 0; st < 2; st++) begin
      for (int w = 0; w < 4; w++) begin
        for (int mop = 0; mop < 4; mop++) begin
          umops = '{
              int'(pip_isa_pkg::UMOP_UNIT),
              int'(pip_isa_pkg::UMOP_WHOLE),
              int'(pip_isa_pkg::UMOP_MASK),
              int'(pip_isa_pkg::UMOP_FOF),
              -1
          };
          for (int u = 0; u < ((mop == 0) ? 5 : 1); u++) begin
            for (int nf = 0; nf < 8; nf++) begin
              for (int vm = 0; vm < 2; vm++) begin
                for (int vt = 0; vt < 128; vt++) begin
                  int um;
                  um = umops[u];
                  if (um < 0) um = $urandom_range(31);
                  push_mem(st != 0, 3'(nf), 1'b0, 2'(mop), 1'(vm), 5'(um), widths[w], mk_vtype(
                           3'(vt % 8), 3'(vt / 8), vt >= 64));
                end
              end
            end
          end
        end
      end
    end
    // every width (scalar FP widths included), mop, lumop/sumop, nf, mew and vm once
    for (int st = 0; st < 2; st++) begin
      for (int w = 0; w < 8; w++) begin
        for (int mop = 0; mop < 4; mop++) begin
          for (int u = 0; u < ((mop == 0) ? 32 : 4); u++) begin
            for (int nf = 0; nf < 8; nf++) begin
              for (int mew = 0; mew < 2; mew++) begin
                for (int vm = 0; vm < 2; vm++) begin
                  pip_pkg::pip_vtype_t vt;
                  vt = mk_vtype(3'($urandom_range(3)), chance(10) ? 3'd4 : 3'($urandom_range(7)),
                                chance(5));
                  if (mop != 0)
                    vt = mk_vtype(3'($urandom_range(7)), 3'($urandom_range(7)), chance(5));
                  push_mem(st != 0, 3'(nf), mew != 0, 2'(mop), 1'(vm), 5'(u), 3'(w), vt);
                end
              end
            end
          end
        end
      end
    end
  endfunction

  // Vector memory encodings with each vtype that has a VLMAX, vd v8/v16/v24, index v16,
  // vl <= VLMAX and vstart 0, so that the legal ones reach the full-record comparison.
  function void mem_legal_sweep();
    logic [2:0] widths[4];
    logic [4:0] umops[4];
    logic [4:0] vds[3];
    widths = '{pip_isa_pkg::MW_E8, pip_isa_pkg::MW_E16, pip_isa_pkg::MW_E32, pip_isa_pkg::MW_E64};
    umops = '{
        pip_isa_pkg::UMOP_UNIT,
        pip_isa_pkg::UMOP_WHOLE,
        pip_isa_pkg::UMOP_MASK,
        pip_isa_pkg::UMOP_FOF
    };
    vds = '{5'd8, 5'd16, 5'd24};
    for (int st = 0; st < 2; st++) begin
      for (int w = 0; w < 4; w++) begin
        for (int mop = 0; mop < 4; mop++) begin
          for (int u = 0; u < ((mop == 0) ? 4 : 1); u++) begin
            for (int nf = 0; nf < 8; nf++) begin
              for (int vm = 0; vm < 2; vm++) begin
                for (int vt = 0; vt < 32; vt++) begin
                  pip_pkg::pip_vtype_t t;
                  pip_pkg::pip_disp_t d;
                  logic [4:0] vs2;
                  t = mk_vtype(3'(vt % 4), 3'(vt / 4), 1'b0);
                  if (t.vlmul == 3'd4 || int'(t.vsew) > lmul_log2(t.vlmul) + 3) continue;
                  fill_snapshot(d, t);
                  d.vl = pip_pkg::pip_vl_t'($urandom_range(vlmax(t)));
                  d.vstart = '0;
                  vs2 = (mop == 0) ? umops[u] : ((mop == 2) ? 5'($urandom()) : 5'd16);
                  d.insn = enc_mem(
                      st != 0,
                      3'(nf),
                      1'b0,
                      2'(mop),
                      1'(vm),
                      vs2,
                      5'($urandom()),
                      widths[w],
                      vds[$urandom_range(
                          2)]
                  );
                  q.push_back(d);
                end
              end
            end
          end
        end
      end
    end
  endfunction

  // One unit-stride segment load or store that RVV 1.0 allows (nf 2..8, EEW = SEW, EMUL x NF
  // <= 8, the register groups inside v0..v31 and EMUL-aligned, unmasked, vstart 0, vl <=
  // VLMAX): segment accesses are not built in this release step, so it must decode as
  // illegal.
  function void push_segment();
    pip_pkg::pip_disp_t d;
    pip_pkg::pip_vtype_t vt;
    int lmul_l;
    int unsigned emul;
    int unsigned nf;
    logic [4:0] vd;
    vt = mk_vtype(3'($urandom_range(3)), 3'($urandom_range(7)), 0);
    if (vt.vlmul == 3'd4) vt.vlmul = 3'd0;
    lmul_l = lmul_log2(vt.vlmul);
    emul = (lmul_l > 0) ? (1 << lmul_l) : 1;
    nf = $urandom_range(8 / emul, 2);
    vd = 5'($urandom_range((32 - nf * emul) / emul) * emul);
    fill_snapshot(d, vt);
    d.vstart = '0;
    d.vl = pip_pkg::pip_vl_t'($urandom_range(vlmax(vt)));
    d.insn = enc_mem(
        chance(
            50
        ),
        3'(nf - 1),
        1'b0,
        2'b00,
        1'b1,
        5'd0,
        5'($urandom_range(
            31
        )),
        mem_width(
            vt.vsew
        ),
        5'(vd)
    );
    q.push_back(d);
  endfunction

  // Vector memory width field of an EEW given as vsew (8, 16, 32, 64 bits)
  function logic [2:0] mem_width(logic [2:0] vsew);
    case (vsew)
      3'd0: return pip_isa_pkg::MW_E8;
      3'd1: return pip_isa_pkg::MW_E16;
      3'd2: return pip_isa_pkg::MW_E32;
      default: return pip_isa_pkg::MW_E64;
    endcase
  endfunction

  // Random words: 45% OP-V, 35% vector memory, 20% anything; random snapshot, mostly legal
  // vtypes. Every SEG_EVERY-th record is a segment access that RVV allows (push_segment) while
  // that class is not built, so that every stream holds some, whatever the seed.
  function void random_words(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      if (i % SEG_EVERY == SEG_EVERY - 1 && !pip_pkg::CLS_BUILT[pip_pkg::CLS_SEGMENT]) begin
        push_segment();
        continue;
      end
      begin
        pip_pkg::pip_disp_t d;
        logic [31:0] w;
        int unsigned r;
        pip_pkg::pip_vtype_t vt;
        logic [4:0] vd;
        logic [4:0] vs1;
        logic [4:0] vs2;
        w = $urandom();
        r = $urandom_range(99);
        if (chance(85))
          vt = mk_vtype(3'($urandom_range(3)), chance(5) ? 3'd4 : 3'($urandom_range(7)), 0);
        else vt = mk_vtype(3'($urandom_range(7)), 3'($urandom_range(7)), chance(50));
        if (r < 45) begin
          w[6:0] = pip_isa_pkg::OPC_OP_V;
          if (chance(50)) begin
            pick_regs(lmul_log2(vt.vlmul), vd, vs1, vs2);
            w[11:7]  = vd;
            w[24:20] = vs2;
            if (chance(50)) w[19:15] = vs1;
          end
        end else if (r < 80) begin
          w[6:0] = chance(50) ? pip_isa_pkg::OPC_LOAD_FP : pip_isa_pkg::OPC_STORE_FP;
          case ($urandom_range(
              3
          ))
            0: w[14:12] = pip_isa_pkg::MW_E8;
            1: w[14:12] = pip_isa_pkg::MW_E16;
            2: w[14:12] = pip_isa_pkg::MW_E32;
            default: w[14:12] = pip_isa_pkg::MW_E64;
          endcase
          if (chance(70)) w[28] = 1'b0;  // mew
          if (chance(60)) w[31:29] = 3'd0;  // nf
        end
        fill_snapshot(d, vt);
        d.insn = w;
        q.push_back(d);
      end
    end
  endfunction
endclass
