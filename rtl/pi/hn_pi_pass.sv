// Pipeline of a PI lane: guard CRC, PI checks and the tuples it inserts.
module hn_pi_pass
  import hn_pkg::*;
  import hn_pi_pkg::*;
#(
    parameter bit Insert = 1'b1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          step_valid_i,
    output logic                          step_pop_o,
    input  hn_pi_step_t                   step_i,
    input  logic                          line_valid_i,
    output logic                          line_pop_o,
    input  logic         [  LineBits-1:0] line_i,
    input  logic                          event_room_i,
    output logic                          event_reserve_o,
    input  hn_pi_param_t [NumHandles-1:0] params_i,
    output logic                          event_valid_o,
    output hn_pi_event_t                  event_o,
    output logic                          busy_o
);
  `include "hn_assert.svh"

  localparam int unsigned StoreWords = (1 << RecW) / 2;  // one bank for even, one for odd records
  localparam int unsigned StoreAddrW = RecW - 1;
  localparam int unsigned NumPiDws = 4;  // close PI dwords 0 and 1, open PI dwords 0 and 1
  localparam logic [LineDws:0][15:0][15:0] DwordRows = crc_dword_matrices(PiCrcPoly);

  typedef logic [NumPiDws-1:0][DwBits-1:0] pi_dws_t;

  // The covered dwords, with gap dwords after them, moved to the end of a zero
  // line. A zero register sees leading zero bytes as nothing, so the CRC of that
  // line is the segment's own.
  function automatic logic [LineBits-1:0] segment(input logic [LineBits-1:0] line,
                                                  input logic [DwCntW-1:0] count,
                                                  input logic [DwCntW-1:0] gap);
    logic [LineBits-1:0] shifted;
    shifted = line << {gap, 5'b00000};
    for (int unsigned dw = 0; dw < LineDws; dw++) begin
      if (DwCntW'(dw) < DwCntW'(LineDws) - count) shifted[dw*DwBits+:DwBits] = '0;
    end
    return shifted;
  endfunction

  // Counts past 8 never occur and read the 8-dword map, so every index is real.
  function automatic logic [15:0] advance(input logic [15:0] state,
                                          input logic [DwCntW-1:0] dwords);
    logic [(1<<DwCntW)-1:0][15:0] moved;
    for (int unsigned count = 0; count < (1 << DwCntW); count++) begin
      moved[count] = crc_apply(DwordRows[(count<LineDws)?count : LineDws], state);
    end
    return moved[dwords];
  endfunction

  // Escapes first, then guard, application tag and reference tag
  function automatic hn_pi_code_e check(
      input logic [2:0] prchk, input logic [1:0] pi_type, input logic [15:0] lbat,
      input logic [15:0] lbatm, input logic [15:0] guard, input logic [DwBits-1:0] dword0,
      input logic [DwBits-1:0] dword1, input logic [31:0] ref_tag);
    logic [DwBits-1:0] tags;
    logic [31:0] stored_ref;
    logic escape;
    hn_pi_code_e code;
    tags = pi_swap(dword0);
    stored_ref = pi_swap(dword1);
    if (pi_type == 2'd3) escape = (tags[15:0] == 16'hFFFF) && (stored_ref == 32'hFFFF_FFFF);
    else escape = (tags[15:0] == 16'hFFFF);
    if (escape) code = PiPass;
    else if (prchk[PrchkGuard] && (tags[31:16] != guard)) code = PiGuardErr;
    else if (prchk[PrchkApp] && ((tags[15:0] & lbatm) != (lbat & lbatm))) code = PiAppErr;
    else if (prchk[PrchkRef] && (pi_type != 2'd3) && (stored_ref != ref_tag)) code = PiRefErr;
    else code = PiPass;
    return code;
  endfunction

  // ---------------------------------------------------------------------------
  // TAKE
  // ---------------------------------------------------------------------------
  logic go;
  logic [LineBits-1:0] line;
  logic [31:0] take_ilbrt;

  assign go = step_valid_i && (step_i.noline || line_valid_i)
            && (!step_i.event_out || event_room_i);
  assign step_pop_o = go;
  assign line_pop_o = go && step_i.line_last && !step_i.noline;
  assign event_reserve_o = go && step_i.event_out;
  assign line = step_i.noline ? '0 : line_i;
  assign take_ilbrt = params_i[step_i.handle].ilbrt;

  // Partial guards of the data region, even and odd records in their own banks,
  // so the close and the open record of a step read one bank each.
  logic [1:0] store_re;
  logic [1:0][StoreAddrW-1:0] store_raddr;
  logic [1:0][15:0] store_rdata;
  logic [1:0] store_we;
  logic [StoreAddrW-1:0] store_waddr;
  logic [15:0] store_wdata;
  logic c_read;
  logic o_read;

  assign c_read = go && (step_i.c_init == InitStore);
  assign o_read = go && step_i.o_valid && step_i.o_store;

  always_comb begin
    store_re[0] = (c_read && !step_i.rec[0]) || (o_read && step_i.rec[0]);
    store_re[1] = (c_read && step_i.rec[0]) || (o_read && !step_i.rec[0]);
    store_raddr[0] = step_i.rec[RecW-1:1] + StoreAddrW'(step_i.rec[0]);
    store_raddr[1] = step_i.rec[RecW-1:1];
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_store
    hn_ram_1r1w #(
        .Words(StoreWords),
        .Width(16)
    ) u_store (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (store_we[bank]),
        .waddr_i(store_waddr),
        .wdata_i(store_wdata),
        .wmask_i(1'b1),
        .re_i   (store_re[bank]),
        .raddr_i(store_raddr[bank]),
        .rdata_o(store_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // SEGMENTS
  // ---------------------------------------------------------------------------
  logic p1_valid_q;
  hn_pi_step_t p1_step_q;
  logic [LineBits-1:0] p1_close_q;
  logic [LineBits-1:0] p1_open_q;
  pi_dws_t p1_pi_q;
  logic [31:0] p1_ilbrt_q;
  logic [BlkW-1:0] p1_c_blk_q;
  logic [BlkW-1:0] p1_o_blk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) p1_valid_q <= 1'b0;
    else p1_valid_q <= go;
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      p1_step_q  <= step_i;
      p1_close_q <= segment(line, step_i.c_count, step_i.c_gap);
      p1_open_q  <= segment(line, step_i.o_count, step_i.o_gap);
      p1_pi_q[0] <= line[step_i.c_pi0_pos*DwBits+:DwBits];
      p1_pi_q[1] <= line[step_i.c_pi1_pos*DwBits+:DwBits];
      p1_pi_q[2] <= line[step_i.o_pi0_pos*DwBits+:DwBits];
      p1_pi_q[3] <= line[step_i.o_pi1_pos*DwBits+:DwBits];
      p1_ilbrt_q <= take_ilbrt;
      p1_c_blk_q <= step_i.blk;
      p1_o_blk_q <= step_i.blk + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // LINE CRC AND REFERENCE TAGS
  // ---------------------------------------------------------------------------
  logic [15:0] close_crc;
  logic [15:0] open_crc;

  hn_pi_crc_line u_close_crc (
      .crc_i (16'h0000),
      .line_i(p1_close_q),
      .crc_o (close_crc)
  );

  hn_pi_crc_line u_open_crc (
      .crc_i (16'h0000),
      .line_i(p1_open_q),
      .crc_o (open_crc)
  );

  // Store reads miss the writes of the two steps ahead, which the write of this
  // cycle and the one kept from the last cycle supply.
  logic p2_valid_q;
  hn_pi_step_t p2_step_q;
  logic [15:0] p2_close_crc_q;
  logic [15:0] p2_open_crc_q;
  logic [DwCntW-1:0] p2_c_count_q;
  logic [DwCntW-1:0] p2_o_count_q;
  logic [15:0] p2_c_stored_q;
  logic [15:0] p2_o_stored_q;
  pi_dws_t p2_pi_q;
  logic [31:0] p2_c_ref_q;
  logic [31:0] p2_o_ref_q;

  logic wr_now;
  logic [15:0] close_state;
  logic wr_last_q;
  logic [RecW-1:0] wr_last_rec_q;
  logic [HandleW-1:0] wr_last_handle_q;
  logic [15:0] wr_last_value_q;
  logic [RecW-1:0] p1_o_rec;
  logic [15:0] c_stored;
  logic [15:0] o_stored;

  assign p1_o_rec = p1_step_q.rec + 1'b1;

  always_comb begin
    c_stored = p1_step_q.rec[0] ? store_rdata[1] : store_rdata[0];
    o_stored = p1_step_q.rec[0] ? store_rdata[0] : store_rdata[1];
    if (wr_now && (p2_step_q.rec == p1_step_q.rec) && (p2_step_q.handle == p1_step_q.handle)) begin
      c_stored = close_state;
    end else if (wr_last_q && (wr_last_rec_q == p1_step_q.rec)
                 && (wr_last_handle_q == p1_step_q.handle)) begin
      c_stored = wr_last_value_q;
    end
    if (wr_now && (p2_step_q.rec == p1_o_rec) && (p2_step_q.handle == p1_step_q.handle)) begin
      o_stored = close_state;
    end else if (wr_last_q && (wr_last_rec_q == p1_o_rec)
                 && (wr_last_handle_q == p1_step_q.handle)) begin
      o_stored = wr_last_value_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) p2_valid_q <= 1'b0;
    else p2_valid_q <= p1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_step_q <= p1_step_q;
      p2_close_crc_q <= close_crc;
      p2_open_crc_q <= open_crc;
      p2_c_count_q <= p1_step_q.c_count;
      p2_o_count_q <= p1_step_q.o_count;
      p2_c_stored_q <= c_stored;
      p2_o_stored_q <= o_stored;
      p2_pi_q <= p1_pi_q;
      p2_c_ref_q <= p1_ilbrt_q + 32'(p1_c_blk_q);
      p2_o_ref_q <= p1_ilbrt_q + 32'(p1_o_blk_q);
    end
  end

  // ---------------------------------------------------------------------------
  // GUARD STATE
  // ---------------------------------------------------------------------------
  // A segment of n dwords from register S gives A^n S xor the CRC of its bytes
  // from zero, with A the step of one zero dword.
  logic [15:0] run_q;  // guard register of the record left open
  logic [15:0] c_start;
  logic [15:0] o_start;
  logic [15:0] open_state;

  always_comb begin
    unique case (p2_step_q.c_init)
      InitRun:   c_start = run_q;
      InitStore: c_start = p2_c_stored_q;
      default:   c_start = 16'h0000;
    endcase
    o_start = p2_step_q.o_store ? p2_o_stored_q : 16'h0000;
    close_state = advance(c_start, p2_c_count_q) ^ p2_close_crc_q;
    open_state = advance(o_start, p2_o_count_q) ^ p2_open_crc_q;
  end

  assign wr_now = p2_valid_q && p2_step_q.c_end && p2_step_q.store_wr;
  assign store_waddr = p2_step_q.rec[RecW-1:1];
  assign store_wdata = close_state;
  assign store_we[0] = wr_now && !p2_step_q.rec[0];
  assign store_we[1] = wr_now && p2_step_q.rec[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      wr_last_q <= 1'b0;
      wr_last_rec_q <= '0;
      wr_last_handle_q <= '0;
      wr_last_value_q <= '0;
    end else begin
      if (p2_valid_q) run_q <= p2_step_q.o_valid ? open_state : close_state;
      wr_last_q <= wr_now;
      if (wr_now) begin
        wr_last_rec_q <= p2_step_q.rec;
        wr_last_handle_q <= p2_step_q.handle;
        wr_last_value_q <= close_state;
      end
    end
  end

  logic p3_valid_q;
  // Fields that earlier stages used ride along unread.
  /* verilator lint_off UNUSEDSIGNAL */
  hn_pi_step_t p3_step_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] p3_c_guard_q;
  logic [15:0] p3_o_guard_q;
  pi_dws_t p3_pi_q;
  logic [31:0] p3_c_ref_q;
  logic [31:0] p3_o_ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) p3_valid_q <= 1'b0;
    else p3_valid_q <= p2_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_step_q <= p2_step_q;
      p3_c_guard_q <= close_state;
      p3_o_guard_q <= open_state;
      p3_pi_q <= p2_pi_q;
      p3_c_ref_q <= p2_c_ref_q;
      p3_o_ref_q <= p2_o_ref_q;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // A lane that never inserts does not read ILBRT here.
  /* verilator lint_off UNUSEDSIGNAL */
  hn_pi_param_t param;
  /* verilator lint_on UNUSEDSIGNAL */
  logic checking;
  logic [1:0] hold_valid_q;  // PI dwords of the open record seen in earlier lines
  logic [1:0][DwBits-1:0] hold_q;
  logic [DwBits-1:0] c_dword0;
  logic [DwBits-1:0] c_dword1;
  hn_pi_code_e c_code;
  hn_pi_code_e o_code;
  hn_pi_code_e fail_q;
  hn_pi_code_e fail_before;
  hn_pi_code_e fail_after;
  logic o_goes_on;

  assign param = params_i[p3_step_q.handle];
  assign checking = p3_step_q.checks && !(Insert && param.insert);
  assign c_dword0 = p3_step_q.c_pi0 ? p3_pi_q[0] : hold_q[0];
  assign c_dword1 = p3_step_q.c_pi1 ? p3_pi_q[1] : hold_q[1];
  assign o_goes_on = p3_step_q.o_valid && !p3_step_q.o_end;

  always_comb begin
    c_code = PiPass;
    o_code = PiPass;
    if (checking && p3_step_q.c_end) begin
      c_code = check(
        param.prchk,
        param.pi_type,
        param.lbat,
        param.lbatm,
        p3_c_guard_q,
        c_dword0,
        c_dword1,
        p3_c_ref_q
      );
    end
    if (checking && p3_step_q.o_end) begin
      o_code = check(
        param.prchk,
        param.pi_type,
        param.lbat,
        param.lbatm,
        p3_o_guard_q,
        p3_pi_q[2],
        p3_pi_q[3],
        p3_o_ref_q
      );
    end
    fail_before = p3_step_q.req_first ? PiPass : fail_q;
    if (fail_before != PiPass) fail_after = fail_before;
    else if (c_code != PiPass) fail_after = c_code;
    else fail_after = o_code;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= PiPass;
      hold_valid_q <= '0;
      hold_q <= '0;
    end else if (p3_valid_q) begin
      fail_q <= fail_after;
      if (o_goes_on) begin
        hold_valid_q <= {p3_step_q.o_pi1, p3_step_q.o_pi0};
        hold_q <= p3_pi_q[3:2];
      end else if (p3_step_q.c_end || p3_step_q.req_last) begin
        hold_valid_q <= '0;
      end else begin
        if (p3_step_q.c_pi0) begin
          hold_valid_q[0] <= 1'b1;
          hold_q[0] <= p3_pi_q[0];
        end
        if (p3_step_q.c_pi1) begin
          hold_valid_q[1] <= 1'b1;
          hold_q[1] <= p3_pi_q[1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INSERTION
  // ---------------------------------------------------------------------------
  // The PI dwords of every step of a line gather into one write at the line's end.
  logic [LineBits-1:0] write_data;
  logic [ LineDws-1:0] write_den;

  if (Insert) begin : g_insert
    logic [LineBits-1:0] gather_q;
    logic [LineDws-1:0] gather_den_q;
    logic [LineDws-1:0] step_den;
    logic [NumPiDws-1:0] present;
    logic [NumPiDws-1:0][DwPosW-1:0] position;
    logic [NumPiDws-1:0][DwBits-1:0] value;
    logic inserting;
    logic [31:0] c_ref;
    logic [31:0] o_ref;

    assign inserting = param.insert && p3_step_q.checks;
    assign c_ref = (param.pi_type == 2'd3) ? param.ilbrt : p3_c_ref_q;
    assign o_ref = (param.pi_type == 2'd3) ? param.ilbrt : p3_o_ref_q;

    always_comb begin
      present = {p3_step_q.o_pi1, p3_step_q.o_pi0, p3_step_q.c_pi1, p3_step_q.c_pi0};
      if (!inserting) present = '0;
      position = {
        p3_step_q.o_pi1_pos, p3_step_q.o_pi0_pos, p3_step_q.c_pi1_pos, p3_step_q.c_pi0_pos
      };
      value[0] = pi_swap({p3_c_guard_q, param.lbat});
      value[1] = pi_swap(c_ref);
      value[2] = pi_swap({p3_o_guard_q, param.lbat});
      value[3] = pi_swap(o_ref);
      write_data = gather_q;
      step_den = '0;
      for (int unsigned dw = 0; dw < NumPiDws; dw++) begin
        if (present[dw]) begin
          write_data[position[dw]*DwBits+:DwBits] = value[dw];
          step_den[position[dw]] = 1'b1;
        end
      end
      write_den = gather_den_q | step_den;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gather_q <= '0;
        gather_den_q <= '0;
      end else if (p3_valid_q) begin
        gather_q <= p3_step_q.line_last ? '0 : write_data;
        gather_den_q <= p3_step_q.line_last ? '0 : write_den;
      end
    end

    `HN_ASSERT(no_dword_twice_a, p3_valid_q |-> ((gather_den_q & step_den) == '0))
    `HN_COVER(insert_write_c, event_valid_o && event_o.wr)
    `HN_COVER(insert_split_write_c, event_valid_o && event_o.wr && (event_o.den == 8'h01))
    `HN_COVER(insert_gathered_c, p3_valid_q && p3_step_q.line_last && (gather_den_q != '0))
  end else begin : g_no_insert
    assign write_data = '0;
    assign write_den  = '0;
  end

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    event_o = '0;
    event_o.wr = p3_step_q.line_last && (write_den != '0);
    event_o.line = p3_step_q.line;
    event_o.wdata = write_data;
    event_o.den = write_den;
    event_o.res = p3_step_q.req_last;
    event_o.code = p3_step_q.aborted ? PiAborted : fail_after;
    event_o.handle = p3_step_q.handle;
  end

  assign event_valid_o = p3_valid_q && p3_step_q.event_out;
  assign busy_o = p1_valid_q || p2_valid_q || p3_valid_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(event_matches_a, p3_valid_q |-> (p3_step_q.event_out == (event_o.wr || event_o.res)))
  logic c_pi_seen;

  assign c_pi_seen = (p3_step_q.c_pi0 || hold_valid_q[0]) && (p3_step_q.c_pi1 || hold_valid_q[1]);

  `HN_ASSERT(pi_complete_a, p3_valid_q && checking && p3_step_q.c_end |-> c_pi_seen)
  `HN_ASSERT(open_pi_complete_a,
             p3_valid_q && p3_step_q.o_end |-> p3_step_q.o_pi0 && p3_step_q.o_pi1)
  `HN_ASSERT(hold_empty_at_start_a,
             p3_valid_q && (p3_step_q.c_init != InitRun) |-> (hold_valid_q == '0))
  `HN_ASSERT(store_read_in_range_a, go && o_read |-> (step_i.rec < RecW'((1 << RecW) - 1)))
  logic segments_fit;

  assign segments_fit = (step_i.c_count + step_i.c_gap <= DwCntW'(LineDws))
                      && (step_i.o_count + step_i.o_gap <= step_i.c_gap);

  `HN_ASSERT(segment_in_line_a, go |-> segments_fit)
  `HN_ASSERT(open_only_with_record_a, go && !step_i.o_valid |-> (step_i.o_count == '0))
  `HN_COVER(guard_error_c, p3_valid_q && (fail_before == PiPass) && (fail_after == PiGuardErr))
  `HN_COVER(app_error_c, p3_valid_q && (fail_before == PiPass) && (fail_after == PiAppErr))
  `HN_COVER(ref_error_c, p3_valid_q && (fail_before == PiPass) && (fail_after == PiRefErr))
  logic c_checked;
  logic c_app_escape;

  assign c_checked = p3_valid_q && checking && p3_step_q.c_end;
  assign c_app_escape = (c_dword0[31:16] == 16'hFFFF);

  `HN_COVER(escape_app_c, c_checked && (param.pi_type != 2'd3) && c_app_escape)
  `HN_COVER(escape_type3_c,
            c_checked && (param.pi_type == 2'd3) && c_app_escape && (c_dword1 == 32'hFFFF_FFFF))
  `HN_COVER(store_forward_c, p1_valid_q && wr_now && (p2_step_q.rec == p1_o_rec))
  `HN_COVER(two_checks_a_step_c, p3_valid_q && checking && p3_step_q.c_end && p3_step_q.o_end)

endmodule
