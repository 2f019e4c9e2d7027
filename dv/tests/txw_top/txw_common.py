# =============================================================================
# txw_common.py : shared set-up of the default-configuration tests
# =============================================================================

from model import txw_model
from model.txw_model import TxwConfig
from tb.txw_env import PERIOD_PS, TxwEnv

CFG = TxwConfig.DEFAULT
SECONDS = 1000
FRAME = CFG.frame_start(SECONDS, 0)
BASE = FRAME * CFG.frame


def watchdog(cycles):
    return dict(timeout_time=(cycles + 2_000) * PERIOD_PS, timeout_unit="ps")


def symbol(k, frame=FRAME, subframe=0, slot=0):
    """Target time of symbol k of a slot in the locked frame."""
    return CFG.target(frame, subframe, slot, k)


class LockTime:
    """Linear time of the default tests after a lock at one alignment cycle,
    and the advances that open or close a window in a chosen cycle."""

    def __init__(self, alignment, origin=BASE):
        self.alignment = alignment
        self.origin = origin

    def now(self, cycle):
        return (self.origin + cycle - self.alignment) % CFG.period

    def advance(self, target, cycle):
        """Advance that puts the open or close time of target in cycle."""
        return (target - self.now(cycle)) % CFG.period


async def locked_env(dut, cycles, backpressure=0.0, seed=1, edge=None):
    """Environment locked to frame FRAME by one PPS; returns it and the
    timeline of the lock."""
    env = TxwEnv(dut, CFG, seed=seed, max_cycles=cycles, backpressure=backpressure)
    await env.start()
    alignment = await env.lock(SECONDS, edge=edge)
    return env, LockTime(alignment)


async def set_window(env, timeline, window_class, target, opening, closing=None, late_send=None):
    """Opens the window of target for a class in cycle opening and closes
    it in cycle closing (at the target itself when None)."""
    close = 0 if closing is None else timeline.advance(target, closing)
    await env.set_class(window_class, open_advance=timeline.advance(target, opening),
                        close_advance=close)
    if late_send is not None:
        await env.set_class(window_class, enable=1, late_send=late_send)


def beats_of(board, records):
    return [record.beat for record in records]


def records_of(board, tdata_list):
    index = {record.tdata: record for record in board.records}
    return [index[tdata] for tdata in tdata_list]


async def read_status(env):
    return await env.read_data(txw_model.STATUS)
