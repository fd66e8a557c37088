// tb_harness: the shared harness of the top-level benches. It generates the clock, holds the
// bench interfaces and one pip_top, connected by name to the ports of doc/integration.rst.
// Reset is driven by the test through u_clk_if; the scan enable and the MBIST port (u_mbist_if)
// are idle unless a test drives them (test_scan, test_mbist). Internal probes are attached by
// bind (tb_wb_probe, tb_vrf_probe), and so is the boundary checker pip_top_checker.
`include "tb_mem_ports.svh"

module tb_harness;
  import pip_pkg::*;

  tb_clk_if u_clk_if ();
  tb_host_if u_host_if (.clk(u_clk_if.clk));
  tb_axi_if u_axi_if (.clk(u_clk_if.clk));
  tb_xlate_if u_xlate_if (.clk(u_clk_if.clk));
  tb_apb_if u_apb_if (.clk(u_clk_if.clk));

  // Scan enable and MBIST port: idle (all zero) unless a test drives them (test_scan,
  // test_mbist).
  tb_mbist_if u_mbist_if (.clk(u_clk_if.clk));

  initial u_clk_if.clk = 1'b0;
  always #1 u_clk_if.clk = ~u_clk_if.clk;

  pip_top u_dut (
      .i_clk           (u_clk_if.clk),
      .i_rst_n         (u_clk_if.rst_n),
      // Host dispatch
      .i_disp_valid    (u_host_if.disp_valid),
      .o_disp_ready    (u_host_if.disp_ready),
      .o_disp_tag      (u_host_if.disp_tag),
      .i_disp_insn     (u_host_if.disp.insn),
      .i_disp_pc       (u_host_if.disp.pc),
      .i_disp_opa      (u_host_if.disp.opa),
      .i_disp_opb      (u_host_if.disp.opb),
      .i_disp_vill     (u_host_if.disp.vtype.vill),
      .i_disp_vma      (u_host_if.disp.vtype.vma),
      .i_disp_vta      (u_host_if.disp.vtype.vta),
      .i_disp_vsew     (u_host_if.disp.vtype.vsew),
      .i_disp_vlmul    (u_host_if.disp.vtype.vlmul),
      .i_disp_vl       (u_host_if.disp.vl),
      .i_disp_vstart   (u_host_if.disp.vstart),
      .i_disp_frm      (u_host_if.disp.frm),
      .i_disp_vxrm     (u_host_if.disp.vxrm),
      .i_disp_priv     (u_host_if.disp.priv),
      // Resolution
      .o_resol_valid   (u_host_if.resol_valid),
      .o_resol_tag     (u_host_if.resol.tag),
      .o_resol_kind    (u_host_if.resol.kind),
      .o_resol_cause   (u_host_if.resol.cause),
      .o_resol_tval    (u_host_if.resol.tval),
      .o_resol_elem    (u_host_if.resol.elem),
      // Commit, flush
      .i_commit_valid  (u_host_if.commit_valid),
      .i_flush_valid   (u_host_if.flush_valid),
      .i_flush_tag     (u_host_if.flush_tag),
      // Completion
      .o_cpl_valid     (u_host_if.cpl_valid),
      .o_cpl_tag       (u_host_if.cpl.tag),
      .o_cpl_partial   (u_host_if.cpl.partial),
      .o_cpl_fflags    (u_host_if.cpl.fflags),
      .o_cpl_vxsat     (u_host_if.cpl.vxsat),
      .o_cpl_xres_valid(u_host_if.cpl.xres_valid),
      .o_cpl_xres      (u_host_if.cpl.xres),
      // Scalar arithmetic port
      .i_sreq_valid    (u_host_if.sreq_valid),
      .o_sreq_ready    (u_host_if.sreq_ready),
      .i_sreq_id       (u_host_if.sreq.id),
      .i_sreq_op       (u_host_if.sreq.op),
      .i_sreq_fmt_d    (u_host_if.sreq.fmt_d),
      .i_sreq_int_fmt  (u_host_if.sreq.int_fmt),
      .i_sreq_word     (u_host_if.sreq.word),
      .i_sreq_rm       (u_host_if.sreq.rm),
      .i_sreq_a        (u_host_if.sreq.a),
      .i_sreq_b        (u_host_if.sreq.b),
      .i_sreq_c        (u_host_if.sreq.c),
      .o_srsp_valid    (u_host_if.srsp_valid),
      .o_srsp_id       (u_host_if.srsp.id),
      .o_srsp_result   (u_host_if.srsp.result),
      .o_srsp_fflags   (u_host_if.srsp.fflags),
      // Ordering handshake
      .i_ord_valid     (u_host_if.ord_valid),
      .i_ord_store     (u_host_if.ord_store),
      .i_ord_tag       (u_host_if.ord_tag),
      .o_ord_ready     (u_host_if.ord_ready),
      .o_mem_idle      (u_host_if.mem_idle),
      // Translation port, AXI4 (tb_mem_ports.svh)
      `TB_MEM_PORTS,
      // APB4 control block
      .i_apb_psel      (u_apb_if.psel),
      .i_apb_penable   (u_apb_if.penable),
      .i_apb_pwrite    (u_apb_if.pwrite),
      .i_apb_paddr     (u_apb_if.paddr),
      .i_apb_pwdata    (u_apb_if.pwdata),
      .i_apb_pstrb     (u_apb_if.pstrb),
      .i_apb_pprot     (u_apb_if.pprot),
      .o_apb_pready    (u_apb_if.pready),
      .o_apb_prdata    (u_apb_if.prdata),
      .o_apb_pslverr   (u_apb_if.pslverr),
      // Interrupt, quiesce
      .o_irq           (u_apb_if.irq),
      .i_quiesce_req   (u_host_if.quiesce_req),
      .o_quiesce_ack   (u_host_if.quiesce_ack),
      // DFT
      .i_scan_en       (u_mbist_if.scan_en),
      .i_mbist_en      (u_mbist_if.en),
      .i_mbist_sel     (u_mbist_if.sel),
      .i_mbist_we      (u_mbist_if.we),
      .i_mbist_addr    (u_mbist_if.addr),
      .i_mbist_wdata   (u_mbist_if.wdata),
      .o_mbist_rdata   (u_mbist_if.rdata)
  );
  // The effective quiesce request (pin OR control-block bit) for the monitor's checks.
  assign u_host_if.quiesce_req_eff = u_dut.quiesce_req;

  // Boundary checker shipped for integrators (doc/integration.rst, "Boundary checker"): the
  // assertions of the AXI4, host, translation and APB4 rules run in every top-level test. Its
  // ports are connected to the pip_top ports of the same names.
  bind pip_top pip_top_checker u_pip_top_checker (.*);

  // Control block specification, "Reset": o_irq is zero from the first clock edge of a reset on
  // (a flop with reset), also under traffic. Checked at every edge that follows an edge with
  // reset asserted, from the second edge of the simulation on (cycle counts the edges).
  logic irq_rst_r;  // reset was asserted at the previous clock edge
  always_ff @(posedge u_clk_if.clk) begin
    irq_rst_r <= !u_clk_if.rst_n;
    if (u_clk_if.cycle != 0 && irq_rst_r && u_apb_if.irq) begin
      $error("TEST FAILED: o_irq high in the cycle after a reset edge (control block, Reset)");
    end
  end

endmodule : tb_harness
