// test_base: common flow of the top-level tests. A test sets its knobs (configure), the
// command line overrides them, the environment is built and its cycle loop started, reset
// is applied, the test prepares memory and program (prepare) and runs its body; then the
// scoreboard's final checks run and the single result line is printed.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_base;
  env_cfg cfg;
  env     e;
  string  name = "base";

  function new();
    cfg = new();
  endfunction

  virtual function void configure();
  endfunction

  // Memory, page table and program; returns why the test cannot run, or "".
  virtual function string prepare();
    return "";
  endfunction

  virtual task body();
    e.wait_idle();
  endtask

  // Checks of the test itself after the scoreboard's; returns a failure reason or "".
  virtual function string check();
    return "";
  endfunction

  // The requirements' respin corner cases that the scoreboard counts (doc/test-plan.rst,
  // "Corner cases"), and store_buserr (axi_errors: a store bus-error event whose address the
  // check tells from its burst's AWADDR); each name in cfg.need must have a count above zero
  // in this run.
  function string corner_check();
    string names[5] = '{"flush_load", "partial_write", "dup_store", "sreq_mid", "store_buserr"};
    int unsigned cnt[5];
    string why = "";
    string rest = cfg.need;
    cnt[0] = e.sb.n_flush_ld_rd;
    cnt[1] = e.sb.n_partial_wr;
    cnt[2] = e.sb.n_dup_st_reord;
    cnt[3] = e.sb.n_sreq_mid;
    cnt[4] = e.sb.n_bus_st_ofs;
    tb_log::info($sformatf(
                 "corner cases: flush_load %0d, partial_write %0d, dup_store %0d, %s %0d, %s %0d",
                 cnt[0],
                 cnt[1],
                 cnt[2],
                 "sreq_mid",
                 cnt[3],
                 "store_buserr",
                 cnt[4]
                 ));
    while (rest.len() != 0) begin
      int k = 0;
      string nm;
      bit known = 0;
      while (k < rest.len() && rest[k] != ",") k++;
      nm   = rest.substr(0, k - 1);
      rest = (k < rest.len()) ? rest.substr(k + 1, rest.len() - 1) : "";
      foreach (names[i]) begin
        if (names[i] == nm) begin
          known = 1;
          if (cnt[i] == 0) why = {why, (why == "") ? "" : "; ", "corner case ", nm, " never made"};
        end
      end
      if (!known) why = {why, (why == "") ? "" : "; ", "unknown corner case +need=", nm};
    end
    return why;
  endfunction

  // Coverage database of this test: the file the test runner names (+verilator+coverage+file+),
  // else build/<config>/top_vpu/<test>_<seed>.cov.dat, or /tmp when that folder is not there.
  // The folder is probed by creating the file only when no file is named, so runner runs leave
  // no empty data file behind.
  function void set_coverage_file();
    string path = $sformatf(
        "build/%s/top_vpu/%s_%0d.cov.dat", pip_cfg_pkg::CFG_NAME, name, cfg.seed
    );
    int fd;
    if ($test$plusargs("verilator+coverage+file+")) return;
    fd = $fopen(path, "w");
    if (fd == 0)
      path = $sformatf("/tmp/tb_top_vpu_%s_%s_%0d.cov.dat", pip_cfg_pkg::CFG_NAME, name, cfg.seed);
    else $fclose(fd);
    tb_coverage_file(path);
  endfunction

  task run(virtual tb_clk_if cv, virtual tb_host_if hv, virtual tb_axi_if av,
           virtual tb_xlate_if xv, virtual tb_apb_if pv);
    string why;
    configure();
    cfg.apply_plusargs();
    void'($urandom(cfg.seed));
    set_coverage_file();
    cv.rst_n = 1'b0;
    e = new(cfg, cv, hv, av, xv, pv);
    why = e.build();
    if (why != "") tb_log::finish(why);
    tb_log::info($sformatf(
                 "test %s, configuration %s, seed %0d", name, pip_cfg_pkg::CFG_NAME, cfg.seed));
    e.request_reset(cfg.reset_cycles);
    fork
      e.run();
    join_none
    why = prepare();
    if (why != "") tb_log::finish(why);
    body();
    e.report();
    e.sb.final_check();
    e.sreq_mon.final_check();
    why = check();
    if (why != "") tb_log::error(why);
    why = corner_check();
    if (why != "") tb_log::error(why);
    tb_log::finish();
  endtask
endclass : test_base
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
