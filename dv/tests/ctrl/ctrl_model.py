"""Frame arm, write lock and interrupt model of bx_ctrl."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import regs  # noqa: E402
from model.regs import ARM_LEAD_MIN, ARM_MARGIN, SWAP_LEAD_LIMIT, arm_times_refused  # noqa: E402,F401

TIME_MOD = 1 << 48

# An accepted arm pulses arm_o, which clears the stage counters, in this cycle after its write handshake
CLEAR_DELAY = 3


class FrameControl:
    """Frame state, ARM_ERROR and INT_STATUS as the host sees them, advanced one event at a time.

    A host write is decided on the state of the cycle of its write handshake. An event of that cycle takes effect
    after the write, so an arm in the cycle of frame done still finds the frame armed, and a W1C write in the cycle
    of an interrupt event leaves the bit set.
    """

    # Host writes of a cycle go ahead of the block events of the same cycle
    ORDER = {"arm": 0, "clear": 0, "config": 0, "calib": 0,
             "frame_done": 1, "swap_done": 1, "init_done": 1, "event": 1}

    def __init__(self):
        self.armed = False
        self.init_done = False
        self.swap_pending = False
        self.arm_error = 0
        self.int_status = 0
        self.arms = 0
        self.swap_arms = 0

    def reasons(self, frame_start, frame_stop, timebase, swap):
        reasons = 0
        if self.armed:
            reasons |= regs.ARM_ERR_BUSY
        if not self.init_done:
            reasons |= regs.ARM_ERR_INIT
        if arm_times_refused(frame_start, frame_stop, timebase, swap):
            reasons |= regs.ARM_ERR_TIMES
        if swap and self.swap_pending:
            reasons |= regs.ARM_ERR_SWAP
        return reasons

    def arm(self, frame_start, frame_stop, timebase, swap=False):
        """Apply a CONTROL.ARM write with its handshake in the current cycle, and return its reasons."""
        reasons = self.reasons(frame_start, frame_stop, timebase, swap)
        if reasons:
            self.arm_error = reasons
            self.int_status |= regs.IRQ_ARM_REFUSED
        else:
            self.arm_error = 0
            self.armed = True
            self.arms += 1
            if swap:
                self.swap_pending = True
                self.swap_arms += 1
        return reasons

    def config(self):
        """Return whether a configuration write in the current cycle is refused as locked."""
        return self.armed

    def calib(self):
        """Return whether a calibration write in the current cycle is refused for a pending swap."""
        return self.swap_pending

    def clear(self, mask):
        self.int_status &= ~mask

    def event(self, bits):
        self.int_status |= bits

    def frame_done(self):
        if self.armed:
            self.armed = False
            self.int_status |= regs.IRQ_FRAME_DONE

    def swap_done(self):
        if self.swap_pending:
            self.swap_pending = False
            self.int_status |= regs.IRQ_SWAP_DONE

    def init_done_event(self):
        if not self.init_done:
            self.init_done = True
            self.int_status |= regs.IRQ_INIT_DONE

    def run(self, events):
        """Apply (cycle, kind, arguments) events in cycle order, host writes ahead of events within a cycle, and
        return (cycle, result) of every host write."""
        actions = {"arm": self.arm, "config": self.config, "calib": self.calib, "clear": self.clear,
                   "event": self.event, "frame_done": self.frame_done, "swap_done": self.swap_done,
                   "init_done": self.init_done_event}
        results = []
        for cycle, kind, arguments in sorted(events, key=lambda event: (event[0], self.ORDER[event[1]])):
            result = actions[kind](**arguments)
            if self.ORDER[kind] == 0:
                results.append((cycle, result))
        return results

    def status(self):
        return ((regs.ST_INIT_DONE if self.init_done else 0) | (regs.ST_ARMED if self.armed else 0)
                | (regs.ST_SWAP_PENDING if self.swap_pending else 0))
