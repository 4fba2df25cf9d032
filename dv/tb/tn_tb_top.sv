module tn_tb_top;
  import tn_pkg::*;
  import tn_tb_pkg::*;

  // ===========================================================================
  // CLOCK AND RESET
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // DUT SIGNALS
  // ===========================================================================
  logic      [NumLdPorts-1:0]            ld_req_valid;
  logic      [NumLdPorts-1:0]            ld_req_ready;
  ld_req_t   [NumLdPorts-1:0]            ld_req;
  logic      [NumLdPorts-1:0]            ld_rsp_valid;
  ld_rsp_t   [NumLdPorts-1:0]            ld_rsp;
  logic      [NumLdPorts-1:0]            ld_cor_valid;
  ld_cor_t   [NumLdPorts-1:0]            ld_cor;
  logic                                  st_req_valid;
  logic                                  st_req_ready;
  st_req_t                               st_req;
  logic                                  st_idle;
  logic      [NumRetire-1:0]             ret_valid;
  logic      [NumRetire-1:0][LqIdW-1:0]  ret_lq_id;
  logic                                  sq_valid;
  logic      [LqDepth-1:0]               sq_mask;
  logic                                  ntc_valid;
  logic      [LqDepth-1:0]               ntc_mask;
  logic                                  txn_cmd_valid;
  logic                                  txn_cmd_ready;
  txn_cmd_t                              txn_cmd;
  logic                                  txn_rsp_valid;
  txn_rsp_t                              txn_rsp;
  logic                                  txn_abort_ack;
  logic                                  st_idle_t1;
  logic                                  txn_cmd_valid_t1;
  logic                                  txn_cmd_ready_t1;
  txn_cmd_t                              txn_cmd_t1;
  logic                                  txn_rsp_valid_t1;
  txn_rsp_t                              txn_rsp_t1;
  logic                                  txn_abort_ack_t1;
  logic                                  req_valid;
  fab_req_t                              req;
  logic                                  req_credit;
  logic                                  wdat_valid;
  fab_wdat_t                             wdat;
  logic                                  wdat_credit;
  logic                                  srsp_valid;
  fab_srsp_t                             srsp;
  logic                                  srsp_credit;
  logic                                  snp_valid;
  fab_snp_t                              snp;
  logic                                  snp_credit;
  logic                                  rsp_valid;
  fab_rsp_t                              rsp;
  logic                                  rsp_credit;
  logic                                  rdat_valid;
  fab_rdat_t                             rdat;
  logic                                  rdat_credit;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic      [ApbAddrW-1:0]              paddr;
  logic      [ApbDataW-1:0]              pwdata;
  logic      [ApbDataW-1:0]              prdata;
  logic                                  pready;
  logic                                  pslverr;
  logic                                  irq;

  // ===========================================================================
  // DUT
  // ===========================================================================
  tn_l1d u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ld_req_valid_i (ld_req_valid),
    .ld_req_ready_o (ld_req_ready),
    .ld_req_i       (ld_req),
    .ld_rsp_valid_o (ld_rsp_valid),
    .ld_rsp_o       (ld_rsp),
    .ld_cor_valid_o (ld_cor_valid),
    .ld_cor_o       (ld_cor),
    .st_req_valid_i (st_req_valid),
    .st_req_ready_o (st_req_ready),
    .st_req_i       (st_req),
    .st_idle_o      ({st_idle_t1, st_idle}),
    .ret_valid_i    (ret_valid),
    .ret_lq_id_i    (ret_lq_id),
    .sq_valid_i     (sq_valid),
    .sq_mask_i      (sq_mask),
    .ntc_valid_o    (ntc_valid),
    .ntc_mask_o     (ntc_mask),
    .txn_cmd_valid_i({txn_cmd_valid_t1, txn_cmd_valid}),
    .txn_cmd_ready_o({txn_cmd_ready_t1, txn_cmd_ready}),
    .txn_cmd_i      ({txn_cmd_t1, txn_cmd}),
    .txn_rsp_valid_o({txn_rsp_valid_t1, txn_rsp_valid}),
    .txn_rsp_o      ({txn_rsp_t1, txn_rsp}),
    .txn_abort_ack_i({txn_abort_ack_t1, txn_abort_ack}),
    .req_valid_o    (req_valid),
    .req_o          (req),
    .req_credit_i   (req_credit),
    .wdat_valid_o   (wdat_valid),
    .wdat_o         (wdat),
    .wdat_credit_i  (wdat_credit),
    .srsp_valid_o   (srsp_valid),
    .srsp_o         (srsp),
    .srsp_credit_i  (srsp_credit),
    .snp_valid_i    (snp_valid),
    .snp_i          (snp),
    .snp_credit_o   (snp_credit),
    .rsp_valid_i    (rsp_valid),
    .rsp_i          (rsp),
    .rsp_credit_o   (rsp_credit),
    .rdat_valid_i   (rdat_valid),
    .rdat_i         (rdat),
    .rdat_credit_o  (rdat_credit),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .irq_o          (irq)
  );

  // ===========================================================================
  // BUS-FUNCTIONAL MODELS
  // ===========================================================================
  tn_core_bfm u_core (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ld_req_valid_o (ld_req_valid),
    .ld_req_ready_i (ld_req_ready),
    .ld_req_o       (ld_req),
    .ld_rsp_valid_i (ld_rsp_valid),
    .ld_rsp_i       (ld_rsp),
    .ld_cor_valid_i (ld_cor_valid),
    .ld_cor_i       (ld_cor),
    .st_req_valid_o (st_req_valid),
    .st_req_ready_i (st_req_ready),
    .st_req_o       (st_req),
    .st_idle_i      (st_idle),
    .ret_valid_o    (ret_valid),
    .ret_lq_id_o    (ret_lq_id),
    .sq_valid_o     (sq_valid),
    .sq_mask_o      (sq_mask),
    .ntc_valid_i    (ntc_valid),
    .ntc_mask_i     (ntc_mask),
    .txn_cmd_valid_o(txn_cmd_valid),
    .txn_cmd_ready_i(txn_cmd_ready),
    .txn_cmd_o      (txn_cmd),
    .txn_rsp_valid_i(txn_rsp_valid),
    .txn_rsp_i      (txn_rsp),
    .txn_abort_ack_o(txn_abort_ack)
  );

  // Thread 1's transaction port. Its loads and stores go through u_core.
  tn_core_bfm #(.Thread(1)) u_core1 (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ld_req_valid_o (),
    .ld_req_ready_i (ld_req_ready),
    .ld_req_o       (),
    .ld_rsp_valid_i (ld_rsp_valid),
    .ld_rsp_i       (ld_rsp),
    .ld_cor_valid_i (ld_cor_valid),
    .ld_cor_i       (ld_cor),
    .st_req_valid_o (),
    .st_req_ready_i (st_req_ready),
    .st_req_o       (),
    .st_idle_i      (st_idle_t1),
    .ret_valid_o    (),
    .ret_lq_id_o    (),
    .sq_valid_o     (),
    .sq_mask_o      (),
    .ntc_valid_i    (ntc_valid),
    .ntc_mask_i     (ntc_mask),
    .txn_cmd_valid_o(txn_cmd_valid_t1),
    .txn_cmd_ready_i(txn_cmd_ready_t1),
    .txn_cmd_o      (txn_cmd_t1),
    .txn_rsp_valid_i(txn_rsp_valid_t1),
    .txn_rsp_i      (txn_rsp_t1),
    .txn_abort_ack_o(txn_abort_ack_t1)
  );

  tn_l2_bfm u_l2 (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_valid_i  (req_valid),
    .req_i        (req),
    .req_credit_o (req_credit),
    .wdat_valid_i (wdat_valid),
    .wdat_i       (wdat),
    .wdat_credit_o(wdat_credit),
    .srsp_valid_i (srsp_valid),
    .srsp_i       (srsp),
    .srsp_credit_o(srsp_credit),
    .snp_valid_o  (snp_valid),
    .snp_o        (snp),
    .snp_credit_i (snp_credit),
    .rsp_valid_o  (rsp_valid),
    .rsp_o        (rsp),
    .rsp_credit_i (rsp_credit),
    .rdat_valid_o (rdat_valid),
    .rdat_o       (rdat),
    .rdat_credit_i(rdat_credit)
  );

  tn_peer_agent #(.Agent(1)) u_peer1 (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  tn_peer_agent #(.Agent(2)) u_peer2 (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  tn_peer_agent #(.Agent(3)) u_peer3 (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  tn_apb_bfm u_apb (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  // ===========================================================================
  // COVER POINTS
  // ===========================================================================
  tn_tb_cover u_cover (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ld_rsp_valid_i (ld_rsp_valid),
    .ld_rsp_i       (ld_rsp),
    .ld_cor_valid_i (ld_cor_valid),
    .txn_rsp_valid_i(txn_rsp_valid),
    .txn_rsp_i      (txn_rsp),
    .req_valid_i    (req_valid),
    .req_i          (req),
    .srsp_valid_i   (srsp_valid),
    .srsp_i         (srsp),
    .snp_valid_i    (snp_valid),
    .snp_i          (snp),
    .rsp_valid_i    (rsp_valid),
    .rsp_i          (rsp),
    .err_i          (u_dut.err)
  );

  tn_rsx_monitor u_rsx_monitor (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .txn_cmd_valid_i({txn_cmd_valid_t1, txn_cmd_valid}),
    .txn_cmd_ready_i({txn_cmd_ready_t1, txn_cmd_ready}),
    .txn_cmd_i      ({txn_cmd_t1, txn_cmd}),
    .txn_rsp_valid_i({txn_rsp_valid_t1, txn_rsp_valid}),
    .txn_rsp_i      ({txn_rsp_t1, txn_rsp}),
    .req_valid_i    (req_valid),
    .req_i          (req),
    .req_credit_i   (req_credit),
    .srsp_valid_i   (srsp_valid),
    .srsp_i         (srsp),
    .snp_valid_i    (snp_valid),
    .snp_i          (snp),
    .rsp_valid_i    (rsp_valid),
    .rsp_i          (rsp),
    .rdat_valid_i   (rdat_valid),
    .rdat_i         (rdat),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .prdata_i       (prdata),
    .pready_i       (pready)
  );

  tn_tb_txn_tests u_txn_tests (
    .clk_i(clk)
  );

  tn_tb_err_tests u_err_tests (
    .clk_i(clk)
  );

  tn_tb_tests u_tests (
    .clk_i (clk),
    .rst_no(rst_n)
  );

  tn_tb_store_tests u_store_tests (
    .clk_i(clk)
  );

  tn_tb_susp_tests u_susp_tests (
    .clk_i(clk)
  );

  tn_tb_install_tests u_install_tests (
    .clk_i(clk)
  );

  tn_tb_repair_tests u_repair_tests (
    .clk_i(clk)
  );

  tn_tb_smt_tests u_smt_tests (
    .clk_i(clk)
  );

  tn_tb_cover_tests u_cover_tests (
    .clk_i(clk)
  );

  tn_tb_mutant_tests u_mutant_tests (
    .clk_i(clk)
  );

  tn_tb_rsx_tests u_rsx_tests (
    .clk_i(clk)
  );

  tn_tb_ltt_tests u_ltt_tests (
    .clk_i(clk)
  );

  tn_tb_miss_tests u_miss_tests (
    .clk_i(clk)
  );

  tn_tb_rate_tests u_rate_tests (
    .clk_i(clk)
  );

  tn_tb_uncached_tests u_uncached_tests (
    .clk_i(clk)
  );

  tn_tb_wake_tests u_wake_tests (
    .clk_i(clk)
  );

  tn_tb_woken_tests u_woken_tests (
    .clk_i(clk)
  );

  tn_tb_errcount_tests u_errcount_tests (
    .clk_i(clk)
  );

  tn_tb_mshrpf_tests u_mshrpf_tests (
    .clk_i(clk)
  );

  tn_tb_judge_tests u_judge_tests (
    .clk_i(clk)
  );

  tn_tb_notice_tests u_notice_tests (
    .clk_i(clk)
  );

  tn_tb_cycle_tests u_cycle_tests (
    .clk_i(clk)
  );

  tn_tb_waiting_tests u_waiting_tests (
    .clk_i(clk)
  );

  tn_tb_race_tests u_race_tests (
    .clk_i(clk)
  );

  // ===========================================================================
  // CYCLE COUNT, WATCHDOG AND PORT CHECKS
  // ===========================================================================
  longint unsigned max_cycles = 200000;
  int unsigned     since_release;

  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) u_tests.finish_test($sformatf("watchdog: no end after %0d cycles", cycle));
  end

  // While in reset and for two cycles after, every ready, valid and credit of
  // the L1 is low.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_release <= 0;
    else if (since_release < 1000) since_release <= since_release + 1;
  end

  always @(posedge clk) begin
    if (cycle < 2) begin
      // No reset edge has been seen yet at time zero
    end else if (!rst_n || since_release < 2) begin
      if (ld_req_ready !== '0 || ld_rsp_valid !== '0 || ld_cor_valid !== '0 || st_req_ready !== 1'b0 ||
          ntc_valid !== 1'b0 || txn_cmd_ready !== 1'b0 || txn_rsp_valid !== 1'b0 || req_valid !== 1'b0 ||
          wdat_valid !== 1'b0 || srsp_valid !== 1'b0 || snp_credit !== 1'b0 || rsp_credit !== 1'b0 ||
          rdat_credit !== 1'b0)
        fail("an output of the L1 is not low in reset or in the two cycles after it");
    end else begin
      if ($isunknown({ld_req_ready, ld_rsp_valid, ld_cor_valid, st_req_ready, st_idle, ntc_valid, txn_cmd_ready,
                      txn_rsp_valid, req_valid, wdat_valid, srsp_valid, snp_credit, rsp_credit, rdat_credit}))
        fail("a control output of the L1 is unknown");
    end
    if (rst_n && $isunknown({ld_req_valid, ld_req, st_req_valid, st_req, ret_valid, ret_lq_id, sq_valid, sq_mask,
                             txn_cmd_valid, txn_cmd, txn_abort_ack, req_credit, wdat_credit, srsp_credit, snp_valid,
                             snp, rsp_valid, rsp, rdat_valid, rdat, psel, penable, pwrite, paddr, pwdata}))
      fail($sformatf("the testbench drives an unknown input: %b%b%b%b%b%b%b%b%b%b%b%b%b%b%b%b%b%b%b%b%b%b%b%b%b",
                     $isunknown(ld_req_valid), $isunknown(ld_req), $isunknown(st_req_valid), $isunknown(st_req),
                     $isunknown(ret_valid), $isunknown(ret_lq_id), $isunknown(sq_valid), $isunknown(sq_mask),
                     $isunknown(txn_cmd_valid), $isunknown(txn_cmd), $isunknown(txn_abort_ack),
                     $isunknown(req_credit), $isunknown(wdat_credit), $isunknown(srsp_credit),
                     $isunknown(snp_valid), $isunknown(snp), $isunknown(rsp_valid), $isunknown(rsp),
                     $isunknown(rdat_valid), $isunknown(rdat), $isunknown(psel), $isunknown(penable),
                     $isunknown(pwrite), $isunknown(paddr), $isunknown(pwdata)));
    if (cycle >= 2 && (!rst_n || since_release < 2) &&
        (txn_cmd_ready_t1 !== 1'b0 || txn_rsp_valid_t1 !== 1'b0))
      fail("a thread 1 output of the L1 is not low in reset or in the two cycles after it");
    if (rst_n && since_release >= 2 && $isunknown({st_idle_t1, txn_cmd_ready_t1, txn_rsp_valid_t1}))
      fail("a thread 1 control output of the L1 is unknown");
    if (rst_n && $isunknown({txn_cmd_valid_t1, txn_cmd_t1, txn_abort_ack_t1}))
      fail("the testbench drives an unknown thread 1 transaction input");
  end

endmodule
