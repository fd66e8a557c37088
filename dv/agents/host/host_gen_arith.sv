// host_gen_arith: base of the instruction groups that are drawn from a table of rows (funct6,
// forms, fixed fields; host_rand_ctx::crow_t): the shared cluster's ARITH1 (host_gen_mul) and
// ARITH2 (host_gen_fp) groups and the permute unit's groups (host_gen_perm). A derived class
// adds its rows with cop() to the sequence's common table (host_rand_ctx::crows, in the order
// the sequence builds them), and gen() draws one instruction of a cluster group from it.
class host_gen_arith extends host_gen;
  function new(host_rand_ctx c);
    super.new(c);
  endfunction

  function void cop(string name, logic [5:0] f6, int unsigned forms, host_rand_ctx::grp_e g,
                    int vs1_code = -1, int vm_fix = -1, bit vs2_zero = 0, bit acc = 0);
    host_rand_ctx::crow_t o;
    o.name = name;
    o.f6 = f6;
    o.forms = forms;
    o.vm_fix = vm_fix;
    o.vs1_fix = vs1_code;
    o.vs2_zero = vs2_zero;
    o.acc = acc;
    o.grp = g;
    ctx.crows.push_back(o);
  endfunction

  // The probe of row o: with non-overlapping, aligned operand groups (vd v24, vs2 v8, vs1
  // v16) the decoder tells whether the row is legal at the current snapshot (SEW, LMUL, frm)
  // and the registers of every operand group (1 for a mask operand), at which the caller then
  // draws registers and checks the candidate again (overlap and v0 rules). The decoder's
  // answers for the probe stay readable through ctx.dec() until the next legality check.
  function bit probe(host_rand_ctx::crow_t o, logic [2:0] f3, bit vm, output int unsigned gd,
                     output int unsigned g2, output int unsigned g1);
    host_item it = ctx.snap_item(
        o.name,
        host_isa::opv(
            o.f6, f3, vm, o.vs2_zero ? 0 : 8, (o.vs1_fix >= 0) ? o.vs1_fix : 16, 24
        ),
        0,
        0
    );
    if (!ctx.legal(it)) return 0;
    gd = ctx.dec_regs(pip_model_dpi_pkg::DEC_EMUL_VD, ctx.dec(pip_model_dpi_pkg::DEC_VD_MASK) != 0);
    g2 = ctx.dec_regs(pip_model_dpi_pkg::DEC_EMUL_VS2,
                      ctx.dec(pip_model_dpi_pkg::DEC_VS2_MASK) != 0);
    g1 = ctx.dec_regs(pip_model_dpi_pkg::DEC_EMUL_VS1,
                      ctx.dec(pip_model_dpi_pkg::DEC_VS1_MASK) != 0);
    return 1;
  endfunction

  // Attempt number attempt of a row draw of group g (every eighth at a new vtype): the row,
  // its form, funct3 and mask bit, and the probe's register counts; 0 when the probe is
  // illegal.
  function bit draw(host_rand_ctx::grp_e g, int attempt, output host_rand_ctx::crow_t o,
                    output int unsigned form, output logic [2:0] f3, output bit vm,
                    output int unsigned gd, output int unsigned g2, output int unsigned g1);
    o = ctx.pick_row(g);
    if (attempt % 8 == 7) ctx.new_vtype();
    form = host_rand_ctx::pick_form(o.forms);
    f3   = ctx.form_f3(form);
    vm   = ctx.pick_vm(o.vm_fix);
    return probe(o, f3, vm, gd, g2, g1);
  endfunction

  // One instruction of group g: a row draw, then registers at the probe's alignments until
  // the candidate is legal.
  function host_item gen(host_rand_ctx::grp_e g);
    for (int attempt = 0; attempt < 32; attempt++) begin
      host_rand_ctx::crow_t o;
      int unsigned form;
      logic [2:0] f3;
      bit vm;
      int unsigned gd, g2, g1;
      host_item it;
      if (!draw(g, attempt, o, form, f3, vm, gd, g2, g1)) continue;
      for (int r = 0; r < 16; r++) begin
        int unsigned vd = ctx.pick_reg(gd, o.acc);
        int unsigned vs2 = o.vs2_zero ? 0 : ctx.pick_reg(g2);
        int unsigned vs1;
        logic [63:0] opa = '0;
        if (o.vs1_fix >= 0) vs1 = o.vs1_fix;
        else if (host_rand_ctx::form_vv(form)) vs1 = ctx.pick_reg(g1);
        else vs1 = host_rand_ctx::urange(0, 31);  // rs1 number (unused)
        if (form == host_rand_ctx::F_VX || form == host_rand_ctx::F_MVX) opa = ctx.rand_scalar();
        if (form == host_rand_ctx::F_FVF) opa = ctx.rand_fscalar();
        it = ctx.snap_item(o.name, host_isa::opv(o.f6, f3, vm, vs2, vs1, vd), opa, 0);
        it.disp.vstart = pip_pkg::pip_vl_t'(ctx.pick_vstart(ctx.vl));
        if (ctx.legal(it)) begin
          ctx.note_dest(vd);
          ctx.n_grp[g]++;
          // A reserved frm (5..7): illegal for an instruction that rounds, legal otherwise.
          if (host_rand_ctx::chance(cfg.p_badfrm)) begin
            it.disp.frm = 3'(host_rand_ctx::urange(5, 7));
            if (!ctx.legal(it)) ctx.n_badfrm++;
          end
          return it;
        end
      end
    end
    return null;
  endfunction
endclass : host_gen_arith
