/* ============================================================================
 * aud_rx_regs.h  Aoudad-RX register offsets and fields
 * ============================================================================ */

#ifndef AUD_RX_REGS_H
#define AUD_RX_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets
 * ------------------------------------------------------------------------- */

#define AUD_RX_VERSION            0x000u
#define AUD_RX_STATUS             0x004u
#define AUD_RX_NUM_STA            0x008u
#define AUD_RX_TICK_DIV           0x00Cu
#define AUD_RX_TIME               0x010u
#define AUD_RX_DEFRAG_TIMEOUT     0x014u
#define AUD_RX_SLOTS_USED         0x018u
#define AUD_RX_PAGES_USED         0x01Cu
#define AUD_RX_SLOTS_PEAK         0x020u
#define AUD_RX_PAGES_PEAK         0x024u
#define AUD_RX_INVALID_COUNT      0x028u
#define AUD_RX_BAR_IGNORED_COUNT  0x02Cu
#define AUD_RX_IRQ_STATUS         0x030u
#define AUD_RX_IRQ_ENABLE         0x034u
#define AUD_RX_REO_TIMEOUT(t)     (0x040u + 4u * (t))
#define AUD_RX_CMD_ARG            0x060u
#define AUD_RX_CMD                0x064u
#define AUD_RX_CNT_SEL            0x070u
#define AUD_RX_CNT_RECEIVED       0x074u
#define AUD_RX_CNT_DELIVERED      0x078u
#define AUD_RX_CNT_DUPLICATE      0x07Cu
#define AUD_RX_CNT_OLD            0x080u
#define AUD_RX_CNT_SKIPPED        0x084u
#define AUD_RX_CNT_NO_SPACE       0x088u
#define AUD_RX_CNT_DEFRAG_ERROR   0x08Cu
#define AUD_RX_STA_EN(i)          (0x400u + 4u * (i))

/* ----------------------------------------------------------------------------
 * Values and fields
 * ------------------------------------------------------------------------- */

#define AUD_RX_VERSION_VALUE      0x00000001u

#define AUD_RX_STATUS_INIT_DONE   (1u << 0)
#define AUD_RX_STATUS_CMD_BUSY    (1u << 1)

#define AUD_RX_NUM_STA_MAX        1024u
#define AUD_RX_TIMEOUT_LIMIT      32768u

#define AUD_RX_IRQ_INVALID        (1u << 0)
#define AUD_RX_IRQ_CMD_DONE       (1u << 1)
#define AUD_RX_IRQ_NO_SPACE       (1u << 2)
#define AUD_RX_IRQ_DEFRAG_ERROR   (1u << 3)

#define AUD_RX_WIN_64             0u
#define AUD_RX_WIN_256            1u
#define AUD_RX_WIN_512            2u
#define AUD_RX_WIN_1024           3u

#define AUD_RX_CMD_ARG_STA(s)     ((s) & 0x3FFu)
#define AUD_RX_CMD_ARG_TID(t)     (((t) & 0x7u) << 12)
#define AUD_RX_CMD_ARG_WIN(c)     (((c) & 0x3u) << 16)
#define AUD_RX_CMD_ARG_SSN(n)     (((n) & 0xFFFu) << 20)

#define AUD_RX_CMD_AGR_ADD        1u
#define AUD_RX_CMD_AGR_DEL        2u
#define AUD_RX_CMD_STA_DEL        3u

#define AUD_RX_TIDX_NON_QOS       8u
#define AUD_RX_CNT_SEL_STA(s)     ((s) & 0x3FFu)
#define AUD_RX_CNT_SEL_TIDX(x)    (((x) & 0xFu) << 16)

#define AUD_RX_STA_EN_WORD(s)     ((s) >> 5)
#define AUD_RX_STA_EN_BIT(s)      (1u << ((s) & 0x1Fu))

/* Delivery record status codes */
#define AUD_RX_ST_DELIVERED       0u
#define AUD_RX_ST_DUPLICATE       1u
#define AUD_RX_ST_OLD             2u
#define AUD_RX_ST_NO_SPACE        3u
#define AUD_RX_ST_DEFRAG_ERROR    4u
#define AUD_RX_ST_FLUSHED         5u
#define AUD_RX_ST_INVALID         6u

#endif
