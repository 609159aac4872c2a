-- Pollucite-LPM lookup pipeline and update writes, cycle by cycle

const
  PL1_BLOCKS: 1;
  PL2_BLOCKS: 1;
  RESULT_BLOCKS: 3;
  HOLDBACK_DEPTH: 2;
  MAX_STEPS: 3;
  MAX_FREES: 3;

  -- Issue stages of plm_v4
  STAGE_SEGMENT: 1;
  STAGE_PL1: 3;
  STAGE_BANK: 7;
  STAGE_PL2: 8;
  STAGE_STASH: 9;
  STAGE_RESULT: 13;
  STAGE_RESOLVE: 17;
  STAGE_PUSH: 18;
  SLOT_ACCEPT_PHASE: 3;

  -- RAM latencies
  LATENCY_SEGMENT: 2;
  LATENCY_PL1: 3;
  LATENCY_BANK: 2;
  LATENCY_PL2: 3;
  LATENCY_RESULT: 3;

  -- Stages in which a read reaches the macros. A latency-3 RAM passes its
  -- reads and slot writes through a request register, one advance late.
  MACRO_STAGE_SEGMENT: STAGE_SEGMENT + LATENCY_SEGMENT - 2;
  MACRO_STAGE_PL1: STAGE_PL1 + LATENCY_PL1 - 2;
  MACRO_STAGE_BANK: STAGE_BANK + LATENCY_BANK - 2;
  MACRO_STAGE_PL2: STAGE_PL2 + LATENCY_PL2 - 2;
  MACRO_STAGE_RESULT: STAGE_RESULT + LATENCY_RESULT - 2;

  -- Ready cycles from the acceptance cycle to the pop, both counted
  LATENCY_READY_CYCLES: STAGE_PUSH + 2;

  -- Set to false to offer the completion, and record the fence, as soon as
  -- the last write is issued instead of after its slot has passed
  COMPLETE_AFTER_SLOT: true;
  -- Set to false to tag freed blocks when the unlinking write is issued
  FREE_AFTER_SLOT: true;

type
  pl1_t: scalarset(PL1_BLOCKS);
  pl2_t: scalarset(PL2_BLOCKS);
  result_t: scalarset(RESULT_BLOCKS);
  phase_t: 0..3;
  stage_t: 0..STAGE_PUSH;
  version_t: 0..1;
  count_t: 0..2;
  ready_count_t: 0..LATENCY_READY_CYCLES;
  step_count_t: 0..MAX_STEPS;
  step_index_t: 0..MAX_STEPS-1;
  free_count_t: 0..MAX_FREES;
  free_index_t: 0..MAX_FREES-1;
  held_count_t: 0..HOLDBACK_DEPTH;
  held_index_t: 0..HOLDBACK_DEPTH-1;

  -- Two keys that share their first 28 bits and differ in bit 28. On their
  -- path sit a /8 in the segment, a /20 and a /24 in the trie, and one /29
  -- for each key in the bank that hangs off the /20 position.
  key_t: enum { KEY_L, KEY_X };
  prefix_t: enum { PREFIX_8, PREFIX_20, PREFIX_24, PREFIX_29L, PREFIX_29X };

  -- Answer code: 0 miss, then two next-hop versions per matched length
  answer_t: 0..8;

  table_t: record
    present: array [prefix_t] of boolean;
    nh: array [prefix_t] of version_t;
  end;

  block_state_t: enum { BLOCK_FREE, BLOCK_PRIVATE, BLOCK_LIVE, BLOCK_UNLINKED, BLOCK_HELD };

  -- One record serves every RAM word, and the fields a RAM does not use
  -- stay undefined
  --   segment: valid, nh         root: valid, pl1
  --   PL1: int_bit, ext_bit, hash_bit, child, result
  --   PL2: int_bit, result       result: has_nh, nh, count
  --   bank and stash: valid, entry, nh
  word_t: record
    valid: boolean;
    nh: version_t;
    pl1: pl1_t;
    int_bit: boolean;
    ext_bit: boolean;
    hash_bit: boolean;
    child: pl2_t;
    result: result_t;
    has_nh: boolean;
    count: count_t;
    entry: key_t;
  end;

  -- Bank words: the shared sub-table 0 bucket of both /29s, the sub-table 1
  -- buckets of each, and the stash
  target_t: enum {
    TARGET_SEGMENT,
    TARGET_ROOT,
    TARGET_PL1,
    TARGET_PL2,
    TARGET_RESULT,
    TARGET_BUCKET_SHARED,
    TARGET_BUCKET_L,
    TARGET_BUCKET_X,
    TARGET_STASH
  };

  step_t: record
    target: target_t;
    pl1: pl1_t;
    pl2: pl2_t;
    result: result_t;
    word: word_t;
    publish: boolean;
  end;

  -- A write with the blocks its publish makes reachable
  write_t: record
    step: step_t;
    parity: boolean;
    pl1: pl1_t;
    pl2: pl2_t;
    result: result_t;
  end;

  ram_t: enum { RAM_PL1, RAM_PL2, RAM_RESULT };

  block_ref_t: record
    ram: ram_t;
    pl1: pl1_t;
    pl2: pl2_t;
    result: result_t;
  end;

  held_t: record
    block: block_ref_t;
  end;

  trie_match_t: enum { TRIE_NONE, TRIE_20, TRIE_24 };

  engine_state_t: enum {
    ENGINE_IDLE,
    ENGINE_ALLOC,
    ENGINE_FENCE,
    ENGINE_WRITE,
    ENGINE_FREE,
    ENGINE_COMPLETE
  };

  cmd_kind_t: enum { CMD_INSERT, CMD_DELETE, CMD_MODIFY };

  -- Bank placement plans for a /29 insert
  place_t: enum { PLACE_SHARED, PLACE_OWN, PLACE_MOVE, PLACE_STASH };

var
  -- Pipeline control
  advance: boolean;
  phase: phase_t;
  buffer_count: 0..2;

  -- RAMs
  segment: word_t;
  root: word_t;
  pl1_ram: array [pl1_t] of word_t;
  pl2_ram: array [pl2_t] of word_t;
  result_ram: array [result_t] of word_t;
  bucket_shared: word_t;
  bucket_l: word_t;
  bucket_x: word_t;
  stash: word_t;

  pl1_state: array [pl1_t] of block_state_t;
  pl2_state: array [pl2_t] of block_state_t;
  result_state: array [result_t] of block_state_t;

  -- Tables before and after the command in flight
  table_base: table_t;
  table_next: table_t;

  -- Tracked lookup
  probe_active: boolean;
  probe_retired: boolean;
  probe_key: key_t;
  probe_stage: stage_t;
  probe_slot: 0..1;
  probe_ready: ready_count_t;
  probe_allowed: array [answer_t] of boolean;
  probe_seen: boolean;
  probe_fence_counted: boolean;
  probe_pl1: pl1_t;
  probe_child: pl2_t;
  probe_hash: boolean;
  probe_trie: trie_match_t;
  probe_trie_result: result_t;
  probe_best: answer_t;

  -- Update engine
  engine_state: engine_state_t;
  next_visible: boolean;
  write_parity: boolean;
  place: place_t;
  need_pl1: boolean;
  need_pl2: boolean;
  need_result: boolean;
  new_pl1: pl1_t;
  new_pl2: pl2_t;
  new_result: result_t;
  steps: array [step_index_t] of step_t;
  step_count: step_count_t;
  step_next: step_count_t;
  pending: boolean;
  pending_write: write_t;
  frees: array [free_index_t] of block_ref_t;
  free_count: free_count_t;

  -- Slot write on its way to the macros of a latency-3 RAM
  requested: boolean;
  requested_write: write_t;

  -- Command fence and hold-back queue
  fence_reached: boolean;
  held: array [held_index_t] of held_t;
  held_count: held_count_t;

-- Table answers

function answer_code(prefix: prefix_t; nh: version_t): answer_t;
begin
  switch prefix
  case PREFIX_8: return 1 + nh;
  case PREFIX_20: return 3 + nh;
  case PREFIX_24: return 5 + nh;
  else return 7 + nh;
  endswitch;
end;

function long_prefix(key: key_t): prefix_t;
begin
  if key = KEY_L then
    return PREFIX_29L;
  else
    return PREFIX_29X;
  endif;
end;

function table_answer(table: table_t; key: key_t): answer_t;
begin
  if table.present[long_prefix(key)] then
    return answer_code(long_prefix(key), table.nh[long_prefix(key)]);
  elsif table.present[PREFIX_24] then
    return answer_code(PREFIX_24, table.nh[PREFIX_24]);
  elsif table.present[PREFIX_20] then
    return answer_code(PREFIX_20, table.nh[PREFIX_20]);
  elsif table.present[PREFIX_8] then
    return answer_code(PREFIX_8, table.nh[PREFIX_8]);
  else
    return 0;
  endif;
end;

function long_count(table: table_t): count_t;
var total: count_t;
begin
  total := 0;
  if table.present[PREFIX_29L] then total := total + 1; endif;
  if table.present[PREFIX_29X] then total := total + 1; endif;
  return total;
end;

function needs_pl1(table: table_t): boolean;
begin
  return table.present[PREFIX_20] | table.present[PREFIX_24] | long_count(table) > 0;
end;

function needs_pl1_bucket(table: table_t): boolean;
begin
  return table.present[PREFIX_20] | long_count(table) > 0;
end;

-- Words

function absent_word(): word_t;
var word: word_t;
begin
  undefine word;
  word.valid := false;
  return word;
end;

function pl1_word(table: table_t; child: pl2_t; result: result_t): word_t;
var word: word_t;
begin
  undefine word;
  word.int_bit := table.present[PREFIX_20];
  word.ext_bit := table.present[PREFIX_24];
  word.hash_bit := long_count(table) > 0;
  if word.ext_bit then
    word.child := child;
  endif;
  if needs_pl1_bucket(table) then
    word.result := result;
  endif;
  return word;
end;

function pl1_bucket(table: table_t): word_t;
var word: word_t;
begin
  undefine word;
  word.has_nh := table.present[PREFIX_20];
  if word.has_nh then
    word.nh := table.nh[PREFIX_20];
  endif;
  word.count := long_count(table);
  return word;
end;

function pl2_word(result: result_t): word_t;
var word: word_t;
begin
  undefine word;
  word.int_bit := true;
  word.result := result;
  return word;
end;

function pl2_bucket(table: table_t): word_t;
var word: word_t;
begin
  undefine word;
  word.has_nh := true;
  word.nh := table.nh[PREFIX_24];
  word.count := 0;
  return word;
end;

function bank_word(key: key_t; nh: version_t): word_t;
var word: word_t;
begin
  undefine word;
  word.valid := true;
  word.entry := key;
  word.nh := nh;
  return word;
end;

-- Engine helpers

procedure add_step(target: target_t; word: word_t);
begin
  steps[step_count].target := target;
  undefine steps[step_count].pl1;
  undefine steps[step_count].pl2;
  undefine steps[step_count].result;
  steps[step_count].word := word;
  steps[step_count].publish := false;
  step_count := step_count + 1;
end;

procedure add_pl1_step(block: pl1_t; word: word_t);
begin
  add_step(TARGET_PL1, word);
  steps[step_count - 1].pl1 := block;
end;

procedure add_result_step(block: result_t; word: word_t);
begin
  add_step(TARGET_RESULT, word);
  steps[step_count - 1].result := block;
end;

procedure free_pl1(block: pl1_t);
begin
  undefine frees[free_count];
  frees[free_count].ram := RAM_PL1;
  frees[free_count].pl1 := block;
  free_count := free_count + 1;
end;

procedure free_pl2(block: pl2_t);
begin
  undefine frees[free_count];
  frees[free_count].ram := RAM_PL2;
  frees[free_count].pl2 := block;
  free_count := free_count + 1;
end;

procedure free_result(block: result_t);
begin
  undefine frees[free_count];
  frees[free_count].ram := RAM_RESULT;
  frees[free_count].result := block;
  free_count := free_count + 1;
end;

procedure set_block_state(block: block_ref_t; state: block_state_t);
begin
  switch block.ram
  case RAM_PL1: pl1_state[block.pl1] := state;
  case RAM_PL2: pl2_state[block.pl2] := state;
  case RAM_RESULT: result_state[block.result] := state;
  endswitch;
end;

-- Released blocks carry free-list links, so their old contents are gone
procedure release_block(block: block_ref_t);
begin
  set_block_state(block, BLOCK_FREE);
  switch block.ram
  case RAM_PL1: undefine pl1_ram[block.pl1];
  case RAM_PL2: undefine pl2_ram[block.pl2];
  case RAM_RESULT: undefine result_ram[block.result];
  endswitch;
end;

function readable(state: block_state_t): boolean;
begin
  return state = BLOCK_LIVE | state = BLOCK_UNLINKED | state = BLOCK_HELD;
end;

function probe_in_pipe(): boolean;
begin
  return probe_active & !probe_retired;
end;

procedure clear_command();
begin
  undefine place;
  undefine need_pl1;
  undefine need_pl2;
  undefine need_result;
  undefine new_pl1;
  undefine new_pl2;
  undefine new_result;
  undefine steps;
  undefine step_count;
  undefine step_next;
  undefine frees;
  undefine free_count;
end;

procedure clear_probe();
begin
  probe_active := false;
  undefine probe_retired;
  undefine probe_key;
  undefine probe_stage;
  undefine probe_slot;
  undefine probe_ready;
  undefine probe_allowed;
  undefine probe_seen;
  undefine probe_fence_counted;
  undefine probe_pl1;
  undefine probe_child;
  undefine probe_hash;
  undefine probe_trie;
  undefine probe_trie_result;
  undefine probe_best;
end;

-- The command in flight changes table_next, so its answer becomes allowed
procedure allow_next();
begin
  if probe_in_pipe() & !isundefined(probe_key) then
    probe_allowed[table_answer(table_next, probe_key)] := true;
  endif;
end;

procedure start_command(next: table_t; pl1: boolean; pl2: boolean; result: boolean);
begin
  table_next := next;
  need_pl1 := pl1;
  need_pl2 := pl2;
  need_result := result;
  step_count := 0;
  step_next := 0;
  free_count := 0;
  engine_state := ENGINE_ALLOC;
end;

-- Tracked lookup reads, each in the stage where it reaches the macros.
-- Answer codes grow with the prefix length, so the resolver's longest match
-- is the largest code seen.

procedure probe_candidate(code: answer_t);
begin
  if code > probe_best then
    probe_best := code;
  endif;
end;

procedure probe_bank_word(word: word_t);
begin
  if word.valid then
    if word.entry = probe_key then
      probe_candidate(answer_code(long_prefix(probe_key), word.nh));
    endif;
  endif;
end;

procedure probe_read();
var word: word_t;
begin
  if probe_stage = MACRO_STAGE_SEGMENT then
    probe_best := 0;
    if segment.valid then
      probe_candidate(answer_code(PREFIX_8, segment.nh));
    endif;
    if root.valid then
      probe_pl1 := root.pl1;
    endif;
  endif;

  if probe_stage = MACRO_STAGE_PL1 then
    probe_hash := false;
    if !isundefined(probe_pl1) then
      assert readable(pl1_state[probe_pl1]) "PL1 node read after its block was reused";
      word := pl1_ram[probe_pl1];
      probe_hash := word.hash_bit;
      if word.int_bit then
        probe_trie := TRIE_20;
        probe_trie_result := word.result;
      endif;
      if word.ext_bit then
        probe_child := word.child;
      endif;
    endif;
    undefine probe_pl1;
  endif;

  if probe_stage = MACRO_STAGE_BANK then
    if probe_hash then
      probe_bank_word(bucket_shared);
      if probe_key = KEY_L then
        probe_bank_word(bucket_l);
      else
        probe_bank_word(bucket_x);
      endif;
    endif;
  endif;

  if probe_stage = MACRO_STAGE_PL2 then
    if !isundefined(probe_child) then
      assert readable(pl2_state[probe_child]) "PL2 node read after its block was reused";
      word := pl2_ram[probe_child];
      if word.int_bit then
        probe_trie := TRIE_24;
        probe_trie_result := word.result;
      endif;
    endif;
    undefine probe_child;
  endif;

  if probe_stage = STAGE_STASH then
    if probe_hash then
      probe_bank_word(stash);
    endif;
    undefine probe_hash;
  endif;

  if probe_stage = MACRO_STAGE_RESULT then
    if probe_trie != TRIE_NONE then
      assert readable(result_state[probe_trie_result]) "result bucket read after its block was reused";
      word := result_ram[probe_trie_result];
      assert word.has_nh "rank points past the bucket";
      if probe_trie = TRIE_24 then
        probe_candidate(answer_code(PREFIX_24, word.nh));
      else
        probe_candidate(answer_code(PREFIX_20, word.nh));
      endif;
    endif;
    undefine probe_trie;
    undefine probe_trie_result;
  endif;

  if probe_stage = STAGE_RESOLVE then
    assert probe_allowed[probe_best] "answer matches neither table around the command";
    undefine probe_best;
    undefine probe_allowed;
    undefine probe_key;
  endif;
end;

-- Update writes

function issue_stage(target: target_t): stage_t;
begin
  switch target
  case TARGET_SEGMENT, TARGET_ROOT: return STAGE_SEGMENT;
  case TARGET_PL1: return STAGE_PL1;
  case TARGET_PL2: return STAGE_PL2;
  case TARGET_RESULT: return STAGE_RESULT;
  case TARGET_STASH: return STAGE_STASH;
  else return STAGE_BANK;
  endswitch;
end;

function macro_stage(target: target_t): stage_t;
begin
  switch target
  case TARGET_SEGMENT, TARGET_ROOT: return MACRO_STAGE_SEGMENT;
  case TARGET_PL1: return MACRO_STAGE_PL1;
  case TARGET_PL2: return MACRO_STAGE_PL2;
  case TARGET_RESULT: return MACRO_STAGE_RESULT;
  case TARGET_STASH: return STAGE_STASH;
  else return MACRO_STAGE_BANK;
  endswitch;
end;

function slot_phase(target: target_t): phase_t;
begin
  return (issue_stage(target) + 3) % 4;
end;

-- The stash is held in flops, so its write needs no slot
function taken_now(target: target_t): boolean;
begin
  return target = TARGET_STASH | slot_phase(target) = phase;
end;

function through_request(target: target_t): boolean;
begin
  return macro_stage(target) != issue_stage(target);
end;

-- A slot write takes its place among the lookup reads of its RAM when the
-- slot takes it, so a lookup sees the write from then on, even where it
-- reaches the macros one advance later
procedure take_write(write: write_t);
begin
  -- A lookup in its acceptance cycle has read nothing yet
  if probe_in_pipe() & probe_stage > 0 then
    if isundefined(probe_seen) then
      probe_seen := write.parity;
    else
      assert probe_seen = write.parity "lookup saw writes of two commands";
    endif;
  endif;
end;

procedure land_write(write: write_t);
var step: step_t;
begin
  step := write.step;
  if step.target != TARGET_STASH then
    assert !(probe_in_pipe() & probe_stage = macro_stage(step.target))
      "lookup and update slot on one RAM in one cycle";
  endif;

  switch step.target
  case TARGET_SEGMENT: segment := step.word;
  case TARGET_ROOT: root := step.word;
  case TARGET_PL1:
    assert pl1_state[step.pl1] = BLOCK_LIVE "write to a PL1 node that is not live";
    pl1_ram[step.pl1] := step.word;
  case TARGET_PL2:
    assert pl2_state[step.pl2] = BLOCK_LIVE "write to a PL2 node that is not live";
    pl2_ram[step.pl2] := step.word;
  case TARGET_RESULT:
    assert result_state[step.result] = BLOCK_LIVE "write to a bucket that is not live";
    result_ram[step.result] := step.word;
  case TARGET_BUCKET_SHARED: bucket_shared := step.word;
  case TARGET_BUCKET_L: bucket_l := step.word;
  case TARGET_BUCKET_X: bucket_x := step.word;
  case TARGET_STASH: stash := step.word;
  endswitch;

  -- New blocks become reachable with the publish write
  if step.publish then
    if !isundefined(write.pl1) then
      pl1_state[write.pl1] := BLOCK_LIVE;
    endif;
    if !isundefined(write.pl2) then
      pl2_state[write.pl2] := BLOCK_LIVE;
    endif;
    if !isundefined(write.result) then
      result_state[write.result] := BLOCK_LIVE;
    endif;
  endif;
end;

-- Commands, picked from what the table allows

function other_key(key: key_t): key_t;
begin
  if key = KEY_L then
    return KEY_X;
  else
    return KEY_L;
  endif;
end;

function place_possible(key: key_t; choice: place_t): boolean;
begin
  switch choice
  case PLACE_SHARED: return !bucket_shared.valid;
  case PLACE_OWN: return true;
  case PLACE_MOVE:
    return bucket_shared.valid & bucket_shared.entry = other_key(key);
  case PLACE_STASH: return !stash.valid;
  endswitch;
end;

function long_key_of(prefix: prefix_t): key_t;
begin
  if prefix = PREFIX_29L then
    return KEY_L;
  else
    return KEY_X;
  endif;
end;

rule "short insert"
  engine_state = ENGINE_IDLE & !table_base.present[PREFIX_8]
==>
var next: table_t;
begin
  next := table_base;
  next.present[PREFIX_8] := true;
  next.nh[PREFIX_8] := 0;
  start_command(next, false, false, false);
end;

rule "short delete"
  engine_state = ENGINE_IDLE & table_base.present[PREFIX_8]
==>
var next: table_t;
begin
  next := table_base;
  next.present[PREFIX_8] := false;
  undefine next.nh[PREFIX_8];
  start_command(next, false, false, false);
end;

ruleset prefix: prefix_t; kind: cmd_kind_t do
  rule "trie command"
    engine_state = ENGINE_IDLE & (prefix = PREFIX_20 | prefix = PREFIX_24)
    & table_base.present[prefix] = (kind != CMD_INSERT)
    & (kind = CMD_MODIFY -> prefix = PREFIX_20)
  ==>
  var next: table_t;
  begin
    next := table_base;
    switch kind
    case CMD_INSERT:
      next.present[prefix] := true;
      next.nh[prefix] := 0;
    case CMD_DELETE:
      next.present[prefix] := false;
      undefine next.nh[prefix];
    case CMD_MODIFY:
      next.nh[prefix] := 1 - next.nh[prefix];
    endswitch;

    if kind = CMD_MODIFY then
      start_command(next, false, false, false);
    elsif prefix = PREFIX_20 then
      start_command(next, needs_pl1(next) & !needs_pl1(table_base), false,
                    needs_pl1_bucket(next));
    else
      start_command(next, needs_pl1(next) & !needs_pl1(table_base),
                    kind = CMD_INSERT, kind = CMD_INSERT);
    endif;
  end;
end;

ruleset prefix: prefix_t; kind: cmd_kind_t; choice: place_t do
  rule "long command"
    engine_state = ENGINE_IDLE & (prefix = PREFIX_29L | prefix = PREFIX_29X)
    & table_base.present[prefix] = (kind != CMD_INSERT)
    & (kind = CMD_MODIFY -> prefix = PREFIX_29L)
    & (kind = CMD_INSERT -> place_possible(long_key_of(prefix), choice))
    & (kind != CMD_INSERT -> choice = PLACE_SHARED)
    & !(kind = CMD_INSERT & long_count(table_base) = 0 & choice = PLACE_MOVE)
  ==>
  var next: table_t;
  begin
    next := table_base;
    switch kind
    case CMD_INSERT:
      next.present[prefix] := true;
      next.nh[prefix] := 0;
    case CMD_DELETE:
      next.present[prefix] := false;
      undefine next.nh[prefix];
    case CMD_MODIFY:
      next.nh[prefix] := 1 - next.nh[prefix];
    endswitch;

    if kind = CMD_INSERT & long_count(table_base) = 0 then
      start_command(next, !needs_pl1(table_base), false, true);
    elsif kind = CMD_DELETE & long_count(next) = 0 then
      start_command(next, false, false, needs_pl1_bucket(next));
    else
      start_command(next, false, false, false);
    endif;
    place := choice;
  end;
end;

-- Allocation

ruleset block: pl1_t do
  rule "allocate PL1 node"
    engine_state = ENGINE_ALLOC & need_pl1 & pl1_state[block] = BLOCK_FREE
  ==>
  begin
    pl1_state[block] := BLOCK_PRIVATE;
    new_pl1 := block;
    need_pl1 := false;
  end;
end;

ruleset block: pl2_t do
  rule "allocate PL2 array"
    engine_state = ENGINE_ALLOC & need_pl2 & pl2_state[block] = BLOCK_FREE
  ==>
  begin
    pl2_state[block] := BLOCK_PRIVATE;
    new_pl2 := block;
    need_pl2 := false;
  end;
end;

ruleset block: result_t do
  rule "allocate bucket"
    engine_state = ENGINE_ALLOC & need_result & result_state[block] = BLOCK_FREE
  ==>
  begin
    result_state[block] := BLOCK_PRIVATE;
    new_result := block;
    need_result := false;
  end;
end;

-- No block and nothing held back, so the command answers no space
rule "allocation fails"
  engine_state = ENGINE_ALLOC & held_count = 0
  & ((need_pl1 & !exists b: pl1_t do pl1_state[b] = BLOCK_FREE endexists)
     | (need_pl2 & !exists b: pl2_t do pl2_state[b] = BLOCK_FREE endexists)
     | (need_result & !exists b: result_t do result_state[b] = BLOCK_FREE endexists))
==>
begin
  if !isundefined(new_pl1) then
    pl1_state[new_pl1] := BLOCK_FREE;
  endif;
  if !isundefined(new_pl2) then
    pl2_state[new_pl2] := BLOCK_FREE;
  endif;
  if !isundefined(new_result) then
    result_state[new_result] := BLOCK_FREE;
  endif;
  table_next := table_base;
  engine_state := ENGINE_COMPLETE;
end;

procedure add_bank_removal(key: key_t);
begin
  if bucket_shared.valid & bucket_shared.entry = key then
    add_step(TARGET_BUCKET_SHARED, absent_word());
  elsif key = KEY_L & bucket_l.valid then
    add_step(TARGET_BUCKET_L, absent_word());
  elsif key = KEY_X & bucket_x.valid then
    add_step(TARGET_BUCKET_X, absent_word());
  else
    add_step(TARGET_STASH, absent_word());
  endif;
end;

procedure add_bank_modify(key: key_t; nh: version_t);
begin
  if bucket_shared.valid & bucket_shared.entry = key then
    add_step(TARGET_BUCKET_SHARED, bank_word(key, nh));
  elsif key = KEY_L & bucket_l.valid then
    add_step(TARGET_BUCKET_L, bank_word(key, nh));
  elsif key = KEY_X & bucket_x.valid then
    add_step(TARGET_BUCKET_X, bank_word(key, nh));
  else
    add_step(TARGET_STASH, bank_word(key, nh));
  endif;
end;

-- A cuckoo move writes the moved entry into its other bucket before the
-- new entry overwrites its old place
procedure add_bank_place(key: key_t);
begin
  switch place
  case PLACE_SHARED:
    add_step(TARGET_BUCKET_SHARED, bank_word(key, 0));
  case PLACE_OWN:
    if key = KEY_L then
      add_step(TARGET_BUCKET_L, bank_word(key, 0));
    else
      add_step(TARGET_BUCKET_X, bank_word(key, 0));
    endif;
  case PLACE_MOVE:
    if key = KEY_L then
      add_step(TARGET_BUCKET_X, bucket_shared);
    else
      add_step(TARGET_BUCKET_L, bucket_shared);
    endif;
    add_step(TARGET_BUCKET_SHARED, bank_word(key, 0));
  case PLACE_STASH:
    add_step(TARGET_STASH, bank_word(key, 0));
  endswitch;
end;

-- Plan the writes and fill the new blocks off to the side
procedure plan_writes();
var
  changed: prefix_t;
  node: pl1_t;
  child: pl2_t;
  old_word: word_t;
  node_bucket: result_t;
  new_root: word_t;
  key: key_t;
  publish: boolean;
begin
  for p: prefix_t do
    if table_next.present[p] != table_base.present[p] then
      changed := p;
    elsif table_next.present[p] & table_next.nh[p] != table_base.nh[p] then
      changed := p;
    endif;
  endfor;
  if changed = PREFIX_29L | changed = PREFIX_29X then
    key := long_key_of(changed);
  endif;

  -- Path as it stands
  undefine old_word;
  if root.valid then
    node := root.pl1;
    old_word := pl1_ram[node];
    if old_word.ext_bit then
      child := old_word.child;
    endif;
    if needs_pl1_bucket(table_base) then
      node_bucket := old_word.result;
    endif;
  endif;
  publish := false;

  if changed = PREFIX_8 then
    -- Expansion run over the one segment entry of the model
    if table_next.present[PREFIX_8] then
      add_step(TARGET_SEGMENT, absent_word());
      steps[0].word.valid := true;
      steps[0].word.nh := table_next.nh[PREFIX_8];
    else
      add_step(TARGET_SEGMENT, absent_word());
    endif;

  elsif table_next.present[changed] & table_base.present[changed] then
    -- Modify in place
    if changed = PREFIX_20 then
      add_result_step(node_bucket, pl1_bucket(table_next));
    elsif changed = PREFIX_24 then
      add_result_step(pl2_ram[child].result, pl2_bucket(table_next));
    else
      add_bank_modify(key, table_next.nh[changed]);
    endif;

  elsif changed = PREFIX_29L | changed = PREFIX_29X then
    if table_next.present[changed] & long_count(table_base) > 0 then
      -- Hash bit already set: bank entry, then count + 1
      add_bank_place(key);
      add_result_step(node_bucket, pl1_bucket(table_next));
    elsif table_next.present[changed] then
      -- Hash bit clear: new bucket and any dummy node, bank entry, publish
      if !isundefined(node_bucket) then
        free_result(node_bucket);
      endif;
      node_bucket := new_result;
      result_ram[new_result] := pl1_bucket(table_next);
      add_bank_place(key);
      publish := true;
    elsif long_count(table_next) > 0 then
      -- Another /29 remains: remove the entry, then count - 1
      add_bank_removal(key);
      add_result_step(node_bucket, pl1_bucket(table_next));
    else
      -- Last /29: publish without the hash bit, then remove the entry
      free_result(node_bucket);
      undefine node_bucket;
      if needs_pl1_bucket(table_next) then
        node_bucket := new_result;
        result_ram[new_result] := pl1_bucket(table_next);
      endif;
      publish := true;
    endif;

  elsif changed = PREFIX_20 then
    -- New bucket with or without the /20, then publish
    if !isundefined(node_bucket) then
      free_result(node_bucket);
    endif;
    undefine node_bucket;
    if needs_pl1_bucket(table_next) then
      node_bucket := new_result;
      result_ram[new_result] := pl1_bucket(table_next);
    endif;
    publish := true;

  elsif table_next.present[PREFIX_24] then
    -- New child array with its bucket, then publish the parent
    result_ram[new_result] := pl2_bucket(table_next);
    pl2_ram[new_pl2] := pl2_word(new_result);
    child := new_pl2;
    publish := true;

  else
    -- The child array empties, so the parent drops it
    free_result(pl2_ram[child].result);
    free_pl2(child);
    undefine child;
    publish := true;
  endif;

  if publish then
    if !isundefined(new_pl1) then
      node := new_pl1;
    endif;
    if !isundefined(new_pl1) | !needs_pl1(table_next) then
      new_root := absent_word();
      if needs_pl1(table_next) then
        new_root.valid := true;
        new_root.pl1 := node;
        pl1_ram[node] := pl1_word(table_next, child, node_bucket);
      else
        free_pl1(node);
      endif;
      add_step(TARGET_ROOT, new_root);
    else
      add_pl1_step(node, pl1_word(table_next, child, node_bucket));
    endif;
    steps[step_count - 1].publish := true;
  endif;

  -- The last /29 leaves the bank after the publish
  if (changed = PREFIX_29L | changed = PREFIX_29X)
     & !table_next.present[changed] & long_count(table_next) = 0 then
    add_bank_removal(key);
  endif;
end;

-- Blocks held back for the tracked lookup are released when it retires,
-- and any other block as soon as it is freed, which is the earliest the
-- other lookups allow

procedure release_held();
begin
  for i: held_index_t do
    if i < held_count then
      release_block(held[i].block);
    endif;
  endfor;
  undefine held;
  held_count := 0;
end;

-- One engine step per advancing cycle when the engine is not stalled. A
-- step runs on through the states until it has issued a write or must
-- wait, as the fastest engine would. A lookup accepted in this same cycle
-- is not counted by a fence or a free, because the accept count register
-- only includes it from the next cycle.
procedure engine_step(accepted_now: boolean);
var counted: boolean;
begin
  counted := probe_in_pipe() & !accepted_now;

  -- The plan reads the RAMs, so the write of the command before must have
  -- reached the macros
  if engine_state = ENGINE_ALLOC & !need_pl1 & !need_pl2 & !need_result & !pending
     & !requested then
    plan_writes();
    engine_state := ENGINE_FENCE;
  endif;

  -- The parity only has to differ from what the tracked lookup has seen
  if engine_state = ENGINE_FENCE & fence_reached & !pending then
    next_visible := true;
    allow_next();
    if probe_in_pipe() & !isundefined(probe_seen) then
      write_parity := !probe_seen;
    else
      write_parity := false;
    endif;
    engine_state := ENGINE_WRITE;
  endif;

  -- One visible write in flight at a time, in plan order
  if engine_state = ENGINE_WRITE & !pending & step_next < step_count then
    pending := true;
    undefine pending_write;
    pending_write.step := steps[step_next];
    pending_write.parity := write_parity;
    if steps[step_next].publish then
      if !isundefined(new_pl1) then
        pending_write.pl1 := new_pl1;
      endif;
      if !isundefined(new_pl2) then
        pending_write.pl2 := new_pl2;
      endif;
      if !isundefined(new_result) then
        pending_write.result := new_result;
      endif;
    endif;
    undefine steps[step_next];
    step_next := step_next + 1;
  endif;

  if engine_state = ENGINE_WRITE & step_next = step_count
     & (!pending | !FREE_AFTER_SLOT | free_count = 0) then
    for i: free_index_t do
      if i < free_count then
        set_block_state(frees[i], BLOCK_UNLINKED);
      endif;
    endfor;
    engine_state := ENGINE_FREE;
  endif;

  -- One free request per cycle
  if engine_state = ENGINE_FREE & free_count > 0 & held_count < HOLDBACK_DEPTH then
    free_count := free_count - 1;
    if counted then
      set_block_state(frees[free_count], BLOCK_HELD);
      held[held_count].block := frees[free_count];
      held_count := held_count + 1;
    else
      release_block(frees[free_count]);
    endif;
    undefine frees[free_count];
  endif;

  if engine_state = ENGINE_FREE & free_count = 0 & (!pending | !COMPLETE_AFTER_SLOT) then
    engine_state := ENGINE_COMPLETE;
  endif;

  -- Offering the completion records the fence count. Software takes it at
  -- once, which is the hardest case for a lookup sent right after it.
  if engine_state = ENGINE_COMPLETE then
    fence_reached := !counted;
    if counted then
      probe_fence_counted := true;
    endif;
    table_base := table_next;
    next_visible := false;
    clear_command();
    engine_state := ENGINE_IDLE;
  endif;
end;

-- Clock

ruleset ready: boolean; take: 0..2; go: boolean do
  -- A frozen cycle changes nothing but the output buffer, so freezes are
  -- only tried while the engine is idle and no write is on its way to a RAM
  rule "clock"
    (take = 0 | (advance & phase != SLOT_ACCEPT_PHASE & !probe_active))
    & (!go | advance)
    & (ready | (engine_state = ENGINE_IDLE & !pending & !requested))
  ==>
  begin
    if advance then
      if probe_in_pipe() then
        probe_read();
      endif;

      if take != 0 then
        clear_probe();
        probe_active := true;
        probe_retired := false;
        probe_key := (take = 1) ? KEY_L : KEY_X;
        probe_stage := 0;
        probe_ready := 0;
        for answer: answer_t do
          probe_allowed[answer] := false;
        endfor;
        probe_allowed[table_answer(table_base, probe_key)] := true;
        if next_visible then
          probe_allowed[table_answer(table_next, probe_key)] := true;
        endif;
        probe_fence_counted := false;
        probe_trie := TRIE_NONE;
      endif;

      -- The request register empties before the slot refills it
      if requested then
        land_write(requested_write);
        requested := false;
        undefine requested_write;
      endif;

      if pending then
        if taken_now(pending_write.step.target) then
          take_write(pending_write);
          if through_request(pending_write.step.target) then
            requested := true;
            requested_write := pending_write;
          else
            land_write(pending_write);
          endif;
          pending := false;
          undefine pending_write;
        endif;
      endif;

      if go then
        engine_step(take != 0);
      endif;

      -- The push stage goes into the output buffer, bubbles included
      assert buffer_count < 2 "output buffer overflow";
      if probe_in_pipe() then
        if probe_stage = STAGE_PUSH then
          probe_retired := true;
          probe_slot := buffer_count;
          undefine probe_stage;
          undefine probe_seen;
          undefine probe_fence_counted;
          fence_reached := true;
          release_held();
        else
          probe_stage := probe_stage + 1;
        endif;
      endif;
      buffer_count := buffer_count + 1;

      phase := (phase + 1) % 4;
    endif;

    -- Ready cycles from the acceptance cycle on
    if probe_active & ready then
      probe_ready := probe_ready + 1;
    endif;

    if ready then
      assert buffer_count > 0 "pop from an empty output buffer";
      if probe_active & probe_retired then
        if probe_slot = 0 then
          assert probe_ready = LATENCY_READY_CYCLES "latency not constant";
          clear_probe();
        else
          probe_slot := probe_slot - 1;
        endif;
      endif;
      buffer_count := buffer_count - 1;
    endif;

    assert buffer_count = (ready ? 1 : 2) "output buffer occupancy";
    advance := ready;
  end;
end;

startstate "reset"
begin
  advance := false;
  phase := 0;
  buffer_count := 2;

  undefine segment;
  segment.valid := false;
  undefine root;
  root.valid := false;
  undefine pl1_ram;
  undefine pl2_ram;
  undefine result_ram;
  undefine bucket_shared;
  bucket_shared.valid := false;
  undefine bucket_l;
  bucket_l.valid := false;
  undefine bucket_x;
  bucket_x.valid := false;
  undefine stash;
  stash.valid := false;
  for b: pl1_t do pl1_state[b] := BLOCK_FREE; endfor;
  for b: pl2_t do pl2_state[b] := BLOCK_FREE; endfor;
  for b: result_t do result_state[b] := BLOCK_FREE; endfor;

  for p: prefix_t do
    table_base.present[p] := false;
    undefine table_base.nh[p];
  endfor;
  table_next := table_base;

  clear_probe();

  engine_state := ENGINE_IDLE;
  next_visible := false;
  write_parity := false;
  clear_command();
  pending := false;
  undefine pending_write;
  requested := false;
  undefine requested_write;

  fence_reached := true;
  undefine held;
  held_count := 0;
end;
