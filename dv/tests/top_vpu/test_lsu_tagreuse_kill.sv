// test_lsu_tagreuse_kill: a kill of an instruction that reuses the tag of a completed load
// whose LSU queue entry is still held behind an older store waiting for its write responses,
// then the scalar ordering handshake for the instruction dispatched next with the same tag
// (host interface, "Instruction tags": a flush of tag F rewinds the tag counter to F;
// "Flush"; "Ordering handshake"; LSU specification, "Tags", "Kill": a kill applies to
// uncommitted instructions only). The program of test_lsu_tagreuse, where the new instruction
// is preceded by K, an instruction of the same kind on P2 (vse32.v v3 or vle32.v v4), which
// gets L's tag (+tr_reuse=store: S1's) and which the host flushes KDLY cycles after its
// dispatch (+tr_kill_dly, 8), before S1's last B, and never commits; the next dispatch comes
// GAP cycles after the flush: the new instruction, on P3 (a device page for a load), which
// gets the same tag again. Expected: K writes nothing; the ordering handshake as in
// test_lsu_tagreuse, for the new instruction. With +tr_next=0 no instruction follows K: the
// scalar access comes after the flush with the tag of the last vadd.vv and waits for S1's
// write response (and, a scalar store, L's data) only. The test also checks that K had the
// reused tag and was killed before S1's last B.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_lsu_tagreuse_kill extends test_lsu_tagreuse;
  localparam int unsigned GAP = 2;
  int unsigned kdly = 8;
  bit next = 1;  // a new instruction after the kill (+tr_next)
  host_item i_kill;

  function new();
    super.new();
    name = "lsu_tagreuse_kill";
    new_reg = 3;
  endfunction

  virtual function string prepare();
    void'($value$plusargs("tr_kill_dly=%d", kdly));
    void'($value$plusargs("tr_next=%d", next));
    return super.prepare();
  endfunction

  virtual function void add_new(host_seq s);
    i_kill = add_new_insn(s, 2);
    i_kill.commit_hold = 0;
    i_new = next ? add_new_insn(s, new_reg) : null;
  endfunction

  virtual function bit scalar_late();
    return !next;
  endfunction

  virtual function void arm();
    e.host.directed_flush(i_kill, kdly, GAP, 0);
  endfunction

  virtual function string hit_extra(test_lsu_tagreuse_mon::ins_t o, longint unsigned s1_ack);
    string why = "";
    test_lsu_tagreuse_mon::ins_t k = get(i_kill, why);
    tb_log::info($sformatf(
                 "tagreuse: K tag %0d dispatched %0d, killed %0d; %0d bytes of its region written",
                 k.tag,
                 k.disp,
                 k.kill,
                 mon.strobed(
                     rgi[2]
                 )
                 ));
    if (why != "") return why;
    if (k.tag != o.tag) add(why, $sformatf("K's tag %0d, the reused tag %0d", k.tag, o.tag));
    if (k.kill == 0 || k.kill >= s1_ack) begin
      add(why, $sformatf("K killed in cycle %0d, not before S1's last B (%0d)", k.kill, s1_ack));
    end
    if (k.commit != 0) add(why, $sformatf("K committed in cycle %0d", k.commit));
    return why;
  endfunction

  virtual function string check();
    string why = super.check();
    if (mon.strobed(rgi[2]) != 0) begin
      add(why, $sformatf("the killed instruction K's region: %0d bytes written", mon.strobed(rgi[2])
          ));
    end
    return why;
  endfunction
endclass : test_lsu_tagreuse_kill
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
