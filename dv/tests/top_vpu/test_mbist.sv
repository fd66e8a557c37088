// test_mbist: the top-level MBIST port (doc/integration.rst, "Ports"; the common-cells
// specification, "RAM wrappers"; the writeback specification, "Ports") over every RAM select
// the integration specification lists: the VRF banks (lane * 4 + bank, 72-bit codewords in
// bits [71:0]), the LSU read data buffer (NLANES * 4, AXI data width) and the five result
// queue bodies (NLANES * 4 + 1 + s: row in the low address bits, slice index in the bit above
// it, a write repeats the data over the body word, a read returns slice k, zero above the
// word). The expected data comes from the bench's model of that behaviour (the geometry from
// the specifications' tables). With the functional side idle after reset and the VRF's
// reset-time init:
// - every row of every RAM written with random data (result queue writes with a random slice
//   index, which a write ignores), then one write to every unmapped select; every row and
//   slice read back (no access reached another RAM, no unmapped select reached any RAM);
// - per RAM a march C- (up w P; up r P, w ~P; down r ~P, w P; down r P) over the backgrounds
//   all-zero and 0x55..55, every slice read;
// - 400 back-to-back reads of random RAMs, rows and slices: the read data of each is the RAM
//   selected by that read.
// Every read is checked in the cycle after it (at the falling edge), so reads, writes and
// reads of other RAMs follow each other back to back. What an unmapped select reads is not
// specified by the integration specification: not checked. After MBIST the unit is reset
// (the writeback specification, "Ports"). A failing select is named once with its first
// wrong read, and at the end with its count of wrong reads.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_mbist extends test_base;
  localparam int unsigned MW = pip_pkg::MBIST_W;
  localparam int unsigned NRAM_VRF = pip_pkg::NLANES * 4;
  localparam int unsigned SEL_RDB = NRAM_VRF;
  localparam int unsigned SEL_RESQ = NRAM_VRF + 1;
  localparam int unsigned NRAMS = NRAM_VRF + 1 + 5;
  localparam int unsigned WMAX = 512;

  static virtual tb_mbist_if vif;

  // Geometry of RAM select s: rows, word width, slice address bit (0: one slice), slices
  int unsigned rows[NRAMS];
  int unsigned width[NRAMS];
  int unsigned sbit[NRAMS];
  int unsigned nslc[NRAMS];
  // Model: the word stored at each row
  logic [WMAX-1:0] mem[int unsigned];  // key: select * 256 + row
  int unsigned n_rd;
  int unsigned n_wr;
  int unsigned n_bad;
  int unsigned n_bad_sel[NRAMS];

  function new();
    super.new();
    name = "mbist";
  endfunction

  // Geometry from the specifications: VRF bank rows and widths (common-cells specification,
  // "Flop or macro", table of where the rule puts the RAMs), result queue bodies (depth - 1
  // rows; record widths of that table; slice bits of the integration specification).
  function void geometry();
    int unsigned rq_rows[5] = '{6, 7, 9, 11, 3};
    int unsigned rq_w_sh[5] = '{140, 145, 144, 144, 139};
    int unsigned rq_w_ed[5] = '{271, 276, 275, 275, 270};
    int unsigned rq_sbit[5] = '{3, 3, 4, 4, 2};
    bit ed = (pip_cfg_pkg::CFG_NAME == "edge_dsp");
    for (int s = 0; s < NRAM_VRF; s++) begin
      rows[s]  = ed ? 16 : 8;
      width[s] = 72;
      sbit[s]  = 0;
    end
    rows[SEL_RDB]  = pip_cfg_pkg::RDB_BEATS;
    width[SEL_RDB] = ed ? 256 : 128;
    sbit[SEL_RDB]  = 0;
    for (int q = 0; q < 5; q++) begin
      rows[SEL_RESQ+q]  = rq_rows[q];
      width[SEL_RESQ+q] = ed ? rq_w_ed[q] : rq_w_sh[q];
      sbit[SEL_RESQ+q]  = rq_sbit[q];
    end
    foreach (rows[s]) nslc[s] = (sbit[s] == 0) ? 1 : (width[s] + MW - 1) / MW;
  endfunction

  function logic [MW-1:0] rand_word();
    logic [MW-1:0] w;
    for (int i = 0; i < MW; i += 32) w[i+:32] = $urandom();
    return w;
  endfunction

  // The word a write of d stores: d repeated from bit 0, truncated to the RAM's width.
  function logic [WMAX-1:0] stored(int unsigned s, logic [MW-1:0] d);
    logic [WMAX-1:0] w = '0;
    int unsigned wd = (s < NRAM_VRF) ? 72 : MW;
    for (int b = 0; b < int'(width[s]); b++) w[b] = d[b%wd];
    return w;
  endfunction

  // What a read of slice k of row r returns (zero above the word); the VRF banks: bits [71:0].
  function logic [MW-1:0] expect_rd(int unsigned s, int unsigned r, int unsigned k);
    if (!mem.exists(s * 256 + r)) begin
      tb_log::error($sformatf("test_mbist: select %0d row %0d read before written", s, r));
      return '0;
    end
    return MW'(mem[s*256+r] >> (k * MW));
  endfunction

  function logic [MW-1:0] cmp_mask(int unsigned s);
    return (s < NRAM_VRF) ? MW'({72{1'b1}}) : '1;
  endfunction

  // One cycle of the port: driven after a rising edge, sampled at the next one. The read data
  // of the access of the previous cycle is checked at the falling edge in between.
  bit                   pend;
  int unsigned          pend_s;
  int unsigned          pend_r;
  int unsigned          pend_k;
  logic        [MW-1:0] pend_x;
  string                pend_what;

  task automatic drive(bit en, int unsigned sel, bit we, int unsigned addr, logic [MW-1:0] wd);
    @(posedge e.cvif.clk);
    vif.en    <= en;
    vif.sel   <= 8'(sel);
    vif.we    <= we;
    vif.addr  <= 8'(addr);
    vif.wdata <= wd;
    @(negedge e.cvif.clk);
    if (pend) begin
      logic [MW-1:0] m = cmp_mask(pend_s);
      n_rd++;
      // !==: unknown read data is wrong
      if ((vif.rdata & m) !== (pend_x & m)) begin
        n_bad++;
        if (n_bad_sel[pend_s]++ == 0) begin
          tb_log::error($sformatf(
                        "%s: select %0d row %0d slice %0d read %h, expected %h",
                        pend_what,
                        pend_s,
                        pend_r,
                        pend_k,
                        vif.rdata & m,
                        pend_x & m
                        ));
        end
      end
    end
    pend = 1'b0;
  endtask

  task automatic idle();
    drive(1'b0, 0, 1'b0, 0, rand_word());
  endtask

  task automatic wr(int unsigned s, int unsigned r, int unsigned k, logic [MW-1:0] d);
    drive(1'b1, s, 1'b1, r | (k << sbit[s]), d);
    mem[s*256+r] = stored(s, d);
    n_wr++;
  endtask

  // A read; its data is checked in the next cycle (the next access may follow at once).
  task automatic rd(int unsigned s, int unsigned r, int unsigned k, string what);
    drive(1'b1, s, 1'b0, r | (k << sbit[s]), rand_word());
    pend      = 1'b1;
    pend_s    = s;
    pend_r    = r;
    pend_k    = k;
    pend_x    = expect_rd(s, r, k);
    pend_what = what;
  endtask

  task automatic rd_all(int unsigned s, int unsigned r, string what);
    for (int k = 0; k < int'(nslc[s]); k++) rd(s, r, k, what);
  endtask

  task automatic march(int unsigned s, logic [MW-1:0] p);
    for (int r = 0; r < int'(rows[s]); r++) wr(s, r, 0, p);
    for (int r = 0; r < int'(rows[s]); r++) begin
      rd_all(s, r, "march r0");
      wr(s, r, 0, ~p);
    end
    for (int r = int'(rows[s]) - 1; r >= 0; r--) begin
      rd_all(s, r, "march r1");
      wr(s, r, 0, p);
    end
    for (int r = int'(rows[s]) - 1; r >= 0; r--) rd_all(s, r, "march r0 final");
  endtask

  virtual task body();
    logic [MW-1:0] checker_bg;
    if (vif == null) begin
      tb_log::error("test_mbist: the harness's MBIST interface is not connected");
      return;
    end
    geometry();
    for (int i = 0; i < MW; i++) checker_bg[i] = i[0];
    // reset released and the VRF's reset-time init over (BANK_ROWS cycles, the VRF
    // specification, "Reset-time init")
    while (e.cvif.rst_n !== 1'b1) @(posedge e.cvif.clk);
    repeat (2 * pip_pkg::BANK_ROWS + 10) idle();
    // every RAM written with unique data, every unmapped select written, all read back
    for (int s = 0; s < NRAMS; s++) begin
      for (int r = 0; r < int'(rows[s]); r++) begin
        wr(s, r, (nslc[s] > 1) ? $urandom_range(nslc[s] - 1) : 0, rand_word());
      end
    end
    for (int s = NRAMS; s < 256; s++) begin
      drive(1'b1, s, 1'b1, $urandom_range(255), rand_word());
      n_wr++;
    end
    for (int s = 0; s < NRAMS; s++) begin
      for (int r = 0; r < int'(rows[s]); r++) rd_all(s, r, "unique data");
    end
    // march C- per RAM over two backgrounds
    for (int s = 0; s < NRAMS; s++) begin
      march(s, '0);
      march(s, checker_bg);
    end
    // back-to-back reads of different RAMs (read data of the RAM of each read)
    for (int s = 0; s < NRAMS; s++) begin
      for (int r = 0; r < int'(rows[s]); r++) wr(s, r, 0, rand_word());
    end
    for (int i = 0; i < 400; i++) begin
      int unsigned s = $urandom_range(NRAMS - 1);
      int unsigned r = $urandom_range(rows[s] - 1);
      rd(s, r, $urandom_range(nslc[s] - 1), "back-to-back");
    end
    repeat (4) idle();
    tb_log::info($sformatf(
                 "MBIST: %0d RAM selects, %0d writes, %0d reads checked", NRAMS, n_wr, n_rd));
    foreach (n_bad_sel[s]) begin
      if (n_bad_sel[s] != 0) begin
        tb_log::error($sformatf("MBIST: select %0d: %0d wrong reads", s, n_bad_sel[s]));
      end
    end
    // the writeback specification: MBIST is followed by a reset
    e.request_reset(cfg.reset_cycles);
    repeat (cfg.reset_cycles + 10) idle();
    e.wait_idle();
  endtask
endclass : test_mbist
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
