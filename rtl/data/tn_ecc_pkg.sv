// Hsiao (72,64) SECDED code of the data array.
package tn_ecc_pkg;

  import tn_pkg::WordW;
  import tn_pkg::EccW;

  typedef logic [EccW-1:0] syndrome_t;
  typedef syndrome_t [WordW-1:0] column_table_t;
  typedef logic [EccW-1:0][WordW-1:0] row_table_t;

  // Data bit i takes the i-th odd-weight column of weight three or more, in increasing
  // order: the 56 columns of weight three, then the first eight of weight five. Check
  // bit j has the column with only bit j set.
  function automatic column_table_t columns();
    column_table_t table_out;
    int unsigned   rank;
    table_out = '0;
    rank = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < (1 << EccW); value++) begin
        if ($countones(value[EccW-1:0]) == weight && rank < WordW) begin
          table_out[rank] = value[EccW-1:0];
          rank++;
        end
      end
    end
    return table_out;
  endfunction

  // Data bits that feed each check bit
  function automatic row_table_t rows();
    column_table_t column_table;
    row_table_t    table_out;
    column_table = columns();
    for (int unsigned check = 0; check < EccW; check++) begin
      for (int unsigned index = 0; index < WordW; index++) begin
        table_out[check][index] = column_table[index][check];
      end
    end
    return table_out;
  endfunction

  // Every column has odd weight of three or more, and no two are equal
  function automatic logic columns_valid();
    column_table_t column_table;
    logic          valid;
    column_table = columns();
    valid = 1'b1;
    for (int unsigned index = 0; index < WordW; index++) begin
      if ($countones(column_table[index]) < 3 || $countones(column_table[index]) % 2 == 0) begin
        valid = 1'b0;
      end
      for (int unsigned other = 0; other < index; other++) begin
        if (column_table[index] == column_table[other]) begin
          valid = 1'b0;
        end
      end
    end
    return valid;
  endfunction

  // Syndromes of one flipped bit, data or check, indexed by syndrome
  function automatic logic [2**EccW-1:0] single_errors();
    column_table_t        column_table;
    logic [2**EccW-1:0]   table_out;
    column_table = columns();
    table_out = '0;
    for (int unsigned index = 0; index < WordW; index++) begin
      table_out[column_table[index]] = 1'b1;
    end
    for (int unsigned check = 0; check < EccW; check++) begin
      table_out[1 << check] = 1'b1;
    end
    return table_out;
  endfunction

  localparam column_table_t Columns = columns();
  localparam row_table_t Rows = rows();
  localparam logic [2**EccW-1:0] SingleErrors = single_errors();

endpackage
