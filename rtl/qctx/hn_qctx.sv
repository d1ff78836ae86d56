// Queue context store with the SQ and CQ pipes, doorbell intake and page walk.
module hn_qctx
  import hn_pkg::*;
  import hn_qctx_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  hn_ctrl_t                           ctrl_i,
    input  logic                               db_valid_i,
    output logic                               db_ready_o,
    input  hn_db_t                             db_i,
    input  logic       [NumSqClients-1:0]      sq_op_valid_i,
    output logic       [NumSqClients-1:0]      sq_op_ready_o,
    input  hn_sq_op_t  [NumSqClients-1:0]      sq_op_i,
    output logic                               sq_rsp_valid_o,
    output hn_sq_rsp_t                         sq_rsp_o,
    input  logic       [NumCqClients-1:0]      cq_op_valid_i,
    output logic       [NumCqClients-1:0]      cq_op_ready_o,
    input  hn_cq_op_t  [NumCqClients-1:0]      cq_op_i,
    output logic                               cq_rsp_valid_o,
    output hn_cq_rsp_t                         cq_rsp_o,
    output logic       [   NumQueues-1:0]      sq_elig_o,
    output logic       [   NumQueues-1:0][1:0] sq_prio_o,
    output logic                               ar_valid_o,
    input  logic                               ar_ready_i,
    output hn_ax_t                             ar_o,
    input  logic                               r_valid_i,
    output logic                               r_ready_o,
    input  hn_r_t                              r_i,
    output logic                               evt_valid_o,
    input  logic                               evt_ready_i,
    output hn_event_t                          evt_o,
    output logic                               fatal_o,
    output logic       [             1:0]      fatal_resp_o,    // AXI response of the first error
    output logic                               idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned EvtDepthPipe = 8;
  localparam int unsigned EvtLevelW = $clog2(EvtDepthPipe + 1);
  // A doorbell is taken only while its event FIFO has room for every doorbell
  // that may already be in the pipe (stages A to D of the SQ pipe, A to D with
  // S of the CQ pipe).
  localparam int unsigned SqEvtHoldLevel = EvtDepthPipe - 4;
  localparam int unsigned CqEvtHoldLevel = EvtDepthPipe - 5;

  // ---------------------------------------------------------------------------
  // PIPE INPUTS
  // ---------------------------------------------------------------------------
  logic [SqInputs-1:0] sq_in_valid;
  logic [SqInputs-1:0] sq_in_ready;
  hn_sq_op_t [SqInputs-1:0] sq_in;
  logic [SqInputs-1:0] sq_hold;
  logic [CqInputs-1:0] cq_in_valid;
  logic [CqInputs-1:0] cq_in_ready;
  hn_cq_op_t [CqInputs-1:0] cq_in;
  logic [CqInputs-1:0] cq_hold;

  logic sq_page_valid;
  logic sq_page_ready;
  hn_sq_op_t sq_page_op;
  logic cq_page_valid;
  logic cq_page_ready;
  hn_cq_op_t cq_page_op;

  hn_sq_op_t db_sq_op;
  hn_cq_op_t db_cq_op;

  always_comb begin
    db_sq_op = '0;
    db_sq_op.kind = SqOpTail;
    db_sq_op.src = SrcRegs;
    db_sq_op.qid = db_i.qid;
    db_sq_op.value = QCntW'(db_i.value);

    db_cq_op = '0;
    db_cq_op.kind = CqOpHead;
    db_cq_op.src = SrcRegs;
    db_cq_op.qid = db_i.qid;
    db_cq_op.value = QCntW'(db_i.value);
  end

  logic [EvtLevelW-1:0] sq_evt_level;
  logic [EvtLevelW-1:0] cq_evt_level;

  always_comb begin
    sq_in_valid = {sq_page_valid, db_valid_i && !db_i.is_cq, sq_op_valid_i};
    sq_in = {sq_page_op, db_sq_op, sq_op_i};
    sq_hold = '0;
    sq_hold[InDoorbell] = (sq_evt_level > EvtLevelW'(SqEvtHoldLevel));

    cq_in_valid = {cq_page_valid, db_valid_i && db_i.is_cq, cq_op_valid_i};
    cq_in = {cq_page_op, db_cq_op, cq_op_i};
    cq_hold = '0;
    cq_hold[InDoorbell] = (cq_evt_level > EvtLevelW'(CqEvtHoldLevel));
  end

  assign sq_op_ready_o = sq_in_ready[NumSqClients-1:0];
  assign cq_op_ready_o = cq_in_ready[NumCqClients-1:0];
  assign db_ready_o = db_i.is_cq ? cq_in_ready[InDoorbell] : sq_in_ready[InDoorbell];
  assign sq_page_ready = sq_in_ready[InPage];
  assign cq_page_ready = cq_in_ready[InPage];

  // ---------------------------------------------------------------------------
  // PIPES
  // ---------------------------------------------------------------------------
  logic sq_evt_valid;
  hn_event_t sq_evt;
  logic cq_evt_valid;
  hn_event_t cq_evt;
  logic sq_walk_valid;
  hn_walk_req_t sq_walk;
  logic sq_walk_clear;
  logic cq_walk_valid;
  hn_walk_req_t cq_walk;
  logic cq_walk_clear;
  logic sq_idle;
  logic cq_idle;

  hn_qctx_sqpipe u_sqpipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl_i),
      .op_valid_i  (sq_in_valid),
      .op_ready_o  (sq_in_ready),
      .op_i        (sq_in),
      .hold_i      (sq_hold),
      .rsp_valid_o (sq_rsp_valid_o),
      .rsp_o       (sq_rsp_o),
      .evt_valid_o (sq_evt_valid),
      .evt_o       (sq_evt),
      .walk_valid_o(sq_walk_valid),
      .walk_o      (sq_walk),
      .walk_clear_o(sq_walk_clear),
      .elig_o      (sq_elig_o),
      .prio_o      (sq_prio_o),
      .idle_o      (sq_idle)
  );

  hn_qctx_cqpipe u_cqpipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl_i),
      .op_valid_i  (cq_in_valid),
      .op_ready_o  (cq_in_ready),
      .op_i        (cq_in),
      .hold_i      (cq_hold),
      .rsp_valid_o (cq_rsp_valid_o),
      .rsp_o       (cq_rsp_o),
      .evt_valid_o (cq_evt_valid),
      .evt_o       (cq_evt),
      .walk_valid_o(cq_walk_valid),
      .walk_o      (cq_walk),
      .walk_clear_o(cq_walk_clear),
      .idle_o      (cq_idle)
  );

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  logic sq_evt_push_ready;
  logic cq_evt_push_ready;
  logic sq_evt_out_valid;
  logic cq_evt_out_valid;
  hn_event_t sq_evt_out;
  hn_event_t cq_evt_out;
  logic evt_sel;  // 1 presents the CQ FIFO
  logic evt_lock_q;
  logic evt_sel_q;
  logic evt_last_q;

  hn_fifo #(
      .Width($bits(hn_event_t)),
      .Depth(EvtDepthPipe)
  ) u_sq_evt_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(sq_evt_valid),
      .push_ready_o(sq_evt_push_ready),
      .push_data_i (sq_evt),
      .pop_valid_o (sq_evt_out_valid),
      .pop_ready_i (evt_ready_i && !evt_sel),
      .pop_data_o  (sq_evt_out),
      .level_o     (sq_evt_level)
  );

  hn_fifo #(
      .Width($bits(hn_event_t)),
      .Depth(EvtDepthPipe)
  ) u_cq_evt_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cq_evt_valid),
      .push_ready_o(cq_evt_push_ready),
      .push_data_i (cq_evt),
      .pop_valid_o (cq_evt_out_valid),
      .pop_ready_i (evt_ready_i && evt_sel),
      .pop_data_o  (cq_evt_out),
      .level_o     (cq_evt_level)
  );

  // An offer is held until taken, so the choice is locked while it waits
  always_comb begin
    if (evt_lock_q) evt_sel = evt_sel_q;
    else if (sq_evt_out_valid && cq_evt_out_valid) evt_sel = !evt_last_q;
    else evt_sel = cq_evt_out_valid;
  end

  assign evt_valid_o = evt_sel ? cq_evt_out_valid : sq_evt_out_valid;
  assign evt_o = evt_sel ? cq_evt_out : sq_evt_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_lock_q <= 1'b0;
      evt_sel_q  <= 1'b0;
      evt_last_q <= 1'b0;
    end else begin
      evt_lock_q <= evt_valid_o && !evt_ready_i;
      evt_sel_q  <= evt_sel;
      if (evt_valid_o && evt_ready_i) evt_last_q <= evt_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // PAGE WALK
  // ---------------------------------------------------------------------------
  logic walk_idle;

  if (Enterprise) begin : g_walk
    hn_qctx_pagewalk u_pagewalk (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .ctrl_i         (ctrl_i),
        .sq_req_valid_i (sq_walk_valid),
        .sq_req_i       (sq_walk),
        .sq_clear_i     (sq_walk_clear),
        .cq_req_valid_i (cq_walk_valid),
        .cq_req_i       (cq_walk),
        .cq_clear_i     (cq_walk_clear),
        .ar_valid_o     (ar_valid_o),
        .ar_ready_i     (ar_ready_i),
        .ar_o           (ar_o),
        .r_valid_i      (r_valid_i),
        .r_ready_o      (r_ready_o),
        .r_i            (r_i),
        .sq_page_valid_o(sq_page_valid),
        .sq_page_ready_i(sq_page_ready),
        .sq_page_o      (sq_page_op),
        .cq_page_valid_o(cq_page_valid),
        .cq_page_ready_i(cq_page_ready),
        .cq_page_o      (cq_page_op),
        .fatal_o        (fatal_o),
        .fatal_resp_o   (fatal_resp_o),
        .idle_o         (walk_idle)
    );
  end else begin : g_no_walk
    // Boot queues are always contiguous, so the read client stays quiet and
    // takes any stray beat
    assign ar_valid_o = 1'b0;
    assign ar_o = '0;
    assign r_ready_o = rst_ni;
    assign fatal_o = 1'b0;
    assign fatal_resp_o = AxiOkay;
    assign sq_page_valid = 1'b0;
    assign sq_page_op = '0;
    assign cq_page_valid = 1'b0;
    assign cq_page_op = '0;
    assign walk_idle = 1'b1;

    logic unused_walk;
    assign unused_walk = ^{sq_walk_valid, sq_walk, sq_walk_clear, cq_walk_valid, cq_walk,
                           cq_walk_clear, sq_page_ready, cq_page_ready, ar_ready_i, r_valid_i,
                           r_i};
  end

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  assign idle_o = sq_idle && cq_idle && walk_idle;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(db_stable_a, db_valid_i, db_ready_o, db_i)
  `HN_ASSERT_STABLE(evt_stable_a, evt_valid_o, evt_ready_i, evt_o)
  `HN_ASSERT_STABLE(ar_stable_a, ar_valid_o, ar_ready_i, ar_o)
  `HN_ASSERT(sq_evt_room_a, sq_evt_valid |-> sq_evt_push_ready)
  `HN_ASSERT(cq_evt_room_a, cq_evt_valid |-> cq_evt_push_ready)
  `HN_ASSERT_KNOWN(db_ready_known_a, db_ready_o)
  `HN_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)

endmodule
