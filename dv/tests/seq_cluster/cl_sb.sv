// cl_sb: the scoreboard's hazard answer as the scheduler specification gives it ("Scoreboard
// entry", "Progress", "Hazard check"), for the cluster channels' bench: per executing
// instruction a write range and up to three read ranges in VRF words, from the decoded fields
// (sb_range, shared with the permute bench's perm_sb), with a write pointer moved by the
// instruction's tokens and in-order read pointers moved by its VRF grants. A micro-op's
// request is blocked while an older live instruction
// - has not written a word it reads (RAW) or writes (WAW): the word is in [wr_ptr, wr_hi];
// - has not read the word it writes (WAR): the word is in [rd_ptr, rd_hi] of one of its sources
//   (out-of-order sources from their first word until the instruction is done);
// - writes v0 while it reads v0 as a mask, or reads v0 as a mask while it writes a v0 word.
// The model answers by ranges and pointers, not by the exact words an older instruction writes,
// so it is as conservative as the scheduler's check.
// The linter's usage analysis does not follow class members used through object handles, nor
// the parts of a request struct a check ignores: its unused warnings are waived here.
/* verilator lint_off UNUSEDSIGNAL */
class cl_sb;
  localparam int EGS = int'(pip_pkg::EGS_PER_REG);

  int unsigned n_war;  // requests blocked by a WAR hazard alone

  // Ranges and flags of an instruction, loaded at issue.
  function void load(cl_insn i);
    i.rg.load(i.dec, int'(i.d.vstart), i.dec.nonseq_vs2, !i.dec.vm);
  endfunction

  // Whether an older live instruction of list (program order) blocks request q of me.
  function bit blocked(seq_insn list[$], cl_insn me, pip_pkg::pip_hz_req_t q);
    bit war = 0;
    foreach (list[k]) begin
      cl_insn e;
      if (list[k] == me) break;
      if (list[k].done) continue;
      if (!$cast(e, list[k])) continue;
      for (int r = 0; r < 3; r++) if (q.rd_valid[r] && e.rg.in_wr(int'(q.rd_word[r]))) return 1'b1;
      if (q.wr_valid) begin
        if (e.rg.in_wr(int'(q.wr_word))) return 1'b1;
        for (int s = 0; s < 3; s++) if (e.rg.in_rd(s, int'(q.wr_word))) war = 1;
        if (int'(q.wr_word) < EGS && e.rg.rv0) return 1'b1;
      end
      if (me.rg.rv0 && e.rg.wv0) return 1'b1;
    end
    if (war) n_war++;
    return war;
  endfunction

  // Progress: a granted read of word a in role r (in-order streams move their pointer; a read
  // behind the pointer leaves it).
  function void read_progress(cl_insn i, int r, int a);
    void'(i.rg.read_progress(r, a));
  endfunction

  // Progress: a written word a (outside the write range or behind the pointer: no move).
  function void write_progress(cl_insn i, int a);
    void'(i.rg.write_progress(a));
  endfunction
endclass
/* verilator lint_on UNUSEDSIGNAL */
