-- SIZES

const
  SQ_SIZE    : 2;                         -- I/O SQ of each function
  CQ_SIZE    : 2;                         -- admin CQ and I/O CQ of each function
  ADMIN_CIDS : 3;                         -- admin tags of a function
  ADMIN_DEPTH: 3;                         -- admin SQ entries not yet fetched
  EVENT_DEPTH: 4;
  CTL_DEPTH  : 3;
  QM_DEPTH   : 2;
  INIT_STEPS : 2;                         -- SQ side, then CQ side

type
  fn_t     : 0 .. 1;
  acid_t   : scalarset(ADMIN_CIDS);       -- admin CID, and the admin tag that carries it
  sq_slot_t: 0 .. SQ_SIZE - 1;
  cq_slot_t: 0 .. CQ_SIZE - 1;
  cq_t     : enum { ADMIN_CQ, IO_CQ };

-- MESSAGES

  -- CQ pipe results, in pipe order
  event_kind_t: enum { EV_RESERVE_REFUSED, EV_POST_REFUSED, EV_HEAD_MOVED,
                       EV_ROOM_RETURNED, EV_DRAIN };
  event_t: record
    kind: event_kind_t;
    fn  : fn_t;
    cq  : cq_t;
    acid: acid_t;                         -- admin post refusals only
  end;

  ctl_kind_t: enum { CTL_FLUSH_SQ, CTL_FLUSH_FN };
  ctl_t: record
    kind: ctl_kind_t;
    fn  : fn_t;
  end;

  qm_entry_t: record
    fn  : fn_t;
    acid: acid_t;
  end;

-- CONTROLLER STATE

  pick_state_t: enum { PICK_IDLE, PICK_RESERVED, PICK_REFUSED };
  sq_context_t: record
    valid      : boolean;
    tail       : sq_slot_t;
    fetch      : sq_slot_t;
    head       : sq_slot_t;
    pending    : boolean;
    blocked    : boolean;                 -- asleep on a refused reservation
    pick       : pick_state_t;
    outstanding: 0 .. 1;                  -- pick to CQ entry write response
    deleting   : boolean;
    ack_seen   : boolean;                 -- flush-SQ ACK of the waiting Delete
    delete_tag : acid_t;                  -- admin tag of the waiting Delete
  end;

  cq_context_t: record
    head    : cq_slot_t;
    tail    : cq_slot_t;
    phase   : boolean;
    reserved: 0 .. 1;
    parked  : 0 .. ADMIN_CIDS;
  end;

  wait_list_t: record
    entry: array [0 .. ADMIN_CIDS - 1] of acid_t;   -- admin CQ only
    count: 0 .. ADMIN_CIDS;
    wake : boolean;
    repost: boolean;                      -- re-post of the head in flight
  end;

  tag_state_t: enum { T_FREE, T_FETCH, T_OFFER, T_FTL, T_FW,
                      T_QM, T_DELETE, T_READY, T_POSTING, T_WAIT, T_SLOT,
                      T_WRITE };
  admin_kind_t: enum { ADM_FW, ADM_DELETE };
  tag_record_t: record
    state  : tag_state_t;
    kind   : admin_kind_t;                -- admin tags only
    slot   : cq_slot_t;
    phase  : boolean;
    sq_head: sq_slot_t;                   -- I/O tag only
  end;

  -- Reset of a function: mark and drains, step 2, step 3, step 4
  reset_stage_t: enum { RS_RUN, RS_STOP, RS_FLUSH, RS_WAIT, RS_INIT };
  fn_record_t: record
    stage      : reset_stage_t;
    mark       : boolean;                 -- stopping, set at once
    stop_op    : boolean;                 -- stop op queued for the SQ pipe
    stopped    : boolean;                 -- stop op has passed the SQ pipe
    inflight   : 0 .. ADMIN_CIDS + 1;     -- every command of the function
    drains     : 0 .. 2;                  -- drain results not yet handled
    flush_ack  : boolean;
    fw_ack     : boolean;
    init_step  : 0 .. INIT_STEPS - 1;
  end;

  budget_t: record                        -- what the host may still do
    io    : 0 .. 2;
    admin : 0 .. 3;
    delete: boolean;
    reset : boolean;
  end;

-- HOST STATE

  host_slot_t: enum { HS_FREE, HS_SUBMITTED, HS_FETCHED };
  host_cmd_t : enum { HC_FREE, HC_SUBMITTED, HC_FETCHED, HC_POSTED };
  host_sq_t: record
    tail: sq_slot_t;
    head: sq_slot_t;
    slot: array [sq_slot_t] of host_slot_t;
    cmd : host_cmd_t;                     -- one I/O CID
  end;
  host_admin_t: record
    cmd : host_cmd_t;
    kind: admin_kind_t;
  end;
  cq_entry_t: record
    phase  : boolean;
    owned  : boolean;                     -- host owns it until its head doorbell
    acid   : acid_t;                      -- admin CQ
    sq_head: sq_slot_t;                   -- I/O CQ
  end;
  host_cq_t: record
    head : cq_slot_t;
    phase: boolean;
    entry: array [cq_slot_t] of cq_entry_t;
  end;
  host_delete_t: enum { HD_NONE, HD_SENT, HD_DONE };

var
  -- channels
  event      : array [0 .. EVENT_DEPTH - 1] of event_t;
  event_count: 0 .. EVENT_DEPTH;
  ctl        : array [0 .. CTL_DEPTH - 1] of ctl_t;          -- be_ctl
  ctl_count  : 0 .. CTL_DEPTH;
  qm         : array [0 .. QM_DEPTH - 1] of qm_entry_t;      -- admin engine queue
  qm_count   : 0 .. QM_DEPTH;
  doorbell   : array [fn_t] of boolean;   -- I/O tail doorbell on its way to the SQ pipe
  doorbell_value: array [fn_t] of sq_slot_t;

  -- controller
  fn         : array [fn_t] of fn_record_t;
  sqc        : array [fn_t] of sq_context_t;
  cqc        : array [fn_t] of array [cq_t] of cq_context_t;
  wait       : array [fn_t] of array [cq_t] of wait_list_t;
  io_waiting : array [fn_t] of boolean;   -- I/O CQ wait list, one I/O tag
  io         : array [fn_t] of tag_record_t;
  admin      : array [fn_t] of array [acid_t] of tag_record_t;
  reset_order: array [0 .. 1] of fn_t;    -- functions in reset, in request order
  reset_count: 0 .. 2;

  -- FTL and firmware
  ftl_ctl    : ctl_t;                     -- control message taken, not yet acknowledged
  ftl_busy   : boolean;
  ftl_flushed: array [fn_t] of boolean;   -- flush-function taken
  fw_event   : array [fn_t] of boolean;   -- reset event raised, not yet acknowledged

  -- host
  hsq        : array [fn_t] of host_sq_t;
  hadmin     : array [fn_t] of array [acid_t] of host_admin_t;
  asq        : array [fn_t] of array [0 .. ADMIN_DEPTH - 1] of acid_t;
  asq_count  : array [fn_t] of 0 .. ADMIN_DEPTH;
  hcq        : array [fn_t] of array [cq_t] of host_cq_t;
  host_delete: array [fn_t] of host_delete_t;
  budget     : array [fn_t] of budget_t;

-- HELPERS

function cq_next(s: cq_slot_t): cq_slot_t;
begin
  if s = CQ_SIZE - 1 then return 0; else return s + 1; endif;
end;

function sq_next(s: sq_slot_t): sq_slot_t;
begin
  if s = SQ_SIZE - 1 then return 0; else return s + 1; endif;
end;

function sq_distance(from: sq_slot_t; upto: sq_slot_t): 0 .. SQ_SIZE - 1;
begin
  if upto >= from then return upto - from; else return upto + SQ_SIZE - from; endif;
end;

function cq_used(f: fn_t; q: cq_t): 0 .. CQ_SIZE - 1;
begin
  if cqc[f][q].tail >= cqc[f][q].head then
    return cqc[f][q].tail - cqc[f][q].head;
  else
    return cqc[f][q].tail + CQ_SIZE - cqc[f][q].head;
  endif;
end;

function cq_room(f: fn_t): 0 .. CQ_SIZE - 1;
begin
  return CQ_SIZE - 1 - cq_used(f, IO_CQ) - cqc[f][IO_CQ].reserved;
end;

function post_blocked(f: fn_t; q: cq_t): boolean;
begin
  return cq_used(f, q) = CQ_SIZE - 1;
end;

function space(n: 0 .. EVENT_DEPTH): boolean;
begin
  return event_count + n <= EVENT_DEPTH;
end;

procedure push_event(k: event_kind_t; f: fn_t; q: cq_t);
begin
  assert event_count < EVENT_DEPTH "event queue overflow";
  event[event_count].kind := k;
  event[event_count].fn := f;
  event[event_count].cq := q;
  event_count := event_count + 1;
end;

procedure push_admin_refusal(f: fn_t; a: acid_t);
begin
  event[event_count].acid := a;
  push_event(EV_POST_REFUSED, f, ADMIN_CQ);
end;

procedure pop_event();
begin
  for i: 0 .. EVENT_DEPTH - 2 do
    if i + 1 < event_count then event[i] := event[i + 1]; endif;
  endfor;
  event_count := event_count - 1;
  undefine event[event_count];
end;

procedure push_ctl(k: ctl_kind_t; f: fn_t);
begin
  assert ctl_count < CTL_DEPTH "be_ctl overflow";
  ctl[ctl_count].kind := k;
  ctl[ctl_count].fn := f;
  ctl_count := ctl_count + 1;
end;

procedure free_tag(var t: tag_record_t);
begin
  undefine t;
  t.state := T_FREE;
end;

-- Resets and Create leave contexts in these states
procedure clear_sq(f: fn_t);
begin
  undefine sqc[f];
  sqc[f].valid := false;
  sqc[f].pending := false;
  sqc[f].blocked := false;
  sqc[f].pick := PICK_IDLE;
  sqc[f].outstanding := 0;
  sqc[f].deleting := false;
  sqc[f].ack_seen := false;
end;

procedure create_sq(f: fn_t);
begin
  clear_sq(f);
  sqc[f].valid := true;
  sqc[f].tail := 0;
  sqc[f].fetch := 0;
  sqc[f].head := 0;
end;

procedure clear_wait(f: fn_t; q: cq_t);
begin
  undefine wait[f][q].entry;
  wait[f][q].count := 0;
  wait[f][q].wake := false;
  wait[f][q].repost := false;
end;

procedure clear_cq(f: fn_t; q: cq_t);
begin
  cqc[f][q].head := 0;
  cqc[f][q].tail := 0;
  cqc[f][q].phase := true;
  cqc[f][q].reserved := 0;
  cqc[f][q].parked := 0;
  clear_wait(f, q);
  if q = IO_CQ then io_waiting[f] := false; endif;
end;

procedure create_host(f: fn_t);
begin
  hsq[f].tail := 0;
  hsq[f].head := 0;
  for i: sq_slot_t do hsq[f].slot[i] := HS_FREE; endfor;
  hsq[f].cmd := HC_FREE;
  for a: acid_t do
    undefine hadmin[f][a];
    hadmin[f][a].cmd := HC_FREE;
  endfor;
  undefine asq[f];
  asq_count[f] := 0;
  for q: cq_t do
    hcq[f][q].head := 0;
    hcq[f][q].phase := true;
    for i: cq_slot_t do
      undefine hcq[f][q].entry[i];
      hcq[f][q].entry[i].phase := false;
      hcq[f][q].entry[i].owned := false;
    endfor;
  endfor;
  host_delete[f] := HD_NONE;
end;

-- Enable with its admin queues, then Create of the I/O queue pair
procedure enable(f: fn_t);
begin
  fn[f].stage := RS_RUN;
  fn[f].mark := false;
  fn[f].stop_op := false;
  fn[f].stopped := false;
  fn[f].inflight := 0;
  fn[f].drains := 0;
  fn[f].flush_ack := false;
  fn[f].fw_ack := false;
  undefine fn[f].init_step;
  create_sq(f);
  for q: cq_t do clear_cq(f, q); endfor;
  free_tag(io[f]);
  for a: acid_t do free_tag(admin[f][a]); endfor;
  ftl_flushed[f] := false;
  create_host(f);
end;

-- COMPLETION OF DELETE I/O SQ

-- The Delete waits in the SQ context. The ACK, or any step that brings the
-- outstanding count to zero, completes it.
procedure try_delete(f: fn_t);
var a: acid_t;
begin
  if sqc[f].valid & sqc[f].deleting & sqc[f].ack_seen
     & sqc[f].outstanding = 0 then
    if io[f].state != T_FREE then
      error "Delete SQ completed with a command in flight";
    endif;
    a := sqc[f].delete_tag;
    if admin[f][a].state != T_DELETE then error "Delete SQ tag lost"; endif;
    admin[f][a].state := T_READY;
    clear_sq(f);
  endif;
end;

procedure lower_outstanding(f: fn_t);
begin
  assert sqc[f].outstanding > 0 "outstanding count underflow";
  sqc[f].outstanding := sqc[f].outstanding - 1;
  try_delete(f);
end;

procedure lower_inflight(f: fn_t);
begin
  assert fn[f].inflight > 0 "in-flight count underflow";
  fn[f].inflight := fn[f].inflight - 1;
end;

procedure issue_cq_write(f: fn_t; var t: tag_record_t);
begin
  if fn[f].mark then error "CQ entry write of a stopping function"; endif;
  t.state := T_WRITE;
end;

procedure send_msix(f: fn_t);
begin
  if fn[f].mark then error "MSI-X of a stopping function"; endif;
end;

-- RETIRE

-- A dropped post of a stopping function still retires: tag, counts and the
-- reservation of its CQ slot.
procedure retire_io(f: fn_t; reserved: boolean);
begin
  if reserved then
    assert cqc[f][IO_CQ].reserved > 0 "reservation given back twice";
    cqc[f][IO_CQ].reserved := cqc[f][IO_CQ].reserved - 1;
    push_event(EV_ROOM_RETURNED, f, IO_CQ);
  endif;
  free_tag(io[f]);
  lower_outstanding(f);
  lower_inflight(f);
end;

procedure retire_admin(f: fn_t; a: acid_t);
begin
  free_tag(admin[f][a]);
  lower_inflight(f);
end;

-- CQ PIPE

procedure take_tail(f: fn_t; q: cq_t; var t: tag_record_t);
begin
  t.slot := cqc[f][q].tail;
  t.phase := cqc[f][q].phase;
  if cqc[f][q].tail = CQ_SIZE - 1 then cqc[f][q].phase := !cqc[f][q].phase; endif;
  cqc[f][q].tail := cq_next(cqc[f][q].tail);
  if q = IO_CQ then
    assert cqc[f][q].reserved > 0 "post without a reservation";
    cqc[f][q].reserved := cqc[f][q].reserved - 1;
    t.sq_head := sqc[f].head;
  endif;
  t.state := T_SLOT;
end;

procedure wake_cq(f: fn_t; q: cq_t);
begin
  if q = IO_CQ then
    if io_waiting[f] then wait[f][q].wake := true; endif;
    sqc[f].blocked := false;
  else
    if wait[f][q].count > 0 then wait[f][q].wake := true; endif;
  endif;
end;

procedure pop_wait(f: fn_t);
begin
  for i: 0 .. ADMIN_CIDS - 2 do
    if i + 1 < wait[f][ADMIN_CQ].count then
      wait[f][ADMIN_CQ].entry[i] := wait[f][ADMIN_CQ].entry[i + 1];
    endif;
  endfor;
  wait[f][ADMIN_CQ].count := wait[f][ADMIN_CQ].count - 1;
  undefine wait[f][ADMIN_CQ].entry[wait[f][ADMIN_CQ].count];
end;

-- INITIAL STATE

procedure start(f: fn_t; io: 0 .. 2; admin: 0 .. 3; delete: boolean;
                reset: boolean);
begin
  budget[f].io := io;
  budget[f].admin := admin;
  budget[f].delete := delete;
  budget[f].reset := reset;
end;

procedure start_channels();
begin
  undefine event;
  event_count := 0;
  undefine ctl;
  ctl_count := 0;
  undefine qm;
  qm_count := 0;
  undefine reset_order;
  reset_count := 0;
  undefine ftl_ctl;
  ftl_busy := false;
  for f: fn_t do
    doorbell[f] := false;
    undefine doorbell_value[f];
    fw_event[f] := false;
    enable(f);
  endfor;
end;

-- Function 0 resets with two admin completions waiting on its full admin CQ
startstate "full admin CQ at the stop"
begin
  start_channels();
  start(0, 0, 3, false, true);
  start(1, 1, 0, false, false);
end;

-- Function 0 resets with a Delete SQ waiting and a tail doorbell on its
-- way, while function 1 deletes its idle SQ through the same admin engine
startstate "Delete SQ waiting at the stop"
begin
  start_channels();
  start(0, 2, 1, true, true);
  start(1, 0, 1, true, false);
end;

startstate "two functions reset"
begin
  start_channels();
  start(0, 1, 0, false, true);
  start(1, 1, 0, false, true);
end;

-- HOST

ruleset f: fn_t do
  rule "host submits an I/O command"
    !fn[f].mark & budget[f].io > 0 & host_delete[f] = HD_NONE
    & hsq[f].cmd = HC_FREE
    & sq_next(hsq[f].tail) != hsq[f].head & !doorbell[f]
  ==>
  begin
    budget[f].io := budget[f].io - 1;
    hsq[f].cmd := HC_SUBMITTED;
    hsq[f].slot[hsq[f].tail] := HS_SUBMITTED;
    hsq[f].tail := sq_next(hsq[f].tail);
    doorbell[f] := true;
    doorbell_value[f] := hsq[f].tail;
  end;

  ruleset a: acid_t do
    rule "host submits an admin command"
      !fn[f].mark & budget[f].admin > 0 & hadmin[f][a].cmd = HC_FREE
    ==>
    begin
      budget[f].admin := budget[f].admin - 1;
      hadmin[f][a].cmd := HC_SUBMITTED;
      hadmin[f][a].kind := ADM_FW;
      asq[f][asq_count[f]] := a;
      asq_count[f] := asq_count[f] + 1;
    end;

    rule "host deletes its I/O SQ"
      !fn[f].mark & budget[f].admin > 0 & budget[f].delete
      & hadmin[f][a].cmd = HC_FREE & host_delete[f] = HD_NONE
    ==>
    begin
      budget[f].admin := budget[f].admin - 1;
      budget[f].delete := false;
      hadmin[f][a].cmd := HC_SUBMITTED;
      hadmin[f][a].kind := ADM_DELETE;
      asq[f][asq_count[f]] := a;
      asq_count[f] := asq_count[f] + 1;
      host_delete[f] := HD_SENT;
    end;
  endruleset;

  ruleset q: cq_t do
    rule "host consumes a CQ entry"
      !fn[f].mark & space(1)
      & hcq[f][q].entry[hcq[f][q].head].owned
      & hcq[f][q].entry[hcq[f][q].head].phase = hcq[f][q].phase
    ==>
    var e: cq_entry_t;
    var h: sq_slot_t;
    var v: cq_slot_t;
    begin
      e := hcq[f][q].entry[hcq[f][q].head];
      if q = ADMIN_CQ then
        if hadmin[f][e.acid].cmd != HC_POSTED then
          error "admin CQ entry names no command awaiting completion";
        endif;
        if hadmin[f][e.acid].kind = ADM_DELETE then
          host_delete[f] := HD_DONE;
          if hsq[f].cmd = HC_FETCHED then
            error "Delete SQ completed before a fetched command";
          endif;
          if hsq[f].cmd = HC_SUBMITTED then hsq[f].cmd := HC_FREE; endif;
        endif;
        undefine hadmin[f][e.acid];
        hadmin[f][e.acid].cmd := HC_FREE;
      else
        if hsq[f].cmd != HC_POSTED then
          error "CQ entry names no command awaiting completion";
        endif;
        hsq[f].cmd := HC_FREE;
        if sq_distance(hsq[f].head, e.sq_head)
           > sq_distance(hsq[f].head, hsq[f].tail) then
          error "SQ head reported behind the host head or past the tail";
        endif;
        h := hsq[f].head;
        while h != e.sq_head do
          if hsq[f].slot[h] != HS_FETCHED then
            error "SQ head released an entry that was not read";
          endif;
          hsq[f].slot[h] := HS_FREE;
          h := sq_next(h);
        endwhile;
        hsq[f].head := e.sq_head;
      endif;

      -- release the slot with a head doorbell, applied in the CQ pipe
      undefine hcq[f][q].entry[hcq[f][q].head].acid;
      undefine hcq[f][q].entry[hcq[f][q].head].sq_head;
      hcq[f][q].entry[hcq[f][q].head].owned := false;
      if hcq[f][q].head = CQ_SIZE - 1 then hcq[f][q].phase := !hcq[f][q].phase; endif;
      hcq[f][q].head := cq_next(hcq[f][q].head);
      v := hcq[f][q].head;
      if (v >= cqc[f][q].head & v - cqc[f][q].head > cq_used(f, q))
         | (v < cqc[f][q].head & v + CQ_SIZE - cqc[f][q].head > cq_used(f, q)) then
        error "CQ head doorbell beyond the posted tail";
      endif;
      cqc[f][q].head := v;
      push_event(EV_HEAD_MOVED, f, q);
    end;
  endruleset;

  -- FLR or CC.EN cleared. The host leaves the function alone until it is
  -- enabled again.
  rule "host resets the function"
    fn[f].stage = RS_RUN & budget[f].reset & space(2)
  ==>
  begin
    budget[f].reset := false;
    fn[f].stage := RS_STOP;
    fn[f].mark := true;
    fn[f].stop_op := true;
    reset_order[reset_count] := f;
    reset_count := reset_count + 1;

    -- one drain op per CQ, behind every earlier op of the CQ pipe
    for q: cq_t do push_event(EV_DRAIN, f, q); endfor;
    fn[f].drains := 2;
  end;
endruleset;

-- HOST MEMORY

ruleset f: fn_t do
  rule "memory serves an SQ entry read"
    io[f].state = T_FETCH
  ==>
  begin
    if hsq[f].slot[io[f].slot] != HS_SUBMITTED then
      error "SQ slot read that the tail does not cover";
    endif;
    hsq[f].slot[io[f].slot] := HS_FETCHED;
    hsq[f].cmd := HC_FETCHED;

    -- release, with the pre-dispatch check
    sqc[f].head := sq_next(sqc[f].head);
    if sqc[f].deleting | fn[f].mark then
      io[f].state := T_READY;
    else
      io[f].state := T_OFFER;
    endif;
  end;
endruleset;

-- SQ PIPE

ruleset f: fn_t do
  -- Tail doorbells and the stop op reach the SQ pipe in BAR0 order
  rule "tail doorbell in the SQ pipe"
    doorbell[f]
  ==>
  begin
    doorbell[f] := false;
    if !sqc[f].valid then error "tail doorbell for a missing SQ"; endif;
    sqc[f].tail := doorbell_value[f];
    sqc[f].pending := true;
    undefine doorbell_value[f];
  end;

  rule "stop op in the SQ pipe"
    fn[f].stop_op & !doorbell[f]
  ==>
  begin
    fn[f].stop_op := false;
    fn[f].stopped := true;
  end;

  -- The pick holds the function's I/O tag credit and reserves one CQ slot
  rule "pick the I/O SQ and reserve a CQ slot"
    sqc[f].valid & sqc[f].pending & !sqc[f].deleting & !sqc[f].blocked
    & !fn[f].mark & sqc[f].pick = PICK_IDLE & io[f].state = T_FREE
    & space(1)
  ==>
  begin
    sqc[f].outstanding := 1;
    fn[f].inflight := fn[f].inflight + 1;
    if cq_room(f) > 0 then
      cqc[f][IO_CQ].reserved := cqc[f][IO_CQ].reserved + 1;
      sqc[f].pick := PICK_RESERVED;
    else
      push_event(EV_RESERVE_REFUSED, f, IO_CQ);
      sqc[f].pick := PICK_REFUSED;
    endif;
  end;

  rule "claim an I/O SQ entry"
    sqc[f].valid & sqc[f].pick = PICK_RESERVED & !sqc[f].deleting
    & !fn[f].stopped & sqc[f].fetch != sqc[f].tail
  ==>
  begin
    sqc[f].pick := PICK_IDLE;
    io[f].state := T_FETCH;
    io[f].slot := sqc[f].fetch;
    sqc[f].fetch := sq_next(sqc[f].fetch);
  end;

  -- Nothing to fetch: clear pending and give the reservation back
  rule "claim gets nothing"
    sqc[f].valid & sqc[f].pick = PICK_RESERVED & space(1)
    & (sqc[f].deleting | fn[f].stopped | sqc[f].fetch = sqc[f].tail)
  ==>
  begin
    sqc[f].pick := PICK_IDLE;
    sqc[f].pending := false;
    cqc[f][IO_CQ].reserved := cqc[f][IO_CQ].reserved - 1;
    push_event(EV_ROOM_RETURNED, f, IO_CQ);
    lower_outstanding(f);
    lower_inflight(f);
  end;

  -- The admin SQ reserves nothing. A claim picked before the mark can still
  -- pass the SQ pipe ahead of the stop op, and its command is released at
  -- once: to firmware or the admin engine, or aborted after the mark. Its
  -- doorbell follows an I/O doorbell written before it.
  rule "claim an admin SQ entry"
    asq_count[f] > 0 & !fn[f].stopped & !doorbell[f]
  ==>
  var a: acid_t;
  begin
    a := asq[f][0];
    for i: 0 .. ADMIN_DEPTH - 2 do
      if i + 1 < asq_count[f] then asq[f][i] := asq[f][i + 1]; endif;
    endfor;
    asq_count[f] := asq_count[f] - 1;
    undefine asq[f][asq_count[f]];

    if admin[f][a].state != T_FREE then error "admin tag in use"; endif;
    if hadmin[f][a].cmd != HC_SUBMITTED then error "admin entry not submitted"; endif;
    hadmin[f][a].cmd := HC_FETCHED;
    fn[f].inflight := fn[f].inflight + 1;
    admin[f][a].kind := hadmin[f][a].kind;
    if fn[f].mark then
      admin[f][a].state := T_READY;
    elsif admin[f][a].kind = ADM_FW then
      admin[f][a].state := T_FW;
    else
      assert qm_count < QM_DEPTH "admin engine queue overflow";
      qm[qm_count].fn := f;
      qm[qm_count].acid := a;
      qm_count := qm_count + 1;
      admin[f][a].state := T_QM;
    endif;
  end;
endruleset;

-- FTL

ruleset f: fn_t do
  -- An offer on be_cmd stays until the FTL takes it
  rule "FTL takes the command"
    io[f].state = T_OFFER
  ==>
  begin
    if ftl_flushed[f] then error "command for the FTL after its flush-function"; endif;
    io[f].state := T_FTL;
  end;

  rule "FTL completes the command"
    io[f].state = T_FTL
  ==>
  begin
    io[f].state := T_READY;
  end;
endruleset;

-- FTL CONTROL MESSAGES

rule "FTL takes a control message"
  !ftl_busy & ctl_count > 0
==>
begin
  ftl_ctl := ctl[0];
  for i: 0 .. CTL_DEPTH - 2 do
    if i + 1 < ctl_count then ctl[i] := ctl[i + 1]; endif;
  endfor;
  ctl_count := ctl_count - 1;
  undefine ctl[ctl_count];
  ftl_busy := true;
  if ftl_ctl.kind = CTL_FLUSH_FN then ftl_flushed[ftl_ctl.fn] := true; endif;
end;

-- Every held command in scope is completed before the ACK
rule "FTL acknowledges the control message"
  ftl_busy & io[ftl_ctl.fn].state != T_FTL
==>
var f: fn_t;
begin
  f := ftl_ctl.fn;
  ftl_busy := false;
  if ftl_ctl.kind = CTL_FLUSH_SQ then
    if !sqc[f].valid | !sqc[f].deleting | sqc[f].ack_seen then
      error "flush-SQ ACK for no waiting Delete";
    endif;
    sqc[f].ack_seen := true;
    try_delete(f);
  else
    if fn[f].stage != RS_FLUSH | fn[f].flush_ack then
      error "flush-function ACK nobody asked for";
    endif;
    fn[f].flush_ack := true;
    if fn[f].fw_ack then fn[f].stage := RS_WAIT; endif;
  endif;
  undefine ftl_ctl;
end;

-- FIRMWARE AND ADMIN ENGINE

ruleset f: fn_t do
  ruleset a: acid_t do
    rule "firmware completes an admin command"
      admin[f][a].state = T_FW
    ==>
    begin
      admin[f][a].state := T_READY;
    end;
  endruleset;

  rule "firmware acknowledges the reset event"
    fw_event[f]
    & forall a: acid_t do admin[f][a].state != T_FW endforall
  ==>
  begin
    fw_event[f] := false;
    if fn[f].stage != RS_FLUSH | fn[f].fw_ack then
      error "reset acknowledgement nobody asked for";
    endif;
    fn[f].fw_ack := true;
    if fn[f].flush_ack then fn[f].stage := RS_WAIT; endif;
  end;
endruleset;

-- The admin engine parks a Delete in the SQ context and goes on. Commands
-- of a stopping function complete without effect.
rule "admin engine runs Delete SQ"
  qm_count > 0 & ctl_count < CTL_DEPTH
==>
var f: fn_t;
var a: acid_t;
begin
  f := qm[0].fn;
  a := qm[0].acid;
  for i: 0 .. QM_DEPTH - 2 do
    if i + 1 < qm_count then qm[i] := qm[i + 1]; endif;
  endfor;
  qm_count := qm_count - 1;
  undefine qm[qm_count];

  if admin[f][a].state != T_QM then error "admin engine command lost"; endif;
  if fn[f].mark then
    admin[f][a].state := T_READY;
  else
    if !sqc[f].valid | sqc[f].deleting then error "Delete of a missing SQ"; endif;
    sqc[f].deleting := true;
    sqc[f].delete_tag := a;
    admin[f][a].state := T_DELETE;
    push_ctl(CTL_FLUSH_SQ, f);
    try_delete(f);
  endif;
end;

-- COMPLETION ENGINE

ruleset f: fn_t do
  rule "post an I/O completion"
    io[f].state = T_READY & space(1)
  ==>
  begin
    if fn[f].mark then
      retire_io(f, true);
    elsif cqc[f][IO_CQ].parked > 0 | post_blocked(f, IO_CQ) then
      cqc[f][IO_CQ].parked := cqc[f][IO_CQ].parked + 1;
      push_event(EV_POST_REFUSED, f, IO_CQ);
      io[f].state := T_POSTING;
    else
      take_tail(f, IO_CQ, io[f]);
    endif;
  end;

  ruleset a: acid_t do
    rule "post an admin completion"
      admin[f][a].state = T_READY & space(1)
    ==>
    begin
      if fn[f].mark then
        retire_admin(f, a);
      elsif cqc[f][ADMIN_CQ].parked > 0 | post_blocked(f, ADMIN_CQ) then
        cqc[f][ADMIN_CQ].parked := cqc[f][ADMIN_CQ].parked + 1;
        push_admin_refusal(f, a);
        admin[f][a].state := T_POSTING;
      else
        take_tail(f, ADMIN_CQ, admin[f][a]);
      endif;
    end;

    -- A slot taken before the mark is not written after it
    rule "issue the admin CQ entry write"
      admin[f][a].state = T_SLOT
    ==>
    begin
      if fn[f].mark then
        retire_admin(f, a);
      else
        issue_cq_write(f, admin[f][a]);
      endif;
    end;

    rule "admin CQ entry write and its response"
      admin[f][a].state = T_WRITE
    ==>
    var i: cq_slot_t;
    begin
      i := admin[f][a].slot;
      if hcq[f][ADMIN_CQ].entry[i].owned then
        error "CQ slot written while the host owns it";
      endif;
      if hcq[f][ADMIN_CQ].entry[i].phase = admin[f][a].phase then
        error "phase tag did not invert";
      endif;
      if hadmin[f][a].cmd != HC_FETCHED then
        error "admin completion for a command not fetched or already completed";
      endif;
      hadmin[f][a].cmd := HC_POSTED;
      hcq[f][ADMIN_CQ].entry[i].phase := admin[f][a].phase;
      hcq[f][ADMIN_CQ].entry[i].owned := true;
      hcq[f][ADMIN_CQ].entry[i].acid := a;
      -- an entry that lands after the mark asks for no interrupt
      if !fn[f].mark then send_msix(f); endif;
      retire_admin(f, a);
    end;
  endruleset;

  rule "issue the I/O CQ entry write"
    io[f].state = T_SLOT
  ==>
  begin
    if fn[f].mark then
      retire_io(f, false);
    else
      issue_cq_write(f, io[f]);
    endif;
  end;

  rule "I/O CQ entry write and its response"
    io[f].state = T_WRITE
  ==>
  var i: cq_slot_t;
  begin
    i := io[f].slot;
    if hcq[f][IO_CQ].entry[i].owned then
      error "CQ slot written while the host owns it";
    endif;
    if hcq[f][IO_CQ].entry[i].phase = io[f].phase then
      error "phase tag did not invert";
    endif;
    if hsq[f].cmd != HC_FETCHED then
      error "completion for a command not fetched or already completed";
    endif;
    hsq[f].cmd := HC_POSTED;
    hcq[f][IO_CQ].entry[i].phase := io[f].phase;
    hcq[f][IO_CQ].entry[i].owned := true;
    hcq[f][IO_CQ].entry[i].sq_head := io[f].sq_head;
    if !fn[f].mark then send_msix(f); endif;
    retire_io(f, false);
  end;

  -- No post op of a stopping function enters the CQ pipe after its drain op
  rule "re-post the admin wait-list head"
    wait[f][ADMIN_CQ].wake & wait[f][ADMIN_CQ].count > 0
    & !wait[f][ADMIN_CQ].repost & !fn[f].mark & space(1)
  ==>
  var a: acid_t;
  begin
    a := wait[f][ADMIN_CQ].entry[0];
    wait[f][ADMIN_CQ].wake := false;
    if post_blocked(f, ADMIN_CQ) then
      wait[f][ADMIN_CQ].repost := true;
      push_admin_refusal(f, a);
    else
      cqc[f][ADMIN_CQ].parked := cqc[f][ADMIN_CQ].parked - 1;
      pop_wait(f);
      take_tail(f, ADMIN_CQ, admin[f][a]);
      wait[f][ADMIN_CQ].wake := cqc[f][ADMIN_CQ].parked > 0;
    endif;
  end;

  rule "re-post the I/O wait-list head"
    wait[f][IO_CQ].wake & io_waiting[f] & !wait[f][IO_CQ].repost
    & !fn[f].mark & space(1)
  ==>
  begin
    wait[f][IO_CQ].wake := false;
    if post_blocked(f, IO_CQ) then
      wait[f][IO_CQ].repost := true;
      push_event(EV_POST_REFUSED, f, IO_CQ);
    else
      cqc[f][IO_CQ].parked := cqc[f][IO_CQ].parked - 1;
      io_waiting[f] := false;
      take_tail(f, IO_CQ, io[f]);
      wait[f][IO_CQ].wake := cqc[f][IO_CQ].parked > 0;
    endif;
  end;
endruleset;

-- CQ PIPE RESULTS

rule "CQ pipe result"
  event_count > 0
==>
var e: event_t;
var f: fn_t;
var q: cq_t;
var a: acid_t;
begin
  e := event[0];
  f := e.fn;
  q := e.cq;
  pop_event();
  switch e.kind
  case EV_RESERVE_REFUSED:
    if !sqc[f].valid | sqc[f].pick != PICK_REFUSED then
      error "refusal nobody asked for";
    endif;
    sqc[f].pick := PICK_IDLE;
    sqc[f].blocked := true;
    lower_outstanding(f);
    lower_inflight(f);

  case EV_POST_REFUSED:
    if q = IO_CQ then
      if io[f].state = T_POSTING then
        io_waiting[f] := true;
        io[f].state := T_WAIT;
      elsif io[f].state = T_WAIT & wait[f][q].repost then
        wait[f][q].repost := false;
      else
        error "refusal for a tag not posting";
      endif;
    else
      a := e.acid;
      if admin[f][a].state = T_POSTING then
        wait[f][q].entry[wait[f][q].count] := a;
        wait[f][q].count := wait[f][q].count + 1;
        admin[f][a].state := T_WAIT;
      elsif admin[f][a].state = T_WAIT & wait[f][q].repost
            & wait[f][q].entry[0] = a then
        wait[f][q].repost := false;
      else
        error "refusal for a tag not posting";
      endif;
    endif;

  case EV_HEAD_MOVED, EV_ROOM_RETURNED:
    wake_cq(f, q);

  -- Every waiting post of the CQ retires as a dropped post
  case EV_DRAIN:
    if !fn[f].mark | fn[f].drains = 0 then error "drain of a running function"; endif;
    if wait[f][q].repost then error "drain with a re-post in flight"; endif;
    if q = IO_CQ then
      if io_waiting[f] then
        io_waiting[f] := false;
        retire_io(f, true);
      endif;
    else
      for i: 0 .. ADMIN_CIDS - 1 do
        if i < wait[f][q].count then retire_admin(f, wait[f][q].entry[i]); endif;
      endfor;
    endif;
    clear_wait(f, q);
    fn[f].drains := fn[f].drains - 1;
  endswitch;
end;

-- FUNCTION RESET

ruleset f: fn_t do
  -- Step 2 runs for one function at a time, in request order, after the
  -- stop op and after an offer of the function on be_cmd has been taken.
  rule "send flush-function and the reset event"
    fn[f].stage = RS_STOP & fn[f].stopped & io[f].state != T_OFFER
    & ctl_count < CTL_DEPTH
    & (reset_order[0] = f
       | (fn[reset_order[0]].stage != RS_STOP
          & fn[reset_order[0]].stage != RS_FLUSH))
  ==>
  begin
    fn[f].stage := RS_FLUSH;
    push_ctl(CTL_FLUSH_FN, f);
    fw_event[f] := true;
  end;

  -- Steps 3 and 4: the initializer runs for the oldest request only
  rule "start the initializer"
    fn[f].stage = RS_WAIT & fn[f].inflight = 0 & fn[f].drains = 0
    & reset_order[0] = f
  ==>
  begin
    fn[f].stage := RS_INIT;
    fn[f].init_step := 0;
  end;

  rule "initializer step"
    fn[f].stage = RS_INIT
  ==>
  begin
    switch fn[f].init_step
    case 0:
      if io[f].state != T_FREE
         | exists a: acid_t do admin[f][a].state != T_FREE endexists then
        error "initializer with a tag of the function in use";
      endif;
      clear_sq(f);
      fn[f].init_step := 1;
    case 1:
      for q: cq_t do clear_cq(f, q); endfor;

      -- step 5, then the host enables the function and creates its queues
      if reset_count = 2 then reset_order[0] := reset_order[1]; endif;
      undefine reset_order[reset_count - 1];
      reset_count := reset_count - 1;
      enable(f);
    endswitch;
  end;
endruleset;

-- INVARIANTS

function admin_busy(f: fn_t): 0 .. ADMIN_CIDS;
var n: 0 .. ADMIN_CIDS;
begin
  n := 0;
  for a: acid_t do
    if admin[f][a].state != T_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function pick_held(f: fn_t): 0 .. 1;
begin
  if sqc[f].pick = PICK_IDLE then return 0; endif;
  return 1;
end;

function io_busy(f: fn_t): 0 .. 1;
begin
  if io[f].state = T_FREE then return 0; endif;
  return 1;
end;

-- Refusals of posts still on their way to the wait list
function refusals_in_flight(f: fn_t; q: cq_t): 0 .. ADMIN_CIDS;
var n: 0 .. ADMIN_CIDS;
begin
  n := 0;
  for i: 0 .. EVENT_DEPTH - 1 do
    if i < event_count & event[i].kind = EV_POST_REFUSED & event[i].fn = f
       & event[i].cq = q then
      if q = IO_CQ then
        if io[f].state = T_POSTING then n := n + 1; endif;
      elsif admin[f][event[i].acid].state = T_POSTING then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function waiting(f: fn_t; q: cq_t): 0 .. ADMIN_CIDS;
begin
  if q = ADMIN_CQ then return wait[f][q].count; endif;
  if io_waiting[f] then return 1; endif;
  return 0;
end;

function events_of(f: fn_t): boolean;
begin
  return exists i: 0 .. EVENT_DEPTH - 1 do
    i < event_count & event[i].fn = f
  endexists;
end;

invariant "in-flight count matches the commands of the function"
  forall f: fn_t do
    fn[f].inflight = io_busy(f) + pick_held(f) + admin_busy(f)
  endforall;

invariant "outstanding count matches the commands of the SQ"
  forall f: fn_t do
    sqc[f].outstanding = io_busy(f) + pick_held(f)
  endforall;

invariant "CQ never overcommitted"
  forall f: fn_t do
    cq_used(f, IO_CQ) + cqc[f][IO_CQ].reserved <= CQ_SIZE - 1
  endforall;

invariant "wait list matches the parked count"
  forall f: fn_t do forall q: cq_t do
    fn[f].mark
    | cqc[f][q].parked = waiting(f, q) + refusals_in_flight(f, q)
  endforall endforall;

invariant "quiescent CQ has no parked entry it could post"
  forall f: fn_t do forall q: cq_t do
    (fn[f].mark | events_of(f) | wait[f][q].repost | wait[f][q].wake)
    | waiting(f, q) = 0 | post_blocked(f, q)
  endforall endforall;

invariant "quiescent SQ is not blocked while its CQ has room"
  forall f: fn_t do
    events_of(f) | !(sqc[f].valid & sqc[f].blocked & cq_room(f) > 0)
  endforall;

liveness "every reset ends and every command completes"
  forall f: fn_t do fn[f].stage = RS_RUN & fn[f].inflight = 0 endforall;
