// test_bench_red: reduction latency at Edge-DSP (architecture, "Targets"; permute
// specification, reduction order and rates). Each reduction runs K times, one at a time into
// an idle VPU, with its sources resident: vs2 = v8 (LMUL 8) holds FP32 values of nearby
// magnitudes with random signs (loaded by vle32.v before the phase, so that the sums round and
// cancel), vs1 = v4 the scalar operand. Figure: the largest number of cycles from the
// instruction's issue (allocation broadcast) to the VRF write of its result (EG 0 of vd,
// writeback probe):
// - vfredusum.vs, FP32, LMUL 8, vl 128: <= 80 cycles;
// - vfredosum.vs, the same shape: <= 5 cycles per element (cycles over vl);
// - vredsum.vs, SEW 32, LMUL 8, vl = VLMAX: <= 32 cycles.
// The scoreboard checks every result against the model, as in every test.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench_red extends test_bench;
  localparam int unsigned K = 4;
  localparam int unsigned VL_FRED = 128;

  function new();
    super.new();
    name = "bench_red";
  endfunction

  virtual function string prepare();
    int unsigned vals[$];
    e.init_data();
    // FP32 values 1.0 .. 2.0 times 2^-4 .. 2^4, random signs, for v8..v15
    for (int unsigned i = 0; i < pip_cfg_pkg::VLEN / 4; i++) begin
      int unsigned ex = 127 - 4 + ($urandom % 9);
      vals.push_back(((($urandom % 2) << 31) | (ex << 23) | ($urandom % (1 << 23))));
    end
    put_words32(cfg.data_base, vals);
    return "";
  endfunction

  // K times f6/f3 vd = v16, vs2 = v8, vs1 = v4 at SEW 32, LMUL 8, vl; returns the largest
  // issue-to-result latency.
  task automatic measure(string what, logic [5:0] f6, logic [2:0] f3, int unsigned vl,
                         output int lat_max);
    sb_ent v[$];
    lat_max = -1;
    for (int unsigned k = 0; k < K; k++) begin
      host_seq s = new();
      int w = 16 * pip_pkg::EGS_PER_REG;
      void'(s.add_vec(
          what,
          host_isa::opv(
              f6, f3, 1, 8, 4, 16
          ),
          0,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_8,
          vl,
          0,
          0,
          1
      ));
      e.host.load(s);
      e.wait_idle();
      take_done(1, v);
      if (v.size() != 1 || !v[0].wr_cyc.exists(w)) begin
        add_fail($sformatf("%s: no record or no write of v16 EG 0", what));
        return;
      end
      tb_log::info($sformatf(
                   "%s #%0d: issued in %0d, result written in %0d: %0d cycles",
                   what,
                   k,
                   v[0].alloc_cyc,
                   v[0].wr_cyc[w],
                   v[0].wr_cyc[w] - v[0].alloc_cyc
                   ));
      if (int'(v[0].wr_cyc[w] - v[0].alloc_cyc) > lat_max)
        lat_max = int'(v[0].wr_cyc[w] - v[0].alloc_cyc);
    end
  endtask

  virtual task body();
    host_seq s = new();
    int unsigned vlmax = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_8);
    int lat;
    load_registers();
    void'(s.add_vec(
        "vle32",
        host_isa::mem(
            0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, 8
        ),
        cfg.data_base,
        pip_isa_pkg::SEW_32,
        pip_isa_pkg::LMUL_8,
        vlmax
    ));
    e.host.load(s);
    e.wait_idle();
    e.sb.keep_done = 1;
    if (vlmax < VL_FRED) begin
      add_fail($sformatf("VLMAX %0d at SEW 32, LMUL 8: below vl %0d", vlmax, VL_FRED));
      return;
    end
    measure("vfredusum.vs", pip_isa_pkg::F6_VFREDUSUM, pip_isa_pkg::F3_OPFVV, VL_FRED, lat);
    if (lat >= 0) figure("red_vfredusum_fp32_lmul8_vl128_cycles", real'(lat), 80.0, 0);
    measure("vfredosum.vs", pip_isa_pkg::F6_VFREDOSUM, pip_isa_pkg::F3_OPFVV, VL_FRED, lat);
    if (lat >= 0) begin
      figure("red_vfredosum_fp32_lmul8_vl128_cycles_per_element", real'(lat) / real'(VL_FRED), 5.0,
             0);
    end
    measure("vredsum.vs", pip_isa_pkg::F6_VREDSUM, pip_isa_pkg::F3_OPMVV, vlmax, lat);
    if (lat >= 0) figure("red_vredsum_sew32_lmul8_cycles", real'(lat), 32.0, 0);
  endtask
endclass : test_bench_red
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
