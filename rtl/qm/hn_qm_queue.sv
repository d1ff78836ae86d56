// Admin command queue of the queue manager and its completion register.
module hn_qm_queue
  import hn_pkg::*;
  import hn_qm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // admin commands from dispatch
    input  logic        adm_valid_i,
    output logic        adm_ready_o,
    input  hn_adm_cmd_t adm_i,

    // command for the sequence
    input  logic       read_i,     // read the oldest command
    input  logic       pop_i,      // the sequence has taken it
    output hn_qm_cmd_t cmd_o,
    output logic       pending_o,  // commands waiting
    input  logic       running_i,  // the sequence holds a command

    // result of the sequence
    input  logic              result_valid_i,
    input  hn_status_t        result_status_i,
    input  logic       [31:0] result_dw0_i,
    input  logic              result_abort_i,
    output logic              busy_o,  // a completion waits for its slot

    // completions to the tracker
    output logic         cpl_valid_o,
    input  logic         cpl_ready_i,
    output hn_complete_t cpl_o
);
  `include "hn_assert.svh"

  // ---------------------------------------------------------------------------
  // INPUT QUEUE
  // ---------------------------------------------------------------------------
  hn_qm_cmd_t adm_fields;
  logic in_abort;
  logic in_limit;
  logic push;
  logic [AdmPtrW-1:0] wr_ptr_q;
  logic [AdmPtrW-1:0] rd_ptr_q;
  logic [AdmCntW-1:0] count_q;
  logic [AbortCntW-1:0] aborts_q;  // Aborts queued or running
  logic imm_valid_q;  // Abort over the limit, completed at once
  hn_complete_t imm_q;
  logic out_valid_q;
  logic out_abort_q;
  hn_complete_t out_q;
  logic out_take;
  logic load_engine;
  logic load_imm;

  assign adm_fields.opcode = adm_i.sqe[7:0];
  assign adm_fields.prp1 = adm_i.sqe[32*6+:64];
  assign adm_fields.cdw10 = adm_i.sqe[32*10+:32];
  assign adm_fields.cdw11 = adm_i.sqe[32*11+:32];
  assign adm_fields.cdw12 = adm_i.sqe[32*12+:16];
  assign adm_fields.tag = adm_i.tag;
  assign adm_fields.gen = adm_i.gen;
  assign adm_fields.fn = adm_i.fn;

  assign in_abort = (adm_fields.opcode == AdmAbort);
  assign in_limit = in_abort && (32'(aborts_q) >= MaxAbortCmds);
  assign adm_ready_o = rst_ni && (in_limit ? !imm_valid_q : (32'(count_q) < AdmDepth));
  assign push = adm_valid_i && adm_ready_o && !in_limit;

  hn_ram_1r1w #(
      .Words(AdmDepth),
      .Width($bits(hn_qm_cmd_t))
  ) u_cmd_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i(adm_fields),
      .wmask_i(1'b1),
      .re_i   (read_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(cmd_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      aborts_q <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      aborts_q <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop_i) rd_ptr_q <= rd_ptr_q + 1'b1;
      count_q  <= count_q + AdmCntW'(push) - AdmCntW'(pop_i);
      aborts_q <= aborts_q + AbortCntW'(push && in_abort) - AbortCntW'(out_take && out_abort_q);
    end
  end

  assign pending_o = (count_q != '0);

  // ---------------------------------------------------------------------------
  // COMPLETIONS
  // ---------------------------------------------------------------------------
  // An Abort over the limit goes ahead of the sequence
  assign busy_o = out_valid_q || imm_valid_q;
  assign load_engine = result_valid_i && !out_valid_q && !imm_valid_q;
  assign load_imm = !out_valid_q && imm_valid_q;
  assign out_take = out_valid_q && cpl_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      imm_valid_q <= 1'b0;
      imm_q <= '0;
      out_valid_q <= 1'b0;
      out_abort_q <= 1'b0;
      out_q <= '0;
    end else if (clear_i) begin
      imm_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_abort_q <= 1'b0;
    end else begin
      if (adm_valid_i && adm_ready_o && in_limit) begin
        imm_valid_q <= 1'b1;
        imm_q.tag <= adm_i.tag;
        imm_q.gen <= adm_i.gen;
        imm_q.status <= hn_status(SctCmdSpecific, ScAbortLimit);
        imm_q.dw0 <= '0;
        imm_q.dw1 <= '0;
      end else if (load_imm) begin
        imm_valid_q <= 1'b0;
      end
      if (load_imm) begin
        out_valid_q <= 1'b1;
        out_abort_q <= 1'b0;
        out_q <= imm_q;
      end else if (load_engine) begin
        out_valid_q <= 1'b1;
        out_abort_q <= result_abort_i;
        out_q.tag <= cmd_o.tag;
        out_q.gen <= cmd_o.gen;
        out_q.status <= result_status_i;
        out_q.dw0 <= result_dw0_i;
        out_q.dw1 <= '0;
      end else if (out_take) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign cpl_valid_o = out_valid_q;
  assign cpl_o = out_q;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(cpl_stable_a, cpl_valid_o, cpl_ready_i, cpl_o)
  `HN_ASSERT(queue_level_a, 32'(count_q) <= AdmDepth)
  `HN_ASSERT(abort_count_a, 32'(aborts_q) <= MaxAbortCmds)
  `HN_ASSERT(abort_in_queue_a,
             32'(aborts_q) <= 32'(count_q) + 32'(running_i) + 32'(out_valid_q))
  `HN_ASSERT(pop_of_queued_a, pop_i |-> (count_q != '0))
  `HN_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `HN_ASSERT(cpl_known_a, cpl_valid_o |-> !$isunknown(cpl_o))
  `HN_COVER(abort_limit_cover_c, adm_valid_i && adm_ready_o && in_limit)

endmodule
