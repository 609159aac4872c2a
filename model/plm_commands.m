-- Pollucite-LPM command, fence, hold-back and retirement protocol

const
  BLOCKS: 3;
  HOLDBACK_DEPTH: 2;
  CMD_DEPTH: 1;
  CPL_DEPTH: 1;
  MAX_FLIGHT: 2;
  SEQ_MOD: 6;
  ID_MOD: 2;
  MAX_NEW: 2;
  MAX_OLD: 2;
  MAX_WRITES: 2;

  -- Set to false to evaluate the count waiters without their latch
  LATCH_REACHED: true;

type
  block_t: scalarset(BLOCKS);
  seq_t: 0..SEQ_MOD-1;
  id_t: 0..ID_MOD-1;
  flight_count_t: 0..MAX_FLIGHT;
  flight_index_t: 0..MAX_FLIGHT-1;
  held_count_t: 0..HOLDBACK_DEPTH;
  held_index_t: 0..HOLDBACK_DEPTH-1;
  cmd_count_t: 0..CMD_DEPTH;
  cmd_index_t: 0..CMD_DEPTH-1;
  cpl_count_t: 0..CPL_DEPTH;
  cpl_index_t: 0..CPL_DEPTH-1;
  new_count_t: 0..MAX_NEW;
  new_index_t: 0..MAX_NEW-1;
  old_count_t: 0..MAX_OLD;
  old_index_t: 0..MAX_OLD-1;
  write_count_t: 0..MAX_WRITES;

  block_state_t: enum {
    BLOCK_FREE,
    BLOCK_RESERVE,
    BLOCK_PRIVATE,
    BLOCK_LIVE,
    BLOCK_UNLINKED,
    BLOCK_HELD
  };

  -- Command shapes as seen by the protocol
  --   in place: modify, long insert or delete that keeps its hash bit
  --   grow: new blocks on a missing path, published by one write
  --   copy: copy-on-write of one block, the old one goes to hold-back
  --   unlink: delete that removes one or two blocks with one publish
  --   bank full: allocation succeeds, then the bank refuses the entry
  --   refused: not found, already present or bad command, nothing touched
  kind_t: enum {
    KIND_IN_PLACE,
    KIND_GROW,
    KIND_COPY,
    KIND_UNLINK,
    KIND_BANK_FULL,
    KIND_REFUSED
  };

  status_t: enum { STATUS_OK, STATUS_REFUSED, STATUS_NO_SPACE, STATUS_BANK_FULL };

  engine_state_t: enum {
    ENGINE_IDLE,
    ENGINE_DECODE,
    ENGINE_ALLOC,
    ENGINE_ALLOC_WAIT,
    ENGINE_FENCE,
    ENGINE_WRITE,
    ENGINE_FREE,
    ENGINE_FREE_WAIT,
    ENGINE_UNDO,
    ENGINE_UNDO_WAIT,
    ENGINE_COMPLETE
  };

  request_t: enum { REQUEST_NONE, REQUEST_ALLOC, REQUEST_FREE };
  reply_t: enum { REPLY_NONE, REPLY_ALLOC_DONE, REPLY_FREE_ACK };

  lookup_t: record
    seq: seq_t;
    reach: array [block_t] of boolean;
    seen: boolean;
  end;

  held_t: record
    block: block_t;
    tag: seq_t;
    reached: boolean;
    pending: flight_count_t;
  end;

  cpl_t: record
    id: id_t;
    status: status_t;
  end;

var
  -- Lookup side
  -- Counts are kept relative to the retire count, which stays at zero, so
  -- states that differ only by an offset of every count are merged
  traffic: boolean;
  accept_count: seq_t;
  flight: array [flight_index_t] of lookup_t;
  flight_count: flight_count_t;

  -- Command and completion streams
  cmd_queue: array [cmd_index_t] of id_t;
  cmd_count: cmd_count_t;
  next_cmd_id: id_t;
  cpl_queue: array [cpl_index_t] of cpl_t;
  cpl_count: cpl_count_t;
  next_cpl_id: id_t;

  -- Update engine
  engine_state: engine_state_t;
  cmd_id: id_t;
  kind: kind_t;
  is_delete: boolean;
  status: status_t;
  allocs_left: new_count_t;
  new_blocks: array [new_index_t] of block_t;
  new_count: new_count_t;
  old_blocks: array [old_index_t] of block_t;
  old_count: old_count_t;
  writes_left: write_count_t;
  wrote: boolean;

  -- Command fence
  fence_tag: seq_t;
  fence_reached: boolean;
  fence_pending: flight_count_t;

  -- Engine to allocator requests and replies
  request: request_t;
  request_delete: boolean;
  request_immediate: boolean;
  request_block: block_t;
  reply: reply_t;
  reply_ok: boolean;
  reply_block: block_t;

  -- Allocator
  block_state: array [block_t] of block_state_t;
  held: array [held_index_t] of held_t;
  held_count: held_count_t;

function count_reached(tag: seq_t): boolean;
begin
  return (SEQ_MOD - tag) % SEQ_MOD < SEQ_MOD / 2;
end;

function fence_done(): boolean;
begin
  if LATCH_REACHED then
    return fence_reached;
  else
    return count_reached(fence_tag);
  endif;
end;

function held_done(index: held_index_t): boolean;
begin
  if LATCH_REACHED then
    return held[index].reached;
  else
    return count_reached(held[index].tag);
  endif;
end;

function free_block_exists(): boolean;
begin
  return exists b: block_t do block_state[b] = BLOCK_FREE endexists;
end;

function reserve_exists(): boolean;
begin
  return exists b: block_t do block_state[b] = BLOCK_RESERVE endexists;
end;

-- A lookup that saw a write of an earlier command must not see this one
procedure visible_write();
begin
  for i: flight_index_t do
    if i < flight_count then
      assert wrote | !flight[i].seen "lookup saw writes of two commands";
      flight[i].seen := true;
    endif;
  endfor;
  wrote := true;
end;

procedure make_live(b: block_t);
begin
  block_state[b] := BLOCK_LIVE;
  for i: flight_index_t do
    if i < flight_count then
      flight[i].reach[b] := true;
    endif;
  endfor;
end;

procedure check_unreachable(b: block_t);
begin
  for i: flight_index_t do
    if i < flight_count then
      assert !flight[i].reach[b] "block handed out while a lookup can reach it";
    endif;
  endfor;
end;

procedure give_back(b: block_t);
begin
  if reserve_exists() then
    block_state[b] := BLOCK_FREE;
  else
    block_state[b] := BLOCK_RESERVE;
  endif;
end;

procedure clear_command();
begin
  undefine cmd_id;
  undefine kind;
  undefine is_delete;
  undefine status;
  undefine allocs_left;
  undefine new_blocks;
  undefine new_count;
  undefine old_blocks;
  undefine old_count;
  undefine writes_left;
  undefine wrote;
end;

procedure start_command(k: kind_t; allocs: new_count_t; writes: write_count_t; delete: boolean);
begin
  kind := k;
  is_delete := delete;
  status := STATUS_OK;
  allocs_left := allocs;
  new_count := 0;
  old_count := 0;
  writes_left := writes;
  wrote := false;
  if allocs > 0 then
    engine_state := ENGINE_ALLOC;
  else
    engine_state := ENGINE_FENCE;
  endif;
end;

procedure send(r: request_t; b: block_t; immediate: boolean);
begin
  assert request = REQUEST_NONE "engine request port busy";
  request := r;
  request_delete := is_delete;
  request_immediate := immediate;
  if r = REQUEST_FREE then
    request_block := b;
  else
    undefine request_block;
  endif;
end;

procedure clear_request();
begin
  request := REQUEST_NONE;
  undefine request_delete;
  undefine request_immediate;
  undefine request_block;
end;

procedure answer(r: reply_t; ok: boolean; b: block_t);
begin
  assert reply = REPLY_NONE "allocator reply port busy";
  reply := r;
  reply_ok := ok;
  if r = REPLY_ALLOC_DONE & ok then
    reply_block := b;
  else
    undefine reply_block;
  endif;
end;

-- Environment

rule "lookup accepted"
  traffic & flight_count < MAX_FLIGHT
==>
begin
  flight[flight_count].seq := accept_count;
  for b: block_t do
    flight[flight_count].reach[b] := block_state[b] = BLOCK_LIVE;
  endfor;
  flight[flight_count].seen := false;
  flight_count := flight_count + 1;
  accept_count := (accept_count + 1) % SEQ_MOD;
end;

rule "lookup retired"
  flight_count > 0
==>
begin
  assert flight[0].seq = 0 "response out of request order";
  for i: flight_index_t do
    if i + 1 < flight_count then
      flight[i] := flight[i + 1];
    endif;
  endfor;
  flight_count := flight_count - 1;
  undefine flight[flight_count];
  accept_count := (accept_count + SEQ_MOD - 1) % SEQ_MOD;
  for i: flight_index_t do
    if i < flight_count then
      flight[i].seq := (flight[i].seq + SEQ_MOD - 1) % SEQ_MOD;
    endif;
  endfor;
  fence_tag := (fence_tag + SEQ_MOD - 1) % SEQ_MOD;
  for i: held_index_t do
    if i < held_count then
      held[i].tag := (held[i].tag + SEQ_MOD - 1) % SEQ_MOD;
    endif;
  endfor;

  -- Waiters
  if fence_pending > 0 then
    fence_pending := fence_pending - 1;
  endif;
  if count_reached(fence_tag) then
    fence_reached := true;
  endif;
  for i: held_index_t do
    if i < held_count then
      if held[i].pending > 0 then
        held[i].pending := held[i].pending - 1;
      endif;
      if count_reached(held[i].tag) then
        held[i].reached := true;
      endif;
    endif;
  endfor;
end;

rule "lookup traffic stops"
  traffic
==>
begin
  traffic := false;
end;

rule "command pushed"
  cmd_count < CMD_DEPTH
==>
begin
  cmd_queue[cmd_count] := next_cmd_id;
  cmd_count := cmd_count + 1;
  next_cmd_id := (next_cmd_id + 1) % ID_MOD;
end;

rule "completion popped"
  cpl_count > 0
==>
begin
  assert cpl_queue[0].id = next_cpl_id "completion out of command order";
  for i: cpl_index_t do
    if i + 1 < cpl_count then
      cpl_queue[i] := cpl_queue[i + 1];
    endif;
  endfor;
  cpl_count := cpl_count - 1;
  undefine cpl_queue[cpl_count];
  next_cpl_id := (next_cpl_id + 1) % ID_MOD;
end;

-- Update engine

rule "engine takes command"
  engine_state = ENGINE_IDLE & cmd_count > 0
==>
begin
  cmd_id := cmd_queue[0];
  for i: cmd_index_t do
    if i + 1 < cmd_count then
      cmd_queue[i] := cmd_queue[i + 1];
    endif;
  endfor;
  cmd_count := cmd_count - 1;
  undefine cmd_queue[cmd_count];
  engine_state := ENGINE_DECODE;
end;

-- Decode picks the shape from the table contents, so every shape is tried
rule "decode in place"
  engine_state = ENGINE_DECODE
==>
begin
  start_command(KIND_IN_PLACE, 0, 1, false);
end;

ruleset allocs: 1..MAX_NEW do
  rule "decode grow"
    engine_state = ENGINE_DECODE
  ==>
  begin
    start_command(KIND_GROW, allocs, 1, false);
  end;
end;

ruleset b: block_t; delete: boolean do
  rule "decode copy"
    engine_state = ENGINE_DECODE & block_state[b] = BLOCK_LIVE
  ==>
  begin
    start_command(KIND_COPY, 1, 0, delete);
    old_blocks[0] := b;
    old_count := 1;
  end;
end;

ruleset first: block_t; second: block_t do
  rule "decode unlink"
    engine_state = ENGINE_DECODE & block_state[first] = BLOCK_LIVE
    & block_state[second] = BLOCK_LIVE
  ==>
  begin
    start_command(KIND_UNLINK, 0, 1, true);
    old_blocks[0] := first;
    old_count := 1;
    if second != first then
      old_blocks[1] := second;
      old_count := 2;
    endif;
  end;
end;

rule "decode bank full"
  engine_state = ENGINE_DECODE
==>
begin
  start_command(KIND_BANK_FULL, 1, 0, false);
end;

rule "decode refused"
  engine_state = ENGINE_DECODE
==>
begin
  start_command(KIND_REFUSED, 0, 0, false);
  status := STATUS_REFUSED;
  engine_state := ENGINE_COMPLETE;
end;

rule "engine requests block"
  engine_state = ENGINE_ALLOC & request = REQUEST_NONE
==>
var unused: block_t;
begin
  undefine unused;
  send(REQUEST_ALLOC, unused, false);
  engine_state := ENGINE_ALLOC_WAIT;
end;

rule "engine gets reply"
  reply != REPLY_NONE
==>
begin
  switch engine_state
  case ENGINE_ALLOC_WAIT:
    assert reply = REPLY_ALLOC_DONE "free ack while waiting for a block";
    if reply_ok then
      check_unreachable(reply_block);
      new_blocks[new_count] := reply_block;
      new_count := new_count + 1;
      allocs_left := allocs_left - 1;
      if allocs_left > 0 then
        engine_state := ENGINE_ALLOC;
      elsif kind = KIND_BANK_FULL then
        status := STATUS_BANK_FULL;
        engine_state := ENGINE_UNDO;
      else
        engine_state := ENGINE_FENCE;
      endif;
    else
      assert !is_delete "delete answered no space";
      status := STATUS_NO_SPACE;
      engine_state := ENGINE_UNDO;
    endif;
  case ENGINE_FREE_WAIT:
    assert reply = REPLY_FREE_ACK "block arrived while freeing";
    engine_state := ENGINE_FREE;
  case ENGINE_UNDO_WAIT:
    assert reply = REPLY_FREE_ACK "block arrived while undoing";
    engine_state := ENGINE_UNDO;
  else
    error "allocator reply in a state that expects none";
  endswitch;
  reply := REPLY_NONE;
  undefine reply_ok;
  undefine reply_block;
end;

-- Private fill of the new blocks goes on here, before the fence
rule "engine passes fence"
  engine_state = ENGINE_FENCE & fence_done()
==>
begin
  assert fence_pending = 0 "fence passed with counted lookups in flight";
  for i: new_index_t do
    if i < new_count then
      check_unreachable(new_blocks[i]);
    endif;
  endfor;
  engine_state := ENGINE_WRITE;
end;

rule "engine visible write"
  engine_state = ENGINE_WRITE & writes_left > 0
==>
begin
  visible_write();
  writes_left := writes_left - 1;
end;

rule "engine publish"
  engine_state = ENGINE_WRITE & writes_left = 0
==>
begin
  visible_write();
  for i: new_index_t do
    if i < new_count then
      make_live(new_blocks[i]);
    endif;
  endfor;
  for i: old_index_t do
    if i < old_count then
      block_state[old_blocks[i]] := BLOCK_UNLINKED;
    endif;
  endfor;
  engine_state := ENGINE_FREE;
end;

rule "engine frees unlinked block"
  engine_state = ENGINE_FREE & old_count > 0 & request = REQUEST_NONE
==>
begin
  old_count := old_count - 1;
  send(REQUEST_FREE, old_blocks[old_count], false);
  undefine old_blocks[old_count];
  engine_state := ENGINE_FREE_WAIT;
end;

rule "engine frees done"
  engine_state = ENGINE_FREE & old_count = 0
==>
begin
  engine_state := ENGINE_COMPLETE;
end;

-- A refused command gives back its new blocks at once, because nothing
-- visible points at them yet
rule "engine undoes allocation"
  engine_state = ENGINE_UNDO & new_count > 0 & request = REQUEST_NONE
==>
begin
  new_count := new_count - 1;
  send(REQUEST_FREE, new_blocks[new_count], true);
  undefine new_blocks[new_count];
  engine_state := ENGINE_UNDO_WAIT;
end;

rule "engine undo done"
  engine_state = ENGINE_UNDO & new_count = 0
==>
begin
  engine_state := ENGINE_COMPLETE;
end;

rule "engine completes"
  engine_state = ENGINE_COMPLETE & cpl_count < CPL_DEPTH
==>
begin
  cpl_queue[cpl_count].id := cmd_id;
  cpl_queue[cpl_count].status := status;
  cpl_count := cpl_count + 1;

  fence_tag := accept_count;
  fence_pending := flight_count;
  fence_reached := count_reached(accept_count);

  clear_command();
  engine_state := ENGINE_IDLE;
end;

-- Allocator

ruleset b: block_t do
  rule "allocator hands out free block"
    request = REQUEST_ALLOC & reply = REPLY_NONE & block_state[b] = BLOCK_FREE
  ==>
  begin
    block_state[b] := BLOCK_PRIVATE;
    answer(REPLY_ALLOC_DONE, true, b);
    clear_request();
  end;

  rule "allocator hands out reserve"
    request = REQUEST_ALLOC & reply = REPLY_NONE & request_delete
    & !free_block_exists() & block_state[b] = BLOCK_RESERVE
  ==>
  begin
    block_state[b] := BLOCK_PRIVATE;
    answer(REPLY_ALLOC_DONE, true, b);
    clear_request();
  end;
end;

-- With blocks still held back the request waits for them, so the status
-- never depends on lookup traffic
rule "allocator finds no block"
  request = REQUEST_ALLOC & reply = REPLY_NONE & !free_block_exists()
  & !(request_delete & reserve_exists()) & held_count = 0
==>
var unused: block_t;
begin
  undefine unused;
  answer(REPLY_ALLOC_DONE, false, unused);
  clear_request();
end;

rule "allocator frees at once"
  request = REQUEST_FREE & request_immediate & reply = REPLY_NONE
==>
var unused: block_t;
begin
  assert block_state[request_block] = BLOCK_PRIVATE "immediate free of a published block";
  give_back(request_block);
  undefine unused;
  answer(REPLY_FREE_ACK, true, unused);
  clear_request();
end;

rule "allocator holds back"
  request = REQUEST_FREE & !request_immediate & reply = REPLY_NONE
  & held_count < HOLDBACK_DEPTH
==>
var unused: block_t;
begin
  assert block_state[request_block] = BLOCK_UNLINKED "hold-back of a block still linked";
  block_state[request_block] := BLOCK_HELD;
  held[held_count].block := request_block;
  held[held_count].tag := accept_count;
  held[held_count].reached := count_reached(accept_count);
  held[held_count].pending := flight_count;
  held_count := held_count + 1;
  undefine unused;
  answer(REPLY_FREE_ACK, true, unused);
  clear_request();
end;

rule "allocator releases held block"
  held_count > 0 & held_done(0)
==>
begin
  assert held[0].pending = 0 "held block released with counted lookups in flight";
  give_back(held[0].block);
  for i: held_index_t do
    if i + 1 < held_count then
      held[i] := held[i + 1];
    endif;
  endfor;
  held_count := held_count - 1;
  undefine held[held_count];
end;

startstate "reset"
begin
  traffic := true;
  accept_count := 0;
  undefine flight;
  flight_count := 0;

  undefine cmd_queue;
  cmd_count := 0;
  next_cmd_id := 0;
  undefine cpl_queue;
  cpl_count := 0;
  next_cpl_id := 0;

  engine_state := ENGINE_IDLE;
  clear_command();

  fence_tag := 0;
  fence_reached := true;
  fence_pending := 0;

  request := REQUEST_NONE;
  undefine request_delete;
  undefine request_immediate;
  undefine request_block;
  reply := REPLY_NONE;
  undefine reply_ok;
  undefine reply_block;

  for b: block_t do
    block_state[b] := BLOCK_FREE;
  endfor;
  for b: block_t do
    if !reserve_exists() then
      block_state[b] := BLOCK_RESERVE;
    endif;
  endfor;
  undefine held;
  held_count := 0;
end;

-- Ownership and bounds

invariant "in-flight lookups bounded"
  flight_count <= MAX_FLIGHT & MAX_FLIGHT < SEQ_MOD / 2;

invariant "at most one reserve block"
  (forall a: block_t do forall b: block_t do
    (block_state[a] = BLOCK_RESERVE & block_state[b] = BLOCK_RESERVE) -> a = b
  endforall endforall);

invariant "held blocks match the queue"
  forall b: block_t do
    (block_state[b] = BLOCK_HELD) =
      (exists i: held_index_t do i < held_count & held[i].block = b endexists)
  endforall;

invariant "private blocks belong to the command"
  forall b: block_t do
    block_state[b] = BLOCK_PRIVATE ->
      (request = REQUEST_FREE & request_block = b)
      | (reply = REPLY_ALLOC_DONE & reply_ok & reply_block = b)
      | (engine_state != ENGINE_IDLE & exists i: new_index_t do
           i < new_count & new_blocks[i] = b endexists)
  endforall;

-- Progress, also after lookup traffic has stopped

liveness "engine returns to idle"
  engine_state = ENGINE_IDLE;

liveness "hold-back queue drains"
  held_count = 0;

liveness "completions reach software"
  cpl_count = 0;
