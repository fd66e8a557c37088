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
// Element (strided) accesses: their ordering range is everything (any older live access of
// the other kind orders against them). Each element transfer is narrow: AxADDR = the
// element's physical address, AxLEN = 0, AxSIZE = EEW, in element order; a device element
// read comes after commit (and, masked, once the load is issued and the oldest executing
// instruction). W beats follow their AW (none before its AW handshake, in AW order); the
// beat of an element write has WLAST, WSTRB = exactly the element's bytes at its offset in
// the beat, and the element's data from the model's register file.
// Indexed accesses are element accesses at base + zext(index); their element writes to one
// address keep element order (AW order is checked) and share the page's AWID, so a later
// duplicate index wins whatever order the slave returns B responses of different IDs in
// (n_b_reorder counts responses that overtook an older outstanding write's).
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
    int unsigned     beats;   // W beats still due
    bit              narrow;
    int unsigned     idx;     // element index of a narrow write
    longint unsigned addr;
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
    if (v.arvalid && v.arready) take_ar(longint'(v.araddr), int'(v.arlen), int'(v.arsize), v.arid);
    if (v.rvalid && v.rready) take_r(v.rid, v.rlast);
    if (v.awvalid && v.awready) take_aw(longint'(v.awaddr), int'(v.awlen), int'(v.awsize), v.awid);
    if (v.wvalid && v.wready) take_w(v.wdata, v.wstrb, v.wlast);
    if (v.bvalid && v.bready) take_b(v.bid, v.bresp);
  endfunction

  local function void take_ar(longint unsigned a, int unsigned len, int unsigned size,
                              logic [pip_pkg::AXI_ID_W-1:0] id);
    lsu_ent x = null;
    out_t o;
    int unsigned beats = 0;
    ctx.n_ar++;
    foreach (ctx.mems[i]) begin
      lsu_ent m = ctx.mems[i];
      if (m.store || !m.decoded || m.no_more || m.n_addr >= m.bursts.size()) continue;
      // A killed load takes at most the AR that was valid in its kill cycle; a later AR of
      // the same address belongs to a younger load (a re-dispatched instance, for example).
      if (m.killed && ar_valid_since > m.kill_cyc) begin
        m.no_more = 1;
        continue;
      end
      if (burst_match(m, a, len, size)) begin
        x = m;
        break;
      end
      if (m.killed) begin
        m.no_more = 1;
        continue;
      end
      tb_log::error(
          $sformatf(
          "lsu: AR %h len %0d size %0d; the next read of %s is %s", a, len, size, m.name(), bstr(m)
          ));
      return;
    end
    if (x == null) begin
      tb_log::error($sformatf("lsu: AR %h len %0d belongs to no load", a, len));
      return;
    end
    if (x.killed && ctx.cyc >= x.kill_cyc) x.no_more = 1;  // the AR held in its kill cycle
    if (x.bursts[x.n_addr].narrow) begin
      ctx.n_nar++;
      if (x.indexed) ctx.n_ix_nar++;
      if (x.bursts[x.n_addr].dev) begin
        ctx.n_nar_dev++;
        if (!x.committed) begin
          tb_log::error($sformatf(
                        "lsu: element read %h of %s to a device page before commit", a, x.name()));
        end else if (!x.vm && (!x.issued || !oldest_executing(x))) begin
          tb_log::error($sformatf(
                        "lsu: masked element read %h of %s to a device page %s",
                        a,
                        x.name(),
                        "before it is issued and the oldest executing instruction (v0 not final)"
                        ));
        end
      end
    end else if (!x.bursts[x.n_addr].grp && !x.pg_idem[x.bursts[x.n_addr].page] && !x.committed) begin
      tb_log::error($sformatf("lsu: AR %h of %s to a device page before commit", a, x.name()));
    end
    foreach (ctx.mems[i]) begin
      lsu_ent s = ctx.mems[i];
      if (s.uid >= x.uid) break;
      if (!s.store || s.killed) continue;
      if (!s.decoded) begin
        tb_log::error($sformatf("lsu: AR of %s before the older %s was accepted", x.name(), s.name()
                      ));
      end else if (s.n_resp < s.bursts.size() && overlap(s, x)) begin
        tb_log::error($sformatf(
                      "lsu: AR %h of %s while the older overlapping %s has %0d of %0d %s",
                      a,
                      x.name(),
                      s.name(),
                      s.n_resp,
                      s.bursts.size(),
                      "write responses"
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

  local function void take_r(logic [pip_pkg::AXI_ID_W-1:0] id, bit last);
    if (r_beats == 0) r_first = ctx.cyc;
    r_beats++;
    r_last = ctx.cyc;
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

  local function void take_aw(longint unsigned a, int unsigned len, int unsigned size,
                              logic [pip_pkg::AXI_ID_W-1:0] id);
    lsu_ent x = null;
    out_t   o;
    wdesc_t d;
    ctx.n_aw++;
    foreach (ctx.mems[i]) begin
      lsu_ent m = ctx.mems[i];
      if (!m.store || !m.issued || m.n_addr >= m.bursts.size()) continue;
      x = m;
      break;
    end
    if (x == null || !burst_match(x, a, len, size)) begin
      if (x == null)
        tb_log::error($sformatf("lsu: AW %h len %0d belongs to no issued store", a, len));
      else
        tb_log::error($sformatf(
                      "lsu: AW %h len %0d size %0d; the next write of %s is %s",
                      a,
                      len,
                      size,
                      x.name(),
                      bstr(
                          x
                      )
                      ));
      return;
    end
    d.owner = x;
    d.beats = len + 1;
    d.narrow = x.bursts[x.n_addr].narrow;
    d.idx = x.bursts[x.n_addr].idx;
    d.addr = a;
    w_due.push_back(d);
    if (d.narrow) ctx.n_naw++;
    if (d.narrow && x.indexed) begin
      ctx.n_ix_naw++;
      if (x.aw_seen.exists(a)) ctx.n_ix_dup++;
      x.aw_seen[a] = 1;
    end
    foreach (ctx.mems[i]) begin
      lsu_ent l = ctx.mems[i];
      if (l.uid >= x.uid) break;
      if (l.store || l.killed || !l.decoded) continue;
      if (l.n_resp < l.bursts.size() && overlap(l, x)) begin
        tb_log::error($sformatf(
                      "lsu: AW %h of %s while the older overlapping %s has %0d of %0d %s",
                      a,
                      x.name(),
                      l.name(),
                      l.n_resp,
                      l.bursts.size(),
                      "reads complete"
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
    if (d.narrow) begin
      lsu_ent x = d.owner;
      int unsigned nb = 1 << x.e;
      int unsigned ofs = int'(d.addr & (DB - 1));
      logic [pip_pkg::AXI_STRB_W-1:0] exp_strb = '0;
      logic [63:0] ed = x.elem_data(d.idx);
      bit bad = !last;
      for (int unsigned b = 0; b < nb; b++) begin
        exp_strb[ofs+b] = 1'b1;
        if (data[8*(ofs+b)+:8] !== ed[8*b+:8]) bad = 1;
      end
      if (strb != exp_strb) bad = 1;
      if (bad) begin
        tb_log::error($sformatf(
                      "lsu: W of element %0d of %s at %h: WSTRB %h WLAST %0d data %h; %s %h, %s %h",
                      d.idx,
                      x.name(),
                      d.addr,
                      strb,
                      last,
                      data,
                      "expected WSTRB",
                      exp_strb,
                      "WLAST 1, element",
                      ed
                      ));
      end
      ctx.n_nw_checked++;
    end
    if (--w_due[0].beats == 0) void'(w_due.pop_front());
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
