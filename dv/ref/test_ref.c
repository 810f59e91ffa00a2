#include <stdio.h>
#include <string.h>

#include "cal_ref.h"

#define FRAME_MAX 9300
#define RESERVED_TEST_LABELS 16

static int failures;
static int checks;

#define CHECK(condition)                                                 \
  do {                                                                   \
    checks++;                                                            \
    if (!(condition)) {                                                  \
      failures++;                                                        \
      printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #condition);        \
    }                                                                    \
  } while (0)

#define CHECK_EQ(actual, expected)                                                  \
  do {                                                                              \
    long long actual_value = (long long)(actual);                                   \
    long long expected_value = (long long)(expected);                               \
    checks++;                                                                       \
    if (actual_value != expected_value) {                                           \
      failures++;                                                                   \
      printf("FAIL %s:%d: %s is %lld (0x%llx), expected %lld (0x%llx)\n", __FILE__, \
             __LINE__, #actual, actual_value, actual_value, expected_value,         \
             expected_value);                                                       \
    }                                                                               \
  } while (0)

/* FRAME BUILDING */
typedef struct {
  unsigned char bytes[FRAME_MAX];
  int len;
} frame_t;

typedef struct {
  int action;
  int flags;
  int cause;
  int nh;
  int ttl;
  int ttl_valid;
  int len;
  unsigned char bytes[FRAME_MAX];
} result_t;

static unsigned label_word(unsigned label, unsigned tc, unsigned bottom, unsigned ttl) {
  return (label << 12) | (tc << 9) | (bottom << 8) | ttl;
}

static void put16(unsigned char *bytes, unsigned value) {
  bytes[0] = (unsigned char)(value >> 8);
  bytes[1] = (unsigned char)value;
}

static void put32(unsigned char *bytes, unsigned value) {
  bytes[0] = (unsigned char)(value >> 24);
  bytes[1] = (unsigned char)(value >> 16);
  bytes[2] = (unsigned char)(value >> 8);
  bytes[3] = (unsigned char)value;
}

static unsigned get32(const unsigned char *bytes) {
  return ((unsigned)bytes[0] << 24) | ((unsigned)bytes[1] << 16) | ((unsigned)bytes[2] << 8) |
         bytes[3];
}

/*
 * Builds a frame of len bytes: addresses, the tag types given, ethertype, the
 * label words given and a payload whose first byte is payload_first. Every
 * other byte is a counting pattern so that shifts show up.
 */
static void build(frame_t *frame, int len, const unsigned *tags, int tag_count, unsigned etype,
                  const unsigned *labels, int label_count, unsigned payload_first) {
  int offset = 12;
  int i;

  for (i = 0; i < len; i++) {
    frame->bytes[i] = (unsigned char)(i * 7 + 1);
  }
  for (i = 0; i < tag_count; i++) {
    put16(frame->bytes + offset, tags[i]);
    offset += 4;
  }
  put16(frame->bytes + offset, etype);
  offset += 2;
  for (i = 0; i < label_count && offset + 4 <= len; i++) {
    put32(frame->bytes + offset, labels[i]);
    offset += 4;
  }
  if (offset < len) {
    frame->bytes[offset] = (unsigned char)payload_first;
  }
  frame->len = len;
}

static void mpls(frame_t *frame, int len, int tag_count, const unsigned *labels, int label_count,
                 unsigned payload_first) {
  static const unsigned tags[] = {0x8100, 0x88A8, 0x8100};
  build(frame, len, tags, tag_count, 0x8847, labels, label_count, payload_first);
}

static void run(unsigned seq, const frame_t *frame, int flags, result_t *result) {
  int value = cal_ref_frame_buf(seq, frame->bytes, frame->len, flags, result->bytes, &result->len,
                                &result->nh, &result->ttl, &result->ttl_valid, &result->cause);
  result->action = value < 0 ? value : (value & CAL_ACT_MASK);
  result->flags = value < 0 ? 0 : (value & ~CAL_ACT_MASK);
}

/* COMMANDS */
static unsigned cmd_w0;
static unsigned cmd_w1;
static unsigned cmd_w2;
static unsigned cmd_w3;

static void encode(unsigned opcode, unsigned label, unsigned op, unsigned swap, unsigned push1,
                   unsigned push2, unsigned nh, unsigned ttl_pipe, unsigned tc_set, unsigned tc) {
  cmd_w0 = (label & 0xFFFFF) | (swap << 20);
  cmd_w1 = (swap >> 12) | (push1 << 8) | (push2 << 28);
  cmd_w2 = (push2 >> 4) | (nh << 16);
  cmd_w3 = op | (ttl_pipe << 3) | (tc_set << 4) | (tc << 5) | (opcode << 28);
}

static int stage(unsigned label, unsigned op, unsigned swap, unsigned push1, unsigned push2,
                 unsigned nh, unsigned ttl_pipe, unsigned tc_set, unsigned tc) {
  encode(CAL_OPC_STAGE, label, op, swap, push1, push2, nh, ttl_pipe, tc_set, tc);
  return cal_ref_push(cmd_w0, cmd_w1, cmd_w2, cmd_w3, 0);
}

static int swap_entry(unsigned label, unsigned swap, unsigned nh) {
  return stage(label, CAL_OP_SWAP, swap, 0, 0, nh, 0, 0, 0);
}

static int block(unsigned base) {
  encode(CAL_OPC_BLOCK, base, 0, 0, 0, 0, 0, 0, 0, 0);
  return cal_ref_push(cmd_w0, cmd_w1, cmd_w2, cmd_w3, 0);
}

static int commit(void) { return cal_ref_push(0, 0, 0, (unsigned)CAL_OPC_COMMIT << 28, 0); }

static int abort_txn(void) { return cal_ref_push(0, 0, 0, (unsigned)CAL_OPC_ABORT << 28, 0); }

/* Commits the open transaction and gives it the boundary. */
static void commit_at(unsigned boundary) {
  unsigned id = cal_ref_open_id();
  CHECK_EQ(commit(), CAL_PUSH_COMMITS);
  CHECK_EQ(cal_ref_boundary(id, boundary), 0);
}

static void fresh(void) {
  CHECK_EQ(cal_ref_init(4096), 0);
}

/* Label stack word of a SWAP frame at seq, or -1 when it is not forwarded. */
static long long swapped_label(unsigned seq, unsigned label) {
  frame_t frame;
  result_t result;
  unsigned stack[] = {label_word(label, 0, 1, 64)};

  mpls(&frame, 64, 0, stack, 1, 0x45);
  run(seq, &frame, 0, &result);
  if (result.action != CAL_ACT_FORWARD) {
    return -1;
  }
  return get32(result.bytes + 14) >> 12;
}

/* PARSING AND CAUSES */
static void test_swap_with_tags(void) {
  frame_t frame;
  result_t result;
  unsigned stack[] = {label_word(100, 5, 0, 64), label_word(777, 2, 1, 9)};
  int tags;

  fresh();
  CHECK_EQ(swap_entry(100, 200, 0x1234), 0);
  commit_at(0);

  for (tags = 0; tags <= 2; tags++) {
    int top = 14 + 4 * tags;
    mpls(&frame, 80, tags, stack, 2, 0x45);
    run((unsigned)tags, &frame, 0, &result);
    CHECK_EQ(result.action, CAL_ACT_FORWARD);
    CHECK_EQ(result.cause, 0);
    CHECK_EQ(result.nh, 0x1234);
    CHECK_EQ(result.len, 80);
    CHECK_EQ(get32(result.bytes + top), label_word(200, 5, 0, 63));
    CHECK(memcmp(result.bytes, frame.bytes, (size_t)top) == 0);
    CHECK(memcmp(result.bytes + top + 4, frame.bytes + top + 4, (size_t)(80 - top - 4)) == 0);
    CHECK_EQ(result.ttl_valid, 0);
  }
}

static void test_start_causes(void) {
  static const unsigned three_tags[] = {0x8100, 0x88A8, 0x8100};
  frame_t frame;
  result_t result;
  unsigned one[] = {label_word(100, 0, 1, 64)};
  unsigned deep[] = {label_word(100, 0, 0, 64), label_word(101, 0, 0, 64),
                     label_word(102, 0, 0, 64), label_word(103, 0, 0, 64),
                     label_word(104, 0, 1, 64)};
  unsigned reserved[] = {label_word(3, 0, 1, 0)};
  unsigned ttl_one[] = {label_word(100, 0, 1, 1)};
  unsigned ttl_zero[] = {label_word(100, 0, 1, 0)};
  unsigned outside[] = {label_word(4096, 0, 1, 64)};
  unsigned miss[] = {label_word(101, 0, 1, 64)};

  fresh();
  CHECK_EQ(swap_entry(100, 200, 1), 0);
  commit_at(0);

  /* Three tags */
  build(&frame, 64, three_tags, 3, 0x8847, one, 1, 0x45);
  run(0, &frame, 0, &result);
  CHECK_EQ(result.action, CAL_ACT_DROP);
  CHECK_EQ(result.cause, CAL_CAUSE_TAG_DEPTH);
  CHECK_EQ(result.len, 0);

  /* Other ethertypes, with and without tags */
  build(&frame, 64, three_tags, 0, 0x0800, one, 1, 0x45);
  run(1, &frame, 0, &result);
  CHECK_EQ(result.action, CAL_ACT_PUNT);
  CHECK_EQ(result.cause, CAL_CAUSE_NOT_MPLS);
  CHECK_EQ(result.len, 64);
  CHECK(memcmp(result.bytes, frame.bytes, 64) == 0);
  build(&frame, 64, three_tags, 2, 0x8848, one, 1, 0x45);
  run(2, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_NOT_MPLS);

  /* Five labels */
  mpls(&frame, 64, 0, deep, 5, 0x45);
  run(3, &frame, 0, &result);
  CHECK_EQ(result.action, CAL_ACT_DROP);
  CHECK_EQ(result.cause, CAL_CAUSE_STACK_DEPTH);

  /* Reserved label wins over its TTL of 0 */
  mpls(&frame, 64, 1, reserved, 1, 0x45);
  run(4, &frame, 0, &result);
  CHECK_EQ(result.action, CAL_ACT_PUNT);
  CHECK_EQ(result.cause, CAL_CAUSE_RESERVED_LABEL);
  CHECK(memcmp(result.bytes, frame.bytes, 64) == 0);

  /* TTL 1 and 0 */
  mpls(&frame, 64, 0, ttl_one, 1, 0x45);
  run(5, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_TTL_EXPIRED);
  CHECK_EQ(result.action, CAL_ACT_PUNT);
  mpls(&frame, 64, 0, ttl_zero, 1, 0x45);
  run(6, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_TTL_EXPIRED);

  /* Base 0 and 4,096 entries: label 4,096 is the first outside */
  mpls(&frame, 64, 0, outside, 1, 0x45);
  run(7, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_OUT_OF_BLOCK);
  CHECK_EQ(result.action, CAL_ACT_PUNT);

  /* Never written */
  mpls(&frame, 64, 0, miss, 1, 0x45);
  run(8, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_ILM_MISS);
  CHECK_EQ(result.action, CAL_ACT_DROP);
  CHECK_EQ(result.len, 0);
}

/*
 * Bytes the parser needs: with one tag and a bottom label fourth the last
 * needed byte is 18 + 16 = 34, so 35 bytes are needed. With two tags and three
 * labels it is 22 + 12 = 34 again.
 */
static void test_truncated(void) {
  frame_t frame;
  result_t result;
  unsigned four[] = {label_word(100, 0, 0, 64), label_word(101, 0, 0, 64),
                     label_word(102, 0, 0, 64), label_word(103, 0, 1, 64)};
  unsigned three[] = {label_word(100, 0, 0, 64), label_word(101, 0, 0, 64),
                      label_word(102, 0, 1, 64)};
  unsigned no_bottom[] = {label_word(100, 0, 0, 64), label_word(101, 0, 0, 64),
                          label_word(102, 0, 0, 64), label_word(103, 0, 0, 64)};
  unsigned ttl_zero_deep[] = {label_word(100, 0, 0, 0), label_word(101, 0, 0, 64),
                              label_word(102, 0, 1, 64)};

  fresh();
  CHECK_EQ(swap_entry(100, 200, 1), 0);
  commit_at(0);

  mpls(&frame, 34, 1, four, 4, 0x45);
  run(0, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_TRUNCATED);
  CHECK_EQ(result.action, CAL_ACT_DROP);
  mpls(&frame, 33, 1, four, 4, 0x45);
  run(1, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_TRUNCATED);
  mpls(&frame, 35, 1, four, 4, 0x45);
  run(2, &frame, 0, &result);
  CHECK_EQ(result.cause, 0);
  CHECK_EQ(result.action, CAL_ACT_FORWARD);
  CHECK_EQ(result.len, 35);

  mpls(&frame, 34, 2, three, 3, 0x45);
  run(3, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_TRUNCATED);
  mpls(&frame, 35, 2, three, 3, 0x45);
  run(4, &frame, 0, &result);
  CHECK_EQ(result.cause, 0);

  /* Truncation wins over a TTL of 0 */
  mpls(&frame, 34, 2, ttl_zero_deep, 3, 0x45);
  run(5, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_TRUNCATED);

  /* Four labels without S end at byte 33: the next byte is the open case */
  mpls(&frame, 34, 1, no_bottom, 4, 0x45);
  run(6, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_STACK_DEPTH);
  CHECK(result.flags & CAL_ACT_UNSURE);
  mpls(&frame, 35, 1, no_bottom, 4, 0x45);
  run(7, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_STACK_DEPTH);
  CHECK(!(result.flags & CAL_ACT_UNSURE));
  mpls(&frame, 33, 1, no_bottom, 4, 0x45);
  run(8, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_TRUNCATED);
}

/* EDITING */
static void test_push(void) {
  frame_t frame;
  result_t result;
  unsigned stack[] = {label_word(300, 6, 0, 100), label_word(900, 1, 1, 50)};
  int top = 18;

  fresh();
  cal_ref_config(0x8847, 0x8100, 0x88A8, 200);
  CHECK_EQ(stage(300, CAL_OP_SWAP_PUSH1, 301, 5000, 0, 0x00AA, 0, 0, 3), 0);
  CHECK_EQ(stage(310, CAL_OP_SWAP_PUSH2, 311, 6000, 7000, 0x00BB, 1, 1, 3), 0);
  CHECK_EQ(stage(320, CAL_OP_SWAP_PUSH2, 321, 6001, 7001, 0x00CC, 0, 1, 2), 0);
  commit_at(0);

  /* Uniform TTL, copied TC */
  mpls(&frame, 128, 1, stack, 2, 0x45);
  run(0, &frame, 0, &result);
  CHECK_EQ(result.action, CAL_ACT_FORWARD);
  CHECK_EQ(result.nh, 0xAA);
  CHECK_EQ(result.len, 132);
  CHECK_EQ(get32(result.bytes + top), label_word(5000, 6, 0, 99));
  CHECK_EQ(get32(result.bytes + top + 4), label_word(301, 6, 0, 99));
  CHECK_EQ(get32(result.bytes + top + 8), label_word(900, 1, 1, 50));
  CHECK(memcmp(result.bytes, frame.bytes, (size_t)top) == 0);
  CHECK(memcmp(result.bytes + top + 8, frame.bytes + top + 4, (size_t)(128 - top - 4)) == 0);
  CHECK_EQ(result.ttl_valid, 0);

  /* Pipe TTL, set TC; the swapped label keeps its own TC and S */
  stack[0] = label_word(310, 4, 1, 17);
  mpls(&frame, 9216, 2, stack, 1, 0x60);
  run(1, &frame, 0, &result);
  top = 22;
  CHECK_EQ(result.len, 9224);
  CHECK_EQ(result.nh, 0xBB);
  CHECK_EQ(get32(result.bytes + top), label_word(7000, 3, 0, 200));
  CHECK_EQ(get32(result.bytes + top + 4), label_word(6000, 3, 0, 200));
  CHECK_EQ(get32(result.bytes + top + 8), label_word(311, 4, 1, 16));
  CHECK(memcmp(result.bytes + top + 12, frame.bytes + top + 4, (size_t)(9216 - top - 4)) == 0);

  /* Uniform TTL, set TC */
  stack[0] = label_word(320, 0, 1, 2);
  mpls(&frame, 64, 0, stack, 1, 0x45);
  run(2, &frame, 0, &result);
  top = 14;
  CHECK_EQ(get32(result.bytes + top), label_word(7001, 2, 0, 1));
  CHECK_EQ(get32(result.bytes + top + 4), label_word(6001, 2, 0, 1));
  CHECK_EQ(get32(result.bytes + top + 8), label_word(321, 0, 1, 1));
  CHECK_EQ(result.len, 72);
}

static void test_pop(void) {
  frame_t frame;
  result_t result;
  unsigned above[] = {label_word(400, 5, 0, 80), label_word(901, 2, 0, 30),
                      label_word(902, 1, 1, 20)};
  unsigned bottom[] = {label_word(410, 5, 1, 80)};
  static const unsigned nibbles[] = {0x4, 0x6, 0x5, 0x0};
  int i;

  fresh();
  CHECK_EQ(stage(400, CAL_OP_POP, 0, 0, 0, 0x0040, 0, 0, 0), 0);
  CHECK_EQ(stage(401, CAL_OP_POP, 0, 0, 0, 0x0041, 1, 1, 6), 0);
  CHECK_EQ(stage(410, CAL_OP_POP, 0, 0, 0, 0x0050, 0, 0, 0), 0);
  CHECK_EQ(stage(411, CAL_OP_POP, 0, 0, 0, 0x0051, 1, 0, 0), 0);
  commit_at(0);

  /* Above the bottom, uniform and copy */
  mpls(&frame, 100, 0, above, 3, 0x45);
  run(0, &frame, 0, &result);
  CHECK_EQ(result.action, CAL_ACT_FORWARD);
  CHECK_EQ(result.nh, 0x40);
  CHECK_EQ(result.len, 96);
  CHECK_EQ(get32(result.bytes + 14), label_word(901, 5, 0, 79));
  CHECK_EQ(get32(result.bytes + 18), label_word(902, 1, 1, 20));
  CHECK(memcmp(result.bytes + 18, frame.bytes + 22, 100 - 22) == 0);
  CHECK_EQ(result.ttl_valid, 0);

  /* Above the bottom, pipe and set */
  above[0] = label_word(401, 5, 0, 80);
  mpls(&frame, 100, 1, above, 3, 0x45);
  run(1, &frame, 0, &result);
  CHECK_EQ(result.len, 96);
  CHECK_EQ(get32(result.bytes + 18), label_word(901, 6, 0, 30));

  /* Bottom, by payload nibble */
  for (i = 0; i < 4; i++) {
    mpls(&frame, 90, 2, bottom, 1, nibbles[i] << 4);
    run(2, &frame, 0, &result);
    if (nibbles[i] == 4 || nibbles[i] == 6) {
      CHECK_EQ(result.action, CAL_ACT_FORWARD);
      CHECK_EQ(result.len, 86);
      CHECK_EQ((result.bytes[20] << 8) | result.bytes[21], nibbles[i] == 4 ? 0x0800 : 0x86DD);
      CHECK(memcmp(result.bytes, frame.bytes, 20) == 0);
      CHECK(memcmp(result.bytes + 22, frame.bytes + 26, 90 - 26) == 0);
      CHECK_EQ(result.ttl_valid, 1);
      CHECK_EQ(result.ttl, 79);
      CHECK_EQ(result.nh, 0x50);
    } else {
      CHECK_EQ(result.action, CAL_ACT_PUNT);
      CHECK_EQ(result.cause, CAL_CAUSE_POP_PAYLOAD);
      CHECK_EQ(result.len, 90);
      CHECK(memcmp(result.bytes, frame.bytes, 90) == 0);
    }
  }

  /* Bottom, pipe: no TTL for the IP header */
  bottom[0] = label_word(411, 0, 1, 2);
  mpls(&frame, 64, 0, bottom, 1, 0x60);
  run(3, &frame, 0, &result);
  CHECK_EQ(result.action, CAL_ACT_FORWARD);
  CHECK_EQ(result.ttl_valid, 0);
  CHECK_EQ((result.bytes[12] << 8) | result.bytes[13], 0x86DD);
  CHECK_EQ(result.len, 60);
}

/* END CAUSES */
static void test_end_causes(void) {
  frame_t forward_frame;
  frame_t punt_frame;
  frame_t miss_frame;
  result_t result;
  unsigned forward_stack[] = {label_word(100, 0, 1, 64)};
  unsigned punt_stack[] = {label_word(100, 0, 1, 1)};
  unsigned miss_stack[] = {label_word(102, 0, 1, 64)};
  int i;

  fresh();
  CHECK_EQ(swap_entry(100, 200, 7), 0);
  commit_at(0);
  mpls(&forward_frame, 64, 0, forward_stack, 1, 0x45);
  mpls(&punt_frame, 64, 0, punt_stack, 1, 0x45);
  mpls(&miss_frame, 64, 0, miss_stack, 1, 0x45);

  /* MAC errors */
  run(0, &forward_frame, CAL_FRAME_MAC_ERROR, &result);
  CHECK_EQ(result.action, CAL_ACT_FORWARD);
  CHECK_EQ(result.cause, 0);
  CHECK_EQ(result.nh, 7);
  run(1, &punt_frame, CAL_FRAME_MAC_ERROR, &result);
  CHECK_EQ(result.action, CAL_ACT_DROP);
  CHECK_EQ(result.cause, CAL_CAUSE_MAC_ERROR);
  CHECK_EQ(result.len, 0);
  run(2, &miss_frame, CAL_FRAME_MAC_ERROR, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_MAC_ERROR);

  /* Aborts and overflow, with precedence */
  run(3, &forward_frame, CAL_FRAME_ABORT | CAL_FRAME_MAC_ERROR, &result);
  CHECK_EQ(result.action, CAL_ACT_DROP);
  CHECK_EQ(result.cause, CAL_CAUSE_CONTRACT);
  CHECK(result.flags & CAL_ACT_PARTIAL);
  CHECK_EQ(result.len, 64);
  run(4, &punt_frame, CAL_FRAME_ABORT | CAL_FRAME_OVERFLOW, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_CONTRACT);
  CHECK(!(result.flags & CAL_ACT_PARTIAL));
  CHECK_EQ(result.len, 0);
  run(5, &forward_frame, CAL_FRAME_OVERFLOW | CAL_FRAME_MAC_ERROR, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_OVERFLOW);
  CHECK(result.flags & CAL_ACT_PARTIAL);
  run(6, &punt_frame, CAL_FRAME_MAC_ERROR | CAL_FRAME_PUNT_OVERFLOW, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_MAC_ERROR);

  /* Punt overflow applies to punted frames only */
  run(7, &punt_frame, CAL_FRAME_PUNT_OVERFLOW, &result);
  CHECK_EQ(result.action, CAL_ACT_DROP);
  CHECK_EQ(result.cause, CAL_CAUSE_PUNT_OVERFLOW);
  run(8, &forward_frame, CAL_FRAME_PUNT_OVERFLOW, &result);
  CHECK_EQ(result.action, CAL_ACT_FORWARD);

  /* Counters after the frames above */
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_FORWARD), 2);
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_FORWARD_MAC_ERROR), 1);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_MAC_ERROR), 3);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_CONTRACT), 2);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_OVERFLOW), 1);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_PUNT_OVERFLOW), 1);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_TTL_EXPIRED), 0);
  for (i = 0; i < CAL_COUNTERS; i++) {
    CHECK_EQ(cal_ref_counter_hi(i), 0);
  }
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_MAC_ERROR);
  CHECK_EQ(cal_ref_sticky_seen(), (1u << CAL_CAUSE_MAC_ERROR) | (1u << CAL_CAUSE_CONTRACT) |
                                      (1u << CAL_CAUSE_OVERFLOW) |
                                      (1u << CAL_CAUSE_PUNT_OVERFLOW));
  cal_ref_sticky_clear();
  CHECK_EQ(cal_ref_sticky(), 0);
  run(9, &punt_frame, 0, &result);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_TTL_EXPIRED);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_TTL_EXPIRED), 1);
  cal_ref_refused(CAL_CAUSE_OVERFLOW);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_OVERFLOW), 2);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_TTL_EXPIRED);
}

/* TRANSACTIONS */
static void test_boundaries(void) {
  fresh();
  CHECK_EQ(cal_ref_open_id(), 0);
  CHECK_EQ(cal_ref_last_state(), CAL_STATE_NONE);

  CHECK_EQ(swap_entry(100, 200, 1), 0);
  commit_at(10);
  CHECK_EQ(swap_entry(100, 300, 1), 0);
  CHECK_EQ(swap_entry(101, 301, 1), 0);
  CHECK_EQ(cal_ref_open_status(), 2);
  commit_at(20);
  CHECK_EQ(cal_ref_open_id(), 2);
  CHECK_EQ(cal_ref_last_id(), 1);
  CHECK_EQ(cal_ref_last_boundary(), 20);
  CHECK_EQ(cal_ref_last_state(), CAL_STATE_COMMITTED);

  CHECK_EQ(swapped_label(9, 100), -1);
  CHECK_EQ(swapped_label(10, 100), 200);
  CHECK_EQ(swapped_label(19, 100), 200);
  CHECK_EQ(swapped_label(19, 101), -1);
  CHECK_EQ(swapped_label(20, 100), 300);
  CHECK_EQ(swapped_label(20, 101), 301);
  CHECK_EQ(swapped_label(0x7FFFFFF0u, 101), 301);

  /* Numbers below 0 in wrap-aware order */
  CHECK_EQ(swapped_label(0xFFFFFFFFu, 100), -1);

  /* An aborted transaction is never seen */
  CHECK_EQ(swap_entry(100, 400, 1), 0);
  CHECK_EQ(abort_txn(), CAL_PUSH_ABORTS);
  CHECK_EQ(cal_ref_last_state(), CAL_STATE_ABORTED);
  CHECK_EQ(cal_ref_last_id(), 2);
  CHECK_EQ(cal_ref_last_boundary(), 20);
  CHECK_EQ(cal_ref_open_id(), 3);
  CHECK_EQ(swapped_label(1000, 100), 300);

  /* A boundary not yet reported */
  CHECK_EQ(swap_entry(100, 500, 1), 0);
  CHECK_EQ(commit(), CAL_PUSH_COMMITS);
  CHECK_EQ(swapped_label(15, 100), 200);
  CHECK_EQ(swapped_label(25, 100), CAL_REF_E_BOUNDARY);
  CHECK_EQ(swapped_label(25, 101), 301);
  CHECK_EQ(cal_ref_boundary(2, 30), CAL_REF_E_ARGUMENT);
  CHECK_EQ(cal_ref_boundary(3, 30), 0);
  CHECK_EQ(cal_ref_boundary(3, 30), CAL_REF_E_ARGUMENT);
  CHECK_EQ(swapped_label(29, 100), 300);
  CHECK_EQ(swapped_label(30, 100), 500);

  /* An empty transaction commits */
  CHECK_EQ(commit(), CAL_PUSH_COMMITS);
  CHECK_EQ(cal_ref_boundary(4, 29), CAL_REF_E_BOUNDARY);
  CHECK_EQ(cal_ref_last_id(), 4);
  CHECK_EQ(cal_ref_open_id(), 5);

  /* Wrap of the sequence number */
  fresh();
  CHECK_EQ(swap_entry(100, 200, 1), 0);
  commit_at(0xFFFFFFF0u);
  CHECK_EQ(swap_entry(100, 300, 1), 0);
  commit_at(0x00000005u);
  CHECK_EQ(swapped_label(0xFFFFFFEFu, 100), -1);
  CHECK_EQ(swapped_label(0xFFFFFFFFu, 100), 200);
  CHECK_EQ(swapped_label(0x00000004u, 100), 200);
  CHECK_EQ(swapped_label(0x00000005u, 100), 300);
}

static void test_blocks(void) {
  frame_t frame;
  result_t result;
  unsigned stack[] = {label_word(24100, 0, 1, 64)};

  fresh();
  CHECK_EQ(swap_entry(100, 200, 1), 0);
  commit_at(0);

  /* Entries move with the base unless they are restaged */
  CHECK_EQ(block(24000), 0);
  CHECK_EQ(cal_ref_open_status(), 1u << 17);
  CHECK_EQ(swap_entry(24012, 40077, 0x01A3), 0);
  CHECK_EQ(cal_ref_base(), 0);
  commit_at(50);
  CHECK_EQ(cal_ref_base(), 24000);
  CHECK_EQ(swapped_label(49, 100), 200);
  CHECK_EQ(swapped_label(49, 24012), -1);
  CHECK_EQ(swapped_label(50, 24100), 200);
  CHECK_EQ(swapped_label(50, 24012), 40077);

  mpls(&frame, 64, 0, stack, 1, 0x45);
  run(49, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_OUT_OF_BLOCK);
  stack[0] = label_word(100, 0, 1, 64);
  mpls(&frame, 64, 0, stack, 1, 0x45);
  run(50, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_OUT_OF_BLOCK);
  stack[0] = label_word(24000 + 4095, 0, 1, 64);
  mpls(&frame, 64, 0, stack, 1, 0x45);
  run(50, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_ILM_MISS);
  stack[0] = label_word(24000 + 4096, 0, 1, 64);
  mpls(&frame, 64, 0, stack, 1, 0x45);
  run(50, &frame, 0, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_OUT_OF_BLOCK);

  /* Staging follows the newest base: the committed one */
  CHECK_EQ(swap_entry(100, 1, 1), (int)CAL_ERR_STAGE_OUT_OF_BLOCK |
                                      CAL_PUSH_POISONS |
                                      ((int)CAL_ERR_STAGE_OUT_OF_BLOCK << CAL_PUSH_CANDIDATE_SHIFT));
  CHECK_EQ(commit(), CAL_PUSH_ABORTS);
  CHECK_EQ(cal_ref_err_flags(), CAL_ERR_STAGE_OUT_OF_BLOCK);
  cal_ref_err_clear(CAL_ERR_STAGE_OUT_OF_BLOCK);

  /* An aborted BLOCK is dropped */
  CHECK_EQ(block(0), 0);
  CHECK_EQ(swap_entry(100, 2, 1), 0);
  CHECK_EQ(abort_txn(), CAL_PUSH_ABORTS);
  CHECK_EQ(cal_ref_base(), 24000);
  CHECK_EQ(swapped_label(1000, 24012), 40077);

  /* BLOCK after STAGE */
  CHECK_EQ(swap_entry(24013, 3, 1), 0);
  CHECK_EQ(block(0) & 0xFFF, (int)CAL_ERR_BLOCK_AFTER_STAGE | CAL_PUSH_POISONS);
  CHECK_EQ(cal_ref_open_status(), 1u | (1u << 16));
  CHECK_EQ(commit(), CAL_PUSH_ABORTS);
  CHECK_EQ(cal_ref_base(), 24000);
  CHECK_EQ(swapped_label(1000, 24013), -1);
  CHECK_EQ(cal_ref_err_flags(), CAL_ERR_BLOCK_AFTER_STAGE);

  /* Two BLOCKs before any STAGE: the newer one counts */
  CHECK_EQ(block(8000), 0);
  CHECK_EQ(block(9000), 0);
  CHECK_EQ(swap_entry(9005, 6, 1), 0);
  commit_at(60);
  CHECK_EQ(cal_ref_base(), 9000);
  CHECK_EQ(swapped_label(60, 9005), 6);
  CHECK_EQ(swapped_label(59, 24012), 40077);
  CHECK_EQ(swapped_label(60, 9012), 40077);
}

static void test_refusals(void) {
  unsigned label;
  int result;

  fresh();

  /* Reserved label, then the poisoned transaction */
  result = swap_entry(15, 200, 1);
  CHECK_EQ(result & 0xFFF, (int)CAL_ERR_STAGE_RESERVED | CAL_PUSH_POISONS);
  CHECK_EQ(cal_ref_open_status(), 1u << 16);
  result = swap_entry(100, 200, 1);
  CHECK_EQ(result & 0xFFF, (int)CAL_ERR_REFUSED_POISONED);
  result = swap_entry(5, 200, 1);
  CHECK_EQ(result & 0xFFF, (int)CAL_ERR_REFUSED_POISONED);
  CHECK_EQ(block(2000) & 0xFFF, (int)CAL_ERR_REFUSED_POISONED);
  CHECK_EQ(cal_ref_open_status(), 1u << 16);
  CHECK_EQ(cal_ref_err_flags(), CAL_ERR_STAGE_RESERVED | CAL_ERR_REFUSED_POISONED);
  CHECK_EQ(commit(), CAL_PUSH_ABORTS);
  CHECK_EQ(cal_ref_last_state(), CAL_STATE_ABORTED);
  CHECK_EQ(swapped_label(0, 100), -1);
  CHECK_EQ(cal_ref_open_status(), 0);

  /* Reserved and out of the block at once: the reserved flag alone */
  cal_ref_err_clear(CAL_ERR_MASK);
  CHECK_EQ(block(1000), 0);
  CHECK_EQ(swap_entry(7, 200, 1) & 0xFFF, (int)CAL_ERR_STAGE_RESERVED | CAL_PUSH_POISONS);
  CHECK_EQ(cal_ref_err_flags(), CAL_ERR_STAGE_RESERVED);
  CHECK_EQ(cal_ref_open_status(), (1u << 16) | (1u << 17));
  CHECK_EQ(abort_txn(), CAL_PUSH_ABORTS);
  CHECK_EQ(cal_ref_base(), 0);
  cal_ref_err_clear(CAL_ERR_MASK);

  /* BLOCK after a STAGE in a poisoned transaction: poisoned alone */
  CHECK_EQ(swap_entry(100, 200, 1), 0);
  CHECK_EQ(swap_entry(4096, 200, 1) & 0xFFF, (int)CAL_ERR_STAGE_OUT_OF_BLOCK | CAL_PUSH_POISONS);
  CHECK_EQ(block(0) & 0xFFF, (int)CAL_ERR_REFUSED_POISONED);
  CHECK_EQ(cal_ref_err_flags(), CAL_ERR_STAGE_OUT_OF_BLOCK | CAL_ERR_REFUSED_POISONED);
  CHECK_EQ(abort_txn(), CAL_PUSH_ABORTS);
  cal_ref_err_clear(CAL_ERR_MASK);

  /* Label 16 is the first that can be staged */
  CHECK_EQ(swap_entry(16, 200, 1), 0);
  CHECK_EQ(swap_entry(4095, 201, 1), 0);
  CHECK_EQ(swap_entry(4096, 202, 1) & 0xFF, (int)CAL_ERR_STAGE_OUT_OF_BLOCK);
  CHECK_EQ(abort_txn(), CAL_PUSH_ABORTS);

  /* 256 distinct entries, then the 257th */
  cal_ref_err_clear(CAL_ERR_MASK);
  for (label = 1000; label < 1256; label++) {
    CHECK_EQ(swap_entry(label, label + 1, 1), 0);
  }
  CHECK_EQ(swap_entry(1000, 7777, 1), 0);
  CHECK_EQ(cal_ref_open_status(), 256);
  CHECK_EQ(swap_entry(1256, 1, 1) & 0xFFF, (int)CAL_ERR_STAGE_LIMIT | CAL_PUSH_POISONS);
  CHECK_EQ(cal_ref_open_status(), 256u | (1u << 16));
  CHECK_EQ(commit(), CAL_PUSH_ABORTS);
  CHECK_EQ(cal_ref_err_flags(), CAL_ERR_STAGE_LIMIT);

  /* Reserved and over the limit at once: the reserved flag alone */
  cal_ref_err_clear(CAL_ERR_MASK);
  for (label = 1000; label < 1256; label++) {
    CHECK_EQ(swap_entry(label, label + 1, 1), 0);
  }
  CHECK_EQ(swap_entry(5, 1, 1) & 0xFFF, (int)CAL_ERR_STAGE_RESERVED | CAL_PUSH_POISONS);
  CHECK_EQ(cal_ref_err_flags(), CAL_ERR_STAGE_RESERVED);
  CHECK_EQ(abort_txn(), CAL_PUSH_ABORTS);
  cal_ref_err_clear(CAL_ERR_MASK);

  /* The same 256 commit, the restaged one counted once */
  for (label = 1000; label < 1256; label++) {
    CHECK_EQ(swap_entry(label, label + 1, 1), 0);
  }
  CHECK_EQ(swap_entry(1000, 7777, 1), 0);
  CHECK_EQ(cal_ref_open_status(), 256);
  commit_at(0);
  CHECK_EQ(swapped_label(0, 1000), 7777);
  CHECK_EQ(swapped_label(0, 1255), 1256);

  /* Unknown opcodes are dropped without poison */
  cal_ref_err_clear(CAL_ERR_MASK);
  CHECK_EQ(cal_ref_push(0, 0, 0, 0, 0), 0);
  CHECK_EQ(cal_ref_err_flags(), 0);
  CHECK_EQ(cal_ref_push(0, 0, 0, 0x50000000u, 0), (int)CAL_ERR_BAD_OPCODE);
  CHECK_EQ(cal_ref_push(0, 0, 0, 0xF0000000u, 0), (int)CAL_ERR_BAD_OPCODE);
  CHECK_EQ(cal_ref_open_status(), 0);
  CHECK_EQ(swap_entry(1300, 5, 1), 0);
  commit_at(1);
  CHECK_EQ(swapped_label(1, 1300), 5);

  /* STAGE of INVALID deletes */
  CHECK_EQ(stage(1300, CAL_OP_INVALID, 0, 0, 0, 0, 0, 0, 0), 0);
  commit_at(2);
  CHECK_EQ(swapped_label(1, 1300), 5);
  CHECK_EQ(swapped_label(2, 1300), -1);

  /* Operations 5 to 7 are taken and miss */
  cal_ref_err_clear(CAL_ERR_MASK);
  CHECK_EQ(swap_entry(1301, 9, 1), 0);
  commit_at(3);
  CHECK_EQ(stage(1301, 5, 9, 0, 0, 1, 0, 0, 0), 0);
  CHECK_EQ(stage(1302, 6, 9, 0, 0, 1, 0, 0, 0), 0);
  CHECK_EQ(stage(1303, 7, 9, 0, 0, 1, 0, 0, 0), 0);
  CHECK_EQ(cal_ref_open_status(), 3);
  CHECK_EQ(cal_ref_err_flags(), 0);
  commit_at(4);
  CHECK_EQ(swapped_label(3, 1301), 9);
  CHECK_EQ(swapped_label(4, 1301), -1);
  CHECK_EQ(swapped_label(4, 1302), -1);
  CHECK_EQ(swapped_label(4, 1303), -1);
}

static void test_push_full(void) {
  fresh();

  CHECK_EQ(swap_entry(100, 200, 1), 0);
  CHECK_EQ(cal_ref_push(0, 0, 0, (unsigned)CAL_OPC_COMMIT << 28, 1),
           CAL_PUSH_SLVERR | (int)CAL_ERR_PUSH_FULL | CAL_PUSH_POISONS);
  CHECK_EQ(cal_ref_err_flags(), CAL_ERR_PUSH_FULL);
  CHECK_EQ(cal_ref_open_status(), 1u | (1u << 16));

  /* Refused until cleared, full or not */
  CHECK_EQ(commit(), CAL_PUSH_SLVERR);
  CHECK_EQ(cal_ref_open_id(), 0);
  cal_ref_err_clear(CAL_ERR_PUSH_FULL);
  CHECK_EQ(commit(), CAL_PUSH_ABORTS);
  CHECK_EQ(cal_ref_open_id(), 1);
  CHECK_EQ(swapped_label(0, 100), -1);

  /* After a COMMIT the next transaction is the one poisoned */
  CHECK_EQ(swap_entry(100, 300, 1), 0);
  commit_at(0);
  CHECK_EQ(swap_entry(101, 1, 1), 0);
  CHECK_EQ(cal_ref_push(0, 0, 0, 0, 1) & 0xFFF,
           CAL_PUSH_SLVERR | (int)CAL_ERR_PUSH_FULL | CAL_PUSH_POISONS);
  cal_ref_err_clear(CAL_ERR_PUSH_FULL);
  CHECK_EQ(commit(), CAL_PUSH_ABORTS);
  CHECK_EQ(swapped_label(0, 100), 300);
  CHECK_EQ(swapped_label(0, 101), -1);
}

/* INPUT CONTRACT */
static unsigned beat(unsigned valid, unsigned start, unsigned end, const unsigned *empties) {
  unsigned empty = 0;
  int s;

  for (s = 0; s < 4; s++) {
    empty |= (empties ? empties[s] : 0) << (5 * s);
  }
  return cal_ref_beat(valid, start, end, empty);
}

static void test_contract(void) {
  static const unsigned end_empty[] = {0, 31, 0, 0};
  static const unsigned early_empty[] = {0, 4, 0, 0};
  static const unsigned late_empty[] = {0, 0, 0, 9};
  static const unsigned start_empty[] = {2, 0, 0, 0};
  static const unsigned second_start_empty[] = {0, 3, 0, 0};

  fresh();

  /* Hunting after reset: one run, one event */
  CHECK_EQ(beat(0x3, 0x0, 0x2, NULL), (CAL_SEG_DISCARD | CAL_SEG_RUN) | (CAL_SEG_DISCARD << 8));
  CHECK_EQ(beat(0x1, 0x0, 0x0, NULL), CAL_SEG_DISCARD);
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_CONTRACT_EVENT), 1);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_CONTRACT);

  /* A frame of two segments, then idle segments inside the next one */
  CHECK_EQ(beat(0x3, 0x1, 0x2, end_empty), CAL_SEG_START | (CAL_SEG_END << 8));
  CHECK_EQ(beat(0x4, 0x4, 0x0, NULL), CAL_SEG_START << 16);
  CHECK_EQ(beat(0x0, 0x0, 0x0, NULL), 0);
  CHECK_EQ(beat(0x2, 0x0, 0x2, NULL), CAL_SEG_END << 8);

  /* Ends in its start segment */
  CHECK_EQ(beat(0x1, 0x1, 0x1, NULL), CAL_SEG_REFUSE);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_CONTRACT), 1);

  /* Three starts in one beat: the third is refused with its body */
  CHECK_EQ(beat(0xF, 0xD, 0x2, NULL), CAL_SEG_START | (CAL_SEG_END << 8) |
                                          (CAL_SEG_START << 16) |
                                          ((unsigned)(CAL_SEG_ABORT | CAL_SEG_REFUSE) << 24));
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_CONTRACT), 2);
  CHECK_EQ(beat(0x3, 0x0, 0x2, NULL), 0);
  CHECK_EQ(beat(0x1, 0x0, 0x0, NULL), CAL_SEG_DISCARD | CAL_SEG_RUN);
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_CONTRACT_EVENT), 2);

  /* Start inside a frame */
  CHECK_EQ(beat(0x3, 0x3, 0x0, NULL), CAL_SEG_START | ((CAL_SEG_ABORT | CAL_SEG_START) << 8));
  CHECK_EQ(beat(0x1, 0x0, 0x1, NULL), CAL_SEG_END);

  /* Nonzero empty without end: abort before it, one event there, then a quiet hunt */
  CHECK_EQ(beat(0x7, 0x1, 0x0, early_empty),
           CAL_SEG_START | ((CAL_SEG_ABORT | CAL_SEG_DISCARD | CAL_SEG_RUN) << 8) |
               (CAL_SEG_DISCARD << 16));
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_CONTRACT_EVENT), 3);
  CHECK_EQ(beat(0xF, 0x0, 0x8, NULL), CAL_SEG_DISCARD * 0x01010101u);
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_CONTRACT_EVENT), 3);

  /* The same in the last segment of a beat, with nothing of the frame after it */
  CHECK_EQ(beat(0xC, 0x4, 0x0, late_empty),
           (CAL_SEG_START << 16) | ((unsigned)(CAL_SEG_ABORT | CAL_SEG_DISCARD | CAL_SEG_RUN) << 24));
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_CONTRACT_EVENT), 4);
  CHECK_EQ(beat(0x3, 0x1, 0x2, NULL), CAL_SEG_START | (CAL_SEG_END << 8));
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_CONTRACT_EVENT), 4);

  /* Start segment with nonzero empty and no end: refused, its body discarded */
  CHECK_EQ(beat(0x3, 0x1, 0x0, start_empty), CAL_SEG_REFUSE);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_CONTRACT), 3);
  CHECK_EQ(beat(0x3, 0x0, 0x2, NULL), 0);
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_CONTRACT_EVENT), 4);
  CHECK_EQ(beat(0x1, 0x0, 0x0, NULL), CAL_SEG_DISCARD | CAL_SEG_RUN);
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_CONTRACT_EVENT), 5);

  /* A refused start inside a frame still aborts that frame */
  CHECK_EQ(beat(0x3, 0x3, 0x0, second_start_empty),
           CAL_SEG_START | ((CAL_SEG_ABORT | CAL_SEG_REFUSE) << 8));
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_CONTRACT), 4);

  /* Invalid segments carry no flags */
  CHECK_EQ(beat(0x0, 0xF, 0xF, start_empty), 0);
  CHECK_EQ(beat(0x1, 0x0, 0x1, NULL), 0);
  CHECK_EQ(cal_ref_counter_lo(CAL_COUNT_CONTRACT_EVENT), 5);
}

/*
 * STICKY holds the cause placed earliest in the input, although frames name
 * theirs at the editor and refusals and contract events at the input.
 */
static void test_sticky_order(void) {
  static const unsigned one_segment_empty[] = {0, 0, 0, 0};
  frame_t miss_frame;
  frame_t ttl_frame;
  result_t result;
  unsigned miss_stack[] = {label_word(102, 0, 1, 64)};
  unsigned ttl_stack[] = {label_word(100, 0, 1, 1)};

  fresh();
  mpls(&miss_frame, 64, 0, miss_stack, 1, 0x45);
  mpls(&ttl_frame, 64, 0, ttl_stack, 1, 0x45);
  CHECK_EQ(cal_ref_sticky_allowed(), 0);
  CHECK(cal_ref_sticky_exact());

  /* Two frames of one beat, named in either order: the first segment */
  CHECK_EQ(beat(0xF, 0x5, 0xA, NULL), CAL_SEG_START | (CAL_SEG_END << 8) | (CAL_SEG_START << 16) |
                                          (CAL_SEG_END << 24));
  run(1, &ttl_frame, 0, &result);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_TTL_EXPIRED);
  run(0, &miss_frame, 0, &result);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_ILM_MISS);
  CHECK_EQ(cal_ref_sticky_allowed(), 1u << CAL_CAUSE_ILM_MISS);

  /* A contract event named before frames 2 and 3, which started earlier: frame 2 */
  cal_ref_sticky_clear();
  CHECK_EQ(beat(0xF, 0x5, 0xA, NULL), CAL_SEG_START | (CAL_SEG_END << 8) | (CAL_SEG_START << 16) |
                                          (CAL_SEG_END << 24));
  CHECK_EQ(beat(0x1, 0x0, 0x0, NULL), CAL_SEG_DISCARD | CAL_SEG_RUN);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_CONTRACT);
  run(2, &ttl_frame, 0, &result);
  run(3, &miss_frame, 0, &result);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_TTL_EXPIRED);
  CHECK_EQ(cal_ref_sticky_allowed(), 1u << CAL_CAUSE_TTL_EXPIRED);
  CHECK(cal_ref_sticky_exact());

  /* A refusal placed before frame 4: the refusal */
  cal_ref_sticky_clear();
  CHECK_EQ(beat(0x1, 0x1, 0x1, one_segment_empty), CAL_SEG_REFUSE);
  CHECK_EQ(beat(0x3, 0x1, 0x2, NULL), CAL_SEG_START | (CAL_SEG_END << 8));
  run(4, &ttl_frame, 0, &result);
  CHECK_EQ(cal_ref_sticky_allowed(), 1u << CAL_CAUSE_CONTRACT);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_CONTRACT);

  /* A third start after frame 5 of its beat: frame 5, although the refusal is named first */
  cal_ref_sticky_clear();
  CHECK_EQ(beat(0xF, 0xD, 0x2, NULL), CAL_SEG_START | (CAL_SEG_END << 8) |
                                          (CAL_SEG_START << 16) |
                                          ((unsigned)(CAL_SEG_ABORT | CAL_SEG_REFUSE) << 24));
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_CONTRACT);
  run(5, &miss_frame, 0, &result);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_ILM_MISS);
  run(6, &ttl_frame, CAL_FRAME_ABORT, &result);
  CHECK_EQ(result.cause, CAL_CAUSE_CONTRACT);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_ILM_MISS);
  CHECK_EQ(beat(0x3, 0x0, 0x2, NULL), 0);

  /* A forwarded frame names no cause */
  cal_ref_sticky_clear();
  CHECK_EQ(swap_entry(100, 200, 1), 0);
  commit_at(7);
  CHECK_EQ(beat(0xF, 0x5, 0xA, NULL), CAL_SEG_START | (CAL_SEG_END << 8) | (CAL_SEG_START << 16) |
                                          (CAL_SEG_END << 24));
  miss_stack[0] = label_word(100, 0, 1, 64);
  mpls(&miss_frame, 64, 0, miss_stack, 1, 0x45);
  run(7, &miss_frame, CAL_FRAME_MAC_ERROR, &result);
  CHECK_EQ(result.action, CAL_ACT_FORWARD);
  CHECK_EQ(cal_ref_sticky(), 0);
  CHECK_EQ(cal_ref_sticky_allowed(), 0);

  /* Outcomes the testbench reads from the device: frame 8 keeps its place */
  run(8, &ttl_frame, 0, &result);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_TTL_EXPIRED), 4);
  CHECK_EQ(cal_ref_frame_moved(8, CAL_CAUSE_PUNT_OVERFLOW), 0);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_TTL_EXPIRED), 3);
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_PUNT_OVERFLOW), 1);
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_PUNT_OVERFLOW);
  CHECK(cal_ref_sticky_exact());
  CHECK_EQ(cal_ref_frame_moved(7, CAL_CAUSE_PUNT_OVERFLOW), CAL_REF_E_ARGUMENT);
  CHECK_EQ(cal_ref_moved(CAL_CAUSE_OVERFLOW, CAL_CAUSE_PUNT_OVERFLOW), CAL_REF_E_ARGUMENT);
  CHECK_EQ(cal_ref_moved(CAL_CAUSE_ILM_MISS, CAL_CAUSE_PUNT_OVERFLOW), 0);
  CHECK(!cal_ref_sticky_exact());

  /* A clear with frames 9 and 10 in flight: either frame, or the later contract event */
  cal_ref_sticky_clear();
  miss_stack[0] = label_word(102, 0, 1, 64);
  mpls(&miss_frame, 64, 0, miss_stack, 1, 0x45);
  CHECK_EQ(beat(0xF, 0x5, 0xA, NULL), CAL_SEG_START | (CAL_SEG_END << 8) | (CAL_SEG_START << 16) |
                                          (CAL_SEG_END << 24));
  cal_ref_sticky_clear_in_flight();
  CHECK_EQ(beat(0x1, 0x0, 0x0, NULL), CAL_SEG_DISCARD | CAL_SEG_RUN);
  run(9, &miss_frame, 0, &result);
  run(10, &ttl_frame, 0, &result);
  CHECK(!cal_ref_sticky_exact());
  CHECK_EQ(cal_ref_sticky(), 0x80000000u | CAL_CAUSE_CONTRACT);
  CHECK_EQ(cal_ref_sticky_allowed() & ((1u << CAL_CAUSE_ILM_MISS) | (1u << CAL_CAUSE_TTL_EXPIRED) |
                                       (1u << CAL_CAUSE_CONTRACT)),
           (1u << CAL_CAUSE_ILM_MISS) | (1u << CAL_CAUSE_TTL_EXPIRED) | (1u << CAL_CAUSE_CONTRACT));
  CHECK_EQ(cal_ref_counter_lo(CAL_CAUSE_ILM_MISS), 3);
}

/* EXPECTED STACK LINES */
static void test_expect_line(void) {
  frame_t frame;
  result_t result;
  unsigned stack[] = {label_word(300, 6, 0, 100), label_word(900, 1, 1, 50)};
  unsigned bottom[] = {label_word(410, 5, 1, 80)};

  fresh();
  CHECK_EQ(stage(300, CAL_OP_SWAP_PUSH1, 301, 5000, 0, 0x00AA, 0, 0, 3), 0);
  CHECK_EQ(stage(410, CAL_OP_POP, 0, 0, 0, 0x0050, 0, 0, 0), 0);
  commit_at(0);

  mpls(&frame, 128, 1, stack, 2, 0x45);
  put32(frame.bytes + 124, 0x00C0FFEE);
  run(0, &frame, 0, &result);
  CHECK(strcmp(cal_ref_expect_line(), "00c0ffee M 8847 5000/6/0/99 301/6/0/99 900/1/1/50") == 0);

  mpls(&frame, 64, 0, bottom, 1, 0x45);
  put32(frame.bytes + 60, 0x12345678);
  run(1, &frame, 0, &result);
  CHECK(strcmp(cal_ref_expect_line(), "12345678 M 0800") == 0);

  stack[0] = label_word(5, 0, 0, 9);
  mpls(&frame, 64, 2, stack, 2, 0x45);
  put32(frame.bytes + 60, 0xA);
  run(2, &frame, 0, &result);
  CHECK(strcmp(cal_ref_expect_line(), "0000000a P 8847 5/0/0/9 900/1/1/50") == 0);

  stack[0] = label_word(3000, 0, 1, 9);
  mpls(&frame, 64, 2, stack, 2, 0x45);
  put32(frame.bytes + 60, 0xB);
  run(3, &frame, 0, &result);
  CHECK(strcmp(cal_ref_expect_line(), "0000000b D") == 0);
}

/*
 * Random commands against a second implementation that keeps the control
 * nibble, both slots and the committed tag of every entry. Frames are bound
 * one at a time, so a commit's boundary is the next number and its retire pass
 * runs at once. The model is asked afterwards, in reverse order, for the same
 * lookups.
 */
#define EMU_ENTRIES 64
#define EMU_LOOKUPS 20000

typedef struct {
  unsigned sel;
  unsigned pend;
  unsigned tag;
  unsigned live;
  unsigned nh[2];
} emu_entry_t;

static emu_entry_t emu[EMU_ENTRIES];
static unsigned emu_epoch;
static unsigned emu_base;
static unsigned emu_staged[EMU_ENTRIES];
static int emu_staged_count;

static unsigned lookup_label[EMU_LOOKUPS];
static unsigned lookup_seq[EMU_LOOKUPS];
static int lookup_nh[EMU_LOOKUPS];

static unsigned random_state = 12345;

static unsigned random_below(unsigned limit) {
  random_state = random_state * 1103515245u + 12345u;
  return (random_state >> 8) % limit;
}

static int emu_lookup(unsigned label) {
  const emu_entry_t *entry;
  unsigned nh;

  if (label < RESERVED_TEST_LABELS || label < emu_base || label - emu_base >= EMU_ENTRIES) {
    return -1;
  }
  entry = &emu[label - emu_base];
  if (entry->pend && entry->tag == emu_epoch) {
    nh = entry->nh[!entry->sel];
  } else if (entry->live) {
    nh = entry->nh[entry->sel];
  } else {
    return -1;
  }
  return nh == 0 ? -1 : (int)nh;
}

static int model_lookup(unsigned seq, unsigned label) {
  frame_t frame;
  result_t result;
  unsigned stack[] = {label_word(label, 0, 1, 64)};

  mpls(&frame, 64, 0, stack, 1, 0x45);
  run(seq, &frame, 0, &result);
  return result.action == CAL_ACT_FORWARD ? result.nh : -1;
}

static void test_random_history(void) {
  static const unsigned bases[] = {0, 16, 40, 100};
  unsigned seq = 0;
  unsigned next_nh = 1;
  unsigned open_base = 0;
  int open_block = 0;
  int poisoned = 0;
  int lookups = 0;
  int i;

  CHECK_EQ(cal_ref_init(EMU_ENTRIES), 0);
  memset(emu, 0, sizeof(emu));
  emu_epoch = 0;
  emu_base = 0;
  emu_staged_count = 0;

  while (lookups < EMU_LOOKUPS) {
    unsigned roll = random_below(100);
    if (roll < 50) {
      unsigned label = random_below(180);
      lookup_label[lookups] = label;
      lookup_seq[lookups] = seq;
      lookup_nh[lookups] = emu_lookup(label);
      lookups++;
      seq++;
    } else if (roll < 85) {
      unsigned newest = open_block ? open_base : emu_base;
      unsigned label = newest + random_below(EMU_ENTRIES + 4);
      unsigned nh = random_below(8) == 0 ? 0 : next_nh++;
      int result = stage(label, nh ? CAL_OP_SWAP : CAL_OP_INVALID, 77, 0, 0, nh, 0, 0, 0);
      if ((result & (int)CAL_ERR_MASK) == 0) {
        emu_entry_t *entry = &emu[label - newest];
        if (entry->pend && entry->tag == emu_epoch) {
          entry->sel = !entry->sel;
          entry->live = 1;
        }
        entry->nh[!entry->sel] = nh;
        entry->pend = 1;
        entry->tag = !emu_epoch;
        emu_staged[emu_staged_count++] = label - newest;
      } else {
        poisoned = 1;
      }
    } else if (roll < 88) {
      unsigned base = bases[random_below(4)];
      if ((block(base) & (int)CAL_ERR_MASK) == 0) {
        open_block = 1;
        open_base = base;
      } else {
        poisoned = 1;
      }
    } else {
      unsigned id = cal_ref_open_id();
      int publish = roll < 97 && !poisoned;
      CHECK_EQ(publish ? commit() : abort_txn(), publish ? CAL_PUSH_COMMITS : CAL_PUSH_ABORTS);
      if (publish) {
        CHECK_EQ(cal_ref_boundary(id, seq), 0);
        emu_epoch = !emu_epoch;
        if (open_block) {
          emu_base = open_base;
        }
      }
      for (i = 0; i < emu_staged_count; i++) {
        emu_entry_t *entry = &emu[emu_staged[i]];
        if (publish && entry->pend && entry->tag == emu_epoch) {
          entry->sel = !entry->sel;
          entry->live = 1;
        }
        entry->pend = 0;
      }
      emu_staged_count = 0;
      open_block = 0;
      poisoned = 0;
      cal_ref_err_clear(CAL_ERR_MASK);
    }
  }

  for (i = EMU_LOOKUPS - 1; i >= 0; i--) {
    int nh = model_lookup(lookup_seq[i], lookup_label[i]);
    if (nh != lookup_nh[i]) {
      CHECK_EQ(nh, lookup_nh[i]);
      printf("  lookup %d: label %u at %u\n", i, lookup_label[i], lookup_seq[i]);
      break;
    }
  }
  checks++;
}

static void test_arguments(void) {
  CHECK_EQ(cal_ref_init(0), CAL_REF_E_ARGUMENT);
  CHECK_EQ(cal_ref_init(3000), CAL_REF_E_ARGUMENT);
  CHECK_EQ(cal_ref_init(16), 0);
  CHECK_EQ(swap_entry(15, 1, 1) & 0xFF, (int)CAL_ERR_STAGE_RESERVED);
  CHECK_EQ(abort_txn(), CAL_PUSH_ABORTS);
  CHECK_EQ(block(32), 0);
  CHECK_EQ(swap_entry(47, 1, 1), 0);
  CHECK_EQ(swap_entry(48, 1, 1) & 0xFF, (int)CAL_ERR_STAGE_OUT_OF_BLOCK);
}

int main(void) {
  test_swap_with_tags();
  test_start_causes();
  test_truncated();
  test_push();
  test_pop();
  test_end_causes();
  test_boundaries();
  test_blocks();
  test_refusals();
  test_push_full();
  test_contract();
  test_sticky_order();
  test_expect_line();
  test_random_history();
  test_arguments();

  printf("%d checks, %d failed\n", checks, failures);
  return failures != 0;
}
