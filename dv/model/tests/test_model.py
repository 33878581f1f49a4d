import pathlib
import random
import re
import sys
import zlib

import numpy as np
import pytest

HERE = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(HERE))

import float_model  # noqa: E402
import lns8  # noqa: E402
import lntl_model as model  # noqa: E402
import make_cases  # noqa: E402
import secded  # noqa: E402

PKG = HERE.parents[1] / "rtl" / "lntl_pkg.sv"


# FIXTURES
@pytest.fixture(scope="module")
def weights():
    return make_cases.random_weights(1)


@pytest.fixture(scope="module")
def feats():
    return make_cases.tone_features(11, 200)


def loaded(weights):
    engine = model.Engine()
    image = weights.to_image()
    assert engine.finish_load(image, zlib.crc32(image))
    return engine


def pkg_params():
    params = {}
    for name, expr in re.findall(r"localparam\s+int\s+(?:unsigned|signed)?\s*(\w+)\s*=\s*([^;]+);",
                                 PKG.read_text()):
        params[name] = eval(expr, {}, dict(params))
    return params


def flip(ram, page, line, bits):
    data, check = ram[(page, line)]
    for bit in bits:
        data ^= 1 << bit
    ram[(page, line)] = (data, check)


# IMAGE AND LAYOUT
def test_layout_matches_package():
    params = pkg_params()
    assert params["WgtImageLines"] == model.IMAGE_LINES
    assert params["WgtImageBytes"] == model.IMAGE_BYTES == 139840
    assert params["LayerLines"] == model.LAYER_LINES
    assert params["GfLine"] == model.GF_LINE
    assert params["WoutLine"] == model.WOUT_LINE
    for name, ours in (("OffWq", model.OFF_WQ), ("OffWk", model.OFF_WK), ("OffWv", model.OFF_WV),
                       ("OffWo", model.OFF_WO), ("OffG2", model.OFF_G2), ("OffW1", model.OFF_W1),
                       ("OffW2", model.OFF_W2)):
        assert params[name] == ours, name
    assert params["KvPages"] == model.KV_PAGES


def test_image_round_trip(weights):
    image = weights.to_image()
    assert model.Weights.from_image(image).to_image() == image
    # the first bytes of layer 0's Wq row 1 start on their own line
    start = (model.LAYER_BASE + model.OFF_WQ + 2) * model.LINE_BYTES
    assert image[start:start + 64] == weights.layers[0].wq[1].tobytes()
    start = model.WOUT_LINE * model.LINE_BYTES
    assert image[start:start + 64] == weights.wout[0].tobytes()


def test_image_line_byte_order(weights):
    image = weights.to_image()
    data, check = model.image_line(image, 7)
    assert data.to_bytes(32, "little") == image[7 * 32:8 * 32]
    assert check == secded.encode_line([int.from_bytes(image[7 * 32 + 8 * w:7 * 32 + 8 * w + 8], "little")
                                        for w in range(4)])[1]


# FAST PATHS AGAINST THE RULES MODULE
def test_dot_rows_matches_rules():
    rng = random.Random(4)
    matrix = [[rng.randrange(256) for _ in range(64)] for _ in range(8)]
    vector = [rng.randrange(256) for _ in range(64)]
    assert model.dot_rows(matrix, vector) == [lns8.dot(row, vector) for row in matrix]


def test_attend_fast_matches_rules():
    rng = random.Random(6)
    for _ in range(300):
        blocks = []
        for _ in range(rng.randint(1, 8)):
            block = []
            for _ in range(rng.randint(0, 17)):
                score = rng.randint(-(12 << 18), 12 << 18)
                key_ok = rng.random() > 0.1
                value_ok = rng.random() > 0.1
                values = [rng.randrange(256) for _ in range(16)]
                block.append((score, key_ok, values, value_ok))
            blocks.append(block)
        blocks.append([(rng.randint(-(4 << 18), 4 << 18), True, [0x40 + 8] * 16, True)])
        assert model.attend_fast(blocks) == lns8.attend(blocks)
    equal = [[(5 << 18, True, [lns8.encode(0, 16)] * 16, True)] * 16] * 8
    assert model.attend_fast(equal) == lns8.attend(equal)


# NETWORK
def test_silent_frame_is_floor(weights):
    out = model.network(weights, bytes([lns8.ZERO]) * 64)
    assert out.codes == [lns8.MASK_FLOOR] * 64
    assert out.z == [0] * 64
    db = float_model.FloatModel(weights).frame(0, bytes([lns8.ZERO]) * 64)
    assert np.allclose(db, 20 * np.log10(0.5))


def test_first_frame_uses_own_slot_only(weights, feats):
    engine = loaded(weights)
    out = engine.frame(0, feats[0])
    assert out.net_codes == model.network(weights, feats[0]).codes
    # first network frame after the load has fade index 1 from unity
    assert out.codes == [lns8.fade_in(0, net, 1) for net in out.net_codes]
    assert not out.fallback


def test_short_frame_padded_with_zero(weights, feats):
    engine = loaded(weights)
    padded = feats[3][:32] + bytes([lns8.ZERO]) * 32
    out = engine.frame(5, padded, bad=True)
    assert engine.counters["EvFrameBad"] == 1
    assert out.net_codes == model.network(weights, padded).codes


# ENGINE FRAME FLOW
def test_reset_state_is_bypass_with_unity():
    engine = model.Engine()
    for seq in range(3):
        out = engine.frame(seq, bytes(64))
        assert out.fallback and out.codes == [0] * 64 and out.data == bytes(64)
    assert engine.kv.window(0) == []


def test_fallback_decays_to_unity(weights, feats):
    engine = loaded(weights)
    for seq in range(20):
        engine.frame(seq, feats[seq])
    start = list(engine.last)
    engine.start_load()
    for step in range(1, 10):
        out = engine.frame(20 + step, feats[step])
        assert out.fallback
        assert out.codes == [min(code + step, 0) for code in start]


def test_fade_in_after_reload(weights, feats):
    engine = loaded(weights)
    engine.frame(0, feats[0])
    engine.start_load()
    engine.frame(1, feats[1])
    image = weights.to_image()
    assert engine.finish_load(image, zlib.crc32(image))
    previous = list(engine.last)
    for k in range(1, 10):
        out = engine.frame(1 + k, feats[1 + k])
        assert out.codes == [lns8.fade_in(p, n, min(k, 8)) for p, n in zip(previous, out.net_codes)]
        previous = out.codes


@pytest.mark.xfail(strict=True, reason="known issue: fade_in follows a moving network mask in jumps")
def test_fade_in_steps_at_most_one_code(weights, feats):
    # After recovery every band must move at most one code a frame until it meets the
    # network's mask. fade_in clamps to a shrinking reach around the current network
    # code, so a band whose network code moves during the fade-in jumps.
    engine = loaded(weights)
    engine.frame(0, feats[0])
    engine.start_load()
    engine.frame(1, feats[1])
    image = weights.to_image()
    engine.finish_load(image, zlib.crc32(image))
    previous = list(engine.last)
    for k in range(1, 8):
        out = engine.frame(1 + k, feats[1 + k])
        assert all(abs(a - b) <= 1 for a, b in zip(out.codes, previous))
        previous = out.codes


def test_deadline_abort_skips_kv_write(weights, feats):
    engine = loaded(weights)
    for seq in range(5):
        engine.frame(seq, feats[seq])
    pool = set(engine.kv.free)
    out = engine.frame(5, feats[5], abort=True)
    assert out.fallback and engine.bypass
    assert engine.counters["EvDeadline"] == 1
    assert 5 not in engine.kv.window(0)
    assert set(engine.kv.free) == pool
    image = weights.to_image()
    engine.start_load()
    engine.finish_load(image, zlib.crc32(image))
    out = engine.frame(6, feats[6])
    assert all(5 not in head for layer in out.window for head in layer)
    assert all(set(head) == {0, 1, 2, 3, 4} for layer in out.window for head in layer)


def test_load_failures(weights):
    engine = model.Engine()
    image = weights.to_image()
    assert not engine.finish_load(image, zlib.crc32(image) ^ 1)
    assert engine.counters["EvCrcFail"] == 1 and engine.bypass
    assert not engine.finish_load(image, zlib.crc32(image), axi_error=True)
    assert engine.counters["EvAxiErr"] == 1 and engine.bypass
    assert engine.finish_load(image, zlib.crc32(image))
    assert not engine.bypass


def test_reset_keeps_ram(weights, feats):
    engine = loaded(weights)
    for seq in range(3):
        engine.frame(seq, feats[seq])
    wgt = dict(engine.wgt_ram)
    k_ram = dict(engine.kv.k_ram)
    engine.reset()
    assert engine.wgt_ram == wgt and engine.kv.k_ram == k_ram
    assert engine.bypass and engine.last == [0] * 64
    assert engine.kv.free == set(range(40)) and not engine.kv.retired
    assert all(v == 0 for v in engine.counters.values())


def test_weight_ce_counted_and_written_back(weights, feats):
    engine = loaded(weights)
    clean = engine.wgt_ram[900]
    engine.inject_weight(900, data_bits=[77])
    out = engine.frame(0, feats[0])
    assert not out.fallback
    assert engine.counters["EvWCe"] == 1
    assert engine.wgt_ram[900] == clean
    engine.frame(1, feats[1])
    assert engine.counters["EvWCe"] == 1
    assert out.net_codes == model.network(weights, feats[0]).codes


def test_weight_ue_aborts_and_bypasses(weights, feats):
    engine = loaded(weights)
    engine.frame(0, feats[0])
    engine.inject_weight(model.LAYER_BASE + 3 * model.LAYER_LINES + model.OFF_W2 + 5, data_bits=[1, 2])
    out = engine.frame(1, feats[1])
    assert out.fallback and engine.bypass
    assert engine.counters["EvWUe"] == 1
    assert 1 not in engine.kv.window(0)
    assert engine.frame(2, feats[2]).fallback


def test_scrubber_ue_bypasses_next_frame(weights, feats):
    engine = loaded(weights)
    engine.inject_weight(10, check_bits=[0, 1])
    engine.scrub()
    assert engine.counters["EvWScrubUe"] == 1
    assert engine.frame(0, feats[0]).fallback


def counts(engine, *names):
    return [engine.counters[name] for name in names]


def reload(engine, weights):
    image = weights.to_image()
    engine.start_load()
    return engine.finish_load(image, zlib.crc32(image))


def test_scrubber_ue_reported_once(weights, feats):
    engine = loaded(weights)
    engine.frame(0, feats[0])
    engine.inject_weight(2000, data_bits=[64 + 9, 64 + 40])
    engine.scrub()
    assert counts(engine, "EvWScrubUe", "EvWUe") == [1, 0]
    assert engine.log == [("EvWScrubUe", 0, None, None, 2000, 1, 0)]
    assert not engine.weights_valid and engine.scrub_position == 2000

    # the scrubber stays stopped and frames are fallback masks that read no weight
    for seq in range(1, 6):
        engine.scrub()
        assert engine.frame(seq, feats[seq]).fallback
    assert len(engine.log) == 1 and sum(engine.counters.values()) == 1

    # a failed load keeps it stopped, a good one restarts it at line 0
    image = weights.to_image()
    engine.start_load()
    assert not engine.finish_load(image, zlib.crc32(image) ^ 1)
    engine.scrub()
    assert counts(engine, "EvWScrubUe", "EvCrcFail") == [1, 1] and engine.scrub_position == 0
    assert reload(engine, weights)
    clean = engine.wgt_ram[400]
    engine.inject_weight(400, data_bits=[128 + 3])
    engine.scrub(range(401))
    assert engine.counters["EvWCe"] == 1 and engine.wgt_ram[400] == clean
    assert engine.log[-1] == ("EvWCe", 0, None, None, 400, 2, 5)
    assert engine.wgt_ram[2000] == model.image_line(image, 2000)
    assert not engine.frame(6, feats[6]).fallback


def test_stream_ue_reported_once(weights, feats):
    engine = loaded(weights)
    engine.frame(0, feats[0])
    line = model.LAYER_BASE + model.LAYER_LINES + model.OFF_W1 + 9
    engine.inject_weight(line, data_bits=[128 + 11, 128 + 50])
    assert engine.frame(1, feats[1]).fallback
    assert engine.log == [("EvWUe", 0, None, None, line, 2, 1)]
    assert not engine.weights_valid
    for seq in range(2, 6):
        engine.scrub()
        assert engine.frame(seq, feats[seq]).fallback
    assert counts(engine, "EvWUe", "EvWScrubUe") == [1, 0] and len(engine.log) == 1
    assert reload(engine, weights) and engine.scrub_position == 0
    assert not engine.frame(6, feats[6]).fallback
    assert engine.counters["EvWUe"] == 1


def test_weight_ce_counted_once_per_line(weights, feats):
    engine = loaded(weights)
    engine.inject_weight(900, data_bits=[64 + 5, 192 + 7])
    engine.frame(0, feats[0])
    assert engine.counters["EvWCe"] == 1 and engine.log[-1][4:6] == (900, 1)
    engine.inject_weight(901, data_bits=[200], check_bits=[3])
    engine.scrub([901])
    assert engine.counters["EvWCe"] == 2 and engine.log[-1][4:6] == (901, 0)


def test_weight_write_back_drops_found_by_scrubber(weights, feats):
    engine = loaded(weights)
    engine.frame(0, feats[0])
    first = model.LAYER_BASE + model.OFF_WQ + 20
    lines = list(range(first, first + 10))
    clean = {line: engine.wgt_ram[line] for line in lines}
    for index, line in enumerate(lines):
        engine.inject_weight(line, data_bits=[64 * (index % 4) + 17])
    raw = {line: engine.wgt_ram[line] for line in lines}
    out = engine.frame(1, feats[1])
    assert not out.fallback and out.net_codes is not None
    assert engine.counters["EvWCe"] == 10
    dropped = lines[5:]
    engine.drop_write_backs(dropped)
    assert engine.counters["EvWWbDrop"] == 5
    assert engine.log[-5:] == [("EvWWbDrop", 0, None, None, line, lines.index(line) % 4, 1) for line in dropped]
    assert all(engine.wgt_ram[line] == clean[line] for line in lines[:5])
    assert all(engine.wgt_ram[line] == raw[line] for line in dropped)

    # the next scrub pass corrects exactly the dropped lines
    engine.scrub()
    assert engine.counters["EvWCe"] == 15 and engine.weights_valid
    assert [entry[4] for entry in engine.log[-5:]] == dropped
    assert all(engine.wgt_ram[line] == clean[line] for line in lines)
    engine.frame(2, feats[2])
    assert engine.counters["EvWCe"] == 15


def test_write_back_reread_finds_ue(weights, feats):
    engine = loaded(weights)
    engine.frame(0, feats[0])
    line = 60
    engine.inject_weight(line, data_bits=[128 + 9])
    raw = engine.wgt_ram[line]
    assert not engine.frame(1, feats[1]).fallback
    assert engine.counters["EvWCe"] == 1

    # a second bit in the same word before the re-read
    engine.flip_before_write_back(line, data_bits=[128 + 40])
    assert counts(engine, "EvWCe", "EvWScrubUe", "EvWUe") == [1, 1, 0]
    assert engine.log[-1] == ("EvWScrubUe", 0, None, None, line, 2, 1)
    assert engine.wgt_ram[line] == (raw[0] ^ 1 << (128 + 40), raw[1])
    assert not engine.weights_valid
    for seq in range(2, 5):
        engine.scrub()
        assert engine.frame(seq, feats[seq]).fallback
    assert len(engine.log) == 2
    assert reload(engine, weights)
    assert not engine.frame(5, feats[5]).fallback
    assert counts(engine, "EvWCe", "EvWScrubUe", "EvWUe") == [1, 1, 0]


def test_write_back_reread_still_correctable(weights, feats):
    engine = loaded(weights)
    clean = engine.wgt_ram[61]
    engine.inject_weight(61, data_bits=[9])
    engine.frame(0, feats[0])
    engine.flip_before_write_back(61, data_bits=[64 + 3])
    assert engine.wgt_ram[61] == clean and engine.weights_valid
    assert counts(engine, "EvWCe", "EvWScrubUe") == [1, 0]
    engine.frame(1, feats[1])
    assert engine.counters["EvWCe"] == 1


def test_sequence_gaps(weights, feats):
    engine = loaded(weights)
    engine.frame(100, feats[0])
    engine.frame(101, feats[1])
    engine.frame(101 + 128, feats[2])      # gap of 127
    assert engine.counters["EvSeqGap"] == 1 and engine.counters["EvSeqFlush"] == 0
    out = engine.frame(230 + 128, feats[3])  # gap of exactly 128
    assert engine.counters["EvSeqFlush"] == 1
    assert all(head == [] for layer in out.window for head in layer)
    engine.frame(200, feats[4])              # backward step
    assert engine.counters["EvSeqBack"] == 1
    out = engine.frame(201, feats[5])
    assert all(head == [200] for layer in out.window for head in layer)
    out = engine.frame(60000, feats[6], flush=True)
    assert engine.counters["EvSeqFlush"] == 1 and engine.counters["EvSeqBack"] == 1
    assert all(head == [] for layer in out.window for head in layer)


# KV CACHE ERRORS
def run_frames(engine, feats, seqs):
    out = None
    for seq in seqs:
        out = engine.frame(seq, feats[seq % len(feats)])
    return out


def test_kv_ce_in_closed_page_written_back(weights, feats):
    engine = loaded(weights)
    run_frames(engine, feats, range(40))
    page = engine.kv.closed_page(2, 0)
    clean = engine.kv.v_ram[(page, 12)]
    engine.inject_kv("v", page, 12, data_bits=[130])
    engine.frame(40, feats[40])
    assert engine.counters["EvKvCe"] == 1
    assert engine.kv.v_ram[(page, 12)] == clean
    engine.frame(41, feats[41])
    assert engine.counters["EvKvCe"] == 1 and engine.counters["EvKvRetire"] == 0


def test_kv_write_back_queue_drops(weights, feats):
    engine = loaded(weights)
    run_frames(engine, feats, range(40))
    page = engine.kv.closed_page(0, 0)
    for line in range(10):
        engine.inject_kv("k", page, line, data_bits=[3])
    engine.frame(40, feats[40])
    assert engine.counters["EvKvCe"] == 10
    assert engine.counters["EvKvWbDrop"] == 2
    engine.frame(41, feats[41])
    assert engine.counters["EvKvCe"] == 12


def test_kv_ue_in_closed_page_remaps(weights, feats):
    engine = loaded(weights)
    run_frames(engine, feats, range(40))
    page = engine.kv.closed_page(1, 1)             # logical page 1, frames 16..31
    engine.inject_kv("k", page, 2 * 8 + 3, data_bits=[200, 201])  # head 2, slot 7
    out = engine.frame(40, feats[40])
    assert engine.counters["EvKvUe"] == 1 and engine.counters["EvKvRetire"] == 1
    assert page in engine.kv.retired
    assert engine.kv.closed_page(1, 1) not in (None, page)
    assert 23 not in out.window[1][2] and 23 in out.window[1][1]
    out = engine.frame(41, feats[41])
    assert all(23 not in head for head in out.window[1])
    assert 23 in out.window[0][0]
    engine.kv.check()


def test_double_error_in_write_page_on_rotation(weights, feats):
    engine = loaded(weights)
    run_frames(engine, feats, range(20))
    page = engine.kv.ping_page(3)                 # the write copy of frame 19
    engine.inject_kv("v", page, 8 + 1, data_bits=[0, 1])  # head 1, slot 2 (frame 18)
    engine.frame(20, feats[20])
    assert page in engine.kv.retired and page not in engine.kv.free
    mask = engine.kv.tables[3].ping.mask
    assert not mask >> 2 & 1 and mask >> 4 & 1
    engine.kv.check()


def test_double_error_in_write_page_with_abort(weights, feats):
    engine = loaded(weights)
    run_frames(engine, feats, range(20))
    page = engine.kv.ping_page(3)
    engine.inject_kv("v", page, 8 + 1, data_bits=[0, 1])
    engine.frame(20, feats[20], abort=True)
    assert page in engine.kv.retired
    ping = engine.kv.tables[3].ping
    assert ping.page != page and not ping.mask >> 2 & 1 and ping.mask >> 3 & 1
    assert ping.mask >> 4 == 0
    engine.kv.check()


def test_pool_exhaustion_shortens_window(weights, feats):
    engine = loaded(weights)
    run_frames(engine, feats, range(130))
    seq = 130
    for _ in range(10):
        entry = engine.kv.tables[0].closed[0]
        slot = min(s for s in range(16) if entry.mask >> s & 1)
        # two bits in the first word of a valid slot, head 0
        bit = 128 * (slot % 2)
        engine.inject_kv("k", entry.page, slot // 2, data_bits=[bit, bit + 1])
        engine.frame(seq, feats[seq % 200])
        engine.kv.check()
        seq += 1
    assert len(engine.kv.retired) == 10
    run_frames(engine, feats, range(seq, seq + 40))
    engine.kv.check()
    # 30 usable pages for 36 in a full frame: the later layers give up closed pages
    sizes = [len(engine.kv.window(layer)) for layer in range(4)]
    assert min(sizes) < 113, sizes
    assert len(engine.kv.free) == 0 or sum(len(t.closed) for t in engine.kv.tables) < 28


# KV CACHE ALONE: RANDOM COMMANDS
def check_block_order(table, beats, head):
    """Pages oldest first, then the ping; lines in order, both halves, valid slots only."""
    pages = [entry.page for entry in table.closed] + ([table.ping.page] if table.ping else [])
    masks = {entry.page: entry.mask for entry in table.closed}
    if table.ping:
        masks[table.ping.page] = table.ping.mask
    expected = []
    for page in pages:
        for pair in range(8):
            if masks[page] >> (2 * pair) & 3:
                expected += [(page, head * 8 + pair, 2 * pair), (page, head * 8 + pair, 2 * pair + 1)]
    assert [(b.page, b.line, b.slot) for b in beats[:-1]] == expected
    for index, beat in enumerate(beats[:-1]):
        following = beats[index + 1]
        closes = following.own and beat.page == (table.ping.page if table.ping else None)
        last_of_page = following.page != beat.page and not closes
        assert beat.block_last == last_of_page


def kv_random_run(seed, steps, inject_from):
    rng = random.Random(seed)
    kv = model.KvCache()
    stored = {}
    suspect = set()
    seq = rng.randrange(1 << 16)
    expected_next = None
    for step in range(steps):
        roll = rng.random()
        if expected_next is None:
            gap = 0
        elif roll < 0.8:
            gap = 0
        elif roll < 0.95:
            gap = rng.choice([1, 2, 15, 16, 111, 112, 126, 127])
        else:
            gap = rng.choice([128, 200, 40000])
        if expected_next is not None:
            seq = (expected_next + gap) % (1 << 16)
        flush = gap >= 128 or rng.random() < 0.01
        kv.begin(seq, flush)
        kv.check()
        if flush:
            stored = {}
        expected_next = (seq + 1) % (1 << 16)

        # error injection into pages being read
        if step >= inject_from and rng.random() < 0.2:
            layer = rng.randrange(4)
            table = kv.tables[layer]
            entries = list(table.closed) + ([table.ping] if table.ping else [])
            if entries:
                entry = rng.choice(entries)
                line = rng.randrange(32)
                ram = rng.choice([kv.k_ram, kv.v_ram])
                if (entry.page, line) in ram:
                    bits = rng.sample(range(256), rng.choice([1, 2]))
                    flip(ram, entry.page, line, bits)
                    for slot in (2 * (line % 8), 2 * (line % 8) + 1):
                        suspect.add((layer, (entry.lpage * 16 + slot) % (1 << 16)))

        own = {}
        for layer in range(4):
            key = bytes(rng.randrange(256) for _ in range(64))
            value = bytes(rng.randrange(256) for _ in range(64))
            own[layer] = (key, value)
            streams = kv.pass_layer(layer, key, value)
            for head, (k_beats, v_beats) in enumerate(streams):
                assert k_beats[-1].own and k_beats[-1].pass_last and k_beats[-1].block_last
                assert k_beats[-1].data == key[16 * head:16 * head + 16]
                assert sum(b.pass_last for b in k_beats) == 1
                check_block_order(kv.tables[layer], k_beats, head)
                for k_beat, v_beat in zip(k_beats[:-1], v_beats[:-1]):
                    assert k_beat.slot == v_beat.slot and k_beat.head == head
                    frame = (k_beat.lpage * 16 + k_beat.slot) % (1 << 16)
                    age = (seq - frame) % (1 << 16)
                    if k_beat.ok:
                        # never a future frame, never outside the window
                        assert 1 <= age < 128
                        assert (seq >> 4) - (frame >> 4) & 0xFFF < 8
                        assert (layer, frame) in stored
                        assert k_beat.data == stored[(layer, frame)][0][16 * head:16 * head + 16]
                    if v_beat.ok:
                        assert k_beat.ok
                        assert v_beat.data == stored[(layer, frame)][1][16 * head:16 * head + 16]
        kv.check_no_write_read()
        with_pong = [layer for layer in range(4) if kv.tables[layer].pong is not None]
        if rng.random() < 0.85:
            kv.commit()
            for layer in with_pong:
                stored[(layer, seq)] = own[layer]
        else:
            kv.skip()
        kv.check()
    return kv, suspect


def test_kv_random_commands_clean():
    for seed in range(3):
        kv, _ = kv_random_run(seed, 400, inject_from=10 ** 9)
        assert not kv.retired
        assert kv.counters["EvKvUe"] == 0


def test_kv_random_commands_with_errors():
    for seed in range(10, 14):
        kv, _ = kv_random_run(seed, 400, inject_from=50)
        assert kv.counters["EvKvCe"] + kv.counters["EvKvUe"] > 0


@pytest.mark.parametrize("slot", [0, 15])
@pytest.mark.parametrize("gap", [112, 127, 128])
def test_kv_gap_from_slot(slot, gap):
    kv = model.KvCache()
    seq = 16 * 20 + slot - 140
    for _ in range(140):
        kv.begin(seq)
        for layer in range(4):
            kv.pass_layer(layer, bytes(64), bytes(64))
        kv.commit()
        kv.check()
        seq += 1
    kv.begin(seq - 1 + gap, flush=gap >= 128)
    kv.check()
    for layer in range(4):
        kv.pass_layer(layer, bytes(64), bytes(64))
    kv.commit()
    kv.check()
    frames = kv.window(0)
    assert all(1 <= (seq - 1 + gap - f) % (1 << 16) < 128 for f in frames if f != seq - 1 + gap)


# FLOAT MODEL
def test_onnx_and_numpy_agree(weights, feats):
    engine = loaded(weights)
    floats = float_model.FloatModel(weights)
    for seq in range(20):
        out = engine.frame(seq, feats[seq])
        floats.frame(seq, feats[seq], out.window)
    assert floats.worst_db <= float_model.AGREE_DB


def test_float_rmsnorm_zero():
    assert not np.any(float_model._rmsnorm(np.zeros(64, dtype=np.float32), np.ones(64, dtype=np.float32)))


def test_short_accuracy_run(weights, feats):
    engine = loaded(weights)
    floats = float_model.FloatModel(weights)
    errors = []
    for seq in range(30):
        out = engine.frame(seq, feats[seq])
        errors.append(float_model.code_to_db(out.net_codes) - floats.frame(seq, feats[seq], out.window))
    errors = np.array(errors)
    assert np.sqrt(np.mean(errors ** 2)) <= 0.5
    assert np.max(np.abs(errors)) <= 2.0


def test_never_written_lines_are_ignored(weights, feats):
    # RAM after power-up: random data and check bits in every KV line
    rng = random.Random(8)
    dirty = loaded(weights)
    for page in range(model.KV_PAGES):
        for line in range(model.PAGE_LINES):
            dirty.kv.k_ram[(page, line)] = (rng.getrandbits(256), rng.getrandbits(32))
            dirty.kv.v_ram[(page, line)] = (rng.getrandbits(256), rng.getrandbits(32))
    clean = loaded(weights)
    for seq in range(40):
        assert dirty.frame(seq, feats[seq]) == clean.frame(seq, feats[seq])
    assert all(count == 0 for count in dirty.counters.values())
