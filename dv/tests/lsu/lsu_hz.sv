// lsu_hz: the scoreboard's hazard-check ports seen by pip_lsu (doc/units/sched.rst, "Hazard
// check"; architecture "Scoreboard and chaining"). Each request is answered in its own cycle
// (at the falling edge): refused when an older live instruction blocks it (RAW on a store
// data read, WAW and WAR on a load EG write, the v0 rules), or at random (hold-offs). The
// bench's progress pointers come from the result tokens the writeback model applies and
// from the VRF read grants. It also checks each request: port 0 carries load EG writes only,
// port 1 store data reads only (role vs3), each inside its instruction's body word range.
// An issued indexed access that is not done holds the whole index group as an out-of-order read
// (role vs2, doc/units/lsu.rst, "Indexed accesses: operands and hazards"): every younger load's
// EG write into that group is refused (WAR) until it is done. Index reads are not presented
// here: they wait for the index query, which this class answers as the scheduler specification,
// "Index query", says, from the bench scheduler's entries (lsu_sched): the query of word w in
// cycle c is answered on i_ixq_wait in c+1 (a flop), high when an allocated entry that is not
// done and has a write range (a load with a body; the range from the group's first word to its
// last body word) still has w pending at the end of c (its entry loaded before c; before the
// LSU issue every word of the range is pending; after it the body words whose tokens the
// writeback model has not yet applied, and the words below the first body word until the first
// token), or when such an entry is loaded in c (the cycle after its IB handshake). Low after
// reset and after a cycle without a query. Whether the index reads themselves respect the
// architecture's rule is lsu_vrf's check, independent of this answer.
class lsu_hz;
  localparam int unsigned EGS = pip_pkg::EGS_PER_REG;
  lsu_ctx ctx;
  lsu_sched sched;  // the bench's scoreboard (set by lsu_env)
  int unsigned n_hold;
  int unsigned n_block;
  int unsigned n_ixq;  // index queries
  int unsigned n_ixq_wait;  // ... answered wait
  int unsigned n_ixq_load;  // ... answered wait only for an entry loaded in their cycle

  function new(lsu_ctx c);
    ctx = c;
  endfunction

  function void reset();
    ctx.vif.hz_ok[0] = 1'b1;
    ctx.vif.hz_ok[1] = 1'b1;
    ctx.vif.ixq_wait <= 1'b0;
  endfunction

  // Write range of entry x for the scheduler: a load whose body is not empty (the vl of its
  // issue payload), from the group's first word to its last body word.
  local function bit wr_range(lsu_ent x, output int unsigned lo, output int unsigned hi);
    pip_pkg::pip_iss_t p;
    int unsigned vl;
    lo = 0;
    hi = 0;
    if (x.filler || x.store || !x.decoded) return 0;
    p  = sched.payload(x);
    vl = int'(p.vl);
    if (x.vs >= vl) return 0;
    lo = x.vd * EGS;
    hi = x.vd * EGS + (x.nf - 1) * x.fgw + (((vl - 1) << x.e) >> lsu_ent::LG_DB);
    return 1;
  endfunction

  // Word w pending in the write range [lo, hi] of entry x at the end of the cycle.
  local function bit wr_pending(lsu_ent x, int unsigned lo, int unsigned hi, int unsigned w);
    if (w < lo || w > hi) return 0;
    if (!x.issued) return 1;
    if (x.pending_word(w, x.wr_k)) return 1;
    // a word of the range before the body's first EG: pending until the first write
    return x.wr_k == 0 && !x.pending_word(w, 0);
  endfunction

  // Rising edge, after every sampler: the answer in the next cycle to the query of the cycle
  // that ended, on the bench's scoreboard state of its end.
  function void ixq_answer();
    bit wt = 0;
    bit ld = 0;
    int unsigned w = int'(ctx.vif.ixq_word);
    longint unsigned c = ctx.cyc - 1;  // the cycle that ended
    if (ctx.vif.ixq_valid === 1'b1) begin
      n_ixq++;
      foreach (sched.sb[k]) begin
        lsu_ent x = sched.sb[k];
        int unsigned lo;
        int unsigned hi;
        if (x.done || !wr_range(x, lo, hi)) continue;
        if (x.alloc_cyc == c) ld = 1;
        else if (x.alloc_cyc < c && wr_pending(x, lo, hi, w)) wt = 1;
      end
      if (wt || ld) n_ixq_wait++;
      if (ld && !wt) n_ixq_load++;
    end
    ctx.vif.ixq_wait <= wt || ld;
  endfunction

  // Whether instruction e may still write (wr) or read (!wr) word a: a body word of a micro-op
  // at or after its progress (segments: in (j, f) order, lsu_ent::pending_word).
  local function bit in_rng(int unsigned a, lsu_ent e, bit wr);
    return wr ?
        (e.wr_valid && e.pending_word(a, e.wr_k)) : (e.rd_valid && e.pending_word(a, e.rd_k));
  endfunction

  // Whether an older live instruction blocks request r of instruction i.
  function bit blocked(lsu_ent i, pip_pkg::pip_hz_req_t r);
    foreach (ctx.alive[k]) begin
      lsu_ent e = ctx.alive[k];
      if (e.uid >= i.uid) break;
      if (e.filler || !e.issued || e.done) continue;
      for (int s = 0; s < pip_pkg::NROLES; s++) begin
        if (r.rd_valid[s] && in_rng(int'(r.rd_word[s]), e, 1)) return 1;
      end
      if (r.wr_valid) begin
        int unsigned w = int'(r.wr_word);
        if (in_rng(w, e, 1)) return 1;
        if (in_rng(w, e, 0)) return 1;
        if (w < EGS && e.reads_v0()) return 1;
        if (e.indexed && w >= e.vs2 * EGS && w < e.vs2 * EGS + e.ix_group_words()) return 1;
      end
      if (i.reads_v0() && e.writes_v0()) return 1;
    end
    return 0;
  endfunction

  // Falling edge: answers for the current cycle.
  function void answer();
    for (int p = 0; p < 2; p++) begin
      pip_pkg::pip_hz_req_t r = ctx.vif.hz_req[p];
      bit ok = 1;
      if (r.valid) begin
        lsu_ent i = ctx.by_sb[r.sb_id];
        if (i != null && i.issued) begin
          if (blocked(i, r)) begin
            ok = 0;
            n_block++;
          end else if (host_rand_seq::chance(ctx.cfg.hz_hold_pct)) begin
            ok = 0;
            n_hold++;
          end
        end
      end
      ctx.vif.hz_ok[p] = ok;
    end
  endfunction

  // Rising edge: checks and passes of the cycle that ended.
  function void sample ();
    for (int p = 0; p < 2; p++) begin
      pip_pkg::pip_hz_req_t r = ctx.vif.hz_req[p];
      lsu_ent i;
      int unsigned w;
      if (!r.valid) continue;
      i = ctx.by_sb[r.sb_id];
      if (i == null || !i.issued || i.done) begin
        tb_log::error($sformatf(
                      "lsu: hazard request %0d of scoreboard id %0d, %s",
                      p,
                      r.sb_id,
                      "which has no issued, unfinished memory instruction"
                      ));
        continue;
      end
      if (p == 0) begin
        w = int'(r.wr_word);
        if (i.store || !r.wr_valid || r.rd_valid != 0 || !i.wr_valid || !i.pending_word(w, 0)) begin
          tb_log::error($sformatf(
                        "lsu: load hazard request of %s: wr %0d word %0d rd %b; %s %0d..%0d",
                        i.name(),
                        r.wr_valid,
                        w,
                        r.rd_valid,
                        "body words",
                        i.wr_lo,
                        i.wr_hi
                        ));
          continue;
        end
      end else begin
        w = int'(r.rd_word[pip_pkg::ROLE_VS3]);
        if (!i.store || r.wr_valid || r.rd_valid != 3'b100 || !i.rd_valid || !i.pending_word(
                w, 0
            )) begin
          tb_log::error($sformatf(
                        "lsu: store hazard request of %s: rd %b word %0d wr %0d; %s %0d..%0d",
                        i.name(),
                        r.rd_valid,
                        w,
                        r.wr_valid,
                        "body words",
                        i.rd_lo,
                        i.rd_hi
                        ));
          continue;
        end
      end
      if (ctx.vif.hz_ok[p]) i.hz_pass[w] = 1;
    end
  endfunction
endclass : lsu_hz
