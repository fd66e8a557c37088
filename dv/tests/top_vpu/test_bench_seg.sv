// test_bench_seg: unit-stride segment accesses at memory rate at Edge-DSP (architecture,
// "Targets"; LSU specification, "Segment accesses"), against the fixed 40-cycle memory of
// test_bench. Two phases:
// - N back-to-back vlseg4e32.v at SEW 32, LMUL 1, vl = VLMAX, unmasked, on consecutive memory
//   (each instruction reads the 4 * VLEN / 8 bytes after the previous one), into v0, v4, ..,
//   v28 in turn: R channel busy cycles over all cycles in steady state (the read beats from
//   the eighth of the run to the last eighth, as test_bench_vle), target >= 0.85;
// - N back-to-back vsseg2e32.v at SEW 32, LMUL 2, vl = VLMAX, unmasked, of v8 and v16 in turn
//   (resident registers), on consecutive memory: W beats of the stores per cycle over the port
//   bound of one beat per cycle, from the completions (test_bench::cpl_rate over records
//   SKIP .. N - SKIP - 1), target >= 0.75.
// The scoreboard checks every loaded word and the final memory image against the model.
// While the decoder's built set does not hold the segment class, the accesses resolve as
// illegal instructions and nothing can be measured: the test fails with that reason.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench_seg extends test_bench;
  localparam bit SEG_BUILT = pip_pkg::CLS_BUILT[pip_pkg::CLS_SEGMENT];
  localparam int unsigned N = 48;
  localparam int unsigned NS = 16;
  localparam int unsigned SKIP = 3;

  function new();
    super.new();
    name = "bench_seg";
  endfunction

  virtual function string prepare();
    e.init_data();
    return "";
  endfunction

  task automatic phase_load();
    host_seq s = new();
    int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_1);
    longint unsigned bytes = 4 * longint'(vl) * 4;
    logic [31:0] insn;
    int unsigned nb;
    int unsigned i0;
    int unsigned i1;
    e.axi.r_cycles.delete();
    e.axi.record_r = 1;
    for (int unsigned i = 0; i < N; i++) begin
      insn =
          host_isa::mem(0, 3, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, 4 * int'(i % 8));
      void'(s.add_vec(
          "vlseg4e32",
          insn,
          cfg.data_base + longint'(i) * bytes,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_1,
          vl
      ));
    end
    e.host.load(s);
    e.wait_idle();
    e.axi.record_r = 0;
    nb = e.axi.r_cycles.size();
    if (nb != N * int'(bytes) / pip_pkg::DLEN_BYTES) begin
      add_fail($sformatf(
               "vlseg4e32: %0d read beats, %0d expected", nb, N * int'(bytes) / pip_pkg::DLEN_BYTES
               ));
      return;
    end
    i0 = nb / 8;
    i1 = nb - nb / 8 - 1;
    figure("vlseg4e32_lmul1_r_busy",
           real'(i1 - i0) / real'(e.axi.r_cycles[i1] - e.axi.r_cycles[i0]), 0.85, 1);
  endtask

  task automatic phase_store(longint unsigned base);
    host_seq s = new();
    sb_ent v[$];
    int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_2);
    longint unsigned bytes = 2 * longint'(vl) * 4;
    real beats = real'(bytes) / real'(pip_pkg::DLEN_BYTES);
    for (int unsigned i = 0; i < NS; i++) begin
      logic [31:0] insn = host_isa::mem(
          1, 1, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, (i % 2 == 0) ? 8 : 16
      );
      void'(s.add_vec(
          "vsseg2e32",
          insn,
          base + longint'(i) * bytes,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_2,
          vl
      ));
    end
    e.host.load(s);
    e.wait_idle();
    take_done(NS, v);
    if (v.size() != NS) begin
      add_fail($sformatf("vsseg2e32: %0d of %0d records", v.size(), NS));
      return;
    end
    figure("vsseg2e32_lmul2_w_port_fraction", cpl_rate(v, SKIP, beats), 0.75, 1);
  endtask

  virtual task body();
    if (!SEG_BUILT) begin
      add_fail({
               "the segment class is not in the decoder's built set (CLS_BUILT): segment ",
               "accesses resolve as illegal instructions, nothing to measure"
               });
      return;
    end
    phase_load();
    load_registers();
    e.sb.keep_done = 1;
    phase_store(cfg.data_base + 64'h8000);
  endtask
endclass : test_bench_seg
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
