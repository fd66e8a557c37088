// test_bench_chain: chained vle32.v / vfmul.vf / vse32.v loop at SEW 32, LMUL 8, fixed
// 40-cycle memory (requirements use case 1); +chain_op=vadd runs vadd.vx (ARITH0) in place of
// the FP multiply (ARITH2), and its figures carry the suffix _vadd.
// The loop is software-pipelined over two register sets, as a compiler schedules it: even
// iterations load v0 and compute into v16, odd ones load v8 and compute into v24, so an
// iteration's consumer does not wait for the previous iteration's store to read its
// destination (a WAR hazard of register reuse, not a chaining delay). Figures: loaded EGs per
// cycle in steady state over the port bound of one EG per cycle and direction (target >=
// 0.75), and the largest number of cycles from a load's first EG write to the dependent
// instruction's first operand read request of that EG, over every iteration whose consumer was
// issued before that write, measured on the VRF write and read-request probes (target <= 3).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench_chain extends test_bench;
  localparam int unsigned N = 32;
  localparam int unsigned SKIP = 4;

  function new();
    super.new();
    name = "bench_chain";
  endfunction

  virtual function string prepare();
    e.init_data();
    return "";
  endfunction

  virtual task body();
    host_seq s = new();
    int unsigned vls = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_8);
    int unsigned egs = 8 * pip_pkg::EGS_PER_REG;
    sb_ent v[$];
    int lat_max = -1;
    int unsigned n_lat = 0;
    longint unsigned c0;
    longint unsigned c1;
    string op;
    string sfx;
    bit is_vadd;
    if (!$value$plusargs("chain_op=%s", op)) op = "vfmul";
    if (op != "vfmul" && op != "vadd") begin
      fails = {"unknown +chain_op=", op};
      return;
    end
    is_vadd = (op == "vadd");
    sfx = is_vadd ? "_vadd" : "";
    load_registers();
    e.sb.keep_done = 1;
    for (int unsigned i = 0; i < N; i++) begin
      int unsigned vl_reg = (i % 2 == 0) ? 0 : 8;
      int unsigned va_reg = (i % 2 == 0) ? 16 : 24;
      void'(s.add_vec(
          "vle32",
          host_isa::mem(
              0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, vl_reg
          ),
          cfg.data_base + longint'(i) * pip_cfg_pkg::VLEN,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_8,
          vls
      ));
      // vfmul.vf takes f11 = 3.0 in single precision, NaN-boxed.
      void'(s.add_vec(
          is_vadd ? "vadd.vx" : "vfmul.vf",
          is_vadd ? host_isa::opv(
              6'b000000, pip_isa_pkg::F3_OPIVX, 1, vl_reg, 11, va_reg
          ) : host_isa::opv(
              6'b100100, pip_isa_pkg::F3_OPFVF, 1, vl_reg, 11, va_reg
          ),
          is_vadd ? 64'd3 : 64'hffff_ffff_4040_0000,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_8,
          vls
      ));
      void'(s.add_vec(
          "vse32",
          host_isa::mem(
              1, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, va_reg
          ),
          cfg.data_base + 32768 + longint'(i) * pip_cfg_pkg::VLEN,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_8,
          vls
      ));
    end
    e.host.load(s);
    e.wait_idle();
    foreach (e.sb.done[i]) v.push_back(e.sb.done[i]);
    if (v.size() != 3 * N) begin
      fails = $sformatf("%0d of %0d loop records", v.size(), 3 * N);
      return;
    end
    for (int unsigned i = 0; i < N; i++) begin
      sb_ent l = v[3*i];
      sb_ent a = v[3*i+1];
      int w0 = int'(l.disp.insn[11:7]) * pip_pkg::EGS_PER_REG;
      if (l.wr_cyc.exists(w0) && a.first_rd.exists(w0) && a.alloc_cyc < l.wr_cyc[w0]) begin
        int lat = int'(a.first_rd[w0] - l.wr_cyc[w0]);
        tb_log::info($sformatf("chain iteration %0d: %0d cycles", i, lat));
        if (lat > lat_max) lat_max = lat;
        n_lat++;
      end
    end
    c0 = v[3*SKIP+2].cpl_cyc;
    c1 = v[3*(N-SKIP)-1].cpl_cyc;
    figure({"chain_lmul8_port_fraction", sfx}, real'((N - 2 * SKIP - 1) * egs) / real'(c1 - c0),
           0.75, 1);
    if (n_lat == 0) begin
      fails = {
        fails,
        (fails == "") ? "" : "; ",
        {"chain latency not measured: no ", op, " was waiting for its load's first EG"}
      };
    end else begin
      figure({"chain_first_eg_to_consumer_read_cycles", sfx}, real'(lat_max), 3.0, 0);
    end
  endtask
endclass : test_bench_chain
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
