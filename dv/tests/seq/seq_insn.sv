// seq_insn: one issued instruction of the sequencer bench: its dispatch record, decode,
// scoreboard entry and the EG words the reference model writes (word -> final value), with
// the progress the bench observed (words written, flags, cycles for the latency check).
class seq_insn;
  // Written and read through handles by seq_test, which the linter does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  pip_pkg::pip_disp_t d;
  pip_pkg::pip_dec_t  dec;
  pip_pkg::pip_sbid_t sb_id;
  pip_pkg::pip_eg_t   exp_word[int];
  bit                 written[int];
  bit                 exp_vxsat;
  bit                 vxsat_seen;
  bit                 done;
  int                 last_word;
  int unsigned        n_tokens;
  bit                 v0_rd;  // reads v0 as mask or carry
  bit                 writes_v0;  // writes a word of v0
  int unsigned        cyc_issue;
  int unsigned        cyc_hz;  // first hazard check that passed
  int unsigned        cyc_res;  // first token
  bit                 vec_read;  // the first micro-op reads a vector operand
  bit                 clean;  // issued into an idle sequencer with no stalls
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  function string describe();
    pip_pkg::pip_valu_op_e op;
    op = pip_pkg::pip_valu_op_e'(dec.op);
    return $sformatf(
        "%s insn %h sew %0d lmul %0d vl %0d vstart %0d vm %0d vta %0d vma %0d vd %0d vs2 %0d %s%0d",
        op.name(),
        d.insn,
        d.vtype.vsew,
        d.vtype.vlmul,
        d.vl,
        d.vstart,
        dec.vm,
        d.vtype.vta,
        d.vtype.vma,
        dec.vd,
        dec.vs2,
        "vs1 ",
        dec.vs1
    );
  endfunction
endclass
