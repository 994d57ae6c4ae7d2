-- Lockstep data-port pipeline, cycle by cycle, at D = 1

const
  N: 2;              -- program length
  QDEPTH: 2;         -- commit queue entries
  OUT: 2;            -- SoC data transactions in flight
  EXPECT: 4;         -- responses the core is owed
  EVENTS: 2;         -- faults, interrupts, load errors and commands per run, together
  RETRY_LIMIT: 1;    -- rollbacks in a row before FATAL
  RESET_CYCLES: 2;   -- core reset before the restore
  INIT: N;           -- value of a word that no store of the run has written
  PIPE: 3;           -- sample register, D = 1 delay stage, stage C result

type
  idx_t: 0..N-1;
  pc_t: 0..N;
  val_t: 0..N;
  word_t: enum {MEM, DEV};
  op_t: enum {OP_LOAD, OP_STORE, OP_FENCE};
  mode_t: enum {STOPPED, RUN, RECOVER, FATAL};
  phase_t: enum {PH_RESET, PH_DRAIN, PH_RESTORE};
  cmd_t: enum {CMD_NONE, CMD_STOP, CMD_RESUME, CMD_START};
  txn_kind_t: enum {K_LOAD, K_DLOAD, K_STORE};
  act_t: enum {ACT_NONE, ACT_RETIRE, ACT_IRQ};

  req_t: record
    op: op_t;
    word: word_t;
    tag: idx_t;
  end;

  rec_t: record
    store: boolean;
    load: boolean;
    device: boolean;
    irq: boolean;
    next_pc: pc_t;
    tag: pc_t;
  end;

  -- the primary's outputs of one cycle, as the sample register takes them
  sample_t: record
    req_valid: boolean;
    req: req_t;
    rec_valid: boolean;
    rec: rec_t;
    bad: boolean;      -- the shadow's outputs differ in this compare cycle
    under_reset: boolean;  -- produced while the primary was held in reset
    epoch: 0..1;       -- ghost: core incarnation that produced it
  end;

  entry_t: record
    req: req_t;
    verified: boolean;
    released: boolean;
  end;

  txn_t: record
    kind: txn_kind_t;
    tag: idx_t;
    data: val_t;
  end;

  expect_t: record
    tag: idx_t;
    flushed: boolean;
  end;

  replay_t: record
    valid: boolean;
    captured: boolean;
    tag: idx_t;
    data: val_t;
    err: boolean;
  end;

var
  prog_op: array [idx_t] of op_t;
  prog_word: array [idx_t] of word_t;

  -- control
  mode: mode_t;
  phase: phase_t;
  phase_count: 0..RESET_CYCLES;
  stop_pending: boolean;
  in_row: 0..RETRY_LIMIT;
  ckpt_pc: pc_t;
  irq_mask: boolean;
  irq_q: boolean;              -- interrupt line as registered for the core
  epoch: 0..1;
  arm_count: 0..PIPE;          -- cycles until a sample produced under the new core reset reaches stage U

  -- compare pipeline: sample register, one delay stage, stage C result in stage U
  samp: sample_t;
  dly: sample_t;
  u: sample_t;

  -- data port
  queue: array [0..QDEPTH-1] of entry_t;
  queue_count: 0..QDEPTH;
  slot_valid: boolean;
  slot: req_t;
  outr_valid: boolean;
  outr: req_t;
  flight: array [0..OUT-1] of txn_t;
  flight_count: 0..OUT;
  replay: replay_t;
  replay_wait: boolean;
  replay_answered: boolean;
  replay_held: boolean;

  -- primary core
  core_on: boolean;
  pres: boolean;               -- a request presented, held until accepted
  pres_req: req_t;
  issue_pc: pc_t;
  retire_pc: pc_t;
  accepted: array [idx_t] of boolean;
  got: array [idx_t] of boolean;
  got_err: array [idx_t] of boolean;
  irq_taken: boolean;
  expect: array [0..EXPECT-1] of expect_t;
  expect_count: 0..EXPECT;

  -- environment, SoC and ghosts
  fault_next: boolean;
  cmd: cmd_t;
  irq_line: boolean;
  events: 0..EVENTS;
  mem: val_t;
  pops: 0..N;
  store_sent: array [idx_t] of boolean;
  dev_sent: array [idx_t] of boolean;

-- Helpers

function region_dev(w: word_t): boolean;
begin
  return w = DEV;
end;

function queued(r: req_t): boolean;
begin
  return r.op != OP_LOAD | region_dev(r.word);
end;

function busy(): boolean;
begin
  return queue_count > 0 | slot_valid | outr_valid | flight_count > 0;
end;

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

procedure clear_sample(var s: sample_t);
begin
  undefine s;
  s.req_valid := false;
  s.rec_valid := false;
  s.bad := false;
  s.under_reset := false;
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

-- Core

procedure core_clear();
begin
  core_on := false;
  pres := false;
  undefine pres_req;
  undefine issue_pc;
  undefine retire_pc;
  undefine accepted;
  undefine got;
  undefine got_err;
  irq_taken := false;
  undefine expect;
  expect_count := 0;
end;

procedure core_release();
begin
  core_on := true;
  issue_pc := ckpt_pc;
  retire_pc := ckpt_pc;
  for i: idx_t do
    accepted[i] := false;
    got[i] := false;
    got_err[i] := false;
  end;
  epoch := 1 - epoch;
end;

procedure deliver(tag: idx_t; data: val_t; err: boolean);
begin
  assert core_on "response to a core in reset";
  assert expect_count > 0 "response the core did not ask for";
  if !expect[0].flushed then
    assert tag = expect[0].tag "response routed to the wrong request";
    if prog_op[tag] = OP_LOAD & !err then
      assert data = seq_value(tag) "load returns what a sequential execution would not";
    end;
    got[tag] := true;
    got_err[tag] := err;
  end;
  pop_expect();
end;

procedure flush_from(pc: pc_t);
begin
  for k: 0..EXPECT-1 do
    if k < expect_count then
      if expect[k].tag >= pc then
        expect[k].flushed := true;
      end;
    end;
  end;
  for j: idx_t do
    if j >= pc then
      assert j >= issue_pc | prog_op[j] = OP_LOAD & prog_word[j] = MEM
        "trap flushes a store, device access or fence";
      accepted[j] := false;
      got[j] := false;
      got_err[j] := false;
    end;
  end;
  issue_pc := pc;
end;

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

function may_issue(op: op_t; w: word_t): boolean;
var i: pc_t;
begin
  if !core_on | pres | issue_pc >= N | op = OP_FENCE & w = DEV then
    return false;
  end;
  i := issue_pc;
  if !isundefined(prog_op[i]) then
    if prog_op[i] != op | op != OP_FENCE & prog_word[i] != w then
      return false;
    end;
  end;
  if (op = OP_FENCE | w = DEV) & retire_pc != i then
    return false;
  end;
  return op != OP_STORE | elders_settled(i);
end;

-- an interrupt is taken only at an instruction that has not issued a store, device access or fence
function may_take_irq(): boolean;
begin
  if !core_on | !irq_q | irq_taken then
    return false;
  end;
  for j: idx_t do
    if j >= retire_pc & j < issue_pc & !(prog_op[j] = OP_LOAD & prog_word[j] = MEM) then
      return false;
    end;
  end;
  return true;
end;

-- Block

procedure restart_epoch_ghosts();
begin
  for i: idx_t do
    store_sent[i] := false;
    dev_sent[i] := false;
  end;
end;

procedure restore_check();
begin
  assert !busy() "release with work owed";
  for i: idx_t do
    if i < ckpt_pc then
      if prog_op[i] = OP_STORE then
        assert store_sent[i] "store up to the checkpoint not sent";
      end;
    else
      assert !store_sent[i] "store after the checkpoint sent";
      assert !dev_sent[i] | i = ckpt_pc & replay.valid "device access after the checkpoint sent";
    end;
  end;
  if replay.valid then
    assert replay.captured & replay.tag = ckpt_pc "replay register not at the checkpoint";
  end;
end;

procedure start_run();
begin
  undefine prog_op;
  undefine prog_word;
  mode := RUN;
  undefine phase;
  undefine phase_count;
  stop_pending := false;
  in_row := 0;
  ckpt_pc := 0;
  irq_mask := false;
  irq_q := false;
  epoch := 0;
  arm_count := 0;
  clear_sample(samp);
  clear_sample(dly);
  clear_sample(u);
  undefine queue;
  queue_count := 0;
  slot_valid := false;
  undefine slot;
  outr_valid := false;
  undefine outr;
  undefine flight;
  flight_count := 0;
  undefine replay;
  replay.valid := false;
  replay_wait := false;
  replay_answered := false;
  replay_held := false;
  core_clear();
  core_release();
  fault_next := false;
  cmd := CMD_NONE;
  irq_line := false;
  events := EVENTS;
  mem := INIT;
  pops := 0;
  restart_epoch_ghosts();
end;

startstate "START from reset"
begin
  start_run();
end;

procedure send(r: req_t);
var t: txn_t;
begin
  assert flight_count < OUT "kind FIFO overflow";
  t.tag := r.tag;
  if r.op = OP_STORE then
    t.kind := K_STORE;
    assert r.tag < ckpt_pc "store of an unverified instruction sent";
    assert !store_sent[r.tag] "store sent twice";
    store_sent[r.tag] := true;
    if region_dev(r.word) then
      assert forall j: idx_t do j > r.tag -> !dev_sent[j] end "device accesses out of order";
      assert !dev_sent[r.tag] "device store sent twice";
      dev_sent[r.tag] := true;
    else
      mem := r.tag;
    end;
  elsif region_dev(r.word) then
    t.kind := K_DLOAD;
    assert r.tag = ckpt_pc "device load sent before its elders were verified";
    assert !dev_sent[r.tag] "device load sent twice";
    assert forall j: idx_t do j > r.tag -> !dev_sent[j] end "device accesses out of order";
    dev_sent[r.tag] := true;
    t.data := pops;
    pops := pops + 1;
  else
    t.kind := K_LOAD;
    t.data := mem;
  end;
  flight[flight_count] := t;
  flight_count := flight_count + 1;
end;

-- a memory load waits behind an overlapping store, a device load or a fence still queued
function load_blocked(r: req_t): boolean;
begin
  return exists i: 0..QDEPTH-1 do
    i < queue_count & (queue[i].req.op = OP_STORE & queue[i].req.word = r.word
                       | queue[i].req.op = OP_LOAD | queue[i].req.op = OP_FENCE)
  end;
end;

-- queue head ready for the output register at the start of the cycle
function head_ready(): boolean;
begin
  return queue_count > 0 & queue[0].req.op != OP_FENCE
    & (queue[0].released | mode = RUN & queue[0].verified & queue[0].req.op = OP_LOAD);
end;

-- Choices that lead to the same next state are left out.
function choice_used(act: act_t; issue: boolean; op: op_t; w: word_t;
                     soc_ready: boolean; soc_rsp: boolean; err: boolean): boolean;
begin
  if !issue & (op != OP_LOAD | w != MEM) then return false; end;
  if issue & !may_issue(op, w) then return false; end;
  if soc_ready & !outr_valid then return false; end;
  if soc_rsp & flight_count = 0 then return false; end;
  if err & !(soc_rsp & (events > 0 | flight[0].kind = K_STORE)) then return false; end;
  switch act
  case ACT_NONE:
    return true;
  case ACT_IRQ:
    -- the core issues nothing in the cycle it takes an interrupt
    return !issue & may_take_irq();
  case ACT_RETIRE:
    return core_on & retire_pc < N;
  end;
end;

-- One clock cycle

-- Every decision below reads the registers at the start of the cycle.
ruleset act: act_t; issue: boolean; op: op_t; w: word_t;
        soc_ready: boolean; soc_rsp: boolean; err: boolean do
rule "cycle"
  choice_used(act, issue, op, w, soc_ready, soc_rsp, err)
==>
var
  ready: boolean;
  acc: boolean;
  acc_req: req_t;
  ns: sample_t;
  leave: boolean;
  target: mode_t;
  fatal: boolean;
  u_open: boolean;
  found: boolean;
  outr_free: boolean;
  head_go: boolean;
  head_req: req_t;
  t: txn_t;
  old_mode: mode_t;
  head_ok: boolean;
  fence_ok: boolean;
  next_irq_q: boolean;
  i: pc_t;
begin
  old_mode := mode;
  -- verification and release act on the queue from the next cycle
  head_ok := head_ready();
  fence_ok := mode = RUN & queue_count > 0 & !outr_valid & flight_count = 0;
  if fence_ok then
    fence_ok := queue[0].req.op = OP_FENCE & queue[0].verified;
  end;
  clear_sample(ns);
  ns.epoch := epoch;

  -- core presents a request, held until accepted
  if issue then
    i := issue_pc;
    prog_op[i] := op;
    if op != OP_FENCE then
      prog_word[i] := w;
    end;
    pres := true;
    pres_req.op := op;
    pres_req.word := w;
    pres_req.tag := i;
    issue_pc := i + 1;
    if op != OP_STORE then
      assert expect_count < EXPECT "core owed too many responses";
      expect[expect_count].tag := i;
      expect[expect_count].flushed := false;
      expect_count := expect_count + 1;
    end;
  end;

  -- rule 1: ready while out of reset with room
  ready := core_on & queue_count < QDEPTH & !slot_valid;
  acc := pres & ready;
  if acc then
    acc_req := pres_req;
    ns.req_valid := true;
    ns.req := pres_req;
    accepted[pres_req.tag] := true;
    pres := false;
    undefine pres_req;
  end;

  -- SoC: the output register is taken, and the oldest transaction answered
  outr_free := !outr_valid;
  if soc_rsp then
    t := flight[0];
    pop_flight();
    switch t.kind
    case K_STORE:
      cover "store acknowledged with a bus error" err;
    case K_LOAD:
      if err then events := events - 1; end;
      if core_on then
        deliver(t.tag, t.data, err);
      end;
    case K_DLOAD:
      if err then events := events - 1; end;
      assert replay.valid & !replay.captured & replay.tag = t.tag "device load data without its replay entry";
      replay.captured := true;
      replay.data := t.data;
      replay.err := err;
      if core_on then
        deliver(t.tag, t.data, err);
      else
        cover "device load data captured while the core is in reset" true;
      end;
    end;
  end;
  if soc_ready & flight_count < OUT then
    send(outr);
    outr_valid := false;
    undefine outr;
    outr_free := true;
  end;

  -- stage U acts only in RUN, closed in the cycle of every way out
  leave := false;
  fatal := false;
  u_open := false;
  if mode = RUN & arm_count = 0 then
    if u.bad then
      leave := true;
      cover "rollback with a device load in the replay register" replay.valid;
      cover "rollback with a released store queued" exists k: 0..QDEPTH-1 do k < queue_count & queue[k].released end;
      if in_row >= RETRY_LIMIT then
        target := FATAL;
      else
        in_row := in_row + 1;
        target := RECOVER;
        stop_pending := cmd = CMD_STOP;
      end;
    elsif cmd = CMD_STOP then
      leave := true;
      target := STOPPED;
      cover "STOP with a store queued" queue_count > 0;
    else
      -- fatal conditions of this stage U sample
      if u.req_valid & replay_held then
        fatal := true;
      end;
      if u.rec_valid & replay.valid & !(u.rec.device & u.rec.load) then
        fatal := true;
      end;
      if u.rec_valid & u.rec.store
         & !exists k: 0..QDEPTH-1 do k < queue_count & queue[k].req.op = OP_STORE & !queue[k].released end then
        fatal := true;
      end;
      if fatal then
        error "fatal condition with a correct core";
      end;
      u_open := u.req_valid | u.rec_valid;
    end;
  end;

  if u_open then
    assert u.epoch = epoch "stage U acts on a sample of an earlier core incarnation";
    if u.req_valid then
      if replay_answered then
        assert u.req.op = OP_LOAD & u.req.word = DEV & u.req.tag = replay.tag "replayed request verified out of turn";
        replay_answered := false;
      elsif queued(u.req) then
        found := false;
        for k: 0..QDEPTH-1 do
          if !found & k < queue_count then
            if !queue[k].verified then
              found := true;
              assert queue[k].req.tag = u.req.tag "request verified against the wrong entry";
              queue[k].verified := true;
            end;
          end;
        end;
        assert found "verified request without its entry";
      end;
    end;
    if u.rec_valid then
      if u.rec.store then
        found := false;
        for k: 0..QDEPTH-1 do
          if !found & k < queue_count then
            if queue[k].req.op = OP_STORE & !queue[k].released then
              found := true;
              assert queue[k].req.tag = u.rec.tag "record releases another instruction's store";
              queue[k].released := true;
            end;
          end;
        end;
      end;
      if replay.valid then
        undefine replay;
        replay.valid := false;
        irq_mask := false;
      end;
      if u.rec.irq then
        irq_line := false;
      end;
      ckpt_pc := u.rec.next_pc;
      in_row := 0;
    end;
  end;

  -- queue head to the output register; a fence is answered at the head
  head_go := false;
  if queue_count > 0 then
    if head_ok & outr_free then
      head_go := true;
      head_req := queue[0].req;
      if head_req.op = OP_LOAD then
        assert !replay.valid "replay register overwritten";
        replay.valid := true;
        replay.captured := false;
        replay.tag := head_req.tag;
      end;
      pop_queue();
      outr_valid := true;
      outr := head_req;
      outr_free := false;
    elsif fence_ok & core_on then
      deliver(queue[0].req.tag, 0, false);
      pop_queue();
    end;
  end;

  -- the load slot, then a load accepted this cycle, take the output register in order
  if slot_valid & outr_free & !load_blocked(slot) then
    outr_valid := true;
    outr := slot;
    outr_free := false;
    slot_valid := false;
    undefine slot;
  end;

  -- the accepted request: replay compare, queue, output register or load slot
  if acc then
    if replay_wait then
      replay_wait := false;
      if acc_req.op = OP_LOAD & acc_req.word = DEV then
        cover "device load answered from the replay register" true;
        replay_answered := true;
        deliver(replay.tag, replay.data, replay.err);
      else
        replay_held := true;
      end;
    elsif queued(acc_req) then
      queue[queue_count].req := acc_req;
      queue[queue_count].verified := false;
      queue[queue_count].released := false;
      queue_count := queue_count + 1;
    elsif outr_free & !slot_valid & !load_blocked(acc_req) & !head_go then
      cover "memory load sent at once" true;
      outr_valid := true;
      outr := acc_req;
    else
      slot_valid := true;
      slot := acc_req;
    end;
  end;

  -- core retires, or takes the interrupt (the trap entry replaces the instruction)
  if act = ACT_RETIRE then
    i := retire_pc;
    if i < issue_pc & (prog_op[i] = OP_STORE & accepted[i] | prog_op[i] != OP_STORE & got[i]) then
      ns.rec_valid := true;
      ns.rec.tag := i;
      ns.rec.irq := false;
      ns.rec.store := prog_op[i] = OP_STORE;
      ns.rec.load := prog_op[i] = OP_LOAD;
      ns.rec.device := prog_op[i] != OP_FENCE & prog_word[i] = DEV;
      ns.rec.next_pc := i + 1;
      retire_pc := i + 1;
      if got_err[i] then
        cover "trap on a device load answered with an error" ns.rec.device;
        flush_from(i + 1);
      end;
    end;
  elsif act = ACT_IRQ then
    cover "interrupt flushes a memory load" retire_pc < issue_pc;
    ns.rec_valid := true;
    ns.rec.tag := retire_pc;
    ns.rec.irq := true;
    ns.rec.store := false;
    ns.rec.load := false;
    ns.rec.device := false;
    ns.rec.next_pc := retire_pc;
    irq_taken := true;
    flush_from(retire_pc);
  end;

  -- mode change at the edge; the core reset follows one cycle after the way out
  if !core_on then
    clear_sample(ns);
    ns.under_reset := true;
  else
    ns.bad := fault_next;
  end;
  fault_next := false;
  if arm_count > 0 then
    arm_count := arm_count - 1;
  end;
  u := dly;
  dly := samp;
  samp := ns;
  if leave then
    mode := target;
    if target = RECOVER then
      phase := PH_RESET;
      phase_count := 0;
    end;
  end;

  -- control outside RUN: the core in reset, unreleased work discarded, drain, restore
  if old_mode != RUN then
    if core_on then
      core_clear();
    end;
    -- released entries are always the oldest, so the rest is a tail
    found := false;
    for k: 0..QDEPTH-1 do
      if k < queue_count then
        if !queue[k].released then
          found := true;
        end;
        if found then
          assert !queue[k].released "released store behind an unreleased entry";
          undefine queue[k];
        end;
      end;
    end;
    while queue_count > 0 & isundefined(queue[queue_count-1].released) do
      queue_count := queue_count - 1;
    end;
    slot_valid := false;
    undefine slot;
    replay_wait := false;
    replay_answered := false;
    replay_held := false;

    switch old_mode
    case RECOVER:
      if phase = PH_RESET then
        if phase_count + 1 >= RESET_CYCLES then
          phase := PH_DRAIN;
          undefine phase_count;
        else
          phase_count := phase_count + 1;
        end;
      elsif phase = PH_DRAIN then
        if !busy() then
          if stop_pending then
            mode := STOPPED;
            stop_pending := false;
            undefine phase;
          else
            phase := PH_RESTORE;
          end;
        end;
      else
        restore_check();
        replay_wait := replay.valid;
        irq_mask := replay.valid;
        core_release();
        mode := RUN;
        undefine phase;
      end;
      if cmd = CMD_STOP & mode = RECOVER then
        stop_pending := true;
      end;
    case STOPPED:
      if cmd = CMD_RESUME & !busy() then
        cover "RESUME with the replay register valid" replay.valid;
        restore_check();
        replay_wait := replay.valid;
        irq_mask := replay.valid;
        core_release();
        mode := RUN;
      end;
      if cmd = CMD_START & !busy() then
        start_run();
      end;
    case FATAL:
      if cmd = CMD_START & !busy() then
        start_run();
      end;
    else
    end;
  end;
  -- the primary's reset is asserted from the next cycle
  if old_mode = RUN & leave then
    arm_count := PIPE;
    core_clear();
  end;
  cmd := CMD_NONE;
  irq_q := irq_line & !irq_mask;
end;
end;

-- Environment between cycles

rule "transient fault"
  events > 0 & !fault_next & (mode = RUN & core_on)
==>
begin
  events := events - 1;
  fault_next := true;
end;

rule "mismatch during a rollback"
  events > 0 & mode = RECOVER
==>
begin
  events := events - 1;
  cover "mismatch during the drain" busy();
  if in_row >= RETRY_LIMIT then
    mode := FATAL;
    undefine phase;
    undefine phase_count;
  else
    in_row := in_row + 1;
    phase := PH_RESET;
    phase_count := 0;
  end;
end;

rule "STOP"
  events > 0 & cmd = CMD_NONE & (mode = RUN | mode = RECOVER)
==>
begin
  events := events - 1;
  cmd := CMD_STOP;
end;

rule "RESUME"
  cmd = CMD_NONE & mode = STOPPED
==>
begin
  cmd := CMD_RESUME;
end;

rule "START"
  cmd = CMD_NONE & (mode = STOPPED | mode = FATAL)
==>
begin
  cover "START refused with a transaction owed" flight_count > 0;
  cmd := CMD_START;
end;

rule "interrupt raised"
  events > 0 & !irq_line & mode = RUN
==>
begin
  events := events - 1;
  irq_line := true;
end;

rule "program done, next run"
  mode = RUN & ckpt_pc = N & !busy() & !pres & cmd = CMD_NONE
==>
begin
  start_run();
end;

-- Properties

invariant "released stores belong to verified instructions"
  forall k: 0..QDEPTH-1 do
    k < queue_count -> (queue[k].released -> queue[k].req.tag < ckpt_pc)
  end;

invariant "replay register only for the instruction at the checkpoint"
  replay.valid -> replay.tag = ckpt_pc;

invariant "idle fields undefined"
  (slot_valid | isundefined(slot.tag)) & (outr_valid | isundefined(outr.tag))
  & (pres | isundefined(pres_req.tag)) & (replay.valid | isundefined(replay.tag));

liveness "run ends: program complete with nothing owed"
  mode = RUN & ckpt_pc = N & !busy();
