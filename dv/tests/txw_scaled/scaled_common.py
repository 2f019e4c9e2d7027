# =============================================================================
# scaled_common.py : shared set-up of the scaled-configuration tests
# =============================================================================

from model import txw_model
from model.txw_model import TxwConfig
from tb.txw_env import PERIOD_PS, TxwEnv

CFG = TxwConfig.SCALED
SECOND = CFG.second
FIRST_EDGE = 40


def watchdog(cycles):
    return dict(timeout_time=(cycles + 2_000) * PERIOD_PS, timeout_unit="ps")


async def start(dut, cycles, backpressure=0.0, seed=1):
    env = TxwEnv(dut, CFG, seed=seed, max_cycles=cycles, backpressure=backpressure)
    await env.start()
    return env


def pulses(env, first_edge, seconds, count, jitter=None):
    """Schedules count PPS edges one second apart from first_edge, with
    seconds counting up and an optional per-edge offset list. Returns the
    edge cycles."""
    edges = []
    for index in range(count):
        offset = 0 if jitter is None else jitter[index]
        edge = first_edge + index * SECOND + offset
        env.pps.pulse(edge, seconds + index)
        edges.append(edge)
    return edges


def first_high(array, start, stop):
    """First cycle in start to stop - 1 at which a monitor array is 1."""
    for cycle in range(start, stop):
        if array[cycle] == 1:
            return cycle
    return None


def now_after_lock(alignment, frame, cycle):
    return (frame * CFG.frame + cycle - alignment) % CFG.period


def advance(alignment, frame, target, cycle):
    """Advance that puts target's open or close time in cycle."""
    return (target - now_after_lock(alignment, frame, cycle)) % CFG.period


async def read_status(env):
    return await env.read_data(txw_model.STATUS)
