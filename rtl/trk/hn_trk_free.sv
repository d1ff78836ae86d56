// Free-tag lists of the admin and I/O streams.
module hn_trk_free
  import hn_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             hold_i,           // initializer running, nothing offered
    input  logic             push_i,
    input  hn_tag_t          push_tag_i,
    output logic             io_tag_valid_o,
    input  logic             io_tag_ready_i,
    output hn_tag_t          io_tag_o,
    output logic             adm_tag_valid_o,
    input  logic             adm_tag_ready_i,
    output hn_tag_t          adm_tag_o,
    output logic    [TagW:0] io_tags_free_o,
    output logic    [TagW:0] adm_tags_free_o
);
  `include "hn_assert.svh"

  localparam int unsigned FreeTagW = $bits(hn_tag_t);
  localparam int unsigned AdmCountW = $clog2(NumAdminTags + 1);
  localparam int unsigned IoCountW = $clog2(NumIoTags + 1);

  logic adm_push;
  logic io_push;
  logic adm_pop_valid;
  logic io_pop_valid;
  logic [AdmCountW-1:0] adm_count;
  logic [IoCountW-1:0] io_count;

  assign adm_push = push_i && (32'(push_tag_i.tag) < NumAdminTags);
  assign io_push  = push_i && (32'(push_tag_i.tag) >= NumAdminTags);

  hn_trk_tag_fifo #(
      .Width(FreeTagW),
      .Depth(NumAdminTags)
  ) u_adm_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (adm_push),
      .push_data_i(push_tag_i),
      .pop_valid_o(adm_pop_valid),
      .pop_ready_i(adm_tag_ready_i && !hold_i),
      .pop_data_o (adm_tag_o),
      .count_o    (adm_count)
  );

  hn_trk_tag_fifo #(
      .Width(FreeTagW),
      .Depth(NumIoTags)
  ) u_io_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (io_push),
      .push_data_i(push_tag_i),
      .pop_valid_o(io_pop_valid),
      .pop_ready_i(io_tag_ready_i && !hold_i),
      .pop_data_o (io_tag_o),
      .count_o    (io_count)
  );

  assign adm_tag_valid_o = adm_pop_valid && !hold_i;
  assign io_tag_valid_o  = io_pop_valid && !hold_i;
  assign adm_tags_free_o = hold_i ? '0 : (TagW + 1)'(adm_count);
  assign io_tags_free_o  = hold_i ? '0 : (TagW + 1)'(io_count);

  // offers waiting for their ready
  logic adm_tag_held;
  logic io_tag_held;

  assign adm_tag_held = adm_tag_valid_o && !adm_tag_ready_i && !clear_i;
  assign io_tag_held  = io_tag_valid_o && !io_tag_ready_i && !clear_i;

  `HN_ASSERT(adm_tag_stable_a, adm_tag_held |=> clear_i || (adm_tag_valid_o && $stable(adm_tag_o)))
  `HN_ASSERT(io_tag_stable_a, io_tag_held |=> clear_i || (io_tag_valid_o && $stable(io_tag_o)))
  `HN_ASSERT(adm_tag_stream_a, adm_tag_valid_o |-> (32'(adm_tag_o.tag) < NumAdminTags))
  `HN_ASSERT(io_tag_stream_a, io_tag_valid_o |-> (32'(io_tag_o.tag) >= NumAdminTags))

endmodule
