// lsu_vrf: the VRF read ports seen by pip_lsu and the flop copy of v0 (architecture "Vector
// register file"). A pending request is granted at random in its cycle (at the falling
// edge); the data of a grant in cycle t is valid in cycle t+VRF_RD_LAT (random data
// otherwise). Contents come from the bench's register file (ctx.vrf), which the writeback
// model updates. Checks: a request is held unchanged until granted; store data reads
// (port 0) are role vs3, in body order and after their hazard check passed; old-destination
// reads (port 1) are of a load's body word after its hazard check. Index reads (port 2,
// doc/units/lsu.rst, "Index reader") have role ROLE_VS2 and the sb_id that i_sb_head showed
// in the cycle the request was loaded (the cycle before it is first shown; kept while held), and
// are granted only for a word of the index group of a live indexed instruction that holds an
// element of [vstart, evl) and that every older writer has written (index operands chain on
// their writer, architecture "Vector LSU"); the word must still hold what the bench took as
// the instruction's index values. A request held in its kill cycle may be granted a few
// cycles after the kill. The first index request of an indexed instruction is recorded for
// the chaining latency (lsu_idx_test).
class lsu_vrf;
  typedef struct {
    longint unsigned  due;
    pip_pkg::pip_eg_t data;
  } rsp_t;

  lsu_ctx                 ctx;
  rsp_t                   rsp                                         [3] [$];
  bit                     p_valid                                     [3];
  bit                     p_gnt                                       [3];
  pip_pkg::pip_vrf_rreq_t p_req                                       [3];
  int unsigned            n_gnt                                       [3];
  pip_pkg::pip_sbid_t     head_prev;  // i_sb_head of the cycle before

  function new(lsu_ctx c);
    ctx = c;
  endfunction

  function void reset();
    for (int p = 0; p < 3; p++) begin
      rsp[p].delete();
      p_valid[p] = 0;
      p_gnt[p] = 0;
      ctx.vif.rgnt[p] = 1'b0;
      ctx.vif.rrsp[p] <= '0;
    end
  endfunction

  function void answer();
    for (int p = 0; p < 3; p++) begin
      ctx.vif.rgnt[p] = ctx.vif.rreq[p].valid && host_rand_seq::chance(ctx.cfg.rgnt_pct);
    end
  endfunction

  function pip_pkg::pip_eg_t word(int unsigned w);
    pip_pkg::pip_eg_t d;
    for (int l = 0; l < pip_pkg::NLANES; l++) d[l] = ctx.vrf[w][l];
    return d;
  endfunction

  function void sample ();
    for (int p = 0; p < 3; p++) begin
      pip_pkg::pip_vrf_rreq_t r = ctx.vif.rreq[p];
      if (p_valid[p] && !p_gnt[p] && (!r.valid || r != p_req[p])) begin
        tb_log::error($sformatf("lsu: VRF read request %0d withdrawn or changed before grant", p));
      end
      // an index read request loaded in the cycle before carries that cycle's i_sb_head
      if (p == 2 && r.valid && !(p_valid[p] && !p_gnt[p]) && r.sb_id != head_prev) begin
        tb_log::error($sformatf(
                      "lsu: index read of word %0d: sb_id %0d, i_sb_head %0d at its load",
                      r.word,
                      r.sb_id,
                      head_prev
                      ));
      end
      p_valid[p] = r.valid;
      p_gnt[p]   = ctx.vif.rgnt[p];
      p_req[p]   = r;
      if (!r.valid) continue;
      if (p == 2) first_index_request(int'(r.word));
      if (ctx.vif.rgnt[p]) begin
        rsp_t x;
        if (p == 2) check_index_grant(r);
        else check_grant(p, r);
        x.due  = ctx.cyc + longint'(pip_pkg::VRF_RD_LAT);
        x.data = word(int'(r.word));
        rsp[p].push_back(x);
        n_gnt[p]++;
      end
    end
    head_prev = ctx.vif.sb_head;
  endfunction

  local function bit in_index(lsu_ent x, int unsigned w);
    int unsigned lo;
    int unsigned hi;
    if (x.filler || !x.indexed || !x.index_words(lo, hi)) return 0;
    return w >= lo && w <= hi;
  endfunction

  // The first index read request of the oldest live indexed instruction that reads word w, whose
  // older writers of w have written it, and that has not requested one yet.
  local function void first_index_request(int unsigned w);
    foreach (ctx.alive[i]) begin
      lsu_ent x = ctx.alive[i];
      if (!in_index(x, w) || x.ix_rq_seen || !ctx.word_final(i, w)) continue;
      x.ix_rq_seen = 1;
      x.ix_rq_cyc  = ctx.cyc;
      return;
    end
  endfunction

  local function void check_index_grant(pip_pkg::pip_vrf_rreq_t r);
    int unsigned w = int'(r.word);
    lsu_ent o = null;
    if (r.role != pip_pkg::ROLE_VS2) tb_log::error($sformatf("lsu: index read role %0d", r.role));
    foreach (ctx.alive[i]) begin
      if (in_index(ctx.alive[i], w) && ctx.word_final(i, w)) begin
        o = ctx.alive[i];
        break;
      end
    end
    if (o == null) begin
      // A request held when its instruction was killed is granted later (and dropped).
      foreach (ctx.mems[i]) begin
        lsu_ent m = ctx.mems[i];
        if (m.killed && ctx.cyc <= m.kill_cyc + 64 && in_index(m, w)) return;
      end
      tb_log::error($sformatf(
                    "lsu: index read of word %0d: %s",
                    w,
                    "no live indexed instruction reads it whose older writers of it have written it"
                    ));
      return;
    end
    ctx.n_ix_rd++;
    for (int unsigned l = 0; l < pip_pkg::NLANES; l++) begin
      int unsigned k = w * pip_pkg::NLANES + l;
      if (o.ix_words.exists(k) && o.ix_words[k] != ctx.vrf[w][l]) begin
        tb_log::error($sformatf(
                      "lsu: index read of %s word %0d lane %0d: %h, was %h %s",
                      o.name(),
                      w,
                      l,
                      ctx.vrf[w][l],
                      o.ix_words[k],
                      "before the instruction (the index register was overwritten)"
                      ));
      end
    end
  endfunction

  local function void check_grant(int p, pip_pkg::pip_vrf_rreq_t r);
    lsu_ent i = ctx.by_sb[r.sb_id];
    int unsigned w = int'(r.word);
    if (i == null || !i.issued) begin
      tb_log::error($sformatf(
                    "lsu: VRF read %0d of scoreboard id %0d without an issued %s",
                    p,
                    r.sb_id,
                    "memory instruction"
                    ));
      return;
    end
    if (r.role != pip_pkg::ROLE_VS3)
      tb_log::error($sformatf("lsu: VRF read %0d role %0d", p, r.role));
    if (p == 0) begin
      if (!i.store || !i.rd_valid || w != i.rd_ptr || i.rd_k >= i.n_words()) begin
        tb_log::error($sformatf(
                      "lsu: store data read of %s word %0d, expected word %0d (%0d..%0d)",
                      i.name(),
                      w,
                      i.rd_ptr,
                      i.rd_lo,
                      i.rd_hi
                      ));
      end else if (!i.hz_pass.exists(w)) begin
        tb_log::error($sformatf(
                      "lsu: store data read of %s word %0d before its hazard check", i.name(), w));
      end
      i.rd_k++;
      i.rd_ptr = i.nth_word(i.rd_k);
    end else begin
      if (i.store || !i.wr_valid || !i.pending_word(w, 0)) begin
        tb_log::error($sformatf(
                      "lsu: old-destination read of %s word %0d outside %0d..%0d",
                      i.name(),
                      w,
                      i.wr_lo,
                      i.wr_hi
                      ));
      end else if (!i.hz_pass.exists(w)) begin
        tb_log::error(
            $sformatf(
            "lsu: old-destination read of %s word %0d before its %s", i.name(), w, "hazard check"));
      end
    end
  endfunction

  function void drive();
    for (int p = 0; p < 3; p++) begin
      pip_pkg::pip_vrf_rrsp_t o;
      o.valid = 1'b0;
      for (int l = 0; l < pip_pkg::NLANES; l++) o.data[l] = {$urandom, $urandom};
      if (rsp[p].size() != 0 && rsp[p][0].due == ctx.cyc + 1) begin
        o.valid = 1'b1;
        o.data  = rsp[p][0].data;
        void'(rsp[p].pop_front());
      end
      ctx.vif.rrsp[p] <= o;
    end
    ctx.vif.v0 <= ctx.v0();
  endfunction
endclass : lsu_vrf
