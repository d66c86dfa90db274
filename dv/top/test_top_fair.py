# ============================================================================
# test_top_fair.py  Airtime shares at deployment frame lengths, short
# ============================================================================

import json
import os

import cocotb
from cocotb.triggers import RisingEdge

from model.records import BE, mpdu_cost
from tb.env import start_env
from tb.service import Feeder, station
from tb.traffic import restore_rates, share_errors

# One testlist entry per group selects its test with +fair=<group>
SELECTED = cocotb.plusargs.get("fair")

QUANTUM    = 16000
TXOP       = 64000
OVERHEAD   = 640
BATCHES    = 600
WARMUP     = 60
ERROR      = 0.03
JITTER     = 0.05
LOSS       = 0.05
COMPLETION = (10, 60)  # cycles from the last beat to the completion
PACE       = 16        # estimate units per cycle on air, so one cycle per microsecond
FEED_WAIT  = 100       # cycles between top-ups, as in the deployment target

# Station: weight, rate code, MPDU length, taken from the deployment target
PLAN = {
    1: (1, 82, 1538),
    2: (1, 9, 100),
    3: (3, 4, 100),
    4: (1, 132, 1538),
    5: (1, 2321, 1538),
    6: (4, 65535, 11454),
    7: (2, 1979, 1538),
    8: (1, 65535, 11454),
}

ST_OUT, ST_TAKEN    = 0, 1
JOB_CLOSE, JOB_CORR = 1, 2
DEF_W               = 32
SUM_W               = 34
SUM_LSB             = 7    # sum field of the stage 5 sums, above four flags and three matches
FRAC                = 256


def fair_test(group):
    return cocotb.test(skip=SELECTED not in (None, group))


def signed(value, width=DEF_W):
    return value - (1 << width) if value >> (width - 1) else value


def entry_fields(word):
    """State, credit round and deficit of a packed ring entry."""
    return word >> 53 & 3, word >> 33 & 0xFFFFF, signed(word & 0xFFFFFFFF)


# ============================================================================
# Ring rule check
# ============================================================================

class RingCheck:
    """Replays the placement rule on every update of ring (0, BE).

    Each job at the decision stage is checked against the rule for the entry
    it read, with the close or correction sum taken from the ring before its
    bound is applied. Credits, charges, corrections, lost deficits and
    amounts cut by the bound are counted per station and per round, in
    deficit units with the fraction bits.
    """

    def __init__(self, dut, credits, txop):
        # Generate scopes are looked up by name, which both simulators resolve
        radio = dut.u_dut.u_atf._id("g_radio[0]", extended=False)
        self.ring = radio._id(f"g_ac[{BE}]", extended=False).u_ring
        self.clk = dut.clk
        self.credits = credits
        self.txop = txop
        self.departures = []
        self.rounds = 0
        self.counting = False
        self.totals = {sta: self.blank() for sta in credits}
        self.per_round = {}
        self.last_round = None

    def start_counting(self):
        self.counting = True
        for sta in self.totals:
            self.totals[sta] = self.blank()
        self.rounds = 0

    @staticmethod
    def blank():
        return dict(credits=0, charged=0, corrected=0, lost=0, saturated=0)

    def count(self, sta, key, value, number):
        if not self.counting:
            return
        self.totals[sta][key] += value
        cell = self.per_round.setdefault(number, {}).setdefault(sta, self.blank())
        cell[key] += value

    def expect(self, sta, kind, special, old, total, number, cur, serv, gone, taken):
        """State, round (None when only below the current round) and deficit after a job."""
        state, credit_round, deficit = old
        credit = self.credits[sta] * FRAC
        bound = credit + self.txop * FRAC
        closing = special and kind == JOB_CLOSE and state == ST_TAKEN
        clamped = min(max(total, -bound), bound)
        if special and clamped != total:
            self.count(sta, "saturated", total - clamped, number)

        # Correction, or a close for a station no longer taken
        if special and not closing:
            if kind == JOB_CORR:
                self.count(sta, "corrected", total - deficit, number)
            return state, credit_round, clamped
        if taken and not closing:
            return old

        if closing:
            self.count(sta, "charged", deficit - total, number)
            state, deficit = ST_OUT, clamped

        # Linked stations stay, or leave when no longer servable
        if state >= 2:
            if serv:
                return old
            if gone and deficit > 0:
                self.count(sta, "lost", deficit, number)
            return ST_OUT, credit_round, 0 if gone and deficit >= 0 else deficit

        if not serv:
            if gone and deficit > 0:
                self.count(sta, "lost", deficit, number)
            kept = credit_round if credit_round in (number, number + 1) else None
            return ST_OUT, kept, 0 if gone and deficit >= 0 else deficit

        # Placement
        current, following = 2 + cur, 3 - cur
        if credit_round == number + 1:
            return following, credit_round, deficit
        if credit_round == number:
            if deficit > 0:
                return current, credit_round, deficit
            self.count(sta, "credits", 1, number)
            return following, number + 1, deficit + credit
        deficit = min(max(deficit, -bound) + credit, bound)
        self.count(sta, "credits", 1, number)
        if deficit > 0:
            return current, number, deficit
        self.count(sta, "credits", 1, number)
        return following, number + 1, deficit + credit

    async def run(self):
        ring = self.ring
        while True:
            await RisingEdge(self.clk)
            number = int(ring.round_r.value)
            if self.last_round is not None and number != self.last_round and self.counting:
                self.rounds += 1
            self.last_round = number
            if not int(ring.valid5_r.value):
                continue
            sta = int(ring.sta5_r.value)
            if sta not in self.credits:
                continue
            kind = int(ring.kind5_r.value)
            special = int(ring.special5_r.value)
            old = entry_fields(int(ring.entry5_r.value))
            new = entry_fields(int(ring.new_entry.value))
            total = signed(int(ring.sums5_r.value) >> SUM_LSB & ((1 << SUM_W) - 1), SUM_W)
            expected = self.expect(sta, kind, special, old, total,
                                   number, int(ring.cur_r.value), int(ring.i_serv.value),
                                   int(ring.gone5_r.value), int(ring.taken.value))
            if self.counting:
                cell = self.per_round.setdefault(number, {}).setdefault(sta, self.blank())
                cell["deficit"] = new[2]
            matches = expected[0] == new[0] and expected[2] == new[2] and (
                new[1] == expected[1] if expected[1] is not None else new[1] < number)
            if not matches and len(self.departures) < 8:
                self.departures.append(
                    f"round {number} station {sta} job {kind}: entry (state, round, deficit)"
                    f" {old} became {new}, the rule gives {expected}")


# ============================================================================
# Deployment lengths, eight stations
# ============================================================================

async def complete_later(env, radio, batch):
    await env.cycles(env.rng.randint(*COMPLETION))
    radio.complete(batch)


async def paced(env, radio, state):
    """Requests one after another, each held back by the estimate of the batch before it."""
    while state["running"]:
        _, _, batch = await radio.request(BE, TXOP)
        if batch is None:
            await env.cycles(32)
            continue
        await env.cycles(max(1, int(batch.estimate() / PACE)))
        radio.pending += 1
        radio.outstanding.append(batch)
        cocotb.start_soon(complete_later(env, radio, batch))


async def deployment_shares(dut, name, pace):
    env = await start_env(dut, watchdog_cycles=3000000)
    await env.set_num_sta(16)
    await env.set_overhead(0, OVERHEAD)
    await env.configure_ac(BE, txop=TXOP, quantum=QUANTUM)
    weights, depth = {}, {}
    for sta, (weight, code, length) in PLAN.items():
        weights[sta] = weight
        credit_bytes = (weight * QUANTUM - OVERHEAD) * code / 512
        depth[sta] = min(1100, int(credit_bytes / mpdu_cost(length)) + 4)
        await env.configure_station(sta, station(weight=weight, max_bytes=(1 << 24) - 1,
                                                 max_mpdus=1024))
        await env.set_rate(0, sta, code)
    await env.rate_source.wait()
    await env.cycles(80)

    # Queues filled before the radio starts
    levels = {(sta, tid): depth[sta] for sta in PLAN for tid in (0, 3)}
    feeder = Feeder(env, levels, length=lambda key: PLAN[key[0]][2], period=FEED_WAIT).start()
    await env.cycles(10)
    await env.ingress_idle()
    await env.cycles(200)

    check = RingCheck(dut, {sta: weight * QUANTUM for sta, weight in weights.items()}, TXOP)
    checking = cocotb.start_soon(check.run())
    radio = env.radios[0]
    radio.configure(acs=(BE,), txop=(TXOP, TXOP), gap=(0, 0), loss=LOSS, delay=COMPLETION,
                    jitter=JITTER)
    state = dict(running=True)
    if pace:
        requests = cocotb.start_soon(paced(env, radio, state))
    else:
        radio.start()
    while len(radio.batches) < WARMUP:
        await env.wait_cycles(200)
    check.start_counting()
    while len(radio.batches) < WARMUP + BATCHES:
        await env.wait_cycles(2000)
    state["running"] = False
    radio.running = False
    if pace:
        await requests
    checking.cancel()
    measured = radio.batches[WARMUP:WARMUP + BATCHES]
    feeder.stop()
    await radio.stop()

    # Shares and the ring's own ledger
    errors = share_errors(measured, weights)
    rows = []
    for sta, (weight, code, length) in PLAN.items():
        count = sum(1 for batch in measured if batch.sta == sta)
        total = check.totals[sta]
        rows.append((f"station {sta} weight {weight} code {code:5d} length {length:5d}",
                     f"{count:3d} batches, share error {errors[sta]:+7.2%}, credits"
                     f" {total['credits']:3d} in {check.rounds} rounds, lost"
                     f" {total['lost'] / FRAC / (weight * QUANTUM):5.1f} credits, cut by the"
                     f" bound {total['saturated'] / FRAC:.0f}"))
    rows.append(("ring rule departures", len(check.departures)))
    env.report(name, rows)
    results = os.environ.get("COCOTB_RESULTS_FILE")
    if results:
        with open(os.path.join(os.path.dirname(results), "fair_rounds.json"), "w") as handle:
            json.dump({"totals": check.totals, "rounds": check.per_round,
                       "departures": check.departures}, handle)

    await restore_rates(env, list(PLAN), code=65535)
    radio.start()
    await env.drain(limit=2000000)
    assert not check.departures, "; ".join(check.departures)
    worst = max(errors, key=lambda sta: abs(errors[sta]))
    assert abs(errors[worst]) <= ERROR, f"station {worst} share off by {errors[worst]:+.2%}"
    return check


@fair_test("burst")
async def deployment_burst(dut):
    """Deployment lengths with the target's feed and requests back to back.

    Stations, weights, codes and lengths are eight of the deployment target,
    with its QUANTUM, TXOP_LIMIT, OVERHEAD, jitter, loss, queue depths and
    top-up. The radio asks again as soon as a batch is through, so a batch
    of one slow MPDU lasts a few tens of cycles while a fast station's batch
    of hundreds of MPDUs still waits for its completion and its top-up. Every
    ring update is checked against the placement rule, and the shares are
    judged over 600 batches.
    """
    await deployment_shares(dut, "deployment lengths, requests back to back", pace=False)


@fair_test("paced")
async def deployment_paced(dut):
    """The same stations, with each request held back by the last batch's airtime.

    The radio spends one cycle per microsecond of the estimate before it asks
    again, so every queue is topped up and every completion is back within a
    round, and each station is credited once per round.
    """
    check = await deployment_shares(dut, "deployment lengths, requests paced by airtime",
                                    pace=True)
    short = {sta: total["credits"] for sta, total in check.totals.items()
             if abs(total["credits"] - check.rounds) > 1}
    assert not short, f"stations credited other than once per round over {check.rounds}: {short}"
