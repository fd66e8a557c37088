// cl_sb: the scoreboard's hazard answer as the scheduler specification gives it ("Scoreboard
// entry", "Progress", "Hazard check"), for the cluster channels' bench: per executing
// instruction a write range and up to three read ranges in VRF words, from the decoded fields
// (off(i): word offset of element i of an operand, limited to its group), with a write pointer
// moved by the instruction's tokens and in-order read pointers moved by its VRF grants. A
// micro-op's request is blocked while an older live instruction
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
  localparam int LDB = $clog2(pip_pkg::DLEN_BYTES);
  localparam int LDLEN = $clog2(pip_pkg::DLEN);

  int unsigned n_war;  // requests blocked by a WAR hazard alone

  local function int off(int i, int eew, bit mask, int emul);
    int g;
    int o;
    g = (mask || emul <= 0) ? EGS - 1 : (EGS << emul) - 1;
    o = mask ? (i >> LDLEN) : ((i << eew) >> LDB);
    return (o < g) ? o : g;
  endfunction

  local function int group_hi(bit mask, int emul);
    return (mask || emul <= 0) ? EGS - 1 : (EGS << emul) - 1;
  endfunction

  local function void load_rd(cl_insn i, int r, bit valid, bit nonseq, int rg, int eew, bit mask,
                              int emul, int vl, bit body);
    i.rd_ord[r] = !nonseq;
    i.rd_lo[r]  = rg * EGS;
    if (nonseq) begin
      i.rd_v[r]  = valid;
      i.rd_hi[r] = i.rd_lo[r] + group_hi(mask, emul);
    end else begin
      i.rd_v[r]  = valid && body;
      i.rd_hi[r] = i.rd_lo[r] + off(vl - 1, eew, mask, emul);
    end
    i.rd_ptr[r] = i.rd_lo[r];
  endfunction

  // Ranges and flags of an instruction, loaded at issue.
  function void load(cl_insn i);
    int vl;
    bit body;
    vl = int'(i.dec.evl);
    body = vl != 0 && int'(i.d.vstart) < vl;
    i.wr_v = i.dec.vd_wr && body;
    i.wr_lo = int'(i.dec.vd) * EGS;
    i.wr_hi = i.wr_lo + off(vl - 1, int'(i.dec.eew_vd), i.dec.vd_mask, int'(i.dec.emul_vd));
    i.wr_ptr = i.wr_lo;
    load_rd(i, int'(pip_pkg::ROLE_VS2), i.dec.vs2_rd, i.dec.nonseq_vs2, int'(i.dec.vs2),
            int'(i.dec.eew_vs2), i.dec.vs2_mask, int'(i.dec.emul_vs2), vl, body);
    load_rd(i, int'(pip_pkg::ROLE_VS1), i.dec.src1 == pip_pkg::SRC1_VREG, i.dec.nonseq_vs1,
            int'(i.dec.vs1), int'(i.dec.eew_vs1), i.dec.vs1_mask, int'(i.dec.emul_vs1), vl, body);
    load_rd(i, int'(pip_pkg::ROLE_VS3), i.dec.vd_rd, 1'b0, int'(i.dec.vd), int'(i.dec.eew_vd),
            i.dec.vd_mask, int'(i.dec.emul_vd), vl, body);
    i.wv0 = i.wr_v && i.wr_lo < EGS;
    i.rv0 = !i.dec.vm && body;
  endfunction

  local function bit in_wr(cl_insn e, int a);
    return e.wr_v && a >= e.wr_ptr && a <= e.wr_hi;
  endfunction

  local function bit in_rd(cl_insn e, int s, int a);
    int p;
    p = e.rd_ord[s] ? e.rd_ptr[s] : e.rd_lo[s];
    return e.rd_v[s] && a >= p && a <= e.rd_hi[s];
  endfunction

  // Whether an older live instruction of list (program order) blocks request q of me.
  function bit blocked(seq_insn list[$], cl_insn me, pip_pkg::pip_hz_req_t q);
    bit war = 0;
    foreach (list[k]) begin
      cl_insn e;
      if (list[k] == me) break;
      if (list[k].done) continue;
      if (!$cast(e, list[k])) continue;
      for (int r = 0; r < 3; r++) if (q.rd_valid[r] && in_wr(e, int'(q.rd_word[r]))) return 1'b1;
      if (q.wr_valid) begin
        if (in_wr(e, int'(q.wr_word))) return 1'b1;
        for (int s = 0; s < 3; s++) if (in_rd(e, s, int'(q.wr_word))) war = 1;
        if (int'(q.wr_word) < EGS && e.rv0) return 1'b1;
      end
      if (me.rv0 && e.wv0) return 1'b1;
    end
    if (war) n_war++;
    return war;
  endfunction

  // Progress: a granted read of word a in role r (in-order streams move their pointer).
  function void read_progress(cl_insn i, int r, int a);
    if (i.rd_v[r] && i.rd_ord[r] && a >= i.rd_lo[r] && a <= i.rd_hi[r] && a + 1 > i.rd_ptr[r])
      i.rd_ptr[r] = a + 1;
  endfunction

  // Progress: a written word a.
  function void write_progress(cl_insn i, int a);
    if (i.wr_v && a >= i.wr_lo && a <= i.wr_hi && a + 1 > i.wr_ptr) i.wr_ptr = a + 1;
  endfunction
endclass
/* verilator lint_on UNUSEDSIGNAL */
