// Dispatch of released SQ entries: tag, tracker record, checks and routing.
module hn_fetch_disp
  import hn_pkg::*;
  import hn_fetch_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input hn_ctrl_t                      ctrl_i,
    input hn_ns_fmt_t [NumNsFormats-1:0] ns_fmt_i, // index NSID-1, zero in the boot build

    // ROB heads
    input  logic            io_valid_i,
    output logic            io_ready_o,
    input  hn_fetch_entry_t io_entry_i,
    input  logic            adm_valid_i,
    output logic            adm_ready_o,
    input  hn_fetch_entry_t adm_entry_i,

    input  logic       io_tag_valid_i,
    output logic       io_tag_ready_o,
    input  hn_tag_t    io_tag_i,
    input  logic       adm_tag_valid_i,
    output logic       adm_tag_ready_o,
    input  hn_tag_t    adm_tag_i,
    output logic       trk_wr_valid_o,
    input  logic       trk_wr_ready_i,
    output hn_trk_wr_t trk_wr_o,

    output logic         cmd_valid_o,
    input  logic         cmd_ready_i,
    output hn_be_cmd_t   cmd_o,
    output logic         adm_valid_o,
    input  logic         adm_ready_i,
    output hn_adm_cmd_t  adm_o,
    output logic         mbx_valid_o,
    input  logic         mbx_ready_i,
    output hn_be_cmd_t   mbx_o,
    output logic         cpl_valid_o,
    input  logic         cpl_ready_i,
    output hn_complete_t cpl_o,

    output logic            consume_valid_o,
    input  logic            consume_ready_i,
    output logic [QidW-1:0] consume_qid_o,
    input  logic            consume_done_i,
    output logic            release_o,
    output logic            release_admin_o,
    output logic [ IdW-1:0] release_id_o,
    output logic [     2:0] adm_level_o,
    output logic [     2:0] mbx_level_o,
    output logic            idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned CmdLevelW = $clog2(CmdDepth + 1);
  localparam int unsigned CplLevelW = $clog2(CplQueueDepth + 1);
  localparam int unsigned AdmLevelW = $clog2(AdmQueueDepth + 1);
  localparam int unsigned MbxLevelW = $clog2(MbxQueueDepth + 1);
  localparam int unsigned OrderDepth = ConsumeDepth + 1;  // consume queue and op register
  localparam int unsigned OrderLevelW = $clog2(OrderDepth + 1);

  typedef struct packed {
    hn_fetch_entry_t entry;
    hn_dest_e        dest;
    hn_status_t      status;
  } disp_t;

  // ---------------------------------------------------------------------------
  // CHECKS AND ROUTING
  // ---------------------------------------------------------------------------
  function automatic disp_t classify(input hn_fetch_entry_t entry);
    disp_t d;
    logic [7:0] opcode;
    logic [1:0] psdt;
    logic [7:0] fid;
    logic hardware;
    opcode = entry.sqe[7:0];
    psdt = entry.sqe[15:14];
    fid = entry.sqe[327:320];
    hardware = (opcode == AdmDeleteIoSq) || (opcode == AdmCreateIoSq) ||
        (opcode == AdmDeleteIoCq) || (opcode == AdmCreateIoCq) || (opcode == AdmAbort) ||
        (((opcode == AdmSetFeatures) || (opcode == AdmGetFeatures)) && (fid == FidNumQueues));
    d.entry = entry;
    d.status = '0;
    if (!entry.admin) d.dest = DestFtl;
    else if (hardware) d.dest = DestQm;
    else d.dest = DestMbx;
    if (entry.deleting) begin
      d.dest   = DestNone;
      d.status = hn_status(SctGeneric, ScAbortSqDeleted);
    end else if ((psdt == 2'b11) || ((psdt != PsdtPrp) && (entry.admin || !SglEn))) begin
      d.dest   = DestNone;
      d.status = hn_status(SctGeneric, ScInvalidField);
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // NAMESPACE FORMAT
  // ---------------------------------------------------------------------------
  // Only I/O entries resolve a format, so the lookup sits on the I/O head alone.
  // Its result and the two PI checks are registered with the entry and applied
  // at release, to keep the lookup out of the classified destination.
  hn_ns_fmt_t io_fmt;
  logic io_bad_prot_info;
  logic io_bad_md_ptr;

  if (PiEn) begin : g_fmt
    logic [7:0] opcode;
    logic [31:0] nsid;
    logic [31:0] cdw10;
    logic [31:0] cdw12;
    logic [31:0] cdw14;
    logic [1:0] mptr_low;
    logic [1:0] psdt;
    logic nsid_in_table;
    logic moves_md;  // Read, Write, Compare
    logic checks_ref;  // those and Write Zeroes, Verify
    hn_ns_fmt_t [NumNsFormats-1:0] by_nsid;
    hn_ns_fmt_t entry;
    hn_ns_fmt_t fmt;
    logic pi_on;
    logic has_md;
    logic md_moved;
    logic pract;

    assign opcode = io_entry_i.sqe[7:0];
    assign psdt = io_entry_i.sqe[15:14];
    assign nsid = io_entry_i.sqe[63:32];
    assign mptr_low = io_entry_i.sqe[129:128];
    assign cdw10 = io_entry_i.sqe[351:320];
    assign cdw12 = io_entry_i.sqe[415:384];
    assign cdw14 = io_entry_i.sqe[479:448];

    // NSID n sits at index n mod 32, so the low five NSID bits select the entry
    // without a subtract.
    for (genvar n = 0; n < NumNsFormats; n++) begin : g_by_nsid
      assign by_nsid[n] = ns_fmt_i[(n+NumNsFormats-1)%NumNsFormats];
    end

    assign nsid_in_table = (nsid[31:6] == '0) &&
        (((nsid[5] == 1'b0) && (nsid[4:0] != '0)) || (nsid[5:0] == 6'd32));
    assign entry = nsid_in_table ? by_nsid[nsid[4:0]] : '0;
    assign moves_md = (opcode == NvmWrite) || (opcode == NvmRead) || (opcode == NvmCompare);
    assign checks_ref = moves_md || (opcode == NvmWriteZeroes) || (opcode == NvmVerify);

    // RESOLUTION
    assign fmt = (moves_md && entry.valid) ? entry : '0;
    assign pi_on = (fmt.pi_type != 2'd0);
    assign has_md = fmt.valid && (fmt.md_units != '0);

    assign io_fmt = fmt;

    // REFERENCE TAG AND METADATA POINTER CHECKS
    logic mptr_bad;

    assign pract = cdw12[29] && pi_on;
    assign md_moved = !(pract && (fmt.md_units == MdUnitW'(1)));
    assign mptr_bad = (mptr_low != 2'b00) || (psdt == PsdtSglSeg);
    assign io_bad_prot_info = checks_ref && entry.valid && (entry.pi_type == 2'd1) &&
        cdw12[26] && (cdw14 != cdw10);
    assign io_bad_md_ptr = has_md && !fmt.ext && md_moved && mptr_bad;

    logic unused_nsfmt;
    assign unused_nsfmt = ^{cdw12[31:30], cdw12[28:27], cdw12[25:0]};
  end else begin : g_no_fmt
    assign io_fmt = '0;
    assign io_bad_prot_info = 1'b0;
    assign io_bad_md_ptr = 1'b0;

    logic unused_nsfmt;
    assign unused_nsfmt = ^ns_fmt_i;
  end

  // ---------------------------------------------------------------------------
  // DISPATCH REGISTER
  // ---------------------------------------------------------------------------
  logic disp_valid_q;
  disp_t disp_q;
  hn_pi_cmd_t disp_pi;
  hn_dest_e disp_dest;  // after the PI checks
  hn_status_t disp_status;
  logic fire;
  logic fire_cmd;
  logic load_adm;
  logic load_io;
  logic take_adm;
  logic take_io;
  logic [CmdLevelW-1:0] cmd_level;

  // An I/O entry is taken only with a slot in the command queue, so a stalled
  // FTL holds back I/O entries and never an admin entry. During a controller
  // reset be_cmd takes nothing, so I/O entries stay parked until the clear.
  assign fire_cmd = fire && (disp_dest == DestFtl);
  assign take_adm = adm_valid_i && (!disp_valid_q || fire);
  assign take_io = !take_adm && io_valid_i && (!disp_valid_q || fire) && !ctrl_i.data_abort &&
      ((32'(cmd_level) + 32'(fire_cmd)) < CmdDepth);
  assign load_adm = take_adm && !ctrl_i.clear;
  assign load_io = take_io && !ctrl_i.clear;
  assign adm_ready_o = load_adm;
  assign io_ready_o = load_io;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_valid_q <= 1'b0;
    end else if (ctrl_i.clear) begin
      disp_valid_q <= 1'b0;
    end else begin
      if (load_adm || load_io) disp_valid_q <= 1'b1;
      else if (fire) disp_valid_q <= 1'b0;
    end
  end

  // The entry is loaded whenever the register is free, taken or not, and only
  // the valid flag follows the take and the controller reset. This keeps the
  // destination checks out of the wide load enable and the ROB valids out of
  // its select.
  logic disp_open;

  assign disp_open = !disp_valid_q || fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_q <= '0;
    end else if (disp_open) begin
      disp_q <= adm_valid_i ? classify(adm_entry_i) : classify(io_entry_i);
    end
  end

  // The resolved format travels beside the entry, and so does a refusal by the
  // reference tag or metadata pointer check, taken only when the four plain
  // checks pass. A refusal turns the destination into DestNone, which is all
  // ones, so it costs the release one OR. The other PI fields are rebuilt at
  // release from the entry, which the dispatch register already holds, so no
  // wide select follows the lookup. Admin entries resolve to none.
  if (PiEn) begin : g_pi
    hn_ns_fmt_t fmt_q;
    logic refuse_q;
    logic refuse_prot_q;  // Invalid Protection Information, else Invalid Field
    hn_status_t refuse_status;
    logic plain_ok;
    logic pi_on;
    logic has_md;
    logic [31:0] cdw12;

    assign plain_ok = (classify(io_entry_i).dest == DestFtl);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fmt_q <= '0;
        refuse_q <= 1'b0;
        refuse_prot_q <= 1'b0;
      end else if (disp_open) begin
        fmt_q <= adm_valid_i ? '0 : io_fmt;
        refuse_q <= !adm_valid_i && plain_ok && (io_bad_prot_info || io_bad_md_ptr);
        refuse_prot_q <= io_bad_prot_info;
      end
    end

    always_comb begin
      if (refuse_prot_q) refuse_status = hn_status(SctCmdSpecific, ScInvalidProtInfo);
      else refuse_status = hn_status(SctGeneric, ScInvalidField);
    end

    // PI FIELDS AT RELEASE
    assign cdw12  = disp_q.entry.sqe[415:384];
    assign pi_on  = (fmt_q.pi_type != 2'd0);
    assign has_md = fmt_q.valid && (fmt_q.md_units != '0);

    always_comb begin
      disp_pi = '0;
      disp_pi.fmt = fmt_q;
      if (has_md) begin
        disp_pi.pract = cdw12[29] && pi_on;
        disp_pi.prchk = pi_on ? cdw12[28:26] : 3'b000;
        disp_pi.ilbrt = disp_q.entry.sqe[479:448];
        disp_pi.lbat  = disp_q.entry.sqe[495:480];
        disp_pi.lbatm = disp_q.entry.sqe[511:496];
        disp_pi.mptr  = disp_q.entry.sqe[191:128];
      end
    end

    assign disp_dest   = hn_dest_e'(disp_q.dest | {$bits(hn_dest_e) {refuse_q}});
    assign disp_status = refuse_q ? refuse_status : disp_q.status;

    logic unused_cdw12;
    assign unused_cdw12 = ^{cdw12[31:30], cdw12[25:0]};

    `HN_ASSERT(refuse_of_io_a, disp_valid_q && refuse_q |-> !disp_q.entry.admin)
    `HN_ASSERT(refuse_after_plain_checks_a, disp_valid_q && refuse_q |-> (disp_q.dest == DestFtl))
  end else begin : g_no_pi
    assign disp_pi = '0;
    assign disp_dest = disp_q.dest;
    assign disp_status = disp_q.status;

    logic unused_io_fmt;
    assign unused_io_fmt = ^{io_fmt, io_bad_prot_info, io_bad_md_ptr};
  end

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic tag_valid;
  hn_tag_t tag;
  logic dest_ready;
  logic cmd_push_ready;
  logic adm_push_ready;
  logic mbx_push_ready;
  logic cpl_push_ready;

  assign tag_valid = disp_q.entry.admin ? adm_tag_valid_i : io_tag_valid_i;
  assign tag = disp_q.entry.admin ? adm_tag_i : io_tag_i;

  always_comb begin
    unique case (disp_dest)
      DestFtl: dest_ready = cmd_push_ready;
      DestQm:  dest_ready = adm_push_ready;
      DestMbx: dest_ready = mbx_push_ready;
      default: dest_ready = cpl_push_ready;
    endcase
  end

  // The record goes out together with the tag and the destination push, so the
  // tracker knows the tag before any unit can name it.
  assign trk_wr_valid_o = disp_valid_q && !disp_q.entry.drop && tag_valid && consume_ready_i &&
      dest_ready && !ctrl_i.clear;
  assign fire = disp_valid_q && !ctrl_i.clear &&
      (disp_q.entry.drop || (trk_wr_valid_o && trk_wr_ready_i));
  assign io_tag_ready_o = trk_wr_valid_o && trk_wr_ready_i && !disp_q.entry.admin;
  assign adm_tag_ready_o = trk_wr_valid_o && trk_wr_ready_i && disp_q.entry.admin;

  assign trk_wr_o = '{
          tag: tag.tag,
          gen: tag.gen,
          rec: '{
              sqid: disp_q.entry.sqid,
              cqid: disp_q.entry.cqid,
              cid: disp_q.entry.sqe[31:16],
              opcode: disp_q.entry.sqe[7:0],
              psdt: disp_q.entry.sqe[15:14],
              dptr1: disp_q.entry.sqe[255:192],
              dptr2: disp_q.entry.sqe[319:256],
              dest: disp_dest,
              pi: disp_pi
          },
          nlb: disp_q.entry.sqe[399:384]
      };

  logic sent;
  hn_be_cmd_t cmd_d;
  hn_be_cmd_t mbx_d;
  hn_adm_cmd_t adm_d;
  hn_complete_t cpl_d;

  assign sent = fire && !disp_q.entry.drop;
  assign cmd_d = '{
          sqe: disp_q.entry.sqe,
          tag: tag.tag,
          gen: tag.gen,
          sqid: disp_q.entry.sqid,
          nvmset: NvmSetEn ? disp_q.entry.nvmset : '0,
          fmt: disp_pi.fmt,
          fn: '0
      };
  assign mbx_d = '{
          sqe: disp_q.entry.sqe,
          tag: tag.tag,
          gen: tag.gen,
          sqid: disp_q.entry.sqid,
          nvmset: NvmSetEn ? disp_q.entry.nvmset : '0,
          fmt: '0,
          fn: '0
      };
  assign adm_d = '{sqe: disp_q.entry.sqe, tag: tag.tag, gen: tag.gen, fn: '0};
  assign cpl_d = '{tag: tag.tag, gen: tag.gen, status: disp_status, dw0: '0, dw1: '0};

  assign consume_valid_o = sent;
  assign consume_qid_o = disp_q.entry.sqid;
  assign release_o = fire;
  assign release_admin_o = disp_q.entry.admin;
  assign release_id_o = disp_q.entry.id;

  // ---------------------------------------------------------------------------
  // CONSUME ORDER
  // ---------------------------------------------------------------------------
  // A command is offered to its destination only after the SQ pipe has taken
  // its consume op. The head read for its CQ entry enters the pipe later, so
  // SQHD is always past the command's own slot.
  logic order_room;
  logic order_valid;
  logic order_pop;
  logic [$bits(hn_dest_e)-1:0] order_bits;
  hn_dest_e order_dest;
  logic [OrderLevelW-1:0] order_level;

  assign order_pop  = consume_done_i && !ctrl_i.clear;
  assign order_dest = hn_dest_e'(order_bits);

  hn_fifo #(
      .Width($bits(hn_dest_e)),
      .Depth(OrderDepth)
  ) u_order_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(sent),
      .push_ready_o(order_room),
      .push_data_i (disp_dest),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_bits),
      .level_o     (order_level)
  );

  // Entries at the head of each destination queue whose consume was taken
  logic [CmdLevelW-1:0] cmd_open_q;
  logic [AdmLevelW-1:0] adm_open_q;
  logic [MbxLevelW-1:0] mbx_open_q;
  logic [CplLevelW-1:0] cpl_open_q;
  logic cmd_queued;
  logic adm_queued;
  logic mbx_queued;
  logic cpl_queued;
  logic cmd_pop;
  logic adm_pop;
  logic mbx_pop;
  logic cpl_pop;

  assign cmd_valid_o = cmd_queued && (cmd_open_q != '0);
  assign adm_valid_o = adm_queued && (adm_open_q != '0);
  assign mbx_valid_o = mbx_queued && (mbx_open_q != '0);
  assign cpl_valid_o = cpl_queued && (cpl_open_q != '0);
  assign cmd_pop = cmd_valid_o && cmd_ready_i;
  assign adm_pop = adm_valid_o && adm_ready_i;
  assign mbx_pop = mbx_valid_o && mbx_ready_i;
  assign cpl_pop = cpl_valid_o && cpl_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_open_q <= '0;
      adm_open_q <= '0;
      mbx_open_q <= '0;
      cpl_open_q <= '0;
    end else if (ctrl_i.clear) begin
      cmd_open_q <= '0;
      adm_open_q <= '0;
      mbx_open_q <= '0;
      cpl_open_q <= '0;
    end else begin
      cmd_open_q <= cmd_open_q + CmdLevelW'(order_pop && (order_dest == DestFtl)) -
          CmdLevelW'(cmd_pop);
      adm_open_q <= adm_open_q + AdmLevelW'(order_pop && (order_dest == DestQm)) -
          AdmLevelW'(adm_pop);
      mbx_open_q <= mbx_open_q + MbxLevelW'(order_pop && (order_dest == DestMbx)) -
          MbxLevelW'(mbx_pop);
      cpl_open_q <= cpl_open_q + CplLevelW'(order_pop && (order_dest == DestNone)) -
          CplLevelW'(cpl_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // DESTINATION QUEUES
  // ---------------------------------------------------------------------------
  logic [CplLevelW-1:0] cpl_level;

  hn_fifo #(
      .Width($bits(hn_be_cmd_t)),
      .Depth(CmdDepth)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(sent && (disp_dest == DestFtl)),
      .push_ready_o(cmd_push_ready),
      .push_data_i (cmd_d),
      .pop_valid_o (cmd_queued),
      .pop_ready_i (cmd_pop),
      .pop_data_o  (cmd_o),
      .level_o     (cmd_level)
  );

  hn_fifo #(
      .Width($bits(hn_adm_cmd_t)),
      .Depth(AdmQueueDepth)
  ) u_adm_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(sent && (disp_dest == DestQm)),
      .push_ready_o(adm_push_ready),
      .push_data_i (adm_d),
      .pop_valid_o (adm_queued),
      .pop_ready_i (adm_pop),
      .pop_data_o  (adm_o),
      .level_o     (adm_level_o)
  );

  hn_fifo #(
      .Width($bits(hn_be_cmd_t)),
      .Depth(MbxQueueDepth)
  ) u_mbx_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(sent && (disp_dest == DestMbx)),
      .push_ready_o(mbx_push_ready),
      .push_data_i (mbx_d),
      .pop_valid_o (mbx_queued),
      .pop_ready_i (mbx_pop),
      .pop_data_o  (mbx_o),
      .level_o     (mbx_level_o)
  );

  hn_fifo #(
      .Width($bits(hn_complete_t)),
      .Depth(CplQueueDepth)
  ) u_cpl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(sent && (disp_dest == DestNone)),
      .push_ready_o(cpl_push_ready),
      .push_data_i (cpl_d),
      .pop_valid_o (cpl_queued),
      .pop_ready_i (cpl_pop),
      .pop_data_o  (cpl_o),
      .level_o     (cpl_level)
  );

  // Commands parked for be_cmd during a reset are dropped by the clear
  assign idle_o = !disp_valid_q && (!cmd_queued || ctrl_i.data_abort) && !adm_queued &&
      !mbx_queued && !cpl_queued && !order_valid;

  logic unused_bits;
  assign unused_bits = ^{ctrl_i, order_level, disp_q.entry.cqid};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // offers waiting for their ready
  logic trk_wr_held;
  logic cmd_held;
  logic adm_held;
  logic mbx_held;
  logic cpl_held;
  logic disp_rwc;  // Read, Write or Compare

  assign disp_rwc = (disp_q.entry.sqe[7:0] == NvmRead) || (disp_q.entry.sqe[7:0] == NvmWrite) ||
      (disp_q.entry.sqe[7:0] == NvmCompare);
  assign trk_wr_held = trk_wr_valid_o && !trk_wr_ready_i && !ctrl_i.clear;
  assign cmd_held = cmd_valid_o && !cmd_ready_i && !ctrl_i.clear;
  assign adm_held = adm_valid_o && !adm_ready_i && !ctrl_i.clear;
  assign mbx_held = mbx_valid_o && !mbx_ready_i && !ctrl_i.clear;
  assign cpl_held = cpl_valid_o && !cpl_ready_i && !ctrl_i.clear;

  `HN_ASSERT(trk_wr_stable_a, trk_wr_held |=> ctrl_i.clear || (trk_wr_valid_o && $stable(trk_wr_o)))
  `HN_ASSERT(cmd_fifo_room_a, sent && (disp_dest == DestFtl) |-> cmd_push_ready)
  `HN_ASSERT(admin_never_to_ftl_a, sent && disp_q.entry.admin |-> (disp_dest != DestFtl))
  `HN_ASSERT(io_never_to_admin_a,
             sent && !disp_q.entry.admin |-> (disp_dest == DestFtl) || (disp_dest == DestNone))
  `HN_ASSERT(tag_taken_with_record_a,
             (io_tag_ready_o || adm_tag_ready_o) |-> trk_wr_valid_o && trk_wr_ready_i)
  `HN_ASSERT(cmd_stable_a, cmd_held |=> ctrl_i.clear || (cmd_valid_o && $stable(cmd_o)))
  `HN_ASSERT(adm_stable_a, adm_held |=> ctrl_i.clear || (adm_valid_o && $stable(adm_o)))
  `HN_ASSERT(mbx_stable_a, mbx_held |=> ctrl_i.clear || (mbx_valid_o && $stable(mbx_o)))
  `HN_ASSERT(cpl_stable_a, cpl_held |=> ctrl_i.clear || (cpl_valid_o && $stable(cpl_o)))
  `HN_ASSERT(no_io_take_in_reset_a, ctrl_i.data_abort |-> !io_ready_o)
  `HN_ASSERT(take_loads_entry_a, (take_adm || take_io) |-> disp_open && (take_adm == adm_valid_i))
  `HN_ASSERT(order_room_a, sent |-> order_room)
  `HN_ASSERT(consume_owed_a, order_pop |-> order_valid)
  `HN_ASSERT(cmd_open_in_queue_a, cmd_open_q <= cmd_level)
  `HN_ASSERT(adm_open_in_queue_a, adm_open_q <= adm_level_o)
  `HN_ASSERT(mbx_open_in_queue_a, mbx_open_q <= mbx_level_o)
  `HN_ASSERT(cpl_open_in_queue_a, cpl_open_q <= cpl_level)
  `HN_ASSERT(admin_without_format_a, disp_valid_q && disp_q.entry.admin |-> (disp_pi == '0))
  `HN_ASSERT(format_of_rwc_a, disp_valid_q && disp_pi.fmt.valid |-> disp_rwc && !disp_q.entry.admin)

endmodule
