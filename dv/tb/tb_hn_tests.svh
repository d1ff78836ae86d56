  // ---------------------------------------------------------------------------
  // COMMON STEPS
  // ---------------------------------------------------------------------------
  task automatic power_on();
    rst_ni <= 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    fw_run = 1;
    last_progress = cycle;
    repeat (4) @(posedge clk_i);
  endtask

  task automatic expect_status(tb_cmd c, tb_status_t want, string what);
    if (c.ok_status.size() != 1 || c.ok_status[0] != want)
      fail($sformatf("reference model gives %s for %s, the test expects %s", st_str(c.ok_status[0]), what,
                     st_str(want)));
    if (!c.done) fail($sformatf("%s did not complete", what));
  endtask

  task automatic pair(int qid, int unsigned size, int cqid = -1, int unsigned cq_size = 0);
    tb_cmd c;
    if (cqid < 0) begin
      cqid = qid;
      create_cq(qid, (cq_size == 0) ? size : cq_size, 1, -1, 1, c);
      expect_status(c, StOk, $sformatf("Create CQ %0d", qid));
    end
    create_sq(qid, size, cqid, 1, 0, 0, c);
    expect_status(c, StOk, $sformatf("Create SQ %0d", qid));
  endtask

  task automatic identify(int unsigned cns = 1);
    tb_cmd c;
    longint unsigned a, b;
    a = mem.alloc(4096, page_bytes());
    c = admin_cmd(AdmIdentify, cns, 0, 0, a + 0, 0);
    if (page_bytes() == 4096) begin
      c.seg_addr.push_back(a);
      c.seg_len.push_back(4096);
      mem.grant(a, 4096, RgnData, 0, 0, 1);
    end else begin
      // Straddle a page end so both PRPs are used
      mem.free(a, 4096);
      a = mem.alloc(2 * page_bytes(), page_bytes());
      b = a + page_bytes();
      c.sqe[32*6+:64] = b - 2048;
      c.sqe[32*8+:64] = b;
      c.seg_addr.push_back(b - 2048);
      c.seg_len.push_back(2048);
      c.seg_addr.push_back(b);
      c.seg_len.push_back(2048);
      mem.grant(b - 2048, 4096, RgnData, 0, 0, 1);
    end
    c.alloc_base.push_back(a);
    c.alloc_len.push_back((page_bytes() == 4096) ? 4096 : 2 * page_bytes());
    run_admin(c);
    expect_status(c, StOk, "Identify");
  endtask

  // ---------------------------------------------------------------------------
  // SMOKE
  // ---------------------------------------------------------------------------
  task automatic t_smoke();
    tb_cmd rd, wr;
    tb_shape_t s;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    identify();
    pair(1, 16);
    s = shape_random();
    s.off1 = 0;
    s.media_err = 0;
    submit_io(sqs[1], 1, 7, s, 1, rd);
    wait_cmd(rd);
    submit_io(sqs[1], 0, 7, s, 1, wr);
    wait_cmd(wr);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM MIX
  // ---------------------------------------------------------------------------
  task automatic t_rand_mix();
    int qids[$];
    int ncq, nsq;
    tb_cmd c;
    power_on();
    ctrl_enable(urange(0, 2), urange(6, 7), urange(4, 5), urange(2, 32));
    note($sformatf("MPS %0d IOSQES %0d IOCQES %0d", cc_mps, cc_iosqes, cc_iocqes));
    ncq = urange(1, 4);
    nsq = urange(ncq, 6);
    for (int q = 1; q <= ncq; q++) begin
      create_cq(q, urange(2, 300), 1, -1, chance(80), c);
      expect_status(c, StOk, "Create CQ");
    end
    for (int q = 1; q <= nsq; q++) begin
      create_sq(q, urange(2, 200), urange(1, ncq), 1, 0, 0, c);
      expect_status(c, StOk, "Create SQ");
      qids.push_back(q);
    end
    fork
      identify();
    join_none
    traffic(300, qids);
    wait_idle();
    for (int q = 1; q <= nsq; q++) begin
      delete_sq(q, c);
      expect_status(c, StOk, "Delete SQ");
    end
    for (int q = 1; q <= ncq; q++) begin
      delete_cq(q, c);
      expect_status(c, StOk, "Delete CQ");
    end
  endtask

  // ---------------------------------------------------------------------------
  // QUEUE WRAP
  // ---------------------------------------------------------------------------
  task automatic t_qwrap();
    int unsigned sizes[4] = '{2, 3, 100, 65536};
    int qids[$];
    power_on();
    ctrl_enable(0, 6, 4, 2);
    identify();
    for (int i = 0; i < 4; i++) pair(i + 1, sizes[i]);
    foreach (sizes[i]) begin
      int unsigned n;
      qids = '{i + 1};
      n = (sizes[i] < 1000) ? 3 * sizes[i] + 5 : 200;
      note($sformatf("queue of %0d entries, %0d commands", sizes[i], n));
      nlb_max = 7;
      traffic(n, qids, 0, 1);
      wait_idle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // PAGE SIZES AND ENTRY SIZES
  // ---------------------------------------------------------------------------
  task automatic t_mps();
    int qids[$] = '{1, 2};
    power_on();
    for (int mps = 0; mps <= 4; mps++) begin
      ctrl_enable(mps, 6, 4, 4);
      note($sformatf("page size %0d KiB", 4 << mps));
      identify();
      pair(1, 32);
      pair(2, 8, 1);
      nlb_max = 255;
      traffic(16, qids);
      wait_idle();
      ctrl_disable();
    end
  endtask

  task automatic t_entry_sizes();
    int qids[$] = '{1, 2};
    power_on();
    for (int sqes = 6; sqes <= 7; sqes++) begin
      for (int cqes = 4; cqes <= 5; cqes++) begin
        ctrl_enable(0, sqes, cqes, 3);
        note($sformatf("IOSQES %0d IOCQES %0d", sqes, cqes));
        pair(1, 20);
        pair(2, 9, 1);
        nlb_max = 15;
        traffic(50, qids);
        wait_idle();
        ctrl_disable();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // PRP SHAPES
  // ---------------------------------------------------------------------------
  task automatic prp_case(string what, bit to_host, int unsigned nlb, int unsigned off1, int unsigned list_off,
                          int err = 0);
    tb_shape_t s;
    tb_cmd c;
    s.off1 = off1;
    s.list_off = list_off;
    s.err = err;
    s.media_err = 0;
    s.psdt = 0;
    submit_io(sqs[1], to_host, nlb, s, 1, c);
    wait_cmd(c);
    note($sformatf("%s: %s", what, c.done ? "done" : "open"));
  endtask

  task automatic t_prp_shapes();
    power_on();
    ctrl_enable(0, 6, 4, 4);
    pair(1, 64);
    for (int d = 0; d < 2; d++) begin
      prp_case("PRP1 only", d, 7, 0, 0);
      prp_case("PRP1 only, offset", d, 0, 4000, 0);
      prp_case("PRP1 and PRP2", d, 15, 0, 0);
      prp_case("PRP1 offset and PRP2", d, 7, 1024, 0);
      prp_case("list", d, 31, 0, 0);
      prp_case("list, PRP1 offset", d, 40, 12, 64);
      prp_case("list across list pages", d, 63, 0, 4096 - 16);
      prp_case("list across list pages, offset", d, 100, 2052, 4096 - 8 * 3);
      prp_case("256 KiB", d, 511, 0, 4096 - 8 * 20);
      prp_case("PRP1 bits 1:0", d, 7, 0, 0, 1);
      prp_case("PRP2 offset", d, 15, 0, 0, 2);
      prp_case("list entry offset", d, 31, 0, 0, 3);
    end
    wait_idle();
  endtask

  // More list commands at once than the PRP engine has contexts
  task automatic t_prp_contexts();
    int qids[$] = '{1, 2, 3};
    power_on();
    ctrl_enable(0, 6, 4, 4);
    pair(1, 64);
    pair(2, 64, 1);
    pair(3, 64, 1);
    ftl_hold = 1;
    for (int i = 0; i < 48; i++) begin
      tb_shape_t s;
      tb_cmd c;
      s = shape_random();
      s.media_err = 0;
      submit_io(sqs[qids[i%3]], chance(50), urange(24, 127), s, 1, c);
    end
    while (ftl_accepted < 48) @(posedge clk_i);
    ftl_hold = 0;
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // SMALL CQ SHARED BY SEVERAL SQS
  // ---------------------------------------------------------------------------
  task automatic t_cq_full();
    int qids[$] = '{1, 2, 3, 4};
    tb_cmd c;
    power_on();
    ctrl_enable(0, 6, 4, 2);
    create_cq(1, 3, 1, 1, 1, c);
    expect_status(c, StOk, "Create CQ 1");
    for (int q = 1; q <= 4; q++) pair(q, 16, 1);
    cq_slow = 1;
    nlb_max = 3;
    fork
      begin
        int unsigned e0, e1;
        logic [63:0] pba;
        repeat (2000) @(posedge clk_i);
        step("vector 1 masked");
        msix_mask(1, 1);
        e0 = msix_entries.exists(1) ? msix_entries[1] : 0;
        repeat (3000) @(posedge clk_i);

        // An entry counted while masked leaves its PBA bit set
        e1 = msix_entries.exists(1) ? msix_entries[1] : 0;
        repeat (50) @(posedge clk_i);
        rd64(MsixPbaBase, pba);
        if (e1 > e0 && !pba[1]) fail($sformatf("PBA %h: vector 1 bit clear after %0d entries while masked", pba, e1 - e0));
        if (e1 > e0) cover_hit("pba_set");
        step("vector 1 unmasked");
        msix_mask(1, 0);
        repeat (300) @(posedge clk_i);
        rd64(MsixPbaBase, pba);
        if (pba[1] && !(msix_last_offer.exists(1) && msix_last_offer[1] + 300 > cycle))
          fail($sformatf("PBA %h: vector 1 bit still set 300 cycles after unmask", pba));
      end
    join_none
    traffic(150, qids);
    wait_idle();
    cq_slow = 0;
  endtask

  // ---------------------------------------------------------------------------
  // ADMIN CHECKS
  // ---------------------------------------------------------------------------
  task automatic adm(tb_cmd c, tb_status_t want, string what);
    run_admin(c);
    expect_status(c, want, what);
  endtask

  task automatic t_admin_checks();
    tb_cmd c;
    longint unsigned p0, p1;
    tb_status_t QidBad, SizeBad, FieldBad, OffBad, VecBad, CqBad, DelBad, NotSave, SeqErr;
    QidBad = st(SctCmdSpecific, ScInvalidQid);
    SizeBad = st(SctCmdSpecific, ScInvalidQSize);
    FieldBad = st(SctGeneric, ScInvalidField);
    OffBad = st(SctGeneric, ScPrpOffsetInvalid);
    VecBad = st(SctCmdSpecific, ScInvalidVector);
    CqBad = st(SctCmdSpecific, ScCqInvalid);
    DelBad = st(SctCmdSpecific, ScInvalidQDeletion);
    NotSave = st(SctCmdSpecific, ScFeatureNotSaveable);
    SeqErr = st(SctGeneric, ScCmdSeqError);
    power_on();

    // Before IOSQES and IOCQES are set
    ctrl_enable(0, 0, 0, 8);
    create_cq(1, 8, 1, -1, 1, c);
    expect_status(c, SizeBad, "Create CQ before IOCQES");
    cc_iocqes = 4;
    wr32(RegCc, cc_value(1));
    create_sq(1, 8, 1, 1, 0, 0, c);
    expect_status(c, SizeBad, "Create SQ before IOSQES, CQ missing");
    create_cq(1, 8, 1, -1, 1, c);
    expect_status(c, StOk, "Create CQ once IOCQES is set");
    create_sq(1, 8, 1, 1, 0, 0, c);
    expect_status(c, SizeBad, "Create SQ before IOSQES");
    cc_iosqes = 6;
    wr32(RegCc, cc_value(1));
    delete_cq(1, c);
    expect_status(c, StOk, "Delete CQ 1");
    ctrl_disable();

    // Number of Queues
    ctrl_enable(0, 6, 4, 8);
    adm(admin_cmd(AdmSetFeatures, {1'b1, 23'h0, FidNumQueues}, 32'h0003_0003), NotSave, "Set Features 07h SV");
    adm(admin_cmd(AdmSetFeatures, FidNumQueues, 32'hFFFF_0003), FieldBad, "NCQR 65535");
    adm(admin_cmd(AdmSetFeatures, FidNumQueues, 32'h0003_FFFF), FieldBad, "NSQR 65535");
    adm(admin_cmd(AdmSetFeatures, FidNumQueues, 32'h0002_0003), StOk, "Set Features 07h");
    adm(admin_cmd(AdmGetFeatures, FidNumQueues), StOk, "Get Features 07h current");
    adm(admin_cmd(AdmGetFeatures, {21'h0, 3'b001, FidNumQueues}), StOk, "Get Features 07h default");
    adm(admin_cmd(AdmGetFeatures, {21'h0, 3'b011, FidNumQueues}), StOk, "Get Features 07h capabilities");
    adm(admin_cmd(AdmGetFeatures, {21'h0, 3'b100, FidNumQueues}), FieldBad, "Get Features 07h SEL 4");

    // Create I/O CQ in check order; allocation is 3 CQs and 4 SQs
    create_cq(0, 8, 1, -1, 1, c);
    expect_status(c, QidBad, "Create CQ QID 0");
    create_cq(0, 1, 1, -1, 1, c);
    expect_status(c, QidBad, "Create CQ QID 0 and QSIZE 0");
    create_cq(4, 8, 1, -1, 1, c);
    expect_status(c, QidBad, "Create CQ above the allocation");
    create_cq(2, 1, 1, -1, 1, c);
    expect_status(c, SizeBad, "Create CQ QSIZE 0");
    if (CapCqr) begin
      create_cq(2, 8, 0, -1, 1, c);
      expect_status(c, FieldBad, "Create CQ PC 0 with CAP.CQR");
      p0 = mem.alloc(2 * page_bytes(), page_bytes());
      create_cq(2, 8, 0, -1, 1, c, p0 + 64);
      expect_status(c, FieldBad, "Create CQ PC 0 and PRP1 offset");
    end
    p1 = mem.alloc(page_bytes(), page_bytes());
    create_cq(2, 8, 1, -1, 1, c, p1 + 256);
    expect_status(c, OffBad, "Create CQ PRP1 offset");
    create_cq(2, 8, 1, NumVectors, 1, c, p1 + 256);
    expect_status(c, OffBad, "Create CQ PRP1 offset and bad vector");
    create_cq(2, 8, 1, NumVectors, 0, c);
    expect_status(c, VecBad, "Create CQ vector out of range, IEN 0");
    create_cq(3, 8, 1, 2, 1, c);
    expect_status(c, StOk, "Create CQ 3");
    create_cq(3, 8, 1, 2, 1, c);
    expect_status(c, QidBad, "Create CQ 3 again");
    if (!CapCqr) begin
      create_cq(1, 600, 0, 1, 1, c, '1, 2);
      expect_status(c, OffBad, "Create CQ list entry offset");
      create_cq(1, 600, 0, 1, 1, c);
      expect_status(c, StOk, "Create CQ 1 from a list");
    end else begin
      create_cq(1, 8, 1, 1, 1, c);
      expect_status(c, StOk, "Create CQ 1");
    end

    // CMB placement, enterprise only: CMBLOC.CQPDS is 0
    if (CmbEn) begin
      logic [31:0] v;
      rd32(RegCmbsz, v);
      if (v != 0) fail($sformatf("CMBSZ %h while CMBMSC.CRE is 0", v));
      refm.cba = 64'h0000_0040_0000_0000;
      refm.cmb_on = 1;
      wr64(RegCmbmsc, refm.cba | 64'h3);
      rd32(RegCmbsz, v);
      if (v != 32'h0000_8003) fail($sformatf("CMBSZ %h, expected 00008003h", v));
      rd32(RegCmbloc, v);
      if (v != 32'h0001_0000) fail($sformatf("CMBLOC %h, expected 00010000h", v));
      create_cq(2, 8, 0, 1, 1, c, refm.cba);
      expect_status(c, st(SctGeneric, ScInvalidCmbUse), "Create CQ in the CMB with PC 0");
      create_cq(2, 512, 1, 1, 1, c, refm.cba + 28 * 1024);
      expect_status(c, st(SctGeneric, ScInvalidCmbUse), "Create CQ running past the CMB");
      create_cq(2, 8, 1, 1, 1, c, refm.cba + 28 * 1024 + 64);
      expect_status(c, OffBad, "Create CQ in the CMB, PRP1 offset");
      create_cq(2, 600, 0, 1, 1, c, '1, -1, 1);
      expect_status(c, st(SctGeneric, ScInvalidCmbUse), "Create CQ with a list entry in the CMB");
      create_sq(2, 8, 1, 0, 0, 0, c, refm.cba);
      expect_status(c, st(SctGeneric, ScInvalidCmbUse), "Create SQ in the CMB with PC 0");
      wr64(RegCmbmsc, 0);
      refm.cmb_on = 0;
    end

    // Set Features 07h once a queue exists
    adm(admin_cmd(AdmSetFeatures, FidNumQueues, 32'h0001_0001), SeqErr, "Set Features 07h after a create");

    // Create I/O SQ in check order
    create_sq(0, 8, 1, 1, 0, 0, c);
    expect_status(c, QidBad, "Create SQ QID 0");
    create_sq(5, 8, 1, 1, 0, 0, c);
    expect_status(c, QidBad, "Create SQ above the allocation");
    create_sq(2, 1, 1, 1, 0, 0, c);
    expect_status(c, SizeBad, "Create SQ QSIZE 0");
    if (CapCqr) begin
      create_sq(2, 8, 1, 0, 0, 0, c);
      expect_status(c, FieldBad, "Create SQ PC 0 with CAP.CQR");
    end
    create_sq(2, 8, 1, 1, 0, 0, c, p1 + 512);
    expect_status(c, OffBad, "Create SQ PRP1 offset");
    create_sq(2, 8, 0, 1, 0, 0, c, p1 + 512);
    expect_status(c, OffBad, "Create SQ PRP1 offset and CQID 0");
    create_sq(2, 8, 0, 1, 0, 0, c);
    expect_status(c, QidBad, "Create SQ CQID 0");
    create_sq(2, 8, 4, 1, 0, 0, c);
    expect_status(c, QidBad, "Create SQ CQID above the allocation");
    create_sq(2, 8, 2, 1, 0, 0, c);
    expect_status(c, CqBad, "Create SQ on a CQ never created");
    if (NvmSetEn) begin
      fw_cfg_addr.push_back(ApbNvmSets);
      fw_cfg_data.push_back(2);
      refm.nvm_sets = 2;
      repeat (200) @(posedge clk_i);
      create_sq(2, 8, 1, 1, 3, 3, c);
      expect_status(c, FieldBad, "Create SQ NVMSETID above the sets");
    end
    create_sq(2, 8, 1, 1, 3, NvmSetEn ? 2 : 7, c);
    expect_status(c, StOk, "Create SQ 2, QPRIO 3");
    create_sq(2, 8, 1, 1, 0, 0, c);
    expect_status(c, QidBad, "Create SQ 2 again");
    create_sq(3, 8, 3, 1, 1, 0, c);
    expect_status(c, StOk, "Create SQ 3, QPRIO 1");

    // Delete in check order
    delete_sq(0, c);
    expect_status(c, QidBad, "Delete SQ 0");
    delete_sq(4, c);
    expect_status(c, QidBad, "Delete SQ never created");
    delete_sq(5, c);
    expect_status(c, QidBad, "Delete SQ above the allocation");
    delete_cq(0, c);
    expect_status(c, QidBad, "Delete CQ 0");
    delete_cq(2, c);
    expect_status(c, QidBad, "Delete CQ never created");
    delete_cq(1, c);
    expect_status(c, DelBad, "Delete CQ with an SQ bound");

    // SQ created on a deleted CQ
    delete_sq(3, c);
    expect_status(c, StOk, "Delete SQ 3");
    delete_sq(3, c);
    expect_status(c, QidBad, "Delete SQ 3 again");
    delete_cq(3, c);
    expect_status(c, StOk, "Delete CQ 3");
    create_sq(3, 8, 3, 1, 0, 0, c);
    expect_status(c, CqBad, "Create SQ on a deleted CQ");

    // Admin PSDT, Abort with no target, firmware opcodes
    c = admin_cmd(AdmGetLogPage, 0);
    c.sqe[15:14] = 2'b01;
    adm(c, FieldBad, "admin command with PSDT 01b");
    c = admin_cmd(AdmAbort, {16'h1234, 16'h2});
    adm(c, StOk, "Abort with no target");
    adm(admin_cmd(8'h7F, 0), st(SctGeneric, ScInvalidOpcode), "unknown admin opcode");
    adm(admin_cmd(AdmGetLogPage, 0), StOk, "Get Log Page in firmware");

    // The queues still work
    pair(4, 8, 1);
    traffic(20, '{2, 4});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // CONTROLLER RESET WITH COMMANDS IN FLIGHT
  // ---------------------------------------------------------------------------
  task automatic t_en_clear();
    int qids[$] = '{1, 2};
    int unsigned acks;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 256);
    pair(2, 256, 1);
    nlb_max = 63;
    io_max_out = 400;
    ftl_hold = 1;
    traffic(300, qids);
    repeat (3000) @(posedge clk_i);
    note($sformatf("FTL holds %0d commands at CC.EN clear", ftl_accepted));
    acks = ftl_flush_all_acks;
    ctrl_disable();
    ftl_hold = 0;
    if (ftl_flush_all_acks != acks + 1) fail("controller reset finished without one flush-all to the FTL");

    // Right after the reset: CC kept, doorbells ignored (the queue memory is no longer granted)
    begin
      logic [31:0] cc;
      logic [1:0] resp;
      bar_write(sq_db(1), {2{32'h5}}, 8'h0F, 2, resp);
      rd32(RegCc, cc);
      if (cc != cc_value(0)) fail($sformatf("CC after controller reset is %h, wrote %h", cc, cc_value(0)));
      repeat (300) @(posedge clk_i);
    end
    io_max_out = 64;

    // New page size, lists crossing a page
    ctrl_enable(2, 6, 4, 8);
    identify();
    pair(1, 64);
    prp_case("list across list pages after reset", 1, 400, 0, page_bytes() - 8 * 2);
    prp_case("list across list pages after reset", 0, 300, 12, page_bytes() - 8);
    traffic(40, '{1});
    wait_idle();
  endtask

  task automatic t_rst_pulse();
    int qids[$] = '{1, 2};
    logic [63:0] d;
    logic [31:0] v;
    logic [1:0] resp;
    power_on();
    for (int round = 0; round < 2; round++) begin
      ctrl_enable(round, 6, 4, 8);
      pair(1, 64);
      pair(2, 64, 1);
      fork
        traffic(200, qids);
      join_none
      repeat (urange(2000, 6000)) @(posedge clk_i);
      note("rst_ni pulse in mid-traffic");
      fw_run = 0;
      disable fork;
      apply_reset(urange(3, 9));

      // First cycle after release: BAR0 read and APB read both wait for the internal reset
      s_arid <= 4'hA;
      s_araddr <= RegCsts;
      s_arlen <= 0;
      s_arsize <= 3'd2;
      s_arburst <= 2'b01;
      s_arvalid <= 1;
      fork
        begin
          do @(posedge clk_i); while (!(s_arvalid && s_arready));
          s_arvalid <= 0;
          s_rready <= 1;
          do @(posedge clk_i); while (!(s_rvalid && s_rready));
          d = s_rdata;
          resp = s_rresp;
          s_rready <= 0;
        end
        u_fw.rd(ApbRstStatus, v, 0);
      join
      if (d[31:0] != 0 || resp != AxiOkay) fail($sformatf("CSTS after rst_ni is %h resp %0d", d[31:0], resp));
      if (v[0] != 1) fail($sformatf("ApbRstStatus after rst_ni is %h", v));
      bar_read(RegCap, 3, d, resp);
      if (d[15:0] != 16'hFFFF || d[16] != CapCqr || d[55:52] != 4) fail($sformatf("CAP after rst_ni is %h", d));
      fw_run = 1;
    end
    ctrl_enable(0, 6, 4, 8);
    identify();
    pair(1, 32);
    traffic(50, '{1});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // SHUTDOWN
  // ---------------------------------------------------------------------------
  task automatic t_shutdown();
    int qids[$] = '{1};
    tb_cmd aer;
    logic [31:0] csts;
    longint unsigned shn_cycle;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    aer = admin_cmd(AdmAsyncEvent, 0);
    run_admin(aer, 0);
    pair(1, 64);
    traffic(60, qids);
    repeat (500) @(posedge clk_i);
    step("normal shutdown");
    wr32(RegCc, cc_value(1, 1));
    shn_cycle = bar_w_cycle;
    wait_csts(32'hC, 32'h8, csts, 200000);
    foreach (outstanding[k])
      if (outstanding[k].fetched && !outstanding[k].posted && outstanding[k].kind != KindAer)
        fail($sformatf("SHST complete by cycle %0d with SQ %0d CID %0d open (SHN written at %0d, fetched at %0d)",
                       cycle, outstanding[k].sqid, outstanding[k].cid, shn_cycle, outstanding[k].fetch_cycle));
    if (aer.done) fail("Asynchronous Event Request completed at shutdown");
    if (fw_aer_held != 1) fail($sformatf("firmware holds %0d AERs", fw_aer_held));
    repeat (200) @(posedge clk_i);
    // Unfetched entries stay behind, so the host forgets them
    foreach (outstanding[k]) if (!outstanding[k].fetched) outstanding.delete(k);
    ctrl_disable();
  endtask

  // ---------------------------------------------------------------------------
  // DELETE SQ UNDER LOAD
  // ---------------------------------------------------------------------------
  // Written by the forked watcher, so at module scope (see SQ deleted with fetched commands held)
  tb_cmd delete_cmds[int];  // SQ 1 commands by CID
  int unsigned delete_takes[int];  // be_cmd takes of SQ 1 by CID

  task automatic t_delete_sq_load();
    tb_cmd c;
    longint unsigned issue_cycle, flush_cycle;
    int unsigned late, aborted, taken_after_issue;
    bit watch, flushed;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 128);
    pair(2, 128, 1);
    pair(3, 32, 1);
    io_max_out = 200;

    // Watch SQ 1: its commands, their be_cmd takes and its CtlFlushSq
    watch = 1;
    flushed = 0;
    issue_cycle = '1;
    fork
      while (watch) begin
        @(posedge clk_i);
        foreach (outstanding[k])
          if (outstanding[k].sqid == 1 && outstanding[k].kind == KindIo && !delete_cmds.exists(outstanding[k].cid)) begin
            delete_cmds[outstanding[k].cid] = outstanding[k];

            // Submitted after the Delete was issued, so it may still be claimed before the deleting mark
            if (outstanding[k].submit_cycle >= issue_cycle)
              outstanding[k].ok_status.push_back(st(SctGeneric, ScAbortSqDeleted));
          end
        if (be_cmd_valid && be_cmd_ready && be_cmd.sqid == 1) begin
          int cid;
          cid = be_cmd.sqe[31:16];
          delete_takes[cid] = delete_takes.exists(cid) ? delete_takes[cid] + 1 : 1;
          if (flushed && delete_cmds.exists(cid) && delete_cmds[cid].fetch_cycle >= flush_cycle)
            fail($sformatf("SQ 1 CID %0d fetched at %0d, after CtlFlushSq at %0d, taken on be_cmd", cid,
                           delete_cmds[cid].fetch_cycle, flush_cycle));
        end
        if (be_ctl_valid && be_ctl_ready && be_ctl.kind == CtlFlushSq && be_ctl.sqid == 1 && !flushed) begin
          flushed = 1;
          flush_cycle = cycle;
        end
      end
    join_none

    fork
      traffic(150, '{1, 2});
    join_none
    repeat (1500) @(posedge clk_i);

    // Fetched commands pile up in front of a blocked be_cmd when the SQ is marked
    ftl_block = 1;
    repeat (800) @(posedge clk_i);
    fork
      begin
        repeat (600) @(posedge clk_i);
        ftl_block = 0;
      end
    join_none

    // The traffic keeps writing SQ 1 until the Delete completes
    issue_cycle = cycle;
    delete_sq(1, c, 0);
    wait_cmd(c);
    watch = 0;
    disable fork;
    expect_status(c, StOk, "Delete SQ 1 under load");
    if (!flushed) fail("Delete SQ 1 completed without CtlFlushSq");
    foreach (sqs[q]) if (q == 2) ring_sq(sqs[q]);
    traffic(40, '{2, 3});
    wait_idle();

    // SQ 1 outcomes: aborted only without be_cmd, and every entry read after CtlFlushSq aborted
    late = 0;
    aborted = 0;
    taken_after_issue = 0;
    foreach (delete_cmds[cid]) begin
      int unsigned n;
      bit sq_deleted;
      if (!delete_cmds[cid].fetched) continue;
      n = delete_takes.exists(cid) ? delete_takes[cid] : 0;
      sq_deleted = delete_cmds[cid].status == st(SctGeneric, ScAbortSqDeleted);
      if (!delete_cmds[cid].done) fail($sformatf("SQ 1 CID %0d fetched and not completed", cid));
      if (n > 1) fail($sformatf("SQ 1 CID %0d taken %0d times on be_cmd", cid, n));
      if (n != 0 && sq_deleted) fail($sformatf("SQ 1 CID %0d taken on be_cmd completed with 0h/08h", cid));
      if (n == 0 && delete_cmds[cid].done && !sq_deleted)
        fail($sformatf("SQ 1 CID %0d not taken on be_cmd completed with %s", cid, st_str(delete_cmds[cid].status)));
      if (flushed && delete_cmds[cid].fetch_cycle >= flush_cycle) begin
        late++;
        if (!sq_deleted)
          fail($sformatf("SQ 1 CID %0d fetched at %0d, after CtlFlushSq at %0d, completed with %s", cid,
                         delete_cmds[cid].fetch_cycle, flush_cycle, st_str(delete_cmds[cid].status)));
      end
      if (sq_deleted) aborted++;
      if (n != 0 && delete_cmds[cid].submit_cycle >= issue_cycle) taken_after_issue++;
      if (delete_cmds[cid].posted && delete_cmds[cid].post_cycle >= c.post_cycle)
        fail($sformatf("SQ 1 CID %0d entry at %0d, not before the Delete SQ 1 entry at %0d", cid,
                       delete_cmds[cid].post_cycle, c.post_cycle));
    end
    note($sformatf({"SQ 1: %0d commands, %0d aborted by the deletion, %0d fetched after CtlFlushSq, %0d submitted ",
                    "after the Delete taken by the FTL"}, delete_cmds.size(), aborted, late, taken_after_issue));

    delete_sq(2, c);
    expect_status(c, StOk, "Delete SQ 2");
    delete_sq(3, c);
    expect_status(c, StOk, "Delete SQ 3");
    delete_cq(1, c);
    expect_status(c, StOk, "Delete CQ 1");
  endtask

  // ---------------------------------------------------------------------------
  // ABORT
  // ---------------------------------------------------------------------------
  task automatic t_abort();
    tb_cmd io[$], ab;
    tb_shape_t s;
    int unsigned seen;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);

    // Held at the FTL: CtlAbort must arrive before the Abort's entry
    ftl_hold = 1;
    for (int i = 0; i < 4; i++) begin
      tb_cmd c;
      s = shape_random();
      s.media_err = 0;
      submit_io(sqs[1], 1, 3, s, 1, c);
      c.abort_target = 1;
      io.push_back(c);
    end
    while (ftl_accepted < 4) @(posedge clk_i);
    seen = ftl_aborts_seen;
    ab = admin_cmd(AdmAbort, {16'(io[1].cid), 16'h1});
    run_admin(ab);
    expect_status(ab, StOk, "Abort of a held command");
    if (ftl_aborts_seen != seen + 1) fail("Abort completed before CtlAbort reached the FTL");
    ftl_hold = 0;
    wait_idle();

    // Racing the target's completion
    for (int i = 0; i < 20; i++) begin
      tb_cmd c;
      s = shape_random();
      s.media_err = 0;
      submit_io(sqs[1], chance(50), urange(0, 15), s, 1, c);
      c.abort_target = 1;
      repeat (urange(0, 200)) @(posedge clk_i);
      ab = admin_cmd(AdmAbort, {16'(c.cid), 16'h1});
      run_admin(ab);
      wait_cmd(c);
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // AXI ERROR ON DATA
  // ---------------------------------------------------------------------------
  task automatic t_axi_err();
    int qids[$] = '{1, 2};
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);
    pair(2, 64, 1);
    for (int i = 0; i < 40; i++) begin
      tb_shape_t s;
      tb_cmd c;
      s = shape_random();
      s.media_err = 0;
      s.err = chance(50) ? 4 : 0;
      submit_io(sqs[qids[i%2]], chance(50), urange(0, 63), s, 1, c);
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // IDLE LATENCY
  // ---------------------------------------------------------------------------
  task automatic t_latency();
    tb_cmd c;
    longint unsigned fetch_lat, cpl_lat, worst_fetch, worst_cpl;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 16);
    worst_fetch = 0;
    worst_cpl = 0;
    for (int i = 0; i < 8; i++) begin
      repeat (300) @(posedge clk_i);
      c = flush_cmd();
      watch_fetch = 1;
      watch_cq_aw = 1;
      submit(sqs[1], c);
      wait_cmd(c);
      fetch_lat = first_fetch_cycle - bar_w_cycle;
      cpl_lat = cq_aw_cycle - complete_cycle;
      if (fetch_lat > worst_fetch) worst_fetch = fetch_lat;
      if (cpl_lat > worst_cpl) worst_cpl = cpl_lat;
    end
    $display("FIGURE doorbell_to_fetch %0d cycles (target 20)", worst_fetch);
    $display("FIGURE complete_to_cq_aw %0d cycles (target 24)", worst_cpl);
    if (worst_fetch > 20) fail($sformatf("idle doorbell latency %0d above 20 cycles", worst_fetch));
    if (worst_cpl > 24) fail($sformatf("idle completion latency %0d above 24 cycles", worst_cpl));
  endtask

  // ---------------------------------------------------------------------------
  // PERFORMANCE
  // ---------------------------------------------------------------------------
  task automatic t_perf_rand_read();
    int unsigned nq, depth, count, done0;
    longint unsigned start;
    int qids[$];
    power_on();
    nq = (NumIoQueues >= 64) ? 64 : NumIoQueues;
    depth = 64;
    count = 20000;
    void'($value$plusargs("COUNT=%d", count));
    ctrl_enable(0, 6, 4, 8);
    for (int q = 1; q <= nq; q++) begin
      pair(q, depth + 1);
      qids.push_back(q);
    end
    ftl_fast = 1;
    cq_db_batch = 16;
    cq_poll_gap = 1;
    io_max_out = nq * depth;
    done0 = completed_count;
    start = cycle;
    for (int unsigned i = 0; i < count; i++) begin
      tb_sq q;
      tb_shape_t s;
      tb_cmd c;
      q = sqs[qids[i%nq]];
      while (q.space() == 0) @(posedge clk_i);
      s = shape_random();
      s.off1 = 0;
      s.media_err = 0;
      submit_io(q, 1, 7, s, 0, c);
      if ((q.tail + q.size - q.db_tail) % q.size >= 4 || q.space() == 0) ring_sq(q);
    end
    foreach (qids[j]) ring_sq(sqs[qids[j]]);
    wait_idle(2_000_000);
    $display("FIGURE rand_read %0.1f cycles per command over %0d commands (target 170)",
             real'(cycle - start) / real'(completed_count - done0), completed_count - done0);
    if (real'(cycle - start) / real'(completed_count - done0) > 170.0) fail("random read target missed");
  endtask

  task automatic t_perf_seq_write();
    int unsigned count;
    longint unsigned start, beats0;
    tb_cmd c;
    power_on();
    count = 64;
    void'($value$plusargs("COUNT=%d", count));
    ctrl_enable(0, 6, 4, 8);
    pair(1, 128);
    ftl_fast = 1;
    io_max_out = 64;
    start = cycle;
    beats0 = r_beats;
    for (int unsigned i = 0; i < count; i++) begin
      tb_shape_t s;
      s.off1 = 0;
      s.list_off = 0;
      s.err = 0;
      s.media_err = 0;
      s.psdt = 0;
      while (outstanding.size() >= io_max_out) @(posedge clk_i);
      submit_io(sqs[1], 0, 255, s, 1, c);
    end
    wait_idle(2_000_000);
    $display("FIGURE seq_write %0.1f%% of cycles with an R beat (target 90)",
             100.0 * real'(r_beats - beats0) / real'(cycle - start));
    if (real'(r_beats - beats0) / real'(cycle - start) < 0.9) fail("sequential write target missed");
  endtask

  // 128 KiB writes from PRP lists over four SQs of depth 8, each refilled as it drains. The
  // figure is taken between data beat count/8 and count - count/8 of the whole run, which
  // leaves out the start, before the first list reads return, and the drain at the end.
  // +WHOLE_BUFFER gives the FTL model all 64 KiB of the buffer instead of 60 KiB.
  task automatic t_perf_seq_write_queues(bit with_pi);
    localparam int unsigned Queues = 4;
    localparam int unsigned Depth = 8;
    int unsigned count, cmd_blocks, next_q;
    logic [31:0] fmt;
    longint unsigned cmd_beats, cut, start, beats0, lba;
    longint unsigned window_start, window_beats, window_cycles;
    real port_use;
    tb_cmd c;
    power_on();
    count = 128;
    void'($value$plusargs("COUNT=%d", count));
    if ($test$plusargs("WHOLE_BUFFER")) begin
      u_ftl.ftl_whole_buffer = 1;
      u_ftl.ftl_lines = BufBytes / BufLineBytes;
    end
    cmd_blocks = 256;
    cmd_beats = 128 * 1024 / 32;
    if (with_pi) begin
      fmt = pi_seq_write_setup(cmd_blocks);
      cmd_beats = (128 * 1024 + 8 * cmd_blocks) / 32;
    end else begin
      void'($value$plusargs("DATA_BYTES=%d", ftl_piece_max));
      if (ftl_piece_max % 4 != 0 || ftl_piece_max > FtlSlots * SlotBytes)
        fail($sformatf("DATA requests of %0d bytes do not fit the FTL's buffer", ftl_piece_max));
      note($sformatf("DATA requests of %0d bytes, FTL buffer of %0d lines", ftl_piece_max, u_ftl.ftl_lines));
    end
    ctrl_enable(0, 6, 4, 8);
    if (with_pi) ns_format(1, fmt);
    for (int q = 1; q <= Queues; q++) pair(q, Depth + 1);
    ftl_fast = 1;
    u_ftl.ftl_exact_fit = 1;
    cut = count * cmd_beats / 8;
    lba = 64'h10_0000;
    next_q = 0;
    start = cycle;
    beats0 = r_beats;
    window_cycles = 0;

    // Window over the middle of the run
    fork
      begin
        while (r_beats - beats0 < cut) @(posedge clk_i);
        window_start = cycle;
        window_beats = r_beats;
        probe_on = 1;
        while (r_beats - beats0 < count * cmd_beats - cut) @(posedge clk_i);
        probe_on = 0;
        window_beats = r_beats - window_beats;
        window_cycles = cycle - window_start;
      end
    join_none

    // Next SQ with room, round robin
    for (int unsigned i = 0; i < count; i++) begin
      tb_sq q;
      q = null;
      while (q == null) begin
        for (int unsigned k = 0; k < Queues && q == null; k++)
          if (sqs[1+(next_q+k)%Queues].space() != 0) q = sqs[1+(next_q+k)%Queues];
        if (q == null) @(posedge clk_i);
      end
      next_q = q.qid % Queues;
      if (with_pi) pi_seq_write_submit(q, cmd_blocks, lba, c);
      else begin
        tb_shape_t s;
        s.off1 = 0;
        s.list_off = 0;
        s.err = 0;
        s.media_err = 0;
        s.psdt = 0;
        submit_io(q, 0, 255, s, 1, c);
      end
      lba += cmd_blocks;
    end
    wait_idle(4_000_000);
    probe_report();
    note($sformatf("whole run %0.1f%% of cycles with an R beat",
                   100.0 * real'(r_beats - beats0) / real'(cycle - start)));
    if (window_cycles == 0) begin
      fail($sformatf("%0d R beats in the run, the window ends at %0d", r_beats - beats0, count * cmd_beats - cut));
      return;
    end
    port_use = real'(window_beats) / real'(window_cycles);
    $display("FIGURE seq_write_queues %0.1f%% of cycles with an R beat over %0d cycles (target 90)", 100.0 * port_use,
             window_cycles);
    if (port_use < 0.9) fail("sequential write target missed");
  endtask

  // Weighted round robin shares under saturation
  task automatic t_wrr();
    int unsigned fetched[int];
    int unsigned wt[3] = '{3, 1, 0};  // HPW, MPW, LPW, zero-based
    int unsigned total;
    tb_cmd c;
    power_on();
    if (!WrrEn) begin
      note("no weighted round robin in this build");
      return;
    end
    ctrl_enable(0, 6, 4, 8, 1);
    fw_cfg_addr.push_back(ApbArb);
    fw_cfg_data.push_back({8'(wt[0]), 8'(wt[1]), 8'(wt[2]), 8'h07});
    repeat (200) @(posedge clk_i);
    create_cq(1, 1024, 1, 1, 1, c);
    for (int k = 0; k < 3; k++) begin
      create_sq(k + 1, 512, 1, 1, k + 1, 0, c);
      expect_status(c, StOk, "Create SQ for a class");
    end
    ftl_fast = 1;
    io_max_out = 2000;
    for (int k = 0; k < 3; k++) for (int i = 0; i < 400; i++) begin
      c = flush_cmd();
      submit(sqs[k + 1], c, 0);
    end
    for (int k = 0; k < 3; k++) ring_sq(sqs[k + 1]);

    // Count while every class still has entries waiting
    do begin
      @(posedge clk_i);
      total = 0;
      for (int k = 0; k < 3; k++) begin
        fetched[k] = sqs[k+1].fetched_total;
        total += fetched[k];
      end
    end while (total < 560);
    for (int k = 0; k < 3; k++) begin
      real want, got;
      want = real'(wt[k] + 1) / real'(wt[0] + wt[1] + wt[2] + 3);
      got = real'(fetched[k]) / real'(total);
      $display("FIGURE wrr class %0d share %0.3f, configured %0.3f", k + 1, got, want);
      if (got - want > 0.03 || want - got > 0.03) fail($sformatf("class %0d share %0.3f, configured %0.3f", k + 1, got, want));
    end
    wait_idle(1_000_000);
  endtask

  // ---------------------------------------------------------------------------
  // BUFFER READ BEFORE ANY WRITE
  // ---------------------------------------------------------------------------
  // Run with +NO_BUF_INIT: every read is answered once, whatever the contents
  task automatic t_buf_undefined();
    tb_buf_req reads[$];
    power_on();
    repeat (20) @(posedge clk_i);
    for (int l = 0; l < 8; l++) begin
      tb_buf_req b;
      b = new();
      b.we = 0;
      b.line = 64 * l + 3;
      buf_q.push_back(b);
      reads.push_back(b);
    end
    repeat (200) @(posedge clk_i);
    foreach (reads[i]) if (!reads[i].done) fail($sformatf("be_buf read of line %0d not answered", reads[i].line));
  endtask

  // ---------------------------------------------------------------------------
  // SQ DELETED WITH FETCHED COMMANDS HELD
  // ---------------------------------------------------------------------------
  // Arrays written by forked watchers sit at module scope, because Verilator cannot write an
  // element of an automatic array of the parent task from a fork.
  int unsigned takes[int];  // be_cmd takes of SQ 1 by CID
  longint unsigned take_cycle[int];

  task automatic t_delete_sq_held();
    tb_cmd io[$], del;
    tb_status_t ftl_status[$];
    int unsigned held, aborted, late, entries;
    longint unsigned flush_cycle, ack_cycle, last_post;
    longint unsigned start;
    bit flushed, acked, watch;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);

    // be_cmd closed, so fetched commands stop in front of it
    ftl_block = 1;
    for (int i = 0; i < 24; i++) begin
      tb_shape_t s;
      tb_cmd c;
      s = shape_random();
      submit_io(sqs[1], chance(50), urange(0, 7), s, 1, c);
      io.push_back(c);
      ftl_status.push_back(c.ok_status[0]);
    end
    repeat (2000) @(posedge clk_i);
    held = 0;
    foreach (io[i]) if (io[i].fetched) held++;
    note($sformatf("%0d of %0d commands fetched with be_cmd closed", held, io.size()));

    // Watch be_cmd, CtlFlushSq and its ACK for SQ 1
    flushed = 0;
    acked = 0;
    watch = 1;
    fork
      while (watch) begin
        @(posedge clk_i);
        if (be_cmd_valid && be_cmd_ready && be_cmd.sqid == 1) begin
          int cid;
          cid = be_cmd.sqe[31:16];
          takes[cid] = takes.exists(cid) ? takes[cid] + 1 : 1;
          take_cycle[cid] = cycle;
        end
        if (be_ctl_valid && be_ctl_ready && be_ctl.kind == CtlFlushSq && be_ctl.sqid == 1) begin
          if (flushed) fail("second CtlFlushSq for SQ 1");
          flushed = 1;
          flush_cycle = cycle;
        end
        if (be_rsp_valid && be_rsp_ready && be_rsp.kind == RspAck && be_rsp.ack_kind == CtlFlushSq &&
            be_rsp.ack_sqid == 1) begin
          if (!flushed) fail("ACK of CtlFlushSq for SQ 1 before CtlFlushSq");
          acked = 1;
          ack_cycle = cycle;
        end
      end
    join_none

    // Open be_cmd once CtlFlushSq shows the SQ is marked. Commands already queued for be_cmd
    // may still reach the FTL after that.
    start = ftl_flush_sq_count;
    delete_sq(1, del, 0);
    fork
      begin
        longint unsigned t0;
        t0 = cycle;
        while (ftl_flush_sq_count == start && cycle - t0 < 4000) @(posedge clk_i);
        if (ftl_flush_sq_count == start) note("no CtlFlushSq while be_cmd is closed");
        ftl_block = 0;
      end
    join_none
    wait_cmd(del);
    expect_status(del, StOk, "Delete SQ 1 with commands held");
    wait_idle();
    repeat (400) @(posedge clk_i);

    // Delete after CtlFlushSq and its ACK
    if (!flushed) fail("Delete SQ 1 completed without CtlFlushSq");
    else if (!acked) fail("Delete SQ 1 completed without the ACK of CtlFlushSq");
    else if (!(flush_cycle < ack_cycle && ack_cycle < del.post_cycle))
      fail($sformatf("CtlFlushSq at %0d, its ACK at %0d, Delete SQ 1 entry at %0d", flush_cycle, ack_cycle,
                     del.post_cycle));

    // Each fetched command: aborted without be_cmd, or taken with the FTL's status, entry before the Delete's
    aborted = 0;
    late = 0;
    last_post = 0;
    foreach (io[i]) begin
      tb_cmd c;
      int unsigned n;
      c = io[i];
      if (!c.fetched) continue;
      n = takes.exists(c.cid) ? takes[c.cid] : 0;
      if (n > 1) fail($sformatf("CID %0d taken %0d times on be_cmd", c.cid, n));
      if (!c.done || !c.posted) begin
        fail($sformatf("CID %0d fetched and not completed", c.cid));
        continue;
      end
      if (n == 0 && c.status != st(SctGeneric, ScAbortSqDeleted))
        fail($sformatf("CID %0d not taken on be_cmd completed with %s", c.cid, st_str(c.status)));
      if (n != 0 && c.status != ftl_status[i])
        fail($sformatf("CID %0d taken on be_cmd completed with %s, the FTL sent %s", c.cid, st_str(c.status),
                       st_str(ftl_status[i])));
      if (n != 0 && take_cycle[c.cid] >= del.post_cycle)
        fail($sformatf("CID %0d taken on be_cmd at %0d, after the Delete SQ 1 entry at %0d", c.cid,
                       take_cycle[c.cid], del.post_cycle));
      if (c.post_cycle >= del.post_cycle)
        fail($sformatf("CID %0d entry at %0d, not before the Delete SQ 1 entry at %0d", c.cid, c.post_cycle,
                       del.post_cycle));
      if (n == 0) aborted++;
      if (n != 0 && flushed && take_cycle[c.cid] > flush_cycle) late++;
      if (c.post_cycle > last_post) last_post = c.post_cycle;
    end
    foreach (takes[cid]) begin
      bit known;
      known = 0;
      foreach (io[i]) if (io[i].cid == cid && io[i].fetched) known = 1;
      if (!known) fail($sformatf("be_cmd took SQ 1 CID %0d that was not fetched", cid));
    end

    // One entry per fetched command on CQ 1
    entries = cqs[1].consumed + cqs[1].written.size();
    if (entries != held) fail($sformatf("%0d entries on CQ 1 for %0d fetched commands", entries, held));
    note($sformatf("%0d aborted by SQ deletion, %0d taken by the FTL, %0d of them after CtlFlushSq", aborted,
                   held - aborted, late));
    note($sformatf("CtlFlushSq at %0d, ACK at %0d, last command entry at %0d, Delete entry at %0d", flush_cycle,
                   ack_cycle, last_post, del.post_cycle));
    delete_cq(1, del);
    expect_status(del, StOk, "Delete CQ 1");
    repeat (200) @(posedge clk_i);
    watch = 0;
  endtask

  // ---------------------------------------------------------------------------
  // SGL
  // ---------------------------------------------------------------------------
  function automatic logic [127:0] sgl_desc(logic [3:0] kind, longint unsigned addr, int unsigned len);
    return {kind, 4'h0, 24'h0, 32'(len), 64'(addr)};
  endfunction

  function automatic tb_cmd sgl_cmd(bit to_host, int unsigned nlb);
    tb_cmd c;
    c = new();
    c.kind = KindIo;
    c.to_host = to_host;
    c.lba = {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFF;
    c.total = (nlb + 1) * LbaBytes;
    c.has_data = 1;
    c.sqe = '0;
    c.sqe[7:0] = to_host ? NvmRead : NvmWrite;
    c.sqe[15:14] = PsdtSglBuf;
    c.sqe[32*1+:32] = 1;
    c.sqe[32*10+:64] = c.lba;
    c.sqe[32*12+:16] = nlb;
    return c;
  endfunction

  // Data Block for command bytes off..off+len, starting skew bytes into a fresh page pair.
  // Only the bytes below total are opened to the controller.
  function automatic logic [127:0] sgl_block(tb_cmd c, int owner, int unsigned off, int unsigned len,
                                             int unsigned skew, bit open = 1);
    longint unsigned a;
    int unsigned keep;
    a = mem.alloc(2 * 4096 + len, 4096);
    c.alloc_base.push_back(a);
    c.alloc_len.push_back(2 * 4096 + len);
    a += skew;
    keep = (off >= c.total) ? 0 : (off + len > c.total) ? c.total - off : len;
    if (open && keep > 0) begin
      c.seg_addr.push_back(a);
      c.seg_len.push_back(keep);
      c.seg_off.push_back(off);
      mem.grant(a, keep, RgnData, owner, !c.to_host, c.to_host);
      if (!c.to_host) mem.fill_pat(a, keep, seed_write(c.lba), off);
    end
    return sgl_desc(SglDataBlock, a, len);
  endfunction

  function automatic longint unsigned sgl_segment(tb_cmd c, int owner, logic [127:0] descs[$]);
    longint unsigned a;
    a = mem.alloc(4096, 4096) + 16 * urange(0, 64);
    c.alloc_base.push_back(a & ~64'hFFF);
    c.alloc_len.push_back(4096);
    foreach (descs[i]) begin
      mem.wr64(a + 16 * i, descs[i][63:0]);
      mem.wr64(a + 16 * i + 8, descs[i][127:64]);
    end
    mem.grant(a, 16 * descs.size(), RgnList, owner, 1, 0);
    return a;
  endfunction

  // The boot build fails every SGL command at dispatch
  task automatic sgl_run(string what, tb_cmd c, tb_status_t want);
    if (!SglEn) begin
      c.kind = KindDispatchFail;
      c.has_data = 0;
      want = st(SctGeneric, ScInvalidField);
    end
    c.ok_status.push_back(want);
    submit(sqs[1], c);
    wait_cmd(c);
    note($sformatf("%s: %s", what, c.done ? "done" : "open"));
  endtask

  task automatic t_sgl();
    tb_cmd c;
    int owner;
    logic [127:0] seg_a[$], seg_b[$], seg_c[$], loop;
    longint unsigned a, b, x;
    power_on();
    ctrl_enable(0, 6, 4, 4);
    pair(1, 64);
    for (int d = 0; d < 2; d++) begin
      bit to_host;
      to_host = d == 0;

      // Segment, then Segment, then Last Segment, 8 KiB with a Bit Bucket on reads
      owner = (1 << 16) | sqs[1].next_cid;
      c = sgl_cmd(to_host, 15);
      seg_c = '{sgl_block(c, owner, 5196, 2000, 4096 - 1000), sgl_block(c, owner, 7196, 1200, 4)};
      b = sgl_segment(c, owner, seg_c);
      if (to_host) begin
        seg_b = '{sgl_desc(SglBitBucket, 0, 512), sgl_block(c, owner, 3560, 1636, 0),
                  sgl_desc(SglLastSegment, b, 16 * seg_c.size())};
      end else begin
        seg_b = '{sgl_block(c, owner, 3048, 512, 100), sgl_block(c, owner, 3560, 1636, 0),
                  sgl_desc(SglLastSegment, b, 16 * seg_c.size())};
      end
      a = sgl_segment(c, owner, seg_b);
      seg_a = '{sgl_block(c, owner, 0, 1000, 12), sgl_block(c, owner, 1000, 2048, 4096 - 1024),
                sgl_desc(SglSegment, a, 16 * seg_b.size())};
      x = sgl_segment(c, owner, seg_a);
      c.sqe[32*6+:128] = sgl_desc(SglSegment, x, 16 * seg_a.size());
      cover_hit("sgl_chain");
      sgl_run(to_host ? "SGL read with Bit Bucket" : "SGL write", c, StOk);

      // One Data Block in SGL1
      owner = (1 << 16) | sqs[1].next_cid;
      c = sgl_cmd(to_host, 7);
      c.sqe[32*6+:128] = sgl_block(c, owner, 0, 4096, 4096 - 36);
      sgl_run("SGL1 Data Block", c, StOk);

      // Segment pointing back to itself adds no bytes
      owner = (1 << 16) | sqs[1].next_cid;
      c = sgl_cmd(to_host, 7);
      x = mem.alloc(4096, 4096) + 256;
      c.alloc_base.push_back(x & ~64'hFFF);
      c.alloc_len.push_back(4096);
      loop = sgl_desc(SglSegment, x, 16);
      mem.wr64(x, loop[63:0]);
      mem.wr64(x + 8, loop[127:64]);
      mem.grant(x, 16, RgnList, owner, 1, 0);
      c.sqe[32*6+:128] = loop;
      sgl_run("empty segment loop", c, st(SctGeneric, ScInvalidSglSegDesc));
    end

    // Bit Bucket on a write
    owner = (1 << 16) | sqs[1].next_cid;
    c = sgl_cmd(0, 7);
    seg_a = '{sgl_block(c, owner, 0, 1024, 0), sgl_desc(SglBitBucket, 0, 1024),
              sgl_block(c, owner, 2048, 2048, 0, 0)};
    x = sgl_segment(c, owner, seg_a);
    c.sqe[32*6+:128] = sgl_desc(SglLastSegment, x, 16 * seg_a.size());
    sgl_run("Bit Bucket on a write", c, st(SctGeneric, ScSglDescTypeInvalid));
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // BE_DONE HELD AFTER DATA AND COMPLETE
  // ---------------------------------------------------------------------------
  task automatic t_be_done_hold();
    tb_cmd c, others[$];
    tb_shape_t s;
    int tag, done_open;
    longint unsigned complete_cycle, release_cycle, last_done_cycle, reuse_cycle;
    bit watch, completed;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);

    // COMPLETE follows the DATA requests at once, be_done stays closed
    ftl_done_block = 1;
    ftl_complete_early = 1;
    tag = -1;
    done_open = 0;
    completed = 0;
    reuse_cycle = 0;
    last_done_cycle = 0;
    watch = 1;
    s = shape_random();
    s.err = 0;
    s.media_err = 0;
    submit_io(sqs[1], 1, 3, s, 1, c);
    fork
      while (watch) begin
        @(posedge clk_i);
        if (be_cmd_valid && be_cmd_ready) begin
          if (be_cmd.sqid == 1 && be_cmd.sqe[31:16] == c.cid) tag = be_cmd.tag;
          else if (tag >= 0 && be_cmd.tag == tag) begin
            if (ftl_done_block || done_open != 0)
              fail($sformatf("tag %0d reused on be_cmd with its be_done not accepted", tag));
            if (reuse_cycle == 0) reuse_cycle = cycle;
          end
        end
        if (tag >= 0 && be_rsp_valid && be_rsp_ready && be_rsp.tag == tag && !completed) begin
          if (be_rsp.kind == RspData) done_open++;
          if (be_rsp.kind == RspComplete) begin
            completed = 1;
            complete_cycle = cycle;
          end
        end
        if (tag >= 0 && be_done_valid && be_done_ready && be_done.tag == tag && done_open != 0) begin
          done_open--;
          last_done_cycle = cycle;
        end
      end
    join_none
    begin
      longint unsigned t0;
      t0 = cycle;
      while (!completed && cycle - t0 < 20000) @(posedge clk_i);
    end
    if (!completed) fail("COMPLETE not accepted on be_rsp while be_done is held");
    else cover_hit("complete_before_done");
    ftl_complete_early = 0;

    // More commands while be_done is held: none may take the tag
    for (int i = 0; i < 12; i++) begin
      tb_cmd o;
      s = shape_random();
      submit_io(sqs[1], chance(50), urange(0, 7), s, 1, o);
      others.push_back(o);
    end
    repeat (1000) @(posedge clk_i);
    if (done_open == 0) fail("no be_done waiting for the held command");
    if (c.posted) fail($sformatf("CQ entry of CID %0d at %0d with its be_done not accepted", c.cid, c.post_cycle));
    release_cycle = cycle;
    ftl_done_block = 0;
    wait_cmd(c);
    if (done_open != 0) fail($sformatf("%0d be_done of the held command never accepted", done_open));
    if (c.post_cycle <= last_done_cycle)
      fail($sformatf("CQ entry at %0d, last be_done of its tag at %0d", c.post_cycle, last_done_cycle));
    note($sformatf("tag %0d: COMPLETE at %0d, be_done released at %0d, last be_done at %0d, entry at %0d", tag,
                   complete_cycle, release_cycle, last_done_cycle, c.post_cycle));

    // The tag comes back into use afterwards
    traffic(60, '{1});
    wait_idle();
    if (reuse_cycle != 0) note($sformatf("tag %0d reused on be_cmd at %0d", tag, reuse_cycle));
    if (cqs[1].consumed + cqs[1].written.size() != 73)
      fail($sformatf("%0d entries on CQ 1 for 73 commands", cqs[1].consumed + cqs[1].written.size()));
    watch = 0;
  endtask

  // ---------------------------------------------------------------------------
  // DELETE SQ WHILE ITS CLAIMS WAIT FOR CQ ROOM
  // ---------------------------------------------------------------------------
  task automatic t_delete_sq_reserve();
    tb_cmd io[$], del, c;
    int unsigned fetched, entries;
    localparam int unsigned CqSize = 8;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    create_cq(1, CqSize, 1, -1, 1, c);
    expect_status(c, StOk, "Create CQ 1");
    create_sq(1, 64, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 1");
    ftl_fast = 1;

    // CQ 1 fills up with the host consuming nothing, more commands wait behind it
    cq_hold[1] = 1;
    for (int i = 0; i < 24; i++) begin
      tb_shape_t s;
      s = shape_random();
      submit_io(sqs[1], chance(50), urange(0, 3), s, 1, c);
      io.push_back(c);
    end
    repeat (3000) @(posedge clk_i);
    fetched = 0;
    foreach (io[i]) if (io[i].fetched) fetched++;
    note($sformatf("%0d of %0d commands fetched, %0d entries on CQ 1", fetched, io.size(), cqs[1].written.size()));
    if (cqs[1].written.size() > CqSize - 1) fail($sformatf("%0d unconsumed entries on CQ 1", cqs[1].written.size()));

    // Delete with claims waiting for room, the host consumes CQ 1 around it and the
    // Delete's entry only after CQ 1 (the host model checks fetched commands at that point)
    cq_hold[0] = 1;
    delete_sq(1, del, 0);
    fork
      begin
        repeat (urange(0, 80)) @(posedge clk_i);
        cq_hold[1] = 0;
      end
    join_none
    begin
      longint unsigned t0;
      bit open;
      t0 = cycle;
      do begin
        repeat (16) @(posedge clk_i);
        open = !del.posted;
        foreach (io[i]) if (io[i].fetched && !io[i].done) open = 1;
      end while (open && cycle - t0 < 40000);
      if (open) fail("Delete SQ 1 entry or a fetched command's entry missing");
    end
    cq_hold[0] = 0;
    wait_cmd(del);
    // the new SQ 1 starts again at slot 0
    u_ftl.last_slot.delete(1);
    expect_status(del, StOk, "Delete SQ 1 with claims waiting for CQ room");
    wait_idle();
    repeat (200) @(posedge clk_i);
    fetched = 0;
    foreach (io[i]) begin
      if (!io[i].fetched) continue;
      fetched++;
      if (!io[i].posted) fail($sformatf("CID %0d fetched and without an entry", io[i].cid));
      else if (io[i].post_cycle >= del.post_cycle)
        fail($sformatf("CID %0d entry at %0d, not before the Delete SQ 1 entry at %0d", io[i].cid, io[i].post_cycle,
                       del.post_cycle));
    end
    entries = cqs[1].consumed + cqs[1].written.size();
    if (entries != fetched) fail($sformatf("%0d entries on CQ 1 for %0d fetched commands", entries, fetched));
    note($sformatf("%0d commands fetched before the Delete, Delete entry at %0d", fetched, del.post_cycle));

    // The CQ has no SQ left, so it goes, and both come back with the same QIDs
    delete_cq(1, c);
    expect_status(c, StOk, "Delete CQ 1 after Delete SQ 1");
    create_cq(1, CqSize, 1, -1, 1, c);
    expect_status(c, StOk, "Create CQ 1 again");
    create_sq(1, 64, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 1 again");

    // The new CQ takes exactly size - 1 unconsumed entries
    cq_hold[1] = 1;
    io.delete();
    for (int i = 0; i < 2 * CqSize; i++) begin
      tb_shape_t s;
      s = shape_random();
      submit_io(sqs[1], chance(50), urange(0, 3), s, 1, c);
      io.push_back(c);
    end
    repeat (4000) @(posedge clk_i);
    entries = cqs[1].written.size();
    if (entries != CqSize - 1)
      fail($sformatf("new CQ 1 of %0d slots holds %0d unconsumed entries, expected %0d", CqSize, entries, CqSize - 1));
    cq_hold[1] = 0;
    traffic(40, '{1});
    wait_idle();
    delete_sq(1, c);
    expect_status(c, StOk, "Delete SQ 1");
    delete_cq(1, c);
    expect_status(c, StOk, "Delete CQ 1");
  endtask

  // ---------------------------------------------------------------------------
  // PRP-LIST CQ WAITING FOR LATE PAGE POINTERS
  // ---------------------------------------------------------------------------
  task automatic t_list_cq_wake();
    tb_cmd c;
    longint unsigned complete_at[$];
    longint unsigned worst;
    int unsigned posted;
    int unsigned lat, total, size;
    bit watch;
    if (!Enterprise) begin
      fail("list_cq_wake needs the enterprise build (CAP.CQR 0)");
      return;
    end
    power_on();
    ctrl_enable(0, 6, 5, 8);
    // 32-byte entries, 128 a page: 3 pages and a part
    size = 3 * 128 + 40;
    create_cq(1, size, 0, -1, 1, c);
    expect_status(c, StOk, "Create PRP-list CQ 1");
    create_sq(1, 256, 1, 0, 0, 0, c);
    expect_status(c, StOk, "Create PRP-list SQ 1");

    // Every host memory read is slow, the host consumes at once
    lat = 2000;
    u_mem.rd_lat_min = lat;
    u_mem.rd_lat_max = lat;
    cq_poll_gap = 1;
    cq_db_batch = 1;
    ftl_fast = 1;
    io_max_out = 240;
    watch = 1;
    worst = 0;
    posted = 0;
    fork
      while (watch) begin
        @(posedge clk_i);
        // COMPLETEs in order against entries on CQ 1, the oldest unmatched one waits longest
        if (be_rsp_valid && be_rsp_ready && be_rsp.kind == RspComplete) complete_at.push_back(cycle);
        if (cqs.exists(1)) begin
          while (posted < cqs[1].consumed + cqs[1].written.size() && complete_at.size() != 0) begin
            if (cycle - complete_at[0] > worst) worst = cycle - complete_at[0];
            void'(complete_at.pop_front());
            posted++;
          end
          if (complete_at.size() != 0 && cycle - complete_at[0] == 2 * lat + 1000)
            fail($sformatf("COMPLETE at %0d without a CQ 1 entry %0d cycles later", complete_at[0], 2 * lat + 1000));
        end
      end
    join_none
    // Bursts: the FTL holds a batch, then completes it at once, so the tail crosses a
    // page faster than a list read returns
    total = 0;
    for (int round = 0; round < 6; round++) begin
      int unsigned n;
      longint unsigned t0;
      bit open;
      n = urange(150, 210);
      step($sformatf("burst of %0d reads to the host", n));
      ftl_hold = 1;
      for (int unsigned i = 0; i < n; i++) begin
        tb_shape_t s;
        tb_cmd o;
        while (outstanding.size() >= io_max_out || sqs[1].space() == 0) @(posedge clk_i);
        s = shape_random();
        s.err = 0;
        s.media_err = 0;
        submit_io(sqs[1], 1, 0, s, 0, o);
        if (i % 16 == 15 || sqs[1].space() == 0) ring_sq(sqs[1]);
      end
      ring_sq(sqs[1]);
      total += n;
      t0 = cycle;
      do begin
        repeat (16) @(posedge clk_i);
        open = 0;
        foreach (outstanding[k]) if (outstanding[k].kind == KindIo && !outstanding[k].at_ftl) open = 1;
      end while (open && cycle - t0 < 100000);
      ftl_hold = 0;
      wait_idle(100000);
    end
    watch = 0;

    note($sformatf("longest wait from COMPLETE to CQ 1 entry: %0d cycles", worst));
    if (worst > lat) cover_hit("cq_list_page_wait");
    if (cqs[1].consumed != total) fail($sformatf("CQ 1 consumed %0d entries for %0d commands", cqs[1].consumed, total));
    if (cqs[1].consumed < 2 * size) fail("CQ 1 did not wrap twice");
    note($sformatf("CQ 1 of %0d slots: %0d entries, head %0d, phase %0d", size, cqs[1].consumed, cqs[1].head,
                   cqs[1].phase));
    u_mem.rd_lat_min = 4;
    u_mem.rd_lat_max = 40;
  endtask

  // ---------------------------------------------------------------------------
  // CONTROLLER RESET WITH A COMMAND HELD ON BE_CMD
  // ---------------------------------------------------------------------------
  bit tags_before[int], tags_after[int];  // at module scope for the forked watchers, as above

  task automatic t_reset_cmd_held();
    int qids[$] = '{1, 2};
    hn_be_cmd_t offered;
    longint unsigned clear_cycle, take_cycle, flush_cycle;
    int unsigned takes, reused;
    bit watch, resetting, flushed;
    logic [31:0] csts;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);
    pair(2, 64, 1);
    watch = 1;
    resetting = 0;
    flushed = 0;
    takes = 0;
    take_cycle = 0;
    fork
      while (watch) begin
        @(posedge clk_i);
        if (be_cmd_valid && be_cmd_ready) begin
          if (!resetting) tags_before[be_cmd.tag] = 1;
          else if (flushed) fail($sformatf("be_cmd tag %0d taken after CtlFlushAll", be_cmd.tag));
          else begin
            takes++;
            take_cycle = cycle;
            note($sformatf("be_cmd tag %0d taken during the reset", be_cmd.tag));
            if (be_cmd != offered) fail($sformatf("be_cmd took tag %0d during the reset, the offer was tag %0d",
                                                  be_cmd.tag, offered.tag));
          end
        end
        if (resetting && be_ctl_valid && be_ctl.kind == CtlFlushAll && !flushed) begin
          if (be_cmd_valid) fail("CtlFlushAll offered while the be_cmd offer is not taken");
          if (be_ctl_ready) begin
            flushed = 1;
            flush_cycle = cycle;
            note("CtlFlushAll taken");
          end
        end
      end
    join_none
    traffic(60, qids);
    wait_idle();

    // be_cmd closed: fetched commands queue up in front of it
    ftl_block = 1;
    for (int i = 0; i < 20; i++) begin
      tb_shape_t s;
      tb_cmd c;
      s = shape_random();
      submit_io(sqs[1 + i % 2], chance(50), urange(0, 7), s, 1, c);
    end
    repeat (2000) @(posedge clk_i);
    if (!be_cmd_valid) fail("no command offered on be_cmd before the reset");
    offered = be_cmd;
    tags_before[offered.tag] = 1;

    // CC.EN clear, be_cmd stays closed for a while, then the FTL takes the offer
    step("CC.EN clear with be_cmd held");
    resetting = 1;
    wr32(RegCc, cc_value(0));
    clear_cycle = cycle;
    repeat (600) @(posedge clk_i);
    if (flushed) fail("CtlFlushAll sent with the be_cmd offer not taken");
    if (!be_cmd_valid) fail("be_cmd offer withdrawn during the reset");
    ftl_block = 0;
    wait_csts(32'h1, 32'h0, csts, 20000);
    host_run = 0;
    repeat (20) @(posedge clk_i);
    host_clear();
    if (csts[0])
      fail($sformatf({"CSTS.RDY still 1 after the reset handshakes: CC.EN clear at %0d, offer tag %0d taken ",
                      "at %0d, CtlFlushAll at %0d, firmware reset ACKs %0d"},
                     clear_cycle, offered.tag, take_cycle, flush_cycle, fw_rst_acks));
    if (!flushed) fail("controller reset finished without CtlFlushAll");
    if (takes != 1) fail($sformatf("%0d commands taken on be_cmd during the reset, expected the one offered", takes));
    else if (!(take_cycle < flush_cycle))
      fail($sformatf("offer taken at %0d, CtlFlushAll at %0d", take_cycle, flush_cycle));
    note($sformatf("CC.EN clear at %0d, offer tag %0d taken at %0d, CtlFlushAll at %0d", clear_cycle, offered.tag,
                   take_cycle, flush_cycle));
    repeat (300) @(posedge clk_i);
    resetting = 0;

    // Same queues and tags after the enable
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);
    pair(2, 64, 1);
    fork
      while (watch) begin
        @(posedge clk_i);
        if (be_cmd_valid && be_cmd_ready) tags_after[be_cmd.tag] = 1;
      end
    join_none
    traffic(80, qids);
    wait_idle();
    watch = 0;
    reused = 0;
    foreach (tags_after[t]) if (tags_before.exists(t)) reused++;
    if (tags_after.exists(offered.tag)) cover_hit("reset_offer_tag_reused");
    note($sformatf("%0d tags from before the reset used again", reused));
    if (reused == 0) fail("no tag from before the reset used again");
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  // Each test is called inside its own fork, so Verilator makes it a function of its own
  // instead of inlining every test into one very large function.
  task automatic run_test(string name);
    case (name)
      "smoke": fork t_smoke(); join
      "rand_mix": fork t_rand_mix(); join
      "qwrap": fork t_qwrap(); join
      "mps": fork t_mps(); join
      "entry_sizes": fork t_entry_sizes(); join
      "prp_shapes": fork t_prp_shapes(); join
      "prp_contexts": fork t_prp_contexts(); join
      "cq_full": fork t_cq_full(); join
      "admin_checks": fork t_admin_checks(); join
      "en_clear": fork t_en_clear(); join
      "rst_pulse": fork t_rst_pulse(); join
      "shutdown": fork t_shutdown(); join
      "delete_sq_load": fork t_delete_sq_load(); join
      "abort": fork t_abort(); join
      "axi_err": fork t_axi_err(); join
      "latency": fork t_latency(); join
      "perf_rand_read": fork t_perf_rand_read(); join
      "perf_seq_write": fork t_perf_seq_write(); join
      "perf_seq_write_queues": fork t_perf_seq_write_queues(0); join
      "perf_pi_seq_write_queues": fork t_perf_seq_write_queues(1); join
      "wrr": fork t_wrr(); join
      "buf_undefined": fork t_buf_undefined(); join
      "delete_sq_held": fork t_delete_sq_held(); join
      "sgl": fork t_sgl(); join
      "be_done_hold": fork t_be_done_hold(); join
      "delete_sq_reserve": fork t_delete_sq_reserve(); join
      "list_cq_wake": fork t_list_cq_wake(); join
      "reset_cmd_held": fork t_reset_cmd_held(); join
      default: begin
        bit found;
        fork run_test_queue(name, found); join
        if (!found) fork run_test_periph(name, found); join
        if (!found) fork run_test_cover(name, found); join
        if (!found) fork run_test_closure(name, found); join
        if (!found) fork run_test_hold(name, found); join
        if (!found) fork run_test_limits(name, found); join
        if (!found) fork run_test_prp(name, found); join
        if (!found) fork run_test_pi(name, found); join
        if (!found) fork run_test_sriov(name, found); join
        if (!found) fork run_test_meet(name, found); join
        if (!found) $fatal(1, "FAIL unknown test %s", name);
      end
    endcase
  endtask
