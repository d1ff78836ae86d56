// Context layouts and helpers private to the queue context store.
package hn_qctx_pkg;
  import hn_pkg::*;

  localparam int unsigned SqInputs = NumSqClients + 2;  // clients, doorbell, page walk
  localparam int unsigned CqInputs = NumCqClients + 2;
  localparam int unsigned InDoorbell = NumSqClients;
  localparam int unsigned InPage = NumSqClients + 1;
  localparam int unsigned BoundW = QidW + 1;
  localparam int unsigned WalkGenW = 2;
  localparam int unsigned MaxWalks = 8;  // list reads in flight per pipe
  localparam int unsigned WalkCntW = $clog2(MaxWalks + 1);
  localparam int unsigned PageIdxW = QIdxW;
  localparam int unsigned MaxBatch = 8;
  localparam int unsigned BatchW = 4;

  // SQ configuration, written by create only
  typedef struct packed {
    logic [HostAddrW-1:0] base;
    logic [QSizeW-1:0]    qsize;
    logic                 pc;
    logic                 cmb;
    logic [QidW-1:0]      cqid;
    logic [1:0]           qprio;
    logic [NvmSetW-1:0]   nvmset;
    logic                 wide;    // 128-byte entries
  } hn_sq_cfg_t;

  // SQ positions and counts
  typedef struct packed {
    logic [QIdxW-1:0] tail;
    logic [QIdxW-1:0] fetch;
    logic [QIdxW-1:0] head;
    logic [QCntW-1:0] outstanding;
  } hn_sq_ptr_t;

  // CQ configuration, written by create only
  typedef struct packed {
    logic [HostAddrW-1:0] base;
    logic [QSizeW-1:0]    qsize;
    logic                 pc;
    logic                 cmb;
    logic [VecW-1:0]      vector;
    logic                 ien;
    logic                 wide;    // 32-byte entries
  } hn_cq_cfg_t;

  // CQ positions and counts
  typedef struct packed {
    logic [QIdxW-1:0]  head;
    logic [QIdxW-1:0]  tail;
    logic [QCntW-1:0]  reserved;
    logic [BoundW-1:0] bound;
    logic              phase;
  } hn_cq_ptr_t;

  // List walk state of a PRP-list queue
  typedef struct packed {
    logic [HostAddrW-1:0] entry;     // next list entry to read
    logic [QIdxW-1:0]     walk;      // queue page that entry names
    logic [HostAddrW-1:0] cur;       // page holding the position
    logic [QIdxW-1:0]     cur_page;  // its page number
    logic [HostAddrW-1:0] next;      // page after it
  } hn_walk_t;

  // Per-queue walk bits, kept in flops
  typedef struct packed {
    logic                cur_ok;   // cur holds the page cur_page
    logic                next_ok;  // next holds the page after it
    logic                busy;     // a list read is on its way
    logic [WalkGenW-1:0] gen;
  } hn_walk_flags_t;

  // Where the position stands in the walk, worked out in stage B
  typedef struct packed {
    logic [PageIdxW-1:0]  pos_page;
    logic                 in_cur;
    logic                 in_next;
    logic                 walk_is_pos;  // the page being read is the position's
    logic                 next_is_pos;  // the page after cur is the position's
    logic                 chain;        // the entry being read points to a list page
    logic                 walk_last;    // the entry being read names the last page
    logic                 single;       // the queue fits in one page
    logic [HostAddrW-1:0] slot_addr;    // address of the position's entry
    logic [HostAddrW-1:0] entry_inc;    // list entry after the one being read
  } hn_walk_view_t;

  // Tag of a list read, carried to the page op in its value field
  typedef struct packed {
    logic                err;
    logic                epoch;  // flips at every table initialization
    logic [WalkGenW-1:0] gen;    // flips at every create of the queue
  } hn_walk_tag_t;

  // Page pointer read request to the walker
  typedef struct packed {
    logic [QidW-1:0]      qid;
    hn_walk_tag_t         tag;
    logic [HostAddrW-1:0] addr;
    logic                 cmb;
  } hn_walk_req_t;

  // Pointer returned by the walker
  typedef struct packed {
    logic [QidW-1:0]      qid;
    hn_walk_tag_t         tag;
    logic [HostAddrW-1:0] ptr;
  } hn_walk_rsp_t;

  function automatic logic [BatchW-1:0] min8(input logic [QCntW:0] value);
    return (value > (QCntW + 1)'(MaxBatch)) ? BatchW'(MaxBatch) : value[BatchW-1:0];
  endfunction

  // WIDE SUMS
  // The pointer sums of both pipes are written out as carry-save rows and a
  // prefix carry network. Plain operators were built as ripple chains, which did
  // not fit in one cycle. The CQ pipe's sums with plain operators are kept as
  // the reference that its proof and assertions read (cq_sums).
  localparam int unsigned FastW = QCntW + 3;

  function automatic logic [FastW-1:0] prefix_add(input logic [FastW-1:0] a,
                                                  input logic [FastW-1:0] b, input logic carry);
    logic [FastW-1:0] gen;
    logic [FastW-1:0] prop;
    gen = a & b;
    prop = a ^ b;
    gen[0] = gen[0] | (prop[0] & carry);
    for (int span = 1; span < int'(FastW); span = span * 2) begin
      for (int i = int'(FastW) - 1; i >= span; i--) begin
        gen[i]  = gen[i] | (prop[i] & gen[i-span]);
        prop[i] = prop[i] & prop[i-span];
      end
    end
    return (a ^ b) ^ {gen[FastW-2:0], carry};
  endfunction

  // Sum of five words and a constant of up to 4, which fills the free low bits
  // of the carry rows and the carry in
  function automatic logic [FastW-1:0] fast_sum(
      input logic [FastW-1:0] a, input logic [FastW-1:0] b, input logic [FastW-1:0] c,
      input logic [FastW-1:0] d, input logic [FastW-1:0] e, input logic [2:0] plus);
    logic [FastW-1:0] sum1;
    logic [FastW-1:0] carry1;
    logic [FastW-1:0] sum2;
    logic [FastW-1:0] carry2;
    logic [FastW-1:0] sum3;
    logic [FastW-1:0] carry3;
    sum1 = a ^ b ^ c;
    carry1 = ((a & b) | (a & c) | (b & c)) << 1;
    carry1[0] = (plus > 3'd0);
    sum2 = sum1 ^ carry1 ^ d;
    carry2 = ((sum1 & carry1) | (sum1 & d) | (carry1 & d)) << 1;
    carry2[0] = (plus > 3'd1);
    sum3 = sum2 ^ carry2 ^ e;
    carry3 = ((sum2 & carry2) | (sum2 & e) | (carry2 & e)) << 1;
    carry3[0] = (plus > 3'd2);
    return prefix_add(sum3, carry3, plus > 3'd3);
  endfunction

  // Entries to fetch and room to the queue end, each capped at a batch
  typedef struct packed {
    logic              avail_big;  // more than a batch to fetch
    logic [BatchW-1:0] avail8;
    logic              end_big;    // more than a batch to the queue end
    logic [BatchW-1:0] to_end8;
  } hn_sq_caps_t;

  // Each cap tests the bits above the batch size, so no compare follows the
  // subtracts.
  function automatic hn_sq_caps_t sq_caps(
      input logic [QIdxW-1:0] tail, input logic [QIdxW-1:0] fetch, input logic [QSizeW-1:0] qsize);
    logic [QCntW:0] fill;
    logic [QCntW-1:0] wrap;  // fill plus size, less one
    logic [QCntW-1:0] left;  // entries after the fetch pointer
    hn_sq_caps_t caps;
    fill = (QCntW + 1)'(fast_sum(FastW'(tail), ~FastW'(fetch), '0, '0, '0, 3'd1));
    wrap = QCntW'(fast_sum(FastW'(tail), FastW'(qsize), ~FastW'(fetch), '0, '0, 3'd1));
    left = QCntW'(fast_sum(FastW'(qsize), ~FastW'(fetch), '0, '0, '0, 3'd1));
    if (fill[QCntW]) begin
      caps.avail_big = |wrap[QCntW-1:BatchW-1];
      caps.avail8 = caps.avail_big ? BatchW'(MaxBatch) : BatchW'(wrap[BatchW-2:0]) + 1'b1;
    end else begin
      caps.avail_big = |fill[QCntW-1:BatchW] || (fill[BatchW-1:0] > BatchW'(MaxBatch));
      caps.avail8 = caps.avail_big ? BatchW'(MaxBatch) : fill[BatchW-1:0];
    end
    caps.end_big = |left[QCntW-1:BatchW-1];
    caps.to_end8 = caps.end_big ? BatchW'(MaxBatch) : BatchW'(left[BatchW-2:0]) + 1'b1;
    return caps;
  endfunction

  // Pointer and count sums of an SQ op, both sides of each wrap
  typedef struct packed {
    logic [QCntW:0]   head_sum;
    logic [QCntW+1:0] head_over;    // head sum less the size, its sign the wrap
    logic [QCntW:0]   fetch_back;
    logic [QCntW:0]   fetch_ahead;  // fetch back plus the size
    logic [QCntW-1:0] owed_back;
    logic [QCntW-1:0] owed_dec;
    logic [QCntW:0]   tail_back;    // tail less the size
  } hn_sq_sums_t;

  // The tail less the size is an add of the inverse of qsize, which avoids the
  // size incrementer in series with the subtract.
  function automatic hn_sq_sums_t sq_sums(
      input logic [QIdxW-1:0] tail, input logic [QIdxW-1:0] fetch, input logic [QIdxW-1:0] head,
      input logic [QCntW-1:0] outstanding, input logic [QSizeW-1:0] qsize,
      input logic [QCntW-1:0] value);
    localparam int unsigned DiffW = QCntW + 1;
    hn_sq_sums_t sums;
    sums.head_sum = DiffW'(fast_sum(FastW'(head), FastW'(value), '0, '0, '0, 3'd0));
    sums.head_over = (DiffW + 1)
        '(fast_sum(FastW'(head), FastW'(value), ~FastW'(qsize), '0, '0, 3'd0));
    sums.fetch_back = DiffW'(fast_sum(FastW'(fetch), ~FastW'(value), '0, '0, '0, 3'd1));
    sums.fetch_ahead = DiffW'(fast_sum(FastW'(fetch), FastW'(qsize), ~FastW'(value), '0, '0, 3'd2));
    sums.owed_back = QCntW'(fast_sum(FastW'(outstanding), ~FastW'(value), '0, '0, '0, 3'd1));
    sums.owed_dec = QCntW'(fast_sum(FastW'(outstanding), '1, '0, '0, '0, 3'd0));
    sums.tail_back = DiffW'(fast_sum(FastW'(tail), ~FastW'(qsize), '0, '0, '0, 3'd0));
    return sums;
  endfunction

  // Ring distances and reservation sums of a CQ op
  typedef struct packed {
    logic [QCntW-1:0] occupied;
    logic [QCntW-1:0] released;    // slots a head doorbell frees
    logic             head_ok;     // the new head lies in the queue
    logic [QCntW:0]   want_total;  // reserved plus asked
    logic [QCntW:0]   unreserved;  // reserved less given back
    logic [QCntW:0]   fill_limit;  // qsize less the occupied slots
    logic [QCntW:0]   room;        // fill limit less the reserved slots
    logic             short_of;    // room is below the slots asked for
  } hn_cq_sums_t;

  // Each distance is one sum deep, with the wrap picked by a compare. Fill
  // limit, room and shortfall are summed from the pointers for both sides of
  // the wrap, and equal the sums from the occupied count while head and tail
  // lie in the queue.
  function automatic hn_cq_sums_t cq_sums(
      input logic [QIdxW-1:0] head, input logic [QIdxW-1:0] tail, input logic [QCntW-1:0] reserved,
      input logic [QSizeW-1:0] qsize, input logic [QCntW-1:0] value);
    localparam int unsigned SumW = QCntW + 3;
    logic ring_wrap;
    logic [SumW-1:0] limit_flat;
    logic [SumW-1:0] limit_wrap;
    logic [SumW-1:0] room_flat;
    logic [SumW-1:0] room_wrap;
    logic [SumW-1:0] short_flat;
    logic [SumW-1:0] short_wrap;
    hn_cq_sums_t sums;

    ring_wrap = (tail < head);
    sums.occupied = ring_wrap ? QCntW'(tail) + QCntW'(qsize) + 1'b1 - QCntW'(head) :
        QCntW'(tail) - QCntW'(head);
    sums.released = (value < QCntW'(head)) ? value + QCntW'(qsize) + 1'b1 - QCntW'(head) :
        value - QCntW'(head);
    sums.head_ok = (value < QCntW'(qsize) + 1'b1);
    sums.want_total = (QCntW + 1)'(reserved) + (QCntW + 1)'(value);
    sums.unreserved = (QCntW + 1)'(reserved) - (QCntW + 1)'(value);

    limit_flat = SumW'(qsize) + SumW'(head) - SumW'(tail);
    limit_wrap = SumW'(head) - SumW'(tail) - SumW'(1);
    room_flat = SumW'(qsize) + SumW'(head) - SumW'(tail) - SumW'(reserved);
    room_wrap = SumW'(head) - SumW'(tail) - SumW'(reserved) - SumW'(1);
    short_flat = SumW'(qsize) + SumW'(head) - SumW'(tail) - SumW'(reserved) - SumW'(value);
    short_wrap = SumW'(head) - SumW'(tail) - SumW'(reserved) - SumW'(value) - SumW'(1);
    sums.fill_limit = (QCntW + 1)'(ring_wrap ? limit_wrap : limit_flat);
    sums.room = (QCntW + 1)'(ring_wrap ? room_wrap : room_flat);
    sums.short_of = ring_wrap ? short_wrap[SumW-1] : short_flat[SumW-1];
    return sums;
  endfunction

  // The same sums from carry-save rows. Each wrap is the sign of a subtract made
  // beside the sums, so no compare stands in front of them.
  function automatic hn_cq_sums_t cq_sums_fast(
      input logic [QIdxW-1:0] head, input logic [QIdxW-1:0] tail, input logic [QCntW-1:0] reserved,
      input logic [QSizeW-1:0] qsize, input logic [QCntW-1:0] value);
    localparam int unsigned DiffW = QCntW + 1;
    logic [FastW-1:0] ring_flat;
    logic [FastW-1:0] ring_wrap;
    logic [FastW-1:0] release_flat;
    logic [FastW-1:0] release_wrap;
    logic [FastW-1:0] head_over;
    logic [FastW-1:0] limit_flat;
    logic [FastW-1:0] limit_wrap;
    logic [FastW-1:0] room_flat;
    logic [FastW-1:0] room_wrap;
    logic [FastW-1:0] short_flat;
    logic [FastW-1:0] short_wrap;
    logic wrapped;
    hn_cq_sums_t sums;

    ring_flat = fast_sum(FastW'(tail), ~FastW'(head), '0, '0, '0, 3'd1);
    ring_wrap = fast_sum(FastW'(tail), FastW'(qsize), ~FastW'(head), '0, '0, 3'd2);
    release_flat = fast_sum(FastW'(value), ~FastW'(head), '0, '0, '0, 3'd1);
    release_wrap = fast_sum(FastW'(value), FastW'(qsize), ~FastW'(head), '0, '0, 3'd2);
    head_over = fast_sum(FastW'(value), ~FastW'(qsize), '0, '0, '0, 3'd0);
    limit_flat = fast_sum(FastW'(qsize), FastW'(head), ~FastW'(tail), '0, '0, 3'd1);
    limit_wrap = fast_sum(FastW'(head), ~FastW'(tail), '0, '0, '0, 3'd0);
    room_flat = fast_sum(FastW'(qsize), FastW'(head), ~FastW'(tail), ~FastW'(reserved), '0, 3'd2);
    room_wrap = fast_sum(FastW'(head), ~FastW'(tail), ~FastW'(reserved), '0, '0, 3'd1);
    short_flat = fast_sum(FastW'(qsize), FastW'(head), ~FastW'(tail), ~FastW'(reserved),
                          ~FastW'(value), 3'd3);
    short_wrap = fast_sum(FastW'(head), ~FastW'(tail), ~FastW'(reserved), ~FastW'(value), '0, 3'd2);

    wrapped = ring_flat[FastW-1];
    sums.occupied = QCntW'(wrapped ? ring_wrap : ring_flat);
    sums.released = QCntW'(release_flat[FastW-1] ? release_wrap : release_flat);
    sums.head_ok = head_over[FastW-1];
    sums.want_total = DiffW'(fast_sum(FastW'(reserved), FastW'(value), '0, '0, '0, 3'd0));
    sums.unreserved = DiffW'(fast_sum(FastW'(reserved), ~FastW'(value), '0, '0, '0, 3'd1));
    sums.fill_limit = DiffW'(wrapped ? limit_wrap : limit_flat);
    sums.room = DiffW'(wrapped ? room_wrap : room_flat);
    sums.short_of = wrapped ? short_wrap[FastW-1] : short_flat[FastW-1];
    return sums;
  endfunction

endpackage
