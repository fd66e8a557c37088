// tb_hif: unit bench of pip_hif (doc/units/hif.rst, doc/host-interface.rst). hif_test plays
// the host, the decoder (pip_dec itself, or a model pipeline), the LSU front end, the
// scheduler and the status inputs, and checks every output against hif_ref each cycle and
// the host contract in hif_host. The assertions below hold the IB's valid/ready outputs to
// their rules and the bench's model decoder to its two-cycle latency.
// Plusargs: see hif_test.
module tb_hif;
  import pip_pkg::*;

  logic clk;
  int unsigned seed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hif_if hif (.clk(clk));

  logic     rdec_valid;
  pip_tag_t rdec_tag;
  pip_dec_t rdec;

  assign hif.decd_valid = hif.use_model_dec ? hif.mdec_valid : rdec_valid;
  assign hif.decd_tag   = hif.use_model_dec ? hif.mdec_tag : rdec_tag;
  assign hif.decd       = hif.use_model_dec ? hif.mdec : rdec;

  pip_dec u_dec (
      .i_clk       (clk),
      .i_rst_n     (hif.rst_n),
      .i_valid     (hif.dec_valid),
      .i_tag       (hif.dec_tag),
      .i_disp      (hif.dec_disp),
      .i_kill_valid(hif.kill_valid),
      .i_kill_tag  (hif.kill_tag),
      .o_valid     (rdec_valid),
      .o_tag       (rdec_tag),
      .o_dec       (rdec)
  );

  pip_hif u_dut (
      .i_clk          (clk),
      .i_rst_n        (hif.rst_n),
      .i_disp_valid   (hif.disp_valid),
      .o_disp_ready   (hif.disp_ready),
      .i_disp         (hif.disp),
      .o_disp_tag     (hif.disp_tag),
      .o_resol_valid  (hif.resol_valid),
      .o_resol        (hif.resol),
      .i_commit_valid (hif.commit_valid),
      .i_flush_valid  (hif.flush_valid),
      .i_flush_tag    (hif.flush_tag),
      .i_quiesce_req  (hif.quiesce_req),
      .o_quiesce_ack  (hif.quiesce_ack),
      .o_mem_idle     (hif.mem_idle),
      .o_ib_empty     (hif.ib_empty),
      .o_dec_valid    (hif.dec_valid),
      .o_dec_tag      (hif.dec_tag),
      .o_dec_disp     (hif.dec_disp),
      .i_decd_valid   (hif.decd_valid),
      .i_decd_tag     (hif.decd_tag),
      .i_decd         (hif.decd),
      .o_mfe_valid    (hif.mfe_valid),
      .o_mfe_tag      (hif.mfe_tag),
      .o_mfe_ent      (hif.mfe_ent),
      .i_mfe_ready    (hif.mfe_ready),
      .i_mres_valid   (hif.mres_valid),
      .i_mres         (hif.mres),
      .o_commit_valid (hif.commit_bc_valid),
      .o_commit_tag   (hif.commit_bc_tag),
      .o_kill_valid   (hif.kill_valid),
      .o_kill_tag     (hif.kill_tag),
      .o_iss_valid    (hif.iss_valid),
      .o_iss_tag      (hif.iss_tag),
      .o_iss_ent      (hif.iss_ent),
      .o_iss_vl       (hif.iss_vl),
      .o_iss_partial  (hif.iss_partial),
      .i_iss_ready    (hif.iss_ready),
      .o_ib_wait      (hif.ib_wait),
      .i_vrf_init_done(hif.vrf_init_done),
      .i_sb_empty     (hif.sb_empty),
      .i_lsu_idle     (hif.lsu_idle)
  );

  // LSU front-end feed: held until taken, unless a flush of the same cycle kills it
  a_mfe_hold :
  assert property (@(posedge clk) disable iff (!hif.rst_n)
    hif.mfe_valid && !hif.mfe_ready && !hif.flush_valid |=> hif.mfe_valid &&
      $stable(
      {hif.mfe_tag, hif.mfe_ent}
  ));
  // issue: held until the scheduler takes it (committed entries are never killed)
  a_iss_hold :
  assert property (@(posedge clk) disable iff (!hif.rst_n)
    hif.iss_valid && !hif.iss_ready |=> hif.iss_valid &&
      $stable(
      {hif.iss_tag, hif.iss_ent, hif.iss_vl, hif.iss_partial}
  ));
  // the host's dispatch is refused while the IB is not ready: no entry is written then
  a_disp_tag_hold :
  assert property (@(posedge clk) disable iff (!hif.rst_n)
    !hif.disp_ready && !hif.flush_valid |=> $stable(
      hif.disp_tag
  ));
  // the model decoder answers two cycles after the IB sent the entry
  a_model_dec_latency :
  assert property (@(posedge clk) disable iff (!hif.rst_n || !$past(
      hif.rst_n
  ) || !$past(
      hif.rst_n, 2
  ) || !hif.use_model_dec) hif.mdec_valid |-> $past(
      hif.dec_valid, 2
  ) && hif.mdec_tag == $past(
      hif.dec_tag, 2
  ));

  initial begin
    hif_test t;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_hif: %s, seed %0d", pip_cfg_pkg::CFG_NAME, seed);
    t = new(hif);
    t.run();
    // $finish does not end the process at once: the failure branch must be an else.
    if (t.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the IB model and the host contract", t.errors);
    end
  end

endmodule
