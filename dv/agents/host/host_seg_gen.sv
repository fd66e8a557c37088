// host_seg_gen: segment loads and stores for host_rand_seq (RISC-V "V" Vector Extension 1.0,
// section 7.8; doc/units/lsu.rst, "Segment accesses"): unit-stride (vlseg/vsseg), strided
// (vlsseg/vssseg), indexed unordered and ordered (vluxseg/vloxseg/vsuxseg/vsoxseg) and
// fault-only-first (vlseg..ff) accesses with NF 2 .. 8 fields of EEW 8 .. 64, masked or not,
// random vstart, in the current snapshot of the sequence. Sub-weights sw_unit, sw_stride,
// sw_index and sw_fof of env_cfg share out w_seg; p_seg_store percent of the non-fof draws
// are stores. p_seg_edge percent are placed so that field f of segment k starts a page of the
// data region (with f > 0 the segment straddles the page boundary): on a faulting page the
// access traps at segment k (fault-only-first: trims vl to k when k > 0). With faulting pages
// and vl > vstart + 1, some of these placements aim at a fault: half of the fault-only-first
// ones put segment k > vstart at the start of env_cfg's fof_trim_page (a load fault above the
// data region that nothing else touches, so never repaired) and the segments [vstart, k) on
// the readable page below it, so that the load trims vl (n_fof_aim); three in four of the
// strided ones put segment k > vstart on a page of the data region with a fault of its
// direction (env_cfg's ld_flt_pages, st_flt_pages) and the segments [vstart, k) on pages
// without one, so that the access traps at k (n_stride_aim; a trap repairs its page, so such an
// access finds the fault only while no older access trapped there). Strided segments
// take dense, spaced, beat, page, negative, zero and overlapping strides (zero and overlapping
// ones for loads only); indexed segments get their index values written right before by VALU
// instructions (host_rand_ctx::idx_item), so every segment lies in the data region.
// p_seg_illegal percent of the draws break the segment legality rule of the decoder
// specification (NF x EMUL above 8, field groups past v31, an indexed load's field groups over
// its index group): the reference model's decoder must call them illegal, and they must trap.
// Legal draws are emitted only when the decoder's built set holds their class (the model
// decoder answers legal, not only legal before the built-class rule); the others are counted
// per kind in n_unbuilt_kind and nothing is emitted for them.
// The linter's usage analysis does not follow class members that are read or written through
// object handles: its unused/undriven warnings are waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class host_seg_gen;
  typedef enum int {
    SG_UNIT,
    SG_STRIDE,
    SG_IDX_UNORD,
    SG_IDX_ORD,
    SG_FOF
  } seg_kind_e;
  localparam int unsigned NKIND = 5;

  host_rand_ctx s;
  env_cfg cfg;
  // Counts of one program: emitted legal accesses per kind and direction (0 load, 1 store),
  // per NF (index nf - 2), placed at a page edge, emitted illegal ones, and legal draws that
  // were not emitted because the segment class is not built
  int unsigned n_kind[NKIND][2];
  int unsigned n_nf[7];
  int unsigned n_edge;
  int unsigned n_fof_aim;
  int unsigned n_stride_aim;
  int unsigned n_illegal;
  int unsigned n_unbuilt;
  int unsigned n_unbuilt_kind[NKIND];

  function new(host_rand_ctx seq, env_cfg c);
    s   = seq;
    cfg = c;
    clear();
  endfunction

  function void clear();
    foreach (n_kind[k, d]) n_kind[k][d] = 0;
    foreach (n_nf[i]) n_nf[i] = 0;
    n_edge = 0;
    n_fof_aim = 0;
    n_stride_aim = 0;
    n_illegal = 0;
    n_unbuilt = 0;
    foreach (n_unbuilt_kind[k]) n_unbuilt_kind[k] = 0;
  endfunction

  function int unsigned n_legal();
    int unsigned t = 0;
    foreach (n_kind[k, d]) t += n_kind[k][d];
    return t;
  endfunction

  static function string kind_name(int unsigned k, bit store);
    case (seg_kind_e'(k))
      SG_UNIT:      return store ? "vsseg" : "vlseg";
      SG_STRIDE:    return store ? "vssseg" : "vlsseg";
      SG_IDX_UNORD: return store ? "vsuxseg" : "vluxseg";
      SG_IDX_ORD:   return store ? "vsoxseg" : "vloxseg";
      default:      return "vlseg";  // fault-only-first: the name ends in ff
    endcase
  endfunction

  function seg_kind_e pick_kind();
    int unsigned t = cfg.sw_unit + cfg.sw_stride + cfg.sw_index + cfg.sw_fof;
    int unsigned p = $urandom % ((t == 0) ? 1 : t);
    if (p < cfg.sw_unit) return SG_UNIT;
    p -= cfg.sw_unit;
    if (p < cfg.sw_stride) return SG_STRIDE;
    p -= cfg.sw_stride;
    if (p < cfg.sw_index) return 1'($urandom) ? SG_IDX_ORD : SG_IDX_UNORD;
    return SG_FOF;
  endfunction

  // Decoder answers for item it: legal, and legal before the built-class rule.
  function void decode(host_item it, output bit legal, output bit rvv_legal);
    legal = s.legal(it);
    rvv_legal = s.dec(pip_model_dpi_pkg::DEC_RVV_LEGAL) != 0;
  endfunction

  // Encoding of a segment access: nf field = NF - 1, the mop of the kind, umop or vs2/rs2.
  static function logic [31:0] insn(seg_kind_e k, bit store, int unsigned nf, bit vm,
                                    int unsigned eew, int unsigned vd, int unsigned vs2);
    logic [31:0] i;
    case (k)
      SG_UNIT:
      i = host_isa::mem(store, nf - 1, vm, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(eew),
                        int'(vd));
      SG_FOF:
      i = host_isa::mem(0, nf - 1, vm, pip_isa_pkg::UMOP_FOF, 10, host_isa::mem_width(eew),
                        int'(vd));
      SG_STRIDE:
      i = host_isa::mem_mop(store, pip_isa_pkg::MOP_STRIDED, vm, 11, 10, host_isa::mem_width(eew),
                            int'(vd));
      SG_IDX_UNORD:
      i = host_isa::mem_mop(store, pip_isa_pkg::MOP_IDX_UNORD, vm, int'(vs2), 10,
                            host_isa::mem_width(eew), int'(vd));
      default:
      i = host_isa::mem_mop(store, pip_isa_pkg::MOP_IDX_ORD, vm, int'(vs2), 10,
                            host_isa::mem_width(eew), int'(vd));
    endcase
    i[31:29] = 3'(nf - 1);
    return i;
  endfunction

  // First register of NF field groups of g registers each, aligned to g, all at or below v31;
  // a store's source is a recent destination with p_dep percent.
  function int unsigned pick_vd(int unsigned nf, int unsigned g, bit store);
    int unsigned slots = (32 - nf * g) / g + 1;
    int unsigned r = g * ($urandom % slots);
    if (store && s.recent.size() != 0 && host_rand_ctx::chance(cfg.p_dep)) begin
      int unsigned d = s.recent[$urandom%s.recent.size()];
      d = d - (d % g);
      if (d + nf * g <= 32) r = d;
    end
    return r;
  endfunction

  // Base of a unit-stride or fault-only-first access of vl segments of sb bytes from vstart
  // vs: random in the data region (host_rand_ctx::pick_addr, with its page crossings and
  // misalignment), or with p_seg_edge percent so that field f of a segment k in [0, vl)
  // starts a page; for fault-only-first (fof) half of those aim at the kept load fault
  // (fof_fault).
  function logic [63:0] span_base(int unsigned vl, int unsigned vs, int unsigned sb,
                                  int unsigned eew, int unsigned nf, bit fof, output bit at_edge);
    at_edge = 0;
    if (vl != 0 && cfg.data_pages > 1 && host_rand_ctx::chance(cfg.p_seg_edge)) begin
      longint unsigned pg = cfg.data_base + 4096 * longint'(host_rand_ctx::urange(
          1, cfg.data_pages - 1
      ));
      int unsigned k = host_rand_ctx::urange(0, vl - 1);
      int unsigned f = host_rand_ctx::urange(0, nf - 1);
      at_edge = 1;
      if (fof && cfg.fof_trim_page != 0 && vs + 1 < vl && $urandom % 2 == 0) begin
        fof_fault(vl, vs, sb, eew, f, pg, k);
        n_fof_aim++;
      end
      return pg - longint'(k) * longint'(sb) - longint'(f) * longint'(eew);
    end
    return s.pick_addr(vl * sb, eew);
  endfunction

  // Page pg = fof_trim_page and a segment k in (vs, vl) whose field f starts pg while segment
  // vs starts on the readable page below it: the segments [vs, k) read only that page, so the
  // first fault of the load is at segment k or at the first active segment after it (all on
  // pg: vl segments are at most 8 vector registers of bytes), and a fault-only-first load
  // trims vl there.
  function void fof_fault(int unsigned vl, int unsigned vs, int unsigned sb, int unsigned eew,
                          int unsigned f, output longint unsigned pg, output int unsigned k);
    // (k - vs) * sb + f * eew bytes of the access lie below pg: at most the page below
    longint unsigned kmax = longint'(vs) + (4096 - longint'(f) * longint'(eew)) / longint'(sb);
    if (kmax > longint'(vl) - 1) kmax = longint'(vl) - 1;
    pg = cfg.fof_trim_page;
    k  = host_rand_ctx::urange(vs + 1, int'(kmax));
  endfunction

  // Stride of a strided segment access (segments of sb bytes, fields of eew bytes).
  function longint pick_stride(int unsigned sb, int unsigned eew, bit store);
    longint st;
    bit neg = 1'($urandom);
    case ($urandom % 8)
      0: st = longint'(sb);  // dense: the unit-stride layout
      1: st = longint'(sb) * longint'(host_rand_ctx::urange(2, 6));
      2: st = longint'(pip_pkg::DLEN_BYTES) * longint'(host_rand_ctx::urange(1, 3));
      3: st = 4096 + longint'(eew) * longint'(host_rand_ctx::urange(0, 4));
      4: st = store ? longint'(sb) : 0;  // loads: every segment at the same address
      5:
      st = store ? longint'(sb) * 2 :
          longint'(eew) * longint'(host_rand_ctx::urange(1, 7));  // overlap
      6:
      st = (eew > 1 && host_rand_ctx::chance(cfg.p_stride_mis)) ? longint'(sb) + 1 :
          longint'(sb) + 8;
      default: st = longint'(eew) * longint'(host_rand_ctx::urange(0, 1024 / eew));
    endcase
    if (store && st < longint'(sb)) st = longint'(sb);
    return neg ? -st : st;
  endfunction

  // Base of a strided access whose segments [0, vl) lie in the data region; the stride is
  // reduced (to a multiple of eew) when they would not fit. A page-edge placement may aim at a
  // fault (stride_fault).
  function logic [63:0] stride_base(int unsigned vl, int unsigned vs, int unsigned sb,
                                    int unsigned eew, bit store, inout longint st,
                                    output bit at_edge);
    longint unsigned lo = cfg.data_base;
    longint unsigned rsz = longint'(cfg.data_pages) * 4096;
    longint unsigned mag = (st < 0) ? longint'(-st) : longint'(st);
    longint unsigned span;
    longint unsigned a;
    at_edge = 0;
    if (vl > 1 && mag * (longint'(vl) - 1) + longint'(sb) > rsz) begin
      mag = (rsz - longint'(sb)) / (longint'(vl) - 1);
      mag = mag - (mag % longint'(eew));
      st  = (st < 0) ? -longint'(mag) : longint'(mag);
    end
    span = ((vl > 1) ? mag * (longint'(vl) - 1) : 0) + longint'(sb);
    a = lo + longint'(eew) * (64'({$urandom, $urandom}) % ((rsz - span) / longint'(eew) + 1));
    if (st < 0 && vl > 1) a = a + mag * (longint'(vl) - 1);
    if (vl != 0 && cfg.data_pages > 1 && host_rand_ctx::chance(cfg.p_seg_edge)) begin
      // Move the base so that field f of segment k starts at the next page boundary above
      // it, when the whole access still fits.
      int unsigned k = host_rand_ctx::urange(0, vl - 1);
      int unsigned f = host_rand_ctx::urange(0, (sb / eew) - 1);
      longint unsigned fa = a + longint'(k) * longint'(st) + longint'(f) * longint'(eew);
      longint unsigned shift = 4096 - (fa & 64'hFFF);
      longint unsigned top = ((st < 0) ? a : a + mag * ((vl > 1) ? longint'(vl) - 1 : 0)) +
          longint'(sb) + shift;
      int unsigned n_flt = store ? cfg.st_flt_pages.size() : cfg.ld_flt_pages.size();
      if ((fa & 64'hFFF) != 0 && top <= lo + rsz) begin
        a = a + shift;
        at_edge = 1;
      end
      if (vs + 1 < vl && n_flt != 0 && $urandom % 4 != 0) begin
        if (stride_fault(vl, vs, sb, eew, store, st, a)) begin
          at_edge = 1;
          n_stride_aim++;
        end
      end
    end
    if (eew > 1 && host_rand_ctx::chance(cfg.p_misalign)) a = a + 1;
    return a;
  endfunction

  // Whether the page of byte address x has a fault of the direction (store or load).
  function bit faults(longint unsigned x, bit store);
    if (store) begin
      foreach (cfg.st_flt_pages[i]) if (cfg.st_flt_pages[i] == (x & ~64'hFFF)) return 1;
    end else begin
      foreach (cfg.ld_flt_pages[i]) if (cfg.ld_flt_pages[i] == (x & ~64'hFFF)) return 1;
    end
    return 0;
  endfunction

  // Base a of a strided access (stride st, vl segments of sb bytes, from vstart vs) whose field
  // f of a segment k in (vs, vl) starts a page with a fault of its direction while the
  // segments [vs, k) touch no such page, and all segments lie in the data region: up to 8
  // draws of the page, k and f; false (a unchanged) when none fits.
  function bit stride_fault(int unsigned vl, int unsigned vs, int unsigned sb, int unsigned eew,
                            bit store, longint st, inout longint unsigned a);
    longint unsigned lo = cfg.data_base;
    longint unsigned hi = cfg.data_base + longint'(cfg.data_pages) * 4096;
    for (int t = 0; t < 8; t++) begin
      longint unsigned pg = store ? cfg.st_flt_pages[$urandom%cfg.st_flt_pages.size()] :
          cfg.ld_flt_pages[$urandom%cfg.ld_flt_pages.size()];
      int unsigned k = host_rand_ctx::urange(vs + 1, vl - 1);
      int unsigned f = host_rand_ctx::urange(0, (sb / eew) - 1);
      longint b = longint'(pg) - longint'(k) * st - longint'(f) * longint'(eew);
      longint last = b + (longint'(vl) - 1) * st;
      longint amin = (st < 0) ? last : b;
      longint amax = (st < 0) ? b : last;
      bit ok = 1;
      if (amin < longint'(lo) || amax + longint'(sb) > longint'(hi)) continue;
      for (int unsigned i = vs; i < k && ok; i++) begin
        longint unsigned x = longint'(b + longint'(i) * st);
        if (faults(x, store) || faults(x + longint'(sb) - 1, store)) ok = 0;
      end
      if (!ok) continue;
      a = 64'(b);
      return 1;
    end
    return 0;
  endfunction

  // One segment access (with its index preparation for indexed ones), or null.
  function host_item gen();
    bit want_bad = host_rand_ctx::chance(cfg.p_seg_illegal);
    for (int attempt = 0; attempt < 32; attempt++) begin
      seg_kind_e k = pick_kind();
      bit store = (k != SG_FOF) && host_rand_ctx::chance(cfg.p_seg_store);
      bit idx = (k == SG_IDX_UNORD || k == SG_IDX_ORD);
      int unsigned eew = idx ? (1 << s.sew) : (1 << host_rand_ctx::urange(0, 3));
      int unsigned ieew = 1 << host_rand_ctx::urange(0, 3);
      int emul = host_isa::lmul_l2(s.lmul) + (idx ? 0 : $clog2(eew) - int'(s.sew));
      int emul_i = host_isa::lmul_l2(s.lmul) + $clog2(ieew) - int'(s.sew);
      int unsigned g;
      int unsigned gi;
      int unsigned nf;
      int unsigned vd;
      int unsigned vs2 = 0;
      int unsigned sb;
      bit vm = !host_rand_ctx::chance(cfg.p_masked);
      bit at_edge = 0;
      bit ok;
      bit rvv_ok;
      longint st = 0;
      logic [63:0] base;
      host_item it;
      host_item prep[$];
      if (emul < -3 || emul > 3) continue;
      if (idx && (emul_i < -3 || emul_i > 3)) continue;
      g  = host_isa::group_regs(emul);
      gi = idx ? host_isa::group_regs(emul_i) : 1;
      if (!want_bad) begin
        if (2 * g > 8) continue;
        nf = host_rand_ctx::urange(2, 8 / g);
        vd = pick_vd(nf, g, store);
      end else begin
        case ($urandom % 3)
          0: begin  // NF x EMUL above 8
            if (g == 1) continue;
            nf = host_rand_ctx::urange(8 / g + 1, 8);
            vd = g * ($urandom % (32 / g));
          end
          1: begin  // field groups past v31
            nf = host_rand_ctx::urange(2, 8);
            if (nf * g <= 8 && nf * g > 1) vd = 32 - g * host_rand_ctx::urange(1, nf - 1);
            else vd = 32 - g;
          end
          default: begin  // an indexed load's field groups over its index group
            if (store || !idx) continue;
            if (2 * g > 8) continue;
            nf = host_rand_ctx::urange(2, 8 / g);
            vd = pick_vd(nf, g, 0);
          end
        endcase
      end
      if (idx) begin
        vs2 = gi * ($urandom % (32 / gi));
        if (want_bad && !store) vs2 = vd + g * host_rand_ctx::urange(0, nf - 1);
        vs2 = vs2 - (vs2 % gi);
      end
      sb = nf * eew;
      it = s.snap_item(
          idx ? $sformatf(
              "%s%0dei%0d", kind_name(k, store), nf, 8 * ieew
          ) : $sformatf(
              "%s%0de%0d%s", kind_name(k, store), nf, 8 * eew, (k == SG_FOF) ? "ff" : ""
          ),
          insn(
              k, store, nf, vm, idx ? ieew : eew, vd, vs2
          ),
          0,
          s.pick_vstart(
              s.vl)
      );
      decode(it, ok, rvv_ok);
      if (want_bad) begin
        if (rvv_ok) continue;
        it.name = {it.name, "-illegal"};
        it.disp.opa = cfg.data_base;
        n_illegal++;
        return it;
      end
      if (!rvv_ok) continue;
      if (!ok) begin
        n_unbuilt++;
        n_unbuilt_kind[k]++;
        return null;
      end
      case (k)
        SG_UNIT, SG_FOF: begin
          base = span_base(s.vl, int'(it.disp.vstart), sb, eew, nf, k == SG_FOF, at_edge);
        end
        SG_STRIDE: begin
          st = pick_stride(sb, eew, store);
          base = stride_base(s.vl, int'(it.disp.vstart), sb, eew, store, st, at_edge);
          it.disp.opb = st;
        end
        default: begin
          if (!index_prep(vs2, ieew, emul_i, sb, eew, base, prep)) continue;
          foreach (prep[i]) s.push(prep[i]);
          s.n_idx_prep++;
        end
      endcase
      it.disp.opa = base;
      if (!store) s.note_dest(vd);
      n_kind[k][store]++;
      n_nf[nf-2]++;
      if (at_edge) n_edge++;
      return it;
    end
    return null;
  endfunction

  // VALU instructions that write index values into group vs2 (index EEW ieew bytes, EMUL
  // 2^emul_i) so that base + index + sb stays in the data region, data EEW eew: random
  // offsets below a power-of-two range (duplicates when it is small), ascending offsets one
  // power of two at least sb apart (vid.v, vsll.vi), or one offset for every segment
  // (vmv.v.x). Returns the base; 0 when an item is not legal.
  function bit index_prep(int unsigned vs2, int unsigned ieew, int emul_i, int unsigned sb,
                          int unsigned eew, output logic [63:0] base, ref host_item prep[$]);
    longint unsigned rsz = longint'(cfg.data_pages) * 4096;
    longint unsigned imax = (ieew == 8) ? 64'hFFFF_FFFF_FFFF_FFFF : (64'd1 << (8 * ieew)) - 1;
    longint unsigned range = 64'd1 << host_rand_ctx::urange(3, 14);
    longint unsigned mask;
    longint unsigned top;
    int unsigned k = $urandom % 10;
    int unsigned sh = $clog2(sb);
    prep.delete();
    base = '0;
    if (range > rsz / 2) range = rsz / 2;
    mask = (range - 1) & ~(longint'(eew) - 1) & imax;
    if (k < 6) begin
      prep.push_back(s.idx_item(
                     "vand.vx", 6'b001001, pip_isa_pkg::F3_OPIVX, vs2, vs2, mask, ieew, emul_i));
      top = mask;
    end else if (k < 8) begin
      prep.push_back(s.idx_item(
                     "vid.v", 6'b010100, pip_isa_pkg::F3_OPMVV, 0, vs2, 0, ieew, emul_i, 5'b10001));
      prep.push_back(s.idx_item(
                     "vsll.vi", 6'b100101, pip_isa_pkg::F3_OPIVI, vs2, vs2, 0, ieew, emul_i, 5'(sh)
                     ));
      top = (longint'(s.vl) << sh) & imax;
      if (top > rsz / 2 || (longint'(s.vl) << sh) > imax + 1) return 0;
    end else begin
      prep.push_back(s.idx_item(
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
    end
    foreach (prep[i]) if (!s.legal(prep[i])) return 0;
    base = cfg.data_base + longint'(eew) * (64'({$urandom, $urandom}) %
                                           ((rsz - top - longint'(sb)) / longint'(eew) + 1));
    return 1;
  endfunction
endclass : host_seg_gen
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
