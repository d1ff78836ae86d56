// PRP list reads of the context cache, one open read per context and slot.
module hn_prp_fill
  import hn_pkg::*;
  import hn_prp_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic          [           3:0]                mps_i,
    input  logic          [    NumCtx-1:0]                freed_i,
    input  logic          [    NumCtx-1:0]                want_i,
    input  logic          [    NumCtx-1:0]                parked_i,
    output logic                                          ahead_ok_o,
    input  logic                                          alloc_valid_i,
    input  logic          [      CtxW-1:0]                alloc_ctx_i,
    input  logic          [ HostAddrW-1:0]                alloc_base_i,
    input  logic          [    NumCtx-1:0][EntryCntW-1:0] lo_i,
    input  logic          [    NumCtx-1:0][EntryCntW-1:0] first_i,
    input  logic          [    NumCtx-1:0][EntryCntW-1:0] fetched_i,
    input  logic          [    NumCtx-1:0][EntryCntW-1:0] total_i,
    input  logic          [    NumCtx-1:0]                firm_i,
    input  logic          [    NumCtx-1:0]                valid_i,
    input  hn_prp_owner_t [    NumCtx-1:0]                owner_i,
    output logic          [    NumCtx-1:0]                busy_o,
    output logic                                          ar_valid_o,
    input  logic                                          ar_ready_i,
    output hn_ax_t                                        ar_o,
    input  logic                                          r_valid_i,
    output logic                                          r_ready_o,
    input  hn_r_t                                         r_i,
    output logic          [EntryBanks-1:0]                wr_en_o,
    output logic          [EntryBanks-1:0][BankAddrW-1:0] wr_addr_o,
    output logic          [EntryBanks-1:0][   QwordW-1:0] wr_data_o,
    output logic                                          done_valid_o,
    output hn_prp_fill_t                                  done_o,
    output logic                                          hint_end_valid_o,
    output logic          [      CtxW-1:0]                hint_end_ctx_o,
    output logic                                          idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned PageQwW = 14;  // qwords in a 64 KiB page
  localparam int unsigned IdxSW = EntryCntW + 3;  // signed entry index of a beat lane

  // ---------------------------------------------------------------------------
  // REQUEST SIDE
  // ---------------------------------------------------------------------------
  // A read starts at the first entry the parked request lacks, or where the
  // last read of the context ended, and runs ahead to the last entry of the
  // transfer. Entries before a parked request are skipped inside a list page,
  // and a page pointer is read alone to jump over a whole page.
  hn_prp_fill_state_e state_q, state_d;
  logic [NumCtx-1:0] busy_q, busy_d;
  logic [CtxW-1:0] ctx_q;
  logic [SlotW-1:0] slot_q;  // read slot, which names the AXI ID
  logic [CtxW-1:0] last_pick_q;
  logic chain_write;  // a page pointer arrived and takes the position RAM
  logic [HostAddrW-1:0] position;  // list qword of the next entry, from its RAM
  logic [HostAddrW-1:0] list_base;  // PRP2, from its RAM
  logic [NumCtx-1:0] fresh_q;  // no position written since allocation
  logic fresh_pick_q;
  logic [EntryCntW-1:0] fetched_q;
  logic [EntryCntW-1:0] lo_q;
  logic [EntryCntW-1:0] first_q;
  logic [EntryCntW-1:0] total_q;
  logic firm_q;  // the total is a request's and cannot grow

  logic restart_q;
  logic [HostAddrW-1:0] pos_addr_q;  // where the walk stands
  logic [EntryCntW-1:0] pos_index_q;
  logic [PageQwW-1:0] page_left_q;  // qwords up to the list page end
  logic [EntryCntW-1:0] remain_q;  // entries of the list from the position
  logic [EntryCntW-1:0] skip_q;

  logic [PageQwW-1:0] avail_q;  // entries in the page from the position
  logic jump_q;  // read only the page pointer
  logic [InPageW-1:0] start_low_q;
  logic [EntryCntW-1:0] start_index_q;
  logic [PageQwW-1:0] start_left_q;
  logic start_chain_q;  // the page ends in a pointer
  logic start_held_q;  // the page's last qword waits for a request's total
  logic keep_lo_q;

  logic [ReadQwW-1:0] qwant_q;
  logic [ReadQwW-1:0] limit_q;
  logic [ReadQwW-1:0] qwords_q;
  logic [EntryCntW-1:0] data_q;
  logic chain_q;

  logic pick_valid;
  logic [CtxW-1:0] pick_idx;
  logic [ReadSlots-1:0] slot_busy_q, slot_busy_d;
  logic slot_any;
  logic [SlotW-1:0] slot_free;
  logic start;

  always_comb begin
    slot_any  = (slot_busy_q != '1);
    slot_free = '0;
    for (int i = int'(ReadSlots) - 1; i >= 0; i--) begin
      if (!slot_busy_q[i]) slot_free = SlotW'(i);
    end
  end

  assign start = (state_q == FillIdle) && pick_valid && slot_any;

  // A read not yet offered is given up when its context is freed, so no list
  // read of a command starts after its tag free. An offer is kept until taken.
  logic cancel;

  assign cancel = (state_q != FillIdle) && (state_q != FillIssue) &&
      (freed_i[ctx_q] || !valid_i[ctx_q]);

  // A context with no request parked reads ahead only while no such read is
  // open, no parked context wants a read and more than SpareSlots slots are
  // free, so hinted lists trickle in beside the data and never delay a
  // request's own entries. The flag is a flop, a cycle late, and the context
  // table applies it to its wants, which keeps it off the pick.
  localparam int unsigned SpareSlots = 2;
  localparam int unsigned FreeW = $clog2(ReadSlots + 1);
  logic [FreeW-1:0] slots_free;
  logic ahead_ok_q;

  always_comb begin
    slots_free = '0;
    for (int i = 0; i < int'(ReadSlots); i++) slots_free = slots_free + FreeW'(!slot_busy_q[i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ahead_ok_q <= 1'b0;
    else
      ahead_ok_q <= (slots_free > FreeW'(SpareSlots)) && ((want_i & parked_i & ~busy_q) == '0) &&
          ((busy_q & ~parked_i) == '0);
  end

  assign ahead_ok_o = ahead_ok_q;

  hn_rr_pick #(
      .N(NumCtx)
  ) u_pick (
      .req_i  (want_i & ~busy_q),
      .last_i (last_pick_q),
      .valid_o(pick_valid),
      .idx_o  (pick_idx)
  );

  // Position: continue, or go back to the list start for an earlier entry
  logic restart;
  logic [HostAddrW-1:0] pos_addr;
  logic [EntryCntW-1:0] pos_index;
  logic [InPageW-1:0] in_page;

  always_comb begin
    restart   = (first_q < lo_q);
    pos_addr  = (restart || fresh_pick_q) ? list_base : position;
    pos_index = restart ? '0 : fetched_q;
    in_page   = pos_addr[InPageW-1:0] & page_mask(mps_i);
  end

  // Skip inside the page, or jump over it
  logic chain_here;
  logic held_here;
  logic [PageQwW-1:0] avail;
  logic jump;
  logic [InPageW-1:0] skip_low;
  logic [InPageW-1:0] jump_low;
  logic [InPageW-4:0] page_qw_mask;

  // The last qword of the page needs no adder, and the skip is summed while
  // the jump compare settles. A hint's total may still grow, so a list that
  // it ends on a page's last qword is read only up to that qword, which may
  // turn out to be the pointer to the next page.
  always_comb begin
    chain_here = PageQwW'(remain_q) > page_left_q;
    held_here = !firm_q && (PageQwW'(remain_q) == page_left_q);
    avail = (chain_here || held_here) ? page_left_q - 1'b1 : PageQwW'(remain_q);
    jump = (PageQwW'(skip_q) >= avail_q);
    skip_low = pos_addr_q[InPageW-1:0] + InPageW'({skip_q, 3'b000});
    page_qw_mask = (InPageW - 3)'(page_mask(mps_i) >> 3);
    jump_low = {pos_addr_q[InPageW-1:3] | page_qw_mask, 3'b000};
  end

  // Read limits at the start address
  logic [HostAddrW-1:0] start_addr;
  logic [9:0] room_4k;
  logic [ReadQwW-1:0] room_line;
  logic [ReadQwW-1:0] qread;
  logic chain_read;

  always_comb begin
    start_addr = {pos_addr_q[HostAddrW-1:InPageW], start_low_q};
    room_4k = 10'((13'h1000 - {1'b0, start_low_q[11:0]}) >> 3);
    room_line = ReadQwW'(MaxReadBeats * 4) - ReadQwW'(start_low_q[4:3]);
    qread = (qwant_q > limit_q) ? limit_q : qwant_q;
    chain_read = jump_q || (start_chain_q && (PageQwW'(qread) == start_left_q));
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FillIdle:  if (start) state_d = FillLoad;
      FillLoad:  state_d = FillPos;
      FillPos:   state_d = FillSpan;
      FillSpan:  state_d = FillStart;
      FillStart: state_d = FillLimit;
      FillLimit: state_d = FillTrim;
      FillTrim:  state_d = FillNote;
      FillNote:  if (chain_q || !chain_write) state_d = FillIssue;
      FillIssue: if (ar_ready_i) state_d = FillIdle;
      default:   state_d = FillIdle;
    endcase
    if (cancel) state_d = FillIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FillIdle;
      ctx_q         <= '0;
      slot_q        <= '0;
      last_pick_q   <= '0;
      fresh_pick_q  <= 1'b0;
      fetched_q     <= '0;
      lo_q          <= '0;
      first_q       <= '0;
      total_q       <= '0;
      firm_q        <= 1'b0;
      restart_q     <= 1'b0;
      pos_addr_q    <= '0;
      pos_index_q   <= '0;
      page_left_q   <= '0;
      remain_q      <= '0;
      skip_q        <= '0;
      avail_q       <= '0;
      jump_q        <= 1'b0;
      start_low_q   <= '0;
      start_index_q <= '0;
      start_left_q  <= '0;
      start_chain_q <= 1'b0;
      start_held_q  <= 1'b0;
      keep_lo_q     <= 1'b0;
      qwant_q       <= '0;
      limit_q       <= '0;
      qwords_q      <= '0;
      data_q        <= '0;
      chain_q       <= 1'b0;
    end else begin
      state_q <= state_d;
      unique case (state_q)
        // The pick is registered before the context's fields are read, so
        // the table select does not follow the pick in one cycle.
        FillIdle: begin
          if (start) begin
            ctx_q       <= pick_idx;
            slot_q      <= slot_free;
            last_pick_q <= pick_idx;
          end
        end
        FillLoad: begin
          fresh_pick_q <= fresh_q[ctx_q];
          fetched_q    <= fetched_i[ctx_q];
          lo_q         <= lo_i[ctx_q];
          first_q      <= first_i[ctx_q];
          total_q      <= total_i[ctx_q];
          firm_q       <= firm_i[ctx_q];
        end
        FillPos: begin
          restart_q   <= restart;
          pos_addr_q  <= pos_addr;
          pos_index_q <= pos_index;
          page_left_q <= PageQwW'((page_bytes(mps_i) - PageLenW'(in_page)) >> 3);
          remain_q    <= total_q - pos_index;
          skip_q      <= (first_q > pos_index) ? first_q - pos_index : '0;
        end
        FillSpan: begin
          start_chain_q <= chain_here;
          start_held_q  <= held_here;
          avail_q       <= avail;
        end
        FillStart: begin
          jump_q        <= jump;
          start_low_q   <= jump ? jump_low : skip_low;
          start_index_q <= jump ? pos_index_q + EntryCntW'(avail_q) : pos_index_q + skip_q;
          start_left_q  <= page_left_q - PageQwW'(skip_q);
          keep_lo_q     <= !restart_q && (skip_q == '0);
          if (jump) begin
            qwant_q <= ReadQwW'(1);
          end else if (start_chain_q) begin
            qwant_q <= (page_left_q - PageQwW'(skip_q) > PageQwW'(MaxReadBeats * 4))
                     ? ReadQwW'(MaxReadBeats * 4) : ReadQwW'(page_left_q - PageQwW'(skip_q));
          end else if (start_held_q) begin
            qwant_q <= ReadQwW'(avail_q - PageQwW'(skip_q));
          end else begin
            qwant_q <= ReadQwW'(remain_q - skip_q);
          end
        end
        FillLimit: begin
          limit_q <= (room_4k < 10'(room_line)) ? ReadQwW'(room_4k) : room_line;
        end
        FillTrim: begin
          qwords_q <= qread;
          chain_q  <= chain_read;
          data_q   <= chain_read ? EntryCntW'(qread - 1'b1) : EntryCntW'(qread);
        end
        default: ;
      endcase
    end
  end

  // AR
  logic [ReadQwW:0] line_span;
  logic [4:0] beats;

  assign line_span = ReadQwW'(start_low_q[4:3]) + qwords_q + ReadQwW'(3);
  assign beats = 5'(line_span >> 2);

  always_comb begin
    ar_o      = '0;
    ar_o.id   = IdPrpBase + MAxiIdW'(slot_q);
    ar_o.addr = start_addr;
    ar_o.len  = AxiLenW'(beats - 1'b1);
    ar_o.cmb  = 1'b0;
  end

  assign ar_valid_o = (state_q == FillIssue);

  // Hinted read up to the held qword
  assign hint_end_valid_o = (state_q == FillTrim) && start_held_q;
  assign hint_end_ctx_o = ctx_q;

  // ---------------------------------------------------------------------------
  // OPEN READS
  // ---------------------------------------------------------------------------
  // The table is a power of two deep, so no ID indexes past it. The top
  // word stands for the ID of the SGL walk and keeps its reset value.
  hn_prp_read_t [(1 << SlotW)-1:0] read_q;
  logic beat_valid_q;
  // The beat ID is decoded into beat_slot_q as the beat arrives.
  /* verilator lint_off UNUSEDSIGNAL */
  hn_r_t beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SlotW-1:0] r_slot;
  hn_prp_read_t r_read;
  logic [SlotW-1:0] beat_slot_q;
  logic [CtxW-1:0] beat_ctx;
  hn_prp_read_t beat_read_q;  // open read of the beat, before the beat counts
  logic beat_last;
  logic beat_err;
  logic [IdxSW-1:0] beat_index;  // entry in qword 0 of the beat, may be negative
  logic beat_before;  // the beat starts ahead of the first entry written
  logic [EntryCntW-1:0] beat_from;
  logic [EntryCntW-1:0] err_at;
  logic owner_ok;
  logic [QwordW-1:0] chain_ptr;

  assign r_ready_o = 1'b1;
  assign r_slot = SlotW'(r_i.id - IdPrpBase);
  assign beat_ctx = beat_read_q.ctx;
  assign beat_last = (beat_read_q.beat == beat_read_q.beats - 1'b1);
  assign beat_err = (beat_q.resp != AxiOkay);
  assign owner_ok = valid_i[beat_ctx] && (owner_i[beat_ctx] == beat_read_q.owner);
  assign chain_ptr = beat_q.data[beat_read_q.chain_lane*QwordW+:QwordW];

  // Entries ahead of the first failed beat were written and stay usable.
  assign beat_index = {beat_read_q.base[EntryCntW+1], beat_read_q.base} +
      IdxSW'({beat_read_q.beat, 2'b00});
  assign beat_before = beat_index[IdxSW-1] || (beat_index < IdxSW'(beat_read_q.lo));
  assign beat_from = beat_before ? beat_read_q.lo : EntryCntW'(beat_index);
  assign err_at = beat_read_q.err ? beat_read_q.err_at : beat_from;

  // The open read of a beat is looked up as the beat arrives, so the entry
  // writes start from registers. A beat of the same read in the cycle before
  // has not counted yet and is bypassed.
  always_comb begin
    r_read = read_q[r_slot];
    if (beat_valid_q && (beat_slot_q == r_slot)) begin
      r_read.beat   = beat_read_q.beat + 1'b1;
      r_read.err    = beat_read_q.err || beat_err;
      r_read.err_at = err_at;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
      beat_slot_q  <= '0;
      beat_read_q  <= '0;
    end else begin
      beat_valid_q <= r_valid_i;
      if (r_valid_i) begin
        beat_q      <= r_i;
        beat_slot_q <= r_slot;
        beat_read_q <= r_read;
      end
    end
  end

  // Entry writes, one bank per qword lane
  // The writes are registered on their way to the entry RAMs, and they land
  // in the cycle in which the read's result reaches the context table, so
  // an entry is written before any request can find it present.
  logic [EntryBanks-1:0] wr_en;
  logic [EntryBanks-1:0][BankAddrW-1:0] wr_addr;
  logic [EntryBanks-1:0][QwordW-1:0] wr_data;
  logic [EntryBanks-1:0] wr_en_q;
  logic [EntryBanks-1:0][BankAddrW-1:0] wr_addr_q;
  logic [EntryBanks-1:0][QwordW-1:0] wr_data_q;

  always_comb begin
    for (int bank = 0; bank < EntryBanks; bank++) begin
      logic [BankW-1:0] lane;
      logic signed [IdxSW-1:0] index;
      lane = BankW'(bank) - beat_read_q.base[BankW-1:0];
      index = IdxSW'($signed(beat_read_q.base)) + $signed(IdxSW'({beat_read_q.beat, 2'b00})) +
          $signed(IdxSW'(lane));
      wr_en[bank] = beat_valid_q && owner_ok && !beat_err && !beat_read_q.err &&
          (index >= $signed(IdxSW'(beat_read_q.lo))) && (index < $signed(IdxSW'(beat_read_q.hi)));
      wr_addr[bank] = {beat_ctx, index[EntryIdxW-1:BankW]};
      wr_data[bank] = beat_q.data[lane*QwordW+:QwordW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q   <= '0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
    end else begin
      wr_en_q <= wr_en;
      for (int bank = 0; bank < EntryBanks; bank++) begin
        if (wr_en[bank]) begin
          wr_addr_q[bank] <= wr_addr[bank];
          wr_data_q[bank] <= wr_data[bank];
        end
      end
    end
  end

  assign wr_en_o   = wr_en_q;
  assign wr_addr_o = wr_addr_q;
  assign wr_data_o = wr_data_q;

  // Read finished. The result is registered before it reaches the context
  // table, and the context stays busy, so pinned, until it is there.
  logic done_valid;
  hn_prp_fill_t done;
  logic done_valid_q;
  hn_prp_fill_t done_q;
  logic [SlotW-1:0] done_slot_q;

  always_comb begin
    done_valid = beat_valid_q && beat_last;
    done = '0;
    done.drop = !owner_ok;
    done.ctx = beat_ctx;
    done.fetched = beat_read_q.hi;
    done.lo = beat_read_q.keep_lo ? lo_i[beat_ctx] : beat_read_q.lo;
    if (beat_err || beat_read_q.err) begin
      done.fetched = err_at;
      done.fail = 1'b1;
      done.fail_sc = ScDataXferError;
    end else if (beat_read_q.chain && (chain_ptr[2:0] != 3'b000)) begin
      done.fail = 1'b1;
      done.fail_sc = ScPrpOffsetInvalid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
      done_slot_q <= '0;
    end else begin
      done_valid_q <= done_valid;
      if (done_valid) begin
        done_q <= done;
        done_slot_q <= beat_slot_q;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  always_comb begin
    busy_d = busy_q;
    slot_busy_d = slot_busy_q;
    if (start) begin
      busy_d[pick_idx] = 1'b1;
      slot_busy_d[slot_free] = 1'b1;
    end
    if (done_valid_q) begin
      busy_d[done_q.ctx] = 1'b0;
      slot_busy_d[done_slot_q] = 1'b0;
    end
    if (cancel) begin
      busy_d[ctx_q] = 1'b0;
      slot_busy_d[slot_q] = 1'b0;
    end
  end

  assign chain_write = done_valid && beat_read_q.chain && !done.drop && !done.fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      slot_busy_q <= '0;
      read_q <= '0;
    end else begin
      busy_q <= busy_d;
      slot_busy_q <= slot_busy_d;
      // The open read is written in every cycle of the offer, so the write
      // does not wait for the port's ready. No beat of the slot arrives
      // before the offer is taken, and the last write is the one of that cycle.
      if (ar_valid_o) begin
        read_q[slot_q].ctx <= ctx_q;
        read_q[slot_q].owner <= owner_i[ctx_q];
        read_q[slot_q].base <= (EntryCntW + 2)'(start_index_q) - (EntryCntW + 2)'(start_low_q[4:3]);
        read_q[slot_q].lo <= start_index_q;
        read_q[slot_q].hi <= start_index_q + data_q;
        read_q[slot_q].keep_lo <= keep_lo_q;
        read_q[slot_q].chain <= chain_q;
        read_q[slot_q].chain_lane <= BankW'(start_low_q[4:3] + BankW'(qwords_q) - 1'b1);
        read_q[slot_q].beats <= beats;
        read_q[slot_q].beat <= '0;
        read_q[slot_q].err <= 1'b0;
        read_q[slot_q].err_at <= '0;
      end
      if (beat_valid_q) begin
        read_q[beat_slot_q].beat   <= beat_read_q.beat + 1'b1;
        read_q[beat_slot_q].err_at <= err_at;
        if (beat_err) read_q[beat_slot_q].err <= 1'b1;
      end
    end
  end

  assign busy_o = busy_q;
  assign idle_o = (state_q == FillIdle) && (busy_q == '0) && !beat_valid_q && !done_valid_q;

  // ---------------------------------------------------------------------------
  // LIST POSITIONS
  // ---------------------------------------------------------------------------
  // The position after a read is known at issue unless the read ends in a page
  // pointer, which is written when it arrives. The issue side waits a cycle
  // when both want the write port.
  logic step_write;
  logic pos_we;
  logic [CtxW-1:0] pos_waddr;
  logic [HostAddrW-1:0] pos_wdata;

  assign step_write = (state_q == FillNote) && !chain_q && !chain_write;
  assign pos_we = chain_write || step_write;
  assign pos_waddr = chain_write ? beat_ctx : ctx_q;
  assign pos_wdata = chain_write ? chain_ptr
                   : {pos_addr_q[HostAddrW-1:InPageW], start_low_q + InPageW'({qwords_q, 3'b000})};

  hn_ram_1r1w #(
      .Words(NumCtx),
      .Width(HostAddrW)
  ) u_position_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (pos_we),
      .waddr_i(pos_waddr),
      .wdata_i(pos_wdata),
      .wmask_i(1'b1),
      .re_i   (state_q == FillLoad),
      .raddr_i(ctx_q),
      .rdata_o(position)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      if (pos_we) fresh_q[pos_waddr] <= 1'b0;
      if (alloc_valid_i) fresh_q[alloc_ctx_i] <= 1'b1;
    end
  end

  hn_ram_1r1w #(
      .Words(NumCtx),
      .Width(HostAddrW)
  ) u_base_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_ctx_i),
      .wdata_i(alloc_base_i),
      .wmask_i(1'b1),
      .re_i   (state_q == FillLoad),
      .raddr_i(ctx_q),
      .rdata_o(list_base)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(ar_stable_a, ar_valid_o, ar_ready_i, ar_o)
  `HN_ASSERT_KNOWN(ar_valid_known_a, ar_valid_o)
  `HN_ASSERT(jump_low_a, state_q == FillStart && jump
                        |-> (jump_low == pos_addr_q[InPageW-1:0] + InPageW'({page_left_q - 1'b1, 3'b000})))
  `HN_ASSERT(ar_len_a, ar_valid_o |-> (ar_o.len < AxiLenW'(MaxReadBeats)) && (qwords_q != '0))
  `HN_ASSERT(ar_no_4k_cross_a,
             ar_valid_o |-> ({1'b0, start_low_q[11:0]} + 13'({qwords_q, 3'b000}) <= 13'h1000))
  `HN_ASSERT(r_id_in_range_a,
             r_valid_i |-> (r_i.id >= IdPrpBase) && (r_i.id < IdPrpBase + MAxiIdW'(ReadSlots)))
  `HN_ASSERT(
      r_only_when_open_a,
      beat_valid_q |-> slot_busy_q[beat_slot_q] && busy_q[beat_ctx] && (state_q != FillIssue || slot_q != beat_slot_q))
  `HN_ASSERT(r_not_at_issue_a, r_valid_i && ar_valid_o |-> (slot_q != r_slot))
  `HN_ASSERT(beat_read_current_a, beat_valid_q |-> (beat_read_q == read_q[beat_slot_q]))
  `HN_ASSERT(slot_per_read_a, $countones(slot_busy_q) == $countones(busy_q))
  `HN_ASSERT(r_last_matches_a, beat_valid_q |-> (beat_q.last == beat_last))
  `HN_ASSERT(fill_within_window_a, done_valid |-> (beat_read_q.hi <= EntryCntW'(MaxEntries)))
  `HN_ASSERT(
      err_within_read_a,
      done_valid && done.fail |-> (done.fetched >= beat_read_q.lo) && (done.fetched <= beat_read_q.hi))
  `HN_ASSERT(done_while_busy_a, done_valid_q |-> busy_q[done_q.ctx])
  `HN_ASSERT(pick_not_busy_a, start |-> !busy_q[pick_idx] && !slot_busy_q[slot_free])
  `HN_COVER(chain_followed_c, done_valid && beat_read_q.chain)
  `HN_COVER(read_error_c, done_valid && done.fail && done.fail_sc == ScDataXferError)
  `HN_COVER(read_error_late_c, done_valid && done.fail && (done.fetched != beat_read_q.lo))
  `HN_COVER(slots_full_c, (state_q == FillIdle) && pick_valid && !slot_any)
  `HN_COVER(ahead_open_c, (busy_q & ~parked_i) != '0)
  `HN_COVER(cancel_c, cancel)
  `HN_COVER(held_read_c, hint_end_valid_o)
  `HN_ASSERT(held_no_chain_a, ar_valid_o && start_held_q |-> !chain_q && !jump_q)
  // A hinted list has two entries or more and ends within 64 of the first, so
  // a held read starts where the list starts, is never empty and is never cut.
  `HN_ASSERT(held_read_whole_a, hint_end_valid_o |-> (qread == qwant_q) && (qread != '0))
  `HN_ASSERT(cancel_not_open_a, cancel |-> !(done_valid_q && (done_q.ctx == ctx_q)))

endmodule
