// Function view of the MSI-X window: table translation and the PBA qwords of a function.
module hn_intr_window
  import hn_pkg::*;
#(
    parameter int unsigned PbaIdxW = 4,
    parameter int unsigned PbaBits = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    input hn_part_t [NumFunctions-1:0] part_i,
    input hn_fn_t                      fn_i,     // function of the request
    input logic     [            11:0] entry_i,  // the function's own vector of a table access
    input logic     [     PbaIdxW-1:0] word_i,   // the function's own PBA qword

    // Table access
    output logic [VecW-1:0] vec_o,   // physical vector
    output logic            owned_o, // below the function's vector count

    // PBA read, answered three cycles after it is taken
    input  logic               pba_read_i,
    input  logic [PbaBits-1:0] pba_i,
    output logic               busy_o,
    output logic               rsp_valid_o,
    output logic [       63:0] rsp_rdata_o
);
  `include "hn_assert.svh"

  localparam int unsigned BaseW = VecW + 1;
  localparam int unsigned QwordIdxW = BaseW - 6;
  localparam int unsigned ViewBits = ((1 << QwordIdxW) + 1) * 64;
  localparam int unsigned AvailW = 7;  // 0 to 64 bits of the qword are the function's

  hn_part_t entry;

  assign entry   = part_i[fn_i];

  // TABLE
  assign owned_o = (32'(entry_i) < 32'(entry.num_vec));
  assign vec_o   = entry.first_vec + VecW'(entry_i);

  // PBA VIEW
  // Qword i of a function starts at physical bit V0 + 64i, which need not be
  // qword aligned, so the read takes two qwords and shifts them a stage later.
  logic [BaseW-1:0] base;
  logic [BaseW:0] avail;
  logic [AvailW-1:0] avail_clamped;
  logic [ViewBits-1:0] view;

  assign base = BaseW'(entry.first_vec) + BaseW'({word_i, 6'b0});
  assign avail = (BaseW + 1)'(entry.num_vec) - (BaseW + 1)'({word_i, 6'b0});
  assign avail_clamped = avail[BaseW] ? '0 : (avail > (BaseW + 1)'(64)) ? AvailW'(64) :
      AvailW'(avail);
  assign view = ViewBits'(pba_i);

  logic p1_valid_q;
  logic [BaseW-1:0] p1_base_q;
  logic [AvailW-1:0] p1_avail_q;
  logic p2_valid_q;
  logic [127:0] p2_pair_q;
  logic [5:0] p2_shift_q;
  logic [AvailW-1:0] p2_avail_q;
  logic rsp_valid_q;
  logic [63:0] rsp_rdata_q;
  logic [127:0] p2_shifted;
  logic [63:0] p2_keep;

  assign p2_shifted = p2_pair_q >> p2_shift_q;

  always_comb begin
    for (int b = 0; b < 64; b++) p2_keep[b] = (AvailW'(b) < p2_avail_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q  <= 1'b0;
      p1_base_q   <= '0;
      p1_avail_q  <= '0;
      p2_valid_q  <= 1'b0;
      p2_pair_q   <= '0;
      p2_shift_q  <= '0;
      p2_avail_q  <= '0;
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      p1_valid_q <= pba_read_i;
      if (pba_read_i) begin
        p1_base_q  <= base;
        p1_avail_q <= avail_clamped;
      end

      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_pair_q  <= view[p1_base_q[BaseW-1:6]*64+:128];
        p2_shift_q <= p1_base_q[5:0];
        p2_avail_q <= p1_avail_q;
      end

      rsp_valid_q <= p2_valid_q;
      if (p2_valid_q) rsp_rdata_q <= p2_shifted[63:0] & p2_keep;
    end
  end

  assign busy_o = p1_valid_q || p2_valid_q || rsp_valid_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_rdata_o = rsp_rdata_q;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{entry.first_qp, entry.num_qp, entry.limit, p2_shifted[127:64], avail[BaseW-1]};

  `HN_ASSERT(pba_read_alone_a, pba_read_i |-> !busy_o)
  `HN_ASSERT(pba_rsp_in_time_a, pba_read_i |-> ##3 rsp_valid_o)
  `HN_ASSERT(owned_in_table_a, owned_o |-> (32'(vec_o) < NumVectors))

endmodule
