// Namespace format table, one APB word per NSID from 1 to 32.
module hn_beif_nsfmt
  import hn_pkg::*;
  import hn_beif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                          write_i,  // APB write completing this cycle
    input  logic       [    ApbAddrW-1:0] addr_i,
    input  logic       [    ApbDataW-1:0] wkeep_i,  // bits the write leaves as they are
    input  logic       [    ApbDataW-1:0] wnew_i,   // strobed bytes of the write
    output logic                          hit_o,
    output logic                          bad_o,    // the write would break the format rules
    output logic       [    ApbDataW-1:0] rdata_o,
    output hn_ns_fmt_t [NumNsFormats-1:0] ns_fmt_o
);
  `include "hn_assert.svh"

  localparam int unsigned IdxW = $clog2(NumNsFormats);
  localparam logic [ApbAddrW-1:0] TableEnd = ApbNsFmtBase + ApbAddrW'(4 * NumNsFormats);

  hn_ns_fmt_t [NumNsFormats-1:0] table_q;
  logic [IdxW-1:0] idx;
  logic [ApbDataW-1:0] word;
  logic [ApbDataW-1:0] merged;
  hn_ns_fmt_t next;
  logic take;

  // ---------------------------------------------------------------------------
  // DECODE AND RULES
  // ---------------------------------------------------------------------------
  assign hit_o = (addr_i >= ApbNsFmtBase) && (addr_i < TableEnd);
  assign idx = IdxW'((addr_i - ApbNsFmtBase) >> 2);
  assign word = ns_fmt_word(table_q[idx]);

  // The rules apply to the word the strobed bytes make of the entry
  assign merged = (word & wkeep_i) | wnew_i;
  assign next = ns_fmt_fields(merged);
  assign bad_o = (32'(next.md_units) > MdUnitMax) ||
      ((next.pi_type != '0) && (next.md_units == '0));
  assign take = write_i && hit_o && !bad_o;

  // ---------------------------------------------------------------------------
  // TABLE
  // ---------------------------------------------------------------------------
  // A controller reset keeps the table, only rst_ni clears it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
    end else if (take) begin
      table_q[idx] <= next;
    end
  end

  assign rdata_o  = word;
  assign ns_fmt_o = table_q;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  for (genvar entry = 0; entry < NumNsFormats; entry++) begin : g_check
    `HN_ASSERT(md_units_in_range_a, 32'(table_q[entry].md_units) <= MdUnitMax)
    `HN_ASSERT(pi_has_metadata_a,
               (table_q[entry].pi_type != '0) |-> (table_q[entry].md_units != '0))
    `HN_ASSERT(entry_kept_a, !(take && (idx == IdxW'(entry))) |=> $stable(table_q[entry]))
  end
  `HN_ASSERT_KNOWN(ns_fmt_known_a, ns_fmt_o)
  `HN_COVER(refused_write_c, write_i && hit_o && bad_o)
  `HN_COVER(partial_write_c, take && (wkeep_i != '0))

endmodule
