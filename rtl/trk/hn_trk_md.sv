// PI part of the tracker record and the block checks of a DATA request, made while it waits.
module hn_trk_md
  import hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // DATA request on offer and its admission
    input logic         data_valid_i,
    input hn_data_req_t data_i,
    input logic         data_take_i,

    // record written this cycle
    input logic                  rec_we_i,
    input logic       [TagW-1:0] rec_tag_i,
    input hn_pi_cmd_t            rec_pi_i,

    // PI part of the record of the request on offer, held through its second stage
    output hn_pi_cmd_t pi_o,

    output logic checked_o,    // the request may be admitted
    output logic range_bad_o,  // of the request admitted in the cycle before
    output logic total_bad_o
);
  `include "hn_assert.svh"

  localparam int unsigned LbaShift = 9;  // 512 bytes << lbads
  localparam int unsigned BlockW = XferLenW - LbaShift;  // blocks of a total, up to 1,023
  localparam int unsigned BufBlockW = 8;  // blocks of a request in the buffer, saturated
  localparam int unsigned ProdW = BufBlockW + MdUnitW;
  localparam int unsigned RoomW = XferLenW + 2;  // signed byte room
  localparam int unsigned NumLbads = 4;
  localparam int unsigned NumMdUnits = 1 << MdUnitW;

  typedef enum logic [1:0] {
    MdIdle  = 2'd0,  // nothing read for the request on offer
    MdRead  = 2'd1,  // its PI word arrives this cycle
    MdCalc  = 2'd2,  // format fields registered
    MdReady = 2'd3   // product and host total registered
  } md_phase_e;

  // ---------------------------------------------------------------------------
  // READ OF THE PI WORD
  // ---------------------------------------------------------------------------
  // The word is read again when a record of the same tag is written before the
  // request is admitted, so the checks and the transfer always use the record
  // that the request meets in the pipe. Nothing else reads this RAM, so the word
  // stays on its output through the request's second stage. The RAM has one
  // port, so that 2,048 words of the record take four macros: a record write
  // has it, and the read waits in MdIdle for a cycle without one.
  md_phase_e phase_q;
  logic restart;
  logic pi_re;
  hn_pi_cmd_t pi_word;

  assign restart = !data_valid_i || data_take_i || clear_i ||
      (rec_we_i && (rec_tag_i == data_i.tag));
  assign pi_re = data_valid_i && (phase_q == MdIdle) && !clear_i && !rec_we_i;
  assign checked_o = (phase_q == MdReady);

  hn_ram_1p #(
      .Words(NumTags),
      .Width($bits(hn_pi_cmd_t)),
      .Lanes(1)
  ) u_pi_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rec_we_i || pi_re),
      .we_i   (rec_we_i),
      .addr_i (rec_we_i ? rec_tag_i : data_i.tag),
      .wdata_i(rec_pi_i),
      .wmask_i(1'b1),
      .rdata_o(pi_word)
  );

  assign pi_o = pi_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= MdIdle;
    end else if (restart) begin
      phase_q <= MdIdle;
    end else begin
      unique case (phase_q)
        MdIdle:  phase_q <= pi_re ? MdRead : MdIdle;
        MdRead:  phase_q <= MdCalc;
        default: phase_q <= MdReady;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // BLOCK FIGURES
  // ---------------------------------------------------------------------------
  // With D = 512 << lbads and M = 8 x md_units, a request whose total, offset and
  // length are whole blocks holds length / D blocks in the buffer at D + M bytes
  // each, and an extended command that moves its metadata counts total / D
  // blocks of D + M host bytes. The buffer sum is taken as the data bytes plus
  // blocks x M, and the host total as a block count against the table. The word
  // of a 2,048-deep array arrives late, so its fields are registered as read,
  // the block figures of every LBADS come from the offer alone, and the product
  // is registered before it is compared. A request of more than 255 blocks
  // breaks the plain buffer rule, so its count saturates.
  logic [NumLbads-1:0][BufBlockW-1:0] len_blocks;
  logic [NumLbads-1:0][BlockW-1:0] total_blocks;
  logic [NumLbads-1:0] unaligned;
  logic [RoomW-1:0] buf_room;

  assign buf_room = RoomW'(BufBytes) - RoomW'(data_i.buf_addr) - RoomW'(data_i.length);

  always_comb begin
    logic [LbaShift+NumLbads-2:0] low;  // below the largest block size
    low = (LbaShift + NumLbads - 1)'(data_i.total | data_i.offset | data_i.length);
    for (int size = 0; size < NumLbads; size++) begin
      logic [BlockW-1:0] blocks;
      blocks = BlockW'(data_i.length >> (LbaShift + size));
      len_blocks[size] = (blocks > BlockW'({BufBlockW{1'b1}})) ? '1 : BufBlockW'(blocks);
      total_blocks[size] = BlockW'(data_i.total >> (LbaShift + size));
      unaligned[size] = ((low & ((1 << (LbaShift + size)) - 1)) != '0);
    end
  end

  // fields of the word
  logic valid_q;
  logic ext_q;
  logic pract_q;
  logic [1:0] lbads_q;
  logic [MdUnitW-1:0] md_units_q;
  logic [RoomW-1:0] buf_room_q;
  logic has_md;
  logic ext_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      ext_q <= 1'b0;
      pract_q <= 1'b0;
      lbads_q <= '0;
      md_units_q <= '0;
      buf_room_q <= '0;
    end else if (phase_q == MdRead) begin
      valid_q <= pi_word.fmt.valid;
      ext_q <= pi_word.fmt.ext;
      pract_q <= pi_word.pract;
      lbads_q <= pi_word.fmt.lbads;
      md_units_q <= pi_word.fmt.md_units;
      buf_room_q <= buf_room;
    end
  end

  assign has_md = valid_q && (md_units_q != '0);
  assign ext_moved = ext_q && !(pract_q && (md_units_q == MdUnitW'(1)));

  // product and host total
  logic [ProdW-1:0] buf_md_units_q;
  logic host_over_q;
  logic unaligned_q;
  logic has_md_q;
  logic [BlockW-1:0] host_limit;

  // Most blocks of D + M host bytes within the maximum transfer, by LBADS and MS.
  // The table is constant. MS above 16 cannot be written to the format table and
  // gets 0.
  logic [NumLbads-1:0][NumMdUnits-1:0][BlockW-1:0] host_limits;

  for (genvar size = 0; size < NumLbads; size++) begin : g_size
    for (genvar md = 0; md < NumMdUnits; md++) begin : g_md
      if (md <= MdUnitMax) begin : g_limit
        localparam int unsigned Limit = MaxXferBytes / ((512 << size) + 8 * md);
        assign host_limits[size][md] = BlockW'(Limit);
      end else begin : g_none
        assign host_limits[size][md] = '0;
      end
    end
  end

  assign host_limit = host_limits[lbads_q][md_units_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_md_units_q <= '0;
      host_over_q <= 1'b0;
      unaligned_q <= 1'b0;
      has_md_q <= 1'b0;
    end else if (phase_q == MdCalc) begin
      buf_md_units_q <= ProdW'(len_blocks[lbads_q]) * ProdW'(md_units_q);
      host_over_q <= ext_moved && (total_blocks[lbads_q] > host_limit);
      unaligned_q <= unaligned[lbads_q];
      has_md_q <= has_md;
    end
  end

  // ---------------------------------------------------------------------------
  // VIOLATIONS
  // ---------------------------------------------------------------------------
  // A negative room already breaks the plain buffer or total rule, and counts
  // here as well.
  logic buf_over;
  logic range_bad_q;
  logic total_bad_q;

  assign buf_over = $signed(RoomW'({buf_md_units_q, 3'b000})) > $signed(buf_room_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_bad_q <= 1'b0;
      total_bad_q <= 1'b0;
    end else if (data_take_i) begin
      range_bad_q <= has_md_q && (unaligned_q || buf_over);
      total_bad_q <= has_md_q && host_over_q;
    end
  end

  assign range_bad_o = range_bad_q;
  assign total_bad_o = total_bad_q;

  logic unused_bits;
  assign unused_bits = ^{data_i.gen, data_i.reqid, data_i.fw};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // offer held until taken
  logic offer_held;

  assign offer_held = data_valid_i && !data_take_i && !clear_i;

  // The word on the RAM output is the one read for the request checked
`ifndef SYNTHESIS
  logic [TagW-1:0] read_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_tag_q <= '0;
    else if (pi_re) read_tag_q <= data_i.tag;
  end
`endif

  `HN_ASSERT(take_checked_a, data_take_i |-> data_valid_i && checked_o)
  `HN_ASSERT(offer_stable_a, offer_held |=> clear_i || (data_valid_i && $stable(data_i)))
  `HN_ASSERT(read_before_checked_a, pi_re |=> !checked_o)
  `HN_ASSERT(word_of_offer_a, checked_o |-> (read_tag_q == data_i.tag))
  `HN_ASSERT_KNOWN(checked_known_a, checked_o)

endmodule
