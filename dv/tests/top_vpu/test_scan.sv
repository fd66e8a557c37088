// test_scan: scan shift at the top level (doc/integration.rst, "DFT": i_scan_en is scan shift,
// the RAM wrappers hold their contents and every lane clock gate is open; the common-cells
// specification, "RAM wrappers": with scan enable high a RAM is neither read nor written, an
// MBIST access included; the shared cluster specification: scan opens every unit gate). Scan
// enable is driven through tb_mbist_if (the harness holds it low for every other test). With
// the block idle after reset:
// - a program loads every vector register (vle64.v at LMUL 8, random data); then every VRF
//   word is read through the MBIST port: its data bits must be the loaded bytes of that
//   register, EG and lane (VRF specification: word w = register * EGS_PER_REG + EG in bank
//   w mod 4, row w div 4; lane L holds bytes [8L, 8L+8)) and its check bits a valid SECDED
//   code (zero syndrome); every row of the read data buffer and of the five result queue
//   bodies is written with unique data through the MBIST port;
// - with every lane gated (no lane clock edge in 8 idle cycles), i_scan_en is high for 6
//   cycles, with MBIST writes of other data in 4 of them: a VRF bank of lane 0, a VRF bank of
//   the last lane, the read data buffer, a result queue body. Every lane clock and every
//   cluster-unit clock must rise at each of the 6 edges;
// - after the shift, before the reset that must follow it (integration guide, "DFT": the RAM
//   contents can be read through the MBIST port before that reset), every row and slice of
//   every RAM is read back through the MBIST port: the contents of before the shift (no write
//   of the shift reached a RAM);
// - then the block is reset and a short program (loads, vadd.vv, stores) runs, checked by the
//   scoreboard against the reference model.
// No assertion may fire during or after the shift (the bench runs with assertions on; a
// failed assertion fails the test).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_scan extends test_mbist;
  localparam int unsigned NL = pip_pkg::NLANES;
  localparam int unsigned NU = tb_lane_clk_pkg::NUNITS;
  localparam int unsigned VB = pip_cfg_pkg::VLEN / 8;
  localparam int unsigned EGB = pip_pkg::DLEN / 8;  // bytes per EG
  localparam int unsigned EGS = pip_pkg::EGS_PER_REG;
  localparam int unsigned SCAN_CYCLES = 6;

  int unsigned n_vrf_words;

  function new();
    super.new();
    name = "scan";
  endfunction

  virtual function void configure();
    cfg.lat_min = 20;
    cfg.lat_max = 40;
  endfunction

  local function logic [31:0] vle64(int vd);
    return host_isa::mem(0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E64, vd);
  endfunction

  virtual function string prepare();
    host_seq s = new();
    int unsigned vl8 = host_isa::vlmax(pip_isa_pkg::SEW_64, pip_isa_pkg::LMUL_8);
    e.init_data();
    for (int g = 0; g < 4; g++) begin
      void'(s.add_vec(
          "vle64.v (LMUL 8)",
          vle64(
              8 * g
          ),
          cfg.data_base + longint'(8 * g * VB),
          pip_isa_pkg::SEW_64,
          pip_isa_pkg::LMUL_8,
          vl8
      ));
    end
    e.host.load(s);
    return "";
  endfunction

  // The loaded bytes of VRF word (lane l, bank b, row r).
  local function logic [63:0] vrf_data(int unsigned l, int unsigned b, int unsigned r);
    int unsigned w = 4 * r + b;
    int unsigned ofs = (w / EGS) * VB + (w % EGS) * EGB + 8 * l;
    longint unsigned a = cfg.data_base + longint'(ofs);
    logic [63:0] v;
    for (int j = 0; j < 8; j++) v[8*j+:8] = e.mem.read8(a + longint'(j));
    return v;
  endfunction

  // Reads every VRF word through the MBIST port, checks it against the loaded data and a
  // valid code, and takes it as the expected contents.
  task automatic capture_vrf();
    for (int unsigned l = 0; l < NL; l++) begin
      for (int unsigned b = 0; b < 4; b++) begin
        int unsigned s = 4 * l + b;
        for (int unsigned r = 0; r < rows[s]; r++) begin
          logic [71:0] cw;
          logic [63:0] x = vrf_data(l, b, r);
          drive(1'b1, s, 1'b0, r, rand_word());
          idle();
          cw = vif.rdata[71:0];
          n_vrf_words++;
          if (cw[63:0] !== x) begin
            tb_log::error($sformatf(
                          "before scan: VRF lane %0d bank %0d row %0d data %h, loaded %h",
                          l,
                          b,
                          r,
                          cw[63:0],
                          x
                          ));
          end else if (e.sb.syndrome(cw) != 0) begin
            tb_log::error($sformatf(
                          "before scan: VRF lane %0d bank %0d row %0d codeword %h: syndrome %h",
                          l,
                          b,
                          r,
                          cw,
                          e.sb.syndrome(
                              cw
                          )
                          ));
          end
          mem[s*256+r] = WMAX'(cw);
        end
      end
    end
  endtask

  // Lane and unit clock edges over n idle cycles.
  task automatic edges_over(int unsigned n, output longint unsigned cnt[NL],
                            output longint unsigned ucnt[NL][NU]);
    longint unsigned e0[NL];
    longint unsigned u0[NL] [NU];
    for (int unsigned l = 0; l < NL; l++) begin
      e0[l] = tb_lane_clk_pkg::g_edges[l];
      for (int unsigned u = 0; u < NU; u++) u0[l][u] = tb_lane_clk_pkg::g_unit_edges[l][u];
    end
    repeat (n) idle();
    for (int unsigned l = 0; l < NL; l++) begin
      cnt[l] = tb_lane_clk_pkg::g_edges[l] - e0[l];
      for (int unsigned u = 0; u < NU; u++) begin
        ucnt[l][u] = tb_lane_clk_pkg::g_unit_edges[l][u] - u0[l][u];
      end
    end
  endtask

  // One cycle of the DFT inputs: driven after a rising edge, held to the next one.
  task automatic dft_cycle(bit scan, bit en, int unsigned sel, bit we, int unsigned addr,
                           logic [MW-1:0] wd);
    @(posedge e.cvif.clk);
    vif.scan_en <= scan;
    vif.en      <= en;
    vif.sel     <= 8'(sel);
    vif.we      <= we;
    vif.addr    <= 8'(addr);
    vif.wdata   <= wd;
    @(negedge e.cvif.clk);
  endtask

  // The shift: SCAN_CYCLES cycles with scan enable high, MBIST writes of the complement of the
  // stored words in cycles 1 to 4 (not reaching the RAMs: mem is not updated).
  task automatic shift();
    int unsigned sel[4] = '{0, 4 * (NL - 1) + 3, SEL_RDB, SEL_RESQ + 2};
    longint unsigned e0[NL];
    longint unsigned u0[NL][NU];
    for (int unsigned l = 0; l < NL; l++) begin
      e0[l] = tb_lane_clk_pkg::g_edges[l];
      for (int unsigned u = 0; u < NU; u++) u0[l][u] = tb_lane_clk_pkg::g_unit_edges[l][u];
    end
    for (int unsigned c = 0; c < SCAN_CYCLES; c++) begin
      if (c >= 1 && c <= 4) begin
        int unsigned s = sel[c-1];
        int unsigned r = $urandom_range(rows[s] - 1);
        dft_cycle(1'b1, 1'b1, s, 1'b1, r, ~MW'(mem[s*256+r]));
      end else begin
        dft_cycle(1'b1, 1'b0, 0, 1'b0, 0, rand_word());
      end
    end
    dft_cycle(1'b0, 1'b0, 0, 1'b0, 0, rand_word());
    // The edges that end the SCAN_CYCLES cycles of the shift (the gates were closed before).
    for (int unsigned l = 0; l < NL; l++) begin
      longint unsigned n = tb_lane_clk_pkg::g_edges[l] - e0[l];
      if (n != longint'(SCAN_CYCLES)) begin
        tb_log::error($sformatf(
                      "scan shift: lane %0d clock rose %0d times in %0d cycles of scan enable",
                      l,
                      n,
                      SCAN_CYCLES
                      ));
      end
      for (int unsigned u = 0; u < NU; u++) begin
        n = tb_lane_clk_pkg::g_unit_edges[l][u] - u0[l][u];
        if (n != longint'(SCAN_CYCLES)) begin
          tb_log::error($sformatf(
                        "scan shift: unit %0d of lane %0d clock rose %0d times in %0d cycles",
                        u,
                        l,
                        n,
                        SCAN_CYCLES
                        ));
        end
      end
    end
  endtask

  function logic [31:0] vle32(int vd);
    return host_isa::mem(0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, vd);
  endfunction

  function logic [31:0] vse32(int vs3);
    return host_isa::mem(1, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, vs3);
  endfunction

  // After the reset: loads, an add and stores (also of a register the reset's init cleared).
  function host_seq after_reset();
    host_seq s = new();
    int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_1);
    longint unsigned b = cfg.data_base + 64'h8000;
    void'(s.add_vec(
        "vle32.v", vle32(1), cfg.data_base, pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_1, vl
    ));
    void'(s.add_vec(
        "vle32.v",
        vle32(
            2
        ),
        cfg.data_base + longint'(VB),
        pip_isa_pkg::SEW_32,
        pip_isa_pkg::LMUL_1,
        vl
    ));
    void'(s.add_vec(
        "vadd.vv",
        host_isa::opv(
            6'b000000, pip_isa_pkg::F3_OPIVV, 1, 1, 2, 3
        ),
        0,
        pip_isa_pkg::SEW_32,
        pip_isa_pkg::LMUL_1,
        vl
    ));
    void'(s.add_vec("vse32.v", vse32(3), b, pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_1, vl));
    void'(s.add_vec(
        "vse32.v", vse32(9), b + longint'(VB), pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_1, vl
    ));
    return s;
  endfunction

  virtual task body();
    longint unsigned cnt[NL];
    longint unsigned ucnt[NL][NU];
    int unsigned n_cpl0;
    if (vif == null) begin
      tb_log::error("test_scan: the harness's DFT interface is not connected");
      return;
    end
    if (tb_lane_clk_pkg::g_probes != NL || tb_lane_clk_pkg::g_unit_probes != NL) begin
      tb_log::error($sformatf(
                    "%0d lane and %0d unit clock probes bound for %0d lanes: the check cannot run",
                    tb_lane_clk_pkg::g_probes,
                    tb_lane_clk_pkg::g_unit_probes,
                    NL
                    ));
      return;
    end
    geometry();
    e.wait_idle();
    repeat (8) idle();
    capture_vrf();
    for (int s = NRAM_VRF; s < NRAMS; s++) begin
      for (int r = 0; r < int'(rows[s]); r++) begin
        wr(s, r, (nslc[s] > 1) ? $urandom_range(nslc[s] - 1) : 0, rand_word());
      end
    end
    // Lanes gated before the shift (after the last MBIST access)
    repeat (4) idle();
    edges_over(8, cnt, ucnt);
    for (int unsigned l = 0; l < NL; l++) begin
      if (cnt[l] != 0) begin
        tb_log::error($sformatf(
                      "before scan: lane %0d clock rose %0d times in 8 idle cycles", l, cnt[l]));
      end
    end
    shift();
    repeat (2) idle();
    for (int s = 0; s < NRAMS; s++) begin
      for (int r = 0; r < int'(rows[s]); r++) rd_all(s, r, "after scan");
    end
    repeat (4) idle();
    foreach (n_bad_sel[s]) begin
      if (n_bad_sel[s] != 0) begin
        tb_log::error($sformatf("after scan: select %0d: %0d wrong reads", s, n_bad_sel[s]));
      end
    end
    tb_log::info($sformatf(
                 "scan: %0d VRF words captured, %0d MBIST writes, %0d reads checked after scan",
                 n_vrf_words,
                 n_wr,
                 n_rd
                 ));
    // Reset after scan, then a program
    e.request_reset(cfg.reset_cycles);
    repeat (cfg.reset_cycles + 4) idle();
    e.wait_idle();
    n_cpl0 = e.host.n_cpl;
    e.host.load(after_reset());
    e.wait_idle();
    if (e.host.n_cpl != n_cpl0 + 5) begin
      tb_log::error($sformatf("after reset: %0d of 5 instructions completed", e.host.n_cpl - n_cpl0
                    ));
    end
  endtask
endclass : test_scan
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
