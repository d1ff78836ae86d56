-- SIZES

const
  CQ_SIZE   : 3;
  PAGE_SLOTS: 2;
  PAGE_COUNT: 2;
  TAG_COUNT : 3;
  STAGES    : 4;
  READ_DATA : 1;                          -- stage that holds the RAM data
  MODIFY    : 2;
  WRITE     : 3;

type
  cq_slot_t: 0 .. CQ_SIZE - 1;
  page_t   : 0 .. PAGE_COUNT - 1;
  tag_t    : scalarset(TAG_COUNT);
  stage_t  : 0 .. STAGES - 1;

  context_t: record
    head    : cq_slot_t;
    tail    : cq_slot_t;
    phase   : boolean;
    reserved: 0 .. CQ_SIZE - 1;
    parked  : 0 .. TAG_COUNT;
    page_ok : array [page_t] of boolean;
  end;

  op_kind_t: enum { OP_RESERVE, OP_UNRESERVE, OP_POST, OP_REPOST, OP_HEAD,
                    OP_PAGE };
  result_kind_t: enum { RS_RESERVED, RS_REFUSED, RS_ROOM, RS_POSTED,
                        RS_POST_REFUSED, RS_HEAD_MOVED, RS_PAGE_ARRIVED };

  stage_record_t: record
    valid  : boolean;
    kind   : op_kind_t;
    tag    : tag_t;
    value  : cq_slot_t;                   -- head for OP_HEAD, page for OP_PAGE
    context: context_t;                   -- read data, then the new context
    result : result_kind_t;
    slot   : cq_slot_t;
    phase  : boolean;
    fetch  : boolean;                     -- entering a page, fetch the next pointer
  end;

  result_t: record
    valid : boolean;
    kind  : result_kind_t;
    tag   : tag_t;
    slot  : cq_slot_t;
    phase : boolean;
    parked: 0 .. TAG_COUNT;
  end;

  tag_state_t: enum { T_IDLE, T_RESERVING, T_HOLDING, T_UNRESERVING,
                      T_POSTING, T_WAIT, T_POSTED };

  -- Refusals and room events on their way from the result register to the
  -- sleep bits of the arbiter, one register stage, in pipe order
  sleep_kind_t: enum { SL_SLEEP, SL_WAKE };
  sleep_event_t: record
    valid: boolean;
    kind : sleep_kind_t;
    tag  : tag_t;
  end;

  cq_entry_t: record
    phase: boolean;
    owned: boolean;                       -- host owns it until its head doorbell
    tag  : tag_t;
  end;

var
  ram        : context_t;
  stage      : array [stage_t] of stage_record_t;
  result     : result_t;                  -- registered pipe output
  tag        : array [tag_t] of tag_state_t;
  asleep     : array [tag_t] of boolean;  -- claim held back by a refusal
  sleep_event: sleep_event_t;
  wait_list  : array [0 .. TAG_COUNT - 1] of tag_t;
  wait_count : 0 .. TAG_COUNT;
  wake       : boolean;
  repost     : boolean;
  page_read  : array [page_t] of boolean;
  head_write : boolean;                   -- head doorbell not yet in the pipe
  cq_mem     : array [cq_slot_t] of cq_entry_t;
  host_head  : cq_slot_t;
  host_phase : boolean;

-- HELPERS

function cq_next(s: cq_slot_t): cq_slot_t;
begin
  if s = CQ_SIZE - 1 then return 0; else return s + 1; endif;
end;

function used(c: context_t): 0 .. CQ_SIZE - 1;
begin
  if c.tail >= c.head then return c.tail - c.head; endif;
  return c.tail + CQ_SIZE - c.head;
end;

function page_of(s: cq_slot_t): page_t;
begin
  return s / PAGE_SLOTS;
end;

function post_blocked(c: context_t): boolean;
begin
  return !c.page_ok[page_of(c.tail)] | used(c) = CQ_SIZE - 1;
end;

procedure clear_stage(i: stage_t);
begin
  undefine stage[i];
  stage[i].valid := false;
end;

-- MODIFY STAGE

procedure take_tail(var r: stage_record_t);
var old_page: page_t;
begin
  assert r.context.reserved > 0 "post without a reservation";
  r.slot := r.context.tail;
  r.phase := r.context.phase;
  old_page := page_of(r.context.tail);
  if r.context.tail = CQ_SIZE - 1 then r.context.phase := !r.context.phase; endif;
  r.context.tail := cq_next(r.context.tail);
  r.context.reserved := r.context.reserved - 1;
  r.fetch := page_of(r.context.tail) != old_page;
  if r.fetch then r.context.page_ok[old_page] := false; endif;
  r.result := RS_POSTED;
end;

procedure modify(var r: stage_record_t);
begin
  r.fetch := false;
  switch r.kind
  case OP_RESERVE:
    if used(r.context) + r.context.reserved < CQ_SIZE - 1 then
      r.context.reserved := r.context.reserved + 1;
      r.result := RS_RESERVED;
    else
      r.result := RS_REFUSED;
    endif;
  case OP_UNRESERVE:
    r.context.reserved := r.context.reserved - 1;
    r.result := RS_ROOM;
  case OP_POST:
    if r.context.parked > 0 | post_blocked(r.context) then
      r.context.parked := r.context.parked + 1;
      r.result := RS_POST_REFUSED;
    else
      take_tail(r);
    endif;
  case OP_REPOST:
    if post_blocked(r.context) then
      r.result := RS_POST_REFUSED;
    else
      r.context.parked := r.context.parked - 1;
      take_tail(r);
    endif;
  case OP_HEAD:
    r.context.head := r.value;
    r.result := RS_HEAD_MOVED;
  case OP_PAGE:
    r.context.page_ok[r.value] := true;
    r.result := RS_PAGE_ARRIVED;
  endswitch;
end;

-- COMPLETION ENGINE SIDE

procedure wake_list();
begin
  if wait_count > 0 then wake := true; endif;
end;

procedure send_sleep(k: sleep_kind_t; t: tag_t);
begin
  sleep_event.valid := true;
  sleep_event.kind := k;
  if k = SL_SLEEP then sleep_event.tag := t; endif;
end;

procedure send_wake();
begin
  sleep_event.valid := true;
  sleep_event.kind := SL_WAKE;
end;

-- The arbiter's sleep bits take last cycle's event
procedure apply_sleep();
begin
  if sleep_event.valid then
    if sleep_event.kind = SL_SLEEP then
      asleep[sleep_event.tag] := true;
    else
      for t: tag_t do asleep[t] := false; endfor;
    endif;
  endif;
  undefine sleep_event;
  sleep_event.valid := false;
end;

procedure write_entry(t: tag_t; s: cq_slot_t; p: boolean);
begin
  if cq_mem[s].owned then error "CQ slot posted while the host owns it"; endif;
  if cq_mem[s].phase = p then error "phase tag did not invert"; endif;
  cq_mem[s].phase := p;
  cq_mem[s].owned := true;
  cq_mem[s].tag := t;
  tag[t] := T_POSTED;
end;

procedure handle_result();
var t: tag_t;
begin
  if result.kind != RS_HEAD_MOVED & result.kind != RS_PAGE_ARRIVED then
    t := result.tag;
  endif;
  switch result.kind
  case RS_RESERVED:
    if tag[t] != T_RESERVING then error "reservation nobody asked for"; endif;
    tag[t] := T_HOLDING;
  case RS_REFUSED:
    if tag[t] != T_RESERVING then error "refusal nobody asked for"; endif;
    tag[t] := T_IDLE;
    send_sleep(SL_SLEEP, t);
  case RS_POSTED:
    if tag[t] = T_POSTING then
      write_entry(t, result.slot, result.phase);
    elsif tag[t] = T_WAIT & repost & wait_list[0] = t then
      for i: 0 .. TAG_COUNT - 2 do
        if i + 1 < wait_count then wait_list[i] := wait_list[i + 1]; endif;
      endfor;
      wait_count := wait_count - 1;
      undefine wait_list[wait_count];
      repost := false;
      wake := result.parked > 0;
      write_entry(t, result.slot, result.phase);
    else
      error "post result for a tag not posting";
    endif;
  case RS_POST_REFUSED:
    if tag[t] = T_POSTING then
      wait_list[wait_count] := t;
      wait_count := wait_count + 1;
      tag[t] := T_WAIT;
    elsif tag[t] = T_WAIT & repost & wait_list[0] = t then
      repost := false;
    else
      error "refusal for a tag not posting";
    endif;
  case RS_ROOM:
    if tag[t] != T_UNRESERVING then error "room nobody returned"; endif;
    tag[t] := T_IDLE;
    wake_list();
    send_wake();
  case RS_HEAD_MOVED:
    wake_list();
    send_wake();
  case RS_PAGE_ARRIVED:
    -- a page pointer gives no room, so it wakes the wait list only
    wake_list();
  endswitch;
end;

-- CLOCK

-- The modify stage takes the context of the op directly ahead, else the one
-- written back in this cycle, else its read data. Read data already holds a
-- write back of the same cycle.
procedure clock();
var ahead: context_t;
var written: boolean;
begin
  -- sleep bits take last cycle's event, the engines last cycle's result
  apply_sleep();
  if result.valid then handle_result(); endif;
  undefine result;
  result.valid := false;

  -- write back
  written := stage[WRITE].valid;
  if written then
    ram := stage[WRITE].context;
    result.valid := true;
    result.kind := stage[WRITE].result;
    if stage[WRITE].kind != OP_HEAD & stage[WRITE].kind != OP_PAGE then
      result.tag := stage[WRITE].tag;
    endif;
    if stage[WRITE].result = RS_POSTED then
      result.slot := stage[WRITE].slot;
      result.phase := stage[WRITE].phase;
      result.parked := stage[WRITE].context.parked;
      if stage[WRITE].fetch then
        if page_of(stage[WRITE].context.tail) = PAGE_COUNT - 1 then
          page_read[0] := true;
        else
          page_read[page_of(stage[WRITE].context.tail) + 1] := true;
        endif;
      endif;
    endif;
  endif;

  -- modify
  stage[WRITE] := stage[MODIFY];
  stage[MODIFY] := stage[READ_DATA];
  if stage[MODIFY].valid then
    if stage[WRITE].valid then
      ahead := stage[WRITE].context;
    elsif written then
      ahead := ram;
    else
      ahead := stage[MODIFY].context;
    endif;
    stage[MODIFY].context := ahead;
    modify(stage[MODIFY]);
  endif;

  -- read data
  stage[READ_DATA] := stage[0];
  if stage[READ_DATA].valid then
    stage[READ_DATA].context := ram;
  endif;

  clear_stage(0);
end;

-- op enters the read stage
procedure clock_tag(k: op_kind_t; t: tag_t);
begin
  clock();
  stage[0].valid := true;
  stage[0].kind := k;
  stage[0].tag := t;
end;

procedure clock_value(k: op_kind_t; v: cq_slot_t);
begin
  clock();
  stage[0].valid := true;
  stage[0].kind := k;
  stage[0].value := v;
end;

-- INITIAL STATE

startstate "created"
begin
  ram.head := 0;
  ram.tail := 0;
  ram.phase := true;
  ram.reserved := 0;
  ram.parked := 0;
  ram.page_ok[0] := true;
  ram.page_ok[1] := false;
  for i: stage_t do clear_stage(i); endfor;
  undefine result;
  result.valid := false;
  for t: tag_t do
    tag[t] := T_IDLE;
    asleep[t] := false;
  endfor;
  undefine sleep_event;
  sleep_event.valid := false;
  undefine wait_list;
  wait_count := 0;
  wake := false;
  repost := false;
  page_read[0] := false;
  page_read[1] := true;
  head_write := false;
  for i: cq_slot_t do
    undefine cq_mem[i];
    cq_mem[i].phase := false;
    cq_mem[i].owned := false;
  endfor;
  host_head := 0;
  host_phase := true;
end;

-- CYCLES

ruleset t: tag_t do
  rule "cycle: reserve op"
    tag[t] = T_IDLE & !asleep[t]
  ==>
  begin
    tag[t] := T_RESERVING;
    clock_tag(OP_RESERVE, t);
  end;

  rule "cycle: unreserve op"
    tag[t] = T_HOLDING
  ==>
  begin
    tag[t] := T_UNRESERVING;
    clock_tag(OP_UNRESERVE, t);
  end;

  rule "cycle: post op"
    tag[t] = T_HOLDING
  ==>
  begin
    tag[t] := T_POSTING;
    clock_tag(OP_POST, t);
  end;
endruleset;

rule "cycle: re-post op"
  wake & wait_count > 0 & !repost
==>
begin
  wake := false;
  repost := true;
  clock_tag(OP_REPOST, wait_list[0]);
end;

rule "cycle: head doorbell op"
  head_write
==>
begin
  head_write := false;
  clock_value(OP_HEAD, host_head);
end;

ruleset p: page_t do
  rule "cycle: page pointer op"
    page_read[p]
  ==>
  begin
    page_read[p] := false;
    clock_value(OP_PAGE, p);
  end;
endruleset;

rule "cycle: no op"
  true
==>
begin
  clock();
end;

-- HOST

rule "host consumes an entry and rings the head doorbell"
  cq_mem[host_head].owned & cq_mem[host_head].phase = host_phase
==>
var t: tag_t;
begin
  t := cq_mem[host_head].tag;
  if tag[t] != T_POSTED then error "entry for a tag that did not post"; endif;
  tag[t] := T_IDLE;
  cq_mem[host_head].owned := false;
  undefine cq_mem[host_head].tag;
  if host_head = CQ_SIZE - 1 then host_phase := !host_phase; endif;
  host_head := cq_next(host_head);
  head_write := true;
end;

-- INVARIANTS

function pipe_empty(): boolean;
begin
  return !result.valid & forall i: stage_t do !stage[i].valid endforall;
end;

invariant "CQ never overcommitted"
  used(ram) + ram.reserved <= CQ_SIZE - 1;

invariant "quiescent CQ has no parked entry it could post"
  (pipe_empty() & !wake & !repost & !head_write
   & forall p: page_t do !page_read[p] endforall)
  -> (wait_count = 0 | post_blocked(ram));

invariant "quiescent CQ has no sleeping claim while it has room"
  (pipe_empty() & !sleep_event.valid & !head_write)
  -> (used(ram) + ram.reserved = CQ_SIZE - 1
      | forall t: tag_t do !asleep[t] endforall);
