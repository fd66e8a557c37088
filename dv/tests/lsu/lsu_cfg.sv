// lsu_cfg: knobs of the LSU bench. It extends the top-level environment's env_cfg (AXI
// latency, backpressure and errors, translation delays and faults, program mix) with the
// responders that stand in for the rest of the VPU around pip_lsu. Every knob can be set
// from the command line (+<name>=<value>).
class lsu_cfg extends env_cfg;
  string       test             = "rand";
  // IB feed and host
  int unsigned p_filler         = 10;  // percent: a non-memory instruction is dispatched in between
  int unsigned ib_gap_pct       = 10;  // cycles in which the IB offers no memory entry it could
  int unsigned fill_lat_max     = 12;  // execution time of a non-memory instruction
  // Scheduler issue and scoreboard
  int unsigned iss_gap_pct      = 10;  // cycles in which the scheduler holds a ready issue back
  int unsigned hz_hold_pct      = 15;  // hazard requests refused although no hazard exists
  // VRF read ports
  int unsigned rgnt_pct         = 70;  // a pending read request is granted in a cycle
  // Writeback result queue
  int unsigned wb_pop_pct       = 80;  // the queue head is written in a cycle
  int unsigned credit_dly_max   = 3;  // extra cycles before a credit is returned
  // Ordering handshake
  int unsigned ord_withdraw_pct = 0;  // a pending scalar access is withdrawn (squashed)
  // Reset under traffic: cycle of the reset after the start of the first program
  int unsigned reset_at_min     = 800;
  int unsigned reset_at_max     = 3000;
  // Throughput benchmark
  int unsigned perf_insns       = 48;
  // Element and fault-only-first accesses of the random program (lsu_rand_seq)
  int unsigned w_sld            = 0;  // strided loads
  int unsigned w_sst            = 0;  // strided stores
  int unsigned w_fof            = 0;  // fault-only-first unit-stride loads
  int unsigned w_ild            = 0;  // indexed loads (vluxei, vloxei)
  int unsigned w_ist            = 0;  // indexed stores (vsuxei, vsoxei)
  int unsigned p_ix_neg         = 25;  // percent: index values with the top bit set
  int unsigned p_stride_unal    = 6;  // percent: a stride that is not a multiple of EEW
  int unsigned p_vl0            = 4;  // percent: an element access with vl = 0
  int unsigned fof_stall_pct    = 50;  // the host stalls dispatch behind an unresolved vleff
  bit          refault_fresh    = 0;  // a repaired fault moves to a page without one
  int unsigned flush_rd_pm      = 0;  // per mille per cycle: flush a load whose reads return
  // Aimed instead: every strided load, once, at a cycle drawn from the first lat_min / 2 cycles
  // after its element reads are first seen in flight (no read returns before lat_min)
  bit          flush_rd_aim     = 0;
  int unsigned flush_back_pct   = 0;  // loads held uncommitted, flushed once their data is back

  function void apply_plusargs();
    super.apply_plusargs();
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("p_filler=%d", p_filler));
    void'($value$plusargs("ib_gap_pct=%d", ib_gap_pct));
    void'($value$plusargs("fill_lat_max=%d", fill_lat_max));
    void'($value$plusargs("iss_gap_pct=%d", iss_gap_pct));
    void'($value$plusargs("hz_hold_pct=%d", hz_hold_pct));
    void'($value$plusargs("rgnt_pct=%d", rgnt_pct));
    void'($value$plusargs("wb_pop_pct=%d", wb_pop_pct));
    void'($value$plusargs("credit_dly_max=%d", credit_dly_max));
    void'($value$plusargs("ord_withdraw_pct=%d", ord_withdraw_pct));
    void'($value$plusargs("reset_at_min=%d", reset_at_min));
    void'($value$plusargs("reset_at_max=%d", reset_at_max));
    void'($value$plusargs("perf_insns=%d", perf_insns));
    void'($value$plusargs("w_sld=%d", w_sld));
    void'($value$plusargs("w_sst=%d", w_sst));
    void'($value$plusargs("w_fof=%d", w_fof));
    void'($value$plusargs("w_ild=%d", w_ild));
    void'($value$plusargs("w_ist=%d", w_ist));
    void'($value$plusargs("p_ix_neg=%d", p_ix_neg));
    void'($value$plusargs("p_stride_unal=%d", p_stride_unal));
    void'($value$plusargs("p_vl0=%d", p_vl0));
    void'($value$plusargs("fof_stall_pct=%d", fof_stall_pct));
    void'($value$plusargs("refault_fresh=%d", refault_fresh));
    void'($value$plusargs("flush_rd_pm=%d", flush_rd_pm));
    void'($value$plusargs("flush_rd_aim=%d", flush_rd_aim));
    void'($value$plusargs("flush_back_pct=%d", flush_back_pct));
  endfunction

  // Every responder at full rate: everything answers at once (benchmarks).
  function void full_rate();
    ib_gap_pct = 0;
    iss_gap_pct = 0;
    hz_hold_pct = 0;
    rgnt_pct = 100;
    wb_pop_pct = 100;
    credit_dly_max = 0;
    p_filler = 0;
    cdly_min = 0;
    cdly_max = 0;
    disp_gap_pct = 0;
    x_ready_pct = 100;
    x_dly_min = 1;
    x_dly_max = 1;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
  endfunction
endclass : lsu_cfg
