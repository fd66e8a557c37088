// pip_hif_m06_miter: equivalence proof of mutant M06 (doc/test-plan.rst, "Mutants"): pip_hif
// and its copy with the fault (the entry wrap bits reset to ones, module pip_hif_mutant, made
// by dv/mutants/run.py) run side by side on the same inputs, resets included, from the same
// initial state (every flop zero). Asserted in every cycle, as one expression: every output of
// the two equal, every register of the two equal except the wrap bit of an entry whose valid
// bit is clear, and the valid bits equal. This is 1-inductive (every read of a wrap bit is
// qualified by its entry's valid bit, and an allocation writes both), so the k-induction of
// dv/mutants/proofs/M06.sby.in ends: the proof holds for every cycle, not only a bound.
module pip_hif_m06_miter
  import pip_cfg_pkg::*;
  import pip_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_disp_valid,
    input pip_disp_t  i_disp,
    input logic       i_commit_valid,
    input logic       i_flush_valid,
    input pip_tag_t   i_flush_tag,
    input logic       i_quiesce_req,
    input logic       i_decd_valid,
    input pip_tag_t   i_decd_tag,
    input pip_dec_t   i_decd,
    input logic       i_mfe_ready,
    input logic       i_mres_valid,
    input pip_resol_t i_mres,
    input logic       i_iss_ready,
    input logic       i_vrf_init_done,
    input logic       i_sb_empty,
    input logic       i_lsu_idle
);
  localparam int unsigned N = IB_DEPTH;

  // Outputs of the unmutated copy (connected by name) and of the mutant (m_ prefix)
  logic       o_disp_ready;
  pip_tag_t   o_disp_tag;
  logic       o_resol_valid;
  pip_resol_t o_resol;
  logic       o_quiesce_ack;
  logic       o_mem_idle;
  logic       o_ib_empty;
  logic       o_dec_valid;
  pip_tag_t   o_dec_tag;
  pip_disp_t  o_dec_disp;
  logic       o_mfe_valid;
  pip_tag_t   o_mfe_tag;
  pip_ibent_t o_mfe_ent;
  logic       o_commit_valid;
  pip_tag_t   o_commit_tag;
  logic       o_kill_valid;
  pip_tag_t   o_kill_tag;
  logic       o_iss_valid;
  pip_tag_t   o_iss_tag;
  pip_ibent_t o_iss_ent;
  pip_vl_t    o_iss_vl;
  logic       o_iss_partial;
  logic       o_ib_wait;
  logic       m_disp_ready;
  pip_tag_t   m_disp_tag;
  logic       m_resol_valid;
  pip_resol_t m_resol;
  logic       m_quiesce_ack;
  logic       m_mem_idle;
  logic       m_ib_empty;
  logic       m_dec_valid;
  pip_tag_t   m_dec_tag;
  pip_disp_t  m_dec_disp;
  logic       m_mfe_valid;
  pip_tag_t   m_mfe_tag;
  pip_ibent_t m_mfe_ent;
  logic       m_commit_valid;
  pip_tag_t   m_commit_tag;
  logic       m_kill_valid;
  pip_tag_t   m_kill_tag;
  logic       m_iss_valid;
  pip_tag_t   m_iss_tag;
  pip_ibent_t m_iss_ent;
  pip_vl_t    m_iss_vl;
  logic       m_iss_partial;
  logic       m_ib_wait;

  pip_hif u_gold (.*);

  pip_hif_mutant u_gate (
      .*,
      .o_disp_ready(m_disp_ready),
      .o_disp_tag(m_disp_tag),
      .o_resol_valid(m_resol_valid),
      .o_resol(m_resol),
      .o_quiesce_ack(m_quiesce_ack),
      .o_mem_idle(m_mem_idle),
      .o_ib_empty(m_ib_empty),
      .o_dec_valid(m_dec_valid),
      .o_dec_tag(m_dec_tag),
      .o_dec_disp(m_dec_disp),
      .o_mfe_valid(m_mfe_valid),
      .o_mfe_tag(m_mfe_tag),
      .o_mfe_ent(m_mfe_ent),
      .o_commit_valid(m_commit_valid),
      .o_commit_tag(m_commit_tag),
      .o_kill_valid(m_kill_valid),
      .o_kill_tag(m_kill_tag),
      .o_iss_valid(m_iss_valid),
      .o_iss_tag(m_iss_tag),
      .o_iss_ent(m_iss_ent),
      .o_iss_vl(m_iss_vl),
      .o_iss_partial(m_iss_partial),
      .o_ib_wait(m_ib_wait)
  );

  logic out_eq;
  logic reg_eq;
  logic ent_eq;
  assign out_eq = (o_disp_ready == m_disp_ready) &&
      (o_disp_tag == m_disp_tag) &&
      (o_resol_valid == m_resol_valid) &&
      (o_resol == m_resol) &&
      (o_quiesce_ack == m_quiesce_ack) &&
      (o_mem_idle == m_mem_idle) &&
      (o_ib_empty == m_ib_empty) &&
      (o_dec_valid == m_dec_valid) &&
      (o_dec_tag == m_dec_tag) &&
      (o_dec_disp == m_dec_disp) &&
      (o_mfe_valid == m_mfe_valid) &&
      (o_mfe_tag == m_mfe_tag) &&
      (o_mfe_ent == m_mfe_ent) &&
      (o_commit_valid == m_commit_valid) &&
      (o_commit_tag == m_commit_tag) &&
      (o_kill_valid == m_kill_valid) &&
      (o_kill_tag == m_kill_tag) &&
      (o_iss_valid == m_iss_valid) &&
      (o_iss_tag == m_iss_tag) &&
      (o_iss_ent == m_iss_ent) &&
      (o_iss_vl == m_iss_vl) &&
      (o_iss_partial == m_iss_partial) &&
      (o_ib_wait == m_ib_wait);
  assign reg_eq = (u_gold.ent_valid_r == u_gate.ent_valid_r) &&
      (u_gold.ent_mem_r == u_gate.ent_mem_r) &&
      (u_gold.ent_decoded_r == u_gate.ent_decoded_r) &&
      (u_gold.ent_ill_r == u_gate.ent_ill_r) &&
      (u_gold.ent_at_lsu_r == u_gate.ent_at_lsu_r) &&
      (u_gold.ent_resolved_r == u_gate.ent_resolved_r) &&
      (u_gold.ent_disp_r == u_gate.ent_disp_r) &&
      (u_gold.ent_dec_r == u_gate.ent_dec_r) &&
      (u_gold.disp_ready_r == u_gate.disp_ready_r) &&
      (u_gold.dec_disp_r == u_gate.dec_disp_r) &&
      (u_gold.snd1_r == u_gate.snd1_r) &&
      (u_gold.snd2_r == u_gate.snd2_r) &&
      (u_gold.snd1_insn_r == u_gate.snd1_insn_r) &&
      (u_gold.snd2_insn_r == u_gate.snd2_insn_r) &&
      (u_gold.snd1_vstart_r == u_gate.snd1_vstart_r) &&
      (u_gold.snd2_vstart_r == u_gate.snd2_vstart_r) &&
      (u_gold.mfe_vld_r == u_gate.mfe_vld_r) &&
      (u_gold.mfe_tag_r == u_gate.mfe_tag_r) &&
      (u_gold.mfe_ent_r == u_gate.mfe_ent_r) &&
      (u_gold.resol_vld_r == u_gate.resol_vld_r) &&
      (u_gold.resol_r == u_gate.resol_r) &&
      (u_gold.iss_vld_r == u_gate.iss_vld_r) &&
      (u_gold.iss_tag_r == u_gate.iss_tag_r) &&
      (u_gold.iss_ent_r == u_gate.iss_ent_r) &&
      (u_gold.iss_vl_r == u_gate.iss_vl_r) &&
      (u_gold.iss_partial_r == u_gate.iss_partial_r) &&
      (u_gold.commit_vld_r == u_gate.commit_vld_r) &&
      (u_gold.commit_tag_r == u_gate.commit_tag_r) &&
      (u_gold.kill_vld_r == u_gate.kill_vld_r) &&
      (u_gold.kill_tag_r == u_gate.kill_tag_r) &&
      (u_gold.mem_idle_r == u_gate.mem_idle_r) &&
      (u_gold.quiesce_ack_r == u_gate.quiesce_ack_r) &&
      (u_gold.u_ctrl.free_r == u_gate.u_ctrl.free_r) &&
      (u_gold.u_ctrl.commit_r == u_gate.u_ctrl.commit_r) &&
      (u_gold.u_ctrl.resol_r == u_gate.u_ctrl.resol_r) &&
      (u_gold.u_ctrl.mfe_r == u_gate.u_ctrl.mfe_r) &&
      (u_gold.u_ctrl.dec_r == u_gate.u_ctrl.dec_r) &&
      (u_gold.u_ctrl.tail_r == u_gate.u_ctrl.tail_r);
  always_comb begin
    ent_eq = 1'b1;
    for (int unsigned e = 0; e < N; e++) begin
      ent_eq = ent_eq && (u_gold.ent_kind_r[e] == u_gate.ent_kind_r[e]) &&
          (u_gold.ent_cause_r[e] == u_gate.ent_cause_r[e]) &&
          (u_gold.ent_tval_r[e] == u_gate.ent_tval_r[e]) &&
          (u_gold.ent_elem_r[e] == u_gate.ent_elem_r[e]) &&
          (!u_gold.ent_valid_r[e] || (u_gold.ent_wrap_r[e] == u_gate.ent_wrap_r[e]));
    end
  end

  always_comb a_equiv : assert (out_eq && reg_eq && ent_eq);
endmodule : pip_hif_m06_miter
