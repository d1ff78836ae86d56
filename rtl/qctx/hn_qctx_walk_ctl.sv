// List walk state of one pipe: its RAM, the update step and the read requests.
module hn_qctx_walk_ctl
  import hn_pkg::*;
  import hn_qctx_pkg::*;
#(
    parameter int unsigned InFlight = 3  // ops taken ahead of the step that counts walks
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           re_i,
    input  logic           [     QidW-1:0] raddr_i,
    input  logic                           fwd_i,         // stage D holds the queue of the op read
    output hn_walk_t                       walk_o,
    output hn_walk_flags_t                 flags_o,
    input  logic                           c_valid_i,
    input  logic           [     QidW-1:0] c_qid_i,
    input  hn_walk_t                       c_walk_i,
    input  hn_walk_flags_t                 c_flags_i,
    input  hn_walk_view_t                  c_view_i,
    input  logic           [HostAddrW-1:0] base_i,
    input  logic                           create_i,
    input  logic                           move_i,
    input  logic                           page_i,
    input  logic                           stale_i,       // a dropped pointer of this epoch
    input  logic           [HostAddrW-1:0] ptr_i,
    input  logic                           err_i,
    output hn_walk_flags_t                 c_flags_o,
    output logic                           fill_o,
    input  logic                           init_start_i,
    input  logic                           init_busy_i,
    input  logic           [     QidW-1:0] init_idx_i,
    output logic                           full_o,
    output logic                           epoch_o,
    output logic                           req_valid_o,
    output hn_walk_req_t                   req_o
);
  `include "hn_assert.svh"

  // ---------------------------------------------------------------------------
  // STATE RAM
  // ---------------------------------------------------------------------------
  hn_walk_t c_walk_new;
  hn_walk_flags_t c_flags_new;
  logic c_we;
  hn_walk_t rd_walk;
  hn_walk_flags_t rd_flags;
  logic d_we_q;
  hn_walk_t d_walk_q;
  hn_walk_flags_t d_flags_q;

  hn_ram_1r1w #(
      .Words(NumQueues),
      .Width($bits(hn_walk_t) + $bits(hn_walk_flags_t))
  ) u_walk_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (init_busy_i || (c_valid_i && c_we)),
      .waddr_i(init_busy_i ? init_idx_i : c_qid_i),
      .wdata_i(init_busy_i ? '0 : {c_walk_new, c_flags_new}),
      .wmask_i(1'b1),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o({rd_walk, rd_flags})
  );

  // The write of stage C lands after the read of the op behind it
  assign walk_o  = (fwd_i && d_we_q) ? d_walk_q : rd_walk;
  assign flags_o = (fwd_i && d_we_q) ? d_flags_q : rd_flags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_we_q <= 1'b0;
      d_walk_q <= '0;
      d_flags_q <= '0;
    end else if (c_valid_i) begin
      d_we_q <= c_we;
      d_walk_q <= c_walk_new;
      d_flags_q <= c_flags_new;
    end
  end

  // ---------------------------------------------------------------------------
  // STEP
  // ---------------------------------------------------------------------------
  logic c_read;
  logic c_start;
  logic c_end;

  hn_qctx_walk_step u_step (
      .walk_i   (c_walk_i),
      .flags_i  (c_flags_i),
      .view_i   (c_view_i),
      .base_i   (base_i),
      .create_i (create_i),
      .move_i   (move_i),
      .page_i   (page_i),
      .ptr_i    (ptr_i),
      .err_i    (err_i),
      .walk_o   (c_walk_new),
      .flags_o  (c_flags_new),
      .walk_we_o(c_we),
      .read_o   (c_read),
      .start_o  (c_start),
      .end_o    (c_end),
      .fill_o   (fill_o)
  );

  assign c_flags_o = c_flags_new;

  // ---------------------------------------------------------------------------
  // READS IN FLIGHT
  // ---------------------------------------------------------------------------
  logic [WalkCntW-1:0] walks_q;
  logic epoch_q;
  logic req_valid_q;
  hn_walk_req_t req_q;

  // A pointer dropped as stale ends its walk too. One from before the last
  // initialization was never counted, so it carries the old epoch and is not.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walks_q <= '0;
      epoch_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else if (init_start_i) begin
      walks_q <= '0;
      epoch_q <= !epoch_q;
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= c_valid_i && c_read;
      if (c_valid_i) begin
        req_q.qid <= c_qid_i;
        req_q.tag.err <= 1'b0;
        req_q.tag.epoch <= epoch_q;
        req_q.tag.gen <= c_flags_new.gen;
        req_q.addr <= c_walk_new.entry;
        req_q.cmb <= 1'b0;
      end
      walks_q <= walks_q + WalkCntW'(c_valid_i && c_start) - WalkCntW'(c_valid_i && c_end) -
          WalkCntW'(c_valid_i && stale_i);
    end
  end

  // New walks start only while the walker has room for every op in flight
  assign full_o = (walks_q > WalkCntW'(MaxWalks - InFlight));
  assign epoch_o = epoch_q;
  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  `HN_ASSERT(walks_bounded_a, walks_q <= WalkCntW'(MaxWalks))
  `HN_ASSERT(
      no_fill_when_full_a,
      c_valid_i && page_i && !err_i && !c_view_i.chain |-> !(c_flags_i.cur_ok && c_flags_i.next_ok))
  `HN_ASSERT(stale_counted_a, c_valid_i && stale_i |-> walks_q != '0)
  `HN_ASSERT(one_cause_a, c_valid_i |-> $onehot0({create_i, move_i, page_i, stale_i}))

endmodule
