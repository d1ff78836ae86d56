// Data mover: descriptors to AXI bursts, DATA request tracking and data-done reporting.
module hn_dma
  import hn_pkg::*;
  import hn_dma_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input hn_ctrl_t ctrl_i,

    // Descriptors and results
    input  logic          desc_valid_i,
    output logic          desc_ready_o,
    input  hn_desc_t      desc_i,
    output logic          done_valid_o,
    input  logic          done_ready_i,
    output hn_data_done_t done_o,

    // Manager port
    output logic   ar_valid_o,
    input  logic   ar_ready_i,
    output hn_ax_t ar_o,
    input  logic   r_valid_i,
    output logic   r_ready_o,
    input  hn_r_t  r_i,
    output logic   aw_valid_o,
    input  logic   aw_ready_i,
    output hn_ax_t aw_o,
    output logic   w_valid_o,
    input  logic   w_ready_i,
    output hn_w_t  w_o,
    input  logic   b_valid_i,
    output logic   b_ready_o,
    input  hn_b_t  b_i,

    // Data buffer
    output logic        fill_valid_o,
    input  logic        fill_ready_i,
    output hn_buf_req_t fill_o,
    output logic        drain_valid_o,
    input  logic        drain_ready_i,
    output hn_buf_req_t drain_o,
    input  logic        drain_rsp_valid_i,
    input  hn_buf_rsp_t drain_rsp_i,

    // Landing progress of requests with a PI pass
    output logic               land_valid_o,
    output logic [PiSlotW-1:0] land_slot_o,
    output logic [ BufLineW:0] land_line_o,

    output logic idle_o
);
  `include "hn_assert.svh"

  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [GenW-1:0]   gen;
    logic [ReqIdW-1:0] reqid;
    logic              fw;
    logic              desc_err;
    hn_status_t        err_status;
    hn_pi_mark_t       mark;
  } record_t;

  localparam int unsigned PtrW = SlotW + 1;
  localparam int unsigned PageLoW = 6;  // page bits below the registered increment
  localparam int unsigned PageHiW = PageNumW - PageLoW;

  logic abort;
  assign abort = ctrl_i.data_abort;

  // ---------------------------------------------------------------------------
  // REQUEST RING
  // ---------------------------------------------------------------------------
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic ring_full;
  logic ring_empty;
  logic [ReqSlots-1:0] slot_valid_q;
  logic [ReqSlots-1:0] slot_issued_q;  // every burst issued or skipped
  logic [ReqSlots-1:0] slot_aborted_q;
  logic [ReqSlots-1:0] slot_axi_err_q;
  logic [ReqSlots-1:0][CountW-1:0] slot_count_q;  // bursts in flight and lines staged

  assign ring_full  = (head_q[SlotW-1:0] == tail_q[SlotW-1:0]) && (head_q[SlotW] != tail_q[SlotW]);
  assign ring_empty = (head_q == tail_q);

  // ---------------------------------------------------------------------------
  // DESCRIPTOR INTAKE
  // ---------------------------------------------------------------------------
  logic desc_go;
  logic open_q;  // a request has descriptors still to come
  logic [SlotW-1:0] open_slot_q;
  logic open_err_q;
  hn_status_t open_status_q;
  logic [SlotW-1:0] desc_slot;
  logic desc_noop;

  logic cur_valid_q;
  logic [SlotW-1:0] cur_slot_q;
  logic [PageHiW-1:0] cur_page_hi_q;
  logic [PageLoW-1:0] cur_page_lo_q;
  logic [PageHiW-1:0] page_hi_inc_q;  // cur_page_hi_q plus one, a cycle after it moves
  logic page_hi_new_q;  // cur_page_hi_q moved last cycle
  logic page_hi_step_q;  // the last split carried into cur_page_hi_q
  logic [PageOffW-1:0] cur_off_q;
  logic [PageLenW-1:0] cur_rem_q;
  logic [BurstLenW-1:0] cur_room_q;  // bytes to the next burst boundary
  logic cur_fits_q;  // the rest fits before that boundary
  logic cur_cross_q;  // the next split ends on a 4 KiB boundary
  logic [BufDwW-1:0] cur_buf_dw_q;
  logic cur_noop_q;
  logic cur_last_q;
  logic cur_to_host_q;
  hn_pi_mark_t cur_mark_q;

  logic rec_we;
  record_t rec_wdata;
  record_t rec_rdata;

  assign desc_ready_o = rst_ni && !cur_valid_q && (open_q || !ring_full);
  assign desc_go = desc_valid_i && desc_ready_o;
  assign desc_slot = open_q ? open_slot_q : tail_q[SlotW-1:0];
  assign desc_noop = desc_i.err || desc_i.bit_bucket || (desc_i.length == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_slot_q <= '0;
      open_err_q <= 1'b0;
      open_status_q <= '0;
    end else if (desc_go) begin
      open_q <= !desc_i.last;
      open_slot_q <= desc_slot;
      open_err_q <= !desc_i.last && (open_q && open_err_q || desc_i.err);
      if (desc_i.err && !(open_q && open_err_q)) open_status_q <= desc_i.err_status;
    end
  end

  // The record is complete at the last descriptor, before any retire can read it.
  assign rec_we = desc_go && desc_i.last;
  always_comb begin
    rec_wdata.tag = desc_i.tag;
    rec_wdata.gen = desc_i.gen;
    rec_wdata.reqid = desc_i.reqid;
    rec_wdata.fw = desc_i.fw;
    rec_wdata.desc_err = (open_q && open_err_q) || desc_i.err;
    rec_wdata.err_status = (open_q && open_err_q) ? open_status_q : desc_i.err_status;
    rec_wdata.mark = PiEn ? desc_i.mark : '0;
  end

  // ---------------------------------------------------------------------------
  // BURST SPLIT
  // ---------------------------------------------------------------------------
  logic burst_valid_q;
  hn_dma_burst_t burst_q;
  logic burst_go;
  logic burst_to_engine;
  logic split_go;
  logic [BurstLenW-1:0] split_bytes;
  logic split_final;
  logic [PageOffW:0] next_off;
  logic [BurstLenW-1:0] load_room;
  logic load_fits;
  logic [BurstLenW:0] room_after;  // to the boundary after the next one
  logic page_hi_wait;
  hn_dma_burst_t split_burst;

  logic rd_burst_ready;
  logic wr_burst_ready;

  // Whether the rest fits and whether the split ends a 4 KiB page are known a
  // split ahead, from the descriptor or from the split before.
  assign load_room = BurstLenW'(MaxBurstBytes) - {1'b0, desc_i.host_addr[8:0]};
  assign load_fits = ({{(PageLenW - BurstLenW) {1'b0}}, load_room} >= desc_i.length);
  assign room_after = (BurstLenW + 1)'(MaxBurstBytes) + (BurstLenW + 1)'(cur_room_q);
  assign split_final = cur_noop_q || abort || cur_fits_q;
  assign split_bytes = split_final ? cur_rem_q[BurstLenW-1:0] : cur_room_q;
  assign next_off = {1'b0, cur_off_q} + {{(PageOffW + 1 - BurstLenW) {1'b0}}, split_bytes};
  // The upper page bits step from a registered increment, in the cycle after
  // the split that carried into them, and the splits wait for that step. A
  // split that could carry waits one cycle after they were loaded, for the
  // increment.
  assign page_hi_wait = page_hi_step_q || (page_hi_new_q && (&cur_page_lo_q));
  assign split_go = cur_valid_q && (!burst_valid_q || burst_go) && !page_hi_wait;

  always_comb begin
    split_burst.slot = cur_slot_q;
    split_burst.host_addr = {cur_page_hi_q, cur_page_lo_q, cur_off_q};
    split_burst.bytes = split_bytes;
    split_burst.buf_dw = cur_buf_dw_q;
    split_burst.noop = cur_noop_q || abort;
    split_burst.req_last = cur_last_q && split_final;
    split_burst.to_host = cur_to_host_q;
    split_burst.mark = cur_mark_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_slot_q <= '0;
      cur_page_hi_q <= '0;
      cur_page_lo_q <= '0;
      page_hi_new_q <= 1'b0;
      page_hi_step_q <= 1'b0;
      cur_off_q <= '0;
      cur_rem_q <= '0;
      cur_room_q <= '0;
      cur_fits_q <= 1'b0;
      cur_cross_q <= 1'b0;
      cur_buf_dw_q <= '0;
      cur_noop_q <= 1'b0;
      cur_last_q <= 1'b0;
      cur_to_host_q <= 1'b0;
      cur_mark_q <= '0;
    end else if (desc_go) begin
      cur_valid_q <= 1'b1;
      cur_slot_q <= desc_slot;
      cur_page_hi_q <= desc_i.host_addr[HostAddrW-1:PageOffW+PageLoW];
      cur_page_lo_q <= desc_i.host_addr[PageOffW+:PageLoW];
      page_hi_new_q <= 1'b1;
      page_hi_step_q <= 1'b0;
      cur_off_q <= desc_i.host_addr[PageOffW-1:0];
      cur_rem_q <= desc_i.length;
      cur_room_q <= load_room;
      cur_fits_q <= load_fits;
      cur_cross_q <= (desc_i.host_addr[11:9] == 3'b111) &&
          (!load_fits || (desc_i.length == PageLenW'(load_room)));
      cur_buf_dw_q <= desc_i.buf_addr[BufAddrW-1:2];
      cur_noop_q <= desc_noop;
      cur_last_q <= desc_i.last;
      cur_to_host_q <= desc_i.to_host;
      cur_mark_q <= PiEn ? desc_i.mark : '0;
    end else if (split_go) begin
      cur_valid_q <= !split_final;
      cur_off_q <= next_off[PageOffW-1:0];
      cur_rem_q <= cur_rem_q - {{(PageLenW - BurstLenW) {1'b0}}, split_bytes};
      cur_room_q <= BurstLenW'(MaxBurstBytes);
      cur_fits_q <= (cur_rem_q <= PageLenW'(room_after));
      cur_cross_q <= (cur_off_q[11:9] == 3'b110) && (cur_rem_q >= PageLenW'(room_after));
      cur_buf_dw_q <= cur_buf_dw_q + BufDwW'(split_bytes[BurstLenW-1:2]);
      page_hi_new_q <= 1'b0;
      if (cur_cross_q) begin
        cur_page_lo_q  <= cur_page_lo_q + 1'b1;
        page_hi_step_q <= &cur_page_lo_q;
      end
    end else if (page_hi_step_q) begin
      cur_page_hi_q  <= page_hi_inc_q;
      page_hi_new_q  <= 1'b1;
      page_hi_step_q <= 1'b0;
    end else begin
      page_hi_new_q <= 1'b0;
    end
  end

  // Halves with a carry select
  localparam int unsigned PageHalfW = PageHiW / 2;

  logic [PageHalfW-1:0] page_low_inc;
  logic [PageHiW-PageHalfW-1:0] page_up_inc;

  assign page_low_inc = cur_page_hi_q[PageHalfW-1:0] + 1'b1;
  assign page_up_inc  = cur_page_hi_q[PageHiW-1:PageHalfW] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_hi_inc_q <= '0;
    end else begin
      page_hi_inc_q <= {
        (&cur_page_hi_q[PageHalfW-1:0]) ? page_up_inc : cur_page_hi_q[PageHiW-1:PageHalfW],
        page_low_inc
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      burst_q <= '0;
    end else if (split_go) begin
      burst_valid_q <= 1'b1;
      burst_q <= split_burst;
    end else if (burst_go) begin
      burst_valid_q <= 1'b0;
    end
  end

  // During an abort a waiting burst is dropped instead of issued.
  assign burst_to_engine = burst_valid_q && !burst_q.noop && !abort;
  assign burst_go = burst_valid_q && (burst_q.noop || abort ||
                                      (burst_q.to_host ? wr_burst_ready : rd_burst_ready));

  // ---------------------------------------------------------------------------
  // ENGINES
  // ---------------------------------------------------------------------------
  logic staged_valid;
  logic staged_two;
  logic [SlotW-1:0] staged_slot;
  logic rd_end_valid;
  logic [SlotW-1:0] rd_end_slot;
  logic rd_end_err;
  logic filled_valid;
  logic [SlotW-1:0] filled_slot;
  logic wr_end_valid;
  logic [SlotW-1:0] wr_end_slot;
  logic wr_end_err;
  logic drain_hint_valid;
  logic [BufBankW-1:0] drain_hint_bank;
  logic rd_idle;
  logic wr_idle;

  hn_dma_rd u_rd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .burst_valid_i     (burst_to_engine && !burst_q.to_host),
      .burst_ready_o     (rd_burst_ready),
      .burst_i           (burst_q),
      .slot_aborted_i    (slot_aborted_q),
      .ar_valid_o        (ar_valid_o),
      .ar_ready_i        (ar_ready_i),
      .ar_o              (ar_o),
      .r_valid_i         (r_valid_i),
      .r_ready_o         (r_ready_o),
      .r_i               (r_i),
      .fill_valid_o      (fill_valid_o),
      .fill_ready_i      (fill_ready_i),
      .fill_o            (fill_o),
      .drain_hint_valid_i(drain_hint_valid),
      .drain_hint_bank_i (drain_hint_bank),
      .staged_valid_o    (staged_valid),
      .staged_two_o      (staged_two),
      .staged_slot_o     (staged_slot),
      .end_valid_o       (rd_end_valid),
      .end_slot_o        (rd_end_slot),
      .end_err_o         (rd_end_err),
      .filled_valid_o    (filled_valid),
      .filled_slot_o     (filled_slot),
      .land_valid_o      (land_valid_o),
      .land_slot_o       (land_slot_o),
      .land_line_o       (land_line_o),
      .idle_o            (rd_idle)
  );

  hn_dma_wr u_wr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .burst_valid_i     (burst_to_engine && burst_q.to_host),
      .burst_ready_o     (wr_burst_ready),
      .burst_i           (burst_q),
      .aw_valid_o        (aw_valid_o),
      .aw_ready_i        (aw_ready_i),
      .aw_o              (aw_o),
      .w_valid_o         (w_valid_o),
      .w_ready_i         (w_ready_i),
      .w_o               (w_o),
      .b_valid_i         (b_valid_i),
      .b_ready_o         (b_ready_o),
      .b_i               (b_i),
      .drain_valid_o     (drain_valid_o),
      .drain_ready_i     (drain_ready_i),
      .drain_o           (drain_o),
      .drain_rsp_valid_i (drain_rsp_valid_i),
      .drain_rsp_i       (drain_rsp_i),
      .drain_hint_valid_o(drain_hint_valid),
      .drain_hint_bank_o (drain_hint_bank),
      .end_valid_o       (wr_end_valid),
      .end_slot_o        (wr_end_slot),
      .end_err_o         (wr_end_err),
      .idle_o            (wr_idle)
  );

  // ---------------------------------------------------------------------------
  // SLOT STATE
  // ---------------------------------------------------------------------------
  // Engine events reach the counts a cycle late to keep the RAM-to-count path short.
  // The count cannot read zero early, because a line is staged no later than its
  // burst ends and both are delayed alike, and issue is never delayed. A read burst
  // ends when its ID returns, after its lines are written, so a request's end comes
  // after the landing progress of its last burst.
  logic staged_valid_q;
  logic staged_two_q;
  logic [SlotW-1:0] staged_slot_q;
  logic rd_end_valid_q;
  logic [SlotW-1:0] rd_end_slot_q;
  logic rd_end_err_q;
  logic filled_valid_q;
  logic [SlotW-1:0] filled_slot_q;
  logic wr_end_valid_q;
  logic [SlotW-1:0] wr_end_slot_q;
  logic wr_end_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_valid_q <= 1'b0;
      staged_two_q   <= 1'b0;
      staged_slot_q  <= '0;
      rd_end_valid_q <= 1'b0;
      rd_end_slot_q  <= '0;
      rd_end_err_q   <= 1'b0;
      filled_valid_q <= 1'b0;
      filled_slot_q  <= '0;
      wr_end_valid_q <= 1'b0;
      wr_end_slot_q  <= '0;
      wr_end_err_q   <= 1'b0;
    end else begin
      staged_valid_q <= staged_valid;
      staged_two_q   <= staged_two;
      staged_slot_q  <= staged_slot;
      rd_end_valid_q <= rd_end_valid;
      rd_end_slot_q  <= rd_end_slot;
      rd_end_err_q   <= rd_end_err;
      filled_valid_q <= filled_valid;
      filled_slot_q  <= filled_slot;
      wr_end_valid_q <= wr_end_valid;
      wr_end_slot_q  <= wr_end_slot;
      wr_end_err_q   <= wr_end_err;
    end
  end

  logic retire;
  logic [SlotW-1:0] head_slot;
  logic issue_go;

  function automatic logic [CountW-1:0] plus_one(input logic [CountW-1:0] value);
    logic [CountW-1:0] result;
    logic carry;
    carry = 1'b1;
    for (int i = 0; i < int'(CountW); i++) begin
      result[i] = value[i] ^ carry;
      carry = carry & value[i];
    end
    return result;
  endfunction

  assign head_slot = head_q[SlotW-1:0];
  assign issue_go  = burst_go && burst_to_engine;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      slot_valid_q <= '0;
      slot_issued_q <= '0;
      slot_aborted_q <= '0;
      slot_axi_err_q <= '0;
      slot_count_q <= '0;
    end else begin
      if (desc_go && !open_q) tail_q <= tail_q + 1'b1;
      if (retire) head_q <= head_q + 1'b1;

      for (int slot = 0; slot < ReqSlots; slot++) begin
        logic [CountW-1:0] count;
        // The issue comes late from the port arbiter, so it only selects the
        // count or its increment after the delayed engine events are summed.
        // The increment is written out bit by bit, so that it stays apart from
        // the event sum and the issue does not enter its carry chain.
        count = slot_count_q[slot];
        if (staged_valid_q && (staged_slot_q == SlotW'(slot)))
          count = count + (staged_two_q ? CountW'(2) : CountW'(1));
        if (rd_end_valid_q && (rd_end_slot_q == SlotW'(slot))) count = count - 1'b1;
        if (filled_valid_q && (filled_slot_q == SlotW'(slot))) count = count - 1'b1;
        if (wr_end_valid_q && (wr_end_slot_q == SlotW'(slot))) count = count - 1'b1;
        if (issue_go && (burst_q.slot == SlotW'(slot))) count = plus_one(count);
        slot_count_q[slot] <= count;

        if (rd_end_valid_q && rd_end_err_q && (rd_end_slot_q == SlotW'(slot)))
          slot_axi_err_q[slot] <= 1'b1;
        if (wr_end_valid_q && wr_end_err_q && (wr_end_slot_q == SlotW'(slot)))
          slot_axi_err_q[slot] <= 1'b1;
        if (burst_go && burst_q.req_last && (burst_q.slot == SlotW'(slot)))
          slot_issued_q[slot] <= 1'b1;
        if (abort && slot_valid_q[slot] && !slot_issued_q[slot]) slot_aborted_q[slot] <= 1'b1;

        if (desc_go && !open_q && (tail_q[SlotW-1:0] == SlotW'(slot))) begin
          slot_valid_q[slot]   <= 1'b1;
          slot_issued_q[slot]  <= 1'b0;
          slot_aborted_q[slot] <= abort;
          slot_axi_err_q[slot] <= 1'b0;
        end else if (retire && (head_slot == SlotW'(slot))) begin
          slot_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RETIRE AND DONE
  // ---------------------------------------------------------------------------
  logic done_valid_q;
  logic done_aborted_q;
  logic done_axi_err_q;

  assign retire = slot_valid_q[head_slot] && slot_issued_q[head_slot] &&
      (slot_count_q[head_slot] == '0) && (!done_valid_q || done_ready_i);

  hn_ram_1r1w #(
      .Words(ReqSlots),
      .Width($bits(record_t))
  ) u_record (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (rec_we),
      .waddr_i(desc_slot),
      .wdata_i(rec_wdata),
      .wmask_i(1'b1),
      .re_i   (retire),
      .raddr_i(head_slot),
      .rdata_o(rec_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q   <= 1'b0;
      done_aborted_q <= 1'b0;
      done_axi_err_q <= 1'b0;
    end else if (retire) begin
      done_valid_q   <= 1'b1;
      done_aborted_q <= slot_aborted_q[head_slot] || abort;
      done_axi_err_q <= slot_axi_err_q[head_slot];
    end else if (done_ready_i) begin
      done_valid_q <= 1'b0;
    end
  end

  // The record RAM holds its read data until the next retire, which waits for the handshake.
  always_comb begin
    done_o.tag = rec_rdata.tag;
    done_o.gen = rec_rdata.gen;
    done_o.reqid = rec_rdata.reqid;
    done_o.fw = rec_rdata.fw;
    done_o.done = DoneOk;
    done_o.status = '0;
    done_o.mark = rec_rdata.mark;
    if (done_aborted_q) begin
      done_o.done = DoneAborted;
    end else if (rec_rdata.desc_err) begin
      done_o.done   = DoneXferErr;
      done_o.status = rec_rdata.err_status;
    end else if (done_axi_err_q) begin
      done_o.done   = DoneXferErr;
      done_o.status = hn_status(SctGeneric, ScDataXferError);
    end
  end

  assign done_valid_o = done_valid_q;
  assign idle_o = ring_empty && !cur_valid_q && !burst_valid_q && !done_valid_q && rd_idle &&
      wr_idle && !staged_valid_q && !rd_end_valid_q && !filled_valid_q && !wr_end_valid_q;

  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.ready, ctrl_i.fetch_en, ctrl_i.post_en, ctrl_i.clear, ctrl_i.mps,
                         ctrl_i.iosqes, ctrl_i.iocqes, ctrl_i.ams};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(desc_stable_a, desc_valid_i, desc_ready_o, desc_i)
  `HN_ASSERT_STABLE(done_stable_a, done_valid_o, done_ready_i, done_o)
  `HN_ASSERT(
      desc_len_a,
      desc_valid_i && !desc_i.err |-> (desc_i.length <= PageLenW'(65536)) && (desc_i.length[1:0] == '0))
  `HN_ASSERT(
      desc_aligned_a,
      desc_valid_i && !desc_i.err |-> (desc_i.host_addr[1:0] == '0) && (desc_i.buf_addr[1:0] == '0))
  `HN_ASSERT(
      burst_in_page_a,
      burst_valid_q && !burst_q.noop |-> ({1'b0, burst_q.host_addr[8:0]} + burst_q.bytes <= BurstLenW'(MaxBurstBytes)))
  `HN_ASSERT(split_room_a,
             cur_valid_q |-> (cur_room_q == BurstLenW'(MaxBurstBytes) - {1'b0, cur_off_q[8:0]}))
  `HN_ASSERT(
      split_fits_a,
      cur_valid_q |-> (cur_fits_q == ({{(PageLenW - BurstLenW) {1'b0}}, cur_room_q} >= cur_rem_q)))
  `HN_ASSERT(split_cross_a, split_go && !split_final |-> (cur_cross_q == next_off[PageOffW]))
  `HN_ASSERT(
      split_cross_final_a,
      split_go && cur_fits_q && !cur_noop_q && !abort |-> (cur_cross_q == next_off[PageOffW]))
  `HN_ASSERT(page_hi_inc_ready_a,
             page_hi_step_q && !desc_go |-> (page_hi_inc_q == cur_page_hi_q + 1'b1))
  `HN_ASSERT(burst_not_empty_a, burst_valid_q && !burst_q.noop |-> (burst_q.bytes != '0))
  `HN_ASSERT(ring_not_overrun_a, desc_go && !open_q |-> !slot_valid_q[tail_q[SlotW-1:0]])
  `HN_ASSERT(retire_in_order_a, retire |-> slot_valid_q[head_slot])
  `HN_ASSERT(idle_means_empty_a, idle_o |-> (slot_valid_q == '0))
  `HN_ASSERT(abort_no_issue_a, abort |-> !issue_go)
  for (genvar slot = 0; slot < ReqSlots; slot++) begin : g_slot_check
    `HN_ASSERT(count_no_wrap_a, slot_count_q[slot] != '1)
    `HN_ASSERT(count_only_valid_a, !slot_valid_q[slot] |-> (slot_count_q[slot] == '0))
  end
  `HN_COVER(abort_with_traffic_c, abort && !ring_empty)
  `HN_COVER(ring_full_c, ring_full)

endmodule
