package tn_inject_pkg;
  import tn_pkg::*;

  typedef enum int unsigned {
    RAM_TAG,
    RAM_DATA,
    RAM_OTHER
  } ram_kind_e;

  typedef logic [RowW-1:0] ram_row_t;

  typedef struct {
    ram_kind_e   kind;
    int unsigned index;  // tag copy or data bank
    int unsigned row;
    ram_row_t    mask;
  } flip_t;

  flip_t       requests[$];
  int unsigned injectors;  // instances that found their role
  int unsigned reads_flipped[ram_kind_e];

  // Last install beat written to each data row, for finding the way of a line
  longint unsigned data_written[int unsigned];

  function automatic void flip(ram_kind_e kind, int unsigned index, int unsigned row, ram_row_t mask);
    flip_t f;
    f.kind = kind;
    f.index = index;
    f.row = row;
    f.mask = mask;
    requests.push_back(f);
  endfunction

  // Tag entry of one way: bit 0 of the way's slice of the row
  function automatic void flip_tag(int unsigned copy, set_t set, way_t way);
    ram_row_t mask;
    mask = '0;
    mask[int'(way)*TagEntryW] = 1'b1;
    flip(RAM_TAG, copy, int'(set), mask);
  endfunction

  // bits flipped in one codeword: 1 gives a correctable error, 2 an uncorrectable one
  function automatic void flip_word(line_addr_t line, way_t way, int unsigned word, int unsigned bits);
    ram_row_t mask;
    set_t set;
    mask = '0;
    for (int b = 0; b < bits; b++) mask[(word % RowWords) * CodeW + b] = 1'b1;
    set = line_set(line);
    flip(RAM_DATA, int'(set_bank(set)), int'(row_addr(set, way, word / RowWords)), mask);
  endfunction

  // The way that last received an install write into the set, or -1
  function automatic int way_of(set_t set);
    longint unsigned newest;
    int way;
    newest = 0;
    way = -1;
    for (int w = 0; w < NumWays; w++)
      for (int half = 0; half < 2; half++) begin
        int unsigned key;
        key = int'(set_bank(set)) * BankRows + int'(row_addr(set, way_t'(w), 1'(half)));
        if (data_written.exists(key) && data_written[key] >= newest) begin
          newest = data_written[key];
          way = w;
        end
      end
    return way;
  endfunction

  function automatic bit idle();
    return requests.size() == 0;
  endfunction

endpackage

// Bound into every tn_ram_1r1w. A flipped row reads back with its bits inverted until
// the bits are written again. The read data is forced at the falling edge after the read,
// on top of the value that the RAM itself returned, and released just after the next
// rising edge that reads, once every flop has sampled it.
module tn_ram_inject
  import tn_pkg::*;
  import tn_inject_pkg::*;
#(
  parameter  int unsigned Depth = 128,
  parameter  int unsigned Width = 288,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input logic             clk_i,
  input logic             rd_en_i,
  input logic [AddrW-1:0] rd_addr_i,
  input logic [Width-1:0] rd_data_o,
  input logic             wr_en_i,
  input logic [AddrW-1:0] wr_addr_i,
  input logic [Width-1:0] wr_data_i,
  input logic [Width-1:0] wr_mask_i
);

  ram_kind_e        kind;
  int unsigned      index;
  logic [Width-1:0] flips     [int unsigned];
  logic [Width-1:0] read_flip;
  logic [Width-1:0] forced_value;
  bit               read_now;
  bit               forced;

  // The role follows from the instance path, so no test names it
  function automatic int path_index(string path, string key);
    int value;
    for (int i = 0; i + key.len() <= path.len(); i++)
      if (path.substr(i, i + key.len() - 1) == key) begin
        value = 0;
        for (int k = i + key.len(); k < path.len() && path[k] >= "0" && path[k] <= "9"; k++)
          value = value * 10 + int'(path[k] - "0");
        return value;
      end
    return -1;
  endfunction

  initial begin
    string path;
    path = $sformatf("%m");
    kind = RAM_OTHER;
    index = 0;
    if (path_index(path, "u_tag.") >= 0 && path_index(path, "g_copy[") >= 0) begin
      kind = RAM_TAG;
      index = path_index(path, "g_copy[");
    end else if (path_index(path, "u_data.") >= 0 && path_index(path, "gen_bank[") >= 0) begin
      kind = RAM_DATA;
      index = path_index(path, "gen_bank[");
    end
    if (kind != RAM_OTHER) injectors++;
    forced = 0;
    read_now = 0;
  end

  always @(posedge clk_i) begin
    logic [Width-1:0] mask;
    bit reading;
    int unsigned row;

    // Inputs of this edge, before the RAM's own update
    reading = rd_en_i === 1'b1;
    row = int'(rd_addr_i);
    read_flip = (reading && flips.exists(row)) ? flips[row] : '0;
    if (wr_en_i === 1'b1) begin
      if (flips.exists(int'(wr_addr_i))) flips[int'(wr_addr_i)] &= ~wr_mask_i;
      if (kind == RAM_DATA) data_written[index * BankRows + int'(wr_addr_i)] = tn_tb_pkg::cycle;
    end
    for (int i = requests.size() - 1; i >= 0; i--)
      if (requests[i].kind == kind && requests[i].index == index) begin
        mask = Width'(requests[i].mask);
        if (!flips.exists(requests[i].row)) flips[requests[i].row] = '0;
        flips[requests[i].row] ^= mask;
        requests.delete(i);
      end
    read_now = reading;
    if (reading && forced) begin
      #0;
      release tn_ram_1r1w.rd_data_o;
      forced = 0;
    end
  end

  always @(negedge clk_i) begin
    if (read_now && read_flip != 0) begin
      forced_value = rd_data_o ^ read_flip;
      force tn_ram_1r1w.rd_data_o = forced_value;
      forced = 1;
      reads_flipped[kind] = reads_flipped.exists(kind) ? reads_flipped[kind] + 1 : 1;
    end
    read_now = 0;
  end

endmodule

bind tn_ram_1r1w tn_ram_inject #(
  .Depth(Depth),
  .Width(Width)
) u_inject (
  .clk_i,
  .rd_en_i,
  .rd_addr_i,
  .rd_data_o,
  .wr_en_i,
  .wr_addr_i,
  .wr_data_i,
  .wr_mask_i
);
