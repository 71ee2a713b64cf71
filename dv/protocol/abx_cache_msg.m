const
  LINES: 2;
  MSHRS: 2;
  TARGETS: 2;
  ENTRIES: 4;
  PORTS: 2;
  JOBS: 2;
  JOB_REQUESTS: 3;
  ITEMS: JOBS * (JOB_REQUESTS + 1);
  QUEUE: 2;
  FILL_PORT: 0;

type
  line_t: 0..LINES-1;
  mshr_t: 0..MSHRS-1;
  target_t: 0..TARGETS-1;
  count_t: 0..TARGETS;
  entry_t: 0..ENTRIES-1;
  port_t: 0..PORTS-1;
  job_t: 0..JOBS-1;
  job_count_t: 0..JOBS;
  request_count_t: 0..JOB_REQUESTS;
  item_t: 0..ITEMS;
  queue_count_t: 0..QUEUE;
  queue_t: 0..QUEUE-1;

  source_t: enum { SRC_HIT, SRC_FILL, SRC_PORT };
  mshr_state_t: enum { M_IDLE, M_PENDING, M_DELIVER };
  entry_state_t: enum { E_FREE, E_WAIT, E_DONE };

  data_t: record
    line: line_t;
    bad: boolean;
  end;

  lookup_t: record
    entry: entry_t;
    line: line_t;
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

  -- one AXI ID per port
  read_t: record
    valid: boolean;
    to_mshr: boolean;
    mshr: mshr_t;
    entry: entry_t;
    line: line_t;
  end;

  fill_msg_t: record
    valid: boolean;
    data: data_t;
    err: boolean;
  end;

  write_msg_t: record
    valid: boolean;
    data: data_t;
    err: boolean;
    source: source_t;
  end;

  entry_rec_t: record
    state: entry_state_t;
    marker: boolean;
    job: job_t;
    line: line_t;
    sequence: item_t;
    after_error: boolean;
  end;

var
  job: job_count_t;
  issued: request_count_t;
  next_sequence: item_t;
  retired: item_t;
  aborted: array [job_t] of boolean;
  queue: array [queue_t] of lookup_t;
  queued: queue_count_t;
  tag: array [line_t] of boolean;
  way_data: array [line_t] of data_t;
  mshr: array [mshr_t] of mshr_rec_t;
  rd: array [port_t] of read_t;
  fill_msg: array [mshr_t] of fill_msg_t;
  write_msg: array [entry_t] of write_msg_t;
  rob: array [entry_t] of entry_rec_t;
  head: entry_t;
  tail: entry_t;
  error_left: boolean;
  error_seen: boolean;

function next_entry(e: entry_t): entry_t;
begin
  if e = ENTRIES - 1 then return 0; else return e + 1; endif;
end;

function live(m: mshr_t): boolean;
begin
  return mshr[m].state = M_PENDING;
end;

procedure send_write(e: entry_t; d: data_t; err: boolean; src: source_t);
begin
  if write_msg[e].valid | rob[e].state != E_WAIT then
    error "second writer for a reorder entry";
  endif;
  write_msg[e].valid := true;
  write_msg[e].data := d;
  write_msg[e].err := err;
  write_msg[e].source := src;
end;

procedure send_read(p: port_t; to_mshr: boolean; m: mshr_t; e: entry_t; l: line_t);
begin
  if rd[p].valid then error "read issued on a busy ID"; endif;
  rd[p].valid := true;
  rd[p].to_mshr := to_mshr;
  if to_mshr then rd[p].mshr := m; else rd[p].entry := e; endif;
  rd[p].line := l;
end;

procedure allocate_entry(is_marker: boolean; l: line_t);
begin
  rob[tail].state := E_WAIT;
  rob[tail].marker := is_marker;
  rob[tail].job := job;
  rob[tail].sequence := next_sequence;
  rob[tail].after_error := false;
  if !is_marker then rob[tail].line := l; endif;
  next_sequence := next_sequence + 1;
  tail := next_entry(tail);
end;

-- gather issue
ruleset l: line_t do
rule "issue lookup"
  job < JOBS & issued < JOB_REQUESTS & rob[tail].state = E_FREE & queued < QUEUE
==>
begin
  queue[queued].entry := tail;
  queue[queued].line := l;
  queued := queued + 1;
  allocate_entry(false, l);
  issued := issued + 1;
end;
end;

-- job end, or the closing marker of an abort before the job's last request
rule "end job"
  job < JOBS & rob[tail].state = E_FREE
==>
var
  e: entry_t;
begin
  e := tail;
  aborted[job] := issued < JOB_REQUESTS;
  allocate_entry(true, 0);
  rob[e].state := E_DONE;
  job := job + 1;
  issued := 0;
end;

-- bank lookup, atomic in this model
function read_needed(l: line_t; e: entry_t; var p: port_t): boolean;
begin
  if tag[l] then return false; endif;
  for m: mshr_t do
    if live(m) & mshr[m].line = l then
      if mshr[m].count < TARGETS then return false; endif;
      p := e % PORTS;
      return true;
    endif;
  endfor;
  for m: mshr_t do
    if mshr[m].state = M_IDLE then p := FILL_PORT; return true; endif;
  endfor;
  p := e % PORTS;
  return true;
end;

function lookup_ready(): boolean;
var
  p: port_t;
begin
  if queued = 0 then return false; endif;
  if read_needed(queue[0].line, queue[0].entry, p) then
    return !rd[p].valid;
  endif;
  return true;
end;

rule "lookup"
  lookup_ready()
==>
var
  l: line_t;
  e: entry_t;
  done: boolean;
begin
  l := queue[0].line;
  e := queue[0].entry;
  for i: queue_t do
    if i + 1 < queued then queue[i] := queue[i + 1]; endif;
  endfor;
  undefine queue[queued - 1];
  queued := queued - 1;
  rob[e].after_error := error_seen;
  done := false;

  -- hit
  if tag[l] then
    send_write(e, way_data[l], false, SRC_HIT);
    done := true;
  endif;

  -- merge, or non-allocating read on a full target list
  for m: mshr_t do
    if !done & live(m) & mshr[m].line = l then
      if mshr[m].count < TARGETS then
        mshr[m].target[mshr[m].count] := e;
        mshr[m].count := mshr[m].count + 1;
      else
        send_read(e % PORTS, false, 0, e, l);
      endif;
      done := true;
    endif;
  endfor;

  -- miss, or non-allocating read with no free MSHR
  for m: mshr_t do
    if !done & mshr[m].state = M_IDLE then
      mshr[m].state := M_PENDING;
      mshr[m].line := l;
      mshr[m].count := 1;
      mshr[m].sent := 0;
      mshr[m].target[0] := e;
      send_read(FILL_PORT, true, m, 0, l);
      done := true;
    endif;
  endfor;
  if !done then
    send_read(e % PORTS, false, 0, e, l);
  endif;
end;

-- memory returns any outstanding read, OKAY or SLVERR
ruleset p: port_t; resp_err: boolean do
rule "read return"
  rd[p].valid & (!resp_err | error_left)
==>
var
  d: data_t;
begin
  d.line := rd[p].line;
  d.bad := resp_err;
  if resp_err then error_left := false; endif;
  if rd[p].to_mshr then
    if fill_msg[rd[p].mshr].valid then error "second fill for one MSHR"; endif;
    fill_msg[rd[p].mshr].valid := true;
    fill_msg[rd[p].mshr].data := d;
    fill_msg[rd[p].mshr].err := resp_err;
  else
    send_write(rd[p].entry, d, resp_err, SRC_PORT);
  endif;
  undefine rd[p];
  rd[p].valid := false;
end;
end;

-- fill: install on OKAY only, then deliver
ruleset m: mshr_t do
rule "fill"
  fill_msg[m].valid
==>
begin
  if mshr[m].state != M_PENDING then error "fill for an MSHR that is not waiting"; endif;
  if fill_msg[m].data.line != mshr[m].line then error "fill for another line"; endif;
  if !fill_msg[m].err then
    tag[mshr[m].line] := true;
    way_data[mshr[m].line] := fill_msg[m].data;
  else
    error_seen := true;
  endif;
  mshr[m].state := M_DELIVER;
  mshr[m].data := fill_msg[m].data;
  mshr[m].err := fill_msg[m].err;
  undefine fill_msg[m];
  fill_msg[m].valid := false;
end;

rule "deliver target"
  mshr[m].state = M_DELIVER
==>
begin
  send_write(mshr[m].target[mshr[m].sent], mshr[m].data, mshr[m].err, SRC_FILL);
  mshr[m].sent := mshr[m].sent + 1;
  if mshr[m].sent = mshr[m].count then
    undefine mshr[m];
    mshr[m].state := M_IDLE;
  endif;
end;
end;

-- reorder write and data check
ruleset e: entry_t do
rule "reorder write"
  write_msg[e].valid
==>
begin
  if rob[e].state != E_WAIT | rob[e].marker then error "write to an entry that is not waiting"; endif;
  if write_msg[e].err then
    assert write_msg[e].source != SRC_HIT "hit delivered poisoned data";
    assert !rob[e].after_error "request after an errored fill did not read again";
  else
    assert !write_msg[e].data.bad "poisoned line delivered as good";
    assert write_msg[e].data.line = rob[e].line "target received another line";
  endif;
  rob[e].state := E_DONE;
  undefine write_msg[e];
  write_msg[e].valid := false;
end;
end;

rule "retire"
  rob[head].state = E_DONE
==>
begin
  assert rob[head].sequence = retired "retire out of CSR order";
  if rob[head].marker then
    for x: entry_t do
      assert !(rob[x].state != E_FREE & rob[x].job = rob[head].job & !rob[x].marker
               & rob[x].sequence < rob[head].sequence) "job ended before its entries retired";
    endfor;
  endif;
  retired := retired + 1;
  undefine rob[head];
  rob[head].state := E_FREE;
  head := next_entry(head);
end;

-- final state, kept so that stuck states stand out
rule "idle"
  job = JOBS & retired = next_sequence
==>
begin
end;

startstate
begin
  job := 0;
  issued := 0;
  next_sequence := 0;
  retired := 0;
  for j: job_t do aborted[j] := false; endfor;
  undefine queue;
  queued := 0;
  for l: line_t do
    tag[l] := false;
    undefine way_data[l];
  endfor;
  for m: mshr_t do
    undefine mshr[m];
    mshr[m].state := M_IDLE;
    undefine fill_msg[m];
    fill_msg[m].valid := false;
  endfor;
  for p: port_t do
    undefine rd[p];
    rd[p].valid := false;
  endfor;
  for e: entry_t do
    undefine rob[e];
    rob[e].state := E_FREE;
    undefine write_msg[e];
    write_msg[e].valid := false;
  endfor;
  head := 0;
  tail := 0;
  error_left := true;
  error_seen := false;
end;

invariant "one MSHR per line"
  forall m: mshr_t do
    forall n: mshr_t do
      (m != n & live(m) & live(n)) -> mshr[m].line != mshr[n].line
    end
  end;

invariant "errored fill never installed"
  forall l: line_t do tag[l] -> !way_data[l].bad end;

invariant "lookup waits only for an AXI ID"
  queued > 0 & rd[0].valid = false & rd[1].valid = false -> lookup_ready();

invariant "drained at the end"
  (job = JOBS & retired = next_sequence) ->
    (queued = 0
     & forall m: mshr_t do mshr[m].state = M_IDLE & !fill_msg[m].valid end
     & forall p: port_t do !rd[p].valid end
     & forall e: entry_t do !write_msg[e].valid end);

liveness "every request retires"
  job = JOBS & retired = next_sequence;

cover "merge" exists m: mshr_t do live(m) & mshr[m].count = TARGETS end;
cover "non-allocating read on a full target list"
  exists p: port_t do
    rd[p].valid & !rd[p].to_mshr
    & exists m: mshr_t do live(m) & mshr[m].line = rd[p].line end
  end;
cover "non-allocating read with no free MSHR"
  exists p: port_t do
    rd[p].valid & !rd[p].to_mshr
    & forall m: mshr_t do mshr[m].state != M_IDLE & !(live(m) & mshr[m].line = rd[p].line) end
  end;
cover "errored fill delivering" exists m: mshr_t do mshr[m].state = M_DELIVER & mshr[m].err end;
cover "request after an errored fill" exists e: entry_t do rob[e].state = E_WAIT & rob[e].after_error end;
cover "returns out of order" rd[FILL_PORT].valid & exists e: entry_t do write_msg[e].valid & write_msg[e].source = SRC_PORT end;
cover "abort with reads in flight"
  exists j: job_t do aborted[j] & job > j & exists e: entry_t do rob[e].state = E_WAIT & rob[e].job = j end end;
