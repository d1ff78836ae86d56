// Abstract PI lane for the engine proof, with the behaviour the lane proof shows.
module hn_pi_lane
  import hn_pkg::*;
  import hn_pi_pkg::*;
#(
    parameter bit          Insert = 1'b1,
    parameter int unsigned IdW    = 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  abort_i,
    input  logic                  req_valid_i,
    output logic                  req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hn_pi_lreq_t           req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [IdW-1:0] req_id_i,
    input  logic                  land_all_i,
    input  logic                  land_fail_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  land_line_valid_i,
    input  logic        [BufLineW:0] land_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [IdW-1:0] act_id_o,
    output logic                  buf_valid_o,
    input  logic                  buf_ready_i,
    output hn_buf_req_t           buf_o,
    input  logic                  buf_rsp_valid_i,
    input  hn_buf_rsp_t           buf_rsp_i,
    output logic                  res_valid_o,
    input  logic                  res_ready_i,
    output hn_pi_code_e           res_code_o,
    output logic        [IdW-1:0] res_id_o,
    output logic                  busy_o,
    output logic                  idle_o
);
  localparam int unsigned HandleCntW = HandleW + 1;

  // Free choices of the model. The proof drives each from a cut point, and
  // nothing else reads this module.
  logic take_free;  // the lane takes an offered request
  logic start_free;  // the oldest request not yet started starts
  logic res_free;  // a started request offers its result
  logic idle_free;
  hn_pi_code_e code_free;

  // Requests in order, as the ring of handles holds them
  logic [NumHandles-1:0][IdW-1:0] ids_q;
  logic [NumHandles-1:0] doomed_q;  // waited through a reset
  logic [NumHandles-1:0] seen_q;  // met a reset, started or not
  logic [HandleW-1:0] wr_q;
  logic [HandleW-1:0] rd_q;
  logic [HandleW-1:0] start_q;  // next request to start
  logic [HandleCntW-1:0] count_q;
  logic [HandleCntW-1:0] started_q;  // requests from rd_q on that have started
  logic offer_q;  // a result is on offer
  hn_pi_code_e code_q;
  logic accept;
  logic start;
  logic retire;
  logic offer;

  assign req_ready_o = take_free && (count_q != HandleCntW'(NumHandles));
  assign accept = req_valid_i && req_ready_o;
  assign start = start_free && (started_q != count_q);
  assign offer = offer_q || (res_free && (started_q != '0));
  assign res_valid_o = offer;
  assign res_id_o = ids_q[rd_q];
  // The landing state asked for is the oldest request's. The lane proof shows a
  // pass stopped only by a reset or by a failed end of its own request.
  assign act_id_o = ids_q[rd_q];

  // A pass that met a reset after its start may stop as well, and so may one
  // whose data mover end came in failed
  always_comb begin
    if (offer_q) res_code_o = code_q;
    else if (doomed_q[rd_q]) res_code_o = PiAborted;
    else if ((code_free == PiAborted) && (seen_q[rd_q] || (land_all_i && land_fail_i))) begin
      res_code_o = PiAborted;
    end else if (code_free > PiRefErr) res_code_o = PiPass;
    else res_code_o = code_free;
  end
  assign retire = offer && res_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ids_q <= '0;
      doomed_q <= '0;
      seen_q <= '0;
      wr_q <= '0;
      rd_q <= '0;
      start_q <= '0;
      count_q <= '0;
      started_q <= '0;
      offer_q <= 1'b0;
      code_q <= PiPass;
    end else begin
      // A request that has not started when a reset is seen ends aborted
      for (int h = 0; h < NumHandles; h++) begin
        if (abort_i && (HandleCntW'(HandleW'(h - 32'(rd_q))) >= started_q) &&
            (HandleCntW'(HandleW'(h - 32'(rd_q))) < count_q)) begin
          doomed_q[h] <= 1'b1;
        end
        if (abort_i && (HandleCntW'(HandleW'(h - 32'(rd_q))) < count_q)) seen_q[h] <= 1'b1;
      end
      if (accept) begin
        ids_q[wr_q] <= req_id_i;
        doomed_q[wr_q] <= abort_i;
        seen_q[wr_q] <= abort_i;
        wr_q <= wr_q + 1'b1;
      end
      if (start) start_q <= start_q + 1'b1;
      if (retire) rd_q <= rd_q + 1'b1;
      count_q <= count_q + HandleCntW'(accept) - HandleCntW'(retire);
      started_q <= started_q + HandleCntW'(start) - HandleCntW'(retire);
      offer_q <= offer && !res_ready_i;
      if (offer && !offer_q) code_q <= res_code_o;
    end
  end

  assign buf_valid_o = 1'b0;
  assign buf_o = '0;
  assign busy_o = (count_q != '0);
  assign idle_o = (count_q == '0) && idle_free;

  logic unused;
  assign unused = ^{Insert, buf_ready_i, buf_rsp_valid_i, buf_rsp_i, start_q};

endmodule
