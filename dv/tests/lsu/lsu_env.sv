// lsu_env: the environment of the LSU bench. It builds the reused agents (AXI4 slave with
// its memory and protocol monitor, translation agent and page table), the bench's responders
// (host and IB, scheduler, hazard ports, VRF read ports, writeback result queue, ordering
// handshake) and checkers (AXI traffic, bus-error events), initializes memory, page map,
// device pages, faults and error ranges identically in the agents and the reference model,
// and runs one cycle loop: right after each rising edge everything samples the cycle that
// ended, then drives the next; at the falling edge the same-cycle answers (hazard ok, VRF
// grants) are driven. A reset can be asserted under traffic: every side forgets its state,
// memory and model are initialized again and a new program runs.
class lsu_env;
  localparam int unsigned BUILT_CLASSES = int'(pip_pkg::CLS_BUILT);

  lsu_cfg                   cfg;
  lsu_ctx                   ctx;
  virtual tb_xlate_if       xvif;
  int                       hdec;
  axi_mem                   mem;
  axi_slave                 axi;
  axi_monitor               axi_mon;
  xlate_table               tbl;
  xlate_agent               xl;
  lsu_ord                   ord;
  lsu_host                  host;
  lsu_sched                 sched;
  lsu_hz                    hz;
  lsu_vrf                   vrf;
  lsu_err                   err;
  lsu_wb                    wb;
  lsu_axi                   ax;
  int unsigned              rst_hold;
  longint unsigned          reset_at;
  int unsigned              resets_left;
  int unsigned              n_programs;
  longint unsigned          fixed_faults  [$];  // virtual pages given a load and store page fault
  longint unsigned          fixed_device  [$];  // virtual pages that are device pages
  axi_err_range             fixed_errs    [$];  // physical error ranges (whole beats)
  longint unsigned          fixed_byte_pa [$];  // bytes written over the random memory contents
  logic               [7:0] fixed_byte_val[$];
  longint unsigned          prog_start;
  // Element and fault-only-first accesses generated (lsu_rand_seq), and candidates that the
  // built classes refused
  int unsigned              n_gen_sld;
  int unsigned              n_gen_sst;
  int unsigned              n_gen_fof;
  int unsigned              n_gen_refused;
  int unsigned              n_gen_kind    [8];

  function new(lsu_cfg c, virtual lsu_if v, virtual tb_clk_if cv, virtual tb_axi_if av,
               virtual tb_xlate_if xv);
    cfg  = c;
    ctx  = new(c, v, cv, av);
    xvif = xv;
  endfunction

  // Indexed accesses generated (lsu_rand_seq); per [index EEW * 4 + data EEW], log2 bytes
  int unsigned n_gen_ild;
  int unsigned n_gen_ist;
  int unsigned n_gen_ix_ord;
  int unsigned n_gen_ix_neg;
  int unsigned n_gen_ix_mis;
  int unsigned n_gen_ix_kind[ 7];
  int unsigned n_gen_ix_eew [16];

  function string build();
    ctx.mh = pip_model_dpi_pkg::pip_model_new_cfg();
    hdec   = pip_model_dpi_pkg::pip_model_new_cfg();
    if (ctx.mh < 0 || hdec < 0) return "reference model rejects the configuration";
    pip_model_dpi_pkg::pip_model_set_built_classes(ctx.mh, int'(BUILT_CLASSES));
    pip_model_dpi_pkg::pip_model_set_built_classes(hdec, int'(BUILT_CLASSES));
    mem = new();
    tbl = new();
    axi = new(ctx.avif, ctx.cvif, cfg, mem);
    axi_mon = new(ctx.avif, ctx.cvif, tbl);
    xl = new(xvif, ctx.cvif, cfg, tbl);
    ctx.tbl = tbl;
    ctx.axi = axi;
    ctx.mem = mem;
    ord = new(ctx);
    host = new(ctx, ord);
    sched = new(ctx);
    hz = new(ctx);
    hz.sched = sched;
    vrf = new(ctx);
    err = new(ctx);
    wb = new(ctx, err);
    ax = new(ctx);
    resets_left = cfg.resets;
    return "";
  endfunction

  static function longint unsigned rnd(int unsigned n);
    int unsigned r = $urandom % n;
    return longint'(r);
  endfunction

  // ---- memory, page table, faults, error ranges, in the agents and the model
  function void init_system();
    int unsigned np = cfg.data_pages;
    longint unsigned base_vpn = cfg.data_base >> 12;
    pip_model_dpi_pkg::pip_model_reset(ctx.mh);
    pip_model_dpi_pkg::pip_model_set_built_classes(ctx.mh, int'(BUILT_CLASSES));
    mem.clear();
    axi.errs.delete();
    tbl.map.delete();
    tbl.fault_ld.delete();
    tbl.fault_st.delete();
    tbl.device.delete();
    tbl.cacheable = cfg.cacheable;
    ctx.clear_vrf();
    for (int unsigned p = 0; p < np; p++) begin
      for (int unsigned b = 0; b < 4096; b += 8) begin
        longint unsigned pa = ((base_vpn + longint'(p)) << 12) + longint'(b);
        longint unsigned d = {$urandom, $urandom};
        for (int j = 0; j < 8; j++) mem.write8(pa + longint'(j), d[8*j+:8]);
        pip_model_dpi_pkg::pip_model_mem_write64(ctx.mh, pa, d);
      end
    end
    foreach (fixed_byte_pa[i]) begin
      mem.write8(fixed_byte_pa[i], fixed_byte_val[i]);
      pip_model_dpi_pkg::pip_model_mem_write8(ctx.mh, fixed_byte_pa[i], int'(fixed_byte_val[i]));
    end
    if (cfg.remap) begin
      // Virtual page i maps to a random physical page of the same region.
      longint unsigned perm[$];
      for (int unsigned i = 0; i < np; i++) perm.push_back(base_vpn + longint'(i));
      perm.shuffle();
      for (int unsigned i = 0; i < np; i++) begin
        tbl.map[base_vpn+longint'(i)] = perm[i];
        pip_model_dpi_pkg::pip_model_map_page(ctx.mh, (base_vpn + longint'(i)) << 12,
                                              perm[i] << 12);
      end
    end
    for (int unsigned k = 0; k < cfg.device_pages; k++) begin
      tbl.device[base_vpn+longint'(rnd(np))] = 1;
    end
    for (int unsigned k = 0; k < cfg.fault_pages; k++) begin
      longint unsigned vpn = base_vpn + longint'(rnd(np));
      xlate_table::fault_e f = rnd(2) != 0 ? xlate_table::FAULT_PAGE : xlate_table::FAULT_ACCESS;
      int unsigned dir = int'(rnd(3));
      if (dir != 1) tbl.fault_ld[vpn] = f;
      if (dir != 0) tbl.fault_st[vpn] = f;
      pip_model_dpi_pkg::pip_model_set_page_fault(
          ctx.mh, vpn << 12, tbl.fault_ld.exists(vpn) ? int'(tbl.fault_ld[vpn]) : 0,
          tbl.fault_st.exists(vpn) ? int'(tbl.fault_st[vpn]) : 0);
    end
    foreach (fixed_device[i]) tbl.device[fixed_device[i]] = 1;
    foreach (fixed_errs[i]) begin
      axi_err_range r = new(fixed_errs[i].lo, fixed_errs[i].hi, fixed_errs[i].resp);
      axi.errs.push_back(r);
      pip_model_dpi_pkg::pip_model_add_bus_error(ctx.mh, r.lo, r.hi, int'(r.resp));
    end
    foreach (fixed_faults[i]) begin
      tbl.fault_ld[fixed_faults[i]] = xlate_table::FAULT_PAGE;
      tbl.fault_st[fixed_faults[i]] = xlate_table::FAULT_PAGE;
      pip_model_dpi_pkg::pip_model_set_page_fault(ctx.mh, fixed_faults[i] << 12, 1, 1);
    end
    for (int unsigned k = 0; k < cfg.err_ranges; k++) begin
      // Whole beats, physical, inside the data region, not overlapping each other.
      longint unsigned bytes = longint'(pip_pkg::AXI_STRB_W);
      longint unsigned pa = (base_vpn + longint'(rnd(np))) << 12;
      longint unsigned lo = pa + bytes * rnd(4096 / pip_pkg::AXI_STRB_W);
      longint unsigned hi = lo + bytes * (1 + rnd(4)) - 1;
      axi_err_range r;
      if (axi.err_of(lo - bytes, hi + bytes) != 2'b00) continue;
      r = new(lo, hi, rnd(2) != 0 ? 2'b10 : 2'b11);
      axi.errs.push_back(r);
      pip_model_dpi_pkg::pip_model_add_bus_error(ctx.mh, lo, hi, int'(r.resp));
    end
  endfunction

  // A new program for the host (random, or given by the test).
  function void load_program(host_seq s);
    lsu_rand_seq r;
    // Index tables of a random program, outside the data region (no fault, error or remap)
    if ($cast(r, s)) begin
      foreach (r.tab_pa[i]) begin
        mem.write8(r.tab_pa[i], r.tab_val[i]);
        pip_model_dpi_pkg::pip_model_mem_write8(ctx.mh, r.tab_pa[i], int'(r.tab_val[i]));
      end
    end
    host.items  = s.items;
    host.pc_idx = 0;
    n_programs++;
    prog_start = ctx.cyc;
    if (resets_left != 0) begin
      reset_at = ctx.cyc + longint'(host_rand_seq::urange(cfg.reset_at_min, cfg.reset_at_max));
    end
  endfunction

  // Programs with element or fault-only-first accesses come from lsu_rand_seq, the others
  // from host_rand_seq.
  function host_seq rand_program();
    host_rand_seq s;
    if (cfg.w_sld + cfg.w_sst + cfg.w_fof + cfg.w_ild + cfg.w_ist != 0) begin
      lsu_rand_seq e = new(cfg, hdec);
      e.make();
      n_gen_ild += e.n_ild;
      n_gen_ist += e.n_ist;
      n_gen_ix_ord += e.n_ix_ord;
      n_gen_ix_neg += e.n_ix_neg;
      n_gen_ix_mis += e.n_ix_mis;
      foreach (e.n_ix_kind[k]) n_gen_ix_kind[k] += e.n_ix_kind[k];
      foreach (e.n_ix_eew[k]) n_gen_ix_eew[k] += e.n_ix_eew[k];
      n_gen_sld += e.n_sld;
      n_gen_sst += e.n_sst;
      n_gen_fof += e.n_fof;
      n_gen_refused += e.n_refused;
      foreach (e.n_stride_kind[k]) n_gen_kind[k] += e.n_stride_kind[k];
      return e;
    end
    s = new(cfg, hdec);
    if (s.randomize() == 0) tb_log::error("bench: program randomization failed");
    return s;
  endfunction

  // ---- the cycle loop
  function void reset_all();
    host.reset();
    sched.reset();
    hz.reset();
    vrf.reset();
    wb.reset();
    err.reset();
    ord.reset();
    ax.reset();
    axi.reset();
    axi_mon.reset();
    ctx.alive.delete();
    ctx.mems.delete();
  endfunction

  // Indexed accesses take the index values of the words that no older live instruction may
  // still write from the bench's register file now (the state the LSU has to read): index
  // operands chain on their writer. The cycle in which the first index word becomes final
  // while the access waits at the LSU is recorded for the chaining latency (lsu_idx_test).
  function void learn_indices();
    foreach (ctx.alive[i]) begin
      lsu_ent x = ctx.alive[i];
      int unsigned lo;
      int unsigned hi;
      bit rdy[int unsigned];
      bit all = 1;
      if (x.filler || !x.indexed || !x.decoded || x.ix_known) continue;
      if (!x.index_words(lo, hi)) continue;
      for (int unsigned w = lo; w <= hi; w++) begin
        if (ctx.word_final(i, w)) rdy[w] = 1;
        else all = 0;
      end
      if (!rdy.exists(lo)) begin
        x.ix_lo_wait = 1;
      end else if (x.ix_lo_wait && !x.ix_rdy_seen) begin
        x.ix_rdy_seen = 1;
        x.ix_rdy_cyc = ctx.cyc;
        x.ix_rdy_at_lsu = x.at_lsu;
      end
      if (!all) x.ix_waited = 1;
      if (rdy.size() == 0) continue;
      x.learn_index(ctx.vrf, ctx.tbl, rdy);
      if (!x.ix_known) continue;
      ctx.n_ix_learned++;
      if (x.ix_waited) ctx.n_ix_late++;
      tb_log::debug($sformatf("index of %s known%s", x.name(), x.ix_waited ? " (late writer)" : ""
                    ));
    end
  endfunction

  function void sample ();
    learn_indices();
    if (xvif.xreq_valid && xvif.xreq_ready) begin
      tb_log::debug($sformatf("xlate request vpn %h store %0d", xvif.xreq.vpn, xvif.xreq.store));
    end
    if (xvif.xrsp_valid) begin
      tb_log::debug($sformatf(
                    "xlate response ppn %h pf %0d af %0d",
                    xvif.xrsp.ppn,
                    xvif.xrsp.page_fault,
                    xvif.xrsp.access_fault
                    ));
    end
    axi_mon.sample();
    ax.sample();
    host.sample();
    sched.sample();
    hz.sample();
    wb.sample();
    err.sample();
    vrf.sample();
    ord.sample();
    hz.ixq_answer();
  endfunction

  function void drive();
    axi.step(ctx.cyc);
    xl.step(ctx.cyc);
    wb.drive();
    host.drive();
    sched.drive();
    vrf.drive();
    ord.drive();
    ctx.prune_mems();
  endfunction

  task run(host_seq first);
    ctx.cvif.rst_n <= 1'b0;
    reset_all();
    rst_hold = cfg.reset_cycles;
    init_system();
    load_program(first);
    fork
      forever begin
        @(negedge ctx.cvif.clk);
        hz.answer();
        vrf.answer();
      end
    join_none
    forever begin
      @(posedge ctx.cvif.clk);
      ctx.cyc++;
      if (rst_hold != 0) begin
        rst_hold--;
        ctx.cvif.rst_n <= rst_hold == 0;
        reset_all();
        axi.step(ctx.cyc);
        xl.step(ctx.cyc);
        continue;
      end
      sample ();
      if (resets_left != 0 && ctx.cyc >= reset_at) begin
        // Reset under traffic: everything in flight is forgotten; a new program starts.
        tb_log::info($sformatf(
                     "reset under traffic at cycle %0d: %0d instructions in flight, %s %0d/%0d",
                     ctx.cyc,
                     ctx.alive.size(),
                     "AXI reads/writes outstanding",
                     ax.rd_out.size(),
                     ax.wr_out.size()
                     ));
        resets_left--;
        rst_hold = cfg.reset_cycles;
        ctx.cvif.rst_n <= 1'b0;
        reset_all();
        init_system();
        load_program(rand_program());
        continue;
      end
      if (host.finished() && sched.sb.size() == 0 && ax.rd_out.size() == 0 &&
          ax.wr_out.size() == 0 && xl.outstanding() == 0 && ctx.vif.idle) begin
        break;
      end
      if (ctx.cyc > cfg.max_cycles) begin
        tb_log::error($sformatf(
                      "watchdog: %0d cycles; program item %0d of %0d, %0d in flight %s",
                      ctx.cyc,
                      host.pc_idx,
                      host.items.size(),
                      ctx.alive.size(),
                      {
                        in_flight(), port_state()
                      }
                      ));
        break;
      end
      drive();
    end
  endtask

  // The LSU's handshake outputs and the bench's responders, for a hang.
  function string port_state();
    return $sformatf(
        "; LSU mfe_ready %0d iss_ready %0d hz %0d/%0d rreq %0d/%0d/%0d idle %0d; %s %0d; %s %0d",
        ctx.vif.mfe_ready,
        ctx.vif.iss_ready,
        ctx.vif.hz_req[0].valid,
        ctx.vif.hz_req[1].valid,
        ctx.vif.rreq[0].valid,
        ctx.vif.rreq[1].valid,
        ctx.vif.rreq[2].valid,
        ctx.vif.idle,
        "result tokens without credit",
        wb.outstanding,
        "translations outstanding",
        xl.outstanding()
    );
  endfunction

  function string in_flight();
    string s = "";
    foreach (ctx.alive[i]) begin
      lsu_ent x = ctx.alive[i];
      if (i >= 4) break;
      s = {
        s,
        $sformatf(
            " %s(dec %0d lsu %0d res %0d cmt %0d iss %0d done %0d bursts %0d/%0d/%0d)",
            x.name(),
            x.decoded,
            x.at_lsu,
            x.resolved,
            x.committed,
            x.issued,
            x.done,
            x.n_addr,
            x.n_resp,
            x.bursts.size()
        )
      };
    end
    return s;
  endfunction

  // End of test: idle, memory image against the model, statistics.
  function void final_checks();
    longint unsigned pg[$];
    int unsigned bad = 0;
    int unsigned npg = pip_model_dpi_pkg::pip_model_mem_num_pages(ctx.mh);
    for (int unsigned i = 0; i < npg; i++)
    pg.push_back(pip_model_dpi_pkg::pip_model_mem_page(ctx.mh, i));
    begin
      longint unsigned apg[$];
      mem.pages(apg);
      foreach (apg[i]) if (!(apg[i] inside {pg})) pg.push_back(apg[i]);
    end
    foreach (pg[i]) begin
      for (int unsigned b = 0; b < 4096; b++) begin
        longint unsigned a = (pg[i] << 12) + longint'(b);
        int unsigned m = pip_model_dpi_pkg::pip_model_mem_read8(ctx.mh, a);
        if (mem.read8(a) != 8'(m)) begin
          if (bad < 4) tb_log::error($sformatf("memory %h = %h, model %h", a, mem.read8(a), m));
          bad++;
        end
      end
    end
    if (ctx.n_commit == 0) tb_log::error("bench: nothing was committed");
    tb_log::info($sformatf(
                 "%0d programs, %0d dispatched (%0d memory), %0d committed, %0d retired",
                 n_programs,
                 ctx.n_disp,
                 ctx.n_mem_disp,
                 ctx.n_commit,
                 ctx.n_retired
                 ));
    tb_log::info($sformatf(
                 "traps %0d (partial k > vstart %0d), flushes %0d, killed %0d (%0d %s",
                 ctx.n_trap,
                 ctx.n_partial_k,
                 ctx.n_flush,
                 ctx.n_killed,
                 ctx.n_killed_rd,
                 "loads with reads in flight)"
                 ));
    tb_log::info($sformatf(
                 "AR %0d, AW %0d, R beats %0d, max reads/writes out %0d/%0d, %s %0d",
                 ctx.n_ar,
                 ctx.n_aw,
                 ax.r_beats,
                 ax.max_rd,
                 ax.max_wr,
                 "max read beats out",
                 ax.max_rd_beats
                 ));
    tb_log::info($sformatf(
                 "tokens %0d, VRF compares %0d, bus errors %0d (slave: %0d read, %0d %s",
                 ctx.n_tokens,
                 wb.n_vrf_checks,
                 ctx.n_buserr,
                 axi.n_rerr,
                 axi.n_werr,
                 "write)"
                 ));
    tb_log::info($sformatf(
                 "hazard blocks %0d, hold-offs %0d, ordering handshakes %0d (%0d %s",
                 hz.n_block,
                 hz.n_hold,
                 ctx.n_ord,
                 ord.n_wait_cycles,
                 "cycles waiting)"
                 ));
    tb_log::info($sformatf(
                 "index queries %0d, answered wait %0d (%0d only for an entry loaded %s)",
                 hz.n_ixq,
                 hz.n_ixq_wait,
                 hz.n_ixq_load,
                 "in their cycle"
                 ));
    tb_log::info($sformatf(
                 "translations %0d (%0d faulting), memory pages compared %0d",
                 xl.n_req,
                 xl.n_fault,
                 pg.size()
                 ));
    if (n_gen_sld + n_gen_sst + n_gen_fof + n_gen_refused != 0) begin
      tb_log::info($sformatf(
                   "generated: %0d strided loads, %0d strided stores, %0d vleff (%0d %s",
                   n_gen_sld,
                   n_gen_sst,
                   n_gen_fof,
                   n_gen_refused,
                   "candidates refused by the built classes)"
                   ));
      begin
        string ks = "strides:";
        string kn[8] = '{
            "0",
            "+EEW",
            "-EEW",
            "small",
            ">page",
            "<-page",
            "large",
            "not a multiple of EEW"
        };
        foreach (kn[k]) ks = {ks, $sformatf(" %s %0d", kn[k], n_gen_kind[k])};
        tb_log::info(ks);
      end
    end
    tb_log::info($sformatf(
                 "element reads %0d (%0d device), element writes %0d (%0d W beats checked), %s %0d",
                 ctx.n_nar,
                 ctx.n_nar_dev,
                 ctx.n_naw,
                 ctx.n_nw_checked,
                 "strided traps",
                 ctx.n_elem_trap
                 ));
    tb_log::info($sformatf(
                 "group bursts of dense stores without an active element %0d", ctx.n_grp_idle));
    tb_log::info($sformatf(
                 "strided loads killed with element reads in flight %0d (%0d %s",
                 ctx.n_killed_rd_elem,
                 ctx.n_flush_rd,
                 "flushes aimed at them)"
                 ));
    tb_log::info($sformatf("loads flushed after their read data had arrived %0d", ctx.n_flush_back
                 ));
    if (n_gen_ild + n_gen_ist != 0) begin
      string ks = "index patterns:";
      string kn[7] = '{
          "small",
          "large",
          "page-crossing",
          "duplicates",
          "ascending",
          "descending",
          "permutation"
      };
      tb_log::info($sformatf(
                   "generated: %0d indexed loads, %0d indexed stores (%0d ordered), %s %0d, %s %0d",
                   n_gen_ild,
                   n_gen_ist,
                   n_gen_ix_ord,
                   "top-bit index values",
                   n_gen_ix_neg,
                   "with a misaligned element",
                   n_gen_ix_mis
                   ));
      foreach (kn[k]) ks = {ks, $sformatf(" %s %0d", kn[k], n_gen_ix_kind[k])};
      tb_log::info(ks);
      ks = "index EEW x data EEW:";
      foreach (n_gen_ix_eew[k]) begin
        ks = {ks, $sformatf(" %0d/%0d:%0d", 8 << (k / 4), 8 << (k % 4), n_gen_ix_eew[k])};
      end
      tb_log::info(ks);
    end
    tb_log::info($sformatf(
                 "indexed: %0d index sets learned (%0d after a late older writer), %0d index %s",
                 ctx.n_ix_learned,
                 ctx.n_ix_late,
                 vrf.n_gnt[2],
                 "reads granted"
                 ));
    tb_log::info($sformatf(
                 "indexed: %0d element reads, %0d element writes (%0d %s), %0d traps, %0d B %s",
                 ctx.n_ix_nar,
                 ctx.n_ix_naw,
                 ctx.n_ix_dup,
                 "to an address written before by the same store",
                 ctx.n_ix_trap,
                 ax.n_b_reorder,
                 "responses returned before an older outstanding write's"
                 ));
    tb_log::info($sformatf(
                 "vleff: %0d trims (%0d flushed younger entries), %0d traps; %s %0d",
                 ctx.n_trim,
                 ctx.n_trim_flush,
                 ctx.n_fof_trap,
                 "page-table changes held until idle",
                 ctx.n_fix_held
                 ));
  endfunction
endclass : lsu_env
