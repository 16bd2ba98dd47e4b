#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "crn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  PqDelivered = 0,
  PqSkipped = 1,
  PqGapEvents = 2,
  PqAborts = 3,
  PqNext = 4,
  PqStart = 5,
  PqMemDropped = 6,
  PqPackets = 7
};

#define PE_PORTS 2
#define GAP_LOW_BITS 44

typedef struct {
  uint64_t first;
  uint64_t end;
} range_t;

typedef struct {
  int pe;
  int on;
  uint64_t start;
  uint64_t next;
  uint64_t delivered;
  uint64_t skipped;
  uint64_t aborts;
  uint64_t packets;
  uint64_t mem_dropped;
  int abort_pending;
  range_t *skips;
  int skip_count;
  int skip_cap;
  uint64_t *gaps;
  int gap_count;
  int gap_cap;
} copy_t;

static copy_t copies[CRN_STREAMS];
static char pe_err[1024];

static int pe_fail(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(pe_err, sizeof pe_err, fmt, ap);
  va_end(ap);
  return 1;
}

const char *crn_model_pe_error(void) { return pe_err; }

static uint64_t word_at(const svBitVecVal *data, int index) {
  return (uint64_t)data[2 * index] | ((uint64_t)data[2 * index + 1] << 32);
}

/* the stream's beats with their send numbers come from the stream model */
static int beat_at(int s, uint64_t seq, uint64_t *tx, int *seg_off, int *dropped) {
  return crn_model_beat_info(s, seq, tx, seg_off, dropped);
}

long long crn_model_query(int s, int what);

/* accepted sequence number at or after `from` whose send number is tx, or UINT64_MAX; send numbers rise
   with sequence numbers */
static uint64_t seq_of_tx(int s, uint64_t from, uint64_t hint, uint64_t tx) {
  uint64_t lo = from, hi = (uint64_t)crn_model_query(s, 0), t;
  int off, dropped;
  if (hint >= lo && hint < hi && beat_at(s, hint, &t, &off, &dropped) && t == tx) return hint;
  while (lo < hi) {
    uint64_t mid = lo + (hi - lo) / 2;
    beat_at(s, mid, &t, &off, &dropped);
    if (t < tx) lo = mid + 1;
    else hi = mid;
  }
  if (!beat_at(s, lo, &t, &off, &dropped) || t != tx) return UINT64_MAX;
  return lo;
}

static int segment_start(int s, uint64_t seq) {
  uint64_t tx;
  int off, dropped;
  return beat_at(s, seq, &tx, &off, &dropped) && off == 0;
}

static void add_skip(copy_t *c, uint64_t first, uint64_t end) {
  if (c->skip_count == c->skip_cap) {
    c->skip_cap = c->skip_cap ? 2 * c->skip_cap : 16;
    c->skips = (range_t *)realloc(c->skips, (size_t)c->skip_cap * sizeof(range_t));
  }
  c->skips[c->skip_count].first = first;
  c->skips[c->skip_count].end = end;
  c->skip_count++;
  c->skipped += end - first;
}

/* a processing copy of stream s to engine pe starts at the stream's next accepted beat */
void crn_model_pe_copy(int s, int pe, long long start) {
  copy_t *c = &copies[s];
  free(c->skips);
  free(c->gaps);
  memset(c, 0, sizeof *c);
  c->pe = pe;
  c->on = pe >= 0;
  c->start = (uint64_t)start;
  c->next = (uint64_t)start;
}

/* a bulk beat delivered on processing link pe with the stream of its sideband */
int crn_model_pe_beat(int pe, int s, const svBitVecVal *data, int first, int abort) {
  copy_t *c = &copies[s];
  uint64_t w1 = word_at(data, 1);
  uint64_t tx = word_at(data, 0);
  uint64_t seq, want_tx;
  int off, dropped;
  svBitVecVal want[16];
  if (!c->on) return pe_fail("pe%d: beat of stream %d, which has no processing copy", pe, s);
  if (c->pe != pe) return pe_fail("pe%d: beat of stream %d, whose copy goes to pe%d", pe, s, c->pe);
  if ((w1 >> 56) != 0xb7 || (int)((w1 >> 48) & 0xff) != s)
    return pe_fail("pe%d: beat with stream %d on the sideband holds %016llx %016llx, no beat of that stream", pe,
                   s, (unsigned long long)w1, (unsigned long long)tx);
  crn_model_beat_data(s, (long long)tx, want);
  if (memcmp(want, data, sizeof want) != 0)
    return pe_fail("pe%d: stream %d beat of send number %llu corrupted", pe, s, (unsigned long long)tx);
  seq = seq_of_tx(s, c->start, c->next, tx);
  if (seq == UINT64_MAX) {
    if (beat_at(s, c->next, &want_tx, &off, &dropped) && tx < want_tx)
      return pe_fail("pe%d: stream %d send number %llu is stale or repeated, next beat expected is sequence %llu "
                     "(send number %llu)",
                     pe, s, (unsigned long long)tx, (unsigned long long)c->next, (unsigned long long)want_tx);
    return pe_fail("pe%d: stream %d send number %llu was never accepted by the stream", pe, s,
                   (unsigned long long)tx);
  }
  if (seq < c->next)
    return pe_fail("pe%d: stream %d sequence %llu delivered again or out of order, next expected %llu", pe, s,
                   (unsigned long long)seq, (unsigned long long)c->next);
  beat_at(s, seq, &want_tx, &off, &dropped);
  if (dropped)
    return pe_fail("pe%d: stream %d sequence %llu delivered, but its segment was dropped from memory", pe, s,
                   (unsigned long long)seq);
  if (seq > c->next) add_skip(c, c->next, seq);
  c->next = seq + 1;
  c->delivered++;
  if (first) c->packets++;
  if (abort) {
    c->aborts++;
    c->abort_pending = 1;
  }
  return 0;
}

/* a gap event from the switch for stream s, with the low bits of the first dropped sequence number */
int crn_model_pe_gap(int pe, int s, long long payload) {
  copy_t *c = &copies[s];
  uint64_t low_mask = (1ull << GAP_LOW_BITS) - 1;
  uint64_t low = (uint64_t)payload & low_mask;
  uint64_t first;
  if (!c->on || c->pe != pe) return pe_fail("pe%d: gap event for stream %d, which has no copy to pe%d", pe, s, pe);
  /* the full number nearest below the next expected beat, or up to one window ahead of it */
  first = (c->next & ~low_mask) | low;
  if (first > c->next + (1ull << (GAP_LOW_BITS - 1))) first -= 1ull << GAP_LOW_BITS;
  else if (first + (1ull << (GAP_LOW_BITS - 1)) < c->next) first += 1ull << GAP_LOW_BITS;
  if (first < c->start)
    return pe_fail("pe%d: stream %d gap event from sequence %llu, before the copy started at %llu", pe, s,
                   (unsigned long long)first, (unsigned long long)c->start);
  for (int i = 0; i < c->gap_count; i++)
    if (c->gaps[i] == first)
      return pe_fail("pe%d: stream %d second gap event from sequence %llu", pe, s, (unsigned long long)first);
  if (c->gap_count == c->gap_cap) {
    c->gap_cap = c->gap_cap ? 2 * c->gap_cap : 16;
    c->gaps = (uint64_t *)realloc(c->gaps, (size_t)c->gap_cap * sizeof(uint64_t));
  }
  c->gaps[c->gap_count++] = first;
  c->abort_pending = 0;
  return 0;
}

static int gap_seen(const copy_t *c, uint64_t first) {
  for (int i = 0; i < c->gap_count; i++)
    if (c->gaps[i] == first) return 1;
  return 0;
}

/* the first dropped beat of every segment that a skipped range touches */
static int range_needs(int s, uint64_t seq, const range_t *r) {
  return seq >= r->first && seq < r->end && (seq == r->first || segment_start(s, seq));
}

/* at the end: every accepted beat of the copy delivered or announced, one gap event per segment of each
   skipped range, and none elsewhere. Beats after the last delivered one count as skipped. */
int crn_model_pe_final(int s) {
  copy_t *c = &copies[s];
  uint64_t tx;
  int off, dropped;
  uint64_t end = c->next;
  if (!c->on) return 0;
  while (beat_at(s, end, &tx, &off, &dropped)) end++;
  if (end > c->next) add_skip(c, c->next, end);
  c->next = end;
  c->mem_dropped = 0;
  for (uint64_t k = c->start; k < end; k++) {
    beat_at(s, k, &tx, &off, &dropped);
    if (dropped) c->mem_dropped++;
  }
  for (int i = 0; i < c->skip_count; i++) {
    range_t *r = &c->skips[i];
    for (uint64_t k = r->first; k < r->end; k++)
      if (range_needs(s, k, r) && !gap_seen(c, k))
        return pe_fail("pe%d: stream %d sequence %llu to %llu never delivered, and no gap event from %llu", c->pe, s,
                       (unsigned long long)r->first, (unsigned long long)(r->end - 1), (unsigned long long)k);
  }
  for (int g = 0; g < c->gap_count; g++) {
    int found = 0;
    for (int i = 0; i < c->skip_count && !found; i++) found = range_needs(s, c->gaps[g], &c->skips[i]);
    if (!found)
      return pe_fail("pe%d: stream %d gap event from sequence %llu, which starts no dropped segment of the copy",
                     c->pe, s, (unsigned long long)c->gaps[g]);
  }
  return 0;
}

long long crn_model_pe_query(int s, int what) {
  copy_t *c = &copies[s];
  switch (what) {
    case PqDelivered: return (long long)c->delivered;
    case PqSkipped: return (long long)c->skipped;
    case PqGapEvents: return c->gap_count;
    case PqAborts: return (long long)c->aborts;
    case PqNext: return (long long)c->next;
    case PqStart: return (long long)c->start;
    case PqMemDropped: return (long long)c->mem_dropped;
    case PqPackets: return (long long)c->packets;
    default: return -1;
  }
}

#ifdef __cplusplus
}
#endif
