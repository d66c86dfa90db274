# ============================================================================
# regs.py  Register map of the APB port
# ============================================================================

ID            = 0x000
VERSION       = 0x004
CTRL          = 0x008
STATUS        = 0x00C
NUM_STA       = 0x010
TICK_DIV      = 0x014
HEADROOM      = 0x018
OVERHEAD      = (0x01C, 0x020, 0x024)
NOW_US        = 0x028
FREE_BLOCKS   = 0x02C
IRQ_STATUS    = 0x030
IRQ_ENABLE    = 0x034
AC_TXOP       = 0x040
AC_QUANTUM    = 0x044
AC_LIFETIME   = 0x048
AC_RETRY      = 0x04C
AC_ALPHA      = 0x050
AC_CMD        = 0x054
STA_CFG       = 0x060
STA_BYTES     = 0x064
STA_MPDUS     = 0x068
STA_WIN       = 0x06C
STA_TWT_START = 0x070
STA_TWT_DUR   = 0x074
STA_TWT_INT   = 0x078
STA_CMD       = 0x07C
CNT_CMD       = 0x080
CNT_ENQ_LO    = 0x084
CNT_ENQ_HI    = 0x088
CNT_DROP_LO   = 0x08C
CNT_DROP_HI   = 0x090
CNT_AIR_LO    = 0x094
CNT_AIR_HI    = 0x098
TIM           = 0x400

ID_VALUE      = 0x41554454
VERSION_VALUE = 0x00010001

STATUS_INIT_DONE = 1 << 0
STATUS_DEL_BUSY  = 1 << 1

AC_COMMIT  = 1 << 8
AC_LOAD    = 1 << 9
STA_COMMIT = 1 << 16
STA_DELETE = 2 << 16
CNT_SNAPSHOT = 1 << 16
CNT_CLEAR    = 2 << 16

# Reset values of the plain registers
RESET_VALUES = {
    ID:          ID_VALUE,
    VERSION:     VERSION_VALUE,
    CTRL:        0,
    NUM_STA:     1024,
    TICK_DIV:    480,
    HEADROOM:    64,
    OVERHEAD[0]: 640,
    OVERHEAD[1]: 640,
    OVERHEAD[2]: 640,
    FREE_BLOCKS: 16384,
    IRQ_ENABLE:  0,
    AC_TXOP:     0,
    AC_QUANTUM:  0,
    AC_LIFETIME: 0,
    AC_RETRY:    0,
    AC_ALPHA:    0,
    STA_CFG:     0,
    STA_BYTES:   0,
    STA_MPDUS:   0,
    STA_WIN:     0,
}


def tim_address(radio, word):
    return TIM + 0x80 * radio + 4 * word


def sta_cfg_word(cfg):
    return int(cfg.enable) | cfg.radios << 1 | int(cfg.sleep) << 4 | cfg.weight << 8


def win_word(cfg):
    return sum(code << (2 * tid) for tid, code in enumerate(cfg.win))
