// Per-CQ wait lists of completions that could not be posted, and their drain.
module hn_cpl_wait
  import hn_pkg::*;
  import hn_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // List operations from the ring head
    input  logic                    op_valid_i,
    output logic                    op_ready_o,
    input  hn_cpl_list_e            op_kind_i,
    input  logic         [QidW-1:0] op_qid_i,
    input  logic         [TagW-1:0] op_tag_i,
    input  logic         [QidW-1:0] op_sqid_i,

    // Post outcomes and wake-ups, in CQ pipe order
    input logic            evt_valid_i,
    input logic [QidW-1:0] evt_qid_i,
    input logic            evt_block_i,

    // Park decision at post issue, registered for the head of the next cycle.
    // Every candidate is looked up, and the late one-hot select picks one.
    input  logic [QueryCands-1:0][QidW-1:0] query_qid_i,
    input  logic [QueryCands-1:0]           query_sel_i,
    output logic                            query_waiting_o,

    // Head entry to post again
    output logic            drain_valid_o,
    input  logic            drain_ready_i,
    output logic [QidW-1:0] drain_qid_o,
    output logic [TagW-1:0] drain_tag_o,
    output logic [QidW-1:0] drain_sqid_o,

    output logic idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned GroupW = 32;
  localparam int unsigned NumGroups = (NumQueues + GroupW - 1) / GroupW;
  localparam int unsigned GroupIdxW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned QidSpace = 1 << QidW;
  localparam int unsigned GroupSpace = (1 << GroupIdxW) * GroupW;
  localparam int unsigned MapBits = (QidSpace > GroupSpace) ? QidSpace : GroupSpace;

  typedef enum logic [2:0] {
    StIdle,
    StOpList,    // head and tail of the op's queue on the RAM output
    StPopNext,   // link of the popped head on the RAM output
    StPeekList,  // head of the queue to drain on the RAM output
    StPeekSqid   // SQID of that head on the RAM output
  } wait_state_e;

  typedef struct packed {
    logic [TagW-1:0] head;
    logic [TagW-1:0] tail;
  } wait_list_t;

  wait_state_e state_q;
  hn_cpl_list_e kind_q;
  logic [QidW-1:0] qid_q;
  logic [TagW-1:0] tag_q;
  logic [TagW-1:0] head_q;
  logic [TagW-1:0] tail_q;
  logic was_waiting_q;
  logic drain_busy_q;

  // The bitmaps cover every CQ number and group index, and the bits past the
  // last CQ are held at zero, so no lookup can leave them.
  logic [MapBits-1:0] waiting_q;
  logic [MapBits-1:0] blocked_q;

  logic drain_valid_q;
  logic [QidW-1:0] drain_qid_q;
  logic [TagW-1:0] drain_tag_q;
  logic [QidW-1:0] drain_sqid_q;

  // RAM ports
  logic list_we;
  logic [QidW-1:0] list_waddr;
  wait_list_t list_wdata;
  logic list_re;
  logic [QidW-1:0] list_raddr;
  wait_list_t list_rdata;
  logic next_we;
  logic [TagW-1:0] next_waddr;
  logic [TagW-1:0] next_wdata;
  logic next_re;
  logic [TagW-1:0] next_rdata;
  logic sqid_re;
  logic [QidW-1:0] sqid_rdata;

  // ---------------------------------------------------------------------------
  // DRAIN CANDIDATE SCAN
  // ---------------------------------------------------------------------------
  // One group of 32 CQs is looked at per cycle, and the pick is registered and
  // checked again before use, because the bitmaps may have moved meanwhile.
  logic [GroupIdxW-1:0] group_q;
  logic [4:0] last_q;
  logic [GroupW-1:0] group_elig;
  logic group_hit;
  logic [4:0] group_pick;
  logic cand_valid_q;
  logic [QidW-1:0] cand_qid_q;
  logic cand_waiting_q;  // bitmap bits of the candidate, kept up to date
  logic cand_blocked_q;
  logic cand_load;
  logic [QidW-1:0] cand_qid_new;
  logic cand_waiting_new;
  logic cand_blocked_new;
  logic cand_ok;
  logic start_peek;
  logic wait_set;
  logic wait_clr;

  assign group_elig = waiting_q[group_q*GroupW+:GroupW] & ~blocked_q[group_q*GroupW+:GroupW];

  hn_rr_pick #(
      .N(GroupW)
  ) u_pick (
      .req_i  (group_elig),
      .last_i (last_q),
      .valid_o(group_hit),
      .idx_o  (group_pick)
  );

  // The candidate's waiting and blocked bits follow the bitmap updates of each
  // cycle, so the check before the list read needs no 513-way lookup. A fresh
  // pick is waiting and not blocked before the updates.
  assign cand_load = !cand_valid_q || start_peek || !cand_ok;
  assign cand_qid_new = cand_load ? QidW'(group_q * GroupW + group_pick) : cand_qid_q;

  always_comb begin
    cand_waiting_new = cand_load || cand_waiting_q;
    if (wait_set && (op_qid_i == cand_qid_new)) cand_waiting_new = 1'b1;
    if (wait_clr && (qid_q == cand_qid_new)) cand_waiting_new = 1'b0;
    cand_blocked_new = !cand_load && cand_blocked_q;
    if (evt_valid_i && (evt_qid_i == cand_qid_new)) cand_blocked_new = evt_block_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      last_q <= '1;
      cand_valid_q <= 1'b0;
      cand_qid_q <= '0;
      cand_waiting_q <= 1'b0;
      cand_blocked_q <= 1'b0;
    end else if (clear_i) begin
      group_q <= '0;
      last_q <= '1;
      cand_valid_q <= 1'b0;
      cand_qid_q <= '0;
      cand_waiting_q <= 1'b0;
      cand_blocked_q <= 1'b0;
    end else begin
      cand_qid_q <= cand_qid_new;
      cand_waiting_q <= cand_waiting_new;
      cand_blocked_q <= cand_blocked_new;
      if (cand_load) begin
        cand_valid_q <= group_hit && !drain_busy_q;
        if (group_hit) last_q <= group_pick;
        if (!group_hit || start_peek) begin
          group_q <= (group_q == GroupIdxW'(NumGroups - 1)) ? '0 : group_q + 1'b1;
          last_q  <= '1;
        end
      end
    end
  end

  assign cand_ok = cand_valid_q && cand_waiting_q && !cand_blocked_q && !drain_busy_q;

  // ---------------------------------------------------------------------------
  // LIST ENGINE
  // ---------------------------------------------------------------------------
  assign op_ready_o = (state_q == StIdle) && !clear_i;
  assign start_peek = (state_q == StIdle) && !op_valid_i && cand_ok && !clear_i;

  // The list word is read in every idle cycle, so the read enable does not wait
  // for the op. Only the state that follows an op or a peek uses the word.
  assign list_re = (state_q == StIdle);
  assign list_raddr = op_valid_i ? op_qid_i : cand_valid_q ? cand_qid_q : '0;

  always_comb begin
    list_we = 1'b0;
    list_waddr = qid_q;
    list_wdata = list_rdata;
    next_we = 1'b0;
    next_waddr = list_rdata.tail;
    next_wdata = tag_q;
    next_re = 1'b0;
    sqid_re = 1'b0;
    unique case (state_q)
      StOpList: begin
        if (kind_q == ListAppend) begin
          list_we = 1'b1;
          list_wdata.tail = tag_q;
          if (!was_waiting_q) list_wdata.head = tag_q;
          else next_we = 1'b1;
        end else begin
          next_re = 1'b1;
        end
      end
      StPopNext: begin
        list_we = (head_q != tail_q);
        list_wdata.head = next_rdata;
        list_wdata.tail = tail_q;
      end
      StPeekList: sqid_re = 1'b1;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      kind_q <= ListAppend;
      qid_q <= '0;
      tag_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      was_waiting_q <= 1'b0;
      drain_busy_q <= 1'b0;
    end else if (clear_i) begin
      state_q <= StIdle;
      drain_busy_q <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (op_valid_i) begin
            kind_q <= op_kind_i;
            qid_q <= op_qid_i;
            tag_q <= op_tag_i;
            was_waiting_q <= waiting_q[op_qid_i];
            if (op_kind_i == ListRelease) drain_busy_q <= 1'b0;
            else state_q <= StOpList;
          end else if (start_peek) begin
            qid_q <= cand_qid_q;
            drain_busy_q <= 1'b1;
            state_q <= StPeekList;
          end
        end
        StOpList: begin
          head_q  <= list_rdata.head;
          tail_q  <= list_rdata.tail;
          state_q <= (kind_q == ListAppend) ? StIdle : StPopNext;
        end
        StPopNext: begin
          drain_busy_q <= 1'b0;
          state_q <= StIdle;
        end
        StPeekList: begin
          head_q  <= list_rdata.head;
          state_q <= StPeekSqid;
        end
        StPeekSqid: state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // WAITING AND BLOCKED BITMAPS
  // ---------------------------------------------------------------------------
  // A CQ counts as waiting from the cycle its first append is accepted, so a
  // completion issued meanwhile parks behind it instead of passing it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      blocked_q <= '0;
    end else if (clear_i) begin
      waiting_q <= '0;
      blocked_q <= '0;
    end else begin
      if (op_valid_i && op_ready_o && (op_kind_i == ListAppend)) waiting_q[op_qid_i] <= 1'b1;
      if ((state_q == StPopNext) && (head_q == tail_q)) waiting_q[qid_q] <= 1'b0;
      if (evt_valid_i) blocked_q[evt_qid_i] <= evt_block_i;

      // padding past the last CQ
      for (int q = NumQueues; q < MapBits; q++) begin
        waiting_q[q] <= 1'b0;
        blocked_q[q] <= 1'b0;
      end
    end
  end

  // Set and clear never fall in the same cycle: the set needs StIdle.
  logic [QueryCands-1:0] cand_waiting;
  logic [QidW-1:0] query_qid;
  logic query_waiting_q;

  assign wait_set = op_valid_i && op_ready_o && (op_kind_i == ListAppend);
  assign wait_clr = (state_q == StPopNext) && (head_q == tail_q);

  always_comb begin
    query_qid = '0;
    for (int i = 0; i < int'(QueryCands); i++) begin
      cand_waiting[i] = waiting_q[query_qid_i[i]] ? !(wait_clr && (qid_q == query_qid_i[i])) :
          (wait_set && (op_qid_i == query_qid_i[i]));
      if (query_sel_i[i]) query_qid = query_qid | query_qid_i[i];
    end
  end

  logic [QidW-1:0] query_qid_q;  // for the check only

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_waiting_q <= 1'b0;
      query_qid_q <= '0;
    end else if (clear_i) begin
      query_waiting_q <= 1'b0;
      query_qid_q <= '0;
    end else begin
      query_waiting_q <= |(cand_waiting & query_sel_i);
      query_qid_q <= query_qid;
    end
  end

  assign query_waiting_o = query_waiting_q;

  // ---------------------------------------------------------------------------
  // DRAIN OUTPUT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
      drain_qid_q   <= '0;
      drain_tag_q   <= '0;
      drain_sqid_q  <= '0;
    end else if (clear_i) begin
      drain_valid_q <= 1'b0;
    end else if (state_q == StPeekSqid) begin
      drain_valid_q <= 1'b1;
      drain_qid_q   <= qid_q;
      drain_tag_q   <= head_q;
      drain_sqid_q  <= sqid_rdata;
    end else if (drain_ready_i) begin
      drain_valid_q <= 1'b0;
    end
  end

  assign drain_valid_o = drain_valid_q;
  assign drain_qid_o = drain_qid_q;
  assign drain_tag_o = drain_tag_q;
  assign drain_sqid_o = drain_sqid_q;
  assign idle_o = (state_q == StIdle) && !drain_valid_q;

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  hn_ram_1r1w #(
      .Words(NumQueues),
      .Width($bits(wait_list_t))
  ) u_list_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (list_we),
      .waddr_i(list_waddr),
      .wdata_i(list_wdata),
      .wmask_i(1'b1),
      .re_i   (list_re),
      .raddr_i(list_raddr),
      .rdata_o(list_rdata)
  );

  hn_ram_1r1w #(
      .Words(NumTags),
      .Width(TagW)
  ) u_next_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(next_wdata),
      .wmask_i(1'b1),
      .re_i   (next_re),
      .raddr_i(list_rdata.head),
      .rdata_o(next_rdata)
  );

  hn_ram_1r1w #(
      .Words(NumTags),
      .Width(QidW)
  ) u_sqid_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (op_valid_i && op_ready_o && (op_kind_i == ListAppend)),
      .waddr_i(op_tag_i),
      .wdata_i(op_sqid_i),
      .wmask_i(1'b1),
      .re_i   (sqid_re),
      .raddr_i(list_rdata.head),
      .rdata_o(sqid_rdata)
  );

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // A clear withdraws the drain offer, which is internal to the engine.
  logic [QidW+TagW+QidW-1:0] drain_word;
  assign drain_word = {drain_qid_o, drain_tag_o, drain_sqid_o};
  `HN_ASSERT(drain_stable_a,
             drain_valid_o && !drain_ready_i && !clear_i |=> drain_valid_o && $stable(drain_word))
  `HN_ASSERT(op_kind_legal_a, op_valid_i |-> (op_kind_i inside {ListAppend, ListPop, ListRelease}))
  `HN_ASSERT(pop_only_when_waiting_a,
             op_valid_i && (op_kind_i == ListPop) |-> waiting_q[op_qid_i] && drain_busy_q)
  `HN_ASSERT(release_only_draining_a, op_valid_i && (op_kind_i == ListRelease) |-> drain_busy_q)
  `HN_ASSERT(drain_has_list_a, drain_valid_o |-> waiting_q[drain_qid_o])
  `HN_ASSERT(qid_in_range_a, op_valid_i |-> (32'(op_qid_i) < NumQueues))
  `HN_ASSERT(query_one_candidate_a, $onehot(query_sel_i))
  `HN_ASSERT(query_copy_a, !clear_i && !$past(clear_i) && !$isunknown(query_qid_q)
                           |-> (query_waiting_o == waiting_q[query_qid_q]))
  `HN_ASSERT(
      cand_bits_a,
      cand_valid_q |-> (cand_waiting_q == waiting_q[cand_qid_q]) && (cand_blocked_q == blocked_q[cand_qid_q]))
  `HN_COVER(drain_cover_c, drain_valid_o && drain_ready_i)

endmodule
