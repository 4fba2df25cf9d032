// Gate-level reset check: every control output of tn_l1d is known once reset is released.
module tn_gate_reset_tb;
  import tn_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 64;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT SIGNALS
  logic      [NumLdPorts-1:0]           ld_req_valid;
  logic      [NumLdPorts-1:0]           ld_req_ready;
  ld_req_t   [NumLdPorts-1:0]           ld_req;
  logic      [NumLdPorts-1:0]           ld_rsp_valid;
  logic      [NumLdPorts-1:0]           ld_cor_valid;
  logic                                 st_req_valid;
  logic                                 st_req_ready;
  st_req_t                              st_req;
  logic      [NumThreads-1:0]           st_idle;
  logic      [ NumRetire-1:0]           ret_valid;
  logic      [ NumRetire-1:0][LqIdW-1:0] ret_lq_id;
  logic                                 sq_valid;
  logic      [   LqDepth-1:0]           sq_mask;
  logic                                 ntc_valid;
  logic      [NumThreads-1:0]           txn_cmd_valid;
  logic      [NumThreads-1:0]           txn_cmd_ready;
  txn_cmd_t  [NumThreads-1:0]           txn_cmd;
  logic      [NumThreads-1:0]           txn_rsp_valid;
  logic      [NumThreads-1:0]           txn_abort_ack;
  logic                                 req_valid;
  logic                                 req_credit;
  logic                                 wdat_valid;
  logic                                 wdat_credit;
  logic                                 srsp_valid;
  logic                                 srsp_credit;
  logic                                 snp_valid;
  fab_snp_t                             snp;
  logic                                 snp_credit;
  logic                                 rsp_valid;
  fab_rsp_t                             rsp;
  logic                                 rsp_credit;
  logic                                 rdat_valid;
  fab_rdat_t                            rdat;
  logic                                 rdat_credit;
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic      [  ApbAddrW-1:0]           paddr;
  logic      [  ApbDataW-1:0]           pwdata;
  logic                                 pready;
  logic                                 irq;

  // Data outputs, left unread because the check covers control outputs only
  /* verilator lint_off UNUSEDSIGNAL */
  ld_rsp_t   [NumLdPorts-1:0]           ld_rsp;
  ld_cor_t   [NumLdPorts-1:0]           ld_cor;
  logic      [   LqDepth-1:0]           ntc_mask;
  txn_rsp_t  [NumThreads-1:0]           txn_rsp;
  fab_req_t                             req;
  fab_wdat_t                            wdat;
  fab_srsp_t                            srsp;
  logic      [  ApbDataW-1:0]           prdata;
  logic                                 pslverr;
  /* verilator lint_on UNUSEDSIGNAL */

  // IDLE INPUTS
  // Every input is known and idle; the state of the netlist starts unknown.
  assign ld_req_valid  = '0;
  assign ld_req        = '0;
  assign st_req_valid  = 1'b0;
  assign st_req        = '0;
  assign ret_valid     = '0;
  assign ret_lq_id     = '0;
  assign sq_valid      = 1'b0;
  assign sq_mask       = '0;
  assign txn_cmd_valid = '0;
  assign txn_cmd       = '0;
  assign txn_abort_ack = '0;
  assign req_credit    = 1'b0;
  assign wdat_credit   = 1'b0;
  assign srsp_credit   = 1'b0;
  assign snp_valid     = 1'b0;
  assign snp           = '0;
  assign rsp_valid     = 1'b0;
  assign rsp           = '0;
  assign rdat_valid    = 1'b0;
  assign rdat          = '0;
  assign psel          = 1'b0;
  assign penable       = 1'b0;
  assign pwrite        = 1'b0;
  assign paddr         = '0;
  assign pwdata        = '0;

  // DUT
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
    .st_idle_o      (st_idle),
    .ret_valid_i    (ret_valid),
    .ret_lq_id_i    (ret_lq_id),
    .sq_valid_i     (sq_valid),
    .sq_mask_i      (sq_mask),
    .ntc_valid_o    (ntc_valid),
    .ntc_mask_o     (ntc_mask),
    .txn_cmd_valid_i(txn_cmd_valid),
    .txn_cmd_ready_o(txn_cmd_ready),
    .txn_cmd_i      (txn_cmd),
    .txn_rsp_valid_o(txn_rsp_valid),
    .txn_rsp_o      (txn_rsp),
    .txn_abort_ack_i(txn_abort_ack),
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

  // SEQUENCE
  int unsigned checked;
  int unsigned unknown;

  initial begin
    checked = 0;
    unknown = 0;
    rst_n   = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    repeat (CheckCycles) begin
      @(negedge clk);
      checked++;
      if (names_unknown() != "") begin
        unknown++;
        $error("cycle %0d after reset: unknown control outputs:%s", checked, names_unknown());
      end
    end

    if (checked != CheckCycles) $error("checked %0d cycles of %0d", checked, CheckCycles);
    if (unknown == 0 && checked == CheckCycles) begin
      $display("every control output known for %0d cycles after reset", checked);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Every valid, ready, credit and interrupt output, and the store idle flags, each checked
  // whole, so that a port that grows is still checked in full
  function automatic string names_unknown();
    string names = "";
    if ($isunknown(ld_req_ready)) names = {names, " ld_req_ready"};
    if ($isunknown(ld_rsp_valid)) names = {names, " ld_rsp_valid"};
    if ($isunknown(ld_cor_valid)) names = {names, " ld_cor_valid"};
    if ($isunknown(st_req_ready)) names = {names, " st_req_ready"};
    if ($isunknown(st_idle)) names = {names, " st_idle"};
    if ($isunknown(ntc_valid)) names = {names, " ntc_valid"};
    if ($isunknown(txn_cmd_ready)) names = {names, " txn_cmd_ready"};
    if ($isunknown(txn_rsp_valid)) names = {names, " txn_rsp_valid"};
    if ($isunknown(req_valid)) names = {names, " req_valid"};
    if ($isunknown(wdat_valid)) names = {names, " wdat_valid"};
    if ($isunknown(srsp_valid)) names = {names, " srsp_valid"};
    if ($isunknown(snp_credit)) names = {names, " snp_credit"};
    if ($isunknown(rsp_credit)) names = {names, " rsp_credit"};
    if ($isunknown(rdat_credit)) names = {names, " rdat_credit"};
    if ($isunknown(pready)) names = {names, " pready"};
    if ($isunknown(irq)) names = {names, " irq"};
    return names;
  endfunction

endmodule
