// pip_cluster_pkg: the per-lane bundles between the shared cluster's control in pip_top
// (pip_cluster_top) and a lane (pip_lane, which unpacks them onto pip_cluster_lane's ports, the
// shared cluster specification, "Lane module"). One bundle per direction and lane; the scalar
// fields are used in lane 0 only and are idle (zero) in the other lanes.
package pip_cluster_pkg;

  import pip_pkg::*;
  import pip_valu_pkg::*;

  // Clock gates of a lane's cluster units, bit index of the enable vector
  localparam int unsigned CL_CG_FMA = 0;
  localparam int unsigned CL_CG_MISC = 1;
  localparam int unsigned CL_CG_MUL = 2;
  localparam int unsigned CL_CG_DIV = 3;
  localparam int unsigned CL_NCG = 4;
  // Scalar slot selects: one bit per pipelined unit, indexed by pip_cl_unit_e
  localparam int unsigned CL_NSLOT = 3;

  // Control to a lane
  typedef struct packed {
    pip_fu_req_t         a1_req;        // ARITH1 micro-op
    logic                a1_div_ack;    // every lane holds its divider result: all are taken
    pip_fu_req_t         a2_req;        // ARITH2 micro-op
    logic [CL_NSLOT-1:0] s_sel;         // one-hot scalar slot of a pipelined unit (registered)
    pip_fu_req_t         s_req;         // the scalar request as a one-element micro-op
    logic                sd_valid;      // scalar request to the divider
    pip_fu_req_t         sd_req;
    logic                sd_rsp_ready;  // the divider's scalar result is taken
    logic [CL_NCG-1:0]   unit_clk_en;   // functional enables of the unit clock gates (registered)
  } pip_cl_lane_in_t;

  // A lane to the control
  typedef struct packed {
    pip_fu_rsp_t a1_rsp;        // ARITH1 multiplier result
    logic        a1_div_valid;  // the divider's result is held
    pip_fu_rsp_t a1_div_rsp;
    logic        a1_div_busy;   // the divider holds a vector micro-op (registered)
    pip_fu_rsp_t a2_rsp;        // ARITH2 result
    logic        s_rsp_valid;   // scalar result of a pipelined unit
    pip_fu_rsp_t s_rsp;
    logic        sd_ready;      // the divider accepts a scalar request
    logic        sd_rsp_valid;  // the divider's scalar result is held
    pip_fu_rsp_t sd_rsp;
  } pip_cl_lane_out_t;

endpackage : pip_cluster_pkg
