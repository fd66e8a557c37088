// test_bench_chain: chained vle32.v / <consumer> / vse32.v loop at SEW 32, LMUL 8, fixed
// 40-cycle memory (requirements use case 1), with the consumer in each arithmetic channel:
// +chain_op=vfmul (default, vfmul.vf, ARITH2), vadd (vadd.vx, ARITH0) or vmul (vmul.vx,
// ARITH1); the figures of vadd and vmul carry the suffix _vadd and _vmul.
// The loop is software-pipelined over two register sets, as a compiler schedules it: even
// iterations load v0 and compute into v16, odd ones load v8 and compute into v24, so an
// iteration's consumer does not wait for the previous iteration's store to read its
// destination (a WAR hazard of register reuse, not a chaining delay). Figures over the
// steady-state iterations SKIP .. N - SKIP - 1:
// - loaded EGs per cycle over the port bound of one EG per cycle and direction, from the
//   completions of the stores (target >= 0.75);
// - the dependent start: the largest number of cycles from a load's first EG VRF write to
//   its consumer's first operand read request of that EG (writeback and VRF read-request
//   probes), over EVERY steady-state iteration, whenever the consumer was issued (target <= 3;
//   architecture, "Targets": "starts" is the consumer's first operand read request of that EG).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench_chain extends test_bench;
  localparam int unsigned N = 32;
  localparam int unsigned SKIP = 4;
  localparam logic [63:0] FP32_THREE = 64'hffff_ffff_4040_0000;  // 3.0, NaN-boxed

  function new();
    super.new();
    name = "bench_chain";
  endfunction

  virtual function string prepare();
    e.init_data();
    return "";
  endfunction

  // The consumer vd = vs2 op (f11 or x11) of the loop, by +chain_op.
  function logic [31:0] consumer(string op, int vs2, int vd);
    case (op)
      "vadd":  return host_isa::opv(pip_isa_pkg::F6_VADD, pip_isa_pkg::F3_OPIVX, 1, vs2, 11, vd);
      "vmul":  return host_isa::opv(pip_isa_pkg::F6_VMUL, pip_isa_pkg::F3_OPMVX, 1, vs2, 11, vd);
      default: return host_isa::opv(pip_isa_pkg::F6_VFMUL, pip_isa_pkg::F3_OPFVF, 1, vs2, 11, vd);
    endcase
  endfunction

  virtual task body();
    host_seq s = new();
    int unsigned vls = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_8);
    int unsigned egs = 8 * pip_pkg::EGS_PER_REG;
    sb_ent v[$];
    int lat_max = -1;
    int unsigned n_lat = 0;
    int unsigned n_before = 0;
    longint unsigned c0;
    longint unsigned c1;
    string op;
    string sfx;
    if (!$value$plusargs("chain_op=%s", op)) op = "vfmul";
    if (op != "vfmul" && op != "vadd" && op != "vmul") begin
      fails = {"unknown +chain_op=", op};
      return;
    end
    sfx = (op == "vfmul") ? "" : {"_", op};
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
      void'(s.add_vec(
          {
            op, (op == "vfmul") ? ".vf" : ".vx"
          },
          consumer(
              op, vl_reg, va_reg
          ),
          (op == "vfmul") ? FP32_THREE : 64'd3,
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
    for (int unsigned i = SKIP; i < N - SKIP; i++) begin
      sb_ent l = v[3*i];
      sb_ent a = v[3*i+1];
      int w0 = int'(l.disp.insn[11:7]) * pip_pkg::EGS_PER_REG;
      int lat;
      if (!l.wr_cyc.exists(w0) || !a.first_rd.exists(w0)) begin
        fails = {
          fails,
          (fails == "") ? "" : "; ",
          $sformatf("iteration %0d: no load write or no consumer read of word %0d", i, w0)
        };
        continue;
      end
      lat = int'(a.first_rd[w0]) - int'(l.wr_cyc[w0]);
      if (a.alloc_cyc < l.wr_cyc[w0]) n_before++;
      tb_log::info($sformatf(
                   {
                     "chain iteration %0d: load EG 0 written in %0d, consumer issued in %0d, ",
                     "first read request in %0d: %0d cycles"
                   },
                   i,
                   l.wr_cyc[w0],
                   a.alloc_cyc,
                   a.first_rd[w0],
                   lat
                   ));
      if (lat > lat_max) lat_max = lat;
      n_lat++;
    end
    tb_log::info($sformatf(
                 "%0d of %0d steady-state consumers issued before their load's first EG write",
                 n_before,
                 n_lat
                 ));
    c0 = v[3*SKIP+2].cpl_cyc;
    c1 = v[3*(N-SKIP)-1].cpl_cyc;
    figure({"chain_lmul8_port_fraction", sfx}, real'((N - 2 * SKIP - 1) * egs) / real'(c1 - c0),
           0.75, 1);
    if (n_lat != 0) figure({"chain_first_eg_to_consumer_read_cycles", sfx}, real'(lat_max), 3.0, 0);
  endtask
endclass : test_bench_chain
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
