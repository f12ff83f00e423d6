/* Kennet-FMI registers, status codes and host data structures */
#ifndef KN_REGS_H
#define KN_REGS_H

#include <stdint.h>

/* Global registers */
#define KN_REG_ID 0x0000u
#define KN_REG_VERSION 0x0004u
#define KN_REG_CONTROL 0x0008u
#define KN_REG_STATUS 0x000Cu
#define KN_REG_IRQ_STATUS 0x0010u
#define KN_REG_IRQ_ENABLE 0x0014u
#define KN_REG_PARAM0 0x0018u
#define KN_REG_PARAM1 0x001Cu

#define KN_ID_VALUE 0x4B464D49u
#define KN_VERSION_VALUE 0x00010100u

#define KN_CONTROL_COUNTER_CLEAR (1u << 0)
#define KN_STATUS_ENGINE_IDLE (1u << 0)

/* IRQ_STATUS and IRQ_ENABLE */
#define KN_IRQ_CPL(q) (1u << (q))
#define KN_IRQ_ERR(q) (1u << (16 + (q)))
#define KN_IRQ_CPL_MASK 0x0000FFFFu
#define KN_IRQ_ERR_MASK 0xFFFF0000u

/* PARAM0 and PARAM1 fields */
#define KN_PARAM0_LOG_CONTEXTS_SHIFT 0
#define KN_PARAM0_LOG_CONTEXTS_MASK 0x0000000Fu
#define KN_PARAM0_LOG_LIST_DEPTH_SHIFT 4
#define KN_PARAM0_LOG_LIST_DEPTH_MASK 0x000000F0u
#define KN_PARAM0_LOG_MSHRS_SHIFT 8
#define KN_PARAM0_LOG_MSHRS_MASK 0x00000F00u
#define KN_PARAM0_LOG_PORT_IDS_SHIFT 12
#define KN_PARAM0_LOG_PORT_IDS_MASK 0x0000F000u
#define KN_PARAM0_LOG_WALKS_SHIFT 16
#define KN_PARAM0_LOG_WALKS_MASK 0x000F0000u
#define KN_PARAM0_LOG_EPOCHS_SHIFT 20
#define KN_PARAM0_LOG_EPOCHS_MASK 0x00F00000u
#define KN_PARAM0_CLUSTERS_SHIFT 24
#define KN_PARAM0_CLUSTERS_MASK 0x0F000000u
#define KN_PARAM1_LOG_LINES_SHIFT 0
#define KN_PARAM1_LOG_LINES_MASK 0x0000000Fu
#define KN_PARAM1_LOG_CONTIGS_SHIFT 4
#define KN_PARAM1_LOG_CONTIGS_MASK 0x000000F0u

/* Index registers: writable only while ENGINE_IDLE is 1 */
#define KN_REG_BUCKET_BASE_LO 0x0100u
#define KN_REG_BUCKET_BASE_HI 0x0104u
#define KN_REG_SAMPLE_BASE_LO 0x0108u
#define KN_REG_SAMPLE_BASE_HI 0x010Cu
#define KN_REG_KMER_BASE_LO 0x0110u
#define KN_REG_KMER_BASE_HI 0x0114u
#define KN_REG_PRIMARY_LO 0x0118u
#define KN_REG_PRIMARY_HI 0x011Cu
#define KN_REG_COUNT_A_LO 0x0120u
#define KN_REG_COUNT_A_HI 0x0124u
#define KN_REG_COUNT_C_LO 0x0128u
#define KN_REG_COUNT_C_HI 0x012Cu
#define KN_REG_COUNT_G_LO 0x0130u
#define KN_REG_COUNT_G_HI 0x0134u
#define KN_REG_COUNT_T_LO 0x0138u
#define KN_REG_COUNT_T_HI 0x013Cu
#define KN_REG_TEXT_LEN_LO 0x0140u
#define KN_REG_TEXT_LEN_HI 0x0144u
#define KN_REG_FWD_LEN_LO 0x0148u
#define KN_REG_FWD_LEN_HI 0x014Cu
#define KN_REG_SAMPLE_SHIFT 0x0150u
#define KN_REG_CONTIG_COUNT 0x0154u
#define KN_REG_CONTIG_INDEX 0x0158u
#define KN_REG_CONTIG_START_LO 0x015Cu
#define KN_REG_CONTIG_START_HI 0x0160u

#define KN_HI40_MASK 0x000000FFu
#define KN_SAMPLE_SHIFT_MASK 0x00000007u
#define KN_CONTIG_INDEX_MASK 0x00003FFFu
#define KN_CONTIG_COUNT_MAX 16384u

/* Counters: 64-bit, reading LO latches HI */
#define KN_REG_COUNTER_LO(i) (0x0200u + 8u * (i))
#define KN_REG_COUNTER_HI(i) (0x0204u + 8u * (i))
#define KN_COUNTER_DESCRIPTORS 0
#define KN_COUNTER_READS 1
#define KN_COUNTER_STEPS 2
#define KN_COUNTER_LOOKUPS 3
#define KN_COUNTER_CACHE_HITS 4
#define KN_COUNTER_DRAM_READS 5
#define KN_COUNTER_DIRECT_READS 6
#define KN_COUNTER_POSITIONS 7
#define KN_COUNTERS 8

/* Ring registers */
#define KN_RINGS 16
#define KN_RING_REG(q, offset) (0x1000u + 0x40u * (q) + (offset))
#define KN_RREG_BASE_LO 0x00u
#define KN_RREG_BASE_HI 0x04u
#define KN_RREG_SIZE 0x08u
#define KN_RREG_PROD 0x0Cu
#define KN_RREG_CONS 0x10u
#define KN_RREG_CPL_BASE_LO 0x14u
#define KN_RREG_CPL_BASE_HI 0x18u
#define KN_RREG_CPL_SIZE 0x1Cu
#define KN_RREG_CPL_PROD 0x20u
#define KN_RREG_CPL_CONS 0x24u
#define KN_RREG_WIN_BASE_LO 0x28u
#define KN_RREG_WIN_BASE_HI 0x2Cu
#define KN_RREG_WIN_LIMIT_LO 0x30u
#define KN_RREG_WIN_LIMIT_HI 0x34u
#define KN_RREG_CONTROL 0x38u
#define KN_RREG_STATUS 0x3Cu

#define KN_RING_SIZE_MASK 0x0000000Fu
#define KN_RING_INDEX_MASK 0x0000FFFFu
#define KN_RING_CONTROL_ENABLE (1u << 0)
#define KN_RING_CONTROL_ABORT (1u << 1)
#define KN_RING_STATUS_ABORT_DONE (1u << 0)
#define KN_RING_STATUS_FAULT (1u << 1)
#define KN_RING_STATUS_BUSY (1u << 2)
#define KN_RING_STATUS_ERROR_SHIFT 8
#define KN_RING_STATUS_ERROR_MASK 0x0000FF00u
#define KN_RING_STATUS_CLEAR (1u << 31)

/* Status codes: summary byte 15 and batch status */
#define KN_ST_OK 0x00u
#define KN_ST_N_IN_PATTERN 0x01u
#define KN_ST_LENGTH_ERROR 0x02u
#define KN_ST_MEM_ERROR 0x03u
#define KN_ST_FORMAT_ERROR 0x04u
#define KN_ST_HOST_ERROR 0x05u
#define KN_ST_ABORTED 0x06u
#define KN_ST_DESC_FAULT 0x07u
#define KN_ST_WRITE_ERROR 0x08u
#define KN_ST_RING_FAULT 0x09u

/* Job types */
#define KN_JOB_COUNT 0u
#define KN_JOB_SMEM 1u
#define KN_JOB_LOCATE 2u

/* Limits */
#define KN_MAX_READS 4096u
#define KN_MAX_LEN 320u
#define KN_READ_STRIDE 320u
#define KN_MAX_CAP 1023u
#define KN_MAX_RESEED_WIDTH 65535u
#define KN_RESEED_DEPTH 4u

/* BWA-MEM's second round at its defaults for a minimum length of 19 */
#define KN_RESEED_LEN_DEFAULT 28u
#define KN_RESEED_WIDTH_DEFAULT 10u

/* Summary and record flags */
#define KN_FLAG_LIST_OVERFLOW (1u << 0)
#define KN_FLAG_RESULT_OVERFLOW (1u << 1)
#define KN_FLAG_CAPPED (1u << 2)
#define KN_FLAG_RESEED_OVERFLOW (1u << 3)
#define KN_REC_FLAG_CAPPED (1u << 2)
#define KN_REC_FLAG_RESEED (1u << 3)
#define KN_POS_FLAG_BOUNDARY (1u << 0)

#define KN_REC_TYPE_SMEM 0x01u
#define KN_REC_TYPE_POS 0x02u

/* 40-bit little-endian fields are byte arrays in the structures below */
static inline uint64_t kn_get40(const uint8_t *bytes)
{
    uint64_t value = 0;
    for (int i = 4; i >= 0; i--)
        value = (value << 8) | bytes[i];
    return value;
}

static inline void kn_put40(uint8_t *bytes, uint64_t value)
{
    for (int i = 0; i < 5; i++)
        bytes[i] = (uint8_t)(value >> (8 * i));
}

#pragma pack(push, 1)

/* Descriptor, 64 bytes */
struct kn_desc {
    uint8_t job;
    uint8_t reserved0;
    uint16_t min_len;
    uint16_t count;
    uint16_t cap;
    uint64_t read_addr;
    uint64_t len_addr;
    uint64_t res_addr;
    uint32_t res_size;
    uint16_t reseed_len;
    uint16_t reseed_width;
    uint64_t tag;
    uint8_t reserved2[16];
};

/* Summary entry of a count job, 16 bytes */
struct kn_summary_count {
    uint8_t k[5];
    uint8_t l[5];
    uint8_t s[5];
    uint8_t status;
};

/* Summary entry of an SMEM or locate job, 16 bytes */
struct kn_summary_smem {
    uint16_t smems;
    uint32_t positions;
    uint8_t reserved[8];
    uint8_t flags;
    uint8_t status;
};

/* SMEM record, 32 bytes */
struct kn_smem_record {
    uint8_t k[5];
    uint8_t l[5];
    uint8_t s[5];
    uint8_t type;
    uint16_t read;
    uint16_t start;
    uint16_t end;
    uint16_t positions;
    uint8_t flags;
    uint8_t reserved[7];
};

/* Position record, 32 bytes */
struct kn_pos_record {
    uint8_t offset[5];
    uint8_t reserved0[3];
    uint16_t contig;
    uint8_t strand;
    uint8_t flags;
    uint8_t status;
    uint16_t occurrence;
    uint8_t type;
    uint16_t read;
    uint8_t sa[5];
    uint8_t reserved1[9];
};

/* Completion record, 32 bytes */
struct kn_completion {
    uint64_t tag;
    uint16_t seq;
    uint8_t status;
    uint8_t job;
    uint32_t records;
    uint16_t reads_ok;
    uint16_t reads_failed;
    uint8_t reserved[12];
};

#pragma pack(pop)

_Static_assert(sizeof(struct kn_desc) == 64, "descriptor size");
_Static_assert(sizeof(struct kn_summary_count) == 16, "count summary size");
_Static_assert(sizeof(struct kn_summary_smem) == 16, "SMEM summary size");
_Static_assert(sizeof(struct kn_smem_record) == 32, "SMEM record size");
_Static_assert(sizeof(struct kn_pos_record) == 32, "position record size");
_Static_assert(sizeof(struct kn_completion) == 32, "completion record size");

/* Result area layout */
#define KN_SUMMARY_BYTES 16u
#define KN_RECORD_BYTES 32u
#define KN_CPL_BYTES 32u
#define KN_RECORD_BASE(count) ((((count) * KN_SUMMARY_BYTES) + 31u) & ~31u)

#endif
