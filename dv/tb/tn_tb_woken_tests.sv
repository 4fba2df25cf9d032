`include "tn_tb_test.svh"

module tn_tb_woken_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define T tn_tb_top.u_tests

  localparam logic [PaW-1:0] QueueBase = UncachedBase + 48'h30_0000;
  localparam logic [PaW-1:0] TargetAddr = UncachedBase + 48'h31_00e8;
  localparam int unsigned QueuedStores = 6;

  `TN_TEST("woken_unc_load_own_store", test_load_own_store(0))
  `TN_TEST("woken_unc_load_own_store_susp", test_load_own_store(1))

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  longint unsigned load_taken_at;
  longint unsigned write_sent_at;

  always @(posedge clk_i) begin
    if (tn_tb_top.ld_req_valid[0] && tn_tb_top.ld_req_ready[0] && tn_tb_top.ld_req[0].uncached &&
        tn_tb_top.ld_req[0].addr == TargetAddr && load_taken_at == 0)
      load_taken_at = cycle;
    if (tn_tb_top.req_valid && tn_tb_top.req.op == REQ_WRITE_UNCACHED &&
        {tn_tb_top.req.addr[PaW-1:3], 3'b000} == TargetAddr && write_sent_at == 0)
      write_sent_at = cycle;
  end

  // ===========================================================================
  // UNCACHED LOAD BEHIND ITS OWN STORE
  // ===========================================================================
  // Uncached stores to other lines are queued first, so the store to the target word is still
  // buffered when the uncached load of that word is taken. The load waits after its MISS and its
  // ReadUncached goes after the store's WriteUncached, so it must return the stored data. With
  // `susp` both accesses are suspended accesses of an active transaction.
  task automatic test_load_own_store(bit susp);
    txn_rsp_t rsp;
    logic [63:0] data;
    int tag;

    load_taken_at = 0;
    write_sent_at = 0;
    if (susp) begin
      `CORE.txn_command(TCMD_BEGIN, rsp);
      check(rsp.kind == TRSP_BEGIN, $sformatf("TBEGIN answered %s", rsp.kind.name()));
      `CORE.txn_command(TCMD_SUSPEND, rsp);
      check(rsp.kind == TRSP_SUSPEND, $sformatf("TSUSPEND answered %s", rsp.kind.name()));
    end

    for (int k = 0; k < QueuedStores; k++)
      `CORE.store(QueueBase + 64 * k, rand64(), 8'hff, 0, 1, susp);
    data = `T.fresh_data(TargetAddr, 8'hff);
    `CORE.store(TargetAddr, data, 8'hff, 0, 1, susp);
    while (`CORE.stores_queued(0) != 0) @(posedge clk_i);

    tag = `CORE.load(0, TargetAddr, SIZE_8, 0, 1, 0, '0, -1, susp, 0);
    for (int c = 0; c < 3000 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
    if (!`CORE.result_ready(tag)) fail("the uncached load got no final response in 3000 cycles");
    else begin
      check(load_taken_at != 0 && (write_sent_at == 0 || load_taken_at < write_sent_at),
            $sformatf("the load was taken in cycle %0d, not before the WriteUncached of cycle %0d", load_taken_at,
                      write_sent_at));
      check(`CORE.result_kind[tag] == LD_HIT, $sformatf("the uncached load answered %s",
                                                       `CORE.result_kind[tag].name()));
      check(`CORE.result_data[tag] == data, $sformatf("the uncached load returned %h, the older store wrote %h",
                                                     `CORE.result_data[tag], data));
    end

    if (susp) begin
      `CORE.txn_command(TCMD_RESUME, rsp);
      check(rsp.kind == TRSP_RESUME, $sformatf("TRESUME answered %s", rsp.kind.name()));
      `CORE.txn_command(TCMD_END, rsp);
    end
    `T.wait_quiet();
  endtask

endmodule
