#ifndef CV_REF_H
#define CV_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* GEOMETRY */
#define CV_LANES 3
#define CV_IDS 16
#define CV_IRQ_LINES 16
#define CV_SYS_IRQ_LINES 15
#define CV_IRQ_ERROR_LINE 15
#define CV_STRB_BYTES 16
#define CV_MAX_OFFSET 3
#define CV_SRAM_QUEUE_DEPTH 16
#define CV_SYS_AREA_BYTES (16u * 1024u)
#define CV_LANE_RESET_CYCLES 16
#define CV_NEVER INT64_MAX

enum cv_channel { CV_AW = 0, CV_W = 1, CV_AR = 2, CV_CHANNELS = 3 };
enum cv_burst { CV_FIXED = 0, CV_INCR = 1, CV_WRAP = 2 };
enum cv_resp { CV_OKAY = 0, CV_EXOKAY = 1, CV_SLVERR = 2, CV_DECERR = 3 };

/* REGISTER OFFSETS */
#define CV_REG_ID 0x000u
#define CV_REG_CTRL 0x004u
#define CV_REG_LANE_OFFSET 0x008u
#define CV_REG_SRAM_BASE 0x00cu
#define CV_REG_SCRUB_INTERVAL 0x010u
#define CV_REG_STATUS 0x014u
#define CV_REG_RESET_CAUSE 0x018u
#define CV_REG_IRQ_STATUS 0x020u
#define CV_REG_IRQ_ENABLE 0x024u
#define CV_REG_CNT_ODD_LANE0 0x040u
#define CV_REG_CNT_NO_MAJORITY 0x04cu
#define CV_REG_CNT_LANE_RSP 0x050u
#define CV_REG_CNT_RSP_DROPPED 0x054u
#define CV_REG_CNT_TMR_CORRECTED 0x058u
#define CV_REG_CNT_SRAM_CE 0x060u
#define CV_REG_CNT_MBU 0x070u
#define CV_REG_LAST_EVENT_ADDR_LO 0x080u
#define CV_REG_LAST_EVENT_INFO 0x088u
#define CV_REG_CKPT_INTERVAL 0x0a0u
#define CV_REG_LOG_HIGH_WATER 0x0a4u
#define CV_REG_SEQ_CMD 0x0a8u
#define CV_REG_SEQ_STATUS 0x0acu
#define CV_REG_CNT_CHECKPOINT 0x0b0u
#define CV_REG_LAST_RECOVERY 0x0c4u
#define CV_REG_WDT_STATUS 0x0d4u
#define CV_REG_CNT_RETIRED 0x0e8u
#define CV_REG_RING_BASE 0x100u
#define CV_REG_RING_READ 0x118u
#define CV_REG_RING_DATA3 0x12cu
#define CV_REG_INJECT_KEY 0x140u
#define CV_REG_INJECT_CTRL 0x144u
#define CV_REG_INJECT_BITS 0x150u
#define CV_REG_CNT_INJECTION 0x154u

#define CV_ID_VALUE 0x43560100u
#define CV_CTRL_RESET 0x7u
#define CV_LANE_OFFSET_RESET 0x24u
#define CV_SRAM_BASE_RESET 0x800u
#define CV_SCRUB_INTERVAL_RESET 1024u
#define CV_SCRUB_INTERVAL_MIN 64u
#define CV_CKPT_INTERVAL_RESET 0x100000u
#define CV_LOG_HIGH_WATER_RESET 192u
#define CV_RING_BYTES (8u * 1024u)

/* PAYLOADS */
typedef struct {
  uint8_t id;
  uint64_t addr;
  uint8_t len;
  uint8_t size;
  uint8_t burst;
  uint8_t lock;
  uint8_t cache;
  uint8_t prot;
  uint8_t qos;
} cv_ax_t;

typedef struct {
  uint64_t data[2];
  uint16_t strb;
  uint8_t last;
} cv_w_t;

typedef struct {
  uint8_t id;
  uint64_t data[2];
  uint8_t resp;
  uint8_t last;
} cv_r_t;

typedef struct {
  uint8_t id;
  uint8_t resp;
} cv_b_t;

/* One lane's request-side view of one lane-relative cycle */
typedef struct {
  uint8_t beat[CV_CHANNELS];  /* handshake on AW, W, AR */
  uint8_t ready[CV_CHANNELS]; /* READY as seen by the lane */
  uint8_t halt;
  uint8_t reset;
  cv_ax_t aw;
  cv_w_t w;
  cv_ax_t ar;
} cv_lane_req_t;

/* One lane's response-side view of one lane-relative cycle */
typedef struct {
  uint8_t rvalid;
  uint8_t rready;
  cv_r_t r;
  uint8_t bvalid;
  uint8_t bready;
  cv_b_t b;
  uint16_t irq;
  uint8_t halt;
  uint8_t reset;
} cv_lane_rsp_t;

/* Egress beat as observed on one channel in one cycle */
typedef struct {
  uint8_t valid;
  uint8_t ready;
  uint8_t id; /* five-bit egress ID */
  cv_ax_t ax;
  cv_w_t w;
} cv_egress_req_t;

/* PURE RULES */
typedef enum {
  CV_VOTE_EMPTY = 0,     /* no lane in the mask has a beat */
  CV_VOTE_AGREE = 1,     /* every lane in the mask agrees */
  CV_VOTE_MAJORITY = 2,  /* two of three agree */
  CV_VOTE_NO_MAJORITY = 3,
  CV_VOTE_DMR_MISMATCH = 4
} cv_vote_outcome_t;

typedef struct {
  cv_vote_outcome_t outcome;
  int release;  /* a beat leaves */
  int winner;   /* lane whose copy leaves, or -1 */
  int odd_lane; /* lane outvoted, or -1 */
} cv_vote_t;

/* present: lane has a beat; payload: CV_LANES blobs of size bytes */
cv_vote_t cv_vote(unsigned mask, const uint8_t present[CV_LANES], const void *payload, unsigned size);

int64_t cv_presentation_cycle(int64_t t, unsigned skew, int64_t previous_accept);
uint64_t cv_beat_addr(uint64_t addr, unsigned len, unsigned size, unsigned burst, unsigned beat);
/* active byte lanes of one beat on a 16-byte bus */
uint16_t cv_beat_lanes(uint64_t addr, unsigned len, unsigned size, unsigned burst, unsigned beat);
unsigned cv_skew(unsigned offsets, unsigned mask);
int cv_wrap_len_ok(unsigned len);

/* STATE VOTE */
#define CV_STATE_WORDS 512

typedef struct {
  uint64_t word;   /* voted word, valid when ok */
  int ok;          /* a majority of the voting lanes agree */
  int odd_lane;    /* lane outvoted, or -1 */
  int too_few;     /* fewer than two voting lanes */
} cv_state_vote_t;

cv_state_vote_t cv_state_vote(unsigned mask, const uint64_t word[CV_LANES]);

/* UNDO LOG */
#define CV_ROW_BYTES 64
#define CV_UNDO_ENTRIES 256

typedef struct cv_undo cv_undo_t;

/* lane_bytes: size of the lane area, entries: capacity of the log */
cv_undo_t *cv_undo_new(uint64_t lane_bytes, unsigned entries);
void cv_undo_free(cv_undo_t *undo);
/* One written beat of write transaction txn, in voted order. The first beat of txn in a row logs
   the row's old contents, whatever earlier transactions logged. */
void cv_undo_beat(cv_undo_t *undo, uint64_t txn, uint64_t offset, const uint8_t data[CV_STRB_BYTES], uint16_t strb);
void cv_undo_commit(cv_undo_t *undo);
/* Replays the log newest first. Returns the number of bytes that then differ from the image, or
   -1 when the epoch is unrecoverable. The shadow equals the image afterwards in either case. */
long cv_undo_rollback(cv_undo_t *undo);
unsigned cv_undo_entries(const cv_undo_t *undo);
/* Byte offset of the row that entry index holds, oldest first */
uint64_t cv_undo_row(const cv_undo_t *undo, unsigned index);
int cv_undo_unrecoverable(const cv_undo_t *undo);
uint8_t cv_undo_shadow(const cv_undo_t *undo, uint64_t offset);
uint8_t cv_undo_image(const cv_undo_t *undo, uint64_t offset);

/* DMR HOLD BUFFER */
#define CV_HOLD_WRITES 16
#define CV_HOLD_BEATS 64

typedef struct cv_hold cv_hold_t;

typedef struct {
  uint64_t addr;
  uint32_t serial; /* identifies the write, for example the serial in its first beat */
  unsigned beats;
  uint8_t id;      /* lane ID */
  int committed;
  int direct;      /* longer than the buffer, so it went to the egress port without ID bit 4 */
} cv_hold_write_t;

cv_hold_t *cv_hold_new(unsigned writes, unsigned beats);
void cv_hold_free(cv_hold_t *hold);
/* A write with every W beat voted. Returns 1 when it is placed (the lanes get the posted OKAY),
   or 0 when it must wait for a B or for committed writes to drain; call again then. *early counts
   the writes released early for it. A write longer than the buffer goes out directly once every
   older held write has left and been answered. */
int cv_hold_place(cv_hold_t *hold, const cv_hold_write_t *write, unsigned *early);
void cv_hold_commit(cv_hold_t *hold);
/* Drops the uncommitted writes and returns how many. */
unsigned cv_hold_rollback(cv_hold_t *hold);
/* Committed writes leave in order while the next epoch runs; returns 0 when none is due. */
int cv_hold_drain_one(cv_hold_t *hold, cv_hold_write_t *out);
/* Writes in a slot, released ones waiting for their B included, as SEQ_STATUS counts them */
unsigned cv_hold_count(const cv_hold_t *hold);
int cv_hold_output_committed(const cv_hold_t *hold);
/* Device writes in the order they must reach the egress port */
unsigned cv_hold_released_count(const cv_hold_t *hold);
const cv_hold_write_t *cv_hold_released(const cv_hold_t *hold, unsigned index);
/* B of a released write, which frees its slot; returns 1 when it must post HELD_B_ERROR */
int cv_hold_b(cv_hold_t *hold, uint8_t id, uint8_t resp);
unsigned cv_hold_open(const cv_hold_t *hold);

/* ESCALATION LADDER */
enum cv_strike_cause {
  CV_CAUSE_ODD_VOTE = 1,
  CV_CAUSE_HEARTBEAT = 2,
  CV_CAUSE_TIMEOUT = 3,
  CV_CAUSE_STEP = 4,
  CV_CAUSE_RSP_LOW = 5,
  CV_CAUSE_STATE_ODD = 6
};

typedef enum {
  CV_LADDER_NONE = 0,       /* nothing new: logged only, or repaired by the sequence under way */
  CV_LADDER_RESYNC = 1,     /* checkpoint sequence for the lane */
  CV_LADDER_LANE_RESET = 2, /* lane reset within a checkpoint sequence, then resync */
  CV_LADDER_RETIRE = 3,     /* lane leaves the vote mask, full-reset request, two lanes run on */
  CV_LADDER_ROLLBACK = 4,
  CV_LADDER_FULL_RESET = 5, /* full-reset request with every lane halted */
  CV_LADDER_CHECKPOINT = 6  /* checkpoint sequence asked for by software */
} cv_ladder_action_t;

typedef enum {
  CV_STRIKE_OPENED = 0,  /* opened an episode, so it counts on the ladder */
  CV_STRIKE_LOGGED = 1,  /* the lane already has an open episode */
  CV_STRIKE_IGNORED = 2, /* the lane is out of the vote mask, or the lanes are stopped */
  CV_FAULT_TAKEN = 3,    /* a fault that names no lane */
  CV_REQUEST_TAKEN = 4,  /* a software request that starts its sequence now */
  CV_REQUEST_HELD = 5,   /* taken after the restart of the sequence under way */
  CV_REQUEST_DROPPED = 6 /* a rollback request during a rollback */
} cv_strike_outcome_t;

enum cv_seq_request { CV_REQUEST_CHECKPOINT = 0, CV_REQUEST_ROLLBACK = 1 };

typedef struct {
  cv_strike_outcome_t outcome;
  unsigned rung; /* rung of the lane's episode, 0 for a fault that names no lane */
  cv_ladder_action_t action;
} cv_ladder_result_t;

typedef struct cv_ladder cv_ladder_t;

/* window: RECOVERY_WINDOW, taken whenever a window starts */
cv_ladder_t *cv_ladder_new(uint32_t window);
void cv_ladder_free(cv_ladder_t *ladder);
void cv_ladder_set_window(cv_ladder_t *ladder, uint32_t window);
/* Either reset: no episode, no window, every lane enabled in CTRL back in the vote mask */
void cv_ladder_reset(cv_ladder_t *ladder, unsigned enabled);
/* A strike on one lane in common cycle cycle. cause is a cv_strike_cause. */
cv_ladder_result_t cv_ladder_strike(cv_ladder_t *ladder, int lane, unsigned cause, int64_t cycle);
/* A fault that names no lane. allowed is 0 when the epoch is unrecoverable or output-committed. */
cv_ladder_result_t cv_ladder_fault(cv_ladder_t *ladder, int64_t cycle, int allowed);
/* A checkpoint started by another trigger (boot, timer, software, log high-water mark) */
void cv_ladder_checkpoint(cv_ladder_t *ladder, int64_t cycle);
/* Software clears a bit of CTRL.LANE_ENABLE */
void cv_ladder_disable(cv_ladder_t *ladder, int lane);
/* A CTRL write that clears the lane's enable bit, during a sequence or not. Returns 0 when the
   write is refused because fewer than two lanes of the vote would stay enabled. */
int cv_ladder_retire(cv_ladder_t *ladder, int lane);
/* A lane that software enabled again joins the vote mask at a restart */
void cv_ladder_enable(cv_ladder_t *ladder, int lane);
/* A write of 1 to SEQ_CMD.CHECKPOINT or SEQ_CMD.ROLLBACK (request is a cv_seq_request). allowed
   is as for cv_ladder_fault and is taken for a rollback that starts now. */
cv_ladder_result_t cv_ladder_request(cv_ladder_t *ladder, unsigned request, int64_t cycle, int allowed);
/* A lane that a rollback leaves out of the vote mask. It rejoins at the restart of the next
   checkpoint, and until then the two other lanes are a DMR pair. */
void cv_ladder_left_out(cv_ladder_t *ladder, int lane);
/* The restart that ends the sequence under way; it closes every open episode and starts the
   sequence of a held request */
void cv_ladder_restart(cv_ladder_t *ladder, int64_t cycle);
/* The sequence the last restart started from a held request, or CV_LADDER_NONE */
cv_ladder_action_t cv_ladder_started(const cv_ladder_t *ladder);
unsigned cv_ladder_status(const cv_ladder_t *ladder, int64_t cycle); /* WDT_STATUS */
unsigned cv_ladder_mask(const cv_ladder_t *ladder);
int cv_ladder_full_reset(const cv_ladder_t *ladder);
int cv_ladder_halted(const cv_ladder_t *ladder); /* full-reset request with the lanes stopped */
int cv_ladder_busy(const cv_ladder_t *ladder);   /* a sequence is under way */
int cv_ladder_rollback(const cv_ladder_t *ladder); /* and it is a rollback */

/* EVENT LOG */
#define CV_RING_RECORDS 512
#define CV_EVENT_QUEUE_DEPTH 8
#define CV_EVENT_TAKEN_PER_CYCLE 2
#define CV_EVENT_ADDRS 8

enum cv_event_code {
  CV_EVT_NONE = 0,
  CV_EVT_ODD_LANE = 1,
  CV_EVT_NO_MAJORITY = 2,
  CV_EVT_DMR_MISMATCH = 3,
  CV_EVT_SRAM_CE = 4,
  CV_EVT_SRAM_UE = 5,
  CV_EVT_PATROL_CE = 6,
  CV_EVT_PATROL_UE = 7,
  CV_EVT_MBU = 8,
  CV_EVT_LOG_OVERFLOW = 9,
  CV_EVT_OUTPUT_COMMIT = 10,
  CV_EVT_REPLAY_ERROR = 11,
  CV_EVT_CHECKPOINT = 12,
  CV_EVT_RESYNC = 13,
  CV_EVT_ROLLBACK = 14,
  CV_EVT_LANE_RESET = 15,
  CV_EVT_LANE_RETIRED = 16,
  CV_EVT_FULL_RESET = 17,
  CV_EVT_WDT_TIMEOUT = 18,
  CV_EVT_TMR_CORRECTED = 19,
  CV_EVT_INJECTION = 20,
  CV_EVT_STRAY_RSP = 21,
  CV_EVT_LANE_RSP_LOW = 22,
  CV_EVT_RSP_DROPPED = 23,
  CV_EVT_HELD_B_ERROR = 24,
  CV_EVT_STATE_ODD = 25,
  CV_EVT_STRIKE = 26
};

/* First slot of each source in rank order; a source with several slots uses the ones after it */
enum cv_event_slot {
  CV_SLOT_VOTER = 0,
  CV_SLOT_SRAM = 3,
  CV_SLOT_EGRESS = 5,
  CV_SLOT_MERGE = 6,
  CV_SLOT_REPLICATOR = 7,
  CV_SLOT_SEQUENCER = 10,
  CV_SLOT_UNDO = 13,
  CV_SLOT_HOLD = 14,
  CV_SLOT_WATCHDOG = 15,
  CV_SLOT_REGFILE = 18,
  CV_EVENT_SLOTS = 20
};

typedef struct {
  uint64_t stamp;
  unsigned code;
  unsigned lane;
  uint64_t addr;
  unsigned syndrome;
} cv_record_t;

typedef struct {
  unsigned records_min; /* records handed to the ring since the power-on reset */
  unsigned records_max;
  unsigned drops_min;
  unsigned drops_max;
  unsigned uncertain;   /* events whose fate depends on the record-port latency */
} cv_evlog_counts_t;

typedef struct cv_evlog cv_evlog_t;

/* bits[0] holds record bits 63:0 */
cv_record_t cv_record_unpack(const uint64_t bits[2]);
/* {p, position} of a codeword with the given code bits flipped (bit 128 + k is check bit k) */
unsigned cv_evlog_syndrome(unsigned count, const unsigned code_bit[]);

cv_evlog_t *cv_evlog_new(void);
void cv_evlog_free(cv_evlog_t *log);
/* first_cycle is the first cycle after the power-on reset, in which TIME is 0 */
void cv_evlog_power_on(cv_evlog_t *log, int64_t first_cycle);
/* The first cycle after the power-on reset, once it is known */
void cv_evlog_origin(cv_evlog_t *log, int64_t first_cycle);
/* The power-on fill ends, so the record port opens, in a cycle of [lo, hi] */
void cv_evlog_port_open(cv_evlog_t *log, int64_t lo, int64_t hi);
/* A supervisor reset over [from, to]: records on their way may be discarded or lost */
void cv_evlog_supervisor_reset(cv_evlog_t *log, int64_t from, int64_t to);

/* One event posted in a cycle of [lo, hi]. lane -1 and no address take any value. Returns a
   handle for the calls below. */
int cv_evlog_post(cv_evlog_t *log, int64_t lo, int64_t hi, unsigned slot, unsigned code, int lane, const char *label);
void cv_evlog_addr(cv_evlog_t *log, int handle, uint64_t addr);
void cv_evlog_syndrome_is(cv_evlog_t *log, int handle, unsigned value, unsigned mask);
void cv_evlog_optional(cv_evlog_t *log, int handle);

/* Actions and the events they post */
void cv_evlog_injection(cv_evlog_t *log, int64_t fired_lo, int64_t fired_hi, unsigned kind, int lane, uint64_t addr);
void cv_evlog_tmr_injection(cv_evlog_t *log, int64_t write_cycle, unsigned offset, unsigned copy);
void cv_evlog_strike(cv_evlog_t *log, int64_t cause_lo, int64_t cause_hi, int lane, unsigned cause, int opened,
                     unsigned rung);
/* heartbeat of every lane last changed in common cycle changed; timeout is WDT_TIMEOUT */
void cv_evlog_wdt_timeout(cv_evlog_t *log, int64_t changed, uint32_t timeout);
void cv_evlog_sram_read_error(cv_evlog_t *log, int64_t lo, int64_t hi, uint64_t offset, uint64_t window,
                              unsigned count, const unsigned code_bit[], int second_word);

/* Fates of one prediction at a supervisor reset whose first cycle is reset_first */
#define CV_EVLOG_DISCARDED 1u
#define CV_EVLOG_DROPPED 2u
#define CV_EVLOG_WRITTEN 4u
unsigned cv_evlog_reset_fates(cv_evlog_t *log, int handle, int64_t reset_first);
/* Records handed to the ring and records dropped, as seen by a register read in cycle at */
cv_evlog_counts_t cv_evlog_counts(cv_evlog_t *log, int64_t at);
/* RING_DROPS as read: when it equals the drops the model is sure of, every event whose fate it
   left open was taken. */
void cv_evlog_drops_seen(cv_evlog_t *log, unsigned drops);
/* Reads in ring order; each returns NULL or what is wrong with the record */
void cv_evlog_check_start(cv_evlog_t *log);
const char *cv_evlog_check_record(cv_evlog_t *log, unsigned index, const cv_record_t *record);
const char *cv_evlog_check_end(cv_evlog_t *log);
const char *cv_evlog_last_label(const cv_evlog_t *log);
/* Handle of the prediction the last checked record matched, or -1 */
int cv_evlog_last_match(const cv_evlog_t *log);
int64_t cv_evlog_time(const cv_evlog_t *log, int64_t cycle);

/* MODEL */
typedef struct cv_ref cv_ref_t;

typedef struct {
  uint64_t sram_bytes;
  int verbose;
} cv_ref_config_t;

cv_ref_t *cv_ref_new(const cv_ref_config_t *config);
void cv_ref_free(cv_ref_t *ref);

/* Absolute-cycle events, every cycle in this order */
void cv_ref_cycle(cv_ref_t *ref, int64_t cycle);
void cv_ref_por(cv_ref_t *ref, int64_t cycle, int active);
void cv_ref_sup_request(cv_ref_t *ref, int64_t cycle, int level);
void cv_ref_lane_reset_rise(cv_ref_t *ref, int64_t cycle);
void cv_ref_apb(cv_ref_t *ref, int64_t cycle, int write, unsigned addr, uint32_t wdata, unsigned strb,
                uint32_t rdata, int slverr);
void cv_ref_sys_irq(cv_ref_t *ref, int64_t cycle, uint16_t lines);
void cv_ref_irq_error(cv_ref_t *ref, int64_t cycle, int level);
void cv_ref_fault(cv_ref_t *ref, int64_t cycle, unsigned rails, int in_sequence);
int64_t cv_ref_halt_fall(cv_ref_t *ref, int lane, int64_t cycle);

/* Lane-relative request side, then alignment of cycle t */
void cv_ref_lane_req(cv_ref_t *ref, int lane, int64_t t, const cv_lane_req_t *req);
void cv_ref_align(cv_ref_t *ref, int64_t t);

/* Egress port, absolute cycle */
void cv_ref_egress_req(cv_ref_t *ref, int64_t cycle, int channel, const cv_egress_req_t *req);
void cv_ref_egress_r(cv_ref_t *ref, int64_t cycle, int handshake, uint8_t id, const cv_r_t *r);
void cv_ref_egress_b(cv_ref_t *ref, int64_t cycle, int handshake, uint8_t id, uint8_t resp);
void cv_ref_egress_ready(cv_ref_t *ref, int64_t cycle, int rready, int bready);

/* Lane-relative response side, common cycle c */
void cv_ref_lane_rsp(cv_ref_t *ref, int lane, int64_t c, const cv_lane_rsp_t *rsp);
void cv_ref_common_end(cv_ref_t *ref, int64_t c);

/* SRAM upsets injected by the testbench (offset into the window, physical bit of the row) */
void cv_ref_sram_flip(cv_ref_t *ref, int64_t cycle, uint64_t offset, unsigned phys_bit);

/* An uncorrectable entry planted in one queue of the SRAM controller or in the router's AR table,
   numbered as its QUEUE_UE event. The lost AR, R, AW, B, replay or AR table entry raises the
   full-reset request. A W beat, named by its data, writes no byte and its burst answers SLVERR. */
enum cv_sram_queue {
  CV_QUEUE_AR = 0,
  CV_QUEUE_R = 1,
  CV_QUEUE_FIX = 2,
  CV_QUEUE_AW = 3,
  CV_QUEUE_W = 4,
  CV_QUEUE_B = 5,
  CV_QUEUE_REPLAY = 6,
  CV_QUEUE_ROW_DATA = 7,
  CV_QUEUE_WORD = 8,
  CV_QUEUE_AR_TABLE = 9
};
void cv_ref_sram_queue_upset(cv_ref_t *ref, int64_t cycle, unsigned queue, const uint64_t w_data[2]);

/* Upset inside one lane's own logic: its odd-lane votes can no longer be predicted */
void cv_ref_lane_upset(cv_ref_t *ref, int64_t cycle, int lane);

/* Upset in one lane's own outbound or READY delay: that lane's outputs are not compared with the
   other lanes' in common cycles from to until */
void cv_ref_lane_port_upset(cv_ref_t *ref, int lane, int64_t from, int64_t until);

/* Recovery seen at the ports: a halt rising at common cycle c, and the end of a sequence */
void cv_ref_halt_rise(cv_ref_t *ref, int64_t c);
void cv_ref_recovery_reset(cv_ref_t *ref, int lane, int64_t cycle);
/* In DMR a lane that misses a step of a sequence leaves the vote mask before the full-reset request. */
void cv_ref_lane_missed(cv_ref_t *ref, int lane, int64_t cycle);
/* A lane lost in a rollback stays out of the vote mask until the next checkpoint, and the two
   other lanes run in DMR until then */
void cv_ref_lane_left_out(cv_ref_t *ref, int lane, int64_t cycle);
/* A lane retired by the watchdog: its lane reset rose alone while the lanes run */
void cv_ref_lane_retired(cv_ref_t *ref, int lane, int64_t cycle);
void cv_ref_commit(cv_ref_t *ref, int64_t cycle);
void cv_ref_rollback(cv_ref_t *ref, int64_t cycle);
int cv_ref_sup_suspect(const cv_ref_t *ref);
int cv_ref_sup_honored(const cv_ref_t *ref);
/* Committed image of the lane area against 16 bytes read from the SRAM at offset. Returns a
   mask of the bytes that differ; bytes the model cannot know never differ. */
uint16_t cv_ref_image_compare(const cv_ref_t *ref, uint64_t offset, const uint64_t data[2]);
/* Current image of the SRAM against 16 bytes read at offset, with every voted write whose B has
   been delivered. Returns a mask of the bytes that differ. */
uint16_t cv_ref_mem_compare(const cv_ref_t *ref, uint64_t offset, const uint64_t data[2]);
unsigned cv_ref_undo_entries(const cv_ref_t *ref);
int cv_ref_undo_unrecoverable(const cv_ref_t *ref);
uint64_t cv_ref_lane_area(const cv_ref_t *ref);

/* Lane time as the model sees it */
unsigned cv_ref_active_offset(const cv_ref_t *ref, int lane);
unsigned cv_ref_pending_offset(const cv_ref_t *ref, int lane);
unsigned cv_ref_skew(const cv_ref_t *ref);
unsigned cv_ref_vote_mask(const cv_ref_t *ref);
unsigned cv_ref_run_mask(const cv_ref_t *ref);
int cv_ref_running(const cv_ref_t *ref);

/* Results */
typedef struct {
  uint64_t beats;    /* device beats measured against the presentation rule */
  int64_t dev_max;
  int64_t dev_min;
  uint64_t excused;  /* beats under a stated exception */
  uint64_t idle_beats;
  int64_t idle_max;  /* latency minus S + 3 on an idle channel */
  int64_t idle_min;
} cv_latency_t;

void cv_ref_finish(cv_ref_t *ref, int64_t cycle);
const char *cv_ref_next_error(cv_ref_t *ref);
uint64_t cv_ref_errors(const cv_ref_t *ref);
uint64_t cv_ref_checks(const cv_ref_t *ref);
cv_latency_t cv_ref_latency(const cv_ref_t *ref);
uint64_t cv_ref_device_writes(const cv_ref_t *ref, uint64_t addr);
uint64_t cv_ref_count(const cv_ref_t *ref, unsigned reg);

#ifdef __cplusplus
}
#endif

#endif
