import bf_regs as regs
import bf_rules as rules
from bf_model import BfModel

from bf_peer import check as packet_check

PASS_BOUND = 256
STATUS_STABLE = ~regs.STATUS_BUSY & 0xFFFFFFFF
THETA_FRACTION_MASK = 0xFFFFFF
ERRORS_LOGGED = 20
# registers that a pass changes at a cycle of its own, so a read during a pass may see the old or the new value
SETTLING = tuple(regs.COUNTERS) + (
    regs.STATUS,
    regs.IRQ_STATUS,
    regs.ACTIVE,
    regs.EPOCHS,
    regs.PENDING,
    regs.PENDING_FRAME,
    regs.PEER,
    regs.THETA_INT,
    regs.EPSILON,
    regs.LATENCY,
    regs.TICK_COUNT,
)


class BfScoreboard:
    """Feeds the model the port events of one instance in cycle order and compares every output sample, TX word
    and register read with it.

    In one cycle the microphone transfer goes first, then the RX packet end, the TX offer and words, then the
    APB completion. A read that may meet a running pass is compared with the values before and after that pass."""

    def __init__(self, log, name="bf", queue_cycles=0):
        self.log = log
        self.name = name
        self.queue_cycles = queue_cycles
        self.errors = []
        self.model = None
        self.reset_state()

    def reset_state(self):
        self.ticks = 0
        self.expected = []
        self.records = []
        self.actives = []  # (n, active epoch, active settings) after each pass
        self.seen = 0
        self.last_tick = None
        self.out_offered = 0
        self.before = {}
        self.before_thetas = None  # theta before the last pass and after its per-tick step
        self.fraction_choices = None  # fractions THETA_FRAC may hold after a THETA_INT read during a pass
        self.rx_words = []
        self.rx_first = None
        self.tx_expected = None
        self.tx_index = 0
        self.tx_checked = 0
        self.reads = []  # (cycle, addr, data, pslverr, compared)
        self.writes = []  # (cycle, addr, data, pslverr)
        self.exact_reads = 0
        self.loose_reads = 0

    def start_model(self, cycle):
        self.model = BfModel(queue_cycles=self.queue_cycles)
        self.reset_state()

    def error(self, text):
        if len(self.errors) < ERRORS_LOGGED:
            self.log.error("%s: %s", self.name, text)
        self.errors.append(text)

    # PORT EVENTS
    def on_out(self, index, value, cycle):
        self.seen = index + 1
        if index >= len(self.expected):
            self.error(f"cycle {cycle}: output beat {index} with only {len(self.expected)} ticks")
            return
        if value != self.expected[index]:
            self.error(f"cycle {cycle}: output beat {index} is {value}, model {self.expected[index]}")

    def on_cycle(self, cycle, tick, rx, tx, apb, offer=None):
        model = self.model
        if model is None:
            return
        if tick is not None:
            self.before = {addr: model.read(addr) for addr in SETTLING}
            stepped = rules.theta_tick(model.theta, model.epsilon) if model.snapped else model.theta
            self.before_thetas = (model.theta, stepped)
            value = model.mic(cycle, *tick)
            self.expected.append(value)
            self.records.append(model.last)
            self.actives.append((model.last.n, model.active[0], model.active[1]))
            self.ticks += 1
            self.last_tick = cycle
        if rx is not None:
            data, last = rx
            if not self.rx_words:
                self.rx_first = cycle
            self.rx_words.append(data)
            if last:
                model.rx_packet(self.rx_first, cycle, self.rx_words)
                self.rx_words = []
        if offer is not None:
            try:
                self.tx_expected = model.tx_offer(offer)
            except AssertionError as error:
                self.error(f"cycle {offer}: TX offer, {error}")
                self.tx_expected = None
            self.tx_index = 0
        if tx is not None:
            self._tx_word(cycle, *tx)
        if apb is not None:
            self._apb(cycle, tick is not None, *apb)

    def _tx_word(self, cycle, data, last):
        model = self.model
        index = self.tx_index
        self.tx_index += 1
        try:
            if index == 0:
                model.tx_first(cycle)
            if last:
                model.tx_last(cycle)
        except AssertionError as error:
            self.error(f"cycle {cycle}: TX word {index}, {error}")
        expected = self.tx_expected
        if expected is None:
            return
        if index >= len(expected):
            self.error(f"cycle {cycle}: TX word {index} past the model's {len(expected)} words")
        elif data != expected[index]:
            seq = expected[0] >> 16
            self.error(f"cycle {cycle}: TX packet {seq} word {index} is {data:#010x}, model {expected[index]:#010x}")
        if last:
            if index + 1 != len(expected):
                self.error(f"cycle {cycle}: TLAST on TX word {index}, model has {len(expected)} words")
            self.tx_checked += 1
            self.tx_expected = None

    def pass_may_run(self, cycle):
        """True from a transfer until its output beat is offered (at most the pass bound)."""
        if self.last_tick is None:
            return False
        return self.out_offered < self.ticks and cycle - self.last_tick <= PASS_BOUND + 2

    def _apb(self, cycle, with_tick, write, addr, data, pslverr):
        model = self.model
        addr &= regs.ADDR_MASK
        if write:
            expected = int(bool(model.apb_write(cycle, addr, data)))
            self.writes.append((cycle, addr, data, pslverr))
            if pslverr != expected:
                self.error(f"cycle {cycle}: write {addr:#05x} = {data:#010x} PSLVERR {pslverr}, model {expected}")
            return
        value, err = model.apb_read(cycle, addr)
        err = int(bool(err))
        if pslverr != err:
            self.error(f"cycle {cycle}: read {addr:#05x} PSLVERR {pslverr}, model {err}")
        if err:
            self.reads.append((cycle, addr, data, pslverr, True))
            return
        if addr == regs.STATUS:
            if not self.pass_may_run(cycle) and data & regs.STATUS_BUSY:
                self.error(f"cycle {cycle}: STATUS.BUSY set with no pass running")
            data &= STATUS_STABLE
            value &= STATUS_STABLE
        running = with_tick or self.pass_may_run(cycle)
        if addr == regs.THETA_INT:
            after = model.theta & THETA_FRACTION_MASK
            self.fraction_choices = None
            if running and self.before_thetas is not None:
                self.fraction_choices = tuple(theta & THETA_FRACTION_MASK for theta in self.before_thetas) + (after,)
        if addr == regs.THETA_FRAC and self.fraction_choices is not None:
            self.loose_reads += 1
            self.reads.append((cycle, addr, data, pslverr, False))
            if data not in self.fraction_choices:
                choices = ", ".join(f"{choice:#x}" for choice in self.fraction_choices)
                self.error(f"cycle {cycle}: read {addr:#05x} = {data:#x} after a THETA_INT read during a pass, "
                           f"model one of {choices}")
            return
        if running and addr in SETTLING:
            before = self.before.get(addr, value)
            if addr == regs.STATUS:
                before &= STATUS_STABLE
            self.loose_reads += 1
            self.reads.append((cycle, addr, data, pslverr, False))
            if data in (value, before) or (addr in regs.COUNTERS and before <= data <= value):
                return
            self.error(f"cycle {cycle}: read {addr:#05x} = {data:#x} during a pass, model {before:#x} or {value:#x}")
            return
        self.exact_reads += 1
        self.reads.append((cycle, addr, data, pslverr, True))
        if data != value:
            self.error(f"cycle {cycle}: read {addr:#05x} = {data:#010x}, model {value:#010x}")

    # INDEPENDENT CHECKS
    def check_sent(self, packets):
        """Every packet the block sent passes the receiver's checks."""
        for words, first, _offer in packets:
            problem = packet_check(words)
            if problem:
                self.error(f"TX packet at cycle {first}: {problem} check fails")

    def check_done(self):
        if self.model is not None and self.model.tx_ambiguous:
            self.error("a TX offer fell where the replacement of a waiting packet depends on the cycle its pass "
                       "queues the next one, so those TX words were not compared on a defined rule")
        if self.seen < len(self.expected):
            self.error(f"{len(self.expected) - self.seen} output samples never left")
        if self.errors:
            raise AssertionError(f"{self.name}: {len(self.errors)} mismatches, first: {self.errors[0]}")
