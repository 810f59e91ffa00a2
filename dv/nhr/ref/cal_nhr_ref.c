#include "cal_nhr_ref.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define KEY_BYTES 64
#define WINDOW_BYTES 96
#define STORED_BYTES 16384 /* frame bytes kept for the key line, the hash needs 96 */
#define GROUPS 1024
#define CMD_FIFO_DEPTH 16
#define CMD_LEVEL_EXCESS 15
#define TXN_ENTRY_LIMIT 256
#define K_MAX 12
#define CRC_POLY 0x04C11DB7u
#define NEVER 0xFFFFFFFFu
#define OUTCOMES_MAX 256
#define VERSIONS_MAX 16
#define TEXT_MAX 4096

/* Cycles from window completion to the select stage, and from select to output start */
#define WINDOW_TO_SELECT 18
#define SELECT_TO_OUT 3
#define EVENT_TO_SELECT 2
#define COMMAND_TO_SELECT 2

/* No pipe stalls, so a boundary passes within 200 cycles of its commit. A frame therefore ends its
   path read, and with it every table read, at most 200 cycles after it takes its number, and
   selects in the row after. */
#define NUMBER_TO_PATH_READ 200
#define PATH_READ_TO_SELECT 1

#define KIND_NONE 0
#define KIND_IPV4 1
#define KIND_IPV6 2
#define KIND_MAC 3
#define KIND_ENTROPY 4

#define PLANT_SEL 0x01u
#define PLANT_PEND 0x02u
#define PLANT_TAG 0x04u
#define PLANT_LIVE 0x08u
#define PLANT_DONE 0x10u

#define FIELDS_LABELS 0x01u
#define FIELDS_ADDRESSES 0x02u
#define FIELDS_PROTOCOL 0x04u
#define FIELDS_PORTS 0x08u
#define FIELDS_MAC 0x10u

/* TYPES */
typedef struct {
  unsigned type;
  unsigned index;
  unsigned k;
} slot_t;

typedef struct {
  int commit; /* -1 for the content after reset */
  slot_t slot;
} version_t;

typedef struct {
  version_t *list;
  int head;
  int count;
  int room;
} entry_history_t;

typedef struct {
  unsigned id;
  unsigned serial; /* push order of the COMMIT */
  int boundary_known;
  unsigned boundary;
  int retired;
  unsigned retired_cycle;
  int has_before; /* a frame that must lie below the boundary */
  unsigned before_max;
  int has_after; /* a frame that must lie at or past it */
  unsigned after_min;
} commit_t;

/* A plain write, or a protection change, with the cycles in which it can take effect */
typedef struct {
  unsigned long long a;
  unsigned long long b;
  unsigned serial; /* push order, for the settle cycle */
  unsigned first_cycle;
  int is_event;
  int maybe; /* an UP that may have been refused */
  int noop;  /* an UP that was refused */
} change_t;

typedef struct {
  unsigned long long a; /* settled value; for protection, mask of possible down values */
  unsigned long long b;
  change_t *list;
  int head;
  int count;
  int room;
} word_history_t;

typedef struct {
  unsigned group;
  unsigned serial;
  int flag_at_push;
  int event_after;
  int clear_after;
} pending_up_t;

typedef struct {
  unsigned serial_limit;
  unsigned cycle;
} settle_t;

typedef struct {
  int forwarded;
  unsigned dest;
  unsigned adj;
  int backup;
  int cause;
  int position; /* NH content: 0 settled, then one for each commit of unknown boundary */
} outcome_t;

/* A drop whose cause depends on the side of a boundary not yet reported */
typedef struct {
  unsigned seq;
  unsigned long long place;
  int low; /* NH content positions still possible */
  int high;
  int commits[VERSIONS_MAX];
  unsigned causes_at[VERSIONS_MAX];
  unsigned causes;
  int counted; /* under one cause already, so the boundary can only refuse it */
} open_drop_t;

enum { MODE_HUNT, MODE_FRAME, MODE_REFUSED };

/* MODEL STATE */
static struct {
  unsigned nh_entries;
  unsigned buckets;
  unsigned paths;
  unsigned etype;
  unsigned tag_type[2];
  unsigned hash_fields;
  unsigned seed;
  unsigned cmd[4];
  unsigned cmd_bytes[4]; /* bytes written since reset, by strobe */
  unsigned irq_enable;
  unsigned irq_enable_bytes;

  entry_history_t *nh;
  word_history_t *bucket;
  word_history_t *path;
  word_history_t prot[GROUPS];
  unsigned char flag[GROUPS];
  unsigned last_event_cycle[GROUPS];
  unsigned char flag_unsure[GROUPS];

  commit_t *commits;
  int commit_count;
  int commit_room;

  unsigned *staged_stamp;
  slot_t *staged_slot;
  unsigned char *planted; /* PLANT_ bits of the control nibble, by NH entry */
  slot_t *planted_slot;   /* two per NH entry */
  unsigned open_stamp;
  unsigned open_entries[TXN_ENTRY_LIMIT];
  int open_count;
  int open_poisoned;
  unsigned open_id;
  unsigned last_id;
  unsigned last_boundary;
  unsigned last_state;

  unsigned err_flags;
  unsigned err_unsure;
  int up_maybe; /* an UP whose refusal timing left open, until ERR_UP_REFUSED is cleared */

  unsigned serial;
  settle_t *settles;
  int settle_count;
  int settle_room;
  pending_up_t *pending;
  int pending_count;
  int pending_room;
  open_drop_t *open_drops;
  int open_drop_count;
  int open_drop_room;

  unsigned long long counters[CAL_NHR_COUNTERS];
  unsigned long long spread[CAL_NHR_COUNTERS];

  unsigned long long beats;
  unsigned long long *start_place; /* by frame number */
  unsigned starts;
  unsigned start_room;
  int contract_mode;
  int hunt_run_open;

  int sticky_valid;
  unsigned long long sticky_place;
  unsigned sticky_mask;

  unsigned last_window_cycle;

  unsigned char frame[STORED_BYTES];
  outcome_t outcomes[OUTCOMES_MAX];
  int outcome_count;
  char text[TEXT_MAX];
  char key_text[2 * KEY_BYTES + 1];
  char line[2 * KEY_BYTES + 2 + 2 * STORED_BYTES + 1];
} m;

static const char *const cause_names[] = {"NONE",           "CONTRACT",     "NH_RANGE", "NH_MISS",
                                          "BUCKET_INVALID", "PATH_INVALID", "PATH_DOWN"};

static int seq_at_or_after(unsigned seq, unsigned boundary) {
  return (int32_t)(seq - boundary) >= 0;
}

static void *grow(void *array, int *room, size_t size, int minimum) {
  int wanted = *room ? 2 * *room : minimum;
  void *grown = realloc(array, size * (size_t)wanted);
  if (grown == NULL) {
    fprintf(stderr, "cal_nhr_ref: out of memory\n");
    exit(1);
  }
  *room = wanted;
  return grown;
}

/* HOPS AND BUCKETS, PACKED AS IN THE TABLES */
static unsigned long long hop_pack(unsigned valid, unsigned group, unsigned adj, unsigned dest) {
  return ((unsigned long long)(valid & 1) << 38) | ((unsigned long long)(group & 0x3FF) << 28) |
         ((unsigned long long)(adj & 0xFFFF) << 12) | (dest & 0xFFF);
}

#define HOP_VALID(hop) ((unsigned)((hop) >> 38) & 1u)
#define HOP_GROUP(hop) ((unsigned)((hop) >> 28) & 0x3FFu)
#define HOP_ADJ(hop) ((unsigned)((hop) >> 12) & 0xFFFFu)
#define HOP_DEST(hop) ((unsigned)(hop)&0xFFFu)

/* SETTLE CYCLES */
static unsigned settled_by(unsigned serial) {
  int low = 0;
  int high = m.settle_count;

  while (low < high) {
    int middle = (low + high) / 2;
    if (m.settles[middle].serial_limit > serial) {
      high = middle;
    } else {
      low = middle + 1;
    }
  }
  return low < m.settle_count ? m.settles[low].cycle : NEVER;
}

static unsigned add_cycles(unsigned cycle, unsigned extra) {
  return cycle >= NEVER - extra ? NEVER : cycle + extra;
}

/* Last cycle in which a change may still be unseen, and first in which it may be seen */
static unsigned change_last(const change_t *change, unsigned after_settle) {
  if (change->is_event) {
    return change->first_cycle;
  }
  return add_cycles(settled_by(change->serial), after_settle);
}

/* A plain write pushed before a COMMIT has landed by the time that commit flips, so every frame
   at or past its boundary sees it. landed_serial is the push order of that COMMIT, 0 for none. */
static int change_certain(const change_t *change, unsigned earliest, unsigned after_settle,
                          unsigned landed_serial) {
  if (!change->is_event && change->serial < landed_serial) {
    return 1;
  }
  return change_last(change, after_settle) <= earliest;
}

/* WORD HISTORIES */
static void word_append(word_history_t *word, const change_t *change) {
  if (word->count == word->room) {
    word->list = (change_t *)grow(word->list, &word->room, sizeof(change_t), 4);
  }
  word->list[word->count++] = *change;
}

static void prot_fold_value(word_history_t *word, const change_t *change) {
  unsigned long long value = 1ull << change->a;
  if (!change->noop) {
    word->a = change->maybe ? word->a | value : value;
  }
}

/* Folds in the changes that every frame from now on sees. Windows complete in number order. */
static void word_fold(word_history_t *word, unsigned earliest, unsigned after_settle,
                      unsigned landed_serial, int prot) {
  while (word->head < word->count &&
         change_certain(&word->list[word->head], earliest, after_settle, landed_serial)) {
    if (prot) {
      prot_fold_value(word, &word->list[word->head]);
    } else {
      word->a = word->list[word->head].a;
      word->b = word->list[word->head].b;
    }
    word->head++;
  }
  if (word->head == word->count) {
    word->head = 0;
    word->count = 0;
  }
}

/* Values a read in cycles earliest to latest can return, the settled one first */
static int word_values(const word_history_t *word, unsigned earliest, unsigned latest,
                       unsigned after_settle, unsigned landed_serial, unsigned long long *a,
                       unsigned long long *b, int room) {
  int count = 1;
  int i;

  a[0] = word->a;
  b[0] = word->b;
  for (i = word->head; i < word->count && count < room; i++) {
    const change_t *change = &word->list[i];
    if (change_certain(change, earliest, after_settle, landed_serial)) {
      count = 0;
    }
    if (count == 0 || change->first_cycle <= latest) {
      a[count] = change->a;
      b[count] = change->b;
      count++;
    }
  }
  return count;
}

/* Mask of the down values a select stage in cycles earliest to latest can see */
static unsigned prot_values(const word_history_t *word, unsigned earliest, unsigned latest) {
  unsigned mask = (unsigned)word->a;
  int i;

  for (i = word->head; i < word->count; i++) {
    const change_t *change = &word->list[i];
    unsigned value = 1u << change->a;
    if (change->noop) {
      continue;
    }
    if (change_last(change, COMMAND_TO_SELECT) <= earliest) {
      mask = change->maybe ? mask | value : value;
    } else if (change->first_cycle <= latest) {
      mask |= value;
    }
  }
  return mask;
}

/* STICKY */
static void sticky_name(unsigned long long place, unsigned mask) {
  if (!m.sticky_valid || place < m.sticky_place) {
    m.sticky_valid = 1;
    m.sticky_place = place;
    m.sticky_mask = mask;
  } else if (place == m.sticky_place) {
    m.sticky_mask |= mask;
  }
}

static unsigned long long frame_place(unsigned seq) {
  if (seq < m.starts) {
    return m.start_place[seq];
  }
  return ((unsigned long long)seq << 2) | 3;
}

/* SET-UP */
static int power_of_two(unsigned value, unsigned low, unsigned high) {
  return value >= low && value <= high && (value & (value - 1)) == 0;
}

static void open_reset(void) {
  m.open_stamp++;
  m.open_count = 0;
  m.open_poisoned = 0;
}

static void free_all(void) {
  unsigned i;
  int group;

  if (m.nh != NULL) {
    for (i = 0; i < m.nh_entries; i++) {
      free(m.nh[i].list);
    }
  }
  if (m.bucket != NULL) {
    for (i = 0; i < m.buckets; i++) {
      free(m.bucket[i].list);
    }
  }
  if (m.path != NULL) {
    for (i = 0; i < m.paths; i++) {
      free(m.path[i].list);
    }
  }
  for (group = 0; group < GROUPS; group++) {
    free(m.prot[group].list);
  }
  free(m.nh);
  free(m.bucket);
  free(m.path);
  free(m.commits);
  free(m.staged_stamp);
  free(m.staged_slot);
  free(m.planted);
  free(m.planted_slot);
  free(m.settles);
  free(m.pending);
  free(m.open_drops);
  free(m.start_place);
}

int cal_nhr_ref_init(unsigned nh_entries, unsigned buckets, unsigned paths) {
  int group;

  free_all();
  memset(&m, 0, sizeof(m));
  if (!power_of_two(nh_entries, 16, 65536) || !power_of_two(buckets, 16, 65536) ||
      !power_of_two(paths, 16, 65536)) {
    return CAL_NHR_E_ARGUMENT;
  }
  m.nh_entries = nh_entries;
  m.buckets = buckets;
  m.paths = paths;
  m.nh = (entry_history_t *)calloc(nh_entries, sizeof(entry_history_t));
  m.bucket = (word_history_t *)calloc(buckets, sizeof(word_history_t));
  m.path = (word_history_t *)calloc(paths, sizeof(word_history_t));
  m.staged_stamp = (unsigned *)calloc(nh_entries, sizeof(unsigned));
  m.staged_slot = (slot_t *)calloc(nh_entries, sizeof(slot_t));
  m.planted = (unsigned char *)calloc(nh_entries, 1);
  m.planted_slot = (slot_t *)calloc(2 * (size_t)nh_entries, sizeof(slot_t));
  if (m.nh == NULL || m.bucket == NULL || m.path == NULL || m.staged_stamp == NULL ||
      m.staged_slot == NULL || m.planted == NULL || m.planted_slot == NULL) {
    fprintf(stderr, "cal_nhr_ref: out of memory\n");
    exit(1);
  }

  /* Every group is down after reset */
  for (group = 0; group < GROUPS; group++) {
    m.prot[group].a = 2;
  }
  m.contract_mode = MODE_HUNT;
  cal_nhr_ref_config(0x8847, 0x8100, 0x88A8, 0x1F, 0);
  open_reset();
  return 0;
}

void cal_nhr_ref_config(unsigned etype, unsigned tag0, unsigned tag1, unsigned hash_fields,
                        unsigned seed) {
  m.etype = etype & 0xFFFF;
  m.tag_type[0] = tag0 & 0xFFFF;
  m.tag_type[1] = tag1 & 0xFFFF;
  m.hash_fields = hash_fields & 0x1F;
  m.seed = seed;
}

/* INPUT CONTRACT */
static void input_cause(unsigned long long place, int counter) {
  m.counters[counter]++;
  sticky_name(place, 1u << CAL_NHR_CAUSE_CONTRACT);
}

static void note_start(unsigned long long place) {
  if (m.starts == m.start_room) {
    int room = (int)m.start_room;
    m.start_place = (unsigned long long *)grow(m.start_place, &room, sizeof(unsigned long long), 4096);
    m.start_room = (unsigned)room;
  }
  m.start_place[m.starts++] = place;
}

/* Flags of segments that are not valid are ignored. */
unsigned cal_nhr_ref_beat(unsigned valid, unsigned start, unsigned end, unsigned empty) {
  unsigned events = 0;
  int starts = 0;
  int s;

  for (s = 0; s < 4; s++) {
    unsigned event = 0;
    int is_start = (start >> s) & 1;
    int is_end = (end >> s) & 1;
    unsigned seg_empty = (empty >> (5 * s)) & 0x1F;
    unsigned long long place = m.beats * 4 + (unsigned)s;

    if (!((valid >> s) & 1)) {
      continue;
    }
    if (is_start) {
      starts++;
      if (m.contract_mode == MODE_FRAME) {
        event |= CAL_NHR_SEG_ABORT;
      }
      m.hunt_run_open = 0;
      if (starts >= 3 || (!is_end && seg_empty != 0)) {
        event |= CAL_NHR_SEG_REFUSE;
        input_cause(place, CAL_NHR_CAUSE_CONTRACT);
        m.contract_mode = is_end ? MODE_HUNT : MODE_REFUSED;
      } else {
        event |= CAL_NHR_SEG_START;
        note_start(place);
        m.contract_mode = MODE_FRAME;
        if (is_end) {
          event |= CAL_NHR_SEG_END;
          m.contract_mode = MODE_HUNT;
        }
      }
    } else if (m.contract_mode == MODE_FRAME) {
      if (is_end) {
        event |= CAL_NHR_SEG_END;
        m.contract_mode = MODE_HUNT;
      } else if (seg_empty != 0) {
        event |= CAL_NHR_SEG_ABORT | CAL_NHR_SEG_DISCARD | CAL_NHR_SEG_RUN;
        input_cause(place, CAL_NHR_COUNT_CONTRACT_EVENT);
        m.contract_mode = MODE_HUNT;
        m.hunt_run_open = 1;
      }
    } else if (m.contract_mode == MODE_REFUSED) {
      if (is_end) {
        m.contract_mode = MODE_HUNT;
      } else if (seg_empty != 0) {
        /* The hunting run opens at this segment and counts here, so the rest of the frame adds none. */
        event |= CAL_NHR_SEG_DISCARD | CAL_NHR_SEG_RUN;
        input_cause(place, CAL_NHR_COUNT_CONTRACT_EVENT);
        m.contract_mode = MODE_HUNT;
        m.hunt_run_open = 1;
      }
    } else {
      event |= CAL_NHR_SEG_DISCARD;
      if (!m.hunt_run_open) {
        event |= CAL_NHR_SEG_RUN;
        m.hunt_run_open = 1;
        input_cause(place, CAL_NHR_COUNT_CONTRACT_EVENT);
      }
    }
    events |= event << (8 * s);
  }
  m.beats++;
  return events;
}

/* TRANSACTIONS */
static void version_append(unsigned index, int commit, const slot_t *slot) {
  entry_history_t *entry = &m.nh[index];

  if (entry->count + 1 >= entry->room) {
    entry->list = (version_t *)grow(entry->list, &entry->room, sizeof(version_t), 4);
  }
  if (entry->count == 0) {
    entry->list[0].commit = -1;
    memset(&entry->list[0].slot, 0, sizeof(slot_t));
    entry->count = 1;
  }
  entry->list[entry->count].commit = commit;
  entry->list[entry->count].slot = *slot;
  entry->count++;
}

static void end_commit(void) {
  commit_t *commit;
  int i;

  if (m.commit_count == m.commit_room) {
    m.commits = (commit_t *)grow(m.commits, &m.commit_room, sizeof(commit_t), 64);
  }
  commit = &m.commits[m.commit_count];
  memset(commit, 0, sizeof(*commit));
  commit->id = m.open_id;
  commit->serial = m.serial;
  for (i = 0; i < m.open_count; i++) {
    unsigned index = m.open_entries[i];
    version_append(index, m.commit_count, &m.staged_slot[index]);
  }
  m.commit_count++;
  m.last_id = m.open_id;
  m.last_state = CAL_NHR_STATE_COMMITTED;
  m.open_id++;
  open_reset();
}

static void end_abort(void) {
  m.last_id = m.open_id;
  m.last_state = CAL_NHR_STATE_ABORTED;
  m.open_id++;
  open_reset();
}

static int group_fits(unsigned base, unsigned k) {
  return k <= K_MAX && (base & ((1u << k) - 1)) == 0 && base + (1u << k) <= m.buckets;
}

static int refuse_stage(unsigned flag) {
  int result = (int)flag;

  if (!m.open_poisoned) {
    result |= CAL_NHR_PUSH_POISONS;
  }
  m.err_flags |= flag;
  m.open_poisoned = 1;
  return result;
}

static int do_stage(unsigned w0, unsigned w1) {
  unsigned nh = w0 & 0xFFFF;
  slot_t slot;
  int restage;

  slot.index = w1 & 0xFFFF;
  slot.k = (w1 >> 16) & 0xF;
  slot.type = (w1 >> 20) & 0x3;

  if (m.open_poisoned) {
    return refuse_stage(CAL_NHR_ERR_REFUSED_POISONED);
  }
  if (nh >= m.nh_entries) {
    return refuse_stage(CAL_NHR_ERR_STAGE_RANGE);
  }
  if (slot.type == 3 || (slot.type == CAL_NHR_SLOT_GROUP && !group_fits(slot.index, slot.k)) ||
      (slot.type == CAL_NHR_SLOT_PATH && slot.index >= m.paths)) {
    return refuse_stage(CAL_NHR_ERR_STAGE_SLOT);
  }
  /* The model follows no transaction through planted content */
  if (m.planted[nh] & PLANT_DONE) {
    return CAL_NHR_E_ARGUMENT;
  }
  restage = m.staged_stamp[nh] == m.open_stamp;
  if (!restage && m.open_count == TXN_ENTRY_LIMIT) {
    return refuse_stage(CAL_NHR_ERR_STAGE_LIMIT);
  }

  if (!restage) {
    m.staged_stamp[nh] = m.open_stamp;
    m.open_entries[m.open_count++] = nh;
  }
  m.staged_slot[nh] = slot;
  return 0;
}

static change_t new_change(unsigned long long a, unsigned long long b, unsigned cycle) {
  change_t change;

  memset(&change, 0, sizeof(change));
  change.a = a;
  change.b = b;
  change.serial = m.serial;
  change.first_cycle = cycle;
  return change;
}

static int do_bucket(unsigned w0, unsigned w1, unsigned w2, unsigned cycle) {
  unsigned first = w0 & 0xFFFF;
  unsigned count = ((w0 >> 16) & 3) + 1;
  unsigned valid = (w0 >> 20) & 0xF;
  unsigned path[4];
  unsigned i;

  path[0] = w1 & 0xFFFF;
  path[1] = w1 >> 16;
  path[2] = w2 & 0xFFFF;
  path[3] = w2 >> 16;

  if (first + count > m.buckets) {
    m.err_flags |= CAL_NHR_ERR_WRITE_RANGE;
    return (int)CAL_NHR_ERR_WRITE_RANGE;
  }
  for (i = 0; i < count; i++) {
    if (((valid >> i) & 1) && path[i] >= m.paths) {
      m.err_flags |= CAL_NHR_ERR_WRITE_RANGE;
      return (int)CAL_NHR_ERR_WRITE_RANGE;
    }
  }

  for (i = 0; i < count; i++) {
    change_t change = new_change(((valid >> i) & 1) << 16 | path[i], 0, cycle);
    word_append(&m.bucket[first + i], &change);
  }
  return 0;
}

static int do_path(unsigned w0, unsigned w1, unsigned w2, unsigned w3, unsigned cycle) {
  unsigned index = w0 & 0xFFFF;
  unsigned long long primary = hop_pack(w1 >> 28, w3, w1 >> 12, w1);
  unsigned long long backup = hop_pack(w2 >> 28, w3 >> 10, w2 >> 12, w2);
  change_t change;

  if (index >= m.paths) {
    m.err_flags |= CAL_NHR_ERR_WRITE_RANGE;
    return (int)CAL_NHR_ERR_WRITE_RANGE;
  }
  change = new_change(primary, backup, cycle);
  word_append(&m.path[index], &change);
  return 0;
}

static void up_unsure_update(void) {
  int open = m.up_maybe;
  int i;

  for (i = 0; i < m.pending_count; i++) {
    if (m.pending[i].flag_at_push || m.pending[i].event_after) {
      open = 1;
    }
  }
  if (open && !(m.err_flags & CAL_NHR_ERR_UP_REFUSED)) {
    m.err_unsure |= CAL_NHR_ERR_UP_REFUSED;
  } else {
    m.err_unsure &= ~CAL_NHR_ERR_UP_REFUSED;
  }
}

static int do_protection(unsigned opcode, unsigned w0, unsigned cycle) {
  unsigned group = w0 & 0x3FF;
  change_t change = new_change(opcode == CAL_NHR_OPC_DOWN ? 1 : 0, 0, cycle);
  pending_up_t *up;

  if (opcode == CAL_NHR_OPC_DOWN) {
    word_append(&m.prot[group], &change);
    return 0;
  }

  /* The UP's fate is known at the settle, unless an event or a clear meets it first */
  if (m.pending_count == m.pending_room) {
    m.pending = (pending_up_t *)grow(m.pending, &m.pending_room, sizeof(pending_up_t), 16);
  }
  up = &m.pending[m.pending_count++];
  up->group = group;
  up->serial = m.serial;
  up->flag_at_push = m.flag[group];
  up->event_after = 0;
  up->clear_after = 0;
  change.maybe = 1;
  word_append(&m.prot[group], &change);
  up_unsure_update();
  return 0;
}

int cal_nhr_ref_push(unsigned w0, unsigned w1, unsigned w2, unsigned w3, int refused_full,
                     unsigned cycle) {
  unsigned opcode = w3 >> 28;
  int result;

  if (m.nh_entries == 0) {
    return CAL_NHR_E_ARGUMENT;
  }

  /* CMD0 to CMD2 were written before the push, and a refused push leaves CMD3 as it was */
  m.cmd[0] = w0;
  m.cmd[1] = w1;
  m.cmd[2] = w2;
  m.cmd_bytes[0] = m.cmd_bytes[1] = m.cmd_bytes[2] = 0xF;
  if ((m.err_flags & CAL_NHR_ERR_PUSH_FULL) == 0 && !refused_full) {
    m.cmd[3] = w3;
    m.cmd_bytes[3] = 0xF;
  }
  if (m.err_flags & CAL_NHR_ERR_PUSH_FULL) {
    return CAL_NHR_PUSH_SLVERR;
  }
  if (refused_full) {
    result = CAL_NHR_PUSH_SLVERR | (int)CAL_NHR_ERR_PUSH_FULL;
    if (!m.open_poisoned) {
      result |= CAL_NHR_PUSH_POISONS;
    }
    m.err_flags |= CAL_NHR_ERR_PUSH_FULL;
    m.open_poisoned = 1;
    return result;
  }

  m.serial++;
  switch (opcode) {
    case CAL_NHR_OPC_NOP:
      return 0;
    case CAL_NHR_OPC_STAGE:
      return do_stage(w0, w1);
    case CAL_NHR_OPC_COMMIT:
      if (m.open_poisoned) {
        end_abort();
        return CAL_NHR_PUSH_ABORTS;
      }
      end_commit();
      return CAL_NHR_PUSH_COMMITS;
    case CAL_NHR_OPC_ABORT:
      end_abort();
      return CAL_NHR_PUSH_ABORTS;
    case CAL_NHR_OPC_BUCKET:
      return do_bucket(w0, w1, w2, cycle);
    case CAL_NHR_OPC_PATH:
      return do_path(w0, w1, w2, w3, cycle);
    case CAL_NHR_OPC_DOWN:
    case CAL_NHR_OPC_UP:
      return do_protection(opcode, w0, cycle);
    default:
      m.err_flags |= CAL_NHR_ERR_BAD_OPCODE;
      return (int)CAL_NHR_ERR_BAD_OPCODE;
  }
}

static change_t *find_change(word_history_t *word, unsigned serial) {
  int i;

  for (i = word->head; i < word->count; i++) {
    if (word->list[i].serial == serial && !word->list[i].is_event) {
      return &word->list[i];
    }
  }
  return NULL;
}

void cal_nhr_ref_settle(unsigned cycle) {
  int i;

  if (m.settle_count == m.settle_room) {
    m.settles = (settle_t *)grow(m.settles, &m.settle_room, sizeof(settle_t), 64);
  }
  m.settles[m.settle_count].serial_limit = m.serial + 1;
  m.settles[m.settle_count].cycle = cycle;
  m.settle_count++;

  /* UP outcomes */
  for (i = 0; i < m.pending_count; i++) {
    pending_up_t *up = &m.pending[i];
    change_t *change = find_change(&m.prot[up->group], up->serial);
    int refused = up->flag_at_push && !up->clear_after;
    int accepted = !up->flag_at_push && !up->event_after;

    if (refused) {
      m.err_flags |= CAL_NHR_ERR_UP_REFUSED;
      if (change != NULL) {
        change->noop = 1;
      }
    } else if (accepted) {
      if (change != NULL) {
        change->maybe = 0;
      }
    } else {
      m.up_maybe = 1;
    }
  }
  m.pending_count = 0;
  up_unsure_update();
}

/* CMD_STATUS LEVEL */
/* A level counts only commands pushed since the level last read zero, and can exceed the FIFO
   depth by at most 15 while writes wait to report landing. */
unsigned cal_nhr_ref_level_max(void) {
  unsigned settled = m.settle_count > 0 ? m.settles[m.settle_count - 1].serial_limit - 1 : 0;
  unsigned open = m.serial - settled;

  return open < CMD_FIFO_DEPTH + CMD_LEVEL_EXCESS ? open : CMD_FIFO_DEPTH + CMD_LEVEL_EXCESS;
}

static int commit_by_id(unsigned txn_id) {
  int i;

  for (i = m.commit_count - 1; i >= 0; i--) {
    if (m.commits[i].id == txn_id) {
      return i;
    }
  }
  return -1;
}

static unsigned one_cause(unsigned causes) {
  unsigned cause;

  for (cause = 1; cause <= CAL_NHR_CAUSE_PATH_DOWN; cause++) {
    if (causes == (1u << cause)) {
      return cause;
    }
  }
  return 0;
}

/* Moves drops that this boundary decides from the spread to their own counter. Returns 0 when a
   drop matches no side of it. */
static int narrow_open_drops(int commit, unsigned boundary) {
  int legal = 1;
  int kept = 0;
  int i;
  int j;

  for (i = 0; i < m.open_drop_count; i++) {
    open_drop_t *drop = &m.open_drops[i];
    unsigned causes = 0;
    unsigned cause;

    for (j = 1; j < VERSIONS_MAX; j++) {
      if (drop->commits[j] != commit) {
        continue;
      }
      if (seq_at_or_after(drop->seq, boundary)) {
        drop->low = drop->low > j ? drop->low : j;
      } else {
        drop->high = drop->high < j - 1 ? drop->high : j - 1;
      }
    }
    for (j = drop->low; j <= drop->high; j++) {
      causes |= drop->causes_at[j];
    }
    if (causes == 0) {
      legal = 0;
      continue;
    }
    if (drop->counted) {
      if (drop->low < drop->high) {
        m.open_drops[kept++] = *drop;
      }
      continue;
    }

    for (cause = 1; cause <= CAL_NHR_CAUSE_PATH_DOWN; cause++) {
      if ((drop->causes & ~causes) & (1u << cause)) {
        m.spread[cause]--;
      }
    }
    if (one_cause(causes)) {
      m.spread[one_cause(causes)]--;
      m.counters[one_cause(causes)]++;
    }
    if (m.sticky_valid && m.sticky_place == drop->place) {
      m.sticky_mask = causes;
    }
    drop->causes = causes;
    if (!one_cause(causes) && drop->low < drop->high) {
      m.open_drops[kept++] = *drop;
    }
  }
  m.open_drop_count = kept;
  return legal;
}

int cal_nhr_ref_boundary(unsigned txn_id, unsigned boundary) {
  int i = commit_by_id(txn_id);
  commit_t *commit;
  int legal = 1;

  if (i < 0 || m.commits[i].boundary_known) {
    return CAL_NHR_E_ARGUMENT;
  }
  commit = &m.commits[i];
  commit->boundary = boundary;
  commit->boundary_known = 1;
  if (i == m.commit_count - 1) {
    m.last_boundary = boundary;
  }

  /* Boundaries never go backwards, and frames already checked pinned their side */
  if (i > 0 && m.commits[i - 1].boundary_known &&
      !seq_at_or_after(boundary, m.commits[i - 1].boundary)) {
    legal = 0;
  }
  if (commit->has_before && seq_at_or_after(commit->before_max, boundary)) {
    legal = 0;
  }
  if (commit->has_after && !seq_at_or_after(commit->after_min, boundary)) {
    legal = 0;
  }
  if (!narrow_open_drops(i, boundary)) {
    legal = 0;
  }
  return legal ? 0 : CAL_NHR_E_ILLEGAL;
}

int cal_nhr_ref_retired(unsigned txn_id, unsigned cycle) {
  int i = commit_by_id(txn_id);

  if (i < 0 || !m.commits[i].boundary_known) {
    return CAL_NHR_E_ARGUMENT;
  }
  m.commits[i].retired = 1;
  m.commits[i].retired_cycle = cycle;
  if (i == m.commit_count - 1 && m.last_state == CAL_NHR_STATE_COMMITTED) {
    m.last_state = CAL_NHR_STATE_RETIRED;
  }
  return 0;
}

unsigned cal_nhr_ref_err_flags(void) { return m.err_flags; }
unsigned cal_nhr_ref_err_unsure(void) { return m.err_unsure; }

void cal_nhr_ref_err_clear(unsigned mask) {
  m.err_flags &= ~mask;
  m.err_unsure &= ~mask;
  if (mask & CAL_NHR_ERR_UP_REFUSED) {
    m.up_maybe = 0;
    up_unsure_update();
  }
}

unsigned cal_nhr_ref_open_id(void) { return m.open_id; }
unsigned cal_nhr_ref_last_id(void) { return m.last_id; }
unsigned cal_nhr_ref_last_boundary(void) { return m.last_boundary; }
unsigned cal_nhr_ref_last_state(void) { return m.last_state; }

unsigned cal_nhr_ref_open_status(void) {
  return (unsigned)m.open_count | ((unsigned)m.open_poisoned << 16);
}

/* PROTECTION */
void cal_nhr_ref_event(unsigned group, unsigned cycle) {
  change_t change = new_change(1, 0, add_cycles(cycle, EVENT_TO_SELECT));
  int i;

  group &= 0x3FF;
  change.is_event = 1;
  word_append(&m.prot[group], &change);
  m.flag[group] = 1;
  m.last_event_cycle[group] = cycle;
  m.counters[CAL_NHR_COUNT_PROT_EVENT]++;
  for (i = 0; i < m.pending_count; i++) {
    if (m.pending[i].group == group) {
      m.pending[i].event_after = 1;
    }
  }
  up_unsure_update();
}

/* An event in the cycle of the clear keeps the flag set. */
void cal_nhr_ref_flag_clear(unsigned window, unsigned mask, unsigned cycle) {
  unsigned bit;
  int i;

  for (bit = 0; bit < 32; bit++) {
    unsigned group = ((window & 31) << 5) | bit;
    if (!((mask >> bit) & 1) || !m.flag[group]) {
      continue;
    }
    if (m.last_event_cycle[group] == cycle) {
      continue;
    }
    m.flag[group] = 0;
    for (i = 0; i < m.pending_count; i++) {
      if (m.pending[i].group == group) {
        m.pending[i].clear_after = 1;
      }
    }
  }
}

static unsigned prot_now(unsigned group) {
  return prot_values(&m.prot[group], NEVER - 1, NEVER - 1);
}

unsigned cal_nhr_ref_prot_down(unsigned window) {
  unsigned bits = 0;
  unsigned bit;

  for (bit = 0; bit < 32; bit++) {
    if (prot_now(((window & 31) << 5) | bit) & 2) {
      bits |= 1u << bit;
    }
  }
  return bits;
}

unsigned cal_nhr_ref_prot_unsure(unsigned window) {
  unsigned bits = 0;
  unsigned bit;

  for (bit = 0; bit < 32; bit++) {
    unsigned group = ((window & 31) << 5) | bit;
    if (prot_now(group) == 3) {
      bits |= 1u << bit;
    }
  }
  return bits;
}

unsigned cal_nhr_ref_prot_flags(unsigned window) {
  unsigned bits = 0;
  unsigned bit;

  for (bit = 0; bit < 32; bit++) {
    if (m.flag[((window & 31) << 5) | bit]) {
      bits |= 1u << bit;
    }
  }
  return bits;
}

/* FLOW HASH */
static unsigned get16(const unsigned char *bytes, int offset) {
  return ((unsigned)bytes[offset] << 8) | bytes[offset + 1];
}

static unsigned get32(const unsigned char *bytes, int offset) {
  return (get16(bytes, offset) << 16) | get16(bytes, offset + 2);
}

/* Key bit 511 is bit 7 of byte 0. */
static void put_bits(unsigned char *key, int low_bit, int width, unsigned value) {
  int i;

  for (i = 0; i < width; i++) {
    int bit = low_bit + i;
    int byte = KEY_BYTES - 1 - bit / 8;
    if ((value >> i) & 1) {
      key[byte] |= (unsigned char)(1u << (bit % 8));
    }
  }
}

static void put_bytes(unsigned char *key, int low_bit, const unsigned char *bytes, int count) {
  memcpy(&key[KEY_BYTES - low_bit / 8 - count], bytes, (size_t)count);
}

static int fits(int offset, int size, int window) { return offset + size <= window; }

static void parse_ipv4(const unsigned char *frame, int o, int window, unsigned char *key) {
  unsigned fields = m.hash_fields;

  if ((fields & FIELDS_ADDRESSES) && fits(o + 12, 4, window)) {
    put_bytes(key, 224, &frame[o + 12], 4);
  }
  if ((fields & FIELDS_ADDRESSES) && fits(o + 16, 4, window)) {
    put_bytes(key, 96, &frame[o + 16], 4);
  }
  if ((fields & FIELDS_PROTOCOL) && fits(o + 9, 1, window)) {
    put_bits(key, 68, 8, frame[o + 9]);
  }
  if ((fields & FIELDS_PORTS) && fits(o, 10, window)) {
    unsigned ihl = frame[o] & 0xF;
    unsigned protocol = frame[o + 9];
    unsigned fragment = get16(frame, o + 6) & 0x3FFF;
    int ports = o + 4 * (int)ihl;
    if ((protocol == 6 || protocol == 17) && ihl >= 5 && fragment == 0 && fits(ports, 4, window)) {
      put_bits(key, 52, 16, get16(frame, ports));
      put_bits(key, 36, 16, get16(frame, ports + 2));
    }
  }
}

static void parse_ipv6(const unsigned char *frame, int o, int window, unsigned char *key) {
  unsigned fields = m.hash_fields;

  if ((fields & FIELDS_PROTOCOL) && fits(o, 4, window)) {
    put_bits(key, 76, 20, get32(frame, o) & 0xFFFFF);
  }
  if ((fields & FIELDS_PROTOCOL) && fits(o + 6, 1, window)) {
    put_bits(key, 68, 8, frame[o + 6]);
  }
  if ((fields & FIELDS_ADDRESSES) && fits(o + 8, 16, window)) {
    put_bytes(key, 224, &frame[o + 8], 16);
  }
  if ((fields & FIELDS_ADDRESSES) && fits(o + 24, 16, window)) {
    put_bytes(key, 96, &frame[o + 24], 16);
  }
  if ((fields & FIELDS_PORTS) && fits(o + 6, 1, window) &&
      (frame[o + 6] == 6 || frame[o + 6] == 17) && fits(o + 40, 4, window)) {
    put_bits(key, 52, 16, get16(frame, o + 40));
    put_bits(key, 36, 16, get16(frame, o + 42));
  }
}

static int parse_mpls(const unsigned char *frame, int o, int window, unsigned char *key) {
  int labels_on = (m.hash_fields & FIELDS_LABELS) != 0;
  int i;

  for (i = 0; i < 8; i++) {
    int at = o + 4 * i;
    unsigned word;
    unsigned label;
    int bottom;

    if (!fits(at, 4, window)) {
      return KIND_NONE;
    }
    word = get32(frame, at);
    label = word >> 12;
    bottom = (word >> 8) & 1;

    if (labels_on && label == 7 && !bottom && i < 7 && fits(at + 4, 4, window)) {
      memset(key, 0, KEY_BYTES);
      put_bits(key, 492, 20, get32(frame, at + 4) >> 12);
      return KIND_ENTROPY;
    }
    if (labels_on && label >= 16) {
      put_bits(key, 492 - 20 * i, 20, label);
    }
    if (bottom) {
      int payload = at + 4;
      if (!fits(payload, 1, window)) {
        return KIND_NONE;
      }
      if ((frame[payload] >> 4) == 4) {
        parse_ipv4(frame, payload, window, key);
        return KIND_IPV4;
      }
      if ((frame[payload] >> 4) == 6) {
        parse_ipv6(frame, payload, window, key);
        return KIND_IPV6;
      }
      return KIND_NONE;
    }
  }
  return KIND_NONE;
}

static int build_key(const unsigned char *frame, int len, unsigned char *key) {
  int window = len < WINDOW_BYTES ? len : WINDOW_BYTES;
  int type_at = 12;
  unsigned type;
  int tags;
  int kind;

  memset(key, 0, KEY_BYTES);
  if (!fits(type_at, 2, window)) {
    return KIND_NONE;
  }
  type = get16(frame, type_at);
  for (tags = 0; tags < 2 && (type == m.tag_type[0] || type == m.tag_type[1]); tags++) {
    type_at += 4;
    if (!fits(type_at, 2, window)) {
      return KIND_NONE;
    }
    type = get16(frame, type_at);
  }

  if (type == m.etype) {
    kind = parse_mpls(frame, type_at + 2, window, key);
  } else if (type == 0x0800) {
    parse_ipv4(frame, type_at + 2, window, key);
    kind = KIND_IPV4;
  } else if (type == 0x86DD) {
    parse_ipv6(frame, type_at + 2, window, key);
    kind = KIND_IPV6;
  } else {
    if (m.hash_fields & FIELDS_MAC) {
      put_bytes(key, 224, &frame[6], 6);
      put_bytes(key, 96, &frame[0], 6);
    }
    kind = KIND_MAC;
  }
  put_bits(key, 32, 4, (unsigned)kind);
  return kind;
}

static unsigned crc_key(const unsigned char *key) {
  unsigned crc = m.seed;
  int i;

  for (i = 511; i >= 0; i--) {
    unsigned bit = (key[KEY_BYTES - 1 - i / 8] >> (i % 8)) & 1;
    unsigned feedback = (crc >> 31) ^ bit;
    crc <<= 1;
    if (feedback) {
      crc ^= CRC_POLY;
    }
  }
  return crc;
}

unsigned cal_nhr_ref_hash_buf(const unsigned char *frame, int len, unsigned char key[64]) {
  build_key(frame, len, key);
  return crc_key(key);
}

/* FRAMES */
void cal_nhr_ref_in_byte(int index, int value) {
  if (index >= 0 && index < STORED_BYTES) {
    m.frame[index] = (unsigned char)value;
  }
}

static int clamp_len(int len) {
  if (len < 0) {
    return 0;
  }
  return len > STORED_BYTES ? STORED_BYTES : len;
}

unsigned cal_nhr_ref_hash(int len) {
  unsigned char key[KEY_BYTES];
  return cal_nhr_ref_hash_buf(m.frame, clamp_len(len), key);
}

static void hex(char *text, const unsigned char *bytes, int count) {
  static const char digits[] = "0123456789abcdef";
  int i;

  for (i = 0; i < count; i++) {
    text[2 * i] = digits[bytes[i] >> 4];
    text[2 * i + 1] = digits[bytes[i] & 15];
  }
  text[2 * count] = '\0';
}

const char *cal_nhr_ref_key(int len) {
  unsigned char key[KEY_BYTES];

  build_key(m.frame, clamp_len(len), key);
  hex(m.key_text, key, KEY_BYTES);
  return m.key_text;
}

const char *cal_nhr_ref_key_line(int len) {
  int count = clamp_len(len);

  cal_nhr_ref_key(count);
  memcpy(m.line, m.key_text, 2 * KEY_BYTES);
  m.line[2 * KEY_BYTES] = ' ';
  hex(&m.line[2 * KEY_BYTES + 1], m.frame, count);
  return m.line;
}

/* RESOLUTION */
static void add_outcome(int forwarded, unsigned long long hop, int backup, int cause, int position) {
  outcome_t *outcome;
  int i;

  for (i = 0; i < m.outcome_count; i++) {
    outcome = &m.outcomes[i];
    if (outcome->forwarded == forwarded && outcome->cause == cause &&
        outcome->position == position &&
        (!forwarded || (outcome->dest == HOP_DEST(hop) && outcome->adj == HOP_ADJ(hop) &&
                        outcome->backup == backup))) {
      return;
    }
  }
  if (m.outcome_count == OUTCOMES_MAX) {
    return;
  }
  outcome = &m.outcomes[m.outcome_count++];
  outcome->forwarded = forwarded;
  outcome->dest = forwarded ? HOP_DEST(hop) : 0;
  outcome->adj = forwarded ? HOP_ADJ(hop) : 0;
  outcome->backup = backup;
  outcome->cause = cause;
  outcome->position = position;
}

typedef struct {
  unsigned read_first;
  unsigned read_last;
  unsigned select_first;
  unsigned select_last;
  unsigned landed_serial;
} timing_t;

static void resolve_path(unsigned index, const timing_t *t, int position) {
  unsigned long long primary[16];
  unsigned long long backup[16];
  int count;
  int i;

  if (index >= m.paths) {
    add_outcome(0, 0, 0, CAL_NHR_CAUSE_PATH_INVALID, position);
    return;
  }
  word_fold(&m.path[index], t->read_first, 0, t->landed_serial, 0);
  count = word_values(&m.path[index], t->read_first, t->read_last, 0, t->landed_serial, primary,
                      backup, 16);
  for (i = 0; i < count; i++) {
    unsigned primary_down;
    unsigned backup_down;

    if (!HOP_VALID(primary[i])) {
      add_outcome(0, 0, 0, CAL_NHR_CAUSE_PATH_INVALID, position);
      continue;
    }
    primary_down = prot_values(&m.prot[HOP_GROUP(primary[i])], t->select_first, t->select_last);
    if (primary_down & 1) {
      add_outcome(1, primary[i], 0, 0, position);
    }
    if (!(primary_down & 2)) {
      continue;
    }
    if (!HOP_VALID(backup[i])) {
      add_outcome(0, 0, 0, CAL_NHR_CAUSE_PATH_DOWN, position);
      continue;
    }
    backup_down = prot_values(&m.prot[HOP_GROUP(backup[i])], t->select_first, t->select_last);
    if (backup_down & 1) {
      add_outcome(1, backup[i], 1, 0, position);
    }
    if (backup_down & 2) {
      add_outcome(0, 0, 0, CAL_NHR_CAUSE_PATH_DOWN, position);
    }
  }
}

static void resolve_slot(const slot_t *slot, unsigned hash, const timing_t *t, int position) {
  unsigned long long bucket[16];
  unsigned long long unused[16];
  unsigned index;
  int count;
  int i;

  if (slot->type == CAL_NHR_SLOT_PATH) {
    resolve_path(slot->index, t, position);
    return;
  }
  if (slot->type != CAL_NHR_SLOT_GROUP) {
    add_outcome(0, 0, 0, CAL_NHR_CAUSE_NH_MISS, position);
    return;
  }
  if (!group_fits(slot->index, slot->k)) {
    add_outcome(0, 0, 0, CAL_NHR_CAUSE_BUCKET_INVALID, position);
    return;
  }
  index = slot->index | (hash & ((1u << slot->k) - 1));
  word_fold(&m.bucket[index], t->read_first, 0, t->landed_serial, 0);
  count = word_values(&m.bucket[index], t->read_first, t->read_last, 0, t->landed_serial, bucket,
                      unused, 16);
  for (i = 0; i < count; i++) {
    if (!((bucket[i] >> 16) & 1)) {
      add_outcome(0, 0, 0, CAL_NHR_CAUSE_BUCKET_INVALID, position);
    } else {
      resolve_path((unsigned)bucket[i] & 0xFFFF, t, position);
    }
  }
}

/* The first commit numbered past this frame that has retired bounds its reads. */
static unsigned drain_limit(unsigned seq) {
  unsigned limit = NEVER;
  int i;

  for (i = m.commit_count - 1; i >= 0; i--) {
    const commit_t *commit = &m.commits[i];
    if (!commit->boundary_known) {
      continue;
    }
    if (seq_at_or_after(seq, commit->boundary)) {
      break;
    }
    if (commit->retired && commit->retired_cycle < limit) {
      limit = commit->retired_cycle;
    }
  }
  return limit;
}

/* The last commit at or below this frame's number */
static unsigned landed_serial(unsigned seq) {
  int i;

  for (i = m.commit_count - 1; i >= 0; i--) {
    const commit_t *commit = &m.commits[i];
    if (commit->boundary_known && seq_at_or_after(seq, commit->boundary)) {
      return commit->serial;
    }
  }
  return 0;
}

/* Committed tags the frame can hold, bit 0 for tag 0 and bit 1 for tag 1. Every commit flips the
   tag, so the tag is the parity of the commits at or below the frame's number. */
static unsigned frame_epochs(unsigned seq) {
  int low = 0;
  int high = m.commit_count;
  unsigned epochs = 0;
  int i;

  for (i = m.commit_count - 1; i >= 0; i--) {
    if (!m.commits[i].boundary_known) {
      continue;
    }
    if (seq_at_or_after(seq, m.commits[i].boundary)) {
      low = i + 1;
      break;
    }
    high = i;
  }
  for (i = low; i <= high && i <= low + 1; i++) {
    epochs |= 1u << (i & 1);
  }
  return epochs;
}

/* Planted control and slots choose the slot by the rule of the replicas */
static void resolve_planted(unsigned nh, unsigned seq, unsigned hash, const timing_t *t) {
  unsigned control = m.planted[nh];
  unsigned sel = control & PLANT_SEL;
  unsigned tag = (control & PLANT_TAG) ? 1 : 0;
  unsigned epochs = frame_epochs(seq);
  unsigned epoch;

  for (epoch = 0; epoch < 2; epoch++) {
    if (!((epochs >> epoch) & 1)) {
      continue;
    }
    if ((control & PLANT_PEND) && tag == epoch) {
      resolve_slot(&m.planted_slot[2 * nh + (sel ^ 1)], hash, t, 0);
    } else if (control & PLANT_LIVE) {
      resolve_slot(&m.planted_slot[2 * nh + sel], hash, t, 0);
    } else {
      add_outcome(0, 0, 0, CAL_NHR_CAUSE_NH_MISS, 0);
    }
  }
}

/* Content of one NH entry for a frame: the settled version, then one per unknown boundary */
static int nh_versions(unsigned nh, unsigned seq, const version_t **list, int *commits) {
  static const version_t empty = {-1, {0, 0, 0}};
  entry_history_t *entry = &m.nh[nh];
  int count = 0;
  int i;

  if (entry->count == 0) {
    list[0] = &empty;
    commits[0] = -1;
    return 1;
  }

  /* Frames come in number order, so versions behind a passed boundary are dropped for good */
  while (entry->head + 1 < entry->count) {
    const commit_t *next = &m.commits[entry->list[entry->head + 1].commit];
    if (!next->boundary_known || !seq_at_or_after(seq, next->boundary)) {
      break;
    }
    entry->head++;
  }

  list[count] = &entry->list[entry->head];
  commits[count++] = entry->list[entry->head].commit;
  for (i = entry->head + 1; i < entry->count && count < VERSIONS_MAX; i++) {
    const commit_t *commit = &m.commits[entry->list[i].commit];
    if (commit->boundary_known) {
      if (!seq_at_or_after(seq, commit->boundary)) {
        break;
      }
      count = 0;
    }
    list[count] = &entry->list[i];
    commits[count++] = entry->list[i].commit;
  }
  return count;
}

static int outcome_matches(const outcome_t *outcome, int forwarded, unsigned dest, unsigned adj,
                           int backup) {
  if (!forwarded) {
    return !outcome->forwarded;
  }
  return outcome->forwarded && outcome->dest == (dest & 0xFFF) && outcome->adj == (adj & 0xFFFF) &&
         outcome->backup == (backup != 0);
}

static void format_text(void) {
  size_t used = 0;
  int i;

  m.text[0] = '\0';
  for (i = 0; i < m.outcome_count && used + 64 < sizeof(m.text); i++) {
    const outcome_t *outcome = &m.outcomes[i];
    int written;
    if (outcome->forwarded) {
      written = snprintf(&m.text[used], sizeof(m.text) - used, "%sdest 0x%03x adj 0x%04x backup %d",
                         i ? " or " : "", outcome->dest, outcome->adj, outcome->backup);
    } else {
      written = snprintf(&m.text[used], sizeof(m.text) - used, "%sdrop %s", i ? " or " : "",
                         cause_names[outcome->cause]);
    }
    if (written > 0) {
      used += (size_t)written;
    }
  }
}

static void pin_boundaries(unsigned seq, const int *commits, int versions, int first, int last) {
  int j;

  for (j = 1; j < versions; j++) {
    commit_t *commit = &m.commits[commits[j]];
    if (last < j) {
      if (!commit->has_before || seq_at_or_after(seq, commit->before_max)) {
        commit->before_max = seq;
      }
      commit->has_before = 1;
    } else if (first >= j) {
      if (!commit->has_after || !seq_at_or_after(seq, commit->after_min)) {
        commit->after_min = seq;
      }
      commit->has_after = 1;
    }
  }
}

static void count_frame(unsigned seq, int flags, const outcome_t *chosen, unsigned causes) {
  unsigned long long place = frame_place(seq);
  int cause;

  if (chosen != NULL && chosen->forwarded) {
    m.counters[CAL_NHR_COUNT_FORWARD]++;
    if (chosen->backup) {
      m.counters[CAL_NHR_COUNT_BACKUP]++;
    }
    if (flags & CAL_NHR_FRAME_MAC_ERROR) {
      m.counters[CAL_NHR_COUNT_UPSTREAM_ERROR]++;
    }
    return;
  }

  /* Several possible causes widen each one's counter instead of picking one */
  if ((causes & (causes - 1)) == 0) {
    for (cause = 1; cause <= CAL_NHR_CAUSE_PATH_DOWN; cause++) {
      if (causes == (1u << cause)) {
        m.counters[cause]++;
      }
    }
  } else {
    for (cause = 1; cause <= CAL_NHR_CAUSE_PATH_DOWN; cause++) {
      if (causes & (1u << cause)) {
        m.spread[cause]++;
      }
    }
  }
  sticky_name(place, causes);
}

static void note_open_drop(unsigned seq, const int *commits, int versions, unsigned causes) {
  open_drop_t *drop;
  int i;

  if (m.open_drop_count == m.open_drop_room) {
    m.open_drops = (open_drop_t *)grow(m.open_drops, &m.open_drop_room, sizeof(open_drop_t), 64);
  }
  drop = &m.open_drops[m.open_drop_count++];
  memset(drop, 0, sizeof(*drop));
  drop->seq = seq;
  drop->place = frame_place(seq);
  drop->low = 0;
  drop->high = versions - 1;
  drop->causes = causes;
  drop->counted = one_cause(causes) != 0;
  for (i = 0; i < VERSIONS_MAX; i++) {
    drop->commits[i] = i < versions ? commits[i] : -2;
  }
  for (i = 0; i < m.outcome_count; i++) {
    if (!m.outcomes[i].forwarded) {
      drop->causes_at[m.outcomes[i].position] |= 1u << m.outcomes[i].cause;
    }
  }
}

int cal_nhr_ref_frame(unsigned seq, int len, unsigned nh, int flags, unsigned window_cycle,
                      unsigned out_cycle, int forwarded, unsigned dest, unsigned adj, int backup) {
  const version_t *versions[VERSIONS_MAX];
  int commits[VERSIONS_MAX];
  int version_count = 0;
  unsigned hash;
  unsigned causes = 0;
  timing_t t;
  int first = -1;
  int last = -1;
  int chosen = -1;
  int i;

  if (m.nh_entries == 0 || len < 0) {
    return CAL_NHR_E_ARGUMENT;
  }
  if (window_cycle < m.last_window_cycle) {
    return CAL_NHR_E_ARGUMENT;
  }
  m.last_window_cycle = window_cycle;
  m.outcome_count = 0;

  t.read_first = window_cycle;
  t.read_last = out_cycle > 0 ? out_cycle - 1 : 0;
  if (t.read_last > add_cycles(window_cycle, NUMBER_TO_PATH_READ)) {
    t.read_last = add_cycles(window_cycle, NUMBER_TO_PATH_READ);
  }
  if (drain_limit(seq) < t.read_last) {
    t.read_last = drain_limit(seq);
  }
  t.select_first = add_cycles(window_cycle, WINDOW_TO_SELECT);
  t.select_last = out_cycle > SELECT_TO_OUT ? out_cycle - SELECT_TO_OUT : 0;
  if (t.select_last > add_cycles(window_cycle, NUMBER_TO_PATH_READ + PATH_READ_TO_SELECT)) {
    t.select_last = add_cycles(window_cycle, NUMBER_TO_PATH_READ + PATH_READ_TO_SELECT);
  }
  if (t.select_last < t.select_first) {
    t.select_last = t.select_first;
  }
  t.landed_serial = landed_serial(seq);

  for (i = 0; i < GROUPS; i++) {
    if (m.prot[i].count) {
      word_fold(&m.prot[i], t.select_first, COMMAND_TO_SELECT, 0, 1);
    }
  }

  /* Resolution in the order of the causes */
  if (flags & CAL_NHR_FRAME_ABORT) {
    add_outcome(0, 0, 0, CAL_NHR_CAUSE_CONTRACT, 0);
  } else if ((nh & 0xFFFF) >= m.nh_entries) {
    add_outcome(0, 0, 0, CAL_NHR_CAUSE_NH_RANGE, 0);
  } else {
    hash = cal_nhr_ref_hash(len);
    if (m.planted[nh & 0xFFFF] & PLANT_DONE) {
      resolve_planted(nh & 0xFFFF, seq, hash, &t);
    } else {
      version_count = nh_versions(nh & 0xFFFF, seq, versions, commits);
      for (i = 0; i < version_count; i++) {
        resolve_slot(&versions[i]->slot, hash, &t, i);
      }
    }
  }

  /* Match the design's result */
  for (i = 0; i < m.outcome_count; i++) {
    if (outcome_matches(&m.outcomes[i], forwarded, dest, adj, backup)) {
      if (chosen < 0) {
        chosen = i;
      }
      if (first < 0 || m.outcomes[i].position < first) {
        first = m.outcomes[i].position;
      }
      if (m.outcomes[i].position > last) {
        last = m.outcomes[i].position;
      }
      if (!m.outcomes[i].forwarded) {
        causes |= 1u << m.outcomes[i].cause;
      }
    }
  }
  format_text();

  if (chosen < 0) {
    const outcome_t *expected = &m.outcomes[0];
    count_frame(seq, flags, expected, expected->forwarded ? 0 : 1u << expected->cause);
    return 0;
  }
  if (version_count > 1) {
    pin_boundaries(seq, commits, version_count, first, last);
  }
  count_frame(seq, flags, &m.outcomes[chosen], causes);
  if (version_count > 1 && !forwarded) {
    note_open_drop(seq, commits, version_count, causes);
  }
  return 1;
}

int cal_nhr_ref_expect(int *forwarded, int *dest, int *adj, int *backup, int *cause) {
  const outcome_t *outcome = &m.outcomes[0];

  if (m.outcome_count == 0) {
    return CAL_NHR_E_ARGUMENT;
  }
  *forwarded = outcome->forwarded;
  *dest = (int)outcome->dest;
  *adj = (int)outcome->adj;
  *backup = outcome->backup;
  *cause = outcome->cause;
  return m.outcome_count;
}

const char *cal_nhr_ref_expect_text(void) { return m.text; }

/* COUNTERS AND STICKY */
unsigned cal_nhr_ref_counter_lo(int index) {
  if (index < 0 || index >= CAL_NHR_COUNTERS) {
    return 0;
  }
  return (unsigned)m.counters[index];
}

unsigned cal_nhr_ref_counter_hi(int index) {
  if (index < 0 || index >= CAL_NHR_COUNTERS) {
    return 0;
  }
  return (unsigned)(m.counters[index] >> 32);
}

unsigned cal_nhr_ref_counter_spread(int index) {
  if (index < 0 || index >= CAL_NHR_COUNTERS) {
    return 0;
  }
  return (unsigned)m.spread[index];
}

unsigned cal_nhr_ref_sticky(void) {
  unsigned cause;

  if (!m.sticky_valid) {
    return 0;
  }
  for (cause = 1; cause <= CAL_NHR_CAUSE_PATH_DOWN; cause++) {
    if (m.sticky_mask & (1u << cause)) {
      return 0x80000000u | cause;
    }
  }
  return 0;
}

unsigned cal_nhr_ref_sticky_allowed(void) { return m.sticky_valid ? m.sticky_mask : 1u; }

void cal_nhr_ref_sticky_clear(void) {
  m.sticky_valid = 0;
  m.sticky_mask = 0;
  m.sticky_place = 0;
}

/* REGISTERS */
#define REG_ID 0x000u
#define REG_CONFIG 0x004u
#define REG_SIZES 0x008u
#define REG_ETYPE 0x010u
#define REG_TAG_TYPES 0x014u
#define REG_HASH_FIELDS 0x018u
#define REG_HASH_SEED 0x01Cu
#define REG_CMD0 0x020u
#define REG_CMD3 0x02Cu
#define REG_CMD_STATUS 0x030u
#define REG_ERR_FLAGS 0x034u
#define REG_OPEN_ID 0x040u
#define REG_OPEN_STATUS 0x044u
#define REG_LAST_ID 0x048u
#define REG_LAST_BOUNDARY 0x04Cu
#define REG_LAST_STATE 0x050u
#define REG_SEQ_NEXT 0x058u
#define REG_STICKY 0x060u
#define REG_IRQ_ENABLE 0x064u
#define REG_COUNTER 0x100u
#define REG_PROT_DOWN 0x400u
#define REG_PROT_FLAGS 0x480u
#define ID_VALUE 0xCA154E01u

static int in_range(unsigned addr, unsigned first, unsigned bytes) {
  return addr >= first && addr < first + bytes;
}

static unsigned log2_of(unsigned value) {
  unsigned bits = 0;

  while ((1u << bits) < value) {
    bits++;
  }
  return bits;
}

static unsigned strobe_mask(unsigned strb) {
  unsigned mask = 0;
  int byte;

  for (byte = 0; byte < 4; byte++) {
    if ((strb >> byte) & 1) {
      mask |= 0xFFu << (8 * byte);
    }
  }
  return mask;
}

static unsigned merge(unsigned old, unsigned data, unsigned strb) {
  unsigned mask = strobe_mask(strb);

  return (old & ~mask) | (data & mask);
}

/* Address bits 1:0 are ignored */
int cal_nhr_ref_reg_access(unsigned addr) {
  addr &= 0xFFCu;
  switch (addr) {
    case REG_ID:
    case REG_CONFIG:
    case REG_SIZES:
    case REG_CMD_STATUS:
    case REG_OPEN_ID:
    case REG_OPEN_STATUS:
    case REG_LAST_ID:
    case REG_LAST_BOUNDARY:
    case REG_LAST_STATE:
    case REG_SEQ_NEXT:
      return CAL_NHR_REG_RO;
    case REG_ETYPE:
    case REG_TAG_TYPES:
    case REG_HASH_FIELDS:
    case REG_HASH_SEED:
    case REG_CMD0:
    case REG_CMD0 + 4:
    case REG_CMD0 + 8:
    case REG_CMD3:
    case REG_IRQ_ENABLE:
      return CAL_NHR_REG_RW;
    case REG_ERR_FLAGS:
    case REG_STICKY:
      return CAL_NHR_REG_W1C;
    default:
      break;
  }
  if (in_range(addr, REG_COUNTER, 8 * CAL_NHR_COUNTERS) || in_range(addr, REG_PROT_DOWN, 4 * GROUPS / 32)) {
    return CAL_NHR_REG_RO;
  }
  if (in_range(addr, REG_PROT_FLAGS, 4 * GROUPS / 32)) {
    return CAL_NHR_REG_W1C;
  }
  return CAL_NHR_REG_UNMAPPED;
}

/* Bits that the register map names; an unmapped address reads zero in every bit */
unsigned cal_nhr_ref_reg_fields(unsigned addr) {
  addr &= 0xFFCu;
  switch (addr) {
    case REG_SIZES:
      return 0x00FFFFFFu;
    case REG_ETYPE:
      return 0xFFFFu;
    case REG_HASH_FIELDS:
      return 0x1Fu;
    case REG_CMD_STATUS:
      return 0x1011Fu;
    case REG_ERR_FLAGS:
      return 0xFFu;
    case REG_OPEN_STATUS:
      return 0x101FFu;
    case REG_LAST_STATE:
      return 0x3u;
    case REG_STICKY:
      return 0x80000007u;
    case REG_IRQ_ENABLE:
      return 0x3u;
    default:
      return 0xFFFFFFFFu;
  }
}

/* Returns 1 with the value where it is fixed by the sizes or by what was written, 0 where it
   depends on traffic and commands or is not specified (CMDn and IRQ_ENABLE before a write) */
int cal_nhr_ref_reg_known(unsigned addr, unsigned *value) {
  unsigned index;

  addr &= 0xFFCu;
  *value = 0;
  switch (cal_nhr_ref_reg_access(addr)) {
    case CAL_NHR_REG_UNMAPPED:
      return 1;
    default:
      break;
  }
  switch (addr) {
    case REG_ID:
      *value = ID_VALUE;
      return 1;
    case REG_CONFIG:
      *value = 8u << 24 | 6u << 16 | 4u << 8 | log2_of(m.nh_entries);
      return 1;
    case REG_SIZES:
      *value = log2_of(GROUPS) << 16 | log2_of(m.paths) << 8 | log2_of(m.buckets);
      return 1;
    case REG_ETYPE:
      *value = m.etype;
      return 1;
    case REG_TAG_TYPES:
      *value = m.tag_type[1] << 16 | m.tag_type[0];
      return 1;
    case REG_HASH_FIELDS:
      *value = m.hash_fields;
      return 1;
    case REG_HASH_SEED:
      *value = m.seed;
      return 1;
    case REG_IRQ_ENABLE:
      *value = m.irq_enable & 0x3u;
      return (m.irq_enable_bytes & 1) != 0;
    default:
      break;
  }
  if (addr >= REG_CMD0 && addr <= REG_CMD3) {
    index = (addr - REG_CMD0) / 4;
    *value = m.cmd[index];
    return m.cmd_bytes[index] == 0xF;
  }
  return 0;
}

/* A register write other than a push. Returns the answer, or CAL_NHR_E_ARGUMENT for CMD3, whose
   write goes through cal_nhr_ref_push. A PROT_FLAGS clear is left to the caller, which tells
   cal_nhr_ref_flag_clear at the edge the clear takes effect. */
int cal_nhr_ref_reg_write(unsigned addr, unsigned data, unsigned strb) {
  unsigned index;
  unsigned tags;

  addr &= 0xFFCu;
  strb &= 0xFu;
  switch (cal_nhr_ref_reg_access(addr)) {
    case CAL_NHR_REG_UNMAPPED:
    case CAL_NHR_REG_RO:
      return CAL_NHR_RESP_SLVERR;
    default:
      break;
  }
  switch (addr) {
    case REG_ETYPE:
      m.etype = merge(m.etype, data, strb) & 0xFFFFu;
      return CAL_NHR_RESP_OKAY;
    case REG_TAG_TYPES:
      tags = merge(m.tag_type[1] << 16 | m.tag_type[0], data, strb);
      m.tag_type[0] = tags & 0xFFFFu;
      m.tag_type[1] = tags >> 16;
      return CAL_NHR_RESP_OKAY;
    case REG_HASH_FIELDS:
      m.hash_fields = merge(m.hash_fields, data, strb) & 0x1Fu;
      return CAL_NHR_RESP_OKAY;
    case REG_HASH_SEED:
      m.seed = merge(m.seed, data, strb);
      return CAL_NHR_RESP_OKAY;
    case REG_IRQ_ENABLE:
      m.irq_enable = merge(m.irq_enable, data, strb);
      m.irq_enable_bytes |= strb;
      return CAL_NHR_RESP_OKAY;
    case REG_CMD3:
      return CAL_NHR_E_ARGUMENT;
    case REG_ERR_FLAGS:
      cal_nhr_ref_err_clear(data & strobe_mask(strb) & 0xFFu);
      return CAL_NHR_RESP_OKAY;
    case REG_STICKY:
      if ((strb & 0x8u) && (data >> 31)) {
        cal_nhr_ref_sticky_clear();
      }
      return CAL_NHR_RESP_OKAY;
    default:
      break;
  }
  if (addr >= REG_CMD0 && addr < REG_CMD3) {
    index = (addr - REG_CMD0) / 4;
    m.cmd[index] = merge(m.cmd[index], data, strb);
    m.cmd_bytes[index] |= strb;
  }
  return CAL_NHR_RESP_OKAY;
}

/* BACKDOOR CONTENT */
int cal_nhr_ref_plant_control(unsigned nh, int live, int tag, int pend, int sel) {
  if (nh >= m.nh_entries) {
    return CAL_NHR_E_ILLEGAL;
  }
  m.planted[nh] = (unsigned char)(PLANT_DONE | (live ? PLANT_LIVE : 0) | (tag ? PLANT_TAG : 0) |
                                  (pend ? PLANT_PEND : 0) | (sel ? PLANT_SEL : 0));
  return 0;
}

int cal_nhr_ref_plant_slot(unsigned nh, int slot, unsigned type, unsigned index, unsigned k) {
  slot_t *planted;

  if (nh >= m.nh_entries || slot < 0 || slot > 1) {
    return CAL_NHR_E_ILLEGAL;
  }
  planted = &m.planted_slot[2 * nh + (unsigned)slot];
  planted->type = type & 3;
  planted->index = index & 0xFFFF;
  planted->k = k & 0xF;
  m.planted[nh] |= PLANT_DONE;
  return 0;
}

int cal_nhr_ref_plant_bucket(unsigned bucket, int valid, unsigned path) {
  if (bucket >= m.buckets) {
    return CAL_NHR_E_ILLEGAL;
  }
  m.bucket[bucket].a = (unsigned long long)(valid != 0) << 16 | (path & 0xFFFF);
  return 0;
}

int cal_nhr_ref_plant_hop(unsigned path, int backup, int valid, unsigned group, unsigned adj,
                          unsigned dest) {
  unsigned long long hop;

  if (path >= m.paths) {
    return CAL_NHR_E_ILLEGAL;
  }
  hop = hop_pack(valid != 0, group, adj, dest);
  if (backup) {
    m.path[path].b = hop;
  } else {
    m.path[path].a = hop;
  }
  return 0;
}
