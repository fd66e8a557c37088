// test_bench_index: indexed accesses at memory rate at Edge-DSP (architecture, "Targets"; LSU
// specification, indexed accesses and "Index reader"), against the fixed 40-cycle memory of
// test_bench. The index register v8 (LMUL 4, EEW 32) holds random multiples of 4 inside one
// 4 KiB page (loaded by vle32.v from a table before the phases). Phases and figures:
// - N back-to-back vluxei32.v, data LMUL 4 at SEW 32, vl = VLMAX, unmasked, base the start of a
//   page, destinations v16, v20, v24, v28 in turn: elements per cycle in steady state from the
//   completions (test_bench::cpl_rate over records SKIP .. N - SKIP - 1), target >= 0.5 (one
//   element per read and 24 reads in flight bound it at 0.6);
// - the same with vsuxei32.v storing v16, v20, v24, v28 into another page (duplicate indices
//   included): target >= 0.5;
// - M pairs of an index writer and an indexed load: vand.vx vi, v4, 0xffc (ARITH0, SEW 32,
//   LMUL 4, vi alternating v8 and v12) right before vluxei32.v vd, (base), vi. Figure: the
//   largest number of cycles, over the pairs after the first, from the writer's first EG write
//   of vi to the first LSU index read request of that EG (VRF read-request probe; the index
//   reads name no scoreboard entry, so the first request of that word after the write is
//   taken: the previous reader of vi has read it before the write, WAR), target <= 3.
// The scoreboard checks every loaded word and the final memory image against the model.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench_index extends test_bench;
  localparam int unsigned N = 12;
  localparam int unsigned SKIP = 2;
  localparam int unsigned M = 8;
  localparam longint unsigned TABLE = 64'h6000;  // index table, offset in the data region
  localparam longint unsigned LD_PAGE = 64'h1000;
  localparam longint unsigned ST_PAGE = 64'h2000;
  localparam longint unsigned CH_PAGE = 64'h3000;

  function new();
    super.new();
    name = "bench_index";
  endfunction

  virtual function string prepare();
    int unsigned vals[$];
    e.init_data();
    for (int unsigned i = 0; i < pip_cfg_pkg::VLEN / 8; i++) vals.push_back(4 * ($urandom % 1024));
    put_words32(cfg.data_base + TABLE, vals);
    return "";
  endfunction

  function logic [31:0] vluxei32(bit store, int vd, int vs2);
    return
        host_isa::mem_mop(store, pip_isa_pkg::MOP_IDX_UNORD, 1, vs2, 10, pip_isa_pkg::MW_E32, vd);
  endfunction

  task automatic stream(string what, bit store, longint unsigned base);
    host_seq s = new();
    sb_ent v[$];
    int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_4);
    for (int unsigned i = 0; i < N; i++) begin
      void'(s.add_vec(
          what,
          vluxei32(
              store, 16 + 4 * int'(i % 4), 8
          ),
          base,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_4,
          vl,
          0,
          0,
          1
      ));
    end
    e.host.load(s);
    e.wait_idle();
    take_done(N, v);
    if (v.size() != N) begin
      add_fail($sformatf("%s: %0d of %0d records", what, v.size(), N));
      return;
    end
    figure({"index_", what, "_lmul4_one_page_elements_per_cycle"}, cpl_rate(v, SKIP, real'(vl)),
           0.5, 1);
  endtask

  task automatic chain();
    host_seq s = new();
    sb_ent v[$];
    int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_4);
    int lat_max = -1;
    int unsigned n_lat = 0;
    e.probe_mon.record_ix = 1;
    for (int unsigned i = 0; i < M; i++) begin
      int vi = (i % 2 == 0) ? 8 : 12;
      void'(s.add_vec(
          "vand.vx",
          host_isa::opv(
              pip_isa_pkg::F6_VAND, pip_isa_pkg::F3_OPIVX, 1, 4, 11, vi
          ),
          64'hffc,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_4,
          vl,
          0,
          0,
          1
      ));
      void'(s.add_vec(
          "vluxei32.v",
          vluxei32(
              0, (i % 2 == 0) ? 16 : 20, vi
          ),
          cfg.data_base + CH_PAGE,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_4,
          vl,
          0,
          0,
          1
      ));
    end
    e.host.load(s);
    e.wait_idle();
    e.probe_mon.record_ix = 0;
    take_done(2 * M, v);
    if (v.size() != 2 * M) begin
      add_fail($sformatf("index chain: %0d of %0d records", v.size(), 2 * M));
      return;
    end
    for (int unsigned i = 1; i < M; i++) begin
      sb_ent wr = v[2*i];
      int w0 = int'(wr.disp.insn[11:7]) * pip_pkg::EGS_PER_REG;
      longint r;
      if (!wr.wr_cyc.exists(w0)) begin
        add_fail($sformatf("index chain pair %0d: the writer did not write word %0d", i, w0));
        continue;
      end
      r = e.probe_mon.first_ix_read(w0, wr.wr_cyc[w0]);
      if (r < 0) begin
        add_fail($sformatf("index chain pair %0d: no index read of word %0d after its write", i, w0
                 ));
        continue;
      end
      tb_log::info($sformatf(
                   {
                     "index chain pair %0d: index EG 0 written in %0d, first index read in ",
                     "%0d: %0d cycles"
                   },
                   i,
                   wr.wr_cyc[w0],
                   r,
                   r - longint'(wr.wr_cyc[w0])
                   ));
      if (int'(r - longint'(wr.wr_cyc[w0])) > lat_max) lat_max = int'(r - longint'(wr.wr_cyc[w0]));
      n_lat++;
    end
    if (n_lat != 0) figure("index_writer_first_eg_to_index_read_cycles", real'(lat_max), 3.0, 0);
  endtask

  virtual task body();
    host_seq s = new();
    load_registers();
    void'(s.add_vec(
        "vle32",
        host_isa::mem(
            0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, 8
        ),
        cfg.data_base + TABLE,
        pip_isa_pkg::SEW_32,
        pip_isa_pkg::LMUL_4,
        host_isa::vlmax(
            pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_4)
    ));
    e.host.load(s);
    e.wait_idle();
    e.sb.keep_done = 1;
    stream("vluxei32", 0, cfg.data_base + LD_PAGE);
    stream("vsuxei32", 1, cfg.data_base + ST_PAGE);
    chain();
  endtask
endclass : test_bench_index
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
