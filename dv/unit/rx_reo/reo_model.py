# ============================================================================
# reo_model.py  Reference model of the reorder session rules
# ============================================================================

SN_MOD = 4096
SN_HALF = 2048
WIN_SIZES = (64, 256, 512, 1024)

DELIVERED = 0
DUPLICATE = 1
OLD = 2
NO_SPACE = 3
FLUSHED = 5
INVALID = 6


def dist(a, b):
    """Distance from a to b modulo the sequence space."""
    return (b - a) % SN_MOD


class Session:
    def __init__(self):
        self.agr = False
        self.win = 64
        self.start = 0
        self.expect = 0
        self.held = {}  # sequence number -> frame id
        self.times = {}  # sequence number -> time held


class ReoModel:
    """Outcomes of records, groups and commands in the order the pipeline
    processes them. Each session keeps the list of (frame id, status, skip)
    that leave under it; frames that leave outside any agreement are kept
    apart, because their order is free."""

    def __init__(self):
        self.sessions = {}
        self.out = {}
        self.loose = {}

    def session(self, sess):
        return self.sessions.setdefault(sess, Session())

    def _emit(self, sess, frame, status, skip):
        self.out.setdefault(sess, []).append((frame, status, skip))

    def _deliver(self, sess, frame, seq, status=DELIVERED):
        state = self.sessions[sess]
        self._emit(sess, frame, status, dist(state.expect, seq))
        state.expect = (seq + 1) % SN_MOD

    def _release_run(self, sess, status=DELIVERED):
        state = self.sessions[sess]
        while state.start in state.held:
            seq = state.start
            self._deliver(sess, state.held.pop(seq), seq, status)
            state.times.pop(seq, None)
            state.start = (seq + 1) % SN_MOD

    def _move(self, sess, target, status=DELIVERED, run=True):
        """Release every held frame before target in sequence order, then the run."""
        state = self.sessions[sess]
        span = dist(state.start, target)
        for seq in sorted(state.held, key=lambda held: dist(state.start, held)):
            if dist(state.start, seq) < span:
                self._deliver(sess, state.held.pop(seq), seq, status)
                state.times.pop(seq, None)
        state.start = target
        if run:
            self._release_run(sess, status)

    # ------------------------------------------------------------------------
    # Records
    # ------------------------------------------------------------------------

    def frame(self, sess, frame, seq, qos=True, resv=True, passed=None, now=0):
        """An MPDU or a completed group. passed is the status of a pass record."""
        if passed is not None:
            self.loose[frame] = passed
            return
        state = self.session(sess)
        if not qos or not state.agr:
            self.loose[frame] = DELIVERED
            return
        offset = dist(state.start, seq)
        if offset >= SN_HALF:
            self._emit(sess, frame, OLD, 0)
        elif offset == 0:
            self._deliver(sess, frame, seq)
            state.start = (seq + 1) % SN_MOD
            self._release_run(sess)
        elif offset < state.win:
            if seq in state.held:
                self._emit(sess, frame, DUPLICATE, 0)
            elif not resv:
                self._emit(sess, frame, NO_SPACE, 0)
            else:
                state.held[seq] = frame
                state.times[seq] = now
        else:
            self._move(sess, (seq - state.win + 1) % SN_MOD)
            self.frame(sess, frame, seq, qos, resv, None, now)

    def bar(self, sess, seq):
        state = self.session(sess)
        offset = dist(state.start, seq)
        if state.agr and 0 < offset < SN_HALF:
            self._move(sess, seq)

    def add(self, sess, ssn, win_code):
        state = self.session(sess)
        state.agr = True
        state.win = WIN_SIZES[win_code]
        state.start = ssn
        state.expect = ssn
        state.held = {}
        state.times = {}

    def delete(self, sess, flushed=False):
        state = self.session(sess)
        if not state.agr:
            return
        status = FLUSHED if flushed else DELIVERED
        self._move(sess, (state.start + state.win) % SN_MOD, status, run=False)
        state.agr = False

    def station_delete(self, sta, tids=8):
        for tid in range(tids):
            self.delete(sta * tids + tid, flushed=True)

    # ------------------------------------------------------------------------
    # Timeout
    # ------------------------------------------------------------------------

    def first_held(self, sess):
        state = self.session(sess)
        if not state.held:
            return None
        return min(state.held, key=lambda held: dist(state.start, held))

    def expire(self, sess, now, timeout):
        """Skip to the first held frame while it has waited the timeout."""
        fired = 0
        while True:
            first = self.first_held(sess)
            if first is None or timeout == 0:
                return fired
            if (now - self.sessions[sess].times[first]) % 65536 < timeout:
                return fired
            self._move(sess, first)
            fired += 1
