// Two-port RAM built from platform register files, stacked for depth and side by side for width.
module hn_ram_array_1r1w
  import hn_ram_pkg::*;
#(
    parameter int unsigned Words = 2048,
    parameter int unsigned Width = 176,
    parameter int unsigned Lanes = 1,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1,
    localparam int unsigned LaneW = Width / Lanes
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Lanes-1:0] wmask_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);
  `include "hn_assert.svh"

  localparam hn_ram_plan_t Plan = ram_plan(Words, Width, Lanes, 1'b1);
  localparam hn_macro_e Shape = Plan.shape;
  localparam int unsigned Banks = Plan.banks;
  localparam int unsigned Columns = Plan.columns;
  localparam int unsigned MacroWords = macro_words(Shape);
  localparam int unsigned MacroW = macro_width(Shape);
  localparam int unsigned MacroAddrW = $clog2(MacroWords);
  localparam int unsigned FlopWords = plan_flop_words(Plan.shape, Plan.banks, Words);
  localparam int unsigned FlopAddrW = (FlopWords > 1) ? $clog2(FlopWords) : 1;
  localparam int unsigned Regions = Banks + ((FlopWords != 0) ? 1 : 0);
  localparam int unsigned RegionW = (Regions > 1) ? $clog2(Regions) : 1;
  localparam int unsigned PadW = Columns * MacroW;

  // PENDING WRITE
  // A write reaches the macros one cycle late, from registers. A read of the word being
  // written at the same edge is undefined in a register file, so the written lanes of a
  // read that meets the pending write are taken from it instead. This keeps the old
  // contents for a read of the word written in the same cycle, as the flop array has it.
  // A write taken in the cycle before rst_ni falls is lost with the pending register.
  logic             pend_q;
  logic [AddrW-1:0] pend_addr_q;
  logic [Width-1:0] pend_data_q;
  logic [Lanes-1:0] pend_mask_q;
  logic [Lanes-1:0] fwd_q;
  logic [Width-1:0] fwd_data_q;
  logic             fwd_hit;

  assign fwd_hit = re_i && pend_q && (raddr_i == pend_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      fwd_q  <= '0;
    end else begin
      pend_q <= we_i;
      fwd_q  <= fwd_hit ? pend_mask_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      pend_addr_q <= waddr_i;
      pend_data_q <= wdata_i;
      pend_mask_q <= wmask_i;
    end
    if (fwd_hit) fwd_data_q <= pend_data_q;
  end

  // REGION DECODE
  // Each macro row is a region, and words past the last full row are a region of flops.
  logic [   RegionW-1:0] wregion;
  logic [   RegionW-1:0] rregion;
  logic [   RegionW-1:0] rregion_q;
  logic [MacroAddrW-1:0] wrow;
  logic [MacroAddrW-1:0] rrow;
  logic [     PadW-1:0] wdata_pad;
  logic [     PadW-1:0] wmask_pad;

  if (AddrW > MacroAddrW) begin : g_region
    assign wregion = RegionW'(pend_addr_q[AddrW-1:MacroAddrW]);
    assign rregion = RegionW'(raddr_i[AddrW-1:MacroAddrW]);
  end else begin : g_one_region
    assign wregion = '0;
    assign rregion = '0;
  end
  assign wrow = MacroAddrW'(pend_addr_q);
  assign rrow = MacroAddrW'(raddr_i);

  always_comb begin
    wdata_pad = '0;
    wmask_pad = '0;
    wdata_pad[Width-1:0] = pend_data_q;
    for (int bit_index = 0; bit_index < Width; bit_index++) begin
      wmask_pad[bit_index] = pend_mask_q[bit_index/LaneW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rregion_q <= '0;
    end else if (re_i) begin
      rregion_q <= rregion;
    end
  end

  logic [Regions-1:0][Width-1:0] region_rdata;

  // MACRO ROWS
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic write;
    logic read;
    logic [PadW-1:0] rdata;

    assign write = pend_q && (wregion == RegionW'(bank));
    assign read = re_i && (rregion == RegionW'(bank));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      hn_ram_macro #(
          .Shape(Shape)
      ) u_macro (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (write),
          .waddr_i(wrow),
          .wdata_i(wdata_pad[column*MacroW+:MacroW]),
          .wmask_i(wmask_pad[column*MacroW+:MacroW]),
          .re_i   (read),
          .raddr_i(rrow),
          .rdata_o(rdata[column*MacroW+:MacroW])
      );
    end

    assign region_rdata[bank] = rdata[Width-1:0];
    if (PadW > Width) begin : g_pad
      logic unused_rdata;
      assign unused_rdata = ^rdata[PadW-1:Width];
    end
  end

  // FLOP ROW
  // Registers rather than a memory, so synthesis builds them whatever the array size.
  if (FlopWords != 0) begin : g_flops
    logic [FlopWords-1:0][Width-1:0] mem_q;
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (pend_q && (wregion == RegionW'(Banks))) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (pend_mask_q[lane]) begin
            mem_q[FlopAddrW'(pend_addr_q)][lane*LaneW+:LaneW] <= pend_data_q[lane*LaneW+:LaneW];
          end
        end
      end
      if (re_i && (rregion == RegionW'(Banks))) rdata_q <= mem_q[FlopAddrW'(raddr_i)];
    end

    assign region_rdata[Banks] = rdata_q;
  end

  // READ MUX AND HOLD
  // Both selects are registered with the read. Macro outputs are undefined after a
  // cycle without a read, so the word read is held here until the next read, as the
  // flop array holds it.
  logic             read_q;
  logic [Width-1:0] stored;
  logic [Width-1:0] fresh;
  logic [Width-1:0] hold_q;

  assign stored = region_rdata[rregion_q];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      fresh[lane*LaneW+:LaneW] = fwd_q[lane] ? fwd_data_q[lane*LaneW+:LaneW] :
          stored[lane*LaneW+:LaneW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= re_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) hold_q <= fresh;
  end

  assign rdata_o = read_q ? fresh : hold_q;

  // ASSERTIONS
  `HN_ASSERT(rregion_in_range_a, re_i |-> (32'(rregion) < Regions))
  `HN_ASSERT(wregion_in_range_a, pend_q |-> (32'(wregion) < Regions))
  `HN_ASSERT(shape_fits_a, macro_two_port(Shape))
  `HN_ASSERT_KNOWN(pend_known_a, pend_q)

endmodule
