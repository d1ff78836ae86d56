// Read pacing: keeps the beats of open data reads near the host's read latency.
module hn_dma_pace
  import hn_pkg::*;
  import hn_dma_pkg::*;
#(
    parameter int unsigned NumIds = DmaRdIds,
    localparam int unsigned IdW = $clog2(NumIds)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic issue_i,  // a read is issued
    input logic [IdW-1:0] issue_id_i,
    input logic [BeatW-1:0] issue_beats_m1_i,
    input logic beat_i,  // an R beat is taken
    input logic first_i,  // a first beat after a cycle without R, a cycle later
    input logic [IdW-1:0] first_id_i,

    output logic open_ok_o  // a new read may be issued
);
  `include "hn_assert.svh"

  // The host answers due reads in any order, so reads issued far ahead of the
  // latency only wait at the host, mixed with those of later requests. Reads
  // are issued while the open beats stay below the host's mean latency plus a
  // margin. Only a read whose first beat follows a cycle without R is timed,
  // because its latency holds little wait behind other due reads.
  localparam int unsigned OpenW = $clog2(NumIds * 16 + 1);
  localparam int unsigned LatW = 13;  // latencies are counted modulo 8,192 cycles
  localparam int unsigned MarginBeats = 128;
  localparam int unsigned WindowSamples = 16;
  localparam int unsigned SampleW = $clog2(WindowSamples);

  // OPEN BEATS
  logic [OpenW-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= '0;
    else open_q <= open_q + (issue_i ? OpenW'(issue_beats_m1_i) + OpenW'(1) : '0) - OpenW'(beat_i);
  end

  // ISSUE STAMPS
  logic [LatW-1:0] now_q;
  logic [NumIds-1:0][LatW-1:0] stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) stamp_q[issue_id_i] <= now_q;
  end

  // SAMPLES
  // The ID is registered here and the stamp read a cycle before the subtract,
  // to keep the 64-way read off the landing stage's ID and away from the add.
  // Both stages add the same two cycles to every sample.
  logic first_q;
  logic [IdW-1:0] first_id_q;
  logic read_valid_q;
  logic [LatW-1:0] read_stamp_q;
  logic sample_valid_q;
  logic [LatW-1:0] sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      first_id_q <= '0;
      read_valid_q <= 1'b0;
      read_stamp_q <= '0;
      sample_valid_q <= 1'b0;
      sample_q <= '0;
    end else begin
      first_q <= first_i;
      first_id_q <= first_id_i;
      read_valid_q <= first_q;
      read_stamp_q <= stamp_q[first_id_q];
      sample_valid_q <= read_valid_q;
      sample_q <= now_q - read_stamp_q;
    end
  end

  // MEAN LATENCY
  // The first sample stands for the latency until a window of samples ends,
  // and each window's mean from then on. Reads are not paced before it.
  localparam int unsigned SumW = LatW + SampleW;
  logic sampled_q;
  logic [LatW-1:0] mean_q;
  logic [SumW-1:0] sum_q;
  logic [SampleW-1:0] samples_q;
  logic [SumW-1:0] sum_next;

  assign sum_next = sum_q + SumW'(sample_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q <= 1'b0;
      mean_q <= '0;
      sum_q <= '0;
      samples_q <= '0;
    end else if (sample_valid_q) begin
      sampled_q <= 1'b1;
      if (!sampled_q) mean_q <= sample_q;
      samples_q <= samples_q + 1'b1;
      if (samples_q == SampleW'(WindowSamples - 1)) begin
        mean_q <= LatW'(sum_next >> SampleW);
        sum_q  <= '0;
      end else begin
        sum_q <= sum_next;
      end
    end
  end

  // LIMIT
  logic open_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_ok_q <= 1'b1;
    end else begin
      open_ok_q <= !sampled_q ||
          ((LatW + 1)'(open_q) < ((LatW + 1)'(mean_q) + (LatW + 1)'(MarginBeats)));
    end
  end

  assign open_ok_o = open_ok_q;

  `HN_ASSERT(open_no_underflow_a, beat_i && !issue_i |-> (open_q != '0))
  `HN_ASSERT(open_bound_a, 32'(open_q) <= NumIds * 16)
  `HN_COVER(paced_c, !open_ok_q)

endmodule
