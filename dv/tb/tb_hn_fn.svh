  // ---------------------------------------------------------------------------
  // BAR0 OF A FUNCTION
  // ---------------------------------------------------------------------------
  // The models count progress on the manager and FTL ports only, so these accesses count their
  // own, for tests that run registers alone for longer than the watchdog.
  task automatic fn_wr32(input int fn, input logic [17:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    bar_write(addr, {data, data}, addr[2] ? {strb, 4'h0} : {4'h0, strb}, 2, resp, -1, 0, -1, 0, -1, fn);
    if (resp != AxiOkay) fail($sformatf("function %0d BAR0 write %h got resp %0d", fn, addr, resp));
    last_progress = cycle;
  endtask

  task automatic fn_wr64(input int fn, input logic [17:0] addr, input logic [63:0] data);
    logic [1:0] resp;
    bar_write(addr, data, 8'hFF, 3, resp, -1, 0, -1, 0, -1, fn);
    if (resp != AxiOkay) fail($sformatf("function %0d BAR0 write %h got resp %0d", fn, addr, resp));
    last_progress = cycle;
  endtask

  task automatic fn_rd32(input int fn, input logic [17:0] addr, output logic [31:0] data);
    logic [63:0] d;
    logic [1:0] resp;
    bar_read(addr, 2, d, resp, fn);
    if (resp != AxiOkay) fail($sformatf("function %0d BAR0 read %h got resp %0d", fn, addr, resp));
    data = addr[2] ? d[63:32] : d[31:0];
    last_progress = cycle;
  endtask

  task automatic fn_rd64(input int fn, input logic [17:0] addr, output logic [63:0] data);
    logic [1:0] resp;
    bar_read(addr, 3, data, resp, fn);
    if (resp != AxiOkay) fail($sformatf("function %0d BAR0 read %h got resp %0d", fn, addr, resp));
    last_progress = cycle;
  endtask

  task automatic fn_expect32(input int fn, input logic [17:0] addr, input logic [31:0] want, input string what);
    logic [31:0] v;
    fn_rd32(fn, addr, v);
    if (v !== want) fail($sformatf("function %0d %s at %h reads %h, expected %h", fn, what, addr, v, want));
  endtask

  task automatic fn_expect64(input int fn, input logic [17:0] addr, input logic [63:0] want, input string what);
    logic [63:0] v;
    fn_rd64(fn, addr, v);
    if (v !== want) fail($sformatf("function %0d %s at %h reads %h, expected %h", fn, what, addr, v, want));
  endtask

  task automatic fn_wait_csts(input int fn, input logic [31:0] mask, input logic [31:0] value, input string what,
                              input int unsigned limit = 5000);
    logic [31:0] csts;
    longint unsigned start;
    start = cycle;
    do begin
      fn_rd32(fn, RegCsts, csts);
      if ((csts & mask) == value) return;
      repeat (20) @(posedge clk_i);
    end while (cycle - start < limit);
    fail($sformatf("function %0d %s: CSTS %h did not reach %h under mask %h", fn, what, csts, value, mask));
  endtask

  // CAP as the specification gives it, the same in every function
  function automatic logic [63:0] cap_expected();
    logic [63:0] c;
    c = '0;
    c[15:0] = 16'hFFFF;
    c[16] = !Enterprise;
    c[18:17] = Enterprise ? 2'b01 : 2'b00;
    c[31:24] = 8'h1E;
    c[35:32] = 4'(Dstrd);
    c[44:37] = 8'h01;
    c[51:48] = 4'd0;
    c[55:52] = 4'd4;
    c[57] = Enterprise;
    c[59] = 1'b1;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // APB ACCESSES WITH THEIR ERROR
  // ---------------------------------------------------------------------------
  task automatic apb_expect_wr(input logic [11:0] addr, input logic [31:0] data, input bit want_err,
                               input string what, input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit err;
    u_fw.apb(1, addr, data, unused, err, 0, strb);
    last_progress = cycle;
    if (err !== want_err) fail($sformatf("%s: APB write %h of %h gave pslverr %0d, expected %0d", what, data, addr,
                                         err, want_err));
  endtask

  task automatic apb_expect_rd(input logic [11:0] addr, input logic [31:0] want, input bit want_err,
                               input string what);
    logic [31:0] v;
    bit err;
    u_fw.apb(0, addr, 0, v, err, 0);
    last_progress = cycle;
    if (err !== want_err || v !== want)
      fail($sformatf("%s: APB read of %h gave %h pslverr %0d, expected %h pslverr %0d", what, addr, v, err, want,
                     want_err));
  endtask

  // ---------------------------------------------------------------------------
  // PARTITION MODEL
  // ---------------------------------------------------------------------------
  localparam int unsigned IoTagsAll = NumTags - (SriovEn ? AdminTagsPerFn * NumFunctions : NumAdminTags);

  typedef struct {
    int unsigned q0;
    int unsigned nq;
    int unsigned v0;
    int unsigned nv;
    int unsigned limit;
  } tb_part_t;

  class tb_part;
    tb_part_t entry[int];
    tb_part_t staged;
    bit busy[int];  // CC.EN or CSTS.RDY is 1, or a reset runs, as the test leaves the function

    function void reset();
      for (int f = 0; f < NumFunctions; f++) begin
        entry[f] = '{0, 0, 0, 0, 0};
        busy[f] = 0;
      end
      entry[0] = '{0, NumQueues, 0, NumVectors, IoTagsAll};
      staged = '{0, 0, 0, 0, 0};
    endfunction

    function new();
      reset();
    endfunction

    function bit empty(tb_part_t e);
      return e.nq == 0 && e.nv == 0 && e.limit == 0;
    endfunction

    // The refusal rule that the commit breaks first, 0 when it is accepted
    function int refusal(int fn, tb_part_t s);
      int unsigned sum;
      if (fn >= NumFunctions) return 1;
      if (busy[fn]) return 2;
      if (!empty(s) && (s.nq < 2 || s.nv == 0 || s.limit == 0)) return 3;
      if (!empty(s) && (s.q0 + s.nq > NumQueues || s.v0 + s.nv > NumVectors)) return 4;
      if (!empty(s))
        foreach (entry[g]) begin
          if (g == fn || empty(entry[g])) continue;
          if (s.q0 < entry[g].q0 + entry[g].nq && entry[g].q0 < s.q0 + s.nq) return 5;
          if (s.v0 < entry[g].v0 + entry[g].nv && entry[g].v0 < s.v0 + s.nv) return 5;
        end
      sum = s.limit;
      foreach (entry[g]) if (g != fn) sum += entry[g].limit;
      if (sum > IoTagsAll) return 6;
      return 0;
    endfunction

    // Physical vector of a function's own vector, -1 past its count
    function int phys_vec(int fn, int unsigned v);
      if (!entry.exists(fn) || v >= entry[fn].nv) return -1;
      return entry[fn].v0 + v;
    endfunction
  endclass

  tb_part part = new();

  // Cover point of each refusal rule, by its number
  string refusal_names[7] = '{"", "part_refused_function", "part_refused_enabled", "part_refused_minimum",
                              "part_refused_pool_end", "part_refused_overlap", "part_refused_limit_sum"};

  function automatic logic [31:0] part_queues_word(tb_part_t e);
    return {6'h0, 10'(e.nq), 6'h0, 10'(e.q0)};
  endfunction

  function automatic logic [31:0] part_vectors_word(tb_part_t e);
    return {6'h0, 10'(e.nv), 6'h0, 10'(e.v0)};
  endfunction

  function automatic logic [11:0] part_entry_addr(int fn);
    return 12'(ApbPartEntryBase + 16 * fn);
  endfunction

  function automatic string part_str(tb_part_t e);
    return $sformatf("Q0 %0d NQ %0d V0 %0d NV %0d L %0d", e.q0, e.nq, e.v0, e.nv, e.limit);
  endfunction

  // MSI-X table by physical vector, as the host and the initializer left it
  logic [31:0] tab_lo[int];
  logic [31:0] tab_hi[int];
  logic [31:0] tab_data[int];
  bit tab_mask[int];

  function automatic void tab_init(int p);
    tab_lo[p] = 0;
    tab_hi[p] = 0;
    tab_data[p] = 0;
    tab_mask[p] = 1;
  endfunction

  function automatic void tab_reset();
    tab_lo.delete();
    tab_hi.delete();
    tab_data.delete();
    tab_mask.delete();
    for (int p = 0; p < NumVectors; p++) tab_init(p);
  endfunction

  // Stages an entry and commits it, checks pslverr against the model, and applies it when
  // accepted. The vector initializer runs over the new range, so its entries read as reset.
  task automatic part_commit(input int fn, input tb_part_t s, input string what, input int want_rule = -1);
    int rule;
    bit err;
    logic [31:0] unused;
    u_fw.wr(ApbPartQueues, part_queues_word(s), 0);
    u_fw.wr(ApbPartVectors, part_vectors_word(s), 0);
    u_fw.wr(ApbPartLimit, {20'h0, 12'(s.limit)}, 0);
    part.staged = s;
    rule = part.refusal(fn, s);
    if (want_rule >= 0 && rule != want_rule)
      fail($sformatf("tb: %s breaks rule %0d in the model, the test meant rule %0d", what, rule, want_rule));
    u_fw.apb(1, ApbPartCommit, 32'(fn), unused, err, 0);
    last_progress = cycle;
    if (err != (rule != 0))
      fail($sformatf("%s: commit of function %0d (%s) gave pslverr %0d, expected %0d (rule %0d)", what, fn,
                     part_str(s), err, rule != 0, rule));
    if (rule != 0) begin
      cover_hit(refusal_names[rule]);
      return;
    end
    cover_hit("part_commit");
    part.entry[fn] = s;
    for (int unsigned v = 0; v < s.nv; v++) tab_init(s.v0 + v);
  endtask

  // Reads back every committed entry of the range of functions and compares it with the model
  task automatic part_check(input string what, input int first = 0, input int last = NumFunctions - 1);
    for (int f = first; f <= last; f++) begin
      tb_part_t e;
      e = part.entry[f];
      apb_expect_rd(part_entry_addr(f), part_queues_word(e), 0, $sformatf("%s, entry %0d queues", what, f));
      apb_expect_rd(part_entry_addr(f) + 4, part_vectors_word(e), 0, $sformatf("%s, entry %0d vectors", what, f));
      apb_expect_rd(part_entry_addr(f) + 8, {20'h0, 12'(e.limit)}, 0, $sformatf("%s, entry %0d limit", what, f));
    end
  endtask

  task automatic part_status(input int fn, output logic [31:0] status);
    bit err;
    u_fw.apb(0, part_entry_addr(fn) + 12, 0, status, err, 0);
    last_progress = cycle;
    if (err) fail($sformatf("status of partition entry %0d got pslverr", fn));
  endtask

  // Polls until the vector initializer of a function has ended
  task automatic part_wait_init(input int fn, input int unsigned limit = 5000);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    do begin
      part_status(fn, status);
      if (!status[2]) return;
    end while (cycle - start < limit);
    fail($sformatf("vector initializer of function %0d still runs after %0d cycles", fn, limit));
  endtask

  // ---------------------------------------------------------------------------
  // MSI-X TABLE OF A FUNCTION
  // ---------------------------------------------------------------------------
  function automatic logic [17:0] vec_bar(int unsigned v, int unsigned dw);
    return 18'(MsixTableBase + 16 * v + 4 * dw);
  endfunction

  function automatic logic [31:0] tab_word(int fn, int unsigned v, int unsigned dw);
    int p;
    p = part.phys_vec(fn, v);
    if (p < 0) return 0;
    case (dw)
      0: return {tab_lo[p][31:2], 2'b00};
      1: return tab_hi[p];
      2: return tab_data[p];
      default: return {31'h0, tab_mask[p]};
    endcase
  endfunction

  task automatic tab_write(input int fn, input int unsigned v, input int unsigned dw, input logic [31:0] data);
    int p;
    fn_wr32(fn, vec_bar(v, dw), data);
    p = part.phys_vec(fn, v);
    if (p < 0) return;
    case (dw)
      0: tab_lo[p] = data;
      1: tab_hi[p] = data;
      2: tab_data[p] = data;
      default: tab_mask[p] = data[0];
    endcase
  endtask

  // Every dword of a function's vectors from first up to count, beyond its own count too
  task automatic tab_check(input int fn, input int unsigned first, input int unsigned count, input string what);
    for (int unsigned v = first; v < first + count && v < NumVectors; v++)
      for (int unsigned dw = 0; dw < 4; dw++)
        fn_expect32(fn, vec_bar(v, dw), tab_word(fn, v, dw), $sformatf("%s, vector %0d dword %0d", what, v, dw));
  endtask

  // PBA of a function with no message due: every qword reads 0
  task automatic pba_check_zero(input int fn, input string what);
    for (int unsigned q = 0; q < (NumVectors + 63) / 64; q++) fn_expect64(fn, 18'(MsixPbaBase + 8 * q), 64'h0, what);
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER VIEW OF EVERY FUNCTION
  // ---------------------------------------------------------------------------
  logic [31:0] view_cc[int];
  logic [31:0] view_aqa[int];
  logic [63:0] view_asq[int];
  logic [63:0] view_acq[int];

  function automatic void view_reset();
    for (int f = 0; f < NumFunctions; f++) begin
      view_cc[f] = 0;
      view_aqa[f] = 0;
      view_asq[f] = 0;
      view_acq[f] = 0;
    end
  endfunction

  // CC with EN and SHN clear, so the write starts no enable, reset or shutdown
  task automatic view_write(input int fn);
    logic [31:0] cc;
    cc = $urandom & 32'h01FF_3FFE;
    view_cc[fn] = cc & 32'h00FF_3FF0;
    view_aqa[fn] = $urandom & 32'h0FFF_0FFF;
    view_asq[fn] = {$urandom, $urandom} & ~64'hFFF;
    view_acq[fn] = {$urandom, $urandom} & ~64'hFFF;
    fn_wr32(fn, RegCc, cc);
    fn_wr32(fn, RegAqa, $urandom & 32'hF000_F000 | view_aqa[fn]);
    if (chance(50)) fn_wr64(fn, RegAsq, view_asq[fn] | 64'($urandom % 4096));
    else begin
      fn_wr32(fn, RegAsq, view_asq[fn][31:0] | 32'($urandom % 4096));
      fn_wr32(fn, RegAsq + 4, view_asq[fn][63:32]);
    end
    fn_wr64(fn, RegAcq, view_acq[fn] | 64'($urandom % 4096));
  endtask

  task automatic view_check(input int fn, input string what, input logic [31:0] csts = 0);
    fn_expect64(fn, RegCap, cap_expected(), {what, ", CAP"});
    fn_expect32(fn, RegVs, 32'h0002_0200, {what, ", VS"});
    fn_expect32(fn, RegCrto, 32'h0000_001E, {what, ", CRTO"});
    fn_expect32(fn, RegIntms, 0, {what, ", INTMS"});
    fn_expect32(fn, RegIntmc, 0, {what, ", INTMC"});
    fn_expect32(fn, RegNssr, 0, {what, ", NSSR"});
    fn_expect32(fn, RegCc, view_cc[fn], {what, ", CC"});
    fn_expect32(fn, RegCsts, csts, {what, ", CSTS"});
    fn_expect32(fn, RegAqa, view_aqa[fn], {what, ", AQA"});
    fn_expect64(fn, RegAsq, view_asq[fn], {what, ", ASQ"});
    fn_expect64(fn, RegAcq, view_acq[fn], {what, ", ACQ"});
    if (fn != 0) begin
      fn_expect32(fn, RegCmbloc, 0, {what, ", CMBLOC of a VF"});
      fn_expect32(fn, RegCmbsz, 0, {what, ", CMBSZ of a VF"});
      fn_expect64(fn, RegCmbmsc, 0, {what, ", CMBMSC of a VF"});
      fn_expect32(fn, RegCmbsts, 0, {what, ", CMBSTS of a VF"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // EVENTS OF A FUNCTION
  // ---------------------------------------------------------------------------
  task automatic expect_fn_event(input int index, input logic [7:0] code, input int fn, input logic [31:0] arg,
                                 input logic [31:0] mask, input string what);
    longint unsigned start;
    start = cycle;
    while (evt_code.size() <= index && cycle - start < 5000) @(posedge clk_i);
    if (evt_code.size() <= index) begin
      fail($sformatf("%s: no event %0d (code %h) within 5000 cycles", what, index, code));
      return;
    end
    if (evt_code[index] != code || evt_fn[index] != fn || (evt_arg[index] & mask) != (arg & mask))
      fail($sformatf("%s: event %h of function %0d arg %h, expected %h of function %0d arg %h under mask %h", what,
                     evt_code[index], evt_fn[index], evt_arg[index], code, fn, arg, mask));
  endtask
