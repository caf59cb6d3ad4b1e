"""Calibration entries and bank selection"""

from dataclasses import dataclass

from .timebase import TIME_MASK, sext, unwrap


@dataclass(frozen=True)
class CalibEntry:
    time_offset: int = 0
    energy_gain: int = 1024
    energy_offset: int = 0
    window_low: int = 0
    window_high: int = 1023

    def pack(self):
        return ((self.time_offset & 0x7FF) | (self.energy_gain & 0xFFF) << 11
                | (self.energy_offset & 0x7FF) << 23 | (self.window_low & 0x3FF) << 34
                | (self.window_high & 0x3FF) << 44)

    @classmethod
    def unpack(cls, value):
        return cls(sext(value, 11), (value >> 11) & 0xFFF, sext(value >> 23, 11),
                   (value >> 34) & 0x3FF, (value >> 44) & 0x3FF)

    def apply(self, time, energy):
        """Return (calibrated time, calibrated energy, kept)."""
        t_cal = (time + self.time_offset) & TIME_MASK
        e_sum = ((energy * self.energy_gain) >> 10) + self.energy_offset
        e_cal = min(max(e_sum, 0), 1023)
        return t_cal, e_cal, self.window_low <= e_cal <= self.window_high


IDENTITY = CalibEntry()


class CalibBanks:
    """Active and shadow bank of one link with the lane's swap state.

    Every decision compares long times. S, the lane's newest time and the completion time are kept unbounded, on the
    time line of the time base the caller passes, and a 48-bit time taken with a time base is placed at the value
    nearest to it, as the era of an item is given at its time check. A time passed without a time base is taken as
    unbounded already.

    A pending swap selects the bank by raw time against S. The lane completes the swap once its floor no longer
    precedes S. The model takes the floor as T - HORIZON, where T is the newest calibrated time or heartbeat time
    the lane has seen, so the block completes a few cycles after the model does: a single whose raw time precedes
    S and that arrives within RISK_LSB of the model's completion is reported as timing dependent. After completion
    a raw time before S is late until the time base is 2 * WATCHDOG_LIMIT past S or the next swap is armed. A swap
    that completes once the time base has been that far past S leaves the check off.

    While the lane is stalled, T also takes a synthetic heartbeat at each word the lane receives, placed at the time
    base that word was sent with. The block gives its own from other cycles, so its completion can come a few cycles
    earlier or later. That changes no single, because a stalled lane reaches S only with the time base
    WATCHDOG_LIMIT past S. A raw time before S then fails the time check, or arrives after the late check expired.
    """

    RISK_LSB = 200 * 326

    def __init__(self, horizon=10240, watchdog_limit=250000):
        self.active = {}
        self.shadow = {}
        self.swap_time = None
        self.horizon = horizon
        self.watchdog_limit = watchdog_limit
        self.late_time = None
        self.expired = False
        self.newest = None
        self.completed_at = None
        self.completions = 0
        self.scheduled = []
        self.at_risk = []

    def write_shadow(self, local, entry):
        self.shadow[local] = entry

    def schedule_swap(self, swap_time, word_index, shadow=None):
        """Arm a swap at S (unbounded) when the lane's word word_index is received (the first word sent after the
        arm).

        shadow, when given, is the shadow bank the host loaded before that arm. Swaps are scheduled in order.
        """
        self.scheduled.append((swap_time, word_index, shadow))

    def arm_swap(self, swap_time):
        self.swap_time = swap_time
        self.late_time = None
        self.expired = False

    def complete_swap(self, timebase=None):
        if self.swap_time is not None:
            self.active, self.shadow = self.shadow, dict(self.active)
            self.late_time = None if self.expired else self.swap_time
            self.swap_time = None
            self.completed_at = timebase
            self.completions += 1

    def word(self, index):
        """Arm a scheduled swap at its word."""
        while self.scheduled and self.scheduled[0][1] == index:
            swap_time, _, shadow = self.scheduled.pop(0)
            if shadow is not None:
                self.shadow = dict(shadow)
            self.arm_swap(swap_time)

    @staticmethod
    def _long(time, timebase):
        return time if timebase is None else unwrap(time, timebase)

    def _expire(self, timebase):
        # End the check at a time base 2 * WATCHDOG_LIMIT or more past S. The model sees the time base only at its
        # singles and heartbeats.
        start = self.swap_time if self.swap_time is not None else self.late_time
        if start is not None and timebase is not None and timebase - start >= 2 * self.watchdog_limit:
            self.late_time = None
            self.expired = True

    def observe(self, time, timebase):
        """Take a calibrated single time or heartbeat time into the lane's newest time."""
        self._expire(timebase)
        time = self._long(time, timebase)
        if self.newest is None or time > self.newest:
            self.newest = time
        if self.swap_time is not None and self.newest - self.horizon >= self.swap_time:
            self.complete_swap(timebase)

    def stall(self, timebase):
        """Take the synthetic heartbeat of a stalled lane, at timebase - WATCHDOG_LIMIT + HORIZON."""
        self.observe(timebase - self.watchdog_limit + self.horizon, timebase)

    def entry(self, local, raw_time, timebase=None):
        """Return the entry used for a single of raw time raw_time, or None when undefined (no late check)."""
        if self.swap_time is not None and self._long(raw_time, timebase) >= self.swap_time:
            return self.shadow.get(local)
        return self.active.get(local)

    def select(self, local, raw_time, timebase):
        """Return (entry, late) for a single of raw time raw_time received at time base timebase."""
        self._expire(timebase)
        raw = self._long(raw_time, timebase)
        if self.late_time is not None and raw < self.late_time:
            if self.completed_at is not None and timebase - self.completed_at < self.RISK_LSB:
                self.at_risk.append((local, raw_time, timebase))
            return None, True
        return self.entry(local, raw), False
