// host_driver: the host core's side of the host interface (doc/host-interface.rst). It
// dispatches the program in order, commits each instruction after its resolution with a
// random delay (or the item's own commit_hold), and acts as the host's trap handling does:
// - illegal-instruction trap: the entry and every younger one are flushed; the younger ones
//   are dispatched again, the illegal one is dropped;
// - memory trap at element k: committed as partial, the younger entries are flushed; a page
//   or access fault is repaired (hooks.fix_fault) and the instruction restarts with
//   vstart = k, followed by the flushed ones; a misaligned access is dropped;
// - TRIM of a fault-only-first load to vl = k: committed, the younger entries are flushed
//   and dispatched again, and they and the following instructions that used the old vl get
//   vl = k (apply_trim), as the host's vl CSR now holds k.
// It also flushes random speculative entries and re-dispatches them, raises quiesce
// requests (at random, and on purpose in the cycle of a dispatch offer, quiesce_disp),
// performs scalar memory accesses through the ordering handshake, and hands the
// program's scalar F, D and M instructions, at their place in program order and at most one
// per cycle, to the scalar arithmetic port's driver (host_sreq_driver), which does not hold
// up vector dispatch (the port is independent of the instruction buffer). A test may also ask
// for one directed flush (directed_flush): one item is never committed but flushed at a given
// distance from its dispatch or its resolution and then dropped, as a host does after a
// misprediction or when it does not take a resolved memory trap (host interface
// specification, "Commit"), with the next dispatch at a given distance after the flush.
// step() is called once per cycle right after the rising edge: it first accounts for what
// happened in the cycle that ended, then drives the next cycle.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class host_driver;
  typedef struct {
    host_item            it;
    pip_pkg::pip_tag_t   tag;
    bit                  resolved;
    pip_pkg::pip_resol_t res;
    longint unsigned     commit_at;
  } ent_t;

  virtual tb_host_if vif;
  virtual tb_clk_if cvif;
  env_cfg cfg;
  host_hooks hooks;
  host_sreq_driver sdrv;  // scalar arithmetic port

  host_item prog[$];  // not yet dispatched (front = next in program order)
  ent_t infl[$];  // dispatched, neither committed nor killed
  pip_pkg::pip_tag_t cplq[$];  // committed, not completed

  // What is driven in the current cycle
  bit d_disp;
  bit d_commit;
  bit d_flush;
  pip_pkg::pip_tag_t d_flush_tag;
  bit d_ord;
  bit d_quiesce;
  host_item restart;  // instruction restarting after a repaired fault
  bit restart_fix;
  longint unsigned fix_va;
  bit fix_store;
  pip_pkg::pip_tag_t last_tag;  // youngest dispatched, not killed
  pip_pkg::pip_tag_t last_cmt_tag;
  bit any_cmt;
  longint unsigned quiesce_until;
  bit stop_dispatch;  // set by tests (for example before a reset)
  bit drop_head;  // the flushed head is not offered again (illegal instruction, directed flush)
  // Quiesce request raised with a dispatch (cfg.quiesce_disp)
  bit q_meet_try;  // raised in the current cycle with a dispatch offer
  bit q_meet_wait;  // met an accepted dispatch: held until the acknowledge
  bit q_meet_done;  // that dispatch has completed
  pip_pkg::pip_tag_t q_meet_tag;
  longint unsigned q_meet_next;  // earliest cycle of the next one
  // Fault-only-first trim of the cycle's commit (apply_trim)
  bit trim_pending;
  pip_pkg::pip_vl_t trim_vl;
  pip_pkg::pip_vl_t trim_old_vl;
  pip_pkg::pip_vtype_t trim_vtype;

  // Counters
  int unsigned n_disp;
  int unsigned n_commit;
  int unsigned n_cpl;
  int unsigned n_illegal;
  int unsigned n_memtrap;
  int unsigned n_rflush;
  int unsigned n_killed;
  int unsigned n_ord;
  int unsigned n_quiesce;
  int unsigned n_q_meet;  // quiesce requests that met an accepted dispatch
  int unsigned n_q_miss;  // ... whose dispatch offer was not accepted
  int unsigned n_trim;  // fault-only-first loads committed after a TRIM
  int unsigned n_trim_flush;  // ... with younger entries flushed for the trimmed vl
  int unsigned n_trim_vl;  // instructions given the trimmed vl
  // Directed flush (directed_flush). Cycles are step() cycles: step(c) drives cycle c, so a
  // handshake seen in step(c) happened in cycle c - 1.
  host_item df_item;  // the item to flush (null: none asked)
  bit df_on_resol;  // distance counted from its resolution, else from its dispatch
  int unsigned df_delay;  // flush in cycle (dispatch or resolution cycle) + df_delay
  int unsigned df_gap;  // next dispatch offered in cycle (flush cycle) + df_gap
  bit df_armed;  // dispatched, flush not yet driven
  bit df_at_valid;  // df_at known
  longint unsigned df_at;  // cycle of the flush
  pip_pkg::pip_tag_t df_tag;
  bit df_flushed;  // the flush was driven; dispatch held until df_flush_cyc + df_gap
  longint unsigned df_flush_cyc;
  longint unsigned df_disp_cyc;  // dispatch cycle of the item
  bit df_resolved;  // its resolution was shown before the flush
  pip_pkg::pip_resol_t df_res;
  bit df_next_seen;  // a dispatch was accepted after the flush
  longint unsigned df_next_gap;  // its cycle minus the flush cycle

  function new(virtual tb_host_if v, virtual tb_clk_if c, env_cfg cf, host_hooks h,
               host_sreq_driver sd);
    vif   = v;
    cvif  = c;
    cfg   = cf;
    hooks = h;
    sdrv  = sd;
  endfunction

  function void load(host_seq s);
    foreach (s.items[i]) prog.push_back(s.items[i]);
  endfunction

  // Directed flush of item it (loaded, not yet dispatched): never committed; flushed in cycle
  // D + delay, D its dispatch cycle, or (on_resol, delay >= 1) the cycle that shows its
  // resolution; dropped from the program. From its dispatch on no other instruction is
  // dispatched until cycle F + gap, F the flush cycle, when the next one is offered.
  function void directed_flush(host_item it, int unsigned delay, int unsigned gap, bit on_resol);
    df_item = it;
    df_delay = delay;
    df_gap = gap;
    df_on_resol = on_resol;
    df_armed = 0;
    df_at_valid = 0;
    df_flushed = 0;
    df_resolved = 0;
    df_next_seen = 0;
  endfunction

  local function bit df_hold(longint unsigned cyc);
    return df_armed || (df_flushed && cyc < df_flush_cyc + longint'(df_gap));
  endfunction

  function bit idle();
    return prog.size() == 0 && infl.size() == 0 && cplq.size() == 0 && !d_ord;
  endfunction

  function int unsigned inflight();
    return infl.size() + cplq.size();
  endfunction

  function void drive_idle();
    vif.disp_valid <= 1'b0;
    vif.commit_valid <= 1'b0;
    vif.flush_valid <= 1'b0;
    vif.flush_tag <= '0;
    vif.ord_valid <= 1'b0;
    vif.ord_store <= 1'b0;
    vif.ord_tag <= '0;
    vif.quiesce_req <= 1'b0;
    vif.disp <= '0;
  endfunction

  // Reset: the host forgets every dispatched instruction (doc/host-interface.rst, "Reset").
  function void reset();
    infl.delete();
    cplq.delete();
    d_disp = 0;
    d_commit = 0;
    d_flush = 0;
    d_ord = 0;
    d_quiesce = 0;
    restart = null;
    restart_fix = 0;
    trim_pending = 0;
    q_meet_try = 0;
    q_meet_wait = 0;
    any_cmt = 0;
    df_item = null;
    df_armed = 0;
    df_flushed = 0;
    drive_idle();
  endfunction

  // After a TRIM (the commit and the flush of the younger entries of the cycle that ended are
  // applied): the instructions that follow the fault-only-first load in program order with
  // its snapshot's vtype and old vl read the vl CSR that the trim changed, up to the first
  // vector instruction with another vtype or vl (where the program set vl again): they get the
  // trimmed vl. Scalar items in between do not end the run.
  local function void apply_trim();
    foreach (prog[i]) begin
      if (prog[i].kind != host_item::VECTOR) continue;
      if (prog[i].disp.vtype != trim_vtype || prog[i].disp.vl != trim_old_vl) break;
      prog[i] = prog[i].copy();
      prog[i].disp.vl = trim_vl;
      n_trim_vl++;
    end
  endfunction

  local function int find(pip_pkg::pip_tag_t t);
    foreach (infl[i]) if (infl[i].tag == t) return i;
    return -1;
  endfunction

  local function pip_pkg::pip_tag_t youngest();
    if (infl.size() != 0) return infl[$].tag;
    if (cplq.size() != 0) return cplq[$];
    return last_cmt_tag;
  endfunction

  function void step(longint unsigned cyc);
    bit hs;
    pip_pkg::pip_tag_t next_tag;
    if (!cvif.rst_n) begin
      reset();
      return;
    end
    hs = d_disp && vif.disp_ready;
    next_tag = vif.disp_tag;

    // ---- what happened in the cycle that ended
    if (vif.resol_valid) begin
      int i = find(vif.resol.tag);
      if (i >= 0 && !infl[i].resolved) begin
        int unsigned dly = infl[i].it.commit_hold;
        infl[i].resolved = 1;
        infl[i].res = vif.resol;
        if (dly == 0) dly = host_rand_seq::urange(cfg.cdly_min, cfg.cdly_max);
        infl[i].commit_at = cyc + longint'(dly);
      end
      if (df_armed && vif.resol.tag == df_tag && !df_resolved) begin
        df_resolved = 1;
        df_res = vif.resol;
        if (df_on_resol) begin
          df_at = cyc - 1 + longint'(df_delay);
          df_at_valid = 1;
        end
      end
    end
    if (q_meet_try) begin
      // The quiesce request rose in the cycle that ended, together with a dispatch offer.
      q_meet_try = 0;
      if (hs && !d_flush) begin
        n_q_meet++;
        q_meet_wait = 1;
        q_meet_done = 0;
        q_meet_tag  = vif.disp_tag;
      end else begin
        n_q_miss++;
      end
    end
    if (q_meet_wait && vif.quiesce_ack) begin
      // The dispatch accepted in the request's first cycle must have completed before the
      // acknowledge (nothing in the IB or executing, host interface specification, "Quiesce").
      if (!q_meet_done) begin
        tb_log::error($sformatf(
                      {
                        "quiesce acknowledged before tag %0d, dispatched in the request's first ",
                        "cycle, completed"
                      },
                      q_meet_tag
                      ));
      end
      q_meet_wait   = 0;
      quiesce_until = cyc + 4;  // release the request a few cycles after the acknowledge
    end
    if (hs && !d_flush) begin
      ent_t e;
      e.it = prog.pop_front();
      e.tag = vif.disp_tag;
      e.resolved = 0;
      infl.push_back(e);
      last_tag = e.tag;
      n_disp++;
      next_tag = vif.disp_tag + 1'b1;
      if (df_item != null && e.it == df_item && !df_armed && !df_flushed) begin
        df_armed = 1;
        df_tag = e.tag;
        df_disp_cyc = cyc - 1;
        if (!df_on_resol) begin
          df_at = cyc - 1 + longint'(df_delay);
          df_at_valid = 1;
        end
      end else if (df_flushed && !df_next_seen) begin
        df_next_seen = 1;
        df_next_gap  = cyc - 1 - df_flush_cyc;
      end
    end else if (hs) begin
      n_killed++;  // dispatched in the flush cycle: killed, offered again
    end
    if (d_commit) begin
      ent_t e = infl.pop_front();
      cplq.push_back(e.tag);
      last_cmt_tag = e.tag;
      any_cmt = 1;
      n_commit++;
      if (restart_fix) hooks.fix_fault(fix_va, fix_store);
      restart_fix = 0;
    end
    if (d_flush) begin
      int i = find(d_flush_tag);
      if (i >= 0) begin
        for (int j = infl.size() - 1; j >= i; j--) begin
          if (j != i || !drop_head) prog.push_front(infl[j].it);
          if (q_meet_wait && infl[j].tag == q_meet_tag) q_meet_done = 1;  // killed: no completion
          n_killed++;
        end
        while (infl.size() > i) void'(infl.pop_back());
      end
      next_tag = d_flush_tag;
      last_tag = youngest();
      if (d_ord) d_ord = 0;  // withdraw: its tag may be gone; asked again
    end
    drop_head = 0;
    if (trim_pending) begin
      apply_trim();
      trim_pending = 0;
    end
    if (restart != null) begin
      prog.push_front(restart);
      restart = null;
    end
    if (vif.cpl_valid && cplq.size() != 0) begin
      if (q_meet_wait && cplq[0] == q_meet_tag) q_meet_done = 1;
      void'(cplq.pop_front());
      n_cpl++;
    end
    if (d_ord && vif.ord_ready) begin
      host_item s = prog.pop_front();
      if (s.kind == host_item::SCALAR_STORE && s.st_size != 0) begin
        hooks.scalar_store(s.st_addr, s.st_size, s.st_data);
      end
      d_ord = 0;
      n_ord++;
    end

    // ---- the next cycle
    d_disp   = 0;
    d_commit = 0;
    d_flush  = 0;
    if (infl.size() != 0 && infl[0].resolved && cyc + 1 >= infl[0].commit_at &&
        !(df_armed && infl[0].tag == df_tag)) begin
      pip_pkg::pip_resol_t r = infl[0].res;
      if (r.kind == pip_pkg::RESOL_TRAP && r.cause == pip_isa_pkg::CAUSE_ILLEGAL_INSN) begin
        d_flush = 1;
        d_flush_tag = infl[0].tag;
        drop_head = 1;
        n_illegal++;
      end else if (r.kind == pip_pkg::RESOL_TRAP) begin
        d_commit = 1;
        n_memtrap++;
        if (infl.size() > 1) begin
          d_flush = 1;
          d_flush_tag = infl[1].tag;
        end
        if (r.cause != pip_isa_pkg::CAUSE_LOAD_MISALIGNED &&
            r.cause != pip_isa_pkg::CAUSE_STORE_MISALIGNED) begin
          restart = infl[0].it.copy();
          restart.disp.vstart = r.elem;
          restart_fix = 1;
          fix_va = r.tval;
          fix_store = (r.cause == pip_isa_pkg::CAUSE_STORE_ACCESS ||
                       r.cause == pip_isa_pkg::CAUSE_STORE_PAGE_FAULT);
        end
      end else if (r.kind == pip_pkg::RESOL_TRIM) begin
        // Host rule for a fault-only-first load (host interface specification, "Resolution"):
        // the host writes the trimmed vl to its vl CSR, so the younger instructions that were
        // dispatched with the old vl are flushed and dispatched again with the trimmed one.
        d_commit = 1;
        n_trim++;
        trim_vl = r.elem;
        trim_vtype = infl[0].it.disp.vtype;
        trim_old_vl = infl[0].it.disp.vl;
        trim_pending = 1;
        if (infl.size() > 1) begin
          d_flush = 1;
          d_flush_tag = infl[1].tag;
          n_trim_flush++;
        end
      end else begin
        d_commit = 1;
      end
    end
    // The directed flush: the item is dropped, as an illegal instruction is (drop_head).
    if (df_armed && df_at_valid && cyc >= df_at && !d_flush && !d_ord) begin
      d_flush = 1;
      d_flush_tag = df_tag;
      drop_head = 1;
      df_armed = 0;
      df_flushed = 1;
      df_flush_cyc = cyc;
    end
    // Random flush of speculative entries (never while an ordering request is pending).
    if (!d_flush && !d_ord && cfg.flush_pm != 0 && ($urandom % 1000) < cfg.flush_pm) begin
      int lo = d_commit ? 1 : 0;
      int i = int'(host_rand_seq::urange(lo, infl.size()));
      d_flush = 1;
      d_flush_tag = (i < infl.size()) ? infl[i].tag : next_tag;
      n_rflush++;
    end
    // Quiesce requests; a request made to meet a dispatch is held until its acknowledge
    if (d_quiesce && cyc >= quiesce_until && !q_meet_wait && !q_meet_try) d_quiesce = 0;
    else if (!d_quiesce && cfg.quiesce_pm != 0 && ($urandom % 1000) < cfg.quiesce_pm) begin
      d_quiesce = 1;
      quiesce_until = cyc + longint'(host_rand_seq::urange(10, 150));
      n_quiesce++;
    end
    // A scalar arithmetic instruction at the head of the program goes to the scalar port's
    // queue (a few at most, as a host's issue stage would hold them).
    if (prog.size() != 0 && prog[0].kind == host_item::SCALAR_ARITH && sdrv.pending() < 4) begin
      host_item s = prog.pop_front();
      if (s.sreq_rand) sdrv.push_random();
      else sdrv.push_req(s.sreq);
    end
    // Dispatch or a scalar access at the head of the program
    if (prog.size() != 0 && prog[0].kind == host_item::SCALAR_ARITH) begin
      // waits for room in the scalar port's queue
    end else if (prog.size() != 0 && prog[0].kind != host_item::VECTOR) begin
      // A traced store changes memory: every older instruction must have executed in the
      // model (committed) first. An access without data asks at once.
      if (!d_ord && !d_flush && restart == null && (prog[0].st_size == 0 || infl.size() == 0)) begin
        if (!any_cmt && infl.size() == 0 && cplq.size() == 0) begin
          host_item s = prog.pop_front();
          if (s.st_size != 0) hooks.scalar_store(s.st_addr, s.st_size, s.st_data);
        end else begin
          d_ord = 1;
          vif.ord_store <= (prog[0].kind == host_item::SCALAR_STORE);
          vif.ord_tag   <= youngest();
        end
      end
    end else if (prog.size() != 0 && !stop_dispatch && restart == null && !trim_pending && !df_hold(
            cyc
        ) && !(d_commit && d_flush) && !(d_commit && restart_fix) &&
            inflight() < cfg.max_inflight && ($urandom % 100) >= cfg.disp_gap_pct) begin
      d_disp = !d_flush || (cfg.flush_disp_pm != 0 && ($urandom % 1000) < cfg.flush_disp_pm);
      // A quiesce request raised in the cycle of a dispatch offer (cfg.quiesce_disp times), so
      // that the request meets an accepted dispatch when the VPU is ready.
      if (d_disp && !d_flush && !d_quiesce && vif.disp_ready && n_q_meet < cfg.quiesce_disp &&
          cyc >= q_meet_next) begin
        d_quiesce = 1;
        q_meet_try = 1;
        quiesce_until = cyc + 2;
        q_meet_next = cyc + longint'(host_rand_seq::urange(20, 100));
      end
    end
    vif.disp_valid <= d_disp;
    if (d_disp) vif.disp <= prog[0].disp;
    vif.commit_valid <= d_commit;
    vif.flush_valid <= d_flush;
    vif.flush_tag <= d_flush ? d_flush_tag : '0;
    vif.ord_valid <= d_ord;
    vif.quiesce_req <= d_quiesce;
  endfunction

endclass : host_driver
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
