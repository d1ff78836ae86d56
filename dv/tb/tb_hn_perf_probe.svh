  // ---------------------------------------------------------------------------
  // STALL PROBE OF THE HOST READ PORT
  // ---------------------------------------------------------------------------
  // While probe_on is set, every cycle without an R beat to the data mover is put down
  // to the first cause that holds, and the PI engine's own waits are counted beside.
  // The probe reads the design by hierarchical names, so the PI counts exist in the
  // enterprise build only, and a netlist run (HN_NETLIST) counts nothing.
  bit probe_on;
  longint unsigned probe_count[string];

`ifndef HN_NETLIST
  always @(posedge clk_i) begin
    if (rst_ni && probe_on) begin
      probe_count["cycles"]++;
      if (u_dut.u_dma.r_valid_i && u_dut.u_dma.r_ready_o) probe_count["r beat"]++;
      else if (u_dut.u_dma.r_valid_i) probe_count["no beat, data mover staging full"]++;
      else if (u_dut.u_dma.u_rd.inflight_q != 0) probe_count["no beat, reads open at the host"]++;
      else if (u_dut.u_dma.burst_valid_q || u_dut.u_dma.cur_valid_q) probe_count["no beat, burst waits for a read ID"]++;
      else if (u_ftl.slot_wait.size() != 0) probe_count["no beat, FTL waits for buffer space"]++;
      else probe_count["no beat, no request"]++;
      if (!u_dut.u_dma.u_rd.id_avail) probe_count["every read ID open"]++;
      if (u_dut.u_dma.u_rd.burst_valid_i && !u_dut.u_dma.u_rd.pi_room) probe_count["burst held by the PI read window"]++;
      if (u_dut.u_dma.u_rd.offer_valid_q && !u_dut.u_dma.u_rd.fill_ready_i) probe_count["fill waits for its bank"]++;
      if (u_dut.u_trk.data_valid_i && !u_dut.u_trk.data_ready_o) probe_count["DATA request held by the tracker"]++;
`ifdef HN_ENTERPRISE
      if (u_dut.g_pi.u_pi.busy_q == '1) probe_count["every PI slot taken"]++;
      if (u_dut.g_pi.u_pi.u_tb_lane.seq_step_valid && !u_dut.g_pi.u_pi.u_tb_lane.seq_take) begin
        if (!u_dut.g_pi.u_pi.u_tb_lane.step_ready) probe_count["lane waits for its step queue"]++;
        else if (!u_dut.g_pi.u_pi.u_tb_lane.port_open) probe_count["lane waits for a bank grant"]++;
        else if (u_dut.g_pi.u_pi.u_tb_lane.write_want) probe_count["lane writes PI"]++;
        else if (!u_dut.g_pi.u_pi.u_tb_lane.landed) probe_count["lane waits for landing"]++;
        else probe_count["lane waits for a line credit"]++;
      end
      if (u_dut.g_pi.u_pi.tb_res_valid && !u_dut.g_pi.u_pi.tb_res_ready) probe_count["pass end waits"]++;
`endif
    end
  end
`endif

  function automatic void probe_report();
    foreach (probe_count[k])
      $display("PROBE %-40s %9d cycles, %5.1f%%", k, probe_count[k],
               100.0 * real'(probe_count[k]) / real'(probe_count["cycles"]));
  endfunction

