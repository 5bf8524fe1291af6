const
  IQ_DEPTH: 2;
  LQ_DEPTH: 2;
  RQ_DEPTH: 2;
  WIN: 2;
  NOUT: IQ_DEPTH + 1 + LQ_DEPTH + WIN + RQ_DEPTH + 1;
  NTAG: 8;
  LOCAL_WAIT_MAX: 2;
  HANDLER_LIMIT: 6;

  -- when false, an illegal instruction takes a window entry that traps, which VEC already covers
  ILLEGAL_FROM_DECODE: true;

type
  label_t: 0..NOUT-1;
  out_count_t: 0..NOUT;
  tag_t: 0..NTAG-1;
  iq_count_t: 0..IQ_DEPTH;
  lq_count_t: 0..LQ_DEPTH;
  rq_count_t: 0..RQ_DEPTH;
  win_count_t: 0..WIN;
  ahead_t: 0..WIN + 1;
  class_t: enum { VEC, VSET, CSRW, ILL };
  phase_t: enum { NORMAL, WITHDRAW, HANDLER };
  decide_t: enum { DEFER, GIVE_CLEAR, GIVE_TRAP };

  -- program-order state after the instruction, as the core sees it
  out_t: record
    cls: class_t;
    vl: boolean;
    csr: boolean;
    tag: tag_t;
  end;

  iq_entry_t: record
    label: label_t;
    cls: class_t;
  end;

  lq_entry_t: record
    label: label_t;
    cls: class_t;
    data: boolean;
    ahead: ahead_t;
  end;

  win_entry_t: record
    label: label_t;
    tag: tag_t;
    vl: boolean;
    committed: boolean;
  end;

  rq_entry_t: record
    label: label_t;
    cls: class_t;
    trap: boolean;
    data: boolean;
  end;

var
  core_out: array [label_t] of out_t;
  core_n: out_count_t;
  core_valid: boolean;
  core_phase: phase_t;
  core_wait: 0..HANDLER_LIMIT + 1;
  core_vl: boolean;
  core_csr: boolean;
  core_tag: tag_t;
  local_wait: 0..LOCAL_WAIT_MAX + 1;

  iq: array [0..IQ_DEPTH-1] of iq_entry_t;
  iq_n: iq_count_t;
  dec_valid: boolean;
  dec_label: label_t;
  dec_vl: boolean;
  lq: array [0..LQ_DEPTH-1] of lq_entry_t;
  lq_n: lq_count_t;
  win: array [0..WIN-1] of win_entry_t;
  win_n: win_count_t;
  next_tag: tag_t;
  rq: array [0..RQ_DEPTH-1] of rq_entry_t;
  rq_n: rq_count_t;
  vl_r: boolean;
  csr_r: boolean;
  block_r: boolean;
  release_r: boolean;

function unanswered(): win_count_t;
var
  n: win_count_t;
begin
  n := 0;
  for i: 0..WIN-1 do
    if i < win_n then
      if !win[i].committed then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function held(l: label_t): 0..NOUT;
var
  n: 0..NOUT;
begin
  n := 0;
  for i: 0..IQ_DEPTH-1 do
    if i < iq_n then
      if iq[i].label = l then n := n + 1; endif;
    endif;
  endfor;
  if dec_valid & dec_label = l then n := n + 1; endif;
  for i: 0..LQ_DEPTH-1 do
    if i < lq_n then
      if lq[i].label = l then n := n + 1; endif;
    endif;
  endfor;
  for i: 0..WIN-1 do
    if i < win_n then
      if !win[i].committed then
        if win[i].label = l then n := n + 1; endif;
      endif;
    endif;
  endfor;
  for i: 0..RQ_DEPTH-1 do
    if i < rq_n then
      if rq[i].label = l then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- the unit holds nothing behind a queued trap response or an illegal instruction in the local queue
function kept(): out_count_t;
begin
  for i: 0..RQ_DEPTH-1 do
    if i < rq_n then
      if rq[i].trap then return rq[i].label + 1; endif;
    endif;
  endfor;
  for i: 0..LQ_DEPTH-1 do
    if i < lq_n then
      if lq[i].cls = ILL then return lq[i].label + 1; endif;
    endif;
  endfor;
  return core_n;
end;

procedure older_label(var l: label_t);
begin
  if l = 0 then
    error "unit holds an instruction that has been answered";
  endif;
  l := l - 1;
end;

-- labels are positions in the core's outstanding list and move down as responses are taken
procedure shift_labels();
begin
  for i: 0..IQ_DEPTH-1 do
    if i < iq_n then older_label(iq[i].label); endif;
  endfor;
  if dec_valid then older_label(dec_label); endif;
  for i: 0..LQ_DEPTH-1 do
    if i < lq_n then older_label(lq[i].label); endif;
  endfor;
  for i: 0..WIN-1 do
    if i < win_n then
      if !win[i].committed then older_label(win[i].label); endif;
    endif;
  endfor;
  for i: 0..RQ_DEPTH-1 do
    if i < rq_n then older_label(rq[i].label); endif;
  endfor;
end;

-- tags are counted from the oldest one the core still needs, since only their differences matter
procedure rebase_tags();
var
  base: tag_t;
  found: boolean;
begin
  base := core_tag;
  found := false;
  for i: label_t do
    if !found & i < core_n then
      if core_out[i].cls = VEC | core_out[i].cls = ILL then
        base := core_out[i].tag;
        found := true;
      endif;
    endif;
  endfor;
  for i: label_t do
    if i < core_n then
      if core_out[i].cls = VEC | core_out[i].cls = ILL then
        core_out[i].tag := (core_out[i].tag + NTAG - base) % NTAG;
      endif;
    endif;
  endfor;
  core_tag := (core_tag + NTAG - base) % NTAG;
  next_tag := (next_tag + NTAG - base) % NTAG;
  for i: 0..WIN-1 do
    if i < win_n then
      if !win[i].committed then
        win[i].tag := (win[i].tag + NTAG - base) % NTAG;
      endif;
    endif;
  endfor;
end;

-- vl and the CSR are toggles and are kept relative to the core's architectural values
procedure flip_values(which: class_t);
begin
  for i: label_t do
    if i < core_n then
      if which = VSET then
        core_out[i].vl := !core_out[i].vl;
      else
        core_out[i].csr := !core_out[i].csr;
      endif;
    endif;
  endfor;
  for i: 0..LQ_DEPTH-1 do
    if i < lq_n then
      if lq[i].cls = which then lq[i].data := !lq[i].data; endif;
    endif;
  endfor;
  for i: 0..RQ_DEPTH-1 do
    if i < rq_n then
      if rq[i].cls = which then rq[i].data := !rq[i].data; endif;
    endif;
  endfor;
  if which = VSET then
    core_vl := !core_vl;
    vl_r := !vl_r;
    if dec_valid then dec_vl := !dec_vl; endif;
    for i: 0..WIN-1 do
      if i < win_n then
        if !win[i].committed then win[i].vl := !win[i].vl; endif;
      endif;
    endfor;
  else
    core_csr := !core_csr;
    csr_r := !csr_r;
  endif;
end;

procedure tidy();
begin
  for i: label_t do
    if i >= core_n then
      undefine core_out[i];
    elsif core_out[i].cls = VSET | core_out[i].cls = CSRW then
      undefine core_out[i].tag;
    endif;
  endfor;
  for i: 0..IQ_DEPTH-1 do
    if i >= iq_n then undefine iq[i]; endif;
  endfor;
  if !dec_valid then
    undefine dec_label;
    undefine dec_vl;
  endif;
  for i: 0..LQ_DEPTH-1 do
    if i >= lq_n then undefine lq[i]; endif;
  endfor;
  for i: 0..WIN-1 do
    if i >= win_n then
      undefine win[i];
    elsif win[i].committed then
      undefine win[i].label;
      undefine win[i].tag;
      undefine win[i].vl;
    endif;
  endfor;
  for i: 0..RQ_DEPTH-1 do
    if i >= rq_n then
      undefine rq[i];
    elsif rq[i].trap then
      undefine rq[i].data;
    endif;
  endfor;
end;

startstate "reset"
begin
  core_n := 0;
  core_valid := false;
  core_phase := NORMAL;
  core_wait := 0;
  core_vl := false;
  core_csr := false;
  core_tag := 0;
  local_wait := 0;
  iq_n := 0;
  dec_valid := false;
  lq_n := 0;
  win_n := 0;
  next_tag := 0;
  rq_n := 0;
  vl_r := false;
  csr_r := false;
  block_r := false;
  release_r := false;
  undefine core_out;
  undefine iq;
  undefine lq;
  undefine win;
  undefine rq;
  tidy();
end;

-- choices that cannot matter in a cycle are fixed to keep duplicate successors out, and the class of
-- an offered instruction is chosen when it is accepted, since nothing sees it earlier
ruleset insn: class_t; offer: boolean; take: boolean; decide: decide_t; rename: boolean;
        retire: boolean do
rule "cycle"
  (insn = VEC | core_valid & !block_r & iq_n < IQ_DEPTH) &
  (insn != ILL | ILLEGAL_FROM_DECODE) &
  (!offer | !core_valid & core_phase != WITHDRAW) &
  (!take | rq_n > 0) &
  (decide = DEFER | unanswered() > 0) &
  (!rename | dec_valid & win_n < WIN) &
  (!retire | win_n > 0 & win[0].committed)
==>
var
  ready: boolean;
  accept: boolean;
  respond: boolean;
  trap_taken: boolean;
  head: rq_entry_t;
  open: win_count_t;
  candidate: win_count_t;
  rq_room: boolean;
  lq_first: boolean;
  cmt_take: boolean;
  rollback: boolean;
  lq_pop: boolean;
  older_unresp: boolean;
  dec_open: boolean;
  dec_ready: boolean;
  dec_take: boolean;
  dec_load: boolean;
  flush: boolean;
  local: boolean;
  cls: class_t;
  label: label_t;
  committer: label_t;
  ahead: ahead_t;
  arrival: label_t;
  prev_vl: boolean;
  prev_csr: boolean;
begin
  -- port outputs of this cycle
  ready := !block_r & iq_n < IQ_DEPTH;
  accept := core_valid & ready;
  respond := rq_n > 0 & take;
  trap_taken := false;

  -- local answer bound, counted from the later of acceptance and the previous response
  if core_n > 0 & rq_n = 0 & core_out[0].cls != VEC then
    if local_wait <= LOCAL_WAIT_MAX then local_wait := local_wait + 1; endif;
  else
    local_wait := 0;
  endif;

  -- commit point and local queue head
  open := unanswered();
  candidate := WIN;
  for i: 0..WIN-1 do
    if candidate = WIN & i < win_n then
      if !win[i].committed then candidate := i; endif;
    endif;
  endfor;
  rq_room := rq_n < RQ_DEPTH;
  lq_first := lq_n > 0;
  if lq_first then lq_first := lq[0].ahead = 0; endif;
  cmt_take := candidate < WIN & decide != DEFER & rq_room & !lq_first;
  rollback := cmt_take & decide = GIVE_TRAP;
  lq_pop := rq_room & lq_first;

  -- decode stalls
  older_unresp := dec_valid | open > 0 | lq_n > 0;
  dec_ready := rename & win_n < WIN;
  dec_take := dec_valid & dec_ready & !rollback;
  dec_load := false;
  if iq_n > 0 & !rollback then
    cls := iq[0].cls;
    label := iq[0].label;
    local := cls != VEC;
    if !(cls = CSRW & older_unresp) then
      if local then
        dec_load := lq_n < LQ_DEPTH;
      else
        dec_load := !dec_valid | dec_ready;
      endif;
    endif;
  endif;
  ahead := open + (dec_valid ? 1 : 0) - (cmt_take ? 1 : 0);

  -- response transfer
  if respond then
    head := rq[0];
    assert head.label = 0 "response out of program order";
    assert core_n > 0 "response with no instruction outstanding";
    if head.trap then
      assert core_out[0].cls = VEC | core_out[0].cls = ILL "trap response for a legal local answer";
      trap_taken := true;
    else
      assert core_out[0].cls != ILL "illegal instruction answered clear";
      switch core_out[0].cls
      case VSET:
        assert head.data = core_out[0].vl "vsetvl response differs from the program-order vl";
      case CSRW:
        assert head.data = !core_out[0].csr "CSR write response differs from the old value";
      endswitch;
    endif;
    core_vl := core_out[0].vl;
    core_csr := core_out[0].csr;
    if trap_taken then
      if core_out[0].cls = ILL then
        core_tag := core_out[0].tag;
      else
        core_tag := (core_out[0].tag + 1) % NTAG;
      endif;
    endif;
    for i: 0..RQ_DEPTH-2 do
      if i + 1 < rq_n then rq[i] := rq[i + 1]; endif;
    endfor;
    rq_n := rq_n - 1;
  endif;

  -- commit of the oldest unanswered window entry
  if cmt_take then
    committer := win[candidate].label;
    assert committer < core_n "window answers an instruction the core does not hold";
    assert csr_r = core_out[committer].csr "window instruction sees a CSR value out of program order";
    rq[rq_n].label := committer;
    rq[rq_n].cls := VEC;
    rq[rq_n].trap := rollback;
    rq_n := rq_n + 1;
    win[candidate].committed := true;
    if rollback then
      next_tag := (win[candidate].tag + 1) % NTAG;
      vl_r := win[candidate].vl;
      win_n := candidate + 1;
      iq_n := 0;
      dec_valid := false;
      lq_n := 0;
    endif;
  endif;

  -- local queue to the response queue
  if lq_pop then
    assert !cmt_take "two responses queued in one cycle";
    rq[rq_n].label := lq[0].label;
    rq[rq_n].cls := lq[0].cls;
    rq[rq_n].trap := lq[0].cls = ILL;
    if lq[0].cls != ILL then rq[rq_n].data := lq[0].data; endif;
    rq_n := rq_n + 1;
    for i: 0..LQ_DEPTH-2 do
      if i + 1 < lq_n then lq[i] := lq[i + 1]; endif;
    endfor;
    lq_n := lq_n - 1;
  endif;
  if cmt_take & !rollback then
    for i: 0..LQ_DEPTH-1 do
      if i < lq_n then
        if lq[i].ahead > 0 then lq[i].ahead := lq[i].ahead - 1; endif;
      endif;
    endfor;
  endif;

  -- retirement, then rename from the decode register
  if retire & win_n > 0 then
    if win[0].committed then
      for i: 0..WIN-2 do
        if i + 1 < win_n then win[i] := win[i + 1]; endif;
      endfor;
      win_n := win_n - 1;
    endif;
  endif;
  if dec_take then
    assert next_tag = core_out[dec_label].tag "window tag out of program order";
    win[win_n].label := dec_label;
    win[win_n].tag := next_tag;
    win[win_n].vl := dec_vl;
    win[win_n].committed := false;
    win_n := win_n + 1;
    next_tag := (next_tag + 1) % NTAG;
    dec_valid := false;
  endif;

  -- decode
  if dec_load then
    switch cls
    case VEC:
      assert vl_r = core_out[label].vl "decode uses a vl out of program order";
      dec_valid := true;
      dec_label := label;
      dec_vl := vl_r;
    case VSET:
      vl_r := !vl_r;
      lq[lq_n].label := label;
      lq[lq_n].cls := cls;
      lq[lq_n].data := vl_r;
      lq[lq_n].ahead := ahead;
      lq_n := lq_n + 1;
    case CSRW:
      lq[lq_n].label := label;
      lq[lq_n].cls := cls;
      lq[lq_n].data := csr_r;
      lq[lq_n].ahead := ahead;
      lq_n := lq_n + 1;
      csr_r := !csr_r;
    case ILL:
      lq[lq_n].label := label;
      lq[lq_n].cls := cls;
      lq[lq_n].ahead := ahead;
      lq_n := lq_n + 1;
    endswitch;
    for i: 0..IQ_DEPTH-2 do
      if i + 1 < iq_n then iq[i] := iq[i + 1]; endif;
    endfor;
    iq_n := iq_n - 1;
    if cls = ILL then iq_n := 0; endif;
  endif;
  flush := rollback | dec_load & cls = ILL;

  -- issue transfer, into the core's list in program order
  if accept then
    assert !trap_taken "instruction accepted in the cycle a trap response is taken";
    arrival := core_n;
    if core_n > 0 then
      prev_vl := core_out[core_n - 1].vl;
      prev_csr := core_out[core_n - 1].csr;
    else
      prev_vl := core_vl;
      prev_csr := core_csr;
    endif;
    core_out[arrival].cls := insn;
    core_out[arrival].vl := prev_vl;
    core_out[arrival].csr := prev_csr;
    switch insn
    case VEC:
      core_out[arrival].tag := core_tag;
      core_tag := (core_tag + 1) % NTAG;
    case VSET:
      core_out[arrival].vl := !prev_vl;
    case CSRW:
      core_out[arrival].csr := !prev_csr;
    case ILL:
      core_out[arrival].tag := core_tag;
    endswitch;
    core_n := core_n + 1;
    if !flush then
      iq[iq_n].label := arrival;
      iq[iq_n].cls := insn;
      iq_n := iq_n + 1;
    endif;
    core_valid := false;
    if core_phase = HANDLER then
      core_phase := NORMAL;
      core_wait := 0;
    endif;
  elsif core_valid & core_phase = HANDLER then
    core_wait := core_wait + 1;
  endif;

  -- issue held from a trap or an illegal decode until the cycle after the trap response is taken
  if flush then
    block_r := true;
    release_r := false;
  elsif release_r then
    block_r := false;
    release_r := false;
  elsif block_r & trap_taken then
    release_r := true;
  endif;

  -- core after a trap
  if core_phase = WITHDRAW then
    core_phase := HANDLER;
  endif;
  if trap_taken then
    core_phase := WITHDRAW;
    core_valid := false;
  endif;

  -- next offer
  if offer then core_valid := true; endif;

  -- the core drops its answered head, and all of it on a trap
  if respond then
    shift_labels();
    for i: label_t do
      if i + 1 < core_n then core_out[i] := core_out[i + 1]; endif;
    endfor;
    core_n := core_n - 1;
    if trap_taken then core_n := 0; endif;
  endif;

  rebase_tags();
  if core_vl then flip_values(VSET); endif;
  if core_csr then flip_values(CSRW); endif;
  tidy();
end;
end;

invariant "every outstanding instruction is held once, none after a trap"
  forall l: label_t do
    held(l) = (l < kept() ? 1 : 0)
  endforall;

invariant "responses queued in program order"
  forall i: 0..RQ_DEPTH-1 do
    i < rq_n -> rq[i].label = i
  endforall;

invariant "local answers queued in program order"
  forall i: 0..LQ_DEPTH-1 do
    forall j: 0..LQ_DEPTH-1 do
      i < j & j < lq_n -> lq[i].label < lq[j].label & lq[i].ahead <= lq[j].ahead
    endforall
  endforall;

invariant "local answer presented without waiting for the window"
  local_wait <= LOCAL_WAIT_MAX;

invariant "first handler instruction accepted by t+8"
  core_wait <= HANDLER_LIMIT;

invariant "drained unit holds the program-order vl, CSR and tag"
  core_n = 0 -> vl_r = core_vl & csr_r = core_csr & next_tag = core_tag;

liveness "every instruction is answered"
  core_n = 0 & !core_valid;
