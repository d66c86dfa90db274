# ============================================================================
# regs.py  Register map of the Aoudad-RX APB port
# ============================================================================

VERSION           = 0x000
STATUS            = 0x004
NUM_STA           = 0x008
TICK_DIV          = 0x00C
TIME              = 0x010
DEFRAG_TIMEOUT    = 0x014
SLOTS_USED        = 0x018
PAGES_USED        = 0x01C
SLOTS_PEAK        = 0x020
PAGES_PEAK        = 0x024
INVALID_COUNT     = 0x028
BAR_IGNORED_COUNT = 0x02C
IRQ_STATUS        = 0x030
IRQ_ENABLE        = 0x034
REO_TIMEOUT       = 0x040
CMD_ARG           = 0x060
CMD               = 0x064
CNT_SEL           = 0x070
CNT_RECEIVED      = 0x074
CNT_DELIVERED     = 0x078
CNT_DUPLICATE     = 0x07C
CNT_OLD           = 0x080
CNT_SKIPPED       = 0x084
CNT_NO_SPACE      = 0x088
CNT_DEFRAG_ERROR  = 0x08C
STA_EN            = 0x400

CNT_ADDRESSES = (CNT_RECEIVED, CNT_DELIVERED, CNT_DUPLICATE, CNT_OLD, CNT_SKIPPED,
                 CNT_NO_SPACE, CNT_DEFRAG_ERROR)

VERSION_VALUE = 0x0000_0001

STATUS_INIT_DONE = 1 << 0
STATUS_CMD_BUSY  = 1 << 1

IRQ_INVALID      = 1 << 0
IRQ_CMD_DONE     = 1 << 1
IRQ_NO_SPACE     = 1 << 2
IRQ_DEFRAG_ERROR = 1 << 3

OP_ADD, OP_DEL, OP_STA_DEL = 1, 2, 3

CMD_ARG_MASK = 0xFFF3_73FF
CNT_SEL_MASK = 0x000F_03FF

NAMES = {
    VERSION: "VERSION", STATUS: "STATUS", NUM_STA: "NUM_STA", TICK_DIV: "TICK_DIV",
    TIME: "TIME", DEFRAG_TIMEOUT: "DEFRAG_TIMEOUT", SLOTS_USED: "SLOTS_USED",
    PAGES_USED: "PAGES_USED", SLOTS_PEAK: "SLOTS_PEAK", PAGES_PEAK: "PAGES_PEAK",
    INVALID_COUNT: "INVALID_COUNT", BAR_IGNORED_COUNT: "BAR_IGNORED_COUNT",
    IRQ_STATUS: "IRQ_STATUS", IRQ_ENABLE: "IRQ_ENABLE", CMD_ARG: "CMD_ARG", CMD: "CMD",
    CNT_SEL: "CNT_SEL", CNT_RECEIVED: "CNT_RECEIVED", CNT_DELIVERED: "CNT_DELIVERED",
    CNT_DUPLICATE: "CNT_DUPLICATE", CNT_OLD: "CNT_OLD", CNT_SKIPPED: "CNT_SKIPPED",
    CNT_NO_SPACE: "CNT_NO_SPACE", CNT_DEFRAG_ERROR: "CNT_DEFRAG_ERROR",
}

# Registers that a write changes, with the reset value
RW_RESET = {
    NUM_STA:        0,
    TICK_DIV:       480,
    DEFRAG_TIMEOUT: 10000,
    IRQ_ENABLE:     0,
    CMD_ARG:        0,
    CNT_SEL:        0,
}

READ_ONLY = (VERSION, STATUS, TIME, SLOTS_USED, PAGES_USED, INVALID_COUNT, BAR_IGNORED_COUNT,
             *CNT_ADDRESSES)


def is_reo(address):
    return REO_TIMEOUT <= address < REO_TIMEOUT + 32 and address % 4 == 0


def is_sta_en(address):
    return STA_EN <= address < STA_EN + 128 and address % 4 == 0


def listed(address):
    return address in NAMES or is_reo(address) or is_sta_en(address)


def name(address):
    if is_reo(address):
        return f"REO_TIMEOUT[{(address - REO_TIMEOUT) // 4}]"
    if is_sta_en(address):
        return f"STA_EN[{(address - STA_EN) // 4}]"
    return NAMES.get(address, f"{address:#05x}")


def cmd_arg(sta, tid=0, win=0, ssn=0):
    return (sta & 0x3FF) | (tid & 7) << 12 | (win & 3) << 16 | (ssn & 0xFFF) << 20


def cnt_sel(sta, tidx):
    return (sta & 0x3FF) | (tidx & 0xF) << 16
