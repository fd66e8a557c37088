// lsu_esegdir_test: directed strided and indexed segment loads and stores (RISC-V "V" Vector
// Extension 1.0, section 7.8; LSU specification, "Segment accesses", "Strided and indexed
// segments"), through every check of the bench (lsu_seg_axi's piece transfers among them),
// at SEW = EEW, LMUL 1 unless named. Loads write v8.., stores read v16.., index registers v24..
// (lsu_idx_test's tables and set_index).
//   esegdir   per EEW 8 .. 64 and NF 2 .. 8: a strided store at stride NF * EEW + DLEN/8 from
//             the middle of a beat (segments at shifting beat offsets, crossing beats) and the
//             strided load of the same bytes back; a strided load at the dense stride NF * EEW
//             from a beat boundary (a segment inside one beat where it fits) and at a negative
//             stride; then stride 0 (every segment at one address; a store: the last segment
//             wins), segments crossing a 16-beat block and crossing a page boundary (two pieces,
//             two translations), masked with vma and vstart > 0, a device page (pieces after
//             commit, masked and unmasked, a store), SLVERR/DECERR beats (the first active
//             errored field), indexed loads with duplicate indices (ordered and unordered),
//             indexed stores with duplicate indices (the last segment in element order wins),
//             a masked indexed load with vstart.
//   esegtrapd traps at segment k: per EEW and NF 2, 3, 5, 8 a strided load and a strided store
//             whose field f of segment k (f = 0, 1 or NF - 1) starts a faulting page (f > 0: the
//             segment straddles the boundary; tval is the page boundary): partial execution of
//             [vstart, k) in all fields, repair, restart at vstart = k; the same with vstart = k;
//             an indexed load and store with segment k on a faulting page; a masked load whose
//             only faulting segment is inactive (no trap); a misaligned base (trap at segment 0,
//             not restarted).
// Data region pages as lsu_idx_test's: 0 register contents, 1 mask patterns, 2 plain, 3..8
// targets, 9 device, 10 register dump, 11 error beats, 12..13 plain, 14 persistent fault, 15
// plain, 16.. faulting pages (even) that the host repairs after their trap, each behind a plain
// page; index tables from page 40 (esegtrapd: 130, after its 128 pages).
// The tests need the decoder's built classes to include CLS_SEG_STRIDED and CLS_SEG_INDEXED,
// and fail otherwise.
class lsu_esegdir_test extends lsu_idx_test;
  localparam bit BUILT = pip_pkg::CLS_BUILT[pip_pkg::CLS_SEG_STRIDED] &&
      pip_pkg::CLS_BUILT[pip_pkg::CLS_SEG_INDEXED];
  int unsigned n_seg;
  int unsigned n_exp_partial;
  int unsigned n_exp_trap;

  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  static function bit handles(string name);
    return name inside {"esegdir", "esegtrapd"};
  endfunction

  virtual function void scenario(string name);
    if (!handles(name)) tb_log::finish($sformatf("unknown +test=%s", name));
    dir_defaults((name == "esegtrapd") ? 128 : 32, 5);
    fix_step = 2;  // repaired faulting pages 16, 18, ..: each behind a plain page
  endfunction

  // A strided segment access of nf fields at SEW = EEW, LMUL 1 (vl at most VLMAX).
  function void ss(host_seq s, bit store, int unsigned nf, int unsigned eew, bit vm,
                   int unsigned vd, longint unsigned base, longint stride, int unsigned vl,
                   int unsigned vstart = 0, bit vma = 0, bit vta = 0);
    int unsigned vlmax = VB / eew;
    host_item it;
    if (vl > vlmax) vl = vlmax;
    if (vstart >= vlmax) vstart = vlmax - 1;
    it = add_e(
        s,
        $sformatf(
            "%s%0de%0d", store ? "vssseg" : "vlsseg", nf, 8 * eew
        ),
        lsu_eseg_seq::seg_insn(
            store, 0, 0, vm, nf, eew, vd, 0
        ),
        base,
        eew,
        pip_isa_pkg::LMUL_1,
        vl,
        vstart,
        vma,
        vta
    );
    it.disp.opb = stride;
    n_seg++;
  endfunction

  // Data LMUL (log2) of an indexed segment access of nf fields of eew bytes with want segments:
  // the smallest that holds them, within NF x LMUL <= 8.
  static function int unsigned si_l(int unsigned nf, int unsigned eew, int unsigned want);
    int unsigned l = 0;
    while ((VB << l) / eew < want && (nf << (l + 1)) <= 8 && l < 3) l++;
    return l;
  endfunction

  // Segments of such an access: want, at most its VLMAX.
  static function int unsigned si_n(int unsigned nf, int unsigned eew, int unsigned want);
    int unsigned vlmax = (VB << si_l(nf, eew, want)) / eew;
    return (want < vlmax) ? want : vlmax;
  endfunction

  // An indexed segment access of nf fields of EEW eew (SEW, LMUL from si_l) with 32-bit
  // indices in v24 (loaded right before from a table, vle32.v at SEW 32): segment i at
  // target[i] (at most si_n segments). vd is aligned to the field group.
  function void si(host_seq s, bit store, bit ordered, int unsigned nf, int unsigned eew, bit vm,
                   int unsigned vd, longint unsigned base, longint unsigned target[$],
                   int unsigned vstart = 0, bit vma = 0);
    longint unsigned ix[$];
    int unsigned l = si_l(nf, eew, target.size());
    int unsigned vl = si_n(nf, eew, target.size());
    int unsigned sew = $clog2(eew);
    int ixl = int'(l) + 2 - int'(sew);  // index EMUL (log2)
    while (target.size() > vl) void'(target.pop_back());
    ix_of(base, 2, target, ix);
    set_index(s, 2, 2, VIX, ix, vl, (ixl > 0) ? ixl : 0);
    void'(add_e(
        s,
        $sformatf(
            "%s%0dei32",
            store ? (ordered ? "vsoxseg" : "vsuxseg") : (ordered ? "vloxseg" : "vluxseg"),
            nf
        ),
        lsu_eseg_seq::seg_insn(
            store, 1, ordered, vm, nf, 4, vd - vd % (1 << l), VIX
        ),
        base,
        eew,
        host_isa::lmul_enc(
            int'(l)
        ),
        vl,
        vstart,
        vma,
        0
    ));
    n_seg++;
  endfunction

  function void make_dir(host_seq s);
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned eew = 1 << k;
      int unsigned vlmax = VB / eew;
      for (int unsigned nf = 2; nf <= 8; nf++) begin
        longint unsigned sb = longint'(nf) * longint'(eew);
        longint unsigned rt = pg(3 + k % 2) + 8 * longint'(eew);
        ss(s, 1, nf, eew, 1, 16, rt, longint'(sb) + db, vlmax);  // crossing beats
        ss(s, 0, nf, eew, 1, 8, rt, longint'(sb) + db, vlmax);  // and back
        ss(s, 0, nf, eew, 1, 8, pg(5) + 256 * longint'(nf), longint'(sb), vlmax);  // dense
        ss(s, 0, nf, eew, (nf % 2) == 0, 8, pg(6) + 3000, -2 * longint'(sb), vlmax);  // negative
      end
      // stride 0: a load of one segment into every element; a store: the last segment wins
      ss(s, 0, 3, eew, 1, 8, pg(2) + 64, 0, vlmax);
      ss(s, 1, 5, eew, 1, 16, pg(12) + 128, 0, vlmax);
      // segments crossing a 16-beat block, and crossing a page boundary (ok pages)
      ss(s, 0, 4, eew, 1, 8, pg(7) + 16 * db - 2 * longint'(eew), 16 * db, 4);
      ss(s, 1, 4, eew, 1, 16, pg(12) + 16 * db - longint'(eew), 16 * db + longint'(eew), 4);
      ss(s, 0, 6, eew, 1, 8, pg(8) - 3 * longint'(eew), 4096, 3);
      ss(s, 1, 2, eew, 1, 16, pg(3) - longint'(eew), 4096, 2);
      // masked (v0 = pattern 2: element 1 of every 8 inactive), vma, vstart
      set_v0(s, 2);
      ss(s, 0, 3, eew, 0, 8, pg(4) + 100 * longint'(eew), 3 * longint'(eew) + db, vlmax, 2, 1);
      ss(s, 1, 7, eew, 0, 16, pg(13) + 512, 7 * longint'(eew), vlmax, 1);
      // device page: pieces after commit, masked and unmasked, a store
      ss(s, 0, 2, eew, 1, 8, pg(P_DEV) + longint'(eew) * 8, 4 * longint'(eew) + 1 * db, 8);
      ss(s, 0, 5, eew, 0, 8, pg(P_DEV) + 1024, 5 * longint'(eew), 8);
      ss(s, 1, 3, eew, 1, 16, pg(P_DEV) + 2048, 3 * longint'(eew) + db, 6);
      // errored beats 2 (SLVERR) and 5 (DECERR) of page P_ERR
      ss(s, 0, 4, eew, 1, 8, pg(P_ERR) + db - longint'(eew), 4 * longint'(eew), vlmax);
      ss(s, 1, 2, eew, 1, 16, pg(P_ERR) + 4 * db + longint'(eew), db, 4);
      // indexed: duplicates for loads (unordered, then ordered and masked with vstart), and
      // duplicates for ordered and unordered stores (the last segment in element order wins)
      begin
        longint unsigned t[$];
        longint unsigned sbb = 3 * longint'(eew);
        for (int unsigned i = 0; i < 6; i++) begin
          int unsigned m = i % 3;
          t.push_back(pg(3) + 512 + sbb * longint'(m));
        end
        si(s, 0, 0, 3, eew, 1, 8, pg(3), t);
        set_v0(s, 2);
        si(s, 0, 1, 3, eew, 0, 8, pg(3), t, 1, 1);
        t.delete();
        for (int unsigned i = 0; i < 6; i++) begin
          int unsigned m = i % 2;
          t.push_back(pg(12) + 2048 + sbb * longint'(m));
        end
        si(s, 1, 1, 3, eew, 1, 16, pg(12), t);
        t.delete();
        for (int unsigned i = 0; i < 5; i++) begin
          int unsigned m = i % 2;
          t.push_back(pg(12) + 4096 - 2 * sbb + 2 * sbb * longint'(m));  // both sides of a page
        end
        si(s, 1, 0, 3, eew, 1, 18, pg(12), t);
      end
    end
  endfunction

  function void make_trapd(host_seq s);
    int unsigned nfs[4] = '{2, 3, 5, 8};
    set_v0(s, 2);  // element 1 of every 8 inactive
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned eew = 1 << k;
      int unsigned vlmax = VB / eew;
      foreach (nfs[i]) begin
        int unsigned nf = nfs[i];
        int unsigned seg = 2 + (i + k) % 4;  // segment k of the fault
        int unsigned f = (i == 0) ? 0 : ((i == 1) ? 1 : nf - 1);
        longint unsigned sb = longint'(nf) * longint'(eew);
        int unsigned gap = 1 + i;
        longint st = longint'(sb) + longint'(eew) * longint'(gap);
        longint unsigned fp;
        if (seg >= vlmax) seg = vlmax - 1;
        fp = fix_page();
        ss(s, 0, nf, eew, 1, 8, fp - longint'(seg) * longint'(st) - longint'(f) * longint'(eew), st,
           vlmax);
        n_exp_partial++;
        fp = fix_page();
        ss(s, 1, nf, eew, 1, 16, fp - longint'(seg) * longint'(st) - longint'(f) * longint'(eew),
           st, vlmax);
        n_exp_partial++;
        fp = fix_page();
        ss(s, 0, nf, eew, 1, 8, fp - longint'(seg) * longint'(st), st, vlmax, seg);
        n_exp_trap++;
      end
      // indexed: segment 3 on a faulting page (field 1 first), a load and a store
      begin
        longint unsigned t[$];
        longint unsigned fp = fix_page();
        int unsigned n = si_n(2, eew, 6);
        int unsigned kf = (n > 3) ? 3 : n - 1;
        for (int unsigned i = 0; i < n; i++) begin
          t.push_back((i == kf) ? fp - longint'(eew) : pg(2) + 64 * longint'(i));
        end
        si(s, 0, 0, 2, eew, 1, 8, pg(2), t);
        n_exp_partial++;
        fp = fix_page();
        t[kf] = fp - longint'(eew);
        si(s, 1, 1, 2, eew, 1, 16, pg(2), t);
        n_exp_partial++;
      end
      // masked: the only segment on a faulting page is segment 1, inactive: no trap
      ss(s, 0, 2, eew, 0, 8, pg(P_NOFIX) - 2 * longint'(eew), 4096, 3, 0, 1);
      // misaligned base: trap at segment 0, not restarted
      if (eew > 1) begin
        ss(s, 0, 3, eew, 1, 8, pg(2) + 1, 3 * longint'(eew), 4);
        n_exp_trap++;
      end
    end
  endfunction

  virtual function host_seq make_program();
    host_seq s = new();
    tab_next = pg((cfg.test == "esegtrapd") ? 130 : P_TAB);  // index tables outside the region
    elem_region(s, P_DEV, P_ERR, P_NOFIX);
    if (cfg.test == "esegtrapd") make_trapd(s);
    else make_dir(s);
    dump_regs(s, P_DUMP);
    return s;
  endfunction

  virtual function void report();
    lsu_ctx c = env.ctx;
    tb_log::info($sformatf(
                 {
                   "segments: %0d strided and indexed segment instructions; pieces %0d read, %0d ",
                   "written (%0d of more than one beat, %0d on device pages); traps %0d, at ",
                   "k > vstart %0d; bus errors %0d"
                 },
                 n_seg,
                 lsu_seg_axi::n_rd,
                 lsu_seg_axi::n_wr,
                 lsu_seg_axi::n_multi,
                 lsu_seg_axi::n_dev,
                 c.n_trap,
                 c.n_partial_k,
                 c.n_buserr
                 ));
    if (!BUILT) begin
      tb_log::error({
                    "the strided and indexed segment classes are not in the decoder's built set ",
                    "(CLS_BUILT): the accesses resolved as illegal instructions"
                    });
      return;
    end
    need(lsu_seg_axi::n_rd != 0 && lsu_seg_axi::n_wr != 0, "no segment piece read or written");
    need(lsu_seg_axi::n_multi != 0, "no segment piece of more than one beat");
    if (cfg.test == "esegdir") begin
      need(lsu_seg_axi::n_dev != 0, "no segment piece on a device page");
      need(c.n_buserr != 0, "no bus error event");
      need(c.n_trap == 0, $sformatf("%0d traps in a program without faults", c.n_trap));
    end else begin
      need(c.n_partial_k >= n_exp_partial, $sformatf(
           "only %0d of %0d planned traps at a segment k > vstart", c.n_partial_k, n_exp_partial));
      need(c.n_trap >= n_exp_partial + n_exp_trap, $sformatf(
           "only %0d of %0d planned traps", c.n_trap, n_exp_partial + n_exp_trap));
    end
  endfunction
endclass : lsu_esegdir_test
