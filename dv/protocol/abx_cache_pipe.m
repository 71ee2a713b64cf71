const
  LINES: 2;
  MSHRS: 2;
  TARGETS: 2;
  ENTRIES: 4;
  PORTS: 2;
  IDS: 1;
  FILL_PORT: 0;

type
  line_t: 0..LINES-1;
  mshr_t: 0..MSHRS-1;
  target_t: 0..TARGETS-1;
  count_t: 0..TARGETS;
  entry_t: 0..ENTRIES-1;
  port_t: 0..PORTS-1;
  id_t: 0..IDS-1;
  version_t: 0..1;
  input_t: 0..LINES;
  return_t: 0..PORTS*IDS;

  op_t: enum { OP_EMPTY, OP_LOOKUP, OP_HIT, OP_MERGE, OP_MISS, OP_NONALLOC };
  saw_t: enum { SAW_NONE, SAW_TAG, SAW_MSHR };
  source_t: enum { SRC_HIT, SRC_FILL, SRC_PORT };
  mshr_state_t: enum { M_IDLE, M_PENDING, M_RETURNED, M_DELIVER };
  entry_state_t: enum { E_FREE, E_WAIT, E_DONE };

  data_t: record
    line: line_t;
    version: version_t;
    bad: boolean;
  end;

  stage_t: record
    op: op_t;
    entry: entry_t;
    line: line_t;
    saw: saw_t;
    seen: mshr_t;
    full: boolean;
    mshr: mshr_t;
    data: data_t;
  end;

  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    count: count_t;
    sent: count_t;
    target: array [target_t] of entry_t;
    data: data_t;
    err: boolean;
  end;

  read_t: record
    valid: boolean;
    to_mshr: boolean;
    mshr: mshr_t;
    entry: entry_t;
    line: line_t;
    version: version_t;
  end;

  entry_rec_t: record
    state: entry_state_t;
    line: line_t;
    version: version_t;
  end;

  world_t: record
    s1: stage_t;
    s2: stage_t;
    s3: stage_t;
    s4: stage_t;
    tag_valid: boolean;
    tag_line: line_t;
    way_data: data_t;
    mshr: array [mshr_t] of mshr_rec_t;
    rd: array [port_t] of array [id_t] of read_t;
    rob: array [entry_t] of entry_rec_t;
    head: entry_t;
    tail: entry_t;
    version: version_t;
    inv_pending: boolean;
  end;

var
  st: world_t;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.op := OP_EMPTY;
end;

procedure clear_mshr(m: mshr_t);
begin
  undefine st.mshr[m];
  st.mshr[m].state := M_IDLE;
end;

procedure clear_read(p: port_t; i: id_t);
begin
  undefine st.rd[p][i];
  st.rd[p][i].valid := false;
end;

function next_entry(e: entry_t): entry_t;
begin
  if e = ENTRIES - 1 then return 0; else return e + 1; endif;
end;

function live(s: mshr_state_t): boolean;
begin
  return s = M_PENDING | s = M_RETURNED;
end;

function free_id(w: world_t; p: port_t): boolean;
begin
  for i: id_t do
    if !w.rd[p][i].valid then return true; endif;
  endfor;
  return false;
end;

function port_of(e: entry_t): port_t;
begin
  return e % PORTS;
end;

-- reorder write and data check
procedure write_entry(e: entry_t; d: data_t; err: boolean; src: source_t);
begin
  assert st.rob[e].state = E_WAIT "reorder entry written twice or while free";
  if err then
    assert src != SRC_HIT "hit delivered poisoned data";
  else
    assert !d.bad "poisoned line delivered as good";
    assert d.line = st.rob[e].line "target received another line";
    assert d.version = st.rob[e].version "target received stale data";
  endif;
  undefine st.rob[e];
  st.rob[e].state := E_DONE;
end;

procedure issue_read(p: port_t; to_mshr: boolean; m: mshr_t; e: entry_t; l: line_t);
var
  done: boolean;
begin
  done := false;
  for i: id_t do
    if !done & !st.rd[p][i].valid then
      st.rd[p][i].valid := true;
      st.rd[p][i].to_mshr := to_mshr;
      if to_mshr then st.rd[p][i].mshr := m; else st.rd[p][i].entry := e; endif;
      st.rd[p][i].line := l;
      st.rd[p][i].version := st.version;
      done := true;
    endif;
  endfor;
  assert done "read issued without a free ID";
end;

ruleset input: input_t; ret: return_t; resp_err: boolean do
rule "cycle"
  (ret < PORTS*IDS | !resp_err)
==>
var
  p: world_t;
  stall: boolean;
  replay: boolean;
  replayed: stage_t;
  hit_way: boolean;
  found: boolean;
  fm: mshr_t;
  fill_wait: boolean;
  busy: boolean;
  rp: port_t;
  ri: id_t;
  seen_by_s2: boolean;
  rd_data: data_t;
begin
  p := st;
  replay := false;
  fill_wait := false;
  undefine replayed;

  -- stage 3 stall on ID
  stall := false;
  if p.s3.op = OP_MISS then
    stall := !free_id(p, FILL_PORT);
  elsif p.s3.op = OP_NONALLOC then
    stall := !free_id(p, port_of(p.s3.entry));
  endif;

  -- stage 4 output
  if p.s4.op = OP_HIT then
    write_entry(p.s4.entry, p.s4.data, false, SRC_HIT);
  endif;
  clear_stage(st.s4);

  -- stage 3 data read or miss issue
  if !stall then
    if p.s3.op = OP_HIT then
      st.s4.op := OP_HIT;
      st.s4.entry := p.s3.entry;
      st.s4.data := p.way_data;
    elsif p.s3.op = OP_MISS then
      issue_read(FILL_PORT, true, p.s3.mshr, 0, p.s3.line);
    elsif p.s3.op = OP_NONALLOC then
      issue_read(port_of(p.s3.entry), false, 0, p.s3.entry, p.s3.line);
    endif;
    clear_stage(st.s3);
  endif;

  -- stage 2 decision, with forwarding of last cycle's updates
  if !stall & p.s2.op = OP_LOOKUP then
    st.s3.entry := p.s2.entry;
    st.s3.line := p.s2.line;
    hit_way := p.tag_valid & p.tag_line = p.s2.line;
    if hit_way then
      st.s3.op := OP_HIT;
    elsif p.s2.saw = SAW_MSHR then
      if live(p.mshr[p.s2.seen].state) then
        if p.mshr[p.s2.seen].count < TARGETS then
          st.s3.op := OP_MERGE;
          st.mshr[p.s2.seen].target[p.mshr[p.s2.seen].count] := p.s2.entry;
          st.mshr[p.s2.seen].count := p.mshr[p.s2.seen].count + 1;
        elsif p.s2.full then
          st.s3.op := OP_NONALLOC;
        else
          replay := true;
        endif;
      else
        -- filled with an error since the lookup, so the tag was not written
        replay := true;
      endif;
    else
      found := false;
      for m: mshr_t do
        if !found & live(p.mshr[m].state) & p.mshr[m].line = p.s2.line then
          found := true;
          fm := m;
        endif;
      endfor;
      if found then
        if p.mshr[fm].count < TARGETS then
          st.s3.op := OP_MERGE;
          st.mshr[fm].target[p.mshr[fm].count] := p.s2.entry;
          st.mshr[fm].count := p.mshr[fm].count + 1;
        else
          replay := true;
        endif;
      else
        for m: mshr_t do
          if !found & p.mshr[m].state = M_IDLE then
            found := true;
            fm := m;
          endif;
        endfor;
        if found then
          st.s3.op := OP_MISS;
          st.s3.mshr := fm;
          st.mshr[fm].state := M_PENDING;
          st.mshr[fm].line := p.s2.line;
          st.mshr[fm].count := 1;
          st.mshr[fm].sent := 0;
          st.mshr[fm].target[0] := p.s2.entry;
        else
          st.s3.op := OP_NONALLOC;
        endif;
      endif;
    endif;
    if replay then
      clear_stage(st.s3);
      replayed.op := OP_LOOKUP;
      replayed.entry := p.s2.entry;
      replayed.line := p.s2.line;
    endif;
    clear_stage(st.s2);
  elsif !stall then
    clear_stage(st.s2);
  endif;

  -- fill engine: deliver one target, or write the next returned fill
  busy := false;
  for m: mshr_t do
    if !busy & p.mshr[m].state = M_DELIVER & p.mshr[m].sent < p.mshr[m].count then
      busy := true;
      write_entry(p.mshr[m].target[p.mshr[m].sent], p.mshr[m].data, p.mshr[m].err, SRC_FILL);
      st.mshr[m].sent := p.mshr[m].sent + 1;
    endif;
  endfor;
  if !busy then
    found := false;
    for m: mshr_t do
      if !found & p.mshr[m].state = M_RETURNED then
        found := true;
        fm := m;
      endif;
    endfor;
    if found then
      if p.mshr[fm].err then
        st.mshr[fm].state := M_DELIVER;
      elsif p.s3.op = OP_HIT | (p.s2.op = OP_LOOKUP & p.tag_valid & p.tag_line = p.s2.line) then
        -- data array port busy, or a hit on the victim way is still ahead of its read
        fill_wait := true;
      else
        st.tag_valid := true;
        st.tag_line := p.mshr[fm].line;
        st.way_data := p.mshr[fm].data;
        st.mshr[fm].state := M_DELIVER;
      endif;
    endif;
  endif;

  -- release once every target is sent and no lookup that saw it is before stage 2's decision
  for m: mshr_t do
    seen_by_s2 := p.s2.op = OP_LOOKUP & p.s2.saw = SAW_MSHR & p.s2.seen = m;
    if p.mshr[m].state = M_DELIVER & p.mshr[m].sent = p.mshr[m].count & !seen_by_s2 then
      clear_mshr(m);
    endif;
  endfor;

  -- stage 1 lookup
  if !stall then
    if p.s1.op = OP_LOOKUP then
      st.s2 := p.s1;
      st.s2.saw := SAW_NONE;
      if p.tag_valid & p.tag_line = p.s1.line then
        st.s2.saw := SAW_TAG;
      else
        for m: mshr_t do
          if live(p.mshr[m].state) & p.mshr[m].line = p.s1.line then
            st.s2.saw := SAW_MSHR;
            st.s2.seen := m;
            st.s2.full := p.mshr[m].count = TARGETS;
          endif;
        endfor;
      endif;
    endif;
    clear_stage(st.s1);
  endif;

  -- stage 1 accept: replay first, then a new request in CSR order
  if replay then
    st.s1 := replayed;
  elsif (!stall | p.s1.op = OP_EMPTY) & input < LINES & !p.inv_pending & !fill_wait
        & p.rob[p.tail].state = E_FREE then
    st.s1.op := OP_LOOKUP;
    st.s1.entry := p.tail;
    st.s1.line := input;
    st.rob[p.tail].state := E_WAIT;
    st.rob[p.tail].line := input;
    st.rob[p.tail].version := p.version;
    st.tail := next_entry(p.tail);
  endif;

  -- read return, any ID in any order
  if ret < PORTS*IDS then
    rp := ret / IDS;
    ri := ret % IDS;
    if p.rd[rp][ri].valid then
      if p.rd[rp][ri].to_mshr then
        assert p.mshr[p.rd[rp][ri].mshr].state = M_PENDING "return for an MSHR that is not waiting";
        assert p.mshr[p.rd[rp][ri].mshr].line = p.rd[rp][ri].line "return for another line";
        st.mshr[p.rd[rp][ri].mshr].state := M_RETURNED;
        st.mshr[p.rd[rp][ri].mshr].err := resp_err;
        st.mshr[p.rd[rp][ri].mshr].data.line := p.rd[rp][ri].line;
        st.mshr[p.rd[rp][ri].mshr].data.version := p.rd[rp][ri].version;
        st.mshr[p.rd[rp][ri].mshr].data.bad := resp_err;
      else
        rd_data.line := p.rd[rp][ri].line;
        rd_data.version := p.rd[rp][ri].version;
        rd_data.bad := resp_err;
        write_entry(p.rd[rp][ri].entry, rd_data, resp_err, SRC_PORT);
      endif;
      clear_read(rp, ri);
    endif;
  endif;

  -- in-order retire
  if p.rob[p.head].state = E_DONE then
    st.rob[p.head].state := E_FREE;
    st.head := next_entry(p.head);
  endif;

  -- invalidate once no cache request is in flight
  if p.inv_pending & p.s1.op = OP_EMPTY & p.s2.op = OP_EMPTY & p.s3.op = OP_EMPTY
     & p.s4.op = OP_EMPTY & p.head = p.tail & p.rob[p.head].state = E_FREE then
    found := false;
    for m: mshr_t do
      if p.mshr[m].state != M_IDLE then found := true; endif;
    endfor;
    if !found then
      for q: port_t do
        for i: id_t do
          assert !p.rd[q][i].valid "read outstanding at invalidate";
        endfor;
      endfor;
      st.tag_valid := false;
      undefine st.tag_line;
      undefine st.way_data;
      st.version := 1 - p.version;
      st.inv_pending := false;
    endif;
  endif;
end;
end;

rule "invalidate request"
  !st.inv_pending
==>
begin
  st.inv_pending := true;
end;

startstate
begin
  undefine st;
  clear_stage(st.s1);
  clear_stage(st.s2);
  clear_stage(st.s3);
  clear_stage(st.s4);
  st.tag_valid := false;
  for m: mshr_t do clear_mshr(m); endfor;
  for q: port_t do
    for i: id_t do clear_read(q, i); endfor;
  endfor;
  for e: entry_t do
    st.rob[e].state := E_FREE;
  endfor;
  st.head := 0;
  st.tail := 0;
  st.version := 0;
  st.inv_pending := false;
end;

-- one live MSHR per line
invariant "one MSHR per line"
  forall m: mshr_t do
    forall n: mshr_t do
      (m != n & live(st.mshr[m].state) & live(st.mshr[n].state))
        -> st.mshr[m].line != st.mshr[n].line
    end
  end;

-- targets are waiting entries, each in exactly one place
invariant "one writer per entry"
  forall e: entry_t do
    st.rob[e].state = E_WAIT ->
      (  (st.s1.op = OP_LOOKUP & st.s1.entry = e ? 1 : 0)
       + (st.s2.op = OP_LOOKUP & st.s2.entry = e ? 1 : 0)
       + (st.s3.op = OP_HIT | st.s3.op = OP_NONALLOC ? (st.s3.entry = e ? 1 : 0) : 0)
       + (st.s4.op = OP_HIT & st.s4.entry = e ? 1 : 0)
       + (exists q: port_t do exists i: id_t do
            st.rd[q][i].valid & !st.rd[q][i].to_mshr & st.rd[q][i].entry = e end end ? 1 : 0)
       + (exists m: mshr_t do
            st.mshr[m].state != M_IDLE &
            exists t: target_t do t >= st.mshr[m].sent & t < st.mshr[m].count
                                  & st.mshr[m].target[t] = e end end ? 1 : 0)
      ) = 1
  end;

invariant "live MSHR has its read or its data"
  forall m: mshr_t do
    st.mshr[m].state = M_PENDING ->
      ((st.s3.op = OP_MISS & st.s3.mshr = m)
       | exists i: id_t do
           st.rd[FILL_PORT][i].valid & st.rd[FILL_PORT][i].to_mshr & st.rd[FILL_PORT][i].mshr = m
         end)
  end;

liveness "every request retires"
  st.s1.op = OP_EMPTY & st.s2.op = OP_EMPTY & st.s3.op = OP_EMPTY & st.s4.op = OP_EMPTY
  & st.head = st.tail & st.rob[st.head].state = E_FREE
  & forall m: mshr_t do st.mshr[m].state = M_IDLE end;

cover "stale miss forwarded to a merge"
  st.s2.op = OP_LOOKUP & st.s2.saw = SAW_NONE
  & exists m: mshr_t do live(st.mshr[m].state) & st.mshr[m].line = st.s2.line end;
cover "stale merge forwarded to a hit"
  st.s2.op = OP_LOOKUP & st.s2.saw = SAW_MSHR & st.tag_valid & st.tag_line = st.s2.line;
cover "stale merge after an errored fill"
  st.s2.op = OP_LOOKUP & st.s2.saw = SAW_MSHR & st.mshr[st.s2.seen].state = M_DELIVER
  & st.mshr[st.s2.seen].err;
cover "target list filled since the lookup"
  st.s2.op = OP_LOOKUP & st.s2.saw = SAW_MSHR & !st.s2.full
  & live(st.mshr[st.s2.seen].state) & st.mshr[st.s2.seen].count = TARGETS;
cover "non-allocating read, no free MSHR"
  st.s3.op = OP_NONALLOC
  & forall m: mshr_t do st.mshr[m].state != M_IDLE & !(live(st.mshr[m].state) & st.mshr[m].line = st.s3.line) end;
cover "fill held by a hit on its victim way"
  st.s2.op = OP_LOOKUP & st.tag_valid & st.tag_line = st.s2.line
  & exists m: mshr_t do st.mshr[m].state = M_RETURNED & !st.mshr[m].err
                        & st.mshr[m].line != st.tag_line end;
cover "release held by a lookup that saw the MSHR"
  st.s2.op = OP_LOOKUP & st.s2.saw = SAW_MSHR & st.mshr[st.s2.seen].state = M_DELIVER
  & st.mshr[st.s2.seen].sent = st.mshr[st.s2.seen].count;
cover "stage 3 waits for an ID"
  st.s3.op = OP_MISS & st.rd[FILL_PORT][0].valid;
cover "invalidate waits for cache requests" st.inv_pending & st.head != st.tail;
