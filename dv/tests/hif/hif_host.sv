// Host of the IB bench: dispatch, commit, flush and quiesce by the rules of
// doc/host-interface.rst, and the transaction-level checks of that contract.
//
// The host keeps its own list of the instructions it dispatched (tag from o_disp_tag, in
// order), the resolution it saw for each, and whether it committed them. It commits the oldest
// uncommitted instruction after its resolution was shown (never an illegal-instruction trap);
// a memory trap is committed as partial or flushed, and after a committed trap or trim every
// younger instruction is flushed; illegal instructions are flushed. Random flushes name the
// oldest uncommitted instruction (everything), the youngest, one in between, or o_disp_tag
// (nothing but a dispatch of the same cycle), also in the cycle of a commit.
// Checks: one resolution per live instruction, in program order, with the kind, cause, tval
// and elem that the reference model's legality (non-memory and illegal memory instructions)
// or the LSU responder (legal memory instructions) gives; issue in program order of exactly
// the committed instructions, with the effective vl and partial flag of the contract.
class hif_host;

  typedef struct {
    pip_pkg::pip_tag_t tag;
    pip_pkg::pip_disp_t disp;
    bit mem_legal;  // legal memory instruction: resolved by the LSU
    bit legal;
    longint evl;
    bit resolved;
    pip_pkg::pip_resol_t res;
    bit committed;
    int commit_delay;
  } hent_t;

  virtual hif_if vif;
  hif_lsu lsu;
  sched_gen gen;
  int h;
  hent_t q[$];  // dispatched, not killed, not issued, oldest first
  int unsigned errors;
  // knobs
  int unsigned disp_pct;
  int unsigned commit_pct;
  int unsigned flush_pct;
  // statistics
  int unsigned n_disp;
  int unsigned n_resol;
  int unsigned n_commit;
  int unsigned n_flush;
  int unsigned n_flush_kind[5];
  int unsigned n_flush_with_commit;
  int unsigned n_issue;
  int unsigned n_partial;
  int unsigned n_trim;
  int unsigned n_illegal;
  int unsigned n_quiesce;
  int q_left;
  // offer of this cycle
  pip_pkg::pip_disp_t offer;
  bit offer_valid;

  function new(virtual hif_if vif_i, hif_lsu lsu_i, sched_gen gen_i, int h_i);
    vif = vif_i;
    lsu = lsu_i;
    gen = gen_i;
    h = h_i;
    disp_pct = 70;
    commit_pct = 60;
    flush_pct = 3;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 25) $display("%0t hif_host: %s", $time, what);
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function void reset();
    q.delete();
    offer_valid = 1'b0;
  endfunction

  function int find(pip_pkg::pip_tag_t t);
    foreach (q[i]) if (q[i].tag == t) return i;
    return -1;
  endfunction

  function int oldest_uncommitted();
    foreach (q[i]) if (!q[i].committed) return i;
    return -1;
  endfunction

  // A new instruction: mostly legal ones of the generator, some random OP-V words.
  function pip_pkg::pip_disp_t make();
    pip_pkg::pip_ibent_t ent;
    pip_pkg::pip_vl_t vl;
    logic partial;
    gen.make(ent, vl, partial);
    if (chance(12)) ent.disp.insn = {$urandom()} | 32'h57;
    return ent.disp;
  endfunction

  // Outputs of the cycle as the host sees them (before it acts in the same cycle).
  function void observe();
    if (!vif.rst_n) return;
    if (vif.resol_valid) begin
      int i;
      i = find(vif.resol.tag);
      n_resol++;
      if (i < 0) begin
        fail($sformatf("resolution of tag %0d, which is not in flight", vif.resol.tag));
      end else begin
        for (int j = 0; j < i; j++) begin
          if (!q[j].resolved) begin
            fail($sformatf("resolution of tag %0d before older tag %0d", vif.resol.tag, q[j].tag));
            break;
          end
        end
        if (q[i].resolved) fail($sformatf("second resolution of tag %0d", vif.resol.tag));
        q[i].resolved = 1'b1;
        q[i].res = vif.resol;
        check_resolution(q[i]);
      end
    end
  endfunction

  // The issue handshake of the cycle (at its end).
  function void observe_issue();
    if (!vif.rst_n) return;
    if (vif.iss_valid && vif.iss_ready) begin
      n_issue++;
      if (q.size() == 0 || !q[0].committed || q[0].tag != vif.iss_tag) begin
        fail($sformatf(
             "issue of tag %0d, expected the oldest committed instruction %0d",
             vif.iss_tag,
             (q.size() > 0) ? int'(q[0].tag) : -1
             ));
      end else begin
        check_issue(q[0]);
        void'(q.pop_front());
      end
    end
  endfunction

  function void check_resolution(hent_t x);
    pip_pkg::pip_resol_t exp;
    exp = '0;
    exp.tag = x.tag;
    if (x.mem_legal) begin
      if (!lsu.expected(x.tag, exp)) begin
        fail($sformatf("memory resolution of tag %0d that the LSU did not send", x.tag));
        return;
      end
    end else if (!x.legal) begin
      exp.kind  = pip_pkg::RESOL_TRAP;
      exp.cause = pip_isa_pkg::CAUSE_ILLEGAL_INSN;
      exp.tval  = 64'(x.disp.insn);
      exp.elem  = x.disp.vstart;
    end
    if (x.res !== exp) begin
      fail($sformatf(
           "tag %0d (insn %08h) resolved kind %0d cause %0d elem %0d, expected %0d %0d %0d",
           x.tag,
           x.disp.insn,
           x.res.kind,
           x.res.cause,
           x.res.elem,
           exp.kind,
           exp.cause,
           exp.elem
           ));
    end
  endfunction

  function void check_issue(hent_t x);
    longint vl;
    bit partial;
    vl = x.evl;
    partial = 1'b0;
    if (x.res.kind == pip_pkg::RESOL_TRAP) begin
      vl = longint'(x.res.elem);
      partial = 1'b1;
    end else if (x.res.kind == pip_pkg::RESOL_TRIM) begin
      vl = longint'(x.res.elem);
    end
    if (longint'(vif.iss_vl) != vl || vif.iss_partial != partial ||
        vif.iss_ent.disp !== x.disp) begin
      fail($sformatf(
           "issue of tag %0d: vl %0d partial %0b, expected %0d %0b",
           x.tag,
           vif.iss_vl,
           vif.iss_partial,
           vl,
           partial
           ));
    end
    if (partial) n_partial++;
  endfunction

  // Commit, flush and dispatch of the cycle (drives the inputs).
  function void act(bit gen_on);
    int c;
    int fk;
    bit flush;
    pip_pkg::pip_tag_t ft;
    vif.commit_valid = 1'b0;
    vif.flush_valid = 1'b0;
    vif.flush_tag = pip_pkg::pip_tag_t'($urandom());
    if (!vif.rst_n) begin
      vif.disp_valid = 1'b0;
      return;
    end
    flush = 1'b0;
    fk = -1;
    c = oldest_uncommitted();
    // commit the oldest uncommitted instruction once its resolution was shown
    if (c >= 0 && q[c].resolved && chance(commit_pct)) begin
      if (q[c].res.kind == pip_pkg::RESOL_TRAP && q[c].res.cause == pip_isa_pkg::CAUSE_ILLEGAL_INSN)
          begin
        flush = 1'b1;
        fk = 4;
        ft = q[c].tag;
        n_illegal++;
      end else if (q[c].res.kind == pip_pkg::RESOL_TRAP && chance(40)) begin
        flush = 1'b1;  // the host takes an interrupt first: the trapping access is flushed
        fk = 4;
        ft = q[c].tag;
      end else begin
        vif.commit_valid = 1'b1;
        q[c].committed   = 1'b1;
        n_commit++;
        if (q[c].res.kind != pip_pkg::RESOL_OK) begin
          // the host takes the trap or the new vl: every younger instruction goes
          if (q[c].res.kind == pip_pkg::RESOL_TRIM) n_trim++;
          flush = 1'b1;
          fk = 4;
          ft = (c + 1 < q.size()) ? q[c+1].tag : vif.disp_tag;
        end
        c++;
        if (c >= q.size()) c = -1;
      end
    end
    // random flushes among the uncommitted instructions
    if (!flush && chance(flush_pct)) begin
      fk = $urandom_range(3);
      flush = 1'b1;
      if (c < 0 || fk == 3) begin
        fk = 3;
        ft = vif.disp_tag;
      end else if (fk == 0) begin
        ft = q[c].tag;
      end else if (fk == 1) begin
        ft = q[q.size()-1].tag;
      end else begin
        ft = q[$urandom_range(q.size()-1, c)].tag;
      end
    end
    if (flush) begin
      int k;
      vif.flush_valid = 1'b1;
      vif.flush_tag   = ft;
      n_flush++;
      n_flush_kind[fk]++;
      if (vif.commit_valid) n_flush_with_commit++;
      k = find(ft);
      if (k >= 0) begin
        while (q.size() > k) void'(q.pop_back());
      end
    end
    // dispatch (a refused offer may be withdrawn or changed)
    if (!offer_valid || chance(10)) begin
      offer_valid = gen_on && q_left > 0 && chance(disp_pct);
      if (offer_valid) offer = make();
    end
    vif.disp_valid = offer_valid;
    vif.disp = offer_valid ? offer : pip_pkg::pip_disp_t'({8{$urandom()}});
    if (offer_valid && vif.disp_ready && !flush) begin
      hent_t x;
      pip_pkg::pip_dec_t d;
      d = pip_model_dpi_pkg::pip_model_decode_disp(h, offer);
      x.tag = vif.disp_tag;
      x.disp = offer;
      x.legal = d.legal;
      x.mem_legal = d.legal && d.unit == pip_pkg::UNIT_LSU;
      x.evl = longint'(d.evl);
      x.resolved = 1'b0;
      x.committed = 1'b0;
      q.push_back(x);
      n_disp++;
      q_left--;
      offer_valid = 1'b0;
    end else if (offer_valid && vif.disp_ready && flush) begin
      offer_valid = 1'b0;  // dispatched in the flush cycle: killed, offered anew
    end
  endfunction
endclass
