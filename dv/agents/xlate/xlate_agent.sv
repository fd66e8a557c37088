// xlate_agent: the host MMU seen by the translation port (doc/host-interface.rst,
// "Translation port"). It accepts requests with random ready, answers each from the page
// table at acceptance, in request order, after a random delay, at most one response per
// cycle and never back-pressured. It checks that the VPU never has more than
// XLATE_OUTSTANDING accepted requests without a response. step() is called once per cycle
// right after the rising edge.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class xlate_agent;
  typedef struct {
    pip_pkg::pip_xrsp_t rsp;
    longint unsigned    due;
  } pend_t;

  virtual tb_xlate_if vif;
  virtual tb_clk_if   cvif;
  env_cfg             cfg;
  xlate_table         tbl;
  pend_t              pend     [$];
  bit                 d_ready;
  bit                 d_rsp;
  longint unsigned    last_due;
  int unsigned        n_req;
  int unsigned        n_fault;

  function new(virtual tb_xlate_if v, virtual tb_clk_if c, env_cfg cf, xlate_table t);
    vif  = v;
    cvif = c;
    cfg  = cf;
    tbl  = t;
  endfunction

  function int unsigned outstanding();
    return pend.size();
  endfunction

  function void step(longint unsigned cyc);
    if (!cvif.rst_n) begin
      pend.delete();
      d_ready = 0;
      d_rsp   = 0;
      vif.xreq_ready <= 1'b0;
      vif.xrsp_valid <= 1'b0;
      vif.xrsp <= '0;
      return;
    end
    // Response of the cycle that ended
    if (d_rsp) void'(pend.pop_front());
    // Request of the cycle that ended
    if (vif.xreq_valid && d_ready) begin
      pend_t p;
      p.rsp = tbl.lookup(longint'(vif.xreq.vpn), vif.xreq.store);
      p.due = cyc + longint'(host_rand_seq::urange(cfg.x_dly_min, cfg.x_dly_max));
      if (p.due <= last_due) p.due = last_due + 1;
      last_due = p.due;
      pend.push_back(p);
      n_req++;
      if (p.rsp.page_fault || p.rsp.access_fault) n_fault++;
      if (pend.size() > pip_cfg_pkg::XLATE_OUTSTANDING) begin
        tb_log::error($sformatf(
                      "xlate: %0d requests outstanding, limit %0d",
                      pend.size(),
                      pip_cfg_pkg::XLATE_OUTSTANDING
                      ));
      end
    end
    // Next cycle
    d_ready = ($urandom % 100) < cfg.x_ready_pct;
    d_rsp   = pend.size() != 0 && pend[0].due <= cyc + 1;
    vif.xreq_ready <= d_ready;
    vif.xrsp_valid <= d_rsp;
    vif.xrsp <= d_rsp ? pend[0].rsp : '0;
  endfunction
endclass : xlate_agent
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
