// Two-level round-robin and weighted round-robin pick over the submission queues.
module hn_arb
  import hn_pkg::*;
  import hn_arb_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  hn_ctrl_t                        ctrl_i,
    input  hn_fw_cfg_t                      fw_cfg_i,
    input  logic       [NumQueues-1:0]      sq_elig_i,
    input  logic       [NumQueues-1:0][1:0] sq_prio_i,
    output logic                            pick_valid_o,
    input  logic                            pick_ready_i,
    output hn_pick_t                        pick_o,
    input  logic                            refund_valid_i,
    input  hn_refund_t                      refund_i,
    input  logic                            sq_rsp_valid_i,
    input  hn_sq_rsp_t                      sq_rsp_i,
    input  logic                            cq_rsp_valid_i,
    input  hn_cq_rsp_t                      cq_rsp_i
);
  `include "hn_assert.svh"

  localparam int unsigned PadQueues = NumGroups * GroupSize;
  localparam int unsigned NumWeighted = 3;  // high, medium, low
  localparam int unsigned SlotW = (NumSlots > 1) ? $clog2(NumSlots) : 1;

  logic wrr;
  assign wrr = WrrEn && (ctrl_i.ams == AmsWrrUrgent);

  // ---------------------------------------------------------------------------
  // SLEEP
  // ---------------------------------------------------------------------------
  logic [NumQueues-1:0] awake;
  logic [NumQueues-1:0] elig;

  hn_arb_sleep u_sleep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (ctrl_i),
      .sq_rsp_valid_i(sq_rsp_valid_i),
      .sq_rsp_i      (sq_rsp_i),
      .cq_rsp_valid_i(cq_rsp_valid_i),
      .cq_rsp_i      (cq_rsp_i),
      .awake_o       (awake)
  );

  assign elig = sq_elig_i & awake;

  // ---------------------------------------------------------------------------
  // POINTERS
  // ---------------------------------------------------------------------------
  // Each slot keeps the last QID it served, so rounds run in rising QID order.
  // A pick reaches the pointers and credits one cycle late, from the offer
  // register, so pick_ready_i only steers the offer and never the round-robin
  // or credit state. The pick logic works from the views below, which already
  // include the pick of the previous cycle.
  logic [NumSlots-1:0][QidW-1:0] last_q;  // without the pick of the previous cycle
  logic [NumSlots-1:0][QidW-1:0] last_qid;
  logic [NumSlots-1:0] picked;  // the slot picked in the previous cycle
  logic commit_q;  // pick_o was loaded in the previous cycle
  logic commit_from_slot_q;
  logic [SlotW-1:0] commit_slot_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_pointer
    assign picked[s]   = commit_q && commit_from_slot_q && (commit_slot_q == SlotW'(s));
    assign last_qid[s] = picked[s] ? pick_o.qid : last_q[s];
  end

  // ---------------------------------------------------------------------------
  // STAGE 1: GROUP CANDIDATES
  // ---------------------------------------------------------------------------
  logic [NumSlots-1:0][PadQueues-1:0] slot_req;
  logic [NumSlots-1:0][NumGroups-1:0] grp_any;
  hn_arb_hit_t [NumSlots-1:0][NumGroups-1:0] grp_first;
  hn_arb_hit_t [NumSlots-1:0][NumGroups-1:0] grp_second;
  hn_arb_hit_t [NumSlots-1:0] above_first;
  hn_arb_hit_t [NumSlots-1:0] above_second;
  logic [NumSlots-1:0][GroupW-1:0] above_group;

  always_comb begin
    slot_req = '0;
    for (int q = 0; q < int'(NumQueues); q++) begin
      if (wrr) begin
        if (q != 0) slot_req[sq_prio_i[q]][q] = elig[q];
      end else begin
        slot_req[0][q] = elig[q];
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_stage1
    for (genvar g = 0; g < NumGroups; g++) begin : g_group
      logic [GroupSize-1:0] req;
      hn_arb_pair_t pair;
      assign req = slot_req[s][g*GroupSize+:GroupSize];
      assign pair = lowest_two(req);
      assign grp_any[s][g] = |req;
      assign grp_first[s][g] = pair.first;
      assign grp_second[s][g] = pair.second;
    end

    // The group of the last pick also offers its requesters above that pick
    logic [GroupW-1:0] last_group;
    logic [OffsetW-1:0] last_offset;
    logic [GroupSize-1:0] above_req;
    hn_arb_pair_t above_pair;
    assign last_group = GroupW'(last_qid[s] >> OffsetW);
    assign last_offset = last_qid[s][OffsetW-1:0];
    assign above_group[s] = last_group;

    always_comb begin
      above_req = '0;
      for (int g = 0; g < int'(NumGroups); g++) begin
        if (last_group == GroupW'(g)) above_req = slot_req[s][g*GroupSize+:GroupSize];
      end
      for (int i = 0; i < int'(GroupSize); i++) begin
        if (i <= int'(last_offset)) above_req[i] = 1'b0;
      end
    end

    assign above_pair = lowest_two(above_req);
    assign above_first[s] = above_pair.first;
    assign above_second[s] = above_pair.second;
  end

  logic [NumSlots-1:0][NumGroups-1:0] s1_any_q;
  hn_arb_hit_t [NumSlots-1:0][NumGroups-1:0] s1_first_q;
  hn_arb_hit_t [NumSlots-1:0][NumGroups-1:0] s1_second_q;
  hn_arb_hit_t [NumSlots-1:0] s1_above_first_q;
  hn_arb_hit_t [NumSlots-1:0] s1_above_second_q;
  logic [NumSlots-1:0][GroupW-1:0] s1_above_group_q;
  logic [NumSlots-1:0][QidW-1:0] s1_last_q;  // pointers stage 1 worked from
  logic s1_admin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_any_q <= '0;
      s1_first_q <= '0;
      s1_second_q <= '0;
      s1_above_first_q <= '0;
      s1_above_second_q <= '0;
      s1_above_group_q <= '0;
      s1_last_q <= '0;
      s1_admin_q <= 1'b0;
    end else begin
      s1_any_q <= grp_any;
      s1_first_q <= grp_first;
      s1_second_q <= grp_second;
      s1_above_first_q <= above_first;
      s1_above_second_q <= above_second;
      s1_above_group_q <= above_group;
      s1_last_q <= last_qid;
      s1_admin_q <= wrr && elig[0];
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: PICK
  // ---------------------------------------------------------------------------
  // Stage 1 saw the pointer of the previous cycle. When that cycle picked in
  // this slot, the requester after the new pointer is the second hit of the
  // group it came from, so the stale view still serves every SQ in turn. After
  // a controller reset the stale view offers only whole groups.
  logic [NumSlots-1:0] slot_valid;
  logic [NumSlots-1:0][QidW-1:0] slot_qid;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_stage2
    logic [GroupW-1:0] cur_group;
    logic [OffsetW-1:0] cur_offset;
    hn_arb_hit_t above;
    hn_arb_hit_t cur_first;
    hn_arb_hit_t cur_second;
    logic [NumGroups-1:0] later_any;
    logic later_valid;
    logic [GroupW-1:0] later_group;
    logic wrap_valid;
    logic [GroupW-1:0] wrap_group;
    logic [GroupW-1:0] sel_group;
    hn_arb_hit_t sel_first;

    logic unused_sel;
    assign unused_sel = sel_first.valid;

    assign cur_group  = GroupW'(last_qid[s] >> OffsetW);
    assign cur_offset = last_qid[s][OffsetW-1:0];

    always_comb begin
      cur_first  = '0;
      cur_second = '0;
      for (int g = 0; g < int'(NumGroups); g++) begin
        if (cur_group == GroupW'(g)) begin
          cur_first  = s1_first_q[s][g];
          cur_second = s1_second_q[s][g];
        end
      end

      if (s1_last_q[s] == last_qid[s]) above = s1_above_first_q[s];
      else if (!picked[s]) above = '0;
      else if (s1_above_first_q[s].valid && s1_above_group_q[s] == cur_group &&
               s1_above_first_q[s].offset == cur_offset)
        above = s1_above_second_q[s];
      else if (cur_first.valid && cur_first.offset == cur_offset) above = cur_second;
      else above = '0;

      for (int g = 0; g < int'(NumGroups); g++) begin
        later_any[g] = s1_any_q[s][g] && (g > int'(cur_group));
      end
      later_valid = |later_any;
      later_group = '0;
      wrap_group  = '0;
      for (int g = int'(NumGroups) - 1; g >= 0; g--) begin
        if (later_any[g]) later_group = GroupW'(g);
        if (s1_any_q[s][g]) wrap_group = GroupW'(g);
      end
      wrap_valid = |s1_any_q[s];

      sel_group  = later_valid ? later_group : wrap_group;
      sel_first  = '0;
      for (int g = 0; g < int'(NumGroups); g++) begin
        if (sel_group == GroupW'(g)) sel_first = s1_first_q[s][g];
      end

      if (above.valid) begin
        slot_valid[s] = 1'b1;
        slot_qid[s]   = QidW'({cur_group, above.offset});
      end else begin
        slot_valid[s] = wrap_valid;
        slot_qid[s]   = QidW'({sel_group, sel_first.offset});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CLASS CHOICE AND CHARGE
  // ---------------------------------------------------------------------------
  logic signed [CreditW-1:0] credit[NumWeighted];  // credit left, with the previous pick taken
  logic signed [CreditW-1:0] pick_credit;
  logic [3:0] burst_cap;
  logic out_free;
  logic pick_fire;
  logic new_round;
  logic from_slot;
  logic [SlotW-1:0] pick_slot;
  hn_pick_t pick_d;

  // AB 3 and above allow more than a batch, and 111b sets no limit
  assign burst_cap = (fw_cfg_i.arb_burst >= 3'd3) ? 4'd8 : 4'(1 << fw_cfg_i.arb_burst);
  assign out_free  = !pick_valid_o || pick_ready_i;

  logic [NumWeighted-1:0][7:0] weight;
  assign weight = {fw_cfg_i.arb_low, fw_cfg_i.arb_mid, fw_cfg_i.arb_high};

  always_comb begin
    pick_credit = credit[0];
    for (int c = 1; c < int'(NumWeighted); c++) begin
      if (pick_slot == (SlotW)'(c + 1)) pick_credit = credit[c];
    end
  end

  always_comb begin
    pick_d = '0;
    pick_fire = 1'b0;
    new_round = 1'b0;
    from_slot = 1'b0;
    pick_slot = '0;

    if (!wrr) begin
      pick_fire = slot_valid[0];
      from_slot = 1'b1;
      pick_d.qid = slot_qid[0];
      pick_d.cls = (slot_qid[0] == '0) ? ClassAdmin : ClassUrgent;
      pick_d.charge = burst_cap;
    end else if (s1_admin_q) begin
      pick_fire = 1'b1;
      pick_d.qid = '0;
      pick_d.cls = ClassAdmin;
      pick_d.charge = burst_cap;
    end else if (slot_valid[0]) begin
      pick_fire = 1'b1;
      from_slot = 1'b1;
      pick_d.qid = slot_qid[0];
      pick_d.cls = ClassUrgent;
      pick_d.charge = burst_cap;
    end else begin
      for (int c = NumWeighted - 1; c >= 0; c--) begin
        if (slot_valid[(c+1)%NumSlots] && credit[c] > 0) begin
          pick_fire = 1'b1;
          pick_slot = (SlotW)'((c + 1) % NumSlots);
        end
      end
      if (pick_fire) begin
        from_slot = 1'b1;
        pick_d.qid = slot_qid[pick_slot];
        pick_d.cls = hn_class_e'(3'(ClassHigh) + 3'(pick_slot) - 3'd1);
        pick_d.charge = burst_cap;
        if (pick_credit < signed'(CreditW'(burst_cap))) pick_d.charge = 4'(pick_credit);
      end else begin
        // Every waiting class has spent its weight, so the next round starts
        for (int c = 0; c < int'(NumWeighted); c++) new_round |= slot_valid[(c+1)%NumSlots];
      end
    end

    if (!ctrl_i.fetch_en || !out_free) begin
      pick_fire = 1'b0;
      new_round = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= {NumSlots{QidW'(NumQueues - 1)}};
      commit_q <= 1'b0;
      pick_valid_o <= 1'b0;
      pick_o <= '0;
    end else if (ctrl_i.clear) begin
      last_q       <= {NumSlots{QidW'(NumQueues - 1)}};
      commit_q     <= 1'b0;
      pick_valid_o <= 1'b0;
    end else begin
      last_q   <= last_qid;
      commit_q <= pick_fire;
      if (pick_fire) begin
        pick_valid_o <= 1'b1;
        pick_o <= pick_d;
      end else if (pick_ready_i) begin
        pick_valid_o <= 1'b0;
      end
    end
  end

  // Only read when commit_q is set, so these load every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_from_slot_q <= 1'b0;
      commit_slot_q <= '0;
    end else begin
      commit_from_slot_q <= from_slot;
      commit_slot_q <= pick_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // CREDITS
  // ---------------------------------------------------------------------------
  // The charge is taken from the credit in the cycle of the pick, so it never
  // exceeds the weight left and no debt reaches the next round. Unused credit
  // is dropped when the round restarts.
  if (WrrEn) begin : g_credit
    logic signed [CreditW-1:0] credit_q[NumWeighted];  // before the previous cycle's pick or round
    logic signed [CreditW-1:0] round_credit_q[NumWeighted];  // credit if that cycle started a round
    logic round_q;
    logic signed [CreditW-1:0] refund_amount[NumWeighted];

    always_comb begin
      for (int c = 0; c < int'(NumWeighted); c++) begin
        refund_amount[c] = '0;
        if (refund_valid_i && refund_i.cls == hn_class_e'(3'(ClassHigh) + 3'(c))) begin
          refund_amount[c] = signed'(CreditW'(refund_i.amount));
        end
      end
    end

    // Both outcomes of a round restart are stored, because new_round depends on pick_ready_i
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q <= '{default: '0};
        round_credit_q <= '{default: '0};
        round_q <= 1'b0;
      end else if (ctrl_i.clear) begin
        credit_q <= '{default: '0};
        round_credit_q <= '{default: '0};
        round_q <= 1'b0;
      end else begin
        for (int c = 0; c < int'(NumWeighted); c++) begin
          credit_q[c] <= credit[c] + refund_amount[c];
          round_credit_q[c] <= signed'(CreditW'(weight[c]) + 1'b1) + refund_amount[c];
        end
        round_q <= new_round;
      end
    end

    // Only weighted classes are charged, so the class alone tells whether the pick was charged
    always_comb begin
      for (int c = 0; c < int'(NumWeighted); c++) begin
        if (round_q) begin
          credit[c] = round_credit_q[c];
        end else if (commit_q && pick_o.cls == hn_class_e'(3'(ClassHigh) + 3'(c))) begin
          credit[c] = credit_q[c] - signed'(CreditW'(pick_o.charge));
        end else begin
          credit[c] = credit_q[c];
        end
      end
    end

    `HN_ASSERT(round_without_pick_a, round_q |-> !commit_q)
  end else begin : g_no_credit
    assign credit = '{default: '0};

    logic unused_credit;
    assign unused_credit = ^{weight, new_round, refund_valid_i, refund_i};
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic unused_bits;
  assign unused_bits = ^{ctrl_i, fw_cfg_i};

  // A pick still offered at a controller reset is dropped, because its SQ is gone after it
  `HN_ASSERT(pick_stable_a,
             pick_valid_o && !pick_ready_i && !ctrl_i.clear |=> pick_valid_o && $stable(pick_o))
  `HN_ASSERT(pick_cleared_a, ctrl_i.clear |=> !pick_valid_o)
  `HN_ASSERT(charge_in_range_a, pick_valid_o |-> pick_o.charge != '0 && pick_o.charge <= 4'd8)
  `HN_ASSERT(pick_in_range_a, pick_valid_o |-> 32'(pick_o.qid) < NumQueues)
  `HN_ASSERT(refund_in_range_a, refund_valid_i |-> refund_i.amount <= 4'd8)
  `HN_ASSERT(credit_never_owed_a, credit[0] >= 0 && credit[1] >= 0 && credit[2] >= 0)
  `HN_ASSERT_KNOWN(pick_valid_known_a, pick_valid_o)

endmodule
