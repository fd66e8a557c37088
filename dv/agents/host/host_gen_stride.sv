// host_gen_stride: strided and indexed loads and stores of the random program (w_stride,
// w_index). Strides of every kind (host_rand_ctx::stride_kind_e, counted in n_stride_kind;
// p_stride_mis percent not a multiple of the element size), reduced so that every element
// lies in the data region. Indexed accesses (ordered or not, index EEW 8 to 64, data at SEW)
// get their index group written right before by VALU instructions so that every element
// address base + index lies in the data region: random offsets below a power-of-two range
// (small ranges give many duplicate indices), ascending offsets, one offset for all, odd
// offsets (misaligned elements).
// Small codes (an element-width log2, a stride kind) are held in int arguments and variables,
// whose upper bits are unused: the linter's warning is waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
class host_gen_stride extends host_gen;
  function new(host_rand_ctx c);
    super.new(c);
  endfunction

  function longint pick_stride(int unsigned eew, output host_rand_ctx::stride_kind_e kind);
    longint s;
    bit neg = 1'($urandom);
    if (eew > 1 && host_rand_ctx::chance(cfg.p_stride_mis)) begin
      kind = host_rand_ctx::SK_MIS;
      s = longint'(eew) * longint'(host_rand_ctx::urange(0, 8)) +
          longint'(host_rand_ctx::urange(1, eew - 1));
    end else begin
      kind = host_rand_ctx::stride_kind_e'($urandom % 8);
      if (kind == host_rand_ctx::SK_MIS) kind = host_rand_ctx::SK_RAND;
      case (kind)
        host_rand_ctx::SK_ZERO: s = 0;
        host_rand_ctx::SK_UNIT: s = longint'(eew);
        host_rand_ctx::SK_SMALL: s = longint'(eew) * longint'(host_rand_ctx::urange(2, 8));
        host_rand_ctx::SK_BEAT:
        s = longint'(pip_pkg::DLEN_BYTES) * longint'(host_rand_ctx::urange(1, 3));
        host_rand_ctx::SK_PAGE:
        s = 4096 + longint'(eew) * longint'(host_rand_ctx::urange(0, 4)) -
            (neg ? 0 : longint'(eew));
        host_rand_ctx::SK_LARGE: s = longint'(eew) * longint'(host_rand_ctx::urange(9, 700));
        default: s = longint'(eew) * longint'(host_rand_ctx::urange(0, 1024 / eew));
      endcase
    end
    if (kind != host_rand_ctx::SK_UNIT && kind != host_rand_ctx::SK_ZERO && neg) s = -s;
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
    if (eew > 1 && host_rand_ctx::chance(cfg.p_misalign)) a = a + 1;
    return a;
  endfunction

  function host_item gen_strided(bit store);
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned eew = 1 << host_rand_ctx::urange(0, 3);
      int emul = ctx.emul_of(eew);
      int unsigned g;
      int unsigned vd;
      bit vm;
      longint s;
      host_rand_ctx::stride_kind_e kind;
      logic [63:0] base;
      host_item it;
      if (!host_isa::emul_legal(emul)) continue;
      g = host_isa::group_regs(emul);
      ctx.mem_regs(g, store, vm, vd);
      s = pick_stride(eew, kind);
      base = stride_base(eew, ctx.vl, s);
      it = ctx.snap_item(
          store ? $sformatf(
              "vsse%0d", 8 * eew
          ) : $sformatf(
              "vlse%0d", 8 * eew
          ),
          host_isa::mem_mop(
              store, pip_isa_pkg::MOP_STRIDED, vm, 11, 10, host_isa::mem_width(eew), vd
          ),
          base,
          ctx.pick_vstart(
              ctx.vl)
      );
      it.disp.opb = s;
      if (ctx.legal(it)) begin
        if (!store) ctx.note_dest(vd);
        ctx.n_grp[host_rand_ctx::G_STRIDE]++;
        ctx.n_stride_kind[kind]++;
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
      int unsigned ieew = 1 << host_rand_ctx::urange(0, 3);
      int unsigned esz = 1 << ctx.sew;
      int emul_i = ctx.emul_of(ieew);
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
      if (!host_isa::emul_legal(emul_i)) continue;
      gi = host_isa::group_regs(emul_i);
      gd = ctx.shape_regs(host_rand_ctx::SH_S);
      vm = !host_rand_ctx::chance(cfg.p_masked);
      ord = 1'($urandom);
      vd = store ? ctx.pick_reg(gd) : ctx.pick_reg(gd, 0);
      vs2 = ctx.pick_reg(gi, 0);
      range = 64'd1 << host_rand_ctx::urange(3, 14);
      if (range > rsz / 2) range = rsz / 2;
      mask = (range - 1) & ~(longint'(esz) - 1) & imax;
      it = ctx.snap_item(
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
          ctx.pick_vstart(
              ctx.vl)
      );
      if (!ctx.legal(it)) continue;
      // Index values: top is the largest one the preparation can write.
      if (k < 10) begin
        prep.push_back(ctx.idx_item(
                       "vand.vx", 6'b001001, pip_isa_pkg::F3_OPIVX, vs2, vs2, mask, ieew, emul_i));
        top = mask;
      end else if (k < 14) begin
        prep.push_back(ctx.idx_item(
                       "vid.v", 6'b010100, pip_isa_pkg::F3_OPMVV, 0, vs2, 0, ieew, emul_i, 5'b10001
                       ));
        prep.push_back(
            ctx.idx_item(
            "vsll.vi", 6'b100101, pip_isa_pkg::F3_OPIVI, vs2, vs2, 0, ieew, emul_i, 5'($clog2(esz))
            ));
        top = (longint'(ctx.vl) << $clog2(esz)) & imax;
        if (top > rsz / 2) continue;
      end else if (k < 18) begin
        prep.push_back(ctx.idx_item(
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
        prep.push_back(ctx.idx_item(
                       "vand.vx", 6'b001001, pip_isa_pkg::F3_OPIVX, vs2, vs2, mask, ieew, emul_i));
        prep.push_back(ctx.idx_item(
                       "vor.vi", 6'b001010, pip_isa_pkg::F3_OPIVI, vs2, vs2, 0, ieew, emul_i, 5'd1
                       ));
        top = mask | 1;
      end
      base = cfg.data_base + longint'(esz) * (64'({$urandom, $urandom}) %
                                              ((rsz - top - longint'(esz)) / longint'(esz) + 1));
      it.disp.opa = base;
      begin
        bit ok = 1;
        foreach (prep[i]) if (prep[i] == null || !ctx.legal(prep[i])) ok = 0;
        if (!ok) continue;
      end
      foreach (prep[i]) ctx.push(prep[i]);
      ctx.n_idx_prep++;
      if (!store) ctx.note_dest(vd);
      ctx.n_grp[host_rand_ctx::G_INDEX]++;
      return it;
    end
    return null;
  endfunction
endclass : host_gen_stride
/* verilator lint_on UNUSEDSIGNAL */
