// Register window with nothing behind it, every access answered with an error.
module hn_win_null
  import hn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        win_req_valid_i,
    output logic        win_req_ready_o,
    input  hn_win_req_t win_req_i,
    output logic        win_rsp_valid_o,
    output hn_win_rsp_t win_rsp_o
);
  `include "hn_assert.svh"

  logic rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= win_req_valid_i && win_req_ready_o;
  end

  assign win_req_ready_o = rst_ni;
  assign win_rsp_valid_o = rsp_valid_q;
  assign win_rsp_o = '{rdata: '0, err: 1'b1};

  logic unused_req;
  assign unused_req = ^win_req_i;

  `HN_ASSERT(one_rsp_per_req_a, win_req_valid_i |=> win_rsp_valid_o)

endmodule
