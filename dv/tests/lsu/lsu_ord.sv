// lsu_ord: the host's scalar memory accesses through the ordering handshake
// (doc/host-interface.rst, "Ordering handshake"). The host starts a request when its program
// reaches a scalar access; T is the youngest instruction dispatched before it, and the host
// dispatches nothing until the handshake. The checker keeps the condition from what the bus
// shows: a scalar load may proceed when every memory instruction at or older than T that is
// not killed has all its write responses, a scalar store also when every such load has all
// its read data. Safety: o_ord_ready only while that holds. Liveness: o_ord_ready at most
// two cycles after it starts to hold (stores and loads without bursts count as pending until
// their completion token, as the LSU tracks them until memory done; so does a masked strided
// load with an element on a device page, whose access walk waits for the final v0 before it
// ends, doc/units/lsu.rst, "Run-ahead reads").
class lsu_ord;
  lsu_ctx            ctx;
  bit                pending;  // a request is presented
  bit                store;
  pip_pkg::pip_tag_t tag;
  int unsigned       limit_uid;  // instructions with uid <= limit_uid are at or older than T
  bit                any_older;
  int unsigned       live_run;  // consecutive cycles in which the liveness condition held
  bit                cond_safe;  // condition for the cycle being driven
  bit                cond_live;
  bit                done;  // handshake seen (taken by the host)
  int unsigned       n_ok;
  int unsigned       n_wait_cycles;

  function new(lsu_ctx c);
    ctx = c;
  endfunction

  function void reset();
    pending = 0;
    done = 0;
    live_run = 0;
    ctx.vif.ord_valid <= 1'b0;
    ctx.vif.ord_store <= 1'b0;
    ctx.vif.ord_tag   <= '0;
  endfunction

  function void start(bit st, pip_pkg::pip_tag_t t, int unsigned lim, bit any);
    pending = 1;
    done = 0;
    store = st;
    tag = t;
    limit_uid = lim;
    any_older = any;
    live_run = 0;
  endfunction

  function void withdraw();
    pending  = 0;
    live_run = 0;
  endfunction

  // Whether memory instruction x still blocks the request (live: also without bursts).
  local function bit blocks(lsu_ent x, bit live);
    if (x.killed || !any_older || x.uid > limit_uid) return 0;
    if (x.store || store) begin
      if (!x.decoded) return 1;
      if (x.indexed && !x.ix_known && !x.empty) return 1;  // its transfers are not known yet
      if (x.mem_pending()) return 1;
      if (live && x.bursts.size() == 0 && !x.done) return 1;
      if (live && x.masked_device_wait() && !x.done) return 1;
    end
    return 0;
  endfunction

  local function void eval();
    cond_safe = 1;
    cond_live = 1;
    foreach (ctx.mems[i]) begin
      if (blocks(ctx.mems[i], 0)) cond_safe = 0;
      if (blocks(ctx.mems[i], 1)) cond_live = 0;
    end
  endfunction

  // Sampling of the cycle that ended, after the AXI checker has counted its responses.
  function void sample ();
    if (ctx.vif.ord_ready && !ctx.vif.ord_valid)
      tb_log::error("ord: o_ord_ready without a request");
    if (!pending) return;
    if (ctx.vif.ord_valid && ctx.vif.ord_ready) begin
      if (!cond_safe) begin
        tb_log::error($sformatf(
                      "ord: scalar %s (T = %0d) allowed while an older %s is pending",
                      store ? "store" : "load",
                      tag,
                      store ? "vector load or store" : "vector store"
                      ));
      end
      n_ok++;
      ctx.n_ord++;
      pending = 0;
      done = 1;
      return;
    end
    if (cond_live) begin
      live_run++;
      if (live_run > 2) begin
        tb_log::error($sformatf(
                      "ord: scalar %s (T = %0d) not allowed %0d cycles after the %s",
                      store ? "store" : "load",
                      tag,
                      live_run - 1,
                      "condition holds"
                      ));
        live_run = 0;
      end
    end else begin
      live_run = 0;
      n_wait_cycles++;
    end
  endfunction

  function void drive();
    if (pending && ctx.cfg.ord_withdraw_pct != 0 && host_rand_seq::chance(
            ctx.cfg.ord_withdraw_pct
        ) && live_run == 0) begin
      pending = 0;  // squashed: the host presents it again later
    end
    eval();
    ctx.vif.ord_valid <= pending;
    ctx.vif.ord_store <= pending ? store : 1'b0;
    ctx.vif.ord_tag   <= pending ? tag : '0;
  endfunction
endclass : lsu_ord
