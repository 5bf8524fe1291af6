const
  NADDR: 2;
  DEPTH: 2;
  NSLOT: 2;
  NVAL: 8;

  -- set to false to reproduce the counterexamples
  LOAD_WAITS_FOR_STORE: true;
  STORE_WAITS_FOR_LOAD: true;
  KILLED_LOAD_KEEPS_SLOT: true;

type
  addr_t: 0..NADDR-1;
  val_t: 0..NVAL-1;
  slot_t: 0..NSLOT-1;
  index_t: 0..DEPTH-1;
  count_t: 0..DEPTH;
  phase_t: enum { WAITING, SENT, DONE };
  row_state_t: enum { FREE, OPEN, KEPT, FULL };
  read_state_t: enum { IDLE, ACCEPTED, SAMPLED };
  write_t: enum { NONE, ISSUED, APPLIED };

  entry_t: record
    store: boolean;
    addr: addr_t;
    checked: boolean;
    fault: boolean;
    responded: boolean;
    phase: phase_t;
    id: slot_t;
    value: val_t;
    prev: val_t;
  end;

  row_t: record
    state: row_state_t;
    value: val_t;
    dead: boolean;
  end;

  read_t: record
    state: read_state_t;
    addr: addr_t;
    value: val_t;
    dead: boolean;
  end;

var
  table: array [index_t] of entry_t;
  count: count_t;
  rob: array [slot_t] of row_t;

  ar_valid: boolean;
  ar_id: slot_t;
  ar_addr: addr_t;
  ar_dead: boolean;

  slave_rd: array [slot_t] of read_t;
  slave_wr: write_t;
  wr_addr: addr_t;
  wr_value: val_t;
  mem: array [addr_t] of val_t;

  err_left: boolean;
  err_sent: boolean;
  buserr: boolean;

  gold: array [addr_t] of val_t;
  quiet: boolean;

-- values are only compared, and renumbering them in order of appearance merges equivalent states
procedure rename(var v: val_t; var map: array [val_t] of val_t; var seen: array [val_t] of boolean;
                 var next: val_t);
begin
  if !isundefined(v) then
    if !seen[v] then
      seen[v] := true;
      map[v] := next;
      if next < NVAL - 1 then next := next + 1; endif;
    endif;
    v := map[v];
  endif;
end;

procedure renumber();
var
  map: array [val_t] of val_t;
  seen: array [val_t] of boolean;
  next: val_t;
begin
  for v: val_t do seen[v] := false; endfor;
  next := 0;
  for a: addr_t do rename(mem[a], map, seen, next); endfor;
  for a: addr_t do rename(gold[a], map, seen, next); endfor;
  for i: index_t do
    rename(table[i].value, map, seen, next);
    rename(table[i].prev, map, seen, next);
  endfor;
  for s: slot_t do
    rename(rob[s].value, map, seen, next);
    rename(slave_rd[s].value, map, seen, next);
  endfor;
  rename(wr_value, map, seen, next);
end;

procedure tidy();
begin
  for i: index_t do
    if i >= count then
      undefine table[i];
    else
      if !table[i].checked then undefine table[i].fault; endif;
      if table[i].store | table[i].phase != SENT then undefine table[i].id; endif;
      if !table[i].store then undefine table[i].prev; endif;
    endif;
  endfor;
  for s: slot_t do
    if rob[s].state != FULL then undefine rob[s].value; undefine rob[s].dead; endif;
    if slave_rd[s].state = IDLE then
      undefine slave_rd[s].addr;
      undefine slave_rd[s].dead;
    endif;
    if slave_rd[s].state != SAMPLED then undefine slave_rd[s].value; endif;
  endfor;
  if !ar_valid then undefine ar_id; undefine ar_addr; undefine ar_dead; endif;
  if slave_wr = NONE then undefine wr_addr; undefine wr_value; endif;
  renumber();
end;

-- take a value held nowhere to avoid a stale value passing for the expected one
function fresh(): val_t;
var
  used: boolean;
begin
  for v: val_t do
    used := false;
    for a: addr_t do
      if mem[a] = v | gold[a] = v then used := true; endif;
    endfor;
    for i: index_t do
      if i < count then
        if table[i].value = v then used := true; endif;
        if table[i].store & table[i].prev = v then used := true; endif;
      endif;
    endfor;
    for s: slot_t do
      if rob[s].state = FULL & rob[s].value = v then used := true; endif;
      if slave_rd[s].state = SAMPLED & slave_rd[s].value = v then used := true; endif;
    endfor;
    if slave_wr != NONE & wr_value = v then used := true; endif;
    if !used then return v; endif;
  endfor;
  error "no free data value";
end;

function oldest_unchecked(): count_t;
begin
  for i: index_t do
    if i < count & !table[i].checked then return i; endif;
  endfor;
  return DEPTH;
end;

function oldest_unresponded(): count_t;
begin
  for i: index_t do
    if i < count & !table[i].responded then return i; endif;
  endfor;
  return DEPTH;
end;

-- read-address pointer
function oldest_load(phase: phase_t): count_t;
begin
  for i: index_t do
    if i < count & !table[i].store & table[i].phase = phase then return i; endif;
  endfor;
  return DEPTH;
end;

function oldest_waiting_store(): count_t;
begin
  for i: index_t do
    if i < count & table[i].store & table[i].phase = WAITING then return i; endif;
  endfor;
  return DEPTH;
end;

function sent_store(): count_t;
begin
  for i: index_t do
    if i < count & table[i].store & table[i].phase = SENT then return i; endif;
  endfor;
  return DEPTH;
end;

function owner(s: slot_t): count_t;
begin
  for i: index_t do
    if i < count & !table[i].store & table[i].phase = SENT & table[i].id = s then return i; endif;
  endfor;
  return DEPTH;
end;

function free_slot(): count_t;
begin
  for s: slot_t do
    if rob[s].state = FREE then return s; endif;
  endfor;
  return NSLOT;
end;

-- a load has read memory once its burst is sampled or it has written its destination
function load_has_read(i: index_t): boolean;
begin
  if table[i].phase = DONE then return true; endif;
  if table[i].phase = WAITING then return false; endif;
  if ar_valid & ar_id = table[i].id then return false; endif;
  return slave_rd[table[i].id].state = SAMPLED | rob[table[i].id].state = FULL;
end;

function store_in_memory(i: index_t): boolean;
begin
  return table[i].phase = DONE | table[i].phase = SENT & slave_wr = APPLIED;
end;

function oldest_open_load(): count_t;
begin
  for i: index_t do
    if i < count & !table[i].store & table[i].phase != DONE then return i; endif;
  endfor;
  return DEPTH;
end;

function can_respond(): boolean;
var
  i: count_t;
begin
  i := oldest_unresponded();
  if i = DEPTH then return false; endif;
  return table[i].checked;
end;

function can_offer(): boolean;
var
  i: count_t;
begin
  i := oldest_load(WAITING);
  if ar_valid | i = DEPTH | free_slot() = NSLOT then return false; endif;
  if !table[i].checked then return false; endif;
  if LOAD_WAITS_FOR_STORE then
    for j: index_t do
      if j < i & table[j].store & table[j].addr = table[i].addr & table[j].phase != DONE then
        return false;
      endif;
    endfor;
  endif;
  return true;
end;

function can_drain(): boolean;
var
  i: count_t;
begin
  i := oldest_open_load();
  if i = DEPTH then return false; endif;
  if table[i].phase != SENT then return false; endif;
  return rob[table[i].id].state = FULL;
end;

function can_store(): boolean;
var
  i: count_t;
begin
  i := oldest_waiting_store();
  if slave_wr != NONE | i = DEPTH then return false; endif;
  if !table[i].responded then return false; endif;
  if STORE_WAITS_FOR_LOAD then
    for j: index_t do
      if j < i & !table[j].store & table[j].addr = table[i].addr & table[j].phase != DONE then
        return false;
      endif;
    endfor;
  endif;
  return true;
end;

-- a faulted store has no data of its own
function wrote(i: index_t): boolean;
begin
  if table[i].phase = DONE then return !table[i].fault; endif;
  return table[i].phase = SENT & slave_wr = APPLIED;
end;

-- the trap of an older faulted entry will kill this load
function doomed(i: index_t): boolean;
begin
  for j: index_t do
    if j < i & table[j].checked then
      if table[j].fault then return true; endif;
    endif;
  endfor;
  return false;
end;

function drained(): boolean;
begin
  return count = 0 & !ar_valid & slave_wr = NONE &
         forall s: slot_t do rob[s].state = FREE & slave_rd[s].state = IDLE endforall;
end;

-- unwind youngest first to restore the program-order memory
procedure kill(first: index_t);
var
  s: slot_t;
begin
  for k: index_t do
    if DEPTH - 1 - k >= first & DEPTH - 1 - k < count then
      alias e: table[DEPTH - 1 - k] do
        if e.store then
          assert e.phase != SENT "a store that has sent is killed";
          gold[e.addr] := e.prev;
        elsif e.phase = SENT then
          s := e.id;
          if rob[s].state = OPEN & KILLED_LOAD_KEEPS_SLOT then
            rob[s].state := KEPT;
          else
            rob[s].state := FREE;
          endif;
          if slave_rd[s].state != IDLE then slave_rd[s].dead := true; endif;
          if ar_valid & ar_id = s then ar_dead := true; endif;
        endif;
      endalias;
    endif;
  endfor;
  count := first;
end;

startstate "reset"
begin
  count := 0;
  for s: slot_t do
    rob[s].state := FREE;
    slave_rd[s].state := IDLE;
  endfor;
  ar_valid := false;
  slave_wr := NONE;
  for a: addr_t do
    mem[a] := a;
    gold[a] := a;
  endfor;
  err_left := true;
  err_sent := false;
  buserr := false;
  quiet := false;
  tidy();
end;

-- dispatch

ruleset store: boolean; a: addr_t do
rule "dispatch"
  count < DEPTH & !quiet
==>
begin
  alias e: table[count] do
    e.store := store;
    e.addr := a;
    e.checked := false;
    e.responded := false;
    e.phase := WAITING;
    if store then
      e.value := fresh();
      e.prev := gold[a];
      gold[a] := e.value;
    else
      e.value := gold[a];
    endif;
  endalias;
  count := count + 1;
  tidy();
end;
end;

-- address check, in order

ruleset fault: boolean do
rule "check"
  oldest_unchecked() < DEPTH & (!fault | !quiet)
==>
var
  i: index_t;
begin
  i := oldest_unchecked();
  table[i].checked := true;
  table[i].fault := fault;
  if fault then
    table[i].phase := DONE;
  endif;
  tidy();
end;
end;

-- responses in program order, a trap kills every younger entry

rule "respond"
  can_respond()
==>
var
  i: index_t;
begin
  i := oldest_unresponded();
  table[i].responded := true;
  if table[i].fault then
    if i + 1 < count then kill(i + 1); endif;
    if table[i].store then gold[table[i].addr] := table[i].prev; endif;
  endif;
  tidy();
end;

rule "trap of an instruction outside the unit"
  !quiet & oldest_unresponded() < DEPTH
==>
begin
  kill(oldest_unresponded());
  tidy();
end;

-- read address

rule "offer read address"
  can_offer()
==>
var
  i: index_t;
  s: slot_t;
begin
  i := oldest_load(WAITING);
  s := free_slot();
  table[i].phase := SENT;
  table[i].id := s;
  rob[s].state := OPEN;
  ar_valid := true;
  ar_id := s;
  ar_addr := table[i].addr;
  ar_dead := false;
  tidy();
end;

rule "slave accepts read address"
  ar_valid
==>
begin
  assert slave_rd[ar_id].state = IDLE "read ID reused while a response for it can still arrive";
  slave_rd[ar_id].state := ACCEPTED;
  slave_rd[ar_id].addr := ar_addr;
  slave_rd[ar_id].dead := ar_dead;
  ar_valid := false;
  tidy();
end;

-- read data, sampled and returned in any order across IDs

ruleset s: slot_t do
rule "slave reads memory"
  slave_rd[s].state = ACCEPTED
==>
var
  i: count_t;
begin
  if !slave_rd[s].dead then
    i := owner(s);
    assert i < DEPTH "live read with no owner";
    for j: index_t do
      if j < count & table[j].store & table[j].addr = slave_rd[s].addr then
        if j < i then
          assert store_in_memory(j) "load read memory before an older store reached it";
        else
          assert !wrote(j) "load read memory after a younger store reached it";
        endif;
      endif;
    endfor;
  endif;
  slave_rd[s].state := SAMPLED;
  slave_rd[s].value := mem[slave_rd[s].addr];
  tidy();
end;
end;

ruleset s: slot_t; err: boolean do
rule "read response"
  slave_rd[s].state = SAMPLED & (!err | err_left)
==>
begin
  if err then
    err_left := false;
    err_sent := true;
  endif;
  switch rob[s].state
  case FREE:
    error "read response for a free slot";
  case FULL:
    error "read response for a filled slot";
  case KEPT:
    rob[s].state := FREE;
  case OPEN:
    rob[s].state := FULL;
    rob[s].value := slave_rd[s].value;
    rob[s].dead := slave_rd[s].dead;
  endswitch;
  if err then buserr := true; endif;
  slave_rd[s].state := IDLE;
  tidy();
end;
end;

-- drain in program order

rule "drain"
  can_drain()
==>
var
  i: index_t;
  s: slot_t;
begin
  i := oldest_open_load();
  s := table[i].id;
  assert !rob[s].dead "a killed load writes a register";
  if !doomed(i) then
    assert rob[s].value = table[i].value "load returns a value other than the newest older store";
  endif;
  table[i].phase := DONE;
  rob[s].state := FREE;
  tidy();
end;

-- stores, after their response and one at a time on AXI

rule "send store"
  can_store()
==>
var
  i: index_t;
begin
  i := oldest_waiting_store();
  table[i].phase := SENT;
  slave_wr := ISSUED;
  wr_addr := table[i].addr;
  wr_value := table[i].value;
  tidy();
end;

rule "slave writes memory"
  slave_wr = ISSUED
==>
var
  i: count_t;
begin
  i := sent_store();
  assert i < DEPTH "write with no store";
  for j: index_t do
    if j < i & table[j].addr = wr_addr then
      if table[j].store then
        assert store_in_memory(j) "store reached memory before an older store";
      else
        assert load_has_read(j) "store reached memory before an older load read it";
      endif;
    endif;
  endfor;
  mem[wr_addr] := wr_value;
  slave_wr := APPLIED;
  tidy();
end;

ruleset err: boolean do
rule "write response"
  slave_wr = APPLIED & (!err | err_left)
==>
var
  i: count_t;
begin
  i := sent_store();
  if i = DEPTH then
    error "write response with no store waiting";
  endif;
  table[i].phase := DONE;
  if err then
    err_left := false;
    err_sent := true;
    buserr := true;
  endif;
  slave_wr := NONE;
  tidy();
end;
end;

-- retirement from the head

rule "retire"
  count > 0 & table[0].responded & table[0].phase = DONE
==>
begin
  for i: index_t do
    if i + 1 < count then table[i] := table[i + 1]; endif;
  endfor;
  count := count - 1;
  tidy();
end;

-- a quiet machine takes no new work, fault or outside trap, and every rule it can fire moves an
-- entry or a transaction forward, which lets the deadlock check prove that it drains
rule "quiesce"
  !quiet
==>
begin
  quiet := true;
end;

rule "resume"
  quiet & drained()
==>
begin
  quiet := false;
end;

invariant "every bus error is recorded"
  err_sent -> buserr;

invariant "drained memory holds the newest store in program order"
  drained() -> forall a: addr_t do mem[a] = gold[a] endforall;

invariant "a kept slot belongs to a read still outstanding"
  forall s: slot_t do
    rob[s].state = KEPT -> (slave_rd[s].state != IDLE | ar_valid & ar_id = s)
  endforall;
