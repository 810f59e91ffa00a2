-- Transaction commands of the update engine, the replicas and numbered lookups.
--
-- Sizes: two entries, labels 0 (reserved) to 3, block bases 1 and 2, a
-- transaction limit of one entry, a command FIFO of two, write queues of two,
-- four software pushes and three frames. Every write carries the control word
-- it expects to find in the replica, and a replica that finds another one
-- stops the check.

const
  ENTRIES: 2;
  LABELS: 4;
  TXN_LIMIT: 1;
  FIFO_DEPTH: 2;
  QUEUE_DEPTH: 2;
  KEY_DEPTH: 2;
  PUSHES: 4;
  FRAMES: 3;

type
  entry_t: 0..ENTRIES-1;
  label_t: 0..LABELS-1;
  base_t: 1..2;
  bit_t: 0..1;
  content_t: 0..PUSHES;         -- 0 is no content, a lookup miss
  seq_t: 0..FRAMES+1;
  pipe_t: 0..1;

  opcode_t: enum { STAGE, BLOCK, COMMIT, ABORT };

  cmd_t: record
    opcode: opcode_t;
    label: label_t;             -- label or block base
    content: content_t;
    poison_after: boolean;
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
    expect: word_t;             -- word the replica must hold before this write
    word: word_t;
    slot_we: boolean;
    slot_num: bit_t;
    content: content_t;
  end;

  frame_t: record
    seq: seq_t;
    epoch: bit_t;
    base: base_t;
    label: label_t;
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

  -- last commit as the engine tracks it
  commit_t: enum { C_NONE, C_WAIT, C_RETIRE, C_DRAIN, C_RETIRED };
  abort_t: enum { A_NONE, A_PASS, A_DRAIN };

  view_t: record
    content: array [entry_t] of content_t;
    base: base_t;
  end;

var
  -- SOFTWARE AND COMMAND FIFO
  pushes: 0..PUSHES;
  push_full_err: boolean;
  fifo_count: 0..FIFO_DEPTH;
  fifo: array [0..FIFO_DEPTH-1] of cmd_t;

  -- ENGINE
  ctag: bit_t;
  epoch_base: base_t;
  folded_base: base_t;
  open_base: base_t;
  open_block: boolean;
  open_poisoned: boolean;
  open_log: array [entry_t] of boolean;
  open_count: 0..ENTRIES;
  done_log: array [entry_t] of boolean;   -- committed log, cleared as it retires
  commit_state: commit_t;
  boundary: seq_t;
  abort_state: abort_t;
  abort_log: array [entry_t] of boolean;
  shadow: word_t;

  -- LOOKUP SIDE
  seq_next: seq_t;
  rep: array [pipe_t] of replica_t;

  -- REFERENCE VIEW
  view_new: view_t;
  view_old: view_t;                       -- undefined once the boundary has passed
  staged: array [entry_t] of content_t;   -- open transaction, 0 where not staged
  ends_pushed: 0..PUSHES;                 -- COMMIT and ABORT commands accepted
  ended: 0..PUSHES;                       -- transactions committed or aborted
  poison_ref: array [0..PUSHES] of boolean;   -- transactions a refused push poisons
  open_refused: boolean;                  -- a command of the open transaction was refused

-- HELPERS

function open_tag(): bit_t;
begin
  return 1 - ctag;
end;

function queues_room(): boolean;
begin
  return rep[0].wq_count < QUEUE_DEPTH & rep[1].wq_count < QUEUE_DEPTH;
end;

function queues_empty(): boolean;
begin
  return rep[0].wq_count = 0 & rep[1].wq_count = 0;
end;

function newest_base(): base_t;
begin
  if open_block then
    return open_base;
  endif;
  return epoch_base;
end;

function in_block(label: label_t; base: base_t): boolean;
begin
  return label >= base & label - base < ENTRIES;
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

-- Both replicas receive the same write in the same step.
procedure push_write(e: entry_t; word: word_t; slot_we: boolean; num: bit_t; content: content_t);
var w: write_t;
begin
  w.entry := e;
  w.expect := shadow;
  w.word := word;
  w.slot_we := slot_we;
  if slot_we then
    w.slot_num := num;
    w.content := content;
  else
    undefine w.slot_num;
    undefine w.content;
  endif;
  for p: pipe_t do
    rep[p].wq[rep[p].wq_count] := w;
    rep[p].wq_count := rep[p].wq_count + 1;
  endfor;
  shadow := word;
end;

procedure pop_command();
begin
  if fifo[0].poison_after then
    open_poisoned := true;
  endif;
  for i: 0..FIFO_DEPTH-2 do
    fifo[i] := fifo[i + 1];
  endfor;
  undefine fifo[FIFO_DEPTH-1];
  fifo_count := fifo_count - 1;
end;

procedure clear_open();
begin
  open_block := false;
  undefine open_base;
  open_poisoned := false;
  open_count := 0;
  open_refused := false;
  for e: entry_t do
    open_log[e] := false;
    staged[e] := 0;
  endfor;
end;

procedure init();
begin
  pushes := 0;
  push_full_err := false;
  fifo_count := 0;
  undefine fifo;
  ctag := 0;
  epoch_base := 1;
  folded_base := 1;
  clear_open();
  for e: entry_t do
    done_log[e] := false;
    abort_log[e] := false;
    shadow[e].live := false;
    shadow[e].tag := 0;
    shadow[e].pend := false;
    shadow[e].sel := 0;
  endfor;
  commit_state := C_NONE;
  undefine boundary;
  abort_state := A_NONE;
  seq_next := 0;
  ends_pushed := 0;
  ended := 0;
  for k: 0..PUSHES do
    poison_ref[k] := false;
  endfor;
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
  for e: entry_t do
    view_new.content[e] := 0;
  endfor;
  view_new.base := 1;
  undefine view_old;
end;

startstate "reset"
begin
  init();
end;

-- SOFTWARE

ruleset opcode: opcode_t; label: label_t do
  rule "push"
    pushes < PUSHES
    & (opcode = STAGE | (opcode = BLOCK & label >= 1 & label <= 2)
       | (opcode != STAGE & opcode != BLOCK & label = 0))
  ==>
  var c: cmd_t;
  begin
    pushes := pushes + 1;
    if push_full_err | fifo_count = FIFO_DEPTH then
      -- refused: poison the transaction open after the tail command
      push_full_err := true;
      poison_ref[ends_pushed] := true;
      if fifo_count > 0 then
        fifo[fifo_count - 1].poison_after := true;
      else
        open_poisoned := true;
      endif;
    else
      c.opcode := opcode;
      c.label := label;
      if opcode = STAGE then
        c.content := pushes;
      else
        undefine c.content;
      endif;
      c.poison_after := false;
      if opcode = COMMIT | opcode = ABORT then
        ends_pushed := ends_pushed + 1;
      endif;
      fifo[fifo_count] := c;
      fifo_count := fifo_count + 1;
    endif;
  end;
end;

rule "clear push error"
  push_full_err
==>
begin
  push_full_err := false;
end;

-- ENGINE COMMANDS

rule "block"
  fifo_count > 0 & fifo[0].opcode = BLOCK
==>
begin
  if open_poisoned then
    -- refused
  elsif open_count > 0 then
    open_poisoned := true;
    open_refused := true;
  else
    open_block := true;
    open_base := fifo[0].label;
  endif;
  pop_command();
end;

-- A stage waits for the boundary of the last commit and for its retire
-- writes to land, and never runs during an abort.
rule "stage"
  fifo_count > 0 & fifo[0].opcode = STAGE
  & commit_state != C_WAIT & commit_state != C_DRAIN & abort_state = A_NONE
  & queues_room()
==>
var e: entry_t;
    label: label_t;
    w: word_t;
    num: bit_t;
begin
  label := fifo[0].label;
  if open_poisoned then
    -- refused
  elsif label = 0 | !in_block(label, newest_base()) then
    open_poisoned := true;
    open_refused := true;
  else
    e := label - newest_base();
    w := shadow;
    if w[e].pend & w[e].tag = open_tag() then
      -- restage in the same transaction
      num := 1 - w[e].sel;
      push_write(e, w, true, num, fifo[0].content);
      staged[e] := fifo[0].content;
    elsif open_count = TXN_LIMIT then
      open_poisoned := true;
      open_refused := true;
    else
      if w[e].pend then
        -- still pending from the committed transaction: fold
        assert w[e].tag = ctag "pending entry owned by neither transaction";
        assert done_log[e] "folded entry missing from the committed log";
        w[e].sel := 1 - w[e].sel;
        w[e].live := true;
      endif;
      w[e].pend := true;
      w[e].tag := open_tag();
      num := 1 - w[e].sel;
      push_write(e, w, true, num, fifo[0].content);
      open_log[e] := true;
      open_count := open_count + 1;
      staged[e] := fifo[0].content;
    endif;
  endif;
  pop_command();
end;

rule "commit"
  fifo_count > 0 & fifo[0].opcode = COMMIT & !open_poisoned
  & (commit_state = C_NONE | commit_state = C_RETIRED) & abort_state = A_NONE
  & queues_empty()
==>
begin
  for e: entry_t do
    assert !(shadow[e].pend & shadow[e].tag = ctag) "commit with an entry not retired";
  endfor;
  assert isundefined(view_old.base) "commit before the last boundary passed";
  assert !poison_ref[ended] "commit of a transaction poisoned by a refused push";
  ended := ended + 1;

  ctag := open_tag();
  if open_block then
    epoch_base := open_base;
  endif;
  boundary := seq_next;
  commit_state := C_WAIT;
  done_log := open_log;

  view_old := view_new;
  for e: entry_t do
    if staged[e] != 0 then
      view_new.content[e] := staged[e];
    endif;
  endfor;
  view_new.base := epoch_base;

  clear_open();
  pop_command();
end;

rule "abort start"
  fifo_count > 0 & (fifo[0].opcode = ABORT | (fifo[0].opcode = COMMIT & open_poisoned))
  & (commit_state = C_NONE | commit_state = C_RETIRED) & abort_state = A_NONE
==>
begin
  abort_state := A_PASS;
  abort_log := open_log;
end;

ruleset e: entry_t do
  rule "abort entry"
    abort_state = A_PASS & abort_log[e] & queues_room()
  ==>
  var w: word_t;
  begin
    w := shadow;
    assert w[e].pend & w[e].tag = open_tag() "aborted entry not pending in the open transaction";
    w[e].pend := false;
    push_write(e, w, false, 0, 0);
    abort_log[e] := false;
  end;
end;

rule "abort landed"
  abort_state = A_PASS & forall e: entry_t do !abort_log[e] end
==>
begin
  abort_state := A_DRAIN;
end;

rule "abort done"
  abort_state = A_DRAIN & queues_empty()
==>
begin
  abort_state := A_NONE;
  if fifo[0].opcode = COMMIT then
    assert poison_ref[ended] | open_refused "commit aborted without a cause";
  endif;
  ended := ended + 1;
  clear_open();
  pop_command();
end;

-- BOUNDARY AND RETIRE

rule "boundary passed"
  commit_state = C_WAIT
  & rep[0].rd_next >= boundary & rep[1].rd_next >= boundary
==>
begin
  for p: pipe_t do
    for i: 0..KEY_DEPTH-1 do
      if i < rep[p].kq_count then
        assert rep[p].kq[i].seq >= boundary "frame below the boundary still waiting";
      endif;
    endfor;
  endfor;
  commit_state := C_RETIRE;
  folded_base := epoch_base;
  undefine boundary;
  undefine view_old;
end;

ruleset e: entry_t do
  rule "retire entry"
    commit_state = C_RETIRE & done_log[e] & queues_room()
  ==>
  var w: word_t;
  begin
    w := shadow;
    assert w[e].pend "logged entry not pending at retire";
    if w[e].tag = ctag then
      w[e].sel := 1 - w[e].sel;
      w[e].pend := false;
      w[e].live := true;
      push_write(e, w, false, 0, 0);
    endif;
    done_log[e] := false;
  end;
end;

rule "retire issued"
  commit_state = C_RETIRE & forall e: entry_t do !done_log[e] end
==>
begin
  commit_state := C_DRAIN;
end;

rule "retired"
  commit_state = C_DRAIN & queues_empty()
==>
begin
  commit_state := C_RETIRED;
end;

-- LOOKUP SIDE

ruleset label: label_t do
  rule "admit frame"
    label > 0 & seq_next < FRAMES & rep[seq_next % 2].kq_count < KEY_DEPTH
  ==>
  var f: frame_t;
      p: pipe_t;
  begin
    p := seq_next % 2;
    f.seq := seq_next;
    f.epoch := ctag;
    f.base := epoch_base;
    f.label := label;
    rep[p].kq[rep[p].kq_count] := f;
    rep[p].kq_count := rep[p].kq_count + 1;
    seq_next := seq_next + 1;
  end;
end;

ruleset p: pipe_t do
  rule "replica write"
    rep[p].wq_count > 0
  ==>
  var w: write_t;
  begin
    w := rep[p].wq[0];
    if rep[p].word != w.expect then
      error "replica got a write it did not expect";
    endif;
    rep[p].word := w.word;
    if w.slot_we then
      rep[p].slot[w.entry][w.slot_num] := w.content;
    endif;
    for i: 0..QUEUE_DEPTH-2 do
      rep[p].wq[i] := rep[p].wq[i + 1];
    endfor;
    undefine rep[p].wq[QUEUE_DEPTH-1];
    rep[p].wq_count := rep[p].wq_count - 1;
  end;

  -- A frame numbered below the boundary sees the view before the commit,
  -- every other frame the view after it.
  rule "replica lookup"
    rep[p].kq_count > 0
  ==>
  var f: frame_t;
      v: view_t;
      got: content_t;
      want: content_t;
  begin
    f := rep[p].kq[0];
    if !isundefined(boundary) & f.seq < boundary then
      v := view_old;
    else
      v := view_new;
    endif;
    assert f.base = v.base "frame carries the wrong block base";
    if in_block(f.label, f.base) then
      got := lookup(rep[p], f.label - f.base, f.epoch);
      want := v.content[f.label - f.base];
      assert got = want "frame sees the wrong slot";
    endif;
    rep[p].rd_next := f.seq + 2;
    for i: 0..KEY_DEPTH-2 do
      rep[p].kq[i] := rep[p].kq[i + 1];
    endfor;
    undefine rep[p].kq[KEY_DEPTH-1];
    rep[p].kq_count := rep[p].kq_count - 1;
  end;
end;

-- Software and traffic are done and the engine is quiet: start again, so
-- the end of a run is not taken for a deadlock. A command that cannot
-- complete leaves no rule that changes the state, which is reported as one.
rule "restart"
  pushes = PUSHES & fifo_count = 0 & seq_next = FRAMES
  & rep[0].kq_count = 0 & rep[1].kq_count = 0
  & (commit_state = C_NONE | commit_state = C_RETIRED)
  & abort_state = A_NONE & queues_empty()
==>
begin
  init();
end;

-- PROPERTIES

invariant "open tag is the complement of the committed tag"
  open_tag() != ctag;

invariant "open count matches the open log"
  open_count = (exists e: entry_t do open_log[e] end ? (forall e: entry_t do open_log[e] end ? 2 : 1) : 0);

invariant "open count within the limit"
  open_count <= TXN_LIMIT;

invariant "pending entries belong to one transaction"
  forall e: entry_t do
    (shadow[e].pend & shadow[e].tag = open_tag() -> open_log[e] | abort_state != A_NONE)
    & (shadow[e].pend & shadow[e].tag = ctag ->
        commit_state = C_WAIT | commit_state = C_RETIRE | commit_state = C_DRAIN)
  end;

invariant "replicas hold the shadow once their queues drain"
  forall p: pipe_t do
    rep[p].wq_count = 0 -> rep[p].word = shadow
  end;

invariant "replicas hold the same slots once both drain"
  queues_empty() -> rep[0].slot = rep[1].slot;
