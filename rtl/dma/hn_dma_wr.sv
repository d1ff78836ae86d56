// Write engine: buffer drain, realignment to host lines and AW/W/B handling.
module hn_dma_wr
  import hn_pkg::*;
  import hn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          burst_valid_i,
    output logic          burst_ready_o,
    input  hn_dma_burst_t burst_i,

    output logic   aw_valid_o,
    input  logic   aw_ready_i,
    output hn_ax_t aw_o,
    output logic   w_valid_o,
    input  logic   w_ready_i,
    output hn_w_t  w_o,
    input  logic   b_valid_i,
    output logic   b_ready_o,
    input  hn_b_t  b_i,

    output logic                       drain_valid_o,
    input  logic                       drain_ready_i,
    output hn_buf_req_t                drain_o,
    input  logic                       drain_rsp_valid_i,
    input  hn_buf_rsp_t                drain_rsp_i,
    output logic                       drain_hint_valid_o,
    output logic        [BufBankW-1:0] drain_hint_bank_o,

    // Count event for the request slots
    output logic             end_valid_o,
    output logic [SlotW-1:0] end_slot_o,
    output logic             end_err_o,

    output logic idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned NumIds = DmaWrIds;
  localparam int unsigned IdW = $clog2(NumIds);
  localparam int unsigned LineQDepth = 8;  // covers the six-cycle drain loop and bank conflicts
  localparam int unsigned LineQCntW = $clog2(LineQDepth + 1);
  localparam int unsigned AsmQDepth = 4;
  localparam int unsigned LinesW = BeatW + 1;

  // Assembly plan of one burst. With a nonzero shift, beat j takes its low lanes from
  // buffer line j and its high lanes from line j + 1 of the burst's window.
  typedef struct packed {
    logic [BeatW-1:0] beats_m1;
    logic [LaneW-1:0] first_lane;
    logic [LaneW-1:0] last_lane;
    logic [LaneW-1:0] shift;
    logic             prime;       // window line 0 holds data and is read first
    logic             tail;        // window line beats_m1 + 1 holds data
  } plan_t;

  // ---------------------------------------------------------------------------
  // WRITE IDS
  // ---------------------------------------------------------------------------
  logic [IdW:0] id_fresh_q;
  logic id_free_valid;
  logic [IdW-1:0] id_free_head;
  logic id_free_pop;
  logic id_avail;
  logic [IdW-1:0] id_next;
  logic id_free_ready;
  logic [$clog2(NumIds + 1)-1:0] id_free_level;
  logic [NumIds-1:0][SlotW-1:0] id_slot_q;
  logic [IdW:0] inflight_q;
  logic b_go;
  logic [IdW-1:0] b_id;

  assign id_avail = !id_fresh_q[IdW] || id_free_valid;
  assign id_next = !id_fresh_q[IdW] ? id_fresh_q[IdW-1:0] : id_free_head;
  assign b_ready_o = rst_ni;
  assign b_go = b_valid_i && b_ready_o;
  assign b_id = b_i.id[IdW-1:0];

  hn_fifo #(
      .Width(IdW),
      .Depth(NumIds)
  ) u_id_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(b_go),
      .push_ready_o(id_free_ready),
      .push_data_i (b_id),
      .pop_valid_o (id_free_valid),
      .pop_ready_i (id_free_pop),
      .pop_data_o  (id_free_head),
      .level_o     (id_free_level)
  );

  assign end_valid_o = b_go;
  assign end_slot_o  = id_slot_q[b_id];
  assign end_err_o   = (b_i.resp != AxiOkay);

  // ---------------------------------------------------------------------------
  // BURST ACCEPT AND AW
  // ---------------------------------------------------------------------------
  hn_dma_place_t place;
  logic [LaneW:0] first_sum;
  logic [LaneW:0] last_sum;
  logic skip_first;  // window line 0 holds nothing of this burst
  logic tail_line;
  plan_t plan;
  logic aw_valid_q;
  hn_ax_t aw_q;
  logic plan_ready;
  logic issue;

  logic dr_active_q;
  logic [BufLineW-1:0] dr_line_q;
  logic [LinesW-1:0] dr_left_q;  // lines still to offer, minus one
  logic dr_load;
  logic dr_done;

  assign place = hn_dma_place(burst_i.host_addr[8:2], burst_i.bytes[BurstLenW-1:2], burst_i.buf_dw);
  assign first_sum = {1'b0, place.first_lane} + {1'b0, place.shift};
  assign last_sum = {1'b0, place.last_lane} + {1'b0, place.shift};
  assign skip_first = first_sum[LaneW];
  assign tail_line = last_sum[LaneW];

  assign plan = '{
          beats_m1: place.beats_m1,
          first_lane: place.first_lane,
          last_lane: place.last_lane,
          shift: place.shift,
          prime: (place.shift != '0) && !skip_first,
          tail: tail_line
      };

  assign dr_done = dr_load && (dr_left_q == '0);
  assign burst_ready_o = rst_ni && id_avail && (!aw_valid_q || aw_ready_i) && plan_ready &&
      (!dr_active_q || dr_done);
  assign issue = burst_valid_i && burst_ready_o;
  assign id_free_pop = issue && id_fresh_q[IdW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      id_fresh_q <= '0;
      id_slot_q <= '0;
    end else begin
      if (issue) begin
        aw_valid_q <= 1'b1;
        aw_q.id <= IdDmaWrBase + MAxiIdW'(id_next);
        aw_q.addr <= burst_i.host_addr;
        aw_q.len <= AxiLenW'(place.beats_m1);
        aw_q.cmb <= 1'b0;
        id_slot_q[id_next] <= burst_i.slot;
        if (!id_fresh_q[IdW]) id_fresh_q <= id_fresh_q + 1'b1;
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inflight_q <= '0;
    else inflight_q <= inflight_q + (IdW + 1)'(issue) - (IdW + 1)'(b_go);
  end

  // ---------------------------------------------------------------------------
  // DRAIN REQUESTS
  // ---------------------------------------------------------------------------
  logic drain_valid_q;
  logic [BufLineW-1:0] drain_line_q;
  logic drain_go;
  logic [LineQCntW-1:0] credit_used_q;  // lines offered and not yet popped by the assembler
  logic line_pop;

  assign drain_go = drain_valid_q && drain_ready_i;
  assign dr_load = dr_active_q && (!drain_valid_q || drain_ready_i) &&
      (credit_used_q < LineQCntW'(LineQDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dr_active_q <= 1'b0;
      dr_line_q <= '0;
      dr_left_q <= '0;
      drain_valid_q <= 1'b0;
      drain_line_q <= '0;
      credit_used_q <= '0;
    end else begin
      if (issue) begin
        dr_active_q <= 1'b1;
        dr_line_q   <= place.base_line + BufLineW'(skip_first);
        dr_left_q   <= LinesW'(place.beats_m1) + LinesW'(tail_line) - LinesW'(skip_first);
      end else if (dr_done) begin
        dr_active_q <= 1'b0;
      end
      if (dr_load && !dr_done) begin
        dr_line_q <= dr_line_q + 1'b1;
        dr_left_q <= dr_left_q - 1'b1;
      end
      if (dr_load) begin
        drain_valid_q <= 1'b1;
        drain_line_q  <= dr_line_q;
      end else if (drain_go) begin
        drain_valid_q <= 1'b0;
      end
      credit_used_q <= credit_used_q + LineQCntW'(dr_load) - LineQCntW'(line_pop);
    end
  end

  assign drain_valid_o = drain_valid_q;
  assign drain_o = '{we: 1'b0, line: drain_line_q, wdata: '0, den: '0};
  assign drain_hint_valid_o = drain_valid_q;
  assign drain_hint_bank_o = drain_line_q[BufBankW-1:0];

  // ---------------------------------------------------------------------------
  // LINE AND PLAN QUEUES
  // ---------------------------------------------------------------------------
  logic line_valid;
  logic [LineBits-1:0] line_data;
  logic [LineQCntW-1:0] line_level;
  logic plan_queued;
  plan_t plan_next;
  logic plan_load;
  logic plan_valid;
  plan_t plan_head;
  logic plan_pop;
  logic [$clog2(AsmQDepth + 1)-1:0] plan_level;

  hn_dma_ramq #(
      .Width(LineBits),
      .Depth(LineQDepth)
  ) u_lines (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (drain_rsp_valid_i),
      .push_data_i(drain_rsp_i.rdata),
      .pop_valid_o(line_valid),
      .pop_i      (line_pop),
      .pop_data_o (line_data),
      .level_o    (line_level)
  );

  hn_fifo #(
      .Width($bits(plan_t)),
      .Depth(AsmQDepth)
  ) u_plans (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(issue),
      .push_ready_o(plan_ready),
      .push_data_i (plan),
      .pop_valid_o (plan_queued),
      .pop_ready_i (plan_load),
      .pop_data_o  (plan_next),
      .level_o     (plan_level)
  );

  // The plan of the burst being assembled and the next one sit in two slots,
  // because the shift steers every data lane. A slot is filled whenever it is
  // free, and the end of a burst only flips the select, so the write ready
  // never reaches the load of a plan register.
  logic [1:0] slot_valid_q;
  plan_t [1:0] slot_plan_q;
  logic slot_sel_q;  // slot of the burst being assembled
  logic load_slot;

  assign load_slot  = slot_valid_q[slot_sel_q] ? !slot_sel_q : slot_sel_q;
  assign plan_load  = plan_queued && !slot_valid_q[load_slot];
  assign plan_valid = slot_valid_q[slot_sel_q];
  assign plan_head  = slot_plan_q[slot_sel_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_plan_q  <= '0;
      slot_sel_q   <= 1'b0;
    end else begin
      if (plan_load) begin
        slot_valid_q[load_slot] <= 1'b1;
        slot_plan_q[load_slot]  <= plan_next;
      end
      if (plan_pop) begin
        slot_valid_q[slot_sel_q] <= 1'b0;
        slot_sel_q <= !slot_sel_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BEAT ASSEMBLY
  // ---------------------------------------------------------------------------
  logic primed_q;  // window line j of the current burst sits in low_q
  logic [BeatW-1:0] beat_q;
  logic [LineBits-1:0] low_q;
  logic [LineBits-1:0] rot_line;
  logic first_beat;
  logic last_beat;
  logic need_prime;
  logic need_high;
  logic out_free;
  logic prime_go;
  logic beat_go;
  logic [LineDws-1:0] beat_lanes;
  logic [LineBits-1:0] beat_data;
  logic [LineBits-1:0] high_line;
  logic w_valid_q;
  hn_w_t w_q;

  // Window line lane l + shift feeds host lane l.
  always_comb begin
    for (int lane = 0; lane < LineDws; lane++) begin
      logic [LaneW-1:0] src;
      src = LaneW'(lane) + plan_head.shift;
      rot_line[lane*DwBits+:DwBits] = line_data[src*DwBits+:DwBits];
    end
  end

  // The beat controls are decoded in each slot and selected after, so the line
  // pop, which enables the whole line queue read, skips the wide plan select.
  logic [1:0] slot_last;
  logic [1:0] slot_prime;
  logic [1:0] slot_high;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      slot_last[slot] = (beat_q == slot_plan_q[slot].beats_m1);
      slot_prime[slot] = slot_plan_q[slot].prime;
      slot_high[slot] = (slot_plan_q[slot].shift == '0) || !slot_last[slot] ||
          slot_plan_q[slot].tail;
    end
  end

  assign first_beat = (beat_q == '0);
  assign last_beat = slot_last[slot_sel_q];
  assign need_prime = slot_prime[slot_sel_q] && !primed_q;
  assign need_high = slot_high[slot_sel_q];
  assign out_free = !w_valid_q || w_ready_i;
  assign prime_go = plan_valid && need_prime && line_valid;
  assign beat_go = plan_valid && !need_prime && out_free && (line_valid || !need_high);
  assign line_pop = prime_go || (beat_go && need_high);
  assign plan_pop = beat_go && last_beat;
  assign high_line = need_high ? rot_line : '0;
  assign beat_lanes = hn_dma_lanes(
      first_beat, last_beat, plan_head.first_lane, plan_head.last_lane
  );

  always_comb begin
    for (int lane = 0; lane < LineDws; lane++) begin
      if ((plan_head.shift == '0) || ((LaneW + 1)'(lane) + {1'b0, plan_head.shift} >=
                                      (LaneW + 1)'(LineDws))) begin
        beat_data[lane*DwBits+:DwBits] = high_line[lane*DwBits+:DwBits];
      end else begin
        beat_data[lane*DwBits+:DwBits] = low_q[lane*DwBits+:DwBits];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= 1'b0;
      beat_q <= '0;
      w_valid_q <= 1'b0;
      w_q <= '0;
    end else begin
      if (prime_go) primed_q <= 1'b1;
      if (beat_go) begin
        beat_q <= last_beat ? '0 : beat_q + 1'b1;
        if (last_beat) primed_q <= 1'b0;
        w_valid_q <= 1'b1;
        w_q.data  <= beat_data;
        for (int lane = 0; lane < LineDws; lane++) begin
          w_q.strb[lane*4+:4] <= {4{beat_lanes[lane]}};
        end
        w_q.last <= last_beat;
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  // Without a primed line 0 the low lanes of beat 0 carry no data, so low_q needs no reset.
  always_ff @(posedge clk_i) begin
    if (prime_go) low_q <= rot_line;
    else if (beat_go) low_q <= high_line;
  end

  assign w_valid_o = w_valid_q;
  assign w_o = w_q;

  assign idle_o = (inflight_q == '0) && !aw_valid_q && !dr_active_q && !drain_valid_q &&
      (credit_used_q == '0) && !plan_valid && !plan_queued && !w_valid_q;

  logic unused_misc;
  assign unused_misc = ^{id_free_level, line_level, plan_level, b_i.id[MAxiIdW-1:IdW],
                         burst_i.req_last, burst_i.noop, burst_i.to_host, burst_i.mark};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(aw_stable_a, aw_valid_o, aw_ready_i, aw_o)
  `HN_ASSERT(aw_in_block_a, aw_valid_o |-> (8'(aw_o.addr[11:5]) + 8'(aw_o.len)) < 8'd128)
  `HN_ASSERT_STABLE(w_stable_a, w_valid_o, w_ready_i, w_o)
  `HN_ASSERT_STABLE(drain_stable_a, drain_valid_o, drain_ready_i, drain_o)
  `HN_ASSERT(line_queue_room_a, line_level <= credit_used_q)
  `HN_ASSERT(credit_bound_a, credit_used_q <= LineQCntW'(LineQDepth))
  `HN_ASSERT(b_id_in_range_a, b_valid_i |-> ((b_i.id - IdDmaWrBase) < MAxiIdW'(NumIds)))
  `HN_ASSERT(b_only_inflight_a, b_valid_i |-> (inflight_q != '0))
  `HN_ASSERT(id_free_no_overflow_a, b_go |-> id_free_ready)
  `HN_ASSERT(w_strobe_nonzero_a, w_valid_o |-> (w_o.strb != '0))
  `HN_ASSERT(line_for_plan_a, line_valid |-> plan_valid || plan_queued)
  `HN_ASSERT(next_slot_behind_current_a, slot_valid_q[!slot_sel_q] |-> slot_valid_q[slot_sel_q])
  `HN_ASSERT(
      slot_controls_a,
      plan_valid |-> (last_beat == (beat_q == plan_head.beats_m1)) && (need_prime == (plan_head.prime && !primed_q)) && (need_high == ((plan_head.shift == '0) || !last_beat || plan_head.tail)))
  `HN_COVER(shifted_write_c, beat_go && (plan_head.shift != '0))
  `HN_COVER(w_backpressure_c, w_valid_o && !w_ready_i)

endmodule
