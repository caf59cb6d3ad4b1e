"""cocotb tests of bx_lor against the binning reference model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from lor_model import (DELAYED, KIND_CLOSE, KIND_MARKER, KIND_OPEN, KIND_SINGLE, PROMPT, RECORD_FIELDS, TIME_MOD,
                       Geometry, Item, Single, bin_pair, expected_frame, signed, span_table, unpack)

LINKS = int(os.environ.get("LOR_LINKS", "24"))
CRYSTALS = int(os.environ.get("LOR_CRYSTALS", "256"))
WATCHDOG_CYCLES = 60000


class Bench:
    """Drives every input of tb_lor once per cycle and collects both outputs."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle = 0
        self.in_reset = True
        self.reset_cycles = 0
        self.prompt_queue = []
        self.delayed_queue = []
        self.host_queue = []
        self.host_responses = []
        self.host_pending = {"map": [], "ring": []}
        self.records = []
        self.bins = []
        self.prompt_rate = 1.0
        self.delayed_rate = 1.0
        self.bin_ready = lambda cycle: True
        self.record_ready = lambda cycle: True
        self.prompt_popped = 0
        self.prompt_accepts = []
        self.map_lookups_blocked = 0
        self._driving = {"prompt": None, "delayed": None, "host": None}

    async def start(self):
        dut = self.dut
        dut.clk_i.value = 0
        for name in ("prompt_valid_i", "delayed_valid_i", "map_valid_i", "ring_valid_i", "bin_ready_i",
                     "record_ready_i", "counter_clear_i", "map_write_i", "ring_write_i"):
            getattr(dut, name).value = 0
        for name in ("prompt_item_i", "delayed_item_i", "map_address_i", "map_data_i", "ring_address_i",
                     "ring_data_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        self.reset_cycles = 3
        cocotb.start_soon(self._loop())
        await self.wait_until(lambda: not self.in_reset, "reset release")

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    def set_geometry(self, geo):
        dut = self.dut
        dut.transaxial_count_i.value = geo.transaxial_count
        dut.radial_bins_i.value = geo.radial_bins
        # Pack the 24 module bases, zero at and above the build's link count
        bases = 0
        for link in reversed(range(24)):
            bases = (bases << 12) | (geo.module_base[link] if link < len(geo.module_base) else 0)
        dut.module_base_i.value = bases
        dut.tof_width_i.value = geo.tof_width
        dut.tof_bins_i.value = geo.tof_bins
        dut.hist_base_prompt_i.value = geo.hist_base[PROMPT]
        dut.hist_base_delayed_i.value = geo.hist_base[DELAYED]

    async def reset(self, cycles=3):
        """Assert reset mid-traffic; every queue and log is emptied."""
        self.reset_cycles = cycles
        self.in_reset = True
        self._flush()
        await self.wait_until(lambda: not self.in_reset, "reset release")

    def _flush(self):
        self.prompt_queue.clear()
        self.delayed_queue.clear()
        self.host_queue.clear()
        self.host_pending = {"map": [], "ring": []}
        self.records.clear()
        self.bins.clear()
        self._driving = {"prompt": None, "delayed": None, "host": None}

    async def _loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            # Reset is driven here, so that no handshake is decided from a stale ready in the release cycle.
            if self.reset_cycles or self.in_reset:
                self.in_reset = self.reset_cycles > 0
                dut.rst_ni.value = int(self.reset_cycles == 0)
                self.reset_cycles = max(0, self.reset_cycles - 1)
                dut.prompt_valid_i.value = 0
                dut.delayed_valid_i.value = 0
                dut.map_valid_i.value = 0
                dut.ring_valid_i.value = 0
                continue
            self._inputs()
            self._host()
            self._outputs()

    def _stream(self, name, queue, rate, valid_sig, item_sig, ready_sig):
        driving = self._driving[name]
        if driving is None and queue and self.rng.random() < rate:
            driving = queue.pop(0)
            self._driving[name] = driving
            valid_sig.value = 1
            item_sig.value = driving
        elif driving is None:
            valid_sig.value = 0
        # A transfer happens at the next edge when valid and ready are both high now.
        if driving is not None and ready_sig.value == 1:
            self._driving[name] = None
            return True
        return False

    def _inputs(self):
        dut = self.dut
        if self._stream("prompt", self.prompt_queue, self.prompt_rate, dut.prompt_valid_i, dut.prompt_item_i,
                        dut.prompt_ready_o):
            self.prompt_popped += 1
            self.prompt_accepts.append(self.cycle)
        self._stream("delayed", self.delayed_queue, self.delayed_rate, dut.delayed_valid_i, dut.delayed_item_i,
                     dut.delayed_ready_o)

    def _host(self):
        dut = self.dut
        for port in ("map", "ring"):
            if getattr(dut, f"{port}_rsp_valid_o").value == 1:
                request = self.host_pending[port].pop(0)
                data = getattr(dut, f"{port}_rsp_data_o").value.to_unsigned()
                self.host_responses.append((request, data))
        request = self._driving["host"]
        if request is None and self.host_queue:
            request = self.host_queue.pop(0)
            self._driving["host"] = request
        for port in ("map", "ring"):
            getattr(dut, f"{port}_valid_i").value = int(request is not None and request[0] == port)
        if request is None:
            return
        port, write, address, data = request
        getattr(dut, f"{port}_write_i").value = write
        getattr(dut, f"{port}_address_i").value = address
        getattr(dut, f"{port}_data_i").value = data
        if getattr(dut, f"{port}_ready_o").value == 1:
            self.host_pending[port].append(request)
            self._driving["host"] = None
        elif port == "map":
            self.map_lookups_blocked += 1

    def _outputs(self):
        dut = self.dut
        bin_ready = int(self.bin_ready(self.cycle))
        record_ready = int(self.record_ready(self.cycle))
        dut.bin_ready_i.value = bin_ready
        dut.record_ready_i.value = record_ready
        if bin_ready and dut.bin_valid_o.value == 1:
            self.bins.append((int(dut.bin_close_o.value), int(dut.bin_class_o.value),
                              dut.bin_address_o.value.to_unsigned()))
        if record_ready and dut.record_valid_o.value == 1:
            self.records.append(unpack(RECORD_FIELDS, dut.record_item_o.value.to_unsigned()))

    async def wait_until(self, condition, what, limit=WATCHDOG_CYCLES):
        start = self.cycle
        while not condition():
            await RisingEdge(self.dut.clk_i)
            if self.cycle - start > limit:
                raise AssertionError(f"watchdog: {what} not reached after {limit} cycles")

    async def host(self, requests):
        """Run table requests in order and return their responses."""
        self.host_responses = []
        self.host_queue.extend(requests)
        await self.wait_until(lambda: len(self.host_responses) == len(requests), "table responses")
        return [data for _, data in self.host_responses]

    async def load_tables(self, geo):
        self.log.info("loading %d map entries and 512 ring-difference entries", len(geo.crystal_map))
        requests = [("map", 1, k, entry | (self.rng.getrandbits(48) << 16)) for k, entry in
                    enumerate(geo.crystal_map)]
        requests += [("ring", 1, d, entry | (self.rng.getrandbits(32) << 32)) for d, entry in
                     enumerate(geo.ring_diff)]
        await self.host(requests)


def random_geometry(rng, rings=None, tof_bins=None, tof_width=None, wild=False):
    """Random binning registers and tables within their ranges."""
    n = 2 * rng.randint(1, 2048) if rng.random() < 0.5 else 2 * rng.randint(8, 400)
    radial = 2 * rng.randint(0, (n - 2) // 2) + 1
    if rng.random() < 0.5:
        radial = max(1, n - 1 - 2 * rng.randint(0, min(20, (n - 2) // 2)))
    rings = rings or rng.randint(1, 128)
    limit = 4095 if wild else n - 1
    module_base = [rng.randint(0, limit) for _ in range(LINKS)]
    crystal_map = [(rng.randrange(rings) << 9) | rng.randint(0, min(511, limit)) for _ in range(CRYSTALS)]
    span = rng.choice([1, 3, 5, 7, 9, 11])
    max_difference = rng.randint(0, rings - 1)
    if rng.random() < 0.3:
        ring_diff = [rng.getrandbits(32) for _ in range(512)]
    else:
        ring_diff = span_table(rings, span, max_difference, rng)
    tof_bins = tof_bins or rng.randint(1, 41)
    tof_width = tof_width or rng.choice([1, 2, 3, rng.randint(1, 1023), rng.randint(1, 100)])
    bases = [rng.getrandbits(40) & ~0x1F, rng.getrandbits(40) & ~0x1F]
    return Geometry(crystals=CRYSTALS, links=LINKS, transaxial_count=n, radial_bins=radial,
                    module_base=module_base, crystal_map=crystal_map, ring_diff=ring_diff, tof_width=tof_width,
                    tof_bins=tof_bins, hist_base=bases)


def edge_tofs(geo, window):
    """TOF values on and next to every bin edge and beyond the outer bins, within the window."""
    w, t = geo.tof_width, geo.tof_bins
    values = set()
    for k in range(t + 1):
        twice_edge = 2 * k * w - t * w
        for tof in (twice_edge // 2, (twice_edge + 1) // 2):
            values.update((tof - 1, tof, tof + 1))
    values.update((-(t * w) // 2 - 7, (t * w) // 2 + 7, window, -window, 0))
    return sorted(v for v in values if -window <= v <= window)


def make_stream(rng, geo, start, count, step, window=1000, tof_choices=None, marker_rate=0.3,
                equal_crystal_rate=0.05):
    """One engine's items: OPEN, pairs in non-decreasing event time with floor markers, CLOSE."""
    items = [Item(KIND_OPEN, start)]
    time = start + rng.randint(0, step)
    floor = start
    local_bits = CRYSTALS.bit_length() - 1
    for _ in range(count):
        if rng.random() < 0.7:
            time += rng.randint(0, step)
        if rng.random() < marker_rate:
            floor = rng.randint(floor, time) if floor <= time else floor
            items.append(Item(KIND_MARKER, floor % TIME_MOD))
        crystal_first = rng.randrange(LINKS << local_bits)
        if rng.random() < equal_crystal_rate:
            crystal_second = crystal_first
        else:
            crystal_second = rng.randrange(LINKS << local_bits)
        if tof_choices and rng.random() < 0.7:
            tof = rng.choice(tof_choices)
            if tof == 0:
                crystal_second = crystal_first
            elif tof > 0:
                crystal_first, crystal_second = sorted((crystal_first, crystal_second))
            else:
                crystal_second, crystal_first = sorted((crystal_first, crystal_second))
                if crystal_first == crystal_second:
                    tof = -tof
            raw = abs(tof)
        else:
            raw = rng.randint(0, window)
        first = Single((time) % TIME_MOD, crystal_first, rng.getrandbits(10), crystal_first >> local_bits)
        second = Single((time + raw) % TIME_MOD, crystal_second, rng.getrandbits(10), crystal_second >> local_bits)
        items.append(Item(KIND_SINGLE, time % TIME_MOD, first, second))
        floor = max(floor, time)
    if rng.random() < 0.5:
        items.append(Item(KIND_MARKER, (floor + rng.randint(0, 50)) % TIME_MOD))
    items.append(Item(KIND_CLOSE, (start + (time - start) + 1000) % TIME_MOD))
    return items


def check_frame(bench, geo, prompt_items, delayed_items, origin, drops_before=(0, 0)):
    """Compare both outputs of one frame with the reference model."""
    dut = bench.dut
    records, bins, drops = expected_frame(geo, prompt_items, delayed_items, origin)
    got = bench.records
    assert got, "no records"
    assert got[0]["kind"] == KIND_OPEN, f"first record kind {got[0]['kind']}, expected OPEN"
    assert got[-1]["kind"] == KIND_CLOSE, f"last record kind {got[-1]['kind']}, expected CLOSE"
    opens = sum(1 for r in got if r["kind"] == KIND_OPEN)
    closes = sum(1 for r in got if r["kind"] == KIND_CLOSE)
    assert opens == 1 and closes == 1, f"{opens} opens and {closes} closes"

    # Pairs in the expected order with the expected fields
    pairs = [r for r in got if r["kind"] == KIND_SINGLE]
    assert len(pairs) == len(records), f"{len(pairs)} pair records, expected {len(records)}"
    for position, (seen, expected) in enumerate(zip(pairs, records)):
        assert seen == expected, f"pair record {position}: got {seen}, expected {expected}"

    # Markers never run ahead of a later pair and only move forwards
    last_marker = None
    markers = 0
    for position, record in enumerate(got):
        elapsed = (record["event_time"] - origin) % TIME_MOD
        if record["kind"] == KIND_MARKER:
            markers += 1
            assert last_marker is None or elapsed > last_marker, f"marker {position} does not move forwards"
            last_marker = elapsed
        elif record["kind"] == KIND_SINGLE and last_marker is not None:
            assert elapsed >= last_marker, f"pair {position} at {elapsed} after marker {last_marker}"

    # Bin stream: the same pairs, then the close item
    assert bench.bins[-1][0] == 1, "bin stream does not end with a close item"
    assert [b for b in bench.bins if b[0] == 1] == [bench.bins[-1]], "extra close items on the bin stream"
    seen_bins = [(c, a) for close, c, a in bench.bins[:-1]]
    assert len(seen_bins) == len(bins), f"{len(seen_bins)} increments, expected {len(bins)}"
    for position, (seen, expected) in enumerate(zip(seen_bins, bins)):
        assert seen == expected, f"increment {position}: got {seen}, expected {expected}"

    ring_drops = dut.ring_drops_o.value.to_unsigned() - drops_before[0]
    radial_drops = dut.radial_drops_o.value.to_unsigned() - drops_before[1]
    assert ring_drops == drops["ring"], f"RING_DROPS {ring_drops}, expected {drops['ring']}"
    assert radial_drops == drops["radial"], f"RADIAL_DROPS {radial_drops}, expected {drops['radial']}"
    return len(records), drops, markers


async def run_frame(bench, geo, prompt_items, delayed_items, origin, label, skip=0):
    """Send one frame on both inputs (the first skip items are already sent), wait for CLOSE on both outputs and
    check it."""
    drops_before = (bench.dut.ring_drops_o.value.to_unsigned(), bench.dut.radial_drops_o.value.to_unsigned())
    if not skip:
        bench.records.clear()
        bench.bins.clear()
    bench.prompt_queue.extend(item.packed(PROMPT) for item in prompt_items[skip:])
    bench.delayed_queue.extend(item.packed(DELAYED) for item in delayed_items[skip:])

    def closed():
        return (bench.records and bench.records[-1]["kind"] == KIND_CLOSE and bench.bins and
                bench.bins[-1][0] == 1)

    await bench.wait_until(closed, f"{label}: frame close on both outputs")
    await bench.clocks(5)
    kept, drops, markers = check_frame(bench, geo, prompt_items, delayed_items, origin, drops_before)
    bench.log.info("%s: %d pairs kept, %d ring drops, %d radial drops, %d markers", label, kept, drops["ring"],
                   drops["radial"], markers)


async def loaded_bench(dut, seed):
    """Start a bench on a random geometry with both tables loaded."""
    bench = Bench(dut, seed)
    await bench.start()
    geo = random_geometry(bench.rng)
    bench.set_geometry(geo)
    await bench.load_tables(geo)
    return bench, geo


@cocotb.test()
async def test_tables(dut):
    """Host writes and reads of both tables, starting in the first cycle after reset."""
    bench = Bench(dut, 11)
    rng = bench.rng
    # Queue the first request before reset ends, so it is offered in the first cycle after it.
    bench.host_queue.append(("map", 1, 5, 0x1234))
    await bench.start()
    await bench.wait_until(lambda: len(bench.host_responses) == 1, "first table write")
    shadow_map = {5: 0x1234}
    shadow_ring = {}
    requests = []
    for _ in range(600):
        port = rng.choice(("map", "ring"))
        depth = CRYSTALS if port == "map" else 512
        shadow = shadow_map if port == "map" else shadow_ring
        address = rng.randrange(depth)
        if rng.random() < 0.6 or address not in shadow:
            data = rng.getrandbits(64)
            shadow[address] = data & (0xFFFF if port == "map" else 0xFFFFFFFF)
            requests.append((port, 1, address, data, None))
        else:
            requests.append((port, 0, address, 0, shadow[address]))
    responses = await bench.host([r[:4] for r in requests])
    checked = 0
    for request, data in zip(requests, responses):
        if request[1] == 0:
            assert data == request[4], f"{request[0]} read of {request[2]}: {data:#x}, expected {request[4]:#x}"
            checked += 1
    bench.log.info("tables: %d requests answered in order, %d reads checked", len(requests), checked)


@cocotb.test()
async def test_random_geometry(dut):
    """Random geometries and TOF settings, prompt and delayed, random backpressure on both outputs."""
    bench = Bench(dut, 22)
    rng = bench.rng
    await bench.start()
    for config in range(6):
        geo = random_geometry(rng, wild=(config == 5))
        bench.set_geometry(geo)
        await bench.load_tables(geo)
        bench.prompt_rate = rng.choice([1.0, 0.5])
        bench.delayed_rate = rng.choice([1.0, 0.3])
        ready_p = rng.choice([1.0, 0.7, 0.4])
        bench.bin_ready = lambda cycle, p=ready_p: rng.random() < p
        bench.record_ready = lambda cycle, p=rng.choice([1.0, 0.6]): rng.random() < p
        start = rng.getrandbits(48)
        if config == 2:
            start = TIME_MOD - 3000
        tofs = edge_tofs(geo, 1000)
        prompt = make_stream(rng, geo, start, 150, 40, tof_choices=tofs)
        delayed = make_stream(rng, geo, start, 100, 60, tof_choices=tofs)
        dut._log.info("geometry %d: N=%d R=%d w=%d T=%d start=%#x", config, geo.transaxial_count,
                      geo.radial_bins, geo.tof_width, geo.tof_bins, start)
        await run_frame(bench, geo, prompt, delayed, start, f"geometry {config}")


@cocotb.test()
async def test_tof_edges(dut):
    """TOF bin exactly on every edge and beyond the outer bins for many widths and counts up to 41."""
    bench = Bench(dut, 33)
    rng = bench.rng
    await bench.start()
    geo = random_geometry(rng, rings=1)
    geo.ring_diff = [1 << 31] * 512
    geo.radial_bins = geo.transaxial_count - 1
    bench.set_geometry(geo)
    await bench.load_tables(geo)
    settings = [(41, 1), (41, 24), (41, 1023), (1, 1), (1, 500), (2, 7), (13, 40), (40, 25), (7, 333), (41, 49),
                (3, 1000), (20, 51)]
    for tof_bins, tof_width in settings:
        geo.tof_bins, geo.tof_width = tof_bins, tof_width
        bench.set_geometry(geo)
        tofs = edge_tofs(geo, 1000)
        start = rng.getrandbits(48)
        prompt = make_stream(rng, geo, start, max(60, 2 * len(tofs)), 30, tof_choices=tofs)
        await run_frame(bench, geo, prompt, [prompt[0], prompt[-1]], start, f"T={tof_bins} w={tof_width}")


@cocotb.test()
async def test_interleave(dut):
    """Prompt and delayed interleaving with equal times and sparse markers."""
    bench, geo = await loaded_bench(dut, 44)
    rng = bench.rng
    for round_index in range(4):
        bench.prompt_rate = rng.choice([1.0, 0.2, 0.6])
        bench.delayed_rate = rng.choice([1.0, 0.2, 0.6])
        start = rng.getrandbits(48)
        prompt = make_stream(rng, geo, start, 120, rng.choice([0, 3, 30]), marker_rate=rng.choice([0.05, 0.5]))
        delayed = make_stream(rng, geo, start, 120, rng.choice([0, 3, 30]), marker_rate=rng.choice([0.05, 0.5]))
        await run_frame(bench, geo, prompt, delayed, start, f"interleave {round_index}")


@cocotb.test()
async def test_backpressure(dut):
    """Long stalls on each output alone, then on both, with drops and host reads during traffic."""
    bench, geo = await loaded_bench(dut, 55)
    rng = bench.rng
    patterns = {
        "bin stalled": (lambda c: (c // 200) % 2 == 1 or rng.random() < 0.1, lambda c: True),
        "record stalled": (lambda c: True, lambda c: (c // 150) % 3 == 0),
        "both random": (lambda c: rng.random() < 0.3, lambda c: rng.random() < 0.3),
    }
    for label, (bin_ready, record_ready) in patterns.items():
        bench.bin_ready = bin_ready
        bench.record_ready = record_ready
        start = rng.getrandbits(48)
        prompt = make_stream(rng, geo, start, 200, 5)
        delayed = make_stream(rng, geo, start, 150, 8)
        # Keep host reads waiting through the whole frame, so they take every cycle without a lookup.
        reads = [("map", 0, rng.randrange(CRYSTALS), 0) if rng.random() < 0.5 else ("ring", 0, rng.randrange(512), 0)
                 for _ in range(1500)]
        bench.host_responses = []
        bench.host_queue.extend(reads)
        await run_frame(bench, geo, prompt, delayed, start, label)
        await bench.wait_until(lambda: len(bench.host_responses) == len(reads), "host reads during traffic")
        for (request, data) in bench.host_responses:
            port, _, address, _ = request
            expected = geo.crystal_map[address] if port == "map" else geo.ring_diff[address]
            assert data == expected, f"{port} read of {address} during traffic: {data:#x}, expected {expected:#x}"
        bench.log.info("%s: %d host reads during traffic correct", label, len(reads))

    # Clear the drop counters
    await FallingEdge(dut.clk_i)
    dut.counter_clear_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.counter_clear_i.value = 0
    assert dut.ring_drops_o.value.to_unsigned() == 0 and dut.radial_drops_o.value.to_unsigned() == 0, \
        "counters not cleared"
    bench.log.info("counter clear checked")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during a busy frame, then a clean frame from the first cycle after reset."""
    bench, geo = await loaded_bench(dut, 66)
    rng = bench.rng
    bench.bin_ready = lambda c: rng.random() < 0.5
    start = rng.getrandbits(48)
    bench.prompt_queue.extend(i.packed(PROMPT) for i in make_stream(rng, geo, start, 300, 5))
    bench.delayed_queue.extend(i.packed(DELAYED) for i in make_stream(rng, geo, start, 300, 5))
    await bench.wait_until(lambda: len(bench.records) > 40, "traffic before reset")
    bench.log.info("reset with %d records out and %d prompt items left", len(bench.records),
                   len(bench.prompt_queue))
    await bench.reset()
    assert dut.ring_drops_o.value.to_unsigned() == 0, "counter not cleared by reset"
    # Reload the tables, whose contents are undefined after reset, starting in the first cycle.
    await bench.load_tables(geo)
    bench.bin_ready = lambda c: rng.random() < 0.7
    start = rng.getrandbits(48)
    prompt = make_stream(rng, geo, start, 150, 10)
    delayed = make_stream(rng, geo, start, 150, 10)
    await run_frame(bench, geo, prompt, delayed, start, "after reset")

    # Offer OPEN on both inputs and a table write in the first cycle after a reset, and hold the pairs back until
    # the tables are loaded again.
    await bench.reset()
    start = rng.getrandbits(48)
    prompt = make_stream(rng, geo, start, 50, 10)
    delayed = make_stream(rng, geo, start, 50, 10)
    bench.prompt_queue.append(prompt[0].packed(PROMPT))
    bench.delayed_queue.append(delayed[0].packed(DELAYED))
    await bench.load_tables(geo)
    assert bench.prompt_popped and not bench.prompt_queue, "OPEN not taken after reset"
    await run_frame(bench, geo, prompt, delayed, start, "first cycle after reset", skip=1)


@cocotb.test()
async def test_throughput(dut):
    """One pair per cycle from a full prompt input to always-ready outputs."""
    bench, geo = await loaded_bench(dut, 77)
    rng = bench.rng
    start = rng.getrandbits(48)
    prompt = make_stream(rng, geo, start, 400, 2, marker_rate=0.0)
    bench.prompt_accepts.clear()
    await run_frame(bench, geo, prompt, [prompt[0], prompt[-1]], start, "throughput")
    # The delayed side sends only OPEN and CLOSE, so prompt pairs flow while its CLOSE waits.
    pairs = [c for c in bench.prompt_accepts]
    span = pairs[-2] - pairs[1] + 1
    bench.log.info("%d prompt items taken in %d cycles", len(pairs) - 3, span)
    assert span <= len(pairs) + 4, f"{len(pairs)} prompt items took {span} cycles"


async def drop_trace(bench, prompt_items, clear_at, cycles):
    """Send one prompt frame and sample RING_DROPS at every falling edge, pulsing the counter clear in cycle
    clear_at (None for no clear). Return the samples once the frame has closed."""
    dut = bench.dut
    bench.records.clear()
    bench.bins.clear()
    trace = []
    for cycle in range(cycles):
        await FallingEdge(dut.clk_i)
        if cycle == 0:
            bench.prompt_queue.extend(item.packed(PROMPT) for item in prompt_items)
            bench.delayed_queue.extend(item.packed(DELAYED) for item in (prompt_items[0], prompt_items[-1]))
        trace.append(dut.ring_drops_o.value.to_unsigned())
        dut.counter_clear_i.value = int(cycle == clear_at)
    await bench.wait_until(lambda: bench.records and bench.records[-1]["kind"] == KIND_CLOSE, "frame close")
    await bench.clocks(5)
    return trace


@cocotb.test()
async def test_clear_cut(dut):
    """A ring drop in the cycle of a counter clear is cleared and one in the next cycle is counted."""
    bench = Bench(dut, 88)
    rng = bench.rng
    await bench.start()
    geo = random_geometry(rng)
    geo.ring_diff = [0] * 512
    bench.set_geometry(geo)
    await bench.load_tables(geo)
    start = rng.getrandbits(48)
    prompt = make_stream(rng, geo, start, 12, 3, marker_rate=0.0)
    _, _, drops = expected_frame(geo, prompt, [prompt[0], prompt[-1]], start)
    cycles = 80

    # Time the drops without a clear
    dut.counter_clear_i.value = 0
    before = dut.ring_drops_o.value.to_unsigned()
    reference = await drop_trace(bench, prompt, None, cycles)
    total = dut.ring_drops_o.value.to_unsigned() - before
    assert total == drops["ring"], f"RING_DROPS rose by {total}, expected {drops['ring']}"
    # A drop belongs to the cycle before the counter first shows it
    events = {t - 1: reference[t] - reference[t - 1] for t in range(1, cycles) if reference[t] != reference[t - 1]}
    assert sum(events.values()) == total, "drops counted after the sampled cycles"
    bench.log.info("reference drops in cycles %s", sorted(events))

    # Sweep the clear across the drops
    pairs_seen = 0
    for clear_at in range(min(events) - 1, max(events) + 2):
        trace = await drop_trace(bench, prompt, clear_at, cycles)
        rises = [value - trace[0] for value in trace[:clear_at + 1]]
        assert rises == [value - reference[0] for value in reference[:clear_at + 1]], \
            f"clear in cycle {clear_at}: drops not repeated before the clear"
        expected = sum(count for cycle, count in events.items() if cycle > clear_at)
        seen = dut.ring_drops_o.value.to_unsigned()
        bench.log.info("clear in cycle %d: RING_DROPS %d, expected %d", clear_at, seen, expected)
        assert seen == expected, f"clear in cycle {clear_at}: RING_DROPS {seen}, expected {expected}"
        if clear_at in events and clear_at + 1 in events:
            pairs_seen += 1
    assert pairs_seen, "no clear placed with drops in its own cycle and the next"



def plane_wrap_geometry(rng, transaxial_count, tof_bins):
    """Rings 0 to 127 repeated over the local indices, and a ring-difference table whose plane offsets put the
    plane sums of chosen ring pairs on both sides of zero and at the signed 18-bit limits."""
    crystal_map = [((k % 128) << 9) | rng.randrange(min(512, transaxial_count)) for k in range(CRYSTALS)]
    ring_diff = [0] * 512
    targets = {}
    limits = [-(1 << 17), (1 << 17) - 1, -(1 << 17) + 1]
    for delta in range(-127, 128):
        # Place the zero crossing at a ring r0 of this difference, or use an 18-bit limit
        lowest = max(0, -delta)
        highest = min(127, 127 - delta)
        if rng.random() < 0.15:
            offset = rng.choice(limits)
            r0 = rng.randint(lowest, highest)
        else:
            r0 = rng.randint(lowest, highest)
            offset = -(2 * r0 + delta) - rng.randint(0, 1)
        ring_diff[delta + 256] = (1 << 31) | (offset & 0x3FFFF) | (rng.getrandbits(13) << 18)
        targets[delta] = (offset, r0, lowest, highest)

    # Reach the lowest sum at rings 0 and 0, and the highest near ring 127
    for delta, offset, r0 in ((0, -(1 << 17), 0), (1, (1 << 17) - 1, 126), (-1, -(1 << 17) + 1, 1)):
        ring_diff[delta + 256] = (1 << 31) | (offset & 0x3FFFF)
        targets[delta] = (offset, r0, *targets[delta][2:])
    return Geometry(crystals=CRYSTALS, links=LINKS, transaxial_count=transaxial_count,
                    radial_bins=transaxial_count - 1, module_base=[rng.randrange(transaxial_count)
                                                                   for _ in range(LINKS)],
                    crystal_map=crystal_map, ring_diff=ring_diff, tof_width=rng.randint(1, 1023) // tof_bins + 1,
                    tof_bins=tof_bins, hist_base=[rng.getrandbits(40) & ~0x1F, rng.getrandbits(40) & ~0x1F]), targets


def plane_wrap_stream(rng, targets, start, count):
    """Pairs whose ring sum lies within two rings of each difference's zero crossing or anywhere at a limit."""
    local_bits = CRYSTALS.bit_length() - 1
    items = [Item(KIND_OPEN, start)]
    time = start
    deltas = list(targets)
    for _ in range(count):
        delta = rng.choice(deltas)
        _, r0, lowest, highest = targets[delta]
        ring_a = min(max(r0 + rng.randint(-2, 2), lowest), highest)
        ring_b = ring_a + delta
        # Pick links in order, so the lower global index carries ring_a
        link_a = rng.randrange(LINKS - 1)
        link_b = rng.randrange(link_a + 1, LINKS)
        crystal_a = (link_a << local_bits) | (ring_a + 128 * rng.randint(0, CRYSTALS // 128 - 1))
        crystal_b = (link_b << local_bits) | (ring_b + 128 * rng.randint(0, CRYSTALS // 128 - 1))
        time += rng.randint(0, 4)
        tof = rng.randint(-500, 500)
        first = Single(time % TIME_MOD, crystal_a, rng.getrandbits(10), link_a)
        second = Single((time + tof) % TIME_MOD, crystal_b, rng.getrandbits(10), link_b)
        if tof < 0:
            first, second = Single(time % TIME_MOD, crystal_b, second.energy, link_b), \
                Single((time - tof) % TIME_MOD, crystal_a, first.energy, link_a)
        items.append(Item(KIND_SINGLE, time % TIME_MOD, first, second))
    items.append(Item(KIND_CLOSE, (time + 1000) % TIME_MOD))
    return items


def plane_sums(geo, items):
    """Signed plane sums of the pairs the model keeps, before the modulo."""
    sums = []
    for item in items:
        if item.kind != KIND_SINGLE or bin_pair(geo, item, PROMPT)[0]:
            continue
        low, high = sorted((item.first.crystal, item.second.crystal))
        ring_a = (geo.crystal_map[low & (CRYSTALS - 1)] >> 9) & 0x7F
        ring_b = (geo.crystal_map[high & (CRYSTALS - 1)] >> 9) & 0x7F
        sums.append(signed(geo.ring_diff[ring_b - ring_a + 256] & 0x3FFFF, 18) + ring_a + ring_b)
    return sums


@cocotb.test()
async def test_plane_wrap(dut):
    """Plane sums that go below zero wrap modulo 2^18, at small and at the largest sinogram sizes."""
    bench = Bench(dut, 99)
    rng = bench.rng
    await bench.start()
    for label, transaxial_count, tof_bins in (("small sinogram", 202, 13), ("largest sinogram", 4094, 41)):
        geo, targets = plane_wrap_geometry(rng, transaxial_count, tof_bins)
        bench.set_geometry(geo)
        await bench.load_tables(geo)
        bench.bin_ready = lambda cycle: rng.random() < 0.8
        start = rng.getrandbits(48)
        prompt = plane_wrap_stream(rng, targets, start, 300)
        delayed = plane_wrap_stream(rng, targets, start, 200)
        sums = plane_sums(geo, prompt + delayed)

        # Require the stimulus to reach both sides of the wrap and the signed limits
        wrapped = sum(1 for value in sums if value < 0)
        assert -1 in sums and 0 in sums, f"{label}: no plane sum of exactly -1 and 0"
        assert wrapped >= 100 and min(sums) == -(1 << 17), f"{label}: {wrapped} wrapped sums, lowest {min(sums)}"
        assert max(sums) > (1 << 17), f"{label}: highest plane sum {max(sums)}"
        bench.log.info("%s: %d pairs, %d plane sums below zero, lowest %d, highest %d", label, len(sums), wrapped,
                       min(sums), max(sums))
        await run_frame(bench, geo, prompt, delayed, start, label)


def merged_floor(prompt_items, delayed_items, origin):
    """The earlier of the two input floors, each the time of the input's last marker."""
    floors = [[item.time for item in items if item.kind == KIND_MARKER][-1] for items in (prompt_items, delayed_items)]
    return min(floors, key=lambda time: (time - origin) % TIME_MOD)


@cocotb.test()
async def test_floor_through_record_stall(dut):
    """Both inputs step their floors while the record output is held, by 5 * 2^43 LSB four times at the end, and the
    record stream then carries the merged floor."""
    bench, geo = await loaded_bench(dut, 111)
    start = 0x1000_0000
    step = 5 << 43

    # Hold the record output while both inputs send markers
    bench.record_ready = lambda cycle: False
    prompt = [Item(KIND_OPEN, start)] + [Item(KIND_MARKER, start + 100 + 10 * n) for n in range(60)]
    delayed = [Item(KIND_OPEN, start)] + [Item(KIND_MARKER, start + 200 + 10 * n) for n in range(60)]
    for k in range(1, 5):
        prompt.append(Item(KIND_MARKER, (start + 1000 + k * step) % TIME_MOD))
        delayed.append(Item(KIND_MARKER, (start + 1100 + k * step) % TIME_MOD))
    bench.prompt_queue.extend(item.packed(PROMPT) for item in prompt)
    bench.delayed_queue.extend(item.packed(DELAYED) for item in delayed)
    await bench.clocks(300)
    assert not bench.prompt_queue and not bench.delayed_queue, "markers left waiting with the record output held"
    expected = merged_floor(prompt, delayed, start)
    bench.log.info("%d records out with the output held, merged floor %#x", len(bench.records), expected)

    # Release the record output and expect the merged floor as the last marker
    bench.record_ready = lambda cycle: True
    await bench.clocks(300)
    markers = [record["event_time"] for record in bench.records if record["kind"] == KIND_MARKER]
    bench.log.info("%d record markers, the last %s", len(markers), [hex(time) for time in markers[-3:]])
    assert markers and markers[-1] == expected, (
        f"last record marker {hex(markers[-1]) if markers else None}, merged floor {expected:#x}")

    # Close the frame on both inputs and check it
    prompt.append(Item(KIND_CLOSE, (start + 2000 + 4 * step) % TIME_MOD))
    delayed.append(Item(KIND_CLOSE, (start + 2000 + 4 * step) % TIME_MOD))
    await run_frame(bench, geo, prompt, delayed, start, "floor through record stall", skip=len(prompt) - 1)


async def keeping_bench(dut, seed):
    """Start a bench on a random geometry whose ring-difference table and radial bins keep nearly every pair, so
    the order checks see most of them."""
    bench = Bench(dut, seed)
    await bench.start()
    geo = random_geometry(bench.rng)
    geo.ring_diff = [1 << 31] * 512
    geo.radial_bins = geo.transaxial_count - 1
    bench.set_geometry(geo)
    await bench.load_tables(geo)
    return bench, geo


def pair_item(rng, time, window=200):
    """A pair at the given event time on random crystals, its second single up to window LSB later."""
    local_bits = CRYSTALS.bit_length() - 1
    crystal_first = rng.randrange(LINKS << local_bits)
    crystal_second = rng.randrange(LINKS << local_bits)
    first = Single(time % TIME_MOD, crystal_first, rng.getrandbits(10), crystal_first >> local_bits)
    second = Single((time + rng.randint(0, window)) % TIME_MOD, crystal_second, rng.getrandbits(10),
                    crystal_second >> local_bits)
    return Item(KIND_SINGLE, time % TIME_MOD, first, second)


def held_head_streams(rng, start, step):
    """Two frame streams: one sends 60 pairs near the start, which wait behind a held record output, while the other
    steps its floor 4 * step past them in markers. Both then send pairs after the steps."""
    close = Item(KIND_CLOSE, (start + 4 * step + 2000) % TIME_MOD)
    held = [Item(KIND_OPEN, start)] + [pair_item(rng, start + 10 + n) for n in range(60)]
    held += [Item(KIND_MARKER, (start + 2 * step) % TIME_MOD), Item(KIND_MARKER, (start + 4 * step + 40) % TIME_MOD)]
    held += [pair_item(rng, start + 4 * step + 50 + 3 * n) for n in range(20)]
    moving = [Item(KIND_OPEN, start), Item(KIND_MARKER, start + 5)]
    moving += [Item(KIND_MARKER, (start + k * step + 7) % TIME_MOD) for k in range(1, 5)]
    moving += [pair_item(rng, start + 4 * step + 45 + 3 * n) for n in range(20)]
    return held + [close], moving + [close]


@cocotb.test()
async def test_head_through_record_stall(dut):
    """A pair waits at one input behind the held record output while the other input's floor steps 5 * 2^45 LSB past
    it, first on the prompt input and then on the delayed one, and every pair then leaves in time order."""
    bench, geo = await keeping_bench(dut, 122)
    rng = bench.rng
    step = 5 << 43
    for held_input in ("prompt", "delayed"):
        start = rng.getrandbits(48)
        held, moving = held_head_streams(rng, start, step)
        prompt, delayed = (held, moving) if held_input == "prompt" else (moving, held)
        release = bench.cycle + 400
        bench.record_ready = lambda cycle, release=release: cycle >= release
        bench.log.info("%s pairs held until cycle %d while the other floor steps to %#x", held_input, release,
                       (start + 4 * step + 7) % TIME_MOD)
        await run_frame(bench, geo, prompt, delayed, start, f"{held_input} head held")
        assert bench.cycle > release, f"{held_input} head held: frame closed before the record output was released"


def stepped_streams(rng, start, jumps, count):
    """Two frame streams on one timeline that jumps forward at a few points. Between two jumps the pairs come from
    both inputs or from one of them, while the other sends markers only. Both inputs send a marker at every jump, so
    no step of either stream is longer than a jump and a few hundred LSB."""
    prompt = [Item(KIND_OPEN, start)]
    delayed = [Item(KIND_OPEN, start)]
    time = start
    for segment in range(len(jumps) + 1):
        busy = rng.choice([(prompt, delayed), (prompt,), (delayed,)])
        for _ in range(count):
            time += rng.randint(0, 4)
            stream = rng.choice(busy)
            if rng.random() < 0.2:
                stream.append(Item(KIND_MARKER, time % TIME_MOD))
            if len(busy) == 1 and rng.random() < 0.3:
                quiet = delayed if stream is prompt else prompt
                quiet.append(Item(KIND_MARKER, time % TIME_MOD))
            stream.append(pair_item(rng, time))
        if segment < len(jumps):
            time += jumps[segment]
            prompt.append(Item(KIND_MARKER, time % TIME_MOD))
            delayed.append(Item(KIND_MARKER, (time + rng.randint(0, 20)) % TIME_MOD))
            time += 20
    close = Item(KIND_CLOSE, (time + 1000) % TIME_MOD)
    return prompt + [close], delayed + [close]


@cocotb.test()
async def test_steps_with_record_stalls(dut):
    """Both inputs step forward by up to 2^47 - 2^21 LSB at a time, adding up to more than 2^47, while the record
    output stalls for long stretches, and the pairs and markers stay in time order."""
    bench, geo = await keeping_bench(dut, 133)
    rng = bench.rng
    jump_sets = [[(1 << 47) - (1 << 21), 1 << 45], [1 << 46, 1 << 46, 1 << 45], [1 << 45, (1 << 47) - (1 << 21)],
                 [3 << 45, 3 << 44, 1 << 44]]
    for round_index, jumps in enumerate(jump_sets * 2):
        start = rng.getrandbits(48)
        prompt, delayed = stepped_streams(rng, start, jumps, 40)
        stall = rng.choice([150, 250, 400])
        bench.record_ready = lambda cycle, stall=stall: (cycle // stall) % 3 == 2 and rng.random() < 0.7
        bench.bin_ready = lambda cycle: rng.random() < 0.8
        bench.prompt_rate = rng.choice([1.0, 0.5])
        bench.delayed_rate = rng.choice([1.0, 0.5])
        bench.log.info("round %d: jumps %s, record output ready a third of every %d cycles", round_index,
                       [hex(jump) for jump in jumps], 3 * stall)
        await run_frame(bench, geo, prompt, delayed, start, f"stepped round {round_index}")
