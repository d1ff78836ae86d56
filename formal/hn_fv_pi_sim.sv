// PI engine properties as concurrent assertions for simulation.
module hn_fv_pi_sim
  import hn_pkg::*;
  import hn_pi_pkg::*;
  import hn_fv_pi_pkg::*;
#(
    parameter int unsigned ResultBound = 48
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                abort_i,
    input hn_fv_id_e   [NumIds-1:0]            state_i,  // shadow, per request number
    input hn_fv_kind_e [NumIds-1:0]            kind_i,
    input logic        [NumIds-1:0]            to_host_i,
    input logic        [NumIds-1:0]            landed_i,
    input logic        [NumIds-1:0][BufLineW:0] bound_i,  // highest landing bound reported
    input logic        [NumIds-1:0]            reported_i,
    input logic        [NumIds-1:0]            in_dd_i,  // its end waits in the engine's queue
    input logic        [NumIds-1:0]            laned_i,
    input logic        [NumIds-1:0]            started_i,
    input logic        [NumIds-1:0]            doomed_i,
    input hn_done_e    [NumIds-1:0]            back_done_i,
    input hn_status_t  [NumIds-1:0]            back_status_i,
    input logic        [NumIds-1:0][  IdW-1:0] ticket_i,
    input logic        [ PiSlots-1:0]          owned_i,
    input logic        [ PiSlots-1:0][  IdW-1:0] owner_i,
    input logic        [     IdW-1:0]          tb_exit_i,  // results taken from each lane
    input logic        [     IdW-1:0]          fb_exit_i,
    input logic                                xfer_valid_i,
    input hn_xfer_t                            xfer_i,
    input logic                                ddone_valid_i,
    input hn_data_done_t                       ddone_i,
    input logic                                tb_buf_valid_i,
    input logic                                tb_buf_ready_i,
    input hn_buf_req_t                         tb_buf_i,
    input logic                                fb_buf_valid_i,
    input logic                                fb_buf_ready_i,
    input hn_buf_req_t                         fb_buf_i,
    input logic                                tb_exit_valid_i,  // a lane result taken
    input logic        [     IdW-1:0]          tb_exit_id_i,
    input logic                                fb_exit_valid_i,
    input logic        [     IdW-1:0]          fb_exit_id_i,
    input logic                                tb_holds_i,  // the lane holds a request
    input logic                                tb_result_i,  // and offers a result
    input logic                                fb_holds_i,
    input logic                                fb_result_i,
    input logic                                pass_release_i,  // a pass frees its slot
    input logic        [ PiSlotW-1:0]          pass_release_idx_i,
    input logic        [ PiSlots-1:0]          slot_landed_i,  // landing state by slot
    input hn_done_e    [ PiSlots-1:0]          slot_done_i,
    input hn_status_t  [ PiSlots-1:0]          slot_status_i,
    input logic                                wm_valid_i,
    input logic        [ PiSlotW-1:0]          wm_slot_i,
    input logic        [BufLineW:0]            wm_line_i,
    input logic                                tb_load_read_i,  // the to-buffer lane loads a read
    input logic        [BufLineW-1:0]          tb_read_line_i,
    input logic        [ PiSlotW-1:0]          tb_read_slot_i,
    input logic                                tb_read_insert_i,
    input logic                                tb_skid_read_i,  // a read waits in the skid register
    input logic                                fb_skid_read_i,
    input logic                                fair_i,  // ports and outputs answer promptly
    input logic                                idle_i
);
  `include "hn_assert.svh"

  logic [IdW-1:0] xo_id;
  logic [IdW-1:0] do_id;
  logic do_checked;

  assign xo_id = id_of(xfer_i.req.reqid);
  assign do_id = id_of(ddone_i.reqid);
  assign do_checked = (state_i[do_id] == IdIn) ||
      ((kind_i[do_id] == KindTb) && (back_done_i[do_id] == DoneOk));

  // EXACTLY ONCE
  `HN_ASSERT(pi_xfer_once_a, xfer_valid_i |-> (state_i[xo_id] == IdIn) &&
             ((kind_i[xo_id] != KindFb) || (started_i[xo_id] && !laned_i[xo_id])))
  `HN_ASSERT(pi_xfer_fields_a, xfer_valid_i |-> (xfer_i.req.tag == tag_of(xo_id)) &&
             (xfer_i.req.gen == gen_of(xo_id)) && (xfer_i.req.fw == fw_of(xo_id)) &&
             (xfer_i.to_host == to_host_i[xo_id]) &&
             (xfer_i.mark.valid == (kind_i[xo_id] == KindTb)))
  `HN_ASSERT(pi_done_once_a, ddone_valid_i |-> (state_i[do_id] == IdBack) ||
             ((state_i[do_id] == IdIn) && (kind_i[do_id] == KindFb)))
  `HN_ASSERT(pi_done_fields_a, ddone_valid_i |-> (ddone_i.tag == tag_of(do_id)) &&
             (ddone_i.gen == gen_of(do_id)) && (ddone_i.fw == fw_of(do_id)) && (ddone_i.mark == '0))
  `HN_ASSERT(pi_done_passthrough_a, ddone_valid_i && !do_checked |->
             (ddone_i.done == back_done_i[do_id]) && (ddone_i.status == back_status_i[do_id]))
  `HN_ASSERT(pi_done_checked_a, ddone_valid_i && do_checked |->
             ((ddone_i.done == DoneAborted) && (ddone_i.status == '0)) ||
             ((ddone_i.done == DoneOk) && (state_i[do_id] == IdBack) && (ddone_i.status == '0)) ||
             ((ddone_i.done == DoneXferErr) && (ddone_i.status.sct == SctMediaError) &&
              ((ddone_i.status.sc == ScGuardCheck) || (ddone_i.status.sc == ScAppTagCheck) ||
               (ddone_i.status.sc == ScRefTagCheck))))
  `HN_ASSERT(pi_idle_empty_a, idle_i |->
             !(|{state_i[0] == IdIn, state_i[0] == IdBack, state_i[1] == IdIn, state_i[1] == IdBack,
                 state_i[2] == IdIn, state_i[2] == IdBack, state_i[3] == IdIn, state_i[3] == IdBack,
                 state_i[4] == IdIn, state_i[4] == IdBack, state_i[5] == IdIn, state_i[5] == IdBack,
                 state_i[6] == IdIn, state_i[6] == IdBack, state_i[7] == IdIn, state_i[7] == IdBack}))

  // SLOTS
  `HN_ASSERT(pi_slot_free_a, xfer_valid_i && xfer_i.mark.valid |-> !owned_i[xfer_i.mark.slot])

  // ORDER
  `HN_ASSERT(pi_tb_order_a, tb_exit_valid_i |-> laned_i[tb_exit_id_i] && started_i[tb_exit_id_i] &&
             (kind_i[tb_exit_id_i] == KindTb) && (ticket_i[tb_exit_id_i] == tb_exit_i))
  `HN_ASSERT(pi_fb_order_a, fb_exit_valid_i |-> laned_i[fb_exit_id_i] && started_i[fb_exit_id_i] &&
             (kind_i[fb_exit_id_i] == KindFb) && (ticket_i[fb_exit_id_i] == fb_exit_i))

  // CONTROLLER RESET
  `HN_ASSERT(pi_reset_aborted_a, ddone_valid_i && doomed_i[do_id] && do_checked |->
             (ddone_i.done == DoneAborted) && (ddone_i.status == '0))
  `HN_ASSERT(pi_reset_no_pass_a, xfer_valid_i |-> !doomed_i[xo_id])
  `HN_ASSERT(pi_tb_no_read_a, abort_i && !(tb_buf_valid_i && !tb_buf_ready_i) && !tb_skid_read_i |=>
             !tb_buf_valid_i || tb_buf_i.we)
  `HN_ASSERT(pi_fb_no_read_a, abort_i && !(fb_buf_valid_i && !fb_buf_ready_i) && !fb_skid_read_i |=>
             !fb_buf_valid_i)
  `HN_ASSERT(pi_fb_reads_only_a, fb_buf_valid_i |-> !fb_buf_i.we)

  // LANDING
  logic [IdW-1:0] read_owner;
  logic [IdW-1:0] release_owner;

  assign read_owner = owner_i[tb_read_slot_i];
  assign release_owner = owner_i[pass_release_idx_i];

  `HN_ASSERT(pi_slot_release_landed_a, pass_release_i |->
             owned_i[pass_release_idx_i] && (state_i[release_owner] == IdBack) &&
             !in_dd_i[release_owner])
  `HN_ASSERT(pi_read_landed_a, tb_load_read_i |->
             owned_i[tb_read_slot_i] &&
             (((state_i[read_owner] == IdBack) && !in_dd_i[read_owner]) ||
              (!tb_read_insert_i && reported_i[read_owner] &&
               ({1'b0, tb_read_line_i} < bound_i[read_owner]))))
  for (genvar k = 0; k < PiSlots; k++) begin : g_land
    `HN_ASSERT(pi_land_all_a, owned_i[k] && slot_landed_i[k] |->
               (state_i[owner_i[k]] == IdBack) && !in_dd_i[owner_i[k]] &&
               (slot_done_i[k] == back_done_i[owner_i[k]]) &&
               (slot_status_i[k] == back_status_i[owner_i[k]]))
    `HN_ASSERT(pi_land_line_a, owned_i[k] && wm_valid_i && (wm_slot_i == PiSlotW'(k)) |->
               reported_i[owner_i[k]] && (wm_line_i == bound_i[owner_i[k]]))
  end

  // PROGRESS
  // Counted only while every port and output answers promptly
  int unsigned tb_wait;
  int unsigned fb_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_wait <= 0;
      fb_wait <= 0;
    end else begin
      tb_wait <= (fair_i && tb_holds_i && !tb_result_i) ? tb_wait + 1 : 0;
      fb_wait <= (fair_i && fb_holds_i && !fb_result_i) ? fb_wait + 1 : 0;
    end
  end

  `HN_ASSERT(pi_tb_progress_a, tb_wait < ResultBound)
  `HN_ASSERT(pi_fb_progress_a, fb_wait < ResultBound)

endmodule
