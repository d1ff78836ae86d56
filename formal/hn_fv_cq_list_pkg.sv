// Queue list model of the PRP-list CQ proof, shared with its simulation checker.
package hn_fv_cq_list_pkg;
  import hn_pkg::*;
  import hn_qctx_pkg::*;
  import hn_fv_pkg::*;

  localparam int unsigned NumReads = MaxWalks;  // list reads the host holds at once
  localparam int unsigned ReadIdxW = $clog2(NumReads);
  localparam int unsigned ReadCntW = $clog2(NumReads + 1);

  // List walk of one CQ as the specification describes it
  typedef struct packed {
    logic                 list;      // built from a PRP list
    logic                 wide;      // 32-byte entries
    logic [HostAddrW-1:0] base;      // the list
    logic [WalkGenW-1:0]  gen;       // creates of the queue, as the pipe counts them
    logic                 busy;      // a list read is owed an answer
    logic                 cur_ok;    // pointer of page cur_page held
    logic                 next_ok;   // pointer of the page after it held
    logic [QIdxW-1:0]     cur_page;
    logic [QIdxW-1:0]     walk;      // page whose list entry is read next
    logic                 failed;    // a list read ended in an error
  } hn_fv_walk_state_t;

  // List read on its way through the host
  typedef struct packed {
    logic                 valid;
    logic [QidW-1:0]      qid;
    hn_walk_tag_t         tag;
    logic [HostAddrW-1:0] addr;
  } hn_fv_read_t;

  // Outcome of an op predicted at its entry, with the walk before it
  typedef struct packed {
    hn_fv_cq_expect_t     cq;
    hn_fv_walk_state_t    walk;
    logic                 wide;       // entry size a create takes
    logic                 live;       // a page op that answers its queue's walk
    logic [HostAddrW-1:0] addr;       // entry address of a granted post to a list CQ
    logic                 read;       // the op sends a list read
    logic [HostAddrW-1:0] read_addr;
    logic [WalkGenW-1:0]  read_gen;
  } hn_fv_cql_expect_t;

  // HOST LIST MODEL
  // Every list entry holds a page pointer made from its own address and a
  // free key, so a read of a wrong entry returns a wrong pointer.
  function automatic logic [HostAddrW-1:0] list_content(input logic [HostAddrW-1:0] key,
                                                        input logic [HostAddrW-1:0] addr);
    return {key[HostAddrW-1:16] ^ addr[50:3], 16'h0};
  endfunction

  function automatic logic [HostAddrW-1:0] list_entry(input logic [HostAddrW-1:0] base,
                                                      input logic [QIdxW-1:0] page);
    return base + {45'd0, page, 3'd0};
  endfunction

  function automatic logic [HostAddrW-1:0] page_mask(input logic [3:0] mps);
    return (HostAddrW'(4096) << mps) - 1'b1;
  endfunction

  // Queue page of an entry, counted in bytes
  function automatic logic [QIdxW-1:0] page_of(input logic [QIdxW-1:0] pos, input logic wide,
                                               input logic [3:0] mps);
    logic [HostAddrW-1:0] bytes;
    bytes = HostAddrW'(pos) << (wide ? 5 : 4);
    return QIdxW'(bytes >> (12 + int'(mps)));
  endfunction

  function automatic logic [QIdxW-1:0] last_of(input logic [QCntW-1:0] size, input logic wide,
                                               input logic [3:0] mps);
    return page_of(QIdxW'(size - 1'b1), wide, mps);
  endfunction

  function automatic logic [QIdxW-1:0] after(input logic [QIdxW-1:0] page,
                                             input logic [QIdxW-1:0] last);
    return (page == last) ? '0 : page + 1'b1;
  endfunction

  function automatic logic page_known(input hn_fv_walk_state_t w, input logic [QIdxW-1:0] page,
                                      input logic [QIdxW-1:0] last);
    return (w.cur_ok && (page == w.cur_page)) || (w.next_ok && (page == after(w.cur_page, last)));
  endfunction

  function automatic logic [HostAddrW-1:0] slot_addr(
      input hn_fv_walk_state_t w, input logic [QIdxW-1:0] pos, input logic [3:0] mps,
      input logic [HostAddrW-1:0] key);
    logic [HostAddrW-1:0] offset;
    offset = (HostAddrW'(pos) << (w.wide ? 5 : 4)) & page_mask(mps);
    return list_content(key, list_entry(w.base, page_of(pos, w.wide, mps))) | offset;
  endfunction

endpackage
