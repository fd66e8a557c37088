// pip_hif_ctrl: program-order pointers of the instruction buffer (specification: "pip_hif").
// Holds free, commit, resol, mfe, dec and tail (tags: IB index plus wrap bit) and applies the
// per-cycle advances, the commit check and the flush check and rewind. Every comparison is
// made on distances from the oldest entry (free), so wrap-around needs no special case.
// Latency: pointer updates are visible in the next cycle. The commit and flush decisions
// (o_commit_ok, o_flush_ok) and the next commit pointer are combinational for the same cycle.
module pip_hif_ctrl
  import pip_cfg_pkg::*;
  import pip_pkg::*;
(
    // Clock and reset
    input  logic     i_clk,
    input  logic     i_rst_n,
    // Advances requested by the IB in this cycle
    input  logic     i_alloc,         // dispatch handshake
    input  logic     i_free,          // issue handshake (oldest entry leaves)
    input  logic     i_dec_adv,       // entry at dec sent to the decoder
    input  logic     i_mfe_adv,       // entry at mfe passed to the LSU or skipped
    input  logic     i_resol_adv,     // resolution at resol loaded into the output register
    input  logic     i_commit_ill,    // the entry at commit is an illegal-instruction trap
    // Host commit and flush
    input  logic     i_commit_valid,
    input  logic     i_flush_valid,
    input  pip_tag_t i_flush_tag,
    // Decisions of this cycle
    output logic     o_commit_ok,     // the commit is applied
    output logic     o_flush_ok,      // the flush is applied
    output pip_tag_t o_commit_nxt,    // commit pointer after this cycle's commit
    // Pointers (registered)
    output pip_tag_t o_free,
    output pip_tag_t o_commit,
    output pip_tag_t o_resol,
    output pip_tag_t o_mfe,
    output pip_tag_t o_dec,
    output pip_tag_t o_tail,
    output pip_tag_t o_occupancy_nxt  // entries after this cycle's updates
);

  pip_tag_t free_r;
  pip_tag_t commit_r;
  pip_tag_t resol_r;
  pip_tag_t mfe_r;
  pip_tag_t dec_r;
  pip_tag_t tail_r;
  pip_tag_t free_nxt;
  pip_tag_t commit_nxt;
  pip_tag_t resol_nxt;
  pip_tag_t mfe_nxt;
  pip_tag_t dec_nxt;
  pip_tag_t tail_nxt;

  // Distance from the oldest entry.
  function automatic pip_tag_t age(pip_tag_t p);
    return p - free_r;
  endfunction

  // Commit: the oldest uncommitted entry has had its resolution loaded for the host.
  assign o_commit_ok  = i_commit_valid && (commit_r != resol_r) && !i_commit_ill;
  assign o_commit_nxt = commit_r + pip_tag_t'(o_commit_ok);

  // Flush: the tag is an entry or the next tag. The host names an uncommitted tag (after this
  // cycle's commit; asserted below); the commit of this cycle is not on the flush decision, so
  // i_commit_valid does not reach the flush, kill and rewind logic.
  pip_tag_t d_flush;
  logic     flush_legal;
  assign d_flush     = age(i_flush_tag);
  assign o_flush_ok  = i_flush_valid && (d_flush <= age(tail_r));
  assign flush_legal = age(o_commit_nxt) <= d_flush;

  // A pointer that would point past the flushed tag is rewound to it.
  function automatic pip_tag_t rewind(pip_tag_t p);
    return (o_flush_ok && (age(p) > d_flush)) ? i_flush_tag : p;
  endfunction

  assign free_nxt   = free_r + pip_tag_t'(i_free);
  assign commit_nxt = o_commit_nxt;
  assign resol_nxt  = rewind(resol_r + pip_tag_t'(i_resol_adv));
  assign mfe_nxt    = rewind(mfe_r + pip_tag_t'(i_mfe_adv));
  assign dec_nxt    = rewind(dec_r + pip_tag_t'(i_dec_adv));
  assign tail_nxt   = o_flush_ok ? i_flush_tag : (tail_r + pip_tag_t'(i_alloc));

  assign o_occupancy_nxt = tail_nxt - free_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r   <= '0;
      commit_r <= '0;
      resol_r  <= '0;
      mfe_r    <= '0;
      dec_r    <= '0;
      tail_r   <= '0;
    end else begin
      free_r   <= free_nxt;
      commit_r <= commit_nxt;
      resol_r  <= resol_nxt;
      mfe_r    <= mfe_nxt;
      dec_r    <= dec_nxt;
      tail_r   <= tail_nxt;
    end
  end

  assign o_free   = free_r;
  assign o_commit = commit_r;
  assign o_resol  = resol_r;
  assign o_mfe    = mfe_r;
  assign o_dec    = dec_r;
  assign o_tail   = tail_r;

`ifndef SYNTHESIS
  // Program order of the pointers: free <= commit <= resol <= mfe <= dec <= tail, at most
  // IB_DEPTH entries.
  a_ptr_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (age(
      commit_r
  ) <= age(
      resol_r
  )) && (age(
      resol_r
  ) <= age(
      mfe_r
  )) && (age(
      mfe_r
  ) <= age(
      dec_r
  )) && (age(
      dec_r
  ) <= age(
      tail_r
  )) && (age(
      tail_r
  ) <= pip_tag_t'(IB_DEPTH)))
  else $error("pip_hif_ctrl: IB pointers out of program order");
  a_no_alloc_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> (age(
      tail_r
  ) < pip_tag_t'(IB_DEPTH)))
  else $error("pip_hif_ctrl: dispatch into a full IB");
  a_no_free_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> (free_r != commit_r))
  else $error("pip_hif_ctrl: issue of an uncommitted entry");
  a_dec_adv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_adv |-> (dec_r != tail_r))
  else $error("pip_hif_ctrl: decoder feed past the tail");
  a_mfe_adv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mfe_adv |-> (mfe_r != dec_r))
  else $error("pip_hif_ctrl: LSU feed past the decoder feed");
  a_resol_adv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resol_adv |-> (resol_r != dec_r))
  else $error("pip_hif_ctrl: resolution of an entry not yet decoded");
  a_commit_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit_valid && !o_commit_ok))
  else $error("pip_hif: host commit without a shown resolution or of an illegal instruction");
  a_flush_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_flush_valid && !(o_flush_ok && flush_legal)))
  else $error("pip_hif: host flush of a tag that is not uncommitted");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_alloc, i_free, i_dec_adv, i_mfe_adv, i_resol_adv, i_commit_valid, i_flush_valid}
  ))
  else $error("pip_hif_ctrl: control input unknown");
`endif

endmodule : pip_hif_ctrl
