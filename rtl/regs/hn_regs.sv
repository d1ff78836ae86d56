// BAR0 subordinate with the controller registers, doorbells and register windows.
module hn_regs
  import hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // BAR0
    input  logic   [  SAxiIdW-1:0] s_axi_awid_i,
    input  logic   [SAxiAddrW-1:0] s_axi_awaddr_i,
    input  logic   [  AxiLenW-1:0] s_axi_awlen_i,
    input  logic   [          2:0] s_axi_awsize_i,
    input  logic   [          1:0] s_axi_awburst_i,
    input  hn_fn_t                 s_axi_awuser_i,
    input  logic                   s_axi_awvalid_i,
    output logic                   s_axi_awready_o,
    input  logic   [SAxiDataW-1:0] s_axi_wdata_i,
    input  logic   [SAxiStrbW-1:0] s_axi_wstrb_i,
    input  logic                   s_axi_wlast_i,
    input  logic                   s_axi_wvalid_i,
    output logic                   s_axi_wready_o,
    output logic   [  SAxiIdW-1:0] s_axi_bid_o,
    output logic   [          1:0] s_axi_bresp_o,
    output logic                   s_axi_bvalid_o,
    input  logic                   s_axi_bready_i,
    input  logic   [  SAxiIdW-1:0] s_axi_arid_i,
    input  logic   [SAxiAddrW-1:0] s_axi_araddr_i,
    input  logic   [  AxiLenW-1:0] s_axi_arlen_i,
    input  logic   [          2:0] s_axi_arsize_i,
    input  logic   [          1:0] s_axi_arburst_i,
    input  hn_fn_t                 s_axi_aruser_i,
    input  logic                   s_axi_arvalid_i,
    output logic                   s_axi_arready_o,
    output logic   [  SAxiIdW-1:0] s_axi_rid_o,
    output logic   [SAxiDataW-1:0] s_axi_rdata_o,
    output logic   [          1:0] s_axi_rresp_o,
    output logic                   s_axi_rlast_o,
    output logic                   s_axi_rvalid_o,
    input  logic                   s_axi_rready_i,

    // Controller registers of the PF
    input  hn_csts_t        csts_i,
    output hn_cc_t          cc_o,
    output logic            cc_write_o,
    output hn_aqa_t         aqa_o,
    output logic     [63:0] asq_o,
    output logic     [63:0] acq_o,
    output logic     [63:0] cmbmsc_o,

    // Functions
    input  hn_part_t  [NumFunctions-1:0] part_i,
    output logic      [NumFunctions-1:0] fn_enabled_o,  // CC.EN or CSTS.RDY
    output hn_cc_t    [NumFunctions-1:0] fn_cc_o,
    output logic                         evt_valid_o,
    input  logic                         evt_ready_i,
    output hn_event_t                    evt_o,

    // Doorbells
    output logic   db_valid_o,
    input  logic   db_ready_i,
    output hn_db_t db_o,

    // Register windows
    output logic        msix_req_valid_o,
    input  logic        msix_req_ready_i,
    output hn_win_req_t msix_req_o,
    output hn_fn_t      msix_req_fn_o,
    input  logic        msix_rsp_valid_i,
    input  hn_win_rsp_t msix_rsp_i,
    output logic        cmb_req_valid_o,
    input  logic        cmb_req_ready_i,
    output hn_win_req_t cmb_req_o,
    input  logic        cmb_rsp_valid_i,
    input  hn_win_rsp_t cmb_rsp_i
);
  `include "hn_assert.svh"

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] SizeMax = 3'd3;  // 64-bit beats
  localparam logic [31:0] CrtoValue = 32'h0000_001E;  // CRWMT 30, CRIMT 0
  localparam logic [31:0] CmblocValue = 32'h0001_0000;  // BIR 0, OFST 0x10
  localparam logic [31:0] CmbszValue = 32'h0000_8003;  // SZ 8 x 4 KiB, SQS, CQS
  localparam int unsigned CmbWinBytes = CmbBytes;
  localparam int unsigned PbaWords = (NumVectors + 63) / 64;
  localparam logic [SAxiAddrW-1:0] MsixTableEnd = MsixTableBase + SAxiAddrW'(16 * NumVectors);
  localparam logic [SAxiAddrW-1:0] MsixPbaEnd = MsixPbaBase + SAxiAddrW'(8 * PbaWords);
  localparam int unsigned DbIdxW = SAxiAddrW - 2 - Dstrd;
  localparam int unsigned EvtQidW = 12;  // queue number field of EvtBadDoorbell

  typedef enum logic [3:0] {
    StIdle,
    StWData,  // waiting for a W beat
    StWBeat,  // applying the latched beat
    StDbXlate,  // doorbells of the beat to physical queues
    StDoorbell,  // offering doorbells of the beat
    StWinReq,  // offering the window access
    StWinRsp,  // waiting for the window response
    StRBeat,  // decoding a read beat
    StRData,  // offering the R beat
    StBResp
  } regs_state_e;

  typedef enum logic [2:0] {
    RegionRegs,
    RegionDoorbell,
    RegionMsix,  // table and PBA
    RegionCmb,
    RegionCmbVf,  // CMB window seen from a VF
    RegionCmbOff,  // CMB window of the boot build
    RegionNone  // unmapped
  } regs_region_e;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  regs_state_e state_q;
  logic live_q;  // no handshake before the first cycle out of reset
  logic is_write_q;
  logic [SAxiIdW-1:0] id_q;
  hn_fn_t fn_q;  // function of the burst
  logic [SAxiAddrW-1:0] addr_q;
  logic [AxiLenW-1:0] len_q;
  logic [AxiLenW-1:0] beat_q;
  logic [2:0] size_q;
  logic burst_bad_q;
  logic [SAxiDataW-1:0] wdata_q;
  logic [SAxiStrbW-1:0] wstrb_q;
  logic [1:0] resp_q;  // worst response of the burst so far
  logic [SAxiDataW-1:0] rdata_q;
  logic [1:0] rresp_q;
  logic [1:0] db_pend_q;  // dwords of the beat still to offer
  logic win_valid_q;
  logic win_cmb_q;
  hn_win_req_t win_req_q;

  hn_cc_t [NumFunctions-1:0] cc_q;
  hn_aqa_t [NumFunctions-1:0] aqa_q;
  logic [NumFunctions-1:0][63:12] asq_q;
  logic [NumFunctions-1:0][63:12] acq_q;
  logic cmb_cre_q;
  logic cmb_cmse_q;
  logic [63:12] cmb_cba_q;

  // ---------------------------------------------------------------------------
  // FUNCTION OF THE BURST
  // ---------------------------------------------------------------------------
  hn_csts_t [NumFunctions-1:0] fn_csts;
  logic is_pf;
  hn_cc_t cc_fn;
  hn_aqa_t aqa_fn;
  logic [63:12] asq_fn;
  logic [63:12] acq_fn;
  hn_csts_t csts_fn;
  hn_part_t part_fn;

  assign fn_csts[0] = csts_i;
  assign is_pf = (fn_q == '0);

  if (SriovEn) begin : g_fn_select
    assign cc_fn   = cc_q[fn_q];
    assign aqa_fn  = aqa_q[fn_q];
    assign asq_fn  = asq_q[fn_q];
    assign acq_fn  = acq_q[fn_q];
    assign csts_fn = fn_csts[fn_q];
    assign part_fn = part_i[fn_q];
  end else begin : g_pf_select
    assign cc_fn   = cc_q[0];
    assign aqa_fn  = aqa_q[0];
    assign asq_fn  = asq_q[0];
    assign acq_fn  = acq_q[0];
    assign csts_fn = fn_csts[0];
    assign part_fn = part_i[0];
  end

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  regs_region_e region;
  logic last_beat;
  logic [SAxiAddrW-1:0] next_addr;
  logic [SAxiAddrW-1:0] step;
  logic [SAxiAddrW-1:0] qword_addr;
  logic [1:0] db_strobed;

  always_comb begin
    if (addr_q < DoorbellBase) region = RegionRegs;
    else if (addr_q < MsixTableBase) region = RegionDoorbell;
    else if (addr_q < MsixTableEnd) region = RegionMsix;
    else if ((addr_q >= MsixPbaBase) && (addr_q < MsixPbaEnd)) region = RegionMsix;
    else if ((addr_q >= CmbBase) && (addr_q < CmbBase + SAxiAddrW'(CmbWinBytes))) begin
      if (!CmbEn) region = RegionCmbOff;
      else region = is_pf ? RegionCmb : RegionCmbVf;
    end else region = RegionNone;
  end

  assign last_beat = (beat_q == len_q);
  assign step = SAxiAddrW'(1) << size_q;
  assign next_addr = (addr_q & ~(step - 1'b1)) + step;
  assign qword_addr = {addr_q[SAxiAddrW-1:3], 3'b000};
  assign db_strobed[0] = &wstrb_q[1:0];
  assign db_strobed[1] = &wstrb_q[5:4];

  // DOORBELL INDEX
  // Each dword of the beat is a doorbell when it sits on a stride boundary.
  logic [1:0] db_hit;
  logic [1:0][QidW-1:0] db_qid;  // the function's own queue
  logic [1:0] db_is_cq;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      logic [SAxiAddrW-1:0] rel;
      logic [DbIdxW-1:0] idx;
      rel = qword_addr + SAxiAddrW'(4 * half) - DoorbellBase;
      idx = DbIdxW'(rel >> (2 + Dstrd));
      db_is_cq[half] = idx[0];
      db_qid[half] = QidW'(idx >> 1);
      db_hit[half] = ((rel & SAxiAddrW'(DoorbellStride - 1)) == '0) &&
          (32'(idx >> 1) < NumQueues) && db_strobed[half] && cc_fn.en && csts_fn.rdy;
    end
  end

  // DOORBELL TRANSLATION
  // Queue y of a function is pair Q0 + y of its partition entry, and y not
  // below NQ is dropped with an event. The sum and the compare take a cycle.
  logic [1:0][QidW-1:0] db_phys;
  logic [1:0] db_bad;

  if (SriovEn) begin : g_db_xlate
    logic [1:0][QidW-1:0] phys_q;
    logic [1:0] bad_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phys_q <= '0;
        bad_q  <= '0;
      end else if (state_q == StDbXlate) begin
        for (int half = 0; half < 2; half++) begin
          phys_q[half] <= part_fn.first_qp + db_qid[half];
          bad_q[half]  <= (PartCountW'(db_qid[half]) >= part_fn.num_qp);
        end
      end
    end

    assign db_phys = phys_q;
    assign db_bad  = bad_q;
  end else begin : g_db_direct
    assign db_phys = db_qid;
    assign db_bad  = '0;
  end

  // ---------------------------------------------------------------------------
  // REGISTER READ
  // ---------------------------------------------------------------------------
  hn_cap_t cap;
  logic cmb_bad_addr;
  logic [31:0] cmbsts;
  logic [SAxiDataW-1:0] reg_rdata;

  always_comb begin
    cap = '0;
    cap.mqes = Mqes;
    cap.cqr = CapCqr;
    cap.ams = {1'b0, WrrEn};
    cap.to = CapTimeout;
    cap.dstrd = 4'(Dstrd);
    cap.css = 8'h01;
    cap.mpsmin = MpsMin;
    cap.mpsmax = MpsMax;
    cap.cmbs = CmbEn;
    cap.crms_crwms = 1'b1;
  end

  // CBAI: a base in the last 32 KiB of the address space would wrap the buffer
  assign cmb_bad_addr = (&cmb_cba_q[63:15]) && (cmb_cba_q[14:12] != '0);
  assign cmbsts = {31'b0, CmbEn && cmb_cmse_q && cmb_bad_addr};

  // The CMB registers exist in the PF alone.
  always_comb begin
    reg_rdata = '0;
    unique case (qword_addr)
      RegCap: reg_rdata = cap;
      RegVs: reg_rdata = {32'b0, VsValue};
      RegIntmc: reg_rdata = {32'(cc_fn), 32'b0};
      RegCsts - 'h4: reg_rdata = {28'b0, csts_fn.shst, csts_fn.cfs, csts_fn.rdy, 32'b0};
      RegNssr: reg_rdata = {32'(aqa_fn), 32'b0};
      RegAsq: reg_rdata = {asq_fn, 12'b0};
      RegAcq: reg_rdata = {acq_fn, 12'b0};
      RegCmbloc: begin
        if (CmbEn && is_pf && cmb_cre_q) reg_rdata = {CmbszValue, CmblocValue};
      end
      RegCmbmsc: begin
        if (CmbEn && is_pf) reg_rdata = {cmb_cba_q, 10'b0, cmb_cmse_q, cmb_cre_q};
      end
      RegCmbsts: begin
        if (is_pf) reg_rdata = {32'b0, cmbsts};
      end
      RegCrto: reg_rdata = {32'b0, CrtoValue};
      default: reg_rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // REGISTER WRITE
  // ---------------------------------------------------------------------------
  // Each strobed byte is written, and the fields of the result are then
  // filtered by the register's rules.
  logic reg_beat;
  logic reg_stall;  // a failed VF enable waits for the event register
  logic reg_write;
  logic [1:0] wr_dw;  // dwords with a strobed byte
  logic [SAxiAddrW-1:0] wr_addr;
  logic [SAxiDataW-1:0] byte_mask;
  hn_cc_t cc_wr;
  hn_cc_t cc_new;
  hn_aqa_t aqa_wr;
  logic [63:0] asq_wr;
  logic [63:0] acq_wr;
  logic [63:0] cmbmsc_wr;
  logic cc_beat;
  logic cc_hit;

  assign reg_beat = (state_q == StWBeat) && !burst_bad_q && (region == RegionRegs);
  assign reg_write = reg_beat && !reg_stall;
  assign wr_dw[0] = reg_write && (wstrb_q[3:0] != '0);
  assign wr_dw[1] = reg_write && (wstrb_q[7:4] != '0);
  assign wr_addr = qword_addr;
  assign cc_beat = reg_beat && (wstrb_q[7:4] != '0) && (wr_addr == RegIntmc);
  assign cc_hit = wr_dw[1] && (wr_addr == RegIntmc);

  always_comb begin
    for (int b = 0; b < SAxiStrbW; b++) byte_mask[8*b+:8] = {8{wstrb_q[b]}};
  end

  assign cc_wr = hn_cc_t'((32'(cc_fn) & ~byte_mask[63:32]) | (wdata_q[63:32] & byte_mask[63:32]));
  assign aqa_wr = hn_aqa_t'((32'(aqa_fn) & ~byte_mask[63:32]) | (wdata_q[63:32] & byte_mask[63:32]));
  assign asq_wr = ({asq_fn, 12'b0} & ~byte_mask) | (wdata_q & byte_mask);
  assign acq_wr = ({acq_fn, 12'b0} & ~byte_mask) | (wdata_q & byte_mask);
  assign cmbmsc_wr = (cmbmsc_o & ~byte_mask) | (wdata_q & byte_mask);

  // CSS, MPS and AMS keep their values while a write leaves EN at 1.
  always_comb begin
    cc_new = cc_fn;
    cc_new.en = cc_wr.en;
    cc_new.shn = cc_wr.shn;
    cc_new.iosqes = cc_wr.iosqes;
    cc_new.iocqes = cc_wr.iocqes;
    if (!(cc_fn.en && cc_wr.en)) begin
      cc_new.css = cc_wr.css;
      cc_new.mps = cc_wr.mps;
      cc_new.ams = cc_wr.ams;
    end
  end

  for (genvar f = 0; f < NumFunctions; f++) begin : g_fn_regs
    logic mine;

    assign mine = (fn_q == hn_fn_t'(f));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cc_q[f]  <= '0;
        aqa_q[f] <= '0;
        asq_q[f] <= '0;
        acq_q[f] <= '0;
      end else if (mine) begin
        if (cc_hit) cc_q[f] <= cc_new;
        if (wr_dw[1] && (wr_addr == RegNssr)) begin
          aqa_q[f].asqs <= aqa_wr.asqs;
          aqa_q[f].acqs <= aqa_wr.acqs;
        end
        if (wr_addr == RegAsq) begin
          if (wr_dw[0]) asq_q[f][31:12] <= asq_wr[31:12];
          if (wr_dw[1]) asq_q[f][63:32] <= asq_wr[63:32];
        end
        if (wr_addr == RegAcq) begin
          if (wr_dw[0]) acq_q[f][31:12] <= acq_wr[31:12];
          if (wr_dw[1]) acq_q[f][63:32] <= acq_wr[63:32];
        end
      end
    end
  end

  if (CmbEn) begin : g_cmb_regs
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmb_cre_q  <= 1'b0;
        cmb_cmse_q <= 1'b0;
        cmb_cba_q  <= '0;
      end else if (is_pf && (wr_addr == RegCmbmsc)) begin
        if (wr_dw[0]) begin
          cmb_cre_q <= cmbmsc_wr[0];
          cmb_cmse_q <= cmbmsc_wr[1];
          cmb_cba_q[31:12] <= cmbmsc_wr[31:12];
        end
        if (wr_dw[1]) cmb_cba_q[63:32] <= cmbmsc_wr[63:32];
      end
    end
  end else begin : g_no_cmb_regs
    assign cmb_cre_q  = 1'b0;
    assign cmb_cmse_q = 1'b0;
    assign cmb_cba_q  = '0;
  end

  assign cc_o = cc_q[0];
  assign cc_write_o = cc_hit && is_pf;
  assign aqa_o = aqa_q[0];
  assign asq_o = {asq_q[0], 12'b0};
  assign acq_o = {acq_q[0], 12'b0};
  assign cmbmsc_o = {cmb_cba_q, 10'b0, cmb_cmse_q, cmb_cre_q};
  assign fn_cc_o = cc_q;

  for (genvar f = 0; f < NumFunctions; f++) begin : g_fn_enabled
    assign fn_enabled_o[f] = cc_q[f].en || fn_csts[f].rdy;
  end

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  logic evt_free;
  logic db_evt;  // doorbell past the function's queues
  logic en_evt;  // VF enable that failed its checks
  logic [5:0] en_bad;  // checks failed, as the argument of EvtBadEnable
  logic db_half;

  assign evt_free = !evt_valid_o || evt_ready_i;
  assign db_half  = !db_pend_q[0];
  assign db_evt   = (state_q == StDoorbell) && (db_pend_q != '0) && db_bad[db_half] && evt_free;

  // A VF keeps its own CSTS until the VF enable is built: RDY stays 0, and CFS
  // records an enable that failed, until EN is cleared.
  if (SriovEn) begin : g_vf_csts
    logic vf_enable;
    logic [NumFunctions-1:1] cfs_q;
    logic evt_valid_q;
    hn_event_t evt_q;

    assign vf_enable = cc_beat && !is_pf && !cc_fn.en && cc_new.en;
    assign en_bad[0] = (cc_new.mps > MpsMax);
    assign en_bad[1] = (cc_new.css != 3'b000);
    assign en_bad[2] = (cc_new.ams != AmsRoundRobin) && (cc_new.ams != AmsWrrUrgent);
    assign en_bad[3] = (aqa_fn.asqs == '0);
    assign en_bad[4] = (aqa_fn.acqs == '0);
    assign en_bad[5] = (part_fn.num_qp == '0) && (part_fn.num_vec == '0) && (part_fn.limit == '0);
    assign en_evt = vf_enable && (en_bad != '0);
    assign reg_stall = en_evt && !evt_free;

    for (genvar f = 1; f < NumFunctions; f++) begin : g_vf
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) cfs_q[f] <= 1'b0;
        else if ((fn_q == hn_fn_t'(f)) && en_evt && !reg_stall) cfs_q[f] <= 1'b1;
        else if ((fn_q == hn_fn_t'(f)) && cc_hit && !cc_new.en) cfs_q[f] <= 1'b0;
      end

      assign fn_csts[f] = '{cfs: cfs_q[f], default: '0};
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        evt_valid_q <= 1'b0;
        evt_q <= '{code: EvtBadDoorbell, arg: '0, fn: '0};
      end else if (en_evt && evt_free) begin
        evt_valid_q <= 1'b1;
        evt_q.code  <= EvtBadEnable;
        evt_q.arg   <= {26'd0, en_bad};
        evt_q.fn    <= fn_q;
      end else if (db_evt) begin
        evt_valid_q <= 1'b1;
        evt_q.code <= EvtBadDoorbell;
        evt_q.arg <= {
          db_is_cq[db_half],
          3'b000,
          EvtQidW'(db_qid[db_half]),
          db_half ? wdata_q[47:32] : wdata_q[15:0]
        };
        evt_q.fn <= fn_q;
      end else if (evt_ready_i) begin
        evt_valid_q <= 1'b0;
      end
    end

    assign evt_valid_o = evt_valid_q;
    assign evt_o = evt_q;
  end else begin : g_no_vf_csts
    assign en_bad = '0;
    assign en_evt = 1'b0;
    assign reg_stall = 1'b0;
    assign evt_valid_o = 1'b0;
    assign evt_o = '{code: EvtBadDoorbell, arg: '0, fn: '0};
  end

  // ---------------------------------------------------------------------------
  // WINDOW ACCESS
  // ---------------------------------------------------------------------------
  logic win_rsp_valid;
  hn_win_rsp_t win_rsp;
  hn_win_req_t win_req;

  always_comb begin
    win_req.we = is_write_q;
    win_req.addr = (region == RegionCmb) ? WinAddrW'(qword_addr - CmbBase) :
        WinAddrW'(qword_addr - MsixTableBase);
    win_req.wdata = is_write_q ? wdata_q : '0;
    win_req.strb = is_write_q ? wstrb_q : '0;
  end

  assign win_rsp_valid = win_cmb_q ? (CmbEn && cmb_rsp_valid_i) : msix_rsp_valid_i;
  assign win_rsp = win_cmb_q ? cmb_rsp_i : msix_rsp_i;

  // The MSI-X window keeps the function's own offset, so hn_intr translates it.
  assign msix_req_valid_o = win_valid_q && !win_cmb_q;
  assign msix_req_o = win_req_q;
  assign msix_req_fn_o = fn_q;
  assign cmb_req_valid_o = CmbEn && win_valid_q && win_cmb_q;
  assign cmb_req_o = win_req_q;

  // ---------------------------------------------------------------------------
  // DOORBELL OUTPUT
  // ---------------------------------------------------------------------------
  assign db_valid_o = (state_q == StDoorbell) && (db_pend_q != '0) && !db_bad[db_half];
  assign db_o.qid = db_phys[db_half];
  assign db_o.is_cq = db_is_cq[db_half];
  assign db_o.value = db_half ? wdata_q[47:32] : wdata_q[15:0];

  // ---------------------------------------------------------------------------
  // TRANSACTION CONTROL
  // ---------------------------------------------------------------------------
  logic aw_take;
  logic ar_take;
  logic w_take;
  logic r_take;
  logic win_take;
  logic db_step;  // a dword of the beat forwarded or dropped
  logic beat_done;
  logic [1:0] beat_resp;

  assign s_axi_awready_o = live_q && (state_q == StIdle);
  assign s_axi_arready_o = live_q && (state_q == StIdle) && !s_axi_awvalid_i;
  assign s_axi_wready_o = (state_q == StWData);
  assign aw_take = s_axi_awvalid_i && s_axi_awready_o;
  assign ar_take = s_axi_arvalid_i && s_axi_arready_o;
  assign w_take = s_axi_wvalid_i && s_axi_wready_o;
  assign r_take = s_axi_rvalid_o && s_axi_rready_i;
  assign win_take = (msix_req_valid_o && msix_req_ready_i) || (cmb_req_valid_o && cmb_req_ready_i);
  assign db_step = (db_valid_o && db_ready_i) || db_evt;

  // A write beat ends once its effect is applied or handed on.
  always_comb begin
    beat_done = 1'b0;
    beat_resp = AxiOkay;
    if (burst_bad_q || (region == RegionCmbOff)) beat_resp = AxiSlvErr;
    else if (region == RegionNone) beat_resp = AxiDecErr;
    unique case (state_q)
      StWBeat:
      beat_done = burst_bad_q || ((region == RegionRegs) && !reg_stall) || (region == RegionNone) ||
          (region == RegionCmbOff) || (region == RegionCmbVf) ||
          ((region == RegionDoorbell) && (db_hit == '0));
      StDoorbell: beat_done = db_step && !(db_pend_q[0] && db_pend_q[1]);
      StWinRsp: begin
        beat_done = is_write_q && win_rsp_valid;
        if (win_rsp.err) beat_resp = AxiSlvErr;
      end
      default: ;
    endcase
  end

  if (SriovEn) begin : g_fn_capture
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) fn_q <= '0;
      else if (aw_take) fn_q <= s_axi_awuser_i;
      else if (ar_take) fn_q <= s_axi_aruser_i;
    end
  end else begin : g_pf_only
    logic unused_user;
    assign unused_user = ^{s_axi_awuser_i, s_axi_aruser_i, part_i, evt_ready_i, en_bad};
    assign fn_q = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      state_q <= StIdle;
      is_write_q <= 1'b0;
      id_q <= '0;
      addr_q <= '0;
      len_q <= '0;
      beat_q <= '0;
      size_q <= '0;
      burst_bad_q <= 1'b0;
      wdata_q <= '0;
      wstrb_q <= '0;
      resp_q <= AxiOkay;
      rdata_q <= '0;
      rresp_q <= AxiOkay;
      db_pend_q <= '0;
      win_valid_q <= 1'b0;
      win_cmb_q <= 1'b0;
      win_req_q <= '0;
    end else begin
      live_q <= 1'b1;
      if (win_take) win_valid_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (aw_take || ar_take) begin
            is_write_q <= aw_take;
            id_q <= aw_take ? s_axi_awid_i : s_axi_arid_i;
            addr_q <= aw_take ? s_axi_awaddr_i : s_axi_araddr_i;
            len_q <= aw_take ? s_axi_awlen_i : s_axi_arlen_i;
            size_q <= aw_take ? s_axi_awsize_i : s_axi_arsize_i;
            burst_bad_q <= aw_take ?
                ((s_axi_awburst_i != BurstIncr) || (s_axi_awsize_i > SizeMax)) :
                ((s_axi_arburst_i != BurstIncr) || (s_axi_arsize_i > SizeMax));
            beat_q <= '0;
            resp_q <= AxiOkay;
            wstrb_q <= '0;
            state_q <= aw_take ? StWData : StRBeat;
          end
        end
        StWData: begin
          if (w_take) begin
            wdata_q <= s_axi_wdata_i;
            wstrb_q <= s_axi_wstrb_i;
            state_q <= StWBeat;
          end
        end
        StWBeat: begin
          if (!burst_bad_q && (region == RegionDoorbell) && (db_hit != '0)) begin
            db_pend_q <= db_hit;
            state_q   <= SriovEn ? StDbXlate : StDoorbell;
          end else if (!burst_bad_q && ((region == RegionMsix) || (region == RegionCmb))) begin
            win_valid_q <= 1'b1;
            win_cmb_q <= (region == RegionCmb);
            win_req_q <= win_req;
            state_q <= StWinReq;
          end
        end
        StDbXlate: state_q <= StDoorbell;
        StDoorbell: begin
          if (db_step) db_pend_q[db_half] <= 1'b0;
        end
        StWinReq: begin
          if (win_take) state_q <= StWinRsp;
        end
        StWinRsp: begin
          if (win_rsp_valid && !is_write_q) begin
            rdata_q <= win_rsp.rdata;
            rresp_q <= win_rsp.err ? AxiSlvErr : AxiOkay;
            state_q <= StRData;
          end
        end
        StRBeat: begin
          rdata_q <= '0;
          rresp_q <= beat_resp;
          if (burst_bad_q || (region == RegionNone) || (region == RegionCmbOff) ||
              (region == RegionCmbVf)) begin
            state_q <= StRData;
          end else if ((region == RegionMsix) || (region == RegionCmb)) begin
            win_valid_q <= 1'b1;
            win_cmb_q <= (region == RegionCmb);
            win_req_q <= win_req;
            state_q <= StWinReq;
          end else begin
            if (region == RegionRegs) rdata_q <= reg_rdata;
            state_q <= StRData;
          end
        end
        StRData: begin
          if (r_take) begin
            if (last_beat) begin
              state_q <= StIdle;
            end else begin
              addr_q  <= next_addr;
              beat_q  <= beat_q + 1'b1;
              state_q <= StRBeat;
            end
          end
        end
        StBResp: begin
          if (s_axi_bready_i) state_q <= StIdle;
        end
        default:   state_q <= StIdle;
      endcase

      // DECERR outranks SLVERR in the B of a burst
      if (beat_done) begin
        if ((beat_resp == AxiDecErr) || ((beat_resp == AxiSlvErr) && (resp_q != AxiDecErr))) begin
          resp_q <= beat_resp;
        end
        if (last_beat) begin
          state_q <= StBResp;
        end else begin
          addr_q  <= next_addr;
          beat_q  <= beat_q + 1'b1;
          state_q <= StWData;
        end
      end
    end
  end

  assign s_axi_bvalid_o = (state_q == StBResp);
  assign s_axi_bid_o = id_q;
  assign s_axi_bresp_o = resp_q;
  assign s_axi_rvalid_o = (state_q == StRData);
  assign s_axi_rid_o = id_q;
  assign s_axi_rdata_o = rdata_q;
  assign s_axi_rresp_o = rresp_q;
  assign s_axi_rlast_o = last_beat;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{csts_i.reserved_7, cc_wr.reserved_25, cc_wr.crime, cc_wr.reserved_1,
                    aqa_wr.reserved_28, aqa_wr.reserved_12, asq_wr[11:0], acq_wr[11:0],
                    cmbmsc_wr, csts_i.st, csts_i.pp, csts_i.nssro, s_axi_wlast_i,
                    cmb_rsp_i, cmb_rsp_valid_i, cmb_req_ready_i, part_fn, csts_fn, cc_beat};

  `HN_ASSERT_STABLE(db_stable_a, db_valid_o, db_ready_i, db_o)
  `HN_ASSERT_STABLE(evt_stable_a, evt_valid_o, evt_ready_i, evt_o)
  `HN_ASSERT_STABLE(msix_req_stable_a, msix_req_valid_o, msix_req_ready_i, {msix_req_o,
                                                                            msix_req_fn_o})
  `HN_ASSERT_STABLE(cmb_req_stable_a, cmb_req_valid_o, cmb_req_ready_i, cmb_req_o)
  `HN_ASSERT_STABLE(b_stable_a, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o})
  `HN_ASSERT_STABLE(r_stable_a, s_axi_rvalid_o, s_axi_rready_i, {s_axi_rid_o, s_axi_rdata_o,
                                                                 s_axi_rresp_o, s_axi_rlast_o})
  `HN_ASSERT(wlast_matches_len_a, w_take |-> (s_axi_wlast_i == last_beat))
  `HN_ASSERT(one_window_at_a_time_a, win_valid_q |-> (state_q == StWinReq))
  `HN_ASSERT(no_stray_window_rsp_a,
             msix_rsp_valid_i || (CmbEn && cmb_rsp_valid_i) |-> (state_q == StWinRsp))
  `HN_ASSERT(doorbell_in_range_a, db_valid_o |-> (32'(db_o.qid) < NumQueues))
  `HN_ASSERT(function_exists_a, 32'(fn_q) < NumFunctions)
  `HN_ASSERT(vf_cmb_closed_a, cmb_req_valid_o |-> is_pf)
  `HN_ASSERT_KNOWN(awready_known_a, s_axi_awready_o)
  `HN_ASSERT_KNOWN(arready_known_a, s_axi_arready_o)
  `HN_COVER(two_doorbells_in_a_beat_c, (state_q == StDoorbell) && (db_pend_q == 2'b11))
  `HN_COVER(doorbell_past_queues_c, db_evt)
  `HN_COVER(vf_enable_refused_c, en_evt)

endmodule
