// Data banks with SECDED per word.
module tn_data
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LOAD PIPES
    input  lp_rd_req_t [NumLdPorts-1:0]            lp_rd_req_i,
    output logic       [NumLdPorts-1:0]            lp_bank_busy_o,
    output lp_rd_rsp_t [NumLdPorts-1:0]            lp_rd_rsp_o,
    output logic       [NumLdPorts-1:0][WordW-1:0] lp_cor_data_o,

    // S AND M PIPES (index 0 is S, 1 is M)
    input  prd_req_t [1:0] prd_req_i,
    output prd_rsp_t [1:0] prd_rsp_o,
    input  dwr_req_t [1:0] dwr_req_i,

    // CONFIGURATION AND STATUS
    input  cfg_t    cfg_i,
    output ev_vec_t ev_o
);

  `include "tn_assert.svh"

  localparam int unsigned NumPipes = 2;
  localparam int unsigned PipeS = 0;
  localparam int unsigned PipeM = 1;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowAddrW-1:0] row_t;
  typedef logic [RowW-1:0] row_data_t;
  typedef logic [CodeW-1:0] code_t;
  typedef logic [NumBanks-1:0] bank_vec_t;
  typedef logic [NumBanks*RowWords-1:0] word_vec_t;

  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.pf_nextline, cfg_i.pf_stride, cfg_i.pf_degree, cfg_i.pf_distance,
                        cfg_i.pf_thr_low, cfg_i.pf_thr_high, cfg_i.scrub_en, cfg_i.inj_tag, cfg_i.rs_ext};

  // PIPE READ STAGES
  prd_req_t  [NumPipes-1:0] prd_read_q;  // bank read in this cycle
  logic      [NumPipes-1:0] prd_out_valid_q;  // row out in this cycle
  bank_vec_t [NumPipes-1:0] prd_out_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prd_read_q      <= '0;
      prd_out_valid_q <= '0;
      prd_out_sel_q   <= '0;
    end else begin
      prd_read_q <= prd_req_i;
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        prd_out_valid_q[pipe] <= prd_read_q[pipe].valid;
        prd_out_sel_q[pipe]   <= bank_vec_t'(1) << prd_read_q[pipe].bank;
      end
    end
  end

  // LOAD BANK CONFLICTS
  logic [NumLdPorts-1:0] pipe_on_bank;
  logic                  port0_other_row;
  logic [NumLdPorts-1:0] lp_read;

  always_comb begin
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      pipe_on_bank[port] = 1'b0;
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (prd_read_q[pipe].valid && prd_read_q[pipe].bank == lp_rd_req_i[port].bank) begin
          pipe_on_bank[port] = 1'b1;
        end
      end
    end
  end

  assign port0_other_row = lp_rd_req_i[0].valid
                        && lp_rd_req_i[0].bank == lp_rd_req_i[1].bank
                        && lp_rd_req_i[0].row != lp_rd_req_i[1].row;

  assign lp_bank_busy_o[0] = lp_rd_req_i[0].valid && pipe_on_bank[0];
  assign lp_bank_busy_o[1] = lp_rd_req_i[1].valid && (pipe_on_bank[1] || port0_other_row);

  for (genvar port = 0; port < NumLdPorts; port++) begin : gen_lp_read
    assign lp_read[port] = lp_rd_req_i[port].valid && !lp_bank_busy_o[port];
  end

  // ENCODE
  // One-shot injection: arms when the field changes to a nonzero value, and is spent on the
  // next M pipe write that includes word 0.
  logic  [1:0] inj_last_q;
  logic        inj_armed_q;
  logic        inj_armed_d;
  logic        inj_now;
  code_t       inj_flip;

  assign inj_now = inj_armed_q && dwr_req_i[PipeM].valid && dwr_req_i[PipeM].words[0];

  always_comb begin
    inj_armed_d = inj_armed_q;
    if (cfg_i.inj_data != inj_last_q) begin
      inj_armed_d = (cfg_i.inj_data != '0);
    end else if (inj_now) begin
      inj_armed_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_last_q  <= '0;
      inj_armed_q <= 1'b0;
    end else begin
      inj_last_q  <= cfg_i.inj_data;
      inj_armed_q <= inj_armed_d;
    end
  end

  // Bit 0 for a single-bit error, bits 0 and 1 for a double (field values 2 and 3)
  always_comb begin
    inj_flip    = '0;
    inj_flip[0] = inj_now;
    inj_flip[1] = inj_now && inj_last_q[1];
  end

  row_data_t [NumPipes-1:0] wr_row_data;
  row_data_t [NumPipes-1:0] wr_row_mask;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : gen_wr_pipe
    for (genvar word = 0; word < RowWords; word++) begin : gen_wr_word
      code_t code;

      tn_ecc_enc u_enc (
          .data_i(dwr_req_i[pipe].data[word*WordW+:WordW]),
          .code_o(code)
      );

      if (pipe == PipeM && word == 0) begin : gen_inject
        assign wr_row_data[pipe][word*CodeW+:CodeW] = code ^ inj_flip;
      end else begin : gen_plain
        assign wr_row_data[pipe][word*CodeW+:CodeW] = code;
      end
      assign wr_row_mask[pipe][word*CodeW+:CodeW] = {CodeW{dwr_req_i[pipe].words[word]}};
    end
  end

  // BANKS
  row_data_t [NumBanks-1:0] rd_data;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic      s_read;
    logic      m_read;
    logic      lp0_read;
    logic      lp1_read;
    logic      rd_en;
    row_t      rd_addr;
    logic      s_write;
    logic      m_write;
    logic      wr_en;
    row_t      wr_addr;
    row_data_t wr_data;
    row_data_t wr_mask;

    assign s_read   = prd_read_q[PipeS].valid && prd_read_q[PipeS].bank == bank_t'(bank);
    assign m_read   = prd_read_q[PipeM].valid && prd_read_q[PipeM].bank == bank_t'(bank);
    assign lp0_read = lp_read[0] && lp_rd_req_i[0].bank == bank_t'(bank);
    assign lp1_read = lp_read[1] && lp_rd_req_i[1].bank == bank_t'(bank);
    assign rd_en    = s_read || m_read || lp0_read || lp1_read;

    always_comb begin
      if (s_read) begin
        rd_addr = prd_read_q[PipeS].row;
      end else if (m_read) begin
        rd_addr = prd_read_q[PipeM].row;
      end else if (lp0_read) begin
        rd_addr = lp_rd_req_i[0].row;
      end else begin
        rd_addr = lp_rd_req_i[1].row;
      end
    end

    assign s_write = dwr_req_i[PipeS].valid && dwr_req_i[PipeS].bank == bank_t'(bank);
    assign m_write = dwr_req_i[PipeM].valid && dwr_req_i[PipeM].bank == bank_t'(bank);
    assign wr_en   = s_write || m_write;
    assign wr_addr = s_write ? dwr_req_i[PipeS].row : dwr_req_i[PipeM].row;
    assign wr_data = s_write ? wr_row_data[PipeS] : wr_row_data[PipeM];
    assign wr_mask = s_write ? wr_row_mask[PipeS] : wr_row_mask[PipeM];

    tn_ram_1r1w #(
        .Depth(BankRows),
        .Width(RowW)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data[bank]),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .wr_mask_i(wr_mask)
    );

    `TN_ASSERT_NEVER(OneLoadRowPerBank,
                     lp0_read && lp1_read && lp_rd_req_i[0].row != lp_rd_req_i[1].row)
    `TN_ASSERT_NEVER(LoadOnPipeBank, (lp0_read || lp1_read) && (s_read || m_read))
    `TN_COVER(ReadAndWriteSameRow, rd_en && wr_en && rd_addr == wr_addr)
  end

  // LOAD READ OUT
  logic      [NumLdPorts-1:0]            lp_out_valid_q;
  word_vec_t [NumLdPorts-1:0]            lp_out_sel_q;  // bank and word
  logic      [NumLdPorts-1:0][WordW-1:0] lp_cor_q;
  logic      [NumLdPorts-1:0]            lp_ce;
  logic      [NumLdPorts-1:0]            lp_ue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_out_valid_q <= '0;
      lp_out_sel_q   <= '0;
    end else begin
      lp_out_valid_q <= lp_read;
      for (int unsigned port = 0; port < NumLdPorts; port++) begin
        if (lp_read[port]) begin
          lp_out_sel_q[port] <= word_vec_t'(1) << {lp_rd_req_i[port].bank, lp_rd_req_i[port].word};
        end
      end
    end
  end

  for (genvar port = 0; port < NumLdPorts; port++) begin : gen_lp_out
    code_t             code;
    logic  [WordW-1:0] corrected;
    logic              ce;
    logic              ue;

    // The selects are kept one-hot so the word mux is a single AND-OR level.
    always_comb begin
      code = '0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned word = 0; word < RowWords; word++) begin
          if (lp_out_sel_q[port][bank*RowWords+word]) begin
            code = code | rd_data[bank][word*CodeW+:CodeW];
          end
        end
      end
    end

    tn_ecc_dec u_dec (
        .code_i(code),
        .data_o(corrected),
        .ce_o  (ce),
        .ue_o  (ue)
    );

    assign lp_ce[port]            = lp_out_valid_q[port] && ce;
    assign lp_ue[port]            = lp_out_valid_q[port] && ue;
    assign lp_rd_rsp_o[port].data = code[WordW-1:0];
    assign lp_rd_rsp_o[port].ce   = lp_ce[port];
    assign lp_rd_rsp_o[port].ue   = lp_ue[port];

    // The correction sits beside the check in C2 and only feeds this register, so the raw
    // hit path through the load unit is not lengthened.
    always_ff @(posedge clk_i) begin
      if (lp_out_valid_q[port]) begin
        lp_cor_q[port] <= corrected;
      end
    end

    assign lp_cor_data_o[port] = lp_cor_q[port];
  end

  // PIPE READ OUT
  logic [NumPipes-1:0] prd_ce;
  logic [NumPipes-1:0] prd_ue;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : gen_prd_out
    row_data_t row;

    always_comb begin
      row = '0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (prd_out_sel_q[pipe][bank]) begin
          row = row | rd_data[bank];
        end
      end
    end

    for (genvar word = 0; word < RowWords; word++) begin : gen_word
      logic ce;
      logic ue;

      tn_ecc_dec u_dec (
          .code_i(row[word*CodeW+:CodeW]),
          .data_o(prd_rsp_o[pipe].data[word*WordW+:WordW]),
          .ce_o  (ce),
          .ue_o  (ue)
      );

      assign prd_rsp_o[pipe].ce[word] = prd_out_valid_q[pipe] && ce;
      assign prd_rsp_o[pipe].ue[word] = prd_out_valid_q[pipe] && ue;
    end

    assign prd_ce[pipe] = |prd_rsp_o[pipe].ce;
    assign prd_ue[pipe] = |prd_rsp_o[pipe].ue;
  end

  // EVENTS
  ev_vec_t ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q                <= '0;
      ev_q[EV_ECC_CORR]   <= EvCntW'($countones({lp_ce, prd_ce}));
      ev_q[EV_ECC_UNCORR] <= EvCntW'($countones({lp_ue, prd_ue}));
    end
  end

  assign ev_o = ev_q;

  // ASSERTIONS
  `TN_ASSERT_INIT(BankSelectWidth, NumBanks == (1 << BankW))
  `TN_ASSERT_INIT(RowSelectWidth, BankRows == (1 << RowAddrW))
  `TN_ASSERT_NEVER(
      PipeReadsSameBank,
      prd_req_i[PipeS].valid && prd_req_i[PipeM].valid && prd_req_i[PipeS].bank == prd_req_i[PipeM].bank)
  `TN_ASSERT_NEVER(
      PipeWritesSameBank,
      dwr_req_i[PipeS].valid && dwr_req_i[PipeM].valid && dwr_req_i[PipeS].bank == dwr_req_i[PipeM].bank)
  `TN_ASSERT_KNOWN(PipeReadValidKnown, {prd_req_i[PipeS].valid, prd_req_i[PipeM].valid})
  `TN_ASSERT_KNOWN(PipeWriteValidKnown, {dwr_req_i[PipeS].valid, dwr_req_i[PipeM].valid})
  `TN_ASSERT_KNOWN(LoadReadValidKnown, {lp_rd_req_i[0].valid, lp_rd_req_i[1].valid})
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : gen_pipe_assert
    `TN_ASSERT(ReadAddrKnown, prd_req_i[pipe].valid |-> !$isunknown(prd_req_i[pipe]))
    `TN_ASSERT(WriteKnown, dwr_req_i[pipe].valid |-> !$isunknown(dwr_req_i[pipe]))
    `TN_ASSERT(WriteHasWords, dwr_req_i[pipe].valid |-> dwr_req_i[pipe].words != '0)
  end
  for (genvar port = 0; port < NumLdPorts; port++) begin : gen_port_assert
    `TN_ASSERT(ReadAddrKnown, lp_rd_req_i[port].valid |-> !$isunknown(lp_rd_req_i[port]))
  end
  `TN_ASSERT_NEVER(CheckFlagsExclusive, |(lp_ce & lp_ue))
  `TN_COVER(InjectionSpent, inj_now)
  `TN_COVER(PortsShareRow, lp_read[0] && lp_read[1] && lp_rd_req_i[0].bank == lp_rd_req_i[1].bank)
  `TN_ASSERT(ErrorReadsWithinReaders,
             ev_o[EV_ECC_CORR] + ev_o[EV_ECC_UNCORR] <= EvCntW'(NumLdPorts + NumPipes))
  `TN_COVER(CorrectedReadsTogether, ev_o[EV_ECC_CORR] > EvCntW'(1))

endmodule
