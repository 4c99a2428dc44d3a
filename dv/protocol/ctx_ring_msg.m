-- set a switch to false to reproduce the case it closes
const
  FIX_WRITE_AHEAD: true;
  FIX_WAIT_FOR_WRITE_AHEAD: true;
  FIX_LINE_TAKES_WRITE_AHEAD: true;
  FIX_FRESH_RUN: true;
  FIX_ROLLBACK_FAULT: true;
  FIX_RING_COMMANDS: true;

  SIZE0: 4;
  SIZE1: 3;
  MAXR: 4;
  MAXT: 4;
  MAXN: 2;
  NENTRY: 3;
  QLEN: 2;

  JOBS: 2;
  CMDS: 2;
  ERRORS: 2;
  RESETS: 1;
  MAXSEQ: 5;
  MAXTAG: 5;

type
  Ring: 0..1;
  Pos: 0..MAXR-1;
  PosCount: 0..MAXR;
  Depth: 0..MAXR-2;
  Tokens: 1..MAXT;
  TokIdx: 0..MAXT;
  Count: 1..MAXN;
  Tag: 0..MAXTAG;
  Seq: 0..MAXSEQ;
  EntryIdx: 0..NENTRY-1;
  EntryCount: 0..NENTRY;
  QIdx: 0..QLEN-1;
  QCount: 0..QLEN;
  Int: -8..8;

  -- a state is named by the host sequence number of the job that made it and its token
  StateId: record
    seq: Seq;
    tok: TokIdx;
  end;

  CtxState: enum {CS_ACTIVE, CS_FAULTED};

  CtxEntry: record
    st: CtxState;
    ring: Ring;
    cur: Pos;
    run: Depth;
    fresh: boolean;
    tag: Tag;
  end;

  Area: record
    whole: boolean;
    id: StateId;
  end;

  Op: enum {O_JOB, O_ROLLBACK, O_MIGRATE, O_RESET, O_RESUME, O_INVALIDATE_ALL};

  Item: record
    op: Op;
    tokens: Tokens;
    n: Count;
    tag: Tag;
    seq: Seq;
    posted: boolean;
    dst: Ring;
  end;

  EState: enum {
    E_FREE, E_PINNED, E_RUN, E_COMMIT, E_TABLE_WR, E_FAULT, E_FAULT_WR,
    E_CMD_WAIT, E_INV_WAIT, E_DONE, E_DROPPED
  };
  Ahead: enum {WA_NONE, WA_WAIT, WA_OUT, WA_OK, WA_FAILED};
  Code: enum {R_OK, R_ABORTED, R_FAILED, R_STATE, R_FENCE};

  EntryRec: record
    st: EState;
    it: Item;
    abort: boolean;
    failed: boolean;
    snap: CtxEntry;
    ahead: Ahead;
    rd_out: boolean;
    rd_done: boolean;
    next: PosCount;
    dst: Ring;
    wr_out: array[Pos] of boolean;
    copy: StateId;
    wval: CtxEntry;
    commit_failed: boolean;
  end;

  LineState: enum {L_INVALID, L_FILLING, L_VALID};

  Line: record
    st: LineState;
    wr_out: boolean;
    val: CtxEntry;
    fill_out: boolean;
  end;

var
  table: CtxEntry;
  area: array[Ring] of array[Pos] of Area;
  src_of: array[Seq] of StateId;
  entry: array[EntryIdx] of EntryRec;
  next_entry: EntryCount;
  line: Line;
  fault_bit: boolean;

  cq: array[QIdx] of Item;
  cq_len: QCount;

  host_next: Tag;
  host_done: Tag;
  host_seq: Seq;
  posted_wait: boolean;
  host_recover: boolean;
  host_ring: Ring;
  ring_unsure: boolean;

  jobs_left: 0..JOBS;
  cmds_left: 0..CMDS;
  errors_left: 0..ERRORS;
  resets_left: 0..RESETS;
  idle_tick: boolean;

  seen_reset_in_writes: boolean;

function size(r: Ring): PosCount;
begin
  if r = 0 then return SIZE0; else return SIZE1; end;
end;

function wrap(r: Ring; p: Pos; offset: Int): Pos;
begin
  return (p + offset + 2 * size(r)) % size(r);
end;

function min(a: Int; b: Int): Int;
begin
  if a < b then return a; else return b; end;
end;

-- slots a job of t tokens writes
function writes(r: Ring; t: Tokens): PosCount;
begin
  return min(t, size(r) - 1);
end;

-- the state one token position before x
function pred(x: StateId): StateId;
var y: StateId;
begin
  if x.seq != 0 & x.tok = 1 then return src_of[x.seq]; end;
  assert x.tok > 0 "the zero state has no predecessor";
  y.seq := x.seq;
  y.tok := x.tok - 1;
  return y;
end;

function ancestor(x: StateId; n: Int): StateId;
var y: StateId;
begin
  y := x;
  for i: Depth do
    if i < n then y := pred(y); end;
  end;
  return y;
end;

function same(a: StateId; b: StateId): boolean;
begin
  return a.seq = b.seq & a.tok = b.tok;
end;

function retired(e: EntryIdx): boolean;
begin
  return entry[e].st = E_FREE | entry[e].st = E_DONE | entry[e].st = E_DROPPED;
end;

function busy(r: Ring; p: Pos): boolean;
begin
  for e: EntryIdx do
    if entry[e].st = E_RUN & entry[e].dst = r then
      if entry[e].wr_out[p] then return true; end;
    end;
  end;
  return false;
end;

-- every slot that v names is whole, untouched by a write in flight
function owned(v: CtxEntry): boolean;
begin
  if v.fresh then return true; end;
  for i: Depth do
    if i <= v.run then
      if !area[v.ring][wrap(v.ring, v.cur, -i)].whole then return false; end;
      if busy(v.ring, wrap(v.ring, v.cur, -i)) then return false; end;
    end;
  end;
  return true;
end;

-- slot cur - i holds the state i token positions before the state in cur
function chained(v: CtxEntry): boolean;
begin
  if v.fresh then return true; end;
  if !area[v.ring][v.cur].whole then return false; end;
  for i: Depth do
    if i > 0 & i <= v.run then
      if !area[v.ring][wrap(v.ring, v.cur, -i)].whole then return false; end;
      if !same(area[v.ring][wrap(v.ring, v.cur, -i)].id,
               pred(area[v.ring][wrap(v.ring, v.cur, 1 - i)].id)) then
        return false;
      end;
    end;
  end;
  return true;
end;

function has_context(e: EntryIdx): boolean;
begin
  return entry[e].it.op != O_INVALIDATE_ALL;
end;

function older_of_ctx_retired(e: EntryIdx): boolean;
begin
  for o: EntryIdx do
    if o < e & !retired(o) & has_context(o) then return false; end;
  end;
  return true;
end;

function older_all_retired(e: EntryIdx): boolean;
begin
  for o: EntryIdx do
    if o < e & !retired(o) then return false; end;
  end;
  return true;
end;

function pinned(): boolean;
begin
  for e: EntryIdx do
    if !retired(e) & has_context(e) then return true; end;
  end;
  return false;
end;

-- entries act in the order the host sent them; RESET may abort older ones already fetched
function host_order_ok(e: EntryIdx; aborting: boolean): boolean;
begin
  for o: EntryIdx do
    if o != e & !retired(o) & has_context(o) & entry[o].it.seq < entry[e].it.seq then
      if !aborting then return false; end;
    end;
  end;
  for q: QIdx do
    if q < cq_len then
      if cq[q].op != O_INVALIDATE_ALL & cq[q].seq < entry[e].it.seq then return false; end;
    end;
  end;
  return true;
end;

function migrate_sent(): boolean;
begin
  for q: QIdx do
    if q < cq_len then
      if cq[q].op = O_MIGRATE then return true; end;
    end;
  end;
  for e: EntryIdx do
    if !retired(e) & entry[e].it.op = O_MIGRATE then return true; end;
  end;
  return false;
end;

function context_quiet(): boolean;
begin
  if cq_len != 0 then return false; end;
  for e: EntryIdx do
    if !retired(e) then return false; end;
  end;
  return true;
end;

function quiet(): boolean;
begin
  return context_quiet() & !line.fill_out;
end;

function can_write(): boolean;
begin
  return line.st = L_VALID & !line.wr_out;
end;

function no_responses_due(e: EntryIdx): boolean;
begin
  if entry[e].rd_out | entry[e].ahead = WA_OUT then return false; end;
  for p: Pos do
    if entry[e].wr_out[p] then return false; end;
  end;
  return true;
end;

function names(v: CtxEntry; r: Ring; p: Pos): boolean;
begin
  if isundefined(v.ring) then return false; end;
  if v.fresh | v.ring != r then return false; end;
  for i: Depth do
    if i <= v.run & wrap(r, v.cur, -i) = p then return true; end;
  end;
  return false;
end;

-- slots an unfinished job or copy writes, which its commit will name
function targets(e: EntryIdx; r: Ring; p: Pos): boolean;
begin
  if isundefined(entry[e].snap.ring) then return false; end;
  if entry[e].it.op = O_JOB & entry[e].snap.ring = r then
    for i: Pos do
      if i > 0 & i <= writes(r, entry[e].it.tokens) & wrap(r, entry[e].snap.cur, i) = p then
        return true;
      end;
    end;
  end;
  if entry[e].it.op = O_MIGRATE & entry[e].it.dst = r then
    for i: Depth do
      if i <= min(entry[e].snap.run, size(r) - 2) & wrap(r, 0, -i) = p then return true; end;
    end;
  end;
  return false;
end;

-- forget what no entry can name again, so that equal futures make one state
procedure tidy();
var keep: boolean;
begin
  for r: Ring do
    for p: Pos do
      keep := names(table, r, p) | busy(r, p);
      if line.st = L_VALID then keep := keep | names(line.val, r, p); end;
      for e: EntryIdx do
        if !retired(e) then
          keep := keep | names(entry[e].wval, r, p) | names(entry[e].snap, r, p) | targets(e, r, p);
        end;
      end;
      if !keep then
        undefine area[r][p];
        area[r][p].whole := false;
      end;
    end;
  end;
  for s: Seq do
    keep := false;
    for r: Ring do
      for p: Pos do
        if area[r][p].whole then
          if area[r][p].id.seq = s then keep := true; end;
        end;
      end;
    end;
    for e: EntryIdx do
      if !retired(e) then
        if entry[e].it.seq = s then keep := true; end;
      end;
    end;
    if !keep then undefine src_of[s]; end;
  end;
end;

procedure issue_fill();
begin
  assert !line.wr_out "table entry read while a write to it is outstanding";
  assert !line.fill_out "second table read outstanding";
  line.fill_out := true;
end;

procedure drop_line();
begin
  undefine line;
  line.st := L_INVALID;
  line.wr_out := false;
  line.fill_out := false;
end;

procedure issue_table_write(e: EntryIdx; v: CtxEntry);
begin
  assert can_write() "table write from a line that is not valid or has a write outstanding";
  line.wr_out := true;
  entry[e].wval := v;
end;

-- the write reaches memory
procedure land(e: EntryIdx);
begin
  if entry[e].st = E_TABLE_WR & (entry[e].it.op = O_JOB | entry[e].it.op = O_ROLLBACK) then
    assert entry[e].it.tag = table.tag + 1 "commit skips or repeats an entry of the context";
  end;
  table := entry[e].wval;
end;

procedure retire(e: EntryIdx; code: Code);
begin
  assert !retired(e) "second completion record for one entry";

  -- host bookkeeping from the record
  if code = R_OK & host_recover & (entry[e].it.op = O_RESUME | entry[e].it.op = O_RESET)
     & cq_len = 0 & forall o: EntryIdx do o = e | retired(o) end then
    -- a failed table write may have landed, so the host reads the tag from the entry
    host_done := table.tag;
    host_next := table.tag + 1;
    host_recover := false;
  elsif code = R_OK & !isundefined(entry[e].it.tag) then
    if entry[e].it.tag > host_done then host_done := entry[e].it.tag; end;
  elsif code = R_FAILED | code = R_STATE then
    if entry[e].it.op != O_MIGRATE | fault_bit then host_recover := true; end;
  end;
  if entry[e].it.op = O_MIGRATE & code = R_OK then host_ring := entry[e].it.dst; end;
  if (entry[e].it.op = O_RESUME | entry[e].it.op = O_RESET) & code = R_OK then ring_unsure := false; end;
  if entry[e].it.posted & (FIX_RING_COMMANDS | entry[e].it.op != O_ROLLBACK) then
    posted_wait := false;
  end;

  undefine entry[e];
  entry[e].st := E_DONE;
  tidy();
end;

procedure start_writes(e: EntryIdx; r: Ring);
begin
  entry[e].dst := r;
  for p: Pos do entry[e].wr_out[p] := false; end;
  entry[e].rd_out := true;
  entry[e].rd_done := false;
  entry[e].failed := false;
  entry[e].st := E_RUN;
end;

procedure push(var q: array[QIdx] of Item; var len: QCount; it: Item);
begin
  q[len] := it;
  len := len + 1;
end;

-- a descriptor lands and is admitted at once, since every older one has landed
procedure fetch(e: EntryIdx; it: Item);
begin
  if it.op != O_INVALIDATE_ALL & line.st = L_INVALID then
    line.st := L_FILLING;
    undefine line.val;
    issue_fill();
  end;
  entry[e].st := E_PINNED;
  entry[e].it := it;
  entry[e].abort := false;
  entry[e].failed := false;
  entry[e].ahead := WA_NONE;
  entry[e].commit_failed := false;
  entry[e].rd_out := false;
  for p: Pos do entry[e].wr_out[p] := false; end;
end;

function new_item(op: Op; t: Tokens; n: Count; posted: boolean): Item;
var it: Item;
begin
  undefine it;
  it.op := op;
  if op = O_JOB then it.tokens := t; end;
  if op = O_ROLLBACK then it.n := n; end;
  if op = O_JOB | op = O_ROLLBACK | op = O_RESET then it.tag := host_next; end;
  if op = O_MIGRATE then it.dst := 1 - host_ring; end;
  it.seq := host_seq;
  it.posted := posted;
  return it;
end;

-- a ring of 4 slots at its full run of 2, or a fresh context
ruleset fresh: boolean do
  startstate
  begin
    table.st := CS_ACTIVE;
    table.ring := 0;
    table.cur := 0;
    table.fresh := fresh;
    table.tag := 0;
    if fresh then table.run := 0; else table.run := 2; end;
    for r: Ring do
      for p: Pos do
        undefine area[r][p];
        area[r][p].whole := false;
      end;
    end;
    if !fresh then
      for p: Pos do
        if p != 1 then
          area[0][p].whole := true;
          area[0][p].id.seq := 0;
          area[0][p].id.tok := (p + SIZE0 - 1) % SIZE0;
        end;
      end;
    end;
    for s: Seq do undefine src_of[s]; end;

    for e: EntryIdx do
      undefine entry[e];
      entry[e].st := E_FREE;
    end;
    next_entry := 0;
    drop_line();
    fault_bit := false;

    undefine cq;
    cq_len := 0;

    host_next := 1;
    host_done := 0;
    host_seq := 1;
    posted_wait := false;
    host_recover := false;
    host_ring := 0;
    ring_unsure := false;

    jobs_left := JOBS;
    cmds_left := CMDS;
    errors_left := ERRORS;
    resets_left := RESETS;
    idle_tick := false;

    seen_reset_in_writes := false;
  end;
end;

-- host

ruleset t: Tokens do
  rule "host submits a job"
    jobs_left > 0 & next_entry + cq_len < NENTRY & !posted_wait & !host_recover
    & host_next < MAXTAG & host_seq < MAXSEQ
  ==>
  var n: Count;
  begin
    undefine n;
    fetch(next_entry, new_item(O_JOB, t, n, false));
    next_entry := next_entry + 1;
    jobs_left := jobs_left - 1;
    host_next := host_next + 1;
    host_seq := host_seq + 1;
  end;
end;

-- a posted command is sent only when the context is quiet and its record is awaited,
-- except a ROLLBACK of a decode loop that has no ring to send it in
ruleset op: Op; n: Count; posted: boolean do
  rule "host sends a command"
    cmds_left > 0 & op != O_JOB & (op = O_ROLLBACK | n = 1)
    & !posted_wait & host_next < MAXTAG & host_seq < MAXSEQ
    & (host_recover -> posted & (op = O_RESUME | op = O_RESET))
    & (posted | FIX_RING_COMMANDS & op != O_RESUME)
    & (posted -> cq_len < QLEN & next_entry + cq_len < NENTRY) & (!posted -> next_entry < NENTRY)
    & (posted & (FIX_RING_COMMANDS | op != O_ROLLBACK) -> context_quiet())
    & (op = O_MIGRATE -> !migrate_sent() & !ring_unsure)
  ==>
  var t: Tokens;
  begin
    undefine t;
    if posted then
      push(cq, cq_len, new_item(op, t, n, true));
      if FIX_RING_COMMANDS | op != O_ROLLBACK then posted_wait := true; end;
    else
      fetch(next_entry, new_item(op, t, n, false));
      next_entry := next_entry + 1;
    end;
    if op = O_ROLLBACK | op = O_RESET then host_next := host_next + 1; end;
    cmds_left := cmds_left - 1;
    host_seq := host_seq + 1;
  end;
end;

-- joint reset of the engine and the memory side; a table write in flight may or may not land
ruleset lands: boolean do
  rule "engine reset"
    resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    for e: EntryIdx do
      if !retired(e) then
        if entry[e].st = E_RUN then
          for p: Pos do
            if entry[e].wr_out[p] then seen_reset_in_writes := true; end;
          end;
        end;
        if line.wr_out & lands & !isundefined(entry[e].wval.tag) then
          if entry[e].ahead = WA_OUT | entry[e].st = E_TABLE_WR | entry[e].st = E_FAULT_WR then
            land(e);
          end;
        end;
        undefine entry[e];
        entry[e].st := E_DROPPED;
      end;
    end;
    drop_line();
    fault_bit := false;
    undefine cq;
    cq_len := 0;
    host_done := table.tag;
    host_next := table.tag + 1;
    posted_wait := false;
    host_recover := false;
    host_ring := table.ring;
    ring_unsure := false;
    tidy();
  end;
end;

-- a ring descriptor is fetched as the host writes it, while the command queue may be held
-- by a full completion ring
rule "fetch from the command queue"
  cq_len > 0 & next_entry < NENTRY
==>
begin
  fetch(next_entry, cq[0]);
  next_entry := next_entry + 1;
  for q: QIdx do
    if q + 1 < cq_len then cq[q] := cq[q + 1]; end;
  end;
  cq_len := cq_len - 1;
  undefine cq[cq_len];
end;

-- no entry write is issued while the line fills, so the read is served when it returns
rule "table read returns"
  line.fill_out
==>
begin
  assert line.st = L_FILLING "fill response for a line that is not filling";
  assert !line.wr_out "table written while its read is outstanding";
  line.val := table;
  line.st := L_VALID;
  line.fill_out := false;
end;

-- jobs

ruleset e: EntryIdx do
  rule "aborted entry that has not started completes"
    entry[e].st = E_PINNED & entry[e].abort
  ==>
  begin
    retire(e, R_ABORTED);
  end;

  rule "job starts"
    entry[e].st = E_PINNED & entry[e].it.op = O_JOB & !entry[e].abort
    & older_of_ctx_retired(e) & line.st = L_VALID
  ==>
  var v: CtxEntry; w: PosCount;
  begin
    assert host_order_ok(e, false) "job runs ahead of an older entry of its context";
    v := line.val;
    if v.st != CS_ACTIVE | fault_bit then
      retire(e, R_STATE);
    else
      entry[e].snap := v;
      w := writes(v.ring, entry[e].it.tokens);
      if FIX_WRITE_AHEAD & !v.fresh & v.run > size(v.ring) - 1 - w then
        entry[e].ahead := WA_WAIT;
      end;
      entry[e].next := 1;
      start_writes(e, v.ring);
    end;
  end;

  rule "write-ahead issued"
    entry[e].st = E_RUN & entry[e].ahead = WA_WAIT & !entry[e].abort & !entry[e].failed
    & can_write()
  ==>
  var v: CtxEntry;
  begin
    v := line.val;
    v.run := min(v.run, size(v.ring) - 1 - writes(v.ring, entry[e].it.tokens));
    issue_table_write(e, v);
    entry[e].ahead := WA_OUT;
  end;
end;

ruleset e: EntryIdx; err: boolean; lands: boolean do
  rule "write-ahead returns"
    entry[e].st = E_RUN & entry[e].ahead = WA_OUT & (!err | errors_left > 0) & (!lands | err)
  ==>
  begin
    line.wr_out := false;
    if err then
      errors_left := errors_left - 1;
      if lands then land(e); end;
      entry[e].ahead := WA_FAILED;
      entry[e].failed := true;
      fault_bit := true;
    else
      land(e);
      if FIX_LINE_TAKES_WRITE_AHEAD then line.val := entry[e].wval; end;
      entry[e].ahead := WA_OK;
    end;
    undefine entry[e].wval;
    tidy();
  end;
end;

ruleset e: EntryIdx; err: boolean do
  rule "state read returns"
    entry[e].st = E_RUN & entry[e].rd_out & (!err | errors_left > 0)
  ==>
  var v: CtxEntry; x: StateId;
  begin
    v := entry[e].snap;
    entry[e].rd_out := false;
    entry[e].rd_done := true;
    if err then
      errors_left := errors_left - 1;
      entry[e].failed := true;
    elsif entry[e].it.op = O_JOB then
      if v.fresh then
        src_of[entry[e].it.seq].seq := 0;
        src_of[entry[e].it.seq].tok := 0;
      else
        assert area[v.ring][v.cur].whole "read of a slot with a failed or missing write";
        src_of[entry[e].it.seq] := area[v.ring][v.cur].id;
      end;
    else
      -- copy read of slot cur - next into the copy buffer
      x := area[v.ring][wrap(v.ring, v.cur, -entry[e].next)].id;
      assert area[v.ring][wrap(v.ring, v.cur, -entry[e].next)].whole "copy of a slot with a failed or missing write";
      assert same(x, ancestor(area[v.ring][v.cur].id, entry[e].next)) "copy of a slot outside the run";
      entry[e].copy := x;
    end;
  end;
end;

ruleset e: EntryIdx do
  rule "snapshot write issued"
    entry[e].st = E_RUN & entry[e].it.op = O_JOB & !entry[e].abort & entry[e].rd_done
    & !isundefined(src_of[entry[e].it.seq].seq)
    & entry[e].next <= writes(entry[e].snap.ring, entry[e].it.tokens)
    & (entry[e].snap.fresh
       | entry[e].next <= size(entry[e].snap.ring) - 1 - entry[e].snap.run
       | entry[e].ahead = WA_OK | entry[e].ahead = WA_NONE
       | !FIX_WAIT_FOR_WRITE_AHEAD & entry[e].ahead = WA_OUT)
  ==>
  var p: Pos;
  begin
    p := wrap(entry[e].dst, entry[e].snap.cur, entry[e].next);
    entry[e].wr_out[p] := true;
    area[entry[e].dst][p].whole := false;
    undefine area[entry[e].dst][p].id;
    entry[e].next := entry[e].next + 1;
  end;
end;

ruleset e: EntryIdx; p: Pos; err: boolean do
  rule "state write returns"
    entry[e].st = E_RUN & entry[e].wr_out[p] & (!err | errors_left > 0)
  ==>
  var v: CtxEntry; w: PosCount;
  begin
    v := entry[e].snap;
    entry[e].wr_out[p] := false;
    if err then
      errors_left := errors_left - 1;
      entry[e].failed := true;
    elsif entry[e].it.op = O_JOB then
      w := writes(v.ring, entry[e].it.tokens);
      area[v.ring][p].whole := true;
      area[v.ring][p].id.seq := entry[e].it.seq;
      area[v.ring][p].id.tok := entry[e].it.tokens - w + (p - v.cur + size(v.ring)) % size(v.ring);
    else
      area[entry[e].dst][p].whole := true;
      area[entry[e].dst][p].id := entry[e].copy;
      undefine entry[e].copy;
      entry[e].next := entry[e].next + 1;
      if entry[e].next <= min(v.run, size(entry[e].dst) - 2) & !entry[e].abort then
        entry[e].rd_out := true;
        entry[e].rd_done := false;
      end;
    end;
  end;
end;

-- a copy half is drained only when its read returned OKAY
ruleset e: EntryIdx do
  rule "copy write issued"
    entry[e].st = E_RUN & entry[e].it.op = O_MIGRATE & entry[e].rd_done & !entry[e].failed
    & !isundefined(entry[e].copy.seq) & !entry[e].abort
  ==>
  var p: Pos;
  begin
    p := wrap(entry[e].dst, 0, -entry[e].next);
    entry[e].wr_out[p] := true;
    area[entry[e].dst][p].whole := false;
    entry[e].rd_done := false;
  end;

  rule "job or copy ends"
    entry[e].st = E_RUN & no_responses_due(e)
    & (entry[e].abort | entry[e].failed
       | entry[e].it.op = O_JOB & entry[e].next > writes(entry[e].snap.ring, entry[e].it.tokens)
       | entry[e].it.op = O_MIGRATE & entry[e].next > min(entry[e].snap.run, size(entry[e].dst) - 2))
  ==>
  begin
    if entry[e].abort then
      retire(e, R_ABORTED);
    elsif entry[e].failed & entry[e].it.op = O_MIGRATE then
      -- a failed copy leaves the context on its old ring, unfaulted
      retire(e, R_FAILED);
    elsif entry[e].failed then
      entry[e].st := E_FAULT;
      fault_bit := true;
    else
      entry[e].st := E_COMMIT;
    end;
    undefine entry[e].wr_out;
    undefine entry[e].copy;
    entry[e].rd_out := false;
  end;

  rule "stopped entry drops its table write"
    (entry[e].st = E_COMMIT | entry[e].st = E_FAULT) & entry[e].abort
  ==>
  begin
    retire(e, R_ABORTED);
  end;

  rule "commit write issued"
    entry[e].st = E_COMMIT & !entry[e].abort & can_write()
  ==>
  var v: CtxEntry; t: Tokens; r: PosCount;
  begin
    v := line.val;
    if entry[e].it.op = O_JOB then
      t := entry[e].it.tokens;
      r := size(v.ring);
      v.cur := wrap(v.ring, v.cur, writes(v.ring, t));
      if v.fresh & FIX_FRESH_RUN then
        v.run := min(t - 1, r - 2);
      elsif t <= r - 2 then
        v.run := min(v.run + t, r - 2);
      else
        v.run := r - 2;
      end;
      v.fresh := false;
      v.tag := entry[e].it.tag;
    else
      v.ring := entry[e].dst;
      v.cur := 0;
      v.run := min(entry[e].snap.run, size(entry[e].dst) - 2);
    end;
    issue_table_write(e, v);
    entry[e].st := E_TABLE_WR;
  end;

  rule "FAULTED write issued"
    entry[e].st = E_FAULT & !entry[e].abort & can_write()
  ==>
  var v: CtxEntry;
  begin
    v := line.val;
    v.st := CS_FAULTED;
    issue_table_write(e, v);
    entry[e].st := E_FAULT_WR;
  end;
end;

-- a failed table write may or may not have reached memory
ruleset e: EntryIdx; err: boolean; lands: boolean do
  rule "table write returns"
    (entry[e].st = E_TABLE_WR | entry[e].st = E_FAULT_WR) & line.wr_out
    & (!err | errors_left > 0) & (!lands | err)
  ==>
  begin
    line.wr_out := false;
    if err then
      errors_left := errors_left - 1;
      if lands then land(e); end;
    else
      land(e);
      line.val := entry[e].wval;
    end;

    if entry[e].st = E_FAULT_WR then
      if err then line.val.st := CS_FAULTED; end;
      retire(e, R_FAILED);
    elsif err then
      -- the host cannot tell which ring the table names until an entry write returns OKAY
      if entry[e].it.op = O_MIGRATE then ring_unsure := true; end;
      undefine entry[e].wval;
      entry[e].failed := true;
      entry[e].commit_failed := true;
      entry[e].st := E_FAULT;
      fault_bit := true;
      tidy();
    else
      if entry[e].it.op = O_RESET | entry[e].it.op = O_RESUME then fault_bit := false; end;
      retire(e, R_OK);
    end;
  end;
end;

-- commands

ruleset e: EntryIdx do
  rule "ROLLBACK acts"
    entry[e].st = E_PINNED & entry[e].it.op = O_ROLLBACK & !entry[e].abort
    & older_of_ctx_retired(e) & can_write()
  ==>
  var v: CtxEntry; n: Count; x: StateId;
  begin
    assert host_order_ok(e, false) "ROLLBACK acts out of host order";
    v := line.val;
    n := entry[e].it.n;
    if v.st != CS_ACTIVE | fault_bit then
      retire(e, R_STATE);
    elsif v.fresh | v.run < n then
      if FIX_ROLLBACK_FAULT then
        v.st := CS_FAULTED;
        fault_bit := true;
        issue_table_write(e, v);
        entry[e].st := E_FAULT_WR;
      else
        retire(e, R_FAILED);
      end;
    else
      x := area[v.ring][wrap(v.ring, v.cur, -n)].id;
      assert same(x, ancestor(area[v.ring][v.cur].id, n)) "ROLLBACK returns a state that is not n positions back";
      v.cur := wrap(v.ring, v.cur, -n);
      v.run := v.run - n;
      v.tag := entry[e].it.tag;
      issue_table_write(e, v);
      entry[e].st := E_TABLE_WR;
    end;
  end;

  rule "MIGRATE acts"
    entry[e].st = E_PINNED & entry[e].it.op = O_MIGRATE & !entry[e].abort
    & older_of_ctx_retired(e) & can_write()
  ==>
  var v: CtxEntry;
  begin
    assert host_order_ok(e, false) "MIGRATE acts out of host order";
    v := line.val;
    assert entry[e].it.dst != v.ring "MIGRATE onto the ring the context is on";
    if v.fresh then
      v.ring := entry[e].it.dst;
      v.cur := 0;
      v.run := 0;
      entry[e].dst := v.ring;
      issue_table_write(e, v);
      entry[e].st := E_TABLE_WR;
    else
      entry[e].snap := v;
      entry[e].next := 0;
      start_writes(e, entry[e].it.dst);
    end;
  end;

  rule "RESET aborts older entries"
    entry[e].st = E_PINNED & entry[e].it.op = O_RESET
  ==>
  begin
    assert host_order_ok(e, true) "RESET acts ahead of an older entry it cannot abort";
    for o: EntryIdx do
      if o < e & !retired(o)
         & (entry[o].it.op = O_JOB | entry[o].it.op = O_MIGRATE | entry[o].it.op = O_ROLLBACK) then
        if entry[o].st != E_TABLE_WR & entry[o].st != E_FAULT_WR then
          entry[o].abort := true;
        end;
      end;
    end;
    entry[e].st := E_CMD_WAIT;
  end;

  rule "RESET writes the entry"
    entry[e].st = E_CMD_WAIT & older_of_ctx_retired(e) & can_write()
  ==>
  var v: CtxEntry;
  begin
    v := line.val;
    v.st := CS_ACTIVE;
    v.cur := 0;
    v.run := 0;
    v.fresh := true;
    v.tag := entry[e].it.tag;
    issue_table_write(e, v);
    entry[e].st := E_TABLE_WR;
  end;

  rule "RESUME acts"
    entry[e].st = E_PINNED & entry[e].it.op = O_RESUME
    & older_of_ctx_retired(e) & can_write()
  ==>
  var v: CtxEntry;
  begin
    assert host_order_ok(e, false) "RESUME acts out of host order";
    v := line.val;
    v.st := CS_ACTIVE;
    issue_table_write(e, v);
    entry[e].st := E_TABLE_WR;
  end;

  rule "INVALIDATE-all acts"
    entry[e].st = E_PINNED & entry[e].it.op = O_INVALIDATE_ALL
    & older_all_retired(e) & !line.wr_out
  ==>
  begin
    if line.st = L_VALID then
      if pinned() then
        line.st := L_FILLING;
        issue_fill();
      else
        drop_line();
      end;
    end;
    entry[e].st := E_INV_WAIT;
  end;

  rule "INVALIDATE-all completes"
    entry[e].st = E_INV_WAIT & line.st != L_FILLING
  ==>
  begin
    retire(e, R_FENCE);
  end;
end;

-- toggles so that a finished run is not taken for a deadlock
rule "idle"
  quiet()
==>
begin
  idle_tick := !idle_tick;
end;

-- invariants

invariant "the table names only whole slots that no write in flight touches"
  owned(table);

invariant "the line names only whole slots that no write in flight touches"
  line.st != L_VALID | owned(line.val);

invariant "each slot of the table's run holds the state one position before the next"
  chained(table);

invariant "each slot of the line's run holds the state one position before the next"
  line.st != L_VALID | chained(line.val);

invariant "a filled line holds the table entry"
  line.st != L_VALID | line.wr_out | line.fill_out | fault_bit
  | (line.val.st = table.st & line.val.ring = table.ring & line.val.cur = table.cur
     & line.val.run = table.run & line.val.fresh = table.fresh & line.val.tag = table.tag);

invariant "no two entries of the context run at once"
  forall a: EntryIdx do forall b: EntryIdx do
    a = b | entry[a].st != E_RUN | entry[b].st != E_RUN
  end end;

liveness "every entry completes"
  quiet();

cover "a write-ahead fails"
  exists e: EntryIdx do entry[e].st = E_RUN & entry[e].ahead = WA_FAILED end;
cover "a job fails after one of its snapshot writes returned OKAY"
  exists e: EntryIdx do
    entry[e].st = E_RUN & entry[e].it.op = O_JOB & entry[e].failed & entry[e].ahead != WA_FAILED
    & exists p: Pos do area[entry[e].dst][p].whole & area[entry[e].dst][p].id.seq = entry[e].it.seq end
  end;
cover "a commit write fails"
  exists e: EntryIdx do entry[e].st = E_FAULT & entry[e].it.op = O_JOB & entry[e].commit_failed end;
cover "an engine reset meets snapshot writes in flight" seen_reset_in_writes;
cover "a ROLLBACK from the ring writes the entry"
  exists e: EntryIdx do entry[e].st = E_TABLE_WR & entry[e].it.op = O_ROLLBACK & !entry[e].it.posted end;
cover "a ROLLBACK from the command queue writes the entry"
  exists e: EntryIdx do entry[e].st = E_TABLE_WR & entry[e].it.op = O_ROLLBACK & entry[e].it.posted end;
cover "a ROLLBACK beyond the run faults the context"
  exists e: EntryIdx do entry[e].st = E_FAULT_WR & entry[e].it.op = O_ROLLBACK end;
cover "a MIGRATE moves a run"
  exists e: EntryIdx do entry[e].st = E_TABLE_WR & entry[e].it.op = O_MIGRATE & entry[e].wval.run > 0 end;
cover "a ROLLBACK writes the entry on the new ring"
  exists e: EntryIdx do entry[e].st = E_TABLE_WR & entry[e].it.op = O_ROLLBACK & entry[e].wval.ring = 1 end;
cover "a write-ahead waits for a refill"
  exists e: EntryIdx do entry[e].st = E_RUN & entry[e].ahead = WA_WAIT & line.st = L_FILLING end;
cover "an aborted job waits for its write-ahead"
  exists e: EntryIdx do entry[e].st = E_RUN & entry[e].ahead = WA_OUT & entry[e].abort end;
