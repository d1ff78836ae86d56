// One-port RAM wrapper with dword write enables and a registered read.
module hn_ram_1p #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    parameter int unsigned Lanes = 1,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1,
    localparam int unsigned LaneW = Width / Lanes,
    localparam int unsigned ReadWords = 1 << AddrW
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
  `include "hn_ram_view.svh"

  // MACRO CHOICE
  // With HN_RAM_MACROS an array over 4,096 bits is built from the platform's one-port
  // macros, one column per write lane, where they take less area than flops. Without
  // it every array is flops.
`ifdef HN_RAM_MACROS
  localparam hn_ram_pkg::hn_ram_plan_t Plan = hn_ram_pkg::ram_plan(Words, Width, Lanes, 1'b0);
  localparam bit UseMacros = (Plan.shape != hn_ram_pkg::MacroNone);
  localparam bit Registers = !UseMacros && (Words * Width > hn_ram_pkg::FlopMaxBits);
`else
  localparam bit UseMacros = 1'b0;
  localparam bit Registers = 1'b0;
`endif
`ifdef SYNTHESIS
  localparam bit Reference = 1'b0;
`else
  localparam bit Reference = 1'b1;
`endif

  // FLOP ARRAY
  // Beside the macros the flop array runs in simulation only, as the reference that
  // the macro array is checked against.
  logic [Width-1:0] rdata_q;

  if (!UseMacros || Reference) begin : g_flops
    if (Registers) begin : g_registers
      logic [Words-1:0][Width-1:0] mem_q;  // registers, so synthesis takes any size

      always_ff @(posedge clk_i) begin
        if (req_i && we_i) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            if (wmask_i[lane]) mem_q[addr_i][lane*LaneW+:LaneW] <= wdata_i[lane*LaneW+:LaneW];
          end
        end
      end

      // Addresses past the last word read the word half the range lower, so
      // every address reads a real word and no compare sits in front of the mux.
      if (ReadWords != Words) begin : g_read_view
        logic [ReadWords-1:0][Width-1:0] read_view;

        always_comb begin
          for (int word = 0; word < ReadWords; word++) begin
            read_view[word] = mem_q[AddrW'(read_view_source(word, Words, ReadWords))];
          end
        end

        always_ff @(posedge clk_i) begin
          if (req_i && !we_i) rdata_q <= read_view[addr_i];
        end
      end else begin : g_read
        always_ff @(posedge clk_i) begin
          if (req_i && !we_i) rdata_q <= mem_q[addr_i];
        end
      end
    end else begin : g_memory
      logic [Width-1:0] mem_q[Words];

      always_ff @(posedge clk_i) begin
        if (req_i && we_i) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            if (wmask_i[lane]) mem_q[addr_i][lane*LaneW+:LaneW] <= wdata_i[lane*LaneW+:LaneW];
          end
        end
      end

      // Addresses past the last word read the word half the range lower, so
      // every address reads a real word and no compare sits in front of the mux.
      if (ReadWords != Words) begin : g_read_view
        logic [Width-1:0] read_view[ReadWords];

        always_comb begin
          for (int word = 0; word < ReadWords; word++) begin
            read_view[word] = mem_q[AddrW'(read_view_source(word, Words, ReadWords))];
          end
        end

        always_ff @(posedge clk_i) begin
          if (req_i && !we_i) rdata_q <= read_view[addr_i];
        end
      end else begin : g_read
        always_ff @(posedge clk_i) begin
          if (req_i && !we_i) rdata_q <= mem_q[addr_i];
        end
      end
    end
  end else begin : g_no_flops
    assign rdata_q = '0;
  end

  if (UseMacros) begin : g_macros
`ifdef HN_RAM_MACROS
    hn_ram_array_1p #(
        .Words(Words),
        .Width(Width),
        .Lanes(Lanes)
    ) u_array (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .wmask_i(wmask_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_flop_out
    assign rdata_o = rdata_q;
  end

  // ASSERTIONS
  `HN_ASSERT(addr_in_range_a, req_i |-> (32'(addr_i) < Words))
  `HN_ASSERT_KNOWN(req_known_a, req_i)

  // The macro array must give what the flop array gives, in every lane written since
  // rst_ni, from the cycle after a read to the next read. So no read relies on a case
  // that the macros leave undefined.
`ifndef SYNTHESIS
  if (UseMacros) begin : g_check
    logic [Words-1:0][Lanes-1:0] written_q;
    logic [Lanes-1:0] check_q;
    logic [Width-1:0] check_bits;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= '0;
        check_q <= '0;
      end else begin
        if (req_i && !we_i) check_q <= written_q[addr_i];
        if (req_i && we_i) written_q[addr_i] <= written_q[addr_i] | wmask_i;
      end
    end

    always_comb begin
      for (int lane = 0; lane < Lanes; lane++) begin
        check_bits[lane*LaneW+:LaneW] = {LaneW{check_q[lane]}};
      end
    end

    `HN_ASSERT(macros_match_flops_a, (check_q != '0) |-> (((rdata_o ^ rdata_q) & check_bits) == '0))
  end
`endif

endmodule
