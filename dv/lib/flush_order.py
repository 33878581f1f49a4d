import collections

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

from axis import BEATS, frame_beats, padded_features
from valid_ready import read_int


class StreamFrame:
    """One frame sent through FlushOrder, with the port cycles seen for it."""

    def __init__(self, seq, features, shape="good", count=BEATS, extra=0):
        self.seq = seq & 0xFFFF
        self.features = bytes(features)
        self.shape = shape
        self.count = count
        self.extra = extra
        self.port_beats = count if shape in ("early", "cut") else BEATS  # beats the frame keeps
        self.sent_cycle = None
        self.first_cycle = None
        self.second_cycle = None
        self.last_cycle = None
        self.beats = 0
        self.dropped = 0
        self.flush = False
        self.writes = []  # access cycles of the FLUSH writes the frame takes
        self.beat_seen = [Event() for _ in range(BEATS)]  # set in the cycle each beat is transferred
        self.started = self.beat_seen[0]
        self.ended = self.beat_seen[-1]
        self.closed = Event()  # set in the cycle of the frame's last kept beat, or of the beat that cut it

    def stage_cycles(self):
        """Cycles from the first beat to the second, or None before the second."""
        return None if self.second_cycle is None else self.second_cycle - self.first_cycle


class FlushWrite:
    """A CTRL write with FLUSH set, placed against the frames at the feature port."""

    def __init__(self, cycle, latest, beats, ready, presented, dropping):
        self.cycle = cycle
        self.latest = latest  # the frame whose first beat came last, or None
        self.beats = beats  # beats of that frame transferred up to this cycle
        self.ready = ready  # TREADY in the access phase
        self.presented = presented  # a beat that starts a frame waited at the port with TREADY low
        self.dropping = dropping  # the frame whose extra beats were being dropped, or None
        self.frame = None  # the frame that takes the write
        self.at_reset = False  # still pending when reset was asserted

    def offset(self):
        """Cycles from the latest first beat to the access phase, or None."""
        return None if self.latest is None else self.cycle - self.latest.first_cycle

    def lead(self):
        """Cycles from the access phase to the first beat of the frame that takes the write, or None."""
        return None if self.frame is None else self.frame.first_cycle - self.cycle

    def held(self):
        """The latest frame had only its first beat in and TREADY was low, so that beat waited in the stage."""
        return self.latest is not None and self.beats == 1 and not self.ready


class FlushOrder:
    """Gives every frame its host flush from the cycles at the ports, and queues it in the model at its
    first beat.

    A CTRL write with FLUSH set goes to the first frame whose first beat is transferred at least one
    cycle after the write's access phase, and several writes before that frame act as one. A beat
    starts a frame when no frame is open and no extra beats are being dropped, when its TUSER differs
    from that of an open frame, or when its TUSER differs from that of the frame whose extra beats are
    being dropped. Frames must be sent through send(). The monitor samples from the cycle it is made in,
    so it must be made before the first frame is sent.

    A reset loses the open frame, the frames not yet started and the dropping state. A FLUSH written
    before a reset and not yet taken by a frame is dropped by the reset, which this monitor does not
    model, so such writes are marked at_reset and check() fails on them."""

    def __init__(self, env):
        self.env = env
        self.clock_reset = env.clock_reset
        dut = env.dut
        self.tvalid = dut.s_axis_feat_tvalid
        self.tready = dut.s_axis_feat_tready
        self.tuser = dut.s_axis_feat_tuser
        self.tlast = dut.s_axis_feat_tlast
        self.psel = dut.s_apb_psel
        self.penable = dut.s_apb_penable
        self.pready = dut.s_apb_pready
        self.pwrite = dut.s_apb_pwrite
        self.paddr = dut.s_apb_paddr
        self.pwdata = dut.s_apb_pwdata
        self.pstrb = dut.s_apb_pstrb
        self.pslverr = dut.s_apb_pslverr
        self.ctrl = env.reg("CTRL")
        self.flush_bit = env.field("CTRL", "FLUSH")
        self.waiting = collections.deque()
        self.frames = []
        self.writes = []
        self.pending = []
        self.current = None
        self.dropping = None
        self.resets = []  # cycles in which reset was asserted
        self.errors = []
        self.clock_reset.reset_listeners.append(self._reset)
        self.task = cocotb.start_soon(self._run())

    def send(self, seq, features, shape="good", count=BEATS, extra=0, beats=None):
        """Queue a frame at the source. `beats` sends only that many of its beats, for a frame that a
        reset cuts off."""
        frame = StreamFrame(seq, features, shape, count, extra)
        frame.sent_cycle = self.clock_reset.cycle()
        self.waiting.append(frame)
        items = frame_beats(seq, features, shape, count, extra)
        self.env.source.send(items if beats is None else items[:beats], tag=seq)
        return frame

    def error(self, text):
        self.errors.append(f"cycle {self.clock_reset.cycle()}: {text}")

    def check(self):
        """Fail on a monitor error, a frame that never started, or a write that no frame took."""
        assert not self.errors, f"{len(self.errors)} flush monitor errors, first: {self.errors[0]}"
        assert not self.waiting, f"{len(self.waiting)} frames sent but never started"
        assert not self.pending, f"FLUSH writes in cycles {self.pending} were taken by no frame"
        at_reset = [write.cycle for write in self.writes if write.at_reset]
        assert not at_reset, f"FLUSH writes in cycles {at_reset} were pending at a reset, which the monitor does not model"

    def starts_frame(self, user):
        """A beat with this TUSER, transferred now, would be the first beat of a frame."""
        if self.dropping is not None:
            return user != self.dropping.seq
        return self.current is None or user != self.current.seq

    # PORT MONITOR
    async def _run(self):
        clk = self.clock_reset.clk
        while True:
            await ReadOnly()
            if not self.clock_reset.in_reset():
                self._sample()
            await RisingEdge(clk)

    def _sample(self):
        cycle = self.clock_reset.cycle()
        ready = read_int(self.tready)
        valid = read_int(self.tvalid)

        # the beat first, since a write in the cycle of a first beat belongs to the frame after
        if ready and valid:
            self._beat(cycle)
        if read_int(self.psel) and read_int(self.penable) and read_int(self.pready):
            presented = bool(valid and not ready and self.starts_frame(read_int(self.tuser)))
            self._access(cycle, ready, presented)

    def _beat(self, cycle):
        user = read_int(self.tuser)
        last = read_int(self.tlast)

        # a new number ends an open frame early, or ends the dropping of extra beats
        if self.current is not None and user != self.current.seq:
            self._close(self.current)
        if self.dropping is not None:
            frame = self.dropping
            if user == frame.seq:
                frame.dropped += 1
                if last:
                    self._end_drop(frame)
                return
            self._end_drop(frame)

        frame = self.current
        if frame is None:
            frame = self._start(cycle, user)
            if frame is None:
                return
        frame.beats += 1
        if frame.beats == 2:
            frame.second_cycle = cycle
        frame.beat_seen[frame.beats - 1].set()
        frame.last_cycle = cycle
        if last or frame.beats == BEATS:
            self._close(frame)
            if not last:
                self.dropping = frame

    def _start(self, cycle, user):
        if not self.waiting:
            self.error(f"first beat with TUSER {user:#06x} from no frame sent here")
            return None
        frame = self.waiting.popleft()
        if user != frame.seq:
            self.error(f"first beat with TUSER {user:#06x}, frame {frame.seq:#06x} expected")
        frame.first_cycle = cycle
        frame.flush = bool(self.pending)
        frame.writes = self.pending
        self.pending = []
        for write in self.writes:
            if write.frame is None and not write.at_reset:
                write.frame = frame
        model_args = {} if frame.shape == "good" else {"bad": True}
        features = padded_features(frame.features, frame.shape, frame.count)
        self.env.board.frame(frame.seq, features, flush=frame.flush, **model_args)
        self.frames.append(frame)
        self.current = frame
        return frame

    def _close(self, frame):
        if frame.beats != frame.port_beats:
            self.error(f"{frame.shape} frame {frame.seq:#06x} ended after {frame.beats} beats, "
                       f"{frame.port_beats} expected")
        frame.closed.set()
        self.current = None

    def _end_drop(self, frame):
        if frame.dropped != frame.extra:
            self.error(f"{frame.shape} frame {frame.seq:#06x} had {frame.dropped} beats dropped, "
                       f"{frame.extra} expected")
        self.dropping = None

    def _access(self, cycle, ready, presented):
        if not read_int(self.pwrite) or read_int(self.pslverr):
            return
        if (read_int(self.paddr) & ~3) != self.ctrl or not (read_int(self.pstrb) & 1):
            return
        if not (read_int(self.pwdata) & self.flush_bit):
            return
        latest = self.frames[-1] if self.frames else None
        beats = latest.beats if latest is not None else 0
        self.writes.append(FlushWrite(cycle, latest, beats, ready, presented, self.dropping))
        self.pending.append(cycle)

    # RESET
    def _reset(self):
        self.resets.append(self.clock_reset.cycle())
        for write in self.writes:
            if write.frame is None:
                write.at_reset = True
        self.pending = []
        self.waiting.clear()
        self.current = None
        self.dropping = None
