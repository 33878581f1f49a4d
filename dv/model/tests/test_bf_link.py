import pathlib
import sys
import zlib

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import bf_link  # noqa: E402

LATENCY = 1000
JITTER = 100
PERIOD = 32 * 100


def packet(seq, words=25):
    body = [(seq << 16) | 1] + [(seq * 7919 + index) & 0xFFFFFFFF for index in range(1, words - 1)]
    data = b"".join(word.to_bytes(4, "little") for word in body)
    return body + [zlib.crc32(data) & 0xFFFFFFFF]


def run(link, frames=200, end=None):
    for frame in range(frames):
        link.send(packet(frame), frame * PERIOD, frame)
    link.flush()
    return link.due(end if end is not None else frames * PERIOD + 10 * LATENCY)


def timeline(deliveries):
    return [(item.frame, item.copy, item.due, tuple(item.words)) for item in deliveries]


def test_same_seed_same_deliveries():
    faults = dict(drop=0.05, duplicate=0.05, corrupt=0.05, reorder=0.05)
    first = run(bf_link.Link(7, LATENCY, JITTER, **faults))
    second = run(bf_link.Link(7, LATENCY, JITTER, **faults))
    other = run(bf_link.Link(8, LATENCY, JITTER, **faults))
    assert timeline(first) == timeline(second)
    assert timeline(first) != timeline(other)


def test_latency_and_jitter_bounds():
    deliveries = run(bf_link.Link(3, LATENCY, JITTER), frames=2000)
    delays = [item.due - item.sent for item in deliveries]
    assert len(deliveries) == 2000
    assert min(delays) >= LATENCY - JITTER
    assert max(delays) <= LATENCY + JITTER
    assert min(delays) < LATENCY - 0.9 * JITTER and max(delays) > LATENCY + 0.9 * JITTER
    assert all(isinstance(item.due, int) for item in deliveries)
    assert all(bf_link.crc_ok(item.words) for item in deliveries)


def test_float_time_jitter_is_uniform():
    link = bf_link.Link(4, 32.0, 1.0, integer=False)
    deliveries = run(link, frames=4000)
    offsets = [item.due - item.sent - 32.0 for item in deliveries]
    assert -1.0 <= min(offsets) < -0.99 and 0.99 < max(offsets) <= 1.0
    assert abs(sum(offsets) / len(offsets)) < 0.05


def test_due_returns_each_packet_once_in_order():
    link = bf_link.Link(5, LATENCY, JITTER)
    for frame in range(10):
        link.send(packet(frame), frame * PERIOD, frame)
    seen = []
    for time in range(0, 10 * PERIOD + 2 * LATENCY, 50):
        for item in link.due(time):
            assert item.due <= time
            seen.append(item.frame)
    assert seen == list(range(10))
    assert link.in_flight() == 0 and link.next_due() is None


def test_scripted_drop_keeps_other_timing():
    plain = run(bf_link.Link(9, LATENCY, JITTER))
    link = bf_link.Link(9, LATENCY, JITTER)
    link.drop(40)
    link.fade(100, 20)
    faded = run(link)
    assert [item.frame for item in faded] == [f for f in range(200) if f != 40 and not 100 <= f < 120]
    kept = {item.frame: item.due for item in plain}
    assert all(kept[item.frame] == item.due for item in faded)
    assert link.stats["dropped"] == 21


def test_scripted_duplicate():
    link = bf_link.Link(10, LATENCY, JITTER)
    link.duplicate(16, after=16)
    deliveries = run(link, frames=40)
    copies = [item for item in deliveries if item.frame == 16]
    assert len(copies) == 2
    assert copies[1].due - copies[0].due == 16 and copies[1].words == copies[0].words
    assert copies[1].copy == 1


def test_scripted_corrupt_fails_crc():
    link = bf_link.Link(11, LATENCY, JITTER)
    link.corrupt(5)
    link.corrupt(6, word=24, bit=0)
    deliveries = {item.frame: item for item in run(link, frames=10)}
    for frame in range(10):
        assert bf_link.crc_ok(deliveries[frame].words) == (frame not in (5, 6))
    assert deliveries[6].words[24] == packet(6)[24] ^ 1
    assert deliveries[5].corrupted and sum(
        bin(a ^ b).count("1") for a, b in zip(deliveries[5].words, packet(5))) == 1


def test_random_corruption_always_fails_crc():
    link = bf_link.Link(12, LATENCY, JITTER, corrupt=0.5, corrupt_bits=4)
    deliveries = run(link, frames=500)
    bad = [item for item in deliveries if item.corrupted]
    assert 150 < len(bad) < 350
    assert not any(bf_link.crc_ok(item.words) for item in bad)
    assert all(bf_link.crc_ok(item.words) for item in deliveries if not item.corrupted)


def test_scripted_reorder_and_delay():
    link = bf_link.Link(13, LATENCY, JITTER)
    link.reorder(7)
    link.delay(20, 2 * PERIOD + 3 * JITTER)
    order = [item.frame for item in run(link, frames=30)]
    assert order.index(7) == order.index(8) + 1
    assert order.index(20) == order.index(22) + 1


def test_stall_holds_deliveries():
    link = bf_link.Link(14, LATENCY, JITTER)
    start, end = 3 * PERIOD, 8 * PERIOD
    link.stall(start, end)
    deliveries = run(link, frames=20)
    for item in deliveries:
        nominal = item.sent + LATENCY
        if start + JITTER <= nominal < end - JITTER:
            assert item.due == end
        assert not start <= item.due < end
    assert link.stalled(start) and not link.stalled(end)


def test_probabilities_near_their_rates():
    link = bf_link.Link(15, LATENCY, JITTER, drop=0.1, duplicate=0.1, reorder=0.1)
    run(link, frames=5000)
    for name in ("dropped", "duplicated", "reordered"):
        assert 400 < link.stats[name] < 600, name


def test_pair_directions_differ():
    left, right = bf_link.link_pair(21, LATENCY, JITTER)
    assert timeline(run(left)) != timeline(run(right))
    again, _ = bf_link.link_pair(21, LATENCY, JITTER)
    assert timeline(run(again)) == timeline(run(bf_link.link_pair(21, LATENCY, JITTER)[0]))


def test_bad_settings_refused():
    with pytest.raises(ValueError):
        bf_link.Link(1, LATENCY, JITTER, drop=1.5)
    with pytest.raises(ValueError):
        bf_link.Link(1, LATENCY, JITTER, corrupt_bits=5)
