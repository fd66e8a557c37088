// tb_lsu: unit bench of pip_lsu, written from its specification (doc/units/lsu.rst). The LSU
// is alone; a real pip_dec produces the decoded records of the IB feed; the AXI4 slave agent
// and the translation agent of the top-level environment serve the memory and MMU ports;
// classes of this folder stand in for the IB, host, scheduler, scoreboard, VRF and writeback
// (lsu_env). +test=<name> selects the test (lsu_test, lsu_elem_test, lsu_perf_test,
// lsu_partial_test, lsu_stride_test for sdirect, strap0, skill, kback and kstale, lsu_fof_test
// for fofdirect, lsu_index_test for the random indexed tests, lsu_idx_test for idirect, idup and
// ilate, lsu_seg_test for the segment tests segilv, segtrap and segfof, lsu_esegzero_test for
// esegzero); +seed=<n> seeds it.
`include "tb_mem_ports.svh"

module tb_lsu;
  import pip_cfg_pkg::*;
  import pip_pkg::*;

  tb_clk_if u_clk_if ();
  lsu_if u_lsu_if (.clk(u_clk_if.clk));
  tb_axi_if u_axi_if (.clk(u_clk_if.clk));
  tb_xlate_if u_xlate_if (.clk(u_clk_if.clk));

  /* verilator lint_off UNUSEDSIGNAL */  // MBIST read data: the port has its own test
  logic [AXI_DATA_W-1:0] mbist_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  initial u_clk_if.clk = 1'b0;
  always #1 u_clk_if.clk = ~u_clk_if.clk;

  pip_dec u_dec (
      .i_clk       (u_clk_if.clk),
      .i_rst_n     (u_clk_if.rst_n),
      .i_valid     (u_lsu_if.dec_in_valid),
      .i_tag       (u_lsu_if.dec_in_tag),
      .i_disp      (u_lsu_if.dec_in_disp),
      .i_kill_valid(1'b0),
      .i_kill_tag  ('0),
      .o_valid     (u_lsu_if.dec_out_valid),
      .o_tag       (u_lsu_if.dec_out_tag),
      .o_dec       (u_lsu_if.dec_out)
  );

  pip_lsu u_dut (
      .i_clk         (u_clk_if.clk),
      .i_rst_n       (u_clk_if.rst_n),
      // Front end
      .i_mfe_valid   (u_lsu_if.mfe_valid),
      .i_mfe_tag     (u_lsu_if.mfe_tag),
      .i_mfe_ent     (u_lsu_if.mfe_ent),
      .o_mfe_ready   (u_lsu_if.mfe_ready),
      .o_mres_valid  (u_lsu_if.mres_valid),
      .o_mres        (u_lsu_if.mres),
      .i_commit_valid(u_lsu_if.commit_valid),
      .i_commit_tag  (u_lsu_if.commit_tag),
      .i_kill_valid  (u_lsu_if.kill_valid),
      .i_kill_tag    (u_lsu_if.kill_tag),
      .i_dmem_valid  (u_lsu_if.dmem_valid),
      .i_dmem_tag    (u_lsu_if.dmem_tag),
      .i_dmem_store  (u_lsu_if.dmem_store),
      .i_disp_tag    (u_lsu_if.disp_tag),
      .i_ib_wait     (u_lsu_if.ib_wait),
      .i_sb_empty    (u_lsu_if.sb_empty),
      // Issue
      .i_iss_valid   (u_lsu_if.iss_valid),
      .o_iss_ready   (u_lsu_if.iss_ready),
      .i_iss         (u_lsu_if.iss),
      // Hazard checks
      .o_hz_req      (u_lsu_if.hz_req),
      .i_hz_ok       (u_lsu_if.hz_ok),
      // Index query
      .o_ixq_valid   (u_lsu_if.ixq_valid),
      .o_ixq_word    (u_lsu_if.ixq_word),
      .i_ixq_wait    (u_lsu_if.ixq_wait),
      // VRF reads
      .o_rreq        (u_lsu_if.rreq),
      .i_rgnt        (u_lsu_if.rgnt),
      .i_rrsp        (u_lsu_if.rrsp),
      .i_v0          (u_lsu_if.v0),
      // Results
      .o_res         (u_lsu_if.res),
      .i_res_credit  (u_lsu_if.res_credit),
      .i_sb_head     (u_lsu_if.sb_head),
      // Ordering handshake
      .i_ord_valid   (u_lsu_if.ord_valid),
      .i_ord_store   (u_lsu_if.ord_store),
      .i_ord_tag     (u_lsu_if.ord_tag),
      .o_ord_ready   (u_lsu_if.ord_ready),
      // Translation port, AXI4 (tb_mem_ports.svh)
      `TB_MEM_PORTS,
      // Status and DFT (MBIST of the read data buffer has its own test)
      .o_buserr      (u_lsu_if.buserr),
      .o_idle        (u_lsu_if.idle),
      .i_scan_en     (1'b0),
      .i_mbist_en    (1'b0),
      .i_mbist_we    (1'b0),
      .i_mbist_addr  (8'd0),
      .i_mbist_wdata ('0),
      .o_mbist_rdata (mbist_rdata)
  );

  initial begin : run_test
    string test;
    lsu_test t;
    lsu_perf_test p;
    lsu_partial_test q;
    lsu_elem_test el;
    lsu_stride_test sd;
    lsu_drain_test dr;
    lsu_fof_test fd;
    lsu_index_test ix;
    lsu_idx_test id;
    lsu_seg_test sg;
    lsu_eseg_test es;
    lsu_esegdir_test ed;
    lsu_esegzero_test ez;
    if (!$value$plusargs("test=%s", test)) test = "unit";
    u_clk_if.rst_n = 1'b0;
    if (lsu_elem_test::handles(test)) begin
      el = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t  = el;
    end else if (test inside {"sdirect", "strap0", "skill", "kback", "kstale"}) begin
      sd = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t  = sd;
    end else if (test == "sdrain") begin
      dr = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t  = dr;
    end else if (lsu_index_test::handles(test)) begin
      ix = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t  = ix;
    end else if (lsu_idx_test::handles(test)) begin
      id = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t  = id;
    end else if (lsu_seg_test::handles(test)) begin
      sg = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t  = sg;
    end else if (lsu_eseg_test::handles(test)) begin
      es = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t  = es;
    end else if (lsu_esegzero_test::handles(test)) begin
      ez = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t  = ez;
    end else if (lsu_esegdir_test::handles(test)) begin
      ed = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t  = ed;
    end else if (test == "fofdirect") begin
      fd = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t  = fd;
    end else if (test == "perf") begin
      p = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t = p;
    end else if (test == "partial") begin
      q = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
      t = q;
    end else begin
      t = new(u_lsu_if, u_clk_if, u_axi_if, u_xlate_if);
    end
    t.run();
  end
endmodule : tb_lsu
