// Read-set overflow signature: four H3-hashed banks of flops.
`include "tn_assert.svh"

module tn_conflict_sig
  import tn_pkg::*;
  import tn_sig_pkg::*;
(
    input logic clk_i,
    // The assertion macros read the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // S PIPE
    input  sig_req_t s_req_i,  // S0
    output logic     s_hit_o,  // S1

    // M PIPE
    input  sig_req_t m_req_i,  // M0
    output logic     m_hit_o,  // M1

    // UPDATE
    input logic       insert_i,
    input line_addr_t insert_line_i,
    input logic       clear_i
);

  localparam int unsigned BankBits = SigBits / SigBanks;

  typedef logic [SigBanks-1:0][SigIdxW-1:0] sig_idx_t;

  `TN_ASSERT_INIT(TableLineWidth, SigLineW == LineW)
  `TN_ASSERT_INIT(TableHashWidth, SigHashW == SigIdxW)
  `TN_ASSERT_INIT(TableHashCount, SigNumHash == SigBanks)
  `TN_ASSERT_INIT(BankSize, BankBits == (1 << SigIdxW))

  // H3 HASH
  function automatic sig_idx_t sig_hash(line_addr_t line);
    sig_idx_t idx;
    for (int unsigned bank = 0; bank < SigBanks; bank++) begin
      for (int unsigned bit_idx = 0; bit_idx < SigIdxW; bit_idx++) begin
        idx[bank][bit_idx] = ^(line & SigH3[bank][bit_idx]);
      end
    end
    return idx;
  endfunction

  // FIRST STAGE: REGISTERED HASHES
  sig_idx_t s_idx_q;
  sig_idx_t m_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_idx_q <= '0;
      m_idx_q <= '0;
    end else begin
      if (s_req_i.valid) begin
        s_idx_q <= sig_hash(s_req_i.line);
      end
      if (m_req_i.valid) begin
        m_idx_q <= sig_hash(m_req_i.line);
      end
    end
  end

  // BANKS
  logic     [SigBanks-1:0][BankBits-1:0] bits_q;
  sig_idx_t                              insert_idx;

  assign insert_idx = sig_hash(insert_line_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else if (clear_i) begin
      bits_q <= '0;
    end else if (insert_i) begin
      for (int unsigned bank = 0; bank < SigBanks; bank++) begin
        bits_q[bank][insert_idx[bank]] <= 1'b1;
      end
    end
  end

  // SECOND STAGE: BIT LOOKUP
  // An insert in the lookup cycle is forwarded bank by bank, so a line evicted
  // in that cycle already hits.
  logic [SigBanks-1:0] s_bank_hit;
  logic [SigBanks-1:0] m_bank_hit;

  always_comb begin
    for (int unsigned bank = 0; bank < SigBanks; bank++) begin
      s_bank_hit[bank] = bits_q[bank][s_idx_q[bank]]
                       | (insert_i & (insert_idx[bank] == s_idx_q[bank]));
      m_bank_hit[bank] = bits_q[bank][m_idx_q[bank]]
                       | (insert_i & (insert_idx[bank] == m_idx_q[bank]));
    end
  end

  assign s_hit_o = &s_bank_hit;
  assign m_hit_o = &m_bank_hit;

  // ASSERTIONS
  `TN_ASSERT_KNOWN(SReqValidKnown, s_req_i.valid)
  `TN_ASSERT_KNOWN(MReqValidKnown, m_req_i.valid)
  `TN_ASSERT_KNOWN(UpdateKnown, {insert_i, clear_i})
  `TN_ASSERT(SReqLineKnown, s_req_i.valid |-> !$isunknown(s_req_i.line))
  `TN_ASSERT(MReqLineKnown, m_req_i.valid |-> !$isunknown(m_req_i.line))
  `TN_ASSERT(InsertLineKnown, insert_i |-> !$isunknown(insert_line_i))
  `TN_ASSERT(ClearEmpties, clear_i |=> bits_q == '0)
  for (genvar bank = 0; bank < SigBanks; bank++) begin : gen_bank_checks
    `TN_ASSERT(InsertSetsBit, insert_i && !clear_i |=> bits_q[bank][$past(insert_idx[bank])])
  end

  `TN_COVER(CoverInsertBypassS, insert_i && (insert_idx == s_idx_q))

endmodule
