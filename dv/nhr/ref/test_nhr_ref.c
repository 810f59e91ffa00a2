#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cal_nhr_ref.h"

#define FRAME_MAX 20000
#define NH_ENTRIES 16384
#define BUCKETS 16384
#define PATHS 4096

static int failures;
static int checks;

#define CHECK(condition)                                          \
  do {                                                            \
    checks++;                                                     \
    if (!(condition)) {                                           \
      failures++;                                                 \
      printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #condition); \
    }                                                             \
  } while (0)

#define CHECK_EQ(actual, expected)                                                            \
  do {                                                                                        \
    long long actual_value = (long long)(actual);                                             \
    long long expected_value = (long long)(expected);                                         \
    checks++;                                                                                 \
    if (actual_value != expected_value) {                                                     \
      failures++;                                                                             \
      printf("FAIL %s:%d: %s is %lld (0x%llx), expected %lld (0x%llx)\n", __FILE__, __LINE__, \
             #actual, actual_value, actual_value, expected_value, expected_value);            \
    }                                                                                         \
  } while (0)

/* FRAME BUILDING */
typedef struct {
  unsigned char bytes[FRAME_MAX];
  int len;
} frame_t;

static void put16(unsigned char *bytes, unsigned value) {
  bytes[0] = (unsigned char)(value >> 8);
  bytes[1] = (unsigned char)value;
}

static void put32(unsigned char *bytes, unsigned value) {
  put16(bytes, value >> 16);
  put16(bytes + 2, value & 0xFFFF);
}

static void frame_start(frame_t *frame, int len) {
  static const unsigned char dst[6] = {0x02, 0, 0, 0, 0, 0x01};
  static const unsigned char src[6] = {0x02, 0, 0, 0, 0x01, 0x01};
  int i;

  memset(frame, 0, sizeof(*frame));
  frame->len = len;
  for (i = 14; i < len; i++) {
    frame->bytes[i] = (unsigned char)(0xA5 ^ i);
  }
  memcpy(frame->bytes, dst, 6);
  memcpy(frame->bytes + 6, src, 6);
}

/* Writes the types from byte 12 on, tags included, and returns the offset after the EtherType */
static int frame_types(frame_t *frame, const unsigned *types, int count) {
  int offset = 12;
  int i;

  for (i = 0; i < count; i++) {
    put16(&frame->bytes[offset], types[i]);
    if (i + 1 < count) {
      put16(&frame->bytes[offset + 2], 0x0064 + (unsigned)i);
    }
    offset += 4;
  }
  return offset - 2;
}

static int frame_labels(frame_t *frame, int offset, const unsigned *labels, int count, int bottom) {
  int i;

  for (i = 0; i < count; i++) {
    unsigned s = bottom && i == count - 1;
    put32(&frame->bytes[offset], labels[i] << 12 | 0x3u << 9 | s << 8 | 64);
    offset += 4;
  }
  return offset;
}

static void frame_ipv4(frame_t *frame, int offset, unsigned ihl, unsigned protocol, unsigned fragment,
                       unsigned sport, unsigned dport) {
  unsigned char *ip = &frame->bytes[offset];

  ip[0] = (unsigned char)(0x40 | ihl);
  ip[1] = 0;
  put16(ip + 2, 20 + 4 * (ihl - 5) + 8);
  put16(ip + 4, 0x1234);
  put16(ip + 6, fragment);
  ip[8] = 64;
  ip[9] = (unsigned char)protocol;
  put16(ip + 10, 0);
  put32(ip + 12, 0x0A010001);
  put32(ip + 16, 0x0A020002);
  put16(ip + 4 * ihl, sport);
  put16(ip + 4 * ihl + 2, dport);
}

static void frame_ipv6(frame_t *frame, int offset, unsigned flow, unsigned next, unsigned sport,
                       unsigned dport) {
  static const unsigned char src[16] = {0x20, 0x01, 0x0d, 0xb8, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1};
  static const unsigned char dst[16] = {0x20, 0x01, 0x0d, 0xb8, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 2};
  unsigned char *ip = &frame->bytes[offset];

  put32(ip, 0x60000000u | 0x00F00000u | flow);
  put16(ip + 4, 8);
  ip[6] = (unsigned char)next;
  ip[7] = 64;
  memcpy(ip + 8, src, 16);
  memcpy(ip + 24, dst, 16);
  if (offset + 44 <= frame->len) {
    put16(ip + 40, sport);
    put16(ip + 42, dport);
  }
}

static void stage_frame(const frame_t *frame) {
  int i;

  for (i = 0; i < frame->len; i++) {
    cal_nhr_ref_in_byte(i, frame->bytes[i]);
  }
}

/* Key lines of the directed frames, for tshark_nhr_check.py at its default settings */
static FILE *directed_keys;

static void directed_keys_end(void) {
  if (directed_keys != NULL) {
    fclose(directed_keys);
    directed_keys = NULL;
  }
}

static void check_key(const frame_t *frame, const char *key, unsigned hash) {
  stage_frame(frame);
  if (directed_keys != NULL) {
    fprintf(directed_keys, "%s\n", cal_nhr_ref_key_line(frame->len));
  }
  CHECK(strcmp(cal_nhr_ref_key(frame->len), key) == 0);
  CHECK_EQ(cal_nhr_ref_hash(frame->len), hash);
  if (strcmp(cal_nhr_ref_key(frame->len), key) != 0) {
    printf("  key  %s\n  want %s\n", cal_nhr_ref_key(frame->len), key);
  }
}

/* The usual test frame: two labels over IPv4 UDP, hash 0xc297e402 */
static void plain_frame(frame_t *frame) {
  static const unsigned types[] = {0x8847};
  static const unsigned labels[] = {1000, 2000};
  int offset;

  frame_start(frame, 128);
  offset = frame_types(frame, types, 1);
  offset = frame_labels(frame, offset, labels, 2, 1);
  frame_ipv4(frame, offset, 5, 17, 0, 1234, 5678);
}

#define PLAIN_HASH 0xc297e402u

/* COMMANDS */
static unsigned cycle_now;

static int push(unsigned w0, unsigned w1, unsigned w2, unsigned w3) {
  cycle_now++;
  return cal_nhr_ref_push(w0, w1, w2, w3, 0, cycle_now);
}

static int push_at(unsigned cycle, unsigned w0, unsigned w1, unsigned w2, unsigned w3) {
  return cal_nhr_ref_push(w0, w1, w2, w3, 0, cycle);
}

static unsigned stage_w1(unsigned type, unsigned index, unsigned k) {
  return index | k << 16 | type << 20;
}

static int stage(unsigned nh, unsigned type, unsigned index, unsigned k) {
  return push(nh, stage_w1(type, index, k), 0, (unsigned)CAL_NHR_OPC_STAGE << 28);
}

static int commit(void) { return push(0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28); }
static int abort_txn(void) { return push(0, 0, 0, (unsigned)CAL_NHR_OPC_ABORT << 28); }

static unsigned bucket_w0(unsigned first, unsigned count, unsigned valid) {
  return first | (count - 1) << 16 | valid << 20;
}

static int bucket_at(unsigned cycle, unsigned first, unsigned count, unsigned valid, unsigned p0,
                     unsigned p1, unsigned p2, unsigned p3) {
  return push_at(cycle, bucket_w0(first, count, valid), p0 | p1 << 16, p2 | p3 << 16,
                 (unsigned)CAL_NHR_OPC_BUCKET << 28);
}

typedef struct {
  unsigned valid;
  unsigned dest;
  unsigned adj;
  unsigned group;
} hop_t;

static int path_at(unsigned cycle, unsigned index, hop_t primary, hop_t backup) {
  unsigned w1 = primary.dest | primary.adj << 12 | primary.valid << 28;
  unsigned w2 = backup.dest | backup.adj << 12 | backup.valid << 28;
  unsigned w3 = primary.group | backup.group << 10 | (unsigned)CAL_NHR_OPC_PATH << 28;
  return push_at(cycle, index, w1, w2, w3);
}

static int protection_at(unsigned cycle, unsigned opcode, unsigned group) {
  return push_at(cycle, group, 0, 0, opcode << 28);
}

static int frame_check(unsigned seq, const frame_t *frame, unsigned nh, int flags, unsigned window,
                       unsigned out, int forwarded, hop_t hop, int backup) {
  stage_frame(frame);
  return cal_nhr_ref_frame(seq, frame->len, nh, flags, window, out, forwarded, hop.dest, hop.adj,
                           backup);
}

static const hop_t no_hop = {0, 0, 0, 0};

static unsigned long long counter(int index) {
  return (unsigned long long)cal_nhr_ref_counter_hi(index) << 32 | cal_nhr_ref_counter_lo(index);
}

/* REGISTER MAP */
static void test_registers(void) {
  unsigned value;
  unsigned addr;
  int mapped = 0;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);

  /* Access types, with address bits 1:0 ignored */
  CHECK_EQ(cal_nhr_ref_reg_access(0x000), CAL_NHR_REG_RO);
  CHECK_EQ(cal_nhr_ref_reg_access(0x00B), CAL_NHR_REG_RO);
  CHECK_EQ(cal_nhr_ref_reg_access(0x00C), CAL_NHR_REG_UNMAPPED);
  CHECK_EQ(cal_nhr_ref_reg_access(0x01E), CAL_NHR_REG_RW);
  CHECK_EQ(cal_nhr_ref_reg_access(0x02C), CAL_NHR_REG_RW);
  CHECK_EQ(cal_nhr_ref_reg_access(0x034), CAL_NHR_REG_W1C);
  CHECK_EQ(cal_nhr_ref_reg_access(0x038), CAL_NHR_REG_UNMAPPED);
  CHECK_EQ(cal_nhr_ref_reg_access(0x054), CAL_NHR_REG_UNMAPPED);
  CHECK_EQ(cal_nhr_ref_reg_access(0x05C), CAL_NHR_REG_UNMAPPED);
  CHECK_EQ(cal_nhr_ref_reg_access(0x060), CAL_NHR_REG_W1C);
  CHECK_EQ(cal_nhr_ref_reg_access(0x068), CAL_NHR_REG_UNMAPPED);
  CHECK_EQ(cal_nhr_ref_reg_access(0x154), CAL_NHR_REG_RO);
  CHECK_EQ(cal_nhr_ref_reg_access(0x158), CAL_NHR_REG_UNMAPPED);
  CHECK_EQ(cal_nhr_ref_reg_access(0x47C), CAL_NHR_REG_RO);
  CHECK_EQ(cal_nhr_ref_reg_access(0x480), CAL_NHR_REG_W1C);
  CHECK_EQ(cal_nhr_ref_reg_access(0x4FC), CAL_NHR_REG_W1C);
  CHECK_EQ(cal_nhr_ref_reg_access(0x500), CAL_NHR_REG_UNMAPPED);
  CHECK_EQ(cal_nhr_ref_reg_access(0xFFC), CAL_NHR_REG_UNMAPPED);
  for (addr = 0; addr < 0x1000; addr += 4) {
    mapped += cal_nhr_ref_reg_access(addr) != CAL_NHR_REG_UNMAPPED;
  }
  CHECK_EQ(mapped, 21 + 2 * 11 + 32 + 32);

  /* Reset values */
  CHECK(cal_nhr_ref_reg_known(0x000, &value) && value == 0xCA154E01u);
  CHECK(cal_nhr_ref_reg_known(0x004, &value) && value == 0x0806040Eu);
  CHECK(cal_nhr_ref_reg_known(0x008, &value) && value == 0x000A0C0Eu);
  CHECK(cal_nhr_ref_reg_known(0x010, &value) && value == 0x8847u);
  CHECK(cal_nhr_ref_reg_known(0x014, &value) && value == 0x88A88100u);
  CHECK(cal_nhr_ref_reg_known(0x018, &value) && value == 0x1Fu);
  CHECK(cal_nhr_ref_reg_known(0x01C, &value) && value == 0);
  CHECK(cal_nhr_ref_reg_known(0x800, &value) && value == 0);
  CHECK(!cal_nhr_ref_reg_known(0x020, &value));
  CHECK(!cal_nhr_ref_reg_known(0x064, &value));
  CHECK(!cal_nhr_ref_reg_known(0x030, &value));

  /* Writes: RO and unmapped refused, strobes honoured, CMD3 only through a push */
  CHECK_EQ(cal_nhr_ref_reg_write(0x000, 0, 0xF), CAL_NHR_RESP_SLVERR);
  CHECK_EQ(cal_nhr_ref_reg_write(0x600, 0, 0xF), CAL_NHR_RESP_SLVERR);
  CHECK_EQ(cal_nhr_ref_reg_write(0x400, 0, 0xF), CAL_NHR_RESP_SLVERR);
  CHECK_EQ(cal_nhr_ref_reg_write(0x012, 0xFFFF1234u, 0x1), CAL_NHR_RESP_OKAY);
  CHECK(cal_nhr_ref_reg_known(0x010, &value) && value == 0x8834u);
  CHECK_EQ(cal_nhr_ref_reg_write(0x014, 0x9100AAAAu, 0xC), CAL_NHR_RESP_OKAY);
  CHECK(cal_nhr_ref_reg_known(0x014, &value) && value == 0x91008100u);
  CHECK_EQ(cal_nhr_ref_reg_write(0x018, 0xFFFFFFE3u, 0xF), CAL_NHR_RESP_OKAY);
  CHECK(cal_nhr_ref_reg_known(0x018, &value) && value == 0x03u);
  CHECK_EQ(cal_nhr_ref_reg_write(0x020, 0x11223344u, 0x3), CAL_NHR_RESP_OKAY);
  CHECK(!cal_nhr_ref_reg_known(0x020, &value));
  CHECK_EQ(cal_nhr_ref_reg_write(0x020, 0x55667788u, 0xC), CAL_NHR_RESP_OKAY);
  CHECK(cal_nhr_ref_reg_known(0x020, &value) && value == 0x55663344u);
  CHECK_EQ(cal_nhr_ref_reg_write(0x02C, 0, 0xF), CAL_NHR_E_ARGUMENT);
  CHECK_EQ(cal_nhr_ref_reg_write(0x064, 0x2u, 0x1), CAL_NHR_RESP_OKAY);
  CHECK(cal_nhr_ref_reg_known(0x064, &value) && value == 0x2u);

  /* A push sets the command words, and a refused one leaves CMD3 */
  CHECK_EQ(push(1, 2, 3, (unsigned)CAL_NHR_OPC_NOP << 28 | 5), 0);
  CHECK(cal_nhr_ref_reg_known(0x02C, &value) && value == 5);
  CHECK_EQ(cal_nhr_ref_push(7, 8, 9, 0x6, 1, cycle_now), CAL_NHR_PUSH_SLVERR | CAL_NHR_ERR_PUSH_FULL |
                                                             CAL_NHR_PUSH_POISONS);
  CHECK(cal_nhr_ref_reg_known(0x02C, &value) && value == 5);
  CHECK(cal_nhr_ref_reg_known(0x028, &value) && value == 9);
  CHECK_EQ(push(1, 2, 3, 0x7), CAL_NHR_PUSH_SLVERR);
  CHECK(cal_nhr_ref_reg_known(0x02C, &value) && value == 5);

  /* W1C by byte */
  CHECK_EQ(cal_nhr_ref_reg_write(0x034, 0xFFu, 0xE), CAL_NHR_RESP_OKAY);
  CHECK_EQ(cal_nhr_ref_err_flags(), CAL_NHR_ERR_PUSH_FULL);
  CHECK_EQ(cal_nhr_ref_reg_write(0x034, 0x01u, 0x1), CAL_NHR_RESP_OKAY);
  CHECK_EQ(cal_nhr_ref_err_flags(), 0);
  CHECK_EQ(stage(NH_ENTRIES, CAL_NHR_SLOT_PATH, 0, 0), CAL_NHR_ERR_REFUSED_POISONED);
  CHECK_EQ(commit(), CAL_NHR_PUSH_ABORTS);
  CHECK_EQ(cal_nhr_ref_last_state(), CAL_NHR_STATE_ABORTED);

  /* A reset takes every register back */
  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  CHECK(cal_nhr_ref_reg_known(0x010, &value) && value == 0x8847u);
  CHECK(!cal_nhr_ref_reg_known(0x02C, &value));
  CHECK(!cal_nhr_ref_reg_known(0x064, &value));
}

/* PARSER AND HASH */
static void test_hash(void) {
  frame_t frame;
  int offset;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);

  plain_frame(&frame);
  check_key(&frame,
            "003e8007d00000000000000000000000000000000000000000000000000000000a0100010000000000"
            "000000000000000a020002000001104d2162e100000000",
            PLAIN_HASH);

  /* entropy label below an indicator */
  {
    static const unsigned types[] = {0x8847};
    static const unsigned labels[] = {500, 7, 123456};
    frame_start(&frame, 100);
    offset = frame_types(&frame, types, 1);
    offset = frame_labels(&frame, offset, labels, 3, 1);
    frame_ipv4(&frame, offset, 5, 17, 0, 1234, 5678);
    check_key(&frame,
              "1e2400000000000000000000000000000000000000000000000000000000000000000000000000"
              "00000000000000000000000000000000000000000400000000",
              0x23e23b81u);
  }

  /* indicator with S set is reserved */
  {
    static const unsigned types[] = {0x8847};
    static const unsigned labels[] = {500, 7};
    frame_start(&frame, 100);
    offset = frame_types(&frame, types, 1);
    offset = frame_labels(&frame, offset, labels, 2, 1);
    frame_ipv4(&frame, offset, 5, 17, 0, 1234, 5678);
    check_key(&frame,
              "001f4000000000000000000000000000000000000000000000000000000000000a01000100000000"
              "00000000000000000a020002000001104d2162e100000000",
              0xd5596dfeu);
  }

  /* reserved top label over IPv6 TCP */
  {
    static const unsigned types[] = {0x8847};
    static const unsigned labels[] = {3, 800};
    frame_start(&frame, 120);
    offset = frame_types(&frame, types, 1);
    offset = frame_labels(&frame, offset, labels, 2, 1);
    frame_ipv6(&frame, offset, 0xABCDE, 6, 80, 443);
    check_key(&frame,
              "000000032000000000000000000000000000000020010db80000000000000000000000012001"
              "0db8000000000000000000000002abcde06005001bb200000000",
              0xe044f3c9u);
  }

  /* IPv4 fragment keeps its protocol and drops its ports */
  {
    static const unsigned types[] = {0x8847};
    static const unsigned labels[] = {1000};
    frame_start(&frame, 100);
    offset = frame_types(&frame, types, 1);
    offset = frame_labels(&frame, offset, labels, 1, 1);
    frame_ipv4(&frame, offset, 5, 17, 0x2000, 1234, 5678);
    check_key(&frame,
              "003e8000000000000000000000000000000000000000000000000000000000000a01000100000000"
              "00000000000000000a020002000001100000000100000000",
              0x94d38ffcu);
  }

  /* IPv4 with an option word */
  {
    static const unsigned types[] = {0x8847};
    static const unsigned labels[] = {1000};
    frame_start(&frame, 100);
    offset = frame_types(&frame, types, 1);
    offset = frame_labels(&frame, offset, labels, 1, 1);
    frame_ipv4(&frame, offset, 6, 6, 0x4000, 1111, 2222);
    check_key(&frame,
              "003e8000000000000000000000000000000000000000000000000000000000000a01000100000000"
              "00000000000000000a0200020000006045708ae100000000",
              0x2aa1c93bu);
  }

  /* IPv4 header length below 5 under a label keeps the addresses and protocol, not the ports */
  {
    static const unsigned types[] = {0x8847};
    static const unsigned labels[] = {1000};
    frame_start(&frame, 100);
    offset = frame_types(&frame, types, 1);
    offset = frame_labels(&frame, offset, labels, 1, 1);
    frame_ipv4(&frame, offset, 5, 17, 0, 1234, 5678);
    frame.bytes[offset] = 0x43;
    check_key(&frame,
              "003e8000000000000000000000000000000000000000000000000000000000000a01000100000000"
              "00000000000000000a020002000001100000000100000000",
              0x94d38ffcu);
  }

  /* a cut IPv4 header whose total length says 16 keeps what lies within the frame */
  {
    static const unsigned types[] = {0x0800};
    frame_start(&frame, 60);
    offset = frame_types(&frame, types, 1);
    frame_ipv4(&frame, offset, 5, 17, 0, 1, 2);
    put16(&frame.bytes[offset + 2], 16);
    frame.len = 30;
    check_key(&frame,
              "00000000000000000000000000000000000000000000000000000000000000000a01000100000000"
              "000000000000000000000000000001100000000100000000",
              0x3743aaeeu);
  }

  /* length fields play no part, so a zero IPv6 payload length keeps the ports */
  {
    static const unsigned types[] = {0x86DD};
    frame_start(&frame, 58);
    offset = frame_types(&frame, types, 1);
    frame_ipv6(&frame, offset, 0xCDEF0, 17, 53, 5353);
    put16(&frame.bytes[offset + 4], 0);
    check_key(&frame,
              "000000000000000000000000000000000000000020010db80000000000000000000000012001"
              "0db8000000000000000000000002cdef011003514e9200000000",
              0xb759b0cfu);
  }

  /* an IPv6 payload whose bytes 1 and 2 are ff 03, as in PPP framing */
  {
    static const unsigned types[] = {0x8847};
    static const unsigned labels[] = {1000};
    frame_start(&frame, 120);
    offset = frame_types(&frame, types, 1);
    offset = frame_labels(&frame, offset, labels, 1, 1);
    frame_ipv6(&frame, offset, 0xF0333, 6, 80, 443);
    check_key(&frame,
              "003e80000000000000000000000000000000000020010db80000000000000000000000012001"
              "0db8000000000000000000000002f033306005001bb200000000",
              0xaf5b1adfu);
  }

  /* popped IPv6 */
  {
    static const unsigned types[] = {0x86DD};
    frame_start(&frame, 90);
    offset = frame_types(&frame, types, 1);
    frame_ipv6(&frame, offset, 0x12345, 17, 53, 5353);
    check_key(&frame,
              "000000000000000000000000000000000000000020010db80000000000000000000000012001"
              "0db80000000000000000000000021234511003514e9200000000",
              0x83f472bfu);
  }

  /* a third tag and another EtherType both hash the MAC addresses */
  {
    static const unsigned three_tags[] = {0x8100, 0x88A8, 0x8100, 0x8847};
    static const unsigned other[] = {0x0806};
    const char *key =
        "000000000000000000000000000000000000000000000000000000000000020000000101000000"
        "00000000000000020000000001000000000000000300000000";
    frame_start(&frame, 64);
    frame_types(&frame, three_tags, 4);
    check_key(&frame, key, 0x3852d39du);
    frame_start(&frame, 64);
    frame_types(&frame, other, 1);
    check_key(&frame, key, 0x3852d39du);
  }

  /* eight labels without S */
  {
    static const unsigned types[] = {0x8847};
    static const unsigned labels[] = {16, 17, 18, 19, 20, 21, 22, 23};
    frame_start(&frame, 96);
    offset = frame_types(&frame, types, 1);
    frame_labels(&frame, offset, labels, 8, 0);
    check_key(&frame,
              "000100001100012000130001400015000160001700000000000000000000000000000000000000"
              "00000000000000000000000000000000000000000000000000",
              0x6dd0ad23u);
  }

  /* two tags and eight labels push the IPv6 ports past the window */
  {
    static const unsigned types[] = {0x8100, 0x88A8, 0x8847};
    static const unsigned labels[] = {100, 101, 102, 103, 104, 105, 106, 107};
    frame_start(&frame, 200);
    offset = frame_types(&frame, types, 3);
    offset = frame_labels(&frame, offset, labels, 8, 1);
    frame_ipv6(&frame, offset, 0x54321, 17, 7, 8);
    check_key(&frame,
              "0006400065000660006700068000690006a0006b20010db8000000000000000000000001200"
              "10db8000000000000000000000002543211100000000200000000",
              0xafe42484u);
  }

  /* 29-byte popped IPv4 keeps only the protocol */
  {
    static const unsigned types[] = {0x0800};
    frame_start(&frame, 40);
    offset = frame_types(&frame, types, 1);
    frame_ipv4(&frame, offset, 5, 17, 0, 1, 2);
    frame.len = 29;
    check_key(&frame,
              "000000000000000000000000000000000000000000000000000000000000000000000000000000"
              "00000000000000000000000000000001100000000100000000",
              0xd1d8dc37u);
  }

  /* labels disabled: the indicator is not followed */
  directed_keys_end();
  {
    static const unsigned types[] = {0x8847};
    static const unsigned labels[] = {500, 7, 123456};
    cal_nhr_ref_config(0x8847, 0x8100, 0x88A8, 0x1E, 0);
    frame_start(&frame, 100);
    offset = frame_types(&frame, types, 1);
    offset = frame_labels(&frame, offset, labels, 3, 1);
    frame_ipv4(&frame, offset, 5, 17, 0, 1234, 5678);
    check_key(&frame,
              "00000000000000000000000000000000000000000000000000000000000000000a010001000000"
              "0000000000000000000a020002000001104d2162e100000000",
              0x20538bd2u);
  }

  /* seed */
  cal_nhr_ref_config(0x8847, 0x8100, 0x88A8, 0x1F, 0x12345678);
  plain_frame(&frame);
  stage_frame(&frame);
  CHECK_EQ(cal_nhr_ref_hash(frame.len), 0xb233fbc1u);

  /* an all-zero key leaves the CRC register shifting the seed alone */
  cal_nhr_ref_config(0x8847, 0x8100, 0x88A8, 0x00, 0xFFFFFFFF);
  {
    static const unsigned types[] = {0x8847};
    static const unsigned labels[] = {1000};
    frame_start(&frame, 40);
    offset = frame_types(&frame, types, 1);
    frame_labels(&frame, offset, labels, 1, 1);
    frame.bytes[offset + 4] = 0x10;
    stage_frame(&frame);
    CHECK_EQ(cal_nhr_ref_hash(frame.len), 0x93394e51u);
  }
}

/* TRANSACTIONS */
static void test_transactions(void) {
  int i;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  CHECK_EQ(cal_nhr_ref_open_id(), 0);
  CHECK_EQ(cal_nhr_ref_last_state(), CAL_NHR_STATE_NONE);

  /* each refusal alone */
  CHECK_EQ(stage(NH_ENTRIES, CAL_NHR_SLOT_PATH, 1, 0),
           CAL_NHR_ERR_STAGE_RANGE | CAL_NHR_PUSH_POISONS);
  CHECK_EQ(cal_nhr_ref_open_status(), 0x10000);
  CHECK_EQ(stage(1, CAL_NHR_SLOT_PATH, 1, 0), CAL_NHR_ERR_REFUSED_POISONED);
  CHECK_EQ(commit(), CAL_NHR_PUSH_ABORTS);
  CHECK_EQ(cal_nhr_ref_last_state(), CAL_NHR_STATE_ABORTED);
  CHECK_EQ(cal_nhr_ref_last_id(), 0);
  CHECK_EQ(cal_nhr_ref_open_id(), 1);
  CHECK_EQ(cal_nhr_ref_err_flags(), CAL_NHR_ERR_STAGE_RANGE | CAL_NHR_ERR_REFUSED_POISONED);
  cal_nhr_ref_err_clear(0xFF);

  /* range wins over a bad slot */
  CHECK_EQ(stage(0xFFFF, 3, 0, 0), CAL_NHR_ERR_STAGE_RANGE | CAL_NHR_PUSH_POISONS);
  CHECK_EQ(abort_txn(), CAL_NHR_PUSH_ABORTS);

  {
    static const unsigned bad[][3] = {
        {3, 0, 0},                                /* undefined type */
        {CAL_NHR_SLOT_GROUP, 0, 13},              /* k above 12 */
        {CAL_NHR_SLOT_GROUP, 8, 4},               /* misaligned base */
        {CAL_NHR_SLOT_GROUP, BUCKETS - 4096, 13}, /* k wins over the range */
        {CAL_NHR_SLOT_GROUP, BUCKETS - 2048, 12}, /* runs past the table */
        {CAL_NHR_SLOT_PATH, PATHS, 0},            /* path past the table */
    };
    for (i = 0; i < (int)(sizeof(bad) / sizeof(bad[0])); i++) {
      CHECK_EQ(stage(5, bad[i][0], bad[i][1], bad[i][2]),
               CAL_NHR_ERR_STAGE_SLOT | CAL_NHR_PUSH_POISONS);
      CHECK_EQ(abort_txn(), CAL_NHR_PUSH_ABORTS);
    }
  }

  /* DROP stores index and k as given, GROUP at the last legal place */
  CHECK_EQ(stage(5, CAL_NHR_SLOT_DROP, 0xFFFF, 15), 0);
  CHECK_EQ(stage(6, CAL_NHR_SLOT_GROUP, BUCKETS - 4096, 12), 0);
  CHECK_EQ(stage(7, CAL_NHR_SLOT_PATH, PATHS - 1, 0), 0);
  CHECK_EQ(stage(0, CAL_NHR_SLOT_PATH, 0, 0), 0);
  CHECK_EQ(cal_nhr_ref_open_status(), 4);
  CHECK_EQ(abort_txn(), CAL_NHR_PUSH_ABORTS);
  CHECK_EQ(cal_nhr_ref_err_flags(), CAL_NHR_ERR_STAGE_RANGE | CAL_NHR_ERR_STAGE_SLOT);
  cal_nhr_ref_err_clear(0xFF);

  /* 256 distinct entries, restages count once, the 257th is refused */
  for (i = 0; i < 256; i++) {
    CHECK_EQ(stage((unsigned)i * 3, CAL_NHR_SLOT_PATH, 1, 0), 0);
  }
  CHECK_EQ(stage(0, CAL_NHR_SLOT_PATH, 2, 0), 0);
  CHECK_EQ(stage(765, CAL_NHR_SLOT_PATH, 2, 0), 0);
  CHECK_EQ(cal_nhr_ref_open_status(), 256);
  CHECK_EQ(stage(1, CAL_NHR_SLOT_PATH, 2, 0), CAL_NHR_ERR_STAGE_LIMIT | CAL_NHR_PUSH_POISONS);
  CHECK_EQ(cal_nhr_ref_open_status(), 0x10100);
  CHECK_EQ(commit(), CAL_NHR_PUSH_ABORTS);
  CHECK_EQ(cal_nhr_ref_open_id(), 10);
  cal_nhr_ref_err_clear(0xFF);

  /* opcodes */
  CHECK_EQ(push(0, 0, 0, 0), 0);
  for (i = 9; i < 16; i++) {
    CHECK_EQ(push(0, 0, 0, (unsigned)i << 28), CAL_NHR_ERR_BAD_OPCODE);
  }
  CHECK_EQ(push(0, 0, 0, 1u << 28), CAL_NHR_ERR_BAD_OPCODE);
  CHECK_EQ(cal_nhr_ref_open_status(), 0);
  cal_nhr_ref_err_clear(0xFF);

  /* plain write refusals */
  CHECK_EQ(bucket_at(++cycle_now, BUCKETS - 2, 3, 0, 0, 0, 0, 0), CAL_NHR_ERR_WRITE_RANGE);
  CHECK_EQ(bucket_at(++cycle_now, BUCKETS - 2, 2, 0, 0, 0, 0, 0), 0);
  CHECK_EQ(bucket_at(++cycle_now, 0, 4, 0x4, 0, 0, PATHS, 0), CAL_NHR_ERR_WRITE_RANGE);
  CHECK_EQ(bucket_at(++cycle_now, 0, 4, 0xB, 0, 0, PATHS, 0), 0);
  CHECK_EQ(bucket_at(++cycle_now, 0, 2, 0xF, 0, 0, PATHS, PATHS), 0);
  CHECK_EQ(path_at(++cycle_now, PATHS, no_hop, no_hop), CAL_NHR_ERR_WRITE_RANGE);
  CHECK_EQ(path_at(++cycle_now, PATHS - 1, no_hop, no_hop), 0);
  CHECK_EQ(cal_nhr_ref_open_status(), 0);
  CHECK_EQ(cal_nhr_ref_err_flags(), CAL_NHR_ERR_WRITE_RANGE);
  cal_nhr_ref_err_clear(0xFF);

  /* a full FIFO poisons the open transaction and refuses every push until cleared */
  CHECK_EQ(stage(1, CAL_NHR_SLOT_PATH, 1, 0), 0);
  CHECK_EQ(cal_nhr_ref_push(0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28, 1, ++cycle_now),
           CAL_NHR_PUSH_SLVERR | CAL_NHR_ERR_PUSH_FULL | CAL_NHR_PUSH_POISONS);
  CHECK_EQ(cal_nhr_ref_push(0, 0, 0, 0, 1, ++cycle_now), CAL_NHR_PUSH_SLVERR);
  CHECK_EQ(cal_nhr_ref_push(0, 0, 0, 0, 0, ++cycle_now), CAL_NHR_PUSH_SLVERR);
  CHECK_EQ(cal_nhr_ref_open_status(), 0x10001);
  cal_nhr_ref_err_clear(CAL_NHR_ERR_PUSH_FULL);
  CHECK_EQ(commit(), CAL_NHR_PUSH_ABORTS);

  /* a commit's ids and states */
  CHECK_EQ(stage(1, CAL_NHR_SLOT_PATH, 1, 0), 0);
  CHECK_EQ(commit(), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(cal_nhr_ref_last_id(), 11);
  CHECK_EQ(cal_nhr_ref_open_id(), 12);
  CHECK_EQ(cal_nhr_ref_last_state(), CAL_NHR_STATE_COMMITTED);
  CHECK_EQ(cal_nhr_ref_retired(11, 100), CAL_NHR_E_ARGUMENT);
  CHECK_EQ(cal_nhr_ref_boundary(11, 5), 0);
  CHECK_EQ(cal_nhr_ref_last_boundary(), 5);
  CHECK_EQ(cal_nhr_ref_retired(11, 100), 0);
  CHECK_EQ(cal_nhr_ref_last_state(), CAL_NHR_STATE_RETIRED);
  CHECK_EQ(commit(), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(cal_nhr_ref_boundary(12, 4), CAL_NHR_E_ILLEGAL);
  CHECK_EQ(abort_txn(), CAL_NHR_PUSH_ABORTS);
  CHECK_EQ(cal_nhr_ref_last_boundary(), 4);
  CHECK_EQ(cal_nhr_ref_last_state(), CAL_NHR_STATE_ABORTED);
}

/* RESOLUTION AND PROTECTION */
static void test_resolution(void) {
  static const hop_t primary = {1, 0x123, 0x4567, 3};
  static const hop_t backup = {1, 0x321, 0x7654, 4};
  frame_t frame;
  hop_t other;
  int i;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  plain_frame(&frame);

  CHECK_EQ(path_at(10, 5, primary, backup), 0);
  CHECK_EQ(push_at(11, 7, stage_w1(CAL_NHR_SLOT_PATH, 5, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(12, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  cal_nhr_ref_settle(100);
  CHECK_EQ(cal_nhr_ref_boundary(0, 0), 0);

  /* groups are down after reset */
  CHECK_EQ(cal_nhr_ref_prot_down(0), 0xFFFFFFFFu);
  CHECK_EQ(frame_check(0, &frame, 7, 0, 200, 230, 0, no_hop, 0), 1);
  CHECK_EQ(frame_check(1, &frame, 7, 0, 201, 231, 1, primary, 0), 0);

  /* primary up */
  CHECK_EQ(protection_at(300, CAL_NHR_OPC_UP, 3), 0);
  cal_nhr_ref_settle(310);
  CHECK_EQ(cal_nhr_ref_prot_down(0), 0xFFFFFFF7u);
  CHECK_EQ(frame_check(2, &frame, 7, 0, 400, 430, 1, primary, 0), 1);
  CHECK_EQ(frame_check(3, &frame, 7, 0, 401, 431, 1, backup, 1), 0);
  CHECK_EQ(frame_check(4, &frame, 7, 0, 402, 432, 0, no_hop, 0), 0);

  /* event on the primary, backup still down */
  cal_nhr_ref_event(3, 500);
  CHECK_EQ(cal_nhr_ref_prot_flags(0), 0x8);
  CHECK_EQ(frame_check(5, &frame, 7, 0, 600, 630, 0, no_hop, 0), 1);
  CHECK_EQ(protection_at(700, CAL_NHR_OPC_UP, 4), 0);
  cal_nhr_ref_settle(710);
  CHECK_EQ(frame_check(6, &frame, 7, 0, 800, 830, 1, backup, 1), 1);
  CHECK_EQ(frame_check(7, &frame, 7, 0, 801, 831, 1, backup, 0), 0);

  /* UP refused while the flag is set, accepted once it is cleared */
  CHECK_EQ(protection_at(900, CAL_NHR_OPC_UP, 3), 0);
  CHECK(cal_nhr_ref_err_unsure() & CAL_NHR_ERR_UP_REFUSED);
  cal_nhr_ref_settle(910);
  CHECK_EQ(cal_nhr_ref_err_flags(), CAL_NHR_ERR_UP_REFUSED);
  CHECK_EQ(cal_nhr_ref_err_unsure(), 0);
  CHECK_EQ(frame_check(8, &frame, 7, 0, 1000, 1030, 1, backup, 1), 1);
  cal_nhr_ref_flag_clear(0, 0x8, 1100);
  CHECK_EQ(cal_nhr_ref_prot_flags(0), 0);
  CHECK_EQ(protection_at(1110, CAL_NHR_OPC_UP, 3), 0);
  cal_nhr_ref_settle(1120);
  CHECK_EQ(frame_check(9, &frame, 7, 0, 1200, 1230, 1, primary, 0), 1);

  /* an event is seen from select stage t + 2, select is w + 18 to out - 3 */
  cal_nhr_ref_event(3, 2000);
  CHECK_EQ(frame_check(10, &frame, 7, 0, 1970, 2004, 1, primary, 0), 1);
  CHECK_EQ(frame_check(11, &frame, 7, 0, 1971, 2004, 1, backup, 1), 0);
  CHECK_EQ(frame_check(12, &frame, 7, 0, 1980, 2010, 1, primary, 0), 1);
  CHECK_EQ(frame_check(13, &frame, 7, 0, 1980, 2010, 1, backup, 1), 1);
  CHECK_EQ(frame_check(14, &frame, 7, 0, 1984, 2030, 1, primary, 0), 0);
  CHECK_EQ(frame_check(15, &frame, 7, 0, 1984, 2030, 1, backup, 1), 1);

  /* a flag clear in the cycle of an event keeps the flag */
  cal_nhr_ref_event(4, 2100);
  cal_nhr_ref_flag_clear(0, 0x18, 2100);
  CHECK_EQ(cal_nhr_ref_prot_flags(0), 0x10);

  /* an event while an UP waits leaves the refusal open, and the group down */
  cal_nhr_ref_err_clear(0xFF);
  CHECK_EQ(protection_at(2200, CAL_NHR_OPC_UP, 3), 0);
  CHECK_EQ(cal_nhr_ref_err_unsure(), 0);
  cal_nhr_ref_event(3, 2205);
  CHECK_EQ(cal_nhr_ref_err_unsure(), CAL_NHR_ERR_UP_REFUSED);
  cal_nhr_ref_settle(2210);
  CHECK_EQ(cal_nhr_ref_err_flags(), 0);
  CHECK_EQ(cal_nhr_ref_err_unsure(), CAL_NHR_ERR_UP_REFUSED);
  CHECK_EQ(cal_nhr_ref_prot_down(0) & 0x18, 0x18);
  CHECK_EQ(cal_nhr_ref_prot_unsure(0), 0);

  /* DOWN, and a pending DOWN is seen either way */
  CHECK_EQ(protection_at(2290, CAL_NHR_OPC_UP, 9), 0);
  cal_nhr_ref_settle(2295);
  CHECK_EQ(cal_nhr_ref_prot_down(0) & 0x200, 0);
  CHECK_EQ(protection_at(2300, CAL_NHR_OPC_DOWN, 9), 0);
  CHECK_EQ(cal_nhr_ref_prot_unsure(0), 0x200);
  cal_nhr_ref_settle(2310);
  CHECK_EQ(cal_nhr_ref_prot_unsure(0), 0);

  /* the last path index, next hop 0, NH_RANGE, DROP and undefined slots */
  other.valid = 1;
  other.dest = 0xFFF;
  other.adj = 0xFFFF;
  other.group = 1023;
  CHECK_EQ(path_at(3000, PATHS - 1, other, no_hop), 0);
  CHECK_EQ(protection_at(3001, CAL_NHR_OPC_UP, 1023), 0);
  CHECK_EQ(push_at(3002, 0, stage_w1(CAL_NHR_SLOT_PATH, PATHS - 1, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(3003, 1, stage_w1(CAL_NHR_SLOT_DROP, 5, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(3004, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  cal_nhr_ref_settle(3010);
  CHECK_EQ(cal_nhr_ref_boundary(cal_nhr_ref_last_id(), 16), 0);
  CHECK_EQ(frame_check(16, &frame, 0, 0, 3100, 3130, 1, other, 0), 1);
  CHECK_EQ(frame_check(17, &frame, 1, 0, 3101, 3131, 0, no_hop, 0), 1);
  CHECK_EQ(frame_check(18, &frame, NH_ENTRIES, 0, 3102, 3132, 0, no_hop, 0), 1);
  CHECK_EQ(frame_check(19, &frame, 2, CAL_NHR_FRAME_ABORT, 3103, 3133, 0, no_hop, 0), 1);
  CHECK_EQ(frame_check(20, &frame, 0, CAL_NHR_FRAME_MAC_ERROR, 3104, 3134, 1, other, 0), 1);
  CHECK_EQ(frame_check(21, &frame, 0, CAL_NHR_FRAME_ABORT, 3105, 3135, 1, other, 0), 0);

  /* A refused result counts as the model expected, so frames 1, 3, 4, 7, 11, 14 and 21 count too */
  CHECK_EQ(counter(CAL_NHR_COUNT_FORWARD), 15);
  CHECK_EQ(counter(CAL_NHR_COUNT_BACKUP), 6);
  CHECK_EQ(counter(CAL_NHR_COUNT_UPSTREAM_ERROR), 1);
  CHECK_EQ(counter(CAL_NHR_CAUSE_CONTRACT), 2);
  CHECK_EQ(counter(CAL_NHR_CAUSE_NH_RANGE), 1);
  CHECK_EQ(counter(CAL_NHR_CAUSE_NH_MISS), 1);
  CHECK_EQ(counter(CAL_NHR_CAUSE_PATH_DOWN), 3);
  CHECK_EQ(counter(CAL_NHR_CAUSE_BUCKET_INVALID) + counter(CAL_NHR_CAUSE_PATH_INVALID), 0);
  CHECK_EQ(counter(CAL_NHR_COUNT_PROT_EVENT), 4);
  CHECK_EQ(cal_nhr_ref_prot_down(0) & 0x200, 0x200);
  for (i = 0; i < CAL_NHR_COUNTERS; i++) {
    CHECK_EQ(cal_nhr_ref_counter_spread(i), 0);
  }
  CHECK_EQ(cal_nhr_ref_sticky(), 0x80000000u | CAL_NHR_CAUSE_PATH_DOWN);
}

/* SELECT BOUND UNDER A LONG OUTPUT STALL */
static void test_select_bound(void) {
  static const hop_t primary = {1, 0x123, 0x4567, 3};
  static const hop_t backup = {1, 0x321, 0x7654, 4};
  frame_t frame;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  plain_frame(&frame);
  CHECK_EQ(path_at(10, 5, primary, backup), 0);
  CHECK_EQ(push_at(11, 7, stage_w1(CAL_NHR_SLOT_PATH, 5, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(12, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  cal_nhr_ref_settle(100);
  CHECK_EQ(cal_nhr_ref_boundary(0, 0), 0);
  CHECK_EQ(protection_at(200, CAL_NHR_OPC_UP, 3), 0);
  CHECK_EQ(protection_at(201, CAL_NHR_OPC_UP, 4), 0);
  cal_nhr_ref_settle(300);

  /* an event at 1000 is seen from select 1002, and a window at 800 selects by 1001 */
  cal_nhr_ref_event(3, 1000);
  CHECK_EQ(frame_check(0, &frame, 7, 0, 800, 3000, 1, primary, 0), 1);
  CHECK_EQ(frame_check(1, &frame, 7, 0, 800, 3000, 1, backup, 1), 0);
  CHECK_EQ(frame_check(2, &frame, 7, 0, 801, 3000, 1, primary, 0), 1);
  CHECK_EQ(frame_check(3, &frame, 7, 0, 801, 3000, 1, backup, 1), 1);
  CHECK_EQ(frame_check(4, &frame, 7, 0, 1000, 3000, 1, primary, 0), 0);
}

/* READ BOUND UNDER A LONG OUTPUT STALL */
static void test_read_bound(void) {
  static const hop_t primary = {1, 0x123, 0x4567, 3};
  static const hop_t backup = {1, 0x321, 0x7654, 4};
  static const hop_t moved = {1, 0x124, 0x4568, 3};
  static const hop_t grouped = {1, 0x125, 0x4569, 3};
  frame_t frame;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  plain_frame(&frame);
  CHECK_EQ(path_at(10, 5, primary, backup), 0);
  CHECK_EQ(path_at(11, 6, grouped, backup), 0);
  CHECK_EQ(bucket_at(12, 16, 1, 1, 6, 0, 0, 0), 0);
  CHECK_EQ(push_at(13, 7, stage_w1(CAL_NHR_SLOT_PATH, 5, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(14, 8, stage_w1(CAL_NHR_SLOT_GROUP, 16, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(15, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  cal_nhr_ref_settle(100);
  CHECK_EQ(cal_nhr_ref_boundary(0, 0), 0);
  CHECK_EQ(protection_at(200, CAL_NHR_OPC_UP, 3), 0);
  CHECK_EQ(protection_at(201, CAL_NHR_OPC_UP, 4), 0);
  cal_nhr_ref_settle(300);

  /* in-place writes at 1001 are past the last read of a window at 800, not of one at 801 */
  CHECK_EQ(path_at(1001, 5, moved, backup), 0);
  CHECK_EQ(bucket_at(1001, 16, 1, 0, 6, 0, 0, 0), 0);
  CHECK_EQ(frame_check(0, &frame, 7, 0, 800, 3000, 1, primary, 0), 1);
  CHECK_EQ(frame_check(1, &frame, 7, 0, 800, 3000, 1, moved, 0), 0);
  CHECK_EQ(frame_check(2, &frame, 8, 0, 800, 3000, 1, grouped, 0), 1);
  CHECK_EQ(frame_check(3, &frame, 8, 0, 800, 3000, 0, no_hop, 0), 0);
  CHECK_EQ(frame_check(4, &frame, 7, 0, 801, 3000, 1, primary, 0), 1);
  CHECK_EQ(frame_check(5, &frame, 7, 0, 801, 3000, 1, moved, 0), 1);
  CHECK_EQ(frame_check(6, &frame, 8, 0, 801, 3000, 1, grouped, 0), 1);
  CHECK_EQ(frame_check(7, &frame, 8, 0, 801, 3000, 0, no_hop, 0), 1);
}

/* GROUPS, PLAIN WRITES AND THE DRAIN RULE */
static void test_groups(void) {
  hop_t hops[4];
  frame_t frame;
  unsigned seq = 0;
  int i;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  plain_frame(&frame);
  for (i = 0; i < 4; i++) {
    hops[i].valid = 1;
    hops[i].dest = 0x100 + (unsigned)i;
    hops[i].adj = 0x1000 + (unsigned)i;
    hops[i].group = 5;
    CHECK_EQ(path_at(10, 10 + (unsigned)i, hops[i], no_hop), 0);
  }
  CHECK_EQ(protection_at(11, CAL_NHR_OPC_UP, 5), 0);
  CHECK_EQ(bucket_at(12, 8, 4, 0xF, 10, 11, 12, 13), 0);
  CHECK_EQ(push_at(13, 0, stage_w1(CAL_NHR_SLOT_GROUP, 8, 2), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(14, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  cal_nhr_ref_settle(50);
  CHECK_EQ(cal_nhr_ref_boundary(0, 0), 0);

  /* hash 0xc297e402 takes bucket 8 | 2 */
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 100, 130, 1, hops[2], 0), 1);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 101, 131, 1, hops[3], 0), 0);

  /* an in-place write is old before its push, either until settled, new after */
  CHECK_EQ(bucket_at(5000, 10, 1, 0x1, 13, 0, 0, 0), 0);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 4960, 4990, 1, hops[3], 0), 0);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 4960, 4990, 1, hops[2], 0), 1);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 5010, 5050, 1, hops[2], 0), 1);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 5010, 5050, 1, hops[3], 0), 1);
  cal_nhr_ref_settle(5100);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 5020, 5060, 1, hops[2], 0), 1);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 5100, 5130, 1, hops[2], 0), 0);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 5100, 5130, 1, hops[3], 0), 1);

  /* an empty commit that retired bounds the reads of every frame below its boundary */
  CHECK_EQ(push_at(5200, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(cal_nhr_ref_boundary(1, seq + 1), 0);
  CHECK_EQ(cal_nhr_ref_retired(1, 5300), 0);
  CHECK_EQ(bucket_at(5340, 10, 1, 0x1, 11, 0, 0, 0), 0);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 5150, 5500, 1, hops[1], 0), 0);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 5150, 5500, 1, hops[1], 0), 1);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 5160, 5510, 1, hops[3], 0), 1);

  /* an invalid bucket and a path without a valid primary */
  cal_nhr_ref_settle(5600);
  CHECK_EQ(bucket_at(5700, 10, 1, 0x0, 0, 0, 0, 0), 0);
  cal_nhr_ref_settle(5710);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 5800, 5830, 0, no_hop, 0), 1);
  CHECK_EQ(bucket_at(5900, 10, 1, 0x1, 20, 0, 0, 0), 0);
  cal_nhr_ref_settle(5910);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 6000, 6030, 0, no_hop, 0), 1);
  CHECK_EQ(counter(CAL_NHR_CAUSE_BUCKET_INVALID), 1);
  CHECK_EQ(counter(CAL_NHR_CAUSE_PATH_INVALID), 1);

  /* a drop whose cause depends on the write's timing widens both counters */
  CHECK_EQ(bucket_at(6100, 10, 1, 0x0, 0, 0, 0, 0), 0);
  CHECK_EQ(frame_check(seq++, &frame, 0, 0, 6050, 6150, 0, no_hop, 0), 1);
  CHECK_EQ(cal_nhr_ref_counter_spread(CAL_NHR_CAUSE_BUCKET_INVALID), 1);
  CHECK_EQ(cal_nhr_ref_counter_spread(CAL_NHR_CAUSE_PATH_INVALID), 1);
  CHECK_EQ(cal_nhr_ref_sticky_allowed(), 1u << CAL_NHR_CAUSE_BUCKET_INVALID);
}

/* COMMIT BOUNDARY */
static void test_boundary(void) {
  static const hop_t first = {1, 0x010, 0x0010, 6};
  static const hop_t second = {1, 0x020, 0x0020, 6};
  frame_t frame;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  plain_frame(&frame);
  CHECK_EQ(path_at(1, 1, first, no_hop), 0);
  CHECK_EQ(path_at(2, 2, second, no_hop), 0);
  CHECK_EQ(protection_at(3, CAL_NHR_OPC_UP, 6), 0);
  cal_nhr_ref_settle(10);

  /* exact once the boundary is known */
  CHECK_EQ(stage(9, CAL_NHR_SLOT_PATH, 1, 0), 0);
  CHECK_EQ(commit(), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(cal_nhr_ref_boundary(0, 10), 0);
  CHECK_EQ(frame_check(9, &frame, 9, 0, 100, 130, 0, no_hop, 0), 1);
  CHECK_EQ(frame_check(9, &frame, 9, 0, 100, 130, 1, first, 0), 0);
  CHECK_EQ(frame_check(10, &frame, 9, 0, 100, 130, 1, first, 0), 1);
  CHECK_EQ(frame_check(10, &frame, 9, 0, 100, 130, 0, no_hop, 0), 0);

  /* before the boundary is known either side passes, and the side taken pins it */
  CHECK_EQ(stage(9, CAL_NHR_SLOT_PATH, 2, 0), 0);
  CHECK_EQ(commit(), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(frame_check(20, &frame, 9, 0, 200, 230, 1, first, 0), 1);
  CHECK_EQ(frame_check(21, &frame, 9, 0, 201, 231, 1, second, 0), 1);
  CHECK_EQ(frame_check(22, &frame, 9, 0, 202, 232, 0, no_hop, 0), 0);
  CHECK_EQ(cal_nhr_ref_boundary(1, 22), CAL_NHR_E_ILLEGAL);

  CHECK_EQ(stage(9, CAL_NHR_SLOT_PATH, 1, 0), 0);
  CHECK_EQ(commit(), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(frame_check(30, &frame, 9, 0, 300, 330, 1, second, 0), 1);
  CHECK_EQ(frame_check(31, &frame, 9, 0, 301, 331, 1, first, 0), 1);
  CHECK_EQ(cal_nhr_ref_boundary(2, 31), 0);
  CHECK_EQ(frame_check(32, &frame, 9, 0, 302, 332, 1, second, 0), 0);

  /* staged content is invisible until the commit, and an abort keeps the old */
  CHECK_EQ(stage(9, CAL_NHR_SLOT_DROP, 0, 0), 0);
  CHECK_EQ(frame_check(40, &frame, 9, 0, 400, 430, 1, first, 0), 1);
  CHECK_EQ(abort_txn(), CAL_NHR_PUSH_ABORTS);
  CHECK_EQ(frame_check(41, &frame, 9, 0, 401, 431, 1, first, 0), 1);

  /* boundaries wrap with the sequence number */
  CHECK_EQ(stage(9, CAL_NHR_SLOT_PATH, 2, 0), 0);
  CHECK_EQ(commit(), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(cal_nhr_ref_boundary(4, 0x80000010u), 0);
}

/* PLAIN WRITES LANDED BY A COMMIT */
static void test_landed_writes(void) {
  static const hop_t first = {1, 0x011, 0x0011, 6};
  static const hop_t second = {1, 0x022, 0x0022, 6};
  static const hop_t third = {1, 0x033, 0x0033, 6};
  frame_t frame;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  plain_frame(&frame);
  CHECK_EQ(path_at(1, 1, first, no_hop), 0);
  CHECK_EQ(protection_at(2, CAL_NHR_OPC_UP, 6), 0);
  CHECK_EQ(push_at(3, 9, stage_w1(CAL_NHR_SLOT_PATH, 1, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(4, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  cal_nhr_ref_settle(10);
  CHECK_EQ(cal_nhr_ref_boundary(0, 0), 0);

  /* a write before an empty COMMIT, and one after it */
  CHECK_EQ(path_at(100, 1, second, no_hop), 0);
  CHECK_EQ(push_at(130, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(path_at(140, 1, third, no_hop), 0);
  CHECK_EQ(cal_nhr_ref_boundary(1, 5), 0);

  /* below the boundary every write is open */
  CHECK_EQ(frame_check(2, &frame, 9, 0, 150, 180, 1, first, 0), 1);
  CHECK_EQ(frame_check(3, &frame, 9, 0, 151, 181, 1, second, 0), 1);
  CHECK_EQ(frame_check(4, &frame, 9, 0, 152, 182, 1, third, 0), 1);

  /* at or past it the write before the COMMIT has landed, the later one is open */
  CHECK_EQ(frame_check(5, &frame, 9, 0, 160, 190, 1, first, 0), 0);
  CHECK_EQ(frame_check(6, &frame, 9, 0, 161, 191, 1, second, 0), 1);
  CHECK_EQ(frame_check(7, &frame, 9, 0, 162, 192, 1, third, 0), 1);
  cal_nhr_ref_settle(200);
  CHECK_EQ(frame_check(8, &frame, 9, 0, 210, 240, 1, second, 0), 0);
  CHECK_EQ(frame_check(9, &frame, 9, 0, 211, 241, 1, third, 0), 1);
}

/* DROPS DECIDED BY A LATER BOUNDARY */
static void test_open_drops(void) {
  static const hop_t down = {1, 0x044, 0x0044, 6};
  static const hop_t up = {1, 0x055, 0x0055, 7};
  frame_t frame;
  int i;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  plain_frame(&frame);
  CHECK_EQ(path_at(1, 1, down, no_hop), 0);
  CHECK_EQ(path_at(2, 2, up, no_hop), 0);
  CHECK_EQ(protection_at(3, CAL_NHR_OPC_UP, 7), 0);
  CHECK_EQ(push_at(4, 9, stage_w1(CAL_NHR_SLOT_PATH, 1, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(5, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  cal_nhr_ref_settle(10);

  /* NH_MISS before the boundary, PATH_DOWN past it, both open until it is known */
  CHECK_EQ(frame_check(2, &frame, 9, 0, 100, 130, 0, no_hop, 0), 1);
  CHECK_EQ(frame_check(3, &frame, 9, 0, 101, 131, 0, no_hop, 0), 1);
  CHECK_EQ(counter(CAL_NHR_CAUSE_NH_MISS) + counter(CAL_NHR_CAUSE_PATH_DOWN), 0);
  CHECK_EQ(cal_nhr_ref_counter_spread(CAL_NHR_CAUSE_NH_MISS), 2);
  CHECK_EQ(cal_nhr_ref_counter_spread(CAL_NHR_CAUSE_PATH_DOWN), 2);
  CHECK_EQ(cal_nhr_ref_sticky_allowed(), 1u << CAL_NHR_CAUSE_NH_MISS | 1u << CAL_NHR_CAUSE_PATH_DOWN);

  CHECK_EQ(cal_nhr_ref_boundary(0, 3), 0);
  CHECK_EQ(counter(CAL_NHR_CAUSE_NH_MISS), 1);
  CHECK_EQ(counter(CAL_NHR_CAUSE_PATH_DOWN), 1);
  for (i = 0; i < CAL_NHR_COUNTERS; i++) {
    CHECK_EQ(cal_nhr_ref_counter_spread(i), 0);
  }
  CHECK_EQ(cal_nhr_ref_sticky_allowed(), 1u << CAL_NHR_CAUSE_NH_MISS);

  /* a drop that only the sides around a forwarding version allow */
  CHECK_EQ(push_at(20, 10, stage_w1(CAL_NHR_SLOT_PATH, 2, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(21, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(push_at(22, 10, stage_w1(CAL_NHR_SLOT_DROP, 0, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(23, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  cal_nhr_ref_settle(30);
  CHECK_EQ(frame_check(20, &frame, 10, 0, 200, 230, 0, no_hop, 0), 1);
  CHECK_EQ(counter(CAL_NHR_CAUSE_NH_MISS), 2);
  CHECK_EQ(cal_nhr_ref_boundary(1, 20), 0);
  CHECK_EQ(cal_nhr_ref_boundary(2, 21), CAL_NHR_E_ILLEGAL);
}

/* BACKDOOR CONTENT */
static int drop_cause(unsigned seq, const frame_t *frame, unsigned nh, unsigned window) {
  int forwarded;
  int dest;
  int adj;
  int backup;
  int cause;

  CHECK_EQ(frame_check(seq, frame, nh, 0, window, window + 30, 0, no_hop, 0), 1);
  CHECK_EQ(cal_nhr_ref_expect(&forwarded, &dest, &adj, &backup, &cause), 1);
  return cause;
}

static void test_planted(void) {
  static const hop_t hop = {1, 0x077, 0x0077, 6};
  static const hop_t backup = {1, 0x088, 0x0088, 6};
  frame_t frame;
  int i;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  plain_frame(&frame);
  CHECK_EQ(cal_nhr_ref_plant_hop(1, 0, 1, 6, hop.adj, hop.dest), 0);
  CHECK_EQ(cal_nhr_ref_plant_hop(2, 0, 0, 6, 0x1111, 0x111), 0);
  CHECK_EQ(cal_nhr_ref_plant_hop(3, 0, 1, 5, 0x2222, 0x222), 0);
  CHECK_EQ(cal_nhr_ref_plant_hop(3, 1, 1, 6, backup.adj, backup.dest), 0);
  CHECK_EQ(cal_nhr_ref_plant_bucket(40, 1, PATHS + 5), 0);
  CHECK_EQ(protection_at(1, CAL_NHR_OPC_UP, 6), 0);
  cal_nhr_ref_settle(10);

  /* slots no command can write, each in slot sel of a live entry */
  {
    static const unsigned slots[][4] = {
        {20, CAL_NHR_SLOT_GROUP, 8, 13},            /* k above 12 */
        {21, CAL_NHR_SLOT_GROUP, 4, 3},             /* misaligned base */
        {22, CAL_NHR_SLOT_GROUP, BUCKETS, 2},       /* past the table */
        {23, CAL_NHR_SLOT_GROUP, 40, 0},            /* bucket names a path past the table */
        {24, CAL_NHR_SLOT_PATH, PATHS + 1, 0},      /* path past the table */
        {25, 3, 0, 0},                              /* undefined type */
        {26, CAL_NHR_SLOT_PATH, 2, 0},              /* primary not valid */
        {27, CAL_NHR_SLOT_PATH, 3, 0},              /* primary down, backup up */
    };
    static const int causes[] = {CAL_NHR_CAUSE_BUCKET_INVALID, CAL_NHR_CAUSE_BUCKET_INVALID,
                                 CAL_NHR_CAUSE_BUCKET_INVALID, CAL_NHR_CAUSE_PATH_INVALID,
                                 CAL_NHR_CAUSE_PATH_INVALID,   CAL_NHR_CAUSE_NH_MISS,
                                 CAL_NHR_CAUSE_PATH_INVALID};
    for (i = 0; i < 8; i++) {
      CHECK_EQ(cal_nhr_ref_plant_control(slots[i][0], 1, 0, 0, 1), 0);
      CHECK_EQ(cal_nhr_ref_plant_slot(slots[i][0], 1, slots[i][1], slots[i][2], slots[i][3]), 0);
    }
    for (i = 0; i < 7; i++) {
      CHECK_EQ(drop_cause((unsigned)i, &frame, slots[i][0], 100 + (unsigned)i), causes[i]);
    }
    CHECK_EQ(frame_check(7, &frame, 27, 0, 107, 137, 1, backup, 1), 1);
  }

  /* an entry that is not live misses, and a pending one follows the committed tag */
  CHECK_EQ(cal_nhr_ref_plant_control(30, 0, 0, 0, 0), 0);
  CHECK_EQ(cal_nhr_ref_plant_slot(30, 0, CAL_NHR_SLOT_PATH, 1, 0), 0);
  CHECK_EQ(drop_cause(8, &frame, 30, 110), CAL_NHR_CAUSE_NH_MISS);
  CHECK_EQ(cal_nhr_ref_plant_control(31, 1, 1, 1, 0), 0);
  CHECK_EQ(cal_nhr_ref_plant_slot(31, 0, CAL_NHR_SLOT_PATH, 1, 0), 0);
  CHECK_EQ(cal_nhr_ref_plant_slot(31, 1, CAL_NHR_SLOT_DROP, 0, 0), 0);
  CHECK_EQ(frame_check(9, &frame, 31, 0, 111, 141, 1, hop, 0), 1);
  CHECK_EQ(frame_check(10, &frame, 31, 0, 112, 142, 0, no_hop, 0), 0);
  CHECK_EQ(push_at(120, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(frame_check(11, &frame, 31, 0, 130, 160, 1, hop, 0), 1);
  CHECK_EQ(frame_check(12, &frame, 31, 0, 131, 161, 0, no_hop, 0), 1);
  CHECK_EQ(cal_nhr_ref_boundary(0, 12), 0);
  CHECK_EQ(frame_check(13, &frame, 31, 0, 132, 162, 1, hop, 0), 0);
  CHECK_EQ(drop_cause(14, &frame, 31, 133), CAL_NHR_CAUSE_NH_MISS);
  CHECK_EQ(push_at(140, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  CHECK_EQ(cal_nhr_ref_boundary(1, 16), 0);
  CHECK_EQ(frame_check(16, &frame, 31, 0, 150, 180, 1, hop, 0), 1);

  /* table indices only, and no transaction through planted content */
  CHECK_EQ(cal_nhr_ref_plant_control(NH_ENTRIES, 1, 0, 0, 0), CAL_NHR_E_ILLEGAL);
  CHECK_EQ(cal_nhr_ref_plant_slot(NH_ENTRIES, 0, 0, 0, 0), CAL_NHR_E_ILLEGAL);
  CHECK_EQ(cal_nhr_ref_plant_slot(5, 2, 0, 0, 0), CAL_NHR_E_ILLEGAL);
  CHECK_EQ(cal_nhr_ref_plant_bucket(BUCKETS, 1, 0), CAL_NHR_E_ILLEGAL);
  CHECK_EQ(cal_nhr_ref_plant_hop(PATHS, 0, 1, 0, 0, 0), CAL_NHR_E_ILLEGAL);
  CHECK_EQ(cal_nhr_ref_err_flags(), 0);
  CHECK_EQ(stage(31, CAL_NHR_SLOT_PATH, 1, 0), CAL_NHR_E_ARGUMENT);
}

/* FRAME LENGTHS */
static void test_lengths(void) {
  static const hop_t hop = {1, 0x066, 0x0066, 6};
  frame_t frame;
  unsigned char key[64];
  unsigned short_hash;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  CHECK_EQ(path_at(1, 1, hop, no_hop), 0);
  CHECK_EQ(protection_at(2, CAL_NHR_OPC_UP, 6), 0);
  CHECK_EQ(push_at(3, 9, stage_w1(CAL_NHR_SLOT_PATH, 1, 0), 0, (unsigned)CAL_NHR_OPC_STAGE << 28), 0);
  CHECK_EQ(push_at(4, 0, 0, 0, (unsigned)CAL_NHR_OPC_COMMIT << 28), CAL_NHR_PUSH_COMMITS);
  cal_nhr_ref_settle(10);
  CHECK_EQ(cal_nhr_ref_boundary(0, 0), 0);

  /* a 9,224-byte frame and a longer one hash their first 96 bytes */
  plain_frame(&frame);
  short_hash = cal_nhr_ref_hash_buf(frame.bytes, 96, key);
  frame.len = 9224;
  CHECK_EQ(frame_check(0, &frame, 9, 0, 100, 130, 1, hop, 0), 1);
  CHECK_EQ(cal_nhr_ref_hash(9224), short_hash);
  CHECK_EQ(strlen(cal_nhr_ref_key_line(9224)), 129 + 2 * 9224);
  frame.len = FRAME_MAX;
  CHECK_EQ(frame_check(1, &frame, 9, 0, 101, 131, 1, hop, 0), 1);
  CHECK_EQ(cal_nhr_ref_hash(FRAME_MAX), short_hash);
  CHECK(strlen(cal_nhr_ref_key_line(FRAME_MAX)) >= 129 + 2 * 96);
  CHECK_EQ(cal_nhr_ref_frame(2, -1, 9, 0, 102, 132, 1, hop.dest, hop.adj, 0), CAL_NHR_E_ARGUMENT);
  CHECK_EQ(counter(CAL_NHR_COUNT_FORWARD), 2);
}

/* INPUT CONTRACT AND STICKY */
static void test_sticky(void) {
  frame_t frame;
  unsigned events;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  plain_frame(&frame);

  /* beat 0: hunting run, then a one-segment frame and a two-segment frame */
  events = cal_nhr_ref_beat(0xF, 0x6, 0x8 | 0x2, 0);
  CHECK_EQ(events, (CAL_NHR_SEG_DISCARD | CAL_NHR_SEG_RUN) | (CAL_NHR_SEG_START | CAL_NHR_SEG_END) << 8 |
                       CAL_NHR_SEG_START << 16 | CAL_NHR_SEG_END << 24);
  CHECK_EQ(counter(CAL_NHR_COUNT_CONTRACT_EVENT), 1);
  CHECK_EQ(cal_nhr_ref_sticky(), 0x80000000u | CAL_NHR_CAUSE_CONTRACT);
  cal_nhr_ref_sticky_clear();

  /* beat 1: three one-segment frames, the third refused; a fourth start with empty and no end */
  events = cal_nhr_ref_beat(0xF, 0xF, 0x7, 0x4u << 15);
  CHECK_EQ(events, (CAL_NHR_SEG_START | CAL_NHR_SEG_END) | (CAL_NHR_SEG_START | CAL_NHR_SEG_END) << 8 |
                       CAL_NHR_SEG_REFUSE << 16 | CAL_NHR_SEG_REFUSE << 24);
  CHECK_EQ(counter(CAL_NHR_CAUSE_CONTRACT), 2);

  /* frames 2 and 3 precede the refusals, and their causes win once named */
  CHECK_EQ(cal_nhr_ref_sticky(), 0x80000000u | CAL_NHR_CAUSE_CONTRACT);
  CHECK_EQ(frame_check(3, &frame, 0xFFFF, 0, 10, 40, 0, no_hop, 0), 1);
  CHECK_EQ(cal_nhr_ref_sticky(), 0x80000000u | CAL_NHR_CAUSE_NH_RANGE);
  CHECK_EQ(frame_check(2, &frame, 5, 0, 10, 40, 0, no_hop, 0), 1);
  CHECK_EQ(cal_nhr_ref_sticky(), 0x80000000u | CAL_NHR_CAUSE_NH_MISS);

  /* frames 0 and 1 were placed before the clear, but naming after it makes them count */
  CHECK_EQ(frame_check(0, &frame, 0xFFFF, 0, 10, 40, 0, no_hop, 0), 1);
  CHECK_EQ(cal_nhr_ref_sticky(), 0x80000000u | CAL_NHR_CAUSE_NH_RANGE);

  /* beat 2: a frame aborted by nonzero empty inside it, then hunting */
  cal_nhr_ref_sticky_clear();
  events = cal_nhr_ref_beat(0x7, 0x1, 0x0, 0x3u << 5);
  CHECK_EQ(events, CAL_NHR_SEG_START | (CAL_NHR_SEG_ABORT | CAL_NHR_SEG_DISCARD | CAL_NHR_SEG_RUN) << 8 |
                       CAL_NHR_SEG_DISCARD << 16);
  CHECK_EQ(counter(CAL_NHR_COUNT_CONTRACT_EVENT), 2);
  CHECK_EQ(frame_check(4, &frame, 7, CAL_NHR_FRAME_ABORT, 11, 41, 0, no_hop, 0), 1);
  CHECK_EQ(cal_nhr_ref_sticky(), 0x80000000u | CAL_NHR_CAUSE_CONTRACT);
  CHECK_EQ(counter(CAL_NHR_CAUSE_CONTRACT), 3);

  /* beat 3: start inside a frame aborts the open one */
  events = cal_nhr_ref_beat(0x3, 0x1, 0x0, 0);
  CHECK_EQ(events, CAL_NHR_SEG_START);
  events = cal_nhr_ref_beat(0x1, 0x1, 0x1, 0);
  CHECK_EQ(events, CAL_NHR_SEG_ABORT | CAL_NHR_SEG_START | CAL_NHR_SEG_END);
  CHECK_EQ(counter(CAL_NHR_COUNT_CONTRACT_EVENT), 2);

  /* a refused frame with nonzero empty inside counts one event */
  events = cal_nhr_ref_beat(0xF, 0x7, 0x3, 0x2u << 15);
  CHECK_EQ(events, (CAL_NHR_SEG_START | CAL_NHR_SEG_END) | (CAL_NHR_SEG_START | CAL_NHR_SEG_END) << 8 |
                       CAL_NHR_SEG_REFUSE << 16 | (CAL_NHR_SEG_DISCARD | CAL_NHR_SEG_RUN) << 24);
  CHECK_EQ(counter(CAL_NHR_COUNT_CONTRACT_EVENT), 3);
  CHECK_EQ(cal_nhr_ref_counter_spread(CAL_NHR_COUNT_CONTRACT_EVENT), 0);

  cal_nhr_ref_sticky_clear();
  CHECK_EQ(cal_nhr_ref_sticky(), 0);
  CHECK_EQ(cal_nhr_ref_sticky_allowed(), 1);
}

/* KEY LINES FOR THE TSHARK CHECK */
static int hex_value(int c) {
  if (c >= '0' && c <= '9') {
    return c - '0';
  }
  if (c >= 'a' && c <= 'f') {
    return c - 'a' + 10;
  }
  if (c >= 'A' && c <= 'F') {
    return c - 'A' + 10;
  }
  return -1;
}

/* Reads frame lines "<flags> <port> <nh> <ttl_valid> <ttl> <hex>" and writes key lines */
static int write_keys(const char *in_name, const char *out_name) {
  static char line[2 * FRAME_MAX + 256];
  FILE *in = fopen(in_name, "r");
  FILE *out = fopen(out_name, "w");
  int frames = 0;

  if (in == NULL || out == NULL) {
    fprintf(stderr, "cannot open %s or %s\n", in_name, out_name);
    return 1;
  }
  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  while (fgets(line, sizeof(line), in) != NULL) {
    char *text = line;
    int field;
    int len = 0;

    for (field = 0; field < 5 && text != NULL; field++) {
      text = strchr(text, ' ');
      text = text != NULL ? text + 1 : NULL;
    }
    if (text == NULL) {
      fprintf(stderr, "%s: bad line %d\n", in_name, frames + 1);
      return 1;
    }
    while (hex_value(text[2 * len]) >= 0 && hex_value(text[2 * len + 1]) >= 0 && len < FRAME_MAX) {
      cal_nhr_ref_in_byte(len, hex_value(text[2 * len]) << 4 | hex_value(text[2 * len + 1]));
      len++;
    }
    fprintf(out, "%s\n", cal_nhr_ref_key_line(len));
    frames++;
  }
  fclose(in);
  fclose(out);
  printf("%d key lines\n", frames);
  return 0;
}

/* CMD_STATUS LEVEL BOUND */
static void test_refused_empty(void) {
  unsigned events;
  int i;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);

  /* start with nonzero empty and no end is refused, and its next segment adds no count */
  events = cal_nhr_ref_beat(0x3, 0x1, 0x0, 0x4u);
  CHECK_EQ(events, CAL_NHR_SEG_REFUSE);
  CHECK_EQ(counter(CAL_NHR_CAUSE_CONTRACT), 1);
  CHECK_EQ(counter(CAL_NHR_COUNT_CONTRACT_EVENT), 0);
  CHECK_EQ(cal_nhr_ref_sticky(), 0x80000000u | CAL_NHR_CAUSE_CONTRACT);
  cal_nhr_ref_sticky_clear();
  CHECK_EQ(cal_nhr_ref_sticky(), 0);

  /* nonzero empty in a later beat counts one event and names CONTRACT at that segment */
  events = cal_nhr_ref_beat(0xF, 0x0, 0x0, 0x3u << 5);
  CHECK_EQ(events, (CAL_NHR_SEG_DISCARD | CAL_NHR_SEG_RUN) << 8 | CAL_NHR_SEG_DISCARD << 16 |
                       CAL_NHR_SEG_DISCARD << 24);
  CHECK_EQ(counter(CAL_NHR_COUNT_CONTRACT_EVENT), 1);
  CHECK_EQ(cal_nhr_ref_sticky(), 0x80000000u | CAL_NHR_CAUSE_CONTRACT);

  /* the hunt runs on past the frame's end and a second bad empty without a count */
  events = cal_nhr_ref_beat(0x7, 0x0, 0x2, 0x5u << 10);
  CHECK_EQ(events, CAL_NHR_SEG_DISCARD * 0x010101u);
  CHECK_EQ(counter(CAL_NHR_COUNT_CONTRACT_EVENT), 1);

  /* the next start ends the run, and a stray segment after its frame opens a new one */
  events = cal_nhr_ref_beat(0x3, 0x1, 0x1, 0);
  CHECK_EQ(events, (CAL_NHR_SEG_START | CAL_NHR_SEG_END) | (CAL_NHR_SEG_DISCARD | CAL_NHR_SEG_RUN) << 8);
  CHECK_EQ(counter(CAL_NHR_COUNT_CONTRACT_EVENT), 2);

  /* third start refused, nonzero empty with end is a legal last segment and counts nothing */
  events = cal_nhr_ref_beat(0xF, 0x7, 0x3, 0);
  CHECK_EQ(events, (CAL_NHR_SEG_START | CAL_NHR_SEG_END) | (CAL_NHR_SEG_START | CAL_NHR_SEG_END) << 8 |
                       CAL_NHR_SEG_REFUSE << 16);
  events = cal_nhr_ref_beat(0x1, 0x0, 0x1, 0x7u);
  CHECK_EQ(events, 0);
  CHECK_EQ(counter(CAL_NHR_CAUSE_CONTRACT), 2);
  CHECK_EQ(counter(CAL_NHR_COUNT_CONTRACT_EVENT), 2);

  /* one bad empty counts once however many discarded segments follow it */
  events = cal_nhr_ref_beat(0xF, 0x7, 0x3, 0);
  CHECK_EQ(events, (CAL_NHR_SEG_START | CAL_NHR_SEG_END) | (CAL_NHR_SEG_START | CAL_NHR_SEG_END) << 8 |
                       CAL_NHR_SEG_REFUSE << 16);
  events = cal_nhr_ref_beat(0xF, 0x0, 0x0, 0x1u | 0x1u << 5 | 0x1u << 10 | 0x1u << 15);
  CHECK_EQ(events, (CAL_NHR_SEG_DISCARD | CAL_NHR_SEG_RUN) | CAL_NHR_SEG_DISCARD * 0x01010100u);
  for (i = 0; i < 2; i++) {
    events = cal_nhr_ref_beat(0xF, 0x0, 0x0, 0x1u);
    CHECK_EQ(events, CAL_NHR_SEG_DISCARD * 0x01010101u);
  }
  CHECK_EQ(counter(CAL_NHR_CAUSE_CONTRACT), 3);
  CHECK_EQ(counter(CAL_NHR_COUNT_CONTRACT_EVENT), 3);
  for (i = 0; i < CAL_NHR_COUNTERS; i++) {
    CHECK_EQ(cal_nhr_ref_counter_spread(i), 0);
  }
}

static void test_level(void) {
  int i;

  cal_nhr_ref_init(NH_ENTRIES, BUCKETS, PATHS);
  CHECK_EQ(cal_nhr_ref_level_max(), 0);

  /* Every push counts, NOP and refused commands included, up to the FIFO depth plus 15 */
  push(0, 0, 0, 0);
  push(0, 0, 0, 9u << 28);
  CHECK_EQ(cal_nhr_ref_level_max(), 2);
  for (i = 0; i < 40; i++) {
    protection_at(cycle_now + 1, CAL_NHR_OPC_DOWN, (unsigned)i);
  }
  CHECK_EQ(cal_nhr_ref_level_max(), 31);

  /* A level of zero starts the count again */
  cal_nhr_ref_settle(cycle_now + 4);
  CHECK_EQ(cal_nhr_ref_level_max(), 0);
  protection_at(cycle_now + 5, CAL_NHR_OPC_DOWN, 3);
  CHECK_EQ(cal_nhr_ref_level_max(), 1);

  /* A push refused on a full FIFO never enters it */
  cal_nhr_ref_push(0, 0, 0, (unsigned)CAL_NHR_OPC_DOWN << 28, 1, cycle_now + 6);
  CHECK_EQ(cal_nhr_ref_level_max(), 1);
}

int main(int argc, char **argv) {
  if (argc == 4 && strcmp(argv[1], "--keys") == 0) {
    return write_keys(argv[2], argv[3]);
  }
  if (argc == 3 && strcmp(argv[1], "--directed-keys") == 0) {
    directed_keys = fopen(argv[2], "w");
    if (directed_keys == NULL) {
      fprintf(stderr, "cannot open %s\n", argv[2]);
      return 1;
    }
  } else if (argc != 1) {
    fprintf(stderr, "usage: %s [--keys FRAMES OUT | --directed-keys OUT]\n", argv[0]);
    return 1;
  }

  test_hash();
  test_transactions();
  test_resolution();
  test_select_bound();
  test_read_bound();
  test_groups();
  test_boundary();
  test_landed_writes();
  test_open_drops();
  test_lengths();
  test_planted();
  test_sticky();
  test_refused_empty();
  test_registers();
  test_level();

  printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
