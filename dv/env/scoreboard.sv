// scoreboard: checks pip_top against the C++ reference model over DPI. The model executes
// each instruction, with the snapshot it was dispatched with, when the host commits it, so
// it runs in program order over exactly the instructions that execute. Checked:
// - every resolution (kind, cause, tval, elem) of an instruction that is committed or flushed
//   as the oldest entry, against the model's result with the same state;
// - every VRF write (writeback channels, decoded data bits [63:0] of each written lane word
//   and a valid SECDED codeword) against the model's value of that word after that
//   instruction; lanes not written must already hold it; only words the model writes, once;
// - completions in order with partial, fflags, vxsat and the scalar result, after every
//   word the model wrote;
// - the LSU's bus-error events (probe into pip_ctrl): one per instruction that the model
//   reports with a bus error, with its response, direction, address and PC; a store's
//   address and response from its own first errored burst that the AXI monitor saw (a
//   response covers the whole burst) and the model's active elements of that burst;
// - every write burst's strobed bytes: the bursts, in AW order, are the stores' writes in
//   program order, each store's strobing every byte of its active body elements (the model's)
//   once per element and no other byte; so each burst is given to the store that issued it;
// - dispatch tags, resolution order, memory idle, quiesce and the ordering handshake;
// - at the end, the whole VRF and the final memory image against the model.
// In port-only mode (cfg.ports_only: no probe is bound, as on a gate-level netlist) the checks
// that need the probes are not made: VRF writes and the final VRF, issue order, completion
// after the instruction's writes, bus-error events (an instruction the model reports with a
// bus error fails the test, as its event cannot be checked), and the unissued-instruction term
// of the memory-idle check. The rest is checked as above.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class scoreboard extends host_listener;
  int h;  // model
  env_cfg cfg;
  axi_slave axi;
  axi_monitor axi_mon;
  xlate_agent xl;
  coverage cov;
  env_hooks hooks;

  sb_ent ib[$];  // dispatched, not committed, not killed
  sb_ent ex[$];  // committed, not completed
  sb_ent by_sb[int];  // RTL scoreboard entry -> instruction
  longint unsigned shadow[int];  // RTL VRF as written: word * NLANES + lane
  longint unsigned cyc;
  bit [7:0] ecc_col[64];

  bit keep_done;  // keep completed records (benchmarks)
  sb_ent done[$];

  // Ordering handshake state
  bit ord_pend;
  int unsigned ord_ok_cycles;
  bit prev_qreq;
  bit fence_wr;
  bit fence_rd;
  longint unsigned fence_wr_n;
  longint unsigned fence_rd_n;

  // Counters
  int unsigned n_resol_chk;
  int unsigned n_commit;
  int unsigned n_cpl;
  int unsigned n_wr;
  int unsigned n_partial;
  int unsigned n_illegal;
  int unsigned n_buserr;
  // Respin corner cases of the requirements (doc/test-plan.rst, "Corner cases"): counts that
  // prove a run made them
  int unsigned n_flush_ld_rd;  // loads killed with AXI reads of their range outstanding
  int unsigned n_partial_wr;  // partial completions (trap at k > vstart) after VRF writes
  int unsigned n_dup_st;  // committed indexed stores with duplicate element addresses
  int unsigned n_dup_st_reord;  // ... during whose execution write responses were reordered
  int unsigned n_sreq_mid;  // scalar FP responses while a vector FP instruction with flags runs
  int unsigned n_bus_evt;  // bus-error events seen
  int unsigned n_bus_ok;  // bus-error events equal to the model's
  // of them, stores whose event address (the first active element of the errored burst) is
  // not the burst's start address, so the check tells the two apart
  int unsigned n_bus_st_ofs;
  sb_ent bus_exp[$];  // committed, the model reports a bus error, no event yet
  sb_ent st_q[$];  // committed stores with active element bytes not yet strobed, in order
  bit wr_attr_off;  // a burst did not fit the oldest store: no further attribution
  int unsigned n_wr_burst;  // write bursts given to their store
  localparam int unsigned BUS_GRACE = 8;
  int unsigned n_ord;
  int unsigned n_quiesce_ack;
  int unsigned n_reset;

  function new(int model, env_cfg c, coverage cv);
    int unsigned n = 0;
    h   = model;
    cfg = c;
    cov = cv;
    // SECDED (72,64) columns as documented in pip_secded_pkg's header: weight-3 bytes in
    // increasing order for data bits 0..55, then 8'h1F rotated left by i - 56.
    for (int v = 0; v < 256; v++) begin
      if ($countones(8'(v)) == 3 && n < 56) begin
        ecc_col[n] = 8'(v);
        n++;
      end
    end
    for (int k = 0; k < 8; k++) ecc_col[56+k] = 8'((16'h1F << k) | (16'h1F >> (8 - k)));
  endfunction

  function bit [7:0] syndrome(logic [71:0] cw);
    bit [7:0] s = cw[71:64];
    for (int i = 0; i < 64; i++) if (cw[i]) s ^= ecc_col[i];
    return s;
  endfunction

  // ---- reset
  virtual function void on_reset();
    ib.delete();
    ex.delete();
    by_sb.delete();
    shadow.delete();
    ord_pend = 0;
    bus_exp.delete();
    st_q.delete();
    wr_attr_off = 0;
    fence_wr = 0;
    fence_rd = 0;
    n_reset++;
    pip_model_dpi_pkg::pip_model_reset(h);
    hooks.sync_model();
  endfunction

  // ---- resolution
  local function int first_unresolved();
    foreach (ib[i]) if (!ib[i].resolved) return i;
    return -1;
  endfunction

  virtual function void on_resol(pip_pkg::pip_resol_t r);
    int i = first_unresolved();
    if (i < 0 || ib[i].tag != r.tag) begin
      tb_log::error($sformatf(
                    "resolution of tag %0d out of order (expected tag %0d)",
                    r.tag,
                    (i < 0) ? -1 : int'(ib[i].tag)
                    ));
      return;
    end
    ib[i].resolved = 1;
    ib[i].res = r;
  endfunction

  // Compares a resolution with the model's result (seq, or the probe).
  local function void check_resol(sb_ent e, longint unsigned seq);
    bit trap = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_TRAP) != 0;
    longint unsigned cause = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_CAUSE);
    longint unsigned tval = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_TVAL);
    longint unsigned elem = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_ELEM);
    bit trim = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_VL_TRIMMED) != 0;
    longint unsigned nvl = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_NEW_VL);
    pip_pkg::pip_resol_t x = e.res;
    n_resol_chk++;
    if (trap) begin
      if (x.kind != pip_pkg::RESOL_TRAP || longint'(x.cause) != cause || x.tval != tval ||
          longint'(x.elem) != elem) begin
        tb_log::error($sformatf(
                      {
                        "resolution of %s: kind %0d cause %0d tval %h elem %0d, model: TRAP ",
                        "cause %0d tval %h elem %0d"
                      },
                      e.sprint(),
                      int'(x.kind),
                      x.cause,
                      x.tval,
                      x.elem,
                      cause,
                      tval,
                      elem
                      ));
      end
    end else if (trim) begin
      if (x.kind != pip_pkg::RESOL_TRIM || longint'(x.elem) != nvl) begin
        tb_log::error($sformatf(
                      "resolution of %s: kind %0d elem %0d, model: TRIM vl %0d",
                      e.sprint(),
                      int'(x.kind),
                      x.elem,
                      nvl
                      ));
      end
    end else if (x.kind != pip_pkg::RESOL_OK || x.cause != 0 || x.tval != 0 || x.elem != 0) begin
      tb_log::error($sformatf(
                    "resolution of %s: kind %0d cause %0d tval %h elem %0d, model: OK",
                    e.sprint(),
                    int'(x.kind),
                    x.cause,
                    x.tval,
                    x.elem
                    ));
    end
  endfunction

  // ---- commit: the model executes the instruction
  virtual function void on_commit();
    sb_ent e;
    longint unsigned seq;
    int unsigned nw;
    if (ib.size() == 0) begin
      tb_log::error("commit with no uncommitted instruction");
      return;
    end
    e = ib.pop_front();
    if (!e.resolved) tb_log::error($sformatf("commit of %s before its resolution", e.sprint()));
    if (e.is_store && e.disp.insn[26] && dup_indices(e.disp)) begin
      e.dup_idx = 1;
      e.b_reorder0 = axi.n_b_reorder;
      n_dup_st++;
    end
    seq = pip_model_dpi_pkg::pip_model_execute_disp(h, e.disp, 1);
    e.seq = seq;
    e.commit_cyc = cyc;
    check_resol(e, seq);
    if (pip_model_dpi_pkg::pip_model_res(
            h, seq, pip_model_dpi_pkg::RES_CAUSE
        ) == longint'(pip_isa_pkg::CAUSE_ILLEGAL_INSN)) begin
      tb_log::error($sformatf("commit of an illegal instruction: %s", e.sprint()));
    end
    if (pip_model_dpi_pkg::pip_model_res(
            h, seq, pip_model_dpi_pkg::RES_PARTIAL
        ) != 0 || pip_model_dpi_pkg::pip_model_res(
            h, seq, pip_model_dpi_pkg::RES_TRAP
        ) != 0) begin
      n_partial++;
    end
    if (pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_BUS_ERROR) != 0) begin
      n_buserr++;
      e.berr_addr = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_BUS_ERROR_ADDR);
      e.berr_resp = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_BUS_ERROR_RESP);
      e.berr_write =
          pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_BUS_ERROR_WRITE);
      if (cfg.ports_only) begin
        tb_log::error(
            $sformatf(
            "%s has a bus error (model): its event cannot be checked in port-only mode", e.sprint()
            ));
      end else begin
        bus_exp.push_back(e);
      end
    end
    if (e.is_store) begin
      int unsigned n = int'(pip_model_dpi_pkg::pip_model_res(
          h, seq, pip_model_dpi_pkg::RES_NUM_STORE_ELEMS
      ));
      e.st_eb =
          int'(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_STORE_ELEM_BYTES));
      for (int unsigned i = 0; i < n; i++) begin
        longint unsigned pa = pip_model_dpi_pkg::pip_model_res_store_elem(h, seq, int'(i));
        if (e.berr_write != 0) e.st_elem.push_back(pa);
        for (int unsigned b = 0; b < e.st_eb; b++) begin
          e.st_left[pa+longint'(b)] = e.st_left.exists(pa + longint'(b)) ?
              e.st_left[pa+longint'(b)] + 1 : 1;
        end
        e.st_nleft += longint'(e.st_eb);
      end
      if (e.st_nleft != 0) st_q.push_back(e);
    end
    nw = int'(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_NUM_WRITES));
    for (int i = 0; i < nw; i++) begin
      int w = pip_model_dpi_pkg::pip_model_res_write_reg(
          h, seq, i
      ) * pip_pkg::EGS_PER_REG + pip_model_dpi_pkg::pip_model_res_write_eg(
          h, seq, i
      );
      e.exp_word[w] = 1;
    end
    ex.push_back(e);
    n_commit++;
    tb_log::debug($sformatf("commit %s", e.sprint()));
    if (cov != null) cov.sample(h, e.disp);
  endfunction

  // Byte b of the model's register group starting at register r (VRF layout: EG j holds bytes
  // [j * DLEN/8, (j + 1) * DLEN/8) of a register, lane L bytes [8L, 8L + 8) of each EG).
  local function bit [7:0] model_vbyte(int r, int unsigned b);
    int unsigned vlenb = pip_cfg_pkg::VLEN / 8;
    int unsigned rb = b % vlenb;
    longint unsigned w = pip_model_dpi_pkg::pip_model_vreg_word(
        h, r + int'(b / vlenb), int'(rb / pip_pkg::DLEN_BYTES), int'((rb % pip_pkg::DLEN_BYTES) / 8)
    );
    return 8'(w >> (8 * (rb % 8)));
  endfunction

  // An indexed store whose active body elements have two equal index values (the same element
  // address), from the model's register state before it executes.
  local function bit dup_indices(pip_pkg::pip_disp_t d);
    int unsigned ixb;
    bit seen[longint unsigned];
    case (d.insn[14:12])
      pip_isa_pkg::MW_E8: ixb = 1;
      pip_isa_pkg::MW_E16: ixb = 2;
      pip_isa_pkg::MW_E32: ixb = 4;
      default: ixb = 8;
    endcase
    for (int unsigned i = int'(d.vstart); i < int'(d.vl); i++) begin
      longint unsigned v = 0;
      bit [7:0] mb = model_vbyte(0, i / 8);
      if (!d.insn[25] && !mb[i%8]) continue;
      for (int unsigned k = 0; k < ixb; k++) begin
        v |= longint'(model_vbyte(int'(d.insn[24:20]), i * ixb + k)) << (8 * k);
      end
      if (seen.exists(v)) return 1;
      seen[v] = 1;
    end
    return 0;
  endfunction

  // A unit-stride load with an AXI read outstanding inside its byte range (physical, through
  // the page table): run-ahead reads of that load still returning.
  local function bit load_reads_outstanding(sb_ent e);
    int unsigned eb;
    longint unsigned lo;
    longint unsigned hi;
    if (!e.is_mem || e.is_store || e.disp.insn[27:26] != pip_isa_pkg::MOP_UNIT) return 0;
    case (e.disp.insn[14:12])
      pip_isa_pkg::MW_E8: eb = 1;
      pip_isa_pkg::MW_E16: eb = 2;
      pip_isa_pkg::MW_E32: eb = 4;
      default: eb = 8;
    endcase
    lo = e.disp.opa;
    hi = e.disp.opa + longint'(e.disp.vl) * longint'(eb);
    if (hi <= lo) return 0;
    foreach (axi.rd[k]) begin
      longint unsigned blo = axi.rd[k].addr;
      longint unsigned bytes = 64'd1 << axi.rd[k].size;
      longint unsigned bhi = axi.rd[k].addr + (longint'(axi.rd[k].len) + 1) * bytes;
      for (longint unsigned pg = lo >> 12; pg <= (hi - 1) >> 12; pg++) begin
        longint unsigned plo = xl.tbl.ppn_of(pg) << 12;
        longint unsigned s0 = (pg == lo >> 12) ? plo + (lo & 64'hfff) : plo;
        longint unsigned s1 = (pg == (hi - 1) >> 12) ? plo + ((hi - 1) & 64'hfff) + 1 : plo + 4096;
        if (blo < s1 && s0 < bhi) return 1;
      end
    end
    return 0;
  endfunction

  // ---- flush
  virtual function void on_flush(pip_pkg::pip_tag_t f);
    int i = -1;
    foreach (ib[j]) begin
      if (ib[j].tag == f) begin
        i = j;
        break;
      end
    end
    if (i < 0) return;  // the dispatch tag: kills only a dispatch of this cycle
    for (int j = i; j < ib.size(); j++) if (load_reads_outstanding(ib[j])) n_flush_ld_rd++;
    if (i == 0 && ib[0].resolved) begin
      // The oldest entry: every older instruction has executed in the model, so its
      // resolution can be checked with a non-committing execute.
      void'(pip_model_dpi_pkg::pip_model_execute_disp(h, ib[0].disp, 0));
      check_resol(ib[0], pip_model_dpi_pkg::PIP_MODEL_PROBE);
      if (ib[0].res.kind == pip_pkg::RESOL_TRAP && ib[0].res.cause == 2) n_illegal++;
    end
    while (ib.size() > i) void'(ib.pop_back());
  endfunction

  // ---- dispatch
  virtual function void on_disp(pip_pkg::pip_tag_t tag, pip_pkg::pip_disp_t d, bit killed);
    sb_ent e;
    if (killed) return;
    e = new();
    e.tag = tag;
    e.disp = d;
    e.disp_cyc = cyc;
    e.is_mem = d.insn[6:0] == pip_isa_pkg::OPC_LOAD_FP || d.insn[6:0] == pip_isa_pkg::OPC_STORE_FP;
    e.is_store = d.insn[6:0] == pip_isa_pkg::OPC_STORE_FP;
    if (e.is_mem && e.is_store) fence_wr = 0;
    if (e.is_mem && !e.is_store) fence_rd = 0;
    ib.push_back(e);
  endfunction

  // ---- completion
  virtual function void on_cpl(pip_pkg::pip_cpl_t c);
    sb_ent e;
    longint unsigned s;
    int w;
    if (ex.size() == 0 || ex[0].tag != c.tag) begin
      tb_log::error($sformatf(
                    "completion of tag %0d, expected %0s",
                    c.tag,
                    ex.size() == 0 ? "none" : $sformatf(
                        "tag %0d", ex[0].tag
                    )
                    ));
      return;
    end
    e = ex.pop_front();
    s = e.seq;
    if (c.partial != (pip_model_dpi_pkg::pip_model_res(
            h, s, pip_model_dpi_pkg::RES_TRAP
        ) != 0) || longint'(c.fflags) != pip_model_dpi_pkg::pip_model_res(
            h, s, pip_model_dpi_pkg::RES_FFLAGS
        ) || c.vxsat != (pip_model_dpi_pkg::pip_model_res(
            h, s, pip_model_dpi_pkg::RES_VXSAT
        ) != 0) || c.xres_valid != (pip_model_dpi_pkg::pip_model_res(
            h, s, pip_model_dpi_pkg::RES_XRES_VALID
        ) != 0) || (c.xres_valid && c.xres != pip_model_dpi_pkg::pip_model_res(
            h, s, pip_model_dpi_pkg::RES_XRES
        ))) begin
      tb_log::error($sformatf(
                    {
                      "completion of %s: partial %0d fflags %h vxsat %0d xres %0d/%h, model: %0d ",
                      "%h %0d %0d/%h"
                    },
                    e.sprint(),
                    c.partial,
                    c.fflags,
                    c.vxsat,
                    c.xres_valid,
                    c.xres,
                    pip_model_dpi_pkg::pip_model_res(
                        h, s, pip_model_dpi_pkg::RES_TRAP
                    ),
                    pip_model_dpi_pkg::pip_model_res(
                        h, s, pip_model_dpi_pkg::RES_FFLAGS
                    ),
                    pip_model_dpi_pkg::pip_model_res(
                        h, s, pip_model_dpi_pkg::RES_VXSAT
                    ),
                    pip_model_dpi_pkg::pip_model_res(
                        h, s, pip_model_dpi_pkg::RES_XRES_VALID
                    ),
                    pip_model_dpi_pkg::pip_model_res(
                        h, s, pip_model_dpi_pkg::RES_XRES
                    )
                    ));
    end
    if (!cfg.ports_only && e.exp_word.first(w) != 0) begin
      do begin
        if (!e.got_word.exists(w)) begin
          tb_log::error($sformatf(
                        "completion of %s before its write of v%0d EG %0d",
                        e.sprint(),
                        w / pip_pkg::EGS_PER_REG,
                        w % pip_pkg::EGS_PER_REG
                        ));
        end
      end while (e.exp_word.next(
          w
      ) != 0);
    end
    if (c.partial && e.got_word.size() != 0) n_partial_wr++;
    if (e.dup_idx && axi.n_b_reorder != e.b_reorder0) n_dup_st_reord++;
    if (e.sb_id >= 0 && by_sb.exists(e.sb_id) && by_sb[e.sb_id] == e) by_sb.delete(e.sb_id);
    if (e.sb_id < 0 && !cfg.ports_only) begin
      tb_log::error($sformatf("completion of %s that was never issued", e.sprint()));
    end
    n_cpl++;
    e.cpl_cyc = cyc;
    if (keep_done) done.push_back(e);
    if (ex.size() != 0) pip_model_dpi_pkg::pip_model_release_before(h, ex[0].seq);
    else pip_model_dpi_pkg::pip_model_release_before(h, s);
  endfunction

  // ---- allocation (issue) and VRF writes, from the writeback probe
  function void on_alloc(pip_pkg::pip_alloc_t a);
    int i = -1;
    foreach (ex[j]) begin
      if (ex[j].sb_id < 0) begin
        i = j;
        break;
      end
    end
    if (i < 0 || ex[i].tag != a.tag) begin
      tb_log::error(
          $sformatf(
          "issue of tag %0d, expected %0s", a.tag, i < 0 ? "none" : $sformatf("tag %0d", ex[i].tag)
          ));
      return;
    end
    if (by_sb.exists(int'(a.sb_id))) begin
      tb_log::error($sformatf(
                    "issue of tag %0d to scoreboard entry %0d held by tag %0d",
                    a.tag,
                    a.sb_id,
                    by_sb[int'(a.sb_id)].tag
                    ));
    end
    ex[i].sb_id = int'(a.sb_id);
    ex[i].alloc_cyc = cyc;
    by_sb[int'(a.sb_id)] = ex[i];
  endfunction

  function void on_write(pip_pkg::pip_vrf_wr_t wr, pip_pkg::pip_wprog_t wp);
    sb_ent e;
    int w = int'(wr.word);
    int r = w / pip_pkg::EGS_PER_REG;
    int g = w % pip_pkg::EGS_PER_REG;
    n_wr++;
    if (!wp.valid || !wp.we || wp.word != wr.word) begin
      tb_log::error($sformatf("VRF write of word %0d without matching write progress", w));
      return;
    end
    if (!by_sb.exists(int'(wp.sb_id))) begin
      tb_log::error($sformatf(
                    "VRF write of v%0d EG %0d by scoreboard entry %0d, not issued", r, g, wp.sb_id
                    ));
      return;
    end
    e = by_sb[int'(wp.sb_id)];
    e.wr_cyc[w] = cyc;
    tb_log::debug($sformatf("VRF write v%0d EG %0d lanes %b by %s", r, g, wr.lane_we, e.sprint()));
    if (!e.any_wr) begin
      e.any_wr = 1;
      e.first_wr_cyc = cyc;
    end
    if (!e.exp_word.exists(w)) begin
      tb_log::error(
          $sformatf(
          "VRF write of v%0d EG %0d by %s, which the model does not write", r, g, e.sprint()));
    end
    if (e.got_word.exists(w)) begin
      tb_log::error($sformatf("VRF write of v%0d EG %0d by %s repeated", r, g, e.sprint()));
      e.got_word[w]++;
    end else begin
      e.got_word[w] = 1;
    end
    for (int l = 0; l < pip_pkg::NLANES; l++) begin
      longint unsigned exp = pip_model_dpi_pkg::pip_model_expected(h, e.seq, r, g, l);
      int k = w * pip_pkg::NLANES + l;
      longint unsigned cur = shadow.exists(k) ? shadow[k] : 64'd0;
      if (wr.lane_we[l]) begin
        logic [71:0] cw = wr.data[l];
        if (syndrome(cw) != 0) begin
          tb_log::error($sformatf(
                        "VRF write of v%0d EG %0d lane %0d: codeword %h has syndrome %h",
                        r,
                        g,
                        l,
                        cw,
                        syndrome(
                            cw
                        )
                        ));
        end
        if (cw[63:0] != exp) begin
          tb_log::error($sformatf(
                        "VRF write of v%0d EG %0d lane %0d by %s: %h, model %h",
                        r,
                        g,
                        l,
                        e.sprint(),
                        cw[63:0],
                        exp
                        ));
        end
        shadow[k] = cw[63:0];
      end else if (cur != exp) begin
        tb_log::error($sformatf(
                      "VRF write of v%0d EG %0d by %s skips lane %0d holding %h, model %h",
                      r,
                      g,
                      e.sprint(),
                      l,
                      cur,
                      exp
                      ));
      end
    end
  endfunction

  // An operand read request of any requester (benchmark latency probes): the first request
  // of each word per instruction.
  function void on_rreq(pip_pkg::pip_vrf_rreq_t q);
    sb_ent e;
    if (!q.valid || !by_sb.exists(int'(q.sb_id))) return;
    e = by_sb[int'(q.sb_id)];
    if (!e.first_rd.exists(int'(q.word))) e.first_rd[int'(q.word)] = cyc;
  endfunction

  // A scalar FP response in this cycle (scalar port monitor): counted when an issued vector
  // instruction that raises FP flags (model) has not completed yet.
  function void on_sreq_fp_rsp();
    foreach (ex[i]) begin
      if (ex[i].sb_id >= 0 && pip_model_dpi_pkg::pip_model_res(
              h, ex[i].seq, pip_model_dpi_pkg::RES_FFLAGS
          ) != 0) begin
        n_sreq_mid++;
        return;
      end
    end
  endfunction

  // ---- bus errors: the LSU's event to the control block (bus-error probe) against the model.
  // Every committed instruction that the model reports with a bus error must report one event,
  // at most BUS_GRACE cycles after its completion (a store: after its completion plus the
  // longest write response time, lat_max cycles after its last W beat, and one cycle per write
  // burst that may be answered first; it completes at its last W beat, before its write
  // responses: host interface, "Completion"), with the model's response, direction and
  // address (the physical byte address of its first errored element, register map, BUS_ADDR)
  // and its PC; no other event may come. Events are matched by PC to the oldest such
  // instruction still waiting. A store's event (LSU specification, "Errors": the first errored
  // B response, in arrival order, of a burst of the store that carries an errored element) is
  // compared with the errored write responses of the store's own bursts (write_tick): the
  // first in arrival order gives the response and, as the address, the store's first active
  // body element (the model's, element order) with a byte strobed in that burst.

  // Once per cycle, after the AXI monitor: gives each write burst whose W beats are all sent,
  // in AW order, to the oldest committed store with element bytes not yet strobed. The LSU
  // sends the writes of stores in program order (AW and W in order; a store's walk ends with
  // its last record before the next store's first), and the write strobes of a store are
  // exactly its active body elements' bytes ("WSTRB from mask and bounds"; every element is
  // written once, overlapping ones by their own element writes), so the byte counts tell where
  // one store's bursts end and the next store's begin, whatever the addresses. A strobed byte
  // that is no unwritten element byte of that store is an error (after it, bursts cannot be
  // attributed and are not). A burst without a strobed byte writes nothing and reports no bus
  // error.
  function void write_tick();
    while (axi_mon.wfull.size() != 0) begin
      axi_wr_rec r = axi_mon.wfull.pop_front();
      sb_ent e;
      if (wr_attr_off || r.strb_byte.size() == 0) continue;
      if (st_q.size() == 0) begin
        tb_log::error($sformatf(
                      "write burst %0d (AW %h..%h, ID %0d) strobes %0d bytes: no committed %s",
                      r.n,
                      r.lo,
                      r.hi,
                      r.id,
                      r.strb_byte.size(),
                      "store has element bytes left to write"
                      ));
        wr_attr_off = 1;
        continue;
      end
      e = st_q[0];
      foreach (r.strb_byte[i]) begin
        longint unsigned a = r.strb_byte[i];
        if (!e.st_left.exists(a)) begin
          tb_log::error($sformatf(
                        {
                          "write burst %0d (AW %h..%h, ID %0d) strobes byte %h, which is no ",
                          "active element byte left to write of the oldest store with writes ",
                          "left, %s (%0d of its bytes left)"
                        },
                        r.n,
                        r.lo,
                        r.hi,
                        r.id,
                        a,
                        e.sprint(),
                        e.st_nleft
                        ));
          wr_attr_off = 1;
          break;
        end
        if (e.st_left[a] == 1) e.st_left.delete(a);
        else e.st_left[a]--;
        e.st_nleft--;
      end
      if (wr_attr_off) continue;
      r.owner = longint'(e.seq);
      n_wr_burst++;
      tb_log::debug($sformatf(
                    "write burst %0d (AW %h..%h, ID %0d, %0d strobed bytes from %h) of %s",
                    r.n,
                    r.lo,
                    r.hi,
                    r.id,
                    r.strb_byte.size(),
                    r.strb_byte[0],
                    e.sprint()
                    ));
      if (e.st_nleft == 0) void'(st_q.pop_front());
    end
    prune_werr();
  endfunction

  // The store's first active body element, in element order, with a byte strobed in burst r.
  local function longint unsigned first_elem_in(sb_ent e, axi_wr_rec r);
    bit strobed[longint unsigned];
    foreach (r.strb_byte[i]) strobed[r.strb_byte[i]] = 1;
    foreach (e.st_elem[i]) begin
      for (int unsigned b = 0; b < e.st_eb; b++) begin
        if (strobed.exists(e.st_elem[i] + longint'(b))) return e.st_elem[i];
      end
    end
    return '1;
  endfunction

  // Errored write responses of bursts that no store still waiting for its event issued can
  // belong to no event (a store reports its first one only); nor can those of bursts that
  // were not attributed.
  local function void prune_werr();
    for (int j = 0; j < axi_mon.werr.size(); j++) begin
      bit keep = 0;
      if (axi_mon.werr[j].rec.owner >= 0) begin
        foreach (bus_exp[i]) begin
          if (bus_exp[i].is_store && longint'(bus_exp[i].seq) == axi_mon.werr[j].rec.owner) begin
            keep = 1;
          end
        end
      end
      if (!keep) begin
        axi_mon.werr.delete(j);
        j--;
      end
    end
  endfunction

  local function void check_store_buserr(sb_ent e, pip_pkg::pip_buserr_t b);
    int k = -1;
    longint unsigned a = '1;
    foreach (axi_mon.werr[j]) begin
      if (axi_mon.werr[j].rec.owner == longint'(e.seq)) begin
        k = j;
        break;
      end
    end
    if (k < 0) begin
      tb_log::error($sformatf(
                    "bus-error event of %s (address %h): no errored write response seen %s",
                    e.sprint(),
                    b.addr,
                    wr_attr_off ? "(write bursts not attributed)" : "for a write burst of it"
                    ));
      return;
    end
    a = first_elem_in(e, axi_mon.werr[k].rec);
    if (longint'(b.addr) != a || b.resp != axi_mon.werr[k].resp || !b.write) begin
      tb_log::error($sformatf(
                    {
                      "bus-error event of %s: address %h response %0d write %0d, its first ",
                      "errored burst %0d (AW %h..%h): %h %0d 1"
                    },
                    e.sprint(),
                    b.addr,
                    b.resp,
                    b.write,
                    axi_mon.werr[k].rec.n,
                    axi_mon.werr[k].lo,
                    axi_mon.werr[k].hi,
                    a,
                    axi_mon.werr[k].resp
                    ));
    end else begin
      n_bus_ok++;
      if (a != axi_mon.werr[k].lo) n_bus_st_ofs++;
    end
    axi_mon.werr.delete(k);
  endfunction

  function void on_buserr(pip_pkg::pip_buserr_t b);
    int i = -1;
    sb_ent e;
    n_bus_evt++;
    foreach (bus_exp[j]) begin
      if (bus_exp[j].disp.pc == b.pc) begin
        i = j;
        break;
      end
    end
    if (i < 0) begin
      tb_log::error($sformatf(
                    {
                      "bus-error event (address %h, response %0d, write %0d, PC %h) for no ",
                      "instruction the model reports with a bus error"
                    },
                    b.addr,
                    b.resp,
                    b.write,
                    b.pc
                    ));
      return;
    end
    e = bus_exp[i];
    bus_exp.delete(i);
    if (e.is_store) begin
      check_store_buserr(e, b);
      prune_werr();
      return;
    end
    if (longint'(b.addr) != e.berr_addr || longint'(b.resp) != e.berr_resp ||
        longint'(b.write) != e.berr_write) begin
      tb_log::error($sformatf(
                    "bus-error event of %s: address %h response %0d write %0d, model %h %0d %0d",
                    e.sprint(),
                    b.addr,
                    b.resp,
                    b.write,
                    e.berr_addr,
                    e.berr_resp,
                    e.berr_write
                    ));
    end else begin
      n_bus_ok++;
    end
  endfunction

  // Once per cycle: an instruction whose event is more than its grace late.
  function void bus_tick();
    for (int j = 0; j < bus_exp.size(); j++) begin
      longint unsigned grace = longint'(BUS_GRACE);
      if (bus_exp[j].is_store) grace += longint'(cfg.lat_max) + longint'(pip_cfg_pkg::WR_BURSTS);
      if (bus_exp[j].cpl_cyc != 0 && cyc > bus_exp[j].cpl_cyc + grace) begin
        tb_log::error($sformatf(
                      {
                        "no bus-error event for %s within %0d cycles of its completion (model: ",
                        "address %h)"
                      },
                      bus_exp[j].sprint(),
                      grace,
                      bus_exp[j].berr_addr
                      ));
        bus_exp.delete(j);
        j--;
      end
    end
  endfunction

  // ---- ordering handshake: safety when granted, and a bounded wait once it may proceed
  virtual function void on_ord(bit store, pip_pkg::pip_tag_t tag, bit ready);
    bit stores_done = 1;
    bit may = 0;
    foreach (ib[i]) if (ib[i].is_store) stores_done = 0;
    if (ready) begin
      n_ord++;
      if (!stores_done || axi.wr_outstanding() != 0) begin
        tb_log::error($sformatf(
                      {
                        "ordering: scalar %s after tag %0d proceeds before older vector stores ",
                        "are acknowledged"
                      },
                      store ? "store" : "load",
                      tag
                      ));
      end
      if (store && axi.rd_outstanding() != 0) begin
        tb_log::error($sformatf(
                      {
                        "ordering: scalar store after tag %0d proceeds before older vector loads ",
                        "have their data"
                      },
                      tag
                      ));
      end
      ord_ok_cycles = 0;
      // Every older vector access is done: no AW (and for a store no AR) may follow until the
      // host dispatches a younger vector store (load).
      fence_wr = 1;
      fence_wr_n = axi.n_wr;
      if (store) begin
        fence_rd   = 1;
        fence_rd_n = axi.n_rd;
      end
      return;
    end
    may = ib.size() == 0 && ex.size() == 0 && axi.wr_outstanding() == 0 &&
          (!store || axi.rd_outstanding() == 0);
    ord_ok_cycles = may ? ord_ok_cycles + 1 : 0;
    if (ord_ok_cycles > 2) begin
      tb_log::error($sformatf(
                    {
                      "ordering: scalar %s after tag %0d not released %0d cycles after it may ",
                      "proceed"
                    },
                    store ? "store" : "load",
                    tag,
                    ord_ok_cycles
                    ));
      ord_ok_cycles = 0;
    end
  endfunction

  // ---- memory idle and quiesce
  virtual function void on_status(bit mem_idle, bit quiesce_req, bit quiesce_ack, bit disp_ready);
    if (fence_wr && axi.n_wr != fence_wr_n) begin
      tb_log::error("ordering: an older vector store wrote after a scalar access was released");
      fence_wr = 0;
    end
    if (fence_rd && axi.n_rd != fence_rd_n) begin
      tb_log::error("ordering: an older vector load read after a scalar store was released");
      fence_rd = 0;
    end
    if (mem_idle) begin
      int unsigned n_ib = 0;
      int unsigned n_ex = 0;
      foreach (ib[i]) if (ib[i].is_mem && ib[i].disp_cyc < cyc) n_ib++;
      if (!cfg.ports_only) foreach (ex[i]) if (ex[i].is_mem && ex[i].sb_id < 0) n_ex++;
      if (n_ib != 0 || n_ex != 0 || axi.rd_outstanding() != 0 || axi.wr_outstanding() != 0 ||
          xl.outstanding() != 0) begin
        tb_log::error($sformatf(
                      {
                        "o_mem_idle high with %0d uncommitted and %0d unissued memory ",
                        "instructions, %0d AXI reads, %0d AXI writes, %0d translations outstanding"
                      },
                      n_ib,
                      n_ex,
                      axi.rd_outstanding(),
                      axi.wr_outstanding(),
                      xl.outstanding()
                      ));
      end
    end
    if (quiesce_ack) begin
      n_quiesce_ack++;
      if (!prev_qreq) tb_log::error("o_quiesce_ack without a request in the previous cycle");
      if (ib.size() != 0 || ex.size() != 0 || axi.rd_outstanding() != 0 ||
          axi.wr_outstanding() != 0) begin
        tb_log::error(
            $sformatf(
            "o_quiesce_ack with %0d instructions in the IB, %0d executing", ib.size(), ex.size()));
      end
    end
    if (prev_qreq && disp_ready) tb_log::error("o_disp_ready high during a quiesce request");
    prev_qreq = quiesce_req;
  endfunction

  // ---- end of test
  function void final_check();
    longint unsigned pg[$];
    longint unsigned apg[$];
    bit seen[longint unsigned];
    int unsigned nbad = 0;
    if (ib.size() != 0 || ex.size() != 0) begin
      tb_log::error(
          $sformatf(
          "end of test with %0d uncommitted and %0d uncompleted instructions", ib.size(), ex.size()
          ));
    end
    foreach (bus_exp[j]) begin
      tb_log::error($sformatf("end of test: no bus-error event for %s", bus_exp[j].sprint()));
    end
    if (!wr_attr_off) begin
      foreach (st_q[j]) begin
        tb_log::error($sformatf(
                      "end of test: %0d active element bytes of %s were never strobed",
                      st_q[j].st_nleft,
                      st_q[j].sprint()
                      ));
      end
    end
    if (cfg.ports_only) tb_log::info("port-only mode: the final VRF is not compared");
    for (int r = 0; r < (cfg.ports_only ? 0 : 32); r++) begin
      for (int g = 0; g < pip_pkg::EGS_PER_REG; g++) begin
        for (int l = 0; l < pip_pkg::NLANES; l++) begin
          int k = (r * pip_pkg::EGS_PER_REG + g) * pip_pkg::NLANES + l;
          longint unsigned got = shadow.exists(k) ? shadow[k] : 64'd0;
          longint unsigned exp = pip_model_dpi_pkg::pip_model_vreg_word(h, r, g, l);
          if (got != exp && nbad++ < 4) begin
            tb_log::error($sformatf(
                          "final VRF v%0d EG %0d lane %0d: %h, model %h", r, g, l, got, exp));
          end
        end
      end
    end
    for (int i = 0; i < pip_model_dpi_pkg::pip_model_mem_num_pages(h); i++) begin
      longint unsigned p = pip_model_dpi_pkg::pip_model_mem_page(h, i);
      pg.push_back(p);
      seen[p] = 1;
    end
    axi.mem.pages(apg);
    foreach (apg[i]) if (!seen.exists(apg[i])) pg.push_back(apg[i]);
    nbad = 0;
    foreach (pg[i]) begin
      for (longint unsigned a = pg[i] << 12; a < (pg[i] + 1) << 12; a += 8) begin
        longint unsigned exp = pip_model_dpi_pkg::pip_model_mem_read64(h, a);
        longint unsigned got = 0;
        for (int j = 0; j < 8; j++) got |= longint'(axi.mem.read8(a + longint'(j))) << (8 * j);
        if (got != exp && nbad++ < 4) begin
          tb_log::error($sformatf("final memory at %h: %h, model %h", a, got, exp));
        end
      end
    end
    tb_log::info($sformatf(
                 {
                   "scoreboard: %0d commits, %0d completions, %0d VRF writes, %0d resolutions ",
                   "checked, %0d partial, %0d illegal, %0d bus-error instructions (%0d events, ",
                   "%0d equal to the model, %0d store events not at their burst's start), ",
                   "%0d write bursts given to their store, ",
                   "%0d ordering grants, %0d quiesce acks, %0d resets, ",
                   "%0d memory pages compared; corner cases: %0d loads killed with their reads ",
                   "returning, %0d partial completions after VRF writes, %0d indexed stores with ",
                   "duplicate indices (%0d with reordered write responses), %0d scalar FP ",
                   "responses while a vector FP instruction with flags ran"
                 },
                 n_commit,
                 n_cpl,
                 n_wr,
                 n_resol_chk,
                 n_partial,
                 n_illegal,
                 n_buserr,
                 n_bus_evt,
                 n_bus_ok,
                 n_bus_st_ofs,
                 n_wr_burst,
                 n_ord,
                 n_quiesce_ack,
                 n_reset,
                 pg.size(),
                 n_flush_ld_rd,
                 n_partial_wr,
                 n_dup_st,
                 n_dup_st_reord,
                 n_sreq_mid
                 ));
  endfunction
endclass : scoreboard
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
