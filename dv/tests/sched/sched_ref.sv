// Reference scoreboard and hazard model of the scheduler bench, written from
// doc/units/sched.rst ("Scoreboard entry", "Progress", "Hazard check") and doc/architecture.rst
// ("Scoreboard and chaining").
//
// It keeps, per scoreboard entry, the allocation order, the write range and pointer, the three
// read ranges (in-order flag) and pointers, and the v0 flags, all computed from the decoded
// fields, vl and vstart only. ok() answers a hazard request from the state of the end of the
// previous cycle and names every blocker (rule and older entry); the vrf_* functions check the
// rules once more at the progress events themselves (a granted read, a VRF write), so that a
// micro-op that proceeded in violation is caught where it touches the register file. A
// look-ahead port's answer in cycle c+1 to its request of c is, by the scheduler
// specification ("Same-cycle and look-ahead ports"), the answer to that request from the state
// of the end of c, which is the state ok() sees in c+1: the same call answers both port kinds.
//
// Segment accesses (sched.rst, "Segment accesses"; nf = mem_nf > 0, not a whole-register
// access): the write range of a load and the ROLE_VS3 range of a store cover the NF = nf + 1
// field groups of G' words each, [lo, lo + nf * G' + off(vl - 1)]. Their words are written
// (read) in (EG, field) order, so instead of the order key of the specification this model
// keeps the last reported word w of such a range, as the specification's note for a reference
// model describes: a word a of the range is pending unless j(a) < j(w), or j(a) == j(w) and
// a <= w, with j(x) = (x - lo) mod G'; before the first report every word is pending. A
// consumer of EG j of field group f thus chains on the write of that word, and younger
// writers of it wait (WAW, WAR) for that word only.
class sched_ref;

  localparam int EGS = int'(pip_pkg::EGS_PER_REG);
  localparam int S = $clog2(pip_pkg::DLEN_BYTES);
  localparam int DLEN_LG = $clog2(pip_pkg::DLEN);
  localparam int SBN = int'(pip_cfg_pkg::SB_DEPTH);

  typedef struct {
    bit v;
    bit inord;
    int lo;
    int hi;
    int ptr;
    bit seg;  // range of the NF field groups of a segment access
    int nf;  // NF - 1 (segment)
    int gp;  // words per field group G' (segment)
    int last;  // last reported word, -1 before the first (segment)
  } rng_t;

  bit          alloc   [SBN];
  bit          loaded  [SBN];
  bit          done    [SBN];
  longint      age     [SBN];  // allocation number: smaller is older
  rng_t        wr      [SBN];
  rng_t        rd      [SBN]                                         [3];
  bit          rv0     [SBN];
  bit          wv0     [SBN];
  int          head;
  int          tail;
  int          count;
  longint      n_alloc;
  int unsigned errors;

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t sched_ref: %s", $time, what);
  endfunction

  function void reset();
    for (int e = 0; e < SBN; e++) begin
      alloc[e]  = 1'b0;
      loaded[e] = 1'b0;
      done[e]   = 1'b0;
    end
    head  = 0;
    tail  = 0;
    count = 0;
  endfunction

  // Word range of one operand (sched.rst, "Range of an in-order operand" and "of an
  // out-of-order read operand").
  // nf: NF - 1 for the field-group range of a segment access, else 0.
  function rng_t range(int rg, int eew, bit mask, int emul, bit inord, bit used, int vl, int vstart,
                       int nf = 0);
    rng_t r;
    int   gsz;
    r.v = 1'b0;
    r.inord = inord;
    r.lo = 0;
    r.hi = 0;
    r.ptr = 0;
    r.seg = 1'b0;
    r.nf = 0;
    r.gp = 1;
    r.last = -1;
    if (!used) return r;
    gsz = (mask || emul <= 0) ? EGS - 1 : (EGS << emul) - 1;
    if (!inord) begin
      r.v   = 1'b1;
      r.lo  = rg * EGS;
      r.hi  = rg * EGS + gsz;
      r.ptr = r.lo;
      return r;
    end
    if (vl == 0 || vstart >= vl) return r;
    r.v   = 1'b1;
    // A range starts at the group's first word whatever vstart is (the scheduler
    // specification, section on operand ranges: vmv.s.x writes element 0 when vstart > 0).
    r.lo  = rg * EGS;
    r.hi  = rg * EGS + off(vl - 1, eew, mask, gsz);
    r.ptr = r.lo;
    if (nf > 0) begin
      r.seg = 1'b1;
      r.nf  = nf;
      r.gp  = gsz + 1;
      r.hi  = r.hi + nf * r.gp;
    end
    return r;
  endfunction

  // A segment access: mem_nf != 0 and not a whole-register access (whose nf counts registers).
  function int seg_nf(pip_pkg::pip_dec_t d);
    if (d.unit != pip_pkg::UNIT_LSU || d.mem_nf == 3'd0) return 0;
    if (d.mem_mop == pip_isa_pkg::MOP_UNIT && d.mem_umop == pip_isa_pkg::UMOP_WHOLE) return 0;
    return int'(d.mem_nf);
  endfunction

  // Word a is pending in range g: in the range and not yet written (read). An out-of-order
  // range keeps its pointer at lo: every word pending until the instruction is done.
  function bit pending(rng_t g, int a);
    int ja;
    int jw;
    if (!g.v || a < g.lo || a > g.hi) return 1'b0;
    if (!g.seg) return a >= g.ptr;
    if (g.last < 0) return 1'b1;
    ja = (a - g.lo) % g.gp;
    jw = (g.last - g.lo) % g.gp;
    return !(ja < jw || (ja == jw && a <= g.last));
  endfunction

  // Range g after the progress of its word a (in the range; in order).
  function rng_t advance(rng_t g, int a, string what);
    if (g.seg) begin
      if (g.last >= 0 && !pending(g, a)) begin
        fail($sformatf(
             "bench: %s of word %0d out of (EG, field) order after word %0d", what, a, g.last));
      end
      g.last = a;
    end else begin
      g.ptr = a + 1;
    end
    return g;
  endfunction

  // Field group and EG of word a of a segment range.
  function int fg_of(rng_t g, int a);
    return (a - g.lo) / g.gp;
  endfunction

  function int off(int i, int eew, bit mask, int gsz);
    int o;
    o = mask ? (i >> DLEN_LG) : ((i << eew) >> S);
    return (o < gsz) ? o : gsz;
  endfunction

  function int alloc_entry();
    int e;
    e = tail;
    if (count >= SBN) fail("allocation with the scoreboard full");
    alloc[e]  = 1'b1;
    loaded[e] = 1'b0;
    done[e]   = 1'b0;
    age[e]    = n_alloc++;
    tail      = (tail + 1) % SBN;
    count++;
    return e;
  endfunction

  // Ranges and v0 flags of an entry from its IB entry and effective vl (the values loaded at
  // the end of its o_alloc cycle); also used before the loading, by look-ahead requesters.
  /* verilator lint_off UNUSEDSIGNAL */  // the scheduler uses the decoded fields only
  function void ranges(pip_pkg::pip_ibent_t ent, int vl, output rng_t w, output rng_t r[3],
                       output bit rv0_o, output bit wv0_o);
    /* verilator lint_on UNUSEDSIGNAL */
    pip_pkg::pip_dec_t d;
    int vs;
    d = ent.dec;
    vs = int'(ent.disp.vstart);
    w = range(int'(d.vd), int'(d.eew_vd), d.vd_mask, int'(d.emul_vd), 1'b1, d.vd_wr, vl, vs,
              seg_nf(d));
    r[pip_pkg::ROLE_VS2] = range(int'(d.vs2), int'(d.eew_vs2), d.vs2_mask, int'(d.emul_vs2),
                                 !d.nonseq_vs2, d.vs2_rd, vl, vs);
    r[pip_pkg::ROLE_VS1] = range(
        int'(d.vs1),
        int'(d.eew_vs1),
        d.vs1_mask,
        int'(d.emul_vs1),
        !d.nonseq_vs1,
        d.src1 == pip_pkg::SRC1_VREG,
        vl,
        vs
    );
    r[pip_pkg::ROLE_VS3] = range(int'(d.vd), int'(d.eew_vd), d.vd_mask, int'(d.emul_vd), 1'b1,
                                 d.vd_rd, vl, vs, seg_nf(d));
    wv0_o = w.v && (w.lo < EGS);
    rv0_o = d.v0_rd && (vl != 0) && (vs < vl);
  endfunction

  function void load(int e, pip_pkg::pip_ibent_t ent, int vl);
    rng_t r[3];
    ranges(ent, vl, wr[e], r, rv0[e], wv0[e]);
    rd[e] = r;
    loaded[e] = 1'b1;
  endfunction

  function bit older(int e, int i);
    return alloc[e] && alloc[i] && (age[e] < age[i]);
  endfunction

  function bit live(int e);
    return alloc[e] && !done[e];
  endfunction

  // Hazard check of one request. raw: some RAW or v0-read blocker; waw: some WAW, WAR or
  // v0-write blocker; why names the first blocker.
  function bit ok(pip_pkg::pip_hz_req_t q, output bit raw, output bit waw, output string why);
    int i;
    raw = 1'b0;
    waw = 1'b0;
    why = "";
    if (!q.valid) return 1'b1;
    i = int'(q.sb_id);
    if (!alloc[i] || !loaded[i]) begin
      fail($sformatf("hazard request from entry %0d that is not allocated and loaded", i));
      return 1'b1;
    end
    for (int e = 0; e < SBN; e++) begin
      if (!older(e, i) || !live(e)) continue;
      for (int r = 0; r < 3; r++) begin
        int a;
        a = int'(q.rd_word[r]);
        if (q.rd_valid[r] && pending(wr[e], a)) begin
          raw = 1'b1;
          if (why == "") why = $sformatf("RAW on word %0d (role %0d) behind entry %0d", a, r, e);
        end
      end
      if (rv0[i] && wv0[e]) begin
        raw = 1'b1;
        if (why == "") why = $sformatf("v0 read behind writer entry %0d", e);
      end
      if (q.wr_valid) begin
        int w;
        w = int'(q.wr_word);
        if (pending(wr[e], w)) begin
          waw = 1'b1;
          if (why == "") why = $sformatf("WAW on word %0d behind entry %0d", w, e);
        end
        for (int s = 0; s < 3; s++) begin
          if (pending(rd[e][s], w)) begin
            waw = 1'b1;
            if (why == "") why = $sformatf("WAR on word %0d (role %0d) behind entry %0d", w, s, e);
          end
        end
        if (w < EGS && rv0[e]) begin
          waw = 1'b1;
          if (why == "") why = $sformatf("v0 write behind reader entry %0d", e);
        end
      end
    end
    return !(raw || waw);
  endfunction

  // Statistics of segment accesses: the request reads a word of a field group f > 0 in the
  // write range of a live older segment access (rd_in), or writes one in its write or ROLE_VS3
  // range (wr_in).
  function void seg_touch(pip_pkg::pip_hz_req_t q, output bit rd_in, output bit wr_in);
    int i;
    rd_in = 1'b0;
    wr_in = 1'b0;
    if (!q.valid) return;
    i = int'(q.sb_id);
    for (int e = 0; e < SBN; e++) begin
      if (!older(e, i) || !live(e)) continue;
      for (int r = 0; r < 3; r++) begin
        int a;
        a = int'(q.rd_word[r]);
        if (q.rd_valid[r] && wr[e].seg && a >= wr[e].lo && a <= wr[e].hi && fg_of(wr[e], a) > 0)
          rd_in = 1'b1;
      end
      if (q.wr_valid) begin
        int   w;
        rng_t g [2];
        w = int'(q.wr_word);
        g[0] = wr[e];
        g[1] = rd[e][pip_pkg::ROLE_VS3];
        foreach (g[x])
        if (g[x].seg && w >= g[x].lo && w <= g[x].hi && fg_of(g[x], w) > 0) wr_in = 1'b1;
      end
    end
  endfunction

  // The older live entries whose ranges hold a word of the request, pending or not (for the
  // report of a request held without a hazard).
  function string describe(pip_pkg::pip_hz_req_t q);
    string s;
    int i;
    s = "";
    i = int'(q.sb_id);
    for (int e = 0; e < SBN; e++) begin
      if (!older(e, i) || !live(e)) continue;
      for (int r = 0; r < 4; r++) begin
        rng_t g;
        int   a;
        g = (r == 3) ? wr[e] : rd[e][r];
        if (!g.v) continue;
        for (int k = 0; k < 4; k++) begin
          if (k < 3 && !(q.rd_valid[k] && r == 3)) continue;
          if (k == 3 && !q.wr_valid) continue;
          a = (k < 3) ? int'(q.rd_word[k]) : int'(q.wr_word);
          if (a < g.lo || a > g.hi) continue;
          s = {
            s,
            $sformatf(
                "; word %0d in entry %0d's %s range %0d..%0d (%s %0d%s)",
                a,
                e,
                (r == 3) ? "write" : $sformatf(
                    "role %0d", r
                ),
                g.lo,
                g.hi,
                g.seg ? "last reported" : "pointer",
                g.seg ? g.last : g.ptr,
                g.seg ? $sformatf(
                    ", %0d field groups of %0d", g.nf + 1, g.gp
                ) : ""
            )
          };
        end
      end
    end
    return s;
  endfunction

  // Index query (sched.rst, "Index query"), on the state of the end of the query's cycle: some
  // live, loaded entry with a write range still has word a pending in it. The asker has no
  // entry, so every entry counts (no age row); the cycle's loading is the caller's.
  function bit ixq_pending(int a);
    for (int e = 0; e < SBN; e++) begin
      if (live(e) && loaded[e] && pending(wr[e], a)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The rules at the VRF: a granted read of word a by entry i.
  function void vrf_read(int i, int a);
    for (int e = 0; e < SBN; e++) begin
      if (!older(e, i) || !live(e)) continue;
      if (pending(wr[e], a)) begin
        fail($sformatf("entry %0d read word %0d before older entry %0d wrote it", i, a, e));
      end
      if (rv0[i] && wv0[e]) fail($sformatf("entry %0d read v0 while entry %0d writes it", i, e));
    end
  endfunction

  // A VRF write of word w by entry i.
  function void vrf_write(int i, int w);
    for (int e = 0; e < SBN; e++) begin
      if (!older(e, i) || !live(e)) continue;
      if (pending(wr[e], w)) begin
        fail($sformatf("entry %0d wrote word %0d before older entry %0d wrote it", i, w, e));
      end
      for (int s = 0; s < 3; s++) begin
        if (pending(rd[e][s], w)) begin
          fail($sformatf("entry %0d wrote word %0d before older entry %0d read it", i, w, e));
        end
      end
      if (w < EGS && rv0[e]) fail($sformatf("entry %0d wrote v0 while entry %0d reads it", i, e));
      if (rv0[i] && wv0[e]) fail($sformatf("entry %0d used v0 while entry %0d writes it", i, e));
    end
  endfunction

  // Progress of one cycle (applied at its end).
  function void rprog(pip_pkg::pip_rprog_t p);
    int e;
    int r;
    int a;
    if (!p.valid) return;
    e = int'(p.sb_id);
    r = int'(p.role);
    a = int'(p.word);
    if (!alloc[e] || !loaded[e] || done[e]) begin
      fail($sformatf("read progress for entry %0d that is not live", e));
      return;
    end
    vrf_read(e, a);
    if (rd[e][r].v && rd[e][r].inord && rd[e][r].lo <= a && a <= rd[e][r].hi) begin
      rd[e][r] = advance(rd[e][r], a, "read");
    end
  endfunction

  function void wprog(pip_pkg::pip_wprog_t p);
    int e;
    int w;
    if (!p.valid) return;
    e = int'(p.sb_id);
    w = int'(p.word);
    if (!alloc[e] || !loaded[e] || done[e]) begin
      fail($sformatf("write progress for entry %0d that is not live", e));
      return;
    end
    if (p.we) begin
      vrf_write(e, w);
      if (wr[e].v && wr[e].lo <= w && w <= wr[e].hi) wr[e] = advance(wr[e], w, "write");
    end
    if (p.last) done[e] = 1'b1;
  endfunction

  function void retire(int e);
    if (e != head || !alloc[e] || !done[e]) begin
      fail($sformatf("retirement of entry %0d (head %0d, done %0d)", e, head, done[e]));
    end
    alloc[e] = 1'b0;
    head = (head + 1) % SBN;
    count--;
  endfunction
endclass
