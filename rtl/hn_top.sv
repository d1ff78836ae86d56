// NVMe host-interface controller, from the PCIe transaction layer to the FTL.
module hn_top
  import hn_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,

    // BAR0 subordinate
    input  logic [SAxiIdW-1:0]   s_axi_awid_i,
    input  logic [SAxiAddrW-1:0] s_axi_awaddr_i,
    input  logic [AxiLenW-1:0]   s_axi_awlen_i,
    input  logic [2:0]           s_axi_awsize_i,
    input  logic [1:0]           s_axi_awburst_i,
    input  hn_fn_t               s_axi_awuser_i,
    input  logic                 s_axi_awvalid_i,
    output logic                 s_axi_awready_o,
    input  logic [SAxiDataW-1:0] s_axi_wdata_i,
    input  logic [SAxiStrbW-1:0] s_axi_wstrb_i,
    input  logic                 s_axi_wlast_i,
    input  logic                 s_axi_wvalid_i,
    output logic                 s_axi_wready_o,
    output logic [SAxiIdW-1:0]   s_axi_bid_o,
    output logic [1:0]           s_axi_bresp_o,
    output logic                 s_axi_bvalid_o,
    input  logic                 s_axi_bready_i,
    input  logic [SAxiIdW-1:0]   s_axi_arid_i,
    input  logic [SAxiAddrW-1:0] s_axi_araddr_i,
    input  logic [AxiLenW-1:0]   s_axi_arlen_i,
    input  logic [2:0]           s_axi_arsize_i,
    input  logic [1:0]           s_axi_arburst_i,
    input  hn_fn_t               s_axi_aruser_i,
    input  logic                 s_axi_arvalid_i,
    output logic                 s_axi_arready_o,
    output logic [SAxiIdW-1:0]   s_axi_rid_o,
    output logic [SAxiDataW-1:0] s_axi_rdata_o,
    output logic [1:0]           s_axi_rresp_o,
    output logic                 s_axi_rlast_o,
    output logic                 s_axi_rvalid_o,
    input  logic                 s_axi_rready_i,

    // Host memory manager
    output logic [MAxiIdW-1:0]   m_axi_awid_o,
    output logic [MAxiAddrW-1:0] m_axi_awaddr_o,
    output logic [AxiLenW-1:0]   m_axi_awlen_o,
    output logic [2:0]           m_axi_awsize_o,
    output logic [1:0]           m_axi_awburst_o,
    output hn_fn_t               m_axi_awuser_o,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    output logic [MAxiDataW-1:0] m_axi_wdata_o,
    output logic [MAxiStrbW-1:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    input  logic [MAxiIdW-1:0]   m_axi_bid_i,
    input  logic [1:0]           m_axi_bresp_i,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    output logic [MAxiIdW-1:0]   m_axi_arid_o,
    output logic [MAxiAddrW-1:0] m_axi_araddr_o,
    output logic [AxiLenW-1:0]   m_axi_arlen_o,
    output logic [2:0]           m_axi_arsize_o,
    output logic [1:0]           m_axi_arburst_o,
    output hn_fn_t               m_axi_aruser_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    input  logic [MAxiIdW-1:0]   m_axi_rid_i,
    input  logic [MAxiDataW-1:0] m_axi_rdata_i,
    input  logic [1:0]           m_axi_rresp_i,
    input  logic                 m_axi_rlast_i,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,

    // MSI-X
    output logic                 msix_valid_o,
    input  logic                 msix_ready_i,
    output logic [63:0]          msix_addr_o,
    output logic [31:0]          msix_data_o,
    output hn_fn_t               msix_fn_o,
    input  logic [NumFunctions-1:0] cfg_msix_enable_i,
    input  logic [NumFunctions-1:0] cfg_msix_mask_i,
    input  logic [NumFunctions-1:0] cfg_flr_i,
    output logic [NumFunctions-1:0] cfg_flr_done_o,

    // FTL
    output logic                 be_cmd_valid_o,
    input  logic                 be_cmd_ready_i,
    output hn_be_cmd_t           be_cmd_o,
    input  logic                 be_rsp_valid_i,
    output logic                 be_rsp_ready_o,
    input  hn_be_rsp_t           be_rsp_i,
    output logic                 be_done_valid_o,
    input  logic                 be_done_ready_i,
    output hn_be_done_t          be_done_o,
    output logic                 be_ctl_valid_o,
    input  logic                 be_ctl_ready_i,
    output hn_be_ctl_t           be_ctl_o,
    input  logic                 be_buf_req_valid_i,
    output logic                 be_buf_req_ready_o,
    input  hn_buf_req_t          be_buf_req_i,
    output logic                 be_buf_rsp_valid_o,
    output hn_buf_rsp_t          be_buf_rsp_o,

    // Firmware
    input  logic                 fw_apb_psel_i,
    input  logic                 fw_apb_penable_i,
    input  logic                 fw_apb_pwrite_i,
    input  logic [ApbAddrW-1:0]  fw_apb_paddr_i,
    input  logic [ApbDataW-1:0]  fw_apb_pwdata_i,
    input  logic [3:0]           fw_apb_pstrb_i,
    output logic [ApbDataW-1:0]  fw_apb_prdata_o,
    output logic                 fw_apb_pready_o,
    output logic                 fw_apb_pslverr_o,
    output logic                 fw_irq_o
);
  `include "hn_assert.svh"

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic rst_n;

  hn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // NETS
  // ---------------------------------------------------------------------------
  hn_ctrl_t ctrl;
  hn_fw_cfg_t fw_cfg;
  hn_cc_t cc;
  logic cc_write;
  hn_aqa_t aqa;
  logic [63:0] asq;
  logic [63:0] acq;
  logic [63:0] cmbmsc;
  hn_csts_t csts;

  // doorbells
  logic db_valid;
  logic db_ready;
  hn_db_t db;

  // register windows
  logic msix_win_req_valid;
  logic msix_win_req_ready;
  hn_win_req_t msix_win_req;
  logic msix_win_rsp_valid;
  hn_win_rsp_t msix_win_rsp;
  logic cmb_win_req_valid;
  logic cmb_win_req_ready;
  hn_win_req_t cmb_win_req;
  logic cmb_win_rsp_valid;
  hn_win_rsp_t cmb_win_rsp;

  // queue pipes
  logic [NumSqClients-1:0] sq_op_valid;
  logic [NumSqClients-1:0] sq_op_ready;
  hn_sq_op_t [NumSqClients-1:0] sq_op;
  logic sq_rsp_valid;
  hn_sq_rsp_t sq_rsp;
  logic [NumCqClients-1:0] cq_op_valid;
  logic [NumCqClients-1:0] cq_op_ready;
  hn_cq_op_t [NumCqClients-1:0] cq_op;
  logic cq_rsp_valid;
  hn_cq_rsp_t cq_rsp;
  logic [NumQueues-1:0] sq_elig;
  logic [NumQueues-1:0][1:0] sq_prio;

  // arbitration
  logic [QidW-1:0] claim_probe_qid;
  logic claim_probe_busy;
  logic pick_valid;
  logic pick_ready;
  hn_pick_t pick;
  logic refund_valid;
  hn_refund_t refund;

  // tags and records
  logic io_tag_valid;
  logic io_tag_ready;
  hn_tag_t io_tag;
  logic adm_tag_valid;
  logic adm_tag_ready;
  hn_tag_t adm_tag;
  logic [TagW:0] io_tags_free;
  logic [TagW:0] adm_tags_free;
  logic trk_wr_valid;
  logic trk_wr_ready;
  hn_trk_wr_t trk_wr;

  // dispatch
  logic cmd_valid;
  logic cmd_ready;
  hn_be_cmd_t cmd;
  logic mbx_valid;
  logic mbx_ready;
  hn_be_cmd_t mbx;
  logic adm_valid;
  logic adm_ready;
  hn_adm_cmd_t adm;
  logic disp_cpl_valid;
  logic disp_cpl_ready;
  hn_complete_t disp_cpl;
  logic cmd_drained;

  // FTL responses
  logic data_valid;
  logic data_ready;
  hn_data_req_t data;
  logic ftl_cpl_valid;
  logic ftl_cpl_ready;
  hn_complete_t ftl_cpl;
  logic ftl_cpl_fw;
  logic done_valid;
  logic done_ready;
  hn_be_done_t done;
  logic done_fw;
  logic ack_valid;
  hn_be_rsp_t ack;

  // control messages
  logic qm_ctl_valid;
  logic qm_ctl_ready;
  hn_be_ctl_t qm_ctl;
  logic rst_ctl_valid;
  logic rst_ctl_ready;
  hn_be_ctl_t rst_ctl;
  logic fw_rst_event;
  logic fw_rst_ack;

  // admin
  logic qm_cpl_valid;
  logic qm_cpl_ready;
  hn_complete_t qm_cpl;
  logic abort_valid;
  logic abort_ready;
  hn_abort_req_t abort_req;
  logic abort_rsp_valid;
  hn_abort_rsp_t abort_rsp;

  // data path
  logic xfer_valid;
  logic xfer_ready;
  hn_xfer_t xfer;
  logic prp_xfer_valid;
  logic prp_xfer_ready;
  hn_xfer_t prp_xfer;
  logic hint_valid;
  hn_xfer_t hint;
  logic desc_valid;
  logic desc_ready;
  hn_desc_t desc;
  logic dma_done_valid;
  logic dma_done_ready;
  hn_data_done_t dma_done;
  logic dma_land_valid;
  logic [PiSlotW-1:0] dma_land_slot;
  logic [BufLineW:0] dma_land_line;
  logic ddone_valid;
  logic ddone_ready;
  hn_data_done_t ddone;
  logic fill_valid;
  logic fill_ready;
  hn_buf_req_t fill;
  logic drain_valid;
  logic drain_ready;
  hn_buf_req_t drain;
  logic drain_rsp_valid;
  hn_buf_rsp_t drain_rsp;
  logic ext_valid;
  logic ext_ready;
  hn_buf_req_t ext;
  logic ext_rsp_valid;
  hn_buf_rsp_t ext_rsp;
  logic pi_tb_valid;
  logic pi_tb_ready;
  hn_buf_req_t pi_tb;
  logic pi_tb_rsp_valid;
  hn_buf_rsp_t pi_tb_rsp;
  logic pi_fb_valid;
  logic pi_fb_ready;
  hn_buf_req_t pi_fb;
  logic pi_fb_rsp_valid;
  hn_buf_rsp_t pi_fb_rsp;
  hn_ns_fmt_t [NumNsFormats-1:0] ns_fmt;

  // completions
  logic cpl_req_valid;
  logic cpl_req_ready;
  hn_cpl_req_t cpl_req;
  logic free_valid;
  logic free_ready;
  logic [TagW-1:0] free_tag;
  logic irq_valid;
  logic irq_ready;
  hn_irq_req_t irq;
  logic vec_cfg_valid;
  hn_vec_cfg_t vec_cfg;
  logic [TagW:0] active_cmds;
  logic [TagW:0] page_parked;

  // manager port clients
  logic [NumArClients-1:0] ar_valid;
  logic [NumArClients-1:0] ar_ready;
  hn_ax_t [NumArClients-1:0] ar;
  logic [NumArClients-1:0] r_valid;
  logic [NumArClients-1:0] r_ready;
  hn_r_t r;
  logic [NumAwClients-1:0] aw_valid;
  logic [NumAwClients-1:0] aw_ready;
  hn_ax_t [NumAwClients-1:0] aw;
  logic [NumAwClients-1:0] w_valid;
  logic [NumAwClients-1:0] w_ready;
  hn_w_t [NumAwClients-1:0] w;
  logic [NumAwClients-1:0] b_valid;
  logic [NumAwClients-1:0] b_ready;
  hn_b_t b;
  hn_stamp_t b_stamp;
  hn_stamp_t stamp;

  // CMB side of the manager port
  logic cmb_ar_valid;
  logic cmb_ar_ready;
  hn_ax_t cmb_ar;
  logic cmb_r_valid;
  logic cmb_r_ready;
  hn_r_t cmb_r;
  logic cmb_aw_valid;
  logic cmb_aw_ready;
  hn_ax_t cmb_aw;
  logic cmb_w_valid;
  logic cmb_w_ready;
  hn_w_t cmb_w;
  logic cmb_b_valid;
  logic cmb_b_ready;
  hn_b_t cmb_b;

  // events, faults and idle
  logic [NumEvtSrc-1:0] evt_valid;
  logic [NumEvtSrc-1:0] evt_ready;
  hn_event_t [NumEvtSrc-1:0] evt;
  logic [NumFatal-1:0] fatal;
  logic [NumAxiFatal-1:0][1:0] fatal_resp;
  logic [NumIdle-1:0] idle;
  logic fetch_quiet;

  // functions
  hn_part_t [NumFunctions-1:0] part;
  logic [NumFunctions-1:0] fn_enabled;
  hn_cc_t [NumFunctions-1:0] fn_cc;
  hn_fn_t msix_win_fn;
  hn_fn_cfg_t [NumFunctions-1:0] fn_cfg;
  logic vinit_valid;
  logic vinit_ready;
  hn_vinit_t vinit;
  logic vinit_busy;
  logic [NumFunctions-1:0] fn_in_reset;
  hn_fn_t fw_rst_fn;
  logic fw_rst_flr;

  // ---------------------------------------------------------------------------
  // REGISTERS AND RESET CONTROL
  // ---------------------------------------------------------------------------
  hn_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .s_axi_awid_i       (s_axi_awid_i),
      .s_axi_awaddr_i     (s_axi_awaddr_i),
      .s_axi_awlen_i      (s_axi_awlen_i),
      .s_axi_awsize_i     (s_axi_awsize_i),
      .s_axi_awburst_i    (s_axi_awburst_i),
      .s_axi_awuser_i     (s_axi_awuser_i),
      .s_axi_awvalid_i    (s_axi_awvalid_i),
      .s_axi_awready_o    (s_axi_awready_o),
      .s_axi_wdata_i      (s_axi_wdata_i),
      .s_axi_wstrb_i      (s_axi_wstrb_i),
      .s_axi_wlast_i      (s_axi_wlast_i),
      .s_axi_wvalid_i     (s_axi_wvalid_i),
      .s_axi_wready_o     (s_axi_wready_o),
      .s_axi_bid_o        (s_axi_bid_o),
      .s_axi_bresp_o      (s_axi_bresp_o),
      .s_axi_bvalid_o     (s_axi_bvalid_o),
      .s_axi_bready_i     (s_axi_bready_i),
      .s_axi_arid_i       (s_axi_arid_i),
      .s_axi_araddr_i     (s_axi_araddr_i),
      .s_axi_arlen_i      (s_axi_arlen_i),
      .s_axi_arsize_i     (s_axi_arsize_i),
      .s_axi_arburst_i    (s_axi_arburst_i),
      .s_axi_aruser_i     (s_axi_aruser_i),
      .s_axi_arvalid_i    (s_axi_arvalid_i),
      .s_axi_arready_o    (s_axi_arready_o),
      .s_axi_rid_o        (s_axi_rid_o),
      .s_axi_rdata_o      (s_axi_rdata_o),
      .s_axi_rresp_o      (s_axi_rresp_o),
      .s_axi_rlast_o      (s_axi_rlast_o),
      .s_axi_rvalid_o     (s_axi_rvalid_o),
      .s_axi_rready_i     (s_axi_rready_i),
      .csts_i             (csts),
      .cc_o               (cc),
      .cc_write_o         (cc_write),
      .aqa_o              (aqa),
      .asq_o              (asq),
      .acq_o              (acq),
      .cmbmsc_o           (cmbmsc),
      .part_i             (part),
      .fn_enabled_o       (fn_enabled),
      .fn_cc_o            (fn_cc),
      .evt_valid_o        (evt_valid[EvtSrcRegs]),
      .evt_ready_i        (evt_ready[EvtSrcRegs]),
      .evt_o              (evt[EvtSrcRegs]),
      .db_valid_o         (db_valid),
      .db_ready_i         (db_ready),
      .db_o               (db),
      .msix_req_valid_o   (msix_win_req_valid),
      .msix_req_ready_i   (msix_win_req_ready),
      .msix_req_o         (msix_win_req),
      .msix_req_fn_o      (msix_win_fn),
      .msix_rsp_valid_i   (msix_win_rsp_valid),
      .msix_rsp_i         (msix_win_rsp),
      .cmb_req_valid_o    (cmb_win_req_valid),
      .cmb_req_ready_i    (cmb_win_req_ready),
      .cmb_req_o          (cmb_win_req),
      .cmb_rsp_valid_i    (cmb_win_rsp_valid),
      .cmb_rsp_i          (cmb_win_rsp)
  );

  hn_rst u_rst (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cc_i         (cc),
      .cc_write_i   (cc_write),
      .aqa_i        (aqa),
      .asq_i        (asq),
      .acq_i        (acq),
      .part_i       (part[0]),
      .csts_o       (csts),
      .ctrl_o       (ctrl),
      .sq_op_valid_o(sq_op_valid[SqClRst]),
      .sq_op_ready_i(sq_op_ready[SqClRst]),
      .sq_op_o      (sq_op[SqClRst]),
      .sq_rsp_valid_i(sq_rsp_valid),
      .sq_rsp_i     (sq_rsp),
      .cq_op_valid_o(cq_op_valid[CqClRst]),
      .cq_op_ready_i(cq_op_ready[CqClRst]),
      .cq_op_o      (cq_op[CqClRst]),
      .cq_rsp_valid_i(cq_rsp_valid),
      .cq_rsp_i     (cq_rsp),
      .ctl_valid_o  (rst_ctl_valid),
      .ctl_ready_i  (rst_ctl_ready),
      .ctl_o        (rst_ctl),
      .ack_valid_i  (ack_valid),
      .ack_i        (ack),
      .fw_rst_event_o(fw_rst_event),
      .fw_rst_ack_i (fw_rst_ack),
      .cmd_drained_i(cmd_drained),
      .active_cmds_i(active_cmds),
      .page_parked_i(page_parked),
      .idle_i       (idle),
      .fetch_quiet_i(fetch_quiet),
      .fatal_i      (fatal),
      .fatal_resp_i (fatal_resp),
      .evt_valid_o  (evt_valid[EvtSrcRst]),
      .evt_ready_i  (evt_ready[EvtSrcRst]),
      .evt_o        (evt[EvtSrcRst])
  );

  // ---------------------------------------------------------------------------
  // QUEUES, ARBITRATION AND FETCH
  // ---------------------------------------------------------------------------
  hn_qctx u_qctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .ctrl_i       (ctrl),
      .db_valid_i   (db_valid),
      .db_ready_o   (db_ready),
      .db_i         (db),
      .sq_op_valid_i(sq_op_valid),
      .sq_op_ready_o(sq_op_ready),
      .sq_op_i      (sq_op),
      .sq_rsp_valid_o(sq_rsp_valid),
      .sq_rsp_o     (sq_rsp),
      .cq_op_valid_i(cq_op_valid),
      .cq_op_ready_o(cq_op_ready),
      .cq_op_i      (cq_op),
      .cq_rsp_valid_o(cq_rsp_valid),
      .cq_rsp_o     (cq_rsp),
      .sq_elig_o    (sq_elig),
      .sq_prio_o    (sq_prio),
      .ar_valid_o   (ar_valid[ArPage]),
      .ar_ready_i   (ar_ready[ArPage]),
      .ar_o         (ar[ArPage]),
      .r_valid_i    (r_valid[ArPage]),
      .r_ready_o    (r_ready[ArPage]),
      .r_i          (r),
      .evt_valid_o  (evt_valid[EvtSrcQctx]),
      .evt_ready_i  (evt_ready[EvtSrcQctx]),
      .evt_o        (evt[EvtSrcQctx]),
      .fatal_o      (fatal[FatalQctx]),
      .fatal_resp_o (fatal_resp[FatalQctx]),
      .idle_o       (idle[IdleQctx])
  );

  hn_arb u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .ctrl_i        (ctrl),
      .fw_cfg_i      (fw_cfg),
      .sq_elig_i     (sq_elig),
      .sq_prio_i     (sq_prio),
      .pick_valid_o  (pick_valid),
      .pick_ready_i  (pick_ready),
      .pick_o        (pick),
      .refund_valid_i(refund_valid),
      .refund_i      (refund),
      .sq_rsp_valid_i(sq_rsp_valid),
      .sq_rsp_i      (sq_rsp),
      .cq_rsp_valid_i(cq_rsp_valid),
      .cq_rsp_i      (cq_rsp)
  );

  hn_fetch u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .ctrl_i        (ctrl),
      .ns_fmt_i      (ns_fmt),
      .pick_valid_i  (pick_valid),
      .pick_ready_o  (pick_ready),
      .pick_i        (pick),
      .refund_valid_o(refund_valid),
      .refund_o      (refund),
      .sq_op_valid_o (sq_op_valid[SqClFetch]),
      .sq_op_ready_i (sq_op_ready[SqClFetch]),
      .sq_op_o       (sq_op[SqClFetch]),
      .sq_rsp_valid_i(sq_rsp_valid),
      .sq_rsp_i      (sq_rsp),
      .cq_op_valid_o (cq_op_valid[CqClFetch]),
      .cq_op_ready_i (cq_op_ready[CqClFetch]),
      .cq_op_o       (cq_op[CqClFetch]),
      .cq_rsp_valid_i(cq_rsp_valid),
      .cq_rsp_i      (cq_rsp),
      .ar_valid_o    (ar_valid[ArFetch]),
      .ar_ready_i    (ar_ready[ArFetch]),
      .ar_o          (ar[ArFetch]),
      .r_valid_i     (r_valid[ArFetch]),
      .r_ready_o     (r_ready[ArFetch]),
      .r_i           (r),
      .io_tag_valid_i(io_tag_valid),
      .io_tag_ready_o(io_tag_ready),
      .io_tag_i      (io_tag),
      .adm_tag_valid_i(adm_tag_valid),
      .adm_tag_ready_o(adm_tag_ready),
      .adm_tag_i     (adm_tag),
      .io_tags_free_i(io_tags_free),
      .adm_tags_free_i(adm_tags_free),
      .trk_wr_valid_o(trk_wr_valid),
      .trk_wr_ready_i(trk_wr_ready),
      .trk_wr_o      (trk_wr),
      .cmd_valid_o   (cmd_valid),
      .cmd_ready_i   (cmd_ready),
      .cmd_o         (cmd),
      .adm_valid_o   (adm_valid),
      .adm_ready_i   (adm_ready),
      .adm_o         (adm),
      .mbx_valid_o   (mbx_valid),
      .mbx_ready_i   (mbx_ready),
      .mbx_o         (mbx),
      .cpl_valid_o   (disp_cpl_valid),
      .cpl_ready_i   (disp_cpl_ready),
      .cpl_o         (disp_cpl),
      .probe_qid_i   (claim_probe_qid),
      .probe_busy_o  (claim_probe_busy),
      .fatal_o       (fatal[FatalFetch]),
      .fatal_resp_o  (fatal_resp[FatalFetch]),
      .ar_quiet_o    (fetch_quiet),
      .idle_o        (idle[IdleFetch])
  );

  // ---------------------------------------------------------------------------
  // TRACKER AND ADMIN
  // ---------------------------------------------------------------------------
  hn_trk u_trk (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .io_tag_valid_o   (io_tag_valid),
      .io_tag_ready_i   (io_tag_ready),
      .io_tag_o         (io_tag),
      .adm_tag_valid_o  (adm_tag_valid),
      .adm_tag_ready_i  (adm_tag_ready),
      .adm_tag_o        (adm_tag),
      .io_tags_free_o   (io_tags_free),
      .adm_tags_free_o  (adm_tags_free),
      .rec_wr_valid_i   (trk_wr_valid),
      .rec_wr_ready_o   (trk_wr_ready),
      .rec_wr_i         (trk_wr),
      .data_valid_i     (data_valid),
      .data_ready_o     (data_ready),
      .data_i           (data),
      .xfer_valid_o     (xfer_valid),
      .xfer_ready_i     (xfer_ready),
      .xfer_o           (xfer),
      .hint_valid_o     (hint_valid),
      .hint_o           (hint),
      .ddone_valid_i    (ddone_valid),
      .ddone_ready_o    (ddone_ready),
      .ddone_i          (ddone),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .done_fw_o        (done_fw),
      .ftl_cpl_valid_i  (ftl_cpl_valid),
      .ftl_cpl_ready_o  (ftl_cpl_ready),
      .ftl_cpl_i        (ftl_cpl),
      .ftl_cpl_fw_i     (ftl_cpl_fw),
      .qm_cpl_valid_i   (qm_cpl_valid),
      .qm_cpl_ready_o   (qm_cpl_ready),
      .qm_cpl_i         (qm_cpl),
      .disp_cpl_valid_i (disp_cpl_valid),
      .disp_cpl_ready_o (disp_cpl_ready),
      .disp_cpl_i       (disp_cpl),
      .cpl_valid_o      (cpl_req_valid),
      .cpl_ready_i      (cpl_req_ready),
      .cpl_o            (cpl_req),
      .free_valid_i     (free_valid),
      .free_ready_o     (free_ready),
      .free_tag_i       (free_tag),
      .abort_valid_i    (abort_valid),
      .abort_ready_o    (abort_ready),
      .abort_i          (abort_req),
      .abort_rsp_valid_o(abort_rsp_valid),
      .abort_rsp_o      (abort_rsp),
      .active_cmds_o    (active_cmds),
      .evt_valid_o      (evt_valid[EvtSrcTrk]),
      .evt_ready_i      (evt_ready[EvtSrcTrk]),
      .evt_o            (evt[EvtSrcTrk]),
      .fatal_o          (fatal[FatalTrk]),
      .idle_o           (idle[IdleTrk])
  );

  hn_qm u_qm (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .fw_cfg_i         (fw_cfg),
      .cmbmsc_i         (cmbmsc),
      .part_i           (part),
      .adm_valid_i      (adm_valid),
      .adm_ready_o      (adm_ready),
      .adm_i            (adm),
      .sq_op_valid_o    (sq_op_valid[SqClQm]),
      .sq_op_ready_i    (sq_op_ready[SqClQm]),
      .sq_op_o          (sq_op[SqClQm]),
      .sq_rsp_valid_i   (sq_rsp_valid),
      .sq_rsp_i         (sq_rsp),
      .cq_op_valid_o    (cq_op_valid[CqClQm]),
      .cq_op_ready_i    (cq_op_ready[CqClQm]),
      .cq_op_o          (cq_op[CqClQm]),
      .cq_rsp_valid_i   (cq_rsp_valid),
      .cq_rsp_i         (cq_rsp),
      .ar_valid_o       (ar_valid[ArQm]),
      .ar_ready_i       (ar_ready[ArQm]),
      .ar_o             (ar[ArQm]),
      .r_valid_i        (r_valid[ArQm]),
      .r_ready_o        (r_ready[ArQm]),
      .r_i              (r),
      .abort_valid_o    (abort_valid),
      .abort_ready_i    (abort_ready),
      .abort_o          (abort_req),
      .abort_rsp_valid_i(abort_rsp_valid),
      .abort_rsp_i      (abort_rsp),
      .ctl_valid_o      (qm_ctl_valid),
      .ctl_ready_i      (qm_ctl_ready),
      .ctl_o            (qm_ctl),
      .ack_valid_i      (ack_valid),
      .ack_i            (ack),
      .claim_qid_o      (claim_probe_qid),
      .claim_busy_i     (claim_probe_busy),
      .cpl_valid_o      (qm_cpl_valid),
      .cpl_ready_i      (qm_cpl_ready),
      .cpl_o            (qm_cpl),
      .idle_o           (idle[IdleQm])
  );

  // ---------------------------------------------------------------------------
  // DATA PATH
  // ---------------------------------------------------------------------------
  // The PI engine sits on the request path into hn_prp and on the done path out of hn_dma.
  if (PiEn) begin : g_pi
    hn_pi u_pi (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .ctrl_i            (ctrl),
        .xfer_valid_i      (xfer_valid),
        .xfer_ready_o      (xfer_ready),
        .xfer_i            (xfer),
        .xfer_valid_o      (prp_xfer_valid),
        .xfer_ready_i      (prp_xfer_ready),
        .xfer_o            (prp_xfer),
        .ddone_valid_i     (dma_done_valid),
        .ddone_ready_o     (dma_done_ready),
        .ddone_i           (dma_done),
        .land_valid_i      (dma_land_valid),
        .land_slot_i       (dma_land_slot),
        .land_line_i       (dma_land_line),
        .ddone_valid_o     (ddone_valid),
        .ddone_ready_i     (ddone_ready),
        .ddone_o           (ddone),
        .tb_buf_valid_o    (pi_tb_valid),
        .tb_buf_ready_i    (pi_tb_ready),
        .tb_buf_o          (pi_tb),
        .tb_buf_rsp_valid_i(pi_tb_rsp_valid),
        .tb_buf_rsp_i      (pi_tb_rsp),
        .fb_buf_valid_o    (pi_fb_valid),
        .fb_buf_ready_i    (pi_fb_ready),
        .fb_buf_o          (pi_fb),
        .fb_buf_rsp_valid_i(pi_fb_rsp_valid),
        .fb_buf_rsp_i      (pi_fb_rsp),
        .idle_o            (idle[IdlePi])
    );
  end else begin : g_no_pi
    assign prp_xfer_valid = xfer_valid;
    assign xfer_ready = prp_xfer_ready;
    assign prp_xfer = xfer;
    assign ddone_valid = dma_done_valid;
    assign dma_done_ready = ddone_ready;
    assign ddone = dma_done;
    assign pi_tb_valid = 1'b0;
    assign pi_tb = '0;
    assign pi_fb_valid = 1'b0;
    assign pi_fb = '0;
    assign idle[IdlePi] = 1'b1;

    logic unused_pi;
    assign unused_pi = ^{pi_tb_ready, pi_tb_rsp_valid, pi_tb_rsp, pi_fb_ready, pi_fb_rsp_valid,
                         pi_fb_rsp, dma_land_valid, dma_land_slot, dma_land_line};
  end

  hn_prp u_prp (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .xfer_valid_i(prp_xfer_valid),
      .xfer_ready_o(prp_xfer_ready),
      .xfer_i      (prp_xfer),
      .hint_valid_i(hint_valid),
      .hint_i      (hint),
      .free_valid_i(free_valid && free_ready),
      .free_tag_i  (free_tag),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready),
      .desc_o      (desc),
      .ar_valid_o  (ar_valid[ArPrp]),
      .ar_ready_i  (ar_ready[ArPrp]),
      .ar_o        (ar[ArPrp]),
      .r_valid_i   (r_valid[ArPrp]),
      .r_ready_o   (r_ready[ArPrp]),
      .r_i         (r),
      .idle_o      (idle[IdlePrp])
  );

  hn_dma u_dma (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .desc_valid_i     (desc_valid),
      .desc_ready_o     (desc_ready),
      .desc_i           (desc),
      .done_valid_o     (dma_done_valid),
      .done_ready_i     (dma_done_ready),
      .done_o           (dma_done),
      .ar_valid_o       (ar_valid[ArDma]),
      .ar_ready_i       (ar_ready[ArDma]),
      .ar_o             (ar[ArDma]),
      .r_valid_i        (r_valid[ArDma]),
      .r_ready_o        (r_ready[ArDma]),
      .r_i              (r),
      .aw_valid_o       (aw_valid[AwDma]),
      .aw_ready_i       (aw_ready[AwDma]),
      .aw_o             (aw[AwDma]),
      .w_valid_o        (w_valid[AwDma]),
      .w_ready_i        (w_ready[AwDma]),
      .w_o              (w[AwDma]),
      .b_valid_i        (b_valid[AwDma]),
      .b_ready_o        (b_ready[AwDma]),
      .b_i              (b),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_o           (fill),
      .drain_valid_o    (drain_valid),
      .drain_ready_i    (drain_ready),
      .drain_o          (drain),
      .drain_rsp_valid_i(drain_rsp_valid),
      .drain_rsp_i      (drain_rsp),
      .land_valid_o     (dma_land_valid),
      .land_slot_o      (dma_land_slot),
      .land_line_o      (dma_land_line),
      .idle_o           (idle[IdleDma])
  );

  hn_buf u_buf (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .fill_valid_i     (fill_valid),
      .fill_ready_o     (fill_ready),
      .fill_i           (fill),
      .drain_valid_i    (drain_valid),
      .drain_ready_o    (drain_ready),
      .drain_i          (drain),
      .drain_rsp_valid_o(drain_rsp_valid),
      .drain_rsp_o      (drain_rsp),
      .ext_valid_i      (ext_valid),
      .ext_ready_o      (ext_ready),
      .ext_i            (ext),
      .ext_rsp_valid_o  (ext_rsp_valid),
      .ext_rsp_o        (ext_rsp),
      .pi_tb_valid_i    (pi_tb_valid),
      .pi_tb_ready_o    (pi_tb_ready),
      .pi_tb_i          (pi_tb),
      .pi_tb_rsp_valid_o(pi_tb_rsp_valid),
      .pi_tb_rsp_o      (pi_tb_rsp),
      .pi_fb_valid_i    (pi_fb_valid),
      .pi_fb_ready_o    (pi_fb_ready),
      .pi_fb_i          (pi_fb),
      .pi_fb_rsp_valid_o(pi_fb_rsp_valid),
      .pi_fb_rsp_o      (pi_fb_rsp)
  );

  hn_mport u_mport (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .ar_valid_i     (ar_valid),
      .ar_ready_o     (ar_ready),
      .ar_i           (ar),
      .r_valid_o      (r_valid),
      .r_ready_i      (r_ready),
      .r_o            (r),
      .aw_valid_i     (aw_valid),
      .aw_ready_o     (aw_ready),
      .aw_i           (aw),
      .w_valid_i      (w_valid),
      .w_ready_o      (w_ready),
      .w_i            (w),
      .b_valid_o      (b_valid),
      .b_ready_i      (b_ready),
      .b_o            (b),
      .b_stamp_o      (b_stamp),
      .stamp_o        (stamp),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .cmb_ar_valid_o (cmb_ar_valid),
      .cmb_ar_ready_i (cmb_ar_ready),
      .cmb_ar_o       (cmb_ar),
      .cmb_r_valid_i  (cmb_r_valid),
      .cmb_r_ready_o  (cmb_r_ready),
      .cmb_r_i        (cmb_r),
      .cmb_aw_valid_o (cmb_aw_valid),
      .cmb_aw_ready_i (cmb_aw_ready),
      .cmb_aw_o       (cmb_aw),
      .cmb_w_valid_o  (cmb_w_valid),
      .cmb_w_ready_i  (cmb_w_ready),
      .cmb_w_o        (cmb_w),
      .cmb_b_valid_i  (cmb_b_valid),
      .cmb_b_ready_o  (cmb_b_ready),
      .cmb_b_i        (cmb_b)
  );

  // The boot build has no CMB, so its window answers with an error and queues never
  // point there.
  if (CmbEn) begin : g_cmb
    hn_cmb u_cmb (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .cmbmsc_i       (cmbmsc),
        .win_req_valid_i(cmb_win_req_valid),
        .win_req_ready_o(cmb_win_req_ready),
        .win_req_i      (cmb_win_req),
        .win_rsp_valid_o(cmb_win_rsp_valid),
        .win_rsp_o      (cmb_win_rsp),
        .ar_valid_i     (cmb_ar_valid),
        .ar_ready_o     (cmb_ar_ready),
        .ar_i           (cmb_ar),
        .r_valid_o      (cmb_r_valid),
        .r_ready_i      (cmb_r_ready),
        .r_o            (cmb_r),
        .aw_valid_i     (cmb_aw_valid),
        .aw_ready_o     (cmb_aw_ready),
        .aw_i           (cmb_aw),
        .w_valid_i      (cmb_w_valid),
        .w_ready_o      (cmb_w_ready),
        .w_i            (cmb_w),
        .b_valid_o      (cmb_b_valid),
        .b_ready_i      (cmb_b_ready),
        .b_o            (cmb_b),
        .evt_valid_o    (evt_valid[EvtSrcCmb]),
        .evt_ready_i    (evt_ready[EvtSrcCmb]),
        .evt_o          (evt[EvtSrcCmb])
    );
  end else begin : g_no_cmb
    hn_win_null u_cmb_null (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .win_req_valid_i(cmb_win_req_valid),
        .win_req_ready_o(cmb_win_req_ready),
        .win_req_i      (cmb_win_req),
        .win_rsp_valid_o(cmb_win_rsp_valid),
        .win_rsp_o      (cmb_win_rsp)
    );
    assign cmb_ar_ready = 1'b0;
    assign cmb_r_valid = 1'b0;
    assign cmb_r = '0;
    assign cmb_aw_ready = 1'b0;
    assign cmb_w_ready = 1'b0;
    assign cmb_b_valid = 1'b0;
    assign cmb_b = '0;
    assign evt_valid[EvtSrcCmb] = 1'b0;
    assign evt[EvtSrcCmb] = '{code: EvtCmbError, arg: '0, fn: '0};

    logic unused_cmb;
    assign unused_cmb = ^{cmb_ar_valid, cmb_ar, cmb_r_ready, cmb_aw_valid, cmb_aw, cmb_w_valid, cmb_w,
                          cmb_b_ready, evt_ready[EvtSrcCmb]};
  end

  // ---------------------------------------------------------------------------
  // COMPLETIONS AND INTERRUPTS
  // ---------------------------------------------------------------------------
  hn_cpl u_cpl (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .ctrl_i        (ctrl),
      .req_valid_i   (cpl_req_valid),
      .req_ready_o   (cpl_req_ready),
      .req_i         (cpl_req),
      .cq_op_valid_o (cq_op_valid[CqClCpl]),
      .cq_op_ready_i (cq_op_ready[CqClCpl]),
      .cq_op_o       (cq_op[CqClCpl]),
      .cq_rsp_valid_i(cq_rsp_valid),
      .cq_rsp_i      (cq_rsp),
      .sq_op_valid_o (sq_op_valid[SqClCpl]),
      .sq_op_ready_i (sq_op_ready[SqClCpl]),
      .sq_op_o       (sq_op[SqClCpl]),
      .sq_rsp_valid_i(sq_rsp_valid),
      .sq_rsp_i      (sq_rsp),
      .aw_valid_o    (aw_valid[AwCpl]),
      .aw_ready_i    (aw_ready[AwCpl]),
      .aw_o          (aw[AwCpl]),
      .w_valid_o     (w_valid[AwCpl]),
      .w_ready_i     (w_ready[AwCpl]),
      .w_o           (w[AwCpl]),
      .b_valid_i     (b_valid[AwCpl]),
      .b_ready_o     (b_ready[AwCpl]),
      .b_i           (b),
      .b_stamp_i     (b_stamp),
      .free_valid_o  (free_valid),
      .free_ready_i  (free_ready),
      .free_tag_o    (free_tag),
      .irq_valid_o   (irq_valid),
      .irq_ready_i   (irq_ready),
      .irq_o         (irq),
      .fatal_o       (fatal[FatalCpl]),
      .fatal_resp_o  (fatal_resp[FatalCpl]),
      .page_parked_o (page_parked),
      .idle_o        (idle[IdleCpl])
  );

  hn_intr u_intr (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .fw_cfg_i         (fw_cfg),
      .vec_cfg_valid_i  (vec_cfg_valid),
      .vec_cfg_i        (vec_cfg),
      .part_i           (part),
      .fn_cfg_i         (fn_cfg),
      .vinit_valid_i    (vinit_valid),
      .vinit_ready_o    (vinit_ready),
      .vinit_i          (vinit),
      .vinit_busy_o     (vinit_busy),
      .win_req_valid_i  (msix_win_req_valid),
      .win_req_ready_o  (msix_win_req_ready),
      .win_req_i        (msix_win_req),
      .win_fn_i         (msix_win_fn),
      .win_rsp_valid_o  (msix_win_rsp_valid),
      .win_rsp_o        (msix_win_rsp),
      .stamp_i          (stamp),
      .irq_valid_i      (irq_valid),
      .irq_ready_o      (irq_ready),
      .irq_i            (irq),
      .cfg_msix_enable_i(cfg_msix_enable_i),
      .cfg_msix_mask_i  (cfg_msix_mask_i),
      .msix_valid_o     (msix_valid_o),
      .msix_ready_i     (msix_ready_i),
      .msix_addr_o      (msix_addr_o),
      .msix_data_o      (msix_data_o),
      .msix_fn_o        (msix_fn_o),
      .idle_o           (idle[IdleIntr])
  );

  // ---------------------------------------------------------------------------
  // BACKEND AND FIRMWARE
  // ---------------------------------------------------------------------------
  hn_beif u_beif (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .ctrl_i             (ctrl),
      .be_cmd_valid_o     (be_cmd_valid_o),
      .be_cmd_ready_i     (be_cmd_ready_i),
      .be_cmd_o           (be_cmd_o),
      .be_rsp_valid_i     (be_rsp_valid_i),
      .be_rsp_ready_o     (be_rsp_ready_o),
      .be_rsp_i           (be_rsp_i),
      .be_done_valid_o    (be_done_valid_o),
      .be_done_ready_i    (be_done_ready_i),
      .be_done_o          (be_done_o),
      .be_ctl_valid_o     (be_ctl_valid_o),
      .be_ctl_ready_i     (be_ctl_ready_i),
      .be_ctl_o           (be_ctl_o),
      .be_buf_req_valid_i (be_buf_req_valid_i),
      .be_buf_req_ready_o (be_buf_req_ready_o),
      .be_buf_req_i       (be_buf_req_i),
      .be_buf_rsp_valid_o (be_buf_rsp_valid_o),
      .be_buf_rsp_o       (be_buf_rsp_o),
      .fw_apb_psel_i      (fw_apb_psel_i),
      .fw_apb_penable_i   (fw_apb_penable_i),
      .fw_apb_pwrite_i    (fw_apb_pwrite_i),
      .fw_apb_paddr_i     (fw_apb_paddr_i),
      .fw_apb_pwdata_i    (fw_apb_pwdata_i),
      .fw_apb_pstrb_i     (fw_apb_pstrb_i),
      .fw_apb_prdata_o    (fw_apb_prdata_o),
      .fw_apb_pready_o    (fw_apb_pready_o),
      .fw_apb_pslverr_o   (fw_apb_pslverr_o),
      .fw_irq_o           (fw_irq_o),
      .cmd_valid_i        (cmd_valid),
      .cmd_ready_o        (cmd_ready),
      .cmd_i              (cmd),
      .cmd_drained_o      (cmd_drained),
      .rec_valid_i        (trk_wr_valid && trk_wr_ready),
      .rec_i              (trk_wr),
      .mbx_valid_i        (mbx_valid),
      .mbx_ready_o        (mbx_ready),
      .mbx_i              (mbx),
      .data_valid_o       (data_valid),
      .data_ready_i       (data_ready),
      .data_o             (data),
      .complete_valid_o   (ftl_cpl_valid),
      .complete_ready_i   (ftl_cpl_ready),
      .complete_o         (ftl_cpl),
      .complete_fw_o      (ftl_cpl_fw),
      .done_valid_i       (done_valid),
      .done_ready_o       (done_ready),
      .done_i             (done),
      .done_fw_i          (done_fw),
      .qm_ctl_valid_i     (qm_ctl_valid),
      .qm_ctl_ready_o     (qm_ctl_ready),
      .qm_ctl_i           (qm_ctl),
      .rst_ctl_valid_i    (rst_ctl_valid),
      .rst_ctl_ready_o    (rst_ctl_ready),
      .rst_ctl_i          (rst_ctl),
      .ack_valid_o        (ack_valid),
      .ack_o              (ack),
      .buf_req_valid_o    (ext_valid),
      .buf_req_ready_i    (ext_ready),
      .buf_req_o          (ext),
      .buf_rsp_valid_i    (ext_rsp_valid),
      .buf_rsp_i          (ext_rsp),
      .evt_valid_i        (evt_valid),
      .evt_ready_o        (evt_ready),
      .evt_i              (evt),
      .fw_cfg_o           (fw_cfg),
      .ns_fmt_o           (ns_fmt),
      .vec_cfg_valid_o    (vec_cfg_valid),
      .vec_cfg_o          (vec_cfg),
      .fw_rst_event_i     (fw_rst_event),
      .fw_rst_fn_i        (fw_rst_fn),
      .fw_rst_flr_i       (fw_rst_flr),
      .fw_rst_ack_o       (fw_rst_ack),
      .part_o             (part),
      .fn_cfg_o           (fn_cfg),
      .vinit_valid_o      (vinit_valid),
      .vinit_ready_i      (vinit_ready),
      .vinit_o            (vinit),
      .vinit_busy_i       (vinit_busy),
      .fn_enabled_i       (fn_enabled),
      .fn_in_reset_i      (fn_in_reset),
      .fatal_o            (fatal[FatalBeif]),
      .idle_o             (idle[IdleBeif])
  );

  // ---------------------------------------------------------------------------
  // FUNCTIONS
  // ---------------------------------------------------------------------------
  // Queues and commands of the VFs are not built, so every manager transaction
  // is the PF's and no function reset runs.
  assign m_axi_awuser_o = '0;
  assign m_axi_aruser_o = '0;
  assign cfg_flr_done_o = '0;

  logic unused_fn;
  assign unused_fn = ^{cfg_flr_i, fn_cc};

  assign fn_in_reset = '0;
  assign fw_rst_fn = '0;
  assign fw_rst_flr = 1'b0;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(be_cmd_stable_a, be_cmd_valid_o, be_cmd_ready_i, be_cmd_o)
  `HN_ASSERT_STABLE(be_done_stable_a, be_done_valid_o, be_done_ready_i, be_done_o)
  `HN_ASSERT_STABLE(be_ctl_stable_a, be_ctl_valid_o, be_ctl_ready_i, be_ctl_o)
  `HN_ASSERT_STABLE(msix_stable_a, msix_valid_o, msix_ready_i, {msix_addr_o, msix_data_o})
  `HN_ASSERT_KNOWN(csts_known_a, csts)

  // No SQ read after CtlShutdownAbrupt has been offered, until the tables clear
`ifndef SYNTHESIS
  logic abrupt_offered_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) abrupt_offered_q <= 1'b0;
    else if (ctrl.clear) abrupt_offered_q <= 1'b0;
    else if (be_ctl_valid_o && (be_ctl_o.kind == CtlShutdownAbrupt)) abrupt_offered_q <= 1'b1;
  end

  logic abrupt_offered;
  logic host_fetch_ar;

  assign abrupt_offered = abrupt_offered_q ||
      (be_ctl_valid_o && (be_ctl_o.kind == CtlShutdownAbrupt));
  assign host_fetch_ar = m_axi_arvalid_o && (m_axi_arid_o >= IdFetchBase) &&
      (m_axi_arid_o < IdFetchBase + MAxiIdW'(FetchIds));

  `HN_ASSERT(no_fetch_after_abrupt_a, abrupt_offered |-> !ar_valid[ArFetch] && !host_fetch_ar)
`endif

endmodule
