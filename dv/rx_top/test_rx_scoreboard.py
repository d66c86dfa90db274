# ============================================================================
# test_rx_scoreboard.py  Scoreboard contexts, their replacement and the answers
# ============================================================================

import cocotb

from rx_model.model import READ_BASE
from rx_model.records import ANS_NO_CONTEXT, ANS_OK, WIN_SIZE, sn_add
from rx_tb.env import RxEnv


async def start(dut):
    env = RxEnv(dut, watchdog_cycles=150000)
    await env.start()
    await env.configure(num_sta=64, stations=range(0, 64), reo_timeout=0)
    return env


@cocotb.test()
async def least_recently_used(dut):
    """64 contexts per radio, replaced in order of last use, also one whose answer waits."""
    env = await start(dut)
    sessions = [(sta, tid) for sta in range(0, 9) for tid in range(8)][:70]
    for sta, tid in sessions:
        await env.agr_add(sta, tid, 0, 0)

    # Fill radio 0, then use some contexts again in a known order
    for sta, tid in sessions[:64]:
        await env.send(0, env.mpdu(sta, tid, 0))
    touched = [sessions[5], sessions[0], sessions[9]]
    await env.send(0, env.mpdu(*touched[0], 1))
    await env.query(0, *touched[1], 0)
    await env.send(0, env.bar(*touched[2], 1))

    # Three new sessions replace the three least recently used
    for sta, tid in sessions[64:67]:
        await env.send(0, env.mpdu(sta, tid, 0))
    gone = [session for session in sessions[:64] if session not in touched][:3]
    for session in gone:
        answer = await env.query(0, *session, 0)
        assert answer.status == ANS_NO_CONTEXT, f"context of {session} kept"
    for session in touched + sessions[64:67]:
        answer = await env.query(0, *session, 0)
        assert answer.status == ANS_OK, f"context of {session} replaced"

    # A query protects its context only until the bitmap is read, so a context
    # whose answer is held back can still be replaced
    order = sorted(env.model.boards[0].contexts.items(), key=lambda item: item[1].last_use)
    waiting = order[0][0]
    others = [session for session, _ in order[1:]]
    env.answer_pause(0, True)
    pending = cocotb.start_soon(env.query(0, *waiting, 3))
    await env.cycles(READ_BASE + WIN_SIZE[3] // 64 + 20)
    for session in others:
        await env.send(0, env.mpdu(*session, 50))
    await env.send(0, env.mpdu(*sessions[67], 0))
    env.answer_pause(0, False)
    held_back = await pending
    assert held_back.status == ANS_OK, "answer held back lost its context"
    answer = await env.query(0, *waiting, 0)
    assert answer.status == ANS_NO_CONTEXT, "context kept after its bitmap was read"
    answer = await env.query(0, *others[0], 0)
    assert answer.status == ANS_OK, "context used after the query was replaced"

    # Other radios keep their own contexts
    answer = await env.query(1, *touched[0], 0)
    assert answer.status == ANS_NO_CONTEXT
    for sta, tid in sessions[:70]:
        await env.send(0, env.bar(sta, tid, 100))
    await env.drain(10000)


@cocotb.test()
async def answers(dut):
    """Bitmap sizes against window sizes, moves, old frames, answer timing and input pauses."""
    env = await start(dut)
    for code in range(4):
        await env.agr_add(10, code, code, 4000)

    for code, size in enumerate(WIN_SIZE):
        numbers = [sn_add(4000, offset) for offset in (0, 1, 3, size - 1, size // 2, 7)]
        for sn in numbers:
            await env.send(code % 3, env.mpdu(10, code, sn))
        for asked in range(4):
            answer = await env.query(code % 3, 10, code, asked)
            assert answer.status == ANS_OK
            width = min(size, WIN_SIZE[asked])
            assert answer.bitmap >> width == 0, "bits past the window or the bitmap size"

        # A move keeps the bits that stay in the window
        await env.send(code % 3, env.mpdu(10, code, sn_add(4000, size + 2)))
        answer = await env.query(code % 3, 10, code, code)
        assert answer.ssn == sn_add(4000, 3) and answer.bit(sn_add(4000, 3))
        assert not answer.bit(sn_add(4000, 2)), "bit of a missing frame set"

        # Old frames and repeated BlockAckReqs change nothing
        await env.send(code % 3, env.mpdu(10, code, sn_add(4000, 3 + 2049)))
        await env.send(code % 3, env.bar(10, code, sn_add(4000, 3)))
        again = await env.query(code % 3, 10, code, code)
        assert again.bitmap == answer.bitmap and again.ssn == answer.ssn

    # No context: SSN 0 and zeros of the size asked
    for asked in range(4):
        answer = await env.query(2, 11, 0, asked)
        assert answer.status == ANS_NO_CONTEXT and answer.ssn == 0 and answer.bitmap == 0

    # Answers keep their pace while the host stalls and the inputs are busy
    env.host_stall(True)
    for radio in range(3):
        await env.agr_add(12, radio, 3, 0)
    busy = [cocotb.start_soon(env.send_all([(radio, env.mpdu(12, radio, 2 + index * 3))
                                            for index in range(200)]))
            for radio in range(3)]
    queries = [cocotb.start_soon(env.query(radio, 12, radio, 3)) for radio in range(3)]
    for task in queries:
        await task
    env.host_stall(False)
    for task in busy:
        await task

    # An agreement delete frees the contexts of every radio
    for code in range(4):
        await env.agr_del(10, code)
    for radio in range(3):
        await env.agr_del(12, radio)
    for radio in range(3):
        answer = await env.query(radio, 12, radio, 0)
        assert answer.status == ANS_NO_CONTEXT

    # A radio's input pauses only while its scoreboard reads a bitmap. The
    # releases of the deletes must have left first, because they would share
    # the delivery port with the stream and slow its input.
    await env.drain(20000)
    await env.agr_add(13, 0, 3, 0)
    first = len(env.taken)
    stream = cocotb.start_soon(env.send_all([(0, env.mpdu(13, 0, sn)) for sn in range(600)]))
    await env.cycles(20)
    windows = []
    for asked in range(4):
        answer = await env.query(0, 13, 0, asked)
        windows.append((answer.asked, asked))
        await env.cycles(env.rng.randrange(3, 12))
    await stream
    taken = sorted(cycle for cycle, radio in env.taken[first:] if radio == 0)
    assert windows[-1][0] < taken[-1], "queries ended after the stream"
    gaps = sorted(set(range(taken[0], taken[-1])) - set(taken))
    allowed = set()
    for cycle, asked in windows:
        allowed.update(range(cycle, cycle + READ_BASE + WIN_SIZE[asked] // 64 + 1))
    outside = [gap for gap in gaps if gap not in allowed]
    assert not outside, (f"radio 0 input paused {len(gaps)} cycles in all, {len(outside)} of"
                         f" them outside the reads, first {outside[:4]}; queries (cycle, size)"
                         f" {windows}")
    env.log.info("radio 0 paused %d cycles for %d queries", len(gaps), len(windows))
    await env.drain(20000)
