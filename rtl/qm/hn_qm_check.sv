// Command checks of the queue management engine, in the order of each command's table.
module hn_qm_check
  import hn_pkg::*;
  import hn_qm_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input hn_ctrl_t        ctrl_i,
    input logic     [ 5:0] nvm_sets_i,
    input logic     [63:0] cmbmsc_i,

    input hn_part_t [NumFunctions-1:0] part_i,

    input hn_qm_cmd_t        cmd_i,
    input logic              load_i,       // stage 1, the command has just been read
    input logic              check_i,      // stage 2
    input logic       [16:0] nsq_count_i,
    input logic       [16:0] ncq_count_i,
    input logic              created_i,
    input hn_sq_rsp_t        sq_res_i,     // existence queries
    input hn_cq_rsp_t        cq_res_i,

    output hn_qm_cmb_t              cmb_o,
    output logic                    in_cmb_o,
    output logic                    qid_zero_o,
    output logic                    qid_over_o,
    output logic                    cqid_zero_o,
    output logic                    cqid_over_o,
    output logic                    abort_key_o,
    output logic       [PagesW-1:0] pages_o,
    output logic       [       3:0] mps_o,
    output hn_status_t              verdict_o,
    output logic                    verdict_fail_o
);
  `include "hn_assert.svh"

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
  logic cq_side;  // QID names a CQ
  logic [15:0] f_qid;
  logic [15:0] f_qsize;
  logic f_pc;
  logic [15:0] f_iv;
  logic [15:0] f_cqid;
  logic [15:0] f_nvmset;
  logic f_sv;
  logic f_sel_rsvd;  // SEL values 100b to 111b
  logic [15:0] f_nsqr;
  logic [15:0] f_ncqr;

  assign is_create_cq = (cmd_i.opcode == AdmCreateIoCq);
  assign is_create_sq = (cmd_i.opcode == AdmCreateIoSq);
  assign is_delete_sq = (cmd_i.opcode == AdmDeleteIoSq);
  assign is_delete_cq = (cmd_i.opcode == AdmDeleteIoCq);
  assign is_set = (cmd_i.opcode == AdmSetFeatures);
  assign is_get = (cmd_i.opcode == AdmGetFeatures);
  assign is_abort = (cmd_i.opcode == AdmAbort);
  assign cq_side = is_create_cq || is_delete_cq;

  assign f_qid = cmd_i.cdw10[15:0];
  assign f_qsize = cmd_i.cdw10[31:16];
  assign f_pc = cmd_i.cdw11[0];
  assign f_iv = cmd_i.cdw11[31:16];
  assign f_cqid = cmd_i.cdw11[31:16];
  assign f_nvmset = cmd_i.cdw12;
  assign f_sv = cmd_i.cdw10[31];
  assign f_sel_rsvd = cmd_i.cdw10[10];
  assign f_nsqr = cmd_i.cdw11[15:0];
  assign f_ncqr = cmd_i.cdw11[31:16];

  // ---------------------------------------------------------------------------
  // CMB RANGE
  // ---------------------------------------------------------------------------
  hn_qm_cmb_t cmb;

  if (CmbEn) begin : g_cmb
    localparam int unsigned HiLowW = 24;
    localparam int unsigned HiHighW = 49 - HiLowW;

    hn_qm_cmb_t cmb_q;
    logic cbai;
    logic unused_cmbmsc;
    logic low_carry_q;
    logic [HiLowW-1:0] low_inc_q;
    logic [HiHighW-1:0] high_inc_q;
    logic [HiHighW-1:0] high_q;

    // CRE only gates register reads, the queue range follows CMSE
    assign unused_cmbmsc = ^{cmbmsc_i[11:2], cmbmsc_i[0]};

    // CBA + 32 KiB above 2^64 only for the last 32 KiB of the address space
    assign cbai = (&cmbmsc_i[63:15]) && (cmbmsc_i[14:12] != '0);

    // CBA + 32 KiB takes two cycles: both halves are incremented apart and the
    // low carry is registered with them. CMBMSC changes only by a register
    // write, long before a Create that could read the range.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_carry_q <= 1'b0;
        low_inc_q <= '0;
        high_inc_q <= '0;
        high_q <= '0;
      end else begin
        low_carry_q <= &cmb_q.hi[HiLowW-1:0];
        low_inc_q <= cmb_q.hi[HiLowW-1:0] + HiLowW'(1);
        high_inc_q <= cmb_q.hi[48:HiLowW] + HiHighW'(1);
        high_q <= cmb_q.hi[48:HiLowW];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmb_q <= '0;
      end else begin
        cmb_q.en <= cmbmsc_i[1] && !cbai;
        cmb_q.hi <= cmbmsc_i[63:15];
        cmb_q.hi_next <= {low_carry_q ? high_inc_q : high_q, low_inc_q};
        cmb_q.lo <= cmbmsc_i[14:12];
      end
    end
    assign cmb = cmb_q;
  end else begin : g_no_cmb
    logic unused_cmbmsc;
    assign unused_cmbmsc = ^cmbmsc_i;
    assign cmb = '0;
  end

  // ---------------------------------------------------------------------------
  // CHECK STAGE 1, FROM THE COMMAND
  // ---------------------------------------------------------------------------
  logic es_bad_q;
  logic qid_zero_q;
  logic qid_over_q;
  logic qsize_bad_q;
  logic cqr_bad_q;
  logic in_cmb_q;
  logic off_bad_q;
  logic iv_bad_q;
  logic cqid_zero_q;
  logic cqid_over_q;
  logic nvmset_bad_q;
  logic abort_key_q;
  logic [QBytesW-1:0] qbytes_q;
  logic [14:0] cmb_off_q;
  logic [PageMaskW-1:0] pmask_q;
  logic [3:0] mps_q;

  logic [2:0] es_now;
  logic es_ok_now;

  always_comb begin
    if (cq_side) begin
      es_now = ctrl_i.iocqes[2:0];
      es_ok_now = (ctrl_i.iocqes >= CqesMin) && (ctrl_i.iocqes <= CqesMax);
    end else begin
      es_now = ctrl_i.iosqes[2:0];
      es_ok_now = (ctrl_i.iosqes >= SqesMin) && (ctrl_i.iosqes <= SqesMax);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      es_bad_q <= 1'b0;
      qid_zero_q <= 1'b0;
      qid_over_q <= 1'b0;
      qsize_bad_q <= 1'b0;
      cqr_bad_q <= 1'b0;
      in_cmb_q <= 1'b0;
      off_bad_q <= 1'b0;
      iv_bad_q <= 1'b0;
      cqid_zero_q <= 1'b0;
      cqid_over_q <= 1'b0;
      nvmset_bad_q <= 1'b0;
      abort_key_q <= 1'b0;
      qbytes_q <= '0;
      cmb_off_q <= '0;
      pmask_q <= '0;
      mps_q <= '0;
    end else if (load_i) begin
      es_bad_q <= !es_ok_now;
      qid_zero_q <= (f_qid == '0);
      qid_over_q <= cq_side ? (17'(f_qid) > ncq_count_i) : (17'(f_qid) > nsq_count_i);
      // CAP.MQES is FFFFh, so only the zero size can fail here
      qsize_bad_q <= (f_qsize == '0);
      cqr_bad_q <= !f_pc && CapCqr;
      in_cmb_q <= CmbEn && hn_qm_in_cmb(cmb, cmd_i.prp1[63:12]);
      off_bad_q <= |(cmd_i.prp1[PageMaskW-1:0] & hn_qm_page_mask(ctrl_i.mps));
      iv_bad_q <= (32'(f_iv) >= NumVectors);
      cqid_zero_q <= (f_cqid == '0);
      cqid_over_q <= (17'(f_cqid) > ncq_count_i);
      nvmset_bad_q <= NvmSetEn && (f_nvmset != '0) && (f_nvmset > 16'(nvm_sets_i));
      abort_key_q <= (f_qid != '0) && (32'(f_qid) <= NumIoQueues);
      qbytes_q <= QBytesW'({1'b0, f_qsize} + 17'd1) << es_now;
      cmb_off_q <= {cmd_i.prp1[14:12] - cmb.lo, cmd_i.prp1[11:0]};
      pmask_q <= hn_qm_page_mask(ctrl_i.mps);
      mps_q <= ctrl_i.mps;
    end
  end

  // ---------------------------------------------------------------------------
  // VECTORS OF THE FUNCTION
  // ---------------------------------------------------------------------------
  logic iv_fn_bad_q;

  if (SriovEn) begin : g_fn_vectors
    logic [PartCountW-1:0] fn_vectors_q;

    // NV of the command's function is taken at load and compared at check, so the
    // partition table's wires and the compare fall in separate cycles. An entry
    // changes only while its function is disabled, long before its commands.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fn_vectors_q <= '0;
        iv_fn_bad_q  <= 1'b0;
      end else begin
        if (load_i) fn_vectors_q <= part_i[cmd_i.fn].num_vec;
        if (check_i) iv_fn_bad_q <= (17'(f_iv) >= 17'(fn_vectors_q));
      end
    end
  end else begin : g_no_fn_vectors
    logic unused_part;
    assign unused_part = ^part_i;
    assign iv_fn_bad_q = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // CHECK STAGE 2, SIZES
  // ---------------------------------------------------------------------------
  logic fit_bad_q;
  logic [PagesW-1:0] pages_q;
  logic [QBytesW:0] qbytes_round;

  assign qbytes_round = {1'b0, qbytes_q} + (QBytesW + 1)'(pmask_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_bad_q <= 1'b0;
      pages_q   <= '0;
    end else if (check_i) begin
      fit_bad_q <= ((QBytesW + 1)'(cmb_off_q) + (QBytesW + 1)'(qbytes_q)) >
          (QBytesW + 1)'(CmbBytes);
      pages_q <= PagesW'(qbytes_round >> (5'd12 + 5'(mps_q)));
    end
  end

  // ---------------------------------------------------------------------------
  // VERDICT
  // ---------------------------------------------------------------------------
  hn_status_t verdict;

  always_comb begin
    verdict = hn_status(SctGeneric, ScSuccess);
    if (is_create_cq) begin
      if (es_bad_q) verdict = hn_status(SctCmdSpecific, ScInvalidQSize);
      else if (qid_zero_q || qid_over_q || cq_res_i.ok) begin
        verdict = hn_status(SctCmdSpecific, ScInvalidQid);
      end else if (qsize_bad_q) verdict = hn_status(SctCmdSpecific, ScInvalidQSize);
      else if (cqr_bad_q) verdict = hn_status(SctGeneric, ScInvalidField);
      else if (in_cmb_q && (!f_pc || fit_bad_q)) verdict = hn_status(SctGeneric, ScInvalidCmbUse);
      else if (off_bad_q) verdict = hn_status(SctGeneric, ScPrpOffsetInvalid);
      else if (iv_bad_q || iv_fn_bad_q) verdict = hn_status(SctCmdSpecific, ScInvalidVector);
    end else if (is_create_sq) begin
      if (es_bad_q) verdict = hn_status(SctCmdSpecific, ScInvalidQSize);
      else if (qid_zero_q || qid_over_q || sq_res_i.ok) begin
        verdict = hn_status(SctCmdSpecific, ScInvalidQid);
      end else if (qsize_bad_q) verdict = hn_status(SctCmdSpecific, ScInvalidQSize);
      else if (cqr_bad_q) verdict = hn_status(SctGeneric, ScInvalidField);
      else if (in_cmb_q && (!f_pc || fit_bad_q)) verdict = hn_status(SctGeneric, ScInvalidCmbUse);
      else if (off_bad_q) verdict = hn_status(SctGeneric, ScPrpOffsetInvalid);
      else if (cqid_zero_q || cqid_over_q) verdict = hn_status(SctCmdSpecific, ScInvalidQid);
      else if (!cq_res_i.ok) verdict = hn_status(SctCmdSpecific, ScCqInvalid);
      else if (nvmset_bad_q) verdict = hn_status(SctGeneric, ScInvalidField);
    end else if (is_delete_sq) begin
      if (qid_zero_q || qid_over_q || !sq_res_i.ok || sq_res_i.deleting) begin
        verdict = hn_status(SctCmdSpecific, ScInvalidQid);
      end
    end else if (is_delete_cq) begin
      if (qid_zero_q || qid_over_q || !cq_res_i.ok) begin
        verdict = hn_status(SctCmdSpecific, ScInvalidQid);
      end else if (cq_res_i.count != '0) begin
        verdict = hn_status(SctCmdSpecific, ScInvalidQDeletion);
      end
    end else if (is_set) begin
      if (f_sv) verdict = hn_status(SctCmdSpecific, ScFeatureNotSaveable);
      else if (created_i) verdict = hn_status(SctGeneric, ScCmdSeqError);
      else if ((f_nsqr == 16'hFFFF) || (f_ncqr == 16'hFFFF)) begin
        verdict = hn_status(SctGeneric, ScInvalidField);
      end
    end else if (is_get) begin
      if (f_sel_rsvd) verdict = hn_status(SctGeneric, ScInvalidField);
    end else if (!is_abort) begin
      verdict = hn_status(SctGeneric, ScInvalidOpcode);
    end
  end

  assign verdict_o = verdict;
  assign verdict_fail_o = (verdict.sc != ScSuccess) || (verdict.sct != SctGeneric);

  assign cmb_o = cmb;
  assign in_cmb_o = in_cmb_q;
  assign qid_zero_o = qid_zero_q;
  assign qid_over_o = qid_over_q;
  assign cqid_zero_o = cqid_zero_q;
  assign cqid_over_o = cqid_over_q;
  assign abort_key_o = abort_key_q;
  assign pages_o = pages_q;
  assign mps_o = mps_q;

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, sq_res_i, cq_res_i, cmd_i};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(one_stage_a, !(load_i && check_i))
  `HN_ASSERT(pages_nonzero_a, check_i |=> (pages_q != '0) || qsize_bad_q || es_bad_q)
  `HN_ASSERT_KNOWN(verdict_known_a, verdict_fail_o)

endmodule
