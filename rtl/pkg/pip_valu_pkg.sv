// pip_valu_pkg: functional-unit buses between an arithmetic sequencer and its lanes, the
// sequencer's internal descriptors, and element helpers of the lane datapaths.
//
// Specified in the sequencer specification (section "Functional-unit buses") and the VALU lane
// specification. Element e of a 64-bit lane word at element width 8 << s is bits
// [e*(8<<s) +: 8<<s]; per-element flag vectors have 8 slots, slot e belonging to element e
// (slots >= 8 >> s are zero).
package pip_valu_pkg;

  import pip_cfg_pkg::*;
  import pip_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned EL_SLOTS = 8;  // element slots of a lane word (SEW = 8)
  localparam int unsigned DLEN_L2 = $clog2(DLEN);
  localparam int unsigned DLENB_L2 = $clog2(DLEN_BYTES);
  localparam int unsigned NLANES_L2 = $clog2(NLANES);
  localparam int unsigned EGS_L2 = $clog2(EGS_PER_REG);
  // Micro-op index within an operand group: at most 8 registers of EGS_PER_REG EGs.
  localparam int unsigned UOP_K_W = $clog2(8 * EGS_PER_REG);
  // Element offsets inside one micro-op, 0 .. DLEN (mask-logical micro-ops count bits).
  localparam int unsigned OFS_W = DLEN_L2 + 1;

  // ---------------------------------------------------------------------------------------
  // Functional-unit buses (one request and one response per lane)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic [6:0]          op;     // unit operation: pip_valu_op_e for ARITH0
    logic [1:0]          sew;    // log2 bytes of the micro-op element
    logic [1:0]          a_ext;  // 0: a is a full word; r: a[64>>r-1:0] holds elements of
                                 // width 8 << (sew - r), extended to sew
    logic                b_ext;  // 1: b[31:0] holds elements of width 8 << (sew - 1)
    logic [LANE_W-1:0]   a;      // vs2
    logic [LANE_W-1:0]   b;      // vs1, or the replicated scalar / immediate
    logic [LANE_W-1:0]   c;      // vd (accumulator), unused by the VALU
    logic [EL_SLOTS-1:0] ebit;   // per element: v0 bit (merge select, carry-in, borrow-in)
    logic [EL_SLOTS-1:0] eact;   // per element: active body element
    pip_vl_t             ebase;  // element index of the lane's element 0
    logic [1:0]          vxrm;
    logic [2:0]          frm;    // unused by the VALU
  } pip_fu_req_t;

  typedef struct packed {
    logic                valid;
    logic [LANE_W-1:0]   data;    // result word; narrowing results packed in [31:0]
    logic [EL_SLOTS-1:0] ebit;    // compare result, carry-out or borrow-out per element
    logic [EL_SLOTS-1:0] vxsat;   // saturation per active element
    logic [4:0]          fflags;  // FP flags of the active elements (0 from the VALU)
  } pip_fu_rsp_t;

  // Pipelined cluster unit of a scalar request in lane 0 (shared cluster specification).
  typedef enum logic [1:0] {
    CL_FMA    = 2'd0,
    CL_FPMISC = 2'd1,
    CL_IMUL   = 2'd2
  } pip_cl_unit_e;

  // ---------------------------------------------------------------------------------------
  // Sequencer internal descriptors (the sequencer specification)
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SEQ_NORM   = 2'd0,  // one micro-op per destination EG
    SEQ_NARROW = 2'd1,  // two micro-ops (vs2 EGs at 2*SEW) per destination EG
    SEQ_MASKD  = 2'd2,  // mask destination packed from several source EGs
    SEQ_MLOGIC = 2'd3   // mask layout in and out, one micro-op per mask word
  } pip_seq_mode_e;

  typedef enum logic [1:0] {
    EBIT_ZERO = 2'd0,
    EBIT_V0   = 2'd1,  // v0 bit of the element (merge select, carry or borrow in)
    EBIT_ONES = 2'd2   // vmv.v.*: always take operand b
  } pip_seq_ebit_e;

  // Instruction descriptor, computed at acceptance.
  typedef struct packed {
    pip_sbid_t          sb_id;
    logic [6:0]         op;
    pip_seq_mode_e      mode;
    logic               empty;      // no body element: one completion micro-op
    logic [1:0]         eew;        // micro-op element width (log2 bytes)
    logic [3:0]         epe_l2;     // log2 elements per micro-op
    logic [1:0]         r2;         // vs2 word = k >> r2
    logic               r1;         // vs1 word = k >> r1
    logic [2:0]         dsh;        // destination word = k >> dsh
    logic               rd2;        // vs2 is a vector read
    logic               rd1;        // vs1 is a vector read
    logic               rd3;        // vd is read as a true source (accumulator)
    logic               old_all;    // every destination word needs the old value
    logic               old_first;  // the first destination word holds prestart elements
    logic               old_last;   // the last one holds undisturbed tail elements
    logic [UOP_K_W-1:0] k_lo;
    logic [UOP_K_W-1:0] k_hi;
    logic [UOP_K_W-1:0] dw_lo;      // k_lo >> dsh
    logic [UOP_K_W-1:0] dw_hi;      // k_hi >> dsh
    pip_word_t          vs2_base;
    pip_word_t          vs1_base;
    pip_word_t          vd_base;
    logic               b_scalar;   // operand b is the scalar / immediate pattern
    logic [LANE_W-1:0]  scalar;     // replicated at SEW
    logic               mask_en;    // v0 decides element activity
    pip_seq_ebit_e      ebit_mode;
    logic               vma;
    logic               vta;        // effective: 1 for mask destinations
    logic [OFS_W-1:0]   lo_first;   // vstart mod elements per micro-op
    logic [OFS_W-1:0]   hi_last;    // ((vl - 1) mod elements per micro-op) + 1
    logic [1:0]         vxrm;
    logic [2:0]         frm;
  } pip_seq_ins_t;

  // Per-micro-op fields formed by the stepping logic (hazard-stage register).
  typedef struct packed {
    logic [UOP_K_W-1:0] k;
    logic               first;       // k == k_lo
    logic               last;        // k == k_hi (or the empty micro-op)
    logic               word_first;  // first micro-op of its destination word
    logic               emit;        // last micro-op of its destination word: sends a token
    logic               rd2_now;     // issues the vs2 read
    logic               rd1_now;
    logic               rd3_now;
    logic               use2;        // uses the vs2 queue head
    logic               pop2;        // and pops it
    logic               use1;
    logic               pop1;
    logic               use3;        // uses and pops the vd queue head
    logic [2:0]         q2;          // k mod 2^r2: chunk of the vs2 word
    logic               q1;          // k mod 2^r1
    logic [UOP_K_W-1:0] seg;         // k mod 2^dsh: position in the destination word
    pip_word_t          w2;
    pip_word_t          w1;
    pip_word_t          wd;
    pip_vl_t            ebase;       // index of the micro-op's element 0
    logic [OFS_W-1:0]   lo_c;        // body elements of the micro-op: [lo_c, hi_c)
    logic [OFS_W-1:0]   hi_c;
  } pip_seq_step_t;

  // Micro-op queue entry: launched, waiting for its operands. It keeps the v0 bits of its
  // elements once; the element status (new, ones, ebit, eact) follows from them and the body
  // range at the alignment stage (pip_seq_elem).
  typedef struct packed {
    pip_sbid_t             sb_id;
    logic [6:0]            op;
    pip_seq_mode_e         mode;
    logic                  empty;
    logic [1:0]            eew;
    logic [1:0]            r2;
    logic [2:0]            q2;
    logic                  r1;
    logic                  q1;
    logic                  b_scalar;
    logic [LANE_W-1:0]     scalar;
    logic                  use2;
    logic                  pop2;
    logic                  use1;
    logic                  pop1;
    logic                  use3;
    logic                  emit;
    logic                  last;
    logic                  word_first;
    pip_word_t             wd;
    logic [UOP_K_W-1:0]    seg;
    pip_vl_t               ebase;
    logic [DLEN_BYTES-1:0] el_v0;       // per micro-op element: its v0 bit (sampled at launch)
    logic                  mask_en;     // v0 decides element activity
    pip_seq_ebit_e         ebit_mode;
    logic                  vma;
    logic [OFS_W-1:0]      lo_c;
    logic [OFS_W-1:0]      hi_c;
    logic                  vta;
    logic [1:0]            vxrm;
    logic [2:0]            frm;
  } pip_seq_exe_t;

  // Metadata of a micro-op in the functional unit, consumed by the result stage.
  typedef struct packed {
    pip_sbid_t             sb_id;
    pip_seq_mode_e         mode;
    logic                  empty;
    logic [1:0]            eew;
    logic                  emit;
    logic                  last;
    logic                  word_first;
    pip_word_t             wd;
    logic [UOP_K_W-1:0]    seg;
    logic [DLEN_BYTES-1:0] el_new;
    logic [DLEN_BYTES-1:0] el_one;
    logic [OFS_W-1:0]      lo_c;
    logic [OFS_W-1:0]      hi_c;
    logic                  vta;
    pip_eg_t               old;
  } pip_seq_md_t;

  // Operand-stream read request as queued.
  typedef struct packed {
    pip_sbid_t sb_id;
    pip_word_t word;
  } pip_seq_rq_t;

  // ---------------------------------------------------------------------------------------
  // Element helpers of a 64-bit lane word at element width 8 << sew
  // ---------------------------------------------------------------------------------------
  // Byte i starts an element.
  function automatic logic [7:0] f_byte_start(input logic [1:0] sew);
    case (sew)
      2'd0: return 8'b1111_1111;
      2'd1: return 8'b0101_0101;
      2'd2: return 8'b0001_0001;
      default: return 8'b0000_0001;
    endcase
  endfunction

  // Element flag expanded to the bytes of its element.
  function automatic logic [7:0] f_elem_to_byte(input logic [7:0] f, input logic [1:0] sew);
    logic [7:0] r;
    for (int i = 0; i < 8; i++) begin
      case (sew)
        2'd0: r[i] = f[i];
        2'd1: r[i] = f[i/2];
        2'd2: r[i] = f[i/4];
        default: r[i] = f[0];
      endcase
    end
    return r;
  endfunction

  // Element flag expanded to the bits of its element.
  function automatic logic [63:0] f_elem_to_bit(input logic [7:0] f, input logic [1:0] sew);
    logic [ 7:0] fb;
    logic [63:0] r;
    fb = f_elem_to_byte(f, sew);
    for (int i = 0; i < 64; i++) r[i] = fb[i/8];
    return r;
  endfunction

  // Byte flag of the top (most significant) byte of each element.
  function automatic logic [7:0] f_byte_top(input logic [7:0] b, input logic [1:0] sew);
    logic [7:0] r;
    r = '0;
    case (sew)
      2'd0: r = b;
      2'd1: for (int e = 0; e < 4; e++) r[e] = b[2*e+1];
      2'd2: for (int e = 0; e < 2; e++) r[e] = b[4*e+3];
      default: r[0] = b[7];
    endcase
    return r;
  endfunction

  // AND of the byte flags of each element.
  function automatic logic [7:0] f_byte_all(input logic [7:0] b, input logic [1:0] sew);
    logic [7:0] r;
    r = '0;
    case (sew)
      2'd0: r = b;
      2'd1: for (int e = 0; e < 4; e++) r[e] = &b[2*e+:2];
      2'd2: for (int e = 0; e < 2; e++) r[e] = &b[4*e+:4];
      default: r[0] = &b;
    endcase
    return r;
  endfunction

  // Bit j (j = 0 or 1) of each element.
  function automatic logic [7:0] f_elem_bit(input logic [63:0] v, input logic [1:0] sew,
                                            input logic j);
    logic [7:0] r;
    r = '0;
    case (sew)
      2'd0: for (int e = 0; e < 8; e++) r[e] = v[8*e+int'(j)];
      2'd1: for (int e = 0; e < 4; e++) r[e] = v[16*e+int'(j)];
      2'd2: for (int e = 0; e < 2; e++) r[e] = v[32*e+int'(j)];
      default: r[0] = v[int'(j)];
    endcase
    return r;
  endfunction

  // Most significant bit of each element.
  function automatic logic [7:0] f_elem_msb(input logic [63:0] v, input logic [1:0] sew);
    logic [7:0] r;
    r = '0;
    case (sew)
      2'd0: for (int e = 0; e < 8; e++) r[e] = v[8*e+7];
      2'd1: for (int e = 0; e < 4; e++) r[e] = v[16*e+15];
      2'd2: for (int e = 0; e < 2; e++) r[e] = v[32*e+31];
      default: r[0] = v[63];
    endcase
    return r;
  endfunction

  // Most significant bit of every element.
  function automatic logic [63:0] f_msb_mask(input logic [1:0] sew);
    case (sew)
      2'd0: return 64'h8080_8080_8080_8080;
      2'd1: return 64'h8000_8000_8000_8000;
      2'd2: return 64'h8000_0000_8000_0000;
      default: return 64'h8000_0000_0000_0000;
    endcase
  endfunction

  // Valid element slots of a lane word.
  function automatic logic [7:0] f_slots(input logic [1:0] sew);
    case (sew)
      2'd0: return 8'hFF;
      2'd1: return 8'h0F;
      2'd2: return 8'h03;
      default: return 8'h01;
    endcase
  endfunction

endpackage : pip_valu_pkg
