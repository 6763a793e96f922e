const
  NUM_LINES : 2;
  NUM_PORTS : 2;
  PORT_REQS : 2;
  NUM_MSHRS : 2;
  REPLAY_DEPTH : 2;
  QUEUE_DEPTH : 2;
  MAX_SNOOPS : 1;
  MAX_AGE : 1;
  NUM_REQS : 4;
  MEMBERS : 4;

type
  line_t : scalarset(NUM_LINES);
  port_t : 0..NUM_PORTS-1;
  req_t : 0..NUM_REQS-1;
  mshr_t : 0..NUM_MSHRS-1;
  mshr_match_t : 0..NUM_MSHRS;
  replay_t : 0..REPLAY_DEPTH-1;
  replay_count_t : 0..REPLAY_DEPTH;
  queue_t : 0..QUEUE_DEPTH-1;
  queue_count_t : 0..QUEUE_DEPTH;
  member_t : 0..MEMBERS-1;
  member_count_t : 0..MEMBERS;
  sent_t : 0..PORT_REQS;
  snoop_count_t : 0..MAX_SNOOPS;
  value_t : 0..MAX_AGE;

  cmd_t : enum { CMD_READ, CMD_WRITE, CMD_ADD };
  line_state_t : enum { LS_I, LS_S, LS_E, LS_M };
  dir_state_t : enum { DIR_I, DIR_S, DIR_OWNER };
  host_op_t : enum { RD_SHARED, RD_OWN, UPGRADE };
  snp_op_t : enum { SNP_INV, SNP_SHARED };
  op_kind_t : enum { OP_REQ, OP_FILL, OP_REPLAY, OP_SNOOP };
  mshr_phase_t : enum { MSHR_WAIT_EVICT, MSHR_WAIT, MSHR_GRANTED, MSHR_FILLING, MSHR_REPLAYING, MSHR_DRAINING };

  request_t : record
    req : req_t;
    cmd : cmd_t;
    line : line_t;
  end;

  stage_t : record
    valid : boolean;
    kind : op_kind_t;
    req : request_t;
    mshr : mshr_t;
    snp_op : snp_op_t;
    match_mshr : mshr_match_t;
    match_evict : boolean;
    match_parked : boolean;
    match_state : line_state_t;
  end;

  mshr_entry_t : record
    valid : boolean;
    line : line_t;
    phase : mshr_phase_t;
    asked : host_op_t;
    upgrade_after : boolean;
    grant_e : boolean;
    grant_data : value_t;
    count : member_count_t;
    member : array [member_t] of request_t;
  end;

  replay_entry_t : record
    valid : boolean;
    req : request_t;
    issued : boolean;
  end;

  queue_entry_t : record
    valid : boolean;
    req : request_t;
  end;

  evict_entry_t : record
    valid : boolean;
    line : line_t;
    data : value_t;
    snooped : boolean;
  end;

  snoop_t : record
    valid : boolean;
    line : line_t;
    op : snp_op_t;
    before : replay_count_t;
  end;

var
  -- tag array
  way_line : line_t;
  way_state : line_state_t;
  way_data : value_t;

  s1 : stage_t;
  s2 : stage_t;

  mshr : array [mshr_t] of mshr_entry_t;
  replay : array [replay_t] of replay_entry_t;
  evict : evict_entry_t;

  queue : array [queue_t] of queue_entry_t;
  queue_issued : queue_count_t;

  -- host
  host_snoop : snoop_t;
  parked_snoop : snoop_t;
  snoops_left : snoop_count_t;
  dir : array [line_t] of dir_state_t;
  mem : array [line_t] of value_t;

  -- ports and order check
  sent : array [port_t] of sent_t;
  req_line : array [req_t] of line_t;
  done : array [req_t] of boolean;

-- helpers
function req_port(r : req_t) : port_t;
begin
  return r / PORT_REQS;
end;

function req_index(r : req_t) : sent_t;
begin
  return r % PORT_REQS;
end;

function way_is(l : line_t) : boolean;
begin
  return !isundefined(way_line) & way_line = l;
end;

function holds(l : line_t) : boolean;
begin
  return way_is(l) & way_state != LS_I;
end;

function mshr_of(l : line_t) : mshr_match_t;
begin
  for m : mshr_t do
    if mshr[m].valid & mshr[m].line = l then
      return m;
    endif;
  endfor;
  return NUM_MSHRS;
end;

function parked_count(l : line_t) : replay_count_t;
var
  n : replay_count_t;
begin
  n := 0;
  for i : replay_t do
    if replay[i].valid & replay[i].req.line = l then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_mshrs() : 0..NUM_MSHRS;
var
  n : 0..NUM_MSHRS;
begin
  n := 0;
  for m : mshr_t do
    if !mshr[m].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_replays() : replay_count_t;
var
  n : replay_count_t;
begin
  n := 0;
  for i : replay_t do
    if !replay[i].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function queue_in_flight() : 0..2;
var
  n : 0..2;
begin
  n := 0;
  if s1.valid & s1.kind = OP_REQ then
    n := n + 1;
  endif;
  if s2.valid & s2.kind = OP_REQ then
    n := n + 1;
  endif;
  return n;
end;

procedure age(var v : value_t);
begin
  if !isundefined(v) & v < MAX_AGE then
    v := v + 1;
  endif;
end;

-- a request takes effect: per-port order, read data and write ageing
procedure take_effect(r : request_t; data : value_t);
begin
  assert !done[r.req] "request took effect twice";
  for k : req_t do
    if req_port(k) = req_port(r.req) & req_index(k) < req_index(r.req) & req_line[k] = r.line then
      assert done[k] "same-line requests of one port took effect out of order";
    endif;
  endfor;
  done[r.req] := true;

  if r.cmd = CMD_READ then
    assert data = 0 "read returned stale data";
  else
    age(mem[r.line]);
    if evict.valid & evict.line = r.line then
      age(evict.data);
    endif;
    for m : mshr_t do
      if mshr[m].valid & mshr[m].line = r.line then
        age(mshr[m].grant_data);
      endif;
    endfor;
  endif;
end;

procedure clear_stage(var s : stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure free_mshr(m : mshr_t);
begin
  undefine mshr[m];
  mshr[m].valid := false;
end;

procedure park(r : request_t);
var
  placed : boolean;
begin
  placed := false;
  for i : replay_t do
    if !placed & !replay[i].valid then
      replay[i].valid := true;
      replay[i].req := r;
      replay[i].issued := false;
      placed := true;
    endif;
  endfor;
  assert placed "replay buffer overflow despite the reservation";
end;

procedure remove_replay(i : replay_t);
begin
  for j : replay_t do
    if j >= i & j < REPLAY_DEPTH - 1 then
      replay[j] := replay[j + 1];
    endif;
  endfor;
  undefine replay[REPLAY_DEPTH - 1];
  replay[REPLAY_DEPTH - 1].valid := false;
end;

procedure add_member(m : mshr_t; r : request_t);
begin
  assert mshr[m].count < MEMBERS "member list overflow";
  mshr[m].member[mshr[m].count] := r;
  mshr[m].count := mshr[m].count + 1;
end;

procedure clear_members(m : mshr_t);
begin
  undefine mshr[m].member;
  mshr[m].count := 0;
end;

procedure mshr_send(m : mshr_t; op : host_op_t);
begin
  mshr[m].asked := op;
  undefine mshr[m].grant_e;
  undefine mshr[m].grant_data;
  if evict.valid & evict.line = mshr[m].line then
    mshr[m].phase := MSHR_WAIT_EVICT;
  else
    mshr[m].phase := MSHR_WAIT;
  endif;
end;

procedure unissue_line(l : line_t);
begin
  for i : replay_t do
    if replay[i].valid & replay[i].req.line = l then
      replay[i].issued := false;
    endif;
  endfor;
end;

-- the mshr keeps its line until its replay list is empty, then drains its replies
procedure mshr_after_pass(m : mshr_t);
begin
  if parked_count(mshr[m].line) > 0 then
    mshr[m].phase := MSHR_REPLAYING;
  else
    mshr[m].phase := MSHR_DRAINING;
  endif;
end;

function chain_open(m : mshr_t) : boolean;
begin
  return mshr[m].phase = MSHR_WAIT_EVICT | mshr[m].phase = MSHR_WAIT
    | mshr[m].phase = MSHR_GRANTED | mshr[m].phase = MSHR_FILLING;
end;

function has_atomic(m : mshr_t) : boolean;
begin
  return exists k : member_t do k < mshr[m].count & mshr[m].member[k].cmd != CMD_READ endexists;
end;

procedure cancel_queue_ops();
begin
  if s1.valid & s1.kind = OP_REQ then
    clear_stage(s1);
  endif;
  queue_issued := 0;
end;

procedure pop_queue();
begin
  for q : queue_t do
    if q < QUEUE_DEPTH - 1 then
      queue[q] := queue[q + 1];
    endif;
  endfor;
  undefine queue[QUEUE_DEPTH - 1];
  queue[QUEUE_DEPTH - 1].valid := false;
  queue_issued := queue_issued - 1;
end;

-- S2: queue request
procedure s2_request();
var
  r : request_t;
  m : mshr_match_t;
  n : mshr_t;
  found : boolean;
  needs_own : boolean;
  state : line_state_t;
begin
  r := s2.req;
  m := s2.match_mshr;
  needs_own := r.cmd != CMD_READ;
  state := s2.match_state;

  -- an mshr that is only draining replies no longer takes requests
  if m != NUM_MSHRS then
    if !mshr[m].valid then
      m := NUM_MSHRS;
    elsif mshr[m].phase = MSHR_DRAINING then
      if state != LS_I & (!needs_own | state = LS_E | state = LS_M) then
        m := NUM_MSHRS;
      else
        cancel_queue_ops();
        return;
      endif;
    endif;
  endif;

  -- join the line's mshr, a group ahead of the fill pass hands its append to it
  if m != NUM_MSHRS then
    if !s2.match_parked & r.cmd = CMD_READ & !has_atomic(m) & chain_open(m) then
      add_member(m, r);
    elsif !s2.match_parked & r.cmd = CMD_ADD & chain_open(m) then
      add_member(m, r);
      if mshr[m].asked = RD_SHARED then
        mshr[m].upgrade_after := true;
      endif;
    else
      park(r);
    endif;
    pop_queue();
    return;
  endif;

  if state != LS_I & (!needs_own | state = LS_E | state = LS_M) then
    -- hit
    take_effect(r, way_data);
    if needs_own then
      way_state := LS_M;
      way_data := 0;
    endif;
    pop_queue();
    return;
  endif;

  if state = LS_I then
    -- miss: the way must not be pending and a dirty victim needs an eviction entry
    if !isundefined(way_line) & way_line != r.line & mshr_of(way_line) != NUM_MSHRS then
      cancel_queue_ops();
      return;
    endif;
    if way_state = LS_M & evict.valid then
      cancel_queue_ops();
      return;
    endif;
    if way_state = LS_M then
      evict.valid := true;
      evict.line := way_line;
      evict.data := way_data;
      evict.snooped := false;
      dir[way_line] := DIR_I;
    endif;
    way_line := r.line;
    way_state := LS_I;
    undefine way_data;
  endif;

  -- allocate
  found := false;
  for k : mshr_t do
    if !found & !mshr[k].valid then
      n := k;
      found := true;
    endif;
  endfor;
  assert found "no free MSHR despite the reservation";
  undefine mshr[n];
  mshr[n].valid := true;
  mshr[n].line := r.line;
  mshr[n].upgrade_after := false;
  clear_members(n);
  if !needs_own then
    mshr_send(n, RD_SHARED);
  elsif state = LS_S then
    mshr_send(n, UPGRADE);
  else
    mshr_send(n, RD_OWN);
  endif;
  if !s2.match_evict then
    mshr[n].phase := MSHR_WAIT;
  endif;
  if r.cmd = CMD_WRITE then
    park(r);
  else
    add_member(n, r);
  endif;
  pop_queue();
end;

-- S2: fill pass writes the line, applies the chain and answers merged reads
procedure s2_fill();
var
  m : mshr_t;
  l : line_t;
  waiting : boolean;
  kept : member_count_t;
  chain : array [member_t] of request_t;
begin
  m := s2.mshr;
  l := mshr[m].line;
  assert mshr[m].valid & mshr[m].phase = MSHR_FILLING "fill pass without its MSHR";
  assert way_is(l) "fill without its way";
  way_data := mshr[m].grant_data;
  if mshr[m].grant_e then
    way_state := LS_E;
  else
    way_state := LS_S;
  endif;

  waiting := false;
  for k : member_t do
    if k < mshr[m].count & !waiting then
      if mshr[m].member[k].cmd = CMD_READ then
        take_effect(mshr[m].member[k], way_data);
      elsif way_state = LS_S then
        waiting := true;
      else
        take_effect(mshr[m].member[k], way_data);
        way_state := LS_M;
        way_data := 0;
      endif;
    endif;
  endfor;

  if waiting then
    -- reads are answered, the chain waits for the upgrade
    kept := 0;
    for k : member_t do
      if k < mshr[m].count then
        if mshr[m].member[k].cmd != CMD_READ then
          chain[kept] := mshr[m].member[k];
          kept := kept + 1;
        endif;
      endif;
    endfor;
    clear_members(m);
    for k : member_t do
      if k < kept then
        add_member(m, chain[k]);
      endif;
    endfor;
    mshr_send(m, UPGRADE);
    mshr[m].upgrade_after := false;
    return;
  endif;

  clear_members(m);
  mshr_after_pass(m);
end;

-- S2: replay of the oldest parked request of the line
procedure s2_replay();
var
  m : mshr_t;
  r : request_t;
  head : replay_count_t;
  found : boolean;
begin
  m := s2.mshr;
  r := s2.req;

  found := false;
  for i : replay_t do
    if !found & replay[i].valid & replay[i].req.line = r.line then
      head := i;
      found := true;
    endif;
  endfor;
  if !found | !mshr[m].valid | mshr[m].phase != MSHR_REPLAYING then
    return;
  endif;
  if replay[head].req.req != r.req then
    return;
  endif;

  if holds(r.line) & (r.cmd = CMD_READ | way_state = LS_E | way_state = LS_M) then
    take_effect(r, way_data);
    if r.cmd != CMD_READ then
      way_state := LS_M;
      way_data := 0;
    endif;
    remove_replay(head);
    if parked_snoop.valid & parked_snoop.line = r.line & parked_snoop.before > 0 then
      parked_snoop.before := parked_snoop.before - 1;
    endif;
    mshr_after_pass(m);
  else
    -- re-arm: this replay and every later one stay parked
    unissue_line(r.line);
    if r.cmd = CMD_READ then
      mshr_send(m, RD_SHARED);
    elsif holds(r.line) then
      mshr_send(m, UPGRADE);
    else
      mshr_send(m, RD_OWN);
    endif;
  endif;
end;

-- S2: snoop, answered or parked in the mshr
procedure s2_snoop();
var
  l : line_t;
  m : mshr_match_t;
  before : replay_count_t;
begin
  l := s2.req.line;
  m := s2.match_mshr;

  if parked_snoop.valid then
    before := parked_snoop.before;
  else
    before := parked_count(l);
  endif;
  if !s2.match_evict & m != NUM_MSHRS & mshr[m].valid then
    if mshr[m].phase = MSHR_GRANTED | mshr[m].phase = MSHR_FILLING
       | (mshr[m].phase = MSHR_REPLAYING & before > 0) then
      parked_snoop.valid := true;
      parked_snoop.line := l;
      parked_snoop.op := s2.snp_op;
      parked_snoop.before := before;
      return;
    endif;
  endif;

  -- WB_ACK can free the entry between the S1 match and S2
  if s2.match_evict & evict.valid & evict.line = l then
    mem[l] := evict.data;
    evict.snooped := true;
    dir[l] := DIR_I;
  elsif holds(l) & s2.match_state != LS_I then
    if way_state = LS_M then
      mem[l] := way_data;
    endif;
    if s2.snp_op = SNP_INV then
      way_state := LS_I;
      undefine way_data;
      dir[l] := DIR_I;
    else
      way_state := LS_S;
      dir[l] := DIR_S;
    endif;
  else
    dir[l] := DIR_I;
  endif;

  undefine parked_snoop;
  parked_snoop.valid := false;
  undefine host_snoop;
  host_snoop.valid := false;
end;

-- S1: tag read and address matches, after the S2 writes of this cycle
procedure s1_match();
begin
  s1.match_mshr := mshr_of(s1.req.line);
  s1.match_evict := evict.valid & evict.line = s1.req.line;
  s1.match_parked := parked_count(s1.req.line) > 0;
  if way_is(s1.req.line) then
    s1.match_state := way_state;
  else
    s1.match_state := LS_I;
  endif;
end;

-- S0: the parked snoop may replay once the grant's work before it is done
function snoop_ready() : boolean;
var
  m : mshr_match_t;
begin
  if !parked_snoop.valid then
    return false;
  endif;
  m := mshr_of(parked_snoop.line);
  return m = NUM_MSHRS
    | mshr[m].phase = MSHR_WAIT | mshr[m].phase = MSHR_WAIT_EVICT | mshr[m].phase = MSHR_DRAINING
    | (mshr[m].phase = MSHR_REPLAYING & parked_snoop.before = 0);
end;

function snoop_in_flight() : boolean;
begin
  return (s1.valid & s1.kind = OP_SNOOP) | (s2.valid & s2.kind = OP_SNOOP);
end;

-- the next replay of an mshr, if the parked snoop does not hold it back
function replay_ready(m : mshr_t) : replay_count_t;
var
  j : replay_count_t;
  pick : replay_count_t;
begin
  pick := REPLAY_DEPTH;
  j := 0;
  if !mshr[m].valid | mshr[m].phase != MSHR_REPLAYING then
    return pick;
  endif;
  for i : replay_t do
    if replay[i].valid & replay[i].req.line = mshr[m].line then
      if pick = REPLAY_DEPTH & !replay[i].issued
         & !(parked_snoop.valid & parked_snoop.line = mshr[m].line & j >= parked_snoop.before) then
        pick := i;
      endif;
      j := j + 1;
    endif;
  endfor;
  return pick;
end;

procedure s0_select();
var
  chosen : boolean;
  pick : replay_count_t;
begin
  clear_stage(s1);
  chosen := false;

  -- snoop
  if !snoop_in_flight() then
    if snoop_ready() then
      s1.valid := true;
      s1.kind := OP_SNOOP;
      s1.req.line := parked_snoop.line;
      s1.snp_op := parked_snoop.op;
      chosen := true;
    elsif host_snoop.valid & !parked_snoop.valid then
      s1.valid := true;
      s1.kind := OP_SNOOP;
      s1.req.line := host_snoop.line;
      s1.snp_op := host_snoop.op;
      chosen := true;
    endif;
  endif;

  -- fill, then replay
  for m : mshr_t do
    if !chosen & mshr[m].valid & mshr[m].phase = MSHR_GRANTED then
      mshr[m].phase := MSHR_FILLING;
      s1.valid := true;
      s1.kind := OP_FILL;
      s1.mshr := m;
      s1.req.line := mshr[m].line;
      chosen := true;
    endif;
  endfor;
  for m : mshr_t do
    pick := replay_ready(m);
    if !chosen & pick != REPLAY_DEPTH then
      replay[pick].issued := true;
      s1.valid := true;
      s1.kind := OP_REPLAY;
      s1.mshr := m;
      s1.req := replay[pick].req;
      chosen := true;
    endif;
  endfor;

  -- queue head, with its worst-case reservation
  if !chosen & queue_issued < QUEUE_DEPTH then
    if queue[queue_issued].valid
       & free_mshrs() > queue_in_flight() & free_replays() > queue_in_flight() then
      s1.valid := true;
      s1.kind := OP_REQ;
      s1.req := queue[queue_issued].req;
      queue_issued := queue_issued + 1;
      chosen := true;
    endif;
  endif;

end;

function s0_has_work() : boolean;
begin
  return (!snoop_in_flight() & (snoop_ready() | (host_snoop.valid & !parked_snoop.valid)))
    | (exists m : mshr_t do
         mshr[m].valid & (mshr[m].phase = MSHR_GRANTED | replay_ready(m) != REPLAY_DEPTH)
       endexists)
    | (queue_issued < QUEUE_DEPTH
       & queue[queue_issued].valid
       & free_mshrs() > queue_in_flight() & free_replays() > queue_in_flight());
end;

procedure init_state();
begin
  undefine way_line;
  way_state := LS_I;
  undefine way_data;
  clear_stage(s1);
  clear_stage(s2);
  for m : mshr_t do
    free_mshr(m);
  endfor;
  for i : replay_t do
    undefine replay[i];
    replay[i].valid := false;
  endfor;
  undefine evict;
  evict.valid := false;
  for q : queue_t do
    undefine queue[q];
    queue[q].valid := false;
  endfor;
  queue_issued := 0;
  undefine host_snoop;
  host_snoop.valid := false;
  undefine parked_snoop;
  parked_snoop.valid := false;
  snoops_left := MAX_SNOOPS;
  for l : line_t do
    dir[l] := DIR_I;
    mem[l] := 0;
  endfor;
  for p : port_t do
    sent[p] := 0;
  endfor;
  for r : req_t do
    undefine req_line[r];
    done[r] := false;
  endfor;
end;

startstate
begin
  init_state();
end;

-- one clock: S2 first, so the S1 lookup sees this cycle's S2 writes
rule "clock"
  s1.valid | s2.valid | s0_has_work()
  | exists m : mshr_t do mshr[m].valid & mshr[m].phase = MSHR_DRAINING endexists
==>
var
  draining : array [mshr_t] of boolean;
begin
  for m : mshr_t do
    draining[m] := mshr[m].valid & mshr[m].phase = MSHR_DRAINING;
  endfor;

  if s2.valid then
    switch s2.kind
      case OP_REQ: s2_request();
      case OP_FILL: s2_fill();
      case OP_REPLAY: s2_replay();
      case OP_SNOOP: s2_snoop();
    endswitch;
  endif;
  clear_stage(s2);

  if s1.valid then
    s1_match();
    s2 := s1;
  endif;

  s0_select();

  -- replies of a finished pass drain in the following cycle
  for m : mshr_t do
    if draining[m] then
      free_mshr(m);
    endif;
  endfor;
end;

-- ports
ruleset p : port_t; c : cmd_t; l : line_t do
  rule "port sends request"
    sent[p] < PORT_REQS & !queue[QUEUE_DEPTH - 1].valid
  ==>
  var
    r : req_t;
    placed : boolean;
  begin
    r := p * PORT_REQS + sent[p];
    placed := false;
    for q : queue_t do
      if !placed & !queue[q].valid then
        queue[q].valid := true;
        queue[q].req.req := r;
        queue[q].req.cmd := c;
        queue[q].req.line := l;
        placed := true;
      endif;
    endfor;
    req_line[r] := l;
    sent[p] := sent[p] + 1;
  end;
endruleset;

-- host
ruleset m : mshr_t; exclusive : boolean do
  rule "host grants"
    mshr[m].valid & mshr[m].phase = MSHR_WAIT
    & !(host_snoop.valid & host_snoop.line = mshr[m].line)
    & (exclusive | mshr[m].asked = RD_SHARED)
  ==>
  begin
    mshr[m].phase := MSHR_GRANTED;
    mshr[m].grant_e := exclusive;
    mshr[m].grant_data := mem[mshr[m].line];
    if exclusive then
      dir[mshr[m].line] := DIR_OWNER;
    else
      dir[mshr[m].line] := DIR_S;
    endif;
  end;
endruleset;

ruleset l : line_t; op : snp_op_t do
  rule "host snoops"
    snoops_left > 0 & !host_snoop.valid
  ==>
  begin
    host_snoop.valid := true;
    host_snoop.line := l;
    host_snoop.op := op;
    snoops_left := snoops_left - 1;
  end;
endruleset;

rule "host acknowledges writeback"
  evict.valid
==>
begin
  if !evict.snooped then
    mem[evict.line] := evict.data;
  endif;
  for m : mshr_t do
    if mshr[m].valid & mshr[m].line = evict.line & mshr[m].phase = MSHR_WAIT_EVICT then
      mshr[m].phase := MSHR_WAIT;
    endif;
  endfor;
  undefine evict;
  evict.valid := false;
end;

function quiet() : boolean;
begin
  return !s1.valid & !s2.valid & !evict.valid & !host_snoop.valid & !parked_snoop.valid
    & (forall m : mshr_t do !mshr[m].valid endforall)
    & (forall i : replay_t do !replay[i].valid endforall)
    & (forall q : queue_t do !queue[q].valid endforall);
end;

function all_sent() : boolean;
begin
  return forall p : port_t do sent[p] = PORT_REQS endforall;
end;

-- a finished run starts again, so the end of a run is not taken for a deadlock
rule "run ends"
  quiet() & all_sent() & snoops_left = 0
==>
begin
  init_state();
end;

-- properties
invariant "device ownership is recorded by the host"
  (way_state = LS_E | way_state = LS_M) -> dir[way_line] = DIR_OWNER;

invariant "a shared copy is recorded by the host"
  way_state = LS_S -> dir[way_line] != DIR_I;

invariant "every held line holds the latest write"
  way_state != LS_I -> way_data = 0;

invariant "one MSHR per line"
  forall a : mshr_t do forall b : mshr_t do
    (a != b & mshr[a].valid & mshr[b].valid) -> mshr[a].line != mshr[b].line
  endforall endforall;

invariant "every request takes effect exactly once"
  quiet() -> forall r : req_t do
    (req_index(r) < sent[req_port(r)]) -> done[r]
  endforall;

cover "victim written back while its line is requested again"
  evict.valid & exists m : mshr_t do mshr[m].valid & mshr[m].line = evict.line endexists;

cover "snoop parked behind a fill"
  parked_snoop.valid;

cover "replay re-arms its MSHR"
  exists m : mshr_t do
    mshr[m].valid & mshr[m].phase = MSHR_WAIT & parked_count(mshr[m].line) > 0
    & (exists i : replay_t do replay[i].valid & replay[i].req.line = mshr[m].line endexists)
    & dir[mshr[m].line] != DIR_OWNER & holds(mshr[m].line)
  endexists;

cover "two requests to one line in S1 and S2"
  s1.valid & s2.valid & s1.kind = OP_REQ & s2.kind = OP_REQ & s1.req.line = s2.req.line;

cover "queue request meets a pending way"
  s2.valid & s2.kind = OP_REQ & s2.match_state = LS_I
  & !isundefined(way_line) & !way_is(s2.req.line) & exists m : mshr_t do mshr[m].valid & mshr[m].line = way_line endexists;

liveness "every request and snoop completes"
  quiet();
