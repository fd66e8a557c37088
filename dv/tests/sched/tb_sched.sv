// tb_sched: unit bench of pip_sched (doc/units/sched.rst). Two instances take the same inputs:
// u_dut with every hazard port a same-cycle port (HZ_AHEAD = 0), u_dut_la with the default
// HZ_AHEAD, the look-ahead ports that pip_top uses (pip_top sets no HZ_AHEAD). sched_test plays
// the IB, the units, the VRF grants, the writeback and retirement; its micro-op engines present
// every request a cycle ahead on i_hz_nxt (the request their hazard stage holds in the next
// cycle), so one stimulus is legal for both port kinds, and it checks issue, allocation, hazard
// answers and stall events of both instances against sched_ref every cycle. The assertions
// below hold the bench's own handshakes to their rules (offers held until taken, hazard
// requests held until let through, each request the previous cycle's look-ahead request) and
// the unit's issue handshake (one-hot valid, payload stable until accepted, allocation pulse).
// Plusargs: see sched_test.
module tb_sched;
  import pip_pkg::*;

  logic clk;
  int unsigned seed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sched_if sif (.clk(clk));

  // Same-cycle ports only: the answer is combinational from i_hz_req; i_hz_nxt is ignored.
  pip_sched #(
      .HZ_AHEAD('0)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (sif.rst_n),
      .i_iss_valid   (sif.iss_valid),
      .i_iss_tag     (sif.iss_tag),
      .i_iss_ent     (sif.iss_ent),
      .i_iss_vl      (sif.iss_vl),
      .i_iss_partial (sif.iss_partial),
      .o_iss_ready   (sif.iss_ready),
      .i_ib_wait     (sif.ib_wait),
      .o_unit_valid  (sif.unit_valid),
      .i_unit_ready  (sif.unit_ready),
      .o_iss         (sif.iss),
      .o_alloc       (sif.alloc),
      .i_hz_req      (sif.hz_req),
      .i_hz_nxt      (sif.hz_nxt),
      .o_hz_ok       (sif.hz_ok),
      .i_ixq_valid   (sif.ixq_valid),
      .i_ixq_word    (sif.ixq_word),
      .o_ixq_wait    (sif.ixq_wait),
      .i_rprog       (sif.rprog),
      .i_rprog_nosb  (sif.rprog_nosb),
      .i_wprog       (sif.wprog),
      .i_retire_valid(sif.retire_valid),
      .i_retire_sb   (sif.retire_sb),
      .o_sb_head     (sif.sb_head),
      .o_sb_empty    (sif.sb_empty),
      .o_stall       (sif.stall)
  );

  // The look-ahead ports of pip_top (the parameter's default): their answer is registered
  // from i_hz_nxt of the cycle before; the other ports are same-cycle ports.
  pip_sched u_dut_la (
      .i_clk         (clk),
      .i_rst_n       (sif.rst_n),
      .i_iss_valid   (sif.iss_valid),
      .i_iss_tag     (sif.iss_tag),
      .i_iss_ent     (sif.iss_ent),
      .i_iss_vl      (sif.iss_vl),
      .i_iss_partial (sif.iss_partial),
      .o_iss_ready   (sif.la_iss_ready),
      .i_ib_wait     (sif.ib_wait),
      .o_unit_valid  (sif.la_unit_valid),
      .i_unit_ready  (sif.unit_ready),
      .o_iss         (sif.la_iss),
      .o_alloc       (sif.la_alloc),
      .i_hz_req      (sif.hz_req),
      .i_hz_nxt      (sif.hz_nxt),
      .o_hz_ok       (sif.la_hz_ok),
      .i_ixq_valid   (sif.ixq_valid),
      .i_ixq_word    (sif.ixq_word),
      .o_ixq_wait    (sif.la_ixq_wait),
      .i_rprog       (sif.rprog),
      .i_rprog_nosb  (sif.rprog_nosb),
      .i_wprog       (sif.wprog),
      .i_retire_valid(sif.retire_valid),
      .i_retire_sb   (sif.retire_sb),
      .o_sb_head     (sif.la_sb_head),
      .o_sb_empty    (sif.la_sb_empty),
      .o_stall       (sif.la_stall)
  );

  // packed copies of the unpacked port arrays for the assertions
  logic [NUNITS-1:0] unit_valid_v;
  logic [NUNITS-1:0] unit_fire_v;
  pip_hz_req_t [NHZ-1:0] hz_req_v;
  pip_hz_req_t [NHZ-1:0] hz_nxt_v;
  logic [NHZ-1:0] hz_ok_v;
  always_comb begin
    for (int u = 0; u < NUNITS; u++) begin
      unit_valid_v[u] = sif.unit_valid[u];
      unit_fire_v[u]  = sif.unit_valid[u] && sif.unit_ready[u];
    end
    for (int p = 0; p < NHZ; p++) begin
      hz_req_v[p] = sif.hz_req[p];
      hz_nxt_v[p] = sif.hz_nxt[p];
      hz_ok_v[p]  = sif.la_hz_ok[p];  // the answer the bench's engines follow
    end
  end

  // IB offer: held with its payload until the scheduler takes it
  a_ib_hold :
  assert property (@(posedge clk) disable iff (!sif.rst_n)
    sif.iss_valid && !sif.iss_ready |=> sif.iss_valid &&
      $stable(
      {sif.iss_tag, sif.iss_ent, sif.iss_vl, sif.iss_partial}
  ));
  // unit issue: one-hot or zero, held until the unit accepts
  a_unit_onehot :
  assert property (@(posedge clk) disable iff (!sif.rst_n) $onehot0(unit_valid_v));
  a_unit_hold :
  assert property (@(posedge clk) disable iff (!sif.rst_n)
    (unit_valid_v != '0) && (unit_fire_v == '0) |=> (unit_valid_v == $past(
      unit_valid_v
  )) && $stable(
      sif.iss
  ));
  // allocation broadcast: one cycle after each IB handshake, never otherwise
  a_alloc_pulse :
  assert property (@(posedge clk) disable iff (!sif.rst_n || !$past(
      sif.rst_n
  )) sif.alloc.valid == $past(
      sif.iss_valid && sif.iss_ready
  ));
  // hazard requests of the bench: a refused request is held unchanged, and every request is
  // the look-ahead request of the cycle before (also when not valid)
  for (genvar p = 0; p < NHZ; p++) begin : gen_hz_hold
    a_hz_hold :
    assert property (@(posedge clk) disable iff (!sif.rst_n)
      hz_req_v[p].valid && !hz_ok_v[p] |=> $stable(
        hz_req_v[p]
    ));
    a_hz_ahead :
    assert property (@(posedge clk) disable iff (!sif.rst_n || !$past(
        sif.rst_n
    )) hz_req_v[p] == $past(
        hz_nxt_v[p]
    ));
  end
  // retirement of the bench names the head
  a_retire_head :
  assert property (@(posedge clk) disable iff (!sif.rst_n)
    sif.retire_valid |-> !sif.sb_empty && sif.retire_sb == sif.sb_head);

  initial begin
    sched_test t;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sched: %s, seed %0d", pip_cfg_pkg::CFG_NAME, seed);
    t = new(sif, NHZ'(u_dut_la.HZ_AHEAD));
    t.run();
    // $finish does not end the process at once: the failure branch must be an else.
    if (t.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the reference scoreboard", t.errors);
    end
  end

endmodule
