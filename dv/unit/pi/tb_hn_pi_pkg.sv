// Reference model of the protection information pass, written from the specification.
package tb_hn_pi_pkg;
  import hn_pkg::*;

  localparam logic [15:0] GuardPoly = 16'h8BB7;
  localparam int unsigned LineBytes = 32;
  localparam int unsigned Lines = 65536 / LineBytes;
  localparam int unsigned HostMax = 256 * 1024;

  // ---------------------------------------------------------------------------
  // GUARD
  // ---------------------------------------------------------------------------
  // One byte into the CRC, most significant bit first
  function automatic logic [15:0] guard_byte(input logic [15:0] crc, input logic [7:0] data);
    logic [15:0] c;
    c = crc;
    for (int i = 7; i >= 0; i--) c = {c[14:0], 1'b0} ^ ((c[15] ^ data[i]) ? GuardPoly : 16'h0);
    return c;
  endfunction

  function automatic logic [15:0] guard_string(input string s);
    logic [15:0] c;
    c = '0;
    for (int i = 0; i < s.len(); i++) c = guard_byte(c, s[i]);
    return c;
  endfunction

  // Status of a failed check: SCT 2h, DNR set
  function automatic hn_status_t media_status(input logic [7:0] sc);
    hn_status_t st;
    st = '0;
    st.sct = 3'h2;
    st.sc = sc;
    st.dnr = 1'b1;
    return st;
  endfunction

  // ---------------------------------------------------------------------------
  // FAULTS
  // ---------------------------------------------------------------------------
  // Changes made to a block after its PI was computed
  typedef enum int {
    FaultData,  // one data bit
    FaultGuard,  // one guard bit
    FaultApp,  // one application tag bit under LBATM
    FaultAppFree,  // one application tag bit outside LBATM
    FaultRef,  // reference tag plus one
    FaultAppEscape,  // application tag FFFFh
    FaultRefEscape,  // reference tag FFFFFFFFh
    FaultAppNear,  // application tag FFFEh
    FaultRefNear,  // reference tag FFFFFFFEh
    FaultMeta  // one metadata bit outside the PI
  } fault_e;

  class fault_t;
    int block;
    fault_e kind;
    function new(input int block, input fault_e kind);
      this.block = block;
      this.kind  = kind;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REQUEST SETTINGS
  // ---------------------------------------------------------------------------
  class req_cfg;
    bit to_host;
    hn_ns_fmt_t fmt;
    bit pract;
    logic [2:0] prchk;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
    int blocks;  // length in blocks, or bytes for a request without metadata
    int first_block;  // offset / D
    int extra_blocks;  // blocks of the command after this request
    int align;  // dword of buf_addr in its line, -1 for any
    int base;  // first buffer line, -1 for any
    int tag;  // -1 for a new command
    bit host_pi_valid;  // an inserting write brings a correct PI of its own
    fault_t faults[$];

    function new();
      to_host = 1'b0;
      fmt = '0;
      pract = 1'b0;
      prchk = '0;
      ilbrt = $urandom();
      lbat = 16'($urandom());
      lbatm = 16'($urandom());
      blocks = 1;
      first_block = 0;
      extra_blocks = 0;
      align = -1;
      base = -1;
      tag = -1;
      host_pi_valid = 1'b0;
    endfunction

    function void set_fmt(input int lbads, input int md_units, input int pi_type, input bit pif,
                          input bit ext);
      fmt = '0;
      fmt.valid = 1'b1;
      fmt.lbads = 2'(lbads);
      fmt.md_units = MdUnitW'(md_units);
      fmt.pi_type = 2'(pi_type);
      fmt.pi_first = pif;
      fmt.ext = ext;
    endfunction

    function void fault(input int block, input fault_e kind);
      fault_t f;
      f = new(block, kind);
      faults.push_back(f);
    endfunction
  endclass

  // Bytes a request of this format takes in the buffer
  function automatic int buf_bytes(input hn_ns_fmt_t fmt, input int blocks);
    int d;
    int m;
    d = 512 << fmt.lbads;
    m = fmt.valid ? 8 * int'(fmt.md_units) : 0;
    return blocks * (d + m);
  endfunction

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  class pi_req;
    int id;
    hn_xfer_t x;
    int d;
    int m;
    int n;
    int k0;
    bit ext;
    bit pif;
    int ptype;
    bit has_md;
    bit md_moved;  // metadata travels with the host data
    bit pass;
    bit insert;
    bit check;

    // buffer region, lines held for this request alone
    int base_line;
    int lines;
    byte unsigned pre[];  // region before the request
    byte unsigned post[];  // once the request's bytes are in the buffer
    bit landed[];  // bytes the data mover writes, host-to-controller
    byte unsigned expv[];  // after the pass
    bit need[];  // lines the pass must read
    logic [31:0] pi_dw[int];  // dword address to inserted value
    int pi_block[int];  // dword address to its block
    int pi_dw_writes[int];
    int straddles;  // PI tuples across a line boundary

    // model outcome
    bit fail;
    hn_status_t status;
    int fail_block;
    int escapes;  // blocks skipped by an escape value
    bit wrapped;  // the reference tag wrapped inside the request

    // progress at the ports
    bit accepted;
    longint acc_cyc;
    bit acc_abort;  // taken while the controller reset was under way
    bit abort_any;  // a controller reset was seen while the unit held it
    bit on_xfer_o;
    longint xfer_o_cyc;
    bit xfer_o_abort;
    hn_pi_mark_t mark;
    int dma_delay;
    bit ddi_sent;
    bit ddi_acc;
    bit ddi_abort;
    hn_data_done_t ddi;
    bit in_lane;
    bit lane_abort;
    bit resolved;  // pass outcome seen
    bit must_abort;  // its pass had lines left to read when the controller reset started
    int reads_out;
    int read_count[];
    int reads;
    longint first_read;
    longint last_read;
    int writes;  // PI write transfers

    function new(input int id);
      this.id = id;
    endfunction

    function bit lines_left();
      foreach (need[l]) if (need[l] && (read_count[l] == 0)) return 1'b1;
      return 1'b0;
    endfunction

    function int buf_addr();
      return int'(x.req.buf_addr);
    endfunction

    function int data_at(input int j);
      return buf_addr() + (ext ? j * (d + m) : j * d);
    endfunction

    function int md_at(input int j);
      return buf_addr() + (ext ? j * (d + m) + d : n * d + j * m);
    endfunction

    function int pi_at(input int j);
      return md_at(j) + (pif ? 0 : m - 8);
    endfunction

    function int region_base();
      return base_line * LineBytes;
    endfunction

    // Images: 0 before the request, 1 with its bytes, 2 after the pass
    function byte unsigned img_get(input int sel, input int i);
      return (sel == 0) ? pre[i] : ((sel == 1) ? post[i] : expv[i]);
    endfunction

    function void img_set(input int sel, input int i, input byte unsigned v);
      if (sel == 0) pre[i] = v;
      else if (sel == 1) post[i] = v;
      else expv[i] = v;
    endfunction

    function logic [31:0] ref_of(input int j);
      return x.pi.ilbrt + 32'(k0 + j);
    endfunction

    // Guard of block j over an image
    function logic [15:0] guard_of(input int j, input int img);
      logic [15:0] c;
      int a;
      c = '0;
      a = data_at(j) - region_base();
      for (int i = 0; i < d; i++) c = guard_byte(c, img_get(img, a + i));
      if (!pif && (m > 8)) begin
        a = md_at(j) - region_base();
        for (int i = 0; i < m - 8; i++) c = guard_byte(c, img_get(img, a + i));
      end
      return c;
    endfunction

    function void put_tuple(input int j, input int img, input logic [15:0] guard,
                            input logic [15:0] app, input logic [31:0] reftag);
      int a;
      a = pi_at(j) - region_base();
      img_set(img, a + 0, guard[15:8]);
      img_set(img, a + 1, guard[7:0]);
      img_set(img, a + 2, app[15:8]);
      img_set(img, a + 3, app[7:0]);
      img_set(img, a + 4, reftag[31:24]);
      img_set(img, a + 5, reftag[23:16]);
      img_set(img, a + 6, reftag[15:8]);
      img_set(img, a + 7, reftag[7:0]);
    endfunction

    function void get_tuple(input int j, input int img, output logic [15:0] guard,
                            output logic [15:0] app, output logic [31:0] reftag);
      int a;
      a = pi_at(j) - region_base();
      guard = {img_get(img, a + 0), img_get(img, a + 1)};
      app = {img_get(img, a + 2), img_get(img, a + 3)};
      reftag = {img_get(img, a + 4), img_get(img, a + 5), img_get(img, a + 6), img_get(img, a + 7)};
    endfunction

    function void need_bytes(input int addr, input int count);
      for (
          int l = (addr - region_base()) / LineBytes;
          l <= (addr + count - 1 - region_base()) / LineBytes;
          l++
      )
      need[l] = 1'b1;
    endfunction

    // Fills the request's bytes, applies the faults and predicts the pass
    function void build(input req_cfg c, input hn_xfer_t xfer, input int base, input int nlines);
      int a;
      logic [15:0] guard;
      logic [15:0] app;
      logic [31:0] reftag;
      x = xfer;
      base_line = base;
      lines = nlines;
      ext = x.pi.fmt.ext;
      pif = x.pi.fmt.pi_first;
      ptype = int'(x.pi.fmt.pi_type);
      has_md = x.pi.fmt.valid && (x.pi.fmt.md_units != 0);
      d = 512 << x.pi.fmt.lbads;
      m = has_md ? 8 * int'(x.pi.fmt.md_units) : 0;
      n = has_md ? int'(x.req.length) / d : 0;
      k0 = has_md ? int'(x.req.offset) / d : 0;
      md_moved = has_md && !(x.pi.pract && (m == 8));
      pass = has_md && (ptype != 0) && ((x.pi.prchk != 0) || (x.pi.pract && !x.to_host));
      insert = pass && !x.to_host && x.pi.pract;
      check = pass && !insert;
      pre = new[lines * LineBytes];
      foreach (pre[i]) pre[i] = 8'($urandom());
      post = pre;
      landed = new[lines * LineBytes];
      need = new[lines];
      read_count = new[lines];
      foreach (landed[i]) landed[i] = 1'b0;
      foreach (need[i]) need[i] = 1'b0;
      foreach (read_count[i]) read_count[i] = 0;
      straddles = 0;
      escapes   = 0;
      wrapped   = 1'b0;
      if (!pass) begin
        expv = post;
        fail = 1'b0;
        status = '0;
        fail_block = -1;
        return;
      end

      // bytes as the FTL or the host leaves them in the buffer
      for (int j = 0; j < n; j++) begin
        a = data_at(j) - region_base();
        for (int i = 0; i < d; i++) begin
          post[a+i]   = 8'($urandom());
          landed[a+i] = 1'b1;
        end
        if (x.to_host || md_moved) begin
          a = md_at(j) - region_base();
          for (int i = 0; i < m; i++) begin
            post[a+i]   = 8'($urandom());
            landed[a+i] = 1'b1;
          end
          guard = guard_of(j, 1);
          app = (x.pi.lbat & x.pi.lbatm) | (16'($urandom()) & ~x.pi.lbatm);
          reftag = (ptype == 3) ? x.pi.ilbrt : ref_of(j);
          // An application tag of FFFFh would escape, so one free bit is cleared. The escape
          // tests set it on purpose.
          if (app == 16'hFFFF) begin
            for (int b = 0; b < 16; b++) begin
              if (!x.pi.lbatm[b]) begin
                app[b] = 1'b0;
                break;
              end
            end
          end
          if (insert && !c.host_pi_valid)
            put_tuple(j, 1, 16'($urandom()), 16'($urandom()), $urandom());
          else put_tuple(j, 1, guard, app, reftag);
        end
        if (((pi_at(j) - region_base()) % LineBytes) == LineBytes - 4) straddles++;
        if ((j > 0) && (ref_of(j) == 32'h0)) wrapped = 1'b1;
      end

      foreach (c.faults[i]) apply(c.faults[i]);
      predict();
    endfunction

    function void apply(input fault_t f);
      int a;
      int bit_index;
      logic [15:0] guard;
      logic [15:0] app;
      logic [31:0] reftag;
      logic [15:0] free_bits;
      if (f.block >= n) return;
      get_tuple(f.block, 1, guard, app, reftag);
      case (f.kind)
        FaultData: begin
          a = data_at(f.block) - region_base() + $urandom_range(0, d - 1);
          post[a] = post[a] ^ (8'h1 << $urandom_range(0, 7));
        end
        FaultGuard: guard = guard ^ (16'h1 << $urandom_range(0, 15));
        FaultApp: begin
          if (x.pi.lbatm != 0) begin
            do bit_index = $urandom_range(0, 15); while (!x.pi.lbatm[bit_index]);
            app[bit_index] = !app[bit_index];
          end
        end
        FaultAppFree: begin
          free_bits = ~x.pi.lbatm;
          if (free_bits != 0) begin
            do bit_index = $urandom_range(0, 15); while (!free_bits[bit_index]);
            app[bit_index] = !app[bit_index];
          end
        end
        FaultRef: reftag = reftag + 32'd1;
        FaultAppEscape: app = 16'hFFFF;
        FaultRefEscape: reftag = 32'hFFFF_FFFF;
        FaultAppNear: app = 16'hFFFE;
        FaultRefNear: reftag = 32'hFFFF_FFFE;
        FaultMeta: begin
          if (m > 8) begin
            a = $urandom_range(0, m - 9);
            a = md_at(f.block) - region_base() + (pif ? 8 + a : a);
            post[a] = post[a] ^ (8'h1 << $urandom_range(0, 7));
          end
        end
        default: ;
      endcase
      if (f.kind != FaultData && f.kind != FaultMeta) put_tuple(f.block, 1, guard, app, reftag);
    endfunction

    // The pass as the specification describes it
    function void predict();
      logic [15:0] want;
      logic [15:0] guard;
      logic [15:0] app;
      logic [31:0] reftag;
      int a;
      fail = 1'b0;
      status = '0;
      fail_block = -1;
      expv = post;
      for (int j = 0; j < n; j++) begin
        want = guard_of(j, 1);
        if (insert) begin
          reftag = (ptype == 3) ? x.pi.ilbrt : ref_of(j);
          put_tuple(j, 2, want, x.pi.lbat, reftag);
          a = pi_at(j);
          pi_dw[a/4] = {
            expv[a+3-region_base()],
            expv[a+2-region_base()],
            expv[a+1-region_base()],
            expv[a+0-region_base()]
          };
          pi_dw[a/4+1] = {
            expv[a+7-region_base()],
            expv[a+6-region_base()],
            expv[a+5-region_base()],
            expv[a+4-region_base()]
          };
          pi_dw_writes[a/4] = 0;
          pi_dw_writes[a/4+1] = 0;
          pi_block[a/4] = j;
          pi_block[a/4+1] = j;
          need_bytes(data_at(j), d);
          if (!pif && (m > 8)) need_bytes(md_at(j), m - 8);
          continue;
        end
        need_bytes(pi_at(j), 8);
        if (x.pi.prchk[PrchkGuard]) begin
          need_bytes(data_at(j), d);
          if (!pif && (m > 8)) need_bytes(md_at(j), m - 8);
        end
        if (fail) continue;
        get_tuple(j, 1, guard, app, reftag);
        if ((ptype != 3) && (app == 16'hFFFF)) begin
          escapes++;
          continue;
        end
        if ((ptype == 3) && (app == 16'hFFFF) && (reftag == 32'hFFFF_FFFF)) begin
          escapes++;
          continue;
        end
        if (x.pi.prchk[PrchkGuard] && (guard != want)) begin
          fail   = 1'b1;
          status = media_status(8'h82);
        end else if (x.pi.prchk[PrchkApp] && ((app & x.pi.lbatm) != (x.pi.lbat & x.pi.lbatm))) begin
          fail   = 1'b1;
          status = media_status(8'h83);
        end else if (x.pi.prchk[PrchkRef] && (ptype != 3) && (reftag != ref_of(j))) begin
          fail   = 1'b1;
          status = media_status(8'h84);
        end
        if (fail) fail_block = j;
      end
    endfunction
  endclass

endpackage
