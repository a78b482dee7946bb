/* Self-test of the model's record code: the worked example of the interface, the W = 1 rule,
 * ties, the length bound and round trips of random events */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eb_model.h"

#define CHANNELS 60
#define MAX_BEATS 1024

static int failures;

static void check(int ok, const char *what) {
    if (!ok) {
        printf("mismatch: %s\n", what);
        failures++;
    }
}

static uint64_t header1(int window, int zs) {
    return ((uint64_t)CHANNELS << 56) | ((uint64_t)window << 53) | ((uint64_t)zs << 49) |
           (40ull << 40);
}

/* an uncompressed event of the given records, channel numbers first with zero suppression */
static int plain_event(int window, int zs, int records, const int *channels,
                       const uint16_t *words, uint64_t *beats) {
    int per = window + 1 + zs;
    int halves = records * per;
    int count = 3 + (halves + 3) / 4;
    memset(beats, 0, sizeof(uint64_t) * (size_t)count);
    beats[0] = (0xEBull << 56) | (0x04ull << 48) | (7ull << 16) | 123;
    beats[1] = header1(window, zs);
    for (int r = 0, h = 0; r < records; r++) {
        if (zs) beats[2 + h / 4] |= (uint64_t)channels[r] << (48 - 16 * (h % 4)), h++;
        for (int i = 0; i <= window; i++, h++)
            beats[2 + h / 4] |= (uint64_t)words[r * (window + 1) + i] << (48 - 16 * (h % 4));
    }
    beats[count - 1] = (0xE0ull << 56) | (7ull << 24) | (uint64_t)count;
    return count;
}

static int option_of(int window, int zs, const uint16_t *words, int *length) {
    uint64_t bits[3] = {0};
    int option;
    *length = eb_model_compress_record(window, zs, 0, words, bits, &option);
    return option;
}

static void worked_example(void) {
    const uint16_t words[6] = {40, 42, 41, 41, 45, 0};
    uint64_t bits[3] = {0}, beats[8], out[8];
    int channel = 37, option;
    int length = eb_model_compress_record(5, 1, channel, words, bits, &option);
    check(length == 42 && option == 1, "worked example: 42 bits with option 1");
    check(bits[0] == 0x25100505C1000000ull, "worked example: record bits 0x25100505C1000000");

    int count = plain_event(5, 1, 1, &channel, words, beats);
    int sent = eb_model_compress_event(beats, count, out, 8);
    check(sent == 4, "worked example: a compressed event of 4 beats");
    if (sent == 4) {
        check(out[2] == 0x25100505C1000000ull, "worked example: record beat 0x25100505C1000000");
        check(((out[3] >> 16) & 0xFF) == 1 && (out[3] & 0xFFFF) == 4,
              "worked example: trailer with one record and 4 beats");
        check(((out[1] >> 48) & 1) == 1, "worked example: header bit 48 set");
    }
    printf("worked example: %d bits, option %d, record beat %016llx\n", length, option,
           (unsigned long long)bits[0]);
}

static void window_one(void) {
    struct {
        uint16_t sample, result;
        int zs, option, length;
    } cases[] = {
        {0x0123, 0, 1, 0, 28},      {0x8123, 0, 1, 0, 30},      {0x0123, 0x0400, 1, 0, 44},
        {0x8123, 0x0400, 1, 15, 44}, {0x4123, 0x0001, 0, 15, 36}, {0x0123, 0x0001, 0, 0, 36},
    };
    for (size_t i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        uint16_t words[2] = {cases[i].sample, cases[i].result};
        int length, option = option_of(1, cases[i].zs, words, &length);
        char what[160];
        snprintf(what, sizeof what, "W = 1, sample %04x, result %04x, zs %d: option %d of %d bits, "
                 "expected %d of %d", cases[i].sample, cases[i].result, cases[i].zs, option, length,
                 cases[i].option, cases[i].length);
        check(option == cases[i].option && length == cases[i].length, what);
    }
}

static void ties_and_extremes(void) {
    struct {
        int window;
        uint16_t words[8];
        int option, length;
    } cases[] = {
        /* m = 1: options 0 and 1 tie at 2 bits */
        {2, {10, 9, 0}, 0, 4 + 1 + 14 + 2 + 1},
        /* m = 2: options 0, 1 and 2 tie at 3 bits */
        {2, {10, 11, 0}, 0, 4 + 1 + 14 + 3 + 1},
        /* +16383: m = 32766, option 13 gives 3 + 1 + 13 bits, verbatim 52 */
        {2, {0, 16383, 0}, 13, 4 + 1 + 14 + 17 + 1},
        /* -16383: m = 32765 */
        {2, {16383, 0, 0}, 13, 4 + 1 + 14 + 17 + 1},
        /* flat at 16383 with the above-threshold bit: option 0 */
        {4, {0xBFFF, 0xBFFF, 0xBFFF, 0xBFFF, 0}, 0, 4 + 1 + 8 + 14 + 3 + 1},
        /* alternating full-scale swings: verbatim */
        {7, {0, 16383, 0, 16383, 0, 16383, 0, 0x1234}, 15, 4 + 128},
    };
    for (size_t i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        int length, option = option_of(cases[i].window, 0, cases[i].words, &length);
        char what[160];
        snprintf(what, sizeof what, "case %d (W = %d): option %d of %d bits, expected %d of %d",
                 (int)i, cases[i].window, option, length, cases[i].option, cases[i].length);
        check(option == cases[i].option && length == cases[i].length, what);
    }
}

static uint16_t random_sample(int style, uint16_t previous) {
    int x = previous & 0x3FFF;
    switch (style) {
    case 0: x = rand() & 0x3FFF; break;
    case 1: x += rand() % 9 - 4; break;
    case 2: x += rand() % 401 - 200; break;
    default: x = (rand() & 1) ? 16383 : 0; break;
    }
    if (x < 0) x = 0;
    if (x > 16383) x = 16383;
    uint16_t flags = (rand() % 4 == 0) ? (uint16_t)((rand() & 3) << 14) : 0;
    return (uint16_t)(flags | x);
}

static void round_trips(int events) {
    static uint64_t beats[MAX_BEATS], packed[MAX_BEATS], unpacked[MAX_BEATS];
    static uint16_t words[CHANNELS * 8];
    int channels[CHANNELS];
    uint32_t options = 0;
    long records_total = 0;
    for (int e = 0; e < events; e++) {
        int window = 1 + e % 7, zs = (e / 7) % 2, style = (e / 14) % 4;
        int records = 0;
        for (int g = 0; g < CHANNELS; g++) {
            if (zs && rand() % 3) continue;
            uint16_t *w = words + records * (window + 1);
            w[0] = random_sample(style, (uint16_t)(rand() & 0x3FFF));
            for (int i = 1; i < window; i++) w[i] = random_sample(style, w[i - 1]);
            w[window] = (rand() % 2) ? (uint16_t)rand() : 0;
            channels[records++] = g;
        }
        int count = plain_event(window, zs, records, channels, words, beats);
        int sent = eb_model_compress_event(beats, count, packed, MAX_BEATS);
        int back = sent > 0 ? eb_model_decompress_event(packed, sent, unpacked, MAX_BEATS) : -1;
        if (sent < 0 || back != count || memcmp(beats, unpacked, sizeof(uint64_t) * (size_t)count)) {
            char what[120];
            snprintf(what, sizeof what, "round trip of event %d (W = %d, zs %d, %d records)", e,
                     window, zs, records);
            check(0, what);
            continue;
        }
        check(((packed[sent - 1] >> 16) & 0xFF) == (uint64_t)records, "record count in the trailer");
        for (int r = 0; r < records; r++) {
            uint64_t bits[3] = {0};
            int option;
            int length = eb_model_compress_record(window, zs, channels[r],
                                                  words + r * (window + 1), bits, &option);
            options |= 1u << option;
            check(length <= 8 * zs + 4 + 16 * (window + 1), "length bound");
        }
        records_total += records;
    }
    check(!(options & (1u << 14)), "option 14 never chosen");
    printf("round trips: %d events, %ld records, options used %04x\n", events, records_total,
           options);
}

int main(void) {
    srand(1);
    worked_example();
    window_one();
    ties_and_extremes();
    round_trips(2000);
    if (failures) {
        printf("FAIL model_selftest: %d mismatches\n", failures);
        return 1;
    }
    printf("PASS model_selftest\n");
    return 0;
}
