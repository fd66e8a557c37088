// perm_step: one step of a PERM instruction as doc/units/perm.rst ("Steps") defines it: its
// kind, the VRF read it makes (role, word), the destination word its hazard check names,
// whether it produces a token and the token latency Lc of its path. perm_plan builds the
// list of an instruction; perm_test compares the hazard requests and VRF reads with it.
class perm_step;
  // Kinds (doc/units/perm.rst, "Steps")
  localparam int K_OLD = 0;
  localparam int K_PRIME = 1;
  localparam int K_SRC = 2;
  localparam int K_IDX = 3;
  localparam int K_MASKW = 4;
  localparam int K_VS1 = 5;
  localparam int K_IOTA = 6;
  localparam int K_TAIL = 7;
  localparam int K_FIN = 8;
  localparam int K_MV = 9;
  localparam int K_CMPL = 10;

  // Read and written through handles by perm_plan and perm_test.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  int kind;
  int iter;  // j, k, w or c of the step's iteration
  bit rd;  // reads a VRF word
  int role;
  int rd_word;
  bit chk;  // has a hazard check (every kind but CMPL)
  bit wr;  // the check names a destination word
  int wr_word;
  bit emit;  // always produces a token
  bit maybe;  // may produce a token (vcompress)
  bit tok;  // produces a token, as the bench expects it (vcompress SRC: from the mask)
  bit last;
  int lc;  // cycles from the data cycle D0 to the token
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // Same read and checked destination: the hazard requests of the two steps are equal.
  function bit same_request(perm_step o);
    return rd == o.rd && (!rd || (role == o.role && rd_word == o.rd_word)) && wr == o.wr &&
        (!wr || wr_word == o.wr_word) && chk == o.chk;
  endfunction

  function string name();
    string k[11] = '{
        "OLD",
        "PRIME",
        "SRC",
        "IDX",
        "MASKW",
        "VS1",
        "IOTA",
        "TAIL",
        "FIN",
        "MV",
        "CMPL"
    };
    return $sformatf(
        "%s %0d (read %0d role %0d word %0d, check %0d write %0d word %0d)",
        k[kind],
        iter,
        rd,
        role,
        rd_word,
        chk,
        wr,
        wr_word
    );
  endfunction
endclass
