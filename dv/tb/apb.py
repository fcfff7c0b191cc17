"""APB master for the register port."""

from cocotb.triggers import Lock, ReadOnly, RisingEdge

from cocotb.utils import get_sim_time

from tb.xgmii import cycle_now


class ApbMaster:
    def __init__(self, dut, max_wait=100000):
        self.dut = dut
        self.clk = dut.clk
        self.lock = Lock()
        self.max_wait = max_wait
        self.last_access_cycle = None
        self.free_at = None
        self.idle()

    def idle(self):
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        self.dut.pwrite.value = 0
        self.dut.paddr.value = 0
        self.dut.pwdata.value = 0

    async def _transfer(self, addr, write, wdata, setup_now=False):
        async with self.lock:
            # Back-to-back transfers start their setup phase on the edge that ended the last one
            if not setup_now and get_sim_time("ps") != self.free_at:
                await RisingEdge(self.clk)
            self.dut.psel.value = 1
            self.dut.penable.value = 0
            self.dut.pwrite.value = int(write)
            self.dut.paddr.value = addr
            self.dut.pwdata.value = wdata if write else 0
            await RisingEdge(self.clk)
            self.dut.penable.value = 1
            waited = 0
            while True:
                await ReadOnly()
                if int(self.dut.pready.value):
                    access_cycle = cycle_now()
                    err = int(self.dut.pslverr.value)
                    rdata = int(self.dut.prdata.value) if not write else 0
                    break
                waited += 1
                assert waited < self.max_wait, "APB access to 0x%x never completed" % addr
                await RisingEdge(self.clk)
            await RisingEdge(self.clk)
            self.idle()
            self.free_at = get_sim_time("ps")
            self.last_access_cycle = access_cycle
            return rdata, err, access_cycle

    async def write(self, addr, value, setup_now=False):
        """Return pslverr of the write."""
        _, err, _ = await self._transfer(addr, True, value & 0xFFFFFFFF, setup_now)
        return err

    async def write_timed(self, addr, value):
        """Return pslverr and the access cycle of the write."""
        _, err, cycle = await self._transfer(addr, True, value & 0xFFFFFFFF)
        return err, cycle

    async def read(self, addr, setup_now=False):
        """Return (value, pslverr)."""
        rdata, err, _ = await self._transfer(addr, False, 0, setup_now)
        return rdata, err
