"""Transaction-level prediction of one frame"""

from dataclasses import dataclass, field

from . import coinc, lmode, lor, stats, stream
from .calib import CalibBanks
from .hist import Histogram
from .link import (CALIB_LATE, ENABLE_DELAY, ENERGY_REJECTS, LATE_SINGLES, OVERFLOWS, RELEASED, LinkRx, RxHeartbeat,
                   RxSingle)
from .timebase import TIME_MASK, unwrap

# Floor of a merge with no lane enabled
INFINITE = None

# Per-stage counter indices
STAGE = dict(BEFORE_START=0, AFTER_STOP=1, BETWEEN_FRAMES=2, MERGED=3, PROMPT_GROUPS=4, PROMPT_PAIRS=5,
             PROMPT_MULTIPLES=6, PROMPT_REJECTS=7, PROMPT_OVERFLOWS=8, DELAYED_GROUPS=9, DELAYED_PAIRS=10,
             DELAYED_MULTIPLES=11, DELAYED_REJECTS=12, DELAYED_OVERFLOWS=13, DELAY_LINE_DROPS=14,
             RING_DROPS=15, RADIAL_DROPS=16, SATURATED_PROMPT=17, SATURATED_DELAYED=18, HIST_ERRORS=19,
             RECORDS_PROMPT=20, RECORDS_DELAYED=21, LOST_PROMPT=22, LOST_DELAYED=23, LOST_OTHER=24,
             LMODE_ERRORS=25)


@dataclass
class Settings:
    links: int = 4
    crystals_per_link: int = 8192
    window_depth: int = 32
    tof_bins_max: int = 41
    delay_depth: int = 1024
    link_enable: int = 0xF
    horizon: int = 10240
    watchdog_limit: int = 250000
    window: int = 500
    delay: int = 12500
    prompt_policy: int = coinc.TAKE_ALL
    delayed_policy: int = coinc.TAKE_ALL
    sector_accept: list = None
    geometry: lor.Geometry = field(default_factory=lor.Geometry)
    hist_base_prompt: int = 0
    hist_base_delayed: int = 0

    def __post_init__(self):
        if self.sector_accept is None:
            self.sector_accept = coinc.default_accept(self.links)
        self.geometry.local_bits = self.crystals_per_link.bit_length() - 1


# Cycles from the acceptance of a kept single to the reorder buffer
REORDER_DELAY = 5


@dataclass
class LinkEnable:
    """A LINK_ENABLE change as one link sees it.

    With cycle, the change follows the rules of the write handshake: the link takes words after that cycle in the
    new state, R and N load the time base of that cycle, and the lane changes two cycles later with T loaded from
    the time base of that cycle. hold is a hold-up behind the link receiver, in cycles, that delays the payload
    words still in the receive path.
    """

    index: int         # first word the link takes in the new state
    enabled: bool
    timebase: int      # time base in the cycle of the change, unbounded
    spread: int = 0    # LSB by which the change may reach the lane later than timebase
    cycle: int = None  # cycle of the write handshake, in the numbering of the word cycles
    hold: int = 0
    lane_timebase: int = None  # time base loaded into T, two cycles after the handshake


@dataclass
class Prediction:
    lanes: list
    merged: list
    inside: list
    stage: list
    link_counters: list
    prompt_pairs: list
    delayed_pairs: list
    binned: list
    hist_prompt: Histogram
    hist_delayed: Histogram
    records: list
    at_risk: list
    link_error_events: int
    packets_after: list
    crystal_counts: dict = None
    # the gate opened and closed the frame, and the links whose counters depend on the cycle of an enable change
    gate_opened: bool = False
    gate_closed: bool = False
    changed_links: tuple = ()
    # per link, the singles that a disable may discard before RELEASED counts them
    flushed: list = None


class LinkModel:
    """Receive and calibrate the recorded word stream of one link."""

    def __init__(self, settings, link, banks, timebase0):
        self.settings = settings
        self.link = link
        self.banks = banks
        self.rx = LinkRx(link, settings.crystals_per_link, settings.watchdog_limit, timebase0)
        self.singles = []
        self.counted = []
        self.arrivals = []
        self.packets_after = []
        self.unbounded_reference = timebase0
        self.initially_enabled = self.enabled = True
        # (time base, arrival) of every reorder input, enable and disable
        self.timeline = []
        # (cycle, rank, order, time base, arrival) of the reorder inputs and lane changes when the words carry cycles
        self.scheduled = []
        # kept singles that reached the reorder buffer of a disabled lane, and those accepted before a disable
        # that reached it after the next enable
        self.dropped = []
        self.survived = []

    def disable(self, timebase, cycle=None):
        self.enabled = False
        self.rx.disable()
        self._arrive(timebase, stream.LaneDisable(timebase), None if cycle is None else cycle + ENABLE_DELAY, 0)

        # A disabled lane has an infinite floor, so it completes a pending swap at once
        if self.banks.swap_time is not None:
            self.banks.complete_swap(timebase)

    def enable(self, timebase, spread=0, cycle=None, lane_timebase=None):
        self.enabled = True
        self.rx.enable(timebase)
        lane_time = timebase if lane_timebase is None else lane_timebase
        self.banks.newest = lane_time & TIME_MASK
        self._arrive(lane_time, stream.LaneEnable(lane_time, spread), None if cycle is None else cycle + ENABLE_DELAY,
                     0)

    def change(self, change):
        if change.enabled:
            self.enable(change.timebase, change.spread, change.cycle, change.lane_timebase)
        else:
            self.disable(change.timebase, change.cycle)

    def _arrive(self, timebase, item, cycle=None, rank=1):
        if cycle is None:
            self.arrivals.append(item)
            self.timeline.append((timebase, item))
            return
        self.scheduled.append((cycle, rank, len(self.scheduled), timebase, item))

    def settle(self):
        """Put the reorder inputs and lane changes in cycle order, and drop the kept singles that reach the
        reorder buffer while the link is disabled. A change comes first in its own cycle."""
        enabled = self.initially_enabled
        latest = disabled_at = None
        for cycle, rank, _, timebase, item in sorted(self.scheduled, key=lambda e: e[:3]):
            if isinstance(item, stream.LaneDisable):
                enabled, disabled_at = False, cycle
            elif isinstance(item, stream.LaneEnable):
                enabled = True
            elif not enabled:
                if isinstance(item, stream.Single):
                    self.dropped.append(item)
                continue
            elif isinstance(item, stream.Single) and disabled_at is not None and cycle <= disabled_at + REORDER_DELAY:
                self.survived.append(item)
            latest = timebase if latest is None else max(latest, timebase)
            self.arrivals.append(item)
            self.timeline.append((latest, item))
        self.scheduled = []
        if self.dropped:
            gone = {id(s) for s in self.dropped}
            self.singles = [s for s in self.singles if id(s) not in gone]
            self.counted = [s for s in self.counted if id(s) not in gone]

    def feed(self, word, last, timebase, counted=True, index=None, cycle=None, waited=None):
        """timebase is the unbounded time base at which the word was sent, cycle the cycle of its handshake, and
        waited, when given, the link.Wait of a word that waited in the receive buffer."""
        self.unbounded_reference = timebase
        if index is not None:
            self.banks.word(index)
            if not self.enabled and self.banks.swap_time is not None:
                self.banks.complete_swap(timebase)

        # Move T with the synthetic heartbeats of a stalled lane, which can complete a pending swap
        if self.enabled:
            self.rx.watch(timebase)
            if self.rx.stalled:
                self.banks.stall(timebase)

        sent = timebase
        for item in self.rx.feed(word, last, sent & TIME_MASK, cycle, waited):
            timebase = sent if item.waited is None else item.waited.timebase
            reach = None if item.cycle is None else item.cycle + REORDER_DELAY
            if isinstance(item, RxHeartbeat):
                self.banks.observe(item.time, timebase)
                self._arrive(timebase, unwrap(item.time, timebase), reach)
                continue
            if not isinstance(item, RxSingle):
                continue
            raw = unwrap(item.time, timebase)
            local = item.crystal & (self.settings.crystals_per_link - 1)
            entry, late = self.banks.select(local, item.time, timebase)
            if late:
                self.rx._count(CALIB_LATE)
                continue
            if entry is None:
                raise ValueError(f"link {self.link}: no calibration entry for local crystal {local}")
            t_cal, e_cal, kept = entry.apply(item.time, item.energy)
            if not kept:
                self.rx._count(ENERGY_REJECTS)
                continue
            self.banks.observe(t_cal, timebase)
            single = stream.Single(unwrap(t_cal, raw), self.link, item.crystal, e_cal, len(self.singles), raw,
                                   item.energy)
            self.singles.append(single)
            self._arrive(timebase, single, reach)
            if counted:
                self.counted.append(single)


def merge_floors(models, settings, first_time):
    """Return the merge floor, as (time base, floor), after the start and after each cycle with lane inputs.

    A lane's floor is T - HORIZON, following the time base less WATCHDOG_LIMIT while the lane is silent past the
    limit. The floor of a merge with no lane enabled is INFINITE.
    """
    horizon, limit = settings.horizon, settings.watchdog_limit
    newest = [first_time] * len(models)
    enabled = [m.initially_enabled for m in models]

    def floor(timebase):
        lowest = INFINITE
        for link, time in enumerate(newest):
            if not enabled[link]:
                continue
            value = time - horizon
            if timebase - time > limit:
                value = max(value, timebase - limit)
            lowest = value if lowest is INFINITE else min(lowest, value)
        return lowest

    events = sorted(((timebase, link, n, item) for link, m in enumerate(models)
                     for n, (timebase, item) in enumerate(m.timeline)), key=lambda e: e[:3])
    out = [(first_time, floor(first_time))]
    for position, (timebase, link, _, item) in enumerate(events):
        if isinstance(item, stream.LaneDisable):
            enabled[link] = False
        elif isinstance(item, stream.LaneEnable):
            enabled[link], newest[link] = True, item.time
        else:
            newest[link] = max(newest[link], item.time if isinstance(item, stream.Single) else item)
        if position + 1 == len(events) or events[position + 1][0] != timebase:
            out.append((timebase, floor(timebase)))
    return out


def gate_items(merged, floors):
    """Place merge floors among the merged singles: every single before a floor is earlier than it."""
    items = []
    position = 0
    last = None
    for value in floors:
        if value is INFINITE:
            items.append(stream.Floor())
            last = None
            continue
        while position < len(merged) and merged[position].time < value:
            items.append(merged[position])
            position += 1
        if value != last:
            items.append(stream.Floor(value))
            last = value
    return items + merged[position:]


def link_model(settings, link, words, banks, changes=(), mark=0, waited=None):
    """Receive, calibrate and reorder the words of one link, with its LinkEnable changes in word order.

    waited, when given, maps the index of a word that waited in the receive buffer while the lane held its input to
    the link.Wait of its time check.

    When the words carry cycles, every change must carry the cycle of its write handshake, and the model follows
    the payload words and kept singles cycle by cycle around each change.

    The link starts in the state opposite to its first change, or as LINK_ENABLE in settings gives without one.
    Singles of words from index mark on are counted for the gate. Returns the LinkModel, whose at_risk holds the
    counted singles whose outcome depends on timing and flushed the singles that a disable may catch before
    RELEASED counts them.
    """
    changes = list(changes)
    start = words[0][2] if words else 0
    cycles = bool(words) and len(words[0]) > 3
    if cycles and any(c.cycle is None for c in changes):
        raise ValueError(f"link {link}: the words carry cycles and a link enable change has none")
    model = LinkModel(settings, link, banks, start)
    model.initially_enabled = not changes[0].enabled if changes else bool(settings.link_enable >> link & 1)
    if changes and not model.initially_enabled:
        model.disable(start, words[0][3] - ENABLE_DELAY - 1 if cycles else None)
    if changes or model.initially_enabled:
        for i, entry in enumerate(words):
            word, last, timebase = entry[:3]
            while changes and changes[0].index <= i:
                model.change(changes.pop(0))

            # Stop accepting payload words two cycles after the next disable's handshake
            if cycles:
                coming = next((c for c in changes if not c.enabled), None)
                model.rx.cut = None if coming is None else coming.cycle + ENABLE_DELAY
                model.rx.hold = 0 if coming is None else coming.hold
            model.feed(word, last, timebase, i >= mark, i, entry[3] if cycles else None,
                       waited.get(i) if waited else None)
            model.packets_after.append(model.rx.counters[0])
        for change in changes:
            model.change(change)
    if cycles:
        model.settle()

    # Reorder the lane
    result = stream.lane(model.arrivals, settings.horizon)
    counted = {id(s) for s in model.counted}
    model.at_risk = result.at_risk + [s for s in result.flushed + result.enable_risk if id(s) in counted] + \
        model.rx.at_risk
    model.flushed = result.flushed
    gone = {id(s) for s in result.late + result.discarded}
    if gone:
        model.singles = [s for s in model.singles if id(s) not in gone]
        model.counted = [s for s in model.counted if id(s) not in gone]
    model.rx._count(LATE_SINGLES, len(result.late))
    model.rx._count(OVERFLOWS, result.overflows)
    model.rx.counters[RELEASED] = len(model.singles)
    return model


def predict(settings, link_words, banks, frame, hist_initial=None, delayed_enabled=False, marks=None, edges=(),
            hist_errors=0, lmode_errors=0, enables=None, armed_at=None, long_times=False, waited=None):
    """Predict one frame.

    link_words[l] is the list of (word, tlast, timebase) sent on link l, timebase unbounded, with the cycle of
    each word's handshake as a fourth element when the enable changes carry cycles; banks[l] the
    CalibBanks of link l as seen by the frame's singles. Only singles of words from index marks[l] on (the
    words sent after the frame arm) reach the gate, and each of them reaches the merge after the arm. edges are the
    gate edges (lmode.GateEdge) seen by the block; hist_errors and lmode_errors the error responses the memories
    gave during the frame.

    enables[l], when given, lists the LinkEnable changes of link l in word order (see link_model). armed_at is
    the time base at the arm, by default that of the last word sent before the marks. With long_times the frame
    gate and the gate edges are decided on the unbounded time line (long times), so the frame start must be given
    unbounded. waited[l], when given, maps the words of link l that waited in its receive buffer to the Wait of
    their time check (see link_model).
    """
    models, changed, at_risk, flushed = [], [], [], []
    for link in range(settings.links):
        words = link_words[link] if link < len(link_words) else []
        changes = list(enables[link]) if enables and link < len(enables) and enables[link] else []
        mark = marks[link] if marks and link < len(marks) else 0
        model = link_model(settings, link, words, banks[link], changes, mark,
                           waited.get(link) if waited else None)
        at_risk += model.at_risk
        flushed.append(len(model.flushed))
        if changes:
            changed.append(link)
        models.append(model)
    lanes = [m.singles for m in models]
    for link in range(settings.links):
        at_risk += banks[link].at_risk

    # Gate the merged singles and floors after the arm
    merged = stream.merge([m.counted for m in models])
    if armed_at is None and marks:
        before = [link_words[l][m - 1][2] for l, m in enumerate(marks) if l < len(link_words)
                  and 0 < m <= len(link_words[l])]
        armed_at = max(before) if before else None
    first_time = min((w[0][2] for w in link_words if w), default=0)
    previous, after, taken = None, [], False
    for timebase, value in merge_floors(models, settings, first_time):
        if armed_at is not None and timebase <= armed_at:
            previous, taken = value, True
        else:
            after.append(value)
    if taken and previous is INFINITE:
        after.insert(0, INFINITE)
        previous = None

    # An arm before the first word follows a gate that has taken nothing since reset
    if armed_at is not None and not taken:
        previous = stream.NO_ITEM
    items = stream.raise_floors(gate_items(merged, after), previous)
    gate = stream.frame_gate_long if long_times else stream.frame_gate
    inside, gate_counters, opened, closed = gate(items, frame, previous)
    stage = [0] * 32
    stage[0:4] = gate_counters

    depth = settings.window_depth
    prompt_pairs, pc = coinc.prompt(inside, settings.window, settings.prompt_policy, settings.sector_accept, depth)
    stage[4:9] = pc
    if delayed_enabled:
        line_drops, line_risk = coinc.delay_line(inside, settings.window, settings.delay, settings.delay_depth,
                                                 depth)
        at_risk += line_risk
        delayed_pairs, dc = coinc.delayed(inside, settings.window, settings.delay, settings.delayed_policy,
                                          settings.sector_accept, depth, line_drops)
        stage[9:14] = dc
        stage[STAGE["DELAY_LINE_DROPS"]] = len(line_drops)
    else:
        delayed_pairs = []

    drops = [0, 0]
    binned = []
    for pair in coinc.merge_classes(prompt_pairs, delayed_pairs):
        item = lor.bin_pair(settings.geometry, pair, drops)
        if item is not None:
            binned.append(item)
    stage[STAGE["RING_DROPS"]], stage[STAGE["RADIAL_DROPS"]] = drops

    initial = hist_initial or {}
    hist_p = Histogram(settings.hist_base_prompt, initial.get(0))
    hist_d = Histogram(settings.hist_base_delayed, initial.get(1))
    for item in binned:
        (hist_d if item.pair_class else hist_p).add(item.index)
    stage[STAGE["SATURATED_PROMPT"]] = hist_p.saturated
    stage[STAGE["SATURATED_DELAYED"]] = hist_d.saturated
    stage[STAGE["RECORDS_PROMPT"]] = sum(1 for b in binned if b.pair_class == 0)
    stage[STAGE["RECORDS_DELAYED"]] = sum(1 for b in binned if b.pair_class == 1)

    stage[STAGE["HIST_ERRORS"]] = hist_errors
    stage[STAGE["LMODE_ERRORS"]] = lmode_errors

    records = lmode.frame_records(frame, binned, edges=edges, long_times=long_times)
    return Prediction(lanes, merged, inside, stage, [m.rx.counters for m in models], prompt_pairs, delayed_pairs,
                      binned, hist_p, hist_d, records, at_risk, sum(m.rx.error_events for m in models),
                      [m.packets_after for m in models],
                      stats.per_crystal(inside, settings.crystals_per_link), opened, closed, tuple(changed),
                      flushed)
