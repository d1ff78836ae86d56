module tb_hn_msix
  import hn_pkg::*;
  import tb_hn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    output logic        ready_o,
    input  logic [63:0] addr_i,
    input  logic [31:0] data_i,
    input  hn_fn_t      fn_i,
    input  logic [NumFunctions-1:0] enable_i,
    input  logic [NumFunctions-1:0] fmask_i
);

`include "hn_assert.svh"

  bit offering;
  int unsigned stall_pct = 30;

  typedef struct {
    longint unsigned cycle;
    int vector;
  } msg_t;

  msg_t log_q[$];

  function automatic int find_vector(logic [63:0] a, logic [31:0] d);
    foreach (vec_addr[v]) if (vec_addr[v] == a && vec_data[v] == d) return v;
    return -1;
  endfunction

  // A message covers every entry of its vector whose write response returned before its first
  // offer. An entry taken in the cycle of the offer or later counts towards the next message.
  longint unsigned covered_at[int];  // last entry each vector's messages have covered

  function automatic void cover_entries(int v);
    int unsigned n;
    n = 0;
    while (msix_entry_at.exists(v) && msix_entry_at[v].size() != 0 && msix_entry_at[v][0] < cycle) begin
      covered_at[v] = msix_entry_at[v].pop_front();
      n++;
    end
    // A message with no host entry before it may be the one of a CQ entry in the CMB
    if (n == 0 && msix_cmb_at.exists(v) && msix_cmb_at[v].size() != 0 && msix_cmb_at[v][0] < cycle) begin
      void'(msix_cmb_at[v].pop_front());
      n = 1;
    end
    if (n == 0)
      fail($sformatf("msix: vector %0d offered with no CQ entry counted on it since %s", v,
                     msix_last_offer.exists(v) ? $sformatf("its message at cycle %0d (last entry at cycle %0d)",
                                                           msix_last_offer[v], covered_at[v]) : "the reset"));
    else if (n > 1) cover_hit("msix_covers_entries");
  endfunction

  initial ready_o = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offering = 0;
      ready_o <= 0;
    end else begin
      if (valid_i && !offering) begin
        int v;
        msg_t m;
        v = find_vector(addr_i, data_i);
        m.cycle = cycle;
        m.vector = v;
        log_q.push_back(m);
        if ($isunknown(fn_i)) fail("msix: msix_fn_o unknown");
        if (v < 0) fail($sformatf("msix: message %h/%h matches no vector", addr_i, data_i));
        else begin
          // The host driver programs the table of the function it acts as
          if (int'(fn_i) != host_fn)
            fail($sformatf("msix: vector %0d of function %0d offered with msix_fn_o %0d", v, host_fn, fn_i));
          if (!enable_i[host_fn] || fmask_i[host_fn])
            fail($sformatf("msix: vector %0d offered while function %0d is disabled or function masked", v, host_fn));
          if (vec_masked.exists(v) && vec_masked[v]) fail($sformatf("msix: vector %0d offered while masked", v));
          // The engine may count an entry a few cycles after its B, so messages are
          // checked against the running count of entries, not entry by entry.
          if (!msix_msgs.exists(v)) msix_msgs[v] = 0;
          msix_msgs[v]++;
          if (!msix_entries.exists(v) || msix_msgs[v] > msix_entries[v])
            fail($sformatf("msix: vector %0d message %0d with only %0d CQ entries written", v, msix_msgs[v],
                           msix_entries.exists(v) ? msix_entries[v] : 0));
          cover_entries(v);
          msix_last_offer[v] = cycle;
        end
        offering = 1;
      end
      if (valid_i && !ready_o) cover_hit("msix_held");
      if (valid_i && ready_o) begin
        offering = 0;
        msix_count++;
        last_progress = cycle;
      end
      ready_o <= !chance(stall_pct);
    end
  end

  `HN_ASSERT_STABLE(msix_stable, valid_i, ready_o, {addr_i, data_i, fn_i})
  `HN_ASSERT_KNOWN(msix_valid_known, valid_i)

endmodule
