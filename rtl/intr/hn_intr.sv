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
  localparam int unsigned TickW = 16;
  localparam int unsigned FireDepth = 4;
  localparam int unsigned FireLevelW = $clog2(FireDepth + 1);
  localparam int unsigned EntryBits = 128;
  localparam int unsigned FireW = SriovEn ? VecW + FnW : VecW;  // due vector and its function
  localparam int unsigned FnSpace = 1 << FnW;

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

  // Function of each op and message, constant in the boot build
  logic [FnSpace-1:0] fn_open;  // MSI-X enabled and the function unmasked
  logic s0_first;  // vector 0 of its function
  logic s0_time_zero;  // its function's TIME is 0
  hn_fn_t s1_fn;
  logic s1_owned;
  logic [7:0] s1_coal_thr;
  logic [7:0] s1_coal_time;
  logic s1_void;  // the vector's aggregation state reads as zero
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

  assign entry_direct = s0_first || cd_q[irq_i.vector] || s0_time_zero;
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

  assign agg_cur = s1_void ? '0 : fwd_sel_q ? fwd_data_q : agg_rdata;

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
  assign count_full = s1_void ? (s1_coal_thr == '0) : fwd_sel_q ? (fwd_data_q.count >= s1_coal_thr) :
      (agg_rdata.count >= s1_coal_thr);
  assign s1_due = s1_due_q;
  assign vec_allowed = s1_owned && fn_open[s1_fn] && !mask_q[s1_vec_q];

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
                agg_new.due   = tick_q + TickW'(s1_coal_time);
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

      // The zero word of an initialized vector is written back by any op that reads it
      if (s1_void && (s1_op_q != OpDirect)) agg_we = 1'b1;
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
  // The head sits in a register of its own, so the table address and the
  // head's owner check come from flops. A message finding the queue and the
  // head empty goes straight to the head.
  logic fire_push;
  logic fire_push_ready;
  logic fire_pop;
  logic [FireW-1:0] fire_push_data;
  logic queue_push;
  logic queue_pop;
  logic queue_valid;
  logic [FireW-1:0] queue_data;
  logic head_free;
  logic head_load;
  logic [FireW-1:0] head_load_data;
  logic fire_valid_q;
  logic [FireW-1:0] fire_data_q;
  logic [VecW-1:0] fire_vec;

  assign fire_push = s1_fire || s1_resend;
  assign fire_push_data = FireW'({s1_fn, s1_vec_q});
  assign head_free = !fire_valid_q || fire_pop;
  assign queue_pop = head_free && queue_valid;
  assign queue_push = fire_push && !(head_free && !queue_valid);
  assign head_load = head_free && (queue_valid || fire_push);
  assign head_load_data = queue_valid ? queue_data : fire_push_data;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_valid_q <= 1'b0;
      fire_data_q  <= '0;
    end else if (clear) begin
      fire_valid_q <= 1'b0;
    end else begin
      if (head_free) fire_valid_q <= head_load;
      if (head_load) fire_data_q <= head_load_data;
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
  logic [VecW-1:0] m1_vec_q;
  logic msix_valid_q;
  logic [VecW-1:0] msix_vec_q;
  logic m1_offer;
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

  assign s0_due = !(vinit_active && (vinit_vec == s0_vec)) && ((s1_fire && (s1_vec_q == s0_vec)) ||
      (due_q[s0_vec] && !(m1_offer && (m1_vec_q == s0_vec))));

  // A parked head is decoded per vector against that vector's own mask bit,
  // so the PBA write does not wait for the lookup of the head's mask.
  logic [VecSpace-1:0] vec_open;

  assign vec_open = {VecSpace{fn_open[fire_fn]}} & ~mask_q;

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
          if (fire_valid && ctrl_i.post_en && (fire_vec == VecW'(v)) && !vec_open[v] &&
              (!SriovEn || due_q[v]))
            pba_q[v] <= 1'b1;
        end
        if (m1_valid_q && ctrl_i.post_en && !m1_allowed) pba_q[m1_vec_q] <= 1'b1;
        if (m1_offer) due_q[m1_vec_q] <= 1'b0;
        if (s1_fire) due_q[s1_vec_q] <= 1'b1;
      end
      if (tbl_mask_write) mask_q[tbl_mask_vec] <= tbl_mask_value;
      if (vec_cfg_valid_i && (32'(vec_cfg_i.vector) < NumVectors)) begin
        cd_q[vec_cfg_i.vector] <= vec_cfg_i.cd;
      end

      // initializer of a partition commit
      if (vinit_active) begin
        pba_q[vinit_vec]  <= 1'b0;
        due_q[vinit_vec]  <= 1'b0;
        mask_q[vinit_vec] <= 1'b1;
        cd_q[vinit_vec]   <= 1'b0;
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
  assign idle_o = !agg_init_q && !tbl_init && !(s1_valid_q && (s1_op_q != OpSweep)) &&
      !fire_valid && !m1_valid_q && !tbl_busy && !table_hold;

  // ---------------------------------------------------------------------------
  // FUNCTIONS
  // ---------------------------------------------------------------------------
  if (SriovEn) begin : g_fn
    hn_part_t head_part;
    logic [VecW:0] head_offset;
    hn_fn_t m1_fn_q;
    hn_fn_t msix_fn_q;
    logic [VecSpace-1:0] void_q;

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
        .owned_o    (s1_owned),
        .coal_thr_o (s1_coal_thr),
        .coal_time_o(s1_coal_time)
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

    // An initialized vector keeps its stale aggregation word in the RAM until
    // the next op writes it, because the pipeline owns the RAM's write port.
    // The flag is looked up in stage 0 and cleared by every op that reads the
    // word, whose write-back of a void word is forced, so neither the lookup
    // nor the late write enable lies on the stage 1 path.
    logic s1_void_q;
    logic s1_reads;

    assign s1_reads = s1_valid_q && (s1_op_q != OpDirect);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        void_q <= '0;
        s1_void_q <= 1'b0;
      end else begin
        if (s1_reads) void_q[s1_vec_q] <= 1'b0;
        if (vinit_active) void_q[vinit_vec] <= 1'b1;
        for (int v = NumVectors; v < VecSpace; v++) void_q[v] <= 1'b0;
        s1_void_q <= (void_q[s0_vec] && !(s1_reads && (s1_vec_q == s0_vec))) ||
            (vinit_active && (vinit_vec == s0_vec));
      end
    end

    assign s1_void = s1_void_q;

    // FUNCTION OF EACH MESSAGE
    // The owner check of the head is registered, so it may be a cycle older
    // than the partition. An entry changes only while its function is
    // disabled, and a commit that gives vectors raises the initializer request
    // with the new entry, which holds the table port in that cycle.
    logic head_owned_q;
    logic owned_head;
    logic owned_queue;
    logic owned_push;

    function automatic logic vec_held(input hn_part_t [NumFunctions-1:0] part,
                                      input logic [FireW-1:0] message);
      hn_fn_t fn;
      logic [VecW:0] offset;
      fn = message[VecW+:FnW];
      offset = {1'b0, message[VecW-1:0]} - {1'b0, part[fn].first_vec};
      return offset < (VecW + 1)'(part[fn].num_vec);
    endfunction

    assign owned_head  = vec_held(part_i, fire_data_q);
    assign owned_queue = vec_held(part_i, queue_data);
    assign owned_push  = vec_held(part_i, fire_push_data);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_owned_q <= 1'b0;
      end else if (head_load) begin
        head_owned_q <= queue_valid ? owned_queue : owned_push;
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
    assign unused_fn = ^{head_part.first_qp, head_part.num_qp, head_part.limit};

    `HN_ASSERT(head_owned_a,
               fire_valid && !table_hold && $stable(
                   part_i
               ) |-> (head_owned == (head_offset < (VecW + 1)'(head_part.num_vec))))
    `HN_ASSERT(vinit_alone_a, vinit_active |-> !tbl_busy && !m1_valid_q)
    `HN_ASSERT(void_lookup_a, s1_valid_q |-> (s1_void_q == void_q[s1_vec_q]))
    `HN_COVER(stale_head_c, fire_valid && !head_live)
  end else begin : g_pf
    assign s0_first = (irq_i.vector == '0);
    assign s0_time_zero = (fw_cfg_i.coal_time == '0);
    assign s1_fn = '0;
    assign s1_owned = 1'b1;
    assign s1_coal_thr = fw_cfg_i.coal_thr;
    assign s1_coal_time = fw_cfg_i.coal_time;
    assign s1_void = 1'b0;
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
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{ctrl_i, fw_cfg_i, fire_push_ready, tbl_rdata[127:96], tbl_rdata[1:0]};

  `HN_ASSERT_STABLE(msix_stable_a, msix_valid_o, msix_ready_i, {msix_addr_o, msix_data_o})
  `HN_ASSERT_STABLE(irq_stable_a, irq_valid_i, irq_ready_o, irq_i)
  `HN_ASSERT(irq_vector_in_range_a, irq_valid_i |-> (32'(irq_i.vector) < NumVectors))
  `HN_ASSERT(fire_fifo_never_overflows_a, queue_push |-> fire_push_ready)
  `HN_ASSERT(fire_head_first_a, queue_valid |-> fire_valid)
  `HN_ASSERT(fire_only_when_not_due_a, s1_fire |-> !s1_due)
  `HN_ASSERT(park_open_a, fire_valid |-> (head_allowed == vec_open[fire_vec]))
  `HN_ASSERT(timer_done_a,
             s1_valid_q && (s1_op_q == OpSweep) && !s1_void |-> (timer_done == ($signed
             (TickW'(tick_q - agg_cur.due)) >= 0)))
  `HN_ASSERT(fwd_sel_a, fwd_sel_q == (fwd_valid_q && (fwd_vec_q == s1_vec_q)))
  `HN_ASSERT(
      count_full_a,
      s1_valid_q && (s1_op_q == OpEntry) |-> (count_full == (count_inc > {1'b0, s1_coal_thr})))
  `HN_ASSERT(s1_due_lookup_a, s1_valid_q |-> (s1_due_q == due_q[s1_vec_q]))
  `HN_ASSERT(resend_only_parked_a, s1_resend |-> pba_q[s1_vec_q] && s1_due)
  `HN_COVER(park_c, fire_valid && ctrl_i.post_en && !head_allowed)
  `HN_COVER(resend_c, s1_resend)
  `HN_COVER(covered_entry_c, s1_valid_q && (s1_op_q == OpEntry) && s1_due)

endmodule
