const
  WIN: 3;
  NLABEL: 8;
  HOLD_MAX: 7;
  HANDLER_LIMIT: 6;

  -- set to false to reproduce the counterexamples
  CORE_WITHDRAWS: true;
  UNIT_DISCARDS: true;
  READY_LOW_AT_TRAP: true;

type
  label_t: 0..NLABEL-1;
  count_t: 0..WIN;
  slot_t: 0..WIN-1;
  block_t: enum { OPEN, TRAPPING, HOLD };
  phase_t: enum { NORMAL, WITHDRAW, HANDLER };
  decide_t: enum { DEFER, GIVE_CLEAR, GIVE_TRAP };

var
  core_out: array [slot_t] of label_t;
  core_n: count_t;
  core_valid: boolean;
  core_insn: label_t;
  core_stale: boolean;
  core_next: label_t;
  core_phase: phase_t;
  core_wait: 0..HANDLER_LIMIT + 1;

  unit_q: array [slot_t] of label_t;
  unit_n: count_t;
  unit_resp: boolean;
  unit_trap: boolean;
  unit_block: block_t;
  unit_hold: 0..HOLD_MAX;

procedure tidy();
begin
  for i: slot_t do
    if i >= core_n then undefine core_out[i]; endif;
    if i >= unit_n then undefine unit_q[i]; endif;
  endfor;
  if !core_valid then undefine core_insn; endif;
  if !unit_resp then undefine unit_trap; endif;
  if unit_block != HOLD then undefine unit_hold; endif;
end;

startstate "reset"
begin
  core_n := 0;
  core_valid := false;
  core_stale := false;
  core_next := 0;
  core_phase := NORMAL;
  core_wait := 0;
  unit_n := 0;
  unit_resp := false;
  unit_block := OPEN;
  tidy();
end;

ruleset offer: boolean; take: boolean; decide: decide_t; hold: 1..HOLD_MAX do
rule "cycle"
  true
==>
var
  ready: boolean;
  accept: boolean;
  respond: boolean;
  trap_taken: boolean;
begin
  -- outputs of this cycle
  ready := unit_n < WIN & (unit_block = OPEN | unit_block = TRAPPING & !READY_LOW_AT_TRAP);
  accept := core_valid & ready;
  respond := unit_resp & take;
  trap_taken := respond & unit_trap;

  -- response transfer
  if respond then
    assert core_n > 0 "response with no instruction outstanding";
    assert core_out[0] = unit_q[0] "response out of program order";
    for i: slot_t do
      if i + 1 < core_n then core_out[i] := core_out[i + 1]; endif;
      if i + 1 < unit_n then unit_q[i] := unit_q[i + 1]; endif;
    endfor;
    core_n := core_n - 1;
    unit_n := unit_n - 1;
    unit_resp := false;
    if trap_taken then
      core_n := 0;
      if UNIT_DISCARDS then unit_n := 0; endif;
      unit_block := HOLD;
      unit_hold := hold;
    endif;
  endif;

  -- issue transfer
  if accept then
    assert !core_stale "instruction offered before a trap accepted after it";
    assert !trap_taken "instruction accepted in the cycle a trap response is taken";
    assert unit_n < WIN & core_n < WIN "issue beyond the window";
    unit_q[unit_n] := core_insn;
    unit_n := unit_n + 1;
    core_out[core_n] := core_insn;
    core_n := core_n + 1;
    core_valid := false;
    if core_phase = HANDLER then
      core_phase := NORMAL;
      core_wait := 0;
    endif;
  elsif core_valid & core_phase = HANDLER then
    core_wait := core_wait + 1;
  endif;

  -- ready stays low through t+1, longer while rollback runs
  if unit_block = HOLD & !trap_taken then
    if unit_hold = 1 then
      unit_block := OPEN;
    else
      unit_hold := unit_hold - 1;
    endif;
  endif;

  -- core after a trap
  if core_phase = WITHDRAW then
    core_phase := HANDLER;
  endif;
  if trap_taken then
    core_phase := WITHDRAW;
    if core_valid then
      if CORE_WITHDRAWS then
        core_valid := false;
      else
        core_stale := true;
      endif;
    endif;
  endif;

  -- next offer
  if !core_valid & core_phase != WITHDRAW & offer then
    core_valid := true;
    core_insn := core_next;
    core_next := (core_next + 1) % NLABEL;
  endif;

  -- next response, always for the oldest instruction
  if !unit_resp & unit_n > 0 & unit_block = OPEN & decide != DEFER then
    unit_resp := true;
    unit_trap := decide = GIVE_TRAP;
    if decide = GIVE_TRAP then
      unit_block := TRAPPING;
    endif;
  endif;

  tidy();
end;
end;

invariant "core and unit agree on the outstanding instructions"
  core_n = unit_n & forall i: slot_t do i < core_n -> core_out[i] = unit_q[i] endforall;

invariant "ready low while a trap response is presented"
  unit_resp & unit_trap -> unit_block = TRAPPING;

invariant "first handler instruction accepted by t+8"
  core_wait <= HANDLER_LIMIT;

liveness "every instruction is answered"
  core_n = 0 & !core_valid;
