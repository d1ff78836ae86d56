// Ordered read-modify-write pipeline over the completion queue contexts.
module hn_qctx_cqpipe
  import hn_pkg::*;
  import hn_qctx_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  hn_ctrl_t                    ctrl_i,
    input  logic         [CqInputs-1:0] op_valid_i,
    output logic         [CqInputs-1:0] op_ready_o,
    input  hn_cq_op_t    [CqInputs-1:0] op_i,
    input  logic         [CqInputs-1:0] hold_i,
    output logic                        rsp_valid_o,
    output hn_cq_rsp_t                  rsp_o,
    output logic                        evt_valid_o,
    output hn_event_t                   evt_o,
    output logic                        walk_valid_o,
    output hn_walk_req_t                walk_o,
    output logic                        walk_clear_o,
    output logic                        idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned SizeW = QCntW;
  localparam int unsigned DiffW = QCntW + 1;

  // ---------------------------------------------------------------------------
  // STATE FLOPS
  // ---------------------------------------------------------------------------
  logic [NumQueues-1:0] valid_q;
  logic epoch;
  logic walks_full;

  // ---------------------------------------------------------------------------
  // INITIALIZER
  // ---------------------------------------------------------------------------
  logic init_waiting;
  logic init_start;
  logic init_busy;
  logic [QidW-1:0] init_idx;

  // ---------------------------------------------------------------------------
  // STAGE A: PICK
  // ---------------------------------------------------------------------------
  logic accept;
  logic [QidW-1:0] pick_qid;
  logic b_valid_q;
  hn_cq_op_t b_op_q;
  logic b_wide_q;

  hn_qctx_pick #(
      .Inputs   (CqInputs),
      .PageInput(InPage),
      .op_t     (hn_cq_op_t)
  ) u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .op_valid_i  (op_valid_i),
      .op_ready_o  (op_ready_o),
      .op_i        (op_i),
      .hold_i      (hold_i),
      .walks_full_i(walks_full),
      .stall_i     (init_waiting || init_busy),
      .wide_i      (ctrl_i.iocqes == 4'd5),
      .accept_o    (accept),
      .pick_qid_o  (pick_qid),
      .b_valid_o   (b_valid_q),
      .b_op_o      (b_op_q),
      .b_wide_o    (b_wide_q)
  );

  // ---------------------------------------------------------------------------
  // CONTEXT RAMS
  // ---------------------------------------------------------------------------
  logic cfg_we;
  logic ptr_we;
  logic [QidW-1:0] ram_waddr;
  hn_cq_cfg_t cfg_wdata;
  hn_cq_ptr_t ptr_wdata;
  hn_cq_cfg_t cfg_rdata;
  hn_cq_ptr_t ptr_rdata;

  hn_ram_1r1w #(
      .Words(NumQueues),
      .Width($bits(hn_cq_cfg_t))
  ) u_cfg_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (cfg_we),
      .waddr_i(ram_waddr),
      .wdata_i(cfg_wdata),
      .wmask_i(1'b1),
      .re_i   (accept),
      .raddr_i(pick_qid),
      .rdata_o(cfg_rdata)
  );

  hn_ram_1r1w #(
      .Words(NumQueues),
      .Width($bits(hn_cq_ptr_t))
  ) u_ptr_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ptr_we),
      .waddr_i(ram_waddr),
      .wdata_i(ptr_wdata),
      .wmask_i(1'b1),
      .re_i   (accept),
      .raddr_i(pick_qid),
      .rdata_o(ptr_rdata)
  );

  // ---------------------------------------------------------------------------
  // STAGE B: READ
  // ---------------------------------------------------------------------------
  logic d_valid_q;
  logic [QidW-1:0] d_qid_q;
  hn_cq_cfg_t d_cfg_q;
  hn_cq_ptr_t d_ptr_q;

  hn_cq_cfg_t b_cfg;
  hn_cq_ptr_t b_ptr;
  logic b_fwd_q;  // stage D will hold the queue of stage B
  logic b_after_c;  // stage C holds the queue of stage B

  // Stage D holds the context as it is after its op, written or not, so the
  // copy is taken whenever the queue matches and the select is a flop alone.
  assign b_cfg = b_fwd_q ? d_cfg_q : cfg_rdata;
  assign b_ptr = b_fwd_q ? d_ptr_q : ptr_rdata;

  // Stage S registers
  logic s_valid_q;
  hn_cq_op_t s_op_q;
  logic s_wide_q;
  hn_cq_cfg_t s_cfg_q;
  hn_cq_ptr_t s_ptr_q;
  logic s_fwd_q;  // stage D holds the queue of stage S
  hn_cq_cfg_t c_cfg_new;
  hn_cq_ptr_t c_ptr_new;

  // An op of the same queue in stage C writes its context as this one leaves
  // stage B, so its new context is taken into the stage S registers. Stage S
  // then starts its sums from flops alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= 1'b0;
      s_op_q <= '0;
      s_wide_q <= 1'b0;
      s_cfg_q <= '0;
      s_ptr_q <= '0;
    end else begin
      s_valid_q <= b_valid_q;
      if (b_valid_q) begin
        s_op_q   <= b_op_q;
        s_wide_q <= b_wide_q;
        s_cfg_q  <= b_after_c ? c_cfg_new : b_cfg;
        s_ptr_q  <= b_after_c ? c_ptr_new : b_ptr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE S: SUMS
  // ---------------------------------------------------------------------------
  hn_cq_cfg_t s_cfg;
  hn_cq_ptr_t s_ptr;
  logic s_qvalid;
  logic [SizeW-1:0] s_size;
  logic [SizeW-1:0] s_tail_inc;
  logic [QCntW-1:0] s_reserved_dec;
  logic [BoundW-1:0] s_bound_up;
  logic [BoundW-1:0] s_bound_down;
  logic [20:0] s_offset;
  logic [32:0] s_addr_lo;
  logic [21:0] s_addr_low;
  logic [11:0] s_base_inc;

  assign s_cfg = s_cfg_q;
  assign s_ptr = s_ptr_q;
  always_comb begin
    s_qvalid = 1'b0;
    for (int q = 0; q < int'(NumQueues); q++) begin
      if (s_op_q.qid == QidW'(q)) s_qvalid = valid_q[q];
    end
  end

  // List walk view
  hn_walk_t s_walk;
  hn_walk_flags_t s_wflags;
  hn_walk_view_t s_view;
  logic s_list;

  assign s_list = Enterprise && !s_cfg.pc;

  hn_qctx_walk_view u_view (
      .walk_i       (s_walk),
      .flags_i      (s_wflags),
      .pos_i        (s_ptr.tail),
      .qsize_i      (s_cfg.qsize),
      .entry_shift_i(s_cfg.wide ? 3'd1 : 3'd0),
      .mps_i        (ctrl_i.mps),
      .view_o       (s_view)
  );

  hn_cq_sums_t s_sums;

  assign s_sums = cq_sums_fast(s_ptr.head, s_ptr.tail, s_ptr.reserved, s_cfg.qsize, s_op_q.value);

  assign s_size = SizeW'(s_cfg.qsize) + 1'b1;
  assign s_tail_inc = SizeW'(s_ptr.tail) + 1'b1;
  assign s_reserved_dec = s_ptr.reserved - 1'b1;
  assign s_bound_up = s_ptr.bound + 1'b1;
  assign s_bound_down = s_ptr.bound - 1'b1;
  assign s_offset = s_cfg.wide ? {s_ptr.tail, 5'd0} : {1'b0, s_ptr.tail, 4'd0};
  // Carry select on the upper base bits, which the offset never reaches
  assign s_addr_low = {1'b0, s_cfg.base[20:0]} + 22'(s_offset);
  assign s_base_inc = {1'b0, s_cfg.base[31:21]} + 12'(1);
  assign s_addr_lo = s_addr_low[21] ? {s_base_inc, s_addr_low[20:0]} :
      {1'b0, s_cfg.base[31:21], s_addr_low[20:0]};

  // Stage C registers
  logic c_valid_q;
  hn_cq_op_t c_op_q;
  logic c_wide_q;
  hn_cq_cfg_t c_cfg_q;
  hn_cq_ptr_t c_ptr_q;
  logic c_qvalid_q;
  logic c_list_q;
  hn_walk_t c_walk_q;
  hn_walk_flags_t c_wflags_q;
  hn_walk_view_t c_view_q;
  logic [SizeW-1:0] c_size_q;
  logic [SizeW-1:0] c_occupied_q;
  logic [DiffW-1:0] c_fill_limit_q;
  logic [DiffW-1:0] c_room_q;
  logic c_short_q;
  logic [SizeW-1:0] c_released_q;
  logic c_head_ok_q;
  logic [DiffW-1:0] c_want_total_q;
  logic [DiffW-1:0] c_unreserved_q;
  logic [SizeW-1:0] c_tail_inc_q;
  logic [QCntW-1:0] c_reserved_dec_q;
  logic [BoundW-1:0] c_bound_up_q;
  logic [BoundW-1:0] c_bound_down_q;
  logic [32:0] c_addr_lo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_op_q <= '0;
      c_wide_q <= 1'b0;
      c_cfg_q <= '0;
      c_ptr_q <= '0;
      c_qvalid_q <= 1'b0;
      c_list_q <= 1'b0;
      c_walk_q <= '0;
      c_wflags_q <= '0;
      c_view_q <= '0;
      c_size_q <= '0;
      c_occupied_q <= '0;
      c_fill_limit_q <= '0;
      c_room_q <= '0;
      c_short_q <= 1'b0;
      c_released_q <= '0;
      c_head_ok_q <= 1'b0;
      c_want_total_q <= '0;
      c_unreserved_q <= '0;
      c_tail_inc_q <= '0;
      c_reserved_dec_q <= '0;
      c_bound_up_q <= '0;
      c_bound_down_q <= '0;
      c_addr_lo_q <= '0;
    end else begin
      c_valid_q <= s_valid_q;
      if (s_valid_q) begin
        c_op_q <= s_op_q;
        c_wide_q <= s_wide_q;
        c_cfg_q <= s_cfg;
        c_ptr_q <= s_ptr;
        c_qvalid_q <= s_qvalid;
        c_list_q <= s_list;
        c_walk_q <= s_walk;
        c_wflags_q <= s_wflags;
        c_view_q <= s_view;
        c_size_q <= s_size;
        c_occupied_q <= s_sums.occupied;
        c_fill_limit_q <= s_sums.fill_limit;
        c_room_q <= s_sums.room;
        c_short_q <= s_sums.short_of;
        c_released_q <= s_sums.released;
        c_head_ok_q <= s_sums.head_ok;
        c_want_total_q <= s_sums.want_total;
        c_unreserved_q <= s_sums.unreserved;
        c_tail_inc_q <= s_tail_inc;
        c_reserved_dec_q <= s_reserved_dec;
        c_bound_up_q <= s_bound_up;
        c_bound_down_q <= s_bound_down;
        c_addr_lo_q <= s_addr_lo;
      end
    end
  end

  // An op of the same queue three stages ahead writes its context in the cycle
  // of the RAM read, so stage B takes the copy of stage D. The select is
  // compared a cycle early, while that op is in stage C. The walk word is read
  // in stage B and takes the walk copy of stage D in stage S.
  assign b_after_c = c_valid_q && (c_op_q.qid == b_op_q.qid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_fwd_q <= 1'b0;
      s_fwd_q <= 1'b0;
    end else begin
      b_fwd_q <= accept && c_valid_q && (c_op_q.qid == pick_qid);
      s_fwd_q <= b_valid_q && b_after_c;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE C: SECOND HALF AND WRITE
  // ---------------------------------------------------------------------------
  logic [DiffW-1:0] c_room;
  logic [DiffW-1:0] c_fill_limit;
  logic c_take_all;
  logic [QCntW-1:0] c_granted;
  logic [QCntW-1:0] c_reserved_after;
  logic c_wrap;
  logic c_can_post;
  logic c_admin_cq;
  logic c_has_slot;
  logic [31:0] c_addr_hi;

  logic c_cfg_we;
  logic c_ptr_we;
  logic c_set_valid;
  logic c_clr_valid;
  logic c_bad_db;
  logic [1:0] c_bad_cause;
  hn_cq_rsp_t c_rsp;

  // Walk step
  hn_walk_tag_t c_page_tag;
  logic c_page_live;
  logic c_walk_create;
  logic c_walk_move;
  logic c_walk_page;
  logic c_page_stale;
  logic c_walk_fill;
  logic c_delete_wait;

  assign c_page_tag = hn_walk_tag_t'(c_op_q.value[$bits(hn_walk_tag_t)-1:0]);
  assign c_page_live = c_qvalid_q && c_list_q && (c_page_tag.epoch == epoch) &&
      (c_page_tag.gen == c_wflags_q.gen);
  assign c_walk_create = c_valid_q && (c_op_q.kind == CqOpCreate) && Enterprise &&
      !c_op_q.create.pc;
  assign c_walk_move = c_valid_q && (c_op_q.kind == CqOpPost) && c_list_q && c_can_post;
  assign c_walk_page = c_valid_q && (c_op_q.kind == CqOpPage) && c_page_live;

  // A pointer for a deleted, recreated or reset queue is dropped
  assign c_page_stale = (c_op_q.kind == CqOpPage) && !c_page_live && (c_page_tag.epoch == epoch);

  // A Delete is refused while a list read of the CQ is out, and the queue
  // management engine sends it again. The create count in the read tag wraps,
  // so an answer held over several creates would otherwise match a later one.
  assign c_delete_wait = c_qvalid_q && c_list_q && c_wflags_q.busy;

  // Room is size - 1 - occupied - reserved
  assign c_fill_limit = c_fill_limit_q;
  assign c_room = c_room_q;
  assign c_take_all = !c_fill_limit[DiffW-1] && !c_short_q;

  always_comb begin
    if (c_take_all) begin
      c_granted = c_op_q.value;
      c_reserved_after = QCntW'(c_want_total_q);
    end else if (c_room[DiffW-1] || c_fill_limit[DiffW-1]) begin
      c_granted = '0;
      c_reserved_after = c_ptr_q.reserved;
    end else begin
      c_granted = QCntW'(c_room);
      c_reserved_after = QCntW'(c_fill_limit);
    end
  end

  // The admin CQ takes no reservations, because firmware may hold Asynchronous
  // Event Requests against it indefinitely. Its posts check room instead.
  assign c_wrap = (c_tail_inc_q == c_size_q);
  assign c_admin_cq = (c_op_q.qid == '0);
  assign c_has_slot = c_admin_cq ? (!c_fill_limit[DiffW-1] && (c_fill_limit != '0)) :
      (c_ptr_q.reserved != '0);
  assign c_can_post = c_qvalid_q && c_has_slot && (!c_list_q || c_view_q.in_cur || c_view_q.in_next);
  assign c_addr_hi = c_cfg_q.base[63:32] + 32'(c_addr_lo_q[32]);

  always_comb begin
    c_cfg_new = c_cfg_q;
    c_ptr_new = c_ptr_q;
    c_cfg_we = 1'b0;
    c_ptr_we = 1'b0;
    c_set_valid = 1'b0;
    c_clr_valid = 1'b0;
    c_bad_db = 1'b0;
    c_bad_cause = 2'd0;

    c_rsp = '0;
    c_rsp.kind = c_op_q.kind;
    c_rsp.src = c_op_q.src;
    c_rsp.qid = c_op_q.qid;
    c_rsp.tag = c_op_q.tag;

    unique case (c_op_q.kind)
      CqOpHead: begin
        if (c_qvalid_q && c_head_ok_q && (c_released_q <= c_occupied_q)) begin
          c_ptr_new.head = QIdxW'(c_op_q.value);
          c_ptr_we = 1'b1;
        end else begin
          c_bad_db = 1'b1;
          c_bad_cause = !c_qvalid_q ? 2'd0 : !c_head_ok_q ? 2'd1 : 2'd2;
        end
        c_rsp.ok = !c_bad_db;
        c_rsp.index = QIdxW'(c_op_q.value);
      end

      CqOpReserve: begin
        if (c_qvalid_q && !c_admin_cq) begin
          c_ptr_new.reserved = c_reserved_after;
          c_ptr_we = 1'b1;
          c_rsp.ok = (c_granted != '0);
          c_rsp.count = c_granted;
        end
      end

      CqOpUnreserve: begin
        if (c_qvalid_q) begin
          c_ptr_new.reserved = QCntW'(c_unreserved_q);
          c_ptr_we = 1'b1;
        end
        c_rsp.ok = c_qvalid_q;
        c_rsp.count = c_ptr_new.reserved;
      end

      CqOpPost: begin
        if (c_can_post) begin
          c_ptr_new.tail  = c_wrap ? '0 : QIdxW'(c_tail_inc_q);
          c_ptr_new.phase = c_ptr_q.phase ^ c_wrap;
          if (!c_admin_cq) c_ptr_new.reserved = c_reserved_dec_q;
          c_ptr_we = 1'b1;
          c_rsp.index = c_ptr_q.tail;
          c_rsp.phase = c_ptr_q.phase;
          c_rsp.addr = c_list_q ? c_view_q.slot_addr : {c_addr_hi, c_addr_lo_q[31:0]};
        end
        c_rsp.ok = c_can_post;
      end

      CqOpCreate: begin
        c_cfg_new.base = c_op_q.create.base;
        c_cfg_new.qsize = c_op_q.create.qsize;
        c_cfg_new.pc = c_op_q.create.pc || !Enterprise;
        c_cfg_new.cmb = c_op_q.create.cmb && CmbEn;
        c_cfg_new.vector = c_op_q.create.vector;
        c_cfg_new.ien = c_op_q.create.ien;
        c_cfg_new.wide = c_wide_q;
        c_ptr_new = '0;
        c_ptr_new.phase = 1'b1;
        c_cfg_we = 1'b1;
        c_ptr_we = 1'b1;
        c_set_valid = 1'b1;
        c_rsp.ok = 1'b1;
      end

      // The response of a page op that fills a slot wakes posts waiting for it
      CqOpPage: begin
        c_rsp.ok = c_walk_page && c_walk_fill;
      end

      CqOpDelete: begin
        c_clr_valid = !c_delete_wait;
        c_rsp.ok = c_qvalid_q;
        c_rsp.count = QCntW'(c_delete_wait);
      end

      CqOpBind, CqOpUnbind: begin
        if (c_qvalid_q) begin
          c_ptr_new.bound = (c_op_q.kind == CqOpBind) ? c_bound_up_q : c_bound_down_q;
          c_ptr_we = 1'b1;
        end
        c_rsp.ok = c_qvalid_q;
        c_rsp.count = QCntW'(c_ptr_new.bound);
      end

      CqOpQuery: begin
        c_rsp.ok = c_qvalid_q;
        c_rsp.count = QCntW'(c_ptr_q.bound);
      end

      default: begin
        c_rsp.ok = 1'b0;
      end
    endcase

    // Context fields follow the state after the op, zero for a missing queue
    if (c_qvalid_q || c_set_valid) begin
      c_rsp.cmb = c_cfg_new.cmb;
      c_rsp.cqes = {1'b0, c_cfg_new.wide};
      c_rsp.vector = c_cfg_new.vector;
      c_rsp.ien = c_cfg_new.ien;
    end else begin
      c_rsp.index = '0;
      c_rsp.count = '0;
    end
  end

  assign cfg_we = init_busy || (c_valid_q && c_cfg_we);
  assign ptr_we = init_busy || (c_valid_q && c_ptr_we);
  assign ram_waddr = init_busy ? init_idx : c_op_q.qid;
  assign cfg_wdata = init_busy ? '0 : c_cfg_new;
  assign ptr_wdata = init_busy ? '0 : c_ptr_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (init_start) begin
      valid_q <= '0;
    end else if (c_valid_q) begin
      if (c_set_valid) valid_q[c_op_q.qid] <= 1'b1;
      if (c_clr_valid) valid_q[c_op_q.qid] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE D: RESPONSE AND FORWARDING COPY
  // ---------------------------------------------------------------------------
  hn_cq_rsp_t d_rsp_q;
  logic d_evt_q;
  logic [1:0] d_evt_cause_q;
  logic [QCntW-1:0] d_evt_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_qid_q <= '0;
      d_cfg_q <= '0;
      d_ptr_q <= '0;
      d_rsp_q <= '0;
      d_evt_q <= 1'b0;
      d_evt_cause_q <= '0;
      d_evt_value_q <= '0;
    end else begin
      d_valid_q <= c_valid_q;
      d_evt_q   <= c_valid_q && c_bad_db;
      if (c_valid_q) begin
        d_qid_q <= c_op_q.qid;
        d_cfg_q <= c_cfg_new;
        d_ptr_q <= c_ptr_new;
        d_rsp_q <= c_rsp;
        d_evt_cause_q <= c_bad_cause;
        d_evt_value_q <= c_op_q.value;
      end
    end
  end

  assign rsp_valid_o = d_valid_q;
  assign rsp_o = d_rsp_q;

  assign evt_valid_o = d_evt_q;
  assign evt_o.code = EvtBadDoorbell;
  assign evt_o.fn = '0;
  always_comb begin
    evt_o.arg = '0;
    evt_o.arg[31] = 1'b1;
    evt_o.arg[29:28] = d_evt_cause_q;
    evt_o.arg[16+:QidW] = d_qid_q;
    evt_o.arg[15:0] = d_evt_value_q[QIdxW-1:0];
  end

  // ---------------------------------------------------------------------------
  // PAGE WALK
  // ---------------------------------------------------------------------------
  if (Enterprise) begin : g_walk
    hn_walk_flags_t unused_flags;

    hn_qctx_walk_ctl #(
        .InFlight(4)
    ) u_walk (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .re_i        (b_valid_q),
        .raddr_i     (b_op_q.qid),
        .fwd_i       (s_fwd_q),
        .walk_o      (s_walk),
        .flags_o     (s_wflags),
        .c_valid_i   (c_valid_q),
        .c_qid_i     (c_op_q.qid),
        .c_walk_i    (c_walk_q),
        .c_flags_i   (c_wflags_q),
        .c_view_i    (c_view_q),
        .base_i      ((c_op_q.kind == CqOpCreate) ? c_op_q.create.base : c_cfg_q.base),
        .create_i    (c_walk_create),
        .move_i      (c_walk_move),
        .page_i      (c_walk_page),
        .stale_i     (c_page_stale),
        .ptr_i       (c_op_q.page),
        .err_i       (c_page_tag.err),
        .c_flags_o   (unused_flags),
        .fill_o      (c_walk_fill),
        .init_start_i(init_start),
        .init_busy_i (init_busy),
        .init_idx_i  (init_idx),
        .full_o      (walks_full),
        .epoch_o     (epoch),
        .req_valid_o (walk_valid_o),
        .req_o       (walk_o)
    );
  end else begin : g_no_walk
    assign s_walk = '0;
    assign s_wflags = '0;
    assign c_walk_fill = 1'b0;
    assign walks_full = 1'b0;
    assign epoch = 1'b0;
    assign walk_valid_o = 1'b0;
    assign walk_o = '0;

    logic unused_walk;
    assign unused_walk = ^{c_op_q.page, c_walk_q, c_wflags_q, c_view_q, c_page_tag,
                           c_walk_create, c_walk_move, c_page_stale};
  end

  assign walk_clear_o = init_start;

  // ---------------------------------------------------------------------------
  // INITIALIZER
  // ---------------------------------------------------------------------------
  hn_qctx_init u_init (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (ctrl_i.clear),
      .drained_i(!b_valid_q && !s_valid_q && !c_valid_q),
      .waiting_o(init_waiting),
      .start_o  (init_start),
      .busy_o   (init_busy),
      .idx_o    (init_idx)
  );

  logic unused_bits;
  assign unused_bits = ^{ctrl_i, c_unreserved_q[DiffW-1:QCntW], d_evt_value_q[QCntW-1:QIdxW]};

  assign idle_o = !init_waiting && !init_busy && !b_valid_q && !s_valid_q && !c_valid_q &&
      !d_valid_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(fwd_matches_a, b_valid_q |-> (b_fwd_q == (d_valid_q && (d_qid_q == b_op_q.qid))))
  `HN_ASSERT(s_fwd_matches_a, s_valid_q |-> (s_fwd_q == (d_valid_q && (d_qid_q == s_op_q.qid))))
  `HN_ASSERT(fast_sums_a, s_valid_q |-> (s_sums == cq_sums(s_ptr.head, s_ptr.tail, s_ptr.reserved,
                                                           s_cfg.qsize, s_op_q.value)))
  `HN_ASSERT(
      steps_a,
      c_valid_q |-> (c_reserved_dec_q == c_ptr_q.reserved - 1'b1) && (c_bound_up_q == c_ptr_q.bound + 1'b1) && (c_bound_down_q == c_ptr_q.bound - 1'b1))
  `HN_ASSERT(cfg_kept_unwritten_a, c_valid_q && !c_cfg_we |-> (c_cfg_new == c_cfg_q))
  `HN_ASSERT(ptr_kept_unwritten_a, c_valid_q && !c_ptr_we |-> (c_ptr_new == c_ptr_q))
  `HN_ASSERT(no_same_queue_b2b_a, b_valid_q && s_valid_q |-> b_op_q.qid != s_op_q.qid)
  `HN_ASSERT(no_same_queue_s2c_a, s_valid_q && c_valid_q |-> s_op_q.qid != c_op_q.qid)
  `HN_ASSERT(no_op_in_init_a, init_busy |-> !b_valid_q && !s_valid_q && !c_valid_q)
  `HN_ASSERT(
      unreserve_owed_a,
      c_valid_q && c_qvalid_q && c_op_q.kind == CqOpUnreserve |-> c_op_q.value <= c_ptr_q.reserved)
  `HN_ASSERT(unbind_owed_a,
             c_valid_q && c_qvalid_q && c_op_q.kind == CqOpUnbind |-> c_ptr_q.bound != '0)
  `HN_ASSERT(
      never_overrun_a,
      c_valid_q && c_op_q.kind == CqOpPost && c_can_post |-> c_occupied_q < SizeW'(c_cfg_q.qsize))
  `HN_ASSERT(
      reserved_in_room_a,
      c_valid_q && c_qvalid_q |-> DiffW'(c_occupied_q) + DiffW'(c_ptr_q.reserved) <= DiffW'(c_cfg_q.qsize))
  `HN_ASSERT(reserved_below_size_a,
             c_valid_q && c_qvalid_q |-> DiffW'(c_ptr_q.reserved) <= DiffW'(c_cfg_q.qsize))
  // A give-back that lands on the wrong incarnation of a CQ shows here first
  `HN_ASSERT(
      reserved_after_in_room_a,
      c_valid_q && c_qvalid_q && c_ptr_we && (c_op_q.kind == CqOpReserve || c_op_q.kind == CqOpUnreserve) |-> (DiffW'(c_occupied_q) + DiffW'(c_ptr_new.reserved) <= DiffW'(c_cfg_q.qsize)))
  `HN_ASSERT(
      ring_sums_a,
      c_valid_q |-> (c_occupied_q == ((c_ptr_q.tail < c_ptr_q.head) ? SizeW'(c_ptr_q.tail) + SizeW'(c_cfg_q.qsize) + 1'b1 - SizeW'(c_ptr_q.head) : SizeW'(c_ptr_q.tail) - SizeW'(c_ptr_q.head))) && (c_released_q == ((c_op_q.value < SizeW'(c_ptr_q.head)) ? SizeW'(c_op_q.value) + SizeW'(c_cfg_q.qsize) + 1'b1 - SizeW'(c_ptr_q.head) : SizeW'(c_op_q.value) - SizeW'(c_ptr_q.head))) && (c_head_ok_q == (c_op_q.value < c_size_q)) && (c_want_total_q == DiffW'(c_ptr_q.reserved) + DiffW'(c_op_q.value)) && (c_unreserved_q == DiffW'(c_ptr_q.reserved) - DiffW'(c_op_q.value)))
  `HN_ASSERT(
      fill_sums_a,
      c_valid_q && c_qvalid_q |-> (c_fill_limit == DiffW'(c_cfg_q.qsize) - DiffW'(c_occupied_q)) && (c_room == c_fill_limit - DiffW'(c_ptr_q.reserved)) && (c_take_all == (!c_fill_limit[DiffW-1] && (c_want_total_q <= c_fill_limit))))
  // List walk of a PRP-list CQ
  `HN_ASSERT(list_page_busy_a, c_walk_page |-> c_wflags_q.busy)
  `HN_ASSERT(list_next_idle_a,
             c_valid_q && c_qvalid_q && c_list_q |-> !(c_wflags_q.next_ok && c_wflags_q.busy))
  // Create takes a CQ list on a page boundary, and 65,536 entries of 32 bytes
  // fill 512 pages of 4 KiB, so no CQ list page ends in a chain entry
  `HN_ASSERT(list_no_chain_a, c_walk_page |-> !c_view_q.chain)
  // Delete waits for the list reads of its CQ, so within one epoch every
  // pointer reaches the incarnation that asked for it
  `HN_ASSERT(list_page_current_a, !(c_valid_q && c_page_stale))
  `HN_COVER(delete_wait_c, c_valid_q && (c_op_q.kind == CqOpDelete) && c_delete_wait)
  `HN_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)
  `HN_ASSERT(rsp_known_a, rsp_valid_o |-> !$isunknown(rsp_o))

endmodule
