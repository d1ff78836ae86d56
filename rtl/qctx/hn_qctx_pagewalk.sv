// Reads queue list entries for both pipes and returns them as page ops.
module hn_qctx_pagewalk
  import hn_pkg::*;
  import hn_qctx_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  hn_ctrl_t           ctrl_i,
    input  logic               sq_req_valid_i,
    input  hn_walk_req_t       sq_req_i,
    input  logic               sq_clear_i,
    input  logic               cq_req_valid_i,
    input  hn_walk_req_t       cq_req_i,
    input  logic               cq_clear_i,
    output logic               ar_valid_o,
    input  logic               ar_ready_i,
    output hn_ax_t             ar_o,
    input  logic               r_valid_i,
    output logic               r_ready_o,
    input  hn_r_t              r_i,
    output logic               sq_page_valid_o,
    input  logic               sq_page_ready_i,
    output hn_sq_op_t          sq_page_o,
    output logic               cq_page_valid_o,
    input  logic               cq_page_ready_i,
    output hn_cq_op_t          cq_page_o,
    output logic               fatal_o,
    output logic         [1:0] fatal_resp_o,     // AXI response of the first error
    output logic               idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned NumPipes = 2;  // 0 SQ, 1 CQ
  localparam int unsigned SlotW = $clog2(MaxWalks);
  localparam int unsigned IdOffW = $clog2(NumPipes * MaxWalks);
  localparam int unsigned LevelW = $clog2(MaxWalks + 1);

  // Read in flight, one per AXI ID
  typedef struct packed {
    logic            valid;
    logic [QidW-1:0] qid;
    hn_walk_tag_t    tag;
    logic [1:0]      lane;   // qword of the 32-byte beat
  } read_slot_t;

  // ---------------------------------------------------------------------------
  // REQUEST QUEUES
  // ---------------------------------------------------------------------------
  logic [NumPipes-1:0] req_push;
  logic [NumPipes-1:0] req_room;
  logic [NumPipes-1:0] req_clear;
  hn_walk_req_t [NumPipes-1:0] req_in;
  logic [NumPipes-1:0] req_valid;
  logic [NumPipes-1:0] req_pop;
  hn_walk_req_t [NumPipes-1:0] req_out;
  logic [NumPipes-1:0][LevelW-1:0] req_level;

  assign req_push = {cq_req_valid_i, sq_req_valid_i};
  assign req_in = {cq_req_i, sq_req_i};
  assign req_clear = {cq_clear_i, sq_clear_i};

  for (genvar p = 0; p < NumPipes; p++) begin : g_req
    hn_fifo #(
        .Width($bits(hn_walk_req_t)),
        .Depth(MaxWalks)
    ) u_req_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (req_clear[p]),
        .push_valid_i(req_push[p]),
        .push_ready_o(req_room[p]),
        .push_data_i (req_in[p]),
        .pop_valid_o (req_valid[p]),
        .pop_ready_i (req_pop[p]),
        .pop_data_o  (req_out[p]),
        .level_o     (req_level[p])
    );
  end

  // ---------------------------------------------------------------------------
  // AR ISSUE
  // ---------------------------------------------------------------------------
  read_slot_t [NumPipes-1:0][MaxWalks-1:0] slot_q;
  logic [NumPipes-1:0] has_free;
  logic [NumPipes-1:0][SlotW-1:0] free_idx;
  logic [NumPipes-1:0] can_load;
  logic load;
  logic load_pipe;
  logic last_pipe_q;
  logic ar_valid_q;
  hn_ax_t ar_q;

  always_comb begin
    for (int p = 0; p < int'(NumPipes); p++) begin
      has_free[p] = 1'b0;
      free_idx[p] = '0;
      for (int i = int'(MaxWalks) - 1; i >= 0; i--) begin
        if (!slot_q[p][i].valid) begin
          has_free[p] = 1'b1;
          free_idx[p] = SlotW'(i);
        end
      end
      can_load[p] = req_valid[p] && has_free[p];
    end
  end

  assign load = (!ar_valid_q || ar_ready_i) && (|can_load);
  assign load_pipe = (can_load[0] && can_load[1]) ? !last_pipe_q : can_load[1];

  always_comb begin
    req_pop = '0;
    req_pop[load_pipe] = load;
  end

  // ---------------------------------------------------------------------------
  // R RETURN
  // ---------------------------------------------------------------------------
  logic [IdOffW-1:0] r_off;
  logic r_pipe;
  logic [SlotW-1:0] r_idx;
  read_slot_t r_slot;
  logic [NumPipes-1:0] rsp_room;
  logic r_take;
  logic r_err;
  hn_walk_rsp_t r_rsp;
  logic [NumPipes-1:0] rsp_push;

  assign r_off = IdOffW'(r_i.id - IdPgBase);
  assign r_pipe = r_off[IdOffW-1];
  assign r_idx = r_off[SlotW-1:0];
  assign r_slot = slot_q[r_pipe][r_idx];
  // No beat is taken while the unit is held in reset
  assign r_ready_o = rsp_room[r_pipe] && rst_ni;
  assign r_take = r_valid_i && r_ready_o;
  assign r_err = (r_i.resp != AxiOkay);

  always_comb begin
    r_rsp.qid = r_slot.qid;
    r_rsp.tag = r_slot.tag;
    r_rsp.tag.err = r_err;
    r_rsp.ptr = r_i.data[r_slot.lane*HostAddrW+:HostAddrW];
    rsp_push = '0;
    rsp_push[r_pipe] = r_take && r_slot.valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      last_pipe_q <= 1'b0;
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else begin
      if (r_take) slot_q[r_pipe][r_idx].valid <= 1'b0;
      if (load) begin
        slot_q[load_pipe][free_idx[load_pipe]] <= '{
            valid: 1'b1,
            qid: req_out[load_pipe].qid,
            tag: req_out[load_pipe].tag,
            lane: req_out[load_pipe].addr[4:3]
        };
        last_pipe_q <= load_pipe;
        ar_valid_q <= 1'b1;
        ar_q.id <= IdPgBase + MAxiIdW'({load_pipe, free_idx[load_pipe]});
        ar_q.addr <= req_out[load_pipe].addr;
        ar_q.len <= '0;
        ar_q.cmb <= req_out[load_pipe].cmb;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // ---------------------------------------------------------------------------
  // PAGE OPS
  // ---------------------------------------------------------------------------
  logic [NumPipes-1:0] rsp_valid;
  logic [NumPipes-1:0] rsp_pop;
  hn_walk_rsp_t [NumPipes-1:0] rsp_out;
  logic [NumPipes-1:0][LevelW-1:0] rsp_level;

  assign rsp_pop = {cq_page_ready_i, sq_page_ready_i};

  // Pointers are kept across an initialization and dropped by the pipe on
  // their epoch, so an offer to the pipe is never withdrawn.
  for (genvar p = 0; p < NumPipes; p++) begin : g_rsp
    hn_fifo #(
        .Width($bits(hn_walk_rsp_t)),
        .Depth(MaxWalks)
    ) u_rsp_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (1'b0),
        .push_valid_i(rsp_push[p]),
        .push_ready_o(rsp_room[p]),
        .push_data_i (r_rsp),
        .pop_valid_o (rsp_valid[p]),
        .pop_ready_i (rsp_pop[p]),
        .pop_data_o  (rsp_out[p]),
        .level_o     (rsp_level[p])
    );
  end

  always_comb begin
    sq_page_o = '0;
    sq_page_o.kind = SqOpPage;
    sq_page_o.src = SrcRegs;
    sq_page_o.qid = rsp_out[0].qid;
    sq_page_o.value = QCntW'(rsp_out[0].tag);
    sq_page_o.page = rsp_out[0].ptr;

    cq_page_o = '0;
    cq_page_o.kind = CqOpPage;
    cq_page_o.src = SrcRegs;
    cq_page_o.qid = rsp_out[1].qid;
    cq_page_o.value = QCntW'(rsp_out[1].tag);
    cq_page_o.page = rsp_out[1].ptr;
  end

  assign sq_page_valid_o = rsp_valid[0];
  assign cq_page_valid_o = rsp_valid[1];

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  logic fatal_q;
  logic [NumPipes-1:0] slots_busy;

  logic [1:0] fatal_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      fatal_resp_q <= AxiOkay;
    end else if (ctrl_i.clear) begin
      fatal_q <= 1'b0;
    end else if (r_take && r_slot.valid && r_err) begin
      fatal_q <= 1'b1;
      if (!fatal_q) fatal_resp_q <= r_i.resp;
    end
  end

  always_comb begin
    for (int p = 0; p < int'(NumPipes); p++) begin
      slots_busy[p] = 1'b0;
      for (int i = 0; i < int'(MaxWalks); i++) slots_busy[p] |= slot_q[p][i].valid;
    end
  end

  assign fatal_o = fatal_q;
  assign fatal_resp_o = fatal_resp_q;
  assign idle_o = !ar_valid_q && (req_valid == '0) && (rsp_valid == '0) && (slots_busy == '0);

  logic unused_levels;
  assign unused_levels = ^{req_level, rsp_level, r_i.last, ctrl_i};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(ar_stable_a, ar_valid_o, ar_ready_i, ar_o)
  `HN_ASSERT_STABLE(sq_page_stable_a, sq_page_valid_o, sq_page_ready_i, sq_page_o)
  `HN_ASSERT_STABLE(cq_page_stable_a, cq_page_valid_o, cq_page_ready_i, cq_page_o)
  `HN_ASSERT(sq_req_room_a, sq_req_valid_i |-> req_room[0])
  `HN_ASSERT(cq_req_room_a, cq_req_valid_i |-> req_room[1])
  `HN_ASSERT(r_id_in_range_a,
             r_valid_i |-> r_i.id >= IdPgBase && r_i.id < IdPgBase + MAxiIdW'(NumPipes * MaxWalks))
  `HN_ASSERT(r_one_beat_a, r_valid_i |-> r_i.last)
  `HN_ASSERT(r_known_slot_a, r_take |-> r_slot.valid)
  `HN_ASSERT_KNOWN(ar_valid_known_a, ar_valid_o)

endmodule
