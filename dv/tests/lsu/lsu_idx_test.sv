// lsu_idx_test: directed indexed loads and stores (RISC-V "V" Vector Extension 1.0, section
// 7.6; doc/units/lsu.rst, "Index reader", "Indexed accesses: operands and hazards"), through
// every check of the bench. Each access is preceded by the load (vle<index EEW>.v) of its index
// register v24.. from a table planted outside the data region, so an older writer of the index
// is in flight when the access is dispatched; some accesses use an index written long before.
// +test=idirect: every index EEW (8..64) with every data EEW (SEW 8..64, LMUL 1): an unordered
// unmasked load, an ordered masked store, an ordered masked load with vstart and vma, an
// unordered store with duplicate indices and vstart 1 (index patterns from lsu_rand_seq, some
// with the top bit of the index set), vl = 0; then misaligned elements (precise trap at that
// element, the host drops the access), elements running into a faulting page at element 5
// (partial, repaired, restarted), a masked load whose only element on a faulting page is
// inactive (no trap), device pages (masked and unmasked loads, a store, equal indices),
// SLVERR/DECERR element transfers, a 64-bit index that wraps below the base, and a load whose
// destination overlaps its index group.
// +test=idup: the requirements' corner case: indexed stores whose elements write a few
// addresses on two pages many times, interleaved (write responses of the two pages' AWIDs
// return out of order), then indexed and unit-stride loads of them; the memory image must
// hold the last element in element order.
// +test=ilate: index registers written by an older load whose data arrives late (memory
// latency 150..200, slow writeback), a unit-stride load overwriting an index register between
// two indexed accesses (WAW/WAR around the index), and an indexed store followed by a load
// into its index group.
// +test=scoal, ssparse, icoal, ichain: coalesced element accesses (architecture "Vector LSU":
// the elements of one aligned beat in one transfer, consecutive beats of a page in one burst,
// index operands chained on their writer), with lsu_axi's transfer-shape checks and
// lsu_coal_chk's rate checks (beats and transfers per access, chaining latency); scoal checks
// the rate of the LSU specification's dense stride class, ssparse (the same program) that of
// every other stride, icoal that of indexed accesses. scoal: strided loads and stores per EEW
// 8..64 at strides EEW, 2 EEW, 3 EEW, 4 EEW and DLEN/16 (several elements per beat), DLEN/8,
// -EEW and -2 EEW, 0, and DLEN/8 + EEW, 2 DLEN/8 and 3 DLEN/8 (one element per beat), from
// bases in the middle of a beat and across a page boundary; masked (even elements, element
// 1 of 8 inactive), vstart in the middle, tail agnostic; a load and a store into a faulting
// page at element k (partial, repaired, restarted); device pages (element by element after
// commit); SLVERR/DECERR beats. icoal: indexed accesses with ascending, descending, shuffled
// and duplicate indices inside a few beats of one page, across a page boundary, masked, with
// vstart, a fault at element k, a device page. ichain: indexed accesses dispatched right behind
// the load of their index register, whose data comes late (memory latency 150..200) and in two
// bursts; the first index read must follow the index word's write within ix_chain_max cycles.
// Data region pages: 0 register contents, 1 mask patterns, 2 plain, 3..8 targets, 9 device,
// 10 register dump, 11 error beats, 12..13 plain, 14 persistent fault, 15 plain, 16..31
// faulting pages that the host repairs after their trap; index tables from page 40.
class lsu_idx_test extends lsu_dir_test;
  localparam int unsigned P_T0 = 3;
  localparam int unsigned P_NT = 6;
  localparam int unsigned P_DEV = 9;
  localparam int unsigned P_DUMP = 10;
  localparam int unsigned P_ERR = 11;
  localparam int unsigned P_NOFIX = 14;
  localparam int unsigned P_TAB = 40;
  localparam int unsigned VIX = 24;  // index register group (up to 8 registers)
  longint unsigned tab_next;

  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  static function bit handles(string name);
    return name inside {"idirect", "idup", "ilate", "scoal", "ssparse", "icoal", "ichain"};
  endfunction

  virtual function void scenario(string name);
    if (!handles(name)) tb_log::finish($sformatf("unknown +test=%s", name));
    dir_defaults(32, 5);
    if (name == "ichain") begin
      // The index writer's data comes late; the hazard ports, VRF grants and the writeback
      // answer at once, so the latency measured is the LSU's.
      cfg.lat_min = 150;
      cfg.lat_max = 200;
      cfg.hz_hold_pct = 0;
      cfg.rgnt_pct = 100;
      cfg.wb_pop_pct = 100;
      cfg.credit_dly_max = 0;
      cfg.p_filler = 0;
    end
    if (name == "ilate") begin
      cfg.lat_min    = 150;
      cfg.lat_max    = 200;
      cfg.wb_pop_pct = 30;
      cfg.rgnt_pct   = 50;
    end
  endfunction

  // A table of index values of ie (log2 bytes) planted at page P_TAB on; its address.
  function longint unsigned ix_table(int unsigned ie, longint unsigned ix[$]);
    longint unsigned t = tab_next;
    foreach (ix[i]) begin
      for (int unsigned b = 0; b < (1 << ie); b++) begin
        env.fixed_byte_pa.push_back(t + (longint'(i) << ie) + longint'(b));
        env.fixed_byte_val.push_back(8'(ix[i] >> (8 * b)));
      end
    end
    tab_next = t + (((longint'(ix.size()) << ie) + 63) & ~longint'(63));
    return t;
  endfunction

  // Index values that put element i at target[i] from base (they must fit the index EEW).
  static function void ix_of(longint unsigned base, int unsigned ie, longint unsigned target[$],
                             output longint unsigned ix[$]);
    longint unsigned m = (ie == 3) ? '1 : ((64'd1 << (8 << ie)) - 1);
    ix.delete();
    foreach (target[i]) begin
      longint unsigned d = target[i] - base;
      if ((d & ~m) != 0)
        tb_log::error($sformatf("bench: target %h too far from %h", target[i], base));
      ix.push_back(d & m);
    end
  endfunction

  // The load of index register vs2 (vle<8 << ie>.v at SEW = 8 << sew, LMUL 2^l, vl) from a
  // table.
  function void set_index(host_seq s, int unsigned ie, int unsigned sew, int unsigned vs2,
                          longint unsigned ix[$], int unsigned vl, int l = 0);
    longint unsigned t = ix_table(ie, ix);
    void'(s.add_vec(
        $sformatf(
            "vle%0d", 8 << ie
        ),
        host_isa::mem(
            0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(1 << ie), vs2
        ),
        t,
        3'(sew),
        3'(l),
        vl
    ));
  endfunction

  // An indexed access at SEW = 8 << sew, LMUL 2^l with index register vs2.
  function void ixa(host_seq s, bit store, bit ordered, int unsigned ie, int unsigned sew, bit vm,
                    int unsigned vd, int unsigned vs2, longint unsigned base, int unsigned vl,
                    int unsigned vstart = 0, bit vma = 0, bit vta = 0, int l = 0);
    void'(s.add_vec(
        $sformatf(
            "v%s%sxei%0d", store ? "s" : "l", ordered ? "o" : "u", 8 << ie
        ),
        lsu_rand_seq::indexed_insn(
            store, ordered, vm, 1 << ie, vd, vs2
        ),
        base,
        3'(sew),
        3'(l),
        vl,
        vstart,
        vma,
        vta
    ));
  endfunction

  // The largest LMUL (at most 4) whose index EMUL is at most 8, log2.
  static function int lmul_for(int unsigned ie, int unsigned sew);
    int l = 3 - int'(ie) + int'(sew);
    return (l > 2) ? 2 : l;
  endfunction

  // Index load and access with random index values of pattern kind over the target pages.
  function void ixr(host_seq s, bit store, bit ordered, int unsigned ie, int unsigned sew, bit vm,
                    int unsigned vd, int unsigned kind, bit neg, int unsigned vl,
                    int unsigned vstart = 0, bit vma = 0, bit vta = 0);
    longint unsigned base;
    longint unsigned ix[$];
    lsu_rand_seq::index_values(vl, 1 << sew, ie, pg(P_T0), 4096 * P_NT, kind, neg, 0, base, ix);
    set_index(s, ie, sew, VIX, ix, vl);
    ixa(s, store, ordered, ie, sew, vm, vd, VIX, base, vl, vstart, vma, vta);
  endfunction

  // Index load and access with element i at target[i] (LMUL from lmul_for).
  function void ixt(host_seq s, bit store, bit ordered, int unsigned ie, int unsigned sew, bit vm,
                    int unsigned vd, longint unsigned base, longint unsigned target[$],
                    int unsigned vstart = 0);
    longint unsigned ix[$];
    int l = lmul_for(ie, sew);
    if (target.size() > host_isa::vlmax(3'(sew), 3'(l))) begin
      tb_log::error($sformatf("bench: %0d elements exceed VLMAX", target.size()));
    end
    ix_of(base, ie, target, ix);
    set_index(s, ie, sew, VIX, ix, target.size(), l);
    ixa(s, store, ordered, ie, sew, vm, vd, VIX, base, target.size(), vstart, 0, 0, l);
  endfunction

  // +test=idirect
  function void make_direct(host_seq s);
    for (int unsigned ie = 0; ie < 4; ie++) begin
      for (int unsigned sew = 0; sew < 4; sew++) begin
        int unsigned vlmax = pip_cfg_pkg::VLEN / (8 << sew);
        int unsigned kind = (ie * 4 + sew) % 7;
        bit neg = ((ie + sew) % 3) == 0;
        ixr(s, 0, 0, ie, sew, 1, 8, kind, neg, vlmax);
        set_v0(s, 0);
        ixr(s, 1, 1, ie, sew, 0, 16, (kind + 3) % 7, !neg, vlmax);
        set_v0(s, 1);
        ixr(s, 0, 1, ie, sew, 0, 8, (kind + 5) % 7, neg, vlmax, vlmax / 3, 1, 1);
        ixr(s, 1, 0, ie, sew, 1, 16, 3, 0, vlmax, 1);
        if (sew == ie) begin
          ixr(s, 0, 0, ie, sew, 1, 8, 1, 0, 0);  // vl = 0
          ixr(s, 1, 1, ie, sew, 1, 16, 1, 0, 0);
        end
      end
    end
    // Specials at index EEW 8..64 with data EEW 16 and 32 (index EEW 8 reaches 255 bytes)
    for (int unsigned ie = 0; ie < 4; ie++) begin
      for (int unsigned sew = 1; sew < 3; sew++) begin
        longint unsigned e = longint'(1 << sew);
        longint unsigned t[$];
        longint unsigned b;
        longint unsigned f;
        // Misaligned element 3: precise trap at element 3 (load, then store with vstart 1)
        b = pg(4) + 64;
        t.delete();
        for (int unsigned i = 0; i < 8; i++) t.push_back(b + 3 * e * i + ((i == 3) ? 1 : 0));
        ixt(s, 0, 1, ie, sew, 1, 8, b, t);
        ixt(s, 1, 0, ie, sew, 1, 16, b, t, 1);
        // Element 5 on a faulting page (the first five below it): partial, repaired, restarted
        f = fix_page();
        b = f - 5 * e;
        t.delete();
        for (int unsigned i = 0; i < 9; i++) t.push_back(b + e * i);
        ixt(s, 0, 0, ie, sew, 1, 8, b - ((ie == 0) ? 0 : 64), t);
        f = fix_page();
        b = f - 5 * e;
        t.delete();
        for (int unsigned i = 0; i < 9; i++) t.push_back(b + e * i);
        ixt(s, 1, 1, ie, sew, 1, 16, b, t);
        // Masked: element 1 (inactive with mask 2) on the persistent faulting page: no trap
        if (ie > 0) begin
          set_v0(s, 2);
          b = pg(P_NOFIX - 1) + 128;
          t.delete();
          for (int unsigned i = 0; i < 4; i++) t.push_back((i == 1) ? pg(P_NOFIX) + 64 : b + e * i);
          ixt(s, 0, 0, ie, sew, 0, 8, b, t);
        end
        // Device page: masked load, unmasked load with vstart 2, store, equal indices
        b = pg(P_DEV) + 256;
        t.delete();
        for (int unsigned i = 0; i < 12; i++) t.push_back(b + e * ((7 * i) % 12));
        set_v0(s, 1);
        ixt(s, 0, 0, ie, sew, 0, 8, b, t);
        ixt(s, 0, 1, ie, sew, 1, 8, b, t, 2);
        ixt(s, 1, 0, ie, sew, 1, 16, b, t);
        t.delete();
        for (int unsigned i = 0; i < 6; i++) begin
          longint unsigned odd = longint'(i) & 1;
          t.push_back(b + e * odd);
        end
        ixt(s, 0, 1, ie, sew, 1, 8, b, t);
        // SLVERR/DECERR beats (page P_ERR beats 2 and 5)
        b = pg(P_ERR) + db;
        t.delete();
        for (int unsigned i = 0; i < 8; i++) t.push_back(b + (db / 2) * longint'(i));
        ixt(s, 0, 0, ie, sew, 1, 8, b, t);
        ixt(s, 1, 1, ie, sew, 1, 16, b, t);
      end
    end
    // A 64-bit index that wraps: base above the targets, index values near 2^64
    begin
      longint unsigned t[$];
      longint unsigned b = pg(20) + 4096 * 64;
      for (int unsigned i = 0; i < 8; i++) begin
        longint unsigned j = 7 - longint'(i);
        t.push_back(pg(5) + 8 * j);
      end
      ixt(s, 0, 0, 3, 3, 1, 8, b, t);
      ixt(s, 1, 1, 3, 3, 1, 16, b, t);
    end
    // Destination overlapping the lowest register of its index group (SEW 8, index EEW 64)
    begin
      longint unsigned base;
      longint unsigned ix[$];
      int unsigned vl = pip_cfg_pkg::VLEN / 8;
      lsu_rand_seq::index_values(vl, 1, 3, pg(P_T0), 4096 * P_NT, 6, 0, 0, base, ix);
      set_index(s, 3, 0, VIX, ix, vl);
      ixa(s, 0, 0, 3, 0, 1, VIX, VIX, base, vl);
    end
  endfunction

  // +test=idup
  function void make_dup(host_seq s);
    for (int unsigned k = 0; k < 16; k++) begin
      int unsigned ie = k % 4;
      int unsigned sew = (k / 4) % 4;
      longint unsigned e = longint'(1 << sew);
      int unsigned vl = pip_cfg_pkg::VLEN / (8 << sew);
      longint unsigned a0 = pg(4) + 64 * longint'(k);
      longint unsigned a1 = a0 + ((ie == 0) ? 128 : 4096);
      longint unsigned t[$];
      for (int unsigned i = 0; i < vl; i++) begin
        case ($urandom % 4)
          0: t.push_back(a0);
          1: t.push_back(a0 + e);
          2: t.push_back(a1);
          default: t.push_back(a1 + 2 * e);
        endcase
      end
      ixt(s, 1, k[0], ie, sew, 1, 16, a0, t);
      // read back through the same indices, and one vle of the addresses
      ixt(s, 0, 1, ie, sew, 1, 8, a0, t);
      void'(s.add_vec(
          "vle8",
          host_isa::mem(
              0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E8, 12
          ),
          a0,
          3'd0,
          pip_isa_pkg::LMUL_1,
          16
      ));
    end
  endfunction

  // +test=ilate
  function void make_late(host_seq s);
    for (int unsigned k = 0; k < 12; k++) begin
      int unsigned ie = k % 4;
      int unsigned sew = (k + k / 4) % 4;
      int unsigned vl = pip_cfg_pkg::VLEN / (8 << sew);
      longint unsigned base;
      longint unsigned ix[$];
      lsu_rand_seq::index_values(vl, 1 << sew, ie, pg(P_T0), 4096 * P_NT, k % 7, k % 3 == 0, 0,
                                 base, ix);
      set_index(s, ie, sew, VIX, ix, vl);
      ixa(s, k[0], 0, ie, sew, 1, 8 + 8 * (k % 2), VIX, base, vl);
      // the same index again, then the index register overwritten by a younger load (WAR on
      // the index group while the access reads it after issue), and the access once more
      ixa(s, 0, 1, ie, sew, 1, 12, VIX, base, vl);
      void'(s.add_vec(
          "vl8re64",
          host_isa::mem(
              0, 7, 1, pip_isa_pkg::UMOP_WHOLE, 10, pip_isa_pkg::MW_E64, VIX
          ),
          pg(
              2
          ),
          3'd0,
          pip_isa_pkg::LMUL_1,
          0
      ));
    end
  endfunction

  // +test=scoal
  function void make_scoal(host_seq s);
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned eew = 1 << k;
      longint e = longint'(eew);
      longint sd = longint'(db);
      int unsigned vlmax = 4 * pip_cfg_pkg::VLEN / (8 * eew);
      longint strides[$] = '{e, 2 * e, 3 * e, 4 * e, sd, -e, -2 * e, 0, sd + e, 2 * sd, 3 * sd};
      longint unsigned f;
      if (sd / 2 > 3 * e) strides.push_back(sd / 2);
      if (vlmax > 64) vlmax = 64;  // at most 64 elements per access (run time)
      foreach (strides[i]) begin
        longint st = strides[i];
        // every access starts at its own address (a beat's middle)
        int unsigned i2 = i / 2;
        int unsigned i4 = i / 4;
        longint unsigned b = pg(2 + i % 2) + 1024 + 128 * longint'(i2) + longint'(db) / 2 + e;
        sx(s, 1, eew, 1, 8, b, st, vlmax);
        sx(s, 0, eew, 1, 16, b, st, vlmax);  // reads back what the store wrote
        sx(s, 0, eew, 1, 24, pg(4 + i % 4) + 512 + 256 * longint'(i4) + e, st, vlmax);
      end
      // Across a page boundary: the bursts end at the page
      sx(s, 0, eew, 1, 8, pg(5) - 5 * longint'(db) - e, e, vlmax);
      sx(s, 1, eew, 1, 16, pg(6) - 3 * longint'(db) - 2 * e, 2 * e, vlmax);
      // Masked, vstart, tail agnostic
      set_v0(s, 0);
      sx(s, 0, eew, 0, 8, pg(7) + 64, e, vlmax, 0, 1);
      sx(s, 1, eew, 0, 16, pg(7) + 1024 + e, 2 * e, vlmax);
      set_v0(s, 2);
      sx(s, 1, eew, 0, 24, pg(8) + 256, -e, vlmax, 3);
      sx(s, 0, eew, 0, 8, pg(8) + 256, -e, vlmax, 0, 0, 0);
      sx(s, 0, eew, 1, 16, pg(3) + 8, e, vlmax, vlmax / 2, 0, 1);
      // Into a faulting page at element k (k = 5 + eew), repaired and restarted
      f = fix_page();
      sx(s, 0, eew, 1, 24, f - (longint'(eew) + 5) * e, e, vlmax);
      f = fix_page();
      sx(s, 1, eew, 1, 8, f - (longint'(eew) + 5) * 2 * e, 2 * e, vlmax, 1);
      // Device page: element by element after commit
      set_v0(s, 1);
      sx(s, 0, eew, 0, 16, pg(P_DEV) + 64, e, 16, 0, 1);
      sx(s, 0, eew, 1, 24, pg(P_DEV) + 512, 2 * e, 16, 2);
      sx(s, 1, eew, 1, 8, pg(P_DEV) + 1024, e, 16);
      // SLVERR/DECERR beats
      sx(s, 0, eew, 1, 16, pg(P_ERR) + db - 2 * e, e, int'(5 * db / e));
      sx(s, 1, eew, 1, 24, pg(P_ERR) + 4 * db + e, e, int'(2 * db / e));
    end
  endfunction

  // +test=icoal: element i at target[i]; index EEW ie, SEW sew.
  function void make_icoal(host_seq s);
    for (int unsigned ie = 0; ie < 4; ie++) begin
      for (int unsigned sew = 0; sew < 4; sew++) begin
        longint unsigned e = longint'(1 << sew);
        int unsigned vl = host_isa::vlmax(3'(sew), 3'(lmul_for(ie, sew)));
        longint unsigned b = pg(4) + 256 * (4 * longint'(ie) + longint'(sew));
        longint unsigned t[$];
        if (vl > 32) vl = 32;
        // ascending in element steps, then descending
        t.delete();
        for (int unsigned i = 0; i < vl; i++) t.push_back(b + e * i);
        ixt(s, 1, 0, ie, sew, 1, 16, b, t);
        ixt(s, 0, 1, ie, sew, 1, 8, b, t);
        t.delete();
        for (int unsigned i = 0; i < vl; i++) t.push_back(b + e * (longint'(vl) - 1 - longint'(i)));
        ixt(s, 0, 0, ie, sew, 1, 8, b, t);
        // shuffled inside a few beats, masked, vstart 1
        t.delete();
        for (int unsigned i = 0; i < vl; i++) begin
          int unsigned j = (5 * i + 3) % vl;
          t.push_back(b + e * longint'(j));
        end
        set_v0(s, 0);
        ixt(s, 1, 1, ie, sew, 0, 16, b, t, 1);
        ixt(s, 0, 0, ie, sew, 0, 8, b, t);
        // duplicates and a page boundary
        t.delete();
        for (int unsigned i = 0; i < vl; i++)
        t.push_back(pg(6) - 2 * db + e * ((longint'(i) / 2) % (4 * db / e)));
        ixt(s, 0, 1, ie, sew, 1, 8, pg(6) - 2 * db, t);
        ixt(s, 1, 0, ie, sew, 1, 16, pg(6) - 2 * db, t);
        if (ie > 0 && sew == ie) begin
          longint unsigned f = fix_page();
          // element 4 on a faulting page
          t.delete();
          for (int unsigned i = 0; i < 8; i++) t.push_back(f - 4 * e + e * i);
          ixt(s, 0, 0, ie, sew, 1, 8, f - 64, t);
          // device page
          t.delete();
          for (int unsigned i = 0; i < 8; i++) t.push_back(pg(P_DEV) + 128 + e * ((3 * i) % 8));
          ixt(s, 0, 1, ie, sew, 1, 8, pg(P_DEV) + 128, t);
          ixt(s, 1, 0, ie, sew, 1, 16, pg(P_DEV) + 128, t);
        end
      end
    end
  endfunction

  // +test=ichain: the index load from a page-crossing table (two bursts), the access right
  // behind it.
  function void make_ichain(host_seq s);
    for (int unsigned k = 0; k < 16; k++) begin
      int unsigned ie = k % 4;
      int unsigned sew = (k / 4) % 4;
      int unsigned vl = pip_cfg_pkg::VLEN / (8 << sew);
      longint unsigned base;
      longint unsigned ix[$];
      longint unsigned t;
      lsu_rand_seq::index_values(vl, 1 << sew, ie, pg(P_T0), 4096 * 2, k % 7, 0, 0, base, ix);
      // the table ends 8 bytes after a page boundary, so the index load reads two pages
      tab_next = ((tab_next + 4095) & ~longint'(4095)) + 4096 - ((longint'(vl) << ie) - 8);
      t = ix_table(ie, ix);
      void'(s.add_vec(
          $sformatf(
              "vle%0d", 8 << ie
          ),
          host_isa::mem(
              0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(1 << ie), VIX
          ),
          t,
          3'(sew),
          3'd0,
          vl
      ));
      ixa(s, k[0], 0, ie, sew, 1, 8, VIX, base, vl);
    end
  endfunction

  virtual function host_seq make_program();
    host_seq s = new();
    tab_next = pg(P_TAB);
    elem_region(s, P_DEV, P_ERR, P_NOFIX);
    case (cfg.test)
      "idup": make_dup(s);
      "ilate": make_late(s);
      "scoal", "ssparse": make_scoal(s);
      "icoal": make_icoal(s);
      "ichain": make_ichain(s);
      default: make_direct(s);
    endcase
    dump_regs(s, P_DUMP);
    return s;
  endfunction

  virtual function void report();
    lsu_ctx c = env.ctx;
    if (cfg.test inside {"scoal", "ssparse"})
      need(c.n_nar != 0 && c.n_naw != 0, "no strided transfer");
    else
      need(c.n_ix_rd != 0 && c.n_ix_nar != 0 && c.n_ix_naw != 0, $sformatf(
           "index reads %0d, element reads %0d, writes %0d (%s)",
           c.n_ix_rd,
           c.n_ix_nar,
           c.n_ix_naw,
           "indexed classes not in the decoder's built set?"
           ));
    if (cfg.test == "idirect") begin
      need(c.n_ix_trap >= 16, $sformatf("only %0d indexed traps", c.n_ix_trap));
      need(c.n_partial_k >= 8, $sformatf("only %0d traps at k > vstart", c.n_partial_k));
      need(c.n_nar_dev != 0, "no element read of a device page");
      need(c.n_buserr >= 8, $sformatf("only %0d bus error events", c.n_buserr));
    end
    if (cfg.test == "idup") begin
      need(c.n_ix_dup != 0, "no element write to an address written before by the same store");
      need(env.ax.n_b_reorder != 0, "no write response returned ahead of an older one");
    end
    if (cfg.test inside {"scoal", "ssparse", "icoal", "ichain"}) begin
      lsu_coal_chk cc = new(
          c,
          (cfg.test == "scoal") ? lsu_coal_chk::RATE_DENSE :
                            (cfg.test == "ichain") ? lsu_coal_chk::RATE_NONE :
                            lsu_coal_chk::RATE_SPARSE
      );
      cc.run();
      need(cc.n_rate >= 16 || cfg.test == "ichain", $sformatf(
           "only %0d element accesses checked for coalescing", cc.n_rate));
      if (cfg.test == "ichain")
        need(cc.n_chain >= 8, $sformatf("only %0d index chaining latencies measured", cc.n_chain));
      if (cfg.test == "scoal") begin
        need(c.n_nar_dev != 0, "no element read of a device page");
        need(c.n_partial_k >= 4, $sformatf("only %0d traps at k > vstart", c.n_partial_k));
        need(c.n_buserr >= 4, $sformatf("only %0d bus error events", c.n_buserr));
      end
    end
    if (cfg.test == "ilate")
      need(c.n_ix_late >= 6, $sformatf("only %0d index sets after a late writer", c.n_ix_late));
  endfunction
endclass : lsu_idx_test
