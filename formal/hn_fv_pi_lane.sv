// Proof harness of one PI lane against the lane model of the engine proof.
`ifndef HN_FV_PI_INSERT
`define HN_FV_PI_INSERT 1'b1
`endif

module hn_fv_pi_lane
  import hn_pkg::*;
  import hn_pi_pkg::*;
#(
    parameter bit          Insert     = `HN_FV_PI_INSERT,
    parameter int unsigned GrantBound = 1,  // fair port: a grant within this many cycles
    parameter int unsigned LineBound  = 1   // and a read answered in every this many
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input logic              req_valid_i,
    input hn_pi_lreq_t       req_i,
    input logic        [2:0] req_id_i,

    input logic                buf_ready_i,
    input logic                rsp_valid_i,
    input logic [LineBits-1:0] rdata_i,
    input logic                res_ready_i,

    // landing reports and data mover ends, by handle
    input logic [NumHandles-1:0] land_rep_i,
    input logic [  BufLineW:0] land_line_i,
    input logic [NumHandles-1:0] land_end_i,
    input logic                  land_fail_i,
    input logic                  land_hide_i,  // the bound is not shown this cycle
    input logic                  fail_free_i   // what the failure input shows before the end
);
  `include "hn_fv_assert.svh"

  localparam int unsigned IdW = 3;
  localparam int unsigned CntW = 4;
  localparam int unsigned WaitW = 8;
  localparam int unsigned StepDepth = 6;
  localparam int unsigned EventDepth = 4;
  // Lines of the longest request of the harness: one block of 512 data bytes and
  // 16 metadata bytes, from any dword of a line
  localparam int unsigned MaxLines = 18;
  localparam int unsigned LineGap = (GrantBound > LineBound) ? GrantBound : LineBound;
  // Cycles a lane that holds a request goes without offering a result, with a
  // fair port and output: every line read, a second step on up to two lines and
  // two PI writes at the pace of the port, the last line, then the three
  // pipeline stages, the step and event queues and the output
  localparam int unsigned ResultBound = (MaxLines + 4) * LineGap + LineBound + 8;

  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  logic req_ready;
  logic buf_valid;
  hn_buf_req_t buf_req;
  hn_buf_rsp_t buf_rsp;
  logic res_valid;
  hn_pi_code_e res_code;
  logic [IdW-1:0] res_id;
  logic busy;
  logic idle;
  logic [IdW-1:0] act_id;
  logic [HandleW-1:0] act;
  logic lane_land_all;
  logic lane_land_fail;
  logic lane_line_valid;
  logic [BufLineW:0] lane_line;

  assign buf_rsp.rdata = rdata_i;

  hn_pi_lane #(
      .Insert(Insert),
      .IdW   (IdW)
  ) u_lane (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready),
      .req_i          (req_i),
      .req_id_i       (req_id_i),
      .land_all_i       (lane_land_all),
      .land_fail_i      (lane_land_fail),
      .land_line_valid_i(lane_line_valid),
      .land_line_i      (lane_line),
      .act_id_o         (act_id),
      .buf_valid_o    (buf_valid),
      .buf_ready_i    (buf_ready_i),
      .buf_o          (buf_req),
      .buf_rsp_valid_i(rsp_valid_i),
      .buf_rsp_i      (buf_rsp),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready_i),
      .res_code_o     (res_code),
      .res_id_o       (res_id),
      .busy_o         (busy),
      .idle_o         (idle)
  );

  // ---------------------------------------------------------------------------
  // SHADOW
  // ---------------------------------------------------------------------------
  // Requests in order of acceptance, as the lane model keeps them
  logic first_q = 1'b1;
  logic accept;
  logic start;
  logic retire;
  logic [NumHandles-1:0][IdW-1:0] ids_q;
  logic [NumHandles-1:0] doomed_q;  // waited through a reset
  logic [NumHandles-1:0] seen_q;  // met a reset, started or not
  logic [HandleW-1:0] wr_q;
  logic [HandleW-1:0] rd_q;
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] started_q;  // requests from rd_q on whose first step was taken
  logic [CntW-1:0] place[NumHandles];

  assign accept = req_valid_i && req_ready;
  assign start = u_lane.u_seq.step_take_i && u_lane.u_seq.step_o.req_first;
  assign retire = res_valid && res_ready_i;

  always_comb begin
    for (int h = 0; h < NumHandles; h++) place[h] = CntW'(HandleW'(h - 32'(rd_q)));
  end

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ids_q <= '0;
      doomed_q <= '0;
      seen_q <= '0;
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
      started_q <= '0;
    end else begin
      for (int h = 0; h < NumHandles; h++) begin
        if (abort_i && (place[h] < count_q)) begin
          seen_q[h] <= 1'b1;
          if (place[h] >= started_q) doomed_q[h] <= 1'b1;
        end
      end
      if (accept) begin
        ids_q[wr_q] <= req_id_i;
        doomed_q[wr_q] <= abort_i;
        seen_q[wr_q] <= abort_i;
        wr_q <= wr_q + 1'b1;
      end
      if (retire) rd_q <= rd_q + 1'b1;
      count_q <= count_q + CntW'(accept) - CntW'(retire);
      started_q <= started_q + CntW'(start) - CntW'(retire);
    end
  end

  // Landing state of each handle's request: the data mover's end and the highest
  // line bound reported. The lane sees the state of its active handle.
  logic [NumHandles-1:0] all_q;
  logic [NumHandles-1:0] fail_q;
  logic [NumHandles-1:0] shown_q;  // a bound has been reported
  logic [NumHandles-1:0] insert_q;
  logic [BufLineW:0] bound_q[NumHandles];
  logic [BufLineW:0] last_line_q[NumHandles];  // end of the request's lines
  logic [NumHandles-1:0] live;
  logic [NumHandles-1:0] stopped;  // its end came in failed
  logic [BufLineW:0] req_last_line;

  assign stopped = all_q & fail_q;

  always_comb begin
    for (int h = 0; h < NumHandles; h++) live[h] = place[h] < count_q;
  end

  // One block with its metadata, from the request's first byte
  assign req_last_line = (BufLineW + 1)'((32'(req_i.buf_addr) + 512 + 8 * 32'(req_i.md_units) + 31) /
                                         32);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      all_q <= '0;
      fail_q <= '0;
      shown_q <= '0;
      insert_q <= '0;
      for (int h = 0; h < NumHandles; h++) begin
        bound_q[h] <= '0;
        last_line_q[h] <= '0;
      end
    end else begin
      if (retire) begin
        all_q[rd_q] <= 1'b0;
        fail_q[rd_q] <= 1'b0;
        shown_q[rd_q] <= 1'b0;
        bound_q[rd_q] <= '0;
      end
      if (accept) begin
        insert_q[wr_q] <= Insert && req_i.insert;
        last_line_q[wr_q] <= req_last_line;
      end
      for (int h = 0; h < NumHandles; h++) begin
        if (land_end_i[h]) begin
          all_q[h] <= 1'b1;
          fail_q[h] <= land_fail_i;
        end
        if (land_rep_i[h]) begin
          shown_q[h] <= 1'b1;
          bound_q[h] <= land_line_i;
        end
      end
    end
  end

  assign act = u_lane.act_handle_q;
  assign lane_land_all = all_q[act];
  assign lane_land_fail = all_q[act] ? fail_q[act] : fail_free_i;
  assign lane_line_valid = shown_q[act] && !land_hide_i;
  assign lane_line = bound_q[act];

  // Inputs and outputs of the cycle before
  logic abort_q;
  logic idle_q;
  logic offer_q;  // a buffer request was on offer and not taken
  logic skid_read_q;  // a read waited in the skid register
  logic res_held_q;  // a result was on offer and not taken
  hn_pi_code_e res_code_q;
  logic [IdW-1:0] res_id_q;
  logic [CntW-1:0] reads_q;  // reads granted and not yet answered

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      idle_q <= 1'b0;
      offer_q <= 1'b0;
      skid_read_q <= 1'b0;
      res_held_q <= 1'b0;
      res_code_q <= PiPass;
      res_id_q <= '0;
      reads_q <= '0;
    end else begin
      abort_q <= abort_i;
      idle_q <= idle;
      offer_q <= buf_valid && !buf_ready_i;
      skid_read_q <= u_lane.skid_valid_q && !u_lane.skid_q.we;
      res_held_q <= res_valid && !res_ready_i;
      res_code_q <= res_code;
      res_id_q <= res_id;
      reads_q <= reads_q + CntW'(buf_valid && buf_ready_i && !buf_req.we) - CntW'(rsp_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  `HN_FV_ASSUME(reset_first_m, !first_q || !rst_ni)
  `HN_FV_ASSUME(reset_once_m, first_q || !$past(rst_ni) || rst_ni)

  // A data abort ends only while the lane is idle, as the engine's does
  `HN_FV_ASSUME(abort_held_m, first_q || !abort_q || abort_i || (idle_q && idle))

  // A request is held until taken. It is one block of 512 bytes with 8 or 16
  // metadata bytes, from any dword of the buffer's first 256 bytes, and checks
  // or inserts as the engine asks the lane to.
  `HN_FV_ASSUME(req_stable_m, first_q || !$past(rst_ni && req_valid_i && !req_ready) ||
                              (req_valid_i && (req_i == $past(req_i)) &&
                               (req_id_i == $past(req_id_i))))
  `HN_FV_ASSUME(req_shape_m, !req_valid_i || ((req_i.lbads == '0) && (req_i.blocks == RecW'(1)) &&
                                              ((req_i.md_units == MdUnitW'(1)) ||
                                               (req_i.md_units == MdUnitW'(2))) &&
                                              (req_i.buf_addr[BufAddrW-1:8] == '0) &&
                                              (req_i.buf_addr[1:0] == '0) &&
                                              (req_i.first_block[BlkW-1:1] == '0) &&
                                              (req_i.pi_type != 2'd0) && (req_i.ilbrt[31:2] == '0) &&
                                              (req_i.lbat[15:2] == '0) && (req_i.lbatm[15:2] == '0) &&
                                              (Insert || !req_i.insert)))

  // The data mover reports the bursts of a request in order, each bound within
  // the request's lines, and ends the request once, after its last report. A
  // report or an end may come in any cycle from the request's acceptance on,
  // during a reset too.
  `HN_FV_ASSUME(land_one_report_m, (land_rep_i & (land_rep_i - 1'b1)) == '0)
  for (genvar h = 0; h < NumHandles; h++) begin : g_land_env
    logic taken;
    logic [BufLineW:0] last_line;

    assign taken = accept && (wr_q == HandleW'(h));
    assign last_line = taken ? req_last_line : last_line_q[h];

    `HN_FV_ASSUME(land_owned_m, !(land_rep_i[h] || land_end_i[h]) ||
                                (live[h] && !(retire && (rd_q == HandleW'(h)))) || taken)
    `HN_FV_ASSUME(land_end_once_m, !land_end_i[h] || !all_q[h])
    `HN_FV_ASSUME(land_rep_before_end_m, !land_rep_i[h] || !all_q[h])
    `HN_FV_ASSUME(land_rep_order_m, !land_rep_i[h] ||
                                    ((land_line_i >= bound_q[h]) && (land_line_i <= last_line) &&
                                     (land_line_i != '0)))
  end

  // Reads are answered in order, at least a cycle after their grant
  `HN_FV_ASSUME(rsp_m, !rsp_valid_i || (reads_q != '0))

  // The checks of a block, cut from the proof, end with one of their own codes
  `HN_FV_ASSUME(check_code_m, (u_lane.u_pass.c_code <= PiRefErr) &&
                              (u_lane.u_pass.o_code <= PiRefErr))

`ifdef HN_FV_PI_COVER
  // The cover tasks reach a whole pass sooner with a prompt port and output and
  // one extended layout at the buffer's start
  `HN_FV_ASSUME(cover_prompt_m, buf_ready_i && res_ready_i && (rsp_valid_i == (reads_q != '0)) &&
                                (!req_valid_i || ((req_i.buf_addr == '0) && req_i.ext &&
                                                  (req_i.md_units == MdUnitW'(1)) &&
                                                  (req_i.first_block == '0))))

  // and with the first request whole when the lane takes it, no data mover
  // failure and every reported bound shown
  logic taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) taken_q <= 1'b0;
    else if (accept) taken_q <= 1'b1;
  end

  `HN_FV_ASSUME(cover_land_m, (!accept || taken_q || land_end_i[wr_q]) && !land_fail_i &&
                              !fail_free_i && !land_hide_i)
`endif

`ifdef HN_FV_FAIR
  // Fair port and output for the progress check
  logic [WaitW-1:0] grant_wait_q;
  logic [WaitW-1:0] line_wait_q;
  logic [WaitW-1:0] res_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wait_q <= '0;
      line_wait_q <= '0;
      res_wait_q <= '0;
    end else begin
      grant_wait_q <= (buf_valid && !buf_ready_i) ? grant_wait_q + 1'b1 : '0;
      line_wait_q <= ((reads_q != '0) && !rsp_valid_i) ? line_wait_q + 1'b1 : '0;
      res_wait_q <= (res_valid && !res_ready_i) ? res_wait_q + 1'b1 : '0;
    end
  end

  `HN_FV_ASSUME(grant_m, !buf_valid || (32'(grant_wait_q) + 1 < GrantBound) || buf_ready_i)
  `HN_FV_ASSUME(line_m, (reads_q == '0) || (32'(line_wait_q) + 1 < LineBound) || rsp_valid_i)
  `HN_FV_ASSUME(res_take_m, !res_valid || (32'(res_wait_q) + 1 < GrantBound) || res_ready_i)

  // Prompt landing: each request's data is whole when the lane takes it
  `HN_FV_ASSUME(land_prompt_m, !accept || land_end_i[wr_q])
`endif

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Results leave one per request, in order of acceptance, each after its pass
  // has started, and stay on offer unchanged until taken
  `HN_FV_ASSERT(lane_ready_a, !rst_ni || !req_ready || (32'(count_q) < NumHandles))
  `HN_FV_ASSERT(lane_start_a, !rst_ni || !start || (started_q < count_q))
  `HN_FV_ASSERT(lane_result_a, !rst_ni || !res_valid ||
                               ((started_q != '0) && (res_id == ids_q[rd_q])))
  `HN_FV_ASSERT(lane_held_a, !rst_ni || !res_held_q ||
                             (res_valid && (res_code == res_code_q) && (res_id == res_id_q)))

  // A request that waited through a reset ends aborted, one that met none is not
  // aborted, and every code is one of the lane's
  `HN_FV_ASSERT(lane_code_a, !rst_ni || !res_valid ||
                             ((res_code <= PiAborted) &&
                              (!doomed_q[rd_q] || (res_code == PiAborted)) &&
                              (seen_q[rd_q] || stopped[rd_q] || (res_code != PiAborted))))

  // After a reset starts no line read is issued, other than one that waited on
  // offer or behind it in the skid register, and the port reads only on the
  // checking lane
  `HN_FV_ASSERT(lane_no_read_a, !rst_ni || !abort_q || !buf_valid || buf_req.we || offer_q ||
                                skid_read_q)
  `HN_FV_ASSERT(lane_no_load_a, !rst_ni || !abort_i || !u_lane.load_read)
  `HN_FV_ASSERT(lane_read_only_a, !rst_ni || Insert || !buf_valid || !buf_req.we)

  `HN_FV_ASSERT(lane_idle_a, !rst_ni || !idle || (count_q == '0))

  // A line is read only below a bound reported for its request, or once the
  // request's end is in, and an inserting request reads only after its end
  logic [HandleW-1:0] read_handle;
  logic [BufLineW:0] read_line;

  assign read_handle = u_lane.seq_step.handle;
  assign read_line = {1'b0, u_lane.seq_read_line};

  `HN_FV_ASSERT(lane_read_landed_a, !rst_ni || !u_lane.load_read || all_q[read_handle] ||
                                    (!insert_q[read_handle] && (read_line < bound_q[read_handle])))

  // The landing state asked for is the active request's
  `HN_FV_ASSERT(lane_act_a, !rst_ni || !u_lane.seq_step_valid ||
                            ((u_lane.seq_step.handle == act) && live[act] && (act_id == ids_q[act])))

  // The event queue never drops an event
  `HN_FV_ASSERT(lane_event_room_a, !rst_ni || !u_lane.event_push || u_lane.event_push_ready)

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // Every accepted request stands in the setup register, as the active pass or
  // as its last step on its way to a result, and those ends are in order.
  hn_pi_step_t step_word[StepDepth];
  logic [StepDepth-1:0] step_used;
  logic [CntW-1:0] step_pos[StepDepth];
  hn_pi_event_t event_word[EventDepth];
  logic [EventDepth-1:0] event_used;
  logic [CntW-1:0] event_pos[EventDepth];
  hn_pi_step_t pipe_step[3];
  logic [2:0] pipe_valid;

  always_comb begin
    for (int k = 0; k < StepDepth; k++) begin
      step_word[k] = u_lane.u_step_fifo.mem_q[k];
      step_pos[k] = CntW'((k + StepDepth - 32'(u_lane.u_step_fifo.rd_ptr_q)) % StepDepth);
      step_used[k] = step_pos[k] < CntW'(u_lane.u_step_fifo.level_q);
    end
    for (int k = 0; k < EventDepth; k++) begin
      event_word[k] = u_lane.u_event_fifo.mem_q[k];
      event_pos[k] = CntW'((k + EventDepth - 32'(u_lane.u_event_fifo.rd_ptr_q)) % EventDepth);
      event_used[k] = event_pos[k] < CntW'(u_lane.u_event_fifo.level_q);
    end
    pipe_step[0] = u_lane.u_pass.p3_step_q;
    pipe_step[1] = u_lane.u_pass.p2_step_q;
    pipe_step[2] = u_lane.u_pass.p1_step_q;
    pipe_valid = {u_lane.u_pass.p1_valid_q, u_lane.u_pass.p2_valid_q, u_lane.u_pass.p3_valid_q};
  end

  // Ends in order: queued results, the pipeline from its last stage, the step
  // queue, then the active pass and the setup register
  logic [CntW-1:0] events_res;  // results in the event queue
  logic [CntW-1:0] pipe_ends;
  logic [CntW-1:0] step_ends;
  logic [CntW-1:0] pipe_events;
  logic [CntW-1:0] pipe_before[3];  // ends in the stages ahead of stage k
  logic [CntW-1:0] step_before[StepDepth];  // ends in the step queue ahead of entry k

  always_comb begin
    events_res = '0;
    for (int k = 0; k < EventDepth; k++) begin
      if (event_used[k] && event_word[k].res) events_res = events_res + 1'b1;
    end
    pipe_ends = '0;
    pipe_events = '0;
    for (int k = 0; k < 3; k++) begin
      pipe_before[k] = pipe_ends;
      if (pipe_valid[k] && pipe_step[k].req_last) pipe_ends = pipe_ends + 1'b1;
      if (pipe_valid[k] && pipe_step[k].event_out) pipe_events = pipe_events + 1'b1;
    end
    step_ends = '0;
    for (int k = 0; k < StepDepth; k++) begin
      step_before[k] = '0;
      for (int j = 0; j < StepDepth; j++) begin
        if (step_used[j] && (step_pos[j] < step_pos[k]) && step_word[j].req_last) begin
          step_before[k] = step_before[k] + 1'b1;
        end
      end
      if (step_used[k] && step_word[k].req_last) step_ends = step_ends + 1'b1;
    end
  end

  logic [CntW-1:0] in_flight;  // ends past the sequencer

  assign in_flight = events_res + pipe_ends + step_ends;

  `HN_FV_ASSERT(inv_ring_a, !rst_ni ||
                            ((count_q == CntW'(u_lane.ring_count_q)) && (rd_q == u_lane.ring_rd_q) &&
                             (wr_q == u_lane.ring_wr_q) && (wr_q == rd_q + HandleW'(count_q)) &&
                             (32'(count_q) <= NumHandles) &&
                             (count_q == in_flight + CntW'(u_lane.u_seq.act_q) +
                              CntW'(u_lane.u_seq.setup_valid_q)) &&
                             (started_q == in_flight + CntW'(u_lane.u_seq.act_q &&
                                                            !u_lane.u_seq.first_q))))
  for (genvar h = 0; h < NumHandles; h++) begin : g_handle
    // Landing state of a handle in use is its request's, and an unused one has none
    `HN_FV_ASSERT(inv_land_a, !rst_ni || (live[h] ? (insert_q[h] == u_lane.params_q[h].insert) :
                                          (!all_q[h] && !shown_q[h] && (bound_q[h] == '0))))
    `HN_FV_ASSERT(inv_ids_a, !rst_ni || (place[h] >= count_q) || (u_lane.ids_q[h] == ids_q[h]))
    // A request that waited through a reset has not started while the reset
    // holds, or has taken its one step
    `HN_FV_ASSERT(inv_doomed_a, !rst_ni || (place[h] >= count_q) || !doomed_q[h] ||
                                (place[h] < in_flight) ||
                                ((place[h] >= started_q) && (abort_q || first_q)))
  end
  `HN_FV_ASSERT(inv_seq_a, !rst_ni ||
                           ((!u_lane.u_seq.act_q ||
                             (u_lane.u_seq.geom_q.handle == HandleW'(rd_q + HandleW'(in_flight)))) &&
                            (!u_lane.u_seq.setup_valid_q ||
                             (u_lane.u_seq.setup_q.handle ==
                              HandleW'(rd_q + HandleW'(in_flight) + HandleW'(u_lane.u_seq.act_q)))) &&
                            (!u_lane.u_seq.act_q || !u_lane.u_seq.first_q ||
                             u_lane.u_seq.newline_q) &&
                            (u_lane.act_handle_q == HandleW'(rd_q + HandleW'(in_flight)))))

  // Queued results, in order, with a lane code
  for (genvar k = 0; k < EventDepth; k++) begin : g_event
    logic [CntW-1:0] ahead;
    logic [HandleW-1:0] handle;

    always_comb begin
      ahead = '0;
      for (int j = 0; j < EventDepth; j++) begin
        if (event_used[j] && (event_pos[j] < event_pos[k]) && event_word[j].res) ahead = ahead + 1'b1;
      end
    end
    assign handle = event_word[k].handle;

    `HN_FV_ASSERT(inv_event_a, !rst_ni || !event_used[k] || !event_word[k].res ||
                               ((handle == HandleW'(rd_q + HandleW'(ahead))) &&
                                (event_word[k].code <= PiAborted) &&
                                (!doomed_q[handle] || (event_word[k].code == PiAborted)) &&
                                (seen_q[handle] || stopped[handle] || (event_word[k].code != PiAborted))))
  end

  // Steps in the pipeline and the step queue. Each belongs to the started
  // request of the next end, a stopped step is an end without a line, and a
  // request that waited through a reset has only that step.
  function automatic logic step_ok(input hn_pi_step_t step, input logic [HandleW-1:0] handle,
                                   input logic doomed, input logic seen);
    return (step.handle == handle) && (!step.aborted || (step.req_last && step.noline && seen)) &&
        (!step.req_last || step.event_out) && (!doomed || (step.aborted && step.req_first));
  endfunction

  for (genvar k = 0; k < 3; k++) begin : g_pipe
    logic [CntW-1:0] order;  // place of its request
    logic [HandleW-1:0] handle;

    assign order = events_res + pipe_before[k];
    assign handle = HandleW'(rd_q + HandleW'(order));

    `HN_FV_ASSERT(inv_pipe_a, !rst_ni || !pipe_valid[k] ||
                              (step_ok(pipe_step[k], handle, doomed_q[handle],
                                       seen_q[handle] || stopped[handle]) &&
                               (order < started_q)))
  end
  for (genvar k = 0; k < StepDepth; k++) begin : g_step
    logic [CntW-1:0] order;
    logic [HandleW-1:0] handle;

    assign order = events_res + pipe_ends + step_before[k];
    assign handle = HandleW'(rd_q + HandleW'(order));

    `HN_FV_ASSERT(inv_step_a, !rst_ni || !step_used[k] ||
                              (step_ok(step_word[k], handle, doomed_q[handle],
                                       seen_q[handle] || stopped[handle]) &&
                               (order < started_q)))
  end

  // The code built up over a request, and room for every event on its way
  `HN_FV_ASSERT(inv_fail_a, !rst_ni || (u_lane.u_pass.fail_q <= PiRefErr))
  `HN_FV_ASSERT(inv_event_count_a, !rst_ni ||
                                   ((CntW'(u_lane.event_count_q) ==
                                     CntW'(u_lane.u_event_fifo.level_q) + pipe_events) &&
                                    (32'(u_lane.event_count_q) <= EventDepth)))
  `HN_FV_ASSERT(inv_queue_ptrs_a, !rst_ni ||
                                  ((32'(u_lane.u_step_fifo.level_q) <= StepDepth) &&
                                   (32'(u_lane.u_step_fifo.rd_ptr_q) < StepDepth) &&
                                   (32'(u_lane.u_step_fifo.wr_ptr_q) ==
                                    (32'(u_lane.u_step_fifo.rd_ptr_q) +
                                     32'(u_lane.u_step_fifo.level_q)) % StepDepth) &&
                                   (32'(u_lane.u_event_fifo.level_q) <= EventDepth) &&
                                   (u_lane.u_event_fifo.wr_ptr_q ==
                                    u_lane.u_event_fifo.rd_ptr_q +
                                    2'(u_lane.u_event_fifo.level_q))))

  // An offered write is the head event's, and the written flags follow it
  `HN_FV_ASSERT(inv_write_a, !rst_ni ||
                             ((!u_lane.event_written_q || u_lane.event_issued_q) &&
                              (!u_lane.event_issued_q || (u_lane.event_valid && u_lane.event_head.wr)) &&
                              (!(u_lane.port_valid_q && u_lane.port_q.we) ||
                               (u_lane.event_issued_q && !u_lane.event_written_q)) &&
                              (!(u_lane.skid_valid_q && u_lane.skid_q.we) ||
                               (u_lane.event_issued_q && !u_lane.event_written_q &&
                                !(u_lane.port_valid_q && u_lane.port_q.we))) &&
                              (!u_lane.skid_valid_q || u_lane.port_valid_q)))

  // ---------------------------------------------------------------------------
  // PROGRESS
  // ---------------------------------------------------------------------------
  // Cycles the lane has held a request without offering a result
  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else wait_q <= ((count_q != '0) && !res_valid) ? wait_q + 1'b1 : '0;
  end

`ifdef HN_FV_FAIR
  `HN_FV_ASSERT(lane_progress_a, !rst_ni || (32'(wait_q) < ResultBound))
`endif

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  `HN_FV_COVER(lane_result_c, rst_ni && retire && (res_code != PiAborted))
  `HN_FV_COVER(lane_two_c, rst_ni && retire && (rd_q == 1'b1))
  `HN_FV_COVER(lane_aborted_c, rst_ni && retire && doomed_q[rd_q])
  `HN_FV_COVER(lane_stopped_c, rst_ni && retire && !doomed_q[rd_q] && (res_code == PiAborted))
  `HN_FV_COVER(lane_early_read_c, rst_ni && u_lane.load_read && !all_q[read_handle])

  logic unused;
  assign unused = ^{busy, buf_req.line, buf_req.wdata, buf_req.den};

endmodule
