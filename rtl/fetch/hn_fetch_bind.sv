// Binding of every SQ to its CQ, entry size and liveness, read with the offered pick.
module hn_fetch_bind
  import hn_pkg::*;
  import hn_fetch_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  hn_ctrl_t              ctrl_i,
    input  logic                  sq_rsp_valid_i,
    input  hn_sq_rsp_t            sq_rsp_i,
    input  logic                  pick_valid_i,
    input  logic       [QidW-1:0] pick_qid_i,
    output logic                  ready_o,         // the outputs below belong to the offered pick
    output logic       [QidW-1:0] cqid_o,
    output logic                  wide_o,
    output logic                  live_o
);
  `include "hn_assert.svh"

  // The table is read with the offered pick one cycle before the pick is taken.
  // An SQ keeps the entry size of CC.IOSQES at its Create, so the size is
  // taken with the binding. The live bit drops when the SQ is marked deleting,
  // and a later pick of it is refused before it sends any op, so Delete SQ
  // only has to wait for the claims already in the table.
  typedef struct packed {
    logic            live;
    logic            wide;  // 128-byte entries
    logic [QidW-1:0] cqid;
  } binding_t;

  logic create_seen;
  logic table_we;
  binding_t table_wdata;
  binding_t table_rdata;
  logic table_rd_valid_q;
  logic [QidW-1:0] table_rd_qid_q;
  logic table_wr_q;
  logic [QidW-1:0] table_wr_qid_q;

  assign create_seen = sq_rsp_valid_i && (sq_rsp_i.kind == SqOpCreate) && sq_rsp_i.ok;
  assign table_we = create_seen || (sq_rsp_valid_i && ((sq_rsp_i.kind == SqOpMarkDel) ||
                                                       (sq_rsp_i.kind == SqOpDelete)));
  assign table_wdata = '{
          live: create_seen,
          wide: (ctrl_i.iosqes == SqesMax),
          cqid: sq_rsp_i.cqid
      };

  hn_ram_1r1w #(
      .Words(NumQueues),
      .Width($bits(binding_t)),
      .Lanes(1)
  ) u_cqid_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (table_we),
      .waddr_i(sq_rsp_i.qid),
      .wdata_i(table_wdata),
      .wmask_i(1'b1),
      .re_i   (pick_valid_i),
      .raddr_i(pick_qid_i),
      .rdata_o(table_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_rd_valid_q <= 1'b0;
      table_rd_qid_q <= '0;
      table_wr_q <= 1'b0;
      table_wr_qid_q <= '0;
    end else begin
      table_rd_valid_q <= pick_valid_i;
      table_rd_qid_q <= pick_qid_i;
      table_wr_q <= table_we;
      table_wr_qid_q <= sq_rsp_i.qid;
    end
  end

  assign ready_o = table_rd_valid_q && (table_rd_qid_q == pick_qid_i) &&
      !(table_wr_q && (table_wr_qid_q == pick_qid_i));
  assign cqid_o = (pick_qid_i == '0) ? '0 : table_rdata.cqid;
  assign wide_o = (pick_qid_i != '0) && table_rdata.wide;
  assign live_o = (pick_qid_i == '0) || table_rdata.live;


  logic unused_bits;
  assign unused_bits = ^{ctrl_i, sq_rsp_i};

  `HN_ASSERT(write_in_range_a, table_we |-> 32'(sq_rsp_i.qid) < NumQueues)
  `HN_ASSERT(admin_live_a, pick_valid_i && (pick_qid_i == '0) |-> live_o && (cqid_o == '0))

endmodule
