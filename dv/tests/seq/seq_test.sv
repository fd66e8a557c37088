// seq_test: pip_seq (ARITH0) with its pip_valu_lane instances, checked against the reference
// model (doc/units/seq.rst). The bench plays the scheduler (issue in order, at most
// SB_DEPTH executing), the scoreboard (hazard responder: RAW and WAW on the exact words an
// older instruction still has to write, the v0 rule, plus random stalls), the VRF (random
// grants, data VRF_RD_LAT cycles after the grant as seq_vrf_rd returns it, v0 copy) and the
// writeback (merge per byte, result credits back after a random delay).
// Every token is checked: instruction, element order, whole-word lane enables, the merged word
// against the model's value of that EG after the same instruction on the same register state,
// no EG the model does not write, flags; an empty instruction sends one completion token.
// Mode "latency" issues one instruction at a time into an idle sequencer with no stalls and
// checks issue-to-hazard 2 cycles and hazard-to-token VRF_RD_LAT + 5 cycles (5 without a
// vector read)
// for NORM instructions. Mode "throughput" issues independent multi-micro-op vmseq.vv back
// to back with no stall and checks one micro-op per cycle in the hazard stage across
// instruction boundaries (no bubble).
class seq_test;
  localparam int unsigned NL = pip_cfg_pkg::NLANES;
  localparam int unsigned EGS = pip_pkg::EGS_PER_REG;
  localparam int unsigned NW = pip_pkg::VRF_WORDS;
  localparam int unsigned SBD = pip_cfg_pkg::SB_DEPTH;
  localparam int unsigned LAT = pip_pkg::VRF_RD_LAT;

  virtual seq_if vif;
  seq_gen gen;
  int h;
  string mode;
  int unsigned errors;
  int unsigned cyc;

  pip_pkg::pip_eg_t vrf[NW];
  seq_insn inflight[$];  // issued, not done, in program order
  seq_insn offer;  // offered on the issue port
  pip_pkg::pip_sbid_t next_sb;
  int unsigned p_iss;
  int unsigned p_ok;
  int unsigned p_gnt;
  int unsigned credit_due[$];  // cycles of credit returns
  seq_vrf_rd #(3) vrd;  // VRF read ports, one per role

  // Statistics and coverage
  int unsigned n_insn;
  int unsigned n_done;
  int unsigned n_tokens;
  int unsigned n_words;
  int unsigned n_empty;
  int unsigned n_masked;
  int unsigned n_vstart;
  int unsigned n_hz_stall;
  int unsigned n_lat;
  int unsigned n_uops;  // micro-ops of the throughput stream
  int unsigned hz_first;
  int unsigned hz_last;
  int unsigned cov_op_sew[int];
  int unsigned cov_lmul[int];
  int unsigned cov_pol[int];

  function new(virtual seq_if inst_vif, string inst_mode);
    vif  = inst_vif;
    mode = inst_mode;
    h    = pip_model_dpi_pkg::pip_model_new_cfg();
    gen  = new(h);
    vrd  = new();
  endfunction

  virtual function void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t seq cycle %0d: %s", $time, cyc, what);
  endfunction

  function logic [pip_cfg_pkg::VLEN-1:0] v0_copy();
    logic [pip_cfg_pkg::VLEN-1:0] v;
    for (int unsigned j = 0; j < EGS; j++) v[j*pip_pkg::DLEN+:pip_pkg::DLEN] = vrf[j];
    return v;
  endfunction

  // Random register state, identical in the bench VRF and the model.
  function void init_state();
    for (int unsigned w = 0; w < NW; w++) begin
      for (int unsigned l = 0; l < NL; l++) begin
        logic [63:0] v;
        v = {$urandom(), $urandom()};
        if ($urandom_range(7) == 0) v = '0;
        if ($urandom_range(7) == 0) v = '1;
        vrf[w][l] = v;
        pip_model_dpi_pkg::pip_model_set_vreg_word(h, int'(w / EGS), int'(w % EGS), int'(l), v);
      end
    end
  endfunction

  // Next instruction: generated, executed by the model in program order.
  virtual function seq_insn make_insn();
    seq_insn i;
    longint unsigned seq;
    int nw;
    i = new();
    if (mode == "throughput") begin
      gen.next_stream(n_insn, i.d, i.dec);
      n_uops += ((int'(i.d.vl) + int'(pip_pkg::DLEN) / 8 - 1) / (int'(pip_pkg::DLEN) / 8));
    end else begin
      gen.next(i.d, i.dec);
    end
    seq = pip_model_dpi_pkg::pip_model_execute_disp(h, i.d, 1'b1);
    if (seq == pip_model_dpi_pkg::PIP_MODEL_PROBE) fail("model did not commit");
    if (pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_TRAP) != 0) begin
      fail($sformatf("model trapped on %s", i.describe()));
    end
    nw = int'(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_NUM_WRITES));
    for (int k = 0; k < nw; k++) begin
      int w;
      pip_pkg::pip_eg_t v;
      w = pip_model_dpi_pkg::pip_model_res_write_reg(h, seq, k) * int'(EGS) +
          pip_model_dpi_pkg::pip_model_res_write_eg(h, seq, k);
      for (int unsigned l = 0; l < NL; l++) begin
        v[l] = pip_model_dpi_pkg::pip_model_res_write_lane(h, seq, k, int'(l));
      end
      i.exp_word[w] = v;
      if (w < int'(EGS)) i.writes_v0 = 1'b1;
    end
    pip_model_dpi_pkg::pip_model_release_before(h, seq);
    i.exp_vxsat = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_VXSAT) != 0;
    i.v0_rd = !i.dec.vm;
    i.last_word = -1;
    n_insn++;
    if (nw == 0) n_empty++;
    if (!i.dec.vm) n_masked++;
    if (i.d.vstart != 0 && i.d.vstart < i.d.vl) n_vstart++;
    cov_op_sew[int'(i.dec.op)*4+int'(i.d.vtype.vsew)]++;
    cov_lmul[int'(i.d.vtype.vlmul)]++;
    cov_pol[int'({i.d.vtype.vta, i.d.vtype.vma})]++;
    return i;
  endfunction

  function pip_pkg::pip_iss_t iss_of(seq_insn i);
    pip_pkg::pip_iss_t s;
    s         = '0;
    s.sb_id   = i.sb_id;
    s.tag     = pip_pkg::pip_tag_t'(n_insn);
    s.pc      = 64'h1000 + 64'(4 * n_insn);
    s.dec     = i.dec;
    s.opa     = i.d.opa;
    s.opb     = i.d.opb;
    s.vl      = i.dec.evl;
    s.vstart  = i.d.vstart;
    s.vsew    = i.d.vtype.vsew;
    s.vlmul   = i.d.vtype.vlmul;
    s.vta     = i.d.vtype.vta;
    s.vma     = i.d.vtype.vma;
    s.vxrm    = i.d.vxrm;
    s.frm     = i.d.frm;
    s.partial = 1'b0;
    return s;
  endfunction

  function seq_insn find(pip_pkg::pip_sbid_t id);
    foreach (inflight[k]) if (inflight[k].sb_id == id) return inflight[k];
    return null;
  endfunction

  // ---- writeback side: one token
  virtual function void take_token(pip_pkg::pip_res_t r);
    seq_insn i;
    string msg;
    bit wrote;
    pip_pkg::pip_eg_t v;
    i = find(r.sb_id);
    n_tokens++;
    if (!r.valid) return;
    if (i == null) begin
      fail($sformatf("token of scoreboard entry %0d, which is not executing", r.sb_id));
      return;
    end
    if (i.n_tokens == 0) i.cyc_res = cyc;
    i.n_tokens++;
    if (inflight[0] != i)
      fail($sformatf("token of %s before an older instruction finished", i.describe()));
    if (r.fflags != 0 || r.xres != 0) fail($sformatf("token flags %b xres %h", r.fflags, r.xres));
    i.vxsat_seen |= r.vxsat;
    if (seq_tok::check(i, r, 1'b0, msg, wrote, v) != seq_tok::TOK_OK) fail(msg);
    if (wrote) begin
      n_words++;
      vrf[r.word] = v;  // applied at the end of this cycle: the caller reads before it
    end
    if (r.last) begin
      msg = seq_tok::check_last(i);
      if (msg != "") fail(msg);
      if (i.vxsat_seen != i.exp_vxsat) begin
        fail($sformatf("vxsat %b of %s, expected %b", i.vxsat_seen, i.describe(), i.exp_vxsat));
      end
      i.done = 1'b1;
      n_done++;
    end
  endfunction

  // ---- scoreboard side: the hazard responder
  function bit hazard_free(pip_pkg::pip_hz_req_t q);
    seq_insn me;
    if (!q.valid) return 1'b0;
    me = find(q.sb_id);
    if (me == null) begin
      fail($sformatf("hazard request of scoreboard entry %0d, which is not executing", q.sb_id));
      return 1'b0;
    end
    foreach (inflight[k]) begin
      seq_insn e;
      e = inflight[k];
      if (e == me) break;
      if (e.done) continue;
      for (int r = 0; r < 3; r++) begin
        if (q.rd_valid[r] && e.exp_word.exists(
                int'(q.rd_word[r])
            ) && !e.written.exists(
                int'(q.rd_word[r])
            ))
          return 1'b0;
      end
      if (q.wr_valid && e.exp_word.exists(int'(q.wr_word)) && !e.written.exists(int'(q.wr_word)))
        return 1'b0;
      if (me.v0_rd && e.writes_v0) return 1'b0;
      if (q.wr_valid && int'(q.wr_word) < int'(EGS) && e.v0_rd) return 1'b0;
    end
    if (me.cyc_hz == 0) begin
      me.cyc_hz   = cyc;
      me.vec_read = q.rd_valid != 0;
    end
    return 1'b1;
  endfunction

  // ---- the parts of a cycle that the cluster-channel bench (cl_test) shares
  // Read data of the grants VRF_RD_LAT cycles ago.
  function void drive_reads();
    vrd.start(cyc);
    for (int unsigned q = 0; q < 3; q++) begin
      bit v;
      pip_pkg::pip_eg_t d;
      vrd.response(q, v, d);
      vif.rrsp[q].valid = v;
      vif.rrsp[q].data  = v ? d : 'x;
    end
  endfunction

  // Issue: a new instruction on offer, in program order, at most SB_DEPTH executing.
  function void offer_insn();
    if (offer == null && inflight.size() < SBD && $urandom_range(
            99
        ) < p_iss && (mode != "latency" || (vif.idle && inflight.size() == 0))) begin
      offer = make_insn();
      offer.sb_id = next_sb;
    end
    vif.iss_valid = offer != null;
    vif.iss = (offer != null) ? iss_of(offer) : 'x;
  endfunction

  // The issue handshake of the cycle, once the sequencer's outputs have settled.
  function void accept_insn();
    if (vif.iss_valid && vif.iss_ready) begin
      offer.cyc_issue = cyc;
      offer.clean = mode == "latency";
      inflight.push_back(offer);
      next_sb++;
      offer = null;
    end
  endfunction

  // The hazard answer of the cycle.
  function void answer_hazard();
    vif.hz_ok = 1'b0;
    if (vif.hz_req.valid === 1'b1) begin
      if (hz_first == 0) hz_first = cyc;
      hz_last = cyc;
      if (hazard_free(vif.hz_req) && $urandom_range(99) < p_ok) vif.hz_ok = 1'b1;
      else n_hz_stall++;
    end
  endfunction

  // VRF grants of the cycle; the caller applies the cycle's VRF writes after this call and
  // then calls vrd.after_write.
  function void grant_reads();
    for (int unsigned q = 0; q < 3; q++) begin
      vif.rgnt[q] = 1'b0;
      if (vif.rreq[q].valid === 1'b1 && $urandom_range(99) < p_gnt) begin
        if (int'(vif.rreq[q].role) != int'(q))
          fail($sformatf("o_rreq[%0d] role %0d", q, vif.rreq[q].role));
        vif.rgnt[q] = 1'b1;
        vrd.grant(q, int'(vif.rreq[q].word));
      end
    end
    vrd.before_write(vrf);
  endfunction

  // Completed instructions leave in order; a clean one has its latency checked.
  function void retire_done();
    while (inflight.size() > 0 && inflight[0].done) begin
      seq_insn i;
      i = inflight.pop_front();
      if (i.clean) check_latency(i);
    end
  endfunction

  task step();
    pip_pkg::pip_res_t r;
    bit take;
    @(posedge vif.clk);
    #1;
    cyc++;
    // results of the cycle
    r = vif.res;
    take = r.valid === 1'b1;
    if ($isunknown(r.valid)) fail("o_res.valid unknown");
    if (take) credit_due.push_back(cyc + $urandom_range(1, (mode == "random") ? 4 : 1));
    vif.res_credit = credit_due.size() > 0 && credit_due[0] <= cyc;
    if (vif.res_credit) void'(credit_due.pop_front());
    drive_reads();
    vif.v0 = v0_copy();
    offer_insn();
    #4;
    accept_insn();
    answer_hazard();
    grant_reads();
    // the token is written at the end of the cycle
    if (take) take_token(r);
    vrd.after_write(vrf);
    retire_done();
  endtask

  virtual function void check_latency(seq_insn i);
    pip_pkg::pip_valu_op_e op;
    int exp;
    op = pip_pkg::pip_valu_op_e'(i.dec.op);
    if (i.exp_word.size() == 0) return;
    if (op inside {pip_pkg::VALU_NSRL, pip_pkg::VALU_NSRA, pip_pkg::VALU_NCLIPU,
                   pip_pkg::VALU_NCLIP, pip_pkg::VALU_MSEQ, pip_pkg::VALU_MSNE,
                   pip_pkg::VALU_MSLTU, pip_pkg::VALU_MSLT, pip_pkg::VALU_MSLEU,
                   pip_pkg::VALU_MSLE, pip_pkg::VALU_MSGTU, pip_pkg::VALU_MSGT,
                   pip_pkg::VALU_MADC, pip_pkg::VALU_MSBC}) begin
      return;
    end
    n_lat++;
    if (i.cyc_hz - i.cyc_issue != 2) begin
      fail($sformatf(
           "first hazard check %0d cycles after issue of %s, expected 2",
           i.cyc_hz - i.cyc_issue,
           i.describe()
           ));
    end
    exp = i.vec_read ? int'(LAT) + 5 : 5;
    if (int'(i.cyc_res - i.cyc_hz) != exp) begin
      fail($sformatf(
           "first token %0d cycles after the hazard check of %s, expected %0d",
           i.cyc_res - i.cyc_hz,
           i.describe(),
           exp
           ));
    end
  endfunction

  task reset();
    vif.rst_n = 1'b0;
    vif.iss_valid = 1'b0;
    vif.hz_ok = 1'b0;
    vif.res_credit = 1'b0;
    foreach (vif.rgnt[q]) begin
      vif.rgnt[q] = 1'b0;
      vif.rrsp[q] = '0;
    end
    vif.v0 = '0;
    vrd.clear();
    repeat (3) @(posedge vif.clk);
    #1;
    vif.rst_n = 1'b1;
  endtask

  task run(int unsigned n);
    if (!seq_vrf_rd#(3)::latency_known())
      fail($sformatf("VRF_RD_LAT %0d: the bench knows 2 and 3", pip_pkg::VRF_RD_LAT));
    reset();
    init_state();
    if (mode != "random") begin
      p_iss = 100;
      p_ok  = 100;
      p_gnt = 100;
    end
    while (n_insn < n) begin
      if (mode == "random" && cyc % 300 == 0) begin
        p_iss = $urandom_range(20, 100);
        p_ok  = $urandom_range(30, 100);
        p_gnt = $urandom_range(30, 100);
      end
      step();
      if (cyc > 400 * n + 10000) begin
        fail("time-out: instructions do not complete");
        break;
      end
    end
    p_iss = 0;
    p_ok  = 100;
    p_gnt = 100;
    for (int unsigned c = 0; c < 2000 && (inflight.size() > 0 || offer != null); c++) step();
    repeat (10) step();
    if (inflight.size() != 0 || offer != null)
      fail($sformatf("%0d instructions never completed", inflight.size()));
    if (vif.idle !== 1'b1) fail("o_idle low after all instructions completed");
    if (mode == "throughput" && hz_last - hz_first + 1 != n_uops) begin
      fail($sformatf(
           "%0d micro-ops took %0d cycles in the hazard stage", n_uops, hz_last - hz_first + 1));
    end
    report();
  endtask

  function void report();
    pip_pkg::pip_valu_op_e op;
    int unsigned n_op;
    int unsigned n_pairs;
    n_op = 0;
    n_pairs = cov_op_sew.num();
    op = op.first();
    forever begin
      bit seen;
      seen = 0;
      for (int s = 0; s < 4; s++) seen |= cov_op_sew.exists(int'(op) * 4 + s);
      if (seen) n_op++;
      else if (mode == "random") fail($sformatf("%s never generated", op.name()));
      if (op == op.last()) break;
      op = op.next();
    end
    if (mode == "random" && (cov_lmul.num() != 7 || cov_pol.num() != 4 || n_empty == 0 ||
                              n_masked == 0 || n_vstart == 0)) begin
      fail($sformatf(
           "coverage: %0d LMUL values, %0d policies, %0d empty, %0d masked, %0d vstart",
           cov_lmul.num(),
           cov_pol.num(),
           n_empty,
           n_masked,
           n_vstart
           ));
    end
    $display("seq %s: %0d cycles, %0d instructions (%0d tries), %0d tokens, %0d words checked",
             mode, cyc, n_insn, gen.n_tries, n_tokens, n_words);
    $display("seq %s: %0d ops, %0d (op, SEW) pairs, %0d LMUL values, %0d empty, %0d masked", mode,
             n_op, n_pairs, cov_lmul.num(), n_empty, n_masked);
    $display("seq %s: %0d with vstart > 0, %0d hazard stalls, %0d latencies checked", mode,
             n_vstart, n_hz_stall, n_lat);
    $display("seq %s: %0d stream micro-ops in %0d cycles, %0d errors", mode, n_uops,
             (n_uops > 0) ? hz_last - hz_first + 1 : 0, errors);
  endfunction
endclass
