// wb_mbist_test: MBIST of the five result queue bodies through pip_wb's test ports, with the
// functional side idle after a reset (the writeback specification, "Ports", test ports; the
// common-cells specification, "RAM wrappers", MBIST word). Model: body s has resq_depth(s) - 1
// rows of the record width of the specification's placement table (the common-cells
// specification, "Flop or macro": 140/145/144/144/139 bits at Sensor-Hub, 271/276/275/275/270
// at Edge-DSP); the address is the row in the low bits and the slice index in the bit above
// (bit 3, 3, 4, 4, 2: the integration specification, "Ports"); a write stores the MBIST word
// repeated over the body word whatever the slice index; o_mbist_rdata is slice k of the body
// read data (zero above the word) of the queue of the last MBIST access, k being that queue's
// slice index of its last MBIST read (0 after reset); scan enable blocks every access.
// Phases: every row of every body written, then every slice of every row read; a march C-
// (up w P; up r P, w ~P; down r ~P, w P; down r P) per body over the backgrounds all-zero
// and 0x55..55, every slice read; 3000 cycles of random accesses (random body, row, slice,
// read or write, idle cycles, scan-enable cycles with random MBIST enables). Checked in every
// cycle: o_mbist_rdata against the model (from the first read of the selected queue on), and
// no functional output (VRF write, write progress, credit, retirement, completion): the
// queues' control state takes no part. The unit is reset afterwards (wb_test then runs its
// traffic on it).
class wb_mbist_test;
  localparam int unsigned NRES = pip_pkg::NRES;
  localparam int unsigned MW = pip_pkg::MBIST_W;
  localparam int unsigned WMAX = 512;

  virtual wb_if vif;
  int unsigned errors;
  int unsigned rows[NRES];
  int unsigned width[NRES];
  int unsigned sbit[NRES];
  int unsigned nslc[NRES];
  logic [WMAX-1:0] mem[NRES][$];
  logic [WMAX-1:0] rd_word[NRES];
  bit rd_known[NRES];
  int unsigned rd_slice[NRES];
  int sel_q;
  int unsigned n_rd[NRES];
  int unsigned n_wr[NRES];
  int unsigned n_checked;
  int unsigned n_scan;

  function new(virtual wb_if inst_vif);
    int unsigned w_sh[NRES] = '{140, 145, 144, 144, 139};
    int unsigned w_ed[NRES] = '{271, 276, 275, 275, 270};
    int unsigned sb[NRES] = '{3, 3, 4, 4, 2};
    bit ed = (pip_cfg_pkg::CFG_NAME == "edge_dsp");
    vif = inst_vif;
    for (int unsigned s = 0; s < NRES; s++) begin
      rows[s]  = pip_pkg::resq_depth(s) - 1;
      width[s] = ed ? w_ed[s] : w_sh[s];
      sbit[s]  = sb[s];
      nslc[s]  = (width[s] + MW - 1) / MW;
      for (int unsigned r = 0; r < rows[s]; r++) mem[s].push_back('x);
    end
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t wb MBIST: %s", $time, what);
  endfunction

  function logic [MW-1:0] rand_word();
    logic [MW-1:0] w;
    for (int i = 0; i < MW; i += 32) w[i+:32] = $urandom();
    return w;
  endfunction

  function logic [WMAX-1:0] repeated(int unsigned wd, logic [MW-1:0] d);
    logic [WMAX-1:0] w = '0;
    for (int b = 0; b < int'(wd); b++) w[b] = d[b%MW];
    return w;
  endfunction

  // Model update at a rising edge, from the inputs of the cycle before it.
  function void model_edge();
    int s = -1;
    int unsigned row;
    int unsigned k;
    if (!vif.rst_n) begin
      sel_q = -1;
      foreach (rd_slice[q]) begin
        rd_slice[q] = 0;
        rd_known[q] = 1'b0;
      end
      return;
    end
    if (vif.scan_en) return;
    for (int q = 0; q < int'(NRES); q++) if (vif.mbist_en[q]) s = q;
    if (s < 0) return;
    row   = int'(vif.mbist_addr) & ((1 << sbit[s]) - 1);
    k     = int'(vif.mbist_addr) >> sbit[s];
    sel_q = s;
    if (vif.mbist_we) begin
      mem[s][row] = repeated(width[s], vif.mbist_wdata);
      n_wr[s]++;
    end else begin
      rd_word[s]  = mem[s][row];
      rd_known[s] = 1'b1;
      rd_slice[s] = k;
      n_rd[s]++;
    end
  endfunction

  function void check_outputs();
    logic [MW-1:0] exp;
    for (int unsigned c = 0; c < pip_pkg::NWCH; c++) begin
      if (vif.vrf_wr[c].valid !== 1'b0 || vif.wprog[c].valid !== 1'b0)
        fail($sformatf("write channel %0d active during MBIST", c));
    end
    for (int unsigned s = 0; s < NRES; s++) begin
      if (vif.res_credit[s] !== 1'b0) fail($sformatf("credit of source %0d during MBIST", s));
    end
    if (vif.retire_valid !== 1'b0 || vif.cpl_valid !== 1'b0) begin
      fail("retirement or completion during MBIST");
    end
    if (sel_q < 0 || !rd_known[sel_q]) return;
    exp = MW'(rd_word[sel_q] >> (rd_slice[sel_q] * MW));
    n_checked++;
    if (vif.mbist_rdata !== exp) begin
      fail($sformatf(
           "queue %0d slice %0d: o_mbist_rdata %h, expected %h",
           sel_q,
           rd_slice[sel_q],
           vif.mbist_rdata,
           exp
           ));
    end
  endfunction

  // One cycle: the edge, the model and the checks, then the inputs of the next cycle.
  task automatic cycle(bit scan, logic [NRES-1:0] en, bit we, logic [7:0] addr, logic [MW-1:0] d);
    @(posedge vif.clk);
    #1;
    model_edge();
    check_outputs();
    vif.scan_en     = scan;
    vif.mbist_en    = en;
    vif.mbist_we    = we;
    vif.mbist_addr  = addr;
    vif.mbist_wdata = d;
    if (scan) n_scan++;
  endtask

  task automatic idle();
    cycle(1'b0, '0, 1'($urandom()), 8'($urandom()), rand_word());
  endtask

  task automatic wr(int unsigned s, int unsigned r, int unsigned k, logic [MW-1:0] d);
    cycle(1'b0, NRES'(1) << s, 1'b1, 8'(r + (k << sbit[s])), d);
  endtask

  task automatic rd(int unsigned s, int unsigned r, int unsigned k);
    cycle(1'b0, NRES'(1) << s, 1'b0, 8'(r + (k << sbit[s])), rand_word());
  endtask

  task automatic march(int unsigned s, logic [MW-1:0] p);
    for (int r = 0; r < int'(rows[s]); r++) wr(s, r, 0, p);
    for (int r = 0; r < int'(rows[s]); r++) begin
      for (int k = 0; k < int'(nslc[s]); k++) rd(s, r, k);
      wr(s, r, 0, ~p);
    end
    for (int r = int'(rows[s]) - 1; r >= 0; r--) begin
      for (int k = 0; k < int'(nslc[s]); k++) rd(s, r, k);
      wr(s, r, 0, p);
    end
    for (int r = int'(rows[s]) - 1; r >= 0; r--) begin
      for (int k = 0; k < int'(nslc[s]); k++) rd(s, r, k);
    end
  endtask

  task automatic reset();
    vif.rst_n = 1'b0;
    vif.alloc = '0;
    foreach (vif.res[s]) vif.res[s] = '0;
    vif.sb_head = '0;
    repeat (3) idle();
    vif.rst_n = 1'b1;
  endtask

  task run();
    logic [MW-1:0] cb;
    for (int i = 0; i < int'(MW); i++) cb[i] = i[0];
    sel_q = -1;
    reset();
    repeat (4) idle();
    // every row of every body, then every slice
    for (int unsigned s = 0; s < NRES; s++) begin
      for (int unsigned r = 0; r < rows[s]; r++) wr(s, r, $urandom_range(nslc[s] - 1), rand_word());
    end
    for (int unsigned s = 0; s < NRES; s++) begin
      for (int unsigned r = 0; r < rows[s]; r++) begin
        for (int unsigned k = 0; k < nslc[s]; k++) rd(s, r, k);
      end
    end
    for (int unsigned s = 0; s < NRES; s++) begin
      march(s, '0);
      march(s, cb);
    end
    // random accesses, idle and scan cycles
    for (int i = 0; i < 3000; i++) begin
      int unsigned s = $urandom_range(NRES - 1);
      int unsigned r = $urandom_range(rows[s] - 1);
      int unsigned k = $urandom_range(nslc[s] - 1);
      case ($urandom_range(
          9
      ))
        0: idle();
        1:
        cycle(1'b1, ($urandom_range(1) == 0) ? '0 : NRES'(1) << s, 1'($urandom()),
              8'(r + (k << sbit[s])), rand_word());
        2, 3, 4: wr(s, r, k, rand_word());
        default: rd(s, r, k);
      endcase
    end
    repeat (2) idle();
    vif.mbist_en = '0;
    for (int unsigned s = 0; s < NRES; s++) begin
      if (n_rd[s] < 4 * rows[s] * nslc[s] || n_wr[s] < 4 * rows[s]) begin
        fail($sformatf("queue %0d: only %0d reads, %0d writes", s, n_rd[s], n_wr[s]));
      end
    end
    if (n_scan == 0) fail("no scan cycle");
    for (int unsigned s = 0; s < NRES; s++) begin
      $display("wb MBIST: queue %0d: %0d rows x %0d slices, %0d reads, %0d writes", s, rows[s],
               nslc[s], n_rd[s], n_wr[s]);
    end
    $display("wb MBIST: %0d cycles checked, %0d scan cycles, %0d errors", n_checked, n_scan,
             errors);
  endtask
endclass
