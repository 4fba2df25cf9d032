// Read-set overflow signatures, one per thread: four H3-hashed banks of flops each.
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
    input  sig_req_t     s_req_i,  // S0
    output thread_mask_t s_hit_o,  // S1

    // M PIPE
    input  sig_req_t     m_req_i,  // M0
    output thread_mask_t m_hit_o,  // M1

    // UPDATE
    input thread_mask_t insert_i,
    input line_addr_t   insert_line_i,
    input thread_mask_t clear_i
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
  // Both signatures use the same matrices, so one hash of each line serves both.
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
  logic     [NumThreads-1:0][SigBanks-1:0][BankBits-1:0] bits_q;
  sig_idx_t                                              insert_idx;

  assign insert_idx = sig_hash(insert_line_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        if (clear_i[thread]) begin
          bits_q[thread] <= '0;
        end else if (insert_i[thread]) begin
          for (int unsigned bank = 0; bank < SigBanks; bank++) begin
            bits_q[thread][bank][insert_idx[bank]] <= 1'b1;
          end
        end
      end
    end
  end

  // SECOND STAGE: BIT LOOKUP
  // An insert in the lookup cycle is forwarded bank by bank, so a line evicted
  // in that cycle already hits.
  logic [NumThreads-1:0][SigBanks-1:0] s_bank_hit;
  logic [NumThreads-1:0][SigBanks-1:0] m_bank_hit;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned bank = 0; bank < SigBanks; bank++) begin
        s_bank_hit[thread][bank] = bits_q[thread][bank][s_idx_q[bank]]
                                 | (insert_i[thread] & (insert_idx[bank] == s_idx_q[bank]));
        m_bank_hit[thread][bank] = bits_q[thread][bank][m_idx_q[bank]]
                                 | (insert_i[thread] & (insert_idx[bank] == m_idx_q[bank]));
      end
      s_hit_o[thread] = &s_bank_hit[thread];
      m_hit_o[thread] = &m_bank_hit[thread];
    end
  end

  // ASSERTIONS
  `TN_ASSERT_KNOWN(SReqValidKnown, s_req_i.valid)
  `TN_ASSERT_KNOWN(MReqValidKnown, m_req_i.valid)
  `TN_ASSERT_KNOWN(UpdateKnown, {insert_i, clear_i})
  `TN_ASSERT(SReqLineKnown, s_req_i.valid |-> !$isunknown(s_req_i.line))
  `TN_ASSERT(MReqLineKnown, m_req_i.valid |-> !$isunknown(m_req_i.line))
  `TN_ASSERT(InsertLineKnown, insert_i != '0 |-> !$isunknown(insert_line_i))
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread_checks
    `TN_ASSERT(ClearEmpties, clear_i[thread] |=> bits_q[thread] == '0)
    `TN_ASSERT(OtherKept, clear_i[thread] && !clear_i[1-thread] && !insert_i[1-thread]
                          |=> bits_q[1-thread] == $past(bits_q[1-thread]))
    for (genvar bank = 0; bank < SigBanks; bank++) begin : gen_bank_checks
      `TN_ASSERT(InsertSetsBit, insert_i[thread] && !clear_i[thread]
                                |=> bits_q[thread][bank][$past(insert_idx[bank])])
    end
  end

  `TN_COVER(CoverInsertBypassS, insert_i != '0 && (insert_idx == s_idx_q))
  `TN_COVER(CoverInsertBoth, insert_i == '1)
  `TN_COVER(CoverClearBesideInsert, clear_i[0] && insert_i[1])

endmodule
