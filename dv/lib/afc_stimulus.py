import afc_regs as regs
import cocotb

UNMAPPED = (0x054, 0x058, 0x05C, 0x078, 0x07C, 0x090, 0x0FC, 0x100, 0x800, 0xFFC)
READ_ONLY = regs.READ_ONLY
# settings rewritten with their own value while ticks run; a PROBE_SEED write would reseed
REWRITABLE = tuple(addr for addr in regs.SETTINGS if addr not in (regs.PROBE_SEED, regs.COEF_ADDR))


def open_loop_samples(env, case):
    """Microphone pairs of an open-loop set, each formed once u[n-D] has left the block."""
    delay = case.settings[regs.DELAY]

    def samples(n):
        history = env.u_history()
        if len(history) < n - delay + 1:
            return None
        return case.microphone(n, history)

    return samples


def white_samples(rng, count, scale=3000, extremes=0.0):
    """Gaussian microphone pairs, with a share of full-scale values."""
    out = []
    for _ in range(count):
        pair = []
        for _channel in range(2):
            if rng.random() < extremes:
                pair.append(rng.choice((32767, -32768)))
            else:
                pair.append(max(-32768, min(32767, int(round(rng.gauss(0.0, scale))))))
        out.append(tuple(pair))
    return out


def white_forward(rng, count, scale=3000, zero=True):
    """Gaussian forward samples; zero=False moves every zero to one."""
    out = []
    for _ in range(count):
        value = max(-32768, min(32767, int(round(rng.gauss(0.0, scale)))))
        out.append(value if zero or value else 1)
    return out


class HostTraffic:
    """Random APB mix with idle cycles between transfers, running until stopped."""

    OPS = {
        "setting": 4,
        "status": 2,
        "counter": 2,
        "window_read": 4,
        "window_rewrite": 2,
        "window_write": 0,
        "error": 2,
        "rewrite": 2,
    }

    def __init__(self, env, weights=None, idle=(0, 40), write_reach=(4, 31)):
        self.env = env
        self.write_reach = write_reach
        self.rng = env.rng
        self.weights = dict(self.OPS)
        if weights:
            self.weights.update(weights)
        self.idle = idle
        self.running = False
        self.task = None
        self.counts = {name: 0 for name in self.weights}

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())
        return self

    async def stop(self):
        self.running = False
        if self.task is not None:
            await self.task
            self.task = None

    async def _run(self):
        names = list(self.weights)
        weights = [self.weights[name] for name in names]
        while self.running:
            await self.env.clock_reset.cycles(self.rng.randint(*self.idle))
            if not self.running:
                break
            name = self.rng.choices(names, weights)[0]
            self.counts[name] += 1
            await getattr(self, name)()

    async def setting(self):
        await self.env.read(self.rng.choice((regs.ID,) + tuple(regs.SETTINGS)))

    async def status(self):
        await self.env.read(regs.STATUS)

    async def counter(self):
        await self.env.read(self.rng.choice(regs.COUNTERS + regs.AVERAGES + (regs.IRQ_STATUS,)))

    async def window_read(self):
        await self.env.write(regs.COEF_ADDR, self.rng.randrange(256))
        for _ in range(self.rng.randint(1, 4)):
            await self.env.read(regs.COEF_DATA)

    async def window_rewrite(self):
        addr = self.rng.randrange(256)
        await self.env.write(regs.COEF_ADDR, addr)
        value = await self.env.read(regs.COEF_DATA)
        await self.env.write(regs.COEF_ADDR, addr)
        await self.env.write(regs.COEF_DATA, value)

    async def window_write(self):
        await self.env.write(regs.COEF_ADDR, self.rng.randrange(256))
        for _ in range(self.rng.randint(1, 4)):
            reach = 1 << self.rng.randint(*self.write_reach)
            await self.env.write(regs.COEF_DATA, self.rng.randrange(-reach, reach))

    async def error(self):
        kind = self.rng.randrange(4)
        if kind == 0:
            await self.env.read(self.rng.choice(UNMAPPED))
        elif kind == 1:
            await self.env.write(self.rng.choice(UNMAPPED), self.rng.getrandbits(32))
        elif kind == 2:
            await self.env.write(self.rng.choice(READ_ONLY), self.rng.getrandbits(32))
        else:
            addr = self.rng.choice((regs.DELAY, regs.PREFILL))
            low, high = regs.RANGES[addr]
            bad = [value for value in (0, 65, 100, 127) if not low <= value <= high]
            await self.env.write(addr, self.rng.choice(bad))

    async def rewrite(self):
        addr = self.rng.choice(REWRITABLE)
        await self.env.write(addr, self.env.model.settings[addr])
