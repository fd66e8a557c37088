// test_bench_vadd: back-to-back independent vadd.vv at SEW 32, LMUL 4, operands resident:
// ARITH0 EG micro-ops (VRF writes) per cycle in steady state, expected 1.0 ("no bubble
// between instructions in a channel", architecture section 4).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench_vadd extends test_bench;
  localparam int unsigned N = 64;
  localparam int unsigned SKIP = 8;

  function new();
    super.new();
    name = "bench_vadd";
  endfunction

  virtual function string prepare();
    e.init_data();
    return "";
  endfunction

  virtual task body();
    host_seq s = new();
    int unsigned vls = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_4);
    longint unsigned t0;
    longint unsigned t1;
    int unsigned n_eg = 0;
    sb_ent v[$];
    load_registers();
    e.sb.keep_done = 1;
    for (int unsigned i = 0; i < N; i++) begin
      void'(s.add_vec(
          "vadd.vv",
          host_isa::opv(
              6'b000000, pip_isa_pkg::F3_OPIVV, 1, 4, 8, 16 + 4 * (i % 4)
          ),
          0,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_4,
          vls
      ));
    end
    e.host.load(s);
    e.wait_idle();
    foreach (e.sb.done[i]) v.push_back(e.sb.done[i]);
    if (v.size() != N) begin
      fails = $sformatf("%0d of %0d vadd records", v.size(), N);
      return;
    end
    // Steady state: from the first write of instruction SKIP to the last write of N-SKIP-1.
    t0 = '1;
    t1 = 0;
    for (int unsigned i = SKIP; i < N - SKIP; i++) begin
      int w;
      if (v[i].wr_cyc.first(w) != 0) begin
        do begin
          if (i == SKIP && v[i].wr_cyc[w] < t0) t0 = v[i].wr_cyc[w];
          if (i == N - SKIP - 1 && v[i].wr_cyc[w] > t1) t1 = v[i].wr_cyc[w];
          n_eg++;
        end while (v[i].wr_cyc.next(
            w
        ) != 0);
      end
    end
    figure("vadd_lmul4_eg_per_cycle", real'(n_eg) / real'(t1 - t0 + 1), 1.0, 1);
  endtask
endclass : test_bench_vadd
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
