// Load tracking table against a copy with row M23 planted, under the table's contract.
module tn_m23_miter
  import tn_pkg::*;
  import tn_lsu_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      ready_en_i,
    input ltt_wr_t    [NumLdPorts-1:0]               wr_i,
    input slot_ev_t   [NumLdPorts-1:0]               slot_hold_i,
    input logic       [NumLdPorts-1:0]               take_i,
    input logic       [NumLdPorts-1:0][  LqIdW-1:0]  take_lq_id_i,
    input logic       [NumLdPorts-1:0][        1:0]  rerun_i,
    input logic       [NumLdPorts-1:0][LqDepth-1:0]  pipe_ntc_i,
    input logic       [ NumRetire-1:0]               ret_valid_i,
    input logic       [ NumRetire-1:0][  LqIdW-1:0]  ret_lq_id_i,
    input logic                                      sq_valid_i,
    input logic       [   LqDepth-1:0]               sq_mask_i,
    input mshr_done_t                                mshr_done_i,
    input slot_ev_t                                  slot_ready_i,
    input slot_ev_t                                  slot_acked_i,
    input inst_done_t                                inst_done_i,
    input loss_t                                     s_loss_i,
    input loss_t                                     m_loss_i,
    input loss_t                                     m_loss_next_i,
    input loss_t                                     p_loss_i,
    input loss_t      [SibWinDepth-1:0]              sib_win_i,
    input drain_wr_t                                 txn_write_i,
    input line_ref_t                                 snp_line_i,
    input thread_mask_t                              txn_active_i,
    input thread_mask_t                              txn_commit_i,
    input thread_mask_t                              txn_abort_i
);

  typedef struct packed {
    ltt_replay_t [NumLdPorts-1:0]           replay;
    logic [NumLdPorts-1:0]                  replay_stale;
    logic [NumLdPorts-1:0]                  wr_first;
    line_thr_t [NumRetire-1:0]              ret_rset;
    logic [NumRetire-1:0]                   noticed_retire;
    thread_t [NumRetire-1:0]                ret_thread;
    slot_ev_t                               slot_done;
    logic [FbDepth-1:0]                     slot_nonspec;
    logic                                   snp_held;
    logic                                   ntc_valid;
    logic [LqDepth-1:0]                     ntc_mask;
    logic [NumRetire+NumLdPorts-1:0]        bad;
    err_rep_t                               err;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  tn_lsu_ltt u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_en_i      (ready_en_i),
      .wr_i            (wr_i),
      .replay_o        (gold.replay),
      .replay_stale_o  (gold.replay_stale),
      .wr_first_o      (gold.wr_first),
      .slot_hold_i     (slot_hold_i),
      .take_i          (take_i),
      .take_lq_id_i    (take_lq_id_i),
      .rerun_i         (rerun_i),
      .pipe_ntc_i      (pipe_ntc_i),
      .ret_valid_i     (ret_valid_i),
      .ret_lq_id_i     (ret_lq_id_i),
      .sq_valid_i      (sq_valid_i),
      .sq_mask_i       (sq_mask_i),
      .ret_rset_o      (gold.ret_rset),
      .noticed_retire_o(gold.noticed_retire),
      .ret_thread_o    (gold.ret_thread),
      .mshr_done_i     (mshr_done_i),
      .slot_ready_i    (slot_ready_i),
      .slot_done_o     (gold.slot_done),
      .slot_acked_i    (slot_acked_i),
      .slot_nonspec_o  (gold.slot_nonspec),
      .inst_done_i     (inst_done_i),
      .s_loss_i        (s_loss_i),
      .m_loss_i        (m_loss_i),
      .m_loss_next_i   (m_loss_next_i),
      .p_loss_i        (p_loss_i),
      .sib_win_i       (sib_win_i),
      .txn_write_i     (txn_write_i),
      .snp_line_i      (snp_line_i),
      .snp_held_o      (gold.snp_held),
      .ntc_valid_o     (gold.ntc_valid),
      .ntc_mask_o      (gold.ntc_mask),
      .txn_active_i    (txn_active_i),
      .txn_commit_i    (txn_commit_i),
      .txn_abort_i     (txn_abort_i),
      .bad_o           (gold.bad),
      .err_o           (gold.err)
  );

  tn_lsu_ltt_mutant u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_en_i      (ready_en_i),
      .wr_i            (wr_i),
      .replay_o        (gate.replay),
      .replay_stale_o  (gate.replay_stale),
      .wr_first_o      (gate.wr_first),
      .slot_hold_i     (slot_hold_i),
      .take_i          (take_i),
      .take_lq_id_i    (take_lq_id_i),
      .rerun_i         (rerun_i),
      .pipe_ntc_i      (pipe_ntc_i),
      .ret_valid_i     (ret_valid_i),
      .ret_lq_id_i     (ret_lq_id_i),
      .sq_valid_i      (sq_valid_i),
      .sq_mask_i       (sq_mask_i),
      .ret_rset_o      (gate.ret_rset),
      .noticed_retire_o(gate.noticed_retire),
      .ret_thread_o    (gate.ret_thread),
      .mshr_done_i     (mshr_done_i),
      .slot_ready_i    (slot_ready_i),
      .slot_done_o     (gate.slot_done),
      .slot_acked_i    (slot_acked_i),
      .slot_nonspec_o  (gate.slot_nonspec),
      .inst_done_i     (inst_done_i),
      .s_loss_i        (s_loss_i),
      .m_loss_i        (m_loss_i),
      .m_loss_next_i   (m_loss_next_i),
      .p_loss_i        (p_loss_i),
      .sib_win_i       (sib_win_i),
      .txn_write_i     (txn_write_i),
      .snp_line_i      (snp_line_i),
      .snp_held_o      (gate.snp_held),
      .ntc_valid_o     (gate.ntc_valid),
      .ntc_mask_o      (gate.ntc_mask),
      .txn_active_i    (txn_active_i),
      .txn_commit_i    (txn_commit_i),
      .txn_abort_i     (txn_abort_i),
      .bad_o           (gate.bad),
      .err_o           (gate.err)
  );

  // The contract is assumed by the checker bound into the gold copy
  always @(*) begin
    if (rst_ni) begin
      same_outputs : assert (gold == gate);
    end
  end

endmodule
