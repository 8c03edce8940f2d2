/* Serenje-PKA register map. */
#ifndef SJP_REGS_H
#define SJP_REGS_H

/* Register offsets in the 4 KB window */
#define SJP_REG_ID            0x000u
#define SJP_REG_VERSION       0x004u
#define SJP_REG_CONFIG        0x008u
#define SJP_REG_STATUS        0x00Cu
#define SJP_REG_ERROR         0x010u
#define SJP_REG_CMD_OP        0x020u
#define SJP_REG_CMD_SRC       0x024u
#define SJP_REG_CMD_DST       0x028u
#define SJP_REG_CMD_PUSH      0x02Cu
#define SJP_REG_CPL_DATA      0x030u
#define SJP_REG_CPL_POP       0x034u
#define SJP_REG_IRQ_STAT      0x040u
#define SJP_REG_IRQ_EN        0x044u
#define SJP_REG_ABORT         0x048u
#define SJP_REG_BANK(c)       (0x100u + 4u * (unsigned)(c))

/* Identification */
#define SJP_ID_VALUE          0x534A5041u
#define SJP_VERSION_VALUE     0x00010000u

/* CONFIG */
#define SJP_CONFIG_LANES(v)         ((v) & 0xFFu)
#define SJP_CONFIG_CONTEXTS(v)      (((v) >> 8) & 0xFFu)
#define SJP_CONFIG_MAX_WORDS(v)     (((v) >> 16) & 0xFFu)

/* STATUS */
#define SJP_STATUS_READY            (1u << 0)
#define SJP_STATUS_OUTSTANDING(v)   (((v) >> 8) & 0x1Fu)
#define SJP_STATUS_COMPLETIONS(v)   (((v) >> 16) & 0x1Fu)

/* ERROR */
#define SJP_ERROR_OVERFLOW          (1u << 0)

/* CMD_OP */
#define SJP_CMD_OP(op, ctx, tag) \
  (((unsigned)(op) & 0xFu) | (((unsigned)(ctx) & 0xFu) << 8) | (((unsigned)(tag) & 0xFFu) << 16))

/* CPL_DATA */
#define SJP_CPL_TAG(v)              ((v) & 0xFFu)
#define SJP_CPL_CONTEXT(v)          (((v) >> 8) & 0xFu)
#define SJP_CPL_OPCODE(v)           (((v) >> 12) & 0xFu)
#define SJP_CPL_STATUS(v)           (((v) >> 16) & 0x7u)
#define SJP_CPL_VALID               (1u << 31)

/* IRQ_STAT and IRQ_EN */
#define SJP_IRQ_CPL                 (1u << 0)
#define SJP_IRQ_OVERFLOW            (1u << 1)
#define SJP_IRQ_READY_EVENT         (1u << 2)

/* BANK[c] */
#define SJP_BANK_SLOT0(v)           ((v) & 0x7u)
#define SJP_BANK_SLOT1(v)           (((v) >> 4) & 0x7u)
#define SJP_BANK_SHADOW(v)          (((v) >> 8) & 0x1u)

/* Opcodes */
#define SJP_OP_KEY_LOAD             1u
#define SJP_OP_KEY_COMMIT           2u
#define SJP_OP_RSA_PUBLIC           3u
#define SJP_OP_RSA_PRIVATE          4u

/* Completion status */
#define SJP_ST_OK                   0u
#define SJP_ST_ABORTED              1u
#define SJP_ST_NO_KEY               2u
#define SJP_ST_KEY_INVALID          3u
#define SJP_ST_INPUT_RANGE          4u
#define SJP_ST_VERIFY_FAIL          5u
#define SJP_ST_BUS_ERROR            6u
#define SJP_ST_BAD_COMMAND          7u

/* Bank slot states */
#define SJP_BANK_EMPTY              0u
#define SJP_BANK_LOADING            1u
#define SJP_BANK_READY              2u
#define SJP_BANK_ACTIVE             3u
#define SJP_BANK_RETIRED            4u
#define SJP_BANK_ZEROIZING          5u

/* Key blob header, word 0 */
#define SJP_KEY_HEADER(bits, type, ebits) \
  ((unsigned long long)((bits) & 0xFFFFu) | ((unsigned long long)((type) & 0xFFu) << 16) | \
   ((unsigned long long)((ebits) & 0xFFu) << 32))
#define SJP_KEY_TYPE_PUBLIC         0u
#define SJP_KEY_TYPE_PRIVATE        1u

/* Command queue and completion queue depth */
#define SJP_QUEUE_DEPTH             16u

#endif /* SJP_REGS_H */
