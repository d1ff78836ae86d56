// One outstanding request of the queue manager to a queue context pipe, with its answer.
module hn_qm_req
  import hn_pkg::*;
#(
    parameter type op_t   = hn_sq_op_t,
    parameter type rsp_t  = hn_sq_rsp_t,
    parameter type kind_t = hn_sq_op_e
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     launch_i,
    input kind_t                    kind_i,
    input logic        [QidW-1:0] qid_i,
    input hn_qcreate_t              create_i,

    output logic op_valid_o,
    input  logic op_ready_i,
    output op_t  op_o,
    input  logic rsp_valid_i,
    input  rsp_t rsp_i,

    output logic busy_o,  // offered or waiting for the answer
    output rsp_t res_o    // last answer
);
  `include "hn_assert.svh"

  logic req_q;
  logic wait_q;
  op_t op_q;
  rsp_t res_q;
  logic mine;

  assign mine = rsp_valid_i && (rsp_i.src == SrcQm);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q  <= 1'b0;
      wait_q <= 1'b0;
      op_q   <= '0;
      res_q  <= '0;
    end else begin
      if (launch_i) begin
        req_q <= 1'b1;
        op_q <= '0;
        op_q.kind <= kind_i;
        op_q.src <= SrcQm;
        op_q.qid <= qid_i;
        op_q.create <= create_i;
      end else if (req_q && op_ready_i) begin
        req_q  <= 1'b0;
        wait_q <= 1'b1;
      end
      if (mine && wait_q) begin
        wait_q <= 1'b0;
        res_q  <= rsp_i;
      end
    end
  end

  assign op_valid_o = req_q;
  assign op_o = op_q;
  assign busy_o = req_q || wait_q;
  assign res_o = res_q;

  `HN_ASSERT_STABLE(op_stable_a, op_valid_o, op_ready_i, op_o)
  `HN_ASSERT(rsp_expected_a, mine |-> wait_q)
  `HN_ASSERT(no_launch_when_busy_a, launch_i |-> !busy_o)

endmodule
