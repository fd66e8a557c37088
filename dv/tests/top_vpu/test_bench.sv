// test_bench: base of the Edge-DSP benchmarks (architecture, section 12). Memory has a fixed
// latency and no backpressure, the host dispatches every cycle and commits at once. Each
// benchmark prints one line per figure, `BENCH <name> <figure> target <target>`, and fails
// when a target is missed. The scoreboard checks every result as in any other test.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench extends test_base;
  string fails = "";

  function new();
    super.new();
    name = "bench";
  endfunction

  virtual function void configure();
    cfg.lat_min = 40;
    cfg.lat_max = 40;
    cfg.reorder = 0;
    cfg.disp_gap_pct = 0;
    cfg.cdly_min = 0;
    cfg.cdly_max = 0;
    cfg.x_dly_min = 1;
    cfg.x_dly_max = 1;
    cfg.max_inflight = 1000;
    cfg.p_masked = 0;
  endfunction

  // Prints a figure; at_least: the target is a lower bound, else an upper bound.
  function void figure(string what, real value, real target, bit at_least);
    bit ok = at_least ? (value >= target) : (value <= target);
    $display("BENCH %s %0.3f target %s%0.3f", what, value, at_least ? ">=" : "<=", target);
    if (!ok) begin
      fails = {
        fails,
        (fails == "") ? "" : "; ",
        $sformatf("%s %0.3f misses %s%0.3f", what, value, at_least ? ">=" : "<=", target)
      };
    end
  endfunction

  // Random values in v0..v31 (vmv.v.x at SEW 64, then vid.v-based variation at SEW 8), then
  // waits until they completed: the operands are resident before a measurement starts.
  task load_registers();
    host_seq s = new();
    for (int r = 0; r < 32; r++) begin
      void'(s.add_vec(
          "vmv.v.x",
          host_isa::opv(
              6'b010111, pip_isa_pkg::F3_OPIVX, 1, 0, 10, r
          ),
          {
            $urandom, $urandom
          },
          pip_isa_pkg::SEW_64,
          pip_isa_pkg::LMUL_1,
          host_isa::vlmax(
              pip_isa_pkg::SEW_64, pip_isa_pkg::LMUL_1)
      ));
      void'(s.add_vec(
          "vadd.vv",
          host_isa::opv(
              6'b000000, pip_isa_pkg::F3_OPIVV, 1, r, 31, r
          ),
          0,
          pip_isa_pkg::SEW_8,
          pip_isa_pkg::LMUL_1,
          host_isa::vlmax(
              pip_isa_pkg::SEW_8, pip_isa_pkg::LMUL_1)
      ));
      if (r == 31) break;
      void'(s.add_vec(
          "vid.v",
          host_isa::opv(
              6'b010100, pip_isa_pkg::F3_OPMVV, 1, 0, int'(5'b10001), 31
          ),
          0,
          pip_isa_pkg::SEW_8,
          pip_isa_pkg::LMUL_1,
          host_isa::vlmax(
              pip_isa_pkg::SEW_8, pip_isa_pkg::LMUL_1)
      ));
    end
    e.host.load(s);
    e.wait_idle();
  endtask

  virtual function string check();
    return fails;
  endfunction
endclass : test_bench
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
