// perm_sb: the scoreboard as doc/units/sched.rst specifies it ("Scoreboard entry",
// "Progress", "Hazard check"), over the bench's executing instructions in program order:
// word ranges from the decoded fields (sb_range, shared with the cluster bench's cl_sb), write
// and in-order read pointers moved by the progress the bench reports (token writes, VRF grants,
// the other-unit instructions' words), out-of-order read ranges held at their first word until
// the instruction is done, and the v0 rules. blocked() answers a hazard request; the check_*
// functions are the scheduler's assertions on the progress sources (a read or write that an
// older instruction forbids).
// vmv.x.s and vfmv.f.s read element 0 whatever vl is; the scheduler specification requires
// such an operand to be marked out of order, so their vs2 range is taken as out of order
// (plusarg +dec_ranges=1 uses the decoded nonseq flag as it is).
// The linter's usage analysis does not follow class members used through object handles, nor
// the parts of a request struct a check ignores: its unused warnings are waived here.
/* verilator lint_off UNUSEDSIGNAL */
class perm_sb;
  localparam int EGS = int'(pip_pkg::EGS_PER_REG);

  perm_insn list[$];  // allocated entries, oldest first
  bit dec_ranges;

  function new();
    if (!$value$plusargs("dec_ranges=%d", dec_ranges)) dec_ranges = 1'b0;
  endfunction

  // Ranges and flags of a PERM instruction, loaded at allocation.
  function void load_perm(perm_insn i);
    bit ns2;
    ns2 = i.dec.nonseq_vs2;
    if (!dec_ranges && i.dec.op inside {pip_pkg::PERM_MV_XS, pip_pkg::PERM_FMV_FS}) ns2 = 1'b1;
    i.rg.load(i.dec, int'(i.d.vstart), ns2, i.dec.v0_rd);
  endfunction

  // An other-unit instruction: a load writes ph_words, a store reads them (role vs3).
  function void load_other(perm_insn i);
    int lo;
    int hi;
    lo = i.ph_words[0];
    hi = i.ph_words[$];
    for (int r = 0; r < 3; r++) i.rg.rd_v[r] = 1'b0;
    i.rg.wr_v   = i.kind == perm_insn::KIND_LOAD;
    i.rg.wr_lo  = lo;
    i.rg.wr_hi  = hi;
    i.rg.wr_ptr = lo;
    if (i.kind == perm_insn::KIND_STORE) begin
      i.rg.rd_v[pip_pkg::ROLE_VS3]   = 1'b1;
      i.rg.rd_ord[pip_pkg::ROLE_VS3] = 1'b1;
      i.rg.rd_lo[pip_pkg::ROLE_VS3]  = lo;
      i.rg.rd_hi[pip_pkg::ROLE_VS3]  = hi;
      i.rg.rd_ptr[pip_pkg::ROLE_VS3] = lo;
    end
    i.rg.wv0 = i.rg.wr_v && lo < EGS;
    i.rg.rv0 = 1'b0;
  endfunction

  // "Hazard check": whether an older live entry blocks a request of instruction me.
  function bit blocked(perm_insn me, bit rd_v[3], int rd_w[3], bit wr_v, int wr_w);
    foreach (list[k]) begin
      perm_insn e;
      e = list[k];
      if (e == me) return 1'b0;
      if (e.done) continue;
      for (int r = 0; r < 3; r++) if (rd_v[r] && e.rg.in_wr(rd_w[r])) return 1'b1;
      if (wr_v) begin
        if (e.rg.in_wr(wr_w)) return 1'b1;
        for (int s = 0; s < 3; s++) if (e.rg.in_rd(s, wr_w)) return 1'b1;
        if (wr_w < EGS && e.rg.rv0) return 1'b1;
      end
      if (me.rg.rv0 && e.rg.wv0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit blocked_req(perm_insn me, pip_pkg::pip_hz_req_t q);
    bit rv[3];
    int rw[3];
    for (int r = 0; r < 3; r++) begin
      rv[r] = q.rd_valid[r];
      rw[r] = int'(q.rd_word[r]);
    end
    return blocked(me, rv, rw, q.wr_valid, int'(q.wr_word));
  endfunction

  // The scheduler's assertions: a granted read (wr = 0) of a word that a live older writer
  // has not written, or while an older writer of v0 is live and this instruction reads v0; a
  // write (wr = 1) that an older writer or reader still forbids.
  function string check_access(perm_insn me, int a, bit wr);
    foreach (list[k]) begin
      perm_insn e;
      e = list[k];
      if (e == me) break;
      if (e.done) continue;
      if (e.rg.in_wr(a)) return $sformatf("older %s has not written it", e.describe());
      if (!wr && me.rg.rv0 && e.rg.wv0) return $sformatf("older %s writes v0", e.describe());
      if (wr) begin
        for (int s = 0; s < 3; s++) begin
          if (e.rg.in_rd(s, a)) return $sformatf("older %s has not read it", e.describe());
        end
        if (a < EGS && e.rg.rv0) return $sformatf("older %s reads v0", e.describe());
      end
    end
    return "";
  endfunction

  // "Progress": a granted read; returns an error text when an in-order stream goes back.
  function string read_progress(perm_insn i, int r, int a);
    return i.rg.read_progress(r, a);
  endfunction

  function string write_progress(perm_insn i, int a);
    return i.rg.write_progress(a);
  endfunction
endclass
/* verilator lint_on UNUSEDSIGNAL */
