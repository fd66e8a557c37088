// wb_test: random instructions from the five result sources into pip_wb, checked cycle by
// cycle against wb_model (doc/units/wb.rst). The bench plays the scheduler (allocation in
// order, at most SB_DEPTH executing, head = retire pointer) and the five sources (each
// executes its instructions in order, pushes a token only with a credit, random rates so that
// instructions complete out of order). Tokens have random words (runs of consecutive EGs and
// random words), byte enables, old data, lane enables, flags and completion-only tokens.
// Checked: o_vrf_wr (bank = channel, merge per byte, SECDED code from secded_model),
// o_wprog, o_res_credit, o_retire_valid/o_retire_sb, o_cpl (tag, partial, OR of fflags and
// vxsat, xres), all in the cycle the specification gives; every allocated instruction
// completes, in allocation order. A reset in the middle of traffic restarts everything.
class wb_test;
  localparam int unsigned NRES = pip_pkg::NRES;
  localparam int unsigned NWCH = pip_pkg::NWCH;
  localparam int unsigned NL = pip_cfg_pkg::NLANES;
  localparam int unsigned SBD = pip_cfg_pkg::SB_DEPTH;

  virtual wb_if vif;
  wb_model m;
  secded_model code;
  int unsigned errors;
  int unsigned cyc;

  // Scheduler
  pip_pkg::pip_sbid_t alloc_ptr;
  int unsigned n_out;
  int unsigned next_tag;
  pip_pkg::pip_tag_t exp_tags[$];  // completion order = allocation order
  int unsigned p_alloc;

  // Sources: instructions in order, tokens of the current one
  pip_pkg::pip_res_t src_tok[NRES][$];
  int unsigned src_ready_cyc[NRES][$];  // cycle from which the token may be pushed
  int unsigned credits[NRES];
  int unsigned p_push[NRES];

  // Statistics
  int unsigned n_alloc;
  int unsigned n_tokens;
  int unsigned n_writes;
  int unsigned n_retired;
  int unsigned n_cpl;
  int unsigned n_ooo;  // instructions done while an older one was not
  int unsigned n_full;  // cycles in which a source had no credit

  function new(virtual wb_if inst_vif);
    vif  = inst_vif;
    m    = new();
    code = new();
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t wb cycle %0d: %s", $time, cyc, what);
  endfunction

  // only the merge fields of the token are used
  /* verilator lint_off UNUSEDSIGNAL */
  function pip_pkg::pip_eg_t merged(pip_pkg::pip_res_t t);
    /* verilator lint_on UNUSEDSIGNAL */
    pip_pkg::pip_eg_t r;
    for (int unsigned l = 0; l < NL; l++) begin
      for (int unsigned j = 0; j < 8; j++) begin
        r[l][8*j+:8] = t.be_new[l][j] ? t.data[l][8*j+:8] :
            (t.be_one[l][j] ? 8'hFF : t.old[l][8*j+:8]);
      end
    end
    return r;
  endfunction

  function logic [7:0] rand_be();
    case ($urandom_range(
        4
    ))
      0: return '0;
      1: return '1;
      default: return 8'($urandom());
    endcase
  endfunction

  // A new instruction: allocation now, tokens for one random source.
  function void new_insn();
    pip_pkg::pip_alloc_t al;
    logic [2:0] s;
    int unsigned ntok;
    int unsigned base;
    int unsigned pattern;
    al.valid   = 1'b1;
    al.sb_id   = alloc_ptr;
    al.tag     = pip_pkg::pip_tag_t'(next_tag);
    al.xres    = $urandom_range(4) == 0;
    al.partial = $urandom_range(9) == 0;
    vif.alloc  = al;
    exp_tags.push_back(al.tag);
    alloc_ptr++;
    next_tag++;
    n_out++;
    n_alloc++;
    s = 3'($urandom_range(NRES - 1));
    ntok = ($urandom_range(5) == 0) ? 1 : $urandom_range(1, 2 * pip_pkg::EGS_PER_REG * 4);
    base = $urandom_range(pip_pkg::VRF_WORDS - 1);
    pattern = $urandom_range(3);  // 0, 1: consecutive EGs; 2: one bank; 3: random words
    for (int unsigned k = 0; k < ntok; k++) begin
      pip_pkg::pip_res_t t;
      t.valid = 1'b1;
      t.sb_id = al.sb_id;
      case (pattern)
        0, 1: t.word = pip_pkg::pip_word_t'(base + k);
        2: t.word = pip_pkg::pip_word_t'(base + 4 * k);
        default: t.word = pip_pkg::pip_word_t'($urandom());
      endcase
      case ($urandom_range(
          9
      ))
        0: t.lane_we = '0;
        1: t.lane_we = NL'($urandom());
        default: t.lane_we = '1;
      endcase
      if (ntok == 1 && $urandom_range(2) == 0) t.lane_we = '0;  // completion token
      for (int unsigned l = 0; l < NL; l++) begin
        t.data[l]   = {$urandom(), $urandom()};
        t.old[l]    = {$urandom(), $urandom()};
        t.be_new[l] = rand_be();
        t.be_one[l] = rand_be();
      end
      t.last   = k == ntok - 1;
      // Fields only where the specification lets source s set them.
      t.fflags = (pip_pkg::res_has_fflags(32'(s)) && $urandom_range(3) == 0) ? 5'($urandom()) : '0;
      t.vxsat  = pip_pkg::res_has_vxsat(32'(s)) && $urandom_range(5) == 0;
      t.xres   = (t.lane_we == '0) ? {$urandom(), $urandom()} : '0;
      src_tok[s].push_back(t);
      src_ready_cyc[s].push_back(cyc + 1);  // the first token can follow the allocation
    end
  endfunction

  function void check_outputs();
    bit cred[NRES];
    foreach (cred[s]) cred[s] = 1'b0;
    for (int unsigned c = 0; c < NWCH; c++) begin
      pip_pkg::pip_res_t t;
      t = m.wr_tok[c];
      if (vif.wprog[c].valid !== m.wr_valid[c]) begin
        fail($sformatf("o_wprog[%0d].valid %b, expected %b", c, vif.wprog[c].valid, m.wr_valid[c]));
        continue;
      end
      if (!m.wr_valid[c]) begin
        if (vif.vrf_wr[c].valid !== 1'b0) fail($sformatf("o_vrf_wr[%0d] without a grant", c));
        continue;
      end
      cred[m.wr_src[c]] = 1'b1;
      if (vif.wprog[c].sb_id !== t.sb_id || vif.wprog[c].we !== (t.lane_we != 0) ||
          vif.wprog[c].word !== t.word || vif.wprog[c].last !== t.last) begin
        fail($sformatf(
             "o_wprog[%0d] %p, expected sb %0d we %b word %0d last %b",
             c,
             vif.wprog[c],
             t.sb_id,
             t.lane_we != 0,
             t.word,
             t.last
             ));
      end
      if (vif.vrf_wr[c].valid !== (t.lane_we != 0)) begin
        fail($sformatf("o_vrf_wr[%0d].valid %b, expected %b", c, vif.vrf_wr[c].valid, t.lane_we != 0
             ));
      end else if (t.lane_we != 0) begin
        pip_pkg::pip_eg_t d;
        n_writes++;
        d = merged(t);
        if (vif.vrf_wr[c].word !== t.word || vif.vrf_wr[c].lane_we !== t.lane_we ||
            int'(vif.vrf_wr[c].word[1:0]) != c) begin
          fail($sformatf(
               "o_vrf_wr[%0d] word %0d lane_we %b, expected %0d %b",
               c,
               vif.vrf_wr[c].word,
               vif.vrf_wr[c].lane_we,
               t.word,
               t.lane_we
               ));
        end
        for (int unsigned l = 0; l < NL; l++) begin
          if (t.lane_we[l] && vif.vrf_wr[c].data[l] !== code.encode(d[l])) begin
            fail($sformatf(
                 "o_vrf_wr[%0d] lane %0d codeword %h, expected %h (merged %h)",
                 c,
                 l,
                 vif.vrf_wr[c].data[l],
                 code.encode(
                     d[l]
                 ),
                 d[l]
                 ));
          end
        end
      end
    end
    foreach (cred[s]) begin
      if (vif.res_credit[s] !== cred[s]) begin
        fail($sformatf("o_res_credit[%0d] %b, expected %b", s, vif.res_credit[s], cred[s]));
      end
    end
    if (vif.retire_valid !== m.retire_now() || (m.retire_now() && vif.retire_sb !== m.ptr)) begin
      fail($sformatf(
           "o_retire_valid %b sb %0d, expected %b sb %0d",
           vif.retire_valid,
           vif.retire_sb,
           m.retire_now(),
           m.ptr
           ));
    end
    if (vif.cpl_valid !== m.cpl_valid) begin
      fail($sformatf("o_cpl_valid %b, expected %b", vif.cpl_valid, m.cpl_valid));
    end else if (m.cpl_valid) begin
      pip_pkg::pip_tag_t tag;
      n_cpl++;
      if (vif.cpl !== m.cpl) fail($sformatf("o_cpl %p, expected %p", vif.cpl, m.cpl));
      tag = exp_tags.pop_front();
      if (m.cpl.tag !== tag) fail($sformatf("completion of tag %0d, expected %0d", m.cpl.tag, tag));
    end
  endfunction

  function void drive(bit alloc_en, int unsigned t);
    vif.alloc = '0;
    vif.alloc.sb_id = pip_pkg::pip_sbid_t'($urandom());
    if (alloc_en && n_out < SBD && $urandom_range(99) < p_alloc) new_insn();
    for (int unsigned s = 0; s < NRES; s++) begin
      pip_pkg::pip_res_t tok;
      tok = '0;
      tok.word = pip_pkg::pip_word_t'($urandom());
      if (credits[s] == 0 && src_tok[s].size() > 0) n_full++;
      if (src_tok[s].size() > 0 && src_ready_cyc[s][0] <= t && credits[s] > 0 && $urandom_range(
              99
          ) < p_push[s]) begin
        tok = src_tok[s].pop_front();
        void'(src_ready_cyc[s].pop_front());
        credits[s]--;
        n_tokens++;
        m.push(3'(s), tok, t);
      end
      vif.res[s] = tok;
    end
    vif.sb_head = m.ptr;
  endfunction

  task step(bit alloc_en);
    bit ret;
    @(posedge vif.clk);
    #1;
    cyc++;
    check_outputs();
    // credits returned in this cycle can be spent in this cycle
    for (int unsigned s = 0; s < NRES; s++) if (vif.res_credit[s] === 1'b1) credits[s]++;
    ret = m.retire_now();
    if (ret) begin
      // an instruction that finished while an older one had not
      n_retired++;
    end
    m.allocate(cyc);
    drive(alloc_en, cyc);
    foreach (m.wr_valid[c]) begin
      if (m.wr_valid[c] && m.wr_tok[c].last && m.wr_tok[c].sb_id != m.ptr) n_ooo++;
    end
    m.end_cycle(vif.alloc);
    if (ret) n_out--;
  endtask

  task reset();
    vif.rst_n = 1'b0;
    vif.alloc = '0;
    foreach (vif.res[s]) vif.res[s] = '0;
    vif.sb_head = '0;
    repeat (3) begin
      @(posedge vif.clk);
      #1;
      cyc++;
    end
    m.clear();
    alloc_ptr = '0;
    n_out = 0;
    exp_tags.delete();
    foreach (credits[s]) begin
      credits[s] = int'(pip_pkg::resq_depth(s));
      src_tok[s].delete();
      src_ready_cyc[s].delete();
    end
    vif.rst_n = 1'b1;
  endtask

  task run(int unsigned cycles);
    reset();
    for (int unsigned c = 0; c < cycles; c++) begin
      if (c % 400 == 0) begin
        p_alloc = $urandom_range(5, 100);
        foreach (p_push[s]) p_push[s] = $urandom_range(10, 100);
      end
      if (c == cycles / 2) reset();
      step(1'b1);
    end
    // drain: every allocated instruction completes
    for (int unsigned c = 0; c < 2000 && (n_out > 0 || m.cpl_valid); c++) begin
      foreach (p_push[s]) p_push[s] = 100;
      step(1'b0);
    end
    repeat (3) step(1'b0);
    if (n_out != 0 || exp_tags.size() != 0) begin
      fail($sformatf("%0d instructions never completed", exp_tags.size()));
    end
    $display("wb: %0d cycles, %0d instructions, %0d tokens, %0d VRF writes, %0d completions", cyc,
             n_alloc, n_tokens, n_writes, n_cpl);
    $display("wb: %0d finished out of order, %0d bank waits, %0d source-cycles without credit",
             n_ooo, m.n_waits, n_full);
    $display("wb: %0d errors", errors);
  endtask
endclass
