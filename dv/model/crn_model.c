#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "crn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { StIdle = 0, StArmed = 1, StTriggered = 2, StStopping = 3, StStopped = 4 };
enum { BarModule = 0, BarRegister = 1, BarPostTrigger = 2 };
enum {
  QAccepted = 0,
  QWritten = 1,
  QAcked = 2,
  QState = 3,
  QTrigSeen = 4,
  QTrigAddr = 5,
  QLastAddr = 6,
  QGapCount = 7,
  QDropCount = 8,
  QDiscard = 9,
  QTrigTs = 10,
  QBarriers = 11,
  QArmSeq = 12,
  QTrigSeq = 13,
  QTotalGaps = 14,
  QStaleLines = 15,
  QRingsInForce = 16,
  QRingsLost = 17,
  QRingsTrig = 18,
  QRingsLast = 19,
  QPending = 20,
  QHandOver = 21,
  QErrorFrom = 22,
  QHandOverSeq = 23,
  QHandOverDrops = 24
};

/* per-ring queries */
enum {
  RqTrigAddr = 0,
  RqLastAddr = 1,
  RqWritten = 2,
  RqTrigWrap = 3,
  RqAckedAddr = 4,
  RqNext = 5,
  RqGapFirst = 6,
  RqGapEnd = 7
};

/* how a ring fares at a hand-over */
enum { RingNone = 0, RingSame, RingAdded, RingRemoved, RingRebased, RingCarried };

/* a change that waits for its hand-over: none, one that the first write of an added or re-based
   ring places, one that only removes rings and is placed at the next segment start, or a disabled
   entry, which ends a running stream at the next segment start */
enum { PendNone = 0, PendRevealed = 1, PendRemoval = 2, PendDisable = 3 };

/* cover counts of multicast */
enum {
  McRingCount = 0,
  McAddedRunning = 4,
  McRemovedRunning = 5,
  McLostRunning = 6,
  McGapMulticast = 7,
  McReaderOldest = 8,
  McReaderLevel = 9,
  McCoverCount = 10
};

/* gap records kept per stream, to check that none spans a hand-over placed after it was written */
#define CRN_GAP_NOTES 64

/* beats a commit may precede its hand-over by and still miss the first segment start after it */
#define CRN_HANDOVER_SLACK 32

typedef struct {
  uint8_t mask;
  uint64_t base[CRN_MEM_PORTS];
  uint64_t size[CRN_MEM_PORTS];
  uint64_t origin[CRN_MEM_PORTS];
} ring_set_t;

typedef struct {
  uint64_t tx;
  uint32_t set;
  uint8_t wmask;
  uint8_t amask;
  uint8_t skip;
  uint8_t full_written;
  uint8_t full_acked;
  int seg_off;
  int dropped;
} beat_t;

typedef struct {
  int flush;
  int source;
  int tag;
  uint64_t covered;
  int done_msg;
  int done_reg;
} barrier_t;

typedef struct {
  int cfg_valid;
  int cfg_multi;
  int cfg_port;
  uint8_t cfg_mask;
  uint64_t cfg_base[CRN_MEM_PORTS];
  uint64_t cfg_size[CRN_MEM_PORTS];
  uint32_t cfg_post;
  int multi;
  int port;
  uint32_t cur;
  ring_set_t *sets;
  uint32_t set_count;
  uint32_t set_cap;
  int pend;
  int pend_multi;
  ring_set_t pend_rs;
  int kind[CRN_MEM_PORTS];
  uint64_t move_seq;
  uint64_t hand_h;
  uint32_t pend_set;
  int late_ok;
  int disabled;
  int amb[CRN_MEM_PORTS];
  uint64_t amb_h[CRN_MEM_PORTS];
  uint64_t hand_overs;
  uint64_t hand_seq;
  uint32_t post;
  int state;
  uint64_t seq;
  uint64_t arm_seq;
  int trig_seen;
  uint64_t trig_seq;
  uint64_t trig_ts;
  uint64_t post_end;
  uint64_t discard;
  uint64_t gap_count;
  uint64_t drop_count;
  uint64_t total_gaps;
  int allow_gaps;
  int expect_error;
  int torn;
  int write_error;
  uint64_t write_error_seq;
  uint8_t lost;
  uint8_t gone;
  uint64_t gone_h;
  int change_valid;
  uint64_t change_seq;
  uint64_t gap_first[CRN_MEM_PORTS];
  uint64_t gap_end[CRN_MEM_PORTS];
  int last_was_gap[CRN_MEM_PORTS];
  beat_t *beats;
  uint64_t beat_cap;
  uint64_t wr_ptr[CRN_MEM_PORTS];
  uint64_t ack_ptr[CRN_MEM_PORTS];
  uint64_t ring_written[CRN_MEM_PORTS];
  uint64_t written;
  uint64_t acked;
  uint64_t note_first[CRN_GAP_NOTES];
  uint64_t note_end[CRN_GAP_NOTES];
  uint64_t notes;
  barrier_t *bars;
  int bar_count;
  int bar_cap;
} stream_t;

static stream_t streams[CRN_STREAMS];
static crn_map_t mem_map;
static crn_map_t ref_map;
static uint64_t model_seed;
#define CRN_TRIG_HISTORY 4096
static uint64_t trig_hist[CRN_STREAMS][CRN_TRIG_HISTORY];
static long long trig_hist_num[CRN_STREAMS][CRN_TRIG_HISTORY];
static uint64_t stale_lines;
static char err_buf[1024];

static int fail(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(err_buf, sizeof err_buf, fmt, ap);
  va_end(ap);
  return 1;
}

const char *crn_model_error(void) { return err_buf; }

uint64_t crn_mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

/* line maps */

crn_line_t *crn_map_get(crn_map_t *map, uint64_t key, int create) {
  if (map->slots == NULL) {
    if (!create) return NULL;
    map->size = 1024;
    map->slots = (crn_line_t *)calloc(map->size, sizeof(crn_line_t));
  }
  if (create && 2 * (map->count + 1) > map->size) {
    crn_line_t *old = map->slots;
    uint64_t old_size = map->size;
    map->size *= 2;
    map->slots = (crn_line_t *)calloc(map->size, sizeof(crn_line_t));
    map->count = 0;
    for (uint64_t i = 0; i < old_size; i++) {
      if (!old[i].used) continue;
      crn_line_t *slot = crn_map_get(map, old[i].key, 1);
      memcpy(slot, &old[i], sizeof(crn_line_t));
    }
    free(old);
  }
  uint64_t idx = crn_mix(key) & (map->size - 1);
  while (map->slots[idx].used) {
    if (map->slots[idx].key == key) return &map->slots[idx];
    idx = (idx + 1) & (map->size - 1);
  }
  if (!create) return NULL;
  map->slots[idx].used = 1;
  map->slots[idx].key = key;
  map->slots[idx].known = 0;
  map->slots[idx].stale = 0;
  map->count++;
  return &map->slots[idx];
}

static uint64_t line_key(int port, uint64_t line) { return ((uint64_t)port << 48) | line; }

/* unwritten memory reads as a pattern of port and line */
void crn_pattern_line(int port, uint64_t line, uint8_t *out) {
  for (int w = 0; w < 8; w++) {
    uint64_t v = crn_mix(model_seed ^ crn_mix(line_key(port, line) * 8 + w) ^ 0x6d656d00ull);
    memcpy(out + 8 * w, &v, 8);
  }
}

static void to_bytes(const svBitVecVal *data, uint8_t *out) {
  for (int i = 0; i < 16; i++) {
    uint32_t v = data[i];
    out[4 * i] = v & 0xff;
    out[4 * i + 1] = (v >> 8) & 0xff;
    out[4 * i + 2] = (v >> 16) & 0xff;
    out[4 * i + 3] = (v >> 24) & 0xff;
  }
}

static void from_bytes(const uint8_t *in, svBitVecVal *data) {
  for (int i = 0; i < 16; i++) {
    data[i] = (uint32_t)in[4 * i] | ((uint32_t)in[4 * i + 1] << 8) | ((uint32_t)in[4 * i + 2] << 16) |
              ((uint32_t)in[4 * i + 3] << 24);
  }
}

static uint64_t strb_mask(const svBitVecVal *strb) { return (uint64_t)strb[0] | ((uint64_t)strb[1] << 32); }

static uint64_t word64(const uint8_t *bytes, int index) {
  uint64_t v;
  memcpy(&v, bytes + 8 * index, 8);
  return v;
}

void crn_model_init(int seed) {
  model_seed = crn_mix((uint64_t)(uint32_t)seed);
  for (int s = 0; s < CRN_STREAMS; s++) {
    free(streams[s].beats);
    free(streams[s].bars);
    free(streams[s].sets);
  }
  memset(streams, 0, sizeof streams);
  memset(trig_hist_num, 0xff, sizeof trig_hist_num);
  stale_lines = 0;
}

/* every beat carries its stream, its send number and a hash of both */
static void beat_bytes(int stream, uint64_t tx, uint8_t *out) {
  uint64_t words[8];
  uint64_t h = crn_mix(model_seed ^ ((uint64_t)stream << 56) ^ tx);
  words[0] = tx;
  words[1] = (0xb7ull << 56) | ((uint64_t)(stream & 0xff) << 48) | (h & 0xffffffffffffull);
  for (int w = 2; w < 8; w++) words[w] = crn_mix(h + (uint64_t)w);
  memcpy(out, words, 64);
}

void crn_model_beat_data(int stream, long long tx, svBitVecVal *data) {
  uint8_t bytes[64];
  beat_bytes(stream, (uint64_t)tx, bytes);
  from_bytes(bytes, data);
}

int crn_model_beat_decode(const svBitVecVal *data, int *stream, long long *tx) {
  uint8_t bytes[64], again[64];
  to_bytes(data, bytes);
  uint64_t w1 = word64(bytes, 1);
  if ((w1 >> 56) != 0xb7) return 0;
  *stream = (int)((w1 >> 48) & 0xff);
  *tx = (long long)word64(bytes, 0);
  beat_bytes(*stream, (uint64_t)*tx, again);
  return memcmp(bytes, again, 64) == 0;
}

static void describe(const uint8_t *bytes, char *out, size_t len) {
  uint64_t w1 = word64(bytes, 1);
  uint8_t again[64];
  if ((w1 >> 56) == 0xb7) {
    int s = (int)((w1 >> 48) & 0xff);
    uint64_t tx = word64(bytes, 0);
    beat_bytes(s, tx, again);
    snprintf(out, len, "beat of stream %d send number %llu%s", s, (unsigned long long)tx,
             memcmp(bytes, again, 64) ? " (corrupted)" : "");
  } else if ((uint32_t)(word64(bytes, 0) >> 32) == CRN_GAP_MAGIC) {
    snprintf(out, len, "gap record of stream %d first %llu beats %llu", (int)(word64(bytes, 0) & 0xff),
             (unsigned long long)word64(bytes, 1), (unsigned long long)word64(bytes, 2));
  } else {
    snprintf(out, len, "unknown data %016llx %016llx", (unsigned long long)word64(bytes, 1),
             (unsigned long long)word64(bytes, 0));
  }
}

/* stream model */

static long long mc_cover[McCoverCount];

/* a failure found where no caller can report it, given with the next circuit write */
static int deferred_fail;

static int popcount4(uint8_t mask) { return (mask & 1) + ((mask >> 1) & 1) + ((mask >> 2) & 1) + ((mask >> 3) & 1); }

static int lowest_ring(uint8_t mask) {
  for (int m = 0; m < CRN_MEM_PORTS; m++)
    if ((mask >> m) & 1) return m;
  return -1;
}

static uint32_t push_set(stream_t *st, const ring_set_t *rs) {
  if (st->set_count == st->set_cap) {
    st->set_cap = st->set_cap ? 2 * st->set_cap : 16;
    st->sets = (ring_set_t *)realloc(st->sets, (size_t)st->set_cap * sizeof(ring_set_t));
  }
  st->sets[st->set_count] = *rs;
  return st->set_count++;
}

/* the ring set of the first stream state: no ring */
static void init_sets(stream_t *st) {
  ring_set_t none;
  memset(&none, 0, sizeof none);
  if (st->set_count == 0) st->cur = push_set(st, &none);
}

static const ring_set_t *set_of(const stream_t *st, uint64_t seq) { return &st->sets[st->beats[seq].set]; }

static uint64_t set_addr(const ring_set_t *rs, int m, uint64_t seq) {
  uint64_t lines = rs->size[m] / CRN_LINE_BYTES;
  if (lines == 0) return rs->base[m];
  return rs->base[m] + ((seq - rs->origin[m]) % lines) * CRN_LINE_BYTES;
}

static uint64_t beat_addr(const stream_t *st, uint64_t seq, int m) { return set_addr(set_of(st, seq), m, seq); }

static int in_ring(const stream_t *st, uint64_t seq, int m) { return (set_of(st, seq)->mask >> m) & 1; }

/* rings that must still write or acknowledge a beat: those of its set that were not lost before */
static uint8_t need_of(const stream_t *st, uint64_t seq) { return set_of(st, seq)->mask & (uint8_t)~st->beats[seq].skip; }

static void settle(stream_t *st, uint64_t seq) {
  beat_t *b = &st->beats[seq];
  uint8_t need = need_of(st, seq);
  int w = (b->wmask & need) == need;
  int a = (b->amask & need) == need;
  if (w != b->full_written) {
    if (w) st->written++;
    else st->written--;
    b->full_written = (uint8_t)w;
  }
  if (a != b->full_acked) {
    if (a) st->acked++;
    else st->acked--;
    b->full_acked = (uint8_t)a;
  }
}

static void settle_range(stream_t *st, uint64_t from, uint64_t to) {
  for (uint64_t k = from; k < to && k < st->seq; k++) settle(st, k);
}

static int segment_start(const stream_t *st, uint64_t seq) { return ((seq - st->arm_seq) % CRN_SEG_BEATS) == 0; }

static uint64_t next_segment_start(const stream_t *st, uint64_t seq) {
  uint64_t off = (seq - st->arm_seq) % CRN_SEG_BEATS;
  return off == 0 ? seq : seq + (CRN_SEG_BEATS - off);
}

/* A lost ring stays in the ring set of the beats accepted until the stream takes the entry that
   containment hands it, at the next segment boundary or at once while idle or stopped. Those beats
   do not wait for the lost ring. */
static int lost_handed(const stream_t *st) {
  return st->gone && (st->seq >= st->gone_h || st->state == StIdle || st->state == StStopped);
}

static void take_lost(stream_t *st) {
  if (!lost_handed(st)) return;
  ring_set_t rs = st->sets[st->cur];
  rs.mask &= (uint8_t)~st->gone;
  st->cur = push_set(st, &rs);
  st->port = lowest_ring(rs.mask);
  if (st->pend == PendRemoval) {
    rs = st->sets[st->pend_set];
    rs.mask &= (uint8_t)~st->gone;
    st->pend_set = push_set(st, &rs);
  }
  st->gone = 0;
}

/* an accepted change or a lost ring of a running stream, whose hand-over ends a gap run */
static void note_change(stream_t *st) {
  st->change_valid = 1;
  st->change_seq = st->seq;
}

/* the hand-over of the last change fell on segment boundary end, the first after it or, for a
   change that came too close to that one, the next */
static int change_ends_run(const stream_t *st, uint64_t end) {
  if (!st->change_valid || st->change_seq > end || !segment_start(st, end)) return 0;
  uint64_t h = next_segment_start(st, st->change_seq);
  return end == h || (end == h + CRN_SEG_BEATS && h - st->change_seq < CRN_HANDOVER_SLACK);
}

/* a commit the switch accepted: ring settings wait for the next arm, a new port for the next segment */
static int configure_entry(int s, int multi, int port, uint8_t mask, const uint64_t *base, const uint64_t *size,
                           uint32_t post);

void crn_model_configure(int s, int port, long long base, long long size, int post) {
  uint64_t b[CRN_MEM_PORTS] = {0};
  uint64_t z[CRN_MEM_PORTS] = {0};
  b[port & 3] = (uint64_t)base;
  z[port & 3] = (uint64_t)size;
  if (configure_entry(s, 0, port & 3, (uint8_t)(1u << (port & 3)), b, z, (uint32_t)post)) deferred_fail = 1;
}

/* the rings of an entry with the ring set on, given ring by ring before the commit */
static uint64_t staged_base[CRN_STREAMS][CRN_MEM_PORTS];
static uint64_t staged_size[CRN_STREAMS][CRN_MEM_PORTS];

void crn_model_stage_ring(int s, int m, long long base, long long size) {
  staged_base[s][m & 3] = (uint64_t)base;
  staged_size[s][m & 3] = (uint64_t)size;
}

int crn_model_configure_rings(int s, int mask, int post) {
  return configure_entry(s, 1, lowest_ring((uint8_t)mask), (uint8_t)mask, staged_base[s], staged_size[s],
                         (uint32_t)post);
}

void crn_model_allow_gaps(int s, int allow) { streams[s].allow_gaps = allow; }

void crn_model_expect_error(int s, int on) { streams[s].expect_error = on; }

/* global reset: streams lose their state, memory keeps its contents */
void crn_model_reset(void) {
  for (int s = 0; s < CRN_STREAMS; s++) {
    free(streams[s].beats);
    free(streams[s].bars);
    free(streams[s].sets);
  }
  memset(streams, 0, sizeof streams);
}

/* a line whose contents can no longer be predicted, such as one written when a reset hit */
void crn_ref_stale(int port, long long local) {
  crn_line_t *l = crn_map_get(&ref_map, line_key(port, (uint64_t)local / 64), 1);
  l->known = 0;
  l->stale = 1;
}

/* the change in force from beat h on: every beat from h takes the new set */
static uint32_t handed_set(stream_t *st, uint64_t h) {
  ring_set_t rs = st->pend_rs;
  const ring_set_t *old = &st->sets[st->cur];
  for (int m = 0; m < CRN_MEM_PORTS; m++) {
    if (!((rs.mask >> m) & 1)) continue;
    switch (st->kind[m]) {
      case RingSame: rs.origin[m] = old->origin[m]; break;
      case RingCarried: break;
      default: rs.origin[m] = h; break;
    }
  }
  return push_set(st, &rs);
}

static void end_pending(stream_t *st, uint32_t set) {
  st->cur = set;
  st->multi = st->pend_multi;
  st->port = lowest_ring(st->sets[set].mask);
  st->pend = PendNone;
  st->hand_overs++;
  for (int m = 0; m < CRN_MEM_PORTS; m++) st->amb[m] = 0;
}

static int apply_set(stream_t *st, int s, uint64_t h, uint32_t set);

/* a change that can no longer wait, because the switch took a newer commit or an arm: a removal keeps
   the place it has, and a change no ring has placed yet took the first segment start after its
   commit, or none when the stream took no beat since */
static int settle_pending(stream_t *st, int s) {
  /* a disabled entry that a stop beat to Stopping off a segment start is taken once the stream has
     stopped, where it changes no state */
  if (st->pend == PendDisable) {
    if (st->state == StArmed || st->state == StTriggered) return 0;
    st->pend = PendNone;
    st->hand_overs++;
    st->disabled = 1;
    return 0;
  }
  if (st->pend == PendRemoval) {
    st->hand_seq = st->hand_h;
    end_pending(st, st->pend_set);
    return 0;
  }
  if (st->pend != PendRevealed) return 0;
  uint64_t h = next_segment_start(st, st->move_seq);
  if (h > st->seq) h = st->seq;
  st->hand_seq = h;
  uint32_t set = handed_set(st, h);
  int err = apply_set(st, s, h, set);
  for (int r = 0; r < CRN_MEM_PORTS; r++)
    if ((st->kind[r] == RingAdded || st->kind[r] == RingCarried) && st->wr_ptr[r] < h) st->wr_ptr[r] = h;
  end_pending(st, set);
  return err;
}

static int configure_entry(int s, int multi, int port, uint8_t mask, const uint64_t *base, const uint64_t *size,
                           uint32_t post) {
  stream_t *st = &streams[s];
  int running = st->state == StArmed || st->state == StTriggered;
  int err = 0;
  init_sets(st);
  /* a single ring moved again before its first move was seen keeps waiting, as in release 1.0 */
  int single_move = !multi && !st->multi && st->pend == PendRevealed && !st->pend_multi;
  if (single_move && running) st->pend = PendNone;
  else err = settle_pending(st, s);
  st->cfg_multi = multi;
  st->cfg_port = port;
  st->cfg_mask = mask;
  for (int m = 0; m < CRN_MEM_PORTS; m++) {
    st->cfg_base[m] = base[m];
    st->cfg_size[m] = size[m];
  }
  st->cfg_post = post;
  st->disabled = 0;
  take_lost(st);
  /* a lost ring not yet handed over counts as added again */
  ring_set_t in_force = st->sets[st->cur];
  in_force.mask &= (uint8_t)~st->gone;
  const ring_set_t *old = &in_force;
  if (!st->cfg_valid || !running) {
    /* idle or stopped: the rings change at once, and the next arm places them */
    ring_set_t rs = *old;
    if (!st->cfg_valid || !multi || !st->multi) {
      rs.mask = mask;
      if (!multi && st->cfg_valid && !st->multi && old->mask != 0) {
        int from = lowest_ring(old->mask);
        rs.base[port] = old->base[from];
        rs.size[port] = old->size[from];
        rs.origin[port] = old->origin[from];
      }
    } else {
      rs.mask = mask;
    }
    st->cur = push_set(st, &rs);
    st->multi = multi;
    st->port = port;
    st->cfg_valid = 1;
    st->gone = 0;
    return err;
  }
  st->cfg_valid = 1;
  note_change(st);
  /* a single ring that stays a single ring: settings wait for the arm, a move carries the position */
  if (!multi && !st->multi) {
    if (port == st->port) return err;
    int from = st->port;
    memset(st->kind, 0, sizeof st->kind);
    st->pend_rs = *old;
    st->pend_rs.mask = (uint8_t)(1u << port);
    st->pend_rs.base[port] = old->base[from];
    st->pend_rs.size[port] = old->size[from];
    st->pend_rs.origin[port] = old->origin[from];
    st->kind[port] = RingCarried;
    st->kind[from] = RingRemoved;
    st->pend_multi = 0;
    st->pend = PendRevealed;
    st->move_seq = st->seq;
    return err;
  }
  /* every ring of the new entry against the entry in force */
  int revealing = 0;
  int removing = 0;
  memset(&st->pend_rs, 0, sizeof st->pend_rs);
  st->pend_rs.mask = mask;
  for (int m = 0; m < CRN_MEM_PORTS; m++) {
    int was = (old->mask >> m) & 1;
    int now = (mask >> m) & 1;
    st->kind[m] = RingNone;
    st->amb[m] = 0;
    if (now) {
      st->pend_rs.base[m] = base[m];
      st->pend_rs.size[m] = size[m];
    }
    if (was && now && multi && st->multi && old->base[m] == base[m] && old->size[m] == size[m]) {
      st->kind[m] = RingSame;
      st->pend_rs.origin[m] = old->origin[m];
    } else if (was && now) {
      st->kind[m] = RingRebased;
      revealing = 1;
    } else if (now) {
      st->kind[m] = RingAdded;
      revealing = 1;
    } else if (was) {
      st->kind[m] = RingRemoved;
      removing = 1;
    }
  }
  st->pend_multi = multi;
  st->move_seq = st->seq;
  if (revealing) {
    st->pend = PendRevealed;
  } else if (removing) {
    st->pend = PendRemoval;
    st->hand_h = next_segment_start(st, st->seq);
    st->late_ok = st->hand_h - st->move_seq < CRN_HANDOVER_SLACK;
    ring_set_t rs = *old;
    rs.mask = mask;
    st->pend_set = push_set(st, &rs);
  } else {
    st->multi = multi;
  }
  return err;
}

void crn_model_arm(int s) {
  stream_t *st = &streams[s];
  ring_set_t rs;
  init_sets(st);
  if (settle_pending(st, s)) deferred_fail = 1;
  memset(&rs, 0, sizeof rs);
  if (st->cfg_multi) {
    rs.mask = st->cfg_mask;
    for (int m = 0; m < CRN_MEM_PORTS; m++) {
      if (!((rs.mask >> m) & 1)) continue;
      rs.base[m] = st->cfg_base[m];
      rs.size[m] = st->cfg_size[m];
      rs.origin[m] = st->seq;
    }
  } else {
    int p = st->cfg_port;
    rs.mask = (uint8_t)(1u << p);
    rs.base[p] = st->cfg_base[p];
    rs.size[p] = st->cfg_size[p];
    rs.origin[p] = st->seq;
  }
  st->cur = push_set(st, &rs);
  st->multi = st->cfg_multi;
  st->port = lowest_ring(rs.mask);
  st->post = st->cfg_post;
  st->state = StArmed;
  st->arm_seq = st->seq;
  st->trig_seen = 0;
  st->gap_count = 0;
  st->drop_count = 0;
  st->write_error = 0;
  st->lost = 0;
  st->gone = 0;
  st->change_valid = 0;
}

static void add_barrier(stream_t *st, int flush, int source, int tag, uint64_t covered) {
  if (st->bar_count == st->bar_cap) {
    st->bar_cap = st->bar_cap ? 2 * st->bar_cap : 16;
    st->bars = (barrier_t *)realloc(st->bars, (size_t)st->bar_cap * sizeof(barrier_t));
  }
  barrier_t *b = &st->bars[st->bar_count++];
  b->flush = flush;
  b->source = source;
  b->tag = tag;
  b->covered = covered;
  b->done_msg = 0;
  b->done_reg = 0;
}

/* a disabled entry taken by a running stream at segment start h: no ring is in force from h on, and
   a stop barrier with tag 0 covers the beats before h, as the post-trigger stop does */
static void apply_disable(stream_t *st) {
  ring_set_t none;
  memset(&none, 0, sizeof none);
  st->hand_seq = st->hand_h;
  st->cur = push_set(st, &none);
  st->pend = PendNone;
  st->hand_overs++;
  st->disabled = 1;
  if (st->state == StArmed || st->state == StTriggered) {
    st->state = StStopping;
    add_barrier(st, 0, BarPostTrigger, 0, st->hand_h);
  }
}

/* a commit of an entry with enable clear. A running stream takes it at its next segment start, or at
   once when the next beat would begin a segment. In any other state it changes no state. Returns
   the first beat that the stream will not accept, or the accepted count when it is not running */
long long crn_model_disable(int s) {
  stream_t *st = &streams[s];
  init_sets(st);
  if (settle_pending(st, s)) deferred_fail = 1;
  take_lost(st);
  st->cfg_valid = 1;
  if (st->state != StArmed && st->state != StTriggered) {
    st->disabled = 1;
    return (long long)st->seq;
  }
  note_change(st);
  st->pend = PendDisable;
  st->move_seq = st->seq;
  st->hand_h = next_segment_start(st, st->seq);
  if (st->hand_h == st->seq) apply_disable(st);
  return (long long)st->hand_h;
}

/* returns 1 when the beat is accepted */
int crn_model_bulk(int s, long long tx, int mark, int trig_num) {
  stream_t *st = &streams[s];
  if (st->state != StArmed && st->state != StTriggered) {
    st->discard++;
    return 0;
  }
  if (st->seq >= st->beat_cap) {
    st->beat_cap = st->beat_cap ? 2 * st->beat_cap : 4096;
    st->beats = (beat_t *)realloc(st->beats, st->beat_cap * sizeof(beat_t));
  }
  take_lost(st);
  beat_t *b = &st->beats[st->seq];
  memset(b, 0, sizeof *b);
  b->tx = (uint64_t)tx;
  b->set = st->cur;
  if (st->pend == PendRemoval && st->seq >= st->hand_h) {
    b->set = st->pend_set;
    if (st->seq == st->hand_h) mc_cover[McRemovedRunning]++;
  }
  b->skip = st->gone & st->sets[b->set].mask;
  b->seg_off = (int)((st->seq - st->arm_seq) % CRN_SEG_BEATS);
  if (b->seg_off == 0) {
    int rings = popcount4(st->sets[b->set].mask);
    if (rings >= 1 && rings <= 4) mc_cover[McRingCount + rings - 1]++;
  }
  st->seq++;
  settle(st, st->seq - 1);
  if (mark && !st->trig_seen) {
    st->trig_seen = 1;
    st->trig_seq = st->seq - 1;
    st->trig_ts = 0;
    if (trig_num >= 0 && trig_hist_num[s][trig_num % CRN_TRIG_HISTORY] == trig_num)
      st->trig_ts = trig_hist[s][trig_num % CRN_TRIG_HISTORY];
    st->post_end = st->seq + st->post;
    st->state = StTriggered;
  }
  if (st->state == StTriggered && st->seq == st->post_end) {
    st->state = StStopping;
    add_barrier(st, 0, BarPostTrigger, 0, st->seq);
  }
  if (st->pend == PendDisable && st->seq == st->hand_h) apply_disable(st);
  return 1;
}

void crn_model_barrier(int s, int flush, int source, int tag) {
  stream_t *st = &streams[s];
  if (!flush && (st->state == StArmed || st->state == StTriggered)) st->state = StStopping;
  add_barrier(st, flush, source, tag, st->seq);
}

/* a register stop or flush that never becomes a barrier of its own, refused by the register port or merged
   into one of its kind still waiting to be placed: the newest register barrier of that kind with no
   completion is taken out */
int crn_model_barrier_void(int s, int flush) {
  stream_t *st = &streams[s];
  for (int i = st->bar_count - 1; i >= 0; i--) {
    barrier_t *b = &st->bars[i];
    if (b->source == BarRegister && b->flush == flush && !b->done_msg && !b->done_reg) {
      b->done_msg = 1;
      b->done_reg = 1;
      return 0;
    }
  }
  return fail("stream %d: a register %s refused or merged with no register %s left open", s, flush ? "flush" : "stop",
              flush ? "flush" : "stop");
}

/* trigger word n that module s took since its last reset, as numbered by the module */
void crn_model_trigger(int s, int n, long long ts) {
  if (s < 0 || s >= CRN_STREAMS || n < 0) return;
  trig_hist[s][n % CRN_TRIG_HISTORY] = (uint64_t)ts;
  trig_hist_num[s][n % CRN_TRIG_HISTORY] = n;
}

static void ref_store(int port, uint64_t line, const uint8_t *bytes) {
  crn_line_t *l = crn_map_get(&ref_map, line_key(port, line), 1);
  memcpy(l->data, bytes, 64);
  l->known = ~0ull;
  l->stale = 0;
}

static void ref_stale(int port, uint64_t line) {
  crn_line_t *l = crn_map_get(&ref_map, line_key(port, line), 1);
  l->known = 0;
  l->stale = 1;
  stale_lines++;
}

static int is_barrier_place(const stream_t *st, uint64_t seq) {
  for (int i = 0; i < st->bar_count; i++)
    if (st->bars[i].covered == seq) return 1;
  return 0;
}

/* a barrier placed strictly inside the segment that holds sequence number seq, which is beat off of it */
static int barrier_in_segment(const stream_t *st, uint64_t seq, int off) {
  uint64_t start = seq - (uint64_t)off;
  for (int i = 0; i < st->bar_count; i++)
    if (st->bars[i].covered > start && st->bars[i].covered < start + CRN_SEG_BEATS) return 1;
  return 0;
}

/* gap records by where their run began and ended, for the cover monitor */
enum { GapFromSegment, GapFromBarrier, GapStarts };
enum { GapToSegment, GapToBarrier, GapToStop, GapToCut, GapEnds };
static long long gap_paths[GapStarts][GapEnds];
static long long gap_runs_long;

static int gap_end(const stream_t *st, uint64_t end) {
  if (end == st->seq && (st->state == StStopping || st->state == StStopped)) return GapToStop;
  if (end < st->seq && st->beats[end].seg_off == 0) return GapToSegment;
  if (end == st->seq && change_ends_run(st, end)) return GapToSegment;
  if (is_barrier_place(st, end)) return GapToBarrier;
  return GapToCut;
}

long long crn_model_gap_path(int start, int end) {
  if (start < 0 || start >= GapStarts || end < 0 || end >= GapEnds) return 0;
  return gap_paths[start][end];
}

long long crn_model_gap_runs_long(void) { return gap_runs_long; }

/* the trigger beat took the last line of ring m, so the next beat there wraps to its base */
static int trig_wrap_ring(const stream_t *st, int m) {
  if (!st->trig_seen || st->trig_seq >= st->seq || !in_ring(st, st->trig_seq, m)) return 0;
  const ring_set_t *rs = set_of(st, st->trig_seq);
  return rs->size[m] != 0 && beat_addr(st, st->trig_seq, m) == rs->base[m] + rs->size[m] - CRN_LINE_BYTES;
}

int crn_model_trig_wrap(int s) {
  const stream_t *st = &streams[s];
  if (!st->trig_seen || st->trig_seq >= st->seq) return 0;
  int m = lowest_ring(set_of(st, st->trig_seq)->mask);
  return m >= 0 && trig_wrap_ring(st, m);
}

/* next beat that ring m must write, or st->seq if none is left. A beat that the ring lost before
   the last arm is passed over; one lost in this acquisition may still arrive from a burst in flight */
static uint64_t next_on_port(const stream_t *st, int m, uint64_t from) {
  while (from < st->seq &&
         (!in_ring(st, from, m) || ((st->beats[from].wmask >> m) & 1) ||
          (from < st->arm_seq && ((st->beats[from].skip >> m) & 1))))
    from++;
  return from;
}

/* next beat that ring m still owes an acknowledgement for, lost beats passed over */
static uint64_t next_unacked(const stream_t *st, int m, uint64_t from) {
  while (from < st->seq && (!((need_of(st, from) >> m) & 1) || ((st->beats[from].amask >> m) & 1))) from++;
  return from;
}

/* next beat ring m still has to write, lost beats passed over */
static uint64_t next_needed(const stream_t *st, int m, uint64_t from) {
  while (from < st->seq && (!((need_of(st, from) >> m) & 1) || ((st->beats[from].wmask >> m) & 1))) from++;
  return from;
}

/* sequence number of a circuit write from its contents, searched from `from` on */
static uint64_t seq_of_write(const stream_t *st, const uint8_t *bytes, int is_gap, uint64_t from) {
  if (is_gap) return word64(bytes, 1);
  uint64_t tx = word64(bytes, 0);
  for (uint64_t k = from; k < st->seq; k++)
    if (st->beats[k].tx == tx) return k;
  return st->seq;
}

/* the write is the one ring m owes next under the sets the beats hold now */
static int write_fits(const stream_t *st, int s, int m, uint64_t addr, const uint8_t *bytes, int is_gap) {
  uint64_t pos = next_on_port(st, m, st->wr_ptr[m]);
  if (pos >= st->seq) return 0;
  if (addr != beat_addr(st, pos, m)) return 0;
  if (is_gap) return word64(bytes, 1) == pos;
  uint8_t want[64];
  beat_bytes(s, st->beats[pos].tx, want);
  return memcmp(bytes, want, 64) == 0;
}

/* beats from h on take the set `set`; a ring that leaves them or writes them elsewhere must not have
   written them yet */
static int apply_set(stream_t *st, int s, uint64_t h, uint32_t set) {
  const ring_set_t *rn = &st->sets[set];
  for (uint64_t k = h; k < st->seq; k++) {
    const ring_set_t *ro = set_of(st, k);
    for (int m = 0; m < CRN_MEM_PORTS; m++) {
      if (!((st->beats[k].wmask >> m) & 1)) continue;
      if (!((rn->mask >> m) & 1))
        return fail("stream %d ring %d wrote sequence %llu, which the hand-over at %llu took from it", s, m,
                    (unsigned long long)k, (unsigned long long)h);
      if (set_addr(ro, m, k) != set_addr(rn, m, k))
        return fail("stream %d ring %d wrote sequence %llu at %llx before the hand-over at %llu moved it to %llx", s,
                    m, (unsigned long long)k, (unsigned long long)set_addr(ro, m, k), (unsigned long long)h,
                    (unsigned long long)set_addr(rn, m, k));
    }
    st->beats[k].set = set;
  }
  settle_range(st, h, st->seq);
  return 0;
}

/* the first write of an added or re-based ring places a waiting change at the segment start h */
static int place_change(stream_t *st, int s, int m, uint64_t h) {
  if (h < st->move_seq || h >= st->seq || !segment_start(st, h))
    return fail("stream %d first write on ring %d after a change is sequence %llu, not a segment start after the "
                "commit at %llu",
                s, m, (unsigned long long)h, (unsigned long long)st->move_seq);
  for (uint64_t i = st->notes > CRN_GAP_NOTES ? st->notes - CRN_GAP_NOTES : 0; i < st->notes; i++)
    if (st->note_first[i % CRN_GAP_NOTES] < h && st->note_end[i % CRN_GAP_NOTES] > h)
      return fail("stream %d gap record from %llu to %llu spans the hand-over at %llu", s,
                  (unsigned long long)st->note_first[i % CRN_GAP_NOTES],
                  (unsigned long long)st->note_end[i % CRN_GAP_NOTES] - 1, (unsigned long long)h);
  uint32_t set = handed_set(st, h);
  if (apply_set(st, s, h, set)) return 1;
  st->hand_seq = h;
  for (int r = 0; r < CRN_MEM_PORTS; r++) {
    if (st->kind[r] != RingAdded && st->kind[r] != RingCarried) continue;
    uint64_t older = next_needed(st, r, st->wr_ptr[r]);
    if (older < h)
      return fail("stream %d ring %d begins at sequence %llu with sequence %llu still unwritten there", s, r,
                  (unsigned long long)h, (unsigned long long)older);
    st->wr_ptr[r] = h;
    if (st->kind[r] == RingAdded) mc_cover[McAddedRunning]++;
  }
  for (int r = 0; r < CRN_MEM_PORTS; r++)
    if (st->kind[r] == RingRemoved) mc_cover[McRemovedRunning]++;
  end_pending(st, set);
  return 0;
}

/* a removal placed one segment late: the removed rings write the segment after all */
static int place_removal_late(stream_t *st, int s) {
  uint64_t end = st->hand_h + CRN_SEG_BEATS;
  for (uint64_t k = st->hand_h; k < end && k < st->seq; k++) st->beats[k].set = st->cur;
  settle_range(st, st->hand_h, end);
  st->hand_h = end;
  st->late_ok = 0;
  (void)s;
  return 0;
}

/* a write of ring m while a change waits: it either belongs to the rings in force or places the change */
static int check_pending(stream_t *st, int s, int m, uint64_t addr, const uint8_t *bytes, int is_gap) {
  if (st->pend == PendRemoval) {
    if (st->kind[m] == RingRemoved && st->late_ok && !write_fits(st, s, m, addr, bytes, is_gap) &&
        next_on_port(st, m, st->wr_ptr[m]) >= st->hand_h)
      return place_removal_late(st, s);
    return 0;
  }
  if (st->pend != PendRevealed) return 0;
  if (st->kind[m] != RingAdded && st->kind[m] != RingRebased && st->kind[m] != RingCarried) return 0;
  if (write_fits(st, s, m, addr, bytes, is_gap)) {
    /* a re-based ring whose old and new address agree on a segment start may have taken the change there */
    uint64_t pos = next_on_port(st, m, st->wr_ptr[m]);
    if (st->kind[m] == RingRebased && !st->amb[m] && pos >= st->move_seq && segment_start(st, pos) &&
        st->pend_rs.base[m] == addr) {
      st->amb[m] = 1;
      st->amb_h[m] = pos;
    }
    return 0;
  }
  uint64_t k = seq_of_write(st, bytes, is_gap, st->move_seq);
  if (k < st->seq && !segment_start(st, k) && st->amb[m] && k > st->amb_h[m]) k = st->amb_h[m];
  return place_change(st, s, m, k);
}

/* a circuit write beat seen at memory port `port` with memory ID `id` */
int crn_model_circuit_write(int port, int id, long long addr, const svBitVecVal *data, const svBitVecVal *strb,
                            int *covered) {
  uint8_t bytes[64];
  char seen[160];
  int s = id & 7;
  int m = port;
  stream_t *st = &streams[s];
  *covered = 0;
  to_bytes(data, bytes);
  describe(bytes, seen, sizeof seen);
  if (deferred_fail) {
    deferred_fail = 0;
    return 1;
  }
  if ((id & 0x78) != 0) return fail("circuit write with memory ID %02x has bits 6:3 set", id);
  if (!st->cfg_valid) return fail("circuit write of unconfigured stream %d at %llx: %s", s, addr, seen);
  if (strb_mask(strb) != ~0ull)
    return fail("circuit write of stream %d at %llx has strobes %016llx", s, addr,
                (unsigned long long)strb_mask(strb));
  uint64_t w0 = word64(bytes, 0);
  int is_gap = (uint32_t)(w0 >> 32) == CRN_GAP_MAGIC && (w0 & 0xffffffffull) == (uint64_t)s;
  if (check_pending(st, s, m, (uint64_t)addr, bytes, is_gap)) return 1;
  uint64_t pos = next_on_port(st, m, st->wr_ptr[m]);
  st->wr_ptr[m] = pos;
  if (pos >= st->seq)
    return fail("circuit write of stream %d at port %d address %llx with no accepted beat left to write there (%llu "
                "accepted): %s",
                s, port, addr, (unsigned long long)st->seq, seen);
  beat_t *exp = &st->beats[pos];
  uint64_t exp_addr = beat_addr(st, pos, m);
  /* reader order: a ring behind another ring of the stream, or level with one */
  if (popcount4(set_of(st, pos)->mask) > 1) {
    int behind = 0;
    int level = 0;
    for (int r = 0; r < CRN_MEM_PORTS; r++) {
      if (r == m || !in_ring(st, pos, r)) continue;
      uint64_t other = next_on_port(st, r, st->wr_ptr[r]);
      if (other > pos) behind = 1;
      if (other == pos) level = 1;
    }
    if (behind) mc_cover[McReaderOldest]++;
    if (level) mc_cover[McReaderLevel]++;
  }
  if (is_gap) {
    uint64_t first = word64(bytes, 1);
    uint64_t beats = word64(bytes, 2);
    uint64_t gaddr = word64(bytes, 3);
    if (first != pos)
      return fail("stream %d ring %d gap record first sequence %llu, expected %llu", s, m, (unsigned long long)first,
                  (unsigned long long)pos);
    if ((uint64_t)addr != exp_addr || gaddr != exp_addr)
      return fail("stream %d gap record written at port %d address %llx with address field %llx, expected address "
                  "%llx",
                  s, port, addr, (unsigned long long)gaddr, (unsigned long long)exp_addr);
    if (beats == 0 || pos + beats > st->seq)
      return fail("stream %d gap record of %llu beats from %llu, only %llu accepted", s, (unsigned long long)beats,
                  (unsigned long long)first, (unsigned long long)st->seq);
    for (uint64_t k = pos; k < pos + beats; k++)
      if (!in_ring(st, k, m))
        return fail("stream %d gap record on ring %d covers sequence %llu of rings %x", s, m, (unsigned long long)k,
                    set_of(st, k)->mask);
    for (uint64_t k = pos; k < pos + beats; k++)
      if (st->beats[k].set != exp->set)
        return fail("stream %d gap record on ring %d from %llu spans the hand-over at %llu", s, m,
                    (unsigned long long)first, (unsigned long long)k);
    /* the stream drops a segment once, so no other ring may hold its beats as data */
    for (uint64_t k = pos; k < pos + beats; k++)
      if ((st->beats[k].wmask & (uint8_t)~(1u << m)) != 0 && !st->beats[k].dropped)
        return fail("stream %d gap record on ring %d from %llu covers sequence %llu, which ring(s) %x wrote as data",
                    s, m, (unsigned long long)first, (unsigned long long)k,
                    st->beats[k].wmask & (uint8_t)~(1u << m));
    uint64_t end = pos + beats;
    /* a dropped segment splits into several records only around a barrier placed inside it */
    if (exp->seg_off != 0 && !(st->last_was_gap[m] && barrier_in_segment(st, first, exp->seg_off)))
      return fail("stream %d gap record from %llu starts inside a segment (beat %d) that holds no barrier", s,
                  (unsigned long long)first, exp->seg_off);
    if (!(end < st->seq && st->beats[end].seg_off == 0) && !is_barrier_place(st, end) &&
        !(end == st->seq && (st->state == StStopping || st->state == StStopped)) &&
        !(end == st->seq && change_ends_run(st, end)) &&
        !(end < st->seq && barrier_in_segment(st, end, st->beats[end].seg_off)))
      return fail("stream %d gap record from %llu of %llu beats ends inside a segment that holds no barrier", s,
                  (unsigned long long)first, (unsigned long long)beats);
    for (int w = 4; w < 8; w++)
      if (word64(bytes, w) != 0) return fail("stream %d gap record reserved word %d not zero", s, w);
    uint64_t lines = set_of(st, pos)->size[m] / CRN_LINE_BYTES;
    uint64_t marks = beats < lines ? beats : lines;
    ref_store(port, (uint64_t)addr / 64, bytes);
    for (uint64_t k = 1; k < marks; k++) ref_stale(port, beat_addr(st, pos + k, m) / 64);
    /* every ring writes the same records, so the stream counts each one once, at its first ring */
    int first_ring = 1;
    for (int r = 0; r < CRN_MEM_PORTS; r++)
      if (r != m && in_ring(st, pos, r) && ((st->beats[pos].wmask >> r) & 1)) first_ring = 0;
    for (uint64_t k = pos; k < end; k++) {
      st->beats[k].dropped = 1;
      st->beats[k].wmask |= (uint8_t)(1u << m);
      settle(st, k);
    }
    st->wr_ptr[m] = end;
    st->ring_written[m] += beats;
    st->gap_first[m] = pos;
    st->gap_end[m] = end;
    st->note_first[st->notes % CRN_GAP_NOTES] = pos;
    st->note_end[st->notes % CRN_GAP_NOTES] = end;
    st->notes++;
    if (first_ring) {
      gap_paths[exp->seg_off == 0 ? GapFromSegment : GapFromBarrier][gap_end(st, end)]++;
      if (beats > CRN_SEG_BEATS) gap_runs_long++;
      st->gap_count++;
      st->drop_count += beats;
      st->total_gaps++;
      if (popcount4(set_of(st, pos)->mask) > 1) mc_cover[McGapMulticast]++;
    }
    st->last_was_gap[m] = 1;
    *covered = (int)beats;
    /* a record that should not exist is still taken, so that checking goes on behind it */
    if (!st->allow_gaps)
      return fail("stream %d wrote a gap record (first %llu, %llu beats) where no beat may be dropped", s,
                  (unsigned long long)first, (unsigned long long)beats);
    return 0;
  }
  uint8_t want[64];
  beat_bytes(s, exp->tx, want);
  if (st->last_was_gap[m] && exp->seg_off != 0)
    return fail("stream %d sequence %llu written after a gap record inside the same segment", s,
                (unsigned long long)pos);
  if (exp->dropped)
    return fail("stream %d sequence %llu written as data on ring %d, which another ring holds under a gap record", s,
                (unsigned long long)pos, m);
  if ((uint64_t)addr != exp_addr || memcmp(bytes, want, 64) != 0)
    return fail("stream %d sequence %llu: expected send number %llu at port %d address %llx, seen %s at port %d "
                "address %llx",
                s, (unsigned long long)pos, (unsigned long long)exp->tx, m, (unsigned long long)exp_addr, seen, port,
                addr);
  ref_store(port, (uint64_t)addr / 64, bytes);
  st->wr_ptr[m] = pos + 1;
  exp->wmask |= (uint8_t)(1u << m);
  settle(st, pos);
  st->ring_written[m]++;
  st->last_was_gap[m] = 0;
  *covered = 1;
  return 0;
}

/* the write responses of one port come in order: move that ring's acknowledged pointer on */
void crn_model_circuit_ack(int port, int s, int covered) {
  stream_t *st = &streams[s];
  uint64_t k = st->ack_ptr[port];
  for (int n = 0; n < covered; n++) {
    k = next_unacked(st, port, k);
    if (k < st->seq) {
      st->beats[k].amask |= (uint8_t)(1u << port);
      settle(st, k);
      k++;
    }
  }
  st->ack_ptr[port] = k;
}

/* an error response to the oldest unacknowledged write of the stream on this port: every barrier
   covering its first beat completes with an error until the stream is armed again */
void crn_model_circuit_error(int port, int s) {
  stream_t *st = &streams[s];
  uint64_t first = next_unacked(st, port, st->ack_ptr[port]);
  if (!st->write_error || first < st->write_error_seq) st->write_error_seq = first;
  st->write_error = 1;
}

/* a lost ring marks the stream at its first beat not acknowledged, its oldest outstanding write or else
   its own next issue. A removed ring that retires owing nothing marks nothing */
static void mark_lost_ring(stream_t *st, int m, uint64_t first) {
  uint8_t next_set = st->sets[st->cur].mask;
  if (st->pend == PendRemoval && st->seq > st->hand_h) next_set = st->sets[st->pend_set].mask;
  if (first >= st->seq && !((next_set >> m) & 1)) return;
  if (!st->write_error || first < st->write_error_seq) {
    st->write_error_seq = first;
    st->write_error = 1;
  }
}

/* ring m of stream s lost with its memory port: it owes no more writes, and a barrier that covers a write
   it had not had acknowledged completes with an error */
void crn_model_ring_lost(int s, int m) {
  stream_t *st = &streams[s];
  init_sets(st);
  uint64_t first = next_unacked(st, m, st->ack_ptr[m]);
  mark_lost_ring(st, m, first);
  for (uint64_t k = first; k < st->seq; k++) {
    if (!in_ring(st, k, m)) continue;
    st->beats[k].skip |= (uint8_t)(1u << m);
    settle(st, k);
  }
  if (st->state == StArmed || st->state == StTriggered) mc_cover[McLostRunning]++;
  st->lost |= (uint8_t)(1u << m);
  st->cfg_mask &= (uint8_t)~(1u << m);
  take_lost(st);
  if (((st->sets[st->cur].mask >> m) & 1) ||
      (st->pend == PendRemoval && ((st->sets[st->pend_set].mask >> m) & 1))) {
    if (!st->gone) st->gone_h = next_segment_start(st, st->seq);
    st->gone |= (uint8_t)(1u << m);
    if (st->state == StArmed || st->state == StTriggered) note_change(st);
    take_lost(st);
  }
}

/* a change dropped by the circuit table before its hand-over, as when a port of it failed */
void crn_model_change_dropped(int s) {
  stream_t *st = &streams[s];
  if (st->pend == PendRemoval) {
    for (uint64_t k = st->hand_h; k < st->seq; k++) st->beats[k].set = st->cur;
    settle_range(st, st->hand_h, st->seq);
  }
  st->pend = PendNone;
  for (int m = 0; m < CRN_MEM_PORTS; m++) st->amb[m] = 0;
}

/* every beat below `covered` acknowledged on every ring that still owes it */
static int all_acked_below(stream_t *st, uint64_t covered) {
  for (int p = 0; p < CRN_MEM_PORTS; p++) {
    uint64_t k = next_unacked(st, p, st->ack_ptr[p]);
    if (k < covered && k < st->seq) return 0;
  }
  return 1;
}

long long crn_model_pending_covered(int s, int path);

/* a completion seen for stream s; path 0 is a message to the module, 1 the register bit */
int crn_model_completion(int s, int flush, int tag, int error, int path) {
  stream_t *st = &streams[s];
  const char *kind = flush ? "flush" : "stop";
  int i;
  barrier_t *b;
  /* a stream torn down for a failed memory port is stopped by a stop the model cannot place */
  if (st->torn && error && crn_model_pending_covered(s, path) < 0) {
    if (!flush) st->state = StStopped;
    return 0;
  }
  if (path) {
    /* the register bit is sticky: take the newest barrier of the kind and every older one with it */
    for (i = st->bar_count - 1; i >= 0; i--)
      if (st->bars[i].flush == flush && !st->bars[i].done_reg) break;
    if (i < 0) return fail("stream %d %s completion bit with no barrier pending", s, kind);
    for (int j = 0; j < i; j++)
      if (st->bars[j].flush == flush) st->bars[j].done_reg = 1;
    b = &st->bars[i];
  } else {
    for (i = 0; i < st->bar_count; i++)
      if (!st->bars[i].done_msg) break;
    if (i >= st->bar_count) return fail("stream %d %s completion with no barrier pending", s, kind);
    b = &st->bars[i];
    /* barriers with the same covered count may complete in any order */
    for (int j = i; j < st->bar_count && st->bars[j].covered == st->bars[i].covered; j++) {
      barrier_t *c = &st->bars[j];
      if (!c->done_msg && c->flush == flush && c->tag == tag) {
        b = c;
        break;
      }
    }
    if (b->flush != flush || b->tag != tag)
      return fail("stream %d %s completion message tag %d, oldest pending barrier is %s tag %d", s, kind, tag,
                  b->flush ? "flush" : "stop", b->tag);
  }
  if (path) b->done_reg = 1;
  else b->done_msg = 1;
  if (!flush) st->state = StStopped;
  int write_error = st->write_error && st->write_error_seq < b->covered;
  if (!error && write_error)
    return fail("stream %d %s covering %llu completed without error, the write of sequence %llu got an error response "
                "or was lost",
                s, kind, (unsigned long long)b->covered, (unsigned long long)st->write_error_seq);
  if (error && !write_error && st->expect_error) return 0;
  if (error && !write_error)
    return fail("stream %d %s covering %llu completed with error, %s", s, kind, (unsigned long long)b->covered,
                st->write_error ? "the stream is marked at or above it" : "the stream is not marked");
  if (!all_acked_below(st, b->covered))
    return fail("stream %d %s completed with %llu beats acknowledged, %llu covered", s, kind,
                (unsigned long long)st->acked, (unsigned long long)b->covered);
  return 0;
}

/* containment: a stream torn down with its memory port, and the last beat a port acknowledged */
void crn_model_teardown(int s) {
  streams[s].torn = 1;
  streams[s].expect_error = 1;
}

long long crn_model_acked_addr(int s, int port) {
  stream_t *st = &streams[s];
  uint64_t k = st->ack_ptr[port];
  while (k > st->arm_seq) {
    k--;
    if (in_ring(st, k, port) && ((st->beats[k].amask >> port) & 1)) return (long long)beat_addr(st, k, port);
  }
  return -1;
}

/* covered sequence of the oldest barrier not yet seen on a path, -1 if none */
long long crn_model_pending_covered(int s, int path) {
  stream_t *st = &streams[s];
  for (int i = 0; i < st->bar_count; i++)
    if (path ? !st->bars[i].done_reg && !st->bars[i].done_msg : !st->bars[i].done_msg)
      return (long long)st->bars[i].covered;
  return -1;
}

/* barriers whose completion was seen on neither path */
static int open_barriers(const stream_t *st) {
  int n = 0;
  for (int i = 0; i < st->bar_count; i++) n += !st->bars[i].done_msg && !st->bars[i].done_reg;
  return n;
}

/* rings in force for the next accepted beat */
static uint8_t rings_in_force(const stream_t *st) {
  if (st->set_count == 0 || st->disabled) return 0;
  uint8_t keep = (uint8_t)~(lost_handed(st) ? st->gone : 0);
  /* a stopped stream takes a waiting change at once */
  if (st->state == StStopped && st->pend == PendRemoval) return st->sets[st->pend_set].mask & keep;
  if (st->state == StStopped && st->pend == PendRevealed) return st->pend_rs.mask & keep;
  if (st->pend == PendRemoval && st->seq > st->hand_h) return st->sets[st->pend_set].mask & keep;
  return st->sets[st->cur].mask & keep;
}

/* last beat since the arm with ring m in its set, -1 if none */
static long long last_in_ring(const stream_t *st, int m) {
  uint64_t k = st->seq;
  while (k > st->arm_seq) {
    k--;
    if (in_ring(st, k, m)) return (long long)k;
  }
  return -1;
}

long long crn_model_query(int s, int what) {
  stream_t *st = &streams[s];
  int last = st->seq > st->arm_seq;
  switch (what) {
    case QAccepted: return (long long)st->seq;
    case QWritten: return (long long)st->written;
    case QAcked: return (long long)st->acked;
    case QState: return st->state;
    case QTrigSeen: return st->trig_seen;
    case QTrigAddr: {
      if (!st->trig_seen) return 0;
      int m = lowest_ring(set_of(st, st->trig_seq)->mask);
      return m < 0 ? 0 : (long long)beat_addr(st, st->trig_seq, m);
    }
    case QLastAddr: {
      if (!last) return 0;
      int m = lowest_ring(set_of(st, st->seq - 1)->mask);
      return m < 0 ? 0 : (long long)beat_addr(st, st->seq - 1, m);
    }
    case QGapCount: return (long long)st->gap_count;
    case QDropCount: return (long long)st->drop_count;
    case QDiscard: return (long long)st->discard;
    case QTrigTs: return (long long)st->trig_ts;
    case QBarriers: return open_barriers(st);
    case QArmSeq: return (long long)st->arm_seq;
    case QTrigSeq: return (long long)st->trig_seq;
    case QTotalGaps: return (long long)st->total_gaps;
    case QStaleLines: return (long long)stale_lines;
    case QRingsInForce: return rings_in_force(st);
    case QRingsLost: return st->lost;
    case QRingsTrig: return st->trig_seen ? set_of(st, st->trig_seq)->mask : 0;
    case QRingsLast: return last ? set_of(st, st->seq - 1)->mask : 0;
    case QPending: return st->pend;
    case QHandOver: return (long long)st->hand_overs;
    case QErrorFrom: return st->write_error ? (long long)st->write_error_seq : -1;
    case QHandOverSeq: return (long long)st->hand_seq;
    case QHandOverDrops: {
      /* bit 0: the beat before the last hand-over was dropped, bit 1: its first beat was */
      uint64_t h = st->hand_seq;
      long long drops = 0;
      if (h > st->arm_seq && h - 1 < st->seq && st->beats[h - 1].dropped) drops |= 1;
      if (h < st->seq && st->beats[h].dropped) drops |= 2;
      return drops;
    }
    default: return -1;
  }
}

/* the record and pointers of ring m of stream s */
long long crn_model_ring_query(int s, int m, int what) {
  stream_t *st = &streams[s];
  if (m < 0 || m >= CRN_MEM_PORTS) return -1;
  switch (what) {
    case RqTrigAddr:
      return st->trig_seen && in_ring(st, st->trig_seq, m) ? (long long)beat_addr(st, st->trig_seq, m) : 0;
    case RqLastAddr: {
      long long k = last_in_ring(st, m);
      return k < 0 ? 0 : (long long)beat_addr(st, (uint64_t)k, m);
    }
    case RqWritten: return (long long)st->ring_written[m];
    case RqTrigWrap: return trig_wrap_ring(st, m);
    case RqAckedAddr: return crn_model_acked_addr(s, m);
    case RqNext: return (long long)next_needed(st, m, st->wr_ptr[m]);
    case RqGapFirst: return (long long)st->gap_first[m];
    case RqGapEnd: return (long long)st->gap_end[m];
    default: return -1;
  }
}

/* ring m of stream s: local base and size of the set of beat seq, for reading the ring back */
long long crn_model_ring_base(int s, int m, long long seq) {
  stream_t *st = &streams[s];
  if ((uint64_t)seq >= st->seq) return (long long)st->sets[st->cur].base[m & 3];
  return (long long)set_of(st, (uint64_t)seq)->base[m & 3];
}

long long crn_model_mc_cover(int what) {
  if (what < 0 || what >= McCoverCount) return 0;
  return mc_cover[what];
}

/* one accepted beat of a stream for the processing model, 0 when seq is not accepted yet */
int crn_model_beat_info(int s, uint64_t seq, uint64_t *tx, int *seg_off, int *dropped) {
  stream_t *st = &streams[s];
  if (seq >= st->seq) return 0;
  *tx = st->beats[seq].tx;
  *seg_off = st->beats[seq].seg_off;
  *dropped = st->beats[seq].dropped;
  return 1;
}

/* 1 when accepted beat seq of stream s was dropped and covered by a gap record, 0 when not, -1 when
   the beat is not accepted yet */
int crn_model_beat_dropped(int s, long long seq) {
  const stream_t *st = &streams[s];
  if (seq < 0 || (uint64_t)seq >= st->seq) return -1;
  return st->beats[seq].dropped;
}

/* memory model storage, one sparse byte memory per port */

void crn_mem_write(int port, long long line, const svBitVecVal *data, const svBitVecVal *strb) {
  uint8_t bytes[64];
  uint64_t mask = strb_mask(strb);
  crn_line_t *l = crn_map_get(&mem_map, line_key(port, (uint64_t)line), 1);
  if (l->known == 0) {
    crn_pattern_line(port, (uint64_t)line, l->data);
    l->known = ~0ull;
  }
  to_bytes(data, bytes);
  for (int b = 0; b < 64; b++)
    if ((mask >> b) & 1) l->data[b] = bytes[b];
}

void crn_mem_read(int port, long long line, svBitVecVal *data) {
  uint8_t bytes[64];
  crn_line_t *l = crn_map_get(&mem_map, line_key(port, (uint64_t)line), 0);
  if (l) {
    from_bytes(l->data, data);
  } else {
    crn_pattern_line(port, (uint64_t)line, bytes);
    from_bytes(bytes, data);
  }
}

/* a requester write must never land on a ring line of a configured stream */
int crn_model_requester_write(int port, long long addr) {
  for (int s = 0; s < CRN_STREAMS; s++) {
    stream_t *st = &streams[s];
    if (!st->cfg_valid || st->set_count == 0) continue;
    const ring_set_t *sets[2] = {&st->sets[st->cur], st->pend == PendRevealed ? &st->pend_rs : NULL};
    for (int i = 0; i < 2; i++) {
      const ring_set_t *rs = sets[i];
      if (rs && (((rs->mask & ~st->gone) >> port) & 1) && (uint64_t)addr >= rs->base[port] &&
          (uint64_t)addr < rs->base[port] + rs->size[port])
        return fail("requester write at port %d address %llx lands in ring %d of stream %d", port, addr, port, s);
    }
  }
  return 0;
}

/* reference view of the global address space seen by host and engines */

int crn_ref_port(long long gaddr) { return (int)(((uint64_t)gaddr >> 12) & 3); }

long long crn_ref_local(long long gaddr) {
  uint64_t g = (uint64_t)gaddr;
  return (long long)(((g >> 14) << 12) | (g & 0xfff));
}

long long crn_ref_global(int port, long long local) {
  uint64_t l = (uint64_t)local;
  return (long long)(((l >> 12) << 14) | ((uint64_t)port << 12) | (l & 0xfff));
}

void crn_ref_write(long long gaddr, const svBitVecVal *data, const svBitVecVal *strb) {
  uint8_t bytes[64];
  int port = crn_ref_port(gaddr);
  uint64_t line = (uint64_t)crn_ref_local(gaddr) / 64;
  uint64_t mask = strb_mask(strb);
  crn_line_t *l = crn_map_get(&ref_map, line_key(port, line), 1);
  if (l->known == 0 && !l->stale) {
    crn_pattern_line(port, line, l->data);
    l->known = ~0ull;
  }
  to_bytes(data, bytes);
  for (int b = 0; b < 64; b++)
    if ((mask >> b) & 1) {
      l->data[b] = bytes[b];
      l->known |= 1ull << b;
    }
}

/* expected line at a global address; known gives the bytes that can be checked */
void crn_ref_read(long long gaddr, svBitVecVal *data, svBitVecVal *known) {
  uint8_t bytes[64];
  int port = crn_ref_port(gaddr);
  uint64_t line = (uint64_t)crn_ref_local(gaddr) / 64;
  crn_line_t *l = crn_map_get(&ref_map, line_key(port, line), 0);
  uint64_t mask = ~0ull;
  if (l) {
    memcpy(bytes, l->data, 64);
    mask = l->known;
  } else {
    crn_pattern_line(port, line, bytes);
  }
  from_bytes(bytes, data);
  known[0] = (uint32_t)mask;
  known[1] = (uint32_t)(mask >> 32);
}

/* module register file contents before any write */
int crn_model_modreg_init(int port, int index) {
  return (int)(uint32_t)crn_mix(model_seed ^ 0x6d6f6400ull ^ ((uint64_t)port << 16) ^ (uint64_t)index);
}

/* a random 64-bit word for stimulus */
long long crn_model_hash(long long a, long long b) { return (long long)crn_mix(model_seed ^ crn_mix((uint64_t)a) ^ (uint64_t)b); }

#ifdef __cplusplus
}
#endif
