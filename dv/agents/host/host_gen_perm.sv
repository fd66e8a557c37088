// host_gen_perm: the permute and reduction unit's groups of the random program (w_perm, shared
// out by the pw_* sub-weights): slides, gathers, vcompress, integer and FP reductions, mask
// operations and scalar moves, some right after an instruction that writes their source so
// that they chain on it (p_perm_chain), gather indices brought into range (p_perm_idx).
// Small codes (an element-width log2, a stride kind) are held in int arguments and variables,
// whose upper bits are unused: the linter's warning is waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
class host_gen_perm extends host_gen_arith;
  function new(host_rand_ctx c);
    super.new(c);
    build_table();
  endfunction

  // The PERM instructions of doc/units/dec.rst (table PERM), RISC-V "V" Vector Extension 1.0,
  // sections 14 (reductions), 15 (mask instructions) and 16 (permutations). vmv.s.x, vid.v
  // and vmv<nr>r.v are ARITH0 instructions (VALU table), vfmv.s.f an ARITH2 one (G_FCMP).
  local function void build_table();
    cop("vslideup", 6'b001110, host_rand_ctx::F_VX | host_rand_ctx::F_VI, host_rand_ctx::G_PSLIDE);
    cop("vslidedown", 6'b001111, host_rand_ctx::F_VX | host_rand_ctx::F_VI,
        host_rand_ctx::G_PSLIDE);
    cop("vslide1up", 6'b001110, host_rand_ctx::F_MVX, host_rand_ctx::G_PSLIDE);
    cop("vslide1down", 6'b001111, host_rand_ctx::F_MVX, host_rand_ctx::G_PSLIDE);
    cop("vfslide1up", 6'b001110, host_rand_ctx::F_FVF, host_rand_ctx::G_PSLIDE);
    cop("vfslide1down", 6'b001111, host_rand_ctx::F_FVF, host_rand_ctx::G_PSLIDE);
    cop("vrgather", 6'b001100, host_rand_ctx::F_VV | host_rand_ctx::F_VX | host_rand_ctx::F_VI,
        host_rand_ctx::G_PGATHER);
    cop("vrgatherei16", 6'b001110, host_rand_ctx::F_VV, host_rand_ctx::G_PGATHER);
    cop("vcompress", 6'b010111, host_rand_ctx::F_MVV, host_rand_ctx::G_PCOMPRESS, -1, 1);
    cop("vredsum", 6'b000000, host_rand_ctx::F_MVV, host_rand_ctx::G_PRED);
    cop("vredand", 6'b000001, host_rand_ctx::F_MVV, host_rand_ctx::G_PRED);
    cop("vredor", 6'b000010, host_rand_ctx::F_MVV, host_rand_ctx::G_PRED);
    cop("vredxor", 6'b000011, host_rand_ctx::F_MVV, host_rand_ctx::G_PRED);
    cop("vredminu", 6'b000100, host_rand_ctx::F_MVV, host_rand_ctx::G_PRED);
    cop("vredmin", 6'b000101, host_rand_ctx::F_MVV, host_rand_ctx::G_PRED);
    cop("vredmaxu", 6'b000110, host_rand_ctx::F_MVV, host_rand_ctx::G_PRED);
    cop("vredmax", 6'b000111, host_rand_ctx::F_MVV, host_rand_ctx::G_PRED);
    cop("vwredsumu", 6'b110000, host_rand_ctx::F_VV, host_rand_ctx::G_PRED);
    cop("vwredsum", 6'b110001, host_rand_ctx::F_VV, host_rand_ctx::G_PRED);
    cop("vfredusum", 6'b000001, host_rand_ctx::F_FVV, host_rand_ctx::G_PFRED);
    cop("vfredosum", 6'b000011, host_rand_ctx::F_FVV, host_rand_ctx::G_PFRED);
    cop("vfredmin", 6'b000101, host_rand_ctx::F_FVV, host_rand_ctx::G_PFRED);
    cop("vfredmax", 6'b000111, host_rand_ctx::F_FVV, host_rand_ctx::G_PFRED);
    cop("vfwredusum", 6'b110001, host_rand_ctx::F_FVV, host_rand_ctx::G_PFRED);
    cop("vfwredosum", 6'b110011, host_rand_ctx::F_FVV, host_rand_ctx::G_PFRED);
    cop("vcpop.m", 6'b010000, host_rand_ctx::F_MVV, host_rand_ctx::G_PMASK, 'b10000);
    cop("vfirst.m", 6'b010000, host_rand_ctx::F_MVV, host_rand_ctx::G_PMASK, 'b10001);
    cop("vmsbf.m", 6'b010100, host_rand_ctx::F_MVV, host_rand_ctx::G_PMASK, 'b00001);
    cop("vmsof.m", 6'b010100, host_rand_ctx::F_MVV, host_rand_ctx::G_PMASK, 'b00010);
    cop("vmsif.m", 6'b010100, host_rand_ctx::F_MVV, host_rand_ctx::G_PMASK, 'b00011);
    cop("viota.m", 6'b010100, host_rand_ctx::F_MVV, host_rand_ctx::G_PMASK, 'b10000);
    cop("vmv.x.s", 6'b010000, host_rand_ctx::F_MVV, host_rand_ctx::G_PMOVE, 'b00000, 1);
    cop("vfmv.f.s", 6'b010000, host_rand_ctx::F_FVV, host_rand_ctx::G_PMOVE, 'b00000, 1);
  endfunction

  // Offset of vslideup/vslidedown.vx, or index of vrgather.vx: zero, one, small, whole EGs,
  // around VLMAX (last element, first one past it), and huge values (the offset is an XLEN
  // unsigned value: a slide by more than VLMAX moves nothing in, a gather index past VLMAX
  // reads zero).
  function logic [63:0] perm_xoffset();
    int unsigned vlm = host_isa::vlmax(ctx.sew, ctx.lmul);
    int unsigned epe = pip_pkg::DLEN_BYTES >> ctx.sew;
    case ($urandom % 10)
      0: return 64'd0;
      1: return 64'd1;
      2: return 64'(host_rand_ctx::urange(2, 9));
      3: return 64'(epe * host_rand_ctx::urange(1, 4));
      4: return 64'(vlm - 1);
      5: return 64'(vlm + host_rand_ctx::urange(0, 3));
      6: return {$urandom, $urandom};
      7: return 64'h8000_0000_0000_0000 | 64'(host_rand_ctx::urange(0, 3));
      default: return 64'(host_rand_ctx::urange(0, vlm));
    endcase
  endfunction

  // An instruction that writes register group r (g registers) right before a PERM instruction
  // that reads it, so that the PERM instruction chains on it: a unit-stride load, a VALU or a
  // multiply instruction at the current vtype; for a mask source a compare (VALU) or vlm.v.
  // A single-element source (reductions' vs1, the scalar moves' vs2) is written at LMUL 1.
  function void perm_producer(int unsigned r, bit mask, int unsigned g);
    host_item it = null;
    int unsigned esz = 1 << ctx.sew;
    int unsigned src;
    bit one = !mask && g != ctx.shape_regs(host_rand_ctx::SH_S);
    int unsigned nel = one ? host_isa::vlmax(ctx.sew, pip_isa_pkg::LMUL_1) : ctx.vl;
    for (int t = 0; t < 8 && it == null; t++) begin
      if (mask) begin
        if (host_rand_ctx::chance(70)) begin
          // vmsltu.vx r, src, threshold: a mask of random density (sparse ones too)
          src = ctx.pick_reg(ctx.shape_regs(host_rand_ctx::SH_S), 0);
          it = ctx.snap_item(
              "vmsltu.vx",
              host_isa::opv(
                  6'b011010, pip_isa_pkg::F3_OPIVX, 1, src, 11, r
              ),
              {$urandom, $urandom} >> host_rand_ctx::urange(
                  0, 63
              ),
              0
          );
        end else begin
          it = ctx.snap_item(
              "vlm",
              host_isa::mem(
                  0, 0, 1, pip_isa_pkg::UMOP_MASK, 10, pip_isa_pkg::MW_E8, r
              ),
              ctx.pick_addr(
                  (ctx.vl + 7) / 8, 1
              ),
              0
          );
        end
      end else begin
        case ($urandom % 3)
          0:
          it = ctx.snap_item(
              $sformatf(
                  "vle%0d", 8 * esz
              ),
              host_isa::mem(
                  0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(esz), r
              ),
              ctx.pick_addr(
                  nel * esz, esz
              ),
              0
          );
          1:
          it = ctx.snap_item(
              "vadd.vx",
              host_isa::opv(
                  6'b000000, pip_isa_pkg::F3_OPIVX, 1, r, 11, r
              ),
              ctx.rand_scalar(),
              0
          );
          default:
          it = ctx.snap_item(
              "vmul.vx",
              host_isa::opv(
                  6'b100101, pip_isa_pkg::F3_OPMVX, 1, r, 11, r
              ),
              ctx.rand_scalar(),
              0
          );
        endcase
        if (one) begin
          it.disp.vtype.vlmul = pip_isa_pkg::LMUL_1;
          it.disp.vl = pip_pkg::pip_vl_t'(nel);
        end
      end
      if (!ctx.legal(it)) it = null;
    end
    if (it == null) return;
    ctx.push(it);
    ctx.note_dest(r);
    ctx.n_perm_chain++;
  endfunction

  // vand.vx that brings the index operand of a vector gather (g registers at index EEW 8 <<
  // ieew) into [0, 2 * VLMAX): about half the indices select an element, the others read
  // zero.
  function void gather_index_prep(int unsigned r, int ieew_l2, int emul_l2);
    host_item it;
    int unsigned vlm = host_isa::vlmax(ctx.sew, ctx.lmul);
    if (emul_l2 < -3 || emul_l2 > 3) return;
    it = ctx.snap_item("vand.vx", host_isa::opv(6'b001001, pip_isa_pkg::F3_OPIVX, 1, r, 11, r),
                       64'(2 * vlm - 1), 0);
    it.disp.vtype.vsew = 3'(ieew_l2);
    it.disp.vtype.vlmul = host_isa::lmul_enc(emul_l2);
    if (!ctx.legal(it)) return;
    ctx.push(it);
    ctx.n_idx_prep++;
  endfunction

  // One PERM instruction of group g. As for the cluster, a probe with non-overlapping aligned
  // operands asks the decoder whether the row is legal at this snapshot and for the operand
  // shapes; registers are then drawn at those alignments and the candidate is checked again
  // (overlap, v0 and vstart rules: a vstart the instruction does not allow is dropped).
  function host_item gen_perm(host_rand_ctx::grp_e g);
    for (int attempt = 0; attempt < 32; attempt++) begin
      host_rand_ctx::crow_t o;
      int unsigned form;
      logic [2:0] f3;
      bit vm;
      bit vv;
      int unsigned gd, g2, g1;
      bit vd_wr, vs2_mask;
      int emul1, eew1;
      host_item it;
      if (!draw(g, attempt, o, form, f3, vm, gd, g2, g1)) continue;
      vv = host_rand_ctx::form_vv(form);
      vd_wr = ctx.dec(pip_model_dpi_pkg::DEC_VD_WR) != 0;
      vs2_mask = ctx.dec(pip_model_dpi_pkg::DEC_VS2_MASK) != 0;
      emul1 = ctx.dec(pip_model_dpi_pkg::DEC_EMUL_VS1);
      eew1 = ctx.dec(pip_model_dpi_pkg::DEC_EEW_VS1);
      for (int r = 0; r < 16; r++) begin
        int unsigned vd = ctx.pick_reg(gd, 1'($urandom));
        int unsigned vs2 = ctx.pick_reg(g2);
        int unsigned vs1;
        logic [63:0] opa = '0;
        if (o.vs1_fix >= 0) vs1 = o.vs1_fix;
        else if (vv) vs1 = ctx.pick_reg(g1);
        else
          vs1 = host_rand_ctx::urange(
              0, 31
          );  // immediate (offset or index), or rs1 number (unused)
        if (form == host_rand_ctx::F_VX) opa = perm_xoffset();
        if (form == host_rand_ctx::F_MVX) opa = ctx.rand_scalar();
        if (form == host_rand_ctx::F_FVF) opa = ctx.rand_fscalar();
        it = ctx.snap_item(o.name, host_isa::opv(o.f6, f3, vm, vs2, vs1, vd), opa, 0);
        it.disp.vstart = pip_pkg::pip_vl_t'(ctx.pick_vstart(ctx.vl));
        if (it.disp.vstart != 0 && !ctx.legal(it)) it.disp.vstart = '0;
        if (ctx.legal(it)) begin
          // Registers the instruction reads are written right before it (chaining).
          if (o.grp == host_rand_ctx::G_PGATHER && vv && host_rand_ctx::chance(
                  cfg.p_perm_idx
              )) begin
            gather_index_prep(vs1, eew1, emul1);
          end
          if (host_rand_ctx::chance(cfg.p_perm_chain)) perm_producer(vs2, vs2_mask, g2);
          if (vd_wr) ctx.note_dest(vd);
          ctx.n_grp[g]++;
          // A reserved frm makes the FP sums illegal; min/max and the other PERM
          // instructions do not round.
          if (o.grp == host_rand_ctx::G_PFRED && host_rand_ctx::chance(cfg.p_badfrm)) begin
            it.disp.frm = 3'(host_rand_ctx::urange(5, 7));
            if (!ctx.legal(it)) ctx.n_badfrm++;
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
    for (int g = host_rand_ctx::G_PSLIDE; g <= host_rand_ctx::G_PMOVE; g++)
    tot += ctx.perm_sub_w(host_rand_ctx::grp_e'(g));
    if (tot == 0) return null;
    if (host_rand_ctx::chance(50)) begin
      for (int g = host_rand_ctx::G_PSLIDE; g <= host_rand_ctx::G_PMOVE; g++) begin
        if (ctx.perm_sub_w(host_rand_ctx::grp_e'(g)) == 0) continue;
        if (best < 0 || longint'(ctx.n_grp[g]) * longint'(ctx.perm_sub_w(
                host_rand_ctx::grp_e'(best)
            )) < longint'(ctx.n_grp[best]) * longint'(ctx.perm_sub_w(
                host_rand_ctx::grp_e'(g)
            ))) begin
          best = g;
        end
      end
      return gen_perm(host_rand_ctx::grp_e'(best));
    end
    p = $urandom % tot;
    for (int g = host_rand_ctx::G_PSLIDE; g <= host_rand_ctx::G_PMOVE; g++) begin
      if (p < ctx.perm_sub_w(host_rand_ctx::grp_e'(g))) return gen_perm(host_rand_ctx::grp_e'(g));
      p -= ctx.perm_sub_w(host_rand_ctx::grp_e'(g));
    end
    return null;
  endfunction
endclass : host_gen_perm
/* verilator lint_on UNUSEDSIGNAL */
