import collections

import afc_regs as regs
import afc_rules as rules

STATUS_STABLE = ~regs.STATUS_BUSY & 0xFFFFFFFF
STATUS_SLACK = 3  # cycles by which a STATUS read may lag a stream event
PASS_BOUND = 256
SETTLE_CYCLES = PASS_BOUND + 8  # a tick's counts and averages are final once its pass has ended
SETTLING = regs.COUNTERS + regs.AVERAGES + (regs.IRQ_STATUS, regs.CTRL)
ERRORS_LOGGED = 20


class AfcScoreboard:
    """Feeds the model in cycle order and compares the outputs and register reads with it.

    In one cycle the microphone transfer goes first, then the forward push, then the APB completion. The
    counters, averages, IRQ_STATUS, CTRL and STATUS take a tick's events during its pass, so a read of one
    of them while a pass may run is compared with its value before and after the last tick."""

    def __init__(self, log):
        self.log = log
        self.errors = []
        self.model = None
        self.reset_state()

    def reset_state(self):
        self.ticks = 0
        self.taken = 0  # forward samples taken by ticks
        self.y_sent = []
        self.expected = {"err": [], "rcv": []}
        self.seen = {"err": 0, "rcv": 0}
        self.records = []
        self.last_tick = None
        self.before_tick = {}
        self.status_history = collections.deque()
        self.meets = collections.Counter()  # events that met a tick in its cycle, and read kinds
        self.reads = []  # (cycle, address, data, pslverr)
        self.writes = []  # (cycle, address, data, pslverr)

    def attach(self, model):
        self.model = model
        self.reset_state()
        self.status_history.append((-1, self._status()))

    def error(self, text):
        if len(self.errors) < ERRORS_LOGGED:
            self.log.error(text)
        self.errors.append(text)

    def outstanding(self):
        return self.ticks - min(self.seen.values())

    def _status(self):
        return self.model.read(regs.STATUS)[0] & STATUS_STABLE

    def _note_status(self, cycle):
        status = self._status()
        if status != self.status_history[-1][1]:
            self.status_history.append((cycle, status))
        horizon = self._status_horizon(cycle)
        while len(self.status_history) > 1 and self.status_history[1][0] < horizon:
            self.status_history.popleft()

    def _near_tick(self, cycle):
        return self.last_tick is not None and cycle - self.last_tick <= SETTLE_CYCLES

    def _status_horizon(self, cycle):
        return (self.last_tick if self._near_tick(cycle) else cycle) - STATUS_SLACK

    def _check_status(self, cycle, rdata):
        idle = self.last_tick is None or cycle - self.last_tick > PASS_BOUND + 2
        if idle and rdata & regs.STATUS_BUSY:
            self.error(f"cycle {cycle}: STATUS.BUSY set with no tick in the last {PASS_BOUND + 2} cycles")
        horizon = self._status_horizon(cycle)
        values = [value for when, value in self.status_history if when >= horizon]
        values += [value for when, value in self.status_history if when < horizon][-1:]
        if self._near_tick(cycle):
            # a pass takes its tick's FIFO pop and PREFILL change at a cycle of its own
            levels = {value >> regs.STATUS_FWD_LEVEL_SHIFT for value in values}
            levels |= {level + 1 for level in levels}
            prefill = {value & regs.STATUS_PREFILL for value in values}
            seen_level = (rdata & STATUS_STABLE) >> regs.STATUS_FWD_LEVEL_SHIFT
            if seen_level in levels and rdata & regs.STATUS_PREFILL in prefill:
                return
        elif rdata & STATUS_STABLE in values:
            return
        self.error(f"cycle {cycle}: STATUS {rdata:#x} (BUSY aside), model {sorted(hex(v) for v in set(values))}")

    # PORTS
    def check_fwd_ready(self, cycle, ready):
        expected = int(self.model.fwd_level() < rules.FWD_DEPTH)
        if ready != expected:
            self.error(f"cycle {cycle}: s_axis_fwd_tready {ready} with {self.model.fwd_level()} samples held")

    def on_beat(self, name, index, beat, cycle):
        self.seen[name] = index + 1
        if index >= self.ticks:
            self.error(f"cycle {cycle}: {name} beat {index} with only {self.ticks} ticks")
            return
        expected = self.expected[name][index]
        if beat != expected:
            self.error(f"cycle {cycle}: {name} beat {index} is {beat}, model {expected}")

    def on_cycle(self, cycle, tick, push, apb):
        model = self.model
        if tick is not None:
            self.before_tick = {addr: model.read(addr)[0] for addr in SETTLING}
            e0, e1, u = model.tick(*tick)
            self.y_sent.append(tick)
            self.expected["err"].append((e0, e1))
            self.expected["rcv"].append(u)
            self.records.append(model.last)
            self.taken += model.last.took
            self.ticks += 1
            self.last_tick = cycle
        if push is not None:
            if model.fwd_level() >= rules.FWD_DEPTH:
                self.error(f"cycle {cycle}: forward sample accepted with the FIFO full")
            else:
                model.fwd_push(push)
        if tick is not None or push is not None:
            self._note_status(cycle)
        if tick is not None and push is not None:
            self.meets["forward push with a tick"] += 1
        if apb is not None:
            self._apb(cycle, tick is not None, *apb)

    def _apb(self, cycle, with_tick, write, addr, wdata, rdata, pslverr):
        model = self.model
        if addr == regs.COEF_DATA and with_tick:
            self.error(f"cycle {cycle}: COEF_DATA access and microphone transfer complete together")
        if with_tick:
            self.meets["write with a tick" if write else "read with a tick"] += 1
        if write:
            expected = int(bool(model.write(addr, wdata)))
            self.writes.append((cycle, addr, wdata, pslverr))
            if pslverr != expected:
                self.error(f"cycle {cycle}: write {addr:#05x} = {wdata:#010x} PSLVERR {pslverr}, model {expected}")
            return
        data, err = model.read(addr)
        err = int(bool(err))
        self.reads.append((cycle, addr, rdata, pslverr))
        if pslverr != err:
            self.error(f"cycle {cycle}: read {addr:#05x} PSLVERR {pslverr}, model {err}")
            return
        if err:
            return
        if addr == regs.STATUS:
            self.meets["STATUS read"] += 1
            self._check_status(cycle, rdata)
            return
        if addr in SETTLING and self._near_tick(cycle):
            self.meets["read during a pass, old or new value"] += 1
            before = self.before_tick[addr]
            if rdata in (data, before):
                return
            if addr in regs.COUNTERS and before <= rdata <= data:
                return
            self.error(f"cycle {cycle}: read {addr:#05x} = {rdata:#x} near a tick, model {before:#x} or {data:#x}")
            return
        self.meets["read compared exactly"] += 1
        if rdata != data:
            self.error(f"cycle {cycle}: read {addr:#05x} = {rdata:#010x}, model {data:#010x}")

    def check_done(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

