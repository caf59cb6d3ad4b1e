"""Transaction-level prediction of one frame"""

from dataclasses import dataclass, field

from . import coinc, lmode, lor, stats, stream
from .calib import CalibBanks
from .hist import Histogram
from .link import CALIB_LATE, ENERGY_REJECTS, LATE_SINGLES, OVERFLOWS, RELEASED, LinkRx, RxHeartbeat, RxSingle
from .timebase import TIME_MASK, unwrap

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

    def feed(self, word, last, timebase, counted=True, index=None):
        """timebase is the unbounded time base at which the word was sent."""
        self.unbounded_reference = timebase
        if index is not None:
            self.banks.word(index)
        for item in self.rx.feed(word, last, timebase & TIME_MASK):
            if isinstance(item, RxHeartbeat):
                self.banks.observe(item.time, timebase)
                self.arrivals.append(unwrap(item.time, timebase))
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
            self.arrivals.append(single)
            if counted:
                self.counted.append(single)


def predict(settings, link_words, banks, frame, hist_initial=None, delayed_enabled=False, marks=None, edges=(),
            hist_errors=0, lmode_errors=0):
    """Predict one frame.

    link_words[l] is the list of (word, tlast, timebase) sent on link l, timebase unbounded; banks[l] the
    CalibBanks of link l as seen by the frame's singles. Only singles of words from index marks[l] on (the
    words sent after the frame arm) reach the gate, and each of them reaches the merge after the arm. edges are the
    gate edges (lmode.GateEdge) seen by the block; hist_errors and lmode_errors the error responses the memories
    gave during the frame.
    """
    models = []
    for link in range(settings.links):
        words = link_words[link] if link < len(link_words) else []
        start = words[0][2] if words else 0
        model = LinkModel(settings, link, banks[link], start)
        if settings.link_enable >> link & 1:
            mark = marks[link] if marks else 0
            for i, (word, last, timebase) in enumerate(words):
                model.feed(word, last, timebase, i >= mark, i)
                model.packets_after.append(model.rx.counters[0])
        models.append(model)

    at_risk = []
    for model in models:
        late, overflows, risk = stream.reorder(model.arrivals, settings.horizon)
        at_risk += risk
        if late:
            gone = {id(s) for s in late}
            model.singles = [s for s in model.singles if id(s) not in gone]
            model.counted = [s for s in model.counted if id(s) not in gone]
        model.rx._count(LATE_SINGLES, len(late))
        model.rx._count(OVERFLOWS, overflows)
    lanes = [m.singles for m in models]
    for link in range(settings.links):
        at_risk += banks[link].at_risk
    for model in models:
        model.rx.counters[RELEASED] = len(model.singles)

    merged = stream.merge([m.counted for m in models])
    inside, gate_counters = stream.gate(merged, frame)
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

    records = lmode.frame_records(frame, binned, edges=edges)
    return Prediction(lanes, merged, inside, stage, [m.rx.counters for m in models], prompt_pairs, delayed_pairs,
                      binned, hist_p, hist_d, records, at_risk, sum(m.rx.error_events for m in models),
                      [m.packets_after for m in models],
                      stats.per_crystal(inside, settings.crystals_per_link))
