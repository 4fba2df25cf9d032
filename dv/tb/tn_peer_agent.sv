module tn_peer_agent
  import tn_pkg::*;
  import tn_tb_pkg::*;
#(
  parameter int unsigned Agent = 1
) (
  input logic clk_i,
  input logic rst_ni
);

  // KNOBS
  bit          enable = 0;
  int unsigned op_pct = 5;  // chance of a new operation in a cycle
  int unsigned write_pct = 50;
  int unsigned txn_pct = 20;  // operations that start a transaction of several lines
  int unsigned evict_share = 0;  // share of operations that are L2 evictions
  line_addr_t  lines[$];  // lines this peer may touch
  int unsigned max_ops = 0;  // 0 is no limit
  int unsigned marked_share = 0;  // share of operations on lines that carry marks of the L1

  int unsigned issued;
  int unsigned writes;
  int unsigned reads;
  int unsigned evictions;
  int unsigned open_tags[$];
  line_addr_t  txn_lines[$];

  function automatic line_addr_t pick_line();
    line_addr_t marked[$];
    if (marked_share != 0 && rnd(100) < marked_share) begin
      foreach (tn_tb_top.u_l2.marks[line]) marked.push_back(line);
      if (marked.size() != 0) return marked[rnd(marked.size())];
    end
    return lines[rnd(lines.size())];
  endfunction

  function automatic void one_op(line_addr_t line, bit write);
    logic [63:0] mask;
    line_data_t data;
    data = rand_line();
    mask = chance(50) ? '1 : rand64();
    if (mask == 0) mask = 64'h1;
    if (evict_share != 0 && rnd(100) < evict_share) begin
      open_tags.push_back(tn_tb_top.u_l2.submit(OP_EVICT, Agent, line, '0, '0));
      evictions++;
    end else if (write) begin
      open_tags.push_back(tn_tb_top.u_l2.submit(OP_PEER_WRITE, Agent, line, mask, data));
      writes++;
    end else begin
      open_tags.push_back(tn_tb_top.u_l2.submit(OP_PEER_READ, Agent, line, '0, '0));
      reads++;
    end
    issued++;
  endfunction

  // A transaction of a peer: reads of its read set, then its writes, each
  // serialized by the L2 in turn.
  function automatic void start_txn();
    int unsigned n;
    txn_lines.delete();
    n = rnd_range(2, 4);
    for (int k = 0; k < n; k++) txn_lines.push_back(pick_line());
    foreach (txn_lines[k]) one_op(txn_lines[k], 0);
    foreach (txn_lines[k]) if (chance(write_pct)) one_op(txn_lines[k], 1);
  endfunction

  always @(posedge clk_i) begin
    for (int k = open_tags.size() - 1; k >= 0; k--)
      if (tn_tb_top.u_l2.op_done(open_tags[k])) open_tags.delete(k);
    if (enable && lines.size() != 0 && open_tags.size() < 4 && (max_ops == 0 || issued < max_ops) &&
        chance(op_pct)) begin
      if (chance(txn_pct)) start_txn();
      else one_op(pick_line(), chance(write_pct));
    end
  end

endmodule
