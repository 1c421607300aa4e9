-- ordering protocol of one subchannel, two ports, two lines

const
  PORTS: 2;
  LINES: 2;
  IDS: 1;
  CLASSES: 2;
  ROB_SLOTS: 2;
  WRITE_TAGS: 2;
  READ_QUEUE: 2;
  WRITE_QUEUE: 2;
  PIPE_DEPTH: 3;
  REQUESTS: 3;
  SCRUBS: 1;
  PORT_CAP_RD: 2;
  PORT_CAP_WR: 2;

  -- design choices
  WM_HIGH: 2;
  WM_LOW: 0;
  AGE_CAP: true;
  URGENCY_PASSES: false;

  -- a line that lost the bytes of a write
  CORRUPT: REQUESTS + 1;

type
  port_t: 0..PORTS - 1;
  line_t: 0..LINES - 1;
  id_t: 0..IDS - 1;
  class_t: 0..CLASSES - 1;
  version_t: 0..CORRUPT;
  position_t: 1..REQUESTS;
  slot_t: 0..ROB_SLOTS - 1;
  slot_count_t: 0..ROB_SLOTS;
  tag_t: 0..WRITE_TAGS - 1;
  tag_count_t: 0..WRITE_TAGS;
  read_index_t: 0..READ_QUEUE - 1;
  write_index_t: 0..WRITE_QUEUE - 1;
  pipe_index_t: 0..PIPE_DEPTH - 1;

  read_state_t: enum { READ_FREE, READ_VOQ, READ_QUEUED, READ_ISSUED, READ_DONE };
  write_state_t: enum { WRITE_FREE, WRITE_VOQ, WRITE_MERGING, WRITE_DONE };
  write_kind_t: enum { KIND_FULL, KIND_PARTIAL, KIND_SCRUB };
  stage_t: enum { STAGE_READY, STAGE_MERGE_WAIT, STAGE_MERGE_ISSUED };
  pipe_kind_t: enum { PIPE_DEMAND, PIPE_MERGE, PIPE_SCRUB };
  scrub_state_t: enum { SCRUB_IDLE, SCRUB_READ, SCRUB_HELD, SCRUB_QUEUED };
  mode_t: enum { MODE_READ, MODE_WRITE };

  rob_t: record
    state: read_state_t;
    id: id_t;
    line: line_t;
    class: class_t;
    low: version_t;
    data: version_t;
  end;

  wtt_t: record
    state: write_state_t;
    line: line_t;
    partial: boolean;
    version: version_t;
    failed: boolean;
  end;

  port_state_t: record
    rob: array [slot_t] of rob_t;
    read_order: array [slot_t] of slot_t;
    read_count: slot_count_t;
    wtt: array [tag_t] of wtt_t;
    write_order: array [tag_t] of tag_t;
    write_count: tag_count_t;
    last_seen: array [id_t] of array [line_t] of version_t;
  end;

  read_entry_t: record
    port: port_t;
    slot: slot_t;
    line: line_t;
    class: class_t;
    waiting: boolean;
    dep: write_index_t;
  end;

  write_entry_t: record
    valid: boolean;
    kind: write_kind_t;
    port: port_t;
    tag: tag_t;
    line: line_t;
    version: version_t;
    stage: stage_t;
    base: version_t;
    urgent: boolean;
    older: array [write_index_t] of boolean;
  end;

  pipe_entry_t: record
    kind: pipe_kind_t;
    port: port_t;
    slot: slot_t;
    index: write_index_t;
    data: version_t;
  end;

var
  port: array [port_t] of port_state_t;
  read_queue: array [read_index_t] of read_entry_t;
  read_count: 0..READ_QUEUE;
  write_queue: array [write_index_t] of write_entry_t;
  pipe: array [pipe_index_t] of pipe_entry_t;
  pipe_count: 0..PIPE_DEPTH;
  mode: mode_t;
  scrub_state: scrub_state_t;
  scrub_line: line_t;
  scrub_data: version_t;
  scrub_hit: boolean;
  scrub_index: write_index_t;
  scrubs_left: 0..SCRUBS;
  requests_left: 0..REQUESTS;
  dram: array [line_t] of version_t;
  inserted: array [line_t] of 0..REQUESTS;
  dropped: array [line_t] of array [position_t] of boolean;
  visible: array [line_t] of version_t;

-- reference history

function live_before(l: line_t; v: version_t): version_t;
var k: version_t;
begin
  k := v;
  while k > 1 do
    k := k - 1;
    if !dropped[l][k] then
      return k;
    end;
  end;
  return 0;
end;

function last_live(l: line_t): version_t;
begin
  return live_before(l, inserted[l] + 1);
end;

-- port helpers

function read_head(p: port_t): slot_count_t;
begin
  for n: slot_t do
    if n < port[p].read_count then
      if port[p].rob[port[p].read_order[n]].state = READ_VOQ then
        return port[p].read_order[n];
      end;
    end;
  end;
  return ROB_SLOTS;
end;

function write_head(p: port_t): tag_count_t;
begin
  for n: tag_t do
    if n < port[p].write_count then
      if port[p].wtt[port[p].write_order[n]].state = WRITE_VOQ then
        return port[p].write_order[n];
      end;
    end;
  end;
  return WRITE_TAGS;
end;

function free_slot(p: port_t): slot_count_t;
begin
  for s: slot_t do
    if port[p].rob[s].state = READ_FREE then
      return s;
    end;
  end;
  return ROB_SLOTS;
end;

function free_tag(p: port_t): tag_count_t;
begin
  for t: tag_t do
    if port[p].wtt[t].state = WRITE_FREE then
      return t;
    end;
  end;
  return WRITE_TAGS;
end;

-- oldest undelivered read of an id, or ROB_SLOTS
function id_head(p: port_t; i: id_t): slot_count_t;
begin
  for n: slot_t do
    if n < port[p].read_count then
      if port[p].rob[port[p].read_order[n]].id = i then
        return port[p].read_order[n];
      end;
    end;
  end;
  return ROB_SLOTS;
end;

function outstanding(p: port_t; i: id_t; l: line_t): boolean;
begin
  for n: slot_t do
    if n < port[p].read_count then
      if port[p].rob[port[p].read_order[n]].id = i & port[p].rob[port[p].read_order[n]].line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure write_done(p: port_t; t: tag_t; failed: boolean);
begin
  if port[p].wtt[t].state != WRITE_MERGING then
    error "write completion for a write that is not merging";
  end;
  port[p].wtt[t].state := WRITE_DONE;
  port[p].wtt[t].failed := failed;
end;

-- scheduler helpers

function queued_writes(): 0..WRITE_QUEUE;
var n: 0..WRITE_QUEUE;
begin
  n := 0;
  for w: write_index_t do
    if write_queue[w].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function free_write_index(): 0..WRITE_QUEUE;
begin
  for w: write_index_t do
    if !write_queue[w].valid then
      return w;
    end;
  end;
  return WRITE_QUEUE;
end;

function port_reads(p: port_t): 0..READ_QUEUE;
var n: 0..READ_QUEUE;
begin
  n := 0;
  for r: read_index_t do
    if r < read_count & read_queue[r].port = p then
      n := n + 1;
    end;
  end;
  return n;
end;

function port_writes(p: port_t): 0..WRITE_QUEUE;
var n: 0..WRITE_QUEUE;
begin
  n := 0;
  for w: write_index_t do
    if write_queue[w].valid & write_queue[w].kind != KIND_SCRUB then
      if write_queue[w].port = p then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- rule 3 and rule 4: an older write to the line is still queued
function older_write_to_line(w: write_index_t): boolean;
begin
  return exists j: write_index_t do
    j != w & write_queue[j].valid & write_queue[w].older[j] & write_queue[j].line = write_queue[w].line
  end;
end;

-- rule 6: an older read to the line is still queued
function older_read_to_line(r: read_index_t): boolean;
begin
  return exists j: read_index_t do
    j < r & read_queue[j].line = read_queue[r].line
  end;
end;

function write_ready(w: write_index_t): boolean;
begin
  return write_queue[w].valid & write_queue[w].stage = STAGE_READY & !older_write_to_line(w)
         & (write_queue[w].kind != KIND_SCRUB | !scrub_hit);
end;

function any_write_ready(): boolean;
begin
  return exists w: write_index_t do write_ready(w) end;
end;

-- with URGENCY_PASSES, an urgent partial write waiting for its merge read
-- makes the older writes to its line urgent
function urgent(w: write_index_t): boolean;
begin
  return write_queue[w].urgent
    | (URGENCY_PASSES & exists j: write_index_t do
         j != w & write_queue[j].valid & write_queue[j].urgent & write_queue[j].stage = STAGE_MERGE_WAIT
         & write_queue[j].older[w] & write_queue[j].line = write_queue[w].line
       end);
end;

function urgent_ready(): boolean;
begin
  return exists w: write_index_t do
    write_queue[w].valid & write_queue[w].stage = STAGE_READY & urgent(w)
  end;
end;

function merge_pending(): boolean;
begin
  return exists w: write_index_t do
    write_queue[w].valid & write_queue[w].stage = STAGE_MERGE_WAIT
  end;
end;

-- an urgent partial write whose merge read may issue holds read mode
function merge_hold(): boolean;
begin
  return exists w: write_index_t do
    write_queue[w].valid & write_queue[w].urgent & write_queue[w].stage = STAGE_MERGE_WAIT
    & !older_write_to_line(w)
  end;
end;

function read_ready(): boolean;
begin
  return pipe_count < PIPE_DEPTH & (
    (exists r: read_index_t do r < read_count & !read_queue[r].waiting & !older_read_to_line(r) end)
    | (exists w: write_index_t do
         write_queue[w].valid & write_queue[w].stage = STAGE_MERGE_WAIT & !older_write_to_line(w)
       end)
    | (scrub_state = SCRUB_IDLE & scrubs_left > 0));
end;

function read_work(): boolean;
begin
  return read_count > 0 | merge_pending();
end;

procedure push_pipe(kind: pipe_kind_t; p: port_t; s: slot_t; w: write_index_t; data: version_t);
begin
  pipe[pipe_count].kind := kind;
  pipe[pipe_count].data := data;
  if kind = PIPE_DEMAND then
    pipe[pipe_count].port := p;
    pipe[pipe_count].slot := s;
  elsif kind = PIPE_MERGE then
    pipe[pipe_count].index := w;
  end;
  pipe_count := pipe_count + 1;
end;

procedure pop_pipe();
begin
  for n: pipe_index_t do
    if n + 1 < pipe_count then
      pipe[n] := pipe[n + 1];
    end;
  end;
  undefine pipe[pipe_count - 1];
  pipe_count := pipe_count - 1;
end;

procedure remove_read(r: read_index_t);
begin
  for n: read_index_t do
    if n >= r & n + 1 < read_count then
      read_queue[n] := read_queue[n + 1];
    end;
  end;
  undefine read_queue[read_count - 1];
  read_count := read_count - 1;
end;

procedure wake_readers(w: write_index_t);
begin
  for r: read_index_t do
    if r < read_count then
      if read_queue[r].waiting then
        if read_queue[r].dep = w then
          read_queue[r].waiting := false;
          undefine read_queue[r].dep;
        end;
      end;
    end;
  end;
end;

procedure free_write(w: write_index_t);
begin
  for j: write_index_t do
    if j != w & write_queue[j].valid then
      write_queue[j].older[w] := false;
    end;
  end;
  undefine write_queue[w];
  write_queue[w].valid := false;
end;

procedure place_write(w: write_index_t; kind: write_kind_t; l: line_t; v: version_t);
begin
  write_queue[w].valid := true;
  write_queue[w].kind := kind;
  write_queue[w].line := l;
  write_queue[w].version := v;
  write_queue[w].urgent := false;
  if kind = KIND_PARTIAL then
    write_queue[w].stage := STAGE_MERGE_WAIT;
  else
    write_queue[w].stage := STAGE_READY;
  end;
  for j: write_index_t do
    write_queue[w].older[j] := j != w & write_queue[j].valid;
  end;
end;

-- rule 7 bookkeeping
procedure note_port_write(l: line_t);
begin
  if scrub_state != SCRUB_IDLE then
    if scrub_line = l then
      scrub_hit := true;
    end;
  end;
end;

procedure scrub_idle();
begin
  scrub_state := SCRUB_IDLE;
  undefine scrub_line;
  undefine scrub_data;
  undefine scrub_hit;
  undefine scrub_index;
end;

function quiescent(): boolean;
begin
  return read_count = 0 & queued_writes() = 0 & pipe_count = 0 & scrub_state = SCRUB_IDLE
    & forall p: port_t do port[p].read_count = 0 & port[p].write_count = 0 end;
end;

procedure reset_round();
begin
  for p: port_t do
    for s: slot_t do
      undefine port[p].rob[s];
      port[p].rob[s].state := READ_FREE;
    end;
    for t: tag_t do
      undefine port[p].wtt[t];
      port[p].wtt[t].state := WRITE_FREE;
    end;
    undefine port[p].read_order;
    undefine port[p].write_order;
    undefine port[p].last_seen;
    port[p].read_count := 0;
    port[p].write_count := 0;
  end;
  undefine read_queue;
  read_count := 0;
  for w: write_index_t do
    undefine write_queue[w];
    write_queue[w].valid := false;
  end;
  undefine pipe;
  pipe_count := 0;
  mode := MODE_READ;
  scrub_idle();
  scrubs_left := SCRUBS;
  requests_left := REQUESTS;
  for l: line_t do
    dram[l] := 0;
    inserted[l] := 0;
    visible[l] := 0;
    for k: position_t do
      dropped[l][k] := false;
    end;
  end;
end;

startstate "reset"
begin
  reset_round();
end;

-- ports

ruleset p: port_t; l: line_t; i: id_t; c: class_t do
  rule "ar"
    requests_left > 0 & port[p].read_count < ROB_SLOTS
  ==>
  var s: slot_t;
  begin
    s := free_slot(p);
    port[p].rob[s].state := READ_VOQ;
    port[p].rob[s].id := i;
    port[p].rob[s].line := l;
    port[p].rob[s].class := c;
    port[p].rob[s].low := visible[l];
    port[p].read_order[port[p].read_count] := s;
    port[p].read_count := port[p].read_count + 1;
    requests_left := requests_left - 1;
  end;
end;

ruleset p: port_t; l: line_t; partial: boolean do
  rule "aw"
    requests_left > 0 & port[p].write_count < WRITE_TAGS
  ==>
  var t: tag_t;
  begin
    t := free_tag(p);
    port[p].wtt[t].state := WRITE_VOQ;
    port[p].wtt[t].line := l;
    port[p].wtt[t].partial := partial;
    port[p].write_order[port[p].write_count] := t;
    port[p].write_count := port[p].write_count + 1;
    requests_left := requests_left - 1;
  end;
end;

-- reads of one id leave in ar order, others in any order
ruleset p: port_t; i: id_t do
  rule "r"
    id_head(p, i) < ROB_SLOTS & port[p].rob[id_head(p, i)].state = READ_DONE
  ==>
  var s: slot_t;
      l: line_t;
      data: version_t;
      found: boolean;
  begin
    s := id_head(p, i);
    l := port[p].rob[s].line;
    data := port[p].rob[s].data;
    if data = CORRUPT then
      error "read returned a line that lost the bytes of a write";
    end;
    if data < port[p].rob[s].low then
      error "read returned data older than a write whose B came before its AR";
    end;
    if data > inserted[l] then
      error "read returned data of a write not yet inserted";
    end;
    if data > 0 then
      if dropped[l][data] then
        error "read returned the data of a dropped write";
      end;
    end;
    if !isundefined(port[p].last_seen[i][l]) then
      if data < port[p].last_seen[i][l] then
        error "two reads of one id and line returned new data and then older data";
      end;
    end;

    found := false;
    for n: slot_t do
      if n < port[p].read_count then
        if port[p].read_order[n] = s then
          found := true;
        end;
        if found & n + 1 < port[p].read_count then
          port[p].read_order[n] := port[p].read_order[n + 1];
        end;
      end;
    end;
    undefine port[p].read_order[port[p].read_count - 1];
    port[p].read_count := port[p].read_count - 1;
    undefine port[p].rob[s];
    port[p].rob[s].state := READ_FREE;

    if outstanding(p, i, l) then
      port[p].last_seen[i][l] := data;
    else
      undefine port[p].last_seen[i][l];
    end;
  end;
end;

-- b responses leave in aw order
ruleset p: port_t do
  rule "b"
    port[p].write_count > 0 & port[p].wtt[port[p].write_order[0]].state = WRITE_DONE
  ==>
  var t: tag_t;
  begin
    t := port[p].write_order[0];
    if !port[p].wtt[t].failed then
      if visible[port[p].wtt[t].line] < port[p].wtt[t].version then
        visible[port[p].wtt[t].line] := port[p].wtt[t].version;
      end;
    end;
    for n: tag_t do
      if n + 1 < port[p].write_count then
        port[p].write_order[n] := port[p].write_order[n + 1];
      end;
    end;
    undefine port[p].write_order[port[p].write_count - 1];
    port[p].write_count := port[p].write_count - 1;
    undefine port[p].wtt[t];
    port[p].wtt[t].state := WRITE_FREE;
  end;
end;

-- insertion

ruleset p: port_t do
  rule "insert read"
    read_head(p) < ROB_SLOTS & read_count < READ_QUEUE & port_reads(p) < PORT_CAP_RD
  ==>
  var s: slot_t;
      l: line_t;
      c: class_t;
      r: read_index_t;
  begin
    s := read_head(p);
    l := port[p].rob[s].line;
    c := port[p].rob[s].class;
    r := read_count;
    read_queue[r].port := p;
    read_queue[r].slot := s;
    read_queue[r].line := l;
    read_queue[r].class := c;
    read_queue[r].waiting := false;

    -- rule 2: wait for the youngest matching write
    for w: write_index_t do
      if write_queue[w].valid then
        if write_queue[w].line = l then
          if !read_queue[r].waiting then
            read_queue[r].dep := w;
            read_queue[r].waiting := true;
          elsif write_queue[w].older[read_queue[r].dep] then
            read_queue[r].dep := w;
          end;
        end;
      end;
    end;
    if read_queue[r].waiting then
      write_queue[read_queue[r].dep].urgent := true;
    end;

    -- rule 6: an older read of the line takes the higher class
    for j: read_index_t do
      if j < r then
        if read_queue[j].line = l & read_queue[j].class < c then
          read_queue[j].class := c;
        end;
      end;
    end;

    read_count := read_count + 1;
    port[p].rob[s].state := READ_QUEUED;
  end;
end;

ruleset p: port_t do
  rule "insert write"
    write_head(p) < WRITE_TAGS & free_write_index() < WRITE_QUEUE & port_writes(p) < PORT_CAP_WR
  ==>
  var t: tag_t;
      w: write_index_t;
      l: line_t;
  begin
    t := write_head(p);
    w := free_write_index();
    l := port[p].wtt[t].line;
    inserted[l] := inserted[l] + 1;
    if port[p].wtt[t].partial then
      place_write(w, KIND_PARTIAL, l, inserted[l]);
      port[p].wtt[t].state := WRITE_MERGING;
    else
      place_write(w, KIND_FULL, l, inserted[l]);
      port[p].wtt[t].state := WRITE_DONE;
      port[p].wtt[t].failed := false;
    end;
    write_queue[w].port := p;
    write_queue[w].tag := t;
    port[p].wtt[t].version := inserted[l];
  end;
end;

-- read mode commands

ruleset r: read_index_t do
  rule "issue read"
    mode = MODE_READ & r < read_count & !read_queue[r].waiting & !older_read_to_line(r)
    & pipe_count < PIPE_DEPTH
  ==>
  var p: port_t;
      s: slot_t;
  begin
    p := read_queue[r].port;
    s := read_queue[r].slot;
    push_pipe(PIPE_DEMAND, p, s, 0, dram[read_queue[r].line]);
    port[p].rob[s].state := READ_ISSUED;
    remove_read(r);
  end;
end;

ruleset w: write_index_t do
  rule "issue merge read"
    mode = MODE_READ & write_queue[w].valid & write_queue[w].stage = STAGE_MERGE_WAIT
    & !older_write_to_line(w) & pipe_count < PIPE_DEPTH
  ==>
  begin
    push_pipe(PIPE_MERGE, 0, 0, w, dram[write_queue[w].line]);
    write_queue[w].stage := STAGE_MERGE_ISSUED;
  end;
end;

ruleset l: line_t do
  rule "issue scrub read"
    mode = MODE_READ & scrub_state = SCRUB_IDLE & scrubs_left > 0 & pipe_count < PIPE_DEPTH
  ==>
  begin
    push_pipe(PIPE_SCRUB, 0, 0, 0, dram[l]);
    scrub_state := SCRUB_READ;
    scrub_line := l;
    scrub_hit := false;
    scrubs_left := scrubs_left - 1;
  end;
end;

-- returns come back in issue order, merge and scrub reads may be uncorrectable

ruleset uncorrectable: boolean do
  rule "read return"
    pipe_count > 0 & (!uncorrectable | pipe[0].kind != PIPE_DEMAND)
  ==>
  var e: pipe_entry_t;
  begin
    e := pipe[0];
    pop_pipe();
    switch e.kind
    case PIPE_DEMAND:
      if port[e.port].rob[e.slot].state != READ_ISSUED then
        error "read return for a slot with no issued read";
      end;
      port[e.port].rob[e.slot].state := READ_DONE;
      port[e.port].rob[e.slot].data := e.data;
    case PIPE_MERGE:
      if !write_queue[e.index].valid then
        error "merge return for a free write queue entry";
      end;
      if write_queue[e.index].stage != STAGE_MERGE_ISSUED then
        error "merge return for a write with no merge read issued";
      end;
      if uncorrectable then
        dropped[write_queue[e.index].line][write_queue[e.index].version] := true;
        write_done(write_queue[e.index].port, write_queue[e.index].tag, true);
        wake_readers(e.index);
        free_write(e.index);
      else
        write_queue[e.index].stage := STAGE_READY;
        write_queue[e.index].base := e.data;
      end;
    case PIPE_SCRUB:
      if scrub_state != SCRUB_READ then
        error "scrub return with no scrub read issued";
      end;
      if uncorrectable then
        scrub_idle();
      else
        scrub_state := SCRUB_HELD;
        scrub_data := e.data;
      end;
    end;
  end;
end;

-- write mode commands

ruleset w: write_index_t do
  rule "issue write"
    mode = MODE_WRITE & write_ready(w)
  ==>
  var l: line_t;
  begin
    l := write_queue[w].line;
    switch write_queue[w].kind
    case KIND_FULL:
      if dram[l] != CORRUPT & dram[l] >= write_queue[w].version then
        error "writes to one line took effect out of insertion order";
      end;
      dram[l] := write_queue[w].version;
      note_port_write(l);
    case KIND_PARTIAL:
      if dram[l] != CORRUPT & dram[l] >= write_queue[w].version then
        error "writes to one line took effect out of insertion order";
      end;
      if write_queue[w].base = live_before(l, write_queue[w].version) then
        dram[l] := write_queue[w].version;
      else
        dram[l] := CORRUPT;
      end;
      note_port_write(l);
      write_done(write_queue[w].port, write_queue[w].tag, false);
    case KIND_SCRUB:
      dram[l] := write_queue[w].version;
      scrub_idle();
    end;
    wake_readers(w);
    free_write(w);
  end;
end;

-- scrub write-back

rule "queue scrub write-back"
  scrub_state = SCRUB_HELD & !scrub_hit & free_write_index() < WRITE_QUEUE
==>
var w: write_index_t;
begin
  w := free_write_index();
  place_write(w, KIND_SCRUB, scrub_line, scrub_data);
  scrub_index := w;
  scrub_state := SCRUB_QUEUED;
end;

rule "drop scrub write-back"
  (scrub_state = SCRUB_HELD | scrub_state = SCRUB_QUEUED) & scrub_hit
==>
begin
  if scrub_state = SCRUB_QUEUED then
    wake_readers(scrub_index);
    free_write(scrub_index);
  end;
  scrub_idle();
end;

-- write mode
-- a switch is taken only when the new mode has a command to issue, so a state
-- with no enabled rule is a deadlock and no liveness search is needed

rule "start write mode"
  mode = MODE_READ & any_write_ready()
  & (AGE_CAP | (!merge_hold() & (queued_writes() >= WM_HIGH | read_count = 0 | urgent_ready())))
==>
begin
  mode := MODE_WRITE;
end;

rule "end write mode"
  mode = MODE_WRITE & read_ready()
  & (queued_writes() <= WM_LOW | (read_work() & !any_write_ready()) | merge_hold()
     | (AGE_CAP & read_count > 0))
==>
begin
  mode := MODE_READ;
end;

-- end of a round

rule "round complete"
  requests_left = 0 & quiescent()
==>
begin
  for l: line_t do
    if dram[l] != last_live(l) then
      error "a line does not hold its last write after every request completed";
    end;
  end;
  reset_round();
end;

-- invariants

invariant "a waiting read depends on a queued write to its line"
  forall r: read_index_t do
    (r < read_count & read_queue[r].waiting) ->
      (write_queue[read_queue[r].dep].valid & write_queue[read_queue[r].dep].line = read_queue[r].line)
  end;

invariant "an older read of a line has at least the class of a younger one"
  forall r: read_index_t do forall j: read_index_t do
    (j < r & r < read_count & read_queue[j].line = read_queue[r].line) ->
      read_queue[j].class >= read_queue[r].class
  end end;
