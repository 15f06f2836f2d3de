// =============================================================================
// wz_ds_pipe_chk.sv : Assertions on the line access and test pipeline
// =============================================================================

module wz_ds_pipe_chk
  import wz_pkg::*;
#(
    parameter int unsigned TEST_LAT = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic            [LANES-1:0] pipe_cache_rd_valid,
    input wz_line_rd_req_t [LANES-1:0] pipe_cache_rd_req,
    input logic            [LANES-1:0] cache_pipe_rd_ready,
    input logic            [LANES-1:0] cache_pipe_rd_rsp_valid,
    input logic            [LANES-1:0] pipe_cache_wr_valid,
    input wz_line_wr_req_t [LANES-1:0] pipe_cache_wr_req,
    input logic            [LANES-1:0] cache_pipe_wr_ready,
    input logic                        pipe_issue_valid,
    input logic                        pipe_test_valid
);

  localparam int unsigned DcRdLat = 3;

  /* verilator lint_off SYNCASYNCNET */  // the reset only disables the assertions here
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar port = 0; port < LANES; port++) begin : g_port
    // Requests hold until taken
    a_rd_stable :
    assert property (pipe_cache_rd_valid[port] && !cache_pipe_rd_ready[port] |=>
                                  pipe_cache_rd_valid[port] && $stable(
        pipe_cache_rd_req[port]
    ));
    a_wr_stable :
    assert property (pipe_cache_wr_valid[port] && !cache_pipe_wr_ready[port] |=>
                                  pipe_cache_wr_valid[port] && $stable(
        pipe_cache_wr_req[port]
    ));
    a_wr_unlock :
    assert property (pipe_cache_wr_valid[port] |-> pipe_cache_wr_req[port].unlock);

    // Responses come back a fixed time after acceptance
    a_rsp_time :
    assert property (pipe_cache_rd_valid[port] && cache_pipe_rd_ready[port] |->
                                 ##DcRdLat cache_pipe_rd_rsp_valid[port]);
    a_rsp_expected :
    assert property (cache_pipe_rd_rsp_valid[port] |-> $past(
        pipe_cache_rd_valid[port] && cache_pipe_rd_ready[port], DcRdLat
    ));
  end

  // The two ports never read the same line in one cycle
  a_rd_distinct :
  assert property (pipe_cache_rd_valid == 2'b11 |-> pipe_cache_rd_req[0].addr != pipe_cache_rd_req[1].addr);

  // Every issued group reaches the test stage a fixed time later
  a_test_time :
  assert property (pipe_issue_valid |-> ##TEST_LAT pipe_test_valid);

  c_rd_refused :
  cover property (pipe_cache_rd_valid[0] && !cache_pipe_rd_ready[0]);
  c_wr_refused :
  cover property (pipe_cache_wr_valid[0] && !cache_pipe_wr_ready[0]);
  c_two_reads :
  cover property (pipe_cache_rd_valid == 2'b11 && cache_pipe_rd_ready == 2'b11);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_ds_pipe wz_ds_pipe_chk #(
    .TEST_LAT(TEST_LAT)
) u_wz_ds_pipe_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pipe_cache_rd_valid    (pipe_cache_rd_valid),
    .pipe_cache_rd_req      (pipe_cache_rd_req),
    .cache_pipe_rd_ready    (cache_pipe_rd_ready),
    .cache_pipe_rd_rsp_valid(cache_pipe_rd_rsp_valid),
    .pipe_cache_wr_valid    (pipe_cache_wr_valid),
    .pipe_cache_wr_req      (pipe_cache_wr_req),
    .cache_pipe_wr_ready    (cache_pipe_wr_ready),
    .pipe_issue_valid       (pipe_issue_valid),
    .pipe_test_valid        (pipe_test_valid)
);
