// One platform memory macro of the given shape, behind a read port and a write port.
module hn_ram_macro
  import hn_ram_pkg::*;
#(
    parameter hn_macro_e Shape = Regfile64x64,
    localparam int unsigned Words = macro_words(Shape),
    localparam int unsigned Width = macro_width(Shape),
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,  // register files only
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);
  `include "hn_assert.svh"

  if (macro_two_port(Shape)) begin : g_two_port
    // Both clocks of a register file run from clk_i.
    case (Shape)
      Regfile32x46: begin : g_regfile32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (raddr_i),
            .rdata_out(rdata_o),
            .wen_in   (we_i),
            .waddr_in (waddr_i),
            .wdata_in (wdata_i),
            .wmask_in (wmask_i)
        );
      end
      Regfile64x64: begin : g_regfile64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (raddr_i),
            .rdata_out(rdata_o),
            .wen_in   (we_i),
            .waddr_in (waddr_i),
            .wdata_in (wdata_i),
            .wmask_in (wmask_i)
        );
      end
      default: begin : g_none
        $error("hn_ram_macro: no register file of this shape");
      end
    endcase
  end else begin : g_one_port
    logic             ce;
    logic [AddrW-1:0] addr;
    logic             unused_mask;

    assign ce = we_i || re_i;
    assign addr = we_i ? waddr_i : raddr_i;
    assign unused_mask = ^wmask_i;

    case (Shape)
      Ram64x21: begin : g_ram64x21
        fakeram7_64x21 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(addr),
            .wd_in (wdata_i),
            .rd_out(rdata_o)
        );
      end
      Ram64x25: begin : g_ram64x25
        fakeram7_64x25 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(addr),
            .wd_in (wdata_i),
            .rd_out(rdata_o)
        );
      end
      Ram64x28: begin : g_ram64x28
        fakeram7_64x28 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(addr),
            .wd_in (wdata_i),
            .rd_out(rdata_o)
        );
      end
      Ram64x256: begin : g_ram64x256
        fakeram7_64x256 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(addr),
            .wd_in (wdata_i),
            .rd_out(rdata_o)
        );
      end
      Ram128x64: begin : g_ram128x64
        fakeram7_128x64 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(addr),
            .wd_in (wdata_i),
            .rd_out(rdata_o)
        );
      end
      Ram256x32: begin : g_ram256x32
        fakeram7_256x32 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(addr),
            .wd_in (wdata_i),
            .rd_out(rdata_o)
        );
      end
      Ram256x34: begin : g_ram256x34
        fakeram7_256x34 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(addr),
            .wd_in (wdata_i),
            .rd_out(rdata_o)
        );
      end
      Ram256x256: begin : g_ram256x256
        fakeram7_256x256 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(addr),
            .wd_in (wdata_i),
            .rd_out(rdata_o)
        );
      end
      Ram2048x39: begin : g_ram2048x39
        fakeram7_2048x39 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(addr),
            .wd_in (wdata_i),
            .rd_out(rdata_o)
        );
      end
      default: begin : g_none
        $error("hn_ram_macro: no one-port macro of this shape");
      end
    endcase
  end

  // ASSERTIONS
  `HN_ASSERT_KNOWN(we_known_a, we_i)
  `HN_ASSERT_KNOWN(re_known_a, re_i)
  `HN_ASSERT(waddr_known_a, we_i |-> !$isunknown(waddr_i))
  `HN_ASSERT(raddr_known_a, re_i |-> !$isunknown(raddr_i))

  // A one-port macro reads or writes, and it writes whole words.
  if (!macro_two_port(Shape)) begin : g_one_port_checks
    `HN_ASSERT(one_port_a, !(we_i && re_i))
    `HN_ASSERT(whole_word_a, we_i |-> (&wmask_i))
  end

endmodule
