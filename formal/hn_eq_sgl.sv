// Miter of the SGL walker against a copy with one mutated line.
module hn_eq_sgl
  import hn_pkg::*;
  import hn_prp_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic         [        3:0]      mps_i,
    input logic                            abort_i,
    input logic                            clear_i,
    input logic                            alloc_valid_i,
    input logic         [   CtxW-1:0]      alloc_ctx_i,
    input logic         [ NumCtx-1:0]      ready_i,
    input logic         [ NumCtx-1:0]      failed_i,
    input logic         [ NumCtx-1:0][7:0] fail_sc_i,
    input hn_prp_item_t                    park_i,
    input logic                            ar_ready_i,
    input logic                            r_valid_i,
    input hn_r_t                           r_i,
    input logic                            desc_ready_i
);
  `include "hn_fv_assert.svh"

  // ---------------------------------------------------------------------------
  // BOTH COPIES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic take_valid;
    logic [CtxW-1:0] take_ctx;
    logic ar_valid;
    hn_ax_t ar;
    logic read_open;
    logic [MAxiIdW-1:0] read_id;
    logic release_valid;
    logic [CtxW-1:0] release_ctx;
    logic release_fail;
    logic [7:0] release_sc;
    logic desc_valid;
    hn_desc_t desc;
    logic idle;
  } sgl_out_t;

  sgl_out_t gold;
  sgl_out_t gate;

  hn_prp_sgl u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mps_i          (mps_i),
      .abort_i        (abort_i),
      .clear_i        (clear_i),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ctx_i    (alloc_ctx_i),
      .ready_i        (ready_i),
      .failed_i       (failed_i),
      .fail_sc_i      (fail_sc_i),
      .take_valid_o   (gold.take_valid),
      .take_ctx_o     (gold.take_ctx),
      .park_i         (park_i),
      .ar_valid_o     (gold.ar_valid),
      .ar_ready_i     (ar_ready_i),
      .ar_o           (gold.ar),
      .read_open_o    (gold.read_open),
      .read_id_o      (gold.read_id),
      .r_valid_i      (r_valid_i),
      .r_i            (r_i),
      .release_valid_o(gold.release_valid),
      .release_ctx_o  (gold.release_ctx),
      .release_fail_o (gold.release_fail),
      .release_sc_o   (gold.release_sc),
      .desc_valid_o   (gold.desc_valid),
      .desc_ready_i   (desc_ready_i),
      .desc_o         (gold.desc),
      .idle_o         (gold.idle)
  );

  `HN_EQ_GATE u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mps_i          (mps_i),
      .abort_i        (abort_i),
      .clear_i        (clear_i),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ctx_i    (alloc_ctx_i),
      .ready_i        (ready_i),
      .failed_i       (failed_i),
      .fail_sc_i      (fail_sc_i),
      .take_valid_o   (gate.take_valid),
      .take_ctx_o     (gate.take_ctx),
      .park_i         (park_i),
      .ar_valid_o     (gate.ar_valid),
      .ar_ready_i     (ar_ready_i),
      .ar_o           (gate.ar),
      .read_open_o    (gate.read_open),
      .read_id_o      (gate.read_id),
      .r_valid_i      (r_valid_i),
      .r_i            (r_i),
      .release_valid_o(gate.release_valid),
      .release_ctx_o  (gate.release_ctx),
      .release_fail_o (gate.release_fail),
      .release_sc_o   (gate.release_sc),
      .desc_valid_o   (gate.desc_valid),
      .desc_ready_i   (desc_ready_i),
      .desc_o         (gate.desc),
      .idle_o         (gate.idle)
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  `HN_FV_ASSUME(reset_first_m, !first_q || !rst_ni)
  `HN_FV_ASSUME(reset_once_m, first_q || rst_ni)

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  `HN_FV_ASSERT(same_outputs_a, first_q || (gold == gate))

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // Both copies hold the same registers and RAM words, except the one the
  // mutated line writes, in the states where its value is never read.
  logic same_regs;
  logic same_walk;
  logic same_ram;
  logic differ_ok;
  hn_sgl_walk_t gold_ram[NumCtx];
  hn_sgl_walk_t gate_ram[NumCtx];

  for (genvar c = 0; c < NumCtx; c++) begin : g_ram
    assign gold_ram[c] = u_gold.u_walk_ram.g_flops.g_memory.mem_q[c];
    assign gate_ram[c] = u_gate.u_walk_ram.g_flops.g_memory.mem_q[c];
  end

  always_comb begin
    same_regs = (u_gold.state_q == u_gate.state_q) && (u_gold.ctx_q == u_gate.ctx_q) &&
        (u_gold.owner_q == u_gate.owner_q) && (u_gold.reqid_q == u_gate.reqid_q) &&
        (u_gold.fw_q == u_gate.fw_q) && (u_gold.to_host_q == u_gate.to_host_q) &&
        (u_gold.cursor_q == u_gate.cursor_q) && (u_gold.remain_q == u_gate.remain_q) &&
        (u_gold.buf_q == u_gate.buf_q) && (u_gold.err_sc_q == u_gate.err_sc_q) &&
        (u_gold.err_mark_q == u_gate.err_mark_q) && (u_gold.walk_valid_q == u_gate.walk_valid_q) &&
        (u_gold.last_pick_q == u_gate.last_pick_q) && (u_gold.win_ctx_q == u_gate.win_ctx_q) &&
        (u_gold.win_index_q == u_gate.win_index_q) && (u_gold.win_lo_q == u_gate.win_lo_q) &&
        (u_gold.win_line_q == u_gate.win_line_q) && (u_gold.fetch_line_q == u_gate.fetch_line_q) &&
        (u_gold.fetch_upper_q == u_gate.fetch_upper_q) &&
        (u_gold.fetch_lo_q == u_gate.fetch_lo_q) && (u_gold.fetch_addr_q == u_gate.fetch_addr_q) &&
        (u_gold.read_err_q == u_gate.read_err_q) && (u_gold.into_q == u_gate.into_q) &&
        (u_gold.host_lo_q == u_gate.host_lo_q) && (u_gold.host_hi_q == u_gate.host_hi_q) &&
        (u_gold.hi_low_inc_q == u_gate.hi_low_inc_q) && (u_gold.hi_up_inc_q == u_gate.hi_up_inc_q) &&
        (u_gold.hi_low_full_q == u_gate.hi_low_full_q) && (u_gold.bucket_q == u_gate.bucket_q) &&
        (u_gold.block_left_q == u_gate.block_left_q) && (u_gold.take_q == u_gate.take_q) &&
        (u_gold.request_ends_q == u_gate.request_ends_q) && (u_gold.room_q == u_gate.room_q) &&
        (u_gold.desc_valid_q == u_gate.desc_valid_q) && (u_gold.desc_q == u_gate.desc_q) &&
        (u_gold.entry_low_q == u_gate.entry_low_q) &&
        (u_gold.host_lo_next_q == u_gate.host_lo_next_q) &&
        (u_gold.piece_len_q == u_gate.piece_len_q) &&
        (u_gold.skip_low_q == u_gate.skip_low_q) && (u_gold.take_done_q == u_gate.take_done_q) &&
        (u_gold.addr_mid_inc_q == u_gate.addr_mid_inc_q) &&
        (u_gold.addr_mid_max_q == u_gate.addr_mid_max_q) &&
        (u_gold.addr_hi_inc_q == u_gate.addr_hi_inc_q) &&
        (u_gold.u_walk_ram.rdata_q == u_gate.u_walk_ram.rdata_q);
    same_ram = 1'b1;
    for (int c = 0; c < int'(NumCtx); c++) begin
      same_ram = same_ram && (gold_ram[c] == gate_ram[c]);
    end
  end

  // Storage without reset starts alike in both copies
  `HN_FV_ASSUME(same_start_m, !first_q || (same_ram &&
                              (u_gold.u_walk_ram.rdata_q == u_gate.u_walk_ram.rdata_q)))

  // The walk RAM is read for the context picked in the idle state
  `HN_FV_ASSERT(load_reads_ram_a, first_q || (u_gold.state_q != SglLoad) ||
                                  (u_gold.u_walk_ram.rdata_q ==
                                   gold_ram[u_gold.ctx_q]))

  // A walk at its root descriptor reads no segment
  `HN_FV_ASSERT(root_no_read_a, first_q || !u_gold.walk_q.root ||
                                !(u_gold.state_q inside {SglLocate, SglAddr, SglAddrHi, SglIssue,
                                                         SglWait}))

`ifdef HN_EQ_M09
  // The descriptor index and its line may differ only on the way to the error
  // exit and until the next load replaces the walk. The line and the
  // segment-end flag follow the load a cycle late (in the prep state), and the
  // line increment one more cycle, in the step state, where it is not read.
  logic same_index;
  logic same_line;
  logic same_inc;

  always_comb begin
    same_walk = (u_gold.walk_q.cur == u_gate.walk_q.cur) &&
        (u_gold.walk_q.pos == u_gate.walk_q.pos) &&
        (u_gold.walk_q.seg_base == u_gate.walk_q.seg_base) &&
        (u_gold.walk_q.seg_count == u_gate.walk_q.seg_count) &&
        (u_gold.walk_q.root == u_gate.walk_q.root) &&
        (u_gold.walk_q.final_seg == u_gate.walk_q.final_seg) &&
        (u_gold.walk_q.empty_run == u_gate.walk_q.empty_run) &&
        (u_gold.win_valid_q == u_gate.win_valid_q);
    same_index = u_gold.walk_q.index == u_gate.walk_q.index;
    same_line = (u_gold.line_index_q == u_gate.line_index_q) &&
        (u_gold.seg_at_last_q == u_gate.seg_at_last_q);
    same_inc = u_gold.line_inc_q == u_gate.line_inc_q;
    differ_ok = (same_index || (u_gold.state_q inside {SglErr, SglIdle, SglLoad})) &&
        (same_line || (u_gold.state_q inside {SglErr, SglIdle, SglLoad, SglPrep})) &&
        (same_inc || (u_gold.state_q inside {SglErr, SglIdle, SglLoad, SglPrep, SglStep}));
  end
`endif

`ifdef HN_EQ_M12
  // The window may be marked valid in the copy only for a context that
  // stands at its root descriptor, and a segment step clears it before any
  // lookup
  logic [CtxW-1:0] held;

  always_comb begin
    held = u_gold.win_ctx_q;
    same_walk = (u_gold.walk_q == u_gate.walk_q) && (u_gold.line_index_q == u_gate.line_index_q) &&
        (u_gold.line_inc_q == u_gate.line_inc_q) && (u_gold.seg_at_last_q == u_gate.seg_at_last_q);
    differ_ok = (u_gold.win_valid_q == u_gate.win_valid_q) ||
        (!u_gold.win_valid_q &&
         (!u_gold.walk_valid_q[held] || gold_ram[held].root ||
          ((u_gold.ctx_q == held) && !(u_gold.state_q inside {SglIdle, SglLoad}))) &&
         (!(u_gold.ctx_q == held) || (u_gold.state_q inside {SglIdle, SglLoad}) ||
          u_gold.walk_q.root));
  end
`endif

  `HN_FV_ASSERT(same_state_a, first_q || (same_regs && same_walk && same_ram && differ_ok))

endmodule
