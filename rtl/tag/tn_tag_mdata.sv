// Row traffic of an install: victim reads, fill writes and the eviction.
module tn_tag_mdata
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // STAGES, M2 to M5
    input line_ref_t               victim_rd0_i,  // M2, dirty victim row 0
    input line_ref_t               victim_rd1_i,  // M3, dirty victim row 1
    input logic                    fill_m3_i,
    input logic        [FbIdW-1:0] slot_m3_i,
    input line_ref_t               fill_m4_i,
    input logic        [FbIdW-1:0] slot_m4_i,
    input line_ref_t               fill_m5_i,
    input logic                    dirty_m4_i,
    input logic                    evict_i,       // clean victims leave in M3, dirty ones in M5
    input logic                    dirty_i,
    input line_addr_t              vline_i,
    input way_t                    vway_i,
    input line_state_t             vstate_i,
    input thread_mask_t            vmarks_i,
    input logic        [FbIdW-1:0] slot_i,

    // FILL BUFFER AND DATA ARRAY
    output fb_rd_req_t             inst_rd_o,
    input  logic       [BeatW-1:0] inst_rd_data_i,
    output prd_req_t               prd_req_o,
    input  prd_rsp_t               prd_rsp_i,
    output dwr_req_t               dwr_req_o,

    // EVICTION
    output evict_t evict_o,
    output logic   ue_o
);

  `include "tn_assert.svh"

  /* verilator lint_off UNUSEDSIGNAL */  // correctable flags of a victim row are not needed
  prd_rsp_t             vrow0_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [BeatW-1:0] fill_q;

  // VICTIM ROW READS
  always_comb begin
    prd_req_o = '0;
    if (victim_rd0_i.valid) begin
      prd_req_o.valid = 1'b1;
      prd_req_o.bank  = set_bank(victim_rd0_i.set);
      prd_req_o.row   = row_addr(victim_rd0_i.set, victim_rd0_i.way, 1'b0);
    end else if (victim_rd1_i.valid) begin
      prd_req_o.valid = 1'b1;
      prd_req_o.bank  = set_bank(victim_rd1_i.set);
      prd_req_o.row   = row_addr(victim_rd1_i.set, victim_rd1_i.way, 1'b1);
    end
  end

  // FILL BUFFER READS, ONE BEAT A CYCLE
  always_comb begin
    inst_rd_o = '0;
    if (fill_m3_i) begin
      inst_rd_o.valid = 1'b1;
      inst_rd_o.slot  = slot_m3_i;
      inst_rd_o.half  = 1'b0;
    end else if (fill_m4_i.valid) begin
      inst_rd_o.valid = 1'b1;
      inst_rd_o.slot  = slot_m4_i;
      inst_rd_o.half  = 1'b1;
    end
  end

  // ROW WRITES
  // The victim row is read two cycles ahead of its overwrite, so the read never
  // meets the write of the same row.
  always_comb begin
    dwr_req_o = '0;
    if (fill_m4_i.valid) begin
      dwr_req_o.valid = 1'b1;
      dwr_req_o.bank  = set_bank(fill_m4_i.set);
      dwr_req_o.row   = row_addr(fill_m4_i.set, fill_m4_i.way, 1'b0);
      dwr_req_o.data  = fill_q;
      dwr_req_o.words = '1;
    end else if (fill_m5_i.valid) begin
      dwr_req_o.valid = 1'b1;
      dwr_req_o.bank  = set_bank(fill_m5_i.set);
      dwr_req_o.row   = row_addr(fill_m5_i.set, fill_m5_i.way, 1'b1);
      dwr_req_o.data  = fill_q;
      dwr_req_o.words = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vrow0_q <= '0;
      fill_q  <= '0;
    end else begin
      if (dirty_m4_i) begin
        vrow0_q <= prd_rsp_i;
      end
      if (inst_rd_o.valid) begin
        fill_q <= inst_rd_data_i;
      end
    end
  end

  // EVICTION, the second row of a dirty victim comes straight from the data array
  assign ue_o = dirty_i && (|vrow0_q.ue || |prd_rsp_i.ue);

  always_comb begin
    evict_o              = '0;
    evict_o.valid        = evict_i;
    evict_o.line         = vline_i;
    evict_o.set          = line_set(vline_i);
    evict_o.way          = vway_i;
    evict_o.state        = vstate_i;
    evict_o.state.poison = vstate_i.poison || ue_o;
    evict_o.slot         = slot_i;
    evict_o.marks        = vmarks_i;
    evict_o.data         = dirty_i ? {prd_rsp_i.data, vrow0_q.data} : '0;
  end

  // ASSERTIONS
  `TN_ASSERT_NEVER(TwoVictimReads, victim_rd0_i.valid && victim_rd1_i.valid)
  `TN_ASSERT_NEVER(TwoFillReads, fill_m3_i && fill_m4_i.valid)
  `TN_ASSERT_NEVER(TwoRowWrites, fill_m4_i.valid && fill_m5_i.valid)
  `TN_ASSERT_NEVER(DirtyEvictOffStage, dirty_i && !fill_m5_i.valid)
  `TN_ASSERT_NEVER(DirtyWithoutEvict, dirty_i && !evict_i)
  `TN_ASSERT_KNOWN(EvictValidKnown, evict_o.valid)

endmodule
