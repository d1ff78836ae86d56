// Unit testbench of the data read pacing against a model of the pacing rule.
`timescale 1ns / 1ps

module tb_hn_dma_pace;
  import hn_pkg::*;
  import hn_dma_pkg::*;

  localparam int unsigned NumIds = DmaRdIds;
  localparam int unsigned IdW = $clog2(NumIds);
  localparam int unsigned MarginBeats = 128;
  localparam int unsigned LatMod = 8192;
  localparam int unsigned GroupSamples = 16;
  localparam longint unsigned NoLimit = 64'hffff_ffff;

  // The engine times a read a few cycles after its first beat and registers
  // its limit, so its limit may sit this many beats off the model's, and a
  // new limit may take this many cycles to apply.
  localparam int unsigned SlackBeats = 4;
  localparam int unsigned SwitchCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  int unsigned errors = 0;

  function automatic void fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic issue = 1'b0;
  logic [IdW-1:0] issue_id = '0;
  logic [BeatW-1:0] issue_beats_m1 = '0;
  logic beat = 1'b0;
  logic first = 1'b0;
  logic [IdW-1:0] first_id = '0;
  logic open_ok;

  hn_dma_pace #(
      .NumIds(NumIds)
  ) u_pace (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .issue_i         (issue),
      .issue_id_i      (issue_id),
      .issue_beats_m1_i(issue_beats_m1),
      .beat_i          (beat),
      .first_i         (first),
      .first_id_i      (first_id),
      .open_ok_o       (open_ok)
  );

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  int unsigned count = 3000;
  int unsigned lat_min = 533;
  int unsigned lat_max = 533;
  int unsigned idle_pct = 3;
  int unsigned issue_pct = 90;
  int unsigned beats_min = 1;
  int unsigned beats_max = 16;

  // ---------------------------------------------------------------------------
  // HOST AND READS
  // ---------------------------------------------------------------------------
  // An ID issues again two cycles after its last beat at the earliest, as the
  // data mover's free list returns it, so its stamp is read before that.
  bit id_busy[NumIds];
  longint unsigned id_issued[NumIds];
  longint unsigned id_due[NumIds];
  int unsigned id_left[NumIds];
  bit id_started[NumIds];
  longint unsigned id_back[NumIds];  // the cycle from which the ID may issue again

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  longint unsigned open_beats = 0;  // at the start of this cycle
  longint unsigned open_prev = 0;  // at the start of the cycle before
  longint unsigned limit_now = NoLimit;
  longint unsigned limit_old = NoLimit;
  longint unsigned limit_cycle = 0;
  longint unsigned group_sum = 0;
  int unsigned group_count = 0;
  int unsigned samples = 0;
  int unsigned issued = 0;
  int unsigned done = 0;
  int unsigned paced_cycles = 0;
  int unsigned checked_issues = 0;
  int unsigned near_limit = 0;
  bit beat_before = 1'b0;
  bit first_due = 1'b0;
  int unsigned first_due_id = 0;

  function automatic void take_sample(input longint unsigned latency);
    longint unsigned mean;
    samples++;
    group_sum += latency;
    group_count++;
    limit_old   = limit_now;
    limit_cycle = cycle;
    if (samples == 1) limit_now = latency + MarginBeats;
    if (group_count == GroupSamples) begin
      mean = group_sum / GroupSamples;
      limit_now = mean + MarginBeats;
      group_sum = 0;
      group_count = 0;
    end
  endfunction

  // The engine's limit is either the model's or, while a new one takes
  // effect, the one before.
  function automatic bit may_issue(input longint unsigned open);
    bit ok;
    ok = (limit_now == NoLimit) || (open < limit_now + SlackBeats);
    if (cycle - limit_cycle <= SwitchCycles)
      ok |= (limit_old == NoLimit) || (open < limit_old + SlackBeats);
    return ok;
  endfunction

  function automatic bit may_hold(input longint unsigned open);
    bit ok;
    ok = (limit_now != NoLimit) && (open + SlackBeats >= limit_now);
    if (cycle - limit_cycle <= SwitchCycles)
      ok |= (limit_old != NoLimit) && (open + SlackBeats >= limit_old);
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Inputs change at the falling edge, and the model takes each cycle there.
  always @(negedge clk) begin
    int unsigned due[$];
    int unsigned pick;
    int unsigned free_ids[$];
    bit beat_now;
    longint unsigned open_next;

    if (rst_n) begin
      cycle++;
      issue <= 1'b0;
      beat  <= 1'b0;
      beat_now  = 1'b0;
      open_next = open_beats;
      due.delete();
      free_ids.delete();

      // The timed first beat of the cycle before
      first <= first_due;
      first_id <= first_due ? IdW'(first_due_id) : IdW'($urandom);
      first_due = 1'b0;

      // Limit
      if (!open_ok) begin
        paced_cycles++;
        if (!may_hold(open_prev))
          fail($sformatf(
               "no read may issue with %0d beats open, model limit %0d", open_prev, limit_now));
      end

      // Issue
      for (int unsigned i = 0; i < NumIds; i++) begin
        if (!id_busy[i] && id_back[i] <= cycle) free_ids.push_back(i);
      end
      if (open_ok && issued < count && free_ids.size() != 0 && $urandom_range(99) < issue_pct) begin
        int unsigned id;
        int unsigned beats;
        int unsigned latency;
        id = free_ids[$urandom_range(free_ids.size()-1)];
        beats = $urandom_range(beats_max, beats_min);
        latency = $urandom_range(lat_max, lat_min);
        checked_issues++;
        if (limit_now != NoLimit && open_prev + 16 >= limit_now) near_limit++;
        if (!may_issue(open_prev))
          fail($sformatf("read issued with %0d beats open, model limit %0d", open_prev, limit_now));
        id_busy[id] = 1'b1;
        id_issued[id] = cycle;
        id_due[id] = cycle + latency;
        id_left[id] = beats;
        id_started[id] = 1'b0;
        issue <= 1'b1;
        issue_id <= IdW'(id);
        issue_beats_m1 <= BeatW'(beats - 1);
        open_next += beats;
        issued++;
      end

      // Beats
      for (int unsigned i = 0; i < NumIds; i++) begin
        if (id_busy[i] && id_due[i] <= cycle && id_left[i] != 0) due.push_back(i);
      end
      if (due.size() != 0 && $urandom_range(99) >= idle_pct) begin
        pick = due[$urandom_range(due.size()-1)];
        beat_now = 1'b1;
        beat <= 1'b1;
        open_next -= 1;
        if (!id_started[pick]) begin
          id_started[pick] = 1'b1;
          if (!beat_before) begin
            take_sample((cycle - id_issued[pick]) % LatMod);
            first_due = 1'b1;
            first_due_id = pick;
          end
        end
        id_left[pick]--;
        if (id_left[pick] == 0) begin
          id_busy[pick] = 1'b0;
          id_back[pick] = cycle + 2;
          done++;
        end
      end

      beat_before = beat_now;
      open_prev   = open_beats;
      open_beats  = open_next;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("COUNT=%d", count));
    void'($value$plusargs("LAT_MIN=%d", lat_min));
    void'($value$plusargs("LAT_MAX=%d", lat_max));
    void'($value$plusargs("IDLE_PCT=%d", idle_pct));
    void'($value$plusargs("ISSUE_PCT=%d", issue_pct));
    void'($value$plusargs("BEATS_MIN=%d", beats_min));
    void'($value$plusargs("BEATS_MAX=%d", beats_max));
    if (lat_max < lat_min) $fatal(1, "LAT_MAX below LAT_MIN");
    if (beats_min == 0 || beats_max > 16 || beats_max < beats_min)
      $fatal(1, "bad BEATS_MIN or BEATS_MAX");

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (done < count) begin
      @(posedge clk);
      if (cycle > 64'(count) * 64 + (64'(count) / 32 + 2) * 64'(lat_max) + 10_000)
        $fatal(1, "watchdog: %0d of %0d reads done", done, count);
    end
    repeat (8) @(posedge clk);

    if (samples < 2 * GroupSamples)
      fail($sformatf("only %0d timed reads, fewer than two groups", samples));
    if (paced_cycles == 0) fail("the limit never held a read back");
    if (near_limit == 0) fail("no read issued within 16 beats of the limit");
    if (open_beats != 0) fail($sformatf("%0d beats open at the end", open_beats));

    $display("dma pace: %0d reads, %0d timed, %0d paced cycles, %0d issues near the limit,", done,
             samples, paced_cycles, near_limit);
    $display("dma pace: last limit %0d beats, %0d cycles", limit_now, cycle);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
