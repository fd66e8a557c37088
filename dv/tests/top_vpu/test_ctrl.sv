// test_ctrl: the control block through the APB4 agent, written from the control block's
// specification and the register map. Checked:
// - ID, VERSION, CONFIG0 and CONFIG1 against pip_cfg_pkg; zero wait states, no PSLVERR;
// - unmapped addresses: PSLVERR on reads (PRDATA 0) and writes (nothing changes);
// - after a short random program: INSN_RETIRED = the scoreboard's completions and
//   EG_WRITES = the scoreboard's VRF EG writes (again at the end of the test);
// - EINJ single-bit injection (random lane, data bit) on the bank of the written word: the
//   write corrupts one word, a later read corrects it (the scoreboard checks the data);
//   ECC_CE_LOG (lane, word, syndrome from an independent SECDED code), ECC_CE_CNT,
//   INT_STATUS.ECC_CE, o_irq and its W1C clear;
// - the same for a double-bit injection (ECC_UE_*): the data is used as read, so the test
//   installs the corrupted word in the reference model before the reading instruction and
//   the scoreboard expects the corrupted result; the word is then rewritten;
// - QUIESCE.REQ: dispatch stops, QUIESCE.ACK reads 1, and after the clear the held program
//   runs and ACK reads 0;
// - RD_LAT_HIST[0..7] = the bench's own histogram (rd_lat_monitor, from the AXI handshakes the
//   slave agent sees) after the random program and after three phases of unit-stride loads
//   whose slave latency is drawn from 1..40, 100..300 and 1030..1100 cycles (the last one
//   checks the saturation at 1023: a wrapping latency would land in a low bucket), and after
//   each of two phases per bucket bound B (16, 32, 64, 96, 128, 192, 256): one single-burst
//   load whose measured latency is exactly B - 1, then one of exactly B (the slave's latency
//   calibrated first), so a bound one cycle off in either direction puts one of them into the
//   wrong bucket, and no bucket depends on the random latencies. A phase whose burst is not
//   measured at its latency fails, and every bucket must have been reached, or the check
//   could not run.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_ctrl extends test_base;
  // Register offsets (register map, "Summary")
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CONFIG0 = 12'h008;
  localparam logic [11:0] A_CONFIG1 = 12'h00C;
  localparam logic [11:0] A_INT_STATUS = 12'h020;
  localparam logic [11:0] A_INT_ENABLE = 12'h024;
  localparam logic [11:0] A_QUIESCE = 12'h030;
  localparam logic [11:0] A_LANE_CG = 12'h034;
  localparam logic [11:0] A_EINJ = 12'h040;
  localparam logic [11:0] A_ECC_CE_LOG = 12'h050;
  localparam logic [11:0] A_ECC_UE_LOG = 12'h054;
  localparam logic [11:0] A_ECC_CE_CNT = 12'h058;
  localparam logic [11:0] A_ECC_UE_CNT = 12'h05C;
  localparam logic [11:0] A_INSN_RETIRED = 12'h100;
  localparam logic [11:0] A_EG_WRITES = 12'h108;
  localparam logic [11:0] A_RD_LAT_HIST = 12'h148;  // eight 64-bit counters, 8 bytes apart

  host_rand_seq  seq;
  rd_lat_monitor lat_mon;
  int unsigned   n_apb;
  int unsigned   n_unmapped;

  function new();
    super.new();
    name = "ctrl";
  endfunction

  virtual function void configure();
    cfg.n_insns = 120;
    cfg.lat_min = 40;
    cfg.lat_max = 80;
  endfunction

  virtual function string prepare();
    e.init_data();
    e.init_system();
    lat_mon = new(e.avif, e.cvif);
    seq = new(cfg, e.hdec);
    if (seq.randomize() == 0) return "host_rand_seq: randomize() failed";
    return "";
  endfunction

  // ---- APB4 accesses through the agent
  task automatic access (bit wr, logic [11:0] a, logic [31:0] wd, output logic [31:0] rd,
                         output bit err);
    apb_item it = new();
    it.write = wr;
    it.addr  = a;
    it.wdata = wd;
    it.strb  = 4'hF;
    it.prot  = 3'($urandom);
    e.apb.push(it);
    while (!it.done) e.wait_cycles(1);
    n_apb++;
    if (it.wait_cycles != 0) begin
      tb_log::error($sformatf(
                    "APB access at %h: %0d wait states (zero specified)", a, it.wait_cycles));
    end
    rd  = it.rdata;
    err = it.slverr;
  endtask

  task automatic rd32(logic [11:0] a, output logic [31:0] d);
    bit err;
    access (0, a, '0, d, err);
    if (err) tb_log::error($sformatf("APB read of mapped address %h: PSLVERR", a));
  endtask

  task automatic wr32(logic [11:0] a, logic [31:0] d);
    logic [31:0] unused;
    bit err;
    access (1, a, d, unused, err);
    if (err) tb_log::error($sformatf("APB write of mapped address %h: PSLVERR", a));
  endtask

  // 64-bit register: low half (captures), then high half.
  task automatic rd64(logic [11:0] a, output longint unsigned v);
    logic [31:0] lo;
    logic [31:0] hi;
    rd32(a, lo);
    rd32(a + 12'd4, hi);
    v = {hi, lo};
  endtask

  task automatic expect32(string what, logic [11:0] a, logic [31:0] exp);
    logic [31:0] d;
    rd32(a, d);
    if (d !== exp) tb_log::error($sformatf("%s (%h): read %h, expected %h", what, a, d, exp));
  endtask

  // ---- identification and configuration
  task automatic check_id();
    logic [31:0] c0 = {8'(pip_cfg_pkg::IB_DEPTH), 8'(pip_cfg_pkg::NLANES), 16'(pip_cfg_pkg::VLEN)};
    logic [31:0] c1 = {
      8'(pip_cfg_pkg::SB_DEPTH), 8'(pip_cfg_pkg::RT_ENTRIES), 16'(pip_cfg_pkg::AXI_DATA_W)
    };
    expect32("ID", A_ID, 32'h5049_5056);
    expect32("VERSION", A_VERSION, 32'h0000_0100);
    expect32("CONFIG0", A_CONFIG0, c0);
    expect32("CONFIG1", A_CONFIG1, c1);
    expect32("INT_STATUS after reset", A_INT_STATUS, 32'h0);
    expect32("INT_ENABLE after reset", A_INT_ENABLE, 32'h0);
    expect32("QUIESCE after reset", A_QUIESCE, 32'h0);
    expect32("EINJ after reset", A_EINJ, 32'h0);
    // EN resets to all ones; the idle lanes are gated (OFF) once the VRF init is done.
    expect32("LANE_CG after reset", A_LANE_CG, {16'h0, 8'((1 << pip_cfg_pkg::NLANES) - 1), 8'hFF});
  endtask

  // ---- unmapped addresses: every word address that the register map does not list
  function bit mapped(logic [11:0] a);
    int unsigned w = int'(a[11:2]);
    if (w <= 6 || w == 8 || w == 9 || w == 12 || w == 13 || w == 16) return 1;
    if (w >= 20 && w <= 24) return 1;
    if (w >= 26 && w <= 29) return 1;  // BUS_ADDR, BUS_PC (two words each)
    if (w >= 64 && w <= 101) return 1;  // 19 counters, two words each (0x100 .. 0x194)
    return 0;
  endfunction

  task automatic check_unmapped();
    logic [11:0] addrs[$] = '{
        12'h01C,
        12'h028,
        12'h02C,
        12'h038,
        12'h044,
        12'h064,
        12'h078,
        12'h0FC,
        12'h198,
        12'hFFC
    };
    logic [31:0] d;
    bit err;
    for (int i = 0; i < 14; i++) begin
      logic [11:0] a;
      do a = 12'($urandom); while (mapped(a));
      addrs.push_back(a);
    end
    foreach (addrs[i]) begin
      if (mapped(addrs[i])) begin
        tb_log::error($sformatf("test: address %h listed as unmapped is mapped", addrs[i]));
      end
      access (0, addrs[i], '0, d, err);
      if (!err || d != 0) begin
        tb_log::error($sformatf(
                      "APB read of unmapped %h: PSLVERR %0d PRDATA %h (1, 0)", addrs[i], err, d));
      end
      access (1, addrs[i], 32'hFFFF_FFFF, d, err);
      if (!err) tb_log::error($sformatf("APB write of unmapped %h: no PSLVERR", addrs[i]));
      n_unmapped++;
    end
    // The writes changed nothing
    expect32("INT_ENABLE after unmapped writes", A_INT_ENABLE, 32'h0);
    expect32("QUIESCE after unmapped writes", A_QUIESCE, 32'h0);
    expect32("EINJ after unmapped writes", A_EINJ, 32'h0);
    expect32("ID after unmapped writes", A_ID, 32'h5049_5056);
  endtask

  // ---- counters against the scoreboard
  task automatic check_counters(string when);
    longint unsigned insn;
    longint unsigned egw;
    rd64(A_INSN_RETIRED, insn);
    rd64(A_EG_WRITES, egw);
    tb_log::info($sformatf(
                 "%s: INSN_RETIRED %0d (scoreboard %0d), EG_WRITES %0d (scoreboard %0d)",
                 when,
                 insn,
                 e.sb.n_cpl,
                 egw,
                 e.sb.n_wr
                 ));
    if (insn != longint'(e.sb.n_cpl)) begin
      tb_log::error($sformatf(
                    "%s: INSN_RETIRED %0d, scoreboard completions %0d", when, insn, e.sb.n_cpl));
    end
    if (egw != longint'(e.sb.n_wr)) begin
      tb_log::error($sformatf(
                    "%s: EG_WRITES %0d, scoreboard VRF EG writes %0d", when, egw, e.sb.n_wr));
    end
  endtask

  // ---- read-latency histogram against the bench's AXI observation
  task automatic check_hist(string when);
    longint unsigned v;
    string line = "";
    for (int unsigned b = 0; b < rd_lat_monitor::NBUCKETS; b++) begin
      rd64(A_RD_LAT_HIST + 12'(8 * b), v);
      line = {line, $sformatf(" %0d/%0d", v, lat_mon.counts[b])};
      if (v != lat_mon.counts[b]) begin
        tb_log::error(
            $sformatf(
            "%s: RD_LAT_HIST[%0d] %0d, bench AXI observation %0d", when, b, v, lat_mon.counts[b]));
      end
    end
    tb_log::info($sformatf(
                 "%s: RD_LAT_HIST (register/bench):%s; %0d bursts, latency %0d..%0d",
                 when,
                 line,
                 lat_mon.n_samples,
                 lat_mon.lat_min,
                 lat_mon.lat_max
                 ));
  endtask

  // Unit-stride vle32 loads at LMUL 8 from random 512-byte blocks of the data region, with the
  // slave's latency drawn from [lmin, lmax].
  task automatic lat_phase(int unsigned lmin, int unsigned lmax, int unsigned n);
    host_seq s = new();
    int unsigned blocks = cfg.data_pages * 4096 / 512;
    int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_8);
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned blk = $urandom % blocks;
      longint unsigned a = cfg.data_base + 512 * longint'(blk);
      int vd = 8 * (1 + int'(i % 3));
      void'(s.add_vec(
          "vle32",
          host_isa::mem(
              0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(4), vd
          ),
          a,
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_8,
          vl
      ));
    end
    e.cfg.lat_min = lmin;
    e.cfg.lat_max = lmax;
    run_prog(s);
    check_hist($sformatf("after %0d loads at latency %0d..%0d", n, lmin, lmax));
  endtask

  // One single-burst vle32 at LMUL 1 from a random 512-byte block of the data region, with the
  // slave's latency fixed at lat; returns the latencies the bench measured (AR handshake to
  // first R beat) and their count.
  task automatic one_burst(int unsigned lat, output longint unsigned lo, output longint unsigned hi,
                           output longint unsigned n);
    host_seq s = new();
    int unsigned blocks = cfg.data_pages * 4096 / 512;
    int unsigned blk = $urandom % blocks;
    longint unsigned a = cfg.data_base + 512 * longint'(blk);
    void'(s.add_vec(
        "vle32",
        host_isa::mem(
            0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(4), 8
        ),
        a,
        pip_isa_pkg::SEW_32,
        pip_isa_pkg::LMUL_1,
        host_isa::vlmax(
            pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_1)
    ));
    e.cfg.lat_min = lat;
    e.cfg.lat_max = lat;
    lat_mon.phase_start();
    run_prog(s);
    lo = lat_mon.ph_min;
    hi = lat_mon.ph_max;
    n  = lat_mon.ph_samples;
  endtask

  // Two phases per bucket bound B of the control block's specification (16, 32, 64, 96, 128,
  // 192, 256): one burst of latency B - 1 (the bucket below) and one of latency B (the bucket
  // from B), one load per program so that no burst waits behind another on R. A bound one
  // cycle off in either direction moves one of the two into the neighbouring bucket, which
  // check_hist reports. The slave's latency setting that gives a measured latency T is found
  // first (calibration burst); a phase whose burst is not measured at exactly T fails, as
  // the bound would then not be checked.
  task automatic bound_phases();
    int unsigned bound[rd_lat_monitor::NBUCKETS-1] = '{16, 32, 64, 96, 128, 192, 256};
    int unsigned cal = 48;
    int offset;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned n;
    one_burst(cal, lo, hi, n);
    if (n != 1 || lo != hi) begin
      tb_log::error(
          $sformatf(
          "latency calibration at slave latency %0d: %0d bursts, latency %0d..%0d", cal, n, lo, hi
          ));
      return;
    end
    offset = int'(lo) - int'(cal);
    tb_log::info($sformatf("slave latency %0d measured as %0d", cal, lo));
    foreach (bound[k]) begin
      for (int unsigned t = bound[k] - 1; t <= bound[k]; t++) begin
        longint unsigned c0 = lat_mon.counts[rd_lat_monitor::bucket(longint'(t))];
        one_burst(int'(t) - offset, lo, hi, n);
        if (n == 0 || lo != longint'(t) || hi != longint'(t)) begin
          tb_log::error($sformatf(
                        "bound %0d phase: %0d bursts at latency %0d..%0d, expected latency %0d",
                        bound[k],
                        n,
                        lo,
                        hi,
                        t
                        ));
        end else if (lat_mon.counts[rd_lat_monitor::bucket(longint'(t))] - c0 != n) begin
          tb_log::error($sformatf(
                        "bound %0d phase: bursts of latency %0d outside bucket %0d",
                        bound[k],
                        t,
                        rd_lat_monitor::bucket(
                            longint'(t)
                        )
                        ));
        end
        check_hist($sformatf("after the bound %0d phase (latency %0d)", bound[k], t));
      end
    end
  endtask

  // ---- directed programs
  function logic [31:0] vmv(int vd, int vs2);  // vadd.vi vd, vs2, 0
    return host_isa::opv(6'b000000, pip_isa_pkg::F3_OPIVI, 1, vs2, 0, vd);
  endfunction

  task automatic run_prog(host_seq s);
    e.host.load(s);
    e.wait_idle();
  endtask

  function host_seq one(int vd, int vs2);
    host_seq s = new();
    void'(s.add_vec(
        "vadd.vi",
        vmv(
            vd, vs2
        ),
        0,
        3'd3,
        pip_isa_pkg::LMUL_1,
        host_isa::vlmax(
            3'd3, pip_isa_pkg::LMUL_1
        ),
        0,
        1,
        1
    ));
    return s;
  endfunction

  // Checks INT_STATUS, o_irq and the W1C clear of one status bit.
  task automatic check_irq(string what, int unsigned bitn);
    logic [31:0] st;
    rd32(A_INT_STATUS, st);
    if (st != (32'h1 << bitn)) begin
      tb_log::error($sformatf("%s: INT_STATUS %h, expected %h", what, st, 32'h1 << bitn));
    end
    if (e.pvif.irq !== 1'b1) tb_log::error($sformatf("%s: o_irq low with the cause enabled", what));
    wr32(A_INT_STATUS, 32'h1 << bitn);
    e.wait_cycles(2);
    if (e.pvif.irq !== 1'b0) tb_log::error($sformatf("%s: o_irq high after the W1C clear", what));
    expect32({what, ": INT_STATUS after W1C"}, A_INT_STATUS, 32'h0);
  endtask

  // One injection of one (dbl = 0) or two bits into word reg_w * EGS_PER_REG (EG 0) of a
  // random lane, written by vadd.vi reg_w, src, 0 and read by vadd.vi dst, reg_w, 0.
  task automatic inject(bit dbl, int reg_w, int src, int dst);
    int unsigned lane = $urandom % pip_pkg::NLANES;
    int unsigned word = reg_w * pip_pkg::EGS_PER_REG;
    int unsigned bank = word % pip_pkg::NBANKS;
    int unsigned b0 = $urandom % 64;  // data bits: the correction shows in the data
    int unsigned b1 = b0;
    logic [71:0] flip;
    logic [7:0] syn;
    logic [31:0] d;
    string what = dbl ? "double-bit injection" : "single-bit injection";
    logic [11:0] a_log = dbl ? A_ECC_UE_LOG : A_ECC_CE_LOG;
    logic [11:0] a_cnt = dbl ? A_ECC_UE_CNT : A_ECC_CE_CNT;
    logic [31:0] cnt_before;
    if (dbl) while (b1 == b0) b1 = $urandom % 64;
    flip = (72'h1 << b0) | (72'h1 << b1);
    syn  = e.sb.syndrome(flip);
    tb_log::info($sformatf(
                 "%s: v%0d EG 0 (word %0d) lane %0d bank %0d, bits %0d %0d, syndrome %h",
                 what,
                 reg_w,
                 word,
                 lane,
                 bank,
                 b0,
                 b1,
                 syn
                 ));
    rd32(a_cnt, cnt_before);
    wr32(A_EINJ, {1'b0, 7'(b1), 1'b0, 7'(b0), 2'b0, 2'(bank), 1'b0, 3'(lane), 6'b0, dbl, 1'b1});
    e.wait_cycles(4);
    if (e.pvif.irq !== 1'b0) tb_log::error($sformatf("%s: o_irq high before the error", what));
    run_prog(one(reg_w, src));
    rd32(A_EINJ, d);
    if (d[0]) tb_log::error($sformatf("%s: EINJ.ARM still set after the write (EINJ %h)", what, d));
    expect32({what, ": count before the read"}, a_cnt, cnt_before);
    if (dbl) begin
      // The double error is used as read: the reading instruction gets the flipped data bits.
      longint unsigned clean = pip_model_dpi_pkg::pip_model_vreg_word(e.h, reg_w, 0, int'(lane));
      pip_model_dpi_pkg::pip_model_set_vreg_word(e.h, reg_w, 0, int'(lane), clean ^ flip[63:0]);
    end
    run_prog(one(dst, reg_w));
    e.wait_cycles(4);
    expect32({what, ": count"}, a_cnt, cnt_before + 1);
    expect32({what, ": log"}, a_log, {1'b1, 12'b0, 3'(lane), 8'(word), syn});
    check_irq(what, dbl ? 1 : 0);
    if (dbl) run_prog(one(reg_w, src));  // rewrite the corrupted word
  endtask

  // ---- quiesce through QUIESCE.REQ
  task automatic check_quiesce();
    host_seq s = new();
    int unsigned n0;
    logic [31:0] d;
    for (int i = 0; i < 6; i++) begin
      void'(s.add_vec(
          "vadd.vi",
          vmv(
              10 + i, 20 + i
          ),
          0,
          3'd3,
          pip_isa_pkg::LMUL_1,
          host_isa::vlmax(
              3'd3, pip_isa_pkg::LMUL_1
          ),
          0,
          1,
          1
      ));
    end
    wr32(A_QUIESCE, 32'h1);
    e.wait_cycles(20);
    expect32("QUIESCE with REQ set (REQ and ACK)", A_QUIESCE, 32'h3);
    n0 = e.host.n_disp;
    e.host.load(s);
    for (int i = 0; i < 60; i++) begin
      e.wait_cycles(1);
      if (e.hvif.disp_ready !== 1'b0) begin
        tb_log::error("o_disp_ready high while QUIESCE.REQ is set");
        break;
      end
    end
    if (e.host.n_disp != n0) begin
      tb_log::error($sformatf(
                    "%0d instructions dispatched while QUIESCE.REQ is set", e.host.n_disp - n0));
    end
    wr32(A_QUIESCE, 32'h0);
    e.wait_idle();
    if (e.host.n_disp != n0 + 6) begin
      tb_log::error($sformatf(
                    "after the quiesce: %0d of 6 instructions dispatched", e.host.n_disp - n0));
    end
    rd32(A_QUIESCE, d);
    if (d != 0) tb_log::error($sformatf("QUIESCE after the clear: %h, expected 0", d));
  endtask

  virtual task body();
    fork
      lat_mon.run();
    join_none
    e.wait_cycles(20);
    check_id();
    check_unmapped();
    e.host.load(seq);
    tb_log::info($sformatf("random program: %0d items", seq.items.size()));
    e.wait_idle();
    check_counters("after the random program");
    check_hist("after the random program");
    expect32("INT_STATUS after the random program", A_INT_STATUS, 32'h0);
    wr32(A_INT_ENABLE, 32'h3);
    inject(0, 5, 17, 6);
    inject(1, 7, 18, 9);
    expect32("ECC_CE_CNT at the end", A_ECC_CE_CNT, 32'h1);
    check_quiesce();
    lat_phase(1, 40, 12);
    lat_phase(100, 300, 10);
    lat_phase(1030, 1100, 4);
    bound_phases();
    if (lat_mon.buckets_hit() != rd_lat_monitor::NBUCKETS) begin
      tb_log::error($sformatf(
                    "read latencies reached %0d of %0d buckets: the histogram check is incomplete",
                    lat_mon.buckets_hit(),
                    rd_lat_monitor::NBUCKETS
                    ));
    end
    check_counters("at the end");
  endtask

  virtual function string check();
    if (e.host.n_cpl == 0) return "no instruction completed";
    tb_log::info($sformatf("ctrl: %0d APB accesses, %0d unmapped addresses", n_apb, n_unmapped));
    return "";
  endfunction
endclass : test_ctrl
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
