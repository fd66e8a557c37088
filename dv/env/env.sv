// env: the top-level verification environment of pip_top. It builds the agents (host with
// its scalar arithmetic port, AXI slave, translation, APB), the monitors, the scoreboard
// with its reference model and
// the coverage, initializes memory, page table, faults and error ranges identically in the
// agents and the model, and runs everything in one cycle loop: right after each rising edge
// the monitors report the cycle that ended (completions, probes, host events, AXI), then
// the agents drive the next cycle. It also drives reset (at start and under traffic).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class env;
  // Classes of the decoder's built set (doc/units/dec.rst, "Built classes").
  localparam int unsigned BUILT_CLASSES = int'(pip_pkg::CLS_BUILT);

  env_cfg                 cfg;
  virtual tb_clk_if       cvif;
  virtual tb_host_if      hvif;
  virtual tb_axi_if       avif;
  virtual tb_xlate_if     xvif;
  virtual tb_apb_if       pvif;
  virtual tb_wb_probe_if  wvif;
  virtual tb_vrf_probe_if rvif;
  virtual tb_bus_probe_if bvif;

  int                     h;  // reference model (scoreboard)
  int                     hdec;  // reference model used as decoder by the sequences
  axi_mem                 mem;
  axi_slave               axi;
  axi_monitor             axi_mon;
  xlate_table             tbl;
  xlate_agent             xl;
  apb_driver              apb;
  host_driver             host;
  host_monitor            host_mon;
  host_sreq_driver        sreq_drv;
  host_sreq_monitor       sreq_mon;
  probe_monitor           probe_mon;
  scoreboard              sb;
  coverage                cov;
  env_hooks               hooks;

  longint unsigned        cyc;
  int unsigned            rst_hold;

  function new(env_cfg c, virtual tb_clk_if cv, virtual tb_host_if hv, virtual tb_axi_if av,
               virtual tb_xlate_if xv, virtual tb_apb_if pv);
    cfg  = c;
    cvif = cv;
    hvif = hv;
    avif = av;
    xvif = xv;
    pvif = pv;
  endfunction

  // Returns an empty string, or why the environment cannot run.
  function string build();
    wvif = tb_probe_pkg::g_wb_vif;
    rvif = tb_probe_pkg::g_vrf_vif;
    bvif = tb_probe_pkg::g_bus_vif;
    if (!cfg.ports_only) begin
      if (wvif == null) return "writeback probe not bound (no pip_wb in pip_top)";
      if (rvif == null) return "VRF probe not bound (no pip_vrf_ctrl in pip_top)";
      if (bvif == null) return "bus-error probe not bound (no pip_ctrl in pip_top)";
    end
    h = pip_model_dpi_pkg::pip_model_new_cfg();
    hdec = pip_model_dpi_pkg::pip_model_new_cfg();
    if (h < 0 || hdec < 0) return "reference model rejects the configuration";
    pip_model_dpi_pkg::pip_model_set_built_classes(h, int'(BUILT_CLASSES));
    pip_model_dpi_pkg::pip_model_set_built_classes(hdec, int'(BUILT_CLASSES));
    mem = new();
    tbl = new();
    tbl.cacheable = cfg.cacheable;
    axi = new(avif, cvif, cfg, mem);
    axi_mon = new(avif, cvif, tbl);
    xl = new(xvif, cvif, cfg, tbl);
    apb = new(pvif, cvif);
    hooks = new(h, tbl, mem, axi, BUILT_CLASSES);
    cov = new();
    sb = new(h, cfg, cov);
    sb.axi = axi;
    sb.axi_mon = axi_mon;
    axi_mon.keep_wfull = 1;
    sb.xl = xl;
    sb.hooks = hooks;
    sreq_drv = new(hvif, cvif, cfg);
    sreq_mon = new(hvif, cvif, cfg);
    host = new(hvif, cvif, cfg, hooks, sreq_drv);
    host_mon = new(hvif, cvif, sb);
    // Port-only mode: no probe monitor; the scoreboard checks what the ports show.
    if (!cfg.ports_only) probe_mon = new(wvif, rvif, bvif, cvif, sb);
    return "";
  endfunction

  // ---- system state shared by the agents and the model
  function longint unsigned data_end();
    return cfg.data_base + longint'(cfg.data_pages) * 4096;
  endfunction

  // Random bytes in the data region, zeros in the dump area after it.
  function void init_data();
    for (longint unsigned a = cfg.data_base; a < data_end(); a += 4) begin
      int unsigned v = $urandom;
      for (int j = 0; j < 4; j++) hooks.init8(a + longint'(j), 8'(v >> (8 * j)));
    end
  endfunction

  // FP special values (host_isa) in p percent of the data region's 8-byte words: two
  // binary32 values or one binary64 value each, so that vector loads bring NaNs, infinities,
  // subnormals and zeros into the register file.
  function void init_fp_data(int unsigned p);
    for (longint unsigned a = cfg.data_base; a < data_end(); a += 8) begin
      logic [63:0] v;
      logic [63:0] w;
      if (($urandom % 100) >= p) continue;
      v = host_isa::fp_value(64);
      if ($urandom % 2 != 0) begin
        v = host_isa::fp_value(32);
        w = host_isa::fp_value(32);
        v = {w[31:0], v[31:0]};
      end
      for (int j = 0; j < 8; j++) hooks.init8(a + longint'(j), v[8*j+:8]);
    end
  endfunction

  // Loads a memory image (<address> <data> per 8-byte word, doc/units/programs.rst).
  function string load_image(string path);
    int fd = $fopen(path, "r");
    logic [63:0] a;
    logic [63:0] d;
    if (fd == 0) return $sformatf("cannot open memory image %s", path);
    while ($fscanf(
        fd, " %h %h", a, d
    ) == 2) begin
      for (int j = 0; j < 8; j++) hooks.init8(a + longint'(j), d[8*j+:8]);
    end
    $fclose(fd);
    return "";
  endfunction

  // Random page map, device pages, faults and error ranges of the data region.
  function void init_system();
    int unsigned np = cfg.data_pages;
    longint unsigned base_vpn = cfg.data_base >> 12;
    if (cfg.remap) begin
      longint unsigned perm[$];
      for (int unsigned i = 0; i < np; i++) perm.push_back(base_vpn + 64'h100 + longint'(i));
      perm.shuffle();
      for (int unsigned i = 0; i < np; i++) begin
        // Physical pages 256 pages above the virtual ones, in random order; the data of a
        // virtual page moves with it.
        for (int unsigned b = 0; b < 4096; b++) begin
          longint unsigned va = ((base_vpn + longint'(i)) << 12) + longint'(b);
          hooks.init8((perm[i] << 12) + longint'(b), mem.read8(va));
        end
        tbl.map[base_vpn+longint'(i)] = perm[i];
        pip_model_dpi_pkg::pip_model_map_page(h, (base_vpn + longint'(i)) << 12, perm[i] << 12);
      end
    end
    for (int unsigned k = 0; k < cfg.device_pages; k++) begin
      int unsigned k_pg = $urandom % np;
      tbl.device[base_vpn+longint'(k_pg)] = 1;
    end
    for (int unsigned k = 0; k < cfg.fault_pages; k++) begin
      int unsigned k_pg = $urandom % np;
      longint unsigned vpn = base_vpn + longint'(k_pg);
      xlate_table::fault_e f = ($urandom % 2 != 0) ? xlate_table::FAULT_PAGE :
          xlate_table::FAULT_ACCESS;
      case ($urandom % 3)
        0: tbl.fault_ld[vpn] = f;
        1: tbl.fault_st[vpn] = f;
        default: begin
          tbl.fault_ld[vpn] = f;
          tbl.fault_st[vpn] = f;
        end
      endcase
      hooks.set_model_fault(vpn);
    end
    cfg.ld_flt_pages.delete();
    foreach (tbl.fault_ld[vpn]) cfg.ld_flt_pages.push_back(vpn << 12);
    cfg.st_flt_pages.delete();
    foreach (tbl.fault_st[vpn]) cfg.st_flt_pages.push_back(vpn << 12);
    // With faulting pages, two pages above the data region that no access of the region
    // touches: the first readable (a fixed byte pattern in both memories), the second with a
    // load page fault. Fault-only-first segment loads placed across their boundary trim there;
    // nothing traps on the second page, so its fault is never repaired.
    cfg.fof_trim_page = 0;
    if (cfg.fault_pages != 0) begin
      longint unsigned g = data_end() >> 12;
      for (int unsigned b = 0; b < 4096; b++) begin
        hooks.init8((tbl.ppn_of(g) << 12) + longint'(b), 8'((b * 37 + 11) & 255));
      end
      tbl.fault_ld[g+1] = xlate_table::FAULT_PAGE;
      hooks.set_model_fault(g + 1);
      cfg.fof_trim_page = (g + 1) << 12;
    end
    for (int unsigned k = 0; k < cfg.err_ranges; k++) begin
      // Whole beats, physical, inside the data region as the VPU sees it.
      longint unsigned bytes = longint'(pip_pkg::AXI_STRB_W);
      int unsigned k_pg = $urandom % np;
      int unsigned k_beats = $urandom % cfg.err_beats;
      longint unsigned pa = tbl.ppn_of(base_vpn + longint'(k_pg)) << 12;
      longint unsigned lo = pa + bytes * (longint'($urandom) % (4096 / bytes));
      longint unsigned hi = lo + bytes * (1 + longint'(k_beats)) - 1;
      axi_err_range r = new(lo, hi, ($urandom % 2 != 0) ? 2'b10 : 2'b11);
      axi.errs.push_back(r);
      pip_model_dpi_pkg::pip_model_add_bus_error(h, lo, hi, int'(r.resp));
    end
  endfunction

  // ---- reset
  function void request_reset(int unsigned cycles);
    rst_hold = cycles;
  endfunction

  // ---- the cycle loop
  task run();
    host.drive_idle();
    sreq_drv.drive_idle();
    axi.drive_idle();
    apb.step();
    forever begin
      @(posedge cvif.clk);
      cyc = cvif.cycle;
      sb.cyc = cyc;
      host_mon.sample_cpl();
      if (probe_mon != null) probe_mon.sample();
      host_mon.sample_rest();
      sreq_mon.sample(cyc);
      if (sreq_mon.fp_rsp_now) sb.on_sreq_fp_rsp();
      axi_mon.sample();
      sb.write_tick();
      host.step(cyc);
      sreq_drv.step(cyc);
      axi.step(cyc);
      xl.step(cyc);
      apb.step();
      if (rst_hold != 0) begin
        cvif.rst_n <= 1'b0;
        rst_hold--;
      end else begin
        cvif.rst_n <= 1'b1;
      end
      if (cyc > cfg.max_cycles) begin
        tb_log::finish($sformatf(
                       "watchdog: %0d cycles (%0d dispatched, %0d completed, %0d in flight)",
                       cyc,
                       host.n_disp,
                       host.n_cpl,
                       host.inflight()
                       ));
      end
    end
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge cvif.clk);
  endtask

  // Waits until the host has nothing left (vector program and scalar arithmetic requests) and
  // the memory port is quiet. Once the host is idle, the memory port must become quiet within
  // 5000 cycles.
  task wait_idle();
    int unsigned quiet_wait = 0;
    forever begin
      @(posedge cvif.clk);
      if (!host.idle() || !sreq_drv.idle() || !cvif.rst_n || rst_hold != 0) begin
        quiet_wait = 0;
        continue;
      end
      if (axi.rd_outstanding() == 0 && axi.wr_outstanding() == 0 && xl.outstanding() == 0) break;
      if (++quiet_wait == 5000) begin
        tb_log::error($sformatf(
                      {
                        "every instruction completed, but after 5000 cycles %0d AXI reads, ",
                        "%0d AXI writes (%0d W beats without AW), %0d translations outstanding"
                      },
                      axi.rd_outstanding(),
                      axi.wr_outstanding(),
                      axi.w_early.size(),
                      xl.outstanding()
                      ));
        break;
      end
    end
    wait_cycles(4);
  endtask

  function void report();
    tb_log::info($sformatf(
                 {
                   "host: %0d dispatched, %0d committed, %0d completed, %0d illegal traps, %0d ",
                   "memory traps, %0d random flushes, %0d killed, %0d ordering, %0d quiesce"
                 },
                 host.n_disp,
                 host.n_commit,
                 host.n_cpl,
                 host.n_illegal,
                 host.n_memtrap,
                 host.n_rflush,
                 host.n_killed,
                 host.n_ord,
                 host.n_quiesce
                 ));
    tb_log::info($sformatf(
                 {
                   "axi: %0d reads (%0d beats, %0d errored), %0d writes (%0d beats, %0d ",
                   "errored); xlate: %0d requests, %0d faults, %0d repaired"
                 },
                 axi.n_rd,
                 axi.r_beats,
                 axi.n_rerr,
                 axi.n_wr,
                 axi.w_beats,
                 axi.n_werr,
                 xl.n_req,
                 xl.n_fault,
                 hooks.n_fix
                 ));
    tb_log::info($sformatf(
                 {
                   "scalar port driver: %0d queued, %0d sent, %0d offers withdrawn, %0d lost ",
                   "to resets, %0d not accepted"
                 },
                 sreq_drv.n_queued,
                 sreq_drv.n_sent,
                 sreq_drv.n_dropped,
                 sreq_drv.n_lost,
                 sreq_drv.n_timeout
                 ));
  endfunction
endclass : env
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
