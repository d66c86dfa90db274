/* ============================================================================
 * aud_regs.h  Aoudad-TM register offsets and fields
 * ============================================================================ */

#ifndef AUD_REGS_H
#define AUD_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets
 * ------------------------------------------------------------------------- */

#define AUD_ID               0x000u
#define AUD_VERSION          0x004u
#define AUD_CTRL             0x008u
#define AUD_STATUS           0x00Cu
#define AUD_NUM_STA          0x010u
#define AUD_TICK_DIV         0x014u
#define AUD_HEADROOM         0x018u
#define AUD_OVERHEAD(r)      (0x01Cu + 4u * (r))
#define AUD_NOW_US           0x028u
#define AUD_FREE_BLOCKS      0x02Cu
#define AUD_IRQ_STATUS       0x030u
#define AUD_IRQ_ENABLE       0x034u
#define AUD_AC_TXOP          0x040u
#define AUD_AC_QUANTUM       0x044u
#define AUD_AC_LIFETIME      0x048u
#define AUD_AC_RETRY         0x04Cu
#define AUD_AC_ALPHA         0x050u
#define AUD_AC_CMD           0x054u
#define AUD_STA_CFG          0x060u
#define AUD_STA_BYTES        0x064u
#define AUD_STA_MPDUS        0x068u
#define AUD_STA_WIN          0x06Cu
#define AUD_STA_TWT_START    0x070u
#define AUD_STA_TWT_DUR      0x074u
#define AUD_STA_TWT_INT      0x078u
#define AUD_STA_CMD          0x07Cu
#define AUD_CNT_CMD          0x080u
#define AUD_CNT_ENQ_LO       0x084u
#define AUD_CNT_ENQ_HI       0x088u
#define AUD_CNT_DROP_LO      0x08Cu
#define AUD_CNT_DROP_HI      0x090u
#define AUD_CNT_AIR_LO       0x094u
#define AUD_CNT_AIR_HI       0x098u
#define AUD_TIM(r, w)        (0x400u + 0x80u * (r) + 4u * (w))

/* ----------------------------------------------------------------------------
 * Values and fields
 * ------------------------------------------------------------------------- */

#define AUD_ID_VALUE         0x41554454u

#define AUD_CTRL_ENABLE      (1u << 0)

#define AUD_STATUS_INIT_DONE (1u << 0)
#define AUD_STATUS_DEL_BUSY  (1u << 1)

#define AUD_IRQ_INIT_DONE    (1u << 0)
#define AUD_IRQ_DEL_DONE     (1u << 1)
#define AUD_IRQ_INVALID      (1u << 2)
#define AUD_IRQ_RATE_ERR     (1u << 3)
#define AUD_IRQ_PROTO_ERR(r) (1u << (4 + (r)))

#define AUD_AC_CMD_AC(a)     ((a) & 0x3u)
#define AUD_AC_CMD_COMMIT    (1u << 8)
#define AUD_AC_CMD_LOAD      (1u << 9)

#define AUD_STA_CFG_ENABLE   (1u << 0)
#define AUD_STA_CFG_RADIOS(m) (((m) & 0x7u) << 1)
#define AUD_STA_CFG_SLEEP    (1u << 4)
#define AUD_STA_CFG_WEIGHT(w) (((w) & 0xFu) << 8)

#define AUD_WIN_64           0u
#define AUD_WIN_256          1u
#define AUD_WIN_1024         2u
#define AUD_STA_WIN_TID(t, c) (((c) & 0x3u) << (2 * (t)))

#define AUD_STA_CMD_STA(s)   ((s) & 0x3FFu)
#define AUD_STA_CMD_COMMIT   (1u << 16)
#define AUD_STA_CMD_DELETE   (2u << 16)

#define AUD_CNT_CMD_STA(s)   ((s) & 0x3FFu)
#define AUD_CNT_CMD_AC(a)    (((a) & 0x3u) << 10)
#define AUD_CNT_CMD_SNAPSHOT (1u << 16)
#define AUD_CNT_CMD_CLEAR    (2u << 16)

/* Completion record status codes */
#define AUD_ST_OK            0u
#define AUD_ST_DROPPED       1u
#define AUD_ST_INVALID       2u
#define AUD_ST_EXPIRED       3u
#define AUD_ST_RETRY_LIMIT   4u
#define AUD_ST_FLUSHED       5u

/* Empty-batch reason codes */
#define AUD_RSN_NO_STATION   1u
#define AUD_RSN_TXOP_SHORT   2u
#define AUD_RSN_EXPIRED      3u
#define AUD_RSN_WINDOW       4u
#define AUD_RSN_DISABLED     5u

#endif
