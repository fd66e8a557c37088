// host_gen_mask: mask loads and stores vlm.v/vsm.v of the random program (weight
// w_mask_ldst): evl = ceil(vl / 8) bytes, random vstart. Also used by the LSU bench.
class host_gen_mask extends host_gen;
  function new(host_rand_ctx c);
    super.new(c);
  endfunction

  function host_item gen(bit store);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int unsigned evl = (ctx.vl + 7) / 8;
      int unsigned vd = store ? ctx.pick_reg(1) : ctx.pick_reg(1, 0);
      host_item it = ctx.snap_item(
          store ? "vsm" : "vlm",
          host_isa::mem(
              store, 0, 1, pip_isa_pkg::UMOP_MASK, 10, pip_isa_pkg::MW_E8, vd
          ),
          ctx.pick_addr(
              evl, 1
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
endclass : host_gen_mask
