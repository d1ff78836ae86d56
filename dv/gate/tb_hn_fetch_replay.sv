// Drives the fetch RTL and its synthesis netlist with one recorded input sequence and compares every output.
module tb_hn_fetch_replay;
  import hn_pkg::*;

  localparam int unsigned MaxCycles = 65536;
  localparam int unsigned MaxBits = 4096;

  // ---------------------------------------------------------------------------
  // CLOCK
  // ---------------------------------------------------------------------------
  // Inputs change at the falling edge and outputs are sampled one unit before
  // the rising edge, so a cycle's outputs see that cycle's inputs.
  logic clk_i = 1'b0;

  always #5 clk_i = ~clk_i;

  // ---------------------------------------------------------------------------
  // INPUTS
  // ---------------------------------------------------------------------------
  `define REPLAY_INPUT(name, width) \
  logic [(width)-1:0] name; \
  logic [(width)-1:0] name``_seq[MaxCycles];

  `REPLAY_INPUT(rst_ni, 1)
  `REPLAY_INPUT(ctrl_i, $bits(hn_ctrl_t))
  `REPLAY_INPUT(pick_valid_i, 1)
  `REPLAY_INPUT(pick_i, $bits(hn_pick_t))
  `REPLAY_INPUT(sq_op_ready_i, 1)
  `REPLAY_INPUT(sq_rsp_valid_i, 1)
  `REPLAY_INPUT(sq_rsp_i, $bits(hn_sq_rsp_t))
  `REPLAY_INPUT(cq_op_ready_i, 1)
  `REPLAY_INPUT(cq_rsp_valid_i, 1)
  `REPLAY_INPUT(cq_rsp_i, $bits(hn_cq_rsp_t))
  `REPLAY_INPUT(ar_ready_i, 1)
  `REPLAY_INPUT(r_valid_i, 1)
  `REPLAY_INPUT(r_i, $bits(hn_r_t))
  `REPLAY_INPUT(io_tag_valid_i, 1)
  `REPLAY_INPUT(io_tag_i, $bits(hn_tag_t))
  `REPLAY_INPUT(adm_tag_valid_i, 1)
  `REPLAY_INPUT(adm_tag_i, $bits(hn_tag_t))
  `REPLAY_INPUT(io_tags_free_i, TagW + 1)
  `REPLAY_INPUT(adm_tags_free_i, TagW + 1)
  `REPLAY_INPUT(trk_wr_ready_i, 1)
  `REPLAY_INPUT(cmd_ready_i, 1)
  `REPLAY_INPUT(adm_ready_i, 1)
  `REPLAY_INPUT(mbx_ready_i, 1)
  `REPLAY_INPUT(cpl_ready_i, 1)
  `REPLAY_INPUT(probe_qid_i, QidW)

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  `define REPLAY_OUTPUT(name, width) \
  logic [(width)-1:0] rtl_``name; \
  logic [(width)-1:0] gates_``name;

  `REPLAY_OUTPUT(pick_ready_o, 1)
  `REPLAY_OUTPUT(refund_valid_o, 1)
  `REPLAY_OUTPUT(refund_o, $bits(hn_refund_t))
  `REPLAY_OUTPUT(sq_op_valid_o, 1)
  `REPLAY_OUTPUT(sq_op_o, $bits(hn_sq_op_t))
  `REPLAY_OUTPUT(cq_op_valid_o, 1)
  `REPLAY_OUTPUT(cq_op_o, $bits(hn_cq_op_t))
  `REPLAY_OUTPUT(ar_valid_o, 1)
  `REPLAY_OUTPUT(ar_o, $bits(hn_ax_t))
  `REPLAY_OUTPUT(r_ready_o, 1)
  `REPLAY_OUTPUT(io_tag_ready_o, 1)
  `REPLAY_OUTPUT(adm_tag_ready_o, 1)
  `REPLAY_OUTPUT(trk_wr_valid_o, 1)
  `REPLAY_OUTPUT(trk_wr_o, $bits(hn_trk_wr_t))
  `REPLAY_OUTPUT(cmd_valid_o, 1)
  `REPLAY_OUTPUT(cmd_o, $bits(hn_be_cmd_t))
  `REPLAY_OUTPUT(adm_valid_o, 1)
  `REPLAY_OUTPUT(adm_o, $bits(hn_adm_cmd_t))
  `REPLAY_OUTPUT(mbx_valid_o, 1)
  `REPLAY_OUTPUT(mbx_o, $bits(hn_be_cmd_t))
  `REPLAY_OUTPUT(cpl_valid_o, 1)
  `REPLAY_OUTPUT(cpl_o, $bits(hn_complete_t))
  `REPLAY_OUTPUT(probe_busy_o, 1)
  `REPLAY_OUTPUT(fatal_o, 1)
  `REPLAY_OUTPUT(fatal_resp_o, 2)
  `REPLAY_OUTPUT(ar_quiet_o, 1)
  `REPLAY_OUTPUT(idle_o, 1)

  // ---------------------------------------------------------------------------
  // DESIGNS
  // ---------------------------------------------------------------------------
  // hn_fetch_gates is the unit's module of the synthesis netlist, renamed so
  // that both can be elaborated together.
  `define REPLAY_PORTS(prefix) \
      .clk_i          (clk_i), \
      .rst_ni         (rst_ni), \
      .ctrl_i         (ctrl_i), \
      .pick_valid_i   (pick_valid_i), \
      .pick_ready_o   (prefix``pick_ready_o), \
      .pick_i         (pick_i), \
      .refund_valid_o (prefix``refund_valid_o), \
      .refund_o       (prefix``refund_o), \
      .sq_op_valid_o  (prefix``sq_op_valid_o), \
      .sq_op_ready_i  (sq_op_ready_i), \
      .sq_op_o        (prefix``sq_op_o), \
      .sq_rsp_valid_i (sq_rsp_valid_i), \
      .sq_rsp_i       (sq_rsp_i), \
      .cq_op_valid_o  (prefix``cq_op_valid_o), \
      .cq_op_ready_i  (cq_op_ready_i), \
      .cq_op_o        (prefix``cq_op_o), \
      .cq_rsp_valid_i (cq_rsp_valid_i), \
      .cq_rsp_i       (cq_rsp_i), \
      .ar_valid_o     (prefix``ar_valid_o), \
      .ar_ready_i     (ar_ready_i), \
      .ar_o           (prefix``ar_o), \
      .r_valid_i      (r_valid_i), \
      .r_ready_o      (prefix``r_ready_o), \
      .r_i            (r_i), \
      .io_tag_valid_i (io_tag_valid_i), \
      .io_tag_ready_o (prefix``io_tag_ready_o), \
      .io_tag_i       (io_tag_i), \
      .adm_tag_valid_i(adm_tag_valid_i), \
      .adm_tag_ready_o(prefix``adm_tag_ready_o), \
      .adm_tag_i      (adm_tag_i), \
      .io_tags_free_i (io_tags_free_i), \
      .adm_tags_free_i(adm_tags_free_i), \
      .trk_wr_valid_o (prefix``trk_wr_valid_o), \
      .trk_wr_ready_i (trk_wr_ready_i), \
      .trk_wr_o       (prefix``trk_wr_o), \
      .cmd_valid_o    (prefix``cmd_valid_o), \
      .cmd_ready_i    (cmd_ready_i), \
      .cmd_o          (prefix``cmd_o), \
      .adm_valid_o    (prefix``adm_valid_o), \
      .adm_ready_i    (adm_ready_i), \
      .adm_o          (prefix``adm_o), \
      .mbx_valid_o    (prefix``mbx_valid_o), \
      .mbx_ready_i    (mbx_ready_i), \
      .mbx_o          (prefix``mbx_o), \
      .cpl_valid_o    (prefix``cpl_valid_o), \
      .cpl_ready_i    (cpl_ready_i), \
      .cpl_o          (prefix``cpl_o), \
      .probe_qid_i    (probe_qid_i), \
      .probe_busy_o   (prefix``probe_busy_o), \
      .fatal_o        (prefix``fatal_o), \
      .fatal_resp_o   (prefix``fatal_resp_o), \
      .ar_quiet_o     (prefix``ar_quiet_o), \
      .idle_o         (prefix``idle_o)

  hn_fetch u_rtl (`REPLAY_PORTS(rtl_));

  hn_fetch_gates u_gates (`REPLAY_PORTS(gates_));

  // ---------------------------------------------------------------------------
  // COMPARE
  // ---------------------------------------------------------------------------
  // A bit that the RTL leaves unknown may take any value in the netlist, as
  // synthesis is free to choose it, so it is counted but passes. A bit known in
  // the RTL must be known and equal in the netlist. The simulator takes one
  // branch of an if or case whose condition is unknown, so an RTL bit can be
  // known while it rests on an open value. A netlist bit that is unknown there
  // fails the replay, and has to be traced to its source, unless it is payload
  // whose valid is low in both designs.
  typedef struct {
    int unsigned count;
    int unsigned first_cycle;
    int          first_bit;
    logic        rtl;
    logic        gates;
  } finding_t;

  int unsigned cycle;
  finding_t differences[string];
  finding_t unknown_in_netlist[string];
  finding_t unknown_while_idle[string];
  finding_t open_in_rtl[string];

  function automatic void note(ref finding_t findings[string], input string name,
                               input int bit_index, input logic rtl, input logic gates);
    if (!findings.exists(name)) begin
      findings[name] = '{
          count: 0,
          first_cycle: cycle,
          first_bit: bit_index,
          rtl: rtl,
          gates: gates
      };
    end
    findings[name].count++;
  endfunction

  function automatic void compare(string name, logic [MaxBits-1:0] rtl, logic [MaxBits-1:0] gates,
                                  int unsigned width, bit idle);
    int differ_bit = -1;
    int unknown_bit = -1;
    int open_bit = -1;

    for (int bit_index = width - 1; bit_index >= 0; bit_index--) begin
      if ($isunknown(rtl[bit_index])) begin
        if (!$isunknown(gates[bit_index])) open_bit = bit_index;
      end else if ($isunknown(gates[bit_index])) begin
        unknown_bit = bit_index;
      end else if (rtl[bit_index] != gates[bit_index]) begin
        differ_bit = bit_index;
      end
    end
    if (differ_bit >= 0) begin
      note(differences, name, differ_bit, rtl[differ_bit], gates[differ_bit]);
    end
    if (unknown_bit >= 0 && idle) begin
      note(unknown_while_idle, name, unknown_bit, rtl[unknown_bit], gates[unknown_bit]);
    end else if (unknown_bit >= 0) begin
      note(unknown_in_netlist, name, unknown_bit, rtl[unknown_bit], gates[unknown_bit]);
    end
    if (open_bit >= 0) note(open_in_rtl, name, open_bit, rtl[open_bit], gates[open_bit]);
  endfunction

  function automatic void summarize(string what, finding_t findings[string]);
    foreach (findings[name]) begin
      $display("%s: %s in %0d cycles, first at cycle %0d bit %0d (RTL %b, netlist %b)", what, name,
               findings[name].count, findings[name].first_cycle, findings[name].first_bit,
               findings[name].rtl, findings[name].gates);
    end
  endfunction

  `define REPLAY_COMPARE(name) \
    compare(`"name`", MaxBits'(rtl_``name), MaxBits'(gates_``name), $bits(rtl_``name), 1'b0);

  `define REPLAY_COMPARE_PAYLOAD(name, valid) \
    compare(`"name`", MaxBits'(rtl_``name), MaxBits'(gates_``name), $bits(rtl_``name), \
            (rtl_``valid === 1'b0) && (gates_``valid === 1'b0));

  function automatic void compare_all();
    `REPLAY_COMPARE(pick_ready_o)
    `REPLAY_COMPARE(refund_valid_o)
    `REPLAY_COMPARE_PAYLOAD(refund_o, refund_valid_o)
    `REPLAY_COMPARE(sq_op_valid_o)
    `REPLAY_COMPARE_PAYLOAD(sq_op_o, sq_op_valid_o)
    `REPLAY_COMPARE(cq_op_valid_o)
    `REPLAY_COMPARE_PAYLOAD(cq_op_o, cq_op_valid_o)
    `REPLAY_COMPARE(ar_valid_o)
    `REPLAY_COMPARE_PAYLOAD(ar_o, ar_valid_o)
    `REPLAY_COMPARE(r_ready_o)
    `REPLAY_COMPARE(io_tag_ready_o)
    `REPLAY_COMPARE(adm_tag_ready_o)
    `REPLAY_COMPARE(trk_wr_valid_o)
    `REPLAY_COMPARE_PAYLOAD(trk_wr_o, trk_wr_valid_o)
    `REPLAY_COMPARE(cmd_valid_o)
    `REPLAY_COMPARE_PAYLOAD(cmd_o, cmd_valid_o)
    `REPLAY_COMPARE(adm_valid_o)
    `REPLAY_COMPARE_PAYLOAD(adm_o, adm_valid_o)
    `REPLAY_COMPARE(mbx_valid_o)
    `REPLAY_COMPARE_PAYLOAD(mbx_o, mbx_valid_o)
    `REPLAY_COMPARE(cpl_valid_o)
    `REPLAY_COMPARE_PAYLOAD(cpl_o, cpl_valid_o)
    `REPLAY_COMPARE(probe_busy_o)
    `REPLAY_COMPARE(fatal_o)
    `REPLAY_COMPARE(fatal_resp_o)
    `REPLAY_COMPARE(ar_quiet_o)
    `REPLAY_COMPARE(idle_o)
  endfunction

  // ---------------------------------------------------------------------------
  // REPLAY
  // ---------------------------------------------------------------------------
  `define REPLAY_LOAD(name) \
    $readmemh({stimulus, "/", `"name`", ".hex"}, name``_seq, 0, cycles - 1);

  `define REPLAY_APPLY(name) \
    name = name``_seq[cycle];

  string stimulus;
  int unsigned cycles;

  initial begin
    if (!$value$plusargs("STIMULUS=%s", stimulus) || !$value$plusargs("CYCLES=%d", cycles)) begin
      $fatal(1, "give +STIMULUS=DIR and +CYCLES=N");
    end
    if (cycles == 0 || cycles > MaxCycles) $fatal(1, "CYCLES must be 1 to %0d", MaxCycles);

    `REPLAY_LOAD(rst_ni)
    `REPLAY_LOAD(ctrl_i)
    `REPLAY_LOAD(pick_valid_i)
    `REPLAY_LOAD(pick_i)
    `REPLAY_LOAD(sq_op_ready_i)
    `REPLAY_LOAD(sq_rsp_valid_i)
    `REPLAY_LOAD(sq_rsp_i)
    `REPLAY_LOAD(cq_op_ready_i)
    `REPLAY_LOAD(cq_rsp_valid_i)
    `REPLAY_LOAD(cq_rsp_i)
    `REPLAY_LOAD(ar_ready_i)
    `REPLAY_LOAD(r_valid_i)
    `REPLAY_LOAD(r_i)
    `REPLAY_LOAD(io_tag_valid_i)
    `REPLAY_LOAD(io_tag_i)
    `REPLAY_LOAD(adm_tag_valid_i)
    `REPLAY_LOAD(adm_tag_i)
    `REPLAY_LOAD(io_tags_free_i)
    `REPLAY_LOAD(adm_tags_free_i)
    `REPLAY_LOAD(trk_wr_ready_i)
    `REPLAY_LOAD(cmd_ready_i)
    `REPLAY_LOAD(adm_ready_i)
    `REPLAY_LOAD(mbx_ready_i)
    `REPLAY_LOAD(cpl_ready_i)
    `REPLAY_LOAD(probe_qid_i)

    for (cycle = 0; cycle < cycles; cycle++) begin
      `REPLAY_APPLY(rst_ni)
      `REPLAY_APPLY(ctrl_i)
      `REPLAY_APPLY(pick_valid_i)
      `REPLAY_APPLY(pick_i)
      `REPLAY_APPLY(sq_op_ready_i)
      `REPLAY_APPLY(sq_rsp_valid_i)
      `REPLAY_APPLY(sq_rsp_i)
      `REPLAY_APPLY(cq_op_ready_i)
      `REPLAY_APPLY(cq_rsp_valid_i)
      `REPLAY_APPLY(cq_rsp_i)
      `REPLAY_APPLY(ar_ready_i)
      `REPLAY_APPLY(r_valid_i)
      `REPLAY_APPLY(r_i)
      `REPLAY_APPLY(io_tag_valid_i)
      `REPLAY_APPLY(io_tag_i)
      `REPLAY_APPLY(adm_tag_valid_i)
      `REPLAY_APPLY(adm_tag_i)
      `REPLAY_APPLY(io_tags_free_i)
      `REPLAY_APPLY(adm_tags_free_i)
      `REPLAY_APPLY(trk_wr_ready_i)
      `REPLAY_APPLY(cmd_ready_i)
      `REPLAY_APPLY(adm_ready_i)
      `REPLAY_APPLY(mbx_ready_i)
      `REPLAY_APPLY(cpl_ready_i)
      `REPLAY_APPLY(probe_qid_i)

      #4;
      compare_all();
      @(negedge clk_i);
    end

    summarize("differs", differences);
    summarize("unknown in the netlist", unknown_in_netlist);
    summarize("unknown in the netlist while its valid is low", unknown_while_idle);
    summarize("open in the RTL", open_in_rtl);
    $display(
        "%0d cycles replayed: %0d outputs differ, %0d are unknown in the netlist alone (%0d more while their valid is low), %0d are open in the RTL",
        cycles, differences.num(), unknown_in_netlist.num(), unknown_while_idle.num(),
        open_in_rtl.num());
    if (differences.num() == 0 && unknown_in_netlist.num() == 0) begin
      $display("PASS the netlist gives every output bit that the RTL gives");
    end else begin
      $display("FAIL the netlist and the RTL disagree");
    end
    $finish;
  end

endmodule
