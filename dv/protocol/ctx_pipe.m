-- set to false to run the pipeline without the lookup interlock
const
  FIX_LOOKUP_INTERLOCK: true;

  NCTX: 2;
  NLINE: 2;
  MAXPIN: 2;
  NVER: 2;

type
  Ctx: 0..NCTX-1;
  Line: 0..NLINE-1;
  PinCount: 0..MAXPIN;
  Ver: 0..NVER-1;

  Op: enum {OP_PIN, OP_UNPIN, OP_WRITE, OP_INVALIDATE};
  LineState: enum {L_INVALID, L_FILLING, L_VALID};

  CacheLine: record
    st: LineState;
    ctx: Ctx;
    pins: PinCount;
    wr_out: boolean;
    wr_ver: Ver;
    ver: Ver;
    fill_out: boolean;
    fill_served: boolean;
    fill_ver: Ver;
  end;

  Stage1: record
    valid: boolean;
    op: Op;
    ctx: Ctx;
  end;

  Stage2: record
    valid: boolean;
    op: Op;
    ctx: Ctx;
    hit: boolean;
    line: Line;
  end;

var
  line: array[Line] of CacheLine;
  s1: Stage1;
  s2: Stage2;
  mem_ver: array[Ctx] of Ver;

  -- pins and table writes held by the requesters
  env_pins: array[Ctx] of PinCount;
  env_writing: array[Ctx] of boolean;
  idle_tick: boolean;

function resident(c: Ctx): boolean;
begin
  for i: Line do
    if line[i].st != L_INVALID & line[i].ctx = c then return true; end;
  end;
  return false;
end;

function line_of(c: Ctx): Line;
begin
  for i: Line do
    if line[i].st != L_INVALID & line[i].ctx = c then return i; end;
  end;
  error "context not resident";
end;

function victim_ok(i: Line): boolean;
begin
  return line[i].st = L_INVALID
       | (line[i].st = L_VALID & line[i].pins = 0 & !line[i].wr_out);
end;

function has_victim(): boolean;
begin
  for i: Line do
    if victim_ok(i) then return true; end;
  end;
  return false;
end;

function first_victim(): Line;
begin
  for i: Line do
    if victim_ok(i) then return i; end;
  end;
  error "no victim";
end;

function pending(c: Ctx; o: Op): boolean;
begin
  return (s1.valid & s1.op = o & s1.ctx = c) | (s2.valid & s2.op = o & s2.ctx = c);
end;

-- stage 1 holds its request for a cycle
function interlock(): boolean;
begin
  if !FIX_LOOKUP_INTERLOCK | !s2.valid then return false; end;
  if s2.ctx = s1.ctx then return true; end;
  if s2.op = OP_PIN & !s2.hit then return true; end;
  if s1.op = OP_PIN & !resident(s1.ctx) then return true; end;
  return false;
end;

-- stage 1 can pass its request on
function lookup_ready(): boolean;
begin
  if !s1.valid then return false; end;
  if interlock() then return false; end;
  switch s1.op
  case OP_PIN:
    return resident(s1.ctx) | has_victim();
  case OP_UNPIN:
    return true;
  case OP_WRITE:
    if !resident(s1.ctx) then return false; end;
    return line[line_of(s1.ctx)].st = L_VALID & !line[line_of(s1.ctx)].wr_out;
  case OP_INVALIDATE:
    if !resident(s1.ctx) then return true; end;
    return !line[line_of(s1.ctx)].wr_out;
  end;
  return false;
end;

function quiet(): boolean;
begin
  if s1.valid | s2.valid then return false; end;
  for i: Line do
    if line[i].wr_out | line[i].fill_out then return false; end;
  end;
  return true;
end;

procedure clear_line(i: Line);
begin
  undefine line[i];
  line[i].st := L_INVALID;
  line[i].pins := 0;
  line[i].wr_out := false;
  line[i].fill_out := false;
end;

procedure issue_fill(i: Line);
begin
  assert !line[i].wr_out "table entry read while its write is outstanding";
  assert !line[i].fill_out "second fill outstanding for one line";
  line[i].fill_out := true;
  line[i].fill_served := false;
  undefine line[i].fill_ver;
end;

startstate
begin
  for i: Line do clear_line(i); end;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  idle_tick := false;
  for c: Ctx do
    mem_ver[c] := 0;
    env_pins[c] := 0;
    env_writing[c] := false;
  end;
end;

-- the memory serves a table read at some point before its data returns
ruleset i: Line do
  rule "table read served"
    line[i].fill_out & !line[i].fill_served
  ==>
  begin
    line[i].fill_served := true;
    line[i].fill_ver := mem_ver[line[i].ctx];
  end;
end;

-- one clock edge: stage 2 updates the tables, one R and one B response land,
-- stage 1 registers its lookup of the tables as they were before this edge
ruleset take: boolean; op: Op; c: Ctx; r: 0..NLINE; b: 0..NLINE do
  rule "clock"
    (r = NLINE | (line[r].fill_out & line[r].fill_served))
    & (b = NLINE | line[b].wr_out)
    & (take | (op = OP_PIN & c = 0))
    & (!take
       | (!s1.valid | lookup_ready())
         & (op != OP_PIN | (env_pins[c] < MAXPIN & !pending(c, OP_PIN)))
         & (op != OP_UNPIN | (env_pins[c] > 0 & !env_writing[c] & !pending(c, OP_UNPIN) & !pending(c, OP_WRITE)))
         & (op != OP_WRITE | (env_pins[c] > 0 & !env_writing[c] & !pending(c, OP_UNPIN)))
         & (op != OP_INVALIDATE | !pending(c, OP_INVALIDATE)))
  ==>
  var next1: Stage1; next2: Stage2; i: Line;
  begin
    -- lookup from the tables before this edge
    undefine next2;
    next2.valid := false;
    next1 := s1;
    if s1.valid & lookup_ready() then
      next2.valid := true;
      next2.op := s1.op;
      next2.ctx := s1.ctx;
      next2.hit := resident(s1.ctx);
      if next2.hit then
        next2.line := line_of(s1.ctx);
      elsif s1.op = OP_PIN then
        next2.line := first_victim();
      end;
      undefine next1;
      next1.valid := false;
    end;

    -- stage 2 update
    if s2.valid then
      switch s2.op
      case OP_PIN:
        i := s2.line;
        if s2.hit then
          assert line[i].st != L_INVALID & line[i].ctx = s2.ctx "pin of a line that changed owner";
          line[i].pins := line[i].pins + 1;
        else
          assert victim_ok(i) "victim is pinned, filling or written";
          assert !resident(s2.ctx) "second line allocated for one context";
          clear_line(i);
          line[i].st := L_FILLING;
          line[i].ctx := s2.ctx;
          line[i].pins := 1;
          issue_fill(i);
        end;
        env_pins[s2.ctx] := env_pins[s2.ctx] + 1;
      case OP_UNPIN:
        i := line_of(s2.ctx);
        assert line[i].pins > 0 "pin count underflow";
        line[i].pins := line[i].pins - 1;
        env_pins[s2.ctx] := env_pins[s2.ctx] - 1;
      case OP_WRITE:
        i := s2.line;
        assert line[i].st = L_VALID & line[i].ctx = s2.ctx "table write built from a line that is not valid";
        assert !line[i].fill_out "table write while a read of the entry is outstanding";
        assert !line[i].wr_out "second table write outstanding";
        line[i].wr_out := true;
        line[i].wr_ver := (line[i].ver + 1) % NVER;
      case OP_INVALIDATE:
        if s2.hit then
          i := s2.line;
          if line[i].st = L_VALID & line[i].ctx = s2.ctx then
            issue_fill(i);
            line[i].st := L_FILLING;
          end;
        end;
      end;
    end;

    -- responses
    if r != NLINE then
      line[r].fill_out := false;
      line[r].ver := line[r].fill_ver;
      undefine line[r].fill_ver;
      line[r].fill_served := false;
      if line[r].st = L_FILLING then line[r].st := L_VALID; end;
    end;
    if b != NLINE then
      line[b].wr_out := false;
      mem_ver[line[b].ctx] := line[b].wr_ver;
      line[b].ver := line[b].wr_ver;
      undefine line[b].wr_ver;
      env_writing[line[b].ctx] := false;
    end;

    s2 := next2;
    s1 := next1;

    -- new request
    if take then
      assert !s1.valid "request accepted while stage 1 is busy";
      s1.valid := true;
      s1.op := op;
      s1.ctx := c;
      if op = OP_WRITE then env_writing[c] := true; end;
    end;
  end;
end;

-- toggles so that a finished run is not taken for a deadlock
rule "idle"
  quiet()
==>
begin
  idle_tick := !idle_tick;
end;

invariant "one line per context"
  forall i: Line do forall j: Line do
    i = j | line[i].st = L_INVALID | line[j].st = L_INVALID | line[i].ctx != line[j].ctx
  end end;

invariant "pin counts match the holders"
  forall c: Ctx do
    (resident(c) & line[line_of(c)].pins = env_pins[c]) | (!resident(c) & env_pins[c] = 0)
  end;

invariant "a valid line holds the table entry"
  forall i: Line do
    line[i].st != L_VALID | line[i].wr_out | line[i].fill_out | line[i].ver = mem_ver[line[i].ctx]
  end;

invariant "a filling line has its fill outstanding"
  forall i: Line do line[i].st != L_FILLING | line[i].fill_out end;

liveness "the pipeline drains"
  quiet();

cover "back-to-back lookups" s1.valid & s2.valid;
cover "a pin hits a filling line" exists i: Line do line[i].st = L_FILLING & line[i].pins > 1 end;
cover "a write waits for a refill" s1.valid & s1.op = OP_WRITE & resident(s1.ctx) & line[line_of(s1.ctx)].st = L_FILLING;
