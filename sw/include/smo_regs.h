/* Sotkamo-MIMO register map and memory formats for the driver */
#ifndef SMO_REGS_H
#define SMO_REGS_H

#include <stdint.h>

/* Register offsets */
#define SMO_REG_ID            0x000u
#define SMO_REG_BUILD         0x004u
#define SMO_REG_CTRL          0x008u
#define SMO_REG_STATUS        0x00Cu
#define SMO_REG_DESC_BASE_LO  0x010u
#define SMO_REG_DESC_BASE_HI  0x014u
#define SMO_REG_DESC_SIZE     0x018u
#define SMO_REG_DESC_TAIL     0x01Cu
#define SMO_REG_DESC_HEAD     0x020u
#define SMO_REG_CPL_BASE_LO   0x030u
#define SMO_REG_CPL_BASE_HI   0x034u
#define SMO_REG_CPL_SIZE      0x038u
#define SMO_REG_CPL_TAIL      0x03Cu
#define SMO_REG_CPL_HEAD      0x040u
#define SMO_REG_IRQ_STATUS    0x050u
#define SMO_REG_IRQ_ENABLE    0x054u
#define SMO_REG_IRQ_CLEAR     0x058u
#define SMO_REG_ERR_LOG       0x060u
#define SMO_REG_PERF_BUSY     0x070u
#define SMO_REG_PERF_ARRAY    0x074u
#define SMO_REG_PERF_CTRL     0x078u

#define SMO_ID_VALUE          0x534D4F01u

/* Register fields */
#define SMO_BUILD_PRECODER    (1u << 0)
#define SMO_BUILD_MINOR(v)    (((v) >> 8) & 0xFFu)
#define SMO_BUILD_MAJOR(v)    (((v) >> 16) & 0xFFu)
#define SMO_BUILD_PATCH(v)    (((v) >> 24) & 0xFFu)
#define SMO_RELEASE_MAJOR     1u
#define SMO_RELEASE_MINOR     1u
#define SMO_RELEASE_PATCH     0u
#define SMO_CTRL_ENABLE       (1u << 0)
#define SMO_STATUS_IDLE       (1u << 0)
#define SMO_STATUS_HALTED     (1u << 1)
#define SMO_STATUS_JOBS_SHIFT 2u
#define SMO_STATUS_JOBS_MASK  (3u << SMO_STATUS_JOBS_SHIFT)
#define SMO_RING_INDEX_MASK   0x0FFFu
#define SMO_RING_WRAP         (1u << 16)
#define SMO_RING_LOG2_MAX     12u
#define SMO_CPL_INDEX_MASK    0x0FFFu
#define SMO_CPL_INDEX_WRAP    (1u << 12)
#define SMO_IRQ_DONE          (1u << 0)
#define SMO_IRQ_JOB_ERROR     (1u << 1)
#define SMO_IRQ_RING_ERROR    (1u << 2)
#define SMO_IRQ_FATAL         (1u << 3)
#define SMO_ERR_LOG_STATUS(v) ((v) & 0xFFu)
#define SMO_ERR_LOG_DETAIL(v) (((v) >> 8) & 0xFFu)
#define SMO_ERR_LOG_INDEX(v)  (((v) >> 16) & 0x1FFFu)
#define SMO_ERR_LOG_VALID     (1u << 31)
#define SMO_PERF_CLEAR        (1u << 0)

/* Completion status and detail */
enum smo_status {
    SMO_ST_OK = 0,
    SMO_ST_DESC_ERROR = 1,
    SMO_ST_FETCH_ERROR = 2,
    SMO_ST_READ_ERROR = 3,
    SMO_ST_WRITE_ERROR = 4,
    SMO_ST_UNSUPPORTED = 5
};

enum smo_rule {
    SMO_RULE_GROUP_COUNT = 1,
    SMO_RULE_UE_COUNT = 2,
    SMO_RULE_GROUP_NO_PRB = 3,
    SMO_RULE_GROUP_UE_COUNT = 4,
    SMO_RULE_GROUP_ORDER = 5,
    SMO_RULE_PRB_RANGE = 6,
    SMO_RULE_UE_INDEX = 7,
    SMO_RULE_UE_REPEATED = 8,
    SMO_RULE_GROUP_LAYERS = 9,
    SMO_RULE_UE_LAYERS = 10,
    SMO_RULE_MODULATION = 11,
    SMO_RULE_UE_PRB_TOTAL = 12,
    SMO_RULE_TOTAL_LAYERS = 13,
    SMO_RULE_OMEGA = 14,
    SMO_RULE_SWEEPS = 15,
    SMO_RULE_NO_SYMBOL = 16,
    SMO_RULE_JOB_TYPE = 17,
    SMO_RULE_ALPHA = 18,
    SMO_RULE_PRECODE_SSOR = 19,
    SMO_RULE_GRID_STRIDE = 20
};

#define SMO_UNSUP_PRECODE 1u
/* Not reported: both builds run SSOR jobs */
#define SMO_UNSUP_SSOR    2u

/* Descriptor mode byte */
#define SMO_MODE_DETECT       0x00u
#define SMO_MODE_PRECODE      0x01u
#define SMO_MODE_SSOR         (1u << 2)
#define SMO_MODE_SWEEPS(n)    (((n) & 7u) << 4)

/* Precoding jobs: noise_base holds alpha (binary32 bits) and the output shift */
#define SMO_PREC_ALPHA_MASK       0xFFFFFFFFull
#define SMO_PREC_OUT_SHIFT_SHIFT  32u
#define SMO_PREC_OUT_SHIFT_MASK   0xFull
/* llr_scale of a precoding job is grid_stride, in units of 64 bytes */
#define SMO_GRID_STRIDE_UNIT      64u
#define SMO_GRID_RUN_BYTES        1536u

static inline uint64_t smo_prec_noise_base(uint32_t alpha_bits, unsigned out_shift)
{
    return (uint64_t)alpha_bits |
           (((uint64_t)out_shift & SMO_PREC_OUT_SHIFT_MASK) << SMO_PREC_OUT_SHIFT_SHIFT);
}

static inline uint32_t smo_prec_alpha_bits(uint64_t noise_base)
{
    return (uint32_t)(noise_base & SMO_PREC_ALPHA_MASK);
}

static inline unsigned smo_prec_out_shift(uint64_t noise_base)
{
    return (unsigned)((noise_base >> SMO_PREC_OUT_SHIFT_SHIFT) & SMO_PREC_OUT_SHIFT_MASK);
}

/* Rule 18: alpha must be a binary32 from 1 up to below 2^64 (exponent field 127 to 190) */
#define SMO_PREC_ALPHA_EXP_MIN    127u
#define SMO_PREC_ALPHA_EXP_MAX    190u

static inline int smo_prec_alpha_ok(uint32_t alpha_bits)
{
    uint32_t exponent = (alpha_bits >> 23) & 0xFFu;
    return (alpha_bits >> 31) == 0u && exponent >= SMO_PREC_ALPHA_EXP_MIN && exponent <= SMO_PREC_ALPHA_EXP_MAX;
}

/* The descriptor's grid_stride field for a stride in bytes (bits 5:0 dropped) */
static inline uint16_t smo_grid_stride_field(uint64_t stride_bytes)
{
    return (uint16_t)(stride_bytes / SMO_GRID_STRIDE_UNIT);
}

/* Rule 20: the smallest grid_stride field of a job whose last group ends at PRB end_prb */
static inline uint32_t smo_grid_stride_min(unsigned end_prb)
{
    return (uint32_t)end_prb * (SMO_GRID_RUN_BYTES / SMO_GRID_STRIDE_UNIT);
}

/* Memory formats, little-endian */
struct smo_desc {
    uint64_t iq_base;
    uint64_t chan_base;
    uint64_t noise_base;
    uint64_t group_base;
    uint64_t ue_base;
    uint64_t report_base;
    uint32_t iq_stride;
    uint32_t port_mask;
    uint16_t symbol_mask;
    uint8_t n_groups;
    uint8_t n_ues;
    uint8_t mode;
    uint8_t omega;
    union {
        uint16_t llr_scale;   /* detection jobs, Q8.8 */
        uint16_t grid_stride; /* precoding jobs, units of 64 bytes */
    };
};

struct smo_group {
    uint16_t first_prb;
    uint16_t prb_count;
    uint8_t n_ue;
    uint8_t reserved[3];
    uint8_t ue[8];
};

struct smo_ue {
    uint64_t llr_base;
    uint16_t prb_total;
    uint8_t n_layers;
    uint8_t reserved;
    uint32_t qm;
};

struct smo_report {
    float sinr;
    float mse;
    uint32_t re_count;
    uint32_t prb_count;
};

struct smo_cpl {
    uint8_t status;
    uint8_t detail;
    uint16_t desc_index;
    uint32_t cycles;
    uint32_t llr_bytes;
    uint32_t report_count;
    uint8_t reserved[48];
};

_Static_assert(sizeof(struct smo_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct smo_group) == 16, "group entry is 16 bytes");
_Static_assert(sizeof(struct smo_ue) == 16, "UE entry is 16 bytes");
_Static_assert(sizeof(struct smo_report) == 16, "report record is 16 bytes");
_Static_assert(sizeof(struct smo_cpl) == 64, "completion entry is 64 bytes");

#endif
