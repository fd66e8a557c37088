// test_bench_vle: back-to-back vle32.v at LMUL 8 against a fixed 40-cycle memory: R channel
// busy cycles over all cycles in steady state (target >= 0.85, requirements use case 1).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench_vle extends test_bench;
  localparam int unsigned N = 48;

  function new();
    super.new();
    name = "bench_vle";
  endfunction

  virtual function string prepare();
    e.init_data();
    return "";
  endfunction

  virtual task body();
    host_seq s = new();
    int unsigned vls = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_8);
    int unsigned nb;
    int unsigned i0;
    int unsigned i1;
    e.axi.record_r = 1;
    for (int unsigned i = 0; i < N; i++) begin
      void'(s.add_vec(
          "vle32",
          host_isa::mem(
              0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, 8 * (i % 4)
          ),
          cfg.data_base + longint'(i) * pip_cfg_pkg::VLEN,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_8,
          vls
      ));
    end
    e.host.load(s);
    e.wait_idle();
    nb = e.axi.r_cycles.size();
    if (nb < 16) begin
      fails = $sformatf("only %0d read beats", nb);
      return;
    end
    i0 = nb / 8;
    i1 = nb - nb / 8 - 1;
    figure("vle32_lmul8_r_busy", real'(i1 - i0) / real'(e.axi.r_cycles[i1] - e.axi.r_cycles[i0]),
           0.85, 1);
  endtask
endclass : test_bench_vle
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
