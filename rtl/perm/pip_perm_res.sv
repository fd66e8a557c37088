// pip_perm_res: result stage and old-destination queue of the permute unit (the PERM
// specification, "Merge and tail").
// Function: takes the pre-token of the one datapath that has one this cycle, computes the byte
//   enables of element-layout tokens from the element bounds (prestart, body below OFFSET,
//   tail, active, masked off), merges mask-layout tokens bit by bit with the old word, and
//   registers the token on o_res. Old destination words (OLD steps, FIN reads) are queued at
//   their data cycle and popped by the token that merges them.
// Latency: pre-token in cycle t, o_res valid in cycle t+1. Old-destination credits are taken at
//   launch and returned (o_old_give) at the pop.
module pip_perm_res
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
#(
    parameter int unsigned OLDQ_DEPTH = 4
) (
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_scan_en = 1'b0,
    // Pre-tokens of the datapaths (at most one valid or popping per cycle)
    input  pip_perm_pre_t i_pre           [NPATHS],
    // Old destination words, in their data cycle
    input  logic          i_old_push,
    input  pip_eg_t       i_old_data,
    output logic          o_old_give,
    // Result token to the writeback (registered)
    output pip_res_t      o_res,
    // Status: a word queued or a token on o_res
    output logic          o_busy
);

  localparam int unsigned OQ_CNT_W = $clog2(OLDQ_DEPTH + 1);

  if (OLDQ_DEPTH < 1) begin : gen_depth_check
    $error("pip_perm_res: OLDQ_DEPTH must be at least 1");
  end

  pip_perm_pre_t                cur;
  logic          [  NPATHS-1:0] act_p;
  logic                         oq_valid;
  pip_eg_t                      oq_head;
  logic          [OQ_CNT_W-1:0] oq_count;
  logic                         oq_full;
  logic                         oq_empty;
  logic                         pop;
  logic                         oq_push_ready;

  always_comb begin
    cur = '0;
    for (int unsigned p = 0; p < NPATHS; p++) begin
      act_p[p] = i_pre[p].valid || i_pre[p].pop_old;
      if (act_p[p]) cur = i_pre[p];
    end
  end

  assign pop = cur.pop_old;

  pip_fifo #(
      .DEPTH     (OLDQ_DEPTH),
      .T         (pip_eg_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_oq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_old_push),
      .o_push_ready(oq_push_ready),
      .i_push_data (i_old_data),
      .o_pop_valid (oq_valid),
      .i_pop_ready (pop),
      .o_pop_data  (oq_head),
      .o_count     (oq_count),
      .o_full      (oq_full),
      .o_empty     (oq_empty)
  );

  assign o_old_give = pop;

  // Element status and byte enables
  logic     [DB-1:0] s_pre;
  logic     [DB-1:0] s_tail;
  logic     [DB-1:0] s_ob;
  logic     [DB-1:0] s_act;
  logic     [DB-1:0] s_body;
  logic     [DB-1:0] s_new;
  logic     [DB-1:0] s_one;
  pip_eg_t           old;
  pip_eg_t           mdata;
  pip_res_t          res;

  assign old = pop ? oq_head : '0;
  assign s_pre = f_below_db(cur.lo_c);
  assign s_tail = ~f_below_db(cur.hi_c);
  assign s_ob = f_below_db(cur.ob_c);
  assign s_act = cur.mask_en ? cur.v0b : '1;
  assign s_body = ~s_pre & ~s_tail & ~s_ob;
  assign s_new = s_body & s_act;
  assign s_one = (s_body & ~s_act & {DB{cur.vma}}) | (s_tail & {DB{cur.vta}});
  assign mdata  = pip_eg_t'((DLEN'(cur.data) & cur.mnew) | (cur.mone & ~cur.mnew) |
                            (DLEN'(old) & ~cur.mnew & ~cur.mone));

  always_comb begin
    res        = '0;
    res.valid  = cur.valid;
    res.sb_id  = cur.sb_id;
    res.word   = cur.word;
    res.last   = cur.last;
    res.fflags = cur.fflags;
    res.xres   = cur.xres;
    res.old    = old;
    case (cur.tk)
      TK_ELEM: begin
        res.lane_we = '1;
        res.data    = cur.data;
        res.be_new  = pip_eg_be_t'(f_slot_to_byte(s_new, cur.eew));
        res.be_one  = pip_eg_be_t'(f_slot_to_byte(s_one, cur.eew));
      end
      TK_MASK: begin
        res.lane_we = '1;
        res.data    = mdata;
        res.be_new  = '1;
      end
      default: ;
    endcase
  end

  pip_res_t res_dat_r;  // data fields, on a clock gate
  logic res_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) res_valid_r <= 1'b0;
    else res_valid_r <= res.valid;
  end

  logic res_clk;

  pip_icg u_icg_res (
      .i_clk    (i_clk),
      .i_en     (res.valid),
      .i_test_en(i_scan_en),
      .o_clk    (res_clk)
  );

  always_ff @(posedge res_clk) begin
    res_dat_r.sb_id   <= res.sb_id;
    res_dat_r.word    <= res.word;
    res_dat_r.lane_we <= res.lane_we;
    res_dat_r.data    <= res.data;
    res_dat_r.old     <= res.old;
    res_dat_r.be_new  <= res.be_new;
    res_dat_r.be_one  <= res.be_one;
    res_dat_r.last    <= res.last;
    res_dat_r.fflags  <= res.fflags;
    res_dat_r.vxsat   <= res.vxsat;
    res_dat_r.xres    <= res.xres;
    res_dat_r.valid   <= 1'b0;
  end

  always_comb begin
    o_res = res_dat_r;
    o_res.valid = res_valid_r;
  end

  assign o_busy = !oq_empty || o_res.valid;

  logic unused;
  assign unused = ^{oq_count, oq_full, oq_valid, oq_push_ready};

`ifndef SYNTHESIS
  a_one_pretoken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $onehot0(act_p))
  else $error("pip_perm_res: pre-tokens of two datapaths in one cycle");
  a_old_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) pop |-> oq_valid)
  else $error("pip_perm_res: token merges an old word that was not read");
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_old_push |-> !oq_full)
  else $error("pip_perm_res: old-destination queue overflow");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {act_p, o_res.valid}
  ))
  else $error("pip_perm_res: control unknown");
`endif

endmodule : pip_perm_res
