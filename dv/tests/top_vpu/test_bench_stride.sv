// test_bench_stride: strided accesses at memory rate at Edge-DSP (architecture, "Targets";
// LSU specification, strided accesses), against the fixed 40-cycle memory of test_bench.
// Two phases of N back-to-back vlse32.v / vsse32.v at LMUL 8, vl = VLMAX, stride 8 bytes,
// unmasked, each instruction on its own 1 KiB block (loads into v16 and v24 in turn, stores of
// v16 and v24 in turn). Figure: elements per cycle in steady state from the completions
// (test_bench::cpl_rate over records SKIP .. N - SKIP - 1); target >= 3 for both (the port bound
// is 4: two elements of a stride-8 stream per 16 bytes, a 32-byte beat holds 4). The
// scoreboard checks every loaded word and the final memory image against the model.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench_stride extends test_bench;
  localparam int unsigned N = 12;
  localparam int unsigned SKIP = 2;
  localparam longint unsigned STRIDE = 8;

  function new();
    super.new();
    name = "bench_stride";
  endfunction

  virtual function string prepare();
    e.init_data();
    return "";
  endfunction

  task automatic phase(string what, bit store, longint unsigned base);
    host_seq s = new();
    sb_ent v[$];
    int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_8);
    for (int unsigned i = 0; i < N; i++) begin
      host_item it = s.add_vec(
          what,
          host_isa::mem_mop(
              store,
              pip_isa_pkg::MOP_STRIDED,
              1,
              11,
              10,
              pip_isa_pkg::MW_E32,
              (i % 2 == 0) ? 16 : 24
          ),
          base + 1024 * longint'(i),
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_8,
          vl,
          0,
          0,
          1
      );
      it.disp.opb = STRIDE;
    end
    e.host.load(s);
    e.wait_idle();
    take_done(N, v);
    if (v.size() != N) begin
      add_fail($sformatf("%s: %0d of %0d records", what, v.size(), N));
      return;
    end
    figure({"stride_", what, "_lmul8_stride8_elements_per_cycle"}, cpl_rate(v, SKIP, real'(vl)),
           3.0, 1);
  endtask

  virtual task body();
    load_registers();
    e.sb.keep_done = 1;
    phase("vlse32", 0, cfg.data_base);
    phase("vsse32", 1, cfg.data_base + 64'h8000);
  endtask
endclass : test_bench_stride
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
