"""APB master, stepped once per cycle by the environment."""

from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import Event


@dataclass(eq=False)
class ApbAccess:
    offset: int
    write: bool
    wdata: int = 0
    rdata: int | None = None
    slverr: bool | None = None
    setup_cycle: int | None = None
    done_cycle: int | None = None
    done: Event = field(default_factory=Event)


class ApbMaster:
    """Setup phase in one cycle, access phase until pready. Accesses queued
    back to back go out with no idle cycle between them."""

    def __init__(self, dut):
        self.dut = dut
        self.psel = dut.apb_psel_i
        self.penable = dut.apb_penable_i
        self.pwrite = dut.apb_pwrite_i
        self.paddr = dut.apb_paddr_i
        self.pwdata = dut.apb_pwdata_i
        self.pready = dut.apb_pready_o
        self.prdata = dut.apb_prdata_o
        self.pslverr = dut.apb_pslverr_o
        self.driven = {}
        self.queue = deque()
        self.current = None
        self.phase = "idle"
        self.listeners = []
        self.done_count = 0
        self._drive_idle()

    def _drive_idle(self):
        self.driven.clear()
        for handle in (self.psel, self.penable, self.pwrite, self.paddr, self.pwdata):
            self._set(handle, 0)

    def forget_driven(self):
        self.driven.clear()

    def _set(self, handle, value):
        """Write an input only when it changes, as HostLink does."""
        if self.driven.get(handle) != value:
            self.driven[handle] = value
            handle.value = value

    def reset(self):
        self.queue.clear()
        self.current = None
        self.phase = "idle"
        self._drive_idle()

    def submit(self, offset, write, wdata=0):
        access = ApbAccess(offset=offset, write=write, wdata=wdata & 0xFFFFFFFF)
        self.queue.append(access)
        return access

    async def write(self, offset, value):
        access = self.submit(offset, True, value)
        await access.done.wait()
        return access

    async def read(self, offset):
        access = self.submit(offset, False)
        await access.done.wait()
        return access

    async def read_value(self, offset):
        return (await self.read(offset)).rdata

    # Stepping

    def sample(self, cycle, in_reset):
        """Called before the edge that closes the cycle; cycle is that edge."""
        if self.phase != "access" or in_reset:
            return None
        if not int(self.pready.value):
            return None
        access = self.current
        access.rdata = self.prdata.value.to_unsigned()
        access.slverr = bool(int(self.pslverr.value))
        access.done_cycle = cycle
        self.done_count += 1
        for listener in self.listeners:
            listener(access)
        self.current = None
        self.phase = "idle"
        access.done.set()
        return access

    def drive(self, cycle):
        """Called just after edge cycle, sets the inputs of the next cycle."""
        if self.phase == "setup":
            self._set(self.penable, 1)
            self.phase = "access"
            return
        if self.phase == "idle":
            if not self.queue:
                self._set(self.psel, 0)
                self._set(self.penable, 0)
                return
            access = self.current = self.queue.popleft()
            access.setup_cycle = cycle + 1
            self._set(self.psel, 1)
            self._set(self.penable, 0)
            self._set(self.pwrite, int(access.write))
            self._set(self.paddr, access.offset & 0xFFFF)
            self._set(self.pwdata, access.wdata)
            self.phase = "setup"
