// Cycle-exact checking of one pip_ram_1r1w with an MBIST word narrower than the RAM word
// (MBIST_W < WIDTH) against a model of the common-cells specification ("RAM wrappers", MBIST
// word): SLICES = ceil(WIDTH / MBIST_W); the MBIST address is the row in the low ADDR_W bits
// and the slice index above it; an MBIST write stores the MBIST word repeated over the RAM
// word (slice 0 in the low bits, the last slice truncated) whatever its slice index; an MBIST
// read makes its slice index the one o_mbist_rdata shows; o_mbist_rdata is at every cycle bits
// [k*MBIST_W +: MBIST_W] of o_rdata (zero above WIDTH), k being the slice index of the last
// MBIST read (0 after reset). o_rdata changes only in the cycle after a read (functional or
// MBIST; an MBIST write does not read) and holds otherwise; a 1R1W read of the word written in
// the same cycle returns the old word; scan enable blocks every access of both ports.
// First a directed pass: every row written through MBIST, every slice of every row read
// back. Then random cycles in runs of 1 to 12 cycles of functional, MBIST and scan traffic
// (so functional and MBIST accesses meet back to back, in both orders), with a reset in the
// middle (no enable during reset; the array and o_rdata survive it, the slice index returns
// to 0). Addresses and slice indices are in range whenever their enable is high.
class common_ram_slice_test #(
    int unsigned WORDS   = 16,
    int unsigned WIDTH   = 72,
    int unsigned MBIST_W = 32
);
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned SLICES = (WIDTH + MBIST_W - 1) / MBIST_W;
  localparam int unsigned SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 0;
  localparam int unsigned MBIST_AW = ADDR_W + SLICE_W;
  localparam int unsigned PAD_W = SLICES * MBIST_W;
  typedef logic [WIDTH-1:0] word_t;
  typedef logic [MBIST_W-1:0] mword_t;

  virtual common_ram_slice_if #(
      .ADDR_W  (ADDR_W),
      .WIDTH   (WIDTH),
      .MBIST_AW(MBIST_AW),
      .MBIST_W (MBIST_W)
  ) vif;
  string name;
  word_t mem[WORDS];
  bit written[WORDS];
  word_t rd_q;
  bit rd_known;
  int unsigned slice_q;
  int unsigned errors;
  int unsigned n_checked;
  int unsigned n_mb_wr;
  int unsigned n_mb_rd[SLICES];
  int unsigned n_func_rd;
  int unsigned n_scan;
  int unsigned n_f2m;  // an MBIST access in the cycle after a functional one
  int unsigned n_m2f;  // a functional access in the cycle after an MBIST one
  int unsigned last_mode;

  function new(string inst_name,
               virtual common_ram_slice_if #(
                   .ADDR_W  (ADDR_W),
                   .WIDTH   (WIDTH),
                   .MBIST_AW(MBIST_AW),
                   .MBIST_W (MBIST_W)
               ) inst_vif);
    name = inst_name;
    vif  = inst_vif;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 10) $display("%0t %s: %s", $time, name, what);
  endfunction

  function word_t random_word();
    word_t w = '0;
    for (int unsigned b = 0; b < WIDTH; b += 32) w = (w << 32) | word_t'($urandom());
    return w;
  endfunction

  function mword_t random_mword();
    mword_t w = '0;
    for (int unsigned b = 0; b < MBIST_W; b += 32) w = (w << 32) | mword_t'($urandom());
    return w;
  endfunction

  // The RAM word an MBIST write of d stores.
  function word_t repeated(mword_t d);
    word_t w;
    for (int unsigned b = 0; b < WIDTH; b++) w[b] = d[b%MBIST_W];
    return w;
  endfunction

  // Slice k of a RAM word, zero above WIDTH.
  function mword_t slice_of(word_t w, int unsigned k);
    logic [PAD_W-1:0] p = PAD_W'(w);
    return p[k*MBIST_W+:MBIST_W];
  endfunction

  function logic [MBIST_AW-1:0] mb_addr(int unsigned row, int unsigned k);
    return MBIST_AW'(row + (k << ADDR_W));
  endfunction

  function int unsigned mb_row(logic [MBIST_AW-1:0] a);
    return int'(a) & ((1 << ADDR_W) - 1);
  endfunction

  function int unsigned mb_slice(logic [MBIST_AW-1:0] a);
    return (SLICES > 1) ? (int'(a) >> ADDR_W) : 0;
  endfunction

  // Model update at a rising edge, from the inputs of the cycle before it.
  function void model_edge();
    if (!vif.rst_n) begin
      slice_q = 0;
      return;
    end
    if (vif.scan_en) return;
    if (vif.mbist_en) begin
      if (vif.mbist_we) begin
        n_mb_wr++;
        mem[mb_row(vif.mbist_addr)]     = repeated(vif.mbist_wdata);
        written[mb_row(vif.mbist_addr)] = 1'b1;
      end else begin
        rd_q     = mem[mb_row(vif.mbist_addr)];
        rd_known = written[mb_row(vif.mbist_addr)];
        slice_q  = mb_slice(vif.mbist_addr);
        n_mb_rd[slice_q]++;
      end
      return;
    end
    if (vif.re) begin
      rd_q     = mem[vif.raddr];
      rd_known = written[vif.raddr];
      n_func_rd++;
    end
    if (vif.we) begin
      mem[vif.waddr]     = vif.wdata;
      written[vif.waddr] = 1'b1;
    end
  endfunction

  function void check_outputs();
    if (!rd_known) return;
    n_checked++;
    if (vif.rdata !== rd_q) fail($sformatf("o_rdata %h, expected %h", vif.rdata, rd_q));
    if (vif.mbist_rdata !== slice_of(rd_q, slice_q)) begin
      fail($sformatf(
           "o_mbist_rdata %h, expected slice %0d of %h: %h",
           vif.mbist_rdata,
           slice_q,
           rd_q,
           slice_of(
               rd_q, slice_q
           )
           ));
    end
  endfunction

  // Inputs of one cycle. mode 0: idle, 1: functional, 2: MBIST, 3: scan shift with random
  // enables on both ports.
  function void drive(int unsigned mode);
    vif.scan_en = (mode == 3);
    vif.mbist_en = (mode == 2) || (mode == 3 && $urandom_range(1) == 0);
    vif.mbist_we = 1'($urandom_range(1));
    vif.mbist_addr = MBIST_AW'($urandom());
    vif.mbist_wdata = random_mword();
    vif.re = (mode == 1 && $urandom_range(99) < 70) || (mode == 3 && $urandom_range(1) == 0);
    vif.we = (mode == 1 && $urandom_range(99) < 50) || (mode == 3 && $urandom_range(1) == 0);
    vif.raddr = ADDR_W'($urandom_range(WORDS - 1));
    vif.waddr = ($urandom_range(2) == 0) ? vif.raddr : ADDR_W'($urandom_range(WORDS - 1));
    vif.wdata = random_word();
    if (mode == 2) vif.mbist_addr = mb_addr($urandom_range(WORDS - 1), $urandom_range(SLICES - 1));
  endfunction

  // One cycle: model update at the edge, inputs driven after it, outputs checked at the
  // falling edge.
  task step(int unsigned mode, bit rst_n);
    @(posedge vif.clk);
    model_edge();
    #1;
    vif.rst_n = rst_n;
    drive(mode);
    if (mode == 2 && last_mode == 1) n_f2m++;
    if (mode == 1 && last_mode == 2) n_m2f++;
    if (mode == 3) n_scan++;
    last_mode = mode;
    @(negedge vif.clk);
    check_outputs();
  endtask

  // Directed: every row written through MBIST (random slice index), every slice read.
  task sweep();
    for (int unsigned r = 0; r < WORDS; r++) begin
      @(posedge vif.clk);
      model_edge();
      #1;
      drive(0);
      vif.mbist_en    = 1'b1;
      vif.mbist_we    = 1'b1;
      vif.mbist_addr  = mb_addr(r, $urandom_range(SLICES - 1));
      vif.mbist_wdata = random_mword();
      @(negedge vif.clk);
      check_outputs();
    end
    for (int unsigned r = 0; r < WORDS; r++) begin
      for (int unsigned k = 0; k < SLICES; k++) begin
        @(posedge vif.clk);
        model_edge();
        #1;
        drive(0);
        vif.mbist_en   = 1'b1;
        vif.mbist_we   = 1'b0;
        vif.mbist_addr = mb_addr(r, k);
        @(negedge vif.clk);
        check_outputs();
      end
    end
  endtask

  task run(int unsigned cycles);
    int unsigned mode;
    int unsigned mode_left;
    int unsigned reset_at;
    rd_known  = 1'b0;
    slice_q   = 0;
    last_mode = 0;
    vif.rst_n = 1'b0;
    drive(0);
    repeat (2) step(0, 1'b0);
    step(0, 1'b1);
    sweep();
    reset_at  = cycles / 2;
    mode_left = 0;
    mode      = 0;
    for (int unsigned cyc = 0; cyc < cycles; cyc++) begin
      if (cyc >= reset_at && cyc < reset_at + 3) begin
        step(0, 1'b0);
        continue;
      end
      if (mode_left == 0) begin
        mode = ($urandom_range(9) < 4) ?
            1 : ($urandom_range(9) < 7) ? 2 : ($urandom_range(1) == 0) ? 3 : 0;
        mode_left = $urandom_range(1, 12);
      end
      mode_left--;
      step(mode, 1'b1);
    end
    step(0, 1'b1);
    if (n_checked < cycles / 4 || n_mb_wr == 0 || n_scan == 0 || n_func_rd == 0 ||
        n_f2m == 0 || n_m2f == 0) begin
      fail($sformatf(
           "traffic too thin: %0d checked, %0d MBIST writes, %0d scan, %0d reads, %0d/%0d switches",
           n_checked,
           n_mb_wr,
           n_scan,
           n_func_rd,
           n_f2m,
           n_m2f
           ));
    end
    foreach (n_mb_rd[k])
      if (n_mb_rd[k] < 2 * WORDS) fail($sformatf("slice %0d read too rarely", k));
    $display("%s: %0d slices, %0d compared, %0d MBIST writes, %0d scan, %0d errors", name, SLICES,
             n_checked, n_mb_wr, n_scan, errors);
  endtask
endclass
