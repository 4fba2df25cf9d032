// SECDED encoder for one 64-bit word.
module tn_ecc_enc
  import tn_pkg::*;
  import tn_ecc_pkg::*;
(
    input  logic [WordW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  `include "tn_assert.svh"

  logic [EccW-1:0] check;

  for (genvar bit_index = 0; bit_index < EccW; bit_index++) begin : gen_check
    assign check[bit_index] = ^(data_i & Rows[bit_index]);
  end

  assign code_o = {check, data_i};

  // ASSERTIONS
  `TN_ASSERT_INIT(ColumnsValid, columns_valid())

endmodule
