/* Eyebright-PPR transaction-level reference model */
#ifndef EB_MODEL_H
#define EB_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * The model follows the block edge by edge at its ports and works on whole
 * crossings inside. Every call that reports a port event refers to the edge
 * of the latest eb_model_cycle() call, so a testbench calls eb_model_cycle()
 * first on each rising edge, then reports the AXI4-Lite handshakes and stream
 * beats of that edge, then asks for the expected outputs of that edge.
 *
 * Packed vectors use the DPI layout (svBitVecVal): 32-bit words, bit 0 of
 * word 0 is bit 0 of the vector. Lane s sits in bits 16s+15:16s.
 */

typedef struct eb_model eb_model;

/* Strobes as sampled on one edge */
#define EB_STROBE_BCR 0x1
#define EB_STROBE_ECR 0x2
#define EB_STROBE_L1A 0x4
#define EB_STROBE_TP 0x8

/* AXI responses */
#define EB_MODEL_OKAY 0
#define EB_MODEL_SLVERR 2

/* Options for eb_model_set_option */
#define EB_OPT_CLEAR_OFFSET 1  /* words of a cleared channel unmask from edge write+1+value */
#define EB_OPT_VERBOSE 2       /* 1 prints every event and commit */
#define EB_OPT_STALL 3         /* 1 while TREADY is held low; the overflow rules then become exact */

/* Life cycle */
eb_model *eb_model_new(int num_slices);
void eb_model_free(eb_model *m);
void eb_model_set_option(eb_model *m, int option, int value);

/* One rising edge: reset, strobes and input lanes as the block samples them */
void eb_model_cycle(eb_model *m, int rst_n, int strobes, const uint32_t *lanes);

/* AXI4-Lite write, reported on the edge where the later of the AW and W
 * handshakes completes. Returns the expected BRESP. */
int eb_model_write(eb_model *m, uint32_t addr, uint32_t data, uint32_t strb);

/* AXI4-Lite read, reported on the edge of the R handshake with the edge of
 * the AR handshake. Returns the expected RRESP, the expected data, and the
 * bits of it that the specification fixes at that time (others are free). */
int eb_model_read(eb_model *m, uint32_t addr, uint64_t ar_cycle, uint32_t *data,
                  uint32_t *check_mask);

/* Expected output lanes of the current edge: tower lanes (16 bits each, six
 * words written), jet lanes (two words written) and m_lane_sof. Returns 0 where
 * the edge has no defined value, 1 otherwise. Before the first reset reaches
 * the units nothing is defined, and after the first BCR the not-valid frames in
 * flight may keep their cadence or move with the new phase, so the lanes are
 * free until the first frame of the new phase. */
int eb_model_lanes(eb_model *m, uint32_t *tower, uint32_t *jet, int *sof);

/* Expected object lanes of the current edge (16 bits each, two words written), defined where
 * eb_model_lanes is */
int eb_model_object_lanes(eb_model *m, uint32_t *object);

/* Expected tp_fire of the current edge, -1 before the first reset reaches the units */
int eb_model_tp_fire(eb_model *m);

/* 1 when busy must be high on the current edge (reset, and every edge after it before the
 * fall that ends the first 128 counted crossings), 0 when it is free */
int eb_model_busy_required(eb_model *m);
/* Busy on the current edge: 1 or 0 where the reset rule settles it (0 on the edge of the fall
 * when the readout has been empty for 8 edges), -1 elsewhere */
int eb_model_busy(eb_model *m);
/* Edge on which busy falls after reset, T0(n) + 95 of the 128th counted crossing n, and the
 * index n; -1 until T0(128) */
int64_t eb_model_busy_fall(eb_model *m);
int64_t eb_model_busy_crossing(eb_model *m);

/* Expected irq of the current edge: 0 or 1, or -1 where the timing that the
 * specification leaves free decides it */
int eb_model_irq(eb_model *m);

/* 1 when the units are in reset on the current edge: cycles t + 3 to u + 1 when
 * rst_n is low in cycles t to u - 1 */
int eb_model_in_reset(eb_model *m);

/* 1 when rst_n or a stage of the reset tree is low on the current edge, so the
 * AXI ready and valid outputs and TVALID must be low and strobes are ignored */
int eb_model_ports_closed(eb_model *m);

/* One readout beat taken on the current edge, with the edge on which its
 * TVALID rose. Returns 0, or the number of mismatches found when an event
 * closes (see eb_model_message). */
int eb_model_beat(eb_model *m, uint64_t data, int last, uint64_t valid_since);

/* Accepts not yet seen as events */
int eb_model_events_pending(eb_model *m);

/* End of test: checks left-over expectations. Returns mismatches found. */
int eb_model_finish(eb_model *m);

/* Mismatches and notes reported by the latest call, one per line, and its
 * length (0 when the latest call reported nothing) */
const char *eb_model_message(eb_model *m);
int eb_model_message_length(eb_model *m);

/* Counters */
#define EB_STAT_MISMATCHES 0
#define EB_STAT_EVENTS 1        /* events compared */
#define EB_STAT_EVENTS_OVERFLOW 2
#define EB_STAT_EVENTS_DATA_LOST 3
#define EB_STAT_ACCEPTS_LOST 4
#define EB_STAT_AMBIGUOUS 5     /* spots where the outcome depends on timing the spec leaves free */
#define EB_STAT_COMMITS 6
#define EB_STAT_ACCEPTS 7
#define EB_STAT_WRITES 8
#define EB_STAT_READS_CHECKED 9
#define EB_STAT_IDS 10          /* identifications in valid crossings */
#define EB_STAT_LANE_ERRORS 11
#define EB_STAT_PARITY_ERRORS 12
#define EB_STAT_SET_EVENTS 13     /* 13 to 15: events with records whose central crossing has set 1 to 3 */
#define EB_STAT_OBJECTS 16        /* trigger objects of valid frames */
#define EB_STAT_COMP_EVENTS 17    /* compressed events with records compared */
#define EB_STAT_COMP_RECORDS 18
#define EB_STAT_COMP_BITS 19      /* record bits of compressed events, padding left out */
#define EB_STAT_COMP_BEATS 20     /* record beats of compressed events */
#define EB_STAT_COMP_PLAIN_BEATS 21 /* record beats of the same events uncompressed */
#define EB_STAT_COMP_TIES 22      /* records with a window of 2 or more and a tie for the shortest */
#define EB_STAT_COMP_VERBATIM 23
int64_t eb_model_stat(eb_model *m, int which);

/* Timing unit state of the current edge */
int eb_model_phase(eb_model *m);
int eb_model_crossing(eb_model *m);
int64_t eb_model_seq(eb_model *m);      /* crossings since reset, -1 in reset */
int eb_model_synchronized(eb_model *m);
int eb_model_lane_state(eb_model *m, int lane); /* 0 unlocked, 1 check, 2 locked */
int eb_model_orbit_length(eb_model *m);  /* active, in crossings */
int64_t eb_model_t0(eb_model *m, int64_t seq); /* edge of phase 0 of a crossing, -1 unknown */
/* First edge on which a bunch-pattern access held by the hold-off, the copy-back or the clear
 * after reset may complete */
int64_t eb_model_pattern_free(eb_model *m);

/* Sticky error flag of global channel g */
int eb_model_channel_flag(eb_model *m, int channel);

/* Results for measurements: the result word of crossing seq and global
 * channel g (bits as in the result word), -1 when not yet known or gone */
int eb_model_result(eb_model *m, int64_t seq, int channel);
/* Sample word of crossing seq and global channel g, -1 when not yet known or gone */
int eb_model_sample(eb_model *m, int64_t seq, int channel);
/* Crossing number of crossing seq, and its frame validity (1 valid) */
int eb_model_crossing_of(eb_model *m, int64_t seq);
int eb_model_valid_of(eb_model *m, int64_t seq);
/* Train position (0 to 255), coefficient set (0 to 3) and settled flag of crossing seq, -1 when
 * not known */
int eb_model_position_of(eb_model *m, int64_t seq);
int eb_model_set_of(eb_model *m, int64_t seq);
int eb_model_settled_of(eb_model *m, int64_t seq);
/* Mode of crossing seq (1 oversampled), -1 when not known */
int eb_model_oversampled_of(eb_model *m, int64_t seq);
/* Trigger objects of crossing seq, known two crossings before its frame header, -1 when not yet
 * known or gone */
/* Jet element k of crossing seq as framed (0 to 4095) */
int eb_model_jet_element(eb_model *m, int64_t seq, int element);
/* Seed threshold in force for the objects of crossing seq */
int eb_model_seed_threshold_of(eb_model *m, int64_t seq);
/* Number of objects of column j of crossing seq */
int eb_model_object_count(eb_model *m, int64_t seq, int column);
/* Slot i of column j of crossing seq, packed as in eb_model_objects */
int eb_model_object_slot(eb_model *m, int64_t seq, int column, int slot);

/* Status registers and busy, checked once eb_model_status_enable turns them on.
 * eb_model_read_value gives the data of the read just reported by eb_model_read. PED_VALUE,
 * PED_AVERAGE, RATE and SPY_DATA are checked from it once the crossings around the read are
 * known, so a mismatch may come with a later call. eb_model_busy_seen gives busy as sampled on
 * the current edge (0, 1, or -1 for an unknown value). */
void eb_model_status_enable(eb_model *m, int reads, int busy);
void eb_model_read_value(eb_model *m, uint32_t seen);
void eb_model_busy_seen(eb_model *m, int busy);

#define EB_STATUS_PED_COMPARED 0
#define EB_STATUS_RATE_COMPARED 1
#define EB_STATUS_RATE_OPEN 2    /* RATE reads whose gates the model cannot settle */
#define EB_STATUS_SPY_COMPARED 3
#define EB_STATUS_SPY_FROZEN 4   /* SPY_DATA reads certain to see a frozen ring */
#define EB_STATUS_BUSY_HIGH 5    /* edges where busy must be high by the queue or level rule */
#define EB_STATUS_BUSY_LOW 6     /* edges where busy must be low */
#define EB_STATUS_READS_OPEN 7   /* reads never checked (cut by a reset or the end) */
int64_t eb_model_status_stat(eb_model *m, int which);

/* Bunch-position correction */
#define EB_TABLE_RESPONSE_MAX 32   /* cycles from a TABLE_DATA handshake to its response */

/* The B handshake of the write reported last happened on the current edge. Without it a
 * TABLE_DATA write is taken to land anywhere up to EB_TABLE_RESPONSE_MAX cycles after its
 * handshake. */
void eb_model_write_response(eb_model *m);

/* 1 when addr is TABLE_DATA, whose response the testbench times */
int eb_model_is_table_data(eb_model *m, uint32_t addr);

/* Table entry (g, x) as the model holds it now: 1 known (value set), 0 unknown, -1 no such entry */
int eb_model_table_entry(eb_model *m, int channel, int crossing, int *value);

/* Installed bit of global channel g as the latest boundary seen by the filter output left it */
int eb_model_installed(eb_model *m, int channel);

/* Installs finished and gates discarded since reset (the counters before any clear) */
void eb_model_learn_counts(eb_model *m, int64_t *installs, int64_t *discards);

/* LEARN_STATUS as the engine holds it now */
uint32_t eb_model_learn_status(eb_model *m);

/* Write the learning dump to path (NULL or "" stops it). Returns 0, or -1 when the file cannot be
 * opened. The environment variable EB_LEARN_DUMP starts it for a new model as well. */
int eb_model_learn_dump(eb_model *m, const char *path);

/* Compressed events. eb_model_event_options gives the option values (bit k for option k) of the
 * records of the latest event and eb_model_event_ties its records with a window of 2 or more
 * whose shortest length two or more options share, both 0 for an event sent uncompressed. */
int eb_model_event_options(eb_model *m);
int eb_model_event_ties(eb_model *m);

/* Write every compressed event, and the uncompressed event that the model expects for its accept
 * with a mask of the bits it fixes, to path (NULL or "" stops it). Returns 0, or -1 when the file
 * cannot be opened. The environment variable EB_COMP_DUMP starts it for a new model as well. */
int eb_model_comp_dump(eb_model *m, const char *path);

/* Record code. Words are the W sample words and the result word of one record. The code goes
 * into bits from bit 63 of bits[0] on (three words at most), and its length is returned. */
int eb_model_compress_record(int window, int zs, int channel, const uint16_t *words,
                             uint64_t *bits, int *option);
/* A whole event from one form to the other, header and trailer included. Return the beats
 * written to out, or -1 for an event that is already in that form, cannot be decoded or does
 * not fit. */
int eb_model_compress_event(const uint64_t *beats, int count, uint64_t *out, int capacity);
int eb_model_decompress_event(const uint64_t *beats, int count, uint64_t *out, int capacity);

/* Stand-alone pieces shared with the crosscheck script */
/* Five-tap filter over d[0..n-1] with zero history: sum[i] is the exact sum
 * for y[i-2] (window ending at d[i]) and y[i] the dropped and clipped value. */
void eb_model_fir(const int32_t *coef, int drop, const int32_t *d, int n, int64_t *sum,
                  int32_t *y);
uint16_t eb_model_crc16(const uint16_t *words, int n);
/* Time estimate from a = y'[n-1], b = y[n] and c = y'[n]: returns 1 when D = 2b - a - c > 0 and
 * sets t (-8 to 8), else returns 0 with t = 0. The timed conditions other than D > 0 are not
 * looked at. */
int eb_model_subtime(int32_t a, int32_t b, int32_t c, int *t);

/* Trigger objects of columns x 15 jet elements, elements[15j + r] the element of column j, row r.
 * count[j] gets the objects of column j, slots[8j + i] its slot i as (row << 17) |
 * (saturated << 16) | cluster ET, 0 from the count on. Returns the objects of every column. */
int eb_model_objects(int columns, const int *elements, int threshold, int *count, uint32_t *slots);

#ifdef __cplusplus
}
#endif

#endif
