// test_lsu_tagreuse_mon: port monitor of the tag reuse tests (test_lsu_tagreuse). It reads only
// the host interface and AXI4 ports of pip_top, right after each rising edge (the values of the
// cycle that ended), and records:
// - per dispatched instruction (by its PC, in dispatch order): tag, cycles of its dispatch,
//   resolution, commit, completion and kill, from the host interface's rules ("Instruction
//   tags", "Commit", "Flush": commits are in program order, a flush of tag F kills F and every
//   younger uncommitted instruction, a dispatch in the flush cycle is killed);
// - the ordering request: tag, store bit, first cycle presented and handshake cycle;
// - per address region (an instruction's byte range): from the AXI channels, the cycle in which
//   the last of its bytes was acknowledged by a write response (the B of the burst that strobed
//   it; AW and W in order, B in order per ID) and the cycle in which the last of its bytes
//   arrived on R (R in order per ID), the first AR and AW, the last W beat, and the bytes that
//   any write strobed.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_lsu_tagreuse_mon;
  typedef struct {
    longint unsigned   pc;
    pip_pkg::pip_tag_t tag;
    longint unsigned   disp;
    longint unsigned   resol;   // 0: none yet (cycle numbers start above 0)
    longint unsigned   commit;
    longint unsigned   cpl;
    longint unsigned   kill;
  } ins_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;  // last byte
    // byte -> 1 once strobed (wr), acknowledged (ack) or read (rd)
    bit wr[longint unsigned];
    bit ack[longint unsigned];
    bit rd[longint unsigned];
    longint unsigned first_aw;
    longint unsigned last_w;
    longint unsigned acked;  // cycle of the B that acknowledged its last byte
    longint unsigned first_ar;
    longint unsigned first_r;
    longint unsigned read;  // cycle of the R beat that brought its last byte
  } reg_t;

  typedef struct {
    logic [pip_pkg::AXI_ID_W-1:0] id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned beat;
    longint unsigned bytes[$];  // strobed bytes (writes)
  } burst_t;

  env e;
  ins_t ins[$];  // in dispatch order, killed ones included
  reg_t rg[$];
  burst_t aw[$];  // AW accepted, W beats not all seen
  burst_t wb[$];  // every W beat seen, B not yet
  burst_t ar[$];  // AR accepted, last R beat not yet
  int unsigned n_w_orphan;  // W beats without an AW
  int unsigned n_b_orphan;  // B without a burst of its ID
  int unsigned n_r_orphan;
  // Ordering request
  bit ord_seen;
  bit ord_store;
  pip_pkg::pip_tag_t ord_tag;
  longint unsigned ord_first;
  longint unsigned ord_hs;
  bit ord_prev;  // ord_valid in the cycle before

  function new(env en);
    e = en;
  endfunction

  // A region of n bytes at lo; returns its index.
  function int unsigned add_region(longint unsigned lo, longint unsigned n);
    reg_t r;
    r.lo = lo;
    r.hi = lo + n - 1;
    r.first_aw = 0;
    r.last_w = 0;
    r.acked = 0;
    r.first_ar = 0;
    r.first_r = 0;
    r.read = 0;
    rg.push_back(r);
    return rg.size() - 1;
  endfunction

  function int find_pc(longint unsigned pc);
    for (int i = ins.size() - 1; i >= 0; i--) if (ins[i].pc == pc) return i;
    return -1;
  endfunction

  local function int region_of(longint unsigned a);
    foreach (rg[i]) if (a >= rg[i].lo && a <= rg[i].hi) return i;
    return -1;
  endfunction

  // n bytes make region r whole
  local function bit region_full(int r, int unsigned n);
    return longint'(n) == longint'(rg[r].hi - rg[r].lo + 1);
  endfunction

  // A burst as its address handshake gives it (AW or AR), no beat seen yet.
  local static function burst_t new_burst(logic [pip_pkg::AXI_ID_W-1:0] id, longint unsigned addr,
                                          int unsigned len, int unsigned size);
    burst_t b;
    b.id   = id;
    b.addr = addr;
    b.len  = len;
    b.size = size;
    b.beat = 0;
    return b;
  endfunction

  // Byte address of beat k of an INCR burst.
  local static function longint unsigned beat_addr(burst_t b, int unsigned k);
    if (k == 0) return b.addr;
    return (b.addr & ~((longint'(1) << b.size) - 1)) + (longint'(k) << b.size);
  endfunction

  // ---- host interface
  local function void sample_host(longint unsigned cyc);
    virtual tb_host_if h = e.hvif;
    if (h.resol_valid) begin
      foreach (ins[i]) begin
        if (ins[i].tag == h.resol.tag && ins[i].resol == 0 && ins[i].kill == 0) begin
          ins[i].resol = cyc;
          break;
        end
      end
    end
    if (h.cpl_valid) begin
      foreach (ins[i]) begin
        if (ins[i].tag == h.cpl.tag && ins[i].cpl == 0 && ins[i].kill == 0) begin
          ins[i].cpl = cyc;
          break;
        end
      end
    end
    // Commit (the oldest uncommitted), then flush (older than any dispatch of this cycle)
    if (h.commit_valid) begin
      foreach (ins[i]) begin
        if (ins[i].commit == 0 && ins[i].kill == 0) begin
          ins[i].commit = cyc;
          break;
        end
      end
    end
    if (h.flush_valid) begin
      bit hit = 0;
      foreach (ins[i]) begin
        if (ins[i].commit != 0 || ins[i].kill != 0) continue;
        if (ins[i].tag == h.flush_tag) hit = 1;
        if (hit) ins[i].kill = cyc;
      end
    end
    if (h.disp_valid && h.disp_ready && !h.flush_valid) begin
      ins_t x;
      x.pc = longint'(h.disp.pc);
      x.tag = h.disp_tag;
      x.disp = cyc;
      x.resol = 0;
      x.commit = 0;
      x.cpl = 0;
      x.kill = 0;
      ins.push_back(x);
    end
    if (h.ord_valid && !ord_prev) begin
      ord_seen  = 1;
      ord_store = h.ord_store;
      ord_tag   = h.ord_tag;
      ord_first = cyc;
      ord_hs    = 0;
    end
    if (h.ord_valid && h.ord_ready && ord_hs == 0) ord_hs = cyc;
    ord_prev = h.ord_valid;
  endfunction

  // ---- AXI4
  local function void sample_axi(longint unsigned cyc);
    virtual tb_axi_if a = e.avif;
    if (a.awvalid && a.awready) begin
      int r = region_of(longint'(a.awaddr));
      aw.push_back(new_burst(a.awid, longint'(a.awaddr), int'(a.awlen), int'(a.awsize)));
      if (r >= 0 && rg[r].first_aw == 0) rg[r].first_aw = cyc;
    end
    if (a.wvalid && a.wready) begin
      if (aw.size() == 0) begin
        n_w_orphan++;
      end else begin
        longint unsigned ba = beat_addr(aw[0], aw[0].beat);
        longint unsigned lane0 = ba & ~(longint'(pip_pkg::AXI_STRB_W) - 1);
        for (int unsigned j = 0; j < pip_pkg::AXI_STRB_W; j++) begin
          longint unsigned x = lane0 + longint'(j);
          int r;
          if (!a.wstrb[j]) continue;
          aw[0].bytes.push_back(x);
          r = region_of(x);
          if (r >= 0) begin
            rg[r].wr[x]  = 1;
            rg[r].last_w = cyc;
          end
        end
        aw[0].beat++;
        if (aw[0].beat > aw[0].len) wb.push_back(aw.pop_front());
      end
    end
    if (a.bvalid && a.bready) begin
      int k = -1;
      foreach (wb[i]) begin
        if (wb[i].id == a.bid) begin
          k = i;
          break;
        end
      end
      if (k < 0) begin
        n_b_orphan++;
      end else begin
        foreach (wb[k].bytes[j]) begin
          int r = region_of(wb[k].bytes[j]);
          if (r < 0) continue;
          rg[r].ack[wb[k].bytes[j]] = 1;
          if (rg[r].acked == 0 && region_full(r, rg[r].ack.num())) rg[r].acked = cyc;
        end
        wb.delete(k);
      end
    end
    if (a.arvalid && a.arready) begin
      int r = region_of(longint'(a.araddr));
      ar.push_back(new_burst(a.arid, longint'(a.araddr), int'(a.arlen), int'(a.arsize)));
      if (r >= 0 && rg[r].first_ar == 0) rg[r].first_ar = cyc;
    end
    if (a.rvalid && a.rready) begin
      int k = -1;
      foreach (ar[i]) begin
        if (ar[i].id == a.rid) begin
          k = i;
          break;
        end
      end
      if (k < 0) begin
        n_r_orphan++;
      end else begin
        longint unsigned ba = beat_addr(ar[k], ar[k].beat);
        longint unsigned nb = longint'(1) << ar[k].size;
        longint unsigned end_b = (ba & ~(nb - 1)) + nb;
        for (longint unsigned x = ba; x < end_b; x++) begin
          int r = region_of(x);
          if (r < 0) continue;
          if (rg[r].first_r == 0) rg[r].first_r = cyc;
          rg[r].rd[x] = 1;
          if (rg[r].read == 0 && region_full(r, rg[r].rd.num())) rg[r].read = cyc;
        end
        ar[k].beat++;
        if (ar[k].beat > ar[k].len) ar.delete(k);
      end
    end
  endfunction

  function void sample (longint unsigned cyc);
    sample_host(cyc);
    sample_axi(cyc);
  endfunction

  function int unsigned strobed(int unsigned r);
    return rg[r].wr.num();
  endfunction
endclass : test_lsu_tagreuse_mon
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
