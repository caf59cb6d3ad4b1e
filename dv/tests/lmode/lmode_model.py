"""Reference model of the list-mode record stream, written from the specification."""

from dataclasses import dataclass, field

TIME_MASK = (1 << 48) - 1
TAG_PERIOD = 125_000_000

ITEM_SINGLE, ITEM_MARKER, ITEM_OPEN, ITEM_CLOSE = range(4)

REC_EVENT = 1
REC_TIME_TAG = 2
REC_GATE_TAG = 3
REC_LOSS = 4
REC_OPEN = 5
REC_CLOSE = 6
REC_GATE_STATE = 7

CLASS_PROMPT, CLASS_DELAYED, CLASS_OTHER, CLASS_UNCOUNTED = range(4)


@dataclass
class Item:
    """One record-stream item as bx_lor sends it."""
    kind: int
    time: int = 0
    pair_class: int = 0
    crystal_a: int = 0
    crystal_b: int = 0
    energy_a: int = 0
    energy_b: int = 0
    tof: int = 0
    tof_bin: int = 0
    repeat: int = 1

    def pack(self):
        """Return the packed bx_record_item_t value."""
        value = self.kind
        for width, part in ((1, self.pair_class), (48, self.time), (18, self.crystal_a),
                            (18, self.crystal_b), (10, self.energy_a), (10, self.energy_b),
                            (16, self.tof & 0xFFFF), (6, self.tof_bin)):
            value = (value << width) | (part & ((1 << width) - 1))
        return value


@dataclass
class Frame:
    start: int
    stop: int
    number: int


@dataclass
class Expected:
    """One expected record with the gate levels in force at its position, or a run of equal ones."""
    value: int
    levels: int
    record_class: int
    repeat: int = 1


def field_of(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def record_type(value):
    return value >> 124


def record_time(value):
    return value & TIME_MASK


def event_record(item):
    value = item.time & TIME_MASK
    value |= item.crystal_a << 48
    value |= item.crystal_b << 66
    value |= item.energy_a << 84
    value |= item.energy_b << 94
    value |= (item.tof & 0xFFF) << 104
    value |= item.tof_bin << 116
    value |= item.pair_class << 122
    return value | (REC_EVENT << 124)


def time_tag_record(time, number, index):
    return (time & TIME_MASK) | (number << 48) | (index << 64) | (REC_TIME_TAG << 124)


def gate_tag_record(stamp, levels, changed):
    return (stamp & TIME_MASK) | (levels << 48) | (changed << 52) | (REC_GATE_TAG << 124)


def loss_record(prompt, delayed, other, number):
    return prompt | (delayed << 32) | (other << 64) | (number << 96) | (REC_LOSS << 124)


def open_record(frame):
    return frame.start | (frame.number << 48) | (frame.stop << 64) | (REC_OPEN << 124)


def close_record(frame, lost_prompt=0, lost_delayed=0):
    lost_prompt = min(lost_prompt, (1 << 24) - 1)
    lost_delayed = min(lost_delayed, (1 << 24) - 1)
    return (frame.stop | (frame.number << 48) | (lost_prompt << 64) | (lost_delayed << 88)
            | (REC_CLOSE << 124))


def gate_state_record(time, levels):
    return (time & TIME_MASK) | (levels << 48) | (REC_GATE_STATE << 124)


def elapsed(time, start):
    return (time - start) & TIME_MASK


def precedes(a, b):
    diff = (b - a) & TIME_MASK
    return diff != 0 and diff < (1 << 47)


@dataclass
class Model:
    """Expected records of a lossless run for one frame at a time."""
    initial_levels: int = 0
    records: list = field(default_factory=list)

    def run(self, items, frame, edges, armed_at=None, start_true=None):
        """items: Item list; edges: (stamp, levels, changed) or (stamp, levels, changed, dropped) in stamp order,
        from reset on. An edge stamped from armed_at, the time base at the arm, up to the start is before the
        start even when the start is 2^47 or more ahead. With start_true, the edge stamps are true times that
        never wrap and the frame starts at start_true, so a stamp 2^47 or more past the start is after the stop."""
        levels = self.initial_levels
        pending = []
        lead = None if armed_at is None else elapsed(frame.start, armed_at)

        def stamp_elapsed(stamp):
            return elapsed(stamp, frame.start) if start_true is None else stamp - start_true

        for stamp, edge_levels, changed, dropped in fold_dropped(edges, frame):
            early = lead is not None and 0 < elapsed(frame.start, stamp) <= lead
            before = precedes(stamp, frame.start) if start_true is None else stamp < start_true
            if before or early:
                levels = edge_levels
            else:
                pending.append((stamp, edge_levels, changed, dropped))
        length = elapsed(frame.stop, frame.start)
        is_open = False
        tag = 1

        def emit(value, record_class=CLASS_OTHER, repeat=1):
            self.records.append(Expected(value, levels, record_class, repeat))

        def flush(limit):
            # Write gate and time tags due at or before the elapsed time limit, earliest first
            nonlocal tag, levels
            while True:
                tag_elapsed = tag * TAG_PERIOD
                tag_ok = tag_elapsed < length and (limit is None or tag_elapsed <= limit)
                gate_ok = False
                if pending:
                    gate_elapsed = stamp_elapsed(pending[0][0])
                    gate_ok = gate_elapsed < length and (limit is None or gate_elapsed <= limit)
                if gate_ok and (not tag_ok or gate_elapsed < tag_elapsed):
                    stamp, edge_levels, changed, dropped = pending.pop(0)
                    if dropped:
                        # Stand the dropped tags in front of the gate state record that reports them
                        for record in dropped:
                            emit(record)
                        levels = edge_levels
                        emit(gate_state_record(stamp, edge_levels), CLASS_UNCOUNTED)
                    else:
                        levels = edge_levels
                        emit(gate_tag_record(stamp, edge_levels, changed))
                elif tag_ok:
                    emit(time_tag_record((frame.start + tag_elapsed) & TIME_MASK, frame.number, tag))
                    tag += 1
                else:
                    return

        for item in items:
            if item.kind == ITEM_OPEN:
                is_open = True
                tag = 1
                emit(open_record(frame))
            elif item.kind == ITEM_CLOSE:
                flush(None)
                emit(close_record(frame), CLASS_OTHER)
                is_open = False
            else:
                if is_open:
                    item_elapsed = elapsed(item.time, frame.start)
                    if item_elapsed < length:
                        flush(item_elapsed)
                if item.kind == ITEM_SINGLE:
                    emit(event_record(item), item.pair_class, item.repeat)
        return self.records


def inside(stamp, frame):
    return elapsed(stamp, frame.start) < elapsed(frame.stop, frame.start)


def fold_dropped(edges, frame):
    """Merge each run of dropped edges inside the frame into one entry at the last of them, holding the gate tags
    they lose. A dropped edge outside the frame loses no record and ends the run like a kept edge."""
    folded = []
    run = []
    for edge in edges:
        stamp, levels, changed = edge[:3]
        if len(edge) > 3 and edge[3] and inside(stamp, frame):
            run.append(gate_tag_record(stamp, levels, changed))
            last = (stamp, levels)
            continue
        if run:
            folded.append((*last, 0, run))
            run = []
        folded.append((stamp, levels, changed, []))
    if run:
        folded.append((*last, 0, run))
    return folded


def check_stream(actual, expected, frame_number_of=None):
    """Match written records against the lossless expectation.

    A loss record must account for the run of expected records missing just before the next written
    one, by class, and be followed by a gate state record with that record's time and gate levels. The
    gate state record of dropped gate edges is uncounted: it is either the one written after the loss
    record or dropped with the records around it. An expected run of equal records must be lost whole.
    Returns (written events by class, lost by class, loss records seen)."""
    position = 0
    lost = [0, 0, 0]
    frame_lost = [0, 0]
    losses = 0
    written = [0, 0]
    index = 0
    while index < len(actual):
        value = actual[index]
        kind = record_type(value)
        if kind == REC_LOSS:
            counts = [field_of(value, 0, 32), field_of(value, 32, 32), field_of(value, 64, 32)]
            seen = [0, 0, 0, 0]
            while sum(seen[:3]) < sum(counts):
                assert position < len(expected), f"loss record {counts} runs past the expected stream"
                seen[expected[position].record_class] += expected[position].repeat
                position += 1
            assert seen[:3] == counts, f"loss record counts {counts}, dropped run holds {seen[:3]}"
            if frame_number_of is not None:
                assert field_of(value, 96, 16) == frame_number_of, "loss record frame number"
            for k in range(3):
                lost[k] += counts[k]
            frame_lost[0] += counts[0]
            frame_lost[1] += counts[1]
            losses += 1
            index += 1
            assert index < len(actual), "loss record is the last record"
            state = actual[index]
            assert record_type(state) == REC_GATE_STATE, f"record after loss is type {record_type(state)}"
            assert position < len(expected), "gate state record after the end of the stream"
            following = expected[position]
            if following.record_class == CLASS_UNCOUNTED and state != following.value:
                position += 1
                assert position < len(expected), "gate state record after the end of the stream"
                following = expected[position]
            assert state == gate_state_record(record_time(following.value), following.levels), \
                f"gate state {state:032x}, expected time {record_time(following.value):x} levels {following.levels}"
            if following.record_class == CLASS_UNCOUNTED:
                position += 1
            index += 1
            continue
        assert position < len(expected), f"record {value:032x} beyond the expected stream"
        assert expected[position].repeat == 1, f"record {index} written from a run that should be lost whole"
        want = expected[position].value
        if kind == REC_CLOSE and record_type(want) == REC_CLOSE:
            want |= (min(frame_lost[0], (1 << 24) - 1) << 64) | (min(frame_lost[1], (1 << 24) - 1) << 88)
            frame_lost = [0, 0]
        if value != want:
            context = "\n".join(f"  {k}: got {actual[k]:032x} expected {expected[k - index + position].value:032x}"
                                for k in range(max(0, index - 4), min(len(actual), index + 4))
                                if 0 <= k - index + position < len(expected))
            raise AssertionError(f"record {index}: got {value:032x}, expected {want:032x}\n{context}")
        if kind == REC_EVENT:
            written[field_of(value, 122, 1)] += 1
        position += 1
        index += 1
    assert position == len(expected), f"{len(expected) - position} expected records never written"
    return written, lost, losses


def offset(time, start):
    """Signed distance of a time from the frame start."""
    distance = elapsed(time, start)
    return distance - (1 << 48) if distance >> 47 else distance


def check_host_levels(actual, edges, frame, initial=0):
    """Follow the gate levels a host learns from gate tags and gate state records through one frame's records.

    From the first such record on, the host's levels must equal the levels after every edge the record's position
    has passed, dropped ones included, except while a dropped edge inside the frame still waits for the gate state
    record that reports it. A time tag and the frame close record go ahead of an edge at their own time, the other
    records after it. Returns the number of records checked."""
    marks = [(offset(edge[0], frame.start), edge[1], len(edge) > 3 and edge[3] and inside(edge[0], frame))
             for edge in edges]
    host = None
    reported = None
    checked = 0
    for value in actual:
        kind = record_type(value)
        if kind == REC_OPEN:
            host = None
            continue
        if kind == REC_LOSS:
            continue
        position = offset(frame.stop if kind == REC_CLOSE else record_time(value), frame.start)
        passed = [m for m in marks if m[0] < position or (m[0] == position and kind not in (REC_TIME_TAG, REC_CLOSE))]
        truth = passed[-1][1] if passed else initial
        if kind in (REC_GATE_TAG, REC_GATE_STATE):
            host = field_of(value, 48, 4)
        if kind == REC_GATE_STATE:
            reported = position
        waiting = any(m[2] and (reported is None or m[0] > reported) for m in passed)
        if host is None or waiting:
            continue
        assert host == truth, f"host gate levels {host:x} after record {value:032x}, block levels {truth:x}"
        checked += 1
    return checked
