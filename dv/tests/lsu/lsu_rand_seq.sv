// lsu_rand_seq: the random program of the LSU bench. It draws the memory instructions of
// host_rand_seq (host_gen_unit, host_gen_mask: vle/vse 8..64, vlm/vsm, whole-register loads and
// stores; scalar accesses)
// with the weights of env_cfg, and adds strided loads and stores (vlse/vsse 8..64) and
// fault-only-first loads (vle<eew>ff.v) with the weights of lsu_cfg (w_sld, w_sst, w_fof).
// Strides: 0, EEW, -EEW, small positive and negative multiples of EEW, larger than a page
// (positive and negative), and with p_stride_unal percent a stride that is not a multiple of
// EEW (elements misaligned unless the base compensates). Every element address stays inside
// the data region: an instruction whose |stride| * (vl - 1) would leave it gets a smaller vl.
// p_vl0 percent of the strided accesses get vl = 0. Legality of every candidate is asked of
// the reference model's decoder with the RTL's built classes; a candidate that RVV allows but
// the built set refuses is counted in n_refused, so that a test can fail when the classes it
// needs are not built.
// Indexed loads and stores (vluxei/vloxei/vsuxei/vsoxei 8..64 at every SEW, with w_ild and
// w_ist): each is preceded by a unit-stride load vle<index EEW>.v of its index register from a
// table of index values that the program plants outside the data region (tab_pa, tab_val), so
// the index register is written by an older load that is usually still in flight. Index
// patterns (n_ix_kind): small offsets, large offsets, elements on both sides of page boundaries,
// duplicates, ascending, descending, a permutation; with p_ix_neg percent the index values have
// the top bit of the index EEW set (they zero-extend: the base lies below the data region), and
// with p_stride_unal percent one element is misaligned. Every element address lies inside the
// data region.
class lsu_rand_seq extends host_rand_ctx;
  lsu_cfg lc;
  host_gen_unit unit;  // unit-stride and whole-register accesses, as host_rand_seq draws them
  host_gen_mask mask;  // vlm/vsm
  int unsigned n_sld;
  int unsigned n_sst;
  int unsigned n_fof;
  int unsigned n_refused;
  int unsigned n_stride_kind[8];  // strided accesses per stride kind (see pick_stride)

  function new(lsu_cfg c, int model_handle);
    super.new(c, model_handle);
    lc   = c;
    unit = new(this);
    mask = new(this);
  endfunction

  // Indexed accesses: per pattern (see index_values) and per [index EEW * 4 + data EEW], log2
  int unsigned n_ild;
  int unsigned n_ist;
  int unsigned n_ix_ord;  // of them, ordered
  int unsigned n_ix_neg;  // index values with the top bit set
  int unsigned n_ix_mis;  // with a misaligned element
  int unsigned n_ix_kind[7];
  int unsigned n_ix_eew[16];

  // Index tables to plant before the program runs (physical = virtual: outside the data region)
  longint unsigned tab_pa[$];
  logic [7:0] tab_val[$];
  longint unsigned tab_next;

  // vlse<eew>.v / vsse<eew>.v vd, (x10), x11 (RISC-V "V" Vector Extension 1.0, section 7.3).
  static function logic [31:0] strided_insn(bit store, bit vm, int unsigned eew, int unsigned vd);
    return {
      3'b000,
      1'b0,
      pip_isa_pkg::MOP_STRIDED,
      vm,
      5'd11,
      5'd10,
      host_isa::mem_width(eew),
      5'(vd),
      store ? pip_isa_pkg::OPC_STORE_FP : pip_isa_pkg::OPC_LOAD_FP
    };
  endfunction

  // vl<u|o>xei<eew>.v / vs<u|o>xei<eew>.v vd, (x10), vs2 (RISC-V "V" Vector Extension 1.0,
  // section 7.6): eew is the index element width in bytes.
  static function logic [31:0] indexed_insn(bit store, bit ordered, bit vm, int unsigned eew,
                                            int unsigned vd, int unsigned vs2);
    return {
      3'b000,
      1'b0,
      ordered ? pip_isa_pkg::MOP_IDX_ORD : pip_isa_pkg::MOP_IDX_UNORD,
      vm,
      5'(vs2),
      5'd10,
      host_isa::mem_width(eew),
      5'(vd),
      store ? pip_isa_pkg::OPC_STORE_FP : pip_isa_pkg::OPC_LOAD_FP
    };
  endfunction

  // Index values for n elements of eb bytes, index EEW ie (log2 bytes), whose addresses
  // base + zext(index) lie in [lo, lo + span): offsets o[i] from the start of the accessed
  // window by pattern kind, then index = K + o[i] with K drawn (neg: the index values have their
  // top bit set) and base = lo + r - K (mod 2^64). mis: one element gets a misaligned offset.
  static function void index_values(int unsigned n, int unsigned eb, int unsigned ie,
                                    longint unsigned lo, longint unsigned span, int unsigned kind,
                                    bit neg, bit mis, output longint unsigned base,
                                    output longint unsigned ix[$]);
    int unsigned bits = 8 << ie;
    longint unsigned maxidx = (ie == 3) ? '1 : ((64'd1 << bits) - 1);
    longint unsigned win = span - longint'(eb);
    longint unsigned o[$];
    longint unsigned omax = 0;
    longint unsigned r;
    longint unsigned k;
    longint unsigned e = longint'(eb);
    if (neg && ie < 3 && win > (maxidx >> 1) - e) win = (maxidx >> 1) - e;
    if (!neg && win > maxidx - e) win = maxidx - e;
    if (kind == 0 && win > 255) win = 255;
    for (int unsigned i = 0; i < n; i++) begin
      longint unsigned v;
      case (kind)
        0, 1: v = e * ({$urandom, $urandom} % (win / e + 1));
        2: begin
          // an element near a page boundary, on either side
          longint unsigned pgs = win / 4096;
          longint unsigned b = 4096 * ((pgs == 0) ? 0 : 1 + {$urandom, $urandom} % pgs);
          longint unsigned d = e * longint'(urange(0, 3));
          v = (urange(0, 1) != 0 && b >= d + e) ? b - d - e : b + d;
          if (v > win) v = win - win % e;
        end
        3: begin
          // duplicates: at most three distinct offsets
          if (i < 3) v = e * ({$urandom, $urandom} % (win / e + 1));
          else v = o[urange(0, 2)];
        end
        4: v = e * longint'(i);
        5: begin
          int unsigned j = n - 1 - i;
          v = e * longint'(j);
        end
        default: v = e * longint'(i);
      endcase
      if (kind >= 4 && v > win) v = win - win % e;
      o.push_back(v);
    end
    if (kind == 6) o.shuffle();
    if (mis && eb > 1 && n != 0) begin
      int unsigned j = urange(0, n - 1);
      o[j] = o[j] + longint'(urange(1, eb - 1));
      if (o[j] > win) o[j] = win - longint'(eb) + 1;
    end
    foreach (o[i]) if (o[i] > omax) omax = o[i];
    if (neg) begin
      // index values in the top half of the index range; for EEW 64 they look negative and
      // the addresses wrap modulo 2^64 back into the data region
      if (ie == 3) k = -longint'(64'd1 + ({$urandom, $urandom} % (64'd1 << 40)));
      else k = maxidx - omax - ({$urandom, $urandom} % ((maxidx >> 1) - omax + 1));
    end else begin
      longint unsigned room = maxidx - omax;
      if (ie == 3 && room > span) room = span;
      k = (urange(0, 1) != 0) ? 0 : ({$urandom, $urandom} % (room + 1));
    end
    r = e * ({$urandom, $urandom} % ((span - longint'(eb) - omax) / e + 1));
    base = lo + r - k;
    ix.delete();
    foreach (o[i]) ix.push_back((k + o[i]) & maxidx);
  endfunction

  // Indexed load or store at the current snapshot, preceded by the load of its index register.
  function host_item gen_indexed(bit store);
    longint unsigned lo = cfg.data_base;
    longint unsigned span = longint'(cfg.data_pages) * 4096;
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned ie = urange(0, 3);
      int unsigned eb = 1 << sew;
      int ixemul = emul_of(1 << ie);
      int unsigned gi;
      int unsigned g;
      int unsigned vd;
      int unsigned vs2;
      int unsigned n = vl;
      int unsigned kind = urange(0, 6);
      bit neg = chance(lc.p_ix_neg);
      bit mis = chance(lc.p_stride_unal);
      bit ordered = chance(50);
      bit vm;
      longint unsigned base;
      longint unsigned ix[$];
      longint unsigned tab;
      host_item it;
      host_item ld;
      if (!host_isa::emul_legal(ixemul)) continue;
      gi  = host_isa::group_regs(ixemul);
      g   = host_isa::group_regs(host_isa::lmul_l2(lmul));
      vm  = !chance(cfg.p_masked);
      vs2 = pick_reg(gi, 0);
      vd  = store ? pick_reg(g) : pick_reg(g, 0);
      if (chance(lc.p_vl0)) n = 0;
      index_values(n, eb, ie, lo, span, kind, neg, mis, base, ix);
      it = snap_item(
          $sformatf(
              "v%s%sxei%0d", store ? "s" : "l", ordered ? "o" : "u", 8 << ie
          ),
          indexed_insn(
              store, ordered, vm, 1 << ie, vd, vs2
          ),
          base,
          pick_vstart(
              n)
      );
      it.disp.vl = pip_pkg::pip_vl_t'(n);
      if (!legal_counted(it)) continue;
      tab = tab_next;
      ld = snap_item(
          $sformatf(
              "vle%0d", 8 << ie
          ),
          host_isa::mem(
              0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(1 << ie), vs2
          ),
          tab,
          0
      );
      ld.disp.vl = pip_pkg::pip_vl_t'(n);
      if (n != 0 && !legal(ld)) continue;
      if (n != 0) begin
        foreach (ix[i]) begin
          for (int unsigned b = 0; b < (1 << ie); b++) begin
            tab_pa.push_back(tab + (longint'(i) << ie) + longint'(b));
            tab_val.push_back(8'(ix[i] >> (8 * b)));
          end
        end
        tab_next = tab + (((longint'(n) << ie) + 63) & ~longint'(63));
        push(ld);
      end
      if (!store) note_dest(vd);
      n_ix_kind[kind]++;
      n_ix_eew[ie*4+int'(sew)]++;
      if (neg) n_ix_neg++;
      if (mis && eb > 1) n_ix_mis++;
      if (ordered) n_ix_ord++;
      if (store) n_ist++;
      else n_ild++;
      return it;
    end
    return null;
  endfunction

  // Legal under the built set; counts candidates that only the built set refuses.
  function bit legal_counted(host_item it);
    if (legal(it)) return 1;
    if (dec(pip_model_dpi_pkg::DEC_RVV_LEGAL) != 0) n_refused++;
    return 0;
  endfunction

  // A stride for elements of eew bytes, and its kind (statistics):
  // 0 zero, 1 +EEW, 2 -EEW, 3 small multiple, 4 larger than a page, 5 larger than a page
  // negative, 6 large multiple, 7 not a multiple of EEW.
  function longint pick_stride(int unsigned eew, output int unsigned kind);
    longint s;
    longint sg = chance(50) ? 1 : -1;
    if (eew > 1 && chance(lc.p_stride_unal)) begin
      kind = 7;
      return sg * (longint'(eew) * longint'(urange(0, 6)) + longint'(urange(1, eew - 1)));
    end
    case ($urandom % 10)
      0: begin
        kind = 0;
        s = 0;
      end
      1, 2: begin
        kind = 1;
        s = longint'(eew);
      end
      3: begin
        kind = 2;
        s = -longint'(eew);
      end
      4, 5: begin
        kind = 3;
        s = sg * longint'(eew) * longint'(urange(2, 9));
      end
      6: begin
        kind = 4;
        s = 4096 * longint'(urange(1, 2)) + longint'(eew) * longint'(urange(0, 3));
      end
      7: begin
        kind = 5;
        s = -(4096 + longint'(eew) * longint'(urange(0, 3)));
      end
      default: begin
        kind = 6;
        s = sg * longint'(eew) * longint'(urange(10, 300));
      end
    endcase
    return s;
  endfunction

  // Strided load or store at the current snapshot (vl possibly lowered, see the header).
  function host_item gen_strided(bit store);
    longint unsigned lo = cfg.data_base;
    longint unsigned span = longint'(cfg.data_pages) * 4096;
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned eew = 1 << urange(0, 3);
      int emul = emul_of(eew);
      int unsigned g;
      int unsigned vd;
      int unsigned kind;
      int unsigned n = vl;
      longint st;
      longint unsigned mag;
      longint unsigned reach;
      longint unsigned a;
      longint unsigned r;
      bit vm;
      host_item it;
      if (!host_isa::emul_legal(emul)) continue;
      g = host_isa::group_regs(emul);
      mem_regs(g, store, vm, vd);
      st  = pick_stride(eew, kind);
      mag = (st < 0) ? longint'(-st) : longint'(st);
      if (mag != 0 && n > 1 && mag * longint'(n) - mag + longint'(eew) > span) begin
        n = int'((span - longint'(eew)) / mag) + 1;
      end
      if (chance(lc.p_vl0)) n = 0;
      reach = (n > 1) ? mag * longint'(n) - mag : 0;
      r = {$urandom, $urandom};
      a = lo + r % (span - reach - longint'(eew) + 1);
      if (st < 0) a += reach;
      a = a - (a % longint'(eew));
      if (eew > 1 && chance(cfg.p_misalign)) a = a + 1;
      it = snap_item(
          store ? $sformatf(
              "vsse%0d", 8 * eew
          ) : $sformatf(
              "vlse%0d", 8 * eew
          ),
          strided_insn(
              store, vm, eew, vd
          ),
          a,
          pick_vstart(
              n)
      );
      it.disp.vl = pip_pkg::pip_vl_t'(n);
      it.disp.opb = st;
      if (legal_counted(it)) begin
        if (!store) note_dest(vd);
        n_stride_kind[kind]++;
        if (store) n_sst++;
        else n_sld++;
        return it;
      end
    end
    return null;
  endfunction

  // Fault-only-first unit-stride load at the current snapshot.
  function host_item gen_fof();
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned eew = 1 << urange(0, 3);
      int emul = emul_of(eew);
      int unsigned g;
      int unsigned vd;
      bit vm;
      host_item it;
      if (!host_isa::emul_legal(emul)) continue;
      g = host_isa::group_regs(emul);
      mem_regs(g, 0, vm, vd);
      it = snap_item(
          $sformatf(
              "vle%0dff", 8 * eew
          ),
          host_isa::mem(
              0, 0, vm, pip_isa_pkg::UMOP_FOF, 10, host_isa::mem_width(eew), vd
          ),
          pick_addr(
              vl * eew, eew
          ),
          pick_vstart(
              vl)
      );
      if (legal_counted(it)) begin
        note_dest(vd);
        n_fof++;
        return it;
      end
    end
    return null;
  endfunction

  // The whole program: preamble (every register from memory), the random body, postamble
  // (every register to the dump area) of host_rand_ctx.
  function void make();
    int unsigned total = cfg.w_load + cfg.w_store + cfg.w_mask_ldst + cfg.w_whole +
        cfg.w_scalar + lc.w_sld + lc.w_sst + lc.w_fof + lc.w_ild + lc.w_ist;
    int unsigned n_body = urange(cfg.n_insns * 3 / 4, cfg.n_insns);
    int unsigned n0;
    int unsigned misses = 0;
    items.delete();
    clear_counts();
    tab_pa.delete();
    tab_val.delete();
    tab_next = dump_base() + 4096;
    frm = '0;
    new_vtype();
    preamble();
    n0 = items.size();
    while (items.size() < n0 + n_body) begin
      int unsigned pick = $urandom % (total == 0 ? 1 : total);
      host_item it = null;
      if (chance(cfg.p_newvtype)) new_vtype();
      if (pick < cfg.w_load) it = unit.gen(0);
      else if ((pick -= cfg.w_load) < cfg.w_store) it = unit.gen(1);
      else if ((pick -= cfg.w_store) < cfg.w_mask_ldst) it = mask.gen(1'($urandom));
      else if ((pick -= cfg.w_mask_ldst) < cfg.w_whole) it = unit.gen_whole(1'($urandom));
      else if ((pick -= cfg.w_whole) < cfg.w_scalar) begin
        void'(add_scalar(1'($urandom)));
        continue;
      end else if ((pick -= cfg.w_scalar) < lc.w_sld) it = gen_strided(0);
      else if ((pick -= lc.w_sld) < lc.w_sst) it = gen_strided(1);
      else if ((pick -= lc.w_sst) < lc.w_fof || lc.w_ild + lc.w_ist == 0) it = gen_fof();
      else if ((pick -= lc.w_fof) < lc.w_ild) it = gen_indexed(0);
      else it = gen_indexed(1);
      if (it != null) begin
        push(it);
        misses = 0;
      end else if (++misses == 2000) begin
        stalled = 1;  // no candidate was legal for a long time (classes not built)
        break;
      end
    end
    postamble();
  endfunction
endclass : lsu_rand_seq
