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

    // BAR0 window
    input  logic        win_req_valid_i,
    output logic        win_req_ready_o,
    input  hn_win_req_t win_req_i,
    output logic        win_rsp_valid_o,
    output hn_win_rsp_t win_rsp_o,

    // Entries counted per vector
    input  logic        irq_valid_i,
    output logic        irq_ready_o,
    input  hn_irq_req_t irq_i,

    // Messages
    input  logic        cfg_msix_enable_i,
    input  logic        cfg_msix_mask_i,
    output logic        msix_valid_o,
    input  logic        msix_ready_i,
    output logic [63:0] msix_addr_o,
    output logic [31:0] msix_data_o,

    output logic idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned PbaWords = (NumVectors + 63) / 64;
  localparam int unsigned PbaIdxW = (PbaWords > 1) ? $clog2(PbaWords) : 1;
  localparam int unsigned VecSpace = 1 << VecW;
  localparam int unsigned PbaSpace = (1 << PbaIdxW) * 64;
  localparam int unsigned PbaBits = (VecSpace > PbaSpace) ? VecSpace : PbaSpace;
  localparam int unsigned TickW = 16;
  localparam int unsigned FireDepth = 4;
  localparam int unsigned FireLevelW = $clog2(FireDepth + 1);
  localparam int unsigned EntryBits = 128;
  localparam logic [WinAddrW-1:0] PbaOffset = WinAddrW'(MsixPbaBase - MsixTableBase);
  localparam logic [WinAddrW-1:0] WinEnd = WinAddrW'({PbaOffset, 1'b0});

  // Aggregation state of one vector
  typedef struct packed {
    logic             armed;  // timer running
    logic [7:0]       count;  // entries since the last message became due
    logic [TickW-1:0] due;    // tick at which the timer ends
  } intr_agg_t;

  typedef enum logic [1:0] {
    OpInit,
    OpEntry,   // counted entry
    OpDirect,  // entry that makes a message due at once
    OpSweep
  } intr_op_e;

  logic clear;
  assign clear = ctrl_i.clear;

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

  // ---------------------------------------------------------------------------
  // TIMER
  // ---------------------------------------------------------------------------
  // A prescale of 0 stops the tick.
  logic [15:0] prescale_q;
  logic [TickW-1:0] tick_q;
  logic tick;

  assign tick = (fw_cfg_i.timer_prescale != '0) && ((prescale_q + 1'b1) >= fw_cfg_i.timer_prescale);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      tick_q <= '0;
    end else if (tick) begin
      prescale_q <= '0;
      tick_q <= tick_q + 1'b1;
    end else if (fw_cfg_i.timer_prescale != '0) begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // AGGREGATION PIPELINE
  // ---------------------------------------------------------------------------
  // One op a cycle reads a vector's state and writes it back a cycle later. The sweep ends
  // expired timers and resends due messages whose vector became unmasked. An entry is taken
  // only after three sweeps in a row, so a due time is seen at most 4/3 x NumVectors clocks late.
  logic agg_init_q;
  logic [VecW-1:0] init_idx_q;
  logic [VecW-1:0] sweep_idx_q;
  logic [2:0] sweep_history_q;  // which of the last three ops were sweeps
  logic fire_room;
  logic [FireLevelW-1:0] fire_level;
  logic entry_direct;
  logic take_entry;
  logic take_sweep;
  logic s0_valid;
  intr_op_e s0_op;
  logic [VecW-1:0] s0_vec;
  logic s0_due;  // due bit of the stage 0 vector after this cycle's updates

  logic s1_valid_q;
  intr_op_e s1_op_q;
  logic [VecW-1:0] s1_vec_q;
  logic s1_due_q;  // due bit of the stage 1 vector, updates included
  logic fwd_valid_q;
  logic [VecW-1:0] fwd_vec_q;
  logic fwd_sel_q;  // stage 1 reads the word written in the cycle before
  intr_agg_t fwd_data_q;
  intr_agg_t agg_rdata;
  intr_agg_t agg_cur;
  intr_agg_t agg_new;
  logic agg_we;
  logic s1_fire;
  logic s1_resend;
  logic vec_allowed;

  assign fire_room = (32'(fire_level) + 32'(s1_valid_q)) < (FireDepth - 1);

  assign entry_direct = (irq_i.vector == '0) || cd_q[irq_i.vector] || (fw_cfg_i.coal_time == '0);
  assign irq_ready_o = !agg_init_q && fire_room && !clear && (&sweep_history_q);
  assign take_entry = irq_valid_i && irq_ready_o;
  assign take_sweep = !agg_init_q && fire_room && !clear && !take_entry;

  always_comb begin
    s0_valid = 1'b0;
    s0_op = OpSweep;
    s0_vec = sweep_idx_q;
    if (agg_init_q) begin
      s0_valid = 1'b1;
      s0_op = OpInit;
      s0_vec = init_idx_q;
    end else if (take_entry) begin
      s0_valid = irq_i.ien;
      s0_op = entry_direct ? OpDirect : OpEntry;
      s0_vec = irq_i.vector;
    end else if (take_sweep) begin
      s0_valid = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agg_init_q <= 1'b1;
      init_idx_q <= '0;
      sweep_idx_q <= '0;
      sweep_history_q <= '0;
      s1_valid_q <= 1'b0;
      s1_op_q <= OpInit;
      s1_vec_q <= '0;
      s1_due_q <= 1'b0;
      fwd_valid_q <= 1'b0;
      fwd_vec_q <= '0;
      fwd_sel_q <= 1'b0;
      fwd_data_q <= '0;
    end else if (clear) begin
      agg_init_q  <= 1'b1;
      init_idx_q  <= '0;
      s1_valid_q  <= 1'b0;
      fwd_valid_q <= 1'b0;
      fwd_sel_q   <= 1'b0;
    end else begin
      if (agg_init_q) begin
        init_idx_q <= init_idx_q + 1'b1;
        if (init_idx_q == VecW'(NumVectors - 1)) agg_init_q <= 1'b0;
      end
      if (take_sweep)
        sweep_idx_q <= (sweep_idx_q == VecW'(NumVectors - 1)) ? '0 : sweep_idx_q + 1'b1;
      if (take_entry || take_sweep) sweep_history_q <= {sweep_history_q[1:0], take_sweep};
      s1_valid_q <= s0_valid;
      s1_op_q <= s0_op;
      s1_vec_q <= s0_vec;
      s1_due_q <= s0_due;
      fwd_valid_q <= agg_we;
      fwd_vec_q <= s1_vec_q;
      fwd_sel_q <= agg_we && (s1_vec_q == s0_vec);
      fwd_data_q <= agg_new;
    end
  end

  assign agg_cur = fwd_sel_q ? fwd_data_q : agg_rdata;

  // COUNT AND TIMER
  // The end tick is reached when the wrapping difference of the tick and the
  // end tick is not negative. Its sign takes the borrow of the low bits from a
  // prefix network, because a plain subtract was built as a ripple chain.
  function automatic logic tick_reached(input logic [TickW-1:0] now,
                                        input logic [TickW-1:0] due_at);
    logic [TickW-2:0] borrow;
    logic [TickW-2:0] pass;
    borrow = ~now[TickW-2:0] & due_at[TickW-2:0];
    pass   = ~(now[TickW-2:0] ^ due_at[TickW-2:0]);
    for (int span = 1; span < int'(TickW) - 1; span = span * 2) begin
      for (int i = int'(TickW) - 2; i >= span; i--) begin
        borrow[i] = borrow[i] | (pass[i] & borrow[i-span]);
        pass[i]   = pass[i] & pass[i-span];
      end
    end
    return !(now[TickW-1] ^ due_at[TickW-1] ^ borrow[TickW-2]);
  endfunction

  // The timer and threshold checks are made on the RAM word and on the
  // forwarded word side by side, and the forward select comes last.
  logic [8:0] count_inc;
  logic timer_done;
  logic count_full;
  logic s1_due;
  logic fire_valid;
  logic m1_valid_q;

  // The tick count wraps, so the end tick counts as reached for half the range
  assign count_inc = {1'b0, agg_cur.count} + 9'd1;
  assign timer_done = fwd_sel_q ? tick_reached(
      tick_q, fwd_data_q.due
  ) : tick_reached(
      tick_q, agg_rdata.due
  );
  assign count_full = fwd_sel_q ? (fwd_data_q.count >= fw_cfg_i.coal_thr) :
      (agg_rdata.count >= fw_cfg_i.coal_thr);
  assign s1_due = s1_due_q;
  assign vec_allowed = cfg_msix_enable_i && !cfg_msix_mask_i && !mask_q[s1_vec_q];

  // An entry that arrives while its vector has a message due is covered by
  // that message and leaves the count alone.
  always_comb begin
    agg_new = agg_cur;
    agg_we = 1'b0;
    s1_fire = 1'b0;
    s1_resend = 1'b0;
    if (s1_valid_q) begin
      unique case (s1_op_q)
        OpInit: begin
          agg_new = '0;
          agg_we  = 1'b1;
        end
        OpDirect: s1_fire = !s1_due;
        OpEntry: begin
          if (!s1_due) begin
            agg_we = 1'b1;
            if (count_full) begin
              s1_fire = 1'b1;
              agg_new = '0;
            end else begin
              agg_new.count = count_inc[7:0];
              if (!agg_cur.armed) begin
                agg_new.armed = 1'b1;
                agg_new.due   = tick_q + TickW'(fw_cfg_i.coal_time);
              end
            end
          end
        end
        default: begin
          // a timer left armed under a due message only stops
          if (agg_cur.armed && timer_done) begin
            s1_fire = !s1_due;
            agg_new = '0;
            agg_we  = 1'b1;
          end
          s1_resend = s1_due && pba_q[s1_vec_q] && vec_allowed && ctrl_i.post_en && !fire_valid &&
              !m1_valid_q;
        end
      endcase
    end
  end

  hn_ram_1r1w #(
      .Words(NumVectors),
      .Width($bits(intr_agg_t))
  ) u_agg_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (agg_we),
      .waddr_i(s1_vec_q),
      .wdata_i(agg_new),
      .wmask_i(1'b1),
      .re_i   (s0_valid && (s0_op != OpInit) && (s0_op != OpDirect)),
      .raddr_i(s0_vec),
      .rdata_o(agg_rdata)
  );

  // DUE MESSAGES
  logic fire_push;
  logic fire_push_ready;
  logic fire_pop;
  logic [VecW-1:0] fire_vec;

  assign fire_push = s1_fire || s1_resend;

  hn_fifo #(
      .Width(VecW),
      .Depth(FireDepth)
  ) u_fire_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(fire_push),
      .push_ready_o(fire_push_ready),
      .push_data_i (s1_vec_q),
      .pop_valid_o (fire_valid),
      .pop_ready_i (fire_pop),
      .pop_data_o  (fire_vec),
      .level_o     (fire_level)
  );

  // ---------------------------------------------------------------------------
  // MSI-X TABLE
  // ---------------------------------------------------------------------------
  // Window writes read the entry and write back the strobed bytes a cycle
  // later, because the table has no byte write mask.
  logic tbl_init_q;
  logic [VecW-1:0] tbl_init_idx_q;
  logic tbl_req;
  logic tbl_we;
  logic [VecW-1:0] tbl_addr;
  logic [EntryBits-1:0] tbl_wdata;
  logic [EntryBits-1:0] tbl_rdata;

  logic win_take;
  logic win_table;
  logic win_pba;
  logic win_err;
  logic [VecW-1:0] win_vec;
  logic [11:0] win_entry;
  logic [10:0] pba_idx;
  logic [PbaIdxW-1:0] pba_word;

  assign win_entry = win_req_i.addr[15:4];
  assign pba_idx = 11'((win_req_i.addr - PbaOffset) >> 3);
  assign pba_word = pba_idx[PbaIdxW-1:0];
  assign pba_words = PbaBits'(pba_q);
  assign win_vec = VecW'(win_entry);
  assign win_table = (win_req_i.addr < PbaOffset) && (32'(win_entry) < NumVectors);
  assign win_pba = (win_req_i.addr >= PbaOffset) && (win_req_i.addr < WinEnd) &&
      (32'(pba_idx) < PbaWords);
  assign win_err = !win_table && !win_pba;

  logic w1_valid_q;
  logic w1_table_q;
  logic w1_we_q;
  logic w1_half_q;
  logic [VecW-1:0] w1_vec_q;
  logic [SAxiDataW-1:0] w1_wdata_q;
  logic [SAxiStrbW-1:0] w1_strb_q;
  logic [SAxiDataW-1:0] w1_rdata_q;
  logic w1_err_q;
  logic w1_write;
  logic [SAxiDataW-1:0] w1_old;
  logic [SAxiDataW-1:0] w1_merged;
  logic [EntryBits-1:0] w1_entry;

  logic msg_issue;
  logic msg_read;
  logic [VecW-1:0] m1_vec_q;
  logic msix_valid_q;
  logic [VecW-1:0] msix_vec_q;
  logic [63:0] msix_addr_q;
  logic [31:0] msix_data_q;

  assign w1_write = w1_valid_q && w1_table_q && w1_we_q;
  assign w1_old   = w1_half_q ? tbl_rdata[127:64] : tbl_rdata[63:0];

  always_comb begin
    for (int b = 0; b < SAxiStrbW; b++) begin
      w1_merged[8*b+:8] = w1_strb_q[b] ? w1_wdata_q[8*b+:8] : w1_old[8*b+:8];
    end
    w1_entry = w1_half_q ? {w1_merged, tbl_rdata[63:0]} : {tbl_rdata[127:64], w1_merged};
    // Message Address bits 1:0 and Vector Control bits 31:1 read as zero
    w1_entry[1:0] = 2'b00;
    w1_entry[127:97] = '0;
  end

  assign win_req_ready_o = !tbl_init_q && !w1_valid_q && !clear;
  assign win_take = win_req_valid_i && win_req_ready_o;

  always_comb begin
    tbl_req = 1'b0;
    tbl_we = 1'b0;
    tbl_addr = win_vec;
    tbl_wdata = w1_entry;
    if (tbl_init_q) begin
      tbl_req = 1'b1;
      tbl_we = 1'b1;
      tbl_addr = tbl_init_idx_q;
      tbl_wdata = {32'h1, 96'h0};
    end else if (w1_write) begin
      tbl_req  = 1'b1;
      tbl_we   = 1'b1;
      tbl_addr = w1_vec_q;
    end else if (win_take && win_table) begin
      tbl_req = 1'b1;
    end else if (msg_read) begin
      tbl_req  = 1'b1;
      tbl_addr = fire_vec;
    end
  end

  hn_ram_1p #(
      .Words(NumVectors),
      .Width(EntryBits)
  ) u_table_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (tbl_req),
      .we_i   (tbl_we),
      .addr_i (tbl_addr),
      .wdata_i(tbl_wdata),
      .wmask_i(1'b1),
      .rdata_o(tbl_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_init_q <= 1'b1;
      tbl_init_idx_q <= '0;
    end else if (tbl_init_q) begin
      tbl_init_idx_q <= tbl_init_idx_q + 1'b1;
      if (tbl_init_idx_q == VecW'(NumVectors - 1)) tbl_init_q <= 1'b0;
    end
  end

  // WINDOW RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q <= 1'b0;
      w1_table_q <= 1'b0;
      w1_we_q <= 1'b0;
      w1_half_q <= 1'b0;
      w1_vec_q <= '0;
      w1_wdata_q <= '0;
      w1_strb_q <= '0;
      w1_rdata_q <= '0;
      w1_err_q <= 1'b0;
    end else begin
      w1_valid_q <= win_take;
      if (win_take) begin
        w1_table_q <= win_table;
        w1_we_q <= win_req_i.we;
        w1_half_q <= win_req_i.addr[3];
        w1_vec_q <= win_vec;
        w1_wdata_q <= win_req_i.wdata;
        w1_strb_q <= win_req_i.strb;
        w1_err_q <= win_err;
        w1_rdata_q <= '0;
        if (win_pba && !win_req_i.we) w1_rdata_q <= pba_words[pba_word*64+:64];
      end
    end
  end

  assign win_rsp_valid_o = w1_valid_q;
  assign win_rsp_o.rdata = (w1_table_q && !w1_we_q) ? w1_old : w1_rdata_q;
  assign win_rsp_o.err   = w1_err_q;

  // ---------------------------------------------------------------------------
  // MESSAGES
  // ---------------------------------------------------------------------------
  logic head_allowed;
  logic m1_allowed;
  logic m1_offer;
  logic msix_take;

  assign head_allowed = cfg_msix_enable_i && !cfg_msix_mask_i && !mask_q[fire_vec];
  assign m1_allowed = cfg_msix_enable_i && !cfg_msix_mask_i && !mask_q[m1_vec_q];
  assign msix_take = msix_valid_q && msix_ready_i;

  // A due message that may not go out parks in the PBA, and one that finds
  // posting stopped is dropped, its vector staying due until the clear. The
  // head's entry is read before its mask is known, so the table address does
  // not wait for the mask lookup. Nothing takes the data of a read that does
  // not issue.
  assign msg_read = fire_valid && ctrl_i.post_en && !tbl_init_q && !win_take && !w1_write &&
      !m1_valid_q && (!msix_valid_q || msix_ready_i) && !clear;
  assign msg_issue = msg_read && head_allowed;
  assign fire_pop = msg_issue || (fire_valid && (!ctrl_i.post_en || !head_allowed) && !clear);
  assign m1_offer = m1_valid_q && m1_allowed && ctrl_i.post_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      m1_vec_q <= '0;
      msix_valid_q <= 1'b0;
      msix_vec_q <= '0;
      msix_addr_q <= '0;
      msix_data_q <= '0;
    end else begin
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
  assign msix_addr_o = msix_addr_q;
  assign msix_data_o = msix_data_q;

  assign s0_due = (s1_fire && (s1_vec_q == s0_vec)) ||
      (due_q[s0_vec] && !(m1_offer && (m1_vec_q == s0_vec)));

  // A parked head is decoded per vector against that vector's own mask bit,
  // so the PBA write does not wait for the lookup of the head's mask.
  logic [VecSpace-1:0] vec_open;

  assign vec_open = {VecSpace{cfg_msix_enable_i && !cfg_msix_mask_i}} & ~mask_q;

  // FLAG UPDATES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pba_q  <= '0;
      due_q  <= '0;
      mask_q <= '1;
      cd_q   <= '0;
    end else begin
      if (clear) begin
        pba_q <= '0;
        due_q <= '0;
      end else begin
        // A newer due message of the vector keeps the bit until it goes out too.
        if (msix_take && !due_q[msix_vec_q]) pba_q[msix_vec_q] <= 1'b0;
        for (int v = 0; v < int'(NumVectors); v++) begin
          if (fire_valid && ctrl_i.post_en && (fire_vec == VecW'(v)) && !vec_open[v])
            pba_q[v] <= 1'b1;
        end
        if (m1_valid_q && ctrl_i.post_en && !m1_allowed) pba_q[m1_vec_q] <= 1'b1;
        if (m1_offer) due_q[m1_vec_q] <= 1'b0;
        if (s1_fire) due_q[s1_vec_q] <= 1'b1;
      end
      if (w1_write && w1_half_q && w1_strb_q[4]) mask_q[w1_vec_q] <= w1_wdata_q[32];
      if (vec_cfg_valid_i && (32'(vec_cfg_i.vector) < NumVectors)) begin
        cd_q[vec_cfg_i.vector] <= vec_cfg_i.cd;
      end

      // padding past the last vector
      for (int v = NumVectors; v < VecSpace; v++) begin
        pba_q[v]  <= 1'b0;
        due_q[v]  <= 1'b0;
        mask_q[v] <= 1'b1;
        cd_q[v]   <= 1'b0;
      end
    end
  end

  // The sweep never stops, so its ops do not count as work.
  assign idle_o = !agg_init_q && !tbl_init_q && !(s1_valid_q && (s1_op_q != OpSweep)) &&
      !fire_valid && !m1_valid_q && !w1_valid_q;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{ctrl_i, fw_cfg_i, pba_idx, win_entry, fire_push_ready};

  `HN_ASSERT_STABLE(msix_stable_a, msix_valid_o, msix_ready_i, {msix_addr_o, msix_data_o})
  `HN_ASSERT_STABLE(win_req_stable_a, win_req_valid_i, win_req_ready_o, win_req_i)
  `HN_ASSERT_STABLE(irq_stable_a, irq_valid_i, irq_ready_o, irq_i)
  `HN_ASSERT(irq_vector_in_range_a, irq_valid_i |-> (32'(irq_i.vector) < NumVectors))
  `HN_ASSERT(fire_fifo_never_overflows_a, fire_push |-> fire_push_ready)
  `HN_ASSERT(one_rsp_per_req_a, win_take |=> win_rsp_valid_o)
  `HN_ASSERT(fire_only_when_not_due_a, s1_fire |-> !s1_due)
  `HN_ASSERT(park_open_a, fire_valid |-> (head_allowed == vec_open[fire_vec]))
  `HN_ASSERT(timer_done_a, s1_valid_q && (s1_op_q == OpSweep) |-> (timer_done == ($signed
                           (TickW'(tick_q - agg_cur.due)) >= 0)))
  `HN_ASSERT(fwd_sel_a, fwd_sel_q == (fwd_valid_q && (fwd_vec_q == s1_vec_q)))
  `HN_ASSERT(
      count_full_a,
      s1_valid_q && (s1_op_q == OpEntry) |-> (count_full == (count_inc > {1'b0, fw_cfg_i.coal_thr})))
  `HN_ASSERT(s1_due_lookup_a, s1_valid_q |-> (s1_due_q == due_q[s1_vec_q]))
  `HN_ASSERT(resend_only_parked_a, s1_resend |-> pba_q[s1_vec_q] && s1_due)
  `HN_COVER(park_c, fire_valid && ctrl_i.post_en && !head_allowed)
  `HN_COVER(resend_c, s1_resend)
  `HN_COVER(covered_entry_c, s1_valid_q && (s1_op_q == OpEntry) && s1_due)

endmodule
