// pip_lsu_rt: read table. One entry per ARID (RT_ENTRIES): valid, killed, narrow, LIQ index,
// first read-data-buffer slot, burst length, beats received and, for a narrow element read, its
// physical address. An entry is allocated when its burst
// is loaded into the AR register (o_free_id: lowest free entry, combinational from registers).
// R beats (o_axi_rready = 1, never back-pressured) are written into slot first + count in the
// cycle they arrive; RLAST frees the entry and counts the burst as completed in the LIQ
// (o_dec). Entries of killed loads (i_kill_vec) are marked killed: their beats are not written,
// no completion is counted, and the entry is freed by its RLAST. An errored beat of a narrow
// read (RRESP[1]) is written with the transfer's physical address in place of its data, and an
// errored beat of a group burst of a dense load with that beat's physical address (first beat
// plus the beats received; the burst lies in one 16-beat block), for the bus-error report of
// the load aligner.
module pip_lsu_rt
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Allocation by the AR generator
    input  logic                      i_alloc,
    input  logic     [      RT_W-1:0] i_alloc_id,
    input  liq_idx_t                  i_alloc_idx,
    input  rdb_ptr_t                  i_alloc_first,
    input  logic     [           3:0] i_alloc_len,
    input  logic                      i_alloc_narrow,
    input  logic                      i_alloc_grp,
    input  logic     [AXI_ADDR_W-1:0] i_alloc_pa,
    output logic                      o_free_any,
    output logic     [      RT_W-1:0] o_free_id,
    // AXI4 read data channel
    input  logic                      i_axi_rvalid,
    output logic                      o_axi_rready,
    input  logic     [  AXI_ID_W-1:0] i_axi_rid,
    input  logic     [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic     [           1:0] i_axi_rresp,
    input  logic                      i_axi_rlast,
    // Read data buffer write
    output logic                      o_wr_valid,
    output logic     [     RDB_W-1:0] o_wr_slot,
    output logic     [AXI_DATA_W-1:0] o_wr_data,
    output logic     [           1:0] o_wr_resp,
    // LIQ: completed bursts, kill
    output logic                      o_dec_valid,
    output liq_idx_t                  o_dec_idx,
    input  logic     [ LIQ_DEPTH-1:0] i_kill_vec,
    // Status
    output logic                      o_busy
);

  localparam int unsigned N = RT_ENTRIES;

  if ((1 << AXI_ID_W) < N) begin : gen_id_check
    $error("pip_lsu_rt: AXI_ID_W too narrow for RT_ENTRIES");
  end

  logic     [         N-1:0] valid_r;
  logic     [         N-1:0] killed_r;
  liq_idx_t                  idx_r            [N];
  rdb_ptr_t                  first_r          [N];
  logic     [           3:0] len_r            [N];
  logic     [           3:0] cnt_r            [N];
  logic     [         N-1:0] narrow_r;
  logic     [         N-1:0] grp_r;
  logic     [AXI_ADDR_W-1:0] pa_r             [N];

  logic     [      RT_W-1:0] rid;
  logic                      r_live;
  logic                      r_dead;
  logic                      unused_none_free;

  assign rid          = RT_W'(i_axi_rid);
  assign o_axi_rready = 1'b1;
  assign r_dead       = killed_r[rid] || i_kill_vec[idx_r[rid]];
  assign r_live       = i_axi_rvalid && !r_dead;

  pip_lzc #(
      .WIDTH   (N),
      .TRAILING(1'b1)
  ) u_free (
      .i_data (~valid_r),
      .o_count(o_free_id),
      .o_zero (unused_none_free)
  );
  assign o_free_any = !unused_none_free;

  // RDB write in the arrival cycle
  assign o_wr_valid = r_live;
  assign o_wr_slot  = RDB_W'(first_r[rid] + rdb_ptr_t'(cnt_r[rid]));
  logic [AXI_ADDR_W-1:0] beat_pa;

  assign beat_pa = {
    pa_r[rid][AXI_ADDR_W-1:LG_BLK], pa_r[rid][LG_BLK-1:LG_DB] + cnt_r[rid], LG_DB'(0)
  };
  always_comb begin
    o_wr_data = i_axi_rdata;
    if (i_axi_rresp[1] && narrow_r[rid]) o_wr_data = AXI_DATA_W'(pa_r[rid]);
    else if (i_axi_rresp[1] && grp_r[rid]) o_wr_data = AXI_DATA_W'(beat_pa);
  end
  assign o_wr_resp   = i_axi_rresp;

  assign o_dec_valid = r_live && i_axi_rlast;
  assign o_dec_idx   = idx_r[rid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      killed_r <= '0;
      for (int unsigned i = 0; i < N; i++) cnt_r[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (valid_r[i] && i_kill_vec[idx_r[i]]) killed_r[i] <= 1'b1;
      end
      if (i_axi_rvalid) begin
        cnt_r[rid] <= cnt_r[rid] + 1'b1;
        if (i_axi_rlast) valid_r[rid] <= 1'b0;
      end
      if (i_alloc) begin
        valid_r[i_alloc_id]  <= 1'b1;
        killed_r[i_alloc_id] <= 1'b0;
        cnt_r[i_alloc_id]    <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      idx_r[i_alloc_id]    <= i_alloc_idx;
      first_r[i_alloc_id]  <= i_alloc_first;
      len_r[i_alloc_id]    <= i_alloc_len;
      narrow_r[i_alloc_id] <= i_alloc_narrow;
      grp_r[i_alloc_id]    <= i_alloc_grp;
      pa_r[i_alloc_id]     <= i_alloc_pa;
    end
  end

  assign o_busy = |valid_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rid_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> ({1'b0, i_axi_rid} < (AXI_ID_W + 1)'(N)) && valid_r[rid])
  else $error("pip_lsu_rt: R beat with an ID that has no outstanding burst");

  a_rlast_right :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> (i_axi_rlast == (cnt_r[rid] == len_r[rid])))
  else $error("pip_lsu_rt: RLAST not on the last beat of the burst");

  a_narrow_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc && i_alloc_narrow) |-> (i_alloc_len == '0))
  else $error("pip_lsu_rt: narrow read of more than one beat");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> o_free_any && !valid_r[i_alloc_id])
  else $error("pip_lsu_rt: allocation of a busy read-table entry");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_axi_rvalid, i_alloc}))
  else $error("pip_lsu_rt: control input unknown");
`endif

endmodule
