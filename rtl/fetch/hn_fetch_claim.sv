// Claim side of the fetch engine: picks, SQ claims, CQ reservations and their fix-ups.
module hn_fetch_claim
  import hn_pkg::*;
  import hn_fetch_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input hn_ctrl_t ctrl_i,

    input  logic       pick_valid_i,
    output logic       pick_ready_o,
    input  hn_pick_t   pick_i,
    output logic       refund_valid_o,
    output hn_refund_t refund_o,

    output logic       sq_op_valid_o,
    input  logic       sq_op_ready_i,
    output hn_sq_op_t  sq_op_o,
    input  logic       sq_rsp_valid_i,
    input  hn_sq_rsp_t sq_rsp_i,
    output logic       cq_op_valid_o,
    input  logic       cq_op_ready_i,
    output hn_cq_op_t  cq_op_o,
    input  logic       cq_rsp_valid_i,
    input  hn_cq_rsp_t cq_rsp_i,

    // room for new entries
    input logic [ TagW:0] io_tags_free_i,
    input logic [ TagW:0] adm_tags_free_i,
    input logic [SlotW:0] io_rob_used_i,
    input logic [SlotW:0] adm_rob_used_i,
    input logic [    2:0] adm_queue_level_i,
    input logic [    2:0] mbx_queue_level_i,
    input logic [  IdW:0] io_ids_free_i,
    input logic [  IdW:0] adm_ids_free_i,

    // resolved claims
    output logic            alloc_valid_o,
    input  logic            alloc_ready_i,
    output hn_fetch_alloc_t alloc_o,

    // claims still open for an SQ being deleted
    input  logic [QidW-1:0] probe_qid_i,
    output logic            probe_busy_o,

    // entries leaving the engine
    input  logic            consume_valid_i,
    output logic            consume_ready_o,
    input  logic [QidW-1:0] consume_qid_i,
    output logic            consume_done_o,
    input  logic            release_i,
    input  logic            release_admin_i,

    output logic idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned OutW = 5;  // ops in the pipes, a few at most

  typedef struct packed {
    logic [ClaimW-1:0] entry;
    logic [QidW-1:0]   qid;
    logic [BatchW-1:0] count;
  } fix_t;

  typedef struct packed {
    logic                 valid;
    logic [QidW-1:0]      qid;
    logic [QidW-1:0]      cqid;
    hn_class_e            cls;
    logic [3:0]           charge;
    logic [BatchW-1:0]    limit;
    logic                 admin;
    logic                 sq_got;
    logic [BatchW-1:0]    claimed;
    logic [HostAddrW-1:0] addr;
    logic                 cmb;
    logic                 deleting;
    logic [NvmSetW-1:0]   nvmset;
    logic                 cq_got;
    logic [BatchW-1:0]    reserved;
    logic                 resolved;
    logic                 fixing;
    logic                 wide;
  } claim_t;

  claim_t [MaxClaims-1:0] claim_q;
  claim_t [MaxClaims-1:0] claim_d;

  // ---------------------------------------------------------------------------
  // BOUND CQ TABLE
  // ---------------------------------------------------------------------------
  logic cqid_ok;
  logic [QidW-1:0] pick_cqid;
  logic pick_wide;
  logic pick_live;

  hn_fetch_bind u_bind (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (ctrl_i),
      .sq_rsp_valid_i(sq_rsp_valid_i),
      .sq_rsp_i      (sq_rsp_i),
      .pick_valid_i  (pick_valid_i),
      .pick_qid_i    (pick_i.qid),
      .ready_o       (cqid_ok),
      .cqid_o        (pick_cqid),
      .wide_o        (pick_wide),
      .live_o        (pick_live)
  );

  // ---------------------------------------------------------------------------
  // PICKS
  // ---------------------------------------------------------------------------
  logic pick_admin;
  logic [BatchW-1:0] limit;  // from the pool room, see below
  logic refuse_held;
  logic busy_hit;
  logic free_found;
  logic [ClaimW-1:0] free_entry;
  logic sq_slot_free;
  logic cq_slot_free;
  logic unclaim_pending;
  logic unreserve_pending;
  logic consume_pending;
  logic pick_take;
  logic pick_issue;
  logic pick_refuse;

  assign pick_admin = (pick_i.qid == '0);

  always_comb begin
    busy_hit   = 1'b0;
    free_found = 1'b0;
    free_entry = '0;
    for (int e = MaxClaims - 1; e >= 0; e--) begin
      if (claim_q[e].valid && (claim_q[e].qid == pick_i.qid)) busy_hit = 1'b1;
      if (!claim_q[e].valid) begin
        free_found = 1'b1;
        free_entry = ClaimW'(e);
      end
    end
  end

  logic sq_op_valid_q;
  logic cq_op_valid_q;
  logic order_ready;

  assign sq_slot_free = (!sq_op_valid_q || sq_op_ready_i) && !unclaim_pending && !consume_pending;
  // The admin SQ reserves no CQ slot, so its picks need no CQ op.
  assign cq_slot_free = pick_admin || ((!cq_op_valid_q || cq_op_ready_i) && !unreserve_pending);
  assign pick_ready_o = ctrl_i.fetch_en && !ctrl_i.clear && cqid_ok && free_found && sq_slot_free &&
      cq_slot_free && !refuse_held && order_ready;
  assign pick_take = pick_valid_i && pick_ready_o;
  assign pick_refuse = pick_take && (busy_hit || (limit == '0) || !pick_live);
  assign pick_issue = pick_take && !pick_refuse;

  // ---------------------------------------------------------------------------
  // OP QUEUES
  // ---------------------------------------------------------------------------
  logic unclaim_room;
  logic [2:0] unclaim_level;
  logic unreserve_room;
  logic [2:0] unreserve_level;
  logic [2:0] consume_level;
  logic claim_wait_room;
  logic [2:0] claim_wait_level;
  logic unclaim_wait_room;
  logic [2:0] unclaim_wait_level;
  logic reserve_wait_room;
  logic [2:0] reserve_wait_level;
  logic unreserve_wait_room;
  logic [2:0] unreserve_wait_level;
  logic [2:0] order_level;
  logic unclaim_push;
  fix_t unclaim_d;
  fix_t unclaim_head;
  logic unclaim_pop;
  logic unreserve_push;
  fix_t unreserve_d;
  fix_t unreserve_head;
  logic unreserve_pop;
  logic [QidW-1:0] consume_head;
  logic consume_pop;

  hn_fifo #(
      .Width($bits(fix_t)),
      .Depth(MaxClaims)
  ) u_unclaim_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(unclaim_push),
      .push_ready_o(unclaim_room),
      .push_data_i (unclaim_d),
      .pop_valid_o (unclaim_pending),
      .pop_ready_i (unclaim_pop),
      .pop_data_o  (unclaim_head),
      .level_o     (unclaim_level)
  );

  hn_fifo #(
      .Width($bits(fix_t)),
      .Depth(MaxClaims)
  ) u_unreserve_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(unreserve_push),
      .push_ready_o(unreserve_room),
      .push_data_i (unreserve_d),
      .pop_valid_o (unreserve_pending),
      .pop_ready_i (unreserve_pop),
      .pop_data_o  (unreserve_head),
      .level_o     (unreserve_level)
  );

  hn_fifo #(
      .Width(QidW),
      .Depth(ConsumeDepth)
  ) u_consume_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(consume_valid_i),
      .push_ready_o(consume_ready_o),
      .push_data_i (consume_qid_i),
      .pop_valid_o (consume_pending),
      .pop_ready_i (consume_pop),
      .pop_data_o  (consume_head),
      .level_o     (consume_level)
  );

  // ---------------------------------------------------------------------------
  // OP REGISTERS
  // ---------------------------------------------------------------------------
  // Fix-ups go first, then consumed entries, then a new claim. Released
  // commands are held until their consume op is taken, so consumes must not
  // queue behind a stream of claims.
  hn_sq_op_t sq_op_q;
  hn_cq_op_t cq_op_q;
  logic [ClaimW-1:0] sq_op_entry_q;
  logic [ClaimW-1:0] cq_op_entry_q;
  logic sq_load;
  logic cq_load;
  logic sq_open;
  logic cq_open;
  hn_sq_op_t sq_op_d;
  hn_cq_op_t cq_op_d;
  logic [ClaimW-1:0] sq_entry_d;
  logic [ClaimW-1:0] cq_entry_d;

  // The claim is the default op data, so only the load enables wait for the
  // pick handshake.
  always_comb begin
    sq_op_d = '0;
    sq_op_d.src = SrcFetch;
    sq_entry_d = '0;
    if (unclaim_pending) begin
      sq_op_d.kind = SqOpUnclaim;
      sq_op_d.qid = unclaim_head.qid;
      sq_op_d.value = QCntW'(unclaim_head.count);
      sq_entry_d = unclaim_head.entry;
    end else if (consume_pending) begin
      sq_op_d.kind  = SqOpConsume;
      sq_op_d.qid   = consume_head;
      sq_op_d.value = QCntW'(1);
    end else begin
      sq_op_d.kind = SqOpClaim;
      sq_op_d.qid = pick_i.qid;
      sq_op_d.value = QCntW'(limit);
      sq_entry_d = free_entry;
    end
    sq_open = !sq_op_valid_q || sq_op_ready_i;
    unclaim_pop = sq_open && unclaim_pending;
    consume_pop = sq_open && !unclaim_pending && consume_pending;
    sq_load = sq_open && (unclaim_pending || consume_pending || pick_issue);

    cq_op_d = '0;
    cq_op_d.src = SrcFetch;
    cq_entry_d = '0;
    if (unreserve_pending) begin
      cq_op_d.kind = CqOpUnreserve;
      cq_op_d.qid = unreserve_head.qid;
      cq_op_d.value = QCntW'(unreserve_head.count);
      cq_entry_d = unreserve_head.entry;
    end else begin
      // The SQ rides in the echoed tag, so a refusal can put it to sleep
      cq_op_d.kind = CqOpReserve;
      cq_op_d.qid = pick_cqid;
      cq_op_d.value = QCntW'(limit);
      cq_op_d.tag = TagW'(pick_i.qid);
      cq_entry_d = free_entry;
    end
    cq_open = !cq_op_valid_q || cq_op_ready_i;
    unreserve_pop = cq_open && unreserve_pending;
    cq_load = cq_open && (unreserve_pending || (pick_issue && !pick_admin));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_op_valid_q <= 1'b0;
      sq_op_q <= '0;
      sq_op_entry_q <= '0;
      cq_op_valid_q <= 1'b0;
      cq_op_q <= '0;
      cq_op_entry_q <= '0;
    end else if (ctrl_i.clear) begin
      sq_op_valid_q <= 1'b0;
      cq_op_valid_q <= 1'b0;
    end else begin
      if (sq_load) begin
        sq_op_valid_q <= 1'b1;
        sq_op_q <= sq_op_d;
        sq_op_entry_q <= sq_entry_d;
      end else if (sq_op_ready_i) begin
        sq_op_valid_q <= 1'b0;
      end
      if (cq_load) begin
        cq_op_valid_q <= 1'b1;
        cq_op_q <= cq_op_d;
        cq_op_entry_q <= cq_entry_d;
      end else if (cq_op_ready_i) begin
        cq_op_valid_q <= 1'b0;
      end
    end
  end

  assign sq_op_valid_o = sq_op_valid_q;
  assign sq_op_o = sq_op_q;
  assign cq_op_valid_o = cq_op_valid_q;
  assign cq_op_o = cq_op_q;

  // Consume op taken by the SQ pipe
  assign consume_done_o = sq_op_valid_q && sq_op_ready_i && (sq_op_q.kind == SqOpConsume);

  // ---------------------------------------------------------------------------
  // ANSWERS
  // ---------------------------------------------------------------------------
  // Answers to our own ops come back in the order the ops were taken, so a queue
  // of claim entries per op kind matches them. An answer with no op waiting is
  // one owed from before a controller reset, and it is dropped.
  logic sq_taken;
  logic cq_taken;
  logic sq_mine;
  logic cq_mine;
  logic [OutW-1:0] sq_out_q;
  logic [OutW-1:0] cq_out_q;
  logic sq_use;
  logic cq_use;

  assign sq_taken = sq_op_valid_q && sq_op_ready_i;
  assign cq_taken = cq_op_valid_q && cq_op_ready_i;
  assign sq_mine  = sq_rsp_valid_i && (sq_rsp_i.src == SrcFetch);
  assign cq_mine  = cq_rsp_valid_i && (cq_rsp_i.src == SrcFetch);
  assign sq_use   = sq_mine && !ctrl_i.clear;
  assign cq_use   = cq_mine && !ctrl_i.clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_out_q <= '0;
      cq_out_q <= '0;
    end else if (ctrl_i.clear) begin
      sq_out_q <= '0;
      cq_out_q <= '0;
    end else begin
      sq_out_q <= sq_out_q + OutW'(sq_taken) - OutW'(sq_mine && (sq_out_q != '0));
      cq_out_q <= cq_out_q + OutW'(cq_taken) - OutW'(cq_mine && (cq_out_q != '0));
    end
  end

  logic claim_wait_pop;
  logic [ClaimW-1:0] claim_wait_head;
  logic unclaim_wait_pop;
  logic [ClaimW-1:0] unclaim_wait_head;
  logic reserve_wait_pop;
  logic [ClaimW-1:0] reserve_wait_head;
  logic unreserve_wait_pop;
  logic [ClaimW-1:0] unreserve_wait_head;
  logic claim_wait_valid;
  logic unclaim_wait_valid;
  logic reserve_wait_valid;
  logic unreserve_wait_valid;

  assign claim_wait_pop = sq_use && (sq_rsp_i.kind == SqOpClaim) && claim_wait_valid;
  assign unclaim_wait_pop = sq_use && (sq_rsp_i.kind == SqOpUnclaim) && unclaim_wait_valid;
  assign reserve_wait_pop = cq_use && (cq_rsp_i.kind == CqOpReserve) && reserve_wait_valid;
  assign unreserve_wait_pop = cq_use && (cq_rsp_i.kind == CqOpUnreserve) && unreserve_wait_valid;

  hn_fifo #(
      .Width(ClaimW),
      .Depth(MaxClaims)
  ) u_claim_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(sq_taken && (sq_op_q.kind == SqOpClaim)),
      .push_ready_o(claim_wait_room),
      .push_data_i (sq_op_entry_q),
      .pop_valid_o (claim_wait_valid),
      .pop_ready_i (claim_wait_pop),
      .pop_data_o  (claim_wait_head),
      .level_o     (claim_wait_level)
  );

  hn_fifo #(
      .Width(ClaimW),
      .Depth(MaxClaims)
  ) u_unclaim_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(sq_taken && (sq_op_q.kind == SqOpUnclaim)),
      .push_ready_o(unclaim_wait_room),
      .push_data_i (sq_op_entry_q),
      .pop_valid_o (unclaim_wait_valid),
      .pop_ready_i (unclaim_wait_pop),
      .pop_data_o  (unclaim_wait_head),
      .level_o     (unclaim_wait_level)
  );

  hn_fifo #(
      .Width(ClaimW),
      .Depth(MaxClaims)
  ) u_reserve_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(cq_taken && (cq_op_q.kind == CqOpReserve)),
      .push_ready_o(reserve_wait_room),
      .push_data_i (cq_op_entry_q),
      .pop_valid_o (reserve_wait_valid),
      .pop_ready_i (reserve_wait_pop),
      .pop_data_o  (reserve_wait_head),
      .level_o     (reserve_wait_level)
  );

  hn_fifo #(
      .Width(ClaimW),
      .Depth(MaxClaims)
  ) u_unreserve_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(cq_taken && (cq_op_q.kind == CqOpUnreserve)),
      .push_ready_o(unreserve_wait_room),
      .push_data_i (cq_op_entry_q),
      .pop_valid_o (unreserve_wait_valid),
      .pop_ready_i (unreserve_wait_pop),
      .pop_data_o  (unreserve_wait_head),
      .level_o     (unreserve_wait_level)
  );

  // ---------------------------------------------------------------------------
  // RESOLVE
  // ---------------------------------------------------------------------------
  // Both pipes answer in issue order, so claims become complete in the order
  // they were picked and only the oldest one is looked at.
  logic order_valid;
  logic [ClaimW-1:0] order_head;
  logic resolve_fire;
  logic resolve_ready;
  claim_t oldest;
  logic [BatchW-1:0] granted;

  hn_fifo #(
      .Width(ClaimW),
      .Depth(MaxClaims)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(pick_issue),
      .push_ready_o(order_ready),
      .push_data_i (free_entry),
      .pop_valid_o (order_valid),
      .pop_ready_i (resolve_fire),
      .pop_data_o  (order_head),
      .level_o     (order_level)
  );

  // Every claim is checked for completion on its own, and the order head only
  // selects the result, to keep the wide head mux off the read ID handshake.
  logic [MaxClaims-1:0] head_hot;
  logic [MaxClaims-1:0] entry_done;
  logic [MaxClaims-1:0] entry_granted;
  logic [MaxClaims-1:0] entry_admin;
  logic head_granted;
  logic head_admin;

  always_comb begin
    for (int e = 0; e < MaxClaims; e++) begin
      head_hot[e] = order_valid && (order_head == ClaimW'(e));
      entry_done[e] = claim_q[e].sq_got && claim_q[e].cq_got;
      entry_granted[e] = (claim_q[e].claimed != '0) && (claim_q[e].reserved != '0);
      entry_admin[e] = claim_q[e].admin;
    end
  end

  assign head_granted = |(head_hot & entry_done & entry_granted);
  assign head_admin = |(head_hot & entry_admin);

  assign oldest = claim_q[order_head];
  assign granted = min4(oldest.claimed, oldest.reserved);
  assign resolve_ready = |(head_hot & entry_done) && !ctrl_i.clear;
  assign alloc_valid_o = head_granted && !ctrl_i.clear;
  assign resolve_fire = resolve_ready && (!head_granted || alloc_ready_i);
  assign alloc_o = '{
          admin: head_admin,
          count: granted,
          wide: oldest.wide,
          sqid: oldest.qid,
          cqid: oldest.cqid,
          nvmset: oldest.nvmset,
          deleting: oldest.deleting,
          addr: oldest.addr,
          cmb: oldest.cmb
      };

  always_comb begin
    unclaim_push = 1'b0;
    unclaim_d = '{entry: order_head, qid: oldest.qid, count: oldest.claimed - granted};
    unreserve_push = 1'b0;
    unreserve_d = '{entry: order_head, qid: oldest.cqid, count: oldest.reserved - granted};
    if (resolve_fire) begin
      unclaim_push   = (oldest.claimed > granted);
      unreserve_push = !oldest.admin && (oldest.reserved > granted);
    end
  end

  // ---------------------------------------------------------------------------
  // CLAIM TABLE
  // ---------------------------------------------------------------------------
  always_comb begin
    claim_d = claim_q;
    if (pick_issue) begin
      claim_d[free_entry] = '0;
      claim_d[free_entry].valid = 1'b1;
      claim_d[free_entry].qid = pick_i.qid;
      claim_d[free_entry].cqid = pick_cqid;
      claim_d[free_entry].cls = pick_i.cls;
      claim_d[free_entry].charge = pick_i.charge;
      claim_d[free_entry].limit = limit;
      claim_d[free_entry].admin = pick_admin;
      claim_d[free_entry].wide = pick_wide;
      claim_d[free_entry].cq_got = pick_admin;
      claim_d[free_entry].reserved = pick_admin ? limit : '0;
    end
    if (claim_wait_pop) begin
      claim_d[claim_wait_head].sq_got = 1'b1;
      claim_d[claim_wait_head].claimed = sq_rsp_i.ok ? BatchW'(sq_rsp_i.count) : '0;
      claim_d[claim_wait_head].addr = sq_rsp_i.addr;
      claim_d[claim_wait_head].cmb = sq_rsp_i.cmb;
      claim_d[claim_wait_head].deleting = sq_rsp_i.deleting;
      claim_d[claim_wait_head].nvmset = sq_rsp_i.nvmset;
    end
    if (reserve_wait_pop) begin
      claim_d[reserve_wait_head].cq_got   = 1'b1;
      claim_d[reserve_wait_head].reserved = cq_rsp_i.ok ? BatchW'(cq_rsp_i.count) : '0;
    end
    if (resolve_fire) begin
      claim_d[order_head].resolved = 1'b1;
      claim_d[order_head].fixing   = unclaim_push || unreserve_push;
    end
    if (unclaim_wait_pop) claim_d[unclaim_wait_head].fixing = 1'b0;
    if (unreserve_wait_pop) claim_d[unreserve_wait_head].fixing = 1'b0;
    for (int e = 0; e < MaxClaims; e++) begin
      if (claim_d[e].resolved && !claim_d[e].fixing) claim_d[e].valid = 1'b0;
      if (!claim_d[e].valid) claim_d[e].resolved = 1'b0;
    end
  end

  logic [MaxClaims-1:0] claims_valid;

  always_comb begin
    for (int e = 0; e < MaxClaims; e++) claims_valid[e] = claim_q[e].valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
    end else if (ctrl_i.clear) begin
      claim_q <= '0;
    end else begin
      claim_q <= claim_d;
    end
  end

  // A claim holds its entry until its last fix-up has been answered, so an
  // entry of the probed SQ covers a reservation on its way in or back.
  logic [MaxClaims-1:0] probe_hit;
  logic probe_busy_q;

  always_comb begin
    for (int e = 0; e < MaxClaims; e++) begin
      probe_hit[e] = claim_q[e].valid && !claim_q[e].admin && (claim_q[e].qid == probe_qid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) probe_busy_q <= 1'b0;
    else probe_busy_q <= |probe_hit;
  end

  assign probe_busy_o = probe_busy_q;

  // ---------------------------------------------------------------------------
  // ROOM, PROMISES AND REFUNDS
  // ---------------------------------------------------------------------------
  logic room_idle;

  hn_fetch_room u_room (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_i           (ctrl_i),
      .io_tags_free_i   (io_tags_free_i),
      .adm_tags_free_i  (adm_tags_free_i),
      .io_rob_used_i    (io_rob_used_i),
      .adm_rob_used_i   (adm_rob_used_i),
      .adm_queue_level_i(adm_queue_level_i),
      .mbx_queue_level_i(mbx_queue_level_i),
      .io_ids_free_i    (io_ids_free_i),
      .adm_ids_free_i   (adm_ids_free_i),
      .pick_admin_i     (pick_admin),
      .pick_wide_i      (pick_wide),
      .pick_cls_i       (pick_i.cls),
      .pick_charge_i    (pick_i.charge),
      .limit_o          (limit),
      .pick_issue_i     (pick_issue),
      .pick_refuse_i    (pick_refuse),
      .refuse_held_o    (refuse_held),
      .resolve_fire_i   (resolve_fire),
      .resolve_admin_i  (oldest.admin),
      .resolve_cls_i    (oldest.cls),
      .resolve_charge_i (oldest.charge),
      .resolve_limit_i  (oldest.limit),
      .resolve_granted_i(granted),
      .release_i        (release_i),
      .release_admin_i  (release_admin_i),
      .refund_valid_o   (refund_valid_o),
      .refund_o         (refund_o),
      .idle_o           (room_idle)
  );

  assign idle_o = (claims_valid == '0) && !sq_op_valid_q && !cq_op_valid_q && !unclaim_pending &&
      !unreserve_pending && !consume_pending && (sq_out_q == '0) && (cq_out_q == '0) && room_idle;

  logic unused_bits;
  assign unused_bits = ^{ctrl_i, sq_rsp_i, cq_rsp_i, claim_wait_valid, unclaim_wait_valid,
                         reserve_wait_valid, unreserve_wait_valid, oldest, unclaim_level, unreserve_level, consume_level, claim_wait_level, unclaim_wait_level, reserve_wait_level, unreserve_wait_level, order_level};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // offers waiting for their ready
  logic sq_op_held;
  logic cq_op_held;
  logic alloc_held;

  assign sq_op_held = sq_op_valid_o && !sq_op_ready_i && !ctrl_i.clear;
  assign cq_op_held = cq_op_valid_o && !cq_op_ready_i && !ctrl_i.clear;
  assign alloc_held = alloc_valid_o && !alloc_ready_i && !ctrl_i.clear;

  `HN_ASSERT(sq_op_stable_a, sq_op_held |=> ctrl_i.clear || (sq_op_valid_o && $stable(sq_op_o)))
  `HN_ASSERT(cq_op_stable_a, cq_op_held |=> ctrl_i.clear || (cq_op_valid_o && $stable(cq_op_o)))
  `HN_ASSERT(alloc_stable_a, alloc_held |=> ctrl_i.clear || (alloc_valid_o && $stable(alloc_o)))
  `HN_ASSERT(
      claim_within_limit_a,
      claim_wait_pop && sq_rsp_i.ok |-> (BatchW'(sq_rsp_i.count) <= claim_q[claim_wait_head].limit))
  `HN_ASSERT(
      reserve_within_limit_a,
      reserve_wait_pop && cq_rsp_i.ok |-> (cq_rsp_i.count <= QCntW'(claim_q[reserve_wait_head].limit)))
  `HN_ASSERT(no_issue_after_mark_a, pick_issue |-> pick_live)
  `HN_ASSERT(reserve_names_sq_a,
             cq_load && (cq_op_d.kind == CqOpReserve) |-> (QidW'(cq_op_d.tag) == pick_i.qid))
  `HN_ASSERT(pick_issue_loads_both_a, pick_issue |-> sq_load && (cq_load || pick_admin))
  `HN_ASSERT(refuse_room_a, pick_refuse |-> !refuse_held)
  `HN_ASSERT(unclaim_room_a, unclaim_push |-> unclaim_room)
  `HN_ASSERT(unreserve_room_a, unreserve_push |-> unreserve_room)
  `HN_ASSERT(claim_wait_room_a, sq_taken && (sq_op_q.kind == SqOpClaim) |-> claim_wait_room)
  `HN_ASSERT(unclaim_wait_room_a, sq_taken && (sq_op_q.kind == SqOpUnclaim) |-> unclaim_wait_room)
  `HN_ASSERT(reserve_wait_room_a, cq_taken && (cq_op_q.kind == CqOpReserve) |-> reserve_wait_room)
  `HN_ASSERT(unreserve_wait_room_a,
             cq_taken && (cq_op_q.kind == CqOpUnreserve) |-> unreserve_wait_room)

endmodule
