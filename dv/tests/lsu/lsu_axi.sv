// lsu_axi: checks of the LSU's AXI4 traffic against its instructions (doc/units/lsu.rst,
// "Run-ahead reads", "Store back end", "Ordering among vector accesses"; the slave agent and
// axi_monitor check the protocol itself). Every AR is attributed to the oldest load that
// still has bursts to read and must be its next expected burst (address, length); a killed
// load may still see the AR that was already valid in its kill cycle, nothing after. Device
// pages are read only after commit. Every AW must be the next expected burst of the oldest
// issued store. Ordering: no AR while an older, live store with an overlapping byte range
// waits for write responses; no AW while an older, live load with an overlapping range waits
// for read data. Writes to the same page share an AWID. At most RT_ENTRIES reads and
// WR_BURSTS writes are outstanding, and no more read beats than the read data buffer holds.
// Bursts have AxSIZE = log2(DLEN/8).
// Element (strided and indexed) accesses: their ordering range is everything (any older live
// access of the other kind orders against them). A load outside the dense stride class (an
// indexed load, a strided load of any other stride) reads each element by one narrow
// transfer along its load access walk, and a segment load each piece by one burst (below):
// those reads are attributed by the walk (the next piece in element order, see the segment
// part). The transfers of a dense strided load are not one per element (architecture "Vector
// LSU": the elements of one aligned beat in one transfer, consecutive beats of a page in one
// burst), so each is checked for its shape and attributed by
// the elements it carries (a transfer of AxSIZE other than the load's element size or a whole
// beat is not that load's: an older load's run-ahead read past its trap element may fall on a
// younger load's bytes): no transfer crosses 4 KiB (end from AxADDR, AxLEN, AxSIZE); a read
// of an idempotent page carries in every beat an aligned element of [vstart, evl) on an ok
// page of its load, and marks the elements whose bytes it covers as read; a read of a device
// page is one element (AxLEN = 0, AxSIZE = EEW, AxADDR = the element's address), the next
// element of the load in element order that is active and below the resolved vl, after
// commit (masked: once the load is issued and the oldest executing instruction), so no byte
// of a device page is read that the load does not ask for. A load's walk is over when a
// younger load's transfer comes (AR order is program order): it must have read every active
// element below its resolved vl by then. An AW of an element store starts at the next
// element in element order that no earlier AW took and takes the following elements while
// they lie in its range (a device page: that one element, AxLEN = 0, AxSIZE = EEW); each
// W beat has WSTRB exactly on whole taken elements of that beat (the active elements of
// [vstart, vl): no other byte) with their data from the model's register file, and WLAST on
// the burst's last beat; taken elements that no beat strobed are released at WLAST. An
// element access has moved its elements when every required element was carried.
// Indexed accesses are element accesses at base + zext(index); their element writes to one
// address keep element order (AW order is checked) and share the page's AWID, so a later
// duplicate index wins whatever order the slave returns B responses of different IDs in
// (n_b_reorder counts responses that overtook an older outstanding write's).
// Strided and indexed segment accesses move pieces (lsu_ent: the bytes of a segment in one
// aligned 16-beat block) in place of elements, and the LSU specification fixes their transfer
// shape ("Segment accesses", "Transfers"): every read and every write of such an access is one
// piece's INCR burst, AxADDR its first beat, AxLEN its beats - 1, AxSIZE log2(DLEN/8) (so a
// segment inside one aligned beat is one single-beat transfer), on device pages too; each W beat
// strobes exactly the piece's bytes in that beat, with their data (lsu_seg_axi). A segment
// load's reads follow its load access walk ("Element loads"), which gives every piece of
// [vstart, evl) its slots in element order: each ok piece of an idempotent page is read, active
// or not, also past the trap segment; an ok device piece waits for commit (masked: for v0 final)
// and is read only if active and below the resolved vl. So each read of a segment load must be
// the burst of the next piece of its walk (lsu_ent rd_pc), and as AR order is program order, a
// read of a younger load while an older segment load's walk has a piece left is an error, as is
// a read while it waits at a device piece or before its indices are known. The same walk
// model, with an element as the piece and its narrow read as the burst, attributes the reads
// of sparse one-field element loads.
class lsu_axi;
  localparam longint unsigned DB = longint'(pip_pkg::DLEN_BYTES);
  localparam int unsigned LG_DB = $clog2(pip_pkg::DLEN_BYTES);
  typedef struct {
    logic [pip_pkg::AXI_ID_W-1:0] id;
    longint unsigned              addr;
    int unsigned                  beats;
    lsu_ent                       owner;
  } out_t;
  typedef struct {
    lsu_ent          owner;
    int unsigned     beats;    // W beats still due
    int unsigned     n_beats;  // W beats of the burst
    bit              elem;     // a write of an element store
    int unsigned     k_lo;     // element store: the entries [k_lo, k_hi] of its bursts[] that
    int unsigned     k_hi;     // this AW took (element order); k_hi < k_lo: none
    longint unsigned addr;
    int unsigned     size;     // log2 bytes per beat
  } wdesc_t;

  lsu_ctx          ctx;
  out_t            rd_out         [$];
  out_t            wr_out         [$];
  wdesc_t          w_due          [$];  // AWs whose W beats are not all sent, in AW order
  longint unsigned ar_valid_since;
  bit              p_arvalid;
  // Read data channel statistics (benchmarks)
  longint unsigned r_beats;
  longint unsigned r_first;
  longint unsigned r_last;
  int unsigned     max_rd;
  // Reads outstanding (AR handshake to last beat) summed over the cycles from the first read
  // beat to the last one (benchmarks: bursts in flight)
  longint unsigned rd_sum;
  longint unsigned rd_sum_last;
  int unsigned     max_wr;
  int unsigned     max_rd_beats;
  int unsigned     n_b_reorder;

  function new(lsu_ctx c);
    ctx = c;
  endfunction

  function void reset();
    rd_out.delete();
    wr_out.delete();
    w_due.delete();
    p_arvalid = 0;
  endfunction

  static function bit overlap(lsu_ent a, lsu_ent b);
    longint unsigned alo;
    longint unsigned ahi;
    longint unsigned blo;
    longint unsigned bhi;
    if (a.elem || b.elem) return 1;  // element accesses: ordering range is everything
    for (int p = 0; p < 2; p++) begin
      if (!a.pa_range(p, alo, ahi)) continue;
      for (int q = 0; q < 2; q++) begin
        if (!b.pa_range(q, blo, bhi)) continue;
        if (alo <= bhi && blo <= ahi) return 1;
      end
    end
    return 0;
  endfunction

  local function bit burst_match(lsu_ent x, longint unsigned a, int unsigned len,
                                 int unsigned size);
    lsu_ent::burst_t b = x.bursts[x.n_addr];
    longint unsigned ofs = a & (DB - 1);
    if (b.narrow) return a == b.addr && len == 0 && size == x.e;
    if ((a & ~(DB - 1)) != b.addr || len != b.len || size != LG_DB) return 0;
    return ofs == 0 || (x.n_addr == 0 && ofs == (longint'(x.s_lo) & (DB - 1)));
  endfunction

  static function string bstr(lsu_ent x);
    lsu_ent::burst_t b = x.bursts[x.n_addr];
    if (b.narrow) return $sformatf("element %0d at %h size %0d", b.idx, b.addr, x.e);
    return $sformatf("%h len %0d", b.addr, b.len);
  endfunction

  function void sample ();
    virtual tb_axi_if v = ctx.avif;
    if (!ctx.cvif.rst_n) begin
      reset();
      return;
    end
    if (v.arvalid && !p_arvalid) ar_valid_since = ctx.cyc;
    p_arvalid = v.arvalid && !v.arready;
    if (v.arvalid && v.arready) begin
      int unsigned n_err = tb_log::errors;
      take_ar(longint'(v.araddr), int'(v.arlen), int'(v.arsize), v.arid);
      if (tb_log::errors != n_err) begin
        dump_loads(longint'(v.araddr), xfer_end(longint'(v.araddr), int'(v.arlen), int'(v.arsize)));
      end
    end
    if (v.rvalid && v.rready) take_r(v.rid, v.rlast);
    if (v.awvalid && v.awready) take_aw(longint'(v.awaddr), int'(v.awlen), int'(v.awsize), v.awid);
    if (v.wvalid && v.wready) take_w(v.wdata, v.wstrb, v.wlast);
    if (v.bvalid && v.bready) take_b(v.bid, v.bresp);
    if (r_beats != 0) rd_sum += longint'(rd_out.size());
  endfunction

  // Last byte of a transfer at a with len + 1 beats of 2^size bytes (INCR).
  static function longint unsigned xfer_end(longint unsigned a, int unsigned len,
                                            int unsigned size);
    longint unsigned bpb = longint'(1) << size;
    return (a & ~(bpb - 1)) + (longint'(len) + 1) * bpb - 1;
  endfunction

  local function void check_4k(string ch, longint unsigned a, int unsigned len, int unsigned size);
    if ((a >> 12) != (xfer_end(a, len, size) >> 12)) begin
      tb_log::error($sformatf(
                    "lsu: %s %h len %0d size %0d crosses a 4 KiB boundary", ch, a, len, size));
    end
  endfunction

  // Whether a read of [lo, hi] carries a required element of element load m not yet read.
  static function bit carries_new(lsu_ent m, longint unsigned lo, longint unsigned hi);
    foreach (m.bursts[k]) begin
      longint unsigned a;
      longint unsigned b;
      if (m.el_cov[m.bursts[k].idx]) continue;
      m.el_range(m.bursts[k].idx, a, b);
      if (a >= lo && b <= hi) return 1;
    end
    return 0;
  endfunction

  // Debug (+verbose): the state of every load the bench still tracks, and the pieces or
  // elements whose bytes lie in [lo, hi].
  function void dump_loads(longint unsigned lo, longint unsigned hi);
    if (!tb_log::verbose) return;
    foreach (ctx.mems[i]) begin
      lsu_ent m = ctx.mems[i];
      string  s = "";
      if (m.store || !m.decoded) continue;
      if (m.elem) begin
        for (int unsigned p = m.pc(m.vs); p < m.pc(m.evl); p++) begin
          longint unsigned a;
          longint unsigned b;
          if (p >= m.el_pa.size()) break;
          m.el_range(p, a, b);
          if (m.el_nb[p] == 0 || b < (lo & ~(DB - 1)) || a > (hi | (DB - 1))) continue;
          s = {
            s,
            $sformatf(
                " p%0d@%h+%0d ok%0d cov%0d req%0d",
                p,
                a,
                m.el_nb[p],
                m.el_ok[p],
                m.el_cov[p],
                m.required(
                    p
                )
            )
          };
        end
      end
      tb_log::debug($sformatf(
                    "  %s elem %0d killed %0d no_more %0d committed %0d left %0d ix %0d%s",
                    m.name(),
                    m.elem,
                    m.killed,
                    m.no_more,
                    m.committed,
                    m.xfer_left(),
                    m.ix_known,
                    s
                    ));
    end
  endfunction

  local function void take_ar(longint unsigned a, int unsigned len, int unsigned size,
                              logic [pip_pkg::AXI_ID_W-1:0] id);
    lsu_ent x = null;
    lsu_ent cand = null;
    bit gap = 0;  // an unfinished element load lies between cand and the load examined
    out_t o;
    int unsigned beats = 0;
    longint unsigned hi = xfer_end(a, len, size);
    ctx.n_ar++;
    check_4k("AR", a, len, size);
    foreach (ctx.mems[i]) begin
      lsu_ent m = ctx.mems[i];
      if (m.store || !m.decoded || m.no_more) continue;
      if (!m.elem && m.n_addr >= m.bursts.size()) continue;
      // A killed load takes at most the AR that was valid in its kill cycle; a later AR of
      // the same address belongs to a younger load (a re-dispatched instance, for example).
      if (m.killed && ar_valid_since > m.kill_cyc) begin
        m.no_more = 1;
        continue;
      end
      if (walked(m)) begin
        // a segment load or a sparse one-field element load: the next piece of its walk, or
        // nothing (AR order is program order: a younger load's read cannot pass it while it
        // has pieces left)
        bit wait_dev;
        int p;
        if (m.indexed && !m.empty && !m.ix_known) begin
          if (cand != null) break;
          tb_log::error($sformatf(
                        "lsu: AR %h len %0d size %0d while the older %s %s",
                        a,
                        len,
                        size,
                        m.name(),
                        "has not read its indices (its walk follows its resolution)"
                        ));
          return;
        end
        p = next_piece(m, wait_dev);
        if (p < 0) continue;
        if (!wait_dev && walk_xfer(m, p, a, len, size)) begin
          x = (cand != null && gap) ? cand : m;
          break;
        end
        if (m.killed) begin
          m.no_more = 1;
          continue;
        end
        if (cand != null) break;
        // (a string per case: a conditional of two literals pads the shorter one)
        if (wait_dev) begin
          tb_log::error($sformatf(
                        "lsu: AR %h len %0d size %0d while %s waits at its device piece %s",
                        a,
                        len,
                        size,
                        m.name(),
                        walk_str(
                            m, p
                        )
                        ));
        end else begin
          tb_log::error($sformatf(
                        "lsu: AR %h len %0d size %0d; the next read of %s is its piece %s",
                        a,
                        len,
                        size,
                        m.name(),
                        walk_str(
                            m, p
                        )
                        ));
        end
        return;
      end
      if (m.elem) begin
        // the oldest element load that this read carries a new element for
        // (reads come in program order: a younger load's read cannot pass an unfinished
        // older load, so a repeated read of cand's elements stays cand's); a read whose
        // AxSIZE is neither m's element size nor a whole beat is not m's
        bit shape = size == m.e || size == LG_DB;
        if (shape && carries_new(m, a, hi)) begin
          x = (cand != null && gap) ? cand : m;
          break;
        end
        if (shape && m.el_in(a, hi, 1)) begin
          // a read of elements read before (stride 0, equal indices, inactive elements):
          // m's while its walk is not over, else perhaps a younger load's
          if (m.xfer_left()) begin
            x = (cand != null && gap) ? cand : m;
            break;
          end
          if (cand == null) cand = m;
        end else if (cand != null && !m.killed && m.xfer_left()) begin
          gap = 1;
        end
        continue;
      end
      if (burst_match(m, a, len, size) && !(cand != null && gap)) begin
        x = m;
        break;
      end
      if (m.killed) begin
        m.no_more = 1;
        continue;
      end
      // a read of elements that an older element load read before (stride 0)
      if (cand != null) break;
      tb_log::error(
          $sformatf(
          "lsu: AR %h len %0d size %0d; the next read of %s is %s", a, len, size, m.name(), bstr(m)
          ));
      return;
    end
    if (x == null) x = cand;
    if (x == null) begin
      tb_log::error($sformatf("lsu: AR %h len %0d size %0d belongs to no load", a, len, size));
      return;
    end
    if (x.killed && ctx.cyc >= x.kill_cyc) x.no_more = 1;  // the AR held in its kill cycle
    walks_over(x);
    if (x.elem) begin
      elem_read(x, a, len, size);
    end else if (!x.pg_idem[x.bursts[x.n_addr].page] && !x.committed) begin
      tb_log::error($sformatf("lsu: AR %h of %s to a device page before commit", a, x.name()));
    end
    foreach (ctx.mems[i]) begin
      lsu_ent s = ctx.mems[i];
      if (s.uid >= x.uid) break;
      if (!s.store || s.killed) continue;
      if (!s.decoded) begin
        tb_log::error($sformatf("lsu: AR of %s before the older %s was accepted", x.name(), s.name()
                      ));
      end else if (s.mem_pending() && overlap(s, x)) begin
        tb_log::error($sformatf(
                      "lsu: AR %h of %s while the older overlapping %s has %0d of %0d %s",
                      a,
                      x.name(),
                      s.name(),
                      s.n_resp,
                      s.n_addr,
                      "write responses (or writes still to do)"
                      ));
      end
    end
    x.n_addr++;
    o.id = id;
    o.addr = a;
    o.beats = len + 1;
    o.owner = x;
    // Slots of killed loads are free at their kill: their beats still in flight do not count.
    foreach (rd_out[i]) begin
      if (!rd_out[i].owner.killed) beats += rd_out[i].beats;
      if (rd_out[i].id == id)
        tb_log::error($sformatf("lsu: ARID %0d reused while outstanding", id));
    end
    rd_out.push_back(o);
    tb_log::debug($sformatf("AR %h len %0d id %0d of %s", a, len, id, x.name()));
    beats += o.beats;
    if (rd_out.size() > max_rd) max_rd = rd_out.size();
    if (beats > max_rd_beats) max_rd_beats = beats;
    if (rd_out.size() > pip_cfg_pkg::RT_ENTRIES) begin
      tb_log::error(
          $sformatf(
          "lsu: %0d reads outstanding, read table has %0d", rd_out.size(), pip_cfg_pkg::RT_ENTRIES
          ));
    end
    if (beats > pip_cfg_pkg::RDB_BEATS) begin
      tb_log::error(
          $sformatf(
          "lsu: %0d read beats outstanding, read data buffer has %0d", beats, pip_cfg_pkg::RDB_BEATS
          ));
    end
  endfunction

  // A read of load x: the AR walks of older element loads are over. Each must have read every
  // element it must read (committed: final; uncommitted: a device element would have to wait
  // for its commit, and younger loads wait behind it). An uncommitted one that has elements
  // left is not closed (a repeated read of an older load's elements may be taken for x's).
  local function void walks_over(lsu_ent x);
    foreach (ctx.mems[i]) begin
      lsu_ent m = ctx.mems[i];
      if (m.uid >= x.uid) break;
      if (m.store || !m.elem || !m.decoded || m.no_more) continue;
      if (walked(m) && !m.killed) begin
        bit wait_dev;
        int p;
        m.no_more = 1;
        if (m.indexed && !m.empty && !m.ix_known) begin
          tb_log::error(
              $sformatf(
              "lsu: read of %s while the older %s has not read its indices", x.name(), m.name()));
          continue;
        end
        p = next_piece(m, wait_dev);
        if (p >= 0) begin
          string kind = "";
          if (!m.el_idem[p]) kind = " (device page)";
          tb_log::error($sformatf(
                        "lsu: read of %s while the older %s has not read its piece %0d (%s)%s",
                        x.name(),
                        m.name(),
                        p,
                        walk_str(
                            m, p
                        ),
                        kind
                        ));
        end
        continue;
      end
      if (m.killed || !m.xfer_left()) begin
        m.no_more = 1;
        continue;
      end
      if (m.committed) m.no_more = 1;
      foreach (m.bursts[k]) begin
        int unsigned q = m.bursts[k].idx;
        if (m.el_cov[q] || (!m.committed && !m.bursts[k].dev)) continue;
        tb_log::error($sformatf(
                      "lsu: read of %s while the older %s has not read its element %0d at %h%s",
                      x.name(),
                      m.name(),
                      q,
                      m.el_pa[q],
                      m.bursts[k].dev ? " (device page)" : ""
                      ));
        break;
      end
    end
  endfunction

  // A read of element load x over [a, end]: shape, device rules, elements carried.
  local function void elem_read(lsu_ent x, longint unsigned a, int unsigned len, int unsigned size);
    longint unsigned hi = xfer_end(a, len, size);
    longint unsigned bpb = longint'(1) << size;
    bit dev = 0;
    for (int unsigned i = x.pc(x.vs); i < x.pc(x.evl); i++) begin
      longint unsigned lo_i;
      longint unsigned hi_i;
      if (!x.el_ok[i] || x.el_idem[i]) continue;
      x.el_range(i, lo_i, hi_i);
      if ((lo_i >> 12) == (a >> 12)) dev = 1;
    end
    ctx.n_nar++;
    if (x.indexed) ctx.n_ix_nar++;
    x.n_xfer++;
    x.n_xbeats += len + 1;
    if (dev) begin
      int k0 = -1;
      ctx.n_nar_dev++;
      foreach (x.bursts[k]) begin
        if (!x.el_cov[x.bursts[k].idx] && x.bursts[k].dev) begin
          k0 = k;
          break;
        end
      end
      if (!x.committed) begin
        tb_log::error($sformatf("lsu: read %h of %s to a device page before commit", a, x.name()));
      end else if (!x.vm && (!x.issued || !oldest_executing(x))) begin
        tb_log::error($sformatf(
                      "lsu: masked read %h of %s to a device page %s",
                      a,
                      x.name(),
                      "before it is issued and the oldest executing instruction (v0 not final)"
                      ));
      end else if (walked(x)) begin
        walk_read(x, a, len, size);
      end else if (k0 < 0 || len != 0 || size != x.e || a != x.el_pa[x.bursts[k0].idx]) begin
        tb_log::error($sformatf(
                      "lsu: read %h len %0d size %0d of %s to a device page; %s%s",
                      a,
                      len,
                      size,
                      x.name(),
                      "expected one element, in element order, active and below the resolved vl: ",
                      (k0 < 0) ? "none is left" : $sformatf(
                          "element %0d at %h", x.bursts[k0].idx, x.el_pa[x.bursts[k0].idx]
                      )
                      ));
      end else begin
        x.el_cov[x.bursts[k0].idx] = 1;
      end
      return;
    end
    if (walked(x)) begin
      walk_read(x, a, len, size);
      return;
    end
    for (longint unsigned b = a & ~(bpb - 1); b <= hi; b += bpb) begin
      longint unsigned blo = (b < a) ? a : b;
      if (!x.el_in(blo, b + bpb - 1, 0)) begin
        tb_log::error($sformatf(
                      "lsu: read %h len %0d size %0d of %s: its beat at %h holds no element %s",
                      a,
                      len,
                      size,
                      x.name(),
                      b,
                      "of the load"
                      ));
        break;
      end
    end
    for (int unsigned i = x.pc(x.vs); i < x.pc(x.evl); i++) begin
      longint unsigned lo_i;
      longint unsigned hi_i;
      if (!x.el_ok[i]) continue;
      x.el_range(i, lo_i, hi_i);
      if (lo_i >= a && hi_i <= hi) x.el_cov[i] = 1;
    end
  endfunction

  // Loads whose reads the bench follows piece by piece along their load access walk: strided
  // and indexed segment loads, and one-field strided loads outside the dense stride class and
  // indexed loads, whose elements are single narrow reads (a piece is an element). Dense
  // strided loads move groups and are attributed by the elements they carry.
  static function bit walked(lsu_ent m);
    return m.elem && (m.seg_elem() || !m.dense_class());
  endfunction

  // The transfer (a, len, size) is the read of piece p of walked load m: a segment piece's
  // burst, or the element's narrow single-beat transfer (ARADDR its address, ARSIZE EEW).
  static function bit walk_xfer(lsu_ent m, int p, longint unsigned a, int unsigned len,
                                int unsigned size);
    if (m.seg_elem()) return lsu_seg_axi::piece_xfer(m, p, a, len, size);
    return a == m.el_pa[p] && len == 0 && size == m.e;
  endfunction

  static function string walk_str(lsu_ent m, int p);
    if (m.seg_elem()) return lsu_seg_axi::piece_str(m, p);
    return $sformatf("element %0d at %h size %0d", p, m.el_pa[p], m.e);
  endfunction

  // The piece a walked load's load access walk reads next, from rd_pc, or -1 when the walk
  // has none left (LSU specification, "Element loads", "Strided and indexed
  // segments"): the walk gives every piece of [vstart, evl) its slots in element order, a read
  // for an ok piece of an idempotent page (run-ahead, whatever the mask and the trap segment),
  // a zero slot for a piece that is not ok; an ok piece of a device page waits for the load's
  // commit and gets zero slots at or past the resolved vl; below it, a masked load waits until
  // it is issued and the oldest executing instruction (v0 final); the piece is read only if
  // active. wait_dev: the walk waits at that device piece and reads nothing before.
  local function int next_piece(lsu_ent m, output bit wait_dev);
    int unsigned p0 = (m.rd_pc > m.pc(m.vs)) ? m.rd_pc : m.pc(m.vs);
    wait_dev = 0;
    for (int unsigned p = p0; p < m.pc(m.evl) && p < m.el_ok.size(); p++) begin
      if (!m.el_ok[p]) continue;
      if (m.el_idem[p]) return int'(p);
      if (!m.committed) begin
        wait_dev = 1;
        return int'(p);
      end
      if (m.seg_of(p) >= m.vl_res()) continue;
      // v0 is final from the load's first cycle as the oldest executing instruction on, which
      // lasts until it retires
      if (!m.vm && !m.retired && (!m.issued || !oldest_executing(m))) begin
        wait_dev = 1;
        return int'(p);
      end
      if (m.required(p)) return int'(p);
    end
    return -1;
  endfunction

  // A read of walked load x (attributed by take_ar as the next piece of its walk, or by the
  // device rules): the piece its walk is at must be this read's.
  local function void walk_read(lsu_ent x, longint unsigned a, int unsigned len, int unsigned size);
    bit wait_dev;
    int p = next_piece(x, wait_dev);
    if (p < 0 || wait_dev || !walk_xfer(x, p, a, len, size)) begin
      tb_log::error($sformatf(
                    "lsu: read %h len %0d size %0d of %s is not the read of its next piece %s%s",
                    a,
                    len,
                    size,
                    x.name(),
                    "(in element order: a segment piece's INCR burst, an element's narrow read)",
                    (p < 0) ? ": none is left" : $sformatf(
                        ": %s", walk_str(x, p)
                    )
                    ));
      return;
    end
    x.el_cov[p] = 1;
    x.rd_pc = p + 1;
    if (x.seg_elem()) lsu_seg_axi::count(x, p, 0);
  endfunction

  local function void take_r(logic [pip_pkg::AXI_ID_W-1:0] id, bit last);
    if (r_beats == 0) r_first = ctx.cyc;
    r_beats++;
    r_last = ctx.cyc;
    rd_sum_last = rd_sum;
    foreach (rd_out[i]) begin
      if (rd_out[i].id == id) begin
        rd_out[i].beats--;
        if (last) begin
          rd_out[i].owner.n_resp++;
          rd_out.delete(i);
        end
        return;
      end
    end
    tb_log::error($sformatf("lsu: R beat of ID %0d with no read outstanding", id));
  endfunction

  // The scoreboard's oldest entry (allocated, not retired) is x.
  local function bit oldest_executing(lsu_ent x);
    foreach (ctx.alive[i]) if (ctx.alive[i].alloc) return ctx.alive[i] == x;
    return 0;
  endfunction

  // Element store m has a required element that no AW took and no W beat carried.
  static function int next_free(lsu_ent m);
    foreach (m.bursts[k]) begin
      int unsigned i = m.bursts[k].idx;
      if (!m.el_cov[i] && !m.el_rsv[i]) return k;
    end
    return -1;
  endfunction

  // Dense element store m (the LSU specification's dense stride class): its first element of
  // [vstart, vl) on an ok idempotent page that no group burst has passed yet, or -1. Every such
  // element, active or not, is moved by one group burst ("Store back end": a group burst is
  // written whatever the mask, with WSTRB 0 on beats without active elements).
  static function int next_grp(lsu_ent m);
    if (!m.dense_class()) return -1;
    for (int unsigned i = m.vs; i < m.vl_iss && i < m.evl; i++) begin
      if (m.el_ok[i] && m.el_idem[i] && !m.el_pass[i]) return i;
    end
    return -1;
  endfunction

  // Last element of the group of dense store m that starts at element i0: the elements from i0
  // to the end of its aligned 16-beat block, below vl ("Element address generator", "Groups").
  static function int unsigned grp_last(lsu_ent m, int unsigned i0);
    int unsigned lg_blk = LG_DB + 4;
    longint unsigned blk = m.el_pa[i0] >> lg_blk;
    int unsigned i = i0;
    while (i + 1 < m.vl_iss && i + 1 < m.evl && m.el_ok[i+1] && m.el_idem[i+1] &&
           (m.el_pa[i+1] >> lg_blk) == blk) begin
      i++;
    end
    return i;
  endfunction

  static function bit overlaps_el(lsu_ent m, int unsigned k_lo, int unsigned k, longint unsigned lo,
                                  longint unsigned hi);
    for (int unsigned q = k_lo; q < k; q++) begin
      longint unsigned a;
      longint unsigned b;
      m.el_range(m.bursts[q].idx, a, b);
      if (a <= hi && lo <= b) return 1;
    end
    return 0;
  endfunction

  local function void take_aw(longint unsigned a, int unsigned len, int unsigned size,
                              logic [pip_pkg::AXI_ID_W-1:0] id);
    lsu_ent x = null;
    out_t o;
    wdesc_t d;
    longint unsigned hi = xfer_end(a, len, size);
    ctx.n_aw++;
    check_4k("AW", a, len, size);
    foreach (ctx.mems[i]) begin
      lsu_ent m = ctx.mems[i];
      if (!m.store || !m.issued) continue;
      if (m.elem ? (next_free(m) < 0 && next_grp(m) < 0) : (m.n_addr >= m.bursts.size())) continue;
      x = m;
      break;
    end
    if (x == null) begin
      tb_log::error($sformatf("lsu: AW %h len %0d belongs to no issued store", a, len));
      return;
    end
    d.owner = x;
    d.beats = len + 1;
    d.n_beats = len + 1;
    d.elem = x.elem;
    d.addr = a;
    d.size = size;
    d.k_lo = 1;
    d.k_hi = 0;
    if (x.elem) begin
      int k0 = next_free(x);
      int g0 = next_grp(x);
      bit grp;
      bit idle = 0;
      longint unsigned lo0;
      longint unsigned hi0;
      int unsigned i0 = 0;
      if (k0 >= 0) begin
        i0 = x.bursts[k0].idx;
        x.el_range(i0, lo0, hi0);
      end
      // The next transfer in element order is a group burst when the store's next group starts
      // at or before its next active element (that one then lies in the group, or the group has
      // no active element).
      grp = g0 >= 0 && (k0 < 0 || g0 <= int'(i0));
      if (grp) begin
        // AWADDR the beat of the group's first element, AWLEN its beats - 1, AWSIZE log2(DB),
        // whatever the mask of its elements
        int unsigned gl = grp_last(x, g0);
        longint unsigned gb0 = x.el_pa[g0] >> LG_DB;
        int unsigned glen = int'((x.el_pa[gl] >> LG_DB) - gb0);
        if (a != (gb0 << LG_DB) || len != glen || size != LG_DB) begin
          tb_log::error($sformatf(
                        "lsu: AW %h len %0d size %0d of %s; its next group is elements %0d..%0d: %s",
                        a,
                        len,
                        size,
                        x.name(),
                        g0,
                        gl,
                        $sformatf(
                            "AW %h len %0d size %0d", gb0 << LG_DB, glen, LG_DB
                        )
                        ));
          return;
        end
        for (int unsigned i = g0; i <= gl; i++) x.el_pass[i] = 1;
        idle = k0 < 0 || int'(i0) > int'(gl);
      end
      if (!idle && x.seg_elem() && !lsu_seg_axi::piece_xfer(x, i0, a, len, size)) begin
        tb_log::error($sformatf(
                      "lsu: AW %h len %0d size %0d of %s; its next piece %0d (segment %0d) is %s",
                      a,
                      len,
                      size,
                      x.name(),
                      i0,
                      x.seg_of(
                          i0
                      ),
                      lsu_seg_axi::piece_str(
                          x, i0
                      )
                      ));
        return;
      end
      if (!idle && x.seg_elem()) lsu_seg_axi::count(x, i0, 1);
      if (!idle && !x.seg_elem() && (lo0 < a || hi0 > hi ||
                                     (x.bursts[k0].dev && (len != 0 || size != x.e || a != lo0)))
          ) begin
        tb_log::error($sformatf(
                      "lsu: AW %h len %0d size %0d of %s; its next element %0d is at %h%s",
                      a,
                      len,
                      size,
                      x.name(),
                      i0,
                      lo0,
                      x.bursts[k0].dev ? " on a device page (one element per write)" : ""
                      ));
        return;
      end
      if (idle) begin
        // A group burst without active elements: every beat WSTRB 0 (d.k_lo > d.k_hi)
        x.n_xfer++;
        ctx.n_naw++;
        ctx.n_grp_idle++;
      end else begin
        d.k_lo = k0;
        d.k_hi = k0;
        x.el_rsv[i0] = 1;
        for (
            int unsigned k = k0 + 1; k < x.bursts.size() && !x.bursts[k0].dev && !x.seg_elem(); k++
        ) begin
          int unsigned i = x.bursts[k].idx;
          longint unsigned lo_i;
          longint unsigned hi_i;
          x.el_range(i, lo_i, hi_i);
          if (x.el_cov[i] || x.el_rsv[i] || lo_i < a || hi_i > hi) break;
          if (overlaps_el(x, k0, k, lo_i, hi_i)) break;
          x.el_rsv[i] = 1;
          d.k_hi = k;
        end
        x.n_xfer++;
        ctx.n_naw++;
        if (x.indexed) begin
          ctx.n_ix_naw++;
          if (x.aw_seen.exists(a)) ctx.n_ix_dup++;
          x.aw_seen[a] = 1;
        end
      end
    end else if (!burst_match(x, a, len, size)) begin
      tb_log::error(
          $sformatf(
          "lsu: AW %h len %0d size %0d; the next write of %s is %s", a, len, size, x.name(), bstr(x)
          ));
      return;
    end
    w_due.push_back(d);
    foreach (ctx.mems[i]) begin
      lsu_ent l = ctx.mems[i];
      if (l.uid >= x.uid) break;
      if (l.store || l.killed || !l.decoded) continue;
      if (l.mem_pending() && overlap(l, x)) begin
        tb_log::error($sformatf(
                      "lsu: AW %h of %s while the older overlapping %s has %0d of %0d %s",
                      a,
                      x.name(),
                      l.name(),
                      l.n_resp,
                      l.n_addr,
                      "reads complete (or reads still to do)"
                      ));
      end
    end
    foreach (wr_out[i]) begin
      if ((wr_out[i].addr >> 12) == (a >> 12) && wr_out[i].id != id) begin
        tb_log::error($sformatf(
                      "lsu: AW %h ID %0d; an outstanding write to the same page has %s %0d",
                      a,
                      id,
                      "ID",
                      wr_out[i].id
                      ));
      end
    end
    x.n_addr++;
    o.id = id;
    o.addr = a;
    o.beats = len + 1;
    o.owner = x;
    wr_out.push_back(o);
    tb_log::debug($sformatf("AW %h len %0d id %0d of %s", a, len, id, x.name()));
    if (wr_out.size() > max_wr) max_wr = wr_out.size();
    if (wr_out.size() > pip_cfg_pkg::WR_BURSTS) begin
      tb_log::error($sformatf(
                    "lsu: %0d writes outstanding, limit %0d", wr_out.size(), pip_cfg_pkg::WR_BURSTS
                    ));
    end
  endfunction

  // A W beat: it belongs to the oldest AW whose beats are not all sent.
  local function void take_w(logic [pip_cfg_pkg::AXI_DATA_W-1:0] data,
                             logic [pip_pkg::AXI_STRB_W-1:0] strb, bit last);
    wdesc_t d;
    if (w_due.size() == 0) begin
      tb_log::error("lsu: W beat before its AW handshake");
      return;
    end
    d = w_due[0];
    if (d.elem && d.owner.seg_elem()) begin
      lsu_seg_axi::piece_beat(ctx, d.owner,
                              (d.k_lo <= d.k_hi) ? int'(d.owner.bursts[d.k_lo].idx) : -1, d.addr,
                              d.n_beats, d.n_beats - d.beats, data, strb, last);
    end else if (d.elem) begin
      elem_beat(d, data, strb, last);
    end
    if (--w_due[0].beats == 0) begin
      d.owner.n_wlast++;
      void'(w_due.pop_front());
    end
  endfunction

  // W beat of an element store's write d: WSTRB on whole elements that the AW took and that
  // lie in the beat, nothing else; the elements' data; WLAST on the last beat. At WLAST the
  // taken elements that no beat carried are released.
  local function void elem_beat(wdesc_t d, logic [pip_cfg_pkg::AXI_DATA_W-1:0] data,
                                logic [pip_pkg::AXI_STRB_W-1:0] strb, bit last);
    lsu_ent x = d.owner;
    int unsigned bi = d.n_beats - d.beats;
    longint unsigned bpb = longint'(1) << d.size;
    longint unsigned b0 = (d.addr & ~(bpb - 1)) + longint'(bi) * bpb;
    longint unsigned blo = (bi == 0) ? d.addr : b0;
    longint unsigned bhi = b0 + bpb - 1;
    logic [pip_pkg::AXI_STRB_W-1:0] exp_strb = '0;
    bit bad = last != (d.beats == 1);
    x.n_xbeats++;
    for (int unsigned k = d.k_lo; k <= d.k_hi && k < x.bursts.size(); k++) begin
      int unsigned i = x.bursts[k].idx;
      longint unsigned lo_i;
      longint unsigned hi_i;
      logic [63:0] ed = x.elem_data(i);
      int unsigned ofs;
      int unsigned nb = 1 << x.e;
      bit all = 1;
      bit any = 0;
      x.el_range(i, lo_i, hi_i);
      if (lo_i < blo || hi_i > bhi) continue;
      ofs = int'(lo_i & (DB - 1));
      for (int unsigned b = 0; b < nb; b++) begin
        if (strb[ofs+b]) any = 1;
        else all = 0;
      end
      if (!any) continue;
      if (!all) bad = 1;
      for (int unsigned b = 0; b < nb; b++) begin
        exp_strb[ofs+b] = 1'b1;
        if (data[8*(ofs+b)+:8] !== ed[8*b+:8]) bad = 1;
      end
      x.el_cov[i] = 1;
    end
    if (strb != exp_strb) bad = 1;
    if (bad) begin
      tb_log::error($sformatf(
                    "lsu: W beat %0d of %s's write %h (%0d beats): WSTRB %h WLAST %0d data %h; %s",
                    bi,
                    x.name(),
                    d.addr,
                    d.n_beats,
                    strb,
                    last,
                    data,
                    "expected WSTRB on whole active elements of the store in the beat, their data"
                    ));
    end
    ctx.n_nw_checked++;
    if (d.beats == 1) begin
      for (int unsigned k = d.k_lo; k <= d.k_hi && k < x.bursts.size(); k++) begin
        x.el_rsv[x.bursts[k].idx] = 0;
      end
    end
  endfunction

  local function void take_b(logic [pip_pkg::AXI_ID_W-1:0] id, logic [1:0] resp);
    foreach (wr_out[i]) begin
      if (wr_out[i].id == id) begin
        lsu_ent x = wr_out[i].owner;
        if (i != 0) n_b_reorder++;
        x.n_resp++;
        if (resp != 2'b00) begin
          x.err_aw.push_back(wr_out[i].addr);
          x.err_resp.push_back(resp);
        end
        wr_out.delete(i);
        return;
      end
    end
    tb_log::error($sformatf("lsu: B of ID %0d with no write outstanding", id));
  endfunction
endclass : lsu_axi
