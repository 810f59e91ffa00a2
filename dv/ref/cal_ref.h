/*
 * Transaction-level reference model of the label-switching engine.
 *
 * The model keeps one instance. Every function is a plain C99 call that the
 * testbench imports over DPI-C with the SystemVerilog types given below.
 *
 *   int       <-> int            unsigned <-> int unsigned
 *   char*     <-> string         int*     <-> output int
 *
 * FRAME FILES
 *
 * The frame generator writes one frame per line:
 *
 *   <flags hex> <port> <hex bytes>
 *
 * Flags bit 0 marks a MAC error (in_error on the end segment). Bit 1 marks a
 * frame too short to carry an identifier. In files of output frames bit 0 is
 * error on the end segment and bit 2 marks the punt port. Other bits are zero.
 * Lengths are bus lengths without FCS. A frame identifier is a 32-bit number
 * in the last four bytes of the frame, most significant byte first. Editing
 * never reaches them, so output frames are matched by these bytes.
 *
 * EXPECTED STACK LINES
 *
 * cal_ref_expect_line() formats the last frame's expected output for the
 * label stack check, one line per frame:
 *
 *   <id hex> <output> <ethertype hex> [<label>/<tc>/<s>/<ttl> ...]
 *
 * The output is M (main), P (punt) or D (dropped, with nothing after it).
 * The labels are those from the top of the output stack down to the first one
 * with S set, in decimal. A frame whose bottom label was popped lists none,
 * and so does a frame whose ethertype is not ETYPE.
 *
 * STICKY CAUSE
 *
 * Every cause has a place in the input stream, four places a beat in segment
 * order. A frame's cause, whether admitted, refused or aborted, is placed at
 * its start segment, and a contract event at the first segment of its run.
 * cal_ref_sticky() gives the cause with the earliest place among those named
 * since the clear, whatever the order of the calls. Call
 * cal_ref_sticky_clear() for a clear or reset with no frame in flight, after
 * which cal_ref_sticky() is exact. Call cal_ref_sticky_clear_in_flight() for
 * a clear under traffic; cal_ref_sticky() then gives the earliest cause placed
 * after the write, and cal_ref_sticky_allowed() every cause that STICKY may
 * hold, because a frame started before the write may be named on either side
 * of it. cal_ref_sticky_exact() tells which case holds, and
 * cal_ref_sticky_named_first() gives the first cause in the order of the calls.
 * cal_ref_sticky_input_first() gives the first refusal or contract event since
 * the clear in bits 3:0, bit 31 when there is one and bit 30 when it is placed
 * after the cause that cal_ref_sticky() gives.
 *
 * cal_ref_frame_moved() takes a timing-dependent outcome that the testbench
 * read from the device, such as a punted frame counted as PUNT_OVERFLOW: frame
 * seq names cause 'to' in place of its own, and the sticky cause stays exact.
 * cal_ref_moved() does the same for a count whose frame is not known, and
 * leaves the sticky cause to the allowed set.
 */
#ifndef CAL_REF_H
#define CAL_REF_H

#ifdef __cplusplus
extern "C" {
#endif

/* CAUSE CODES */
#define CAL_CAUSE_NONE 0
#define CAL_CAUSE_TRUNCATED 1
#define CAL_CAUSE_TAG_DEPTH 2
#define CAL_CAUSE_NOT_MPLS 3
#define CAL_CAUSE_STACK_DEPTH 4
#define CAL_CAUSE_RESERVED_LABEL 5
#define CAL_CAUSE_TTL_EXPIRED 6
#define CAL_CAUSE_OUT_OF_BLOCK 7
#define CAL_CAUSE_ILM_MISS 8
#define CAL_CAUSE_POP_PAYLOAD 9
#define CAL_CAUSE_CONTRACT 10
#define CAL_CAUSE_OVERFLOW 11
#define CAL_CAUSE_MAC_ERROR 12
#define CAL_CAUSE_PUNT_OVERFLOW 13

/* COUNTER INDICES */
#define CAL_COUNT_FORWARD 0          /* 1 to 13 follow the cause codes */
#define CAL_COUNT_FORWARD_MAC_ERROR 14
#define CAL_COUNT_CONTRACT_EVENT 15
#define CAL_COUNTERS 16

/* COMMAND OPCODES AND SLOT OPERATIONS */
#define CAL_OPC_NOP 0 /* dropped silently; 5 to 15 are dropped and flagged */
#define CAL_OPC_BLOCK 1
#define CAL_OPC_STAGE 2
#define CAL_OPC_COMMIT 3
#define CAL_OPC_ABORT 4

#define CAL_OP_INVALID 0
#define CAL_OP_POP 1
#define CAL_OP_SWAP 2
#define CAL_OP_SWAP_PUSH1 3
#define CAL_OP_SWAP_PUSH2 4

/* ERR_FLAGS BITS */
#define CAL_ERR_PUSH_FULL 0x01u
#define CAL_ERR_STAGE_RESERVED 0x02u
#define CAL_ERR_STAGE_OUT_OF_BLOCK 0x04u
#define CAL_ERR_STAGE_LIMIT 0x08u
#define CAL_ERR_REFUSED_POISONED 0x10u
#define CAL_ERR_BLOCK_AFTER_STAGE 0x20u
#define CAL_ERR_BAD_OPCODE 0x40u
#define CAL_ERR_MASK 0x7Fu

/* RESULT OF cal_ref_push */
#define CAL_PUSH_SLVERR 0x100     /* CMD3 write answers SLVERR */
#define CAL_PUSH_COMMITS 0x200    /* COMMIT that publishes, boundary to follow */
#define CAL_PUSH_ABORTS 0x400     /* COMMIT of a poisoned transaction, or ABORT */
#define CAL_PUSH_POISONS 0x800    /* the open transaction became poisoned */
#define CAL_PUSH_CANDIDATE_SHIFT 16 /* every refusal condition that applied */

/* FLAGS OF cal_ref_frame */
#define CAL_FRAME_MAC_ERROR 0x1      /* in_error seen on the frame */
#define CAL_FRAME_ABORT 0x2          /* aborted by a contract violation */
#define CAL_FRAME_OVERFLOW 0x4       /* lost bytes to a full data buffer */
#define CAL_FRAME_PUNT_OVERFLOW 0x8  /* did not fit in the punt queue */

/* RESULT OF cal_ref_frame */
#define CAL_ACT_FORWARD 0
#define CAL_ACT_PUNT 1
#define CAL_ACT_DROP 2
#define CAL_ACT_MASK 0x3
#define CAL_ACT_PARTIAL 0x10   /* may have left in part on the main output, ending with error */
#define CAL_ACT_UNSURE 0x20    /* the specification leaves this cause open */
#define CAL_REF_E_BOUNDARY (-1) /* depends on a commit whose boundary is not yet known */
#define CAL_REF_E_ARGUMENT (-2)

/* SEGMENT EVENTS OF cal_ref_beat, EIGHT BITS PER SEGMENT */
#define CAL_SEG_START 0x01   /* a frame starts and asks for admission */
#define CAL_SEG_END 0x02     /* the admitted frame ends normally */
#define CAL_SEG_REFUSE 0x04  /* the frame starting here is refused whole as CONTRACT */
#define CAL_SEG_ABORT 0x08   /* the open frame is aborted with CONTRACT */
#define CAL_SEG_DISCARD 0x10 /* discarded while hunting */
#define CAL_SEG_RUN 0x20     /* one contract event counted here */
#define CAL_SEG_UNSURE 0x40  /* nonzero empty in a refused frame, whose counting is open */

/* LAST_STATE VALUES */
#define CAL_STATE_NONE 0
#define CAL_STATE_COMMITTED 1 /* committed or retired, which one depends on timing */
#define CAL_STATE_ABORTED 3

/* SET-UP */
int cal_ref_init(unsigned ilm_entries);
void cal_ref_config(unsigned etype, unsigned tag0, unsigned tag1, unsigned pipe_ttl);

/* COMMANDS */
int cal_ref_push(unsigned w0, unsigned w1, unsigned w2, unsigned w3, int refused_full);
int cal_ref_boundary(unsigned txn_id, unsigned boundary);
void cal_ref_err_clear(unsigned mask);
unsigned cal_ref_err_flags(void);
unsigned cal_ref_open_id(void);
unsigned cal_ref_open_status(void);
unsigned cal_ref_last_id(void);
unsigned cal_ref_last_boundary(void);
unsigned cal_ref_last_state(void);
unsigned cal_ref_base(void);

/* INPUT CONTRACT */
unsigned cal_ref_beat(unsigned valid, unsigned start, unsigned end, unsigned empty);
void cal_ref_refused(unsigned cause);
void cal_ref_contract_event(void);

/* FRAMES, WITH PLAIN BUFFERS */
int cal_ref_frame_buf(unsigned seq, const unsigned char *in, int in_len, int flags,
                      unsigned char *out, int *out_len, int *nh, int *ttl,
                      int *ttl_valid, int *cause);

/* FRAMES, BYTE BY BYTE */
void cal_ref_in_byte(int index, int value);
int cal_ref_frame_staged(unsigned seq, int in_len, int flags, int *out_len, int *nh,
                         int *ttl, int *ttl_valid, int *cause);
int cal_ref_out_byte(int index);
const char *cal_ref_expect_line(void);

/* COUNTERS AND STICKY CAUSE */
unsigned cal_ref_counter_lo(int index);
unsigned cal_ref_counter_hi(int index);
unsigned cal_ref_sticky(void);
unsigned cal_ref_sticky_seen(void);
unsigned cal_ref_sticky_named_first(void);
unsigned cal_ref_sticky_input_first(void);
unsigned cal_ref_sticky_allowed(void);
int cal_ref_sticky_exact(void);
void cal_ref_sticky_clear(void);
void cal_ref_sticky_clear_in_flight(void);
int cal_ref_moved(unsigned from, unsigned to);
int cal_ref_frame_moved(unsigned seq, unsigned to);

#ifdef __cplusplus
}
#endif

/*
 * FRAMES, WITH OPEN ARRAYS (cal_ref_dpi.c)
 *
 * Pass fixed-size byte arrays of at least in_len + 8 elements. Verilator
 * refuses a dynamic array as the actual of an open array.
 */
#ifdef CAL_REF_DPI
#include "svdpi.h"
#ifdef __cplusplus
extern "C" {
#endif
int cal_ref_frame(unsigned seq, const svOpenArrayHandle in_bytes, int in_len, int flags,
                  const svOpenArrayHandle out_bytes, int *out_len, int *nh, int *ttl,
                  int *ttl_valid, int *cause);
#ifdef __cplusplus
}
#endif
#endif

#endif
