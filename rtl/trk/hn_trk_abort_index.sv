// Set-associative index from {SQID, CID} to tag for Abort.
module hn_trk_abort_index
  import hn_pkg::*;
  import hn_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // set read, answered the next cycle
    input  logic            lookup_i,
    input  logic [QidW-1:0] lookup_sqid_i,
    input  logic [    15:0] lookup_cid_i,
    output logic            hit_o,
    output logic [TagW-1:0] hit_tag_o,
    output logic            room_o,
    output logic [WayW-1:0] room_way_o,

    // writes, at most one a cycle
    input logic            insert_i,
    input logic [TagW-1:0] insert_tag_i,
    input logic            remove_i,
    input logic [QidW-1:0] remove_sqid_i,
    input logic [    15:0] remove_cid_i,
    input logic [WayW-1:0] remove_way_i,
    input logic            wipe_i,
    input logic [SetW-1:0] wipe_set_i
);
  `include "hn_assert.svh"

  localparam int unsigned EntryW = $bits(hn_trk_way_t);
  localparam int unsigned RowW = IndexWays * EntryW;

  typedef hn_trk_way_t [IndexWays-1:0] row_t;

  // LOOKUP
  logic [SetW-1:0] set_q;
  logic [QidW-1:0] sqid_q;
  logic [15:0] cid_q;
  row_t rdata;
  row_t ways;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q  <= '0;
      sqid_q <= '0;
      cid_q  <= '0;
    end else if (lookup_i) begin
      set_q  <= hn_trk_hash(lookup_sqid_i, lookup_cid_i);
      sqid_q <= lookup_sqid_i;
      cid_q  <= lookup_cid_i;
    end
  end

  // WRITE PORT
  logic we;
  logic [SetW-1:0] waddr;
  logic [IndexWays-1:0] wmask;
  row_t wdata;

  always_comb begin
    we = insert_i || remove_i || wipe_i;
    waddr = set_q;
    wmask = '0;
    wdata = '0;
    if (wipe_i) begin
      waddr = wipe_set_i;
      wmask = '1;
    end else if (remove_i) begin
      waddr = hn_trk_hash(remove_sqid_i, remove_cid_i);
      wmask[remove_way_i] = 1'b1;
    end else if (insert_i) begin
      wmask[room_way_o] = 1'b1;
      wdata[room_way_o] = '{valid: 1'b1, sqid: sqid_q, cid: cid_q, tag: insert_tag_i};
    end
  end

  hn_ram_1r1w #(
      .Words(IndexSets),
      .Width(RowW),
      .Lanes(IndexWays)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .re_i   (lookup_i),
      .raddr_i(hn_trk_hash(lookup_sqid_i, lookup_cid_i)),
      .rdata_o(rdata)
  );

  // The RAM returns old data for a row written in the cycle of the read, so the
  // previous write is merged in here.
  logic last_we_q;
  logic [SetW-1:0] last_set_q;
  logic [IndexWays-1:0] last_mask_q;
  row_t last_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_we_q   <= 1'b0;
      last_set_q  <= '0;
      last_mask_q <= '0;
      last_data_q <= '0;
    end else begin
      last_we_q <= we;
      if (we) begin
        last_set_q  <= waddr;
        last_mask_q <= wmask;
        last_data_q <= wdata;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < IndexWays; w++) begin
      ways[w] = rdata[w];
      if (last_we_q && (last_set_q == set_q) && last_mask_q[w]) ways[w] = last_data_q[w];
    end
  end

  // MATCH AND ROOM
  always_comb begin
    hit_o = 1'b0;
    hit_tag_o = '0;
    room_o = 1'b0;
    room_way_o = '0;
    for (int w = IndexWays - 1; w >= 0; w--) begin
      if (ways[w].valid && (ways[w].sqid == sqid_q) && (ways[w].cid == cid_q)) begin
        hit_o = 1'b1;
        hit_tag_o = ways[w].tag;
      end
      if (!ways[w].valid) begin
        room_o = 1'b1;
        room_way_o = WayW'(w);
      end
    end
  end

  `HN_ASSERT(one_write_a, $onehot0({insert_i, remove_i, wipe_i}))
  `HN_ASSERT(insert_has_room_a, insert_i |-> room_o)
  `HN_ASSERT_KNOWN(we_known_a, we)

endmodule
