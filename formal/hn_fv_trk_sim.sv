// Command tracker properties as concurrent assertions for simulation.
module hn_fv_trk_sim
  import hn_pkg::*;
  import hn_fv_pkg::*;
#(
    parameter int unsigned OfferBound = 3
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input hn_fv_phase_e [NumTags-1:0]          phase_i,  // shadow, per tag
    input logic         [NumTags-1:0][GenW-1:0] gen_i,
    input logic         [NumTags-1:0][     3:0] open_i,
    input logic         [NumTags-1:0][     3:0] owed_i,  // be_done results owed, any generation
    input logic         [NumTags-1:0]          err_i,
    input hn_status_t   [NumTags-1:0]          status_i,  // accepted COMPLETE
    input logic         [NumTags-1:0][    31:0] dw0_i,
    input logic         [NumTags-1:0][    15:0] cid_i,  // from the record
    input logic         [NumTags-1:0][QidW-1:0] sqid_i,
    input logic         [NumTags-1:0][QidW-1:0] cqid_i,
    input logic                                io_tag_valid_i,
    input hn_tag_t                             io_tag_i,
    input logic                                adm_tag_valid_i,
    input hn_tag_t                             adm_tag_i,
    input logic         [TagW:0]               io_free_i,
    input logic         [TagW:0]               adm_free_i,
    input logic         [TagW:0]               io_used_i,
    input logic         [TagW:0]               adm_used_i,
    input logic                                returning_i,
    input logic                                resetting_i,  // controller reset or initializer pass
    input logic                                cpl_valid_i,
    input hn_cpl_req_t                         cpl_i,
    input logic                                done_valid_i,
    input hn_be_done_t                         done_i,
    input logic                                xfer_valid_i,
    input hn_xfer_t                            xfer_i,
    input logic                                free_take_i,
    input logic         [TagW-1:0]             free_tag_i,
    input logic                                stale_i,     // stale DATA or COMPLETE taken
    input logic                                state_we_i   // tag state written
);
  `include "hn_assert.svh"

  // OWNERSHIP AND GENERATIONS
  `HN_ASSERT(trk_io_exclusive_a, io_tag_valid_i |-> (phase_i[io_tag_i.tag] == ShFree) &&
             (32'(io_tag_i.tag) >= NumAdminTags))
  `HN_ASSERT(trk_adm_exclusive_a, adm_tag_valid_i |-> (phase_i[adm_tag_i.tag] == ShFree) &&
             (32'(adm_tag_i.tag) < NumAdminTags))
  `HN_ASSERT(trk_io_gen_a, io_tag_valid_i |-> (io_tag_i.gen == gen_i[io_tag_i.tag]))
  `HN_ASSERT(trk_adm_gen_a, adm_tag_valid_i |-> (adm_tag_i.gen == gen_i[adm_tag_i.tag]))

  // COUNTS
  `HN_ASSERT(trk_adm_count_a, 32'(adm_free_i) + 32'(adm_used_i) <= NumAdminTags)
  `HN_ASSERT(trk_io_count_a, 32'(io_free_i) + 32'(io_used_i) <= NumIoTags)
  `HN_ASSERT(trk_adm_count_exact_a, !returning_i |->
             (32'(adm_free_i) + 32'(adm_used_i) == NumAdminTags))
  `HN_ASSERT(trk_io_count_exact_a, !returning_i |->
             (32'(io_free_i) + 32'(io_used_i) == NumIoTags))

  // COMPLETIONS
  `HN_ASSERT(trk_cpl_data_done_a, cpl_valid_i |-> (open_i[cpl_i.tag] == '0))
  `HN_ASSERT(trk_cpl_once_a, cpl_valid_i |-> (phase_i[cpl_i.tag] == ShCompleted))
  `HN_ASSERT(trk_cpl_ids_a, cpl_valid_i |-> (cpl_i.cid == cid_i[cpl_i.tag]) &&
             (cpl_i.sqid == sqid_i[cpl_i.tag]) && (cpl_i.cqid == cqid_i[cpl_i.tag]))
  `HN_ASSERT(trk_cpl_status_a, cpl_valid_i && !err_i[cpl_i.tag] |->
             (cpl_i.status == status_i[cpl_i.tag]) && (cpl_i.dw0 == dw0_i[cpl_i.tag]))

  // STALE GENERATIONS
  `HN_ASSERT(trk_stale_no_write_a, stale_i |=> !state_we_i)
  `HN_ASSERT(trk_stale_done_a, done_valid_i && (done_i.gen != gen_i[done_i.tag]) |->
             (done_i.status == DoneAborted))
  `HN_ASSERT(trk_done_owed_a, done_valid_i |-> (owed_i[done_i.tag] != '0))
  `HN_ASSERT(trk_free_done_a, free_take_i |-> (owed_i[free_tag_i] == '0))
  `HN_ASSERT(trk_xfer_live_a, xfer_valid_i |-> (xfer_i.req.gen == gen_i[xfer_i.req.tag]) &&
             ((phase_i[xfer_i.req.tag] == ShRecorded) || (phase_i[xfer_i.req.tag] == ShCompleted)))

  // PROGRESS
  `HN_ASSERT(trk_adm_offer_a, ((32'(adm_used_i) < NumAdminTags) && !adm_tag_valid_i && !resetting_i)
             [* OfferBound] |=> (32'(adm_used_i) == NumAdminTags) || adm_tag_valid_i)
  `HN_ASSERT(trk_io_offer_a, ((32'(io_used_i) < NumIoTags) && !io_tag_valid_i && !resetting_i)
             [* OfferBound] |=> (32'(io_used_i) == NumIoTags) || io_tag_valid_i)

endmodule
