const
  ID_COUNT: 2;
  PC_COUNT: 2;
  RSLOT_COUNT: 2;
  WSLOT_COUNT: 2;
  AR_LIMIT: 2;
  AW_LIMIT: 2;

type
  id_t: scalarset(ID_COUNT);
  pc_t: 0..PC_COUNT-1;
  rslot_t: 0..RSLOT_COUNT-1;
  wslot_t: 0..WSLOT_COUNT-1;
  wlink_t: 0..WSLOT_COUNT;
  ar_t: 1..AR_LIMIT;
  aw_t: 1..AW_LIMIT;
  ar_count_t: 0..AR_LIMIT;
  aw_count_t: 0..AW_LIMIT;
  value_t: 0..AW_LIMIT;
  burst_t: 0..2;
  beat_t: 0..1;
  beat_count_t: 0..2;

  read_request_t: record
    open: boolean;
    id: id_t;
    burst: burst_t;
    received: beat_count_t;
    allowed: array[beat_t] of array[value_t] of boolean;
  end;

  write_request_t: record
    open: boolean;
    id: id_t;
    burst: burst_t;
  end;

  ar_fifo_t: record
    count: ar_count_t;
    entry: array[0..AR_LIMIT-1] of ar_t;
  end;

  aw_fifo_t: record
    count: aw_count_t;
    entry: array[0..AW_LIMIT-1] of aw_t;
  end;

  rob_entry_t: record
    busy: boolean;
    id: id_t;
    ar: ar_t;
    beat: beat_t;
    last: boolean;
    complete: boolean;
    data: value_t;
  end;

  slot_ref_t: record
    pc: pc_t;
    slot: rslot_t;
  end;

  id_list_t: record
    count: 0..PC_COUNT*RSLOT_COUNT;
    entry: array[0..PC_COUNT*RSLOT_COUNT-1] of slot_ref_t;
  end;

  read_entry_t: record
    valid: boolean;
    link: wlink_t;
  end;

  write_entry_t: record
    slot: wslot_t;
    value: value_t;
    link: wlink_t;
  end;

  write_queue_t: record
    count: 0..WSLOT_COUNT;
    entry: array[0..WSLOT_COUNT-1] of write_entry_t;
  end;

  slot_fifo_t: record
    count: 0..RSLOT_COUNT;
    entry: array[0..RSLOT_COUNT-1] of rslot_t;
  end;

  data_fifo_t: record
    count: 0..RSLOT_COUNT;
    entry: array[0..RSLOT_COUNT-1] of value_t;
  end;

  r_beat_t: record
    valid: boolean;
    id: id_t;
    data: value_t;
    last: boolean;
    pc: pc_t;
    slot: rslot_t;
    ar: ar_t;
    beat: beat_t;
  end;

var
  -- master
  ar_issued: ar_count_t;
  aw_issued: aw_count_t;
  read_request: array[ar_t] of read_request_t;
  write_request: array[aw_t] of write_request_t;
  last_b_value: array[pc_t] of value_t;

  -- front end
  ar_fifo: ar_fifo_t;
  split_beat: beat_t;
  aw_fifo: aw_fifo_t;
  write_beat: beat_t;
  b_fifo: aw_fifo_t;
  wdb_busy: array[pc_t] of array[wslot_t] of boolean;

  -- schedulers and device
  read_queue: array[pc_t] of array[rslot_t] of read_entry_t;
  write_queue: array[pc_t] of write_queue_t;
  memory: array[pc_t] of value_t;
  phy_fifo: array[pc_t] of data_fifo_t;

  -- return path
  issued_fifo: array[pc_t] of slot_fifo_t;
  rob: array[pc_t] of array[rslot_t] of rob_entry_t;
  id_list: array[id_t] of id_list_t;
  r_beat: r_beat_t;

-- burst kinds: 0 covers unit 0, 1 covers unit 1, 2 covers unit 0 then unit 1
function burst_length(b: burst_t): beat_count_t;
begin
  if b = 2 then return 2; else return 1; endif;
end;

function burst_unit(b: burst_t; k: beat_t): pc_t;
begin
  if b = 2 then return k; else return b; endif;
end;

function covers(b: burst_t; u: pc_t): boolean;
begin
  return b = 2 | b = u;
end;

function beat_of(b: burst_t; u: pc_t): beat_t;
begin
  if b = 2 then return u; else return 0; endif;
end;

-- fifo helpers
procedure ar_push(var f: ar_fifo_t; a: ar_t);
begin
  f.entry[f.count] := a;
  f.count := f.count + 1;
end;

procedure ar_pop(var f: ar_fifo_t);
var i: 0..8;
begin
  i := 1;
  while i < f.count do
    f.entry[i-1] := f.entry[i];
    i := i + 1;
  endwhile;
  undefine f.entry[f.count-1];
  f.count := f.count - 1;
end;

procedure aw_push(var f: aw_fifo_t; a: aw_t);
begin
  f.entry[f.count] := a;
  f.count := f.count + 1;
end;

procedure aw_pop(var f: aw_fifo_t);
var i: 0..8;
begin
  i := 1;
  while i < f.count do
    f.entry[i-1] := f.entry[i];
    i := i + 1;
  endwhile;
  undefine f.entry[f.count-1];
  f.count := f.count - 1;
end;

procedure slot_push(var f: slot_fifo_t; s: rslot_t);
begin
  f.entry[f.count] := s;
  f.count := f.count + 1;
end;

procedure slot_pop(var f: slot_fifo_t);
var i: 0..8;
begin
  i := 1;
  while i < f.count do
    f.entry[i-1] := f.entry[i];
    i := i + 1;
  endwhile;
  undefine f.entry[f.count-1];
  f.count := f.count - 1;
end;

procedure data_push(var f: data_fifo_t; v: value_t);
begin
  f.entry[f.count] := v;
  f.count := f.count + 1;
end;

procedure data_pop(var f: data_fifo_t);
var i: 0..8;
begin
  i := 1;
  while i < f.count do
    f.entry[i-1] := f.entry[i];
    i := i + 1;
  endwhile;
  undefine f.entry[f.count-1];
  f.count := f.count - 1;
end;

-- youngest queued write to the unit, or none
function youngest_write(u: pc_t): wlink_t;
begin
  if write_queue[u].count = 0 then
    return WSLOT_COUNT;
  endif;
  return write_queue[u].entry[write_queue[u].count-1].slot;
end;

function free_rslot(u: pc_t): rslot_t;
begin
  for s: rslot_t do
    if !rob[u][s].busy then return s; endif;
  endfor;
  error "no free reorder-buffer slot";
end;

function has_free_rslot(u: pc_t): boolean;
begin
  return exists s: rslot_t do !rob[u][s].busy endexists;
end;

function free_wslot(u: pc_t): wslot_t;
begin
  for s: wslot_t do
    if !wdb_busy[u][s] then return s; endif;
  endfor;
  error "no free write data buffer slot";
end;

function has_free_wslot(u: pc_t): boolean;
begin
  return exists s: wslot_t do !wdb_busy[u][s] endexists;
end;

function oldest_open_read(i: id_t): ar_count_t;
begin
  for k: ar_t do
    if read_request[k].open & read_request[k].id = i then return k; endif;
  endfor;
  return 0;
end;

function oldest_open_write(): aw_count_t;
begin
  for k: aw_t do
    if write_request[k].open then return k; endif;
  endfor;
  return 0;
end;

-- rule guards, shared with the progress invariant
function can_split(): boolean;
begin
  return ar_fifo.count > 0
       & has_free_rslot(burst_unit(read_request[ar_fifo.entry[0]].burst, split_beat));
end;

function can_post(): boolean;
begin
  return aw_fifo.count > 0
       & has_free_wslot(burst_unit(write_request[aw_fifo.entry[0]].burst, write_beat));
end;

function can_take_b(): boolean;
begin
  return b_fifo.count > 0;
end;

function can_issue_read(u: pc_t; s: rslot_t): boolean;
begin
  return read_queue[u][s].valid & read_queue[u][s].link = WSLOT_COUNT;
end;

function can_issue_write(u: pc_t; i: 0..WSLOT_COUNT-1): boolean;
begin
  return i < write_queue[u].count & write_queue[u].entry[i].link = WSLOT_COUNT;
end;

function can_capture(u: pc_t): boolean;
begin
  return phy_fifo[u].count > 0;
end;

function can_send(i: id_t): boolean;
begin
  return !r_beat.valid & id_list[i].count > 0
       & rob[id_list[i].entry[0].pc][id_list[i].entry[0].slot].complete;
end;

function can_take_r(): boolean;
begin
  return r_beat.valid;
end;

function some_rule_enabled(): boolean;
begin
  return can_split() | can_post() | can_take_b() | can_take_r()
       | (exists u: pc_t do
            can_capture(u)
            | (exists s: rslot_t do can_issue_read(u, s) endexists)
            | (exists i: 0..WSLOT_COUNT-1 do can_issue_write(u, i) endexists)
          endexists)
       | (exists i: id_t do can_send(i) endexists);
end;

function work_outstanding(): boolean;
begin
  return (exists k: ar_t do read_request[k].open endexists)
       | (exists k: aw_t do write_request[k].open endexists);
end;

function everything_empty(): boolean;
begin
  return ar_fifo.count = 0 & aw_fifo.count = 0 & b_fifo.count = 0 & !r_beat.valid
       & (forall u: pc_t do
            write_queue[u].count = 0 & phy_fifo[u].count = 0
            & issued_fifo[u].count = 0
            & (forall s: rslot_t do !rob[u][s].busy & !read_queue[u][s].valid endforall)
            & (forall s: wslot_t do !wdb_busy[u][s] endforall)
          endforall)
       & (forall i: id_t do id_list[i].count = 0 endforall);
end;

-- master issues a read
ruleset i: id_t; b: burst_t do
  rule "master AR"
    ar_issued < AR_LIMIT
  ==>
  var k: ar_t;
  begin
    k := ar_issued + 1;
    ar_issued := k;
    read_request[k].open := true;
    read_request[k].id := i;
    read_request[k].burst := b;
    read_request[k].received := 0;
    for j: beat_t do
      for v: value_t do
        read_request[k].allowed[j][v] := false;
      endfor;
    endfor;

    -- either the last write acknowledged before the AR or any write still outstanding
    for j := 0 to burst_length(b)-1 do
      read_request[k].allowed[j][last_b_value[burst_unit(b, j)]] := true;
      for w: aw_t do
        if write_request[w].open & covers(write_request[w].burst, burst_unit(b, j)) then
          read_request[k].allowed[j][w] := true;
        endif;
      endfor;
    endfor;
    ar_push(ar_fifo, k);
  endrule;
endruleset;

-- master issues a write, with its W beats
ruleset i: id_t; b: burst_t do
  rule "master AW"
    aw_issued < AW_LIMIT
  ==>
  var k: aw_t;
  begin
    k := aw_issued + 1;
    aw_issued := k;
    write_request[k].open := true;
    write_request[k].id := i;
    write_request[k].burst := b;

    -- the write overlaps every read beat not yet taken
    for r: ar_t do
      if read_request[r].open then
        for u: pc_t do
          if covers(b, u) & covers(read_request[r].burst, u)
             & beat_of(read_request[r].burst, u) >= read_request[r].received then
            read_request[r].allowed[beat_of(read_request[r].burst, u)][k] := true;
          endif;
        endfor;
      endif;
    endfor;
    aw_push(aw_fifo, k);
  endrule;
endruleset;

-- splitter: one read unit per step, slot allocation, list append, queue insert with hazard link
rule "front end read unit"
  can_split()
==>
var k: ar_t; u: pc_t; s: rslot_t; last: boolean; i: id_t; n: 0..PC_COUNT*RSLOT_COUNT;
begin
  k := ar_fifo.entry[0];
  u := burst_unit(read_request[k].burst, split_beat);
  s := free_rslot(u);
  last := split_beat + 1 = burst_length(read_request[k].burst);

  rob[u][s].busy := true;
  rob[u][s].id := read_request[k].id;
  rob[u][s].ar := k;
  rob[u][s].beat := split_beat;
  rob[u][s].last := last;
  rob[u][s].complete := false;

  i := read_request[k].id;
  n := id_list[i].count;
  id_list[i].entry[n].pc := u;
  id_list[i].entry[n].slot := s;
  id_list[i].count := n + 1;

  assert !read_queue[u][s].valid "read queue entry of a free slot in use";
  read_queue[u][s].valid := true;
  read_queue[u][s].link := youngest_write(u);

  if last then
    ar_pop(ar_fifo);
    split_beat := 0;
  else
    split_beat := split_beat + 1;
  endif;
endrule;

-- burst generator: one write unit per step, posted once in its queue
rule "front end write unit"
  can_post()
==>
var k: aw_t; u: pc_t; s: wslot_t; n: 0..WSLOT_COUNT;
begin
  k := aw_fifo.entry[0];
  u := burst_unit(write_request[k].burst, write_beat);
  s := free_wslot(u);
  wdb_busy[u][s] := true;

  n := write_queue[u].count;
  write_queue[u].entry[n].slot := s;
  write_queue[u].entry[n].value := k;
  write_queue[u].entry[n].link := youngest_write(u);
  write_queue[u].count := n + 1;

  if write_beat + 1 = burst_length(write_request[k].burst) then
    aw_pop(aw_fifo);
    aw_push(b_fifo, k);
    write_beat := 0;
  else
    write_beat := write_beat + 1;
  endif;
endrule;

rule "master B"
  can_take_b()
==>
var k: aw_t;
begin
  k := b_fifo.entry[0];
  if oldest_open_write() != k then
    error "B response out of AW order";
  endif;
  for u: pc_t do
    if covers(write_request[k].burst, u) then
      last_b_value[u] := k;
    endif;
  endfor;
  write_request[k].open := false;
  undefine write_request[k].id;
  undefine write_request[k].burst;
  aw_pop(b_fifo);
endrule;

-- scheduler: any unlinked entry may issue, which covers every pick order. the device performs
-- each command as it issues, so its memory is in command order.
ruleset u: pc_t; s: rslot_t do
  rule "scheduler read"
    can_issue_read(u, s)
  ==>
  begin
    data_push(phy_fifo[u], memory[u]);
    slot_push(issued_fifo[u], s);
    read_queue[u][s].valid := false;
    undefine read_queue[u][s].link;
  endrule;
endruleset;

ruleset u: pc_t; i: 0..WSLOT_COUNT-1 do
  rule "scheduler write"
    can_issue_write(u, i)
  ==>
  var s: wslot_t; j: 0..WSLOT_COUNT+1;
  begin
    s := write_queue[u].entry[i].slot;
    memory[u] := write_queue[u].entry[i].value;

    -- links to the slot clear in the cycle it issues
    for r: rslot_t do
      if read_queue[u][r].valid & read_queue[u][r].link = s then
        read_queue[u][r].link := WSLOT_COUNT;
      endif;
    endfor;
    for j := 0 to WSLOT_COUNT-1 do
      if j < write_queue[u].count & write_queue[u].entry[j].link = s then
        write_queue[u].entry[j].link := WSLOT_COUNT;
      endif;
    endfor;

    j := i + 1;
    while j < write_queue[u].count do
      write_queue[u].entry[j-1] := write_queue[u].entry[j];
      j := j + 1;
    endwhile;
    undefine write_queue[u].entry[write_queue[u].count-1];
    write_queue[u].count := write_queue[u].count - 1;
    wdb_busy[u][s] := false;
  endrule;
endruleset;

-- read data capture into the reorder buffer
ruleset u: pc_t do
  rule "capture"
    can_capture(u)
  ==>
  var s: rslot_t;
  begin
    if issued_fifo[u].count = 0 then
      error "PHY beat with no issued read";
    endif;
    s := issued_fifo[u].entry[0];
    if !rob[u][s].busy | rob[u][s].complete then
      error "read data for a slot that does not wait for it";
    endif;
    rob[u][s].complete := true;
    rob[u][s].data := phy_fifo[u].entry[0];
    slot_pop(issued_fifo[u]);
    data_pop(phy_fifo[u]);
  endrule;
endruleset;

-- R arbiter: any complete list head
ruleset i: id_t do
  rule "send R"
    can_send(i)
  ==>
  var u: pc_t; s: rslot_t; j: 0..PC_COUNT*RSLOT_COUNT;
  begin
    u := id_list[i].entry[0].pc;
    s := id_list[i].entry[0].slot;
    r_beat.valid := true;
    r_beat.id := i;
    r_beat.data := rob[u][s].data;
    r_beat.last := rob[u][s].last;
    r_beat.pc := u;
    r_beat.slot := s;
    r_beat.ar := rob[u][s].ar;
    r_beat.beat := rob[u][s].beat;

    j := 1;
    while j < id_list[i].count do
      id_list[i].entry[j-1] := id_list[i].entry[j];
      j := j + 1;
    endwhile;
    undefine id_list[i].entry[id_list[i].count-1];
    id_list[i].count := id_list[i].count - 1;
  endrule;
endruleset;

-- master takes an R beat, the slot is freed
rule "master R"
  can_take_r()
==>
var k: ar_count_t;
begin
  k := oldest_open_read(r_beat.id);
  if k = 0 then
    error "R beat with no outstanding read of its ID";
  endif;
  if r_beat.ar != k | r_beat.beat != read_request[k].received then
    error "R beat out of order for its ID";
  endif;
  if r_beat.last != (read_request[k].received + 1 = burst_length(read_request[k].burst)) then
    error "RLAST on the wrong beat";
  endif;
  if !read_request[k].allowed[r_beat.beat][r_beat.data] then
    error "read data neither the acknowledged nor an overlapping write";
  endif;

  read_request[k].received := read_request[k].received + 1;
  if r_beat.last then
    read_request[k].open := false;
    undefine read_request[k].id;
    undefine read_request[k].burst;
    undefine read_request[k].received;
    undefine read_request[k].allowed;
  endif;

  undefine rob[r_beat.pc][r_beat.slot];
  rob[r_beat.pc][r_beat.slot].busy := false;
  rob[r_beat.pc][r_beat.slot].complete := false;
  undefine r_beat;
  r_beat.valid := false;
endrule;

startstate
begin
  ar_issued := 0;
  aw_issued := 0;
  for k: ar_t do
    undefine read_request[k];
    read_request[k].open := false;
  endfor;
  for k: aw_t do
    undefine write_request[k];
    write_request[k].open := false;
  endfor;
  for u: pc_t do
    last_b_value[u] := 0;
    memory[u] := 0;
  endfor;

  undefine ar_fifo;
  ar_fifo.count := 0;
  split_beat := 0;
  undefine aw_fifo;
  aw_fifo.count := 0;
  write_beat := 0;
  undefine b_fifo;
  b_fifo.count := 0;

  for u: pc_t do
    for s: wslot_t do
      wdb_busy[u][s] := false;
    endfor;
    for s: rslot_t do
      undefine read_queue[u][s];
      read_queue[u][s].valid := false;
      undefine rob[u][s];
      rob[u][s].busy := false;
      rob[u][s].complete := false;
    endfor;
    undefine write_queue[u];
    write_queue[u].count := 0;
    undefine phy_fifo[u];
    phy_fifo[u].count := 0;
    undefine issued_fifo[u];
    issued_fifo[u].count := 0;
  endfor;

  for i: id_t do
    undefine id_list[i];
    id_list[i].count := 0;
  endfor;
  undefine r_beat;
  r_beat.valid := false;
end;

invariant "no deadlock"
  work_outstanding() -> some_rule_enabled();

invariant "nothing left behind"
  !some_rule_enabled() -> everything_empty();

invariant "last acknowledged write stays"
  !work_outstanding() & everything_empty()
  -> (forall u: pc_t do memory[u] = last_b_value[u] endforall);

