module tb_hn_cover
  import hn_pkg::*;
  import tb_hn_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [MAxiIdW-1:0]   m_arid_i,
    input logic [MAxiAddrW-1:0] m_araddr_i,
    input logic [AxiLenW-1:0]   m_arlen_i,
    input logic                 m_arvalid_i,
    input logic                 m_arready_i,
    input logic [MAxiIdW-1:0]   m_rid_i,
    input logic [1:0]           m_rresp_i,
    input logic                 m_rlast_i,
    input logic                 m_rvalid_i,
    input logic                 m_rready_i,
    input logic [MAxiIdW-1:0]   m_awid_i,
    input logic [MAxiAddrW-1:0] m_awaddr_i,
    input logic                 m_awvalid_i,
    input logic                 m_awready_i,
    input logic [MAxiDataW-1:0] m_wdata_i,
    input logic                 m_wlast_i,
    input logic                 m_wvalid_i,
    input logic                 m_wready_i,
    input logic                 be_cmd_valid_i,
    input logic                 be_cmd_ready_i,
    input hn_be_cmd_t           be_cmd_i,
    input logic                 be_done_valid_i,
    input logic                 be_done_ready_i,
    input hn_be_done_t          be_done_i,
    input logic                 be_ctl_valid_i,
    input logic                 be_ctl_ready_i,
    input hn_be_ctl_t           be_ctl_i,
    input logic                 msix_valid_i,
    input logic                 msix_ready_i,
    input logic [SAxiAddrW-1:0] s_araddr_i,
    input logic                 s_arvalid_i,
    input logic                 s_arready_i,
    input logic [SAxiDataW-1:0] s_rdata_i,
    input logic                 s_rvalid_i,
    input logic                 s_rready_i
);

  // Every sample is taken at the falling edge before the handshake's rising edge, so the
  // models have not yet updated their state for it.

  // ---------------------------------------------------------------------------
  // SQ FETCH
  // ---------------------------------------------------------------------------
  int unsigned fetch_count;  // entries in the batch
  bit fetch_at_end;  // batch ends at the last slot
  bit fetch_wrap;  // slot 0 after the queue has wrapped
  bit fetch_io;

  covergroup cg_fetch;
    cp_count: coverpoint fetch_count {bins one = {1}; bins some = {[2 : 7]}; bins eight = {8};}
    cp_at_end: coverpoint fetch_at_end {bins inside_queue = {0}; bins queue_end = {1};}
    cp_wrap: coverpoint fetch_wrap {bins first_lap = {0}; bins after_wrap = {1};}
    cp_queue: coverpoint fetch_io {bins admin = {0}; bins io = {1};}
    x_count_end: cross cp_count, cp_at_end;
  endgroup

  // ---------------------------------------------------------------------------
  // CQ ENTRY
  // ---------------------------------------------------------------------------
  bit cqe_phase;
  int unsigned cqe_bytes;
  bit cqe_fills;  // the CQ holds N - 1 unconsumed entries after this one
  int unsigned cqe_status;  // index into the status bins
  bit cqe_io;

  covergroup cg_cq_entry;
    cp_phase: coverpoint cqe_phase {bins zero = {0}; bins one = {1};}
    cp_bytes: coverpoint cqe_bytes {bins bytes16 = {16}; bins bytes32 = {32};}
    cp_full: coverpoint cqe_fills {bins room = {0}; bins full = {1};}
    cp_status: coverpoint cqe_status {
      bins success = {0};
      bins abort_requested = {1};
      bins abort_sq_deleted = {2};
      bins data_xfer_error = {3};
      bins invalid_field = {4};
      bins other_error = {5};
    }
    cp_queue: coverpoint cqe_io {bins admin = {0}; bins io = {1};}
    x_phase_bytes: cross cp_phase, cp_bytes;
    x_full_queue: cross cp_full, cp_queue;
  endgroup

  // ---------------------------------------------------------------------------
  // COMMANDS AT THE FTL
  // ---------------------------------------------------------------------------
  int unsigned cmd_dir;  // 1 to host, 2 from host, commands with data only
  int unsigned cmd_shape;  // 0 no data, 1 PRP1, 2 PRP1 and PRP2, 3 PRP list, 4 chained list, 5 SGL
  bit cmd_offset;  // PRP1 not on a page
  int unsigned sgl_segments;

  covergroup cg_cmd;
    cp_dir: coverpoint cmd_dir {bins to_host = {1}; bins from_host = {2};}
    cp_shape: coverpoint cmd_shape {
      bins prp1 = {1};
      bins prp2 = {2};
      bins list = {3};
      bins chained_list = {4};
      bins sgl = {5};
    }
    cp_offset: coverpoint cmd_offset {bins page = {0}; bins offset = {1};}
    x_dir_shape: cross cp_dir, cp_shape;
  endgroup

  covergroup cg_sgl;
    cp_segments: coverpoint sgl_segments {
      bins data_block = {0};
      bins one = {1};
      bins two = {2};
      bins three_or_more = {[3 : 64]};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // HOST MEMORY
  // ---------------------------------------------------------------------------
  bit r_error;
  bit r_interleaved;
  int unsigned list_client;  // 0 data PRP list, 1 queue list at create, 2 queue page walk
  bit list_chain;  // the burst holds the last entry of a list page

  covergroup cg_read;
    cp_error: coverpoint r_error {bins okay = {0}; bins slverr = {1};}
    cp_interleaved: coverpoint r_interleaved {bins in_burst = {0}; bins interleaved = {1};}
    x_error_interleaved: cross cp_error, cp_interleaved;
  endgroup

  covergroup cg_list;
    cp_client: coverpoint list_client {bins data_list = {0}; bins queue_create = {1}; bins queue_walk = {2};}
    cp_chain: coverpoint list_chain {bins entries = {0}; bins chain_entry = {1};}
    x_client_chain: cross cp_client, cp_chain;
  endgroup

  // ---------------------------------------------------------------------------
  // FTL AND INTERRUPT CHANNELS
  // ---------------------------------------------------------------------------
  hn_done_e done_status;
  hn_ctl_kind_e ctl_kind;
  bit msix_held;
  bit pba_set;

  covergroup cg_done;
    cp_status: coverpoint done_status {
      bins ok = {DoneOk};
      bins xfer_err = {DoneXferErr};
      bins aborted = {DoneAborted};
    }
  endgroup

  covergroup cg_ctl;
    cp_kind: coverpoint ctl_kind {
      bins abort = {CtlAbort};
      bins flush_sq = {CtlFlushSq};
      bins flush_all = {CtlFlushAll};
      bins shutdown = {CtlShutdown};
      bins shutdown_abrupt = {CtlShutdownAbrupt};
    }
  endgroup

  covergroup cg_msix;
    cp_held: coverpoint msix_held {bins taken_at_once = {0}; bins held = {1};}
  endgroup

  covergroup cg_pba;
    cp_set: coverpoint pba_set {bins clear = {0}; bins set = {1};}
  endgroup

  // ---------------------------------------------------------------------------
  // END-TO-END DATA PROTECTION
  // ---------------------------------------------------------------------------
  hn_ns_fmt_t pi_fmt;  // be_cmd with a valid format
  int unsigned pi_md_bytes;
  bit pi_pract;  // CDW12 as the host wrote it
  logic [2:0] pi_prchk;
  bit pi_to_host;

  covergroup cg_pi_cmd;
    cp_lbads: coverpoint pi_fmt.lbads {bins b512 = {0}; bins between = {1, 2}; bins b4k = {3};}
    cp_md: coverpoint pi_md_bytes {
      bins none = {0};
      bins m8 = {8};
      bins m16 = {16};
      bins m64 = {64};
      bins m128 = {128};
      bins other = {[24 : 56], [72 : 120]};
    }
    cp_pit: coverpoint pi_fmt.pi_type {bins none = {0}; bins type1 = {1}; bins type2 = {2}; bins type3 = {3};}
    cp_pif: coverpoint pi_fmt.pi_first {bins last = {0}; bins first = {1};}
    cp_ext: coverpoint pi_fmt.ext {bins separate = {0}; bins extended = {1};}
    cp_pract: coverpoint pi_pract {bins clear = {0}; bins set = {1};}
    cp_guard: coverpoint pi_prchk[PrchkGuard] {bins off = {0}; bins on = {1};}
    cp_app: coverpoint pi_prchk[PrchkApp] {bins off = {0}; bins on = {1};}
    cp_ref: coverpoint pi_prchk[PrchkRef] {bins off = {0}; bins on = {1};}
    cp_dir: coverpoint pi_to_host {bins from_host = {0}; bins to_host = {1};}
    x_pit_pract: cross cp_pit, cp_pract;
    x_ext_pif: cross cp_ext, cp_pif;
    x_pract_dir: cross cp_pract, cp_dir;
    x_ext_dir: cross cp_ext, cp_dir;
  endgroup

  int unsigned pi_sc;  // request that failed its check as predicted
  int unsigned pi_pos;
  bit pi_split;

  covergroup cg_pi_err;
    cp_sc: coverpoint pi_sc {bins guard = {8'h82}; bins app_tag = {8'h83}; bins ref_tag = {8'h84};}
    cp_pos: coverpoint pi_pos {bins first = {0}; bins middle = {1}; bins last = {2};}
    cp_dir: coverpoint pi_to_host {bins from_host = {0}; bins to_host = {1};}
    cp_split: coverpoint pi_split {bins one_request = {0}; bins several = {1};}
    x_sc_pos: cross cp_sc, cp_pos;
    x_sc_dir: cross cp_sc, cp_dir;
  endgroup

  int unsigned pi_esc;  // block whose fault an escape hid, by PI type; 4 for type 3 tag FFFFh alone

  covergroup cg_pi_escape;
    cp_esc: coverpoint pi_esc {bins type1 = {1}; bins type2 = {2}; bins type3 = {3}; bins type3_app_alone = {4};}
  endgroup

  int unsigned pi_why;  // dispatch check 5 by opcode, check 6 by cause

  covergroup cg_pi_dispatch;
    cp_why: coverpoint pi_why {
      bins write = {8'h01};
      bins read = {8'h02};
      bins compare = {8'h05};
      bins write_zeroes = {8'h08};
      bins verify = {8'h0C};
      bins mptr_bits = {1};
      bins psdt_10b = {2};
    }
  endgroup

  int unsigned pi_layout;  // request with metadata that ended DoneOk
  int unsigned pi_pass;

  covergroup cg_pi_req;
    cp_layout: coverpoint pi_layout {
      bins extended = {0};
      bins extended_stripped = {1};
      bins separate = {2};
      bins separate_stripped = {3};
    }
    cp_pass: coverpoint pi_pass {bins bypass = {0}; bins check = {1}; bins insert = {2};}
    cp_dir: coverpoint pi_to_host {bins from_host = {0}; bins to_host = {1};}
    x_layout_dir: cross cp_layout, cp_dir;
  endgroup

  cg_fetch fetch_cg = new();
  cg_cq_entry cq_entry_cg = new();
  cg_cmd cmd_cg = new();
  cg_sgl sgl_cg = new();
  cg_read read_cg = new();
  cg_list list_cg = new();
  cg_done done_cg = new();
  cg_ctl ctl_cg = new();
  cg_msix msix_cg = new();
  cg_pba pba_cg = new();
  cg_pi_cmd pi_cmd_cg = new();
  cg_pi_err pi_err_cg = new();
  cg_pi_escape pi_escape_cg = new();
  cg_pi_dispatch pi_dispatch_cg = new();
  cg_pi_req pi_req_cg = new();

  // ---------------------------------------------------------------------------
  // SAMPLING
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [MAxiIdW-1:0] id;
    longint unsigned addr;
  } aw_t;

  aw_t aw_q[$];
  bit w_first = 1;
  bit r_open;  // a burst has beats left
  logic [MAxiIdW-1:0] r_last_id;
  bit msix_waiting;
  longint unsigned bar_read_addr;

  function automatic int unsigned status_index(logic [14:0] s);
    if (s == 0) return 0;
    if (s == st(SctGeneric, ScAbortRequested)) return 1;
    if (s == st(SctGeneric, ScAbortSqDeleted)) return 2;
    if (s == st(SctGeneric, ScDataXferError)) return 3;
    if (s == st(SctGeneric, ScInvalidField)) return 4;
    return 5;
  endfunction

  // Segments behind SGL1, walked in host memory while the command is open
  function automatic int unsigned count_segments(logic [127:0] sgl1);
    longint unsigned addr, len, last;
    int unsigned n;
    logic [3:0] kind;
    kind = sgl1[127:124];
    n = 0;
    while ((kind == 4'h2 || kind == 4'h3) && n < 64) begin
      n++;
      addr = sgl1[63:0];
      len = sgl1[95:64];
      if (kind == 4'h3 || len < 16) break;
      last = addr + len - 16;
      sgl1 = {mem.rd64(last + 8), mem.rd64(last)};
      kind = sgl1[127:124];
    end
    return n;
  endfunction

  function automatic void sample_cmd(hn_be_cmd_t c);
    logic [7:0] opc;
    longint unsigned prp1, prp2, p, total, pages, room;
    opc = c.sqe[7:0];
    prp1 = c.sqe[32*6+:64];
    prp2 = c.sqe[32*8+:64];
    p = page_bytes();
    total = (opc == NvmRead || opc == NvmWrite) ? (longint'(c.sqe[32*12+:16]) + 1) * LbaBytes : 0;
    cmd_dir = (total == 0) ? 0 : (c.sqe[1:0] == XferCtrlToHost) ? 1 : 2;
    cmd_offset = (prp1 % p) != 0;
    if (total == 0) cmd_shape = 0;
    else if (c.sqe[15:14] != 2'b00) cmd_shape = 5;
    else begin
      pages = (prp1 % p + total + p - 1) / p;
      room = (p - prp2 % p) / 8;
      cmd_shape = (pages == 1) ? 1 : (pages == 2) ? 2 : (pages - 1 > room) ? 4 : 3;
    end
    if (cmd_shape != 0) cmd_cg.sample();
    if (cmd_shape == 5) begin
      sgl_segments = count_segments(c.sqe[32*6+:128]);
      sgl_cg.sample();
    end
  endfunction

  function automatic void sample_pi_cmd(hn_be_cmd_t c);
    if (!c.fmt.valid) return;
    pi_fmt = c.fmt;
    pi_md_bytes = 8 * c.fmt.md_units;
    pi_pract = c.sqe[32*12+29];
    pi_prchk = c.sqe[32*12+26+:3];
    pi_to_host = c.sqe[1:0] == XferCtrlToHost;
    pi_cmd_cg.sample();
  endfunction

  function automatic void sample_pi(tb_pi_cov_t c);
    pi_to_host = c.to_host;
    case (c.kind)
      PiCovErr: begin
        pi_sc = c.sc;
        pi_pos = c.pos;
        pi_split = c.split;
        pi_err_cg.sample();
      end
      PiCovEscape: begin
        pi_esc = c.esc;
        pi_escape_cg.sample();
      end
      PiCovDispatch: begin
        pi_why = c.why;
        pi_dispatch_cg.sample();
      end
      PiCovReq: begin
        pi_layout = (c.fmt.ext ? 0 : 2) + (c.xfer_md ? 0 : 1);
        pi_pass = (c.fmt.pi_type == 0 || (c.prchk == 0 && !(c.pract && !c.to_host))) ? 0 : (c.pract && !c.to_host) ? 2 : 1;
        pi_req_cg.sample();
      end
      default: ;
    endcase
  endfunction

  function automatic void sample_fetch(logic [MAxiIdW-1:0] id, longint unsigned addr, int unsigned len);
    tb_perm_t perm;
    tb_sq q;
    int unsigned first;
    if (!mem.perm.exists(addr >> 5)) return;
    perm = mem.perm[addr>>5];
    if (perm.kind != RgnSq || !sqs.exists(perm.owner)) return;
    q = sqs[perm.owner];
    first = (perm.qoff + addr % 32) / q.es;
    fetch_count = (32 * (len + 1)) / q.es;
    if (fetch_count == 0) fetch_count = 1;
    fetch_at_end = first + fetch_count == q.size;
    fetch_wrap = first == 0 && q.fetched_total >= q.size;
    fetch_io = q.qid != 0;
    fetch_cg.sample();
  endfunction

  function automatic void sample_list(logic [MAxiIdW-1:0] id, longint unsigned addr, int unsigned len);
    longint unsigned p, chain;
    p = page_bytes();
    list_client = (id < IdQmBase) ? 0 : (id < IdCplBase) ? 1 : 2;
    chain = (addr & ~(p - 1)) + p - 8;
    list_chain = chain >= addr && chain < (addr & ~64'h1f) + 32 * (len + 1);
    list_cg.sample();
  endfunction

  function automatic void sample_cq_beat(aw_t aw, logic [255:0] data);
    tb_perm_t perm;
    tb_cq q;
    int unsigned lane;
    logic [31:0] dw3;
    if (!mem.perm.exists(aw.addr >> 5)) return;
    perm = mem.perm[aw.addr>>5];
    if (perm.kind != RgnCq || !cqs.exists(perm.owner)) return;
    q = cqs[perm.owner];
    lane = aw.addr % 32;
    dw3 = data[8*lane+96+:32];
    cqe_phase = dw3[16];
    cqe_bytes = q.es;
    cqe_fills = q.written.size() + 1 == q.size - 1;
    cqe_status = status_index(dw3[31:17]);
    cqe_io = q.qid != 0;
    cq_entry_cg.sample();
  endfunction

  always @(negedge clk_i) begin
    if (rst_ni) begin
      if (m_arvalid_i && m_arready_i) begin
        if (m_arid_i >= IdFetchBase && m_arid_i < IdPrpBase) sample_fetch(m_arid_i, m_araddr_i, m_arlen_i);
        else if (m_arid_i >= IdPrpBase && (m_arid_i < IdCplBase || m_arid_i >= IdPgBase))
          sample_list(m_arid_i, m_araddr_i, m_arlen_i);
      end
      if (m_rvalid_i && m_rready_i) begin
        r_error = m_rresp_i != AxiOkay;
        r_interleaved = r_open && m_rid_i != r_last_id;
        read_cg.sample();
        r_open = !m_rlast_i;
        r_last_id = m_rid_i;
      end
      if (m_awvalid_i && m_awready_i) aw_q.push_back('{id: m_awid_i, addr: m_awaddr_i});
      if (m_wvalid_i && m_wready_i && aw_q.size() != 0) begin
        if (w_first && aw_q[0].id >= IdCplBase && aw_q[0].id < IdPgBase) sample_cq_beat(aw_q[0], m_wdata_i);
        w_first = m_wlast_i;
        if (m_wlast_i) void'(aw_q.pop_front());
      end
      if (be_cmd_valid_i && be_cmd_ready_i) begin
        sample_cmd(be_cmd_i);
        sample_pi_cmd(be_cmd_i);
      end
      while (pi_cov_q.size() != 0) sample_pi(pi_cov_q.pop_front());
      if (be_done_valid_i && be_done_ready_i) begin
        done_status = hn_done_e'(be_done_i.status);
        done_cg.sample();
      end
      if (be_ctl_valid_i && be_ctl_ready_i) begin
        ctl_kind = be_ctl_i.kind;
        ctl_cg.sample();
      end
      if (msix_valid_i && !msix_waiting) begin
        msix_held = !msix_ready_i;
        msix_cg.sample();
      end
      msix_waiting = msix_valid_i && !msix_ready_i;
      if (s_arvalid_i && s_arready_i) bar_read_addr = s_araddr_i;
      if (s_rvalid_i && s_rready_i && bar_read_addr >= MsixPbaBase && bar_read_addr < MsixPbaBase + 'h1000) begin
        pba_set = s_rdata_i != 0;
        pba_cg.sample();
      end
    end else begin
      aw_q.delete();
      w_first = 1;
      r_open = 0;
      msix_waiting = 0;
    end
  end

endmodule
