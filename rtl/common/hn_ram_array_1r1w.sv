// Two-port RAM built from platform register files, stacked for depth and side by side per lane.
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
  localparam int unsigned ColumnsPerLane = Columns / Lanes;

  // PENDING WRITE
  // A write reaches the macros one cycle late, from registers. A read of the word being
  // written at the same edge is undefined in a register file, so the lanes that land
  // with a read are kept beside it and replace the macro data when the addresses match.
  // This keeps the old contents for a read of the word written in the same cycle, as
  // the flop array has it. Only the one-bit match is registered from the read address,
  // so the read data's select comes from registers. A write taken in the cycle before
  // rst_ni falls is lost with the pending register.
  logic             pend_q;
  logic [AddrW-1:0] pend_addr_q;
  logic [Width-1:0] pend_data_q;
  logic [Lanes-1:0] pend_mask_q;
  logic             same_q;  // the last read met the write that landed with it
  logic [Width-1:0] landed_data_q;
  logic [Lanes-1:0] landed_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      same_q <= 1'b0;
    end else begin
      pend_q <= we_i;
      if (re_i) same_q <= pend_q && (raddr_i == pend_addr_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      pend_addr_q <= waddr_i;
      pend_data_q <= wdata_i;
      pend_mask_q <= wmask_i;
    end
    if (re_i) begin
      landed_data_q <= pend_data_q;
      landed_mask_q <= pend_mask_q;
    end
  end

  // REGION DECODE
  // Each macro row is a region, and words past the last full row are a region of flops.
  logic [   RegionW-1:0] wregion;
  logic [   RegionW-1:0] rregion;
  logic [   Regions-1:0] rregion_hot_q;  // one-hot select of the region read
  logic [MacroAddrW-1:0] wrow;
  logic [MacroAddrW-1:0] rrow;

  if (AddrW > MacroAddrW) begin : g_region
    assign wregion = RegionW'(pend_addr_q[AddrW-1:MacroAddrW]);
    assign rregion = RegionW'(raddr_i[AddrW-1:MacroAddrW]);
  end else begin : g_one_region
    assign wregion = '0;
    assign rregion = '0;
  end
  assign wrow = MacroAddrW'(pend_addr_q);
  assign rrow = MacroAddrW'(raddr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rregion_hot_q <= '0;
    end else if (re_i) begin
      for (int index = 0; index < Regions; index++) begin
        rregion_hot_q[index] <= (rregion == RegionW'(index));
      end
    end
  end

  logic [Regions-1:0][Width-1:0] region_rdata;

  // MACRO ROWS
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic write;
    logic read;

    assign write = pend_q && (wregion == RegionW'(bank));
    assign read = re_i && (rregion == RegionW'(bank));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      localparam int unsigned Lane = column / ColumnsPerLane;
      localparam int unsigned Part = column % ColumnsPerLane;
      localparam int unsigned Low = Lane * LaneW + Part * MacroW;
      localparam int unsigned ColumnW = (LaneW - Part * MacroW < MacroW) ?
          LaneW - Part * MacroW : MacroW;

      logic [MacroW-1:0] wdata;
      logic [MacroW-1:0] rdata;

      assign wdata = MacroW'(pend_data_q[Low+:ColumnW]);

      hn_ram_macro #(
          .Shape(Shape)
      ) u_macro (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (write && pend_mask_q[Lane]),
          .waddr_i(wrow),
          .wdata_i(wdata),
          .wmask_i({MacroW{1'b1}}),
          .re_i   (read),
          .raddr_i(rrow),
          .rdata_o(rdata)
      );

      assign region_rdata[bank][Low+:ColumnW] = rdata[ColumnW-1:0];
      if (ColumnW < MacroW) begin : g_pad
        logic unused_rdata;
        assign unused_rdata = ^rdata[MacroW-1:ColumnW];
      end
    end
  end

  // FLOP ROW
  // Registers rather than a memory, so synthesis builds them whatever the array size.
  if (FlopWords != 0) begin : g_flops
    logic [FlopWords-1:0][Width-1:0] mem_q;
    logic [Width-1:0] rdata_q;
    logic write;
    logic read;

    assign write = pend_q && (wregion == RegionW'(Banks));
    assign read = re_i && (rregion == RegionW'(Banks));

    always_ff @(posedge clk_i) begin
      for (int word = 0; word < FlopWords; word++) begin
        if (write && (FlopAddrW'(pend_addr_q) == FlopAddrW'(word))) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            if (pend_mask_q[lane]) mem_q[word][lane*LaneW+:LaneW] <= pend_data_q[lane*LaneW+:LaneW];
          end
        end
        if (read && (FlopAddrW'(raddr_i) == FlopAddrW'(word))) rdata_q <= mem_q[word];
      end
    end

    assign region_rdata[Banks] = rdata_q;
  end

  // READ MUX AND HOLD
  // Macro outputs are undefined after a cycle without a read, so the word read is held
  // here until the next read, as the flop array holds it. Every select comes from
  // registers, and rows, landed write and hold meet in one AND-OR.
  logic                          read_q;
  logic [  Lanes-1:0]            take_landed;
  logic [Regions-1:0][Lanes-1:0] take_region;
  logic [  Width-1:0]            hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= re_i;
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      take_landed[lane] = read_q && same_q && landed_mask_q[lane];
      for (int index = 0; index < Regions; index++) begin
        take_region[index][lane] = read_q && !take_landed[lane] && rregion_hot_q[index];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      rdata_o[lane*LaneW+:LaneW] = ({LaneW{!read_q}} & hold_q[lane*LaneW+:LaneW]) |
          ({LaneW{take_landed[lane]}} & landed_data_q[lane*LaneW+:LaneW]);
      for (int index = 0; index < Regions; index++) begin
        rdata_o[lane*LaneW+:LaneW] = rdata_o[lane*LaneW+:LaneW] |
            ({LaneW{take_region[index][lane]}} & region_rdata[index][lane*LaneW+:LaneW]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) hold_q <= rdata_o;
  end

  // ASSERTIONS
  `HN_ASSERT(rregion_in_range_a, re_i |-> (32'(rregion) < Regions))
  `HN_ASSERT(wregion_in_range_a, pend_q |-> (32'(wregion) < Regions))
  `HN_ASSERT(shape_fits_a, macro_two_port(Shape))
  `HN_ASSERT_KNOWN(pend_known_a, pend_q)

endmodule
