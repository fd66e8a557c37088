// lsu_sched: the scheduler in front of pip_lsu (doc/units/sched.rst, "Issue"). It takes the
// oldest IB entry when it is committed and a scoreboard entry is free (SB_DEPTH entries,
// allocated in order), issues memory instructions to the LSU in order (i_iss held until
// o_iss_ready; vl = the trap element k for a partial instruction, vta forced to 0; vl = the
// trimmed vl for a fault-only-first trim, not partial: doc/units/hif.rst, "Issue"), executes
// fillers in a stand-in unit with a random latency, and retires done instructions in order,
// one per cycle. It drives i_sb_empty, i_sb_head and i_ib_wait (the IB holds entries and the
// oldest is not committed).
class lsu_sched;
  lsu_ctx      ctx;
  lsu_ent      sb                             [$];  // allocated, not retired, in order
  lsu_ent      iss_q                          [$];  // memory instructions allocated, not yet issued
  lsu_ent      iss_cur;  // presented on i_iss
  int unsigned sb_tail;
  int unsigned n_issued;

  function new(lsu_ctx c);
    ctx = c;
  endfunction

  function void reset();
    sb.delete();
    iss_q.delete();
    iss_cur = null;
    sb_tail = 0;
    foreach (ctx.by_sb[i]) ctx.by_sb[i] = null;
    ctx.vif.iss_valid <= 1'b0;
    ctx.vif.iss <= '0;
    ctx.vif.sb_empty <= 1'b1;
    ctx.vif.sb_head <= '0;
    ctx.vif.ib_wait <= 1'b0;
  endfunction

  function void sample ();
    if (iss_cur != null && ctx.vif.iss_valid && ctx.vif.iss_ready) begin
      iss_cur.issued = 1;
      iss_cur.set_issue(ctx.vif.iss);
      n_issued++;
      iss_cur = null;
    end
    // Retirement (the writeback retires the oldest done entry)
    if (sb.size() != 0 && sb[0].done) begin
      lsu_ent x = sb.pop_front();
      x.retired = 1;
      tb_log::debug($sformatf("retire %s", x.name()));
      ctx.n_retired++;
      ctx.by_sb[x.sb_id] = null;
      foreach (ctx.alive[i]) begin
        if (ctx.alive[i] == x) begin
          ctx.alive.delete(i);
          break;
        end
      end
    end
    // Fillers complete in their stand-in unit
    foreach (sb[i])
    if (sb[i].filler && !sb[i].done && ctx.cyc >= sb[i].done_at) begin
      sb[i].done = 1;
      sb[i].done_cyc = ctx.cyc;
    end
  endfunction

  function void drive();
    lsu_ent oldest_ib = null;
    foreach (ctx.alive[i]) begin
      if (!ctx.alive[i].alloc) begin
        oldest_ib = ctx.alive[i];
        break;
      end
    end
    // IB to scoreboard: the oldest entry once committed
    if (oldest_ib != null && oldest_ib.committed && sb.size() < pip_cfg_pkg::SB_DEPTH &&
        !host_rand_seq::chance(
            ctx.cfg.iss_gap_pct
        )) begin
      lsu_ent x = oldest_ib;
      x.alloc = 1;
      x.alloc_cyc = ctx.cyc + 1;
      x.sb_id = pip_pkg::pip_sbid_t'(sb_tail);
      sb_tail = (sb_tail + 1) % pip_cfg_pkg::SB_DEPTH;
      ctx.by_sb[x.sb_id] = x;
      sb.push_back(x);
      if (x.filler)
        x.done_at = ctx.cyc + 2 + longint'(host_rand_seq::urange(0, ctx.cfg.fill_lat_max));
      else iss_q.push_back(x);
      oldest_ib = null;
    end
    // Issue register towards the LSU (one cycle after allocation at the earliest)
    if (iss_cur == null && iss_q.size() != 0 && iss_q[0].alloc_cyc <= ctx.cyc) begin
      iss_cur = iss_q.pop_front();
      ctx.vif.iss <= payload(iss_cur);
    end
    ctx.vif.iss_valid <= iss_cur != null;
    ctx.vif.sb_empty  <= sb.size() == 0;
    ctx.vif.sb_head   <= (sb.size() != 0) ? sb[0].sb_id : pip_pkg::pip_sbid_t'(sb_tail);
    begin
      bit ib_any = 0;
      bit head_uncommitted = 0;
      foreach (ctx.alive[i]) begin
        if (!ctx.alive[i].alloc) begin
          ib_any = 1;
          head_uncommitted = !ctx.alive[i].committed;
          break;
        end
      end
      ctx.vif.ib_wait <= ib_any && head_uncommitted;
    end
  endfunction

  function pip_pkg::pip_iss_t payload(lsu_ent x);
    pip_pkg::pip_iss_t p = '0;
    bit part = x.res.kind == pip_pkg::RESOL_TRAP;
    bit trim = x.res.kind == pip_pkg::RESOL_TRIM;
    p.sb_id = x.sb_id;
    p.tag = x.tag;
    p.pc = x.it.disp.pc;
    p.dec = x.dec;
    p.opa = x.it.disp.opa;
    p.opb = x.it.disp.opb;
    p.vl = (part || trim) ? x.res.elem : x.dec.evl;
    p.vstart = x.it.disp.vstart;
    p.vsew = x.it.disp.vtype.vsew;
    p.vlmul = x.it.disp.vtype.vlmul;
    p.vta = x.it.disp.vtype.vta && !part;
    p.vma = x.it.disp.vtype.vma;
    p.vxrm = x.it.disp.vxrm;
    p.frm = x.it.disp.frm;
    p.partial = part;
    return p;
  endfunction
endclass : lsu_sched
