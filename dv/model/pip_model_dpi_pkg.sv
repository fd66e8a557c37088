// pip_model_dpi_pkg: SystemVerilog imports of the C++ reference model (pip_model_dpi.cpp).
//
// A model instance is addressed by the handle returned by pip_model_new. pip_model_execute
// runs one instruction and returns its instruction number (or PIP_MODEL_PROBE when commit is
// 0); result fields, written EG words and expected VRF words are read back with it. The
// helpers at the end take the project's host-interface and decode types from pip_pkg.
// The API is specified in doc/units/model.rst.
package pip_model_dpi_pkg;

  import pip_pkg::*;

  localparam longint unsigned PIP_MODEL_PROBE = 64'hFFFF_FFFF_FFFF_FFFF;

  // Page faults placed by the testbench (per direction)
  typedef enum int {
    PIP_FAULT_NONE   = 0,
    PIP_FAULT_PAGE   = 1,
    PIP_FAULT_ACCESS = 2
  } pip_model_fault_e;

  // Result fields (pip_model_res)
  typedef enum int {
    RES_TRAP = 0,
    RES_PARTIAL = 1,
    RES_CAUSE = 2,
    RES_TVAL = 3,
    RES_ELEM = 4,
    RES_VL_TRIMMED = 5,
    RES_NEW_VL = 6,
    RES_FFLAGS = 7,
    RES_VXSAT = 8,
    RES_XRES_VALID = 9,
    RES_XRES = 10,
    RES_BUS_ERROR = 11,
    RES_BUS_ERROR_WRITE = 12,
    RES_BUS_ERROR_RESP = 13,
    RES_BUS_ERROR_ADDR = 14,
    RES_NUM_WRITES = 15,
    RES_NUM_STORE_ELEMS = 16,  // active body elements a store wrote (pip_model_res_store_elem)
    RES_STORE_ELEM_BYTES = 17
  } pip_model_res_e;

  // Decode fields (pip_model_dec), in the order of pip_pkg::pip_dec_t
  typedef enum int {
    DEC_LEGAL = 0,
    DEC_UNIT = 1,
    DEC_OP = 2,
    DEC_VM = 3,
    DEC_VD = 4,
    DEC_VS1 = 5,
    DEC_VS2 = 6,
    DEC_SRC1 = 7,
    DEC_VS2_RD = 8,
    DEC_VD_RD = 9,
    DEC_VD_WR = 10,
    DEC_VD_MASK = 11,
    DEC_VS1_MASK = 12,
    DEC_VS2_MASK = 13,
    DEC_V0_RD = 14,
    DEC_EEW_VD = 15,
    DEC_EEW_VS1 = 16,
    DEC_EEW_VS2 = 17,
    DEC_EMUL_VD = 18,
    DEC_EMUL_VS1 = 19,
    DEC_EMUL_VS2 = 20,
    DEC_NONSEQ_VS1 = 21,
    DEC_NONSEQ_VS2 = 22,
    DEC_EVL = 23,
    DEC_VXSAT_WR = 24,
    DEC_FP = 25,
    DEC_XRES = 26,
    DEC_MEM_STORE = 27,
    DEC_MEM_MOP = 28,
    DEC_MEM_UMOP = 29,
    DEC_MEM_NF = 30,
    DEC_IS_VECTOR = 31,
    DEC_RVV_LEGAL = 32,
    DEC_ICLASS = 33
  } pip_model_dec_e;

  // ---- instances
  import "DPI-C" function int pip_model_new(
    input int vlen,
    input int lanes,
    input int axi_bytes
  );
  import "DPI-C" function void pip_model_delete(input int h);
  import "DPI-C" function void pip_model_reset(input int h);
  // Instruction classes treated as legal, numbered as in pip_dec_chk (doc/units/dec.rst)
  import "DPI-C" function void pip_model_set_built_classes(
    input int h,
    input int mask
  );

  // ---- vector register file
  import "DPI-C" function longint unsigned pip_model_vreg_word(
    input int h,
    input int reg_n,
    input int eg,
    input int lane
  );
  import "DPI-C" function void pip_model_set_vreg_word(
    input int h,
    input int reg_n,
    input int eg,
    input int lane,
    input longint unsigned v
  );

  // ---- memory (physical addresses)
  import "DPI-C" function int pip_model_mem_read8(
    input int h,
    input longint unsigned pa
  );
  import "DPI-C" function void pip_model_mem_write8(
    input int h,
    input longint unsigned pa,
    input int v
  );
  import "DPI-C" function longint unsigned pip_model_mem_read64(
    input int h,
    input longint unsigned pa
  );
  import "DPI-C" function void pip_model_mem_write64(
    input int h,
    input longint unsigned pa,
    input longint unsigned v
  );
  import "DPI-C" function void pip_model_mem_clear(input int h);
  import "DPI-C" function int pip_model_mem_num_pages(input int h);
  import "DPI-C" function longint unsigned pip_model_mem_page(
    input int h,
    input int i
  );

  // ---- translation, faults, bus errors
  import "DPI-C" function void pip_model_map_page(
    input int h,
    input longint unsigned va,
    input longint unsigned pa
  );
  import "DPI-C" function void pip_model_unmap_page(
    input int h,
    input longint unsigned va
  );
  import "DPI-C" function void pip_model_set_page_fault(
    input int h,
    input longint unsigned va,
    input int load,
    input int store
  );
  import "DPI-C" function void pip_model_clear_page_faults(input int h);
  import "DPI-C" function void pip_model_add_bus_error(
    input int h,
    input longint unsigned lo,
    input longint unsigned hi,
    input int resp
  );
  import "DPI-C" function void pip_model_clear_bus_errors(input int h);

  // ---- execution and results
  import "DPI-C" function longint unsigned pip_model_execute(
    input int h,
    input int unsigned insn,
    input longint unsigned pc,
    input longint unsigned opa,
    input longint unsigned opb,
    input int vtype,
    input longint unsigned vl,
    input longint unsigned vstart,
    input int frm,
    input int vxrm,
    input int priv,
    input int commit
  );
  import "DPI-C" function longint unsigned pip_model_num_executed(input int h);
  import "DPI-C" function void pip_model_release_before(
    input int h,
    input longint unsigned seq
  );
  import "DPI-C" function int pip_model_has_result(
    input int h,
    input longint unsigned seq
  );
  import "DPI-C" function longint unsigned pip_model_res(
    input int h,
    input longint unsigned seq,
    input int field
  );
  // Store seq: physical address of byte 0 of its i-th active body element (element order).
  import "DPI-C" function longint unsigned pip_model_res_store_elem(
    input int h,
    input longint unsigned seq,
    input int i
  );
  import "DPI-C" function int pip_model_res_write_reg(
    input int h,
    input longint unsigned seq,
    input int i
  );
  import "DPI-C" function int pip_model_res_write_eg(
    input int h,
    input longint unsigned seq,
    input int i
  );
  import "DPI-C" function longint unsigned pip_model_res_write_lane(
    input int h,
    input longint unsigned seq,
    input int i,
    input int lane
  );
  import "DPI-C" function int pip_model_wrote(
    input int h,
    input longint unsigned seq,
    input int reg_n,
    input int eg
  );
  import "DPI-C" function longint unsigned pip_model_expected(
    input int h,
    input longint unsigned seq,
    input int reg_n,
    input int eg,
    input int lane
  );

  // ---- decode
  import "DPI-C" function int pip_model_decode(
    input int h,
    input int unsigned insn,
    input int vtype,
    input longint unsigned vl,
    input longint unsigned vstart,
    input int frm
  );
  import "DPI-C" function longint pip_model_dec(
    input int h,
    input int field
  );

  // ---------------------------------------------------------------------------------------
  // Helpers on the project's types
  // ---------------------------------------------------------------------------------------
  // A model of the configuration being simulated.
  function automatic int pip_model_new_cfg();
    return pip_model_new(int'(pip_cfg_pkg::VLEN), int'(pip_cfg_pkg::NLANES),
                         int'(pip_cfg_pkg::AXI_DATA_W / 8));
  endfunction

  // Executes a dispatched instruction; returns its instruction number.
  function automatic longint unsigned pip_model_execute_disp(input int h, input pip_disp_t d,
                                                             input bit commit);
    return pip_model_execute(
        h,
        d.insn,
        d.pc,
        d.opa,
        d.opb,
        int'(d.vtype),
        longint'(d.vl),
        longint'(d.vstart),
        int'(d.frm),
        int'(d.vxrm),
        int'(d.priv),
        int'(commit)
    );
  endfunction

  // The decoded record of a dispatched instruction, field by field as pip_dec_t.
  // Decode depends on the instruction bits, vtype, vl, vstart and frm only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pip_dec_t pip_model_decode_disp(input int h, input pip_disp_t d);
    /* verilator lint_on UNUSEDSIGNAL */
    pip_dec_t r;
    void'(pip_model_decode(
        h, d.insn, int'(d.vtype), longint'(d.vl), longint'(d.vstart), int'(d.frm)
    ));
    r = '0;
    r.legal = pip_model_dec(h, DEC_LEGAL) != 0;
    r.unit = pip_unit_e'(pip_model_dec(h, DEC_UNIT));
    r.op = 7'(pip_model_dec(h, DEC_OP));
    r.vm = pip_model_dec(h, DEC_VM) != 0;
    r.vd = 5'(pip_model_dec(h, DEC_VD));
    r.vs1 = 5'(pip_model_dec(h, DEC_VS1));
    r.vs2 = 5'(pip_model_dec(h, DEC_VS2));
    r.src1 = pip_src1_e'(pip_model_dec(h, DEC_SRC1));
    r.vs2_rd = pip_model_dec(h, DEC_VS2_RD) != 0;
    r.vd_rd = pip_model_dec(h, DEC_VD_RD) != 0;
    r.vd_wr = pip_model_dec(h, DEC_VD_WR) != 0;
    r.vd_mask = pip_model_dec(h, DEC_VD_MASK) != 0;
    r.vs1_mask = pip_model_dec(h, DEC_VS1_MASK) != 0;
    r.vs2_mask = pip_model_dec(h, DEC_VS2_MASK) != 0;
    r.v0_rd = pip_model_dec(h, DEC_V0_RD) != 0;
    r.eew_vd = 2'(pip_model_dec(h, DEC_EEW_VD));
    r.eew_vs1 = 2'(pip_model_dec(h, DEC_EEW_VS1));
    r.eew_vs2 = 2'(pip_model_dec(h, DEC_EEW_VS2));
    r.emul_vd = 4'(pip_model_dec(h, DEC_EMUL_VD));
    r.emul_vs1 = 4'(pip_model_dec(h, DEC_EMUL_VS1));
    r.emul_vs2 = 4'(pip_model_dec(h, DEC_EMUL_VS2));
    r.nonseq_vs1 = pip_model_dec(h, DEC_NONSEQ_VS1) != 0;
    r.nonseq_vs2 = pip_model_dec(h, DEC_NONSEQ_VS2) != 0;
    r.evl = pip_vl_t'(pip_model_dec(h, DEC_EVL));
    r.vxsat_wr = pip_model_dec(h, DEC_VXSAT_WR) != 0;
    r.fp = pip_model_dec(h, DEC_FP) != 0;
    r.xres = pip_model_dec(h, DEC_XRES) != 0;
    r.mem_store = pip_model_dec(h, DEC_MEM_STORE) != 0;
    r.mem_mop = 2'(pip_model_dec(h, DEC_MEM_MOP));
    r.mem_umop = 5'(pip_model_dec(h, DEC_MEM_UMOP));
    r.mem_nf = 3'(pip_model_dec(h, DEC_MEM_NF));
    return r;
  endfunction

endpackage : pip_model_dpi_pkg
