-- SIZES

const
  SQ_COUNT    : 2;
  SQ_SIZE     : 2;
  CQ_SIZE     : 3;
  PAGE_SLOTS  : 2;                        -- CQ entries per host page
  PAGE_COUNT  : 2;
  TAG_COUNT   : 2;                        -- I/O tags, admin tags are apart
  CID_COUNT   : 2;
  EVENT_DEPTH : 3;
  DELETE_SQ   : 2;                        -- the SQ that Delete SQ removes
  DELETE_SQ_COMMANDS: 1;                  -- host budget on that SQ

type
  sq_t     : 1 .. SQ_COUNT;
  sq_slot_t: 0 .. SQ_SIZE - 1;
  cq_slot_t: 0 .. CQ_SIZE - 1;
  page_t   : 0 .. PAGE_COUNT - 1;
  tag_t    : scalarset(TAG_COUNT);
  cid_t    : 0 .. CID_COUNT - 1;

-- MESSAGES

  doorbell_kind_t: enum { DB_SQ_TAIL, DB_CQ_HEAD, DB_ADMIN_TAIL };

  -- CQ pipe results, in pipe order
  event_kind_t: enum { EV_RESERVE_REFUSED, EV_POST_REFUSED, EV_HEAD_MOVED,
                       EV_ROOM_RETURNED, EV_PAGE_ARRIVED };
  event_t: record
    kind: event_kind_t;
    sq  : sq_t;
    tag : tag_t;
  end;

-- CONTROLLER STATE

  pick_state_t: enum { PICK_IDLE, PICK_RESERVED, PICK_REFUSED };
  sq_context_t: record
    valid     : boolean;
    tail      : sq_slot_t;
    fetch     : sq_slot_t;
    head      : sq_slot_t;
    pending   : boolean;
    deleting  : boolean;
    blocked   : boolean;                  -- CQ reservation refused
    pick      : pick_state_t;
    outstanding: 0 .. TAG_COUNT;          -- pick to CQ entry write response
  end;

  cq_context_t: record
    head    : cq_slot_t;
    tail    : cq_slot_t;
    phase   : boolean;
    reserved: 0 .. CQ_SIZE - 1;
    parked  : 0 .. TAG_COUNT;
    page_ok : array [page_t] of boolean;
  end;

  tag_state_t: enum { T_FREE, T_FETCH, T_ROB, T_FTL, T_READY, T_POSTING,
                      T_WAIT, T_CQ_WRITE };
  write_state_t: enum { W_ISSUED, W_RESPONSE };
  tag_record_t: record
    state     : tag_state_t;
    sq        : sq_t;
    slot      : sq_slot_t;
    cid       : cid_t;
    data_count: 0 .. 1;
    complete  : boolean;                  -- FTL COMPLETE held
    data_write: write_state_t;
    cq_write  : write_state_t;
    cq_slot   : cq_slot_t;
    phase     : boolean;
    sq_head   : sq_slot_t;
  end;

  qm_state_t: enum { QM_IDLE, QM_FETCHED, QM_WAIT, QM_DONE };

-- FTL STATE

  ftl_state_t: enum { FTL_NONE, FTL_HELD, FTL_DATA, FTL_DATA_DONE,
                      FTL_DATA_COMPLETE };
  ftl_record_t: record
    state: ftl_state_t;
    sq   : sq_t;
  end;

-- HOST STATE

  host_slot_state_t: enum { HS_FREE, HS_SUBMITTED, HS_FETCHED };
  host_slot_t: record
    state: host_slot_state_t;
    cid  : cid_t;
  end;
  host_cmd_t: enum { HC_FREE, HC_SUBMITTED, HC_FETCHED, HC_POSTED };
  host_sq_t: record
    tail : sq_slot_t;
    head : sq_slot_t;
    slot : array [sq_slot_t] of host_slot_t;
    cmd  : array [cid_t] of host_cmd_t;
  end;
  cq_entry_t: record
    phase  : boolean;
    owned  : boolean;                     -- host owns it until its head doorbell
    sqid   : sq_t;
    cid    : cid_t;
    sq_head: sq_slot_t;
  end;
  host_delete_t: enum { HD_NONE, HD_SENT, HD_DONE };

var
  -- channels
  event         : array [0 .. EVENT_DEPTH - 1] of event_t;
  event_count   : 0 .. EVENT_DEPTH;
  done_msg      : array [tag_t] of boolean;   -- be_done
  flush_msg     : boolean;                    -- be_ctl flush SQ
  page_read     : array [page_t] of boolean;

  -- controller
  sqc           : array [sq_t] of sq_context_t;
  cqc           : cq_context_t;
  tag           : array [tag_t] of tag_record_t;
  promised      : 0 .. TAG_COUNT;             -- tag credits held by picks
  rob           : array [0 .. TAG_COUNT - 1] of tag_t;
  rob_count     : 0 .. TAG_COUNT;
  wait_list     : array [0 .. TAG_COUNT - 1] of tag_t;
  wait_count    : 0 .. TAG_COUNT;
  wake          : boolean;
  repost        : boolean;                    -- wait-list head re-post in flight
  irq_early     : array [tag_t] of boolean;   -- interrupt asked before entry landed
  qm            : qm_state_t;
  ack_seen      : boolean;

  -- FTL
  ftl           : array [tag_t] of ftl_record_t;
  flushing      : boolean;

  -- host
  hsq           : array [sq_t] of host_sq_t;
  cq_mem        : array [cq_slot_t] of cq_entry_t;
  host_head     : cq_slot_t;
  host_phase    : boolean;
  host_delete   : host_delete_t;
  host_budget   : 0 .. DELETE_SQ_COMMANDS;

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

function cq_used(): 0 .. CQ_SIZE - 1;
begin
  if cqc.tail >= cqc.head then
    return cqc.tail - cqc.head;
  else
    return cqc.tail + CQ_SIZE - cqc.head;
  endif;
end;

function cq_room(): 0 .. CQ_SIZE - 1;
begin
  return CQ_SIZE - 1 - cq_used() - cqc.reserved;
end;

function page_of(s: cq_slot_t): page_t;
begin
  return s / PAGE_SLOTS;
end;

procedure push_event(k: event_kind_t);
begin
  assert event_count < EVENT_DEPTH "event queue overflow";
  event[event_count].kind := k;
  event_count := event_count + 1;
end;

procedure push_sq_event(k: event_kind_t; s: sq_t);
begin
  event[event_count].sq := s;
  push_event(k);
end;

procedure push_tag_event(k: event_kind_t; t: tag_t);
begin
  event[event_count].tag := t;
  push_event(k);
end;

procedure pop_event();
begin
  for i: 0 .. EVENT_DEPTH - 2 do
    if i + 1 < event_count then event[i] := event[i + 1]; endif;
  endfor;
  event_count := event_count - 1;
  undefine event[event_count];
end;

-- Doorbells reach their queue pipe in write order
procedure ring(k: doorbell_kind_t; q: sq_t; v: cq_slot_t);
begin
  if k = DB_ADMIN_TAIL then
    if qm != QM_IDLE then error "second Delete SQ"; endif;
    qm := QM_FETCHED;
  elsif k = DB_SQ_TAIL then
    if !sqc[q].valid then
      error "tail doorbell for a missing SQ";
    endif;
    sqc[q].tail := v;
    sqc[q].pending := true;
  else
    if (v >= cqc.head & v - cqc.head > cq_used())
       | (v < cqc.head & v + CQ_SIZE - cqc.head > cq_used()) then
      error "CQ head doorbell beyond the posted tail";
    endif;
    cqc.head := v;
    push_event(EV_HEAD_MOVED);
  endif;
end;

procedure free_tag(t: tag_t);
begin
  undefine tag[t];
  tag[t].state := T_FREE;
end;

function free_tags(): 0 .. TAG_COUNT;
var n: 0 .. TAG_COUNT;
begin
  n := 0;
  for t: tag_t do
    if tag[t].state = T_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

-- Claim the tail slot. Entering a page drops the old page pointer and
-- prefetches the pointer of the following page.
procedure take_tail(t: tag_t);
var old_page: page_t;
var new_page: page_t;
begin
  assert cqc.reserved > 0 "post without a reservation";
  tag[t].cq_slot := cqc.tail;
  tag[t].phase := cqc.phase;
  old_page := page_of(cqc.tail);
  if cqc.tail = CQ_SIZE - 1 then cqc.phase := !cqc.phase; endif;
  cqc.tail := cq_next(cqc.tail);
  cqc.reserved := cqc.reserved - 1;
  new_page := page_of(cqc.tail);
  if new_page != old_page then
    cqc.page_ok[old_page] := false;
    if new_page = PAGE_COUNT - 1 then
      assert !page_read[0] & !cqc.page_ok[0] "page pointer fetched twice";
      page_read[0] := true;
    else
      assert !page_read[new_page + 1] & !cqc.page_ok[new_page + 1]
        "page pointer fetched twice";
      page_read[new_page + 1] := true;
    endif;
  endif;
end;

function post_blocked(): boolean;
begin
  return !cqc.page_ok[page_of(cqc.tail)] | cq_used() = CQ_SIZE - 1;
end;

-- Build the entry in pipe order, so SQ head never goes back within one CQ.
procedure build_entry(t: tag_t);
begin
  tag[t].sq_head := sqc[tag[t].sq].head;
  tag[t].cq_write := W_ISSUED;
  tag[t].state := T_CQ_WRITE;
end;

procedure wake_cq();
begin
  if wait_count > 0 then wake := true; endif;
  for s: sq_t do
    if sqc[s].valid then sqc[s].blocked := false; endif;
  endfor;
end;

-- Pipe results not yet seen by the wait list
function results_in_flight(k: event_kind_t; st: tag_state_t): 0 .. TAG_COUNT;
var n: 0 .. TAG_COUNT;
begin
  n := 0;
  for i: 0 .. EVENT_DEPTH - 1 do
    if i < event_count & event[i].kind = k then
      if tag[event[i].tag].state = st then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- BACKEND RESPONSES

procedure take_data(t: tag_t);
begin
  if tag[t].state != T_FTL | tag[t].complete then
    error "DATA for a tag that is not dispatched or is completing";
  endif;
  tag[t].data_count := 1;
  tag[t].data_write := W_ISSUED;
end;

procedure take_complete(t: tag_t);
begin
  if tag[t].state != T_FTL | tag[t].complete then
    error "COMPLETE for a tag that is not dispatched";
  endif;
  tag[t].complete := true;
  if tag[t].data_count = 0 then tag[t].state := T_READY; endif;
end;

procedure take_ack();
begin
  if qm != QM_WAIT | ack_seen then error "flush ACK nobody asked for"; endif;
  ack_seen := true;
end;

procedure send_msix();
begin
  if exists t: tag_t do irq_early[t] endexists then
    error "MSI-X ahead of the CQ entry write response";
  endif;
end;

-- INITIAL STATE

startstate "created"
begin
  undefine event;
  event_count := 0;
  for t: tag_t do
    done_msg[t] := false;
    free_tag(t);
    irq_early[t] := false;
    undefine ftl[t];
    ftl[t].state := FTL_NONE;
  endfor;
  flush_msg := false;

  for s: sq_t do
    sqc[s].valid := true;
    sqc[s].tail := 0;
    sqc[s].fetch := 0;
    sqc[s].head := 0;
    sqc[s].pending := false;
    sqc[s].deleting := false;
    sqc[s].blocked := false;
    sqc[s].pick := PICK_IDLE;
    sqc[s].outstanding := 0;
  endfor;

  -- Create CQ reads the first page pointer and prefetches the second
  cqc.head := 0;
  cqc.tail := 0;
  cqc.phase := true;
  cqc.reserved := 0;
  cqc.parked := 0;
  cqc.page_ok[0] := true;
  cqc.page_ok[1] := false;
  page_read[0] := false;
  page_read[1] := true;

  promised := 0;
  undefine rob;
  rob_count := 0;
  undefine wait_list;
  wait_count := 0;
  wake := false;
  repost := false;
  qm := QM_IDLE;
  ack_seen := false;
  flushing := false;

  for s: sq_t do
    hsq[s].tail := 0;
    hsq[s].head := 0;
    for i: sq_slot_t do
      undefine hsq[s].slot[i];
      hsq[s].slot[i].state := HS_FREE;
    endfor;
    for c: cid_t do hsq[s].cmd[c] := HC_FREE; endfor;
  endfor;
  for i: cq_slot_t do
    undefine cq_mem[i];
    cq_mem[i].phase := false;
    cq_mem[i].owned := false;
  endfor;
  host_head := 0;
  host_phase := true;
  host_delete := HD_NONE;
  host_budget := DELETE_SQ_COMMANDS;
end;

-- HOST

ruleset s: sq_t do
  rule "host submits a command"
    !(s = DELETE_SQ & (host_delete != HD_NONE | host_budget = 0))
    & sq_next(hsq[s].tail) != hsq[s].head
    & exists c: cid_t do hsq[s].cmd[c] = HC_FREE endexists
  ==>
  var c: cid_t;
  begin
    c := 0;
    while hsq[s].cmd[c] != HC_FREE do c := c + 1; endwhile;
    hsq[s].cmd[c] := HC_SUBMITTED;
    if s = DELETE_SQ then host_budget := host_budget - 1; endif;
    hsq[s].slot[hsq[s].tail].state := HS_SUBMITTED;
    hsq[s].slot[hsq[s].tail].cid := c;
    hsq[s].tail := sq_next(hsq[s].tail);
    ring(DB_SQ_TAIL, s, hsq[s].tail);
  end;
endruleset;

rule "host consumes a CQ entry"
  cq_mem[host_head].owned & cq_mem[host_head].phase = host_phase
  & event_count < EVENT_DEPTH
==>
var e: cq_entry_t;
var h: sq_slot_t;
begin
  e := cq_mem[host_head];
  if hsq[e.sqid].cmd[e.cid] != HC_POSTED then
    error "CQ entry names no command awaiting completion";
  endif;
  hsq[e.sqid].cmd[e.cid] := HC_FREE;

  -- SQ head release
  if sq_distance(hsq[e.sqid].head, e.sq_head)
     > sq_distance(hsq[e.sqid].head, hsq[e.sqid].tail) then
    error "SQ head reported behind the host head or past the tail";
  endif;
  h := hsq[e.sqid].head;
  while h != e.sq_head do
    if hsq[e.sqid].slot[h].state != HS_FETCHED then
      error "SQ head released an entry that was not read";
    endif;
    undefine hsq[e.sqid].slot[h];
    hsq[e.sqid].slot[h].state := HS_FREE;
    h := sq_next(h);
  endwhile;
  hsq[e.sqid].head := e.sq_head;

  -- release the slot with a head doorbell
  undefine cq_mem[host_head].sqid;
  undefine cq_mem[host_head].cid;
  undefine cq_mem[host_head].sq_head;
  cq_mem[host_head].owned := false;
  if host_head = CQ_SIZE - 1 then host_phase := !host_phase; endif;
  host_head := cq_next(host_head);
  ring(DB_CQ_HEAD, 1, host_head);
end;

rule "host deletes the SQ"
  host_delete = HD_NONE
==>
begin
  host_delete := HD_SENT;
  ring(DB_ADMIN_TAIL, 1, 0);
end;

-- HOST MEMORY

ruleset t: tag_t do
  rule "memory serves an SQ entry read"
    tag[t].state = T_FETCH
  ==>
  var s: sq_t;
  var i: sq_slot_t;
  begin
    s := tag[t].sq;
    i := tag[t].slot;
    if hsq[s].slot[i].state != HS_SUBMITTED then
      error "SQ slot read that the tail does not cover";
    endif;
    hsq[s].slot[i].state := HS_FETCHED;
    hsq[s].cmd[hsq[s].slot[i].cid] := HC_FETCHED;
    tag[t].cid := hsq[s].slot[i].cid;
    tag[t].state := T_ROB;
  end;

  rule "memory takes a CQ entry write"
    tag[t].state != T_FREE & !isundefined(tag[t].cq_write)
    & tag[t].cq_write = W_ISSUED
  ==>
  var i: cq_slot_t;
  var s: sq_t;
  begin
    i := tag[t].cq_slot;
    s := tag[t].sq;
    if cq_mem[i].owned then
      error "CQ slot written while the host owns it";
    endif;
    if cq_mem[i].phase = tag[t].phase then
      error "phase tag did not invert";
    endif;
    if !isundefined(tag[t].data_write) & tag[t].data_write = W_ISSUED then
      error "CQ entry landed before its data";
    endif;
    if s = DELETE_SQ & host_delete = HD_DONE then
      error "completion for a deleted SQ";
    endif;
    if hsq[s].cmd[tag[t].cid] != HC_FETCHED then
      error "completion for a command not fetched or already completed";
    endif;
    hsq[s].cmd[tag[t].cid] := HC_POSTED;
    cq_mem[i].phase := tag[t].phase;
    cq_mem[i].owned := true;
    cq_mem[i].sqid := s;
    cq_mem[i].cid := tag[t].cid;
    cq_mem[i].sq_head := tag[t].sq_head;
    irq_early[t] := false;
    tag[t].cq_write := W_RESPONSE;
  end;
endruleset;

ruleset p: page_t do
  rule "CQ page pointer arrives"
    page_read[p] & event_count < EVENT_DEPTH
  ==>
  begin
    page_read[p] := false;
    cqc.page_ok[p] := true;
    push_event(EV_PAGE_ARRIVED);
  end;
endruleset;

-- ARBITER, FETCH AND CLAIM

-- The pick holds a tag credit and reserves one CQ slot before the claim
ruleset s: sq_t do
  rule "pick an SQ and reserve a CQ slot"
    sqc[s].valid & sqc[s].pending & !sqc[s].deleting & !sqc[s].blocked
    & sqc[s].pick = PICK_IDLE & free_tags() > promised
    & event_count < EVENT_DEPTH
  ==>
  begin
    promised := promised + 1;
    sqc[s].outstanding := sqc[s].outstanding + 1;
    if cq_room() > 0 then
      cqc.reserved := cqc.reserved + 1;
      sqc[s].pick := PICK_RESERVED;
    else
      push_sq_event(EV_RESERVE_REFUSED, s);
      sqc[s].pick := PICK_REFUSED;
    endif;
  end;

  ruleset t: tag_t do
    rule "claim an SQ entry"
      sqc[s].valid & sqc[s].pick = PICK_RESERVED & tag[t].state = T_FREE
      & !sqc[s].deleting & sqc[s].fetch != sqc[s].tail
    ==>
    begin
      sqc[s].pick := PICK_IDLE;
      promised := promised - 1;
      tag[t].state := T_FETCH;
      tag[t].sq := s;
      tag[t].slot := sqc[s].fetch;
      tag[t].data_count := 0;
      tag[t].complete := false;
      sqc[s].fetch := sq_next(sqc[s].fetch);
      rob[rob_count] := t;
      rob_count := rob_count + 1;
    end;
  endruleset;

  -- The claim found nothing: clear pending and return the reservation
  rule "claim finds the SQ empty"
    sqc[s].valid & sqc[s].pick = PICK_RESERVED
    & (sqc[s].deleting | sqc[s].fetch = sqc[s].tail)
    & event_count < EVENT_DEPTH
  ==>
  begin
    sqc[s].pick := PICK_IDLE;
    promised := promised - 1;
    sqc[s].outstanding := sqc[s].outstanding - 1;
    sqc[s].pending := false;
    cqc.reserved := cqc.reserved - 1;
    push_event(EV_ROOM_RETURNED);
  end;
endruleset;

rule "CQ pipe result: reservation refused"
  event_count > 0 & event[0].kind = EV_RESERVE_REFUSED
==>
var s: sq_t;
begin
  s := event[0].sq;
  pop_event();
  if !sqc[s].valid then error "reservation result for a deleted SQ"; endif;
  if sqc[s].pick != PICK_REFUSED then error "refusal nobody asked for"; endif;
  sqc[s].pick := PICK_IDLE;
  promised := promised - 1;
  sqc[s].outstanding := sqc[s].outstanding - 1;
  sqc[s].blocked := true;
end;

-- RELEASE AND DISPATCH

rule "release the ROB head"
  rob_count > 0 & tag[rob[0]].state = T_ROB
==>
var t: tag_t;
var s: sq_t;
begin
  t := rob[0];
  for i: 0 .. TAG_COUNT - 2 do
    if i + 1 < rob_count then rob[i] := rob[i + 1]; endif;
  endfor;
  rob_count := rob_count - 1;
  undefine rob[rob_count];

  s := tag[t].sq;
  if tag[t].slot != sqc[s].head then error "release out of SQ order"; endif;
  sqc[s].head := sq_next(sqc[s].head);

  -- pre-dispatch check
  if sqc[s].deleting then
    tag[t].state := T_READY;
  else
    tag[t].state := T_FTL;
    if ftl[t].state != FTL_NONE then error "command for a busy FTL tag"; endif;
    ftl[t].state := FTL_HELD;
    ftl[t].sq := s;
  endif;
end;

-- FTL

ruleset t: tag_t do
  rule "FTL asks for a data write"
    ftl[t].state = FTL_HELD
    & !(flushing & ftl[t].sq = DELETE_SQ)
  ==>
  begin
    take_data(t);
    ftl[t].state := FTL_DATA;
  end;

  rule "FTL completes a command"
    (ftl[t].state = FTL_HELD | ftl[t].state = FTL_DATA_DONE
     | ftl[t].state = FTL_DATA)
  ==>
  begin
    take_complete(t);
    if ftl[t].state = FTL_DATA then
      ftl[t].state := FTL_DATA_COMPLETE;
    else
      undefine ftl[t];
      ftl[t].state := FTL_NONE;
    endif;
  end;

  -- The data count drops only when be_done is accepted, so the tag cannot be
  -- reissued to the FTL ahead of its last be_done.
  rule "FTL takes be_done"
    done_msg[t]
  ==>
  begin
    done_msg[t] := false;
    tag[t].data_count := 0;
    if tag[t].complete then tag[t].state := T_READY; endif;
    if ftl[t].state = FTL_DATA then
      ftl[t].state := FTL_DATA_DONE;
    elsif ftl[t].state = FTL_DATA_COMPLETE then
      undefine ftl[t];
      ftl[t].state := FTL_NONE;
    else
      error "be_done for no open data request";
    endif;
  end;
endruleset;

rule "FTL takes flush SQ"
  flush_msg
==>
begin
  flush_msg := false;
  if flushing then error "second flush SQ"; endif;
  flushing := true;
end;

-- Every held command of the SQ is completed before the ACK
rule "FTL acknowledges flush SQ"
  flushing
  & forall t: tag_t do
      ftl[t].state = FTL_NONE | ftl[t].state = FTL_DATA_COMPLETE
      | ftl[t].sq != DELETE_SQ
    endforall
==>
begin
  flushing := false;
  take_ack();
end;

-- BACKEND RESPONSES AND DATA

ruleset t: tag_t do
  -- Memory takes the write and its response returns at once
  rule "data write and its response"
    tag[t].state != T_FREE & !isundefined(tag[t].data_write)
    & tag[t].data_write = W_ISSUED
  ==>
  begin
    if tag[t].state != T_FTL then error "data response for an idle tag"; endif;
    undefine tag[t].data_write;
    done_msg[t] := true;
  end;

-- COMPLETION ENGINE

  rule "post a completion"
    tag[t].state = T_READY & event_count < EVENT_DEPTH
  ==>
  begin
    if cqc.parked > 0 | post_blocked() then
      cqc.parked := cqc.parked + 1;
      push_tag_event(EV_POST_REFUSED, t);
      tag[t].state := T_POSTING;
    else
      take_tail(t);
      build_entry(t);
    endif;
  end;

  rule "CQ entry write response"
    tag[t].state = T_CQ_WRITE & tag[t].cq_write = W_RESPONSE
  ==>
  var s: sq_t;
  begin
    s := tag[t].sq;
    sqc[s].outstanding := sqc[s].outstanding - 1;
    free_tag(t);
    send_msix();
  end;
endruleset;

rule "re-post the wait-list head"
  wake & wait_count > 0 & !repost & event_count < EVENT_DEPTH
==>
var t: tag_t;
begin
  t := wait_list[0];
  wake := false;
  if post_blocked() then
    repost := true;
    push_tag_event(EV_POST_REFUSED, t);
  else
    cqc.parked := cqc.parked - 1;
    for i: 0 .. TAG_COUNT - 2 do
      if i + 1 < wait_count then wait_list[i] := wait_list[i + 1]; endif;
    endfor;
    wait_count := wait_count - 1;
    undefine wait_list[wait_count];
    take_tail(t);

    -- Drain on while the pipe counts parked entries. A refusal for order
    -- alone can still be on its way to the list and no other wake follows.
    wake := cqc.parked > 0;
    build_entry(t);
  endif;
end;

rule "CQ pipe result: post refused"
  event_count > 0 & event[0].kind = EV_POST_REFUSED
==>
var t: tag_t;
begin
  t := event[0].tag;
  pop_event();
  if tag[t].state = T_POSTING then
    wait_list[wait_count] := t;
    wait_count := wait_count + 1;
    tag[t].state := T_WAIT;
  elsif tag[t].state = T_WAIT & repost & wait_list[0] = t then
    repost := false;
  else
    error "refusal for a tag not posting";
  endif;
end;

rule "CQ pipe result: wake"
  event_count > 0
  & (event[0].kind = EV_HEAD_MOVED | event[0].kind = EV_ROOM_RETURNED)
==>
begin
  pop_event();
  wake_cq();
end;

-- A page pointer gives no room, so only the wait list is woken
rule "CQ pipe result: page arrived"
  event_count > 0 & event[0].kind = EV_PAGE_ARRIVED
==>
begin
  pop_event();
  if wait_count > 0 then wake := true; endif;
end;

-- DELETE SQ

rule "mark the SQ deleting and flush it"
  qm = QM_FETCHED
==>
begin
  sqc[DELETE_SQ].deleting := true;
  flush_msg := true;
  qm := QM_WAIT;
end;

rule "complete Delete SQ"
  qm = QM_WAIT & ack_seen & sqc[DELETE_SQ].outstanding = 0
==>
begin
  for t: tag_t do
    if tag[t].state != T_FREE & tag[t].sq = DELETE_SQ then
      error "Delete SQ completed with a command in flight";
    endif;
  endfor;
  undefine sqc[DELETE_SQ];
  sqc[DELETE_SQ].valid := false;
  qm := QM_DONE;
  ack_seen := false;

  -- admin completion reaches the host
  for c: cid_t do
    if hsq[DELETE_SQ].cmd[c] = HC_FETCHED then
      error "Delete SQ completed before a fetched command";
    endif;
    if hsq[DELETE_SQ].cmd[c] = HC_SUBMITTED then
      hsq[DELETE_SQ].cmd[c] := HC_FREE;
    endif;
  endfor;
  host_delete := HD_DONE;
end;

-- INVARIANTS

invariant "CQ never overcommitted"
  cq_used() + cqc.reserved <= CQ_SIZE - 1;

invariant "wait list matches the parked count"
  cqc.parked = wait_count + results_in_flight(EV_POST_REFUSED, T_POSTING);

invariant "quiescent CQ has no parked entry it could post"
  (event_count = 0 & !repost & !wake
   & forall p: page_t do !page_read[p] endforall)
  -> (wait_count = 0 | post_blocked());

invariant "quiescent SQ is not blocked while the CQ has room"
  event_count = 0
  -> forall s: sq_t do !(sqc[s].valid & sqc[s].blocked & cq_room() > 0) endforall;
