// Converts DATA request ranges of commands with metadata to host bytes.
module hn_prp_host
  import hn_pkg::*;
  import hn_prp_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  hn_xfer_t   in_i,
    input  logic       in_hint_i,
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output hn_xfer_t   out_o,
    output hn_prp_pi_t out_pi_o,
    output logic       out_hint_o,
    output logic       idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned SectorW = XferLenW - 9;  // 512-byte units of a transfer
  localparam int unsigned ProdW = SectorW + MdUnitW;  // 512-byte units times metadata units
  localparam int unsigned MdLowW = 18;  // metadata address bits summed with the offset
  localparam int unsigned MdHighW = HostAddrW - MdLowW;
  localparam int unsigned MdHalfW = MdHighW / 2;

  // ---------------------------------------------------------------------------
  // MODE
  // ---------------------------------------------------------------------------
  // The request is taken into a register first, so the multiply starts from
  // flops and not from the port.
  // Fields carried unchanged through the stages
  typedef struct packed {
    hn_data_req_t         req;
    logic                 to_host;
    logic [1:0]           psdt;
    logic [HostAddrW-1:0] dptr1;
    logic [HostAddrW-1:0] dptr2;
    hn_pi_mark_t          mark;
    logic [HostAddrW-1:0] mptr;
    logic [1:0]           lbads;
    hn_prp_map_e          map;
    logic                 convert;  // metadata interleaved in the host bytes
    logic                 hint;
  } carry_t;

  typedef struct packed {
    carry_t             carry;
    logic [MdUnitW-1:0] md_count;  // zero without metadata
  } take_t;

  logic  t_valid_q;
  logic  t_ready;
  take_t t_q;
  take_t t_d;
  logic  a_valid_q;
  logic  a_ready;
  logic  p_valid_q;
  logic  p_ready;
  logic  b_valid_q;
  logic  b_ready;

  logic  has_md;
  logic  md_moved;

  always_comb begin
    has_md = in_i.pi.fmt.valid && (in_i.pi.fmt.md_units != '0);
    md_moved = !(in_i.pi.pract && (in_i.pi.fmt.md_units == MdUnitW'(1)));

    t_d = '0;
    t_d.carry.req = in_i.req;
    t_d.carry.to_host = in_i.to_host;
    t_d.carry.psdt = in_i.psdt;
    t_d.carry.dptr1 = in_i.dptr1;
    t_d.carry.dptr2 = in_i.dptr2;
    t_d.carry.mark = in_i.mark;
    t_d.carry.mptr = in_i.pi.mptr;
    t_d.carry.lbads = in_i.pi.fmt.lbads;
    t_d.carry.convert = has_md && in_i.pi.fmt.ext && md_moved;
    t_d.carry.hint = in_hint_i;
    t_d.md_count = has_md ? in_i.pi.fmt.md_units : '0;
    if (!has_md) t_d.carry.map = MapPlain;
    else if (in_i.pi.fmt.ext) t_d.carry.map = md_moved ? MapPlain : MapGap;
    else t_d.carry.map = md_moved ? MapMeta : MapPlain;
  end

  assign t_ready = !t_valid_q || a_ready;
  assign in_ready_o = t_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
      t_q       <= '0;
    end else if (t_ready) begin
      t_valid_q <= in_valid_i;
      if (in_valid_i) t_q <= t_d;
    end
  end

  // ---------------------------------------------------------------------------
  // PARTIAL PRODUCTS
  // ---------------------------------------------------------------------------
  // The ranges are whole blocks, so the 512-byte count is the block count
  // shifted up by LBADS. It is multiplied as it is and the product shifted
  // back once summed, which keeps the shift select off the multiply. The
  // metadata units are split at bit 3, and the two partial products are
  // summed in the next stage, because the whole multiply does not fit a cycle.
  localparam int unsigned MdSplit = 3;
  localparam int unsigned LowW = SectorW + MdSplit;
  localparam int unsigned HighW = SectorW + MdUnitW - MdSplit;

  typedef struct packed {
    logic [LowW-1:0]  low;
    logic [HighW-1:0] high;
  } partial_t;

  typedef struct packed {
    carry_t   carry;
    partial_t total_part;
    partial_t offset_part;
    partial_t length_part;
  } partial_prod_t;

  function automatic partial_t multiply_part(input logic [SectorW-1:0] sectors,
                                             input logic [MdUnitW-1:0] md_units);
    partial_t part;
    part.low  = LowW'(sectors) * LowW'(md_units[MdSplit-1:0]);
    part.high = HighW'(sectors) * HighW'(md_units[MdUnitW-1:MdSplit]);
    return part;
  endfunction

  partial_prod_t a_q;
  partial_prod_t a_d;

  always_comb begin
    a_d.carry = t_q.carry;
    a_d.total_part = multiply_part(t_q.carry.req.total[XferLenW-1:9], t_q.md_count);
    a_d.offset_part = multiply_part(t_q.carry.req.offset[XferLenW-1:9], t_q.md_count);
    a_d.length_part = multiply_part(t_q.carry.req.length[XferLenW-1:9], t_q.md_count);
  end

  assign a_ready = !a_valid_q || p_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_q       <= '0;
    end else if (a_ready) begin
      a_valid_q <= t_valid_q;
      if (t_valid_q) a_q <= a_d;
    end
  end

  // ---------------------------------------------------------------------------
  // PRODUCTS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    carry_t            carry;
    logic [MdLowW-1:0] total_md;
    logic [MdLowW-1:0] offset_md;
    logic [MdLowW-1:0] length_md;
  } product_t;

  // Metadata bytes of a range: its blocks times the metadata units times 8
  function automatic logic [MdLowW-1:0] md_bytes(input partial_t part, input logic [1:0] lbads);
    logic [ProdW-1:0] prod;
    prod = ProdW'(part.low) + (ProdW'(part.high) << MdSplit);
    return MdLowW'({prod >> lbads, 3'b000});
  endfunction

  product_t p_q;
  product_t p_d;

  always_comb begin
    p_d.carry = a_q.carry;
    p_d.total_md = md_bytes(a_q.total_part, a_q.carry.lbads);
    p_d.offset_md = md_bytes(a_q.offset_part, a_q.carry.lbads);
    p_d.length_md = md_bytes(a_q.length_part, a_q.carry.lbads);
  end

  assign p_ready = !p_valid_q || b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
      p_q       <= '0;
    end else if (p_ready) begin
      p_valid_q <= a_valid_q;
      if (a_valid_q) p_q <= p_d;
    end
  end

  // ---------------------------------------------------------------------------
  // HOST BYTES
  // ---------------------------------------------------------------------------
  hn_xfer_t b_xfer_q;
  hn_prp_pi_t b_pi_q;
  logic b_hint_q;
  hn_xfer_t b_xfer_d;
  hn_prp_pi_t b_pi_d;

  // The metadata address adds the offset's metadata bytes to its low bits and
  // selects the upper part or its increment, prepared in halves beside the sum.
  logic [MdLowW:0] md_low;
  logic [MdHalfW-1:0] md_high_low_inc;
  logic [MdHighW-MdHalfW-1:0] md_high_up_inc;
  logic [MdHighW-1:0] md_high;
  logic [MdHighW-1:0] md_high_inc;

  logic [MdLowW-1:0] total_md;
  logic [MdLowW-1:0] offset_md;
  logic [MdLowW-1:0] length_md;

  always_comb begin
    total_md = p_q.total_md;
    offset_md = p_q.offset_md;
    length_md = p_q.length_md;
    md_low = {1'b0, p_q.carry.mptr[MdLowW-1:0]} + {1'b0, offset_md};
    md_high = p_q.carry.mptr[HostAddrW-1:MdLowW];
    md_high_low_inc = md_high[MdHalfW-1:0] + 1'b1;
    md_high_up_inc = md_high[MdHighW-1:MdHalfW] + 1'b1;
    md_high_inc = {
      (&md_high[MdHalfW-1:0]) ? md_high_up_inc : md_high[MdHighW-1:MdHalfW], md_high_low_inc
    };

    b_xfer_d = '0;
    b_xfer_d.req = p_q.carry.req;
    if (p_q.carry.convert) begin
      b_xfer_d.req.total  = p_q.carry.req.total + XferLenW'(total_md);
      b_xfer_d.req.offset = p_q.carry.req.offset + XferLenW'(offset_md);
      b_xfer_d.req.length = p_q.carry.req.length + XferLenW'(length_md);
    end
    b_xfer_d.to_host = p_q.carry.to_host;
    b_xfer_d.psdt = p_q.carry.psdt;
    b_xfer_d.dptr1 = p_q.carry.dptr1;
    b_xfer_d.dptr2 = p_q.carry.dptr2;
    b_xfer_d.mark = p_q.carry.mark;

    b_pi_d = '0;
    b_pi_d.mark = p_q.carry.mark;
    b_pi_d.map = p_q.carry.map;
    b_pi_d.lbads = p_q.carry.lbads;
    if (p_q.carry.map == MapMeta) begin
      b_pi_d.base    = p_q.carry.req.buf_addr + BufAddrW'(p_q.carry.req.length);
      b_pi_d.md_host = {md_low[MdLowW] ? md_high_inc : md_high, md_low[MdLowW-1:0]};
      b_pi_d.md_len  = PageLenW'(length_md);
    end else begin
      b_pi_d.base = p_q.carry.req.buf_addr;
    end
  end

  assign b_ready = !b_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_xfer_q  <= '0;
      b_pi_q    <= '0;
      b_hint_q  <= 1'b0;
    end else if (b_ready) begin
      b_valid_q <= p_valid_q;
      if (p_valid_q) begin
        b_xfer_q <= b_xfer_d;
        b_pi_q   <= b_pi_d;
        b_hint_q <= p_q.carry.hint;
      end
    end
  end

  assign out_valid_o = b_valid_q;
  assign out_o = b_xfer_q;
  assign out_pi_o = b_pi_q;
  assign out_hint_o = b_hint_q;
  assign idle_o = !t_valid_q && !a_valid_q && !p_valid_q && !b_valid_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `HN_ASSERT_STABLE(out_stable_a, out_valid_o, out_ready_i, {out_o, out_pi_o, out_hint_o})
  `HN_ASSERT(units_in_range_a, in_valid_i |-> (in_i.pi.fmt.md_units <= MdUnitW'(MdUnitMax)))
`ifndef SYNTHESIS
  logic [XferLenW-1:0] in_ranges;
  logic [XferLenW-1:0] in_block_mask;

  assign in_ranges = in_i.req.total | in_i.req.offset | in_i.req.length;
  assign in_block_mask = (XferLenW'(512) << in_i.pi.fmt.lbads) - 1'b1;
`endif

  `HN_ASSERT(whole_blocks_a, in_valid_i && has_md |-> ((in_ranges & in_block_mask) == '0))
  // A hint whose host bytes pass 256 KiB is dropped at placement.
  `HN_ASSERT(host_total_in_range_a,
             out_valid_o && !out_hint_o |-> (32'(out_o.req.total) <= MaxXferBytes))
  `HN_ASSERT(host_range_in_total_a,
             out_valid_o |-> (out_o.req.offset + out_o.req.length <= out_o.req.total))
  `HN_ASSERT(md_dword_aligned_a,
             out_valid_o && (out_pi_o.map == MapMeta) |-> (out_pi_o.md_host[1:0] == 2'b00))
  `HN_COVER(convert_c, p_valid_q && b_ready && p_q.carry.convert)
  `HN_COVER(stall_c, t_valid_q && a_valid_q && p_valid_q && b_valid_q && !out_ready_i)
  `HN_COVER(md_high_carry_c, p_valid_q && b_ready && (p_q.carry.map == MapMeta) && md_low[MdLowW])

endmodule
