#include "svdpi.h"
#include "../../sw/crn_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* register offsets for the testbench, taken from the software header so that it is tested too */
static const uint32_t switch_regs[] = {
    CRN_REG_ID,           CRN_REG_VERSION,      CRN_REG_PORTS,        CRN_REG_MEM_TOP,     CRN_REG_WEIGHTS,
    CRN_REG_QUOTA,        CRN_REG_MEM_TIMEOUT,  CRN_REG_MOD_TIMEOUT,  CRN_REG_BUCKET,      CRN_REG_IRQ_STATUS,
    CRN_REG_IRQ_ENABLE,   CRN_REG_ERRLOG_COUNT, CRN_REG_ERRLOG_ENTRY, CRN_REG_ERRLOG_TIME, CRN_REG_EVENT_COUNT,
    CRN_REG_EVENT_LO,     CRN_REG_EVENT_HI,     CRN_REG_STREAM_DONE};

static const uint32_t stream_regs[] = {
    CRN_STREAM_CFG,          CRN_STREAM_RING_BASE_LO,  CRN_STREAM_RING_BASE_HI,  CRN_STREAM_RING_SIZE_LO,
    CRN_STREAM_RING_SIZE_HI, CRN_STREAM_POST_COUNT,    CRN_STREAM_COMMIT,        CRN_STREAM_COMMIT_STATUS,
    CRN_STREAM_CONTROL,      CRN_STREAM_STATUS,        CRN_STREAM_TRIG_TS_LO,    CRN_STREAM_TRIG_TS_HI,
    CRN_STREAM_TRIG_ADDR_LO, CRN_STREAM_TRIG_ADDR_HI,  CRN_STREAM_LAST_ADDR_LO,  CRN_STREAM_LAST_ADDR_HI,
    CRN_STREAM_GAP_COUNT,    CRN_STREAM_DROP_COUNT,    CRN_STREAM_ACCEPTED_LO,   CRN_STREAM_ACCEPTED_HI,
    CRN_STREAM_DISCARD_COUNT};

#define COUNT(a) ((int)(sizeof(a) / sizeof((a)[0])))

/* code follows reg_code_e of the testbench; index is the stream, or port * 1024 + register index */
int crn_reg_addr(int code, int index) {
  if (code < COUNT(switch_regs)) return (int)switch_regs[code];
  code -= COUNT(switch_regs);
  if (code < COUNT(stream_regs)) return (int)crn_stream_reg((uint32_t)index, stream_regs[code]);
  return (int)crn_module_reg((uint32_t)index / 1024u, (uint32_t)index % 1024u);
}

/* per-port settings, by code: 0 QUANTUM, 1 CONTAIN_RESET, 2 PORT_ENABLE, 3 STATS_SNAPSHOT,
   4 to 11 BUCKET_ACQ0 to BUCKET_ACQ7 */
int crn_setting_addr(int code) {
  switch (code) {
    case 0: return (int)CRN_REG_QUANTUM;
    case 1: return (int)CRN_REG_CONTAIN_RESET;
    case 2: return (int)CRN_REG_PORT_ENABLE;
    case 3: return (int)CRN_REG_STATS_SNAPSHOT;
    default: return (int)CRN_REG_BUCKET_ACQ(code - 4);
  }
}

/* statistics register of a group (bit of STATS_SNAPSHOT), instance and word within the instance */
int crn_stats_addr(int group, int instance, int word) {
  uint32_t offset = 4u * (uint32_t)word;
  switch (group) {
    case 0: return (int)(CRN_STATS_ACQ(instance) + offset);
    case 1: return (int)(CRN_STATS_MEM(instance) + offset);
    case 2: return (int)(CRN_STATS_REQ(instance) + offset);
    case 3: return (int)(CRN_STATS_PE(instance) + offset);
    case 4: return (int)(CRN_STATS_CTL(instance) + offset);
    default: return (int)(CRN_STATS_CONTAIN(instance) + offset);
  }
}

#ifdef __cplusplus
}
#endif
