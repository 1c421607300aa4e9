#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <stdint.h>
#include "svdpi.h"
#include "lh_cmodel_mem.h"
#include "lh_cmodel_ecc.h"

void lh_ecc_encode(const svBitVecVal *line, svBitVecVal *burst)
{
    lh_ecc_dpi_encode(line, burst);
}

int lh_ecc_check_marked(const svBitVecVal *burst, int marked)
{
    uint32_t line[LH_LINE_WORDS];
    int device;
    return lh_ecc_dpi_decode_marked(burst, line, marked, &device);
}

void lh_ecc_correct_marked(const svBitVecVal *burst, int marked, svBitVecVal *line)
{
    int device;
    lh_ecc_dpi_decode_marked(burst, line, marked, &device);
}

int lh_ecc_check(const svBitVecVal *burst)
{
    return lh_ecc_check_marked(burst, -1);
}

void lh_ecc_correct(const svBitVecVal *burst, svBitVecVal *line)
{
    lh_ecc_correct_marked(burst, -1, line);
}

/*
 * Every write line request is kept as a record. A read may return, for each
 * byte, the value of any write to it that is not yet overwritten at the read's
 * AR, or anything while no write to the byte had its B before that AR.
 */

typedef struct {
    int port;
    long long aw_time;
    long long b_time;
    int dropped;
    uint64_t mask;
    uint8_t data[64];
} write_record_t;

/* writes that the last line read of one port and id was seen to hold */
typedef struct observation {
    int port;
    int id;
    int count;
    int *writes;
    struct observation *next;
} observation_t;

typedef struct line_entry {
    long long line;
    int poisoned;
    int count;
    int capacity;
    int *writes;
    observation_t *observations;
    struct line_entry *next;
} line_entry_t;

#define LINE_BUCKETS 4096

static line_entry_t *buckets[LINE_BUCKETS];
static write_record_t *records;
static int record_count;
static int record_capacity;
static int mem_errors;

static line_entry_t *line_find(long long line, int create)
{
    unsigned b = (unsigned)((line ^ (line >> 12) ^ (line >> 24)) & (LINE_BUCKETS - 1));
    line_entry_t *e;
    for (e = buckets[b]; e; e = e->next)
        if (e->line == line)
            return e;
    if (!create)
        return NULL;
    e = (line_entry_t *)calloc(1, sizeof(*e));
    e->line = line;
    e->next = buckets[b];
    buckets[b] = e;
    return e;
}

void lh_mem_reset(void)
{
    int b;
    for (b = 0; b < LINE_BUCKETS; b++) {
        line_entry_t *e = buckets[b];
        while (e) {
            line_entry_t *n = e->next;
            while (e->observations) {
                observation_t *o = e->observations->next;
                free(e->observations->writes);
                free(e->observations);
                e->observations = o;
            }
            free(e->writes);
            free(e);
            e = n;
        }
        buckets[b] = NULL;
    }
    record_count = 0;
}

int lh_mem_write(int port, long long line, const svBitVecVal *data, const svBitVecVal *strb,
                 long long aw_time)
{
    line_entry_t *e = line_find(line, 1);
    write_record_t *w;
    int j;
    if (record_count == record_capacity) {
        record_capacity = record_capacity ? record_capacity * 2 : 4096;
        records = (write_record_t *)realloc(records, record_capacity * sizeof(write_record_t));
    }
    w = &records[record_count];
    w->port = port;
    w->aw_time = aw_time;
    w->b_time = -1;
    w->dropped = 0;
    w->mask = (uint64_t)strb[0] | ((uint64_t)strb[1] << 32);
    for (j = 0; j < 64; j++)
        w->data[j] = (uint8_t)(data[j >> 2] >> ((j & 3) * 8));
    if (e->count == e->capacity) {
        e->capacity = e->capacity ? e->capacity * 2 : 8;
        e->writes = (int *)realloc(e->writes, e->capacity * sizeof(int));
    }
    e->writes[e->count++] = record_count;
    return record_count++;
}

void lh_mem_write_done(int handle, long long b_time, int dropped)
{
    if (handle < 0 || handle >= record_count)
        return;
    records[handle].b_time = b_time;
    records[handle].dropped = dropped;
}

/* dropped is 1 for a write known to be dropped and 2 for one that may have been */

/* later is ordered after earlier: same port in AW order, or inserted after earlier was visible */
static int ordered_after(const write_record_t *later, int later_index, const write_record_t *earlier,
                         int earlier_index)
{
    if (later->port == earlier->port)
        return later_index > earlier_index;
    return earlier->b_time >= 0 && earlier->b_time < later->aw_time;
}

static int byte_allowed(const line_entry_t *e, int byte, uint8_t value, long long ar_time,
                        long long r_time)
{
    int i, k, completed = 0;
    uint64_t bit = (uint64_t)1 << byte;
    for (i = 0; i < e->count; i++) {
        const write_record_t *w = &records[e->writes[i]];
        if (!(w->mask & bit) || w->dropped)
            continue;
        if (w->b_time >= 0 && w->b_time < ar_time)
            completed = 1;
    }
    if (!completed)
        return 1;
    for (i = 0; i < e->count; i++) {
        const write_record_t *w = &records[e->writes[i]];
        int overwritten = 0;
        if (!(w->mask & bit) || w->dropped == 1 || w->aw_time >= r_time || w->data[byte] != value)
            continue;
        for (k = 0; k < e->count && !overwritten; k++) {
            const write_record_t *v = &records[e->writes[k]];
            if (k == i || !(v->mask & bit) || v->dropped || v->b_time < 0 || v->b_time >= ar_time)
                continue;
            if (ordered_after(v, e->writes[k], w, e->writes[i]))
                overwritten = 1;
        }
        if (!overwritten)
            return 1;
    }
    return 0;
}

int lh_mem_check_read(int port, int id, long long line, long long ar_time, long long r_time,
                      const svBitVecVal *data, const svBitVecVal *lanes)
{
    line_entry_t *e = line_find(line, 0);
    uint64_t mask = (uint64_t)lanes[0] | ((uint64_t)lanes[1] << 32);
    int j, bad = 0;
    if (!e)
        return 0;
    for (j = 0; j < 64; j++) {
        uint8_t value = (uint8_t)(data[j >> 2] >> ((j & 3) * 8));
        if (!(mask & ((uint64_t)1 << j)))
            continue;
        if (!byte_allowed(e, j, value, ar_time, r_time)) {
            if (bad < 4)
                printf("cmodel: port %d id %d line 0x%llx byte %d read 0x%02x (AR %lld, R %lld) "
                       "matches no allowed write\n", port, id, (unsigned long long)line, j, value,
                       ar_time, r_time);
            bad++;
        }
    }
    if (bad)
        mem_errors++;
    return bad;
}

/*
 * Line check of one line request of a read. A write is known to be in the
 * returned line when its B preceded the AR, when an earlier read of the same
 * port and id saw it, or when some byte holds a value that only it wrote.
 * Every write ordered before a known one is known too, if it cannot still be
 * dropped. Each byte of a known write must then hold its value or the value
 * of a write that is not ordered before it. Unwritten lines read as zero and
 * tests write no zero byte, so zero is older than every write.
 */

enum { KNOWN_NO, KNOWN_VISIBLE, KNOWN_SAME_ID, KNOWN_BYTES, KNOWN_ORDER };

static const char *known_text[] = {
    "", "whose B preceded the AR (rule 3)", "seen by an earlier read of the id (rule 6)",
    "seen in other bytes of the line (rule 5)", "ordered before a write in the line (rule 4)"};

static int surely_kept(const write_record_t *w)
{
    return w->dropped == 0 && (w->mask == ~(uint64_t)0 || w->b_time >= 0);
}

static observation_t *observation_find(line_entry_t *e, int port, int id)
{
    observation_t *o;
    for (o = e->observations; o; o = o->next)
        if (o->port == port && o->id == id)
            return o;
    o = (observation_t *)calloc(1, sizeof(*o));
    o->port = port;
    o->id = id;
    o->next = e->observations;
    e->observations = o;
    return o;
}

int lh_mem_check_line(int port, int id, long long line, long long ar_time, long long r_time,
                      const svBitVecVal *data, const svBitVecVal *lanes)
{
    line_entry_t *e = line_find(line, 0);
    uint64_t mask = (uint64_t)lanes[0] | ((uint64_t)lanes[1] << 32);
    uint8_t value[64];
    int *known, *evidence;
    observation_t *o;
    int i, k, j, changed, bad = 0;
    if (!e || e->count == 0)
        return 0;
    for (j = 0; j < 64; j++)
        value[j] = (uint8_t)(data[j >> 2] >> ((j & 3) * 8));
    known = (int *)calloc(e->count, sizeof(int));
    evidence = (int *)calloc(e->count, sizeof(int));

    for (i = 0; i < e->count; i++) {
        const write_record_t *w = &records[e->writes[i]];
        if (!w->dropped && w->b_time >= 0 && w->b_time < ar_time)
            known[i] = KNOWN_VISIBLE;
    }

    o = observation_find(e, port, id);
    for (k = 0; k < o->count; k++)
        for (i = 0; i < e->count; i++)
            if (e->writes[i] == o->writes[k] && !known[i] && records[e->writes[i]].dropped != 1)
                known[i] = KNOWN_SAME_ID;

    /* a byte value written by exactly one write */
    for (j = 0; j < 64; j++) {
        int only = -1, matches = 0;
        if (!(mask & ((uint64_t)1 << j)) || value[j] == 0)
            continue;
        for (i = 0; i < e->count; i++) {
            const write_record_t *w = &records[e->writes[i]];
            if ((w->mask >> j) & 1 && w->data[j] == value[j]) {
                matches++;
                only = i;
            }
        }
        if (matches == 1 && records[e->writes[only]].aw_time < r_time) {
            if (!known[only])
                known[only] = KNOWN_BYTES;
            evidence[only] = j + 1;
        }
    }

    do {
        changed = 0;
        for (i = 0; i < e->count; i++) {
            if (!known[i])
                continue;
            for (k = 0; k < e->count; k++) {
                const write_record_t *v = &records[e->writes[k]];
                if (known[k] || !surely_kept(v))
                    continue;
                if (ordered_after(&records[e->writes[i]], e->writes[i], v, e->writes[k])) {
                    known[k] = KNOWN_ORDER;
                    changed = 1;
                }
            }
        }
    } while (changed);

    for (i = 0; i < e->count && bad < 4; i++) {
        const write_record_t *w = &records[e->writes[i]];
        if (!known[i] || w->dropped == 1)
            continue;
        for (j = 0; j < 64; j++) {
            int newer = 0;
            if (!(mask & w->mask & ((uint64_t)1 << j)) || value[j] == w->data[j])
                continue;
            for (k = 0; k < e->count && !newer; k++) {
                const write_record_t *x = &records[e->writes[k]];
                if (k == i || x->dropped == 1 || !((x->mask >> j) & 1) || x->data[j] != value[j] ||
                    x->aw_time >= r_time)
                    continue;
                if (!ordered_after(w, e->writes[i], x, e->writes[k]))
                    newer = 1;
            }
            if (!newer) {
                printf("cmodel: port %d id %d line 0x%llx (AR %lld, R %lld) byte %d holds 0x%02x, "
                       "older than write %d of port %d (AW %lld, B %lld) %s",
                       port, id, (unsigned long long)line, ar_time, r_time, j, value[j],
                       e->writes[i], w->port, w->aw_time, w->b_time, known_text[known[i]]);
                if (evidence[i])
                    printf(", its value is in byte %d", evidence[i] - 1);
                printf("\n");
                bad++;
                break;
            }
        }
    }

    /* what this read saw, for the next read of the id */
    free(o->writes);
    o->writes = (int *)malloc(e->count * sizeof(int));
    o->count = 0;
    for (i = 0; i < e->count; i++)
        if (known[i] && records[e->writes[i]].dropped != 1)
            o->writes[o->count++] = e->writes[i];

    free(known);
    free(evidence);
    if (bad)
        mem_errors++;
    return bad;
}

void lh_mem_poison(long long line, int on)
{
    line_find(line, 1)->poisoned = on;
}

int lh_mem_poisoned(long long line)
{
    line_entry_t *e = line_find(line, 0);
    return e ? e->poisoned : 0;
}

int lh_mem_written(long long line)
{
    line_entry_t *e = line_find(line, 0);
    return e ? e->count > 0 : 0;
}

int lh_mem_errors(void)
{
    return mem_errors;
}
