// Sequencer of a PI lane, which walks each pass over its buffer lines in steps.
module hn_pi_seq
  import hn_pkg::*;
  import hn_pi_pkg::*;
#(
    parameter bit Insert = 1'b1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       abort_i,
    input  logic                       req_valid_i,
    output logic                       req_ready_o,
    // The check fields go to the lane's request table.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hn_pi_lreq_t                req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ HandleW-1:0] handle_i,
    output logic                       step_valid_o,
    input  logic                       step_take_i,
    output hn_pi_step_t                step_o,
    output logic                       read_o,        // the step starts a line, read it
    output logic        [BufLineW-1:0] read_line_o,
    output logic                       busy_o
);
  `include "hn_assert.svh"

  // A record is one block in the extended layout, one block's data in the data
  // region or one block's metadata in the metadata region. It holds C covered
  // dwords, then T dwords of PI and uncovered metadata (T = 0 in the data region).
  typedef struct packed {
    logic                sep;
    logic                insert;
    logic [RunW-1:0]     r_data;         // first region: record dwords
    logic [MdDwW-1:0]    t_data;
    logic [MdDwW-1:0]    r_meta;         // metadata region
    logic [MdDwW-1:0]    t_meta;
    logic [MdDwW-1:0]    c_meta;
    logic                r_meta_small;   // a record fits in a line
    logic                c_meta_small;   // its covered dwords end inside a line
    logic [RecW-1:0]     last_rec;
    logic [RecW-1:0]     last_rec_less;
    logic [BlkW-1:0]     first_block;
    logic [HandleW-1:0]  handle;
    logic [BufLineW-1:0] line;
    logic [DwPosW-1:0]   pos;
  } geom_t;

  // ---------------------------------------------------------------------------
  // SETUP
  // ---------------------------------------------------------------------------
  logic setup_valid_q;
  geom_t setup_q;
  geom_t setup_new;
  logic load;  // the active request takes the setup register
  logic [RunW-1:0] data_dws;
  logic [MdDwW-1:0] md_dws;
  logic [MdDwW-1:0] tail_dws;

  always_comb begin
    data_dws = RunW'(MinBlockDws) << req_i.lbads;
    md_dws = {req_i.md_units, 1'b0};
    tail_dws = req_i.pi_first ? md_dws : MdDwW'(2);
    setup_new = '0;
    setup_new.sep = !req_i.ext;
    setup_new.insert = Insert && req_i.insert;
    if (req_i.ext) begin
      setup_new.r_data = data_dws + RunW'(md_dws);
      setup_new.t_data = tail_dws;
    end else begin
      setup_new.r_data = data_dws;
      setup_new.t_data = '0;
    end
    setup_new.r_meta = md_dws;
    setup_new.t_meta = tail_dws;
    setup_new.c_meta = md_dws - tail_dws;
    setup_new.r_meta_small = (md_dws <= MdDwW'(LineDws));
    setup_new.c_meta_small = (md_dws - tail_dws < MdDwW'(LineDws));
    setup_new.last_rec = req_i.blocks - 1'b1;
    setup_new.last_rec_less = req_i.blocks - RecW'(2);
    setup_new.first_block = req_i.first_block;
    setup_new.handle = handle_i;
    setup_new.line = req_i.buf_addr[BufAddrW-1:5];
    setup_new.pos = req_i.buf_addr[4:2];
  end

  // The setup register refills only once empty, which keeps the end of a pass
  // off the request handshake. A pass takes at least 17 lines, so the next one
  // is always set up in time.
  assign req_ready_o = !setup_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_valid_q <= 1'b0;
      setup_q <= '0;
    end else if (req_ready_o) begin
      setup_valid_q <= req_valid_i;
      if (req_valid_i) setup_q <= setup_new;
    end else if (load) begin
      setup_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // ACTIVE REQUEST
  // ---------------------------------------------------------------------------
  logic act_q;
  // The start position is used at load only.
  /* verilator lint_off UNUSEDSIGNAL */
  geom_t geom_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic meta_q;  // in the metadata region
  logic [BufLineW-1:0] line_q;
  logic [DwPosW-1:0] pos_q;
  logic [RunW-1:0] left_q;  // dwords left in the close record
  logic left_small_q;  // at most one line of them
  logic [DwCntW-1:0] end_q;  // pos_q + left_q while left_small_q
  logic [RecW-1:0] rec_q;
  logic [BlkW-1:0] blk_q;
  logic newline_q;  // the step starts a line
  logic fresh_q;  // the close record starts with this step
  logic first_q;
  logic line_pi_q;  // an earlier step of this line held PI

  // The region's record shape sits in registers of its own, so that the step's
  // critical chain starts from flops. Only metadata records are short enough to
  // end twice in a line.
  logic [RunW-1:0] rec_dws_q;
  logic [MdDwW-1:0] tail_q;
  logic rec_small_q;
  logic cov_small_q;
  logic has_pi_q;
  logic [DwCntW-1:0] cov_dws;  // covered dwords of a short record
  logic last_region;

  assign last_region = has_pi_q;
  assign cov_dws = geom_q.c_meta[DwCntW-1:0];

  // ---------------------------------------------------------------------------
  // STEP
  // ---------------------------------------------------------------------------
  localparam int unsigned CovW = RunW + 1;

  logic [DwCntW-1:0] avail;
  logic c_ends;
  logic signed [CovW-1:0] cov_left;  // dwords to the close record's PI, negative past it
  logic [DwCntW-1:0] c_cov;
  logic [DwCntW-1:0] c_end_pos;
  logic rec_last;
  logic c_req_end;
  logic to_meta;
  logic [DwCntW-1:0] room;  // dwords after the close record's end
  logic open;
  logic [DwCntW-1:0] o_cov;
  logic o_end;
  logic o_req_end;
  logic req_end;
  logic [DwCntW-1:0] step_end;
  logic line_last;
  logic step_pi;
  logic abort_now;
  hn_pi_step_t step;

  assign avail = DwCntW'(LineDws) - DwCntW'(pos_q);
  assign c_ends = left_small_q && (end_q <= DwCntW'(LineDws));
  assign cov_left = $signed({1'b0, left_q}) - $signed(CovW'(tail_q));
  assign c_end_pos = end_q;
  assign rec_last = (rec_q == geom_q.last_rec);
  assign c_req_end = c_ends && rec_last && last_region;
  assign to_meta = c_ends && rec_last && !last_region;
  assign room = DwCntW'(LineDws) - c_end_pos;

  // The data region's last record ends its step, so that the store read of the
  // first metadata record comes at least one step after its write.
  assign open = c_ends && !rec_last && (c_end_pos != DwCntW'(LineDws));
  assign o_cov = (cov_small_q && (cov_dws < room)) ? cov_dws : room;
  assign o_end = open && rec_small_q && (rec_dws_q[DwCntW-1:0] <= room);
  assign o_req_end = o_end && (rec_q == geom_q.last_rec_less);
  assign req_end = c_req_end || o_req_end;
  assign abort_now = abort_i && newline_q;

  always_comb begin
    if (cov_left <= 0) c_cov = '0;
    else if (cov_left >= $signed(CovW'(avail))) c_cov = avail;
    else c_cov = cov_left[DwCntW-1:0];

    if (!c_ends) step_end = DwCntW'(LineDws);
    else if (!open) step_end = c_end_pos;
    else if (o_end) step_end = c_end_pos + rec_dws_q[DwCntW-1:0];
    else step_end = DwCntW'(LineDws);
  end

  assign line_last = (step_end == DwCntW'(LineDws)) || req_end;

  always_comb begin
    step = '0;
    step.req_first = first_q;
    step.handle = geom_q.handle;
    step.line = line_q;
    step.rec = rec_q;
    step.blk = blk_q;
    step.checks = has_pi_q;
    step.store_wr = !has_pi_q;
    if (!fresh_q) step.c_init = InitRun;
    else if (meta_q) step.c_init = InitStore;
    else step.c_init = InitZero;
    step.c_count = c_cov;
    step.c_gap = avail - c_cov;
    step.c_end = c_ends;
    step.c_pi0 = has_pi_q && (cov_left >= 0) && (cov_left < $signed(CovW'(avail)));
    step.c_pi1 = has_pi_q && (cov_left >= -1) && (cov_left + 1 < $signed(CovW'(avail)));
    step.c_pi0_pos = pos_q + DwPosW'(cov_left);
    step.c_pi1_pos = pos_q + DwPosW'(cov_left + 1);
    step.o_valid = open;
    step.o_store = open && meta_q;
    step.o_count = open ? o_cov : '0;
    step.o_gap = open ? room - o_cov : '0;
    step.o_end = o_end;
    step.o_pi0 = open && cov_small_q && (cov_dws < room);
    step.o_pi1 = open && cov_small_q && (cov_dws + 1'b1 < room);
    step.o_pi0_pos = DwPosW'(c_end_pos) + DwPosW'(cov_dws);
    step.o_pi1_pos = DwPosW'(c_end_pos) + DwPosW'(cov_dws) + 1'b1;
    step.req_last = req_end;
    step.line_last = line_last;
    step_pi = step.c_pi0 || step.c_pi1 || step.o_pi0 || step.o_pi1;
    step.event_out = req_end || (geom_q.insert && line_last && (line_pi_q || step_pi));

    // A stopped pass ends at a line boundary with a step that reads nothing.
    if (abort_now) begin
      step = '0;
      step.noline = 1'b1;
      step.aborted = 1'b1;
      step.req_first = first_q;
      step.req_last = 1'b1;
      step.event_out = 1'b1;
      step.handle = geom_q.handle;
      step.line = line_q;
    end
  end

  assign step_valid_o = act_q;
  assign step_o = step;
  assign read_o = act_q && newline_q && !abort_now;
  assign read_line_o = line_q;
  assign busy_o = act_q || setup_valid_q;

  // ---------------------------------------------------------------------------
  // NEXT STEP
  // ---------------------------------------------------------------------------
  logic done;
  logic [RunW-1:0] left_rest;
  logic [RunW-1:0] open_rest;

  assign done = step_take_i && (abort_now || req_end);
  assign left_rest = left_q - RunW'(avail);
  assign open_rest = rec_dws_q - RunW'(room);
  assign load = setup_valid_q && (!act_q || done);

  logic [DwPosW-1:0] next_pos;

  assign next_pos = (step_end == DwCntW'(LineDws)) ? '0 : DwPosW'(step_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
      geom_q <= '0;
      meta_q <= 1'b0;
      line_q <= '0;
      pos_q <= '0;
      left_q <= '0;
      left_small_q <= 1'b0;
      end_q <= '0;
      rec_q <= '0;
      blk_q <= '0;
      newline_q <= 1'b0;
      fresh_q <= 1'b0;
      first_q <= 1'b0;
      line_pi_q <= 1'b0;
      rec_dws_q <= '0;
      tail_q <= '0;
      rec_small_q <= 1'b0;
      cov_small_q <= 1'b0;
      has_pi_q <= 1'b0;
    end else if (load) begin
      act_q <= 1'b1;
      geom_q <= setup_q;
      meta_q <= 1'b0;
      line_q <= setup_q.line;
      pos_q <= setup_q.pos;
      left_q <= setup_q.r_data;
      left_small_q <= 1'b0;  // a data block is 128 dwords or more
      end_q <= '0;
      rec_q <= '0;
      blk_q <= setup_q.first_block;
      newline_q <= 1'b1;
      fresh_q <= 1'b1;
      first_q <= 1'b1;
      line_pi_q <= 1'b0;
      rec_dws_q <= setup_q.r_data;
      tail_q <= setup_q.t_data;
      rec_small_q <= 1'b0;
      cov_small_q <= 1'b0;
      has_pi_q <= !setup_q.sep;
    end else if (done) begin
      act_q <= 1'b0;
    end else if (step_take_i) begin
      first_q <= 1'b0;
      pos_q   <= next_pos;
      if (step_end == DwCntW'(LineDws)) begin
        line_q <= line_q + 1'b1;
        newline_q <= 1'b1;
        line_pi_q <= 1'b0;
      end else begin
        newline_q <= 1'b0;
        line_pi_q <= line_pi_q || step_pi;
      end

      if (!c_ends) begin
        left_q <= left_rest;
        left_small_q <= (left_rest <= RunW'(LineDws));
        end_q <= left_rest[DwCntW-1:0];
        fresh_q <= 1'b0;
      end else if (to_meta) begin
        meta_q <= 1'b1;
        left_q <= RunW'(geom_q.r_meta);
        left_small_q <= geom_q.r_meta_small;
        end_q <= DwCntW'(next_pos) + geom_q.r_meta[DwCntW-1:0];
        rec_q <= '0;
        blk_q <= geom_q.first_block;
        fresh_q <= 1'b1;
        rec_dws_q <= RunW'(geom_q.r_meta);
        tail_q <= geom_q.t_meta;
        rec_small_q <= geom_q.r_meta_small;
        cov_small_q <= geom_q.c_meta_small;
        has_pi_q <= 1'b1;
      end else if (!open || o_end) begin
        left_q <= rec_dws_q;
        left_small_q <= rec_small_q;
        end_q <= DwCntW'(next_pos) + rec_dws_q[DwCntW-1:0];
        rec_q <= open ? rec_q + RecW'(2) : rec_q + RecW'(1);
        blk_q <= open ? blk_q + BlkW'(2) : blk_q + BlkW'(1);
        fresh_q <= 1'b1;
      end else begin
        left_q <= open_rest;
        left_small_q <= (open_rest <= RunW'(LineDws));
        end_q <= open_rest[DwCntW-1:0];
        rec_q <= rec_q + 1'b1;
        blk_q <= blk_q + 1'b1;
        fresh_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(req_blocks_a, req_valid_i |-> (req_i.blocks != '0) && (req_i.md_units != '0))
  `HN_ASSERT(req_fits_a, req_valid_i |-> (req_i.blocks <= RecW'(BufBytes / 520)))
  `HN_ASSERT(left_nonzero_a, act_q |-> (left_q != '0) && (left_q <= rec_dws_q))
  `HN_ASSERT(left_small_a, act_q |-> (left_small_q == (left_q <= RunW'(LineDws))))
  `HN_ASSERT(end_position_a,
             act_q && left_small_q |-> (end_q == DwCntW'(pos_q) + left_q[DwCntW-1:0]))
  logic [RunW-1:0] region_dws;

  assign region_dws = meta_q ? RunW'(geom_q.r_meta) : geom_q.r_data;

  `HN_ASSERT(region_shape_a,
             act_q |-> (rec_dws_q == region_dws) && (has_pi_q == (!geom_q.sep || meta_q)))
  `HN_ASSERT(rec_in_range_a, act_q |-> (rec_q <= geom_q.last_rec))
  `HN_ASSERT(open_end_in_metadata_a, act_q && o_end |-> meta_q)
  `HN_ASSERT(short_only_in_metadata_a, act_q && (rec_small_q || cov_small_q) |-> meta_q)
  `HN_ASSERT(step_in_line_a, act_q && !abort_now |-> (step_end > DwCntW'(pos_q)))
  `HN_ASSERT(take_when_valid_a, step_take_i |-> step_valid_o)
  `HN_ASSERT(
      inside_buffer_a,
      step_take_i && !abort_now && !req_end && (step_end == DwCntW'(LineDws)) |-> (line_q != '1))
  `HN_ASSERT(
      pi_after_cover_a,
      act_q && step.c_pi0 && (c_cov != '0) |-> (DwCntW'(pos_q) + c_cov == DwCntW'(step.c_pi0_pos)))
  `HN_ASSERT_KNOWN(step_valid_known_a, step_valid_o)
  `HN_COVER(two_steps_a_line_c, step_take_i && !newline_q && !abort_now)
  `HN_COVER(two_ends_a_step_c, step_take_i && o_end)
  `HN_COVER(open_record_c, step_take_i && open && !o_end)
  `HN_COVER(pi_split_c, step_take_i && step.c_pi1 && !step.c_pi0)
  `HN_COVER(abort_mid_pass_c, step_take_i && abort_now && !first_q)
  `HN_COVER(metadata_in_data_line_c, step_take_i && to_meta && (c_end_pos != DwCntW'(LineDws)))

endmodule
