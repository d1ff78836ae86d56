// Protection information engine, which checks and inserts PI in the data buffer.
module hn_pi
  import hn_pkg::*;
  import hn_pi_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  hn_ctrl_t                    ctrl_i,
    // DATA requests from the tracker
    input  logic                        xfer_valid_i,
    output logic                        xfer_ready_o,
    input  hn_xfer_t                    xfer_i,
    // to the PRP and SGL engine
    output logic                        xfer_valid_o,
    input  logic                        xfer_ready_i,
    output hn_xfer_t                    xfer_o,
    // request ends from the data mover
    input  logic                        ddone_valid_i,
    output logic                        ddone_ready_o,
    input  hn_data_done_t               ddone_i,
    // landing progress of to-buffer requests from the data mover
    input  logic                        land_valid_i,
    input  logic          [PiSlotW-1:0] land_slot_i,
    input  logic          [ BufLineW:0] land_line_i,
    // request ends to the tracker
    output logic                        ddone_valid_o,
    input  logic                        ddone_ready_i,
    output hn_data_done_t               ddone_o,
    // to-buffer lane buffer port: reads and PI writes
    output logic                        tb_buf_valid_o,
    input  logic                        tb_buf_ready_i,
    output hn_buf_req_t                 tb_buf_o,
    input  logic                        tb_buf_rsp_valid_i,
    input  hn_buf_rsp_t                 tb_buf_rsp_i,
    // from-buffer lane buffer port: reads only
    output logic                        fb_buf_valid_o,
    input  logic                        fb_buf_ready_i,
    output hn_buf_req_t                 fb_buf_o,
    input  logic                        fb_buf_rsp_valid_i,
    input  hn_buf_rsp_t                 fb_buf_rsp_i,
    output logic                        idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned FbDepth = 4;  // reads held for their check
  localparam int unsigned FbOrderW = 2;
  localparam int unsigned NumDoneSrc = 4;
  localparam int unsigned DoneSrcW = $clog2(NumDoneSrc);
  localparam int unsigned DoneDma = 0;  // data mover ends of requests without a to-buffer pass
  localparam int unsigned DoneTb = 1;  // to-buffer results
  localparam int unsigned DoneFb = 2;  // failed or stopped reads
  localparam int unsigned DoneIn = 3;  // reads arriving during a controller reset

  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [GenW-1:0]   gen;
    logic [ReqIdW-1:0] reqid;
    logic              fw;
    hn_pi_lreq_t       lreq;
  } slot_t;

  typedef struct packed {
    logic [FbOrderW-1:0] order;
    hn_xfer_t            xfer;
  } held_t;

  typedef struct packed {
    hn_done_e   done;
    hn_status_t status;
  } outcome_t;

  function automatic hn_data_done_t lane_done(
      input logic [TagW-1:0] tag, input logic [GenW-1:0] gen, input logic [ReqIdW-1:0] reqid,
      input logic fw, input hn_pi_code_e code);
    hn_data_done_t done;
    done = '0;
    done.tag = tag;
    done.gen = gen;
    done.reqid = reqid;
    done.fw = fw;
    unique case (code)
      PiPass:  done.done = DoneOk;
      PiGuardErr: begin
        done.done   = DoneXferErr;
        done.status = hn_status(SctMediaError, ScGuardCheck);
      end
      PiAppErr: begin
        done.done   = DoneXferErr;
        done.status = hn_status(SctMediaError, ScAppTagCheck);
      end
      PiRefErr: begin
        done.done   = DoneXferErr;
        done.status = hn_status(SctMediaError, ScRefTagCheck);
      end
      default: done.done = DoneAborted;
    endcase
    return done;
  endfunction

  // Only the data phase of a controller reset matters here. The clear pulse comes
  // after every unit is idle, so it finds nothing to reset.
  /* verilator lint_off UNUSEDSIGNAL */
  hn_ctrl_t ctrl_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic abort;

  assign ctrl_unused = ctrl_i;
  assign abort = ctrl_i.data_abort;

  // ---------------------------------------------------------------------------
  // INPUT
  // ---------------------------------------------------------------------------
  // Nothing is taken before the first cycle after reset.
  logic live_q;
  logic in_push_ready;
  logic in_valid;
  logic in_pop;
  hn_xfer_t in_xfer;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] in_level;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign xfer_ready_o = in_push_ready && live_q;

  hn_fifo #(
      .Width($bits(hn_xfer_t)),
      .Depth(2)
  ) u_in_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(xfer_valid_i && live_q),
      .push_ready_o(in_push_ready),
      .push_data_i (xfer_i),
      .pop_valid_o (in_valid),
      .pop_ready_i (in_pop),
      .pop_data_o  (in_xfer),
      .level_o     (in_level)
  );

  logic in_pass;
  logic in_tb;
  logic in_fb;
  hn_pi_lreq_t in_lreq;

  assign in_pass = (in_xfer.pi.fmt.pi_type != 2'd0)
                 && ((in_xfer.pi.prchk != 3'd0) || (in_xfer.pi.pract && !in_xfer.to_host));
  assign in_tb = in_pass && !in_xfer.to_host;
  assign in_fb = in_pass && in_xfer.to_host;

  // Block count and first block by shifts, D being a power of two
  always_comb begin
    in_lreq.ext = in_xfer.pi.fmt.ext;
    in_lreq.pi_first = in_xfer.pi.fmt.pi_first;
    in_lreq.pi_type = in_xfer.pi.fmt.pi_type;
    in_lreq.md_units = in_xfer.pi.fmt.md_units;
    in_lreq.lbads = in_xfer.pi.fmt.lbads;
    in_lreq.insert = in_xfer.pi.pract && !in_xfer.to_host;
    in_lreq.prchk = in_xfer.pi.prchk;
    in_lreq.ilbrt = in_xfer.pi.ilbrt;
    in_lreq.lbat = in_xfer.pi.lbat;
    in_lreq.lbatm = in_xfer.pi.lbatm;
    in_lreq.buf_addr = in_xfer.req.buf_addr;
    unique case (in_xfer.pi.fmt.lbads)
      2'd0: begin
        in_lreq.blocks = in_xfer.req.length[9+:RecW];
        in_lreq.first_block = BlkW'(in_xfer.req.offset[XferLenW-1:9]);
      end
      2'd1: begin
        in_lreq.blocks = in_xfer.req.length[10+:RecW];
        in_lreq.first_block = BlkW'(in_xfer.req.offset[XferLenW-1:10]);
      end
      2'd2: begin
        in_lreq.blocks = in_xfer.req.length[11+:RecW];
        in_lreq.first_block = BlkW'(in_xfer.req.offset[XferLenW-1:11]);
      end
      default: begin
        in_lreq.blocks = in_xfer.req.length[12+:RecW];
        in_lreq.first_block = BlkW'(in_xfer.req.offset[XferLenW-1:12]);
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------
  logic [PiSlots-1:0] busy_q;
  logic [PiSlotW-1:0] slot_last_q;
  logic slot_free;
  logic [PiSlotW-1:0] slot_pick;
  logic alloc;
  logic pass_release;  // a pass ended with its data mover end in, which frees its slot
  logic [PiSlotW-1:0] pass_release_idx;

  hn_rr_pick #(
      .N(PiSlots)
  ) u_slot_pick (
      .req_i  (~busy_q),
      .last_i (slot_last_q),
      .valid_o(slot_free),
      .idx_o  (slot_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      slot_last_q <= PiSlotW'(PiSlots - 1);
    end else begin
      if (alloc) begin
        busy_q[slot_pick] <= 1'b1;
        slot_last_q <= slot_pick;
      end
      if (pass_release) busy_q[pass_release_idx] <= 1'b0;
    end
  end

  // Written at the slot's issue, read when the lane takes the pass
  logic table_re;
  logic [PiSlotW-1:0] table_raddr;
  slot_t table_wdata;
  slot_t table_rdata;

  always_comb begin
    table_wdata.tag = in_xfer.req.tag;
    table_wdata.gen = in_xfer.req.gen;
    table_wdata.reqid = in_xfer.req.reqid;
    table_wdata.fw = in_xfer.req.fw;
    table_wdata.lreq = in_lreq;
  end

  hn_ram_1r1w #(
      .Words(PiSlots),
      .Width($bits(slot_t))
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (alloc),
      .waddr_i(slot_pick),
      .wdata_i(table_wdata),
      .wmask_i(1'b1),
      .re_i   (table_re),
      .raddr_i(table_raddr),
      .rdata_o(table_rdata)
  );

  // ---------------------------------------------------------------------------
  // TO PRP AND SGL ENGINE
  // ---------------------------------------------------------------------------
  // The input side and passed reads take turns.
  logic xo_valid_q;
  hn_xfer_t xo_q;
  logic xo_turn_q;  // passed reads go first
  logic xo_load;
  logic cand_in;
  logic cand_pass;
  logic take_in;
  logic take_pass;
  logic fb_res_valid;
  hn_pi_code_e fb_res_code;
  held_t held_head;

  assign xo_load = !xo_valid_q || xfer_ready_i;
  assign cand_in = live_q && in_valid && (!in_pass || (in_tb && slot_free));
  assign cand_pass = fb_res_valid && (fb_res_code == PiPass);
  assign take_pass = xo_load && cand_pass && (!cand_in || xo_turn_q);
  assign take_in = xo_load && cand_in && !take_pass;
  assign alloc = take_in && in_tb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xo_valid_q <= 1'b0;
      xo_q <= '0;
      xo_turn_q <= 1'b0;
    end else if (xo_load) begin
      xo_valid_q <= take_in || take_pass;
      if (take_pass) begin
        xo_q <= held_head.xfer;
        xo_q.mark <= '0;
        xo_turn_q <= 1'b0;
      end else if (take_in) begin
        xo_q <= in_xfer;
        xo_q.mark.valid <= in_tb;
        xo_q.mark.slot <= in_tb ? slot_pick : '0;
        xo_turn_q <= 1'b1;
      end
    end
  end

  assign xfer_valid_o = xo_valid_q;
  assign xfer_o = xo_q;

  // ---------------------------------------------------------------------------
  // FROM-BUFFER LANE
  // ---------------------------------------------------------------------------
  // Reads wait in order for their check. The lane takes their passes from a
  // second queue, and its results come back in the same order.
  logic fb_push;
  logic held_ready;
  logic held_valid;
  logic held_pop;
  logic fb_lreq_ready;
  logic fb_lreq_valid;
  logic fb_lane_ready;
  logic [FbOrderW-1:0] fb_order_q;
  logic [FbOrderW-1:0] fb_lane_order;
  logic [FbOrderW-1:0] fb_res_order;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FbOrderW-1:0] fb_act_order;  // its data is in the buffer before the pass
  /* verilator lint_on UNUSEDSIGNAL */
  hn_pi_lreq_t fb_lreq;
  logic fb_res_ready;
  logic fb_busy;
  logic fb_idle;
  held_t held_new;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FbDepth+1)-1:0] held_level;
  logic [$clog2(FbDepth+1)-1:0] fb_lreq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fb_push  = live_q && in_valid && in_fb && !abort && held_ready && fb_lreq_ready;
  assign held_new = '{order: fb_order_q, xfer: in_xfer};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fb_order_q <= '0;
    else if (fb_push) fb_order_q <= fb_order_q + 1'b1;
  end

  hn_fifo #(
      .Width($bits(held_t)),
      .Depth(FbDepth)
  ) u_held_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(fb_push),
      .push_ready_o(held_ready),
      .push_data_i (held_new),
      .pop_valid_o (held_valid),
      .pop_ready_i (held_pop),
      .pop_data_o  (held_head),
      .level_o     (held_level)
  );

  hn_fifo #(
      .Width($bits(hn_pi_lreq_t) + FbOrderW),
      .Depth(FbDepth)
  ) u_fb_lreq_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(fb_push),
      .push_ready_o(fb_lreq_ready),
      .push_data_i ({in_lreq, fb_order_q}),
      .pop_valid_o (fb_lreq_valid),
      .pop_ready_i (fb_lane_ready),
      .pop_data_o  ({fb_lreq, fb_lane_order}),
      .level_o     (fb_lreq_level)
  );

  hn_pi_lane #(
      .Insert(1'b0),
      .IdW   (FbOrderW)
  ) u_fb_lane (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort),
      .req_valid_i      (fb_lreq_valid),
      .req_ready_o      (fb_lane_ready),
      .req_i            (fb_lreq),
      .req_id_i         (fb_lane_order),
      .land_all_i       (1'b1),
      .land_fail_i      (1'b0),
      .land_line_valid_i(1'b0),
      .land_line_i      ('0),
      .act_id_o         (fb_act_order),
      .buf_valid_o      (fb_buf_valid_o),
      .buf_ready_i      (fb_buf_ready_i),
      .buf_o            (fb_buf_o),
      .buf_rsp_valid_i  (fb_buf_rsp_valid_i),
      .buf_rsp_i        (fb_buf_rsp_i),
      .res_valid_o      (fb_res_valid),
      .res_ready_i      (fb_res_ready),
      .res_code_o       (fb_res_code),
      .res_id_o         (fb_res_order),
      .busy_o           (fb_busy),
      .idle_o           (fb_idle)
  );

  // ---------------------------------------------------------------------------
  // TO-BUFFER LANE
  // ---------------------------------------------------------------------------
  // Request ends from the data mover wait in a queue of their own, so that the
  // ready of the data mover does not hang on the tracker's.
  logic dd_push_ready;
  logic dd_valid;
  logic dd_pop;
  logic dd_marked;
  hn_data_done_t dd_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] dd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ddone_ready_o = dd_push_ready && live_q;

  hn_fifo #(
      .Width($bits(hn_data_done_t)),
      .Depth(2)
  ) u_done_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(ddone_valid_i && live_q),
      .push_ready_o(dd_push_ready),
      .push_data_i (ddone_i),
      .pop_valid_o (dd_valid),
      .pop_ready_i (dd_pop),
      .pop_data_o  (dd_head),
      .level_o     (dd_level)
  );

  // The data mover's end of a request with a pass is kept by slot until the pass
  // ends. Ends can come in another order than the passes, because the SGL walk
  // and the PRP list expansion can overtake each other.
  logic [PiSlots-1:0] landed_q;  // every byte of the request is in the buffer
  logic [PiSlots-1:0] queued_q;  // the pass has gone to the lane's queue
  outcome_t [PiSlots-1:0] outcome_q;
  logic dd_queue;  // a request without landing progress queues at its end
  logic land_queue;

  assign land_queue = land_valid_i && !queued_q[land_slot_i];
  assign dd_queue   = dd_valid && dd_head.mark.valid && !queued_q[dd_head.mark.slot];
  assign dd_marked  = dd_valid && dd_head.mark.valid && !(dd_queue && land_queue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
      queued_q <= '0;
    end else begin
      if (alloc) begin
        landed_q[slot_pick] <= 1'b0;
        queued_q[slot_pick] <= 1'b0;
      end
      if (dd_marked) landed_q[dd_head.mark.slot] <= 1'b1;
      if (land_queue) queued_q[land_slot_i] <= 1'b1;
      else if (dd_marked) queued_q[dd_head.mark.slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dd_marked) begin
      outcome_q[dd_head.mark.slot].done   <= dd_head.done;
      outcome_q[dd_head.mark.slot].status <= dd_head.status;
    end
  end

  // The last burst of a request that landed bounds the lines the lane may read. A
  // slot taken again drops the bound its last owner left.
  logic wm_valid_q;
  logic [PiSlotW-1:0] wm_slot_q;
  logic [BufLineW:0] wm_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wm_valid_q <= 1'b0;
      wm_slot_q  <= '0;
      wm_line_q  <= '0;
    end else if (land_valid_i) begin
      wm_valid_q <= 1'b1;
      wm_slot_q  <= land_slot_i;
      wm_line_q  <= land_line_i;
    end else if (alloc && (slot_pick == wm_slot_q)) begin
      wm_valid_q <= 1'b0;
    end
  end

  // Passes queue by slot in the order the data mover lands them, at the first
  // landing progress or at the end of a request that has none, and start before
  // all their data has landed. Progress has the queue when both come at once, and
  // the end waits a cycle. The slot table read is held until the lane takes the
  // pass, because the table keeps its read data until the next read.
  logic tbq_push;
  logic [PiSlotW-1:0] tbq_push_slot;

  assign tbq_push = land_queue || (dd_marked && dd_queue);
  assign tbq_push_slot = land_queue ? land_slot_i : dd_head.mark.slot;

  logic tbq_ready;
  logic tbq_valid;
  logic [PiSlotW-1:0] tbq_head;
  logic tb_read_q;
  logic [PiSlotW-1:0] tb_read_slot_q;
  logic tb_lane_ready;
  hn_pi_owner_t tb_owner;
  hn_pi_owner_t tb_res_owner;
  /* verilator lint_off UNUSEDSIGNAL */
  hn_pi_owner_t tb_act_owner;  // only its slot is used
  /* verilator lint_on UNUSEDSIGNAL */
  logic tb_res_valid;
  logic tb_res_ready;
  hn_pi_code_e tb_res_code;
  logic tb_busy;
  logic tb_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(PiSlots+1)-1:0] tbq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  hn_fifo #(
      .Width(PiSlotW),
      .Depth(PiSlots)
  ) u_tb_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(tbq_push),
      .push_ready_o(tbq_ready),
      .push_data_i (tbq_push_slot),
      .pop_valid_o (tbq_valid),
      .pop_ready_i (table_re),
      .pop_data_o  (tbq_head),
      .level_o     (tbq_level)
  );

  assign table_re = tbq_valid && (!tb_read_q || tb_lane_ready);
  assign table_raddr = tbq_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_read_q <= 1'b0;
      tb_read_slot_q <= '0;
    end else if (table_re) begin
      tb_read_q <= 1'b1;
      tb_read_slot_q <= tbq_head;
    end else if (tb_lane_ready) begin
      tb_read_q <= 1'b0;
    end
  end

  always_comb begin
    tb_owner.slot = tb_read_slot_q;
    tb_owner.tag = table_rdata.tag;
    tb_owner.gen = table_rdata.gen;
    tb_owner.reqid = table_rdata.reqid;
    tb_owner.fw = table_rdata.fw;
  end

  // Landing state of the pass the lane is in
  logic tb_land_all;
  logic tb_land_fail;
  logic tb_land_line_valid;

  assign tb_land_all = landed_q[tb_act_owner.slot];
  assign tb_land_fail = (outcome_q[tb_act_owner.slot].done != DoneOk);
  assign tb_land_line_valid = wm_valid_q && (wm_slot_q == tb_act_owner.slot);

  hn_pi_lane #(
      .Insert(1'b1),
      .IdW   ($bits(hn_pi_owner_t))
  ) u_tb_lane (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort),
      .req_valid_i      (tb_read_q),
      .req_ready_o      (tb_lane_ready),
      .req_i            (table_rdata.lreq),
      .req_id_i         (tb_owner),
      .land_all_i       (tb_land_all),
      .land_fail_i      (tb_land_fail),
      .land_line_valid_i(tb_land_line_valid),
      .land_line_i      (wm_line_q),
      .act_id_o         (tb_act_owner),
      .buf_valid_o      (tb_buf_valid_o),
      .buf_ready_i      (tb_buf_ready_i),
      .buf_o            (tb_buf_o),
      .buf_rsp_valid_i  (tb_buf_rsp_valid_i),
      .buf_rsp_i        (tb_buf_rsp_i),
      .res_valid_o      (tb_res_valid),
      .res_ready_i      (tb_res_ready),
      .res_code_o       (tb_res_code),
      .res_id_o         (tb_res_owner),
      .busy_o           (tb_busy),
      .idle_o           (tb_idle)
  );

  // A pass ends once the data mover's end of its request is in, and then frees its
  // slot at once. The data mover's failure or stop decides over the check. The end
  // waits here for the output, and there is room for one end per slot.
  logic tb_join;
  logic tb_end_ready;
  logic tb_end_valid;
  logic tb_end_pop;
  outcome_t tb_outcome;
  hn_data_done_t tb_end_new;
  hn_data_done_t tb_end_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(PiSlots+1)-1:0] tb_end_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tb_outcome = outcome_q[tb_res_owner.slot];

  always_comb begin
    tb_end_new = lane_done(tb_res_owner.tag, tb_res_owner.gen, tb_res_owner.reqid, tb_res_owner.fw,
                           tb_res_code);
    if (tb_outcome.done != DoneOk) begin
      tb_end_new.done   = tb_outcome.done;
      tb_end_new.status = (tb_outcome.done == DoneXferErr) ? tb_outcome.status : '0;
    end
  end

  assign tb_join = tb_res_valid && landed_q[tb_res_owner.slot];
  assign tb_res_ready = tb_end_ready && landed_q[tb_res_owner.slot];
  assign pass_release = tb_join && tb_end_ready;
  assign pass_release_idx = tb_res_owner.slot;

  hn_fifo #(
      .Width($bits(hn_data_done_t)),
      .Depth(PiSlots)
  ) u_tb_end_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(tb_join),
      .push_ready_o(tb_end_ready),
      .push_data_i (tb_end_new),
      .pop_valid_o (tb_end_valid),
      .pop_ready_i (tb_end_pop),
      .pop_data_o  (tb_end_head),
      .level_o     (tb_end_level)
  );

  // ---------------------------------------------------------------------------
  // TO TRACKER
  // ---------------------------------------------------------------------------
  // Four sources share the output round robin, so none starves.
  logic do_valid_q;
  hn_data_done_t do_q;
  logic do_load;
  logic [NumDoneSrc-1:0] done_req;
  hn_data_done_t [NumDoneSrc-1:0] done_src;
  logic [DoneSrcW-1:0] done_last_q;
  logic done_any;
  logic [DoneSrcW-1:0] done_pick;
  logic [NumDoneSrc-1:0] done_take;

  always_comb begin
    done_req[DoneDma] = dd_valid && !dd_head.mark.valid;
    done_req[DoneTb] = tb_end_valid;
    done_req[DoneFb] = fb_res_valid && (fb_res_code != PiPass);
    done_req[DoneIn] = live_q && in_valid && in_fb && abort;

    done_src[DoneDma] = dd_head;
    done_src[DoneTb] = tb_end_head;
    done_src[DoneFb] = lane_done(
      held_head.xfer.req.tag,
      held_head.xfer.req.gen,
      held_head.xfer.req.reqid,
      held_head.xfer.req.fw,
      fb_res_code
    );
    done_src[DoneIn] =
        lane_done(in_xfer.req.tag, in_xfer.req.gen, in_xfer.req.reqid, in_xfer.req.fw, PiAborted);
  end

  hn_rr_pick #(
      .N(NumDoneSrc)
  ) u_done_pick (
      .req_i  (done_req),
      .last_i (done_last_q),
      .valid_o(done_any),
      .idx_o  (done_pick)
  );

  assign do_load = !do_valid_q || ddone_ready_i;

  always_comb begin
    for (int unsigned src = 0; src < NumDoneSrc; src++) begin
      done_take[src] = do_load && done_any && (done_pick == DoneSrcW'(src));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      do_valid_q <= 1'b0;
      do_q <= '0;
      done_last_q <= DoneSrcW'(NumDoneSrc - 1);
    end else if (do_load) begin
      do_valid_q <= done_any;
      if (done_any) begin
        do_q <= done_src[done_pick];
        done_last_q <= done_pick;
      end
    end
  end

  assign ddone_valid_o = do_valid_q;
  assign ddone_o = do_q;
  assign dd_pop = dd_marked || done_take[DoneDma];
  assign fb_res_ready = (fb_res_code == PiPass) ? take_pass : done_take[DoneFb];
  assign held_pop = fb_res_valid && fb_res_ready;
  assign tb_end_pop = done_take[DoneTb];
  assign in_pop = take_in || fb_push || done_take[DoneIn];

  logic queues_empty;

  assign queues_empty = !in_valid && !dd_valid && !tbq_valid && !tb_read_q && !tb_end_valid
                      && !held_valid && !fb_lreq_valid;
  assign idle_o = queues_empty && (busy_q == '0) && fb_idle && tb_idle && !xo_valid_q
                && !do_valid_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic [XferLenW-1:0] in_block_mask;
  logic in_whole_blocks;

  assign in_block_mask = (XferLenW'(512) << in_xfer.pi.fmt.lbads) - 1'b1;
  assign in_whole_blocks = (in_xfer.req.length != '0)
                         && (((in_xfer.req.length | in_xfer.req.offset) & in_block_mask) == '0);

  `HN_ASSERT_STABLE(xfer_in_stable_a, xfer_valid_i, xfer_ready_o, xfer_i)
  `HN_ASSERT_STABLE(ddone_in_stable_a, ddone_valid_i, ddone_ready_o, ddone_i)
  `HN_ASSERT_STABLE(xfer_out_stable_a, xfer_valid_o, xfer_ready_i, xfer_o)
  `HN_ASSERT_STABLE(ddone_out_stable_a, ddone_valid_o, ddone_ready_i, ddone_o)
  `HN_ASSERT_STABLE(tb_buf_stable_a, tb_buf_valid_o, tb_buf_ready_i, tb_buf_o)
  `HN_ASSERT_STABLE(fb_buf_stable_a, fb_buf_valid_o, fb_buf_ready_i, fb_buf_o)
  `HN_ASSERT(ddone_unmarked_a, ddone_valid_o |-> !ddone_o.mark.valid)
  `HN_ASSERT(fb_buf_reads_only_a, fb_buf_valid_o |-> !fb_buf_o.we)
  `HN_ASSERT(alloc_free_slot_a, alloc |-> !busy_q[slot_pick])
  `HN_ASSERT(pass_release_busy_a, pass_release |-> busy_q[pass_release_idx])
  `HN_ASSERT(mark_names_busy_a,
             dd_marked |-> busy_q[dd_head.mark.slot] && !landed_q[dd_head.mark.slot])
  `HN_ASSERT(land_names_busy_a, land_valid_i |-> busy_q[land_slot_i] && !landed_q[land_slot_i])
  `HN_ASSERT(queued_slot_busy_a, tbq_valid |-> busy_q[tbq_head])
  `HN_ASSERT(lane_slot_busy_a, tb_res_valid |-> busy_q[tb_res_owner.slot])
  `HN_ASSERT(tb_queue_room_a, tbq_push |-> tbq_ready)
  `HN_ASSERT(queued_before_pass_a, tb_read_q |-> queued_q[tb_read_slot_q])
  `HN_ASSERT(fb_result_held_a, fb_res_valid |-> held_valid && (held_head.order == fb_res_order))
  `HN_ASSERT(fb_queues_together_a, held_valid || !fb_lreq_valid)
  `HN_ASSERT(one_end_a_cycle_a, $onehot0(done_take))
  `HN_ASSERT(in_one_way_a, $onehot0({take_in, fb_push, done_take[DoneIn]}))
  `HN_ASSERT(no_accept_in_reset_a, !live_q |-> !xfer_ready_o && !ddone_ready_o)
  `HN_ASSERT(
      pass_has_metadata_a,
      live_q && in_valid && in_pass |-> in_xfer.pi.fmt.valid && (in_xfer.pi.fmt.md_units != '0))
  `HN_ASSERT(pass_whole_blocks_a, live_q && in_valid && in_pass |-> in_whole_blocks)
  `HN_ASSERT_KNOWN(xfer_valid_known_a, xfer_valid_o)
  `HN_ASSERT_KNOWN(ddone_valid_known_a, ddone_valid_o)
  `HN_ASSERT_KNOWN(idle_known_a, idle_o)

  // Only the format fields of a starting pass are covered.
  logic lane_start;
  /* verilator lint_off UNUSEDSIGNAL */
  hn_pi_lreq_t start_lreq;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lane_start = (tb_read_q && tb_lane_ready) || (fb_lreq_valid && fb_lane_ready);
  assign start_lreq = (tb_read_q && tb_lane_ready) ? table_rdata.lreq : fb_lreq;

  `HN_COVER(md_8_c, lane_start && (start_lreq.md_units == 5'd1))
  `HN_COVER(md_16_c, lane_start && (start_lreq.md_units == 5'd2))
  `HN_COVER(md_24_to_64_c,
            lane_start && (start_lreq.md_units >= 5'd3) && (start_lreq.md_units <= 5'd8))
  `HN_COVER(md_72_to_120_c,
            lane_start && (start_lreq.md_units >= 5'd9) && (start_lreq.md_units <= 5'd15))
  `HN_COVER(md_128_c, lane_start && (start_lreq.md_units == 5'd16))
  `HN_COVER(pi_first_c, lane_start && start_lreq.pi_first)
  `HN_COVER(pi_last_c, lane_start && !start_lreq.pi_first)
  `HN_COVER(extended_c, lane_start && start_lreq.ext)
  `HN_COVER(separate_c, lane_start && !start_lreq.ext)
  `HN_COVER(insert_c, lane_start && start_lreq.insert)
  `HN_COVER(guard_fail_c, ddone_valid_o && (ddone_o.status.sc == ScGuardCheck))
  `HN_COVER(app_fail_c, ddone_valid_o && (ddone_o.status.sc == ScAppTagCheck))
  `HN_COVER(ref_fail_c, ddone_valid_o && (ddone_o.status.sc == ScRefTagCheck))
  `HN_COVER(reset_during_tb_pass_c, abort && tb_busy)
  `HN_COVER(reset_during_fb_pass_c, abort && fb_busy)
  `HN_COVER(all_slots_busy_c, busy_q == '1)
  `HN_COVER(read_aborted_on_arrival_c, done_take[DoneIn])
  `HN_COVER(landed_during_reset_c, dd_marked && abort && (dd_head.done == DoneOk))
  `HN_COVER(pass_waits_for_end_c, tb_res_valid && !landed_q[tb_res_owner.slot])
  `HN_COVER(pass_before_landing_c, tb_busy && !tb_land_all && tb_land_line_valid)
  `HN_COVER(fb_full_c, !held_ready)

endmodule
