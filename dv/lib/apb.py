from cocotb.triggers import Lock, RisingEdge


class ApbError(AssertionError):
    pass


class ApbDriver:
    def __init__(self, dut, clock_reset, prefix="s_apb", timeout=64):
        self.clock_reset = clock_reset
        self.clk = clock_reset.clk
        sig = lambda name: getattr(dut, f"{prefix}_{name}")  # noqa: E731
        self.psel, self.penable, self.pwrite = sig("psel"), sig("penable"), sig("pwrite")
        self.paddr, self.pwdata, self.pstrb, self.pprot = sig("paddr"), sig("pwdata"), sig("pstrb"), sig("pprot")
        self.prdata, self.pready, self.pslverr = sig("prdata"), sig("pready"), sig("pslverr")
        self.timeout = timeout
        self.lock = Lock()
        self.last_slverr = 0
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.paddr.value = 0
        self.pwdata.value = 0
        self.pstrb.value = 0
        self.pprot.value = 0

    async def transfer(self, addr, write, data=0, strb=0xF, aligned=False):
        """One APB4 transfer; returns (prdata, pslverr). Starts after the next rising edge
        unless `aligned` says the caller is already at one."""
        async with self.lock:
            if not aligned:
                await RisingEdge(self.clk)
            self.psel.value = 1
            self.penable.value = 0
            self.pwrite.value = int(write)
            self.paddr.value = addr
            self.pwdata.value = data if write else 0
            self.pstrb.value = strb if write else 0
            self.pprot.value = 0
            await RisingEdge(self.clk)
            self.penable.value = 1
            for _ in range(self.timeout):
                await RisingEdge(self.clk)
                if int(self.pready.value) == 1:
                    break
            else:
                self.psel.value = 0
                self.penable.value = 0
                raise ApbError(f"PREADY not seen within {self.timeout} cycles at {addr:#05x}")
            rdata = self.prdata.value.to_unsigned()
            self.last_slverr = int(self.pslverr.value)
            self.psel.value = 0
            self.penable.value = 0
            return rdata, self.last_slverr

    async def write(self, addr, data, strb=0xF):
        _, err = await self.transfer(addr, True, data, strb)
        if err:
            raise ApbError(f"PSLVERR on write to {addr:#05x}")

    async def read(self, addr):
        data, err = await self.transfer(addr, False)
        if err:
            raise ApbError(f"PSLVERR on read of {addr:#05x}")
        return data
