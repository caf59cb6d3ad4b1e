"""Coincidence grouping"""

from bisect import bisect_left
from collections import deque
from dataclasses import dataclass

from .stream import Single

DISCARD = 0
TAKE_ALL = 1
HIGHEST = 2

PROMPT = 0
DELAYED = 1

# Decision lag of the delay line allowed for, in LSB
DELAY_LINE_SLACK = 50000

# Engine counter indices within the five of one class
GROUPS = 0
PAIRS = 1
MULTIPLES = 2
REJECTS = 3
OVERFLOWS = 4


@dataclass
class Pair:
    pair_class: int
    event_time: int
    first: Single
    second: Single
    order: int = 0


def sector_accepted(accept, link_a, link_b):
    low, high = min(link_a, link_b), max(link_a, link_b)
    return bool((accept[low] >> high) & 1)


def default_accept(links):
    return [((1 << links) - 1) & ~((1 << (a + 1)) - 1) for a in range(links)]


def _decide(opener, partners, policy, accept, depth, counters, pair_class, pairs):
    k = len(partners)
    if k == 0:
        return
    counters[GROUPS] += 1
    if k >= depth:
        counters[OVERFLOWS] += 1
        return
    if k >= 2:
        counters[MULTIPLES] += 1
        if policy == DISCARD:
            return
    chosen = []
    for partner in partners:
        if sector_accepted(accept, opener.link, partner.link):
            chosen.append(partner)
        else:
            counters[REJECTS] += 1
    if k >= 2 and policy == HIGHEST and chosen:
        best = chosen[0]
        for partner in chosen[1:]:
            if partner.energy + opener.energy > best.energy + opener.energy:
                best = partner
        chosen = [best]
    counters[PAIRS] += len(chosen)
    for partner in chosen:
        pairs.append(Pair(pair_class, opener.time, opener, partner))


def prompt(stream, window, policy, accept, depth):
    """Return (pairs, counters) of the prompt engine over the in-frame stream."""
    counters = [0] * 5
    pairs = []
    n = len(stream)
    for i, opener in enumerate(stream):
        partners = []
        j = i + 1
        while j < n and stream[j].time - opener.time <= window:
            partners.append(stream[j])
            j += 1
        _decide(opener, partners, policy, accept, depth, counters, PROMPT, pairs)
    return pairs, counters


def delay_line(stream, window, delay, line_depth, depth, slack=DELAY_LINE_SLACK):
    """Return (dropped, at_risk) of the delay line over the in-frame stream.

    dropped holds the stream indices of the singles whose copy finds the line full. A copy is surely held when a
    later single arrives if that single's time is not past t' + W and fewer than depth of the copy's partners
    came before it, and surely decided once a single arrives more than slack after t' + W. A single that meets
    the line full only by copies in between is at risk, and the model keeps its copy.
    """
    times = [s.time for s in stream]
    held = deque()
    dropped, at_risk = set(), []
    for i, time in enumerate(times):
        while held and times[held[0]] + delay + window + slack < time:
            held.popleft()
        if len(held) >= line_depth:
            sure = sum(1 for j in held if times[j] + delay + window >= time
                       and i - bisect_left(times, times[j] + delay) < depth)
            if sure >= line_depth:
                dropped.add(i)
                continue
            at_risk.append(stream[i])
        held.append(i)
    return dropped, at_risk


def delayed(stream, window, delay, policy, accept, depth, dropped=()):
    """Return (pairs, counters) of the delayed engine over the in-frame stream.

    dropped holds the stream indices of the singles whose copy the delay line dropped.
    """
    counters = [0] * 5
    pairs = []
    times = [s.time for s in stream]
    start = 0
    for index, single in enumerate(stream):
        copy = Single(single.time + delay, single.link, single.crystal, single.energy, single.arrival,
                      single.raw_time, single.raw_energy)
        while start < len(stream) and times[start] < copy.time:
            start += 1
        if index in dropped:
            continue
        partners = []
        j = start
        while j < len(stream) and times[j] - copy.time <= window:
            partners.append(stream[j])
            j += 1
        _decide(copy, partners, policy, accept, depth, counters, DELAYED, pairs)
    return pairs, counters


def merge_classes(prompt_pairs, delayed_pairs):
    """Merge both pair streams by event time, prompt first at equal times."""
    out = []
    i = j = 0
    while i < len(prompt_pairs) or j < len(delayed_pairs):
        if j >= len(delayed_pairs) or (i < len(prompt_pairs)
                                       and prompt_pairs[i].event_time <= delayed_pairs[j].event_time):
            out.append(prompt_pairs[i])
            i += 1
        else:
            out.append(delayed_pairs[j])
            j += 1
    return out
