// pip_isa_pkg: RISC-V "V" Vector Extension 1.0 encodings used by the decoder.
//
// Field positions, major opcodes, funct3 categories, funct6 operation codes, memory width,
// mop and lumop/sumop codes, and the sub-codes of the unary groups, as named constants.
// Source: RISC-V "V" Vector Extension 1.0, sections 7 (loads and stores) and 10 to 16 (the
// instruction listing of section 19 gives the funct6 tables).
package pip_isa_pkg;

  // ---------------------------------------------------------------------------------------
  // Major opcodes
  // ---------------------------------------------------------------------------------------
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;

  // ---------------------------------------------------------------------------------------
  // OP-V funct3 categories
  // ---------------------------------------------------------------------------------------
  localparam logic [2:0] F3_OPIVV = 3'b000;
  localparam logic [2:0] F3_OPFVV = 3'b001;
  localparam logic [2:0] F3_OPMVV = 3'b010;
  localparam logic [2:0] F3_OPIVI = 3'b011;
  localparam logic [2:0] F3_OPIVX = 3'b100;
  localparam logic [2:0] F3_OPFVF = 3'b101;
  localparam logic [2:0] F3_OPMVX = 3'b110;
  localparam logic [2:0] F3_OPCFG = 3'b111;  // vset*: stays in the host, illegal here

  // ---------------------------------------------------------------------------------------
  // Memory access: width field (EEW), mop, lumop / sumop
  // ---------------------------------------------------------------------------------------
  localparam logic [2:0] MW_E8 = 3'b000;
  localparam logic [2:0] MW_E16 = 3'b101;
  localparam logic [2:0] MW_E32 = 3'b110;
  localparam logic [2:0] MW_E64 = 3'b111;

  localparam logic [1:0] MOP_UNIT = 2'b00;
  localparam logic [1:0] MOP_IDX_UNORD = 2'b01;
  localparam logic [1:0] MOP_STRIDED = 2'b10;
  localparam logic [1:0] MOP_IDX_ORD = 2'b11;

  localparam logic [4:0] UMOP_UNIT = 5'b00000;
  localparam logic [4:0] UMOP_WHOLE = 5'b01000;
  localparam logic [4:0] UMOP_MASK = 5'b01011;
  localparam logic [4:0] UMOP_FOF = 5'b10000;  // loads only

  // ---------------------------------------------------------------------------------------
  // OPI funct6 (OPIVV / OPIVX / OPIVI)
  // ---------------------------------------------------------------------------------------
  localparam logic [5:0] F6_VADD = 6'b000000;
  localparam logic [5:0] F6_VSUB = 6'b000010;
  localparam logic [5:0] F6_VRSUB = 6'b000011;
  localparam logic [5:0] F6_VMINU = 6'b000100;
  localparam logic [5:0] F6_VMIN = 6'b000101;
  localparam logic [5:0] F6_VMAXU = 6'b000110;
  localparam logic [5:0] F6_VMAX = 6'b000111;
  localparam logic [5:0] F6_VAND = 6'b001001;
  localparam logic [5:0] F6_VOR = 6'b001010;
  localparam logic [5:0] F6_VXOR = 6'b001011;
  localparam logic [5:0] F6_VRGATHER = 6'b001100;
  localparam logic [5:0] F6_VSLIDEUP = 6'b001110;  // OPIVV: vrgatherei16
  localparam logic [5:0] F6_VSLIDEDOWN = 6'b001111;
  localparam logic [5:0] F6_VADC = 6'b010000;
  localparam logic [5:0] F6_VMADC = 6'b010001;
  localparam logic [5:0] F6_VSBC = 6'b010010;
  localparam logic [5:0] F6_VMSBC = 6'b010011;
  localparam logic [5:0] F6_VMERGE = 6'b010111;  // vm=1: vmv.v.*
  localparam logic [5:0] F6_VMSEQ = 6'b011000;
  localparam logic [5:0] F6_VMSNE = 6'b011001;
  localparam logic [5:0] F6_VMSLTU = 6'b011010;
  localparam logic [5:0] F6_VMSLT = 6'b011011;
  localparam logic [5:0] F6_VMSLEU = 6'b011100;
  localparam logic [5:0] F6_VMSLE = 6'b011101;
  localparam logic [5:0] F6_VMSGTU = 6'b011110;
  localparam logic [5:0] F6_VMSGT = 6'b011111;
  localparam logic [5:0] F6_VSADDU = 6'b100000;
  localparam logic [5:0] F6_VSADD = 6'b100001;
  localparam logic [5:0] F6_VSSUBU = 6'b100010;
  localparam logic [5:0] F6_VSSUB = 6'b100011;
  localparam logic [5:0] F6_VSLL = 6'b100101;
  localparam logic [5:0] F6_VSMUL = 6'b100111;  // OPIVI: vmv<nr>r.v
  localparam logic [5:0] F6_VSRL = 6'b101000;
  localparam logic [5:0] F6_VSRA = 6'b101001;
  localparam logic [5:0] F6_VSSRL = 6'b101010;
  localparam logic [5:0] F6_VSSRA = 6'b101011;
  localparam logic [5:0] F6_VNSRL = 6'b101100;
  localparam logic [5:0] F6_VNSRA = 6'b101101;
  localparam logic [5:0] F6_VNCLIPU = 6'b101110;
  localparam logic [5:0] F6_VNCLIP = 6'b101111;
  localparam logic [5:0] F6_VWREDSUMU = 6'b110000;
  localparam logic [5:0] F6_VWREDSUM = 6'b110001;

  // ---------------------------------------------------------------------------------------
  // OPM funct6 (OPMVV / OPMVX)
  // ---------------------------------------------------------------------------------------
  localparam logic [5:0] F6_VREDSUM = 6'b000000;
  localparam logic [5:0] F6_VREDAND = 6'b000001;
  localparam logic [5:0] F6_VREDOR = 6'b000010;
  localparam logic [5:0] F6_VREDXOR = 6'b000011;
  localparam logic [5:0] F6_VREDMINU = 6'b000100;
  localparam logic [5:0] F6_VREDMIN = 6'b000101;
  localparam logic [5:0] F6_VREDMAXU = 6'b000110;
  localparam logic [5:0] F6_VREDMAX = 6'b000111;
  localparam logic [5:0] F6_VAADDU = 6'b001000;
  localparam logic [5:0] F6_VAADD = 6'b001001;
  localparam logic [5:0] F6_VASUBU = 6'b001010;
  localparam logic [5:0] F6_VASUB = 6'b001011;
  localparam logic [5:0] F6_VSLIDE1UP = 6'b001110;
  localparam logic [5:0] F6_VSLIDE1DOWN = 6'b001111;
  localparam logic [5:0] F6_VWXUNARY0 = 6'b010000;  // OPMVV: vmv.x.s, vcpop, vfirst
  localparam logic [5:0] F6_VRXUNARY0 = 6'b010000;  // OPMVX: vmv.s.x
  localparam logic [5:0] F6_VXUNARY0 = 6'b010010;  // vzext / vsext
  localparam logic [5:0] F6_VMUNARY0 = 6'b010100;  // vmsbf, vmsof, vmsif, viota, vid
  localparam logic [5:0] F6_VCOMPRESS = 6'b010111;
  localparam logic [5:0] F6_VMANDN = 6'b011000;
  localparam logic [5:0] F6_VMAND = 6'b011001;
  localparam logic [5:0] F6_VMOR = 6'b011010;
  localparam logic [5:0] F6_VMXOR = 6'b011011;
  localparam logic [5:0] F6_VMORN = 6'b011100;
  localparam logic [5:0] F6_VMNAND = 6'b011101;
  localparam logic [5:0] F6_VMNOR = 6'b011110;
  localparam logic [5:0] F6_VMXNOR = 6'b011111;
  localparam logic [5:0] F6_VDIVU = 6'b100000;
  localparam logic [5:0] F6_VDIV = 6'b100001;
  localparam logic [5:0] F6_VREMU = 6'b100010;
  localparam logic [5:0] F6_VREM = 6'b100011;
  localparam logic [5:0] F6_VMULHU = 6'b100100;
  localparam logic [5:0] F6_VMUL = 6'b100101;
  localparam logic [5:0] F6_VMULHSU = 6'b100110;
  localparam logic [5:0] F6_VMULH = 6'b100111;
  localparam logic [5:0] F6_VMADD = 6'b101001;
  localparam logic [5:0] F6_VNMSUB = 6'b101011;
  localparam logic [5:0] F6_VMACC = 6'b101101;
  localparam logic [5:0] F6_VNMSAC = 6'b101111;
  localparam logic [5:0] F6_VWADDU = 6'b110000;
  localparam logic [5:0] F6_VWADD = 6'b110001;
  localparam logic [5:0] F6_VWSUBU = 6'b110010;
  localparam logic [5:0] F6_VWSUB = 6'b110011;
  localparam logic [5:0] F6_VWADDU_W = 6'b110100;
  localparam logic [5:0] F6_VWADD_W = 6'b110101;
  localparam logic [5:0] F6_VWSUBU_W = 6'b110110;
  localparam logic [5:0] F6_VWSUB_W = 6'b110111;
  localparam logic [5:0] F6_VWMULU = 6'b111000;
  localparam logic [5:0] F6_VWMULSU = 6'b111010;
  localparam logic [5:0] F6_VWMUL = 6'b111011;
  localparam logic [5:0] F6_VWMACCU = 6'b111100;
  localparam logic [5:0] F6_VWMACC = 6'b111101;
  localparam logic [5:0] F6_VWMACCUS = 6'b111110;  // OPMVX only
  localparam logic [5:0] F6_VWMACCSU = 6'b111111;

  // vs1 sub-codes of VWXUNARY0 (OPMVV)
  localparam logic [4:0] WXU_VMV_X_S = 5'b00000;
  localparam logic [4:0] WXU_VCPOP = 5'b10000;
  localparam logic [4:0] WXU_VFIRST = 5'b10001;
  // vs1 sub-codes of VXUNARY0
  localparam logic [4:0] XU_VZEXT_VF8 = 5'b00010;
  localparam logic [4:0] XU_VSEXT_VF8 = 5'b00011;
  localparam logic [4:0] XU_VZEXT_VF4 = 5'b00100;
  localparam logic [4:0] XU_VSEXT_VF4 = 5'b00101;
  localparam logic [4:0] XU_VZEXT_VF2 = 5'b00110;
  localparam logic [4:0] XU_VSEXT_VF2 = 5'b00111;
  // vs1 sub-codes of VMUNARY0
  localparam logic [4:0] MU_VMSBF = 5'b00001;
  localparam logic [4:0] MU_VMSOF = 5'b00010;
  localparam logic [4:0] MU_VMSIF = 5'b00011;
  localparam logic [4:0] MU_VIOTA = 5'b10000;
  localparam logic [4:0] MU_VID = 5'b10001;

  // ---------------------------------------------------------------------------------------
  // OPF funct6 (OPFVV / OPFVF)
  // ---------------------------------------------------------------------------------------
  localparam logic [5:0] F6_VFADD = 6'b000000;
  localparam logic [5:0] F6_VFREDUSUM = 6'b000001;
  localparam logic [5:0] F6_VFSUB = 6'b000010;
  localparam logic [5:0] F6_VFREDOSUM = 6'b000011;
  localparam logic [5:0] F6_VFMIN = 6'b000100;
  localparam logic [5:0] F6_VFREDMIN = 6'b000101;
  localparam logic [5:0] F6_VFMAX = 6'b000110;
  localparam logic [5:0] F6_VFREDMAX = 6'b000111;
  localparam logic [5:0] F6_VFSGNJ = 6'b001000;
  localparam logic [5:0] F6_VFSGNJN = 6'b001001;
  localparam logic [5:0] F6_VFSGNJX = 6'b001010;
  localparam logic [5:0] F6_VFSLIDE1UP = 6'b001110;
  localparam logic [5:0] F6_VFSLIDE1DOWN = 6'b001111;
  localparam logic [5:0] F6_VWFUNARY0 = 6'b010000;  // OPFVV: vfmv.f.s; OPFVF: vfmv.s.f
  localparam logic [5:0] F6_VFUNARY0 = 6'b010010;  // conversions
  localparam logic [5:0] F6_VFUNARY1 = 6'b010011;  // vfsqrt, vfrsqrt7, vfrec7, vfclass
  localparam logic [5:0] F6_VFMERGE = 6'b010111;  // vm=1: vfmv.v.f
  localparam logic [5:0] F6_VMFEQ = 6'b011000;
  localparam logic [5:0] F6_VMFLE = 6'b011001;
  localparam logic [5:0] F6_VMFLT = 6'b011011;
  localparam logic [5:0] F6_VMFNE = 6'b011100;
  localparam logic [5:0] F6_VMFGT = 6'b011101;
  localparam logic [5:0] F6_VMFGE = 6'b011111;
  localparam logic [5:0] F6_VFDIV = 6'b100000;
  localparam logic [5:0] F6_VFRDIV = 6'b100001;
  localparam logic [5:0] F6_VFMUL = 6'b100100;
  localparam logic [5:0] F6_VFRSUB = 6'b100111;
  localparam logic [5:0] F6_VFMADD = 6'b101000;
  localparam logic [5:0] F6_VFNMADD = 6'b101001;
  localparam logic [5:0] F6_VFMSUB = 6'b101010;
  localparam logic [5:0] F6_VFNMSUB = 6'b101011;
  localparam logic [5:0] F6_VFMACC = 6'b101100;
  localparam logic [5:0] F6_VFNMACC = 6'b101101;
  localparam logic [5:0] F6_VFMSAC = 6'b101110;
  localparam logic [5:0] F6_VFNMSAC = 6'b101111;
  localparam logic [5:0] F6_VFWADD = 6'b110000;
  localparam logic [5:0] F6_VFWREDUSUM = 6'b110001;
  localparam logic [5:0] F6_VFWSUB = 6'b110010;
  localparam logic [5:0] F6_VFWREDOSUM = 6'b110011;
  localparam logic [5:0] F6_VFWADD_W = 6'b110100;
  localparam logic [5:0] F6_VFWSUB_W = 6'b110110;
  localparam logic [5:0] F6_VFWMUL = 6'b111000;
  localparam logic [5:0] F6_VFWMACC = 6'b111100;
  localparam logic [5:0] F6_VFWNMACC = 6'b111101;
  localparam logic [5:0] F6_VFWMSAC = 6'b111110;
  localparam logic [5:0] F6_VFWNMSAC = 6'b111111;

  // ---------------------------------------------------------------------------------------
  // vtype encodings
  // ---------------------------------------------------------------------------------------
  localparam logic [2:0] SEW_8 = 3'b000;
  localparam logic [2:0] SEW_16 = 3'b001;
  localparam logic [2:0] SEW_32 = 3'b010;
  localparam logic [2:0] SEW_64 = 3'b011;

  localparam logic [2:0] LMUL_1 = 3'b000;
  localparam logic [2:0] LMUL_2 = 3'b001;
  localparam logic [2:0] LMUL_4 = 3'b010;
  localparam logic [2:0] LMUL_8 = 3'b011;
  localparam logic [2:0] LMUL_RSVD = 3'b100;
  localparam logic [2:0] LMUL_F8 = 3'b101;
  localparam logic [2:0] LMUL_F4 = 3'b110;
  localparam logic [2:0] LMUL_F2 = 3'b111;

  // vxrm fixed-point rounding modes (RISC-V "V" Vector Extension 1.0, section 3.8)
  localparam logic [1:0] VXRM_RNU = 2'd0;  // round to nearest, ties up
  localparam logic [1:0] VXRM_RNE = 2'd1;  // round to nearest, ties to even
  localparam logic [1:0] VXRM_RDN = 2'd2;  // round down (truncate)
  localparam logic [1:0] VXRM_ROD = 2'd3;  // round to odd

  // ---------------------------------------------------------------------------------------
  // Exception causes reported on the resolution port (RISC-V privileged architecture,
  // section "Machine Cause Register")
  // ---------------------------------------------------------------------------------------
  localparam logic [4:0] CAUSE_ILLEGAL_INSN = 5'd2;
  localparam logic [4:0] CAUSE_LOAD_MISALIGNED = 5'd4;
  localparam logic [4:0] CAUSE_LOAD_ACCESS = 5'd5;
  localparam logic [4:0] CAUSE_STORE_MISALIGNED = 5'd6;
  localparam logic [4:0] CAUSE_STORE_ACCESS = 5'd7;
  localparam logic [4:0] CAUSE_LOAD_PAGE_FAULT = 5'd13;
  localparam logic [4:0] CAUSE_STORE_PAGE_FAULT = 5'd15;

endpackage : pip_isa_pkg
