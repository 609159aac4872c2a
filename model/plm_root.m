-- Pollucite-LPM IPv6 root entries, link slots and QL1 hold-back

const
  NETS: 1;
  LENGTHS: 5;
  ROUTES: 2;
  SLOTS: 4;
  BLOCKS: 1;
  MAX_FLIGHT: 2;

  -- Each switch set to false breaks one documented rule
  FENCE: true;
  HOLD_BACK: true;
  NODE_BEFORE_ROOT: true;
  CLEAR_COUNTS: true;
  RELEASE_NEEDS_ZERO_COUNTS: true;
  LENGTH_LAST: true;
  SLOT_CLEAR_FIRST: true;
  REUSE_HELD_SLOT: true;

type
  -- /32s, slots, QL1 nodes and lookups in flight are interchangeable
  net_t: scalarset(NETS);
  slot_t: scalarset(SLOTS);
  block_t: scalarset(BLOCKS);
  flight_t: scalarset(MAX_FLIGHT);

  -- Lengths above /64, shortest first, and 0 for a free slot. Route r of a
  -- length is one prefix of that length below its /32. Lookups use an
  -- address under route 0 of every length, and route 1 only adds to the
  -- counts, because the routes are interchangeable.
  len_t: 1..LENGTHS;
  slot_len_t: 0..LENGTHS;
  route_t: 0..ROUTES-1;
  count_t: 0..ROUTES;
  entries_t: 0..LENGTHS*ROUTES;

  -- Answer code: 0 miss, 1 the /48 below the QL1 node, 1 + l link length l
  answer_t: 0..LENGTHS+1;

  table_t: record
    trie: array [net_t] of boolean;
    link: array [net_t] of array [len_t] of array [route_t] of boolean;
  end;

  root_t: record
    valid: boolean;
    node: block_t;
    length: array [slot_t] of slot_len_t;
  end;

  -- A link bank entry carries its length, so it is named by its /32,
  -- length and route, and it sits in the bank of one slot
  entry_t: record
    valid: boolean;
    bank: slot_t;
  end;

  block_state_t: enum { BLOCK_FREE, BLOCK_PRIVATE, BLOCK_LIVE, BLOCK_HELD };

  stage_t: enum { STAGE_ROOT_READ, STAGE_NODE_READ };

  lookup_t: record
    active: boolean;
    net: net_t;
    stage: stage_t;
    root_valid: boolean;
    node: block_t;
    length: array [slot_t] of slot_len_t;
    node_lost: boolean;
    trie_hit: boolean;
    before: answer_t;
    after: answer_t;
    has_after: boolean;
    fenced: boolean;
  end;

  cmd_kind_t: enum {
    CMD_LINK_INSERT,
    CMD_LINK_DELETE,
    CMD_TRIE_INSERT,
    CMD_TRIE_DELETE
  };

  -- OUTCOME_ROOT_FULL: the root hash has no room for a new root entry.
  -- OUTCOME_FAIL: the link or IPv6 bank is full or a trie node is missing.
  outcome_t: enum { OUTCOME_OK, OUTCOME_ROOT_FULL, OUTCOME_FAIL };

  -- Private steps (counts, release check, free request, completion) are
  -- folded into the write before them, because lookups cannot see them
  engine_state_t: enum {
    ENGINE_IDLE,
    ENGINE_ALLOC,
    ENGINE_NODE_WRITE,
    ENGINE_ROOT_PLACE,
    ENGINE_BANK_PLACE,
    ENGINE_ROOT_LENGTH,
    ENGINE_BANK_REMOVE,
    ENGINE_SLOT_CLEAR,
    ENGINE_NODE_SET,
    ENGINE_NODE_EMPTY,
    ENGINE_ROOT_REMOVE
  };

var
  -- Committed table, changed at each ok completion
  table: table_t;

  -- Root hash, QL1 nodes, link banks and the private link counts
  root: array [net_t] of root_t;
  node_bits: array [block_t] of boolean;
  entry: array [net_t] of array [len_t] of array [route_t] of entry_t;
  count: array [block_t] of array [slot_t] of count_t;

  -- QL1 allocator and its hold-back queue
  block_state: array [block_t] of block_state_t;
  held_for: array [block_t] of array [flight_t] of boolean;

  flight: array [flight_t] of lookup_t;

  -- Update engine
  engine: engine_state_t;
  cmd_kind: cmd_kind_t;
  cmd_net: net_t;
  cmd_len: len_t;
  cmd_route: route_t;
  cmd_outcome: outcome_t;
  cmd_ok: boolean;
  cmd_node: block_t;
  cmd_slot: slot_t;
  cmd_new_slot: boolean;
  cmd_last: boolean;
  wrote: boolean;

-- Table and answers

function longest(t: table_t; n: net_t): answer_t;
var best: answer_t;
begin
  best := 0;
  if t.trie[n] then
    best := 1;
  endif;
  for l: len_t do
    if t.link[n][l][0] then
      best := l + 1;
    endif;
  endfor;
  return best;
end;

-- Table after the command in flight, or the committed one if it fails
function table_after(): table_t;
var t: table_t;
begin
  t := table;
  if cmd_ok then
    switch cmd_kind
      case CMD_LINK_INSERT: t.link[cmd_net][cmd_len][cmd_route] := true;
      case CMD_LINK_DELETE: t.link[cmd_net][cmd_len][cmd_route] := false;
      case CMD_TRIE_INSERT: t.trie[cmd_net] := true;
      case CMD_TRIE_DELETE: t.trie[cmd_net] := false;
    endswitch;
  endif;
  return t;
end;

function entries_in(n: net_t; j: slot_t): entries_t;
var total: entries_t;
begin
  total := 0;
  for l: len_t do
    for r: route_t do
      if entry[n][l][r].valid then
        if entry[n][l][r].bank = j then
          total := total + 1;
        endif;
      endif;
    endfor;
  endfor;
  return total;
end;

function lengths_used(n: net_t): entries_t;
var total: entries_t;
begin
  total := 0;
  for l: len_t do
    if exists r: route_t do entry[n][l][r].valid endexists then
      total := total + 1;
    endif;
  endfor;
  return total;
end;

function slot_holds(n: net_t; l: len_t): boolean;
begin
  return exists j: slot_t do root[n].length[j] = l endexists;
end;

function slot_free(n: net_t): boolean;
begin
  return exists j: slot_t do root[n].length[j] = 0 endexists;
end;

-- The slot a link insert may take: the one that holds its length, or else
-- any free one. The design starts its search at a slot picked by the /32,
-- and every start slot is one of these choices.
function slot_fits(j: slot_t): boolean;
begin
  if slot_holds(cmd_net, cmd_len) & REUSE_HELD_SLOT then
    return root[cmd_net].length[j] = cmd_len;
  else
    return root[cmd_net].length[j] = 0;
  endif;
end;

function counts_zero(b: block_t): boolean;
begin
  return forall j: slot_t do count[b][j] = 0 endforall;
end;

-- Lookups

-- The first visible write of a command waits until the lookups accepted
-- before the previous completion have retired
function write_allowed(): boolean;
begin
  return wrote | !FENCE
    | forall i: flight_t do !(flight[i].active & flight[i].fenced) endforall;
end;

-- A block that reaches its free list is lost to every lookup that read a
-- root entry pointing to it and has not read the node yet
procedure block_free(b: block_t);
begin
  block_state[b] := BLOCK_FREE;
  for i: flight_t do
    if flight[i].active & flight[i].stage = STAGE_ROOT_READ then
      if flight[i].node = b then
        flight[i].node_lost := true;
      endif;
    endif;
  endfor;
end;

-- Accept and root hash probe in one step. The probe reaches the root hash
-- macros in stage 2 and holds the root entry in stage 6. A lookup that reads
-- later sees nothing that one accepted at the read would not.
ruleset i: flight_t; n: net_t do
  rule "lookup reads root entry"
    !flight[i].active
  ==>
  begin
    undefine flight[i];
    flight[i].active := true;
    flight[i].net := n;
    flight[i].before := longest(table, n);
    flight[i].has_after := engine != ENGINE_IDLE;
    if engine != ENGINE_IDLE then
      flight[i].after := longest(table_after(), n);
    endif;
    flight[i].fenced := false;
    flight[i].root_valid := root[n].valid;
    if root[n].valid then
      flight[i].node := root[n].node;
      flight[i].length := root[n].length;
      flight[i].node_lost := false;
      flight[i].stage := STAGE_ROOT_READ;
    else
      flight[i].trie_hit := false;
      flight[i].stage := STAGE_NODE_READ;
    endif;
  end;
end;

-- QL1 read, stage 6. The deeper levels and the result read are folded into
-- it, because copy-on-write and hold-back protect them as in IPv4.
ruleset i: flight_t do
  rule "lookup reads QL1 node"
    flight[i].active & flight[i].stage = STAGE_ROOT_READ
  ==>
  var b: block_t;
  begin
    b := flight[i].node;
    assert !flight[i].node_lost "QL1 node read after its block was freed";
    assert block_state[b] = BLOCK_LIVE | block_state[b] = BLOCK_HELD
      "QL1 node read in a block that is not live or held";
    cover "QL1 node read while held back" block_state[b] = BLOCK_HELD;
    flight[i].trie_hit := node_bits[b];
    flight[i].stage := STAGE_NODE_READ;
    undefine flight[i].node_lost;
  end;
end;

-- Link bank probes, stage 7, for the lengths listed in the root entry read
-- earlier. The lookup has no read left after them and retires.
ruleset i: flight_t do
  rule "lookup probes link banks and retires"
    flight[i].active & flight[i].stage = STAGE_NODE_READ
  ==>
  var n: net_t;
      l: slot_len_t;
      answer: answer_t;
  begin
    n := flight[i].net;
    answer := 0;
    if flight[i].trie_hit then
      answer := 1;
    endif;
    if flight[i].root_valid then
      for j: slot_t do
        l := flight[i].length[j];
        if l != 0 then
          if entry[n][l][0].valid then
            if entry[n][l][0].bank = j & l + 1 > answer then
              answer := l + 1;
            endif;
          endif;
        endif;
      endfor;
    endif;

    assert answer = flight[i].before
      | (flight[i].has_after & answer = flight[i].after)
      "answer matches neither the table before nor after the command";
    cover "answer from the table after the command"
      answer != flight[i].before;

    for b: block_t do
      held_for[b][i] := false;
    endfor;
    undefine flight[i];
    flight[i].active := false;
  end;
end;

-- Allocator

ruleset b: block_t do
  rule "hold-back releases QL1 node"
    block_state[b] = BLOCK_HELD
    & forall i: flight_t do !held_for[b][i] endforall
  ==>
  begin
    block_free(b);
  end;
end;

-- Update engine

procedure visible_write();
begin
  assert write_allowed() "write passed the command fence";
  wrote := true;
end;

-- Completion records the fence for every lookup in flight
procedure complete();
begin
  table := table_after();
  for i: flight_t do
    if flight[i].active then
      flight[i].fenced := true;
    endif;
  endfor;
  undefine cmd_kind;
  undefine cmd_net;
  undefine cmd_len;
  undefine cmd_route;
  undefine cmd_outcome;
  undefine cmd_ok;
  undefine cmd_node;
  undefine cmd_slot;
  undefine cmd_new_slot;
  undefine cmd_last;
  undefine wrote;
  engine := ENGINE_IDLE;
end;

-- After a command that may have emptied the QL1 node
procedure release_or_complete();
begin
  if !node_bits[cmd_node]
     & (counts_zero(cmd_node) | !RELEASE_NEEDS_ZERO_COUNTS) then
    cover "release after a link delete" cmd_kind = CMD_LINK_DELETE;
    cover "release after a trie delete" cmd_kind = CMD_TRIE_DELETE;
    cover "release undoes a failed insert" !cmd_ok;
    engine := ENGINE_ROOT_REMOVE;
  else
    complete();
  endif;
end;

procedure link_insert_start();
begin
  if LENGTH_LAST | (slot_holds(cmd_net, cmd_len) & REUSE_HELD_SLOT) then
    engine := ENGINE_BANK_PLACE;
  else
    engine := ENGINE_ROOT_LENGTH;
  endif;
end;

-- Next step once the root entry of an insert is there
procedure root_found();
begin
  if !cmd_ok then
    release_or_complete();
  elsif cmd_kind = CMD_LINK_INSERT then
    link_insert_start();
  else
    engine := ENGINE_NODE_SET;
  endif;
end;

ruleset n: net_t; kind: cmd_kind_t; l: len_t; r: route_t; outcome: outcome_t do
  rule "engine takes command"
    engine = ENGINE_IDLE
    & (kind = CMD_LINK_INSERT | kind = CMD_LINK_DELETE | (l = 1 & r = 0))
    & (outcome = OUTCOME_OK
       | ((kind = CMD_LINK_INSERT | kind = CMD_TRIE_INSERT)
          & (outcome = OUTCOME_FAIL | !root[n].valid)))
    & (kind = CMD_LINK_INSERT -> !table.link[n][l][r])
    & (kind = CMD_LINK_DELETE -> table.link[n][l][r])
    & (kind = CMD_TRIE_INSERT -> !table.trie[n])
    & (kind = CMD_TRIE_DELETE -> table.trie[n])
  ==>
  begin
    cmd_kind := kind;
    cmd_net := n;
    cmd_len := l;
    cmd_route := r;
    cmd_outcome := outcome;
    cmd_ok := outcome = OUTCOME_OK;
    wrote := false;
    if root[n].valid then
      cmd_node := root[n].node;
      if kind = CMD_LINK_INSERT & !slot_holds(n, l) & !slot_free(n) then
        cover "link full" outcome = OUTCOME_OK;
        cmd_ok := false;
      endif;
    endif;

    for i: flight_t do
      if flight[i].active & !flight[i].has_after then
        flight[i].has_after := true;
        flight[i].after := longest(table_after(), flight[i].net);
      endif;
    endfor;

    switch kind
      case CMD_LINK_INSERT, CMD_TRIE_INSERT:
        if root[n].valid then
          root_found();
        else
          engine := ENGINE_ALLOC;
        endif;
      case CMD_LINK_DELETE:
        for j: slot_t do
          if root[n].length[j] = l then
            cmd_slot := j;
          endif;
        endfor;
        assert !isundefined(cmd_slot) "deleted length in no slot";
        cmd_last := count[cmd_node][cmd_slot] = 1;
        cover "link delete with its length still held" !cmd_last;
        if cmd_last & SLOT_CLEAR_FIRST then
          engine := ENGINE_SLOT_CLEAR;
        else
          engine := ENGINE_BANK_REMOVE;
        endif;
      case CMD_TRIE_DELETE:
        engine := ENGINE_NODE_EMPTY;
    endswitch;
  end;
end;

-- Root creation: QL1 node, its word of counts, then the root entry. The
-- allocation waits until the hold-back queue is empty.

ruleset b: block_t do
  rule "engine allocates QL1 node"
    engine = ENGINE_ALLOC & block_state[b] = BLOCK_FREE
    & forall c: block_t do block_state[c] != BLOCK_HELD endforall
  ==>
  begin
    block_state[b] := BLOCK_PRIVATE;
    cmd_node := b;
    if cmd_outcome = OUTCOME_ROOT_FULL then
      -- No lookup can have reached the node, so it passes hold-back as retired
      cover "root hash full" true;
      block_state[b] := BLOCK_HELD;
      for i: flight_t do
        held_for[b][i] := false;
      endfor;
      complete();
    elsif NODE_BEFORE_ROOT then
      cover "QL1 node allocated while a lookup is in flight"
        exists i: flight_t do flight[i].active endexists;
      engine := ENGINE_NODE_WRITE;
    else
      engine := ENGINE_ROOT_PLACE;
    endif;
  end;
end;

rule "engine writes empty QL1 node and clears its counts"
  engine = ENGINE_NODE_WRITE & write_allowed()
==>
begin
  visible_write();
  node_bits[cmd_node] := false;
  if CLEAR_COUNTS then
    for j: slot_t do
      count[cmd_node][j] := 0;
    endfor;
  endif;
  if NODE_BEFORE_ROOT then
    engine := ENGINE_ROOT_PLACE;
  else
    root_found();
  endif;
end;

rule "engine places root entry"
  engine = ENGINE_ROOT_PLACE & write_allowed()
==>
begin
  visible_write();
  root[cmd_net].valid := true;
  root[cmd_net].node := cmd_node;
  for j: slot_t do
    root[cmd_net].length[j] := 0;
  endfor;
  block_state[cmd_node] := BLOCK_LIVE;
  if NODE_BEFORE_ROOT then
    root_found();
  else
    engine := ENGINE_NODE_WRITE;
  endif;
end;

-- Link insert: bank entry and count, then the length of a newly taken slot

ruleset j: slot_t do
  rule "engine places link entry"
    engine = ENGINE_BANK_PLACE & write_allowed()
    & (isundefined(cmd_slot) -> slot_fits(j))
    & (!isundefined(cmd_slot) -> cmd_slot = j)
  ==>
  begin
    visible_write();
    if isundefined(cmd_slot) then
      cmd_slot := j;
      cmd_new_slot := root[cmd_net].length[j] = 0;
    endif;
    entry[cmd_net][cmd_len][cmd_route].valid := true;
    entry[cmd_net][cmd_len][cmd_route].bank := j;
    count[cmd_node][j] := count[cmd_node][j] + 1;
    if LENGTH_LAST & cmd_new_slot then
      engine := ENGINE_ROOT_LENGTH;
    else
      complete();
    endif;
  end;
end;

ruleset j: slot_t do
  rule "engine writes link length"
    engine = ENGINE_ROOT_LENGTH & write_allowed()
    & (isundefined(cmd_slot) -> slot_fits(j))
    & (!isundefined(cmd_slot) -> cmd_slot = j)
  ==>
  begin
    visible_write();
    if isundefined(cmd_slot) then
      cmd_slot := j;
      cmd_new_slot := true;
    endif;
    root[cmd_net].length[j] := cmd_len;
    if LENGTH_LAST then
      complete();
    else
      engine := ENGINE_BANK_PLACE;
    endif;
  end;
end;

-- Link delete: entry and count, and for the last route of its length the
-- slot is cleared first

rule "engine removes link entry"
  engine = ENGINE_BANK_REMOVE & write_allowed()
==>
begin
  visible_write();
  entry[cmd_net][cmd_len][cmd_route].valid := false;
  undefine entry[cmd_net][cmd_len][cmd_route].bank;
  count[cmd_node][cmd_slot] := count[cmd_node][cmd_slot] - 1;
  if !cmd_last then
    complete();
  elsif SLOT_CLEAR_FIRST then
    release_or_complete();
  else
    engine := ENGINE_SLOT_CLEAR;
  endif;
end;

rule "engine clears link slot"
  engine = ENGINE_SLOT_CLEAR & write_allowed()
==>
begin
  visible_write();
  root[cmd_net].length[cmd_slot] := 0;
  if SLOT_CLEAR_FIRST then
    engine := ENGINE_BANK_REMOVE;
  else
    release_or_complete();
  endif;
end;

-- Trie insert and delete below the QL1 node, each one publish of the node

rule "engine publishes QL1 node with bits"
  engine = ENGINE_NODE_SET & write_allowed()
==>
begin
  visible_write();
  node_bits[cmd_node] := true;
  complete();
end;

rule "engine publishes QL1 node without bits"
  engine = ENGINE_NODE_EMPTY & write_allowed()
==>
begin
  visible_write();
  node_bits[cmd_node] := false;
  release_or_complete();
end;

-- Release: the root entry goes inside the command, and the free request
-- that follows it counts every lookup that can hold the old pointer

rule "engine removes root entry and frees QL1 node"
  engine = ENGINE_ROOT_REMOVE & write_allowed()
==>
begin
  visible_write();
  undefine root[cmd_net];
  root[cmd_net].valid := false;
  if HOLD_BACK then
    block_state[cmd_node] := BLOCK_HELD;
    for i: flight_t do
      held_for[cmd_node][i] := flight[i].active;
    endfor;
  else
    block_free(cmd_node);
  endif;
  complete();
end;

-- The link count RAM and the QL1 RAM are not swept at reset, so both start
-- with stale contents. The root hash and the link banks are swept empty.
startstate "reset"
begin
  for n: net_t do
    for l: len_t do
      for r: route_t do
        table.link[n][l][r] := false;
        undefine entry[n][l][r];
        entry[n][l][r].valid := false;
      endfor;
    endfor;
    table.trie[n] := false;
    undefine root[n];
    root[n].valid := false;
  endfor;
  for b: block_t do
    node_bits[b] := true;
    for j: slot_t do
      count[b][j] := 1;
    endfor;
    block_state[b] := BLOCK_FREE;
    for i: flight_t do
      held_for[b][i] := false;
    endfor;
  endfor;
  for i: flight_t do
    undefine flight[i];
    flight[i].active := false;
  endfor;
  engine := ENGINE_IDLE;
  undefine cmd_kind;
  undefine cmd_net;
  undefine cmd_len;
  undefine cmd_route;
  undefine cmd_outcome;
  undefine cmd_ok;
  undefine cmd_node;
  undefine cmd_slot;
  undefine cmd_new_slot;
  undefine cmd_last;
  undefine wrote;
end;

-- At every step

invariant "no link entry without its root entry"
  forall n: net_t do forall l: len_t do forall r: route_t do
    entry[n][l][r].valid -> root[n].valid
  endforall endforall endforall;

invariant "no length in two slots"
  forall n: net_t do root[n].valid ->
    forall j: slot_t do forall k: slot_t do
      (j != k & root[n].length[j] != 0)
        -> root[n].length[j] != root[n].length[k]
    endforall endforall
  endforall;

invariant "no fifth length"
  forall n: net_t do lengths_used(n) <= SLOTS endforall;

invariant "two root entries never share a QL1 node"
  forall m: net_t do forall n: net_t do
    (m != n & root[m].valid & root[n].valid) -> root[m].node != root[n].node
  endforall endforall;

-- Between commands

invariant "counts equal the bank entries of each slot"
  engine = ENGINE_IDLE ->
    forall n: net_t do root[n].valid ->
      forall j: slot_t do count[root[n].node][j] = entries_in(n, j) endforall
    endforall;

invariant "a slot holds a length exactly when its count is not zero"
  engine = ENGINE_IDLE ->
    forall n: net_t do root[n].valid ->
      forall j: slot_t do
        (root[n].length[j] != 0) = (count[root[n].node][j] != 0)
      endforall
    endforall;

invariant "a root entry has bits or a link count"
  engine = ENGINE_IDLE ->
    forall n: net_t do
      root[n].valid ->
        (node_bits[root[n].node] | !counts_zero(root[n].node))
    endforall;

invariant "RAMs hold the committed table"
  engine = ENGINE_IDLE ->
    forall n: net_t do
      (root[n].valid -> node_bits[root[n].node] = table.trie[n])
      & (!root[n].valid -> !table.trie[n])
      & forall l: len_t do forall r: route_t do
          entry[n][l][r].valid = table.link[n][l][r]
        endforall endforall
    endforall;

invariant "every link entry sits in the bank of its length's slot"
  engine = ENGINE_IDLE ->
    forall n: net_t do forall l: len_t do forall r: route_t do
      entry[n][l][r].valid ->
        (root[n].valid & root[n].length[entry[n][l][r].bank] = l)
    endforall endforall endforall;

invariant "live QL1 nodes are those of root entries"
  engine = ENGINE_IDLE ->
    forall b: block_t do
      block_state[b] != BLOCK_PRIVATE
      & (block_state[b] = BLOCK_LIVE) =
          (exists n: net_t do root[n].valid & root[n].node = b endexists)
    endforall;

-- Reached states

cover "four lengths under one /32"
  exists n: net_t do lengths_used(n) = SLOTS endexists;

cover "every route of a length in its slot"
  exists n: net_t do exists j: slot_t do
    root[n].valid & count[root[n].node][j] = ROUTES
  endexists endexists;

cover "write held by the fence"
  engine != ENGINE_IDLE & engine != ENGINE_ALLOC & !write_allowed();

cover "allocation held by the hold-back queue"
  engine = ENGINE_ALLOC
  & exists b: block_t do block_state[b] = BLOCK_HELD endexists;

-- Progress, also after lookup traffic has stopped

liveness "engine returns to idle"
  engine = ENGINE_IDLE;

liveness "hold-back drains"
  forall b: block_t do block_state[b] != BLOCK_HELD endforall;
