-- set a switch to false to reproduce the case it closes
const
  FIX_ANSWER_AT_COPY: true;
  FIX_HOLD_SPILL_FOR_AHEAD: true;

  R: 4;
  MAXT: 3;
  MAXN: 2;
  ENTRIES: 3;
  ERRORS: 2;

type
  Pos: 0..R-1;
  PosCount: 0..R;
  Depth: 0..R-2;
  Tokens: 1..MAXT;
  Count: 1..MAXN;
  Int: -8..8;

  CtxState: enum {CS_ACTIVE, CS_FAULTED};

  Val: record
    st: CtxState;
    cur: Pos;
    run: Depth;
  end;

  Kind: enum {U_AHEAD, U_COMMIT, U_FAULT, U_ROLLBACK};

  -- an update accepted in this cycle, built in the next
  Stage: record
    valid: boolean;
    kind: Kind;
    tokens: Tokens;
    n: Count;
    old: Val;
  end;

  PendPhase: enum {P_REQ, P_OUT, P_COPY};

  -- the job's register that holds the new entry until it is in the RAM
  Pend: record
    valid: boolean;
    phase: PendPhase;
    val: Val;
  end;

  JobPhase: enum {J_IDLE, J_NAME, J_SAMPLE, J_SPILL, J_UPDATE, J_WAIT, J_DONE};
  AheadState: enum {A_NONE, A_WAIT, A_OK, A_FAILED};

  Job: record
    phase: JobPhase;
    rollback: boolean;
    tokens: Tokens;
    n: Count;
    snap: Val;
    ahead: AheadState;
    next: PosCount;
    out: array[Pos] of boolean;
    failed: boolean;
    req: boolean;
    kind: Kind;
    answered: boolean;
    answer_ok: boolean;
  end;

var
  mem: Val;
  ram: Val;
  fault: boolean;
  stage: Stage;
  pend: Pend;
  job: Job;
  entries_left: 0..ENTRIES;
  errors_left: 0..ERRORS;
  idle_tick: boolean;

function wrap(p: Pos; offset: Int): Pos;
begin
  return (p + offset + 2 * R) % R;
end;

function min(a: Int; b: Int): Int;
begin
  if a < b then return a; else return b; end;
end;

function writes(t: Tokens): PosCount;
begin
  return min(t, R - 1);
end;

function names(v: Val; p: Pos): boolean;
begin
  for i: Depth do
    if i <= v.run & wrap(v.cur, -i) = p then return true; end;
  end;
  return false;
end;

-- the line as the next update or start would see it once the copy is done
function line_val(): Val;
begin
  if pend.valid & pend.phase = P_COPY then return pend.val; end;
  return ram;
end;

function line_names(p: Pos): boolean;
var v: Val;
begin
  v := line_val();
  return names(v, p);
end;

function same(a: Val; b: Val): boolean;
begin
  return a.st = b.st & a.cur = b.cur & a.run = b.run;
end;

function spills_out(): boolean;
begin
  for p: Pos do
    if job.out[p] then return true; end;
  end;
  return false;
end;

function quiet(): boolean;
begin
  return (job.phase = J_IDLE | job.phase = J_DONE) & !stage.valid & !pend.valid;
end;

-- the new entry, from the fields read when the update was accepted
function build(s: Stage): Val;
var v: Val; w: PosCount;
begin
  v := s.old;
  switch s.kind
  case U_AHEAD:
    v.run := min(v.run, R - 1 - writes(s.tokens));
  case U_COMMIT:
    w := writes(s.tokens);
    v.cur := wrap(v.cur, w);
    if s.tokens <= R - 2 then v.run := min(v.run + s.tokens, R - 2); else v.run := R - 2; end;
  case U_FAULT:
    v.st := CS_FAULTED;
  case U_ROLLBACK:
    if v.run < s.n then
      v.st := CS_FAULTED;
    else
      v.cur := wrap(v.cur, -s.n);
      v.run := v.run - s.n;
    end;
  end;
  return v;
end;

procedure clear_job();
begin
  undefine job;
  job.phase := J_IDLE;
  job.req := false;
  job.answered := false;
  for p: Pos do job.out[p] := false; end;
end;

startstate
begin
  -- a ring of 4 slots at its full run of 2
  mem.st := CS_ACTIVE;
  mem.cur := 0;
  mem.run := 2;
  ram := mem;
  fault := false;
  undefine stage;
  stage.valid := false;
  undefine pend;
  pend.valid := false;
  clear_job();
  entries_left := ENTRIES;
  errors_left := ERRORS;
  idle_tick := false;
end;

-- mel_sched takes the next entry of the context once the last one was answered
ruleset t: Tokens; n: Count; rollback: boolean do
  rule "next entry"
    (job.phase = J_IDLE | job.phase = J_DONE) & entries_left > 0 & (rollback | n = 1) & (!rollback | t = 1)
  ==>
  begin
    clear_job();
    entries_left := entries_left - 1;
    job.rollback := rollback;
    if rollback then
      job.n := n;
      job.kind := U_ROLLBACK;
      job.req := true;
      job.phase := J_WAIT;
    else
      job.tokens := t;
      job.phase := J_NAME;
    end;
  end;
end;

-- one clock edge
ruleset fill_beat: boolean; b: 0..2; sp: 0..R; serr: boolean; issue: boolean do
  rule "clock"
    (b = 0 | pend.valid & pend.phase = P_OUT)
    & (b != 2 | errors_left > 0)
    & (sp = R | job.out[sp])
    & (!serr | sp != R & errors_left > 0)
    & (!serr | b != 2)
    & (!issue | job.phase = J_SPILL)
  ==>
  var copy: boolean; answer: boolean; answer_ok: boolean; read: Val; v: Val; p: Pos;
      next_stage: Stage; next_pend: Pend;
  begin
    next_stage := stage;
    next_pend := pend;
    answer := false;
    answer_ok := false;

    -- write response and the copy into the RAM, which a fill beat of another line defers
    copy := false;
    if pend.valid & pend.phase = P_OUT & b = 1 then
      mem := pend.val;
      if !fill_beat then copy := true; else next_pend.phase := P_COPY; end;
      if !FIX_ANSWER_AT_COPY then answer := true; answer_ok := true; end;
    elsif pend.valid & pend.phase = P_OUT & b = 2 then
      errors_left := errors_left - 1;
      fault := true;
      undefine next_pend;
      next_pend.valid := false;
      answer := true;
    elsif pend.valid & pend.phase = P_COPY & !fill_beat then
      copy := true;
    end;
    if copy then
      undefine next_pend;
      next_pend.valid := false;
      if FIX_ANSWER_AT_COPY then answer := true; answer_ok := true; end;
    end;

    -- the RAM read of an update sees a copy in the same cycle
    if copy then read := pend.val; else read := ram; end;

    -- build stage
    if stage.valid then
      assert same(stage.old, mem) | fault "update built from fields older than the table entry";
      assert !pend.valid | pend.phase = P_COPY "second table write of the line";
      v := build(stage);
      next_pend.valid := true;
      next_pend.phase := P_REQ;
      next_pend.val := v;
      undefine next_stage;
      next_stage.valid := false;
    end;

    -- the request leaves from its register
    if pend.valid & pend.phase = P_REQ then
      next_pend.phase := P_OUT;
    end;

    -- accept: no update in the stage and no write of the line outstanding
    if job.req & !stage.valid & !(pend.valid & pend.phase != P_COPY) then
      next_stage.valid := true;
      next_stage.kind := job.kind;
      if job.kind = U_AHEAD | job.kind = U_COMMIT then next_stage.tokens := job.tokens; end;
      if job.kind = U_ROLLBACK then next_stage.n := job.n; end;
      next_stage.old := read;
      job.req := false;
    end;

    if copy then ram := pend.val; end;

    -- spill responses
    if sp != R then
      job.out[sp] := false;
      if serr then
        errors_left := errors_left - 1;
        job.failed := true;
      end;
    end;

    -- mel_sched: start, write-ahead, spills and the final update
    switch job.phase
    case J_NAME:
      job.phase := J_SAMPLE;
    case J_SAMPLE:
      -- the fields of the named line as they stand at the end of the naming cycle
      job.snap := line_val();
      assert same(job.snap, mem) | fault "start sees fields older than the table entry";
      if job.snap.st != CS_ACTIVE | fault then
        job.phase := J_DONE;
      else
        job.next := 1;
        job.failed := false;
        if job.snap.run > R - 1 - writes(job.tokens) then
          job.ahead := A_WAIT;
          job.kind := U_AHEAD;
          job.req := true;
        else
          job.ahead := A_NONE;
        end;
        job.phase := J_SPILL;
      end;
    case J_SPILL:
      if job.answered & job.ahead = A_WAIT then
        if job.answer_ok then job.ahead := A_OK; else job.ahead := A_FAILED; job.failed := true; end;
      end;
      if issue & !job.failed & job.next <= writes(job.tokens)
         & (job.next <= R - 1 - job.snap.run | job.ahead = A_OK
            | !FIX_HOLD_SPILL_FOR_AHEAD & job.ahead = A_WAIT & !job.req) then
        p := wrap(job.snap.cur, job.next);
        job.out[p] := true;
        job.next := job.next + 1;
      end;
      if !spills_out() & job.ahead != A_WAIT & !job.req
         & (job.failed | job.next > writes(job.tokens)) then
        if job.failed then job.kind := U_FAULT; else job.kind := U_COMMIT; end;
        job.req := true;
        job.phase := J_WAIT;
      end;
    case J_WAIT:
      if job.answered then
        job.phase := J_DONE;
      end;
    end;

    job.answered := answer;
    job.answer_ok := answer_ok;
    stage := next_stage;
    pend := next_pend;
  end;
end;

-- toggles so that a finished run is not taken for a deadlock
rule "idle"
  quiet()
==>
begin
  idle_tick := !idle_tick;
end;

invariant "no spill in flight into a slot that the table or the line names"
  forall p: Pos do
    !job.out[p] | (!names(mem, p) & !line_names(p))
  end;

invariant "a line with no update in flight holds the table entry"
  pend.valid | stage.valid | fault | same(ram, mem);

liveness "every entry is answered"
  quiet();

cover "a write-ahead is answered" job.phase = J_SPILL & job.ahead = A_OK;
cover "a copy waits for a fill beat" pend.valid & pend.phase = P_COPY;
cover "a spill fails after a write-ahead" job.phase = J_SPILL & job.ahead = A_OK & job.failed;
cover "a ROLLBACK beyond the run is refused"
  job.phase = J_WAIT & job.rollback & pend.valid & pend.val.st = CS_FAULTED;
cover "a commit follows an answered write-ahead" job.phase = J_WAIT & job.kind = U_COMMIT & job.ahead = A_OK;
