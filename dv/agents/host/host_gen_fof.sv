// host_gen_fof: fault-only-first loads vle<eew>ff.v of the random program (weight w_fof), with
// p_fof_edge percent placed so that element 0 or an element k > 0 starts a page of the data
// region (a trap or a trim of vl on a faulting page; counted in n_fof_edge).
class host_gen_fof extends host_gen;
  function new(host_rand_ctx c);
    super.new(c);
  endfunction

  // vle<eew>ff.v. With p_fof_edge percent the base puts element 0 (a third of them) or an
  // element k in [1, vl) (the others) at the start of a page of the data region: on a page
  // with a load fault (fault_pages) the first traps, the second trims vl to k; masked-off
  // elements move the trap or trim point to the first active element at or after it.
  function host_item gen();
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned eew = 1 << host_rand_ctx::urange(0, 3);
      int emul = ctx.emul_of(eew);
      int unsigned vd;
      int edge_k = -1;
      bit vm;
      logic [63:0] base;
      host_item it;
      if (!host_isa::emul_legal(emul)) continue;
      ctx.mem_regs(host_isa::group_regs(emul), 0, vm, vd);
      base = ctx.pick_addr(ctx.vl * eew, eew);
      if (cfg.data_pages > 1 && ctx.vl != 0 && host_rand_ctx::chance(cfg.p_fof_edge)) begin
        longint unsigned pg = cfg.data_base + 4096 * longint'(host_rand_ctx::urange(
            1, cfg.data_pages - 1
        ));
        edge_k = (ctx.vl > 1 && $urandom % 3 != 0) ? int'(host_rand_ctx::urange(1, ctx.vl - 1)) : 0;
        base = pg - longint'(edge_k) * longint'(eew);
        if (eew > 1 && host_rand_ctx::chance(cfg.p_misalign)) base = base + 1;
      end
      it = ctx.snap_item(
          $sformatf(
              "vle%0dff", 8 * eew
          ),
          host_isa::mem(
              0, 0, vm, pip_isa_pkg::UMOP_FOF, 10, host_isa::mem_width(eew), vd
          ),
          base,
          ctx.pick_vstart(
              ctx.vl)
      );
      if (ctx.legal(it)) begin
        ctx.note_dest(vd);
        ctx.n_grp[host_rand_ctx::G_FOF]++;
        if (edge_k >= 0) ctx.n_fof_edge[(edge_k==0)?0 : 1]++;
        return it;
      end
    end
    return null;
  endfunction
endclass : host_gen_fof
