// host_gen_unit: unit-stride loads and stores of the random program: vle/vse with EEW 8 to 64
// at every EMUL the snapshot allows (weights w_load, w_store), and whole-register loads and
// stores vl<nr>re<eew>/vs<nr>r (w_whole); bases from host_rand_ctx::pick_addr (page
// crossings p_cross, misalignment p_misalign). Also used by the LSU bench's lsu_rand_seq.
class host_gen_unit extends host_gen;
  function new(host_rand_ctx c);
    super.new(c);
  endfunction

  function host_item gen(bit store);
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned eew = 1 << host_rand_ctx::urange(0, 3);
      int emul = ctx.emul_of(eew);
      int unsigned g;
      int unsigned vd;
      bit vm;
      host_item it;
      if (!host_isa::emul_legal(emul)) continue;
      g = host_isa::group_regs(emul);
      ctx.mem_regs(g, store, vm, vd);
      it = ctx.snap_item(
          store ? $sformatf(
              "vse%0d", 8 * eew
          ) : $sformatf(
              "vle%0d", 8 * eew
          ),
          host_isa::mem(
              store, 0, vm, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(eew), vd
          ),
          ctx.pick_addr(
              ctx.vl * eew, eew
          ),
          ctx.pick_vstart(
              ctx.vl)
      );
      if (ctx.legal(it)) begin
        if (!store) ctx.note_dest(vd);
        return it;
      end
    end
    return null;
  endfunction

  function host_item gen_whole(bit store);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int unsigned nreg = 1 << host_rand_ctx::urange(0, 3);
      int unsigned eew = store ? 1 : (1 << host_rand_ctx::urange(0, 3));
      int unsigned evl = nreg * pip_cfg_pkg::VLEN / (8 * eew);
      int unsigned vd = store ? ctx.pick_reg(nreg) : ctx.pick_reg(nreg, 0);
      host_item it = ctx.snap_item(
          store ? $sformatf(
              "vs%0dr", nreg
          ) : $sformatf(
              "vl%0dre%0d", nreg, 8 * eew
          ),
          host_isa::mem(
              store, nreg - 1, 1, pip_isa_pkg::UMOP_WHOLE, 10, host_isa::mem_width(eew), vd
          ),
          ctx.pick_addr(
              evl * eew, eew
          ),
          ctx.pick_vstart(
              evl)
      );
      if (ctx.legal(it)) begin
        if (!store) ctx.note_dest(vd);
        return it;
      end
    end
    return null;
  endfunction
endclass : host_gen_unit
