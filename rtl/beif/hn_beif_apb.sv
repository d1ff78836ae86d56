// Firmware APB registers: mailbox, responses, DATA done queue, settings, formats and events.
module hn_beif_apb
  import hn_pkg::*;
  import hn_beif_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input hn_ctrl_t ctrl_i,

    input  logic                fw_apb_psel_i,
    input  logic                fw_apb_penable_i,
    input  logic                fw_apb_pwrite_i,
    input  logic [ApbAddrW-1:0] fw_apb_paddr_i,
    input  logic [ApbDataW-1:0] fw_apb_pwdata_i,
    input  logic [         3:0] fw_apb_pstrb_i,
    output logic [ApbDataW-1:0] fw_apb_prdata_o,
    output logic                fw_apb_pready_o,
    output logic                fw_apb_pslverr_o,
    output logic                fw_irq_o,

    // admin commands for firmware
    input  logic       mbx_valid_i,
    output logic       mbx_ready_o,
    input  hn_be_cmd_t mbx_i,

    // firmware DATA and COMPLETE
    output logic       rsp_valid_o,
    input  logic       rsp_ready_i,
    output hn_fw_rsp_t rsp_o,

    // DATA done queue
    input  logic        done_valid_i,
    output logic        done_ready_o,
    input  hn_be_done_t done_i,

    // events, the last slot is hn_beif's own
    input  logic      [NumEvtSlots-1:0] evt_valid_i,
    output logic      [NumEvtSlots-1:0] evt_ready_o,
    input  hn_event_t [NumEvtSlots-1:0] evt_i,

    output hn_fw_cfg_t                     fw_cfg_o,
    output hn_ns_fmt_t  [NumNsFormats-1:0] ns_fmt_o,
    output logic                           vec_cfg_valid_o,
    output hn_vec_cfg_t                    vec_cfg_o,
    input  logic                           fw_rst_event_i,
    input  hn_fn_t                         fw_rst_fn_i,
    input  logic                           fw_rst_flr_i,
    output logic                           fw_rst_ack_o,
    output logic                           idle_o,

    // partition and per-function settings
    output hn_part_t   [NumFunctions-1:0] part_o,
    output hn_fn_cfg_t [NumFunctions-1:0] fn_cfg_o,
    output logic                          vinit_valid_o,
    input  logic                          vinit_ready_i,
    output hn_vinit_t                     vinit_o,
    input  logic                          vinit_busy_i,
    input  logic       [NumFunctions-1:0] fn_enabled_i,
    input  logic       [NumFunctions-1:0] fn_in_reset_i
);
  `include "hn_assert.svh"

  // ---------------------------------------------------------------------------
  // ACCESS DECODE
  // ---------------------------------------------------------------------------
  logic access;
  logic wr;
  logic rd;
  logic done_access;  // the access completes this cycle
  logic stall;
  logic [ApbAddrW-1:0] addr;
  logic sqe_hit;
  logic [3:0] sqe_idx;

  logic pready_q;
  logic pslverr_q;
  logic [ApbDataW-1:0] prdata_q;

  // The access works until the cycle its registered pready is shown
  assign access = rst_ni && fw_apb_psel_i && fw_apb_penable_i && !pready_q;
  assign wr = access && fw_apb_pwrite_i;
  assign rd = access && !fw_apb_pwrite_i;
  assign addr = {fw_apb_paddr_i[ApbAddrW-1:2], 2'b00};
  assign sqe_hit = (addr >= ApbMbxSqe) && (addr < ApbMbxSqe + 12'h40);
  assign sqe_idx = addr[5:2];
  assign done_access = access && !stall;

  // In the enterprise build the PF's words of ApbFnArb and ApbFnCoalesce are
  // ApbArb and ApbCoalesce
  logic arb_hit;
  logic coal_hit;

  assign arb_hit  = (addr == ApbArb) || (SriovEn && (addr == ApbFnArbBase));
  assign coal_hit = (addr == ApbCoalesce) || (SriovEn && (addr == ApbFnCoalesceBase));

  // Byte strobes: a register keeps the bits of wkeep and takes those of wnew
  logic [31:0] wkeep;
  logic [31:0] wnew;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wkeep[8*b+:8] = {8{!fw_apb_pstrb_i[b]}};
      wnew[8*b+:8]  = fw_apb_pstrb_i[b] ? fw_apb_pwdata_i[8*b+:8] : 8'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // MAILBOX
  // ---------------------------------------------------------------------------
  logic [MbxPtrW-1:0] mbx_wr_q;
  logic [MbxPtrW-1:0] mbx_rd_q;
  logic [MbxCntW-1:0] mbx_count_q;
  logic mbx_fresh_q;  // RAM output shows the current head
  logic mbx_push;
  logic mbx_pop;
  hn_mbx_ent_t mbx_ent;
  hn_mbx_ent_t mbx_head;

  assign mbx_ready_o = rst_ni && (32'(mbx_count_q) < MbxDepth);
  assign mbx_push = mbx_valid_i && mbx_ready_o;
  assign mbx_pop = done_access && wr && (addr == ApbMbxPop) && (mbx_count_q != '0);
  assign mbx_ent = '{sqe: mbx_i.sqe, tag: mbx_i.tag, gen: mbx_i.gen, fn: mbx_i.fn};

  localparam int unsigned MbxEntW = $bits(hn_mbx_ent_t);
  localparam int unsigned MbxKeepW = MbxEntW - (SriovEn ? 0 : FnW);
  logic [MbxKeepW-1:0] mbx_head_kept;

  hn_ram_1r1w #(
      .Words(MbxDepth),
      .Width(MbxKeepW)
  ) u_mbx_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (mbx_push),
      .waddr_i(mbx_wr_q),
      .wdata_i(mbx_ent[MbxEntW-1-:MbxKeepW]),
      .wmask_i(1'b1),
      .re_i   (1'b1),
      .raddr_i(mbx_rd_q),
      .rdata_o(mbx_head_kept)
  );

  assign mbx_head = hn_mbx_ent_t'(MbxEntW'(mbx_head_kept) << (MbxEntW - MbxKeepW));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mbx_wr_q <= '0;
      mbx_rd_q <= '0;
      mbx_count_q <= '0;
      mbx_fresh_q <= 1'b0;
    end else if (ctrl_i.clear) begin
      mbx_wr_q <= '0;
      mbx_rd_q <= '0;
      mbx_count_q <= '0;
      mbx_fresh_q <= 1'b0;
    end else begin
      if (mbx_push) mbx_wr_q <= mbx_wr_q + 1'b1;
      if (mbx_pop) mbx_rd_q <= mbx_rd_q + 1'b1;
      mbx_count_q <= mbx_count_q + MbxCntW'(mbx_push) - MbxCntW'(mbx_pop);
      // The read of this edge returns the old word when the same entry is written.
      mbx_fresh_q <= !mbx_pop && !(mbx_push && (mbx_wr_q == mbx_rd_q));
    end
  end

  // ---------------------------------------------------------------------------
  // DATA DONE QUEUE
  // ---------------------------------------------------------------------------
  logic done_pop;
  logic done_head_valid;
  hn_fw_done_t done_ent;
  hn_fw_done_t done_head;
  logic [DoneCntW-1:0] done_level;
  logic done_push;

  assign done_pop = done_access && wr && (addr == ApbDonePop);
  assign done_push = done_valid_i && done_ready_o;
  assign done_ent = '{
          tag: done_i.tag,
          gen: done_i.gen,
          reqid: done_i.reqid,
          status: done_i.status
      };

  hn_fifo #(
      .Width($bits(hn_fw_done_t)),
      .Depth(DoneDepth)
  ) u_done_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(done_valid_i && rst_ni),
      .push_ready_o(done_ready_o),
      .push_data_i (done_ent),
      .pop_valid_o (done_head_valid),
      .pop_ready_i (done_pop),
      .pop_data_o  (done_head),
      .level_o     (done_level)
  );

  // ---------------------------------------------------------------------------
  // EVENT QUEUE
  // ---------------------------------------------------------------------------
  // Every source can raise an event each cycle. The events of a cycle are
  // registered and enter the queue together in the next one, in slot order, so
  // an event is dropped only when it finds the queue full.
  localparam int unsigned EvtPtrW = $clog2(EvtDepth);  // EvtDepth is a power of two
  localparam int unsigned EvtRankW = $clog2(NumEvtSlots + 1);

  logic [NumEvtSlots-1:0] stage_valid_q;
  logic [EvtRankW-1:0] stage_rank_d[NumEvtSlots];
  logic [EvtRankW-1:0] stage_rank_q[NumEvtSlots];  // staged events before this one
  logic [NumEvtSlots-1:0] stage_more_d;
  logic [NumEvtSlots-1:0] stage_more_q;  // bit k: more than k events staged
  hn_event_t [NumEvtSlots-1:0] stage_q;
  hn_event_t evt_mem_q[EvtDepth];
  logic [EvtPtrW-1:0] evt_wr_q;
  logic [EvtPtrW-1:0] evt_rd_q;
  logic [EvtCntW-1:0] evt_level_q;
  logic [EvtCntW-1:0] evt_level_d;
  logic [NumEvtSlots-1:0] evt_room_q;  // bit k: room for more than k events
  logic [NumEvtSlots-1:0] evt_room_d;
  logic [(1<<EvtRankW)-1:0] evt_room_rank;  // room flags over the whole rank range
  logic [NumEvtSlots-1:0] evt_take;
  logic [NumEvtSlots-1:0] evt_fill;  // bit k: more than k events taken
  logic [EvtRankW-1:0] evt_count;
  logic evt_push;
  logic evt_head_valid;
  hn_event_t evt_head;
  logic evt_pop;
  logic overflow_q;
  logic evt_drop;

  assign evt_ready_o = {NumEvtSlots{rst_ni}};
  assign evt_head_valid = (evt_level_q != '0);
  assign evt_head = evt_mem_q[evt_rd_q];
  assign evt_pop = done_access && wr && (addr == ApbEvtPop) && evt_head_valid;

  // Rank of each event among the events of its cycle, counted as it is staged
  always_comb begin
    for (int s = 0; s < NumEvtSlots; s++) begin
      stage_rank_d[s] = '0;
      for (int t = 0; t < s; t++) stage_rank_d[s] = stage_rank_d[s] + EvtRankW'(evt_valid_i[t]);
    end
    for (int k = 0; k < NumEvtSlots; k++) begin
      stage_more_d[k] = (32'(stage_rank_d[NumEvtSlots-1]) + 32'(evt_valid_i[NumEvtSlots-1]) > k);
    end
  end

  // An event is taken when the queue has room for more than its rank. The ranks
  // and the room flags are registered, so no adder sits ahead of the word writes.
  always_comb begin
    evt_count = '0;
    evt_room_rank = '0;
    evt_room_rank[NumEvtSlots-1:0] = evt_room_q;
    for (int s = 0; s < NumEvtSlots; s++) begin
      evt_take[s] = stage_valid_q[s] && evt_room_rank[stage_rank_q[s]];
    end
    evt_fill = stage_more_q & evt_room_q;
    for (int k = 0; k < NumEvtSlots; k++) evt_count = evt_count + EvtRankW'(evt_fill[k]);
  end

  assign evt_push = stage_more_q[0] && evt_room_q[0];
  assign evt_drop = |(stage_more_q & ~evt_room_q);

  // next level and room flags
  always_comb begin
    evt_level_d = evt_level_q + EvtCntW'(evt_count) - EvtCntW'(evt_pop);
    for (int k = 0; k < NumEvtSlots; k++) begin
      evt_room_d[k] = (32'(evt_level_d) + 32'(k) < EvtDepth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_rank_q <= '{default: '0};
      stage_more_q <= '0;
      evt_wr_q <= '0;
      evt_rd_q <= '0;
      evt_level_q <= '0;
      evt_room_q <= '1;
      overflow_q <= 1'b0;
    end else begin
      stage_valid_q <= evt_valid_i;
      stage_rank_q <= stage_rank_d;
      stage_more_q <= stage_more_d;
      evt_wr_q <= evt_wr_q + EvtPtrW'(evt_count);
      if (evt_pop) evt_rd_q <= evt_rd_q + 1'b1;
      evt_level_q <= evt_level_d;
      evt_room_q  <= evt_room_d;
      if (evt_drop) overflow_q <= 1'b1;
      else if (done_access && wr && (addr == ApbEvtPop) && fw_apb_pwdata_i[31]) begin
        overflow_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q <= evt_i;
    for (int s = 0; s < NumEvtSlots; s++) begin
      if (evt_take[s]) evt_mem_q[evt_wr_q+EvtPtrW'(stage_rank_q[s])] <= stage_q[s];
    end
  end

  // ---------------------------------------------------------------------------
  // FIRMWARE RESPONSE
  // ---------------------------------------------------------------------------
  logic [19:0] rsp_tag_q;
  logic [31:0] rsp_dw0_q;
  logic [31:0] rsp_dw1_q;
  logic [14:0] rsp_status_q;
  logic [XferLenW-1:0] rsp_total_q;
  logic [XferLenW-1:0] rsp_offset_q;
  logic [XferLenW-1:0] rsp_length_q;
  logic [BufAddrW-1:0] rsp_buf_q;
  logic [ReqIdW-1:0] rsp_reqid_q;
  logic rsp_valid_q;
  logic rsp_sent_q;  // taken, the APB write completes next
  hn_fw_rsp_t rsp_q;
  logic kind_write;
  logic kind_ok;

  assign kind_write = wr && (addr == ApbRspKind);
  assign kind_ok = (fw_apb_pwdata_i[1:0] == 2'd0) || (fw_apb_pwdata_i[1:0] == 2'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_sent_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      if (kind_write && kind_ok && !rsp_valid_q && !rsp_sent_q) begin
        rsp_valid_q <= 1'b1;
        rsp_q.is_cpl <= fw_apb_pwdata_i[0];
        rsp_q.tag <= rsp_tag_q[TagW-1:0];
        rsp_q.gen <= rsp_tag_q[19:16];
        rsp_q.reqid <= rsp_reqid_q;
        rsp_q.total <= rsp_total_q;
        rsp_q.offset <= rsp_offset_q;
        rsp_q.length <= rsp_length_q;
        rsp_q.buf_addr <= rsp_buf_q;
        rsp_q.status <= hn_status_t'(rsp_status_q);
        rsp_q.dw0 <= rsp_dw0_q;
        rsp_q.dw1 <= rsp_dw1_q;
      end else if (rsp_valid_q && rsp_ready_i) begin
        rsp_valid_q <= 1'b0;
        rsp_sent_q  <= 1'b1;
      end else if (done_access) begin
        rsp_sent_q <= 1'b0;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // ---------------------------------------------------------------------------
  // SETTINGS AND STATUS
  // ---------------------------------------------------------------------------
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_enable_q;
  logic [NumIrq-1:0] irq_set;
  logic [31:0] arb_q;
  logic [15:0] coal_q;
  logic [15:0] prescale_q;
  logic [5:0] nvm_sets_q;
  logic [16:0] vec_cd_q;
  logic rst_event_q;
  logic vec_valid_q;
  logic nvm_bad;
  logic vec_bad;
  logic [5:0] nvm_wval;
  logic [16:0] vec_wval;
  logic [31:0] rdata;

  // Each register merges the strobed bytes into its own value, so the read mux
  // stays off the write path
  assign nvm_wval = (nvm_sets_q & wkeep[5:0]) | wnew[5:0];
  assign vec_wval = (vec_cd_q & wkeep[16:0]) | wnew[16:0];

  assign irq_set[IrqMbx] = mbx_push;
  assign irq_set[IrqDone] = done_push;
  assign irq_set[IrqEvt] = evt_push;
  assign irq_set[IrqRst] = fw_rst_event_i && !rst_event_q;
  assign nvm_bad = NvmSetEn && (32'(nvm_wval) > MaxNvmSets);
  assign vec_bad = (32'(vec_wval[15:0]) >= NumVectors);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= 4'b1000;
      irq_enable_q <= '0;
      arb_q <= {29'd0, ArbBurstReset};
      coal_q <= '0;
      prescale_q <= PrescaleReset;
      nvm_sets_q <= '0;
      vec_cd_q <= '0;
      rst_event_q <= 1'b1;
      vec_valid_q <= 1'b0;
      rsp_tag_q <= '0;
      rsp_dw0_q <= '0;
      rsp_dw1_q <= '0;
      rsp_status_q <= '0;
      rsp_total_q <= '0;
      rsp_offset_q <= '0;
      rsp_length_q <= '0;
      rsp_buf_q <= '0;
      rsp_reqid_q <= '0;
    end else begin
      rst_event_q <= fw_rst_event_i;
      vec_valid_q <= 1'b0;

      // a set in the same cycle as a clear wins
      if (done_access && wr && (addr == ApbIrqStatus)) begin
        irq_status_q <= (irq_status_q & ~(fw_apb_pwdata_i[NumIrq-1:0] &
                                         {NumIrq{fw_apb_pstrb_i[0]}})) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end

      if (done_access && wr && arb_hit) arb_q <= ((arb_q & wkeep) | wnew) & ArbMask;
      if (done_access && wr && coal_hit) coal_q <= (coal_q & wkeep[15:0]) | wnew[15:0];

      if (done_access && wr) begin
        unique case (addr)
          ApbIrqEnable: irq_enable_q <= (irq_enable_q & wkeep[NumIrq-1:0]) | wnew[NumIrq-1:0];
          ApbRspTag: rsp_tag_q <= (rsp_tag_q & wkeep[19:0]) | wnew[19:0];
          ApbRspDw0: rsp_dw0_q <= (rsp_dw0_q & wkeep) | wnew;
          ApbRspDw1: rsp_dw1_q <= (rsp_dw1_q & wkeep) | wnew;
          ApbRspStatus: begin
            rsp_status_q <= (rsp_status_q & wkeep[14:0]) | wnew[14:0];
          end
          ApbRspTotal: begin
            rsp_total_q <= (rsp_total_q & wkeep[XferLenW-1:0]) | wnew[XferLenW-1:0];
          end
          ApbRspOffset: begin
            rsp_offset_q <= (rsp_offset_q & wkeep[XferLenW-1:0]) | wnew[XferLenW-1:0];
          end
          ApbRspLength: begin
            rsp_length_q <= (rsp_length_q & wkeep[XferLenW-1:0]) | wnew[XferLenW-1:0];
          end
          ApbRspBuf: rsp_buf_q <= (rsp_buf_q & wkeep[BufAddrW-1:0]) | wnew[BufAddrW-1:0];
          ApbRspReqId: rsp_reqid_q <= (rsp_reqid_q & wkeep[ReqIdW-1:0]) | wnew[ReqIdW-1:0];
          ApbTimerPrescale: begin
            prescale_q <= (prescale_q & wkeep[15:0]) | wnew[15:0];
          end
          ApbNvmSets: begin
            if (NvmSetEn && !nvm_bad) begin
              nvm_sets_q <= nvm_wval;
            end
          end
          ApbVecCd: begin
            if (!vec_bad) begin
              vec_cd_q <= vec_wval;
              vec_valid_q <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign fw_cfg_o.arb_burst = arb_q[2:0];
  assign fw_cfg_o.arb_low = arb_q[15:8];
  assign fw_cfg_o.arb_mid = arb_q[23:16];
  assign fw_cfg_o.arb_high = arb_q[31:24];
  assign fw_cfg_o.coal_thr = coal_q[7:0];
  assign fw_cfg_o.coal_time = coal_q[15:8];
  assign fw_cfg_o.timer_prescale = prescale_q;
  assign fw_cfg_o.nvm_sets = nvm_sets_q;
  assign vec_cfg_valid_o = vec_valid_q;
  assign vec_cfg_o.vector = VecW'(vec_cd_q[15:0]);
  assign vec_cfg_o.cd = vec_cd_q[16];
  assign fw_irq_o = rst_ni && (|(irq_status_q & irq_enable_q));
  assign fw_rst_ack_o = done_access && wr && (addr == ApbRstAck) && fw_rst_event_i;

  // ---------------------------------------------------------------------------
  // NAMESPACE FORMATS
  // ---------------------------------------------------------------------------
  logic ns_hit;
  logic ns_bad;
  logic [ApbDataW-1:0] ns_rdata;

  if (PiEn) begin : g_ns_fmt
    hn_beif_nsfmt u_ns_fmt (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .write_i (done_access && wr),
        .addr_i  (addr),
        .wkeep_i (wkeep),
        .wnew_i  (wnew),
        .hit_o   (ns_hit),
        .bad_o   (ns_bad),
        .rdata_o (ns_rdata),
        .ns_fmt_o(ns_fmt_o)
    );
  end else begin : g_no_ns_fmt
    assign ns_hit   = 1'b0;
    assign ns_bad   = 1'b0;
    assign ns_rdata = '0;
    assign ns_fmt_o = '0;
  end

  // ---------------------------------------------------------------------------
  // FUNCTIONS
  // ---------------------------------------------------------------------------
  logic part_hit;
  logic part_wait;
  logic part_bad;
  logic [ApbDataW-1:0] part_rdata;
  logic fn_cfg_hit;
  logic [ApbDataW-1:0] fn_cfg_rdata;
  hn_fn_cfg_t pf_cfg;
  logic rst_whole;  // the waiting reset event is the one after rst_ni

  assign pf_cfg = '{
          arb_burst: fw_cfg_o.arb_burst,
          arb_low: fw_cfg_o.arb_low,
          arb_mid: fw_cfg_o.arb_mid,
          arb_high: fw_cfg_o.arb_high,
          coal_thr: fw_cfg_o.coal_thr,
          coal_time: fw_cfg_o.coal_time
      };

  if (SriovEn) begin : g_fn
    logic rst_whole_q;

    hn_beif_part u_part (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .read_i       (rd),
        .write_i      (wr),
        .done_i       (done_access),
        .addr_i       (addr),
        .wdata_i      (fw_apb_pwdata_i),
        .wkeep_i      (wkeep),
        .wnew_i       (wnew),
        .hit_o        (part_hit),
        .wait_o       (part_wait),
        .bad_o        (part_bad),
        .rdata_o      (part_rdata),
        .fn_enabled_i (fn_enabled_i),
        .fn_in_reset_i(fn_in_reset_i),
        .part_o       (part_o),
        .vinit_valid_o(vinit_valid_o),
        .vinit_ready_i(vinit_ready_i),
        .vinit_o      (vinit_o),
        .vinit_busy_i (vinit_busy_i)
    );

    hn_beif_fncfg u_fn_cfg (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .write_i (done_access && wr),
        .addr_i  (addr),
        .wkeep_i (wkeep),
        .wnew_i  (wnew),
        .hit_o   (fn_cfg_hit),
        .rdata_o (fn_cfg_rdata),
        .pf_cfg_i(pf_cfg),
        .fn_cfg_o(fn_cfg_o)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) rst_whole_q <= 1'b1;
      else if (fw_rst_ack_o) rst_whole_q <= 1'b0;
    end

    assign rst_whole = rst_whole_q;
  end else begin : g_no_fn
    // One function, and every reset event is a whole-block reset
    assign part_hit = 1'b0;
    assign part_wait = 1'b0;
    assign part_bad = 1'b0;
    assign part_rdata = '0;
    assign part_o = part_reset(0);
    assign vinit_valid_o = 1'b0;
    assign vinit_o = '0;
    assign fn_cfg_hit = 1'b0;
    assign fn_cfg_rdata = '0;
    assign fn_cfg_o = pf_cfg;
    assign rst_whole = 1'b1;

    logic unused_fn;
    assign unused_fn = ^{vinit_ready_i, vinit_busy_i, fn_enabled_i, fn_in_reset_i, fw_rst_fn_i,
                         fw_rst_flr_i, mbx_ent.fn};
  end

  // ---------------------------------------------------------------------------
  // READ DATA AND RESPONSE
  // ---------------------------------------------------------------------------
  logic mapped;
  logic err;
  logic mbx_any;

  assign mbx_any = (mbx_count_q != '0);

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    if (sqe_hit) begin
      rdata = mbx_any ? mbx_head.sqe[32*sqe_idx+:32] : '0;
    end else if (ns_hit) begin
      rdata = ns_rdata;
    end else if (part_hit) begin
      rdata = part_rdata;
    end else if (fn_cfg_hit) begin
      rdata = fn_cfg_rdata;
    end else if (arb_hit) begin
      rdata = arb_q;
    end else if (coal_hit) begin
      rdata = 32'(coal_q);
    end else begin
      unique case (addr)
        ApbId: rdata = {ApbIdValue, 3'd0, 5'(NumFunctions - 1), 7'd0, Enterprise};
        ApbIrqStatus: rdata = 32'(irq_status_q);
        ApbIrqEnable: rdata = 32'(irq_enable_q);
        ApbMbxStatus: rdata = 32'(mbx_count_q);
        ApbMbxTag: rdata = mbx_any ? {5'(mbx_head.fn), 7'd0, mbx_head.gen, 16'(mbx_head.tag)} : '0;
        ApbRspTag: rdata = 32'(rsp_tag_q);
        ApbRspDw0: rdata = rsp_dw0_q;
        ApbRspDw1: rdata = rsp_dw1_q;
        ApbRspStatus: rdata = 32'(rsp_status_q);
        ApbRspTotal: rdata = 32'(rsp_total_q);
        ApbRspOffset: rdata = 32'(rsp_offset_q);
        ApbRspLength: rdata = 32'(rsp_length_q);
        ApbRspBuf: rdata = 32'(rsp_buf_q);
        ApbRspReqId: rdata = 32'(rsp_reqid_q);
        ApbDoneStatus: begin
          if (done_head_valid) begin
            rdata = {
              1'b1, 4'd0, 11'(done_head.tag), done_head.gen, 2'd0, done_head.status, done_head.reqid
            };
          end
        end
        ApbTimerPrescale: rdata = 32'(prescale_q);
        ApbNvmSets: rdata = 32'(nvm_sets_q);
        ApbVecCd: rdata = 32'(vec_cd_q);
        ApbEvtStatus: rdata = {overflow_q, 26'd0, 5'(evt_level_q)};
        ApbEvtCode: rdata = evt_head_valid ? {11'd0, 5'(evt_head.fn), 8'd0, evt_head.code} : '0;
        ApbEvtArg: rdata = evt_head_valid ? evt_head.arg : '0;
        ApbRstStatus: begin
          if (fw_rst_event_i) begin
            rdata[0] = 1'b1;
            rdata[1] = rst_whole;
            rdata[2] = !rst_whole && fw_rst_flr_i;
            rdata[20:16] = rst_whole ? 5'd0 : 5'(fw_rst_fn_i);
          end
        end
        ApbMbxPop, ApbRspKind, ApbDonePop, ApbEvtPop, ApbRstAck: rdata = '0;
        default: mapped = 1'b0;
      endcase
    end
  end

  // Writes of a kind other than DATA or COMPLETE and out-of-range settings are refused.
  always_comb begin
    err = !mapped;
    if (wr && (addr == ApbRspKind) && !kind_ok) err = 1'b1;
    if (wr && (addr == ApbNvmSets) && NvmSetEn && nvm_bad) err = 1'b1;
    if (wr && (addr == ApbVecCd) && vec_bad) err = 1'b1;
    if (wr && ns_hit && ns_bad) err = 1'b1;
    if (wr && part_hit && part_bad) err = 1'b1;
  end

  // A response write waits until its request is taken, and a mailbox read until the
  // RAM shows the current head.
  assign stall = (kind_write && kind_ok && !rsp_sent_q) ||
      (rd && (sqe_hit || (addr == ApbMbxTag)) && !mbx_fresh_q) || (part_hit && part_wait);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= done_access;
      pslverr_q <= done_access && err;
      prdata_q  <= (done_access && rd) ? rdata : '0;
    end
  end

  assign fw_apb_pready_o = pready_q;
  assign fw_apb_prdata_o = prdata_q;
  assign fw_apb_pslverr_o = pslverr_q;

  assign idle_o = !rsp_valid_q;

  // Admin commands carry SQID 0 and no format, and the level of the done queue and
  // the NVMe status of a done are not shown
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, mbx_i.sqid, mbx_i.nvmset, mbx_i.fmt, mbx_i.fn, done_level,
                           done_i.nvme_status};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(rsp_stable_a, rsp_valid_o, rsp_ready_i, rsp_o)
  `HN_ASSERT(mbx_level_a, 32'(mbx_count_q) <= MbxDepth)
  `HN_ASSERT(
      apb_stable_a,
      fw_apb_psel_i && fw_apb_penable_i && !fw_apb_pready_o |=> fw_apb_psel_i && fw_apb_penable_i && $stable
      (fw_apb_paddr_i) && $stable(fw_apb_pwrite_i))
  `HN_ASSERT(enable_after_setup_a, fw_apb_penable_i |-> fw_apb_psel_i)
  `HN_ASSERT(pready_in_access_a, fw_apb_pready_o |-> fw_apb_psel_i && fw_apb_penable_i)
  `HN_ASSERT(pready_one_cycle_a, fw_apb_pready_o |=> !fw_apb_pready_o)
  `HN_ASSERT(evt_level_a, 32'(evt_level_q) <= EvtDepth)
  for (genvar k = 0; k < NumEvtSlots; k++) begin : g_evt_room_check
    `HN_ASSERT(evt_room_a, evt_room_q[k] == (32'(evt_level_q) + k < EvtDepth))
  end
  for (genvar s = 0; s < NumEvtSlots; s++) begin : g_evt_rank_check
    `HN_ASSERT(stage_rank_a, 32'(stage_rank_q[s]) == $countones(
               stage_valid_q & NumEvtSlots'((1 << s) - 1)))
  end
  `HN_ASSERT(evt_take_count_a, $countones(evt_take) == 32'(evt_count))
  `HN_ASSERT(evt_drop_a, evt_drop == |(stage_valid_q & ~evt_take))
  `HN_ASSERT(rsp_one_at_a_time_a, rsp_valid_q |-> !rsp_sent_q)
  `HN_ASSERT_KNOWN(irq_known_a, fw_irq_o)
  `HN_COVER(evt_overflow_c, evt_drop)
  `HN_COVER(mbx_full_c, mbx_valid_i && !mbx_ready_o)

endmodule
