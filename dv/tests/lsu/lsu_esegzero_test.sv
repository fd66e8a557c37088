// lsu_esegzero_test: +test=esegzero, masked strided and indexed segment stores of which no
// segment is active (v0 = 0), each followed at once by a one-field element store (LSU
// specification, "Segment accesses", "Strided and indexed segments", "Store back end"; host
// interface, "Completion": a completed store has read all its data and issued its writes).
// A segment store without an active segment writes nothing, yet its walk steps every piece of
// every segment, several beats for a segment wider than a beat; the element store right behind
// it must read its own data and write its own elements before it completes, and the LSU must
// become idle after both. Per EEW 8 .. 64 and NF 2, 3, 5 and 8 (LMUL 1, SEW = EEW): a masked
// strided segment store of 1, 2 and VLMAX segments at stride NF * EEW (segments side by side)
// and NF * EEW + DLEN/8 (each segment at a new beat offset), and a masked unordered and
// ordered indexed segment store of 1 and 3 segments; after each, unmasked, a dense strided
// store (stride EEW), a sparse one (stride 3 * EEW) or an indexed store (index register loaded
// before the segment store, so nothing comes between the two stores). The bench's store checks
// (lsu_wb: the completion token only after every write of the store is acknowledged; lsu_axi:
// every W beat belongs to the store's own active elements; lsu_vrf: the store's data reads),
// the idle check at the end and the memory image against the reference model decide; a store
// that never completes or an LSU that stays busy ends at the watchdog (max_cycles) as failed.
// Pages as lsu_esegdir_test's (no fault, error or device page is used); mask pattern 3 is
// all zeros.
class lsu_esegzero_test extends lsu_esegdir_test;
  localparam int unsigned K_ZERO = 3;  // mask pattern: every element inactive
  int unsigned n_pairs;

  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  static function bit handles(string name);
    return name == "esegzero";
  endfunction

  virtual function void scenario(string name);
    if (!handles(name)) tb_log::finish($sformatf("unknown +test=%s", name));
    dir_defaults(32, 0);
    // Back to back: the IB offers every entry at once, commits follow the resolutions at once,
    // the scheduler issues without gaps; memory answers in 2 to 30 cycles.
    cfg.ib_gap_pct = 0;
    cfg.iss_gap_pct = 0;
    cfg.cdly_min = 0;
    cfg.cdly_max = 1;
    cfg.lat_min = 2;
    cfg.lat_max = 30;
    cfg.max_cycles = 200000;
  endfunction

  // The one-field store that follows a segment store: kind 0 dense strided (stride EEW),
  // 1 sparse strided (stride 3 * EEW), 2 indexed (index register VIX loaded before).
  function void follower(host_seq s, int unsigned kind, int unsigned eew, longint unsigned base,
                         int unsigned vl);
    if (kind == 2) ixa(s, 1, 0, 2, $clog2(eew), 1, 8, VIX, base, vl);
    else sx(s, 1, eew, 1, 8, base, (kind == 0) ? longint'(eew) : 3 * longint'(eew), vl);
    n_pairs++;
  endfunction

  // Index values of the follower: element i at base + 8 * EEW * i (32-bit indices).
  function void follower_index(host_seq s, int unsigned eew, int unsigned vl);
    longint unsigned ix[$];
    for (int unsigned i = 0; i < vl; i++) ix.push_back(8 * longint'(eew) * longint'(i));
    set_index(s, 2, $clog2(eew), VIX, ix, vl);
  endfunction

  virtual function host_seq make_program();
    host_seq s = new();
    int unsigned nfs[4] = '{2, 3, 5, 8};
    int unsigned k = 0;
    tab_next = pg(P_TAB);
    plant_mask(K_ZERO, 8'h00);
    load_regs(s);
    set_v0(s, K_ZERO);
    for (int unsigned le = 0; le < 4; le++) begin
      int unsigned eew = 1 << le;
      int unsigned vlmax = VB / eew;
      int unsigned vls[3] = '{1, 2, vlmax};
      foreach (nfs[i]) begin
        int unsigned nf = nfs[i];
        longint unsigned sb = longint'(nf) * longint'(eew);
        for (int unsigned g = 0; g < 2; g++) begin
          foreach (vls[j]) begin
            int unsigned kind = k % 3;
            int unsigned k16 = k % 16;
            int unsigned k8 = k % 8;
            longint unsigned st = sb + ((g != 0) ? db : 0);
            longint unsigned sbase = pg(3 + k % 4) + 64 * longint'(k16) + longint'(eew);
            longint unsigned fbase = pg(12 + k % 2) + 256 * longint'(k8);
            int unsigned fvl = 1 + (k % 4);
            if (kind == 2 && fvl > vlmax) fvl = vlmax;  // the indexed follower is at LMUL 1
            if (kind == 2) follower_index(s, eew, fvl);
            ss(s, 1, nf, eew, 0, 16, sbase, st, vls[j]);
            follower(s, kind, eew, fbase, fvl);
            k++;
          end
        end
        // indexed segment stores, unordered and ordered, of 1 and 3 segments
        for (int unsigned o = 0; o < 2; o++) begin
          for (int unsigned n = 1; n <= 3; n += 2) begin
            longint unsigned t[$];
            int unsigned kind = k % 3;
            int unsigned k8 = k % 8;
            longint unsigned fbase = pg(12 + k % 2) + 256 * longint'(k8);
            int unsigned fvl = 1 + (k % 4);
            for (int unsigned m = 0; m < n; m++) begin
              t.push_back(pg(7) + 512 * longint'(m) + 8 * longint'(k8));
            end
            // si loads its own index register (v24) right before the segment store, so the
            // follower here is a strided store
            if (kind == 2) kind = k % 2;
            si(s, 1, o[0], nf, eew, 0, 16, pg(7), t);
            follower(s, kind, eew, fbase, fvl);
            k++;
          end
        end
      end
    end
    dump_regs(s, P_DUMP);
    return s;
  endfunction

  virtual function void report();
    lsu_ctx c = env.ctx;
    tb_log::info($sformatf(
                 "esegzero: %0d segment stores without an active segment, each followed by %s",
                 n_pairs,
                 "an element store"
                 ));
    if (!BUILT) begin
      tb_log::error({
                    "the strided and indexed segment classes are not in the decoder's built set ",
                    "(CLS_BUILT): the accesses resolved as illegal instructions"
                    });
      return;
    end
    need(c.n_naw != 0, "no element write");
    need(c.n_trap == 0, $sformatf("%0d traps in a program without faults", c.n_trap));
  endfunction
endclass : lsu_esegzero_test
