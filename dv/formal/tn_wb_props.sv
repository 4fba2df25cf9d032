// Writeback buffer send properties, bound into every tn_wb.
`include "tn_assert.svh"

module tn_wb_props
  import tn_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input evict_t               evict_i,
    input clean_t               clean_i,
    input logic                 wb_free_o,
    input logic                 ntc_free_o,
    input logic                 req_valid_o,
    input fab_req_t             req_o,
    input logic                 req_ready_i,
    input logic                 wdat_valid_o,
    input fab_wdat_t            wdat_o,
    input logic                 wdat_ready_i,
    input logic [WbDepth-1:0]   wb_valid_q
);

  // ENTRY OF EACH MESSAGE
  logic               req_fire;
  logic               wdat_fire;
  logic [WbIdW-1:0]   req_entry;
  logic [WbIdW-1:0]   wdat_entry;
  logic               req_named;
  logic               wdat_named;

  assign req_fire   = req_valid_o && req_ready_i;
  assign wdat_fire  = wdat_valid_o && wdat_ready_i;
  assign req_entry  = WbIdW'(req_o.id - FabIdW'(WbIdBase));
  assign wdat_entry = WbIdW'(wdat_o.id - SnpIdW'(WbIdBase));
  assign req_named  = (32'(req_o.id) >= WbIdBase) && (32'(req_o.id) < WbIdBase + WbDepth);
  assign wdat_named = !wdat_o.snoop && (32'(wdat_o.id) >= WbIdBase)
                   && (32'(wdat_o.id) < WbIdBase + WbDepth);

  // MESSAGES SENT BY EACH ENTRY
  // Counts start at allocation and are kept after the entry frees, for the check below.
  logic [WbDepth-1:0]      valid_prev_q;
  logic [WbDepth-1:0][1:0] reqs_q;
  logic [WbDepth-1:0][1:0] beats_q;
  logic [WbDepth-1:0]      alloc;

  always_comb begin
    for (int i = 0; i < WbDepth; i++) begin
      alloc[i] = wb_valid_q[i] && !valid_prev_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_prev_q <= '0;
      reqs_q       <= '0;
      beats_q      <= '0;
    end else begin
      valid_prev_q <= wb_valid_q;
      for (int i = 0; i < WbDepth; i++) begin
        if (req_fire && req_entry == WbIdW'(i) && reqs_q[i] != 2'd3) begin
          reqs_q[i] <= (alloc[i] ? 2'd0 : reqs_q[i]) + 2'd1;
        end else if (alloc[i]) begin
          reqs_q[i] <= 2'd0;
        end
        if (wdat_fire && wdat_entry == WbIdW'(i) && beats_q[i] != 2'd3) begin
          beats_q[i] <= (alloc[i] ? 2'd0 : beats_q[i]) + 2'd1;
        end else if (alloc[i]) begin
          beats_q[i] <= 2'd0;
        end
      end
    end
  end

  // CHECKS
  logic [WbDepth-1:0] freed_short;
  logic [WbDepth-1:0] req_again;
  logic [WbDepth-1:0] beat_wrong;

  always_comb begin
    for (int i = 0; i < WbDepth; i++) begin
      freed_short[i] = valid_prev_q[i] && !wb_valid_q[i] && (reqs_q[i] != 2'd1 || beats_q[i] != 2'd2);
      req_again[i]   = req_fire && req_entry == WbIdW'(i)
                    && (!wb_valid_q[i] || (!alloc[i] && reqs_q[i] != 2'd0));
      beat_wrong[i]  = wdat_fire && wdat_entry == WbIdW'(i)
                    && (!wb_valid_q[i] || alloc[i] || reqs_q[i] != 2'd1
                        || beats_q[i] >= 2'd2 || wdat_o.beat != beats_q[i][0]);
    end
  end

  // SIMULATION
  `TN_ASSERT_NEVER(ReqNamesEntry, req_fire && !req_named)
  `TN_ASSERT_NEVER(WdatNamesEntry, wdat_fire && !wdat_named)
  `TN_ASSERT_NEVER(FreedBeforeSent, freed_short != '0)
  `TN_ASSERT_NEVER(ReqDuplicated, req_again != '0)
  `TN_ASSERT_NEVER(BeatOutOfOrder, beat_wrong != '0)

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;
  logic alloc_req;
  logic notice_req;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  // tn_tag holds one allocation token, so evict_i and clean_i never come together
  always @(*) assume (!(evict_i.valid && clean_i.valid));

  // tn_tag allocates only after it has seen wb_free_o or ntc_free_o at M2 or S2
  assign alloc_req  = (evict_i.valid && evict_i.state.mesi == MESI_M) || clean_i.valid;
  assign notice_req = evict_i.valid && evict_i.state.mesi inside {MESI_S, MESI_E} && !evict_i.state.r;

  always @(*) begin
    if (rst_ni) begin
      assume (!(alloc_req && !wb_free_o));
      assume (!(notice_req && !ntc_free_o));
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      req_names_entry : assert (!(req_fire && !req_named));
      wdat_names_entry : assert (!(wdat_fire && !wdat_named));
      freed_before_sent : assert (freed_short == '0);
      req_duplicated : assert (req_again == '0);
      beat_out_of_order : assert (beat_wrong == '0);
    end
  end

  always @(*) begin
    if (rst_ni) begin
      freed_reached : cover (valid_prev_q[1] && !wb_valid_q[1]);
      full_reached : cover (&wb_valid_q);
    end
  end
`endif

endmodule

bind tn_wb tn_wb_props u_props (.*);
