// SECDED check and correction of one 72-bit codeword.
module tn_ecc_dec
  import tn_pkg::*;
  import tn_ecc_pkg::*;
(
    input  logic [CodeW-1:0] code_i,
    output logic [WordW-1:0] data_o,  // corrected
    output logic             ce_o,
    output logic             ue_o
);

  `include "tn_assert.svh"

  logic      [WordW-1:0] data;
  logic      [ EccW-1:0] check;
  syndrome_t             syndrome;
  logic      [WordW-1:0] flip;

  assign data  = code_i[WordW-1:0];
  assign check = code_i[CodeW-1:WordW];

  // SYNDROME
  for (genvar bit_index = 0; bit_index < EccW; bit_index++) begin : gen_syndrome
    assign syndrome[bit_index] = check[bit_index] ^ (^(data & Rows[bit_index]));
  end

  // CORRECTION
  for (genvar bit_index = 0; bit_index < WordW; bit_index++) begin : gen_flip
    assign flip[bit_index] = (syndrome == Columns[bit_index]);
  end

  assign data_o = data ^ flip;

  // ERROR KIND
  // The kind is looked up by syndrome, a function of eight bits, and not taken from the OR of
  // the column compares, which is several gate levels deeper on the path to the ports. A
  // nonzero syndrome that names no column is a multi-bit error, even when its weight is odd.
  assign ce_o = SingleErrors[syndrome];
  assign ue_o = (syndrome != '0) && !ce_o;

  // ASSERTIONS
  `TN_ASSERT_INIT(ColumnsValid, columns_valid())

endmodule
