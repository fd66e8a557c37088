// pip_ctrl_rdlat: AXI4 read-latency monitor of the control block. It watches the AR and R
// handshakes of the memory port (it drives nothing on the port) and measures, for every read
// burst, the cycles from its AR handshake to its first R beat.
// Each read-table entry owns one ARID and has one read outstanding at a time, so one latency
// counter per ID suffices: the AR handshake of ID i in cycle a sets counter i to 1 (valid in
// a+1) and marks it waiting; while waiting it counts up by one per cycle, saturating at
// 2^RD_LAT_W-1; the first R beat of ID i in cycle r ends the wait and gives the sample r-a.
// Output: o_sample_valid/o_sample in cycle r+1 (registered), one sample per burst, at most
// one per cycle (one R beat per cycle). Bursts of killed loads and errored bursts count too.
// RLAST is used by the assertions only (an ID is not reused while its burst is outstanding).
module pip_ctrl_rdlat
  import pip_cfg_pkg::*;
  import pip_pkg::*;
#(
    parameter int unsigned RD_LAT_W = 10
) (
    // Clock and reset
    input  logic                i_clk,
    input  logic                i_rst_n,
    // AXI4 read address and read data handshakes of the memory port (monitored)
    input  logic                i_arvalid,
    input  logic                i_arready,
    input  logic [AXI_ID_W-1:0] i_arid,
    input  logic                i_rvalid,
    input  logic                i_rready,
    input  logic [AXI_ID_W-1:0] i_rid,
    input  logic                i_rlast,
    // Latency sample of one burst (registered)
    output logic                o_sample_valid,
    output logic [RD_LAT_W-1:0] o_sample
);

  localparam int unsigned NIDS = RT_ENTRIES;
  localparam logic [RD_LAT_W-1:0] LAT_MAX = '1;

  if (NIDS > (1 << AXI_ID_W)) begin : gen_id_check
    $error("pip_ctrl_rdlat: the read-table entries need more IDs than ARID holds");
  end
  if (RD_LAT_W < 2 || RD_LAT_W > 16) begin : gen_lat_check
    $error("pip_ctrl_rdlat: RD_LAT_W must be 2 to 16 bits");
  end

  logic                ar_fire;
  logic                r_fire;
  logic [    NIDS-1:0] ar_hit;
  logic [    NIDS-1:0] r_hit;
  logic [    NIDS-1:0] wait_r;
  logic [    NIDS-1:0] wait_nxt;
  logic [RD_LAT_W-1:0] lat_r          [NIDS];
  logic                sample_nxt;
  logic [RD_LAT_W-1:0] sample_lat;
  logic                sample_valid_r;
  logic [RD_LAT_W-1:0] sample_r;

  assign ar_fire = i_arvalid && i_arready;
  assign r_fire  = i_rvalid && i_rready;

  for (genvar i = 0; i < NIDS; i++) begin : gen_id
    assign ar_hit[i] = ar_fire && (i_arid == AXI_ID_W'(i));
    assign r_hit[i]  = r_fire && (i_rid == AXI_ID_W'(i));
  end

  // ---------------------------------------------------------------------------------------
  // Per-ID wait flag and latency counter
  // ---------------------------------------------------------------------------------------
  // A new burst's AR takes precedence over the end of the wait of the previous burst of the
  // same ID (the assertions below exclude the overlap).
  always_comb begin
    for (int unsigned i = 0; i < NIDS; i++) begin
      wait_nxt[i] = ar_hit[i] || (wait_r[i] && !r_hit[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      wait_r <= wait_nxt;
    end
  end

  // The counters load at the AR and count only while waiting: no reset needed.
  for (genvar i = 0; i < NIDS; i++) begin : gen_cnt
    always_ff @(posedge i_clk) begin
      if (ar_hit[i]) begin
        lat_r[i] <= RD_LAT_W'(1);
      end else if (wait_r[i] && (lat_r[i] != LAT_MAX)) begin
        lat_r[i] <= lat_r[i] + RD_LAT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sample of the first beat
  // ---------------------------------------------------------------------------------------
  assign sample_nxt = ((r_hit & wait_r) != '0);

  always_comb begin
    sample_lat = '0;
    for (int unsigned i = 0; i < NIDS; i++) begin
      if (r_hit[i]) sample_lat = lat_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
    end else begin
      sample_valid_r <= sample_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_nxt) sample_r <= sample_lat;
  end

  assign o_sample_valid = sample_valid_r;
  assign o_sample       = sample_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Outstanding bursts per ID, from the AR handshake to the last beat.
  logic [NIDS-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int unsigned i = 0; i < NIDS; i++) begin
        if (ar_hit[i]) busy_r[i] <= 1'b1;
        else if (r_hit[i] && i_rlast) busy_r[i] <= 1'b0;
      end
    end
  end

  a_arid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |-> (32'(i_arid) < NIDS))
  else $error("pip_ctrl_rdlat: ARID names no read-table entry");
  a_arid_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((ar_hit & busy_r) == '0))
  else $error("pip_ctrl_rdlat: ARID reused while a burst of that ID is outstanding");
  a_rid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((r_hit & ~busy_r) == '0))
  else $error("pip_ctrl_rdlat: R beat of an ID without an outstanding burst");
  a_wait_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((wait_r & ~busy_r) == '0))
  else $error("pip_ctrl_rdlat: an ID waits for its first beat without an outstanding burst");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_arvalid, i_rvalid}))
  else $error("pip_ctrl_rdlat: AR or R valid unknown");
  a_hs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {ar_fire ? i_arid : AXI_ID_W'(0), r_fire ? {i_rid, i_rlast} : (AXI_ID_W + 1)'(0)}
  ))
  else $error("pip_ctrl_rdlat: ID or RLAST of a handshake unknown");
`endif

endmodule : pip_ctrl_rdlat
