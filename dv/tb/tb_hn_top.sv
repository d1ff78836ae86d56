module tb_hn_top;
  import hn_pkg::*;
  import tb_hn_pkg::*;

`include "hn_assert.svh"

  // ---------------------------------------------------------------------------
  // CLOCK AND RESET
  // ---------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic model_rst_ni;
  bit powered;  // rst_ni has been asserted once

  localparam int unsigned PowerUpCycles = 3;

  // Power-on: rst_ni stays high for a few cycles before the test asserts it, so both
  // simulators see a falling edge on the asynchronous reset. The design's state is undefined
  // until then, so assertions are off and the device models are held in reset.
  assign model_rst_ni = rst_ni && powered;

  initial $assertoff;

  always @(negedge rst_ni) begin
    if (!powered) begin
      powered = 1'b1;
      $asserton;
    end
  end

  always #1 clk_i = ~clk_i;

  always @(negedge clk_i) cycle++;

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  logic [SAxiIdW-1:0] s_awid;
  logic [SAxiAddrW-1:0] s_awaddr;
  logic [AxiLenW-1:0] s_awlen;
  logic [2:0] s_awsize;
  logic [1:0] s_awburst;
  logic s_awvalid, s_awready;
  logic [SAxiDataW-1:0] s_wdata;
  logic [SAxiStrbW-1:0] s_wstrb;
  logic s_wlast, s_wvalid, s_wready;
  logic [SAxiIdW-1:0] s_bid;
  logic [1:0] s_bresp;
  logic s_bvalid, s_bready;
  logic [SAxiIdW-1:0] s_arid;
  logic [SAxiAddrW-1:0] s_araddr;
  logic [AxiLenW-1:0] s_arlen;
  logic [2:0] s_arsize;
  logic [1:0] s_arburst;
  logic s_arvalid, s_arready;
  logic [SAxiIdW-1:0] s_rid;
  logic [SAxiDataW-1:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast, s_rvalid, s_rready;

  logic [MAxiIdW-1:0] m_awid;
  logic [MAxiAddrW-1:0] m_awaddr;
  logic [AxiLenW-1:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awvalid, m_awready;
  logic [MAxiDataW-1:0] m_wdata;
  logic [MAxiStrbW-1:0] m_wstrb;
  logic m_wlast, m_wvalid, m_wready;
  logic [MAxiIdW-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_bvalid, m_bready;
  logic [MAxiIdW-1:0] m_arid;
  logic [MAxiAddrW-1:0] m_araddr;
  logic [AxiLenW-1:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arvalid, m_arready;
  logic [MAxiIdW-1:0] m_rid;
  logic [MAxiDataW-1:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast, m_rvalid, m_rready;

  logic msix_valid, msix_ready;
  logic [63:0] msix_addr;
  logic [31:0] msix_data;
  logic cfg_msix_enable = 1'b1;  // of the PF
  logic cfg_msix_mask = 1'b0;
  logic [NumFunctions-1:0] vf_msix_enable = '1;  // bit 0 unused, the PF takes cfg_msix_enable
  logic [NumFunctions-1:0] vf_msix_mask = '0;
  logic [NumFunctions-1:0] msix_enable_bits;
  logic [NumFunctions-1:0] msix_mask_bits;

  always_comb begin
    msix_enable_bits = vf_msix_enable;
    msix_enable_bits[0] = cfg_msix_enable;
    msix_mask_bits = vf_msix_mask;
    msix_mask_bits[0] = cfg_msix_mask;
  end

  // Functions
  hn_fn_t s_awuser = '0;
  hn_fn_t s_aruser = '0;
  hn_fn_t m_awuser;
  hn_fn_t m_aruser;
  hn_fn_t msix_fn;
  logic [NumFunctions-1:0] cfg_flr = '0;
  logic [NumFunctions-1:0] cfg_flr_done;

  logic be_cmd_valid, be_cmd_ready;
  hn_be_cmd_t be_cmd;
  logic be_rsp_valid, be_rsp_ready;
  hn_be_rsp_t be_rsp;
  logic be_done_valid, be_done_ready;
  hn_be_done_t be_done;
  logic be_ctl_valid, be_ctl_ready;
  hn_be_ctl_t be_ctl;
  logic be_buf_req_valid, be_buf_req_ready;
  hn_buf_req_t be_buf_req;
  logic be_buf_rsp_valid;
  hn_buf_rsp_t be_buf_rsp;

  logic psel, penable, pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic pready, pslverr, fw_irq;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  hn_top u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axi_awid_i      (s_awid),
      .s_axi_awaddr_i    (s_awaddr),
      .s_axi_awlen_i     (s_awlen),
      .s_axi_awsize_i    (s_awsize),
      .s_axi_awburst_i   (s_awburst),
      .s_axi_awuser_i    (s_awuser),
      .s_axi_awvalid_i   (s_awvalid),
      .s_axi_awready_o   (s_awready),
      .s_axi_wdata_i     (s_wdata),
      .s_axi_wstrb_i     (s_wstrb),
      .s_axi_wlast_i     (s_wlast),
      .s_axi_wvalid_i    (s_wvalid),
      .s_axi_wready_o    (s_wready),
      .s_axi_bid_o       (s_bid),
      .s_axi_bresp_o     (s_bresp),
      .s_axi_bvalid_o    (s_bvalid),
      .s_axi_bready_i    (s_bready),
      .s_axi_arid_i      (s_arid),
      .s_axi_araddr_i    (s_araddr),
      .s_axi_arlen_i     (s_arlen),
      .s_axi_arsize_i    (s_arsize),
      .s_axi_arburst_i   (s_arburst),
      .s_axi_aruser_i    (s_aruser),
      .s_axi_arvalid_i   (s_arvalid),
      .s_axi_arready_o   (s_arready),
      .s_axi_rid_o       (s_rid),
      .s_axi_rdata_o     (s_rdata),
      .s_axi_rresp_o     (s_rresp),
      .s_axi_rlast_o     (s_rlast),
      .s_axi_rvalid_o    (s_rvalid),
      .s_axi_rready_i    (s_rready),
      .m_axi_awid_o      (m_awid),
      .m_axi_awaddr_o    (m_awaddr),
      .m_axi_awlen_o     (m_awlen),
      .m_axi_awsize_o    (m_awsize),
      .m_axi_awburst_o   (m_awburst),
      .m_axi_awuser_o    (m_awuser),
      .m_axi_awvalid_o   (m_awvalid),
      .m_axi_awready_i   (m_awready),
      .m_axi_wdata_o     (m_wdata),
      .m_axi_wstrb_o     (m_wstrb),
      .m_axi_wlast_o     (m_wlast),
      .m_axi_wvalid_o    (m_wvalid),
      .m_axi_wready_i    (m_wready),
      .m_axi_bid_i       (m_bid),
      .m_axi_bresp_i     (m_bresp),
      .m_axi_bvalid_i    (m_bvalid),
      .m_axi_bready_o    (m_bready),
      .m_axi_arid_o      (m_arid),
      .m_axi_araddr_o    (m_araddr),
      .m_axi_arlen_o     (m_arlen),
      .m_axi_arsize_o    (m_arsize),
      .m_axi_arburst_o   (m_arburst),
      .m_axi_aruser_o    (m_aruser),
      .m_axi_arvalid_o   (m_arvalid),
      .m_axi_arready_i   (m_arready),
      .m_axi_rid_i       (m_rid),
      .m_axi_rdata_i     (m_rdata),
      .m_axi_rresp_i     (m_rresp),
      .m_axi_rlast_i     (m_rlast),
      .m_axi_rvalid_i    (m_rvalid),
      .m_axi_rready_o    (m_rready),
      .msix_valid_o      (msix_valid),
      .msix_ready_i      (msix_ready),
      .msix_addr_o       (msix_addr),
      .msix_data_o       (msix_data),
      .msix_fn_o         (msix_fn),
      .cfg_msix_enable_i (msix_enable_bits),
      .cfg_msix_mask_i   (msix_mask_bits),
      .cfg_flr_i         (cfg_flr),
      .cfg_flr_done_o    (cfg_flr_done),
      .be_cmd_valid_o    (be_cmd_valid),
      .be_cmd_ready_i    (be_cmd_ready),
      .be_cmd_o          (be_cmd),
      .be_rsp_valid_i    (be_rsp_valid),
      .be_rsp_ready_o    (be_rsp_ready),
      .be_rsp_i          (be_rsp),
      .be_done_valid_o   (be_done_valid),
      .be_done_ready_i   (be_done_ready),
      .be_done_o         (be_done),
      .be_ctl_valid_o    (be_ctl_valid),
      .be_ctl_ready_i    (be_ctl_ready),
      .be_ctl_o          (be_ctl),
      .be_buf_req_valid_i(be_buf_req_valid),
      .be_buf_req_ready_o(be_buf_req_ready),
      .be_buf_req_i      (be_buf_req),
      .be_buf_rsp_valid_o(be_buf_rsp_valid),
      .be_buf_rsp_o      (be_buf_rsp),
      .fw_apb_psel_i     (psel),
      .fw_apb_penable_i  (penable),
      .fw_apb_pwrite_i   (pwrite),
      .fw_apb_paddr_i    (paddr),
      .fw_apb_pwdata_i   (pwdata),
      .fw_apb_pstrb_i    (pstrb),
      .fw_apb_prdata_o   (prdata),
      .fw_apb_pready_o   (pready),
      .fw_apb_pslverr_o  (pslverr),
      .fw_irq_o          (fw_irq)
  );

  // ---------------------------------------------------------------------------
  // MODELS
  // ---------------------------------------------------------------------------
  tb_hn_host_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (model_rst_ni),
      .awid_i   (m_awid),
      .awaddr_i (m_awaddr),
      .awlen_i  (m_awlen),
      .awsize_i (m_awsize),
      .awburst_i(m_awburst),
      .awuser_i (m_awuser),
      .awvalid_i(m_awvalid),
      .awready_o(m_awready),
      .wdata_i  (m_wdata),
      .wstrb_i  (m_wstrb),
      .wlast_i  (m_wlast),
      .wvalid_i (m_wvalid),
      .wready_o (m_wready),
      .bid_o    (m_bid),
      .bresp_o  (m_bresp),
      .bvalid_o (m_bvalid),
      .bready_i (m_bready),
      .arid_i   (m_arid),
      .araddr_i (m_araddr),
      .arlen_i  (m_arlen),
      .arsize_i (m_arsize),
      .arburst_i(m_arburst),
      .aruser_i (m_aruser),
      .arvalid_i(m_arvalid),
      .arready_o(m_arready),
      .rid_o    (m_rid),
      .rdata_o  (m_rdata),
      .rresp_o  (m_rresp),
      .rlast_o  (m_rlast),
      .rvalid_o (m_rvalid),
      .rready_i (m_rready)
  );

  tb_hn_ftl u_ftl (
      .clk_i          (clk_i),
      .rst_ni         (model_rst_ni),
      .cmd_valid_i    (be_cmd_valid),
      .cmd_ready_o    (be_cmd_ready),
      .cmd_i          (be_cmd),
      .rsp_valid_o    (be_rsp_valid),
      .rsp_ready_i    (be_rsp_ready),
      .rsp_o          (be_rsp),
      .done_valid_i   (be_done_valid),
      .done_ready_o   (be_done_ready),
      .done_i         (be_done),
      .ctl_valid_i    (be_ctl_valid),
      .ctl_ready_o    (be_ctl_ready),
      .ctl_i          (be_ctl),
      .buf_req_valid_o(be_buf_req_valid),
      .buf_req_ready_i(be_buf_req_ready),
      .buf_req_o      (be_buf_req),
      .buf_rsp_valid_i(be_buf_rsp_valid),
      .buf_rsp_i      (be_buf_rsp)
  );

  tb_hn_fw u_fw (
      .clk_i    (clk_i),
      .rst_ni   (model_rst_ni),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr),
      .irq_i    (fw_irq)
  );

  tb_hn_msix u_msix (
      .clk_i   (clk_i),
      .rst_ni  (model_rst_ni),
      .valid_i (msix_valid),
      .ready_o (msix_ready),
      .addr_i  (msix_addr),
      .data_i  (msix_data),
      .fn_i    (msix_fn),
      .enable_i(msix_enable_bits),
      .fmask_i (msix_mask_bits)
  );

  tb_hn_cover u_cover (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .m_arid_i      (m_arid),
      .m_araddr_i    (m_araddr),
      .m_arlen_i     (m_arlen),
      .m_arvalid_i   (m_arvalid),
      .m_arready_i   (m_arready),
      .m_rid_i       (m_rid),
      .m_rresp_i     (m_rresp),
      .m_rlast_i     (m_rlast),
      .m_rvalid_i    (m_rvalid),
      .m_rready_i    (m_rready),
      .m_awid_i      (m_awid),
      .m_awaddr_i    (m_awaddr),
      .m_awvalid_i   (m_awvalid),
      .m_awready_i   (m_awready),
      .m_wdata_i     (m_wdata),
      .m_wlast_i     (m_wlast),
      .m_wvalid_i    (m_wvalid),
      .m_wready_i    (m_wready),
      .be_cmd_valid_i(be_cmd_valid),
      .be_cmd_ready_i(be_cmd_ready),
      .be_cmd_i      (be_cmd),
      .be_done_valid_i(be_done_valid),
      .be_done_ready_i(be_done_ready),
      .be_done_i     (be_done),
      .be_ctl_valid_i(be_ctl_valid),
      .be_ctl_ready_i(be_ctl_ready),
      .be_ctl_i      (be_ctl),
      .msix_valid_i  (msix_valid),
      .msix_ready_i  (msix_ready),
      .s_araddr_i    (s_araddr),
      .s_arvalid_i   (s_arvalid),
      .s_arready_i   (s_arready),
      .s_rdata_i     (s_rdata),
      .s_rvalid_i    (s_rvalid),
      .s_rready_i    (s_rready)
  );

  // ---------------------------------------------------------------------------
  // PORT RULES
  // ---------------------------------------------------------------------------
  // No ready or valid leaves the block while rst_ni is low
  always @(posedge clk_i) begin
    if (!rst_ni && (s_awready || s_wready || s_arready || s_bvalid || s_rvalid || m_awvalid || m_wvalid ||
                    m_arvalid || m_bready || m_rready || msix_valid || be_cmd_valid || be_rsp_ready ||
                    be_done_valid || be_ctl_valid || be_buf_req_ready || be_buf_rsp_valid || pready || fw_irq))
      fail($sformatf("ready or valid high while rst_ni is low: s_axi %b%b%b%b%b m_axi %b%b%b%b%b msix %b be %b%b%b%b%b%b apb %b%b",
                     s_awready, s_wready, s_arready, s_bvalid, s_rvalid, m_awvalid, m_wvalid, m_arvalid, m_bready,
                     m_rready, msix_valid, be_cmd_valid, be_rsp_ready, be_done_valid, be_ctl_valid, be_buf_req_ready,
                     be_buf_rsp_valid, pready, fw_irq));
  end

  // Nor for the two clock edges of the reset synchronizer after rst_ni rises
  int unsigned release_edges;

  always @(posedge clk_i) begin
    if (!rst_ni) release_edges = 0;
    else if (powered && release_edges < 2) begin
      release_edges++;
      if (s_awready || s_wready || s_arready || s_bvalid || s_rvalid || m_awvalid || m_wvalid || m_arvalid ||
          m_bready || m_rready || msix_valid || be_cmd_valid || be_rsp_ready || be_done_valid || be_ctl_valid ||
          be_buf_req_ready || be_buf_rsp_valid || pready || fw_irq)
        fail($sformatf("ready or valid high before clock edge %0d after rst_ni rose", release_edges));
    end
  end

  // FLR done pulses only while the endpoint holds that function's FLR, and never in the boot build
  always @(posedge clk_i) begin
    if (powered && rst_ni) begin
      if ($isunknown(cfg_flr_done)) fail("cfg_flr_done_o unknown");
      else if ((cfg_flr_done & ~cfg_flr) != 0)
        fail($sformatf("cfg_flr_done_o %h with cfg_flr_i %h", cfg_flr_done, cfg_flr));
      if (!SriovEn && cfg_flr_done != 0) fail("cfg_flr_done_o set in the boot build");
    end
  end

  `HN_ASSERT_STABLE(s_b_stable, s_bvalid, s_bready, {s_bid, s_bresp})
  `HN_ASSERT_STABLE(s_r_stable, s_rvalid, s_rready, {s_rid, s_rdata, s_rresp, s_rlast})
  `HN_ASSERT_KNOWN(s_bvalid_known, s_bvalid)
  `HN_ASSERT_KNOWN(s_rvalid_known, s_rvalid)
  `HN_ASSERT_KNOWN(msix_valid_known, msix_valid)

  // ---------------------------------------------------------------------------
  // WATCHDOG
  // ---------------------------------------------------------------------------
  longint unsigned wd_limit = 40000;
  longint unsigned max_cycles = 3_000_000;

  always @(negedge clk_i) begin
    if (rst_ni && cycle - last_progress > wd_limit) begin
      dump_state();
      $fatal(1, "FAIL %s: no progress for %0d cycles (cycle %0d) in step %s", test_name, wd_limit, cycle, step_name);
    end
    if (cycle > max_cycles) $fatal(1, "FAIL %s: cycle limit %0d reached", test_name, max_cycles);
  end

`include "tb_hn_host.svh"
`include "tb_hn_host_pi.svh"
`include "tb_hn_fn.svh"
`include "tb_hn_tests_queue.svh"
`include "tb_hn_tests_periph.svh"
`include "tb_hn_tests_cover.svh"
`include "tb_hn_tests_closure.svh"
`include "tb_hn_tests_hold.svh"
`include "tb_hn_tests_limits.svh"
`include "tb_hn_tests_pi.svh"
`include "tb_hn_tests_sriov.svh"
`include "tb_hn_tests_meet.svh"
`include "tb_hn_tests.svh"

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    string name;
    s_awvalid = 0;
    s_wvalid = 0;
    s_arvalid = 0;
    s_bready = 0;
    s_rready = 0;
    s_awid = 0;
    s_awaddr = 0;
    s_awlen = 0;
    s_awsize = 0;
    s_awburst = 0;
    s_wdata = 0;
    s_wstrb = 0;
    s_wlast = 0;
    s_arid = 0;
    s_araddr = 0;
    s_arlen = 0;
    s_arsize = 0;
    s_arburst = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    test_name = name;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("SQHD_CHECK=%d", sqhd_check));
    note($sformatf("test %s, %s build", name, Enterprise ? "enterprise" : "boot"));
    repeat (PowerUpCycles) @(posedge clk_i);
    run_test(name);
    finish_test();
  end

  // Included after every other process, so its watch leaves their random seeds as they were
`include "tb_hn_tests_prp.svh"

endmodule
