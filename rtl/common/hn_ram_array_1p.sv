// One-port RAM built from platform macros, stacked for depth and side by side per lane.
module hn_ram_array_1p
  import hn_ram_pkg::*;
#(
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 256,
    parameter int unsigned Lanes = 8,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1,
    localparam int unsigned LaneW = Width / Lanes
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Lanes-1:0] wmask_i,
    output logic [Width-1:0] rdata_o
);
  `include "hn_assert.svh"

  localparam hn_ram_plan_t Plan = ram_plan(Words, Width, Lanes, 1'b0);
  localparam hn_macro_e Shape = Plan.shape;
  localparam int unsigned Banks = Plan.banks;
  localparam int unsigned Columns = Plan.columns;
  localparam int unsigned ColumnsPerLane = Columns / Lanes;
  localparam int unsigned MacroWords = macro_words(Shape);
  localparam int unsigned MacroW = macro_width(Shape);
  localparam int unsigned MacroAddrW = $clog2(MacroWords);
  localparam int unsigned FlopWords = plan_flop_words(Plan.shape, Plan.banks, Words);
  localparam int unsigned FlopAddrW = (FlopWords > 1) ? $clog2(FlopWords) : 1;
  localparam int unsigned Regions = Banks + ((FlopWords != 0) ? 1 : 0);
  localparam int unsigned RegionW = (Regions > 1) ? $clog2(Regions) : 1;

  // REGION DECODE
  // Each macro row is a region, and words past the last full row are a region of flops.
  logic [   RegionW-1:0] region;
  logic [   Regions-1:0] region_hot_q;  // one-hot select of the region read
  logic [MacroAddrW-1:0] row;
  logic                  read;

  if (AddrW > MacroAddrW) begin : g_region
    assign region = RegionW'(addr_i[AddrW-1:MacroAddrW]);
  end else begin : g_one_region
    assign region = '0;
  end
  assign row = MacroAddrW'(addr_i);
  assign read = req_i && !we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_hot_q <= '0;
    end else if (read) begin
      for (int index = 0; index < Regions; index++) begin
        region_hot_q[index] <= (region == RegionW'(index));
      end
    end
  end

  logic [Regions-1:0][Width-1:0] region_rdata;

  // MACRO ROWS
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic hit;
    assign hit = req_i && (region == RegionW'(bank));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      localparam int unsigned Lane = column / ColumnsPerLane;
      localparam int unsigned Part = column % ColumnsPerLane;
      localparam int unsigned Low = Lane * LaneW + Part * MacroW;
      localparam int unsigned ColumnW = (LaneW - Part * MacroW < MacroW) ?
          LaneW - Part * MacroW : MacroW;

      logic [MacroW-1:0] wdata;
      logic [MacroW-1:0] rdata;

      assign wdata = MacroW'(wdata_i[Low+:ColumnW]);

      hn_ram_macro #(
          .Shape(Shape)
      ) u_macro (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (hit && we_i && wmask_i[Lane]),
          .waddr_i(row),
          .wdata_i(wdata),
          .wmask_i({MacroW{1'b1}}),
          .re_i   (hit && !we_i),
          .raddr_i(row),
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
    logic [FlopAddrW-1:0] index;
    logic hit;

    assign index = FlopAddrW'(addr_i);
    assign hit = req_i && (region == RegionW'(Banks));

    always_ff @(posedge clk_i) begin
      for (int word = 0; word < FlopWords; word++) begin
        if (hit && (index == FlopAddrW'(word))) begin
          if (we_i) begin
            for (int lane = 0; lane < Lanes; lane++) begin
              if (wmask_i[lane]) mem_q[word][lane*LaneW+:LaneW] <= wdata_i[lane*LaneW+:LaneW];
            end
          end else begin
            rdata_q <= mem_q[word];
          end
        end
      end
    end

    assign region_rdata[Banks] = rdata_q;
  end

  // READ MUX AND HOLD
  // Macro outputs are undefined after a cycle without a read, so the word read is held
  // here until the next read, as the flop array holds it. Every select comes from
  // registers, and rows and hold meet in one AND-OR.
  logic             read_q;
  logic [Width-1:0] hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  always_comb begin
    rdata_o = {Width{!read_q}} & hold_q;
    for (int index = 0; index < Regions; index++) begin
      rdata_o = rdata_o | ({Width{read_q && region_hot_q[index]}} & region_rdata[index]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) hold_q <= rdata_o;
  end

  // ASSERTIONS
  `HN_ASSERT(region_in_range_a, req_i |-> (32'(region) < Regions))
  `HN_ASSERT(flop_index_in_range_a, req_i && (32'(region) == Banks) |-> (32'(row) < FlopWords))
  `HN_ASSERT(shape_fits_a, (Shape != MacroNone) && !macro_two_port(Shape))

endmodule
