/* Eyebright-PPR transaction-level reference model */
#include "eb_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_SLICES 16
#define MAX_CHANNELS 240
#define PHASES 15
#define CROSSING_RING 512
#define TIMING_RING 64
#define ALIGN_DEPTH 32
#define FRAME_RING 16
#define FRAME_WORDS 15
#define MAX_LANES (MAX_SLICES * 5 / 4)
#define NUM_STATS 32
#define MESSAGE_SIZE 16384

/* Trigger objects */
#define OBJECT_ROWS 15
#define OBJECT_SLOTS 8
#define OBJECT_ET_MAX 0xFFFFu
#define JET_MAX 4095
#define MAX_COLUMNS (MAX_SLICES / 4)
#define SEED_THRESHOLD_FIELDS 0x00000FFFu

/* Register map */
#define A_ID 0x0000
#define A_COMMIT 0x0004
#define A_STATUS 0x0008
#define A_STICKY 0x000C
#define A_IRQ_ENABLE 0x0010
#define A_COMMAND 0x0014
#define A_ORBIT_COUNT 0x0018
#define A_EVENT_NUMBER 0x001C
#define A_OVERFLOW_COUNT 0x0020
#define A_DATA_LOST_COUNT 0x0024
#define A_EVENT_COUNT 0x0028
#define A_LOST_COUNT 0x002C
#define A_GLOBAL_FIRST 0x0040
#define A_LEARN_CONFIG 0x0070
#define A_LEARN_STATUS 0x0074
#define A_INSTALL_COUNT 0x0078
#define A_DISCARD_COUNT 0x007C
#define A_TABLE_ADDR 0x0080
#define A_TABLE_DATA 0x0084
#define A_SET_LIMITS 0x0088
#define A_INPUT_MODE 0x008C
#define A_SEED_THRESHOLD 0x0090
#define A_LEARN_MASK 0x00A0
#define A_PATTERN 0x1000
#define A_RATE 0x3000
#define A_CHANNEL 0x4000
#define A_SET_COEF 0x8000

/* Coefficient sets: set 0 is the channel block, sets 1 to 3 sit in the set blocks */
#define SETS 4
#define SET_WORDS 3
#define SET_LIMITS_FIELDS 0x00FFFFFFu
#define POSITION_MAX 255
#define NO_BCR (INT64_MAX / 4)
#define PASS_EITHER 2

/* Busy after reset */
#define PIPELINE_CROSSINGS 128
#define BUSY_FALL 95    /* from T0 of the 128th counted crossing */
#define BUSY_FALL_UNKNOWN INT64_MAX

/* Oversampled mode: time word fields */
#define INPUT_MODE_FIELDS 0x00000001u
#define TIME_LIMIT 8
#define TIME_TIMED 5
#define TIME_FIELD 0x3FF
/* Format version of every event */
#define EB_EVENT_VERSION 0x04
#define HEADER1_MODE 30
#define HEADER1_COMPRESS 48

enum {
    G_ORBIT_LENGTH,
    G_VETO,
    G_SAT_CODE,
    G_DECISION_TABLE,
    G_READOUT,
    G_BUSY,
    G_TP_CONFIG,
    G_TP_REPEAT,
    G_RATE,
    G_SPY,
    G_PLAYBACK,
    NUM_GLOBALS
};

/* Spy and playback addresses: channel 14 or 15 steps to channel 0 of the next crossing */
static uint32_t memory_address_step(uint32_t address) {
    uint32_t crossing = (address >> 4) & 0x1F;
    uint32_t channel = address & 0xF;
    if (channel >= 14) return ((crossing + 1) & 0x1F) << 4;
    return (crossing << 4) | (channel + 1);
}

static const uint32_t global_fields[NUM_GLOBALS] = {
    0x00000FFF, 0x0000000F, 0x00003FFF, 0xFFFFFFFF, 0x00037F77, 0x001FFFFF,
    0x00FF0FFF, 0xFFFFFFFF, 0xFFFF03FF, 0x0000FF07, 0x00001F01,
};

/* Channel block words */
enum {
    W_ALIGN = 0,
    W_PED_CONFIG = 1,
    W_PED_LOAD = 2,
    W_PED_VALUE = 3,
    W_PED_AVERAGE = 4,
    W_COEF01 = 5,
    W_COEF23 = 6,
    W_COEF4 = 7,
    W_PEAK_THR = 8,
    W_SAT_THR = 9,
    W_RANGE_THR = 10,
    W_CAL = 11,
    W_NOISE_CUT = 12,
    W_ZS_THR = 13,
    W_BUNCH = 14,
    W_CH_STATUS = 15
};

static const uint32_t set_fields[SET_WORDS] = {0x03FF03FF, 0x03FF03FF, 0x000003FF};

static const uint32_t channel_fields[16] = {
    0x0000010F, 0x0001FF07, 0x00003FFF, 0, 0, 0x03FF03FF, 0x03FF03FF, 0x000F03FF,
    0x0000FFFF, 0x3FFF3FFF, 0xFFFFFFFF, 0x0FFFFFFF, 0x000003FF, 0x00003FFF, 0x00000001, 0,
};

enum { LANE_UNLOCKED = 0, LANE_CHECK = 1, LANE_LOCKED = 2 };

typedef struct {
    uint32_t global[NUM_GLOBALS];
    uint32_t channel[MAX_CHANNELS][16];
    uint32_t pattern[128];
    uint32_t set_limits;
    uint32_t input_mode;
    uint32_t seed_threshold;
    uint32_t set_coef[MAX_CHANNELS][SETS][SET_WORDS];
    uint8_t load_armed[MAX_CHANNELS];
    uint8_t install_armed[MAX_CHANNELS];
} config_t;

typedef struct {
    int64_t seq;
    uint16_t raw;
    uint8_t mask;
} slot_t;

typedef struct {
    int state;
    int skew;
    int have_skew;
    int64_t count;
    int64_t expect;
    uint32_t parity_errors;
    uint32_t marker_errors;
    int sticky;
    int64_t sticky_set;
    int64_t last_change;
    slot_t slot[ALIGN_DEPTH][PHASES];
} lane_t;

typedef struct {
    int64_t seq;
    int64_t t0;
    int crossing;
    int index;
    int empty;
    int commit;
    int test_pulse;
    int sync;
    int renumber;
    int pattern_commit;
    int position;
    int set;
    int settled;
    int sets_on;
    int oversampled;
    int processed;
    int resulted;
    int free_results;
    uint16_t raw[MAX_CHANNELS];
    uint8_t mask[MAX_CHANNELS];
    int32_t d[MAX_CHANNELS];
    uint8_t satsample[MAX_CHANNELS];
    uint8_t sat[MAX_CHANNELS];
    int32_t y[MAX_CHANNELS];
    uint8_t peak[MAX_CHANNELS];
    uint16_t sample[MAX_CHANNELS];
    uint16_t result[MAX_CHANNELS];
    uint16_t tower[MAX_CHANNELS];
    uint16_t jet[MAX_CHANNELS / 4];
    int seed_threshold;
    int object_count[MAX_COLUMNS];
    uint32_t object_slot[MAX_COLUMNS][OBJECT_SLOTS];
    int objects_known;
    uint8_t corr_on[MAX_CHANNELS];
    int16_t corr[MAX_CHANNELS];
    uint8_t y_free[MAX_CHANNELS];
    uint8_t result_free[MAX_CHANNELS];
} crossing_t;

typedef struct {
    int64_t start;
    int free;
    uint16_t word[MAX_LANES][FRAME_WORDS];
} frame_t;

enum { ACC_PENDING, ACC_QUEUED, ACC_OVERFLOW, ACC_LOST };

typedef struct {
    int64_t cycle;
    int64_t seq;
    int crossing;
    int index;
    uint32_t event;
    int ecr;
    int test_pulse;
    int window;
    int pre;
    int latency;
    int zs;
    int compress;
    int64_t central;
    int set;
    int oversampled;
    int data_lost_required;
    uint16_t *expect;
    uint8_t *pass;
    uint8_t *result_free;
    int any_free;
    int status;
    int run;
    int run_count;
    int stall_epoch;
    int64_t first_beat;
    int64_t last_beat;
} accept_t;

typedef struct {
    int64_t seq;
    int phase;
    int valid;
    int pattern_wait; /* from phase 8 of the last crossing of an orbit */
} timing_t;


struct eb_model {
    int slices;
    int channels;
    int tower_lanes;
    int jet_lanes;
    int object_lanes;

    int64_t cycle;
    int started;
    int in_reset;
    int reset_history;
    int ports_known;
    int ports_closed;

    /* timing unit */
    int phase;
    int crossing;
    int64_t seq;
    int synchronized;
    int sync_next;
    int force_zero;
    uint32_t orbit_count;
    uint32_t event_number;
    uint32_t ecr_count;
    uint32_t sticky;
    uint32_t irq_enable;
    int64_t irq_enable_change;
    int64_t sync_change;
    int64_t sticky_change;
    int64_t orbit_change;
    int64_t event_change;
    timing_t timing[TIMING_RING];

    /* configuration */
    config_t shadow;
    /* edge of the latest write of each global register and its value before that write */
    int64_t global_written[NUM_GLOBALS];
    uint32_t global_before[NUM_GLOBALS];
    config_t active;
    config_t previous;
    int64_t active_from;
    int commit_pending;
    int commit_skip;
    int64_t commit_request;
    int64_t commit_change;
    int64_t holdoff_from;
    int64_t pattern_from;

    /* test pulses */
    int tp_running;
    int tp_command;
    int tp_fires;
    int tp_count;
    int64_t tp_count_seq;
    uint32_t tp_last_orbit;
    uint32_t tp_wait;
    int64_t tp_accepts[64];
    int tp_accept_count;
    int64_t tp_fire_cycle;

    /* lanes and channels */
    lane_t lane[MAX_SLICES];
    uint8_t channel_flag[MAX_CHANNELS];
    int64_t channel_flag_set[MAX_CHANNELS];
    int64_t channel_unmask[MAX_CHANNELS];
    int64_t channel_change[MAX_CHANNELS];
    int64_t last_arrival[MAX_CHANNELS];
    int32_t pedestal[MAX_CHANNELS];
    int32_t average[MAX_CHANNELS];
    int sat_veto[MAX_CHANNELS];
    uint8_t sat_carry[MAX_CHANNELS];
    int final_veto[MAX_CHANNELS];
    uint16_t playback[MAX_SLICES][512];
    uint32_t playback_addr[MAX_SLICES];
    uint32_t spy_addr[MAX_SLICES];
    int64_t spy_addr_written[MAX_SLICES];
    int spy_addr_open[MAX_SLICES];

    crossing_t *ring;

    /* output lanes */
    frame_t frames[FRAME_RING];
    int frame_head;
    int frame_count;
    uint16_t lane_out[MAX_LANES];
    int sof_out;
    int lanes_defined;
    int64_t lanes_free_until;
    int64_t lanes_zero_until;

    /* readout */
    accept_t *accepts;
    int accept_count;
    int accept_capacity;
    int accept_head;
    int next_run;
    int lost_since_event;

    /* readout counters and sticky bits 2 to 4, known once every accept is resolved */
    uint32_t events_sent;
    uint32_t overflow_counted;
    uint32_t lost_counted;
    uint32_t data_lost_sent;
    int64_t counters_cleared;
    int readout_sticky[5];
    int readout_unknown[5];
    int64_t readout_sticky_cleared[5];
    int64_t readout_change;
    int stall;
    int stall_epoch;
    uint64_t *beats;
    int beat_count;
    int beat_capacity;
    int64_t beat_first;

    int clear_offset;
    int verbose;
    struct status_state *status;
    struct bunch_state *bunch;
    int renumber_next;

    /* crossing in which the first BCR after reset arrived (NO_BCR before it), and the channel
     * slots of that crossing that had their nominal cycle by then */
    int64_t first_bcr_seq;
    int first_bcr_slots;

    /* index of the 128th crossing counted since reset and the edge on which busy falls after
     * it, known from T0(128) on */
    int64_t busy_crossing;
    int64_t busy_fall;

    /* train position of the crossing started last, settled flag, pattern written since the
     * previous commit */
    int position;
    int settled;
    int pattern_written;

    /* compressed events: the latest one as decoded, and its uncompressed form as expected */
    int event_version;
    FILE *comp_dump;
    uint32_t comp_options;
    int comp_ties;
    int comp_dec_count;
    int comp_dec_channel[MAX_CHANNELS];
    int comp_dec_end[MAX_CHANNELS];
    uint16_t *comp_plain;
    uint8_t *comp_care;
    int comp_plain_halves;

    int64_t stat[NUM_STATS];
    char message[MESSAGE_SIZE];
    int message_length;
};

/* Status registers and busy, defined at the end of the file */
static struct status_state *status_new(void);
static void status_reset(eb_model *m);
static void status_cycle(eb_model *m);
static void status_read(eb_model *m, int kind, int index, int slice, uint64_t ar_cycle);
static void status_command(eb_model *m, uint32_t data);
static void status_beat(eb_model *m);
static void status_layout(eb_model *m, const accept_t *a);
static void status_event(eb_model *m);
static void status_finish(eb_model *m);
static void status_result_free(eb_model *m, int64_t seq, int channel);

/* Bunch-position correction, defined after the lanes */
static struct bunch_state *bunch_new(void);
static void bunch_reset(eb_model *m);
static void bunch_cycle(eb_model *m);
static void bunch_crossing_start(eb_model *m, crossing_t *r);
static void bunch_boundary(eb_model *m, int64_t seq);
static int32_t bunch_correct(eb_model *m, crossing_t *r, int channel, int64_t s);
static void bunch_learn(eb_model *m, int64_t seq, int channel, int64_t s, int taint);
static void bunch_result(eb_model *m, int64_t seq, int channel, int candidate, int veto);
static int bunch_irq(eb_model *m, int *level);

/* Messages */
static void say(eb_model *m, const char *format, ...) {
    va_list args;
    if (m->message_length >= MESSAGE_SIZE - 2) return;
    va_start(args, format);
    int n = vsnprintf(m->message + m->message_length, MESSAGE_SIZE - m->message_length - 1,
                      format, args);
    va_end(args);
    if (n < 0) return;
    m->message_length += n;
    if (m->message_length > MESSAGE_SIZE - 2) m->message_length = MESSAGE_SIZE - 2;
    m->message[m->message_length++] = '\n';
    m->message[m->message_length] = 0;
}

static void mismatch(eb_model *m, const char *format, ...) {
    char text[2048];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    m->stat[EB_STAT_MISMATCHES]++;
    say(m, "mismatch @%lld: %s", (long long)m->cycle, text);
}

static void ambiguous(eb_model *m, const char *format, ...) {
    char text[1024];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    m->stat[EB_STAT_AMBIGUOUS]++;
    say(m, "note @%lld: %s", (long long)m->cycle, text);
}

static void clear_message(eb_model *m) {
    m->message_length = 0;
    m->message[0] = 0;
}

/* Arithmetic helpers */
static int32_t sign_extend(uint32_t value, int bits) {
    uint32_t sign = 1u << (bits - 1);
    value &= (1u << bits) - 1;
    return (int32_t)(value ^ sign) - (int32_t)sign;
}

static int64_t shift_floor(int64_t value, int shift) {
    if (value >= 0) return value >> shift;
    return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static int parity_odd(uint32_t word) {
    word &= 0xFFFF;
    word ^= word >> 8;
    word ^= word >> 4;
    word ^= word >> 2;
    word ^= word >> 1;
    return word & 1;
}

uint16_t eb_model_crc16(const uint16_t *words, int n) {
    uint16_t crc = 0xFFFF;
    for (int i = 0; i < n; i++) {
        for (int b = 15; b >= 0; b--) {
            int in = (words[i] >> b) & 1;
            int top = (crc >> 15) & 1;
            crc = (uint16_t)(crc << 1);
            if (in ^ top) crc ^= 0x1021;
        }
    }
    return crc;
}

static int64_t fir_sum(const int32_t coef[5], int32_t d0, int32_t d1, int32_t d2, int32_t d3,
                       int32_t d4) {
    /* d0 is the newest sample d[n+2], d4 the oldest d[n-2] */
    return (int64_t)coef[0] * d0 + (int64_t)coef[1] * d1 + (int64_t)coef[2] * d2 +
           (int64_t)coef[3] * d3 + (int64_t)coef[4] * d4;
}

static int32_t fir_output(int64_t sum, int drop) {
    int64_t value = shift_floor(sum, drop);
    if (value < 0) value = 0;
    if (value > 65535) value = 65535;
    return (int32_t)value;
}

void eb_model_fir(const int32_t *coef, int drop, const int32_t *d, int n, int64_t *sum,
                  int32_t *y) {
    for (int i = 0; i < n; i++) {
        int32_t tap[5];
        for (int k = 0; k < 5; k++) tap[k] = (i - k >= 0) ? d[i - k] : 0;
        int64_t s = fir_sum(coef, tap[0], tap[1], tap[2], tap[3], tap[4]);
        if (sum) sum[i] = s;
        if (y) y[i] = fir_output(s, drop);
    }
}

/* Time estimate of the oversampled mode, from a = y'[n-1], b = y[n] and c = y'[n] */
int eb_model_subtime(int32_t a, int32_t b, int32_t c, int *t) {
    int64_t n = (int64_t)c - a;
    int64_t d = 2 * (int64_t)b - a - c;
    *t = 0;
    if (d <= 0) return 0;
    int64_t magnitude = (8 * (n < 0 ? -n : n) + d) / (2 * d);
    if (magnitude > TIME_LIMIT) magnitude = TIME_LIMIT;
    *t = (int)(n < 0 ? -magnitude : magnitude);
    return 1;
}

/* Trigger objects of a grid of jet elements */
static int grid_value(const int *elements, int columns, int j, int r) {
    if (j < 0 || j >= columns || r < 0 || r >= OBJECT_ROWS) return 0;
    return elements[OBJECT_ROWS * j + r];
}

static int is_seed(const int *elements, int columns, int j, int r, int threshold) {
    int v = grid_value(elements, columns, j, r);
    if (v <= 0 || v <= threshold) return 0;

    /* lower neighbours lose ties, higher neighbours win them */
    for (int dr = -1; dr <= 1; dr++)
        if (v <= grid_value(elements, columns, j - 1, r + dr)) return 0;
    if (v <= grid_value(elements, columns, j, r - 1)) return 0;
    if (v < grid_value(elements, columns, j, r + 1)) return 0;
    for (int dr = -1; dr <= 1; dr++)
        if (v < grid_value(elements, columns, j + 1, r + dr)) return 0;
    return 1;
}

int eb_model_objects(int columns, const int *elements, int threshold, int *count, uint32_t *slots) {
    int total = 0;
    for (int j = 0; j < columns; j++) {
        count[j] = 0;
        for (int i = 0; i < OBJECT_SLOTS; i++) slots[OBJECT_SLOTS * j + i] = 0;
        for (int r = 0; r < OBJECT_ROWS; r++) {
            if (!is_seed(elements, columns, j, r, threshold)) continue;
            uint32_t sum = 0;
            int saturated = 0;
            for (int dj = -1; dj <= 1; dj++) {
                for (int dr = -1; dr <= 1; dr++) {
                    int v = grid_value(elements, columns, j + dj, r + dr);
                    if (v == JET_MAX) saturated = 1;
                    sum += (uint32_t)v;
                }
            }
            if (saturated) sum = OBJECT_ET_MAX;
            if (count[j] < OBJECT_SLOTS)
                slots[OBJECT_SLOTS * j + count[j]] =
                    ((uint32_t)r << 17) | ((uint32_t)saturated << 16) | (sum & OBJECT_ET_MAX);
            count[j]++;
            total++;
        }
    }
    return total;
}

/* Every channel of an odd slice is the partner of the channel 15 below it */
static int is_partner(int g) {
    return (g / PHASES) & 1;
}

/* Configuration */
static void config_defaults(eb_model *m, config_t *c) {
    memset(c, 0, sizeof *c);
    c->global[G_ORBIT_LENGTH] = 3563;
    c->global[G_VETO] = 2;
    c->global[G_SAT_CODE] = 16383;
    c->global[G_DECISION_TABLE] = 0xCCF0F0F0u;
    c->global[G_READOUT] = 5 | (2 << 4) | (40 << 8);
    c->global[G_BUSY] = (uint32_t)(m->slices * 512 * 3 / 4) | (12u << 16);
    c->global[G_RATE] = 1 | (1u << 16);
    c->global[G_SPY] = 16u << 8;
    for (int g = 0; g < MAX_CHANNELS; g++) {
        c->channel[g][W_COEF23] = 1;
        c->channel[g][W_CAL] = 256u << 16;
        for (int k = 1; k < SETS; k++) c->set_coef[g][k][1] = 1;
    }
}

static const config_t *config_at(const eb_model *m, int64_t seq) {
    return seq >= m->active_from ? &m->active : &m->previous;
}

static int orbit_length(const config_t *c) {
    int value = (int)(c->global[G_ORBIT_LENGTH] & 0xFFF);
    if (value < 31) value = 31;
    return value + 1;
}

static void readout_settings(const config_t *c, int *window, int *pre, int *latency, int *zs,
                             int *compress) {
    uint32_t r = c->global[G_READOUT];
    int w = (int)(r & 7);
    int p = (int)((r >> 4) & 7);
    int l = (int)((r >> 8) & 0x7F);
    if (w == 0) w = 1;
    if (p > w - 1) p = w - 1;
    if (l < 16) l = 16;
    if (l > 80) l = 80;
    *window = w;
    *pre = p;
    *latency = l;
    *zs = (int)((r >> 16) & 1);
    *compress = (int)((r >> 17) & 1);
}

/* Crossing records */
static crossing_t *record(eb_model *m, int64_t seq) {
    return &m->ring[(uint64_t)seq & (CROSSING_RING - 1)];
}

static const crossing_t *record_if(const eb_model *m, int64_t seq) {
    const crossing_t *r = &m->ring[(uint64_t)seq & (CROSSING_RING - 1)];
    return r->seq == seq ? r : NULL;
}

/* Reset */
static void free_accepts(eb_model *m) {
    for (int i = 0; i < m->accept_count; i++) {
        free(m->accepts[i].expect);
        free(m->accepts[i].pass);
        free(m->accepts[i].result_free);
    }
    m->accept_count = 0;
    m->accept_head = 0;
}

static void reset_state(eb_model *m) {
    m->phase = 0;
    m->crossing = 0;
    m->seq = -1;
    m->synchronized = 0;
    m->sync_next = 0;
    m->force_zero = 0;
    m->orbit_count = 0;
    m->event_number = 0;
    m->ecr_count = 0;
    m->sticky = 0;
    m->irq_enable = 0;
    m->irq_enable_change = -1000000;
    m->sync_change = m->cycle;
    m->sticky_change = m->cycle;
    m->orbit_change = m->cycle;
    m->event_change = m->cycle;
    memset(m->timing, 0, sizeof m->timing);

    config_defaults(m, &m->shadow);
    config_defaults(m, &m->active);
    config_defaults(m, &m->previous);
    m->active_from = 0;
    m->commit_pending = 0;
    m->commit_skip = 0;
    m->commit_request = -1000000;
    m->commit_change = m->cycle;
    m->holdoff_from = -1000000;
    m->pattern_from = m->cycle + 1;

    m->tp_running = 0;
    m->tp_command = 0;
    m->tp_fires = 0;
    m->tp_count = 0;
    m->tp_accept_count = 0;
    m->tp_fire_cycle = -1;

    memset(m->lane, 0, sizeof m->lane);
    for (int s = 0; s < MAX_SLICES; s++) {
        for (int x = 0; x < ALIGN_DEPTH; x++)
            for (int c = 0; c < PHASES; c++) m->lane[s].slot[x][c].seq = -1000000;
        m->lane[s].last_change = m->cycle;
    }
    memset(m->channel_flag, 0, sizeof m->channel_flag);
    for (int g = 0; g < MAX_CHANNELS; g++) {
        m->channel_flag_set[g] = -1000000;
        m->channel_unmask[g] = 0;
        m->channel_change[g] = m->cycle;
        m->last_arrival[g] = -1000000;
    }
    memset(m->pedestal, 0, sizeof m->pedestal);
    memset(m->average, 0, sizeof m->average);
    memset(m->sat_veto, 0, sizeof m->sat_veto);
    memset(m->sat_carry, 0, sizeof m->sat_carry);
    memset(m->final_veto, 0, sizeof m->final_veto);
    memset(m->playback_addr, 0, sizeof m->playback_addr);
    memset(m->spy_addr, 0, sizeof m->spy_addr);
    memset(m->spy_addr_open, 0, sizeof m->spy_addr_open);
    for (int s = 0; s < MAX_SLICES; s++) m->spy_addr_written[s] = -1000000;

    memset(m->ring, 0, sizeof(crossing_t) * CROSSING_RING);
    for (int i = 0; i < CROSSING_RING; i++) m->ring[i].seq = -1000000;
    for (int i = 1; i <= 8; i++) {
        crossing_t *r = record(m, -i);
        memset(r, 0, sizeof *r);
        r->seq = -i;
        r->t0 = -1;
        r->processed = 1;
        r->resulted = 1;
    }

    m->frame_head = 0;
    m->frame_count = 0;
    m->lanes_free_until = 0;
    m->lanes_zero_until = 0;

    free_accepts(m);
    m->next_run = 0;
    m->lost_since_event = 0;
    m->events_sent = 0;
    m->overflow_counted = 0;
    m->lost_counted = 0;
    m->data_lost_sent = 0;
    m->counters_cleared = -1000000;
    memset(m->readout_sticky, 0, sizeof m->readout_sticky);
    memset(m->readout_unknown, 0, sizeof m->readout_unknown);
    for (int b = 0; b < 5; b++) m->readout_sticky_cleared[b] = -1000000;
    m->readout_change = m->cycle;
    m->beat_count = 0;
    m->renumber_next = 0;
    m->first_bcr_seq = NO_BCR;
    m->first_bcr_slots = PHASES;
    m->busy_crossing = -1;
    m->busy_fall = BUSY_FALL_UNKNOWN;
    m->position = 0;
    m->settled = 0;
    m->pattern_written = 0;
    bunch_reset(m);
    status_reset(m);
}

/* Output frames */
typedef struct {
    uint16_t *word;
    int position;
} packer_t;

static void pack_bits(packer_t *p, uint32_t value, int bits) {
    for (int b = bits - 1; b >= 0; b--) {
        int bit = (value >> b) & 1;
        int word = 1 + (207 - p->position) / 16;
        int offset = 15 - (207 - p->position) % 16;
        if (bit) p->word[word] |= (uint16_t)(1u << offset);
        p->position--;
    }
}

static void schedule_frame(eb_model *m, int64_t start, uint16_t words[][FRAME_WORDS], int free) {
    if (m->frame_count == FRAME_RING) {
        m->frame_head = (m->frame_head + 1) % FRAME_RING;
        m->frame_count--;
    }
    frame_t *f = &m->frames[(m->frame_head + m->frame_count) % FRAME_RING];
    f->start = start;
    f->free = free;
    memcpy(f->word, words, sizeof f->word);
    m->frame_count++;
}

static void not_valid_frame(eb_model *m, uint16_t words[][FRAME_WORDS]) {
    memset(words, 0, sizeof(uint16_t) * MAX_LANES * FRAME_WORDS);
    for (int lane = 0; lane < m->tower_lanes + m->jet_lanes + m->object_lanes; lane++) {
        words[lane][0] = 0x0008;
        words[lane][14] = eb_model_crc16(words[lane], 14);
    }
}

static void build_frame(eb_model *m, crossing_t *r, uint16_t words[][FRAME_WORDS]) {
    int jets = m->channels / 4;
    uint32_t jet[MAX_CHANNELS / 4];
    uint32_t total = 0;
    int total_saturated = 0;
    uint16_t header = (uint16_t)(((r->crossing & 0xFFF) << 4) | ((!r->sync) << 3) |
                                 (r->test_pulse << 2) | (r->empty << 1) | r->commit);

    memset(words, 0, sizeof(uint16_t) * MAX_LANES * FRAME_WORDS);

    for (int k = 0; k < jets; k++) {
        uint32_t sum = 0;
        int saturated = 0;
        for (int i = 0; i < 4; i++) {
            int g = 4 * k + i;
            uint16_t tower = (r->oversampled && is_partner(g)) ? 0 : r->tower[g];
            sum += tower;
            if (tower == 1023) saturated = 1;
        }
        jet[k] = saturated ? 4095 : sum;
        if (jet[k] == 4095) total_saturated = 1;
        total += jet[k];
    }
    total = total_saturated ? 0xFFFFFF : (total & 0xFFFFFF);

    /* objects with the threshold in force for the crossing */
    {
        int elements[MAX_CHANNELS / 4];
        uint32_t slots[MAX_COLUMNS * OBJECT_SLOTS];
        for (int k = 0; k < jets; k++) {
            r->jet[k] = (uint16_t)jet[k];
            elements[k] = (int)jet[k];
        }
        r->seed_threshold = (int)(config_at(m, r->seq)->seed_threshold & SEED_THRESHOLD_FIELDS);
        eb_model_objects(m->object_lanes, elements, r->seed_threshold, r->object_count, slots);
        for (int j = 0; j < m->object_lanes; j++)
            for (int i = 0; i < OBJECT_SLOTS; i++) r->object_slot[j][i] = slots[OBJECT_SLOTS * j + i];
        r->objects_known = 1;
        if (r->sync)
            for (int j = 0; j < m->object_lanes; j++) m->stat[EB_STAT_OBJECTS] += r->object_count[j];
    }

    for (int t = 0; t < m->tower_lanes; t++) {
        packer_t p = {words[t], 207};
        int any_mid = 0, any_sat = 0, any_id = 0;
        words[t][0] = header;
        if (r->sync) {
            for (int i = 0; i < 20; i++) {
                int g = 20 * t + i;
                uint16_t result = r->result[g];
                pack_bits(&p, r->tower[g], 10);
                if ((result >> 14) & 1) any_mid = 1;
                if (((result >> 10) & 1) && ((result >> 13) & 1)) any_sat = 1;
                if ((result >> 10) & 1) any_id = 1;
            }
            pack_bits(&p, (uint32_t)((any_mid << 7) | (any_sat << 6) | (any_id << 5) |
                                     (r->oversampled << 4)),
                      8);
        }
        words[t][14] = eb_model_crc16(words[t], 14);
    }

    for (int j = 0; j < m->jet_lanes; j++) {
        int lane = m->tower_lanes + j;
        packer_t p = {words[lane], 207};
        int any_mid = 0, any_jet_saturated = 0;
        words[lane][0] = header;
        if (r->sync) {
            for (int e = 0; e < 15; e++) {
                pack_bits(&p, jet[15 * j + e], 12);
                if (jet[15 * j + e] == 4095) any_jet_saturated = 1;
            }
            for (int g = 60 * j; g < 60 * j + 60; g++)
                if ((r->result[g] >> 14) & 1) any_mid = 1;
            pack_bits(&p, total, 24);
            pack_bits(&p, (uint32_t)((any_mid << 3) | (any_jet_saturated << 2) |
                                     ((total == 0xFFFFFF) << 1)),
                      4);
        }
        words[lane][14] = eb_model_crc16(words[lane], 14);
    }

    for (int j = 0; j < m->object_lanes; j++) {
        int lane = m->tower_lanes + m->jet_lanes + j;
        packer_t p = {words[lane], 207};
        int any_mid = 0, any_object_saturated = 0;
        words[lane][0] = header;
        if (r->sync) {
            pack_bits(&p, (uint32_t)r->object_count[j], 4);
            for (int i = 0; i < OBJECT_SLOTS; i++) {
                pack_bits(&p, r->object_slot[j][i], 21);
                if (i < r->object_count[j] && ((r->object_slot[j][i] >> 16) & 1))
                    any_object_saturated = 1;
            }
            for (int g = 60 * j; g < 60 * j + 60; g++)
                if ((r->result[g] >> 14) & 1) any_mid = 1;
            pack_bits(&p, 0, 32);
            pack_bits(&p, (uint32_t)((any_mid << 3) | (any_object_saturated << 2) |
                                     (r->oversampled << 1)),
                      4);
        }
        words[lane][14] = eb_model_crc16(words[lane], 14);
    }
}

/* First BCR after reset. A channel whose nominal cycle in the crossing of that BCR comes after
 * it has no sample there, and its own history goes from the crossing before straight to the
 * one after. */
static int no_sample(const eb_model *m, int64_t seq, int g) {
    return seq == m->first_bcr_seq && g % PHASES >= m->first_bcr_slots;
}

/* Crossing `back` steps before seq in the history of channel g */
static int64_t history(const eb_model *m, int64_t seq, int back, int g) {
    int64_t x = seq - back;
    if (seq > m->first_bcr_seq && x <= m->first_bcr_seq && g % PHASES >= m->first_bcr_slots) x--;
    return x;
}

/* Time word of partner g in oversampled crossing n, formed after the primary's result of n.
 * h[i] is the partner's own crossing i steps back from n + 3. */
static void partner_result(eb_model *m, crossing_t *rn, const crossing_t *const *h, int g, int mid,
                           int final_veto) {
    int primary = g - PHASES;
    uint16_t primary_result = rn->result[primary];
    int candidate = ((primary_result >> 10) & 1) && !mid;
    int id = 0;

    /* the primary's identification and the y values the estimate reads decide the word */
    rn->result_free[g] =
        (uint8_t)(h[4]->y_free[g] | rn->y_free[g] | rn->y_free[primary] | rn->result_free[primary]);
    bunch_result(m, rn->seq, g, candidate, final_veto);
    if (m->final_veto[g] == 0 && candidate) {
        id = 1;
        m->final_veto[g] = final_veto;
    } else if (m->final_veto[g] > 0) {
        m->final_veto[g]--;
    }

    int32_t a = h[4]->y[g], b = rn->y[primary], c = rn->y[g];
    int late_saturated = 0;
    for (int i = 1; i < 7; i++) late_saturated |= h[i]->satsample[g];
    int clipped = a == 0 || a == 65535 || b == 0 || b == 65535 || c == 0 || c == 65535;
    int same_set = h[4]->set == rn->set;
    int same_corr = h[4]->corr_on[g] == rn->corr_on[primary] && rn->corr_on[primary] == rn->corr_on[g];
    int t = 0;
    int timed = id && !((primary_result >> 13) & 1) && !late_saturated && !clipped && same_set &&
                same_corr && eb_model_subtime(a, b, c, &t);
    if (!timed) t = 0;

    uint16_t word = (uint16_t)(((uint32_t)t & 0x1F) | (timed << TIME_TIMED) | (id << 10) |
                               (mid << 14));
    rn->peak[g] = 0;
    rn->result[g] = word;
    rn->tower[g] = word & TIME_FIELD;
    if (id && rn->sync) m->stat[EB_STAT_IDS]++;
}

/* Slice processing of crossing seq, run at the start of crossing seq + 2. A channel without a
 * sample in seq takes no step of any stage, so each stage works on the channel's own history. */
static void process_crossing(eb_model *m, int64_t seq) {
    crossing_t *r = record(m, seq);
    crossing_t *r2 = record(m, seq - 2);
    crossing_t *r3 = record(m, seq - 3);
    const config_t *c0 = config_at(m, seq);
    int playback = (int)(c0->global[G_PLAYBACK] & 1);
    int playback_length = (int)((c0->global[G_PLAYBACK] >> 8) & 31) + 1;
    uint32_t sat_code = c0->global[G_SAT_CODE] & 0x3FFF;
    int veto = (int)(c0->global[G_VETO] & 15);
    int load_now = (seq == m->active_from) && seq >= 0;
    int startup_mask = seq <= m->first_bcr_seq + 2;

    /* aligned word, pedestal, sample word, saturation starts */
    for (int g = 0; g < m->channels; g++) {
        int s = g / PHASES, c = g % PHASES;
        const uint32_t *cw = c0->channel[g];
        int delay = (int)(cw[W_ALIGN] & 15);
        int software_mask = (int)((cw[W_ALIGN] >> 8) & 1);
        uint16_t raw = 0;
        int mask = 1;

        if (playback) {
            uint16_t word = m->playback[s][((r->crossing % playback_length) << 4) | c];
            raw = word & 0x3FFF;
            mask = (word >> 14) & 1;
        } else {
            int64_t source = seq - delay;
            const slot_t *slot = &m->lane[s].slot[(uint64_t)source & (ALIGN_DEPTH - 1)][c];
            if (source >= 0 && slot->seq == source) {
                raw = slot->raw;
                mask = slot->mask;
            }
        }
        if (software_mask || startup_mask) mask = 1;

        if (load_now && c0->load_armed[g]) {
            m->pedestal[g] = (int32_t)(cw[W_PED_LOAD] & 0x3FFF);
            m->average[g] = m->pedestal[g] * 256;
        }
        r->raw[g] = raw;
        r->mask[g] = (uint8_t)mask;
        r->d[g] = mask ? 0 : (int32_t)raw - m->pedestal[g];
        if (no_sample(m, seq, g)) {
            r->mask[g] = 1;
            r->d[g] = 0;
            continue;
        }

        uint32_t ped = cw[W_PED_CONFIG];
        if (((ped >> 16) & 1) && r->empty && !mask) {
            int k = (int)(ped & 7);
            int32_t band = (int32_t)((ped >> 8) & 0xFF);
            int64_t a = m->average[g];
            a = a + shift_floor((int64_t)256 * raw - a, k);
            m->average[g] = (int32_t)a;
            if (a - 256 * (int64_t)m->pedestal[g] > 256 * (int64_t)band)
                m->pedestal[g]++;
            else if (a - 256 * (int64_t)m->pedestal[g] < -256 * (int64_t)band)
                m->pedestal[g]--;
        }

        uint32_t zs_threshold = cw[W_ZS_THR] & 0x3FFF;
        r->sample[g] = (uint16_t)(raw | (mask << 14) | ((raw >= zs_threshold) << 15));

        const crossing_t *p1 = record(m, history(m, seq, 1, g));
        const crossing_t *p2 = record(m, history(m, seq, 2, g));
        r->satsample[g] = (uint8_t)(!mask && raw >= sat_code);
        int sat_now = m->sat_carry[g];
        m->sat_carry[g] = 0;
        if (r->satsample[g] && !p1->satsample[g] && m->sat_veto[g] == 0) {
            int32_t low = (int32_t)(cw[W_SAT_THR] & 0x3FFF);
            int32_t high = (int32_t)((cw[W_SAT_THR] >> 16) & 0x3FFF);
            if (p1->d[g] > high && p2->d[g] > low)
                sat_now = 1;
            else
                m->sat_carry[g] = 1;
            m->sat_veto[g] = veto;
        } else if (m->sat_veto[g] > 0) {
            m->sat_veto[g]--;
        }
        r->sat[g] = (uint8_t)sat_now;
    }
    r->processed = 1;

    /* filter output two steps back, with the values in force at seq and the set of its own
     * crossing */
    if (seq - 2 >= 0 && r2->seq == seq - 2 && r2->crossing == 0) bunch_boundary(m, seq - 2);
    for (int g = 0; g < m->channels; g++) {
        if (no_sample(m, seq, g)) continue;
        const crossing_t *h[5];
        for (int i = 0; i < 5; i++) h[i] = record(m, history(m, seq, i, g));
        int64_t n = history(m, seq, 2, g);
        crossing_t *rn = record(m, n);
        const uint32_t *cw = c0->channel[g];
        int k = rn->set;
        const uint32_t *set = c0->set_coef[g][k];
        uint32_t w01 = k ? set[0] : cw[W_COEF01];
        uint32_t w23 = k ? set[1] : cw[W_COEF23];
        uint32_t w4 = k ? set[2] : cw[W_COEF4];
        int32_t coef[5] = {
            sign_extend(w01, 10), sign_extend(w01 >> 16, 10), sign_extend(w23, 10),
            sign_extend(w23 >> 16, 10), sign_extend(w4, 10),
        };
        int drop = (int)((cw[W_COEF4] >> 16) & 15);
        int64_t sum = fir_sum(coef, h[0]->d[g], h[1]->d[g], h[2]->d[g], h[3]->d[g], h[4]->d[g]);
        int64_t shifted = shift_floor(sum, drop);
        rn->y[g] = bunch_correct(m, rn, g, shifted);
        if (n >= 0) {
            int taint = 0;
            for (int i = 0; i < 5; i++) {
                int64_t x = history(m, seq, i, g);
                taint |= h[i]->mask[g] | h[i]->test_pulse;
                if (x >= 0) taint |= (int)(config_at(m, x)->global[G_PLAYBACK] & 1);
            }
            bunch_learn(m, n, g, shifted, taint);
        }
    }

    /* peak three steps back, with the threshold in force at the step after it */
    if (seq - 3 < 0) return;
    for (int g = 0; g < m->channels; g++) {
        if (no_sample(m, seq, g)) continue;
        const crossing_t *h[7];
        for (int i = 0; i < 7; i++) h[i] = record(m, history(m, seq, i, g));
        int64_t n = history(m, seq, 3, g);
        crossing_t *rn = record(m, n);
        const config_t *cp = config_at(m, history(m, seq, 2, g));
        const config_t *cd = config_at(m, n);
        uint32_t table = cd->global[G_DECISION_TABLE];
        int final_veto = (int)(cd->global[G_VETO] & 15);

        int32_t y = rn->y[g];
        uint32_t threshold = cp->channel[g][W_PEAK_THR] & 0xFFFF;
        int peak = (y > h[4]->y[g]) && (y >= h[2]->y[g]) && ((uint32_t)y >= threshold);
        int mid = 0, satpulse = 0;
        for (int i = 0; i < 7; i++) mid |= h[i]->mask[g];
        for (int i = 1; i < 6; i++) satpulse |= h[i]->satsample[g];
        const uint32_t *cw = cd->channel[g];
        uint32_t mid_threshold = cw[W_RANGE_THR] & 0xFFFF;
        uint32_t high_threshold = (cw[W_RANGE_THR] >> 16) & 0xFFFF;
        int range = satpulse                           ? 3
                    : ((uint32_t)y >= high_threshold) ? 2
                    : ((uint32_t)y >= mid_threshold)  ? 1
                                                      : 0;
        int index = (range << 3) | (peak << 2) | (rn->sat[g] << 1) | h[2]->sat[g];
        int candidate = (int)((table >> index) & 1) && !mid;
        int id = 0;
        rn->result_free[g] = (uint8_t)(h[4]->y_free[g] | rn->y_free[g] | h[2]->y_free[g]);
        if (rn->oversampled && is_partner(g)) {
            partner_result(m, rn, h, g, mid, final_veto);
            continue;
        }
        bunch_result(m, n, g, candidate, final_veto);
        if (m->final_veto[g] == 0 && candidate) {
            id = 1;
            m->final_veto[g] = final_veto;
        } else if (m->final_veto[g] > 0) {
            m->final_veto[g]--;
        }

        int32_t offset = (int32_t)(cw[W_CAL] & 0xFFFF);
        int32_t slope = (int32_t)((cw[W_CAL] >> 16) & 0xFFF);
        int64_t e = shift_floor((int64_t)(y - offset) * slope, 8);
        if (e < 0) e = 0;
        if (e > 1023) e = 1023;
        if (e < (int64_t)(cw[W_NOISE_CUT] & 0x3FF)) e = 0;
        int et = mid ? 0 : (id && satpulse) ? 1023 : (int)e;

        rn->peak[g] = (uint8_t)peak;
        rn->result[g] = (uint16_t)(et | (id << 10) | (peak << 11) | (rn->sat[g] << 12) |
                                   (satpulse << 13) | (mid << 14));
        rn->tower[g] = (uint16_t)(id ? et : 0);
        if (id && rn->sync) m->stat[EB_STAT_IDS]++;
    }
    r3->resulted = 1;

    /* a channel that skipped the first BCR's crossing forms the results of the three crossings
     * before it one call late, but those frames are not valid */
    uint16_t words[MAX_LANES][FRAME_WORDS];
    build_frame(m, r3, words);
    schedule_frame(m, r3->t0 + 105, words, r3->free_results);
}

/* Accepts */
static accept_t *new_accept(eb_model *m) {
    if (m->accept_count == m->accept_capacity) {
        m->accept_capacity = m->accept_capacity ? 2 * m->accept_capacity : 256;
        m->accepts = (accept_t *)realloc(m->accepts, sizeof(accept_t) * (size_t)m->accept_capacity);
    }
    accept_t *a = &m->accepts[m->accept_count++];
    memset(a, 0, sizeof *a);
    return a;
}

static void take_accept(eb_model *m, int test_pulse) {
    accept_t *a = new_accept(m);
    const config_t *c = config_at(m, m->seq);
    a->cycle = m->cycle;
    a->seq = m->seq;
    a->crossing = m->crossing;
    a->index = (int)(m->seq & 0xFFF);
    a->event = m->event_number;
    a->ecr = (int)m->ecr_count;
    a->test_pulse = test_pulse;
    readout_settings(c, &a->window, &a->pre, &a->latency, &a->zs, &a->compress);
    a->central = m->seq - a->latency;
    {
        const crossing_t *central = record_if(m, a->central);
        a->set = central ? central->set : 0;
        a->oversampled = central ? central->oversampled : 0;
    }
    a->status = ACC_PENDING;
    a->run = -1;
    a->stall_epoch = m->stall ? m->stall_epoch : 0;
    a->first_beat = a->last_beat = -1;
    m->event_number = (m->event_number + 1) & 0xFFFFFF;
    m->event_change = m->cycle;
    m->stat[EB_STAT_ACCEPTS]++;

    int64_t oldest = a->central - a->pre;
    a->data_lost_required = oldest < 0;
    if (a->data_lost_required) return;

    int per = a->window + 1;
    a->expect = (uint16_t *)calloc((size_t)(m->channels * per), sizeof(uint16_t));
    a->pass = (uint8_t *)calloc((size_t)m->channels, 1);
    a->result_free = (uint8_t *)calloc((size_t)m->channels, 1);
    const crossing_t *central = record_if(m, a->central);
    for (int g = 0; g < m->channels; g++) {
        int above = 0, open = 0;
        for (int i = 0; i < a->window; i++) {
            const crossing_t *row = record_if(m, oldest + i);
            uint16_t sample = row ? row->sample[g] : 0;
            a->expect[g * per + i] = sample;
            if (no_sample(m, oldest + i, g))
                open = 1;
            else if (sample & 0x8000)
                above = 1;
        }
        uint16_t result = central ? central->result[g] : 0;
        a->expect[g * per + a->window] = result;
        if (no_sample(m, a->central, g))
            open = 1;
        else if ((result >> 10) & 1)
            above = 1;
        a->pass[g] = (uint8_t)(above ? 1 : open ? PASS_EITHER : 0);
        if (central && central->result_free[g]) {
            a->result_free[g] = 1;
            a->any_free = 1;
        }
    }
}

/* Test pulses */

/* The count of a sequence is that of the crossing whose start follows the arming request, so a
 * request in the last cycle of a crossing takes a count committed at the next one. That commit
 * is decided only at the crossing start, so the count is read there. */
static void tp_arm(eb_model *m) {
    if (m->tp_running) return;
    m->tp_running = 1;
    m->tp_fires = 0;
    m->tp_count = 0;
    m->tp_count_seq = (m->phase == PHASES - 1 || m->force_zero) ? m->seq + 1 : m->seq;
}

static void tp_latch_count(eb_model *m) {
    if (!m->tp_running || m->tp_count > 0 || m->seq < m->tp_count_seq) return;
    int count = (int)(config_at(m, m->tp_count_seq)->global[G_TP_REPEAT] & 0xFFFF);
    m->tp_count = count == 0 ? 1 : count;
}

static void tp_crossing_start(eb_model *m, crossing_t *r) {
    const config_t *c = config_at(m, m->seq);
    uint32_t tp_config = c->global[G_TP_CONFIG];
    int target = (int)(tp_config & 0xFFF);
    int delay = (int)((tp_config >> 16) & 0xFF);
    int spacing = (int)((c->global[G_TP_REPEAT] >> 16) & 0xFFFF);
    if (spacing == 0) spacing = 1;

    /* each pulse sets the wait to the next one from the spacing at its own crossing; waiting
     * for at least that many orbit starts lets a pulse whose orbit was cut short fire later */
    tp_latch_count(m);
    if (m->tp_running && m->tp_fires < m->tp_count && m->crossing == target &&
        (m->tp_fires == 0 || ((m->orbit_count - m->tp_last_orbit) & 0xFFFFFF) >= m->tp_wait)) {
        m->tp_fire_cycle = m->cycle;
        r->test_pulse = 1;
        if (m->tp_accept_count < 64) m->tp_accepts[m->tp_accept_count++] = m->seq + delay;
        m->tp_fires++;
        m->tp_last_orbit = m->orbit_count;
        m->tp_wait = (uint32_t)spacing;
    }
}

static void tp_internal_accepts(eb_model *m) {
    if (m->phase == 0) {
        int kept = 0;
        for (int i = 0; i < m->tp_accept_count; i++) {
            if (m->tp_accepts[i] == m->seq)
                take_accept(m, 1);
            else
                m->tp_accepts[kept++] = m->tp_accepts[i];
        }
        m->tp_accept_count = kept;
    }
    tp_latch_count(m);
    if (m->tp_running && m->tp_count > 0 && m->tp_fires >= m->tp_count && m->tp_accept_count == 0)
        m->tp_running = 0;
}

/* Commit at an orbit boundary */
static void try_commit(eb_model *m, crossing_t *r) {
    if (!m->commit_pending) return;
    if (m->commit_skip) {
        m->commit_skip = 0;
        return;
    }
    int64_t free_from = m->pattern_from + 256;
    if (m->cycle < free_from) return;
    if (m->cycle < free_from + 64)
        ambiguous(m, "commit at crossing 0 only %lld cycles after the bunch-pattern clear or copy "
                     "started; the model commits",
                  (long long)(m->cycle - m->pattern_from));
    m->previous = m->active;
    m->active = m->shadow;
    m->active_from = m->seq;
    r->pattern_commit = m->pattern_written;
    m->pattern_written = 0;
    memset(m->shadow.load_armed, 0, sizeof m->shadow.load_armed);
    memset(m->shadow.install_armed, 0, sizeof m->shadow.install_armed);
    m->commit_pending = 0;
    m->commit_change = m->cycle;
    m->holdoff_from = m->cycle;
    m->pattern_from = m->cycle;
    r->commit = 1;
    m->stat[EB_STAT_COMMITS]++;
    if (m->verbose) say(m, "note @%lld: commit at crossing %lld", (long long)m->cycle,
                        (long long)m->seq);
}

/* Set of a train position under the limits */
static int set_of_position(uint32_t limits, int position) {
    if (position < 1) return 0;
    for (int k = 1; k < SETS; k++)
        if (position <= (int)((limits >> (8 * (k - 1))) & 0xFF)) return k;
    return 0;
}

/* Train position, set and settled flag of the crossing just started */
static void crossing_sets(eb_model *m, crossing_t *r, const config_t *c) {
    int disruption = r->seq == 0 || r->renumber;
    if (r->commit && (orbit_length(&m->previous) != orbit_length(&m->active) || r->pattern_commit))
        disruption = 1;
    r->settled = !disruption && (m->settled || m->position == 0 || m->position == POSITION_MAX);
    r->position = r->empty ? 0 : m->position < POSITION_MAX ? m->position + 1 : POSITION_MAX;
    r->sets_on = (c->set_limits & SET_LIMITS_FIELDS) != 0;
    r->set = set_of_position(c->set_limits, r->position);
    m->settled = r->settled;
    m->position = r->position;
}

/* The crossing that the first BCR cuts short never writes the result word of channel 14, so
 * it does not count toward the crossings that hold busy after reset. A first BCR in phase 14
 * cuts nothing short. */
static void busy_after_reset(eb_model *m) {
    int64_t n = PIPELINE_CROSSINGS - 1;
    if (m->first_bcr_seq <= n && m->first_bcr_slots < PHASES) n++;
    const crossing_t *r = record_if(m, n);
    m->busy_crossing = n;
    m->busy_fall = r->t0 + BUSY_FALL;
}

static void start_crossing(eb_model *m) {
    crossing_t *r = record(m, m->seq);
    memset(r, 0, sizeof *r);
    r->seq = m->seq;
    r->t0 = m->cycle;
    r->crossing = m->crossing;
    r->index = (int)(m->seq & 0xFFF);
    r->sync = m->synchronized;
    r->renumber = m->renumber_next;
    m->renumber_next = 0;

    if (m->crossing == 0) {
        if (m->seq > 0) {
            m->orbit_count = (m->orbit_count + 1) & 0xFFFFFF;
            m->orbit_change = m->cycle;
        }
        try_commit(m, r);
    }
    {
        const config_t *c = config_at(m, m->seq);
        r->empty = (int)((c->pattern[(m->crossing >> 5) & 127] >> (m->crossing & 31)) & 1);
        r->oversampled = (int)(c->input_mode & 1);
        crossing_sets(m, r, c);
    }
    tp_crossing_start(m, r);
    bunch_crossing_start(m, r);
    if (m->seq >= 2) process_crossing(m, m->seq - 2);
}

/* Input lanes */
static void lane_word(eb_model *m, int s, uint32_t word) {
    lane_t *lane = &m->lane[s];
    int marker = (word >> 14) & 1;
    int parity_error = parity_odd(word);
    int before = lane->state;

    if (m->synchronized) {
        int error = 0;
        if (marker) {
            if (m->crossing != 0) {
                error = 1;
            } else if (lane->state == LANE_UNLOCKED) {
                lane->state = LANE_CHECK;
                lane->skew = m->phase;
                lane->have_skew = 1;
                lane->count = 0;
                lane->expect = (int64_t)PHASES * orbit_length(config_at(m, m->seq));
            } else if (lane->count + 1 == lane->expect) {
                lane->state = LANE_LOCKED;
                lane->count = 0;
                lane->expect = (int64_t)PHASES * orbit_length(config_at(m, m->seq));
            } else {
                error = 1;
            }
        } else if (lane->state != LANE_UNLOCKED) {
            lane->count++;
            if (lane->count == lane->expect) error = 1;
        }
        if (error) {
            lane->state = LANE_UNLOCKED;
            lane->sticky = 1;
            lane->sticky_set = m->cycle;
            if (lane->marker_errors < 0xFFFF) lane->marker_errors++;
            m->stat[EB_STAT_LANE_ERRORS]++;
        }
    }
    if (lane->state != before) lane->last_change = m->cycle;

    /* the word's nominal crossing and channel */
    int skew = lane->have_skew ? lane->skew : 0;
    const timing_t *nominal = &m->timing[(uint64_t)(m->cycle - skew) & (TIMING_RING - 1)];
    if (!nominal->valid) return;
    int c = nominal->phase;
    int g = s * PHASES + c;
    int locked = lane->state == LANE_LOCKED;

    if (locked && parity_error) {
        m->channel_flag[g] = 1;
        m->channel_flag_set[g] = m->cycle;
        m->channel_change[g] = m->cycle;
        if (lane->parity_errors < 0xFFFF) lane->parity_errors++;
        m->stat[EB_STAT_PARITY_ERRORS]++;
    }
    int mask = !locked || parity_error || m->channel_flag[g] || m->cycle < m->channel_unmask[g];
    slot_t *slot = &lane->slot[(uint64_t)nominal->seq & (ALIGN_DEPTH - 1)][c];
    slot->seq = nominal->seq;
    slot->raw = locked ? (uint16_t)(word & 0x3FFF) : 0;
    slot->mask = (uint8_t)mask;
    m->last_arrival[g] = m->cycle;
}

/* Life cycle */
eb_model *eb_model_new(int num_slices) {
    if (num_slices < 4 || num_slices > MAX_SLICES || num_slices % 4) return NULL;
    eb_model *m = (eb_model *)calloc(1, sizeof *m);
    m->slices = num_slices;
    m->channels = PHASES * num_slices;
    m->tower_lanes = 3 * num_slices / 4;
    m->jet_lanes = num_slices / 4;
    m->object_lanes = num_slices / 4;
    m->ring = (crossing_t *)calloc(CROSSING_RING, sizeof(crossing_t));
    m->status = status_new();
    m->bunch = bunch_new();
    m->cycle = 0;
    reset_state(m);
    m->started = 0;
    {
        const char *dump = getenv("EB_LEARN_DUMP");
        if (dump && *dump) eb_model_learn_dump(m, dump);
        dump = getenv("EB_COMP_DUMP");
        if (dump && *dump) eb_model_comp_dump(m, dump);
    }
    m->event_version = EB_EVENT_VERSION;
    return m;
}

void eb_model_free(eb_model *m) {
    if (!m) return;
    free_accepts(m);
    free(m->accepts);
    free(m->beats);
    free(m->ring);
    free(m->status);
    eb_model_learn_dump(m, NULL);
    eb_model_comp_dump(m, NULL);
    free(m->comp_plain);
    free(m->comp_care);
    free(m->bunch);
    free(m);
}

void eb_model_set_option(eb_model *m, int option, int value) {
    switch (option) {
    case EB_OPT_CLEAR_OFFSET: m->clear_offset = value; break;
    case EB_OPT_VERBOSE: m->verbose = value; break;
    case EB_OPT_STALL:
        if (value && !m->stall) m->stall_epoch++;
        m->stall = value;
        break;
    default: break;
    }
}

static void update_outputs(eb_model *m) {
    memset(m->lane_out, 0, sizeof m->lane_out);
    m->sof_out = 0;
    m->lanes_defined = m->started;
    if (m->in_reset || !m->started) return;
    if (m->cycle < m->lanes_free_until) m->lanes_defined = 0;
    if (m->cycle < m->lanes_zero_until) return;
    while (m->frame_count > 1) {
        frame_t *next = &m->frames[(m->frame_head + 1) % FRAME_RING];
        if (next->start > m->cycle) break;
        m->frame_head = (m->frame_head + 1) % FRAME_RING;
        m->frame_count--;
    }
    if (m->frame_count == 0) return;
    frame_t *f = &m->frames[m->frame_head];
    int64_t offset = m->cycle - f->start;
    if (offset < 0 || offset >= FRAME_WORDS) {
        m->lanes_defined = 0;
        return;
    }
    for (int lane = 0; lane < m->tower_lanes + m->jet_lanes + m->object_lanes; lane++)
        m->lane_out[lane] = f->word[lane][offset];
    m->sof_out = offset == 0;
    if (f->free) m->lanes_defined = 0;
}

void eb_model_cycle(eb_model *m, int rst_n, int strobes, const uint32_t *lanes) {
    clear_message(m);
    m->cycle++;

    /* Bit k is set when rst_n was low k cycles ago. The tree delays the reset by two cycles for
     * the units, and the ports stay closed while any of the last three samples was low. */
    m->reset_history = ((m->reset_history << 1) | !rst_n) & 0xF;
    if (!rst_n) m->ports_known = 1;
    m->ports_closed = (m->reset_history & 0x7) != 0;
    int units_reset = (m->reset_history >> 3) & 1;
    int reset_edge = (m->reset_history >> 2) & 1;

    if (units_reset && reset_edge) {
        m->in_reset = 1;
        m->started = 1;
        reset_state(m);
        update_outputs(m);
        return;
    }
    if (!m->started && !units_reset) {
        update_outputs(m);
        return;
    }
    if (m->ports_closed) strobes = 0;

    int new_crossing = 0;
    if (units_reset) {
        /* first cycle after reset; a one-cycle reset has no cycle in reset before it */
        if (!m->in_reset) {
            m->cycle--;
            reset_state(m);
            m->cycle++;
        }
        m->in_reset = 0;
        m->started = 1;
        m->seq = 0;
        m->phase = 0;
        m->crossing = 0;
        m->pattern_from = m->cycle;
        new_crossing = 1;
        /* the lanes stay zero until the header of T0(1) */
        uint16_t words[MAX_LANES][FRAME_WORDS];
        not_valid_frame(m, words);
        for (int i = 1; i < 7; i++) schedule_frame(m, m->cycle + 15 * i, words, 0);
        m->lanes_zero_until = m->cycle + 15;
    } else if (m->force_zero) {
        m->force_zero = 0;
        m->phase = 0;
        m->crossing = 0;
        m->seq++;
        new_crossing = 1;
        /* the expected marker of a checking or locked lane moves to the new crossing 0 */
        for (int s = 0; s < m->slices; s++) {
            lane_t *lane = &m->lane[s];
            if (lane->state != LANE_UNLOCKED) lane->count = lane->expect - lane->skew - 1;
        }
    } else if (m->phase == PHASES - 1) {
        m->phase = 0;
        m->crossing = (m->crossing + 1 == orbit_length(config_at(m, m->seq))) ? 0 : m->crossing + 1;
        m->seq++;
        new_crossing = 1;
    } else {
        m->phase++;
    }
    if (m->sync_next) {
        m->sync_next = 0;
        m->synchronized = 1;
        m->sync_change = m->cycle;
    }

    timing_t *t = &m->timing[(uint64_t)m->cycle & (TIMING_RING - 1)];
    t->seq = m->seq;
    t->phase = m->phase;
    t->valid = 1;
    t->pattern_wait = m->phase >= 8 && m->crossing + 1 == orbit_length(config_at(m, m->seq));

    if (new_crossing) start_crossing(m);
    if (new_crossing && m->seq == PIPELINE_CROSSINGS) busy_after_reset(m);

    /* strobes: ECR first, then the external accept, then internal ones */
    if (strobes & EB_STROBE_ECR) {
        m->event_number = 0;
        m->ecr_count = (m->ecr_count + 1) & 0xFF;
        m->event_change = m->cycle;
    }
    if (strobes & EB_STROBE_L1A) take_accept(m, 0);
    tp_internal_accepts(m);
    if (strobes & EB_STROBE_BCR) {
        if (!m->synchronized) {
            int next = (m->crossing + 1 == orbit_length(config_at(m, m->seq))) ? 0 : m->crossing + 1;
            m->force_zero = 1;
            m->sync_next = 1;
            m->renumber_next = m->phase != PHASES - 1 || next != 0;
            m->first_bcr_seq = m->seq;
            m->first_bcr_slots = m->phase + 1;
            /* The frames in flight were not valid; whether they keep their old cadence or move
             * with the new phase at once is left open, so the lanes go unchecked until the first
             * frame of the new phase. */
            m->lanes_free_until = m->cycle + 1 + 105;
        } else if (m->phase != PHASES - 1) {
            m->sticky |= 1;
            m->sticky_change = m->cycle;
        } else {
            int next = (m->crossing + 1 == orbit_length(config_at(m, m->seq))) ? 0 : m->crossing + 1;
            if (next != 0) {
                m->force_zero = 1;
                m->renumber_next = 1;
                m->sticky |= 2;
                m->sticky_change = m->cycle;
            }
        }
    }
    /* a COMMAND.tp write arms one cycle after its handshake */
    if ((strobes & EB_STROBE_TP) || m->tp_command) tp_arm(m);
    m->tp_command = 0;

    for (int s = 0; s < m->slices; s++) lane_word(m, s, (lanes[s / 2] >> (16 * (s % 2))) & 0xFFFF);

    bunch_cycle(m);
    update_outputs(m);
    status_cycle(m);
}

int eb_model_lanes(eb_model *m, uint32_t *tower, uint32_t *jet, int *sof) {
    memset(tower, 0, sizeof(uint32_t) * 6);
    memset(jet, 0, sizeof(uint32_t) * 2);
    for (int t = 0; t < m->tower_lanes; t++) tower[t / 2] |= (uint32_t)m->lane_out[t] << (16 * (t % 2));
    for (int j = 0; j < m->jet_lanes; j++)
        jet[j / 2] |= (uint32_t)m->lane_out[m->tower_lanes + j] << (16 * (j % 2));
    *sof = m->sof_out;
    return m->lanes_defined;
}

int eb_model_object_lanes(eb_model *m, uint32_t *object) {
    memset(object, 0, sizeof(uint32_t) * 2);
    for (int j = 0; j < m->object_lanes; j++)
        object[j / 2] |= (uint32_t)m->lane_out[m->tower_lanes + m->jet_lanes + j] << (16 * (j % 2));
    return m->lanes_defined;
}

int eb_model_tp_fire(eb_model *m) {
    if (!m->started) return -1;
    return !m->in_reset && m->tp_fire_cycle == m->cycle;
}

int eb_model_busy_required(eb_model *m) {
    if (!m->started) return 0;
    if (m->in_reset) return 1;
    return m->cycle < m->busy_fall;
}

int64_t eb_model_busy_fall(eb_model *m) {
    return m->in_reset || m->busy_fall == BUSY_FALL_UNKNOWN ? -1 : m->busy_fall;
}

int64_t eb_model_busy_crossing(eb_model *m) {
    return m->in_reset ? -1 : m->busy_crossing;
}

/* Every accept has left as an event (or was lost before a later one) and nothing moved lately */
static int readout_settled(const eb_model *m, int64_t since) {
    if (m->accept_head != m->accept_count || m->beat_count != 0) return 0;
    if (m->readout_change >= since - 8) return 0;
    return m->accept_count == 0 || m->accepts[m->accept_count - 1].cycle < since - 8;
}

/* Low is checked on the edge of the fall only, once the readout has been empty for the lag
 * of its own conditions and neither this crossing's BUSY_CONFIG nor the one before it holds
 * busy with a level or queue setting of 0. */
int eb_model_busy(eb_model *m) {
    if (eb_model_busy_required(m)) return 1;
    if (!m->started || m->cycle != m->busy_fall || !readout_settled(m, m->cycle)) return -1;
    for (int64_t n = m->seq - 1; n <= m->seq; n++) {
        uint32_t config = config_at(m, n)->global[G_BUSY];
        if ((config & 0xFFFF) == 0 || ((config >> 16) & 0x1F) == 0) return -1;
    }
    return 0;
}

static void sticky_summaries(const eb_model *m, int64_t *change, int *any_lane, int *any_channel) {
    *any_lane = 0;
    *any_channel = 0;
    *change = -1000000;
    for (int s = 0; s < m->slices; s++) {
        *any_lane |= m->lane[s].sticky;
        if (m->lane[s].last_change > *change) *change = m->lane[s].last_change;
        if (m->lane[s].sticky_set > *change) *change = m->lane[s].sticky_set;
    }
    for (int g = 0; g < m->channels; g++) {
        *any_channel |= m->channel_flag[g];
        if (m->channel_change[g] > *change) *change = m->channel_change[g];
    }
}

int eb_model_irq(eb_model *m) {
    int any_lane, any_channel, level = 0;
    int64_t change;
    int settled;
    if (!m->started) return -1;
    if (m->in_reset) return 0;
    if (m->cycle - m->irq_enable_change <= 4) return -1;
    settled = readout_settled(m, m->cycle);
    sticky_summaries(m, &change, &any_lane, &any_channel);
    if ((m->irq_enable >> 7) & 1) {
        if (!bunch_irq(m, &level)) return -1;
    }
    for (int b = 0; b < 7; b++) {
        int value, known;
        if (!((m->irq_enable >> b) & 1)) continue;
        if (b < 2) {
            value = (int)((m->sticky >> b) & 1);
            known = m->cycle - m->sticky_change > 4;
        } else if (b < 5) {
            value = m->readout_sticky[b];
            known = settled && !m->readout_unknown[b];
        } else {
            value = b == 5 ? any_lane : any_channel;
            known = m->cycle - change > 8;
        }
        if (!known) return -1;
        level |= value;
    }
    return level;
}

int eb_model_in_reset(eb_model *m) {
    return m->started && m->in_reset;
}

int eb_model_ports_closed(eb_model *m) {
    return m->ports_known && m->ports_closed;
}

/* Registers */
typedef enum {
    R_NONE,
    R_ID,
    R_COMMIT,
    R_STATUS,
    R_STICKY,
    R_IRQ_ENABLE,
    R_COMMAND,
    R_ORBIT_COUNT,
    R_EVENT_NUMBER,
    R_COUNTER,
    R_GLOBAL,
    R_PATTERN,
    R_RATE,
    R_CHANNEL,
    R_PED_VALUE,
    R_PED_AVERAGE,
    R_CH_STATUS,
    R_LANE_STATUS,
    R_LANE_ERRORS,
    R_LANE_STICKY,
    R_SPY_ADDR,
    R_SPY_DATA,
    R_PLAYBACK_ADDR,
    R_PLAYBACK_DATA,
    R_LEARN_CONFIG,
    R_LEARN_STATUS,
    R_INSTALL_COUNT,
    R_DISCARD_COUNT,
    R_TABLE_ADDR,
    R_TABLE_DATA,
    R_LEARN_MASK,
    R_BUNCH,
    R_SET_LIMITS,
    R_INPUT_MODE,
    R_SEED_THRESHOLD,
    R_SET_COEF
} reg_kind;

typedef struct {
    reg_kind kind;
    int index;
    int slice;
    int word;
} reg_t;

static reg_t decode(const eb_model *m, uint32_t addr) {
    reg_t r = {R_NONE, 0, 0, 0};
    uint32_t a = addr & 0xFFFC;
    switch (a) {
    case A_ID: r.kind = R_ID; return r;
    case A_COMMIT: r.kind = R_COMMIT; return r;
    case A_STATUS: r.kind = R_STATUS; return r;
    case A_STICKY: r.kind = R_STICKY; return r;
    case A_IRQ_ENABLE: r.kind = R_IRQ_ENABLE; return r;
    case A_COMMAND: r.kind = R_COMMAND; return r;
    case A_ORBIT_COUNT: r.kind = R_ORBIT_COUNT; return r;
    case A_EVENT_NUMBER: r.kind = R_EVENT_NUMBER; return r;
    case A_OVERFLOW_COUNT:
    case A_DATA_LOST_COUNT:
    case A_EVENT_COUNT:
    case A_LOST_COUNT:
        r.kind = R_COUNTER;
        r.index = (int)(a - A_OVERFLOW_COUNT) / 4;
        return r;
    case A_LEARN_CONFIG: r.kind = R_LEARN_CONFIG; return r;
    case A_LEARN_STATUS: r.kind = R_LEARN_STATUS; return r;
    case A_INSTALL_COUNT: r.kind = R_INSTALL_COUNT; return r;
    case A_DISCARD_COUNT: r.kind = R_DISCARD_COUNT; return r;
    case A_TABLE_ADDR: r.kind = R_TABLE_ADDR; return r;
    case A_TABLE_DATA: r.kind = R_TABLE_DATA; return r;
    case A_SET_LIMITS: r.kind = R_SET_LIMITS; return r;
    case A_INPUT_MODE: r.kind = R_INPUT_MODE; return r;
    case A_SEED_THRESHOLD: r.kind = R_SEED_THRESHOLD; return r;
    default: break;
    }
    /* set k of a channel at word 4k to 4k+2; words 0 to 3, word 4k+3 and slot 15 answer SLVERR */
    if (a >= A_SET_COEF && a < A_SET_COEF + 0x400 * (uint32_t)m->slices) {
        int s = (int)(a - A_SET_COEF) / 0x400;
        int c = (int)((a - A_SET_COEF) % 0x400) / 0x40;
        int w = (int)((a - A_SET_COEF) % 0x40) / 4;
        if (c < 15 && w >= 4 && w % 4 < SET_WORDS) {
            r.kind = R_SET_COEF;
            r.slice = s;
            r.index = s * PHASES + c;
            r.word = w;
        }
        return r;
    }
    if (a >= A_LEARN_MASK && a < A_LEARN_MASK + 32) {
        r.kind = R_LEARN_MASK;
        r.index = (int)(a - A_LEARN_MASK) / 4;
        return r;
    }
    if (a >= A_GLOBAL_FIRST && a < A_GLOBAL_FIRST + 4 * NUM_GLOBALS) {
        r.kind = R_GLOBAL;
        r.index = (int)(a - A_GLOBAL_FIRST) / 4;
        return r;
    }
    if (a >= A_PATTERN && a < A_PATTERN + 0x200) {
        r.kind = R_PATTERN;
        r.index = (int)(a - A_PATTERN) / 4;
        return r;
    }
    if (a >= A_RATE && a < A_RATE + 4 * (uint32_t)m->channels) {
        r.kind = R_RATE;
        r.index = (int)(a - A_RATE) / 4;
        return r;
    }
    if (a >= A_CHANNEL && a < A_CHANNEL + 0x400 * (uint32_t)m->slices) {
        int s = (int)(a - A_CHANNEL) / 0x400;
        int c = (int)((a - A_CHANNEL) % 0x400) / 0x40;
        int w = (int)((a - A_CHANNEL) % 0x40) / 4;
        r.slice = s;
        r.word = w;
        r.index = s * PHASES + c;
        if (c < 15) {
            if (w <= 13 && w != W_PED_VALUE && w != W_PED_AVERAGE) r.kind = R_CHANNEL;
            else if (w == W_PED_VALUE) r.kind = R_PED_VALUE;
            else if (w == W_PED_AVERAGE) r.kind = R_PED_AVERAGE;
            else if (w == W_CH_STATUS) r.kind = R_CH_STATUS;
            else if (w == W_BUNCH) r.kind = R_BUNCH;
        } else {
            switch (w) {
            case 0: r.kind = R_LANE_STATUS; break;
            case 1: r.kind = R_LANE_ERRORS; break;
            case 2: r.kind = R_LANE_STICKY; break;
            case 4: r.kind = R_SPY_ADDR; break;
            case 5: r.kind = R_SPY_DATA; break;
            case 6: r.kind = R_PLAYBACK_ADDR; break;
            case 7: r.kind = R_PLAYBACK_DATA; break;
            default: break;
            }
        }
    }
    return r;
}

static uint32_t byte_mask(uint32_t strb) {
    uint32_t mask = 0;
    for (int b = 0; b < 4; b++)
        if ((strb >> b) & 1) mask |= 0xFFu << (8 * b);
    return mask;
}

static void check_holdoff(eb_model *m, uint32_t addr, const char *what) {
    if (m->cycle >= m->holdoff_from && m->cycle < m->holdoff_from + 128)
        mismatch(m, "write of %s at 0x%04x completed %lld cycles after the commit boundary, inside "
                    "the hold-off (expected the handshake held until T0(B)+128)",
                 what, addr, (long long)(m->cycle - m->holdoff_from));
    /* writes also wait in every phase 14, and before the first BCR while a commit is pending */
    if (m->phase == PHASES - 1 || (m->commit_pending && !m->synchronized))
        mismatch(m, "write of %s at 0x%04x completed in phase %d%s (expected the handshake held)",
                 what, addr, m->phase,
                 m->phase == PHASES - 1 ? "" : " before the first BCR while a commit is pending");
}

/* hold-off, copy-back and clear after reset */
static void check_pattern_held(eb_model *m, uint32_t addr, int64_t cycle, const char *what) {
    if (cycle >= m->holdoff_from && cycle < m->holdoff_from + 128)
        mismatch(m, "bunch-pattern %s at 0x%04x at edge %lld, %lld cycles after the commit boundary "
                    "(expected held until T0(B)+128)",
                 what, addr, (long long)cycle, (long long)(cycle - m->holdoff_from));
    if (cycle < m->pattern_from + 256)
        mismatch(m, "bunch-pattern %s at 0x%04x at edge %lld, %lld cycles after the clear or copy "
                    "began (expected held until it ends)",
                 what, addr, (long long)cycle, (long long)(cycle - m->pattern_from));
}

/* last crossing of the orbit */
static void check_pattern_boundary(eb_model *m, uint32_t addr, int64_t cycle, const char *what) {
    const timing_t *t = &m->timing[(uint64_t)cycle & (TIMING_RING - 1)];
    /* AW and W may complete up to two cycles apart, so the check starts at phase 11 */
    if (m->cycle - cycle < TIMING_RING && t->valid && t->pattern_wait && t->phase >= 11)
        mismatch(m, "bunch-pattern %s at 0x%04x at edge %lld, phase %d of the last crossing of the "
                    "orbit (expected held until the boundary)",
                 what, addr, (long long)cycle, t->phase);
}

static int bunch_write(eb_model *m, const reg_t *r, uint32_t data, uint32_t strb);
static int bunch_read(eb_model *m, const reg_t *r, uint64_t ar_cycle, uint32_t *data,
                      uint32_t *check_mask);
static void bunch_sticky_clear(eb_model *m);
static void bunch_counters_clear(eb_model *m);

static void clear_channel_flag(eb_model *m, int g) {
    if (m->channel_flag_set[g] == m->cycle) return;
    if (m->channel_flag[g]) {
        int64_t gap = m->cycle - m->last_arrival[g];
        if (gap <= 3 || gap >= PHASES - 4)
            ambiguous(m, "flag of channel %d cleared %lld cycles after its last word arrived; the "
                         "first unmasked word is taken as the next one",
                      g, (long long)gap);
        m->channel_change[g] = m->cycle;
    }
    m->channel_flag[g] = 0;
    m->channel_unmask[g] = m->cycle + 1 + m->clear_offset;
}

static void clear_lane_flag(eb_model *m, int s) {
    if (m->lane[s].sticky_set == m->cycle) return;
    if (m->lane[s].sticky) m->lane[s].last_change = m->cycle;
    m->lane[s].sticky = 0;
}

int eb_model_write(eb_model *m, uint32_t addr, uint32_t data, uint32_t strb) {
    clear_message(m);
    reg_t r = decode(m, addr);
    uint32_t bytes = byte_mask(strb);
    m->stat[EB_STAT_WRITES]++;

    switch (r.kind) {
    case R_COMMIT:
        /* The clear after reset does not hold this write off. try_commit keeps the request
         * pending up to the first boundary after the clear. */
        check_holdoff(m, addr, "COMMIT");
        if ((bytes & 1) && (data & 1)) {
            /* A request in the cycle of the first BCR comes after the commit of the boundary
             * that this BCR makes has been decided, so it waits for the next one. */
            if (m->sync_next && !m->commit_pending) m->commit_skip = 1;
            if (!m->commit_pending) m->commit_change = m->cycle;
            m->commit_pending = 1;
            m->commit_request = m->cycle;
        }
        return EB_MODEL_OKAY;
    case R_STICKY:
        if (bytes & 1) {
            uint32_t clear = data & 0x1F;
            if (clear & m->sticky) m->sticky_change = m->cycle;
            m->sticky &= ~clear;
            for (int b = 2; b < 5; b++) {
                if (!((clear >> b) & 1)) continue;
                m->readout_change = m->cycle;
                m->readout_sticky[b] = 0;
                m->readout_unknown[b] = 0;
                m->readout_sticky_cleared[b] = m->cycle;
            }
            if ((data >> 7) & 1) bunch_sticky_clear(m);
        }
        return EB_MODEL_OKAY;
    case R_IRQ_ENABLE:
        m->irq_enable = (m->irq_enable & ~bytes) | (data & bytes);
        m->irq_enable &= 0xFF;
        m->irq_enable_change = m->cycle;
        return EB_MODEL_OKAY;
    case R_COMMAND:
        if (bytes & 1) {
            if (data & 1) m->tp_command = 1;
            status_command(m, data);
            if (data & 8) {
                for (int g = 0; g < m->channels; g++) clear_channel_flag(m, g);
                for (int s = 0; s < m->slices; s++) clear_lane_flag(m, s);
            }
            if (data & 16) {
                m->events_sent = 0;
                m->overflow_counted = 0;
                m->lost_counted = 0;
                m->data_lost_sent = 0;
                m->counters_cleared = m->cycle;
                bunch_counters_clear(m);
                for (int s = 0; s < m->slices; s++) {
                    if (m->lane[s].parity_errors || m->lane[s].marker_errors)
                        m->lane[s].last_change = m->cycle;
                    m->lane[s].parity_errors = 0;
                    m->lane[s].marker_errors = 0;
                }
            }
        }
        return EB_MODEL_OKAY;
    case R_GLOBAL: {
        uint32_t *reg = &m->shadow.global[r.index];
        check_holdoff(m, addr, "a global shadow register");
        m->global_before[r.index] = *reg;
        m->global_written[r.index] = m->cycle;
        *reg = ((*reg & ~bytes) | (data & bytes)) & global_fields[r.index];
        return EB_MODEL_OKAY;
    }
    case R_PATTERN: {
        uint32_t *reg = &m->shadow.pattern[r.index];
        m->pattern_written = 1;
        check_pattern_held(m, addr, m->cycle, "write");
        check_pattern_boundary(m, addr, m->cycle, "write");
        *reg = (*reg & ~bytes) | (data & bytes);
        return EB_MODEL_OKAY;
    }
    case R_CHANNEL: {
        uint32_t *reg = &m->shadow.channel[r.index][r.word];
        check_holdoff(m, addr, "a channel shadow register");
        *reg = ((*reg & ~bytes) | (data & bytes)) & channel_fields[r.word];
        if (r.word == W_PED_LOAD) m->shadow.load_armed[r.index] = 1;
        return EB_MODEL_OKAY;
    }
    case R_SET_LIMITS:
        check_holdoff(m, addr, "SET_LIMITS");
        m->shadow.set_limits = ((m->shadow.set_limits & ~bytes) | (data & bytes)) & SET_LIMITS_FIELDS;
        return EB_MODEL_OKAY;
    case R_INPUT_MODE:
        check_holdoff(m, addr, "INPUT_MODE");
        m->shadow.input_mode = ((m->shadow.input_mode & ~bytes) | (data & bytes)) & INPUT_MODE_FIELDS;
        return EB_MODEL_OKAY;
    case R_SEED_THRESHOLD:
        check_holdoff(m, addr, "SEED_THRESHOLD");
        m->shadow.seed_threshold =
            ((m->shadow.seed_threshold & ~bytes) | (data & bytes)) & SEED_THRESHOLD_FIELDS;
        return EB_MODEL_OKAY;
    case R_SET_COEF: {
        uint32_t *reg = &m->shadow.set_coef[r.index][r.word / 4][r.word % 4];
        check_holdoff(m, addr, "a set coefficient register");
        *reg = ((*reg & ~bytes) | (data & bytes)) & set_fields[r.word % 4];
        return EB_MODEL_OKAY;
    }
    case R_CH_STATUS:
        if ((bytes & 1) && (data & 1)) clear_channel_flag(m, r.index);
        return EB_MODEL_OKAY;
    case R_LANE_STICKY:
        if ((bytes & 1) && (data & 1)) clear_lane_flag(m, r.slice);
        return EB_MODEL_OKAY;
    case R_BUNCH:
        check_holdoff(m, addr, "BUNCH");
        return bunch_write(m, &r, data, strb);
    case R_LEARN_CONFIG:
    case R_TABLE_ADDR:
    case R_TABLE_DATA:
    case R_LEARN_MASK: return bunch_write(m, &r, data, strb);
    case R_SPY_ADDR:
        m->spy_addr[r.slice] = ((m->spy_addr[r.slice] & ~bytes) | (data & bytes)) & 0x1FF;
        m->spy_addr_written[r.slice] = m->cycle;
        if ((bytes & 0x1FF) == 0x1FF) m->spy_addr_open[r.slice] = 0;
        return EB_MODEL_OKAY;
    case R_PLAYBACK_ADDR:
        m->playback_addr[r.slice] = ((m->playback_addr[r.slice] & ~bytes) | (data & bytes)) & 0x1FF;
        return EB_MODEL_OKAY;
    case R_PLAYBACK_DATA: {
        uint16_t *word = &m->playback[r.slice][m->playback_addr[r.slice]];
        *word = (uint16_t)((*word & ~bytes) | (data & bytes & 0xFFFF));
        m->playback_addr[r.slice] = memory_address_step(m->playback_addr[r.slice]);
        return EB_MODEL_OKAY;
    }
    default: return EB_MODEL_SLVERR;
    }
}

static int changed_since(int64_t change, uint64_t ar_cycle) {
    return change >= (int64_t)ar_cycle - 4;
}

int eb_model_read(eb_model *m, uint32_t addr, uint64_t ar_cycle, uint32_t *data,
                  uint32_t *check_mask) {
    clear_message(m);
    reg_t r = decode(m, addr);
    *data = 0;
    *check_mask = 0xFFFFFFFF;
    m->stat[EB_STAT_READS_CHECKED]++;

    switch (r.kind) {
    case R_ID: *data = 0xEB500000u | ((uint32_t)m->slices << 8) | 0x15; break;
    case R_COMMIT: {
        int64_t from = m->holdoff_from, until = m->holdoff_from + 128;
        int holdoff = m->cycle >= from && m->cycle < until;
        int64_t early = (int64_t)ar_cycle - 4, late = m->cycle + 4;
        *data = (uint32_t)m->commit_pending | ((uint32_t)holdoff << 1);
        *check_mask = 0xFFFFFFFB;
        if (changed_since(m->commit_change, ar_cycle)) *check_mask &= ~1u;
        if ((early <= from && late >= from) || (early <= until && late >= until)) *check_mask &= ~2u;
        break;
    }
    case R_STATUS: {
        int all_locked = 1;
        int64_t lane_change = -1;
        for (int s = 0; s < m->slices; s++) {
            if (m->lane[s].state != LANE_LOCKED) all_locked = 0;
            if (m->lane[s].last_change > lane_change) lane_change = m->lane[s].last_change;
        }
        *data = (uint32_t)m->synchronized | ((uint32_t)all_locked << 2);
        *check_mask = 0xFFFFFFFD;
        if (changed_since(m->sync_change, ar_cycle)) *check_mask &= ~1u;
        if (changed_since(lane_change, ar_cycle)) *check_mask &= ~4u;
        break;
    }
    case R_STICKY: {
        int any_lane, any_channel;
        int64_t change;
        int settled = readout_settled(m, (int64_t)ar_cycle);
        sticky_summaries(m, &change, &any_lane, &any_channel);
        *data = (m->sticky & 3) | ((uint32_t)any_lane << 5) | ((uint32_t)any_channel << 6);
        *check_mask = 0xFFFFFF83;
        for (int b = 2; b < 5; b++) {
            *data |= (uint32_t)m->readout_sticky[b] << b;
            if (settled && !m->readout_unknown[b]) *check_mask |= 1u << b;
        }
        if (changed_since(m->sticky_change, ar_cycle)) *check_mask &= ~3u;
        if (!changed_since(change, ar_cycle)) *check_mask |= 0x60u;
        {
            reg_t sticky = {R_STICKY, 7, 0, 0};
            uint32_t bit, bit_mask;
            bunch_read(m, &sticky, ar_cycle, &bit, &bit_mask);
            *data |= bit & 0x80u;
            if (!(bit_mask & 0x80u)) *check_mask &= ~0x80u;
        }
        break;
    }
    case R_IRQ_ENABLE: *data = m->irq_enable; break;
    case R_ORBIT_COUNT:
        *data = m->orbit_count;
        if (changed_since(m->orbit_change, ar_cycle)) *check_mask = 0;
        break;
    case R_EVENT_NUMBER:
        *data = (m->ecr_count << 24) | m->event_number;
        if (changed_since(m->event_change, ar_cycle)) *check_mask = 0;
        break;
    case R_COUNTER: {
        uint32_t counters[4] = {m->overflow_counted, m->data_lost_sent, m->events_sent,
                                m->lost_counted};
        *data = counters[r.index];
        if (!readout_settled(m, (int64_t)ar_cycle) || m->counters_cleared >= (int64_t)ar_cycle - 4)
            *check_mask = 0;
        break;
    }
    case R_RATE:
    case R_PED_VALUE:
    case R_PED_AVERAGE:
    case R_SPY_DATA:
        *check_mask = 0;
        /* The interface orders neither way a SPY_ADDR write that lands while a SPY_DATA read
         * waits: the read and its step may come before the write or after it. The read and the
         * address stay open until the next write of the whole address. */
        if (r.kind == R_SPY_DATA && (m->spy_addr_written[r.slice] >= (int64_t)ar_cycle ||
                                     m->spy_addr_open[r.slice])) {
            if (!m->spy_addr_open[r.slice])
                ambiguous(m, "SPY_DATA read of slice %d (AR at %lld) meets a SPY_ADDR write",
                          r.slice, (long long)ar_cycle);
            m->spy_addr_open[r.slice] = 1;
        } else {
            status_read(m, r.kind, r.index, r.slice, ar_cycle);
        }
        if (r.kind == R_SPY_DATA) m->spy_addr[r.slice] = memory_address_step(m->spy_addr[r.slice]);
        break;
    case R_GLOBAL:
        /* a write that lands after the read's address was taken may or may not be seen */
        *data = m->shadow.global[r.index];
        if (m->global_written[r.index] >= (int64_t)ar_cycle)
            *check_mask = ~(m->global_before[r.index] ^ *data);
        break;
    case R_PATTERN:
        /* the address is taken at once and the response waits, so the data are read now */
        check_pattern_held(m, addr, m->cycle, "read response");
        check_pattern_boundary(m, addr, (int64_t)ar_cycle, "read");
        *data = m->shadow.pattern[r.index];
        break;
    case R_CHANNEL: *data = m->shadow.channel[r.index][r.word]; break;
    case R_SET_LIMITS: *data = m->shadow.set_limits; break;
    case R_INPUT_MODE: *data = m->shadow.input_mode; break;
    case R_SEED_THRESHOLD: *data = m->shadow.seed_threshold; break;
    case R_SET_COEF: *data = m->shadow.set_coef[r.index][r.word / 4][r.word % 4]; break;
    case R_CH_STATUS: {
        const config_t *c = config_at(m, m->seq);
        *data = m->channel_flag[r.index] | (((c->channel[r.index][W_ALIGN] >> 8) & 1) << 1);
        if (changed_since(m->channel_change[r.index], ar_cycle)) *check_mask &= ~1u;
        if (m->cycle < m->holdoff_from + 128 + 8) *check_mask &= ~2u;
        break;
    }
    case R_LANE_STATUS: {
        const lane_t *lane = &m->lane[r.slice];
        *data = (uint32_t)lane->state | ((uint32_t)(lane->skew & 15) << 4);
        if (lane->state == LANE_UNLOCKED) *check_mask &= ~0xF0u;
        if (changed_since(lane->last_change, ar_cycle)) *check_mask = 0;
        break;
    }
    case R_LANE_ERRORS: {
        const lane_t *lane = &m->lane[r.slice];
        *data = lane->parity_errors | (lane->marker_errors << 16);
        if (changed_since(lane->last_change, ar_cycle)) *check_mask &= 0xFFFF;
        {
            int64_t newest = -1000000;
            for (int c = 0; c < PHASES; c++) {
                int g = r.slice * PHASES + c;
                if (m->channel_flag_set[g] > newest) newest = m->channel_flag_set[g];
            }
            if (changed_since(newest, ar_cycle)) *check_mask &= 0xFFFF0000;
        }
        break;
    }
    case R_LANE_STICKY:
        *data = (uint32_t)m->lane[r.slice].sticky;
        if (changed_since(m->lane[r.slice].last_change, ar_cycle) ||
            changed_since(m->lane[r.slice].sticky_set, ar_cycle))
            *check_mask = 0;
        break;
    case R_SPY_ADDR:
        *data = m->spy_addr[r.slice];
        if (m->spy_addr_open[r.slice]) *check_mask = 0;
        break;
    case R_PLAYBACK_ADDR: *data = m->playback_addr[r.slice]; break;
    case R_LEARN_CONFIG:
    case R_LEARN_STATUS:
    case R_INSTALL_COUNT:
    case R_DISCARD_COUNT:
    case R_TABLE_ADDR:
    case R_TABLE_DATA:
    case R_LEARN_MASK:
    case R_BUNCH: return bunch_read(m, &r, ar_cycle, data, check_mask);
    case R_COMMAND:
    case R_PLAYBACK_DATA:
    case R_NONE:
    default: *check_mask = 0xFFFFFFFF; return EB_MODEL_SLVERR;
    }
    return EB_MODEL_OKAY;
}

/* Bunch-position correction */
#define TABLE_DEPTH 4096
#define CORR_MIN (-4096)
#define CORR_MAX 4095
#define BUNCH_READ_EARLY 52   /* the table read of y[x] falls in T0(x) + 52 to T0(x) + 66 */
#define BUNCH_READ_LATE 66
#define BUNCH_BIT_LATE 90     /* installed and armed bits may read old until T0(B) + 90 */
#define LEARN_SNAPSHOT 40
#define LEARN_CHANGE_EARLY 60
#define LEARN_CHANGE_LATE 90
#define LIVE_SETTLE 4
#define SOFT_WRITES 64
#define INSTALL_SLOTS 4
#define BOUNDARY_QUEUE 16
#define WATCH_CHANGES 8
#define MASK_WORDS 8

typedef struct {
    int64_t lo;
    int64_t hi;
    uint32_t flip;
} change_t;

/* A register whose changes land somewhere inside a window of cycles */
typedef struct {
    uint32_t value;
    int unsure;
    change_t change[WATCH_CHANGES];
    int count;
    int64_t update_hi;
} watched_t;

typedef struct {
    int channel;
    int crossing;
    int16_t old_value;
    int16_t new_value;
    uint8_t old_known;
    uint8_t new_known;
    int64_t handshake;
    int64_t landed;
    int responded;
} soft_write_t;

/* Install writes of one install orbit: entry x lands between the read of y[x] in the install
 * orbit and its read in the next orbit */
typedef struct {
    int active;
    int running;
    int channel;
    int length;
    int64_t start_t0;
    int64_t last_end;
    int16_t prev[TABLE_DEPTH];
    uint8_t prev_known[TABLE_DEPTH];
    uint8_t written[TABLE_DEPTH];
    int16_t value[TABLE_DEPTH];
    int64_t read_t0[TABLE_DEPTH];
} install_t;

typedef struct {
    int64_t seq;
    int64_t t0;
    int taken;
    uint32_t config;
    uint32_t mask[MASK_WORDS];
} boundary_t;

/* TABLE_ADDR writes, kept so that a TABLE_DATA read answered later can be put before them */
#define ADDR_LOG 16
typedef struct {
    int64_t cycle;
    uint32_t before;
    uint32_t data;
    uint32_t bytes;
} addr_write_t;

struct bunch_state {
    int16_t table[MAX_CHANNELS][TABLE_DEPTH];
    uint8_t known[MAX_CHANNELS][TABLE_DEPTH];
    uint8_t installed[MAX_CHANNELS];
    int64_t installed_change[MAX_CHANNELS];
    int64_t armed_change[MAX_CHANNELS];
    int64_t veto_free_until[MAX_CHANNELS];
    int64_t free_noted[MAX_CHANNELS];

    uint32_t table_addr;
    int64_t addr_lo;
    int64_t addr_hi;
    int addr_write;
    addr_write_t addr_log[ADDR_LOG];
    int64_t addr_log_total;
    uint32_t learn_config;
    uint32_t learn_mask[MASK_WORDS];

    boundary_t boundary[BOUNDARY_QUEUE];
    int boundary_count;

    /* engine */
    int collecting;
    int gate_channel;
    int gate_k;
    int gate_orbit;
    int gate_length;
    int gate_tainted;
    int gate_id;
    int installing;
    int install_channel;
    int install_k;
    int install_length;
    int install_id;
    int install_slot;
    int last_channel;
    int settled;
    int next_id;
    int32_t sum[TABLE_DEPTH];
    int32_t install_sum[TABLE_DEPTH];
    int32_t orbit_values[TABLE_DEPTH];
    int32_t means[TABLE_DEPTH];
    int64_t installs_total;
    int64_t discards_total;

    watched_t install_count;
    watched_t discard_count;
    watched_t status;
    watched_t sticky;

    soft_write_t soft[SOFT_WRITES];
    int64_t soft_total;
    int last_write_soft;
    install_t install[INSTALL_SLOTS];
    FILE *dump;
};

static struct bunch_state *bunch_new(void) {
    /* calloc leaves every table entry unknown, as after power-up */
    return (struct bunch_state *)calloc(1, sizeof(struct bunch_state));
}

static int32_t round_mean(int32_t sum, int k) {
    if (k == 0) return sum;
    return (int32_t)shift_floor((int64_t)sum + ((int64_t)1 << (k - 1)), k);
}

static int learn_selected(const uint32_t *mask, int g) {
    return (int)((mask[g / 32] >> (g % 32)) & 1);
}

/* Watched registers */
static void watch_set(watched_t *w, uint32_t value, int64_t lo, int64_t hi) {
    if (value == w->value) return;
    change_t *c = &w->change[w->count % WATCH_CHANGES];
    c->lo = lo;
    c->hi = hi;
    c->flip = value ^ w->value;
    w->count++;
    w->value = value;
}

static int watch_inside(const watched_t *w, int64_t cycle) {
    int first = w->count > WATCH_CHANGES ? w->count - WATCH_CHANGES : 0;
    for (int i = first; i < w->count; i++) {
        const change_t *c = &w->change[i % WATCH_CHANGES];
        if (c->flip && cycle >= c->lo && cycle <= c->hi) return 1;
    }
    return 0;
}

/* Bits a read sampling in ar..r may see either way */
static uint32_t watch_free_bits(const watched_t *w, int64_t ar, int64_t r) {
    uint32_t bits = 0;
    int first = w->count > WATCH_CHANGES ? w->count - WATCH_CHANGES : 0;
    for (int i = first; i < w->count; i++) {
        const change_t *c = &w->change[i % WATCH_CHANGES];
        if (c->hi >= ar && c->lo <= r) bits |= c->flip;
    }
    return w->unsure ? 0xFFFFFFFFu : bits;
}

/* An update that may leave the value as it is still counts for a clear that meets it */
static void watch_update(watched_t *w, uint32_t value, int64_t lo, int64_t hi) {
    if (hi > w->update_hi) w->update_hi = hi;
    watch_set(w, value, lo, hi);
}

/* A clear takes effect at its handshake. An update whose window has not closed by then may
 * land before or after it, so the value stays open until the next update. */
static void watch_clear(watched_t *w, int64_t cycle) {
    w->unsure = watch_inside(w, cycle) || cycle <= w->update_hi;
    watch_set(w, 0, cycle, cycle);
}

static void watch_reset(watched_t *w) {
    memset(w, 0, sizeof *w);
}

/* Dump for the NumPy cross-check */
int eb_model_learn_dump(eb_model *m, const char *path) {
    struct bunch_state *b = m->bunch;
    if (b->dump) fclose(b->dump);
    b->dump = NULL;
    if (!path || !*path) return 0;
    b->dump = fopen(path, "w");
    if (!b->dump) return -1;
    fprintf(b->dump, "eb-learn-dump 1\n");
    return 0;
}

static void dump_values(FILE *f, const char *tag, int id, int orbit, const int32_t *values, int n) {
    if (orbit >= 0)
        fprintf(f, "%s %d %d", tag, id, orbit);
    else
        fprintf(f, "%s %d", tag, id);
    for (int i = 0; i < n; i++) fprintf(f, " %d", values[i]);
    fputc('\n', f);
}

/* Table entries */
static void entry_set(struct bunch_state *b, int g, int x, int value, int known) {
    b->table[g][x] = (int16_t)value;
    b->known[g][x] = (uint8_t)known;
}

/* The entry holds one of two values, so it stays known only when they agree */
static void entry_either(struct bunch_state *b, int g, int x, int other, int other_known) {
    if (!b->known[g][x] || !other_known || b->table[g][x] != other) b->known[g][x] = 0;
}

static int64_t install_end(const install_t *in, int x) {
    return in->read_t0[x] + (int64_t)PHASES * in->length + BUNCH_READ_LATE;
}

static install_t *install_open(struct bunch_state *b, eb_model *m, int g, int length, int64_t t0) {
    for (int i = 0; i < INSTALL_SLOTS; i++) {
        install_t *in = &b->install[i];
        if (in->active && !in->running && in->last_end < m->cycle) in->active = 0;
    }
    int slot = 0;
    for (int i = 0; i < INSTALL_SLOTS; i++) {
        if (!b->install[i].active) {
            slot = i;
            break;
        }
        if (b->install[i].last_end < b->install[slot].last_end) slot = i;
    }
    install_t *in = &b->install[slot];
    in->active = 1;
    in->running = 1;
    in->channel = g;
    in->length = length;
    in->start_t0 = t0;
    in->last_end = t0;
    memset(in->written, 0, sizeof in->written);
    b->install_slot = slot;
    return in;
}

/* Entries whose install write may or may not have landed by cycle t */
static void install_cut(struct bunch_state *b, install_t *in, int64_t t, int unwritten) {
    int g = in->channel;
    for (int x = 0; x < in->length; x++) {
        if (in->written[x]) {
            if (install_end(in, x) > t) entry_either(b, g, x, in->prev[x], in->prev_known[x]);
        } else if (unwritten && in->running && in->start_t0 + (int64_t)PHASES * x + BUNCH_READ_EARLY <= t) {
            entry_either(b, g, x, round_mean(b->install_sum[x], b->install_k), 1);
        }
    }
    in->running = 0;
}

/* Reset: tables keep their contents, writes in flight may or may not have landed */
static void bunch_reset(eb_model *m) {
    struct bunch_state *b = m->bunch;
    if (m->started) {
        int64_t t = m->cycle - 3;
        for (int i = 0; i < b->soft_total && i < SOFT_WRITES; i++) {
            const soft_write_t *w = &b->soft[i];
            if (w->handshake >= t || (w->responded && w->landed < t)) continue;
            if (b->table[w->channel][w->crossing] == w->new_value)
                entry_either(b, w->channel, w->crossing, w->old_value, w->old_known);
        }
        for (int i = 0; i < INSTALL_SLOTS; i++)
            if (b->install[i].active) install_cut(b, &b->install[i], m->cycle, 1);
    }
    for (int i = 0; i < INSTALL_SLOTS; i++) b->install[i].active = 0;
    memset(b->installed, 0, sizeof b->installed);
    for (int g = 0; g < MAX_CHANNELS; g++) {
        b->installed_change[g] = -1000000;
        b->armed_change[g] = -1000000;
        b->veto_free_until[g] = -1;
        b->free_noted[g] = -1000000;
    }
    b->table_addr = 0;
    b->addr_lo = b->addr_hi = -1000000;
    b->addr_write = 0;
    b->addr_log_total = 0;
    b->learn_config = 0;
    memset(b->learn_mask, 0, sizeof b->learn_mask);
    b->boundary_count = 0;
    b->collecting = 0;
    b->installing = 0;
    b->gate_tainted = 0;
    b->settled = 0;
    b->last_channel = -1;
    b->installs_total = 0;
    b->discards_total = 0;
    watch_reset(&b->install_count);
    watch_reset(&b->discard_count);
    watch_reset(&b->status);
    watch_reset(&b->sticky);
    b->soft_total = 0;
    b->last_write_soft = -1;
}

/* Learning settings as the engine sees them at a boundary: handshakes up to T0(B) + 40 */
static void bunch_cycle(eb_model *m) {
    struct bunch_state *b = m->bunch;
    for (int i = 0; i < b->boundary_count; i++) {
        boundary_t *e = &b->boundary[i];
        if (e->taken || m->cycle <= e->t0 + LEARN_SNAPSHOT) continue;
        e->taken = 1;
        e->config = b->learn_config;
        memcpy(e->mask, b->learn_mask, sizeof e->mask);
    }
}

static void bunch_crossing_start(eb_model *m, crossing_t *r) {
    struct bunch_state *b = m->bunch;
    if (r->commit) {
        for (int g = 0; g < m->channels; g++)
            if (m->active.install_armed[g]) b->armed_change[g] = r->t0;
    }
    if (r->crossing != 0 || r->seq < 0) return;
    if (b->boundary_count == BOUNDARY_QUEUE) {
        memmove(&b->boundary[0], &b->boundary[1], sizeof(boundary_t) * (BOUNDARY_QUEUE - 1));
        b->boundary_count--;
    }
    boundary_t *e = &b->boundary[b->boundary_count++];
    memset(e, 0, sizeof *e);
    e->seq = r->seq;
    e->t0 = r->t0;
}

static boundary_t boundary_take(eb_model *m, int64_t seq) {
    struct bunch_state *b = m->bunch;
    boundary_t found;
    memset(&found, 0, sizeof found);
    found.seq = -1;
    for (int i = 0; i < b->boundary_count; i++) {
        if (b->boundary[i].seq != seq) continue;
        found = b->boundary[i];
        memmove(&b->boundary[i], &b->boundary[i + 1],
                sizeof(boundary_t) * (size_t)(b->boundary_count - i - 1));
        b->boundary_count--;
        break;
    }
    if (!found.taken) {
        found.config = b->learn_config;
        memcpy(found.mask, b->learn_mask, sizeof found.mask);
    }
    return found;
}

static uint32_t learn_status_value(const struct bunch_state *b) {
    uint32_t value = (uint32_t)b->collecting | ((uint32_t)b->installing << 1) |
                     ((uint32_t)b->settled << 2);
    if (b->collecting)
        value |= ((uint32_t)b->gate_channel << 8) | ((uint32_t)(b->gate_orbit & 0xFFF) << 16);
    return value;
}

static void learn_discard(eb_model *m, int id, const char *why) {
    struct bunch_state *b = m->bunch;
    b->discards_total++;
    if (b->dump) fprintf(b->dump, "discard %d %s\n", id, why);
    if (m->verbose) say(m, "note @%lld: learning gate %d discarded (%s)", (long long)m->cycle, id, why);
}

static void gate_start(eb_model *m, const boundary_t *snap, int64_t seq) {
    struct bunch_state *b = m->bunch;
    int g = -1;
    for (int i = 1; i <= m->channels; i++) {
        int candidate = (b->last_channel + i) % m->channels;
        if (learn_selected(snap->mask, candidate)) {
            g = candidate;
            break;
        }
    }
    if (g < 0) return;
    int k = (int)((snap->config >> 8) & 15);
    b->collecting = 1;
    b->gate_channel = g;
    b->gate_k = k > 12 ? 12 : k;
    b->gate_orbit = 0;
    b->gate_length = orbit_length(config_at(m, seq));
    b->gate_tainted = 0;
    b->gate_id = b->next_id++;
    b->last_channel = g;
    if (b->dump)
        fprintf(b->dump, "gate %d channel %d k %d length %d seq %lld\n", b->gate_id, g, b->gate_k,
                b->gate_length, (long long)seq);
}

/* Boundary B, taken just before y[B] is computed */
static void bunch_boundary(eb_model *m, int64_t seq) {
    struct bunch_state *b = m->bunch;
    crossing_t *r = record(m, seq);
    boundary_t snap = boundary_take(m, seq);
    int renumber = r->renumber;
    uint8_t setup[MAX_CHANNELS];
    int finished = -1;
    int64_t discards_before = b->discards_total;

    /* position restarts and setup changes of the commit at B */
    memset(setup, 0, sizeof setup);
    if (r->commit) {
        const config_t *old = &m->previous, *now = &m->active;
        if (orbit_length(old) != orbit_length(now)) renumber = 1;
        if (old->set_limits != now->set_limits) renumber = 1;
        if (r->pattern_commit && now->set_limits) renumber = 1;
        for (int g = 0; g < m->channels; g++) {
            const uint32_t *a = old->channel[g], *c = now->channel[g];
            setup[g] = a[W_COEF01] != c[W_COEF01] || a[W_COEF23] != c[W_COEF23] ||
                       a[W_COEF4] != c[W_COEF4] || (a[W_ALIGN] & 15) != (c[W_ALIGN] & 15) ||
                       a[W_PED_CONFIG] != c[W_PED_CONFIG] || now->load_armed[g] ||
                       memcmp(old->set_coef[g], now->set_coef[g], sizeof old->set_coef[g]) != 0 ||
                       (is_partner(g) && old->input_mode != now->input_mode);
        }
    }
    if (renumber) {
        for (int i = 0; i < INSTALL_SLOTS; i++) {
            install_t *in = &b->install[i];
            if (in->active && !in->running) install_cut(b, in, r->t0 + BUNCH_READ_EARLY, 0);
        }
    }

    /* the install orbit ends here */
    if (b->installing) {
        int g = b->install_channel;
        install_t *in = &b->install[b->install_slot];
        if (renumber || setup[g]) {
            learn_discard(m, b->install_id, renumber ? "install-renumber" : "install-setup");
            install_cut(b, in, INT64_MIN, 0);
        } else {
            finished = g;
            b->installs_total++;
            in->running = 0;
            if (b->dump) {
                dump_values(b->dump, "mean", b->install_id, -1, b->means, b->install_length);
                fflush(b->dump);
            }
            if (m->verbose)
                say(m, "note @%lld: install of channel %d finished at crossing seq %lld",
                    (long long)m->cycle, g, (long long)seq);
        }
        b->installing = 0;
    }

    /* the collecting gate goes on, installs or is discarded */
    if (b->collecting) {
        int g = b->gate_channel;
        const char *why = renumber                          ? "renumber"
                          : setup[g]                        ? "setup"
                          : b->gate_tainted                 ? "sample"
                          : !(snap.config & 1)              ? "enable"
                          : !learn_selected(snap.mask, g)   ? "mask"
                                                            : NULL;
        if (why) {
            learn_discard(m, b->gate_id, why);
            b->collecting = 0;
        } else {
            if (b->dump) dump_values(b->dump, "orbit", b->gate_id, b->gate_orbit, b->orbit_values,
                                     b->gate_length);
            b->gate_orbit++;
            if (b->gate_orbit == 1 << b->gate_k) {
                b->collecting = 0;
                b->installing = 1;
                b->install_channel = g;
                b->install_k = b->gate_k;
                b->install_length = b->gate_length;
                b->install_id = b->gate_id;
                /* The next gate starts collecting in this same orbit and may be handled
                 * before the installing channel at a crossing, so the install keeps its own
                 * copy of the sums. */
                memcpy(b->install_sum, b->sum, sizeof b->install_sum);
                install_open(b, m, g, b->gate_length, r->t0);
            }
        }
    }
    b->gate_tainted = 0;

    /* while a limit is nonzero a gate starts only where the positions are settled */
    b->settled = r->settled;
    if (!b->collecting && (snap.config & 1) && (r->settled || !r->sets_on))
        gate_start(m, &snap, seq);

    /* installed bits: clears win over sets */
    for (int g = 0; g < m->channels; g++) {
        int clear = renumber || setup[g];
        int set = g == finished || (r->commit && m->active.install_armed[g]);
        int value = clear ? 0 : set ? 1 : b->installed[g];
        if (value != b->installed[g]) b->installed_change[g] = r->t0;
        b->installed[g] = (uint8_t)value;
    }

    /* registers follow in T0(B) + 60 to T0(B) + 90 */
    {
        int64_t lo = r->t0 + LEARN_CHANGE_EARLY, hi = r->t0 + LEARN_CHANGE_LATE;
        int64_t added = b->discards_total - discards_before;
        if (finished >= 0) {
            watch_update(&b->install_count, b->install_count.value + 1, lo, hi);
        }
        if (added) {
            watch_update(&b->discard_count, b->discard_count.value + (uint32_t)added, lo, hi);
            b->sticky.unsure = 0;
            watch_update(&b->sticky, 1, lo, hi);
        }
        watch_update(&b->status, learn_status_value(b), lo, hi);
    }
}

/* y[x] from the shifted sum s[x]; r is the record of crossing x */
static int32_t bunch_correct(eb_model *m, crossing_t *r, int g, int64_t s) {
    struct bunch_state *b = m->bunch;
    int64_t value = s;
    r->corr_on[g] = 0;
    r->corr[g] = 0;
    r->y_free[g] = 0;
    if (r->seq >= 0 && b->installed[g] && (config_at(m, r->seq)->channel[g][W_BUNCH] & 1)) {
        int x = r->crossing;
        int16_t corr = b->table[g][x];
        int free = !b->known[g][x];
        int64_t early = r->t0 + BUNCH_READ_EARLY, late = r->t0 + BUNCH_READ_LATE;
        for (int i = 0; i < b->soft_total && i < SOFT_WRITES; i++) {
            const soft_write_t *w = &b->soft[i];
            if (w->channel != g || w->crossing != x) continue;
            if (w->handshake <= late && w->landed >= early &&
                (!w->old_known || w->old_value != corr))
                free = 1;
        }
        r->corr_on[g] = 1;
        r->corr[g] = corr;
        r->y_free[g] = (uint8_t)free;
        value = s - corr;
    }
    if (value < 0) value = 0;
    if (value > 65535) value = 65535;
    return (int32_t)value;
}

/* Result of crossing seq, channel g: free when a y it reads is free, and through the final veto
 * while a free identification may have loaded it */
static void bunch_result(eb_model *m, int64_t seq, int g, int candidate, int veto) {
    struct bunch_state *b = m->bunch;
    crossing_t *r = record(m, seq);
    if (seq <= b->veto_free_until[g] && candidate) r->result_free[g] = 1;
    if (!r->result_free[g]) return;
    if (seq + veto > b->veto_free_until[g]) b->veto_free_until[g] = seq + veto;
    /* one note for every run of free results of a channel */
    if (seq > b->free_noted[g] + 1)
        ambiguous(m, "results of channel %d from crossing seq %lld depend on a correction entry "
                     "that is unknown or written at a free time",
                  g, (long long)seq);
    if (seq > b->free_noted[g]) b->free_noted[g] = seq;
    r->free_results = 1;
    status_result_free(m, seq, g);
}

/* y[x] of channel g already out, but a write reported now may have reached its table read */
static void result_free_late(eb_model *m, int64_t x, int g) {
    crossing_t *rx = record(m, x);
    rx->y_free[g] = 1;
    for (int64_t n = x - 1; n <= x + 1; n++) {
        crossing_t *r = record(m, n);
        if (r->seq != n || !r->resulted || r->result_free[g]) continue;
        r->result_free[g] = 1;
        bunch_result(m, n, g, 1, (int)(config_at(m, n)->global[G_VETO] & 15));
        /* the partner's time word copies the primary's identification */
        if (r->oversampled && !is_partner(g) && g + PHASES < m->channels &&
            !r->result_free[g + PHASES]) {
            r->result_free[g + PHASES] = 1;
            bunch_result(m, n, g + PHASES, 1, (int)(config_at(m, n)->global[G_VETO] & 15));
        }
        for (int i = 0; i < m->frame_count; i++) {
            frame_t *f = &m->frames[(m->frame_head + i) % FRAME_RING];
            if (f->start == r->t0 + 105) f->free = 1;
        }
    }
}

/* Learning of y[x] for channel g */
static void bunch_learn(eb_model *m, int64_t seq, int g, int64_t s, int taint) {
    struct bunch_state *b = m->bunch;
    crossing_t *r = record(m, seq);
    int x = r->crossing;
    if (b->installing && g == b->install_channel && x < b->install_length) {
        install_t *in = &b->install[b->install_slot];
        int32_t mean = round_mean(b->install_sum[x], b->install_k);
        int known = 1;
        for (int i = 0; i < b->soft_total && i < SOFT_WRITES; i++) {
            const soft_write_t *w = &b->soft[i];
            if (w->channel == g && w->crossing == x && w->landed >= r->t0 + BUNCH_READ_EARLY &&
                (!w->new_known || w->new_value != mean))
                known = 0;
        }
        in->prev[x] = b->table[g][x];
        in->prev_known[x] = b->known[g][x];
        in->written[x] = 1;
        in->value[x] = (int16_t)mean;
        in->read_t0[x] = r->t0;
        if (install_end(in, x) > in->last_end) in->last_end = install_end(in, x);
        entry_set(b, g, x, mean, known);
        b->means[x] = mean;
    }
    if (b->collecting && g == b->gate_channel && x < b->gate_length) {
        int32_t v = (int32_t)(s < CORR_MIN ? CORR_MIN : s > CORR_MAX ? CORR_MAX : s);
        if (b->gate_orbit == 0)
            b->sum[x] = v;
        else
            b->sum[x] += v;
        b->orbit_values[x] = v;
        if (taint) b->gate_tainted = 1;
    }
}

/* Register access */
#define TABLE_ADDR_FIELDS 0x80FF0FFFu

static uint32_t table_addr_merge(uint32_t addr, uint32_t data, uint32_t bytes) {
    return ((addr & ~bytes) | (data & bytes)) & TABLE_ADDR_FIELDS;
}

static uint32_t table_addr_step(uint32_t addr) {
    if (!(addr >> 31)) return addr;
    return (addr & ~0xFFFu) | ((addr + 1) & 0xFFF);
}

/* A TABLE_DATA read and its step come before every TABLE_ADDR write whose handshake comes after
 * its AR handshake, so the read uses the address as it stood then (used) and those writes merge
 * with the stepped address (left). A write in the AR cycle itself comes first. */
static void table_read_order(const struct bunch_state *b, int64_t ar, int channels,
                             uint32_t *used, uint32_t *left) {
    int64_t oldest = b->addr_log_total > ADDR_LOG ? b->addr_log_total - ADDR_LOG : 0;
    int64_t k = b->addr_log_total;
    while (k > oldest) {
        const addr_write_t *w = &b->addr_log[(k - 1) % ADDR_LOG];
        if (w->cycle <= ar) break;
        k--;
    }
    uint32_t addr = k == b->addr_log_total ? b->table_addr : b->addr_log[k % ADDR_LOG].before;
    *used = addr;
    /* an access to a channel that the build lacks answers SLVERR and leaves the address alone */
    if ((int)((addr >> 16) & 0xFF) < channels) addr = table_addr_step(addr);
    for (; k < b->addr_log_total; k++) {
        const addr_write_t *w = &b->addr_log[k % ADDR_LOG];
        addr = table_addr_merge(addr, w->data, w->bytes);
    }
    *left = addr;
}

static int bunch_write(eb_model *m, const reg_t *r, uint32_t data, uint32_t strb) {
    struct bunch_state *b = m->bunch;
    uint32_t bytes = byte_mask(strb);
    switch (r->kind) {
    case R_BUNCH: {
        uint32_t *reg = &m->shadow.channel[r->index][W_BUNCH];
        *reg = ((*reg & ~bytes) | (data & bytes)) & channel_fields[W_BUNCH];
        if ((bytes & 2) && (data & 2)) m->shadow.install_armed[r->index] = 1;
        return EB_MODEL_OKAY;
    }
    case R_LEARN_CONFIG:
        b->learn_config = ((b->learn_config & ~bytes) | (data & bytes)) & 0xF01;
        return EB_MODEL_OKAY;
    case R_LEARN_MASK: {
        uint32_t valid = 0;
        for (int bit = 0; bit < 32; bit++)
            if (32 * r->index + bit < m->channels) valid |= 1u << bit;
        uint32_t *reg = &b->learn_mask[r->index];
        *reg = ((*reg & ~bytes) | (data & bytes)) & valid;
        return EB_MODEL_OKAY;
    }
    case R_TABLE_ADDR: {
        addr_write_t *w = &b->addr_log[b->addr_log_total % ADDR_LOG];
        w->cycle = m->cycle;
        w->before = b->table_addr;
        w->data = data;
        w->bytes = bytes;
        b->addr_log_total++;
        b->table_addr = table_addr_merge(b->table_addr, data, bytes);
        b->addr_lo = m->cycle;
        b->addr_hi = m->cycle;
        b->addr_write = 0;
        return EB_MODEL_OKAY;
    }
    case R_TABLE_DATA: {
        int g = (int)((b->table_addr >> 16) & 0xFF), x = (int)(b->table_addr & 0xFFF);
        if (g >= m->channels) return EB_MODEL_SLVERR;
        uint32_t bits = ((strb & 1) ? 0xFFu : 0) | ((strb & 2) ? 0x1F00u : 0);
        int32_t old = b->table[g][x];
        int old_known = b->known[g][x];
        int32_t value = sign_extend(((uint32_t)old & ~bits) | (data & bits), 13);
        int known = old_known || bits == 0x1FFF;
        soft_write_t *w = &b->soft[b->soft_total % SOFT_WRITES];

        w->channel = g;
        w->crossing = x;
        w->old_value = (int16_t)old;
        w->old_known = (uint8_t)old_known;
        w->new_value = (int16_t)value;
        w->new_known = (uint8_t)known;
        w->handshake = m->cycle;
        w->landed = m->cycle + EB_TABLE_RESPONSE_MAX;
        w->responded = 0;
        b->last_write_soft = (int)(b->soft_total % SOFT_WRITES);
        b->soft_total++;

        /* an install write of the entry still in its window may land after this one */
        for (int i = 0; i < INSTALL_SLOTS; i++) {
            const install_t *in = &b->install[i];
            if (in->active && in->channel == g && x < in->length && in->written[x] &&
                m->cycle <= install_end(in, x) && (in->value[x] != value || !known))
                known = 0;
        }
        entry_set(b, g, x, value, known);

        /* y values computed already whose table read may come after this handshake */
        for (int64_t n = m->seq - 8; n <= m->seq; n++) {
            crossing_t *rx = record(m, n);
            if (n < 0 || rx->seq != n || !rx->corr_on[g] || rx->y_free[g] || rx->crossing != x)
                continue;
            if (rx->t0 + BUNCH_READ_LATE < m->cycle || rx->corr[g] == value) continue;
            if (record(m, n + 4)->seq != n + 4) continue;
            result_free_late(m, n, g);
        }
        if (b->table_addr >> 31) {
            b->table_addr = table_addr_step(b->table_addr);
            b->addr_lo = m->cycle;
            b->addr_hi = w->landed;
            b->addr_write = 1;
        }
        return EB_MODEL_OKAY;
    }
    default: return EB_MODEL_SLVERR;
    }
}

static int bunch_read(eb_model *m, const reg_t *r, uint64_t ar_cycle, uint32_t *data,
                      uint32_t *check_mask) {
    struct bunch_state *b = m->bunch;
    int64_t ar = (int64_t)ar_cycle, now = m->cycle;
    *data = 0;
    *check_mask = 0xFFFFFFFF;
    switch (r->kind) {
    case R_STICKY:
        *data = b->sticky.value << 7;
        *check_mask = ~(watch_free_bits(&b->sticky, ar, now) << 7);
        return EB_MODEL_OKAY;
    case R_BUNCH: {
        int g = r->index;
        *data = (m->shadow.channel[g][W_BUNCH] & 1) | ((uint32_t)m->shadow.install_armed[g] << 1) |
                ((uint32_t)b->installed[g] << 8);
        if (b->armed_change[g] + BUNCH_BIT_LATE >= ar && b->armed_change[g] <= now)
            *check_mask &= ~2u;
        if (b->installed_change[g] + BUNCH_BIT_LATE >= ar && b->installed_change[g] <= now)
            *check_mask &= ~0x100u;
        return EB_MODEL_OKAY;
    }
    case R_LEARN_CONFIG: *data = b->learn_config; return EB_MODEL_OKAY;
    case R_LEARN_MASK: *data = b->learn_mask[r->index]; return EB_MODEL_OKAY;
    case R_LEARN_STATUS: {
        uint32_t free = watch_free_bits(&b->status, ar, now);
        *data = b->status.value;
        *check_mask = ~free;
        return EB_MODEL_OKAY;
    }
    case R_INSTALL_COUNT:
        *data = b->install_count.value;
        if (watch_free_bits(&b->install_count, ar, now)) *check_mask = 0;
        return EB_MODEL_OKAY;
    case R_DISCARD_COUNT:
        *data = b->discard_count.value;
        if (watch_free_bits(&b->discard_count, ar, now)) *check_mask = 0;
        return EB_MODEL_OKAY;
    case R_TABLE_ADDR:
        *data = b->table_addr;
        if (b->addr_hi >= ar && b->addr_lo <= now) *check_mask = 0;
        return EB_MODEL_OKAY;
    case R_TABLE_DATA: {
        uint32_t used, left;
        table_read_order(b, ar, m->channels, &used, &left);
        int g = (int)((used >> 16) & 0xFF), x = (int)(used & 0xFFF);
        if (g >= m->channels) {
            *check_mask = 0xFFFFFFFF;
            b->table_addr = left;
            return EB_MODEL_SLVERR;
        }
        int32_t value = b->table[g][x];
        int fixed = b->known[g][x];
        /* a TABLE_ADDR write during the read is ordered after it, so only the step of a
         * TABLE_DATA write still in flight leaves the address open */
        if (b->addr_write && b->addr_hi >= ar && b->addr_lo <= now) fixed = 0;
        /* software writes landing inside the read */
        for (int i = 0; i < b->soft_total && i < SOFT_WRITES; i++) {
            const soft_write_t *w = &b->soft[i];
            if (w->channel == g && w->crossing == x && w->handshake <= now && w->landed >= ar &&
                (!w->old_known || w->old_value != value))
                fixed = 0;
        }
        /* install writes of the entry in their window */
        for (int i = 0; i < INSTALL_SLOTS; i++) {
            const install_t *in = &b->install[i];
            if (!in->active || in->channel != g || x >= in->length) continue;
            if (in->written[x]) {
                if (in->read_t0[x] + BUNCH_READ_EARLY <= now && install_end(in, x) >= ar &&
                    (!in->prev_known[x] || in->prev[x] != value))
                    fixed = 0;
            } else if (in->running && b->installing && b->install_channel == g &&
                       in->start_t0 + (int64_t)PHASES * x + BUNCH_READ_EARLY <= now &&
                       round_mean(b->install_sum[x], b->install_k) != value) {
                fixed = 0;
            }
        }
        *data = (uint32_t)value;
        if (!fixed) {
            *check_mask = 0;
            ambiguous(m, "TABLE_DATA read of channel %d crossing %d (AR at %lld) meets a write in "
                         "flight or an unknown entry",
                      g, x, (long long)ar);
        }
        b->table_addr = left;
        return EB_MODEL_OKAY;
    }
    default: return EB_MODEL_SLVERR;
    }
}

static void bunch_sticky_clear(eb_model *m) {
    watch_clear(&m->bunch->sticky, m->cycle);
}

static void bunch_counters_clear(eb_model *m) {
    watch_clear(&m->bunch->install_count, m->cycle);
    watch_clear(&m->bunch->discard_count, m->cycle);
}

/* 1 with *level updated when the learning-discard term of irq is fixed on this edge */
static int bunch_irq(eb_model *m, int *level) {
    const watched_t *w = &m->bunch->sticky;
    if (watch_free_bits(w, m->cycle - LIVE_SETTLE, m->cycle) & 1) return 0;
    *level |= (int)(w->value & 1);
    return 1;
}

void eb_model_write_response(eb_model *m) {
    struct bunch_state *b = m->bunch;
    if (b->last_write_soft < 0) return;
    soft_write_t *w = &b->soft[b->last_write_soft];
    if (!w->responded) {
        w->responded = 1;
        if (m->cycle < w->landed) w->landed = m->cycle;
        if (b->addr_write && b->addr_lo == w->handshake) b->addr_hi = w->landed;
    }
    b->last_write_soft = -1;
}

int eb_model_is_table_data(eb_model *m, uint32_t addr) {
    (void)m;
    return (addr & 0xFFFC) == A_TABLE_DATA;
}

int eb_model_table_entry(eb_model *m, int channel, int crossing, int *value) {
    struct bunch_state *b = m->bunch;
    if (channel < 0 || channel >= m->channels || crossing < 0 || crossing >= TABLE_DEPTH) return -1;
    *value = b->table[channel][crossing];
    return b->known[channel][crossing];
}

int eb_model_installed(eb_model *m, int channel) {
    if (channel < 0 || channel >= m->channels) return 0;
    return m->bunch->installed[channel];
}

void eb_model_learn_counts(eb_model *m, int64_t *installs, int64_t *discards) {
    if (installs) *installs = m->bunch->installs_total;
    if (discards) *discards = m->bunch->discards_total;
}

uint32_t eb_model_learn_status(eb_model *m) {
    return learn_status_value(m->bunch);
}

static void readout_flag(eb_model *m, int bit, int64_t early, int64_t late) {
    int64_t cleared = m->readout_sticky_cleared[bit];
    if (early > cleared + 4) m->readout_sticky[bit] = 1;
    else if (late >= cleared - 4) m->readout_unknown[bit] = 1;
}

/* Crossing seq of an earlier edge, counting whole crossings back from the current one */
static int64_t seq_at(const eb_model *m, int64_t cycle) {
    const crossing_t *r = record_if(m, m->seq);
    if (!r || cycle >= r->t0) return m->seq;
    return m->seq - (r->t0 - cycle + PHASES - 1) / PHASES;
}

/* Readout events */
#define QUEUE_ENTRIES 16
#define DESCRIPTOR_SLOTS 16
#define HELD_ITEMS (1 + DESCRIPTOR_SLOTS + QUEUE_ENTRIES)
#define RUN_FIFO_ENTRIES 64
#define RUN_COUNT_MAX 65535

static void occupancy_bounds(const eb_model *m, int i, int *queue_upper, int *runs_upper) {
    const accept_t *a = &m->accepts[i];
    int queue = 0, runs = 0, settled = 0;
    int last_run = -1;
    for (int j = i - 1; j >= 0 && settled < 40; j--) {
        const accept_t *b = &m->accepts[j];
        if (b->status == ACC_LOST) continue;
        if (b->status == ACC_QUEUED) {
            if (b->first_beat > a->cycle) {
                queue++;
                settled = 0;
            } else {
                settled++;
            }
        } else if (b->status == ACC_OVERFLOW) {
            if (b->run != last_run) {
                /* a run stays until its last event has left */
                int k = j;
                while (k + 1 < i && m->accepts[k + 1].run == b->run) k++;
                if (m->accepts[k].last_beat > a->cycle) runs++;
                last_run = b->run;
            }
            settled = 0;
        }
    }
    *queue_upper = queue;
    *runs_upper = runs;
}

/* The previous accept is the newest of its run, so the run's first number plus its count is
 * the number after the previous accept's. Run numbers never wrap, so number 0 never joins. */
static int can_join_run(const eb_model *m, int i) {
    if (i == 0) return 0;
    const accept_t *a = &m->accepts[i];
    const accept_t *b = &m->accepts[i - 1];
    return b->status == ACC_OVERFLOW && b->ecr == a->ecr && b->test_pulse == a->test_pulse &&
           b->window == a->window && b->pre == a->pre && b->latency == a->latency &&
           b->zs == a->zs && b->compress == a->compress && a->event == b->event + 1 &&
           b->run_count < RUN_COUNT_MAX;
}

static void assign_run(eb_model *m, int i) {
    accept_t *a = &m->accepts[i];
    if (can_join_run(m, i)) {
        const accept_t *b = &m->accepts[i - 1];
        a->run = b->run;
        a->run_count = b->run_count + 1;
    } else {
        a->run = m->next_run++;
        a->run_count = 1;
    }
}

static int stall_runs(const eb_model *m, int i) {
    int runs = 0, last = -1;
    for (int j = 0; j < i; j++) {
        const accept_t *b = &m->accepts[j];
        if (b->stall_epoch != m->accepts[i].stall_epoch || b->status != ACC_OVERFLOW) continue;
        if (b->run != last) runs++;
        last = b->run;
    }
    return runs;
}

static int stall_first_overflow(const eb_model *m, int i, int *queued_before) {
    int epoch = m->accepts[i].stall_epoch;
    *queued_before = 0;
    for (int j = 0; j < i; j++) {
        const accept_t *b = &m->accepts[j];
        if (b->stall_epoch != epoch) continue;
        if (b->status == ACC_OVERFLOW || b->status == ACC_LOST) return 1;
        if (b->status == ACC_QUEUED) (*queued_before)++;
    }
    return 0;
}

static int lose_accept(eb_model *m, int i) {
    accept_t *a = &m->accepts[i];
    int queue_upper, runs_upper;
    occupancy_bounds(m, i, &queue_upper, &runs_upper);
    int errors = 0;
    if (a->stall_epoch) runs_upper = runs_upper > stall_runs(m, i) ? runs_upper : stall_runs(m, i);
    if (runs_upper < RUN_FIFO_ENTRIES || can_join_run(m, i)) {
        mismatch(m, "accept at edge %lld (event %u, ECR %d, crossing %d) has no event; the queue "
                    "held at most %d and the run FIFO at most %d entries%s",
                 (long long)a->cycle, a->event, a->ecr, a->crossing, queue_upper, runs_upper,
                 can_join_run(m, i) ? ", and it could join the newest run" : "");
        errors++;
    }
    a->status = ACC_LOST;
    if (a->cycle > m->counters_cleared) m->lost_counted++;
    readout_flag(m, 3, a->cycle, a->cycle);
    m->stat[EB_STAT_ACCEPTS_LOST]++;
    return errors;
}

static uint16_t halfword(const uint64_t *beats, int h) {
    return (uint16_t)(beats[2 + h / 4] >> (48 - 16 * (h % 4)));
}

/* Compressed records */
#define COMP_OPTIONS 16
#define COMP_VERBATIM 15
#define COMP_K_MAX 13
#define COMP_RECORD_MAX 140

typedef struct {
    uint64_t *words;
    int capacity; /* in 64-bit words */
    int length;   /* in bits */
} bit_stream_t;

static void bits_put(bit_stream_t *s, uint32_t value, int width) {
    for (int i = width - 1; i >= 0; i--) {
        int word = s->length / 64;
        if (word >= s->capacity) {
            int grown = s->capacity ? 2 * s->capacity : 64;
            s->words = (uint64_t *)realloc(s->words, sizeof(uint64_t) * (size_t)grown);
            memset(s->words + s->capacity, 0, sizeof(uint64_t) * (size_t)(grown - s->capacity));
            s->capacity = grown;
        }
        if ((value >> i) & 1) s->words[word] |= 1ull << (63 - s->length % 64);
        s->length++;
    }
}

/* Reads width bits at *position of a stream of length bits. Returns -1 past the end. */
static int64_t bits_get(const uint64_t *words, int length, int *position, int width) {
    uint32_t value = 0;
    if (*position + width > length) return -1;
    for (int i = 0; i < width; i++, (*position)++)
        value = (value << 1) | (uint32_t)((words[*position / 64] >> (63 - *position % 64)) & 1);
    return value;
}

static uint32_t comp_map(const uint16_t *words, int i) {
    int d = (int)(words[i] & 0x3FFF) - (int)(words[i - 1] & 0x3FFF);
    return d >= 0 ? (uint32_t)(2 * d) : (uint32_t)(-2 * d - 1);
}

static int comp_flag(const uint16_t *words, int window) {
    for (int i = 0; i < window; i++)
        if (words[i] & 0xC000) return 1;
    return 0;
}

/* Length of every option, 0 for 14 */
static void comp_lengths(int window, int zs, const uint16_t *words, int *length) {
    int flag = comp_flag(words, window);
    int result = words[window] != 0;
    for (int k = 0; k <= COMP_K_MAX; k++) {
        int bits = 8 * zs + 4 + 1 + 2 * window * flag + 14 + 1 + 16 * result;
        for (int i = 1; i < window; i++) bits += (int)(comp_map(words, i) >> k) + 1 + k;
        length[k] = bits;
    }
    length[COMP_K_MAX + 1] = 0;
    length[COMP_VERBATIM] = 8 * zs + 4 + 16 * (window + 1);
}

/* The shortest option, the lowest on a tie. *ties counts the options that share its length. */
static int comp_choose(int window, int zs, const uint16_t *words, int *ties) {
    int length[COMP_OPTIONS];
    int best = 0;
    comp_lengths(window, zs, words, length);
    for (int k = 1; k < COMP_OPTIONS; k++)
        if (length[k] && length[k] < length[best]) best = k;
    if (ties) {
        *ties = 0;
        for (int k = 0; k < COMP_OPTIONS; k++) *ties += length[k] == length[best];
    }
    return best;
}

static int comp_encode(bit_stream_t *s, int window, int zs, int channel, const uint16_t *words) {
    int option = comp_choose(window, zs, words, NULL);
    if (zs) bits_put(s, (uint32_t)channel, 8);
    bits_put(s, (uint32_t)option, 4);
    if (option == COMP_VERBATIM) {
        for (int i = 0; i <= window; i++) bits_put(s, words[i], 16);
        return option;
    }
    int flag = comp_flag(words, window);
    bits_put(s, (uint32_t)flag, 1);
    if (flag)
        for (int i = 0; i < window; i++) bits_put(s, words[i] >> 14, 2);
    bits_put(s, words[0] & 0x3FFF, 14);
    for (int i = 1; i < window; i++) {
        uint32_t mapped = comp_map(words, i);
        uint32_t q = mapped >> option;
        for (uint32_t j = 0; j < q; j++) bits_put(s, 0, 1);
        bits_put(s, 1, 1);
        if (option) bits_put(s, mapped & ((1u << option) - 1), option);
    }
    bits_put(s, words[window] != 0, 1);
    if (words[window]) bits_put(s, words[window], 16);
    return option;
}

/* Decodes one record at *position. Returns its option, or -1 with a reason. */
static int comp_decode(const uint64_t *stream, int length, int *position, int window, int zs,
                       int *channel, uint16_t *words, const char **reason) {
    int64_t v;
    *reason = "the stream ends inside the record";
    if (zs) {
        if ((v = bits_get(stream, length, position, 8)) < 0) return -1;
        *channel = (int)v;
    }
    if ((v = bits_get(stream, length, position, 4)) < 0) return -1;
    int option = (int)v;
    if (option == COMP_K_MAX + 1) {
        *reason = "option 14";
        return -1;
    }
    if (option == COMP_VERBATIM) {
        for (int i = 0; i <= window; i++) {
            if ((v = bits_get(stream, length, position, 16)) < 0) return -1;
            words[i] = (uint16_t)v;
        }
        return option;
    }
    int64_t flag = bits_get(stream, length, position, 1);
    if (flag < 0) return -1;
    for (int i = 0; i < window; i++) {
        words[i] = 0;
        if (flag) {
            if ((v = bits_get(stream, length, position, 2)) < 0) return -1;
            words[i] = (uint16_t)(v << 14);
        }
    }
    if ((v = bits_get(stream, length, position, 14)) < 0) return -1;
    int x = (int)v;
    words[0] |= (uint16_t)x;
    for (int i = 1; i < window; i++) {
        uint32_t q = 0;
        for (;;) {
            if ((v = bits_get(stream, length, position, 1)) < 0) return -1;
            if (v) break;
            if (++q > (32766u >> option)) {
                *reason = "a quotient beyond the largest difference";
                return -1;
            }
        }
        uint32_t low = 0;
        if (option && (v = bits_get(stream, length, position, option)) < 0) return -1;
        if (option) low = (uint32_t)v;
        uint32_t mapped = (q << option) | low;
        int d = (mapped & 1) ? -(int)((mapped + 1) / 2) : (int)(mapped / 2);
        x += d;
        if (x < 0 || x > 0x3FFF) {
            *reason = "a difference that leaves the 14-bit range";
            return -1;
        }
        words[i] |= (uint16_t)x;
    }
    int64_t result = bits_get(stream, length, position, 1);
    if (result < 0) return -1;
    words[window] = 0;
    if (result) {
        if ((v = bits_get(stream, length, position, 16)) < 0) return -1;
        words[window] = (uint16_t)v;
    }
    return option;
}

static void put_halfword(uint64_t *beats, int h, uint16_t value) {
    beats[2 + h / 4] |= (uint64_t)value << (48 - 16 * (h % 4));
}

int eb_model_compress_record(int window, int zs, int channel, const uint16_t *words,
                             uint64_t *bits, int *option) {
    bit_stream_t s = {0};
    int chosen = comp_encode(&s, window, zs, channel, words);
    int words_used = (s.length + 63) / 64;
    for (int i = 0; i < words_used; i++) bits[i] = s.words[i];
    if (option) *option = chosen;
    int length = s.length;
    free(s.words);
    return length;
}

int eb_model_decompress_event(const uint64_t *beats, int count, uint64_t *out, int capacity) {
    if (count < 3 || !((beats[1] >> 48) & 1)) return -1;
    int channels = (int)(beats[1] >> 56);
    int window = (int)((beats[1] >> 53) & 7);
    int zs = (int)((beats[1] >> 49) & 1);
    int records = (int)((beats[count - 1] >> 16) & 0xFF);
    int per = window + 1 + zs;
    int halves = records * per;
    int plain = 3 + (halves + 3) / 4;
    int position = 0, previous = -1;
    if (window < 1 || plain > capacity) return -1;
    memset(out, 0, sizeof(uint64_t) * (size_t)plain);
    out[0] = beats[0];
    out[1] = beats[1] & ~(1ull << 48);
    for (int r = 0; r < records; r++) {
        uint16_t words[8];
        const char *reason;
        int channel = r;
        if (comp_decode(beats + 2, (count - 3) * 64, &position, window, zs, &channel, words,
                        &reason) < 0)
            return -1;
        if (channel <= previous || channel >= channels) return -1;
        previous = channel;
        int h = r * per;
        if (zs) put_halfword(out, h++, (uint16_t)channel);
        for (int i = 0; i <= window; i++) put_halfword(out, h++, words[i]);
    }
    out[plain - 1] = (beats[count - 1] & ~0xFFFFFFull) | (uint64_t)plain;
    return plain;
}

int eb_model_compress_event(const uint64_t *beats, int count, uint64_t *out, int capacity) {
    if (count < 3 || ((beats[1] >> 48) & 1)) return -1;
    int window = (int)((beats[1] >> 53) & 7);
    int zs = (int)((beats[1] >> 49) & 1);
    int per = window + 1 + zs;
    int halves = (count - 3) * 4;
    int channels = (int)(beats[1] >> 56);
    int records = 0, previous = -1;
    bit_stream_t s = {0};
    if (window < 1) return -1;

    /* the zero padding of a zero-suppressed event would read as channel 0 again */
    for (int h = 0; h + per <= halves; h += per) {
        uint16_t words[8];
        int channel = zs ? halfword(beats, h) : records;
        if (zs ? channel <= previous : records == channels) break;
        for (int i = 0; i <= window; i++) words[i] = halfword(beats, h + zs + i);
        comp_encode(&s, window, zs, channel, words);
        previous = channel;
        records++;
    }

    int total = 3 + (s.length + 63) / 64;
    if (total > capacity) {
        free(s.words);
        return -1;
    }
    out[0] = beats[0];
    out[1] = beats[1] | (1ull << 48);
    for (int i = 0; i < total - 3; i++) out[2 + i] = s.words[i];
    out[total - 1] = (beats[count - 1] & ~0xFFFFFFull) | ((uint64_t)records << 16) | (uint64_t)total;
    free(s.words);
    return total;
}
/* The pipeline memory holds no defined sample or result word of the crossing of the first BCR
 * after reset for a channel that had no sample in it, so those words are not compared, and with
 * zero suppression such a channel may or may not pass unless a defined word decides it. */
static int word_undefined(const eb_model *m, const accept_t *a, int g, int i) {
    return no_sample(m, i < a->window ? a->central - a->pre + i : a->central, g);
}

static int compare_records(eb_model *m, accept_t *a, const uint64_t *beats, int count) {
    int per = a->window + 1;
    int halves = (count - 3) * 4;
    int errors = 0;

    if (!a->zs) {
        int expected_halves = m->channels * per;
        int expected_beats = (expected_halves + 3) / 4 + 3;
        if (count != expected_beats) {
            mismatch(m, "event %u: %d beats, expected %d (%d channels, window %d)", a->event,
                     count, expected_beats, m->channels, a->window);
            return 1;
        }
        for (int h = 0; h < halves && errors < 8; h++) {
            uint16_t seen = halfword(beats, h);
            uint16_t want = h < expected_halves ? a->expect[h] : 0;
            if (h < expected_halves && h % per == a->window && a->result_free[h / per]) continue;
            if (h < expected_halves && word_undefined(m, a, h / per, h % per)) continue;
            if (seen != want) {
                int g = h / per, i = h % per;
                if (h >= expected_halves)
                    mismatch(m, "event %u: padding halfword %d expected 0000 seen %04x", a->event,
                             h, seen);
                else if (i < a->window)
                    mismatch(m, "event %u (accept edge %lld, crossing %d): channel %d sample of "
                                "crossing index %lld expected %04x seen %04x",
                             a->event, (long long)a->cycle, a->crossing, g,
                             (long long)((a->central - a->pre + i) & 0xFFF), want, seen);
                else
                    mismatch(m, "event %u (accept edge %lld, crossing %d): channel %d result of "
                                "central index %lld expected %04x seen %04x",
                             a->event, (long long)a->cycle, a->crossing, g,
                             (long long)(a->central & 0xFFF), want, seen);
                errors++;
            }
        }
        return errors;
    }

    /* zero suppression: records carry their channel numbers */
    if (a->any_free) {
        ambiguous(m, "event %u: a result word of the central crossing depends on a table write "
                     "whose timing is free, so its records are not compared",
                  a->event);
        return 0;
    }
    int h = 0, previous = -1;
    while (h + per + 1 <= halves && errors < 8) {
        int channel = halfword(beats, h);
        if (channel <= previous || channel >= m->channels) break;
        for (int g = previous + 1; g < channel; g++) {
            if (a->pass[g] == PASS_EITHER) a->pass[g] = 0;
            if (a->pass[g]) {
                mismatch(m, "event %u: channel %d passes zero suppression but has no record",
                         a->event, g);
                errors++;
            }
        }
        if (a->pass[channel] == PASS_EITHER) a->pass[channel] = 1;
        if (!a->pass[channel]) {
            mismatch(m, "event %u: channel %d fails zero suppression but has a record", a->event,
                     channel);
            errors++;
        }
        for (int i = 0; i < per; i++) {
            uint16_t seen = halfword(beats, h + 1 + i);
            uint16_t want = a->expect[channel * per + i];
            if (word_undefined(m, a, channel, i)) continue;
            if (seen != want) {
                mismatch(m, "event %u (accept edge %lld, crossing %d): channel %d %s %d expected "
                            "%04x seen %04x",
                         a->event, (long long)a->cycle, a->crossing, channel,
                         i < a->window ? "sample" : "result", i, want, seen);
                errors++;
            }
        }
        previous = channel;
        h += per + 1;
    }
    for (int g = previous + 1; g < m->channels && errors < 8; g++) {
        if (a->pass[g] == PASS_EITHER) a->pass[g] = 0;
        if (a->pass[g]) {
            mismatch(m, "event %u: channel %d passes zero suppression but has no record", a->event,
                     g);
            errors++;
        }
    }
    if (halves - h >= 4 || halves - h < 0) {
        mismatch(m, "event %u: %d halfwords left after the records (expected padding under 4)",
                 a->event, halves - h);
        errors++;
    }
    for (; h < halves && errors < 8; h++) {
        if (halfword(beats, h) != 0) {
            mismatch(m, "event %u: padding halfword %d is %04x", a->event, h, halfword(beats, h));
            errors++;
        }
    }
    return errors;
}

/* A compressed event is decoded into its uncompressed form, which is held to the expected records
 * like any other event, and the expected records are then coded again and compared bit for bit
 * with what was sent. Words and zero-suppression decisions that the model leaves free are taken
 * from the decoded event before the coding, so only the code itself is judged there. Returns the
 * errors found and sets the record count that the trailer must carry. */
static int compare_compressed(eb_model *m, accept_t *a, const uint64_t *beats, int count,
                              int *records_expected) {
    int window = a->window, zs = a->zs, per = window + 1;
    int stream_bits = (count - 3) * 64;
    int records = (int)((beats[count - 1] >> 16) & 0xFF);
    int position = 0, previous = -1, errors = 0, decoded = 0;
    uint16_t *seen = (uint16_t *)calloc((size_t)(m->channels * per), sizeof(uint16_t));
    uint8_t *present = (uint8_t *)calloc((size_t)m->channels, 1);

    /* decode */
    m->comp_dec_count = 0;
    m->comp_options = 0;
    m->comp_ties = 0;
    for (int r = 0; r < records; r++) {
        uint16_t words[8];
        const char *reason;
        int channel = r;
        int start = position;
        int option = comp_decode(beats + 2, stream_bits, &position, window, zs, &channel, words,
                                 &reason);
        if (option < 0) {
            mismatch(m, "event %u: record %d of %d (from bit %d) cannot be decoded: %s", a->event,
                     r, records, start, reason);
            errors++;
            break;
        }
        if (channel <= previous || channel >= m->channels) {
            mismatch(m, "event %u: record %d carries channel %d after channel %d", a->event, r,
                     channel, previous);
            errors++;
            break;
        }
        int ties;
        comp_choose(window, zs, words, &ties);
        m->comp_options |= 1u << option;
        if (window > 1 && ties > 1) m->comp_ties++;
        if (option == COMP_VERBATIM) m->stat[EB_STAT_COMP_VERBATIM]++;
        if (window > 1 && ties > 1) m->stat[EB_STAT_COMP_TIES]++;
        memcpy(seen + channel * per, words, sizeof(uint16_t) * (size_t)per);
        present[channel] = 1;
        m->comp_dec_channel[decoded] = channel;
        m->comp_dec_end[decoded] = position;
        decoded++;
        previous = channel;
    }
    m->comp_dec_count = decoded;

    /* rebuild the uncompressed event and compare it with the expected records */
    int halves = decoded * (per + zs);
    int plain_count = 3 + (halves + 3) / 4;
    uint64_t *plain = (uint64_t *)calloc((size_t)plain_count, sizeof(uint64_t));
    plain[0] = beats[0];
    plain[1] = beats[1] & ~(1ull << 48);
    for (int r = 0, h = 0; r < decoded; r++) {
        int channel = m->comp_dec_channel[r];
        if (zs) put_halfword(plain, h++, (uint16_t)channel);
        for (int i = 0; i < per; i++) put_halfword(plain, h++, seen[channel * per + i]);
    }
    plain[plain_count - 1] = (beats[count - 1] & ~0xFFFFFFull) | (uint64_t)plain_count;
    if (errors == 0) errors += compare_records(m, a, plain, plain_count);

    /* the expected compressed form, with the free words and decisions as decoded */
    bit_stream_t expect = {0};
    int expected_records = 0;
    free(m->comp_plain);
    m->comp_plain = (uint16_t *)calloc((size_t)(m->channels * (per + 1)), sizeof(uint16_t));
    m->comp_care = (uint8_t *)realloc(m->comp_care, (size_t)(m->channels * (per + 1)));
    m->comp_plain_halves = 0;
    for (int g = 0; g < m->channels; g++) {
        uint16_t words[8];
        int send = 1;
        if (zs) {
            send = a->pass[g] == PASS_EITHER || a->result_free[g] ? present[g] : a->pass[g];
        }
        if (!send) continue;
        int h = m->comp_plain_halves;
        if (zs) {
            m->comp_plain[h] = (uint16_t)g;
            m->comp_care[h++] = 1;
        }
        for (int i = 0; i < per; i++) {
            int free_word = word_undefined(m, a, g, i) || (i == window && a->result_free[g]);
            words[i] = a->expect[g * per + i];
            if (free_word && present[g]) words[i] = seen[g * per + i];
            m->comp_plain[h] = words[i];
            m->comp_care[h++] = (uint8_t)!free_word;
        }
        m->comp_plain_halves = h;
        comp_encode(&expect, window, zs, g, words);
        expected_records++;
    }
    *records_expected = expected_records;

    int expected_count = 3 + (expect.length + 63) / 64;
    int compared = count < expected_count ? count : expected_count;
    for (int b = 0; b < compared - 3 && errors < 8; b++) {
        uint64_t want = expect.words ? expect.words[b] : 0;
        if (beats[2 + b] == want) continue;
        uint64_t diff = beats[2 + b] ^ want;
        int bit = 64 * b;
        while (!((diff >> (63 - bit % 64)) & 1)) bit++;
        int r = 0;
        while (r < decoded && m->comp_dec_end[r] <= bit) r++;
        mismatch(m, "event %u (accept edge %lld, crossing %d, window %d%s): record beat %d "
                    "expected %016llx seen %016llx, first differing bit %d (%s)",
                 a->event, (long long)a->cycle, a->crossing, window,
                 zs ? ", zero suppression" : "", b, (unsigned long long)want,
                 (unsigned long long)beats[2 + b], bit,
                 bit >= expect.length  ? "padding"
                 : r < decoded ? "in a decoded record"
                               : "after the decoded records");
        errors++;
        break;
    }
    if (count != expected_count) {
        mismatch(m, "event %u: %d beats, expected %d for %d compressed records of %d bits",
                 a->event, count, expected_count, expected_records, expect.length);
        errors++;
    }

    m->stat[EB_STAT_COMP_EVENTS]++;
    m->stat[EB_STAT_COMP_RECORDS] += decoded;
    m->stat[EB_STAT_COMP_BITS] += decoded ? m->comp_dec_end[decoded - 1] : 0;
    m->stat[EB_STAT_COMP_BEATS] += count - 3;
    m->stat[EB_STAT_COMP_PLAIN_BEATS] += plain_count - 3;
    free(expect.words);
    free(plain);
    free(seen);
    free(present);
    return errors;
}

/* The compressed event as sent and the uncompressed event of its accept as the model expects
 * it, with a mask of the bits that the model fixes */
static void comp_dump_event(eb_model *m, const uint64_t *beats, int count, uint64_t header0,
                            uint64_t header1, uint64_t trailer) {
    FILE *f = m->comp_dump;
    int halves = m->comp_plain_halves;
    int plain = 3 + (halves + 3) / 4;
    fprintf(f, "event %u %d\nseen", (uint32_t)((beats[0] >> 16) & 0xFFFFFF),
            (int)((beats[0] >> 40) & 0xFF));
    for (int b = 0; b < count; b++) fprintf(f, " %016llx", (unsigned long long)beats[b]);
    fprintf(f, "\nplain %016llx %016llx", (unsigned long long)header0,
            (unsigned long long)(header1 & ~(1ull << 48)));
    for (int b = 0; b < plain - 3; b++) {
        uint64_t word = 0;
        for (int h = 4 * b; h < 4 * b + 4 && h < halves; h++)
            word |= (uint64_t)m->comp_plain[h] << (48 - 16 * (h % 4));
        fprintf(f, " %016llx", (unsigned long long)word);
    }
    fprintf(f, " %016llx\ncare ffffffffffffffff ffffffffffffffff",
            (unsigned long long)((trailer & ~0xFFFFFFull) | (uint64_t)plain));
    for (int b = 0; b < plain - 3; b++) {
        uint64_t word = 0;
        for (int h = 4 * b; h < 4 * b + 4; h++)
            if (h >= halves || m->comp_care[h]) word |= 0xFFFFull << (48 - 16 * (h % 4));
        fprintf(f, " %016llx", (unsigned long long)word);
    }
    fprintf(f, " ffffffffffffffff\n");
}

int eb_model_comp_dump(eb_model *m, const char *path) {
    if (m->comp_dump) fclose(m->comp_dump);
    m->comp_dump = NULL;
    if (!path || !*path) return 0;
    m->comp_dump = fopen(path, "w");
    if (!m->comp_dump) return -1;
    fprintf(m->comp_dump, "eb-comp-dump 1 %d\n", m->channels);
    return 0;
}

int eb_model_event_options(eb_model *m) {
    return (int)m->comp_options;
}

int eb_model_event_ties(eb_model *m) {
    return m->comp_ties;
}

static int check_event(eb_model *m, const uint64_t *beats, int count) {
    int errors = 0;
    uint64_t b0 = beats[0];
    uint64_t b1 = count > 1 ? beats[1] : 0;
    uint64_t tr = beats[count - 1];
    uint32_t event = (uint32_t)((b0 >> 16) & 0xFFFFFF);
    int ecr = (int)((b0 >> 40) & 0xFF);

    if (count < 3) {
        mismatch(m, "event of %d beats (minimum 3), first beat %016llx", count,
                 (unsigned long long)b0);
        return 1;
    }
    if ((b0 >> 56) != 0xEB || ((b0 >> 48) & 0xFF) != (uint64_t)m->event_version || ((b0 >> 12) & 0xF)) {
        mismatch(m, "event header beat 0 %016llx has a wrong marker, version or zero field",
                 (unsigned long long)b0);
        errors++;
    }

    /* find its accept, skipping lost ones */
    while (m->accept_head < m->accept_count) {
        accept_t *a = &m->accepts[m->accept_head];
        if (a->event == event && a->ecr == ecr) break;
        errors += lose_accept(m, m->accept_head);
        m->lost_since_event++;
        m->accept_head++;
    }
    if (m->accept_head >= m->accept_count) {
        mismatch(m, "event %u ECR %d (beat 0 %016llx) has no pending accept", event, ecr,
                 (unsigned long long)b0);
        return errors + 1;
    }
    int i = m->accept_head++;
    accept_t *a = &m->accepts[i];
    a->first_beat = m->beat_first;
    a->last_beat = m->cycle;

    int flags = (int)((b1 >> 32) & 0xFF);
    int trailer_flags = (int)((tr >> 48) & 0xFF);
    int overflow = flags & 1;
    int data_lost = (flags >> 1) & 1;
    int lost_flag = (flags >> 2) & 1;
    int empty = overflow || data_lost;
    m->stat[EB_STAT_EVENTS]++;
    if (lost_flag != (m->lost_since_event > 0)) {
        mismatch(m, "event %u (accept edge %lld): accept-lost flag %d, expected %d (%d accepts lost "
                    "since the previous event)",
                 event, (long long)a->cycle, lost_flag, m->lost_since_event > 0,
                 m->lost_since_event);
        errors++;
    }
    m->lost_since_event = 0;

    m->readout_change = m->cycle;
    if (m->cycle > m->counters_cleared) {
        m->events_sent++;
        if (data_lost) m->data_lost_sent++;
    }
    if (data_lost) readout_flag(m, 4, a->cycle, m->beat_first);
    if (overflow) {
        int queue_upper, runs_upper;
        if (a->cycle > m->counters_cleared) m->overflow_counted++;
        readout_flag(m, 2, a->cycle, a->cycle);
        occupancy_bounds(m, i, &queue_upper, &runs_upper);
        a->status = ACC_OVERFLOW;
        assign_run(m, i);
        m->stat[EB_STAT_EVENTS_OVERFLOW]++;
        if (queue_upper < QUEUE_ENTRIES && runs_upper < RUN_FIFO_ENTRIES && !a->stall_epoch) {
            mismatch(m, "event %u (accept edge %lld) is an overflow event but the queue held at most "
                        "%d entries and the run FIFO at most %d",
                     event, (long long)a->cycle, queue_upper, runs_upper);
            errors++;
        }
        if (a->stall_epoch) {
            int queued_before;
            int earlier = stall_first_overflow(m, i, &queued_before);
            if (!earlier && queued_before < QUEUE_ENTRIES) {
                mismatch(m, "event %u overflowed after only %d queued accepts with the stream held",
                         event, queued_before);
                errors++;
            }
            /* no item leaves the output stage or a descriptor slot while the stream is held */
            if (!earlier && queued_before > HELD_ITEMS) {
                mismatch(m, "event %u overflowed only after %d queued accepts with the stream held "
                            "(the output stage, %d descriptor slots and %d queue entries hold %d)",
                         event, queued_before, DESCRIPTOR_SLOTS, QUEUE_ENTRIES, HELD_ITEMS);
                errors++;
            }
            /* runs cannot leave while the stream is held, so every run of the stall still waits */
            if (a->run_count == 1 && stall_runs(m, i) >= RUN_FIFO_ENTRIES) {
                mismatch(m, "event %u (accept edge %lld) opened overflow run %d with the stream held "
                            "(expected the accept lost)",
                         event, (long long)a->cycle, stall_runs(m, i) + 1);
                errors++;
            }
        }
    } else {
        a->status = ACC_QUEUED;
        if (a->stall_epoch) {
            int queued_before;
            if (stall_first_overflow(m, i, &queued_before)) {
                mismatch(m, "event %u (accept edge %lld) was queued after an earlier accept "
                            "overflowed with the stream held",
                         event, (long long)a->cycle);
                errors++;
            }
        }
        if (a->data_lost_required && !data_lost) {
            mismatch(m, "event %u (accept edge %lld, central index %lld) needs rows not written "
                        "since reset but has no data-lost flag",
                     event, (long long)a->cycle, (long long)(a->central & 0xFFF));
            errors++;
        }
        if (data_lost) {
            /* the copy is decided before the first beat turns valid */
            int64_t latest = seq_at(m, m->beat_first);
            int64_t age = latest - (a->central - a->pre);
            int limit = m->slices == 16 ? 125 : 126;
            m->stat[EB_STAT_EVENTS_DATA_LOST]++;
            if (!a->data_lost_required && age <= limit && latest - a->seq <= 1024) {
                mismatch(m, "event %u (accept edge %lld, crossing seq %lld) has the data-lost flag "
                            "but its first beat was valid in crossing seq %lld, when its oldest row "
                            "was %lld crossings old (limit %d)",
                         event, (long long)a->cycle, (long long)a->seq, (long long)latest,
                         (long long)age, limit);
                errors++;
            }
        }
    }

    /* records first, because a compressed event's record count can depend on them */
    int records = 0;
    m->comp_options = 0;
    m->comp_ties = 0;
    m->comp_dec_count = 0;
    if (!empty && a->expect) {
        if (a->compress)
            errors += compare_compressed(m, a, beats, count, &records);
        else
            errors += compare_records(m, a, beats, count);
    }

    /* header and trailer fields */
    int expected_crossing = overflow ? 0 : a->crossing;
    if ((int)(b0 & 0xFFF) != expected_crossing) {
        mismatch(m, "event %u: crossing %d expected %d", event, (int)(b0 & 0xFFF),
                 expected_crossing);
        errors++;
    }
    int expected_flags = overflow | (data_lost << 1) | (lost_flag << 2) | (a->test_pulse << 3) |
                         ((a->zs && !empty) << 4) | (empty << 5);
    uint64_t expect1 = ((uint64_t)m->channels << 56) | ((uint64_t)a->window << 53) |
                       ((uint64_t)a->pre << 50) | ((uint64_t)a->zs << 49) |
                       ((uint64_t)a->compress << HEADER1_COMPRESS) |
                       ((uint64_t)a->latency << 40) | ((uint64_t)expected_flags << 32) |
                       ((uint64_t)(empty ? 0 : a->oversampled) << HEADER1_MODE) |
                       ((uint64_t)(empty ? 0 : a->set) << 28) |
                       ((uint64_t)(empty ? 0 : (a->central & 0xFFF)) << 16);
    if (b1 != expect1) {
        mismatch(m, "event %u (accept edge %lld, crossing %d): header beat 1 expected %016llx seen "
                    "%016llx",
                 event, (long long)a->cycle, a->crossing, (unsigned long long)expect1,
                 (unsigned long long)b1);
        errors++;
    }
    uint64_t expect_trailer = (0xE0ull << 56) | ((uint64_t)expected_flags << 48) |
                              ((uint64_t)event << 24) | ((uint64_t)records << 16) |
                              (uint64_t)count;
    if (tr != expect_trailer || trailer_flags != flags) {
        mismatch(m, "event %u: trailer expected %016llx seen %016llx", event,
                 (unsigned long long)expect_trailer, (unsigned long long)tr);
        errors++;
    }
    if (empty && count != 3) {
        mismatch(m, "event %u is empty but has %d beats", event, count);
        errors++;
    }
    if (m->comp_dump && a->compress && !empty && a->expect)
        comp_dump_event(m, beats, count, (0xEBull << 56) | ((uint64_t)m->event_version << 48) |
                        ((uint64_t)ecr << 40) | ((uint64_t)event << 16) |
                        (uint64_t)expected_crossing, expect1, expect_trailer);
    if (!empty && a->set) m->stat[EB_STAT_SET_EVENTS + a->set - 1]++;

    if (m->verbose)
        say(m, "note @%lld: event %u ECR %d crossing %d flags %02x beats %d", (long long)m->cycle,
            event, ecr, a->crossing, flags, count);

    status_layout(m, a);
    free(a->expect);
    free(a->pass);
    free(a->result_free);
    a->expect = NULL;
    a->pass = NULL;
    a->result_free = NULL;
    return errors;
}

int eb_model_beat(eb_model *m, uint64_t data, int last, uint64_t valid_since) {
    clear_message(m);
    if (m->beat_count == m->beat_capacity) {
        m->beat_capacity = m->beat_capacity ? 2 * m->beat_capacity : 4096;
        m->beats = (uint64_t *)realloc(m->beats, sizeof(uint64_t) * (size_t)m->beat_capacity);
    }
    /* the copy of an event ends before its first beat turns valid */
    if (m->beat_count == 0) m->beat_first = (int64_t)valid_since;
    m->beats[m->beat_count++] = data;
    status_beat(m);
    if (!last) return 0;
    int64_t before = m->stat[EB_STAT_MISMATCHES];
    check_event(m, m->beats, m->beat_count);
    status_event(m);
    m->beat_count = 0;
    return (int)(m->stat[EB_STAT_MISMATCHES] - before);
}

int eb_model_events_pending(eb_model *m) {
    return m->accept_count - m->accept_head;
}

int eb_model_finish(eb_model *m) {
    clear_message(m);
    if (m->bunch->dump) fflush(m->bunch->dump);
    int64_t before = m->stat[EB_STAT_MISMATCHES];
    if (m->beat_count) mismatch(m, "stream ended inside an event (%d beats)", m->beat_count);
    status_finish(m);
    return (int)(m->stat[EB_STAT_MISMATCHES] - before);
}

const char *eb_model_message(eb_model *m) {
    return m->message;
}

int eb_model_message_length(eb_model *m) {
    return m->message_length;
}

int64_t eb_model_stat(eb_model *m, int which) {
    if (which < 0 || which >= NUM_STATS) return 0;
    return m->stat[which];
}

int eb_model_phase(eb_model *m) {
    return m->phase;
}

int eb_model_crossing(eb_model *m) {
    return m->crossing;
}

int64_t eb_model_seq(eb_model *m) {
    return m->in_reset ? -1 : m->seq;
}

int eb_model_synchronized(eb_model *m) {
    return m->synchronized;
}

int eb_model_lane_state(eb_model *m, int lane) {
    if (lane < 0 || lane >= m->slices) return 0;
    return m->lane[lane].state;
}

int eb_model_orbit_length(eb_model *m) {
    return orbit_length(config_at(m, m->seq));
}

int64_t eb_model_t0(eb_model *m, int64_t seq) {
    const crossing_t *r = record_if(m, seq);
    return r ? r->t0 : -1;
}

int64_t eb_model_pattern_free(eb_model *m) {
    int64_t holdoff_end = m->holdoff_from + 128, copy_end = m->pattern_from + 256;
    return holdoff_end > copy_end ? holdoff_end : copy_end;
}

int eb_model_channel_flag(eb_model *m, int channel) {
    if (channel < 0 || channel >= m->channels) return 0;
    return m->channel_flag[channel];
}

int eb_model_result(eb_model *m, int64_t seq, int channel) {
    const crossing_t *r = record_if(m, seq);
    if (!r || !r->resulted || channel < 0 || channel >= m->channels) return -1;
    return r->result[channel];
}

int eb_model_sample(eb_model *m, int64_t seq, int channel) {
    const crossing_t *r = record_if(m, seq);
    if (!r || !r->processed || channel < 0 || channel >= m->channels) return -1;
    return r->sample[channel];
}

int eb_model_crossing_of(eb_model *m, int64_t seq) {
    const crossing_t *r = record_if(m, seq);
    return r ? r->crossing : -1;
}

int eb_model_valid_of(eb_model *m, int64_t seq) {
    const crossing_t *r = record_if(m, seq);
    return r ? r->sync : -1;
}

int eb_model_position_of(eb_model *m, int64_t seq) {
    const crossing_t *r = record_if(m, seq);
    return r ? r->position : -1;
}

int eb_model_set_of(eb_model *m, int64_t seq) {
    const crossing_t *r = record_if(m, seq);
    return r ? r->set : -1;
}

int eb_model_oversampled_of(eb_model *m, int64_t seq) {
    const crossing_t *r = record_if(m, seq);
    return r ? r->oversampled : -1;
}

int eb_model_settled_of(eb_model *m, int64_t seq) {
    const crossing_t *r = record_if(m, seq);
    return r ? r->settled : -1;
}

int eb_model_jet_element(eb_model *m, int64_t seq, int element) {
    const crossing_t *r = record_if(m, seq);
    if (!r || !r->objects_known || element < 0 || element >= m->channels / 4) return -1;
    return r->jet[element];
}

int eb_model_seed_threshold_of(eb_model *m, int64_t seq) {
    const crossing_t *r = record_if(m, seq);
    return r && r->objects_known ? r->seed_threshold : -1;
}

int eb_model_object_count(eb_model *m, int64_t seq, int column) {
    const crossing_t *r = record_if(m, seq);
    if (!r || !r->objects_known || column < 0 || column >= m->object_lanes) return -1;
    return r->object_count[column];
}

int eb_model_object_slot(eb_model *m, int64_t seq, int column, int slot) {
    const crossing_t *r = record_if(m, seq);
    if (!r || !r->objects_known || column < 0 || column >= m->object_lanes || slot < 0 ||
        slot >= OBJECT_SLOTS)
        return -1;
    return (int)r->object_slot[column][slot];
}

/* Status registers and busy
 *
 * The specification fixes what PED_VALUE, PED_AVERAGE, RATE and SPY_DATA return and when busy is
 * set, but not the cycle in which a change shows. Reads are therefore checked once the crossings
 * around them have been processed, against every value that an allowed timing gives, and busy
 * is checked only where its bounds settle it. */

#define PED_HISTORY 64
#define PED_STALE 6            /* crossings before the AR crossing whose tracker state may show */
#define RATE_HISTORY 4096
#define RATE_LATENCY_MAX 15    /* crossings between a crossing and the gate boundary that counts it */
#define RATE_PHASES 16
#define RATE_COPY_LATE (15 * 11)
#define RATE_IRREGULAR 32
#define SPY_CAPTURES 8
#define SPY_REACH_EARLY (-6)   /* trigger and arm reach, in cycles from the edge that sees them */
#define SPY_REACH_LATE 15
#define SPY_FREEZE_LATE 15
#define BUSY_LAG 8
#define BUSY_UNSAMPLED (-2)
#define BUSY_CONFIGS 16    /* the last rows of the first 128 crossings are written by then */

enum {
    STATUS_PED_COMPARED,
    STATUS_RATE_COMPARED,
    STATUS_RATE_OPEN,
    STATUS_SPY_COMPARED,
    STATUS_SPY_FROZEN,
    STATUS_BUSY_HIGH,
    STATUS_BUSY_LOW,
    STATUS_READS_OPEN,
    NUM_STATUS_STATS
};

enum { PENDING_PED_VALUE, PENDING_PED_AVERAGE, PENDING_RATE, PENDING_SPY };

typedef struct {
    int kind;
    int channel;
    int slice;
    uint32_t address;
    int capture;
    int gate;
    int epoch;
    int64_t ar_cycle;
    int64_t r_cycle;
    int64_t ar_seq;
    int64_t r_seq;
    uint32_t seen;
} pending_read_t;

typedef struct {
    int64_t seq;
    int32_t p_before[MAX_CHANNELS];
    int32_t a_before[MAX_CHANNELS];
    int32_t p_after[MAX_CHANNELS];
    int32_t a_after[MAX_CHANNELS];
} ped_row_t;

typedef struct {
    int64_t seq;
    int64_t orbit;
    int gate_span;
} irregular_t;

typedef struct {
    int source;
    int post;
    int64_t x_lo;
    int count;            /* trigger crossing candidates x_lo .. x_lo + count - 1 */
    uint32_t plausible;
    int64_t start_lo;     /* first crossing recorded since the arm, start_lo .. start_hi */
    int64_t start_hi;
    int ready;
    int64_t freeze[4];
    uint16_t words[4][MAX_SLICES][32][16];
    uint8_t free[4][MAX_SLICES][32][16];
} spy_capture_t;

/* Readout items (a queue entry or a run) and derandomizer groups, in accept order */
typedef struct {
    int64_t arrived;      /* its first accept */
    int64_t started;      /* the first beat of its first event turned valid */
    int64_t completed;    /* the trailer of its last event left */
    int queued_before;    /* queue entries among the items before it */
    int runs_before;
} busy_item_t;

typedef struct {
    int64_t arrived;
    int64_t words_through; /* reservations of this and every earlier event with records */
    int item;
} busy_record_t;

typedef struct {
    int64_t arrived;
    int64_t started;
    int64_t loaded;       /* loaded by the edge that sends this beat */
    int64_t unblocked;    /* max(started, edge freeing a record buffer for it) */
    int64_t freeable;     /* max(arrived, edge freeing a record buffer for it) */
    int words;
} busy_group_t;

struct status_state {
    int check_reads;
    int check_busy;

    /* reads */
    pending_read_t *pending;
    int pending_count;
    int pending_capacity;
    int last_kind;
    int last_channel;
    int last_slice;
    uint32_t last_address;
    int64_t last_ar;
    int64_t last_cycle;
    int64_t stat[NUM_STATUS_STATS];

    /* pedestal history */
    ped_row_t ped[PED_HISTORY];
    int64_t last_seq;

    /* rate meter: crossing times, orbits and running hit counts */
    int64_t rate_seq[RATE_HISTORY];
    int64_t rate_t0[RATE_HISTORY];
    int64_t rate_orbit[RATE_HISTORY];
    uint8_t rate_boundary[RATE_HISTORY];
    uint32_t rate_hits[RATE_HISTORY][MAX_CHANNELS];
    uint8_t rate_free[RATE_HISTORY][MAX_CHANNELS];
    int64_t rate_free_marks;
    int64_t rate_counted;
    int previous_crossing;
    uint32_t rate_config;
    irregular_t irregular[RATE_IRREGULAR];
    int irregular_count;
    uint16_t rate_plausible[RATE_LATENCY_MAX + 1]; /* bit f: phase f of the gate grid */
    int rate_gate;
    int rate_epoch;

    /* spy */
    spy_capture_t capture[SPY_CAPTURES];
    int capture_next;
    int current;          /* capture of the trigger since the last arm, or -1 */
    int64_t start_lo;
    int64_t start_hi;
    int source;
    int accepts_seen;

    /* busy */
    int64_t base_cycle;
    int8_t *busy_seen;
    int64_t busy_capacity;
    int64_t busy_evaluated;
    int accepts_resolved;
    int last_run;
    busy_item_t *items;
    int item_count;
    int item_capacity;
    int queued_total;
    int runs_total;
    busy_record_t *records;
    int record_count;
    int record_capacity;
    busy_group_t *groups;
    int group_count;
    int group_capacity;
    int64_t group_sent[2];    /* last beats of the two latest groups with halfwords */
    int layout_accept;
    int layout_halves[MAX_SLICES];
    int64_t *event_beats;
    int event_beat_count;
    int event_beat_capacity;
    int64_t busy_fall;    /* the reset rule holds busy high before this edge */
    uint32_t busy_config;              /* active now */
    uint32_t busy_configs[BUSY_CONFIGS]; /* each one active from its commit on */
    int64_t busy_changes[BUSY_CONFIGS];
    int busy_config_count;
    uint32_t wrong_config;
    int64_t wrong_from;
    int64_t wrong_to;
    int wrong_expected;
    int wrong_seen_x;
    char wrong_text[200];
    uint8_t certain[BUSY_LAG + 1];
    uint8_t possible[BUSY_LAG + 1];
    struct {
        int group_arrived, group_loaded, group_started, group_unblocked, group_freeable;
        int64_t words_arrived, words_loaded, words_started, words_unblocked, words_freeable;
        int item_arrived, item_started, item_completed;
        int record_fit;
    } sweep;
};

static struct status_state *status_new(void) {
    return (struct status_state *)calloc(1, sizeof(struct status_state));
}

static int64_t floor_div(int64_t a, int64_t b) {
    return a >= 0 ? a / b : -((-a + b - 1) / b);
}

/* Crossing seq of a recent edge, from the timing ring */
static int64_t status_seq_of(const eb_model *m, int64_t cycle) {
    if (m->cycle - cycle >= TIMING_RING || cycle > m->cycle) return m->seq;
    const timing_t *t = &m->timing[(uint64_t)cycle & (TIMING_RING - 1)];
    return t->valid ? t->seq : m->seq;
}

static void grow(void **buffer, int *capacity, int needed, size_t size) {
    if (needed <= *capacity) return;
    int next = *capacity ? *capacity : 256;
    while (next < needed) next *= 2;
    *buffer = realloc(*buffer, size * (size_t)next);
    *capacity = next;
}

/* Busy: bounds on the derandomizer fill, the accept queue and the run FIFO from the accepts and
 * the beats seen */
#define TAKEN_AHEAD (1 + DESCRIPTOR_SLOTS + 1)

static int busy_group_slices(const eb_model *m) {
    return m->slices == 16 ? 4 : 2;
}

static int busy_word_beats(const eb_model *m) {
    return m->slices == 16 ? 16 : 8;
}

static void busy_sweep_reset(struct status_state *st) {
    memset(&st->sweep, 0, sizeof st->sweep);
}

static int queued_before(const struct status_state *st, int item) {
    return item < st->item_count ? st->items[item].queued_before : st->queued_total;
}

static int runs_before(const struct status_state *st, int item) {
    return item < st->item_count ? st->items[item].runs_before : st->runs_total;
}

typedef struct {
    int64_t fill_lower;
    int64_t fill_upper;
    int queue_lower;
    int queue_upper;
    int runs_lower;
    int runs_upper;
} busy_bounds_t;

static void busy_advance(eb_model *m, int64_t t) {
    struct status_state *st = m->status;
    const busy_group_t *g = st->groups;
    const busy_item_t *item = st->items;
    int n = st->group_count;
    int64_t capacity = (int64_t)m->slices * 512 / busy_word_beats(m);

    while (st->sweep.group_arrived < n && g[st->sweep.group_arrived].arrived <= t)
        st->sweep.words_arrived += g[st->sweep.group_arrived++].words;
    while (st->sweep.group_loaded < n && g[st->sweep.group_loaded].loaded <= t)
        st->sweep.words_loaded += g[st->sweep.group_loaded++].words;
    while (st->sweep.group_started < n && g[st->sweep.group_started].started <= t)
        st->sweep.words_started += g[st->sweep.group_started++].words;
    while (st->sweep.group_unblocked < n && g[st->sweep.group_unblocked].unblocked <= t)
        st->sweep.words_unblocked += g[st->sweep.group_unblocked++].words;
    while (st->sweep.group_freeable < n && g[st->sweep.group_freeable].freeable <= t)
        st->sweep.words_freeable += g[st->sweep.group_freeable++].words;

    while (st->sweep.item_arrived < st->item_count && item[st->sweep.item_arrived].arrived <= t)
        st->sweep.item_arrived++;
    while (st->sweep.item_started < st->item_count && item[st->sweep.item_started].started <= t)
        st->sweep.item_started++;
    while (st->sweep.item_completed < st->item_count &&
           item[st->sweep.item_completed].completed <= t)
        st->sweep.item_completed++;

    while (st->sweep.record_fit < st->record_count &&
           st->records[st->sweep.record_fit].words_through <= capacity + st->sweep.words_freeable)
        st->sweep.record_fit++;
}

static void busy_bounds(eb_model *m, busy_bounds_t *b) {
    struct status_state *st = m->status;
    int64_t word = busy_word_beats(m);
    int arrived = st->sweep.item_arrived;
    int frontier = arrived;

    b->fill_upper = (st->sweep.words_arrived - st->sweep.words_loaded) * word;
    b->fill_lower = (st->sweep.words_started - st->sweep.words_unblocked) * word;

    /* Items are taken in order. One still waits when the derandomizer cannot have had room for
     * it, or when every descriptor slot and the output stage may be full. One extra item is
     * allowed there because the output stage may let go of an item while its trailer waits. */
    if (st->sweep.record_fit < st->record_count &&
        st->records[st->sweep.record_fit].item < frontier)
        frontier = st->records[st->sweep.record_fit].item;
    if (st->sweep.item_completed + TAKEN_AHEAD < frontier)
        frontier = st->sweep.item_completed + TAKEN_AHEAD;
    if (frontier < st->sweep.item_started) frontier = st->sweep.item_started;

    b->queue_lower = queued_before(st, arrived) - queued_before(st, frontier);
    b->runs_lower = runs_before(st, arrived) - runs_before(st, frontier);
    b->queue_upper = queued_before(st, arrived) - queued_before(st, st->sweep.item_started);
    b->runs_upper = runs_before(st, arrived) - runs_before(st, st->sweep.item_started);
}

/* level, queue and run FIFO rules */
static void busy_conditions(uint32_t config, const busy_bounds_t *b, int *certain,
                            int *possible) {
    int64_t level = config & 0xFFFF;
    int queue = (int)((config >> 16) & 0x1F);
    *certain = b->fill_lower >= level || b->queue_lower >= queue || b->runs_lower > 0;
    *possible = b->fill_upper >= level || b->queue_upper >= queue || b->runs_upper > 0;
}

static void busy_report(eb_model *m) {
    struct status_state *st = m->status;
    if (st->wrong_from < 0) return;
    mismatch(m, "busy expected %d seen %s on edges %lld to %lld (at the first: %s, BUSY_CONFIG "
                "%08x)",
             st->wrong_expected, st->wrong_seen_x ? "x" : st->wrong_expected ? "0" : "1",
             (long long)st->wrong_from, (long long)st->wrong_to, st->wrong_text, st->wrong_config);
    st->wrong_from = -1;
    st->wrong_seen_x = 0;
}

static void busy_evaluate(eb_model *m, int64_t until) {
    struct status_state *st = m->status;
    for (int64_t t = st->busy_evaluated + 1; t <= until; t++) {
        int certain, possible;
        int64_t offset = t - st->base_cycle;
        busy_bounds_t b;
        busy_advance(m, t);
        busy_bounds(m, &b);

        /* the settings active at edge t */
        int k = st->busy_config_count - 1;
        while (k > 0 && k > st->busy_config_count - BUSY_CONFIGS &&
               st->busy_changes[k % BUSY_CONFIGS] > t)
            k--;
        uint32_t config = st->busy_configs[k % BUSY_CONFIGS];
        busy_conditions(config, &b, &certain, &possible);

        memmove(st->certain, st->certain + 1, BUSY_LAG);
        memmove(st->possible, st->possible + 1, BUSY_LAG);
        st->certain[BUSY_LAG] = (uint8_t)certain;
        st->possible[BUSY_LAG] = (uint8_t)possible;
        st->busy_evaluated = t;
        if (offset < BUSY_LAG || offset >= st->busy_capacity) continue;
        int all_certain = 1, none_possible = 1;
        for (int i = 0; i <= BUSY_LAG; i++) {
            all_certain &= st->certain[i];
            if (st->possible[i]) none_possible = 0;
        }
        /* The reset rule is exact, so it stays out of the lag window of the other rules. */
        int reset_high = t < st->busy_fall;
        int seen = st->busy_seen[offset];
        int expected = reset_high || all_certain ? 1 : none_possible ? 0 : -1;
        if (seen == BUSY_UNSAMPLED || expected < 0) busy_report(m);
        if (seen == BUSY_UNSAMPLED || expected < 0) continue;
        if (expected && !reset_high) st->stat[STATUS_BUSY_HIGH]++;
        if (!expected) st->stat[STATUS_BUSY_LOW]++;
        if (seen == expected) {
            busy_report(m);
            continue;
        }
        /* one mismatch for every run of wrong edges with one expected value */
        if (st->wrong_from >= 0 && st->wrong_expected != expected) busy_report(m);
        if (st->wrong_from < 0) {
            st->wrong_from = t;
            st->wrong_expected = expected;
            st->wrong_config = config;
            if (reset_high)
                snprintf(st->wrong_text, sizeof st->wrong_text,
                         "fewer than 128 crossings counted since reset, busy falls on edge %lld",
                         (long long)st->busy_fall);
            else if (expected)
                snprintf(st->wrong_text, sizeof st->wrong_text,
                         "derandomizer fill at least %lld beats, accept queue at least %d, run "
                         "FIFO at least %d",
                         (long long)b.fill_lower, b.queue_lower, b.runs_lower);
            else
                snprintf(st->wrong_text, sizeof st->wrong_text,
                         "derandomizer fill at most %lld beats, accept queue at most %d, run FIFO "
                         "at most %d",
                         (long long)b.fill_upper, b.queue_upper, b.runs_upper);
        }
        st->wrong_to = t;
        st->wrong_seen_x |= seen < 0;
    }
}

/* Every accept up to the edge before the first unresolved one is known */
static void busy_flush(eb_model *m, int final) {
    struct status_state *st = m->status;
    if (!m->started || m->in_reset) return;
    while (st->accepts_resolved < m->accept_head &&
           m->accepts[st->accepts_resolved].status == ACC_LOST)
        st->accepts_resolved++;
    int64_t until = m->cycle - 1;
    if (st->accepts_resolved < m->accept_count) {
        int64_t next = m->accepts[st->accepts_resolved].cycle - 1;
        if (next < until) until = next;
    }
    if (final && st->accepts_resolved == m->accept_count) until = m->cycle;
    busy_evaluate(m, until);
}

static void status_beat(eb_model *m) {
    struct status_state *st = m->status;
    grow((void **)&st->event_beats, &st->event_beat_capacity, st->event_beat_count + 1,
         sizeof(int64_t));
    st->event_beats[st->event_beat_count++] = m->cycle;
}

/* Halfwords of each group of an event with records, from the expected records */
static void status_layout(eb_model *m, const accept_t *a) {
    struct status_state *st = m->status;
    int channels = 15 * busy_group_slices(m);
    int groups = m->slices / busy_group_slices(m);
    st->layout_accept = -1;
    if (a->zs && !a->pass) return;
    if (a->compress) {
        /* in halfwords rounded up, so that the last bit of a group falls in the beat of its last
         * halfword */
        int r = 0, end = 0, before = 0;
        for (int g = 0; g < groups; g++) {
            while (r < m->comp_dec_count && m->comp_dec_channel[r] < (g + 1) * channels)
                end = m->comp_dec_end[r++];
            int through = (end + 15) / 16;
            st->layout_halves[g] = through - before;
            before = through;
        }
        st->layout_accept = (int)(a - m->accepts);
        return;
    }
    for (int g = 0; g < groups; g++) {
        int halves = 0;
        for (int c = g * channels; c < (g + 1) * channels; c++)
            if (!a->zs)
                halves += a->window + 1;
            else if (a->pass[c])
                halves += a->window + 2;
        st->layout_halves[g] = halves;
    }
    st->layout_accept = (int)(a - m->accepts);
}

static int64_t beat_edge(const struct status_state *st, int count, int beat) {
    return st->event_beats[beat < count ? beat : count - 1];
}

static void status_event(eb_model *m) {
    struct status_state *st = m->status;
    int count = st->event_beat_count;
    st->event_beat_count = 0;
    if (m->accept_head == 0 || st->accepts_resolved >= m->accept_head || count == 0) return;
    st->accepts_resolved = m->accept_head;
    int index = m->accept_head - 1;
    const accept_t *a = &m->accepts[index];
    if (a->status == ACC_LOST) return;

    int flags = count > 1 ? (int)((m->beats[1] >> 32) & 0xFF) : 0;
    int overflow = a->status == ACC_OVERFLOW;
    int records = !overflow && !(flags & 0x22);
    int64_t trailer = st->event_beats[count - 1];

    /* a queue entry, or the first accept of a run */
    if (!overflow || a->run != st->last_run) {
        grow((void **)&st->items, &st->item_capacity, st->item_count + 1, sizeof(busy_item_t));
        busy_item_t *item = &st->items[st->item_count++];
        item->arrived = a->cycle;
        item->started = m->beat_first;
        item->queued_before = st->queued_total;
        item->runs_before = st->runs_total;
        if (overflow)
            st->runs_total++;
        else
            st->queued_total++;
    }
    st->items[st->item_count - 1].completed = trailer;
    st->last_run = overflow ? a->run : -1;
    if (!records) return;

    int groups = m->slices / busy_group_slices(m);
    int words = a->window + 1;
    grow((void **)&st->records, &st->record_capacity, st->record_count + 1, sizeof(busy_record_t));
    busy_record_t *r = &st->records[st->record_count];
    r->arrived = a->cycle;
    r->words_through = (st->record_count ? r[-1].words_through : 0) + (int64_t)groups * words;
    r->item = st->item_count - 1;
    st->record_count++;

    /* The load of a group may still run while its first beats leave, so it is only sure to be
     * done once the beat with its last halfword has left (the trailer for a group with none).
     * The load needs one of the two record buffers, which the group with halfwords two before it
     * holds until the beat with its last halfword leaves. */
    int known = st->layout_accept == index;
    int position = 0;
    grow((void **)&st->groups, &st->group_capacity, st->group_count + groups, sizeof(busy_group_t));
    for (int g = 0; g < groups; g++) {
        busy_group_t *group = &st->groups[st->group_count++];
        int halves = known ? st->layout_halves[g] : 0;
        int64_t buffer_free = st->group_sent[0];
        int64_t sent = halves ? beat_edge(st, count, 2 + (position + halves - 1) / 4) : trailer;
        group->arrived = a->cycle;
        group->started = m->beat_first;
        group->loaded = sent;
        group->unblocked = buffer_free > group->started ? buffer_free : group->started;
        group->freeable = buffer_free > group->arrived ? buffer_free : group->arrived;
        group->words = words;
        if (halves) {
            st->group_sent[0] = st->group_sent[1];
            st->group_sent[1] = sent;
        }
        position += halves;
    }
}

/* Pedestal tracker state before and after every crossing, taken as the model processes it */
static void pedestal_history(eb_model *m) {
    struct status_state *st = m->status;
    int64_t n = m->seq - 2;
    if (n < 0) return;
    ped_row_t *row = &st->ped[(uint64_t)n & (PED_HISTORY - 1)];
    const ped_row_t *previous = &st->ped[(uint64_t)(n - 1) & (PED_HISTORY - 1)];
    int have_previous = previous->seq == n - 1;
    int load = n == m->active_from;
    row->seq = n;
    for (int g = 0; g < m->channels; g++) {
        if (load && m->active.load_armed[g]) {
            row->p_before[g] = (int32_t)(m->active.channel[g][W_PED_LOAD] & 0x3FFF);
            row->a_before[g] = row->p_before[g] * 256;
        } else {
            row->p_before[g] = have_previous ? previous->p_after[g] : 0;
            row->a_before[g] = have_previous ? previous->a_after[g] : 0;
        }
        row->p_after[g] = m->pedestal[g];
        row->a_after[g] = m->average[g];
    }
}

static int check_pedestal(eb_model *m, const pending_read_t *p) {
    struct status_state *st = m->status;
    int average = p->kind == PENDING_PED_AVERAGE;
    int candidates = 0;
    uint32_t nearest = 0;
    for (int64_t n = p->ar_seq - PED_STALE; n <= p->r_seq; n++) {
        uint32_t before, after;
        if (n < 0) {
            before = after = 0;
        } else {
            const ped_row_t *row = &st->ped[(uint64_t)n & (PED_HISTORY - 1)];
            if (row->seq != n) continue;
            before = (uint32_t)(average ? row->a_before[p->channel] : row->p_before[p->channel]);
            after = (uint32_t)(average ? row->a_after[p->channel] : row->p_after[p->channel]);
        }
        candidates++;
        nearest = after;
        if (p->seen == before || p->seen == after) {
            st->stat[STATUS_PED_COMPARED]++;
            return 0;
        }
    }
    if (!candidates) {
        st->stat[STATUS_READS_OPEN]++;
        return 0;
    }
    st->stat[STATUS_PED_COMPARED]++;
    mismatch(m, "%s of channel %d (AR at %lld, crossings seq %lld to %lld) seen %08x, expected the "
                "tracker value of one of those crossings (%08x after crossing seq %lld)",
             average ? "PED_AVERAGE" : "PED_VALUE", p->channel, (long long)p->ar_cycle,
             (long long)(p->ar_seq - PED_STALE), (long long)p->r_seq, p->seen, nearest,
             (long long)p->r_seq);
    return 1;
}

/* Rate meter */
static void rate_irregular(eb_model *m, int64_t seq, int gate_span) {
    struct status_state *st = m->status;
    irregular_t *e = &st->irregular[st->irregular_count % RATE_IRREGULAR];
    e->seq = seq;
    e->orbit = m->orbit_count;
    e->gate_span = gate_span;
    st->irregular_count++;
}

static int rate_gate_of(uint32_t config) {
    int gate = (int)((config >> 16) & 0xFFFF);
    return gate ? gate : 1;
}

static void rate_crossing(eb_model *m) {
    struct status_state *st = m->status;
    int64_t n = m->seq;
    int64_t slot = n & (RATE_HISTORY - 1);
    const config_t *c = config_at(m, n);
    uint32_t config = c->global[G_RATE];
    int forced = m->crossing == 0 && n > 0 &&
                 st->previous_crossing + 1 != orbit_length(config_at(m, n - 1));
    st->rate_seq[slot] = n;
    st->rate_t0[slot] = m->cycle;
    st->rate_orbit[slot] = m->orbit_count;
    st->rate_boundary[slot] = m->crossing == 0;
    if (n == 0) {
        rate_irregular(m, 0, rate_gate_of(config));
    } else if (forced) {
        rate_irregular(m, n, rate_gate_of(config));
    } else if (config != st->rate_config) {
        int before = rate_gate_of(st->rate_config), after = rate_gate_of(config);
        rate_irregular(m, n, before > after ? before : after);
    }
    if (rate_gate_of(config) != st->rate_gate) {
        /* the grid phase starts over, the latency of the meters stays */
        for (int l = 0; l <= RATE_LATENCY_MAX; l++)
            st->rate_plausible[l] = st->rate_plausible[l] ? 0xFFFF : 0;
        st->rate_gate = rate_gate_of(config);
        st->rate_epoch++;
    }
    st->rate_config = config;
    st->previous_crossing = m->crossing;

    /* running hit counts of every crossing whose tower ET is known */
    while (st->rate_counted < n) {
        int64_t k = st->rate_counted;
        const crossing_t *r = record_if(m, k);
        if (!r || !r->resulted) break;
        uint32_t threshold = config_at(m, k)->global[G_RATE] & 0x3FF;
        const uint32_t *before = st->rate_hits[(uint64_t)(k - 1) & (RATE_HISTORY - 1)];
        uint32_t *hits = st->rate_hits[(uint64_t)k & (RATE_HISTORY - 1)];
        uint8_t *free_marks = st->rate_free[(uint64_t)k & (RATE_HISTORY - 1)];
        for (int g = 0; g < m->channels; g++) {
            int silent = r->oversampled && is_partner(g);
            int counted = r->tower[g] >= threshold && !no_sample(m, k, g) && !silent;
            hits[g] = (k > 0 ? before[g] : 0) + (uint32_t)counted;
            free_marks[g] = r->result_free[g] && !silent;
            st->rate_free_marks += free_marks[g];
        }
        st->rate_counted = k + 1;
    }
}

static void status_result_free(eb_model *m, int64_t seq, int channel) {
    struct status_state *st = m->status;
    const crossing_t *r = record_if(m, seq);
    if (seq < 0) return;
    /* partner meters count nothing in oversampled crossings, whatever the time word */
    if (r && r->oversampled && is_partner(channel)) return;
    st->rate_free[(uint64_t)seq & (RATE_HISTORY - 1)][channel] = 1;
    st->rate_free_marks++;
}

static int rate_known(const struct status_state *st, int64_t seq) {
    return seq >= 0 && st->rate_seq[seq & (RATE_HISTORY - 1)] == seq;
}

/* Count of crossings [from, to) of channel g, or -1 when not all are known */
static int64_t rate_count(const struct status_state *st, int64_t from, int64_t to, int g) {
    if (from < 0) from = 0;
    if (to <= from) return 0;
    if (to > st->rate_counted || to - from >= RATE_HISTORY - 8) return -1;
    if (st->rate_free_marks)
        for (int64_t k = from; k < to; k++)
            if (st->rate_free[(uint64_t)k & (RATE_HISTORY - 1)][g]) return -1;
    uint32_t end = st->rate_hits[(uint64_t)(to - 1) & (RATE_HISTORY - 1)][g];
    uint32_t start = from > 0 ? st->rate_hits[(uint64_t)(from - 1) & (RATE_HISTORY - 1)][g] : 0;
    int64_t count = (int64_t)(end - start);
    return count > 65535 ? 65535 : count;
}

static int rate_regular(const struct status_state *st, int64_t start, int64_t end) {
    int first = st->irregular_count > RATE_IRREGULAR ? st->irregular_count - RATE_IRREGULAR : 0;
    if (!rate_known(st, start)) return 0;
    for (int i = first; i < st->irregular_count; i++) {
        const irregular_t *e = &st->irregular[i % RATE_IRREGULAR];
        if (e->seq > end) continue;
        if (e->seq >= start - RATE_LATENCY_MAX - 1) return 0;
        if (st->rate_orbit[start & (RATE_HISTORY - 1)] < e->orbit + e->gate_span) return 0;
    }
    return 1;
}

/* Values a RATE read may return under one gate latency and grid phase, -1 in values[0] when the
 * gates around the read are not regular */
static int rate_candidates(const struct status_state *st, const pending_read_t *p, int latency,
                           int phase, int gate, int64_t *values) {
    int64_t bounds[64];
    int found = 0, copied = -1;
    /* gate boundaries from the newest back to the start of the newest gate surely copied by AR */
    for (int64_t s = p->r_seq + 1; s >= 0 && found < 64; s--) {
        int64_t slot = s & (RATE_HISTORY - 1);
        if (!rate_known(st, s)) break;
        if (!st->rate_boundary[slot] || (st->rate_orbit[slot] % gate) != phase) continue;
        bounds[found++] = s;
        if (copied >= 0) break;
        if (st->rate_t0[slot] + RATE_COPY_LATE <= p->ar_cycle) copied = found - 1;
    }
    if (copied < 0 || found < copied + 2) {
        values[0] = -1;
        return 1;
    }
    int n = 0;
    for (int i = 0; i + 1 < found; i++) {
        int64_t end = bounds[i], start = bounds[i + 1];
        int64_t end_t0 = st->rate_t0[end & (RATE_HISTORY - 1)];
        int64_t later_t0 = i > 0 ? st->rate_t0[bounds[i - 1] & (RATE_HISTORY - 1)] : INT64_MAX / 2;
        if (end_t0 > p->r_cycle) continue;                   /* not copied yet */
        if (later_t0 + RATE_COPY_LATE <= p->ar_cycle) continue; /* a later copy came first */
        if (!rate_regular(st, start, end)) {
            values[0] = -1;
            return 1;
        }
        int64_t count = rate_count(st, start - latency, end - latency, p->channel);
        if (count < 0) {
            values[0] = -1;
            return 1;
        }
        values[n++] = count;
    }
    if (n == 0) values[0] = -1;
    return n ? n : 1;
}

static int check_rate(eb_model *m, const pending_read_t *p) {
    struct status_state *st = m->status;
    int gate = p->gate;
    int any_known = 0;
    uint16_t plausible[RATE_LATENCY_MAX + 1];
    uint16_t keep[RATE_LATENCY_MAX + 1];
    char detail[512];
    int used = 0;
    detail[0] = 0;
    if (gate > RATE_PHASES) {
        st->stat[STATUS_RATE_OPEN]++;
        return 0;
    }
    /* a read resolved after the gate length changed is checked on its own */
    if (p->epoch == st->rate_epoch)
        memcpy(plausible, st->rate_plausible, sizeof plausible);
    else
        memset(plausible, 0xFF, sizeof plausible);
    memcpy(keep, plausible, sizeof keep);
    for (int l = 0; l <= RATE_LATENCY_MAX; l++) {
        for (int f = 0; f < gate; f++) {
            int64_t values[64];
            if (!((plausible[l] >> f) & 1)) continue;
            int n = rate_candidates(st, p, l, f, gate, values);
            if (values[0] < 0) continue;
            any_known = 1;
            int match = 0;
            for (int i = 0; i < n; i++) {
                if ((int64_t)p->seen == values[i]) match = 1;
                if (used < (int)sizeof detail - 40)
                    used += snprintf(detail + used, sizeof detail - (size_t)used, " %lld",
                                     (long long)values[i]);
            }
            if (used < (int)sizeof detail - 40)
                used += snprintf(detail + used, sizeof detail - (size_t)used,
                                 " (latency %d phase %d)", l, f);
            if (!match) keep[l] &= (uint16_t)~(1u << f);
        }
    }
    if (m->verbose)
        say(m, "note @%lld: RATE of channel %d seen %u, %s", (long long)m->cycle, p->channel,
            p->seen, any_known ? "compared" : "left open");
    if (!any_known) {
        st->stat[STATUS_RATE_OPEN]++;
        return 0;
    }
    st->stat[STATUS_RATE_COMPARED]++;
    int left = 0;
    for (int l = 0; l <= RATE_LATENCY_MAX; l++) left |= keep[l] & ((1 << gate) - 1);
    if (!left) {
        mismatch(m, "RATE of channel %d (AR at %lld, crossing seq %lld) seen %u, expected a count "
                    "of a gate of %d orbits under a gate latency and phase still possible:%s",
                 p->channel, (long long)p->ar_cycle, (long long)p->ar_seq, p->seen, gate,
                 detail);
        return 1;
    }
    if (p->epoch == st->rate_epoch) memcpy(st->rate_plausible, keep, sizeof keep);
    return 0;
}

/* Spy */
static int spy_offset(int source) {
    return source ? 79 : 24;
}

/* Crossing whose channel-0 word the recording has written last at a cycle near the current one */
static int64_t spy_shown(const eb_model *m, int source, int64_t cycle) {
    const crossing_t *r = record_if(m, m->seq);
    int64_t t0 = r ? r->t0 : m->cycle - m->phase;
    return m->seq + floor_div(cycle - spy_offset(source) - t0, PHASES);
}

static void spy_arm(eb_model *m, int64_t start_lo, int64_t start_hi) {
    struct status_state *st = m->status;
    st->current = -1;
    st->start_lo = start_lo;
    st->start_hi = start_hi;
}

static void spy_trigger(eb_model *m, int early, int late) {
    struct status_state *st = m->status;
    if (st->current >= 0 || m->in_reset) return;
    const config_t *c = config_at(m, m->seq);
    spy_capture_t *cap = &st->capture[st->capture_next];
    cap->source = st->source;
    cap->post = (int)((c->global[G_SPY] >> 8) & 0xFF);
    cap->x_lo = spy_shown(m, st->source, m->cycle + early);
    cap->count = (int)(spy_shown(m, st->source, m->cycle + late) - cap->x_lo + 1);
    if (cap->count > 4) cap->count = 4;
    cap->plausible = (1u << cap->count) - 1;
    cap->start_lo = st->start_lo;
    cap->start_hi = st->start_hi;
    cap->ready = 0;
    st->current = st->capture_next;
    st->capture_next = (st->capture_next + 1) % SPY_CAPTURES;
    if (m->verbose)
        say(m, "note @%lld: spy trigger at crossing seq %lld (%d candidates), post %d",
            (long long)m->cycle, (long long)cap->x_lo, cap->count, cap->post);
}

static void spy_snapshot(eb_model *m, spy_capture_t *cap) {
    for (int i = 0; i < cap->count; i++) {
        int64_t newest = cap->x_lo + i + cap->post;
        const crossing_t *last = record_if(m, newest);
        cap->freeze[i] = (last ? last->t0 : 0) + spy_offset(cap->source) + 14;
        for (int s = 0; s < m->slices; s++) {
            for (int k = 0; k < 32; k++) {
                int64_t n = newest - 31 + k;
                const crossing_t *r = record_if(m, n);
                for (int ch = 0; ch < 16; ch++) {
                    uint16_t word = 0;
                    int g = s * PHASES + ch;
                    int free = 0;
                    if (ch < 15 && r && n >= cap->start_lo) {
                        word = cap->source ? r->result[g] : r->sample[g];
                        /* a channel without a sample in the crossing of the first BCR leaves
                         * no word of it to record */
                        free = (cap->source && r->result_free[g]) || no_sample(m, n, g);
                    }
                    cap->words[i][s][k][ch] = word;
                    cap->free[i][s][k][ch] = (uint8_t)free;
                }
            }
        }
    }
    cap->ready = 1;
}

static void status_command(eb_model *m, uint32_t data) {
    struct status_state *st = m->status;
    if (data & 4)
        spy_arm(m, spy_shown(m, st->source, m->cycle + SPY_REACH_EARLY) + 1,
                spy_shown(m, st->source, m->cycle + SPY_REACH_LATE) + 1);
    if (data & 2) spy_trigger(m, SPY_REACH_EARLY, SPY_REACH_LATE);
}

static int check_spy(eb_model *m, const pending_read_t *p) {
    struct status_state *st = m->status;
    int k = (int)((p->address >> 4) & 31), ch = (int)(p->address & 15);
    if (p->capture < 0) {
        st->stat[STATUS_SPY_COMPARED]++;
        if (p->seen == 0) return 0;
        mismatch(m, "SPY_DATA of slice %d address %03x (AR at %lld) seen %08x, expected 0 because "
                    "the ring is not frozen (no trigger since the last arm)",
                 p->slice, p->address, (long long)p->ar_cycle, p->seen);
        return 1;
    }
    spy_capture_t *cap = &st->capture[p->capture];
    uint32_t keep = 0;
    int frozen_everywhere = 1;
    uint32_t example = 0;
    for (int i = 0; i < cap->count; i++) {
        if (!((cap->plausible >> i) & 1)) continue;
        int64_t n = cap->x_lo + i + cap->post - 31 + k;
        uint16_t word = cap->words[i][p->slice][k][ch];
        int may_be_open = p->ar_cycle < cap->freeze[i] + SPY_FREEZE_LATE;
        int may_be_frozen = p->r_cycle > cap->freeze[i];
        int may_be_empty = n < cap->start_hi;
        if (may_be_open) frozen_everywhere = 0;
        int free = cap->free[i][p->slice][k][ch];
        if ((may_be_frozen && (p->seen == word || free)) ||
            ((may_be_open || may_be_empty) && p->seen == 0))
            keep |= 1u << i;
        if (may_be_frozen) example = word;
    }
    st->stat[STATUS_SPY_COMPARED]++;
    if (frozen_everywhere) st->stat[STATUS_SPY_FROZEN]++;
    if (!keep) {
        mismatch(m, "SPY_DATA of slice %d crossing %d channel %d (AR at %lld, trigger crossing seq "
                    "%lld%s, post %d, %s words) seen %08x expected %08x",
                 p->slice, k, ch, (long long)p->ar_cycle, (long long)cap->x_lo,
                 cap->count > 1 ? " or later" : "", cap->post, cap->source ? "result" : "sample",
                 p->seen, example);
        return 1;
    }
    cap->plausible = keep;
    return 0;
}

/* Reads */
static void status_read(eb_model *m, int kind, int index, int slice, uint64_t ar_cycle) {
    struct status_state *st = m->status;
    st->last_cycle = m->cycle;
    st->last_ar = (int64_t)ar_cycle;
    st->last_channel = index;
    st->last_slice = slice;
    st->last_address = m->spy_addr[slice];
    st->last_kind = kind == R_PED_VALUE     ? PENDING_PED_VALUE
                    : kind == R_PED_AVERAGE ? PENDING_PED_AVERAGE
                    : kind == R_RATE        ? PENDING_RATE
                                            : PENDING_SPY;
}

static int pending_ready(const eb_model *m, const pending_read_t *p) {
    const struct status_state *st = m->status;
    switch (p->kind) {
    case PENDING_PED_VALUE:
    case PENDING_PED_AVERAGE: return m->seq >= p->r_seq + 2;
    case PENDING_RATE: return m->seq >= p->r_seq + RATE_LATENCY_MAX + 8;
    default: return p->capture < 0 || st->capture[p->capture].ready;
    }
}

static void check_pending(eb_model *m, const pending_read_t *p) {
    switch (p->kind) {
    case PENDING_PED_VALUE:
    case PENDING_PED_AVERAGE: check_pedestal(m, p); break;
    case PENDING_RATE: check_rate(m, p); break;
    default: check_spy(m, p); break;
    }
}

void eb_model_read_value(eb_model *m, uint32_t seen) {
    struct status_state *st = m->status;
    clear_message(m);
    if (!st->check_reads || st->last_cycle != m->cycle || m->in_reset) return;
    st->last_cycle = -1;
    grow((void **)&st->pending, &st->pending_capacity, st->pending_count + 1,
         sizeof(pending_read_t));
    pending_read_t *p = &st->pending[st->pending_count];
    p->kind = st->last_kind;
    p->channel = st->last_channel;
    p->slice = st->last_slice;
    p->address = st->last_address;
    p->capture = -1;
    p->gate = st->rate_gate;
    p->epoch = st->rate_epoch;
    p->ar_cycle = st->last_ar;
    p->r_cycle = m->cycle;
    p->ar_seq = status_seq_of(m, st->last_ar);
    p->r_seq = m->seq;
    p->seen = seen;
    if (p->kind == PENDING_SPY && st->current >= 0) {
        const spy_capture_t *cap = &st->capture[st->current];
        /* the ring cannot freeze before the last crossing of the earliest candidate is written */
        if (spy_shown(m, cap->source, m->cycle) < cap->x_lo + cap->post) {
            st->stat[STATUS_SPY_COMPARED]++;
            if (seen != 0) {
                mismatch(m, "SPY_DATA of slice %d address %03x (AR at %lld) seen %08x, expected 0 "
                            "because the ring is still recording after the trigger",
                         p->slice, p->address, (long long)p->ar_cycle, seen);
            }
            return;
        }
        p->capture = st->current;
    }
    if (pending_ready(m, p)) {
        check_pending(m, p);
        return;
    }
    st->pending_count++;
}

static void resolve_pending(eb_model *m, int all) {
    struct status_state *st = m->status;
    int kept = 0;
    for (int i = 0; i < st->pending_count; i++) {
        pending_read_t *p = &st->pending[i];
        if (pending_ready(m, p))
            check_pending(m, p);
        else if (all)
            st->stat[STATUS_READS_OPEN]++;
        else
            st->pending[kept++] = *p;
    }
    st->pending_count = kept;
}

/* Per edge */
static void status_cycle(eb_model *m) {
    struct status_state *st = m->status;
    if (!m->started || m->in_reset) return;
    if (st->base_cycle == 0) {
        st->base_cycle = m->cycle;
        st->busy_evaluated = m->cycle - 1;
        busy_sweep_reset(st);
    }
    if (m->seq != st->last_seq) {
        st->last_seq = m->seq;
        pedestal_history(m);
        rate_crossing(m);
        if (m->seq == PIPELINE_CROSSINGS) st->busy_fall = m->busy_fall;
        /* a commit that changes the source arms the spy at its boundary */
        int source = (int)(m->active.global[G_SPY] & 1);
        if (m->seq == m->active_from && source != st->source) {
            st->source = source;
            spy_arm(m, m->seq, m->seq);
        }
        uint32_t busy = m->active.global[G_BUSY];
        if (busy != st->busy_config) {
            st->busy_config = busy;
            st->busy_configs[st->busy_config_count % BUSY_CONFIGS] = busy;
            st->busy_changes[st->busy_config_count % BUSY_CONFIGS] = m->cycle;
            st->busy_config_count++;
        }
    }
    /* spy triggers by accepts and test pulses */
    {
        uint32_t spy = config_at(m, m->seq)->global[G_SPY];
        if (m->accept_count > st->accepts_seen && ((spy >> 1) & 1))
            spy_trigger(m, SPY_REACH_EARLY, SPY_REACH_LATE);
        st->accepts_seen = m->accept_count;
        if (m->tp_fire_cycle == m->cycle && ((spy >> 2) & 1)) spy_trigger(m, 0, 0);
    }
    for (int i = 0; i < SPY_CAPTURES; i++) {
        spy_capture_t *cap = &st->capture[i];
        if (cap->count && !cap->ready && m->seq >= cap->x_lo + cap->count - 1 + cap->post + 6)
            spy_snapshot(m, cap);
    }
    resolve_pending(m, 0);
    busy_flush(m, 0);
}

static void status_reset(eb_model *m) {
    struct status_state *st = m->status;
    if (!st) return;
    /* the accepts are gone by now, so busy is checked up to the last edge already evaluated */
    if (st->base_cycle) {
        resolve_pending(m, 1);
        busy_report(m);
    }
    st->pending_count = 0;
    st->last_cycle = -1;
    for (int i = 0; i < PED_HISTORY; i++) st->ped[i].seq = -1;
    st->last_seq = -1;
    for (int i = 0; i < RATE_HISTORY; i++) st->rate_seq[i] = -1;
    st->rate_counted = 0;
    st->previous_crossing = 0;
    st->rate_config = 1 | (1u << 16);
    st->irregular_count = 0;
    st->rate_gate = 1;
    for (int l = 0; l <= RATE_LATENCY_MAX; l++) st->rate_plausible[l] = 0xFFFF;
    for (int i = 0; i < SPY_CAPTURES; i++) st->capture[i].count = 0;
    st->current = -1;
    st->start_lo = st->start_hi = 0;
    st->source = 0;
    st->accepts_seen = 0;
    st->base_cycle = 0;
    st->accepts_resolved = 0;
    st->last_run = -1;
    st->item_count = 0;
    st->queued_total = 0;
    st->runs_total = 0;
    st->record_count = 0;
    st->group_count = 0;
    st->group_sent[0] = st->group_sent[1] = 0;
    st->layout_accept = -1;
    st->event_beat_count = 0;
    st->busy_fall = BUSY_FALL_UNKNOWN;
    st->busy_config = (uint32_t)(m->slices * 512 * 3 / 4) | (12u << 16);
    st->busy_configs[0] = st->busy_config;
    st->busy_changes[0] = -1;
    st->busy_config_count = 1;
    st->wrong_from = -1;
    memset(st->certain, 0, sizeof st->certain);
    memset(st->possible, 1, sizeof st->possible);
    if (st->busy_capacity) memset(st->busy_seen, BUSY_UNSAMPLED, (size_t)st->busy_capacity);
}

void eb_model_busy_seen(eb_model *m, int busy) {
    struct status_state *st = m->status;
    if (!st->check_busy || !m->started || m->in_reset || !st->base_cycle) return;
    int64_t offset = m->cycle - st->base_cycle;
    if (offset >= st->busy_capacity) {
        int64_t next = st->busy_capacity ? st->busy_capacity : 65536;
        while (next <= offset) next *= 2;
        st->busy_seen = (int8_t *)realloc(st->busy_seen, (size_t)next);
        memset(st->busy_seen + st->busy_capacity, BUSY_UNSAMPLED,
               (size_t)(next - st->busy_capacity));
        st->busy_capacity = next;
    }
    st->busy_seen[offset] = (int8_t)(busy == 0 ? 0 : busy == 1 ? 1 : -1);
}

static void status_finish(eb_model *m) {
    struct status_state *st = m->status;
    resolve_pending(m, 1);
    busy_flush(m, 1);
    busy_report(m);
    if (st->stat[STATUS_RATE_COMPARED]) {
        char text[256];
        int n = 0;
        text[0] = 0;
        for (int l = 0; l <= RATE_LATENCY_MAX && n < 200; l++)
            if (st->rate_plausible[l] & ((1 << st->rate_gate) - 1))
                n += snprintf(text + n, sizeof text - (size_t)n, " %d", l);
        say(m, "note: rate gates fit a latency of%s crossings", text);
    }
}

int64_t eb_model_status_stat(eb_model *m, int which) {
    if (which < 0 || which >= NUM_STATUS_STATS) return 0;
    return m->status->stat[which];
}

void eb_model_status_enable(eb_model *m, int reads, int busy) {
    m->status->check_reads = reads;
    m->status->check_busy = busy;
}
