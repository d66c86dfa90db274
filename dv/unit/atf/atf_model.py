# ============================================================================
# atf_model.py  Scheduler reference model and record packing
# ============================================================================

N_RADIO = 3
N_AC = 4
N_TID = 8
N_STA = 1024
STA_W = 10
TID_W = 3
DEF_W = 32
US_W = 32
AIR_FRAC = 8
US_MOD = 1 << US_W

CAND_W = STA_W + TID_W + DEF_W
AC_CFG_W = 18 + 16 + 15 + 4 + 4
UPD_W = 2 + 2 + STA_W + DEF_W

STA_FIELDS = [("enable", 1), ("radios", 3), ("sleep", 1), ("weight", 4), ("max_bytes", 24),
              ("max_mpdus", 11), ("win", 16), ("twt_start", 32), ("twt_duration", 32),
              ("twt_interval", 32)]
STA_CFG_W = sum(width for _, width in STA_FIELDS)

# 802.1D user priority to AC, and the two TIDs of each AC
TID_AC = [1, 0, 0, 1, 2, 2, 3, 3]
AC_TIDS = [(1, 2), (0, 3), (4, 5), (6, 7)]


def pack(values, fields):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def pack_sta_wr(sta, cfg):
    return (sta << STA_CFG_W) | pack(cfg, STA_FIELDS)


def pack_ac_cfg(acs):
    word = 0
    for ac, cfg in enumerate(acs):
        value = pack(cfg, [("txop_limit", 18), ("quantum", 16), ("lifetime", 15),
                           ("retry_limit", 4), ("alpha", 4)])
        word |= value << (ac * AC_CFG_W)
    return word


def pack_upd(radio, ac, sta, delta):
    return (radio << (2 + STA_W + DEF_W)) | (ac << (STA_W + DEF_W)) | (sta << DEF_W) | \
        (delta & ((1 << DEF_W) - 1))


def queue(sta, tid):
    return (sta << TID_W) | tid


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def field(bits, index, width):
    """Field `index` of a packed array given as a bit string, None if unknown."""
    end = len(bits) - index * width
    text = bits[end - width:end]
    if any(c not in "01" for c in text):
        return None
    return int(text, 2)


def unpack_cand(word):
    deficit = signed(word & ((1 << DEF_W) - 1), DEF_W)
    tid = (word >> DEF_W) & 7
    sta = word >> (DEF_W + TID_W)
    return sta, tid, deficit


class Station:
    def __init__(self):
        self.enable = 0
        self.radios = 0
        self.sleep = 0
        self.weight = 1
        self.twt_start = 0
        self.twt_duration = 0
        self.twt_interval = 0

    def cfg(self):
        return {"enable": self.enable, "radios": self.radios, "sleep": self.sleep,
                "weight": self.weight, "max_bytes": 65535, "max_mpdus": 64,
                "twt_start": self.twt_start, "twt_duration": self.twt_duration,
                "twt_interval": self.twt_interval}


class Model:
    """State of the stations as the scheduler's contract defines it."""

    def __init__(self, ac_cfg):
        self.ac_cfg = ac_cfg
        self.sta = [Station() for _ in range(N_STA)]
        self.backlog = [[0] * N_TID for _ in range(N_STA)]
        self.busy = [[0] * N_TID for _ in range(N_STA)]

    def commit(self, sta, cfg):
        entry = self.sta[sta]
        for name in ("enable", "radios", "sleep", "weight", "twt_start", "twt_duration",
                     "twt_interval"):
            setattr(entry, name, cfg.get(name, 0))

    def bound(self, sta, ac):
        cfg = self.ac_cfg[ac]
        return (self.sta[sta].weight * cfg["quantum"] + cfg["txop_limit"]) << AIR_FRAC

    def twt_start(self, sta, now):
        """Start of the current or next service period, advanced as the spec says."""
        entry = self.sta[sta]
        start = entry.twt_start
        if entry.twt_duration == 0 or entry.twt_interval == 0:
            return start
        diff = (now - start) % US_MOD
        if diff >= 1 << (US_W - 1) or diff < entry.twt_duration:
            return start
        periods = (diff - entry.twt_duration) // entry.twt_interval + 1
        return (start + periods * entry.twt_interval) % US_MOD

    def inside(self, sta, now):
        entry = self.sta[sta]
        if entry.twt_duration == 0:
            return True
        return (now - self.twt_start(sta, now)) % US_MOD < entry.twt_duration

    def tim(self, sta):
        entry = self.sta[sta]
        if entry.sleep and any(self.backlog[sta]):
            return entry.radios
        return 0

    def eligible(self, sta, radio, ac, now, tid=None):
        """Every rule but the deficit."""
        entry = self.sta[sta]
        if not entry.enable or not (entry.radios >> radio) & 1 or entry.sleep:
            return False
        if not self.inside(sta, now):
            return False
        tids = AC_TIDS[ac] if tid is None else (tid,)
        return any(self.backlog[sta][t] and not self.busy[sta][t] for t in tids)

    def check_candidate(self, radio, ac, sta, tid, deficit, recent_now):
        """Reasons why a presented candidate breaks the contract."""
        errors = []
        entry = self.sta[sta]
        if tid not in AC_TIDS[ac]:
            errors.append(f"TID {tid} not of AC {ac}")
        if not entry.enable:
            errors.append("disabled")
        if not (entry.radios >> radio) & 1:
            errors.append("radio not in mask")
        if entry.sleep:
            errors.append("asleep")
        if not self.backlog[sta][tid]:
            errors.append("TID not backlogged")
        if self.busy[sta][tid]:
            errors.append("TID busy")
        if not any(self.inside(sta, now) for now in recent_now):
            errors.append("outside its TWT service period")
        if deficit <= 0:
            errors.append(f"deficit {deficit} not positive")
        if abs(deficit) > self.bound(sta, ac):
            errors.append(f"deficit {deficit} beyond bound {self.bound(sta, ac)}")
        return errors
