// Random legal traffic on the PI engine harness, checked by its shadow and assertions.
module tb_hn_fv_pi;
  import hn_pkg::*;
  import hn_pi_pkg::*;
  import hn_fv_pi_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam int unsigned DrainCycles = 4000;
  localparam int unsigned GrantBound = 1;  // as in the lane proof
  localparam int unsigned LineBound = 1;
  localparam int unsigned MaxLines = 18;
  localparam int unsigned LineGap = (GrantBound > LineBound) ? GrantBound : LineBound;
  localparam int unsigned ResultBound = (MaxLines + 4) * LineGap + LineBound + 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic data_abort = 1'b1;  // raised from rst_ni until the first handshakes end

  logic xfer_in_valid = 1'b0;
  logic xfer_in_ready;
  hn_xfer_t xfer_in = '0;
  logic xfer_out_valid;
  logic xfer_out_ready = 1'b0;
  hn_xfer_t xfer_out;
  logic ddone_in_valid = 1'b0;
  logic ddone_in_ready;
  hn_data_done_t ddone_in = '0;
  logic land_valid = 1'b0;
  logic [PiSlotW-1:0] land_slot = '0;
  logic [BufLineW:0] land_line = '0;
  logic ddone_out_valid;
  logic ddone_out_ready = 1'b0;
  hn_data_done_t ddone_out;
  logic tb_buf_valid;
  logic tb_buf_ready = 1'b0;
  hn_buf_req_t tb_buf;
  logic tb_rsp_valid = 1'b0;
  logic [LineBits-1:0] tb_rdata = '0;
  logic fb_buf_valid;
  logic fb_buf_ready = 1'b0;
  hn_buf_req_t fb_buf;
  logic fb_rsp_valid = 1'b0;
  logic [LineBits-1:0] fb_rdata = '0;
  logic idle;
  logic fair = 1'b0;

  always #5 clk = !clk;

  hn_fv_pi u_fv (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .data_abort_i  (data_abort),
      .xfer_valid_i  (xfer_in_valid),
      .xfer_ready_o  (xfer_in_ready),
      .xfer_i        (xfer_in),
      .xfer_valid_o  (xfer_out_valid),
      .xfer_ready_i  (xfer_out_ready),
      .xfer_o        (xfer_out),
      .ddone_valid_i (ddone_in_valid),
      .ddone_ready_o (ddone_in_ready),
      .ddone_i       (ddone_in),
      .land_valid_i  (land_valid),
      .land_slot_i   (land_slot),
      .land_line_i   (land_line),
      .ddone_valid_o (ddone_out_valid),
      .ddone_ready_i (ddone_out_ready),
      .ddone_o       (ddone_out),
      .tb_buf_valid_o(tb_buf_valid),
      .tb_buf_ready_i(tb_buf_ready),
      .tb_buf_o      (tb_buf),
      .tb_rsp_valid_i(tb_rsp_valid),
      .tb_rdata_i    (tb_rdata),
      .fb_buf_valid_o(fb_buf_valid),
      .fb_buf_ready_i(fb_buf_ready),
      .fb_buf_o      (fb_buf),
      .fb_rsp_valid_i(fb_rsp_valid),
      .fb_rdata_i    (fb_rdata),
      .idle_o        (idle)
  );

  // The shadow as packed vectors for the checker
  hn_fv_id_e [NumIds-1:0] states;
  hn_fv_kind_e [NumIds-1:0] kinds;
  logic [NumIds-1:0] to_hosts;
  logic [NumIds-1:0] landeds;
  logic [NumIds-1:0][BufLineW:0] bounds;
  logic [NumIds-1:0] reporteds;
  logic [NumIds-1:0] in_dds;
  logic [PiSlots-1:0] slot_landeds;
  hn_done_e [PiSlots-1:0] slot_dones;
  hn_status_t [PiSlots-1:0] slot_statuses;
  logic [NumIds-1:0] laneds;
  logic [NumIds-1:0] starteds;
  logic [NumIds-1:0] doomeds;
  hn_done_e [NumIds-1:0] back_dones;
  hn_status_t [NumIds-1:0] back_statuses;
  logic [NumIds-1:0][IdW-1:0] tickets;
  logic [PiSlots-1:0][IdW-1:0] owners;

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      states[i] = u_fv.state_q[i];
      kinds[i] = u_fv.kind_q[i];
      to_hosts[i] = u_fv.to_host_q[i];
      landeds[i] = u_fv.landed_q[i];
      bounds[i] = u_fv.bound_q[i];
      reporteds[i] = u_fv.reported_q[i];
      in_dds[i] = u_fv.in_dd[i];
      laneds[i] = u_fv.laned_q[i];
      starteds[i] = u_fv.started_q[i];
      doomeds[i] = u_fv.doomed_q[i];
      back_dones[i] = u_fv.back_done_q[i];
      back_statuses[i] = u_fv.back_status_q[i];
      tickets[i] = u_fv.ticket_q[i];
    end
    for (int s = 0; s < PiSlots; s++) begin
      owners[s] = u_fv.owner_q[s];
      slot_landeds[s] = u_fv.u_pi.landed_q[s];
      slot_dones[s] = u_fv.u_pi.outcome_q[s].done;
      slot_statuses[s] = u_fv.u_pi.outcome_q[s].status;
    end
  end

  hn_fv_pi_sim #(
      .ResultBound(ResultBound)
  ) u_sva (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .abort_i        (data_abort),
      .state_i        (states),
      .kind_i         (kinds),
      .to_host_i      (to_hosts),
      .landed_i       (landeds),
      .bound_i        (bounds),
      .reported_i     (reporteds),
      .in_dd_i        (in_dds),
      .laned_i        (laneds),
      .started_i      (starteds),
      .doomed_i       (doomeds),
      .back_done_i    (back_dones),
      .back_status_i  (back_statuses),
      .ticket_i       (tickets),
      .owned_i        (u_fv.owned_q),
      .owner_i        (owners),
      .tb_exit_i      (u_fv.tb_exit_q),
      .fb_exit_i      (u_fv.fb_exit_q),
      .xfer_valid_i   (xfer_out_valid),
      .xfer_i         (xfer_out),
      .ddone_valid_i  (ddone_out_valid),
      .ddone_i        (ddone_out),
      .tb_buf_valid_i (tb_buf_valid),
      .tb_buf_ready_i (tb_buf_ready),
      .tb_buf_i       (tb_buf),
      .fb_buf_valid_i (fb_buf_valid),
      .fb_buf_ready_i (fb_buf_ready),
      .fb_buf_i       (fb_buf),
      .tb_exit_valid_i(u_fv.tb_exit),
      .tb_exit_id_i   (u_fv.tb_exit_id),
      .fb_exit_valid_i(u_fv.fb_exit),
      .fb_exit_id_i   (u_fv.fb_exit_id),
      .tb_holds_i     (u_fv.tb_holds),
      .tb_result_i    (u_fv.u_pi.tb_res_valid),
      .fb_holds_i     (u_fv.fb_holds),
      .fb_result_i    (u_fv.u_pi.fb_res_valid),
      .pass_release_i    (u_fv.u_pi.pass_release),
      .pass_release_idx_i(u_fv.u_pi.pass_release_idx),
      .slot_landed_i     (slot_landeds),
      .slot_done_i       (slot_dones),
      .slot_status_i     (slot_statuses),
      .wm_valid_i        (u_fv.u_pi.wm_valid_q),
      .wm_slot_i         (u_fv.u_pi.wm_slot_q),
      .wm_line_i         (u_fv.u_pi.wm_line_q),
      .tb_load_read_i    (u_fv.u_pi.u_tb_lane.load_read),
      .tb_read_line_i    (u_fv.u_pi.u_tb_lane.seq_read_line),
      .tb_read_slot_i    (u_fv.u_pi.tb_act_owner.slot),
      .tb_read_insert_i  (u_fv.u_pi.u_tb_lane.params_q[u_fv.u_pi.u_tb_lane.act_handle_q].insert),
      .tb_skid_read_i    (u_fv.u_pi.u_tb_lane.skid_valid_q && !u_fv.u_pi.u_tb_lane.skid_q.we),
      .fb_skid_read_i    (u_fv.u_pi.u_fb_lane.skid_valid_q && !u_fv.u_pi.u_fb_lane.skid_q.we),
      .fair_i         (fair && u_fv.u_pi.tb_land_all),
      .idle_i         (idle)
  );

  // TESTBENCH STATE
  logic xfer_in_taken = 1'b0;  // taken at the last clock edge
  logic ddone_in_taken = 1'b0;
  int tb_lat[$];  // cycles left until each granted read is answered, in order
  logic [IdW-1:0] land_order[$];  // to-buffer requests in the order they left
  int fb_lat[$];
  int tb_grant_wait;
  int fb_grant_wait;
  int out_wait;
  int done_wait;
  int resets;
  int tb_results;
  int fb_passed;
  int fb_failed;
  int aborted_ends;
  int stopped_passes;
  int check_fails;
  int mid_pass_resets;
  int early_reads;  // lines read before their request's end came in

  // A request of a free number: plain, to the buffer or from it, one block of
  // 512 bytes with 8 or 16 metadata bytes
  function automatic hn_xfer_t make_xfer(input logic [IdW-1:0] id);
    hn_xfer_t x = '0;
    x.req.tag = tag_of(id);
    x.req.gen = gen_of(id);
    x.req.fw = fw_of(id);
    x.req.reqid = ReqIdW'(id);
    x.req.total = XferLenW'(4096);
    x.req.offset = XferLenW'(512 * $urandom_range(0, 1));
    x.req.length = XferLenW'(512);
    x.req.buf_addr = BufAddrW'(4 * $urandom_range(0, 63));
    x.to_host = 1'($urandom);
    x.pi.fmt.valid = 1'b1;
    x.pi.fmt.ext = 1'($urandom);
    x.pi.fmt.pi_first = 1'($urandom);
    x.pi.fmt.md_units = MdUnitW'($urandom_range(1, 2));
    x.pi.fmt.pi_type = 2'($urandom_range(0, 7) == 0 ? 0 : $urandom_range(1, 3));
    x.pi.prchk = 3'($urandom_range(0, 5) == 0 ? 0 : $urandom);
    x.pi.pract = 1'($urandom);
    x.pi.ilbrt = 32'($urandom_range(0, 3));
    x.pi.lbat = 16'($urandom_range(0, 3));
    x.pi.lbatm = 16'($urandom_range(0, 3));
    return x;
  endfunction

  function automatic logic pick_id(input hn_fv_id_e want, output logic [IdW-1:0] id);
    int start;
    start = $urandom_range(0, NumIds - 1);
    for (int k = 0; k < NumIds; k++) begin
      int i = (start + k) % NumIds;
      if (u_fv.state_q[i] == want) begin
        id = IdW'(i);
        return 1'b1;
      end
    end
    id = '0;
    return 1'b0;
  endfunction

  // Lines mostly of zeros, whose guard is zero, so that checks pass as well as fail
  function automatic logic [LineBits-1:0] make_line();
    logic [LineBits-1:0] line = '0;
    if ($urandom_range(0, 3) == 0) begin
      for (int w = 0; w < LineBits / 32; w++) line[32*w+:32] = $urandom;
    end
    return line;
  endfunction

  // One cycle of every port. Offers already made are held until taken.
  task automatic drive(input logic new_requests);
    logic [IdW-1:0] id;

    if (xfer_in_taken) xfer_in_valid = 1'b0;
    if (ddone_in_taken) ddone_in_valid = 1'b0;

    // DATA REQUESTS
    if (!xfer_in_valid && new_requests && ($urandom_range(0, 2) == 0) && pick_id(IdFree, id)) begin
      xfer_in = make_xfer(id);
      xfer_in_valid = 1'b1;
    end

    // LANDING
    // Bursts of to-buffer requests land in steps of a few lines up to the
    // request's last line. With prompt ports a request lands whole at once.
    land_valid = 1'b0;
    while (land_order.size() != 0) begin
      id = land_order[0];
      if ((u_fv.state_q[id] == IdOut) && u_fv.mark_q[id].valid &&
          (u_fv.bound_q[id] < u_fv.end_line_q[id])) begin
        break;
      end
      void'(land_order.pop_front());
    end
    if (land_order.size() != 0) id = land_order[0];
    if ((land_order.size() != 0) && ($urandom_range(0, 1) == 0) &&
        !(ddone_in_valid && (ddone_in.reqid == ReqIdW'(id)))) begin
      land_valid = 1'b1;
      land_slot = u_fv.mark_q[id].slot;
      land_line = fair ? u_fv.end_line_q[id] :
          u_fv.bound_q[id] + (BufLineW + 1)'($urandom_range(1, 6));
      if (land_line > u_fv.end_line_q[id]) land_line = u_fv.end_line_q[id];
    end

    // DATA PATH
    // A to-buffer request mostly ends once its last line has landed
    if (!ddone_in_valid && ($urandom_range(0, 2) == 0) && pick_id(IdOut, id) &&
        !(land_valid && (land_slot == u_fv.mark_q[id].slot) && u_fv.mark_q[id].valid) &&
        (!u_fv.mark_q[id].valid || (u_fv.bound_q[id] == u_fv.end_line_q[id]) ||
         ($urandom_range(0, 9) == 0))) begin
      ddone_in = '0;
      ddone_in.tag = tag_of(id);
      ddone_in.gen = gen_of(id);
      ddone_in.fw = fw_of(id);
      ddone_in.reqid = ReqIdW'(id);
      ddone_in.mark = u_fv.mark_q[id];
      unique case ($urandom_range(0, 19))
        0: begin
          ddone_in.done = DoneXferErr;
          ddone_in.status = hn_status(3'h0, 8'h04);
        end
        1: ddone_in.done = DoneAborted;
        default: ddone_in.done = DoneOk;
      endcase
      ddone_in_valid = 1'b1;
    end

    // BUFFER PORTS
    tb_grant_wait = (tb_buf_valid && !tb_buf_ready) ? tb_grant_wait + 1 : 0;
    fb_grant_wait = (fb_buf_valid && !fb_buf_ready) ? fb_grant_wait + 1 : 0;
    tb_buf_ready = fair ? (($urandom_range(0, 1) == 0) || (tb_grant_wait + 1 >= GrantBound)) :
        ($urandom_range(0, 3) != 0);
    fb_buf_ready = fair ? (($urandom_range(0, 1) == 0) || (fb_grant_wait + 1 >= GrantBound)) :
        ($urandom_range(0, 3) != 0);

    // OUTPUTS
    out_wait = (xfer_out_valid && !xfer_out_ready) ? out_wait + 1 : 0;
    done_wait = (ddone_out_valid && !ddone_out_ready) ? done_wait + 1 : 0;
    xfer_out_ready = fair ? (($urandom_range(0, 1) == 0) || (out_wait + 1 >= GrantBound)) :
        ($urandom_range(0, 3) != 0);
    ddone_out_ready = fair ? (($urandom_range(0, 1) == 0) || (done_wait + 1 >= GrantBound)) :
        ($urandom_range(0, 3) != 0);
  endtask

  // Read answers in order, each after its latency
  task automatic answer();
    tb_rsp_valid = 1'b0;
    fb_rsp_valid = 1'b0;
    if ((tb_lat.size() != 0) && (tb_lat[0] <= 0)) begin
      void'(tb_lat.pop_front());
      tb_rsp_valid = 1'b1;
      tb_rdata = make_line();
    end
    if ((fb_lat.size() != 0) && (fb_lat[0] <= 0)) begin
      void'(fb_lat.pop_front());
      fb_rsp_valid = 1'b1;
      fb_rdata = make_line();
    end
    foreach (tb_lat[k]) tb_lat[k]--;
    foreach (fb_lat[k]) fb_lat[k]--;
  endtask

  function automatic int latency();
    if (fair) return LineBound - 1;
    return ($urandom_range(0, 9) == 0) ? $urandom_range(5, 40) : $urandom_range(0, 3);
  endfunction

  // Handshakes, grants and results seen at the clock edge
  always @(posedge clk) begin
    xfer_in_taken <= xfer_in_valid && xfer_in_ready;
    ddone_in_taken <= ddone_in_valid && ddone_in_ready;
    if (rst_n) begin
      if (tb_buf_valid && tb_buf_ready && !tb_buf.we) tb_lat.push_back(latency());
      if (fb_buf_valid && fb_buf_ready) fb_lat.push_back(latency());
      if (u_fv.tb_exit) tb_results++;
      if (u_fv.xfer_out && xfer_out.mark.valid) land_order.push_back(u_fv.xo_id);
      if (u_fv.u_pi.u_tb_lane.load_read && !u_fv.u_pi.tb_land_all) early_reads++;
      if (u_fv.xfer_out && (u_fv.kind_q[u_fv.xo_id] == KindFb)) fb_passed++;
      if (u_fv.ddone_out && (u_fv.kind_q[u_fv.do_id] == KindFb) && u_fv.started_q[u_fv.do_id] &&
          (ddone_out.done == DoneXferErr)) begin
        fb_failed++;
      end
      if (u_fv.ddone_out && (ddone_out.done == DoneXferErr) && (ddone_out.status.sct == SctMediaError)) begin
        check_fails++;
      end
      if (u_fv.ddone_out && u_fv.doomed_q[u_fv.do_id]) aborted_ends++;
      if (u_fv.ddone_out && !u_fv.doomed_q[u_fv.do_id] && u_fv.started_q[u_fv.do_id] &&
          (ddone_out.done == DoneAborted) && u_fv.landed_q[u_fv.do_id]) begin
        stopped_passes++;
      end
    end
  end

  initial begin
    int cycles;
    int reset_left;
    logic drained;

    tb_grant_wait = 0;
    fb_grant_wait = 0;
    out_wait = 0;
    done_wait = 0;
    resets = 0;
    tb_results = 0;
    fb_passed = 0;
    fb_failed = 0;
    aborted_ends = 0;
    stopped_passes = 0;
    check_fails = 0;
    mid_pass_resets = 0;
    early_reads = 0;
    reset_left = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    data_abort = 1'b0;

    // RANDOM TRAFFIC
    // Stretches of prompt ports, in which the progress bound is checked, and
    // about one controller reset in 3,000 cycles. A reset holds its data abort
    // until the engine has been idle for two cycles.
    for (cycles = 0; cycles < Cycles; cycles++) begin
      @(negedge clk);
      if ((cycles % 2000) == 0) begin
        fair = ($urandom_range(0, 1) == 0);
        // reads still waiting are answered at the pace of a prompt buffer
        if (fair) begin
          foreach (tb_lat[k]) tb_lat[k] = 0;
          foreach (fb_lat[k]) fb_lat[k] = 0;
        end
      end
      if (!data_abort && ($urandom_range(0, 2999) == 0)) begin
        data_abort = 1'b1;
        resets++;
        if (u_fv.u_pi.tb_busy || u_fv.u_pi.fb_busy) mid_pass_resets++;
        reset_left = 2;
      end else if (data_abort) begin
        if (idle && u_fv.idle_q) reset_left--;
        if (reset_left <= 0) data_abort = 1'b0;
      end
      drive(1'b1);
      answer();
    end

    // DRAIN
    // Prompt ports and no new requests. Every request must come back free.
    fair = 1'b1;
    foreach (tb_lat[k]) tb_lat[k] = 0;
    foreach (fb_lat[k]) fb_lat[k] = 0;
    drained = 1'b0;
    for (cycles = 0; (cycles < DrainCycles) && !drained; cycles++) begin
      @(negedge clk);
      drive(1'b0);
      answer();
      drained = idle && !xfer_in_valid && !ddone_in_valid;
      for (int i = 0; i < NumIds; i++) drained = drained && (u_fv.state_q[i] == IdFree);
    end

    $display("to-buffer results %0d, reads passed %0d, reads failed %0d, check failures %0d",
             tb_results, fb_passed, fb_failed, check_fails);
    $display("controller resets %0d (%0d during a pass), aborted ends %0d, stopped passes %0d",
             resets, mid_pass_resets, aborted_ends, stopped_passes);
    $display("lines read before their request's end %0d", early_reads);
    if (!drained) begin
      $error("requests left in the engine %0d cycles after the last one", DrainCycles);
    end else if ((tb_results < 100) || (fb_passed < 100) || (fb_failed < 20) || (resets < 5) ||
                 (aborted_ends < 5) || (mid_pass_resets < 3) || (early_reads < 100)) begin
      $error("cases not reached");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
