-- set a switch to false to reproduce the case it closes
const
  FIX_ADMIT_ORDER: true;
  FIX_FILLING_NO_VICTIM: true;
  FIX_HOLD_WRITE_ON_FILL: true;
  FIX_RING_HALT: true;
  FIX_FILL_ERROR_CLEAN: true;
  FIX_FAULT_BIT: true;
  FIX_COPY_ERROR_CLEAN: true;

  NCTX: 2;
  NSLOT: 3;
  NCACHE: 1;
  NFILL: 2;
  NPHYS: 3;
  MAXTAG: 4;

  JOBS: 2;
  CMDS: 2;
  ERRORS: 2;
  RESETS: 1;
  PROFILE_COMMITS: 2;

type
  Ctx: 0..NCTX-1;
  Slot: 0..NSLOT-1;
  SlotCount: 0..NSLOT;
  CacheIdx: 0..NCACHE-1;
  FillIdx: 0..NFILL-1;
  Phys: 0..NPHYS-1;
  Sel: 0..1;
  Bank: 0..1;
  Tag: 0..MAXTAG;

  CtxState: enum {CS_INVALID, CS_ACTIVE, CS_SUSPENDED, CS_FAULTED};

  Entry: record
    st: CtxState;
    sel: Sel;
    fresh: boolean;
    tag: Tag;
    area_a: Phys;
    area_b: Phys;
    junk: boolean;
  end;

  Area: record
    ok: boolean;
    tag: Tag;
    garbled: boolean;
  end;

  SlotState: enum {
    E_FREE, E_FETCH, E_LANDED, E_PINNED, E_RUN, E_COMMIT,
    E_TABLE_WR, E_FAULT, E_FAULT_WR, E_CMD_WAIT, E_INV_WAIT, E_DONE, E_DROPPED
  };
  Kind: enum {K_JOB, K_CMD};
  Cmd: enum {C_RESET, C_DELETE, C_SUSPEND, C_RESUME, C_MIGRATE, C_INVALIDATE, C_INVALIDATE_ALL};
  Txn: enum {T_NONE, T_DESC, T_READ, T_WRITE, T_TABLE};
  Stop: enum {S_NONE, S_ABORT, S_READ_ERROR};
  Code: enum {R_OK, R_ABORTED, R_FAILED, R_DESC_READ, R_HALTED, R_CTX_READ, R_CTX_STATE, R_FENCE};

  SlotRec: record
    st: SlotState;
    kind: Kind;
    cmd: Cmd;
    hctx: Ctx;
    ctx: Ctx;
    tag: Tag;
    txn: Txn;
    wval: Entry;
    snap: Entry;
    src: Phys;
    dst: Phys;
    bank: Bank;
    ver: boolean;
    stop: Stop;
    halted: boolean;
    failed: boolean;
    garbled: boolean;
  end;

  CacheLine: record
    st: enum {L_INVALID, L_FILLING, L_VALID};
    ctx: Ctx;
    pins: SlotCount;
    wr_out: boolean;
    val: Entry;
  end;

  Fill: record
    valid: boolean;
    line: CacheIdx;
    ctx: Ctx;
    served: boolean;
    err: boolean;
    data: Entry;
  end;

var
  table: array[Ctx] of Entry;
  area: array[Ctx] of array[Phys] of Area;
  slot: array[Slot] of SlotRec;
  next_slot: SlotCount;
  cache: array[CacheIdx] of CacheLine;
  fill: array[FillIdx] of Fill;
  fault_bit: array[Ctx] of boolean;
  ring_halted: boolean;

  prof_cur: Bank;
  prof_ver: array[Bank] of boolean;
  prof_refs: array[Bank] of SlotCount;

  copy_failed_seen: boolean;
  migrate_aborted_seen: boolean;

  jobs_left: 0..JOBS;
  cmds_left: 0..CMDS;
  errors_left: 0..ERRORS;
  resets_left: 0..RESETS;
  commits_left: 0..PROFILE_COMMITS;
  host_next: array[Ctx] of Tag;
  host_done: array[Ctx] of Tag;
  idle_tick: boolean;

function phys(v: Entry; s: Sel): Phys;
begin
  if s = 0 then return v.area_a; else return v.area_b; end;
end;

-- the host gives a MIGRATE an area that the entry does not name
function spare(v: Entry): Phys;
begin
  for p: Phys do
    if p != v.area_a & p != v.area_b then return p; end;
  end;
  error "no spare area";
end;

function retired(s: Slot): boolean;
begin
  return slot[s].st = E_FREE | slot[s].st = E_DONE | slot[s].st = E_DROPPED;
end;

function landed(s: Slot): boolean;
begin
  return slot[s].st != E_FETCH;
end;

function older_landed(s: Slot): boolean;
begin
  for o: Slot do
    if o < s & !landed(o) then return false; end;
  end;
  return true;
end;

-- older entries of the context as the engine sees them
function older_of_ctx_retired(s: Slot; c: Ctx): boolean;
begin
  for o: Slot do
    if o < s & !retired(o) & landed(o) then
      if slot[o].kind = K_JOB | slot[o].cmd != C_INVALIDATE_ALL then
        if slot[o].ctx = c then return false; end;
      end;
    end;
  end;
  return true;
end;

function older_all_retired(s: Slot): boolean;
begin
  for o: Slot do
    if o < s & !retired(o) then return false; end;
  end;
  return true;
end;

-- order check on the host's view, which knows every context before its descriptor lands
-- a second command only races a MIGRATE: RESET or DELETE behind it, or the MIGRATE itself
-- behind INVALIDATE with ALL
function second_cmd_ok(c: Ctx; k: Cmd): boolean;
begin
  for s: Slot do
    if !retired(s) then
      if slot[s].kind = K_CMD then
        if slot[s].cmd = C_MIGRATE & slot[s].hctx = c & (k = C_RESET | k = C_DELETE) then
          return true;
        end;
        if slot[s].cmd = C_INVALIDATE_ALL & k = C_MIGRATE then return true; end;
      end;
    end;
  end;
  return false;
end;

function host_order_ok(s: Slot; c: Ctx; aborting: boolean): boolean;
begin
  for o: Slot do
    if o < s & !retired(o) then
      if slot[o].kind = K_JOB | slot[o].cmd != C_INVALIDATE_ALL then
        if slot[o].hctx = c then
          if !(aborting & landed(o)) then return false; end;
        end;
      end;
    end;
  end;
  return true;
end;

function older_admitted(s: Slot): boolean;
begin
  for o: Slot do
    if o < s & (slot[o].st = E_FETCH | slot[o].st = E_LANDED) then return false; end;
  end;
  return true;
end;

function may_admit(s: Slot): boolean;
begin
  return !FIX_ADMIT_ORDER | older_admitted(s);
end;

function may_start(s: Slot): boolean;
begin
  return !FIX_ADMIT_ORDER | older_landed(s);
end;

function line_of(c: Ctx): CacheIdx;
begin
  for i: CacheIdx do
    if cache[i].st != L_INVALID & cache[i].ctx = c then return i; end;
  end;
  error "no cache line for the context";
end;

function cached(c: Ctx): boolean;
begin
  for i: CacheIdx do
    if cache[i].st != L_INVALID & cache[i].ctx = c then return true; end;
  end;
  return false;
end;

function victim_ok(i: CacheIdx): boolean;
begin
  if cache[i].pins != 0 | cache[i].wr_out then return false; end;
  if cache[i].st = L_FILLING then return !FIX_FILLING_NO_VICTIM; end;
  return true;
end;

function fill_pending(i: CacheIdx): boolean;
begin
  for f: FillIdx do
    if fill[f].valid & fill[f].line = i then return true; end;
  end;
  return false;
end;

function write_pending(c: Ctx): boolean;
begin
  for s: Slot do
    if !retired(s) & slot[s].txn = T_TABLE then
      if slot[s].ctx = c then return true; end;
    end;
  end;
  return false;
end;

function can_write(c: Ctx): boolean;
var i: CacheIdx;
begin
  if !cached(c) then return false; end;
  i := line_of(c);
  if cache[i].wr_out then return false; end;
  return cache[i].st = L_VALID | (!FIX_HOLD_WRITE_ON_FILL & cache[i].st = L_FILLING & !isundefined(cache[i].val.tag));
end;

function in_array(s: Slot): boolean;
begin
  return slot[s].st = E_RUN | slot[s].st = E_COMMIT | slot[s].st = E_TABLE_WR
       | slot[s].st = E_FAULT | slot[s].st = E_FAULT_WR;
end;

function quiet(): boolean;
begin
  for s: Slot do
    if !retired(s) then return false; end;
  end;
  for f: FillIdx do
    if fill[f].valid then return false; end;
  end;
  return true;
end;

procedure issue_fill(i: CacheIdx; c: Ctx);
var placed: boolean;
begin
  assert !write_pending(c) "table entry read while a write to it is outstanding";
  placed := false;
  for f: FillIdx do
    if !placed & !fill[f].valid then
      fill[f].valid := true;
      fill[f].line := i;
      fill[f].ctx := c;
      fill[f].served := false;
      fill[f].err := false;
      placed := true;
    end;
  end;
  assert placed "fill tracking overflow";
end;

procedure unpin(s: Slot);
var i: CacheIdx;
begin
  for j: CacheIdx do
    if cache[j].st != L_INVALID | cache[j].pins != 0 then
      if cache[j].ctx = slot[s].ctx then i := j; end;
    end;
  end;
  assert cache[i].pins > 0 "pin count underflow";
  cache[i].pins := cache[i].pins - 1;
  if cache[i].st = L_INVALID & cache[i].pins = 0 then
    undefine cache[i];
    cache[i].st := L_INVALID;
    cache[i].pins := 0;
    cache[i].wr_out := false;
  end;
end;

function holds_pin(s: Slot): boolean;
begin
  if slot[s].kind = K_CMD & (slot[s].cmd = C_INVALIDATE | slot[s].cmd = C_INVALIDATE_ALL) then
    return false;
  end;
  return slot[s].st != E_FETCH & slot[s].st != E_LANDED;
end;

procedure retire(s: Slot; code: Code);
var c: Ctx;
begin
  assert !retired(s) "second completion record for one descriptor";
  c := slot[s].hctx;

  if holds_pin(s) then unpin(s); end;
  if slot[s].kind = K_JOB & holds_pin(s) then
    prof_refs[slot[s].bank] := prof_refs[slot[s].bank] - 1;
  end;

  -- host bookkeeping from the record
  if slot[s].kind = K_JOB then
    if code = R_OK then
      if slot[s].tag > host_done[c] then host_done[c] := slot[s].tag; end;
    elsif code != R_ABORTED then
      host_next[c] := host_done[c] + 1;
    end;
  elsif code = R_FAILED & (slot[s].cmd = C_RESET | slot[s].cmd = C_DELETE) then
    -- the host reads the entry to find the last committed tag
    host_done[c] := table[c].tag;
    host_next[c] := table[c].tag + 1;
  end;

  undefine slot[s];
  slot[s].st := E_DONE;
  slot[s].txn := T_NONE;
end;

-- jobs waiting on a failed fill complete with CTX_READ, running ones stop first
procedure fail_fill(i: CacheIdx; c: Ctx);
begin
  for s: Slot do
    if !retired(s) & landed(s) then
      if slot[s].ctx = c & (slot[s].kind = K_JOB | slot[s].cmd != C_INVALIDATE_ALL) then
        if slot[s].st = E_PINNED | slot[s].st = E_INV_WAIT | slot[s].st = E_CMD_WAIT then
          retire(s, R_CTX_READ);
        elsif slot[s].st = E_COMMIT | slot[s].st = E_FAULT then
          retire(s, R_CTX_READ);
        elsif in_array(s) then
          slot[s].stop := S_READ_ERROR;
        end;
      end;
    end;
  end;
  if FIX_FAULT_BIT then fault_bit[c] := true; end;
end;

procedure enter_fault(s: Slot);
begin
  slot[s].st := E_FAULT;
  slot[s].txn := T_NONE;
  slot[s].failed := true;
  if FIX_FAULT_BIT then fault_bit[slot[s].ctx] := true; end;
end;

procedure stop_job(s: Slot);
begin
  if slot[s].stop = S_ABORT & slot[s].kind = K_CMD then migrate_aborted_seen := true; end;
  if slot[s].stop = S_ABORT then retire(s, R_ABORTED); else retire(s, R_CTX_READ); end;
end;

procedure issue_table_write(s: Slot; v: Entry; next: SlotState);
var i: CacheIdx;
begin
  i := line_of(slot[s].ctx);
  assert !cache[i].wr_out "second table write outstanding for one entry";
  cache[i].wr_out := true;
  slot[s].wval := v;
  slot[s].txn := T_TABLE;
  slot[s].st := next;
end;

startstate
begin
  -- context 0 holds state in area A, context 1 is fresh
  for c: Ctx do
    table[c].st := CS_ACTIVE;
    table[c].sel := 0;
    table[c].fresh := c = 1;
    table[c].tag := 0;
    table[c].area_a := 0;
    table[c].area_b := 1;
    table[c].junk := false;
    for p: Phys do
      area[c][p].ok := false;
      area[c][p].garbled := false;
      undefine area[c][p].tag;
    end;
    fault_bit[c] := false;
    host_next[c] := 1;
    host_done[c] := 0;
  end;
  area[0][0].ok := true;
  area[0][0].tag := 0;

  for s: Slot do
    undefine slot[s];
    slot[s].st := E_FREE;
    slot[s].txn := T_NONE;
  end;
  next_slot := 0;

  for i: CacheIdx do
    undefine cache[i];
    cache[i].st := L_INVALID;
    cache[i].pins := 0;
    cache[i].wr_out := false;
  end;
  for f: FillIdx do
    undefine fill[f];
    fill[f].valid := false;
  end;
  ring_halted := false;
  idle_tick := false;

  prof_cur := 0;
  prof_ver[0] := false;
  prof_ver[1] := true;
  prof_refs[0] := 0;
  prof_refs[1] := 0;

  copy_failed_seen := false;
  migrate_aborted_seen := false;

  jobs_left := JOBS;
  cmds_left := CMDS;
  errors_left := ERRORS;
  resets_left := RESETS;
  commits_left := PROFILE_COMMITS;
end;

-- host

ruleset c: Ctx do
  rule "host submits a job"
    jobs_left > 0 & next_slot < NSLOT & host_next[c] < MAXTAG & !ring_halted
  ==>
  var s: Slot;
  begin
    s := next_slot;
    next_slot := next_slot + 1;
    jobs_left := jobs_left - 1;
    slot[s].kind := K_JOB;
    slot[s].hctx := c;
    slot[s].tag := host_next[c];
    host_next[c] := host_next[c] + 1;
    slot[s].stop := S_NONE;
    slot[s].halted := false;
    slot[s].failed := false;
    slot[s].garbled := false;
    slot[s].st := E_FETCH;
    slot[s].txn := T_DESC;
  end;
end;

ruleset c: Ctx; k: Cmd do
  rule "host posts a command"
    cmds_left > 0 & next_slot < NSLOT & (cmds_left = CMDS | second_cmd_ok(c, k))
    & (k != C_RESUME | forall s: Slot do retired(s) | slot[s].hctx != c end)
    & ((k != C_RESET & k != C_DELETE) | host_next[c] < MAXTAG)
    & (k != C_INVALIDATE_ALL | c = 0)
  ==>
  var s: Slot;
  begin
    s := next_slot;
    next_slot := next_slot + 1;
    cmds_left := cmds_left - 1;
    slot[s].kind := K_CMD;
    slot[s].cmd := k;
    slot[s].hctx := c;
    slot[s].ctx := c;
    slot[s].stop := S_NONE;
    slot[s].halted := false;
    slot[s].failed := false;
    slot[s].garbled := false;
    slot[s].st := E_LANDED;
    slot[s].txn := T_NONE;
    if k = C_RESET | k = C_DELETE then
      slot[s].tag := host_next[c];
      host_done[c] := host_next[c];
      host_next[c] := host_next[c] + 1;
    end;
  end;
end;

rule "host restarts the ring"
  ring_halted & forall s: Slot do slot[s].st != E_FETCH end
==>
begin
  ring_halted := false;
end;

rule "host commits a profile"
  commits_left > 0 & prof_refs[1 - prof_cur] = 0
==>
begin
  commits_left := commits_left - 1;
  prof_ver[1 - prof_cur] := !prof_ver[prof_cur];
  prof_cur := 1 - prof_cur;
end;

-- joint reset of the engine and the memory side, a table write in flight may or may not land
ruleset lands: boolean do
  rule "engine reset"
    resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    for s: Slot do
      if !retired(s) then
        if slot[s].txn = T_TABLE & lands then
          table[slot[s].ctx] := slot[s].wval;
        end;
        undefine slot[s];
        slot[s].st := E_DROPPED;
        slot[s].txn := T_NONE;
      end;
    end;
    for i: CacheIdx do
      undefine cache[i];
      cache[i].st := L_INVALID;
      cache[i].pins := 0;
      cache[i].wr_out := false;
    end;
    for f: FillIdx do
      undefine fill[f];
      fill[f].valid := false;
    end;
    for c: Ctx do
      fault_bit[c] := false;
      host_done[c] := table[c].tag;
      host_next[c] := table[c].tag + 1;
    end;
    ring_halted := false;
    prof_refs[0] := 0;
    prof_refs[1] := 0;
  end;
end;

-- descriptor fetch

ruleset s: Slot; err: boolean do
  rule "descriptor read returns"
    slot[s].st = E_FETCH & (!err | errors_left > 0)
  ==>
  begin
    slot[s].txn := T_NONE;
    if err then errors_left := errors_left - 1; end;

    if slot[s].halted then
      slot[s].ctx := slot[s].hctx;
      slot[s].st := E_LANDED;
      retire(s, R_HALTED);
    elsif err then
      retire(s, R_DESC_READ);
      if FIX_RING_HALT then
        ring_halted := true;
        for y: Slot do
          if y > s & !retired(y) & slot[y].kind = K_JOB then
            if slot[y].st = E_FETCH then
              slot[y].halted := true;
            elsif slot[y].st = E_LANDED | slot[y].st = E_PINNED then
              retire(y, R_HALTED);
            end;
          end;
        end;
      end;
    else
      slot[s].ctx := slot[s].hctx;
      slot[s].st := E_LANDED;
    end;
  end;
end;

-- admission: validate, take the profile reference, pin the context

ruleset s: Slot do
  rule "admit"
    slot[s].st = E_LANDED & may_admit(s)
    & (slot[s].kind = K_CMD & (slot[s].cmd = C_INVALIDATE | slot[s].cmd = C_INVALIDATE_ALL)
       | cached(slot[s].ctx)
       | exists i: CacheIdx do victim_ok(i) end)
  ==>
  var c: Ctx; placed: boolean;
  begin
    c := slot[s].ctx;
    if !(slot[s].kind = K_CMD & (slot[s].cmd = C_INVALIDATE | slot[s].cmd = C_INVALIDATE_ALL)) then
      if cached(c) then
        cache[line_of(c)].pins := cache[line_of(c)].pins + 1;
      else
        placed := false;
        for i: CacheIdx do
          if !placed & victim_ok(i) then
            cache[i].st := L_FILLING;
            cache[i].ctx := c;
            cache[i].pins := 1;
            cache[i].wr_out := false;
            undefine cache[i].val;
            issue_fill(i, c);
            placed := true;
          end;
        end;
      end;
    end;

    if slot[s].kind = K_JOB then
      slot[s].bank := prof_cur;
      slot[s].ver := prof_ver[prof_cur];
      prof_refs[prof_cur] := prof_refs[prof_cur] + 1;
    end;
    slot[s].st := E_PINNED;
  end;
end;

-- context-table reads, served and returned separately so that a write can pass them

ruleset f: FillIdx; err: boolean do
  rule "table read served"
    fill[f].valid & !fill[f].served & (!err | errors_left > 0)
  ==>
  begin
    fill[f].served := true;
    fill[f].err := err;
    if err then
      errors_left := errors_left - 1;
    else
      fill[f].data := table[fill[f].ctx];
    end;
  end;
end;

ruleset f: FillIdx do
  rule "table read returns"
    fill[f].valid & fill[f].served
  ==>
  var i: CacheIdx; c: Ctx;
  begin
    i := fill[f].line;
    c := cache[i].ctx;
    assert cache[i].st = L_FILLING "fill response for a line that is not filling";

    if !fill[f].err then
      cache[i].val := fill[f].data;
      cache[i].st := L_VALID;
    elsif FIX_FILL_ERROR_CLEAN then
      fail_fill(i, c);
      if cache[i].pins = 0 then
        undefine cache[i];
        cache[i].pins := 0;
        cache[i].wr_out := false;
      end;
      cache[i].st := L_INVALID;
    else
      -- error data taken as an entry
      cache[i].val := table[c];
      cache[i].val.sel := 1 - table[c].sel;
      cache[i].val.junk := true;
      cache[i].st := L_VALID;
    end;

    undefine fill[f];
    fill[f].valid := false;
  end;
end;

-- jobs

ruleset s: Slot do
  rule "aborted job that has not started completes"
    (slot[s].st = E_LANDED | slot[s].st = E_PINNED) & slot[s].kind = K_JOB & slot[s].stop = S_ABORT
  ==>
  begin
    retire(s, R_ABORTED);
  end;

  rule "job becomes runnable"
    slot[s].st = E_PINNED & slot[s].kind = K_JOB & slot[s].stop = S_NONE
    & may_start(s) & older_of_ctx_retired(s, slot[s].ctx)
    & cached(slot[s].ctx) & cache[line_of(slot[s].ctx)].st = L_VALID
  ==>
  var c: Ctx; v: Entry;
  begin
    c := slot[s].ctx;
    assert host_order_ok(s, c, false) "job runs ahead of an older entry of its context";

    v := cache[line_of(c)].val;
    if v.st != CS_ACTIVE | (FIX_FAULT_BIT & fault_bit[c]) then
      retire(s, R_CTX_STATE);
    else
      slot[s].snap := v;
      slot[s].src := phys(v, v.sel);
      slot[s].dst := phys(v, 1 - v.sel);
      slot[s].st := E_RUN;
      slot[s].txn := T_READ;
    end;
  end;
end;

-- state, z and token reads; state, z and output writes (one of each per job)

ruleset s: Slot; err: boolean do
  rule "state read returns"
    slot[s].st = E_RUN & slot[s].txn = T_READ & (!err | errors_left > 0)
  ==>
  var c: Ctx; i: CacheIdx;
  begin
    c := slot[s].ctx;
    slot[s].txn := T_NONE;
    if err then errors_left := errors_left - 1; end;

    if !err & !slot[s].snap.fresh then
      assert area[c][slot[s].src].ok "read of an area with a failed or missing write";
      assert area[c][slot[s].src].tag = slot[s].snap.tag "read of state older than the last commit";
      assert !area[c][slot[s].src].garbled "read of an area filled from a failed copy read";
    end;

    -- a copy half with a read error is not drained, so the copy issues no write
    if slot[s].stop != S_NONE then
      stop_job(s);
    elsif err & slot[s].kind = K_CMD & FIX_COPY_ERROR_CLEAN then
      copy_failed_seen := true;
      retire(s, R_FAILED);
    elsif err & slot[s].kind = K_JOB then
      enter_fault(s);
    else
      slot[s].garbled := err;
      assert slot[s].dst != phys(table[c], table[c].sel) | table[c].fresh "write to the area the table selects";
      i := line_of(c);
      if cache[i].st = L_VALID then
        assert slot[s].dst != phys(cache[i].val, cache[i].val.sel) | cache[i].val.fresh "write to the area the cache selects";
      end;
      area[c][slot[s].dst].ok := false;
      undefine area[c][slot[s].dst].tag;
      slot[s].txn := T_WRITE;
    end;
  end;

  rule "state write returns"
    slot[s].st = E_RUN & slot[s].txn = T_WRITE & (!err | errors_left > 0)
  ==>
  var c: Ctx;
  begin
    c := slot[s].ctx;
    slot[s].txn := T_NONE;
    if err then
      errors_left := errors_left - 1;
    else
      area[c][slot[s].dst].ok := true;
      area[c][slot[s].dst].garbled := slot[s].garbled;
      if slot[s].kind = K_JOB then
        area[c][slot[s].dst].tag := slot[s].tag;
      else
        area[c][slot[s].dst].tag := slot[s].snap.tag;
      end;
    end;

    if slot[s].stop != S_NONE then
      stop_job(s);
    elsif err & slot[s].kind = K_CMD then
      copy_failed_seen := true;
      retire(s, R_FAILED);
    elsif err then
      enter_fault(s);
    else
      slot[s].st := E_COMMIT;
    end;
  end;
end;

-- table writes: commit, FAULTED, command

ruleset s: Slot do
  rule "stopped job drops its commit"
    (slot[s].st = E_COMMIT | slot[s].st = E_FAULT) & slot[s].stop != S_NONE
  ==>
  begin
    stop_job(s);
  end;

  rule "commit write issued"
    slot[s].st = E_COMMIT & slot[s].stop = S_NONE & can_write(slot[s].ctx)
  ==>
  var v: Entry;
  begin
    v := cache[line_of(slot[s].ctx)].val;
    if slot[s].kind = K_JOB then
      v.sel := 1 - v.sel;
      v.fresh := false;
      v.tag := slot[s].tag;
    else
      v.area_b := phys(v, 1 - v.sel);
      v.area_a := slot[s].dst;
      v.sel := 0;
    end;
    issue_table_write(s, v, E_TABLE_WR);
  end;

  rule "FAULTED write issued"
    slot[s].st = E_FAULT & slot[s].stop = S_NONE & can_write(slot[s].ctx)
  ==>
  var v: Entry;
  begin
    v := cache[line_of(slot[s].ctx)].val;
    v.st := CS_FAULTED;
    issue_table_write(s, v, E_FAULT_WR);
  end;
end;

ruleset s: Slot; err: boolean do
  rule "table write returns"
    (slot[s].st = E_TABLE_WR | slot[s].st = E_FAULT_WR) & slot[s].txn = T_TABLE
    & (!err | errors_left > 0)
  ==>
  var c: Ctx; i: CacheIdx;
  begin
    c := slot[s].ctx;
    i := line_of(c);
    assert cache[i].wr_out "table write response with no write outstanding";
    cache[i].wr_out := false;
    slot[s].txn := T_NONE;
    if err then errors_left := errors_left - 1; end;

    if !err then
      if slot[s].kind = K_JOB & slot[s].st = E_TABLE_WR then
        assert slot[s].tag = table[c].tag + 1 "commit skips or repeats a job of the context";
      end;
      table[c] := slot[s].wval;
      cache[i].val := slot[s].wval;
    end;

    if slot[s].st = E_FAULT_WR then
      if err then cache[i].val.st := CS_FAULTED; end;
      retire(s, R_FAILED);
    elsif err then
      enter_fault(s);
    elsif slot[s].kind = K_JOB then
      retire(s, R_OK);
    else
      if slot[s].cmd = C_RESET | slot[s].cmd = C_DELETE | slot[s].cmd = C_RESUME then
        fault_bit[c] := false;
      end;
      if slot[s].failed then retire(s, R_FAILED); else retire(s, R_OK); end;
    end;
  end;
end;

-- commands

ruleset s: Slot do
  rule "RESET or DELETE aborts older jobs"
    slot[s].st = E_PINNED & slot[s].kind = K_CMD & (slot[s].cmd = C_RESET | slot[s].cmd = C_DELETE)
    & may_start(s)
  ==>
  var c: Ctx;
  begin
    c := slot[s].ctx;
    assert host_order_ok(s, c, true) "command acts ahead of an older entry of its context";
    for o: Slot do
      if o < s & !retired(o) & landed(o) then
        if (slot[o].kind = K_JOB | slot[o].cmd = C_MIGRATE) & slot[o].ctx = c then
          if slot[o].st != E_TABLE_WR & slot[o].st != E_FAULT_WR then
            slot[o].stop := S_ABORT;
          end;
        end;
      end;
    end;
    slot[s].st := E_CMD_WAIT;
  end;

  rule "RESET or DELETE writes the entry"
    slot[s].st = E_CMD_WAIT
    & older_of_ctx_retired(s, slot[s].ctx) & can_write(slot[s].ctx)
  ==>
  var v: Entry;
  begin
    v := cache[line_of(slot[s].ctx)].val;
    if slot[s].cmd = C_RESET then
      v.st := CS_ACTIVE;
      v.sel := 0;
      v.fresh := true;
      v.tag := slot[s].tag;
    else
      v.st := CS_INVALID;
    end;
    issue_table_write(s, v, E_TABLE_WR);
  end;

  rule "aborted MIGRATE that has not started completes"
    slot[s].st = E_PINNED & slot[s].kind = K_CMD & slot[s].stop = S_ABORT
  ==>
  begin
    stop_job(s);
  end;

  rule "SUSPEND, RESUME or MIGRATE acts"
    slot[s].st = E_PINNED & slot[s].kind = K_CMD & slot[s].stop = S_NONE
    & (slot[s].cmd = C_SUSPEND | slot[s].cmd = C_RESUME | slot[s].cmd = C_MIGRATE) & may_start(s)
    & older_of_ctx_retired(s, slot[s].ctx) & can_write(slot[s].ctx)
  ==>
  var c: Ctx; v: Entry;
  begin
    c := slot[s].ctx;
    assert host_order_ok(s, c, false) "command acts ahead of an older entry of its context";
    v := cache[line_of(c)].val;

    if slot[s].cmd = C_SUSPEND then
      if v.st = CS_ACTIVE then v.st := CS_SUSPENDED; end;
      issue_table_write(s, v, E_TABLE_WR);
    elsif slot[s].cmd = C_RESUME then
      if v.st = CS_SUSPENDED | v.st = CS_FAULTED then v.st := CS_ACTIVE; end;
      issue_table_write(s, v, E_TABLE_WR);
    elsif v.fresh | v.st = CS_INVALID then
      v.area_b := phys(v, 1 - v.sel);
      v.area_a := spare(v);
      v.sel := 0;
      issue_table_write(s, v, E_TABLE_WR);
    else
      slot[s].snap := v;
      slot[s].src := phys(v, v.sel);
      slot[s].dst := spare(v);
      slot[s].st := E_RUN;
      slot[s].txn := T_READ;
    end;
  end;

  rule "INVALIDATE acts"
    slot[s].st = E_PINNED & slot[s].kind = K_CMD & slot[s].cmd = C_INVALIDATE & may_start(s)
    & older_of_ctx_retired(s, slot[s].ctx)
    & (!cached(slot[s].ctx) | !cache[line_of(slot[s].ctx)].wr_out)
  ==>
  var c: Ctx; i: CacheIdx;
  begin
    c := slot[s].ctx;
    assert host_order_ok(s, c, false) "command acts ahead of an older entry of its context";
    if cached(c) then
      i := line_of(c);
      if cache[i].st = L_VALID then
        cache[i].st := L_FILLING;
        issue_fill(i, c);
      end;
      slot[s].st := E_INV_WAIT;
    else
      retire(s, R_FENCE);
    end;
  end;

  rule "INVALIDATE-all acts"
    slot[s].st = E_PINNED & slot[s].kind = K_CMD & slot[s].cmd = C_INVALIDATE_ALL
    & older_all_retired(s)
    & forall i: CacheIdx do cache[i].st = L_INVALID | cache[i].pins = 0 | !cache[i].wr_out end
  ==>
  begin
    for i: CacheIdx do
      if cache[i].st = L_VALID then
        if cache[i].pins = 0 then
          undefine cache[i];
          cache[i].st := L_INVALID;
          cache[i].pins := 0;
          cache[i].wr_out := false;
        else
          cache[i].st := L_FILLING;
          issue_fill(i, cache[i].ctx);
        end;
      end;
    end;
    slot[s].st := E_INV_WAIT;
  end;

  rule "INVALIDATE completes with FENCE"
    slot[s].st = E_INV_WAIT
    & forall i: CacheIdx do cache[i].st != L_FILLING end
  ==>
  begin
    retire(s, R_FENCE);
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

invariant "a context selects only an area whose every write returned OK"
  forall c: Ctx do
    table[c].st = CS_INVALID | table[c].fresh | table[c].junk
    | area[c][phys(table[c], table[c].sel)].ok
  end
  & forall i: CacheIdx do
    cache[i].st != L_VALID | cache[i].val.st = CS_INVALID | cache[i].val.fresh | cache[i].val.junk
    | area[cache[i].ctx][phys(cache[i].val, cache[i].val.sel)].ok
  end;

invariant "a context selects no area filled from a failed copy read"
  forall c: Ctx do
    table[c].st = CS_INVALID | table[c].fresh | !area[c][phys(table[c], table[c].sel)].garbled
  end;

invariant "no two entries of one context in the array"
  forall a: Slot do forall b: Slot do
    a = b | !in_array(a) | !in_array(b) | slot[a].ctx != slot[b].ctx
  end end;

invariant "a job keeps one profile version"
  forall s: Slot do
    retired(s) | slot[s].kind != K_JOB | !holds_pin(s)
    | prof_ver[slot[s].bank] = slot[s].ver
  end;

invariant "a filled line holds the table entry"
  forall i: CacheIdx do
    cache[i].st != L_VALID | cache[i].wr_out | fill_pending(i)
    | (cache[i].val.sel = table[cache[i].ctx].sel
       & cache[i].val.fresh = table[cache[i].ctx].fresh
       & cache[i].val.tag = table[cache[i].ctx].tag
       & cache[i].val.area_a = table[cache[i].ctx].area_a
       & cache[i].val.area_b = table[cache[i].ctx].area_b
       & cache[i].val.junk = table[cache[i].ctx].junk
       & (cache[i].val.st = table[cache[i].ctx].st | cache[i].val.st = CS_FAULTED))
  end;

liveness "every entry completes"
  quiet();

cover "a job commits" exists c: Ctx do table[c].tag > 0 & !table[c].fresh end;
cover "a migration commits" exists c: Ctx do table[c].area_a != 0 end;
cover "a started job is aborted" exists s: Slot do in_array(s) & slot[s].stop = S_ABORT end;
cover "a running job outlives a failed fill" exists s: Slot do in_array(s) & slot[s].stop = S_READ_ERROR end;
cover "a commit waits for a refill" exists s: Slot do slot[s].st = E_COMMIT & cache[0].st = L_FILLING end;
cover "a failed copy completes" copy_failed_seen;
cover "a migration is aborted" migrate_aborted_seen;
cover "a migration commit waits for a refill"
  exists s: Slot do slot[s].st = E_COMMIT & slot[s].kind = K_CMD & cache[0].st = L_FILLING end;
cover "the cache keeps a FAULTED state the table lacks"
  exists i: CacheIdx do cache[i].st = L_VALID & cache[i].val.st = CS_FAULTED & table[cache[i].ctx].st != CS_FAULTED end;
