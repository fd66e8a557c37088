// pip_dec_mem: recognizes the vector load and store encodings (LOAD-FP / STORE-FP with a vector
// width) and gives their operand shapes (decoder specification, "LSU").
// Combinational, first decoder stage; outputs are meaningful only while o_hit is high. The data
// and index EEW come from the width field; they are returned as log2(EEW / SEW) (o_dw_*), so
// that pip_dec_chk derives EMUL = LMUL * EEW / SEW like for every other operand.
module pip_dec_mem
  import pip_pkg::*;
  import pip_isa_pkg::*;
(
    // Instruction bits (the whole word; fields a class does not need stay unused) and the
    // snapshot's SEW
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [31:0] i_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ 2:0] i_vsew,
    // Recognition and record fields
    output logic               o_hit,
    output pip_dec_t           o_dec,
    // Operand shapes
    output logic signed [ 3:0] o_dw_vd,
    output logic signed [ 3:0] o_dw_vs2,
    output logic               o_one_vd,    // vlm.v / vsm.v: one register of bytes
    output logic               o_evl_mask,  // vlm.v / vsm.v: evl = ceil(vl / 8)
    // Whole-register access: vd holds 2^o_nreg_lg registers, evl = NREG * VLEN / EEW
    output logic               o_whole,
    output logic        [ 1:0] o_nreg_lg,
    output logic               o_novtype,
    // Legality rules
    output logic               o_nov_vs2    // indexed segment load: vd may not overlap vs2
);

  localparam logic [6:0] LSU_LOAD = 7'd0;
  localparam logic [6:0] LSU_STORE = 7'd1;

  logic        [2:0] nf;
  logic              mew;
  logic        [1:0] mop;
  logic              vm;
  logic        [4:0] umop;
  logic        [2:0] width;
  logic              is_load;
  logic              is_store;
  logic              width_vec;
  logic        [1:0] eew_mem;  // log2 bytes of the width field
  logic signed [3:0] dw_mem;  // log2(EEW / SEW)
  logic              nf_whole_ok;  // nf + 1 is 1, 2, 4 or 8

  assign nf       = i_insn[31:29];
  assign mew      = i_insn[28];
  assign mop      = i_insn[27:26];
  assign vm       = i_insn[25];
  assign umop     = i_insn[24:20];
  assign width    = i_insn[14:12];
  assign is_load  = (i_insn[6:0] == OPC_LOAD_FP);
  assign is_store = (i_insn[6:0] == OPC_STORE_FP);

  always_comb begin
    width_vec = 1'b1;
    eew_mem   = 2'd0;
    case (width)
      MW_E8:   eew_mem = 2'd0;
      MW_E16:  eew_mem = 2'd1;
      MW_E32:  eew_mem = 2'd2;
      MW_E64:  eew_mem = 2'd3;
      default: width_vec = 1'b0;
    endcase
  end

  assign dw_mem      = $signed({2'b00, eew_mem}) - $signed({1'b0, i_vsew});
  assign nf_whole_ok = (nf == 3'd0) || (nf == 3'd1) || (nf == 3'd3) || (nf == 3'd7);

  always_comb begin
    o_hit           = (is_load || is_store) && width_vec && !mew;
    o_dw_vd         = dw_mem;
    o_dw_vs2        = 4'sd0;
    o_one_vd        = 1'b0;
    o_evl_mask      = 1'b0;
    o_whole         = 1'b0;
    o_nreg_lg       = 2'(nf[0]) + 2'(nf[1]) + 2'(nf[2]);
    o_novtype       = 1'b0;
    o_nov_vs2       = 1'b0;
    o_dec           = '0;
    o_dec.unit      = UNIT_LSU;
    o_dec.op        = is_store ? LSU_STORE : LSU_LOAD;
    o_dec.src1      = SRC1_XREG;
    o_dec.vd_wr     = is_load;
    o_dec.vd_rd     = is_store;
    o_dec.mem_store = is_store;
    o_dec.mem_mop   = mop;
    o_dec.mem_nf    = nf;
    case (mop)
      MOP_UNIT: begin
        o_dec.mem_umop = umop;
        case (umop)
          UMOP_UNIT: ;
          UMOP_FOF:  o_hit = o_hit && is_load;
          UMOP_MASK: begin
            o_hit = o_hit && vm && (nf == 3'd0) && (width == MW_E8);
            o_one_vd = 1'b1;
            o_evl_mask = 1'b1;
          end
          UMOP_WHOLE: begin
            // Whole-register stores exist only with EEW = 8.
            o_hit = o_hit && vm && nf_whole_ok && (is_load || width == MW_E8);
            o_whole = 1'b1;
            o_novtype = 1'b1;
          end
          default:   o_hit = 1'b0;
        endcase
      end
      MOP_STRIDED: ;
      default: begin
        // Indexed: data at SEW, index at the width field's EEW, read out of element order.
        o_dw_vd = 4'sd0;
        o_dw_vs2 = dw_mem;
        o_dec.vs2_rd = 1'b1;
        o_dec.nonseq_vs2 = 1'b1;
        o_nov_vs2 = is_load && (nf != 3'd0);
      end
    endcase
  end

endmodule : pip_dec_mem
