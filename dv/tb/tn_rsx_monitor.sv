module tn_rsx_monitor
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic      [NumThreads-1:0]      txn_cmd_valid_i,
  input logic      [NumThreads-1:0]      txn_cmd_ready_i,
  input txn_cmd_t  [NumThreads-1:0]      txn_cmd_i,
  input logic      [NumThreads-1:0]      txn_rsp_valid_i,
  input txn_rsp_t  [NumThreads-1:0]      txn_rsp_i,
  input logic                            req_valid_i,
  input fab_req_t                        req_i,
  input logic                            req_credit_i,
  input logic                            srsp_valid_i,
  input fab_srsp_t                       srsp_i,
  input logic                            snp_valid_i,
  input fab_snp_t                        snp_i,
  input logic                            rsp_valid_i,
  input fab_rsp_t                        rsp_i,
  input logic                            rdat_valid_i,
  input fab_rdat_t                       rdat_i,
  input logic                            psel_i,
  input logic                            penable_i,
  input logic                            pwrite_i,
  input logic      [ApbAddrW-1:0]        paddr_i,
  input logic      [ApbDataW-1:0]        pwdata_i,
  input logic      [ApbDataW-1:0]        prdata_i,
  input logic                            pready_i
);

  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] RegTxnStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegTxnStatus1 = 12'h040;

  // Marks are checked in the cycle after their message is on the port
  logic      snp_valid_q;
  fab_snp_t  snp_q;
  logic      rdat_valid_q;
  fab_rdat_t rdat_q;

  initial tn_ref_model::rsx_reset();

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      tn_ref_model::rsx_reset();
      snp_valid_q <= 1'b0;
      rdat_valid_q <= 1'b0;
    end else begin
      bit apb_done;
      apb_done = psel_i && penable_i && pready_i;

      // COMMANDS AND CTRL
      // A TBEGIN taken in the cycle of the CTRL write reads the old RS_EXT.
      for (int t = 0; t < NumThreads; t++)
        if (txn_cmd_valid_i[t] && txn_cmd_ready_i[t]) tn_ref_model::rsx_command_taken(thread_t'(t), txn_cmd_i[t].cmd);
      if (apb_done && pwrite_i && paddr_i == RegCtrl) tn_ref_model::rsx_ctrl_written(pwdata_i[1]);
      if (apb_done && pwrite_i && paddr_i == RegErrLog && pwdata_i[0]) tn_ref_model::rsx_log_cleared();

      // TRANSACTION RESPONSES
      for (int t = 0; t < NumThreads; t++)
        if (txn_rsp_valid_i[t]) tn_ref_model::rsx_response(thread_t'(t), txn_rsp_i[t]);
      tn_ref_model::rsx_clear_acked();

      // L2 LINK
      if (rsp_valid_i) tn_ref_model::rsx_rsp_taken(rsp_i);
      if (srsp_valid_i) tn_ref_model::rsx_srsp_sent(srsp_i);
      if (req_valid_i) tn_ref_model::rsx_req_sent(req_i);
      if (snp_valid_q) tn_ref_model::rsx_snoop_seen(snp_q);
      if (rdat_valid_q) tn_ref_model::rsx_rdat_seen(rdat_q);
      if (req_credit_i) tn_ref_model::rsx_req_credit();
      snp_valid_q <= snp_valid_i;
      snp_q <= snp_i;
      rdat_valid_q <= rdat_valid_i;
      rdat_q <= rdat_i;

      tn_ref_model::rsx_tick();

      // RS_STATE READS
      if (apb_done && !pwrite_i && paddr_i == RegTxnStatus) tn_ref_model::rsx_status_read(0, prdata_i);
      if (apb_done && !pwrite_i && paddr_i == RegTxnStatus1) tn_ref_model::rsx_status_read(1, prdata_i);
    end
  end

endmodule
