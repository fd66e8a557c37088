// lsu_hz: the scoreboard's hazard-check ports seen by pip_lsu (doc/units/sched.rst, "Hazard
// check"; architecture "Scoreboard and chaining"). Each request is answered in its own cycle
// (at the falling edge): refused when an older live instruction blocks it (RAW on a store
// data read, WAW and WAR on a load EG write, the v0 rules), or at random (hold-offs). The
// bench's progress pointers come from the result tokens the writeback model applies and
// from the VRF read grants. It also checks each request: port 0 carries load EG writes only,
// port 1 store data reads only (role vs3), each inside its instruction's body word range.
// An issued indexed access that is not done holds the whole index group as an out-of-order read
// (role vs2, doc/units/lsu.rst, "Indexed accesses: operands and hazards"): every younger load's
// EG write into that group is refused (WAR) until it is done. Index reads are never checked.
class lsu_hz;
  localparam int unsigned EGS = pip_pkg::EGS_PER_REG;
  lsu_ctx ctx;
  int unsigned n_hold;
  int unsigned n_block;

  function new(lsu_ctx c);
    ctx = c;
  endfunction

  function void reset();
    ctx.vif.hz_ok[0] = 1'b1;
    ctx.vif.hz_ok[1] = 1'b1;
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
