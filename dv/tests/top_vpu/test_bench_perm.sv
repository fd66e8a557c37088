// test_bench_perm: permute-unit rates at Edge-DSP (architecture, "Targets"; permute
// specification, "Credits, throughput and latency"). Each phase runs N back-to-back
// independent instructions of one operation at SEW 32, vl = VLMAX, unmasked, tail agnostic
// unless noted, operands resident (test_bench::load_registers), vs2 = v8, vd alternating v16
// and v24 (vs1 = v4 for the mask of vcompress and the indices of vrgather), and measures EG per
// cycle in steady state from the completions (test_bench::cpl_rate, records SKIP .. N - SKIP -
// 1): destination EGs per instruction for slides and gathers, source EGs for vcompress.
// Figures and targets:
// - vslidedown.vx, vslideup.vx, vslide1up.vx, vslide1down.vx at LMUL 8: >= 0.9 EG per cycle;
// - vcompress.vm at LMUL 8: >= 0.5, tail agnostic and (vcompress_tu) tail undisturbed;
// - vrgather.vv at LMUL 1: against the rate the permute specification derives ("Read rate":
//   n x (1 + NSRC) steps for n destination EGs, NSRC = source EGs), 1 / (1 + NSRC).
// The scoreboard checks every result against the model, as in every test.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench_perm extends test_bench;
  localparam int unsigned N = 16;
  localparam int unsigned SKIP = 3;
  localparam int unsigned EGS = pip_pkg::EGS_PER_REG;

  function new();
    super.new();
    name = "bench_perm";
  endfunction

  virtual function string prepare();
    e.init_data();
    return "";
  endfunction

  // One phase: n instructions f6/f3 with scalar opa at LMUL 2^l2; target in EG per cycle.
  task automatic phase(string what, logic [5:0] f6, logic [2:0] f3, int l2, logic [63:0] opa,
                       bit vta, int unsigned egs_per_insn, real target);
    host_seq s = new();
    sb_ent v[$];
    logic [2:0] lm = host_isa::lmul_enc(l2);
    int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, lm);
    real rate;
    for (int unsigned i = 0; i < N; i++) begin
      void'(s.add_vec(
          what,
          host_isa::opv(
              f6, f3, 1, 8, 4, (i % 2 == 0) ? 16 : 24
          ),
          opa,
          pip_isa_pkg::SEW_32,
          lm,
          vl,
          0,
          0,
          vta
      ));
    end
    e.host.load(s);
    e.wait_idle();
    take_done(N, v);
    if (v.size() != N) begin
      add_fail($sformatf("%s: %0d of %0d records", what, v.size(), N));
      return;
    end
    rate = cpl_rate(v, SKIP, real'(egs_per_insn));
    tb_log::info($sformatf(
                 "%s: %0d instructions, issue of the first in %0d, completion of the last in %0d",
                 what,
                 N,
                 v[0].alloc_cyc,
                 v[N-1].cpl_cyc
                 ));
    figure({"perm_", what, "_eg_per_cycle"}, rate, target, 1);
  endtask

  virtual task body();
    int unsigned egs8 = 8 * EGS;
    load_registers();
    e.sb.keep_done = 1;
    phase("vslidedown_vx_lmul8", pip_isa_pkg::F6_VSLIDEDOWN, pip_isa_pkg::F3_OPIVX, 3, 64'd3, 1,
          egs8, 0.9);
    phase("vslideup_vx_lmul8", pip_isa_pkg::F6_VSLIDEUP, pip_isa_pkg::F3_OPIVX, 3, 64'd3, 1, egs8,
          0.9);
    phase("vslide1up_vx_lmul8", pip_isa_pkg::F6_VSLIDE1UP, pip_isa_pkg::F3_OPMVX, 3, 64'd5, 1, egs8,
          0.9);
    phase("vslide1down_vx_lmul8", pip_isa_pkg::F6_VSLIDE1DOWN, pip_isa_pkg::F3_OPMVX, 3, 64'd5, 1,
          egs8, 0.9);
    phase("vcompress_vm_lmul8", pip_isa_pkg::F6_VCOMPRESS, pip_isa_pkg::F3_OPMVV, 3, 64'd0, 1, egs8,
          0.5);
    phase("vcompress_tu_vm_lmul8", pip_isa_pkg::F6_VCOMPRESS, pip_isa_pkg::F3_OPMVV, 3, 64'd0, 0,
          egs8, 0.5);
    phase("vrgather_vv_lmul1", pip_isa_pkg::F6_VRGATHER, pip_isa_pkg::F3_OPIVV, 0, 64'd0, 1, EGS,
          1.0 / real'(1 + EGS));
  endtask
endclass : test_bench_perm
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
