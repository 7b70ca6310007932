/* Shootdown agent register map (APB, 32-bit registers, 4 KiB region) */
#ifndef VT_SDA_REGS_H
#define VT_SDA_REGS_H

/* command staging */
#define VT_SDA_CMD_TYPE 0x000
#define VT_SDA_CMD_ASID 0x004
#define VT_SDA_CMD_VMID 0x008
#define VT_SDA_CMD_START_LO 0x00C
#define VT_SDA_CMD_START_HI 0x010
#define VT_SDA_CMD_COUNT 0x014
#define VT_SDA_PUSH 0x018

/* status and events */
#define VT_SDA_STATUS 0x01C
#define VT_SDA_DONE 0x020
#define VT_SDA_EVENT 0x024
#define VT_SDA_IRQ_ENABLE 0x028

/* configuration */
#define VT_SDA_GEN 0x02C
#define VT_SDA_TIMEOUT 0x030
#define VT_SDA_RANGE_MAX 0x034

/* error records and identification */
#define VT_SDA_TIMEOUT_NODE 0x038
#define VT_SDA_ERROR_NODE 0x03C
#define VT_SDA_NODE_ID 0x040
#define VT_SDA_CONFIG 0x044
#define VT_SDA_NODES 0x048

/* target mask, word k holds nodes 32k to 32k+31 */
#define VT_SDA_CMD_MASK(k) (0x100 + 4 * (k))

/* CMD_TYPE fields */
#define VT_SDA_TYPE_SFENCE 0u
#define VT_SDA_TYPE_HFENCE_VVMA 1u
#define VT_SDA_TYPE_HFENCE_GVMA 2u
#define VT_SDA_TYPE_MASK 0x3u
#define VT_SDA_TYPE_ASID_VALID (1u << 4)
#define VT_SDA_TYPE_VMID_VALID (1u << 5)
#define VT_SDA_TYPE_ADDR_VALID (1u << 8)

/* STATUS fields */
#define VT_SDA_STATUS_PENDING_MASK 0xFFu
#define VT_SDA_STATUS_GEN_NEEDED (1u << 8)
#define VT_SDA_STATUS_GEN_HOLD (1u << 9)
#define VT_SDA_STATUS_CQ_FULL (1u << 10)

/* EVENT and IRQ_ENABLE bits */
#define VT_SDA_EV_COMPLETE (1u << 0)
#define VT_SDA_EV_CQ_FULL (1u << 1)
#define VT_SDA_EV_NO_GEN (1u << 2)
#define VT_SDA_EV_MALFORMED (1u << 3)
#define VT_SDA_EV_TIMEOUT (1u << 4)
#define VT_SDA_EV_ERR_ANSWER (1u << 5)
#define VT_SDA_EV_TGT_LIMIT (1u << 6)
#define VT_SDA_EV_STRAY (1u << 7)

/* CONFIG fields */
#define VT_SDA_CONFIG_OPS(v) ((v) & 0xFFu)
#define VT_SDA_CONFIG_CQ_DEPTH(v) (((v) >> 8) & 0xFFu)
#define VT_SDA_CONFIG_TQ_DEPTH(v) (((v) >> 16) & 0xFFu)
#define VT_SDA_CONFIG_PAGES_W(v) (((v) >> 24) & 0xFFu)

#endif
