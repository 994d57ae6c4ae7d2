-- Collar pipeline, cycle by cycle

const
  WORDS: 6;
  WINDOW: 4;
  SLIDE_WORDS: 2;
  ROW_WORDS: 2;
  ROWS: 3;
  QUEUE_DEPTH: 2;
  PASS_OPS: 2;
  STEAL_LIMIT: 2;
  WAIT_LIMIT: 4;
  HEAD_LIMIT: 3;
  STALL_LIMIT: 2;

  -- engine choices: reads and writes by window slot, then fence, abort, idle
  CHOICE_FENCE: 2 * WINDOW;
  CHOICE_ABORT: 2 * WINDOW + 1;
  CHOICE_IDLE: 2 * WINDOW + 2;

type
  word_t: 0..WORDS-1;
  slot_t: 0..WINDOW-1;
  row_t: 0..ROWS-1;
  spare_word_t: 0..ROW_WORDS-1;
  base_t: 0..WORDS-WINDOW;
  step_t: 0..WINDOW-1;
  credit_t: 0..QUEUE_DEPTH;
  pass_count_t: 0..PASS_OPS;
  function_choice_t: 0..2*WORDS;
  engine_choice_t: 0..CHOICE_IDLE;

  word_state_t: enum {IN_SERVICE, SAVING, REDIRECTED};
  op_kind_t: enum {OP_OPEN, OP_SLIDE, OP_CLOSE, OP_FENCE, OP_WRITE, OP_READ};
  port_op_t: enum {PORT_SAVE, PORT_RESTORE, PORT_WRITE, PORT_READ, PORT_FENCE};
  beat_t: enum {BEAT_NONE, BEAT_READ, BEAT_FENCE};
  engine_state_t: enum {ENG_IDLE, ENG_PASS, ENG_CHECK, ENG_ENDING, ENG_RESET};

  op_t: record
    kind: op_kind_t;
    addr: word_t;
  end;

  request_t: record
    valid: boolean;
    write: boolean;
    addr: word_t;
    wait: 0..WAIT_LIMIT;
  end;

  engine_t: record
    state: engine_state_t;
    base: base_t;
    sent: pass_count_t;
    rerun: boolean;
    credits: credit_t;
    reads: pass_count_t;
    fence: boolean;
  end;

var
  -- fresh flags: true when the copy equals the last functional write
  array_fresh: array [word_t] of boolean;
  spare_fresh: array [spare_word_t] of boolean;
  known: array [word_t] of boolean;

  -- collar
  word_state: array [word_t] of word_state_t;
  shadow: array [slot_t] of boolean;
  open: boolean;
  base: base_t;
  queue: array [0..QUEUE_DEPTH-1] of op_t;
  queue_count: 0..QUEUE_DEPTH;
  step: step_t;
  save_valid: boolean;
  save_addr: word_t;
  save_fresh: boolean;
  blocked: 0..STEAL_LIMIT;
  steal: boolean;
  beat: beat_t;
  credit_back: boolean;
  restoring: boolean;
  spare_enable: boolean;
  spare_row: row_t;

  -- controller and functional side
  controller_reset: boolean;
  reset_seen_next: boolean;
  engine: engine_t;
  request: request_t;

  -- bounded progress
  head_wait: 0..HEAD_LIMIT;
  stall: 0..STALL_LIMIT;

-- Helpers

function row_of(w: word_t): row_t;
begin
  return w / ROW_WORDS;
end;

function slot_of(w: word_t): slot_t;
begin
  return w % WINDOW;
end;

function spared(w: word_t): boolean;
begin
  return spare_enable & spare_row = row_of(w);
end;

function in_window(window_base: base_t; w: word_t): boolean;
begin
  return w >= window_base & w < window_base + WINDOW;
end;

procedure copy_flag(var target: boolean; source: boolean);
begin
  if isundefined(source) then
    undefine target;
  else
    target := source;
  end;
end;

procedure write_macro(w: word_t; value: boolean);
begin
  if spared(w) then
    spare_fresh[w % ROW_WORDS] := value;
  else
    array_fresh[w] := value;
  end;
end;

procedure check_read(w: word_t; value: boolean);
begin
  if known[w] then
    assert !isundefined(value) "functional read of undefined data";
    assert value "functional read returns stale data";
  end;
end;

-- Queue

procedure pop_queue();
begin
  for i: 0..QUEUE_DEPTH-2 do
    if i + 1 < queue_count then
      queue[i].kind := queue[i+1].kind;
      if isundefined(queue[i+1].addr) then
        undefine queue[i].addr;
      else
        queue[i].addr := queue[i+1].addr;
      end;
    end;
  end;
  undefine queue[queue_count-1];
  queue_count := queue_count - 1;
  undefine step;
end;

procedure push_queue(kind: op_kind_t; addr: word_t);
begin
  assert queue_count < QUEUE_DEPTH "collar queue overflow";
  assert engine.credits > 0 "op sent without credit";
  engine.credits := engine.credits - 1;
  queue[queue_count].kind := kind;
  if kind = OP_READ | kind = OP_WRITE then
    queue[queue_count].addr := addr;
  end;
  queue_count := queue_count + 1;
end;

procedure engine_clear();
begin
  undefine engine;
  engine.state := ENG_IDLE;
  engine.credits := QUEUE_DEPTH;
  engine.reads := 0;
  engine.fence := false;
end;

-- Test-side candidate

procedure find_candidate(var found: boolean; var kind: port_op_t; var addr: word_t;
                         var ready: boolean; var last: boolean);
var s: step_t;
begin
  found := false;
  ready := false;
  last := false;
  if restoring then
    for w: word_t do
      if !found & word_state[w] != IN_SERVICE then
        found := true;
        kind := PORT_RESTORE;
        addr := w;
      end;
    end;
  elsif queue_count > 0 then
    found := true;
    if isundefined(step) then
      s := 0;
    else
      s := step;
    end;
    switch queue[0].kind
    case OP_OPEN:
      kind := PORT_SAVE;
      addr := s;
      last := s = WINDOW - 1;
    case OP_SLIDE:
      assert open "SLIDE without a window";
      if s < SLIDE_WORDS then
        kind := PORT_RESTORE;
        addr := base + s;
      else
        assert base + WINDOW + SLIDE_WORDS <= WORDS "SLIDE past the end";
        kind := PORT_SAVE;
        addr := base + WINDOW + s - SLIDE_WORDS;
      end;
      last := s = 2 * SLIDE_WORDS - 1;
    case OP_CLOSE:
      assert open "CLOSE without a window";
      kind := PORT_RESTORE;
      addr := base + s;
      last := s = WINDOW - 1;
    case OP_FENCE:
      kind := PORT_FENCE;
      last := true;
    case OP_WRITE:
      kind := PORT_WRITE;
      addr := queue[0].addr;
      last := true;
    case OP_READ:
      kind := PORT_READ;
      addr := queue[0].addr;
      last := true;
    end;
  end;

  -- a restore waits for the save data of its word
  if found then
    ready := kind != PORT_RESTORE | word_state[addr] != SAVING;
  end;
end;

startstate "key-on"
begin
  for w: word_t do
    array_fresh[w] := true;
    known[w] := true;
    word_state[w] := IN_SERVICE;
  end;
  undefine spare_fresh;
  undefine shadow;
  open := false;
  undefine base;
  undefine queue;
  queue_count := 0;
  undefine step;
  save_valid := false;
  undefine save_addr;
  undefine save_fresh;
  blocked := 0;
  steal := false;
  beat := BEAT_NONE;
  credit_back := false;
  restoring := false;
  spare_enable := false;
  undefine spare_row;
  controller_reset := false;
  reset_seen_next := false;
  engine_clear();
  undefine request;
  request.valid := false;
  head_wait := 0;
  stall := 0;
end;

-- Choices that lead to the same next state are left out.
function choice_used(function_choice: function_choice_t; engine_choice: engine_choice_t): boolean;
begin
  if request.valid & function_choice > 0 then
    return false;
  end;
  if engine_choice = CHOICE_IDLE then
    return true;
  end;
  if controller_reset then
    return false;
  end;
  switch engine.state
  case ENG_IDLE:
    return engine_choice = 0;
  case ENG_PASS:
    return engine_choice >= 2 * WINDOW | engine.sent < PASS_OPS;
  case ENG_CHECK:
    return engine_choice <= ROWS | engine_choice = CHOICE_ABORT;
  else
    return false;
  end;
end;

-- One clock cycle

-- Every read below takes the value at the start of the cycle, so the
-- snapshots stand in for the registers and the macro's read port.
ruleset function_choice: function_choice_t; engine_choice: engine_choice_t do
rule "cycle"
  choice_used(function_choice, engine_choice)
==>
var
  old_state: array [word_t] of word_state_t;
  old_shadow: array [slot_t] of boolean;
  old_macro: array [word_t] of boolean;
  valid: boolean;
  write: boolean;
  addr: word_t;
  accept: boolean;
  found: boolean;
  kind: port_op_t;
  target: word_t;
  ready: boolean;
  last: boolean;
  issue: boolean;
  port_function: boolean;
  port_test: boolean;
  landed: boolean;
  next_beat: beat_t;
  next_credit: boolean;
  next_save_valid: boolean;
  next_save_addr: word_t;
  next_save_fresh: boolean;
  progress: boolean;
  waiting: boolean;
  fail_row: row_t;
begin
  for w: word_t do
    old_state[w] := word_state[w];
    if spared(w) then
      copy_flag(old_macro[w], spare_fresh[w % ROW_WORDS]);
    else
      copy_flag(old_macro[w], array_fresh[w]);
    end;
  end;
  for i: slot_t do
    copy_flag(old_shadow[i], shadow[i]);
  end;

  -- functional request
  if request.valid then
    valid := true;
    write := request.write;
    addr := request.addr;
  elsif function_choice > 0 then
    valid := true;
    write := function_choice > WORDS;
    addr := (function_choice - 1) % WORDS;
    request.valid := true;
    request.write := write;
    request.addr := addr;
    request.wait := 0;
  else
    valid := false;
  end;

  -- port choice
  find_candidate(found, kind, target, ready, last);
  accept := valid & !steal & old_state[addr] != SAVING;
  issue := found & ready & (kind = PORT_FENCE | !valid | steal);
  port_function := accept & old_state[addr] != REDIRECTED;
  port_test := issue & kind != PORT_FENCE;
  assert !(port_function & port_test) "functional and test share the macro port";

  cover "functional request waits for save data" valid & old_state[addr] = SAVING;
  cover "fence beside a functional access" issue & kind = PORT_FENCE & accept;
  cover "steal issues a save" issue & steal & kind = PORT_SAVE;
  cover "steal issues a restore" issue & steal & kind = PORT_RESTORE;
  cover "steal issues a test write" issue & steal & kind = PORT_WRITE;
  cover "own restore waits for save data" restoring & found & !ready;
  cover "restore into the spare row" issue & kind = PORT_RESTORE & spared(target);
  cover "functional request waits two cycles" accept & request.wait = 2;

  -- test-side issue
  next_beat := BEAT_NONE;
  next_credit := false;
  next_save_valid := false;
  if issue then
    switch kind
    case PORT_SAVE:
      if queue[0].kind = OP_OPEN & isundefined(step) then
        assert !open "OPEN over an open window";
        open := true;
        base := 0;
      end;
      assert old_state[target] = IN_SERVICE "save of a word already in the window";
      word_state[target] := SAVING;
      next_save_valid := true;
      next_save_addr := target;
      copy_flag(next_save_fresh, old_macro[target]);
    case PORT_RESTORE:
      assert old_state[target] != IN_SERVICE "restore of a word in service";
      write_macro(target, old_shadow[slot_of(target)]);
      undefine shadow[slot_of(target)];
      word_state[target] := IN_SERVICE;
    case PORT_WRITE:
      assert old_state[target] != IN_SERVICE "test op reaches a word in service";
      write_macro(target, false);
    case PORT_READ:
      assert old_state[target] != IN_SERVICE "test op reaches a word in service";
      next_beat := BEAT_READ;
    case PORT_FENCE:
      next_beat := BEAT_FENCE;
    end;
    if !restoring then
      if last then
        if queue[0].kind = OP_SLIDE then
          base := base + SLIDE_WORDS;
        elsif queue[0].kind = OP_CLOSE then
          open := false;
          undefine base;
        end;
        pop_queue();
        next_credit := true;
      elsif isundefined(step) then
        step := 1;
      else
        step := step + 1;
      end;
    end;
  end;

  -- functional access
  if accept then
    if old_state[addr] = REDIRECTED then
      cover "functional access to the shadow" true;
      if write then
        shadow[slot_of(addr)] := true;
      else
        check_read(addr, old_shadow[slot_of(addr)]);
      end;
    elsif !write then
      check_read(addr, old_macro[addr]);
    end;

    -- a write leaves every other copy of the word stale
    if write then
      known[addr] := true;
      write_macro(addr, old_state[addr] != REDIRECTED);
      if save_valid & save_addr = addr then
        save_fresh := false;
      end;
      if next_save_valid & next_save_addr = addr then
        next_save_fresh := false;
      end;
    end;

    request.valid := false;
    undefine request.write;
    undefine request.addr;
    undefine request.wait;
  elsif valid then
    assert request.wait < WAIT_LIMIT "functional request waits more than four cycles";
    request.wait := request.wait + 1;
  end;

  -- save data from the last cycle
  landed := save_valid;
  if save_valid then
    assert word_state[save_addr] = SAVING "save data for a word not being saved";
    assert isundefined(shadow[slot_of(save_addr)]) "shadow entry still in use";
    copy_flag(shadow[slot_of(save_addr)], save_fresh);
    word_state[save_addr] := REDIRECTED;
  end;
  save_valid := next_save_valid;
  if next_save_valid then
    save_addr := next_save_addr;
    copy_flag(save_fresh, next_save_fresh);
  else
    undefine save_addr;
    undefine save_fresh;
  end;

  -- own restore done
  if restoring & !found then
    restoring := false;
    open := false;
    undefine base;
  end;

  -- steal decision
  if found & ready & kind != PORT_FENCE & valid & !steal then
    if blocked + 1 >= STEAL_LIMIT then
      blocked := 0;
      steal := true;
    else
      blocked := blocked + 1;
      steal := false;
    end;
  else
    blocked := 0;
    steal := false;
  end;

  -- engine
  progress := issue | landed | beat != BEAT_NONE | credit_back;
  waiting := false;
  if !controller_reset then
    if engine.state = ENG_RESET then
      assert !credit_back & beat = BEAT_NONE "return while the controller resynchronizes";
    else
      if credit_back then
        assert engine.credits < QUEUE_DEPTH "credit overflow";
        engine.credits := engine.credits + 1;
      end;
      switch beat
      case BEAT_READ:
        assert engine.reads > 0 "unexpected read beat";
        engine.reads := engine.reads - 1;
      case BEAT_FENCE:
        assert engine.fence "unexpected fence beat";
        engine.fence := false;
      case BEAT_NONE:
      end;
    end;

    switch engine.state
    case ENG_RESET:
      if restoring then
        waiting := true;
      else
        engine_clear();
      end;

    case ENG_IDLE:
      if engine_choice != CHOICE_IDLE & engine.credits > 0 then
        push_queue(OP_OPEN, 0);
        engine.state := ENG_PASS;
        engine.base := 0;
        engine.sent := 0;
        engine.rerun := false;
      end;

    case ENG_PASS:
      if engine.credits > 0 then
        if engine_choice < 2 * WINDOW then
          if engine.sent < PASS_OPS then
            if engine_choice >= WINDOW then
              push_queue(OP_WRITE, engine.base + engine_choice - WINDOW);
            else
              push_queue(OP_READ, engine.base + engine_choice);
              engine.reads := engine.reads + 1;
            end;
            engine.sent := engine.sent + 1;
          end;
        elsif engine_choice = CHOICE_FENCE then
          push_queue(OP_FENCE, 0);
          engine.fence := true;
          engine.state := ENG_CHECK;
          undefine engine.sent;
        elsif engine_choice = CHOICE_ABORT then
          cover "abort with test ops queued" queue_count > 0;
          push_queue(OP_CLOSE, 0);
          engine.state := ENG_ENDING;
          undefine engine.base;
          undefine engine.sent;
          undefine engine.rerun;
        end;
      end;

    case ENG_CHECK:
      if engine_choice = CHOICE_ABORT then
        if engine.credits > 0 then
          push_queue(OP_CLOSE, 0);
          engine.state := ENG_ENDING;
          undefine engine.base;
          undefine engine.rerun;
        end;
      elsif engine.reads > 0 | engine.fence then
        waiting := true;
      elsif engine_choice < ROWS then
        -- fail in one row, repaired when the spare row is free
        fail_row := engine_choice;
        if !engine.rerun & !spare_enable & in_window(engine.base, fail_row * ROW_WORDS) then
          cover "soft repair in the second window" engine.base > 0;
          for j: spare_word_t do
            assert word_state[fail_row * ROW_WORDS + j] != IN_SERVICE "repair of a row in service";
            undefine array_fresh[fail_row * ROW_WORDS + j];
            spare_fresh[j] := false;
          end;
          spare_enable := true;
          spare_row := fail_row;
          engine.state := ENG_PASS;
          engine.sent := 0;
          engine.rerun := true;
        end;
      elsif engine_choice != CHOICE_IDLE & engine.credits > 0 then
        if engine.base + WINDOW < WORDS then
          push_queue(OP_SLIDE, 0);
          engine.base := engine.base + SLIDE_WORDS;
          engine.state := ENG_PASS;
          engine.sent := 0;
          engine.rerun := false;
        else
          push_queue(OP_CLOSE, 0);
          engine.state := ENG_ENDING;
          undefine engine.base;
          undefine engine.rerun;
        end;
      end;

    case ENG_ENDING:
      if engine.reads = 0 & !engine.fence then
        engine.state := ENG_IDLE;
      else
        waiting := true;
      end;
    end;
  end;
  beat := next_beat;
  credit_back := next_credit;

  -- The collar registers the controller's isolation, so it flushes its queue and starts its
  -- restore one cycle late. A head op issued meanwhile returns into reset stages.
  if reset_seen_next then
    reset_seen_next := false;
    undefine queue;
    queue_count := 0;
    undefine step;
    beat := BEAT_NONE;
    credit_back := false;
    restoring := open;
  end;

  -- bounded progress
  if found & !issue then
    assert head_wait < HEAD_LIMIT "queued op waits too long";
    head_wait := head_wait + 1;
  else
    head_wait := 0;
  end;
  if waiting & !progress then
    assert stall < STALL_LIMIT "engine waits without progress";
    stall := stall + 1;
  else
    stall := 0;
  end;
end;
end;

-- Controller reset alone

rule "rst_ni asserts"
  !controller_reset
==>
begin
  controller_reset := true;
  reset_seen_next := true;
  undefine engine;
  engine.state := ENG_RESET;
  beat := BEAT_NONE;
  credit_back := false;
  stall := 0;
end;

rule "rst_ni releases"
  controller_reset & !reset_seen_next
==>
begin
  controller_reset := false;
end;

-- Properties

invariant "window words only while a window is open"
  forall w: word_t do
    word_state[w] != IN_SERVICE -> open
  end;

invariant "idle fields undefined"
  (request.valid | isundefined(request.addr))
  & (save_valid | isundefined(save_addr));
