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
#define PML_LOG_DATA3       0x034u
#define PML_COUNT(i)        (0x040u + 4u * (uint32_t)(i))
#define PML_COUNT_CLEAR     0x070u
#define PML_LOG_UNREAD      0x074u
#define PML_LOG_LOST        0x078u
#define PML_SCRUB_INTERVAL  0x080u
#define PML_SCRUB_PROGRESS  0x084u
#define PML_COUNT_MORE(i)   (0x090u + 4u * ((uint32_t)(i) - 9u))
#define PML_ESCALATION_SIGNATURE 0x0A0u
#define PML_DEGRADATION     0x0A4u
#define PML_COUNT_VOTING(i) (0x0B0u + 4u * ((uint32_t)(i) - 13u))

#define PML_ID_VALUE 0x504D4C02u

/* CONFIG fields */
#define PML_CONFIG_WINDOW(v)     ((v) & 0xFu)
#define PML_CONFIG_CSR_SLOTS(v)  (((v) >> 4) & 0xFu)
#define PML_CONFIG_ISSUE(v)      (((v) >> 8) & 0xFu)
#define PML_CONFIG_READ_PORTS(v) (((v) >> 12) & 0xFu)
#define PML_CONFIG_COP_PORTS(v)  (((v) >> 16) & 0xFu)
#define PML_CONFIG_XLEN(v)       (((v) >> 20) & 0xFFu)
#define PML_CONFIG_CHANNELS(v)   (((v) >> 28) & 0x3u)

/* CONTROL fields. Degradation enable resets to 1 and does nothing in the
   Small build. */
#define PML_CONTROL_RETRY_LIMIT_MASK 0xFu
#define PML_CONTROL_DEGRADE_ENABLE   (1u << 4)

/* STATUS fields. Running and fenced channels have bit i for channel i, the
   lead, mid and check channels are channel codes. */
#define PML_STATUS_SAFE_STATE     (1u << 0)
#define PML_STATUS_SAFE_REQUEST   (1u << 1)
#define PML_STATUS_DEGRADED       (1u << 2)
#define PML_STATUS_RETRY_COUNT(v) (((v) >> 4) & 0xFu)
#define PML_STATUS_CAUSE(v)       (((v) >> 8) & 0x7u)
#define PML_STATUS_RUNNING(v)     (((v) >> 11) & 0x7u)
#define PML_STATUS_LEAD(v)        (((v) >> 14) & 0x3u)
#define PML_STATUS_MID(v)         (((v) >> 16) & 0x3u)
#define PML_STATUS_CHECK(v)       (((v) >> 18) & 0x3u)
#define PML_STATUS_FENCED(v)      (((v) >> 20) & 0x7u)
#define PML_STATUS_SUSPECT(v)     (((v) >> 23) & 0x7u)
#define PML_STATUS_PERMANENT      (1u << 26)

/* Channel codes, the channel number plus one */
#define PML_CHAN_NONE  0u
#define PML_CHAN_PRI   1u
#define PML_CHAN_CHK   2u
#define PML_CHAN_THIRD 3u

/* Suspect channels of an escalation */
#define PML_SUSPECT_NONE    0u
#define PML_SUSPECT_PRI     1u
#define PML_SUSPECT_CHK     2u
#define PML_SUSPECT_THIRD   3u
#define PML_SUSPECT_UNKNOWN 7u

/* Signature fields, in ESCALATION_SIGNATURE, DEGRADATION and LOG_DATA3 */
#define PML_SIG_DETECTOR(v)        (((v) >> 21) & 0x7u)
#define PML_SIG_LOCATION(v)        ((v) & 0x1FFFFFu)
#define PML_SIG_CMP_GROUPS(v)      ((v) & 0xFFu)
#define PML_SIG_CMP_ODD(v)         (((v) >> 8) & 0x3u)
#define PML_SIG_STORE_STRUCTURE(v) (((v) >> 8) & 0xFu)
#define PML_SIG_STORE_WORD(v)      ((v) & 0x7Fu)
#define PML_SIG_TCM_ADDR(v)        ((v) & 0xFFFFu)
#define PML_SIG_LINK_PORT(v)       ((v) & 0x1u)
#define PML_SIG_PARITY_POINT(v)    (((v) >> 8) & 0x7u)
#define PML_SIG_PARITY_GROUPS(v)   ((v) & 0xFFu)

/* Signature detectors */
#define PML_SIG_NONE        0u
#define PML_SIG_CMP         1u
#define PML_SIG_PRI_STORE   2u
#define PML_SIG_CHK_STORE   3u
#define PML_SIG_TCM         4u
#define PML_SIG_LINK        5u
#define PML_SIG_THIRD_STORE 6u
#define PML_SIG_PARITY      7u

/* Check points of a delay-stage parity signature */
#define PML_PARITY_TAP1  0u
#define PML_PARITY_TAP2  1u
#define PML_PARITY_LEAD  2u
#define PML_PARITY_MID   3u
#define PML_PARITY_CHECK 4u

/* Covered-state structures of a signature beyond those of a double */
#define PML_SIG_STORE_RF_DATA  6u
#define PML_SIG_STORE_CSR_DATA 7u
#define PML_SIG_STORE_RESTORE  8u

/* Escalation causes */
#define PML_CAUSE_NONE     0u
#define PML_CAUSE_DISTANCE 1u
#define PML_CAUSE_RETRY    2u
#define PML_CAUSE_OVERFLOW 3u
#define PML_CAUSE_RESET    4u
#define PML_CAUSE_LINK     5u
#define PML_CAUSE_DATA     6u
#define PML_CAUSE_STORE    7u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define PML_IRQ_ROLLBACK (1u << 0)
#define PML_IRQ_ESCALATE (1u << 1)
#define PML_IRQ_LATENT   (1u << 2)
#define PML_IRQ_DEGRADE  (1u << 3)

/* LOG_STATUS fields */
#define PML_LOG_FILL(v) ((v) & 0xFFu)
#define PML_LOG_HEAD(v) (((v) >> 8) & 0xFFu)

/* SCRUB_INTERVAL fields, 0 stops the scrubbers */
#define PML_SCRUB_INTERVAL_MASK  0xFFFFu
#define PML_SCRUB_INTERVAL_RESET 256u

/* SCRUB_PROGRESS fields */
#define PML_SCRUB_INDEX(v)  ((v) & 0x7Fu)
#define PML_SCRUB_SWEEPS(v) (((v) >> 16) & 0xFFFFu)
#define PML_SCRUB_WORDS     96u
#define PML_SCRUB_CSR_FIRST 32u

/* Log entry fields, in LOG_DATA0 */
#define PML_LOG0_FENCE              (1u << 2)
#define PML_LOG0_ODD(v)             (((v) >> 3) & 0x3u)
#define PML_LOG0_PARITY             (1u << 5)
#define PML_LOG0_STORE_DOUBLE_THIRD (1u << 6)
#define PML_LOG0_STORE_THIRD        (1u << 7)
#define PML_LOG0_SUSPECT(v)         (((v) >> 8) & 0x7u)
#define PML_LOG0_PERMANENT          (1u << 11)
#define PML_LOG0_STORE_WHERE(v)     (((v) >> 12) & 0x7u)
#define PML_LOG0_STORE_DOUBLE_CHK   (1u << 15)
#define PML_LOG0_STORE_DOUBLE       (1u << 16)
#define PML_LOG0_STORE_CHK          (1u << 17)
#define PML_LOG0_STORE_PRI          (1u << 18)
#define PML_LOG0_CMP_STATE          (1u << 19)
#define PML_LOG0_CMP_OUTPUT         (1u << 20)
#define PML_LOG0_TCM                (1u << 21)
#define PML_LOG0_TCM_DOUBLE         (1u << 22)
#define PML_LOG0_LINK               (1u << 23)
#define PML_LOG0_DISTANCE(v)        (((v) >> 24) & 0xFu)
#define PML_LOG0_ESCALATE           (1u << 28)
#define PML_LOG0_CAUSE(v)           (((v) >> 29) & 0x7u)

/* Log entry fields, in LOG_DATA1 */
#define PML_LOG1_GROUPS(v)   ((v) & 0xFFu)
#define PML_LOG1_SYNDROME(v) (((v) >> 8) & 0xFFu)
#define PML_LOG1_TCM_ADDR(v) (((v) >> 16) & 0xFFFFu)

/* Structures of a covered-state double error */
#define PML_STORE_RF_WORD  0u
#define PML_STORE_RF_TAG   1u
#define PML_STORE_CSR_WORD 2u
#define PML_STORE_CSR_TAG  3u
#define PML_STORE_SCRUB    4u
#define PML_STORE_SNAPSHOT 5u

/* LOG_DATA2 holds the cycle stamp and LOG_DATA3 the record of an escalation
   or degradation entry. A read of LOG_DATA0 marks the entry read and copies
   the rest of it for LOG_DATA1 to LOG_DATA3, so read LOG_DATA0 first. */

/* Record fields, in LOG_DATA3 and DEGRADATION: the signature, and the fenced
   channel's code and the cause that the degradation replaced */
#define PML_RECORD_SIGNATURE(v) ((v) & 0xFFFFFFu)
#define PML_RECORD_CHANNEL(v)   (((v) >> 24) & 0x3u)
#define PML_RECORD_CAUSE(v)     (((v) >> 26) & 0x7u)

/* LOG_UNREAD bits */
#define PML_LOG_UNREAD_ENTRY(i) (1u << (i))
#define PML_LOG_DEPTH           8u

/* Counter indices */
#define PML_COUNT_CMP_STATE   0u
#define PML_COUNT_CMP_OUTPUT  1u
#define PML_COUNT_TCM_SINGLE  2u
#define PML_COUNT_TCM_DOUBLE  3u
#define PML_COUNT_LINK        4u
#define PML_COUNT_ROLLBACK    5u
#define PML_COUNT_ESCALATE    6u
#define PML_COUNT_LATENT      7u
#define PML_COUNT_SELFTEST    8u
#define PML_COUNT_PRI_STORE   9u
#define PML_COUNT_CHK_STORE   10u
#define PML_COUNT_HELD        11u
#define PML_COUNT_LINK_SINGLE 12u
#define PML_COUNT_THIRD_STORE 13u
#define PML_COUNT_PARITY      14u
#define PML_COUNT_DEGRADE     15u
#define PML_COUNT_ODD_PRI     16u
#define PML_COUNT_ODD_CHK     17u
#define PML_COUNT_ODD_THIRD   18u
#define PML_COUNT_NUM         19u

/* Offset of any counter */
#define PML_COUNT_AT(i) ((uint32_t)(i) < 9u ? PML_COUNT(i) : (uint32_t)(i) < 13u ? PML_COUNT_MORE(i) : PML_COUNT_VOTING(i))

/* COUNT_CLEAR bits, write 1 to clear. Counters 9 to 18 sit above LOG_LOST. */
#define PML_COUNT_CLEAR_COUNT(i) ((uint32_t)(i) < 9u ? 1u << (i) : 1u << ((i) + 1u))
#define PML_COUNT_CLEAR_LOST     (1u << 9)
#define PML_COUNT_CLEAR_ALL      0xFFFFFu

/* Counters and LOG_LOST stop at this value */
#define PML_COUNT_MAX 0xFFFFFFFFu

#endif
