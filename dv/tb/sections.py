# =============================================================================
# sections.py : section stimulus with descriptors and tagged beats
# =============================================================================

from dataclasses import dataclass, field

from model import fhc_model

from .axis import DescItem, IqBeat

TAG_MODULO = 16


def pack_beat(components):
    value = 0
    for index, component in enumerate(components):
        value |= (int(component) & 0xFFFF) << (16 * index)
    return value


def default_recip(step):
    return (2 * 65536 + step) // (2 * step) if step else 0


@dataclass
class Section:
    uid: int
    stream: int
    start_prb: int
    prb_count: int
    mask: int
    qam_bits: int
    step: int
    recip: int
    tag: int
    prbs: list
    desc: int
    beats: list = field(default_factory=list)

    def describe(self):
        text = (f"stream {self.stream} start {self.start_prb} count {self.prb_count} "
                f"mask {self.mask:#04x} tag {self.tag}")
        if self.mask & 1:
            text += f" k {self.qam_bits} step {self.step} recip {self.recip}"
        return text

    def desc_item(self, gap=0):
        return DescItem(self.desc, gap, self.uid)


class SectionMaker:
    """Builds sections whose descriptor and first beat carry the same tag,
    advancing the tag by one per section."""

    def __init__(self, tag=0):
        self.tag = tag
        self.uid = 0

    def make(self, stream, prbs, mask=0, qam_bits=0, step=0, recip=None,
             start_prb=0, prb_count=None, tag=None, gap=0):
        prbs = [[int(v) for v in prb] for prb in prbs]
        if prb_count is None:
            prb_count = len(prbs)
        if recip is None:
            recip = default_recip(step)
        if tag is None:
            tag = self.tag
            self.tag = (self.tag + 1) % TAG_MODULO
        desc = fhc_model.Descriptor(stream, start_prb, prb_count, mask, qam_bits,
                                    step, recip, tag).pack()
        section = Section(self.uid, stream, start_prb, prb_count, mask, qam_bits,
                          step, recip, tag, prbs, desc)
        self.uid += 1

        # Tag bits of unmarked beats are ignored by the engine, so give them
        # a different value to catch a design that looks at them.
        other = (tag + 7) % TAG_MODULO
        for index, prb in enumerate(prbs):
            for half in range(2):
                first = index == 0 and half == 0
                tuser = (1 | (tag << 1)) if first else (other << 1)
                last = index == len(prbs) - 1 and half == 1
                meta = (section.uid, index, half)
                section.beats.append(IqBeat(pack_beat(prb[12 * half:12 * half + 12]),
                                            tuser, int(last),
                                            gap if first else 0, meta))
        return section
