-- Collar window protocol at message level

const
  WORDS: 6;
  WINDOW: 4;
  SLIDE_WORDS: 2;
  ROW_WORDS: 2;
  ROWS: 3;
  QUEUE_DEPTH: 2;
  -- One test op per pass keeps the run under make model's limit. The pipeline model takes two.
  PASS_OPS: 1;
  RETURN_DEPTH: PASS_OPS + 1 + QUEUE_DEPTH;

type
  word_t: 0..WORDS-1;
  slot_t: 0..WINDOW-1;
  row_t: 0..ROWS-1;
  spare_word_t: 0..ROW_WORDS-1;
  base_t: 0..WORDS-WINDOW;
  step_t: 0..WINDOW-1;
  credit_t: 0..QUEUE_DEPTH;
  pass_count_t: 0..PASS_OPS;

  word_state_t: enum {IN_SERVICE, SAVING, REDIRECTED};
  op_kind_t: enum {OP_OPEN, OP_SLIDE, OP_CLOSE, OP_FENCE, OP_WRITE, OP_READ};
  beat_t: enum {BEAT_CREDIT, BEAT_READ, BEAT_FENCE};
  engine_state_t: enum {ENG_IDLE, ENG_PASS, ENG_CHECK, ENG_REPAIR, ENG_ENDING, ENG_RESET};

  op_t: record
    kind: op_kind_t;
    addr: word_t;
  end;

  collar_t: record
    in_reset: boolean;
    loaded: boolean;
    restoring: boolean;
    open: boolean;
    base: base_t;
    step: step_t;
    state: array [word_t] of word_state_t;
    shadow: array [slot_t] of boolean;
    in_flight: array [word_t] of boolean;
    spare_enable: boolean;
    spare_row: row_t;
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

  collar: collar_t;
  engine: engine_t;
  controller_reset: boolean;
  reset_unseen: boolean;

  -- request stages and collar queue, response stages
  request: array [0..QUEUE_DEPTH-1] of op_t;
  request_count: 0..QUEUE_DEPTH;
  response: array [0..RETURN_DEPTH-1] of beat_t;
  response_count: 0..RETURN_DEPTH;

  -- spare-row update on its way through the repair chain
  update_valid: boolean;
  update_row: row_t;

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
  return collar.spare_enable & collar.spare_row = row_of(w);
end;

function in_window(base: base_t; w: word_t): boolean;
begin
  return w >= base & w < base + WINDOW;
end;

procedure copy_flag(var target: boolean; source: boolean);
begin
  if isundefined(source) then
    undefine target;
  else
    target := source;
  end;
end;

procedure read_macro(var target: boolean; w: word_t);
begin
  if spared(w) then
    copy_flag(target, spare_fresh[w % ROW_WORDS]);
  else
    copy_flag(target, array_fresh[w]);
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

-- Channels

procedure send(kind: op_kind_t; addr: word_t);
begin
  assert request_count < QUEUE_DEPTH "request channel overflow";
  request[request_count].kind := kind;
  if kind = OP_READ | kind = OP_WRITE then
    request[request_count].addr := addr;
  end;
  request_count := request_count + 1;
end;

procedure send_counted(kind: op_kind_t; addr: word_t);
begin
  assert engine.credits > 0 "op sent without credit";
  engine.credits := engine.credits - 1;
  send(kind, addr);
end;

procedure pop_request();
begin
  for i: 0..QUEUE_DEPTH-2 do
    if i + 1 < request_count then
      request[i].kind := request[i+1].kind;
      if isundefined(request[i+1].addr) then
        undefine request[i].addr;
      else
        request[i].addr := request[i+1].addr;
      end;
    end;
  end;
  undefine request[request_count-1];
  request_count := request_count - 1;
end;

procedure give_back(beat: beat_t);
begin
  assert response_count < RETURN_DEPTH "return channel overflow";
  response[response_count] := beat;
  response_count := response_count + 1;
end;

procedure pop_response();
begin
  for i: 0..RETURN_DEPTH-2 do
    if i + 1 < response_count then
      response[i] := response[i+1];
    end;
  end;
  undefine response[response_count-1];
  response_count := response_count - 1;
end;

procedure retire_op();
begin
  pop_request();
  undefine collar.step;
  give_back(BEAT_CREDIT);
end;

-- Collar actions

procedure save_word(w: word_t);
begin
  assert collar.state[w] = IN_SERVICE "save of a word already in the window";
  collar.state[w] := SAVING;
  read_macro(collar.in_flight[w], w);
end;

procedure restore_word(w: word_t);
begin
  assert collar.state[w] = REDIRECTED "restore of a word not redirected";
  write_macro(w, collar.shadow[slot_of(w)]);
  undefine collar.shadow[slot_of(w)];
  collar.state[w] := IN_SERVICE;
end;

procedure next_step(last: step_t);
begin
  if collar.step = last then
    retire_op();
  else
    collar.step := collar.step + 1;
  end;
end;

procedure engine_clear();
begin
  undefine engine;
  engine.state := ENG_IDLE;
  engine.credits := QUEUE_DEPTH;
  engine.reads := 0;
  engine.fence := false;
end;

procedure collar_clear();
begin
  undefine collar;
  collar.in_reset := false;
  collar.loaded := true;
  collar.restoring := false;
  collar.open := false;
  collar.spare_enable := false;
  for w: word_t do
    collar.state[w] := IN_SERVICE;
  end;
end;

startstate "key-on"
begin
  for w: word_t do
    array_fresh[w] := true;
    known[w] := true;
  end;
  undefine spare_fresh;
  collar_clear();
  engine_clear();
  controller_reset := false;
  reset_unseen := false;
  undefine request;
  request_count := 0;
  undefine response;
  response_count := 0;
  update_valid := false;
  undefine update_row;
end;

-- Functional side, one access per step

ruleset w: word_t do

  rule "functional read"
    !collar.in_reset & collar.loaded & collar.state[w] != SAVING
  ==>
  var value: boolean;
  begin
    cover "functional read of a repaired row" spared(w) & collar.state[w] = IN_SERVICE & known[w];
    if collar.state[w] = REDIRECTED then
      cover "functional read from the shadow" known[w];
      copy_flag(value, collar.shadow[slot_of(w)]);
    else
      read_macro(value, w);
    end;
    check_read(w, value);
  end;

  -- a write leaves every other copy of the word stale
  rule "functional write"
    !collar.in_reset & collar.loaded & collar.state[w] != SAVING
  ==>
  begin
    known[w] := true;
    if !isundefined(collar.in_flight[w]) then
      collar.in_flight[w] := false;
    end;
    if collar.state[w] = REDIRECTED then
      collar.shadow[slot_of(w)] := true;
      write_macro(w, false);
    else
      write_macro(w, true);
    end;
  end;

end;

-- Collar queue head

-- A restore waits for the save data of its word, because the shadow entry
-- is empty until that data lands.
function head_ready(): boolean;
var step: step_t;
begin
  if request[0].kind != OP_SLIDE & request[0].kind != OP_CLOSE then
    return true;
  end;
  if isundefined(collar.step) then
    step := 0;
  else
    step := collar.step;
  end;
  if request[0].kind = OP_SLIDE & step >= SLIDE_WORDS then
    return true;
  end;
  return !collar.open | collar.state[collar.base + step] != SAVING;
end;

rule "collar issues head op"
  !collar.in_reset & !collar.restoring & request_count > 0 & head_ready()
==>
begin
  alias head: request[0] do
  switch head.kind

  case OP_WRITE:
    assert collar.state[head.addr] != IN_SERVICE "test op reaches a word in service";
    write_macro(head.addr, false);
    retire_op();

  case OP_READ:
    assert collar.state[head.addr] != IN_SERVICE "test op reaches a word in service";
    retire_op();
    give_back(BEAT_READ);

  case OP_FENCE:
    retire_op();
    give_back(BEAT_FENCE);

  case OP_OPEN:
    if isundefined(collar.step) then
      assert !collar.open "OPEN over an open window";
      collar.open := true;
      collar.base := 0;
      collar.step := 0;
    end;
    save_word(collar.base + collar.step);
    next_step(WINDOW-1);

  case OP_SLIDE:
    if isundefined(collar.step) then
      assert collar.open "SLIDE without a window";
      assert collar.base + WINDOW + SLIDE_WORDS <= WORDS "SLIDE past the end";
      collar.step := 0;
    end;
    if collar.step < SLIDE_WORDS then
      restore_word(collar.base + collar.step);
    else
      save_word(collar.base + WINDOW + collar.step - SLIDE_WORDS);
    end;
    if collar.step = 2 * SLIDE_WORDS - 1 then
      collar.base := collar.base + SLIDE_WORDS;
    end;
    next_step(2 * SLIDE_WORDS - 1);

  case OP_CLOSE:
    if isundefined(collar.step) then
      assert collar.open "CLOSE without a window";
      collar.step := 0;
    end;
    restore_word(collar.base + collar.step);
    if collar.step = WINDOW - 1 then
      collar.open := false;
      undefine collar.base;
    end;
    next_step(WINDOW-1);

  end;
  end;
end;

ruleset w: word_t do
  rule "save data returns"
    !isundefined(collar.in_flight[w])
  ==>
  begin
    assert collar.state[w] = SAVING "save data for a word not being saved";
    copy_flag(collar.shadow[slot_of(w)], collar.in_flight[w]);
    undefine collar.in_flight[w];
    collar.state[w] := REDIRECTED;
  end;
end;

-- Own restore after a controller reset

rule "collar restores on its own"
  !collar.in_reset & collar.restoring
==>
var done: boolean;
begin
  done := true;
  cover "own restore waits for save data"
    exists w: word_t do collar.state[w] = SAVING end;
  for w: word_t do
    if done & collar.state[w] = REDIRECTED then
      restore_word(w);
      done := false;
    elsif done & collar.state[w] = SAVING then
      done := false;
    end;
  end;
  if done then
    collar.restoring := false;
    collar.open := false;
    undefine collar.base;
  end;
end;

-- Soft repair update

rule "repair update lands"
  update_valid & !collar.in_reset & collar.loaded
==>
begin
  for j: spare_word_t do
    assert collar.state[update_row * ROW_WORDS + j] != IN_SERVICE "repair of a row in service";
    undefine array_fresh[update_row * ROW_WORDS + j];
    spare_fresh[j] := false;
  end;
  collar.spare_enable := true;
  collar.spare_row := update_row;
  update_valid := false;
  undefine update_row;
end;

-- A collar that lost its repair to mem_rst_ni takes only a boot load,
-- because the row a pending update names is no longer redirected.
rule "repair update dropped"
  update_valid & (collar.in_reset | !collar.loaded)
==>
begin
  cover "spare-row update dropped after mem_rst_ni" true;
  update_valid := false;
  undefine update_row;
end;

-- Engine

rule "run starts"
  engine.state = ENG_IDLE & collar.loaded
  & engine.credits > 0
==>
begin
  send_counted(OP_OPEN, 0);
  engine.state := ENG_PASS;
  engine.base := 0;
  engine.sent := 0;
  engine.rerun := false;
end;

ruleset w: word_t; write: boolean do
  rule "test op"
    engine.state = ENG_PASS & engine.sent < PASS_OPS & in_window(engine.base, w)
    & engine.credits > 0
  ==>
  begin
    if write then
      send_counted(OP_WRITE, w);
    else
      send_counted(OP_READ, w);
      engine.reads := engine.reads + 1;
    end;
    engine.sent := engine.sent + 1;
  end;
end;

rule "fence"
  engine.state = ENG_PASS & engine.credits > 0
==>
begin
  send_counted(OP_FENCE, 0);
  engine.fence := true;
  engine.state := ENG_CHECK;
  undefine engine.sent;
end;

rule "window passes"
  engine.state = ENG_CHECK & engine.reads = 0 & !engine.fence
  & engine.credits > 0
==>
begin
  if engine.base + WINDOW < WORDS then
    send_counted(OP_SLIDE, 0);
    engine.base := engine.base + SLIDE_WORDS;
    engine.state := ENG_PASS;
    engine.sent := 0;
    engine.rerun := false;
  else
    send_counted(OP_CLOSE, 0);
    engine.state := ENG_ENDING;
    undefine engine.base;
    undefine engine.rerun;
  end;
end;

ruleset r: row_t do
  rule "window fails, spare row requested"
    engine.state = ENG_CHECK & engine.reads = 0 & !engine.fence & !engine.rerun
    & in_window(engine.base, r * ROW_WORDS) & !collar.spare_enable & !update_valid
  ==>
  begin
    update_valid := true;
    update_row := r;
    engine.state := ENG_REPAIR;
  end;
end;

rule "spare row in place"
  engine.state = ENG_REPAIR & !update_valid
==>
begin
  cover "rerun in the second window" engine.base > 0;
  engine.state := ENG_PASS;
  engine.sent := 0;
  engine.rerun := true;
end;

-- An abort waits for a spare-row update already under way, so the close
-- cannot put the row back in service before it is remapped.
rule "abort"
  (engine.state = ENG_PASS | engine.state = ENG_CHECK
   | engine.state = ENG_REPAIR & !update_valid)
  & engine.credits > 0
==>
begin
  cover "abort with test ops queued" request_count > 0;
  send_counted(OP_CLOSE, 0);
  engine.state := ENG_ENDING;
  undefine engine.base;
  undefine engine.sent;
  undefine engine.rerun;
end;

rule "run ends"
  engine.state = ENG_ENDING & engine.reads = 0 & !engine.fence
==>
begin
  engine.state := ENG_IDLE;
end;

rule "engine takes return"
  !controller_reset & response_count > 0
==>
begin
  assert engine.state != ENG_RESET "return while the controller resynchronizes";
  switch response[0]
  case BEAT_CREDIT:
    assert engine.credits < QUEUE_DEPTH "credit overflow";
    engine.credits := engine.credits + 1;
  case BEAT_READ:
    assert engine.reads > 0 "unexpected read beat";
    engine.reads := engine.reads - 1;
  case BEAT_FENCE:
    assert engine.fence "unexpected fence beat";
    engine.fence := false;
  end;
  pop_response();
end;

rule "controller resynchronizes"
  engine.state = ENG_RESET & !controller_reset & !collar.in_reset & !collar.restoring
==>
begin
  engine_clear();
end;

-- Core resets, each alone

-- Either reset clears the stages both ways and the collar queue, so no
-- stale op, beat or credit outlives it. The controller sees mem_rst_ni and
-- ends the run at once.
procedure run_aborted();
begin
  undefine engine;
  engine.state := ENG_RESET;
  undefine request;
  request_count := 0;
  undefine response;
  response_count := 0;
  undefine collar.step;
end;

-- The controller's reset drops the returns in flight at once. The collar sees the reset
-- through a register of its own, so it may still issue queued ops until it flushes its queue
-- and starts its restore, and their returns are dropped.
rule "rst_ni asserts"
  !controller_reset & !collar.in_reset
==>
begin
  cover "rst_ni during a slide" request_count > 0 & request[0].kind = OP_SLIDE & !isundefined(collar.step);
  controller_reset := true;
  reset_unseen := true;
  undefine engine;
  engine.state := ENG_RESET;
  undefine response;
  response_count := 0;
  update_valid := false;
  undefine update_row;
end;

rule "collar sees the controller reset"
  reset_unseen
==>
begin
  cover "collar issued between the reset and its flush" response_count > 0;
  reset_unseen := false;
  run_aborted();
  collar.restoring := collar.open;
end;

rule "rst_ni releases"
  controller_reset & !reset_unseen
==>
begin
  controller_reset := false;
end;

rule "mem_rst_ni asserts"
  !controller_reset & !collar.in_reset
==>
begin
  collar_clear();
  collar.in_reset := true;
  collar.loaded := false;
  run_aborted();
  for w: word_t do
    known[w] := false;
    undefine array_fresh[w];
  end;
  undefine spare_fresh;
end;

rule "mem_rst_ni releases"
  collar.in_reset
==>
begin
  collar.in_reset := false;
end;

rule "boot load"
  !collar.in_reset & !collar.loaded & !controller_reset & !update_valid
==>
begin
  collar.loaded := true;
  collar.spare_enable := false;
  undefine collar.spare_row;
end;

-- Properties

invariant "window words only in an open window"
  forall w: word_t do
    collar.state[w] != IN_SERVICE -> collar.open | collar.restoring
  end;

liveness "run can finish"
  engine.state = ENG_IDLE & request_count = 0 & !collar.open;
