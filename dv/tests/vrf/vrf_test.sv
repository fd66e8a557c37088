// vrf_test: cycle-accurate checks of pip_vrf_ctrl with its slices (doc/units/vrf.rst) against
// vrf_model, under random multi-port traffic of the 13 requesters (held until granted, random
// ages and words, random head) and the 4 write channels (at most one per bank, random lane
// enables), with codeword bit flips in the write data and armed error injections.
// Checked every cycle, for a grant in cycle t and L = VRF_RD_LAT of the package: o_rgnt (t),
// o_rprog (t+1), o_rrsp valid and corrected data (t+L: the word as written before cycle
// t+L-2, in which the banks read), o_bank_conflict_cnt (t+2), o_ecc_evt and both counts
// (t+L+1), o_einj_done (t), o_v0, o_init_done (init after every reset, BANK_ROWS cycles).
// Modes: "random" (traffic, flips, injections, a reset in the middle), "conflict" (every
// assignment of the 8 logical ports to the 4 banks, 4^8 patterns, all requests in one cycle),
// "ecc" (every single and double bit position of a word, read back), "mbist" (the MBIST port
// on every RAM and row, then functional reads of what it wrote).
class vrf_test;
  localparam int unsigned NRQ = pip_pkg::NRQ;
  localparam int unsigned NL = pip_cfg_pkg::NLANES;
  localparam int unsigned NB = pip_pkg::NBANKS;
  localparam int unsigned NWCH = pip_pkg::NWCH;
  localparam int unsigned LAT = pip_pkg::VRF_RD_LAT;
  localparam int unsigned NSLOT = 8;  // more than the longest check delay (L+1)
  typedef logic [$clog2(NSLOT)-1:0] slot_t;  // cycle mod NSLOT

  virtual vrf_if vif;
  vrf_model m;
  string mode;
  int unsigned errors;
  int unsigned cyc;

  // Requesters: the held request of each
  pip_pkg::pip_vrf_rreq_t rq[NRQ];
  bit granted[NRQ];
  int unsigned p_req;  // percent per idle requester and cycle
  int unsigned p_wr;  // percent per bank and cycle
  int unsigned p_flip;  // percent of written lane words with bit flips
  int unsigned hot[$];  // recently written words, read preferentially
  int unsigned forced[$];  // words to read next, in order

  // Expectations by the slot of their grant cycle (cycle mod NSLOT)
  bit slot_known[NSLOT];
  bit slot_gnt[NSLOT][NRQ];
  pip_pkg::pip_vrf_rreq_t slot_req[NSLOT][NRQ];
  pip_pkg::pip_eg_t slot_data[NSLOT][NRQ];
  int unsigned slot_bc[NSLOT];
  pip_pkg::pip_ecc_evt_t slot_ev[NSLOT];
  int unsigned slot_ns[NSLOT];
  int unsigned slot_nd[NSLOT];
  int unsigned since_reset;

  // MBIST access of the current cycle and the read data expected in the next one
  bit mb_en;
  bit mb_we;
  int unsigned mb_sel;
  int unsigned mb_row;
  logic [pip_pkg::ECC_W-1:0] mb_wdata;
  bit mb_chk;
  logic [pip_pkg::ECC_W-1:0] mb_exp;
  int unsigned n_mbist;

  // Coverage
  logic [71:0] flips[NL][pip_pkg::VRF_WORDS];  // bits flipped at the last write of a word
  bit cov_single[72];
  bit cov_double[72];
  int unsigned n_grants;
  int unsigned n_reads_checked;
  int unsigned n_conflicts;
  int unsigned n_single;
  int unsigned n_double;
  int unsigned n_einj;
  int unsigned n_patterns;
  int unsigned n_v0_writes;

  function new(virtual vrf_if inst_vif, string inst_mode);
    vif  = inst_vif;
    mode = inst_mode;
    m    = new();
    p_req = 40;
    p_wr = 30;
    p_flip = (mode == "ecc") ? 40 : ((mode == "random") ? 3 : 0);
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t vrf cycle %0d: %s", $time, cyc, what);
  endfunction

  function pip_pkg::pip_word_t pick_word(int unsigned bank, bit any_bank);
    int unsigned w;
    if (hot.size() > 0 && $urandom_range(99) < 50) begin
      w = hot[$urandom_range(hot.size()-1)];
      if (any_bank) return pip_pkg::pip_word_t'(w);
      return pip_pkg::pip_word_t'((w & ~3) | bank);
    end
    if ($urandom_range(9) == 0) w = $urandom_range(pip_pkg::EGS_PER_REG - 1);  // a v0 word
    else w = $urandom_range(pip_pkg::VRF_WORDS - 1);
    if (!any_bank) w = (w & ~3) | bank;
    return pip_pkg::pip_word_t'(w);
  endfunction

  function pip_pkg::pip_vrf_rreq_t new_req(int unsigned bank, bit any_bank);
    pip_pkg::pip_vrf_rreq_t r;
    r.valid = 1'b1;
    r.sb_id = pip_pkg::pip_sbid_t'($urandom());
    r.role  = pip_pkg::pip_role_e'($urandom_range(2));
    r.word  = pick_word(bank, any_bank);
    return r;
  endfunction

  function void drive_idle();
    foreach (rq[i]) begin
      rq[i] = '0;
      rq[i].word = pip_pkg::pip_word_t'($urandom());
      granted[i] = 1'b0;
      vif.rreq[i] = rq[i];
    end
    foreach (vif.wr[c]) begin
      vif.wr[c] = '0;
      vif.wr[c].data = {pip_cfg_pkg::NLANES{$urandom(), $urandom(), 8'($urandom())}};
    end
    vif.einj_valid = 1'b0;
    vif.einj_lane = '0;
    vif.einj_bank = '0;
    vif.einj_flip = '0;
    vif.mbist_en = 1'b0;
    vif.mbist_sel = '0;
    vif.mbist_we = 1'b0;
    vif.mbist_addr = '0;
    vif.mbist_wdata = '0;
  endfunction

  // ---- registered outputs of the current cycle
  function void check_outputs();
    slot_t s1;  // grants of cycle cyc-1: read progress
    slot_t s2;  // grants of cycle cyc-L: read data
    slot_t sb;  // arbitration of cycle cyc-2: bank conflict count
    slot_t s3;  // grants of cycle cyc-L-1: ECC report
    bit exp_done;
    exp_done = since_reset >= pip_pkg::BANK_ROWS;
    if (vif.init_done !== exp_done) begin
      fail($sformatf(
           "o_init_done %b in init cycle %0d, expected %b", vif.init_done, since_reset, exp_done));
    end
    if (mb_chk) begin
      n_mbist++;
      if (vif.mbist_rdata !== mb_exp) begin
        fail($sformatf(
             "o_mbist_rdata %h, expected %h (select %0d row %0d)",
             vif.mbist_rdata,
             mb_exp,
             mb_sel,
             mb_row
             ));
      end
    end
    if (exp_done && vif.v0 !== m.v0_copy())
      fail($sformatf("o_v0 %h, expected %h", vif.v0, m.v0_copy()));
    s1 = slot_t'(cyc - 1);
    s2 = slot_t'(cyc - LAT);
    sb = slot_t'(cyc - 2);
    s3 = slot_t'(cyc - LAT - 1);
    if (slot_known[s1]) begin
      for (int unsigned i = 0; i < NRQ; i++) begin
        if (vif.rprog[i].valid !== slot_gnt[s1][i] ||
            (slot_gnt[s1][i] && vif.rprog[i] !== slot_req[s1][i])) begin
          fail($sformatf(
               "o_rprog[%0d] %p, expected %0s%p",
               i,
               vif.rprog[i],
               slot_gnt[s1][i] ? "" : "not valid ",
               slot_req[s1][i]
               ));
        end
      end
    end
    if (slot_known[s2]) begin
      for (int unsigned i = 0; i < NRQ; i++) begin
        if (vif.rrsp[i].valid !== slot_gnt[s2][i]) begin
          fail($sformatf("o_rrsp[%0d].valid %b, expected %b", i, vif.rrsp[i].valid, slot_gnt[s2][i]
               ));
        end else if (slot_gnt[s2][i]) begin
          n_reads_checked++;
          if (vif.rrsp[i].data !== slot_data[s2][i]) begin
            fail($sformatf(
                 "o_rrsp[%0d].data of word %0d: %h, expected %h",
                 i,
                 slot_req[s2][i].word,
                 vif.rrsp[i].data,
                 slot_data[s2][i]
                 ));
          end
        end
      end
    end
    if (slot_known[sb] && int'(vif.bank_conflict_cnt) !== int'(slot_bc[sb])) begin
      fail($sformatf("o_bank_conflict_cnt %0d, expected %0d", vif.bank_conflict_cnt, slot_bc[sb]));
    end
    if (slot_known[s3]) begin
      if (vif.ecc_evt.valid !== slot_ev[s3].valid || (slot_ev[s3].valid &&
          vif.ecc_evt !== slot_ev[s3]) || int'(vif.ecc_single_cnt) !== int'(slot_ns[s3]) ||
          int'(vif.ecc_double_cnt) !== int'(slot_nd[s3])) begin
        fail($sformatf(
             "o_ecc_evt %p single %0d double %0d, expected %p %0d %0d",
             vif.ecc_evt,
             vif.ecc_single_cnt,
             vif.ecc_double_cnt,
             slot_ev[s3],
             slot_ns[s3],
             slot_nd[s3]
             ));
      end
    end
  endfunction

  // ---- inputs of the current cycle
  function void drive_requests(bit enable);
    for (int unsigned i = 0; i < NRQ; i++) begin
      if (granted[i]) rq[i].valid = 1'b0;
      granted[i] = 1'b0;
      if (!rq[i].valid && forced.size() > 0) begin
        rq[i] = new_req(0, 1'b1);
        rq[i].word = pip_pkg::pip_word_t'(forced.pop_front());
      end
      if (enable && !rq[i].valid && $urandom_range(99) < p_req) rq[i] = new_req(0, 1'b1);
      vif.rreq[i] = rq[i];
    end
    if ($urandom_range(7) == 0) vif.sb_head = vif.sb_head + 1'b1;
  endfunction

  function void drive_writes(bit enable);
    int unsigned perm[NWCH];
    foreach (perm[c]) perm[c] = c;
    perm.shuffle();
    foreach (vif.wr[c]) begin
      pip_pkg::pip_vrf_wr_t w;
      logic [71:0] wflip[NL];
      int unsigned b;
      b = perm[c];
      w = '0;
      w.word = pick_word(b, 1'b0);
      for (int unsigned l = 0; l < NL; l++) begin
        logic [63:0] d;
        logic [71:0] f;
        d = {$urandom(), $urandom()};
        if ($urandom_range(7) == 0) d = '0;
        f = '0;
        if ($urandom_range(99) < p_flip) f = flip_pattern();
        w.data[l] = m.code.encode(d) ^ f;
        wflip[l]  = f;
      end
      if (enable && $urandom_range(99) < p_wr) begin
        w.valid = 1'b1;
        case ($urandom_range(
            9
        ))
          0: w.lane_we = '0;
          1, 2: w.lane_we = pip_cfg_pkg::NLANES'($urandom());
          default: w.lane_we = '1;
        endcase
        for (int unsigned l = 0; l < NL; l++) begin
          if (w.lane_we[l]) flips[l][w.word] = wflip[l];
        end
        if (w.lane_we != 0) begin
          hot.push_back(int'(w.word));
          if (hot.size() > 12) void'(hot.pop_front());
          if (int'(w.word) < int'(pip_pkg::EGS_PER_REG)) n_v0_writes++;
        end
      end
      vif.wr[c] = w;
    end
  endfunction

  // One or two flipped code bits, positions walking over all 72 bits in ecc mode.
  int unsigned flip_pos;
  function logic [71:0] flip_pattern();
    logic [71:0] f;
    f = 72'(1) << (flip_pos % 72);
    if ((flip_pos / 72) % 2 == 1) f |= 72'(1) << ((flip_pos + 1 + $urandom_range(69)) % 72);
    flip_pos++;
    return f;
  endfunction

  function void drive_einj(bit enable);
    if (vif.einj_valid && m.einj_armed) return;  // held until done
    vif.einj_valid = 1'b0;
    if (enable && mode == "random" && $urandom_range(199) == 0) begin
      vif.einj_valid = 1'b1;
      vif.einj_lane  = pip_pkg::NLANES_W'($urandom_range(NL - 1));
      vif.einj_bank  = pip_pkg::BANK_W'($urandom_range(NB - 1));
      vif.einj_flip  = 72'(1) << $urandom_range(71);
      if ($urandom_range(1) == 1) vif.einj_flip |= 72'(1) << $urandom_range(71);
      m.arm(int'(vif.einj_lane), int'(vif.einj_bank), vif.einj_flip);
    end
  endfunction

  // ---- combinational outputs and the model step, in the middle of the cycle. The banks read
  // the words of a grant in cycle t + L - 2: L = 2 reads before this cycle's writes, L = 3 after
  // them (and before the writes of the next cycle).
  function void evaluate(bit enable);
    bit gnt[NRQ];
    int unsigned bc;
    slot_t s;
    s = slot_t'(cyc);
    m.arbitrate(vif.rreq, vif.sb_head, enable, gnt, bc);
    slot_known[s] = 1'b1;
    slot_bc[s] = bc;
    n_conflicts += bc;
    for (int unsigned i = 0; i < NRQ; i++) begin
      if (vif.rgnt[i] !== gnt[i]) begin
        fail($sformatf(
             "o_rgnt[%0d] %b, expected %b (request %p, head %0d)",
             i,
             vif.rgnt[i],
             gnt[i],
             vif.rreq[i],
             vif.sb_head
             ));
      end
      slot_gnt[s][i] = gnt[i];
      slot_req[s][i] = vif.rreq[i];
      // requesters follow the design's grant (a mismatch is reported above)
      granted[i] = vif.rgnt[i] === 1'b1;
      if (gnt[i]) n_grants++;
    end
    if (LAT == 2) begin
      read_granted(s);
      write_cycle();
    end else if (LAT == 3) begin
      write_cycle();
      read_granted(s);
    end else begin
      fail($sformatf("VRF_RD_LAT %0d: the bench knows 2 and 3", LAT));
    end
  endfunction

  // Data and ECC report of the reads granted in the cycle of slot s, from the stored words.
  function void read_granted(slot_t s);
    int word_rd[NB];
    foreach (word_rd[b]) word_rd[b] = -1;
    for (int unsigned i = 0; i < NRQ; i++) begin
      if (slot_gnt[s][i]) begin
        bit sg[NL];
        bit db[NL];
        pip_pkg::pip_word_t w;
        // syndromes are checked through the ECC report
        /* verilator lint_off UNUSEDSIGNAL */
        logic [7:0] sy[NL];
        /* verilator lint_on UNUSEDSIGNAL */
        w = slot_req[s][i].word;
        m.read(w, slot_data[s][i], sg, db, sy);
        word_rd[w[1:0]] = int'(w);
        for (int unsigned l = 0; l < NL; l++) begin
          for (int unsigned k = 0; k < 72; k++) begin
            if (flips[l][w][k] && sg[l]) cov_single[k] = 1'b1;
            if (flips[l][w][k] && db[l]) cov_double[k] = 1'b1;
          end
        end
      end
    end
    slot_ev[s] = m.ecc_report(word_rd, slot_ns[s], slot_nd[s]);
    n_single += slot_ns[s];
    n_double += slot_nd[s];
  endfunction

  // The writes of this cycle, at its end, with the armed error injection.
  function void write_cycle();
    pip_pkg::pip_vrf_wr_t w[NWCH];
    bit done;
    foreach (w[c]) w[c] = vif.wr[c];
    done = m.write(w);
    if (vif.einj_done !== done) fail($sformatf("o_einj_done %b, expected %b", vif.einj_done, done));
    if (done) begin
      n_einj++;
      for (int unsigned c = 0; c < NWCH; c++) begin
        if (vif.wr[c].valid && vif.wr[c].lane_we[m.einj_lane] &&
            int'(vif.wr[c].word[1:0]) == m.einj_bank) begin
          flips[m.einj_lane][vif.wr[c].word] ^= m.einj_flip;
        end
      end
    end
  endfunction

  // One clock cycle of traffic.
  task step(bit req_en, bit wr_en);
    bit enable;
    @(posedge vif.clk);
    #1;
    cyc++;
    since_reset++;
    check_outputs();
    enable = since_reset >= pip_pkg::BANK_ROWS;
    drive_requests(enable && req_en);
    drive_writes(enable && wr_en);
    drive_einj(enable);
    vif.mbist_en = mb_en;
    vif.mbist_we = mb_we;
    vif.mbist_sel = 8'(mb_sel);
    vif.mbist_addr = 8'(mb_row);
    vif.mbist_wdata = mb_wdata;
    #4;
    evaluate(enable && !mb_en);
    mbist_access();
  endtask

  // The MBIST access of this cycle: a write into the model, or the read data of the next cycle.
  function void mbist_access();
    bit in_vrf;
    logic [pip_pkg::NLANES_W-1:0] l;
    logic [1:0] b;
    in_vrf = mb_sel < NL * NB;
    l = pip_pkg::NLANES_W'(mb_sel / NB);
    b = 2'(mb_sel);
    if (mb_en && !mb_we) begin
      // the read data of a row at or above BANK_ROWS is not specified: not checked
      mb_chk = !in_vrf || mb_row < pip_pkg::BANK_ROWS;
      mb_exp = in_vrf ? m.store[l][(mb_row*NB+int'(b))%pip_pkg::VRF_WORDS] : '0;
    end else if (mb_en && in_vrf && mb_row < pip_pkg::BANK_ROWS) begin
      m.store[l][mb_row*NB+int'(b)] = mb_wdata;
      mb_chk = 1'b0;
    end else begin
      mb_chk = 1'b0;
    end
  endfunction

  // MBIST: write every row of every RAM with a random codeword (no grant meanwhile, v0 copy
  // unchanged), read each back the next cycle, read selects outside the VRF (zero), rows at or
  // above BANK_ROWS (not written); then functional reads of every word return the MBIST data
  // corrected and reported like any stored codeword.
  task run_mbist();
    reset(3);
    repeat (pip_pkg::BANK_ROWS) step(1'b0, 1'b0);
    // some words written functionally first, so that v0 holds data
    p_wr = 100;
    repeat (20) step(1'b0, 1'b1);
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned sel = 0; sel < NL * NB + 2; sel++) begin
        for (int unsigned row = 0; row < pip_pkg::BANK_ROWS + 1; row++) begin
          mb_en = 1'b1;
          mb_sel = (sel < NL * NB) ? sel : $urandom_range(NL * NB, 255);
          mb_row = row;
          mb_we = 1'b1;
          mb_wdata = {8'($urandom()), $urandom(), $urandom()};
          if ($urandom_range(3) == 0) mb_wdata = m.code.encode({$urandom(), $urandom()});
          if ($urandom_range(3) == 0 && rq[0].valid == 0) begin
            rq[0] = new_req(0, 1'b1);  // held until MBIST ends: never granted meanwhile
            vif.rreq[0] = rq[0];
          end
          step(1'b0, 1'b0);
          mb_we = 1'b0;
          step(1'b0, 1'b0);
        end
      end
    end
    mb_en = 1'b0;
    step(1'b0, 1'b0);
    for (int unsigned w = 0; w < pip_pkg::VRF_WORDS; w++) forced.push_back(w);
    drain();
    if (n_mbist == 0) fail("no MBIST read checked");
  endtask

  task reset(int unsigned cycles);
    vif.rst_n = 1'b0;
    drive_idle();
    vif.sb_head = '0;
    repeat (cycles) begin
      @(posedge vif.clk);
      #1;
      cyc++;
    end
    foreach (slot_known[s]) slot_known[s] = 1'b0;
    m.clear();
    hot.delete();
    foreach (flips[l, w]) flips[l][w] = '0;
    vif.rst_n   = 1'b1;
    since_reset = 0;
    // init cycle 0 is this cycle; nothing is granted during init
    #4;
    evaluate(1'b0);
  endtask

  // Waits until every held request has been granted.
  task drain();
    bit busy;
    do begin
      step(1'b0, 1'b0);
      busy = forced.size() > 0;
      foreach (rq[i]) busy |= rq[i].valid && !granted[i];
    end while (busy);
    repeat (LAT + 2) step(1'b0, 1'b0);
  endtask

  task run_random(int unsigned cycles);
    reset(3);
    // every word reads as zero after init, whatever the RAMs held before
    repeat (pip_pkg::BANK_ROWS) step(1'b0, 1'b0);
    for (int unsigned w = 0; w < pip_pkg::VRF_WORDS; w++) forced.push_back(w);
    drain();
    for (int unsigned c = 0; c < cycles; c++) begin
      if (c == cycles / 2) begin
        // reset under traffic, then init again
        reset(2);
      end
      if (c % 500 == 0) begin
        p_req = $urandom_range(10, 100);
        p_wr  = $urandom_range(0, 100);
      end
      step(1'b1, 1'b1);
    end
    drain();
  endtask

  task run_conflict(int unsigned patterns);
    reset(3);
    p_req = 0;
    repeat (pip_pkg::BANK_ROWS) step(1'b0, 1'b0);
    for (int unsigned p = 0; p < patterns; p++) begin
      int unsigned pat;
      pat = (patterns >= 65536) ? p : $urandom_range(65535);
      drain_quiet();
      // next cycle: one request per logical port, bank = base-4 digit p of the pattern
      @(posedge vif.clk);
      #1;
      cyc++;
      since_reset++;
      check_outputs();
      foreach (granted[i]) begin
        if (granted[i]) rq[i].valid = 1'b0;
        granted[i] = 1'b0;
      end
      for (int unsigned port = 0; port < pip_pkg::NRPORTS; port++) begin
        int unsigned i;
        i = (port < 6) ? port : ((port == 6) ? $urandom_range(6, 8) : $urandom_range(9, 12));
        rq[i] = new_req((pat >> (2 * port)) & 3, 1'b0);
        if (port >= 6 && $urandom_range(1) == 1) begin
          int unsigned j;
          j = (port == 6) ? $urandom_range(6, 8) : $urandom_range(9, 12);
          if (j != i) rq[j] = new_req($urandom_range(3), 1'b0);
        end
      end
      foreach (rq[i]) vif.rreq[i] = rq[i];
      if ($urandom_range(3) == 0) vif.sb_head = pip_pkg::pip_sbid_t'($urandom());
      drive_writes(1'b1);
      #4;
      evaluate(1'b1);
      n_patterns++;
    end
    drain();
  endtask

  task drain_quiet();
    bit busy;
    forever begin
      busy = 1'b0;
      foreach (rq[i]) busy |= rq[i].valid && !granted[i];
      if (!busy) break;
      step(1'b0, 1'b1);
    end
  endtask

  task run_ecc(int unsigned cycles);
    reset(3);
    p_wr  = 50;
    p_req = 60;
    for (int unsigned c = 0; c < cycles; c++) step(1'b1, 1'b1);
    drain();
    foreach (cov_single[k]) begin
      if (!cov_single[k]) fail($sformatf("single error at bit %0d not read back", k));
      if (!cov_double[k]) fail($sformatf("double error with bit %0d not read back", k));
    end
  endtask

  task run(int unsigned cycles);
    case (mode)
      "random": run_random(cycles);
      "conflict": run_conflict(cycles);
      "ecc": run_ecc(cycles);
      "mbist": run_mbist();
      default: fail($sformatf("unknown mode %s", mode));
    endcase
    $display("vrf %s: %0d cycles, %0d grants, %0d reads checked, %0d bank conflicts", mode, cyc,
             n_grants, n_reads_checked, n_conflicts);
    $display("vrf %s: %0d single and %0d double errors read, %0d injections, %0d v0 writes", mode,
             n_single, n_double, n_einj, n_v0_writes);
    $display("vrf %s: %0d conflict patterns, %0d MBIST reads, %0d errors", mode, n_patterns,
             n_mbist, errors);
  endtask
endclass
