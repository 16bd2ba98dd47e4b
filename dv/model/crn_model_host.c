#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* module register accesses of the host in the order in which they started, and the outcome of each as
   "Module register access" gives it: a module handles its requests in the order they started, so a read
   returns the value of the last write to its register that started before it */

#define HOST_ACCESSES 16384
#define HOST_MODULES 8
#define VALUES 8

enum { RespOkay = 0, RespSlverr = 2 };
enum { FateResponse, FateLost, FateFenced, FateEither };

typedef struct {
  int port;
  int write;
  int index;
  uint32_t data;
  uint32_t before;
  int fate;
  int checked;
  int arrived;
} host_access_t;

static host_access_t acc[HOST_ACCESSES];
static int acc_count;
static int fenced[HOST_MODULES];
static char host_err[512];

static int fail(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(host_err, sizeof host_err, fmt, ap);
  va_end(ap);
  return 1;
}

const char *crn_host_error(void) { return host_err; }

void crn_host_init(void) {
  acc_count = 0;
  memset(fenced, 0, sizeof fenced);
}

/* an access to register `index` of module `port`, registered in start order; `current` is the module's
   value of the register now, used when the sequence has not touched it yet. Returns its number */
int crn_host_access(int port, int write, int index, int data, int current) {
  if (acc_count == HOST_ACCESSES) return -1;
  host_access_t *a = &acc[acc_count];
  a->port = port;
  a->write = write;
  a->index = index;
  a->data = (uint32_t)data;
  a->before = (uint32_t)current;
  a->fate = fenced[port] ? FateFenced : FateResponse;
  a->checked = 0;
  a->arrived = 0;
  return acc_count++;
}

/* the module drops the response of access n, which then times out */
void crn_host_lost(int n) {
  if (n >= 0 && n < acc_count) acc[n].fate = FateLost;
}

/* module `port` fenced: its accesses not yet answered end with SLVERR, and so does every access that
   starts before crn_host_fence_end */
void crn_host_fence(int port) {
  fenced[port] = 1;
  for (int i = 0; i < acc_count; i++)
    if (acc[i].port == port && !acc[i].checked && acc[i].fate != FateLost) acc[i].fate = FateFenced;
}

void crn_host_fence_end(int port) { fenced[port] = 0; }

/* the accesses to `port` not yet answered end with their response or with the fence */
void crn_host_either(int port) {
  for (int i = 0; i < acc_count; i++)
    if (acc[i].port == port && !acc[i].checked && acc[i].fate == FateResponse) acc[i].fate = FateEither;
}

/* values that access n can read: from the writes to its register that started before it, where a write
   that did not end with its response may or may not have reached the module */
static int values_of(int n, uint32_t *v) {
  int count = 1;
  int seen = 0;
  for (int i = 0; i < n; i++) {
    const host_access_t *w = &acc[i];
    if (w->port != acc[n].port || w->index != acc[n].index) continue;
    if (!seen) {
      v[0] = w->before;
      seen = 1;
    }
    if (!w->write) continue;
    if (w->fate == FateResponse) {
      v[0] = w->data;
      count = 1;
    } else if (count < VALUES) {
      v[count++] = w->data;
    }
  }
  if (!seen) v[0] = acc[n].before;
  return count;
}

/* the response of access n against the prediction */
int crn_host_check(int n, int resp, int data) {
  uint32_t v[VALUES];
  host_access_t *a;
  int count;
  if (n < 0 || n >= acc_count) return fail("access %d was never registered", n);
  a = &acc[n];
  a->checked = 1;
  if (a->fate == FateLost || a->fate == FateFenced) {
    if (resp != RespSlverr || (!a->write && data != 0))
      return fail("module %d register %d %s ended with response %d data %08x, expected SLVERR and 0 (%s)", a->port,
                  a->index, a->write ? "write" : "read", resp, (uint32_t)data,
                  a->fate == FateLost ? "its module never answers" : "its module is fenced");
    return 0;
  }
  if (a->fate == FateEither && resp == RespSlverr) {
    if (!a->write && data != 0)
      return fail("module %d register %d read ended with SLVERR and data %08x", a->port, a->index, (uint32_t)data);
    return 0;
  }
  if (resp != RespOkay)
    return fail("module %d register %d %s ended with response %d, expected OKAY", a->port, a->index,
                a->write ? "write" : "read", resp);
  if (a->write) return 0;
  count = values_of(n, v);
  for (int k = 0; k < count; k++)
    if (v[k] == (uint32_t)data) return 0;
  return fail("module %d register %d read %08x, expected %08x%s", a->port, a->index, (uint32_t)data, v[0],
              count > 1 ? " or the value of a write that may not have reached the module" : "");
}

/* a request as module `port` received it, in arrival order. It is the oldest access to the module with
   its fields not yet arrived, and no access that ended with its response and must come first is still
   missing: one of the same channel, or one of the other channel to the same register, which the test
   starts only after it */
int crn_host_arrival(int port, int write, int index, int data) {
  int i;
  for (i = 0; i < acc_count; i++) {
    host_access_t *a = &acc[i];
    if (a->port == port && !a->arrived && a->write == write && a->index == index &&
        (!write || a->data == (uint32_t)data))
      break;
  }
  if (i == acc_count)
    return fail("module %d received %s of register %d that no access asked for", port, write ? "a write" : "a read",
                index);
  for (int j = 0; j < i; j++) {
    host_access_t *b = &acc[j];
    if (b->port != port || b->arrived || b->fate != FateResponse) continue;
    if (b->write == write || b->index == index)
      return fail("module %d received %s of register %d before the %s of register %d that started first", port,
                  write ? "a write" : "a read", index, b->write ? "write" : "read", b->index);
  }
  acc[i].arrived = 1;
  return 0;
}

/* every access that ended with its response reached its module */
int crn_host_final(void) {
  for (int i = 0; i < acc_count; i++)
    if (acc[i].fate == FateResponse && acc[i].checked && !acc[i].arrived)
      return fail("module %d register %d %s was answered and never reached the module", acc[i].port, acc[i].index,
                  acc[i].write ? "write" : "read");
  return 0;
}

#ifdef __cplusplus
}
#endif
