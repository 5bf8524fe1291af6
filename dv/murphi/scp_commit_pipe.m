const
  ARCH: 2;
  NSLOT: 2;
  PHYS: ARCH + NSLOT;
  WIN: 3;
  NLABEL: 12;
  NWRITER: ARCH * ARCH * 3;

type
  areg_t: 0..ARCH-1;
  preg_t: 0..PHYS-1;
  label_t: 0..NLABEL-1;
  slot_t: 0..WIN-1;
  count_t: 0..WIN;
  pick_t: 0..WIN;

  entry_t: record
    dest: areg_t;
    pnew: preg_t;
    pold: preg_t;
    psrc: preg_t;
    want_src: label_t;
    want_old: label_t;
    label: label_t;
    trappable: boolean;
    merge: boolean;
    read: boolean;
    written: boolean;
    committed: boolean;
    released: boolean;
  end;

var
  spec_map: array [areg_t] of preg_t;
  cmt_map: array [areg_t] of preg_t;
  pool: array [preg_t] of boolean;
  pending: array [preg_t] of boolean;
  ready: array [preg_t] of boolean;
  data: array [preg_t] of label_t;
  win: array [slot_t] of entry_t;
  win_n: count_t;
  rd_n: count_t;
  kill_late: boolean;
  next_label: label_t;
  gold_spec: array [areg_t] of label_t;
  gold_cmt: array [areg_t] of label_t;
  picked: boolean;
  pick_rd: pick_t;
  pick_wr: pick_t;
  pick_trap: boolean;

procedure free_reg(p: preg_t);
begin
  pool[p] := true;
  undefine ready[p];
  undefine data[p];
end;

function oldest_unanswered(): pick_t;
begin
  for i: slot_t do
    if i < win_n then
      if !win[i].committed then return i; endif;
    endif;
  endfor;
  return WIN;
end;

function verdict_due(): boolean;
var
  head: pick_t;
begin
  head := oldest_unanswered();
  if head = WIN then return false; endif;
  return win[head].trappable & win[head].written;
end;

function writing(wr: pick_t; p: preg_t): boolean;
begin
  if wr = WIN then return false; endif;
  return win[wr].pnew = p;
end;

function readable(p: preg_t; wr: pick_t): boolean;
begin
  if pool[p] then return false; endif;
  return ready[p] | writing(wr, p);
end;

-- labels are renumbered in age order after every cycle, so the state does not grow with the
-- number of instructions run
procedure compact();
var
  used: array [label_t] of boolean;
  rename: array [label_t] of label_t;
  n: 0..NLABEL;
begin
  for l: label_t do used[l] := false; endfor;
  for a: areg_t do
    used[gold_spec[a]] := true;
    used[gold_cmt[a]] := true;
  endfor;
  for p: preg_t do
    if !isundefined(data[p]) then used[data[p]] := true; endif;
  endfor;
  for i: slot_t do
    if i < win_n then
      used[win[i].label] := true;
      if !win[i].read then
        used[win[i].want_src] := true;
        if win[i].merge then used[win[i].want_old] := true; endif;
      endif;
    endif;
  endfor;
  n := 0;
  for l: label_t do
    if used[l] then
      rename[l] := n;
      n := n + 1;
    endif;
  endfor;
  assert n < NLABEL "label space too small";
  for a: areg_t do
    gold_spec[a] := rename[gold_spec[a]];
    gold_cmt[a] := rename[gold_cmt[a]];
  endfor;
  for p: preg_t do
    if !isundefined(data[p]) then data[p] := rename[data[p]]; endif;
  endfor;
  for i: slot_t do
    if i < win_n then
      win[i].label := rename[win[i].label];
      if !win[i].read then
        win[i].want_src := rename[win[i].want_src];
        if win[i].merge then win[i].want_old := rename[win[i].want_old]; endif;
      endif;
    else
      undefine win[i];
    endif;
  endfor;
  next_label := n;
end;

startstate "reset"
begin
  for a: areg_t do
    spec_map[a] := a;
    cmt_map[a] := a;
    gold_spec[a] := a;
    gold_cmt[a] := a;
  endfor;
  for p: preg_t do
    pending[p] := false;
    if p < ARCH then
      pool[p] := false;
      ready[p] := true;
      data[p] := p;
    else
      pool[p] := true;
      ready[p] := false;
      free_reg(p);
    endif;
  endfor;
  win_n := 0;
  rd_n := 0;
  kill_late := false;
  undefine win;
  next_label := ARCH;
  picked := false;
  undefine pick_rd;
  undefine pick_wr;
  undefine pick_trap;
end;

-- the register-file grants and the trap verdict of a cycle are chosen first, which keeps the number
-- of rule instances small
ruleset rd: pick_t; wr: pick_t; give_trap: boolean do
rule "grants"
  !picked &
  (wr = WIN | wr < win_n & win[wr].read & !win[wr].written) &
  (rd = WIN | rd < win_n & !win[rd].read & readable(win[rd].psrc, wr) &
   (!win[rd].merge | readable(win[rd].pold, wr))) &
  (!give_trap | verdict_due())
==>
begin
  pick_rd := rd;
  pick_wr := wr;
  pick_trap := give_trap;
  picked := true;
end;
end;

ruleset offer: 0..NWRITER do
rule "cycle"
  picked & (offer = 0 | win_n < WIN & exists q: preg_t do pool[q] endexists)
==>
var
  rd: pick_t;
  wr: pick_t;
  head: pick_t;
  commit: boolean;
  trap: boolean;
  live: count_t;
  write: boolean;
  bus_preg: preg_t;
  bus_label: label_t;
  read: boolean;
  retire: boolean;
  alloc: boolean;
  p: preg_t;
  n: count_t;
  code: 0..NWRITER;
  dest: areg_t;
  src: areg_t;
begin
  rd := pick_rd;
  wr := pick_wr;

  -- oldest instruction without a response
  head := oldest_unanswered();
  commit := false;
  trap := false;
  if head < WIN then
    if !win[head].trappable then
      commit := true;
    elsif verdict_due() then
      commit := true;
      trap := pick_trap;
    endif;
  endif;
  live := win_n;
  if trap then live := head + 1; endif;

  -- one register-file write per cycle; units see the kill a cycle late, so a killed write still
  -- lands in the trap-response cycle
  write := false;
  if wr < win_n then
    write := true;
    bus_preg := win[wr].pnew;
    bus_label := win[wr].label;
  endif;

  -- one read per cycle of a source and the superseded register, captured off the write bus
  read := rd < live;
  if read then
    if write & bus_preg = win[rd].psrc then
      assert bus_label = win[rd].want_src "source differs from its program-order producer";
    else
      assert ready[win[rd].psrc] & data[win[rd].psrc] = win[rd].want_src
        "source differs from its program-order producer";
    endif;
    if win[rd].merge then
      if write & bus_preg = win[rd].pold then
        assert bus_label = win[rd].want_old "old destination differs from its program-order producer";
      else
        assert ready[win[rd].pold] & data[win[rd].pold] = win[rd].want_old
          "old destination differs from its program-order producer";
      endif;
    endif;
  endif;

  -- retirement needs the pointer past the entry, so its registers are already released
  retire := win_n > 0 & rd_n > 0;
  if retire then
    retire := win[0].committed & win[0].written;
  endif;

  alloc := false;
  if offer > 0 & !trap & !kill_late then
    for q: preg_t do
      if !alloc & pool[q] then
        alloc := true;
        p := q;
      endif;
    endfor;
  endif;

  -- register-file write
  if write then
    assert !pool[bus_preg] "write to a free register";
    for j: slot_t do
      if j < win_n & j != wr then
        assert win[j].pnew != bus_preg "write to a register owned by another instruction";
      endif;
    endfor;
    ready[bus_preg] := true;
    if pending[bus_preg] then
      undefine data[bus_preg];
    else
      data[bus_preg] := bus_label;
    endif;
    win[wr].written := true;
  endif;

  if read then
    win[rd].read := true;
    undefine win[rd].psrc;
    undefine win[rd].want_src;
    undefine win[rd].want_old;
  endif;

  -- commit, and rollback as bulk operations
  if commit then
    for a: areg_t do
      assert gold_cmt[a] < win[head].label "response out of program order";
    endfor;
    win[head].committed := true;
    cmt_map[win[head].dest] := win[head].pnew;
    gold_cmt[win[head].dest] := win[head].label;
    if trap then
      for j: slot_t do
        if j > head & j < win_n then free_reg(win[j].pnew); endif;
      endfor;
      win_n := live;
      spec_map := cmt_map;
      gold_spec := gold_cmt;
    endif;
  endif;

  -- the pointer passes every entry that has read, this cycle's read and write included, so it
  -- releases no later than the RTL, which moves one entry per cycle on reports of earlier cycles
  for i: slot_t do
    if i = rd_n & i < win_n then
      if win[i].read then rd_n := rd_n + 1; endif;
    endif;
  endfor;

  -- moved back to the entry after T on a kill, because those slots are given again
  if trap & rd_n > live then rd_n := live; endif;

  -- release once committed and passed; the register waits until its own writer has written it
  for q: preg_t do
    if pending[q] & ready[q] then
      pending[q] := false;
      free_reg(q);
    endif;
  endfor;
  for i: slot_t do
    if i < win_n & i < rd_n then
      if win[i].committed & !win[i].released then
        assert win[i].read "register released before its superseder made its reads";

        -- nothing reads a register once it is released, so its data is dropped
        if ready[win[i].pold] then
          free_reg(win[i].pold);
        else
          pending[win[i].pold] := true;
          undefine data[win[i].pold];
        endif;
        undefine win[i].pold;
        win[i].released := true;
      endif;
    endif;
  endfor;

  -- in-order retirement
  if retire then
    assert win[0].released "entry retired before its superseded registers were released";
    for i: slot_t do
      if i + 1 < win_n then win[i] := win[i + 1]; endif;
    endfor;
    win_n := win_n - 1;
    rd_n := rd_n - 1;
  endif;
  kill_late := trap;

  -- rename and dispatch
  if alloc then
    pool[p] := false;
    ready[p] := false;
    if !trap then
      code := offer - 1;
      dest := code % ARCH;
      src := (code / ARCH) % ARCH;
      n := win_n;
      undefine win[n];
      win[n].dest := dest;
      win[n].trappable := code >= 2 * ARCH * ARCH;
      win[n].merge := code >= ARCH * ARCH;
      win[n].pnew := p;
      win[n].pold := spec_map[dest];
      win[n].psrc := spec_map[src];
      win[n].want_src := gold_spec[src];
      if win[n].merge then
        win[n].want_old := gold_spec[dest];
      else
        undefine win[n].want_old;
      endif;
      win[n].label := next_label;
      win[n].read := false;
      win[n].written := false;
      win[n].committed := false;
      win[n].released := false;
      spec_map[dest] := p;
      gold_spec[dest] := next_label;
      win_n := n + 1;
    endif;
  endif;

  compact();
  picked := false;
  undefine pick_rd;
  undefine pick_wr;
  undefine pick_trap;
end;
end;

-- every physical register is free, committed, speculative, awaiting release or waiting for its
-- writer, exactly one of them
invariant "exclusive ownership of physical registers"
  forall p: preg_t do
    (pool[p] ? 1 : 0)
    + (pending[p] ? 1 : 0)
    + (exists a: areg_t do cmt_map[a] = p endexists ? 1 : 0)
    + (exists i: slot_t do i < win_n & !win[i].committed & win[i].pnew = p
       endexists ? 1 : 0)
    + (exists i: slot_t do i < win_n & win[i].committed & !win[i].released &
       win[i].pold = p endexists ? 1 : 0)
    = 1
  endforall;

invariant "drained state is the committed program state"
  win_n = 0 ->
    forall a: areg_t do
      spec_map[a] = cmt_map[a] & ready[cmt_map[a]] & data[cmt_map[a]] = gold_cmt[a]
    endforall;

invariant "a register waiting for its writer has one"
  forall p: preg_t do
    pending[p] -> !isundefined(ready[p]) & (win_n = 0 -> ready[p])
  endforall;

liveness "the window drains"
  win_n = 0;
