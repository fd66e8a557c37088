// pip_lsu_rdb: read data buffer. RDB_BEATS slots of one beat in pip_ram_1r1w banks of at most
// the deepest 1R1W macro's rows (slot = bank, row), with a valid bit, the 2-bit response, a
// zero bit, a group bit (a beat of a dense group burst, shown for the head slot on o_head_grp)
// and a byte offset per slot in flops. Slots are reserved
// in AR order by the AR generator (which owns the tail; i_rsv_* clears the valid bits of the
// reserved slots, or, for a zero slot of an element that is not read, sets valid and zero),
// written in any order by the read table, and released in order at the head (o_head_valid =
// the head slot is reserved and written). A release (i_pop) in cycle t reads the RAM; data,
// response, zero bit and offset (the element's byte offset in the beat for narrow reads) are
// on o_rdata/o_rresp/o_rzero/o_rofs in t+1.
module pip_lsu_rdb
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Reservation (AR generator)
    input  rdb_ptr_t                  i_tail,
    input  logic                      i_rsv_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the wrap bit is not needed to clear slots
    input  rdb_ptr_t                  i_rsv_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [           3:0] i_rsv_len,
    input  logic                      i_rsv_zero,
    input  logic     [     LG_DB-1:0] i_rsv_ofs,
    input  logic                      i_rsv_grp,
    // Write (read table)
    input  logic                      i_wr_valid,
    input  logic     [     RDB_W-1:0] i_wr_slot,
    input  logic     [AXI_DATA_W-1:0] i_wr_data,
    input  logic     [           1:0] i_wr_resp,
    // Release (load back end)
    output rdb_ptr_t                  o_head,
    output logic                      o_head_valid,
    output logic                      o_head_grp,
    input  logic                      i_pop,
    output logic     [AXI_DATA_W-1:0] o_rdata,
    output logic     [           1:0] o_rresp,
    output logic                      o_rzero,
    output logic     [     LG_DB-1:0] o_rofs,
    // DFT
    input  logic                      i_scan_en,
    input  logic                      i_mbist_en,
    input  logic                      i_mbist_we,
    input  logic     [     RDB_W-1:0] i_mbist_addr,
    input  logic     [AXI_DATA_W-1:0] i_mbist_wdata,
    output logic     [AXI_DATA_W-1:0] o_mbist_rdata
);

  localparam int unsigned N = RDB_BEATS;
  // Banks: no 1R1W macro is deeper than RAM_MACRO_DEPTH[RAM_NUM_MACROS - 1] rows.
  localparam int unsigned BANK_MAX = pip_ram_pkg::RAM_MACRO_DEPTH[pip_ram_pkg::RAM_NUM_MACROS-1];
  localparam int unsigned RROWS = (N > BANK_MAX) ? BANK_MAX : N;
  localparam int unsigned RBANKS = N / RROWS;
  localparam int unsigned RROW_W = $clog2(RROWS);
  localparam int unsigned RBANK_W = (RBANKS > 1) ? $clog2(RBANKS) : 1;

  if (RROWS * RBANKS != N) begin : gen_bank_check
    $error("pip_lsu_rdb: RDB_BEATS must be a multiple of the bank rows");
  end

  rdb_ptr_t             head_r;
  logic     [    N-1:0] valid_r;
  logic     [      1:0] resp_r   [N];
  logic     [      1:0] rresp_r;
  logic     [    N-1:0] zero_r;
  logic     [LG_DB-1:0] ofs_r    [N];
  logic     [    N-1:0] grp_r;
  logic                 rzero_r;
  logic     [LG_DB-1:0] rofs_r;
  logic     [RDB_W-1:0] head_idx;

  assign head_idx     = head_r[RDB_W-1:0];
  assign o_head       = head_r;
  assign o_head_valid = (head_r != i_tail) && valid_r[head_idx];
  assign o_head_grp   = grp_r[head_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      valid_r <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        logic [RDB_W-1:0] rel;
        rel = RDB_W'(i) - i_rsv_first[RDB_W-1:0];
        if (i_rsv_valid && (rel <= RDB_W'(i_rsv_len))) valid_r[i] <= i_rsv_zero;
      end
      if (i_wr_valid) valid_r[i_wr_slot] <= 1'b1;
      if (i_pop) begin
        valid_r[head_idx] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
    end
  end

  // Every reserved slot takes the zero bit and the offset of its reservation (a zero slot is
  // reserved alone, i_rsv_len = 0, and its response reads as OKAY).
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < N; i++) begin
      logic [RDB_W-1:0] rel;
      rel = RDB_W'(i) - i_rsv_first[RDB_W-1:0];
      if (i_rsv_valid && (rel <= RDB_W'(i_rsv_len))) begin
        zero_r[i] <= i_rsv_zero;
        ofs_r[i]  <= i_rsv_ofs;
        grp_r[i]  <= i_rsv_grp;
        if (i_rsv_zero) resp_r[i] <= 2'b00;
      end
    end
    if (i_wr_valid) resp_r[i_wr_slot] <= i_wr_resp;
    if (i_pop) begin
      rresp_r <= resp_r[head_idx];
      rzero_r <= zero_r[head_idx];
      rofs_r  <= ofs_r[head_idx];
    end
  end

  assign o_rresp = rresp_r;
  assign o_rzero = rzero_r;
  assign o_rofs  = rofs_r;

  // Banks. A release reads the head slot's bank; the read data stay on that bank's output
  // until its next read, so the bank of the last release selects o_rdata. The MBIST port owns
  // every bank (i_mbist_en), writes only the addressed bank and returns the bank of its last
  // read.
  logic [AXI_DATA_W-1:0] bank_rdata      [RBANKS];
  logic [AXI_DATA_W-1:0] bank_mbist_rdata[RBANKS];
  logic [   RBANK_W-1:0] head_bank;
  logic [   RBANK_W-1:0] wr_bank;
  logic [   RBANK_W-1:0] mbist_bank;

  if (RBANKS > 1) begin : gen_bank_sel
    logic [RBANK_W-1:0] rd_bank_r;
    logic [RBANK_W-1:0] mbist_bank_r;

    assign head_bank  = head_idx[RDB_W-1-:RBANK_W];
    assign wr_bank    = i_wr_slot[RDB_W-1-:RBANK_W];
    assign mbist_bank = i_mbist_addr[RDB_W-1-:RBANK_W];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_bank_r    <= '0;
        mbist_bank_r <= '0;
      end else begin
        if (i_pop) rd_bank_r <= head_bank;
        if (!i_scan_en && i_mbist_en && !i_mbist_we) mbist_bank_r <= mbist_bank;
      end
    end

    assign o_rdata       = bank_rdata[rd_bank_r];
    assign o_mbist_rdata = bank_mbist_rdata[mbist_bank_r];
  end else begin : gen_one_bank
    assign head_bank     = '0;
    assign wr_bank       = '0;
    assign mbist_bank    = '0;
    assign o_rdata       = bank_rdata[0];
    assign o_mbist_rdata = bank_mbist_rdata[0];
  end

  for (genvar b = 0; b < RBANKS; b++) begin : gen_bank
    pip_ram_1r1w #(
        .WORDS(RROWS),
        .WIDTH(AXI_DATA_W)
    ) u_ram (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_re         (i_pop && (head_bank == RBANK_W'(b))),
        .i_raddr      (head_idx[RROW_W-1:0]),
        .o_rdata      (bank_rdata[b]),
        .i_we         (i_wr_valid && (wr_bank == RBANK_W'(b))),
        .i_waddr      (i_wr_slot[RROW_W-1:0]),
        .i_wdata      (i_wr_data),
        .i_scan_en    (i_scan_en),
        .i_mbist_en   (i_mbist_en),
        .i_mbist_we   (i_mbist_we && (mbist_bank == RBANK_W'(b))),
        .i_mbist_addr (i_mbist_addr[RROW_W-1:0]),
        .i_mbist_wdata(i_mbist_wdata),
        .o_mbist_rdata(bank_mbist_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid)
  else $error("pip_lsu_rdb: release of a slot that is not written");

  a_wr_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> ((RDB_W + 1)'(RDB_W'(i_wr_slot - head_idx)) < (i_tail - head_r)))
  else $error("pip_lsu_rdb: write to a slot that is not reserved");

  a_wr_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !valid_r[i_wr_slot])
  else $error("pip_lsu_rdb: slot written twice");

  a_zero_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rsv_valid && i_rsv_zero) |-> (i_rsv_len == '0))
  else $error("pip_lsu_rdb: zero slot reserved with a burst");

  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_tail - head_r) <= (RDB_W + 1)'(N))
  else $error("pip_lsu_rdb: tail overran the head");
`endif

endmodule
