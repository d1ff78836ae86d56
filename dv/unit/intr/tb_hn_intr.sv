// Unit testbench of the interrupt engine with a BAR0 window driver and an MSI-X sink.
`timescale 1ns / 1ps
module tb_hn_intr;
  import hn_pkg::*;

  localparam int NumUsed = 8;  // vectors 0 to 7 take entries
  localparam int CdVector = 5;  // coalescing disabled
  localparam int MaxCycles = 1000000;
  localparam int Prescale = 40;
  localparam int TimerPrescale = 2000;
  localparam int StreamVector = 6;  // offered in every cycle the port is free
  localparam int TimedVector = 7;
  localparam int StreamPrescale = 2;
  localparam int StreamTime = 20;
  localparam int StreamTrials = 12;
  localparam int SweepLate = NumVectors;  // one vector a clock
  localparam int OfferLatency = 8;  // due to offer, as the TIME 0 phase allows
  localparam int PbaWords = (NumVectors + 63) / 64;
  localparam int PartRounds = 3;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  hn_ctrl_t ctrl;
  hn_fw_cfg_t fw_cfg;
  logic vec_cfg_valid;
  hn_vec_cfg_t vec_cfg;
  logic win_req_valid;
  logic win_req_ready;
  hn_win_req_t win_req;
  logic win_rsp_valid;
  hn_win_rsp_t win_rsp;
  hn_fn_t win_fn;
  hn_part_t [NumFunctions-1:0] part;
  hn_fn_cfg_t [NumFunctions-1:0] fn_cfg;
  hn_fn_cfg_t [NumFunctions-1:0] vf_cfg;  // settings of every function but the PF
  logic vinit_valid;
  logic vinit_ready;
  hn_vinit_t vinit;
  logic vinit_busy;
  hn_fn_t msix_fn;
  hn_stamp_t stamp;
  logic irq_valid;
  logic irq_ready;
  hn_irq_req_t irq;
  logic [NumFunctions-1:0] msix_enable;
  logic [NumFunctions-1:0] msix_fmask;
  logic msix_valid;
  logic msix_ready;
  logic [63:0] msix_addr;
  logic [31:0] msix_data;
  logic idle;

  hn_intr dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .fw_cfg_i         (fw_cfg),
      .vec_cfg_valid_i  (vec_cfg_valid),
      .vec_cfg_i        (vec_cfg),
      .part_i           (part),
      .fn_cfg_i         (fn_cfg),
      .vinit_valid_i    (vinit_valid),
      .vinit_ready_o    (vinit_ready),
      .vinit_i          (vinit),
      .vinit_busy_o     (vinit_busy),
      .win_req_valid_i  (win_req_valid),
      .win_req_ready_o  (win_req_ready),
      .win_req_i        (win_req),
      .win_fn_i         (win_fn),
      .win_rsp_valid_o  (win_rsp_valid),
      .win_rsp_o        (win_rsp),
      .stamp_i          (stamp),
      .irq_valid_i      (irq_valid),
      .irq_ready_o      (irq_ready),
      .irq_i            (irq),
      .cfg_msix_enable_i(msix_enable),
      .cfg_msix_mask_i  (msix_fmask),
      .msix_valid_o     (msix_valid),
      .msix_ready_i     (msix_ready),
      .msix_addr_o      (msix_addr),
      .msix_data_o      (msix_data),
      .msix_fn_o        (msix_fn),
      .idle_o           (idle)
  );

  // The PF's coalescing setting is the firmware's one
  always_comb begin
    fn_cfg = vf_cfg;
    fn_cfg[0].coal_thr = fw_cfg.coal_thr;
    fn_cfg[0].coal_time = fw_cfg.coal_time;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // CYCLE STAMP, as the manager port keeps it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp <= '0;
    else stamp <= stamp + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  typedef hn_win_req_t win_op_t;

  typedef struct {
    logic [63:0] rdata;
    bit err;
    bit check;
  } win_exp_t;

  logic [127:0] m_table[NumVectors];
  logic [127:0] m_table_old[NumVectors];  // entry before the last write
  longint m_table_time[NumVectors];
  int m_count[NumVectors];
  bit m_cd[NumVectors];
  bit m_pba_expect[NumVectors];
  int firings[NumVectors];
  int messages[NumVectors];
  int entries_seen[NumVectors];
  int irq_gap;
  bit irq_burst;  // present entries on every cycle
  int max_latency;  // longest entry to message delay seen
  int gap_left;
  int stream_vector;  // -1, or the vector offered whenever the queue is empty
  bit ready_random;
  bit ready_hold;

  // Return and offer cycles for the timeline check. An entry is presented
  // HandOver cycles after its write response unless it asks for another age
  // or return cycle. HandOver is the delay of a host response that finds the
  // manager port's B path empty.
  localparam int HandOver = 3;
  localparam int AgeMost = StampAgeMax;  // oldest entry the engine takes
  bit timeline_on;
  longint return_times[NumVectors][$];
  longint offer_times[NumVectors][$];
  int entry_waits;  // cycles an entry was presented and not taken

  // partition as the model sees it
  int m_first[NumFunctions];
  int m_num[NumFunctions];

  always_comb begin
    for (int f = 0; f < NumFunctions; f++) begin
      part[f] = '0;
      part[f].first_vec = VecW'(m_first[f]);
      part[f].num_vec = PartCountW'(m_num[f]);
    end
  end

  win_op_t win_queue[$];
  hn_fn_t win_fn_queue[$];
  hn_fn_t cur_fn;  // function of the window accesses queued next
  win_exp_t win_expect[$];
  bit win_busy;  // a request is offered, or answers are outstanding
  bit win_offered;
  typedef struct {
    hn_irq_req_t r;
    int          age;  // cycles from its write response to its first cycle on the port
    longint      ret;  // return cycle, or -1 to take it from the age
  } entry_t;

  entry_t irq_queue[$];
  longint irq_return;  // return cycle of the entry on the port
  longint cycle;
  longint last_irq_time[NumVectors];
  longint msg_time[NumVectors];
  int errors;
  bit prev_msix_valid;
  bit prev_msix_take;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  function automatic void model_reset_table();
    for (int v = 0; v < NumVectors; v++) begin
      m_table[v] = {32'h1, 96'h0};
      m_table_old[v] = m_table[v];
      m_table_time[v] = 0;
      m_cd[v] = 1'b0;
    end
  endfunction

  function automatic void model_clear();
    for (int v = 0; v < NumVectors; v++) begin
      m_count[v] = 0;
      m_pba_expect[v] = 1'b0;
    end
  endfunction

  // Owner of a physical vector, or -1
  function automatic int owner(int v);
    for (int f = 0; f < NumFunctions; f++)
    if (v >= m_first[f] && v < m_first[f] + m_num[f]) return f;
    return -1;
  endfunction

  function automatic int coal_thr(int f);
    return (f == 0) ? int'(fw_cfg.coal_thr) : int'(vf_cfg[f].coal_thr);
  endfunction

  function automatic int coal_time(int f);
    return (f == 0) ? int'(fw_cfg.coal_time) : int'(vf_cfg[f].coal_time);
  endfunction

  // A function sees its own vectors from 0. Past its count they read 0 and
  // writes are dropped, past the table they are unmapped.
  function automatic win_exp_t model_window(win_op_t op, int f);
    win_exp_t e;
    int v;
    e.rdata = '0;
    e.err   = 1'b0;
    e.check = 1'b1;
    if (op.addr >= 16'h4000) begin
      int q;
      q = int'(op.addr - 16'h4000) >> 3;
      if (op.addr >= 16'h8000 || q >= PbaWords) e.err = 1'b1;
      else if (!op.we) begin
        for (int i = 0; i < 64; i++)
        if (q * 64 + i < m_num[f]) e.rdata[i] = m_pba_expect[m_first[f]+q*64+i];
      end
    end else begin
      v = int'(op.addr[15:4]);
      if (v >= NumVectors) begin
        e.err = 1'b1;
      end else if (v >= m_num[f]) begin
        e.rdata = '0;
      end else if (op.we) begin
        logic [127:0] n;
        v = m_first[f] + v;
        n = m_table[v];
        for (int b = 0; b < 8; b++) if (op.strb[b]) n[op.addr[3]*64+8*b+:8] = op.wdata[8*b+:8];
        n[1:0] = 2'b00;
        n[127:97] = '0;
        m_table_old[v] = m_table[v];
        m_table[v] = n;
        m_table_time[v] = cycle;
      end else begin
        v = m_first[f] + v;
        e.rdata = op.addr[3] ? m_table[v][127:64] : m_table[v][63:0];
      end
    end
    return e;
  endfunction

  // Without covering, vector 0, coalescing-disabled vectors and TIME 0 make a
  // message due at every entry, and other vectors at every THR + 1 entries.
  // Entries that arrive while a message is due are covered by it, so these
  // counts are exact only when entries are spaced out.
  function automatic void model_entry(hn_irq_req_t r);
    int v;
    int f;
    v = int'(r.vector);
    if (!r.ien) return;
    f = owner(v);
    if (f < 0) begin
      fail($sformatf("entry on vector %0d, which no function holds", v));
      return;
    end
    last_irq_time[v] = irq_return;
    entries_seen[v]++;
    if (v == m_first[f] || m_cd[v] || coal_time(f) == 0) begin
      firings[v]++;
      return;
    end
    m_count[v]++;
    if (m_count[v] > coal_thr(f)) begin
      m_count[v] = 0;
      firings[v]++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE MODEL
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "cycle limit reached");
    if (!rst_n) begin
      win_req_valid <= 1'b0;
      irq_valid <= 1'b0;
      msix_ready <= 1'b0;
      win_busy = 1'b0;
      win_offered = 1'b0;
      prev_msix_valid = 1'b0;
      prev_msix_take = 1'b0;
    end else begin
      // WINDOW DRIVER
      // Half of the requests follow the one before without waiting for its answer.
      if (win_req_valid && win_req_ready) begin
        win_expect.push_back(model_window(win_req, int'(win_fn)));
        win_req_valid <= 1'b0;
        win_offered = 1'b0;
      end
      if (win_rsp_valid) begin
        if (win_expect.size() == 0) fail("window response without a request");
        else begin
          win_exp_t e;
          e = win_expect.pop_front();
          if (win_rsp.err !== e.err)
            fail($sformatf("window err %0d, expected %0d", win_rsp.err, e.err));
          else if (e.check && win_rsp.rdata !== e.rdata)
            fail($sformatf("window read %h, expected %h", win_rsp.rdata, e.rdata));
          else if (!e.check && (win_rsp.rdata & e.rdata) !== e.rdata)
            fail($sformatf("PBA %h lacks pending bits %h", win_rsp.rdata, e.rdata));
        end
      end
      if (!win_offered && win_queue.size() != 0 && (win_expect.size() == 0 || $urandom_range(
              0, 1
          ) == 0)) begin
        win_op_t op;
        op = win_queue.pop_front();
        win_fn <= win_fn_queue.pop_front();
        win_req.we <= op.we;
        win_req.addr <= op.addr;
        win_req.wdata <= op.wdata;
        win_req.strb <= op.strb;
        win_req_valid <= 1'b1;
        win_offered = 1'b1;
      end
      win_busy = win_offered || win_expect.size() != 0;

      // ENTRY DRIVER
      if (irq_valid && irq_ready) begin
        model_entry(irq);
        irq_valid <= 1'b0;
      end
      if (irq_valid && !irq_ready && timeline_on) entry_waits++;
      if (irq_valid && irq_ready) gap_left = irq_gap;
      else if (gap_left > 0) gap_left--;
      if ((!irq_valid || irq_ready) && irq_queue.size() != 0 && gap_left == 0 &&
          (irq_burst || $urandom_range(
              0, 2
          ) != 0)) begin
        entry_t e;
        int age;
        e = irq_queue.pop_front();
        // The entry is first on the port in the next cycle
        irq_return = (e.ret >= 0) ? e.ret : cycle + 1 - e.age;
        age = int'(cycle + 1 - irq_return);
        if (age < 1 || age > AgeMost) fail($sformatf("testbench entry of age %0d", age));
        if (timeline_on && e.r.ien) return_times[e.r.vector].push_back(irq_return);
        irq <= e.r;
        irq.stamp <= stamp + hn_stamp_t'(1 - age);
        irq_valid <= 1'b1;
      end else if ((!irq_valid || irq_ready) && irq_queue.size() == 0 && stream_vector >= 0) begin
        hn_irq_req_t r;
        r = '0;
        r.vector = VecW'(stream_vector);
        r.ien = 1'b1;
        r.stamp = stamp + hn_stamp_t'(1 - HandOver);
        irq_return = cycle + 1 - HandOver;
        irq <= r;
        irq_valid <= 1'b1;
      end

      // MESSAGE SINK
      // A new message must carry the table entry in force when it was
      // presented, or the one just before a write accepted in the last cycles.
      if (msix_valid && (!prev_msix_valid || prev_msix_take)) begin
        int v;
        int f;
        v = int'(msix_data[15:0]);
        f = (v < NumVectors) ? owner(v) : -1;
        if (msix_data[31:16] != 16'hAB00 || v >= NumVectors)
          fail($sformatf("message data %h unknown", msix_data));
        else if (f < 0) fail($sformatf("message of vector %0d, which no function holds", v));
        else begin
          logic [63:0] cur;
          logic [63:0] old;
          cur = {m_table[v][63:2], 2'b00};
          old = {m_table_old[v][63:2], 2'b00};
          if (msix_addr !== cur && !(msix_addr === old && cycle - m_table_time[v] <= 3))
            fail($sformatf("vector %0d message address %h, table has %h", v, msix_addr, cur));
          if (msix_fn !== hn_fn_t'(f))
            fail($sformatf("message of vector %0d names function %0d, owner %0d", v, msix_fn, f));
          if (!msix_enable[f])
            fail($sformatf("message while MSI-X of function %0d is disabled", f));
          if (msix_fmask[f]) fail($sformatf("message while function %0d is masked", f));
          if (m_table[v][96] && cycle - m_table_time[v] > 3)
            fail($sformatf("message of masked vector %0d", v));
          if (!ctrl.post_en) fail("message while post_en is 0");
          messages[v]++;
          msg_time[v] = cycle;
          if (timeline_on) offer_times[v].push_back(cycle);
          if (last_irq_time[v] >= 0 && cycle - last_irq_time[v] > max_latency)
            max_latency = int'(cycle - last_irq_time[v]);
        end
      end
      prev_msix_valid = msix_valid;
      prev_msix_take  = msix_valid && msix_ready;
      msix_ready <= ready_hold ? 1'b0 : ready_random ? ($urandom_range(0, 2) == 0) : 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCES
  // ---------------------------------------------------------------------------
  task automatic settle();
    do
      @(negedge clk);
    while (win_queue.size() != 0 || win_busy || irq_queue.size() != 0 || irq_valid || vinit_busy);
    repeat (4 * NumVectors + 40) @(negedge clk);
  endtask

  task automatic push_window(win_op_t op);
    win_queue.push_back(op);
    win_fn_queue.push_back(cur_fn);
  endtask

  task automatic table_write(int v, int dword, logic [31:0] value);
    win_op_t op;
    op.we = 1'b1;
    op.addr = 16'(v * 16 + (dword / 2) * 8);
    op.wdata = (dword % 2) ? {value, 32'h0} : {32'h0, value};
    op.strb = (dword % 2) ? 8'hF0 : 8'h0F;
    push_window(op);
  endtask

  task automatic window_read(logic [15:0] a);
    win_op_t op;
    op.we = 1'b0;
    op.addr = a;
    op.wdata = '0;
    op.strb = '0;
    push_window(op);
  endtask

  task automatic set_mask(int v, bit m);
    table_write(v, 3, {31'h0, m});
  endtask

  task automatic push_entry(int v, bit ien, int age, longint ret);
    entry_t e;
    e.r = '0;
    e.r.vector = VecW'(v);
    e.r.ien = ien;
    e.age = age;
    e.ret = ret;
    irq_queue.push_back(e);
  endtask

  task automatic entries(int n, bit only_ien);
    for (int i = 0; i < n; i++)
      push_entry($urandom_range(0, NumUsed - 1), only_ien ? 1'b1 : ($urandom_range(0, 4) != 0),
                 HandOver, -1);
  endtask

  task automatic reset_counters();
    for (int v = 0; v < NumVectors; v++) begin
      firings[v] = 0;
      messages[v] = 0;
      entries_seen[v] = 0;
      last_irq_time[v] = -1;
      msg_time[v] = -1;
    end
  endtask

  // Exact: one message per firing. Otherwise no more messages than firings,
  // and every vector that took an entry sent a message after its last one.
  task automatic check_counts(string phase, bit exact);
    for (int v = 0; v < NumUsed; v++) begin
      if (exact && messages[v] != firings[v])
        fail($sformatf(
             "%s: vector %0d sent %0d messages for %0d firings", phase, v, messages[v], firings[v]
             ));
      if (!exact && messages[v] > firings[v])
        fail($sformatf(
             "%s: vector %0d sent %0d messages for %0d firings", phase, v, messages[v], firings[v]
             ));
      if (!exact && firings[v] > 0 && msg_time[v] < last_irq_time[v])
        fail($sformatf(
             "%s: vector %0d has an entry at %0d not covered by a message",
             phase,
             v,
             last_irq_time[v]
             ));
    end
  endtask

  task automatic controller_clear();
    ctrl.clear = 1'b1;
    @(negedge clk);
    ctrl.clear = 1'b0;
    model_clear();
    settle();
  endtask

  task automatic one_entry(int v);
    push_entry(v, 1'b1, HandOver, -1);
  endtask


  // TIMELINE CHECK
  // Replays the return and offer cycles of one vector by the counting rule. An
  // entry returned before an offer is covered by the due message, and one
  // returned in or after the offer cycle counts towards the next. A timer that
  // is stopped leaves the count alone. In sampled cycles an entry returned in
  // cycle c - 1 and a message first offered in cycle m - 1 are seen as c and m.
  task automatic check_timeline(string phase, int v, bit direct, int thr);
    bit due;
    int count;
    int expected;
    int k;
    int spare;  // offers with no entry due
    spare = 0;
    due = 1'b0;
    count = 0;
    expected = 0;
    k = 0;
    for (int i = 0; i < return_times[v].size(); i++) begin
      while (k < offer_times[v].size() && offer_times[v][k] <= return_times[v][i]) begin
        if (!due) spare++;
        due = 1'b0;
        k++;
      end
      if (!due) begin
        count++;
        if (direct || count > thr) begin
          due   = 1'b1;
          count = 0;
          expected++;
        end
      end
    end
    while (k < offer_times[v].size()) begin
      if (!due) spare++;
      due = 1'b0;
      k++;
    end
    if (spare != 0)
      fail($sformatf("%s: vector %0d offered %0d messages with no entry due", phase, v, spare));
    if (due) fail($sformatf("%s: vector %0d has a due message that was not offered", phase, v));
    if (offer_times[v].size() != expected)
      fail($sformatf(
           "%s: vector %0d sent %0d messages for %0d entries, %0d expected",
           phase,
           v,
           offer_times[v].size(),
           return_times[v].size(),
           expected
           ));
    $display("%s: vector %0d, %0d entries, %0d messages", phase, v, return_times[v].size(),
             offer_times[v].size());
    if (offer_times[v].size() != expected || spare != 0 || due)
      $display("returns %p\nfirst offers %p", return_times[v], offer_times[v]);
  endtask

  task automatic timeline_start();
    for (int v = 0; v < NumVectors; v++) begin
      return_times[v].delete();
      offer_times[v].delete();
    end
    entry_waits = 0;
    timeline_on = 1'b1;
  endtask

  // Entries on consecutive cycles while a message is due. Vector 0 and the
  // coalescing-disabled vector make one due at each entry, vector 1 at every
  // THR + 1 entries with the timer stopped. Late entries that find no message
  // due must start a new count. In the second pass the message port is ready
  // in about one cycle of three, so due messages queue up behind it.
  task automatic due_bursts();
    int thr;
    thr = 2;
    controller_clear();
    fw_cfg.timer_prescale = '0;
    fw_cfg.coal_thr = 8'(thr);
    fw_cfg.coal_time = 8'd2;
    irq_gap = 0;
    irq_burst = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      string phase;
      phase = (pass == 0) ? "due bursts" : "due bursts, port held";
      ready_random = (pass == 1);
      reset_counters();
      timeline_start();
      repeat (6) one_entry(0);
      settle();
      one_entry(0);
      settle();
      repeat (6) one_entry(CdVector);
      settle();
      repeat (5) one_entry(1);
      settle();
      repeat (2) one_entry(1);
      settle();
      one_entry(1);
      settle();
      for (int round = 0; round < 20; round++) begin
        repeat ($urandom_range(1, 9)) one_entry(0);
        repeat ($urandom_range(1, 9)) one_entry(1);
        repeat ($urandom_range(1, 9)) one_entry(CdVector);
        for (int v = 2; v < NumUsed; v++) if (v != CdVector && $urandom_range(0, 1)) one_entry(v);
        repeat ($urandom_range(0, 12)) @(negedge clk);
      end
      settle();
      timeline_on = 1'b0;
      check_timeline(phase, 0, 1'b1, 0);
      check_timeline(phase, CdVector, 1'b1, 0);
      check_timeline(phase, 1, 1'b0, thr);
      if (entry_waits != 0)
        fail($sformatf("%s: entries waited %0d cycles to be taken", phase, entry_waits));
    end
    ready_random = 1'b0;
    irq_burst = 1'b0;
  endtask

  // ENTRY AGES
  // Entries reach the engine from one to AgeMost cycles after their write
  // responses, in any order of return. An entry returned before a message's
  // first offer cycle is covered by it, and one returned in that cycle or
  // later counts towards the next.
  task automatic quiet();
    do @(negedge clk); while (irq_queue.size() != 0 || irq_valid || !idle || msix_valid);
    repeat (12) @(negedge clk);
  endtask

  // One message of a direct vector, and an entry returned in the cycle before
  // its first offer or in that cycle, presented at each age the engine takes.
  // The first offer is placed from the latency of a lone entry on the idle
  // engine, and a case whose offer comes in another cycle fails.
  task automatic age_edges(int v, string phase);
    int latency;
    int n;
    longint start;
    n = offer_times[v].size();
    one_entry(v);
    start = cycle + 1;
    quiet();
    if (offer_times[v].size() != n + 1) begin
      fail($sformatf("%s: a lone entry of vector %0d gave no single message", phase, v));
      return;
    end
    latency = int'(offer_times[v][n] - start);
    for (int age = 1; age <= AgeMost; age++) begin
      for (int late = 0; late < 2; late++) begin
        longint ret;
        int earlier;
        n = offer_times[v].size();
        earlier = messages[v];
        one_entry(v);
        start = cycle + 1;
        ret   = start + latency - 1 + late;
        while (cycle + 1 < ret + age) @(negedge clk);
        push_entry(v, 1'b1, age, ret);
        quiet();
        if (offer_times[v].size() <= n || offer_times[v][n] != start + latency)
          fail($sformatf(
               "%s: vector %0d first offered out of its cycle, case of age %0d not placed",
               phase,
               v,
               age
               ));
        else if (messages[v] - earlier != 1 + late)
          fail($sformatf(
               "%s: vector %0d, entry of age %0d returned %0d cycles after the first offer: %0d messages, %0d expected",
               phase,
               v,
               age,
               late - 1,
               messages[v] - earlier,
               1 + late
               ));
      end
    end
  endtask

  task automatic entry_age();
    int thr;
    thr = 2;
    fw_cfg.timer_prescale = '0;
    fw_cfg.coal_thr = 8'(thr);
    fw_cfg.coal_time = 8'd2;
    irq_gap = 0;
    irq_burst = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      string phase;
      phase = (pass == 0) ? "entry ages" : "entry ages, port held";
      // counts start from zero in each pass
      controller_clear();
      ready_random = (pass == 1);
      reset_counters();
      timeline_start();
      if (pass == 0) begin
        age_edges(0, phase);
        age_edges(CdVector, phase);
      end

      // Bursts of entries of random ages on a few vectors, so that returns
      // fall on both sides of each first offer and the history holds offers
      // of other vectors
      for (int round = 0; round < 60; round++) begin
        repeat ($urandom_range(1, 6)) push_entry(0, 1'b1, $urandom_range(1, AgeMost), -1);
        repeat ($urandom_range(1, 6)) push_entry(1, 1'b1, $urandom_range(1, AgeMost), -1);
        repeat ($urandom_range(1, 6)) push_entry(CdVector, 1'b1, $urandom_range(1, AgeMost), -1);
        for (int v = 2; v < NumUsed; v++)
        if (v != CdVector && $urandom_range(0, 1))
          push_entry(v, 1'b1, $urandom_range(1, AgeMost), -1);
        if ($urandom_range(0, 3) == 0) push_entry(2, 1'b0, $urandom_range(1, AgeMost), -1);
        repeat ($urandom_range(0, 12)) @(negedge clk);
      end
      settle();
      timeline_on = 1'b0;
      for (int v = 0; v < NumUsed; v++) begin
        return_times[v].sort();
        if (v == 0 || v == CdVector) check_timeline(phase, v, 1'b1, 0);
        else check_timeline(phase, v, 1'b0, thr);
      end
      if (entry_waits != 0)
        fail($sformatf("%s: entries waited %0d cycles to be taken", phase, entry_waits));
    end
    ready_random = 1'b0;
    irq_burst = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // FUNCTIONS
  // ---------------------------------------------------------------------------
  // Commit of one function's vector range. The initializer must take exactly
  // one cycle a vector.
  task automatic commit(int f, int first, int num);
    int busy_cycles;
    m_first[f] = first;
    m_num[f]   = num;
    for (int v = first; v < first + num; v++) begin
      m_table[v] = {32'h1, 96'h0};
      m_table_old[v] = m_table[v];
      m_table_time[v] = cycle;
      m_pba_expect[v] = 1'b0;
      m_cd[v] = 1'b0;
      m_count[v] = 0;
    end
    vinit.fn = hn_fn_t'(f);
    vinit.first = VecW'(first);
    vinit.count = PartCountW'(num);
    vinit_valid = 1'b1;
    while (!vinit_ready) @(negedge clk);
    @(negedge clk);
    vinit_valid = 1'b0;
    busy_cycles = 0;
    while (vinit_busy) begin
      busy_cycles++;
      @(negedge clk);
    end
    if (busy_cycles != num)
      fail($sformatf(
           "initializer of %0d vectors of function %0d ran %0d cycles", num, f, busy_cycles));
  endtask

  // Every function is emptied first, as firmware must before ranges move. Then
  // functions in random order take ranges with random gaps, and some stay empty.
  task automatic random_partition();
    int order[NumFunctions];
    int next;
    int most;
    for (int f = 0; f < NumFunctions; f++) if (m_num[f] != 0) commit(f, 0, 0);
    for (int f = 0; f < NumFunctions; f++) order[f] = f;
    order.shuffle();
    most = 2 * NumVectors / NumFunctions;
    next = $urandom_range(0, 5);
    foreach (order[i]) begin
      int num;
      if ($urandom_range(0, 3) == 0) continue;
      num = $urandom_range(1, most);
      if (next + num > NumVectors) break;
      commit(order[i], next, num);
      next += num + $urandom_range(0, 3);
    end
    if (m_num[0] == 0 && next < NumVectors) commit(0, next, 1);
  endtask

  task automatic program_function(int f, bit unmask);
    cur_fn = hn_fn_t'(f);
    for (int v = 0; v < m_num[f]; v++) begin
      table_write(v, 0, $urandom() & 32'hFFFF_FFFC);
      table_write(v, 1, $urandom());
      table_write(v, 2, {16'hAB00, 16'(m_first[f] + v)});
      if (unmask) set_mask(v, 1'b0);
    end
    cur_fn = '0;
  endtask

  task automatic program_functions(bit unmask);
    for (int f = 0; f < NumFunctions; f++) program_function(f, unmask);
  endtask

  // Reads of the whole table and PBA of every function, one entry and one
  // qword past its count
  task automatic read_functions();
    for (int f = 0; f < NumFunctions; f++) begin
      cur_fn = hn_fn_t'(f);
      for (int v = 0; v <= m_num[f] && v < NumVectors; v++)
      for (int h = 0; h < 2; h++) window_read(16'(v * 16 + h * 8));
      for (int q = 0; q <= (m_num[f] + 63) / 64 && q <= PbaWords; q++)
      window_read(16'h4000 + 16'(8 * q));
    end
    cur_fn = '0;
  endtask

  task automatic read_pba();
    for (int f = 0; f < NumFunctions; f++) begin
      cur_fn = hn_fn_t'(f);
      for (int q = 0; q < PbaWords; q++) window_read(16'h4000 + 16'(8 * q));
    end
    cur_fn = '0;
  endtask

  // Random accesses of random functions, in and past their counts and past the table
  task automatic random_window_ops(int n);
    repeat (n) begin
      int f;
      int v;
      f = $urandom_range(0, NumFunctions - 1);
      cur_fn = hn_fn_t'(f);
      v = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 1023) : $urandom_range(0, m_num[f] + 3);
      case ($urandom_range(
          0, 4
      ))
        0: table_write(v, $urandom_range(0, 3), $urandom());
        1, 2: window_read(16'(v * 16 + $urandom_range(0, 1) * 8));
        3: window_read(16'h4000 + 16'(8 * $urandom_range(0, PbaWords)));
        default: begin
          win_op_t op;
          op.we = 1'b1;
          op.addr = 16'h4000 + 16'(8 * $urandom_range(0, PbaWords));
          op.wdata = {$urandom(), $urandom()};
          op.strb = 8'hFF;
          push_window(op);
        end
      endcase
    end
    cur_fn = '0;
  endtask

  function automatic int random_owned_vector();
    int f;
    do f = $urandom_range(0, NumFunctions - 1); while (m_num[f] == 0);
    return m_first[f] + $urandom_range(0, m_num[f] - 1);
  endfunction

  task automatic check_all_counts(string phase, bit exact);
    for (int v = 0; v < NumVectors; v++) begin
      if (exact && messages[v] != firings[v])
        fail($sformatf(
             "%s: vector %0d sent %0d messages for %0d firings", phase, v, messages[v], firings[v]
             ));
      if (!exact && messages[v] > firings[v])
        fail($sformatf(
             "%s: vector %0d sent %0d messages for %0d firings", phase, v, messages[v], firings[v]
             ));
      if (!exact && firings[v] > 0 && msg_time[v] < last_irq_time[v])
        fail($sformatf("%s: vector %0d has an entry not covered by a message", phase, v));
    end
  endtask

  task automatic set_cd(int v, bit cd);
    vec_cfg.vector = VecW'(v);
    vec_cfg.cd = cd;
    vec_cfg_valid = 1'b1;
    m_cd[v] = cd;
    @(negedge clk);
    vec_cfg_valid = 1'b0;
  endtask

  task automatic random_coalescing(int most_time);
    fw_cfg.coal_thr  = 8'($urandom_range(0, 3));
    fw_cfg.coal_time = 8'($urandom_range(0, most_time));
    for (int f = 1; f < NumFunctions; f++) begin
      vf_cfg[f].coal_thr  = 8'($urandom_range(0, 3));
      vf_cfg[f].coal_time = 8'($urandom_range(0, most_time));
    end
  endtask

  task automatic all_time_zero();
    fw_cfg.coal_time = '0;
    for (int f = 1; f < NumFunctions; f++) vf_cfg[f].coal_time = '0;
  endtask

  // Functions on random partitions: window translation and the count rule,
  // per-function coalescing, enable and mask, and PBA views at unaligned bases.
  task automatic function_rounds();
    for (int round = 0; round < PartRounds; round++) begin
      int closed[NumFunctions];
      msix_enable = '0;
      msix_fmask  = '0;
      controller_clear();
      fw_cfg.timer_prescale = '0;
      random_partition();
      for (int f = 0; f < NumFunctions; f++)
      if (m_num[f] != 0)
        $display(
            "round %0d: function %0d holds vectors %0d to %0d",
            round,
            f,
            m_first[f],
            m_first[f] + m_num[f] - 1
        );
      read_functions();
      random_window_ops(400);
      settle();

      // COALESCING PER FUNCTION, spaced entries and the timer stopped
      program_functions(1'b1);
      settle();
      random_coalescing(5);
      set_cd(random_owned_vector(), 1'b1);
      msix_enable = '1;
      reset_counters();
      irq_gap = 12;
      repeat (300) one_entry(random_owned_vector());
      settle();
      check_all_counts("functions", 1'b1);

      // ENABLE AND MASK PER FUNCTION: closed functions park, the others send
      reset_counters();
      all_time_zero();
      for (int f = 0; f < NumFunctions; f++) begin
        closed[f] = (f == 0) ? round % 3 + 1 : $urandom_range(0, 3);
        msix_enable[f] = (closed[f] != 1);
        msix_fmask[f] = (closed[f] == 2);
        if (closed[f] == 3) begin
          cur_fn = hn_fn_t'(f);
          for (int v = 0; v < m_num[f]; v += 2) set_mask(v, 1'b1);
        end
      end
      cur_fn = '0;
      settle();
      for (int f = 0; f < NumFunctions; f++) begin
        for (int v = m_first[f]; v < m_first[f] + m_num[f]; v++) begin
          if ($urandom_range(0, 2) == 0) continue;
          one_entry(v);
          if (closed[f] == 1 || closed[f] == 2 || (closed[f] == 3 && (v - m_first[f]) % 2 == 0))
            m_pba_expect[v] = 1'b1;
        end
      end
      settle();
      for (int v = 0; v < NumVectors; v++)
      if (messages[v] != (firings[v] != 0 && !m_pba_expect[v]))
        fail($sformatf("vector %0d of function %0d sent %0d messages", v, owner(v), messages[v]));
      read_pba();
      settle();

      // The VFs open first, while the PF stays closed, then the PF opens
      for (int step = 0; step < 2; step++) begin
        for (int f = (step == 0) ? 1 : 0; f < ((step == 0) ? NumFunctions : 1); f++) begin
          msix_enable[f] = 1'b1;
          msix_fmask[f]  = 1'b0;
          if (closed[f] == 3) begin
            cur_fn = hn_fn_t'(f);
            for (int v = 0; v < m_num[f]; v += 2) set_mask(v, 1'b0);
          end
        end
        cur_fn = '0;
        settle();
        for (int v = 0; v < NumVectors; v++) begin
          if (step == 0 && owner(v) == 0 && m_pba_expect[v] && messages[v] != 0)
            fail($sformatf("vector %0d of the closed PF sent a message", v));
          if ((step == 1 || owner(v) != 0) && firings[v] != 0 && messages[v] != 1)
            fail($sformatf("vector %0d sent %0d messages once open", v, messages[v]));
        end
      end
      for (int v = 0; v < NumVectors; v++) m_pba_expect[v] = 1'b0;
      read_pba();
      settle();
    end
  endtask

  // Vectors move from function a to function b. Parked messages, counts and an
  // armed timer of a must not reach b, whose vectors come up masked and zero.
  task automatic move_vectors();
    int a;
    int b;
    int a0;
    int na;
    msix_enable = '1;
    msix_fmask  = '0;
    do a = $urandom_range(0, NumFunctions - 1); while (m_num[a] < 4);
    do b = $urandom_range(0, NumFunctions - 1); while (b == a);
    a0 = m_first[a];
    na = m_num[a];
    $display("moving vectors %0d to %0d from function %0d to %0d", a0, a0 + na - 1, a, b);
    program_functions(1'b1);
    controller_clear();
    fw_cfg.timer_prescale = 16'(Prescale);
    if (a == 0) begin
      fw_cfg.coal_thr  = 8'd3;
      fw_cfg.coal_time = 8'd200;
    end else begin
      vf_cfg[a].coal_thr  = 8'd3;
      vf_cfg[a].coal_time = 8'd200;
    end
    reset_counters();
    irq_gap = 12;
    msix_fmask[a] = 1'b1;
    one_entry(a0);
    for (int i = 0; i < 2; i++) one_entry(a0 + 1);
    for (int i = 0; i < 4; i++) one_entry(a0 + 2);
    settle();
    m_pba_expect[a0]   = 1'b1;
    m_pba_expect[a0+2] = 1'b1;
    if (messages[a0] != 0 || messages[a0+2] != 0) fail("masked function sent a message");
    read_pba();
    settle();

    msix_enable[a] = 1'b0;
    commit(a, 0, 0);
    if (m_num[b] != 0) commit(b, 0, 0);
    commit(b, a0, na);
    msix_enable[a] = 1'b1;
    msix_fmask[a]  = 1'b0;
    read_functions();
    settle();

    // The armed timer of a would end within 200 ticks
    repeat (210 * Prescale) @(negedge clk);
    for (int v = a0; v < a0 + na; v++)
      if (messages[v] != 0) fail($sformatf("vector %0d sent a message after the move", v));
    read_pba();
    settle();

    // An entry of b before it programs its table parks, because its vectors came up masked
    fw_cfg.timer_prescale = '0;
    if (b == 0) begin
      fw_cfg.coal_thr  = 8'd1;
      fw_cfg.coal_time = 8'd5;
    end else begin
      vf_cfg[b].coal_thr  = 8'd1;
      vf_cfg[b].coal_time = 8'd5;
    end
    one_entry(a0);
    settle();
    if (messages[a0] != 0) fail("a masked vector of the new owner sent a message");
    m_pba_expect[a0] = 1'b1;
    read_pba();
    settle();

    // b programs its table, and its counts start from zero
    program_functions(1'b1);
    settle();
    m_pba_expect[a0] = 1'b0;
    if (messages[a0] != 1)
      fail($sformatf("the parked vector of the new owner sent %0d messages", messages[a0]));
    reset_counters();
    one_entry(a0 + 1);
    settle();
    if (messages[a0+1] != 0) fail("a count of the old owner reached the new one");
    for (int i = 0; i < 2; i++) one_entry(a0);
    for (int i = 0; i < 2; i++) one_entry(a0 + 2);
    for (int i = 0; i < 20; i++) one_entry(a0 + $urandom_range(0, na - 1));
    settle();
    check_all_counts("moved", 1'b1);
  endtask

  // A commit that moves the range of c to d while messages of c wait in the
  // engine behind held messages of other functions, and windows are in use.
  // The waiting messages of c must never go out, also once d has opened the
  // vectors and made one of them due again.
  task automatic commit_under_traffic(bit move);
    int c;
    int d;
    int c0;
    int nc;
    do c = $urandom_range(0, NumFunctions - 1); while (m_num[c] == 0);
    d = c;
    for (int f = 0; f < NumFunctions; f++) if (move && m_num[f] == 0) d = f;
    c0 = m_first[c];
    nc = m_num[c];
    $display("commit under traffic: vectors %0d to %0d from function %0d to %0d", c0, c0 + nc - 1,
             c, d);
    msix_enable = '1;
    msix_fmask  = '0;
    all_time_zero();
    program_functions(1'b1);
    settle();
    reset_counters();
    irq_gap = 0;

    ready_hold = 1'b1;
    begin
      int v;
      int w;
      do v = random_owned_vector(); while (owner(v) == c);
      do w = random_owned_vector(); while (owner(w) == c || w == v);
      one_entry(v);
      do @(negedge clk); while (!msix_valid);
      one_entry(w);
    end
    one_entry(c0);
    do @(negedge clk); while (irq_queue.size() != 0 || irq_valid);
    repeat (10) @(negedge clk);
    if (dut.fire_valid !== 1'b1) fail("no message waits behind the held offer");

    for (int i = 0; i < 40; i++) begin
      int f;
      do f = $urandom_range(0, NumFunctions - 1); while (f == c || m_num[f] == 0);
      cur_fn = hn_fn_t'(f);
      window_read(16'($urandom_range(0, m_num[f]) * 16));
      window_read(16'h4000 + 16'(8 * $urandom_range(0, PbaWords - 1)));
    end
    cur_fn = '0;
    repeat (20) @(negedge clk);
    if (d != c) commit(c, 0, 0);
    commit(d, c0, nc);
    firings[c0] = 0;
    last_irq_time[c0] = -1;

    program_function(d, 1'b1);
    while (win_queue.size() != 0 || win_busy) @(negedge clk);
    one_entry(c0);
    do @(negedge clk); while (irq_queue.size() != 0 || irq_valid);
    for (int i = 0; i < 300; i++) begin
      int v;
      do v = random_owned_vector(); while (owner(v) == d);
      one_entry(v);
    end
    repeat (10) @(negedge clk);
    ready_hold   = 1'b0;
    ready_random = 1'b1;
    settle();
    ready_random = 1'b0;
    check_all_counts("commit under traffic", 1'b0);
    if (messages[c0] != 1)
      fail($sformatf("vector %0d of the new owner sent %0d messages for one entry", c0, messages[c0]
           ));
    read_functions();
    settle();
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    ready_random = 1'b0;
    ready_hold = 1'b0;
    win_busy = 1'b0;
    win_offered = 1'b0;
    irq_gap = 0;
    gap_left = 0;
    stream_vector = -1;
    irq_burst = 1'b0;
    timeline_on = 1'b0;
    entry_waits = 0;
    max_latency = 0;
    ctrl = '0;
    fw_cfg = '0;
    fw_cfg.timer_prescale = 16'(Prescale);
    vec_cfg = '0;
    vec_cfg_valid = 1'b0;
    win_req = '0;
    irq = '0;
    irq_return = -1;
    win_req_valid = 1'b0;
    irq_valid = 1'b0;
    msix_enable = 1'b0;
    msix_fmask = 1'b0;
    vf_cfg = '0;
    vinit = '0;
    vinit_valid = 1'b0;
    win_fn = '0;
    cur_fn = '0;
    for (int f = 0; f < NumFunctions; f++) begin
      m_first[f] = 0;
      m_num[f]   = (f == 0) ? NumVectors : 0;
    end
    model_reset_table();
    model_clear();
    reset_counters();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // TABLE AFTER RESET, read in the first cycles while it initializes
    for (int v = 0; v < 3; v++) for (int h = 0; h < 2; h++) window_read(16'(v * 16 + h * 8));
    window_read(16'((NumVectors - 1) * 16 + 8));
    window_read(16'(NumVectors * 16 + 8));
    window_read(16'h4000);
    window_read(16'h4000 + 16'(8 * ((NumVectors + 63) / 64)));
    window_read(16'h8000);
    settle();
    if (!idle) fail("not idle after reset");

    // TABLE SET-UP: unique data per vector, unmasked
    for (int v = 0; v < NumUsed; v++) begin
      table_write(v, 0, $urandom() & 32'hFFFF_FFFC);
      table_write(v, 1, $urandom());
      table_write(v, 2, {16'hAB00, 16'(v)});
      set_mask(v, 1'b0);
    end
    // writes change exactly the strobed bytes
    begin
      win_op_t op;
      op.we = 1'b1;
      op.addr = 16'h0070;
      op.wdata = 64'h1122_3344_5566_7788;
      op.strb = 8'b0110_0001;
      push_window(op);
    end
    for (int v = 0; v < NumUsed; v++) for (int h = 0; h < 2; h++) window_read(16'(v * 16 + h * 8));
    vec_cfg.vector = VecW'(CdVector);
    vec_cfg.cd = 1'b1;
    vec_cfg_valid = 1'b1;
    m_cd[CdVector] = 1'b1;
    @(negedge clk);
    vec_cfg_valid = 1'b0;
    ctrl.post_en  = 1'b1;
    msix_enable   = 1'b1;
    settle();

    if ($test$plusargs("DUE_BURSTS")) begin
      due_bursts();
      if (errors == 0) $display("PASS");
      else $fatal(1, "FAIL with %0d errors", errors);
      $finish;
    end

    if ($test$plusargs("ENTRY_AGE")) begin
      entry_age();
      if (errors == 0) $display("PASS");
      else $fatal(1, "FAIL with %0d errors", errors);
      $finish;
    end

    // COUNT AGGREGATION, spaced entries and a stopped timer: exact counts
    fw_cfg.timer_prescale = '0;
    fw_cfg.coal_thr = 8'd3;
    fw_cfg.coal_time = 8'd5;
    irq_gap = 12;
    entries(300, 1'b0);
    settle();
    check_counts("count", 1'b1);
    $display("count phase: vector 1 fired %0d times, vector 0 %0d, vector %0d %0d", firings[1],
             firings[0], CdVector, firings[CdVector]);

    // BACK-TO-BACK ENTRIES OF ONE VECTOR: every entry is counted
    controller_clear();
    reset_counters();
    irq_gap   = 0;
    irq_burst = 1'b1;
    for (int i = 0; i < 4; i++) one_entry(3);
    settle();
    if (messages[3] != 1)
      fail($sformatf("four back-to-back entries gave %0d messages", messages[3]));
    for (int i = 0; i < 3; i++) one_entry(3);
    settle();
    if (messages[3] != 1) fail("three more entries gave a message before THR + 1");
    one_entry(3);
    settle();
    if (messages[3] != 2) fail($sformatf("the fourth entry gave %0d messages in all", messages[3]));
    irq_burst = 1'b0;

    // ENTRIES COVERED BY A PARKED MESSAGE DO NOT COUNT
    reset_counters();
    set_mask(4, 1'b1);
    settle();
    irq_gap = 12;
    for (int i = 0; i < 8; i++) one_entry(4);
    settle();
    set_mask(4, 1'b0);
    settle();
    if (messages[4] != 1) fail($sformatf("parked vector sent %0d messages on unmask", messages[4]));
    for (int i = 0; i < 3; i++) one_entry(4);
    settle();
    if (messages[4] != 1) fail("covered entries were counted");
    one_entry(4);
    settle();
    if (messages[4] != 2)
      fail($sformatf("count after the parked message gave %0d messages", messages[4]));

    // TIME 0: every spaced entry goes out at once
    reset_counters();
    fw_cfg.coal_time = 8'd0;
    max_latency = 0;
    entries(100, 1'b1);
    settle();
    check_counts("time 0", 1'b1);
    if (max_latency > 8)
      fail($sformatf("entry to message took %0d cycles with TIME 0", max_latency));

    // DENSE ENTRIES WITH BACKPRESSURE: due messages cover later entries
    reset_counters();
    irq_gap = 0;
    ready_random = 1'b1;
    fw_cfg.coal_time = 8'd0;
    entries(600, 1'b1);
    settle();
    check_counts("backpressure", 1'b0);
    ready_random = 1'b0;

    // TABLE WRITES DURING TRAFFIC: messages carry the values in force
    reset_counters();
    entries(400, 1'b1);
    for (int i = 0; i < 60; i++)
    table_write($urandom_range(0, NumUsed - 1), $urandom_range(0, 1), $urandom() & 32'hFFFF_FFFC);
    settle();
    check_counts("table writes", 1'b0);

    // A MESSAGE BEING OFFERED DOES NOT COVER LATER ENTRIES
    reset_counters();
    ready_hold = 1'b1;
    one_entry(2);
    do @(negedge clk); while (!msix_valid);
    // An entry presented within the hand-over returned before the offer
    repeat (HandOver) @(negedge clk);
    one_entry(2);
    one_entry(2);
    settle();
    ready_hold = 1'b0;
    settle();
    if (messages[2] != 2)
      fail($sformatf("entries behind an offered message gave %0d messages", messages[2] - 1));

    // VECTOR MASK: due messages park in the PBA, unmasking sends one each
    reset_counters();
    for (int v = 1; v < 4; v++) set_mask(v, 1'b1);
    settle();
    for (int v = 1; v < 4; v++) begin
      one_entry(v);
      one_entry(v);
      m_pba_expect[v] = 1'b1;
    end
    settle();
    for (int v = 1; v < 4; v++)
    if (messages[v] != 0) fail($sformatf("masked vector %0d sent a message", v));
    window_read(16'h4000);
    settle();
    for (int v = 1; v < 4; v++) begin
      set_mask(v, 1'b0);
      m_pba_expect[v] = 1'b0;
    end
    settle();
    for (int v = 1; v < 4; v++)
    if (messages[v] != 1) fail($sformatf("unmasked vector %0d sent %0d messages", v, messages[v]));
    window_read(16'h4000);
    settle();

    // FUNCTION MASK, THEN MSI-X DISABLED: both park due messages
    for (int pass = 0; pass < 2; pass++) begin
      reset_counters();
      if (pass == 0) msix_fmask = 1'b1;
      else msix_enable = 1'b0;
      entries(20, 1'b1);
      settle();
      for (int v = 0; v < NumUsed; v++) begin
        if (messages[v] != 0) fail("message while the function is masked or MSI-X is disabled");
        m_pba_expect[v] = (firings[v] != 0);
      end
      window_read(16'h4000);
      settle();
      msix_fmask  = 1'b0;
      msix_enable = 1'b1;
      settle();
      for (int v = 0; v < NumUsed; v++) begin
        if (firings[v] != 0 && messages[v] != 1)
          fail($sformatf("vector %0d: %0d messages after the mask cleared", v, messages[v]));
        m_pba_expect[v] = 1'b0;
      end
      window_read(16'h4000);
      settle();
    end

    // TIMER: a lone entry is due on the TIME-th tick. The clear drops counts
    // and timers left by the phases above.
    controller_clear();
    fw_cfg.timer_prescale = 16'(TimerPrescale);
    fw_cfg.coal_thr = 8'd200;
    fw_cfg.coal_time = 8'd3;
    for (int v = 1; v < 5; v++) begin
      reset_counters();
      one_entry(v);
      repeat (4 * TimerPrescale + 4 * NumVectors + 40) @(negedge clk);
      m_count[v] = 0;
      if (messages[v] != 1)
        fail($sformatf("timer of vector %0d sent %0d messages", v, messages[v]));
      else if (msg_time[v] - last_irq_time[v] < 2 * TimerPrescale ||
               msg_time[v] - last_irq_time[v] > 3 * TimerPrescale + 2 * NumVectors + 20)
        fail($sformatf(
             "timer of vector %0d ended after %0d cycles", v, msg_time[v] - last_irq_time[v]));
    end

    // TIMER UNDER AN ENTRY IN EVERY CYCLE
    // Another vector is offered an entry in every cycle, and the timed vector's message must
    // still come within TIME ticks of its entry plus the sweep bound and the offer latency.
    fw_cfg.timer_prescale = 16'(StreamPrescale);
    fw_cfg.coal_thr = 8'd255;
    fw_cfg.coal_time = 8'(StreamTime);
    irq_gap = 0;
    irq_burst = 1'b1;
    begin
      longint latest;
      longint bound;
      longint start;
      longint taken;
      longint spanned;
      latest  = 0;
      taken   = 0;
      spanned = 0;
      bound   = longint'(StreamTime * StreamPrescale + SweepLate + OfferLatency);
      for (int trial = 0; trial < StreamTrials; trial++) begin
        longint delay;
        reset_counters();
        start = cycle;
        stream_vector = StreamVector;
        repeat (17 * trial + $urandom_range(1, 16)) @(negedge clk);
        one_entry(TimedVector);
        do @(negedge clk); while (last_irq_time[TimedVector] < 0);
        while (messages[TimedVector] == 0 &&
               cycle < last_irq_time[TimedVector] + bound + 4 * NumVectors + 100) begin
          @(negedge clk);
        end
        stream_vector = -1;
        delay = msg_time[TimedVector] - last_irq_time[TimedVector];
        if (messages[TimedVector] != 1)
          fail($sformatf("trial %0d: timed vector sent %0d messages", trial, messages[TimedVector]
               ));
        else if (delay > bound || delay < (StreamTime - 1) * StreamPrescale)
          fail($sformatf(
               "trial %0d: timed message %0d clocks after its entry, bound %0d", trial, delay, bound
               ));
        if (messages[TimedVector] == 1 && delay > latest) latest = delay;
        taken += entries_seen[StreamVector];
        spanned += cycle - start;
        settle();
      end
      $display("timer under an entry stream: latest message %0d clocks after its entry, bound %0d",
               latest, bound);
      $display("stream entries taken: %0d in %0d clocks", taken, spanned);
    end
    irq_burst = 1'b0;
    controller_clear();

    // CONTROLLER CLEAR: counts restart, the table stays
    fw_cfg.timer_prescale = '0;
    fw_cfg.coal_time = 8'd5;
    fw_cfg.coal_thr = 8'd3;
    irq_gap = 12;
    reset_counters();
    for (int i = 0; i < 2; i++) one_entry(1);
    settle();
    controller_clear();
    if (!idle) fail("not idle after the clear");
    reset_counters();
    for (int i = 0; i < 4; i++) one_entry(1);
    settle();
    if (messages[1] != 1 || firings[1] != 1)
      fail($sformatf("after the clear vector 1 sent %0d messages", messages[1]));
    for (int v = 0; v < NumUsed; v++) for (int h = 0; h < 2; h++) window_read(16'(v * 16 + h * 8));
    settle();

    // POSTING STOPPED: no message while post_en is 0
    reset_counters();
    ctrl.post_en = 1'b0;
    fw_cfg.coal_time = 8'd0;
    entries(30, 1'b1);
    settle();
    ctrl.post_en = 1'b1;

    if (SriovEn) begin
      function_rounds();
      move_vectors();
      commit_under_traffic(1'b0);
      commit_under_traffic(1'b1);
    end

    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

endmodule
