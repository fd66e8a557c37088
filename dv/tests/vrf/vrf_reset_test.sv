// vrf_reset_test: the VRF's event outputs after reset (doc/units/vrf.rst, "SECDED and ECC
// events", "Reset-time init"). Each round runs the random traffic of vrf_test (bit flips and
// injections, so single and double errors are read and reported), which ends drained: no read
// granted in its last LAT + 2 cycles. Reset is then asserted for a random number of cycles with
// every request, write, injection and MBIST access idle. No read is granted from then on, so
// no error can be reported: from the cycle after the reset is released (init cycle 0) to the
// end of init and LAT + 2 cycles after it, o_ecc_evt.valid, o_ecc_single_cnt,
// o_ecc_double_cnt and o_bank_conflict_cnt are zero and no request is granted in every cycle.
class vrf_reset_test;
  virtual vrf_if vif;
  int unsigned   errors;
  int unsigned   n_checked;

  function new(virtual vrf_if inst_vif);
    vif = inst_vif;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 10) $error("vrf_reset_test: %s", msg);
  endfunction

  // One cycle after init cycle k of a reset: the outputs the specification fixes.
  function void check_quiet(int unsigned k);
    n_checked++;
    if (vif.ecc_evt.valid !== 1'b0)
      fail($sformatf("o_ecc_evt.valid %b in init cycle %0d", vif.ecc_evt.valid, k));
    if (vif.ecc_single_cnt !== '0)
      fail($sformatf("o_ecc_single_cnt %0d in init cycle %0d", vif.ecc_single_cnt, k));
    if (vif.ecc_double_cnt !== '0)
      fail($sformatf("o_ecc_double_cnt %0d in init cycle %0d", vif.ecc_double_cnt, k));
    if (vif.bank_conflict_cnt !== '0) begin
      fail($sformatf("o_bank_conflict_cnt %0d in init cycle %0d", vif.bank_conflict_cnt, k));
    end
    foreach (vif.rgnt[i]) begin
      if (vif.rgnt[i] !== 1'b0) fail($sformatf("o_rgnt[%0d] high in init cycle %0d", i, k));
    end
  endfunction

  task run(vrf_test traffic, int unsigned rounds, int unsigned cycles);
    for (int unsigned r = 0; r < rounds; r++) begin
      traffic.run_random(cycles);
      vif.rst_n = 1'b0;
      traffic.drive_idle();
      repeat ($urandom_range(1, 6)) @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
      // init cycle 0 is this cycle
      for (int unsigned k = 0; k < pip_pkg::BANK_ROWS + pip_pkg::VRF_RD_LAT + 2; k++) begin
        #4;
        check_quiet(k);
        @(posedge vif.clk);
        #1;
      end
    end
  endtask
endclass
