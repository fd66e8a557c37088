// test_bench: base of the Edge-DSP benchmarks (architecture, section 12). Memory has a fixed
// 40-cycle latency and no backpressure: read data 40 cycles after each AR handshake, each write
// response 40 cycles after its burst's last W beat. The host dispatches every cycle and
// commits at once. Each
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
    cfg.b_after_wlast = 1;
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

  // n back-to-back independent instructions f6/f3 (.vv) at SEW 32, LMUL 4, vl = VLMAX: vs2 =
  // v4, vs1 = v8, vd = v16, v20, v24, v28 in turn. Every operand group starts in bank 0
  // (word = reg * EGS_PER_REG, bank = word mod 4, with EGS_PER_REG even at Edge-DSP), the
  // case in which the operand streams must skew themselves (architecture, section 5).
  function void add_stream(host_seq s, string what, logic [5:0] f6, logic [2:0] f3, int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      void'(s.add_vec(
          what,
          host_isa::opv(
              f6, f3, 1, 4, 8, 16 + 4 * int'(i % 4)
          ),
          0,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_4,
          host_isa::vlmax(
              pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_4)
      ));
    end
  endfunction

  // Steady state of a stream of completed records v: from the first VRF write of record
  // skip to the last write of record v.size() - skip - 1. Returns the EG writes of those
  // records and the window [t0, t1].
  function int unsigned steady(sb_ent v[$], int unsigned skip, output longint unsigned t0,
                               output longint unsigned t1);
    int unsigned n_eg = 0;
    t0 = '1;
    t1 = 0;
    for (int unsigned i = skip; i + skip < v.size(); i++) begin
      int w;
      if (v[i].wr_cyc.first(w) != 0) begin
        do begin
          if (i == skip && v[i].wr_cyc[w] < t0) t0 = v[i].wr_cyc[w];
          if (i + skip + 1 == v.size() && v[i].wr_cyc[w] > t1) t1 = v[i].wr_cyc[w];
          n_eg++;
        end while (v[i].wr_cyc.next(
            w
        ) != 0);
      end
    end
    return n_eg;
  endfunction

  // Rate of a stream of completed records v in steady state: units per record over the
  // cycles from the completion of record skip to that of record v.size() - skip - 1 (the
  // records in between, and the last one, completed in that window). Returns 0 when the
  // window is empty.
  function real cpl_rate(sb_ent v[$], int unsigned skip, real units_per_record);
    longint unsigned c0;
    longint unsigned c1;
    if (v.size() < 2 * skip + 2) return 0.0;
    c0 = v[skip].cpl_cyc;
    c1 = v[v.size()-skip-1].cpl_cyc;
    if (c1 <= c0) return 0.0;
    return real'(v.size() - 2 * skip - 1) * units_per_record / real'(c1 - c0);
  endfunction

  // Appends a failure reason (the test fails with every reason listed).
  function void add_fail(string why);
    fails = {fails, (fails == "") ? "" : "; ", why};
  endfunction

  // Writes n 32-bit values vals into memory from address a (the agents' memory and the model).
  function void put_words32(longint unsigned a, int unsigned vals[$]);
    foreach (vals[i]) begin
      for (int j = 0; j < 4; j++)
      e.hooks.init8(a + 4 * longint'(i) + longint'(j), 8'(vals[i] >> (8 * j)));
    end
  endfunction

  // Completed records of the last n instructions (keep_done set before they ran).
  function void take_done(int unsigned n, ref sb_ent v[$]);
    v.delete();
    foreach (e.sb.done[i]) if (i + n >= e.sb.done.size()) v.push_back(e.sb.done[i]);
  endfunction

  virtual function string check();
    return fails;
  endfunction
endclass : test_bench
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
