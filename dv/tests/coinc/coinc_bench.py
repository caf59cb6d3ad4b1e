"""Checks and stimulus for the prompt coincidence engine testbench."""

import coinc_model
from coinc_model import ITEM_CLOSE, ITEM_MARKER, ITEM_OPEN, ITEM_SINGLE, TIME_MASK, FrameLine, reference
from engine_bench import EngineBench, Stimulus

STIMULUS = Stimulus(coinc_model)
make_single = STIMULUS.make_single
single_item = STIMULUS.single_item
marker_item = STIMULUS.marker_item
frame_item = STIMULUS.frame_item
poisson_frame = STIMULUS.poisson_frame
stepped_segment = STIMULUS.stepped_segment


def input_places(items):
    """Map each frame's single and marker times to their places on the frame's line, or to None when one time
    lies at two places."""
    frames = []
    places = None
    line = None
    for item in items:
        if item.kind == ITEM_OPEN:
            places = {}
            frames.append(places)
            line = None
        elif item.kind == ITEM_CLOSE:
            places = None
        elif places is not None:
            time = item.single.time
            if line is None:
                line = FrameLine(time)
            place = line.place(time)
            places[time] = place if places.get(time, place) == place else None
    return frames


class Bench(EngineBench):
    """The shared driver with the prompt engine's output checks."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed, STIMULUS)

    def check(self, items, outputs=None, expect_counts=True, prefix_only=False, restart=()):
        """Compare outputs with the reference model and check the output floor rules.

        restart lists output positions from which the floor is checked afresh.
        """
        outputs = self.outputs if outputs is None else outputs
        expected, counts = reference(items, self.window, self.policy, self.table, self.depth)
        observed = []
        for output in outputs:
            kind = output["kind"]
            assert output["class"] == 0, f"pair class {output['class']} on the prompt engine"
            if kind == ITEM_OPEN:
                observed.append(("open", output["first"].time))
            elif kind == ITEM_CLOSE:
                observed.append(("close", output["first"].time))
            elif kind == ITEM_SINGLE:
                assert output["event_time"] == output["first"].time, "event time is not the opener"
                observed.append(("pair", output["first"], output["second"]))
        wanted = []
        for event in expected:
            if event[0] == "pair":
                wanted.append(event)
            else:
                wanted.append((event[0], event[1].single.time))
        if prefix_only:
            assert observed == wanted[:len(observed)], "outputs before reset are not a prefix"
        else:
            self.compare(observed, wanted)
        self.check_floor(outputs, restart, items)
        pairs = sum(1 for event in wanted if event[0] == "pair")
        self.check_counters(outputs, observed, pairs, counts, expect_counts)
        return counts

    def check_floor(self, outputs, restart=(), items=None):
        """Markers lie inside frames, never fall within a frame and never pass a later pair.

        With items, every output time that one input time of its frame carries is placed where that input lies,
        so an output that steps 2^47 LSB or more past the one before still reads as later.
        """
        frames = input_places(items) if items is not None else []
        inside = False
        line = None
        places = {}
        last_marker = None

        def place(time):
            known = places.get(time)
            if known is None:
                return line.place(time)
            line.position, line.time = known, time
            return known

        for position, output in enumerate(outputs):
            kind = output["kind"]
            if position in restart:
                line = FrameLine(output["event_time"])
                last_marker = None
            if kind == ITEM_OPEN:
                assert not inside, "frame open inside a frame"
                inside = True
                line = FrameLine(output["event_time"])
                places = frames.pop(0) if frames else {}
                last_marker = None
            elif kind == ITEM_CLOSE:
                assert inside, "frame close outside a frame"
                inside = False
            elif kind == ITEM_MARKER:
                assert inside, "marker outside a frame"
                floor = place(output["event_time"])
                if last_marker is not None:
                    assert floor >= last_marker, "output floor fell"
                last_marker = floor
            elif line is not None:
                time = place(output["event_time"])
                if last_marker is not None:
                    assert time >= last_marker, (
                        f"pair at {output['event_time']:#x} {last_marker - time} LSB below the earlier floor")
