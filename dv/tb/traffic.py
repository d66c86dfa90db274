# ============================================================================
# traffic.py  Station set-up and random host traffic
# ============================================================================

from collections import Counter

from cocotb.triggers import Timer

from model.aud_model import StationConfig
from model.records import CLASS_RSVD, DATA, EAPOL, MGMT, MPDU_LEN_MAX, N_RADIO

from .env import CLOCK_NS


async def setup_stations(env, stations, radios=None, weights=(1, 4), max_bytes=(20000, 400000),
                         max_mpdus=(8, 64), windows=(0, 1, 2), rates=(40, 8000)):
    """Enable stations with random limits and per-radio rates."""
    rng = env.rng
    configs = {}
    for sta in stations:
        mask = radios if radios is not None else rng.randint(1, (1 << N_RADIO) - 1)
        cfg = StationConfig(
            enable=True, radios=mask, weight=rng.randint(*weights),
            max_bytes=rng.randint(*max_bytes), max_mpdus=rng.randint(*max_mpdus),
            win=tuple(rng.choice(windows) for _ in range(8)))
        configs[sta] = await env.configure_station(sta, cfg)
        for radio in range(N_RADIO):
            if mask >> radio & 1:
                await env.set_rate(radio, sta, rng.randint(*rates))
    await env.cycles(80)
    return configs


def random_descriptor(env, stations, invalid=0.0, lossless=0.05, lengths=(1, 3000)):
    rng = env.rng
    sta = rng.choice(stations)
    tid = rng.randrange(8)
    length = rng.randint(*lengths)
    cls = DATA
    if rng.random() < lossless:
        cls = rng.choice((MGMT, EAPOL))
    if rng.random() < invalid:
        kind = rng.randrange(5)
        if kind == 0:
            cls = CLASS_RSVD
        elif kind == 1:
            length = 0
        elif kind == 2:
            length = rng.randint(MPDU_LEN_MAX + 1, (1 << 14) - 1)
        elif kind == 3 or env.model.num_sta.now == 1024:
            sta = rng.choice([other for other in range(1024) if other not in stations][:64])
        else:
            sta = rng.randint(env.model.num_sta.now, 1023)
    return env.descriptor(sta, tid, length, cls)


async def host_traffic(env, stations, count, burst=(1, 32), pause=(0, 200), **options):
    """Send descriptors in random bursts with random pauses."""
    rng = env.rng
    sent = 0
    while sent < count:
        size = min(count - sent, rng.randint(*burst))
        for _ in range(size):
            desc = random_descriptor(env, stations, **options)
            env.send_word(desc.word())
        sent += size
        await Timer(CLOCK_NS * (rng.randint(*pause) + 1), unit="ns")
    await env.ingress_idle()


async def rate_traffic(env, stations, count, pause=(50, 400), invalid=0.05):
    rng = env.rng
    for _ in range(count):
        sta = rng.choice(stations)
        radio = rng.randrange(N_RADIO)
        code = rng.randint(4, 65535)
        if rng.random() < invalid:
            code = rng.randrange(4)
        await env.set_rate(radio, sta, code)
        await Timer(CLOCK_NS * rng.randint(*pause), unit="ns")


async def restore_rates(env, stations, code=2000):
    """Set a rate that lets every frame leave, before a drain."""
    for sta in stations:
        for radio in range(N_RADIO):
            await env.set_rate(radio, sta, code)
    await env.rate_source.wait()
    await env.cycles(80)


def share_errors(batches, weights):
    """Airtime share of each station relative to its weighted share, minus one."""
    airtime = Counter()
    for batch in batches:
        airtime[batch.sta] += batch.measured
    total = sum(airtime.values())
    weight_sum = sum(weights.values())
    return {sta: airtime[sta] / total / (weights[sta] / weight_sum) - 1 for sta in weights}
