# ============================================================================
# test_rx_random.py  Long random traffic in bursts, checked by the model
# ============================================================================

import os

import cocotb

from rx_model.records import LEN_MAX, NON_QOS, WIN_SIZE, sn_add
from rx_tb import regs
from rx_tb.env import RxEnv

TICK_DIV = 16
DEFRAG_TICKS = 40
BURST = 150
ENABLED = range(1, 21)


class Originator:
    """Sequence numbers of one sender, with losses, resends, repeats and jumps."""

    def __init__(self, env, sta, tid, radio, qos=1, code=None, ssn=0):
        self.env = env
        self.sta = sta
        self.tid = tid
        self.radio = radio
        self.qos = qos
        self.restart(code, ssn)

    def restart(self, code, ssn):
        self.code = code
        self.win = WIN_SIZE[code] if code is not None else 64
        self.next = ssn
        self.lost = []
        self.recent = []

    def mpdu(self, sn, **fields):
        return self.env.mpdu(self.sta, self.tid, sn, qos=self.qos, **fields)

    def records(self):
        rng = self.env.rng
        roll = rng.random()
        if roll < 0.12 and self.lost:
            return [self.mpdu(self.lost.pop(rng.randrange(len(self.lost))), retry=1)]
        if roll < 0.16 and self.recent:
            return [self.mpdu(rng.choice(self.recent), retry=1)]
        if roll < 0.18:
            return [self.mpdu(sn_add(self.next, -rng.randrange(self.win + 64, 2000)))]
        if roll < 0.20 and self.code is not None:
            self.next = sn_add(self.next, rng.randrange(self.win // 2, self.win + 200))
            self.lost = []
            return []
        if roll < 0.23 and self.code is not None:
            return [self.env.bar(self.sta, self.tid, sn_add(self.next, -rng.randrange(10)))]
        if roll < 0.28:
            return self.msdu(rng.randint(2, 4))
        sn = self.next
        self.next = sn_add(sn, 1)
        self.recent = (self.recent + [sn])[-8:]
        if rng.random() < 0.08:
            self.lost.append(sn)
            return []
        return [self.mpdu(sn)]

    def msdu(self, count):
        """Fragments of the next MSDU, sometimes one missing or one repeated."""
        rng = self.env.rng
        records = self.env.fragments(self.sta, self.tid, self.next, count, qos=self.qos)
        spoil = rng.random()
        if spoil < 0.15:
            del records[rng.randrange(1, count)]
        elif spoil < 0.3:
            records.insert(2, records[1].copy(retry=1, addr=self.env.new_addr()))
        elif spoil < 0.4:
            records.insert(1, records[0].copy(retry=1, addr=self.env.new_addr()))
        self.next = sn_add(self.next, 1)
        return records


def invalid(env):
    rng = env.rng
    choice = rng.randrange(4)
    if choice == 0:
        return env.mpdu(rng.choice([21, 22, 23, 30]), 0, 5)
    if choice == 1:
        return env.mpdu(1, 2, 5, length=rng.choice([0, LEN_MAX + 1]))
    if choice == 2:
        return env.mpdu(rng.choice(ENABLED), rng.randrange(8), 5, kind=rng.choice([2, 3]))
    return env.mpdu(2, 3, 5, mgmt=1)


async def feed(env, radio, records):
    for record in records:
        await env.send(radio, record)
        pause = env.rng.choice((0, 0, 0, 1, 2))
        if pause:
            await env.cycles(pause)


async def asker(env, originators, count):
    for _ in range(count):
        await env.cycles(env.rng.randrange(5, 30))
        who = env.rng.choice(originators)
        radio = who.radio if env.rng.random() < 0.8 else env.rng.randrange(3)
        await env.query(radio, who.sta, who.tid, env.rng.randrange(4))


async def settle(env, reo, limit=6000):
    """Wait until no timeout or expiry can race the next burst."""
    start = env.cycle
    while True:
        await env.wait_cycles(64)
        env.flush(env.cycle - 1)
        model = env.model
        waiting = [key for key, agr in model.agreements.items() if agr.held and reo[key[1]]]
        if not waiting and not model.contexts and not model.expected:
            model.barrier(env.cycle - 64)
            return
        if env.cycle - start > limit:
            raise AssertionError(f"still waiting on {waiting[:4]}, {len(model.contexts)}"
                                 f" contexts")


async def random_traffic(dut, bursts):
    env = RxEnv(dut, watchdog_cycles=60000 + bursts * 12000)
    env.latency_check = True
    await env.start()
    rng = env.rng
    reo = [rng.randint(30, 40) for _ in range(7)] + [0]
    await env.configure(num_sta=24, stations=ENABLED, tick_div=TICK_DIV, reo_timeout=reo,
                        defrag_timeout=DEFRAG_TICKS)

    agreed = []
    for index in range(12):
        sta, tid = 1 + index % 10, (index * 3) % 8
        code, ssn = rng.randrange(4), rng.randrange(4096)
        await env.agr_add(sta, tid, code, ssn)
        agreed.append(Originator(env, sta, tid, index % 3, code=code, ssn=ssn))
    plain = [Originator(env, 11 + index, index, index % 3, ssn=rng.randrange(4096))
             for index in range(6)]
    plain += [Originator(env, 17 + index, 0, index, qos=0, ssn=rng.randrange(4096))
              for index in range(3)]
    everyone = agreed + plain

    for burst in range(bursts):
        env.host_ready_prob = rng.choice((1.0, 1.0, 0.8, 0.5))
        lists = [[] for _ in range(3)]
        while sum(len(items) for items in lists) < BURST:
            if rng.random() < 0.02:
                lists[rng.randrange(3)].append(invalid(env))
                continue
            who = rng.choice(everyone)
            lists[who.radio] += who.records()
        tasks = [cocotb.start_soon(feed(env, radio, records))
                 for radio, records in enumerate(lists)]
        tasks.append(cocotb.start_soon(asker(env, everyone, 6)))
        if burst % 4 == 2:
            who = rng.choice(agreed)
            await env.agr_del(who.sta, who.tid)
            code, ssn = rng.randrange(4), rng.randrange(4096)
            await env.agr_add(who.sta, who.tid, code, ssn)
            who.restart(code, ssn)
        for task in tasks:
            await task
        env.host_ready_prob = 1.0
        await settle(env, reo)

        # Senders move to another radio between bursts
        if burst % 3 == 2:
            for who in rng.sample(everyone, 6):
                who.radio = rng.randrange(3)
            await env.radio_switch()
        if burst % 5 == 4:
            for who in agreed:
                if not reo[who.tid]:
                    await env.send(who.radio, env.bar(who.sta, who.tid, who.next))

    for who in agreed:
        await env.agr_del(who.sta, who.tid)
    await env.drain(20000)
    for who in everyone:
        await env.check_counters(who.sta, who.tid if who.qos else NON_QOS)
    await env.apb_read(regs.INVALID_COUNT)
    await env.apb_read(regs.BAR_IGNORED_COUNT)
    await env.check_irq()
    env.log.info("random traffic: %s", env.model.summary())

    frames = env.in_order_frames()
    if frames:
        closest = max(frames, key=lambda row: row[0] - row[1])
        latest = max(frames)
        env.log.info("in-order frames with the host ready: %d, closest to the bound %d cycles"
                     " with an allowance of %d (%s), latest %d cycles with an allowance of %d"
                     " (%s)", len(frames), closest[0], closest[1], env.results[closest[2]],
                     latest[0], latest[1], env.results[latest[2]])


@cocotb.test()
async def random_long(dut):
    """About 3,000 records in 20 bursts over 21 senders on three radios."""
    await random_traffic(dut, int(os.environ.get("RX_BURSTS", "20")))
