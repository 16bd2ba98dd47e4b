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
  QStaleLines = 15
};

typedef struct {
  uint64_t tx;
  uint64_t addr;
  int port;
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
  int port;
  uint64_t cfg_base;
  uint64_t cfg_size;
  uint32_t cfg_post;
  int move_pending;
  int move_port;
  uint64_t move_seq;
  uint64_t base;
  uint64_t size;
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
  int last_was_gap[CRN_MEM_PORTS];
  beat_t *beats;
  uint64_t beat_cap;
  uint64_t wr_ptr[CRN_MEM_PORTS];
  uint64_t ack_ptr[CRN_MEM_PORTS];
  uint64_t written;
  uint64_t acked;
  barrier_t *bars;
  int bar_count;
  int bar_cap;
} stream_t;

static stream_t streams[CRN_STREAMS];
static crn_map_t mem_map;
static crn_map_t ref_map;
static uint64_t model_seed;
static uint64_t trig_hist[4096];
static int trig_hist_valid[4096];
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
  memset(streams, 0, sizeof streams);
  memset(trig_hist_valid, 0, sizeof trig_hist_valid);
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

static uint64_t ring_addr(const stream_t *st, uint64_t seq) {
  uint64_t lines = st->size / CRN_LINE_BYTES;
  return st->base + ((seq - st->arm_seq) % lines) * CRN_LINE_BYTES;
}

/* a commit the switch accepted: ring settings wait for the next arm, a new port for the next segment */
void crn_model_configure(int s, int port, long long base, long long size, int post) {
  stream_t *st = &streams[s];
  int running = st->state == StArmed || st->state == StTriggered;
  st->cfg_base = (uint64_t)base;
  st->cfg_size = (uint64_t)size;
  st->cfg_post = (uint32_t)post;
  if (st->cfg_valid && running && port != st->port) {
    st->move_pending = 1;
    st->move_port = port;
    st->move_seq = st->seq;
  } else {
    st->port = port;
  }
  st->cfg_valid = 1;
}

void crn_model_allow_gaps(int s, int allow) { streams[s].allow_gaps = allow; }

void crn_model_expect_error(int s, int on) { streams[s].expect_error = on; }

/* global reset: streams lose their state, memory keeps its contents */
void crn_model_reset(void) {
  for (int s = 0; s < CRN_STREAMS; s++) {
    free(streams[s].beats);
    free(streams[s].bars);
  }
  memset(streams, 0, sizeof streams);
}

/* a line whose contents can no longer be predicted, such as one written when a reset hit */
void crn_ref_stale(int port, long long local) {
  crn_line_t *l = crn_map_get(&ref_map, line_key(port, (uint64_t)local / 64), 1);
  l->known = 0;
  l->stale = 1;
}

void crn_model_arm(int s) {
  stream_t *st = &streams[s];
  if (st->move_pending) {
    st->port = st->move_port;
    st->move_pending = 0;
  }
  st->base = st->cfg_base;
  st->size = st->cfg_size;
  st->post = st->cfg_post;
  st->state = StArmed;
  st->arm_seq = st->seq;
  st->trig_seen = 0;
  st->gap_count = 0;
  st->drop_count = 0;
  st->write_error = 0;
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
  beat_t *b = &st->beats[st->seq];
  b->tx = (uint64_t)tx;
  b->addr = ring_addr(st, st->seq);
  b->port = st->port;
  b->seg_off = (int)((st->seq - st->arm_seq) % CRN_SEG_BEATS);
  b->dropped = 0;
  st->seq++;
  if (mark && !st->trig_seen) {
    st->trig_seen = 1;
    st->trig_seq = st->seq - 1;
    st->trig_ts = (trig_num >= 0 && trig_num < 4096 && trig_hist_valid[trig_num]) ? trig_hist[trig_num] : 0;
    st->post_end = st->seq + st->post;
    st->state = StTriggered;
  }
  if (st->state == StTriggered && st->seq == st->post_end) {
    st->state = StStopping;
    add_barrier(st, 0, BarPostTrigger, 0, st->seq);
  }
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

void crn_model_trigger(int n, long long ts) {
  if (n >= 0 && n < 4096) {
    trig_hist[n] = (uint64_t)ts;
    trig_hist_valid[n] = 1;
  }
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
  if (is_barrier_place(st, end)) return GapToBarrier;
  return GapToCut;
}

long long crn_model_gap_path(int start, int end) {
  if (start < 0 || start >= GapStarts || end < 0 || end >= GapEnds) return 0;
  return gap_paths[start][end];
}

long long crn_model_gap_runs_long(void) { return gap_runs_long; }

/* the trigger beat took the ring's last line, so the next beat wraps to the base */
int crn_model_trig_wrap(int s) {
  const stream_t *st = &streams[s];
  return st->trig_seen && st->size != 0 && st->beats[st->trig_seq].addr == st->base + st->size - CRN_LINE_BYTES;
}

/* next beat that port `port` must write, or st->seq if none is left */
static uint64_t next_on_port(stream_t *st, int port, uint64_t from) {
  while (from < st->seq && st->beats[from].port != port) from++;
  return from;
}

/* a pending move becomes real when the new port writes its first beat: that beat starts the segment at
   which the stream took the change, and every beat from it on belongs to the new port */
static int place_move(stream_t *st, int s, int port, uint64_t seq) {
  if (seq < st->move_seq || seq >= st->seq || st->beats[seq].seg_off != 0)
    return fail("stream %d first write on port %d after a move is sequence %llu, not a segment start after the "
                "commit at %llu",
                s, port, (unsigned long long)seq, (unsigned long long)st->move_seq);
  for (uint64_t k = seq; k < st->seq; k++) st->beats[k].port = port;
  st->wr_ptr[port] = seq;
  st->ack_ptr[port] = seq;
  st->port = port;
  st->move_pending = 0;
  return 0;
}

/* a circuit write beat seen at memory port `port` with memory ID `id` */
int crn_model_circuit_write(int port, int id, long long addr, const svBitVecVal *data, const svBitVecVal *strb,
                            int *covered) {
  uint8_t bytes[64];
  char seen[160];
  int s = id & 7;
  stream_t *st = &streams[s];
  *covered = 0;
  to_bytes(data, bytes);
  describe(bytes, seen, sizeof seen);
  if ((id & 0x78) != 0) return fail("circuit write with memory ID %02x has bits 6:3 set", id);
  if (!st->cfg_valid) return fail("circuit write of unconfigured stream %d at %llx: %s", s, addr, seen);
  if (strb_mask(strb) != ~0ull)
    return fail("circuit write of stream %d at %llx has strobes %016llx", s, addr,
                (unsigned long long)strb_mask(strb));
  uint64_t w0 = word64(bytes, 0);
  int is_gap = (uint32_t)(w0 >> 32) == CRN_GAP_MAGIC && (w0 & 0xffffffffull) == (uint64_t)s;
  if (st->move_pending && port == st->move_port) {
    uint64_t seq = st->seq;
    if (is_gap) {
      seq = word64(bytes, 1);
    } else {
      uint64_t tx = word64(bytes, 0);
      for (uint64_t k = st->move_seq; k < st->seq; k++)
        if (st->beats[k].tx == tx) {
          seq = k;
          break;
        }
    }
    if (place_move(st, s, port, seq)) return 1;
  }
  uint64_t pos = next_on_port(st, port, st->wr_ptr[port]);
  st->wr_ptr[port] = pos;
  if (pos >= st->seq)
    return fail("circuit write of stream %d at port %d address %llx with no accepted beat left to write there (%llu "
                "accepted): %s",
                s, port, addr, (unsigned long long)st->seq, seen);
  beat_t *exp = &st->beats[pos];
  if (is_gap) {
    uint64_t first = word64(bytes, 1);
    uint64_t beats = word64(bytes, 2);
    uint64_t gaddr = word64(bytes, 3);
    if (first != pos)
      return fail("stream %d gap record first sequence %llu, expected %llu", s, (unsigned long long)first,
                  (unsigned long long)pos);
    if ((uint64_t)addr != exp->addr || gaddr != exp->addr)
      return fail("stream %d gap record written at port %d address %llx with address field %llx, expected address "
                  "%llx",
                  s, port, addr, (unsigned long long)gaddr, (unsigned long long)exp->addr);
    if (beats == 0 || pos + beats > st->seq)
      return fail("stream %d gap record of %llu beats from %llu, only %llu accepted", s, (unsigned long long)beats,
                  (unsigned long long)first, (unsigned long long)st->seq);
    for (uint64_t k = pos; k < pos + beats; k++)
      if (st->beats[k].port != port)
        return fail("stream %d gap record on port %d covers sequence %llu of port %d", s, port,
                    (unsigned long long)k, st->beats[k].port);
    uint64_t end = pos + beats;
    /* a dropped segment splits into several records only around a barrier placed inside it */
    if (exp->seg_off != 0 && !(st->last_was_gap[port] && barrier_in_segment(st, first, exp->seg_off)))
      return fail("stream %d gap record from %llu starts inside a segment (beat %d) that holds no barrier", s,
                  (unsigned long long)first, exp->seg_off);
    if (!(end < st->seq && st->beats[end].seg_off == 0) && !is_barrier_place(st, end) &&
        !(end == st->seq && (st->state == StStopping || st->state == StStopped)) &&
        !(end < st->seq && barrier_in_segment(st, end, st->beats[end].seg_off)))
      return fail("stream %d gap record from %llu of %llu beats ends inside a segment that holds no barrier", s,
                  (unsigned long long)first, (unsigned long long)beats);
    for (int w = 4; w < 8; w++)
      if (word64(bytes, w) != 0) return fail("stream %d gap record reserved word %d not zero", s, w);
    uint64_t lines = st->size / CRN_LINE_BYTES;
    uint64_t marks = beats < lines ? beats : lines;
    ref_store(port, (uint64_t)addr / 64, bytes);
    for (uint64_t k = 1; k < marks; k++) ref_stale(port, st->beats[pos + k].addr / 64);
    for (uint64_t k = pos; k < end; k++) st->beats[k].dropped = 1;
    st->wr_ptr[port] = end;
    st->written += beats;
    gap_paths[exp->seg_off == 0 ? GapFromSegment : GapFromBarrier][gap_end(st, end)]++;
    if (beats > CRN_SEG_BEATS) gap_runs_long++;
    st->last_was_gap[port] = 1;
    st->gap_count++;
    st->drop_count += beats;
    st->total_gaps++;
    *covered = (int)beats;
    /* a record that should not exist is still taken, so that checking goes on behind it */
    if (!st->allow_gaps)
      return fail("stream %d wrote a gap record (first %llu, %llu beats) where no beat may be dropped", s,
                  (unsigned long long)first, (unsigned long long)beats);
    return 0;
  }
  uint8_t want[64];
  beat_bytes(s, exp->tx, want);
  if (st->last_was_gap[port] && exp->seg_off != 0)
    return fail("stream %d sequence %llu written after a gap record inside the same segment", s,
                (unsigned long long)pos);
  if ((uint64_t)addr != exp->addr || memcmp(bytes, want, 64) != 0)
    return fail("stream %d sequence %llu: expected send number %llu at port %d address %llx, seen %s at port %d "
                "address %llx",
                s, (unsigned long long)pos, (unsigned long long)exp->tx, exp->port, (unsigned long long)exp->addr,
                seen, port, addr);
  ref_store(port, (uint64_t)addr / 64, bytes);
  st->wr_ptr[port] = pos + 1;
  st->written++;
  st->last_was_gap[port] = 0;
  *covered = 1;
  return 0;
}

/* the write responses of one port come in order: move that port's acknowledged pointer on */
void crn_model_circuit_ack(int port, int s, int covered) {
  stream_t *st = &streams[s];
  uint64_t k = st->ack_ptr[port];
  for (int n = 0; n < covered; n++) {
    k = next_on_port(st, port, k);
    if (k < st->seq) k++;
  }
  st->ack_ptr[port] = k;
  st->acked += (uint64_t)covered;
}

/* an error response to the oldest unacknowledged write of the stream on this port: every barrier
   covering its first beat completes with an error until the stream is armed again */
void crn_model_circuit_error(int port, int s) {
  stream_t *st = &streams[s];
  uint64_t first = next_on_port(st, port, st->ack_ptr[port]);
  if (!st->write_error || first < st->write_error_seq) st->write_error_seq = first;
  st->write_error = 1;
}

/* every beat below `covered` acknowledged, whichever port holds it */
static int all_acked_below(stream_t *st, uint64_t covered) {
  for (int p = 0; p < CRN_MEM_PORTS; p++) {
    uint64_t k = next_on_port(st, p, st->ack_ptr[p]);
    st->ack_ptr[p] = k;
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
    return fail("stream %d %s covering %llu completed without error, the write of sequence %llu got an error response",
                s, kind, (unsigned long long)b->covered, (unsigned long long)st->write_error_seq);
  if (error && !write_error && st->expect_error) return 0;
  if (error && !write_error) return fail("stream %d %s completed with error", s, kind);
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
    if (st->beats[k].port == port) return (long long)st->beats[k].addr;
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

long long crn_model_query(int s, int what) {
  stream_t *st = &streams[s];
  switch (what) {
    case QAccepted: return (long long)st->seq;
    case QWritten: return (long long)st->written;
    case QAcked: return (long long)st->acked;
    case QState: return st->state;
    case QTrigSeen: return st->trig_seen;
    case QTrigAddr: return st->trig_seen ? (long long)st->beats[st->trig_seq].addr : 0;
    case QLastAddr: return st->seq > st->arm_seq ? (long long)st->beats[st->seq - 1].addr : 0;
    case QGapCount: return (long long)st->gap_count;
    case QDropCount: return (long long)st->drop_count;
    case QDiscard: return (long long)st->discard;
    case QTrigTs: return (long long)st->trig_ts;
    case QBarriers: return open_barriers(st);
    case QArmSeq: return (long long)st->arm_seq;
    case QTrigSeq: return (long long)st->trig_seq;
    case QTotalGaps: return (long long)st->total_gaps;
    case QStaleLines: return (long long)stale_lines;
    default: return -1;
  }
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
    if (!st->cfg_valid) continue;
    if ((st->port == port || (st->move_pending && st->move_port == port)) && (uint64_t)addr >= st->base &&
        (uint64_t)addr < st->base + st->size)
      return fail("requester write at port %d address %llx lands in the ring of stream %d", port, addr, s);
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
