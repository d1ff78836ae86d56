// Ordered read-modify-write pipeline over the submission queue contexts.
module hn_qctx_sqpipe
  import hn_pkg::*;
  import hn_qctx_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  hn_ctrl_t                          ctrl_i,
    input  logic         [ SqInputs-1:0]      op_valid_i,
    output logic         [ SqInputs-1:0]      op_ready_o,
    input  hn_sq_op_t    [ SqInputs-1:0]      op_i,
    input  logic         [ SqInputs-1:0]      hold_i,
    output logic                              rsp_valid_o,
    output hn_sq_rsp_t                        rsp_o,
    output logic                              evt_valid_o,
    output hn_event_t                         evt_o,
    output logic                              walk_valid_o,
    output hn_walk_req_t                      walk_o,
    output logic                              walk_clear_o,
    output logic         [NumQueues-1:0]      elig_o,
    output logic         [NumQueues-1:0][1:0] prio_o,
    output logic                              idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned SizeW = QCntW;  // queue size, up to 65536
  localparam int unsigned DiffW = QCntW + 1;  // signed position difference

  // ---------------------------------------------------------------------------
  // STATE FLOPS
  // ---------------------------------------------------------------------------
  logic [NumQueues-1:0] valid_q;
  logic [NumQueues-1:0] pending_q;
  logic [NumQueues-1:0] deleting_q;
  logic [NumQueues-1:0] list_q;  // built from a PRP list
  logic [NumQueues-1:0] page_ok_q;  // page of the fetch position is known
  logic epoch;
  logic walks_full;
  logic [NumQueues-1:0][1:0] prio_q;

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
  hn_sq_op_t b_op_q;
  logic b_wide_q;

  hn_qctx_pick #(
      .Inputs   (SqInputs),
      .PageInput(InPage),
      .op_t     (hn_sq_op_t)
  ) u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .op_valid_i  (op_valid_i),
      .op_ready_o  (op_ready_o),
      .op_i        (op_i),
      .hold_i      (hold_i),
      .walks_full_i(walks_full),
      .stall_i     (init_waiting || init_busy),
      .wide_i      (ctrl_i.iosqes == 4'd7),
      .accept_o    (accept),
      .pick_qid_o  (pick_qid),
      .b_valid_o   (b_valid_q),
      .b_op_o      (b_op_q),
      .b_wide_o    (b_wide_q)
  );

  // Queue state bits of the pick are read in two steps, the group of 32 here
  // and the bit in stage B, because one 513-way mux does not fit in stage B.
  localparam int unsigned StateGroupW = 5;
  localparam int unsigned StateGroup = 1 << StateGroupW;

  logic [StateGroup-1:0] a_valid_group;
  logic [StateGroup-1:0] a_deleting_group;
  logic [StateGroup-1:0] b_valid_group_q;
  logic [StateGroup-1:0] b_deleting_group_q;
  logic d_qvalid_q;  // queue state after the op in stage D
  logic d_deleting_q;

  always_comb begin
    a_valid_group = '0;
    a_deleting_group = '0;
    for (int q = 0; q < int'(NumQueues); q++) begin
      if (pick_qid[QidW-1:StateGroupW] == (QidW - StateGroupW)'(q >> StateGroupW)) begin
        a_valid_group[q%StateGroup] = valid_q[q];
        a_deleting_group[q%StateGroup] = deleting_q[q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_group_q <= '0;
      b_deleting_group_q <= '0;
    end else if (accept) begin
      b_valid_group_q <= a_valid_group;
      b_deleting_group_q <= a_deleting_group;
    end
  end

  // ---------------------------------------------------------------------------
  // CONTEXT RAMS
  // ---------------------------------------------------------------------------
  logic cfg_we;
  logic ptr_we;
  logic [QidW-1:0] ram_waddr;
  hn_sq_cfg_t cfg_wdata;
  hn_sq_ptr_t ptr_wdata;
  hn_sq_cfg_t cfg_rdata;
  hn_sq_ptr_t ptr_rdata;

  hn_ram_1r1w #(
      .Words(NumQueues),
      .Width($bits(hn_sq_cfg_t))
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
      .Width($bits(hn_sq_ptr_t))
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
  // STAGE B: READ AND FIRST HALF
  // ---------------------------------------------------------------------------
  logic d_valid_q;
  logic [QidW-1:0] d_qid_q;
  hn_sq_cfg_t d_cfg_q;
  hn_sq_ptr_t d_ptr_q;

  hn_sq_cfg_t b_cfg;
  hn_sq_ptr_t b_ptr;
  logic b_fwd;
  logic b_fwd_q;  // stage D will hold the queue of stage B
  logic b_fwd_cfg_q;  // and has written its configuration
  logic b_fwd_pos_q;  // or its tail or fetch pointer
  logic b_fwd_cnt_q;  // or its head or outstanding count
  logic b_qvalid;
  logic b_deleting;
  logic [SizeW-1:0] b_size;
  logic [DiffW-1:0] b_fill;
  logic [DiffW-1:0] b_wrap;  // fill plus size, less one
  logic [SizeW-1:0] b_avail;
  logic b_avail_big;
  logic [BatchW-1:0] b_avail8;
  logic b_end_big;
  logic [BatchW-1:0] b_to_end8;
  logic [QIdxW-1:0] b_page_mask;
  logic b_page_last8;
  logic b_block_last8;
  logic [BatchW-1:0] b_to_page;
  logic [22:0] b_offset;
  logic [32:0] b_addr_lo;
  logic [23:0] b_addr_low;
  logic [9:0] b_base_inc;
  logic [DiffW-1:0] b_head_sum;
  logic [DiffW:0] b_head_over;  // head sum less the size, its sign the wrap
  logic [DiffW-1:0] b_fetch_back;
  logic [DiffW-1:0] b_fetch_ahead;  // fetch back plus the size
  logic [QCntW-1:0] b_owed_back;
  logic [QCntW-1:0] b_owed_dec;
  logic [DiffW-1:0] b_tail_back;  // tail less the size, which a wrapped unclaim is compared to
  logic b_tail_ok;

  // An op that left a field alone carries the value the RAM holds, so each
  // field group is forwarded under its own select, decoded a cycle early.
  assign b_fwd = b_fwd_q;
  assign b_cfg = b_fwd_cfg_q ? d_cfg_q : cfg_rdata;
  always_comb begin
    b_ptr = ptr_rdata;
    if (b_fwd_pos_q) begin
      b_ptr.tail  = d_ptr_q.tail;
      b_ptr.fetch = d_ptr_q.fetch;
    end
    if (b_fwd_cnt_q) begin
      b_ptr.head        = d_ptr_q.head;
      b_ptr.outstanding = d_ptr_q.outstanding;
    end
  end
  // The op in stage C during the pick wrote its queue after the group was read
  assign b_qvalid = b_fwd ? d_qvalid_q : b_valid_group_q[b_op_q.qid[StateGroupW-1:0]];
  assign b_deleting = b_fwd ? d_deleting_q : b_deleting_group_q[b_op_q.qid[StateGroupW-1:0]];

  // Availability and room to the queue end, capped at a batch
  assign b_size = SizeW'(b_cfg.qsize) + 1'b1;
  assign b_fill = DiffW'(b_ptr.tail) - DiffW'(b_ptr.fetch);
  assign b_wrap = DiffW'(b_ptr.tail) + DiffW'(b_cfg.qsize) - DiffW'(b_ptr.fetch);
  assign b_avail = b_fill[DiffW-1] ? SizeW'(b_wrap) + 1'b1 : SizeW'(b_fill);

  assign {b_avail_big, b_avail8, b_end_big, b_to_end8} = sq_caps(
      b_ptr.tail, b_ptr.fetch, b_cfg.qsize
  );

  // Entries per 4 KiB (contiguous) or per memory page (list), as a slot mask
  always_comb begin
    logic [4:0] shift;
    shift = b_cfg.wide ? 5'd5 : 5'd6;
    if (!b_cfg.pc) shift = shift + 5'(ctrl_i.mps);
    b_page_mask = QIdxW'((32'd1 << shift) - 32'd1);
  end

  // Every batch stops at its 4 KiB block, which lies inside a list queue page
  assign b_page_last8 = &(b_ptr.fetch[QIdxW-1:3] | ~b_page_mask[QIdxW-1:3]);
  assign b_block_last8 = &b_ptr.fetch[4:3] && (b_cfg.wide || b_ptr.fetch[5]);
  assign b_to_page = b_block_last8 ? (BatchW'(MaxBatch) - BatchW'(b_ptr.fetch[2:0])) :
      BatchW'(MaxBatch);

  assign b_offset = b_cfg.wide ? {b_ptr.fetch, 7'd0} : {1'b0, b_ptr.fetch, 6'd0};
  // Carry select on the upper base bits, which the offset never reaches
  assign b_addr_low = {1'b0, b_cfg.base[22:0]} + 24'(b_offset);
  assign b_base_inc = {1'b0, b_cfg.base[31:23]} + 10'(1);
  assign b_addr_lo = b_addr_low[23] ? {b_base_inc, b_addr_low[22:0]} :
      {1'b0, b_cfg.base[31:23], b_addr_low[22:0]};

  // List walk view
  hn_walk_t b_walk;
  hn_walk_flags_t b_wflags;
  hn_walk_view_t b_view;
  logic b_list;

  assign b_list = Enterprise && !b_cfg.pc;

  hn_qctx_walk_view u_view (
      .walk_i       (b_walk),
      .flags_i      (b_wflags),
      .pos_i        (b_ptr.fetch),
      .qsize_i      (b_cfg.qsize),
      .entry_shift_i(b_cfg.wide ? 3'd3 : 3'd2),
      .mps_i        (ctrl_i.mps),
      .view_o       (b_view)
  );

  // Both sides of the head and fetch wraps and the count updates are summed
  // here, so stage C only selects before the pointer RAM write.
  assign {b_head_sum, b_head_over, b_fetch_back, b_fetch_ahead, b_owed_back, b_owed_dec,
          b_tail_back} = sq_sums(
      b_ptr.tail, b_ptr.fetch, b_ptr.head, b_ptr.outstanding, b_cfg.qsize, b_op_q.value
  );
  assign b_tail_ok = (b_op_q.value <= QCntW'(b_cfg.qsize));

  // Stage C registers
  logic c_valid_q;
  hn_sq_op_t c_op_q;
  logic c_wide_q;
  hn_sq_cfg_t c_cfg_q;
  hn_sq_ptr_t c_ptr_q;
  logic c_qvalid_q;
  logic c_deleting_q;
  logic [SizeW-1:0] c_size_q;
  logic [SizeW-1:0] c_avail_q;  // for the check only
  logic [BatchW-1:0] c_avail8_q;
  logic c_avail_big_q;
  logic [BatchW-1:0] c_to_end8_q;
  logic c_end_big_q;
  logic [BatchW-1:0] c_to_page_q;
  logic [BatchW-1:0] c_limit8_q;
  logic [32:0] c_addr_lo_q;
  logic [DiffW-1:0] c_head_sum_q;
  logic [DiffW:0] c_head_over_q;
  logic [DiffW-1:0] c_fetch_back_q;
  logic [DiffW-1:0] c_fetch_ahead_q;
  logic [QCntW-1:0] c_owed_back_q;
  logic [QCntW-1:0] c_owed_dec_q;
  logic [DiffW-1:0] c_tail_back_q;
  logic c_tail_ok_q;
  logic c_page_last8_q;
  logic c_list_q;
  hn_walk_t c_walk_q;
  hn_walk_flags_t c_wflags_q;
  hn_walk_view_t c_view_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_op_q <= '0;
      c_wide_q <= 1'b0;
      c_cfg_q <= '0;
      c_ptr_q <= '0;
      c_qvalid_q <= 1'b0;
      c_deleting_q <= 1'b0;
      c_size_q <= '0;
      c_avail_q <= '0;
      c_avail8_q <= '0;
      c_avail_big_q <= 1'b0;
      c_to_end8_q <= '0;
      c_end_big_q <= 1'b0;
      c_to_page_q <= '0;
      c_limit8_q <= '0;
      c_addr_lo_q <= '0;
      c_head_sum_q <= '0;
      c_head_over_q <= '0;
      c_fetch_back_q <= '0;
      c_fetch_ahead_q <= '0;
      c_owed_back_q <= '0;
      c_owed_dec_q <= '0;
      c_tail_back_q <= '0;
      c_tail_ok_q <= 1'b0;
      c_page_last8_q <= 1'b0;
      c_list_q <= 1'b0;
      c_walk_q <= '0;
      c_wflags_q <= '0;
      c_view_q <= '0;
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_op_q <= b_op_q;
        c_wide_q <= b_wide_q;
        c_cfg_q <= b_cfg;
        c_ptr_q <= b_ptr;
        c_qvalid_q <= b_qvalid;
        c_deleting_q <= b_deleting;
        c_size_q <= b_size;
        c_avail_q <= b_avail;
        c_avail8_q <= b_avail8;
        c_avail_big_q <= b_avail_big;
        c_to_end8_q <= b_to_end8;
        c_end_big_q <= b_end_big;
        c_to_page_q <= b_to_page;
        c_limit8_q <= min8((QCntW + 1)'(b_op_q.value));
        c_addr_lo_q <= b_addr_lo;
        c_head_sum_q <= b_head_sum;
        c_head_over_q <= b_head_over;
        c_fetch_back_q <= b_fetch_back;
        c_fetch_ahead_q <= b_fetch_ahead;
        c_owed_back_q <= b_owed_back;
        c_owed_dec_q <= b_owed_dec;
        c_tail_back_q <= b_tail_back;
        c_tail_ok_q <= b_tail_ok;
        c_page_last8_q <= b_page_last8;
        c_list_q <= b_list;
        c_walk_q <= b_walk;
        c_wflags_q <= b_wflags;
        c_view_q <= b_view;
      end
    end
  end

  // The op in stage C moves to stage D as the picked op enters stage B, so the
  // forward select is compared a cycle early.
  logic c_next_fwd;

  assign c_next_fwd = accept && c_valid_q && (c_op_q.qid == pick_qid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_fwd_q <= 1'b0;
      b_fwd_cfg_q <= 1'b0;
      b_fwd_pos_q <= 1'b0;
      b_fwd_cnt_q <= 1'b0;
    end else begin
      b_fwd_q <= c_next_fwd;
      b_fwd_cfg_q <= c_next_fwd && (c_op_q.kind == SqOpCreate);
      b_fwd_pos_q <= c_next_fwd &&
          (c_op_q.kind inside {SqOpCreate, SqOpTail, SqOpClaim, SqOpUnclaim});
      b_fwd_cnt_q <= c_next_fwd &&
          (c_op_q.kind inside {SqOpCreate, SqOpClaim, SqOpUnclaim, SqOpConsume, SqOpRetire});
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE C: SECOND HALF AND WRITE
  // ---------------------------------------------------------------------------
  logic [BatchW-1:0] c_grant;
  logic c_grant_any;
  logic c_avail_bound;  // the grant takes every entry there is
  logic c_end_bound;  // the grant reaches the queue end
  logic c_page_bound;  // the grant reaches the page end
  logic c_can_fetch;
  logic c_take_avail;
  logic c_take_end;
  logic c_take_page;
  logic [BatchW-1:0] c_bound_min;  // the grant before the fetch check
  logic [BatchW:0] c_fetch_low;
  logic [SizeW-BatchW-1:0] c_fetch_high;
  logic [SizeW-BatchW-1:0] c_fetch_high_inc;
  logic [SizeW-1:0] c_fetch_inc;
  logic [SizeW-1:0] c_fetch_fwd;
  logic [BatchW:0] c_owed_low;
  logic [QCntW-BatchW-1:0] c_owed_high;
  logic [QCntW-BatchW-1:0] c_owed_high_inc;
  logic [QCntW-1:0] c_owed_new;
  logic [DiffW-1:0] c_fetch_wrap;
  logic [DiffW-1:0] c_head_wrap;
  logic [QIdxW-1:0] c_fetch_new;
  logic [QIdxW-1:0] c_head_new;
  logic [31:0] c_addr_hi;

  hn_sq_cfg_t c_cfg_new;
  hn_sq_ptr_t c_ptr_new;
  logic c_cfg_we;
  logic c_ptr_we;
  logic c_set_valid;
  logic c_clr_valid;
  logic c_set_deleting;
  logic c_pending_we;
  logic c_pending_new;
  logic c_bad_db;
  logic [1:0] c_bad_cause;
  hn_sq_rsp_t c_rsp;
  logic c_page_ok_we;
  logic c_page_ok_new;
  logic c_crossed;

  // Walk step
  hn_walk_tag_t c_page_tag;
  logic c_page_live;
  logic c_walk_create;
  logic c_walk_move;
  logic c_walk_page;
  logic c_page_stale;
  hn_walk_flags_t c_wflags_new;
  logic c_walk_fill;

  assign c_page_tag = hn_walk_tag_t'(c_op_q.value[$bits(hn_walk_tag_t)-1:0]);
  assign c_page_live = c_qvalid_q && c_list_q && (c_page_tag.epoch == epoch) &&
      (c_page_tag.gen == c_wflags_q.gen);
  assign c_walk_create = c_valid_q && (c_op_q.kind == SqOpCreate) && Enterprise &&
      !c_op_q.create.pc;
  assign c_walk_move = c_valid_q && (c_op_q.kind == SqOpClaim) && c_list_q && c_grant_any;
  assign c_walk_page = c_valid_q && (c_op_q.kind == SqOpPage) && c_page_live;

  // A pointer for a deleted, recreated or reset queue is dropped
  assign c_page_stale = (c_op_q.kind == SqOpPage) && !c_page_live && (c_page_tag.epoch == epoch);

  // Which bound sets the grant is found by compares of the bounds alone, so
  // the pending and page bits, which fan out to every queue, never wait for
  // the grant itself.
  assign c_avail_bound = (c_avail8_q <= c_limit8_q) && (c_avail8_q <= c_to_end8_q) &&
      (c_avail8_q <= c_to_page_q);
  assign c_end_bound = (c_to_end8_q <= c_limit8_q) && (c_to_end8_q <= c_avail8_q) &&
      (c_to_end8_q <= c_to_page_q);
  assign c_page_bound = (c_to_page_q <= c_limit8_q) && (c_to_page_q <= c_avail8_q) &&
      (c_to_page_q <= c_to_end8_q);
  assign c_grant_any = c_can_fetch && (c_limit8_q != '0) && (c_avail8_q != '0) &&
      (c_to_end8_q != '0) && (c_to_page_q != '0);

  // The claim stops at the page end, so the fetch pointer leaves the page only
  // when the grant reaches that end or wraps the queue. A grant that reaches
  // the queue end equals the room to it, which is then within a batch.
  assign c_crossed = (!c_end_big_q && c_end_bound) || (c_page_last8_q && c_page_bound);

  assign c_can_fetch = c_qvalid_q && !c_deleting_q &&
      (!c_list_q || c_view_q.in_cur || c_view_q.in_next);

  // Tied bounds hold equal values, so the first of them is taken
  assign c_take_avail = c_avail_bound;
  assign c_take_end = c_end_bound && !c_avail_bound;
  assign c_take_page = c_page_bound && !c_avail_bound && !c_end_bound;

  always_comb begin
    c_bound_min = c_limit8_q;
    if (c_take_avail) c_bound_min = c_avail8_q;
    if (c_take_end) c_bound_min = c_to_end8_q;
    if (c_take_page) c_bound_min = c_to_page_q;
  end

  assign c_grant = c_can_fetch ? c_bound_min : '0;

  // Only the low bits add the grant, and their carry selects an upper part
  // incremented ahead of the compares. A full adder behind the compares did
  // not meet the clock. The pointer wraps when the grant reaches the queue
  // end, which the bound compares already tell.
  assign c_fetch_low = (BatchW + 1)'(c_ptr_q.fetch[BatchW-1:0]) + (BatchW + 1)'(c_bound_min);
  assign c_fetch_high = (SizeW - BatchW)'(c_ptr_q.fetch[QIdxW-1:BatchW]);
  assign c_fetch_high_inc = c_fetch_high + 1'b1;
  assign c_fetch_inc = {
    c_fetch_low[BatchW] ? c_fetch_high_inc : c_fetch_high, c_fetch_low[BatchW-1:0]
  };
  assign c_fetch_fwd = (!c_end_big_q && c_end_bound) ? '0 : c_fetch_inc;

  assign c_owed_low = (BatchW + 1)'(c_ptr_q.outstanding[BatchW-1:0]) + (BatchW + 1)'(c_bound_min);
  assign c_owed_high = c_ptr_q.outstanding[QCntW-1:BatchW];
  assign c_owed_high_inc = c_owed_high + 1'b1;
  assign c_owed_new = {c_owed_low[BatchW] ? c_owed_high_inc : c_owed_high, c_owed_low[BatchW-1:0]};

  assign c_fetch_wrap = c_fetch_back_q[DiffW-1] ? c_fetch_ahead_q : c_fetch_back_q;
  assign c_head_wrap = c_head_over_q[DiffW] ? c_head_sum_q : DiffW'(c_head_over_q);
  assign c_addr_hi = c_cfg_q.base[63:32] + 32'(c_addr_lo_q[32]);

  always_comb begin
    c_cfg_new = c_cfg_q;
    c_ptr_new = c_ptr_q;
    c_cfg_we = 1'b0;
    c_ptr_we = 1'b0;
    c_set_valid = 1'b0;
    c_clr_valid = 1'b0;
    c_set_deleting = 1'b0;
    c_pending_we = 1'b0;
    c_pending_new = 1'b0;
    c_page_ok_we = 1'b0;
    c_page_ok_new = 1'b0;
    c_bad_db = 1'b0;
    c_bad_cause = 2'd0;
    c_fetch_new = c_ptr_q.fetch;
    c_head_new = c_ptr_q.head;

    c_rsp = '0;
    c_rsp.kind = c_op_q.kind;
    c_rsp.src = c_op_q.src;
    c_rsp.qid = c_op_q.qid;

    unique case (c_op_q.kind)
      SqOpTail: begin
        if (c_qvalid_q && c_tail_ok_q) begin
          c_ptr_new.tail = QIdxW'(c_op_q.value);
          c_ptr_we = 1'b1;
          c_pending_we = 1'b1;
          c_pending_new = (QIdxW'(c_op_q.value) != c_ptr_q.fetch);
        end else begin
          c_bad_db = 1'b1;
          c_bad_cause = c_qvalid_q ? 2'd1 : 2'd0;
        end
        c_rsp.ok = !c_bad_db;
        c_rsp.index = QIdxW'(c_op_q.value);
      end

      SqOpClaim: begin
        if (c_grant_any) begin
          c_fetch_new = QIdxW'(c_fetch_fwd);
          c_ptr_new.fetch = c_fetch_new;
          c_ptr_new.outstanding = c_owed_new;
          c_ptr_we = 1'b1;
        end
        if (c_can_fetch) begin
          c_pending_we  = 1'b1;
          c_pending_new = c_avail_big_q || !c_avail_bound;
        end
        if (c_list_q && c_grant_any) begin
          c_page_ok_we  = 1'b1;
          c_page_ok_new = !c_crossed || c_view_q.single || c_wflags_new.next_ok;
        end
        c_rsp.ok = c_grant_any;
        c_rsp.index = c_ptr_q.fetch;
        c_rsp.count = c_grant;
        c_rsp.addr = c_list_q ? c_view_q.slot_addr : {c_addr_hi, c_addr_lo_q[31:0]};
      end

      SqOpUnclaim: begin
        c_fetch_new = QIdxW'(c_fetch_wrap);
        if (c_qvalid_q) begin
          c_ptr_new.fetch = c_fetch_new;
          c_ptr_new.outstanding = c_owed_back_q;
          c_ptr_we = 1'b1;
          c_pending_we = 1'b1;
          // The wrapped pointer meets the tail where the unwrapped one meets
          // the tail less the size, so no compare waits for the wrap.
          c_pending_new = c_fetch_back_q[DiffW-1] ? (c_fetch_back_q != c_tail_back_q) :
              (c_fetch_back_q != DiffW'(c_ptr_q.tail));
          // An unclaim returns the end of the last claim, which lies in cur
          c_page_ok_we = c_list_q;
          c_page_ok_new = 1'b1;
        end
        c_rsp.ok = c_qvalid_q;
        c_rsp.index = c_fetch_new;
      end

      SqOpConsume: begin
        c_head_new = QIdxW'(c_head_wrap);
        if (c_qvalid_q) begin
          c_ptr_new.head = c_head_new;
          c_ptr_we = 1'b1;
        end
        c_rsp.ok = c_qvalid_q;
        c_rsp.index = c_head_new;
      end

      SqOpRetire: begin
        if (c_qvalid_q) begin
          c_ptr_new.outstanding = c_owed_dec_q;
          c_ptr_we = 1'b1;
        end
        c_rsp.ok = c_qvalid_q;
      end

      SqOpHeadRead: begin
        c_rsp.ok = c_qvalid_q;
        c_rsp.index = c_ptr_q.head;
      end

      SqOpQuery: begin
        c_rsp.ok = c_qvalid_q;
        c_rsp.walk_open = c_qvalid_q && c_list_q && c_wflags_q.busy;
      end

      SqOpCreate: begin
        c_cfg_new.base = c_op_q.create.base;
        c_cfg_new.qsize = c_op_q.create.qsize;
        c_cfg_new.pc = c_op_q.create.pc || !Enterprise;
        c_cfg_new.cmb = c_op_q.create.cmb && CmbEn;
        c_cfg_new.cqid = c_op_q.create.cqid;
        c_cfg_new.qprio = WrrEn ? c_op_q.create.qprio : 2'd0;
        c_cfg_new.nvmset = NvmSetEn ? c_op_q.create.nvmset : '0;
        c_cfg_new.wide = c_wide_q;
        c_ptr_new = '0;
        c_cfg_we = 1'b1;
        c_ptr_we = 1'b1;
        c_set_valid = 1'b1;
        c_pending_we = 1'b1;
        c_pending_new = 1'b0;
        c_page_ok_we = 1'b1;
        c_page_ok_new = 1'b0;
        c_rsp.ok = 1'b1;
      end

      SqOpPage: begin
        if (c_walk_page && c_walk_fill) begin
          c_page_ok_we = 1'b1;
          c_page_ok_new = c_view_q.in_cur || (c_wflags_q.cur_ok ? c_view_q.next_is_pos :
              c_view_q.walk_is_pos);
        end
        c_rsp.ok = c_walk_page && c_walk_fill;
      end

      SqOpMarkDel: begin
        c_set_deleting = c_qvalid_q;
        c_rsp.ok = c_qvalid_q;
      end

      SqOpDelete: begin
        c_clr_valid = 1'b1;
        c_pending_we = 1'b1;
        c_pending_new = 1'b0;
        c_rsp.ok = c_qvalid_q;
      end

      default: begin
        c_rsp.ok = 1'b0;
      end
    endcase

    // Context fields follow the state after the op, zero for a missing queue
    if (c_qvalid_q || c_set_valid) begin
      c_rsp.cmb = c_cfg_new.cmb;
      c_rsp.cqid = c_cfg_new.cqid;
      c_rsp.qprio = c_cfg_new.qprio;
      c_rsp.nvmset = c_cfg_new.nvmset;
      c_rsp.deleting = (c_deleting_q || c_set_deleting) && !c_clr_valid && !c_set_valid;
      c_rsp.outstanding = c_ptr_new.outstanding;
    end else begin
      c_rsp.index = '0;
    end
  end

  assign cfg_we = init_busy || (c_valid_q && c_cfg_we);
  assign ptr_we = init_busy || (c_valid_q && c_ptr_we);
  assign ram_waddr = init_busy ? init_idx : c_op_q.qid;
  assign cfg_wdata = init_busy ? '0 : c_cfg_new;
  assign ptr_wdata = init_busy ? '0 : c_ptr_new;

  // Queue state bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pending_q <= '0;
      deleting_q <= '0;
      list_q <= '0;
      prio_q <= '0;
    end else if (init_start) begin
      valid_q <= '0;
      pending_q <= '0;
      deleting_q <= '0;
      list_q <= '0;
      prio_q <= '0;
    end else if (c_valid_q) begin
      if (c_set_valid) begin
        valid_q[c_op_q.qid] <= 1'b1;
        deleting_q[c_op_q.qid] <= 1'b0;
        list_q[c_op_q.qid] <= !c_cfg_new.pc;
        prio_q[c_op_q.qid] <= c_cfg_new.qprio;
      end
      if (c_clr_valid) begin
        valid_q[c_op_q.qid] <= 1'b0;
        deleting_q[c_op_q.qid] <= 1'b0;
      end
      if (c_set_deleting) deleting_q[c_op_q.qid] <= 1'b1;
      if (c_pending_we) pending_q[c_op_q.qid] <= c_pending_new;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE D: RESPONSE AND FORWARDING COPY
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_qvalid_q   <= 1'b0;
      d_deleting_q <= 1'b0;
    end else if (c_valid_q) begin
      d_qvalid_q   <= (c_qvalid_q || c_set_valid) && !c_clr_valid;
      d_deleting_q <= (c_deleting_q || c_set_deleting) && !c_clr_valid && !c_set_valid;
    end
  end

  hn_sq_rsp_t d_rsp_q;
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
    evt_o.arg[31] = 1'b0;
    evt_o.arg[29:28] = d_evt_cause_q;
    evt_o.arg[16+:QidW] = d_qid_q;
    evt_o.arg[15:0] = d_evt_value_q[QIdxW-1:0];
  end

  // ---------------------------------------------------------------------------
  // PAGE WALK
  // ---------------------------------------------------------------------------
  if (Enterprise) begin : g_walk
    hn_qctx_walk_ctl u_walk (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .re_i        (accept),
        .raddr_i     (pick_qid),
        .fwd_i       (b_fwd),
        .walk_o      (b_walk),
        .flags_o     (b_wflags),
        .c_valid_i   (c_valid_q),
        .c_qid_i     (c_op_q.qid),
        .c_walk_i    (c_walk_q),
        .c_flags_i   (c_wflags_q),
        .c_view_i    (c_view_q),
        .base_i      ((c_op_q.kind == SqOpCreate) ? c_op_q.create.base : c_cfg_q.base),
        .create_i    (c_walk_create),
        .move_i      (c_walk_move),
        .page_i      (c_walk_page),
        .stale_i     (c_page_stale),
        .ptr_i       (c_op_q.page),
        .err_i       (c_page_tag.err),
        .c_flags_o   (c_wflags_new),
        .fill_o      (c_walk_fill),
        .init_start_i(init_start),
        .init_busy_i (init_busy),
        .init_idx_i  (init_idx),
        .full_o      (walks_full),
        .epoch_o     (epoch),
        .req_valid_o (walk_valid_o),
        .req_o       (walk_o)
    );

    logic unused_flags;
    assign unused_flags = ^{c_wflags_new.cur_ok, c_wflags_new.busy, c_wflags_new.gen};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) page_ok_q <= '0;
      else if (init_start) page_ok_q <= '0;
      else if (c_valid_q && c_page_ok_we) page_ok_q[c_op_q.qid] <= c_page_ok_new;
    end
  end else begin : g_no_walk
    assign b_walk = '0;
    assign b_wflags = '0;
    assign c_wflags_new = '0;
    assign c_walk_fill = 1'b0;
    assign walks_full = 1'b0;
    assign epoch = 1'b0;
    assign walk_valid_o = 1'b0;
    assign walk_o = '0;
    assign page_ok_q = '0;

    logic unused_walk;
    assign unused_walk = ^{c_op_q.page, c_walk_q, c_wflags_q, c_view_q, c_page_ok_we,
                           c_page_ok_new, c_page_tag, c_walk_create, c_walk_move, c_page_stale, c_wflags_new,
                           c_crossed, list_q};
  end

  assign walk_clear_o = init_start;

  // ---------------------------------------------------------------------------
  // INITIALIZER
  // ---------------------------------------------------------------------------
  hn_qctx_init u_init (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (ctrl_i.clear),
      .drained_i(!b_valid_q && !c_valid_q),
      .waiting_o(init_waiting),
      .start_o  (init_start),
      .busy_o   (init_busy),
      .idx_o    (init_idx)
  );

  logic unused_bits;
  assign unused_bits = ^{ctrl_i, b_page_mask[2:0], b_wrap[DiffW-1], c_fetch_wrap[DiffW-1:QIdxW],
                         c_head_wrap[DiffW-1:QIdxW], d_evt_value_q[QCntW-1:QIdxW]};

  assign idle_o = !init_waiting && !init_busy && !b_valid_q && !c_valid_q && !d_valid_q;

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int q = 0; q < int'(NumQueues); q++) begin
      elig_o[q] = valid_q[q] && pending_q[q] && !deleting_q[q] && (!list_q[q] || page_ok_q[q]);
    end
  end
  assign prio_o = prio_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(fwd_matches_a, b_valid_q |-> (b_fwd == (d_valid_q && (d_qid_q == b_op_q.qid))))
  `HN_ASSERT(state_lookup_a,
             b_valid_q |-> (32'(b_op_q.qid) >= NumQueues) || ((b_qvalid == valid_q[b_op_q.qid]) && (b_deleting == deleting_q[b_op_q.qid])))
  `HN_ASSERT(no_same_queue_b2b_a, b_valid_q && c_valid_q |-> b_op_q.qid != c_op_q.qid)
  `HN_ASSERT(no_op_in_init_a, init_busy |-> !b_valid_q && !c_valid_q)
  `HN_ASSERT(retire_owed_a,
             c_valid_q && c_qvalid_q && c_op_q.kind == SqOpRetire |-> c_ptr_q.outstanding != '0)
  `HN_ASSERT(
      unclaim_owed_a,
      c_valid_q && c_qvalid_q && c_op_q.kind == SqOpUnclaim |-> c_op_q.value <= c_ptr_q.outstanding)
  `HN_ASSERT(
      fetch_in_queue_a,
      c_valid_q && c_qvalid_q |-> SizeW'(c_ptr_q.fetch) < c_size_q && SizeW'(c_ptr_q.tail) < c_size_q && SizeW'(c_ptr_q.head) < c_size_q)
  `HN_ASSERT(
      unclaim_in_cur_page_a,
      c_valid_q && c_qvalid_q && c_list_q && c_op_q.kind == SqOpUnclaim |-> (c_fetch_new >> (5'd8 + 5'(ctrl_i.mps) - (c_cfg_q.wide ? 5'd3 : 5'd2))) == c_walk_q.cur_page)
  `HN_ASSERT(consume_below_size_a,
             c_valid_q && c_qvalid_q && c_op_q.kind == SqOpConsume |-> c_op_q.value < c_size_q)
  `HN_ASSERT(grant_in_avail_a, c_valid_q |-> SizeW'(c_grant) <= c_avail_q)
  `HN_ASSERT(grant_min_a, c_valid_q && c_can_fetch |-> (c_grant <= c_limit8_q) &&
                          (c_grant <= c_avail8_q) && (c_grant <= c_to_end8_q) &&
                          (c_grant <= c_to_page_q))
  `HN_ASSERT(claim_sums_a, c_valid_q && c_grant_any
                           |-> (c_owed_new == c_ptr_q.outstanding + QCntW'(c_grant)) &&
                               (c_fetch_fwd == ((SizeW'(c_ptr_q.fetch) + SizeW'(c_grant) == c_size_q) ?
                                                '0 : SizeW'(c_ptr_q.fetch) + SizeW'(c_grant))))
  `HN_ASSERT(avail_cap_a, c_valid_q && c_qvalid_q |-> (c_avail8_q == min8((QCntW + 1)'(c_avail_q)))
                                                     && (c_avail_big_q == (c_avail_q > SizeW'(MaxBatch))))
  `HN_ASSERT(end_cap_a, c_valid_q && c_qvalid_q |-> (c_to_end8_q == min8((QCntW + 1)'(c_size_q) -
                                                      (QCntW + 1)'(c_ptr_q.fetch))))
  `HN_ASSERT(unclaim_pending_a, c_valid_q && c_qvalid_q && (c_op_q.kind == SqOpUnclaim)
                                |-> (c_pending_new == (c_fetch_new != c_ptr_q.tail)))
  `HN_ASSERT(grant_any_a, c_valid_q |-> (c_grant_any == (c_grant != '0)))
  `HN_ASSERT(crossed_wrap_a, c_valid_q && c_qvalid_q && (c_grant != '0)
                             |-> (!c_end_big_q && c_end_bound) == (c_fetch_fwd == '0))
  `HN_ASSERT(crossed_page_a, c_valid_q && c_qvalid_q && (c_grant != '0)
                             |-> c_page_bound == (c_grant == c_to_page_q))
  `HN_ASSERT(pending_bound_a, c_valid_q && c_can_fetch
                              |-> (c_avail_big_q || !c_avail_bound) == (c_avail_q != SizeW'(c_grant)))
  `HN_ASSERT(fwd_pos_same_a, b_valid_q && b_fwd_q && !b_fwd_pos_q
                             |-> (ptr_rdata.tail == d_ptr_q.tail) && (ptr_rdata.fetch == d_ptr_q.fetch))
  `HN_ASSERT(fwd_cnt_same_a, b_valid_q && b_fwd_q && !b_fwd_cnt_q
                             |-> (ptr_rdata.head == d_ptr_q.head)
                                 && (ptr_rdata.outstanding == d_ptr_q.outstanding))
  `HN_ASSERT(fwd_cfg_same_a, b_valid_q && b_fwd_q && !b_fwd_cfg_q |-> (cfg_rdata == d_cfg_q))
  `HN_ASSERT(sums_plain_a, c_valid_q |-> (c_head_sum_q == DiffW'(c_ptr_q.head) + DiffW'(c_op_q.value)) &&
                                         (c_fetch_back_q == DiffW'(c_ptr_q.fetch) - DiffW'(c_op_q.value)) &&
                                         (c_tail_back_q == DiffW'(c_ptr_q.tail) + ~DiffW'(c_cfg_q.qsize)))
  `HN_ASSERT(head_wrap_a, c_valid_q |-> c_head_wrap == ((c_head_sum_q >= DiffW'(c_size_q)) ?
                                                     c_head_sum_q - DiffW'(c_size_q) : c_head_sum_q))
  `HN_ASSERT(fetch_wrap_a, c_valid_q && c_fetch_back_q[DiffW-1]
                           |-> c_fetch_ahead_q == c_fetch_back_q + DiffW'(c_size_q))
  `HN_ASSERT(owed_sums_a, c_valid_q |-> (c_owed_back_q == c_ptr_q.outstanding - c_op_q.value) &&
                                        (c_owed_dec_q == c_ptr_q.outstanding - 1'b1))
  `HN_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)
  `HN_ASSERT(rsp_known_a, rsp_valid_o |-> !$isunknown(rsp_o))
  `HN_ASSERT_KNOWN(elig_known_a, elig_o)

endmodule
