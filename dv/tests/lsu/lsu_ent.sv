// lsu_ent: one dispatched instruction of the LSU bench, from dispatch to retirement: its
// program item, tag, decoded record, speculation and execution state, the reference model's
// result, and what the LSU specification lets the bench expect of it (doc/units/lsu.rst):
// the span and pages, the AXI4 bursts ("Run-ahead reads", "Store back end"), the VRF word
// range of its EG micro-ops and the byte enables of its result tokens. Physical pages are
// taken from the translation table at dispatch (the table only changes when a fault is
// repaired, and that flushes every younger instruction; with an element access in flight the
// host waits for the LSU to be idle before it changes the table, as the host interface's
// sfence.vma rule requires, because element accesses translate again after commit).
// An element (strided or indexed) access keeps, instead of bursts, the list of the elements it
// must move (bursts[] with narrow = 1, one record per element): a load the aligned elements of
// [vstart, evl) on ok pages (before commit; at commit only the active ones below the resolved
// vl), a store the active elements of [vstart, vl) of the issued vl. The transfers that move
// them are not fixed one per element (architecture "Vector LSU": the elements of one aligned
// beat in one transfer, consecutive beats of a page in one burst): lsu_axi attributes every
// transfer to the access and marks the elements it carries (el_cov), and checks its shape.
// Mask and store data come from the reference model's register file at commit (the
// architectural state before the instruction).
// An indexed access (vluxei/vloxei/vsuxei/vsoxei) is an element access whose element i is at
// base + zext(index element i) (RISC-V "V" Vector Extension 1.0, section 7.6; doc/units/lsu.rst:
// indexed accesses run on the element machinery). Its index values are taken from the bench's
// register file once every older writer of the index words has written them (learn_index), the
// state the LSU must read; its element addresses and expected transfers follow from them.
// A unit-stride or fault-only-first segment access (nf != 0; doc/units/lsu.rst, "Segment
// accesses") is a span access over NF * EEW bytes per segment whose EG micro-ops step (j, f):
// EG j of every field group f = 0 .. NF - 1 in turn, word (vd + f * max(1, EMUL)) * EGS_PER_REG
// + j, with the byte enables of the one-field case for EG j; vstart, vl and the trap element
// count segments.
// A strided or indexed segment access (nf != 0; LSU specification, "Segment accesses",
// "Strided and indexed segments") is an element access whose element is a whole segment of
// NF * EEW bytes at base + i * stride or base + zext(index[i]). Its element lists hold pieces:
// PPS = 2 entries per segment, piece 2i + h (h = 0, 1) being the bytes of segment i in the h-th
// aligned 16-beat block it touches (a second piece of no bytes when it touches one), each on
// its own page; a misaligned segment is one piece that is not ok. Pieces take the place of
// elements in the transfer rules (a piece is read or written by one INCR burst at its first
// beat, AxSIZE = log2(DLEN/8), of its beats; its bytes only are strobed), and the EG micro-ops,
// byte enables, vstart and the trap element are those of unit-stride segments. One-field
// element accesses have one piece per element (PPS = 1): piece i is element i.
class lsu_ent;
  typedef struct {
    longint unsigned addr;    // physical address of the first beat (beat aligned); narrow:
                              // the element's physical address
    int unsigned     len;     // beats - 1
    bit              page;    // page of the window: 0 or 1
    bit              narrow;  // single-element transfer of an element access
    int unsigned     idx;     // narrow: element index
    bit              dev;     // narrow: device page (loads: read after commit only)
  } burst_t;

  typedef logic [pip_pkg::VLEN-1:0] vreg_t;

  static int unsigned next_uid = 0;
  localparam int unsigned DB = pip_pkg::DLEN_BYTES;
  localparam int unsigned LG_DB = $clog2(DB);
  localparam int unsigned EGS = pip_pkg::EGS_PER_REG;

  int unsigned               uid;
  host_item                  it;  // null for a filler (non-memory) instruction
  int                        prog_idx;
  pip_pkg::pip_tag_t         tag;
  bit                        filler;
  bit                        store;
  bit                        mask_acc;
  bit                        elem;  // strided or indexed access: element by element
  bit                        fof;  // fault-only-first load
  bit                        fof_stall;  // the host holds dispatch until it is resolved
  bit                        hold_back;  // the host flushes it once all its reads are back
  longint unsigned           stride;
  longint unsigned           disp_cyc;

  // IB and front end
  bit                        sent_dec;
  bit                        decoded;
  pip_pkg::pip_dec_t         dec;
  bit                        at_lsu;
  bit                        resolved;
  pip_pkg::pip_resol_t       res;
  longint unsigned           res_cyc;
  bit                        committed;
  bit                        killed;
  longint unsigned           kill_cyc;
  bit                        checked;  // resolution compared with the model

  // Execution
  bit                        alloc;  // left the IB (scoreboard entry allocated)
  longint unsigned           alloc_cyc;
  bit                        issued;  // LSU issue handshake done
  pip_pkg::pip_sbid_t        sb_id;
  bit                        done;
  bit                        retired;
  longint unsigned           done_at;  // filler: completes at this cycle
  longint unsigned           done_cyc;

  // Reference model
  longint unsigned           seq;
  bit                        m_trap;
  bit                        m_partial;
  int unsigned               m_cause;
  longint unsigned           m_tval;
  int unsigned               m_elem;
  bit                        m_buserr;
  bit                        m_buserr_write;
  int unsigned               m_buserr_resp;
  longint unsigned           m_buserr_addr;

  // Snapshot and span
  int unsigned               e;  // log2 element bytes
  longint unsigned           base;
  int unsigned               vs;
  int unsigned               evl;
  bit                        vm;
  bit                        vma;
  int unsigned               vd;
  int unsigned               nf;  // fields (segments: nf field of the encoding + 1; else 1)
  int unsigned               fgw;  // words of one field group: max(1, EMUL) * EGS
  bit                        empty;
  bit                        misal;
  longint unsigned           vpn0;
  bit                        two_pages;
  int unsigned               s_lo;
  int unsigned               e_rel;
  bit                        pg_ok                                                             [2];
  bit                        pg_idem                                                           [2];
  longint unsigned           pg_ppn                                                            [2];
  // Element access, per piece of [0, evl) (see the header; one-field: per element): physical
  // address, aligned and on an ok page, idempotent page, bytes (segments: 0 for an absent
  // second piece), byte offset of the piece in its segment
  longint unsigned           el_pa                                                             [$];
  bit                        el_ok                                                             [$];
  bit                        el_idem                                                           [$];
  int unsigned               el_nb                                                             [$];
  int unsigned               el_so                                                             [$];
  // Indexed access: index register and EEW, the index values of [0, evl) and the register-file
  // words they came from (word * NLANES + lane), element write addresses so far
  bit                        indexed;  // elem is set too
  bit                        ordered;  // vloxei, vsoxei
  int unsigned               ie;  // log2 index element bytes
  int unsigned               vs2;
  bit                        ix_known;  // index values taken from the register file
  bit                        ix_waited;  // an older writer of the index was in flight
  longint unsigned           ixv                                                               [$];
  longint unsigned           ix_words[int unsigned];
  bit                        aw_seen[longint unsigned];
  bit                        el_known                                                          [$];
  // Index chaining: first cycle in which every older writer had written the first index word
  // while the access waited for it at the LSU, and the first index read request after it
  bit                        ix_lo_wait;
  bit                        ix_rdy_seen;
  bit                        ix_rdy_at_lsu;
  longint unsigned           ix_rdy_cyc;
  bit                        ix_rq_seen;
  longint unsigned           ix_rq_cyc;
  // Element access: per element of [0, evl), carried by a transfer (loads: read by an AR;
  // stores: strobed in a W beat), and taken by an AW whose beats are not all sent; transfers
  // and beats attributed to it. el_pass: element of a dense store passed by a group burst's AW
  // (active or not: a group burst writes every beat of its elements whatever the mask)
  bit                        el_cov                                                            [$];
  bit                        el_rsv                                                            [$];
  bit                        el_pass                                                           [$];
  int unsigned               n_xfer;
  int unsigned               n_xbeats;
  // Element load outside the dense stride class (segment loads included): the piece its load
  // access walk is at (the pieces below it have had their slots: a read or zero slots)
  int unsigned               rd_pc;
  // Model state before the instruction, taken at commit: v0 and the store's source words
  bit                        have_snap;
  vreg_t                     v0c;
  longint unsigned           src[int unsigned];

  // Issue payload; vl_eff: evl until resolution, then the trap element or evl, then vl
  int unsigned               vl_eff;
  int unsigned               vl_iss;
  bit                        vta_iss;
  bit                        partial;

  // AXI bursts expected, and progress
  burst_t                    bursts                                                            [$];
  int unsigned               n_addr;  // AR or AW handshakes attributed so far
  int unsigned               n_resp;  // RLAST or B received
  int unsigned               n_wlast;  // writes whose last W beat was sent
  bit                        no_more;  // killed: no further burst may start (except a held AR)
  int unsigned               w_beats;

  // VRF word ranges (absolute words) and progress
  bit                        wr_valid;
  int unsigned               wr_lo;
  int unsigned               wr_hi;
  int unsigned               wr_ptr;
  bit                        rd_valid;
  int unsigned               rd_lo;
  int unsigned               rd_hi;
  int unsigned               rd_ptr;
  // EG range [j_lo, j_hi] of the body inside a field group; index in (j, f) order of the next
  // load token word (wr_k) and store data read (rd_k); wr_ptr and rd_ptr are their words
  int unsigned               j_lo;
  int unsigned               j_hi;
  int unsigned               wr_k;
  int unsigned               rd_k;
  bit                        hz_pass[int unsigned];  // words whose hazard check passed
  int unsigned               next_word;  // next token word (loads)
  bit                        got_last;
  int unsigned               n_tok;

  // Bus-error event; write bursts answered with an error (address, response)
  longint unsigned           err_aw                                                            [$];
  logic                [1:0] err_resp                                                          [$];
  bit                        buserr_seen;
  longint unsigned           buserr_addr;
  int unsigned               buserr_resp;
  bit                        buserr_write;

  function new();
    uid = next_uid++;
    nf  = 1;
    fgw = pip_pkg::VRF_WORDS;
  endfunction

  function string name();
    if (filler) return $sformatf("[%0d tag %0d filler]", uid, tag);
    return $sformatf("[%0d tag %0d %s pc %h]", uid, tag, it.name, it.disp.pc);
  endfunction

  // Snapshot fields, span and pages (front end "Accept" and "Span").
  function void setup();
    logic [1:0] mop = it.disp.insn[27:26];
    logic [4:0] umop = it.disp.insn[24:20];
    store = it.disp.insn[6:0] == pip_isa_pkg::OPC_STORE_FP;
    mask_acc = mop == pip_isa_pkg::MOP_UNIT && umop == pip_isa_pkg::UMOP_MASK;
    indexed = mop == pip_isa_pkg::MOP_IDX_UNORD || mop == pip_isa_pkg::MOP_IDX_ORD;
    ordered = mop == pip_isa_pkg::MOP_IDX_ORD;
    elem = mop == pip_isa_pkg::MOP_STRIDED || indexed;
    vs2 = int'(it.disp.insn[24:20]);
    case (it.disp.insn[14:12])
      pip_isa_pkg::MW_E8: ie = 0;
      pip_isa_pkg::MW_E16: ie = 1;
      pip_isa_pkg::MW_E32: ie = 2;
      default: ie = 3;
    endcase
    fof = !store && mop == pip_isa_pkg::MOP_UNIT && umop == pip_isa_pkg::UMOP_FOF;
    stride = it.disp.opb;
    base = it.disp.opa;
    vs = int'(it.disp.vstart);
    vm = it.disp.insn[25];
    vma = it.disp.vtype.vma;
    vd = int'(it.disp.insn[11:7]);
    nf = (mop != pip_isa_pkg::MOP_UNIT || (umop != pip_isa_pkg::UMOP_WHOLE && !mask_acc)) ?
        int'(it.disp.insn[31:29]) + 1 : 1;
  endfunction

  // Bytes of n segments (elements of a one-field access).
  function longint unsigned seg_bytes(int unsigned n);
    return (longint'(n) * longint'(nf)) << e;
  endfunction

  // A strided or indexed segment access.
  function bit seg_elem();
    return elem && nf > 1;
  endfunction

  // Pieces per element (segment) in the element lists, and the first piece of element i.
  function int unsigned pps();
    return seg_elem() ? 2 : 1;
  endfunction

  function int unsigned pc(int unsigned i);
    return i * pps();
  endfunction

  // Element (segment) of piece p.
  function int unsigned seg_of(int unsigned p);
    return p / pps();
  endfunction

  // Beats of piece p minus one (its burst's AxLEN).
  function int unsigned pc_blen(int unsigned p);
    longint unsigned dbm = longint'(DB) - 1;
    return int'(((el_pa[p] & dbm) + longint'(el_nb[p]) - 1) >> LG_DB);
  endfunction

  // Word of the k-th EG micro-op of the body in (j, f) order.
  function int unsigned nth_word(int unsigned k);
    return vd * EGS + (k % nf) * fgw + j_lo + k / nf;
  endfunction

  function int unsigned n_words();
    return nf * (j_hi - j_lo + 1);
  endfunction

  // Whether word w is the word of a body micro-op k >= from_k.
  function bit pending_word(int unsigned w, int unsigned from_k);
    int unsigned rel;
    int unsigned f;
    int unsigned j;
    if (w < vd * EGS) return 0;
    rel = w - vd * EGS;
    f   = rel / fgw;
    j   = rel % fgw;
    if (f >= nf || j < j_lo || j > j_hi) return 0;
    return (j - j_lo) * nf + f >= from_k;
  endfunction

  // EG index inside its field group of body word w.
  function int unsigned eg_of(int unsigned w);
    return (w - vd * EGS) % fgw;
  endfunction

  // Called when the decoded record is known: EEW, evl and the span.
  function void set_dec(pip_pkg::pip_dec_t d, xlate_table tbl);
    longint unsigned s;
    longint unsigned el;
    dec = d;
    decoded = 1;
    e = int'(d.eew_vd);
    evl = int'(d.evl);
    // One-field accesses: a single group of all the words the body may span.
    if (nf > 1) fgw = (int'(d.emul_vd) > 0) ? (EGS << int'(d.emul_vd)) : EGS;
    else fgw = pip_pkg::VRF_WORDS;
    empty = vs >= evl;
    if (elem) begin
      // An indexed access waits for its index values (learn_index); an empty one needs none.
      if (indexed && !empty && !ix_known) begin
        vl_eff = evl;
        bursts.delete();
        return;
      end
      ix_known = indexed;
      set_elements(tbl);
      return;
    end
    misal = (base & ((64'd1 << e) - 1)) != 0;
    s = base + seg_bytes(vs);
    el = base + seg_bytes(evl) - 1;
    vpn0 = s >> 12;
    s_lo = int'(s & 64'hFFF);
    two_pages = !empty && ((el >> 12) != vpn0);
    e_rel = empty ? s_lo : int'(el - (vpn0 << 12));
    for (int p = 0; p < 2; p++) begin
      pip_pkg::pip_xrsp_t r = tbl.lookup(vpn0 + longint'(p), store);
      pg_ok[p]   = !empty && !misal && (p == 0 || two_pages) && !r.page_fault && !r.access_fault;
      pg_idem[p] = r.idempotent;
      pg_ppn[p]  = longint'(r.ppn);
    end
    vl_eff = evl;
    if (!store) make_bursts(s_lo, e_rel, !empty && !misal);
    else make_bursts(s_lo, e_rel, !empty && !misal);
  endfunction

  // Element access: element addresses and pages; the expected transfers before commit (loads:
  // every aligned element on an ok page, device ones tentatively; stores: every such element
  // of [vstart, evl), the mask not yet known).
  function void set_elements(xlate_table tbl);
    longint unsigned amask = (64'd1 << e) - 1;
    int unsigned sb = nf << e;  // bytes of a segment (one-field: of an element)
    while (el_cov.size() < pc(
        evl
    )) begin
      el_cov.push_back(0);
      el_rsv.push_back(0);
      el_pass.push_back(0);
    end
    misal = 0;
    two_pages = 0;
    pg_ok[0] = 0;
    pg_ok[1] = 0;
    el_pa.delete();
    el_ok.delete();
    el_idem.delete();
    el_nb.delete();
    el_so.delete();
    for (int unsigned i = 0; i < evl; i++) begin
      longint unsigned va = elem_va(i);
      bit known = !indexed || (i < el_known.size() && el_known[i]);
      bit mis = (va & amask) != 0;
      int unsigned done_b = 0;
      for (int unsigned h = 0; h < pps(); h++) begin
        longint unsigned pa_v = va + longint'(done_b);
        pip_pkg::pip_xrsp_t r = tbl.lookup(pa_v >> 12, store);
        // bytes up to the end of the segment or of the aligned 16-beat block (16 * DB bytes)
        longint unsigned blk_left = (longint'(DB) * 16) - (pa_v & (longint'(DB) * 16 - 1));
        int unsigned nb = sb - done_b;
        if (!mis && longint'(nb) > blk_left) nb = int'(blk_left);
        el_ok.push_back(known && !mis && nb != 0 && !r.page_fault && !r.access_fault);
        el_idem.push_back(r.idempotent);
        el_pa.push_back((longint'(r.ppn) << 12) | (pa_v & 64'hFFF));
        el_nb.push_back(nb);
        el_so.push_back(done_b);
        done_b += nb;
      end
    end
    vl_eff = evl;
    make_elem(evl, 0);
  endfunction

  function longint unsigned elem_va(int unsigned i);
    if (indexed) return base + ((i < ixv.size()) ? ixv[i] : 0);
    return base + longint'(i) * stride;
  endfunction

  // Words of the index register group that hold elements [vstart, evl): [lo, hi]; 0 if none.
  function bit index_words(output int unsigned lo, output int unsigned hi);
    lo = 0;
    hi = 0;
    if (!indexed || vs >= evl) return 0;
    lo = vs2 * EGS + ((vs << ie) >> LG_DB);
    hi = vs2 * EGS + (((evl - 1) << ie) >> LG_DB);
    return 1;
  endfunction

  // Words of the whole index register group (from the decoded EMUL of the index operand).
  function int unsigned ix_group_words();
    int emul = int'(dec.emul_vs2);
    return (emul > 0) ? (EGS << emul) : EGS;
  endfunction

  // Whether this instruction may write a VRF word of [lo, hi] (a load; before its decode, any).
  function bit may_write(int unsigned lo, int unsigned hi);
    int unsigned a;
    int unsigned b;
    if (filler || killed || store) return 0;
    if (!decoded) return 1;
    if (vs >= evl) return 0;
    a = vd * EGS + ((vs << e) >> LG_DB);
    b = vd * EGS + (nf - 1) * fgw + (((evl - 1) << e) >> LG_DB);
    return a <= hi && lo <= b;
  endfunction

  // Word of the index register group that holds index element i.
  function int unsigned ix_word(int unsigned i);
    return vs2 * EGS + (i << ie) / DB;
  endfunction

  // Index values of [0, evl) from register-file words vrf (the state the instruction must
  // read), for the elements whose index word is final (rdy: every older writer of it has
  // written it; all words when rdy is empty), then the element addresses and expected
  // transfers. Index operands chain on their writer, so the LSU may read the first index words
  // before the later ones are written; ix_known is set when every index value is taken.
  // Elements below vstart are not accessed; their index values are recorded as read.
  function void learn_index(const ref logic [63:0] vrf[pip_pkg::VRF_WORDS][pip_pkg::NLANES],
                            input xlate_table tbl, input bit rdy[int unsigned]);
    bit all = 1;
    while (ixv.size() < evl) begin
      ixv.push_back(0);
      el_known.push_back(0);
    end
    for (int unsigned i = 0; i < evl; i++) begin
      int unsigned gb = i << ie;
      int unsigned w = ix_word(i);
      int unsigned l = (gb % DB) / 8;
      logic [63:0] d = (w < pip_pkg::VRF_WORDS) ? vrf[w][l] : '0;
      if (el_known[i]) continue;
      if (rdy.size() != 0 && !rdy.exists(w) && i >= vs) begin
        all = 0;
        continue;
      end
      d = d >> (8 * (gb % 8));
      if (ie < 3) d = d & ((64'd1 << (8 << ie)) - 1);
      ixv[i] = d;
      el_known[i] = 1;
      if (i >= vs && w < pip_pkg::VRF_WORDS) ix_words[w*pip_pkg::NLANES+l] = vrf[w][l];
    end
    ix_known = all;
    set_elements(tbl);
  endfunction

  // Required elements not yet carried by a transfer (span accesses: bursts not yet started).
  function bit xfer_left();
    if (!elem) return n_addr < bursts.size();
    if (indexed && !empty && !ix_known) return 1;
    foreach (bursts[i]) if (!el_cov[bursts[i].idx]) return 1;
    return 0;
  endfunction

  // The access still has memory traffic to do or to receive.
  function bit mem_pending();
    return xfer_left() || n_resp < n_addr;
  endfunction

  // Element i is required (in bursts[]).
  function bit required(int unsigned i);
    foreach (bursts[k]) if (bursts[k].idx == i) return 1;
    return 0;
  endfunction

  // The LSU specification's dense stride class (strided, stride 2^ls with EEW <= 2^ls <= DB
  // bytes, base a multiple of EEW).
  function bit dense_class();
    int ls = -1;
    if (!elem || indexed || nf > 1 || (base & ((longint'(1) << e) - 1)) != 0) return 0;
    for (int k = 0; k < 64; k++) if (stride == (longint'(1) << k)) ls = k;
    return ls >= int'(e) && ls <= $clog2(pip_pkg::DLEN_BYTES);
  endfunction

  // Physical byte range [lo, hi] of element i.
  function void el_range(int unsigned i, output longint unsigned lo, output longint unsigned hi);
    lo = el_pa[i];
    hi = el_pa[i] + longint'(el_nb[i]) - 1;
  endfunction

  function bit active(int unsigned i);
    return vm || (have_snap && i < pip_pkg::VLEN && v0c[i]);
  endfunction

  // Piece p belongs to an active element (segment).
  function bit pc_active(int unsigned p);
    return active(seg_of(p));
  endfunction

  // Element transfers of [vstart, vl_lim); masked: only active elements (mask known). Indices
  // i are pieces (one-field accesses: elements).
  function void make_elem(int unsigned vl_lim, bit masked);
    bursts.delete();
    for (int unsigned i = pc(vs); i < pc(vl_lim) && i < pc(evl); i++) begin
      burst_t b;
      if (!el_ok[i]) continue;
      if (masked && !pc_active(i)) continue;
      b.addr = el_pa[i];
      b.len = seg_elem() ? pc_blen(i) : 0;
      b.page = 0;
      b.narrow = 1;
      b.idx = i;
      b.dev = !el_idem[i];
      bursts.push_back(b);
    end
  endfunction

  // Element load at commit: the elements it must read are the active ones below the resolved
  // vl (device elements are read only then; reads of other elements of idempotent pages are
  // allowed, not required).
  function void commit_elem_load();
    make_elem(vl_res(), 1);
  endfunction

  // The resolved vl: the trap element, or evl.
  function int unsigned vl_res();
    return (resolved && res.kind == pip_pkg::RESOL_TRAP) ? int'(res.elem) : evl;
  endfunction

  // Aligned elements of [vstart, evl) on ok pages whose bytes lie in the physical range
  // [lo, hi] (transfers of an element load may carry any of them).
  function bit el_in(longint unsigned lo, longint unsigned hi, bit any_dev);
    for (int unsigned i = pc(vs); i < pc(evl); i++) begin
      longint unsigned a;
      longint unsigned b;
      if (!el_ok[i] || (!any_dev && !el_idem[i])) continue;
      el_range(i, a, b);
      if (a >= lo && b <= hi) return 1;
    end
    return 0;
  endfunction

  // A masked element load with an element on an ok device page below the resolved vl: the
  // LSU decides that element's read (or zero slot) only when v0 is final, so the load stays
  // pending for the ordering handshake until then even when every expected read is back.
  function bit masked_device_wait();
    int unsigned vr = vl_res();
    if (store || !elem || vm) return 0;
    for (int unsigned i = pc(vs); i < pc(vr) && i < pc(evl); i++) begin
      if (el_ok[i] && !el_idem[i]) return 1;
    end
    return 0;
  endfunction

  // Model state before the instruction (at commit): v0 and, for a store, its source words.
  function void snapshot(int mh);
    have_snap = 1;
    for (int unsigned g = 0; g < EGS; g++) begin
      for (int unsigned l = 0; l < pip_pkg::NLANES; l++) begin
        v0c[(g*pip_pkg::NLANES+l)*64+:64] =
            pip_model_dpi_pkg::pip_model_vreg_word(mh, 0, int'(g), int'(l));
      end
    end
    src.delete();
    if (store && vs < evl) begin
      int unsigned lo = vd * EGS + ((vs << e) >> LG_DB);
      int unsigned hi = vd * EGS + (nf - 1) * fgw + (((evl - 1) << e) >> LG_DB);
      for (int unsigned w = lo; w <= hi && w < pip_pkg::VRF_WORDS; w++) begin
        for (int unsigned l = 0; l < pip_pkg::NLANES; l++) begin
          src[w*pip_pkg::NLANES+l] =
              pip_model_dpi_pkg::pip_model_vreg_word(mh, int'(w / EGS), int'(w % EGS), int'(l));
        end
      end
    end
  endfunction

  // The 2^e bytes of store element i from the source snapshot (in the low bits).
  function logic [63:0] elem_data(int unsigned i);
    int unsigned gb = i << e;
    int unsigned w = vd * EGS + gb / DB;
    int unsigned l = (gb % DB) / 8;
    int unsigned k = w * pip_pkg::NLANES + l;
    logic [63:0] d = src.exists(k) ? src[k] : 'x;
    d = d >> (8 * (gb % 8));
    if (e < 3) d = d & ((64'd1 << (8 << e)) - 1);
    return d;
  endfunction

  // Byte o of the bytes of segment i (field o >> e of field group o >> e, byte o mod EEW of
  // its element i) from the source snapshot of a store.
  function logic [7:0] seg_byte(int unsigned i, int unsigned o);
    int unsigned f = o >> e;
    int unsigned gb = (i << e) + (o & ((1 << e) - 1));
    int unsigned w = vd * EGS + f * fgw + gb / DB;
    int unsigned l = (gb % DB) / 8;
    int unsigned k = w * pip_pkg::NLANES + l;
    logic [63:0] d = src.exists(k) ? src[k] : 'x;
    return d[8*(gb%8)+:8];
  endfunction

  // Bursts over the window bytes [lo, hi]: from the current beat to the end of the span or
  // of the aligned 16-beat block; beats of pages that are not ok get no burst.
  function void make_bursts(int unsigned lo, int unsigned hi, bit any);
    int unsigned cur;
    int unsigned last;
    int unsigned ofs;
    bursts.delete();
    if (!any) return;
    cur  = lo >> LG_DB;
    last = hi >> LG_DB;
    while (cur <= last) begin
      int unsigned blk_end = cur | 15;
      int unsigned fin = (last < blk_end) ? last : blk_end;
      int unsigned page = (cur * DB) >> 12;
      if (pg_ok[page]) begin
        burst_t b;
        ofs = (cur * DB) & 32'hFFF;
        b.addr = (pg_ppn[page] << 12) | longint'(ofs);
        b.len = fin - cur;
        b.page = page[0];
        b.narrow = 0;
        b.idx = 0;
        b.dev = 0;
        bursts.push_back(b);
      end
      cur = fin + 1;
    end
  endfunction

  // Issue payload known: store bursts and the VRF word ranges.
  function void set_issue(pip_pkg::pip_iss_t iss);
    int unsigned lo;
    int unsigned hi;
    vl_iss  = int'(iss.vl);
    vl_eff  = vl_iss;
    vta_iss = iss.vta;
    partial = iss.partial;
    if (vs < vl_iss) begin
      j_lo = (vs << e) >> LG_DB;
      j_hi = ((vl_iss - 1) << e) >> LG_DB;
      lo   = nth_word(0);
      hi   = vd * EGS + (nf - 1) * fgw + j_hi;
    end
    wr_k = 0;
    rd_k = 0;
    if (store) begin
      rd_valid = vs < vl_iss;
      rd_lo = lo;
      rd_hi = hi;
      rd_ptr = lo;
      if (elem) make_elem(vl_iss, 1);
      else if (vs < vl_iss) make_bursts(s_lo, s_lo + int'(seg_bytes(vl_iss - vs)) - 1, !misal);
      else bursts.delete();
    end else begin
      wr_valid = vs < vl_iss;
      wr_lo = lo;
      wr_hi = hi;
      wr_ptr = lo;
      next_word = lo;
    end
  endfunction

  function bit reads_v0();
    return !filler && !vm;
  endfunction

  function bit writes_v0();
    return !filler && !store && wr_valid && wr_lo < EGS;
  endfunction

  // The page of the window that holds physical address pa, or -1.
  function int page_of_pa(longint unsigned pa);
    for (int p = 0; p < 2; p++) if (pg_ok[p] && (pa >> 12) == pg_ppn[p]) return p;
    return -1;
  endfunction

  // Physical byte range [lo, hi] of the accessed span on page p (for ordering checks).
  function bit pa_range(int p, output longint unsigned lo, output longint unsigned hi);
    int unsigned whi;
    int unsigned plo = 4096 * p;
    int unsigned a;
    int unsigned b;
    if (!pg_ok[p]) return 0;
    if (store) begin
      if (vs >= vl_eff) return 0;
      whi = s_lo + int'(seg_bytes(vl_eff - vs)) - 1;
    end else begin
      whi = e_rel;
    end
    a = (s_lo > plo) ? s_lo : plo;
    b = (whi < plo + 4095) ? whi : plo + 4095;
    if (a > b) return 0;
    a -= plo;
    b -= plo;
    lo = (pg_ppn[p] << 12) | longint'(a);
    hi = (pg_ppn[p] << 12) | longint'(b);
    return 1;
  endfunction

  // Byte enables of the load EG token of group EG j (architecture "Writeback" and
  // "Write policy" of the reference model; a partial instruction changes nothing at or past
  // its trap element, tail included).
  function void exp_enables(int unsigned j, logic [pip_pkg::VLEN-1:0] v0,
                            output pip_pkg::pip_eg_be_t be_new, output pip_pkg::pip_eg_be_t be_one,
                            output logic [pip_pkg::NLANES-1:0] lane_we);
    be_new  = '0;
    be_one  = '0;
    lane_we = '0;
    for (int unsigned b = 0; b < DB; b++) begin
      int unsigned idx = (j * DB + b) >> e;
      bit body = idx >= vs && idx < vl_iss;
      bit tail = idx >= vl_iss;
      bit act = body && (vm || (idx < pip_pkg::VLEN && v0[idx]));
      bit one = (body && !act && vma) || (tail && !partial && (vta_iss || mask_acc));
      be_new[b/8][b%8] = act;
      be_one[b/8][b%8] = one;
      if (body || one) lane_we[b/8] = 1'b1;
    end
  endfunction
endclass : lsu_ent
