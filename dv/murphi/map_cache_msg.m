-- SIZES
const
  NUM_PAGES: 2;                          -- one LPN per map page
  NUM_WAYS: 1;                           -- one set
  NUM_UPDATES: 3;                        -- writes and trims in the host script
  NUM_COPIES: 2;                         -- flash copies of a map page
  NUM_REQUESTERS: 3;
  MAX_WRITEBACKS: 1;                     -- write-backs in flight per page

  READER: 0;
  WRITER: 1;
  ALLOCATOR: 2;
  UNMAPPED: 0;

type
  page_t: 0..NUM_PAGES-1;
  way_t: 0..NUM_WAYS-1;
  way_or_none_t: 0..NUM_WAYS;
  requester_t: 0..NUM_REQUESTERS-1;
  value_t: 0..2*NUM_UPDATES;             -- 0 unmapped, k write-buffer slot of write k, NUM_UPDATES+k its PPA
  update_count_t: 0..NUM_UPDATES;
  update_index_t: 1..NUM_UPDATES;
  copy_t: 0..NUM_COPIES-1;
  pin_t: 0..NUM_REQUESTERS+1;
  writeback_index_t: 0..MAX_WRITEBACKS-1;

  -- REQUESTS
  op_t: enum { LOOKUP, WRITE, TRIM, SWAP };
  request_state_t: enum {
    IDLE,
    PARKED,                              -- on the retry list of the set
    WAITING,                             -- on the waiter list of a loading way
    LINE_WAIT,                           -- behind an update of the same line
    LOOKUP_READ,
    UPDATE_READ,
    UPDATE_WRITE
  };
  request_t: record
    state: request_state_t;
    op: op_t;
    page: page_t;
    value: value_t;                      -- new value
    expect: value_t;                     -- swap only
    index: update_index_t;               -- write or swap number
    way: way_t;
    fenced: array [way_t] of boolean;    -- read issued before that way was taken
  end;

  -- TAGS AND MISS STATE
  way_state_t: enum { INVALID, LOADING, RESIDENT, WRITING };
  fill_stage_t: enum { FILL_NONE, FILL_FENCE, FILL_LOCATE, FILL_DATA, FILL_REPLAY };
  tag_t: record
    state: way_state_t;
    page: page_t;
    dirty: boolean;
    pin: pin_t;
    fill: fill_stage_t;
    waiters: array [requester_t] of boolean;
  end;

  -- UPDATE LINE TABLE
  line_t: record
    valid: boolean;
    known: boolean;                      -- new value known
    value: value_t;
    old: value_t;                        -- linearized old value, model only
  end;

  -- WRITE-BACK
  writeback_stage_t: enum { WB_IDLE, WB_READ, WB_PROGRAM, WB_DIRECTORY };
  writeback_t: record
    stage: writeback_stage_t;
    way: way_t;
    copy: copy_t;
  end;

  -- MESSAGES TO MM_MSHR
  location_msg_t: record
    valid: boolean;
    value: value_t;
  end;
  fill_write_t: record
    valid: boolean;
    value: value_t;
  end;
  clean_msg_t: record
    valid: boolean;
    way: way_t;
  end;

var
  request: array [requester_t] of request_t;
  tag: array [way_t] of tag_t;
  line: array [page_t] of line_t;
  dram: array [way_t] of value_t;
  fill_write: array [way_t] of fill_write_t;     -- DRAM write channel, fills
  fill_ack: array [way_t] of boolean;            -- DRAM write response, fills
  location: array [way_t] of location_msg_t;     -- mm_gtd lookup response
  writeback: array [page_t] of array [writeback_index_t] of writeback_t;
  clean_msg: array [page_t] of array [writeback_index_t] of clean_msg_t;

  -- flash and directory
  directory_valid: array [page_t] of boolean;
  directory: array [page_t] of copy_t;
  flash: array [page_t] of array [copy_t] of value_t;

  -- host script
  updates_issued: update_count_t;
  swap_pending: array [update_index_t] of boolean;
  swap_page: array [update_index_t] of page_t;

  -- model only
  spec: array [page_t] of value_t;
  read_allowed: array [value_t] of boolean;
  newest_valid: array [page_t] of boolean;
  newest: array [page_t] of copy_t;

-- HELPERS
function find_way(p: page_t): way_or_none_t;
begin
  for w: way_t do
    if tag[w].state != INVALID & tag[w].page = p then
      return w;
    endif;
  endfor;
  return NUM_WAYS;
end;

function takeable(w: way_t): boolean;
begin
  return tag[w].state = INVALID
       | (tag[w].state = RESIDENT & !tag[w].dirty & tag[w].pin = 0);
end;

function find_victim(): way_or_none_t;
begin
  for w: way_t do
    if tag[w].state = INVALID then
      return w;
    endif;
  endfor;
  for w: way_t do
    if takeable(w) then
      return w;
    endif;
  endfor;
  return NUM_WAYS;
end;

function flash_value(p: page_t): value_t;
begin
  if directory_valid[p] then
    return flash[p][directory[p]];
  endif;
  return UNMAPPED;
end;

function writeback_busy(p: page_t): boolean;
begin
  return exists i: writeback_index_t do writeback[p][i].stage != WB_IDLE endexists;
end;

function replay_pending(): boolean;
begin
  return exists w: way_t do tag[w].fill = FILL_REPLAY endexists;
end;

function retry_possible(r: requester_t): boolean;
begin
  return request[r].state = PARKED
       & (find_way(request[r].page) != NUM_WAYS | find_victim() != NUM_WAYS);
end;

function retry_pending(): boolean;
begin
  return exists r: requester_t do retry_possible(r) endexists;
end;

function expected_pins(w: way_t): pin_t;
var
  n: pin_t;
begin
  n := 0;
  if tag[w].fill = FILL_REPLAY then
    n := n + 1;
  endif;
  for r: requester_t do
    if (request[r].state = UPDATE_READ | request[r].state = UPDATE_WRITE) & request[r].way = w then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure clear_request(r: requester_t);
begin
  request[r].state := IDLE;
  undefine request[r].op;
  undefine request[r].page;
  undefine request[r].value;
  undefine request[r].expect;
  undefine request[r].index;
  undefine request[r].way;
  undefine request[r].fenced;
end;

procedure clear_line(p: page_t);
begin
  line[p].valid := false;
  undefine line[p].known;
  undefine line[p].value;
  undefine line[p].old;
end;

-- Every value the entry takes while the read is in flight is a legal read result.
procedure linearize(p: page_t; v: value_t);
begin
  spec[p] := v;
  if request[READER].state != IDLE & request[READER].page = p then
    read_allowed[v] := true;
  endif;
end;

-- COMPLETIONS
procedure complete_read(v: value_t);
begin
  assert read_allowed[v] "read returned a value the entry did not hold while the read was in flight";
  clear_request(READER);
  undefine read_allowed;
end;

procedure complete_update(r: requester_t);
var
  k: update_index_t;
begin
  if r = WRITER then
    if request[r].op = WRITE then
      k := request[r].index;
      swap_pending[k] := true;
      swap_page[k] := request[r].page;
    endif;
  endif;
  clear_request(r);
end;

-- TAG STAGE
procedure start_lookup(r: requester_t; w: way_t);
var
  p: page_t;
begin
  p := request[r].page;
  if line[p].valid then
    if line[p].known then
      cover "lookup takes the value from the line table" true;
      complete_read(line[p].value);
    else
      request[r].state := LINE_WAIT;
    endif;
  else
    request[r].state := LOOKUP_READ;
    request[r].way := w;
    for x: way_t do
      request[r].fenced[x] := false;
    endfor;
  endif;
end;

procedure start_update(r: requester_t; w: way_t);
var
  p: page_t;
  old: value_t;
begin
  p := request[r].page;
  if line[p].valid then
    request[r].state := LINE_WAIT;
    return;
  endif;

  -- linearization point
  old := spec[p];
  line[p].valid := true;
  line[p].old := old;
  if request[r].op = SWAP then
    line[p].known := false;
    undefine line[p].value;
    if old = request[r].expect then
      linearize(p, request[r].value);
    endif;
  else
    line[p].known := true;
    line[p].value := request[r].value;
    linearize(p, request[r].value);
  endif;

  tag[w].pin := tag[w].pin + 1;
  request[r].state := UPDATE_READ;
  request[r].way := w;
end;

procedure tag_stage(r: requester_t);
var
  p: page_t;
  w: way_or_none_t;
  v: way_or_none_t;
begin
  p := request[r].page;
  w := find_way(p);

  -- hit
  if w != NUM_WAYS then
    if tag[w].state = LOADING then
      cover "request coalesced onto a loading page" true;
      tag[w].waiters[r] := true;
      request[r].state := WAITING;
    elsif request[r].op = LOOKUP then
      start_lookup(r, w);
    else
      start_update(r, w);
    endif;
    return;
  endif;

  -- miss
  v := find_victim();
  if v = NUM_WAYS then
    cover "request parked on the retry list" true;
    request[r].state := PARKED;
    return;
  endif;

  -- take the way
  if tag[v].state = RESIDENT then
    cover "clean way evicted" true;
    assert flash_value(tag[v].page) = spec[tag[v].page] "clean page evicted while its flash copy is stale";
  endif;
  tag[v].state := LOADING;
  tag[v].page := p;
  tag[v].dirty := false;
  tag[v].pin := 0;
  tag[v].fill := FILL_FENCE;
  for x: requester_t do
    tag[v].waiters[x] := false;
  endfor;
  tag[v].waiters[r] := true;
  request[r].state := WAITING;
  for x: requester_t do
    if request[x].state = LOOKUP_READ then
      request[x].fenced[v] := true;
    endif;
  endfor;
end;

startstate "reset"
begin
  for r: requester_t do
    clear_request(r);
  endfor;
  for w: way_t do
    tag[w].state := INVALID;
    undefine tag[w].page;
    tag[w].dirty := false;
    tag[w].pin := 0;
    tag[w].fill := FILL_NONE;
    undefine tag[w].waiters;
    undefine dram[w];
    fill_write[w].valid := false;
    undefine fill_write[w].value;
    fill_ack[w] := false;
    location[w].valid := false;
    undefine location[w].value;
  endfor;
  for p: page_t do
    clear_line(p);
    for i: writeback_index_t do
      writeback[p][i].stage := WB_IDLE;
      undefine writeback[p][i].way;
      undefine writeback[p][i].copy;
      clean_msg[p][i].valid := false;
      undefine clean_msg[p][i].way;
    endfor;
    directory_valid[p] := false;
    undefine directory[p];
    undefine flash[p];
    spec[p] := UNMAPPED;
    newest_valid[p] := false;
    undefine newest[p];
  endfor;
  updates_issued := 0;
  for k: update_index_t do
    swap_pending[k] := false;
    undefine swap_page[k];
  endfor;
  undefine read_allowed;
end;

-- REQUESTERS
-- New requests enter only when no replay or retry is waiting, because those go ahead of them.
ruleset p: page_t do
  rule "host read"
    request[READER].state = IDLE & !replay_pending() & !retry_pending()
  ==>
  begin
    request[READER].op := LOOKUP;
    request[READER].page := p;
    for v: value_t do
      read_allowed[v] := false;
    endfor;
    read_allowed[spec[p]] := true;
    tag_stage(READER);
  end;

  rule "host write"
    request[WRITER].state = IDLE & updates_issued < NUM_UPDATES
    & !replay_pending() & !retry_pending()
  ==>
  begin
    updates_issued := updates_issued + 1;
    request[WRITER].op := WRITE;
    request[WRITER].page := p;
    request[WRITER].index := updates_issued;
    request[WRITER].value := updates_issued;
    tag_stage(WRITER);
  end;

  rule "host trim"
    request[WRITER].state = IDLE & updates_issued < NUM_UPDATES
    & !replay_pending() & !retry_pending()
  ==>
  begin
    updates_issued := updates_issued + 1;
    request[WRITER].op := TRIM;
    request[WRITER].page := p;
    request[WRITER].index := updates_issued;
    request[WRITER].value := UNMAPPED;
    tag_stage(WRITER);
  end;
end;

-- The program of write k has succeeded, so its slot moves from the write buffer to its PPA.
ruleset k: update_index_t do
  rule "allocator swap"
    request[ALLOCATOR].state = IDLE & swap_pending[k]
    & !replay_pending() & !retry_pending()
  ==>
  begin
    request[ALLOCATOR].op := SWAP;
    request[ALLOCATOR].page := swap_page[k];
    request[ALLOCATOR].index := k;
    request[ALLOCATOR].expect := k;
    request[ALLOCATOR].value := NUM_UPDATES + k;
    swap_pending[k] := false;
    undefine swap_page[k];
    tag_stage(ALLOCATOR);
  end;
end;

-- MM_XLT RETRIES
ruleset r: requester_t do
  rule "retry parked request"
    retry_possible(r) & !replay_pending()
  ==>
  begin
    tag_stage(r);
  end;

  rule "retry behind line"
    request[r].state = LINE_WAIT
    & (!line[request[r].page].valid | (request[r].op = LOOKUP & line[request[r].page].known))
  ==>
  begin
    tag_stage(r);
  end;
end;

-- DRAM
ruleset r: requester_t do
  rule "dram read"
    request[r].state = LOOKUP_READ | request[r].state = UPDATE_READ
  ==>
  var
    v: value_t;
    p: page_t;
    w: way_t;
  begin
    w := request[r].way;
    v := dram[w];
    p := request[r].page;
    if request[r].state = LOOKUP_READ then
      if request[r].fenced[w] then
        cover "lookup returns after its way was taken" true;
      endif;
      complete_read(v);
    else
      if !line[p].valid then
        error "update data with no line table entry";
      endif;
      assert v = line[p].old "update read an entry value other than the linearized one";
      if request[r].op = SWAP then
        if v = request[r].expect then
          cover "swap succeeds" true;
          line[p].known := true;
          line[p].value := request[r].value;
          request[r].state := UPDATE_WRITE;
        else
          cover "swap loses to a newer update" true;
          tag[w].pin := tag[w].pin - 1;
          clear_line(p);
          complete_update(r);
        endif;
      else
        request[r].state := UPDATE_WRITE;
      endif;
    endif;
  end;

  rule "dram write"
    request[r].state = UPDATE_WRITE
  ==>
  var
    p: page_t;
    w: way_t;
  begin
    w := request[r].way;
    p := request[r].page;
    if tag[w].state != RESIDENT & tag[w].state != WRITING | tag[w].pin = 0 then
      error "update write response for a way that holds no update";
    endif;
    if tag[w].state = WRITING then
      cover "update applied during write-back" true;
    endif;
    dram[w] := line[p].value;
    tag[w].dirty := true;
    tag[w].pin := tag[w].pin - 1;
    clear_line(p);
    complete_update(r);
  end;
end;

-- MISS HANDLING
ruleset w: way_t do
  -- fill fence
  rule "fill fence passed"
    tag[w].fill = FILL_FENCE
    & forall r: requester_t do request[r].state != LOOKUP_READ | !request[r].fenced[w] endforall
  ==>
  begin
    tag[w].fill := FILL_LOCATE;
  end;

  rule "gtd lookup"
    tag[w].fill = FILL_LOCATE & !location[w].valid
  ==>
  begin
    location[w].valid := true;
    location[w].value := flash_value(tag[w].page);
  end;

  rule "gtd location received"
    location[w].valid
  ==>
  begin
    if tag[w].state != LOADING | tag[w].fill != FILL_LOCATE then
      error "location for a way that is not locating";
    endif;
    fill_write[w].valid := true;
    fill_write[w].value := location[w].value;
    location[w].valid := false;
    undefine location[w].value;
    tag[w].fill := FILL_DATA;
  end;

  rule "dram fill write"
    fill_write[w].valid
  ==>
  begin
    dram[w] := fill_write[w].value;
    fill_write[w].valid := false;
    undefine fill_write[w].value;
    fill_ack[w] := true;
  end;

  rule "fill done"
    fill_ack[w]
  ==>
  begin
    if tag[w].state != LOADING | tag[w].fill != FILL_DATA then
      error "fill response for a way that is not filling";
    endif;
    fill_ack[w] := false;
    tag[w].state := RESIDENT;
    tag[w].pin := tag[w].pin + 1;
    tag[w].fill := FILL_REPLAY;
  end;

  ruleset r: requester_t do
    rule "replay waiter"
      tag[w].fill = FILL_REPLAY & tag[w].waiters[r]
    ==>
    begin
      if request[r].state != WAITING then
        error "replay of a request that is not waiting";
      endif;
      tag[w].waiters[r] := false;
      tag_stage(r);
    end;
  end;

  rule "replay done"
    tag[w].fill = FILL_REPLAY
    & forall r: requester_t do !tag[w].waiters[r] endforall
  ==>
  begin
    tag[w].fill := FILL_NONE;
    undefine tag[w].waiters;
    tag[w].pin := tag[w].pin - 1;
  end;
end;

-- WRITE-BACK
-- Any dirty unpinned way may start, which covers misses, the dirty threshold and checkpoints.
ruleset w: way_t do
  ruleset i: writeback_index_t do
    rule "start write-back"
      tag[w].state = RESIDENT & tag[w].dirty & tag[w].pin = 0
      & writeback[tag[w].page][i].stage = WB_IDLE
      & !writeback_busy(tag[w].page)
    ==>
    var
      p: page_t;
      c: copy_t;
    begin
      p := tag[w].page;
      c := 0;
      while directory_valid[p] & directory[p] = c
          | exists j: writeback_index_t do
              writeback[p][j].stage != WB_IDLE & writeback[p][j].copy = c
            endexists do
        c := c + 1;
      endwhile;
      tag[w].state := WRITING;
      tag[w].dirty := false;
      writeback[p][i].stage := WB_READ;
      writeback[p][i].way := w;
      writeback[p][i].copy := c;
      newest_valid[p] := true;
      newest[p] := c;
    end;
  end;
end;

ruleset p: page_t do
  ruleset i: writeback_index_t do
    rule "dram write-back read"
      writeback[p][i].stage = WB_READ
    ==>
    var
      w: way_t;
    begin
      w := writeback[p][i].way;
      if tag[w].state != WRITING | tag[w].page != p then
        error "write-back data for a way that is not writing";
      endif;
      flash[p][writeback[p][i].copy] := dram[w];
      writeback[p][i].stage := WB_PROGRAM;
    end;

    rule "map program done"
      writeback[p][i].stage = WB_PROGRAM
    ==>
    begin
      writeback[p][i].stage := WB_DIRECTORY;
    end;

    -- The old copy is invalidated with the directory update.
    rule "gtd directory update"
      writeback[p][i].stage = WB_DIRECTORY
    ==>
    begin
      if directory_valid[p] then
        undefine flash[p][directory[p]];
      endif;
      directory_valid[p] := true;
      directory[p] := writeback[p][i].copy;
      clean_msg[p][i].valid := true;
      clean_msg[p][i].way := writeback[p][i].way;
      writeback[p][i].stage := WB_IDLE;
      undefine writeback[p][i].way;
      undefine writeback[p][i].copy;
    end;

    rule "write-back done"
      clean_msg[p][i].valid
    ==>
    var
      w: way_t;
    begin
      w := clean_msg[p][i].way;
      if tag[w].state != WRITING | tag[w].page != p then
        error "write-back completion for a way that is not writing";
      endif;
      if tag[w].dirty then
        cover "page stays dirty after its write-back" true;
      endif;
      tag[w].state := RESIDENT;
      clean_msg[p][i].valid := false;
      undefine clean_msg[p][i].way;
    end;
  end;
end;

-- INVARIANTS
invariant "one way per map page"
  forall a: way_t do forall b: way_t do
    a != b & tag[a].state != INVALID & tag[b].state != INVALID -> tag[a].page != tag[b].page
  endforall endforall;

invariant "clean resident page matches its flash copy"
  forall w: way_t do
    tag[w].state = RESIDENT & !tag[w].dirty & !line[tag[w].page].valid
    -> dram[w] = flash_value(tag[w].page)
  endforall;

invariant "directory holds the newest copy when no write-back is in flight"
  forall p: page_t do
    !writeback_busy(p)
    & forall i: writeback_index_t do !clean_msg[p][i].valid endforall
    -> directory_valid[p] = newest_valid[p]
       & (directory_valid[p] -> directory[p] = newest[p])
  endforall;

invariant "pin count matches updates and replays"
  forall w: way_t do
    tag[w].pin = expected_pins(w)
  endforall;

-- A request with no message, fill or write-back left to move it has been lost.
invariant "quiescent state has no pending request"
  (forall w: way_t do
     tag[w].fill = FILL_NONE & !fill_write[w].valid & !fill_ack[w] & !location[w].valid
   endforall
   & forall p: page_t do
       !writeback_busy(p) & forall i: writeback_index_t do !clean_msg[p][i].valid endforall
     endforall
   & forall r: requester_t do
       request[r].state != LOOKUP_READ & request[r].state != UPDATE_READ
       & request[r].state != UPDATE_WRITE & request[r].state != LINE_WAIT
     endforall
   & !retry_pending())
  -> forall r: requester_t do
       request[r].state = IDLE
       | request[r].state = PARKED & exists w: way_t do tag[w].state = RESIDENT & tag[w].dirty endexists
     endforall;

liveness "every request can complete"
  forall r: requester_t do request[r].state = IDLE endforall;
