-- SIZES
const
  NUM_PAGES: 2;                          -- one LPN per map page
  NUM_WAYS: 1;                           -- one set
  NUM_UPDATES: 2;                        -- writes and trims in the host script
  NUM_COPIES: 2;                         -- flash copies of a map page
  NUM_REQUESTERS: 3;
  RING_SIZE: 3;                          -- one DRAM read per requester credit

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
  ring_index_t: 0..RING_SIZE-1;
  ring_count_t: 0..RING_SIZE;

  -- TAG ROW
  way_state_t: enum { INVALID, LOADING, RESIDENT, WRITING };
  tag_t: record
    state: way_state_t;
    page: page_t;
    dirty: boolean;
    pin: pin_t;
  end;
  tag_set_t: array [way_t] of tag_t;

  -- PIPELINE REGISTERS
  stage_kind_t: enum { EMPTY, OP_REQUEST, OP_ALLOCATE, OP_FILL_DONE, OP_WB_START, OP_WB_CLEAN, OP_UNPIN };
  stage_t: record
    kind: stage_kind_t;
    requester: requester_t;
    page: page_t;
    way: way_t;
  end;

  -- REQUESTS
  op_t: enum { LOOKUP, WRITE, TRIM, SWAP };
  request_state_t: enum {
    IDLE,
    READY,                               -- waiting to enter the pipeline
    IN_PIPE,
    WAITING,                             -- on a miss entry
    LINE_WAIT,                           -- behind an update of the same line
    LOOKUP_READ,
    UPDATE_READ,
    UPDATE_WRITE,
    DESCRIPTOR,                          -- read-page-from-write-buffer not yet sent
    RELEASE_WAIT                         -- swap done, write-buffer slot not yet released
  };
  request_t: record
    state: request_state_t;
    replay: boolean;                     -- enters ahead of new requests
    op: op_t;
    page: page_t;
    value: value_t;
    expect: value_t;
    index: update_index_t;
    way: way_t;
    served: boolean;                     -- DRAM read data captured
    data: value_t;
    fenced: array [way_t] of boolean;    -- model only, read issued before that way was taken
    release_fence: ring_count_t;
  end;

  -- UPDATE LINE TABLE
  line_t: record
    valid: boolean;
    known: boolean;
    value: value_t;
    old: value_t;                        -- linearized old value, model only
  end;

  -- MISS ENTRIES, ONE PER PAGE
  miss_state_t: enum {
    MISS_FREE,
    MISS_ALLOCATE,                       -- allocate op waiting to enter
    MISS_ALLOCATE_PIPE,
    MISS_PARKED,                         -- on the retry list of the set
    MISS_FENCE,                          -- way taken, waiting for the ring head
    MISS_FILL,                           -- fill write in flight
    MISS_FILLED,                         -- fill-done op waiting to enter
    MISS_FILLED_PIPE,
    MISS_REPLAY
  };
  miss_t: record
    state: miss_state_t;
    way: way_t;
    fence: ring_count_t;
    waiters: array [requester_t] of boolean;
    data: value_t;                       -- page image from mm_gtd and flash
  end;

  -- WRITE-BACK, ONE PER PAGE
  writeback_stage_t: enum {
    WB_IDLE,
    WB_REQUESTED,                        -- start op waiting to enter
    WB_START_PIPE,
    WB_READ,
    WB_PROGRAM,
    WB_DIRECTORY,
    WB_CLEAN,                            -- clean op waiting to enter
    WB_CLEAN_PIPE
  };
  writeback_t: record
    stage: writeback_stage_t;
    way: way_t;
    copy: copy_t;
  end;

var
  tag: tag_set_t;
  s1: stage_t;
  s2: stage_t;
  s2_tags: tag_set_t;                    -- tag row read in s1
  s3: stage_t;
  s3_way: way_or_none_t;                 -- compare result

  request: array [requester_t] of request_t;
  line: array [page_t] of line_t;
  ring: array [ring_index_t] of requester_t;
  ring_returned: array [ring_index_t] of boolean;
  ring_count: ring_count_t;
  miss: array [page_t] of miss_t;
  unpin_pending: array [way_t] of pin_t;
  writeback: array [page_t] of writeback_t;

  dram: array [way_t] of value_t;
  directory_valid: array [page_t] of boolean;
  directory: array [page_t] of copy_t;
  flash: array [page_t] of array [copy_t] of value_t;

  -- host script and write buffer
  updates_issued: update_count_t;
  swap_pending: array [update_index_t] of boolean;
  swap_page: array [update_index_t] of page_t;
  recorded: array [update_index_t] of boolean;
  released: array [update_index_t] of boolean;

  -- model only
  spec: array [page_t] of value_t;
  read_allowed: array [value_t] of boolean;
  newest_valid: array [page_t] of boolean;
  newest: array [page_t] of copy_t;

-- HELPERS
function is_write_buffer(v: value_t): boolean;
begin
  return v >= 1 & v <= NUM_UPDATES;
end;

function find_way(t: tag_set_t; p: page_t): way_or_none_t;
begin
  for w: way_t do
    if t[w].state != INVALID & t[w].page = p then
      return w;
    endif;
  endfor;
  return NUM_WAYS;
end;

function takeable(t: tag_t): boolean;
begin
  return t.state = INVALID | (t.state = RESIDENT & !t.dirty & t.pin = 0);
end;

function find_victim(t: tag_set_t): way_or_none_t;
begin
  for w: way_t do
    if t[w].state = INVALID then
      return w;
    endif;
  endfor;
  for w: way_t do
    if takeable(t[w]) then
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

function tag_op_pending(): boolean;
begin
  return exists p: page_t do
           miss[p].state = MISS_ALLOCATE | miss[p].state = MISS_FILLED
           | writeback[p].stage = WB_REQUESTED | writeback[p].stage = WB_CLEAN
         endexists
       | exists w: way_t do unpin_pending[w] > 0 endexists;
end;

function replay_pending(): boolean;
begin
  return exists r: requester_t do request[r].state = READY & request[r].replay endexists;
end;

function requests_in_pipe(): ring_count_t;
var
  n: ring_count_t;
begin
  n := 0;
  if s1.kind = OP_REQUEST then n := n + 1; endif;
  if s2.kind = OP_REQUEST then n := n + 1; endif;
  if s3.kind = OP_REQUEST then n := n + 1; endif;
  return n;
end;

-- A request enters only while the ring has an entry for it and for every request ahead of it.
function admissible(r: requester_t): boolean;
begin
  return request[r].state = READY & !tag_op_pending()
       & (request[r].replay | !replay_pending())
       & ring_count + requests_in_pipe() < RING_SIZE;
end;

function new_request_pending(): boolean;
begin
  return exists r: requester_t do request[r].state = READY endexists;
end;

function clock_needed(): boolean;
begin
  return s1.kind != EMPTY | s2.kind != EMPTY | s3.kind != EMPTY
       | (ring_count > 0 & ring_returned[0]);
end;

procedure clear_stage(var s: stage_t);
begin
  s.kind := EMPTY;
  undefine s.requester;
  undefine s.page;
  undefine s.way;
end;

procedure clear_request(r: requester_t);
begin
  request[r].state := IDLE;
  request[r].replay := false;
  undefine request[r].op;
  undefine request[r].page;
  undefine request[r].value;
  undefine request[r].expect;
  undefine request[r].index;
  undefine request[r].way;
  undefine request[r].served;
  undefine request[r].data;
  undefine request[r].fenced;
  undefine request[r].release_fence;
end;

procedure clear_line(p: page_t);
begin
  line[p].valid := false;
  undefine line[p].known;
  undefine line[p].value;
  undefine line[p].old;
end;

procedure clear_miss(p: page_t);
begin
  miss[p].state := MISS_FREE;
  undefine miss[p].way;
  undefine miss[p].fence;
  undefine miss[p].waiters;
  undefine miss[p].data;
end;

procedure linearize(p: page_t; v: value_t);
begin
  spec[p] := v;
  if request[READER].state != IDLE & request[READER].state != DESCRIPTOR
     & request[READER].page = p then
    read_allowed[v] := true;
  endif;
end;

-- COMPLETIONS
procedure complete_read(v: value_t);
begin
  assert read_allowed[v] "read returned a value the entry did not hold while the read was in flight";
  if is_write_buffer(v) then
    assert !released[v] "lookup returned a write-buffer slot that was already released";
    if request[ALLOCATOR].state = RELEASE_WAIT & request[ALLOCATOR].index = v then
      cover "lookup returns a write-buffer slot after its swap finished" true;
    endif;
    recorded[v] := true;
    request[READER].state := DESCRIPTOR;
    request[READER].index := v;
  else
    clear_request(READER);
  endif;
  undefine read_allowed;
end;

procedure complete_update(r: requester_t);
var
  k: update_index_t;
begin
  if r = WRITER & request[r].op = WRITE then
    k := request[r].index;
    swap_pending[k] := true;
    swap_page[k] := request[r].page;
  endif;
  if r = ALLOCATOR then
    request[r].state := RELEASE_WAIT;
    request[r].release_fence := ring_count;
    undefine request[r].way;
    undefine request[r].served;
    undefine request[r].data;
    undefine request[r].fenced;
    return;
  endif;
  clear_request(r);
end;

-- RING
procedure ring_push(r: requester_t);
begin
  assert ring_count < RING_SIZE "outstanding-lookup ring overflow";
  ring[ring_count] := r;
  ring_returned[ring_count] := false;
  ring_count := ring_count + 1;
end;

procedure ring_return(r: requester_t);
begin
  for i: ring_index_t do
    if i < ring_count then
      if ring[i] = r & !ring_returned[i] then
        ring_returned[i] := true;
      endif;
    endif;
  endfor;
end;

-- Retire the head when it has returned, one entry per cycle.
procedure ring_retire();
begin
  if ring_count > 0 then
    if ring_returned[0] then
      for i: ring_index_t do
        if i + 1 < ring_count then
          ring[i] := ring[i + 1];
          ring_returned[i] := ring_returned[i + 1];
        endif;
      endfor;
      ring_count := ring_count - 1;
      undefine ring[ring_count];
      undefine ring_returned[ring_count];
      for p: page_t do
        if miss[p].state = MISS_FENCE & miss[p].fence > 0 then
          miss[p].fence := miss[p].fence - 1;
        endif;
      endfor;
      if request[ALLOCATOR].state = RELEASE_WAIT then
        if request[ALLOCATOR].release_fence > 0 then
          cover "release waits for the ring head" true;
          request[ALLOCATOR].release_fence := request[ALLOCATOR].release_fence - 1;
        endif;
      endif;
    endif;
  endif;
end;

-- STAGE 3, LINE TABLE AND DRAM REQUEST
procedure stage3();
var
  r: requester_t;
  p: page_t;
  w: way_t;
begin
  if s3.kind != OP_REQUEST | s3_way = NUM_WAYS then
    return;
  endif;
  r := s3.requester;
  p := s3.page;
  w := s3_way;

  if request[r].op = LOOKUP then
    if line[p].valid then
      if line[p].known then
        cover "lookup takes the value from the line table" true;
        complete_read(line[p].value);
      else
        request[r].state := LINE_WAIT;
      endif;
      return;
    endif;
    request[r].state := LOOKUP_READ;
    request[r].way := w;
    request[r].served := false;
    undefine request[r].data;
    for x: way_t do
      request[r].fenced[x] := false;
    endfor;
    ring_push(r);
    return;
  endif;

  -- update, pinned at stage 2
  if line[p].valid then
    cover "update waits behind an update of the same line" true;
    request[r].state := LINE_WAIT;
    unpin_pending[w] := unpin_pending[w] + 1;
    return;
  endif;
  line[p].valid := true;
  line[p].old := spec[p];
  if request[r].op = SWAP then
    line[p].known := false;
    undefine line[p].value;
    if spec[p] = request[r].expect then
      linearize(p, request[r].value);
    endif;
  else
    line[p].known := true;
    line[p].value := request[r].value;
    linearize(p, request[r].value);
  endif;
  request[r].state := UPDATE_READ;
  request[r].way := w;
  request[r].served := false;
  undefine request[r].data;
  for x: way_t do
    request[r].fenced[x] := false;
  endfor;
  ring_push(r);
end;

-- STAGE 2, COMPARE, SELECT AND TAG WRITE
procedure to_miss(r: requester_t; p: page_t);
begin
  request[r].state := WAITING;
  if miss[p].state = MISS_FREE then
    miss[p].state := MISS_ALLOCATE;
    for x: requester_t do
      miss[p].waiters[x] := false;
    endfor;
  else
    cover "request coalesced onto a miss" true;
  endif;
  miss[p].waiters[r] := true;
end;

procedure stage2();
var
  w: way_or_none_t;
  v: way_or_none_t;
  r: requester_t;
  p: page_t;
  c: copy_t;
begin
  s3_way := NUM_WAYS;
  switch s2.kind
  case OP_REQUEST:
    r := s2.requester;
    p := s2.page;
    w := find_way(s2_tags, p);
    if w = NUM_WAYS then
      to_miss(r, p);
    elsif s2_tags[w].state = LOADING then
      to_miss(r, p);
    else
      assert (tag[w].state = RESIDENT | tag[w].state = WRITING) & tag[w].page = p
        "request hit a way that is being taken";
      s3_way := w;
      if request[r].op != LOOKUP then
        if tag[w].state = WRITING then
          cover "update hits a page that is being written back" true;
        endif;
        tag[w].pin := tag[w].pin + 1;
        tag[w].dirty := true;
      endif;
    endif;

  case OP_ALLOCATE:
    p := s2.page;
    v := find_victim(s2_tags);
    if find_way(s2_tags, p) != NUM_WAYS then
      error "allocate for a page that is already present";
    elsif v = NUM_WAYS then
      cover "miss parked on the retry list" true;
      miss[p].state := MISS_PARKED;
    else
      if s2_tags[v].state = RESIDENT then
        cover "clean way evicted" true;
        assert flash_value(s2_tags[v].page) = spec[s2_tags[v].page]
          "clean page evicted while its flash copy is stale";
      endif;
      tag[v].state := LOADING;
      tag[v].page := p;
      tag[v].dirty := false;
      tag[v].pin := 0;
      miss[p].state := MISS_FENCE;
      miss[p].way := v;
      miss[p].fence := ring_count;
      if ring_count > 0 then
        cover "fill must wait for the ring head" true;
      endif;
      for x: requester_t do
        if request[x].state = LOOKUP_READ then
          request[x].fenced[v] := true;
        endif;
      endfor;
    endif;

  case OP_FILL_DONE:
    w := s2.way;
    p := s2.page;
    if tag[w].state != LOADING | tag[w].page != p | miss[p].state != MISS_FILLED_PIPE then
      error "fill done for a way that is not loading";
    endif;
    tag[w].state := RESIDENT;
    tag[w].pin := tag[w].pin + 1;
    miss[p].state := MISS_REPLAY;
    undefine miss[p].fence;
    undefine miss[p].data;

  case OP_WB_START:
    w := s2.way;
    p := s2.page;
    if tag[w].state = RESIDENT & tag[w].page = p & tag[w].dirty & tag[w].pin = 0 then
      c := 0;
      if directory_valid[p] then
        if directory[p] = 0 then
          c := 1;
        endif;
      endif;
      tag[w].state := WRITING;
      tag[w].dirty := false;
      writeback[p].stage := WB_READ;
      writeback[p].copy := c;
      newest_valid[p] := true;
      newest[p] := c;
    else
      writeback[p].stage := WB_IDLE;
      undefine writeback[p].way;
    endif;

  case OP_WB_CLEAN:
    w := s2.way;
    p := s2.page;
    if tag[w].state != WRITING | tag[w].page != p then
      error "write-back completion for a way that is not writing";
    endif;
    tag[w].state := RESIDENT;
    if tag[w].dirty then
      cover "page stays dirty after its write-back" true;
    endif;
    writeback[p].stage := WB_IDLE;
    undefine writeback[p].way;
    undefine writeback[p].copy;

  case OP_UNPIN:
    w := s2.way;
    assert tag[w].pin > 0 "pin count underflow";
    tag[w].pin := tag[w].pin - 1;
  else
  endswitch;
end;

-- One clock edge. Stage 1 reads the tag row in the cycle in which stage 2 writes it,
-- so the write is forwarded into the stage 2 register.
procedure tick(next: stage_t);
begin
  ring_retire();
  stage3();
  s3 := s2;
  stage2();
  s2 := s1;
  if s1.kind = EMPTY then
    undefine s2_tags;
  else
    s2_tags := tag;
  endif;
  s1 := next;
  if s3.kind = EMPTY then
    s3_way := NUM_WAYS;
  endif;
end;

startstate "reset"
begin
  for w: way_t do
    tag[w].state := INVALID;
    undefine tag[w].page;
    tag[w].dirty := false;
    tag[w].pin := 0;
    undefine dram[w];
    unpin_pending[w] := 0;
  endfor;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  undefine s2_tags;
  s3_way := NUM_WAYS;
  for r: requester_t do
    clear_request(r);
  endfor;
  undefine ring;
  undefine ring_returned;
  ring_count := 0;
  for p: page_t do
    clear_line(p);
    clear_miss(p);
    writeback[p].stage := WB_IDLE;
    undefine writeback[p].way;
    undefine writeback[p].copy;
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
    recorded[k] := false;
    released[k] := false;
  endfor;
  undefine read_allowed;
end;

-- CLOCK
-- Tag-state changes enter first, then replays, then new requests.
ruleset p: page_t do
  rule "clock, allocate"
    miss[p].state = MISS_ALLOCATE
  ==>
  var
    next: stage_t;
  begin
    clear_stage(next);
    next.kind := OP_ALLOCATE;
    next.page := p;
    miss[p].state := MISS_ALLOCATE_PIPE;
    tick(next);
  end;

  rule "clock, fill done"
    miss[p].state = MISS_FILLED
  ==>
  var
    next: stage_t;
  begin
    clear_stage(next);
    next.kind := OP_FILL_DONE;
    next.page := p;
    next.way := miss[p].way;
    miss[p].state := MISS_FILLED_PIPE;
    tick(next);
  end;

  rule "clock, write-back start"
    writeback[p].stage = WB_REQUESTED
  ==>
  var
    next: stage_t;
  begin
    clear_stage(next);
    next.kind := OP_WB_START;
    next.page := p;
    next.way := writeback[p].way;
    writeback[p].stage := WB_START_PIPE;
    tick(next);
  end;

  rule "clock, write-back clean"
    writeback[p].stage = WB_CLEAN
  ==>
  var
    next: stage_t;
  begin
    clear_stage(next);
    next.kind := OP_WB_CLEAN;
    next.page := p;
    next.way := writeback[p].way;
    writeback[p].stage := WB_CLEAN_PIPE;
    tick(next);
  end;
end;

ruleset w: way_t do
  rule "clock, unpin"
    unpin_pending[w] > 0
  ==>
  var
    next: stage_t;
  begin
    clear_stage(next);
    next.kind := OP_UNPIN;
    next.way := w;
    unpin_pending[w] := unpin_pending[w] - 1;
    tick(next);
  end;
end;

ruleset r: requester_t do
  rule "clock, request"
    admissible(r)
  ==>
  var
    next: stage_t;
  begin
    clear_stage(next);
    next.kind := OP_REQUEST;
    next.requester := r;
    next.page := request[r].page;
    request[r].state := IN_PIPE;
    request[r].replay := false;
    tick(next);
  end;
end;

rule "clock, bubble"
  clock_needed() & !tag_op_pending() & !exists r: requester_t do admissible(r) endexists
==>
var
  next: stage_t;
begin
  if new_request_pending() & ring_count + requests_in_pipe() = RING_SIZE then
    cover "request held back by a full ring" true;
  endif;
  clear_stage(next);
  tick(next);
end;

-- REQUESTERS
ruleset p: page_t do
  rule "host read"
    request[READER].state = IDLE
  ==>
  begin
    request[READER].state := READY;
    request[READER].op := LOOKUP;
    request[READER].page := p;
    for v: value_t do
      read_allowed[v] := false;
    endfor;
    read_allowed[spec[p]] := true;
  end;

  rule "host write"
    request[WRITER].state = IDLE & updates_issued < NUM_UPDATES
  ==>
  begin
    updates_issued := updates_issued + 1;
    request[WRITER].state := READY;
    request[WRITER].op := WRITE;
    request[WRITER].page := p;
    request[WRITER].index := updates_issued;
    request[WRITER].value := updates_issued;
  end;

  rule "host trim"
    request[WRITER].state = IDLE & updates_issued < NUM_UPDATES
  ==>
  begin
    updates_issued := updates_issued + 1;
    request[WRITER].state := READY;
    request[WRITER].op := TRIM;
    request[WRITER].page := p;
    request[WRITER].index := updates_issued;
    request[WRITER].value := UNMAPPED;
  end;
end;

ruleset k: update_index_t do
  rule "allocator swap"
    request[ALLOCATOR].state = IDLE & swap_pending[k]
  ==>
  begin
    request[ALLOCATOR].state := READY;
    request[ALLOCATOR].op := SWAP;
    request[ALLOCATOR].page := swap_page[k];
    request[ALLOCATOR].index := k;
    request[ALLOCATOR].expect := k;
    request[ALLOCATOR].value := NUM_UPDATES + k;
    swap_pending[k] := false;
    undefine swap_page[k];
  end;
end;

-- WRITE BUFFER
rule "send read-page-from-write-buffer"
  request[READER].state = DESCRIPTOR
==>
begin
  recorded[request[READER].index] := false;
  clear_request(READER);
end;

-- write-buffer release
rule "release write-buffer slot"
  request[ALLOCATOR].state = RELEASE_WAIT
  & request[ALLOCATOR].release_fence = 0
  & !recorded[request[ALLOCATOR].index]
==>
begin
  released[request[ALLOCATOR].index] := true;
  clear_request(ALLOCATOR);
end;

-- LINE TABLE WAKE-UP
ruleset r: requester_t do
  rule "line wait over"
    request[r].state = LINE_WAIT
    & (!line[request[r].page].valid
       | (request[r].op = LOOKUP & line[request[r].page].known))
  ==>
  begin
    request[r].state := READY;
    request[r].replay := true;
  end;
end;

-- DRAM
-- Reads and writes are served in any order, and read data returns later than it was read.
ruleset r: requester_t do
  rule "dram read"
    (request[r].state = LOOKUP_READ | request[r].state = UPDATE_READ) & !request[r].served
  ==>
  begin
    request[r].served := true;
    request[r].data := dram[request[r].way];
  end;

  rule "dram read data"
    (request[r].state = LOOKUP_READ | request[r].state = UPDATE_READ) & request[r].served
  ==>
  var
    v: value_t;
    p: page_t;
    w: way_t;
  begin
    v := request[r].data;
    p := request[r].page;
    w := request[r].way;
    ring_return(r);
    if request[r].fenced[w] then
      cover "lookup returns after its way was taken" true;
    endif;
    if request[r].state = LOOKUP_READ then
      complete_read(v);
      return;
    endif;
    assert v = line[p].old "update read an entry value other than the linearized one";
    if request[r].op = SWAP & v != request[r].expect then
      cover "swap loses to a newer update" true;
      clear_line(p);
      unpin_pending[w] := unpin_pending[w] + 1;
      complete_update(r);
    else
      if request[r].op = SWAP then
        cover "swap succeeds" true;
      endif;
      line[p].known := true;
      line[p].value := request[r].value;
      request[r].state := UPDATE_WRITE;
      undefine request[r].served;
      undefine request[r].data;
    endif;
  end;

  rule "dram write"
    request[r].state = UPDATE_WRITE
  ==>
  var
    p: page_t;
    w: way_t;
  begin
    p := request[r].page;
    w := request[r].way;
    dram[w] := line[p].value;
    clear_line(p);
    unpin_pending[w] := unpin_pending[w] + 1;
    complete_update(r);
  end;
end;

-- MISS HANDLING
ruleset p: page_t do
  rule "retry parked miss"
    miss[p].state = MISS_PARKED & find_victim(tag) != NUM_WAYS
  ==>
  begin
    miss[p].state := MISS_ALLOCATE;
  end;

  rule "gtd lookup and flash read"
    miss[p].state = MISS_FENCE & isundefined(miss[p].data)
  ==>
  begin
    miss[p].data := flash_value(p);
  end;

  -- fill fence
  rule "fill fence passed"
    miss[p].state = MISS_FENCE & miss[p].fence = 0 & !isundefined(miss[p].data)
  ==>
  begin
    miss[p].state := MISS_FILL;
  end;

  rule "dram fill write"
    miss[p].state = MISS_FILL
  ==>
  var
    w: way_t;
  begin
    w := miss[p].way;
    assert forall r: requester_t do request[r].state != LOOKUP_READ | !request[r].fenced[w] endforall
      "fill wrote the slot while a lookup issued before the way was taken was outstanding";
    dram[w] := miss[p].data;
    miss[p].state := MISS_FILLED;
  end;

  ruleset r: requester_t do
    rule "replay waiter"
      miss[p].state = MISS_REPLAY & miss[p].waiters[r]
    ==>
    begin
      if request[r].state != WAITING then
        error "replay of a request that is not waiting";
      endif;
      miss[p].waiters[r] := false;
      request[r].state := READY;
      request[r].replay := true;
    end;
  end;

  -- The fill pin is dropped behind the last replay, so no replay can miss again.
  rule "replay done"
    miss[p].state = MISS_REPLAY
    & forall r: requester_t do
        !miss[p].waiters[r] & !(request[r].state = READY & request[r].replay & request[r].page = p)
      endforall
  ==>
  begin
    unpin_pending[miss[p].way] := unpin_pending[miss[p].way] + 1;
    clear_miss(p);
  end;
end;

-- WRITE-BACK
-- Any dirty unpinned way may be picked, which covers misses, the dirty threshold and checkpoints.
ruleset w: way_t do
  rule "request write-back"
    tag[w].state = RESIDENT & tag[w].dirty & tag[w].pin = 0
    & writeback[tag[w].page].stage = WB_IDLE
  ==>
  begin
    writeback[tag[w].page].stage := WB_REQUESTED;
    writeback[tag[w].page].way := w;
  end;
end;

ruleset p: page_t do
  rule "dram write-back read"
    writeback[p].stage = WB_READ
  ==>
  begin
    flash[p][writeback[p].copy] := dram[writeback[p].way];
    writeback[p].stage := WB_PROGRAM;
  end;

  rule "map program done"
    writeback[p].stage = WB_PROGRAM
  ==>
  begin
    writeback[p].stage := WB_DIRECTORY;
  end;

  rule "gtd directory update"
    writeback[p].stage = WB_DIRECTORY
  ==>
  begin
    if directory_valid[p] then
      undefine flash[p][directory[p]];
    endif;
    directory_valid[p] := true;
    directory[p] := writeback[p].copy;
    writeback[p].stage := WB_CLEAN;
  end;
end;

-- INVARIANTS
invariant "one way per map page"
  forall a: way_t do forall b: way_t do
    a != b & tag[a].state != INVALID & tag[b].state != INVALID -> tag[a].page != tag[b].page
  endforall endforall;

invariant "clean resident page matches its flash copy"
  forall w: way_t do
    tag[w].state = RESIDENT & !tag[w].dirty
    -> dram[w] = flash_value(tag[w].page)
  endforall;

invariant "directory holds the newest copy when no write-back is in flight"
  forall p: page_t do
    writeback[p].stage = WB_IDLE | writeback[p].stage = WB_REQUESTED | writeback[p].stage = WB_START_PIPE
    -> directory_valid[p] = newest_valid[p]
       & (directory_valid[p] -> directory[p] = newest[p])
  endforall;

-- A request with nothing left to move it has been lost.
invariant "quiescent state has no pending request"
  (!clock_needed() & !tag_op_pending() & !new_request_pending()
   & forall p: page_t do
       (miss[p].state = MISS_FREE
        | miss[p].state = MISS_PARKED & find_victim(tag) = NUM_WAYS)
       & (writeback[p].stage = WB_IDLE)
     endforall
   & forall r: requester_t do
       request[r].state != LOOKUP_READ & request[r].state != UPDATE_READ
       & request[r].state != UPDATE_WRITE & request[r].state != LINE_WAIT
       & request[r].state != DESCRIPTOR & request[r].state != RELEASE_WAIT
     endforall)
  -> forall r: requester_t do
       request[r].state = IDLE
       | request[r].state = WAITING
         & exists w: way_t do
             tag[w].state = RESIDENT & tag[w].dirty & tag[w].pin = 0
           endexists
     endforall;

liveness "every request can complete"
  forall r: requester_t do request[r].state = IDLE endforall;
