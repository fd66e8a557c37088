// lsu_eseg_seq: the random program of lsu_rand_seq with strided and indexed segment loads and
// stores (vlsseg/vssseg, vluxseg/vloxseg/vsuxseg/vsoxseg; RISC-V "V" Vector Extension 1.0,
// section 7.8; LSU specification, "Segment accesses") added with the weights w_ssld, w_ssst,
// w_sild and w_sist. The (NF, EEW) pair of each segment access steps round robin through NF 2
// .. 8 and EEW 8 .. 64 (SEW = EEW; LMUL drawn among those with NF x max(1, LMUL) <= 8), so
// every pair comes once per 28 accesses; vl 0, a tail or VLMAX, vstart and masks as
// host_rand_ctx draws them. Strides (n_stk): 0 zero (every segment at one address), 1 dense
// (NF * EEW, the unit-stride layout), 2 negative, 3 not a power of two, 4 DLEN/8 bytes plus a
// field (segments start at shifting beat offsets and cross beats), 5 above a page (positive and
// negative: a translation per segment), 6 overlapping (below NF * EEW), 7 not a multiple of EEW
// (p_stride_unal; misaligned segments unless the base compensates); with p_cross percent the
// base puts field f of a random segment k at a page boundary (the segment straddles two pages).
// Indexed segments get one index per segment from lsu_rand_seq::index_values (its patterns:
// small and large offsets, page boundaries, duplicates, ascending, descending, a permutation;
// zero-extended values with the top bit set; one misaligned segment with p_stride_unal), in a
// window that keeps every whole segment in the data region, loaded into the index register by
// the vle<index EEW>.v before it (planted table, as for indexed accesses); an indexed load's
// field groups never overlap its index group. Every segment lies in the data region.
class lsu_eseg_seq extends lsu_rand_seq;
  int unsigned w_ssld;  // strided segment loads
  int unsigned w_ssst;  // strided segment stores
  int unsigned w_sild;  // indexed segment loads
  int unsigned w_sist;  // indexed segment stores
  int unsigned combo;  // next (NF, EEW) pair: NF = 2 + (combo % 28) / 4, EEW = 1 << combo % 4
  int unsigned n_pair[28];  // generated per pair
  int unsigned n_ss[2];  // strided segment loads, stores
  int unsigned n_si[2];  // indexed segment loads, stores
  int unsigned n_si_ord;  // indexed segments, ordered
  int unsigned n_stk[8];  // strided segments per stride kind
  int unsigned n_six[7];  // indexed segments per index pattern
  int unsigned n_edge;  // bases that put a field at a page boundary
  int unsigned n_seg_refused;  // candidates the built set refuses

  function new(lsu_cfg c, int model_handle);
    super.new(c, model_handle);
  endfunction

  // Encoding of a strided or indexed segment access of nf fields; eew: data EEW (strided) or
  // index EEW (indexed), bytes.
  static function logic [31:0] seg_insn(bit store, bit idx, bit ordered, bit vm, int unsigned nf,
                                        int unsigned eew, int unsigned vd, int unsigned vs2);
    logic [31:0] i;
    if (idx) i = indexed_insn(store, ordered, vm, eew, vd, vs2);
    else i = strided_insn(store, vm, eew, vd);
    i[31:29] = 3'(nf - 1);
    return i;
  endfunction

  static function string seg_name(bit store, bit idx, bit ordered);
    if (!idx) return store ? "vssseg" : "vlsseg";
    if (store) return ordered ? "vsoxseg" : "vsuxseg";
    return ordered ? "vloxseg" : "vluxseg";
  endfunction

  // A vtype for the pair (nf, eew): SEW = EEW, LMUL with nf * max(1, LMUL) <= 8; vl as
  // new_vtype draws it. Returns 0 when no LMUL fits.
  function bit pair_vtype(int unsigned nf, int unsigned eew);
    int l2s[$];
    int l2;
    logic [2:0] s = 3'($clog2(eew));
    for (int k = -3; k <= 2; k++) begin
      if (nf * host_isa::group_regs(k) > 8) continue;
      if (!host_isa::vtype_ok(s, host_isa::lmul_enc(k))) continue;
      l2s.push_back(k);
    end
    if (l2s.size() == 0) return 0;
    l2   = l2s[$urandom%l2s.size()];
    sew  = s;
    lmul = host_isa::lmul_enc(l2);
    case ($urandom % 10)
      0: vl = 0;
      1, 2, 3: vl = urange(1, host_isa::vlmax(sew, lmul));
      default: vl = host_isa::vlmax(sew, lmul);
    endcase
    return 1;
  endfunction

  // First register of nf field groups of g registers, aligned to g, at or below v31; a store's
  // data is a recent destination with p_dep percent.
  function int unsigned seg_vd(int unsigned nf, int unsigned g, bit store);
    int unsigned r = g * ($urandom % ((32 - nf * g) / g + 1));
    if (store && recent.size() != 0 && chance(cfg.p_dep)) begin
      int unsigned d = recent[$urandom%recent.size()];
      d = d - (d % g);
      if (d + nf * g <= 32) r = d;
    end
    return r;
  endfunction

  // Stride of a strided segment access of segments of sb bytes, fields of eew bytes, and its
  // kind (see the header).
  function longint seg_stride(int unsigned sb, int unsigned eew, output int unsigned kind);
    longint sg = chance(50) ? 1 : -1;
    longint s;
    if (eew > 1 && chance(lc.p_stride_unal)) begin
      kind = 7;
      return sg * (longint'(sb) + longint'(urange(1, eew - 1)));
    end
    kind = $urandom % 7;
    case (kind)
      0: s = 0;
      1: s = longint'(sb);
      2: s = -longint'(sb) * longint'(urange(1, 3));
      3: begin
        s = longint'(sb) + longint'(eew) * longint'(urange(1, 5));
        while ((s & (s - 1)) == 0) s += longint'(eew);
        s = sg * s;
      end
      4: s = longint'(pip_pkg::DLEN_BYTES) * longint'(urange(1, 2)) + longint'(eew);
      5: s = sg * (4096 + longint'(eew) * longint'(urange(0, 3)));
      default: s = longint'(eew) * longint'(urange(1, nf_of(sb, eew) - 1));
    endcase
    return s;
  endfunction

  static function int unsigned nf_of(int unsigned sb, int unsigned eew);
    return sb / eew;
  endfunction

  // Base of a strided segment access of n segments of sb bytes at stride st inside the data
  // region (st is lowered to fit); with p_cross percent field f of segment k starts a page.
  function bit seg_base(int unsigned n, int unsigned sb, int unsigned eew, inout longint st,
                        output longint unsigned base);
    longint unsigned lo = cfg.data_base;
    longint unsigned span = longint'(cfg.data_pages) * 4096;
    longint unsigned mag = (st < 0) ? longint'(-st) : longint'(st);
    longint unsigned reach;
    if (n > 1 && mag * (longint'(n) - 1) + longint'(sb) > span) begin
      mag = (span - longint'(sb)) / (longint'(n) - 1);
      mag = mag - (mag % longint'(eew));
      st  = (st < 0) ? -longint'(mag) : longint'(mag);
    end
    reach = (n > 1) ? mag * (longint'(n) - 1) : 0;
    base = lo + longint'(eew) * ({$urandom, $urandom} % ((span - reach - longint'(sb)) /
                                                          longint'(eew) + 1));
    if (st < 0) base += reach;
    if (n != 0 && cfg.data_pages > 1 && chance(cfg.p_cross)) begin
      int unsigned k = urange(0, n - 1);
      int unsigned f = urange(0, sb / eew - 1);
      longint unsigned pg = lo + 4096 * longint'(urange(1, cfg.data_pages - 1));
      longint unsigned b = pg - longint'(k) * longint'(st) - longint'(f) * longint'(eew);
      longint unsigned first = (st < 0) ? b - reach : b;
      if (first >= lo && first + reach + longint'(sb) <= lo + span) begin
        base = b;
        n_edge++;
      end
    end
    if (eew > 1 && chance(cfg.p_misalign)) base = base + 1;
    return 1;
  endfunction

  // One strided (idx = 0) or indexed segment access at the next (NF, EEW) pair, or null.
  function host_item gen_seg(bit store, bit idx);
    longint unsigned lo = cfg.data_base;
    longint unsigned span = longint'(cfg.data_pages) * 4096;
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned ci = combo % 28;
      int unsigned nf = 2 + ci / 4;
      int unsigned eew = 1 << (ci % 4);
      int unsigned sb = nf * eew;
      int unsigned g;
      int unsigned gi = 1;
      int unsigned vd;
      int unsigned vs2 = 0;
      int unsigned ie = urange(0, 3);
      int unsigned kind = 0;
      int ixemul = 0;
      bit vm = !chance(cfg.p_masked);
      bit ordered = chance(50);
      bit neg = chance(lc.p_ix_neg);
      bit mis = chance(lc.p_stride_unal);
      longint st = 0;
      longint unsigned base;
      longint unsigned ix[$];
      host_item it;
      host_item ld = null;
      if (!pair_vtype(nf, eew)) begin
        combo++;
        continue;
      end
      g  = host_isa::group_regs(host_isa::lmul_l2(lmul));
      vd = seg_vd(nf, g, store);
      if (idx) begin
        ixemul = host_isa::lmul_l2(lmul) + int'(ie) - int'(sew);
        if (ixemul < -3 || ixemul > 3) continue;
        gi  = host_isa::group_regs(ixemul);
        vs2 = gi * ($urandom % (32 / gi));
        if (!store && vs2 < vd + nf * g && vd < vs2 + gi) continue;  // rule 8: no overlap
        kind = urange(0, 6);
        index_values(vl, eew, ie, lo, span - longint'(sb) + longint'(eew), kind, neg, mis, base,
                     ix);
      end else begin
        st = seg_stride(sb, eew, kind);
        void'(seg_base(vl, sb, eew, st, base));
      end
      it = snap_item(
          $sformatf(
              "%s%0d%s%0d",
              seg_name(
                  store, idx, ordered
              ),
              nf,
              idx ? "ei" : "e",
              8 * (idx ? (1 << ie) : eew)
          ),
          seg_insn(
              store, idx, ordered, vm, nf, idx ? (1 << ie) : eew, vd, vs2
          ),
          base,
          pick_vstart(
              vl)
      );
      it.disp.opb = st;
      if (!legal(it)) begin
        if (dec(pip_model_dpi_pkg::DEC_RVV_LEGAL) != 0) begin
          n_seg_refused++;
          n_refused++;
          combo++;
          return null;
        end
        continue;
      end
      if (idx && vl != 0) begin
        longint unsigned tab = tab_next;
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
        if (!legal(ld)) continue;
        foreach (ix[i]) begin
          for (int unsigned b = 0; b < (1 << ie); b++) begin
            tab_pa.push_back(tab + (longint'(i) << ie) + longint'(b));
            tab_val.push_back(8'(ix[i] >> (8 * b)));
          end
        end
        tab_next = tab + (((longint'(vl) << ie) + 63) & ~longint'(63));
        push(ld);
      end
      if (!store) note_dest(vd);
      n_pair[ci]++;
      combo++;
      if (idx) begin
        n_si[store]++;
        n_six[kind]++;
        if (ordered) n_si_ord++;
      end else begin
        n_ss[store]++;
        n_stk[kind]++;
      end
      return it;
    end
    return null;
  endfunction

  // The whole program: lsu_rand_seq's draws and the segment accesses.
  function void make_seg();
    int unsigned wseg = w_ssld + w_ssst + w_sild + w_sist;
    int unsigned total = cfg.w_load + cfg.w_store + cfg.w_mask_ldst + cfg.w_whole + lc.w_sld +
        lc.w_sst + lc.w_fof + lc.w_ild + lc.w_ist + wseg;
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
      else if ((pick -= cfg.w_whole) < lc.w_sld) it = gen_strided(0);
      else if ((pick -= lc.w_sld) < lc.w_sst) it = gen_strided(1);
      else if ((pick -= lc.w_sst) < lc.w_fof) it = gen_fof();
      else if ((pick -= lc.w_fof) < lc.w_ild) it = gen_indexed(0);
      else if ((pick -= lc.w_ild) < lc.w_ist) it = gen_indexed(1);
      else if ((pick -= lc.w_ist) < w_ssld) it = gen_seg(0, 0);
      else if ((pick -= w_ssld) < w_ssst) it = gen_seg(1, 0);
      else if ((pick -= w_ssst) < w_sild) it = gen_seg(0, 1);
      else it = gen_seg(1, 1);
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
endclass : lsu_eseg_seq
