"""List-mode records and the descriptor ring"""

from dataclasses import dataclass

from .timebase import TIME_MASK

EVENT = 1
TIME_TAG = 2
GATE_TAG = 3
LOSS = 4
FRAME_OPEN = 5
FRAME_CLOSE = 6
GATE_STATE = 7
RECORD_NAMES = {1: "event", 2: "time_tag", 3: "gate_tag", 4: "loss", 5: "frame_open", 6: "frame_close",
                7: "gate_state"}

TAG_PERIOD = 125_000_000
RECORD_BYTES = 16
SAT24 = (1 << 24) - 1
INDEX_MASK = (1 << 32) - 1

# Status word bits
STATUS_BYTES_MASK = (1 << 24) - 1
STATUS_FRAME_END = 1 << 24
STATUS_IDLE = 1 << 25
STATUS_LOSS = 1 << 26
STATUS_DONE = 1 << 31


def record_type(record):
    return record >> 124


def event_record(binned):
    return (EVENT << 124 | (binned.event_time & TIME_MASK) | (binned.crystal_a & 0x3FFFF) << 48
            | (binned.crystal_b & 0x3FFFF) << 66 | (binned.energy_a & 0x3FF) << 84
            | (binned.energy_b & 0x3FF) << 94 | (binned.tof & 0xFFF) << 104 | (binned.tof_bin & 0x3F) << 116
            | (binned.pair_class & 1) << 122)


def time_tag_record(time, frame_number, index):
    return TIME_TAG << 124 | (time & TIME_MASK) | (frame_number & 0xFFFF) << 48 | (index & 0xFFFFFFFF) << 64


def loss_record(prompt, delayed, other, frame_number):
    return (LOSS << 124 | (prompt & 0xFFFFFFFF) | (delayed & 0xFFFFFFFF) << 32 | (other & 0xFFFFFFFF) << 64
            | (frame_number & 0xFFFF) << 96)


def frame_open_record(start, frame_number, stop):
    return FRAME_OPEN << 124 | (start & TIME_MASK) | (frame_number & 0xFFFF) << 48 | (stop & TIME_MASK) << 64


def frame_close_record(stop, frame_number, lost_prompt=0, lost_delayed=0):
    return (FRAME_CLOSE << 124 | (stop & TIME_MASK) | (frame_number & 0xFFFF) << 48
            | min(lost_prompt, SAT24) << 64 | min(lost_delayed, SAT24) << 88)


def gate_state_record(time, levels):
    return GATE_STATE << 124 | (time & TIME_MASK) | (levels & 0xF) << 48


def decode(record):
    """Return a dict of the fields of one record."""
    kind = record_type(record)
    time = record & TIME_MASK
    if kind == EVENT:
        tof = (record >> 104) & 0xFFF
        return dict(type="event", time=time, crystal_a=(record >> 48) & 0x3FFFF,
                    crystal_b=(record >> 66) & 0x3FFFF, energy_a=(record >> 84) & 0x3FF,
                    energy_b=(record >> 94) & 0x3FF, tof=tof - 4096 if tof >> 11 else tof,
                    tof_bin=(record >> 116) & 0x3F, pair_class=(record >> 122) & 1)
    if kind == LOSS:
        return dict(type="loss", prompt=record & 0xFFFFFFFF, delayed=(record >> 32) & 0xFFFFFFFF,
                    other=(record >> 64) & 0xFFFFFFFF, frame=(record >> 96) & 0xFFFF)
    if kind == FRAME_OPEN:
        return dict(type="frame_open", start=time, frame=(record >> 48) & 0xFFFF, stop=(record >> 64) & TIME_MASK)
    if kind == FRAME_CLOSE:
        return dict(type="frame_close", stop=time, frame=(record >> 48) & 0xFFFF,
                    lost_prompt=(record >> 64) & SAT24, lost_delayed=(record >> 88) & SAT24)
    if kind == TIME_TAG:
        return dict(type="time_tag", time=time, frame=(record >> 48) & 0xFFFF, index=(record >> 64) & 0xFFFFFFFF)
    if kind == GATE_TAG:
        return dict(type="gate_tag", time=time, levels=(record >> 48) & 0xF, changed=(record >> 52) & 0xF)
    if kind == GATE_STATE:
        return dict(type="gate_state", time=time, levels=(record >> 48) & 0xF)
    return dict(type=f"type{kind}", raw=record)


def unused_bits_clear(record):
    """True when every bit outside the record's fields is zero."""
    used = {
        EVENT: (1 << 123) - 1,
        TIME_TAG: (1 << 96) - 1,
        GATE_TAG: (1 << 56) - 1,
        LOSS: (1 << 112) - 1,
        FRAME_OPEN: (1 << 112) - 1,
        FRAME_CLOSE: (1 << 112) - 1,
        GATE_STATE: (1 << 52) - 1,
    }.get(record_type(record))
    return used is not None and (record & ~(used | 0xF << 124)) == 0


def gate_tag_record(time, levels, changed):
    return GATE_TAG << 124 | (time & TIME_MASK) | (levels & 0xF) << 48 | (changed & 0xF) << 52


@dataclass
class GateEdge:
    stamp: int       # time base sampled with the new levels (unbounded)
    levels: int      # gate levels after the edge
    changed: int     # gates that changed
    lost: int = 0    # edges dropped by the full gate-edge FIFO that this entry reports, 0 for a kept edge


def dropped_edges(edges, frame=None):
    """Return the entry that reports a run of dropped edges: their count at the stamp and levels of the last.

    Given the frame armed while they were dropped, only the edges stamped inside it are other records lost, and
    the entry reports the last of those. A run with none inside gives an entry of count 0 that writes nothing.
    """
    if frame is not None:
        edges_inside = [e for e in edges if frame.contains(e.stamp & TIME_MASK)]
        if not edges_inside:
            return GateEdge(edges[-1].stamp, edges[-1].levels, 0, 0)
        edges = edges_inside
    return GateEdge(edges[-1].stamp, edges[-1].levels, 0, len(edges))


def gate_edges(samples, initial=0):
    """Turn (time base, levels) samples, one per change, into GateEdge records."""
    out = []
    levels = initial
    for stamp, new in samples:
        if new != levels:
            out.append(GateEdge(stamp, new, new ^ levels))
            levels = new
    return out


def gate_levels_at(edges, time, initial=0):
    """Gate levels after the last edge stamped at or before time (unbounded times)."""
    levels = initial
    for edge in edges:
        if edge.stamp <= time:
            levels = edge.levels
    return levels


def frame_records(frame, binned, extra_lost=(0, 0), edges=(), long_times=False):
    """Return the expected records of one frame without loss.

    Frame open, then events, time tags and the gate tags of edges stamped inside the frame in order of elapsed
    time from the start (a time tag before a gate tag before an event at equal elapsed times), then frame close.
    An entry of dropped edges takes the place of a gate tag with a loss record and a gate state record, and dropped
    edges outside the frame write nothing. With long_times the frame start and the stamps are unbounded, and a
    stamp before the start stays outside the frame however far the time base has moved since.
    """
    length = frame.length
    keyed = []
    for item in binned:
        keyed.append(((item.event_time - frame.start) & TIME_MASK, 2, event_record(item)))
    k = 1
    while k * TAG_PERIOD < length:
        keyed.append((k * TAG_PERIOD, 0, time_tag_record(frame.start + k * TAG_PERIOD, frame.number, k)))
        k += 1
    for edge in edges:
        elapsed = (edge.stamp - frame.start) & TIME_MASK
        if long_times and not 0 <= edge.stamp - frame.start < length:
            continue
        if elapsed < length and edge.lost:
            keyed.append((elapsed, 1, loss_record(0, 0, edge.lost, frame.number)))
            keyed.append((elapsed, 1, gate_state_record(edge.stamp, edge.levels)))
        elif elapsed < length:
            keyed.append((elapsed, 1, gate_tag_record(edge.stamp, edge.levels, edge.changed)))
    keyed.sort(key=lambda x: (x[0], x[1]))
    records = [frame_open_record(frame.start, frame.number, frame.stop)]
    records += [r for _, _, r in keyed]
    records.append(frame_close_record(frame.stop, frame.number, *extra_lost))
    return records


def record_time(record):
    """Time of a record for ordering, or None for records without one (loss)."""
    kind = record_type(record)
    if kind == LOSS:
        return None
    return record & TIME_MASK


@dataclass
class Buffer:
    index: int
    address: int
    length: int
    status: int
    records: list

    @property
    def bytes_written(self):
        return self.status & STATUS_BYTES_MASK


def descriptor(address, length):
    """Return the 16 descriptor bytes the host writes (status cleared)."""
    return (address & ((1 << 40) - 1)).to_bytes(8, "little") + (length & 0xFFFFFF).to_bytes(4, "little") + bytes(4)


def read_buffer(read, ring_base, ring_size, index):
    """Read completed buffer index through read(address, length)."""
    slot = ring_base + RECORD_BYTES * (index % ring_size)
    raw = read(slot, 16)
    address = int.from_bytes(raw[0:8], "little") & ((1 << 40) - 1) & ~0x1F
    length = int.from_bytes(raw[8:12], "little") & 0xFFFFFF
    status = int.from_bytes(raw[12:16], "little")
    count = (status & STATUS_BYTES_MASK) // RECORD_BYTES
    data = read(address, count * RECORD_BYTES)
    records = [int.from_bytes(data[i * 16:(i + 1) * 16], "little") for i in range(count)]
    return Buffer(index, address, length, status, records)


def held_close(records, written, frame, levels, lost_before=(0, 0)):
    """Return the records of a frame whose ring runs full after its first written records and gets a buffer back
    only after the frame's last record, with the events lost by class and the other records lost.

    Every record after the written ones but the frame close is lost. The returned buffer takes a loss record, a
    gate state record with the levels and the stop time, and the frame close record. lost_before holds the loss
    totals of the prompt and delayed class already counted in the frame, which the frame close record carries on
    from and saturates.
    """
    dropped = records[written:-1]
    lost = [sum(1 for r in dropped if record_type(r) == EVENT and decode(r)["pair_class"] == cls) for cls in (0, 1)]
    other = sum(1 for r in dropped if record_type(r) != EVENT)
    tail = [loss_record(lost[0], lost[1], other, frame.number), gate_state_record(frame.stop, levels),
            frame_close_record(frame.stop, frame.number, lost_before[0] + lost[0], lost_before[1] + lost[1])]
    return records[:written] + tail, lost, other


class DescriptorRing:
    """Descriptor indices of the block from a first index, which is zero after reset."""

    def __init__(self, size, first=0):
        self.size = size
        self.producer = first & INDEX_MASK
        self.completed = []

    def owned(self, index, consumer):
        return (index - consumer) & INDEX_MASK < self.size

    def slot(self, index):
        return index % self.size

    def complete(self, records, frame_end=False, idle=False):
        """Complete the next buffer with records; return its index and status word."""
        status = STATUS_DONE | len(records) * RECORD_BYTES
        if frame_end:
            status |= STATUS_FRAME_END
        if idle:
            status |= STATUS_IDLE
        if records and record_type(records[0]) == LOSS:
            status |= STATUS_LOSS
        index = self.producer
        self.completed.append((index, status, list(records)))
        self.producer = (index + 1) & INDEX_MASK
        return index, status

    def fill(self, records, per_buffer, frame_end=True):
        """Complete buffers of per_buffer records each from records, the last one at frame close."""
        for first in range(0, len(records), per_buffer):
            chunk = records[first:first + per_buffer]
            self.complete(chunk, frame_end and first + per_buffer >= len(records))


def idle_buffers(arrivals, timeout):
    """Group records into the buffers that IDLE_TIMEOUT completes, given the cycle each record goes into its buffer.

    A buffer is completed once timeout cycles have passed since its last record went in. A record that arrives in
    the cycle the count runs out still goes into the buffer and starts the count again, so a gap of exactly timeout
    cycles keeps two records together. A timeout of 0 never completes a buffer. Return lists of indices into
    arrivals, the last of them still open.
    """
    buffers = []
    last = None
    for index, cycle in enumerate(arrivals):
        if last is None or (timeout and cycle - last > timeout):
            buffers.append([])
        buffers[-1].append(index)
        last = cycle
    return buffers
