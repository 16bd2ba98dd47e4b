#ifndef CRN_MODEL_H
#define CRN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CRN_STREAMS 8
#define CRN_MEM_PORTS 4
#define CRN_LINE_BYTES 64
#define CRN_SEG_BEATS 64
#define CRN_GAP_MAGIC 0x43524e47u

typedef struct {
  uint64_t key;
  uint64_t known;
  uint8_t data[CRN_LINE_BYTES];
  uint8_t used;
  uint8_t stale;
} crn_line_t;

typedef struct {
  crn_line_t *slots;
  uint64_t size;
  uint64_t count;
} crn_map_t;

crn_line_t *crn_map_get(crn_map_t *map, uint64_t key, int create);
uint64_t crn_mix(uint64_t x);
void crn_pattern_line(int port, uint64_t line, uint8_t *out);
int crn_model_beat_info(int s, uint64_t seq, uint64_t *tx, int *seg_off, int *dropped);

#ifdef __cplusplus
}
#endif

#endif
