import operator
from collections import deque

import bf_regs as regs
import bf_rules as rules

TAPS = rules.TAPS
BEAM_TAPS = rules.BEAM_TAPS
SLOTS = rules.JBUF_SLOTS
FRAME = rules.FRAME_TICKS
MASK16 = rules.MASK16
MASK24 = rules.MASK24
MASK32 = rules.MASK32
COEF_MAX = (1 << (rules.COEF_W - 1)) - 1
COEF_MIN = -(1 << (rules.COEF_W - 1))
FQ_MAX = (1 << (rules.FILTER_COEF_W - 1)) - 1
FQ_MIN = -(1 << (rules.FILTER_COEF_W - 1))
FQ_HALF = 1 << (rules.FILTER_COEF_SHIFT - 1)
COUNT_MAX = MASK32
CYCLES_MAX = (1 << rules.COUNT_W) - 1
SILENCE_MAX = 255
MEAS_MAX = 255
RUN_MAX = 16
OUTLIER_LIMIT = 4
HISTORY_DEPTH = 64
GAIN_SHIFTS = (regs.GAIN_KP_ACQ_SHIFT, regs.GAIN_KI_ACQ_SHIFT, regs.GAIN_KP_SHIFT, regs.GAIN_KI_SHIFT)
AMBIGUITY_CYCLES = 256

OFF = rules.LINK_OFF
ACQUIRE = rules.LINK_ACQUIRE
LOCKED = rules.LINK_LOCKED
LOST = rules.LINK_LOST

LOCAL = rules.MODE_LOCAL
BINAURAL = rules.MODE_BINAURAL
BYPASS = rules.MODE_BYPASS

RESET_SETTINGS = regs.SETTINGS_REGS[regs.SETTINGS][1]

_mul = operator.mul


class Pending:
    __slots__ = ("epoch", "settings", "frame", "own")

    def __init__(self, epoch, settings, frame, own):
        self.epoch = epoch
        self.settings = settings
        self.frame = frame
        self.own = own

    def __repr__(self):
        return f"Pending(epoch={self.epoch:#x}, settings={self.settings:#x}, frame={self.frame}, own={self.own})"


class TickRecord:
    __slots__ = ("n", "y", "y_delayed", "x_delayed", "v", "v_valid", "b", "z", "o", "mode",
                 "fade_k", "link_state", "theta", "epsilon", "read_int", "read_frac", "allowed",
                 "settings", "saturated")

    def __init__(self, *values):
        for name, value in zip(self.__slots__, values):
            setattr(self, name, value)


class BfModel:
    def __init__(self, queue_cycles=0):
        self.queue_cycles = queue_cycles
        self.reset()

    # STATE AFTER RESET AND CLEAR WALK
    def reset(self):
        self.regs = {addr: reset for addr, (_, reset) in regs.SETTINGS_REGS.items()}
        self.irq_status = 0
        self.counters = {name: 0 for name in regs.COUNTERS.values()}
        self.theta_frac_copy = 0
        self.coef_front = [0] * BEAM_TAPS
        self.coef_rear = [0] * BEAM_TAPS
        self.w = [0] * TAPS
        self.wq = [0] * TAPS

        # Histories are newest first, so x[n - k] is at k and b[n - k] at k.
        self.x_front = [0] * BEAM_TAPS
        self.x_rear = [0] * BEAM_TAPS
        self.store_y = [0] * SLOTS
        self.store_x = [0] * SLOTS
        self.store_pointer = 0  # transfers since reset, modulo 256
        self.frame_buffer = [0] * FRAME
        self.prev_frame_buffer = [0] * FRAME
        self.b_hist = [0] * (TAPS + 1)
        self.b_valid = [False] * (TAPS + 1)
        self.b_invalid = TAPS  # invalid entries among b[n - 63] .. b[n]
        self.power = 0
        self.step_allowed = False
        self.step_mantissa = 0
        self.step_shift = 0
        self.step_leak = 0

        # (cycle, TICK_COUNT after, cycle of the last transfer)
        self.time_history = deque([(float("-inf"), 0, None)], maxlen=HISTORY_DEPTH)
        self.last_transfer = None

        self.jb_data = [0] * SLOTS
        self.jb_valid = [False] * SLOTS
        self.free_mark = None  # W up to which slots have been freed

        self.link_state = OFF
        self.snapped = False
        self.theta = 0
        self.epsilon = 0
        self.latency = 0
        self.meas_count = 0
        self.run = 0
        self.outlier_run = 0
        self.silence = 0
        self.tx_table = [None] * 8
        self.rx_table = [None] * 8
        self.last_seq = None
        self.newest = None  # (seq, rx time) of the newest accepted packet
        self.echo = None  # (seq, rx time) of the packet that was newest before it
        self.prev = None  # (seq, tx time) of the last packet whose first word left
        self.suspect = False  # a restart candidate was dropped
        self.nonfresh_seen = False
        self.peer_epochs = 0

        self.active = (0, RESET_SETTINGS)
        self.pending = None
        self.fresh = True
        self.confirmed = False
        self.held = None  # settings of a held PROPOSE
        self.held_wait = 0
        self.peer_counter = 0

        self.fade_target = LOCAL
        self.fade_from = LOCAL
        self.fade_k = rules.FADE_TICKS

        self.staged = []
        self.queued = []  # (ready cycle, transfer cycle, packet)
        self.waiting = None
        self.in_progress = None
        self.tx_sent = []
        self.tx_ambiguous = False
        self.outputs = []
        self.last = None
        self.w_now = None
        self.read_now = None

    # SMALL HELPERS
    def _count(self, name, amount=1):
        self.counters[name] = min(self.counters[name] + amount, COUNT_MAX)

    @property
    def side(self):
        return (self.regs[regs.CTRL] >> 1) & 1

    @property
    def link_en(self):
        return bool(self.regs[regs.CTRL] & regs.CTRL_LINK_EN)

    @property
    def delay(self):
        return self.regs[regs.DELAY]

    def _link_timeout(self):
        return self.regs[regs.LINK_TIMEOUT] or 1

    def irq_line(self):
        return bool(self.irq_status & self.regs[regs.IRQ_ENABLE])

    def effective_mode(self):
        return self.fade_target

    # TIME BASE
    def local_time(self, cycle):
        """The 32-bit local time in `cycle`, from the recent transfers and TICK_COUNT."""
        for entry_cycle, entry_count, entry_transfer in reversed(self.time_history):
            if entry_cycle <= cycle:
                tick_count, transfer = entry_count, entry_transfer
                break
        else:
            raise ValueError(f"cycle {cycle} is older than the time history")
        cycles = CYCLES_MAX if transfer is None else min(int(cycle - transfer), CYCLES_MAX)
        frac = rules.fraction(cycles, self.regs[regs.TICK_RECIP])
        return rules.local_time(tick_count - 1, frac)

    # LINK STATE
    def _clear_link(self):
        self.snapped = False
        self.jb_valid = [False] * SLOTS
        self.free_mark = None
        self.tx_table = [None] * 8
        self.rx_table = [None] * 8
        self.last_seq = None
        self.suspect = False
        self.nonfresh_seen = False
        self.prev = None
        self.newest = None
        self.echo = None
        self.outlier_run = 0

    def _enter_lost(self, restart=False):
        if self.link_state in (OFF, LOST):
            return
        self.link_state = LOST
        self._count("LINK_LOSSES")
        self.irq_status |= regs.IRQ_LINK_LOST
        if restart:
            self._count("RESTARTS")
            self.irq_status |= regs.IRQ_PEER_RESTART
        self._clear_link()

    def _enter_acquire(self):
        self.link_state = ACQUIRE
        self.silence = 0

    def _link_enable(self, enable):
        if enable:
            self._clear_link()
            self._enter_acquire()
        else:
            self._clear_link()
            self.link_state = OFF

    # AGREEMENT
    def _owns(self, epoch):
        return rules.epoch_owner(epoch) == self.side

    def _apply(self, epoch, settings):
        self.active = (epoch, settings)
        self.fresh = False
        self.irq_status |= regs.IRQ_APPLIED

    def _issue(self, settings):
        counter = (rules.epoch_counter(self.active[0]) + 1) & 0x7FFF
        epoch = rules.make_epoch(counter, self.side)
        frame = ((self.regs[regs.TICK_COUNT] >> rules.FRAME_SHIFT) + self.regs[regs.LEAD]) & MASK16
        self.pending = Pending(epoch, settings, frame, True)

    def _propose(self):
        """PSLVERR of a PROPOSE served between passes."""
        if self.pending is not None or self.held is not None:
            return True
        ahead = rules.counter_ahead(rules.epoch_counter(self.active[0]), self.peer_counter)
        if ahead >= rules.PROPOSE_SPAN:
            return True
        settings = self.regs[regs.SETTINGS]
        if self.link_en and not self.confirmed:
            self.held = settings
            self.held_wait = 0
        else:
            self._issue(settings)
        return False

    def _release_held(self):
        # A pending left by the peer wins over the held PROPOSE.
        if self.pending is not None:
            self.irq_status |= regs.IRQ_PROPOSAL_LOST
        else:
            self._issue(self.held)
        self.held = None

    def _newer_than_held(self, epoch):
        if not rules.epoch_newer(epoch, self.active[0]):
            return False
        return self.pending is None or rules.epoch_newer(epoch, self.pending.epoch)

    def _take_conflict(self, epoch, settings):
        """The non-owner of a pending's epoch takes the owner's settings."""
        pending = self.pending
        if pending is not None and epoch == pending.epoch and settings != pending.settings \
                and not self._owns(epoch):
            pending.settings = settings

    def _agree_packet(self, hdr, confirms):
        peer_fresh = hdr["fresh"]
        peer_active = (hdr["active_epoch"], hdr["active_settings"])
        peer_pending = None
        if hdr["pending_valid"]:
            peer_pending = Pending(hdr["pending_epoch"], hdr["pending_settings"], hdr["pending_frame"], False)

        if not peer_fresh:
            # fresh side takes the peer active
            if self.fresh:
                self._apply(*peer_active)
                if self.pending is not None and not rules.epoch_newer(self.pending.epoch, self.active[0]):
                    self.pending = None

            # peer active
            epoch, settings = peer_active
            if epoch == self.active[0]:
                if settings != self.active[1] and not self._owns(epoch):
                    self._apply(epoch, settings)
                    self._count("EPOCH_CONFLICTS")
            elif self._newer_than_held(epoch):
                self._apply(epoch, settings)
                self._count("LATE_APPLIES")
                self.pending = None
            else:
                self._take_conflict(epoch, settings)

        # peer pending
        if peer_pending is not None:
            epoch = peer_pending.epoch
            if self._newer_than_held(epoch):
                held = self.pending
                if held is None:
                    self.pending = peer_pending
                elif rules.epoch_counter(held.epoch) == rules.epoch_counter(epoch):
                    if held.own:
                        self.irq_status |= regs.IRQ_PROPOSAL_LOST
                    self.pending = peer_pending
                else:
                    self._apply(held.epoch, held.settings)
                    self._count("LATE_APPLIES")
                    self.pending = peer_pending
            else:
                self._take_conflict(epoch, peer_pending.settings)

        # peer counter and confirmation
        if not peer_fresh:
            newest = peer_active[0]
            if peer_pending is not None and rules.epoch_newer(peer_pending.epoch, newest):
                newest = peer_pending.epoch
            self.peer_counter = rules.epoch_counter(newest)
        if confirms:
            self.confirmed = True
            if self.held is not None:
                self._release_held()

    def _agree_tick(self, n, delay):
        # release of a held PROPOSE after its wait
        if self.held is not None and self.held_wait >= self._link_timeout():
            self._release_held()

        # apply point
        pending = self.pending
        if pending is None:
            return
        if pending.own:
            frame = (((n - delay) & MASK24) >> rules.FRAME_SHIFT) & MASK16
            due = rules.not_older(frame, pending.frame, rules.SEQ_W)
        elif self.link_state != LOCKED or self.read_now is None:
            due = True
        else:
            frame = (self.read_now >> rules.FRAME_SHIFT) & MASK16
            due = rules.not_older(frame, pending.frame, rules.SEQ_W)
        if due:
            self._apply(pending.epoch, pending.settings)
            self.pending = None

    # LOOP
    def _measure(self, hdr):
        if not (hdr["prev_valid"] and hdr["echo_valid"]):
            return False
        rx_entry = self.rx_table[hdr["prev_seq"] & 7]
        tx_entry = self.tx_table[hdr["echo_seq"] & 7]
        if rx_entry is None or rx_entry[0] != hdr["prev_seq"]:
            return False
        if tx_entry is None or tx_entry[0] != hdr["echo_seq"]:
            return False
        _, _, theta_meas, latency = rules.measurement(rx_entry[1], hdr["prev_tx_time"],
                                                      hdr["echo_rx_time"], tx_entry[1])
        return self.feed_measurement(theta_meas, latency)

    def feed_measurement(self, theta_meas, latency):
        """The loop's step for one complete measurement. Returns True for the snap."""
        if not self.snapped and self.link_state != ACQUIRE:
            return False
        self.latency = latency
        if not self.snapped:
            self.theta = theta_meas
            self.jb_valid = [False] * SLOTS
            self.free_mark = None
            self.snapped = True
            self.meas_count = 0
            self.run = 0
            self.outlier_run = 0
            return True

        self.meas_count = min(self.meas_count + 1, MEAS_MAX)
        error = rules.theta_error(theta_meas, self.theta)
        tolerance = self.regs[regs.TOLERANCE]
        if self.link_state == LOCKED and rules.is_outlier(error, tolerance >> regs.TOL_UNLOCK_SHIFT):
            self._count("OUTLIERS")
            self.outlier_run += 1
            if self.outlier_run >= OUTLIER_LIMIT:
                self._enter_lost()
            return False
        self.outlier_run = 0

        gains = self.regs[regs.LOOP_GAINS]
        acq_count = self.regs[regs.ACQ_COUNT]
        kp, ki = rules.gear_gains(rules.gear(self.meas_count, acq_count),
                                  *((gains >> shift) & regs.GAIN_MASK for shift in GAIN_SHIFTS))
        self.theta, self.epsilon = rules.loop_update(self.theta, self.epsilon, error, kp, ki)
        if rules.within_lock(error, tolerance & MASK16):
            self.run = min(self.run + 1, RUN_MAX)
        else:
            self.run = 0
        if self.link_state == ACQUIRE and self.meas_count >= acq_count and self.run == RUN_MAX:
            self.link_state = LOCKED
        return False

    # JITTER BUFFER
    def _in_window(self, remote):
        return 0 <= rules.serial_diff(remote, self.w_now, rules.TICK_W) < SLOTS

    def _write_frame(self, frame, samples, only_window):
        """Writes the invalid slots of a frame; returns the number written."""
        first = (frame << rules.FRAME_SHIFT) & MASK24
        written = 0
        for i, sample in enumerate(samples):
            remote = (first + i) & MASK24
            if only_window and not self._in_window(remote):
                continue
            slot = remote & (SLOTS - 1)
            if not self.jb_valid[slot]:
                self.jb_valid[slot] = True
                self.jb_data[slot] = sample
                written += 1
        return written

    def _free_slots(self, window):
        if self.free_mark is None:
            self.free_mark = window
            return
        moved = (window - self.free_mark) & MASK24
        if moved >= SLOTS:
            self.jb_valid = [False] * SLOTS
        else:
            valid = self.jb_valid
            for i in range(moved):
                valid[(self.free_mark + i) & (SLOTS - 1)] = False
        self.free_mark = window

    # PACKET PROCESSING
    def _process(self, rx_time, words, state):
        hdr = rules.parse_header(words)
        seq = hdr["seq"]

        # restart check
        candidate = False
        if self.snapped:
            expected = rules.expected_frame(rx_time, self.theta, self.latency)
            candidate = rules.restart_suspect(seq, expected)
        if hdr["fresh"] and self.nonfresh_seen and (
                self.last_seq is None or rules.newer(seq, self.last_seq, rules.SEQ_W)):
            candidate = True
        if candidate:
            if self.suspect:
                self._enter_lost(restart=True)
            else:
                self.suspect = True
            return
        self.suspect = False

        # acceptance
        self._count("RX_PACKETS")
        self.silence = 0
        if hdr["delay"] != self.delay:
            self.irq_status |= regs.IRQ_D_MISMATCH
        if not hdr["fresh"]:
            self.nonfresh_seen = True

        # classification
        window = self.w_now
        read_int = self.read_now
        klass = "in_order"
        newest = True
        if self.last_seq is not None:
            d = rules.serial_diff(seq, self.last_seq, rules.SEQ_W)
            if d == 1:
                klass = "in_order"
            elif d > 1:
                klass = "gap"
                self._count("RX_LOST_FRAMES", d - 1)
            elif d == 0:
                klass = "duplicate"
                newest = False
            else:
                newest = False
                if not self.snapped or window is None:
                    klass = "late"
                else:
                    first = (rules.nearest_frame(seq, read_int) << rules.FRAME_SHIFT) & MASK24
                    if rules.serial_diff(first, window, rules.TICK_W) < 0:
                        klass = "late"
                    elif all(self.jb_valid[(first + i) & (SLOTS - 1)] for i in range(FRAME)):
                        klass = "duplicate"
                    else:
                        klass = "reordered"
        if newest:
            self.last_seq = seq
            self.peer_epochs = (hdr["active_epoch"] | hdr["pending_epoch"] << 16) & MASK32
        if klass == "duplicate":
            self._count("RX_DUPLICATE")
        elif klass == "reordered":
            self._count("RX_REORDERED")
        late_counted = klass == "late"
        if late_counted:
            self._count("RX_LATE")

        # measurement, loop and RX table
        if newest:
            echoed = self.tx_table[hdr["echo_seq"] & 7]
            confirms = bool(hdr["echo_valid"]) and echoed is not None and echoed[0] == hdr["echo_seq"]
            state["snap"] |= self._measure(hdr)
            entry = self.rx_table[seq & 7]
            if entry is None or entry[0] != seq:
                self.rx_table[seq & 7] = (seq, rx_time)
            self.echo = self.newest
            self.newest = (seq, rx_time)

            # agreement
            self._agree_packet(hdr, confirms)

        # payload commit
        if not self.snapped or state["snap"] or window is None:
            return
        if klass in ("in_order", "gap", "reordered"):
            frame = rules.nearest_frame(seq, read_int)
            first = (frame << rules.FRAME_SHIFT) & MASK24
            offset = rules.serial_diff(first, window, rules.TICK_W)
            if 0 <= offset and offset + FRAME - 1 < SLOTS:
                self._write_frame(frame, rules.payload_samples(words[8:24]), False)
            elif not late_counted:
                self._count("RX_LATE")
        if hdr["redundant"]:
            frame = rules.nearest_frame((seq - 1) & MASK16, read_int)
            written = self._write_frame(frame, rules.payload_samples(words[24:40]), True)
            if written:
                self._count("RX_REFILLED")

    # TX SIDE
    def _flush_queue(self, cycle):
        while self.queued and self.queued[0][0] < cycle:
            _, transfer, packet = self.queued.pop(0)
            if self.waiting is not None:
                self._count("TX_REPLACED")
            self.waiting = (transfer, packet)

    def _header(self, packet):
        pending = packet["pending"]
        return rules.header_words(
            packet["side"], packet["fresh"],
            packet["redundant"] is not None, packet["link_state"], packet["seq"], packet["delay"],
            self.prev, packet["echo"], packet["active"], pending)

    def tx_offer(self, cycle):
        """Expected words of the packet whose first word is offered in `cycle`."""
        for _, transfer, _ in self.queued:
            if self.waiting is not None and transfer < cycle <= transfer + AMBIGUITY_CYCLES:
                self.tx_ambiguous = True
        self._flush_queue(cycle)
        if self.waiting is None:
            if not self.queued:
                raise AssertionError(f"TX offer in cycle {cycle} with no packet queued")
            _, transfer, packet = self.queued.pop(0)
        else:
            transfer, packet = self.waiting
            self.waiting = None
        words = rules.build_packet(self._header(packet), packet["payload"], packet["redundant"])
        self.in_progress = packet
        self.tx_sent.append(words)
        return words

    def tx_first(self, cycle):
        packet = self.in_progress
        if packet is None:
            raise AssertionError(f"TX first word in cycle {cycle} with no packet offered")
        if self.link_en:
            time = self.local_time(cycle)
            seq = packet["seq"]
            self.tx_table[seq & 7] = (seq, time)
            self.prev = (seq, time)

    def tx_last(self, cycle):
        if self.in_progress is None:
            raise AssertionError(f"TX last word in cycle {cycle} with no packet offered")
        self.in_progress = None
        self._count("TX_PACKETS")

    # RX SIDE
    def rx_packet(self, first_cycle, last_cycle, words):
        words = [word & MASK32 for word in words]
        failed = rules.check_packet(words)
        if failed == "length":
            self._count("RX_BAD_LENGTH")
        elif failed == "crc":
            self._count("RX_BAD_CRC")
        elif failed == "version":
            self._count("RX_BAD_VERSION")
        else:
            self.staged.append((last_cycle, self.local_time(first_cycle), words))

    # TICK
    def mic(self, cycle, x_front, x_rear):
        """One microphone transfer in `cycle`; returns the output sample of its tick."""
        self._flush_queue(cycle)
        n = self.regs[regs.TICK_COUNT]
        self.regs[regs.TICK_COUNT] = (n + 1) & MASK24
        self.last_transfer = cycle
        self.time_history.append((cycle, self.regs[regs.TICK_COUNT], cycle))
        self._count("TICKS")
        output = self._pass(n, rules.to_signed(x_front, 16), rules.to_signed(x_rear, 16), cycle)
        self.outputs.append(output)
        return output

    def _pass(self, n, x_front, x_rear, cycle):
        delay = self.delay

        # time base and link state
        if self.link_state == LOST:
            self._enter_acquire()

        # loop step and read position
        if self.snapped:
            self.theta = rules.theta_tick(self.theta, self.epsilon)
            read_int, read_frac = rules.read_position(n, delay, self.theta)
            self.read_now = read_int
            self.w_now = (read_int - rules.RS_CENTER) & MASK24
            self._free_slots(self.w_now)
        else:
            read_int = read_frac = None
            self.read_now = None
            self.w_now = None

        # staged packets
        state = {"snap": False}
        keep = []
        for entry in self.staged:
            if entry[0] >= cycle:
                keep.append(entry)
            elif self.link_state != OFF:
                self._process(entry[1], entry[2], state)
        self.staged = keep

        # silence and timeout
        frame_start = n & (FRAME - 1) == 0
        if frame_start:
            self.silence = min(self.silence + 1, SILENCE_MAX)
            if self.held is not None:
                self.held_wait = min(self.held_wait + 1, SILENCE_MAX)
            if self.link_state in (ACQUIRE, LOCKED) and self.silence >= self._link_timeout():
                self._enter_lost()

        # agreement
        self._agree_tick(n, delay)
        settings = self.active[1]
        mode, adapt, mu_shift, leak_shift, eta = rules.settings_fields(settings)
        if mode not in (LOCAL, BINAURAL, BYPASS):
            mode = LOCAL

        # effective mode and crossfade
        if mode == BINAURAL and self.link_state != LOCKED:
            mode = LOCAL
        if mode != self.fade_target:
            self.fade_from = self.fade_target
            self.fade_target = mode
            self.fade_k = 1
        elif self.fade_k < rules.FADE_TICKS:
            self.fade_k += 1

        # fixed beam
        saturated = False
        xf_hist = self.x_front
        xr_hist = self.x_rear
        xf_hist.insert(0, x_front)
        xf_hist.pop()
        xr_hist.insert(0, x_rear)
        xr_hist.pop()
        total = sum(map(_mul, self.coef_front, xf_hist)) + sum(map(_mul, self.coef_rear, xr_hist))
        y = rules.rnd(total, rules.BEAM_COEF_FRAC)
        if y > 32767 or y < -32768:
            y = rules.sat(y, 16)
            saturated = True

        # frame buffer and delay store
        position = n & (FRAME - 1)
        self.prev_frame_buffer[position] = self.frame_buffer[position]
        self.frame_buffer[position] = y
        # The store follows its own count of transfers, so a TICK_COUNT write never moves y_d.
        pointer = self.store_pointer
        self.store_y[pointer] = y
        self.store_x[pointer] = x_front
        y_delayed = self.store_y[(pointer - delay) & (SLOTS - 1)]
        x_delayed = self.store_x[(pointer - delay) & (SLOTS - 1)]
        self.store_pointer = (pointer + 1) & (SLOTS - 1)

        # resampler
        v = 0
        v_valid = False
        if self.w_now is not None:
            base = self.w_now
            slots = [(base + j) & (SLOTS - 1) for j in range(rules.RS_TAPS)]
            all_valid = all(self.jb_valid[slot] for slot in slots)
            if self.link_state == LOCKED:
                if all_valid:
                    samples = [self.jb_data[slot] for slot in slots]
                    acc = sum(map(_mul, rules.RS_TABLE[rules.rs_phase(read_frac)], samples))
                    v = rules.rnd(acc, rules.RS_SHIFT)
                    if v > 32767 or v < -32768:
                        v = rules.sat(v, 16)
                        saturated = True
                    v_valid = True
                else:
                    self._count("CONCEALED")

        # blocking signal and its power
        if v_valid:
            b = y_delayed - v
            if b > 32767 or b < -32768:
                b = rules.sat(b, 16)
                saturated = True
        else:
            b = 0
        b_hist = self.b_hist
        b_hist.insert(0, b)
        b_hist.pop()
        leaving = b_hist[TAPS]  # b[n - 64]
        self.power += b * b - leaving * leaving
        b_valid = self.b_valid
        b_valid.insert(0, v_valid)
        b_valid.pop()
        self.b_invalid += (not v_valid) - (not b_valid[TAPS])

        # update with the step of the previous tick
        if self.step_allowed:
            self._update()

        # filter
        acc = sum(map(_mul, self.wq, b_hist))
        z = y_delayed - rules.rnd(acc, rules.ACC_SHIFT)
        if z > 32767 or z < -32768:
            z = rules.sat(z, 16)
            saturated = True

        # step for the next pass
        allowed = bool(adapt) and self.fade_target == BINAURAL and self.b_invalid == 0
        self.step_allowed = allowed
        if allowed:
            self.step_mantissa, self.step_shift = rules.step(z, self.power, self.regs[regs.DELTA], mu_shift)
            self.step_leak = leak_shift

        # mix and crossfade
        o_to, sat_to = self._mix(self.fade_target, z, y_delayed, x_delayed, eta)
        saturated |= sat_to
        if self.fade_k < rules.FADE_TICKS:
            o_from, sat_from = self._mix(self.fade_from, z, y_delayed, x_delayed, eta)
            o = o_from + rules.rnd((o_to - o_from) * self.fade_k, rules.FADE_SHIFT)
            if o > 32767 or o < -32768:
                o = rules.sat(o, 16)
                saturated = True
            saturated |= sat_from
        else:
            o = o_to
        if saturated:
            self._count("SAT_OUTPUT")

        # frame end
        if n & (FRAME - 1) == FRAME - 1:
            if self.link_en:
                self._queue(n, cycle)

        self.last = TickRecord(
            n, y, y_delayed, x_delayed, v, v_valid, b, z, o, self.fade_target, self.fade_k,
            self.link_state, self.theta, self.epsilon, read_int, read_frac, allowed, settings, saturated)
        return o

    @staticmethod
    def _mix(mode, z, y_delayed, x_delayed, eta):
        base = z if mode == BINAURAL else x_delayed if mode == BYPASS else y_delayed
        if not eta:
            return base, False
        o = base + rules.rnd(eta * (x_delayed - base), rules.MIX_SHIFT)
        if o > 32767 or o < -32768:
            return rules.sat(o, 16), True
        return o, False

    def _update(self):
        mantissa = self.step_mantissa
        shift = self.step_shift
        leak_shift = self.step_leak
        window = self.b_hist[1:]
        if shift > 0:
            half = 1 << (shift - 1)
            if leak_shift:
                new = [w + ((mantissa * b + half) >> shift) - (w >> leak_shift) for w, b in zip(self.w, window)]
            else:
                new = [w + ((mantissa * b + half) >> shift) for w, b in zip(self.w, window)]
        else:
            scale = -shift
            if leak_shift:
                new = [w + ((mantissa * b) << scale) - (w >> leak_shift) for w, b in zip(self.w, window)]
            else:
                new = [w + ((mantissa * b) << scale) for w, b in zip(self.w, window)]
        if max(new) > COEF_MAX or min(new) < COEF_MIN:
            clipped = [rules.sat(value, rules.COEF_W) for value in new]
            self._count("SAT_UPDATE", sum(1 for a, b in zip(new, clipped) if a != b))
            new = clipped
        self.w = new
        self._requantize()

    def _requantize(self):
        wq = [(w + FQ_HALF) >> rules.FILTER_COEF_SHIFT for w in self.w]
        if max(wq) > FQ_MAX or min(wq) < FQ_MIN:
            wq = [rules.sat(value, rules.FILTER_COEF_W) for value in wq]
        self.wq = wq

    def _queue(self, n, cycle):
        redundant = bool(self.regs[regs.CTRL] & regs.CTRL_REDUNDANT)
        pending = self.pending
        packet = {
            "seq": (n >> rules.FRAME_SHIFT) & MASK16,
            "side": self.side,
            "fresh": self.fresh,
            "link_state": self.link_state,
            "delay": self.delay,
            "echo": self.echo,
            "active": self.active,
            "pending": (pending.epoch, pending.settings, pending.frame) if pending else None,
            "payload": list(self.frame_buffer),
            "redundant": list(self.prev_frame_buffer) if redundant else None,
        }
        self.queued.append((cycle + self.queue_cycles, cycle, packet))

    # REGISTERS
    def status(self):
        value = self.link_state | self.fade_target << regs.STATUS_MODE_SHIFT
        if self.fade_k < rules.FADE_TICKS:
            value |= regs.STATUS_FADING
        if self.fresh:
            value |= regs.STATUS_FRESH
        if self.pending is not None:
            value |= regs.STATUS_PENDING
            if self.pending.own:
                value |= regs.STATUS_PENDING_OWN
        if self.held is not None:
            value |= regs.STATUS_PROPOSE_HELD
        if self.snapped:
            value |= regs.STATUS_SNAPPED
        return value

    def _coef_read(self, addr):
        if addr < 0x10:
            return self.coef_front[addr] & MASK32
        if addr < 0x20:
            return self.coef_rear[addr - 0x10] & MASK32
        if 0x40 <= addr < 0x80:
            return self.w[addr - 0x40] & MASK32
        return None

    def _coef_write(self, addr, data):
        if addr < 0x10:
            self.coef_front[addr] = rules.to_signed(data, 16)
        elif addr < 0x20:
            self.coef_rear[addr - 0x10] = rules.to_signed(data, 16)
        elif 0x40 <= addr < 0x80:
            self.w[addr - 0x40] = rules.to_signed(data, 32)
            self._requantize()
        else:
            return False
        return True

    def read(self, addr):
        """Register value without side effects; None for an unmapped or write-only address."""
        addr &= regs.ADDR_MASK
        if addr == regs.ID:
            return regs.ID_VALUE
        if addr == regs.STATUS:
            return self.status()
        if addr == regs.IRQ_STATUS:
            return self.irq_status
        if addr == regs.ACTIVE:
            return self.active[1]
        if addr == regs.EPOCHS:
            return self.active[0] | ((self.pending.epoch << 16) if self.pending else 0)
        if addr == regs.PENDING:
            return self.pending.settings if self.pending else 0
        if addr == regs.PENDING_FRAME:
            return self.pending.frame if self.pending else 0
        if addr == regs.PEER:
            return self.peer_epochs
        if addr == regs.THETA_INT:
            return self.theta >> rules.THETA_FRAC
        if addr == regs.THETA_FRAC:
            return self.theta_frac_copy
        if addr == regs.EPSILON:
            return self.epsilon & MASK32
        if addr == regs.LATENCY:
            return self.latency & MASK32
        if addr == regs.COEF_DATA:
            return self._coef_read(self.regs[regs.COEF_ADDR])
        if addr in regs.COUNTERS:
            return self.counters[regs.COUNTERS[addr]]
        if addr in self.regs:
            return self.regs[addr]
        return None

    def apb_read(self, cycle, addr):
        """(PRDATA, PSLVERR) of a read completing in `cycle`."""
        addr &= regs.ADDR_MASK
        if addr == regs.PROPOSE:
            return 0, False
        if addr == regs.COEF_DATA:
            coef_addr = self.regs[regs.COEF_ADDR]
            self.regs[regs.COEF_ADDR] = (coef_addr + 1) & 0xFF
            value = self._coef_read(coef_addr)
            return (0, True) if value is None else (value, False)
        value = self.read(addr)
        if value is None:
            return 0, True
        if addr == regs.THETA_INT:
            self.theta_frac_copy = self.theta & MASK24
        return value, False

    def apb_write(self, cycle, addr, data):
        """Expected PSLVERR of a write completing in `cycle`."""
        addr &= regs.ADDR_MASK
        data &= MASK32
        if addr == regs.PROPOSE:
            return self._propose()
        if addr == regs.COEF_DATA:
            coef_addr = self.regs[regs.COEF_ADDR]
            self.regs[regs.COEF_ADDR] = (coef_addr + 1) & 0xFF
            return not self._coef_write(coef_addr, data)
        if addr == regs.IRQ_STATUS:
            self.irq_status &= ~data & regs.IRQ_ALL
            return False
        if addr not in regs.SETTINGS_REGS:
            return True
        mask = regs.SETTINGS_REGS[addr][0]
        value = data & mask
        link_en = self.link_en
        if addr == regs.CTRL:
            if link_en and (value ^ self.regs[regs.CTRL]) & regs.CTRL_SIDE:
                return True
            self.regs[regs.CTRL] = value
            if bool(value & regs.CTRL_LINK_EN) != link_en:
                self._link_enable(not link_en)
            return False
        if addr == regs.DELAY and (link_en or not regs.DELAY_MIN <= value <= regs.DELAY_MAX):
            return True
        if addr == regs.TICK_COUNT:
            if link_en:
                return True
            self.regs[addr] = value
            self.time_history.append((cycle, value, self.last_transfer))
            return False
        if addr == regs.SETTINGS and value & regs.SET_MODE_MASK == 3:
            return True
        self.regs[addr] = value
        return False
