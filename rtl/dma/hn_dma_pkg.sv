// Messages between the data mover and its read and write engines.
package hn_dma_pkg;
  import hn_pkg::*;

  localparam int unsigned ReqSlots = 64;  // DATA requests held at once
  localparam int unsigned SlotW = $clog2(ReqSlots);
  localparam int unsigned BurstLenW = $clog2(MaxBurstBytes + 1);  // 10
  localparam int unsigned BeatW = 4;  // beats minus one, up to 16 beats
  localparam int unsigned LaneW = $clog2(LineDws);
  localparam int unsigned BufDwW = BufAddrW - 2;  // dword address in the buffer
  localparam int unsigned PageOffW = 12;  // offset inside a 4 KiB host page
  localparam int unsigned PageNumW = HostAddrW - PageOffW;
  localparam int unsigned CountW = 8;  // bursts and staged lines per request

  // One AXI burst, cut at a 512-byte host boundary so it never crosses 4 KiB
  typedef struct packed {
    logic [SlotW-1:0]     slot;
    logic [HostAddrW-1:0] host_addr;
    logic [BurstLenW-1:0] bytes;
    logic [BufDwW-1:0]    buf_dw;     // buffer dword of the first byte
    logic                 noop;       // no access, only closes the request
    logic                 req_last;   // last burst of the DATA request
    logic                 to_host;
    hn_pi_mark_t          mark;       // PI slot of a host-to-controller request with a pass
  } hn_dma_burst_t;

  // Placement of a burst in host lines and buffer lines
  typedef struct packed {
    logic [BeatW-1:0]    beats_m1;
    logic [LaneW-1:0]    first_lane;  // host lane of the first dword
    logic [LaneW-1:0]    last_lane;  // host lane of the last dword
    logic [BufLineW-1:0] base_line;  // buffer line that host lane 0 of beat 0 maps to
    logic [LaneW-1:0]    shift;  // buffer lane of host lane 0
  } hn_dma_place_t;

  function automatic hn_dma_place_t hn_dma_place(
      input logic [8:2] host_dw, input logic [BurstLenW-1:2] dws, input logic [BufDwW-1:0] buf_dw);
    hn_dma_place_t p;
    logic [8:2] end_dw;
    logic [BufDwW-1:0] base;
    end_dw = host_dw + 7'(dws - 1'b1);
    p.beats_m1 = end_dw[8:5] - host_dw[8:5];
    p.first_lane = host_dw[4:2];
    p.last_lane = end_dw[4:2];
    base = buf_dw - BufDwW'(host_dw[4:2]);
    p.base_line = base[BufDwW-1:LaneW];
    p.shift = base[LaneW-1:0];
    return p;
  endfunction

  // Dword lanes of a beat that fall inside the burst
  function automatic logic [LineDws-1:0] hn_dma_lanes(input logic first, input logic last,
                                                      input logic [LaneW-1:0] first_lane,
                                                      input logic [LaneW-1:0] last_lane);
    logic [LineDws-1:0] mask;
    for (int lane = 0; lane < LineDws; lane++) begin
      mask[lane] = (!first || (lane >= 32'(first_lane))) && (!last || (lane <= 32'(last_lane)));
    end
    return mask;
  endfunction

endpackage
