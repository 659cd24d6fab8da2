/* Pumlumon-DCLS registers */

#ifndef PML_REGS_H
#define PML_REGS_H

#include <stdint.h>

/* Register offsets from the APB4 base */
#define PML_ID              0x000u
#define PML_CONFIG          0x004u
#define PML_CONTROL         0x008u
#define PML_SAFE_TIMEOUT    0x00Cu
#define PML_SELFTEST_PERIOD 0x010u
#define PML_STATUS          0x014u
#define PML_IRQ_STATUS      0x018u
#define PML_IRQ_ENABLE      0x01Cu
#define PML_LOG_STATUS      0x020u
#define PML_LOG_INDEX       0x024u
#define PML_LOG_DATA0       0x028u
#define PML_LOG_DATA1       0x02Cu
#define PML_LOG_DATA2       0x030u
#define PML_COUNT(i)        (0x040u + 4u * (uint32_t)(i))
#define PML_COUNT_CLEAR     0x070u
#define PML_LOG_UNREAD      0x074u
#define PML_LOG_LOST        0x078u

#define PML_ID_VALUE 0x504D4C01u

/* CONFIG fields */
#define PML_CONFIG_WINDOW(v)     ((v) & 0xFu)
#define PML_CONFIG_CSR_SLOTS(v)  (((v) >> 4) & 0xFu)
#define PML_CONFIG_ISSUE(v)      (((v) >> 8) & 0xFu)
#define PML_CONFIG_READ_PORTS(v) (((v) >> 12) & 0xFu)
#define PML_CONFIG_COP_PORTS(v)  (((v) >> 16) & 0xFu)
#define PML_CONFIG_XLEN(v)       (((v) >> 20) & 0xFFu)

/* CONTROL fields */
#define PML_CONTROL_RETRY_LIMIT_MASK 0xFu

/* STATUS fields */
#define PML_STATUS_SAFE_STATE     (1u << 0)
#define PML_STATUS_SAFE_REQUEST   (1u << 1)
#define PML_STATUS_RETRY_COUNT(v) (((v) >> 4) & 0xFu)
#define PML_STATUS_CAUSE(v)       (((v) >> 8) & 0x7u)

/* Escalation causes */
#define PML_CAUSE_NONE     0u
#define PML_CAUSE_DISTANCE 1u
#define PML_CAUSE_RETRY    2u
#define PML_CAUSE_OVERFLOW 3u
#define PML_CAUSE_RESET    4u
#define PML_CAUSE_LINK     5u
#define PML_CAUSE_DATA     6u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define PML_IRQ_ROLLBACK (1u << 0)
#define PML_IRQ_ESCALATE (1u << 1)
#define PML_IRQ_LATENT   (1u << 2)

/* LOG_STATUS fields */
#define PML_LOG_FILL(v) ((v) & 0xFFu)
#define PML_LOG_HEAD(v) (((v) >> 8) & 0xFFu)

/* Log entry fields, in LOG_DATA0 */
#define PML_LOG0_CMP_STATE   (1u << 19)
#define PML_LOG0_CMP_OUTPUT  (1u << 20)
#define PML_LOG0_TCM         (1u << 21)
#define PML_LOG0_TCM_DOUBLE  (1u << 22)
#define PML_LOG0_LINK        (1u << 23)
#define PML_LOG0_DISTANCE(v) (((v) >> 24) & 0xFu)
#define PML_LOG0_ESCALATE    (1u << 28)
#define PML_LOG0_CAUSE(v)    (((v) >> 29) & 0x7u)

/* Log entry fields, in LOG_DATA1 */
#define PML_LOG1_GROUPS(v)   ((v) & 0xFFu)
#define PML_LOG1_SYNDROME(v) (((v) >> 8) & 0xFFu)
#define PML_LOG1_TCM_ADDR(v) (((v) >> 16) & 0xFFFFu)

/* LOG_DATA2 holds the cycle stamp. A read of LOG_DATA0 marks the entry read
   and copies the rest of it for LOG_DATA1 and LOG_DATA2, so read LOG_DATA0
   first. */

/* LOG_UNREAD bits */
#define PML_LOG_UNREAD_ENTRY(i) (1u << (i))
#define PML_LOG_DEPTH           8u

/* Counter indices */
#define PML_COUNT_CMP_STATE  0u
#define PML_COUNT_CMP_OUTPUT 1u
#define PML_COUNT_TCM_SINGLE 2u
#define PML_COUNT_TCM_DOUBLE 3u
#define PML_COUNT_LINK       4u
#define PML_COUNT_ROLLBACK   5u
#define PML_COUNT_ESCALATE   6u
#define PML_COUNT_LATENT     7u
#define PML_COUNT_SELFTEST   8u
#define PML_COUNT_NUM        9u

/* COUNT_CLEAR bits, write 1 to clear */
#define PML_COUNT_CLEAR_COUNT(i) (1u << (i))
#define PML_COUNT_CLEAR_LOST     (1u << 9)
#define PML_COUNT_CLEAR_ALL      0x3FFu

/* Counters and LOG_LOST stop at this value */
#define PML_COUNT_MAX 0xFFFFFFFFu

#endif
