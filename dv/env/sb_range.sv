// sb_range: the hazard ranges of one executing instruction as the scheduler specification
// gives them ("Scoreboard entry", "Progress"), in VRF words: a write range with its write
// pointer, three read ranges (roles vs2, vs1, vs3) with in-order read pointers (out-of-order
// sources span their whole group), and whether the instruction writes v0 or reads it as a
// mask. Loaded from the decoded fields (off(i): word offset of element i of an operand,
// limited to its group). The scoreboard models of the cluster channels' bench (cl_sb) and of
// the permute bench (perm_sb) keep one per instruction and answer hazard requests with it.
// The linter's usage analysis does not follow class members used through object handles: its
// unused warnings are waived here.
/* verilator lint_off UNUSEDSIGNAL */
class sb_range;
  localparam int EGS = int'(pip_pkg::EGS_PER_REG);
  localparam int LDB = $clog2(pip_pkg::DLEN_BYTES);
  localparam int LDLEN = $clog2(pip_pkg::DLEN);

  bit wr_v;
  int wr_lo;
  int wr_hi;
  int wr_ptr;
  bit rd_v[3];
  bit rd_ord[3];  // in-order role
  int rd_lo[3];
  int rd_hi[3];
  int rd_ptr[3];
  bit wv0;  // writes v0
  bit rv0;  // reads v0 as a mask

  // off(i) of "Scoreboard entry": word offset of element i, limited to the group.
  static function int off(int i, int eew, bit mask, int emul);
    int g;
    int o;
    g = group_hi(mask, emul);
    o = mask ? (i >> LDLEN) : ((i << eew) >> LDB);
    return (o < g) ? o : g;
  endfunction

  // Offset of the last word of an operand's group.
  static function int group_hi(bit mask, int emul);
    return (mask || emul <= 0) ? EGS - 1 : (EGS << emul) - 1;
  endfunction

  // Read range of role r: register group rg; an out-of-order source spans its whole group.
  function void load_rd(int r, bit valid, bit nonseq, int rg, int eew, bit mask, int emul, int vl,
                        bit body);
    rd_ord[r] = !nonseq;
    rd_lo[r]  = rg * EGS;
    if (nonseq) begin
      rd_v[r]  = valid;
      rd_hi[r] = rd_lo[r] + group_hi(mask, emul);
    end else begin
      rd_v[r]  = valid && body;
      rd_hi[r] = rd_lo[r] + off(vl - 1, eew, mask, emul);
    end
    rd_ptr[r] = rd_lo[r];
  endfunction

  // Ranges and flags of a decoded instruction at issue; ns2: vs2 is read out of order; v0_rd:
  // v0 is read as a mask.
  function void load(pip_pkg::pip_dec_t dec, int vstart, bit ns2, bit v0_rd);
    int vl;
    bit body;
    vl = int'(dec.evl);
    body = vl != 0 && vstart < vl;
    wr_v = dec.vd_wr && body;
    wr_lo = int'(dec.vd) * EGS;
    wr_hi = wr_lo + off(vl - 1, int'(dec.eew_vd), dec.vd_mask, int'(dec.emul_vd));
    wr_ptr = wr_lo;
    load_rd(int'(pip_pkg::ROLE_VS2), dec.vs2_rd, ns2, int'(dec.vs2), int'(dec.eew_vs2),
            dec.vs2_mask, int'(dec.emul_vs2), vl, body);
    load_rd(int'(pip_pkg::ROLE_VS1), dec.src1 == pip_pkg::SRC1_VREG, dec.nonseq_vs1, int'(dec.vs1),
            int'(dec.eew_vs1), dec.vs1_mask, int'(dec.emul_vs1), vl, body);
    load_rd(int'(pip_pkg::ROLE_VS3), dec.vd_rd, 1'b0, int'(dec.vd), int'(dec.eew_vd), dec.vd_mask,
            int'(dec.emul_vd), vl, body);
    wv0 = wr_v && wr_lo < EGS;
    rv0 = v0_rd && body;
  endfunction

  // Word a is still to be written.
  function bit in_wr(int a);
    return wr_v && a >= wr_ptr && a <= wr_hi;
  endfunction

  // Word a is still to be read in role s.
  function bit in_rd(int s, int a);
    int p;
    p = rd_ord[s] ? rd_ptr[s] : rd_lo[s];
    return rd_v[s] && a >= p && a <= rd_hi[s];
  endfunction

  // "Progress": a granted read; returns an error text when an in-order stream goes back.
  function string read_progress(int r, int a);
    if (rd_v[r] && rd_ord[r] && a >= rd_lo[r] && a <= rd_hi[r]) begin
      if (a + 1 < rd_ptr[r]) begin
        return
            $sformatf("in-order read of word %0d after word %0d (role %0d)", a, rd_ptr[r] - 1, r);
      end
      rd_ptr[r] = a + 1;
    end
    return "";
  endfunction

  // "Progress": a written word; returns an error text when it lies outside the write range
  // or before an earlier write.
  function string write_progress(int a);
    if (!wr_v || a < wr_lo || a > wr_hi) begin
      return $sformatf("write of word %0d outside the write range [%0d, %0d] (valid %0d)", a, wr_lo,
                       wr_hi, wr_v);
    end
    if (a + 1 < wr_ptr) return $sformatf("write of word %0d after word %0d", a, wr_ptr - 1);
    wr_ptr = a + 1;
    return "";
  endfunction
endclass : sb_range
/* verilator lint_on UNUSEDSIGNAL */
