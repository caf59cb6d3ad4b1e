"""Checks and stimulus for the delayed coincidence engine testbench."""

import sys
from pathlib import Path

# Take the driver shared with the prompt engine's bench
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "coinc"))

import delay_model  # noqa: E402
from delay_model import (CLASS_DELAYED, ITEM_CLOSE, ITEM_MARKER, ITEM_OPEN,  # noqa: E402
                         ITEM_SINGLE, FrameLine, Pause, reference)
from engine_bench import EngineBench, Stimulus  # noqa: E402

STIMULUS = Stimulus(delay_model)
make_single = STIMULUS.make_single
single_item = STIMULUS.single_item
marker_item = STIMULUS.marker_item
frame_item = STIMULUS.frame_item
poisson_frame = STIMULUS.poisson_frame
stepped_segment = STIMULUS.stepped_segment


class Bench(EngineBench):
    """The shared driver with a delay setting and the delayed engine's output checks."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed, STIMULUS)
        self.line_depth = int(dut.DELAY_DEPTH.value)
        self.delay = 10_000

    def configure(self, window=None, delay=None, policy=None, table=None):
        if delay is not None:
            self.delay = delay
        self.dut.delay_i.value = self.delay
        super().configure(window=window, policy=policy, table=table)

    def expected(self, items):
        """Model the items, which must be the last ones sent, at the cycles the input took them."""
        count = sum(1 for item in items if not isinstance(item, Pause))
        assert count <= len(self.taken_cycles), (
            f"{count} items to model, {len(self.taken_cycles)} taken by the input")
        cycles = self.taken_cycles[len(self.taken_cycles) - count:]
        return reference(items, self.window, self.delay, self.policy, self.table, self.depth,
                         self.line_depth, cycles)

    def check(self, items, outputs=None, expect_counts=True, restart=()):
        """Compare outputs with the reference model and check the output floor rules.

        restart lists output positions from which the floor is checked afresh.
        """
        outputs = self.outputs if outputs is None else outputs
        expected, counts = self.expected(items)
        observed = []
        for output in outputs:
            kind = output["kind"]
            assert output["class"] == CLASS_DELAYED, f"pair class {output['class']}"
            if kind == ITEM_OPEN:
                observed.append(("open", output["event_time"]))
            elif kind == ITEM_CLOSE:
                observed.append(("close", output["event_time"]))
            elif kind == ITEM_SINGLE:
                assert output["event_time"] == output["first"].time, "event time is not t'"
                observed.append(("pair", output["first"], output["second"]))
        self.compare(observed, expected)
        self.check_floor(outputs, restart)
        self.check_counters(outputs, observed, counts["PAIRS"], counts, expect_counts)
        return counts

    def check_floor(self, outputs, restart=()):
        """Markers lie inside frames, never fall within a frame and never pass a later pair."""
        inside = False
        line = None
        last_marker = None
        last_pair = None
        for position, output in enumerate(outputs):
            kind = output["kind"]
            if position in restart:
                line = FrameLine(output["event_time"])
                last_marker = None
                last_pair = None
            if kind == ITEM_OPEN:
                assert not inside, "frame open inside a frame"
                inside = True
                line = FrameLine(output["event_time"])
                last_marker = None
                last_pair = None
            elif kind == ITEM_CLOSE:
                assert inside, "frame close outside a frame"
                inside = False
            elif kind == ITEM_MARKER:
                assert inside, "marker outside a frame"
                floor = line.place(output["event_time"])
                if last_marker is not None:
                    assert floor >= last_marker, "output floor fell"
                last_marker = floor
            else:
                assert inside, "pair outside a frame"
                time = line.place(output["event_time"])
                if last_marker is not None:
                    assert time >= last_marker, (
                        f"pair at {output['event_time']:#x} {last_marker - time} LSB below the earlier floor")
                if last_pair is not None:
                    assert time >= last_pair, "pair event times fell"
                last_pair = time
