// Internal types, sizes and CRC matrices of the protection information engine.
package hn_pi_pkg;
  import hn_pkg::*;

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned DwPosW = $clog2(LineDws);  // dword inside a line
  localparam int unsigned DwCntW = DwPosW + 1;  // 0 to 8 dwords
  localparam int unsigned RecW = 7;  // block of a request, 65536 / 520 = 126 at most
  localparam int unsigned BlkW = XferLenW - 9 + 1;  // block of a command
  localparam int unsigned RunW = 11;  // dwords of one record, (4096 + 128) / 4 at most
  localparam int unsigned MdDwW = MdUnitW + 1;  // metadata dwords, 2 to 32
  // request in flight inside a lane, the proof shrinks it
`ifdef HN_PI_HANDLE_W
  localparam int unsigned HandleW = `HN_PI_HANDLE_W;
`else
  localparam int unsigned HandleW = 2;
`endif
  localparam int unsigned NumHandles = 1 << HandleW;
  localparam int unsigned MinBlockDws = 512 / 4;  // LBA data size 512 << lbads

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  // A pass handed to a lane
  typedef struct packed {
    logic                ext;
    logic                pi_first;
    logic [1:0]          pi_type;
    logic [MdUnitW-1:0]  md_units;
    logic [1:0]          lbads;
    logic                insert;
    logic [2:0]          prchk;
    logic [31:0]         ilbrt;
    logic [15:0]         lbat;
    logic [15:0]         lbatm;
    logic [BufAddrW-1:0] buf_addr;
    logic [RecW-1:0]     blocks;
    logic [BlkW-1:0]     first_block;  // offset / D
  } hn_pi_lreq_t;

  // What a to-buffer result needs to end its request
  typedef struct packed {
    logic [PiSlotW-1:0] slot;
    logic [TagW-1:0]    tag;
    logic [GenW-1:0]    gen;
    logic [ReqIdW-1:0]  reqid;
    logic               fw;
  } hn_pi_owner_t;

  // What the pipeline behind the sequencer needs of a request
  typedef struct packed {
    logic        insert;
    logic [2:0]  prchk;
    logic [1:0]  pi_type;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
  } hn_pi_param_t;

  typedef enum logic [2:0] {
    PiPass     = 3'd0,
    PiGuardErr = 3'd1,
    PiAppErr   = 3'd2,
    PiRefErr   = 3'd3,
    PiAborted  = 3'd4
  } hn_pi_code_e;

  // Start value of a segment's guard state
  typedef enum logic [1:0] {
    InitRun   = 2'd0,  // the record goes on from the last step
    InitZero  = 2'd1,
    InitStore = 2'd2   // partial guard kept from the data region
  } hn_pi_init_e;

  // One step of a lane: part of a line with at most two record ends. The close
  // record is the one open at the step start, the open record the one after it.
  typedef struct packed {
    logic                noline;     // aborted end, no line
    logic                aborted;
    logic                req_first;
    logic                req_last;
    logic                line_last;  // last step on its line
    logic                event_out;  // ends with a buffer write or a result
    logic                checks;     // records of this step carry PI
    logic                store_wr;   // the close record ends in the data region
    logic [HandleW-1:0]  handle;
    logic [BufLineW-1:0] line;
    logic [RecW-1:0]     rec;        // close record
    logic [BlkW-1:0]     blk;
    hn_pi_init_e         c_init;
    logic [DwCntW-1:0]   c_count;    // covered dwords of the close record
    logic [DwCntW-1:0]   c_gap;      // dwords after them in the line
    logic                c_end;
    logic                c_pi0;
    logic                c_pi1;
    logic [DwPosW-1:0]   c_pi0_pos;
    logic [DwPosW-1:0]   c_pi1_pos;
    logic                o_valid;
    logic                o_store;
    logic [DwCntW-1:0]   o_count;
    logic [DwCntW-1:0]   o_gap;
    logic                o_end;
    logic                o_pi0;
    logic                o_pi1;
    logic [DwPosW-1:0]   o_pi0_pos;
    logic [DwPosW-1:0]   o_pi1_pos;
  } hn_pi_step_t;

  // Lane output in order: a PI write, a result, or both
  typedef struct packed {
    logic                wr;
    logic [BufLineW-1:0] line;
    logic [LineBits-1:0] wdata;
    logic [LineDws-1:0]  den;
    logic                res;
    hn_pi_code_e         code;
    logic [HandleW-1:0]  handle;
  } hn_pi_event_t;

  // ---------------------------------------------------------------------------
  // CRC MATRICES
  // ---------------------------------------------------------------------------
  // The guard register after one more message bit, most significant bit first
  function automatic logic [15:0] crc_bit(input logic [15:0] crc, input logic bit_in,
                                          input logic [15:0] poly);
    return {crc[14:0], 1'b0} ^ (((crc[15] ^ bit_in) == 1'b1) ? poly : 16'h0000);
  endfunction

  // Row o holds the register bits that output bit o takes after `bits` zero bits.
  function automatic logic [15:0][15:0] crc_state_matrix(input logic [15:0] poly,
                                                         input int unsigned bits);
    logic [15:0][15:0] rows;
    logic [15:0] column;
    rows = '0;
    for (int unsigned in_bit = 0; in_bit < 16; in_bit++) begin
      column = 16'h0001 << in_bit;
      for (int unsigned step = 0; step < bits; step++) column = crc_bit(column, 1'b0, poly);
      for (int unsigned out_bit = 0; out_bit < 16; out_bit++) begin
        rows[out_bit][in_bit] = column[out_bit];
      end
    end
    return rows;
  endfunction

  // Row o holds the line bits that output bit o takes from a zero register. Byte b
  // is line[8b+:8] and goes in b order, its bit 7 first, so message bit m sits at
  // line bit 8 * (m / 8) + 7 - m % 8 and reaches the end through 255 - m zero bits.
  function automatic logic [15:0][LineBits-1:0] crc_data_matrix(input logic [15:0] poly);
    logic [15:0][LineBits-1:0] rows;
    logic [15:0] column;
    logic [$clog2(LineBits)-1:0] line_bit;
    rows   = '0;
    column = poly;
    for (int message_bit = LineBits - 1; message_bit >= 0; message_bit--) begin
      line_bit = $clog2(LineBits)'(8 * (message_bit / 8) + 7 - (message_bit % 8));
      for (int unsigned out_bit = 0; out_bit < 16; out_bit++) begin
        rows[out_bit][line_bit] = column[out_bit];
      end
      column = crc_bit(column, 1'b0, poly);
    end
    return rows;
  endfunction

  // Register maps for 0 to 8 zero dwords
  function automatic logic [LineDws:0][15:0][15:0] crc_dword_matrices(input logic [15:0] poly);
    logic [LineDws:0][15:0][15:0] maps;
    for (int unsigned dwords = 0; dwords <= LineDws; dwords++) begin
      maps[dwords] = crc_state_matrix(poly, DwBits * dwords);
    end
    return maps;
  endfunction

  function automatic logic [15:0] crc_apply(input logic [15:0][15:0] rows,
                                            input logic [15:0] state);
    logic [15:0] result;
    for (int unsigned out_bit = 0; out_bit < 16; out_bit++) begin
      result[out_bit] = ^(rows[out_bit] & state);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // PI TUPLE
  // ---------------------------------------------------------------------------
  // The tuple is big-endian and a line holds byte b in bits 8b+7:8b, so a PI dword
  // read from a line and byte swapped gives {guard, application tag} or the
  // reference tag.
  function automatic logic [DwBits-1:0] pi_swap(input logic [DwBits-1:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

endpackage
