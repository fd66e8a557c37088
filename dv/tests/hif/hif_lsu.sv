// LSU front-end responder of the IB bench (doc/units/hif.rst, "LSU front-end feed and memory
// resolution", "Quiesce, memory idle").
//
// Takes o_mfe entries with a random i_mfe_ready, resolves the accepted ones in any order after
// a random delay (OK; TRAP at an element k in [vstart, evl) with a memory cause; TRIM at k > 0
// for fault-only-first loads), and drops every entry named by o_kill_* (a tag x with
// (x - F) mod 2N < N). In the cycle in which o_kill_valid is shown it sometimes still sends a
// resolution of a killed entry, which the IB must drop. An entry stays in the LSU until the
// IB issues it and its execution ends; i_lsu_idle is high only while the LSU holds nothing.
class hif_lsu;

  localparam int N = int'(pip_cfg_pkg::IB_DEPTH);

  typedef struct {
    pip_pkg::pip_tag_t tag;
    pip_pkg::pip_ibent_t ent;
    longint since;
    bit resolved;
    bit issued;
    longint done_at;
  } lent_t;

  virtual hif_if vif;
  lent_t q[$];
  pip_pkg::pip_resol_t sent[int];  // last resolution sent per tag
  longint now;
  int unsigned ready_pct;
  int unsigned n_accept;
  int unsigned n_resol;
  int unsigned n_stale;
  int unsigned n_trap;
  int unsigned n_trim;

  function new(virtual hif_if vif_i);
    vif = vif_i;
    ready_pct = 60;
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function void reset();
    q.delete();
    sent.delete();
  endfunction

  function bit killed_by(pip_pkg::pip_tag_t t, pip_pkg::pip_tag_t f);
    pip_pkg::pip_tag_t a;
    a = t - f;
    return int'(a) < N;
  endfunction

  function bit expected(pip_pkg::pip_tag_t t, output pip_pkg::pip_resol_t r);
    r = '0;
    if (!sent.exists(int'(t))) return 1'b0;
    r = sent[int'(t)];
    return 1'b1;
  endfunction

  function pip_pkg::pip_resol_t make_res(lent_t x);
    pip_pkg::pip_resol_t r;
    int vs;
    int evl;
    bit fof;
    bit st;
    r = '0;
    r.tag = x.tag;
    vs = int'(x.ent.disp.vstart);
    evl = int'(x.ent.dec.evl);
    st = x.ent.dec.mem_store;
    fof = !st && x.ent.dec.mem_mop == 2'd0 && x.ent.dec.mem_umop == pip_isa_pkg::UMOP_FOF;
    if (fof && evl > 1 && vs < evl - 1 && chance(40)) begin
      r.kind = pip_pkg::RESOL_TRIM;
      r.elem = pip_pkg::pip_vl_t'($urandom_range(evl - 1, (vs > 0) ? vs + 1 : 1));
      n_trim++;
    end else if ((!fof || vs == 0) && chance(25)) begin
      r.kind = pip_pkg::RESOL_TRAP;
      case ($urandom_range(
          2
      ))
        0: r.cause = st ? pip_isa_pkg::CAUSE_STORE_PAGE_FAULT : pip_isa_pkg::CAUSE_LOAD_PAGE_FAULT;
        1: r.cause = st ? pip_isa_pkg::CAUSE_STORE_ACCESS : pip_isa_pkg::CAUSE_LOAD_ACCESS;
        default:
        r.cause = st ? pip_isa_pkg::CAUSE_STORE_MISALIGNED : pip_isa_pkg::CAUSE_LOAD_MISALIGNED;
      endcase
      r.tval = {$urandom(), $urandom()};
      r.elem = fof ? '0 : pip_pkg::pip_vl_t'((vs < evl) ? $urandom_range(evl - 1, vs) : vs);
      n_trap++;
    end else begin
      r.kind = pip_pkg::RESOL_OK;
    end
    return r;
  endfunction

  // Inputs of the cycle (after the outputs of the cycle became visible).
  function void drive();
    int cand[$];
    vif.mfe_ready = chance(ready_pct);
    vif.mres_valid = 1'b0;
    vif.mres = pip_pkg::pip_resol_t'({3{$urandom()}});
    if (!vif.rst_n) return;
    if (vif.kill_valid) begin
      // a resolution of a killed entry in the kill-broadcast cycle is allowed (and dropped)
      foreach (q[i]) begin
        if (!q[i].resolved && !q[i].issued && killed_by(q[i].tag, vif.kill_tag) && chance(30)) begin
          vif.mres_valid = 1'b1;
          vif.mres = make_res(q[i]);
          n_stale++;
          break;
        end
      end
      for (int i = q.size() - 1; i >= 0; i--) begin
        if (!q[i].issued && killed_by(q[i].tag, vif.kill_tag)) q.delete(i);
      end
      if (vif.mres_valid) return;
    end
    foreach (q[i]) if (!q[i].resolved && q[i].since < now) cand.push_back(i);
    if (cand.size() > 0 && chance(50)) begin
      int i;
      cand.shuffle();
      i = cand[0];
      vif.mres_valid = 1'b1;
      vif.mres = make_res(q[i]);
      q[i].resolved = 1'b1;
      sent[int'(q[i].tag)] = vif.mres;
      n_resol++;
    end
  endfunction

  // Handshakes of the cycle (at its end).
  function void observe(bit iss_fire, pip_pkg::pip_tag_t iss_tag);
    if (!vif.rst_n) begin
      reset();
      return;
    end
    if (vif.mfe_valid && vif.mfe_ready) begin
      lent_t x;
      x.tag = vif.mfe_tag;
      x.ent = vif.mfe_ent;
      x.since = now;
      x.resolved = 1'b0;
      x.issued = 1'b0;
      x.done_at = 0;
      q.push_back(x);
      n_accept++;
    end
    if (iss_fire) begin
      foreach (q[i]) begin
        if (q[i].tag == iss_tag && !q[i].issued) begin
          q[i].issued  = 1'b1;
          q[i].done_at = now + 1 + longint'($urandom_range(20));
          break;
        end
      end
    end
    for (int i = q.size() - 1; i >= 0; i--) begin
      if (q[i].issued && q[i].done_at <= now) q.delete(i);
    end
  endfunction

  function bit idle();
    return q.size() == 0;
  endfunction
endclass
