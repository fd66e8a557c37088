// perm_insn: one instruction of the permute-unit bench. It extends the sequencer bench's
// record (dispatch, decode, scoreboard id, the model's written words and the progress seen)
// with what PERM adds: the scalar result and flags the model returns, the step list of
// doc/units/perm.rst (perm_plan), the hazard checks and reads seen so far, and the scoreboard
// entry of doc/units/sched.rst (ranges and progress pointers). The same record describes the
// other-unit instructions the bench interleaves (a load that writes a register group, a store
// that reads one, in word order), which only take part in the scoreboard.
class perm_insn extends seq_insn;
  localparam int KIND_PERM = 0;
  localparam int KIND_LOAD = 1;
  localparam int KIND_STORE = 2;

  // Written and read through handles by perm_test, perm_sb and perm_plan.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  int kind;
  int unsigned uid;  // program order
  bit exp_xres_valid;
  logic [63:0] exp_xres;
  logic [4:0] exp_fflags;
  logic [4:0] fflags_seen;
  logic [63:0] last_xres;
  bit accepted;
  bit last_seen;
  int unsigned cyc_accept;
  int unsigned cyc_last;
  int unsigned tok_cyc[$];  // cycle of each token

  // Steps of doc/units/perm.rst and what was seen of them
  perm_step steps[$];
  int chk_idx[$];  // indices of the checked steps, in order
  int rd_idx[$];  // indices of the reading steps, in order
  int n_chk;  // checked steps seen in the hazard stage
  int n_rd;  // reads requested so far
  bit passed_wr[int];  // destination words of passed checks
  bit passed_rd[int];  // role * 4096 + word of passed checks
  int unsigned chk_at[int];  // cycle in which checked step n first appeared
  int unsigned rd_at[$];  // cycle of the grant of each read, in order
  int n_old;  // OLD steps
  int n_packed;  // vcompress: packed count P
  int tail_idx;  // vcompress: index of the first step after the source pass
  int src_last;  // index of the last SRC step (vcompress, reductions)
  int mw_last;  // vcompress: index of the last MASKW step
  bit plan_ok;  // the step sequence matched so far (for error throttling)

  // Scoreboard entry (doc/units/sched.rst, "Scoreboard entry")
  sb_range rg = new();

  // Register words the instruction reads, before it executes (for failure reports)
  pip_pkg::pip_eg_t pre[int];

  // Other-unit instruction: the words it writes (load) or reads (store), in order
  int ph_words[$];
  int ph_pos;
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  function new();
    plan_ok = 1'b1;
    fflags_seen = 5'b0;  // a 4-state member starts random under random initial state
  endfunction

  function string describe();
    pip_pkg::pip_perm_op_e op;
    if (kind == KIND_LOAD) return $sformatf("load #%0d of words %p", uid, ph_words);
    if (kind == KIND_STORE) return $sformatf("store #%0d of words %p", uid, ph_words);
    op = pip_pkg::pip_perm_op_e'(dec.op);
    return $sformatf(
        {
          "#%0d %s insn %h sew %0d lmul %0d vl %0d vstart %0d vm %0d vta %0d vma %0d",
          " vd %0d vs2 %0d vs1 %0d opa %h frm %0d"
        },
        uid,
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
        dec.vs1,
        d.opa,
        d.frm
    );
  endfunction
endclass
