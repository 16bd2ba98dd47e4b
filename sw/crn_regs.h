#ifndef CRN_REGS_H
#define CRN_REGS_H

#include <stdint.h>

/* switch registers */
#define CRN_REG_ID 0x000u
#define CRN_REG_VERSION 0x004u
#define CRN_REG_PORTS 0x008u
#define CRN_REG_MEM_TOP 0x010u
#define CRN_REG_WEIGHTS 0x018u
#define CRN_REG_QUOTA 0x01cu
#define CRN_REG_MEM_TIMEOUT 0x020u
#define CRN_REG_MOD_TIMEOUT 0x024u
#define CRN_REG_BUCKET 0x028u
#define CRN_REG_QUANTUM 0x02cu
#define CRN_REG_CONTAIN_RESET 0x030u
#define CRN_REG_PORT_ENABLE 0x034u
#define CRN_REG_IRQ_STATUS 0x040u
#define CRN_REG_IRQ_ENABLE 0x044u
#define CRN_REG_ERRLOG_COUNT 0x050u
#define CRN_REG_ERRLOG_ENTRY 0x054u
#define CRN_REG_ERRLOG_TIME 0x058u
#define CRN_REG_EVENT_COUNT 0x060u
#define CRN_REG_EVENT_LO 0x064u
#define CRN_REG_EVENT_HI 0x068u
#define CRN_REG_STREAM_DONE 0x070u
#define CRN_REG_STATS_SNAPSHOT 0x078u
#define CRN_REG_BUCKET_ACQ(a) (0x080u + 4u * (uint32_t)(a))

#define CRN_ID_VALUE 0x43524e53u
#define CRN_VERSION_VALUE 0x00010001u

/* stream registers, offsets within a stream block */
#define CRN_STREAM_BASE(s) (0x1000u + 0x100u * (uint32_t)(s))
#define CRN_STREAM_CFG 0x00u
#define CRN_STREAM_RING_BASE_LO 0x04u
#define CRN_STREAM_RING_BASE_HI 0x08u
#define CRN_STREAM_RING_SIZE_LO 0x0cu
#define CRN_STREAM_RING_SIZE_HI 0x10u
#define CRN_STREAM_POST_COUNT 0x14u
#define CRN_STREAM_COMMIT 0x18u
#define CRN_STREAM_COMMIT_STATUS 0x1cu
#define CRN_STREAM_CONTROL 0x20u
#define CRN_STREAM_STATUS 0x24u
#define CRN_STREAM_TRIG_TS_LO 0x28u
#define CRN_STREAM_TRIG_TS_HI 0x2cu
#define CRN_STREAM_TRIG_ADDR_LO 0x30u
#define CRN_STREAM_TRIG_ADDR_HI 0x34u
#define CRN_STREAM_LAST_ADDR_LO 0x38u
#define CRN_STREAM_LAST_ADDR_HI 0x3cu
#define CRN_STREAM_GAP_COUNT 0x40u
#define CRN_STREAM_DROP_COUNT 0x44u
#define CRN_STREAM_ACCEPTED_LO 0x48u
#define CRN_STREAM_ACCEPTED_HI 0x4cu
#define CRN_STREAM_DISCARD_COUNT 0x50u
#define CRN_STREAM_RING_MASK 0x58u
#define CRN_STREAM_RING_STATUS 0x5cu

/* ring of memory port m, used with CRN_CFG_RING_SET */
#define CRN_STREAM_RINGM_BASE_LO(m) (0x60u + 0x10u * (uint32_t)(m))
#define CRN_STREAM_RINGM_BASE_HI(m) (0x64u + 0x10u * (uint32_t)(m))
#define CRN_STREAM_RINGM_SIZE_LO(m) (0x68u + 0x10u * (uint32_t)(m))
#define CRN_STREAM_RINGM_SIZE_HI(m) (0x6cu + 0x10u * (uint32_t)(m))

/* trigger record of the ring of memory port m */
#define CRN_STREAM_RINGM_TRIG_LO(m) (0xa0u + 0x10u * (uint32_t)(m))
#define CRN_STREAM_RINGM_TRIG_HI(m) (0xa4u + 0x10u * (uint32_t)(m))
#define CRN_STREAM_RINGM_LAST_LO(m) (0xa8u + 0x10u * (uint32_t)(m))
#define CRN_STREAM_RINGM_LAST_HI(m) (0xacu + 0x10u * (uint32_t)(m))

/* module register windows, one 32-bit register per index */
#define CRN_MODULE_WINDOW(p) (0x10000u + 0x1000u * (uint32_t)(p))
#define CRN_MODULE_INDEX_MAX 1023u

#define CRN_ACQ_PORTS 8u
#define CRN_STREAMS CRN_ACQ_PORTS

static inline uint32_t crn_stream_reg(uint32_t stream, uint32_t offset)
{
    return CRN_STREAM_BASE(stream) + offset;
}

static inline uint32_t crn_module_reg(uint32_t port, uint32_t index)
{
    return CRN_MODULE_WINDOW(port) + 4u * index;
}

/* PORTS */
#define CRN_PORTS_ACQ_SHIFT 0u
#define CRN_PORTS_ACQ_MASK 0xfu
#define CRN_PORTS_MEM_SHIFT 4u
#define CRN_PORTS_MEM_MASK 0xfu
#define CRN_PORTS_PE_SHIFT 8u
#define CRN_PORTS_PE_MASK 0xfu
#define CRN_PORTS_REQ_SHIFT 12u
#define CRN_PORTS_REQ_MASK 0xfu

/* MEM_TOP, first 4 KiB page that gets DECERR */
#define CRN_MEM_TOP_MASK 0x1fffffffu

/* WEIGHTS, DWRR weight per requester (0 acts as 1) */
#define CRN_WEIGHTS_HOST_SHIFT 0u
#define CRN_WEIGHTS_PE0_SHIFT 8u
#define CRN_WEIGHTS_PE1_SHIFT 16u
#define CRN_WEIGHTS_MASK 0xffu

/* QUOTA, write buffer beats per bank */
#define CRN_QUOTA_HOST_SHIFT 0u
#define CRN_QUOTA_PE0_SHIFT 10u
#define CRN_QUOTA_PE1_SHIFT 20u
#define CRN_QUOTA_MASK 0x3ffu

/* MEM_TIMEOUT and MOD_TIMEOUT, cycles, 0 disables */
#define CRN_TIMEOUT_MASK 0xfffffu

/* BUCKET (host) and BUCKET_ACQ0 to BUCKET_ACQ7 (modules) */
#define CRN_BUCKET_INTERVAL_SHIFT 0u
#define CRN_BUCKET_INTERVAL_MASK 0xffu
#define CRN_BUCKET_DEPTH_SHIFT 8u
#define CRN_BUCKET_DEPTH_MASK 0xfu

/* QUANTUM, beats per unit of DWRR weight (0 acts as 16) */
#define CRN_QUANTUM_MASK 0xffu

/* CONTAIN_RESET, cycles of a port reset in containment */
#define CRN_CONTAIN_RESET_MASK 0xffffu

/* PORT_ENABLE, one bit per port numbered as in the error log */
#define CRN_PORT_ENABLE_ALL 0x7fffu

/* IRQ_STATUS, IRQ_ENABLE and irq_o */
#define CRN_IRQ_ERROR (1u << 0)
#define CRN_IRQ_STREAM_DONE (1u << 1)
#define CRN_IRQ_EVENT (1u << 2)

/* ERRLOG_ENTRY */
#define CRN_ERRLOG_CAUSE_SHIFT 28u
#define CRN_ERRLOG_CAUSE_MASK 0xfu
#define CRN_ERRLOG_PORT_SHIFT 24u
#define CRN_ERRLOG_PORT_MASK 0xfu
#define CRN_ERRLOG_DROPPED_SHIFT 16u
#define CRN_ERRLOG_DROPPED_MASK 0xffu
#define CRN_ERRLOG_DETAIL_SHIFT 0u
#define CRN_ERRLOG_DETAIL_MASK 0xffffu

/* STREAM_DONE, one bit per stream in each group */
#define CRN_STREAM_DONE_STOP(s) (1u << (0u + (uint32_t)(s)))
#define CRN_STREAM_DONE_FLUSH(s) (1u << (8u + (uint32_t)(s)))
#define CRN_STREAM_DONE_ERROR(s) (1u << (16u + (uint32_t)(s)))

/* stream CFG */
#define CRN_CFG_ENABLE (1u << 0)
#define CRN_CFG_MEM_PORT_SHIFT 1u
#define CRN_CFG_MEM_PORT_MASK 0x3u
#define CRN_CFG_PE_COPY (1u << 3)
#define CRN_CFG_PE_PORT (1u << 4)
#define CRN_CFG_RING_SET (1u << 5)
#define CRN_CFG_SLOTS_SHIFT 8u
#define CRN_CFG_SLOTS_MASK 0x1fu

/* ring base and size, port-local byte addresses, 4 KiB aligned */
#define CRN_RING_HI_MASK 0x3fu
#define CRN_RING_ALIGN 0x1000u

/* COMMIT and COMMIT_STATUS */
#define CRN_COMMIT_GO (1u << 0)
#define CRN_COMMIT_STATUS_PENDING (1u << 0)
#define CRN_COMMIT_STATUS_REJECTED (1u << 1)
#define CRN_COMMIT_STATUS_REASON_SHIFT 2u
#define CRN_COMMIT_STATUS_REASON_MASK 0xfu

/* RING_MASK, and the ring fields of RING_STATUS, one bit per memory port */
#define CRN_RING_MASK_ALL 0xfu
#define CRN_RING_STATUS_IN_FORCE_SHIFT 0u
#define CRN_RING_STATUS_LOST_SHIFT 4u
#define CRN_RING_STATUS_TRIG_SHIFT 8u
#define CRN_RING_STATUS_LAST_SHIFT 12u
#define CRN_RING_STATUS_FIELD_MASK 0xfu

/* CONTROL */
#define CRN_CONTROL_ARM (1u << 0)
#define CRN_CONTROL_STOP (1u << 1)
#define CRN_CONTROL_FLUSH (1u << 2)

/* STATUS */
#define CRN_STATUS_STATE_SHIFT 0u
#define CRN_STATUS_STATE_MASK 0x7u
#define CRN_STATUS_RECORD_FINAL (1u << 3)
#define CRN_STATUS_TRIGGER_SEEN (1u << 4)

/* TRIG_ADDR_HI and LAST_ADDR_HI */
#define CRN_ADDR_HI_MASK 0x3fu

/* stream states */
#define CRN_STATE_IDLE 0u
#define CRN_STATE_ARMED 1u
#define CRN_STATE_TRIGGERED 2u
#define CRN_STATE_STOPPING 3u
#define CRN_STATE_STOPPED 4u

/* commit reject reasons */
#define CRN_REJECT_NONE 0u
#define CRN_REJECT_SLOT_RANGE 1u
#define CRN_REJECT_PORT_CIRCUITS 2u
#define CRN_REJECT_PORT_SLOTS 3u
#define CRN_REJECT_RING 4u
#define CRN_REJECT_BUSY 5u
#define CRN_REJECT_READ_BUDGET 6u
#define CRN_REJECT_NO_RING 7u
#define CRN_REJECT_PORT_DOWN 8u

/* error causes in the error log */
#define CRN_ERR_CREDIT_OVERFLOW 1u
#define CRN_ERR_MALFORMED_FLIT 2u
#define CRN_ERR_MODULE_TIMEOUT 3u
#define CRN_ERR_MEM_TIMEOUT 4u
#define CRN_ERR_MEM_UNKNOWN_ID 5u
#define CRN_ERR_MEM_BAD_RLAST 6u
#define CRN_ERR_MEM_UNEXPECTED_B 7u
#define CRN_ERR_AXI_PROTOCOL 8u

/* credit overflow detail: lane or class */
#define CRN_LANE_BULK 0u
#define CRN_LANE_BARRIER 1u
#define CRN_LANE_EVENT_HOST 2u
#define CRN_LANE_EVENT_PE0 3u
#define CRN_LANE_EVENT_PE1 4u
#define CRN_LANE_RESPONSE 5u

/* port numbers in the error log */
#define CRN_PORT_ACQ(s) ((uint32_t)(s))
#define CRN_PORT_PE(q) (8u + (uint32_t)(q))
#define CRN_PORT_HOST 10u
#define CRN_PORT_MEM(m) (11u + (uint32_t)(m))
#define CRN_PORT_COUNT 15u

/* STATS_SNAPSHOT: groups to capture, and a clear of the captured groups */
#define CRN_STATS_GROUP_ACQ (1u << 0)
#define CRN_STATS_GROUP_MEM (1u << 1)
#define CRN_STATS_GROUP_REQ (1u << 2)
#define CRN_STATS_GROUP_PE (1u << 3)
#define CRN_STATS_GROUP_CTL (1u << 4)
#define CRN_STATS_GROUP_CONTAIN (1u << 5)
#define CRN_STATS_GROUP_ALL 0x3fu
#define CRN_STATS_CLEAR (1u << 8)

/* statistics blocks; counts and cycle counts are 32 bits, error counts 16 bits */
#define CRN_STATS_ACQ(a) (0x2000u + 0x40u * (uint32_t)(a))
#define CRN_STATS_MEM(m) (0x2200u + 0x40u * (uint32_t)(m))
#define CRN_STATS_REQ(r) (0x2400u + 0x40u * (uint32_t)(r))
#define CRN_STATS_PE(q) (0x2600u + 0x40u * (uint32_t)(q))
#define CRN_STATS_CTL(x) (0x2800u + 0x8u * (uint32_t)(x))
#define CRN_STATS_CONTAIN(p) (0x2a00u + 0x4u * (uint32_t)(p))
#define CRN_ERROR_COUNT_MASK 0xffffu

/* acquisition port statistics */
#define CRN_STATS_ACQ_BULK_BEATS 0x00u
#define CRN_STATS_ACQ_PACKETS 0x04u
#define CRN_STATS_ACQ_CTL_RESP 0x08u
#define CRN_STATS_ACQ_CTL_BARRIER 0x0cu
#define CRN_STATS_ACQ_CTL_EVENT_HOST 0x10u
#define CRN_STATS_ACQ_CTL_EVENT_PE0 0x14u
#define CRN_STATS_ACQ_CTL_EVENT_PE1 0x18u
#define CRN_STATS_ACQ_PREEMPTIONS 0x1cu
#define CRN_STATS_ACQ_NO_CREDIT 0x20u
#define CRN_STATS_ACQ_SEG_DROPS 0x24u
#define CRN_STATS_ACQ_GAP_RECORDS 0x28u
#define CRN_STATS_ACQ_GAP_BEATS 0x2cu

/* memory port statistics, bursts and beats by source */
#define CRN_STATS_SOURCE_CIRCUIT 0u
#define CRN_STATS_SOURCE_HOST 1u
#define CRN_STATS_SOURCE_PE0 2u
#define CRN_STATS_SOURCE_PE1 3u
#define CRN_STATS_MEM_BURSTS(src) (0x00u + 4u * (uint32_t)(src))
#define CRN_STATS_MEM_BEATS(src) (0x10u + 4u * (uint32_t)(src))
#define CRN_STATS_MEM_STALL_CYCLES 0x20u
#define CRN_STATS_MEM_WRITE_ERRORS 0x24u
#define CRN_STATS_MEM_READ_ERRORS 0x28u

/* requester statistics, requester 0 host, 1 pe0, 2 pe1 */
#define CRN_STATS_REQ_READ_BURSTS 0x00u
#define CRN_STATS_REQ_READ_BEATS 0x04u
#define CRN_STATS_REQ_WRITE_BURSTS 0x08u
#define CRN_STATS_REQ_WRITE_BEATS 0x0cu
#define CRN_STATS_REQ_TAG_WAIT 0x10u
#define CRN_STATS_REQ_ERRORS 0x14u

/* processing link statistics */
#define CRN_STATS_PE_BEATS 0x00u
#define CRN_STATS_PE_PACKETS 0x04u
#define CRN_STATS_PE_EVENTS 0x08u
#define CRN_STATS_PE_ABORTS 0x0cu
#define CRN_STATS_PE_GAP_EVENTS 0x10u

/* control source statistics, sources 0 to 7 modules, 8 host, 9 ordering, 10 containment */
#define CRN_STATS_CTL_HOST 8u
#define CRN_STATS_CTL_ORDER 9u
#define CRN_STATS_CTL_CONTAIN 10u
#define CRN_STATS_CTL_MESSAGES 0x0u
#define CRN_STATS_CTL_HOLD 0x4u

#endif
