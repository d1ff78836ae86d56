// Output queues of the tracker pipe and the room left in each.
module hn_trk_out
  import hn_pkg::*;
  import hn_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic abort_i,  // controller reset running, the clear empties the completion queue

    // what the operation in the second stage may push this cycle
    input  logic held_xfer_i,
    input  logic held_done_i,
    input  logic held_cpl_i,
    input  logic held_evt_i,
    output logic xfer_room_o,
    output logic done_room_o,
    output logic cpl_room_o,
    output logic evt_room_o,
    output logic empty_o,
    output logic uncounted_o,  // a queued be_done holds no data count

    input logic        xfer_push_i,
    input hn_xfer_t    xfer_push_data_i,
    input logic        done_push_i,
    input hn_be_done_t done_push_data_i,
    input logic        done_push_fw_i,
    input logic        done_counted_i,    // the request holds a count on its tag
    input logic        cpl_push_i,
    input hn_cpl_req_t cpl_push_data_i,
    input logic        evt_push_i,
    input hn_event_t   evt_push_data_i,

    output logic        xfer_valid_o,
    input  logic        xfer_ready_i,
    output hn_xfer_t    xfer_o,
    output logic        done_valid_o,
    input  logic        done_ready_i,
    output hn_be_done_t done_o,
    output logic        done_fw_o,
    output logic        cpl_valid_o,
    input  logic        cpl_ready_i,
    output hn_cpl_req_t cpl_o,
    output logic        evt_valid_o,
    input  logic        evt_ready_i,
    output hn_event_t   evt_o,

    // counted be_done results that have been taken
    output logic    sent_valid_o,
    input  logic    sent_ready_i,
    output hn_tag_t sent_o
);
  `include "hn_assert.svh"

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutLevelW = $clog2(OutDepth + 1);

  typedef struct packed {
    hn_be_done_t done;
    logic        fw;
    logic        counted;
  } done_entry_t;

  logic [OutLevelW-1:0] xfer_level;
  logic [OutLevelW-1:0] done_level;
  logic [OutLevelW-1:0] cpl_level;
  logic [OutLevelW-1:0] evt_level;
  logic xfer_push_ready;
  logic done_push_ready;
  logic cpl_push_ready;
  logic evt_push_ready;
  logic done_head_valid;
  done_entry_t done_entry;

  // ROOM
  assign xfer_room_o = (32'(xfer_level) + 32'(held_xfer_i)) < OutDepth;
  assign done_room_o = (32'(done_level) + 32'(held_done_i)) < OutDepth;
  assign cpl_room_o = (32'(cpl_level) + 32'(held_cpl_i)) < OutDepth;
  assign evt_room_o = (32'(evt_level) + 32'(held_evt_i)) < OutDepth;
  assign empty_o = (xfer_level == '0) && (done_level == '0) && ((cpl_level == '0) || abort_i) &&
      (evt_level == '0) && !sent_valid_o;

  // QUEUES
  hn_fifo #(
      .Width($bits(hn_xfer_t)),
      .Depth(OutDepth)
  ) u_xfer_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(xfer_push_i),
      .push_ready_o(xfer_push_ready),
      .push_data_i (xfer_push_data_i),
      .pop_valid_o (xfer_valid_o),
      .pop_ready_i (xfer_ready_i),
      .pop_data_o  (xfer_o),
      .level_o     (xfer_level)
  );

  // be_done results survive a controller reset, because every DATA request
  // must get exactly one.
  hn_fifo #(
      .Width($bits(done_entry_t)),
      .Depth(OutDepth)
  ) u_done_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(done_push_i),
      .push_ready_o(done_push_ready),
      .push_data_i ({done_push_data_i, done_push_fw_i, done_counted_i}),
      .pop_valid_o (done_head_valid),
      .pop_ready_i (done_ready_i && done_valid_o),
      .pop_data_o  (done_entry),
      .level_o     (done_level)
  );

  assign done_o = done_entry.done;
  assign done_fw_o = done_entry.fw;

  // A result without a count (stale, rejected, or aborted for a tag not in
  // flight) holds back every tag free until it has been taken, because nothing
  // else orders the free of its tag behind it.
  logic [OutLevelW-1:0] uncounted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncounted_q <= '0;
    end else begin
      uncounted_q <= uncounted_q + OutLevelW'(done_push_i && !done_counted_i) -
          OutLevelW'(done_valid_o && done_ready_i && !done_entry.counted);
    end
  end

  assign uncounted_o = (uncounted_q != '0);

  // A counted result is offered only with room to report its hand-over.
  logic sent_push_ready;
  logic [OutLevelW-1:0] sent_level;

  hn_tag_t sent_d;

  assign done_valid_o = done_head_valid && (!done_entry.counted || sent_push_ready);
  assign sent_d.tag   = done_o.tag;
  assign sent_d.gen   = done_o.gen;

  hn_fifo #(
      .Width($bits(hn_tag_t)),
      .Depth(OutDepth)
  ) u_sent_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(done_valid_o && done_ready_i && done_entry.counted),
      .push_ready_o(sent_push_ready),
      .push_data_i (sent_d),
      .pop_valid_o (sent_valid_o),
      .pop_ready_i (sent_ready_i),
      .pop_data_o  (sent_o),
      .level_o     (sent_level)
  );

  hn_fifo #(
      .Width($bits(hn_cpl_req_t)),
      .Depth(OutDepth)
  ) u_cpl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(cpl_push_i),
      .push_ready_o(cpl_push_ready),
      .push_data_i (cpl_push_data_i),
      .pop_valid_o (cpl_valid_o),
      .pop_ready_i (cpl_ready_i),
      .pop_data_o  (cpl_o),
      .level_o     (cpl_level)
  );

  hn_fifo #(
      .Width($bits(hn_event_t)),
      .Depth(OutDepth)
  ) u_evt_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(evt_push_i),
      .push_ready_o(evt_push_ready),
      .push_data_i (evt_push_data_i),
      .pop_valid_o (evt_valid_o),
      .pop_ready_i (evt_ready_i),
      .pop_data_o  (evt_o),
      .level_o     (evt_level)
  );

  // offers waiting for their ready
  logic cpl_held;

  assign cpl_held = cpl_valid_o && !cpl_ready_i && !clear_i;

  logic unused_bits;
  assign unused_bits = ^sent_level;

  `HN_ASSERT(xfer_push_room_a, xfer_push_i |-> xfer_push_ready)
  `HN_ASSERT(done_push_room_a, done_push_i |-> done_push_ready)
  `HN_ASSERT(cpl_push_room_a, cpl_push_i && !clear_i |-> cpl_push_ready)
  `HN_ASSERT(evt_push_room_a, evt_push_i |-> evt_push_ready)
  `HN_ASSERT(uncounted_in_queue_a, uncounted_q <= done_level)
  `HN_ASSERT(uncounted_head_a, done_head_valid && !done_entry.counted |-> uncounted_o)
  `HN_ASSERT_STABLE(xfer_stable_a, xfer_valid_o, xfer_ready_i, xfer_o)
  `HN_ASSERT_STABLE(done_stable_a, done_valid_o, done_ready_i, {done_o, done_fw_o})
  `HN_ASSERT(cpl_stable_a, cpl_held |=> clear_i || (cpl_valid_o && $stable(cpl_o)))
  `HN_ASSERT_STABLE(evt_stable_a, evt_valid_o, evt_ready_i, evt_o)

endmodule
