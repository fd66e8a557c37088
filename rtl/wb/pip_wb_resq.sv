// pip_wb_resq: result queue of one writeback source (the writeback specification, "Result
// queues and credits").
// Push: every cycle where i_res.valid is high (no ready: the source holds DEPTH credits). The
//   token is merged at the push (be_new ? data : be_one ? 8'hFF : old per byte) and stored as a
//   pip_wb_tok_t: merged data, no old data or byte enables; fflags and vxsat only when the
//   source sets them (HAS_FFLAGS, HAS_VXSAT); xres in lane 0 of a token without lane writes.
// Storage: a head register and a body of DEPTH - 1 words in pip_ram_1r1w. A token pushed into
//   an empty queue (or in the cycle its predecessor leaves an otherwise empty queue) goes to
//   the bypass register; otherwise to the body. The body is read into the RAM's read register
//   when the head leaves, so the head is the bypass or the read register (one 2:1 select).
// Pop: i_pop takes the head; only legal while o_head_valid is high. A push and a pop in the same
//   cycle are both served, also when the queue is full.
// Latency: a token pushed in cycle t is the head from cycle t+1 at the earliest.
// Reset clears the control state; the bypass register and the body have no reset.
// Test: scan and MBIST go to the body's wrapper: MBIST words of min(REC_W, MBIST_W) bits, the
//   body row in the low address bits and the word slice above it (pip_ram_1r1w).
module pip_wb_resq
  import pip_cfg_pkg::*;
  import pip_pkg::*;
#(
    parameter int unsigned DEPTH      = RESQ_DEPTH_A2,
    parameter bit          HAS_FFLAGS = 1'b1,
    parameter bit          HAS_VXSAT  = 1'b1
) (
    // Clock and reset
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Push side: token of the source
    input  pip_res_t                       i_res,
    // Pop side: queue head
    output logic                           o_head_valid,
    output pip_wb_tok_t                    o_head,
    input  logic                           i_pop,
    // Status: every entry holds a token
    output logic                           o_full,
    // Test: scan shift and MBIST of the body (the queue's control state does not take part)
    input  logic                           i_scan_en,
    input  logic                           i_mbist_en,
    input  logic                           i_mbist_we,
    input  logic        [MBIST_ADDR_W-1:0] i_mbist_addr,
    input  logic        [     MBIST_W-1:0] i_mbist_wdata,
    output logic        [     MBIST_W-1:0] o_mbist_rdata
);

  // Stored record: the token without the fields this source never sets.
  localparam int unsigned FF_W = HAS_FFLAGS ? FFLAGS_W : 0;
  localparam int unsigned VX_W = HAS_VXSAT ? 1 : 0;
  localparam int unsigned BASE_W = $bits(pip_wb_tok_t) - FFLAGS_W - 1;
  localparam int unsigned REC_W = BASE_W + FF_W + VX_W;
  localparam int unsigned BODY = DEPTH - 1;
  localparam int unsigned PTR_W = $clog2(BODY);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(BODY - 1);
  // MBIST word of the body: the top-level MBIST width, or the record where that is narrower.
  localparam int unsigned BODY_MBIST_W = (REC_W < MBIST_W) ? REC_W : MBIST_W;
  localparam int unsigned BODY_SLICES = (REC_W + BODY_MBIST_W - 1) / BODY_MBIST_W;
  localparam int unsigned BODY_MBIST_AW = PTR_W + ((BODY_SLICES > 1) ? $clog2(BODY_SLICES) : 0);

  if (DEPTH < 3) begin : gen_depth_check
    $error("pip_wb_resq: DEPTH must be at least 3 (a head and a body of two words)");
  end
  if (BODY_MBIST_AW > MBIST_ADDR_W) begin : gen_mbist_check
    $error("pip_wb_resq: body row and MBIST slice do not fit the MBIST address");
  end
  if (XLEN > LANE_W) begin : gen_xres_check
    $error("pip_wb_resq: xres is carried in one lane word");
  end

  // ---------------------------------------------------------------------------------------
  // Merge at the push and packing of the stored record
  // ---------------------------------------------------------------------------------------
  pip_wb_tok_t             tok_in;
  logic        [REC_W-1:0] rec_in;
  logic        [REC_W-1:0] rec_head;
  pip_wb_tok_t             tok_head;

  always_comb begin
    tok_in         = '0;
    tok_in.sb_id   = i_res.sb_id;
    tok_in.word    = i_res.word;
    tok_in.lane_we = i_res.lane_we;
    tok_in.last    = i_res.last;
    tok_in.fflags  = i_res.fflags;
    tok_in.vxsat   = i_res.vxsat;
    for (int unsigned l = 0; l < NLANES; l++) begin
      for (int unsigned j = 0; j < LANE_BYTES; j++) begin
        if (i_res.be_new[l][j]) begin
          tok_in.data[l][8*j+:8] = i_res.data[l][8*j+:8];
        end else if (i_res.be_one[l][j]) begin
          tok_in.data[l][8*j+:8] = 8'hFF;
        end else begin
          tok_in.data[l][8*j+:8] = i_res.old[l][8*j+:8];
        end
      end
    end
    // A token without lane writes has no data: its lane 0 carries the scalar result.
    if (i_res.lane_we == '0) begin
      tok_in.data[0] = LANE_W'(i_res.xres);
    end
  end

  // Record layout, low bits first: vxsat (if kept), fflags (if kept), then the other fields.
  logic [BASE_W-1:0] base_in;
  logic [BASE_W-1:0] base_head;

  assign base_in = {tok_in.sb_id, tok_in.word, tok_in.lane_we, tok_in.data, tok_in.last};

  if (HAS_FFLAGS && HAS_VXSAT) begin : gen_rec_fv
    assign rec_in = {base_in, tok_in.fflags, tok_in.vxsat};
    assign {base_head, tok_head.fflags, tok_head.vxsat} = rec_head;
  end else if (HAS_FFLAGS) begin : gen_rec_f
    assign rec_in = {base_in, tok_in.fflags};
    assign {base_head, tok_head.fflags} = rec_head;
    assign tok_head.vxsat = 1'b0;
    logic unused_vxsat;
    assign unused_vxsat = tok_in.vxsat;
  end else if (HAS_VXSAT) begin : gen_rec_v
    assign rec_in = {base_in, tok_in.vxsat};
    assign {base_head, tok_head.vxsat} = rec_head;
    assign tok_head.fflags = '0;
    logic unused_fflags;
    assign unused_fflags = ^tok_in.fflags;
  end else begin : gen_rec_none
    assign rec_in = base_in;
    assign base_head = rec_head;
    assign tok_head.fflags = '0;
    assign tok_head.vxsat = 1'b0;
    logic unused_flags;
    assign unused_flags = ^{tok_in.fflags, tok_in.vxsat};
  end

  assign {tok_head.sb_id, tok_head.word, tok_head.lane_we, tok_head.data, tok_head.last} =
      base_head;

  // ---------------------------------------------------------------------------------------
  // Control: head valid and source, body pointers and count
  // ---------------------------------------------------------------------------------------
  logic                    push;
  logic                    hd_valid_r;
  logic                    hd_ram_r;  // the head is the body's read register (else the bypass)
  logic [       PTR_W-1:0] wr_ptr_r;
  logic [       PTR_W-1:0] rd_ptr_r;
  logic [       CNT_W-1:0] body_cnt_r;  // tokens in the body, not yet read into the head
  logic                    hd_free;  // the head slot is empty at the next edge unless refilled
  logic                    body_rd;  // the oldest body token becomes the head
  logic                    byp_ld;  // the pushed token becomes the head
  logic                    body_wr;  // the pushed token enters the body
  logic [       REC_W-1:0] byp_r;
  logic [       REC_W-1:0] ram_rdata;
  logic [BODY_MBIST_W-1:0] body_mbist_rdata;

  assign push    = i_res.valid;
  assign hd_free = i_pop || !hd_valid_r;
  assign body_rd = hd_free && (body_cnt_r != '0);
  assign byp_ld  = hd_free && (body_cnt_r == '0) && push;
  assign body_wr = push && !byp_ld;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hd_valid_r <= 1'b0;
      hd_ram_r   <= 1'b0;
    end else if (hd_free) begin
      hd_valid_r <= body_rd || byp_ld;
      hd_ram_r   <= body_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
    end else if (body_wr) begin
      wr_ptr_r <= (wr_ptr_r == PTR_LAST) ? '0 : wr_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
    end else if (body_rd) begin
      rd_ptr_r <= (rd_ptr_r == PTR_LAST) ? '0 : rd_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      body_cnt_r <= '0;
    end else if (body_wr != body_rd) begin
      body_cnt_r <= body_wr ? body_cnt_r + 1'b1 : body_cnt_r - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Storage: bypass register and body. A read in the cycle of a write to the same word (full
  // queue, push and pop) returns the old word, the oldest token.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (byp_ld) begin
      byp_r <= rec_in;
    end
  end

  pip_ram_1r1w #(
      .WORDS  (BODY),
      .WIDTH  (REC_W),
      .MBIST_W(BODY_MBIST_W)
  ) u_body (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_re         (body_rd),
      .i_raddr      (rd_ptr_r),
      .o_rdata      (ram_rdata),
      .i_we         (body_wr),
      .i_waddr      (wr_ptr_r),
      .i_wdata      (rec_in),
      .i_scan_en    (i_scan_en),
      .i_mbist_en   (i_mbist_en),
      .i_mbist_we   (i_mbist_we),
      .i_mbist_addr (i_mbist_addr[BODY_MBIST_AW-1:0]),
      .i_mbist_wdata(i_mbist_wdata[BODY_MBIST_W-1:0]),
      .o_mbist_rdata(body_mbist_rdata)
  );

  assign o_mbist_rdata = MBIST_W'(body_mbist_rdata);

  if (BODY_MBIST_AW < MBIST_ADDR_W) begin : gen_mbist_addr_unused
    logic unused_mbist_addr;
    assign unused_mbist_addr = ^i_mbist_addr[MBIST_ADDR_W-1:BODY_MBIST_AW];
  end
  if (BODY_MBIST_W < MBIST_W) begin : gen_mbist_wdata_unused
    logic unused_mbist_wdata;
    assign unused_mbist_wdata = ^i_mbist_wdata[MBIST_W-1:BODY_MBIST_W];
  end

  assign rec_head     = hd_ram_r ? ram_rdata : byp_r;
  assign o_head_valid = hd_valid_r;
  assign o_head       = tok_head;
  assign o_full       = hd_valid_r && (body_cnt_r == CNT_W'(BODY));

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && !i_pop |-> !o_full)
  else $error("pip_wb_resq: token pushed into a full queue (credit error)");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid)
  else $error("pip_wb_resq: pop of an empty queue");
  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (body_cnt_r != '0) |-> hd_valid_r)
  else $error("pip_wb_resq: tokens in the body behind an empty head");
  a_body_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_cnt_r <= CNT_W'(BODY))
  else $error("pip_wb_resq: body count out of range");
  a_fflags_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && !HAS_FFLAGS |-> (i_res.fflags == '0))
  else $error("pip_wb_resq: fflags from a source whose queue does not store them");
  a_vxsat_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && !HAS_VXSAT |-> !i_res.vxsat)
  else $error("pip_wb_resq: vxsat from a source whose queue does not store it");
  a_xres_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && (i_res.lane_we != '0) |-> (i_res.xres == '0))
  else $error("pip_wb_resq: scalar result on a token that writes the VRF");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({push, i_pop}))
  else $error("pip_wb_resq: control input unknown");
`endif

endmodule : pip_wb_resq
