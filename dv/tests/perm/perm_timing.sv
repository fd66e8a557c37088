// perm_timing: the cycle counts of doc/units/perm.rst that the bench checks, in one place (a
// change of the specification's timing is a change of one constant here). Cycles count from
// the acceptance of an instruction (cycle 0) into an idle unit, with every hazard check passing
// and every read granted at once, and the bench's writeback returning each credit W cycles
// after its token. Sections of the specification: "Credits, throughput and latency" (LC_*,
// T_*), "Launched steps, VRF reads and ordering" (T_GRANT, the token order), "Datapaths"
// (integer tree, FP engine, vcompress wait), "Parameters" (OLDQ_DEPTH, FBUF_DEPTH).
class perm_timing;
  localparam int RDL = int'(pip_pkg::VRF_RD_LAT);
  localparam int NLG = $clog2(pip_cfg_pkg::NLANES);
  // First hazard check of an instruction; a step launches in the cycle its check passes
  localparam int T_CHECK = 2;
  // A launched step is at the head of the launched-step queue and granted in the next cycle;
  // its data cycle D0 is VRF_RD_LAT cycles after the grant
  localparam int T_GRANT = 1;
  // Token latency Lc from D0 to o_res, per path
  localparam int LC_SLIDE = 5;  // slides, vcompress (PRIME, SRC, TAIL)
  localparam int LC_GATHER = 2;
  localparam int LC_MSBF = 2;  // vmsbf, vmsif, vmsof
  localparam int LC_CPOP = 3;  // vcpop, vfirst
  localparam int LC_IOTA = 4;
  localparam int LC_FIN = 2;  // FIN, MV, CMPL
  // Integer reductions: the FIN's token leaves NLG + 3 - w + INT_RED_TOK cycles after the
  // last SRC's D0 (w = log2 bytes of the destination width); the FIN is not granted before
  // the tree's first step, INT_RED_T0 cycles after that D0
  localparam int INT_RED_TOK = 5;
  localparam int INT_RED_T0 = 2;
  // FP engine: cycles per level of FP_ADD/FP_WADD rows (R) and of min/max rows
  localparam int R_SUM = 4;
  localparam int R_MINMAX = 1;
  // Levels of the pairing holds (a value of level J_W sums the EGs of 8 registers), and the
  // cycle between storing the last partial and the start of the fold
  localparam int J_W = $clog2(8 * pip_pkg::EGS_PER_REG);
  localparam int T_FOLD = 1;
  localparam int T_DECIDE = 1;
  // Ordered sums: R_SUM cycles per active element plus OSUM_FIXED from acceptance to the token
  localparam int OSUM_FIXED = 14;
  // vcompress: the wait for the packed count costs one cycle when the count is known before
  // the source pass ends, at most VC_WAIT_MAX otherwise
  localparam int VC_WAIT_MAX = RDL + 4;
  // Old-destination queue: OLDQ_DEPTH credits around a loop of OLD_LOOP cycles
  localparam int OLDQ_DEPTH = 4;
  localparam int OLD_LOOP = 1 + 1 + RDL + LC_SLIDE;
  localparam int FBUF_DEPTH = 6;
  // Result credits and the unit's part of their loop: L = T_GRANT + RDL + LC_SLIDE + W + 1
  localparam int CREDITS = int'(pip_pkg::resq_depth(32'(pip_pkg::UNIT_PERM)));

  // Cycle of the token of a step launched in cycle t on a path of latency lc.
  static function int token_at(int t, int lc);
    return t + T_GRANT + RDL + lc;
  endfunction

  // The credit loop of a long slide with credits back w cycles after each token.
  static function int credit_loop(int w);
    return T_GRANT + RDL + LC_SLIDE + w + 1;
  endfunction

  // Cycles from token 0 to token CREDITS of a slide of more than CREDITS tokens.
  static function int slide_span(int w);
    return (credit_loop(w) > CREDITS) ? credit_loop(w) : CREDITS;
  endfunction

  // Integer reduction: token cycles after the last SRC's D0, destination width w (log2 bytes).
  static function int int_red_tok(int w);
    int t;
    int floor_t;
    t = NLG + 3 - w + INT_RED_TOK;
    floor_t = INT_RED_T0 + RDL + LC_FIN;
    return (t > floor_t) ? t : floor_t;
  endfunction

  static function int popcount(int n);
    int c;
    c = 0;
    for (int b = 0; b < 32; b++) c += (n >> b) & 1;
    return c;
  endfunction

  // Trailing one bits of n: the carries of the last leaf of the binary counter.
  static function int carries(int n);
    int c;
    c = 0;
    while (((n >> c) & 1) == 1) c++;
    return c;
  endfunction

  // Unordered FP reduction over n source EGs: the rows in series after the last leaf is
  // taken. low = 1 gives the last leaf's own chain (carries, then the fold of the remaining
  // levels); low = 0 a bound covering rows still in flight (clog2(n) pairing levels).
  // wide: vfwredusum (each leaf's widening row first); word: w = 32 (the in-word step).
  static function int tree_rows(int n, bit low, bit wide, bit word);
    int pair;
    pair = low ? carries(n - 1) : $clog2(n);
    return int'(wide) + pair + popcount(n) - 1 + NLG + int'(word) + 1;
  endfunction

  // Token of a FIN after the reduction's last row (issued in cycle x - r) returns in cycle x:
  // the FIN is granted once that row is in flight and returns within VRF_RD_LAT - 1 cycles.
  static function int fin_tok(int x, int r);
    int g;
    g = x - (RDL - 1);
    if (x - r > g) g = x - r;
    return g + RDL + LC_FIN;
  endfunction

  // Token bounds of an unordered FP reduction over n source EGs, in cycles after the last
  // SRC's D0: the last leaf is taken in D0 + 1 at the earliest; the fold (or the lane steps)
  // starts T_FOLD cycles after the last partial is stored, at once from a value of level
  // J_W; every row costs r; a head waits at most once for every pairing row issued by a
  // result (n - popcount(n) of them).
  static function int tree_tok_min(int n, int r, bit wide, bit word);
    int f;
    f = (n == (1 << J_W)) ? 0 : T_FOLD;
    return fin_tok(1 + T_DECIDE + f + r * tree_rows(n, 1'b1, wide, word), r);
  endfunction

  static function int tree_tok_max(int n, int r, bit wide, bit word);
    return
        fin_tok(1 + T_DECIDE + (n - popcount(n)) + T_FOLD + r * tree_rows(n, 1'b0, wide, word), r);
  endfunction
endclass
