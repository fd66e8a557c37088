// lsu_host: the host core and the instruction buffer in front of pip_lsu (doc/units/hif.rst,
// doc/host-interface.rst). It dispatches the program in order (with non-memory fillers in
// between), feeds every entry to the real pip_dec and offers decoded memory entries on i_mfe
// in order, held until taken or killed; it notifies dispatches of memory instructions on
// i_dmem and shows the next tag on i_disp_tag. It checks each memory resolution (in order)
// against the reference model when the entry is the oldest uncommitted one, then commits it:
// OK as is; a trap as partial, flushing every younger entry in the same cycle, repairing a
// page or access fault and restarting the instruction with vstart = k (a misaligned access
// is dropped); a fault-only-first trim (RESOL_TRIM, vl = k) as is, flushing and
// re-dispatching the younger entries unless the host held dispatch behind the unresolved
// load (doc/host-interface.rst, "Commit"; both host behaviours are drawn, fof_stall_pct).
// A page-table change (repair, new fault) is made at once while only span accesses are in
// flight (they keep their translations); with an element access in flight the host stops
// dispatch and waits until the LSU is idle, as it waits for o_mem_idle before sfence.vma.
// It also flushes random speculative entries (and a dispatch of the flush cycle), with
// flush_rd_pm (or aimed: flush_rd_aim) a strided load whose element reads are in flight, with
// flush_back_pct a load that it holds uncommitted until all its reads have returned (each
// once per program item), and re-dispatches them. As
// pip_hif does, commit and kill are broadcast one cycle after the host's commit and flush (a
// host commit at least one cycle after the LSU's resolution, as the IB shows it then); a
// dispatch of the flush cycle is discarded by the IB and killed by the broadcast; i_dmem_* is
// shown in the dispatch cycle.
class lsu_host;
  lsu_ctx ctx;
  lsu_ord ord;
  host_item items[$];  // the program
  int pc_idx;  // next item to dispatch
  pip_pkg::pip_tag_t next_tag;
  lsu_ent sent[$];  // sent to the decoder, in order
  lsu_ent mfe_cur;  // on the i_mfe register
  longint unsigned commit_at;  // earliest commit of the head (random delay)
  lsu_ent commit_head;
  bit stop;  // no further dispatch (reset test)
  bit fix_pending;  // a page-table change waits for the LSU to be idle
  bit flushed_rd[int];  // program items flushed once while their element reads returned
  longint unsigned rd_aim[int];  // flush_rd_aim: flush cycle of the item's strided load
  lsu_ent rd_aim_x[int];  // the instance it was drawn for (a killed one is drawn again)
  bit flushed_bk[int];  // program items flushed once after all their reads returned
  // Program items on a wrong path: held uncommitted until their reads are back, then flushed
  // and never dispatched again (a mispredicted branch of the host)
  bit wrong_path[int];
  int skip_to = -1;
  longint unsigned fix_vpn;
  // Broadcasts of the host's commit and flush of the previous cycle
  bit b_commit;
  pip_pkg::pip_tag_t b_commit_tag;
  bit b_kill;
  pip_pkg::pip_tag_t b_kill_tag;

  function new(lsu_ctx c, lsu_ord o);
    ctx = c;
    ord = o;
  endfunction

  function void reset();
    sent.delete();
    mfe_cur = null;
    next_tag = '0;
    commit_head = null;
    pc_idx = 0;
    fix_pending = 0;
    flushed_rd.delete();
    flushed_bk.delete();
    skip_to  = -1;
    b_commit = 0;
    b_kill   = 0;
    drive_idle();
  endfunction

  function void drive_idle();
    ctx.vif.dec_in_valid <= 1'b0;
    ctx.vif.dec_in_tag <= '0;
    ctx.vif.dec_in_disp <= '0;
    ctx.vif.mfe_valid <= 1'b0;
    ctx.vif.mfe_tag <= '0;
    ctx.vif.mfe_ent <= '0;
    ctx.vif.commit_valid <= 1'b0;
    ctx.vif.commit_tag <= '0;
    ctx.vif.kill_valid <= 1'b0;
    ctx.vif.kill_tag <= '0;
    ctx.vif.dmem_valid <= 1'b0;
    ctx.vif.dmem_tag <= '0;
    ctx.vif.dmem_store <= 1'b0;
    ctx.vif.disp_tag <= '0;
  endfunction

  function bit finished();
    return pc_idx >= items.size() && ctx.alive.size() == 0 && !ord.pending;
  endfunction

  function int unsigned ib_count();
    int unsigned n = 0;
    foreach (ctx.alive[i]) if (!ctx.alive[i].alloc) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sampling of the cycle that ended (ctx.cyc)
  // ---------------------------------------------------------------------------------------
  function void sample ();
    // Decoder output
    if (ctx.vif.dec_out_valid) begin
      lsu_ent x;
      if (sent.size() == 0) begin
        tb_log::error("bench: decoder record without a sent entry");
      end else begin
        x = sent.pop_front();
        if (ctx.vif.dec_out_tag != x.tag) begin
          tb_log::error($sformatf("bench: decoder tag %0d, expected %0d", ctx.vif.dec_out_tag, x.tag
                        ));
        end
        if (!x.killed) take_dec(x, ctx.vif.dec_out);
      end
    end
    // Front-end handshake
    if (ctx.vif.mfe_valid && ctx.vif.mfe_ready) begin
      if (mfe_cur == null) tb_log::error("bench: i_mfe handshake with nothing offered");
      else mfe_cur.at_lsu = 1;
      mfe_cur = null;
    end
    // Resolution
    if (ctx.vif.mres_valid) take_mres(ctx.vif.mres);
  endfunction

  local function void take_dec(lsu_ent x, pip_pkg::pip_dec_t d);
    if (x.filler) begin
      x.decoded = 1;
      x.dec = d;
      x.resolved = 1;
      x.res = '0;
      x.res_cyc = ctx.cyc;
      if (!d.legal || d.unit == pip_pkg::UNIT_LSU) begin
        tb_log::error($sformatf("bench: filler %s decoded as illegal or memory", x.name()));
      end
      return;
    end
    if (!d.legal || d.unit != pip_pkg::UNIT_LSU) begin
      // The IB never offers such an entry to the LSU, and the program cannot go on without it.
      tb_log::error($sformatf(
                    "bench: pip_dec calls %s illegal or not a memory access (%s",
                    x.name(),
                    "is its access type in the decoder's built classes, CLS_BUILT?)"
                    ));
      tb_log::finish();
    end
    x.set_dec(d, ctx.tbl);
  endfunction

  local function void take_mres(pip_pkg::pip_resol_t r);
    lsu_ent x = null;
    foreach (ctx.alive[i]) begin
      if (!ctx.alive[i].filler && ctx.alive[i].at_lsu && !ctx.alive[i].resolved) begin
        x = ctx.alive[i];
        break;
      end
    end
    if (x != null && x.tag == r.tag) begin
      if (x.indexed && !x.empty && !x.ix_known) begin
        tb_log::error($sformatf(
                      "lsu: %s resolved before an older writer of its index register %s",
                      x.name(),
                      "had written it (the check walk cannot have read the index)"
                      ));
        begin
          bit all[int unsigned];
          x.learn_index(ctx.vrf, ctx.tbl, all);
        end
      end
      x.resolved = 1;
      x.res = r;
      x.res_cyc = ctx.cyc;
      if (x.store) begin
        int unsigned vl = (r.kind == pip_pkg::RESOL_TRAP) ? int'(r.elem) : x.evl;
        x.vl_eff = vl;
        if (x.elem) x.make_elem(vl, 0);
        else if (x.vs < vl) begin
          x.make_bursts(x.s_lo, x.s_lo + int'(x.seg_bytes(vl - x.vs)) - 1, !x.misal);
        end else x.bursts.delete();
      end else if (r.kind == pip_pkg::RESOL_TRIM) begin
        x.vl_eff = int'(r.elem);
      end
      return;
    end
    // A resolution of an entry killed in this cycle may still be shown (kill cycle = the
    // cycle the LSU sees the kill).
    foreach (ctx.mems[i]) begin
      if (ctx.mems[i].killed && ctx.mems[i].tag == r.tag && ctx.mems[i].kill_cyc >= ctx.cyc) return;
    end
    tb_log::error($sformatf(
                  "lsu: resolution of tag %0d out of order or of no accepted entry %s",
                  r.tag,
                  (x == null) ? "(none pending)" : $sformatf(
                      "(oldest pending is %s)", x.name()
                  )
                  ));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Driving of the next cycle (ctx.cyc + 1)
  // ---------------------------------------------------------------------------------------
  function void drive();
    longint unsigned now = ctx.cyc + 1;
    bit do_commit = 0;
    bit do_kill = 0;
    pip_pkg::pip_tag_t ktag;
    lsu_ent head = null;
    lsu_ent dx = null;
    pip_pkg::pip_tag_t disp_tag_now = next_tag;

    // ---- commit of the oldest uncommitted entry
    foreach (ctx.alive[i]) begin
      if (!ctx.alive[i].committed) begin
        head = ctx.alive[i];
        break;
      end
    end
    if (head != null && head.resolved && !head.hold_back && now >= head.res_cyc + 1) begin
      if (commit_head != head) begin
        commit_head = head;
        commit_at   = now + longint'(host_rand_seq::urange(ctx.cfg.cdly_min, ctx.cfg.cdly_max));
      end
      if (now >= commit_at) begin
        do_commit = 1;
        commit(head);
        if (!head.filler && head.res.kind == pip_pkg::RESOL_TRAP) begin
          do_kill = 1;
          ktag = head.tag + 1'b1;
        end else if (!head.filler && head.res.kind == pip_pkg::RESOL_TRIM && !head.fof_stall &&
                     ctx.alive[ctx.alive.size()-1] != head) begin
          // Younger entries were dispatched with the untrimmed vl: flushed and dispatched
          // again (a host that held dispatch behind the load sent them with the trimmed vl).
          do_kill = 1;
          ktag = head.tag + 1'b1;
          ctx.n_trim_flush++;
        end
      end
    end

    // ---- random flush of speculative entries
    if (!do_kill && ctx.cfg.flush_pm != 0 && ($urandom % 1000) < ctx.cfg.flush_pm) begin
      lsu_ent cand[$];
      foreach (ctx.alive[i]) if (!ctx.alive[i].committed) cand.push_back(ctx.alive[i]);
      if (cand.size() != 0) begin
        do_kill = 1;
        ktag = cand[$urandom%cand.size()].tag;
      end
    end
    // ---- flush of a strided load whose element reads are returning: flush_rd_pm per mille
    // per cycle while they are, or (flush_rd_aim) at a cycle drawn when the instance's reads
    // are first seen in flight, within the first lat_min / 2 cycles after that, so while
    // they still are; each program item once
    if (!do_kill && (ctx.cfg.flush_rd_pm != 0 || ctx.cfg.flush_rd_aim)) begin
      foreach (ctx.alive[i]) begin
        lsu_ent x = ctx.alive[i];
        bit skip = x.filler || x.committed || !x.elem || x.store || x.n_addr <= x.n_resp;
        if (skip || flushed_rd.exists(x.prog_idx)) continue;
        if (ctx.cfg.flush_rd_aim) begin
          if (!rd_aim.exists(x.prog_idx) || rd_aim_x[x.prog_idx] != x) begin
            rd_aim[x.prog_idx]   = now + longint'(host_rand_seq::urange(0, ctx.cfg.lat_min / 2));
            rd_aim_x[x.prog_idx] = x;
          end
          if (now < rd_aim[x.prog_idx]) continue;
        end else if (($urandom % 1000) >= ctx.cfg.flush_rd_pm) begin
          break;
        end
        flushed_rd[x.prog_idx] = 1;
        do_kill = 1;
        ktag = x.tag;
        ctx.n_flush_rd++;
        break;
      end
    end
    // ---- flush of a load held uncommitted until all its reads have returned
    if (!do_kill) begin
      foreach (ctx.alive[i]) begin
        lsu_ent x = ctx.alive[i];
        if (x.filler || !x.hold_back || !x.decoded) continue;
        if (x.mem_pending()) continue;
        flushed_bk[x.prog_idx] = 1;
        do_kill = 1;
        ktag = x.tag;
        ctx.n_flush_back++;
        if (wrong_path.exists(x.prog_idx)) skip_to = x.prog_idx + 1;
        break;
      end
    end
    if (!do_kill && ctx.cfg.flush_disp_pm != 0 && ($urandom % 1000) < ctx.cfg.flush_disp_pm) begin
      do_kill = 1;
      ktag = next_tag;  // kills only the dispatch of this cycle
    end

    // ---- a page-table change held back until the LSU is idle
    if (fix_pending && !do_commit && lsu_quiet()) begin
      fix_pending = 0;
      apply_fix(fix_vpn);
    end

    // ---- dispatch
    dx = dispatch(now, do_kill);

    // ---- kill (after the dispatch of the same cycle, which it kills)
    if (do_kill) kill(ktag, now);
    if (skip_to >= 0) begin
      pc_idx  = skip_to;  // a wrong-path load: the host goes on after it
      skip_to = -1;
    end

    // ---- decoder feed: the oldest entry dispatched in an earlier cycle, not yet sent
    ctx.vif.dec_in_valid <= 1'b0;
    foreach (ctx.alive[i]) begin
      lsu_ent x = ctx.alive[i];
      if (!x.sent_dec && x.disp_cyc < now) begin
        x.sent_dec = 1;
        sent.push_back(x);
        ctx.vif.dec_in_valid <= 1'b1;
        ctx.vif.dec_in_tag   <= x.tag;
        ctx.vif.dec_in_disp  <= x.filler ? filler_disp() : x.it.disp;
        break;
      end
    end

    // ---- front-end offer (in order, held until taken; not offered after the flush cycle)
    if (mfe_cur != null && mfe_cur.killed && mfe_cur.kill_cyc <= now) mfe_cur = null;
    if (mfe_cur == null && !host_rand_seq::chance(ctx.cfg.ib_gap_pct)) begin
      foreach (ctx.alive[i]) begin
        lsu_ent x = ctx.alive[i];
        if (x.filler || x.at_lsu) continue;
        if (x.decoded) mfe_cur = x;
        break;
      end
    end
    ctx.vif.mfe_valid <= mfe_cur != null;
    if (mfe_cur != null) begin
      pip_pkg::pip_ibent_t e;
      e.disp = mfe_cur.it.disp;
      e.dec  = mfe_cur.dec;
      ctx.vif.mfe_tag <= mfe_cur.tag;
      ctx.vif.mfe_ent <= e;
    end

    ctx.vif.commit_valid <= b_commit;
    ctx.vif.commit_tag <= b_commit_tag;
    ctx.vif.kill_valid <= b_kill;
    ctx.vif.kill_tag <= b_kill_tag;
    b_commit = do_commit;
    b_commit_tag = do_commit ? head.tag : '0;
    b_kill = do_kill;
    b_kill_tag = do_kill ? ktag : '0;
    ctx.vif.disp_tag   <= disp_tag_now;
    ctx.vif.dmem_valid <= dx != null && !dx.filler;
    ctx.vif.dmem_tag   <= (dx != null) ? dx.tag : '0;
    ctx.vif.dmem_store <= dx != null && !dx.filler && dx.store;
  endfunction

  local function pip_pkg::pip_disp_t filler_disp();
    pip_pkg::pip_disp_t d = '0;
    d.insn = host_isa::opv(6'b000000, pip_isa_pkg::F3_OPIVV, 1, 8, 16, 24);  // vadd.vv
    d.vtype.vsew = 3'd2;
    d.vl = pip_pkg::pip_vl_t'(1);
    return d;
  endfunction

  // Dispatch of the next program item (or a filler) in cycle now.
  local function lsu_ent dispatch(longint unsigned now, bit killing);
    lsu_ent   x;
    host_item it;
    if (stop || fix_pending || ord.pending || ib_count() >= pip_cfg_pkg::IB_DEPTH) return null;
    foreach (ctx.alive[i]) if (ctx.alive[i].fof_stall && !ctx.alive[i].resolved) return null;
    if (ctx.alive.size() >= pip_cfg_pkg::IB_DEPTH + pip_cfg_pkg::SB_DEPTH) return null;
    if (host_rand_seq::chance(ctx.cfg.disp_gap_pct) && !killing) return null;
    if (pc_idx >= items.size()) return null;
    it = items[pc_idx];
    if (it.kind != host_item::VECTOR) begin
      if (ord.done) begin
        ord.done = 0;
        pc_idx++;
      end else if (!killing) begin
        // T: the youngest instruction dispatched before; killed ones do not count.
        bit any = lsu_ent::next_uid != 0;
        ord.start(it.kind == host_item::SCALAR_STORE, next_tag - 1'b1, lsu_ent::next_uid - 1, any);
      end
      return null;
    end
    x = new();
    x.tag = next_tag;
    x.disp_cyc = now;
    if (host_rand_seq::chance(ctx.cfg.p_filler)) begin
      x.filler   = 1;
      x.prog_idx = -1;
    end else begin
      x.it = it;
      x.prog_idx = pc_idx;
      x.setup();
      x.fof_stall = x.fof && host_rand_seq::chance(ctx.cfg.fof_stall_pct);
      x.hold_back = wrong_path.exists(x.prog_idx) ||
          (!x.store && ctx.cfg.flush_back_pct != 0 && !flushed_bk.exists(x.prog_idx) &&
           host_rand_seq::chance(ctx.cfg.flush_back_pct));
      pc_idx++;
      ctx.mems.push_back(x);
      ctx.n_mem_disp++;
    end
    next_tag = next_tag + 1'b1;
    ctx.alive.push_back(x);
    tb_log::debug($sformatf("dispatch %s %s", x.name(), x.filler ? "" : x.it.sprint()));
    ctx.n_disp++;
    return x;
  endfunction

  // Kill tag k and every younger uncommitted entry (pip_lsu "Tags", host-interface "Flush").
  local function void kill(pip_pkg::pip_tag_t k, longint unsigned now);
    int first = -1;
    int min_prog = -1;
    foreach (ctx.alive[i]) begin
      if (ctx.alive[i].tag == k && !ctx.alive[i].committed) begin
        first = i;
        break;
      end
    end
    ctx.n_flush++;
    tb_log::debug($sformatf("flush tag %0d (broadcast in the next cycle)", k));
    ctx.last_kill_cyc = now + 1;
    if (first >= 0) begin
      for (int i = first; i < ctx.alive.size(); i++) begin
        lsu_ent x = ctx.alive[i];
        if (x.committed) tb_log::error("bench: kill of a committed entry");
        x.killed   = 1;
        x.kill_cyc = now + 1;  // the cycle the LSU sees the kill
        ctx.n_killed++;
        if (!x.filler && !x.store && x.n_addr > x.n_resp) begin
          ctx.n_killed_rd++;
          if (x.elem) ctx.n_killed_rd_elem++;
        end
        if (!x.filler && (min_prog < 0 || x.prog_idx < min_prog)) min_prog = x.prog_idx;
      end
      while (ctx.alive.size() > first) void'(ctx.alive.pop_back());
    end
    if (min_prog >= 0 && min_prog < pc_idx) pc_idx = min_prog;
    if (ord.pending) ord.withdraw();  // the scalar access is younger: squashed with them
    next_tag = k;
  endfunction

  // Commit: compare the resolution with the model and execute the instruction in the model.
  local function void commit(lsu_ent x);
    x.committed = 1;
    ctx.n_commit++;
    tb_log::debug($sformatf(
                  "commit %s resolution kind %0d elem %0d", x.name(), x.res.kind, x.res.elem));
    if (x.filler) return;
    check_resolution(x);
    x.snapshot(ctx.mh);
    if (x.indexed) check_index(x);
    if (x.elem && !x.store) x.commit_elem_load();
    if (x.elem && x.store) x.make_elem(x.vl_eff, 1);
    x.seq = pip_model_dpi_pkg::pip_model_execute_disp(ctx.mh, x.it.disp, 1);
    x.m_trap = pip_model_dpi_pkg::pip_model_res(ctx.mh, x.seq, pip_model_dpi_pkg::RES_TRAP) != 0;
    x.m_buserr =
        pip_model_dpi_pkg::pip_model_res(ctx.mh, x.seq, pip_model_dpi_pkg::RES_BUS_ERROR) != 0;
    x.m_buserr_write = pip_model_dpi_pkg::pip_model_res(
        ctx.mh, x.seq, pip_model_dpi_pkg::RES_BUS_ERROR_WRITE) != 0;
    x.m_buserr_resp = int
        '(pip_model_dpi_pkg::pip_model_res(ctx.mh, x.seq, pip_model_dpi_pkg::RES_BUS_ERROR_RESP));
    x.m_buserr_addr =
        pip_model_dpi_pkg::pip_model_res(ctx.mh, x.seq, pip_model_dpi_pkg::RES_BUS_ERROR_ADDR);
    if (x.res.kind == pip_pkg::RESOL_TRIM) ctx.n_trim++;
    if (x.res.kind == pip_pkg::RESOL_TRAP) begin
      int unsigned cause = int'(x.res.cause);
      ctx.n_trap++;
      if (int'(x.res.elem) > x.vs) ctx.n_partial_k++;
      if (x.elem) ctx.n_elem_trap++;
      if (x.indexed) ctx.n_ix_trap++;
      if (x.fof) ctx.n_fof_trap++;
      if (cause == 4 || cause == 6) begin
        pc_idx = x.prog_idx + 1;  // misaligned: the host drops the access
      end else begin
        longint unsigned vpn = x.res.tval >> 12;
        host_item redo = x.it.copy();
        redo.disp.vstart = x.res.elem;
        items[x.prog_idx] = redo;
        pc_idx = x.prog_idx;
        if (elem_in_flight()) begin
          fix_pending = 1;
          fix_vpn = vpn;
          ctx.n_fix_held++;
        end else begin
          apply_fix(vpn);
        end
      end
    end
  endfunction

  // Whether an element access that may still translate is in flight.
  local function bit elem_in_flight();
    foreach (ctx.mems[i])
    if (ctx.mems[i].elem && !ctx.mems[i].killed && !ctx.mems[i].done) return 1;
    return 0;
  endfunction

  // No memory instruction in flight: every live one done and the LSU idle.
  local function bit lsu_quiet();
    foreach (ctx.mems[i]) if (!ctx.mems[i].killed && !ctx.mems[i].done) return 0;
    return ctx.vif.idle;
  endfunction

  // Repair of the faulting page and, with fault_pages, a new fault elsewhere, in the page
  // table and the model. Safe when called: every younger instruction is flushed, dispatch
  // waits, every older one has been executed by the model, and no access in flight translates
  // again.
  local function void apply_fix(longint unsigned vpn);
    ctx.tbl.fault_ld.delete(vpn);
    ctx.tbl.fault_st.delete(vpn);
    pip_model_dpi_pkg::pip_model_set_page_fault(
        ctx.mh, vpn << 12, pip_model_dpi_pkg::PIP_FAULT_NONE, pip_model_dpi_pkg::PIP_FAULT_NONE);
    if (ctx.cfg.fault_pages != 0) refault(vpn);
  endfunction

  local function void refault(longint unsigned fixed_vpn);
    longint unsigned vpn = (ctx.cfg.data_base >> 12) + longint'(host_rand_seq::urange(
        0, ctx.cfg.data_pages - 1
    ));
    xlate_table::fault_e f = host_rand_seq::chance(
        50
    ) ? xlate_table::FAULT_PAGE : xlate_table::FAULT_ACCESS;
    if (ctx.cfg.refault_fresh) begin
      // A page without a fault, faulting for loads, stores or both: the number of faulting
      // pages stays the same.
      for (
          int i = 0;
          i < 16 && (vpn == fixed_vpn || ctx.tbl.fault_ld.exists(
              vpn
          ) || ctx.tbl.fault_st.exists(
              vpn
          ));
          i++
      ) begin
        vpn = (ctx.cfg.data_base >> 12) +
            longint'(host_rand_seq::urange(0, ctx.cfg.data_pages - 1));
      end
      if (vpn == fixed_vpn) return;
      case ($urandom % 3)
        0: ctx.tbl.fault_ld[vpn] = f;
        1: ctx.tbl.fault_st[vpn] = f;
        default: begin
          ctx.tbl.fault_ld[vpn] = f;
          ctx.tbl.fault_st[vpn] = f;
        end
      endcase
    end else begin
      if (vpn == fixed_vpn) return;
      if (host_rand_seq::chance(50)) ctx.tbl.fault_ld[vpn] = f;
      else ctx.tbl.fault_st[vpn] = f;
    end
    pip_model_dpi_pkg::pip_model_set_page_fault(
        ctx.mh, vpn << 12, ctx.tbl.fault_ld.exists(vpn) ? int'(ctx.tbl.fault_ld[vpn]) : 0,
        ctx.tbl.fault_st.exists(vpn) ? int'(ctx.tbl.fault_st[vpn]) : 0);
  endfunction

  // The index values the bench took from its register file are those of the model's register
  // file before the instruction (every older instruction has been executed by the model).
  local function void check_index(lsu_ent x);
    for (int unsigned i = x.vs; i < x.evl; i++) begin
      int unsigned gb = i << x.ie;
      int unsigned w = x.vs2 * pip_pkg::EGS_PER_REG + gb / pip_pkg::DLEN_BYTES;
      int unsigned l = (gb % pip_pkg::DLEN_BYTES) / 8;
      logic [63:0] d = pip_model_dpi_pkg::pip_model_vreg_word(
          ctx.mh, int'(w / pip_pkg::EGS_PER_REG), int'(w % pip_pkg::EGS_PER_REG), int'(l)
      );
      d = d >> (8 * (gb % 8));
      if (x.ie < 3) d = d & ((64'd1 << (8 << x.ie)) - 1);
      if (!x.ix_known || i >= x.ixv.size() || x.ixv[i] != d) begin
        tb_log::error($sformatf(
                      "bench: %s index element %0d taken as %h, the model's register file holds %h",
                      x.name(),
                      i,
                      (x.ix_known && i < x.ixv.size()) ? x.ixv[i] : 64'd0,
                      d
                      ));
        return;
      end
    end
  endfunction

  local function void check_resolution(lsu_ent x);
    longint unsigned p;
    bit trap;
    int unsigned cause;
    longint unsigned tval;
    int unsigned elem;
    p = pip_model_dpi_pkg::pip_model_execute_disp(ctx.mh, x.it.disp, 0);
    if (p != pip_model_dpi_pkg::PIP_MODEL_PROBE) tb_log::error("bench: model probe failed");
    trap = pip_model_dpi_pkg::pip_model_res(ctx.mh, p, pip_model_dpi_pkg::RES_TRAP) != 0;
    cause = int'(pip_model_dpi_pkg::pip_model_res(ctx.mh, p, pip_model_dpi_pkg::RES_CAUSE));
    tval = pip_model_dpi_pkg::pip_model_res(ctx.mh, p, pip_model_dpi_pkg::RES_TVAL);
    elem = int'(pip_model_dpi_pkg::pip_model_res(ctx.mh, p, pip_model_dpi_pkg::RES_ELEM));
    x.checked = 1;
    if (!trap && pip_model_dpi_pkg::pip_model_res(
            ctx.mh, p, pip_model_dpi_pkg::RES_VL_TRIMMED
        ) != 0) begin
      int unsigned nvl = int'(pip_model_dpi_pkg::pip_model_res(
          ctx.mh, p, pip_model_dpi_pkg::RES_NEW_VL
      ));
      if (x.res.kind != pip_pkg::RESOL_TRIM || int'(x.res.elem) != nvl || x.res.cause != 0 ||
          x.res.tval != 0) begin
        tb_log::error($sformatf(
                      "lsu: %s resolved kind %0d cause %0d elem %0d tval %h; %s %0d",
                      x.name(),
                      x.res.kind,
                      x.res.cause,
                      x.res.elem,
                      x.res.tval,
                      "the model trims vl (TRIM, cause 0, tval 0) to",
                      nvl
                      ));
      end
    end else if (!trap) begin
      if (x.res.kind != pip_pkg::RESOL_OK || x.res.cause != 0 || x.res.tval != 0 ||
          x.res.elem != 0) begin
        tb_log::error($sformatf(
                      "lsu: %s resolved kind %0d cause %0d elem %0d tval %h; %s",
                      x.name(),
                      x.res.kind,
                      x.res.cause,
                      x.res.elem,
                      x.res.tval,
                      "the model gives OK"
                      ));
      end
    end else if (x.res.kind != pip_pkg::RESOL_TRAP || int'(x.res.cause) != cause ||
                 x.res.tval != tval || int'(x.res.elem) != elem) begin
      tb_log::error($sformatf(
                    "lsu: %s resolved kind %0d cause %0d elem %0d tval %h; %s %0d %0d %h",
                    x.name(),
                    x.res.kind,
                    x.res.cause,
                    x.res.elem,
                    x.res.tval,
                    "the model gives TRAP cause/elem/tval",
                    cause,
                    elem,
                    tval
                    ));
    end
  endfunction
endclass : lsu_host
