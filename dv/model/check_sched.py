#!/usr/bin/env python3
# ============================================================================
# check_sched.py  Standalone check of the deficit ledger and reference ring
# ============================================================================

import argparse
import random
import sys
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.records import mpdu_cost  # noqa: E402
from model.sched import Ledger, RingReference, b2_bracket  # noqa: E402

QUANTUMS = [1500, 3000, 4000, 8000, 16000]
CODES    = [4, 100, 500, 2000, 8000, 30000, 65535]
LENGTHS  = [100, 600, 1538, 11454]
LIMITS   = [16, 64, 1024]
TXOP     = 64000
OVERHEAD = 640
JITTER   = 0.05


def ring(rng, stations):
    """A ring of stations that keep the fairness rule."""
    quantum = rng.choice(QUANTUMS)
    reference = RingReference(quantum, TXOP, OVERHEAD)
    sta = 0
    while sta < stations:
        weight, code, length = rng.randint(1, 4), rng.choice(CODES), rng.choice(LENGTHS)
        if OVERHEAD + Fraction(512 * mpdu_cost(length), code) > weight * quantum:
            continue
        reference.join(sta, weight, code, length, rng.choice(LIMITS))
        sta += 1
    return reference


def ledger_run(seed, batches, apply_after=4):
    """Feed the ledger from the reference ring, with corrections applied late and out of order.

    Returns the ledger's complaints, which must be none.
    """
    rng = random.Random(seed)
    reference = ring(rng, rng.randint(2, 8))
    complaints = []
    ledger = Ledger(complaints.append, apply_slack=apply_after)
    ledger.strict = True
    pending = []
    credited = {}
    for step in range(batches):
        for item in list(pending):
            sta, delta, sent = item
            if rng.random() < 0.5 or sent < step - apply_after + 1:
                entry = reference.stations[sta]
                cap = reference.cap(sta)
                entry["deficit"] = max(-cap, min(cap, entry["deficit"] + delta))
                pending.remove(item)
        sta = reference.take()
        entry = reference.stations[sta]
        credit, cap = entry["weight"] * reference.quantum, reference.cap(sta)
        costs, estimate = reference.batch(sta)
        following = entry["cost"] if len(costs) < entry["max_mpdus"] else None
        low, high = b2_bracket(costs, following, [OVERHEAD], [entry["code"]])
        ledger.take(0, 1, sta, low, high, credit, cap, step, f"step {step}")
        credited[sta] = entry["credits"]
        ledger.charge(0, 1, sta, estimate, cap, step)
        reference.close(sta, estimate)
        measured = int(estimate * (1 + rng.uniform(-JITTER, JITTER)))
        pending.append((sta, estimate - measured, step))
        ledger.correct(0, 1, sta, estimate, measured, cap, step)

    # The placement after a station's last take is credited out of the ledger's sight
    for sta, count in credited.items():
        low, high = ledger.credits(0, 1, sta)
        if not low <= count <= high:
            complaints.append(f"seed {seed}: station {sta} credited {count} times by its last"
                              f" take, ledger says {low} to {high}")
    return complaints


def shares_run(seed, batches, swap_while_taken):
    rng = random.Random(seed)
    reference = ring(rng, 8)
    reference.run(batches, swap_while_taken)
    return max(abs(error) for error in reference.shares().values())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=30)
    parser.add_argument("--batches", type=int, default=3000)
    args = parser.parse_args()

    complaints = []
    for seed in range(args.seeds):
        complaints += ledger_run(seed, args.batches)
    print(f"ledger: {len(complaints)} complaints over {args.seeds} rings")
    for line in complaints[:5]:
        print(f"  {line}")

    for swap_while_taken in (False, True):
        worst = [shares_run(seed, args.batches, swap_while_taken) for seed in range(args.seeds)]
        rule = "swap while a station is taken" if swap_while_taken else "swap after the close"
        print(f"shares, {rule}: worst error {max(worst):.1%}, median"
              f" {sorted(worst)[len(worst) // 2]:.1%}")
    return 1 if complaints else 0


if __name__ == "__main__":
    sys.exit(main())
