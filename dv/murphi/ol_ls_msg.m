-- Lockstep data-port commit, release, fence, replay and rollback protocol at message level

const
  N: 3;              -- program length
  QDEPTH: 2;         -- commit queue entries
  OUT: 2;            -- SoC data transactions in flight
  CMP: 3;            -- primary outputs between acceptance and stage U
  EXPECT: 5;         -- responses the core is owed
  EVENTS: 2;         -- faults, interrupts, load errors and STOPs per run, together
  RETRY_LIMIT: 1;    -- rollbacks in a row before FATAL
  INIT: N;           -- value of a word that no store of the run has written

type
  idx_t: 0..N-1;
  pc_t: 0..N;
  val_t: 0..N;       -- a stored value is the tag of the store that wrote it, or INIT
  word_t: enum {MEM, DEV};
  op_t: enum {OP_LOAD, OP_STORE, OP_FENCE};
  mode_t: enum {STOPPED, RUN, RECOVER, FATAL};
  cause_t: enum {CAUSE_NONE, CAUSE_RETRY, CAUSE_REPLAY_MISMATCH, CAUSE_CONFIG,
                 CAUSE_STORE_UNPAIRED, CAUSE_DEVICE_RECORD};
  cfg_t: enum {CFG_OK, CFG_DEV_AS_MEM, CFG_MEM_AS_DEV};
  ev_kind_t: enum {EV_REQ, EV_REC, EV_BAD};
  txn_kind_t: enum {K_LOAD, K_DLOAD, K_STORE};

  -- a data request; the tag and garbage fields are ghosts
  req_t: record
    op: op_t;
    word: word_t;
    attr: boolean;     -- the core's device attribute
    tag: idx_t;
    garbage: boolean;  -- issued by a faulty primary
  end;

  entry_t: record
    req: req_t;
    verified: boolean;
    released: boolean;
  end;

  txn_t: record
    kind: txn_kind_t;
    tag: idx_t;
    garbage: boolean;
    data: val_t;
  end;

  -- an output of the primary on its way to stage U
  ev_t: record
    kind: ev_kind_t;
    req: req_t;
    store: boolean;
    load: boolean;
    device: boolean;
    next_pc: pc_t;
    irq: boolean;
    tag: pc_t;
  end;

  expect_t: record
    tag: idx_t;
    flushed: boolean;
    garbage: boolean;
  end;

  replay_t: record
    valid: boolean;
    captured: boolean;
    tag: idx_t;
    data: val_t;
    err: boolean;
  end;

var
  -- program, chosen instruction by instruction when first reached
  prog_op: array [idx_t] of op_t;
  prog_word: array [idx_t] of word_t;
  cfg: cfg_t;

  -- block
  mode: mode_t;
  cause: cause_t;
  stop_pending: boolean;
  ckpt_pc: pc_t;
  in_row: 0..RETRY_LIMIT;
  queue: array [0..QDEPTH-1] of entry_t;
  queue_count: 0..QDEPTH;
  slot_valid: boolean;
  slot: req_t;
  flight: array [0..OUT-1] of txn_t;
  flight_count: 0..OUT;
  replay: replay_t;
  replay_wait: boolean;      -- the next accepted request is compared with the replay register
  replay_answered: boolean;  -- a request answered from it awaits its verification
  replay_held: boolean;      -- a request that differed is held, fatal when verified
  irq_mask: boolean;
  cmp: array [0..CMP-1] of ev_t;
  cmp_count: 0..CMP;

  -- primary core
  core_on: boolean;
  faulty: boolean;
  bad_sent: boolean;          -- the outputs from here on reach stage U after a mismatch
  issue_pc: pc_t;
  retire_pc: pc_t;
  issued: array [idx_t] of boolean;
  got: array [idx_t] of boolean;
  got_err: array [idx_t] of boolean;
  irq_taken: boolean;
  expect: array [0..EXPECT-1] of expect_t;
  expect_count: 0..EXPECT;

  -- environment and SoC
  irq_line: boolean;
  events: 0..EVENTS;
  mem: val_t;
  pops: 0..N;
  trace: array [0..N-1] of idx_t;
  trace_len: 0..N;

  -- ghosts of the run
  store_sent: array [idx_t] of boolean;
  dev_sent: array [idx_t] of boolean;

-- Helpers

function region_dev(w: word_t): boolean;
begin
  return w = DEV;
end;

function core_dev(w: word_t): boolean;
begin
  switch cfg
  case CFG_DEV_AS_MEM:
    return false;
  case CFG_MEM_AS_DEV:
    return true;
  else
    return w = DEV;
  end;
end;

-- goes into the in-order queue
function queued(r: req_t): boolean;
begin
  return r.op != OP_LOAD | region_dev(r.word);
end;

function busy(): boolean;
begin
  return queue_count > 0 | slot_valid | flight_count > 0;
end;

-- value a sequential execution gives the load of instruction i
function seq_value(i: idx_t): val_t;
var v: val_t;
begin
  if prog_word[i] = MEM then
    v := INIT;
    for j: idx_t do
      if j < i & prog_op[j] = OP_STORE & prog_word[j] = MEM then
        v := j;
      end;
    end;
  else
    v := 0;
    for j: idx_t do
      if j < i & prog_op[j] = OP_LOAD & prog_word[j] = DEV then
        v := v + 1;
      end;
    end;
  end;
  return v;
end;

-- Channels

procedure push_cmp(e: ev_t);
begin
  if !bad_sent then
    assert cmp_count < CMP "compare pipe overflow";
    cmp[cmp_count] := e;
    cmp_count := cmp_count + 1;
  end;
end;

procedure pop_cmp();
begin
  for i: 0..CMP-2 do
    if i + 1 < cmp_count then
      cmp[i] := cmp[i+1];
    end;
  end;
  undefine cmp[cmp_count-1];
  cmp_count := cmp_count - 1;
end;

procedure push_expect(tag: idx_t; garbage: boolean);
begin
  assert expect_count < EXPECT "core owed too many responses";
  expect[expect_count].flushed := false;
  expect[expect_count].garbage := garbage;
  if !garbage then
    expect[expect_count].tag := tag;
  end;
  expect_count := expect_count + 1;
end;

procedure pop_expect();
begin
  for i: 0..EXPECT-2 do
    if i + 1 < expect_count then
      expect[i] := expect[i+1];
    end;
  end;
  undefine expect[expect_count-1];
  expect_count := expect_count - 1;
end;

procedure pop_queue();
begin
  for i: 0..QDEPTH-2 do
    if i + 1 < queue_count then
      queue[i] := queue[i+1];
    end;
  end;
  undefine queue[queue_count-1];
  queue_count := queue_count - 1;
end;

procedure pop_flight();
begin
  for i: 0..OUT-2 do
    if i + 1 < flight_count then
      flight[i] := flight[i+1];
    end;
  end;
  undefine flight[flight_count-1];
  flight_count := flight_count - 1;
end;

-- Core side

procedure core_clear();
begin
  core_on := false;
  faulty := false;
  undefine issue_pc;
  undefine retire_pc;
  undefine issued;
  undefine got;
  undefine got_err;
  irq_taken := false;
  undefine expect;
  expect_count := 0;
end;

procedure core_release();
begin
  core_on := true;
  faulty := false;
  bad_sent := false;
  issue_pc := ckpt_pc;
  retire_pc := ckpt_pc;
  for i: idx_t do
    issued[i] := false;
    got[i] := false;
    got_err[i] := false;
  end;
end;

-- a response reaches the core, in the order of its requests
procedure deliver(tag: idx_t; garbage: boolean; data: val_t; err: boolean);
begin
  assert core_on "response to a core in reset";
  assert expect_count > 0 "response the core did not ask for";
  if !expect[0].flushed & !expect[0].garbage then
    assert !garbage & tag = expect[0].tag "response routed to the wrong request";
    if prog_op[tag] = OP_LOAD & !err then
      assert data = seq_value(tag) "load returns what a sequential execution would not";
    end;
    got[tag] := true;
    got_err[tag] := err;
  end;
  pop_expect();
end;

-- younger instructions are flushed by a trap at pc
procedure flush_from(pc: pc_t);
begin
  for k: 0..EXPECT-1 do
    if k < expect_count & !expect[k].garbage then
      if expect[k].tag >= pc then
        expect[k].flushed := true;
      end;
    end;
  end;
  for j: idx_t do
    if j >= pc then
      assert !issued[j] | prog_op[j] = OP_LOAD & !core_dev(prog_word[j])
        "trap flushes a store, device access or fence";
      issued[j] := false;
      got[j] := false;
      got_err[j] := false;
    end;
  end;
  issue_pc := pc;
end;

-- Block side

procedure go_fatal(c: cause_t);
begin
  if cause = CAUSE_NONE then
    cause := c;
  end;
  if cfg = CFG_OK & c != CAUSE_RETRY then
    error "fatal condition with a correct core and configuration";
  end;
end;

-- Every way out of RUN closes stage U first, then the core is reset and
-- every entry that is not released is discarded.
procedure leave_run(target: mode_t);
var k: 0..QDEPTH;
begin
  undefine cmp;
  cmp_count := 0;
  core_clear();
  k := 0;
  for i: 0..QDEPTH-1 do
    if i < queue_count then
      if queue[i].released then
        queue[k] := queue[i];
        k := k + 1;
      end;
    end;
  end;
  for i: 0..QDEPTH-1 do
    if i >= k then
      undefine queue[i];
    end;
  end;
  queue_count := k;
  slot_valid := false;
  undefine slot;
  replay_wait := false;
  replay_answered := false;
  replay_held := false;
  mode := target;
end;

procedure mismatch();
begin
  if in_row >= RETRY_LIMIT then
    go_fatal(CAUSE_RETRY);
    leave_run(FATAL);
  else
    in_row := in_row + 1;
    leave_run(RECOVER);
  end;
end;

-- restore and release: every store up to the checkpoint sent, none after it
procedure restore();
begin
  assert !busy() "release with work owed";
  for i: idx_t do
    if i < ckpt_pc then
      if prog_op[i] = OP_STORE then
        assert store_sent[i] "store up to the checkpoint not sent";
      end;
      if prog_op[i] = OP_LOAD & prog_word[i] = DEV & cfg = CFG_OK then
        assert dev_sent[i] "device load up to the checkpoint not sent";
      end;
    else
      assert !store_sent[i] "store after the checkpoint sent";
      assert !dev_sent[i] | i = ckpt_pc & replay.valid & replay.tag = i
        "device load after the checkpoint sent";
    end;
  end;
  if replay.valid then
    assert replay.captured & replay.tag = ckpt_pc "replay register not at the checkpoint";
  end;
  replay_wait := replay.valid;
  irq_mask := replay.valid;
  core_release();
  stop_pending := false;
  mode := RUN;
end;

-- the port accepts a request from the primary
procedure accept(r: req_t);
begin
  assert mode = RUN & core_on & queue_count < QDEPTH & !slot_valid "request accepted without ready";
  if replay_wait then
    replay_wait := false;
    if r.op = OP_LOAD & r.word = DEV then
      cover "device load answered from the replay register" true;
      replay_answered := true;
      deliver(replay.tag, false, replay.data, replay.err);
      return;
    else
      replay_held := true;
      return;
    end;
  end;
  if queued(r) then
    queue[queue_count].req := r;
    queue[queue_count].verified := false;
    queue[queue_count].released := false;
    queue_count := queue_count + 1;
  else
    slot_valid := true;
    slot := r;
  end;
end;

procedure send(r: req_t);
var t: txn_t;
begin
  assert flight_count < OUT "kind FIFO overflow";
  assert !r.garbage | r.op = OP_LOAD & !region_dev(r.word) "request of a faulty primary sent";
  if !r.garbage then
    t.tag := r.tag;
  end;
  t.garbage := r.garbage;
  if r.op = OP_STORE then
    t.kind := K_STORE;
    assert r.tag < ckpt_pc "store of an unverified instruction sent";
    assert !store_sent[r.tag] "store sent twice";
    store_sent[r.tag] := true;
    if region_dev(r.word) then
      assert forall j: idx_t do j > r.tag -> !dev_sent[j] end "device accesses out of order";
      assert !dev_sent[r.tag] "device store sent twice";
      dev_sent[r.tag] := true;
      trace[trace_len] := r.tag;
      trace_len := trace_len + 1;
    else
      mem := r.tag;
    end;
  elsif region_dev(r.word) then
    t.kind := K_DLOAD;
    assert r.tag = ckpt_pc "device load sent before its elders were verified";
    assert forall j: idx_t do j > r.tag -> !dev_sent[j] end "device accesses out of order";
    assert !dev_sent[r.tag] "device load sent twice";
    assert !replay.valid "replay register overwritten";
    dev_sent[r.tag] := true;
    t.data := pops;
    pops := pops + 1;
    replay.valid := true;
    replay.captured := false;
    replay.tag := r.tag;
    undefine replay.data;
    undefine replay.err;
  else
    t.kind := K_LOAD;
    t.data := mem;
  end;
  flight[flight_count] := t;
  flight_count := flight_count + 1;
end;

procedure start_run();
begin
  undefine prog_op;
  undefine prog_word;
  mode := RUN;
  cause := CAUSE_NONE;
  stop_pending := false;
  ckpt_pc := 0;
  in_row := 0;
  undefine queue;
  queue_count := 0;
  slot_valid := false;
  undefine slot;
  undefine flight;
  flight_count := 0;
  undefine replay;
  replay.valid := false;
  replay_wait := false;
  replay_answered := false;
  replay_held := false;
  irq_mask := false;
  undefine cmp;
  cmp_count := 0;
  core_clear();
  bad_sent := false;
  core_release();
  irq_line := false;
  events := EVENTS;
  mem := INIT;
  pops := 0;
  undefine trace;
  trace_len := 0;
  for i: idx_t do
    store_sent[i] := false;
    dev_sent[i] := false;
  end;
end;

ruleset c: cfg_t do
  startstate "START from reset"
  begin
    cfg := c;
    start_run();
  end;
end;

-- Correct primary

-- no older instruction can still trap or be flushed
function elders_settled(i: idx_t): boolean;
begin
  for j: idx_t do
    if j >= retire_pc & j < i then
      if prog_op[j] = OP_LOAD & (!got[j] | got_err[j]) then
        return false;
      end;
    end;
  end;
  return true;
end;

ruleset op: op_t; w: word_t do
  rule "core issues a request"
    mode = RUN & core_on & !faulty & issue_pc < N
    & (op != OP_FENCE | w = MEM)
    -- a misconfigured run starts with an access to the word whose attribute is wrong
    & (cfg = CFG_OK | issue_pc > 0 | op != OP_FENCE & (w = DEV) = (cfg = CFG_DEV_AS_MEM))
    & (isundefined(prog_op[issue_pc]) | prog_op[issue_pc] = op & (op = OP_FENCE | prog_word[issue_pc] = w))
    & queue_count < QDEPTH & !slot_valid & (bad_sent | cmp_count < CMP)
    & ((op = OP_FENCE | core_dev(w)) -> retire_pc = issue_pc)
    & (op = OP_STORE -> elders_settled(issue_pc))
  ==>
  var r: req_t; e: ev_t; i: idx_t;
  begin
    i := issue_pc;
    prog_op[i] := op;
    if op != OP_FENCE then
      prog_word[i] := w;
    end;
    r.op := op;
    r.word := w;
    r.attr := op != OP_FENCE & core_dev(w);
    r.tag := i;
    r.garbage := false;
    issued[i] := true;
    issue_pc := issue_pc + 1;
    e.kind := EV_REQ;
    e.req := r;
    push_cmp(e);
    if op != OP_STORE then
      push_expect(i, false);
    end;
    accept(r);
  end;
end;

rule "core retires an instruction"
  mode = RUN & core_on & !faulty & retire_pc < issue_pc & (bad_sent | cmp_count < CMP)
  & (prog_op[retire_pc] = OP_STORE | got[retire_pc])
==>
var e: ev_t; i: idx_t;
begin
  i := retire_pc;
  e.kind := EV_REC;
  e.tag := i;
  e.irq := false;
  e.store := prog_op[i] = OP_STORE;
  e.load := prog_op[i] = OP_LOAD;
  e.device := prog_op[i] != OP_FENCE & core_dev(prog_word[i]);
  e.next_pc := i + 1;
  retire_pc := i + 1;
  if got_err[i] then
    -- the trap entry replaces the load and carries its flags
    cover "trap on a device load answered with an error" e.device;
    flush_from(i + 1);
  end;
  push_cmp(e);
end;

-- taken only at an instruction that has not issued a store, device access or fence
rule "core takes the interrupt"
  mode = RUN & core_on & !faulty & irq_line & !irq_mask & !irq_taken
  & (bad_sent | cmp_count < CMP)
  & forall j: idx_t do
      j >= retire_pc & issued[j] -> prog_op[j] = OP_LOAD & !core_dev(prog_word[j])
    end
==>
var e: ev_t;
begin
  cover "interrupt flushes an issued memory load" retire_pc < N & issued[retire_pc];
  e.kind := EV_REC;
  e.tag := retire_pc;
  e.irq := true;
  e.store := false;
  e.load := false;
  e.device := false;
  e.next_pc := retire_pc;
  irq_taken := true;
  flush_from(retire_pc);
  push_cmp(e);
end;

-- Faulty primary: any request, never verified

ruleset op: op_t; w: word_t do
  rule "faulty primary issues a request"
    mode = RUN & core_on & faulty & queue_count < QDEPTH & !slot_valid
    & (op != OP_FENCE | w = MEM)
  ==>
  var r: req_t;
  begin
    r.op := op;
    r.word := w;
    r.attr := op != OP_FENCE & core_dev(w);
    r.garbage := true;
    if op != OP_STORE then
      push_expect(0, true);
    end;
    accept(r);
  end;
end;

-- Transient faults

ruleset primary: boolean do
  rule "transient fault"
    events > 0 & (mode = RUN & core_on & !bad_sent & cmp_count < CMP | mode = RECOVER)
  ==>
  var e: ev_t;
  begin
    events := events - 1;
    if mode = RUN then
      e.kind := EV_BAD;
      push_cmp(e);
      bad_sent := true;
      faulty := primary;
    else
      -- a mismatch during a rollback starts it again
      cover "mismatch during a rollback" busy();
      mismatch();
    end;
  end;
end;

-- Stage U

rule "stage U"
  mode = RUN & cmp_count > 0
==>
var e: ev_t; found: boolean;
begin
  e := cmp[0];
  pop_cmp();
  switch e.kind
  case EV_BAD:
    cover "rollback with a device load in the replay register" replay.valid;
    cover "rollback with a released store held" exists i: 0..QDEPTH-1 do i < queue_count & queue[i].released end;
    mismatch();

  case EV_REQ:
    if e.req.op != OP_FENCE & e.req.attr != region_dev(e.req.word) then
      go_fatal(CAUSE_CONFIG);
      leave_run(FATAL);
    elsif replay_held then
      go_fatal(CAUSE_REPLAY_MISMATCH);
      leave_run(FATAL);
    elsif replay_answered then
      assert e.req.op = OP_LOAD & e.req.word = DEV & e.req.tag = replay.tag "replayed request verified out of turn";
      replay_answered := false;
    elsif queued(e.req) then
      found := false;
      for i: 0..QDEPTH-1 do
        if !found & i < queue_count then
          if !queue[i].verified then
            found := true;
            assert queue[i].req.tag = e.req.tag & !queue[i].req.garbage "request verified against the wrong entry";
            queue[i].verified := true;
          end;
        end;
      end;
      assert found "verified request without its entry";
    end;

  case EV_REC:
    if replay.valid & !(e.device & e.load) then
      go_fatal(CAUSE_DEVICE_RECORD);
      leave_run(FATAL);
      return;
    end;
    if e.store then
      found := false;
      for i: 0..QDEPTH-1 do
        if !found & i < queue_count then
          if queue[i].req.op = OP_STORE & !queue[i].released then
            found := true;
            assert queue[i].req.tag = e.tag "record releases another instruction's store";
            queue[i].released := true;
          end;
        end;
      end;
      if !found then
        go_fatal(CAUSE_STORE_UNPAIRED);
        leave_run(FATAL);
        return;
      end;
    end;
    if replay.valid then
      undefine replay;
      replay.valid := false;
      irq_mask := false;
    end;
    if e.irq then
      -- the handler cleared the interrupt at its source
      irq_line := false;
    end;
    ckpt_pc := e.next_pc;
    in_row := 0;
  end;
end;

-- Data port

rule "queue head sent"
  queue_count > 0 & flight_count < OUT
  & (queue[0].released | mode = RUN & queue[0].verified & queue[0].req.op = OP_LOAD)
==>
begin
  send(queue[0].req);
  pop_queue();
end;

rule "fence answered"
  mode = RUN & queue_count > 0 & queue[0].verified & queue[0].req.op = OP_FENCE
  & flight_count = 0
==>
begin
  deliver(queue[0].req.tag, queue[0].req.garbage, 0, false);
  pop_queue();
end;

-- a memory load waits behind an overlapping store, a device load or a fence
rule "memory load sent"
  slot_valid & flight_count < OUT
  & !exists i: 0..QDEPTH-1 do
       i < queue_count & (queue[i].req.op = OP_STORE & queue[i].req.word = slot.word
                          | queue[i].req.op = OP_LOAD | queue[i].req.op = OP_FENCE)
     end
==>
begin
  send(slot);
  slot_valid := false;
  undefine slot;
end;

-- SoC responses in order, routed by the kind FIFO
ruleset err: boolean do
  rule "SoC answers"
    flight_count > 0 & (err -> events > 0 | flight[0].kind = K_STORE)
  ==>
  var t: txn_t;
  begin
    t := flight[0];
    pop_flight();
    switch t.kind
    case K_STORE:
      -- a bus error on a store is reported to software, not a lockstep fault
      cover "store acknowledged with a bus error" err;
    case K_LOAD:
      if err then
        events := events - 1;
      end;
      if mode = RUN & core_on then
        deliver(t.tag, t.garbage, t.data, err);
      end;
    case K_DLOAD:
      if err then
        events := events - 1;
      end;
      assert replay.valid & !replay.captured & replay.tag = t.tag "device load data without its replay entry";
      replay.captured := true;
      replay.data := t.data;
      replay.err := err;
      if mode = RUN & core_on then
        deliver(t.tag, t.garbage, t.data, err);
      else
        cover "device load data captured while draining" true;
      end;
    end;
  end;
end;

-- Modes and commands

rule "rollback drained, restore and release"
  mode = RECOVER & !busy()
==>
begin
  if stop_pending then
    mode := STOPPED;
    stop_pending := false;
    cover "STOP during a rollback" true;
  else
    restore();
  end;
end;

rule "STOP"
  events > 0 & (mode = RUN | mode = RECOVER & !stop_pending)
==>
begin
  events := events - 1;
  if mode = RUN then
    cover "STOP with stores held" queue_count > 0;
    leave_run(STOPPED);
  else
    stop_pending := true;
  end;
end;

rule "RESUME"
  mode = STOPPED & !busy()
==>
begin
  cover "RESUME with the replay register valid" replay.valid;
  restore();
end;

rule "START"
  (mode = STOPPED | mode = FATAL) & !busy()
==>
begin
  start_run();
end;

rule "START or RESUME refused with work owed"
  (mode = STOPPED | mode = FATAL) & busy() & flight_count > 0
==>
begin
  cover "START refused in FATAL with a response owed" mode = FATAL;
end;

-- the test ends and software boots the next one
rule "program done, next run"
  mode = RUN & ckpt_pc = N & cmp_count = 0 & !busy()
==>
begin
  start_run();
end;

rule "interrupt raised"
  events > 0 & !irq_line
==>
begin
  events := events - 1;
  irq_line := true;
end;

-- Properties

invariant "unreleased entries only in RUN"
  mode != RUN -> forall i: 0..QDEPTH-1 do i < queue_count -> queue[i].released end;

invariant "stage U only in RUN"
  mode != RUN -> cmp_count = 0;

invariant "released stores belong to verified instructions"
  forall i: 0..QDEPTH-1 do
    i < queue_count -> (queue[i].released -> !queue[i].req.garbage & queue[i].req.tag < ckpt_pc)
  end;

invariant "replay register only for the instruction at the checkpoint"
  replay.valid -> replay.tag = ckpt_pc;

invariant "idle fields undefined"
  (slot_valid | isundefined(slot.tag) & isundefined(slot.word)) & (replay.valid | isundefined(replay.tag));

-- a misconfigured run can only end FATAL
liveness "run ends: program complete, or FATAL with nothing owed"
  (mode = RUN & ckpt_pc = N | mode = FATAL & cfg != CFG_OK) & !busy();
