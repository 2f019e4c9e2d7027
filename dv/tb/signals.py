# =============================================================================
# signals.py : safe reads and writes of design nets
# =============================================================================


def read_int(signal):
    """Integer value of a net, or None while any bit is X or Z."""
    value = signal.value
    try:
        return int(value)
    except ValueError:
        return None


def read_bit(signal):
    value = read_int(signal)
    return None if value is None else value & 1


class Driver:
    """Writes a net only when its value changes, to keep simulation fast."""

    def __init__(self, signal, initial=0):
        self.signal = signal
        self.current = None
        self.set(initial)

    def set(self, value):
        value = int(value)
        if value != self.current:
            self.signal.value = value
            self.current = value
