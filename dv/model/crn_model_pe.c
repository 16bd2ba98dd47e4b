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
  PqUndelivered = 1,
  PqGapEvents = 2,
  PqAborts = 3,
  PqNext = 4,
  PqStart = 5,
  PqMemDropped = 6,
  PqPackets = 7,
  PqShortPackets = 8,
  PqAbortedBeats = 9,
  PqTorn = 10
};

#define GAP_LOW_BITS 44
#define PACKET_BEATS 16
#define NO_SEQ UINT64_MAX

long long crn_model_query(int s, int what);
void crn_model_beat_data(int stream, long long tx, svBitVecVal *data);

typedef struct {
  uint64_t first;
  uint64_t count;
} span_t;

typedef struct {
  int pe;
  int on;
  int resolved;
  uint64_t earliest;
  uint64_t start;
  uint64_t next;
  uint64_t delivered;
  uint64_t aborts;
  uint64_t aborted_beats;
  uint64_t packets;
  uint64_t short_packets;
  uint64_t mem_dropped;
  /* torn down by the containment of its engine */
  int torn;
  /* packet in progress */
  int open;
  int open_pe;
  uint64_t open_first;
  uint64_t open_count;
  int open_after_gap;
  uint64_t open_gap_before;
  /* an aborted packet whose beats need a run begun after the last gap event */
  int abort_owed;
  uint64_t abort_first;
  uint64_t abort_gap_before;
  int abort_after_gap;
  /* gap events in arrival order */
  uint64_t *gaps;
  int gap_count;
  int gap_cap;
  /* every beat received, delivered or aborted */
  span_t *spans;
  int span_count;
  int span_cap;
} copy_t;

/* a copy's engine changes at a segment boundary after the commit, so each change opens an epoch whose
   first beat is learnt from the first flit or gap event on its link */
#define MAX_EPOCHS 8
static copy_t epochs[CRN_STREAMS][MAX_EPOCHS];
static int epoch_count[CRN_STREAMS];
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

static uint64_t accepted(int s) { return (uint64_t)crn_model_query(s, 0); }

static int beat_at(int s, uint64_t seq, uint64_t *tx, int *seg_off, int *dropped) {
  return crn_model_beat_info(s, seq, tx, seg_off, dropped);
}

/* accepted sequence number at or after `from` whose send number is tx, or NO_SEQ; send numbers rise
   with sequence numbers */
static uint64_t seq_of_tx(int s, uint64_t from, uint64_t hint, uint64_t tx) {
  uint64_t lo = from, hi = accepted(s), t;
  int off, dropped;
  if (hint >= lo && hint < hi && beat_at(s, hint, &t, &off, &dropped) && t == tx) return hint;
  while (lo < hi) {
    uint64_t mid = lo + (hi - lo) / 2;
    beat_at(s, mid, &t, &off, &dropped);
    if (t < tx) lo = mid + 1;
    else hi = mid;
  }
  if (!beat_at(s, lo, &t, &off, &dropped) || t != tx) return NO_SEQ;
  return lo;
}

static int seg_off_of(int s, uint64_t seq) {
  uint64_t tx;
  int off, dropped;
  if (!beat_at(s, seq, &tx, &off, &dropped)) return -1;
  return off;
}

static void add_span(copy_t *c, uint64_t first, uint64_t count) {
  if (count == 0) return;
  if (c->span_count == c->span_cap) {
    c->span_cap = c->span_cap ? 2 * c->span_cap : 64;
    c->spans = (span_t *)realloc(c->spans, (size_t)c->span_cap * sizeof(span_t));
  }
  c->spans[c->span_count].first = first;
  c->spans[c->span_count].count = count;
  c->span_count++;
}

static uint64_t last_gap(const copy_t *c) { return c->gap_count ? c->gaps[c->gap_count - 1] : NO_SEQ; }

static int gap_seen(const copy_t *c, uint64_t first) {
  for (int i = c->gap_count - 1; i >= 0; i--)
    if (c->gaps[i] == first) return 1;
  return 0;
}

/* a gap event with first in (after, upto], where after NO_SEQ means none before */
static int gap_between(const copy_t *c, int has_after, uint64_t after, uint64_t upto) {
  for (int i = 0; i < c->gap_count; i++)
    if ((!has_after || c->gaps[i] > after) && c->gaps[i] <= upto) return 1;
  return 0;
}

/* an aborted packet's beats begin a run after the gap event that was last sent before the packet began,
   so a later gap event must start at or below the packet's first beat */
static int settle_abort(int s, copy_t *c) {
  if (!c->abort_owed) return 0;
  c->abort_owed = 0;
  if (!gap_between(c, c->abort_after_gap, c->abort_gap_before, c->abort_first))
    return pe_fail("pe%d: stream %d aborted packet from sequence %llu has no gap event at or before it after %s", c->pe,
                   s, (unsigned long long)c->abort_first,
                   c->abort_after_gap ? "the gap event sent before the packet began" : "the copy started");
  return 0;
}

static void free_epoch(copy_t *c) {
  free(c->gaps);
  free(c->spans);
  memset(c, 0, sizeof *c);
}

/* the copy of stream s goes to engine pe (-1 for none) from the first segment begun at or after `start` */
void crn_model_pe_copy(int s, int pe, long long start) {
  int n = epoch_count[s];
  copy_t *c;
  if (n > 0 && epochs[s][n - 1].pe == pe) return;
  if (n == MAX_EPOCHS) {
    free_epoch(&epochs[s][0]);
    memmove(&epochs[s][0], &epochs[s][1], (MAX_EPOCHS - 1) * sizeof(copy_t));
    memset(&epochs[s][MAX_EPOCHS - 1], 0, sizeof(copy_t));
    n--;
  }
  c = &epochs[s][n];
  memset(c, 0, sizeof *c);
  c->pe = pe;
  c->on = pe >= 0;
  c->earliest = (uint64_t)start;
  c->start = (uint64_t)start;
  c->next = (uint64_t)start;
  c->resolved = n == 0;
  epoch_count[s] = n + 1;
}

/* the newest of the last two epochs that sends to engine pe */
static copy_t *epoch_of(int s, int pe) {
  for (int i = epoch_count[s] - 1; i >= 0 && i >= epoch_count[s] - 2; i--)
    if (epochs[s][i].on && epochs[s][i].pe == pe) return &epochs[s][i];
  return NULL;
}

/* the first flit or gap event on an epoch's link gives its first beat, a segment start */
static int resolve(int s, copy_t *c, uint64_t seq, int pe) {
  if (c->resolved) return 0;
  if (seq < c->earliest || seg_off_of(s, seq) != 0)
    return pe_fail("pe%d: stream %d copy moved here begins at sequence %llu, not a segment start at or after %llu", pe,
                   s, (unsigned long long)seq, (unsigned long long)c->earliest);
  c->resolved = 1;
  c->start = seq;
  c->next = seq;
  return 0;
}

/* a bulk flit on processing link pe: a beat, or the abort flit that ends the packet in progress */
int crn_model_pe_flit(int pe, int s, const svBitVecVal *data, int first, int last, int abort) {
  copy_t *c = epoch_of(s, pe);
  uint64_t w1 = word_at(data, 1);
  uint64_t tx = word_at(data, 0);
  uint64_t seq;
  int off;
  svBitVecVal want[16];
  if (c == NULL) return pe_fail("pe%d: bulk flit of stream %d, which has no processing copy to pe%d", pe, s, pe);
  if (c->torn)
    return pe_fail("pe%d: bulk flit of stream %d after the copy was torn down by the engine's containment", pe, s);
  if (abort) {
    if (!c->open || c->open_pe != pe)
      return pe_fail("pe%d: abort flit of stream %d with no packet of the stream in progress", pe, s);
    c->aborts++;
    c->aborted_beats += c->open_count;
    add_span(c, c->open_first, c->open_count);
    c->abort_owed = 1;
    c->abort_first = c->open_first;
    c->abort_after_gap = c->open_after_gap;
    c->abort_gap_before = c->open_gap_before;
    c->open = 0;
    return 0;
  }
  if ((w1 >> 56) != 0xb7 || (int)((w1 >> 48) & 0xff) != s)
    return pe_fail("pe%d: bulk flit of stream %d holds %016llx %016llx, no beat of that stream", pe, s,
                   (unsigned long long)w1, (unsigned long long)tx);
  crn_model_beat_data(s, (long long)tx, want);
  if (memcmp(want, data, sizeof want) != 0)
    return pe_fail("pe%d: stream %d beat of send number %llu corrupted", pe, s, (unsigned long long)tx);
  seq = seq_of_tx(s, c->start, c->open ? c->open_first + c->open_count : c->next, tx);
  if (seq == NO_SEQ)
    return pe_fail("pe%d: stream %d beat of send number %llu, which the stream never accepted after the copy began "
                   "at sequence %llu",
                   pe, s, (unsigned long long)tx, (unsigned long long)c->start);
  off = seg_off_of(s, seq);
  if (!c->resolved && (!first || resolve(s, c, seq, pe))) {
    if (!first) return pe_fail("pe%d: stream %d beat without first before any packet of its copy", pe, s);
    return 1;
  }
  if (first) {
    /* a packet that breaks a rule is still followed, so that one fault is reported once */
    int rc = 0;
    if (c->open) rc = pe_fail("pe%d: stream %d packet begins while another of the stream is open", pe, s);
    else if (settle_abort(s, c)) rc = 1;
    else if (seq < c->next)
      rc = pe_fail("pe%d: stream %d packet from sequence %llu repeats or goes back, next undelivered is %llu", pe, s,
                   (unsigned long long)seq, (unsigned long long)c->next);
    else if (off % PACKET_BEATS != 0)
      rc = pe_fail("pe%d: stream %d packet begins at sequence %llu, beat %d of its segment", pe, s,
                   (unsigned long long)seq, off);
    else if (c->gap_count && last_gap(c) >= seq)
      rc = pe_fail("pe%d: stream %d packet from sequence %llu after a gap event from %llu", pe, s,
                   (unsigned long long)seq, (unsigned long long)last_gap(c));
    else if (seq > c->next && !gap_seen(c, c->next))
      rc = pe_fail("pe%d: stream %d packet from sequence %llu skips %llu beats from %llu with no gap event from %llu "
                   "before it",
                   pe, s, (unsigned long long)seq, (unsigned long long)(seq - c->next), (unsigned long long)c->next,
                   (unsigned long long)c->next);
    c->open = 1;
    c->open_pe = pe;
    c->open_first = seq;
    c->open_count = 0;
    c->open_after_gap = c->gap_count > 0;
    c->open_gap_before = last_gap(c);
    if (rc) {
      c->open_count = 1;
      if (seq >= c->next) c->next = seq + 1;
      if (last) c->open = 0;
      return rc;
    }
  } else {
    if (!c->open || c->open_pe != pe) {
      c->open = 1;
      c->open_pe = pe;
      c->open_first = seq;
      c->open_count = last ? 0 : 1;
      c->open_after_gap = c->gap_count > 0;
      c->open_gap_before = last_gap(c);
      if (last) c->open = 0;
      return pe_fail("pe%d: stream %d beat of sequence %llu without first outside a packet", pe, s,
                     (unsigned long long)seq);
    }
    if (seq != c->open_first + c->open_count) {
      uint64_t held = c->open_first + c->open_count;
      c->open_first = seq - c->open_count;
      return pe_fail("pe%d: stream %d packet holds sequence %llu where %llu was next", pe, s, (unsigned long long)seq,
                     (unsigned long long)held);
    }
    if (off == 0)
      return pe_fail("pe%d: stream %d packet from %llu crosses into the segment of sequence %llu", pe, s,
                     (unsigned long long)c->open_first, (unsigned long long)seq);
  }
  c->open_count++;
  if (c->open_count > PACKET_BEATS)
    return pe_fail("pe%d: stream %d packet from %llu longer than 16 beats", pe, s, (unsigned long long)c->open_first);
  if (last) {
    /* a short packet ends a segment cut off by a stop: the next beat is not accepted yet or begins a segment */
    if (c->open_count < PACKET_BEATS) {
      int next_off = seg_off_of(s, seq + 1);
      if (next_off > 0)
        return pe_fail("pe%d: stream %d packet from %llu of %llu beats ends inside a segment that goes on", pe, s,
                       (unsigned long long)c->open_first, (unsigned long long)c->open_count);
      c->short_packets++;
    }
    add_span(c, c->open_first, c->open_count);
    c->delivered += c->open_count;
    c->packets++;
    c->next = seq + 1;
    c->open = 0;
  }
  return 0;
}

/* a gap event for stream s with bits 43:0 of the first undelivered beat of its run */
int crn_model_pe_gap(int pe, int s, long long payload, int tag) {
  copy_t *c = epoch_of(s, pe);
  uint64_t low_mask = (1ull << GAP_LOW_BITS) - 1;
  uint64_t low = (uint64_t)payload & low_mask;
  uint64_t first;
  if (c == NULL) return pe_fail("pe%d: gap event for stream %d, which has no copy to pe%d", pe, s, pe);
  if (c->torn)
    return pe_fail("pe%d: gap event for stream %d after the copy was torn down by the engine's containment", pe, s);
  if (tag != 0) return pe_fail("pe%d: gap event for stream %d with tag %d", pe, s, tag);
  if (c->open)
    return pe_fail("pe%d: gap event for stream %d inside a packet of the stream from %llu", pe, s,
                   (unsigned long long)c->open_first);
  first = (c->next & ~low_mask) | low;
  if (first + (1ull << (GAP_LOW_BITS - 1)) < c->next) first += 1ull << GAP_LOW_BITS;
  if (resolve(s, c, first, pe)) return 1;
  if (first < c->next)
    return pe_fail("pe%d: stream %d gap event from sequence %llu, already delivered (next undelivered %llu)", pe, s,
                   (unsigned long long)first, (unsigned long long)c->next);
  if (first >= accepted(s))
    return pe_fail("pe%d: stream %d gap event from sequence %llu, which is not accepted yet (%llu accepted)", pe, s,
                   (unsigned long long)first, (unsigned long long)accepted(s));
  if (c->gap_count && first <= last_gap(c))
    return pe_fail("pe%d: stream %d gap event from sequence %llu after one from %llu", pe, s,
                   (unsigned long long)first, (unsigned long long)last_gap(c));
  if (c->gap_count == c->gap_cap) {
    c->gap_cap = c->gap_cap ? 2 * c->gap_cap : 16;
    c->gaps = (uint64_t *)realloc(c->gaps, (size_t)c->gap_cap * sizeof(uint64_t));
  }
  c->gaps[c->gap_count++] = first;
  return 0;
}

/* the engine's containment tears down the copy of stream s to it: a packet in progress ends without a flit, the
   beats not yet delivered are lost without a gap event, and the copy stays off until software commits it again */
void crn_model_pe_teardown(int s, int pe) {
  copy_t *c = epoch_of(s, pe);
  if (c == NULL) return;
  if (c->open) add_span(c, c->open_first, c->open_count);
  c->open = 0;
  c->abort_owed = 0;
  c->torn = 1;
  crn_model_pe_copy(s, -1, (long long)accepted(s));
}

/* first segment start at or after seq, or the accepted count */
static uint64_t segment_at_or_after(int s, uint64_t seq) {
  uint64_t end = accepted(s);
  while (seq < end && seg_off_of(s, seq) != 0) seq++;
  return seq < end ? seq : end;
}

/* with the stream stopped and the links quiet: every undelivered tail is announced, no packet is open, and
   no beat that reached an engine belongs to a segment the memory path dropped */
static int final_epoch(int s, int i) {
  copy_t *c = &epochs[s][i];
  copy_t *later = i + 1 < epoch_count[s] ? &epochs[s][i + 1] : NULL;
  uint64_t tx;
  int off, dropped;
  uint64_t end = accepted(s);
  if (!c->on || !c->resolved) return 0;
  if (later) end = segment_at_or_after(s, later->earliest > c->next ? later->earliest : c->next);
  c->mem_dropped = 0;
  for (uint64_t k = c->start; k < end; k++) {
    beat_at(s, k, &tx, &off, &dropped);
    if (dropped) c->mem_dropped++;
  }
  if (c->open)
    return pe_fail("pe%d: stream %d packet from %llu never ended", c->pe, s, (unsigned long long)c->open_first);
  if (settle_abort(s, c)) return 1;
  if (!c->torn && end > c->next && !gap_seen(c, c->next))
    return pe_fail("pe%d: stream %d sequence %llu to %llu never delivered, and no gap event from %llu", c->pe, s,
                   (unsigned long long)c->next, (unsigned long long)(end - 1), (unsigned long long)c->next);
  if (later && later->on && (later->resolved ? later->start > end : accepted(s) > end) && !gap_seen(c, c->next))
    return pe_fail("pe%d: stream %d copy moved to pe%d, and the beats from %llu reached neither engine nor a gap event",
                   c->pe, s, later->pe, (unsigned long long)end);
  for (int k = 0; k < c->span_count; k++) {
    if (later && later->resolved && c->spans[k].first + c->spans[k].count > later->start)
      return pe_fail("pe%d: stream %d sequence %llu reached the engine after the copy moved to pe%d at %llu", c->pe, s,
                     (unsigned long long)c->spans[k].first, later->pe, (unsigned long long)later->start);
    for (uint64_t q = c->spans[k].first; q < c->spans[k].first + c->spans[k].count; q++) {
      beat_at(s, q, &tx, &off, &dropped);
      if (dropped)
        return pe_fail("pe%d: stream %d sequence %llu reached the engine, but the memory path dropped its segment",
                       c->pe, s, (unsigned long long)q);
    }
  }
  return 0;
}

int crn_model_pe_final(int s) {
  for (int i = 0; i < epoch_count[s]; i++)
    if (final_epoch(s, i)) return 1;
  return 0;
}

/* figures summed over the epochs of a copy; the next undelivered beat is the newest epoch's */
long long crn_model_pe_query(int s, int what) {
  long long sum = 0;
  copy_t *last = NULL;
  copy_t *first = NULL;
  for (int i = 0; i < epoch_count[s]; i++) {
    copy_t *c = &epochs[s][i];
    if (!c->on) continue;
    if (!first) first = c;
    last = c;
    switch (what) {
      case PqDelivered: sum += (long long)c->delivered; break;
      case PqGapEvents: sum += c->gap_count; break;
      case PqAborts: sum += (long long)c->aborts; break;
      case PqMemDropped: sum += (long long)c->mem_dropped; break;
      case PqPackets: sum += (long long)c->packets; break;
      case PqShortPackets: sum += (long long)c->short_packets; break;
      case PqAbortedBeats: sum += (long long)c->aborted_beats; break;
      case PqTorn: sum += c->torn; break;
      default: break;
    }
  }
  if (!first) return what == PqNext || what == PqStart ? (long long)accepted(s) : 0;
  switch (what) {
    case PqUndelivered: return (long long)(accepted(s) - first->start) - crn_model_pe_query(s, PqDelivered);
    case PqNext: return (long long)last->next;
    case PqStart: return (long long)first->start;
    default: return sum;
  }
}

#ifdef __cplusplus
}
#endif
