// Starts hn_top from unknown state, resets it and checks that every control output is known.
module tb_hn_xcheck;
  import hn_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned RunCycles = 2000;

  // ---------------------------------------------------------------------------
  // CLOCK AND RESET
  // ---------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni;  // unknown until the first reset edge

  always #1 clk_i = ~clk_i;

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  // Inputs rest idle; every valid and ready input is low but the subordinate
  // readies, which are high so that pending requests can leave.
  logic [SAxiIdW-1:0] s_awid = '0;
  logic [SAxiAddrW-1:0] s_awaddr = '0;
  logic [AxiLenW-1:0] s_awlen = '0;
  logic [2:0] s_awsize = '0;
  logic [1:0] s_awburst = '0;
  logic s_awvalid = 1'b0, s_awready;
  logic [SAxiDataW-1:0] s_wdata = '0;
  logic [SAxiStrbW-1:0] s_wstrb = '0;
  logic s_wlast = 1'b0, s_wvalid = 1'b0, s_wready;
  logic [SAxiIdW-1:0] s_bid;
  logic [1:0] s_bresp;
  logic s_bvalid, s_bready = 1'b1;
  logic [SAxiIdW-1:0] s_arid = '0;
  logic [SAxiAddrW-1:0] s_araddr = '0;
  logic [AxiLenW-1:0] s_arlen = '0;
  logic [2:0] s_arsize = '0;
  logic [1:0] s_arburst = '0;
  logic s_arvalid = 1'b0, s_arready;
  logic [SAxiIdW-1:0] s_rid;
  logic [SAxiDataW-1:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast, s_rvalid, s_rready = 1'b1;

  logic [MAxiIdW-1:0] m_awid;
  logic [MAxiAddrW-1:0] m_awaddr;
  logic [AxiLenW-1:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awvalid, m_awready = 1'b1;
  logic [MAxiDataW-1:0] m_wdata;
  logic [MAxiStrbW-1:0] m_wstrb;
  logic m_wlast, m_wvalid, m_wready = 1'b1;
  logic [MAxiIdW-1:0] m_bid = '0;
  logic [1:0] m_bresp = '0;
  logic m_bvalid = 1'b0, m_bready;
  logic [MAxiIdW-1:0] m_arid;
  logic [MAxiAddrW-1:0] m_araddr;
  logic [AxiLenW-1:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arvalid, m_arready = 1'b1;
  logic [MAxiIdW-1:0] m_rid = '0;
  logic [MAxiDataW-1:0] m_rdata = '0;
  logic [1:0] m_rresp = '0;
  logic m_rlast = 1'b0, m_rvalid = 1'b0, m_rready;

  logic msix_valid, msix_ready = 1'b1;
  logic [63:0] msix_addr;
  logic [31:0] msix_data;
  logic cfg_msix_enable = 1'b1;
  logic cfg_msix_mask = 1'b0;
  hn_fn_t s_awuser = '0;
  hn_fn_t s_aruser = '0;
  hn_fn_t m_awuser;
  hn_fn_t m_aruser;
  hn_fn_t msix_fn;
  logic [NumFunctions-1:0] cfg_flr = '0;
  logic [NumFunctions-1:0] cfg_flr_done;

  logic be_cmd_valid, be_cmd_ready = 1'b1;
  hn_be_cmd_t be_cmd;
  logic be_rsp_valid = 1'b0, be_rsp_ready;
  hn_be_rsp_t be_rsp = '0;
  logic be_done_valid, be_done_ready = 1'b1;
  hn_be_done_t be_done;
  logic be_ctl_valid, be_ctl_ready = 1'b1;
  hn_be_ctl_t be_ctl;
  logic be_buf_req_valid = 1'b0, be_buf_req_ready;
  hn_buf_req_t be_buf_req = '0;
  logic be_buf_rsp_valid;
  hn_buf_rsp_t be_buf_rsp;

  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0, prdata;
  logic [3:0] pstrb = '0;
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
      .cfg_msix_enable_i ({NumFunctions{cfg_msix_enable}}),
      .cfg_msix_mask_i   ({NumFunctions{cfg_msix_mask}}),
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
  // CONTROL OUTPUTS
  // ---------------------------------------------------------------------------
  localparam int unsigned ControlCount = 21;
  logic [ControlCount-1:0] controls;
  assign controls = {s_awready, s_wready, s_bvalid, s_arready, s_rvalid, m_awvalid, m_wvalid, m_bready,
                     m_arvalid, m_rready, msix_valid, be_cmd_valid, be_rsp_ready, be_done_valid, be_ctl_valid,
                     be_buf_req_ready, be_buf_rsp_valid, pready, pslverr, fw_irq, |cfg_flr_done};

  localparam string ControlNames[ControlCount] = '{
      "s_axi_awready_o", "s_axi_wready_o", "s_axi_bvalid_o", "s_axi_arready_o", "s_axi_rvalid_o",
      "m_axi_awvalid_o", "m_axi_wvalid_o", "m_axi_bready_o", "m_axi_arvalid_o", "m_axi_rready_o",
      "msix_valid_o", "be_cmd_valid_o", "be_rsp_ready_o", "be_done_valid_o", "be_ctl_valid_o",
      "be_buf_req_ready_o", "be_buf_rsp_valid_o", "fw_apb_pready_o", "fw_apb_pslverr_o", "fw_irq_o",
      "cfg_flr_done_o"
  };

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned unknown_before_reset = 0;

  task automatic check_known(string when);
    for (int i = 0; i < ControlCount; i++) begin
      checks++;
      if ($isunknown(controls[ControlCount-1-i])) begin
        errors++;
        if (errors <= 20) $display("ERROR: %s is %b %s", ControlNames[i], controls[ControlCount-1-i], when);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    // Outputs before the first reset edge show that the run starts from unknown
    // state, without which the check would prove nothing.
    @(negedge clk_i);
    for (int i = 0; i < ControlCount; i++) if ($isunknown(controls[i])) unknown_before_reset++;
    $display("control outputs unknown before reset: %0d of %0d", unknown_before_reset, ControlCount);
    if (unknown_before_reset == 0) $fatal(1, "FAIL xcheck: no control output is unknown before reset");

    rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    check_known("at the end of reset");
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk_i);
      check_known($sformatf("%0d cycles after reset", cycle + 1));
    end

    if (errors == 0) begin
      $display("PASS xcheck: %0d checks, every control output known from the end of reset for %0d cycles",
               checks, RunCycles);
      $finish;
    end
    $fatal(1, "FAIL xcheck: %0d unknown control outputs in %0d checks", errors, checks);
  end

endmodule
