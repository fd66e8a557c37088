// model_dpi_test: smoke test of the reference model's DPI-C interface.
//
// Calls the C++ model from SystemVerilog and checks a few results derived by hand from the
// RISC-V "V" Vector Extension 1.0 and the project's write policy: a vadd.vv with tail-agnostic
// elements in the written EG, a store read back from model memory, a partial load trapped
// by a page fault, vmv.x.s, a non-committing execute that leaves state unchanged, and the
// decoded record of vwadd.vv. Works at every configuration (one or two EGs per register).
class model_dpi_test;

  int h;
  int errors;

  function void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("check failed: %s", what);
    end
  endfunction

  function pip_pkg::pip_disp_t disp(logic [31:0] insn, logic [2:0] sew, pip_pkg::pip_vl_t vl,
                                    pip_pkg::pip_vl_t vstart, bit vta, logic [63:0] opa);
    pip_pkg::pip_disp_t d;
    d = '0;
    d.insn = insn;
    d.opa = opa;
    d.vtype.vsew = sew;
    d.vtype.vlmul = pip_isa_pkg::LMUL_1;
    d.vtype.vta = vta;
    d.vl = vl;
    d.vstart = vstart;
    d.priv = 2'd3;
    return d;
  endfunction

  // OP-V encoding: funct6, vm, vs2, vs1/rs1/imm, funct3, vd
  function logic [31:0] opv(logic [5:0] f6, logic vm, logic [4:0] vs2, logic [4:0] vs1,
                            logic [2:0] f3, logic [4:0] vd);
    return {f6, vm, vs2, vs1, f3, vd, 7'b1010111};
  endfunction

  // vle/vse with unit stride (lumop/sumop 0), rs1 = x10
  function logic [31:0] vmem(bit store, logic [2:0] width, logic [4:0] vd);
    return {3'd0, 1'b0, 2'd0, 1'b1, 5'd0, 5'd10, width, vd, store ? 7'b0100111 : 7'b0000111};
  endfunction

  task run();
    longint unsigned   seq;
    pip_pkg::pip_dec_t dec;
    pip_pkg::pip_dec_t exp_dec;
    errors = 0;
    h = pip_model_dpi_pkg::pip_model_new_cfg();
    check(h >= 0, "model created");

    // v8 = {1, 2, 3, 4}, v9 = {0x10, 0x20, 0x30, 0x40} at SEW=32 (lanes 0 and 1 of EG 0)
    pip_model_dpi_pkg::pip_model_set_vreg_word(h, 8, 0, 0, 64'h0000_0002_0000_0001);
    pip_model_dpi_pkg::pip_model_set_vreg_word(h, 8, 0, 1, 64'h0000_0004_0000_0003);
    pip_model_dpi_pkg::pip_model_set_vreg_word(h, 9, 0, 0, 64'h0000_0020_0000_0010);
    pip_model_dpi_pkg::pip_model_set_vreg_word(h, 9, 0, 1, 64'h0000_0040_0000_0030);
    pip_model_dpi_pkg::pip_model_set_vreg_word(h, 4, 0, 1, 64'h5555_5555_5555_5555);

    // vadd.vv v4, v8, v9 with vl = 3, vta = 1: element 3 is tail in the written EG -> ones
    seq = pip_model_dpi_pkg::pip_model_execute_disp(
        h, disp(opv(0, 1, 8, 9, 0, 4), 2, 3, 0, 1'b1, '0), 1'b1);
    check(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_TRAP) == 0,
          "vadd no trap");
    check(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_NUM_WRITES) == 1,
          "vadd writes one EG");
    check(pip_model_dpi_pkg::pip_model_res_write_reg(h, seq, 0
          ) == 4 && pip_model_dpi_pkg::pip_model_res_write_eg(h, seq, 0) == 0,
          "vadd writes v4 EG 0");
    check(pip_model_dpi_pkg::pip_model_wrote(h, seq, 4, 0) == 1, "wrote(v4, 0)");
    check(pip_model_dpi_pkg::pip_model_expected(h, seq, 4, 0, 0) == 64'h0000_0022_0000_0011,
          "vadd lane 0");
    check(pip_model_dpi_pkg::pip_model_expected(h, seq, 4, 0, 1) == 64'hffff_ffff_0000_0033,
          "vadd lane 1 tail");
    check(pip_model_dpi_pkg::pip_model_res_write_lane(h, seq, 0, 1) == 64'hffff_ffff_0000_0033,
          "vadd written lane 1");
    if (pip_pkg::EGS_PER_REG > 1)
      check(pip_model_dpi_pkg::pip_model_wrote(h, seq, 4, 1) == 0, "EG 1 not written");

    // vse32.v v4, (0x3000) with vl = 2, then read model memory
    seq = pip_model_dpi_pkg::pip_model_execute_disp(
        h, disp(vmem(1'b1, 6, 4), 2, 2, 0, 1'b0, 64'h3000), 1'b1);
    check(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_NUM_WRITES) == 0,
          "store writes no EG");
    check(pip_model_dpi_pkg::pip_model_mem_read64(h, 64'h3000) == 64'h0000_0022_0000_0011,
          "stored bytes");
    check(pip_model_dpi_pkg::pip_model_mem_read8(h, 64'h3008) == 0, "store stops at vl");

    // vle32.v v6, (0x4ff8) with vl = 4: element 2 at 0x5000 faults -> partial trap at 2
    pip_model_dpi_pkg::pip_model_set_page_fault(h, 64'h5000, pip_model_dpi_pkg::PIP_FAULT_PAGE,
                                                pip_model_dpi_pkg::PIP_FAULT_NONE);
    pip_model_dpi_pkg::pip_model_mem_write64(h, 64'h4ff8, 64'h0000_00b1_0000_00b0);
    seq = pip_model_dpi_pkg::pip_model_execute_disp(
        h, disp(vmem(1'b0, 6, 6), 2, 4, 0, 1'b1, 64'h4ff8), 1'b1);
    check(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_TRAP
          ) == 1 && pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_PARTIAL) == 1,
          "partial trap");
    check(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_CAUSE
          ) == 13 && pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_ELEM
          ) == 2 && pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_TVAL
          ) == 64'h5000, "trap cause, element, tval");
    check(pip_model_dpi_pkg::pip_model_expected(h, seq, 6, 0, 0) == 64'h0000_00b1_0000_00b0,
          "loaded elements");
    check(pip_model_dpi_pkg::pip_model_expected(h, seq, 6, 0, 1) == 64'h0,
          "elements past the trap unchanged");

    // vmv.x.s x1, v9 at SEW=32: 0x10
    seq = pip_model_dpi_pkg::pip_model_execute_disp(
        h, disp(opv(6'h10, 1, 9, 0, 2, 1), 2, 1, 0, 1'b0, '0), 1'b1);
    check(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_XRES_VALID
          ) == 1 && pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_XRES) == 16,
          "vmv.x.s");

    // a probe of vadd.vv v10 does not change the register file
    seq = pip_model_dpi_pkg::pip_model_execute_disp(
        h, disp(opv(0, 1, 8, 9, 0, 10), 2, 4, 0, 1'b0, '0), 1'b0);
    check(seq == pip_model_dpi_pkg::PIP_MODEL_PROBE, "probe number");
    check(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_NUM_WRITES) == 1,
          "probe computes the write");
    check(pip_model_dpi_pkg::pip_model_vreg_word(h, 10, 0, 0) == 0, "probe leaves v10 unchanged");
    check(pip_model_dpi_pkg::pip_model_num_executed(h) == 4, "four instructions executed");

    // decode: vwadd.vv v4, v8, v10 at SEW=16, LMUL=1 (OPMVV funct6 110001): destination at
    // EEW 32 and EMUL 2, both sources at EEW 16 and EMUL 1 (section 11.2)
    exp_dec = '0;
    exp_dec.legal = 1'b1;
    exp_dec.unit = pip_pkg::UNIT_ARITH0;
    exp_dec.op = 7'(pip_pkg::VALU_WADD);
    exp_dec.vm = 1'b1;
    exp_dec.vd = 5'd4;
    exp_dec.vs1 = 5'd10;
    exp_dec.vs2 = 5'd8;
    exp_dec.src1 = pip_pkg::SRC1_VREG;
    exp_dec.vs2_rd = 1'b1;
    exp_dec.vd_wr = 1'b1;
    exp_dec.eew_vd = 2'd2;
    exp_dec.eew_vs1 = 2'd1;
    exp_dec.eew_vs2 = 2'd1;
    exp_dec.emul_vd = 4'sd1;
    exp_dec.evl = pip_pkg::pip_vl_t'(4);
    dec = pip_model_dpi_pkg::pip_model_decode_disp(
        h, disp(opv(6'h31, 1, 8, 10, 2, 4), 1, 4, 0, 1'b0, '0));
    check(dec == exp_dec, "vwadd.vv decoded record");
    // widening at SEW=64 is illegal
    dec = pip_model_dpi_pkg::pip_model_decode_disp(
        h, disp(opv(6'h31, 1, 8, 10, 2, 4), 3, 4, 0, 1'b0, '0));
    check(!dec.legal && dec.unit == pip_pkg::UNIT_ARITH0, "vwadd at SEW=64 illegal");

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d checks failed", errors);
    end
  endtask
endclass
