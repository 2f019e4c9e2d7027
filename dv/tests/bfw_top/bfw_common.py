# =============================================================================
# bfw_common.py : shared set-up of the applicator top-level tests
# =============================================================================

from model.bfw_model import ROUND_BASE, SAMPLE_MAX, SAMPLE_MIN, prb_sums, round_shift
from tb.bfw_env import BfwEnv, watchdog

__all__ = ["BfwEnv", "watchdog", "load_beams", "figure", "arithmetic_cover"]


async def load_beams(env, rows, limit=5_000):
    """Writes beams {beam: row} and waits until every beat is taken and the
    writes are well past, so that later sections must use them."""
    for beam, row in rows.items():
        env.write_beam(beam, row)
    await env.wait_for(lambda: env.bfw.empty, limit, "end of weight transfers")
    await env.cycles(16)


def figure(log, name, value):
    """One quotable line per measured figure."""
    text = f"{value:.2f}" if isinstance(value, float) else str(value)
    log.info(f"figure: {name} {text}")


def arithmetic_cover(models):
    """Tie and saturation cases met by the checked PRBs, per shift: sets of
    shifts with a tie rounding to an even q, to an odd q, and with positive
    and negative saturation."""
    cover = {"tie_even": set(), "tie_odd": set(), "sat_pos": set(), "sat_neg": set()}
    for model in models:
        if model.result is None:
            continue
        for match in model.result.matches:
            job = match.job
            weights, _ = model.table.weights(job.beams, match.state)
            sums = prb_sums(job.samples, weights)
            n = ROUND_BASE + job.shift
            q = sums >> n
            r = sums - (q << n)
            tie = r == (1 << (n - 1))
            if (tie & (q % 2 == 0)).any():
                cover["tie_even"].add(job.shift)
            if (tie & (q % 2 == 1)).any():
                cover["tie_odd"].add(job.shift)
            rounded = round_shift(sums, n)
            if (rounded > SAMPLE_MAX).any():
                cover["sat_pos"].add(job.shift)
            if (rounded < SAMPLE_MIN).any():
                cover["sat_neg"].add(job.shift)
    return cover
