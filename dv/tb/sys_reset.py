# =============================================================================
# sys_reset.py : second reset domain of a system testbench
# =============================================================================

import cocotb
from cocotb.triggers import Event, Timer

from .axis import _Source
from .signals import Driver, read_int

RESET_EDGE_PS = 200


class _Front:
    def __init__(self, domain):
        self.domain = domain

    def drive(self, cycle):
        self.domain.sequence(cycle)

    def sample(self, cycle):
        pass


class _Back:
    def __init__(self, domain):
        self.domain = domain

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        self.domain.close_cycle(cycle)


class ResetDomain:
    """One block's own reset inside an environment whose cycle loop drives
    the other block's. Agents built with the domain as their environment see
    its in_reset and epoch, and are flushed by its resets only.

    The domain runs as two agents of the loop: the front one, placed first,
    moves the reset before any agent drives, and the back one, placed last,
    checks the outputs and ends a release after every agent has sampled, as
    the loop does for its own reset."""

    def __init__(self, env, name, signal, reset_low=(), ready_after=()):
        self.env = env
        self.name = name
        self.signal = signal
        self.rst_n = Driver(signal, 0)
        self.reset_low = tuple(reset_low)
        self.ready_after = tuple(ready_after)
        self.in_reset = True
        self.epoch = 0
        self.resets = []
        self.releases = []
        self.members = []
        self.front = _Front(self)
        self.back = _Back(self)
        self._request = None
        self._left = 0
        self._releasing = False
        self._done = None
        self._check_ready_at = None

    # =========================================================================
    # Agent view
    # =========================================================================

    @property
    def cycle(self):
        return self.env.cycle

    @property
    def rng(self):
        return self.env.rng

    def violation(self, text):
        self.env.violation(f"{self.name}: {text}")

    def add(self, *agents):
        self.members.extend(agents)
        return agents[0] if len(agents) == 1 else agents

    def epoch_at(self, cycle):
        """The domain's epoch of a transfer stamped with a cycle."""
        return sum(1 for reset in self.resets if reset <= cycle)

    # =========================================================================
    # Reset
    # =========================================================================

    def start(self, cycles):
        """Gives the reset a falling edge at the time the loop's own reset
        falls, and releases it in the same cycle as that reset."""
        self.signal.value = 1
        self.rst_n.current = 1
        self._left = cycles
        cocotb.start_soon(self._fall())

    async def _fall(self):
        await Timer(RESET_EDGE_PS, unit="ps")
        self.rst_n.set(0)

    async def reset(self, cycles=1):
        """Pulls the domain's reset low from the next cycle. Returns in the
        release cycle, so an access queued then starts in the first cycle
        after it."""
        done = Event()
        self._request = (cycles, done)
        await done.wait()

    def sequence(self, cycle):
        if self._request is not None:
            self._left, done = self._request
            self._request = None
            self._done = done
            self._begin()
        elif self.in_reset and not self._releasing:
            self._left -= 1
            if self._left <= 0:
                self.rst_n.set(1)
                self._releasing = True

    def _begin(self):
        # Members are reset ahead of the epoch change, so that a packet
        # that the reset cuts keeps the epoch in which it was sent
        for agent in self.members:
            if isinstance(agent, _Source):
                agent.flush()
            elif hasattr(agent, "reset"):
                agent.reset()
        self.in_reset = True
        self.rst_n.set(0)
        self.resets.append(self.cycle)
        self.epoch += 1

    def close_cycle(self, cycle):
        dut = self.env.dut
        if self.in_reset and not self._releasing and cycle > 0:
            for name in self.reset_low:
                if read_int(getattr(dut, name)) != 0:
                    self.violation(f"cycle {cycle}: {name} not low during reset")
        if self._check_ready_at == cycle:
            self._check_ready_at = None
            for name in self.ready_after:
                if read_int(getattr(dut, name)) != 1:
                    self.violation(f"cycle {cycle}: {name} not high at the first edge "
                                   "after reset")
        if self._releasing:
            self._releasing = False
            self.in_reset = False
            self.releases.append(cycle)
            self._check_ready_at = cycle + 1
            if self._done is not None:
                self._done.set()
                self._done = None
