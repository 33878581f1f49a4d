import collections

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

from axis import BEATS, frame_beats
from valid_ready import read_int


class StreamFrame:
    """One frame sent through FlushOrder, with the port cycles seen for it."""

    def __init__(self, seq, features):
        self.seq = seq & 0xFFFF
        self.features = bytes(features)
        self.first_cycle = None
        self.second_cycle = None
        self.last_cycle = None
        self.beats = 0
        self.flush = False
        self.writes = []  # access cycles of the FLUSH writes the frame takes
        self.beat_seen = [Event() for _ in range(BEATS)]  # set in the cycle each beat is transferred
        self.started = self.beat_seen[0]
        self.ended = self.beat_seen[-1]

    def stage_cycles(self):
        """Cycles from the first beat to the second, or None before the second."""
        return None if self.second_cycle is None else self.second_cycle - self.first_cycle


class FlushWrite:
    """A CTRL write with FLUSH set, placed against the frames at the feature port."""

    def __init__(self, cycle, latest, beats, ready):
        self.cycle = cycle
        self.latest = latest  # the frame whose first beat came last, or None
        self.beats = beats  # beats of that frame transferred up to this cycle
        self.ready = ready  # TREADY in the access phase
        self.frame = None  # the frame that takes the write

    def offset(self):
        """Cycles from the latest first beat to the access phase, or None."""
        return None if self.latest is None else self.cycle - self.latest.first_cycle

    def held(self):
        """The latest frame had only its first beat in and TREADY was low, so that beat waited in the stage."""
        return self.latest is not None and self.beats == 1 and not self.ready


class FlushOrder:
    """Gives every frame its host flush from the cycles at the ports, and queues it in the model at its
    first beat.

    A CTRL write with FLUSH set goes to the first frame whose first beat is transferred at least one
    cycle after the write's access phase, and several writes before that frame act as one. Frames
    must be sent through send() and be good four-beat frames, so that TLAST ends each of them. The
    monitor samples from the cycle it is made in, so it must be made before the first frame is sent."""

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
        self.errors = []
        self.task = cocotb.start_soon(self._run())

    def send(self, seq, features):
        frame = StreamFrame(seq, features)
        self.waiting.append(frame)
        self.env.source.send(frame_beats(seq, features), tag=seq)
        return frame

    def error(self, text):
        self.errors.append(f"cycle {self.clock_reset.cycle()}: {text}")

    def check(self):
        """Fail on a monitor error, a frame that never started, or a write that no frame took."""
        assert not self.errors, f"{len(self.errors)} flush monitor errors, first: {self.errors[0]}"
        assert not self.waiting, f"{len(self.waiting)} frames sent but never started"
        assert not self.pending, f"FLUSH writes in cycles {self.pending} were taken by no frame"

    # PORT MONITOR
    async def _run(self):
        clk = self.clock_reset.clk
        while True:
            await ReadOnly()
            cycle = self.clock_reset.cycle()
            ready = read_int(self.tready)

            # the beat first, since a write in the cycle of a first beat belongs to the frame after
            if ready and read_int(self.tvalid):
                self._beat(cycle)
            if read_int(self.psel) and read_int(self.penable) and read_int(self.pready):
                self._access(cycle, ready)
            await RisingEdge(clk)

    def _beat(self, cycle):
        user = read_int(self.tuser)
        last = read_int(self.tlast)
        frame = self.current
        if frame is None:
            if not self.waiting:
                self.error(f"beat with TUSER {user:#06x} from no frame sent here")
                return
            frame = self.waiting.popleft()
            if user != frame.seq:
                self.error(f"first beat with TUSER {user:#06x}, frame {frame.seq:#06x} expected")
            frame.first_cycle = cycle
            frame.flush = bool(self.pending)
            frame.writes = self.pending
            self.pending = []
            for write in self.writes:
                if write.frame is None:
                    write.frame = frame
            self.env.board.frame(frame.seq, frame.features, flush=frame.flush)
            self.frames.append(frame)
            self.current = frame
        frame.beats += 1
        if frame.beats == 2:
            frame.second_cycle = cycle
        if frame.beats <= BEATS:
            frame.beat_seen[frame.beats - 1].set()
        if last:
            if frame.beats != BEATS:
                self.error(f"frame {frame.seq:#06x} ended after {frame.beats} beats")
            frame.last_cycle = cycle
            self.current = None

    def _access(self, cycle, ready):
        if not read_int(self.pwrite) or read_int(self.pslverr):
            return
        if (read_int(self.paddr) & ~3) != self.ctrl or not (read_int(self.pstrb) & 1):
            return
        if not (read_int(self.pwdata) & self.flush_bit):
            return
        latest = self.frames[-1] if self.frames else None
        beats = latest.beats if latest is not None else 0
        self.writes.append(FlushWrite(cycle, latest, beats, ready))
        self.pending.append(cycle)
