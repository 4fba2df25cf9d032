`ifndef TN_TB_TEST_SVH
`define TN_TB_TEST_SVH

// One process a test, so that each test's tasks are expanded in its own process
`define TN_TEST(NAME, BODY) \
  initial begin \
    wait (tn_tb_top.u_tests.go); \
    if (tn_tb_top.u_tests.test_name == NAME) begin \
      tn_tb_top.u_tests.claimed = 1; \
      BODY; \
      tn_tb_top.u_tests.test_done = 1; \
    end \
  end

`endif
