#include "cal_ref.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* LIMITS */
#define TXN_ENTRY_LIMIT 256
#define RESERVED_LABELS 16
#define LABEL_MASK 0xFFFFFu
#define MAX_TAGS 2
#define MAX_LABELS 4
#define FRAME_BYTES_MAX 65536
#define EXPECT_LINE_MAX 256
#define FRAMES_IN_FLIGHT 512
#define RECENT_EVENTS 16
#define CLEAR_SLACK_PLACES 32 /* eight beats from an input event to its naming */

/* SLOT CONTENT */
typedef struct {
  unsigned op;
  unsigned swap_label;
  unsigned push_label1;
  unsigned push_label2;
  unsigned nh;
  unsigned ttl_pipe;
  unsigned tc_set;
  unsigned tc;
} slot_t;

/* One committed transaction. The boundary arrives later from the testbench. */
typedef struct {
  unsigned id;
  unsigned boundary;
  int boundary_known;
  unsigned base;
} commit_t;

/* One entry's content as written by one commit, newest first per entry. */
typedef struct {
  int commit;
  int older;
  slot_t slot;
} version_t;

typedef struct {
  unsigned index;
  slot_t slot;
} staged_t;

/* Where a frame started, and the cause it named */
typedef struct {
  unsigned long long place;
  unsigned cause;
} frame_place_t;

typedef struct {
  unsigned long long place;
  unsigned cause;
  int valid;
} input_event_t;

/* MODEL STATE */
static struct {
  unsigned entries;
  unsigned etype;
  unsigned tag_type[MAX_TAGS];
  unsigned pipe_ttl;

  int *head;
  version_t *versions;
  int version_count;
  int version_room;

  commit_t *commits;
  int commit_count;
  int commit_room;
  int *block_commits; /* commits that hold a BLOCK, oldest first */
  int block_count;

  unsigned *staged_stamp;
  int *staged_slot;
  unsigned open_stamp;
  staged_t open_entries[TXN_ENTRY_LIMIT];
  int open_count;
  int open_saw_stage;
  int open_poisoned;
  int open_has_block;
  unsigned open_base;
  unsigned open_id;

  unsigned committed_base;
  unsigned err_flags;
  unsigned last_id;
  unsigned last_boundary;
  unsigned last_state;

  unsigned long long counters[CAL_COUNTERS];
  unsigned starts;

  /* Places in the input stream: four a beat, in segment order */
  unsigned long long beats;
  unsigned long long place_now;
  frame_place_t *frames; /* by number, for the frames started since init */
  unsigned frame_room;

  /* Sticky cause: the earliest place among the causes named since the clear */
  int sticky_valid;
  unsigned sticky_cause;
  unsigned long long sticky_place;
  unsigned sticky_seen;
  unsigned sticky_moved;
  unsigned named_first; /* first cause in the order of the calls, for messages */
  unsigned input_first; /* first refusal or contract event, for messages */
  unsigned long long input_first_place;
  int input_first_valid;
  int sticky_in_flight; /* cleared while frames were in flight */
  unsigned long long clear_place;
  unsigned clear_starts;
  input_event_t recent[RECENT_EVENTS];
  unsigned recent_next;

  int contract_mode;
  int hunt_run_open;

  unsigned char in_stage[FRAME_BYTES_MAX];
  unsigned char out_stage[FRAME_BYTES_MAX + 8];
  char expect[EXPECT_LINE_MAX];
} m;

enum { MODE_HUNT, MODE_FRAME, MODE_REFUSED };

static int seq_at_or_after(unsigned seq, unsigned boundary) {
  return (int32_t)(seq - boundary) >= 0;
}

/* COUNTERS AND STICKY */
static void note_sticky(unsigned cause, unsigned long long place) {
  if (m.sticky_seen == 0) {
    m.named_first = cause;
  }
  m.sticky_seen |= 1u << cause;
  if (m.sticky_in_flight && place < m.clear_place) {
    return;
  }
  if (!m.sticky_valid || place < m.sticky_place) {
    m.sticky_valid = 1;
    m.sticky_cause = cause;
    m.sticky_place = place;
  }
}

/* A frame's cause is placed at its start segment, whenever it is named. */
static void record_frame_cause(unsigned cause, unsigned seq) {
  unsigned long long place = m.place_now;

  if (cause == CAL_CAUSE_NONE) {
    return;
  }
  m.counters[cause]++;
  if (seq < m.starts && m.frames != NULL) {
    place = m.frames[seq].place;
    m.frames[seq].cause = cause;
  }
  note_sticky(cause, place);
}

/* Refusals and contract events are named at once, at the segment being handled. */
static void record_input_cause(unsigned cause, int counter) {
  input_event_t *event = &m.recent[m.recent_next];

  m.counters[counter]++;
  note_sticky(cause, m.place_now);
  if (!m.input_first_valid && !(m.sticky_in_flight && m.place_now < m.clear_place)) {
    m.input_first_valid = 1;
    m.input_first = cause;
    m.input_first_place = m.place_now;
  }
  event->place = m.place_now;
  event->cause = cause;
  event->valid = 1;
  m.recent_next = (m.recent_next + 1) % RECENT_EVENTS;
}

unsigned cal_ref_counter_lo(int index) {
  if (index < 0 || index >= CAL_COUNTERS) {
    return 0;
  }
  return (unsigned)(m.counters[index] & 0xFFFFFFFFull);
}

unsigned cal_ref_counter_hi(int index) {
  if (index < 0 || index >= CAL_COUNTERS) {
    return 0;
  }
  return (unsigned)(m.counters[index] >> 32);
}

unsigned cal_ref_sticky(void) {
  return m.sticky_valid ? (0x80000000u | m.sticky_cause) : 0;
}

unsigned cal_ref_sticky_seen(void) { return m.sticky_seen; }

unsigned cal_ref_sticky_named_first(void) { return m.sticky_seen ? m.named_first : 0; }

unsigned cal_ref_sticky_input_first(void) {
  if (!m.input_first_valid) {
    return 0;
  }
  return 0x80000000u | (m.input_first_place > m.sticky_place ? 0x40000000u : 0) | m.input_first;
}

int cal_ref_sticky_exact(void) { return !m.sticky_in_flight && m.sticky_moved == 0; }

/*
 * After a clear with frames in flight, a frame that started before the write
 * may be named on either side of it, and frames are named in number order.
 * STICKY then holds the cause of one of the frames that were in flight, the
 * earliest cause placed after the write, or nothing.
 */
unsigned cal_ref_sticky_allowed(void) {
  unsigned allowed = m.sticky_moved;
  unsigned first;
  unsigned seq;
  int i;

  if (!m.sticky_in_flight) {
    return allowed | (m.sticky_valid ? 1u << m.sticky_cause : 0);
  }
  first = m.clear_starts > FRAMES_IN_FLIGHT ? m.clear_starts - FRAMES_IN_FLIGHT : 0;
  for (seq = first; seq < m.clear_starts && seq < m.starts; seq++) {
    if (m.frames[seq].cause != CAL_CAUSE_NONE) {
      allowed |= 1u << m.frames[seq].cause;
    }
  }
  for (i = 0; i < RECENT_EVENTS; i++) {
    if (m.recent[i].valid && m.recent[i].place < m.clear_place &&
        m.recent[i].place + CLEAR_SLACK_PLACES >= m.clear_place) {
      allowed |= 1u << m.recent[i].cause;
    }
  }
  if (m.sticky_valid) {
    allowed |= 1u << m.sticky_cause;
  }
  return allowed;
}

static void sticky_reset(void) {
  m.sticky_valid = 0;
  m.sticky_cause = 0;
  m.sticky_place = 0;
  m.sticky_seen = 0;
  m.sticky_moved = 0;
  m.sticky_in_flight = 0;
  m.input_first_valid = 0;
}

void cal_ref_sticky_clear(void) { sticky_reset(); }

/*
 * Causes placed before the write are left out of cal_ref_sticky() and go into
 * the allowed set, so cal_ref_sticky() gives the earliest cause placed at or
 * after the write.
 */
void cal_ref_sticky_clear_in_flight(void) {
  sticky_reset();
  m.sticky_in_flight = 1;
  m.clear_place = (m.beats + 1) * 4;
  m.clear_starts = m.starts;
}

int cal_ref_moved(unsigned from, unsigned to) {
  if (from >= CAL_COUNTERS || to >= CAL_COUNTERS || m.counters[from] == 0) {
    return CAL_REF_E_ARGUMENT;
  }
  m.counters[from]--;
  m.counters[to]++;
  if (to >= CAL_CAUSE_TRUNCATED && to <= CAL_CAUSE_PUNT_OVERFLOW) {
    m.sticky_seen |= 1u << to;
    m.sticky_moved |= 1u << to;
  }
  return 0;
}

/* The frame keeps its place, so STICKY changes only if it held this frame's cause. */
int cal_ref_frame_moved(unsigned seq, unsigned to) {
  unsigned from;

  if (seq >= m.starts || to < CAL_CAUSE_TRUNCATED || to > CAL_CAUSE_PUNT_OVERFLOW) {
    return CAL_REF_E_ARGUMENT;
  }
  from = m.frames[seq].cause;
  if (from == CAL_CAUSE_NONE || m.counters[from] == 0) {
    return CAL_REF_E_ARGUMENT;
  }
  m.counters[from]--;
  m.counters[to]++;
  m.frames[seq].cause = to;
  m.sticky_seen |= 1u << to;
  if (m.sticky_valid && m.sticky_place == m.frames[seq].place) {
    m.sticky_cause = to;
  }
  return 0;
}

/* SET-UP */
static void open_reset(void) {
  m.open_stamp++;
  m.open_count = 0;
  m.open_saw_stage = 0;
  m.open_poisoned = 0;
  m.open_has_block = 0;
  m.open_base = 0;
}

int cal_ref_init(unsigned ilm_entries) {
  unsigned i;

  if (ilm_entries < 2 || ilm_entries > (1u << 20) || (ilm_entries & (ilm_entries - 1)) != 0) {
    return CAL_REF_E_ARGUMENT;
  }
  free(m.head);
  free(m.versions);
  free(m.commits);
  free(m.block_commits);
  free(m.staged_stamp);
  free(m.staged_slot);
  free(m.frames);
  memset(&m, 0, sizeof(m));

  m.entries = ilm_entries;
  m.head = (int *)malloc(sizeof(int) * ilm_entries);
  m.staged_stamp = (unsigned *)calloc(ilm_entries, sizeof(unsigned));
  m.staged_slot = (int *)calloc(ilm_entries, sizeof(int));
  if (m.head == NULL || m.staged_stamp == NULL || m.staged_slot == NULL) {
    return CAL_REF_E_ARGUMENT;
  }
  for (i = 0; i < ilm_entries; i++) {
    m.head[i] = -1;
  }
  m.contract_mode = MODE_HUNT;
  cal_ref_config(0x8847, 0x8100, 0x88A8, 255);
  open_reset();
  return 0;
}

void cal_ref_config(unsigned etype, unsigned tag0, unsigned tag1, unsigned pipe_ttl) {
  m.etype = etype & 0xFFFF;
  m.tag_type[0] = tag0 & 0xFFFF;
  m.tag_type[1] = tag1 & 0xFFFF;
  m.pipe_ttl = pipe_ttl & 0xFF;
}

/* COMMAND STORAGE */
static int add_commit(void) {
  if (m.commit_count == m.commit_room) {
    int room = m.commit_room ? 2 * m.commit_room : 64;
    commit_t *grown = (commit_t *)realloc(m.commits, sizeof(commit_t) * (size_t)room);
    int *grown_blocks = (int *)realloc(m.block_commits, sizeof(int) * (size_t)room);
    if (grown != NULL) {
      m.commits = grown;
    }
    if (grown_blocks != NULL) {
      m.block_commits = grown_blocks;
    }
    if (grown == NULL || grown_blocks == NULL) {
      return -1;
    }
    m.commit_room = room;
  }
  return m.commit_count++;
}

static int add_version(int commit, unsigned index, const slot_t *slot) {
  if (m.version_count == m.version_room) {
    int room = m.version_room ? 2 * m.version_room : 1024;
    version_t *grown = (version_t *)realloc(m.versions, sizeof(version_t) * (size_t)room);
    if (grown == NULL) {
      return -1;
    }
    m.versions = grown;
    m.version_room = room;
  }
  m.versions[m.version_count].commit = commit;
  m.versions[m.version_count].older = m.head[index];
  m.versions[m.version_count].slot = *slot;
  m.head[index] = m.version_count;
  return m.version_count++;
}

/* TRANSACTION END */
static void end_commit(void) {
  int commit = add_commit();
  int i;

  if (commit < 0) {
    return;
  }
  m.commits[commit].id = m.open_id;
  m.commits[commit].boundary = 0;
  m.commits[commit].boundary_known = 0;
  m.commits[commit].base = m.open_base;
  for (i = 0; i < m.open_count; i++) {
    add_version(commit, m.open_entries[i].index, &m.open_entries[i].slot);
  }
  if (m.open_has_block) {
    m.committed_base = m.open_base;
    m.block_commits[m.block_count++] = commit;
  }
  m.last_id = m.open_id;
  m.last_state = CAL_STATE_COMMITTED;
  m.open_id++;
  open_reset();
}

static void end_abort(void) {
  m.last_id = m.open_id;
  m.last_state = CAL_STATE_ABORTED;
  m.open_id++;
  open_reset();
}

/* COMMANDS */

/*
 * A poisoned transaction refuses with ERR_REFUSED_POISONED alone. Otherwise the
 * first condition in the order reserved, out of block, limit sets its flag.
 */
static int refuse(int applied) {
  static const unsigned precedence[] = {CAL_ERR_REFUSED_POISONED, CAL_ERR_STAGE_RESERVED,
                                        CAL_ERR_STAGE_OUT_OF_BLOCK, CAL_ERR_STAGE_LIMIT,
                                        CAL_ERR_BLOCK_AFTER_STAGE};
  unsigned flag = 0;
  int result;
  int i;

  for (i = 0; i < 5 && flag == 0; i++) {
    if (applied & (int)precedence[i]) {
      flag = precedence[i];
    }
  }
  result = (int)flag | (applied << CAL_PUSH_CANDIDATE_SHIFT);
  if (!m.open_poisoned) {
    result |= CAL_PUSH_POISONS;
  }
  m.err_flags |= flag;
  m.open_poisoned = 1;
  return result;
}

static int do_stage(unsigned w0, unsigned w1, unsigned w2, unsigned w3) {
  unsigned label = w0 & LABEL_MASK;
  unsigned base = m.open_has_block ? m.open_base : m.committed_base;
  unsigned index = (label - base) & LABEL_MASK;
  int in_block = label >= base && label - base < m.entries;
  int restage = 0;
  int applied = 0;
  slot_t slot;
  int position;

  if (in_block) {
    restage = m.staged_stamp[index] == m.open_stamp;
  }
  if (label < RESERVED_LABELS) {
    applied |= CAL_ERR_STAGE_RESERVED;
  }
  if (!in_block) {
    applied |= CAL_ERR_STAGE_OUT_OF_BLOCK;
  }
  if (in_block && !restage && m.open_count == TXN_ENTRY_LIMIT) {
    applied |= CAL_ERR_STAGE_LIMIT;
  }
  if (m.open_poisoned) {
    applied |= CAL_ERR_REFUSED_POISONED;
  }
  if (applied != 0) {
    return refuse(applied);
  }
  m.open_saw_stage = 1;

  slot.swap_label = ((w0 >> 20) | (w1 << 12)) & LABEL_MASK;
  slot.push_label1 = (w1 >> 8) & LABEL_MASK;
  slot.push_label2 = ((w1 >> 28) | (w2 << 4)) & LABEL_MASK;
  slot.nh = w2 >> 16;
  slot.op = w3 & 0x7;
  slot.ttl_pipe = (w3 >> 3) & 0x1;
  slot.tc_set = (w3 >> 4) & 0x1;
  slot.tc = (w3 >> 5) & 0x7;

  if (restage) {
    position = m.staged_slot[index];
  } else {
    position = m.open_count++;
    m.staged_stamp[index] = m.open_stamp;
    m.staged_slot[index] = position;
  }
  m.open_entries[position].index = index;
  m.open_entries[position].slot = slot;
  return 0;
}

/* Every refused STAGE poisons, so only a taken STAGE can precede a BLOCK here. */
static int do_block(unsigned w0) {
  int applied = 0;

  if (m.open_saw_stage) {
    applied |= CAL_ERR_BLOCK_AFTER_STAGE;
  }
  if (m.open_poisoned) {
    applied |= CAL_ERR_REFUSED_POISONED;
  }
  if (applied != 0) {
    return refuse(applied);
  }
  m.open_has_block = 1;
  m.open_base = w0 & LABEL_MASK;
  return 0;
}

int cal_ref_push(unsigned w0, unsigned w1, unsigned w2, unsigned w3, int refused_full) {
  unsigned opcode = w3 >> 28;

  if (m.entries == 0) {
    return CAL_REF_E_ARGUMENT;
  }
  if (m.err_flags & CAL_ERR_PUSH_FULL) {
    return CAL_PUSH_SLVERR;
  }
  if (refused_full) {
    int result = CAL_PUSH_SLVERR | (int)CAL_ERR_PUSH_FULL;
    if (!m.open_poisoned) {
      result |= CAL_PUSH_POISONS;
    }
    m.err_flags |= CAL_ERR_PUSH_FULL;
    m.open_poisoned = 1;
    return result;
  }

  switch (opcode) {
    case CAL_OPC_BLOCK:
      return do_block(w0);
    case CAL_OPC_STAGE:
      return do_stage(w0, w1, w2, w3);
    case CAL_OPC_COMMIT:
      if (m.open_poisoned) {
        end_abort();
        return CAL_PUSH_ABORTS;
      }
      end_commit();
      return CAL_PUSH_COMMITS;
    case CAL_OPC_ABORT:
      end_abort();
      return CAL_PUSH_ABORTS;
    case CAL_OPC_NOP:
      return 0;
    default:
      m.err_flags |= CAL_ERR_BAD_OPCODE;
      return (int)CAL_ERR_BAD_OPCODE;
  }
}

int cal_ref_boundary(unsigned txn_id, unsigned boundary) {
  int i;

  for (i = m.commit_count - 1; i >= 0; i--) {
    if (m.commits[i].id == txn_id) {
      break;
    }
  }
  if (i < 0 || m.commits[i].boundary_known) {
    return CAL_REF_E_ARGUMENT;
  }
  m.commits[i].boundary = boundary;
  m.commits[i].boundary_known = 1;
  if (i == m.commit_count - 1) {
    m.last_boundary = boundary;
  }

  /* Boundaries never go backwards. */
  if (i > 0 && m.commits[i - 1].boundary_known &&
      !seq_at_or_after(boundary, m.commits[i - 1].boundary)) {
    return CAL_REF_E_BOUNDARY;
  }
  return 0;
}

void cal_ref_err_clear(unsigned mask) { m.err_flags &= ~mask; }
unsigned cal_ref_err_flags(void) { return m.err_flags; }
unsigned cal_ref_open_id(void) { return m.open_id; }
unsigned cal_ref_last_id(void) { return m.last_id; }
unsigned cal_ref_last_boundary(void) { return m.last_boundary; }
unsigned cal_ref_last_state(void) { return m.last_state; }
unsigned cal_ref_base(void) { return m.committed_base; }

unsigned cal_ref_open_status(void) {
  return (unsigned)m.open_count | ((unsigned)m.open_poisoned << 16) |
         ((unsigned)m.open_has_block << 17);
}

/* LOOKUP BY SEQUENCE NUMBER */

/*
 * Tells whether frame seq sees commit c: 1 yes, 0 no, -1 unknown. An unknown
 * boundary is at least the newest known boundary before it.
 */
static int frame_sees(unsigned seq, int c) {
  int i;

  if (m.commits[c].boundary_known) {
    return seq_at_or_after(seq, m.commits[c].boundary);
  }
  for (i = c - 1; i >= 0; i--) {
    if (m.commits[i].boundary_known) {
      return seq_at_or_after(seq, m.commits[i].boundary) ? -1 : 0;
    }
  }
  return -1;
}

static int base_for(unsigned seq, unsigned *base) {
  int i;

  for (i = m.block_count - 1; i >= 0; i--) {
    int c = m.block_commits[i];
    int sees = frame_sees(seq, c);
    if (sees < 0) {
      return CAL_REF_E_BOUNDARY;
    }
    if (sees) {
      *base = m.commits[c].base;
      return 0;
    }
  }
  *base = 0;
  return 0;
}

static int slot_for(unsigned seq, unsigned index, const slot_t **slot) {
  int v;

  for (v = m.head[index]; v >= 0; v = m.versions[v].older) {
    int sees = frame_sees(seq, m.versions[v].commit);
    if (sees < 0) {
      return CAL_REF_E_BOUNDARY;
    }
    if (sees) {
      *slot = &m.versions[v].slot;
      return 0;
    }
  }
  *slot = NULL;
  return 0;
}

/* PARSING */
typedef struct {
  unsigned cause;
  int unsure;
  int tags;
  int label_offset;
  int labels;
  unsigned top_label;
  unsigned top_tc;
  unsigned top_bottom;
  unsigned top_ttl;
  unsigned nibble;
} parse_t;

static unsigned get16(const unsigned char *bytes, int offset) {
  return ((unsigned)bytes[offset] << 8) | bytes[offset + 1];
}

static unsigned get32(const unsigned char *bytes, int offset) {
  return ((unsigned)bytes[offset] << 24) | ((unsigned)bytes[offset + 1] << 16) |
         ((unsigned)bytes[offset + 2] << 8) | bytes[offset + 3];
}

static void put16(unsigned char *bytes, int offset, unsigned value) {
  bytes[offset] = (unsigned char)(value >> 8);
  bytes[offset + 1] = (unsigned char)value;
}

static void put32(unsigned char *bytes, int offset, unsigned value) {
  bytes[offset] = (unsigned char)(value >> 24);
  bytes[offset + 1] = (unsigned char)(value >> 16);
  bytes[offset + 2] = (unsigned char)(value >> 8);
  bytes[offset + 3] = (unsigned char)value;
}

static int is_tag(unsigned type) { return type == m.tag_type[0] || type == m.tag_type[1]; }

static void parse_header(const unsigned char *in, int len, parse_t *p) {
  int offset = 12;
  unsigned type;
  int found_bottom = 0;

  memset(p, 0, sizeof(*p));

  /* Tags */
  if (len < offset + 2) {
    p->cause = CAL_CAUSE_TRUNCATED;
    return;
  }
  type = get16(in, offset);
  while (is_tag(type)) {
    if (p->tags == MAX_TAGS) {
      p->cause = CAL_CAUSE_TAG_DEPTH;
      return;
    }
    p->tags++;
    offset += 4;
    if (len < offset + 2) {
      p->cause = CAL_CAUSE_TRUNCATED;
      return;
    }
    type = get16(in, offset);
  }
  if (type != m.etype) {
    p->cause = CAL_CAUSE_NOT_MPLS;
    return;
  }

  /* Labels */
  offset += 2;
  p->label_offset = offset;
  while (p->labels < MAX_LABELS && !found_bottom) {
    unsigned word;
    if (len < offset + 4) {
      p->cause = CAL_CAUSE_TRUNCATED;
      return;
    }
    word = get32(in, offset);
    if (p->labels == 0) {
      p->top_label = word >> 12;
      p->top_tc = (word >> 9) & 0x7;
      p->top_bottom = (word >> 8) & 0x1;
      p->top_ttl = word & 0xFF;
    }
    found_bottom = (word >> 8) & 0x1;
    p->labels++;
    offset += 4;
  }
  if (!found_bottom) {
    /* Whether the byte after a fourth label without S is needed is open. */
    p->cause = CAL_CAUSE_STACK_DEPTH;
    p->unsure = len < offset + 1;
    return;
  }
  if (len < offset + 1) {
    p->cause = CAL_CAUSE_TRUNCATED;
    return;
  }
  p->nibble = in[offset] >> 4;

  if (p->top_label < RESERVED_LABELS) {
    p->cause = CAL_CAUSE_RESERVED_LABEL;
  } else if (p->top_ttl <= 1) {
    p->cause = CAL_CAUSE_TTL_EXPIRED;
  }
}

static int start_action(unsigned cause) {
  switch (cause) {
    case CAL_CAUSE_NONE:
      return CAL_ACT_FORWARD;
    case CAL_CAUSE_NOT_MPLS:
    case CAL_CAUSE_RESERVED_LABEL:
    case CAL_CAUSE_TTL_EXPIRED:
    case CAL_CAUSE_OUT_OF_BLOCK:
    case CAL_CAUSE_POP_PAYLOAD:
      return CAL_ACT_PUNT;
    default:
      return CAL_ACT_DROP;
  }
}

/* EDITING */
static unsigned make_label(unsigned label, unsigned tc, unsigned bottom, unsigned ttl) {
  return ((label & LABEL_MASK) << 12) | ((tc & 0x7) << 9) | ((bottom & 0x1) << 8) | (ttl & 0xFF);
}

static int edit(const unsigned char *in, int len, const parse_t *p, const slot_t *slot,
                unsigned char *out, int *ttl, int *ttl_valid) {
  int top = p->label_offset;
  unsigned ttl_next = (p->top_ttl - 1) & 0xFF;
  unsigned push_ttl = slot->ttl_pipe ? m.pipe_ttl : ttl_next;
  unsigned push_tc = slot->tc_set ? slot->tc : p->top_tc;
  unsigned swapped = make_label(slot->swap_label, p->top_tc, p->top_bottom, ttl_next);
  int pushes = 0;
  int out_len;

  *ttl = 0;
  *ttl_valid = 0;
  memcpy(out, in, (size_t)top);

  if (slot->op == CAL_OP_POP) {
    memcpy(out + top, in + top + 4, (size_t)(len - top - 4));
    out_len = len - 4;
    if (p->top_bottom) {
      put16(out, top - 2, p->nibble == 4 ? 0x0800 : 0x86DD);
      if (!slot->ttl_pipe) {
        *ttl = (int)ttl_next;
        *ttl_valid = 1;
      }
    } else {
      unsigned exposed = get32(out, top);
      unsigned exposed_ttl = slot->ttl_pipe ? (exposed & 0xFF) : ttl_next;
      unsigned exposed_tc = slot->tc_set ? slot->tc : p->top_tc;
      put32(out, top, make_label(exposed >> 12, exposed_tc, (exposed >> 8) & 1, exposed_ttl));
    }
    return out_len;
  }

  if (slot->op == CAL_OP_SWAP_PUSH2) {
    put32(out, top, make_label(slot->push_label2, push_tc, 0, push_ttl));
    pushes++;
  }
  if (slot->op == CAL_OP_SWAP_PUSH1 || slot->op == CAL_OP_SWAP_PUSH2) {
    put32(out, top + 4 * pushes, make_label(slot->push_label1, push_tc, 0, push_ttl));
    pushes++;
  }
  put32(out, top + 4 * pushes, swapped);
  memcpy(out + top + 4 * pushes + 4, in + top + 4, (size_t)(len - top - 4));
  out_len = len + 4 * pushes;
  return out_len;
}

/* EXPECTED STACK LINE */
static void format_expect(const unsigned char *frame, int len, int action, int tags,
                          unsigned frame_id) {
  static const char output_name[] = "MPD";
  int used;
  int offset = 12 + 4 * tags;
  int labels = 0;
  unsigned type;

  used = snprintf(m.expect, sizeof(m.expect), "%08x %c", frame_id, output_name[action]);
  if (action == CAL_ACT_DROP || len < offset + 2) {
    return;
  }
  type = get16(frame, offset);
  used += snprintf(m.expect + used, sizeof(m.expect) - (size_t)used, " %04x", type);
  if (type != m.etype) {
    return;
  }
  offset += 2;
  while (offset + 4 <= len && labels < MAX_LABELS + 2 && used < EXPECT_LINE_MAX - 40) {
    unsigned word = get32(frame, offset);
    used += snprintf(m.expect + used, sizeof(m.expect) - (size_t)used, " %u/%u/%u/%u", word >> 12,
                     (word >> 9) & 0x7, (word >> 8) & 0x1, word & 0xFF);
    labels++;
    offset += 4;
    if ((word >> 8) & 0x1) {
      break;
    }
  }
}

const char *cal_ref_expect_line(void) { return m.expect; }

/* FRAMES */
int cal_ref_frame_buf(unsigned seq, const unsigned char *in, int in_len, int flags,
                      unsigned char *out, int *out_len, int *nh, int *ttl, int *ttl_valid,
                      int *cause) {
  parse_t p;
  const slot_t *slot = NULL;
  unsigned base = 0;
  int action;
  int result;
  int edited_len = 0;
  unsigned frame_id;

  *out_len = 0;
  *nh = 0;
  *ttl = 0;
  *ttl_valid = 0;
  *cause = 0;
  m.expect[0] = '\0';
  if (m.entries == 0 || in_len < 0 || in_len > FRAME_BYTES_MAX) {
    return CAL_REF_E_ARGUMENT;
  }

  /* Start cause */
  parse_header(in, in_len, &p);
  if (p.cause == CAL_CAUSE_NONE) {
    unsigned index;
    if (base_for(seq, &base) != 0) {
      return CAL_REF_E_BOUNDARY;
    }
    index = (p.top_label - base) & LABEL_MASK;
    if (p.top_label < base || index >= m.entries) {
      p.cause = CAL_CAUSE_OUT_OF_BLOCK;
    } else {
      if (slot_for(seq, index, &slot) != 0) {
        return CAL_REF_E_BOUNDARY;
      }
      /* Operations 5 to 7 are stored as given and miss like INVALID. */
      if (slot == NULL || slot->op == CAL_OP_INVALID || slot->op > CAL_OP_SWAP_PUSH2) {
        p.cause = CAL_CAUSE_ILM_MISS;
      } else if (slot->op == CAL_OP_POP && p.top_bottom && p.nibble != 4 && p.nibble != 6) {
        p.cause = CAL_CAUSE_POP_PAYLOAD;
      }
    }
  }
  action = start_action(p.cause);

  if (action == CAL_ACT_FORWARD) {
    edited_len = edit(in, in_len, &p, slot, out, ttl, ttl_valid);
    *nh = (int)slot->nh;
  } else {
    memcpy(out, in, (size_t)in_len);
    edited_len = in_len;
  }
  result = 0;

  /* End cause */
  if (flags & (CAL_FRAME_ABORT | CAL_FRAME_OVERFLOW)) {
    if (action == CAL_ACT_FORWARD) {
      result |= CAL_ACT_PARTIAL;
    }
    p.cause = (flags & CAL_FRAME_ABORT) ? CAL_CAUSE_CONTRACT : CAL_CAUSE_OVERFLOW;
    action = CAL_ACT_DROP;
  } else if ((flags & CAL_FRAME_MAC_ERROR) && action != CAL_ACT_FORWARD) {
    p.cause = CAL_CAUSE_MAC_ERROR;
    action = CAL_ACT_DROP;
  } else if ((flags & CAL_FRAME_PUNT_OVERFLOW) && action == CAL_ACT_PUNT) {
    p.cause = CAL_CAUSE_PUNT_OVERFLOW;
    action = CAL_ACT_DROP;
  } else if (p.unsure) {
    result |= CAL_ACT_UNSURE;
  }

  if (action == CAL_ACT_DROP && !(result & CAL_ACT_PARTIAL)) {
    *out_len = 0;
  } else {
    *out_len = edited_len;
  }
  if (action != CAL_ACT_FORWARD) {
    *nh = 0;
    *ttl = 0;
    *ttl_valid = 0;
  }
  *cause = (int)p.cause;

  /* Counters */
  if (action == CAL_ACT_FORWARD) {
    m.counters[CAL_COUNT_FORWARD]++;
    if (flags & CAL_FRAME_MAC_ERROR) {
      m.counters[CAL_COUNT_FORWARD_MAC_ERROR]++;
    }
  } else {
    record_frame_cause(p.cause, seq);
  }

  frame_id = in_len >= 4 ? get32(in, in_len - 4) : 0;
  format_expect(out, edited_len, action, p.tags, frame_id);
  return result | action;
}

void cal_ref_in_byte(int index, int value) {
  if (index >= 0 && index < FRAME_BYTES_MAX) {
    m.in_stage[index] = (unsigned char)value;
  }
}

int cal_ref_frame_staged(unsigned seq, int in_len, int flags, int *out_len, int *nh, int *ttl,
                         int *ttl_valid, int *cause) {
  return cal_ref_frame_buf(seq, m.in_stage, in_len, flags, m.out_stage, out_len, nh, ttl,
                           ttl_valid, cause);
}

int cal_ref_out_byte(int index) {
  if (index < 0 || index >= FRAME_BYTES_MAX + 8) {
    return -1;
  }
  return m.out_stage[index];
}

/* INPUT CONTRACT */
void cal_ref_refused(unsigned cause) {
  if (cause == CAL_CAUSE_CONTRACT || cause == CAL_CAUSE_OVERFLOW) {
    record_input_cause(cause, (int)cause);
  }
}

void cal_ref_contract_event(void) {
  record_input_cause(CAL_CAUSE_CONTRACT, CAL_COUNT_CONTRACT_EVENT);
}

/* The place of each admitted frame's start, kept by number */
static void note_start(void) {
  if (m.starts == m.frame_room) {
    unsigned room = m.frame_room ? 2 * m.frame_room : 4096;
    frame_place_t *grown = (frame_place_t *)realloc(m.frames, sizeof(frame_place_t) * (size_t)room);
    if (grown == NULL) {
      fprintf(stderr, "cal_ref: no memory for the places of %u frames\n", room);
      exit(1);
    }
    m.frames = grown;
    m.frame_room = room;
  }
  m.frames[m.starts].place = m.place_now;
  m.frames[m.starts].cause = CAL_CAUSE_NONE;
  m.starts++;
}

/* Flags of segments that are not valid are ignored. */
unsigned cal_ref_beat(unsigned valid, unsigned start, unsigned end, unsigned empty) {
  unsigned events = 0;
  int starts = 0;
  int s;

  m.beats++;
  for (s = 0; s < 4; s++) {
    unsigned event = 0;
    int is_start = (start >> s) & 1;
    int is_end = (end >> s) & 1;
    unsigned seg_empty = (empty >> (5 * s)) & 0x1F;

    if (!((valid >> s) & 1)) {
      continue;
    }
    m.place_now = m.beats * 4 + (unsigned)s;
    if (is_start) {
      starts++;
      if (m.contract_mode == MODE_FRAME) {
        event |= CAL_SEG_ABORT;
      }
      m.hunt_run_open = 0;
      if (starts >= 3 || is_end || seg_empty != 0) {
        event |= CAL_SEG_REFUSE;
        cal_ref_refused(CAL_CAUSE_CONTRACT);
        m.contract_mode = is_end ? MODE_HUNT : MODE_REFUSED;
      } else {
        event |= CAL_SEG_START;
        note_start();
        m.contract_mode = MODE_FRAME;
      }
    } else if (m.contract_mode == MODE_FRAME) {
      if (is_end) {
        event |= CAL_SEG_END;
        m.contract_mode = MODE_HUNT;
      } else if (seg_empty != 0) {
        /* The event counts at the violation, and the hunt that follows adds none. */
        event |= CAL_SEG_ABORT | CAL_SEG_DISCARD | CAL_SEG_RUN;
        cal_ref_contract_event();
        m.contract_mode = MODE_HUNT;
        m.hunt_run_open = 1;
      }
    } else if (m.contract_mode == MODE_REFUSED) {
      if (is_end) {
        m.contract_mode = MODE_HUNT;
      } else if (seg_empty != 0) {
        event |= CAL_SEG_UNSURE;
        m.contract_mode = MODE_HUNT;
        m.hunt_run_open = 1;
      }
    } else {
      event |= CAL_SEG_DISCARD;
      if (!m.hunt_run_open) {
        event |= CAL_SEG_RUN;
        m.hunt_run_open = 1;
        cal_ref_contract_event();
      }
    }
    events |= event << (8 * s);
  }
  return events;
}
