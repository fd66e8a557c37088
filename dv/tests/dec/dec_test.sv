// Test sequences of the decoder bench.
//
// +test=opv     every OP-V funct3/funct6/vm and every unary sub-code, crossed with every vtype,
//               then again with every vtype that has a VLMAX and legal register choices
// +test=mem     every vector memory width/mop/lumop/sumop/nf/vm crossed with every vtype, and
//               every width/mop/umop/nf/mew/vm combination once, then with legal registers
// +test=random  random instruction words and snapshots (+n=<count>, default 150000)
// +test=kill    random stream with idle cycles, random kills (tags rewound as the IB does) and
//               two resets under traffic
// Instructions enter one per cycle (the kill test leaves random idle cycles); tags count as
// the IB counts them. Inputs change 1 time unit after the rising edge, outputs are compared at
// the falling edge against dec_check.
class dec_test;

  // Built-class set of the decoder (doc/units/dec.rst, "Built classes").
  localparam logic [3:0] OPV_BUILT = {
    pip_pkg::CLS_BUILT[pip_pkg::CLS_PERM],
    pip_pkg::CLS_BUILT[pip_pkg::CLS_ARITH2],
    pip_pkg::CLS_BUILT[pip_pkg::CLS_ARITH1],
    pip_pkg::CLS_BUILT[pip_pkg::CLS_ARITH0]
  };
  localparam int BUILT = int'(pip_pkg::CLS_BUILT);
  // Classes that the reference model's RVV decode can call legal: all but segment accesses.
  localparam logic [pip_pkg::CLS_SEGMENT-1:0] RVV_CLASSES =
      pip_pkg::CLS_BUILT[pip_pkg::CLS_SEGMENT-1:0];

  localparam int IB_N = int'(pip_cfg_pkg::IB_DEPTH);

  virtual dec_if vif;
  dec_gen gen;
  dec_check chk;
  int h;
  pip_pkg::pip_tag_t tag_cnt;
  int unsigned n_kills;
  int unsigned n_resets;

  function new(virtual dec_if vif_i);
    vif = vif_i;
    h   = pip_model_dpi_pkg::pip_model_new_cfg();
    if (h < 0) $fatal(1, "TEST FAILED: reference model rejects the configuration");
    pip_model_dpi_pkg::pip_model_set_built_classes(h, BUILT);
    gen = new();
    chk = new(vif, h);
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  task cycle();
    @(posedge vif.clk);
    chk.edge_update();
    #1;
  endtask

  task check_cycle();
    @(negedge vif.clk);
    chk.check_outputs();
  endtask

  task reset(int unsigned cycles);
    vif.rst_n      = 1'b0;
    vif.valid      = 1'b0;
    vif.kill_valid = 1'b0;
    for (int unsigned i = 0; i < cycles; i++) begin
      cycle();
      check_cycle();
    end
    vif.rst_n = 1'b1;
    tag_cnt   = '0;
  endtask

  // Plays the generator's queue. gap_pct: idle cycles; kill_pct: kills; reset_at: cycles at
  // which a reset is applied under traffic.
  task play(int unsigned gap_pct, int unsigned kill_pct, int unsigned reset_at[$]);
    int unsigned cyc;
    cyc = 0;
    while (gen.q.size() > 0) begin
      cycle();
      if (reset_at.size() > 0 && cyc == reset_at[0]) begin
        void'(reset_at.pop_front());
        n_resets++;
        vif.rst_n      = 1'b0;
        vif.valid      = 1'b0;
        vif.kill_valid = 1'b0;
        vif.disp       = gen.q[0];
        check_cycle();
        cycle();
        check_cycle();
        vif.rst_n = 1'b1;
        tag_cnt   = '0;
        cyc++;
        continue;
      end
      vif.valid = !chance(gap_pct);
      vif.kill_valid = chance(kill_pct);
      if (vif.kill_valid) begin
        // mostly a recent tag (the IB kills among its entries), sometimes any tag
        vif.kill_tag = chance(80) ? tag_cnt - pip_pkg::pip_tag_t
            '($urandom_range(pip_cfg_pkg::IB_DEPTH - 1)) : pip_pkg::pip_tag_t'($urandom());
        n_kills++;
      end
      vif.tag = tag_cnt;
      if (vif.valid) begin
        vif.disp = gen.q.pop_front();
        tag_cnt++;
      end else begin
        vif.disp = pip_pkg::pip_disp_t'({
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        });
      end
      // the IB gives the killed tag again to the next instruction
      if (vif.kill_valid && int'(pip_pkg::pip_tag_t'(tag_cnt - vif.kill_tag)) < IB_N) begin
        tag_cnt = vif.kill_tag;
      end
      check_cycle();
      cyc++;
    end
    // drain the pipeline
    cycle();
    vif.valid      = 1'b0;
    vif.kill_valid = 1'b0;
    for (int i = 0; i < 4; i++) begin
      check_cycle();
      cycle();
    end
  endtask

  task run();
    string test;
    int unsigned n;
    int unsigned resets[$];
    if (!$value$plusargs("test=%s", test)) test = "opv";
    if (!$value$plusargs("n=%d", n)) n = 150000;
    vif.disp = '0;
    vif.tag = '0;
    vif.kill_tag = '0;
    reset(3);
    case (test)
      "opv": begin
        gen.opv_sweep();
        gen.unary_sweep();
        gen.opv_legal_sweep();
        play(2, 0, resets);
      end
      "mem": begin
        gen.mem_sweep();
        gen.mem_legal_sweep();
        play(2, 0, resets);
      end
      "random": begin
        gen.random_words(n);
        play(10, 0, resets);
      end
      "kill": begin
        gen.random_words(n);
        resets.push_back(n / 3);
        resets.push_back(2 * n / 3);
        play(30, 12, resets);
      end
      default: $fatal(1, "TEST FAILED: unknown +test=%s", test);
    endcase
    chk.summary();
    $display("dec_test: %0d kills, %0d resets under traffic", n_kills, n_resets);
    // A sweep that saw no legal record, or no RVV-legal-but-unbuilt record while its classes
    // include an unbuilt one, did not exercise the comparison; the kill test must have killed
    // records. Every OPV class (ARITH0, ARITH1, ARITH2, PERM) may be built, so the OPV sweep
    // needs unbuilt records only while one of them is not. The random streams (random, kill)
    // draw every class; they need unbuilt records only while a class that RVV 1.0 allows is not
    // built (RVV_CLASSES). Segment accesses are not among those: the reference model's RVV
    // decode makes them illegal in this release (model specification, "Illegal instructions"),
    // so they count as illegal records; dec_gen::random_words still forces legal-shaped ones
    // into every stream.
    if (chk.n_legal == 0 || chk.n_checked < n / 4 ||
        (test == "opv" && !(&OPV_BUILT) && chk.n_rvv_unbuilt == 0) ||
        ((test == "kill" || test == "random") && !(&RVV_CLASSES) && chk.n_rvv_unbuilt == 0) ||
        (test == "kill" && (chk.n_killed == 0 || n_resets != 2))) begin
      chk.fail("stimulus too thin");
    end
  endtask
endclass
