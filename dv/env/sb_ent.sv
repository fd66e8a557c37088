// sb_ent: the scoreboard's record of one dispatched instruction, from dispatch to completion.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class sb_ent;
  pip_pkg::pip_tag_t tag;
  pip_pkg::pip_disp_t disp;
  longint unsigned disp_cyc;
  bit is_mem;
  bit is_store;
  bit resolved;
  pip_pkg::pip_resol_t res;
  longint unsigned seq;  // reference-model instruction number, from commit
  int sb_id = -1;  // scoreboard entry of the RTL, from allocation
  bit exp_word[int];  // VRF words the model wrote
  int unsigned got_word[int];  // VRF words the RTL wrote, and how often
  longint unsigned commit_cyc;
  longint unsigned first_wr_cyc;
  bit any_wr;
  // Cycle records for the benchmarks
  longint unsigned alloc_cyc;
  longint unsigned cpl_cyc;
  longint unsigned wr_cyc[int];  // VRF word -> cycle of its write
  bit dup_idx;  // indexed store with duplicate element addresses
  longint unsigned b_reorder0;  // the AXI agent's reordered write responses at its commit
  longint unsigned first_rd[int];  // VRF word -> first operand read request (any requester)
  // Store with a bus error in the model: physical address of each active body element it
  // wrote (element order) and the element bytes, kept for its bus-error address check
  longint unsigned st_elem[$];
  int unsigned st_eb;
  // Store: how often each byte of its active body elements is still to be strobed by a write
  // burst attributed to it, and their sum (the scoreboard's write attribution)
  int unsigned st_left[longint unsigned];
  longint unsigned st_nleft;
  // The model's bus error of the instruction (address, response, write), kept at commit: the
  // LSU may report a load's event after its completion, when the model's result is released
  longint unsigned berr_addr;
  longint unsigned berr_resp;
  longint unsigned berr_write;

  function string sprint();
    return $sformatf(
        "tag %0d insn %h opa %h vtype %h vl %0d vstart %0d frm %0d",
        tag,
        disp.insn,
        disp.opa,
        disp.vtype,
        disp.vl,
        disp.vstart,
        disp.frm
    );
  endfunction
endclass : sb_ent
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
