# =============================================================================
# monitors.py : inline check result monitor
# =============================================================================

from dataclasses import dataclass

from .signals import read_bit, read_int

# =============================================================================
# Packed layout of fhc_check_res_t, most significant field first
# =============================================================================

SEC_FIELDS = (
    ("stream", 4), ("start_prb", 9), ("prb_count", 9), ("mask", 7),
    ("qam_bits", 3), ("step", 16), ("recip", 17), ("budget", 5), ("seq", 10),
)
BEAT_FIELDS = SEC_FIELDS + (
    ("sec_first", 1), ("sec_last", 1), ("beat_b", 1), ("comps", 12 * 16),
)
EXP_FIELDS = BEAT_FIELDS + (("bfp_exp", 4 * 4), ("mu_shift", 4))
CHECK_FIELDS = EXP_FIELDS + (
    ("pass", 7), ("sig_energy", 35), ("err_energy", 6 * 36),
)
CHECK_WIDTH = sum(width for _, width in CHECK_FIELDS)

ERR_ENERGY_W = 36
NUM_ERR_CAND = 6


def unpack_fields(value, fields):
    out = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        out[name] = (value >> shift) & ((1 << width) - 1)
    return out


@dataclass
class CheckResult:
    cycle: int
    epoch: int
    pass_vec: int
    sig_energy: int
    err_energy: list
    stream: int
    mask: int


class CheckMonitor:
    """Collects dut.check_res whenever dut.check_res_valid is high."""

    def __init__(self, env, dut):
        self.env = env
        self.valid = dut.check_res_valid
        self.res = dut.check_res
        self.results = []
        width = len(self.res)
        if width != CHECK_WIDTH:
            raise AssertionError(f"check_res is {width} bits, the testbench decodes "
                                 f"{CHECK_WIDTH}: fhc_check_res_t changed")

    def sample(self, cycle):
        if self.env.in_reset:
            return
        valid = read_bit(self.valid)
        if not valid:
            return
        value = read_int(self.res)
        if value is None:
            self.env.violation(f"cycle {cycle}: check_res has X while valid")
            return
        fields = unpack_fields(value, CHECK_FIELDS)
        errors = [(fields["err_energy"] >> (ERR_ENERGY_W * i)) & ((1 << ERR_ENERGY_W) - 1)
                  for i in range(NUM_ERR_CAND)]
        self.results.append(CheckResult(cycle, self.env.epoch, fields["pass"],
                                        fields["sig_energy"], errors,
                                        fields["stream"], fields["mask"]))
