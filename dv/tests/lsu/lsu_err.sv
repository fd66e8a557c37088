// lsu_err: the bus-error event o_buserr (doc/units/lsu.rst, "Errors"). Each event must name
// a committed memory instruction by its PC, with write = store, and for a store the AWADDR
// and response of one of its bursts that the slave answered with an error, for a load the
// physical address of one of its errored beats and that beat's response. At most one event
// per instruction. A store's event may follow its last token: it comes two cycles after its B
// response (three with a read event in the same cycle), and a store completes after its last
// W beat, before its write responses; so the final check of a store is due 4 cycles after the
// later of its last token and its last B response. A load's event comes before its last token
// ("Completion after the check": the last op waits in the merge while a check of the load is
// in progress, so the event shows at least one cycle before the token): the final check of a
// load is made at its last token, and an event that names a load after its last token is an
// error. An event is matched, by PC, to a memory instruction still in the bench or to a store
// whose final check is pending. At that check: if the reference model reports a bus error (an
// active element's byte hit an error range) the event must have come; a load, masked or not,
// reports the model's first errored beat (an element load: the physical address of the
// model's first errored element); an instruction without a model error must not report one
// (LSU specification, "Errors": a transfer that carries only inactive, prestart or tail
// elements reports nothing, so a masked load's errored beat of inactive elements, which the
// access still reads, and an errored read of an inactive element report nothing). An element
// load's event names one of its element reads.
class lsu_err;
  localparam longint unsigned DB = longint'(pip_pkg::DLEN_BYTES);
  localparam longint unsigned ST_EVT_BOUND = 4;
  typedef struct {
    lsu_ent          x;
    longint unsigned due;
    bit              wait_b;  // due counts from the store's last B response
  } chk_t;

  lsu_ctx ctx;
  chk_t   chk [$];

  function new(lsu_ctx c);
    ctx = c;
  endfunction

  function void reset();
    chk.delete();
  endfunction

  // The instruction's last token: a load's final check now (its event, if any, has come), a
  // store's once its write responses are in.
  function void at_done(lsu_ent x);
    chk_t c;
    if (!x.store) begin
      final_check(x);
      return;
    end
    c.x      = x;
    c.wait_b = 1;
    c.due    = ctx.cyc + ST_EVT_BOUND;
    chk.push_back(c);
  endfunction

  // A store's bound starts when all its write responses are in.
  local function void track_b();
    foreach (chk[i]) begin
      if (!chk[i].wait_b || chk[i].x.mem_pending()) continue;
      chk[i].wait_b = 0;
      if (ctx.cyc + ST_EVT_BOUND > chk[i].due) chk[i].due = ctx.cyc + ST_EVT_BOUND;
    end
  endfunction

  function void sample ();
    pip_pkg::pip_buserr_t b = ctx.vif.buserr;
    if (b.valid) event_seen(b);
    track_b();
    for (int i = 0; i < chk.size(); i++) begin
      if (!chk[i].wait_b && chk[i].due <= ctx.cyc) begin
        final_check(chk[i].x);
        chk.delete(i);
        i--;
      end
    end
  endfunction

  local function void event_seen(pip_pkg::pip_buserr_t b);
    lsu_ent x = null;
    longint unsigned a = longint'(b.addr);
    ctx.n_buserr++;
    tb_log::debug($sformatf(
                  "bus error event pc %h addr %h resp %0d write %0d", b.pc, a, b.resp, b.write));
    // A restarted instruction has the PC of its partial first run: take the instance that
    // owns the address, else the oldest one without an event. A load that has sent its last
    // token takes no event.
    foreach (ctx.mems[i]) begin
      lsu_ent m = ctx.mems[i];
      if (!m.store && m.got_last) continue;
      if (m.committed && !m.killed && m.it.disp.pc == b.pc && !m.buserr_seen) begin
        if (x == null) x = m;
        if (owns(m, a)) begin
          x = m;
          break;
        end
      end
    end
    // An instruction the bench no longer keeps whose final check is pending.
    if (x == null) begin
      foreach (chk[i]) begin
        lsu_ent m = chk[i].x;
        if (!m.killed && m.it.disp.pc == b.pc && !m.buserr_seen) begin
          if (x == null) x = m;
          if (owns(m, a)) begin
            x = m;
            break;
          end
        end
      end
    end
    if (x == null) begin
      foreach (ctx.mems[i]) begin
        lsu_ent m = ctx.mems[i];
        if (!m.store && m.got_last && !m.killed && m.it.disp.pc == b.pc && !m.buserr_seen) begin
          tb_log::error($sformatf(
                        "lsu: bus error event (addr %h resp %0d) of %s after its last token %s",
                        a,
                        b.resp,
                        m.name(),
                        "(the event comes before the load's completion)"
                        ));
          return;
        end
      end
      tb_log::error($sformatf(
                    "lsu: bus error event (pc %h addr %h) of no committed %s",
                    b.pc,
                    a,
                    "memory instruction without an earlier event"
                    ));
      return;
    end
    x.buserr_seen  = 1;
    x.buserr_addr  = a;
    x.buserr_resp  = int'(b.resp);
    x.buserr_write = b.write;
    if (b.write != x.store) begin
      tb_log::error($sformatf("lsu: bus error event of %s with write = %0d", x.name(), b.write));
    end
    if (x.store) begin
      bit found = 0;
      foreach (x.err_aw[i]) if (in_err_write(x.err_aw[i], a) && x.err_resp[i] == b.resp) found = 1;
      if (!found) begin
        tb_log::error($sformatf(
                      "lsu: bus error event of %s addr %h resp %0d: no burst of it %s",
                      x.name(),
                      a,
                      b.resp,
                      "was answered so"
                      ));
      end
    end else begin
      longint unsigned beat = a & ~(DB - 1);
      bit in_bursts = 0;
      in_bursts = owns(x, a);
      if (!in_bursts || ctx.axi.err_of(beat, beat + DB - 1) != b.resp) begin
        tb_log::error($sformatf(
                      "lsu: bus error event of %s addr %h resp %0d: not an errored %s %0d",
                      x.name(),
                      a,
                      b.resp,
                      "beat of it, slave response",
                      ctx.axi.err_of(
                          beat, beat + DB - 1
                      )
                      ));
      end
    end
  endfunction

  // A write's event address is its first active byte (LSU specification, "Errors"): at or
  // after AWADDR, inside the write's aligned 16-beat block (no write crosses one).
  local function bit in_err_write(longint unsigned aw, longint unsigned a);
    return (a >= aw) && ((a >> ($clog2(DB) + 4)) == (aw >> ($clog2(DB) + 4)));
  endfunction

  local function bit owns(lsu_ent m, longint unsigned a);
    longint unsigned beat = a & ~(DB - 1);
    if (m.store) begin
      foreach (m.err_aw[i]) if (in_err_write(m.err_aw[i], a)) return 1;
      return 0;
    end
    foreach (m.bursts[i]) begin
      longint unsigned lo = m.bursts[i].addr;
      longint unsigned hi = lo + (longint'(m.bursts[i].len) + 1) * DB;
      if (m.bursts[i].narrow) begin
        // a segment piece reports the first field of its errored beat, inside the piece
        if ((m.seg_elem() ? (a >= lo && a < lo + longint'(m.el_nb[m.bursts[i].idx])) : a == lo) &&
            m.el_cov[m.bursts[i].idx]) begin
          return 1;
        end
        continue;
      end
      if (beat >= lo && beat < hi) return 1;
    end
    return 0;
  endfunction

  local function void final_check(lsu_ent x);
    if (x.m_buserr && !x.buserr_seen) begin
      tb_log::error($sformatf(
                    "lsu: %s completed without the bus error event (model: addr %h %s",
                    x.name(),
                    x.m_buserr_addr,
                    "resp)"
                    ));
    end else if (!x.m_buserr && x.buserr_seen) begin
      tb_log::error(
          $sformatf(
          "lsu: %s reported a bus error at %h, the model has none", x.name(), x.buserr_addr));
    end else if (x.m_buserr && !x.store &&
                 ((x.elem && x.buserr_addr != x.m_buserr_addr) ||
                  (x.buserr_addr & ~(DB - 1)) != (x.m_buserr_addr & ~(DB - 1)) ||
                  x.buserr_resp != x.m_buserr_resp)) begin
      tb_log::error($sformatf(
                    "lsu: %s bus error at %h resp %0d, model: first errored byte %h %s %0d",
                    x.name(),
                    x.buserr_addr,
                    x.buserr_resp,
                    x.m_buserr_addr,
                    "resp",
                    x.m_buserr_resp
                    ));
    end
  endfunction
endclass : lsu_err
