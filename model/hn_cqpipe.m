-- SIZES

const
  CQ_SIZE   : 3;
  PAGE_SLOTS: 2;
  PAGE_COUNT: 2;
  TAG_COUNT : 3;
  STAGES    : 4;
  READ      : 0;                          -- stage B, context RAM data
  SUMS      : 1;                          -- stage S
  MODIFY    : 2;                          -- stage C, RAM writes
  RESPONSE  : 3;                          -- stage D, forwarding copy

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
  end;

  -- walk word, in a RAM of its own
  walk_t: array [page_t] of boolean;      -- page pointer held

  op_kind_t: enum { OP_RESERVE, OP_UNRESERVE, OP_POST, OP_REPOST, OP_HEAD,
                    OP_PAGE };
  result_kind_t: enum { RS_RESERVED, RS_REFUSED, RS_ROOM, RS_POSTED,
                        RS_POST_REFUSED, RS_HEAD_MOVED, RS_PAGE_ARRIVED };

  stage_record_t: record
    valid  : boolean;
    kind   : op_kind_t;
    tag    : tag_t;
    value  : cq_slot_t;                   -- head for OP_HEAD, page for OP_PAGE
    context: context_t;                   -- B read data, S and C context, D new
    fwd    : boolean;                     -- B and S: stage D holds the CQ
    walk   : walk_t;                      -- S read data, C walk word, D new
    walk_we: boolean;                     -- D: walk word written
    result : result_kind_t;
    slot   : cq_slot_t;
    phase  : boolean;
    parked : 0 .. TAG_COUNT;              -- parked count after a post
    fetch  : boolean;                     -- entering a page, fetch the next pointer
  end;

  tag_state_t: enum { T_IDLE, T_RESERVING, T_HOLDING, T_UNRESERVING,
                      T_POSTING, T_WAIT, T_POSTED };

  -- Refusals and room events on their way from stage D to the sleep bits of
  -- the arbiter, one register stage, in pipe order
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
  walk_ram   : walk_t;
  stage      : array [stage_t] of stage_record_t;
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

function post_blocked(c: context_t; w: walk_t): boolean;
begin
  return !w[page_of(c.tail)] | used(c) = CQ_SIZE - 1;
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
  if r.fetch then
    r.walk[old_page] := false;
    r.walk_we := true;
  endif;
  r.result := RS_POSTED;
  r.parked := r.context.parked;
end;

procedure modify(var r: stage_record_t);
begin
  r.fetch := false;
  r.walk_we := false;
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
    if r.context.parked > 0 | post_blocked(r.context, r.walk) then
      r.context.parked := r.context.parked + 1;
      r.result := RS_POST_REFUSED;
    else
      take_tail(r);
    endif;
  case OP_REPOST:
    if post_blocked(r.context, r.walk) then
      r.result := RS_POST_REFUSED;
    else
      r.context.parked := r.context.parked - 1;
      take_tail(r);
    endif;
  case OP_HEAD:
    r.context.head := r.value;
    r.result := RS_HEAD_MOVED;
  case OP_PAGE:
    r.walk[r.value] := true;
    r.walk_we := true;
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
  alias rsp: stage[RESPONSE] do
  if rsp.result != RS_HEAD_MOVED & rsp.result != RS_PAGE_ARRIVED then
    t := rsp.tag;
  endif;
  switch rsp.result
  case RS_RESERVED:
    if tag[t] != T_RESERVING then error "reservation nobody asked for"; endif;
    tag[t] := T_HOLDING;
  case RS_REFUSED:
    if tag[t] != T_RESERVING then error "refusal nobody asked for"; endif;
    tag[t] := T_IDLE;
    send_sleep(SL_SLEEP, t);
  case RS_POSTED:
    if tag[t] = T_POSTING then
      write_entry(t, rsp.slot, rsp.phase);
    elsif tag[t] = T_WAIT & repost & wait_list[0] = t then
      for i: 0 .. TAG_COUNT - 2 do
        if i + 1 < wait_count then wait_list[i] := wait_list[i + 1]; endif;
      endfor;
      wait_count := wait_count - 1;
      undefine wait_list[wait_count];
      repost := false;
      wake := rsp.parked > 0;
      write_entry(t, rsp.slot, rsp.phase);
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
  endalias;
end;

-- CLOCK

-- One clock edge. The context RAM is read for the op that enters stage B and
-- the walk RAM for the op that leaves it, both before stage C writes them.
procedure clock(var enter: stage_record_t);
var read_data: context_t;
var walk_data: walk_t;
var c_valid: boolean;
var c_walk_we: boolean;
begin
  -- sleep bits take last cycle's event, the engines stage D's response
  apply_sleep();
  if stage[RESPONSE].valid then handle_result(); endif;

  -- stage C
  c_valid := stage[MODIFY].valid;
  c_walk_we := false;
  if c_valid then
    modify(stage[MODIFY]);
    c_walk_we := stage[MODIFY].walk_we;
    if stage[MODIFY].result = RS_POSTED & stage[MODIFY].fetch then
      if page_of(stage[MODIFY].context.tail) = PAGE_COUNT - 1 then
        page_read[0] := true;
      else
        page_read[page_of(stage[MODIFY].context.tail) + 1] := true;
      endif;
    endif;
  endif;

  -- RAM reads
  read_data := ram;
  walk_data := walk_ram;

  -- stage S, walk word takes the copy of stage D
  if stage[SUMS].valid then
    if stage[SUMS].fwd then
      if stage[RESPONSE].walk_we then
        stage[SUMS].walk := stage[RESPONSE].walk;
      endif;
    endif;
  endif;

  -- stage B, context takes the new context of stage C, else the copy of
  -- stage D, else the read data
  if stage[READ].valid then
    if c_valid then
      stage[READ].context := stage[MODIFY].context;
    elsif stage[READ].fwd then
      stage[READ].context := stage[RESPONSE].context;
    endif;
    stage[READ].fwd := c_valid;
    if c_valid & c_walk_we then
      undefine stage[READ].walk;
    else
      stage[READ].walk := walk_data;
    endif;
  endif;

  -- RAM writes
  if c_valid then
    ram := stage[MODIFY].context;
    if c_walk_we then walk_ram := stage[MODIFY].walk; endif;
  endif;

  -- advance
  stage[RESPONSE] := stage[MODIFY];
  stage[MODIFY] := stage[SUMS];
  undefine stage[MODIFY].fwd;
  stage[SUMS] := stage[READ];
  stage[READ] := enter;
  if enter.valid then
    stage[READ].fwd := c_valid;
    if !c_valid then stage[READ].context := read_data; endif;
  endif;

  -- idle fields of the forwarding copy
  if !stage[READ].valid then
    undefine stage[RESPONSE].context;
  endif;
  if !stage[SUMS].valid | !c_walk_we then
    undefine stage[RESPONSE].walk;
  endif;
  if !stage[SUMS].valid then
    undefine stage[RESPONSE].walk_we;
  endif;
end;

procedure clock_idle();
var none: stage_record_t;
begin
  undefine none;
  none.valid := false;
  clock(none);
end;

-- op enters stage B
procedure clock_tag(k: op_kind_t; t: tag_t);
var op: stage_record_t;
begin
  undefine op;
  op.valid := true;
  op.kind := k;
  op.tag := t;
  clock(op);
end;

procedure clock_value(k: op_kind_t; v: cq_slot_t);
var op: stage_record_t;
begin
  undefine op;
  op.valid := true;
  op.kind := k;
  op.value := v;
  clock(op);
end;

-- INITIAL STATE

startstate "created"
begin
  ram.head := 0;
  ram.tail := 0;
  ram.phase := true;
  ram.reserved := 0;
  ram.parked := 0;
  walk_ram[0] := true;
  walk_ram[1] := false;
  for i: stage_t do clear_stage(i); endfor;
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

-- The pick holds back an op of the CQ in stage B, and with one CQ that is any op
function pick_open(): boolean;
begin
  return !stage[READ].valid;
end;

ruleset t: tag_t do
  rule "cycle: reserve op"
    tag[t] = T_IDLE & !asleep[t] & pick_open()
  ==>
  begin
    tag[t] := T_RESERVING;
    clock_tag(OP_RESERVE, t);
  end;

  rule "cycle: unreserve op"
    tag[t] = T_HOLDING & pick_open()
  ==>
  begin
    tag[t] := T_UNRESERVING;
    clock_tag(OP_UNRESERVE, t);
  end;

  rule "cycle: post op"
    tag[t] = T_HOLDING & pick_open()
  ==>
  begin
    tag[t] := T_POSTING;
    clock_tag(OP_POST, t);
  end;
endruleset;

rule "cycle: re-post op"
  wake & wait_count > 0 & !repost & pick_open()
==>
begin
  wake := false;
  repost := true;
  clock_tag(OP_REPOST, wait_list[0]);
end;

rule "cycle: head doorbell op"
  head_write & pick_open()
==>
begin
  head_write := false;
  clock_value(OP_HEAD, host_head);
end;

ruleset p: page_t do
  rule "cycle: page pointer op"
    page_read[p] & pick_open()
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
  clock_idle();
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
  return forall i: stage_t do !stage[i].valid endforall;
end;

invariant "no two ops of the CQ in stages B and S"
  !(stage[READ].valid & stage[SUMS].valid);

invariant "no two ops of the CQ in stages S and C"
  !(stage[SUMS].valid & stage[MODIFY].valid);

invariant "CQ never overcommitted"
  used(ram) + ram.reserved <= CQ_SIZE - 1;

invariant "quiescent CQ has no parked entry it could post"
  (pipe_empty() & !wake & !repost & !head_write
   & forall p: page_t do !page_read[p] endforall)
  -> (wait_count = 0 | post_blocked(ram, walk_ram));

invariant "quiescent CQ has no sleeping claim while it has room"
  (pipe_empty() & !sleep_event.valid & !head_write)
  -> (used(ram) + ram.reserved = CQ_SIZE - 1
      | forall t: tag_t do !asleep[t] endforall);
