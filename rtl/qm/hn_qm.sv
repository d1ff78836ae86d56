// Queue management engine: I/O queue Create and Delete, Number of Queues and Abort.
module hn_qm
  import hn_pkg::*;
  import hn_qm_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input hn_ctrl_t          ctrl_i,
    input hn_fw_cfg_t        fw_cfg_i,
    input logic       [63:0] cmbmsc_i,

    input hn_part_t [NumFunctions-1:0] part_i,

    // admin commands from dispatch
    input  logic        adm_valid_i,
    output logic        adm_ready_o,
    input  hn_adm_cmd_t adm_i,

    // queue pipes
    output logic       sq_op_valid_o,
    input  logic       sq_op_ready_i,
    output hn_sq_op_t  sq_op_o,
    input  logic       sq_rsp_valid_i,
    input  hn_sq_rsp_t sq_rsp_i,
    output logic       cq_op_valid_o,
    input  logic       cq_op_ready_i,
    output hn_cq_op_t  cq_op_o,
    input  logic       cq_rsp_valid_i,
    input  hn_cq_rsp_t cq_rsp_i,

    // queue list reads
    output logic   ar_valid_o,
    input  logic   ar_ready_i,
    output hn_ax_t ar_o,
    input  logic   r_valid_i,
    output logic   r_ready_o,
    input  hn_r_t  r_i,

    // abort lookup in the tracker
    output logic          abort_valid_o,
    input  logic          abort_ready_i,
    output hn_abort_req_t abort_o,
    input  logic          abort_rsp_valid_i,
    input  hn_abort_rsp_t abort_rsp_i,

    // FTL control and acknowledgements
    output logic       ctl_valid_o,
    input  logic       ctl_ready_i,
    output hn_be_ctl_t ctl_o,
    input  logic       ack_valid_i,
    input  hn_be_rsp_t ack_i,

    // open claims of the SQ being deleted, in the fetch engine
    output logic [QidW-1:0] claim_qid_o,
    input  logic            claim_busy_i,

    // completions to the tracker
    output logic         cpl_valid_o,
    input  logic         cpl_ready_i,
    output hn_complete_t cpl_o,

    output logic idle_o
);
  `include "hn_assert.svh"

  typedef enum logic [4:0] {
    StIdle,
    StLoad,
    StCheck,
    StQuery,
    StVerdict,
    StWalk,
    StCreateCq,
    StCreateSq,
    StBind,
    StMarkDel,
    StCtl,
    StAckWait,
    StPollGap,
    StPoll,
    StDeleteSq,
    StUnbind,
    StDeleteCq,
    StDeleteCqGap,
    StAbortReq,
    StAbortWait,
    StCpl,
    StHalt
  } state_e;

  localparam logic [15:0] MaxQid = 16'(NumIoQueues - 1);  // zero-based allocation limit

  state_e state_q;
  state_e state_d;

  // ---------------------------------------------------------------------------
  // INPUT QUEUE AND COMPLETIONS
  // ---------------------------------------------------------------------------
  hn_qm_cmd_t cmd;
  logic cmd_pending;
  logic cpl_busy;
  logic result_valid;
  hn_status_t res_status_q;
  logic [31:0] res_dw0_q;

  // ---------------------------------------------------------------------------
  // COMMAND FIELDS
  // ---------------------------------------------------------------------------
  logic is_create_cq;
  logic is_create_sq;
  logic is_delete_sq;
  logic is_delete_cq;
  logic is_set;
  logic is_get;
  logic is_abort;
  logic [15:0] f_qid;
  logic [15:0] f_qsize;
  logic f_pc;
  logic f_ien;
  logic [15:0] f_iv;
  logic [1:0] f_qprio;
  logic [15:0] f_cqid;
  logic [15:0] f_nvmset;
  logic [2:0] f_sel;
  logic [15:0] f_nsqr;
  logic [15:0] f_ncqr;

  assign is_create_cq = (cmd.opcode == AdmCreateIoCq);
  assign is_create_sq = (cmd.opcode == AdmCreateIoSq);
  assign is_delete_sq = (cmd.opcode == AdmDeleteIoSq);
  assign is_delete_cq = (cmd.opcode == AdmDeleteIoCq);
  assign is_set = (cmd.opcode == AdmSetFeatures);
  assign is_get = (cmd.opcode == AdmGetFeatures);
  assign is_abort = (cmd.opcode == AdmAbort);

  assign f_qid = cmd.cdw10[15:0];
  assign f_qsize = cmd.cdw10[31:16];
  assign f_pc = cmd.cdw11[0];
  assign f_ien = cmd.cdw11[1];
  assign f_iv = cmd.cdw11[31:16];
  assign f_qprio = cmd.cdw11[2:1];
  assign f_cqid = cmd.cdw11[31:16];
  assign f_nvmset = cmd.cdw12;
  assign f_sel = cmd.cdw10[10:8];
  assign f_nsqr = cmd.cdw11[15:0];
  assign f_ncqr = cmd.cdw11[31:16];

  hn_qm_queue u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (ctrl_i.clear),
      .adm_valid_i    (adm_valid_i),
      .adm_ready_o    (adm_ready_o),
      .adm_i          (adm_i),
      .read_i         (state_q == StIdle),
      .pop_i          (state_q == StLoad),
      .cmd_o          (cmd),
      .pending_o      (cmd_pending),
      .running_i      (state_q != StIdle),
      .result_valid_i (result_valid),
      .result_status_i(res_status_q),
      .result_dw0_i   (res_dw0_q),
      .result_abort_i (is_abort),
      .busy_o         (cpl_busy),
      .cpl_valid_o    (cpl_valid_o),
      .cpl_ready_i    (cpl_ready_i),
      .cpl_o          (cpl_o)
  );

  // ---------------------------------------------------------------------------
  // ALLOCATION
  // ---------------------------------------------------------------------------
  logic [15:0] nsqa_q;
  logic [15:0] ncqa_q;
  logic [16:0] nsq_count_q;  // allocated queues, NSQA + 1
  logic [16:0] ncq_count_q;
  logic created_q;  // an I/O queue was created since the last reset

  // ---------------------------------------------------------------------------
  // CHECKS OF THE COMMAND
  // ---------------------------------------------------------------------------
  hn_qm_cmb_t cmb;
  logic in_cmb_q;
  logic qid_zero_q;
  logic qid_over_q;
  logic cqid_zero_q;
  logic cqid_over_q;
  logic abort_key_q;
  logic [PagesW-1:0] pages_q;
  logic [3:0] mps_q;
  hn_status_t verdict;
  logic verdict_fail;

  // ---------------------------------------------------------------------------
  // QUEUE PIPE REQUESTS
  // ---------------------------------------------------------------------------
  logic sq_launch;
  hn_sq_op_e sq_kind;
  logic [15:0] sq_qid;
  hn_sq_rsp_t sq_res_q;
  logic sq_busy;

  logic cq_launch;
  hn_cq_op_e cq_kind;
  logic [15:0] cq_qid;
  hn_cq_rsp_t cq_res_q;
  logic cq_busy;

  hn_qcreate_t create;

  always_comb begin
    create = '0;
    create.base = cmd.prp1;
    create.qsize = f_qsize;
    create.pc = f_pc;
    create.cmb = in_cmb_q;
    create.cqid = QidW'(f_cqid);
    create.qprio = f_qprio;
    create.nvmset = NvmSetW'(f_nvmset);
    create.vector = VecW'(f_iv);
    create.ien = f_ien;
  end

  hn_qm_req #(
      .op_t  (hn_sq_op_t),
      .rsp_t (hn_sq_rsp_t),
      .kind_t(hn_sq_op_e)
  ) u_sq_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .launch_i   (sq_launch),
      .kind_i     (sq_kind),
      .qid_i      (QidW'(sq_qid)),
      .create_i   (create),
      .op_valid_o (sq_op_valid_o),
      .op_ready_i (sq_op_ready_i),
      .op_o       (sq_op_o),
      .rsp_valid_i(sq_rsp_valid_i),
      .rsp_i      (sq_rsp_i),
      .busy_o     (sq_busy),
      .res_o      (sq_res_q)
  );

  hn_qm_req #(
      .op_t  (hn_cq_op_t),
      .rsp_t (hn_cq_rsp_t),
      .kind_t(hn_cq_op_e)
  ) u_cq_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .launch_i   (cq_launch),
      .kind_i     (cq_kind),
      .qid_i      (QidW'(cq_qid)),
      .create_i   (create),
      .op_valid_o (cq_op_valid_o),
      .op_ready_i (cq_op_ready_i),
      .op_o       (cq_op_o),
      .rsp_valid_i(cq_rsp_valid_i),
      .rsp_i      (cq_rsp_i),
      .busy_o     (cq_busy),
      .res_o      (cq_res_q)
  );

  hn_qm_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (ctrl_i),
      .nvm_sets_i    (fw_cfg_i.nvm_sets),
      .cmbmsc_i      (cmbmsc_i),
      .part_i        (part_i),
      .cmd_i         (cmd),
      .load_i        (state_q == StLoad),
      .check_i       (state_q == StCheck),
      .nsq_count_i   (nsq_count_q),
      .ncq_count_i   (ncq_count_q),
      .created_i     (created_q),
      .sq_res_i      (sq_res_q),
      .cq_res_i      (cq_res_q),
      .cmb_o         (cmb),
      .in_cmb_o      (in_cmb_q),
      .qid_zero_o    (qid_zero_q),
      .qid_over_o    (qid_over_q),
      .cqid_zero_o   (cqid_zero_q),
      .cqid_over_o   (cqid_over_q),
      .abort_key_o   (abort_key_q),
      .pages_o       (pages_q),
      .mps_o         (mps_q),
      .verdict_o     (verdict),
      .verdict_fail_o(verdict_fail)
  );

  // ---------------------------------------------------------------------------
  // LIST WALK
  // ---------------------------------------------------------------------------
  logic walk_start;
  logic walk_done;
  logic walk_err;
  hn_status_t walk_status;

  // Boot builds have CAP.CQR set, so every list queue fails before the walk.
  if (!CapCqr) begin : g_walk
    logic walk_busy;

    hn_qm_walk u_walk (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .start_i   (walk_start),
        .base_i    (cmd.prp1),
        .pages_i   (pages_q),
        .mps_i     (mps_q),
        .cmb_i     (cmb),
        .stop_i    (ctrl_i.data_abort),
        .busy_o    (walk_busy),
        .done_o    (walk_done),
        .err_o     (walk_err),
        .status_o  (walk_status),
        .ar_valid_o(ar_valid_o),
        .ar_ready_i(ar_ready_i),
        .ar_o      (ar_o),
        .r_valid_i (r_valid_i),
        .r_ready_o (r_ready_o),
        .r_i       (r_i)
    );

    `HN_ASSERT(walk_only_in_state_a, walk_busy |-> (state_q == StWalk))
  end else begin : g_no_walk
    logic unused_walk;
    assign unused_walk = ^{walk_start, ar_ready_i, r_valid_i, r_i, pages_q, mps_q};
    assign walk_done = 1'b0;
    assign walk_err = 1'b0;
    assign walk_status = '0;
    assign ar_valid_o = 1'b0;
    assign ar_o = '0;
    assign r_ready_o = rst_ni;
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  logic ack_seen_q;
  logic [QidW-1:0] del_cqid_q;  // CQ of the SQ being deleted
  logic [PollGapW-1:0] gap_q;
  logic abort_valid_q;
  logic ctl_valid_q;
  hn_be_ctl_t ctl_q;
  logic ctl_load;
  hn_be_ctl_t ctl_d;
  logic res_load;
  hn_status_t res_status_d;
  logic [31:0] res_dw0_d;
  logic set_alloc;
  logic set_created;
  logic stop;

  logic [15:0] nsqa_new;
  logic [15:0] ncqa_new;
  logic [31:0] get_dw0;

  assign stop = ctrl_i.data_abort;
  assign nsqa_new = (f_nsqr > MaxQid) ? MaxQid : f_nsqr;
  assign ncqa_new = (f_ncqr > MaxQid) ? MaxQid : f_ncqr;

  always_comb begin
    unique case (f_sel[1:0])
      2'b00:   get_dw0 = {ncqa_q, nsqa_q};
      2'b11:   get_dw0 = 32'h4;
      default: get_dw0 = {MaxQid, MaxQid};
    endcase
  end

  always_comb begin
    state_d = state_q;
    sq_launch = 1'b0;
    sq_kind = SqOpQuery;
    sq_qid = f_qid;
    cq_launch = 1'b0;
    cq_kind = CqOpQuery;
    cq_qid = f_qid;
    walk_start = 1'b0;
    ctl_load = 1'b0;
    ctl_d = '0;
    res_load = 1'b0;
    res_status_d = hn_status(SctGeneric, ScSuccess);
    res_dw0_d = '0;
    set_alloc = 1'b0;
    set_created = 1'b0;

    unique case (state_q)
      StIdle: if (cmd_pending && !stop) state_d = StLoad;

      StLoad: state_d = StCheck;

      // Existence queries run only for identifiers in range, the others fail earlier.
      StCheck: begin
        state_d = StQuery;
        if ((is_create_cq || is_delete_cq) && !qid_zero_q && !qid_over_q) cq_launch = 1'b1;
        if ((is_create_sq || is_delete_sq) && !qid_zero_q && !qid_over_q) sq_launch = 1'b1;
        if (is_create_sq && !cqid_zero_q && !cqid_over_q) begin
          cq_launch = 1'b1;
          cq_qid = f_cqid;
        end
        if (is_abort) begin
          res_load  = 1'b1;
          res_dw0_d = 32'h1;
          state_d   = abort_key_q ? StAbortReq : StCpl;
        end
      end

      StQuery: if (!sq_busy && !cq_busy) state_d = StVerdict;

      StVerdict: begin
        res_load = 1'b1;
        res_status_d = verdict;
        if (verdict_fail) begin
          state_d = StCpl;
        end else if (stop) begin
          state_d = StHalt;
        end else if (is_create_cq || is_create_sq) begin
          if (!f_pc) begin
            walk_start = 1'b1;
            state_d = StWalk;
          end else if (is_create_cq) begin
            cq_launch = 1'b1;
            cq_kind   = CqOpCreate;
            state_d   = StCreateCq;
          end else begin
            sq_launch = 1'b1;
            sq_kind   = SqOpCreate;
            state_d   = StCreateSq;
          end
        end else if (is_delete_sq) begin
          sq_launch = 1'b1;
          sq_kind   = SqOpMarkDel;
          state_d   = StMarkDel;
        end else if (is_delete_cq) begin
          cq_launch = 1'b1;
          cq_kind   = CqOpDelete;
          state_d   = StDeleteCq;
        end else if (is_set) begin
          set_alloc = 1'b1;
          res_dw0_d = {ncqa_new, nsqa_new};
          state_d   = StCpl;
        end else begin
          res_dw0_d = is_get ? get_dw0 : '0;
          state_d   = StCpl;
        end
      end

      StWalk: begin
        if (walk_done) begin
          if (stop) begin
            state_d = StHalt;
          end else if (walk_err) begin
            res_load = 1'b1;
            res_status_d = walk_status;
            state_d = StCpl;
          end else if (is_create_cq) begin
            cq_launch = 1'b1;
            cq_kind   = CqOpCreate;
            state_d   = StCreateCq;
          end else begin
            sq_launch = 1'b1;
            sq_kind   = SqOpCreate;
            state_d   = StCreateSq;
          end
        end
      end

      StCreateCq: begin
        if (!cq_busy) begin
          set_created = 1'b1;
          state_d = StCpl;
        end
      end

      StCreateSq: begin
        if (!sq_busy) begin
          set_created = 1'b1;
          cq_launch = 1'b1;
          cq_kind = CqOpBind;
          cq_qid = f_cqid;
          state_d = StBind;
        end
      end

      StBind: if (!cq_busy) state_d = StCpl;

      StMarkDel: begin
        if (!sq_busy) begin
          if (stop) begin
            state_d = StHalt;
          end else begin
            ctl_load = 1'b1;
            ctl_d.kind = CtlFlushSq;
            ctl_d.sqid = QidW'(f_qid);
            state_d = StCtl;
          end
        end
      end

      StCtl: if (ctl_ready_i) state_d = is_delete_sq ? StAckWait : StCpl;

      StAckWait: begin
        if (stop) state_d = StHalt;
        else if (ack_seen_q) state_d = StPollGap;
      end

      StPollGap: begin
        if (stop) begin
          state_d = StHalt;
        end else if (gap_q == '0) begin
          sq_launch = 1'b1;
          sq_kind   = SqOpQuery;
          state_d   = StPoll;
        end
      end

      StPoll: begin
        if (!sq_busy) begin
          if (stop) begin
            state_d = StHalt;
          end else if ((sq_res_q.outstanding == '0) && !claim_busy_i && !sq_res_q.walk_open) begin
            sq_launch = 1'b1;
            sq_kind   = SqOpDelete;
            state_d   = StDeleteSq;
          end else begin
            state_d = StPollGap;
          end
        end
      end

      StDeleteSq: begin
        if (!sq_busy) begin
          cq_launch = 1'b1;
          cq_kind = CqOpUnbind;
          cq_qid = 16'(del_cqid_q);
          state_d = StUnbind;
        end
      end

      StUnbind: if (!cq_busy) state_d = StCpl;

      // The CQ pipe refuses a Delete while a list read of the CQ is out
      StDeleteCq: begin
        if (!cq_busy) state_d = (cq_res_q.count != '0) ? StDeleteCqGap : StCpl;
      end

      StDeleteCqGap: begin
        if (stop) begin
          state_d = StHalt;
        end else if (gap_q == '0) begin
          cq_launch = 1'b1;
          cq_kind   = CqOpDelete;
          state_d   = StDeleteCq;
        end
      end

      StAbortReq: begin
        if (abort_ready_i) state_d = StAbortWait;
      end

      StAbortWait: begin
        if (abort_rsp_valid_i) begin
          if (abort_rsp_i.found && abort_rsp_i.at_ftl && !stop) begin
            ctl_load = 1'b1;
            ctl_d.kind = CtlAbort;
            ctl_d.tag = abort_rsp_i.tag;
            ctl_d.gen = abort_rsp_i.gen;
            state_d = StCtl;
          end else begin
            state_d = StCpl;
          end
        end
      end

      StCpl: begin
        if (stop) state_d = StHalt;
        else if (!cpl_busy) state_d = StIdle;
      end

      StHalt: state_d = StHalt;

      default: state_d = StHalt;
    endcase
  end

  assign result_valid = (state_q == StCpl) && !stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      res_status_q <= '0;
      res_dw0_q <= '0;
      ack_seen_q <= 1'b0;
      del_cqid_q <= '0;
      gap_q <= '0;
      abort_valid_q <= 1'b0;
      ctl_valid_q <= 1'b0;
      ctl_q <= '0;
      nsqa_q <= MaxQid;
      ncqa_q <= MaxQid;
      nsq_count_q <= 17'(NumIoQueues);
      ncq_count_q <= 17'(NumIoQueues);
      created_q <= 1'b0;
    end else if (ctrl_i.clear) begin
      state_q <= StIdle;
      ack_seen_q <= 1'b0;
      gap_q <= '0;
      abort_valid_q <= 1'b0;
      ctl_valid_q <= 1'b0;
      nsqa_q <= MaxQid;
      ncqa_q <= MaxQid;
      nsq_count_q <= 17'(NumIoQueues);
      ncq_count_q <= 17'(NumIoQueues);
      created_q <= 1'b0;
    end else begin
      state_q <= state_d;

      if (res_load) begin
        res_status_q <= res_status_d;
        res_dw0_q <= res_dw0_d;
      end

      // allocation
      if (set_alloc) begin
        nsqa_q <= nsqa_new;
        ncqa_q <= ncqa_new;
        nsq_count_q <= 17'(nsqa_new) + 17'd1;
        ncq_count_q <= 17'(ncqa_new) + 17'd1;
      end
      if (set_created) created_q <= 1'b1;

      // flush acknowledgement and poll spacing
      if (state_q == StVerdict) del_cqid_q <= sq_res_q.cqid;
      if (state_q == StMarkDel) ack_seen_q <= 1'b0;
      else if (ack_valid_i && (ack_i.kind == RspAck) && (ack_i.ack_kind == CtlFlushSq) &&
               (ack_i.ack_sqid == QidW'(f_qid)) && (state_q == StAckWait)) begin
        ack_seen_q <= 1'b1;
      end
      if ((state_q != StPollGap) && (state_q != StDeleteCqGap)) gap_q <= PollGapW'(PollGap);
      else if (gap_q != '0) gap_q <= gap_q - 1'b1;

      // abort lookup and control message
      if (state_q == StCheck && is_abort && abort_key_q) abort_valid_q <= 1'b1;
      else if (abort_ready_i) abort_valid_q <= 1'b0;
      if (ctl_load) begin
        ctl_valid_q <= 1'b1;
        ctl_q <= ctl_d;
      end else if (ctl_ready_i) begin
        ctl_valid_q <= 1'b0;
      end

    end
  end

  assign abort_valid_o = abort_valid_q;
  assign abort_o.sqid = QidW'(f_qid);
  assign claim_qid_o = QidW'(f_qid);
  assign abort_o.cid = cmd.cdw10[31:16];
  assign ctl_valid_o = ctl_valid_q;
  assign ctl_o = ctl_q;
  assign idle_o = ((state_q == StIdle) || (state_q == StHalt)) && !cpl_busy &&
      (!cmd_pending || stop);

  // Only some fields of the broadcasts and settings matter here
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, fw_cfg_i, ack_i, sq_qid, cq_qid, sq_res_q, cq_res_q, f_iv, f_nvmset,
                          f_sel, cmb};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(abort_stable_a, abort_valid_o, abort_ready_i, abort_o)
  `HN_ASSERT_STABLE(ctl_stable_a, ctl_valid_o, ctl_ready_i, ctl_o)
  `HN_ASSERT(abort_rsp_expected_a, abort_rsp_valid_i |-> (state_q == StAbortWait))
  `HN_ASSERT(
      opcode_routed_a,
      (state_q == StVerdict) |-> (is_create_cq || is_create_sq || is_delete_sq || is_delete_cq || is_set || is_get || is_abort))
  `HN_ASSERT(delete_without_claims_a,
             (state_q == StPoll) && (state_d == StDeleteSq) |-> !claim_busy_i)
  `HN_COVER(delete_walk_wait_c, (state_q == StPoll) && !sq_busy && sq_res_q.walk_open)
  `HN_COVER(delete_claim_wait_c,
            (state_q == StPoll) && !sq_busy && (sq_res_q.outstanding == '0) && claim_busy_i)
  `HN_COVER(delete_poll_cover_c, (state_q == StPoll) && !sq_busy && (sq_res_q.outstanding != '0))
  `HN_COVER(delete_cq_wait_c, (state_q == StDeleteCq) && !cq_busy && (cq_res_q.count != '0))

endmodule
