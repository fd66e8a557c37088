// Test of pip_sched: random instruction shapes and random progress against sched_ref.
//
// The bench plays the IB (valid/ready offers of committed entries, i_ib_wait), the five units
// (random i_unit_ready; a micro-op engine per hazard port stepping sched_inst plans, with a
// hazard stage that presents in cycle c on i_hz_nxt the request it holds on i_hz_req in c+1,
// as a look-ahead requester does: the next micro-op when the current one is let through in c
// or the stage is empty, else the current one; doc/units/sched.rst, "Same-cycle and
// look-ahead ports"), the VRF
// (read grants: one per requester and cycle, random delay), the writeback (up to NWCH write
// progress events per cycle, one per entry, random pipeline latency, completion tokens) and
// retirement (in order, random delay, sometimes in the cycle of the last write). Every cycle it
// checks, from doc/units/sched.rst: o_iss_ready, one-hot o_unit_valid and the o_iss payload
// through the two-entry issue buffer, o_alloc (one cycle, allocation order),
// o_sb_head/o_sb_empty, o_hz_ok of every port against the reference rules (a refused request
// needs a named blocker: "held without a hazard" is an error, as is a micro-op let through
// past a blocker), and o_stall one cycle later. Both instances of tb_sched are checked against
// the same expectations: the answer of a look-ahead port in c+1 to the request presented on
// i_hz_nxt in c comes from the state of the end of c, which is the reference state the
// same-cycle answer to i_hz_req of c+1 is formed from; the engines follow the look-ahead
// instance's answers, and neither instance's answer of a cycle may change with that cycle's
// i_hz_nxt.
// Inputs change 1 time unit after the rising edge, the look-ahead requests 2 time units after
// it (once the answers of the cycle are known); outputs are checked at the falling edge.
// Plusargs: +n=<instructions> (default 3000), +pool=small|wide, +ready=<pct>, +offer=<pct>,
// +grant=<pct>, +reset=<0|1> (a reset under traffic in the middle), +nosb=<pct>: in that share
// of the cycles without a grant, a requester reports a read progress flagged as naming no
// scoreboard entry (i_rprog_nosb) with a random entry, role and word; the scheduler must ignore
// it (the reference model does: any pointer it moved would change later hazard answers);
// +seg=<pct>: share of the memory accesses drawn as segment accesses (sched_gen).
// Index query (doc/units/sched.rst, "Index query"): in +ixq=<pct> of the cycles (default 50)
// the bench asks i_ixq_valid/i_ixq_word, half the time for a word of a live entry's write
// range, else any word; o_ixq_wait of both instances in the next cycle is checked against
// sched_ref on the state of the end of the query's cycle (high when a live entry with a write
// range still has the word pending, or an entry with a write range was loaded in that cycle).
class sched_test;

  localparam int SBN = int'(pip_cfg_pkg::SB_DEPTH);
  localparam int NU = int'(pip_pkg::NUNITS);
  localparam int NP = int'(pip_pkg::NHZ);
  localparam int NQ = int'(pip_pkg::NRQ);
  localparam int NC = int'(pip_pkg::NWCH);

  virtual sched_if vif;
  logic [NP-1:0] la_ports;  // HZ_AHEAD of the look-ahead instance
  sched_ref sbm;
  sched_chk chk;
  sched_gen gen;
  int h;
  longint now;
  int unsigned errors;

  // knobs
  int unsigned n_insn;
  int unsigned ready_pct;
  int unsigned offer_pct;
  int unsigned grant_pct;
  int unsigned nosb_pct;
  int unsigned n_nosb;
  bit do_reset;
  bit rst_req;  // reset applied in the next cycle
  bit phases;  // rates change every 500 cycles (no +ready given)

  // IB offer
  bit offer_valid;
  pip_pkg::pip_ibent_t offer_ent;
  pip_pkg::pip_vl_t offer_vl;
  logic offer_partial;
  pip_pkg::pip_tag_t tag_cnt;
  int unsigned n_offered;

  // model of the two-entry issue buffer (output register, skid register) and the allocation
  // broadcast
  pip_pkg::pip_iss_t ibuf[$];
  bit alloc_valid_r;
  pip_pkg::pip_alloc_t alloc_exp;
  bit load_pend;
  int load_sb;
  pip_pkg::pip_ibent_t load_ent;
  int load_vl;
  pip_pkg::pip_stall_t stall_exp;

  // DUT outputs sampled at the falling edge, used at the next rising edge; the hazard answers
  // are sampled before the look-ahead requests are driven
  bit dut_iss_ready;
  bit dut_hz_ok[NP];  // the look-ahead instance's: the engines follow it
  logic hz_ok_early[2][NP];

  // units and progress
  sched_inst eng[NP][$];  // per hazard port: instructions still requesting micro-ops
  sched_inst fl[$];  // every issued instruction not yet retired, oldest first
  pip_pkg::pip_hz_req_t req[NP];  // hazard stage of this cycle (i_hz_req)
  pip_pkg::pip_hz_req_t nxt[NP];  // look-ahead request of this cycle (i_hz_nxt)
  // reference answer to nxt from the state of the end of the previous cycle (the registered
  // state of its own cycle), when its entry was loaded; the same for req one cycle later
  bit nxt_pre_v[NP];
  bit nxt_pre_ok[NP];
  bit req_pre_v[NP];
  bit req_pre_ok[NP];

  // statistics
  int unsigned n_issued;
  int unsigned n_retired;
  int unsigned n_uops;
  int unsigned n_refused_raw;
  int unsigned n_refused_waw;
  int unsigned n_sb_full;
  int unsigned n_unit_busy;
  int unsigned n_unit_issue[NU];
  int unsigned n_partial;
  int unsigned n_empty_body;
  int unsigned n_resets;
  int unsigned n_la_req;  // valid look-ahead requests
  int unsigned n_la_first;  // ... of an entry loaded in the cycle of the request
  int unsigned n_la_dep;  // ... whose answer differs from the one of their cycle's state
  // requests on field groups f > 0 of a live older segment access: let through after that
  // word was written (reads; chaining), let through after it was written or read (writes),
  // refused
  int unsigned n_seg_chain;
  int unsigned n_seg_wpass;
  int unsigned n_seg_block;
  int unsigned seg_pct;
  // index query: this cycle's, the expected answer of this cycle, statistics (queries,
  // expected waits, waits from a loading only, waits on a word written in the query's cycle)
  int unsigned ixq_pct;
  bit ixq_v;
  int ixq_w;
  bit ixq_exp;
  string ixq_why;
  int unsigned n_ixq;
  int unsigned n_ixq_wait;
  int unsigned n_ixq_load;
  int unsigned n_ixq_free;
  bit ixq_written;  // the query's word has a write progress in its cycle

  function new(virtual sched_if vif_i, logic [NP-1:0] la_ports_i);
    string pool;
    vif = vif_i;
    la_ports = la_ports_i;
    h = pip_model_dpi_pkg::pip_model_new_cfg();
    if (h < 0) $fatal(1, "TEST FAILED: reference model rejects the configuration");
    if (!$value$plusargs("n=%d", n_insn)) n_insn = 3000;
    phases = !$value$plusargs("ready=%d", ready_pct);
    if (phases) ready_pct = 70;
    if (!$value$plusargs("offer=%d", offer_pct)) offer_pct = 80;
    if (!$value$plusargs("grant=%d", grant_pct)) grant_pct = 80;
    if (!$value$plusargs("nosb=%d", nosb_pct)) nosb_pct = 0;
    if (!$value$plusargs("reset=%d", do_reset)) do_reset = 1'b0;
    if (!$value$plusargs("pool=%s", pool)) pool = "small";
    if (!$value$plusargs("seg=%d", seg_pct)) seg_pct = 0;
    if (!$value$plusargs("ixq=%d", ixq_pct)) ixq_pct = 50;
    sbm = new();
    chk = new(vif, sbm, la_ports);
    gen = new(h, pool == "small", seg_pct);
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t sched_test: %s", $time, what);
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function int port_of(pip_pkg::pip_dec_t d);
    case (d.unit)
      pip_pkg::UNIT_ARITH0: return pip_pkg::HZ_ARITH0;
      pip_pkg::UNIT_ARITH1: return pip_pkg::HZ_ARITH1;
      pip_pkg::UNIT_ARITH2: return pip_pkg::HZ_ARITH2;
      pip_pkg::UNIT_PERM: return pip_pkg::HZ_PERM;
      default: return d.mem_store ? pip_pkg::HZ_LSU_ST : pip_pkg::HZ_LSU_LD;
    endcase
  endfunction

  // VRF requester of a role by unit (pip_pkg RQ_*)
  function int rq_of(int unit, int role);
    case (unit)
      0:
      return (role == 0) ? pip_pkg::RQ_A0_VS2 : (role == 1) ? pip_pkg::RQ_A0_VS1 :
          pip_pkg::RQ_A0_VD;
      1:
      return (role == 0) ? pip_pkg::RQ_A1_VS2 : (role == 1) ? pip_pkg::RQ_A1_VS1 :
          pip_pkg::RQ_A1_VD;
      2:
      return (role == 0) ? pip_pkg::RQ_A2_VS2 : (role == 1) ? pip_pkg::RQ_A2_VS1 :
          pip_pkg::RQ_A2_VD;
      3: return pip_pkg::RQ_PERM;
      default: return (role == 2) ? pip_pkg::RQ_LSU_ST : pip_pkg::RQ_LSU_IX;
    endcase
  endfunction

  function pip_pkg::pip_iss_t iss_of(int sb, pip_pkg::pip_tag_t tag, pip_pkg::pip_ibent_t e,
                                     pip_pkg::pip_vl_t vl, logic partial);
    pip_pkg::pip_iss_t s;
    s.sb_id   = pip_pkg::pip_sbid_t'(sb);
    s.tag     = tag;
    s.pc      = e.disp.pc;
    s.dec     = e.dec;
    s.opa     = e.disp.opa;
    s.opb     = e.disp.opb;
    s.vl      = vl;
    s.vstart  = e.disp.vstart;
    s.vsew    = e.disp.vtype.vsew;
    s.vlmul   = e.disp.vtype.vlmul;
    s.vta     = e.disp.vtype.vta && !partial;
    s.vma     = e.disp.vtype.vma;
    s.vxrm    = e.disp.vxrm;
    s.frm     = e.disp.frm;
    s.partial = partial;
    return s;
  endfunction

  function pip_pkg::pip_hz_req_t no_req();
    pip_pkg::pip_hz_req_t q;
    q = pip_pkg::pip_hz_req_t'({4{$urandom()}});
    q.valid = 1'b0;
    return q;
  endfunction

  function void clear_state();
    sbm.reset();
    ibuf.delete();
    alloc_valid_r = 1'b0;
    load_pend     = 1'b0;
    stall_exp     = '0;
    fl.delete();
    for (int p = 0; p < NP; p++) begin
      eng[p].delete();
      req[p] = no_req();
      req_pre_v[p] = 1'b0;
    end
    tag_cnt = '0;
    ixq_v   = 1'b0;
    ixq_exp = 1'b0;
    ixq_why = "after reset";
  endfunction

  // Model and bench state at a rising edge, from the inputs of the cycle before it.
  function void edge_update();
    bit ib_hs;
    bit iss_fire;
    bit ld_wr;  // an entry with a write range is loaded at the end of this cycle
    // the hazard stage takes the look-ahead request of the cycle that ended
    for (int p = 0; p < NP; p++) begin
      req[p] = nxt[p];
      req_pre_v[p] = nxt_pre_v[p];
      req_pre_ok[p] = nxt_pre_ok[p];
    end
    if (!vif.rst_n) begin
      clear_state();
      return;
    end
    ib_hs    = vif.iss_valid && dut_iss_ready;
    iss_fire = ibuf.size() > 0 && vif.unit_ready[int'(ibuf[0].dec.unit)];
    // allocation at the IB handshake (end of t); loading at the end of t+1
    ld_wr = 1'b0;
    if (load_pend) begin
      sbm.load(load_sb, load_ent, load_vl);
      ld_wr = sbm.wr[load_sb].v;
      load_pend = 1'b0;
    end
    if (iss_fire) void'(ibuf.pop_front());
    if (ib_hs) begin
      int sb;
      if (sbm.count >= SBN) fail("IB handshake with the scoreboard full");
      sb = sbm.alloc_entry();
      load_pend = 1'b1;
      load_sb = sb;
      load_ent = vif.iss_ent;
      load_vl = int'(vif.iss_vl);
      if (ibuf.size() >= 2) fail("IB handshake with the issue buffer full");
      ibuf.push_back(iss_of(sb, vif.iss_tag, vif.iss_ent, vif.iss_vl, vif.iss_partial));
      alloc_exp.valid = 1'b1;
      alloc_exp.sb_id = pip_pkg::pip_sbid_t'(sb);
      alloc_exp.tag = vif.iss_tag;
      alloc_exp.xres = vif.iss_ent.dec.xres;
      offer_valid = 1'b0;
      tag_cnt++;
      if (vif.iss_partial) n_partial++;
    end
    alloc_valid_r = ib_hs;
    // progress and retirement of the cycle
    for (int q = 0; q < NQ; q++) if (!vif.rprog_nosb[q]) sbm.rprog(vif.rprog[q]);
    for (int c = 0; c < NC; c++) sbm.wprog(vif.wprog[c]);
    if (vif.retire_valid) begin
      int e;
      e = int'(vif.retire_sb);
      sbm.retire(e);
      n_retired++;
      foreach (fl[i]) begin
        if (fl[i].sb == e) begin
          if (!fl[i].finished) fail($sformatf("entry %0d retired before its last result", e));
          fl.delete(i);
          break;
        end
      end
    end
    // index query of the cycle that ended, on the state of its end
    ixq_exp = 1'b0;
    ixq_why = "no query";
    if (ixq_v) begin
      bit pend;
      pend = sbm.ixq_pending(ixq_w);
      ixq_exp = pend || ld_wr;
      ixq_why = $sformatf("query of word %0d: ", ixq_w);
      if (pend) ixq_why = {ixq_why, "pending"};
      else ixq_why = {ixq_why, "not pending"};
      if (ld_wr) ixq_why = {ixq_why, ", an entry with a write range loaded"};
      n_ixq++;
      if (ixq_exp) n_ixq_wait++;
      if (ld_wr && !pend) n_ixq_load++;
      if (!pend && ixq_written) n_ixq_free++;
    end
    // (the micro-ops let through in the cycle proceeded in drive_nxt)
  endfunction

  // Inputs of the next cycle.
  // A read progress that names no scoreboard entry: valid, random entry, role and word.
  function void add_nosb(int q);
    if (!chance(nosb_pct)) return;
    vif.rprog[q] = pip_pkg::pip_rprog_t'($urandom());
    vif.rprog[q].valid = 1'b1;
    vif.rprog[q].role = pip_pkg::pip_role_e'($urandom_range(2, 0));
    vif.rprog_nosb[q] = 1'b1;
    n_nosb++;
  endfunction

  // The unit of instruction s takes it from the scheduler in this cycle: its plan from the
  // entry's ranges (loaded, or loaded at the end of this cycle).
  function void take_issue(pip_pkg::pip_iss_t s);
    sched_inst si;
    sched_ref::rng_t w;
    sched_ref::rng_t r[3];
    int sb;
    int p;
    int u;
    sb = int'(s.sb_id);
    p  = port_of(s.dec);
    u  = int'(s.dec.unit);
    if (sbm.loaded[sb]) begin
      w = sbm.wr[sb];
      r = sbm.rd[sb];
    end else if (load_pend && load_sb == sb) begin
      bit rv0;
      bit wv0;
      sbm.ranges(load_ent, load_vl, w, r, rv0, wv0);
    end else begin
      fail($sformatf("unit handshake of entry %0d, which is neither loaded nor loading", sb));
      return;
    end
    si = new(sb, u, p, w, r);
    for (int k = 0; k < 3; k++) si.rq[k] = rq_of(u, k);
    fl.push_back(si);
    n_issued++;
    n_unit_issue[u]++;
    if (si.n == 0) begin
      si.add_token(now + 1, 1 + $urandom_range(3));
      n_empty_body++;
    end else begin
      eng[p].push_back(si);
    end
  endfunction

  // Look-ahead requests of this cycle, once the answers to this cycle's requests are known. A
  // micro-op let through in this cycle proceeds (its reads and write are queued from the next
  // cycle on).
  function void drive_nxt();
    for (int p = 0; p < NP; p++) begin
      bit launch;
      hz_ok_early[0][p] = vif.hz_ok[p];
      hz_ok_early[1][p] = vif.la_hz_ok[p];
      dut_hz_ok[p] = vif.la_hz_ok[p];
      nxt_pre_v[p] = 1'b0;
      nxt_pre_ok[p] = 1'b0;
      if (!vif.rst_n) begin
        nxt[p] = no_req();
        vif.hz_nxt[p] = nxt[p];
        continue;
      end
      launch = req[p].valid && dut_hz_ok[p] === 1'b1;
      if (launch) begin
        sched_inst si;
        si = eng[p][0];
        si.proceed(now + 1, 2 + $urandom_range(6));
        n_uops++;
        if (si.requests_done()) begin
          if (!si.wr.v) si.add_token(now + 1, 1 + $urandom_range(3));
          void'(eng[p].pop_front());
        end
      end
      if (req[p].valid && !launch) begin
        nxt[p] = req[p];
      end else if (eng[p].size() > 0 && chance(90)) begin
        nxt[p] = eng[p][0].request();
      end else begin
        nxt[p] = no_req();
      end
      if (nxt[p].valid) begin
        n_la_req++;
        if (sbm.loaded[int'(nxt[p].sb_id)]) begin
          bit raw;
          bit waw;
          string why;
          nxt_pre_v[p]  = 1'b1;
          nxt_pre_ok[p] = sbm.ok(nxt[p], raw, waw, why);
        end else begin
          n_la_first++;
        end
      end
      vif.hz_nxt[p] = nxt[p];
    end
  endfunction

  function void drive(bit gen_on);
    bit last_head;
    // IB: an offer is held until taken
    if (!offer_valid && gen_on && n_offered < n_insn && chance(offer_pct)) begin
      gen.make(offer_ent, offer_vl, offer_partial);
      offer_valid = 1'b1;
      n_offered++;
    end
    vif.iss_valid = offer_valid;
    vif.iss_tag   = tag_cnt;
    if (offer_valid) begin
      vif.iss_ent     = offer_ent;
      vif.iss_vl      = offer_vl;
      vif.iss_partial = offer_partial;
    end else begin
      vif.iss_ent     = pip_pkg::pip_ibent_t'({24{$urandom()}});
      vif.iss_vl      = pip_pkg::pip_vl_t'($urandom());
      vif.iss_partial = 1'($urandom());
    end
    vif.ib_wait = !offer_valid && chance(50);
    // units accept while their engine holds fewer than two instructions
    for (int u = 0; u < NU; u++) begin
      int busy;
      busy = 0;
      for (int p = 0; p < NP; p++) begin
        foreach (eng[p][i]) if (eng[p][i].unit == u) busy++;
      end
      vif.unit_ready[u] = (busy < 2) && chance(ready_pct);
    end
    // unit handshake of this cycle (o_unit_valid is registered): the unit's engine takes the
    // instruction now, so that its first look-ahead request can come in this cycle, which is
    // the o_alloc cycle (its entry is loaded at its end) when the instruction went straight
    // through the issue buffer
    if (ibuf.size() > 0 && vif.unit_valid[int'(ibuf[0].dec.unit)] &&
        vif.unit_ready[int'(ibuf[0].dec.unit)]) begin
      take_issue(ibuf[0]);
    end
    // hazard stage: the look-ahead request of the cycle before (a refused one was repeated)
    for (int p = 0; p < NP; p++) begin
      vif.hz_req[p] = req[p];
      if (req[p].valid && !sbm.loaded[int'(req[p].sb_id)]) begin
        fail($sformatf("bench: request of port %0d names entry %0d, not loaded", p, req[p].sb_id));
      end
    end
    // read grants: one per requester, oldest instruction first
    for (int q = 0; q < NQ; q++) begin
      vif.rprog[q] = pip_pkg::pip_rprog_t'($urandom());
      vif.rprog[q].valid = 1'b0;
      vif.rprog_nosb[q] = 1'b0;
      if (!chance(grant_pct)) begin
        add_nosb(q);
        continue;
      end
      foreach (fl[i]) begin
        int roles[$];
        for (int r = 0; r < 3; r++) begin
          if (fl[i].rq[r] == q && fl[i].read_eligible(r, now)) roles.push_back(r);
        end
        if (roles.size() > 0) begin
          int r;
          roles.shuffle();
          r = roles[0];
          vif.rprog[q].valid = 1'b1;
          vif.rprog[q].sb_id = pip_pkg::pip_sbid_t'(fl[i].sb);
          vif.rprog[q].role = pip_pkg::pip_role_e'(r);
          vif.rprog[q].word = pip_pkg::pip_word_t'(fl[i].rdq_word[r].pop_front());
          void'(fl[i].rdq_uop[r].pop_front());
          void'(fl[i].rdq_time[r].pop_front());
          break;
        end
      end
      if (!vif.rprog[q].valid) add_nosb(q);
    end
    // write progress: up to NWCH entries, one event each
    begin
      int cand[$];
      int c;
      foreach (fl[i]) if (fl[i].write_eligible(now)) cand.push_back(i);
      cand.shuffle();
      c = 0;
      last_head = 1'b0;
      for (int ch = 0; ch < NC; ch++) begin
        vif.wprog[ch] = pip_pkg::pip_wprog_t'($urandom());
        vif.wprog[ch].valid = 1'b0;
      end
      foreach (cand[j]) begin
        sched_inst si;
        if (c >= NC) break;
        if (!chance(grant_pct + 10)) continue;
        si = fl[cand[j]];
        vif.wprog[c].valid = 1'b1;
        vif.wprog[c].sb_id = pip_pkg::pip_sbid_t'(si.sb);
        vif.wprog[c].we = si.wq_we[0];
        vif.wprog[c].word = pip_pkg::pip_word_t'(si.wq_word[0]);
        vif.wprog[c].last = si.wq_last[0];
        if (si.wq_last[0]) begin
          si.finished = 1'b1;
          if (si.sb == sbm.head) last_head = 1'b1;
        end
        void'(si.wq_word.pop_front());
        void'(si.wq_uop.pop_front());
        void'(si.wq_time.pop_front());
        void'(si.wq_last.pop_front());
        void'(si.wq_we.pop_front());
        c++;
      end
      // channel use is not in order: move the events to random channels
      for (int ch = NC - 1; ch > 0; ch--) begin
        int o;
        pip_pkg::pip_wprog_t t;
        o = $urandom_range(ch);
        t = vif.wprog[ch];
        vif.wprog[ch] = vif.wprog[o];
        vif.wprog[o] = t;
      end
    end
    // index query: a word of a live write range or any word; not during reset
    ixq_v = vif.rst_n && chance(ixq_pct);
    ixq_w = int'(pip_pkg::pip_word_t'($urandom()));
    if (ixq_v && chance(50)) begin
      int cand[$];
      for (int e = 0; e < SBN; e++) begin
        if (sbm.live(e) && sbm.loaded[e] && sbm.wr[e].v) cand.push_back(e);
      end
      if (cand.size() > 0) begin
        int e;
        e = cand[$urandom_range(cand.size()-1)];
        ixq_w = $urandom_range(sbm.wr[e].hi, sbm.wr[e].lo);
        // sometimes the word that is written in this cycle
        for (int ch = 0; ch < NC; ch++) begin
          if (vif.wprog[ch].valid && vif.wprog[ch].we && chance(50)) begin
            ixq_w = int'(vif.wprog[ch].word);
          end
        end
      end
    end
    ixq_written = 1'b0;
    for (int ch = 0; ch < NC; ch++) begin
      if (vif.wprog[ch].valid && vif.wprog[ch].we && int'(vif.wprog[ch].word) == ixq_w)
        ixq_written = ixq_v;
    end
    vif.ixq_valid = ixq_v;
    vif.ixq_word = pip_pkg::pip_word_t'(ixq_w);
    // retirement of the head: done, or its last result in this cycle
    vif.retire_valid = sbm.count > 0 && (sbm.done[sbm.head] || last_head) && chance(60);
    vif.retire_sb = vif.retire_valid ? pip_pkg::pip_sbid_t'(sbm.head) :
        pip_pkg::pip_sbid_t'($urandom());
  endfunction

  // Outputs of the cycle of both instances against the model.
  function void check_outputs();
    bit exp_ready;
    bit raw_any;
    bit waw_any;
    bit ib_hs;
    bit exp_ok[NP];
    string why[NP];
    sched_chk::exp_t x;
    pip_pkg::pip_stall_t ev;
    dut_iss_ready = vif.iss_ready;
    if (!vif.rst_n) begin
      stall_exp = '0;
      return;
    end
    exp_ready = (sbm.count < SBN) && (ibuf.size() < 2);
    raw_any   = 1'b0;
    waw_any   = 1'b0;
    for (int p = 0; p < NP; p++) begin
      bit raw;
      bit waw;
      exp_ok[p] = sbm.ok(vif.hz_req[p], raw, waw, why[p]);
      if (!exp_ok[p]) begin
        raw_any |= raw;
        waw_any |= waw;
        if (raw) n_refused_raw++;
        if (waw) n_refused_waw++;
      end
      // the answer to a look-ahead request depended on the events of its cycle
      if (req_pre_v[p] && vif.hz_req[p].valid && req_pre_ok[p] != exp_ok[p]) n_la_dep++;
      begin
        bit rd_in;
        bit wr_in;
        sbm.seg_touch(vif.hz_req[p], rd_in, wr_in);
        if (exp_ok[p] && rd_in) n_seg_chain++;
        if (exp_ok[p] && wr_in) n_seg_wpass++;
        if (!exp_ok[p] && (rd_in || wr_in)) n_seg_block++;
      end
    end
    x.ready = exp_ready;
    x.count = sbm.count;
    x.head  = sbm.head;
    x.nbuf  = ibuf.size();
    if (ibuf.size() > 0) x.iss = ibuf[0];
    x.alloc_v = alloc_valid_r;
    x.alloc = alloc_exp;
    x.ok = exp_ok;
    x.why = why;
    x.stall = stall_exp;
    x.ixq_wait = ixq_exp;
    x.ixq_why = ixq_why;
    chk.check(1'b0, x, hz_ok_early[0]);
    chk.check(1'b1, x, hz_ok_early[1]);
    ib_hs = vif.iss_valid && exp_ready;
    ev = '0;
    if (!ib_hs) begin
      if (ibuf.size() >= 2) ev.unit_busy = 1'b1;
      else if (sbm.count >= SBN) ev.sb_full = 1'b1;
      else if (vif.ib_wait) ev.not_committed = 1'b1;
      else ev.ib_empty = 1'b1;
    end
    ev.raw_wait = raw_any;
    ev.war_waw_wait = waw_any;
    if (ev.sb_full) n_sb_full++;
    if (ev.unit_busy) n_unit_busy++;
    stall_exp = ev;
  endfunction

  task cycle(bit gen_on);
    @(posedge vif.clk);
    now++;
    edge_update();
    #1;
    vif.rst_n = !rst_req;
    drive(gen_on);
    #1;
    drive_nxt();
    @(negedge vif.clk);
    check_outputs();
  endtask

  task run();
    int unsigned idle;
    vif.rst_n = 1'b0;
    rst_req   = 1'b1;
    for (int p = 0; p < NP; p++) begin
      nxt[p] = no_req();
      vif.hz_req[p] = '0;
      vif.hz_nxt[p] = nxt[p];
    end
    for (int q = 0; q < NQ; q++) begin
      vif.rprog[q] = '0;
      vif.rprog_nosb[q] = 1'b0;
    end
    for (int c = 0; c < NC; c++) vif.wprog[c] = '0;
    for (int u = 0; u < NU; u++) vif.unit_ready[u] = 1'b0;
    vif.iss_valid = 1'b0;
    vif.retire_valid = 1'b0;
    vif.ib_wait = 1'b0;
    vif.ixq_valid = 1'b0;
    vif.ixq_word = '0;
    repeat (3) cycle(1'b0);
    rst_req = 1'b0;
    while (n_offered < n_insn && now < 200 * longint'(n_insn)) begin
      // traffic phases: bursts of independent rates
      if (phases && now % 500 == 0) begin
        ready_pct = chance(30) ? 100 : $urandom_range(100, 20);
        grant_pct = chance(30) ? 100 : $urandom_range(100, 40);
      end
      if (do_reset && n_resets == 0 && n_offered >= n_insn / 2) begin
        n_resets++;
        rst_req = 1'b1;
        cycle(1'b0);
        cycle(1'b0);
        rst_req = 1'b0;
      end
      cycle(1'b1);
    end
    // drain: everything issued retires
    idle = 0;
    while ((offer_valid || sbm.count > 0) && idle < 20000) begin
      cycle(1'b0);
      idle++;
    end
    if (n_offered < n_insn || offer_valid || sbm.count > 0) begin
      fail($sformatf("no progress: %0d entries left after %0d cycles", sbm.count, idle));
    end
    errors += sbm.errors + chk.errors;
    $display(
        "sched_test: %0d offered (%0d generator tries), %0d issued, %0d retired, %0d micro-ops",
        n_offered, gen.n_tries, n_issued, n_retired, n_uops);
    $display("sched_test: issued per unit %0d %0d %0d %0d %0d; %0d partial, %0d empty body",
             n_unit_issue[0], n_unit_issue[1], n_unit_issue[2], n_unit_issue[3], n_unit_issue[4],
             n_partial, n_empty_body);
    $display("sched_test: refusals %0d RAW/v0-read, %0d WAR/WAW/v0-write; %0d violations,",
             n_refused_raw, n_refused_waw, chk.n_violation);
    $display(
        "sched_test: %0d held without a hazard; %0d sb_full and %0d unit_busy cycles, %0d resets",
        chk.n_held, n_sb_full, n_unit_busy, n_resets);
    $display("sched_test: %0d read progress events flagged as naming no entry", n_nosb);
    $display("sched_test: look-ahead ports %06b; %0d look-ahead requests, %0d %s, %0d %s",
             la_ports, n_la_req, n_la_first, "in their entry's loading cycle", n_la_dep,
             "answered otherwise than from the state their cycle began with");
    $display(
        "sched_test: %0d segment accesses; on their field groups f > 0: %0d %s, %0d %s, %0d %s",
        gen.n_seg, n_seg_chain, "reads chained", n_seg_wpass, "writes let through", n_seg_block,
        "requests refused");
    $display("sched_test: %0d index queries, %0d %s, %0d %s, %0d %s", n_ixq, n_ixq_wait,
             "answered wait", n_ixq_load, "only for an entry loaded in their cycle", n_ixq_free,
             "free on a word written in their cycle");
    if (ixq_pct != 0 && (n_ixq_wait == 0 || n_ixq_wait == n_ixq || n_ixq_load == 0 ||
                         n_ixq_free == 0)) begin
      fail("index query stimulus too thin");
    end
    if (la_ports == '0) fail("no look-ahead port in the look-ahead instance: its check cannot run");
    if (seg_pct != 0 && (gen.n_seg == 0 || n_seg_chain == 0 || n_seg_wpass == 0 ||
                         n_seg_block == 0)) begin
      fail("segment stimulus too thin");
    end
    if (n_retired < n_insn / 2 || n_uops < n_insn || n_refused_raw == 0 || n_la_first == 0 ||
        n_la_dep == 0 ||
        n_refused_waw == 0 || n_sb_full == 0 || (do_reset && n_resets == 0) ||
        (nosb_pct != 0 && n_nosb == 0)) begin
      fail("stimulus too thin");
    end
  endtask
endclass
