// lsu_perf_test: the unit-stride load throughput benchmark (requirements, use case 1;
// architecture section 12): back-to-back vle32.v at LMUL = 8 over consecutive addresses,
// against a memory with a fixed latency (40 cycles; +lat=<n> sets another, the requirements'
// latencies are 40 to 200) and every responder at full rate. It prints the share of cycles
// with a read data beat between the first and the last beat (R busy) and the read bursts in
// flight (AR handshake to last beat: the most at once and the mean over that window). Targets
// (LSU specification, "Queue and buffer sizes"): at Edge-DSP R busy at least 85% at every
// latency up to 200 cycles; at Sensor-Hub RT_ENTRIES read bursts in flight at once (the
// requirements' "8 read bursts outstanding"; the R rate is then bound by RT_ENTRIES bursts of
// one instruction's 8 beats per memory round trip). All checks of the bench stay on.
class lsu_perf_test extends lsu_test;
  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  virtual function void scenario(string name);
    cfg.full_rate();
    cfg.lat_min = 40;
    cfg.lat_max = 40;
    cfg.reorder = 0;
    cfg.data_pages = 16;
  endfunction

  virtual function host_seq make_program();
    host_seq s = new();
    int unsigned bytes = 8 * pip_cfg_pkg::VLEN / 8;
    int unsigned vl = host_isa::vlmax(3'd2, pip_isa_pkg::LMUL_8);
    for (int unsigned i = 0; i < cfg.perf_insns; i++) begin
      longint unsigned a = cfg.data_base + longint'(i) * bytes;
      int vd = 8 * (i % 4);
      void'(s.add_vec(
          "vle32",
          host_isa::mem(
              0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, vd
          ),
          a,
          3'd2,
          pip_isa_pkg::LMUL_8,
          vl
      ));
    end
    return s;
  endfunction

  virtual function void report();
    longint unsigned span = env.ax.r_last - env.ax.r_first + 1;
    real busy = (span == 0) ? 0.0 : 100.0 * real'(env.ax.r_beats) / real'(span);
    real mean = (span < 2) ? 0.0 : real'(env.ax.rd_sum_last) / real'(span - 1);
    bit ed = pip_cfg_pkg::CFG_NAME == "edge_dsp";
    $display("PERF %s vle32 LMUL=8 x %0d, %0d-cycle memory: R busy %0.1f%% (%0d beats in %0d %s",
             pip_cfg_pkg::CFG_NAME, cfg.perf_insns, cfg.lat_min, busy, env.ax.r_beats, span,
             "cycles, target 85% at Edge-DSP)");
    $display("PERF %s %0d-cycle memory: read bursts in flight %0d at most, %0.2f on average (%s)",
             pip_cfg_pkg::CFG_NAME, cfg.lat_min, env.ax.max_rd, mean, ed ? "no target" : $sformatf
             ("target: %0d at once", pip_cfg_pkg::RT_ENTRIES));
    if (ed && busy < 85.0) begin
      tb_log::error($sformatf("R busy %0.1f%% below the 85%% target", busy));
    end
    if (!ed && env.ax.max_rd < pip_cfg_pkg::RT_ENTRIES) begin
      tb_log::error($sformatf(
                    "%0d read bursts in flight at most, below the target of %0d",
                    env.ax.max_rd,
                    pip_cfg_pkg::RT_ENTRIES
                    ));
    end
  endfunction
endclass : lsu_perf_test
