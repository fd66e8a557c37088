// perm_sb: the scoreboard as doc/units/sched.rst specifies it ("Scoreboard entry",
// "Progress", "Hazard check"), over the bench's executing instructions in program order:
// word ranges from the decoded fields, write and in-order read pointers moved by the
// progress the bench reports (token writes, VRF grants, the other-unit instructions' words),
// out-of-order read ranges held at their first word until the instruction is done, and the
// v0 rules. blocked() answers a hazard request; the check_* functions are the scheduler's
// assertions on the progress sources (a read or write that an older instruction forbids).
// vmv.x.s and vfmv.f.s read element 0 whatever vl is; the scheduler specification requires
// such an operand to be marked out of order, so their vs2 range is taken as out of order
// (plusarg +dec_ranges=1 uses the decoded nonseq flag as it is).
// The linter's usage analysis does not follow class members used through object handles, nor
// the parts of a request struct a check ignores: its unused warnings are waived here.
/* verilator lint_off UNUSEDSIGNAL */
class perm_sb;
  localparam int EGS = int'(pip_pkg::EGS_PER_REG);
  localparam int LDB = $clog2(pip_pkg::DLEN_BYTES);
  localparam int LDLEN = $clog2(pip_pkg::DLEN);

  perm_insn list[$];  // allocated entries, oldest first
  bit dec_ranges;

  function new();
    if (!$value$plusargs("dec_ranges=%d", dec_ranges)) dec_ranges = 1'b0;
  endfunction

  // off(i) of "Scoreboard entry": word offset of element i, limited to the group.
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

  // Ranges and flags of a PERM instruction, loaded at allocation.
  function void load_perm(perm_insn i);
    int vl;
    bit body;
    bit ns2;
    vl = int'(i.dec.evl);
    body = vl != 0 && int'(i.d.vstart) < vl;
    i.wr_v = i.dec.vd_wr && body;
    i.wr_lo = int'(i.dec.vd) * EGS;
    i.wr_hi = i.wr_lo + off(vl - 1, int'(i.dec.eew_vd), i.dec.vd_mask, int'(i.dec.emul_vd));
    i.wr_ptr = i.wr_lo;
    ns2 = i.dec.nonseq_vs2;
    if (!dec_ranges && i.dec.op inside {pip_pkg::PERM_MV_XS, pip_pkg::PERM_FMV_FS}) ns2 = 1'b1;
    load_rd(i, int'(pip_pkg::ROLE_VS2), i.dec.vs2_rd, ns2, int'(i.dec.vs2), int'(i.dec.eew_vs2),
            i.dec.vs2_mask, int'(i.dec.emul_vs2), vl, body);
    load_rd(i, int'(pip_pkg::ROLE_VS1), i.dec.src1 == pip_pkg::SRC1_VREG, i.dec.nonseq_vs1,
            int'(i.dec.vs1), int'(i.dec.eew_vs1), i.dec.vs1_mask, int'(i.dec.emul_vs1), vl, body);
    load_rd(i, int'(pip_pkg::ROLE_VS3), i.dec.vd_rd, 1'b0, int'(i.dec.vd), int'(i.dec.eew_vd),
            i.dec.vd_mask, int'(i.dec.emul_vd), vl, body);
    i.wv0 = i.wr_v && i.wr_lo < EGS;
    i.rv0 = i.dec.v0_rd && body;
  endfunction

  local function void load_rd(perm_insn i, int r, bit valid, bit nonseq, int rg, int eew, bit mask,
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

  // An other-unit instruction: a load writes ph_words, a store reads them (role vs3).
  function void load_other(perm_insn i);
    int lo;
    int hi;
    lo = i.ph_words[0];
    hi = i.ph_words[$];
    for (int r = 0; r < 3; r++) i.rd_v[r] = 1'b0;
    i.wr_v   = i.kind == perm_insn::KIND_LOAD;
    i.wr_lo  = lo;
    i.wr_hi  = hi;
    i.wr_ptr = lo;
    if (i.kind == perm_insn::KIND_STORE) begin
      i.rd_v[pip_pkg::ROLE_VS3]   = 1'b1;
      i.rd_ord[pip_pkg::ROLE_VS3] = 1'b1;
      i.rd_lo[pip_pkg::ROLE_VS3]  = lo;
      i.rd_hi[pip_pkg::ROLE_VS3]  = hi;
      i.rd_ptr[pip_pkg::ROLE_VS3] = lo;
    end
    i.wv0 = i.wr_v && lo < EGS;
    i.rv0 = 1'b0;
  endfunction

  local function bit in_wr(perm_insn e, int a);
    return e.wr_v && a >= e.wr_ptr && a <= e.wr_hi;
  endfunction

  local function bit in_rd(perm_insn e, int s, int a);
    int p;
    p = e.rd_ord[s] ? e.rd_ptr[s] : e.rd_lo[s];
    return e.rd_v[s] && a >= p && a <= e.rd_hi[s];
  endfunction

  // "Hazard check": whether an older live entry blocks a request of instruction me.
  function bit blocked(perm_insn me, bit rd_v[3], int rd_w[3], bit wr_v, int wr_w);
    foreach (list[k]) begin
      perm_insn e;
      e = list[k];
      if (e == me) return 1'b0;
      if (e.done) continue;
      for (int r = 0; r < 3; r++) if (rd_v[r] && in_wr(e, rd_w[r])) return 1'b1;
      if (wr_v) begin
        if (in_wr(e, wr_w)) return 1'b1;
        for (int s = 0; s < 3; s++) if (in_rd(e, s, wr_w)) return 1'b1;
        if (wr_w < EGS && e.rv0) return 1'b1;
      end
      if (me.rv0 && e.wv0) return 1'b1;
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
      if (in_wr(e, a)) return $sformatf("older %s has not written it", e.describe());
      if (!wr && me.rv0 && e.wv0) return $sformatf("older %s writes v0", e.describe());
      if (wr) begin
        for (int s = 0; s < 3; s++) begin
          if (in_rd(e, s, a)) return $sformatf("older %s has not read it", e.describe());
        end
        if (a < EGS && e.rv0) return $sformatf("older %s reads v0", e.describe());
      end
    end
    return "";
  endfunction

  // "Progress": a granted read; returns an error text when an in-order stream goes back.
  function string read_progress(perm_insn i, int r, int a);
    if (i.rd_v[r] && i.rd_ord[r] && a >= i.rd_lo[r] && a <= i.rd_hi[r]) begin
      if (a + 1 < i.rd_ptr[r]) begin
        return
            $sformatf("in-order read of word %0d after word %0d (role %0d)", a, i.rd_ptr[r] - 1, r);
      end
      i.rd_ptr[r] = a + 1;
    end
    return "";
  endfunction

  function string write_progress(perm_insn i, int a);
    if (!i.wr_v || a < i.wr_lo || a > i.wr_hi) begin
      return $sformatf(
          "write of word %0d outside the write range [%0d, %0d] (valid %0d)",
          a,
          i.wr_lo,
          i.wr_hi,
          i.wr_v
      );
    end
    if (a + 1 < i.wr_ptr) return $sformatf("write of word %0d after word %0d", a, i.wr_ptr - 1);
    i.wr_ptr = a + 1;
    return "";
  endfunction
endclass
/* verilator lint_on UNUSEDSIGNAL */
