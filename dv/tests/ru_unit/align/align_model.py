# =============================================================================
# align_model.py : uplink pairing and window rules cycle by cycle
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

ID_MOD = 1 << 16
HALF_ID = 1 << 15
COUNT_MAX = (1 << 17) - 1

EVENTS = ("lost", "stale", "unmarked", "late", "short", "long")


# =============================================================================
# Descriptors
# =============================================================================


@dataclass
class Desc:
    section_id: int
    tag: int = 0
    start_prb: int = 0
    prb_count: int = 1
    mask: int = 1
    shift: int = 0
    reserved: int = 0

    @property
    def word(self):
        return (self.section_id | self.tag << 16 | self.start_prb << 20
                | self.prb_count << 29 | self.mask << 38 | self.shift << 42
                | self.reserved << 44)

    @property
    def beats(self):
        return 2 * self.prb_count

    def valid(self, sources, prb_limit):
        if self.mask == 0 or self.mask >> sources:
            return False
        if self.prb_count == 0 or self.start_prb + self.prb_count > prb_limit:
            return False
        return self.shift <= 2


@dataclass
class Head:
    mark: int
    section_id: int
    last: int


# =============================================================================
# Expected behaviour of one cycle
# =============================================================================


@dataclass
class Issue:
    add: int
    shift: int
    mark: int
    tag: int
    section_id: int
    fill: int
    last: int


@dataclass
class Cycle:
    pop: int = 0
    issue: Issue = None
    invalid: int = 0
    zero_section: int = 0
    events: dict = field(default_factory=lambda: {name: 0 for name in EVENTS})

    def event(self, name, source):
        self.events[name] |= 1 << source


# =============================================================================
# Source standing
# =============================================================================

# Standing of a source towards the active section
OUTSIDE = "outside"   # not in the mask, or no section
WAITING = "waiting"   # needs the marked beat
INSIDE = "inside"     # paired, needs the next beat of its section
ABSENT = "absent"     # adds zeros, clears the rest of the section at its head
ENDED = "ended"       # its section ended early, adds zeros


@dataclass
class Source:
    standing: str = OUTSIDE
    discarding: bool = False   # stale or long discard under way
    persistent: bool = False   # made absent by the window, no beat seen since
    own: bool = False          # absent, discarding the rest of its own section


class AlignModel:
    """The aligner's rules applied to the heads it sees in one cycle.

    A section becomes active in the cycle after the previous one issues its
    last beat or is dropped, and a descriptor accepted into an empty queue
    becomes active two cycles after its acceptance. A lost source becomes
    absent in the cycle after its marked beat is compared. Events are
    reported in the cycle of their cause."""

    def __init__(self, sources, desc_depth, out_slots, prb_limit=273):
        self.sources = sources
        self.desc_depth = desc_depth
        self.out_slots = out_slots
        self.prb_limit = prb_limit
        self.second_gap = 4 * prb_limit + 2
        self.reset()

    def reset(self):
        self.queue = deque()
        self.active = None
        self.fresh = False
        self.position = 0
        self.credits = self.out_slots
        self.count = 0
        self.running = False
        self.src = [Source() for _ in range(self.sources)]

    # -- queue -----------------------------------------------------------------

    def desc_ready(self, ul_enable):
        held = len(self.queue) + (self.active is not None)
        return int(self.running and bool(ul_enable) and held < self.desc_depth)

    @property
    def idle(self):
        return self.active is None and not self.queue

    @property
    def discarding(self):
        return any(source.discarding for source in self.src)

    # -- one cycle -------------------------------------------------------------

    def step(self, heads, credit_return, window, accepted):
        """Takes one Head or None a source, and the Desc accepted by the
        descriptor port in this cycle or None. Returns the Cycle expected."""
        out = Cycle()
        desc = self.active
        live = desc is not None and desc.valid(self.sources, self.prb_limit)
        complete = False
        if desc is not None and not live:
            out.invalid = 1
            complete = True

        needs = [False] * self.sources
        gives = [False] * self.sources
        becomes = [source.standing for source in self.src]
        for s, source in enumerate(self.src):
            head = heads[s]
            if not live or not desc.mask >> s & 1:
                self.outside(s, source, head, out)
                continue
            if source.standing == WAITING:
                self.waiting(s, source, head, desc, out, needs, gives, becomes)
            elif source.standing == INSIDE:
                if head is None:
                    needs[s] = True
                elif head.mark:
                    # a marked beat in the middle ends the source's section
                    out.event("short", s)
                    becomes[s] = ENDED
                else:
                    gives[s] = True
            elif source.standing == ABSENT:
                self.absent(s, source, head, desc, out)

        # issue, or count a blocked cycle
        room = self.credits > 0
        blocked = any(needs)
        issued = live and room and not blocked
        counting = live and room and blocked and any(h is not None for h in heads)
        reached = self.count + 1
        first = counting and reached >= max(window, 1)
        second = counting and reached >= max(window, 1) + self.second_gap
        for s in range(self.sources):
            if needs[s] and ((first and heads[s] is None) or second):
                if self.src[s].standing == INSIDE:
                    self.src[s].own = True
                becomes[s] = ABSENT
                self.src[s].persistent = True
                out.event("late", s)

        if issued:
            final = self.position == desc.beats - 1
            add = 0
            for s in range(self.sources):
                if not gives[s]:
                    continue
                add |= 1 << s
                out.pop |= 1 << s
                head = heads[s]
                if head.last and not final:
                    out.event("short", s)
                    becomes[s] = ENDED
                elif final and not head.last:
                    out.event("long", s)
                    self.src[s].discarding = True
                elif becomes[s] == WAITING:
                    becomes[s] = INSIDE
            out.issue = Issue(add=add, shift=desc.shift, mark=int(self.position == 0),
                              tag=desc.tag, section_id=desc.section_id, fill=int(add == 0),
                              last=int(final))
            out.zero_section = int(self.position == 0 and add == 0)
            self.credits -= 1
            self.position += 1
            complete = complete or final

        if issued:
            self.count = 0
        elif counting:
            self.count = min(self.count + 1, COUNT_MAX)
        self.credits += credit_return
        assert self.credits <= self.out_slots, "model: credit returned beyond the slots"

        for s, source in enumerate(self.src):
            source.standing = becomes[s]
            if heads[s] is not None:
                source.persistent = False

        # the next section, then this cycle's descriptor
        if complete or self.active is None:
            self.start_next()
        else:
            self.fresh = False
        if accepted is not None:
            self.queue.append(accepted)
        self.running = True
        return out

    def absent(self, s, source, head, desc, out):
        if head is None:
            return
        if head.mark:
            source.discarding = False
            source.own = False
            if head.section_id == desc.section_id:
                out.pop |= 1 << s
                source.own = not head.last
            return
        out.pop |= 1 << s
        if not source.discarding and not source.own:
            out.event("unmarked", s)
        if head.last:
            source.discarding = False
            source.own = False

    def outside(self, s, source, head, out):
        if source.discarding and head is not None:
            if head.mark:
                source.discarding = False
            else:
                out.pop |= 1 << s
                if head.last:
                    source.discarding = False

    def waiting(self, s, source, head, desc, out, needs, gives, becomes):
        if self.fresh and source.persistent and head is None:
            out.event("late", s)
            becomes[s] = ABSENT
            return
        if head is None:
            needs[s] = True
            return
        if not head.mark:
            out.pop |= 1 << s
            if not source.discarding:
                out.event("unmarked", s)
            if head.last:
                source.discarding = False
            needs[s] = True
            return
        source.discarding = False
        distance = (head.section_id - desc.section_id) % ID_MOD
        if distance == 0:
            gives[s] = True
        elif distance < HALF_ID:
            out.event("lost", s)
            becomes[s] = ABSENT
            needs[s] = True
        else:
            out.event("stale", s)
            out.pop |= 1 << s
            source.discarding = not head.last
            needs[s] = True

    def start_next(self):
        self.active = self.queue.popleft() if self.queue else None
        self.fresh = self.active is not None
        self.position = 0
        if self.active is not None:
            self.count = 0
        live = self.active is not None and self.active.valid(self.sources, self.prb_limit)
        for s, source in enumerate(self.src):
            masked = live and self.active.mask >> s & 1
            source.standing = WAITING if masked else OUTSIDE
            source.own = False
