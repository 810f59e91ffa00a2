-- Update engine, write queues, key FIFOs and replicas, one rule per clock cycle.
--
-- Two entries share one control word. Each replica has a write queue of two
-- and a key FIFO of two, and in each cycle either does one lookup or takes
-- one write. The engine reads and writes its shadow one operation at a time,
-- logs entries in two logs, latches the boundary one cycle after the tag
-- flips and compares it with rd_next through a register. Sequence numbers
-- count modulo 16, which is more than twice the frames that can be in flight.
-- Each frame keeps the content the specification gives it at emission and
-- checks it at its lookup. A run carries ten frames, so a command that cannot
-- complete ends in a deadlock once they are gone.

const
  ENTRIES: 2;
  QUEUE_DEPTH: 2;
  KEY_DEPTH: 2;
  SEQ_MOD: 16;
  LOG_DEPTH: 2;
  SCRIPTS: 3;
  SCRIPT_LEN: 7;
  CONTENTS: 4;
  FRAME_BUDGET: 10;

type
  entry_t: 0..ENTRIES-1;
  bit_t: 0..1;
  pipe_t: 0..1;
  content_t: 0..CONTENTS;        -- 0 is no content, a lookup miss
  seq_t: 0..SEQ_MOD-1;
  script_t: 0..SCRIPTS-1;
  pc_t: 0..SCRIPT_LEN;

  opcode_t: enum { STAGE, COMMIT, ABORT, FINISH };

  cmd_t: record
    opcode: opcode_t;
    entry: entry_t;
    content: content_t;
  end;

  ctrl_t: record
    live: boolean;
    tag: bit_t;
    pend: boolean;
    sel: bit_t;
  end;

  word_t: array [entry_t] of ctrl_t;

  write_t: record
    entry: entry_t;
    word: word_t;
    slot_we: boolean;
    slot_num: bit_t;
    content: content_t;
  end;

  frame_t: record
    seq: seq_t;
    epoch: bit_t;
    entry: entry_t;
    expect: content_t;
  end;

  replica_t: record
    word: word_t;
    slot: array [entry_t] of array [bit_t] of content_t;
    wq_count: 0..QUEUE_DEPTH;
    wq: array [0..QUEUE_DEPTH-1] of write_t;
    kq_count: 0..KEY_DEPTH;
    kq: array [0..KEY_DEPTH-1] of frame_t;
    rd_next: seq_t;
  end;

  log_t: record
    count: 0..LOG_DEPTH;
    index: array [0..LOG_DEPTH-1] of entry_t;
  end;

  commit_t: enum { C_NONE, C_LATCH, C_WAIT, C_RETIRE, C_DRAIN, C_RETIRED };
  abort_t: enum { A_NONE, A_PASS, A_DRAIN };
  rmw_state_t: enum { R_IDLE, R_READ, R_WRITE };
  rmw_kind_t: enum { K_STAGE, K_RETIRE, K_ABORT };

  rmw_t: record
    state: rmw_state_t;
    kind: rmw_kind_t;
    entry: entry_t;
    content: content_t;
    word: word_t;               -- shadow read data
  end;

var
  script: script_t;
  pc: pc_t;

  -- ENGINE
  ctag: bit_t;
  shadow: word_t;
  logs: array [bit_t] of log_t;
  open_log: bit_t;
  commit_state: commit_t;
  boundary: seq_t;
  passed: boolean;               -- registered boundary comparison
  abort_state: abort_t;
  pass_ptr: 0..LOG_DEPTH;
  rmw: rmw_t;

  -- LOOKUP SIDE
  seq_next: seq_t;
  frames_left: 0..FRAME_BUDGET;
  rep: array [pipe_t] of replica_t;

  -- REFERENCE
  view: array [entry_t] of content_t;
  staged: array [entry_t] of content_t;

-- SCRIPTS

function command(s: script_t; i: pc_t): cmd_t;
var c: cmd_t;
begin
  c.opcode := FINISH;
  c.entry := 0;
  c.content := 0;
  -- fold of entry 0 while entry 1 of the same word retires
  if s = 0 then
    switch i
      case 0: c.opcode := STAGE; c.entry := 0; c.content := 1;
      case 1: c.opcode := STAGE; c.entry := 1; c.content := 2;
      case 2: c.opcode := COMMIT;
      case 3: c.opcode := STAGE; c.entry := 0; c.content := 3;
      case 4: c.opcode := COMMIT;
    else
    endswitch;
  -- fold, abort of the fold, and a stage of the word right after the abort
  elsif s = 1 then
    switch i
      case 0: c.opcode := STAGE; c.entry := 0; c.content := 1;
      case 1: c.opcode := COMMIT;
      case 2: c.opcode := STAGE; c.entry := 0; c.content := 2;
      case 3: c.opcode := STAGE; c.entry := 1; c.content := 3;
      case 4: c.opcode := ABORT;
      case 5: c.opcode := STAGE; c.entry := 1; c.content := 4;
      case 6: c.opcode := COMMIT;
    else
    endswitch;
  -- empty commit, restage in one transaction, back-to-back commits
  else
    switch i
      case 0: c.opcode := COMMIT;
      case 1: c.opcode := STAGE; c.entry := 0; c.content := 1;
      case 2: c.opcode := STAGE; c.entry := 0; c.content := 2;
      case 3: c.opcode := COMMIT;
      case 4: c.opcode := STAGE; c.entry := 1; c.content := 3;
      case 5: c.opcode := COMMIT;
    else
    endswitch;
  endif;
  return c;
end;

-- HELPERS

function open_tag(): bit_t;
begin
  return 1 - ctag;
end;

function seq_ge(a: seq_t; b: seq_t): boolean;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD < SEQ_MOD / 2;
end;

function lookup(r: replica_t; e: entry_t; epoch: bit_t): content_t;
begin
  if r.word[e].pend & r.word[e].tag = epoch then
    return r.slot[e][1 - r.word[e].sel];
  elsif r.word[e].live then
    return r.slot[e][r.word[e].sel];
  endif;
  return 0;
end;

function in_log(l: log_t; e: entry_t): boolean;
begin
  for i: 0..LOG_DEPTH-1 do
    if i < l.count then
      if l.index[i] = e then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function quiet(): boolean;
var c: cmd_t;
begin
  c := command(script, pc);
  return c.opcode = FINISH & rmw.state = R_IDLE & abort_state = A_NONE
    & (commit_state = C_NONE | commit_state = C_RETIRED)
    & rep[0].wq_count = 0 & rep[1].wq_count = 0;
end;

procedure init();
begin
  undefine script;
  pc := 0;
  ctag := 0;
  for e: entry_t do
    shadow[e].live := false;
    shadow[e].tag := 0;
    shadow[e].pend := false;
    shadow[e].sel := 0;
    view[e] := 0;
    staged[e] := 0;
  endfor;
  for l: bit_t do
    logs[l].count := 0;
    undefine logs[l].index;
  endfor;
  open_log := 0;
  commit_state := C_NONE;
  undefine boundary;
  passed := false;
  abort_state := A_NONE;
  pass_ptr := 0;
  rmw.state := R_IDLE;
  undefine rmw.kind;
  undefine rmw.entry;
  undefine rmw.content;
  undefine rmw.word;
  seq_next := 0;
  frames_left := FRAME_BUDGET;
  for p: pipe_t do
    rep[p].word := shadow;
    for e: entry_t do
      for s: bit_t do
        rep[p].slot[e][s] := 0;
      endfor;
    endfor;
    rep[p].wq_count := 0;
    undefine rep[p].wq;
    rep[p].kq_count := 0;
    undefine rep[p].kq;
    rep[p].rd_next := p;
  endfor;
end;

startstate "reset"
begin
  init();
end;

ruleset s: script_t do
  rule "choose script"
    isundefined(script)
  ==>
  begin
    script := s;
  end;
end;

-- ONE CLOCK CYCLE
--
-- emit: descriptors emitted this cycle, entry0 and entry1 their entries;
-- prefer: per replica, 1 takes a write when it could also do a lookup, 2
-- leaves the replica without a lookup ready and takes a write if one waits;
-- pick: 1 gives the shadow to the retire pass when a stage also wants it.
-- The guard drops choices that cannot change the next state.

ruleset emit: 0..2; entry0: entry_t; entry1: entry_t; prefer0: 0..2; prefer1: 0..2; pick: bit_t do
  rule "cycle"
    !isundefined(script)
    & (emit > 0 | entry0 = 0) & (emit > 1 | entry1 = 0) & emit <= frames_left
    & (prefer0 = 0 | rep[0].kq_count > 0) & (prefer1 = 0 | rep[1].kq_count > 0)
    & (pick = 0 | ((commit_state = C_WAIT | commit_state = C_RETIRE) & rmw.state = R_IDLE))
  ==>
  var now: array [pipe_t] of replica_t;   -- replica state at the start of the cycle
      room: boolean;
      empty: boolean;
      head: cmd_t;
      start_stage: boolean;
      start_pass: boolean;
      f: frame_t;
      w: write_t;
      word: word_t;
      p: pipe_t;
      e: entry_t;
      got: content_t;
      prefer: 0..2;
      cmp: boolean;
      drop: boolean;
      idle: boolean;
      seq_start: seq_t;
  begin
    seq_start := seq_next;
    now := rep;
    -- an operation that writes the shadow in this cycle frees it only in the next
    idle := rmw.state = R_IDLE;
    room := now[0].wq_count < QUEUE_DEPTH & now[1].wq_count < QUEUE_DEPTH;
    empty := now[0].wq_count = 0 & now[1].wq_count = 0;
    head := command(script, pc);
    cmp := false;
    if !isundefined(boundary) then
      cmp := seq_ge(now[0].rd_next, boundary) & seq_ge(now[1].rd_next, boundary);
    endif;

    -- REPLICAS: one lookup or one write each
    for q: pipe_t do
      if q = 0 then
        prefer := prefer0;
      else
        prefer := prefer1;
      endif;
      if now[q].wq_count > 0 & (now[q].kq_count = 0 | prefer != 0) then
        w := now[q].wq[0];
        rep[q].word := w.word;
        if w.slot_we then
          rep[q].slot[w.entry][w.slot_num] := w.content;
        endif;
        for i: 0..QUEUE_DEPTH-2 do
          rep[q].wq[i] := rep[q].wq[i + 1];
        endfor;
        undefine rep[q].wq[QUEUE_DEPTH-1];
        rep[q].wq_count := rep[q].wq_count - 1;
      elsif now[q].kq_count > 0 & prefer != 2 then
        f := now[q].kq[0];
        got := lookup(now[q], f.entry, f.epoch);
        assert got = f.expect "frame sees the wrong slot";
        rep[q].rd_next := (f.seq + 2) % SEQ_MOD;
        for i: 0..KEY_DEPTH-2 do
          rep[q].kq[i] := rep[q].kq[i + 1];
        endfor;
        undefine rep[q].kq[KEY_DEPTH-1];
        rep[q].kq_count := rep[q].kq_count - 1;
      endif;
    endfor;

    -- INGRESS: admission reserves a key FIFO place, epoch is the tag register
    drop := false;
    for i: 0..1 do
      if i < emit & !drop & frames_left > 0 then
        p := seq_next % 2;
        if rep[p].kq_count < KEY_DEPTH then
          if i = 0 then
            f.entry := entry0;
          else
            f.entry := entry1;
          endif;
          f.seq := seq_next;
          f.epoch := ctag;
          f.expect := view[f.entry];
          rep[p].kq[rep[p].kq_count] := f;
          rep[p].kq_count := rep[p].kq_count + 1;
          seq_next := (seq_next + 1) % SEQ_MOD;
          frames_left := frames_left - 1;
        else
          drop := true;
        endif;
      endif;
    endfor;

    -- BOUNDARY
    passed := commit_state = C_WAIT & cmp;
    if commit_state = C_LATCH then
      boundary := seq_start;
      commit_state := C_WAIT;
    elsif commit_state = C_WAIT & passed then
      for q: pipe_t do
        for i: 0..KEY_DEPTH-1 do
          if i < now[q].kq_count then
            assert now[q].kq[i].epoch = ctag "frame below the boundary still waiting";
          endif;
        endfor;
      endfor;
      undefine boundary;
      passed := false;
      commit_state := C_RETIRE;
      pass_ptr := 0;
    elsif commit_state = C_DRAIN & empty then
      commit_state := C_RETIRED;
    endif;

    -- SHADOW READ-MODIFY-WRITE
    if rmw.state = R_READ then
      rmw.word := shadow;
      rmw.state := R_WRITE;
    elsif rmw.state = R_WRITE then
      e := rmw.entry;
      word := rmw.word;
      w.slot_we := false;
      undefine w.slot_num;
      undefine w.content;
      switch rmw.kind
        case K_STAGE:
          if word[e].pend & word[e].tag = open_tag() then
            -- restage in the same transaction
          else
            if word[e].pend then
              assert word[e].tag = ctag "pending entry owned by neither transaction";
              assert in_log(logs[1 - open_log], e) "folded entry missing from the committed log";
              word[e].sel := 1 - word[e].sel;
              word[e].live := true;
            endif;
            word[e].pend := true;
            word[e].tag := open_tag();
          endif;
          w.slot_we := true;
          w.slot_num := 1 - word[e].sel;
          w.content := rmw.content;
        case K_RETIRE:
          assert word[e].pend "logged entry not pending at retire";
          if word[e].tag = ctag then
            word[e].sel := 1 - word[e].sel;
            word[e].pend := false;
            word[e].live := true;
          endif;
        case K_ABORT:
          assert word[e].pend & word[e].tag = open_tag() "aborted entry not pending";
          word[e].pend := false;
      endswitch;
      if word = rmw.word & !w.slot_we then
        -- folded entry skipped by the retire pass
        rmw.state := R_IDLE;
      elsif room then
        w.entry := e;
        w.word := word;
        for q: pipe_t do
          rep[q].wq[rep[q].wq_count] := w;
          rep[q].wq_count := rep[q].wq_count + 1;
        endfor;
        if rmw.kind = K_STAGE then
          if !(rmw.word[e].pend & rmw.word[e].tag = open_tag()) then
            logs[open_log].index[logs[open_log].count] := e;
            logs[open_log].count := logs[open_log].count + 1;
          endif;
          staged[e] := rmw.content;
          pc := pc + 1;
        endif;
        shadow := word;
        rmw.state := R_IDLE;
      endif;
      if rmw.state = R_IDLE then
        undefine rmw.kind;
        undefine rmw.entry;
        undefine rmw.content;
        undefine rmw.word;
      endif;
    endif;

    -- RETIRE AND ABORT PASSES, STAGE ISSUE
    start_pass := false;
    start_stage := false;
    if idle then
      start_pass := (commit_state = C_RETIRE | abort_state = A_PASS)
        & pass_ptr < logs[commit_state = C_RETIRE ? 1 - open_log : open_log].count;
      start_stage := head.opcode = STAGE & abort_state = A_NONE
        & commit_state != C_LATCH & commit_state != C_WAIT & commit_state != C_DRAIN;
      if start_pass & start_stage then
        start_pass := pick = 1;
        start_stage := pick = 0;
      endif;
    endif;
    if start_pass | start_stage then
      if start_pass then
        rmw.kind := commit_state = C_RETIRE ? K_RETIRE : K_ABORT;
        rmw.entry := logs[commit_state = C_RETIRE ? 1 - open_log : open_log].index[pass_ptr];
        undefine rmw.content;
        pass_ptr := pass_ptr + 1;
      else
        rmw.kind := K_STAGE;
        rmw.entry := head.entry;
        rmw.content := head.content;
      endif;
      rmw.state := R_READ;
    endif;

    if commit_state = C_RETIRE & rmw.state = R_IDLE & pass_ptr = logs[1 - open_log].count then
      logs[1 - open_log].count := 0;
      undefine logs[1 - open_log].index;
      pass_ptr := 0;
      commit_state := C_DRAIN;
    endif;

    -- COMMIT AND ABORT COMMANDS
    if head.opcode = COMMIT & idle & abort_state = A_NONE
       & (commit_state = C_NONE | commit_state = C_RETIRED) & empty then
      for x: entry_t do
        assert !(shadow[x].pend & shadow[x].tag = ctag) "commit with an entry not retired";
        if staged[x] != 0 then
          view[x] := staged[x];
        endif;
        staged[x] := 0;
      endfor;
      ctag := open_tag();
      open_log := 1 - open_log;
      commit_state := C_LATCH;
      pc := pc + 1;
    elsif head.opcode = ABORT & abort_state = A_NONE & idle
       & (commit_state = C_NONE | commit_state = C_RETIRED) then
      abort_state := A_PASS;
      pass_ptr := 0;
    elsif abort_state = A_PASS & rmw.state = R_IDLE & pass_ptr = logs[open_log].count then
      abort_state := A_DRAIN;
    elsif abort_state = A_DRAIN & empty then
      logs[open_log].count := 0;
      undefine logs[open_log].index;
      pass_ptr := 0;
      for x: entry_t do
        staged[x] := 0;
      endfor;
      abort_state := A_NONE;
      pc := pc + 1;
    endif;
  end;
end;

-- PROPERTIES

invariant "replicas hold the shadow once their queues drain"
  forall p: pipe_t do
    (rep[p].wq_count = 0 & rmw.state != R_WRITE) -> rep[p].word = shadow
  end;

invariant "pending entries belong to one transaction"
  forall e: entry_t do
    (shadow[e].pend & shadow[e].tag = open_tag() -> in_log(logs[open_log], e))
    & (shadow[e].pend & shadow[e].tag = ctag ->
        in_log(logs[1 - open_log], e)
        & (commit_state = C_LATCH | commit_state = C_WAIT | commit_state = C_RETIRE))
  end;

invariant "the latched boundary splits the frames by epoch"
  commit_state = C_WAIT ->
    forall p: pipe_t do
      forall i: 0..KEY_DEPTH-1 do
        i < rep[p].kq_count ->
          ((rep[p].kq[i].epoch = ctag) = seq_ge(rep[p].kq[i].seq, boundary))
      end
    end;

-- Traffic ends after FRAME_BUDGET frames. A command that never completes
-- then leaves only cycles that change nothing, which the checker reports as
-- a deadlock. A finished run starts again from reset.
rule "restart"
  !isundefined(script) & quiet() & frames_left = 0
  & rep[0].kq_count = 0 & rep[1].kq_count = 0
==>
begin
  init();
end;
