"""Frame arm and frame done model of bx_ctrl."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import regs  # noqa: E402

TIME_MOD = 1 << 48


class FrameControl:
    """Frame state, ARM_ERROR and INT_STATUS as the host sees them, advanced one event at a time.

    An arm is decided on the state of the cycle of its write handshake. Frame done in a cycle clears STATUS.ARMED
    from the next cycle, so an arm whose handshake shares the cycle of frame done still finds the frame armed.
    """

    def __init__(self):
        self.armed = False
        self.init_done = False
        self.swap_pending = False
        self.arm_error = 0
        self.int_status = 0
        self.arms = 0

    def reasons(self, frame_start, frame_stop, timebase, swap):
        lead = (frame_start - timebase) % TIME_MOD
        length = (frame_stop - frame_start) % TIME_MOD
        reasons = 0
        if self.armed:
            reasons |= regs.ARM_ERR_BUSY
        if not self.init_done:
            reasons |= regs.ARM_ERR_INIT
        if lead == 0 or length == 0 or lead + length >= TIME_MOD:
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
        return reasons

    def frame_done(self):
        """Apply frame done, which takes effect after every arm of the same cycle."""
        if self.armed:
            self.armed = False
            self.int_status |= regs.IRQ_FRAME_DONE

    def run(self, events):
        """Apply (cycle, kind, arguments) events in cycle order, arms ahead of frame done within a cycle."""
        order = {"arm": 0, "frame_done": 1}
        results = []
        for cycle, kind, arguments in sorted(events, key=lambda event: (event[0], order[event[1]])):
            if kind == "arm":
                results.append((cycle, self.arm(**arguments)))
            else:
                self.frame_done()
        return results

    def status(self):
        return (regs.ST_INIT_DONE if self.init_done else 0) | (regs.ST_ARMED if self.armed else 0)
