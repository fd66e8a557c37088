// perm_plan: the step list of a PERM instruction, written from doc/units/perm.rst
// ("Instruction acceptance and descriptor", "Steps", "Hazards", "Merge and tail") without
// looking at the RTL. For every step it gives the VRF read (role, word), the destination word
// of its hazard check and whether it emits. Where the specification names the checked word
// only as "the destination EG (or mask word) of the step's iteration", the iteration of a
// PRIME is j_lo and that of a MASKW is the j or k of the SRC or IOTA step it precedes.
// vcompress needs the packed count P (the selected vs1 bits below vl), which the plan counts
// from the model's register state before the instruction (perm_insn.pre).
class perm_plan;
  localparam int DB = int'(pip_pkg::DLEN_BYTES);
  localparam int LDB = $clog2(pip_pkg::DLEN_BYTES);
  localparam int LDLEN = $clog2(pip_pkg::DLEN);
  localparam int EGS = int'(pip_pkg::EGS_PER_REG);
  localparam int VLEN = int'(pip_cfg_pkg::VLEN);
  localparam int R_VS2 = int'(pip_pkg::ROLE_VS2);
  localparam int R_VS1 = int'(pip_pkg::ROLE_VS1);
  localparam int R_VS3 = int'(pip_pkg::ROLE_VS3);

  // Descriptor fields of the last instruction built (doc/units/perm.rst, "Instruction
  // acceptance and descriptor"); read by perm_test for the latency checks.
  /* verilator lint_off UNUSEDSIGNAL */
  pip_pkg::pip_perm_op_e op;
  int sew;
  int eew;
  int vl;
  int vstart;
  int vlmax;
  int nsrc;
  int j_lo;
  int j_hi;
  int k_hi;
  bit mask_en;
  bit empty;
  int n_old;
  int n_emit;
  /* verilator lint_on UNUSEDSIGNAL */

  perm_insn cur;
  int vd_b;
  int vs1_b;
  int vs2_b;

  static function bit is_slide(pip_pkg::pip_perm_op_e o);
    return o inside {pip_pkg::PERM_SLIDEUP, pip_pkg::PERM_SLIDEDOWN, pip_pkg::PERM_SLIDE1UP,
                     pip_pkg::PERM_SLIDE1DOWN, pip_pkg::PERM_FSLIDE1UP,
                     pip_pkg::PERM_FSLIDE1DOWN};
  endfunction

  static function bit is_red(pip_pkg::pip_perm_op_e o);
    return o >= pip_pkg::PERM_REDSUM && o <= pip_pkg::PERM_FWREDOSUM;
  endfunction

  static function bit is_fp_red(pip_pkg::pip_perm_op_e o);
    return o >= pip_pkg::PERM_FREDUSUM && o <= pip_pkg::PERM_FWREDOSUM;
  endfunction

  static function bit is_wide_red(pip_pkg::pip_perm_op_e o);
    return o inside {pip_pkg::PERM_WREDSUMU, pip_pkg::PERM_WREDSUM, pip_pkg::PERM_FWREDUSUM,
                     pip_pkg::PERM_FWREDOSUM};
  endfunction

  function int eg_of(int x);
    return (x << sew) >> LDB;
  endfunction

  function int epe(int u);
    return DB >> u;
  endfunction

  // Token latency Lc of a step's path (doc/units/perm.rst, "Launched steps, VRF reads and
  // ordering").
  function int path_lc(int kind);
    if (kind inside {perm_step::K_FIN, perm_step::K_MV, perm_step::K_CMPL})
      return perm_timing::LC_FIN;
    if (is_slide(op) || op == pip_pkg::PERM_COMPRESS) return perm_timing::LC_SLIDE;
    if (op inside {pip_pkg::PERM_RGATHER, pip_pkg::PERM_RGATHEREI16}) return perm_timing::LC_GATHER;
    if (op inside {pip_pkg::PERM_CPOP, pip_pkg::PERM_FIRST}) return perm_timing::LC_CPOP;
    if (op == pip_pkg::PERM_IOTA) return perm_timing::LC_IOTA;
    return perm_timing::LC_MSBF;
  endfunction

  function void add(int kind, int iter, bit rd, int role, int rd_word, bit wr, int wr_word,
                    bit emit, bit maybe, bit last);
    perm_step s;
    s = new();
    s.kind = kind;
    s.iter = iter;
    s.rd = rd;
    s.role = role;
    s.rd_word = rd_word;
    s.chk = kind != perm_step::K_CMPL;
    s.wr = wr;
    s.wr_word = wr_word;
    s.emit = emit;
    s.maybe = maybe;
    s.tok = emit;
    s.last = last;
    s.lc = path_lc(kind);
    if (kind == perm_step::K_OLD) n_old++;
    if (emit || maybe) n_emit++;
    if (s.chk) cur.chk_idx.push_back(cur.steps.size());
    if (rd) cur.rd_idx.push_back(cur.steps.size());
    cur.steps.push_back(s);
  endfunction

  // An OLD step: the old destination word of iteration j (role vs3), checked as written.
  function void add_old(int j);
    add(perm_step::K_OLD, j, 1'b1, R_VS3, vd_b + j, 1'b1, vd_b + j, 1'b0, 1'b0, 1'b0);
  endfunction

  // need_old(j) of "Merge and tail" (element layouts), with offc for vslideup.
  function bit need_old(int j, longint unsigned offc);
    int e;
    e = epe(eew);
    if (mask_en && !cur.d.vtype.vma) return 1'b1;
    if (j == j_lo && vstart % e != 0) return 1'b1;
    if (j == j_hi && vl % e != 0 && !cur.d.vtype.vta) return 1'b1;
    if (op == pip_pkg::PERM_SLIDEUP && longint'(j) * longint'(e) < longint'(offc)) return 1'b1;
    return 1'b0;
  endfunction

  function void slides();
    longint unsigned off;
    longint unsigned offc;
    longint unsigned o_bytes;
    int q;
    int r;
    int delta;
    bit src_ok;
    int src_hi;
    int c;
    if (op inside {pip_pkg::PERM_SLIDEUP, pip_pkg::PERM_SLIDEDOWN}) begin
      off = (cur.dec.src1 == pip_pkg::SRC1_IMM) ? 64'(cur.dec.vs1) : cur.d.opa;
    end else begin
      off = 1;
    end
    offc = (off > 64'(VLEN)) ? 64'(VLEN) : off;
    o_bytes = offc << sew;
    q = int'(o_bytes >> LDB);
    r = int'(o_bytes % 64'(DB));
    src_ok = 1'b0;
    src_hi = 0;
    case (op)
      pip_pkg::PERM_SLIDEUP: begin
        delta = -q;
        if (offc < 64'(vl)) begin
          src_ok = 1'b1;
          src_hi = eg_of(vl - 1 - int'(offc));
        end
      end
      pip_pkg::PERM_SLIDEDOWN: begin
        delta = q + ((r != 0) ? 1 : 0);
        if (offc < 64'(vlmax)) begin
          src_ok = 1'b1;
          src_hi = eg_of((vl - 1 + int'(offc) < vlmax - 1) ? vl - 1 + int'(offc) : vlmax - 1);
        end
      end
      default: begin
        // vslide1up reads elements up to vl - 2, vslide1down up to vl - 1
        bit up;
        up = op inside {pip_pkg::PERM_SLIDE1UP, pip_pkg::PERM_FSLIDE1UP};
        delta = up ? 0 : 1;
        src_ok = vl >= 2;
        src_hi = eg_of(vl - 1 - int'(up));
      end
    endcase
    c = j_lo + delta - 1;
    if (src_ok && c >= 0 && c <= src_hi) begin
      add(perm_step::K_PRIME, j_lo, 1'b1, R_VS2, vs2_b + c, 1'b1, vd_b + j_lo, 1'b0, 1'b0, 1'b0);
    end
    for (int j = j_lo; j <= j_hi; j++) begin
      if (need_old(j, offc)) begin
        add_old(j);
      end
      c = j + delta;
      add(perm_step::K_SRC, j, src_ok && c >= 0 && c <= src_hi, R_VS2, vs2_b + c, 1'b1, vd_b + j,
          1'b1, 1'b0, j == j_hi);
    end
  endfunction

  function void gathers();
    int iew;
    int rho;
    int idx_hi;
    longint unsigned index;
    bit s_valid;
    int s_seg;
    iew = (op == pip_pkg::PERM_RGATHEREI16) ? 1 : sew;
    rho = iew - sew;
    idx_hi = ((vl - 1) << iew) >> LDB;
    index = (cur.dec.src1 == pip_pkg::SRC1_IMM) ? 64'(cur.dec.vs1) : cur.d.opa;
    s_valid = index < 64'(vlmax);
    s_seg = s_valid ? int'(index >> $clog2(epe(sew))) : 0;
    for (int j = j_lo; j <= j_hi; j++) begin
      if (need_old(j, 0)) begin
        add_old(j);
      end
      if (cur.dec.src1 != pip_pkg::SRC1_VREG) begin
        add(perm_step::K_IDX, j, 1'b0, R_VS1, 0, 1'b1, vd_b + j, !s_valid, 1'b0,
            !s_valid && j == j_hi);
        if (s_valid) begin
          add(perm_step::K_SRC, s_seg, 1'b1, R_VS2, vs2_b + s_seg, 1'b1, vd_b + j, 1'b1, 1'b0,
              j == j_hi);
        end
      end else begin
        if (rho >= 0) begin
          for (int h = 0; h < (1 << rho); h++) begin
            int g;
            g = (j << rho) + h;
            add(perm_step::K_IDX, j, g <= idx_hi, R_VS1, vs1_b + g, 1'b1, vd_b + j, 1'b0, 1'b0,
                1'b0);
          end
        end else begin
          int g;
          bit rd;
          g  = j >> (-rho);
          rd = (j == j_lo || j % (1 << (-rho)) == 0) && g <= idx_hi;
          add(perm_step::K_IDX, j, rd, R_VS1, vs1_b + g, 1'b1, vd_b + j, 1'b0, 1'b0, 1'b0);
        end
        for (int c = 0; c < nsrc; c++) begin
          add(perm_step::K_SRC, c, 1'b1, R_VS2, vs2_b + c, 1'b1, vd_b + j, c == nsrc - 1, 1'b0,
              c == nsrc - 1 && j == j_hi);
        end
      end
    end
  endfunction

  // Bit x of the vs1 mask as the model holds it before the instruction.
  function bit vs1_bit(int x);
    return cur.pre[vs1_b+x/int'(pip_pkg::DLEN)][(x%int'(pip_pkg::DLEN))/64][x%64];
  endfunction

  // vcompress ("Steps"): the source pass (MASKW where a mask word starts, SRC k, which emits
  // destination EG cnt / EPE when the packed elements reach its end: "vcompress"), then,
  // from D = P >> log2(EPE) with P the packed count, OLD/TAIL w = D .. j_hi, or one CMPL when
  // the pass completed every destination EG.
  function void compress();
    int per_mw;
    int e;
    int cnt;
    per_mw = 1 << (3 + sew);  // source EGs per mask word
    e = epe(sew);
    cnt = 0;
    for (int k = 0; k <= j_hi; k++) begin
      int c;
      if (k % per_mw == 0) begin
        add(perm_step::K_MASKW, k, 1'b1, R_VS1, vs1_b + k / per_mw, 1'b1, vd_b + k, 1'b0, 1'b0,
            1'b0);
        cur.mw_last = cur.steps.size() - 1;
      end
      c = 0;
      for (int x = k * e; x < (k + 1) * e && x < vl; x++) c += int'(vs1_bit(x));
      add(perm_step::K_SRC, k, 1'b1, R_VS2, vs2_b + k, 1'b1, vd_b + k, 1'b0, 1'b1, 1'b0);
      cur.steps[$].tok = cnt % e + c >= e;
      cur.src_last = cur.steps.size() - 1;
      cnt += c;
    end
    cur.n_packed = cnt;
    cur.tail_idx = cur.steps.size();
    if (cnt / e <= j_hi) begin
      for (int w = cnt / e; w <= j_hi; w++) begin
        add(perm_step::K_TAIL, w, !cur.d.vtype.vta, R_VS3, vd_b + w, 1'b1, vd_b + w, 1'b1, 1'b0,
            w == j_hi);
      end
    end else begin
      add(perm_step::K_CMPL, 0, 1'b0, R_VS2, 0, 1'b0, 0, 1'b1, 1'b0, 1'b1);
    end
  endfunction

  function void reductions();
    add(perm_step::K_VS1, 0, 1'b1, R_VS1, vs1_b, 1'b1, vd_b, 1'b0, 1'b0, 1'b0);
    for (int c = 0; c <= eg_of(vl - 1); c++) begin
      add(perm_step::K_SRC, c, 1'b1, R_VS2, vs2_b + c, 1'b1, vd_b, 1'b0, 1'b0, 1'b0);
      cur.src_last = cur.steps.size() - 1;
    end
    add(perm_step::K_FIN, 0, !cur.d.vtype.vta, R_VS3, vd_b, 1'b1, vd_b, 1'b1, 1'b0, 1'b1);
  endfunction

  function void mask_ops();
    case (op)
      pip_pkg::PERM_CPOP, pip_pkg::PERM_FIRST: begin
        for (int k = 0; k <= k_hi; k++) begin
          add(perm_step::K_MASKW, k, 1'b1, R_VS2, vs2_b + k, 1'b0, 0, k == k_hi, 1'b0, k == k_hi);
        end
      end
      pip_pkg::PERM_IOTA: begin
        int per_mw;
        per_mw = 1 << (3 + sew);
        for (int j = 0; j <= j_hi; j++) begin
          if (need_old(j, 0)) begin
            add_old(j);
          end
          if (j % per_mw == 0) begin
            add(perm_step::K_MASKW, j, 1'b1, R_VS2, vs2_b + j / per_mw, 1'b1, vd_b + j, 1'b0, 1'b0,
                1'b0);
          end
          add(perm_step::K_IOTA, j, 1'b0, R_VS2, 0, 1'b1, vd_b + j, 1'b1, 1'b0, j == j_hi);
        end
      end
      default: begin
        // vmsbf, vmsif, vmsof
        for (int k = 0; k <= k_hi; k++) begin
          if (mask_en && !cur.d.vtype.vma) begin
            add_old(k);
          end
          add(perm_step::K_MASKW, k, 1'b1, R_VS2, vs2_b + k, 1'b1, vd_b + k, 1'b1, 1'b0, k == k_hi);
        end
      end
    endcase
  endfunction

  function void build(perm_insn i);
    int lm;
    cur = i;
    op = pip_pkg::pip_perm_op_e'(i.dec.op);
    sew = int'(i.d.vtype.vsew);
    eew = is_wide_red(op) ? sew + 1 : sew;
    vl = int'(i.dec.evl);
    vstart = int'(i.d.vstart);
    lm = i.d.vtype.vlmul[2] ? int'(i.d.vtype.vlmul) - 8 : int'(i.d.vtype.vlmul);
    vlmax = (lm >= 0) ? (VLEN >> (3 + sew)) << lm : (VLEN >> (3 + sew)) >> (-lm);
    nsrc = (lm >= 0) ? EGS << lm : 1;
    mask_en = !i.dec.vm && !(op inside {pip_pkg::PERM_COMPRESS, pip_pkg::PERM_MV_XS,
                                        pip_pkg::PERM_FMV_FS});
    empty = (vl == 0) || ((is_slide(op) || op inside {pip_pkg::PERM_RGATHER,
                                                      pip_pkg::PERM_RGATHEREI16}) && vstart >= vl);
    if (op inside {pip_pkg::PERM_MV_XS, pip_pkg::PERM_FMV_FS}) empty = 1'b0;
    j_lo   = (vstart << sew) >> LDB;
    j_hi   = (vl > 0) ? ((vl - 1) << sew) >> LDB : 0;
    k_hi   = (vl > 0) ? (vl - 1) >> LDLEN : 0;
    vd_b   = int'(i.dec.vd) * EGS;
    vs1_b  = int'(i.dec.vs1) * EGS;
    vs2_b  = int'(i.dec.vs2) * EGS;
    n_old  = 0;
    n_emit = 0;
    i.steps.delete();
    i.chk_idx.delete();
    i.rd_idx.delete();
    i.tail_idx = -1;
    i.src_last = -1;
    i.mw_last  = -1;
    if (empty) begin
      add(perm_step::K_CMPL, 0, 1'b0, R_VS2, 0, 1'b0, 0, 1'b1, 1'b0, 1'b1);
    end else if (op inside {pip_pkg::PERM_MV_XS, pip_pkg::PERM_FMV_FS}) begin
      add(perm_step::K_MV, 0, 1'b1, R_VS2, vs2_b, 1'b0, 0, 1'b1, 1'b0, 1'b1);
    end else if (is_slide(op)) begin
      slides();
    end else if (op inside {pip_pkg::PERM_RGATHER, pip_pkg::PERM_RGATHEREI16}) begin
      gathers();
    end else if (op == pip_pkg::PERM_COMPRESS) begin
      compress();
    end else if (is_red(op)) begin
      reductions();
    end else begin
      mask_ops();
    end
    cur.n_old = n_old;
  endfunction
endclass
