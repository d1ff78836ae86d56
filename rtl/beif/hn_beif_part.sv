// Partition table with its staging registers, commit checks and vector initializer request.
module hn_beif_part
  import hn_pkg::*;
  import hn_beif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                read_i,   // APB read in its access phase
    input  logic                write_i,  // APB write in its access phase
    input  logic                done_i,   // the access completes this cycle
    input  logic [ApbAddrW-1:0] addr_i,
    input  logic [ApbDataW-1:0] wdata_i,
    input  logic [ApbDataW-1:0] wkeep_i,  // bits the write leaves as they are
    input  logic [ApbDataW-1:0] wnew_i,   // strobed bytes of the write
    output logic                hit_o,
    output logic                wait_o,   // hold pready low
    output logic                bad_o,    // the commit is refused
    output logic [ApbDataW-1:0] rdata_o,

    input  logic     [NumFunctions-1:0] fn_enabled_i,
    input  logic     [NumFunctions-1:0] fn_in_reset_i,
    output hn_part_t [NumFunctions-1:0] part_o,

    output logic      vinit_valid_o,
    input  logic      vinit_ready_i,
    output hn_vinit_t vinit_o,
    input  logic      vinit_busy_i
);
  `include "hn_assert.svh"

  localparam int unsigned RangeW = PartFieldW + 1;  // first plus count
  localparam logic [ApbAddrW-1:0] EntryEnd = ApbPartEntryBase +
      ApbAddrW'(PartEntryBytes * NumFunctions);

  hn_part_word_t [NumFunctions-1:0] table_q;
  hn_part_word_t stage_q;
  logic [PartSumW-1:0] sum_q;  // limits of every entry

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  logic queues_hit;
  logic vectors_hit;
  logic limit_hit;
  logic commit_hit;
  logic entry_hit;
  hn_fn_t read_fn;
  logic [1:0] read_word;

  assign queues_hit = (addr_i == ApbPartQueues);
  assign vectors_hit = (addr_i == ApbPartVectors);
  assign limit_hit = (addr_i == ApbPartLimit);
  assign commit_hit = (addr_i == ApbPartCommit);
  assign entry_hit = (addr_i >= ApbPartEntryBase) && (addr_i < EntryEnd);
  assign hit_o = queues_hit || vectors_hit || limit_hit || commit_hit || entry_hit;

  // Functions 16 to 31 start at 600h, so the function is in address bits 9 and 7:4
  assign read_fn = FnW'({addr_i[9], addr_i[7:4]});
  assign read_word = addr_i[3:2];

  // ---------------------------------------------------------------------------
  // STAGING REGISTERS
  // ---------------------------------------------------------------------------
  logic [ApbDataW-1:0] queues_word;
  logic [ApbDataW-1:0] vectors_word;
  logic [ApbDataW-1:0] limit_word;
  logic [ApbDataW-1:0] queues_next;
  logic [ApbDataW-1:0] vectors_next;
  logic [ApbDataW-1:0] limit_next;

  assign queues_word  = part_range_word(stage_q.first_qp, stage_q.num_qp);
  assign vectors_word = part_range_word(stage_q.first_vec, stage_q.num_vec);
  assign limit_word   = ApbDataW'(stage_q.limit);
  assign queues_next  = (queues_word & wkeep_i) | wnew_i;
  assign vectors_next = (vectors_word & wkeep_i) | wnew_i;
  assign limit_next   = (limit_word & wkeep_i) | wnew_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (write_i && done_i) begin
      if (queues_hit) begin
        stage_q.first_qp <= queues_next[0+:PartFieldW];
        stage_q.num_qp   <= queues_next[PartCountLsb+:PartFieldW];
      end
      if (vectors_hit) begin
        stage_q.first_vec <= vectors_next[0+:PartFieldW];
        stage_q.num_vec   <= vectors_next[PartCountLsb+:PartFieldW];
      end
      if (limit_hit) stage_q.limit <= limit_next[PartLimitFieldW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // COMMIT CHECKS
  // ---------------------------------------------------------------------------
  // A commit takes three access cycles. The first registers the function, the ends
  // of the staged ranges and the limit sum with the staged limit added, the second
  // the compares against every entry and that sum less the function's own limit,
  // and the third decides and writes the entry. The enable and reset of the
  // function are read in the third, the latest cycle the access can see them.
  hn_commit_e state_q;
  logic commit_req;
  logic init_running;
  logic [PartFnFieldW-1:0] fn_q;
  hn_fn_t fn_idx;
  logic [RangeW-1:0] queue_end_q;
  logic [RangeW-1:0] vector_end_q;
  logic stage_nonempty;
  logic in_range_q;
  logic shape_bad_q;
  logic pool_bad_q;
  logic [NumFunctions-1:0] overlap_q;
  logic [PartSumW-1:0] staged_sum_q;  // every limit and the staged one
  logic [PartSumW-1:0] new_sum_q;  // the staged limit in place of the function's own
  logic blocked;
  logic refuse;
  logic take;

  assign commit_req = write_i && commit_hit;
  assign fn_idx = FnW'(fn_q);
  assign stage_nonempty = (stage_q.num_qp != '0) || (stage_q.num_vec != '0) ||
      (stage_q.limit != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CommitIdle;
      fn_q <= '0;
      queue_end_q <= '0;
      vector_end_q <= '0;
      staged_sum_q <= '0;
    end else begin
      unique case (state_q)
        CommitIdle: begin
          if (commit_req && !init_running) begin
            state_q <= CommitCompare;
            fn_q <= wdata_i[PartFnFieldW-1:0];
            queue_end_q <= RangeW'(stage_q.first_qp) + RangeW'(stage_q.num_qp);
            vector_end_q <= RangeW'(stage_q.first_vec) + RangeW'(stage_q.num_vec);
            staged_sum_q <= sum_q + PartSumW'(stage_q.limit);
          end
        end
        CommitCompare: state_q <= CommitDecide;
        CommitDecide: state_q <= CommitIdle;
        default: state_q <= CommitIdle;
      endcase
    end
  end

  // Nonempty entries of other functions whose queue pairs or vectors meet the staged ones
  logic [NumFunctions-1:0] overlap;

  always_comb begin
    for (int f = 0; f < NumFunctions; f++) begin
      logic [RangeW-1:0] other_queue_end;
      logic [RangeW-1:0] other_vector_end;
      logic other_nonempty;
      logic queues_meet;
      logic vectors_meet;
      other_queue_end = RangeW'(table_q[f].first_qp) + RangeW'(table_q[f].num_qp);
      other_vector_end = RangeW'(table_q[f].first_vec) + RangeW'(table_q[f].num_vec);
      other_nonempty = (table_q[f].num_qp != '0) || (table_q[f].num_vec != '0) ||
          (table_q[f].limit != '0);
      queues_meet = (RangeW'(stage_q.first_qp) < other_queue_end) &&
          (RangeW'(table_q[f].first_qp) < queue_end_q);
      vectors_meet = (RangeW'(stage_q.first_vec) < other_vector_end) &&
          (RangeW'(table_q[f].first_vec) < vector_end_q);
      overlap[f] = other_nonempty && (fn_idx != FnW'(f)) && (queues_meet || vectors_meet);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_range_q  <= 1'b0;
      shape_bad_q <= 1'b0;
      pool_bad_q  <= 1'b0;
      overlap_q   <= '0;
      new_sum_q   <= '0;
    end else if (state_q == CommitCompare) begin
      in_range_q <= (32'(fn_q) < NumFunctions);
      shape_bad_q <= (stage_q.num_qp < PartFieldW'(2)) || (stage_q.num_vec == '0) ||
          (stage_q.limit == '0);
      pool_bad_q <= (32'(queue_end_q) > NumQueues) || (32'(vector_end_q) > NumVectors);
      overlap_q <= overlap;
      new_sum_q <= staged_sum_q - PartSumW'(table_q[fn_idx].limit);
    end
  end

  // Range rules for a nonempty stage, the limit sum always
  assign blocked = fn_enabled_i[fn_idx] || fn_in_reset_i[fn_idx];
  assign refuse = !in_range_q || blocked || (32'(new_sum_q) > IoTags) ||
      (stage_nonempty && (shape_bad_q || pool_bad_q || (overlap_q != '0)));
  assign take = write_i && done_i && (state_q == CommitDecide) && !refuse;

  // A read waits a cycle for its registered data
  logic read_req;
  logic read_held_q;

  assign read_req = read_i && hit_o;
  assign wait_o = (commit_req && (state_q != CommitDecide)) || (read_req && !read_held_q);
  assign bad_o = commit_hit && (state_q == CommitDecide) && refuse;

  // ---------------------------------------------------------------------------
  // TABLE
  // ---------------------------------------------------------------------------
  // A controller reset or function reset keeps the table, only rst_ni sets it back.
  function automatic hn_part_word_t part_word(input hn_part_t entry);
    return
    '{
        first_qp: PartFieldW'(entry.first_qp),
        num_qp: PartFieldW'(entry.num_qp),
        first_vec: PartFieldW'(entry.first_vec),
        num_vec: PartFieldW'(entry.num_vec),
        limit: PartLimitFieldW'(entry.limit)
    }
    ;
  endfunction

  localparam hn_part_word_t PfReset = part_word(part_reset(0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      table_q[0] <= PfReset;
      sum_q <= PartSumW'(IoTags);
    end else if (take) begin
      table_q[fn_idx] <= stage_q;
      sum_q <= new_sum_q;
    end
  end

  // Checked entries fit the physical widths
  for (genvar f = 0; f < NumFunctions; f++) begin : g_part
    assign part_o[f] = '{
            first_qp: QidW'(table_q[f].first_qp),
            num_qp: PartCountW'(table_q[f].num_qp),
            first_vec: VecW'(table_q[f].first_vec),
            num_vec: PartCountW'(table_q[f].num_vec),
            limit: PartLimitW'(table_q[f].limit)
        };
  end

  // ---------------------------------------------------------------------------
  // VECTOR INITIALIZER
  // ---------------------------------------------------------------------------
  // The initializer may raise its busy a cycle after it takes the request, so the
  // cycle after the handshake still counts as running.
  logic vinit_valid_q;
  logic vinit_taken_q;
  hn_vinit_t vinit_q;

  assign init_running = vinit_valid_q || vinit_taken_q || vinit_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vinit_valid_q <= 1'b0;
      vinit_taken_q <= 1'b0;
      vinit_q <= '0;
    end else begin
      vinit_taken_q <= vinit_valid_q && vinit_ready_i;
      if (take && (stage_q.num_vec != '0)) begin
        vinit_valid_q <= 1'b1;
        vinit_q <= '{
            fn: fn_idx,
            first: VecW'(stage_q.first_vec),
            count: PartCountW'(stage_q.num_vec)
        };
      end else if (vinit_ready_i) begin
        vinit_valid_q <= 1'b0;
      end
    end
  end

  assign vinit_valid_o = vinit_valid_q;
  assign vinit_o = vinit_q;

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  hn_part_word_t read_entry;
  logic [ApbDataW-1:0] status_word;

  assign read_entry = table_q[read_fn];

  always_comb begin
    status_word = '0;
    status_word[0] = fn_enabled_i[read_fn];
    status_word[1] = fn_in_reset_i[read_fn];
    status_word[2] = init_running && (vinit_q.fn == read_fn);
  end

  logic [ApbDataW-1:0] read_data;
  logic [ApbDataW-1:0] read_data_q;

  always_comb begin
    read_data = '0;
    if (queues_hit) begin
      read_data = queues_word;
    end else if (vectors_hit) begin
      read_data = vectors_word;
    end else if (limit_hit) begin
      read_data = limit_word;
    end else if (entry_hit) begin
      unique case (read_word)
        PartWordQueues: read_data = part_range_word(read_entry.first_qp, read_entry.num_qp);
        PartWordVectors: read_data = part_range_word(read_entry.first_vec, read_entry.num_vec);
        PartWordLimit: read_data = ApbDataW'(read_entry.limit);
        PartWordStatus: read_data = status_word;
        default: read_data = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_held_q <= 1'b0;
      read_data_q <= '0;
    end else begin
      read_held_q <= read_req && !read_held_q;
      if (read_req) read_data_q <= read_data;
    end
  end

  assign rdata_o = read_data_q;

  logic unused_wdata;
  assign unused_wdata = ^{wdata_i[ApbDataW-1:PartFnFieldW], queues_next, vectors_next, limit_next};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(vinit_stable_a, vinit_valid_o, vinit_ready_i, vinit_o)
  `HN_ASSERT(commit_held_a, (state_q != CommitIdle) |-> commit_req)
  `HN_ASSERT(sum_in_tags_a, 32'(sum_q) <= IoTags)
  `HN_ASSERT(one_init_at_a_time_a, take && (stage_q.num_vec != '0) |-> !init_running)
  `HN_ASSERT_KNOWN(part_known_a, part_o)
  `HN_ASSERT_KNOWN(vinit_valid_known_a, vinit_valid_o)

`ifndef SYNTHESIS
  function automatic logic [PartSumW-1:0] limit_total(input hn_part_word_t [NumFunctions-1:0] t);
    logic [PartSumW-1:0] total;
    total = '0;
    for (int f = 0; f < NumFunctions; f++) total += PartSumW'(t[f].limit);
    return total;
  endfunction

  // Nonempty entries share no queue pair and no vector
  function automatic bit disjoint(input hn_part_word_t [NumFunctions-1:0] t);
    for (int a = 0; a < NumFunctions; a++) begin
      for (int b = a + 1; b < NumFunctions; b++) begin
        if ((t[a].num_qp != '0) && (t[b].num_qp != '0) &&
            (int'(t[a].first_qp) < int'(t[b].first_qp) + int'(t[b].num_qp)) &&
            (int'(t[b].first_qp) < int'(t[a].first_qp) + int'(t[a].num_qp))) begin
          return 1'b0;
        end
        if ((t[a].num_vec != '0) && (t[b].num_vec != '0) &&
            (int'(t[a].first_vec) < int'(t[b].first_vec) + int'(t[b].num_vec)) &&
            (int'(t[b].first_vec) < int'(t[a].first_vec) + int'(t[a].num_vec))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  `HN_ASSERT(sum_tracks_table_a, take |=> (sum_q == limit_total(table_q)))
  `HN_ASSERT(entries_disjoint_a, take |=> disjoint(table_q))
`endif
  `HN_COVER(commit_refused_c, bad_o && done_i)
  `HN_COVER(commit_held_by_init_c, commit_req && (state_q == CommitIdle) && init_running)
  `HN_COVER(commit_at_tag_limit_c, take && (32'(new_sum_q) == IoTags))

endmodule
