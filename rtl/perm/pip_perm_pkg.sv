// pip_perm_pkg: types and helpers of the permute and reduction unit (the PERM specification).
//
// The instruction descriptor is computed at acceptance; a step is one VRF read (or none) with
// the control its datapath needs; a pre-token is a datapath's result before the result stage
// computes the byte enables. Element e of an EG at width u occupies bytes
// [e << u, (e + 1) << u); EPE(u) = DLEN_BYTES >> u.
// The constants serve the unit's modules; a design that compiles the file list without
// instantiating pip_perm leaves some of them unused.
/* verilator lint_off UNUSEDPARAM */
package pip_perm_pkg;

  import pip_cfg_pkg::*;
  import pip_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned DB = DLEN_BYTES;
  localparam int unsigned DB_L2 = $clog2(DLEN_BYTES);
  localparam int unsigned DLEN_L2 = $clog2(DLEN);
  localparam int unsigned NL_L2 = $clog2(NLANES);
  // EG index within a group of up to 8 registers
  localparam int unsigned J_W = $clog2(8 * EGS_PER_REG);
  // Signed source EG index of a slide: j + delta with |delta| clamped to 2^(J_W+1)
  localparam int unsigned C_W = J_W + 3;
  // Element or bit bound inside one EG or mask word (0 .. DLEN)
  localparam int unsigned OFS_W = DLEN_L2 + 1;
  // Token latency after the data cycle (D0) and the ordering counter
  localparam int unsigned LC_W = 3;
  localparam int unsigned REM_W = 4;
  // Offsets and vlmax: 0 .. VLEN
  localparam int unsigned OFF_W = VL_W;
  // Running counts of viota / vcompress / vcpop: 0 .. VLEN
  localparam int unsigned CNT_W = VL_W;
  // Elements of an FP EG (SEW >= 32)
  localparam int unsigned FEPE = DLEN_BYTES / 4;

  // Token latencies (o_res valid LC cycles after the data cycle of the step)
  localparam logic [LC_W-1:0] LC_SLIDE = LC_W'(5);
  localparam logic [LC_W-1:0] LC_GATHER = LC_W'(2);
  localparam logic [LC_W-1:0] LC_MSET = LC_W'(2);  // vmsbf, vmsif, vmsof
  localparam logic [LC_W-1:0] LC_CPOP = LC_W'(3);  // vcpop, vfirst
  localparam logic [LC_W-1:0] LC_IOTA = LC_W'(4);
  localparam logic [LC_W-1:0] LC_SHORT = LC_W'(2);  // FIN, MV, CMPL

  // ---------------------------------------------------------------------------------------
  // Datapaths and step kinds
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PATH_SLIDE  = 3'd0,  // slides, vcompress
    PATH_GATHER = 3'd1,  // vrgather, vrgatherei16
    PATH_RED    = 3'd2,  // integer reductions
    PATH_FRED   = 3'd3,  // FP reductions
    PATH_MASK   = 3'd4   // vcpop, vfirst, vmsbf/vmsif/vmsof, viota, scalar moves, completions
  } pip_perm_path_e;
  localparam int unsigned NPATHS = 5;

  typedef enum logic [3:0] {
    K_OLD   = 4'd0,   // old destination word into the old-destination queue
    K_PRIME = 4'd1,   // first source EG of a slide (held part only)
    K_SRC   = 4'd2,   // source EG
    K_IDX   = 4'd3,   // index EG (or scalar index) of a gather
    K_MASKW = 4'd4,   // mask word
    K_VS1   = 4'd5,   // scalar element 0 of vs1 (reductions)
    K_IOTA  = 4'd6,   // one viota destination EG (no read)
    K_TAIL  = 4'd7,   // one vcompress destination EG after the source pass (no read)
    K_FIN   = 4'd8,   // reduction result (reads the old vd EG 0 when tail-undisturbed)
    K_MV    = 4'd9,   // vmv.x.s, vfmv.f.s
    K_CMPL  = 4'd10   // completion token, no read
  } pip_perm_kind_e;

  // Step-generator phases
  typedef enum logic [3:0] {
    PH_START  = 4'd0,  // PRIME (slides) or VS1 (reductions)
    PH_OLD    = 4'd1,
    PH_PRE    = 4'd2,  // IDX half 0 (gathers) or MASKW (vcompress, viota)
    PH_PRE2   = 4'd3,  // IDX half 1 (vrgatherei16 at SEW 8)
    PH_MAIN   = 4'd4,  // SRC, MASKW (mask sources) or IOTA
    PH_TAIL   = 4'd6,
    PH_FIN    = 4'd7,
    PH_SINGLE = 4'd8,  // MV or CMPL
    PH_TWAIT  = 4'd9   // vcompress: waits for the packed count (no step)
  } pip_perm_ph_e;

  // Token kinds at the result stage
  typedef enum logic [1:0] {
    TK_ELEM = 2'd0,  // element layout: byte enables from the element bounds
    TK_MASK = 2'd1,  // mask layout: merged bit by bit, be_new all ones
    TK_NOWR = 2'd2   // no write (scalar result or completion)
  } pip_perm_tk_e;

  // ---------------------------------------------------------------------------------------
  // Instruction descriptor (pip_perm_desc)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    pip_sbid_t             sb_id;
    pip_perm_op_e          op;
    pip_perm_path_e        path;
    logic [1:0]            sew;
    logic [1:0]            eew_vd;    // reductions: destination width
    logic                  mask_en;   // v0 masks the elements
    logic                  vma;
    logic                  vta;
    logic [2:0]            frm;
    pip_vl_t               vl;
    pip_vl_t               vstart;
    logic                  empty;     // completion only
    pip_word_t             vd_base;
    pip_word_t             vs1_base;
    pip_word_t             vs2_base;
    logic [J_W-1:0]        j_lo;      // first destination EG
    logic [J_W-1:0]        j_end;     // last iteration: j_hi, or k_hi for mask words
    logic [J_W-1:0]        j_hi;
    logic [J_W-1:0]        nsrc_m1;   // source EGs below vlmax, minus one
    logic [OFF_W-1:0]      vlmax;
    logic                  lo_part;   // vstart mod EPE != 0
    logic                  hi_part;   // vl mod EPE != 0
    // Slides
    logic [OFF_W-1:0]      offc;      // min(OFFSET, VLEN)
    logic [DB_L2-1:0]      rot;       // byte rotation
    logic signed [C_W-1:0] delta;     // source EG = j + delta
    logic                  src_ok;
    logic [J_W-1:0]        src_hi;
    logic                  prime;     // the PRIME step reads a source EG (else no PRIME)
    logic [OFF_W-1:0]      zl;        // vslidedown: elements at or above read zero
    logic [XLEN-1:0]       xs;        // scalar of the one-element slides
    // Gathers
    logic signed [2:0]     rho;       // log2(index EGs per destination EG)
    logic [J_W-1:0]        idx_hi;
    logic                  gvx;       // scalar index (.vx, .vi)
    logic                  s_valid;
    logic [J_W-1:0]        s_seg;
    logic [DB_L2-1:0]      s_sel;
    // First step (phase and iteration)
    pip_perm_ph_e          ph0;
  } pip_perm_ins_t;

  // ---------------------------------------------------------------------------------------
  // Step (hazard stage, launched-step queue, delay line, datapaths)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    pip_sbid_t        sb_id;
    pip_perm_path_e   path;
    pip_perm_kind_e   kind;
    pip_perm_op_e     op;
    logic             rd_en;
    pip_role_e        role;
    pip_word_t        word;
    logic             emit;      // produces a token
    logic             maybe;     // produces a token or returns its credit
    logic             last;      // the instruction's final token
    logic             first;     // first step of its kind: resets running state
    logic             use_old;   // the token merges the queued old word
    logic             wait_res;  // FIN: granted only with the result ready
    logic [LC_W-1:0]  lc;        // token latency after D0
    pip_word_t        wbase;     // vd * EGS_PER_REG
    logic [J_W-1:0]   vj;        // EG (or mask word) of the step's bounds
    logic [J_W-1:0]   jhi;       // last destination EG (vcompress TAIL, slide1down)
    logic [1:0]       eew;       // element width of the bounds and the data
    logic [OFS_W-1:0] lo_c;
    logic [OFS_W-1:0] hi_c;
    logic [OFS_W-1:0] ob_c;
    logic [OFS_W-1:0] zl_c;
    logic             mask_en;
    logic             vma;
    logic             vta;
    logic [J_W-1:0]   c;         // source EG of a gather SRC
    logic [DB_L2-1:0] rot;
    logic             ins0;      // vslide1up: scalar into element 0
    logic             ins1;      // vslide1down: scalar into element hi_c - 1
    logic [XLEN-1:0]  xs;
    logic [1:0]       ipart;     // gather IDX: half (SEW 8, ei16) or part
    logic             ei16;
    logic             gvx;
    logic             s_valid;
    logic [J_W-1:0]   s_seg;
    logic [DB_L2-1:0] s_sel;
    logic [OFF_W-1:0] vlmax;
    logic [2:0]       frm;
  } pip_perm_step_t;


  // ---------------------------------------------------------------------------------------
  // Step programs (the PERM specification, "Steps"); each function reads the descriptor
  // fields of its rule only.
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // Element-layout destination EG j needs the old destination word.
  function automatic logic f_need_old(input pip_perm_ins_t d, input logic [J_W-1:0] j);
    logic [OFF_W+J_W:0] ebase;
    ebase = (OFF_W + J_W + 1)'(j) << (DB_L2 - 32'(d.sew));
    case (d.op)
      PERM_SLIDEUP, PERM_SLIDEDOWN, PERM_SLIDE1UP, PERM_SLIDE1DOWN, PERM_FSLIDE1UP,
      PERM_FSLIDE1DOWN, PERM_RGATHER, PERM_RGATHEREI16, PERM_IOTA: begin
        return (d.mask_en && !d.vma) || ((j == d.j_lo) && d.lo_part) ||
            ((j == d.j_hi) && d.hi_part && !d.vta) ||
            ((d.op == PERM_SLIDEUP) && (ebase < (OFF_W + J_W + 1)'(d.offc)));
      end
      PERM_MSBF, PERM_MSIF, PERM_MSOF: return d.mask_en && !d.vma;
      default: return 1'b0;
    endcase
  endfunction

  // Iteration j starts with an index or mask-word step.
  function automatic logic f_need_pre(input pip_perm_ins_t d, input logic [J_W-1:0] j);
    logic [J_W+3:0] jm;
    jm = (J_W + 4)'(j) & (((J_W + 4)'(8) << d.sew) - (J_W + 4)'(1));
    case (d.op)
      PERM_RGATHER, PERM_RGATHEREI16: return 1'b1;
      PERM_COMPRESS, PERM_IOTA: return (jm == '0);
      default: return 1'b0;
    endcase
  endfunction

  // vrgatherei16 at SEW 8: two index EGs per destination EG.
  function automatic logic f_need_pre2(input pip_perm_ins_t d);
    return (d.path == PATH_GATHER) && (d.rho == 3'sd1);
  endfunction

  // First phase of iteration j.
  function automatic pip_perm_ph_e f_first_ph(input pip_perm_ins_t d, input logic [J_W-1:0] j);
    if (f_need_old(d, j)) return PH_OLD;
    else if (f_need_pre(d, j)) return PH_PRE;
    else if (f_need_pre2(d)) return PH_PRE2;
    else return PH_MAIN;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Pre-token: a datapath's result, one cycle before o_res
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;    // a token leaves
    logic                pop_old;  // pop the old-destination queue (with or without
                                   // a token)
    pip_sbid_t           sb_id;
    pip_word_t           word;
    logic                last;
    pip_perm_tk_e        tk;
    logic [1:0]          eew;
    logic [OFS_W-1:0]    lo_c;
    logic [OFS_W-1:0]    hi_c;
    logic [OFS_W-1:0]    ob_c;
    logic                mask_en;
    logic                vma;
    logic                vta;
    logic [DB-1:0]       v0b;      // v0 bit per element slot
    pip_eg_t             data;
    logic [DLEN-1:0]     mnew;     // mask layout: result bit taken
    logic [DLEN-1:0]     mone;     // mask layout: bit set to one
    logic [FFLAGS_W-1:0] fflags;
    logic [XLEN-1:0]     xres;
  } pip_perm_pre_t;

  // ---------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------
  // Bits below n (thermometer) of a DB-slot vector.
  function automatic logic [DB-1:0] f_below_db(input logic [OFS_W-1:0] n);
    logic [DB-1:0] r;
    for (int unsigned i = 0; i < DB; i++) r[i] = (OFS_W'(i) < n);
    return r;
  endfunction

  // Bits below n of a DLEN-bit mask word.
  function automatic logic [DLEN-1:0] f_below_dlen(input logic [OFS_W-1:0] n);
    logic [DLEN-1:0] r;
    for (int unsigned i = 0; i < DLEN; i++) r[i] = (OFS_W'(i) < n);
    return r;
  endfunction

  // Element slot of each byte at width u: byte b takes slot flag f[b >> u].
  function automatic logic [DB-1:0] f_slot_to_byte(input logic [DB-1:0] f, input logic [1:0] u);
    logic [DB-1:0] r;
    for (int unsigned b = 0; b < DB; b++) r[b] = f[b>>u];
    return r;
  endfunction

  // Valid element slots at width u (e < EPE(u)).
  function automatic logic [DB-1:0] f_eslots(input logic [1:0] u);
    logic [DB-1:0] r;
    for (int unsigned e = 0; e < DB; e++) r[e] = ((e << u) < DB);
    return r;
  endfunction

  // Element bound of EG vj at width u: clamp(x - vj * EPE(u), EPE(u)).
  function automatic logic [OFS_W-1:0] f_bound(input logic [OFF_W-1:0] x, input logic [J_W-1:0] vj,
                                               input logic [1:0] u);
    logic [OFF_W+1:0] base;
    logic [OFF_W+1:0] d;
    logic [OFF_W+1:0] epe;
    base = (OFF_W + 2)'(vj) << (DB_L2 - 32'(u));
    epe  = (OFF_W + 2)'(DB) >> u;
    d    = (OFF_W + 2)'(x) - base;
    if ((OFF_W + 2)'(x) <= base) return '0;
    else if (d >= epe) return OFS_W'(epe);
    else return OFS_W'(d);
  endfunction

  // Bit bound of mask word k: clamp(x - k * DLEN, DLEN).
  function automatic logic [OFS_W-1:0] f_mbound(input logic [OFF_W-1:0] x, input logic [J_W-1:0] k);
    logic [OFF_W+J_W:0] base;
    logic [OFF_W+J_W:0] d;
    base = (OFF_W + J_W + 1)'(k) << DLEN_L2;
    d    = (OFF_W + J_W + 1)'(x) - base;
    if ((OFF_W + J_W + 1)'(x) <= base) return '0;
    else if (d >= (OFF_W + J_W + 1)'(DLEN)) return OFS_W'(DLEN);
    else return OFS_W'(d);
  endfunction

  // Result merge of the reductions at their FIN step: the scalar result in element 0 of vd
  // (element bounds 0 .. 1, no mask), the rest of the word under vd's tail policy, with the
  // reduction's accrued flags. valid and pop_old are those of a FIN that leaves this cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pip_perm_pre_t f_fin_pre(input pip_perm_step_t d0, input logic [63:0] res,
                                              input logic [FFLAGS_W-1:0] fflags);
    pip_perm_pre_t p;
    p.valid   = 1'b1;
    p.pop_old = d0.use_old;
    p.sb_id   = d0.sb_id;
    p.word    = d0.wbase;
    p.last    = 1'b1;
    p.tk      = TK_ELEM;
    p.eew     = d0.eew;
    p.lo_c    = '0;
    p.hi_c    = OFS_W'(1);
    p.ob_c    = '0;
    p.mask_en = 1'b0;
    p.vma     = d0.vma;
    p.vta     = d0.vta;
    p.v0b     = '0;
    p.data    = pip_eg_t'(res);
    p.mnew    = '0;
    p.mone    = '0;
    p.fflags  = fflags;
    p.xres    = '0;
    return p;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Exact binary32 to binary64 conversion of the FP reductions' widening operands: {NV, result}
  // (NV for a signalling NaN, which becomes the canonical NaN).
  function automatic logic [64:0] f_cvt(input logic [31:0] x);
    logic [ 5:0] lz;
    logic [22:0] m;
    logic [10:0] e;
    if (x[30:23] == 8'hff) begin
      if (x[22:0] != '0) return {!x[22], 64'h7ff8_0000_0000_0000};
      else return {1'b0, x[31], 11'h7ff, 52'h0};
    end else if (x[30:23] == 8'h00) begin
      if (x[22:0] == '0) return {1'b0, x[31], 63'h0};
      lz = '0;
      for (int i = 0; i < 23; i++) begin
        if (x[i]) lz = 6'(22 - i);
      end
      m = x[22:0] << (lz + 6'd1);
      e = 11'(1023 - 127) - 11'(lz);
      return {1'b0, x[31], e, m, 29'h0};
    end else begin
      return {1'b0, x[31], 11'(x[30:23]) + 11'(1023 - 127), x[22:0], 29'h0};
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // FP reduction engine: the row of the execution stage (pip_perm_fred_units), decided one
  // cycle earlier by pip_perm_fred. Operand sources are selected by registered codes only.
  // ---------------------------------------------------------------------------------------
  // Partial levels 0 .. J_W - 1 and the level field (0 .. J_W)
  localparam int unsigned FH_W = $clog2(J_W + 1);

  typedef enum logic [2:0] {
    FA_HOLD = 3'd0,  // the partial of the one-hot level ha_oh
    FA_X    = 3'd1,  // lane step: x lane word l
    FA_XLO  = 3'd2,  // word step: binary32 slot 0 of x lane word 0
    FA_S1   = 3'd3,  // root: vs1[0]
    FA_PRE  = 3'd4   // registered head operand (widening leaf or ordered element)
  } pip_fred_asel_e;

  typedef enum logic [2:0] {
    FC_RSP   = 3'd0,  // the returning result
    FC_HOLD  = 3'd1,  // the partial of the one-hot level hc_oh
    FC_PRE   = 3'd2,  // registered head operand (leaf, or the widening leaf's upper half)
    FC_XPERM = 3'd3,  // lane step: x lane word l + NLANES >> (lvl + 1)
    FC_XHI   = 3'd4,  // word step: binary32 slot 1 of x lane word 0
    FC_ACC   = 3'd5   // ordered sum: the accumulator
  } pip_fred_csel_e;

  typedef struct packed {
    logic              valid;    // a row issues
    logic [NLANES-1:0] act;      // lane words that operate
    logic [1:0]        eact;     // active binary32 slots (binary64: slot 0)
    logic              s32;      // binary32 slots
    pip_fred_asel_e    a_sel;
    pip_fred_csel_e    c_sel;
    logic [J_W-1:0]    ha_oh;    // FA_HOLD level
    logic [J_W-1:0]    hc_oh;    // FC_HOLD level, and the x source level when x_hold
    logic              x_hold;   // x = a partial (lane steps of the fold start), else result
    logic [FH_W-1:0]   lvl;      // lane step
    logic [J_W-1:0]    st_oh;    // the returning result is kept at these levels
    logic              st_pre;   // the registered leaf is kept at level 0
    logic              acc_upd;  // the returning result loads the accumulator
  } pip_fred_row_t;

endpackage : pip_perm_pkg
/* verilator lint_on UNUSEDPARAM */
