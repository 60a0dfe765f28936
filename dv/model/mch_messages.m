-- Same-line ordering of the read and write queues, one line, message level

const
  READ_ENTRIES: 2;
  HOST_WRITE_ENTRIES: 2;
  REQUESTS: 4;
  FIFO_DEPTH: 6;

  -- Rules the checking changed. Set either to true to get its counterexample.
  MATCH_RETIRED_WRITES: false;
  WRITE_WAITS_FOR_READ_ISSUE: false;

type
  ReadIndex: 0..READ_ENTRIES-1;
  WriteIndex: 0..HOST_WRITE_ENTRIES;
  Byte: 0..1;
  Data: 0..REQUESTS;
  Sequence: 1..REQUESTS;
  Line: array [Byte] of Data;

  ReadState: enum { R_FREE, R_DRAM, R_DRAM_ISSUED, R_FORWARD, R_FORWARD_SENT };
  WriteState: enum { W_FREE, W_QUEUED, W_WR_ISSUED, W_WR_RETIRED };
  MergeState: enum { M_FULL, M_WAIT_SOURCE, M_MERGE_SENT, M_MRD, M_MRD_ISSUED, M_MRD_DATA };
  WriteKind: enum { FULL, PARTIAL, SCRUB };
  Command: enum { C_RD, C_MRD, C_WR };

  ReadEntry: record
    state: ReadState;
    seq: Sequence;
    expect: Line;
    source: WriteIndex;
    source_seq: Sequence;
  end;

  WriteEntry: record
    state: WriteState;
    kind: WriteKind;
    merge: MergeState;
    seq: Sequence;
    mask: Byte;
    line: Line;
    expect: Line;
    old: Line;
    source: WriteIndex;
    source_seq: Sequence;
    predecessor: WriteIndex;
    count: 0..REQUESTS;
    wait_read: array [ReadIndex] of boolean;
  end;

  FifoEntry: record
    command: Command;
    index: WriteIndex;
    executed: boolean;
    data: Line;
  end;

var
  arrived: 0..REQUESTS;
  scrub_used: boolean;
  reference: Line;
  dram: Line;
  rq: array [ReadIndex] of ReadEntry;
  wq: array [WriteIndex] of WriteEntry;
  fifo: array [0..FIFO_DEPTH-1] of FifoEntry;
  fifo_count: 0..FIFO_DEPTH;

-- Helpers

function youngest_host_write(): WriteIndex;
var best: WriteIndex;
var found: boolean;
begin
  found := false;
  best := 0;
  for w: WriteIndex do
    if w != HOST_WRITE_ENTRIES & wq[w].state != W_FREE then
      if !found | wq[w].seq > wq[best].seq then
        best := w;
        found := true;
      endif;
    endif;
  endfor;
  return best;
end;

function host_write_queued(): boolean;
begin
  return exists w: WriteIndex do w != HOST_WRITE_ENTRIES & wq[w].state != W_FREE endexists;
end;

-- The write that a new read or partial write matches, if any
function has_match(): boolean;
var w: WriteIndex;
begin
  if !host_write_queued() then
    return false;
  endif;
  w := youngest_host_write();
  return MATCH_RETIRED_WRITES | wq[w].state != W_WR_RETIRED;
end;

function read_in_dram(r: ReadIndex): boolean;
begin
  return rq[r].state = R_DRAM | (rq[r].state = R_DRAM_ISSUED & !WRITE_WAITS_FOR_READ_ISSUE);
end;

function next_seq(): Sequence;
begin
  return arrived + 1;
end;

procedure push(c: Command; i: WriteIndex);
begin
  assert fifo_count < FIFO_DEPTH "replay FIFO overflow";
  fifo[fifo_count].command := c;
  fifo[fifo_count].index := i;
  fifo[fifo_count].executed := false;
  undefine fifo[fifo_count].data;
  fifo_count := fifo_count + 1;
end;

procedure free_read(r: ReadIndex);
begin
  undefine rq[r];
  rq[r].state := R_FREE;
end;

procedure clear_predecessor(p: WriteIndex);
begin
  for w: WriteIndex do
    if wq[w].state != W_FREE & !isundefined(wq[w].predecessor) then
      if wq[w].predecessor = p then
        undefine wq[w].predecessor;
      endif;
    endif;
  endfor;
end;

procedure free_write(w: WriteIndex);
begin
  clear_predecessor(w);
  undefine wq[w];
  wq[w].state := W_FREE;
end;

procedure clear_read_waits(r: ReadIndex);
begin
  for w: WriteIndex do
    if wq[w].state != W_FREE then
      wq[w].wait_read[r] := false;
    endif;
  endfor;
end;

procedure insert_write(w: WriteIndex; kind: WriteKind; mask: Byte);
var tail: WriteIndex;
var matched: boolean;
begin
  matched := has_match();
  tail := youngest_host_write();

  -- A host write cancels a scrub whose RD has not issued
  if wq[HOST_WRITE_ENTRIES].state != W_FREE & wq[HOST_WRITE_ENTRIES].merge = M_MRD then
    free_write(HOST_WRITE_ENTRIES);
  endif;

  wq[w].state := W_QUEUED;
  wq[w].kind := kind;
  wq[w].seq := next_seq();
  wq[w].count := 0;
  for r: ReadIndex do
    wq[w].wait_read[r] := read_in_dram(r);
  endfor;

  if matched then
    wq[w].predecessor := tail;
  elsif wq[HOST_WRITE_ENTRIES].state = W_QUEUED then
    wq[w].predecessor := HOST_WRITE_ENTRIES;
  endif;

  if kind = FULL then
    wq[w].merge := M_FULL;
    wq[w].line[0] := wq[w].seq;
    wq[w].line[1] := wq[w].seq;
    reference[0] := wq[w].seq;
    reference[1] := wq[w].seq;
  else
    wq[w].mask := mask;
    reference[mask] := wq[w].seq;
    if matched then
      wq[w].merge := M_WAIT_SOURCE;
      wq[w].source := tail;
      wq[w].source_seq := wq[tail].seq;
      wq[tail].count := wq[tail].count + 1;
    else
      wq[w].merge := M_MRD;
    endif;
  endif;
  wq[w].expect := reference;
  arrived := arrived + 1;
end;

procedure merge_into(w: WriteIndex; old: Line);
begin
  wq[w].line := old;
  wq[w].line[wq[w].mask] := wq[w].seq;
  assert wq[w].line = wq[w].expect "merge lost bytes";
  wq[w].merge := M_FULL;
end;

function predecessor_clear(w: WriteIndex): boolean;
begin
  return isundefined(wq[w].predecessor);
end;

function reads_clear(w: WriteIndex): boolean;
begin
  return forall r: ReadIndex do !wq[w].wait_read[r] endforall;
end;

function run_done(): boolean;
begin
  return arrived = REQUESTS & fifo_count = 0
         & (forall r: ReadIndex do rq[r].state = R_FREE endforall)
         & (forall w: WriteIndex do wq[w].state = W_FREE endforall);
end;

function dependents(w: WriteIndex): 0..REQUESTS;
var n: 0..REQUESTS;
begin
  n := 0;
  for r: ReadIndex do
    if (rq[r].state = R_FORWARD | rq[r].state = R_FORWARD_SENT) & rq[r].source = w then
      n := n + 1;
    endif;
  endfor;
  for v: WriteIndex do
    if wq[v].state != W_FREE & (wq[v].merge = M_WAIT_SOURCE | wq[v].merge = M_MERGE_SENT) then
      if wq[v].source = w then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

-- Requests

ruleset r: ReadIndex do
  rule "host read"
    arrived < REQUESTS & rq[r].state = R_FREE
  ==>
  var tail: WriteIndex;
  begin
    rq[r].seq := next_seq();
    rq[r].expect := reference;
    if has_match() then
      tail := youngest_host_write();
      rq[r].state := R_FORWARD;
      rq[r].source := tail;
      rq[r].source_seq := wq[tail].seq;
      wq[tail].count := wq[tail].count + 1;
    else
      rq[r].state := R_DRAM;
    endif;
    arrived := arrived + 1;
  end;
end;

ruleset w: 0..HOST_WRITE_ENTRIES-1 do
  rule "host full write"
    arrived < REQUESTS & wq[w].state = W_FREE
  ==>
  begin
    insert_write(w, FULL, 0);
  end;

  ruleset b: Byte do
    rule "host partial write"
      arrived < REQUESTS & wq[w].state = W_FREE
    ==>
    begin
      insert_write(w, PARTIAL, b);
    end;
  end;
end;

-- The scrub reads the line and may write back what it read
rule "scrub insert"
  !scrub_used & wq[HOST_WRITE_ENTRIES].state = W_FREE
==>
var s: WriteIndex;
begin
  s := HOST_WRITE_ENTRIES;
  scrub_used := true;
  if !has_match() then
    wq[s].state := W_QUEUED;
    wq[s].kind := SCRUB;
    wq[s].merge := M_MRD;
    wq[s].count := 0;
    for r: ReadIndex do
      wq[s].wait_read[r] := read_in_dram(r);
    endfor;
  endif;
end;

-- Scheduler

ruleset r: ReadIndex do
  rule "issue RD"
    rq[r].state = R_DRAM & fifo_count < FIFO_DEPTH
  ==>
  begin
    rq[r].state := R_DRAM_ISSUED;
    push(C_RD, r);
    if WRITE_WAITS_FOR_READ_ISSUE then
      clear_read_waits(r);
    endif;
  end;
end;

ruleset w: WriteIndex do
  rule "issue merge RD"
    wq[w].state = W_QUEUED & wq[w].merge = M_MRD & predecessor_clear(w)
    & fifo_count < FIFO_DEPTH
  ==>
  begin
    wq[w].merge := M_MRD_ISSUED;
    push(C_MRD, w);
  end;

  rule "issue WR"
    wq[w].state = W_QUEUED & wq[w].merge = M_FULL & predecessor_clear(w)
    & reads_clear(w) & fifo_count < FIFO_DEPTH
  ==>
  begin
    wq[w].state := W_WR_ISSUED;
    push(C_WR, w);
    clear_predecessor(w);
  end;
end;

-- Forwarding and merging

ruleset r: ReadIndex do
  rule "forward accepted"
    rq[r].state = R_FORWARD & wq[rq[r].source].merge = M_FULL
  ==>
  begin
    rq[r].state := R_FORWARD_SENT;
  end;

  rule "forward done"
    rq[r].state = R_FORWARD_SENT
  ==>
  var s: WriteIndex;
  begin
    s := rq[r].source;
    assert wq[s].state != W_FREE & wq[s].seq = rq[r].source_seq "forward source reused";
    assert wq[s].line = rq[r].expect "read returned wrong data";
    wq[s].count := wq[s].count - 1;
    free_read(r);
  end;
end;

ruleset w: WriteIndex do
  rule "merge request accepted"
    wq[w].state = W_QUEUED & wq[w].merge = M_WAIT_SOURCE
    & wq[wq[w].source].merge = M_FULL
  ==>
  begin
    wq[w].merge := M_MERGE_SENT;
  end;

  rule "merge done from buffer"
    wq[w].state = W_QUEUED & wq[w].merge = M_MERGE_SENT
  ==>
  var s: WriteIndex;
  begin
    s := wq[w].source;
    assert wq[s].state != W_FREE & wq[s].seq = wq[w].source_seq "merge source reused";
    merge_into(w, wq[s].line);
    wq[s].count := wq[s].count - 1;
    undefine wq[w].source;
    undefine wq[w].source_seq;
  end;

  rule "merge done from DRAM"
    wq[w].state = W_QUEUED & wq[w].merge = M_MRD_DATA & wq[w].kind = PARTIAL
  ==>
  begin
    merge_into(w, wq[w].old);
    undefine wq[w].old;
  end;

  rule "release write"
    wq[w].state = W_WR_RETIRED & wq[w].count = 0
  ==>
  begin
    free_write(w);
  end;
end;

rule "scrub finds clean line"
  wq[HOST_WRITE_ENTRIES].state = W_QUEUED & wq[HOST_WRITE_ENTRIES].merge = M_MRD_DATA
==>
begin
  free_write(HOST_WRITE_ENTRIES);
end;

rule "scrub writes back"
  wq[HOST_WRITE_ENTRIES].state = W_QUEUED & wq[HOST_WRITE_ENTRIES].merge = M_MRD_DATA
==>
begin
  wq[HOST_WRITE_ENTRIES].line := wq[HOST_WRITE_ENTRIES].old;
  undefine wq[HOST_WRITE_ENTRIES].old;
  wq[HOST_WRITE_ENTRIES].merge := M_FULL;
end;

-- PHY with its replay window

rule "DRAM executes next command"
  fifo_count > 0 & exists i: 0..FIFO_DEPTH-1 do i < fifo_count & !fifo[i].executed endexists
==>
var i: 0..FIFO_DEPTH;
begin
  i := 0;
  while fifo[i].executed do
    i := i + 1;
  endwhile;
  if fifo[i].command = C_WR then
    dram := wq[fifo[i].index].line;
  else
    fifo[i].data := dram;
  endif;
  fifo[i].executed := true;
end;

rule "retire oldest command"
  fifo_count > 0 & fifo[0].executed
==>
var c: Command;
var i: WriteIndex;
var data: Line;
begin
  c := fifo[0].command;
  i := fifo[0].index;
  data := fifo[0].data;
  for k: 0..FIFO_DEPTH-2 do
    fifo[k] := fifo[k + 1];
  endfor;
  undefine fifo[FIFO_DEPTH-1];
  fifo_count := fifo_count - 1;

  switch c
  case C_RD:
    if rq[i].state != R_DRAM_ISSUED then
      error "RD retire for a read that did not issue";
    endif;
    assert data = rq[i].expect "read returned wrong data";
    if !WRITE_WAITS_FOR_READ_ISSUE then
      clear_read_waits(i);
    endif;
    free_read(i);
  case C_MRD:
    if wq[i].merge != M_MRD_ISSUED then
      error "merge RD retire for an entry not waiting for it";
    endif;
    wq[i].old := data;
    wq[i].merge := M_MRD_DATA;
  case C_WR:
    if wq[i].state != W_WR_ISSUED then
      error "WR retire for an entry that did not issue";
    endif;
    wq[i].state := W_WR_RETIRED;
  endswitch;
end;

-- Commands that the DRAM had executed stay executed, and every unretired
-- command runs again in order.
rule "parity alert"
  fifo_count > 0 & exists i: 0..FIFO_DEPTH-1 do i < fifo_count & fifo[i].executed endexists
==>
begin
  for i: 0..FIFO_DEPTH-1 do
    if i < fifo_count then
      fifo[i].executed := false;
      undefine fifo[i].data;
    endif;
  endfor;
end;

rule "run complete"
  run_done()
==>
begin
  assert dram = reference "DRAM differs from the last write";
  arrived := 0;
  scrub_used := false;
  reference[0] := 0;
  reference[1] := 0;
  dram := reference;
end;

startstate
begin
  arrived := 0;
  scrub_used := false;
  reference[0] := 0;
  reference[1] := 0;
  dram := reference;
  for r: ReadIndex do
    undefine rq[r];
    rq[r].state := R_FREE;
  endfor;
  for w: WriteIndex do
    undefine wq[w];
    wq[w].state := W_FREE;
  endfor;
  undefine fifo;
  fifo_count := 0;
end;

-- Properties

invariant "count matches the requests that rely on a write"
  forall w: WriteIndex do
    wq[w].state = W_FREE | wq[w].count = dependents(w)
  endforall;

invariant "no entry reused while a forward counts on it"
  forall r: ReadIndex do
    (rq[r].state != R_FORWARD & rq[r].state != R_FORWARD_SENT)
    | (wq[rq[r].source].state != W_FREE & wq[rq[r].source].seq = rq[r].source_seq)
  endforall;

liveness "every run can finish"
  arrived = 0;
