# ============================================================================
# test_top_review.py  Directed tests of the design review findings
# ============================================================================

from collections import Counter

import cocotb

from model.aud_model import StationConfig
from model.records import (BE, DISABLED, NO_STATION, STATUS_NAME, TXOP_SHORT, VI,
                           ba_header_word)
from tb.env import start_env
from tb.service import reason
from tb.traffic import host_traffic, setup_stations


ALL_ONES = (1 << 64) - 1
RATE = 50000


def station(**values):
    base = dict(enable=True, radios=0b001, weight=1, max_bytes=1 << 20, max_mpdus=64,
                win=(1,) * 8)
    base.update(values)
    return StationConfig(**base)


@cocotb.test()
async def dr07_cut_in_retries(dut):
    """A batch cut by the MPDU limit inside the retries, then loss again."""
    env = await start_env(dut, watchdog_cycles=200000)
    cfg = await env.configure_station(2, station(max_mpdus=16))
    await env.set_rates(2, RATE)
    for _ in range(30):
        env.send(2, 0, 400)
    await env.ingress_idle()
    await env.cycles(40)
    radio = env.radios[0]
    _, _, first = await radio.request_batch(BE, 60000)
    radio.complete(first, lost=set(first.sns))
    await env.configure_station(2, cfg.__class__(**{**cfg.__dict__, "max_mpdus": 5}))
    await env.cycles(200)

    _, _, cut = await radio.request_batch(BE, 60000)
    assert cut.sns == first.sns[:5], f"cut batch sent {cut.sns}, retries were {first.sns}"
    radio.complete(cut, lost={cut.sns[1], cut.sns[4]})
    await env.cycles(200)
    _, _, following = await radio.request_batch(BE, 60000)
    expected = sorted([cut.sns[1], cut.sns[4]] + first.sns[5:])[:5]
    assert following.sns == expected, f"after the cut {following.sns}, expected {expected}"
    radio.complete(following, lost={following.sns[0]})
    radio.configure(acs=(BE,), txop=(60000, 60000), loss=0.3)
    radio.start()
    await env.drain(limit=100000)
    await env.check_quiescent()


@cocotb.test()
async def dr08_expiry_in_flight(dut):
    """Frames expire between build and completion, with a lifetime change in between."""
    env = await start_env(dut, watchdog_cycles=300000)
    await env.set_tick_div(1)
    await env.configure_ac(BE, lifetime=0)
    await env.configure_station(4, station(max_mpdus=20))
    await env.set_rates(4, RATE)
    for _ in range(40):
        env.send(4, 0, 600)
    await env.ingress_idle()
    await env.cycles(40)
    radio = env.radios[0]
    _, _, batch = await radio.request_batch(BE, 60000)
    await env.configure_ac(BE, lifetime=2)
    await env.wait_cycles(4 * 1024)
    radio.complete(batch, lost=set(batch.sns[::3]))
    await env.wait_cycles(3 * 1024)
    await env.configure_ac(BE, lifetime=0)
    for _ in range(5):
        env.send(4, 0, 600)
    radio.configure(acs=(BE,), txop=(60000, 60000), loss=0.1)
    radio.start()
    await env.drain(limit=200000)
    await env.check_quiescent()
    env.log.info("dr08: %s", env.stats())


@cocotb.test()
async def dr09_empty_reasons(dut):
    """Every empty-batch reason, each followed by a normal batch for the same station."""
    env = await start_env(dut, watchdog_cycles=300000, enable=False)
    await env.set_tick_div(1)
    await env.configure_station(6, station(max_mpdus=4))
    await env.set_rates(6, RATE)
    radio = env.radios[0]
    seen = []

    async def normal():
        await env.cycles(40)
        _, beats, batch = await radio.request_batch(BE, 60000)
        assert batch is not None and batch.sta == 6, \
            f"no normal batch after an empty one, reason {reason(beats)}"
        radio.complete(batch, lost=set())
        await env.cycles(100)

    # DISABLED
    env.send(6, 0, 100)
    await env.ingress_idle()
    _, beats, _ = await radio.request(BE, 60000)
    assert reason(beats) == DISABLED
    seen.append(DISABLED)
    await env.enable(True)
    await normal()

    # NO_STATION
    _, beats, _ = await radio.request(BE, 60000)
    assert reason(beats) == NO_STATION
    seen.append(NO_STATION)
    env.send(6, 0, 100)
    await env.ingress_idle()
    await normal()

    # TXOP_SHORT
    env.send(6, 0, 11454)
    await env.ingress_idle()
    await env.cycles(40)
    _, beats, _ = await radio.request_batch(BE, 700)
    assert reason(beats) == TXOP_SHORT, f"reason {reason(beats)} for a frame over B1"
    seen.append(TXOP_SHORT)
    await normal()

    # Four frames aged past a lifetime of one unit leave the ring, so a lane never meets them
    await env.configure_ac(BE, lifetime=1)
    aged = [env.send(6, 0, 100) for _ in range(4)]
    await env.ingress_idle()
    await env.wait_cycles(2 * 1024 + 100)
    _, beats, _ = await radio.request_batch(BE, 60000, bound=0)
    assert reason(beats) == NO_STATION, f"reason {reason(beats)} for a queue of expired frames"
    seen.append(reason(beats))

    # Frames the sweep has not yet released are no longer expired once LIFETIME is 0, so
    # they may fill the next batch and leave the new frame for the drain.
    await env.configure_ac(BE, lifetime=0)
    env.send(6, 0, 100)
    await env.ingress_idle()
    await normal()

    env.report("empty-batch reasons seen", [(str(code), "yes") for code in seen])
    radio.configure(acs=(BE,), txop=(60000, 60000), loss=0.0, ssn_shift=0.0)
    radio.start()
    await env.drain(limit=20000)
    statuses = Counter(STATUS_NAME[env.model.frames[desc.cookie].status] for desc in aged)
    env.report("aged frames after the LIFETIME clear", sorted(statuses.items()))
    await env.check_quiescent()


async def drained(env, radio, name, limit=2000):
    """Wait for a completion to be taken, failing early instead of at the watchdog."""
    start = env.cycle
    while not radio.ba.idle():
        if env.cycle - start > limit:
            raise AssertionError(f"completion '{name}' not drained by radio port"
                                 f" {radio.index} within {limit} cycles")
        await env.cycles(4)


@cocotb.test()
async def dr13_bad_completions(dut):
    """Stale, duplicated, wrong-tag and malformed completions change nothing."""
    env = await start_env(dut, watchdog_cycles=200000)
    await env.configure_station(8, station(radios=0b010, max_mpdus=8))
    await env.set_rates(8, RATE)
    for _ in range(20):
        env.send(8, 0, 300)
    await env.ingress_idle()
    await env.cycles(40)
    radio = env.radios[1]
    _, _, batch = await radio.request_batch(BE, 60000)
    measured = radio.measured(batch)
    first = batch.sns[0]

    # Wrong tag, wrong beat count, another TID, a station with nothing in flight
    bad = {
        "wrong tag":          [ba_header_word(8, 0, first, 1, (batch.tag + 1) % 256, measured),
                               ALL_ONES],
        "other TID":          [ba_header_word(8, 3, first, 1, batch.tag, measured), ALL_ONES],
        "nothing in flight":  [ba_header_word(9, 0, 0, 1, batch.tag, measured), ALL_ONES],
        "one beat long":      [ba_header_word(8, 0, first, 0, batch.tag, measured), 0],
        "one beat short":     [ba_header_word(8, 0, first, 2, batch.tag, measured), ALL_ONES],
    }
    for name, words in bad.items():
        radio.send_raw(words)
        await drained(env, radio, name)
    await env.cycles(200)
    assert env.model.queue(8, 0).inflight is batch
    await env.check_irq()

    # Start past the batch: protocol error, processed as no bitmap
    last = batch.sns[-1]
    radio.complete(batch, ssn=(last + 5) % 4096, beats=1)
    await drained(env, radio, "start past the batch")
    await env.cycles(200)
    await env.check_irq()

    # A duplicate of the processed completion is stale
    radio.stale(batch)
    await drained(env, radio, "stale duplicate")
    await env.cycles(200)
    await env.check_irq()

    _, _, again = await radio.request_batch(BE, 60000)
    assert again.sns == batch.sns, f"retries {again.sns}, expected {batch.sns}"
    radio.complete(again, lost=set())
    radio.stale(again)
    radio.configure(acs=(BE,), txop=(60000, 60000), loss=0.1)
    radio.start()
    await env.drain(limit=100000)
    await env.check_quiescent()


@cocotb.test()
async def dr11_no_pinned_blocks(dut):
    """After lossy traffic on many queues drains, FREE_BLOCKS is back to 16,384."""
    env = await start_env(dut, watchdog_cycles=300000)
    stations = list(range(40, 72))
    await setup_stations(env, stations, rates=(2000, 20000))
    env.backpressure(egress=0.2, mpdu=0.2)
    await env.start_radios(acs=(0, 1, 2, 3), txop=(5000, 40000), loss=0.2, delay=(10, 200))
    await host_traffic(env, stations, 2500, lengths=(1, 1500))
    await env.drain(limit=200000)
    free = await env.free_blocks()
    env.report("blocks after drain", [("FREE_BLOCKS", free), ("pinned", 16384 - free)])
    await env.check_quiescent()


@cocotb.test()
async def dr12_mask_change(dut):
    """A radio mask change with a backlog moves the traffic to the new radio."""
    env = await start_env(dut, watchdog_cycles=200000)
    cfg = await env.configure_station(30, station(radios=0b001, max_mpdus=8))
    await env.set_rates(30, RATE)
    for _ in range(40):
        env.send(30, 4, 800)
    await env.ingress_idle()
    await env.cycles(40)
    _, beats, late = await env.radios[2].request(VI, 40000)
    assert late is None, "station scheduled on a radio outside its mask"

    await env.configure_station(30, cfg.__class__(**{**cfg.__dict__, "radios": 0b100}))
    await env.cycles(40)
    _, beats, batch = await env.radios[2].request_batch(VI, 40000)
    assert batch is not None and batch.sta == 30, "backlog not offered on the added radio"
    env.radios[2].complete(batch, lost={batch.sns[0]})
    _, beats, late = await env.radios[0].request(VI, 40000)
    assert late is None, "station still scheduled on the removed radio"

    await env.configure_station(30, cfg.__class__(**{**cfg.__dict__, "radios": 0b010}))
    await env.cycles(40)
    env.radios[1].configure(acs=(VI,), txop=(40000, 40000), loss=0.1)
    env.radios[1].start()
    await env.drain(limit=100000)
    await env.check_quiescent()
    used = {batch.radio for batch in env.model.batches}
    assert used == {1, 2}, f"batches on radios {used}"

