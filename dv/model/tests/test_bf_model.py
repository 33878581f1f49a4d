import heapq
import pathlib
import random
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import bf_model  # noqa: E402
import bf_regs as regs  # noqa: E402
import bf_rules as rules  # noqa: E402

PERIOD = 33312  # cycles per tick at 533 MHz and 16 kHz
LATENCY_TICKS = 32  # 2 ms
MIC, OTHER = 0, 1


# TWO SIDES JOINED BY A LINK
class Side:
    def __init__(self, name, left, period, offset, seed):
        self.name = name
        self.model = bf_model.BfModel()
        self.left = left
        self.period = period
        self.offset = offset
        self.random = random.Random(seed)
        self.tick = 0
        self.next_mic = offset
        self.busy = False  # a TX packet is in progress
        self.signal = None  # function of the tick giving (x_front, x_rear)

    def samples(self, tick):
        if self.signal is not None:
            return self.signal(tick)
        return self.random.randint(-8000, 8000), self.random.randint(-8000, 8000)


class Link:
    """Cycle scheduler of two models with a fixed latency per direction.

    The functions drop, duplicate, extra_delay and stall take the sender's name and the
    packet's SEQ. A duplicate arrives 4 ticks after the original, and a stall holds the
    first word's handshake for that many cycles after TVALID rises.
    """

    def __init__(self, period_left=PERIOD, period_right=PERIOD, latency_ticks=LATENCY_TICKS,
                 offset_right=12345, seed=1):
        self.left = Side("left", True, period_left, 1000, seed)
        self.right = Side("right", False, period_right, 1000 + offset_right, seed + 1)
        self.latency = latency_ticks * PERIOD
        self.events = []
        self.order = 0
        self.drop = lambda sender, seq: False
        self.duplicate = lambda sender, seq: False
        self.extra_delay = lambda sender, seq: 0
        self.stall = lambda sender, seq: 0
        self.outputs = {"left": [], "right": []}
        self.records = {"left": [], "right": []}
        self.keep_records = False
        self.hooks = []  # (side name, tick, function(model, cycle))
        for side in (self.left, self.right):
            self._push(side.offset, MIC, self._mic, side)

    def peer(self, side):
        return self.right if side is self.left else self.left

    def _push(self, cycle, kind, action, *args):
        self.order += 1
        heapq.heappush(self.events, (cycle, kind, self.order, action, args))

    def setup(self, function):
        """Calls function(model, cycle, left) for both sides before the first tick."""
        for side in (self.left, self.right):
            function(side.model, 0, side.left)

    def _mic(self, cycle, side):
        model = side.model
        for name, tick, function in self.hooks:
            if name == side.name and tick == side.tick:
                function(model, cycle)
        x_front, x_rear = side.samples(side.tick)
        output = model.mic(cycle, x_front, x_rear)
        self.outputs[side.name].append(output)
        if self.keep_records:
            self.records[side.name].append(model.last)
        side.tick += 1
        side.next_mic = cycle + side.period
        self._push(side.next_mic, MIC, self._mic, side)
        if model.queued:
            self._push(cycle + 1, OTHER, self._offer, side)

    def _offer(self, cycle, side):
        model = side.model
        if side.busy or (not model.queued and model.waiting is None):
            return
        words = model.tx_offer(cycle)
        side.busy = True
        seq = words[0] >> 16
        first = cycle + self.stall(side.name, seq)
        self._push(first, OTHER, self._tx_first, side, words)
        self._push(first + len(words) - 1, OTHER, self._tx_last, side)

    def _tx_first(self, cycle, side, words):
        side.model.tx_first(cycle)
        seq = words[0] >> 16
        if not self.drop(side.name, seq):
            arrival = cycle + self.latency + self.extra_delay(side.name, seq)
            self._push(arrival + len(words) - 1, OTHER, self._deliver, self.peer(side), arrival, words)
            if self.duplicate(side.name, seq):
                again = arrival + 4 * PERIOD
                self._push(again + len(words) - 1, OTHER, self._deliver, self.peer(side), again, words)

    def _tx_last(self, cycle, side):
        side.model.tx_last(cycle)
        side.busy = False
        self._push(cycle + 1, OTHER, self._offer, side)

    def _deliver(self, cycle, side, first, words):
        side.model.rx_packet(first, cycle, list(words))

    def run_ticks(self, ticks):
        """Runs every event up to the cycle of the later side's `ticks`-th next tick."""
        stop = max(side.next_mic + (ticks - 1) * side.period for side in (self.left, self.right))
        while self.events and self.events[0][0] <= stop:
            cycle, _, _, action, args = heapq.heappop(self.events)
            action(cycle, *args)


def enable(model, cycle, left, acq_count=None, redundant=False):
    ctrl = regs.CTRL_LINK_EN | (regs.CTRL_SIDE if left else 0) | (regs.CTRL_REDUNDANT if redundant else 0)
    assert not model.apb_write(cycle, regs.CTRL, ctrl & ~regs.CTRL_LINK_EN)
    if acq_count is not None:
        assert not model.apb_write(cycle, regs.ACQ_COUNT, acq_count)
    assert not model.apb_write(cycle, regs.CTRL, ctrl)


def locked_pair(acq_count=8, redundant=False, ticks=2400, **kwargs):
    link = Link(**kwargs)
    link.setup(lambda model, cycle, left: enable(model, cycle, left, acq_count, redundant))
    link.run_ticks(ticks)
    return link


def true_theta(link, side):
    """Offset of this side's tick counter over the other's at the same instant, in ticks."""
    peer = link.peer(side)
    return (peer.offset - side.offset) / PERIOD if side.period == peer.period else None


def signed_theta(model):
    return rules.to_signed(model.theta, 48) / (1 << 24)


def settings_word(mode, adapt=0, mu_shift=4, leak_shift=0, eta=0):
    return mode | adapt << 2 | mu_shift << 4 | leak_shift << 8 | eta << 16


def propose(model, cycle, word):
    assert not model.apb_write(cycle, regs.SETTINGS, word)
    return model.apb_write(cycle, regs.PROPOSE, 0)


def apply_ticks(link, name, word):
    """Records of the ticks of one side whose pass made `word` the active settings."""
    ticks = []
    previous = None
    for record in link.records[name]:
        if record.settings == word and previous != word:
            ticks.append(record)
        previous = record.settings
    return ticks


# SINGLE INSTANCE
def test_local_output_is_delayed_fixed_beam():
    model = bf_model.BfModel()
    rng = random.Random(29)
    h_f = [rng.randint(-9000, 9000) for _ in range(16)]
    h_r = [rng.randint(-9000, 9000) for _ in range(16)]
    assert not model.apb_write(0, regs.COEF_ADDR, 0)
    for value in h_f + h_r:
        assert not model.apb_write(0, regs.COEF_DATA, value & 0xFFFF)
    assert not model.apb_write(0, regs.DELAY, 70)
    x_f = [rng.randint(-32768, 32767) for _ in range(600)]
    x_r = [rng.randint(-32768, 32767) for _ in range(600)]
    out = [model.mic(100 + 300 * n, x_f[n], x_r[n]) for n in range(600)]
    # the beam by numpy convolution, rounded half up and clamped
    total = np.convolve(np.array(x_f, dtype=object), np.array(h_f, dtype=object))[:600] + \
        np.convolve(np.array(x_r, dtype=object), np.array(h_r, dtype=object))[:600]
    beam = [max(-32768, min(32767, (int(value) + (1 << 13)) >> 14)) for value in total]
    assert out == [0] * 70 + beam[:530]
    assert model.counters["TICKS"] == 600
    assert model.counters["SAT_OUTPUT"] == sum(1 for value in total if not -32768 <= (int(value) + 8192) >> 14 <= 32767)


def test_bypass_and_mix_of_delayed_front_microphone():
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.COEF_ADDR, 0)
    assert not model.apb_write(0, regs.COEF_DATA, 1 << 14)  # y = x_f
    assert not model.apb_write(0, regs.DELAY, 64)
    word = settings_word(rules.MODE_BYPASS, eta=64)
    assert not propose(model, 0, word)  # link off: issued at once, applied at its frame
    assert model.pending is not None and model.pending.frame == 8
    rng = random.Random(31)
    x = [rng.randint(-30000, 30000) for _ in range(64 + 9 * 32 + 64)]
    for n, value in enumerate(x):
        model.mic(10 + n * 300, value, 0)
    assert model.active[1] == word and model.irq_status & regs.IRQ_APPLIED
    # applied at the first tick whose delayed frame is 8: n = 64 + 256
    assert model.outputs[319] == x[319 - 64]
    fade = model.outputs[320:320 + 33]
    assert fade[-1] == x[352 - 64]  # o_to from k = 32 on, base and mix agree in bypass
    assert model.status() & regs.STATUS_FADING == 0


def test_register_refusals():
    model = bf_model.BfModel()
    assert model.apb_read(0, regs.ID) == (regs.ID_VALUE, False)
    assert model.apb_read(0, regs.STATUS) == (regs.STATUS_RESET, False)
    assert model.apb_write(0, regs.ID, 0)                 # read-only
    assert model.apb_write(0, 0x070, 0)                   # unmapped
    assert model.apb_read(0, 0x0D0) == (0, True)
    assert model.apb_write(0, regs.DELAY, 63)
    assert model.apb_write(0, regs.DELAY, 0x100)          # bits 7:0 are 0
    assert not model.apb_write(0, regs.DELAY, 255)
    assert model.apb_write(0, regs.SETTINGS, 3)
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN | regs.CTRL_SIDE)
    assert model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN)          # SIDE change while enabled
    assert model.apb_write(0, regs.DELAY, 128)
    assert model.apb_write(0, regs.TICK_COUNT, 5)
    assert model.read(regs.STATUS) & 3 == rules.LINK_ACQUIRE
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_SIDE)         # LINK_EN clear, SIDE kept
    assert model.read(regs.STATUS) & 3 == rules.LINK_OFF
    assert not propose(model, 0, settings_word(1))
    assert propose(model, 0, settings_word(2))                      # a pending is held
    assert model.read(regs.EPOCHS) >> 16 == rules.make_epoch(1, 1)


def test_coefficient_window():
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.COEF_ADDR, 0x0F)
    assert not model.apb_write(0, regs.COEF_DATA, 0x12348000)
    assert model.read(regs.COEF_ADDR) == 0x10
    assert not model.apb_write(0, regs.COEF_ADDR, 0x0F)
    assert model.apb_read(0, regs.COEF_DATA) == (0xFFFF8000, False)  # sign-extended
    assert not model.apb_write(0, regs.COEF_DATA, 1)                 # 0x10 is h_r[0]
    assert not model.apb_write(0, regs.COEF_ADDR, 0x20)
    assert model.apb_write(0, regs.COEF_DATA, 1)                     # outside the ranges
    assert model.read(regs.COEF_ADDR) == 0x21
    assert not model.apb_write(0, regs.COEF_ADDR, 0x7F)
    assert not model.apb_write(0, regs.COEF_DATA, 0x80000000)
    assert model.w[63] == -(1 << 31) and model.wq[63] == -(1 << 17)
    assert model.read(regs.COEF_ADDR) == 0x80
    assert not model.apb_write(0, regs.COEF_ADDR, 0xFF)
    model.apb_read(0, regs.COEF_DATA)
    assert model.read(regs.COEF_ADDR) == 0


def test_bad_packets_are_counted_in_check_order():
    model = bf_model.BfModel()
    header = rules.header_words(1, 0, 0, 1, 3, 128, None, None, (0, 0x40), None)
    good = rules.build_packet(header, [0] * 32)
    model.rx_packet(10, 34, good[:-1])
    bad_crc = list(good)
    bad_crc[8] ^= 4
    model.rx_packet(40, 64, bad_crc)
    wrong = list(header)
    wrong[0] = (wrong[0] & ~0xF) | 3
    model.rx_packet(70, 94, rules.build_packet(wrong, [0] * 32))
    model.rx_packet(100, 150, good + [0] * 26)
    model.rx_packet(200, 224, good)
    assert model.counters["RX_BAD_LENGTH"] == 2
    assert model.counters["RX_BAD_CRC"] == 1
    assert model.counters["RX_BAD_VERSION"] == 1
    model.mic(300, 0, 0)
    assert model.counters["RX_PACKETS"] == 0  # link OFF: dropped after the checks, uncounted


# LOOP GEARS AND LOCK, MEASUREMENTS FED DIRECTLY
THETA_START = 0x123456789A  # 4,660 ticks and a fraction
ERROR = 1 << 20  # a sixteenth of a tick, well inside LOCK_TOL


def acquiring(acq_count=None, gains=None):
    model = bf_model.BfModel()
    if acq_count is not None:
        assert not model.apb_write(0, regs.ACQ_COUNT, acq_count)
    if gains is not None:
        assert not model.apb_write(0, regs.LOOP_GAINS, gains)
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN | regs.CTRL_SIDE)
    assert model.link_state == rules.LINK_ACQUIRE
    assert model.feed_measurement(THETA_START, 0x2000)
    assert model.snapped and model.theta == THETA_START and model.epsilon == 0
    return model


def feed_error(model, error):
    """Feeds a measurement that lies error away from theta; returns the steps of theta and epsilon."""
    theta, epsilon = model.theta, model.epsilon
    assert not model.feed_measurement((theta + error) & rules.MASK48, 0x2000)
    return rules.to_signed(model.theta - theta, 48), model.epsilon - epsilon


def test_reset_gears_step_at_their_bounds():
    # reset values: ACQ_COUNT 160, so bounds 20, 40, 80 and gears (3, 11), (4, 13), (5, 15), (5, 16)
    model = acquiring()
    expected = {1: (3, 11), 20: (3, 11), 21: (4, 13), 40: (4, 13), 41: (5, 15), 80: (5, 15), 81: (5, 16),
                160: (5, 16)}
    for count in range(1, 161):
        sign = 1 if count % 2 else -1
        theta_step, epsilon_step = feed_error(model, sign * ERROR)
        assert model.meas_count == count
        if count in expected:
            kp, ki = expected[count]
            assert theta_step == sign * (ERROR >> kp), count
            assert epsilon_step == sign * ((ERROR << 8) >> ki), count
        # lock needs m >= 160: not at 159, at 160
        assert model.link_state == (rules.LINK_LOCKED if count == 160 else rules.LINK_ACQUIRE), count


def test_lock_waits_for_a_run_of_16_after_a_break():
    model = acquiring()
    for count in range(1, 150):
        feed_error(model, ERROR if count % 2 else -ERROR)
    feed_error(model, (3 << 24) // 2 + 1)  # m = 150, just beyond LOCK_TOL (1.5 ticks)
    assert model.run == 0
    for count in range(151, 166):
        feed_error(model, ERROR)
    assert model.meas_count == 165 and model.run == 15 and model.link_state == rules.LINK_ACQUIRE
    feed_error(model, (3 << 24) // 2)  # m = 166, exactly LOCK_TOL, in tolerance
    assert model.link_state == rules.LINK_LOCKED


def test_short_acquisition_starts_in_gear_1_and_locks_at_16():
    # ACQ_COUNT 4, as the short top-level tests set it: bounds 0, 1, 2
    model = acquiring(acq_count=4)
    steps = [feed_error(model, ERROR) for _ in range(3)]
    assert steps == [(ERROR >> 4, (ERROR << 8) >> 13), (ERROR >> 5, (ERROR << 8) >> 15),
                     (ERROR >> 5, (ERROR << 8) >> 16)]
    for _ in range(12):
        feed_error(model, ERROR)
    assert model.meas_count == 15 and model.link_state == rules.LINK_ACQUIRE
    feed_error(model, ERROR)
    assert model.link_state == rules.LINK_LOCKED


def test_gears_capped_by_tracking_gains():
    # KP_ACQ 5, KI_ACQ 15, KP 5, KI 16 with ACQ_COUNT 8 (bounds 1, 2, 4): gears 1 and 2 are capped to (5, 16)
    model = acquiring(acq_count=8, gains=0x10050F05)
    steps = [feed_error(model, ERROR) for _ in range(5)]
    assert steps[0] == (ERROR >> 5, (ERROR << 8) >> 15)
    assert steps[1:] == [(ERROR >> 5, (ERROR << 8) >> 16)] * 4


def test_outlier_while_locked_counts_but_keeps_gear():
    model = acquiring(acq_count=4)
    for _ in range(16):
        feed_error(model, ERROR)
    assert model.link_state == rules.LINK_LOCKED
    assert feed_error(model, (4 << 24) + 1) == (0, 0)  # beyond UNLOCK_TOL: not fed
    assert model.counters["OUTLIERS"] == 1 and model.meas_count == 17
    assert feed_error(model, ERROR) == (ERROR >> 5, (ERROR << 8) >> 16)


# TWO INSTANCES
def test_lock_and_theta():
    link = locked_pair(acq_count=8, ticks=1600)
    for side in (link.left, link.right):
        model = side.model
        assert model.link_state == rules.LINK_LOCKED, side.name
        assert abs(signed_theta(model) - true_theta(link, side)) < 0.02
        assert abs(model.latency / 256 - LATENCY_TICKS) < 0.05
        assert model.counters["LINK_LOSSES"] == 0 and model.counters["OUTLIERS"] == 0
        assert model.read(regs.STATUS) & regs.STATUS_SNAPPED
    model = link.left.model
    data, err = model.apb_read(0, regs.THETA_INT)
    assert not err and data == model.theta >> 24
    assert model.apb_read(0, regs.THETA_FRAC) == (model.theta & rules.MASK24, False)


def test_lock_with_rate_offset_tracks_epsilon():
    # right runs 240 ppm slow (33,320 against 33,312 cycles a tick)
    link = locked_pair(acq_count=96, ticks=256 * 32, period_right=PERIOD + 8)
    for side, sign in ((link.left, 1), (link.right, -1)):
        model = side.model
        assert model.link_state == rules.LINK_LOCKED, side.name
        rate = model.epsilon / 2 ** 32
        assert abs(rate - sign * 8 / (PERIOD + 8)) < 60e-6, (side.name, rate)


def test_tx_packets_word_for_word():
    link = locked_pair(acq_count=8, ticks=400)
    sent = link.left.model.tx_sent
    assert len(sent) == 400 // 32
    for index, words in enumerate(sent):
        assert len(words) == rules.PACKET_WORDS
        assert rules.check_packet(words) is None
        hdr = rules.parse_header(words)
        assert hdr["seq"] == index and hdr["side"] == 1 and hdr["delay"] == 128
        assert hdr["prev_valid"] == (index > 0)
        if index:
            assert hdr["prev_seq"] == index - 1
        # payload: the fixed beam is zero without coefficients
        assert words[8:24] == [0] * 16
    times = [rules.parse_header(words)["prev_tx_time"] for words in sent[1:]]
    # consecutive first words are a frame apart in local time
    for earlier, later in zip(times, times[1:]):
        assert rules.time_diff(later, earlier) >> 8 == 32


def _binaural_pair(redundant, drop_seq=None, ticks=2600, adapt=0, signal=None):
    link = Link()

    def setup(model, cycle, left):
        enable(model, cycle, left, 8, redundant)
        assert not model.apb_write(cycle, regs.COEF_ADDR, 0)
        assert not model.apb_write(cycle, regs.COEF_DATA, 1 << 14)
        assert not model.apb_write(cycle, regs.COEF_ADDR, 0x40)
        assert not model.apb_write(cycle, regs.COEF_DATA, 1 << 29)  # w_0 = 0.5

    link.setup(setup)
    if signal is not None:
        link.left.signal = signal
        link.right.signal = signal
    link.hooks.append(("left", 32 * 30 + 5, lambda model, cycle: propose(model, cycle, settings_word(1, adapt))))
    if drop_seq is not None:
        link.drop = lambda sender, seq: sender == "left" and seq == drop_seq
    link.run_ticks(ticks)
    return link


def test_agreement_on_the_same_frame():
    link = Link()
    link.setup(lambda model, cycle, left: enable(model, cycle, left, 8))
    link.keep_records = True
    word = settings_word(rules.MODE_BINAURAL)
    link.hooks.append(("left", 32 * 40 + 3, lambda model, cycle: propose(model, cycle, word)))
    link.run_ticks(32 * 60)
    left, right = link.left.model, link.right.model
    assert left.active == right.active and left.active[1] == word
    assert left.active[0] == rules.make_epoch(1, 1)
    (left_apply,) = apply_ticks(link, "left", word)
    (right_apply,) = apply_ticks(link, "right", word)
    frame = 40 + 8  # TICK_COUNT 1283 at the proposal, LEAD 8
    delay = left.delay
    assert (left_apply.n - delay) >> 5 == frame and (left_apply.n - 1 - delay) >> 5 == frame - 1
    assert right_apply.read_int >> 5 == frame
    assert left.counters["LATE_APPLIES"] == 0 and right.counters["LATE_APPLIES"] == 0


def test_crossing_proposals_left_wins():
    link = Link()
    link.setup(lambda model, cycle, left: enable(model, cycle, left, 8))
    link.keep_records = True
    left_word = settings_word(rules.MODE_BINAURAL)
    right_word = settings_word(rules.MODE_BYPASS)
    link.hooks.append(("left", 32 * 40 + 3, lambda model, cycle: propose(model, cycle, left_word)))
    link.hooks.append(("right", 32 * 40 + 3, lambda model, cycle: propose(model, cycle, right_word)))
    link.run_ticks(32 * 60)
    left, right = link.left.model, link.right.model
    assert left.active == right.active == (rules.make_epoch(1, 1), left_word)
    assert right.irq_status & regs.IRQ_PROPOSAL_LOST
    assert not left.irq_status & regs.IRQ_PROPOSAL_LOST
    assert apply_ticks(link, "right", right_word) == []
    (left_apply,) = apply_ticks(link, "left", left_word)
    (right_apply,) = apply_ticks(link, "right", left_word)
    assert (left_apply.n - left.delay) >> 5 == right_apply.read_int >> 5 == 48


def test_propose_right_after_reset():
    link = Link()
    link.setup(lambda model, cycle, left: enable(model, cycle, left, 8))
    first = settings_word(rules.MODE_BINAURAL)
    second = settings_word(rules.MODE_BYPASS)
    link.hooks.append(("right", 32 * 30 + 3, lambda model, cycle: propose(model, cycle, first)))
    link.run_ticks(32 * 50)
    assert link.left.model.active == link.right.model.active == (rules.make_epoch(1, 0), first)

    def reset_and_propose(model, cycle):
        model.reset()
        enable(model, cycle, False, 8)
        assert not propose(model, cycle, second)
        assert model.read(regs.STATUS) & regs.STATUS_PROPOSE_HELD

    link.hooks.append(("right", 32 * 50 + 7, reset_and_propose))
    link.run_ticks(32 * 40)
    left, right = link.left.model, link.right.model
    assert left.counters["RESTARTS"] == 1
    assert left.active == right.active == (rules.make_epoch(2, 0), second)
    assert not right.fresh and right.held is None


def test_duplicates_do_not_bias_theta():
    clean = locked_pair(acq_count=8, ticks=1600)
    dup = Link()
    dup.setup(lambda model, cycle, left: enable(model, cycle, left, 8))
    dup.duplicate = lambda sender, seq: seq % 3 == 0
    dup.run_ticks(1600)
    for name in ("left", "right"):
        a = getattr(clean, name).model
        b = getattr(dup, name).model
        assert a.theta == b.theta and a.epsilon == b.epsilon
        assert b.counters["RX_DUPLICATE"] + b.counters["RX_LATE"] + b.counters["RX_REORDERED"] > 0
        assert b.counters["RX_PACKETS"] > a.counters["RX_PACKETS"]


def test_lost_packet_refilled_by_redundant_copy():
    clean = _binaural_pair(True)
    lossy = _binaural_pair(True, drop_seq=70)
    assert clean.left.model.link_state == rules.LINK_LOCKED
    assert lossy.right.model.counters["RX_LOST_FRAMES"] == 1
    # the first commit after the snap refills the frame before it in both runs
    assert clean.right.model.counters["RX_REFILLED"] == 1
    assert lossy.right.model.counters["RX_REFILLED"] == 2
    assert lossy.right.model.counters["CONCEALED"] == clean.right.model.counters["CONCEALED"]
    assert lossy.outputs["right"] == clean.outputs["right"]
    assert lossy.outputs["left"] == clean.outputs["left"]


def test_lost_packet_without_redundancy_is_concealed():
    clean = _binaural_pair(False)
    lossy = _binaural_pair(False, drop_seq=70)
    right = lossy.right.model
    assert right.counters["RX_LOST_FRAMES"] == 1 and right.counters["RX_REFILLED"] == 0
    assert right.counters["CONCEALED"] - clean.right.model.counters["CONCEALED"] >= 32
    assert lossy.outputs["right"] != clean.outputs["right"]
    assert right.link_state == rules.LINK_LOCKED


def test_resampler_reads_the_remote_beam_at_the_read_position():
    rng = random.Random(37)
    samples = [(rng.randint(-12000, 12000), rng.randint(-12000, 12000)) for _ in range(3000)]
    link = Link(offset_right=20000)
    link.keep_records = True

    def setup(model, cycle, left):
        enable(model, cycle, left, 8)
        assert not model.apb_write(cycle, regs.COEF_ADDR, 0)
        assert not model.apb_write(cycle, regs.COEF_DATA, 1 << 14)
        assert not model.apb_write(cycle, regs.COEF_ADDR, 0x10)
        assert not model.apb_write(cycle, regs.COEF_DATA, (-(1 << 13)) & 0xFFFF)

    link.setup(setup)
    link.left.signal = lambda n: samples[n]
    link.right.signal = lambda n: samples[(n * 7) % 3000]
    link.run_ticks(2500)
    left_y = [record.y for record in link.records["left"]]
    checked = 0
    for record in link.records["right"]:
        if not record.v_valid:
            continue
        first = record.read_int - 3
        window = [left_y[first + j] for j in range(8)]
        assert record.v == rules.resample(rules.rs_phase(record.read_frac), window), record.n
        assert record.b == rules.sat(record.y_delayed - record.v, 16)
        checked += 1
    assert checked > 1000
    assert link.right.model.counters["CONCEALED"] == 0


def test_adaptive_filter_against_direct_replay():
    rng = random.Random(41)
    noise = [rng.randint(-9000, 9000) for _ in range(4000)]
    link = Link()

    def setup(model, cycle, left):
        enable(model, cycle, left, 8)
        assert not model.apb_write(cycle, regs.COEF_ADDR, 0)
        assert not model.apb_write(cycle, regs.COEF_DATA, 1 << 14)
        assert not model.apb_write(cycle, regs.COEF_ADDR, 0x40)
        assert not model.apb_write(cycle, regs.COEF_DATA, 1 << 29)

    link.setup(setup)
    link.keep_records = True
    link.left.signal = lambda n: (noise[n] + (n * 37 % 200), noise[(n + 3) % 4000] // 2)
    link.right.signal = lambda n: (noise[(n + 5) % 4000], noise[(n + 9) % 4000] // 3)
    word = settings_word(rules.MODE_BINAURAL, adapt=1, mu_shift=3, leak_shift=12)
    link.hooks.append(("left", 32 * 30 + 5, lambda model, cycle: propose(model, cycle, word)))
    link.run_ticks(3000)
    records = link.records["right"]
    assert sum(record.allowed for record in records) > 1000

    # direct replay of the update, filter and step from the recorded b and y_d
    w = [0] * 64
    w[0] = 1 << 29
    b_hist = [0] * 65
    valid = [False] * 64
    step = None
    saturated = 0
    for record in records:
        b_hist = [record.b] + b_hist[:64]
        valid = [record.v_valid] + valid[:63]
        if step is not None:
            m, t, leak_shift = step
            w, count = _direct_update(w, b_hist, m, t, leak_shift)
            saturated += count
        wq = [max(-(1 << 17), min((1 << 17) - 1, (value + (1 << 13)) >> 14)) for value in w]
        acc = sum(wq[k] * b_hist[k] for k in range(64))
        z = max(-32768, min(32767, record.y_delayed - ((acc + (1 << 15)) >> 16)))
        assert z == record.z, record.n
        _, adapt, mu_shift, leak_shift, _ = rules.settings_fields(record.settings)
        allowed = bool(adapt) and record.mode == rules.MODE_BINAURAL and all(valid)
        assert allowed == record.allowed, record.n
        step = None
        if allowed:
            power = sum(value * value for value in b_hist[:64])
            m, t = rules.step(z, power, 0x10000, mu_shift)
            step = (m, t, leak_shift)
    assert w == link.right.model.w
    assert saturated == link.right.model.counters["SAT_UPDATE"]


def _direct_update(w, b_hist, m, t, leak_shift):
    out = []
    saturated = 0
    for k in range(64):
        product = m * b_hist[1 + k]
        d = (product + (1 << (t - 1))) >> t if t > 0 else product * (1 << -t)
        leak = w[k] >> leak_shift if leak_shift else 0
        value = w[k] + d - leak
        clipped = max(-(1 << 31), min((1 << 31) - 1, value))
        saturated += clipped != value
        out.append(clipped)
    return out, saturated


def test_link_timeout_then_reacquire():
    link = locked_pair(acq_count=8, ticks=32 * 50)
    right = link.right.model
    assert right.link_state == rules.LINK_LOCKED
    link.drop = lambda sender, seq: sender == "left" and 55 <= seq < 95
    link.run_ticks(32 * 45)
    assert right.counters["LINK_LOSSES"] == 1 and right.counters["RESTARTS"] == 0
    assert right.irq_status & regs.IRQ_LINK_LOST
    assert right.link_state == rules.LINK_ACQUIRE
    link.run_ticks(32 * 40)
    assert right.link_state == rules.LINK_LOCKED
    assert link.left.model.counters["LINK_LOSSES"] == 0


def test_fade_of_20_frames_keeps_lock():
    link = locked_pair(acq_count=8, ticks=32 * 50)
    right = link.right.model
    link.drop = lambda sender, seq: sender == "left" and 55 <= seq < 75
    link.run_ticks(32 * 40)
    assert right.link_state == rules.LINK_LOCKED
    assert right.counters["RX_LOST_FRAMES"] == 20
    assert right.counters["LINK_LOSSES"] == 0 and right.counters["RESTARTS"] == 0


def test_peer_restart_is_detected_and_relocked():
    link = locked_pair(acq_count=8, ticks=32 * 50)

    def restart(model, cycle):
        model.reset()
        enable(model, cycle, False, 8)

    link.hooks.append(("right", 32 * 50 + 11, restart))
    link.run_ticks(32 * 40)
    left = link.left.model
    assert left.counters["RESTARTS"] == 1 and left.counters["LINK_LOSSES"] == 1
    assert left.irq_status & regs.IRQ_PEER_RESTART
    assert left.link_state == rules.LINK_LOCKED and link.right.model.link_state == rules.LINK_LOCKED


def test_tx_stall_replaces_the_waiting_packet():
    link = Link()
    link.setup(lambda model, cycle, left: enable(model, cycle, left, 8))
    link.stall = lambda sender, seq: 80 * PERIOD if sender == "left" and seq == 40 else 0
    link.run_ticks(32 * 50)
    left = link.left.model
    seqs = [words[0] >> 16 for words in left.tx_sent]
    assert seqs[38:42] == [38, 39, 40, 42]
    assert left.counters["TX_REPLACED"] == 1
    hdr = rules.parse_header(left.tx_sent[41])
    # PREV is the stalled packet 40, whose first word left 80 ticks after its offer
    assert hdr["prev_valid"] and hdr["prev_seq"] == 40
    assert (hdr["prev_tx_time"] >> 8) - (32 * 40 + 31) in (80, 81)
    assert link.right.model.counters["RX_LOST_FRAMES"] == 1


def test_tick_count_and_sequence_wrap():
    start = (1 << 24) - 32 * 60
    link = Link()

    def setup(model, cycle, left):
        assert not model.apb_write(cycle, regs.TICK_COUNT, start)
        enable(model, cycle, left, 8)

    link.setup(setup)
    link.run_ticks(32 * 100)
    for side in (link.left, link.right):
        model = side.model
        assert model.read(regs.TICK_COUNT) == (start + 3200) & rules.MASK24
        assert model.link_state == rules.LINK_LOCKED
        assert model.counters["LINK_LOSSES"] == 0 and model.counters["RX_LOST_FRAMES"] == 0
        assert abs(signed_theta(model) - true_theta(link, side)) < 0.02
    seqs = [words[0] >> 16 for words in link.left.model.tx_sent]
    assert 0xFFFF in seqs and 0 in seqs


def test_delay_mismatch_is_reported():
    link = Link()

    def setup(model, cycle, left):
        if not left:
            assert not model.apb_write(cycle, regs.DELAY, 100)
        enable(model, cycle, left, 8)

    link.setup(setup)
    link.run_ticks(32 * 10)
    assert link.left.model.irq_status & regs.IRQ_D_MISMATCH
    assert link.right.model.irq_status & regs.IRQ_D_MISMATCH
    assert not link.left.model.irq_line()
    assert not link.left.model.apb_write(0, regs.IRQ_ENABLE, regs.IRQ_D_MISMATCH)
    assert link.left.model.irq_line()
    assert not link.left.model.apb_write(0, regs.IRQ_STATUS, regs.IRQ_D_MISMATCH)
    assert not link.left.model.irq_status & regs.IRQ_D_MISMATCH


def test_proposal_lost_on_the_link_is_applied_late():
    link = locked_pair(acq_count=8, ticks=32 * 30)
    first = settings_word(rules.MODE_BINAURAL)
    word = settings_word(rules.MODE_BYPASS)
    link.hooks.append(("left", 32 * 30 + 3, lambda model, cycle: propose(model, cycle, first)))
    link.hooks.append(("left", 32 * 50 + 3, lambda model, cycle: propose(model, cycle, word)))
    # every left packet from the second proposal until after its apply frame is lost
    link.drop = lambda sender, seq: sender == "left" and 50 <= seq < 66
    link.run_ticks(32 * 37)
    left, right = link.left.model, link.right.model
    assert left.active[1] == word and right.active[1] == first
    link.run_ticks(32 * 3)
    assert left.active == right.active == (rules.make_epoch(2, 1), word)
    assert right.counters["LATE_APPLIES"] == 1 and left.counters["LATE_APPLIES"] == 0


def test_fresh_side_takes_the_peer_active_without_counting():
    # neither side has applied anything, so the right side is still fresh when the
    # left one applies its proposal
    link = locked_pair(acq_count=8, ticks=32 * 40)
    word = settings_word(rules.MODE_BYPASS)
    link.hooks.append(("left", 32 * 40 + 3, lambda model, cycle: propose(model, cycle, word)))
    link.drop = lambda sender, seq: sender == "left" and 40 <= seq < 56
    link.run_ticks(32 * 20)
    left, right = link.left.model, link.right.model
    assert left.active == right.active and not right.fresh
    assert right.counters["LATE_APPLIES"] == 0


def test_fresh_side_adopts_the_active_of_a_settled_peer():
    link = locked_pair(acq_count=8, ticks=32 * 30)
    word = settings_word(rules.MODE_BINAURAL, eta=16)
    link.hooks.append(("left", 32 * 30 + 3, lambda model, cycle: propose(model, cycle, word)))
    link.run_ticks(32 * 20)

    def restart(model, cycle):
        model.reset()
        enable(model, cycle, False, 8)

    link.hooks.append(("right", 32 * 50 + 1, restart))
    link.run_ticks(32 * 3)
    right = link.right.model
    assert not right.fresh and right.active == link.left.model.active
    assert right.counters["LATE_APPLIES"] == 0  # adoption by a fresh side is not a late apply


# ONE INSTANCE AGAINST A SCRIPTED PEER
SCRIPT_PERIOD = 1000
SCRIPT_RECIP = 16777  # round(2^24 / 1000)


def _scripted(model, ticks, start=0):
    for n in range(start, start + ticks):
        model.mic(SCRIPT_PERIOD * n, 0, 0)


def _peer_packet(seq, prev=None, echo=None, fresh=0, active=(0, 0x40), pending=None, delay=128):
    header = rules.header_words(0, fresh, 0, rules.LINK_ACQUIRE, seq, delay, prev, echo, active, pending)
    return rules.build_packet(header, [seq] * 32)


def test_local_time_of_a_cycle():
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.TICK_RECIP, SCRIPT_RECIP)
    assert model.local_time(5) == 0xFFFFFF00 | 255  # no transfer yet: c saturated
    model.mic(1000, 0, 0)
    assert model.local_time(1000) == 0  # tick 0 taken in this cycle, c = 0
    assert model.local_time(1500) == (500 * SCRIPT_RECIP) >> 16
    assert model.local_time(1999) == 255
    model.mic(2000, 0, 0)
    assert model.local_time(1999) == 255  # from the history of transfers
    assert model.local_time(2001) == (1 << 8) | ((SCRIPT_RECIP) >> 16)


def test_scripted_peer_snap_takes_theta_meas():
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.TICK_RECIP, SCRIPT_RECIP)
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN | regs.CTRL_SIDE)
    _scripted(model, 32)
    words = model.tx_offer(31 * SCRIPT_PERIOD + 1)
    assert rules.parse_header(words)["seq"] == 0 and not rules.parse_header(words)["prev_valid"]
    model.tx_first(31 * SCRIPT_PERIOD + 1)
    model.tx_last(31 * SCRIPT_PERIOD + 25)
    tx_time = (31 << 8) | ((1 * SCRIPT_RECIP) >> 16)

    _scripted(model, 9, 32)
    model.rx_packet(40500, 40524, _peer_packet(7))
    rx_time = (40 << 8) | ((500 * SCRIPT_RECIP) >> 16)
    _scripted(model, 30, 41)
    assert model.counters["RX_PACKETS"] == 1 and not model.snapped
    assert model.newest == (7, rx_time) and model.echo is None

    prev_tx_time, echo_rx_time = 0x00001234, 0x00002345
    model.rx_packet(70250, 70274, _peer_packet(8, prev=(7, prev_tx_time), echo=(0, echo_rx_time)))
    _scripted(model, 1, 71)
    a = rx_time - prev_tx_time
    b = echo_rx_time - tx_time
    assert model.snapped and model.link_state == rules.LINK_ACQUIRE
    assert model.theta == ((a - b) << 15) & rules.MASK48
    assert model.latency == (a + b) >> 1
    assert model.read(regs.LATENCY) == ((a + b) >> 1) & rules.MASK32
    assert model.counters["RX_LOST_FRAMES"] == 0

    # the next packet offered echoes packet 7, the newest before packet 8, and names packet 0 as its
    # previous one
    _scripted(model, 24, 72)
    words = model.tx_offer(95 * SCRIPT_PERIOD + 1)
    hdr = rules.parse_header(words)
    assert hdr["seq"] == 2 and hdr["echo_valid"] and hdr["echo_seq"] == 7
    assert hdr["echo_rx_time"] == rx_time
    assert hdr["prev_valid"] and hdr["prev_seq"] == 0 and hdr["prev_tx_time"] == tx_time
    # packet 1 was never offered, so packet 2 replaced it
    assert model.counters["TX_REPLACED"] == 1 and model.waiting is None and not model.queued


def test_scripted_peer_restart_needs_two_candidates():
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN | regs.CTRL_SIDE)
    _scripted(model, 4)

    def deliver(tick, words):
        model.rx_packet(tick * SCRIPT_PERIOD - 900, tick * SCRIPT_PERIOD - 876, words)
        _scripted(model, 1, tick)

    deliver(4, _peer_packet(100))
    deliver(5, _peer_packet(99, fresh=1))      # overtaken by 100, not a candidate
    assert model.counters["RX_PACKETS"] == 2 and not model.suspect
    deliver(6, _peer_packet(200, fresh=1))     # fresh after a settled packet
    assert model.counters["RX_PACKETS"] == 2 and model.suspect
    deliver(7, _peer_packet(101))              # accepted, clears suspect
    assert model.counters["RX_PACKETS"] == 3 and not model.suspect
    deliver(8, _peer_packet(300, fresh=1))
    assert model.suspect and model.counters["RESTARTS"] == 0
    deliver(9, _peer_packet(301, fresh=1))     # second candidate while suspect
    assert model.counters["RESTARTS"] == 1 and model.counters["LINK_LOSSES"] == 1
    assert model.link_state == rules.LINK_LOST and not model.suspect
    assert model.irq_status & regs.IRQ_PEER_RESTART and model.irq_status & regs.IRQ_LINK_LOST
    assert model.counters["RX_PACKETS"] == 3
    _scripted(model, 1, 10)
    assert model.link_state == rules.LINK_ACQUIRE
    deliver(12, _peer_packet(302, fresh=1))    # accepted after LOST
    assert model.counters["RX_PACKETS"] == 4


def test_scripted_peer_classification_counters():
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN | regs.CTRL_SIDE)
    for tick, seq in enumerate((10, 11, 11, 15, 13)):
        model.rx_packet(tick * SCRIPT_PERIOD + 100, tick * SCRIPT_PERIOD + 124, _peer_packet(seq))
        _scripted(model, 1, tick + 1)
    counters = model.counters
    assert counters["RX_PACKETS"] == 5
    assert counters["RX_DUPLICATE"] == 1
    assert counters["RX_LOST_FRAMES"] == 3
    assert counters["RX_LATE"] == 1  # older than the last one while not SNAPPED
    assert model.last_seq == 15


def test_delay_store_ignores_tick_count_writes():
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.COEF_ADDR, 0)
    assert not model.apb_write(0, regs.COEF_DATA, 1 << 14)  # y = x_f
    assert not model.apb_write(0, regs.DELAY, 64)
    x = list(range(1, 301))
    for index in range(150):
        model.mic(10 + 300 * index, x[index], 0)
    assert not model.apb_write(10 + 300 * 150 - 5, regs.TICK_COUNT, 0xABCDE)
    for index in range(150, 300):
        model.mic(10 + 300 * index, x[index], 0)
    assert model.outputs == [0] * 64 + x[:236]
    assert model.last.n == 0xABCDE + 149


def test_reordered_packet_is_written_in_time():
    clean = _binaural_pair(False)
    # the same run with packet 70 of the left side held for 1.5 frames, behind packet 71
    late = _binaural_pair(False, ticks=0)
    late.extra_delay = lambda sender, seq: 48 * PERIOD if sender == "left" and seq == 70 else 0
    late.run_ticks(2600)
    right = late.right.model
    assert right.counters["RX_REORDERED"] == 1 and right.counters["RX_LOST_FRAMES"] == 1
    assert right.counters["CONCEALED"] == clean.right.model.counters["CONCEALED"]
    assert late.outputs["right"] == clean.outputs["right"]


# AGREEMENT AGAINST A SCRIPTED PEER
def _right_side_sent_one(model):
    """Enables the link on the right side and sends its packet of frame 0."""
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN)
    _scripted(model, 32)
    model.tx_offer(31 * SCRIPT_PERIOD + 1)
    model.tx_first(31 * SCRIPT_PERIOD + 1)
    model.tx_last(31 * SCRIPT_PERIOD + 25)


def test_held_propose_waits_for_an_echo_of_this_life():
    model = bf_model.BfModel()
    _right_side_sent_one(model)
    word = settings_word(rules.MODE_BINAURAL)
    assert not propose(model, 32 * SCRIPT_PERIOD - 500, word)
    assert model.held == word and model.read(regs.STATUS) & regs.STATUS_PROPOSE_HELD
    assert propose(model, 32 * SCRIPT_PERIOD - 400, word)  # refused while held

    # a settled peer packet that echoes a packet of an earlier life: adopted, no confirmation
    peer_active = (rules.make_epoch(6, 1), settings_word(rules.MODE_LOCAL, eta=9))
    model.rx_packet(32500, 32524, _peer_packet(40, echo=(5, 0x1000), active=peer_active))
    _scripted(model, 1, 33)
    assert model.active == peer_active and not model.fresh
    assert model.held == word and not model.confirmed and model.pending is None

    # the echo of frame 0 confirms and issues the held PROPOSE above the active
    model.rx_packet(33500, 33524, _peer_packet(41, echo=(0, 0x2000), active=peer_active))
    _scripted(model, 1, 34)
    assert model.confirmed and model.held is None
    assert model.pending.epoch == rules.make_epoch(7, 0) and model.pending.own
    assert model.pending.frame == ((34 >> 5) + 8) & 0xFFFF  # TICK_COUNT inside the pass of tick 33


def test_held_propose_lost_to_a_peer_pending():
    model = bf_model.BfModel()
    _right_side_sent_one(model)
    assert not propose(model, 32 * SCRIPT_PERIOD - 500, settings_word(rules.MODE_BYPASS))
    peer_pending = (rules.make_epoch(1, 1), settings_word(rules.MODE_BINAURAL), 30)
    model.rx_packet(32500, 32524, _peer_packet(40, echo=(0, 0x2000), pending=peer_pending))
    _scripted(model, 1, 33)
    assert model.held is None and model.irq_status & regs.IRQ_PROPOSAL_LOST
    # not LOCKED, so the peer's pending applies at the apply point of the same pass
    assert model.pending is None and model.active == peer_pending[:2]


def test_held_propose_issued_after_link_timeout():
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.LINK_TIMEOUT, 3)
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN)
    _scripted(model, 5)
    word = settings_word(rules.MODE_BYPASS)
    assert not propose(model, 5 * SCRIPT_PERIOD - 10, word)
    _scripted(model, 32 * 2 + 27, 5)   # frame starts at 32 and 64
    assert model.held == word
    _scripted(model, 1, 96)            # the third frame start
    assert model.held is None and model.pending.epoch == rules.make_epoch(1, 0)
    assert model.pending.frame == (97 >> 5) + 8
    assert not model.confirmed and model.fresh


def test_propose_refused_far_ahead_of_the_peer():
    model = bf_model.BfModel()
    model.active = (rules.make_epoch(rules.PROPOSE_SPAN, 1), 0x40)
    assert propose(model, 0, settings_word(rules.MODE_BYPASS))
    model.peer_counter = 1
    assert not propose(model, 0, settings_word(rules.MODE_BYPASS))
    assert model.pending.epoch == rules.make_epoch(rules.PROPOSE_SPAN + 1, 0)


def test_equal_epochs_with_other_settings_follow_the_owner():
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN)
    epoch = rules.make_epoch(4, 1)  # owned by the left side, the peer
    model.active = (epoch, settings_word(rules.MODE_LOCAL))
    model.fresh = False
    model.rx_packet(100, 124, _peer_packet(1, active=(epoch, settings_word(rules.MODE_BYPASS))))
    _scripted(model, 1, 1)
    assert model.active == (epoch, settings_word(rules.MODE_BYPASS))
    assert model.counters["EPOCH_CONFLICTS"] == 1

    # the owner keeps its own
    own = rules.make_epoch(5, 0)
    model.active = (own, settings_word(rules.MODE_LOCAL))
    model.rx_packet(1100, 1124, _peer_packet(2, active=(own, settings_word(rules.MODE_BYPASS))))
    _scripted(model, 1, 2)
    assert model.active == (own, settings_word(rules.MODE_LOCAL))
    assert model.counters["EPOCH_CONFLICTS"] == 1


def test_older_packets_are_not_used_for_agreement():
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN)
    newer = (rules.make_epoch(3, 1), settings_word(rules.MODE_BYPASS))
    model.rx_packet(100, 124, _peer_packet(10, active=(rules.make_epoch(2, 1), 0x40)))
    _scripted(model, 1, 1)
    model.rx_packet(1100, 1124, _peer_packet(9, active=newer))   # overtaken packet
    _scripted(model, 1, 2)
    assert model.active == (rules.make_epoch(2, 1), 0x40)
    assert model.peer_epochs == rules.make_epoch(2, 1)  # PEER follows the newest packet only


def test_jitter_buffer_write_window():
    # theta held at zero by hand: the pass of tick n reads from I = n - 128, so W = n - 131
    model = bf_model.BfModel()
    assert not model.apb_write(0, regs.CTRL, regs.CTRL_LINK_EN | regs.CTRL_SIDE)
    _scripted(model, 400)
    model.snapped = True
    model.theta = 0

    def deliver(tick, words):
        assert model.read(regs.TICK_COUNT) == tick
        model.rx_packet(tick * SCRIPT_PERIOD - 900, tick * SCRIPT_PERIOD - 876, words)
        _scripted(model, 1, tick)

    def redundant(seq, previous):
        header = rules.header_words(0, 0, 1, rules.LINK_ACQUIRE, seq, 128, None, None, (0, 0x40), None)
        return rules.build_packet(header, [seq] * 32, [previous] * 32)

    deliver(400, _peer_packet(9))    # W = 269: frame 9 (288 .. 319) lies in the window
    assert all(model.jb_valid[288 + i - 256] for i in range(32))
    assert model.jb_data[288 - 256] == 9
    deliver(401, _peer_packet(16))   # 512 .. 543 reaches past W + 255 = 525
    assert model.counters["RX_LOST_FRAMES"] == 6 and model.counters["RX_LATE"] == 1
    deliver(402, _peer_packet(8))    # older, first slot 256 below W = 271
    assert model.counters["RX_LATE"] == 2
    deliver(403, _peer_packet(10))   # older than L = 16 with invalid slots: reordered
    assert model.counters["RX_REORDERED"] == 1
    assert all(model.jb_valid[(320 + i) & 255] for i in range(32))
    deliver(404, _peer_packet(9))    # older and all its slots valid: duplicate
    assert model.counters["RX_DUPLICATE"] == 1
    deliver(405, redundant(18, 17))  # W = 274: the copy of frame 17 (544 ..) lies past W + 255
    assert model.counters["RX_REFILLED"] == 0
    _scripted(model, 34, 406)
    deliver(440, redundant(13, 12))  # W = 309: frame 13 and the copy of frame 12 both fit
    assert model.counters["RX_REFILLED"] == 1 and model.counters["RX_REORDERED"] == 2
    assert all(model.jb_valid[(384 + i) & 255] for i in range(32))
    assert model.jb_data[384 & 255] == 12 and model.jb_data[416 & 255] == 13
    # slots below W are freed as W passes them
    assert not model.jb_valid[288 & 255] and model.free_mark == 309


def test_reset_acquisition_locks_within_256_frames():
    # reset ACQ_COUNT and LOOP_GAINS, right 240 ppm slow
    link = locked_pair(acq_count=None, ticks=32, period_right=PERIOD + 8)
    first_packet = {}
    locked = {}
    for frame in range(1, 300):
        for side in (link.left, link.right):
            model = side.model
            if model.counters["RX_PACKETS"] and side.name not in first_packet:
                first_packet[side.name] = frame
            if model.link_state == rules.LINK_LOCKED and side.name not in locked:
                locked[side.name] = (frame, model.meas_count, model.epsilon)
        if len(locked) == 2:
            break
        link.run_ticks(32)
    for side, sign in ((link.left, 1), (link.right, -1)):
        frame, count, epsilon = locked[side.name]
        assert count == 160, side.name
        assert 160 <= frame - first_packet[side.name] <= 256, side.name
        assert abs(epsilon / 2 ** 32 - sign * 8 / (PERIOD + 8)) < 20e-6, (side.name, epsilon)
