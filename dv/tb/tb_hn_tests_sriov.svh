  // ---------------------------------------------------------------------------
  // COMMON STEPS
  // ---------------------------------------------------------------------------
  // rst_ni pulse with firmware stopped, so the first APB reads see the reset values
  task automatic power_on_quiet();
    fw_run = 0;
    rst_ni <= 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    last_progress = cycle;
    repeat (4) @(posedge clk_i);
  endtask

  task automatic sriov_start();
    part.reset();
    tab_reset();
    view_reset();
  endtask

  task automatic need_sriov(output bit ok);
    ok = SriovEn;
    if (!ok) fail($sformatf("%s needs the enterprise build", test_name));
  endtask

  // The host driver's vectors of the PF, copied into the table model
  function automatic void pf_tab_sync();
    foreach (vec_addr[v]) begin
      int p;
      p = part.phys_vec(0, v);
      if (p < 0) continue;
      tab_lo[p] = vec_addr[v][31:0];
      tab_hi[p] = vec_addr[v][63:32];
      tab_data[p] = vec_data[v];
      tab_mask[p] = vec_masked.exists(v) ? vec_masked[v] : 0;
    end
  endfunction

  function automatic tb_part_t pe(int unsigned q0, int unsigned nq, int unsigned v0, int unsigned nv,
                                  int unsigned limit);
    tb_part_t e;
    e.q0 = q0;
    e.nq = nq;
    e.v0 = v0;
    e.nv = nv;
    e.limit = limit;
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // APB FIELDS
  // ---------------------------------------------------------------------------
  task automatic t_sriov_apb_fields();
    logic [31:0] v, arb[int], coal[int];
    int e;
    power_on_quiet();
    sriov_start();

    step("reset values before firmware runs");
    apb_expect_rd(ApbRstStatus, 32'h3, 0, "ApbRstStatus after rst_ni");
    apb_expect_rd(ApbId, {16'h484E, 3'h0, 5'(NumFunctions - 1), 7'h0, 1'(Enterprise)}, 0, "ApbId");
    if (!SriovEn) begin
      logic [11:0] gone[$];
      gone = '{ApbPartQueues, ApbPartVectors, ApbPartLimit, ApbPartCommit, ApbPartEntryBase, 12'h50C,
               ApbFnArbBase, 12'h804, ApbFnCoalesceBase, 12'h884};
      foreach (gone[i]) begin
        apb_expect_rd(gone[i], 0, 1, "SR-IOV register in the boot build");
        apb_expect_wr(gone[i], 32'h0000_0001, 1, "SR-IOV register in the boot build");
      end
    end else begin
      apb_expect_rd(ApbPartQueues, 0, 0, "staged queues after rst_ni");
      apb_expect_rd(ApbPartVectors, 0, 0, "staged vectors after rst_ni");
      apb_expect_rd(ApbPartLimit, 0, 0, "staged limit after rst_ni");
      part_check("after rst_ni");
      for (int f = 0; f < NumFunctions; f++) begin
        apb_expect_rd(part_entry_addr(f) + 12, 0, 0, $sformatf("status of function %0d after rst_ni", f));
        apb_expect_rd(12'(ApbFnArbBase + 4 * f), 32'h3, 0, $sformatf("ApbFnArb %0d after rst_ni", f));
        apb_expect_rd(12'(ApbFnCoalesceBase + 4 * f), 32'h0, 0, $sformatf("ApbFnCoalesce %0d after rst_ni", f));
      end

      // Per-function settings, the PF's the same registers as ApbArb and ApbCoalesce
      step("per-function arbitration and coalescing");
      for (int f = 0; f < NumFunctions; f++) begin
        arb[f] = $urandom & 32'hFFFF_FF07;
        coal[f] = $urandom & 32'h0000_FFFF;
        apb_expect_wr(12'(ApbFnArbBase + 4 * f), arb[f], 0, "ApbFnArb");
        apb_expect_wr(12'(ApbFnCoalesceBase + 4 * f), coal[f], 0, "ApbFnCoalesce");
      end
      for (int f = 0; f < NumFunctions; f++) begin
        apb_expect_rd(12'(ApbFnArbBase + 4 * f), arb[f], 0, $sformatf("ApbFnArb %0d", f));
        apb_expect_rd(12'(ApbFnCoalesceBase + 4 * f), coal[f], 0, $sformatf("ApbFnCoalesce %0d", f));
      end
      apb_expect_rd(ApbArb, arb[0], 0, "ApbArb against ApbFnArb 0");
      apb_expect_rd(ApbCoalesce, coal[0], 0, "ApbCoalesce against ApbFnCoalesce 0");
      arb[0] = 32'h0102_0305;
      coal[0] = 32'h0000_0A07;
      apb_expect_wr(ApbArb, arb[0], 0, "ApbArb");
      apb_expect_wr(ApbCoalesce, coal[0], 0, "ApbCoalesce");
      apb_expect_rd(ApbFnArbBase, arb[0], 0, "ApbFnArb 0 after an ApbArb write");
      apb_expect_rd(ApbFnCoalesceBase, coal[0], 0, "ApbFnCoalesce 0 after an ApbCoalesce write");
      apb_expect_rd(12'(ApbFnArbBase + 4), arb[1], 0, "ApbFnArb 1 after an ApbArb write");

      // Back to the reset values, so the PF's traffic below is not coalesced
      apb_expect_wr(ApbArb, 32'h3, 0, "ApbArb");
      apb_expect_wr(ApbCoalesce, 32'h0, 0, "ApbCoalesce");

      // Staged registers take the strobed bytes, and the action and read-only registers
      step("staged registers, commit and entry access");
      apb_expect_wr(ApbPartQueues, 32'h0155_0123, 0, "staged queues");
      apb_expect_rd(ApbPartQueues, 32'h0155_0123, 0, "staged queues");
      apb_expect_wr(ApbPartQueues, 32'h0000_00AB, 0, "staged queues, byte 0 alone", 4'b0001);
      apb_expect_rd(ApbPartQueues, 32'h0155_01AB, 0, "staged queues after a byte 0 write");
      apb_expect_wr(ApbPartVectors, 32'h0033_0044, 0, "staged vectors");
      apb_expect_rd(ApbPartVectors, 32'h0033_0044, 0, "staged vectors");
      apb_expect_wr(ApbPartLimit, 32'h0000_0ABC, 0, "staged limit");
      apb_expect_rd(ApbPartLimit, 32'h0000_0ABC, 0, "staged limit");
      apb_expect_rd(ApbPartCommit, 0, 0, "ApbPartCommit, an action register");
      apb_expect_wr(part_entry_addr(0), 32'h0001_0001, 0, "write to the PF's committed entry, read only");
      apb_expect_wr(part_entry_addr(1) + 8, 32'h0000_0001, 0, "write to entry 1's limit, read only");
      part_check("after writes to the read-only entries");

      // Addresses of the range that are not in the map
      step("holes in the SR-IOV range");
      begin
        logic [11:0] holes[$];
        holes = '{12'h4F0, 12'h4F4, 12'h4F8, 12'h4FC};
        if (ApbPartEntryBase + 16 * NumFunctions < 12'h700) holes.push_back(12'(ApbPartEntryBase + 16 * NumFunctions));
        holes.push_back(12'h700);
        holes.push_back(12'h7FC);
        if (NumFunctions < 32) begin
          holes.push_back(12'(ApbFnArbBase + 4 * NumFunctions));
          holes.push_back(12'(ApbFnCoalesceBase + 4 * NumFunctions));
        end
        foreach (holes[i]) begin
          apb_expect_rd(holes[i], 0, 1, "address outside the SR-IOV map");
          apb_expect_wr(holes[i], 32'hFFFF_FFFF, 1, "address outside the SR-IOV map");
        end
      end
    end

    // Firmware acknowledges the start, then events and mailbox commands of the PF carry function 0
    step("events and mailbox of the PF");
    fw_run = 1;
    while (fw_rst_acks == 0) @(posedge clk_i);
    repeat (20) @(posedge clk_i);
    u_fw.rd(ApbRstStatus, v, 0);
    if (v[0]) fail($sformatf("ApbRstStatus %h after the acknowledgement", v));
    ctrl_enable(0, 6, 4, 8);
    identify();
    pair(1, 16);
    e = evt_code.size();
    db_raw(sq_db(3), 16'h0002, 4'hF);
    expect_fn_event(e, EvtBadDoorbell, 0, db_arg(16'h0002, 3, 0, 0), 32'hBFFF_FFFF, "SQ 3 of the PF, not created");
    traffic(30, '{1});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // PARTITION COMMITS
  // ---------------------------------------------------------------------------
  task automatic t_sriov_partition();
    tb_part_t s;
    logic [31:0] status;
    int unsigned step_q, top_q, top_v;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    part_check("after rst_ni");
    top_q = NumQueues;
    top_v = NumVectors;

    step("PF shrunk while disabled");
    part_commit(0, pe(0, 9, 0, 9, 256), "PF to nine pairs and vectors", 0);
    part_check("after the PF shrink");

    // Minimum counts of a nonempty entry
    step("rule 3, minimum counts");
    part_commit(1, pe(9, 1, 9, 1, 1), "one queue pair", 3);
    part_commit(1, pe(9, 0, 9, 1, 1), "no queue pair but vectors", 3);
    part_commit(1, pe(9, 2, 9, 0, 1), "no vector", 3);
    part_commit(1, pe(9, 2, 9, 1, 0), "no in-flight limit", 3);
    part_commit(1, pe(9, 0, 9, 0, 1), "a limit alone", 3);
    part_commit(1, pe(9, 2, 9, 1, 1), "smallest nonempty entry", 0);
    part_check("after rule 3", 0, 2);

    // An empty entry is taken whatever its bases hold, and reads back as staged
    step("empty entries");
    part_commit(1, pe(100, 0, 200, 0, 0), "empty entry with nonzero bases", 0);
    part_commit(1, pe(0, 0, 0, 0, 0), "empty entry", 0);
    part_check("after empty commits", 0, 2);

    // Ends of the pools
    step("rule 4, pool ends");
    part_commit(2, pe(top_q - 2, 2, top_v - 1, 1, 1), "ending at the last pair and the last vector", 0);
    part_commit(3, pe(top_q - 1, 2, 20, 1, 1), "one pair past the last", 4);
    part_commit(3, pe(20, 2, top_v - 1, 2, 1), "one vector past the last", 4);
    part_commit(3, pe(1023, 2, 20, 1, 1), "first pair 1023", 4);
    part_commit(3, pe(20, 1023, 20, 1, 1), "1023 pairs", 4);
    part_commit(3, pe(20, 2, 1023, 1, 1), "first vector 1023", 4);
    part_commit(3, pe(20, 2, 20, 1023, 1), "1023 vectors", 4);
    part_check("after rule 4", 0, 4);

    // Overlaps with the PF (pairs and vectors 0 to 8) and with each other
    step("rule 5, overlaps");
    part_commit(3, pe(8, 2, 30, 1, 1), "pairs overlapping the PF's last pair", 5);
    part_commit(3, pe(30, 2, 8, 1, 1), "vector overlapping the PF's last vector", 5);
    part_commit(3, pe(0, 9, 40, 1, 1), "pairs equal to the PF's", 5);
    part_commit(3, pe(top_q - 3, 2, 30, 1, 1), "pairs overlapping entry 2's first pair", 5);
    part_commit(3, pe(30, 2, top_v - 1, 1, 1), "vector equal to entry 2's", 5);
    part_commit(3, pe(9, 2, 9, 1, 1), "adjacent to the PF", 0);
    part_commit(4, pe(10, 3, 20, 2, 1), "pair overlapping entry 3's last pair", 5);
    part_commit(4, pe(11, 3, 10, 2, 1), "adjacent to entry 3", 0);
    part_commit(4, pe(12, 3, 11, 2, 1), "moved over its own old entry", 0);
    part_commit(5, pe(0, 0, 0, 0, 0), "empty entry over the PF's ranges", 0);
    part_check("after rule 5", 0, 6);

    // Sum of the limits against the I/O tags
    step("rule 6, limit sums");
    s = pe(20, 2, 20, 1, 0);
    s.limit = IoTagsAll - (256 + 1 + 1 + 1);
    part_commit(1, s, "limits adding up to the I/O tags exactly", 0);
    part_commit(5, pe(30, 2, 30, 1, 1), "one limit over the I/O tags", 6);
    s.limit--;
    part_commit(1, s, "one less", 0);
    part_commit(5, pe(30, 2, 30, 1, 1), "limits adding up to the I/O tags again", 0);
    part_commit(5, pe(30, 2, 30, 1, 2), "replacing its own limit by one more", 6);
    part_commit(1, pe(0, 0, 0, 0, 0), "entry 1 emptied", 0);
    part_commit(5, pe(30, 2, 30, 1, 2), "the freed limit taken", 0);
    part_check("after rule 6");

    // Function numbers past NumFunctions exist only with fewer than 32 functions
    if (NumFunctions < 32) begin
      step("rule 1, function numbers");
      part_commit(NumFunctions, pe(40, 2, 40, 1, 1), "function NumFunctions", 1);
      part_commit(31, pe(40, 2, 40, 1, 1), "function 31", 1);
      part_check("after rule 1");
    end

    // A held commit: the initializer of a large vector range runs one vector a cycle
    step("commit held while the vector initializer runs");
    begin
      tb_part_t big, next;
      bit wr[$];
      logic [11:0] addr[$];
      logic [31:0] wdata[$], rdata[$];
      bit err[$];
      longint unsigned done[$];
      int unsigned n, f_big, f_next;
      f_big = 6;
      f_next = 7 % NumFunctions;
      n = top_v - 33;
      big = pe(top_q - 6, 2, 32, n, 1);
      next = pe(top_q - 4, 2, 31, 1, 1);
      if (part.refusal(f_big, big) != 0 || part.refusal(f_next, next) != 0) fail("tb: held commit setup refused");
      wr = '{1, 1, 1, 1, 0, 1, 1, 1, 1, 0};
      addr = '{ApbPartQueues, ApbPartVectors, ApbPartLimit, ApbPartCommit, 12'(part_entry_addr(f_big) + 12),
               ApbPartQueues, ApbPartVectors, ApbPartLimit, ApbPartCommit, 12'(part_entry_addr(f_big) + 12)};
      wdata = '{part_queues_word(big), part_vectors_word(big), big.limit, f_big, 0,
                part_queues_word(next), part_vectors_word(next), next.limit, f_next, 0};
      u_fw.apb_batch(wr, addr, wdata, rdata, err, done);
      if (err[3] || err[8]) fail($sformatf("held commits gave pslverr %0d and %0d", err[3], err[8]));
      if (n >= 16 && !rdata[4][2])
        fail($sformatf("status %h of function %0d right after a commit of %0d vectors, initializer bit clear",
                       rdata[4], f_big, n));
      if (done[8] + 4 < done[3] + n)
        fail($sformatf("commit after one of %0d vectors ended %0d cycles after it, before the initializer could end",
                       n, done[8] - done[3]));
      else if (n >= 16) cover_hit("part_commit_held");
      if (rdata[9][2]) fail($sformatf("status %h of function %0d after the held commit", rdata[9], f_big));
      part.entry[f_big] = big;
      part.entry[f_next] = next;
      for (int unsigned v = 0; v < n; v++) tab_init(32 + v);
      tab_init(31);
      part_check("after the held commit");
    end

    // Enabled functions refuse commits
    step("rule 2, enabled functions");
    ctrl_enable(0, 6, 4, 8);
    part.busy[0] = 1;
    part_status(0, status);
    if (status[1:0] != 2'b01) fail($sformatf("status %h of the enabled PF", status));
    part_commit(0, pe(0, 9, 0, 9, 256), "the PF's own entry while it runs", 2);
    part_commit(0, pe(0, 0, 0, 0, 0), "empty entry for the PF while it runs", 2);
    fn_wr32(3, RegAqa, 32'h0007_0007);
    fn_wr32(3, RegCc, 32'h0046_0001);
    part.busy[3] = 1;
    part_status(3, status);
    if (!status[0]) fail($sformatf("status %h of function 3 with CC.EN written 1", status));
    part_commit(3, pe(9, 2, 9, 1, 1), "function 3 with CC.EN 1", 2);
    part_check("after refusals of enabled functions");
    pair(1, 8);
    traffic(40, '{1});
    wait_idle();

    // rst_ni returns every entry to its reset value
    step("review row 19, a limit of 256 for every function");
    fw_run = 0;
    apply_reset();
    power_on();
    sriov_start();
    part_check("after a second rst_ni");
    step_q = 8;
    part_commit(0, pe(0, step_q, 0, step_q, 256), "PF with a limit of 256", 0);
    for (int f = 1; f < NumFunctions; f++) begin
      int rule;
      s = pe(step_q * f, 2, step_q * f, 1, 256);
      rule = part.refusal(f, s);
      part_commit(f, s, $sformatf("function %0d with a limit of 256", f), -1);
      if (rule == 6) cover_hit("part_refused_limit_sum_256");
    end
    part_check("after limits of 256");
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER VIEW OF EVERY FUNCTION
  // ---------------------------------------------------------------------------
  task automatic t_sriov_bar0_view();
    logic [63:0] d;
    logic [1:0] resp;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();

    step("reset values in every function");
    for (int f = 0; f < NumFunctions; f++) view_check(f, "after rst_ni");

    step("each function's own CC, AQA, ASQ and ACQ");
    for (int f = 0; f < NumFunctions; f++) view_write(f);
    for (int f = NumFunctions - 1; f >= 0; f--) view_check(f, "after writes in every function");
    for (int i = 0; i < 3 * NumFunctions; i++) begin
      int f;
      f = urange(0, NumFunctions - 1);
      view_write(f);
      view_check(urange(0, NumFunctions - 1), "after a random write");
    end

    // The CMB registers and window belong to the PF
    step("CMB registers and window");
    refm.cba = 64'h0000_8000_0000_0000;
    fn_wr64(0, RegCmbmsc, refm.cba | 64'h3);
    for (int f = 1; f < NumFunctions; f++) fn_wr64(f, RegCmbmsc, {$urandom, $urandom} | 64'h3);
    fn_expect64(0, RegCmbmsc, refm.cba | 64'h3, "CMBMSC of the PF after VF writes");
    fn_expect32(0, RegCmbloc, 32'h0001_0000, "CMBLOC of the PF");
    fn_expect32(0, RegCmbsz, 32'h0000_8003, "CMBSZ of the PF");
    for (int f = 1; f < NumFunctions; f++) view_check(f, "with the PF's CMB on");
    fn_wr64(0, CmbBase + 18'h100, 64'h0123_4567_89AB_CDEF);
    for (int f = 1; f < NumFunctions; f++) begin
      fn_wr64(f, CmbBase + 18'h100, {$urandom, $urandom});
      fn_expect64(f, CmbBase + 18'h100, 64'h0, "CMB window of a VF");
    end
    fn_expect64(0, CmbBase + 18'h100, 64'h0123_4567_89AB_CDEF, "CMB of the PF after VF writes");

    // Reserved offsets, doorbells and unmapped addresses
    step("reserved, doorbell and unmapped addresses");
    for (int f = 0; f < NumFunctions; f += (NumFunctions > 8 ? 5 : 1)) begin
      fn_expect32(f, 18'h40, 0, "reserved register offset");
      fn_expect32(f, 18'hFFC, 0, "last reserved register offset");
      fn_expect32(f, sq_db(1), 0, "SQ 1 tail doorbell");
      bar_read(18'h18000, 3, d, resp, f);
      if (resp != AxiDecErr || d != 0) fail($sformatf("function %0d read of 18000h: resp %0d data %h", f, resp, d));
      bar_write(18'h20010, 64'h1, 8'hFF, 3, resp, -1, 0, -1, 0, -1, f);
      if (resp != AxiDecErr) fail($sformatf("function %0d write of 20010h: resp %0d", f, resp));
    end

    // The PF runs while the VFs' registers keep their values
    step("PF enabled beside the VFs' registers");
    ctrl_enable(0, 6, 4, 8);
    view_cc[0] = cc_value(1);
    view_aqa[0] = 32'h0007_0007;
    view_asq[0] = sqs[0].base;
    view_acq[0] = cqs[0].base;
    view_check(0, "PF enabled", 32'h1);
    for (int f = 1; f < NumFunctions; f++) view_check(f, "beside the enabled PF");
    pair(1, 32);
    fork
      traffic(100, '{1});
      for (int i = 0; i < 2 * NumFunctions; i++) begin
        int f;
        f = urange(1, NumFunctions - 1);
        view_write(f);
        view_check(f, "written while the PF runs");
      end
    join
    wait_idle();
    view_check(0, "PF after the VF writes", 32'h1);
  endtask

  // ---------------------------------------------------------------------------
  // CMB WINDOW OF THE VFS
  // ---------------------------------------------------------------------------
  // Review row 20: a VF write at the PF's CMB offsets must not change what the PF fetches
  task automatic t_sriov_cmb_window();
    tb_cmd c, held[$];
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    ctrl_enable(0, 6, 4, 8);
    refm.cba = 64'h0000_8000_0000_0000;
    refm.cmb_on = 1;
    wr64(RegCmbmsc, refm.cba | 64'h3);
    cmb_zero(16'h0, 4096);
    create_cq(1, 64, 1, 1, 1, c);
    expect_status(c, StOk, "Create CQ 1 in host memory");
    cmb_create_sq(1, 32, 16'h0, 1, 1, c);
    expect_status(c, StOk, "Create SQ 1 in the CMB");

    for (int round = 0; round < 4; round++) begin
      step($sformatf("round %0d: PF entries in the CMB, VF writes at the same offsets", round));
      held.delete();
      for (int i = 0; i < 6; i++) begin
        if (chance(30)) begin
          c = flush_cmd();
          cmb_submit(sqs[1], c, 0);
        end else cmb_submit_io(sqs[1], chance(50), urange(0, 7), 0, c);
        held.push_back(c);
      end
      for (int f = 1; f < NumFunctions; f += (NumFunctions > 8 ? 3 : 1)) begin
        for (int unsigned off = 0; off < 32 * 64; off += 8 * urange(1, 8))
          fn_wr64(f, 18'(CmbBase + off), {$urandom, $urandom});
        fn_wr32(f, 18'(CmbBase + 18'h7FFC), $urandom);
        fn_expect64(f, CmbBase, 64'h0, "CMB window of a VF");
      end
      foreach (held[i]) begin
        logic [63:0] w;
        fn_rd64(0, cmb_bar(sqs[1].slot_addr(held[i].slot)), w);
        if (w != held[i].sqe[63:0])
          fail($sformatf("PF SQ 1 slot %0d in the CMB reads %h after VF writes, written %h", held[i].slot, w,
                         held[i].sqe[63:0]));
      end
      cover_hit("fn_cmb_window_vf_write");
      ring_sq(sqs[1]);
      foreach (held[i]) wait_cmd(held[i]);
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // DOORBELLS PAST A FUNCTION'S QUEUES
  // ---------------------------------------------------------------------------
  task automatic t_sriov_doorbell();
    tb_cmd c;
    int e;
    int unsigned nq, ys[$];
    logic [15:0] v;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    nq = 5;
    part_commit(0, pe(0, nq, 0, 9, 256), "PF with five queue pairs", 0);
    part_commit(1, pe(nq, 4, 9, 2, 16), "VF 1 after the PF", 0);
    ctrl_enable(0, 6, 4, 8);
    pair(1, 16);
    pair(2, 16);
    e = evt_code.size();

    // Queue numbers at and past NQ fail with cause 0 and keep the PF's own number
    step("PF doorbells at and past its queue count");
    ys = '{nq, nq + 1, nq + 3, NumIoQueues - 1, NumIoQueues};
    foreach (ys[i]) begin
      int unsigned y;
      y = ys[i];
      v = 16'(urange(0, 3));
      db_raw(sq_db(y), v, 4'hF);
      expect_fn_event(e, EvtBadDoorbell, 0, db_arg(v, y, 0, 0), 32'hBFFF_FFFF, $sformatf("SQ %0d tail of the PF", y));
      e++;
      db_raw(cq_db(y), v, 4'hF);
      expect_fn_event(e, EvtBadDoorbell, 0, db_arg(v, y, 0, 1), 32'hBFFF_FFFF, $sformatf("CQ %0d head of the PF", y));
      e++;
      cover_hit("xlate_db_queue");
    end
    db_raw(sq_db(nq - 1), 16'h0001, 4'hF);
    expect_fn_event(e, EvtBadDoorbell, 0, db_arg(16'h0001, nq - 1, 0, 0), 32'hBFFF_FFFF, "SQ of the last pair, not created");
    e++;
    ignored_db(sq_db(NumIoQueues + 1), 16'h0001, 4'hF, "SQ past the last queue of the block");
    expect_no_event(e, "doorbells of the PF");

    // A disabled VF's doorbells are ignored, and never reach the PF's queue of that number
    step("doorbells of disabled VFs");
    c = flush_cmd();
    submit(sqs[1], c, 0);
    for (int f = 1; f < NumFunctions; f += (NumFunctions > 8 ? 6 : 1)) begin
      fn_wr32(f, sq_db(1), {16'h0, 16'(sqs[1].tail)});
      fn_wr32(f, cq_db(1), {16'h0, 16'(cqs[1].head)});
      fn_wr32(f, sq_db(nq + 2), 32'h0000_0001);
      fn_wr32(f, sq_db(0), 32'h0000_0001);
    end
    expect_no_event(e, "doorbells of disabled VFs");
    if (c.fetched) fail("a VF's SQ 1 tail doorbell fetched the PF's SQ 1");
    ring_sq(sqs[1]);
    wait_cmd(c);
    traffic(60, '{1, 2});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // MSI-X TABLE AND PBA OF EVERY FUNCTION
  // ---------------------------------------------------------------------------
  task automatic t_sriov_msix_table();
    int fns[$];
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();

    step("tables after rst_ni");
    tab_check(0, 0, 4, "PF after rst_ni");
    tab_check(0, NumVectors - 2, 2, "PF's last vectors after rst_ni");
    tab_check(1, 0, 2, "VF 1 with an empty entry");
    pba_check_zero(0, "PBA of the PF after rst_ni");

    part_commit(0, pe(0, 9, 0, 9, 256), "PF", 0);
    part_commit(1, pe(9, 3, 9, 4, 16), "VF 1", 0);
    part_commit(2, pe(12, 3, 13, 4, 16), "VF 2", 0);
    part_commit(3, pe(15, 2, 17, 1, 16), "VF 3 with one vector", 0);
    fns = '{0, 1, 2, 3};
    foreach (fns[i]) part_wait_init(fns[i]);

    // The PF programs its vectors first, so a VF write that lands on them shows in its messages
    ctrl_enable(0, 6, 4, 16);
    pair(1, 32);
    pair(2, 32);
    pf_tab_sync();

    step("initializer of the first commits");
    for (int f = 1; f <= 3; f++) tab_check(f, 0, 6, $sformatf("VF %0d after its commit", f));

    step("each function writes its own vectors and past them");
    for (int f = 1; f <= 3; f++)
      for (int unsigned v = 0; v < part.entry[f].nv + 2; v++)
        for (int unsigned dw = 0; dw < 4; dw++) tab_write(f, v, dw, $urandom);
    tab_write(1, NumVectors - 1, 2, 32'hDEAD_0001);
    tab_write(2, 8, 0, 32'hDEAD_0002);
    foreach (fns[i]) tab_check(fns[i], 0, 12, $sformatf("function %0d after the writes", fns[i]));
    tab_check(1, NumVectors - 1, 1, "VF 1's write to the last vector of the table");
    foreach (fns[i]) pba_check_zero(fns[i], "PBA");
    cover_hit("xlate_msix_past");

    // PF messages must carry the PF's table entries
    step("PF interrupts beside the VF tables");
    traffic(80, '{1, 2});
    wait_idle();
    pf_tab_sync();
    tab_check(0, 0, 9, "PF after its traffic");

    // Review row 21: vectors that VF 2 programmed and unmasked move to VF 1
    step("review row 21, vectors moved from VF 2 to VF 1");
    for (int unsigned v = 0; v < 4; v++) begin
      tab_write(2, v, 0, 32'hFEE0_0000 | (v << 4));
      tab_write(2, v, 1, 32'h0000_0002);
      tab_write(2, v, 2, 32'h0000_7700 | v);
      tab_write(2, v, 3, 0);
    end
    tab_check(2, 0, 4, "VF 2 programmed");
    part_commit(2, pe(0, 0, 0, 0, 0), "VF 2 emptied", 0);
    part_commit(1, pe(9, 3, 13, 4, 16), "VF 1 takes VF 2's vectors", 0);
    part_wait_init(1);
    tab_check(1, 0, 6, "VF 1 on VF 2's old vectors");
    tab_check(2, 0, 4, "VF 2 with an empty entry");
    pba_check_zero(1, "PBA of VF 1 after the move");
    cover_hit("fn_vector_move");
    traffic(40, '{1, 2});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // COALESCING DISABLE CLEARED BY THE INITIALIZER
  // ---------------------------------------------------------------------------
  // ApbVecCd is kept across resets, so only the initializer of a commit can clear a vector's CD.
  // With THR 3 and the timer stopped, a vector with CD clear sends one message per four entries.
  task automatic t_sriov_vector_cd();
    longint unsigned b[$], from;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    part_commit(0, pe(0, 9, 0, 9, 256), "PF", 0);
    part_wait_init(0);
    fw_setting(ApbTimerPrescale, 0);
    fw_setting(ApbCoalesce, 32'h0000_FF03);
    fw_setting(ApbVecCd, 32'h0001_0005);
    ctrl_enable(0, 6, 4, 16);
    pair(5, 64);

    step("vector 5 with coalescing disabled");
    for (int i = 0; i < 2; i++) begin
      from = cycle;
      entry_burst(5, 1, 5, b);
      repeat (300) @(posedge clk_i);
      check_offers(5, from, '{b[0]}, '{b[0] + OfferLatency}, "one entry on vector 5 with CD set");
    end

    step("PF disabled and its entry committed again");
    ctrl_disable();
    part_commit(0, pe(0, 9, 0, 9, 256), "PF again", 0);
    part_wait_init(0);
    vec_addr.delete();
    vec_data.delete();
    vec_masked.delete();
    tab_check(0, 0, 10, "PF after the initializer");
    pba_check_zero(0, "PBA of the PF after the initializer");
    ctrl_enable(0, 6, 4, 16);
    pair(5, 64);

    step("vector 5 after the initializer");
    from = cycle;
    entry_burst(5, 3, 5, b);
    repeat (300) @(posedge clk_i);
    check_no_offers(5, from, "three entries on vector 5 with THR 3 after the initializer");
    entry_burst(5, 1, 5, b);
    repeat (300) @(posedge clk_i);
    check_offers(5, from, '{b[0]}, '{b[0] + OfferLatency}, "fourth entry on vector 5 after the initializer");
    cover_hit("fn_vector_cd_cleared");
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // PER-FUNCTION MSI-X ENABLE AND FUNCTION MASK
  // ---------------------------------------------------------------------------
  task automatic t_sriov_msix_enable();
    longint unsigned b[$], from, at;
    logic [63:0] pba;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    ctrl_enable(0, 6, 4, 16);
    pair(1, 64);
    pair(2, 64);

    // The VFs' bits never hold the PF's messages
    step("VFs disabled and masked, PF allowed");
    vf_msix_enable = '0;
    vf_msix_mask = '1;
    repeat (20) @(posedge clk_i);
    from = cycle;
    entry_burst(1, 1, 1, b);
    repeat (200) @(posedge clk_i);
    check_offers(1, from, '{b[0]}, '{b[0] + OfferLatency}, "PF beside disabled and masked VFs");
    cover_hit("fn_msix_vf_bits_ignored");

    // The PF's bits hold its messages while every VF allows its own
    for (int round = 0; round < 2; round++) begin
      string what;
      what = round ? "PF MSI-X disabled, VFs enabled" : "PF function masked, VFs unmasked";
      step(what);
      vf_msix_enable = '1;
      vf_msix_mask = '0;
      repeat (200) @(posedge clk_i);
      if (round) cfg_msix_enable = 1'b0;
      else cfg_msix_mask = 1'b1;
      repeat (20) @(posedge clk_i);
      from = cycle;
      entry_burst(1, 2, 1, b);
      entry_burst(2, 1, 2, b);
      repeat (200) @(posedge clk_i);
      rd64(MsixPbaBase, pba);
      if (!pba_bit(pba, 1) || !pba_bit(pba, 2)) fail($sformatf("PBA %h, %s with entries on vectors 1 and 2", pba, what));
      check_no_offers(1, from, what);
      check_no_offers(2, from, what);
      for (int f = 1; f < NumFunctions; f += (NumFunctions > 8 ? 5 : 1)) pba_check_zero(f, {what, ", PBA of a VF"});
      at = cycle;
      if (round) cfg_msix_enable = 1'b1;
      else cfg_msix_mask = 1'b0;
      repeat (2 * (SweepCycles + OfferLatency) + 200) @(posedge clk_i);
      check_offers(1, from, '{at}, '{at + 2 * (SweepCycles + OfferLatency)}, {what, ", then allowed"});
      check_offers(2, from, '{at}, '{at + 2 * (SweepCycles + OfferLatency)}, {what, ", then allowed"});
      rd64(MsixPbaBase, pba);
      if (pba_bit(pba, 1) || pba_bit(pba, 2)) fail($sformatf("PBA %h after the messages", pba));
      cover_hit(round ? "fn_msix_disabled" : "fn_msix_function_masked");
    end
    vf_msix_enable = '0;
    vf_msix_mask = NumFunctions'($urandom);
    traffic(60, '{1, 2});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // ENABLE ON AN EMPTY PARTITION ENTRY
  // ---------------------------------------------------------------------------
  task automatic t_sriov_empty_enable();
    logic [31:0] csts, status;
    int e;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    part_commit(0, pe(0, 0, 0, 0, 0), "PF emptied while disabled", 0);
    part_commit(1, pe(0, 8, 0, 8, 64), "VF 1 takes the PF's first pairs", 0);
    e = evt_code.size();
    step("PF enabled on an empty entry");
    ctrl_enable(0, 6, 4, 8, 0, 0);
    wait_csts(32'h3, 32'h2, csts, 20000);
    expect_fn_event(e, EvtBadEnable, 0, 32'h20, 32'h3F, "PF enable on an empty entry");
    expect_no_event(e + 1, "PF enable on an empty entry");
    part_status(0, status);
    if (!status[0]) fail($sformatf("status %h of the PF with CC.EN 1", status));
    fn_expect32(1, RegCsts, 0, "CSTS of VF 1 beside the PF's failed enable");
    cover_hit("xlate_empty_enable");
  endtask

  task automatic t_sriov_vf_empty_enable();
    logic [31:0] csts;
    int e;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    e = evt_code.size();

    step("VF 1 enabled on its empty entry");
    fn_wr32(1, RegAqa, 32'h0007_0007);
    fn_wr64(1, RegAsq, 64'h0000_0001_0000_0000);
    fn_wr64(1, RegAcq, 64'h0000_0001_0001_0000);
    fn_wr32(1, RegCc, 32'h0046_0001);
    fn_wait_csts(1, 32'h3, 32'h2, "enable on an empty entry");
    fn_expect32(1, RegCsts, 32'h2, "CSTS of VF 1 after an enable on an empty entry");
    expect_fn_event(e, EvtBadEnable, 1, 32'h20, 32'h3F, "VF 1 enable on an empty entry");

    step("VF 2 enabled on its empty entry with AQA 0");
    fn_wr32(2, RegCc, 32'h0046_0001);
    fn_wait_csts(2, 32'h3, 32'h2, "enable on an empty entry with AQA 0");
    fn_expect32(2, RegCsts, 32'h2, "CSTS of VF 2 after an enable on an empty entry with AQA 0");
    expect_fn_event(e + 1, EvtBadEnable, 2, 32'h38, 32'h3F, "VF 2 enable on an empty entry with AQA 0");
    expect_no_event(e + 2, "VF enables on empty entries");
    fn_expect32(0, RegCsts, 0, "CSTS of the PF beside the VFs' failed enables");

    step("PF runs beside the failed VFs");
    ctrl_enable(0, 6, 4, 8);
    pair(1, 16);
    traffic(40, '{1});
    wait_idle();
    fn_expect32(1, RegCsts, 32'h2, "CSTS of VF 1 after PF traffic");
  endtask

  // ---------------------------------------------------------------------------
  // ACCESSES IN THE FIRST CYCLE AFTER RESET
  // ---------------------------------------------------------------------------
  task automatic t_sriov_first_cycle();
    logic [31:0] aqa, v, entry0;
    logic [63:0] cap;
    logic [1:0] bresp, rresp;
    bit ok, perr;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    part_commit(0, pe(0, 9, 0, 9, 256), "PF", 0);
    part_commit(2, pe(9, 2, 9, 2, 16), "VF 2", 0);
    for (int f = 0; f < 4; f++) view_write(f);
    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);
    fork
      traffic(200, '{1});
    join_none
    repeat (urange(1000, 3000)) @(posedge clk_i);

    // rst_ni in mid-traffic, then a VF read, a VF write and an APB read offered at once
    step("rst_ni pulse, function accesses in the first cycle after release");
    fw_run = 0;
    disable fork;
    apply_reset(urange(3, 9));
    aqa = {4'h0, 12'(urange(1, 4095)), 4'h0, 12'(urange(1, 4095))};
    s_arid <= 4'h3;
    s_araddr <= RegCap;
    s_arlen <= 0;
    s_arsize <= 3'd3;
    s_arburst <= 2'b01;
    s_aruser <= hn_fn_t'(3 % NumFunctions);
    s_arvalid <= 1;
    s_awid <= 4'h5;
    s_awaddr <= RegAqa;
    s_awlen <= 0;
    s_awsize <= 3'd2;
    s_awburst <= 2'b01;
    s_awuser <= hn_fn_t'(2 % NumFunctions);
    s_awvalid <= 1;
    s_wdata <= {aqa, aqa};
    s_wstrb <= RegAqa[2] ? 8'hF0 : 8'h0F;
    s_wlast <= 1;
    s_wvalid <= 1;
    bresp = 2'b11;
    rresp = 2'b11;
    fork
      begin
        do @(posedge clk_i); while (!(s_arvalid && s_arready));
        s_arvalid <= 0;
        s_rready <= 1;
        do @(posedge clk_i); while (!(s_rvalid && s_rready));
        cap = s_rdata;
        rresp = s_rresp;
        s_rready <= 0;
      end
      begin
        bit aw_done, w_done;
        aw_done = 0;
        w_done = 0;
        while (!(aw_done && w_done)) begin
          @(posedge clk_i);
          if (s_awvalid && s_awready) begin
            aw_done = 1;
            s_awvalid <= 0;
          end
          if (s_wvalid && s_wready) begin
            w_done = 1;
            s_wvalid <= 0;
          end
        end
        s_bready <= 1;
        do @(posedge clk_i); while (!(s_bvalid && s_bready));
        bresp = s_bresp;
        s_bready <= 0;
      end
      u_fw.apb(0, ApbPartEntryBase, 0, entry0, perr, 0);
    join
    if (rresp != AxiOkay || cap != cap_expected())
      fail($sformatf("CAP read by function 3 in the first cycle after rst_ni: resp %0d data %h", rresp, cap));
    if (bresp != AxiOkay) fail($sformatf("AQA write of function 2 in the first cycle after rst_ni got resp %0d", bresp));
    if (perr || entry0 != part_queues_word(pe(0, NumQueues, 0, NumVectors, 0)))
      fail($sformatf("PF entry read in the first cycle after rst_ni: %h pslverr %0d", entry0, perr));
    sriov_start();
    view_aqa[2 % NumFunctions] = aqa;
    for (int f = 0; f < 4; f++) view_check(f, "after rst_ni and the first-cycle write");
    part_check("after rst_ni");
    cover_hit("fn_first_cycle_access");
    fw_run = 1;
    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);
    traffic(40, '{1});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM REGISTERS OF FUNCTIONS
  // ---------------------------------------------------------------------------
  // Every function stays disabled, so commits, BAR0 writes and table writes of any function
  // may come in any order and the model predicts each read.
  function automatic tb_part_t part_random();
    tb_part_t s;
    if (chance(15)) return pe(0, 0, 0, 0, 0);
    s.q0 = chance(70) ? urange(0, NumQueues - 2) : urange(0, 1023);
    s.nq = chance(85) ? urange(2, 24) : urange(0, 1023);
    s.v0 = chance(70) ? urange(0, NumVectors - 1) : urange(0, 1023);
    s.nv = chance(85) ? urange(1, 24) : urange(0, 1023);
    s.limit = chance(85) ? urange(1, IoTagsAll / 4) : urange(0, 4095);
    return s;
  endfunction

  task automatic t_sriov_rand_regs();
    logic [31:0] arb[int], coal[int];
    int unsigned ops;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    for (int f = 0; f < NumFunctions; f++) begin
      arb[f] = 32'h3;
      coal[f] = 0;
    end
    ops = 400;
    void'($value$plusargs("OPS=%d", ops));
    for (int unsigned i = 0; i < ops; i++) begin
      int f, kind;
      f = chance(30) ? 0 : urange(0, NumFunctions - 1);
      kind = urange(0, 99);
      if (kind < 25) begin
        tb_part_t s;
        s = part_random();
        part_commit(f, s, $sformatf("random commit %0d", i));
        part_wait_init(f);
      end else if (kind < 40) begin
        view_write(f);
      end else if (kind < 50) begin
        view_check(f, "random view");
      end else if (kind < 75) begin
        int unsigned v;
        v = chance(80) ? urange(0, part.entry[f].nv + 1) : urange(0, NumVectors - 1);
        if (v >= NumVectors) v = NumVectors - 1;
        tab_write(f, v, urange(0, 3), $urandom);
      end else if (kind < 85) begin
        int unsigned v;
        v = urange(0, part.entry[f].nv + 1);
        tab_check(f, v, 2, "random table read");
      end else if (kind < 92) begin
        if (chance(50)) begin
          arb[f] = $urandom & 32'hFFFF_FF07;
          apb_expect_wr(12'(ApbFnArbBase + 4 * f), arb[f], 0, "random ApbFnArb");
        end else begin
          coal[f] = $urandom & 32'h0000_FFFF;
          apb_expect_wr(12'(ApbFnCoalesceBase + 4 * f), coal[f], 0, "random ApbFnCoalesce");
        end
      end else if (kind < 96) begin
        apb_expect_rd(12'(ApbFnArbBase + 4 * f), arb[f], 0, "random ApbFnArb read");
        apb_expect_rd(12'(ApbFnCoalesceBase + 4 * f), coal[f], 0, "random ApbFnCoalesce read");
        apb_expect_rd(ApbArb, arb[0], 0, "ApbArb beside ApbFnArb 0");
      end else part_check("random readback", f, f);
    end
    step("final readback");
    part_check("end of the random run");
    for (int f = 0; f < NumFunctions; f++) begin
      view_check(f, "end of the random run");
      tab_check(f, 0, part.entry[f].nv + 1 < 12 ? part.entry[f].nv + 1 : 12, "end of the random run");
    end

    // The block still runs the PF, with whatever entry the run left it
    if (part.entry[0].nq >= 2 && part.entry[0].nv >= 2 && part.entry[0].limit >= 1 && part.entry[0].q0 == 0 &&
        part.entry[0].v0 == 0) begin
      step("PF traffic on the entry left by the run");
      ctrl_enable(0, 6, 4, 8);
      pair(1, 16);
      traffic(40, '{1});
      wait_idle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM VF ACTIVITY BESIDE PF TRAFFIC
  // ---------------------------------------------------------------------------
  // Commits, initializers, register, table, PBA and doorbell accesses of disabled VFs must leave
  // the PF's queues, vectors and messages alone.
  function automatic tb_part_t vf_random();
    tb_part_t s;
    if (chance(10)) return pe(0, 0, 0, 0, 0);
    s.q0 = urange(9, NumQueues - 2);
    s.nq = urange(2, 16);
    s.v0 = urange(9, NumVectors - 1);
    s.nv = urange(1, 16);
    s.limit = urange(1, 64);
    if (chance(10)) s.q0 = urange(0, 8);
    if (chance(10)) s.v0 = urange(0, 8);
    return s;
  endfunction

  task automatic t_sriov_rand_beside_pf();
    int unsigned ops;
    bit ok, traffic_done;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    part_commit(0, pe(0, 9, 0, 9, 512), "PF", 0);
    part_wait_init(0);
    ctrl_enable(0, 6, 4, 16);
    for (int q = 1; q <= 3; q++) pair(q, 64);
    pf_tab_sync();
    ops = 300;
    void'($value$plusargs("OPS=%d", ops));
    traffic_done = 0;
    fork
      begin
        traffic(400, '{1, 2, 3});
        traffic_done = 1;
      end
    join_none

    step("random VF activity beside PF traffic");
    for (int unsigned i = 0; i < ops; i++) begin
      int f, kind;
      f = urange(1, NumFunctions - 1);
      kind = urange(0, 99);
      if (kind < 20) begin
        part_commit(f, vf_random(), $sformatf("VF commit %0d", i));
        part_wait_init(f);
      end else if (kind < 45) begin
        int unsigned v;
        v = urange(0, part.entry[f].nv + 1);
        if (v >= NumVectors) v = NumVectors - 1;
        tab_write(f, v, urange(0, 3), $urandom);
      end else if (kind < 60) begin
        tab_check(f, urange(0, part.entry[f].nv), 2, "VF table beside PF traffic");
      end else if (kind < 70) begin
        view_write(f);
      end else if (kind < 80) begin
        view_check(f, "VF registers beside PF traffic");
      end else if (kind < 88) begin
        pba_check_zero(f, "PBA of a VF beside PF traffic");
      end else begin
        fn_wr32(f, chance(50) ? sq_db(urange(0, 4)) : cq_db(urange(0, 4)), $urandom & 32'hFFFF);
      end
    end
    while (!traffic_done) @(posedge clk_i);
    wait_idle();
    pf_tab_sync();
    tab_check(0, 0, 10, "PF table after the VF activity");
    for (int f = 1; f < NumFunctions; f++) tab_check(f, 0, part.entry[f].nv < 4 ? part.entry[f].nv + 1 : 4, "VF table");
    part_check("after the VF activity");
  endtask

  // ---------------------------------------------------------------------------
  // FUNCTION INPUTS OF THE BOOT BUILD
  // ---------------------------------------------------------------------------
  // The boot build has one controller: the BAR0 user fields and the FLR input change nothing
  task automatic t_sriov_boot_inputs();
    logic [31:0] v, csts;
    int unsigned flush_alls, rst_acks;
    bit traffic_done;
    if (SriovEn) begin
      fail("sriov_boot_inputs needs the boot build");
      return;
    end
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);

    step("BAR0 accesses with the user fields set");
    fn_expect64(1, RegCap, cap_expected(), "CAP with aruser 1");
    fn_wr32(1, RegAqa, 32'h0123_0456);
    fn_expect32(0, RegAqa, 32'h0123_0456, "AQA written with awuser 1");
    fn_wr32(0, RegAqa, 32'h0007_0007);
    fn_expect32(1, RegAqa, 32'h0007_0007, "AQA read with aruser 1");
    fn_wr32(1, vec_bar(10, 2), 32'hCAFE_0010);
    fn_expect32(0, vec_bar(10, 2), 32'hCAFE_0010, "MSI-X data of vector 10 written with awuser 1");
    fn_expect32(1, RegCsts, 32'h1, "CSTS read with aruser 1");

    step("FLR input raised under traffic");
    flush_alls = ftl_flush_all_acks;
    rst_acks = fw_rst_acks;
    traffic_done = 0;
    fork
      begin
        traffic(150, '{1});
        traffic_done = 1;
      end
    join_none
    repeat (300) @(posedge clk_i);
    cfg_flr <= '1;
    repeat (2000) @(posedge clk_i);
    cfg_flr <= '0;
    while (!traffic_done) @(posedge clk_i);
    wait_idle();
    rd32(RegCsts, csts);
    if (csts != 32'h1) fail($sformatf("CSTS %h after the FLR input was raised", csts));
    if (ftl_flush_all_acks != flush_alls || fw_rst_acks != rst_acks)
      fail($sformatf("the FLR input gave %0d flush-all and %0d reset events", ftl_flush_all_acks - flush_alls,
                     fw_rst_acks - rst_acks));
  endtask

  // ---------------------------------------------------------------------------
  // LATER LAYERS: A FUNCTION'S OWN CONTROLLER
  // ---------------------------------------------------------------------------
  // The host driver acts as one function, with its queues, data and vectors, on the given entry
  task automatic host_as(input int fn, input tb_part_t e);
    host_fn = fn;
    host_num_ioq = e.nq - 1;
    host_num_vec = e.nv;
    note($sformatf("host acts as function %0d, %s", fn, part_str(e)));
  endtask

  // Enable, Identify, Number of Queues, the queue and vector counts of the entry, then traffic
  task automatic fn_controller_run(input int nq, input int nv);
    tb_cmd c;
    logic [31:0] csts;
    int e;
    ctrl_enable(urange(0, 2), urange(6, 7), urange(4, 5), 16);
    rd32(RegCsts, csts);
    if (!csts[0]) begin
      fail($sformatf("function %0d not ready after its enable, CSTS %h", host_fn, csts));
      return;
    end
    identify();

    step("Number of Queues of the function");
    c = admin_cmd(AdmGetFeatures, {21'h0, 3'b001, FidNumQueues});
    run_admin(c);
    c = admin_cmd(AdmSetFeatures, FidNumQueues, {16'd1000, 16'd1000});
    run_admin(c);
    c = admin_cmd(AdmGetFeatures, FidNumQueues);
    run_admin(c);

    step("queue numbers and vectors at the ends of the entry");
    create_cq(nq, 8, 1, 1, 1, c);
    create_cq(nq - 1, 8, 1, nv, 1, c);
    cover_hit("xlate_create_iv");
    create_cq(nq - 1, 32, 1, nv - 1, 1, c);
    create_sq(nq, 8, nq - 1, 1, 0, 0, c);
    cover_hit("xlate_create_qid");
    create_sq(nq - 1, 32, nq - 1, 1, 0, 0, c);
    pair(1, 64);
    e = evt_code.size();
    db_raw(sq_db(nq), 16'h0001, 4'hF);
    expect_fn_event(e, EvtBadDoorbell, host_fn, db_arg(16'h0001, nq, 0, 0), 32'hBFFF_FFFF,
                    "SQ tail doorbell at the function's queue count");

    step("traffic of the function");
    traffic(200, '{1, nq - 1});
    wait_idle();
    for (int q = 1; q < nq; q += nq - 2) begin
      delete_sq(q, c);
      expect_status(c, StOk, $sformatf("Delete SQ %0d", q));
      delete_cq(q, c);
      expect_status(c, StOk, $sformatf("Delete CQ %0d", q));
    end
  endtask

  // A VF with an entry of its own runs as a controller while the PF is idle
  task automatic t_sriov_vf_io();
    tb_part_t vf;
    int f;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    f = urange(1, NumFunctions - 1);
    vf = pe(9, 9, 9, 9, 256);
    part_commit(0, pe(0, 9, 0, 9, 256), "PF", 0);
    part_commit(f, vf, "VF", 0);
    part_wait_init(f);
    host_as(f, vf);
    fn_controller_run(vf.nq, vf.nv);
  endtask

  // The PF on an entry that starts past pair and vector 0
  task automatic t_sriov_pf_offset();
    tb_part_t pf;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    pf = pe(16, 9, 20, 9, 256);
    part_commit(0, pf, "PF past pair and vector 0", 0);
    part_commit(1, pe(0, 16, 0, 20, 256), "VF 1 below the PF", 0);
    part_wait_init(0);
    host_as(0, pf);
    fn_controller_run(pf.nq, pf.nv);
  endtask

  // ---------------------------------------------------------------------------
  // LATER LAYERS: FUNCTION LEVEL RESET
  // ---------------------------------------------------------------------------
  // Raises the FLR bits together, waits for every done pulse, then lowers each bit after its pulse
  task automatic flr_run(input int fns[$], input string what, input int unsigned limit = 20000);
    longint unsigned start;
    bit done[int];
    int left;
    foreach (fns[i]) begin
      cfg_flr[fns[i]] <= 1'b1;
      done[fns[i]] = 0;
    end
    start = cycle;
    left = fns.size();
    while (left > 0 && cycle - start < limit) begin
      @(posedge clk_i);
      foreach (fns[i])
        if (cfg_flr_done[fns[i]] && !done[fns[i]]) begin
          done[fns[i]] = 1;
          left--;
          cfg_flr[fns[i]] <= 1'b0;
        end
    end
    foreach (fns[i])
      if (!done[fns[i]]) begin
        fail($sformatf("%s: no cfg_flr_done_o pulse of function %0d within %0d cycles", what, fns[i], limit));
        cfg_flr[fns[i]] <= 1'b0;
      end
    @(posedge clk_i);
  endtask

  // FLRs of idle VFs beside PF traffic: flush, reset event, done pulse and the registers after it
  task automatic t_sriov_flr_idle();
    int a, b, flush0, rst0;
    logic [31:0] status;
    bit ok, traffic_done;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    a = 1;
    b = 2;
    part_commit(0, pe(0, 9, 0, 9, 256), "PF", 0);
    part_commit(a, pe(9, 4, 9, 4, 64), "VF a", 0);
    part_commit(b, pe(13, 4, 13, 4, 64), "VF b", 0);
    part_wait_init(a);
    part_wait_init(b);
    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);
    traffic_done = 0;
    fork
      begin
        traffic(300, '{1});
        traffic_done = 1;
      end
    join_none

    // One FLR, held by firmware until it is checked in reset
    step("FLR of VF a held at its reset event");
    view_write(a);
    for (int unsigned v = 0; v < 4; v++) tab_write(a, v, 3, 0);
    flush0 = ftl_flush_fn_order.size();
    rst0 = fw_rst_seen.size();
    fw_ack_reset = 0;
    cfg_flr[a] <= 1'b1;
    repeat (2000) @(posedge clk_i);
    part_status(a, status);
    if (!status[1]) fail($sformatf("status %h of VF a during its FLR, in-reset bit clear", status));
    part.busy[a] = 1;
    part_commit(a, pe(9, 4, 9, 4, 64), "VF a during its FLR", 2);
    cover_hit("part_refused_in_reset");
    if (ftl_flush_fn_order.size() != flush0 + 1 || ftl_flush_fn_order[flush0] != a)
      fail($sformatf("%0d CtlFlushFn after the FLR of function %0d", ftl_flush_fn_order.size() - flush0, a));
    fw_ack_reset = 1;
    flr_run('{a}, "FLR of VF a");
    part.busy[a] = 0;
    if (fw_rst_seen.size() != rst0 + 1) fail($sformatf("%0d reset events for one FLR", fw_rst_seen.size() - rst0));
    else if (fw_rst_seen[rst0][2:0] != 3'b101 || fw_rst_seen[rst0][20:16] != a)
      fail($sformatf("ApbRstStatus %h for the FLR of function %0d", fw_rst_seen[rst0], a));
    view_cc[a] = 0;
    view_aqa[a] = 0;
    view_asq[a] = 0;
    view_acq[a] = 0;
    for (int unsigned v = 0; v < 4; v++) tab_init(part.entry[a].v0 + v);
    view_check(a, "after its FLR");
    tab_check(a, 0, 4, "after its FLR");
    part_check("after an FLR");

    // Two FLRs in one cycle go in rising function number, then in the order of their starts
    step("FLRs of VF a and VF b in one cycle");
    flush0 = ftl_flush_fn_order.size();
    rst0 = fw_rst_seen.size();
    flr_run('{b, a}, "FLRs in one cycle");
    if (ftl_flush_fn_order.size() != flush0 + 2 || ftl_flush_fn_order[flush0] != a || ftl_flush_fn_order[flush0+1] != b)
      fail("CtlFlushFn of two FLRs in one cycle not in rising function number");
    if (fw_rst_seen.size() != rst0 + 2 || fw_rst_seen[rst0][20:16] != a || fw_rst_seen[rst0+1][20:16] != b)
      fail("reset events of two FLRs in one cycle not in rising function number");
    cover_hit("fn_two_stops_same_cycle");
    step("FLR of VF b, then of VF a a cycle later");
    flush0 = ftl_flush_fn_order.size();
    cfg_flr[b] <= 1'b1;
    @(posedge clk_i);
    flr_run('{b, a}, "FLRs a cycle apart");
    if (ftl_flush_fn_order.size() != flush0 + 2 || ftl_flush_fn_order[flush0] != b || ftl_flush_fn_order[flush0+1] != a)
      fail("CtlFlushFn of two FLRs not in the order of their starts");
    while (!traffic_done) @(posedge clk_i);
    wait_idle();
  endtask

  // VF Enable cleared: the endpoint raises the FLR of every VF at once, under PF traffic
  task automatic t_sriov_vf_enable_clear();
    int vfs[$], flush0, rst0;
    bit ok, traffic_done;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    part_commit(0, pe(0, 9, 0, 9, 256), "PF", 0);
    for (int f = 1; f < NumFunctions; f++) begin
      part_commit(f, pe(9 + 2 * f, 2, 9 + f, 1, 8), $sformatf("VF %0d", f), 0);
      vfs.push_back(f);
    end
    part_wait_init(NumFunctions - 1);
    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);
    pair(2, 32);
    traffic_done = 0;
    fork
      begin
        traffic(300, '{1, 2});
        traffic_done = 1;
      end
    join_none
    repeat (500) @(posedge clk_i);

    step("FLR of every VF in one cycle");
    flush0 = ftl_flush_fn_order.size();
    rst0 = fw_rst_seen.size();
    flr_run(vfs, "VF Enable cleared", 40000);
    if (ftl_flush_fn_order.size() != flush0 + vfs.size())
      fail($sformatf("%0d CtlFlushFn for %0d FLRs", ftl_flush_fn_order.size() - flush0, vfs.size()));
    else
      foreach (vfs[i])
        if (ftl_flush_fn_order[flush0+i] != vfs[i])
          fail($sformatf("CtlFlushFn %0d names function %0d, expected %0d", i, ftl_flush_fn_order[flush0+i], vfs[i]));
    if (fw_rst_seen.size() != rst0 + vfs.size())
      fail($sformatf("%0d reset events for %0d FLRs", fw_rst_seen.size() - rst0, vfs.size()));
    cover_hit("fn_vf_enable_clear");
    while (!traffic_done) @(posedge clk_i);
    wait_idle();
    part_check("after the FLRs of every VF");
  endtask

  // ---------------------------------------------------------------------------
  // LATER LAYERS: IN-FLIGHT LIMIT
  // ---------------------------------------------------------------------------
  // The FTL holds every command, so the PF's I/O fetches stop at its limit while admin commands go on
  task automatic t_sriov_limit();
    tb_cmd c, held[$];
    int unsigned fetched, accepted0;
    tb_shape_t sh;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    part_commit(0, pe(0, 9, 0, 9, 4), "PF with an in-flight limit of 4", 0);
    ctrl_enable(0, 6, 4, 16);
    pair(1, 64);
    pair(2, 64);

    step("24 commands against a limit of 4");
    ftl_hold = 1;
    accepted0 = ftl_accepted;
    sh = shape_plain();
    for (int i = 0; i < 24; i++) begin
      submit_io(sqs[1 + i % 2], chance(50), urange(0, 7), sh, 0, c);
      held.push_back(c);
    end
    ring_sq(sqs[1]);
    ring_sq(sqs[2]);
    repeat (3000) @(posedge clk_i);
    fetched = 0;
    foreach (held[i]) if (held[i].fetched) fetched++;
    if (fetched != 4) fail($sformatf("%0d I/O commands fetched against an in-flight limit of 4", fetched));
    if (ftl_accepted - accepted0 > 4) fail($sformatf("the FTL took %0d commands against a limit of 4",
                                                     ftl_accepted - accepted0));
    cover_hit("fn_at_limit");

    step("admin command at the limit");
    identify();
    ftl_hold = 0;
    foreach (held[i]) wait_cmd(held[i]);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // INTERRUPT VECTOR OF A CREATE AGAINST THE FUNCTION'S VECTORS
  // ---------------------------------------------------------------------------
  // IV is checked against NV of the function, whatever IEN is, though the vector above it exists
  task automatic t_sriov_cq_vector();
    tb_part_t pf;
    tb_cmd c;
    bit ok;
    need_sriov(ok);
    if (!ok) return;
    power_on();
    sriov_start();
    pf = pe(0, 9, 0, 9, 256);
    part_commit(0, pf, "PF of 9 pairs and 9 vectors", 0);
    part_wait_init(0);
    host_as(0, pf);
    ctrl_enable(0, 6, 4, 16);

    // Each Create on its own QID, so one taken wrongly leaves the others as they were
    step("Create I/O CQ 3 with IV 9 and IEN 1");
    create_cq(3, 16, 1, 9, 1, c);
    expect_status(c, st(SctCmdSpecific, ScInvalidVector), "Create CQ 3 with IV 9 of 9 vectors, IEN 1");
    step("Create I/O CQ 4 with IV 9 and IEN 0");
    create_cq(4, 16, 1, 9, 0, c);
    expect_status(c, st(SctCmdSpecific, ScInvalidVector), "Create CQ 4 with IV 9 of 9 vectors, IEN 0");
    step("Create I/O CQ 5 with IV 8 and IEN 1");
    create_cq(5, 16, 1, 8, 1, c);
    expect_status(c, StOk, "Create CQ 5 with IV 8 of 9 vectors");

    // The CQ on the function's last vector takes traffic
    create_sq(5, 16, 5, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 5");
    host_writes(40, '{5});
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  task automatic run_test_sriov(string name, output bit found);
    found = 1;
    case (name)
      "sriov_apb_fields": t_sriov_apb_fields();
      "sriov_partition": t_sriov_partition();
      "sriov_bar0_view": t_sriov_bar0_view();
      "sriov_cmb_window": t_sriov_cmb_window();
      "sriov_doorbell": t_sriov_doorbell();
      "sriov_msix_table": t_sriov_msix_table();
      "sriov_msix_enable": t_sriov_msix_enable();
      "sriov_vector_cd": t_sriov_vector_cd();
      "sriov_empty_enable": t_sriov_empty_enable();
      "sriov_vf_empty_enable": t_sriov_vf_empty_enable();
      "sriov_first_cycle": t_sriov_first_cycle();
      "sriov_rand_regs": t_sriov_rand_regs();
      "sriov_boot_inputs": t_sriov_boot_inputs();
      "sriov_rand_beside_pf": t_sriov_rand_beside_pf();
      "sriov_vf_io": t_sriov_vf_io();
      "sriov_pf_offset": t_sriov_pf_offset();
      "sriov_flr_idle": t_sriov_flr_idle();
      "sriov_vf_enable_clear": t_sriov_vf_enable_clear();
      "sriov_limit": t_sriov_limit();
      "sriov_cq_vector": t_sriov_cq_vector();
      default: found = 0;
    endcase
  endtask
