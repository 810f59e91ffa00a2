-- Resolver drain rule: commit, retire, drain and reuse of the old array, two pipes.
--
-- One next hop, two bucket arrays of one bucket each (A and B) and two paths.
-- Each pipe has its own replica with a write queue, and its frames read the
-- NH entry, then the bucket, then the path, in order, a step at a time. The
-- engine takes software's commands from a script chosen at the start, sends
-- every write to both queues, commits once every earlier write has landed,
-- takes the boundary at the next number to be bound, passes it when both
-- pipes have completed the path read of every frame below it, and reports
-- RETIRED once the retire write has landed in both replicas and the boundary
-- has passed, also for an empty commit. Software reuses an array or a path
-- only after RETIRED. Each frame checks its destination at its path read.
-- Sequence numbers count modulo 16, more than twice the frames of a run.

const
  SEQ_MOD: 16;
  PIPE_DEPTH: 2;
  QUEUE_DEPTH: 2;
  FRAME_BUDGET: 6;
  SCRIPT_LEN: 6;

  -- Broken variants, each of which the model must catch
  DRAIN_AT_NH_READ: false;     -- boundary passed at the NH read, as the engine takes it
  EMPTY_RETIRES_AT_ONCE: false; -- an empty commit retires without waiting for the drain
  COMMIT_SKIPS_WRITES: false;  -- a commit does not wait for earlier plain writes

  -- Destinations
  NO_DEST: 0;
  DEST_X: 1;                   -- path 0, the old path
  DEST_Y: 2;                   -- path 1, the new path
  DEST_Z: 3;                   -- path 0 once reused

type
  seq_t: 0..SEQ_MOD-1;
  bit_t: 0..1;
  pipe_t: 0..1;
  array_t: 0..1;               -- bucket array A or B
  path_t: 0..1;
  dest_t: 0..3;
  slot_pos_t: 0..PIPE_DEPTH-1;
  count_t: 0..PIPE_DEPTH;
  queue_pos_t: 0..QUEUE_DEPTH-1;
  queue_count_t: 0..QUEUE_DEPTH;
  pc_t: 0..SCRIPT_LEN;
  script_t: 0..2;

  step_t: enum { S_BUCKET_B, S_PATH_Y, S_STAGE_B, S_COMMIT, S_WAIT_RETIRED, S_REUSE_PATH0,
                 S_REUSE_ARRAY_A, S_REPAIR_A, S_END };

  write_kind_t: enum { W_CTRL, W_SLOT, W_BUCKET, W_PATH };

  ctrl_t: record
    live: boolean;
    tag: bit_t;
    pend: boolean;
    sel: bit_t;
  end;

  write_t: record
    kind: write_kind_t;
    ctrl: ctrl_t;
    slot_num: bit_t;
    slot: array_t;
    bucket: array_t;
    path: path_t;
    dest: dest_t;
  end;

  stage_t: enum { F_NH, F_BUCKET, F_PATH };

  frame_t: record
    seq: seq_t;
    epoch: bit_t;
    after_flip: boolean;       -- bound after the commit flipped the tag
    stage: stage_t;
    slot: array_t;
    path: path_t;
  end;

  replica_t: record
    ctrl: ctrl_t;
    slot: array [bit_t] of array_t;
    bucket: array [array_t] of path_t;
    path: array [path_t] of dest_t;
    queue_count: queue_count_t;
    queue: array [queue_pos_t] of write_t;
    frame_count: count_t;
    frames: array [slot_pos_t] of frame_t;
    rd_next: seq_t;            -- every frame of this parity below it has read its path
    nh_next: seq_t;            -- the same at the NH read
  end;

  commit_t: enum { C_IDLE, C_WAIT_PASS, C_RETIRE, C_RETIRED };

var
  script: script_t;
  pc: pc_t;
  ctag: bit_t;
  shadow: ctrl_t;
  staged: boolean;             -- the open transaction holds the entry
  commit_state: commit_t;
  committed_staged: boolean;   -- the committed transaction held the entry
  boundary: seq_t;
  flipped: boolean;
  reused: boolean;             -- path 0 carries Z
  seq_next: seq_t;
  frames_left: 0..FRAME_BUDGET;
  rep: array [pipe_t] of replica_t;

-- SCRIPTS
-- 0: make before break. Fill array B and path 1, stage the entry to B,
--    commit, wait for RETIRED, then reuse path 0 and array A.
-- 1: in-place repair. Point bucket A at path 1, commit an empty transaction,
--    wait for RETIRED, then reuse path 0.
-- 2: both, the repair first.

function step(s: script_t; i: pc_t): step_t;
begin
  switch s
  case 0:
    switch i
    case 0: return S_BUCKET_B;
    case 1: return S_STAGE_B;
    case 2: return S_COMMIT;
    case 3: return S_WAIT_RETIRED;
    case 4: return S_REUSE_PATH0;
    case 5: return S_REUSE_ARRAY_A;
    else return S_END;
    endswitch;
  case 1:
    switch i
    case 0: return S_REPAIR_A;
    case 1: return S_COMMIT;
    case 2: return S_WAIT_RETIRED;
    case 3: return S_REUSE_PATH0;
    else return S_END;
    endswitch;
  else
    switch i
    case 0: return S_REPAIR_A;
    case 1: return S_BUCKET_B;
    case 2: return S_STAGE_B;
    case 3: return S_COMMIT;
    case 4: return S_WAIT_RETIRED;
    case 5: return S_REUSE_PATH0;
    else return S_END;
    endswitch;
  endswitch;
end;

-- SEQUENCE ARITHMETIC

function seq_inc(s: seq_t; n: 0..2): seq_t;
begin
  return (s + n) % SEQ_MOD;
end;

-- a is at or past b
function seq_ge(a: seq_t; b: seq_t): boolean;
begin
  return ((a + SEQ_MOD - b) % SEQ_MOD) < SEQ_MOD / 2;
end;

-- WRITE QUEUES

function queues_have_room(n: queue_count_t): boolean;
begin
  for p: pipe_t do
    if rep[p].queue_count + n > QUEUE_DEPTH then
      return false;
    endif;
  endfor;
  return true;
end;

function queues_empty(): boolean;
begin
  for p: pipe_t do
    if rep[p].queue_count != 0 then
      return false;
    endif;
  endfor;
  return true;
end;

procedure send(w: write_t);
begin
  for p: pipe_t do
    if rep[p].queue_count = QUEUE_DEPTH then
      error "write queue overflow";
    endif;
    rep[p].queue[rep[p].queue_count] := w;
    rep[p].queue_count := rep[p].queue_count + 1;
  endfor;
end;

procedure send_ctrl(c: ctrl_t);
var w: write_t;
begin
  undefine w;
  w.kind := W_CTRL;
  w.ctrl := c;
  send(w);
end;

procedure send_bucket(b: array_t; p: path_t);
var w: write_t;
begin
  undefine w;
  w.kind := W_BUCKET;
  w.bucket := b;
  w.path := p;
  send(w);
end;

procedure send_path(p: path_t; d: dest_t);
var w: write_t;
begin
  undefine w;
  w.kind := W_PATH;
  w.path := p;
  w.dest := d;
  send(w);
end;

-- Expected destination of a frame at its path read
function legal(f: frame_t; d: dest_t): boolean;
begin
  if d = DEST_Z then
    return false;              -- only the reused array A reaches Z, and no frame may
  endif;
  switch script
  case 0:
    if f.after_flip then
      return d = DEST_Y;
    else
      return d = DEST_X;
    endif;
  else
    return d = DEST_X | d = DEST_Y;
  endswitch;
end;

-- SOFTWARE AND ENGINE

rule "plain write, array B"
  !isundefined(script) & step(script, pc) = S_BUCKET_B & queues_have_room(2)
==>
begin
  send_path(1, DEST_Y);
  send_bucket(1, 1);
  pc := pc + 1;
end;

rule "in-place repair of array A"
  !isundefined(script) & step(script, pc) = S_REPAIR_A & queues_have_room(2)
==>
begin
  send_path(1, DEST_Y);
  send_bucket(0, 1);
  pc := pc + 1;
end;

rule "stage the entry to array B"
  !isundefined(script) & step(script, pc) = S_STAGE_B & queues_have_room(2) & commit_state != C_WAIT_PASS
==>
var w: write_t;
begin
  shadow.pend := true;
  shadow.tag := 1 - ctag;
  undefine w;
  w.kind := W_SLOT;
  w.slot_num := 1 - shadow.sel;
  w.slot := 1;
  send(w);
  send_ctrl(shadow);
  staged := true;
  pc := pc + 1;
end;

rule "commit"
  !isundefined(script) & step(script, pc) = S_COMMIT
  & (commit_state = C_IDLE | commit_state = C_RETIRED)
  & (COMMIT_SKIPS_WRITES | queues_empty())
==>
begin
  ctag := 1 - ctag;
  boundary := seq_next;
  flipped := true;
  committed_staged := staged;
  staged := false;
  commit_state := C_WAIT_PASS;
  pc := pc + 1;
end;

rule "boundary passed"
  commit_state = C_WAIT_PASS
  & forall p: pipe_t do
      seq_ge(DRAIN_AT_NH_READ ? rep[p].nh_next : rep[p].rd_next, boundary)
    endforall
==>
begin
  if committed_staged then
    shadow.sel := 1 - shadow.sel;
    shadow.pend := false;
    shadow.live := true;
    commit_state := C_RETIRE;
  else
    commit_state := C_RETIRED;
  endif;
end;

rule "empty commit retires at once"
  EMPTY_RETIRES_AT_ONCE & commit_state = C_WAIT_PASS & !committed_staged
==>
begin
  commit_state := C_RETIRED;
end;

rule "retire write"
  commit_state = C_RETIRE & queues_have_room(1)
==>
begin
  send_ctrl(shadow);
  commit_state := C_RETIRED;
end;

rule "wait for RETIRED"
  !isundefined(script) & step(script, pc) = S_WAIT_RETIRED & commit_state = C_RETIRED & queues_empty()
==>
begin
  pc := pc + 1;
end;

rule "reuse path 0"
  !isundefined(script) & step(script, pc) = S_REUSE_PATH0 & queues_have_room(1)
==>
begin
  send_path(0, DEST_Z);
  reused := true;
  pc := pc + 1;
end;

rule "reuse array A"
  !isundefined(script) & step(script, pc) = S_REUSE_ARRAY_A & queues_have_room(1)
==>
begin
  send_bucket(0, 0);
  pc := pc + 1;
end;

-- FRAMES
-- A frame is bound to the next number and the committed tag, and goes to the
-- pipe of its parity while that pipe has room, as the ingress limit ensures.

rule "bind a frame"
  !isundefined(script) & frames_left > 0 & rep[seq_next % 2].frame_count < PIPE_DEPTH
==>
var p: pipe_t;
    f: frame_t;
begin
  p := seq_next % 2;
  undefine f;
  f.seq := seq_next;
  f.epoch := ctag;
  f.after_flip := flipped;
  f.stage := F_NH;
  rep[p].frames[rep[p].frame_count] := f;
  rep[p].frame_count := rep[p].frame_count + 1;
  seq_next := seq_inc(seq_next, 1);
  frames_left := frames_left - 1;
end;

ruleset p: pipe_t do

  -- A write lands in a cycle without a read; any order with the reads is possible
  rule "write lands"
    rep[p].queue_count > 0
  ==>
  var w: write_t;
  begin
    w := rep[p].queue[0];
    switch w.kind
    case W_CTRL: rep[p].ctrl := w.ctrl;
    case W_SLOT: rep[p].slot[w.slot_num] := w.slot;
    case W_BUCKET: rep[p].bucket[w.bucket] := w.path;
    case W_PATH: rep[p].path[w.path] := w.dest;
    endswitch;
    for i: queue_pos_t do
      if i + 1 < rep[p].queue_count then
        rep[p].queue[i] := rep[p].queue[i + 1];
      endif;
    endfor;
    rep[p].queue_count := rep[p].queue_count - 1;
    undefine rep[p].queue[rep[p].queue_count];
  end;

  ruleset i: slot_pos_t do

    -- Stages run in order: a frame reads only after the frame ahead has left that stage
    rule "NH read"
      i < rep[p].frame_count & rep[p].frames[i].stage = F_NH
      & (i = 0 | rep[p].frames[i - 1].stage != F_NH)
    ==>
    var c: ctrl_t;
    begin
      c := rep[p].ctrl;
      if c.pend & c.tag = rep[p].frames[i].epoch then
        rep[p].frames[i].slot := rep[p].slot[1 - c.sel];
      elsif c.live then
        rep[p].frames[i].slot := rep[p].slot[c.sel];
      else
        error "NH entry missed";
      endif;
      rep[p].frames[i].stage := F_BUCKET;
      rep[p].nh_next := seq_inc(rep[p].frames[i].seq, 2);
    end;

    rule "bucket read"
      i < rep[p].frame_count & rep[p].frames[i].stage = F_BUCKET
      & (i = 0 | rep[p].frames[i - 1].stage = F_PATH)
    ==>
    begin
      rep[p].frames[i].path := rep[p].bucket[rep[p].frames[i].slot];
      rep[p].frames[i].stage := F_PATH;
    end;

  endruleset;

  -- The path read completes the frame at the head of the pipe
  rule "path read"
    rep[p].frame_count > 0 & rep[p].frames[0].stage = F_PATH
  ==>
  var d: dest_t;
  begin
    d := rep[p].path[rep[p].frames[0].path];
    if !legal(rep[p].frames[0], d) then
      error "frame read content its number does not entitle it to";
    endif;
    rep[p].rd_next := seq_inc(rep[p].frames[0].seq, 2);
    for j: slot_pos_t do
      if j + 1 < rep[p].frame_count then
        rep[p].frames[j] := rep[p].frames[j + 1];
      endif;
    endfor;
    rep[p].frame_count := rep[p].frame_count - 1;
    undefine rep[p].frames[rep[p].frame_count];
  end;

endruleset;

-- START

procedure init();
begin
  undefine script;
  pc := 0;
  ctag := 0;
  shadow.live := true;
  shadow.tag := 0;
  shadow.pend := false;
  shadow.sel := 0;
  staged := false;
  commit_state := C_IDLE;
  committed_staged := false;
  boundary := 0;
  flipped := false;
  reused := false;
  seq_next := 0;
  frames_left := FRAME_BUDGET;
  for p: pipe_t do
    rep[p].ctrl := shadow;
    rep[p].slot[0] := 0;
    rep[p].slot[1] := 0;
    rep[p].bucket[0] := 0;
    rep[p].bucket[1] := 0;
    rep[p].path[0] := DEST_X;
    rep[p].path[1] := NO_DEST;
    rep[p].queue_count := 0;
    undefine rep[p].queue;
    rep[p].frame_count := 0;
    undefine rep[p].frames;
    rep[p].rd_next := p;
    rep[p].nh_next := p;
  endfor;
end;

startstate
begin
  init();
end;

ruleset s: script_t do
  rule "choose the script"
    isundefined(script)
  ==>
  begin
    script := s;
  end;
endruleset;

-- Traffic ends after FRAME_BUDGET frames. A script step that can never run
-- then leaves no rule enabled, which the checker reports as a deadlock. A
-- finished run starts again from reset.
rule "restart"
  !isundefined(script) & step(script, pc) = S_END & frames_left = 0 & queues_empty()
  & rep[0].frame_count = 0 & rep[1].frame_count = 0
  & (commit_state = C_IDLE | commit_state = C_RETIRED)
==>
begin
  init();
end;

-- INVARIANTS

invariant "the replicas agree once their queues are empty"
  queues_empty() ->
    (rep[0].ctrl.sel = rep[1].ctrl.sel & rep[0].ctrl.pend = rep[1].ctrl.pend
     & rep[0].bucket[0] = rep[1].bucket[0] & rep[0].path[0] = rep[1].path[0]);

invariant "RETIRED only after the drain"
  commit_state = C_RETIRED & flipped ->
    forall p: pipe_t do seq_ge(rep[p].rd_next, boundary) endforall;
