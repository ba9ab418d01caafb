const
  RQ_DEPTH: 2;
  WQ_DEPTH: 2;
  ROW_COUNT: 2;
  ID_COUNT: 2;
  TRCD: 2;
  TRAS: 2;
  TRP: 1;
  AGE_CAP: 2;
  WAIT_BOUND: 17;
  WM_HIGH: 2;
  WM_LOW: 1;
  MIN_BATCH: 1;

type
  row_t: 0..ROW_COUNT-1;
  id_t: scalarset(ID_COUNT);
  rslot_t: 0..RQ_DEPTH-1;
  wslot_t: 0..WQ_DEPTH-1;
  wlink_t: 0..WQ_DEPTH;
  rpos_t: 0..RQ_DEPTH-1;
  wpos_t: 0..WQ_DEPTH-1;
  rcount_t: 0..RQ_DEPTH;
  wcount_t: 0..WQ_DEPTH;
  age_t: 0..WAIT_BOUND;
  elapsed_t: 1..2;
  input_t: enum { NO_INPUT, READ_INPUT, WRITE_INPUT };

  read_entry_t: record
    row: row_t;
    hit: boolean;
    link: wlink_t;
    slot: rslot_t;
    age: age_t;
  end;

  write_entry_t: record
    row: row_t;
    hit: boolean;
    link: wlink_t;
    slot: wslot_t;
    age: age_t;
  end;

  order_entry_t: record
    allocated: boolean;
    id: id_t;
    complete: boolean;
    head: boolean;
    tail: boolean;
    next: rslot_t;
  end;

var
  -- queues in age order, entry 0 oldest
  rq_count: rcount_t;
  rq: array[rpos_t] of read_entry_t;
  wq_count: wcount_t;
  wq: array[wpos_t] of write_entry_t;
  wdb_busy: array[wslot_t] of boolean;

  -- write_older[j][i]: write queue entry j arrived before read queue entry i
  write_older: array[wpos_t] of array[rpos_t] of boolean;

  -- tracker, one bank
  bank_open: boolean;
  bank_row: row_t;
  bank_elapsed: elapsed_t;

  -- registered commands, applied to the flags one cycle later
  act_q: boolean;
  act_row_q: row_t;
  close_q: boolean;

  -- per-bank hit summary, registered
  any_hit_q: boolean;
  other_hit_q: boolean;

  batch_write: boolean;
  batch_count: 0..MIN_BATCH;
  promo_done: boolean;

  -- return path ordering table, one entry per reorder-buffer slot
  order: array[rslot_t] of order_entry_t;
  slot_older: array[rslot_t] of array[rslot_t] of boolean;

function min_age(a: 0..WAIT_BOUND+1; limit: age_t): age_t;
begin
  if a > limit then return limit; else return a; endif;
end;

-- an entry that cannot progress by time alone. a promoted head waits only for older hits of the
-- other queue, as its PRE does.
function read_blocked(i: rpos_t; promoted: boolean; older_other_hit: boolean): boolean;
var other_hit: boolean;
begin
  if i = 0 & promoted then
    other_hit := older_other_hit;
  else
    other_hit := exists j: wpos_t do j < wq_count & wq[j].hit endexists;
  endif;
  if rq[i].link != WQ_DEPTH | (!rq[i].hit & other_hit) then
    return true;
  endif;
  if i > 0 & promoted then
    return read_blocked(0, true, older_other_hit);
  endif;
  return false;
end;

function write_blocked(j: wpos_t; promoted: boolean; older_other_hit: boolean): boolean;
var other_hit: boolean;
begin
  if j = 0 & promoted then
    other_hit := older_other_hit;
  else
    other_hit := exists i: rpos_t do i < rq_count & rq[i].hit endexists;
  endif;
  if wq[j].link != WQ_DEPTH | (!wq[j].hit & other_hit) then
    return true;
  endif;
  if j > 0 & promoted then
    return write_blocked(0, true, older_other_hit);
  endif;
  return false;
end;

-- each id's entries form one list from its head to its tail
function lists_well_formed(): boolean;
var count: 0..RQ_DEPTH; heads: 0..RQ_DEPTH; tails: 0..RQ_DEPTH; at: rslot_t; seen: 0..RQ_DEPTH+1; done: boolean;
begin
  for i: id_t do
    count := 0;
    heads := 0;
    tails := 0;
    for s: rslot_t do
      if order[s].allocated & order[s].id = i then
        count := count + 1;
        if order[s].head then heads := heads + 1; at := s; endif;
        if order[s].tail then tails := tails + 1; endif;
      endif;
    endfor;
    if count > 0 then
      if heads != 1 | tails != 1 then return false; endif;
      seen := 1;
      done := order[at].tail;
      while !done do
        at := order[at].next;
        if !order[at].allocated | order[at].id != i | order[at].head | seen = count then
          return false;
        endif;
        seen := seen + 1;
        done := order[at].tail;
      endwhile;
      if seen != count then return false; endif;
    endif;
  endfor;
  return true;
end;

ruleset kind: input_t; in_row: row_t; in_id: id_t; r_ready: boolean; grant: rslot_t do
  rule "clock"
    (kind != NO_INPUT | in_row = 0)
    & (kind != READ_INPUT | exists s: rslot_t do !order[s].allocated endexists)
    & (kind != WRITE_INPUT | exists s: wslot_t do !wdb_busy[s] endexists)
    & (r_ready -> (order[grant].allocated & order[grant].head & order[grant].complete))
    & (!r_ready -> grant = 0)
  ==>
  var
    col_ok: boolean; act_ok: boolean; pre_ok: boolean;
    promo_read: boolean; promo_write: boolean;
    older_write_hit: boolean; older_read_hit: boolean;
    col_valid: boolean; col_write: boolean; col_pos: 0..RQ_DEPTH; col_row: row_t; col_ap: boolean;
    row_valid: boolean; row_act: boolean; row_row: row_t;
    found: boolean; needs_row: boolean;
    issued_wslot: wlink_t; issued_rslot: rslot_t;
    close_now: boolean; in_hit: boolean; link: wlink_t; new_slot: rslot_t; new_wslot: wslot_t;
    new_head: boolean; sent_next: rslot_t; sent_has_next: boolean;
    hits: 0..RQ_DEPTH+WQ_DEPTH+1;
    rq_progress: boolean; wq_progress: boolean; to_write: boolean; to_read: boolean;
    batch_done: boolean;
    read_needs_write: boolean; write_needs_read: boolean; read_hold: boolean; write_hold: boolean;
    n: 0..RQ_DEPTH+WQ_DEPTH;
  begin
    -- tracker readiness, registered
    col_ok := bank_open & bank_elapsed >= TRCD;
    pre_ok := bank_open & bank_elapsed >= TRAS;
    act_ok := !bank_open & bank_elapsed >= TRP;

    -- age cap
    promo_read := !batch_write & rq_count > 0 & rq[0].age >= AGE_CAP;
    promo_write := batch_write & wq_count > 0 & wq[0].age >= AGE_CAP;
    older_write_hit := rq_count > 0
                     & exists j: wpos_t do j < wq_count & wq[j].hit & write_older[j][0] endexists;
    older_read_hit := wq_count > 0
                    & exists i: rpos_t do i < rq_count & rq[i].hit & !write_older[0][i] endexists;

    -- column pick, oldest ready entry of the batch
    col_valid := false;
    col_write := batch_write;
    col_pos := 0;
    if !batch_write then
      for i: rpos_t do
        if !col_valid & i < rq_count & rq[i].hit & rq[i].link = WQ_DEPTH & col_ok
           & !(promo_read & i > 0) then
          col_valid := true;
          col_pos := i;
          col_row := rq[i].row;
        endif;
      endfor;
    else
      for j: wpos_t do
        if !col_valid & j < wq_count & wq[j].hit & wq[j].link = WQ_DEPTH & col_ok
           & !(promo_write & j > 0) then
          col_valid := true;
          col_pos := j;
          col_row := wq[j].row;
        endif;
      endfor;
    endif;
    col_ap := col_valid & !other_hit_q;

    -- row pick, batch queue first, then an ACT for the other queue
    row_valid := false;
    row_act := false;
    if !batch_write then
      for i: rpos_t do
        if !row_valid & i < rq_count & rq[i].link = WQ_DEPTH then
          if act_ok then
            row_valid := true; row_act := true; row_row := rq[i].row;
          elsif !rq[i].hit & pre_ok
                & (!any_hit_q | (i = 0 & promo_read & !older_write_hit)) then
            row_valid := true;
          endif;
        endif;
      endfor;
      needs_row := exists i: rpos_t do i < rq_count & !rq[i].hit & rq[i].link = WQ_DEPTH endexists;
      if !row_valid & !needs_row & act_ok then
        for j: wpos_t do
          if !row_valid & j < wq_count & wq[j].link = WQ_DEPTH then
            row_valid := true; row_act := true; row_row := wq[j].row;
          endif;
        endfor;
      endif;
    else
      for j: wpos_t do
        if !row_valid & j < wq_count & wq[j].link = WQ_DEPTH then
          if act_ok then
            row_valid := true; row_act := true; row_row := wq[j].row;
          elsif !wq[j].hit & pre_ok
                & (!any_hit_q | (j = 0 & promo_write & !older_read_hit)) then
            row_valid := true;
          endif;
        endif;
      endfor;
      needs_row := exists j: wpos_t do j < wq_count & !wq[j].hit & wq[j].link = WQ_DEPTH endexists;
      if !row_valid & !needs_row & act_ok then
        for i: rpos_t do
          if !row_valid & i < rq_count & rq[i].link = WQ_DEPTH then
            row_valid := true; row_act := true; row_row := rq[i].row;
          endif;
        endfor;
      endif;
    endif;

    -- device checks on the commands of this cycle
    assert !(row_valid & col_valid) "row and column command to one bank in one cycle";
    if col_valid then
      assert bank_open & bank_row = col_row & bank_elapsed >= TRCD "column command to a bank not open to its row";
      if !col_write then
        assert !(exists j: wpos_t do j < wq_count & wq[j].row = col_row & write_older[j][col_pos] endexists)
          "read overtakes an older write to its unit";
      else
        assert !(exists j: wpos_t do j < col_pos & wq[j].row = col_row endexists)
          "write overtakes an older write to its unit";
      endif;
    endif;

    -- batch switch, from this cycle's registered state
    batch_done := batch_count >= MIN_BATCH;
    rq_progress := exists i: rpos_t do i < rq_count & !read_blocked(i, promo_read, older_write_hit) endexists;
    wq_progress := exists j: wpos_t do j < wq_count & !write_blocked(j, promo_write, older_read_hit) endexists;
    -- a batch keeps its first promoted head, and a promoted head that waits on it
    read_needs_write := rq_count > 0 & rq[0].age >= AGE_CAP
                      & (rq[0].link != WQ_DEPTH | older_write_hit);
    write_needs_read := wq_count > 0 & wq[0].age >= AGE_CAP & older_read_hit;
    read_hold := (rq_count > 0 & rq[0].age >= AGE_CAP & !promo_done & !read_needs_write)
               | write_needs_read;
    write_hold := (wq_count > 0 & wq[0].age >= AGE_CAP & !promo_done & !write_needs_read)
                | read_needs_write;
    to_write := wq_count > 0
              & (rq_count = 0 | !rq_progress | rq[0].link != WQ_DEPTH
                 | (batch_done & !read_hold
                    & (wq_count >= WM_HIGH | wq[0].age >= AGE_CAP | read_needs_write)));
    to_read := rq_count > 0
             & (wq_count = 0 | !wq_progress
                | (batch_done & !write_hold
                   & (wq_count <= WM_LOW | rq[0].age >= AGE_CAP | write_needs_read)));

    -- return path grant, from the registered table
    sent_has_next := false;
    if r_ready then
      assert !(exists s: rslot_t do
                 s != grant & order[s].allocated & order[s].id = order[grant].id & slot_older[s][grant]
               endexists) "R beat overtakes an older read of its ID";
      sent_has_next := !order[grant].tail;
      if sent_has_next then sent_next := order[grant].next; endif;
    endif;

    -- insert flag from the bank state after this cycle's commands
    close_now := (row_valid & !row_act) | col_ap;
    if kind != NO_INPUT then
      if row_valid & row_act then
        in_hit := row_row = in_row;
      else
        in_hit := !close_now & bank_open & bank_row = in_row;
      endif;
    endif;

    -- flag updates from last cycle's commands
    for i: rpos_t do
      if i < rq_count then
        if act_q then rq[i].hit := rq[i].row = act_row_q;
        elsif close_q then rq[i].hit := false;
        endif;
      endif;
    endfor;
    for j: wpos_t do
      if j < wq_count then
        if act_q then wq[j].hit := wq[j].row = act_row_q;
        elsif close_q then wq[j].hit := false;
        endif;
      endif;
    endfor;

    -- column issue: remove the entry, clear links to an issued write
    issued_wslot := WQ_DEPTH;
    if col_valid & !col_write then
      issued_rslot := rq[col_pos].slot;
      order[issued_rslot].complete := true;
      for i: rpos_t do
        if i >= col_pos & i + 1 < rq_count then
          rq[i] := rq[i+1];
          for j: wpos_t do write_older[j][i] := write_older[j][i+1]; endfor;
        endif;
      endfor;
      undefine rq[rq_count-1];
      for j: wpos_t do write_older[j][rq_count-1] := false; endfor;
      rq_count := rq_count - 1;
    elsif col_valid & col_write then
      issued_wslot := wq[col_pos].slot;
      wdb_busy[issued_wslot] := false;
      for j: wpos_t do
        if j >= col_pos & j + 1 < wq_count then
          wq[j] := wq[j+1];
          for i: rpos_t do write_older[j][i] := write_older[j+1][i]; endfor;
        endif;
      endfor;
      undefine wq[wq_count-1];
      for i: rpos_t do write_older[wq_count-1][i] := false; endfor;
      wq_count := wq_count - 1;
      for i: rpos_t do
        if i < rq_count & rq[i].link = issued_wslot then rq[i].link := WQ_DEPTH; endif;
      endfor;
      for j: wpos_t do
        if j < wq_count & wq[j].link = issued_wslot then wq[j].link := WQ_DEPTH; endif;
      endfor;
    endif;

    -- ages of the entries left
    for i: rpos_t do
      if i < rq_count then
        if i = 0 then rq[i].age := min_age(rq[i].age + 1, WAIT_BOUND);
        else rq[i].age := min_age(rq[i].age + 1, AGE_CAP);
        endif;
      endif;
    endfor;
    for j: wpos_t do
      if j < wq_count then
        if j = 0 then wq[j].age := min_age(wq[j].age + 1, WAIT_BOUND);
        else wq[j].age := min_age(wq[j].age + 1, AGE_CAP);
        endif;
      endif;
    endfor;

    -- link to the youngest matching write still queued, so a write issued this cycle is not named
    link := WQ_DEPTH;
    if kind != NO_INPUT then
      for j: wpos_t do
        if j < wq_count & wq[j].row = in_row then link := wq[j].slot; endif;
      endfor;
    endif;

    -- return path: grant and append in the same cycle
    if kind = READ_INPUT then
      new_slot := 0;
      found := false;
      for s: rslot_t do
        if !found & !order[s].allocated then new_slot := s; found := true; endif;
      endfor;
      new_head := true;
      for s: rslot_t do
        if order[s].allocated & order[s].tail & order[s].id = in_id then
          order[s].next := new_slot;
          order[s].tail := false;
          if !(r_ready & grant = s) then new_head := false; endif;
        endif;
      endfor;
    endif;
    if r_ready then
      order[grant].allocated := false;
      undefine order[grant].id;
      undefine order[grant].next;
      order[grant].complete := false;
      order[grant].head := false;
      order[grant].tail := false;
      for s: rslot_t do
        slot_older[s][grant] := false;
        slot_older[grant][s] := false;
      endfor;
      if sent_has_next then order[sent_next].head := true; endif;
    endif;
    if kind = READ_INPUT then
      order[new_slot].allocated := true;
      order[new_slot].id := in_id;
      order[new_slot].complete := false;
      order[new_slot].head := new_head;
      order[new_slot].tail := true;
      undefine order[new_slot].next;
      for s: rslot_t do
        slot_older[s][new_slot] := s != new_slot & order[s].allocated;
        slot_older[new_slot][s] := false;
      endfor;

      rq[rq_count].row := in_row;
      rq[rq_count].hit := in_hit;
      rq[rq_count].link := link;
      rq[rq_count].slot := new_slot;
      rq[rq_count].age := 0;
      for j: wpos_t do write_older[j][rq_count] := j < wq_count; endfor;
      rq_count := rq_count + 1;
    elsif kind = WRITE_INPUT then
      new_wslot := 0;
      found := false;
      for s: wslot_t do
        if !found & !wdb_busy[s] & s != issued_wslot then new_wslot := s; found := true; endif;
      endfor;
      wdb_busy[new_wslot] := true;
      wq[wq_count].row := in_row;
      wq[wq_count].hit := in_hit;
      wq[wq_count].link := link;
      wq[wq_count].slot := new_wslot;
      wq[wq_count].age := 0;
      for i: rpos_t do write_older[wq_count][i] := false; endfor;
      wq_count := wq_count + 1;
    endif;

    -- tracker and registered commands
    if row_valid & row_act then
      bank_open := true;
      bank_row := row_row;
      bank_elapsed := 1;
    elsif row_valid | col_ap then
      bank_open := false;
      undefine bank_row;
      bank_elapsed := 1;
    elsif bank_elapsed < 2 then
      bank_elapsed := bank_elapsed + 1;
    endif;
    act_q := row_valid & row_act;
    if act_q then act_row_q := row_row; else undefine act_row_q; endif;
    close_q := close_now;

    -- hit summary for the next cycle's pick
    hits := 0;
    for i: rpos_t do if i < rq_count & rq[i].hit then hits := hits + 1; endif; endfor;
    for j: wpos_t do if j < wq_count & wq[j].hit then hits := hits + 1; endif; endfor;
    any_hit_q := hits >= 1;
    other_hit_q := hits >= 2;

    if (batch_write & to_read) | (!batch_write & to_write) then
      batch_write := !batch_write;
      batch_count := 0;
      promo_done := false;
    else
      if col_valid & col_pos = 0 & (promo_read | promo_write) then promo_done := true; endif;
      if col_valid & batch_count < MIN_BATCH then batch_count := batch_count + 1; endif;
    endif;
  endrule;
endruleset;

startstate
begin
  rq_count := 0;
  undefine rq;
  wq_count := 0;
  undefine wq;
  for s: wslot_t do wdb_busy[s] := false; endfor;
  for j: wpos_t do
    for i: rpos_t do write_older[j][i] := false; endfor;
  endfor;
  bank_open := false;
  undefine bank_row;
  bank_elapsed := 2;
  act_q := false;
  undefine act_row_q;
  close_q := false;
  any_hit_q := false;
  other_hit_q := false;
  batch_write := false;
  batch_count := 0;
  promo_done := false;
  for s: rslot_t do
    undefine order[s];
    order[s].allocated := false;
    order[s].complete := false;
    order[s].head := false;
    order[s].tail := false;
    for t: rslot_t do slot_older[s][t] := false; endfor;
  endfor;
end;

invariant "read queue head waits less than the bound"
  rq_count > 0 -> rq[0].age < WAIT_BOUND;

invariant "write queue head waits less than the bound"
  wq_count > 0 -> wq[0].age < WAIT_BOUND;

invariant "per-ID lists hold every allocated slot"
  lists_well_formed();

invariant "a set row-hit flag names the open row"
  (forall i: rpos_t do i < rq_count & rq[i].hit & !close_q -> bank_open & bank_row = rq[i].row endforall)
  & (forall j: wpos_t do j < wq_count & wq[j].hit & !close_q -> bank_open & bank_row = wq[j].row endforall);

invariant "a clear row-hit flag on the open row waits for its ACT update"
  (forall i: rpos_t do i < rq_count & !rq[i].hit & bank_open & bank_row = rq[i].row
     -> act_q & act_row_q = rq[i].row endforall)
  & (forall j: wpos_t do j < wq_count & !wq[j].hit & bank_open & bank_row = wq[j].row
     -> act_q & act_row_q = wq[j].row endforall);
