// Interrupt engine with the MSI-X table and PBA, vector masks and aggregation.
module hn_intr
  import hn_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input hn_ctrl_t    ctrl_i,
    input hn_fw_cfg_t  fw_cfg_i,
    input logic        vec_cfg_valid_i,
    input hn_vec_cfg_t vec_cfg_i,

    // Partition and per-function settings
    input hn_part_t   [NumFunctions-1:0] part_i,
    input hn_fn_cfg_t [NumFunctions-1:0] fn_cfg_i,

    // Vector initializer of a partition commit
    input  logic      vinit_valid_i,
    output logic      vinit_ready_o,
    input  hn_vinit_t vinit_i,
    output logic      vinit_busy_o,

    // BAR0 window
    input  logic        win_req_valid_i,
    output logic        win_req_ready_o,
    input  hn_win_req_t win_req_i,
    input  hn_fn_t      win_fn_i,
    output logic        win_rsp_valid_o,
    output hn_win_rsp_t win_rsp_o,

    // Entries counted per vector
    input  hn_stamp_t   stamp_i,      // cycle stamp of the manager port
    input  logic        irq_valid_i,
    output logic        irq_ready_o,
    input  hn_irq_req_t irq_i,

    // Messages
    input  logic   [NumFunctions-1:0] cfg_msix_enable_i,
    input  logic   [NumFunctions-1:0] cfg_msix_mask_i,
    output logic                      msix_valid_o,
    input  logic                      msix_ready_i,
    output logic   [            63:0] msix_addr_o,
    output logic   [            31:0] msix_data_o,
    output hn_fn_t                    msix_fn_o,

    output logic idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned PbaWords = (NumVectors + 63) / 64;
  localparam int unsigned PbaIdxW = (PbaWords > 1) ? $clog2(PbaWords) : 1;
  localparam int unsigned VecSpace = 1 << VecW;
  localparam int unsigned PbaSpace = (1 << PbaIdxW) * 64;
  localparam int unsigned PbaBits = (VecSpace > PbaSpace) ? VecSpace : PbaSpace;
  localparam int unsigned FireDepth = 4;
  localparam int unsigned FireLevelW = $clog2(FireDepth + 1);
  localparam int unsigned EntryBits = 128;
  localparam int unsigned FireW = SriovEn ? VecW + FnW : VecW;  // due vector and its function
  localparam int unsigned FnSpace = 1 << FnW;

  logic clear;
  assign clear = ctrl_i.clear;

  // Function of each op and message, constant in the boot build
  logic [FnSpace-1:0] fn_open;  // MSI-X enabled and the function unmasked
  logic s0_first;  // vector 0 of its function
  logic s0_time_zero;  // its function's TIME is 0
  hn_fn_t s1_fn;
  logic [7:0] s1_coal_thr;
  logic [7:0] s1_coal_time;
  hn_fn_t sweep1_fn;
  logic sweep1_owned;
  hn_fn_t fire_fn;
  logic head_owned;  // the head's function still holds its vector
  logic head_due;  // the head's vector was not initialized behind it
  logic head_live;
  hn_fn_t m1_fn;
  logic vinit_active;
  logic [VecW-1:0] vinit_vec;
  logic table_hold;  // the initializer has or waits for the table port

  always_comb begin
    fn_open = '0;
    fn_open[NumFunctions-1:0] = cfg_msix_enable_i & ~cfg_msix_mask_i;
  end

  // ---------------------------------------------------------------------------
  // PER-VECTOR FLAGS
  // ---------------------------------------------------------------------------
  // The flags cover every value of a vector or PBA word index, and the bits
  // past the last vector are held constant, so no read can leave the array.
  logic [VecSpace-1:0] pba_q;
  logic [PbaBits-1:0] pba_words;  // PBA qwords as the window reads them
  logic [VecSpace-1:0] due_q;  // message due and not offered yet
  logic [VecSpace-1:0] mask_q;  // copy of each table entry's mask bit
  logic [VecSpace-1:0] cd_q;  // coalescing disable from firmware
  logic [VecSpace-1:0] armed_q;  // timer running, count held in the count RAM
  logic [VecSpace-1:0] queued_q;  // message in a fire queue or at the head

  // ---------------------------------------------------------------------------
  // ENTRY LANE
  // ---------------------------------------------------------------------------
  // Every entry is taken in the cycle it is offered, whatever the message side
  // does, so it counts as close to its write response as the hand-over allows.
  // The sweep has a lane of its own, and an entry and a sweep op meet only in
  // the flags and the fire queues.
  logic [FireLevelW-1:0] fire_level;
  logic entry_direct;
  logic take_entry;
  logic s0_valid;
  logic [VecW-1:0] s0_vec;
  logic s0_due;  // a message of the vector is due, or first offered after the response
  logic s0_armed;  // timer state after this cycle's updates

  logic s1_valid_q;
  logic s1_direct_q;
  logic [VecW-1:0] s1_vec_q;
  logic s1_due_q;  // entry covered by a due message
  logic s1_armed_q;
  logic s1_same_q;  // the sweep lane holds the same vector
  logic fwd_valid_q;
  logic [VecW-1:0] fwd_vec_q;
  logic fwd_sel_q;  // stage 1 reads the word written in the cycle before
  logic [7:0] fwd_data_q;
  logic [7:0] count_rdata;
  logic [7:0] count_new;
  logic count_we;
  logic s1_counts;
  logic s1_fire;
  logic s1_arm;
  logic s1_disarm;

  logic entry_push;

  // other lanes and the message side
  logic sweep_take;
  logic [VecW-1:0] sweep_idx_q;
  logic [VecW-1:0] sweep1_vec_q;
  logic sweep_stop;  // the sweep vector's timer ends in this cycle
  logic sweep_fire;
  logic fire_valid;
  logic fire_pop;
  logic [VecW-1:0] fire_vec;
  logic m1_valid_q;
  logic m1_offer;
  logic [VecW-1:0] m1_vec_q;
  // An entry reaches the engine two to five cycles after its write response,
  // so the first offers of the last StampAgeMax cycles are kept. Bit k of the
  // history is a message first offered on msix k cycles ago, which covers an
  // entry whose age is above k.
  localparam int unsigned OfferDepth = StampAgeMax;
  logic [OfferDepth-1:0] offer_recent_q;
  logic [OfferDepth-1:0][VecW-1:0] offer_vec_q;
  hn_stamp_t entry_age;  // cycles since the entry's write response returned
  logic [OfferDepth-1:0] offer_after_rsp;  // the offer came after the entry's response
  logic offer_covers;

  assign entry_direct = s0_first || cd_q[irq_i.vector] || s0_time_zero;
  assign irq_ready_o = !clear;
  assign take_entry = irq_valid_i && irq_ready_o;
  assign s0_valid = take_entry && irq_i.ien;
  assign s0_vec = irq_i.vector;

  // AGE AND COVER
  assign entry_age = stamp_i - irq_i.stamp;

  always_comb begin
    offer_covers = 1'b0;
    for (int k = 0; k < int'(OfferDepth); k++) begin
      offer_after_rsp[k] = (StampW'(k) < entry_age);
      if (offer_recent_q[k] && offer_after_rsp[k] && (offer_vec_q[k] == s0_vec)) begin
        offer_covers = 1'b1;
      end
    end
  end

  assign s0_due = !(vinit_active && (vinit_vec == s0_vec)) && (due_q[s0_vec] ||
      (s1_fire && (s1_vec_q == s0_vec)) || (sweep_fire && (sweep1_vec_q == s0_vec)) ||
      offer_covers);
  assign s0_armed = !(vinit_active && (vinit_vec == s0_vec)) && !(sweep_stop &&
      (sweep1_vec_q == s0_vec)) && ((s1_arm && (s1_vec_q == s0_vec)) ||
      (armed_q[s0_vec] && !(s1_disarm && (s1_vec_q == s0_vec))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_direct_q <= 1'b0;
      s1_vec_q <= '0;
      s1_due_q <= 1'b0;
      s1_armed_q <= 1'b0;
      s1_same_q <= 1'b0;
      fwd_valid_q <= 1'b0;
      fwd_vec_q <= '0;
      fwd_sel_q <= 1'b0;
      fwd_data_q <= '0;
    end else if (clear) begin
      s1_valid_q  <= 1'b0;
      fwd_valid_q <= 1'b0;
      fwd_sel_q   <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s1_direct_q <= entry_direct;
      s1_vec_q <= s0_vec;
      s1_due_q <= s0_due;
      s1_armed_q <= s0_armed;
      s1_same_q <= sweep_take && (sweep_idx_q == s0_vec);
      fwd_valid_q <= count_we;
      fwd_vec_q <= s1_vec_q;
      fwd_sel_q <= count_we && (s1_vec_q == s0_vec);
      fwd_data_q <= count_new;
    end
  end

  // COUNT
  // The threshold check is made on the RAM word and on the forwarded word side
  // by side, and the forward select comes last. A vector whose timer is not
  // running has a count of 0 whatever its RAM word holds.
  logic [8:0] count_inc;
  logic count_full;

  assign count_inc = {1'b0, (!s1_armed_q ? 8'd0 : fwd_sel_q ? fwd_data_q : count_rdata)} + 9'd1;
  assign count_full = !s1_armed_q ? (s1_coal_thr == '0) : fwd_sel_q ?
      (fwd_data_q >= s1_coal_thr) : (count_rdata >= s1_coal_thr);

  // An entry meeting the end of its own vector's timer is covered by the message
  // that the sweep makes due, or by the one already due.
  assign s1_counts = s1_valid_q && !s1_due_q && !(s1_same_q && sweep_stop);
  assign s1_fire = s1_counts && (s1_direct_q || count_full);
  assign s1_disarm = s1_counts && !s1_direct_q && count_full && s1_armed_q;
  assign s1_arm = s1_counts && !s1_direct_q && !count_full && !s1_armed_q;
  assign count_we = s1_counts && !s1_direct_q && !count_full;
  assign count_new = count_inc[7:0];

  hn_ram_1r1w #(
      .Words(NumVectors),
      .Width(8)
  ) u_count_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (count_we),
      .waddr_i(s1_vec_q),
      .wdata_i(count_new),
      .wmask_i(1'b1),
      .re_i   (s0_valid && !entry_direct),
      .raddr_i(s0_vec),
      .rdata_o(count_rdata)
  );

  // ---------------------------------------------------------------------------
  // SWEEP LANE
  // ---------------------------------------------------------------------------
  // One vector a cycle ends expired timers and sends again due messages that
  // no queue holds. It waits only for room in its own fire queue.
  logic sweep_room;
  logic [FireLevelW-1:0] sweep_level;
  logic sweep0_due;
  logic sweep0_armed;
  logic sweep0_queued;
  logic sweep1_valid_q;
  logic sweep1_due_q;
  logic sweep1_armed_q;
  logic sweep1_queued_q;
  logic timer_done;
  logic sweep_allowed;
  logic sweep_resend;

  assign sweep_room = (32'(sweep_level) + 32'(sweep1_valid_q)) < (FireDepth - 1);
  assign sweep_take = sweep_room && !clear;

  // The sweep's due bit leaves out a message offered from the next cycle,
  // because a timer ending then starts a new message. A timer that the entry
  // lane starts in this cycle is not seen, because its end tick is written as
  // the sweep reads it. The next round sees it.
  assign sweep0_due = !(vinit_active && (vinit_vec == sweep_idx_q)) &&
      ((s1_fire && (s1_vec_q == sweep_idx_q)) || (sweep_fire && (sweep1_vec_q == sweep_idx_q)) ||
      (due_q[sweep_idx_q] && !(m1_offer && (m1_vec_q == sweep_idx_q))));
  assign sweep0_queued = (queued_q[sweep_idx_q] && !(fire_pop && (fire_vec == sweep_idx_q))) ||
      (entry_push && (s1_vec_q == sweep_idx_q));
  assign sweep0_armed = !(vinit_active && (vinit_vec == sweep_idx_q)) &&
      armed_q[sweep_idx_q] && !(s1_disarm && (s1_vec_q == sweep_idx_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_idx_q <= '0;
      sweep1_valid_q <= 1'b0;
      sweep1_vec_q <= '0;
      sweep1_due_q <= 1'b0;
      sweep1_armed_q <= 1'b0;
      sweep1_queued_q <= 1'b0;
    end else begin
      if (sweep_take)
        sweep_idx_q <= (sweep_idx_q == VecW'(NumVectors - 1)) ? '0 : sweep_idx_q + 1'b1;
      sweep1_valid_q <= sweep_take;
      sweep1_vec_q <= sweep_idx_q;
      sweep1_due_q <= sweep0_due;
      sweep1_armed_q <= sweep0_armed && !clear;
      sweep1_queued_q <= sweep0_queued;
    end
  end

  hn_intr_timer u_timer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prescale_i(fw_cfg_i.timer_prescale),
      .arm_i     (s1_arm),
      .arm_vec_i (s1_vec_q),
      .arm_time_i(s1_coal_time),
      .read_i    (sweep_take),
      .read_vec_i(sweep_idx_q),
      .done_o    (timer_done)
  );

  // The sweep sends again a due message that no queue holds: one that found
  // the entry queue full, or one parked in the PBA whose vector may now go
  // out. A timer left running under a due message only stops.
  assign sweep_stop = sweep1_valid_q && sweep1_armed_q && timer_done && !clear;
  assign sweep_fire = sweep_stop && !sweep1_due_q;
  assign sweep_allowed = sweep1_owned && fn_open[sweep1_fn] && !mask_q[sweep1_vec_q];
  assign sweep_resend = sweep1_valid_q && sweep1_due_q && !sweep1_queued_q &&
      (!pba_q[sweep1_vec_q] || sweep_allowed) && !(m1_valid_q && (m1_vec_q == sweep1_vec_q)) &&
      ctrl_i.post_en && !clear;

  // ---------------------------------------------------------------------------
  // DUE MESSAGES
  // ---------------------------------------------------------------------------
  // The head sits in a register of its own, so the table address and the
  // head's owner check come from flops. Each lane has a queue of its own, and
  // the head takes the two in turn while both wait. The head loads from the
  // queues only, so neither lane's fire decision lies on the head path. A
  // message of the entry lane that finds its queue full stays due and waits
  // for the sweep.
  logic fire_push_ready;
  logic sweep_push_ready;
  logic [FireW-1:0] fire_push_data;
  logic queue_push;
  logic queue_pop;
  logic queue_valid;
  logic [FireW-1:0] queue_data;
  logic sweep_push;
  logic [FireW-1:0] sweep_push_data;
  logic sweep_queue_push;
  logic sweep_queue_pop;
  logic sweep_queue_valid;
  logic [FireW-1:0] sweep_queue_data;
  logic pick_sweep;
  logic prefer_sweep_q;
  logic head_free;
  logic head_load;
  logic [FireW-1:0] head_load_data;
  logic fire_valid_q;
  logic [FireW-1:0] fire_data_q;

  assign fire_push_data = FireW'({s1_fn, s1_vec_q});
  assign sweep_push = sweep_fire || sweep_resend;
  assign sweep_push_data = FireW'({sweep1_fn, sweep1_vec_q});
  assign pick_sweep = prefer_sweep_q ? sweep_queue_valid : !queue_valid;
  assign head_free = !fire_valid_q || fire_pop;
  assign head_load = head_free && (queue_valid || sweep_queue_valid);
  assign head_load_data = pick_sweep ? sweep_queue_data : queue_data;
  assign queue_pop = head_free && !pick_sweep && queue_valid;
  assign queue_push = s1_fire && fire_push_ready;
  assign entry_push = queue_push;
  assign sweep_queue_pop = head_free && pick_sweep && sweep_queue_valid;
  assign sweep_queue_push = sweep_push;
  assign fire_valid = fire_valid_q;
  assign fire_vec = fire_data_q[VecW-1:0];

  hn_fifo #(
      .Width(FireW),
      .Depth(FireDepth)
  ) u_fire_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(queue_push),
      .push_ready_o(fire_push_ready),
      .push_data_i (fire_push_data),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_data),
      .level_o     (fire_level)
  );

  hn_fifo #(
      .Width(FireW),
      .Depth(FireDepth)
  ) u_sweep_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(sweep_queue_push),
      .push_ready_o(sweep_push_ready),
      .push_data_i (sweep_push_data),
      .pop_valid_o (sweep_queue_valid),
      .pop_ready_i (sweep_queue_pop),
      .pop_data_o  (sweep_queue_data),
      .level_o     (sweep_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_valid_q <= 1'b0;
      fire_data_q <= '0;
      prefer_sweep_q <= 1'b0;
    end else if (clear) begin
      fire_valid_q <= 1'b0;
    end else begin
      if (head_free) fire_valid_q <= head_load;
      if (head_load) fire_data_q <= head_load_data;
      if (head_load) prefer_sweep_q <= !pick_sweep;
    end
  end

  // ---------------------------------------------------------------------------
  // MSI-X TABLE
  // ---------------------------------------------------------------------------
  logic tbl_free;
  logic [EntryBits-1:0] tbl_rdata;
  logic tbl_mask_write;
  logic [VecW-1:0] tbl_mask_vec;
  logic tbl_mask_value;
  logic tbl_init;
  logic tbl_busy;
  logic msg_issue;
  logic msg_read;
  logic msix_valid_q;
  logic [VecW-1:0] msix_vec_q;
  logic [63:0] msix_addr_q;
  logic [31:0] msix_data_q;

  assign pba_words = PbaBits'(pba_q);

  hn_intr_table #(
      .PbaWords(PbaWords),
      .PbaIdxW (PbaIdxW),
      .PbaBits (PbaBits)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .part_i         (part_i),
      .win_req_valid_i(win_req_valid_i),
      .win_req_ready_o(win_req_ready_o),
      .win_req_i      (win_req_i),
      .win_fn_i       (win_fn_i),
      .win_rsp_valid_o(win_rsp_valid_o),
      .win_rsp_o      (win_rsp_o),
      .pba_i          (pba_words),
      .hold_i         (table_hold),
      .vinit_active_i (vinit_active),
      .vinit_vec_i    (vinit_vec),
      .port_free_o    (tbl_free),
      .msg_read_i     (msg_read),
      .msg_vec_i      (fire_vec),
      .rdata_o        (tbl_rdata),
      .mask_write_o   (tbl_mask_write),
      .mask_vec_o     (tbl_mask_vec),
      .mask_value_o   (tbl_mask_value),
      .init_o         (tbl_init),
      .busy_o         (tbl_busy)
  );

  // ---------------------------------------------------------------------------
  // MESSAGES
  // ---------------------------------------------------------------------------
  logic head_allowed;
  logic m1_allowed;
  logic msix_take;

  assign head_allowed = fn_open[fire_fn] && !mask_q[fire_vec];
  assign m1_allowed = fn_open[m1_fn] && !mask_q[m1_vec_q];
  assign msix_take = msix_valid_q && msix_ready_i;

  // A due message that may not go out parks in the PBA, and one that finds
  // posting stopped is dropped, its vector staying due until the clear. The
  // head's entry is read before its mask is known, so the table address does
  // not wait for the mask lookup. Nothing takes the data of a read that does
  // not issue. A head whose vector was initialized behind it is dropped.
  assign head_live = head_owned && head_due;
  assign msg_read = fire_valid && head_live && ctrl_i.post_en && tbl_free && !m1_valid_q &&
      (!msix_valid_q || msix_ready_i) && !clear && !table_hold;
  assign msg_issue = msg_read && head_allowed;
  assign fire_pop = msg_issue ||
      (fire_valid && (!ctrl_i.post_en || !head_live || !head_allowed) && !clear);
  assign m1_offer = m1_valid_q && m1_allowed && ctrl_i.post_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      m1_vec_q <= '0;
      msix_valid_q <= 1'b0;
      msix_vec_q <= '0;
      msix_addr_q <= '0;
      msix_data_q <= '0;
      offer_recent_q <= '0;
      offer_vec_q <= '0;
    end else begin
      offer_recent_q <= clear ? '0 : {offer_recent_q[OfferDepth-2:0], m1_offer};
      offer_vec_q <= {offer_vec_q[OfferDepth-2:0], m1_vec_q};
      m1_valid_q <= msg_issue;
      if (msg_issue) m1_vec_q <= fire_vec;
      if (m1_offer && !clear) begin
        msix_valid_q <= 1'b1;
        msix_vec_q   <= m1_vec_q;
        msix_addr_q  <= {tbl_rdata[63:32], tbl_rdata[31:2], 2'b00};
        msix_data_q  <= tbl_rdata[95:64];
      end else if (msix_ready_i) begin
        msix_valid_q <= 1'b0;
      end
    end
  end

  assign msix_valid_o = msix_valid_q;
  assign msix_addr_o  = msix_addr_q;
  assign msix_data_o  = msix_data_q;

  // A parked head is decoded per vector against that vector's own mask bit,
  // so the PBA write does not wait for the lookup of the head's mask.
  logic [VecSpace-1:0] vec_open;

  assign vec_open = {VecSpace{fn_open[fire_fn]}} & ~mask_q;

  // FLAG UPDATES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pba_q   <= '0;
      due_q   <= '0;
      mask_q  <= '1;
      cd_q    <= '0;
      armed_q <= '0;
      queued_q <= '0;
    end else begin
      if (clear) begin
        pba_q    <= '0;
        due_q    <= '0;
        armed_q  <= '0;
        queued_q <= '0;
      end else begin
        // A newer due message of the vector keeps the bit until it goes out too.
        if (msix_take && !due_q[msix_vec_q]) pba_q[msix_vec_q] <= 1'b0;
        for (int v = 0; v < int'(NumVectors); v++) begin
          if (fire_valid && ctrl_i.post_en && (fire_vec == VecW'(v)) && !vec_open[v] &&
              (!SriovEn || due_q[v]))
            pba_q[v] <= 1'b1;
        end
        if (m1_valid_q && ctrl_i.post_en && !m1_allowed) pba_q[m1_vec_q] <= 1'b1;
        if (m1_offer) due_q[m1_vec_q] <= 1'b0;
        if (s1_fire) due_q[s1_vec_q] <= 1'b1;
        if (sweep_fire) due_q[sweep1_vec_q] <= 1'b1;
        if (s1_arm) armed_q[s1_vec_q] <= 1'b1;
        if (s1_disarm) armed_q[s1_vec_q] <= 1'b0;
        if (sweep_stop) armed_q[sweep1_vec_q] <= 1'b0;
        if (fire_pop) queued_q[fire_vec] <= 1'b0;
        if (entry_push) queued_q[s1_vec_q] <= 1'b1;
        if (sweep_push) queued_q[sweep1_vec_q] <= 1'b1;
      end
      if (tbl_mask_write) mask_q[tbl_mask_vec] <= tbl_mask_value;
      if (vec_cfg_valid_i && (32'(vec_cfg_i.vector) < NumVectors)) begin
        cd_q[vec_cfg_i.vector] <= vec_cfg_i.cd;
      end

      // initializer of a partition commit
      if (vinit_active) begin
        pba_q[vinit_vec]   <= 1'b0;
        due_q[vinit_vec]   <= 1'b0;
        mask_q[vinit_vec]  <= 1'b1;
        cd_q[vinit_vec]    <= 1'b0;
        armed_q[vinit_vec] <= 1'b0;
      end

      // padding past the last vector
      for (int v = NumVectors; v < VecSpace; v++) begin
        pba_q[v]   <= 1'b0;
        due_q[v]   <= 1'b0;
        mask_q[v]  <= 1'b1;
        cd_q[v]    <= 1'b0;
        armed_q[v] <= 1'b0;
        queued_q[v] <= 1'b0;
      end
    end
  end

  // The sweep never stops, so its ops do not count as work.
  assign idle_o = !tbl_init && !s1_valid_q && !fire_valid && !m1_valid_q && !tbl_busy &&
      !table_hold;

  // ---------------------------------------------------------------------------
  // FUNCTIONS
  // ---------------------------------------------------------------------------
  if (SriovEn) begin : g_fn
    hn_part_t head_part;
    logic [VecW:0] head_offset;
    hn_fn_t m1_fn_q;
    hn_fn_t msix_fn_q;
    logic entry_owned;
    logic sweep_first;
    logic sweep_time_zero;
    logic [7:0] sweep_coal_thr;
    logic [7:0] sweep_coal_time;

    // OWNER OF EACH OP
    hn_intr_owner u_owner (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .part_i     (part_i),
        .fn_cfg_i   (fn_cfg_i),
        .vec_i      (s0_vec),
        .first_o    (s0_first),
        .time_zero_o(s0_time_zero),
        .fn_o       (s1_fn),
        .owned_o    (entry_owned),
        .coal_thr_o (s1_coal_thr),
        .coal_time_o(s1_coal_time)
    );

    hn_intr_owner u_sweep_owner (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .part_i     (part_i),
        .fn_cfg_i   (fn_cfg_i),
        .vec_i      (sweep_idx_q),
        .first_o    (sweep_first),
        .time_zero_o(sweep_time_zero),
        .fn_o       (sweep1_fn),
        .owned_o    (sweep1_owned),
        .coal_thr_o (sweep_coal_thr),
        .coal_time_o(sweep_coal_time)
    );

    // RANGED INITIALIZER
    // It starts once the window and message reads have left the table port,
    // and new ones wait while it is asked for or runs.
    hn_intr_vinit u_vinit (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_ok_i   (!tbl_init && !tbl_busy && !m1_valid_q),
        .vinit_valid_i(vinit_valid_i),
        .vinit_ready_o(vinit_ready_o),
        .vinit_i      (vinit_i),
        .vinit_busy_o (vinit_busy_o),
        .active_o     (vinit_active),
        .vec_o        (vinit_vec)
    );

    assign table_hold = vinit_active || vinit_valid_i;

    // FUNCTION OF EACH MESSAGE
    // The owner check of the head is registered, so it may be a cycle older
    // than the partition. An entry changes only while its function is
    // disabled, and a commit that gives vectors raises the initializer request
    // with the new entry, which holds the table port in that cycle.
    logic head_owned_q;
    logic owned_head;
    logic owned_queue;
    logic owned_sweep_queue;

    function automatic logic vec_held(input hn_part_t [NumFunctions-1:0] part,
                                      input logic [FireW-1:0] message);
      hn_fn_t fn;
      logic [VecW:0] offset;
      fn = message[VecW+:FnW];
      offset = {1'b0, message[VecW-1:0]} - {1'b0, part[fn].first_vec};
      return offset < (VecW + 1)'(part[fn].num_vec);
    endfunction

    assign owned_head = vec_held(part_i, fire_data_q);
    assign owned_queue = vec_held(part_i, queue_data);
    assign owned_sweep_queue = vec_held(part_i, sweep_queue_data);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_owned_q <= 1'b0;
      end else if (head_load) begin
        head_owned_q <= pick_sweep ? owned_sweep_queue : owned_queue;
      end else begin
        head_owned_q <= owned_head;
      end
    end

    assign fire_fn = fire_data_q[VecW+:FnW];
    assign head_part = part_i[fire_fn];
    assign head_offset = {1'b0, fire_vec} - {1'b0, head_part.first_vec};
    assign head_owned = head_owned_q;
    assign head_due = due_q[fire_vec];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        m1_fn_q   <= '0;
        msix_fn_q <= '0;
      end else begin
        if (msg_issue) m1_fn_q <= fire_fn;
        if (m1_offer && !clear) msix_fn_q <= m1_fn_q;
      end
    end

    assign m1_fn = m1_fn_q;
    assign msix_fn_o = msix_fn_q;

    logic unused_fn;
    assign unused_fn = ^{head_part.first_qp, head_part.num_qp, head_part.limit, entry_owned,
                         sweep_first, sweep_time_zero, sweep_coal_thr, sweep_coal_time};

    `HN_ASSERT(head_owned_a,
               fire_valid && !table_hold && $stable(
                   part_i
               ) |-> (head_owned == (head_offset < (VecW + 1)'(head_part.num_vec))))
    `HN_ASSERT(vinit_alone_a, vinit_active |-> !tbl_busy && !m1_valid_q)
    `HN_COVER(stale_head_c, fire_valid && !head_live)
  end else begin : g_pf
    assign s0_first = (irq_i.vector == '0);
    assign s0_time_zero = (fw_cfg_i.coal_time == '0);
    assign s1_fn = '0;
    assign s1_coal_thr = fw_cfg_i.coal_thr;
    assign s1_coal_time = fw_cfg_i.coal_time;
    assign sweep1_fn = '0;
    assign sweep1_owned = 1'b1;
    assign vinit_ready_o = 1'b0;
    assign vinit_busy_o = 1'b0;
    assign vinit_active = 1'b0;
    assign vinit_vec = '0;
    assign table_hold = 1'b0;
    assign fire_fn = '0;
    assign head_owned = 1'b1;
    assign head_due = 1'b1;
    assign m1_fn = '0;
    assign msix_fn_o = '0;

    logic unused_fn;
    assign unused_fn = ^{part_i, fn_cfg_i, vinit_valid_i, vinit_i};

    `HN_ASSERT(head_due_a, fire_valid |-> due_q[fire_vec])
    `HN_ASSERT(push_only_unqueued_a, entry_push |-> !queued_q[s1_vec_q])
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{ctrl_i, fw_cfg_i, fire_level, tbl_rdata[127:96], tbl_rdata[1:0]};

  `HN_ASSERT_STABLE(msix_stable_a, msix_valid_o, msix_ready_i, {msix_addr_o, msix_data_o})
  `HN_ASSERT_STABLE(irq_stable_a, irq_valid_i, irq_ready_o, irq_i)
  `HN_ASSERT(irq_vector_in_range_a, irq_valid_i |-> (32'(irq_i.vector) < NumVectors))
  // No B client stalls, the B merge alternates and its input slice is two deep, so ages are 2 to 5
  `HN_ASSERT(irq_age_in_history_a,
             irq_valid_i |-> (entry_age != '0) && (32'(entry_age) <= OfferDepth))
  `HN_ASSERT(sweep_fifo_never_overflows_a, sweep_queue_push |-> sweep_push_ready)
  `HN_ASSERT(head_fills_a,
             !fire_valid_q && (queue_valid || sweep_queue_valid) && !clear |=> fire_valid_q)
  `HN_ASSERT(fire_only_when_not_due_a, s1_fire |-> !due_q[s1_vec_q])
  `HN_ASSERT(sweep_fire_only_when_not_due_a, sweep_fire |-> !due_q[sweep1_vec_q])
  `HN_ASSERT(lanes_apart_a, s1_fire && sweep_fire |-> (s1_vec_q != sweep1_vec_q))
  `HN_ASSERT(armed_once_a, s1_arm && sweep_stop |-> (s1_vec_q != sweep1_vec_q))
  `HN_ASSERT(park_open_a, fire_valid |-> (head_allowed == vec_open[fire_vec]))
  `HN_ASSERT(fwd_sel_a, fwd_sel_q == (fwd_valid_q && (fwd_vec_q == s1_vec_q)))
  `HN_ASSERT(count_full_a,
             s1_valid_q && !s1_direct_q |-> (count_full == (count_inc > {1'b0, s1_coal_thr})))
  `HN_ASSERT(s1_due_lookup_a, s1_valid_q && !s1_due_q |-> !due_q[s1_vec_q])
  `HN_ASSERT(s1_armed_lookup_a,
             s1_valid_q && !(s1_same_q && sweep_stop) |-> (s1_armed_q == armed_q[s1_vec_q]))
  `HN_ASSERT(resend_only_due_a, sweep_resend |-> due_q[sweep1_vec_q] && !queued_q[sweep1_vec_q])
  `HN_COVER(park_c, fire_valid && ctrl_i.post_en && !head_allowed)
  `HN_COVER(resend_c, sweep_resend && pba_q[sweep1_vec_q])
  `HN_COVER(entry_queue_full_c, s1_fire && !entry_push)
  `HN_COVER(covered_entry_c, s1_valid_q && !s1_direct_q && s1_due_q)
  `HN_COVER(covered_by_offer_c, s1_valid_q && s1_due_q && !due_q[s1_vec_q])
  `HN_COVER(entry_meets_timer_c, s1_valid_q && s1_same_q && sweep_stop)
  `HN_COVER(both_lanes_fire_c, s1_fire && sweep_push)

endmodule
