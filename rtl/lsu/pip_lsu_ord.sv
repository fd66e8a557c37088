// pip_lsu_ord: scalar memory ordering handshake. A table of the 2*IB_DEPTH tags keeps, for every
// vector memory instruction from its dispatch (i_dmem_*, in the dispatch handshake cycle) until
// the one event that ends it, its kill, a load's ordering end (i_ld_end) or a store's completion
// (i_cpl_*), a pending-store or pending-load bit and a committed bit. A LIQ entry can outlive its
// instruction's completion, when the tag may be dispatched again, so nothing of an entry is
// applied by tag after its event; a completed store's LIQ entry (i_wr_wait) holds every request
// until its write responses are in (it is committed, so older than the scalar access). A kill
// (i_kill_*, one cycle after the host flush) applies to the table as registered, not to a
// notification of its own cycle (that dispatch followed the flush). Condition: no completed
// store waiting for write responses, no pending store at or older than i_ord_tag and, for a
// scalar store, no pending load at or older than it. It is evaluated in cycle t for the request
// presented in t over the table as it will be in t+1 (without the entries ended or killed in t,
// with the dispatch of t, which is at or older than T only if T names it) and registered with
// the request. In t+1, o_ord_ready = i_ord_valid, the registered result, and the presented
// request equal to the registered one (a tag and a store-bit compare, the only input-to-output
// path). So a held request gets the condition over the table of t+1, as a combinational answer
// from the table would give, a table change of cycle t is seen in t+1, and a new request waits
// one cycle.
module pip_lsu_ord
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Dispatch notification, commit, kill, next dispatch tag
    input  logic                      i_dmem_valid,
    input  pip_tag_t                  i_dmem_tag,
    input  logic                      i_dmem_store,
    input  logic                      i_commit_valid,
    input  pip_tag_t                  i_commit_tag,
    input  logic                      i_kill_valid,
    input  pip_tag_t                  i_kill_tag,
    input  pip_tag_t                  i_disp_tag,
    // LIQ state (i_ord_open: for the assertions only)
    input  lsu_snap_t                 i_snap        [LIQ_DEPTH],
    input  logic      [LIQ_DEPTH-1:0] i_mem_done,
    input  logic      [LIQ_DEPTH-1:0] i_wr_wait,
    input  logic      [LIQ_DEPTH-1:0] i_ld_end,
    input  logic      [LIQ_DEPTH-1:0] i_ord_open,
    // Store completion (LIQ index)
    input  logic                      i_cpl_take,
    input  liq_idx_t                  i_cpl_idx,
    // Ordering handshake
    input  logic                      i_ord_valid,
    input  logic                      i_ord_store,
    input  pip_tag_t                  i_ord_tag,
    output logic                      o_ord_ready,
    // Status
    output logic                      o_any_pend
);

  localparam int unsigned N = NTAGS;

  logic [N-1:0] st_r;
  logic [N-1:0] ld_r;
  logic [N-1:0] cm_r;
  logic [N-1:0] done_vec;
  logic [N-1:0] kill_vec;
  logic [N-1:0] cm_eff;

  // Tags that leave the table: the loads whose ordering end is in this cycle, the store
  // completing in this cycle. Each is an event of a live instruction, so its tag names it.
  // A LIQ entry's state after its event (a completed load behind an older entry, a completed
  // store waiting for its write responses) is never applied by tag: the tag may already name a
  // new instruction.
  always_comb begin
    done_vec = '0;
    for (int unsigned e = 0; e < LIQ_DEPTH; e++) begin
      if (i_ld_end[e]) done_vec[i_snap[e].tag] = 1'b1;
    end
    if (i_cpl_take) done_vec[i_snap[i_cpl_idx].tag] = 1'b1;
  end

  // Completed stores waiting for write responses in the next cycle: those of this cycle that
  // stay so, and the store completing in this cycle unless it is memory done.
  logic wait_wr;

  assign wait_wr = (|i_wr_wait) || (i_cpl_take && !i_mem_done[i_cpl_idx]);

  always_comb begin
    for (int unsigned x = 0; x < N; x++) begin
      cm_eff[x]   = cm_r[x] || (i_commit_valid && (i_commit_tag == pip_tag_t'(x)));
      kill_vec[x] = i_kill_valid && !cm_r[x] && tag_killed(pip_tag_t'(x), i_kill_tag);
    end
  end


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_r <= '0;
      ld_r <= '0;
      cm_r <= '0;
    end else begin
      st_r <= st_r & ~done_vec & ~kill_vec;
      ld_r <= ld_r & ~done_vec & ~kill_vec;
      cm_r <= cm_eff;
      if (i_dmem_valid) begin
        st_r[i_dmem_tag] <= i_dmem_store;
        ld_r[i_dmem_tag] <= !i_dmem_store;
        cm_r[i_dmem_tag] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Handshake: x is at or older than T when (D-1-x) >= (D-1-T), D = next dispatch tag. Every
  // tracked tag and T lie within the last IB_DEPTH + SB_DEPTH tags before D.
  // ---------------------------------------------------------------------------------------
  pip_tag_t         back_t;
  logic     [N-1:0] older_eq;
  logic             wait_st;
  logic             wait_ld;

  assign back_t = i_disp_tag - 1'b1 - i_ord_tag;

  always_comb begin
    for (int unsigned x = 0; x < N; x++) begin
      pip_tag_t back_x;
      back_x      = i_disp_tag - 1'b1 - pip_tag_t'(x);
      older_eq[x] = back_x >= back_t;
    end
  end

  logic     ok_r;
  pip_tag_t tag_r;
  logic     store_r;

  // Pending entries of the next cycle, for the request of this cycle held into the next one.
  // A dispatch of this cycle is the youngest instruction of the next cycle: it is at or older
  // than T only when T names it (the host can name it from the next cycle on).
  // T = D names the instruction dispatched in this cycle (a request of the next cycle cannot
  // name a tag not yet dispatched): every other tracked entry is older than it.
  logic     new_is_t;
  logic     t_is_d;

  assign new_is_t = i_dmem_valid && (i_dmem_tag == i_ord_tag);
  assign t_is_d = i_ord_tag == i_disp_tag;
  assign wait_st  = (|(st_r & ~done_vec & ~kill_vec & (older_eq | {N{t_is_d}}))) ||
                    (new_is_t && i_dmem_store) || wait_wr;
  assign wait_ld  = (|(ld_r & ~done_vec & ~kill_vec & (older_eq | {N{t_is_d}}))) ||
                    (new_is_t && !i_dmem_store);
  assign o_any_pend = (|st_r) || (|ld_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ok_r <= 1'b0;
    else ok_r <= !wait_st && !(i_ord_store && wait_ld);
  end

  always_ff @(posedge i_clk) begin
    tag_r   <= i_ord_tag;
    store_r <= i_ord_store;
  end

  assign o_ord_ready = i_ord_valid && ok_r && (i_ord_tag == tag_r) && (i_ord_store == store_r);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_dmem_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dmem_valid |-> !(st_r[i_dmem_tag] || ld_r[i_dmem_tag]) || kill_vec[i_dmem_tag] ||
                     done_vec[i_dmem_tag])
  else $error("pip_lsu_ord: dispatch of a tag that is still pending");

  // Every bit is cleared by the event of the instruction that set it: an ending event finds its
  // own kind pending under its tag (so no event clears a bit twice, or the bit of a younger
  // instruction of the other kind), and no dispatch shares its tag with a LIQ entry whose event
  // is still to come after this cycle (so no later event of an older instruction meets a
  // younger one's bit; a dispatch in the event's own cycle overrides the clear).
  logic [LIQ_DEPTH-1:0] open_later;

  always_comb begin
    for (int unsigned e = 0; e < LIQ_DEPTH; e++) begin
      open_later[e] = i_ord_open[e] && !i_ld_end[e] &&
          !(i_cpl_take && (i_cpl_idx == liq_idx_t'(e)));
    end
  end

  a_cpl_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_take |-> st_r[i_snap[i_cpl_idx].tag])
  else $error("pip_lsu_ord: store completion without its pending-store bit");

  for (genvar e = 0; e < LIQ_DEPTH; e++) begin : gen_a
    a_ld_end_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ld_end[e] |-> ld_r[i_snap[e].tag])
    else $error("pip_lsu_ord: ordering end of a load without its pending-load bit");

    a_dmem_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_dmem_valid && open_later[e] && (i_snap[e].tag == i_dmem_tag)) |-> kill_vec[i_dmem_tag])
    else $error("pip_lsu_ord: dispatch of the tag of a LIQ entry whose ordering end is to come");
  end

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_dmem_valid, i_ord_valid, i_kill_valid, i_commit_valid}
  ))
  else $error("pip_lsu_ord: control input unknown");
`endif

endmodule
