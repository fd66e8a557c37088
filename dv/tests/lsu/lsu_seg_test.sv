// lsu_seg_test: directed unit-stride segment loads and stores (RISC-V "V" Vector Extension 1.0,
// section 7.8; doc/units/lsu.rst, "Segment accesses"), through every check of the bench (spans
// and bursts, EG micro-ops in (j, f) order with the one-field byte enables of EG j, hazard
// requests, store data reads, resolutions, VRF writes and the memory image against the
// reference model). SEW = EEW in every case.
//   segilv   interleave and deinterleave: per EEW 8 .. 64 and NF 2 .. 8 at LMUL 1, a vsseg of
//            NF registers of random data and the vlseg of the same bytes into other registers
//            (a round trip), and a vlseg of random memory from a base in the middle of a beat;
//            per EEW at LMUL 2 (NF 2 .. 4), LMUL 4 (NF 2) and LMUL 1/2 (NF 8); masked (v0 from
//            planted mask bytes) with mask agnostic, vstart > 0, a short vl with tail agnostic
//            and undisturbed, vl = 0; every base is a multiple of its EEW (no trap).
//   segtrap  traps at segment k: per EEW and NF 2, 3, 5, 8, a load and a store whose field f of
//            segment k (k = 1 .. 5, f = 0, 1 or NF - 1) starts a faulting page (with f > 0 the
//            segment straddles the page boundary): a partial instruction, segments [vstart, k)
//            written in all their fields, nothing of segment k on; the host repairs the page and
//            restarts at vstart = k; the same with vstart = k (nothing written first), and a
//            misaligned base (trap at segment 0, not restarted).
//   segfof   fault-only-first segment loads: field f of segment k starts a persistently faulting
//            page, k > 0: vl trimmed to k whole segments; with vstart = k: trimmed to vstart;
//            masked with segment k inactive; k = 0: a trap (page repaired, restarted); the host
//            holds dispatch behind half of the unresolved loads and flushes the younger entries
//            after the others' trims.
// Data region pages: 0 register contents, 1 mask patterns, 2..7 plain (round trips on 2 and 3,
// random data on 4..7), 8 and 9 register dump, 10 and 11 plain, 12 and 14 persistent faults,
// 13 and 15 plain, 16.. faulting pages (even) that the host repairs after their trap, each
// behind a plain (odd) page.
// The tests need the decoder's built classes to include CLS_SEGMENT and fail otherwise.
class lsu_seg_test extends lsu_dir_test;
  localparam bit SEG_BUILT = pip_pkg::CLS_BUILT[pip_pkg::CLS_SEGMENT];
  localparam int unsigned P_F1 = 12;
  localparam int unsigned P_F2 = 14;
  int unsigned n_seg;  // segment instructions in the program
  int unsigned n_exp_partial;  // planned traps at segment k > vstart
  int unsigned n_exp_trim;  // planned trims
  int unsigned n_exp_trap0;  // planned fault-only-first traps at segment 0

  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
    fix_step = 2;  // faulting pages 16, 18, ..., each behind a plain page
  endfunction

  static function bit handles(string name);
    return name inside {"segilv", "segtrap", "segfof"};
  endfunction

  virtual function void scenario(string name);
    dir_defaults(48, 5);
    if (name == "segtrap") cfg.data_pages = 112;  // 48 repaired pages, every other page
    if (name == "segfof") cfg.fof_stall_pct = 50;
  endfunction

  // A unit-stride (or fault-only-first) segment access of nf fields at SEW = EEW, LMUL
  // 2^lmul_l2; vl is limited to VLMAX.
  function void sg(host_seq s, bit store, bit fof, int unsigned nf, int unsigned eew, int lmul_l2,
                   bit vm, int unsigned vd, longint unsigned base, int unsigned vl,
                   int unsigned vstart = 0, bit vma = 0, bit vta = 0);
    logic [2:0] vlmul = host_isa::lmul_enc(lmul_l2);
    logic [2:0] vsew = 3'($clog2(eew));
    int unsigned vlmax = host_isa::vlmax(vsew, vlmul);
    if (vl > vlmax) vl = vlmax;
    if (vstart >= vlmax) vstart = vlmax - 1;  // vstart < VLMAX, or the access is illegal
    void'(s.add_vec(
        $sformatf(
            "%sseg%0de%0d%s", store ? "vs" : "vl", nf, 8 * eew, fof ? "ff" : ""
        ),
        host_isa::mem(
            store,
            nf - 1,
            vm,
            fof ? pip_isa_pkg::UMOP_FOF : pip_isa_pkg::UMOP_UNIT,
            10,
            host_isa::mem_width(
                eew
            ),
            int'(vd)
        ),
        base,
        vsew,
        vlmul,
        vl,
        vstart,
        vma,
        vta
    ));
    n_seg++;
  endfunction

  function void make_ilv(host_seq s);
    int unsigned vb = pip_cfg_pkg::VLEN / 8;
    plant_mask(0, 8'hB6);
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned eew = 1 << k;
      int unsigned vlmax = vb / eew;
      longint unsigned rt = pg(2 + (k % 2)) + ((k >= 2) ? 2048 : 0);
      for (int unsigned nf = 2; nf <= 8; nf++) begin
        sg(s, 1, 0, nf, eew, 0, 1, 8, rt, vlmax);  // interleave v8 .. v8+nf-1
        sg(s, 0, 0, nf, eew, 0, 1, 16, rt, vlmax);  // and back into v16 ..
        sg(s, 0, 0, nf, eew, 0, 1, 24, pg(4 + k) + 8 * longint'(nf) + longint'(3) * longint'(eew),
           vlmax);  // random memory from the middle of a beat
      end
      sg(s, 0, 0, 2, eew, 1, 1, 8, pg(4 + k) + 1024, 2 * vlmax);  // LMUL 2
      sg(s, 0, 0, 4, eew, 1, 1, 16, pg(4 + k) + 2048 + longint'(eew), 2 * vlmax);
      sg(s, 1, 0, 3, eew, 1, 1, 18, pg(10) + 1024 * longint'(k), 2 * vlmax);
      sg(s, 0, 0, 2, eew, 2, 1, 24, pg(4 + k) + 512, 4 * vlmax);  // LMUL 4
      sg(s, 1, 0, 2, eew, 2, 1, 8, pg(11) + 1024 * longint'(k), 4 * vlmax);
      if (eew < 8) sg(s, 0, 0, 8, eew, -1, 1, 16, pg(5) + 64 * longint'(k), vlmax / 2);  // 1/2
      set_v0(s, 0);
      sg(s, 0, 0, 3, eew, 0, 0, 8, pg(6) + 100 * longint'(eew), vlmax, 0, 1);  // masked, vma
      sg(s, 0, 0, 5, eew, 0, 0, 16, pg(6) + 712, vlmax, 0, 0);  // masked, undisturbed
      sg(s, 1, 0, 4, eew, 0, 0, 24, pg(3) + 3000, vlmax);  // masked store
      sg(s, 0, 0, 6, eew, 0, 1, 8, pg(7) + 40 * longint'(eew), vlmax, 3);  // vstart 3
      sg(s, 1, 0, 7, eew, 0, 1, 16, pg(10) + 3000, vlmax, 2);  // store, vstart 2
      sg(s, 0, 0, 2, eew, 0, 1, 24, pg(7) + 2000, 3, 0, 0, 1);  // vl 3, tail agnostic
      sg(s, 0, 0, 8, eew, 0, 1, 8, pg(7) + 2504, 5, 1, 0, 0);  // vl 5, vstart 1, undisturbed
      sg(s, 0, 0, 4, eew, 0, 1, 16, pg(7), 0);  // vl = 0
    end
  endfunction

  function void make_trap(host_seq s);
    int unsigned nfs[4] = '{2, 3, 5, 8};
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned eew = 1 << k;
      int unsigned vlmax = pip_cfg_pkg::VLEN / (8 * eew);
      foreach (nfs[i]) begin
        int unsigned nf = nfs[i];
        int unsigned seg = 1 + (i + k) % 5;  // segment k of the fault
        int unsigned f = (i == 0) ? 0 : ((i == 1) ? 1 : nf - 1);
        longint unsigned sb = longint'(nf) * longint'(eew);
        if (seg >= vlmax) seg = vlmax - 1;
        sg(s, 0, 0, nf, eew, 0, 1, 8, fix_page() - longint'(seg) * sb - longint'(f) * longint'(eew),
           vlmax);
        n_exp_partial++;
        sg(s, 1, 0, nf, eew, 0, 1, 16,
           fix_page() - longint'(seg) * sb - longint'(f) * longint'(eew), vlmax);
        n_exp_partial++;
        // vstart = k: the trap is at the first accessed segment
        sg(s, 0, 0, nf, eew, 0, 1, 24, fix_page() - longint'(seg) * sb, vlmax, seg);
      end
      if (eew > 1) sg(s, 0, 0, 2, eew, 0, 1, 8, pg(4) + 1, vlmax);  // misaligned: segment 0
    end
  endfunction

  function void make_fof(host_seq s);
    plant_mask(1, 8'hFB);  // segment 2 of every 8 inactive
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned eew = 1 << k;
      int unsigned vlmax = pip_cfg_pkg::VLEN / (8 * eew);
      for (int unsigned nf = 2; nf <= 8; nf += 3) begin
        longint unsigned sb = longint'(nf) * longint'(eew);
        sg(s, 0, 1, nf, eew, 0, 1, 8, pg(P_F2) - 2 * sb, vlmax);  // trim to 2
        if (vlmax > 2) n_exp_trim++;
        sg(s, 0, 1, nf, eew, 0, 1, 16, pg(P_F2) - 3 * sb - longint'(eew), vlmax);  // straddles
        if (vlmax > 3) n_exp_trim++;
        if (vlmax > 2) begin
          sg(s, 0, 1, nf, eew, 0, 1, 8, pg(P_F1) - 2 * sb, vlmax, 2);  // trim to vstart
          n_exp_trim++;
        end
        set_v0(s, 1);
        sg(s, 0, 1, nf, eew, 0, 0, 16, pg(P_F2) - 2 * sb, vlmax, 0, 1);  // 2 inactive: trim to 3
        if (vlmax > 3) n_exp_trim++;
        sg(s, 0, 1, nf, eew, 0, 1, 24, fix_page() - longint'(eew), vlmax);  // segment 0 faults
        n_exp_trap0++;
      end
    end
  endfunction

  virtual function host_seq make_program();
    host_seq s = new();
    fault_page(P_F1);
    fault_page(P_F2);
    load_regs(s);
    case (cfg.test)
      "segilv":  make_ilv(s);
      "segtrap": make_trap(s);
      default:   make_fof(s);
    endcase
    dump_regs(s, 8);
    return s;
  endfunction

  virtual function void report();
    lsu_ctx c = env.ctx;
    tb_log::info($sformatf(
                 "segments: %0d instructions; %0d traps, %0d at k > vstart, %0d trims, %0d %s",
                 n_seg,
                 c.n_trap,
                 c.n_partial_k,
                 c.n_trim,
                 c.n_fof_trap,
                 "fault-only-first traps"
                 ));
    if (!SEG_BUILT) begin
      tb_log::error({
                    "the segment class is not in the decoder's built set (CLS_BUILT): the ",
                    "segment accesses resolved as illegal instructions"
                    });
      return;
    end
    if (cfg.test == "segilv" && c.n_trap != 0) begin
      tb_log::error($sformatf("%0d traps in a program without faults", c.n_trap));
    end
    if (c.n_partial_k < n_exp_partial) begin
      tb_log::error(
          $sformatf(
          "only %0d of %0d planned traps at a segment k > vstart", c.n_partial_k, n_exp_partial));
    end
    if (c.n_trim < n_exp_trim) begin
      tb_log::error($sformatf("only %0d of %0d planned trims", c.n_trim, n_exp_trim));
    end
    if (c.n_fof_trap < n_exp_trap0) begin
      tb_log::error(
          $sformatf(
          "only %0d of %0d planned fault-only-first traps at segment 0", c.n_fof_trap, n_exp_trap0
          ));
    end
  endfunction
endclass : lsu_seg_test
