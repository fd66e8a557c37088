// perm_lat: the timing checks of doc/units/perm.rst on instructions issued one at a time into
// an idle unit (mode latency: checks pass and reads are granted at once, credits come back
// W = 2 cycles after each token) and on long slides (credit loop). Every count comes from
// perm_timing; the step list from perm_plan. Per instruction:
// - step s of the step list launches in cycle T_CHECK + s after acceptance (its hazard check
//   shows then; a reading step is granted T_GRANT later) while no queue or credit can hold it:
//   up to the (OLDQ_DEPTH + 1)-th step taking an old-destination credit, the (FBUF_DEPTH +
//   1)-th SRC of an FP reduction, the vcompress wait (its tail steps follow the same rule from
//   the first tail step) and the FIN;
// - each token of such steps leaves token_at(launch, Lc) or one cycle after the previous one
//   (tokens in step order), exactly; tokens held by old-destination credits keep OLDQ_DEPTH
//   tokens per OLD_LOOP cycles;
// - integer reductions: token int_red_tok(w) after the last SRC's D0, exactly;
// - unordered FP reductions: token within [tree_tok_min, tree_tok_max] after the last D0;
// - ordered FP sums: token no earlier than R_SUM cycles per active element after the first
//   active EG's D0 (and after the last EG's), no later than OSUM_FIXED + R_SUM per active
//   element plus one cycle per EG without one; the fitted cycles per element equal R_SUM;
// - vcompress: the first tail step (or the CMPL's token) within the wait bounds, exactly one
//   cycle of wait when the packed count was known before the pass ended;
// - a slide of more than CREDITS tokens: token CREDITS slide_span(W) cycles after token 0.
// Failures are queued in errs for perm_test to report.
class perm_lat;
  localparam int W_BENCH = 2;  // the bench's credit return in latency mode

  string errs[$];
  int unsigned n_lat;
  int unsigned n_exact;  // tokens checked at an exact cycle
  int unsigned n_bound;  // results checked within bounds
  int unsigned n_oldq;  // token windows checked against the old-destination loop
  int unsigned lat_int[int];  // integer reductions: token cycles after the last source D0
  int unsigned lat_tree[int];  // unordered FP reductions: cycles above the lower bound
  int unsigned lat_osum[int];  // ordered sums: cycles above the lower bound
  int unsigned vc_wait[int];  // vcompress: cycles of wait before the tail
  int unsigned slide_gap[int];  // long slides: cycles from token 0 to token CREDITS
  int unsigned n_slide_rate;
  // Ordered sums of one source EG: least-squares fit of the token time after the EG's D0
  // over the number of active elements
  real fit_n;
  real fit_x;
  real fit_y;
  real fit_xy;
  real fit_xx;

  function void err(perm_insn i, string what);
    errs.push_back($sformatf("%s: %s", i.describe(), what));
  endfunction

  function void cycle_err(perm_insn i, string what, int got, int exp);
    err(i, $sformatf("%s in cycle %0d, specified %0d", what, got, exp));
  endfunction

  // Active element x of the instruction (v0 as the model held it before the instruction).
  function bit active(perm_insn i, int x);
    if (i.dec.vm) return 1'b1;
    return i.pre[x/int'(pip_pkg::DLEN)][(x%int'(pip_pkg::DLEN))/64][x%64];
  endfunction

  // Launch cycle of step s (relative to acceptance) on the steady schedule, and the first
  // step from which a credit or queue may hold the schedule.
  function int hold_from(perm_insn i);
    int n_oldc;
    int n_src;
    int n_tok;
    bit fp_red;
    pip_pkg::pip_perm_op_e op;
    op = pip_pkg::pip_perm_op_e'(i.dec.op);
    fp_red = perm_plan::is_fp_red(op);
    n_oldc = 0;
    n_src = 0;
    n_tok = 0;
    foreach (i.steps[s]) begin
      perm_step p;
      p = i.steps[s];
      if (p.kind == perm_step::K_OLD || (p.kind == perm_step::K_FIN && p.rd)) n_oldc++;
      if (p.kind == perm_step::K_SRC && fp_red) n_src++;
      if (p.emit || p.maybe) n_tok++;
      if (n_oldc > perm_timing::OLDQ_DEPTH || n_src > perm_timing::FBUF_DEPTH) return s;
      if (n_tok > perm_timing::CREDITS && perm_timing::credit_loop(W_BENCH) > perm_timing::CREDITS)
        return s;
      if (p.kind == perm_step::K_FIN) return s;
    end
    return i.steps.size();
  endfunction

  // Steps [s0, s1) launched one per cycle from cycle t0: hazard checks and grants, and the
  // tokens of those steps from token index k0 on. Returns the index of the next token.
  function int check_run(perm_insn i, int s0, int s1, int t0, int k0, ref int prev_tok);
    int k;
    int r;
    k = k0;
    r = 0;
    while (r < i.rd_idx.size() && i.rd_idx[r] < s0) r++;
    for (int s = s0; s < s1; s++) begin
      int t;
      int c;
      t = t0 + (s - s0);
      c = -1;
      foreach (i.chk_idx[n]) if (i.chk_idx[n] == s) c = n;
      if (c >= 0 && i.chk_at.exists(c) && int'(i.chk_at[c] - i.cyc_accept) != t) begin
        cycle_err(i, $sformatf("step %0d (%s) checked", s, i.steps[s].name()),
                  int'(i.chk_at[c] - i.cyc_accept), t);
        return -1;
      end
      if (r < i.rd_idx.size() && i.rd_idx[r] == s) begin
        if (int'(i.rd_at[r] - i.cyc_accept) != t + perm_timing::T_GRANT) begin
          cycle_err(i, $sformatf("step %0d (%s) granted", s, i.steps[s].name()),
                    int'(i.rd_at[r] - i.cyc_accept), t + perm_timing::T_GRANT);
          return -1;
        end
        r++;
      end
      if (i.steps[s].tok) begin
        int e;
        e = perm_timing::token_at(t, i.steps[s].lc);
        if (e <= prev_tok) e = prev_tok + 1;
        if (k >= i.tok_cyc.size()) begin
          err(i, $sformatf(
              "%0d tokens, step %0d (%s) produces one", i.tok_cyc.size(), s, i.steps[s].name()));
          return -1;
        end
        if (int'(i.tok_cyc[k] - i.cyc_accept) != e) begin
          cycle_err(i, $sformatf("token %0d (step %0d, %s)", k, s, i.steps[s].name()),
                    int'(i.tok_cyc[k] - i.cyc_accept), e);
          return -1;
        end
        n_exact++;
        prev_tok = e;
        k++;
      end
    end
    return k;
  endfunction

  // Tokens held by old-destination credits where every token's step follows its own OLD
  // step (two steps per token): OLDQ_DEPTH tokens per OLD_LOOP cycles at most.
  function void check_oldq_rate(perm_insn i, int k0);
    int ts[$];
    foreach (i.steps[s]) if (i.steps[s].tok) ts.push_back(s);
    for (
        int k = k0;
        k + perm_timing::OLDQ_DEPTH < i.tok_cyc.size() && k + perm_timing::OLDQ_DEPTH < ts.size();
        k++
    ) begin
      int gap;
      bit pairs;
      pairs = 1'b1;
      for (int m = k; m <= k + perm_timing::OLDQ_DEPTH; m++) begin
        if (ts[m] == 0 || i.steps[ts[m]-1].kind != perm_step::K_OLD) pairs = 1'b0;
        if (m > k && ts[m] - ts[m-1] != 2) pairs = 1'b0;
      end
      if (!pairs) continue;
      gap = int'(i.tok_cyc[k+perm_timing::OLDQ_DEPTH] - i.tok_cyc[k]);
      n_oldq++;
      if (gap > perm_timing::OLD_LOOP) begin
        err(i, $sformatf(
            "token %0d %0d cycles after token %0d, at most %0d with %0d old words",
            k + perm_timing::OLDQ_DEPTH,
            gap,
            k,
            perm_timing::OLD_LOOP,
            perm_timing::OLDQ_DEPTH
            ));
        return;
      end
    end
  endfunction

  // D0 of reading step s (relative to acceptance), from its grant.
  function int d0_of(perm_insn i, int s);
    foreach (i.rd_idx[r]) begin
      if (i.rd_idx[r] == s) return int'(i.rd_at[r] - i.cyc_accept) + perm_timing::RDL;
    end
    return -1000000;
  endfunction

  function void bound(perm_insn i, string what, int t, int lo, int hi);
    n_bound++;
    if (t < lo || t > hi) begin
      err(i, $sformatf("%s in cycle %0d, specified %0d to %0d", what, t, lo, hi));
    end
  endfunction

  function void check_int_red(perm_insn i, int w, int t_tok);
    int d0;
    int e;
    d0 = d0_of(i, i.src_last);
    e  = d0 + perm_timing::int_red_tok(w);
    lat_int[t_tok-d0]++;
    n_exact++;
    if (t_tok != e) cycle_err(i, "result token", t_tok, e);
  endfunction

  function void check_fp_tree(perm_insn i, int sew, int t_tok);
    pip_pkg::pip_perm_op_e op;
    int n;
    int r;
    int d0;
    int lo;
    bit wide;
    bit word;
    op = pip_pkg::pip_perm_op_e'(i.dec.op);
    n = i.src_last;  // SRC steps follow the VS1 step
    r = (op inside {pip_pkg::PERM_FREDMIN, pip_pkg::PERM_FREDMAX}) ? perm_timing::R_MINMAX :
        perm_timing::R_SUM;
    wide = op == pip_pkg::PERM_FWREDUSUM;
    word = !wide && sew == 2;
    d0 = d0_of(i, i.src_last);
    lo = d0 + perm_timing::tree_tok_min(n, r, wide, word);
    lat_tree[t_tok-lo]++;
    bound(i, $sformatf("tree result token (%0d source EGs)", n), t_tok, lo,
          d0 + perm_timing::tree_tok_max(n, r, wide, word));
  endfunction

  function void check_fp_ordered(perm_insn i, int sew, int t_tok);
    int epe;
    int n_act;
    int n_none;
    int c_first;
    int lo;
    int hi;
    int d0_last;
    int osum_lo;  // the ordered sum's bound from its first active element
    epe = int'(pip_pkg::DLEN_BYTES) >> sew;
    n_act = 0;
    n_none = 0;
    c_first = -1;
    for (int c = 0; c < i.src_last; c++) begin
      int a;
      a = 0;
      for (int x = c * epe; x < (c + 1) * epe && x < int'(i.dec.evl); x++) a += int'(active(i, x));
      if (a == 0) n_none++;
      if (a != 0 && c_first < 0) c_first = c;
      n_act += a;
    end
    d0_last = d0_of(i, i.src_last);
    lo = d0_last + 1;
    osum_lo = d0_of(i, c_first + 1) + 1 + perm_timing::T_DECIDE + perm_timing::R_SUM * n_act;
    if (c_first >= 0 && osum_lo > lo) begin
      lo = osum_lo;
    end
    lo += 1 + perm_timing::LC_FIN;
    hi = perm_timing::OSUM_FIXED + perm_timing::R_SUM * n_act + n_none;
    lat_osum[t_tok-lo]++;
    bound(i, $sformatf("ordered sum token (%0d active elements)", n_act), t_tok, lo, hi);
    if (i.src_last == 1 && n_act > 0) begin
      real y;
      y = real'(t_tok - d0_of(i, 1));
      fit_n += 1.0;
      fit_x += real'(n_act);
      fit_y += y;
      fit_xy += real'(n_act) * y;
      fit_xx += real'(n_act) * real'(n_act);
    end
  endfunction

  // vcompress after its source pass: the wait, then the tail steps or the CMPL.
  function void check_compress_tail(perm_insn i, int k, int prev_tok);
    int t_src;
    int t_lo;
    int t_hi;
    int t_tail;
    int c;
    int h;
    perm_step p;
    t_src = perm_timing::T_CHECK + i.src_last;
    t_lo  = t_src + 2;
    t_hi  = t_src + 1 + perm_timing::VC_WAIT_MAX;
    // the count is known long before the pass ends: the wait costs one cycle
    if (i.src_last - i.mw_last >= perm_timing::VC_WAIT_MAX) t_hi = t_lo;
    p = i.steps[i.tail_idx];
    // the last SRC's token slot is scheduled whether or not it emits
    if (prev_tok < perm_timing::token_at(t_src, perm_timing::LC_SLIDE)) begin
      prev_tok = perm_timing::token_at(t_src, perm_timing::LC_SLIDE);
    end
    if (p.kind == perm_step::K_CMPL) begin
      int lo;
      int hi;
      lo = perm_timing::token_at(t_lo, perm_timing::LC_FIN);
      hi = perm_timing::token_at(t_hi, perm_timing::LC_FIN);
      if (lo <= prev_tok) lo = prev_tok + 1;
      if (hi <= prev_tok) hi = prev_tok + 1;
      if (k < i.tok_cyc.size()) begin
        bound(i, "completion token after the pass", int'(i.tok_cyc[k] - i.cyc_accept), lo, hi);
      end
      return;
    end
    c = -1;
    foreach (i.chk_idx[n]) if (i.chk_idx[n] == i.tail_idx) c = n;
    if (c < 0 || !i.chk_at.exists(c)) begin
      err(i, "first tail step not seen");
      return;
    end
    t_tail = int'(i.chk_at[c] - i.cyc_accept);
    vc_wait[t_tail-t_src-1]++;
    bound(i, "first tail step", t_tail, t_lo, t_hi);
    h = hold_tail(i);
    k = check_run(i, i.tail_idx, h, t_tail, k, prev_tok);
    if (k >= 0 && h < i.steps.size()) begin
      check_oldq_rate(i, (k > perm_timing::OLDQ_DEPTH) ? k - perm_timing::OLDQ_DEPTH : 0);
    end
  endfunction

  // First tail step of a vcompress that old-destination credits may hold.
  function int hold_tail(perm_insn i);
    int n_oldc;
    n_oldc = 0;
    for (int s = i.tail_idx; s < i.steps.size(); s++) begin
      if (i.steps[s].kind == perm_step::K_OLD) n_oldc++;
      if (n_oldc > perm_timing::OLDQ_DEPTH) return s;
    end
    return i.steps.size();
  endfunction

  // One instruction issued into an idle unit, after its last token.
  function void check(perm_insn i);
    pip_pkg::pip_perm_op_e op;
    int h;
    int k;
    int prev_tok;
    int sew;
    int t_last;
    op  = pip_pkg::pip_perm_op_e'(i.dec.op);
    sew = int'(i.d.vtype.vsew);
    n_lat++;
    if (i.steps[0].chk && (!i.chk_at.exists(
            0
        ) || int'(i.chk_at[0] - i.cyc_accept) != perm_timing::T_CHECK)) begin
      err(i, $sformatf("first hazard check not %0d cycles after acceptance", perm_timing::T_CHECK));
    end
    h = hold_from(i);
    if (i.tail_idx >= 0 && i.tail_idx < h) h = i.tail_idx;
    prev_tok = -1;
    k = check_run(i, 0, h, perm_timing::T_CHECK, 0, prev_tok);
    if (k < 0) return;
    t_last = int'(i.cyc_last - i.cyc_accept);
    if (i.steps.size() == 1 || i.steps[$].kind != perm_step::K_FIN) begin
      if (i.tail_idx >= 0) check_compress_tail(i, k, prev_tok);
      else if (h < i.steps.size())
        check_oldq_rate(i, (k > perm_timing::OLDQ_DEPTH) ? k - perm_timing::OLDQ_DEPTH : 0);
      return;
    end
    if (op <= pip_pkg::PERM_WREDSUM) begin
      check_int_red(i, perm_plan::is_wide_red(op) ? sew + 1 : sew, t_last);
    end else if (op inside {pip_pkg::PERM_FREDOSUM, pip_pkg::PERM_FWREDOSUM}) begin
      check_fp_ordered(i, sew, t_last);
    end else begin
      check_fp_tree(i, sew, t_last);
    end
  endfunction

  // A slide of more than CREDITS tokens without OLD steps, into an idle unit with credits back
  // w cycles after each token: token CREDITS slide_span(w) cycles after token 0.
  function void check_slide_rate(perm_insn i, int w);
    int span;
    if (!perm_plan::is_slide(
            pip_pkg::pip_perm_op_e'(i.dec.op)
        ) || i.tok_cyc.size() <= perm_timing::CREDITS || i.n_old != 0)
      return;
    n_slide_rate++;
    span = int'(i.tok_cyc[perm_timing::CREDITS] - i.tok_cyc[0]);
    slide_gap[span]++;
    if (span != perm_timing::slide_span(w)) begin
      err(i, $sformatf(
          "token %0d %0d cycles after token 0 with credits back after %0d, specified %0d",
          perm_timing::CREDITS,
          span,
          w,
          perm_timing::slide_span(
              w
          )
          ));
    end
  endfunction

  // End of a latency run: the fitted cycles per active element of ordered sums.
  function void report();
    real den;
    real slope;
    $display(
        "perm latency: %0d instructions, %0d tokens at exact cycles, %0d results within bounds",
        n_lat, n_exact, n_bound);
    $display("perm latency: %0d token windows against the old-destination loop", n_oldq);
    $display("perm latency: integer reduction token after the last source D0: %p", lat_int);
    $display("perm latency: unordered FP token above its lower bound: %p", lat_tree);
    $display("perm latency: ordered sum token above its lower bound: %p", lat_osum);
    $display("perm latency: vcompress wait cycles: %p", vc_wait);
    $display("perm latency: %0d long slides, cycles from token 0 to token %0d: %p", n_slide_rate,
             perm_timing::CREDITS, slide_gap);
    den = fit_n * fit_xx - fit_x * fit_x;
    if (fit_n < 10.0 || den <= 0.0) begin
      errs.push_back($sformatf("ordered sums: %0.0f samples, too few to fit", fit_n));
      return;
    end
    slope = (fit_n * fit_xy - fit_x * fit_y) / den;
    $display("perm latency: ordered sums %0.2f cycles per active element (%0.0f instructions)",
             slope, fit_n);
    if (slope < real'(perm_timing::R_SUM) - 0.25 || slope > real'(perm_timing::R_SUM) + 0.25) begin
      errs.push_back($sformatf(
                     "ordered sums take %0.2f cycles per active element, specified %0d",
                     slope,
                     perm_timing::R_SUM
                     ));
    end
  endfunction
endclass
