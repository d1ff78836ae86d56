// Shadow types of the PI engine proof.
package hn_fv_pi_pkg;
  import hn_pkg::*;

  // Every request of the harness carries its own number in the low bits of reqid,
  // and its tag, generation and firmware bit follow from that number.
  localparam int unsigned IdW = 3;
  localparam int unsigned NumIds = 1 << IdW;

  typedef enum logic [1:0] {
    IdFree = 2'd0,
    IdIn   = 2'd1,  // taken on xfer_i, not yet out
    IdOut  = 2'd2,  // on its way through the data path
    IdBack = 2'd3   // its end taken on ddone_i, be_done not yet taken
  } hn_fv_id_e;

  typedef enum logic [1:0] {
    KindPlain = 2'd0,  // no pass
    KindTb    = 2'd1,  // host to controller, checked or inserted after landing
    KindFb    = 2'd2   // controller to host, checked before moving
  } hn_fv_kind_e;

  function automatic logic [IdW-1:0] id_of(input logic [ReqIdW-1:0] reqid);
    return reqid[IdW-1:0];
  endfunction

  function automatic logic [TagW-1:0] tag_of(input logic [IdW-1:0] id);
    return TagW'(id);
  endfunction

  function automatic logic [GenW-1:0] gen_of(input logic [IdW-1:0] id);
    return GenW'(id) ^ GenW'(4'hA);
  endfunction

  function automatic logic fw_of(input logic [IdW-1:0] id);
    return id[0];
  endfunction

  // A request gets a pass when its type is not 0 and it checks, or it inserts
  function automatic hn_fv_kind_e kind_of(input hn_xfer_t xfer);
    logic pass;
    pass = (xfer.pi.fmt.pi_type != 2'd0) &&
        ((xfer.pi.prchk != 3'd0) || (xfer.pi.pract && !xfer.to_host));
    if (!pass) return KindPlain;
    return xfer.to_host ? KindFb : KindTb;
  endfunction

endpackage
