#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "crn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CRN_PORTS 15
#define CRN_MAX_BREAKS 512
#define CRN_REQUESTERS 3

enum { PortPe0 = 8, PortHost = 10, PortMem0 = 11 };
enum { RespOkay = 0, RespSlverr = 2, RespEither = -1 };

typedef struct {
  int port;
  int cause;
  int detail;
  long long cycle;
  long long seq_start;
  long long seq_end;
  int started;
  int logged;
  int held;
  long long release;
} break_t;

typedef struct {
  int port;
  long long start;
  long long end;
  int held;
  long long fence;
} pulse_t;

static break_t breaks[CRN_MAX_BREAKS];
static int break_count;
static int breaks_dropped;
static pulse_t pulses[CRN_MAX_BREAKS];
static int pulse_count;
static long long reset_len;
static long long clear_end[CRN_PORTS];
static int contained[CRN_PORTS];
static crn_map_t done_map;
static crn_map_t req_map;
static char contain_err[1024];

/* last ring address acknowledged on a port for a stream, as of each acknowledgement */
#define CRN_ACK_HISTORY 4096
typedef struct {
  long long cycle;
  long long addr;
  long long arm;
} ack_note_t;
static ack_note_t ack_notes[CRN_MEM_PORTS][CRN_STREAMS][CRN_ACK_HISTORY];
static int ack_note_count[CRN_MEM_PORTS][CRN_STREAMS];


static int fail(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(contain_err, sizeof contain_err, fmt, ap);
  va_end(ap);
  return 1;
}

const char *crn_contain_error(void) { return contain_err; }

/* memory port of a global address and its port-local line */
static int gport(unsigned long long g) { return (int)((g >> 12) & 3); }
static unsigned long long gline(unsigned long long g) { return (((g >> 14) << 12) | (g & 0xfff)) / 64; }
static uint64_t done_key(int port, unsigned long long line) { return ((uint64_t)port << 48) | line; }

void crn_contain_init(int length) {
  break_count = 0;
  breaks_dropped = 0;
  pulse_count = 0;
  reset_len = length;
  for (int p = 0; p < CRN_PORTS; p++) {
    clear_end[p] = -1;
    contained[p] = 0;
  }
  free(done_map.slots);
  memset(&done_map, 0, sizeof done_map);
  free(req_map.slots);
  memset(&req_map, 0, sizeof req_map);
  memset(ack_note_count, 0, sizeof ack_note_count);
}

void crn_contain_set_length(int length) { reset_len = length; }

/* a break the testbench caused, detected in cycle `cycle` of the testbench count */
void crn_contain_break(int port, int cause, int detail, long long cycle) {
  if (break_count == CRN_MAX_BREAKS) {
    breaks_dropped++;
    return;
  }
  break_t *b = &breaks[break_count++];
  b->port = port;
  b->cause = cause;
  b->detail = detail;
  b->cycle = cycle;
  b->seq_start = -1;
  b->seq_end = -1;
  b->started = 0;
  b->logged = 0;
  b->held = 0;
  b->release = -1;
}

/* a port disabled through its enable: contained without a log entry and held in its clear until the
   enable rises again in cycle `release` */
void crn_contain_hold(int port) {
  crn_contain_break(port, 0, 0, -1);
  breaks[break_count - 1].held = 1;
}

void crn_contain_release(int port, long long release) {
  for (int i = 0; i < break_count; i++)
    if (breaks[i].port == port && breaks[i].held && breaks[i].release < 0) breaks[i].release = release;
}

/* a timeout whose cycle only the log gives: registered with cycle -1 before it happens, then placed at
   the logged cycle, which must lie in the window the specification allows */
int crn_contain_break_logged(int port, int cause, int detail, long long cycle, long long earliest,
                             long long latest) {
  int i;
  for (i = 0; i < break_count; i++)
    if (breaks[i].port == port && breaks[i].cycle < 0) break;
  if (i == break_count) return fail("port %d: a logged timeout with no timeout expected", port);
  breaks[i].cause = cause;
  breaks[i].detail = detail;
  breaks[i].cycle = cycle;
  if (cycle < earliest || cycle > latest)
    return fail("port %d cause %d logged in cycle %lld, the specification gives cycles %lld to %lld", port, cause,
                cycle, earliest, latest);
  if (breaks[i].started && breaks[i].seq_start < cycle + 3)
    return fail("clear of port %d from cycle %lld, its timeout was logged in cycle %lld", port,
                breaks[i].seq_start, cycle);
  return 0;
}

/* a line keeps the last seven cycles of an event */
static void note_time(crn_map_t *map, int port, long long line, long long cycle) {
  long long times[8];
  crn_line_t *l = crn_map_get(map, done_key(port, (unsigned long long)line), 1);
  memcpy(times, l->data, sizeof times);
  if (!l->known) memset(times, 0xff, sizeof times);
  int n = (int)(l->known & 7);
  times[n] = cycle;
  l->known = 0x100 | (uint64_t)((n + 1) % 7);
  memcpy(l->data, times, sizeof times);
}

/* a read beat or write response of a memory port handed over in `cycle` */
void crn_contain_mem_done(int port, long long line, long long cycle) { note_time(&done_map, port, line, cycle); }

/* a requester burst's address taken by the memory in `cycle`, for each of its lines */
void crn_contain_mem_req(int port, long long line, long long cycle) { note_time(&req_map, port, line, cycle); }

static int time_between(crn_map_t *map, int port, unsigned long long line, long long from, long long to) {
  long long times[8];
  crn_line_t *l = crn_map_get(map, done_key(port, line), 0);
  if (!l || !l->known) return 0;
  memcpy(times, l->data, sizeof times);
  for (int i = 0; i < 7; i++)
    if (times[i] >= from && times[i] < to) return 1;
  return 0;
}

static int mem_done_between(int port, unsigned long long line, long long from, long long to) {
  return time_between(&done_map, port, line, from, to);
}

enum { Slack = 4 };

static int worse(int a, int b) {
  if (a == RespSlverr || b == RespSlverr) return RespSlverr;
  if (a == RespEither || b == RespEither) return RespEither;
  return RespOkay;
}

/* the containment of a port that a burst accepted in cycle `accepted` and ended in cycle `now` met: the first
   sequence of the port whose fence came by `now` and whose clear ended after `accepted` */
static int met_containment(int port, long long accepted, long long now, long long *fence, long long *end) {
  for (int i = 0; i < break_count; i++) {
    const break_t *b = &breaks[i];
    long long f;
    if (b->port != port || !b->started) continue;
    f = b->cycle >= 0 ? b->cycle + 2 : b->seq_start;
    if (now < f || accepted >= b->seq_end) continue;
    *fence = f;
    *end = b->seq_end;
    return 1;
  }
  return 0;
}

/* expected response for the lines lo to hi of a burst covering burst_lo to burst_hi, accepted by the
   switch in cycle `accepted` and ended at the manager in cycle `now`; -2 for a burst the fenced port
   should never have taken */
int crn_contain_expect(int requester, int write, long long burst_lo, long long burst_hi, long long lo, long long hi,
                       long long accepted, long long now) {
  int sub = requester == 0 ? PortHost : PortPe0 + requester - 1;
  int want = RespOkay;
  long long f, e;
  if (met_containment(sub, accepted, now, &f, &e)) {
    if (accepted < f) return now < f + 1 ? RespEither : RespSlverr;
    return -2;
  }
  for (unsigned long long g = (unsigned long long)lo / 64 * 64; g < (unsigned long long)hi; g += 64) {
    int m = gport(g);
    /* ended before the fence, or taken after the clear: untouched */
    if (!met_containment(PortMem0 + m, accepted, now, &f, &e)) continue;
    /* taken while the port was fenced: dropped or served after the clear */
    if (accepted >= f) {
      want = worse(want, RespEither);
      continue;
    }
    /* still queued in the switch at the fence: dropped with SLVERR, or served after the clear */
    int requested = 0;
    for (unsigned long long h = (unsigned long long)burst_lo / 64 * 64; h < (unsigned long long)burst_hi; h += 64)
      if (gport(h) == m && time_between(&req_map, m, gline(h), accepted, f)) requested = 1;
    if (!requested) {
      want = worse(want, RespEither);
      continue;
    }
    /* open at the memory at the fence: what the memory handed over before it is delivered, the rest ends
       with SLVERR; a response in the two cycles before the fence may be caught by either */
    if (write) {
      int done = 1, late = 0;
      for (unsigned long long h = (unsigned long long)burst_lo / 64 * 64; h < (unsigned long long)burst_hi; h += 64) {
        if (gport(h) != m) continue;
        if (mem_done_between(m, gline(h), accepted, f - 2)) continue;
        if (mem_done_between(m, gline(h), accepted, f)) late = 1;
        else done = 0;
      }
      if (!done) want = worse(want, RespSlverr);
      else if (late) want = worse(want, RespEither);
    } else {
      if (mem_done_between(m, gline(g), accepted, f - 2)) continue;
      if (mem_done_between(m, gline(g), accepted, f)) want = worse(want, RespEither);
      else want = worse(want, RespSlverr);
    }
  }
  return want;
}

extern long long crn_model_acked_addr(int s, int port);
extern long long crn_model_query(int s, int what);

/* QArmSeq of the model's queries */
#define CRN_QUERY_ARM_SEQ 12

void crn_contain_ack_note(int port, int s, long long cycle) {
  int n = ack_note_count[port][s];
  ack_note_t *a = &ack_notes[port][s][n % CRN_ACK_HISTORY];
  a->cycle = cycle;
  a->addr = crn_model_acked_addr(s, port);
  a->arm = crn_model_query(s, CRN_QUERY_ARM_SEQ);
  ack_note_count[port][s] = n + 1;
}

/* ring address of the last beat of stream s that port acknowledged before cycle `before`, 0 if none
   since the arm */
long long crn_contain_last_acked(int port, int s, long long before) {
  int n = ack_note_count[port][s];
  for (int k = n - 1; k >= 0 && k >= n - CRN_ACK_HISTORY; k--) {
    ack_note_t *a = &ack_notes[port][s][k % CRN_ACK_HISTORY];
    /* a response of an earlier acquisition is none since the arm */
    if (a->cycle < before) return a->addr < 0 || a->arm != crn_model_query(s, CRN_QUERY_ARM_SEQ) ? 0 : a->addr;
  }
  return 0;
}

/* the clear of a port, seen from cycle start to the cycle before end: it must serve a break, last the
   programmed length, follow the previous clear and take the waiting ports in turn */
int crn_contain_clear(int port, long long start, long long end) {
  long long length = reset_len == 0 ? 1 : reset_len;
  long long prev_end = -1;
  int prev_port = CRN_PORTS - 1;
  int i;
  for (int k = 0; k < pulse_count; k++)
    if (!pulses[k].held) {
      prev_end = pulses[k].end;
      prev_port = pulses[k].port;
    }
  for (i = 0; i < break_count; i++)
    if (!breaks[i].started && breaks[i].port == port) break;
  if (i == break_count) return fail("clear of port %d from cycle %lld with no break on it", port, start);
  break_t *b = &breaks[i];
  b->started = 1;
  b->seq_start = start;
  b->seq_end = end;
  clear_end[port] = end;
  contained[port] = 1;
  if (pulse_count < CRN_MAX_BREAKS) {
    pulses[pulse_count].port = port;
    pulses[pulse_count].start = start;
    pulses[pulse_count].end = end;
    pulses[pulse_count].held = b->held;
    pulses[pulse_count].fence = b->cycle >= 0 ? b->cycle + 2 : -1;
    pulse_count++;
  }
  /* a held port's clear goes on for the length once the sequencer takes it again after its enable rose,
     and after the sequence that ended last */
  if (b->held) {
    long long after = b->release;
    if (pulse_count > 1 && pulses[pulse_count - 2].end > after) after = pulses[pulse_count - 2].end;
    if (b->release < 0 || end < after + length || end > after + length + 40)
      return fail("clear of disabled port %d ended in cycle %lld, its enable rose in cycle %lld, the sequence "
                  "before it ended in cycle %lld, and the clear then lasts %lld more cycles",
                  port, end, b->release, after, length);
    return 0;
  }
  if (b->cycle >= 0 && start < b->cycle + 3)
    return fail("clear of port %d from cycle %lld, its break was in cycle %lld and the fence comes first", port,
                start, b->cycle);
  if (end - start != length)
    return fail("clear of port %d held for %lld cycles, the containment reset length is %lld", port, end - start,
                length);
  if (start <= prev_end)
    return fail("clear of port %d from cycle %lld overlaps the sequence of port %d that ended in cycle %lld", port,
                start, prev_port, prev_end);
  /* ports already fenced when the sequencer became free are taken in turn after the last one served */
  int last = prev_port;
  int want = -1;
  for (int k = 1; k <= CRN_PORTS && want < 0 && prev_end >= 0; k++) {
    int q = (last + k) % CRN_PORTS;
    for (int j = 0; j < break_count; j++)
      if (breaks[j].port == q &&
          (j == i || (!breaks[j].started && breaks[j].cycle >= 0 && breaks[j].cycle + 2 < prev_end))) {
        want = q;
        break;
      }
  }
  if (want >= 0 && want != port)
    return fail("sequencer served port %d after port %d, port %d was waiting and comes first", port, last, want);
  return 0;
}

/* every break was served by exactly one clear */
int crn_contain_final(void) {
  if (breaks_dropped) return fail("%d breaks beyond the model's %d were not followed", breaks_dropped, CRN_MAX_BREAKS);
  for (int i = 0; i < break_count; i++) {
    if (breaks[i].cycle < 0 && !breaks[i].held)
      return fail("timeout expected on port %d was never logged", breaks[i].port);
    if (!breaks[i].started)
      return fail("break on port %d in cycle %lld never cleared the port", breaks[i].port, breaks[i].cycle);
  }
  return 0;
}

int crn_contain_clears(void) { return pulse_count; }

/* clear i as the cover monitor sees it: its port, whether it held a disabled port, and its fence */
int crn_contain_clear_port(int i) { return i < pulse_count ? pulses[i].port : -1; }
int crn_contain_clear_held(int i) { return i < pulse_count ? pulses[i].held : 0; }
long long crn_contain_clear_fence(int i) { return i < pulse_count ? pulses[i].fence : -1; }

long long crn_contain_clear_end(int port) { return contained[port] ? clear_end[port] : -1; }

long long crn_contain_fence_from(int port) {
  for (int i = break_count - 1; i >= 0; i--)
    if (breaks[i].port == port) return breaks[i].cycle < 0 ? -1 : breaks[i].cycle + 2;
  return -1;
}

#ifdef __cplusplus
}
#endif
