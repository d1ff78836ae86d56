// Round-robin pick over up to 32 requests, starting after the last grant.
module hn_rr_pick #(
    parameter int unsigned N = 32,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic [N-1:0]    req_i,
    input  logic [IdxW-1:0] last_i,
    output logic            valid_o,
    output logic [IdxW-1:0] idx_o
);
  // Requests above the last grant win, else the lowest request wraps around.
  logic [N-1:0] upper;
  logic [IdxW-1:0] upper_idx;
  logic [IdxW-1:0] lower_idx;
  logic upper_any;

  always_comb begin
    for (int i = 0; i < N; i++) upper[i] = req_i[i] && (i > 32'(last_i));
    upper_any = |upper;
    upper_idx = '0;
    lower_idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (upper[i]) upper_idx = IdxW'(i);
      if (req_i[i]) lower_idx = IdxW'(i);
    end
  end

  assign valid_o = |req_i;
  assign idx_o = upper_any ? upper_idx : lower_idx;

endmodule
