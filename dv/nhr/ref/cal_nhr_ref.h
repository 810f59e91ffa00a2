#ifndef CAL_NHR_REF_H
#define CAL_NHR_REF_H

#ifdef __cplusplus
extern "C" {
#endif

/* CAUSE CODES */
#define CAL_NHR_CAUSE_NONE 0
#define CAL_NHR_CAUSE_CONTRACT 1
#define CAL_NHR_CAUSE_NH_RANGE 2
#define CAL_NHR_CAUSE_NH_MISS 3
#define CAL_NHR_CAUSE_BUCKET_INVALID 4
#define CAL_NHR_CAUSE_PATH_INVALID 5
#define CAL_NHR_CAUSE_PATH_DOWN 6

/* COUNTER INDICES */
#define CAL_NHR_COUNT_FORWARD 0 /* 1 to 6 follow the cause codes */
#define CAL_NHR_COUNT_BACKUP 7
#define CAL_NHR_COUNT_UPSTREAM_ERROR 8
#define CAL_NHR_COUNT_PROT_EVENT 9
#define CAL_NHR_COUNT_CONTRACT_EVENT 10
#define CAL_NHR_COUNTERS 11

/* COMMAND OPCODES AND SLOT TYPES */
#define CAL_NHR_OPC_NOP 0
#define CAL_NHR_OPC_STAGE 2
#define CAL_NHR_OPC_COMMIT 3
#define CAL_NHR_OPC_ABORT 4
#define CAL_NHR_OPC_BUCKET 5
#define CAL_NHR_OPC_PATH 6
#define CAL_NHR_OPC_DOWN 7
#define CAL_NHR_OPC_UP 8

#define CAL_NHR_SLOT_DROP 0
#define CAL_NHR_SLOT_PATH 1
#define CAL_NHR_SLOT_GROUP 2

/* ERR_FLAGS BITS */
#define CAL_NHR_ERR_PUSH_FULL 0x01u
#define CAL_NHR_ERR_STAGE_RANGE 0x02u
#define CAL_NHR_ERR_STAGE_SLOT 0x04u
#define CAL_NHR_ERR_STAGE_LIMIT 0x08u
#define CAL_NHR_ERR_REFUSED_POISONED 0x10u
#define CAL_NHR_ERR_WRITE_RANGE 0x20u
#define CAL_NHR_ERR_BAD_OPCODE 0x40u
#define CAL_NHR_ERR_UP_REFUSED 0x80u

/* RESULT OF cal_nhr_ref_push, ERR_FLAGS BITS SET BY THE PUSH IN 7:0 */
#define CAL_NHR_PUSH_SLVERR 0x100
#define CAL_NHR_PUSH_COMMITS 0x200 /* boundary to follow */
#define CAL_NHR_PUSH_ABORTS 0x400
#define CAL_NHR_PUSH_POISONS 0x800

/* FRAME FLAGS */
#define CAL_NHR_FRAME_MAC_ERROR 0x1
#define CAL_NHR_FRAME_ABORT 0x2

/* SEGMENT EVENTS OF cal_nhr_ref_beat, EIGHT BITS PER SEGMENT */
#define CAL_NHR_SEG_START 0x01
#define CAL_NHR_SEG_END 0x02
#define CAL_NHR_SEG_REFUSE 0x04
#define CAL_NHR_SEG_ABORT 0x08
#define CAL_NHR_SEG_DISCARD 0x10
#define CAL_NHR_SEG_RUN 0x20

/* LAST_STATE VALUES */
#define CAL_NHR_STATE_NONE 0
#define CAL_NHR_STATE_COMMITTED 1 /* committed, retired unless cal_nhr_ref_retired says so */
#define CAL_NHR_STATE_RETIRED 2
#define CAL_NHR_STATE_ABORTED 3

/* REGISTER ACCESS TYPES AND ANSWERS */
#define CAL_NHR_REG_UNMAPPED 0
#define CAL_NHR_REG_RO 1
#define CAL_NHR_REG_RW 2
#define CAL_NHR_REG_W1C 3
#define CAL_NHR_RESP_OKAY 0
#define CAL_NHR_RESP_SLVERR 2

#define CAL_NHR_E_ILLEGAL (-1)
#define CAL_NHR_E_ARGUMENT (-2)

/* SET-UP */
int cal_nhr_ref_init(unsigned nh_entries, unsigned buckets, unsigned paths);
void cal_nhr_ref_config(unsigned etype, unsigned tag0, unsigned tag1, unsigned hash_fields,
                        unsigned seed);

/* INPUT CONTRACT */
unsigned cal_nhr_ref_beat(unsigned valid, unsigned start, unsigned end, unsigned empty);

/* COMMANDS */
int cal_nhr_ref_push(unsigned w0, unsigned w1, unsigned w2, unsigned w3, int refused_full,
                     unsigned cycle);
void cal_nhr_ref_settle(unsigned cycle);
unsigned cal_nhr_ref_level_max(void);
int cal_nhr_ref_boundary(unsigned txn_id, unsigned boundary);
int cal_nhr_ref_retired(unsigned txn_id, unsigned cycle);
unsigned cal_nhr_ref_err_flags(void);
unsigned cal_nhr_ref_err_unsure(void);
void cal_nhr_ref_err_clear(unsigned mask);
unsigned cal_nhr_ref_open_id(void);
unsigned cal_nhr_ref_open_status(void);
unsigned cal_nhr_ref_last_id(void);
unsigned cal_nhr_ref_last_boundary(void);
unsigned cal_nhr_ref_last_state(void);

/* PROTECTION */
void cal_nhr_ref_event(unsigned group, unsigned cycle);
void cal_nhr_ref_flag_clear(unsigned window, unsigned mask, unsigned cycle);
unsigned cal_nhr_ref_prot_down(unsigned window);
unsigned cal_nhr_ref_prot_flags(unsigned window);
unsigned cal_nhr_ref_prot_unsure(unsigned window);

/* FRAMES */
void cal_nhr_ref_in_byte(int index, int value);
unsigned cal_nhr_ref_hash(int len);
const char *cal_nhr_ref_key(int len);
const char *cal_nhr_ref_key_line(int len);
int cal_nhr_ref_frame(unsigned seq, int len, unsigned nh, int flags, unsigned window_cycle,
                      unsigned out_cycle, int forwarded, unsigned dest, unsigned adj, int backup);
int cal_nhr_ref_expect(int *forwarded, int *dest, int *adj, int *backup, int *cause);
const char *cal_nhr_ref_expect_text(void);

/* COUNTERS AND STICKY */
unsigned cal_nhr_ref_counter_lo(int index);
unsigned cal_nhr_ref_counter_hi(int index);
unsigned cal_nhr_ref_counter_spread(int index);
unsigned cal_nhr_ref_sticky(void);
unsigned cal_nhr_ref_sticky_allowed(void);
void cal_nhr_ref_sticky_clear(void);

/* REGISTERS */
int cal_nhr_ref_reg_access(unsigned addr);
unsigned cal_nhr_ref_reg_fields(unsigned addr);
int cal_nhr_ref_reg_known(unsigned addr, unsigned *value);
int cal_nhr_ref_reg_write(unsigned addr, unsigned data, unsigned strb);

/* BACKDOOR CONTENT, SET AS IS */
int cal_nhr_ref_plant_control(unsigned nh, int live, int tag, int pend, int sel);
int cal_nhr_ref_plant_slot(unsigned nh, int slot, unsigned type, unsigned index, unsigned k);
int cal_nhr_ref_plant_bucket(unsigned bucket, int valid, unsigned path);
int cal_nhr_ref_plant_hop(unsigned path, int backup, int valid, unsigned group, unsigned adj,
                          unsigned dest);

/* PLAIN BUFFERS, FOR C CALLERS */
unsigned cal_nhr_ref_hash_buf(const unsigned char *frame, int len, unsigned char key[64]);

#ifdef __cplusplus
}
#endif

#endif
