// PI lane that streams passes over the data buffer, one line a cycle.
module hn_pi_lane
  import hn_pkg::*;
  import hn_pi_pkg::*;
#(
    parameter bit          Insert = 1'b1,
    parameter int unsigned IdW    = 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     abort_i,
    input  logic                     req_valid_i,
    output logic                     req_ready_o,
    input  hn_pi_lreq_t              req_i,
    input  logic        [   IdW-1:0] req_id_i,
    // landing state of the active pass: every line, or the lines below a bound
    input  logic                     land_all_i,
    input  logic                     land_fail_i,        // its data mover end was not ok
    input  logic                     land_line_valid_i,
    input  logic        [BufLineW:0] land_line_i,
    output logic        [   IdW-1:0] act_id_o,
    output logic                     buf_valid_o,
    input  logic                     buf_ready_i,
    output hn_buf_req_t              buf_o,
    input  logic                     buf_rsp_valid_i,
    input  hn_buf_rsp_t              buf_rsp_i,
    output logic                     res_valid_o,
    input  logic                     res_ready_i,
    output hn_pi_code_e              res_code_o,
    output logic        [   IdW-1:0] res_id_o,
    output logic                     busy_o,             // a pass has started
    output logic                     idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned StepDepth = 6;
  localparam int unsigned LineDepth = 6;  // reads in flight and lines waiting
  localparam int unsigned EventDepth = 4;
  localparam int unsigned LineCntW = $clog2(LineDepth + 1);
  localparam int unsigned EventCntW = $clog2(EventDepth + 1);
  localparam int unsigned HandleCntW = HandleW + 1;

  // ---------------------------------------------------------------------------
  // REQUEST HANDLES
  // ---------------------------------------------------------------------------
  // Results leave in request order, so the handles form a ring.
  hn_pi_param_t [NumHandles-1:0] params_q;
  logic [NumHandles-1:0][IdW-1:0] ids_q;
  logic [HandleW-1:0] ring_wr_q;
  logic [HandleW-1:0] ring_rd_q;
  logic [HandleCntW-1:0] ring_count_q;
  logic ring_room;
  logic seq_req_ready;
  logic accept;
  logic retire;

  assign ring_room = (ring_count_q != HandleCntW'(NumHandles));
  assign req_ready_o = seq_req_ready && ring_room;
  assign accept = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wr_q <= '0;
      ring_rd_q <= '0;
      ring_count_q <= '0;
    end else begin
      if (accept) ring_wr_q <= ring_wr_q + 1'b1;
      if (retire) ring_rd_q <= ring_rd_q + 1'b1;
      if (accept && !retire) ring_count_q <= ring_count_q + 1'b1;
      else if (retire && !accept) ring_count_q <= ring_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      params_q[ring_wr_q].insert <= Insert && req_i.insert;
      params_q[ring_wr_q].prchk <= req_i.prchk;
      params_q[ring_wr_q].pi_type <= req_i.pi_type;
      params_q[ring_wr_q].ilbrt <= req_i.ilbrt;
      params_q[ring_wr_q].lbat <= req_i.lbat;
      params_q[ring_wr_q].lbatm <= req_i.lbatm;
      ids_q[ring_wr_q] <= req_id_i;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic seq_step_valid;
  logic seq_take;
  hn_pi_step_t seq_step;
  logic seq_read;
  logic [BufLineW-1:0] seq_read_line;
  logic seq_busy;

  // A pass whose data mover end failed stops at its next line, before it reads or
  // writes it. An insert reads only once all its data has landed, so a failed one
  // writes nothing.
  logic seq_stop;

  hn_pi_seq #(
      .Insert(Insert)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .abort_i     (seq_stop),
      .req_valid_i (req_valid_i && ring_room),
      .req_ready_o (seq_req_ready),
      .req_i       (req_i),
      .handle_i    (ring_wr_q),
      .step_valid_o(seq_step_valid),
      .step_take_i (seq_take),
      .step_o      (seq_step),
      .read_o      (seq_read),
      .read_line_o (seq_read_line),
      .busy_o      (seq_busy)
  );

  // ---------------------------------------------------------------------------
  // BUFFER PORT
  // ---------------------------------------------------------------------------
  // A pending PI write goes ahead of the next read. Requests leave through a
  // register with a skid register behind it, so the grant of the buffer's bank
  // arbitration reaches no further than these two. Each read holds a line credit
  // until its step takes the line, so a returning line always finds room.
  logic port_valid_q;
  hn_buf_req_t port_q;
  logic skid_valid_q;
  hn_buf_req_t skid_q;
  logic port_open;
  logic write_want;
  logic landed;
  logic read_ok;
  logic load_read;
  logic load_write;
  logic load;
  hn_buf_req_t load_req;
  logic step_ready;
  logic [LineCntW-1:0] line_count_q;
  logic line_pop;

  logic event_valid;
  hn_pi_event_t event_head;
  logic event_issued_q;  // the head's write sits in the port or has gone
  logic event_written_q;

  // Lines of the active pass that the data mover has written. The active handle is
  // counted here, because the step's own handle passes through the stop.
  logic [HandleW-1:0] act_handle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) act_handle_q <= '0;
    else if (seq_take && seq_step.req_last) act_handle_q <= act_handle_q + 1'b1;
  end

  assign act_id_o = ids_q[act_handle_q];
  assign seq_stop = abort_i || (land_all_i && land_fail_i);
  assign landed = land_all_i || (!params_q[act_handle_q].insert && land_line_valid_i
                                 && ({1'b0, seq_read_line} < land_line_i));

  assign port_open = !skid_valid_q;
  assign write_want = Insert && event_valid && event_head.wr && !event_issued_q;
  assign read_ok = port_open && !write_want && landed && (line_count_q != LineCntW'(LineDepth));
  assign seq_take = seq_step_valid && step_ready && (!seq_read || read_ok);
  assign load_read = seq_take && seq_read;
  assign load_write = port_open && write_want;
  assign load = load_read || load_write;

  always_comb begin
    load_req = '0;
    if (load_write) begin
      load_req.we = 1'b1;
      load_req.line = event_head.line;
      load_req.wdata = event_head.wdata;
      load_req.den = event_head.den;
    end else begin
      load_req.line = seq_read_line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_q <= '0;
      skid_valid_q <= 1'b0;
      skid_q <= '0;
    end else if (!port_valid_q || buf_ready_i) begin
      port_valid_q <= skid_valid_q || load;
      if (skid_valid_q) port_q <= skid_q;
      else if (load) port_q <= load_req;
      skid_valid_q <= 1'b0;
    end else if (load) begin
      skid_valid_q <= 1'b1;
      skid_q <= load_req;
    end
  end

  assign buf_valid_o = port_valid_q;
  assign buf_o = port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_count_q <= '0;
    end else if (load_read && !line_pop) begin
      line_count_q <= line_count_q + 1'b1;
    end else if (line_pop && !load_read) begin
      line_count_q <= line_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // STEPS AND LINES
  // ---------------------------------------------------------------------------
  logic step_valid;
  hn_pi_step_t step_head;
  logic step_pop;
  logic line_valid;
  logic line_push_ready;
  logic [LineBits-1:0] line_head;
  // FIFO levels are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(StepDepth+1)-1:0] step_level;
  logic [$clog2(LineDepth+1)-1:0] line_level;
  logic [$clog2(EventDepth+1)-1:0] event_level;
  /* verilator lint_on UNUSEDSIGNAL */

  hn_fifo #(
      .Width($bits(hn_pi_step_t)),
      .Depth(StepDepth)
  ) u_step_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(seq_take),
      .push_ready_o(step_ready),
      .push_data_i (seq_step),
      .pop_valid_o (step_valid),
      .pop_ready_i (step_pop),
      .pop_data_o  (step_head),
      .level_o     (step_level)
  );

  hn_fifo #(
      .Width(LineBits),
      .Depth(LineDepth)
  ) u_line_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(buf_rsp_valid_i),
      .push_ready_o(line_push_ready),
      .push_data_i (buf_rsp_i.rdata),
      .pop_valid_o (line_valid),
      .pop_ready_i (line_pop),
      .pop_data_o  (line_head),
      .level_o     (line_level)
  );

  // ---------------------------------------------------------------------------
  // PIPELINE
  // ---------------------------------------------------------------------------
  logic event_room;
  logic event_reserve;
  logic event_push;
  hn_pi_event_t event_new;
  logic event_push_ready;
  logic event_pop;
  logic pass_busy;
  logic [EventCntW-1:0] event_count_q;  // reserved in the pipeline or queued

  assign event_room = (event_count_q != EventCntW'(EventDepth));

  hn_pi_pass #(
      .Insert(Insert)
  ) u_pass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_valid_i   (step_valid),
      .step_pop_o     (step_pop),
      .step_i         (step_head),
      .line_valid_i   (line_valid),
      .line_pop_o     (line_pop),
      .line_i         (line_head),
      .event_room_i   (event_room),
      .event_reserve_o(event_reserve),
      .params_i       (params_q),
      .event_valid_o  (event_push),
      .event_o        (event_new),
      .busy_o         (pass_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_count_q <= '0;
    end else if (event_reserve && !event_pop) begin
      event_count_q <= event_count_q + 1'b1;
    end else if (event_pop && !event_reserve) begin
      event_count_q <= event_count_q - 1'b1;
    end
  end

  hn_fifo #(
      .Width($bits(hn_pi_event_t)),
      .Depth(EventDepth)
  ) u_event_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(event_push),
      .push_ready_o(event_push_ready),
      .push_data_i (event_new),
      .pop_valid_o (event_valid),
      .pop_ready_i (event_pop),
      .pop_data_o  (event_head),
      .level_o     (event_level)
  );

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  // A result leaves once the writes queued before it are granted.
  logic written;

  assign written = !event_head.wr || event_written_q;
  assign res_valid_o = event_valid && event_head.res && written;
  assign res_code_o = event_head.code;
  assign res_id_o = ids_q[ring_rd_q];
  assign retire = res_valid_o && res_ready_i;
  assign event_pop = event_valid && written && (!event_head.res || res_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_issued_q  <= 1'b0;
      event_written_q <= 1'b0;
    end else if (event_pop) begin
      event_issued_q  <= 1'b0;
      event_written_q <= 1'b0;
    end else begin
      if (load_write) event_issued_q <= 1'b1;
      if (port_valid_q && port_q.we && buf_ready_i) event_written_q <= 1'b1;
    end
  end

  assign busy_o = seq_busy;
  assign idle_o = (ring_count_q == '0) && !seq_busy && !port_valid_q && !skid_valid_q
                && (line_count_q == '0)
                && !step_valid && !pass_busy && !event_valid;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(buf_stable_a, buf_valid_o, buf_ready_i, buf_o)
  `HN_ASSERT_STABLE(res_stable_a, res_valid_o, res_ready_i, {res_code_o, res_id_o})
  `HN_ASSERT_STABLE(req_stable_a, req_valid_i, req_ready_o, {req_i, req_id_i})
  `HN_ASSERT(line_room_a, buf_rsp_valid_i |-> line_push_ready)
  `HN_ASSERT(rsp_for_read_a, buf_rsp_valid_i |-> (line_count_q != '0))
  `HN_ASSERT(event_room_a, event_push |-> event_push_ready)
  if (!Insert) begin : g_read_only
    `HN_ASSERT(reads_only_a, buf_valid_o |-> !buf_o.we)
  end
  `HN_ASSERT(result_in_order_a, res_valid_o |-> (event_head.handle == ring_rd_q))
  `HN_ASSERT(result_has_request_a, res_valid_o |-> (ring_count_q != '0))
  `HN_ASSERT(write_is_head_a, port_valid_q && port_q.we |-> event_valid && event_head.wr)
  `HN_ASSERT(skid_write_is_head_a, skid_valid_q && skid_q.we |-> event_valid && event_head.wr)
  `HN_ASSERT(skid_behind_port_a, skid_valid_q |-> port_valid_q)
  `HN_ASSERT(read_landed_a, load_read |-> landed)
  `HN_ASSERT(active_handle_a, seq_step_valid |-> (seq_step.handle == act_handle_q))
  `HN_ASSERT(line_count_range_a, line_count_q <= LineCntW'(LineDepth))
  `HN_ASSERT(event_count_range_a, event_count_q <= EventCntW'(EventDepth))
  `HN_ASSERT_KNOWN(buf_valid_known_a, buf_valid_o)
  `HN_ASSERT_KNOWN(res_valid_known_a, res_valid_o)
  `HN_COVER(port_write_waits_c, buf_valid_o && buf_o.we && !buf_ready_i)
  `HN_COVER(skid_used_c, skid_valid_q)
  `HN_COVER(read_waits_landing_c, seq_step_valid && seq_read && !landed)
  `HN_COVER(stopped_by_data_mover_c, seq_step_valid && !abort_i && land_all_i && land_fail_i)
  `HN_COVER(lines_full_c, line_count_q == LineCntW'(LineDepth))
  `HN_COVER(ring_full_c, !ring_room)

endmodule
