// test_perm_ecc: a chained slide reading a register group that an older instruction is still
// writing, with a single-bit ECC error on the word it reads (requirements, corner case "a
// chained slide reading a group still being written, with an ECC correction on that
// operand"). Each round, at SEW 64 and LMUL 8:
// - EINJ is armed (single bit, random data bit and lane) for the bank of EG jt of v8, jt in
//   1 .. 3, while nothing else writes the VRF, so the first write of that lane and bank is
//   the producer's write of word 8 * EGS_PER_REG + jt;
// - the producer writes v8..v15: vdivu.vx (iterative divider, one EG after another) or
//   vlse64.v (one AXI transfer per element, latency 40..200); the slide reads v8..v15 in EG
//   order and writes v16..v23: vslideup.vx/.vi with an offset below one EG (so every
//   destination EG waits for its source EG), vslide1up.vx or vslide1down.vx, masked or not,
//   random policies;
// - checked: the scoreboard compares every word the slide writes with the reference model,
//   which holds the uncorrupted value, so the corrected data must be used; the slide's read of
//   the corrupted word is granted after the producer wrote it and before the producer wrote
//   its last EG (chaining into a group still being written), and that first read is the
//   PERM requester's; EINJ.ARM cleared; ECC_CE_CNT grows by the number of granted reads of that
//   word (the VRF read-request probe), ECC_UE_CNT not; ECC_CE_LOG holds the lane, the word and
//   the syndrome of the independent SECDED code of the scoreboard; INT_STATUS.ECC_CE, o_irq
//   and the W1C clear; ERR_CTRL.CE_LOG_CLR re-arms the log for the next round.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_perm_ecc extends test_base;
  // Register offsets (register map, "Summary")
  localparam logic [11:0] A_ERR_CTRL = 12'h018;
  localparam logic [11:0] A_INT_STATUS = 12'h020;
  localparam logic [11:0] A_INT_ENABLE = 12'h024;
  localparam logic [11:0] A_EINJ = 12'h040;
  localparam logic [11:0] A_ECC_CE_LOG = 12'h050;
  localparam logic [11:0] A_ECC_CE_CNT = 12'h058;
  localparam logic [11:0] A_ECC_UE_CNT = 12'h05C;
  localparam int unsigned ROUNDS = 8;
  localparam int unsigned EGS = pip_pkg::EGS_PER_REG;
  localparam int unsigned SRC = 8;  // producer destination, slide source group
  localparam int unsigned DST = 16;  // slide destination group

  // Observed in the current round (monitor)
  bit watch;
  int unsigned tw;  // corrupted word
  longint unsigned t_wr_tw;  // producer's write of tw
  longint unsigned t_wr_last;  // producer's last write of its group
  longint unsigned t_rd_tw;  // first granted read of tw
  int unsigned n_rd_tw;  // granted reads of tw
  int unsigned rd_rq;  // requester of the first read
  int unsigned n_chained;  // rounds whose read of tw preceded the producer's last write

  function new();
    super.new();
    name = "perm_ecc";
  endfunction

  virtual function void configure();
    cfg.lat_min = 40;
    cfg.lat_max = 200;
  endfunction

  virtual function string prepare();
    e.init_data();
    e.init_system();
    return "";
  endfunction

  // ---- APB4 accesses through the agent
  task automatic access (bit wr, logic [11:0] a, logic [31:0] wd, output logic [31:0] rd);
    apb_item it = new();
    it.write = wr;
    it.addr  = a;
    it.wdata = wd;
    it.strb  = 4'hF;
    it.prot  = 3'($urandom);
    e.apb.push(it);
    while (!it.done) e.wait_cycles(1);
    if (it.slverr) tb_log::error($sformatf("APB access of mapped address %h: PSLVERR", a));
    rd = it.rdata;
  endtask

  task automatic rd32(logic [11:0] a, output logic [31:0] d);
    access (0, a, '0, d);
  endtask

  task automatic wr32(logic [11:0] a, logic [31:0] d);
    logic [31:0] unused;
    access (1, a, d, unused);
  endtask

  task automatic expect32(string what, logic [11:0] a, logic [31:0] exp);
    logic [31:0] d;
    rd32(a, d);
    if (d !== exp) tb_log::error($sformatf("%s (%h): read %h, expected %h", what, a, d, exp));
  endtask

  // ---- VRF probes: reads of tw (any requester) and the producer's writes of its group
  task automatic monitor();
    forever begin
      @(posedge e.cvif.clk);
      if (!watch || !e.cvif.rst_n) continue;
      for (int r = 0; r < pip_pkg::NRQ; r++) begin
        if (e.rvif.rreq[r].valid && e.rvif.rgnt[r] && int'(e.rvif.rreq[r].word) == tw) begin
          if (n_rd_tw == 0) begin
            t_rd_tw = e.cvif.cycle;
            rd_rq   = r;
          end
          n_rd_tw++;
        end
      end
      for (int c = 0; c < pip_pkg::NWCH; c++) begin
        int w = int'(e.wvif.vrf_wr[c].word);
        if (!e.wvif.vrf_wr[c].valid) continue;
        if (w == int'(tw)) t_wr_tw = e.cvif.cycle;
        if (w >= int'(SRC * EGS) && w < int'((SRC + 8) * EGS) && e.cvif.cycle > t_wr_last) begin
          t_wr_last = e.cvif.cycle;
        end
      end
    end
  endtask

  // ---- programs
  function host_item vec(host_seq s, string mnem, logic [31:0] insn, logic [63:0] opa);
    host_item it = s.add_vec(
        mnem,
        insn,
        opa,
        pip_isa_pkg::SEW_64,
        pip_isa_pkg::LMUL_8,
        host_isa::vlmax(
            pip_isa_pkg::SEW_64, pip_isa_pkg::LMUL_8
        ),
        0,
        1'($urandom),
        1'($urandom)
    );
    return it;
  endfunction

  // Every register from random memory (whole-register loads).
  function host_seq preamble();
    host_seq s = new();
    for (int r = 0; r < 32; r += 8) begin
      void'(s.add_vec(
          "vl8re64",
          host_isa::mem(
              0, 7, 1, pip_isa_pkg::UMOP_WHOLE, 10, pip_isa_pkg::MW_E64, r
          ),
          cfg.data_base + longint'(r) * pip_cfg_pkg::VLEN / 8,
          pip_isa_pkg::SEW_64,
          pip_isa_pkg::LMUL_1,
          0
      ));
    end
    return s;
  endfunction

  function host_seq round_prog(int unsigned k, output string what);
    host_seq s = new();
    int unsigned epe = pip_pkg::DLEN_BYTES / 8;  // elements per EG at SEW 64
    bit vm = 1'($urandom);
    if (k % 2 == 0) begin
      void'(vec(
          s,
          "vdivu.vx",
          host_isa::opv(
              6'b100000, pip_isa_pkg::F3_OPMVX, 1, 24, 11, SRC
          ),
          64'(host_rand_seq::urange(
              3, 100000))
      ));
      what = "vdivu.vx";
    end else begin
      // A strided load: one AXI transfer per element, so its EGs are written one by one,
      // each some cycles after the previous one.
      int unsigned n = host_isa::vlmax(pip_isa_pkg::SEW_64, pip_isa_pkg::LMUL_8);
      longint stride = 8 * longint'(host_rand_seq::urange(1, 4));
      longint unsigned base = cfg.data_base + 64'(8 * host_rand_seq::urange(0, 256));
      host_item it;
      if ($urandom % 2 != 0) begin
        base   = base + (longint'(n) - 1) * stride;
        stride = -stride;
      end
      it = vec(
          s,
          "vlse64",
          host_isa::mem_mop(
              0, pip_isa_pkg::MOP_STRIDED, 1, 11, 10, pip_isa_pkg::MW_E64, SRC
          ),
          base
      );
      it.disp.opb = stride;
      what = $sformatf("vlse64.v (stride %0d)", stride);
    end
    case ((k / 2) % 4)
      0: begin
        void'(vec(
            s,
            "vslideup.vx",
            host_isa::opv(
                6'b001110, pip_isa_pkg::F3_OPIVX, vm, SRC, 12, DST
            ),
            64'(host_rand_seq::urange(
                0, epe - 1))
        ));
        what = {what, " -> vslideup.vx"};
      end
      1: begin
        void'(vec(
            s,
            "vslideup.vi",
            host_isa::opv(
                6'b001110,
                pip_isa_pkg::F3_OPIVI,
                vm,
                SRC,
                int'(host_rand_seq::urange(
                    1, epe - 1
                )),
                DST
            ),
            0
        ));
        what = {what, " -> vslideup.vi"};
      end
      2: begin
        void'(vec(
            s,
            "vslide1up.vx",
            host_isa::opv(
                6'b001110, pip_isa_pkg::F3_OPMVX, vm, SRC, 12, DST
            ),
            {
              $urandom, $urandom
            }
        ));
        what = {what, " -> vslide1up.vx"};
      end
      default: begin
        void'(vec(
            s,
            "vslide1down.vx",
            host_isa::opv(
                6'b001111, pip_isa_pkg::F3_OPMVX, vm, SRC, 12, DST
            ),
            {
              $urandom, $urandom
            }
        ));
        what = {what, " -> vslide1down.vx"};
      end
    endcase
    if (!vm) what = {what, ".t"};
    return s;
  endfunction

  task automatic round(int unsigned k);
    int unsigned jt = host_rand_seq::urange(1, 3);
    int unsigned lane = $urandom % pip_cfg_pkg::NLANES;
    int unsigned b0 = $urandom % 64;
    int unsigned bank;
    logic [71:0] flip;
    logic [7:0] syn;
    logic [31:0] ce0;
    logic [31:0] ue0;
    logic [31:0] d;
    string what;
    host_seq s = round_prog(k, what);
    tw   = SRC * EGS + jt;
    bank = tw % pip_pkg::NBANKS;
    flip = 72'h1 << b0;
    syn  = e.sb.syndrome(flip);
    rd32(A_ECC_CE_CNT, ce0);
    rd32(A_ECC_UE_CNT, ue0);
    t_wr_tw = 0;
    t_wr_last = 0;
    t_rd_tw = 0;
    n_rd_tw = 0;
    watch = 1;
    wr32(A_EINJ, {1'b0, 7'(b0), 1'b0, 7'(b0), 2'b0, 2'(bank), 1'b0, 3'(lane), 6'b0, 1'b0, 1'b1});
    e.wait_cycles(4);
    e.host.load(s);
    e.wait_idle();
    watch = 0;
    tb_log::info($sformatf(
                 {
                   "round %0d: %s; word %0d (v%0d EG %0d) lane %0d bank %0d bit %0d syndrome %h: ",
                   "written in cycle %0d, read by requester %0d in cycle %0d (%0d reads), ",
                   "producer's last write in cycle %0d"
                 },
                 k,
                 what,
                 tw,
                 tw / EGS,
                 tw % EGS,
                 lane,
                 bank,
                 b0,
                 syn,
                 t_wr_tw,
                 rd_rq,
                 t_rd_tw,
                 n_rd_tw,
                 t_wr_last
                 ));
    rd32(A_EINJ, d);
    if (d[0]) tb_log::error($sformatf("round %0d: EINJ.ARM still set (EINJ %h)", k, d));
    if (n_rd_tw == 0 || t_wr_tw == 0) begin
      tb_log::error($sformatf("round %0d: word %0d was not written and read", k, tw));
    end else begin
      if (rd_rq != pip_pkg::RQ_PERM) begin
        tb_log::error($sformatf(
                      "round %0d: word %0d first read by requester %0d, not the slide's (%0d)",
                      k,
                      tw,
                      rd_rq,
                      pip_pkg::RQ_PERM
                      ));
      end
      if (t_rd_tw <= t_wr_tw) begin
        tb_log::error($sformatf(
                      "round %0d: word %0d read in cycle %0d, not after its write in cycle %0d",
                      k,
                      tw,
                      t_rd_tw,
                      t_wr_tw
                      ));
      end
      if (t_rd_tw < t_wr_last) n_chained++;
      else begin
        tb_log::error($sformatf(
                      {
                        "round %0d: the slide read word %0d in cycle %0d, after the producer's ",
                        "last write in cycle %0d: no chaining into a group being written"
                      },
                      k,
                      tw,
                      t_rd_tw,
                      t_wr_last
                      ));
      end
    end
    expect32("ECC_CE_CNT", A_ECC_CE_CNT, ce0 + n_rd_tw);
    expect32("ECC_UE_CNT", A_ECC_UE_CNT, ue0);
    expect32("ECC_CE_LOG", A_ECC_CE_LOG, {1'b1, 12'b0, 3'(lane), 8'(tw), syn});
    rd32(A_INT_STATUS, d);
    if (d != 32'h1) tb_log::error($sformatf("round %0d: INT_STATUS %h, expected 1", k, d));
    if (e.pvif.irq !== 1'b1) tb_log::error($sformatf("round %0d: o_irq low", k));
    wr32(A_INT_STATUS, 32'h1);
    wr32(A_ERR_CTRL, 32'h1);
    e.wait_cycles(2);
    if (e.pvif.irq !== 1'b0) tb_log::error($sformatf("round %0d: o_irq high after W1C", k));
    rd32(A_ECC_CE_LOG, d);
    if (d[31]) tb_log::error($sformatf("round %0d: ECC_CE_LOG valid after CE_LOG_CLR", k));
  endtask

  virtual task body();
    fork
      monitor();
    join_none
    e.wait_cycles(20);
    e.host.load(preamble());
    e.wait_idle();
    wr32(A_INT_ENABLE, 32'h1);
    for (int unsigned k = 0; k < ROUNDS; k++) round(k);
  endtask

  virtual function string check();
    if (e.host.n_cpl == 0) return "no instruction completed";
    tb_log::info($sformatf("perm_ecc: %0d of %0d rounds chained", n_chained, ROUNDS));
    if (n_chained != ROUNDS) return "not every round chained the slide into its producer";
    return "";
  endfunction
endclass : test_perm_ecc
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
