// test_lsu_tagreuse: the scalar ordering handshake for an instruction that reuses the tag of a
// completed load whose LSU queue entry is still held behind an older store waiting for its
// write responses (host interface, "Instruction tags", "Ordering handshake"; LSU
// specification, "Scalar ordering handshake", "Store back end"). Memory: read data 40 cycles
// after each AR handshake, each write response WLAT cycles after its burst's last W beat
// (+tr_wlat, 120 or 200), no backpressure; translation answered one cycle after each request;
// the host dispatches back to back and commits each instruction as soon as it is resolved,
// except the new instruction. Program (e32 m1, vl = VLMAX, every access one register of
// VLEN/8 bytes on its own page):
//   vmv.v.x v1, a1; vmv.v.x v3, a2
//   S1: vse32.v v1, (P0)      completes at its last W beat, then waits WLAT cycles for its B
//   L:  vle32.v v2, (P1)      completes while S1 waits
//   2 * IB_DEPTH - 1 vadd.vv  so that the next instruction gets L's tag
//   new: vse32.v v3, (P2) (+tr_new=store) or vle32.v v4, (P2) (+tr_new=load, P2 a device page
//        unless +tr_device=0, so that it reads only after its commit), left uncommitted HOLD
//        cycles after its resolution (+tr_hold, 270; 0: committed as soon as resolved, while
//        L's entry is still held)
//   a scalar load (+tr_scalar=load) or store (+tr_scalar=store) with i_ord_tag = the new
//   instruction's tag, held until o_ord_ready.
// Expected, from the host interface: the handshake comes after every older vector store's
// write responses (S1's and, for a new store, the new store's: it is older than the scalar
// access, uncommitted stores count) and, for a scalar store, after every older vector load's
// data (L's and a new load's); and, from the LSU specification's timing, at most READY_BOUND
// cycles after the last of these. The test's own port monitor (test_lsu_tagreuse_mon) gives
// the cycles: the B response that acknowledged a region's last byte, the R beat that brought
// it. The test also checks that its sequence made the case: the new instruction has L's tag,
// L completed before S1's last B, the new instruction was dispatched before S1's last B (L's
// entry, freed in order behind S1's, was still held), and the scalar request was presented
// while the new instruction was uncommitted (with +tr_hold=0: the new instruction was
// committed before S1's last B). With +tr_reuse=store, one vadd.vv fewer: the new instruction
// reuses the tag of S1 itself, completed and waiting for its write response. The scoreboard
// checks every result against the reference model. The test prints these cycles.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_lsu_tagreuse extends test_lsu_dir;
  localparam int unsigned N = pip_cfg_pkg::IB_DEPTH;
  localparam int unsigned VL = pip_cfg_pkg::VLEN / 32;  // VLMAX at e32 m1
  localparam longint unsigned NB = longint'(pip_cfg_pkg::VLEN) / 8;  // bytes of one access
  localparam int unsigned CASE_BOUND = 6000;
  // o_ord_ready rises 3 cycles after the last B response (LSU specification, "Scalar ordering
  // handshake": B in b, memory done in b + 2, ready in b + 3) or the last R beat it waits for.
  localparam longint unsigned READY_BOUND = 3;
  localparam int unsigned NREG = 4;

  bit new_store = 1;
  bit sc_store = 0;
  int unsigned rlat = 40;
  int unsigned wlat = 120;
  int unsigned hold = 270;
  bit device = 1;
  bit reuse_st = 0;  // the new instruction reuses S1's tag instead of L's
  longint unsigned pa[NREG];  // P0 .. P3
  int unsigned rgi[NREG];  // their regions in the monitor
  int unsigned new_reg = 2;  // region of the new instruction
  test_lsu_tagreuse_mon mon;
  host_item i_s1;
  host_item i_l;
  host_item i_new;  // null: no new instruction (a kill probe)
  host_item i_last;  // the last vadd.vv
  host_item i_sc;  // the scalar access
  bit ended;

  function new();
    super.new();
    name = "lsu_tagreuse";
  endfunction

  virtual function void configure();
    super.configure();
    cfg.lat_min = rlat;
    cfg.lat_max = rlat;
    cfg.b_after_wlast = 1;
    cfg.reorder = 0;
    cfg.max_cycles = 100000;
  endfunction

  // "store" or "load"
  static function string kind(bit store);
    string k = "load";
    if (store) k = "store";
    return k;
  endfunction

  // The instruction whose tag the new one reuses
  function string old_name();
    string n = "L";
    if (reuse_st) n = "S1";
    return n;
  endfunction

  function string variant();
    string nk = kind(new_store);
    string sk = kind(sc_store);
    return $sformatf(
        "new %s with %s's tag, scalar %s, write latency %0d, hold %0d",
        nk,
        old_name(),
        sk,
        wlat,
        hold
    );
  endfunction

  virtual function string prepare();
    string s;
    if ($value$plusargs("tr_new=%s", s)) begin
      if (s == "store") new_store = 1;
      else if (s == "load") new_store = 0;
      else return {"+tr_new must be store or load, not ", s};
    end
    if ($value$plusargs("tr_scalar=%s", s)) begin
      if (s == "store") sc_store = 1;
      else if (s == "load") sc_store = 0;
      else return {"+tr_scalar must be store or load, not ", s};
    end
    void'($value$plusargs("tr_wlat=%d", wlat));
    void'($value$plusargs("tr_hold=%d", hold));
    void'($value$plusargs("tr_device=%d", device));
    if ($value$plusargs("tr_reuse=%s", s)) begin
      if (s == "store") reuse_st = 1;
      else if (s == "load") reuse_st = 0;
      else return {"+tr_reuse must be store or load, not ", s};
    end
    e.axi.wlat_min = wlat;
    e.axi.wlat_max = wlat;
    e.init_data();
    mon = new(e);
    for (int unsigned k = 0; k < NREG; k++) begin
      pa[k]  = cfg.data_base + 64'h1000 * (longint'(k) + 1);
      rgi[k] = mon.add_region(pa[k], NB);
    end
    if (!new_store && device) e.tbl.device[pa[new_reg]>>12] = 1;
    return "";
  endfunction

  // The new instruction on region r, left uncommitted hold cycles after its resolution.
  function host_item add_new_insn(host_seq s, int unsigned r);
    host_item it;
    if (new_store) begin
      it = mem_op(s, "vse32.v", unit_insn(1, pip_isa_pkg::UMOP_UNIT, 1, 1, 4, 3), pa[r], 4, 0, VL);
    end else begin
      it = mem_op(s, "vle32.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 1, 4, 4), pa[r], 4, 0, VL);
    end
    it.commit_hold = hold;
    return it;
  endfunction

  // The instructions after the vadd.vv run (the tag reuse), before the scalar access.
  virtual function void add_new(host_seq s);
    i_new = add_new_insn(s, new_reg);
  endfunction

  function host_seq make_program();
    host_seq s = new();
    void'(op(s, "vmv.v.x", vmv_vx(1), 64'h1111_1111, 4, 0, VL));
    void'(op(s, "vmv.v.x", vmv_vx(3), 64'h3333_3333, 4, 0, VL));
    i_s1 = mem_op(s, "vse32.v", unit_insn(1, pip_isa_pkg::UMOP_UNIT, 1, 1, 4, 1), pa[0], 4, 0, VL);
    i_l  = mem_op(s, "vle32.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 1, 4, 2), pa[1], 4, 0, VL);
    for (int unsigned i = 0; i < 2 * N - 1 - int'(reuse_st); i++) begin
      i_last = op(
          s,
          "vadd.vv",
          host_isa::opv(
              pip_isa_pkg::F6_VADD, pip_isa_pkg::F3_OPIVV, 1, 16, 17, 8 + int'(i % 8)
          ),
          0,
          4,
          0,
          VL
      );
    end
    add_new(s);
    if (scalar_late()) begin
      host_seq t = new();
      i_sc = t.add_scalar(sc_store);
    end else begin
      i_sc = s.add_scalar(sc_store);
    end
    return s;
  endfunction

  // The scalar access is handed to the host only after the directed flush (a kill probe
  // without a next instruction: the host asks at once for an access at the head of its
  // program, and flushes nothing while it asks).
  virtual function bit scalar_late();
    return 0;
  endfunction

  // Called after the program is loaded, before its first dispatch.
  virtual function void arm();
  endfunction

  task automatic monitor();
    forever begin
      @(posedge e.cvif.clk);
      if (e.cvif.rst_n) mon.sample(e.cvif.cycle);
    end
  endtask

  virtual task body();
    host_seq s;
    longint unsigned start;
    e.wait_cycles(8);
    while (!e.hvif.disp_ready) e.wait_cycles(1);
    fork
      monitor();
    join_none
    s = make_program();
    e.host.load(s);
    arm();
    start = e.cyc;
    ended = 0;
    while (e.cyc < start + longint'(CASE_BOUND)) begin
      e.wait_cycles(1);
      if (scalar_late() && i_sc != null && e.host.df_flushed) begin
        e.host.prog.push_back(i_sc);
        i_sc = null;
      end
      if (e.host.idle() && e.axi.rd_outstanding() == 0 && e.axi.wr_outstanding() == 0 &&
          e.xl.outstanding() == 0) begin
        ended = 1;
        break;
      end
    end
    if (!ended) begin
      tb_log::error(
          $sformatf(
          "tagreuse (%s): not ended within %0d cycles: %s", variant(), CASE_BOUND, host_state()));
    end
    e.wait_cycles(4);
  endtask

  // ---- checks
  function test_lsu_tagreuse_mon::ins_t get(host_item it, ref string why);
    int i = mon.find_pc(it.disp.pc);
    test_lsu_tagreuse_mon::ins_t x;
    if (i < 0) begin
      why = {why, (why == "") ? "" : "; ", it.name, " never dispatched"};
      x.pc = 0;
      x.tag = '0;
      x.disp = 0;
      x.resol = 0;
      x.commit = 0;
      x.cpl = 0;
      x.kill = 0;
      return x;
    end
    return mon.ins[i];
  endfunction

  static function void add(ref string why, input string r);
    if (r == "") return;
    why = {why, (why == "") ? "" : "; ", r};
  endfunction

  // Extra conditions of the case (a subclass's instructions); returns failure reasons.
  virtual function string hit_extra(test_lsu_tagreuse_mon::ins_t o, longint unsigned s1_ack);
    return "";
  endfunction

  // Did the sequence make the case? Returns the reasons it did not.
  // o: the instruction whose tag the new one reuses (L, or S1 with +tr_reuse=store).
  function string hit_check(test_lsu_tagreuse_mon::ins_t o, test_lsu_tagreuse_mon::ins_t n,
                            longint unsigned s1_ack);
    string why = "";
    string on = old_name();
    bit has_new = i_new != null;
    pip_pkg::pip_tag_t t = n.tag;
    if (!has_new) begin
      test_lsu_tagreuse_mon::ins_t v = get(i_last, why);
      t = v.tag;
    end
    if (has_new && n.tag != o.tag) begin
      add(why, $sformatf("new instruction tag %0d, %s's %0d", n.tag, on, o.tag));
    end
    if (o.cpl == 0 || s1_ack == 0 || o.cpl >= s1_ack) begin
      add(why, $sformatf(
          "%s completed in cycle %0d, not before S1's last B (%0d)", on, o.cpl, s1_ack));
    end
    if (has_new && (s1_ack == 0 || n.disp >= s1_ack)) begin
      add(why, $sformatf(
          "new instruction dispatched in cycle %0d, not before S1's last B (%0d)", n.disp, s1_ack));
    end
    if (!mon.ord_seen || mon.ord_tag != t || mon.ord_store != sc_store) begin
      add(why, $sformatf(
          "ordering request seen %0d, tag %0d, store %0d", mon.ord_seen, mon.ord_tag, mon.ord_store
          ));
    end
    if (has_new && hold != 0 && (n.commit == 0 || mon.ord_first >= n.commit)) begin
      add(why, $sformatf(
          "ordering request from cycle %0d, not before the commit (%0d)", mon.ord_first, n.commit));
    end
    if (has_new && hold != 0 && n.commit != 0 && n.commit < n.resol + longint'(hold)) begin
      add(why, $sformatf(
          "new instruction committed %0d cycles after its resolution, not %0d",
          n.commit - n.resol,
          hold
          ));
    end
    if (has_new && hold == 0 && (n.commit == 0 || n.commit >= s1_ack)) begin
      add(why, $sformatf(
          "new instruction committed in cycle %0d, not before S1's last B (%0d)", n.commit, s1_ack
          ));
    end
    add(why, hit_extra(o, s1_ack));
    return why;
  endfunction

  virtual function string check();
    string why = ended ? "" : "the case did not end";
    string miss = "";
    string bad = "";
    test_lsu_tagreuse_mon::ins_t s1 = get(i_s1, miss);
    test_lsu_tagreuse_mon::ins_t l = get(i_l, miss);
    test_lsu_tagreuse_mon::ins_t n = '{default: 0};
    test_lsu_tagreuse_mon::reg_t r0 = mon.rg[rgi[0]];
    test_lsu_tagreuse_mon::reg_t r1 = mon.rg[rgi[1]];
    test_lsu_tagreuse_mon::reg_t rn = mon.rg[rgi[new_reg]];
    string wait_names[$];
    longint unsigned wait_cyc[$];
    longint unsigned last = 0;
    longint unsigned hs = mon.ord_hs;
    if (i_new != null) n = get(i_new, miss);
    tb_log::info($sformatf("tagreuse (%s): %s", variant(), pip_cfg_pkg::CFG_NAME));
    tb_log::info($sformatf(
                 {
                   "tagreuse: S1 tag %0d dispatched %0d, last W %0d, last B %0d (write latency ",
                   "%0d); L tag %0d dispatched %0d, first AR %0d, first R %0d (read latency %0d), ",
                   "last R %0d, completed %0d"
                 },
                 s1.tag,
                 s1.disp,
                 r0.last_w,
                 r0.acked,
                 r0.acked - r0.last_w,
                 l.tag,
                 l.disp,
                 r1.first_ar,
                 r1.first_r,
                 r1.first_r - r1.first_ar,
                 r1.read,
                 l.cpl
                 ));
    if (i_new != null)
      tb_log::info($sformatf(
                   {
                     "tagreuse: new %s tag %0d dispatched %0d, resolved %0d, committed %0d, ",
                     "completed %0d; its region: first AW %0d, last B %0d, first AR %0d, last R %0d"
                   },
                   kind(
                       new_store
                   ),
                   n.tag,
                   n.disp,
                   n.resol,
                   n.commit,
                   n.cpl,
                   rn.first_aw,
                   rn.acked,
                   rn.first_ar,
                   rn.read
                   ));
    // What the scalar access waits for (host interface, "Ordering handshake")
    wait_names.push_back("S1's last B");
    wait_cyc.push_back(r0.acked);
    if (i_new != null && new_store) begin
      wait_names.push_back("the new store's last B");
      wait_cyc.push_back(rn.acked);
    end
    if (sc_store) begin
      wait_names.push_back("L's last R");
      wait_cyc.push_back(r1.read);
      if (i_new != null && !new_store) begin
        wait_names.push_back("the new load's last R");
        wait_cyc.push_back(rn.read);
      end
    end
    foreach (wait_cyc[i]) if (wait_cyc[i] > last) last = wait_cyc[i];
    tb_log::info($sformatf(
                 "tagreuse: scalar %s tag %0d requested %0d, o_ord_ready handshake %0d, %s %0d",
                 kind(
                     sc_store
                 ),
                 mon.ord_tag,
                 mon.ord_first,
                 hs,
                 "last awaited AXI event",
                 last
                 ));
    if (miss != "") return {why, (why == "") ? "" : "; ", miss};
    foreach (wait_cyc[i]) begin
      if (hs != 0 && (wait_cyc[i] == 0 || hs <= wait_cyc[i])) begin
        add(bad, $sformatf(
            "o_ord_ready (scalar %s) in cycle %0d, before %s (%s)",
            kind(
                sc_store
            ),
            hs,
            wait_names[i],
            (wait_cyc[i] == 0) ? "not yet come" : $sformatf(
                "cycle %0d", wait_cyc[i]
            )
            ));
      end
    end
    if (hs == 0) begin
      add(bad, "the scalar access never proceeded");
    end else if (bad == "" && hs > last + READY_BOUND) begin
      add(bad, $sformatf(
          "o_ord_ready only in cycle %0d, %0d cycles after the last awaited event", hs, hs - last));
    end
    if (mon.n_w_orphan != 0 || mon.n_b_orphan != 0 || mon.n_r_orphan != 0) begin
      add(bad, $sformatf(
          "port monitor: %0d W beats, %0d B and %0d R without their burst",
          mon.n_w_orphan,
          mon.n_b_orphan,
          mon.n_r_orphan
          ));
    end
    miss = hit_check(reuse_st ? s1 : l, n, r0.acked);
    begin
      string c = "made";
      string o = "as specified";
      if (miss != "") c = {"missed: ", miss};
      if (bad != "") o = "violated";
      tb_log::info($sformatf("tagreuse: case %s; ordering %s", c, o));
    end
    if (miss != "") add(why, {"the sequence missed the case: ", miss});
    if (bad != "") add(why, bad);
    return why;
  endfunction
endclass : test_lsu_tagreuse
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
