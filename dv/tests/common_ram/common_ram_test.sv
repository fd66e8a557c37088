// Random accesses and cycle-exact checking of one pip_ram_1r1w (ONE_PORT = 0) or pip_ram_1rw
// (ONE_PORT = 1) instance against a word-array model following the common-cells
// specification: read data one cycle after the read and held until the next read; 1R1W read
// during a write to the same address returns the old data; a 1RW write also reads the old
// data; scan enable blocks every access; MBIST enable hands the RAM to the MBIST port;
// o_mbist_rdata equals o_rdata; the array and the read data have no reset and survive a
// reset in the middle of the test. Words never written are not compared. Addresses are in
// range whenever their enable is high and random over the whole field otherwise.
// After an MBIST write to a 1R1W RAM the read data is not compared until the next read (the
// specification states read-first for MBIST writes of the one-port RAM only).
class common_ram_test #(
    int unsigned WORDS    = 16,
    int unsigned WIDTH    = 72,
    bit          ONE_PORT = 1'b0
);
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  typedef logic [WIDTH-1:0] word_t;

  virtual common_ram_if #(
      .ADDR_W(ADDR_W),
      .WIDTH (WIDTH)
  ) vif;
  string name;
  word_t mem[WORDS];
  bit written[WORDS];
  word_t rd_q;
  bit rd_known;
  int unsigned errors;
  int unsigned n_read;
  int unsigned n_checked;
  int unsigned n_collide;
  int unsigned n_mbist;
  int unsigned n_scan;
  int unsigned hot[4];  // a few addresses used often, so that reads meet writes

  function new(
  string inst_name,
  virtual common_ram_if #(
      .ADDR_W(ADDR_W),
      .WIDTH (WIDTH)
  ) inst_vif);
    name = inst_name;
    vif  = inst_vif;
    foreach (hot[i]) hot[i] = $urandom_range(WORDS - 1);
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 10) $display("%0t %s: %s", $time, name, what);
  endfunction

  function word_t random_word();
    word_t w;
    w = '0;
    for (int unsigned b = 0; b < WIDTH; b += 32) w = (w << 32) | word_t'($urandom());
    return w;
  endfunction

  function logic [ADDR_W-1:0] pick_addr();
    return ADDR_W'(($urandom_range(1) == 0) ? hot[$urandom_range(3)] : $urandom_range(WORDS - 1));
  endfunction

  function void read_word(logic [ADDR_W-1:0] a);
    rd_q     = mem[a];
    rd_known = written[a];
    n_read++;
  endfunction

  function void write_word(logic [ADDR_W-1:0] a, word_t w);
    mem[a]     = w;
    written[a] = 1'b1;
  endfunction

  // Model update at a rising edge, from the inputs of the cycle before it.
  function void model_edge();
    if (vif.scan_en) return;
    if (vif.mbist_en) begin
      n_mbist++;
      if (vif.mbist_we) begin
        if (ONE_PORT) read_word(vif.mbist_addr);
        else rd_known = 1'b0;
        write_word(vif.mbist_addr, vif.mbist_wdata);
      end else begin
        read_word(vif.mbist_addr);
      end
      return;
    end
    if (ONE_PORT) begin
      if (vif.req) read_word(vif.addr);
      if (vif.req && vif.we) write_word(vif.addr, vif.wdata);
    end else begin
      if (vif.re) read_word(vif.raddr);
      if (vif.re && vif.we && vif.raddr == vif.waddr) n_collide++;
      if (vif.we) write_word(vif.waddr, vif.wdata);
    end
  endfunction

  function void check_outputs();
    if (vif.mbist_rdata !== vif.rdata) fail("o_mbist_rdata differs from o_rdata");
    if (!rd_known) return;
    n_checked++;
    if (vif.rdata !== rd_q) fail($sformatf("o_rdata %h, expected %h", vif.rdata, rd_q));
  endfunction

  // Inputs of one cycle. mode 0: functional, 1: MBIST, 2: scan shift with random enables.
  // fill: write word fill_addr through the functional port.
  function void drive(int unsigned mode, bit in_reset, int fill_addr);
    bit en;
    vif.scan_en     = (mode == 2);
    vif.mbist_en    = (mode == 1) || (mode == 2 && $urandom_range(1) == 0);
    vif.mbist_we    = ($urandom_range(2) == 0);
    vif.mbist_addr  = (mode == 1) ? pick_addr() : ADDR_W'($urandom());
    vif.mbist_wdata = random_word();
    vif.wdata       = random_word();
    if (fill_addr >= 0) begin
      vif.re    = 1'b0;
      vif.raddr = ADDR_W'($urandom());
      vif.req   = 1'b1;
      vif.we    = 1'b1;
      vif.waddr = ADDR_W'(fill_addr);
      vif.addr  = ADDR_W'(fill_addr);
      return;
    end
    en        = !in_reset;
    vif.re    = en && ($urandom_range(99) < 60);
    vif.req   = en && ($urandom_range(99) < 70);
    vif.we    = en && ($urandom_range(99) < 50);
    vif.raddr = (vif.re || mode == 2) ? pick_addr() : ADDR_W'($urandom());
    vif.waddr = (vif.we || mode == 2) ? pick_addr() : ADDR_W'($urandom());
    vif.addr  = (vif.req || mode == 2) ? pick_addr() : ADDR_W'($urandom());
    if (mode == 2) begin
      vif.re  = 1'($urandom_range(1));
      vif.req = 1'($urandom_range(1));
      vif.we  = 1'($urandom_range(1));
    end
  endfunction

  task run(int unsigned cycles);
    int unsigned reset_at;
    int unsigned mode;
    int unsigned mode_left;
    bit          in_reset;
    reset_at  = WORDS + cycles / 2;
    vif.rst_n = 1'b0;
    drive(0, 1'b1, -1);
    mode      = 0;
    mode_left = 0;
    for (int unsigned cyc = 0; cyc < WORDS + cycles; cyc++) begin
      @(posedge vif.clk);
      model_edge();
      #1;
      in_reset  = (cyc < 2 || (cyc >= reset_at && cyc < reset_at + 3));
      vif.rst_n = !in_reset;
      if (cyc >= 2 && cyc < WORDS + 2) begin
        drive(0, 1'b0, int'(cyc - 2));  // fill every word once
      end else begin
        if (mode_left == 0) begin
          mode      = ($urandom_range(9) < 6) ? 0 : ($urandom_range(1) == 0) ? 1 : 2;
          mode_left = $urandom_range(5, 60);
        end
        mode_left--;
        drive(in_reset ? 0 : mode, in_reset, -1);
        if (mode == 2) n_scan++;
      end
      @(negedge vif.clk);
      check_outputs();
    end
    if (n_checked < cycles / 4 || n_mbist == 0 || n_scan == 0 ||
        (!ONE_PORT && n_collide == 0)) begin
      fail($sformatf(
           "traffic too thin: %0d checked, %0d MBIST, %0d scan, %0d collisions",
           n_checked,
           n_mbist,
           n_scan,
           n_collide
           ));
    end
    $display("%s: %0d reads, %0d compared, %0d collisions, %0d MBIST, %0d scan, %0d errors", name,
             n_read, n_checked, n_collide, n_mbist, n_scan, errors);
  endtask
endclass
