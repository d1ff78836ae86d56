// Arbitration and coalescing settings of the virtual functions, one APB word each.
module hn_beif_fncfg
  import hn_pkg::*;
  import hn_beif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic write_i,  // APB write completing this cycle
    input logic [ApbAddrW-1:0] addr_i,
    input logic [ApbDataW-1:0] wkeep_i,  // bits the write leaves as they are
    input logic [ApbDataW-1:0] wnew_i,  // strobed bytes of the write
    output logic hit_o,  // a VF word, the PF's words are ApbArb and ApbCoalesce
    output logic [ApbDataW-1:0] rdata_o,
    input hn_fn_cfg_t pf_cfg_i,
    output hn_fn_cfg_t [NumFunctions-1:0] fn_cfg_o
);
  `include "hn_assert.svh"

  localparam logic [ApbAddrW-1:0] ArbFirst = ApbFnArbBase + ApbAddrW'(4);
  localparam logic [ApbAddrW-1:0] ArbEnd = ApbFnArbBase + ApbAddrW'(4 * NumFunctions);
  localparam logic [ApbAddrW-1:0] CoalFirst = ApbFnCoalesceBase + ApbAddrW'(4);
  localparam logic [ApbAddrW-1:0] CoalEnd = ApbFnCoalesceBase + ApbAddrW'(4 * NumFunctions);

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  logic arb_hit;
  logic coal_hit;
  hn_fn_t fn;
  hn_fn_cfg_t [NumFunctions-1:0] settings;
  hn_fn_cfg_t selected;
  logic [ApbDataW-1:0] arb_word;
  logic [ApbDataW-1:0] coal_word;
  logic [ApbDataW-1:0] arb_next;
  logic [ApbDataW-1:0] coal_next;

  assign arb_hit = (addr_i >= ArbFirst) && (addr_i < ArbEnd);
  assign coal_hit = (addr_i >= CoalFirst) && (addr_i < CoalEnd);
  assign hit_o = arb_hit || coal_hit;
  assign fn = FnW'(addr_i >> 2);

  assign selected = settings[fn];
  assign arb_word = {
    selected.arb_high, selected.arb_mid, selected.arb_low, 5'd0, selected.arb_burst
  };
  assign coal_word = {16'd0, selected.coal_time, selected.coal_thr};
  assign arb_next = (arb_word & wkeep_i) | wnew_i;
  assign coal_next = (coal_word & wkeep_i) | wnew_i;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  // Entry 0 is the PF's, held in ApbArb and ApbCoalesce
  assign settings[0] = pf_cfg_i;

  for (genvar f = 1; f < NumFunctions; f++) begin : g_vf
    hn_fn_cfg_t cfg_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q <= '{arb_burst: ArbBurstReset, default: '0};
      end else if (write_i && (fn == FnW'(f))) begin
        if (arb_hit) begin
          cfg_q.arb_burst <= arb_next[2:0];
          cfg_q.arb_low   <= arb_next[15:8];
          cfg_q.arb_mid   <= arb_next[23:16];
          cfg_q.arb_high  <= arb_next[31:24];
        end
        if (coal_hit) begin
          cfg_q.coal_thr  <= coal_next[7:0];
          cfg_q.coal_time <= coal_next[15:8];
        end
      end
    end

    assign settings[f] = cfg_q;
  end

  assign rdata_o  = arb_hit ? arb_word : coal_hit ? coal_word : '0;
  assign fn_cfg_o = settings;

  logic unused_addr;
  assign unused_addr = ^{arb_next[7:3], coal_next[31:16]};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(one_window_a, !(arb_hit && coal_hit))
  `HN_ASSERT_KNOWN(fn_cfg_known_a, fn_cfg_o)

endmodule
