// Cycle model of the instruction buffer, written from doc/units/hif.rst ("Entry state",
// "Dispatch", "Decode feed", "LSU front-end feed and memory resolution", "Resolution to the
// host", "Commit", "Flush", "Issue", "Quiesce, memory idle", "Reset").
//
// State: the entries (valid, wrap bit, mem, dispatch record, decoded record, at-LSU,
// resolution) and the pointers free, commit, resol, mfe, dec, tail (tags modulo 2N); the
// issue pointer is free + issue-register valid. update() applies one cycle's inputs in the
// order the document gives (decoder record and memory resolution first, so that they bypass
// into the resolution register and the LSU walk; commit before flush). check() compares
// every output of the current cycle with the state.
class hif_ref;

  localparam int N = int'(pip_cfg_pkg::IB_DEPTH);
  localparam int M = 2 * N;

  typedef struct {
    bit valid;
    bit wrap;
    bit mem;
    pip_pkg::pip_disp_t disp;
    bit decoded;
    pip_pkg::pip_dec_t dec;
    bit at_lsu;
    bit resolved;
    pip_pkg::pip_resol_t res;
  } ent_t;

  virtual hif_if vif;
  ent_t e[N];
  int free_p;
  int commit_p;
  int resol_p;
  int mfe_p;
  int dec_p;
  int tail_p;
  // output registers
  bit disp_ready_r;
  bit resol_valid_r;
  pip_pkg::pip_resol_t resol_r;
  bit mfe_valid_r;
  int mfe_tag_r;
  bit iss_valid_r;
  int iss_tag_r;
  pip_pkg::pip_vl_t iss_vl_r;
  bit iss_partial_r;
  bit commit_bc_r;
  int commit_bc_tag_r;
  bit kill_r;
  int kill_tag_r;
  bit qack_r;
  bit mem_idle_r;
  // decoder record of the cycle, sampled at its falling edge (pip_dec drives it)
  bit s_decd_valid;
  pip_pkg::pip_tag_t s_decd_tag;
  pip_pkg::pip_dec_t s_decd;
  // events of the last update, for the bench
  bit ev_disp;
  bit ev_commit;
  bit ev_flush;
  int unsigned errors;
  int unsigned n_full_cycles;
  int unsigned n_empty_cycles;

  function new(virtual hif_if vif_i);
    vif = vif_i;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 25) $display("%0t hif_ref: %s", $time, what);
  endfunction

  function int ofs(int p);
    return (p - free_p + M) % M;
  endfunction

  function int idx(int p);
    return p % N;
  endfunction

  function bit wrp(int p);
    return ((p / N) % 2) != 0;
  endfunction

  function int inc(int p);
    return (p + 1) % M;
  endfunction

  function int occupancy();
    return ofs(tail_p);
  endfunction

  function bit is_mem_insn(logic [31:0] insn);
    return insn[6:0] == pip_isa_pkg::OPC_LOAD_FP || insn[6:0] == pip_isa_pkg::OPC_STORE_FP;
  endfunction

  function bit legal_mem(pip_pkg::pip_dec_t d);
    return d.legal && d.unit == pip_pkg::UNIT_LSU;
  endfunction

  function void reset();
    for (int i = 0; i < N; i++) e[i].valid = 1'b0;
    free_p = 0;
    commit_p = 0;
    resol_p = 0;
    mfe_p = 0;
    dec_p = 0;
    tail_p = 0;
    disp_ready_r = 1'b0;
    resol_valid_r = 1'b0;
    mfe_valid_r = 1'b0;
    iss_valid_r = 1'b0;
    commit_bc_r = 1'b0;
    kill_r = 1'b0;
    qack_r = 1'b0;
    mem_idle_r = 1'b0;
  endfunction

  // entry at pointer p holds the instruction of tag p
  function bit live_at(int p);
    return ofs(p) < occupancy() && e[idx(p)].valid && e[idx(p)].wrap == wrp(p);
  endfunction

  function void update();
    bit c_ok;
    bit f_ok;
    int fl;
    int commit_n;
    bit mfe_taken;
    bit iss_taken;
    bit mem_seen;
    int occ0;
    ev_disp   = 1'b0;
    ev_commit = 1'b0;
    ev_flush  = 1'b0;
    if (!vif.rst_n) begin
      reset();
      return;
    end
    occ0 = occupancy();
    if (occ0 == N) n_full_cycles++;
    if (occ0 == 0) n_empty_cycles++;
    mem_seen = 1'b0;
    for (int i = 0; i < N; i++) if (e[i].valid && e[i].mem) mem_seen = 1'b1;
    // decoder record
    if (s_decd_valid) begin
      int t;
      t = int'(s_decd_tag);
      if (live_at(t) && ofs(t) < ofs(dec_p) && !e[idx(t)].decoded) begin
        e[idx(t)].decoded = 1'b1;
        e[idx(t)].dec = s_decd;
        if (!legal_mem(s_decd)) begin
          e[idx(t)].resolved  = 1'b1;
          e[idx(t)].res.tag   = pip_pkg::pip_tag_t'(t);
          e[idx(t)].res.kind  = s_decd.legal ? pip_pkg::RESOL_OK : pip_pkg::RESOL_TRAP;
          e[idx(t)].res.cause = s_decd.legal ? 5'd0 : pip_isa_pkg::CAUSE_ILLEGAL_INSN;
          e[idx(t)].res.tval  = s_decd.legal ? '0 : 64'(e[idx(t)].disp.insn);
          e[idx(t)].res.elem  = s_decd.legal ? '0 : e[idx(t)].disp.vstart;
        end
      end
    end
    // memory resolution
    if (vif.mres_valid) begin
      int t;
      t = int'(vif.mres.tag);
      if (live_at(t) && e[idx(t)].at_lsu && !e[idx(t)].resolved) begin
        e[idx(t)].resolved = 1'b1;
        e[idx(t)].res = vif.mres;
      end
    end
    // commit, then flush (its range starts after this cycle's commit)
    c_ok = vif.commit_valid && commit_p != resol_p &&
        !(e[idx(commit_p)].decoded && !e[idx(commit_p)].dec.legal);
    commit_n = c_ok ? inc(commit_p) : commit_p;
    fl = int'(vif.flush_tag);
    f_ok = vif.flush_valid && ofs(commit_n) <= ofs(fl) && ofs(fl) <= ofs(tail_p);
    if (vif.commit_valid && !c_ok) fail("bench: commit that the IB must ignore");
    if (vif.flush_valid && !f_ok) fail("bench: flush that the IB must ignore");
    // resolution register
    resol_valid_r = 1'b0;
    if (live_at(resol_p) && e[idx(resol_p)].resolved && !(f_ok && ofs(resol_p) >= ofs(fl))) begin
      resol_valid_r = 1'b1;
      resol_r = e[idx(resol_p)].res;
      resol_r.tag = pip_pkg::pip_tag_t'(resol_p);
      resol_p = inc(resol_p);
    end
    // LSU front-end walk and register
    mfe_taken = mfe_valid_r && vif.mfe_ready;
    if (mfe_taken && live_at(mfe_tag_r)) e[idx(mfe_tag_r)].at_lsu = 1'b1;
    if (mfe_taken) mfe_valid_r = 1'b0;
    if (live_at(mfe_p) && e[idx(mfe_p)].decoded && ofs(mfe_p) < ofs(dec_p)) begin
      if (!legal_mem(e[idx(mfe_p)].dec)) begin
        mfe_p = inc(mfe_p);
      end else if (!mfe_valid_r && !(f_ok && ofs(mfe_p) >= ofs(fl))) begin
        mfe_valid_r = 1'b1;
        mfe_tag_r = mfe_p;
        mfe_p = inc(mfe_p);
      end
    end
    if (f_ok && mfe_valid_r && ofs(mfe_tag_r) >= ofs(fl)) mfe_valid_r = 1'b0;
    // decoder feed
    if (dec_p != tail_p) dec_p = inc(dec_p);
    // issue register (loaded from the entry at free + valid, when committed)
    iss_taken = iss_valid_r && vif.iss_ready;
    begin
      int ip;
      ip = (free_p + (iss_valid_r ? 1 : 0)) % M;
      if (iss_taken) begin
        e[idx(free_p)].valid = 1'b0;
        iss_valid_r = 1'b0;
      end
      if (!iss_valid_r && ofs(ip) < ofs(commit_n) && live_at(ip)) begin
        iss_valid_r = 1'b1;
        iss_tag_r   = ip;
        case (e[idx(
            ip
        )].res.kind)
          pip_pkg::RESOL_TRAP: begin
            iss_vl_r = e[idx(ip)].res.elem;
            iss_partial_r = 1'b1;
          end
          pip_pkg::RESOL_TRIM: begin
            iss_vl_r = e[idx(ip)].res.elem;
            iss_partial_r = 1'b0;
          end
          default: begin
            iss_vl_r = e[idx(ip)].dec.evl;
            iss_partial_r = 1'b0;
          end
        endcase
      end
      if (iss_taken) free_p = inc(free_p);
    end
    commit_bc_r = c_ok;
    commit_bc_tag_r = commit_p;
    commit_p = commit_n;
    // flush: entries F and younger, pointers younger than F back to F
    kill_r = f_ok;
    kill_tag_r = fl;
    if (f_ok) begin
      int df;
      // distances relative to the free pointer before this cycle's issue handshake
      df = (fl - free_p + M) % M;
      for (int p = 0; p < M; p++) begin
        if ((p - free_p + M) % M >= df && e[idx(p)].valid && e[idx(p)].wrap == wrp(p)) begin
          e[idx(p)].valid = 1'b0;
        end
      end
      if ((dec_p - free_p + M) % M > df) dec_p = fl;
      if ((mfe_p - free_p + M) % M > df) mfe_p = fl;
      if ((resol_p - free_p + M) % M > df) resol_p = fl;
      tail_p   = fl;
      ev_flush = 1'b1;
    end
    ev_commit = c_ok;
    // dispatch
    if (vif.disp_valid && disp_ready_r && !f_ok) begin
      int i;
      i = idx(tail_p);
      e[i].valid = 1'b1;
      e[i].wrap = wrp(tail_p);
      e[i].mem = is_mem_insn(vif.disp.insn);
      e[i].disp = vif.disp;
      e[i].decoded = 1'b0;
      e[i].at_lsu = 1'b0;
      e[i].resolved = 1'b0;
      tail_p = inc(tail_p);
      ev_disp = 1'b1;
    end
    mem_idle_r = !mem_seen && !(vif.disp_valid && disp_ready_r && is_mem_insn(vif.disp.insn)) &&
        vif.lsu_idle;
    // A dispatch accepted in this cycle keeps the acknowledge low (host interface, "Quiesce").
    qack_r = vif.quiesce_req && occ0 == 0 && !(vif.disp_valid && disp_ready_r) && vif.sb_empty &&
        vif.lsu_idle;
    disp_ready_r = occupancy() < N && vif.vrf_init_done && !vif.quiesce_req;
  endfunction

  function void update_sample();
    s_decd_valid = vif.decd_valid;
    s_decd_tag = vif.decd_tag;
    s_decd = vif.decd;
  endfunction

  // Outputs of the current cycle.
  function void check();
    int occ;
    if (!vif.rst_n) return;
    occ = occupancy();
    if (occ > N) fail($sformatf("model occupancy %0d", occ));
    if (vif.disp_ready !== disp_ready_r) begin
      fail($sformatf(
           "o_disp_ready %0b, expected %0b (occupancy %0d)", vif.disp_ready, disp_ready_r, occ));
    end
    if (vif.disp_tag !== pip_pkg::pip_tag_t'(tail_p)) begin
      fail($sformatf("o_disp_tag %0d, expected %0d", vif.disp_tag, tail_p));
    end
    if (vif.dec_valid !== (dec_p != tail_p)) begin
      fail($sformatf("o_dec_valid %0b, expected %0b", vif.dec_valid, dec_p != tail_p));
    end else if (dec_p != tail_p && (vif.dec_tag !== pip_pkg::pip_tag_t'(dec_p) ||
                                     vif.dec_disp !== e[idx(
            dec_p
        )].disp)) begin
      fail($sformatf("o_dec tag %0d, expected %0d (or its record differs)", vif.dec_tag, dec_p));
    end
    if (vif.resol_valid !== resol_valid_r) begin
      fail($sformatf(
           "o_resol_valid %0b, expected %0b (tag %0d)", vif.resol_valid, resol_valid_r, resol_r.tag
           ));
    end else if (resol_valid_r && vif.resol !== resol_r) begin
      fail($sformatf(
           "o_resol tag %0d kind %0d cause %0d elem %0d, expected %0d %0d %0d %0d",
           vif.resol.tag,
           vif.resol.kind,
           vif.resol.cause,
           vif.resol.elem,
           resol_r.tag,
           resol_r.kind,
           resol_r.cause,
           resol_r.elem
           ));
    end
    if (vif.mfe_valid !== mfe_valid_r) begin
      fail($sformatf("o_mfe_valid %0b, expected %0b", vif.mfe_valid, mfe_valid_r));
    end else if (mfe_valid_r && (vif.mfe_tag !== pip_pkg::pip_tag_t'(mfe_tag_r) ||
                                 vif.mfe_ent.disp !== e[idx(
            mfe_tag_r
        )].disp || vif.mfe_ent.dec !== e[idx(
            mfe_tag_r
        )].dec)) begin
      fail($sformatf("o_mfe tag %0d, expected %0d (or its entry differs)", vif.mfe_tag, mfe_tag_r));
    end
    if (vif.iss_valid !== iss_valid_r) begin
      fail($sformatf("o_iss_valid %0b, expected %0b", vif.iss_valid, iss_valid_r));
    end else if (iss_valid_r && (vif.iss_tag !== pip_pkg::pip_tag_t'(iss_tag_r) ||
                                 vif.iss_ent.disp !== e[idx(
            iss_tag_r
        )].disp || vif.iss_ent.dec !== e[idx(
            iss_tag_r
        )].dec || vif.iss_vl !== iss_vl_r || vif.iss_partial !== iss_partial_r)) begin
      fail($sformatf(
           "o_iss tag %0d vl %0d partial %0b, expected %0d %0d %0b",
           vif.iss_tag,
           vif.iss_vl,
           vif.iss_partial,
           iss_tag_r,
           iss_vl_r,
           iss_partial_r
           ));
    end
    if (vif.ib_wait !== (occ > 0 && !iss_valid_r)) begin
      fail($sformatf(
           "o_ib_wait %0b with %0d entries, issue register %0b", vif.ib_wait, occ, iss_valid_r));
    end
    if (vif.commit_bc_valid !== commit_bc_r ||
        (commit_bc_r && vif.commit_bc_tag !== pip_pkg::pip_tag_t'(commit_bc_tag_r))) begin
      fail($sformatf(
           "o_commit %0b tag %0d, expected %0b %0d",
           vif.commit_bc_valid,
           vif.commit_bc_tag,
           commit_bc_r,
           commit_bc_tag_r
           ));
    end
    if (vif.kill_valid !== kill_r ||
        (kill_r && vif.kill_tag !== pip_pkg::pip_tag_t'(kill_tag_r))) begin
      fail($sformatf(
           "o_kill %0b tag %0d, expected %0b %0d", vif.kill_valid, vif.kill_tag, kill_r, kill_tag_r
           ));
    end
    if (vif.quiesce_ack !== qack_r) begin
      fail($sformatf("o_quiesce_ack %0b, expected %0b", vif.quiesce_ack, qack_r));
    end
    if (vif.mem_idle !== mem_idle_r) begin
      fail($sformatf("o_mem_idle %0b, expected %0b", vif.mem_idle, mem_idle_r));
    end
  endfunction
endclass
