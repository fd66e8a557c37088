// lsu_wb: the LSU's result queue in the writeback (doc/units/wb.rst, "Result queues and
// credits"). Tokens are pushed without ready; the queue head is written at random from the
// cycle after its push and each written token returns its credit after a random delay. The
// source must never have more than resq_depth(LSU) tokens without credit. Every token is checked:
// - a load writes the words of its body in order, each after its hazard check passed;
//   lane_we, be_new and be_one are those the architecture's write policy gives (mask, vstart,
//   vl, policies, partial), data equals the reference model's register contents on every
//   new byte, and the old-destination bytes it keeps equal the register file; a completion
//   token (no lane) may only end it; after its last token the whole register file equals
//   the model's; and it finishes only after all its reads have returned;
// - a store sends exactly one completion token, in store order, after the last W beat of its
//   last write (its write responses may be outstanding); loads finish in load order;
// - no flags, vxsat or scalar result.
// The merged words are written into the bench's register file (ctx.vrf).
class lsu_wb;
  localparam int unsigned EGS = pip_pkg::EGS_PER_REG;
  localparam int unsigned NL = pip_pkg::NLANES;

  typedef struct {
    pip_pkg::pip_res_t tok;
    longint unsigned   cyc;
  } qent_t;

  lsu_ctx          ctx;
  lsu_err          err;
  qent_t           q                                                                [$];
  longint unsigned credit_due                                                       [$];
  int unsigned     outstanding;  // tokens pushed whose credit has not been returned
  int unsigned     n_vrf_checks;

  function new(lsu_ctx c, lsu_err e);
    ctx = c;
    err = e;
  endfunction

  function void reset();
    q.delete();
    credit_due.delete();
    outstanding = 0;
    ctx.vif.res_credit <= 1'b0;
  endfunction

  function void sample ();
    pip_pkg::pip_res_t t = ctx.vif.res;
    if (t.valid) begin
      qent_t e;
      if (outstanding >= pip_pkg::resq_depth(32'(pip_pkg::UNIT_LSU))) begin
        tb_log::error($sformatf("lsu: result token with no credit (%0d outstanding)", outstanding));
      end
      outstanding++;
      e.tok = t;
      e.cyc = ctx.cyc;
      q.push_back(e);
    end
  endfunction

  function void drive();
    bit pulse = 0;
    if (q.size() != 0 && q[0].cyc < ctx.cyc && host_rand_seq::chance(ctx.cfg.wb_pop_pct)) begin
      qent_t e = q.pop_front();
      apply(e.tok);
      credit_due.push_back(ctx.cyc + 1 + longint'(host_rand_seq::urange(0, ctx.cfg.credit_dly_max
                           )));
    end
    if (credit_due.size() != 0 && credit_due[0] <= ctx.cyc + 1) begin
      void'(credit_due.pop_front());
      pulse = 1;
      outstanding--;
    end
    ctx.vif.res_credit <= pulse;
  endfunction

  local function void apply(pip_pkg::pip_res_t t);
    lsu_ent x = ctx.by_sb[t.sb_id];
    ctx.n_tokens++;
    if (x == null || !x.issued || x.done) begin
      tb_log::error($sformatf(
                    "lsu: result token for scoreboard id %0d, which has no issued, %s",
                    t.sb_id,
                    "unfinished memory instruction"
                    ));
      return;
    end
    x.n_tok++;
    if (t.fflags != 0 || t.vxsat || t.xres != 0) begin
      tb_log::error(
          $sformatf(
          "lsu: token of %s carries flags %b vxsat %0d xres %h", x.name(), t.fflags, t.vxsat, t.xres
          ));
    end
    if (x.store) store_token(x, t);
    else load_token(x, t);
    if (t.last) finish(x);
  endfunction

  local function void in_order(lsu_ent x);
    foreach (ctx.alive[i]) begin
      lsu_ent o = ctx.alive[i];
      if (o.uid >= x.uid) break;
      if (!o.filler && o.issued && o.store == x.store && !o.done) begin
        tb_log::error($sformatf("lsu: %s finished before the older %s", x.name(), o.name()));
        return;
      end
    end
  endfunction

  local function void store_token(lsu_ent x, pip_pkg::pip_res_t t);
    if (t.lane_we != 0 || !t.last) begin
      tb_log::error($sformatf(
                    "lsu: store %s token lane_we %b last %0d (expected one completion %s",
                    x.name(),
                    t.lane_we,
                    t.last,
                    "token)"
                    ));
    end
    if (x.xfer_left() || x.n_wlast < x.n_addr) begin
      tb_log::error($sformatf(
                    "lsu: store %s completed with the W beats of %0d of %0d writes sent%s",
                    x.name(),
                    x.n_wlast,
                    x.n_addr,
                    x.xfer_left() ? ", writes still to do" : ""
                    ));
    end
    if (x.elem) ctx.fin_elem.push_back(x);
  endfunction

  local function void load_token(lsu_ent x, pip_pkg::pip_res_t t);
    int unsigned w = int'(t.word);
    pip_pkg::pip_eg_be_t be_new;
    pip_pkg::pip_eg_be_t be_one;
    logic [NL-1:0] lane_we;
    logic [pip_pkg::VLEN-1:0] v0 = ctx.v0();
    if (t.lane_we == 0) begin
      if (!t.last || (x.wr_valid && x.wr_k < x.n_words())) begin
        tb_log::error($sformatf(
                      "lsu: load %s completion token (last %0d) before word %0d of %0d..%0d",
                      x.name(),
                      t.last,
                      x.next_word,
                      x.wr_lo,
                      x.wr_hi
                      ));
      end
      return;
    end
    if (!x.wr_valid || w != x.next_word || x.wr_k >= x.n_words()) begin
      tb_log::error($sformatf(
                    "lsu: load %s writes word %0d, expected word %0d of %0d..%0d",
                    x.name(),
                    w,
                    x.next_word,
                    x.wr_lo,
                    x.wr_hi
                    ));
      return;
    end
    if (!x.hz_pass.exists(w)) begin
      tb_log::error($sformatf(
                    "lsu: load %s writes word %0d before its hazard check passed", x.name(), w));
    end
    x.exp_enables(x.eg_of(w), v0, be_new, be_one, lane_we);
    if (t.lane_we != lane_we) begin
      tb_log::error($sformatf(
                    "lsu: load %s word %0d lane_we %b, expected %b", x.name(), w, t.lane_we, lane_we
                    ));
    end
    for (int l = 0; l < NL; l++) begin
      logic [63:0] exp = pip_model_dpi_pkg::pip_model_expected(ctx.mh, x.seq, w / EGS, w % EGS, l);
      logic [63:0] merged;
      if (!t.lane_we[l]) continue;
      if (t.be_new[l] != be_new[l] || (t.be_one[l] & ~t.be_new[l]) != be_one[l]) begin
        tb_log::error($sformatf(
                      "lsu: load %s word %0d lane %0d be_new %b be_one %b, %s %b %b",
                      x.name(),
                      w,
                      l,
                      t.be_new[l],
                      t.be_one[l],
                      "expected",
                      be_new[l],
                      be_one[l]
                      ));
      end
      for (int b = 0; b < 8; b++) begin
        logic [7:0] nb;
        if (t.be_new[l][b]) nb = t.data[l][8*b+:8];
        else if (t.be_one[l][b]) nb = 8'hFF;
        else begin
          nb = t.old[l][8*b+:8];
          if (nb !== ctx.vrf[w][l][8*b+:8]) begin
            tb_log::error($sformatf(
                          "lsu: load %s word %0d lane %0d byte %0d old %h, register %s %h",
                          x.name(),
                          w,
                          l,
                          b,
                          nb,
                          "file holds",
                          ctx.vrf[w][l][8*b+:8]
                          ));
          end
        end
        merged[8*b+:8] = nb;
      end
      if (merged !== exp) begin
        tb_log::error($sformatf(
                      "lsu: load %s word %0d (v%0d EG %0d) lane %0d = %h, model %h",
                      x.name(),
                      w,
                      w / EGS,
                      w % EGS,
                      l,
                      merged,
                      exp
                      ));
      end
      ctx.vrf[w][l] = merged;
    end
    x.wr_k++;
    x.next_word = x.nth_word(x.wr_k);
    x.wr_ptr = x.next_word;
  endfunction

  local function void finish(lsu_ent x);
    in_order(x);
    x.done = 1;
    x.done_cyc = ctx.cyc;
    x.got_last = 1;
    if (!x.store) begin
      if (x.wr_valid && x.wr_k < x.n_words()) begin
        tb_log::error(
            $sformatf(
            "lsu: load %s done with words %0d..%0d not written", x.name(), x.next_word, x.wr_hi));
      end
      // Every beat of a load comes from its own reads: it cannot finish before they return.
      if (x.mem_pending()) begin
        tb_log::error($sformatf(
                      "lsu: load %s finished with %0d reads issued and %0d returned%s",
                      x.name(),
                      x.n_addr,
                      x.n_resp,
                      x.xfer_left() ? ", elements not read" : ""
                      ));
      end
      if (x.elem) ctx.fin_elem.push_back(x);
      compare_vrf(x);
    end
    err.at_done(x);
  endfunction

  // The whole register file against the model after load x.
  local function void compare_vrf(lsu_ent x);
    n_vrf_checks++;
    for (int w = 0; w < pip_pkg::VRF_WORDS; w++) begin
      for (int l = 0; l < NL; l++) begin
        logic [63:0] exp = pip_model_dpi_pkg::pip_model_expected(
            ctx.mh, x.seq, w / EGS, w % EGS, l
        );
        if (ctx.vrf[w][l] !== exp) begin
          tb_log::error($sformatf(
                        "lsu: after %s v%0d EG %0d lane %0d = %h, model %h",
                        x.name(),
                        w / EGS,
                        w % EGS,
                        l,
                        ctx.vrf[w][l],
                        exp
                        ));
          return;
        end
      end
    end
  endfunction
endclass : lsu_wb
