  // ---------------------------------------------------------------------------
  // NAMESPACES OF THE DATA PROTECTION TESTS
  // ---------------------------------------------------------------------------
  // Every data size, metadata size, PI type, PI place and layout appears at least once
  function automatic void pi_std_table(output logic [31:0] w[int]);
    w.delete();
    w[1] = fmt_word(512, 8, 1, 0, 1);
    w[2] = fmt_word(4096, 8, 1, 0, 0);
    w[3] = fmt_word(2048, 16, 2, 1, 1);
    w[4] = fmt_word(512, 64, 3, 0, 0);
    w[5] = fmt_word(1024, 128, 1, 0, 1);
    w[6] = fmt_word(4096, 128, 2, 1, 0);
    w[7] = fmt_word(512, 16, 0, 0, 0);
    w[8] = fmt_word(4096, 0, 0, 0, 0);
    w[9] = fmt_word(512, 24, 3, 1, 1);
    w[10] = fmt_word(2048, 8, 3, 0, 0);
    w[11] = fmt_word(512, 8, 0, 0, 1);
    w[12] = fmt_word(1024, 64, 1, 1, 0);
    w[13] = fmt_word(512, 16, 1, 0, 1, 0);  // not valid
    w[14] = fmt_word(4096, 64, 2, 0, 1);
    w[15] = fmt_word(512, 128, 3, 1, 0);
    w[16] = fmt_word(2048, 40, 1, 0, 1);
  endfunction

  task automatic pi_program(logic [31:0] w[int]);
    step("namespace formats");
    foreach (w[n]) ns_format(n, w[n]);
  endtask

  function automatic hn_ns_fmt_t ns_fmt_of(int nsid);
    return ns_fmt_reg.exists(nsid) ? fmt_of_word(ns_fmt_reg[nsid]) : hn_ns_fmt_t'('0);
  endfunction

  // Blocks of at most host_max bytes in the host's view
  function automatic int unsigned pi_max_blocks(int nsid, int unsigned host_max);
    hn_ns_fmt_t f;
    int unsigned unit;
    f = ns_fmt_of(nsid);
    unit = f.valid ? (512 << f.lbads) + 8 * f.md_units : LbaBytes;
    return (host_max / unit == 0) ? 1 : host_max / unit;
  endfunction

  // Faults on a few blocks, and escapes that hide some of them
  function automatic void pi_plan_random(tb_cmd c, int unsigned fault_pct, int unsigned escape_pct);
    hn_ns_fmt_t f;
    int unsigned n;
    f = c.fmt_allowed[0];
    n = c.pi.nlb + 1;
    if (chance(fault_pct)) begin
      repeat (urange(1, 2)) c.pi.fault[urange(0, n - 1)] = urange(1, 7);
      cover_hit("pi_plan_fault");
    end
    if (chance(escape_pct)) begin
      int unsigned k;
      k = urange(0, n - 1);
      c.pi.fault[k] = urange(1, 7);
      case (f.pi_type)
        3: c.pi.escape[k] = chance(60) ? PiEscBoth : PiEscApp;
        default: c.pi.escape[k] = chance(75) ? PiEscApp : PiEscRef;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // RANDOM TRAFFIC
  // ---------------------------------------------------------------------------
  int pi_nsids[$];
  int unsigned pi_host_max = 24 * 1024;  // host bytes of a random command
  int unsigned pi_fault_pct = 25;
  int unsigned pi_escape_pct = 10;
  int unsigned pi_bad_pct = 4;  // ILBRT or MPTR that dispatch refuses

  task automatic pi_random_cmd(input tb_sq q, output tb_cmd c);
    tb_pi_shape_t s;
    logic [7:0] opc;
    int nsid;
    int unsigned nlb, maxb;
    nsid = pi_nsids[$urandom%pi_nsids.size()];
    opc = chance(45) ? NvmRead : chance(70) ? NvmWrite : NvmCompare;
    maxb = pi_max_blocks(nsid, pi_host_max);
    nlb = chance(50) ? urange(0, (maxb < 4) ? maxb - 1 : 3) : urange(0, maxb - 1);
    s = pi_shape_random(opc, nsid, nlb);
    s.ilbrt_bad = chance(pi_bad_pct);
    if (chance(pi_bad_pct)) s.mptr_low = urange(1, 3);
    c = pi_new(q, s);
    pi_plan_random(c, pi_fault_pct, pi_escape_pct);
    pi_submit(q, c, 0);
  endtask

  task automatic pi_traffic(int unsigned count, int qids[$]);
    step($sformatf("protection traffic of %0d commands", count));
    for (int unsigned i = 0; i < count; i++) begin
      tb_sq q;
      tb_cmd c;
      while (outstanding.size() >= io_max_out) @(posedge clk_i);
      q = sqs[qids[$urandom%qids.size()]];
      pi_random_cmd(q, c);
      if (chance(40) || q.space() == 0) ring_sq(q);
      else
        fork
          begin
            automatic tb_sq qq = q;
            repeat (urange(5, 50)) @(posedge clk_i);
            ring_sq(qq);
          end
        join_none
      if (chance(5)) repeat (urange(1, 300)) @(posedge clk_i);
    end
    foreach (qids[i]) ring_sq(sqs[qids[i]]);
  endtask

  // Every DATA request taken on be_rsp has had its be_done
  task automatic pi_expect_all_done(string what);
    longint unsigned t0;
    t0 = cycle;
    while ((u_ftl.open_requests() != 0 || ftl_data_taken != ftl_done_taken) && cycle - t0 < 20000) @(posedge clk_i);
    if (u_ftl.open_requests() != 0 || ftl_data_taken != ftl_done_taken)
      fail($sformatf("%s: %0d DATA requests taken, %0d be_done taken, %0d open", what, ftl_data_taken, ftl_done_taken,
                     u_ftl.open_requests()));
  endtask

  task automatic pi_start(int unsigned mps = 0, int unsigned nq = 2, int unsigned qsize = 32);
    logic [31:0] w[int];
    power_on();
    if (crc16_str("123456789") != 16'hD0DB)
      fail($sformatf("testbench guard CRC of \"123456789\" is %h, not D0DBh", crc16_str("123456789")));
    ctrl_enable(mps, 6, 4, 8);
    for (int q = 1; q <= nq; q++) pair(q, qsize);
    pi_std_table(w);
    pi_program(w);
    pi_nsids.delete();
    foreach (w[n]) pi_nsids.push_back(n);
    pi_nsids.push_back(0);
    pi_nsids.push_back(33);

    // Only a controller reset ends a request aborted
    ftl_aborted_fails = 1;
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM MIX
  // ---------------------------------------------------------------------------
  task automatic t_pi_rand_mix();
    int qids[$] = '{1, 2, 3};
    tb_cmd c;
    pi_start(0, 3, 48);
    io_max_out = 24;
    pi_traffic(180, qids);
    wait_idle();
    pi_expect_all_done("random mix");
    for (int q = 1; q <= 3; q++) begin
      delete_sq(q, c);
      expect_status(c, StOk, "Delete SQ");
    end
  endtask

  // ---------------------------------------------------------------------------
  // FORMAT TABLE
  // ---------------------------------------------------------------------------
  // A command without data, opcode and NSID given
  function automatic tb_cmd pi_nodata(logic [7:0] opc, logic [31:0] nsid, logic [31:0] cdw12 = 0,
                                      logic [31:0] cdw14 = 0, logic [63:0] mptr = 0);
    tb_cmd c;
    c = flush_cmd();
    c.sqe[7:0] = opc;
    c.sqe[32*1+:32] = nsid;
    c.sqe[32*4+:64] = mptr;
    c.sqe[32*10+:64] = {$urandom, $urandom};
    c.sqe[32*12+:32] = cdw12;
    c.sqe[32*14+:32] = cdw14;
    return c;
  endfunction

  task automatic t_pi_table();
    logic [31:0] w[int], id, v;
    tb_cmd c;
    bit err;
    power_on();
    u_fw.rd(ApbId, id, 0);
    if (id[0] != Enterprise) fail($sformatf("ApbId %h", id));

    step("table after rst_ni");
    for (int n = 1; n <= 33; n++) ns_format_check(n, "after rst_ni");

    step("values and reserved bits");
    ns_format(1, 32'hFFFC_CE08 | fmt_word(4096, 128, 3, 1, 1));
    ns_format_check(1, "reserved bits");
    ns_format(2, fmt_word(512, 8, 1, 0, 0));
    ns_format(3, 32'h0000_0100);  // MS 16, nothing else
    ns_format(32, fmt_word(2048, 64, 2, 0, 1));
    for (int n = 1; n <= 32; n++) ns_format_check(n, "written");

    step("refused values");
    ns_format(2, 32'h0000_0111);  // MS 17
    ns_format(2, 32'h0000_01F1);  // MS 31
    ns_format(4, 32'h0000_1001);  // PIT 1 without metadata
    ns_format(4, 32'h0000_3000);  // PIT 3 without metadata, not valid
    ns_format(5, fmt_word(512, 0, 2, 0, 1));
    ns_format(33, fmt_word(512, 8, 1, 0, 1));  // past the table
    for (int n = 1; n <= 33; n++) ns_format_check(n, "after refusals");

    step("byte strobes");
    ns_format(3, 32'h0000_00F0, 4'b0001);  // MS 16 + 15
    ns_format(3, 32'h0000_0010, 4'b0001);  // MS 17
    ns_format(3, 32'h0000_3000, 4'b0010);  // PIT 3 with MS 16
    ns_format(3, 32'h0003_0000, 4'b0100);  // PIF and EXT
    ns_format(3, 32'hFFFF_FFFF, 4'b0000);
    ns_format(3, 32'h0000_0001, 4'b0001);  // MS 0 with PIT 3
    ns_format(6, 32'h0000_1000, 4'b0010);  // PIT 1 on an empty entry
    ns_format(6, 32'h0000_1080, 4'b0011);
    ns_format(6, 32'h0000_0000, 4'b0001);  // MS 0 under PIT 1
    ns_format(7, 32'h0000_0100, 4'b0010);  // MS 16 through byte 1 alone
    ns_format(7, 32'h0000_00F0, 4'b0001);
    for (int n = 1; n <= 33; n++) ns_format_check(n, "after strobes");

    if (PiEn) begin
      step("kept across a controller reset");
      ctrl_enable(0, 6, 4, 8);
      ctrl_disable();
      for (int n = 1; n <= 32; n++) ns_format_check(n, "after a controller reset");
    end

    step("cleared by rst_ni");
    fw_run = 0;
    apply_reset();
    fw_run = 1;
    repeat (4) @(posedge clk_i);
    for (int n = 1; n <= 32; n++) ns_format_check(n, "after a second rst_ni");

    // Which commands resolve a format, checked on be_cmd by the FTL model
    step("resolution");
    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);
    pi_std_table(w);
    pi_program(w);
    for (int n = 0; n <= 17; n++) begin
      tb_pi_shape_t s;
      logic [7:0] opcs[3] = '{NvmRead, NvmWrite, NvmCompare};
      foreach (opcs[i]) begin
        s = pi_shape(opcs[i], n, 0);
        pi_io(sqs[1], s, c);
        wait_cmd(c);
      end
    end
    foreach (w[n]) begin
      logic [7:0] opcs[4] = '{NvmFlush, NvmWriteZeroes, NvmVerify, NvmWriteUncor};
      foreach (opcs[i]) begin
        c = pi_nodata(opcs[i], n, 32'h1C00_0000);
        if (chance(50)) c.sqe[32*14+:32] = c.sqe[32*10+:32];
        pi_nodata_run($sformatf("opcode %h on NSID %0d", opcs[i], n), sqs[1], c, StOk, 1);
      end
    end
    foreach (w[n]) begin
      logic [31:0] nsids[3] = '{32'hFFFF_FFFF, 32'd33, 32'd0};
      foreach (nsids[i]) begin
        tb_pi_shape_t s;
        s = pi_shape(NvmRead, 0, 1);
        s.nsid = nsids[i];
        pi_io(sqs[1], s, c);
        wait_cmd(c);
      end
    end

    step("rewrite and clear");
    ns_format(2, fmt_word(2048, 16, 2, 1, 0));
    ns_format(2, 32'h0);
    ns_format_check(2, "cleared");
    pi_io(sqs[1], pi_shape(NvmWrite, 2, 3), c);
    wait_cmd(c);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS, ESCAPES AND INSERTS
  // ---------------------------------------------------------------------------
  // One command with a fault plan and a split, its final status against the test's own reading
  task automatic pi_case(input string what, input tb_sq q, input tb_pi_shape_t s, input int unsigned split[$],
                         input int unsigned faults[int], input int unsigned escapes[int], input tb_status_t want[$],
                         output tb_cmd c);
    bit ok;
    c = pi_new(q, s);
    c.pi.fault = faults;
    c.pi.escape = escapes;
    c.split_blocks = split;
    pi_submit(q, c);
    wait_cmd(c);
    ok = 0;
    foreach (want[i]) if (c.status == want[i]) ok = 1;
    if (!ok) fail($sformatf("%s: status %s, expected %s", what, st_str(c.status), st_str(want[0])));
    note($sformatf("%s: %s", what, st_str(c.status)));
  endtask

  function automatic tb_status_t pi_st(logic [7:0] sc);
    return st(SctMediaError, sc);
  endfunction

  task automatic t_pi_checks();
    tb_cmd c;
    tb_pi_shape_t s;
    int unsigned none[int], f[int], e[int];
    logic [7:0] opcs[3] = '{NvmRead, NvmWrite, NvmCompare};
    logic [7:0] scs[3] = '{ScGuardCheck, ScAppTagCheck, ScRefTagCheck};
    int unsigned kinds[3] = '{PiFaultGuard, PiFaultApp, PiFaultRef};
    int unsigned nsids[3] = '{1, 12, 5};  // 512+8 extended, 1024+64 separate PI first, 1024+128 PI last
    int unsigned pract_nsids[5] = '{1, 12, 5, 3, 4};  // and types 2 and 3
    pi_start(0, 2, 32);

    // Each check at the first, a middle and the last block of the middle request of three
    foreach (opcs[o]) foreach (kinds[k]) for (int pos = 0; pos < 3; pos++) begin
      int unsigned blk;
      blk = 4 + ((pos == 0) ? 0 : (pos == 1) ? urange(1, 2) : 3);
      s = pi_shape(opcs[o], nsids[(o + k + pos) % 3], 11);
      s.lbatm = 16'hF0F0;
      s.psdt = (SglEn && chance(40)) ? PsdtSglBuf : PsdtPrp;
      f.delete();
      f[blk] = kinds[k];
      pi_case($sformatf("opcode %h fault %0d at block %0d", opcs[o], kinds[k], blk), sqs[1 + pos % 2], s,
              '{4, 4, 4}, f, none, '{pi_st(scs[k])}, c);
    end

    // The first failing block decides, and guard comes before application and reference tags
    step("order of checks");
    foreach (opcs[o]) begin
      s = pi_shape(opcs[o], 3, 7);
      s.lbatm = 16'h00FF;
      f.delete();
      f[2] = PiFaultApp;
      f[3] = PiFaultGuard;
      pi_case("application tag at block 2 before guard at 3", sqs[1], s, '{8}, f, none, '{pi_st(ScAppTagCheck)}, c);
      f.delete();
      f[5] = PiFaultGuard | PiFaultApp | PiFaultRef;
      pi_case("all three on one block", sqs[1], s, '{8}, f, none, '{pi_st(ScGuardCheck)}, c);
      f.delete();
      f[6] = PiFaultApp | PiFaultRef;
      pi_case("application and reference tag", sqs[1], s, '{8}, f, none, '{pi_st(ScAppTagCheck)}, c);
      f.delete();
      f[1] = PiFaultRef;
      f[6] = PiFaultGuard;
      pi_case("two requests failing", sqs[1], s, '{4, 4}, f, none, '{pi_st(ScRefTagCheck), pi_st(ScGuardCheck)}, c);
    end

    // A check whose PRCHK bit is clear lets its fault through
    step("PRCHK bits");
    foreach (opcs[o]) foreach (kinds[k]) begin
      s = pi_shape(opcs[o], 1, 3);
      s.prchk = 3'b111 & ~(3'b100 >> k);
      f.delete();
      f[2] = kinds[k];
      pi_case($sformatf("fault %0d with PRCHK %b", kinds[k], s.prchk), sqs[2], s, '{}, f, none, '{StOk}, c);
      s.prchk = 3'b100 >> k;
      pi_case($sformatf("fault %0d with PRCHK %b", kinds[k], s.prchk), sqs[2], s, '{}, f, none,
              '{pi_st(scs[k])}, c);
    end

    // Reference tags of a command whose ILBRT wraps past FFFFFFFFh
    step("reference tag wrap");
    foreach (opcs[o]) for (int t = 0; t < 2; t++) begin
      tb_status_t want;
      s = pi_shape(opcs[o], (t == 0) ? 1 : 3, 7);
      s.pract = o == 1 && t == 1;
      c = pi_new(sqs[1], s);
      c.lba = {16'h0, 16'(urange(1, 16'hFFFF)), 32'hFFFF_FFFC};
      c.sqe[32*10+:64] = c.lba;
      c.pi.ilbrt = c.lba[31:0];
      c.sqe[32*14+:32] = c.pi.ilbrt;
      c.pi.dseed = c.to_host ? seed_read(c.lba) : seed_write(c.lba);
      c.pi.mseed = c.pi.dseed ^ 64'h4D45_5441;
      if (t == 0) c.pi.fault[6] = PiFaultRef;
      pi_submit(sqs[1], c);
      wait_cmd(c);
      want = (t == 0) ? pi_st(ScRefTagCheck) : StOk;
      if (c.status != want) fail($sformatf("reference tag wrap, opcode %h: status %s, expected %s", opcs[o],
                                           st_str(c.status), st_str(want)));
    end

    // Masked-out application tag bits never fail, and LBATM 0 checks nothing
    step("application tag mask");
    s = pi_shape(NvmRead, 2, 3);
    s.prchk = 3'b010;
    s.lbatm = 16'h0;
    f.delete();
    f[1] = PiFaultApp;
    pi_case("LBATM 0", sqs[1], s, '{}, f, none, '{StOk}, c);
    s.lbatm = 16'h8001;
    pi_case("LBATM 8001h", sqs[1], s, '{}, f, none, '{pi_st(ScAppTagCheck)}, c);

    // Type 3 never compares the reference tag
    step("type 3 reference tag");
    foreach (opcs[o]) begin
      s = pi_shape(opcs[o], 4, 5);
      f.delete();
      f[3] = PiFaultRef;
      pi_case("type 3 reference tag fault", sqs[1], s, '{}, f, none, '{StOk}, c);
    end

    // Escapes, by PI type, each hiding a guard fault, and the values that are no escape
    step("escapes");
    foreach (opcs[o]) begin
      int unsigned t1, t2, t3;
      t1 = 1;
      t2 = 3;
      t3 = 4;
      f.delete();
      f[2] = PiFaultGuard;
      e.delete();
      e[2] = PiEscApp;
      pi_case("type 1 application tag FFFFh", sqs[1], pi_shape(opcs[o], t1, 3), '{}, f, e, '{StOk}, c);
      pi_case("type 2 application tag FFFFh", sqs[1], pi_shape(opcs[o], t2, 3), '{}, f, e, '{StOk}, c);
      pi_case("type 3 application tag FFFFh alone", sqs[1], pi_shape(opcs[o], t3, 3), '{}, f, e,
              '{pi_st(ScGuardCheck)}, c);
      e[2] = PiEscBoth;
      pi_case("type 3 both tags all ones", sqs[1], pi_shape(opcs[o], t3, 3), '{}, f, e, '{StOk}, c);
      pi_case("type 1 both tags all ones", sqs[1], pi_shape(opcs[o], t1, 3), '{}, f, e, '{StOk}, c);
      e[2] = PiEscRef;
      pi_case("type 1 reference tag FFFFFFFFh alone", sqs[1], pi_shape(opcs[o], t1, 3), '{}, f, e,
              '{pi_st(ScGuardCheck)}, c);
      f.delete();
      pi_case("type 2 reference tag FFFFFFFFh alone", sqs[1], pi_shape(opcs[o], t2, 3), '{}, f, e,
              '{pi_st(ScRefTagCheck)}, c);
      pi_case("type 3 reference tag FFFFFFFFh alone", sqs[1], pi_shape(opcs[o], t3, 3), '{}, f, e, '{StOk}, c);
      f[2] = PiFaultGuard;
      e[2] = PiEscApp;
      e[3] = PiEscApp;
      f[3] = PiFaultGuard;
      e[1] = PiEscApp;
      pi_case("type 2 escapes in a row", sqs[1], pi_shape(opcs[o], t2, 3), '{}, f, e, '{StOk}, c);
    end

    // With PRACT a write gets its PI inserted whatever the host sent. A read is checked, and
    // with 8 bytes of metadata its PI is not transferred.
    step("PRACT");
    foreach (pract_nsids[i]) foreach (opcs[o]) begin
      s = pi_shape(opcs[o], pract_nsids[i], 6);
      s.pract = 1;
      f.delete();
      f[1] = PiFaultGuard | PiFaultApp | PiFaultRef;
      pi_case($sformatf("PRACT, NSID %0d opcode %h", pract_nsids[i], opcs[o]), sqs[2], s, '{3, 4}, f, none,
              '{(opcs[o] == NvmRead) ? pi_st(ScGuardCheck) : StOk}, c);
      s.prchk = 3'b000;
      pi_case($sformatf("PRACT without PRCHK, NSID %0d opcode %h", pract_nsids[i], opcs[o]), sqs[2], s, '{}, f,
              none, '{StOk}, c);
    end
    foreach (opcs[o]) begin
      s = pi_shape(opcs[o], 2, 2);  // 4096+8 separate, no metadata moved
      s.pract = 1;
      s.mptr_low = 3;
      pi_case("PRACT with 8 bytes of separate metadata", sqs[1], s, '{}, none, none, '{StOk}, c);
      s = pi_shape(opcs[o], 10, 5);  // 2048+8 separate type 3
      s.pract = 1;
      s.psdt = SglEn ? PsdtSglSeg : PsdtPrp;
      pi_case("PRACT with 8 bytes of metadata, type 3", sqs[1], s, '{}, none, none, '{StOk}, c);
    end

    // AXI error on the separate metadata run
    step("AXI error on metadata");
    foreach (opcs[o]) begin
      s = pi_shape(opcs[o], 6, 3);  // 4096+128 separate
      c = pi_new(sqs[1], s);
      c.data_err_ok = 1;
      c.ok_status.delete();
      c.ok_status.push_back(st(SctGeneric, ScDataXferError));
      pi_submit(sqs[1], c, 0);
      mem.set_err(c.meta_addr + 200, 1, 1);
      ring_sq(sqs[1]);
      wait_cmd(c);
      mem.set_err(c.meta_addr + 200, 1, 0);
      if (c.status != st(SctGeneric, ScDataXferError))
        fail($sformatf("AXI error on metadata: status %s", st_str(c.status)));
    end
    wait_idle();
    pi_expect_all_done("checks");
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH CHECKS 5 AND 6
  // ---------------------------------------------------------------------------
  // A command without data gets its expectation from the same dispatch rules
  task automatic pi_nodata_run(input string what, input tb_sq q, input tb_cmd c, input tb_status_t want,
                               input bit model_decides = 0);
    tb_status_t ds;
    ds = pi_dispatch_status(q.qid, c.sqe);
    if (model_decides) want = ds;
    if (ds != StOk) begin
      c.kind = KindDispatchFail;
      c.pi_why = c.sqe[7:0];
      c.ok_status.delete();
      c.ok_status.push_back(ds);
    end
    submit(q, c);
    wait_cmd(c);
    if (c.status != want) fail($sformatf("%s: status %s, expected %s", what, st_str(c.status), st_str(want)));
  endtask

  task automatic t_pi_dispatch();
    tb_cmd c;
    tb_pi_shape_t s;
    int unsigned none[int];
    logic [7:0] opcs[3] = '{NvmRead, NvmWrite, NvmCompare};
    tb_status_t bad_pi, bad_field;
    pi_start(0, 2, 32);
    ns_format(20, fmt_word(512, 8, 1, 0, 0));  // type 1, separate, 8 bytes
    ns_format(21, fmt_word(512, 8, 0, 0, 0));  // type 0, separate, 8 bytes
    ns_format(22, fmt_word(512, 8, 1, 0, 0, 0));  // not valid
    bad_pi = PiEn ? st(SctCmdSpecific, ScInvalidProtInfo) : StOk;
    bad_field = PiEn ? st(SctGeneric, ScInvalidField) : StOk;

    // Check 5 on type 1 with the PRCHK reference tag bit and ILBRT unequal to SLBA
    step("check 5");
    foreach (opcs[o]) begin
      int unsigned nsids[4] = '{2, 20, 1, 5};
      foreach (nsids[i]) begin
        s = pi_shape(opcs[o], nsids[i], 1);
        s.ilbrt_bad = 1;
        pi_case("ILBRT unequal to SLBA, type 1", sqs[1], s, '{}, none, none, '{bad_pi}, c);
        s.ilbrt_bad = 0;
        pi_case("ILBRT equal to SLBA, type 1", sqs[1], s, '{}, none, none, '{StOk}, c);
        s.ilbrt_bad = 1;
        s.prchk = 3'b110;
        pi_case("ILBRT unequal, reference tag not checked", sqs[1], s, '{}, none, none, '{StOk}, c);
      end
      s = pi_shape(opcs[o], 3, 1);  // type 2
      s.ilbrt_bad = 1;
      s.prchk = 3'b110;
      pi_case("ILBRT unequal, type 2", sqs[1], s, '{}, none, none, '{StOk}, c);
      s = pi_shape(opcs[o], 22, 1);
      s.ilbrt_bad = 1;
      pi_case("ILBRT unequal, entry not valid", sqs[1], s, '{}, none, none, '{StOk}, c);
      s = pi_shape(opcs[o], 20, 1);
      s.ilbrt_bad = 1;
      s.mptr_low = 2;
      pi_case("checks 5 and 6 both fail", sqs[1], s, '{}, none, none, '{bad_pi}, c);
    end
    foreach (opcs[o]) begin
      logic [7:0] nd[2] = '{NvmWriteZeroes, NvmVerify};
      logic [31:0] slba;
      foreach (nd[i]) begin
        c = pi_nodata(nd[i], 1, 32'h1C00_0003);
        slba = c.sqe[32*10+:32];
        c.sqe[32*14+:32] = slba + 1;
        pi_nodata_run($sformatf("opcode %h, ILBRT unequal", nd[i]), sqs[2], c, bad_pi);
        c = pi_nodata(nd[i], 1, 32'h1C00_0003);
        c.sqe[32*14+:32] = c.sqe[32*10+:32];
        pi_nodata_run($sformatf("opcode %h, ILBRT equal", nd[i]), sqs[2], c, StOk);
        c = pi_nodata(nd[i], 3, 32'h1C00_0003);
        c.sqe[32*14+:32] = ~c.sqe[32*10+:32];
        pi_nodata_run($sformatf("opcode %h on type 2", nd[i]), sqs[2], c, StOk);
        c = pi_nodata(nd[i], 20, 32'h1800_0003);
        c.sqe[32*14+:32] = ~c.sqe[32*10+:32];
        pi_nodata_run($sformatf("opcode %h, reference tag not checked", nd[i]), sqs[2], c, StOk);
        c = pi_nodata(nd[i], 20, 32'h1C00_0003, 0, 64'h1234_5673);
        c.sqe[32*14+:32] = c.sqe[32*10+:32];
        pi_nodata_run($sformatf("opcode %h with MPTR bits 1:0 set", nd[i]), sqs[2], c, StOk);
      end
    end

    // Check 6 on separate metadata that moves through MPTR, with MPTR bits 1:0 set or PSDT 10b
    step("check 6");
    foreach (opcs[o]) begin
      int unsigned nsids[3] = '{2, 7, 21};  // type 1, type 0 with 16 bytes, type 0 with 8 bytes
      foreach (nsids[i]) for (int low = 1; low < 4; low++) begin
        s = pi_shape(opcs[o], nsids[i], 2);
        s.mptr_low = low;
        s.pract = 1;  // ignored on type 0, so metadata still moves there
        s.psdt = (SglEn && low == 2) ? PsdtSglBuf : PsdtPrp;
        pi_case($sformatf("MPTR bits %0d", low), sqs[2], s, '{}, none, none,
                '{(nsids[i] == 2) ? StOk : bad_field}, c);
        s.pract = 0;
        pi_case($sformatf("MPTR bits %0d, PRACT clear", low), sqs[2], s, '{}, none, none, '{bad_field}, c);
      end
      if (SglEn) begin
        s = pi_shape(opcs[o], 12, 2);
        s.psdt = PsdtSglSeg;
        pi_case("PSDT 10b with separate metadata", sqs[2], s, '{}, none, none, '{bad_field}, c);
        s.pract = 1;
        pi_case("PSDT 10b with separate metadata and PRACT", sqs[2], s, '{}, none, none, '{bad_field}, c);
        s = pi_shape(opcs[o], 1, 2);
        s.psdt = PsdtSglSeg;
        s.mptr_low = 1;
        pi_case("PSDT 10b and MPTR bits 1:0 with extended metadata", sqs[2], s, '{}, none, none, '{StOk}, c);
        s = pi_shape(opcs[o], 2, 2);
        s.psdt = PsdtSglSeg;
        s.pract = 1;
        pi_case("PSDT 10b with PRACT and 8 bytes", sqs[2], s, '{}, none, none, '{StOk}, c);
        s = pi_shape(opcs[o], 8, 2);
        s.psdt = PsdtSglSeg;
        s.mptr_low = 3;
        pi_case("PSDT 10b without metadata", sqs[2], s, '{}, none, none, '{StOk}, c);
      end
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // COMMANDS THAT RESOLVE NO FORMAT
  // ---------------------------------------------------------------------------
  // Plain bytes of a command the FTL moves by its own total, such as Dataset Management
  task automatic pi_plain_data(input tb_sq q, input logic [7:0] opc, input int nsid, input int unsigned total,
                               input logic [31:0] cdw10, output tb_cmd c);
    int key;
    logic [63:0] prp1, prp2;
    while (q.space() == 0) @(posedge clk_i);
    key = (q.qid << 16) | q.next_cid;
    c = new();
    c.kind = KindIo;
    c.to_host = opc[1:0] == XferCtrlToHost;
    c.has_data = 1;
    c.total = total;
    c.total_given = 1;
    c.lba = {$urandom, cdw10};
    c.sqe = '0;
    c.sqe[7:0] = opc;
    c.sqe[32*1+:32] = 32'(nsid);
    c.sqe[32*4+:64] = {32'h0000_0BAD, $urandom} & ~64'h3;  // never granted
    c.sqe[32*10+:64] = c.lba;
    c.sqe[32*11+:32] = 32'h4;  // deallocate, for Dataset Management
    c.lba = c.sqe[32*10+:64];
    pi_prp(c, total, 4 * urange(0, 1023), 0, key, prp1, prp2);
    c.sqe[32*6+:64] = prp1;
    c.sqe[32*8+:64] = prp2;
    foreach (c.seg_addr[i]) begin
      mem.grant(c.seg_addr[i], c.seg_len[i], RgnData, key, !c.to_host, c.to_host);
      if (!c.to_host) mem.fill_pat(c.seg_addr[i], c.seg_len[i], seed_write(c.lba), data_offset(c, i));
    end
    c.ok_status.push_back(StOk);
    submit(q, c);
    if (c.key() != key) fail("tb: CID changed between data placement and submit");
  endtask

  task automatic pi_identify(int nsid, int unsigned cns);
    tb_cmd c;
    longint unsigned a;
    a = mem.alloc(4096, page_bytes());
    c = admin_cmd(AdmIdentify, cns, 0, 0, a, 0);
    c.sqe[32*1+:32] = 32'(nsid);
    c.sqe[32*4+:64] = 64'h0000_0BAD_0000_1000;
    c.seg_addr.push_back(a);
    c.seg_len.push_back(4096);
    mem.grant(a, 4096, RgnData, 0, 0, 1);
    c.alloc_base.push_back(a);
    c.alloc_len.push_back(4096);
    run_admin(c);
    expect_status(c, StOk, $sformatf("Identify of NSID %0d", nsid));
  endtask

  task automatic t_pi_no_format();
    tb_cmd c, cmds[$];
    pi_start(0, 2, 32);
    foreach (pi_nsids[i]) begin
      int nsid;
      int unsigned nr;
      nsid = pi_nsids[i];
      step($sformatf("NSID %0d, %s", nsid, fmt_str(ns_fmt_of(nsid))));
      nr = urange(0, 7);
      pi_plain_data(sqs[1], NvmDatasetMgmt, nsid, 16 * (nr + 1), nr, c);
      cmds.push_back(c);
      pi_plain_data(sqs[2], 8'h81, nsid, 4 * urange(1, 700), $urandom, c);
      cmds.push_back(c);
      pi_plain_data(sqs[1], 8'h82, nsid, 4 * urange(1, 700), $urandom, c);
      cmds.push_back(c);
      c = pi_nodata(NvmFlush, nsid);
      submit(sqs[2], c);
      cmds.push_back(c);
      pi_identify(nsid, (i % 2 == 0) ? 0 : 1);
    end
    foreach (cmds[i]) wait_cmd(cmds[i]);
    wait_idle();
    pi_expect_all_done("commands without a format");
  endtask

  // ---------------------------------------------------------------------------
  // HOST BYTES ACROSS PAGES, AND THE HOST TOTAL
  // ---------------------------------------------------------------------------
  task automatic t_pi_host_pages();
    tb_cmd c;
    tb_pi_shape_t s;
    int unsigned none[int];
    logic [7:0] opcs[3] = '{NvmRead, NvmWrite, NvmCompare};
    pi_start(0, 2, 32);
    foreach (opcs[o]) begin
      step($sformatf("opcode %h", opcs[o]));

      // 8,192 data bytes in two pages are 8,320 host bytes in three, so PRP2 is a list
      s = pi_shape(opcs[o], 1, 15);
      pi_case("512+8 extended, 16 blocks", sqs[1], s, '{}, none, none, '{StOk}, c);
      s.list_off = page_bytes() - 8;
      pi_case("512+8 extended, 16 blocks, list at the page end", sqs[1], s, '{}, none, none, '{StOk}, c);

      // Data fits the first page, host bytes need PRP2
      s = pi_shape(opcs[o], 1, 6);
      s.off1 = 512;
      pi_case("512+8 extended, 7 blocks from offset 512", sqs[1], s, '{}, none, none, '{StOk}, c);

      // One 4 KiB block takes a second page with its metadata
      s = pi_shape(opcs[o], 14, 0);
      pi_case("4096+64 extended, one block", sqs[2], s, '{}, none, none, '{StOk}, c);
      s = pi_shape(opcs[o], 14, 1);
      pi_case("4096+64 extended, two blocks", sqs[2], s, '{}, none, none, '{StOk}, c);
      s = pi_shape(opcs[o], 16, 6);
      s.off1 = 4 * urange(1, 1000);
      pi_case("2048+40 extended, 7 blocks", sqs[2], s, '{}, none, none, '{StOk}, c);

      // With PRACT and 8 bytes the host holds data only, so PRP2 is a page
      s = pi_shape(opcs[o], 1, 15);
      s.pract = 1;
      pi_case("512+8 extended with PRACT, 16 blocks", sqs[1], s, '{}, none, none, '{StOk}, c);

      // The same with SGLs
      if (SglEn) begin
        s = pi_shape(opcs[o], 1, 15);
        s.psdt = PsdtSglBuf;
        pi_case("512+8 extended, 16 blocks, SGL", sqs[1], s, '{}, none, none, '{StOk}, c);
        s = pi_shape(opcs[o], 14, 1);
        s.psdt = PsdtSglSeg;
        pi_case("4096+64 extended, two blocks, SGL", sqs[2], s, '{}, none, none, '{StOk}, c);
      end

      // An SGL that describes the data bytes alone ends before the metadata of the last blocks
      if (SglEn) begin
        s = pi_shape(opcs[o], 1, 15);
        s.psdt = PsdtSglBuf;
        c = pi_new(sqs[1], s);
        c.sgl_bytes = 16 * 512;
        c.data_err_ok = 1;
        c.xfer_ok.push_back(st(SctGeneric, ScDataSglLenInvalid));
        c.ok_status.delete();
        c.ok_status.push_back(st(SctGeneric, ScDataSglLenInvalid));
        pi_submit(sqs[1], c);
        wait_cmd(c);
        if (c.status != st(SctGeneric, ScDataSglLenInvalid))
          fail($sformatf("SGL of the data bytes alone: status %s", st_str(c.status)));
        s.pract = 1;
        pi_case("SGL with PRACT, which moves no metadata", sqs[1], s, '{}, none, none, '{StOk}, c);
      end

      // 504 blocks of 512+8 are 262,080 host bytes, inside 256 KiB
      s = pi_shape(opcs[o], 1, 503);
      s.psdt = (SglEn && o == 1) ? PsdtSglBuf : PsdtPrp;
      pi_case("512+8 extended, 504 blocks", sqs[1], s, '{}, none, none, '{StOk}, c);
    end
    wait_idle();
    pi_expect_all_done("host pages");

    // 512 blocks of 512+8 are 266,240 host bytes, so the first DATA request is a violation
    pi_violation("host total over 256 KiB", 1, 511, 512 * 512, 0, 512, 0, 5);
  endtask

  // A DATA request that breaks a rule of commands with metadata gets DoneReject, EvtProtocol
  // with its cause and the fatal state. The controller reset after it keeps the formats.
  task automatic pi_violation(input string what, input int nsid, input int unsigned nlb, input int unsigned total,
                              input int unsigned offset, input int unsigned length, input int unsigned buf_addr,
                              input int unsigned cause);
    tb_cmd c;
    tb_pi_shape_t s;
    hn_be_rsp_t r;
    int tag, gen, e, status;
    longint unsigned t0;
    step(what);
    s = pi_shape(NvmWrite, nsid, nlb);
    c = pi_new(sqs[1], s);
    c.ftl_manual = 1;
    pi_submit(sqs[1], c);
    t0 = cycle;
    while (!u_ftl.tag_of(c, tag, gen) && cycle - t0 < 20000) @(posedge clk_i);
    if (tag < 0) begin
      fail($sformatf("%s: the command did not reach the FTL", what));
      return;
    end
    e = evt_code.size();
    r = data_rsp(tag, gen, 77);
    r.total = 19'(total);
    r.offset = 19'(offset);
    r.length = 19'(length);
    r.buf_addr = 16'(buf_addr);
    u_ftl.expect_done(tag, gen, 77);
    u_ftl.inject_rsp(r);
    wait_done_status(tag, gen, 77, status);
    if (status != DoneReject) fail($sformatf("%s: be_done %0d, expected DoneReject", what, status));
    expect_fatal(what, sqs[2]);
    expect_event(e, EvtProtocol, {4'h0, 4'(cause), 3'b000, 1'b0, 4'(gen), 16'(tag)}, 32'h0F5F_FFFF, what);
    cover_hit($sformatf("pi_violation_cause_%0d", cause));
    recover(what);
    for (int n = 1; n <= 32; n++) ns_format_check(n, what);
    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);
    pair(2, 32);
  endtask

  task automatic t_pi_protocol();
    pi_start(0, 2, 32);
    pi_violation("length not whole blocks", 1, 7, 4096, 0, 256, 0, 4);
    pi_violation("offset not whole blocks", 2, 3, 16384, 2048, 4096, 0, 4);
    pi_violation("total not whole blocks", 3, 1, 3072, 0, 2048, 0, 4);
    pi_violation("buffer bytes past the end", 1, 0, 512, 0, 512, 65536 - 512, 4);
    pi_violation("buffer bytes past the end, separate", 6, 1, 8192, 4096, 4096, 65536 - 4096 - 64, 4);
    pi_violation("host total over 256 KiB", 14, 63, 64 * 4096, 0, 4096, 0, 5);
    pi_violation("host total over 256 KiB, 128-byte metadata", 5, 255, 256 * 1024, 0, 1024, 0, 5);
    pi_traffic(40, '{1, 2});
    wait_idle();
    pi_expect_all_done("protocol");
  endtask

  // ---------------------------------------------------------------------------
  // TABLE REWRITTEN UNDER TRAFFIC
  // ---------------------------------------------------------------------------
  // NSID 2 turns between formats whose one-block commands share one host layout, with data
  // from host offset 0, metadata after it or at MPTR, PRP1 on a page and PRP2 the next page.
  logic [31:0] rw_words[4];
  int rw_pending = -1;  // table word being written, -1 for none
  bit rw_feed;
  int unsigned rw_seen[string];
  longint unsigned rw_done_cycle[$];  // APB completion of each table write, and its word
  logic [31:0] rw_done_word[$];
  longint unsigned rw_db_cycle[int];  // tail doorbell W beat of each command, by key

  task automatic rw_feeder(int qids[$]);
    while (rw_feed) begin
      tb_sq q;
      tb_cmd c;
      tb_pi_shape_t s;
      int key;
      while (outstanding.size() >= io_max_out) @(posedge clk_i);
      q = sqs[qids[$urandom%qids.size()]];
      s = pi_shape(chance(50) ? NvmRead : chance(70) ? NvmWrite : NvmCompare, 2, 0);
      s.prchk = 3'(urange(0, 7));
      c = pi_new(q, s);
      if (c.kind != KindIo) fail("rewrite: a command refused at dispatch");
      c.fmt_allowed.delete();
      foreach (rw_words[i]) c.fmt_allowed.push_back(fmt_of_word(rw_words[i]));
      while (q.space() == 0) @(posedge clk_i);
      key = (q.qid << 16) | q.next_cid;
      pi_place(c, key);

      // Released after the doorbell, so any entry from now until be_cmd is allowed
      c.fmt_preset = 0;
      submit(q, c, 0);
      if (rw_pending >= 0) c.fmt_allowed.push_back(fmt_of_word(32'(rw_pending)));
      ring_sq(q);
      rw_db_cycle[c.key()] = sq_db_cycle[q.qid];
      repeat (urange(0, 30)) @(posedge clk_i);
    end
  endtask

  function automatic void rw_allow(logic [31:0] w);
    foreach (outstanding[k]) begin
      tb_cmd c;
      c = outstanding[k];
      if (c.pi_aware && !c.at_ftl && c.sqe[32*1+:32] == 2) c.fmt_allowed.push_back(fmt_of_word(w));
    end
  endfunction

  task automatic t_pi_fmt_rewrite();
    int qids[$] = '{1, 2};
    int unsigned rounds;
    pi_start(0, 2, 64);
    rw_words[0] = fmt_word(512, 0, 0, 0, 0);
    rw_words[1] = fmt_word(4096, 8, 1, 0, 0);
    rw_words[2] = fmt_word(4096, 8, 1, 0, 1);
    rw_words[3] = fmt_word(4096, 0, 0, 0, 0);
    ns_format(2, rw_words[0]);
    io_max_out = 32;
    rw_seen.delete();
    rw_feed = 1;
    fork
      rw_feeder(qids);
    join_none
    rounds = 24;
    for (int unsigned r = 0; r < rounds; r++) begin
      logic [31:0] w;
      repeat (urange(100, 600)) @(posedge clk_i);
      w = rw_words[(r + 1) % 4];
      step($sformatf("NSID 2 to %s", fmt_str(fmt_of_word(w))));
      rw_pending = int'(w);
      rw_allow(w);
      ns_format(2, w);
      rw_done_cycle.push_back(u_fw.apb_done_cycle);
      rw_done_word.push_back(w);
      rw_pending = -1;
      note($sformatf("NSID 2 is %s from here", fmt_str(fmt_of_word(w))));
    end
    rw_feed = 0;
    wait_idle();
    pi_expect_all_done("format rewrite");
    foreach (rw_words[i]) if (!rw_seen.exists(fmt_str(fmt_of_word(rw_words[i]))))
      fail($sformatf("no command took %s", fmt_str(fmt_of_word(rw_words[i]))));
    foreach (rw_seen[n]) note($sformatf("%0d commands under %s", rw_seen[n], n));
  endtask

  // Formats the FTL saw in this test, from its be_cmd
  always @(posedge clk_i) begin
    if (rw_feed && be_cmd_valid && be_cmd_ready && be_cmd.sqe[32*1+:32] == 2) begin
      string n;
      n = fmt_str(be_cmd.fmt);
      rw_seen[n] = rw_seen.exists(n) ? rw_seen[n] + 1 : 1;
      if (outstanding.exists((be_cmd.sqid << 16) | be_cmd.sqe[31:16])) begin
        tb_cmd c;
        c = outstanding[(be_cmd.sqid<<16)|be_cmd.sqe[31:16]];
        if (c.fmt_allowed.size() > 1 && c.fmt_allowed[0] != c.fmt_allowed[c.fmt_allowed.size()-1])
          cover_hit((be_cmd.fmt == c.fmt_allowed[0]) ? "pi_rewrite_took_entry_at_doorbell" :
                    "pi_rewrite_took_later_entry");

        // A doorbell written after a table write completed sees that write or a later one
        if (rw_db_cycle.exists(c.key())) begin
          int last;
          bit ok;
          last = -1;
          foreach (rw_done_cycle[i]) if (rw_done_cycle[i] < rw_db_cycle[c.key()]) last = i;
          ok = last < 0;
          for (int i = (last < 0) ? 0 : last; i < rw_done_word.size(); i++)
            if (be_cmd.fmt == fmt_of_word(rw_done_word[i])) ok = 1;
          if (rw_pending >= 0 && be_cmd.fmt == fmt_of_word(32'(rw_pending))) ok = 1;
          if (!ok)
            fail($sformatf("SQ %0d CID %0d rung at %0d took %s, older than the table write completed at %0d", c.sqid,
                           c.cid, rw_db_cycle[c.key()], n, rw_done_cycle[last]));
        end
      end
      if ($test$plusargs("RW_TRACE"))
        note($sformatf("be_cmd SQ %0d CID %0d tag %0d opcode %h fmt %s", be_cmd.sqid, be_cmd.sqe[31:16], be_cmd.tag,
                       be_cmd.sqe[7:0], n));
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROLLER RESET WITH BOTH LANES BUSY
  // ---------------------------------------------------------------------------
  task automatic t_pi_reset();
    int qids[$] = '{1, 2};
    logic [31:0] w[int];
    pi_start(0, 2, 64);
    pi_std_table(w);
    pi_nsids = '{1, 2, 3, 5, 6, 9, 14, 16};
    pi_host_max = 24 * 1024;
    pi_fault_pct = 10;
    pi_escape_pct = 0;
    pi_bad_pct = 0;
    ftl_aborted_fails = 0;
    for (int round = 0; round < 4; round++) begin
      longint unsigned t0;
      bit busy;
      io_max_out = 40;
      u_mem.rd_lat_min = (round % 2 == 0) ? 4 : 100;
      u_mem.rd_lat_max = (round % 2 == 0) ? 40 : 300;
      fork
        pi_traffic(60, qids);
      join_none

      // Requests with metadata open in both directions
      t0 = cycle;
      busy = 0;
      while (!busy && cycle - t0 < 60000) begin
        @(posedge clk_i);
        busy = u_ftl.open_md(1) != 0 && u_ftl.open_md(0) != 0;
      end
      if (!busy) fail($sformatf("reset round %0d: requests never open in both directions", round));
      repeat (urange(0, 200)) @(posedge clk_i);
      note($sformatf("reset round %0d: %0d read and %0d write requests open", round, u_ftl.open_md(1),
                     u_ftl.open_md(0)));
      if (u_ftl.open_md(1) != 0 && u_ftl.open_md(0) != 0) cover_hit("pi_reset_both_directions_open");
      disable fork;
      ctrl_disable();
      pi_expect_all_done($sformatf("reset round %0d", round));
      for (int n = 1; n <= 32; n++) ns_format_check(n, "after the controller reset");
      ctrl_enable(0, 6, 4, 8);
      pair(1, 64);
      pair(2, 64);
    end
    u_mem.rd_lat_min = 4;
    u_mem.rd_lat_max = 40;
    pi_traffic(60, qids);
    wait_idle();
    pi_expect_all_done("after the resets");
  endtask

  // ---------------------------------------------------------------------------
  // PRACT AND PRCHK ON NAMESPACES OF PI TYPE 0
  // ---------------------------------------------------------------------------
  task automatic t_pi_type0();
    tb_cmd c;
    tb_pi_shape_t s;
    int unsigned f[int], none[int];
    logic [7:0] opcs[3] = '{NvmRead, NvmWrite, NvmCompare};
    pi_start(0, 2, 32);
    ns_format(20, fmt_word(512, 8, 0, 0, 0));  // separate, 8 bytes
    ns_format(21, fmt_word(4096, 64, 0, 1, 1));  // extended, 64 bytes
    ns_format(22, fmt_word(2048, 128, 0, 0, 0));
    foreach (opcs[o]) begin
      int unsigned nsids[5] = '{7, 11, 20, 21, 22};
      foreach (nsids[i]) begin
        step($sformatf("opcode %h on NSID %0d, %s", opcs[o], nsids[i], fmt_str(ns_fmt_of(nsids[i]))));
        s = pi_shape(opcs[o], nsids[i], urange(0, 6));
        s.pract = 1;
        s.prchk = 3'b111;
        s.ilbrt_bad = 1;
        s.psdt = (SglEn && chance(50)) ? PsdtSglBuf : PsdtPrp;
        f.delete();
        f[0] = PiFaultGuard | PiFaultApp | PiFaultRef;
        pi_case("PRACT and PRCHK on PI type 0", sqs[1 + i % 2], s, '{}, f, none, '{StOk}, c);
        s.pract = 0;
        s.prchk = 3'b101;
        pi_case("PRCHK on PI type 0", sqs[1 + i % 2], s, '{}, f, none, '{StOk}, c);
      end
    end
    wait_idle();
    pi_expect_all_done("type 0");
  endtask

  // ---------------------------------------------------------------------------
  // ABORT AND SQ DELETION WITH REQUESTS IN THE LANES
  // ---------------------------------------------------------------------------
  task automatic pi_load(input tb_sq q, input int unsigned count, output tb_cmd cmds[$]);
    cmds.delete();
    for (int unsigned i = 0; i < count; i++) begin
      tb_pi_shape_t s;
      tb_cmd c;
      int nsid;
      nsid = (i % 3 == 0) ? 2 : (i % 3 == 1) ? 1 : 6;
      s = pi_shape(chance(50) ? NvmRead : NvmWrite, nsid, pi_max_blocks(nsid, 32768) - 1);
      c = pi_new(q, s);
      if (chance(30)) c.pi.fault[urange(0, s.nlb)] = PiFaultGuard;
      pi_submit(q, c);
      cmds.push_back(c);
    end
  endtask

  task automatic t_pi_abort();
    tb_cmd cmds[$], ab, del;
    longint unsigned t0;
    pi_start(0, 3, 64);
    u_mem.rd_lat_min = 60;
    u_mem.rd_lat_max = 200;

    step("Abort of commands with requests open");
    pi_load(sqs[1], 12, cmds);
    t0 = cycle;
    while (u_ftl.open_md(0) + u_ftl.open_md(1) < 6 && cycle - t0 < 40000) @(posedge clk_i);
    if (u_ftl.open_md(0) + u_ftl.open_md(1) != 0) cover_hit("pi_abort_requests_open");
    foreach (cmds[i]) begin
      if (i % 2 == 1) continue;
      cmds[i].abort_target = 1;
      ab = admin_cmd(AdmAbort, {16'(cmds[i].cid), 16'h1});
      run_admin(ab);
    end
    foreach (cmds[i]) wait_cmd(cmds[i]);
    wait_idle();

    step("Delete SQ with requests open");
    pi_load(sqs[2], 12, cmds);
    pi_load(sqs[3], 6, cmds);
    t0 = cycle;
    while (u_ftl.open_md(0) + u_ftl.open_md(1) < 6 && cycle - t0 < 40000) @(posedge clk_i);
    if (u_ftl.open_md(0) + u_ftl.open_md(1) != 0) cover_hit("pi_delete_requests_open");
    delete_sq(2, del);
    expect_status(del, StOk, "Delete SQ 2");
    wait_idle();
    pi_expect_all_done("abort and delete");
  endtask

  // ---------------------------------------------------------------------------
  // MEMORY PAGE SIZE CHANGED BETWEEN RESETS
  // ---------------------------------------------------------------------------
  task automatic t_pi_mps();
    int unsigned mps_seq[4] = '{2, 4, 1, 0};
    int qids[$] = '{1, 2};
    pi_start(0, 2, 48);
    pi_host_max = 40 * 1024;
    io_max_out = 16;
    foreach (mps_seq[i]) begin
      ctrl_disable();
      for (int n = 1; n <= 32; n++) ns_format_check(n, "after the controller reset");
      ctrl_enable(mps_seq[i], 6, 4, 8);
      pair(1, 48);
      pair(2, 48);
      note($sformatf("memory page size %0d KiB", 4 << mps_seq[i]));
      pi_traffic(40, qids);
      wait_idle();
    end
    pi_expect_all_done("page sizes");
  endtask

  // ---------------------------------------------------------------------------
  // 256 KiB WITH 128-BYTE METADATA
  // ---------------------------------------------------------------------------
  task automatic t_pi_big();
    tb_cmd c;
    tb_pi_shape_t s;
    int unsigned f[int], none[int];
    logic [7:0] opcs[2] = '{NvmRead, NvmWrite};
    pi_start(0, 2, 32);
    io_max_out = 4;
    foreach (opcs[o]) begin
      // 64 blocks of 4096+128 separate, 256 KiB of data and 8 KiB of metadata
      s = pi_shape(opcs[o], 6, 63);
      s.psdt = (SglEn && o == 1) ? PsdtSglBuf : PsdtPrp;
      pi_case("4096+128 separate, 256 KiB", sqs[1], s, '{}, none, none, '{StOk}, c);

      // 409 blocks of 512+128 extended, 261,760 host bytes
      ns_format(23, fmt_word(512, 128, 1, 1, 1));
      s = pi_shape(opcs[o], 23, 408);
      s.psdt = (SglEn && o == 0) ? PsdtSglBuf : PsdtPrp;
      f.delete();
      f[400] = PiFaultRef;
      pi_case("512+128 extended, 409 blocks", sqs[2], s, '{}, f, none, '{st(SctMediaError, ScRefTagCheck)}, c);
      s.pract = 1;
      pi_case("512+128 extended, 409 blocks, PRACT", sqs[2], s, '{}, f, none,
              '{(opcs[o] == NvmRead) ? st(SctMediaError, ScRefTagCheck) : StOk}, c);
    end
    wait_idle();
    pi_expect_all_done("256 KiB");
  endtask

  // ---------------------------------------------------------------------------
  // MORE HOST-TO-CONTROLLER REQUESTS WITH A PASS THAN PI SLOTS
  // ---------------------------------------------------------------------------
  // Over 32 one-block requests at once, first with be_done held, then with host reads so slow
  // that most of them wait for their bytes to land
  task automatic t_pi_slots();
    tb_cmd cmds[$], c;
    longint unsigned t0;
    int unsigned peak;
    pi_start(0, 2, 64);
    for (int round = 0; round < 3; round++) begin
      step($sformatf("round %0d, %s", round, (round == 0) ? "be_done held" : "host reads of 300 to 600 cycles"));
      ftl_done_block = round == 0;
      u_mem.rd_lat_min = (round == 0) ? 4 : 300;
      u_mem.rd_lat_max = (round == 0) ? 40 : 600;
      cmds.delete();
      for (int i = 0; i < 14; i++) begin
        tb_pi_shape_t s;
        s = pi_shape((i % 4 == 3) ? NvmRead : (i % 4 == 2) ? NvmCompare : NvmWrite, (i % 2 == 0) ? 1 : 9, 7);
        s.pract = round == 2 && i % 3 == 0;
        c = pi_new(sqs[1+i%2], s);
        c.split_blocks = '{1, 1, 1, 1, 1, 1, 1, 1};
        if (i % 5 == 0) c.pi.fault[urange(0, 7)] = PiFaultGuard;
        pi_submit(sqs[1+i%2], c);
        cmds.push_back(c);
      end
      t0 = cycle;
      peak = 0;
      while (cycle - t0 < 6000) begin
        @(posedge clk_i);
        if (u_ftl.open_md(0) > peak) peak = u_ftl.open_md(0);
      end
      note($sformatf("round %0d: %0d host-to-controller requests open at most", round, peak));
      if (peak > PiSlots) cover_hit("pi_slots_exceeded");
      else fail($sformatf("only %0d host-to-controller requests open, not above %0d", peak, PiSlots));
      ftl_done_block = 0;
      foreach (cmds[i]) wait_cmd(cmds[i]);
    end
    u_mem.rd_lat_min = 4;
    u_mem.rd_lat_max = 40;
    wait_idle();
    pi_expect_all_done("slots");
  endtask

`include "tb_hn_perf_probe.svh"

  // ---------------------------------------------------------------------------
  // PERFORMANCE WITH PROTECTION INFORMATION
  // ---------------------------------------------------------------------------
  // As perf_rand_read, on a 4096+8 type 1 namespace with separate metadata and every check on.
  // The FTL writes each block and its PI into the buffer as it answers.
  task automatic t_perf_pi_rand_read();
    int unsigned nq, depth, count, done0;
    longint unsigned start;
    int qids[$];
    power_on();
    nq = (NumIoQueues >= 64) ? 64 : NumIoQueues;
    depth = 64;
    count = 20000;
    void'($value$plusargs("COUNT=%d", count));
    ctrl_enable(0, 6, 4, 8);
    ns_format(1, fmt_word(4096, 8, 1, 0, 0));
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
      tb_pi_shape_t s;
      tb_cmd c;
      q = sqs[qids[i%nq]];
      while (q.space() == 0) @(posedge clk_i);
      s = pi_shape(NvmRead, 1, 0);
      c = pi_new(q, s);
      c.pi.dseed = 64'h5045_5246;  // one data pattern, so its guard is computed once
      pi_submit(q, c, 0);
      if ((q.tail + q.size - q.db_tail) % q.size >= 4 || q.space() == 0) ring_sq(q);
    end
    foreach (qids[j]) ring_sq(sqs[qids[j]]);
    wait_idle(2_000_000);
    $display("FIGURE pi_rand_read %0.1f cycles per command over %0d commands (target 170)",
             real'(cycle - start) / real'(completed_count - done0), completed_count - done0);
    if (real'(cycle - start) / real'(completed_count - done0) > 170.0) fail("random read target with PI missed");
  endtask

  // Sequential writes of 128 KiB of data a command to a type 1 namespace with 8 bytes of
  // metadata and every check on: 512+8 extended by default, 4096-byte blocks with
  // +LBA_BYTES=4096 and separate metadata with +SEPARATE. The FTL asks for +BLOCKS=N blocks a
  // DATA request (4 by default, or +MD_PIECE buffer bytes), and with +FTL_FULL_BUFFER it may
  // take the whole buffer, which the largest request needs. +NO_PI formats the namespace
  // with PI type 0, so the same metadata moves without a pass.
  function automatic logic [31:0] pi_seq_write_setup(output int unsigned cmd_blocks);
    int unsigned lba_bytes, blocks;
    bit ext, no_pi;
    lba_bytes = 512;
    void'($value$plusargs("LBA_BYTES=%d", lba_bytes));
    ext = !$test$plusargs("SEPARATE");
    no_pi = $test$plusargs("NO_PI");
    blocks = 4;
    void'($value$plusargs("BLOCKS=%d", blocks));
    ftl_md_piece_bytes = blocks * (lba_bytes + 8);
    void'($value$plusargs("MD_PIECE=%d", ftl_md_piece_bytes));
    if ($test$plusargs("FTL_FULL_BUFFER")) begin
      u_ftl.ftl_whole_buffer = 1;
      u_ftl.ftl_lines = BufBytes / BufLineBytes;
    end
    cmd_blocks = 128 * 1024 / lba_bytes;
    note($sformatf("%0d+8 %s%s, DATA requests of %0d blocks, FTL buffer of %0d lines", lba_bytes,
                   ext ? "extended" : "separate", no_pi ? " without PI" : "",
                   ftl_md_piece_bytes / (lba_bytes + 8), u_ftl.ftl_lines));
    return fmt_word(lba_bytes, 8, no_pi ? 0 : 1, 0, ext);
  endfunction

  // One write of cmd_blocks from lba on
  task automatic pi_seq_write_submit(tb_sq q, int unsigned cmd_blocks, longint unsigned lba, output tb_cmd c);
    tb_pi_shape_t s;
    s = pi_shape(NvmWrite, 1, cmd_blocks - 1);
    c = pi_new(q, s);
    c.lba = lba;
    c.sqe[32*10+:64] = lba;
    c.pi.ilbrt = lba[31:0];
    c.sqe[32*14+:32] = lba[31:0];
    c.pi.dseed = 64'h5045_5357;
    c.pi.mseed = 64'h5045_534D;
    pi_submit(q, c);
  endtask

  // As perf_seq_write, over one SQ with the setup above
  task automatic t_perf_pi_seq_write();
    int unsigned count, cmd_blocks;
    logic [31:0] fmt;
    longint unsigned start, beats0, lba;
    real port_use;
    tb_cmd c;
    power_on();
    count = 64;
    void'($value$plusargs("COUNT=%d", count));
    fmt = pi_seq_write_setup(cmd_blocks);
    ctrl_enable(0, 6, 4, 8);
    ns_format(1, fmt);
    pair(1, 128);
    ftl_fast = 1;
    io_max_out = 64;
    lba = 64'h10_0000;
    start = cycle;
    beats0 = r_beats;
    probe_on = 1;
    for (int unsigned i = 0; i < count; i++) begin
      while (outstanding.size() >= io_max_out) @(posedge clk_i);
      pi_seq_write_submit(sqs[1], cmd_blocks, lba, c);
      lba += cmd_blocks;
    end
    wait_idle(2_000_000);
    probe_on = 0;
    probe_report();
    port_use = real'(r_beats - beats0) / real'(cycle - start);
    $display("FIGURE pi_seq_write %0.1f%% of cycles with an R beat (target 90)", 100.0 * port_use);
    if (port_use < 0.9) fail("sequential write target with PI missed");
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  task automatic run_test_pi(string name, output bit found);
    found = 1;
    case (name)
      "pi_table": fork t_pi_table(); join
      "pi_rand_mix": fork t_pi_rand_mix(); join
      "pi_checks": fork t_pi_checks(); join
      "pi_dispatch": fork t_pi_dispatch(); join
      "pi_no_format": fork t_pi_no_format(); join
      "pi_host_pages": fork t_pi_host_pages(); join
      "pi_protocol": fork t_pi_protocol(); join
      "pi_fmt_rewrite": fork t_pi_fmt_rewrite(); join
      "pi_reset": fork t_pi_reset(); join
      "pi_type0": fork t_pi_type0(); join
      "pi_abort": fork t_pi_abort(); join
      "pi_mps": fork t_pi_mps(); join
      "pi_big": fork t_pi_big(); join
      "pi_slots": fork t_pi_slots(); join
      "perf_pi_rand_read": fork t_perf_pi_rand_read(); join
      "perf_pi_seq_write": fork t_perf_pi_seq_write(); join
      default: found = 0;
    endcase
  endtask
