// lsu_coal_chk: rate checks of coalesced element accesses over the element accesses that
// completed (architecture "Vector LSU": strided and indexed accesses put the elements that fall
// into one aligned beat into one transfer and consecutive beats of one page into one burst;
// index operands chain on their writer like any other operand). lsu_axi attributes every
// transfer and beat to its access (n_xfer, n_xbeats); here, per access whose elements do not
// overlap and lie on idempotent pages, of the class the test selects (dense: a strided access
// with a positive power-of-two stride from EEW to DLEN/8 bytes and a base that is a multiple of
// EEW, the LSU specification's dense stride class; sparse: every other strided or indexed
// access, for which the architecture's rule holds as well):
// - beats: at most the number of distinct aligned beats (DLEN/8 bytes) that hold elements it
//   may move (a load: the aligned elements of [vstart, evl) on ok pages, which it may read
//   ahead whatever the mask; a store: its elements of [vstart, vl) on ok pages, as a group
//   burst of the dense class writes every beat of its elements, with WSTRB 0 where none is
//   active);
// - transfers: at most the number of runs of those beats in element order, a run being beats
//   that follow each other upwards in one page and one aligned 16-beat block (a repeated beat
//   stays in its run);
// and per indexed access that waited at the LSU for an older writer of its first index word:
// the cycles from the cycle in which that word became final (every older writer wrote it) to
// the access's first index read request are at most ix_chain_max (the chained consumer's
// start of the architecture's targets, "dependent starts <= 3 cycles", also the figure listed
// for the index writer's first EG write to the first index read).
class lsu_coal_chk;
  localparam longint unsigned DB = longint'(pip_pkg::DLEN_BYTES);
  typedef enum {
    RATE_DENSE,
    RATE_SPARSE,
    RATE_NONE
  } rate_e;
  lsu_ctx          ctx;
  rate_e           rate;
  int unsigned     ix_chain_max;
  // Results
  int unsigned     n_rate;  // accesses checked for their beats and transfers
  int unsigned     n_rate_fail;
  int unsigned     n_chain;  // indexed accesses whose chaining latency was measured
  int unsigned     n_chain_fail;
  int unsigned     chain_max;  // largest latency measured
  longint unsigned n_elems;  // elements and transfers of the checked accesses
  longint unsigned n_xfers;

  function new(lsu_ctx c, rate_e r);
    ctx = c;
    rate = r;
    ix_chain_max = 3;
    void'($value$plusargs("ix_chain_max=%d", ix_chain_max));
  endfunction

  // Elements of x that its transfers may carry, in element order, and whether they are
  // eligible for the rate check (no overlap, no device page).
  local function bit rate_elems(lsu_ent x, output int unsigned el[$]);
    longint unsigned seen[longint unsigned];
    int unsigned n = x.store ? x.vl_iss : x.evl;
    el.delete();
    if (x.seg_elem()) return 0;  // segments: one transfer per piece, checked by lsu_seg_axi
    for (int unsigned i = x.vs; i < n && i < x.evl; i++) if (x.el_ok[i]) el.push_back(i);
    foreach (el[k]) begin
      longint unsigned a = x.el_pa[el[k]] & ~((longint'(1) << x.e) - 1);
      if (!x.el_idem[el[k]] || seen.exists(a)) return 0;
      seen[a] = 1;
    end
    return el.size() != 0;
  endfunction

  // The LSU specification's dense stride class.
  static function bit dense(lsu_ent x);
    longint unsigned st = x.stride;
    int ls = -1;
    if (x.indexed || (x.base & ((longint'(1) << x.e) - 1)) != 0) return 0;
    for (int k = 0; k < 64; k++) if (st == (longint'(1) << k)) ls = k;
    return ls >= int'(x.e) && ls <= $clog2(pip_pkg::DLEN_BYTES);
  endfunction

  local function void check_rate(lsu_ent x);
    int unsigned el[$];
    bit beats[longint unsigned];
    int unsigned runs = 0;
    longint unsigned prev = 0;
    if (rate == RATE_NONE || dense(x) != (rate == RATE_DENSE)) return;
    if (!rate_elems(x, el)) return;
    foreach (el[k]) begin
      longint unsigned b = x.el_pa[el[k]] / DB;
      beats[b] = 1;
      if (k == 0 || !(b == prev || (b == prev + 1 && (b * DB) % 4096 != 0 && b % 16 != 0))) runs++;
      prev = b;
    end
    n_rate++;
    n_elems += longint'(el.size());
    n_xfers += longint'(x.n_xfer);
    if (x.n_xbeats > beats.size() || x.n_xfer > runs) begin
      n_rate_fail++;
      tb_log::error($sformatf(
                    "lsu: %s moved %0d elements in %0d beats and %0d transfers; %s %0d and %0d",
                    x.name(),
                    el.size(),
                    x.n_xbeats,
                    x.n_xfer,
                    "coalesced per beat and per page the bounds are",
                    beats.size(),
                    runs
                    ));
    end
  endfunction

  local function void check_chain(lsu_ent x);
    longint unsigned lat;
    if (!x.indexed || !x.ix_rdy_seen || !x.ix_rdy_at_lsu || !x.ix_rq_seen) return;
    if (x.ix_rq_cyc < x.ix_rdy_cyc) begin
      tb_log::error($sformatf("lsu: index read of %s before its index word was written", x.name()));
      return;
    end
    lat = x.ix_rq_cyc - x.ix_rdy_cyc;
    n_chain++;
    if (lat > longint'(chain_max)) chain_max = int'(lat);
    if (lat > longint'(ix_chain_max)) begin
      n_chain_fail++;
      tb_log::error($sformatf(
                    "lsu: %s requested its first index word %0d cycles after it was written %s",
                    x.name(),
                    lat,
                    $sformatf(
                        "(at most %0d: index operands chain on their writer)", ix_chain_max
                    )
                    ));
    end
  endfunction

  function void run();
    foreach (ctx.fin_elem[i]) begin
      check_rate(ctx.fin_elem[i]);
      check_chain(ctx.fin_elem[i]);
    end
    tb_log::info($sformatf(
                 "coalescing (%s): %0d accesses checked (%0d over the bound), %0d elements, %0d%s",
                 rate.name(),
                 n_rate,
                 n_rate_fail,
                 n_elems,
                 n_xfers,
                 " transfers"
                 ));
    tb_log::info($sformatf(
                 "index chaining: %0d accesses measured (%0d over %0d cycles), largest %0d cycles",
                 n_chain,
                 n_chain_fail,
                 ix_chain_max,
                 chain_max
                 ));
  endfunction
endclass : lsu_coal_chk
