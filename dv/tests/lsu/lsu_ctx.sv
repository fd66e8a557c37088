// lsu_ctx: state shared by the responders of the LSU bench: configuration, virtual
// interfaces, the reference model handle, the translation table and the AXI slave agent, the
// register-file contents the bench's VRF model holds, and every dispatched instruction that
// is still of interest (in dispatch order), with lookups by scoreboard id and PC.
class lsu_ctx;
  localparam int unsigned EGS = pip_pkg::EGS_PER_REG;
  localparam int unsigned NL = pip_pkg::NLANES;

  lsu_cfg cfg;
  virtual lsu_if vif;
  virtual tb_clk_if cvif;
  virtual tb_axi_if avif;
  int mh;  // reference model
  xlate_table tbl;
  axi_slave axi;
  axi_mem mem;
  longint unsigned cyc;

  // Instructions: alive = dispatched, not killed, not retired (dispatch order)
  lsu_ent alive[$];
  // Memory instructions kept for the AXI and ordering checks until their last response
  lsu_ent mems[$];
  lsu_ent by_sb[pip_pkg::SB_DEPTH];

  // Bench VRF contents (the register file behind the read ports and the writeback)
  logic [63:0] vrf[pip_pkg::VRF_WORDS][NL];

  longint unsigned last_kill_cyc;
  // Element accesses that completed (coalescing checks of lsu_idx_test)
  lsu_ent fin_elem[$];

  // Statistics
  int unsigned n_disp;
  int unsigned n_mem_disp;
  int unsigned n_commit;
  int unsigned n_trap;
  int unsigned n_partial_k;  // traps at k > vstart
  int unsigned n_flush;
  int unsigned n_killed;
  int unsigned n_killed_rd;  // killed loads with reads outstanding at the kill
  int unsigned n_killed_rd_elem;  // of them, strided loads
  int unsigned n_retired;
  int unsigned n_tokens;
  int unsigned n_buserr;
  int unsigned n_ord;
  int unsigned n_ar;
  int unsigned n_aw;
  // Element and fault-only-first accesses
  int unsigned n_nar;  // narrow (element) reads
  int unsigned n_naw;  // narrow (element) writes
  int unsigned n_grp_idle;  // of them, group bursts of dense stores without an active element
  int unsigned n_nar_dev;  // element reads of device pages
  int unsigned n_nw_checked;  // element W beats checked (WSTRB and data)
  int unsigned n_elem_trap;  // traps of strided accesses
  int unsigned n_fof_trap;  // fault-only-first loads that trapped (element 0)
  int unsigned n_trim;  // fault-only-first trims
  int unsigned n_trim_flush;  // trims that flushed younger entries
  int unsigned n_fix_held;  // page-table changes held until the LSU was idle
  int unsigned n_flush_rd;  // flushes aimed at strided loads with element reads in flight
  int unsigned n_flush_back;  // flushes aimed at loads whose reads had all returned
  // Indexed accesses
  int unsigned n_ix_learned;  // index values taken from the register file
  int unsigned n_ix_late;  // of them, after an older writer of the index was in flight
  int unsigned n_ix_nar;  // element reads of indexed loads
  int unsigned n_ix_naw;  // element writes of indexed stores
  int unsigned n_ix_trap;  // traps of indexed accesses
  int unsigned n_ix_rd;  // index reads granted to a live owner
  int unsigned n_ix_dup;  // element writes to an address an older element of the store wrote

  function new(lsu_cfg c, virtual lsu_if v, virtual tb_clk_if cv, virtual tb_axi_if av);
    cfg  = c;
    vif  = v;
    cvif = cv;
    avif = av;
  endfunction

  function void clear_vrf();
    foreach (vrf[w, l]) vrf[w][l] = '0;
  endfunction

  function logic [pip_pkg::VLEN-1:0] v0();
    logic [pip_pkg::VLEN-1:0] r;
    for (int unsigned g = 0; g < EGS; g++) begin
      for (int unsigned l = 0; l < NL; l++) r[(g*NL+l)*64+:64] = vrf[g][l];
    end
    return r;
  endfunction

  // Older live instructions than x (dispatch order), alive or done but not retired.
  function bit older(lsu_ent a, lsu_ent b);
    return a.uid < b.uid;
  endfunction

  function lsu_ent find_pc(longint unsigned pc);
    foreach (alive[i]) begin
      if (!alive[i].filler && alive[i].committed && alive[i].it.disp.pc == pc) return alive[i];
    end
    return null;
  endfunction

  function void drop_mem(lsu_ent x);
    foreach (mems[i]) begin
      if (mems[i] == x) begin
        mems.delete(i);
        return;
      end
    end
  endfunction

  // Whether every older live instruction than alive[i] that may write word w has written it
  // (an issued load whose token of w is out, or a finished one).
  function bit word_final(int i, int unsigned w);
    for (int k = 0; k < i; k++) begin
      lsu_ent o = alive[k];
      if (o.done || !o.may_write(w, w)) continue;
      if (o.issued && (!o.wr_valid || !o.pending_word(w, o.wr_k))) continue;
      return 0;
    end
    return 1;
  endfunction

  // Removes memory instructions that can no longer take part in any check.
  function void prune_mems();
    for (int i = mems.size() - 1; i >= 0; i--) begin
      lsu_ent x = mems[i];
      if ((x.retired || x.killed) && x.n_resp >= x.n_addr &&
          (x.killed || !x.mem_pending()) && cyc > x.done_cyc + 8 &&
          cyc > x.kill_cyc + 8) begin
        mems.delete(i);
      end
    end
  endfunction
endclass : lsu_ctx
