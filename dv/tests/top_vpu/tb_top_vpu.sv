// tb_top_vpu: top of the pip_top bench. One build per configuration serves every top-level
// test: the test class is selected with +test=<name> (test_factory) and run on the shared
// harness (dv/tb/tb_harness.sv).
module tb_top_vpu;
  tb_harness u_h ();

  initial begin
    string    name;
    test_base t;
    test_mbist::vif = u_h.u_mbist_if;
    if (!$value$plusargs("test=%s", name)) name = "directed";
    t = test_factory::create(name);
    if (t == null) begin
      $display("TEST FAILED: unknown test %s", name);
      $fatal(1, "unknown test");
    end
    t.run(u_h.u_clk_if, u_h.u_host_if, u_h.u_axi_if, u_h.u_xlate_if, u_h.u_apb_if);
  end
endmodule : tb_top_vpu
