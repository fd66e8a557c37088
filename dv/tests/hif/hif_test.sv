// Test of pip_hif: random dispatch, resolution, commit, flush, issue, quiesce and reset
// against the cycle model hif_ref and the host contract checks of hif_host.
//
// Responders: the decoder is the real pip_dec (+dec=rtl, killed by o_kill_*) or a two-cycle
// model pipeline of the reference model's decode with every class built (+dec=model: memory
// instructions of every kind, fault-only-first trims; it is never killed, so the IB must drop
// the records of killed entries itself); hif_lsu for the LSU front end; the scheduler takes
// issues with a random i_iss_ready (long stalls fill the IB to full) and reports i_sb_empty
// from its own executing count; the VRF raises i_vrf_init_done a random number of cycles after
// each reset. Inputs change 1 time unit after the rising edge; outputs are checked at the
// falling edge. Plusargs: +n=<instructions> (default 4000), +dec=rtl|model, +flush=<pct>,
// +quiesce=<0|1>, +reset=<0|1>, +fill=<0|1> (long scheduler stalls).
class hif_test;

  localparam int BUILT = int'(pip_pkg::CLS_BUILT);

  virtual hif_if vif;
  hif_ref ibm;
  hif_host host;
  hif_lsu lsu;
  sched_gen gen;
  int h;
  longint now;
  int unsigned errors;
  // knobs
  int unsigned n_insn;
  bit use_model;
  bit do_quiesce;
  bit do_reset;
  bit do_fill;
  // responder state
  bit rst_req;
  int init_left;
  bit md0_valid;
  pip_pkg::pip_tag_t md0_tag;
  pip_pkg::pip_dec_t md0;
  bit md1_valid;
  pip_pkg::pip_tag_t md1_tag;
  pip_pkg::pip_dec_t md1;
  bit md2_valid;
  pip_pkg::pip_tag_t md2_tag;
  pip_pkg::pip_dec_t md2;
  longint exec_done[$];  // completion cycles of issued instructions
  int unsigned iss_pct;
  int quiesce_left;
  int unsigned n_resets;
  int unsigned n_quiesce_ack;
  int unsigned n_ready_low_init;
  int unsigned n_ready_low_quiesce;
  int unsigned n_mem_idle;

  function new(virtual hif_if vif_i);
    string dec;
    vif = vif_i;
    if (!$value$plusargs("n=%d", n_insn)) n_insn = 4000;
    if (!$value$plusargs("dec=%s", dec)) dec = "rtl";
    if (!$value$plusargs("quiesce=%d", do_quiesce)) do_quiesce = 1'b0;
    if (!$value$plusargs("reset=%d", do_reset)) do_reset = 1'b0;
    if (!$value$plusargs("fill=%d", do_fill)) do_fill = 1'b0;
    use_model = dec == "model";
    h = pip_model_dpi_pkg::pip_model_new_cfg();
    if (h < 0) $fatal(1, "TEST FAILED: reference model rejects the configuration");
    if (!use_model) pip_model_dpi_pkg::pip_model_set_built_classes(h, BUILT);
    gen  = new(h, 1'b1, 0);  // no segment accesses: the scheduler bench draws those
    ibm  = new(vif);
    lsu  = new(vif);
    host = new(vif, lsu, gen, h);
    if (!$value$plusargs("flush=%d", host.flush_pct)) host.flush_pct = 3;
    host.q_left = int'(n_insn);
    iss_pct = 70;
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 25) $display("%0t hif_test: %s", $time, what);
  endfunction

  // Responders' state at a rising edge.
  function void edge_update();
    if (!vif.rst_n) begin
      md1_valid = 1'b0;
      md2_valid = 1'b0;
      exec_done.delete();
      init_left = 3 + $urandom_range(int'(pip_pkg::BANK_ROWS));
      host.reset();
      return;
    end
    md2_valid = md1_valid;
    md2_tag = md1_tag;
    md2 = md1;
    md1_valid = md0_valid;
    md1_tag = md0_tag;
    md1 = md0;
    for (int i = exec_done.size() - 1; i >= 0; i--) if (exec_done[i] <= now) exec_done.delete(i);
    if (init_left > 0) init_left--;
  endfunction

  function void drive(bit gen_on);
    vif.rst_n = !rst_req;
    vif.use_model_dec = use_model;
    vif.mdec_valid = md2_valid;
    vif.mdec_tag = md2_tag;
    vif.mdec = md2;
    vif.vrf_init_done = init_left == 0;
    vif.sb_empty = exec_done.size() == 0;
    vif.lsu_idle = lsu.idle();
    // scheduler: long stalls fill the IB
    if (now % 400 == 0) iss_pct = (do_fill && chance(50)) ? 0 : $urandom_range(100, 30);
    vif.iss_ready = chance(iss_pct);
    // quiesce phases
    if (do_quiesce) begin
      if (quiesce_left > 0) quiesce_left--;
      else if (chance(1)) quiesce_left = 10 + $urandom_range(150);
    end
    vif.quiesce_req = quiesce_left > 0;
    host.observe();
    lsu.drive();
    host.act(gen_on);
  endfunction

  function void end_of_cycle();
    bit iss_fire;
    ibm.check();
    ibm.update_sample();
    md0_valid = vif.rst_n && vif.dec_valid;
    if (md0_valid) begin
      md0_tag = vif.dec_tag;
      md0 = pip_model_dpi_pkg::pip_model_decode_disp(h, vif.dec_disp);
    end
    iss_fire = vif.rst_n && vif.iss_valid && vif.iss_ready;
    if (iss_fire) exec_done.push_back(now + 1 + longint'($urandom_range(30)));
    host.observe_issue();
    lsu.observe(iss_fire, vif.iss_tag);
    if (vif.rst_n) begin
      if (vif.quiesce_ack) n_quiesce_ack++;
      if (!vif.disp_ready && !vif.vrf_init_done) n_ready_low_init++;
      if (!vif.disp_ready && vif.quiesce_req) n_ready_low_quiesce++;
      if (vif.mem_idle) n_mem_idle++;
    end
  endfunction

  task cycle(bit gen_on);
    @(posedge vif.clk);
    now++;
    lsu.now = now;
    ibm.update();
    edge_update();
    #1;
    drive(gen_on);
    @(negedge vif.clk);
    end_of_cycle();
  endtask

  task run();
    int unsigned idle;
    rst_req = 1'b1;
    vif.disp_valid = 1'b0;
    vif.commit_valid = 1'b0;
    vif.flush_valid = 1'b0;
    vif.mres_valid = 1'b0;
    vif.mfe_ready = 1'b0;
    vif.iss_ready = 1'b0;
    vif.quiesce_req = 1'b0;
    vif.rst_n = 1'b0;
    repeat (3) cycle(1'b0);
    rst_req = 1'b0;
    while (host.q_left > 0 && now < 100 * longint'(n_insn)) begin
      if (do_reset && n_resets < 2 && host.n_disp >= (n_resets + 1) * n_insn / 3) begin
        n_resets++;
        rst_req = 1'b1;
        cycle(1'b0);
        cycle(1'b0);
        rst_req = 1'b0;
      end
      cycle(1'b1);
    end
    // drain: the host commits or flushes everything, the IB empties
    quiesce_left = 0;
    do_quiesce = 1'b0;
    idle = 0;
    while ((host.q.size() > 0 || ibm.occupancy() > 0 || !lsu.idle()) && idle < 20000) begin
      cycle(1'b0);
      idle++;
    end
    if (host.q_left > 0 || host.q.size() > 0 || ibm.occupancy() > 0) begin
      fail($sformatf(
           "no progress: %0d instructions in flight, %0d not dispatched", host.q.size(), host.q_left
           ));
    end
    repeat (5) cycle(1'b0);
    errors += ibm.errors + host.errors;
    $display("hif_test: %0d dispatched, %0d resolutions, %0d commits, %0d issued, %0d partial,",
             host.n_disp, host.n_resol, host.n_commit, host.n_issue, host.n_partial);
    $display("hif_test: %0d trims, %0d illegal flushed; flushes %0d (oldest %0d youngest %0d",
             host.n_trim, host.n_illegal, host.n_flush, host.n_flush_kind[0], host.n_flush_kind[1]);
    $display("hif_test:   middle %0d disp_tag %0d after trap/trim %0d, %0d with a commit)",
             host.n_flush_kind[2], host.n_flush_kind[3], host.n_flush_kind[4],
             host.n_flush_with_commit);
    $display("hif_test: LSU %0d accepted, %0d resolved (%0d traps, %0d trims), %0d stale",
             lsu.n_accept, lsu.n_resol, lsu.n_trap, lsu.n_trim, lsu.n_stale);
    $display("hif_test: %0d cycles full, %0d empty; ready low %0d in init, %0d in quiesce;",
             ibm.n_full_cycles, ibm.n_empty_cycles, n_ready_low_init, n_ready_low_quiesce);
    $display("hif_test:   %0d quiesce-ack and %0d memory-idle cycles, %0d resets, %0d errors",
             n_quiesce_ack, n_mem_idle, n_resets, errors);
    if (host.n_issue < n_insn / 4 || host.n_flush_kind[0] == 0 || host.n_flush_kind[1] == 0 ||
        host.n_flush_kind[3] == 0 || host.n_flush_with_commit == 0 || lsu.n_resol == 0 ||
        host.n_partial == 0 || n_ready_low_init == 0 ||
        (do_fill && ibm.n_full_cycles == 0) || (do_quiesce && n_quiesce_ack == 0) ||
        (do_reset && n_resets != 2) || (use_model && host.n_trim == 0)) begin
      fail("stimulus too thin");
    end
  endtask
endclass
