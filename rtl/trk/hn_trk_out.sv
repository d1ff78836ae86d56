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
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned XferBaseW = $bits(hn_xfer_t) - $bits(hn_pi_cmd_t) - $bits(hn_pi_mark_t);

  // The PI part of a transfer and the NVMe status of a result are kept beside
  // the queues rather than in them (see PI FIELDS), so the queue words are those
  // of the boot build.
  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [GenW-1:0]   gen;
    logic [ReqIdW-1:0] reqid;
    hn_done_e          status;
  } done_base_t;  // hn_be_done_t without nvme_status

  typedef struct packed {
    done_base_t done;
    logic       fw;
    logic       counted;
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
  logic [XferBaseW-1:0] xfer_base;
  hn_pi_cmd_t xfer_pi;
  hn_status_t done_nvme_status;

  // ROOM
  assign xfer_room_o = (32'(xfer_level) + 32'(held_xfer_i)) < OutDepth;
  assign done_room_o = (32'(done_level) + 32'(held_done_i)) < OutDepth;
  assign cpl_room_o = (32'(cpl_level) + 32'(held_cpl_i)) < OutDepth;
  assign evt_room_o = (32'(evt_level) + 32'(held_evt_i)) < OutDepth;
  assign empty_o = (xfer_level == '0) && (done_level == '0) && ((cpl_level == '0) || abort_i) &&
      (evt_level == '0) && !sent_valid_o;

  // QUEUES
  hn_fifo #(
      .Width(XferBaseW),
      .Depth(OutDepth)
  ) u_xfer_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(xfer_push_i),
      .push_ready_o(xfer_push_ready),
      .push_data_i (xfer_push_data_i[$bits(hn_xfer_t)-1-:XferBaseW]),
      .pop_valid_o (xfer_valid_o),
      .pop_ready_i (xfer_ready_i),
      .pop_data_o  (xfer_base),
      .level_o     (xfer_level)
  );

  assign xfer_o = hn_xfer_t'({xfer_base, xfer_pi, {$bits(hn_pi_mark_t) {1'b0}}});

  // be_done results survive a controller reset, because every DATA request
  // must get exactly one.
  done_entry_t done_word;

  assign done_word = '{
          done: done_push_data_i[$bits(hn_be_done_t)-1-:$bits(done_base_t)],
          fw: done_push_fw_i,
          counted: done_counted_i
      };

  hn_fifo #(
      .Width($bits(done_entry_t)),
      .Depth(OutDepth)
  ) u_done_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(done_push_i),
      .push_ready_o(done_push_ready),
      .push_data_i (done_word),
      .pop_valid_o (done_head_valid),
      .pop_ready_i (done_ready_i && done_valid_o),
      .pop_data_o  (done_entry),
      .level_o     (done_level)
  );

  assign done_o = hn_be_done_t'({done_entry.done, done_nvme_status});
  assign done_fw_o = done_entry.fw;

  // ---------------------------------------------------------------------------
  // PI FIELDS
  // ---------------------------------------------------------------------------
  // The second stage decides a push late, and these wide fields are ready early.
  // Each is written into the free slot at its write pointer in every cycle the
  // queue is not full, and the pointer moves on with the push, so the fields add
  // no load to the late write enable. The pointers step with those of the queue
  // beside them. The status offered is that of a transfer error only.
  if (PiEn) begin : g_pi
    hn_pi_cmd_t [OutDepth-1:0] pi_slot_q;
    hn_status_t [OutDepth-1:0] status_slot_q;
    logic [OutPtrW-1:0] pi_wr_q;
    logic [OutPtrW-1:0] pi_rd_q;
    logic [OutPtrW-1:0] status_wr_q;
    logic [OutPtrW-1:0] status_rd_q;
    logic xfer_pop;
    logic done_pop;
    hn_status_t status_head;

    assign xfer_pop = xfer_valid_o && xfer_ready_i;
    assign done_pop = done_valid_o && done_ready_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pi_wr_q <= '0;
        pi_rd_q <= '0;
        status_wr_q <= '0;
        status_rd_q <= '0;
      end else begin
        if (xfer_push_i && xfer_push_ready) pi_wr_q <= pi_wr_q + 1'b1;
        if (xfer_pop) pi_rd_q <= pi_rd_q + 1'b1;
        if (done_push_i && done_push_ready) status_wr_q <= status_wr_q + 1'b1;
        if (done_pop) status_rd_q <= status_rd_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (xfer_push_ready) pi_slot_q[pi_wr_q] <= xfer_push_data_i.pi;
      if (done_push_ready) status_slot_q[status_wr_q] <= done_push_data_i.nvme_status;
    end

    assign xfer_pi = pi_slot_q[pi_rd_q];
    assign status_head = status_slot_q[status_rd_q];
    assign done_nvme_status = (done_entry.done.status == DoneXferErr) ? status_head : '0;

    `HN_ASSERT(pi_in_step_a, OutPtrW'(pi_wr_q - pi_rd_q) == OutPtrW'(xfer_level))
    `HN_ASSERT(status_in_step_a, OutPtrW'(status_wr_q - status_rd_q) == OutPtrW'(done_level))
  end else begin : g_no_pi
    assign xfer_pi = '0;
    assign done_nvme_status = '0;

    logic unused_pi;
    assign unused_pi = ^{xfer_push_data_i.pi, done_push_data_i.nvme_status};
  end

  logic unused_mark;
  assign unused_mark = ^xfer_push_data_i.mark;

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
  assign sent_d.tag   = done_entry.done.tag;
  assign sent_d.gen   = done_entry.done.gen;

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
