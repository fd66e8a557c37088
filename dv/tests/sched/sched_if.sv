// Signals of the two pip_sched instances of tb_sched, driven and sampled by the sched_*
// classes: both take the same inputs; la_* are the outputs of the instance with the look-ahead
// ports of pip_top, the others those of the instance with same-cycle ports only.
interface sched_if (
    input logic clk
);
  import pip_pkg::*;
  logic        rst_n;
  // IB side
  logic        iss_valid;
  pip_tag_t    iss_tag;
  pip_ibent_t  iss_ent;
  pip_vl_t     iss_vl;
  logic        iss_partial;
  logic        iss_ready;
  logic        ib_wait;
  // Units
  logic        unit_valid   [NUNITS];
  logic        unit_ready   [NUNITS];
  pip_iss_t    iss;
  pip_alloc_t  alloc;
  // Hazard checks
  pip_hz_req_t hz_req       [   NHZ];
  pip_hz_req_t hz_nxt       [   NHZ];  // look-ahead requests: hz_req of the next cycle
  logic        hz_ok        [   NHZ];
  // Index query
  logic        ixq_valid;
  pip_word_t   ixq_word;
  logic        ixq_wait;
  // Progress and retirement
  pip_rprog_t  rprog        [   NRQ];
  logic        rprog_nosb   [   NRQ];
  pip_wprog_t  wprog        [  NWCH];
  logic        retire_valid;
  pip_sbid_t   retire_sb;
  // Status
  pip_sbid_t   sb_head;
  logic        sb_empty;
  pip_stall_t  stall;
  // Outputs of the instance with look-ahead ports
  logic        la_iss_ready;
  logic        la_unit_valid[NUNITS];
  pip_iss_t    la_iss;
  pip_alloc_t  la_alloc;
  logic        la_hz_ok     [   NHZ];
  logic        la_ixq_wait;
  pip_sbid_t   la_sb_head;
  logic        la_sb_empty;
  pip_stall_t  la_stall;
endinterface
