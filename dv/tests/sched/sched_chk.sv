// Checks of the outputs of one pip_sched instance of tb_sched against the expectations of a
// cycle, which sched_test forms from sched_ref and its model of the issue buffer
// (doc/units/sched.rst): o_iss_ready, o_unit_valid and o_iss, o_alloc, o_sb_empty and
// o_sb_head, o_hz_ok of every port (a request let through past a blocker is a violation, a
// request refused without one is held work; both are errors), the answers unchanged by the
// cycle's look-ahead requests, o_stall and o_ixq_wait (the index query of the cycle before).
class sched_chk;

  localparam int NU = int'(pip_pkg::NUNITS);
  localparam int NP = int'(pip_pkg::NHZ);

  // outputs of one instance
  typedef struct {
    logic iss_ready;
    logic unit_valid[NU];
    pip_pkg::pip_iss_t iss;
    pip_pkg::pip_alloc_t alloc;
    logic hz_ok[NP];
    pip_pkg::pip_sbid_t sb_head;
    logic sb_empty;
    pip_pkg::pip_stall_t stall;
    logic ixq_wait;
  } outs_t;

  // expectations of the cycle
  typedef struct {
    bit ready;  // o_iss_ready
    int count;  // entries allocated
    int head;  // oldest entry
    int nbuf;  // instructions in the issue buffer
    pip_pkg::pip_iss_t iss;  // its output register (nbuf > 0)
    bit alloc_v;
    pip_pkg::pip_alloc_t alloc;
    bit ok[NP];  // reference answers
    string why[NP];  // their first blocker
    pip_pkg::pip_stall_t stall;  // events of the cycle before
    bit ixq_wait;  // answer to the index query of the cycle before
    string ixq_why;  // that query (for the report)
  } exp_t;

  virtual sched_if vif;
  sched_ref sbm;  // for the report of a held request
  logic [NP-1:0] la_ports;  // HZ_AHEAD of the look-ahead instance
  int unsigned errors;
  int unsigned n_held;
  int unsigned n_violation;

  function new(virtual sched_if vif_i, sched_ref sbm_i, logic [NP-1:0] la_ports_i);
    vif = vif_i;
    sbm = sbm_i;
    la_ports = la_ports_i;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t sched_chk: %s", $time, what);
  endfunction

  function outs_t outs(bit d);
    outs_t o;
    o.iss_ready = d ? vif.la_iss_ready : vif.iss_ready;
    for (int u = 0; u < NU; u++) o.unit_valid[u] = d ? vif.la_unit_valid[u] : vif.unit_valid[u];
    o.iss   = d ? vif.la_iss : vif.iss;
    o.alloc = d ? vif.la_alloc : vif.alloc;
    for (int p = 0; p < NP; p++) o.hz_ok[p] = d ? vif.la_hz_ok[p] : vif.hz_ok[p];
    o.sb_head  = d ? vif.la_sb_head : vif.sb_head;
    o.sb_empty = d ? vif.la_sb_empty : vif.sb_empty;
    o.stall    = d ? vif.la_stall : vif.stall;
    o.ixq_wait = d ? vif.la_ixq_wait : vif.ixq_wait;
    return o;
  endfunction

  // Outputs of instance d (1: the look-ahead instance) against the expectations of the cycle;
  // ok_early: its hazard answers before the cycle's look-ahead requests were driven.
  function void check(bit d, exp_t x, logic ok_early[NP]);
    outs_t o;
    string nm;
    o  = outs(d);
    nm = d ? "look-ahead instance" : "same-cycle instance";
    // issue
    if (o.iss_ready !== x.ready) begin
      fail($sformatf(
           "%s: o_iss_ready %0b, expected %0b (%0d entries, %0d in the issue buffer)",
           nm,
           o.iss_ready,
           x.ready,
           x.count,
           x.nbuf
           ));
    end
    for (int u = 0; u < NU; u++) begin
      bit exp_v;
      exp_v = x.nbuf > 0 && int'(x.iss.dec.unit) == u;
      if (o.unit_valid[u] !== exp_v) begin
        fail($sformatf("%s: o_unit_valid[%0d] %0b, expected %0b", nm, u, o.unit_valid[u], exp_v));
      end
    end
    if (x.nbuf > 0 && o.iss !== x.iss) begin
      fail($sformatf(
           "%s: o_iss: sb %0d tag %0d vl %0d vta %0b partial %0b, expected %0d %0d %0d %0b %0b%s",
           nm,
           o.iss.sb_id,
           o.iss.tag,
           o.iss.vl,
           o.iss.vta,
           o.iss.partial,
           x.iss.sb_id,
           x.iss.tag,
           x.iss.vl,
           x.iss.vta,
           x.iss.partial,
           (o.iss.dec !== x.iss.dec) ? " (decoded record differs)" : ""
           ));
    end
    if (o.alloc.valid !== x.alloc_v) begin
      fail($sformatf("%s: o_alloc.valid %0b, expected %0b", nm, o.alloc.valid, x.alloc_v));
    end else if (x.alloc_v && (o.alloc.sb_id !== x.alloc.sb_id ||
                                   o.alloc.tag !== x.alloc.tag ||
                                   o.alloc.xres !== x.alloc.xres)) begin
      fail($sformatf(
           "%s: o_alloc sb %0d tag %0d xres %0b, expected %0d %0d %0b",
           nm,
           o.alloc.sb_id,
           o.alloc.tag,
           o.alloc.xres,
           x.alloc.sb_id,
           x.alloc.tag,
           x.alloc.xres
           ));
    end
    if (o.sb_empty !== (x.count == 0)) begin
      fail($sformatf("%s: o_sb_empty %0b with %0d entries", nm, o.sb_empty, x.count));
    end
    if (x.count > 0 && int'(o.sb_head) != x.head) begin
      fail($sformatf("%s: o_sb_head %0d, expected %0d", nm, o.sb_head, x.head));
    end
    // hazard checks (a look-ahead port's answer is its flop, from the request of the cycle
    // before; neither kind may change with this cycle's look-ahead request)
    for (int p = 0; p < NP; p++) begin
      string kind;
      kind = (d && la_ports[p]) ? "look-ahead" : "same-cycle";
      if (o.hz_ok[p] !== ok_early[p]) begin
        fail($sformatf("%s: %s port %0d: o_hz_ok changed with i_hz_nxt of the cycle", nm, kind, p));
      end
      if (o.hz_ok[p] === 1'b1 && !x.ok[p]) begin
        n_violation++;
        fail($sformatf(
             "%s: %s port %0d: micro-op of entry %0d let through: %s",
             nm,
             kind,
             p,
             vif.hz_req[p].sb_id,
             x.why[p]
             ));
      end else if (o.hz_ok[p] !== 1'b1 && x.ok[p]) begin
        n_held++;
        fail($sformatf(
             "%s: %s port %0d: micro-op of entry %0d held without a hazard (rd %03b wr %0b)%s",
             nm,
             kind,
             p,
             vif.hz_req[p].sb_id,
             vif.hz_req[p].rd_valid,
             vif.hz_req[p].wr_valid,
             (errors < 20) ? sbm.describe(
                 vif.hz_req[p]
             ) : ""
             ));
      end
    end
    // index query of the cycle before
    if (o.ixq_wait !== x.ixq_wait) begin
      fail($sformatf("%s: o_ixq_wait %0b, expected %0b (%s)", nm, o.ixq_wait, x.ixq_wait, x.ixq_why
           ));
    end
    // stall events: this cycle's are reported in the next
    if (o.stall !== x.stall) begin
      fail($sformatf("%s: o_stall %06b, expected %06b", nm, o.stall, x.stall));
    end
  endfunction

endclass
