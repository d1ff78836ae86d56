// MSI-X table RAM with its BAR0 window, shared with the initializers and message reads.
module hn_intr_table
  import hn_pkg::*;
#(
    parameter  int unsigned PbaWords  = 1,
    parameter  int unsigned PbaIdxW   = 1,
    parameter  int unsigned PbaBits   = 64,
    localparam int unsigned EntryBits = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input hn_part_t [NumFunctions-1:0] part_i,

    // BAR0 window
    input  logic                      win_req_valid_i,
    output logic                      win_req_ready_o,
    input  hn_win_req_t               win_req_i,
    input  hn_fn_t                    win_fn_i,
    output logic                      win_rsp_valid_o,
    output hn_win_rsp_t               win_rsp_o,
    input  logic        [PbaBits-1:0] pba_i,

    // Ranged initializer of a partition commit
    input logic            hold_i,          // it runs or waits for the port
    input logic            vinit_active_i,
    input logic [VecW-1:0] vinit_vec_i,

    // Message reads, taken only while the port is free
    output logic                 port_free_o,
    input  logic                 msg_read_i,
    input  logic [     VecW-1:0] msg_vec_i,
    output logic [EntryBits-1:0] rdata_o,

    // Mask bit written by the window
    output logic            mask_write_o,
    output logic [VecW-1:0] mask_vec_o,
    output logic            mask_value_o,

    output logic init_o,  // reset initializer runs
    output logic busy_o   // a window access is in flight
);
  `include "hn_assert.svh"

  localparam logic [WinAddrW-1:0] PbaOffset = WinAddrW'(MsixPbaBase - MsixTableBase);
  localparam logic [WinAddrW-1:0] WinEnd = WinAddrW'({PbaOffset, 1'b0});

  // Window writes read the entry and write back the strobed bytes a cycle
  // later, because the table has no byte write mask.
  logic tbl_init_q;
  logic [VecW-1:0] tbl_init_idx_q;
  logic tbl_req;
  logic tbl_we;
  logic [VecW-1:0] tbl_addr;
  logic [EntryBits-1:0] tbl_wdata;
  logic [EntryBits-1:0] tbl_rdata;

  logic win_take;
  logic win_table;
  logic win_pba;
  logic win_err;
  logic [VecW-1:0] win_phys;  // physical vector of a table access
  logic win_owned;  // the function holds the vector
  logic win_pba_view;  // PBA read answered by the function view
  logic pba_busy;
  logic pba_rsp_valid;
  logic [63:0] pba_rsp_rdata;
  logic [11:0] win_entry;
  logic [10:0] pba_idx;
  logic [PbaIdxW-1:0] pba_word;

  assign win_entry = win_req_i.addr[15:4];
  assign pba_idx = 11'((win_req_i.addr - PbaOffset) >> 3);
  assign pba_word = pba_idx[PbaIdxW-1:0];
  assign win_table = (win_req_i.addr < PbaOffset) && (32'(win_entry) < NumVectors);
  assign win_pba = (win_req_i.addr >= PbaOffset) && (win_req_i.addr < WinEnd) &&
      (32'(pba_idx) < PbaWords);
  assign win_err = !win_table && !win_pba;

  logic w1_valid_q;
  logic w1_table_q;
  logic w1_we_q;
  logic w1_half_q;
  logic [VecW-1:0] w1_vec_q;
  logic [SAxiDataW-1:0] w1_wdata_q;
  logic [SAxiStrbW-1:0] w1_strb_q;
  logic [SAxiDataW-1:0] w1_rdata_q;
  logic w1_err_q;
  logic w1_write;
  logic [SAxiDataW-1:0] w1_old;
  logic [SAxiDataW-1:0] w1_merged;
  logic [EntryBits-1:0] w1_entry;

  assign w1_write = w1_valid_q && w1_table_q && w1_we_q;
  assign w1_old   = w1_half_q ? tbl_rdata[127:64] : tbl_rdata[63:0];

  always_comb begin
    for (int b = 0; b < SAxiStrbW; b++) begin
      w1_merged[8*b+:8] = w1_strb_q[b] ? w1_wdata_q[8*b+:8] : w1_old[8*b+:8];
    end
    w1_entry = w1_half_q ? {w1_merged, tbl_rdata[63:0]} : {tbl_rdata[127:64], w1_merged};
    // Message Address bits 1:0 and Vector Control bits 31:1 read as zero
    w1_entry[1:0] = 2'b00;
    w1_entry[127:97] = '0;
  end

  assign win_req_ready_o = !tbl_init_q && !w1_valid_q && !clear_i && !pba_busy && !hold_i;
  assign win_take = win_req_valid_i && win_req_ready_o;
  assign port_free_o = !tbl_init_q && !win_take && !w1_write && !vinit_active_i;

  always_comb begin
    tbl_req = 1'b0;
    tbl_we = 1'b0;
    tbl_addr = win_phys;
    tbl_wdata = w1_entry;
    if (tbl_init_q) begin
      tbl_req = 1'b1;
      tbl_we = 1'b1;
      tbl_addr = tbl_init_idx_q;
      tbl_wdata = {32'h1, 96'h0};
    end else if (w1_write) begin
      tbl_req  = 1'b1;
      tbl_we   = 1'b1;
      tbl_addr = w1_vec_q;
    end else if (vinit_active_i) begin
      tbl_req = 1'b1;
      tbl_we = 1'b1;
      tbl_addr = vinit_vec_i;
      tbl_wdata = {32'h1, 96'h0};
    end else if (win_take && win_table && win_owned) begin
      tbl_req = 1'b1;
    end else if (msg_read_i) begin
      tbl_req  = 1'b1;
      tbl_addr = msg_vec_i;
    end
  end

  hn_ram_1p #(
      .Words(NumVectors),
      .Width(EntryBits)
  ) u_table_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (tbl_req),
      .we_i   (tbl_we),
      .addr_i (tbl_addr),
      .wdata_i(tbl_wdata),
      .wmask_i(1'b1),
      .rdata_o(tbl_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_init_q <= 1'b1;
      tbl_init_idx_q <= '0;
    end else if (tbl_init_q) begin
      tbl_init_idx_q <= tbl_init_idx_q + 1'b1;
      if (tbl_init_idx_q == VecW'(NumVectors - 1)) tbl_init_q <= 1'b0;
    end
  end

  // FUNCTION VIEW
  if (SriovEn) begin : g_fn
    hn_intr_window #(
        .PbaIdxW(PbaIdxW),
        .PbaBits(PbaBits)
    ) u_window (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .part_i     (part_i),
        .fn_i       (win_fn_i),
        .entry_i    (win_entry),
        .word_i     (pba_word),
        .vec_o      (win_phys),
        .owned_o    (win_owned),
        .pba_read_i (win_pba_view),
        .pba_i      (pba_i),
        .busy_o     (pba_busy),
        .rsp_valid_o(pba_rsp_valid),
        .rsp_rdata_o(pba_rsp_rdata)
    );

    assign win_pba_view = win_take && win_pba && !win_req_i.we;
  end else begin : g_pf
    assign win_phys = VecW'(win_entry);
    assign win_owned = 1'b1;
    assign win_pba_view = 1'b0;
    assign pba_busy = 1'b0;
    assign pba_rsp_valid = 1'b0;
    assign pba_rsp_rdata = '0;

    logic unused_fn;
    assign unused_fn = ^{part_i, win_fn_i};
  end

  // WINDOW RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q <= 1'b0;
      w1_table_q <= 1'b0;
      w1_we_q <= 1'b0;
      w1_half_q <= 1'b0;
      w1_vec_q <= '0;
      w1_wdata_q <= '0;
      w1_strb_q <= '0;
      w1_rdata_q <= '0;
      w1_err_q <= 1'b0;
    end else begin
      w1_valid_q <= win_take && !win_pba_view;
      if (win_take) begin
        w1_table_q <= win_table && win_owned;
        w1_we_q <= win_req_i.we;
        w1_half_q <= win_req_i.addr[3];
        w1_vec_q <= win_phys;
        w1_wdata_q <= win_req_i.wdata;
        w1_strb_q <= win_req_i.strb;
        w1_err_q <= win_err;
        w1_rdata_q <= '0;
        if (win_pba && !win_req_i.we && !SriovEn) w1_rdata_q <= pba_i[pba_word*64+:64];
      end
    end
  end

  assign win_rsp_valid_o = w1_valid_q || pba_rsp_valid;
  assign win_rsp_o.rdata = pba_rsp_valid ? pba_rsp_rdata : (w1_table_q && !w1_we_q) ? w1_old :
      w1_rdata_q;
  assign win_rsp_o.err = w1_err_q && !pba_rsp_valid;

  assign rdata_o = tbl_rdata;
  assign mask_write_o = w1_write && w1_half_q && w1_strb_q[4];
  assign mask_vec_o = w1_vec_q;
  assign mask_value_o = w1_wdata_q[32];
  assign init_o = tbl_init_q;
  assign busy_o = w1_valid_q || pba_busy;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(win_req_stable_a, win_req_valid_i, win_req_ready_o, win_req_i)
  `HN_ASSERT(one_rsp_per_req_a, win_take && !win_pba_view |=> win_rsp_valid_o)
  `HN_ASSERT(one_rsp_at_once_a, !(w1_valid_q && pba_rsp_valid))
  `HN_ASSERT(table_port_shared_a, !(msg_read_i && !port_free_o))

endmodule
