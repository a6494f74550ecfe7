# Post-compression rate allocation

import zlib
from dataclasses import dataclass, field

from . import t2
from .blocks import subband_gain
from .t1 import SB_LL, SB_HH

SOT_SOD_BYTES = 14
MASK64 = (1 << 64) - 1
LARGEST = 255 << 16 | 0xFFFF
KEYS = 1024
NO_BIN = -1
FILL_BINS = 4
SIZING_RUNS = 3

# Squared synthesis norms as {e, m} words: level 1 to 5, columns LL, HL/LH, HH
WEIGHTS = {
    '53': ((0x729000, 0x718A00, 0x708440),
           (0x73F200, 0x72A240, 0x70D990),
           (0x75E720, 0x748864, 0x72A0F9),
           (0x77E472, 0x768216, 0x749428),
           (0x79E3C7, 0x788085, 0x769108)),
    '97': ((0x72F759, 0x7182E8, 0x6F8A90),
           (0x7587F4, 0x72FF2F, 0x70EF7D),
           (0x778DAF, 0x758C01, 0x738A59),
           (0x798F68, 0x7791AA, 0x7593F4),
           (0x7B8FDD, 0x799359, 0x7796EB)),
}


def layer_budgets(rates, samples):
    """Cumulative tile-part budget of each layer in bytes, None for rate 0."""
    return [None if rate == 0 else rate * samples // 2048 for rate in rates]


# ---------------------------------------------------------------- {e, m} numbers

def clip(exponent, mantissa, low):
    if exponent <= 0:
        return 1 << 16 | low
    if exponent >= 256:
        return LARGEST
    return exponent << 16 | mantissa


def floating(value, exponent):
    """F(v, x): v * 2^(x - 128) with a 16-bit mantissa, low bits dropped."""
    if value <= 0:
        return 0
    top = value.bit_length() - 1
    mantissa = value >> (top - 15) if top >= 15 else value << (15 - top)
    return clip(exponent + top - 15, mantissa, mantissa)


def product(a, b):
    full = (a & 0xFFFF) * (b & 0xFFFF)
    if full >> 31 & 1:
        return clip((a >> 16) + (b >> 16) - 112, full >> 16 & 0xFFFF, 0x8000)
    return clip((a >> 16) + (b >> 16) - 113, full >> 15 & 0xFFFF, 0x8000)


# ---------------------------------------------------------------- hulls

@dataclass
class Segment:
    passes: int
    length: int
    crc: int
    step: int
    length_step: int
    weighted: int = 0


def subband_weight(block, config):
    column = 0 if block.orient == SB_LL else 2 if block.orient == SB_HH else 1
    wavelet = '53' if config.wavelet == '53' else '97'
    entry = WEIGHTS[wavelet][block.level - 1][column]
    if wavelet == '53':
        return entry
    eps, mu = config.quant_steps()[block.subband_index]
    twice_range = 2 * (12 + subband_gain(block.orient))
    square = (2048 + mu) ** 2
    if square >> 23 & 1:
        step = (128 + twice_range - 2 * eps - 14) << 16 | square >> 8 & 0xFFFF
    else:
        step = (128 + twice_range - 2 * eps - 15) << 16 | square >> 7 & 0xFFFF
    return product(entry, step)


def block_hull(block, config=None):
    """Hull segments of a block, from the bottom; weighted when a configuration is given."""
    passes = block.code.passes
    top_plane = block.mb - block.code.zbp - 1
    origin = Segment(0, 0, 0, 0, 0)
    stack = [(0, origin)]
    total = 0
    for index, entry in enumerate(passes):
        plane = top_plane - (index + 2) // 3
        total = (total + entry.distortion * 4 ** min(plane, 15)) & MASK64
        while True:
            top_sum, top = stack[-1]
            if total <= top_sum:
                break
            length_step = (entry.length - top.length) & 0xFFFFF
            step = floating((total - top_sum) & MASK64, 128)
            vertex = (total, Segment(index + 1, entry.length, entry.crc, step, length_step))
            if len(stack) == 1:
                stack.append(vertex)
                break
            if length_step == 0:
                stack.pop()
                continue
            if top.length_step == 0:
                stack.append(vertex)
                break

            # pop the top while its slope does not exceed the new one
            kept = floating((top.step & 0xFFFF) * length_step, top.step >> 16)
            new = floating((step & 0xFFFF) * top.length_step, step >> 16)
            if kept <= new:
                stack.pop()
                continue
            stack.append(vertex)
            break
    segments = [segment for _, segment in stack[1:]]
    if config is not None:
        weight = subband_weight(block, config)
        for segment in segments:
            segment.weighted = product(segment.step, weight)
    return segments


def threshold(key, length_step):
    return floating(16 * (2048 + (key & 0x7FF)) * length_step, key >> 11)


# ---------------------------------------------------------------- bins and histogram

def segment_bin(segment):
    """Largest key below 1024 that a segment passes, -1 when it passes none."""
    largest = NO_BIN
    for fraction in range(4):
        def passes(exponent):
            return segment.weighted >= threshold((4 * exponent + fraction) << 9,
                                                 segment.length_step)

        # Search the exponent for each fraction on its own, because passing is only monotone
        # in the exponent. Across fractions it breaks where F clips to {1, m}.
        if not passes(0):
            continue
        low, high = 0, KEYS // 4 - 1
        while low < high:
            middle = (low + high + 1) // 2
            if passes(middle):
                low = middle
            else:
                high = middle - 1
        largest = max(largest, 4 * low + fraction)
    return largest


def prefix_bins(hull, lost=()):
    """Running minimum of the segment bins of one block; lost holds unreadable segments."""
    bins = []
    lowest = KEYS - 1
    for index, segment in enumerate(hull):
        lowest = min(lowest, NO_BIN if index in lost else segment_bin(segment))
        bins.append(lowest)
    return bins


def taken_at(bins, key):
    """Segments r(K) that a block takes at a key."""
    count = 0
    while count < len(bins) and bins[count] >= key:
        count += 1
    return count


def segment_cost(hull, index):
    return hull[index].length_step + (3 if index == 0 else 0)


def tile_histogram(hulls, bins, lost=()):
    """Length sums Lh and first-segment counts Nh of bins 0 to 1023; lost bins read as 0."""
    lengths = [0] * KEYS
    firsts = [0] * KEYS
    for hull, block_bins in zip(hulls, bins):
        for index, (segment, prefix) in enumerate(zip(hull, block_bins)):
            if prefix == NO_BIN:
                break
            lengths[prefix] += segment.length_step
            if index == 0:
                firsts[prefix] += 1
    for prefix in lost:
        lengths[prefix] = firsts[prefix] = 0
    return lengths, firsts


# ---------------------------------------------------------------- search

def reachable_sizes(budgets, empty_layer):
    """Largest size of each budgeted layer that leaves later layers their empty packets."""
    sizes = list(budgets)
    for layer in range(len(sizes) - 2, -1, -1):
        sizes[layer] = min(budgets[layer], sizes[layer + 1] - empty_layer)
    return sizes


def empty_size(layer, empty_layer):
    return SOT_SOD_BYTES + (layer + 1) * empty_layer


def starved_layers(budgets, empty_layer):
    """Budgeted layers whose reachable size is below the empty tile-part up to them."""
    reach = reachable_sizes(budgets, empty_layer)
    return [layer for layer, size in enumerate(reach) if size < empty_size(layer, empty_layer)]


def key_walk(histogram, targets, last, empty_layer):
    """Keys, rooms and estimates of layers 0 to last, from one walk down the bins.

    Layers after last get key 1024, room 0 and estimate 0.
    """
    lengths, firsts = histogram
    keys = [KEYS] * len(targets)
    rooms = [0] * len(targets)
    estimates = [0] * len(targets)
    key = KEYS
    length_above = blocks_above = 0
    included = 0
    for layer in range(last + 1):
        fixed = empty_size(layer, empty_layer) + 2 * included

        # walk down while the next key still meets the target
        while key > 0:
            length = length_above + lengths[key - 1]
            blocks = blocks_above + firsts[key - 1]
            if fixed + length + 3 * blocks > targets[layer]:
                break
            key -= 1
            length_above, blocks_above = length, blocks

        keys[layer] = key
        estimates[layer] = fixed + length_above + 3 * blocks_above
        rooms[layer] = max(0, targets[layer] - estimates[layer])
        included += blocks_above
    return keys, rooms, estimates


def fill_windows(keys, last):
    """Lowest prefix bin LB_l that the fill of each layer may take."""
    windows = []
    for layer in range(last + 1):
        lower = [keys[n] for n in range(layer + 1, last + 1) if keys[n] < keys[layer]]
        windows.append(max([0, keys[layer] - FILL_BINS] + lower[:1]))
    return windows


def fill_rooms(keys, rooms, last):
    """Room each layer fills from, less the room of the layer below when both share a key."""
    return [max(0, rooms[layer] - rooms[layer - 1])
            if layer and keys[layer] == keys[layer - 1] else rooms[layer]
            for layer in range(last + 1)]


def fill(hulls, bins, keys, rooms, last):
    """Counts of every block in layers 0 to last, the bytes each layer added and its room left.

    rooms are the walk's own rooms W0_l.
    """
    windows = fill_windows(keys, last)
    next_bins = [max(window, key - 1) for window, key in zip(windows, keys)]
    left = fill_rooms(keys, rooms, last)
    spent = [0] * (last + 1)
    counts = [[0] * len(hulls) for _ in range(last + 1)]

    # Offer every block the next bin first and the rest of the window in a second visit, because
    # segments of the next bin remove more distortion per byte wherever they sit in block order.
    for bounds in (next_bins, windows):
        for k, (hull, block_bins) in enumerate(zip(hulls, bins)):
            floor = 0
            for layer in range(last + 1):
                start = max(counts[layer][k], taken_at(block_bins, keys[layer]))

                # count what the layer below took past this count, without charging the room
                spent[layer] += sum(segment_cost(hull, index) for index in range(start, floor))
                count = max(start, floor)

                # take segments within the bound while they fit
                while (count < len(hull) and block_bins[count] >= bounds[layer]
                       and segment_cost(hull, count) <= left[layer]):
                    left[layer] -= segment_cost(hull, count)
                    spent[layer] += segment_cost(hull, count)
                    count += 1
                counts[layer][k] = count
                floor = count
    return counts, spent, left


# ---------------------------------------------------------------- allocation

@dataclass
class RateTrace:
    """What the allocation of one tile did, for reports and comparisons."""
    keys: list = field(default_factory=list)
    sizes: list = field(default_factory=list)
    budgets: list = field(default_factory=list)
    measurements: int = 0
    searches: int = 0
    corrections: list = field(default_factory=list)
    step: str = 'sent'
    fallback_layer: int = None
    budget_low: int = None
    runs: list = field(default_factory=list)
    estimates: list = field(default_factory=list)
    damaged: list = field(default_factory=list)


@dataclass
class Search:
    keys: list
    rooms: list
    estimates: list
    counts: list
    lost: int


class Allocator:
    """Rate allocation of one tile.

    lost_beats and lost_bins map a search number (from 1, rewrites included) to the hull beats
    (block, segment) that cannot be read and the histogram bins that read as zero in it.
    """

    def __init__(self, tile, config, zero_blocks, lost_beats=None, lost_bins=None):
        self.tile = tile
        self.config = config
        self.hulls = [[] if b.k in zero_blocks or not b.code.passes else block_hull(b, config)
                      for b in tile.blocks]
        self.totals = [0 if b.k in zero_blocks else len(b.code.passes) for b in tile.blocks]
        self.layers = config.layers
        budgets = layer_budgets(config.layer_rates(), tile.width * tile.height)
        self.budgeted = 0
        while self.budgeted < self.layers and budgets[self.budgeted] is not None:
            self.budgeted += 1
        self.budgets = budgets[:self.budgeted]
        self.empty_layer = (config.levels + 1) * (1 + 6 * config.sop + 2 * config.eph)
        self.reachable = reachable_sizes(self.budgets, self.empty_layer)
        self.starved = starved_layers(self.budgets, self.empty_layer)
        self.lost_beats = lost_beats or {}
        self.lost_bins = lost_bins or {}
        self.bins = [prefix_bins(hull) for hull in self.hulls]
        self.histogram = tile_histogram(self.hulls, self.bins)
        self.corrections = [0] * self.budgeted
        self.counts = [[0] * len(self.hulls) for _ in range(self.budgeted)]
        self.trace = RateTrace(budgets=list(self.budgets))

    def damage(self):
        """Bins and histogram of the next search, and the signature of its unreadable beats."""
        self.trace.searches += 1
        number = self.trace.searches
        beats = self.lost_beats.get(number, ())
        lost = self.lost_bins.get(number, ())
        if not beats and not lost:
            return self.bins, self.histogram, self.beat_signature(())
        self.trace.damaged.append(number)
        bins = [prefix_bins(hull, {i for j, i in beats if j == k})
                for k, hull in enumerate(self.hulls)]
        return bins, tile_histogram(self.hulls, bins, lost), self.beat_signature(beats)

    def beat_signature(self, beats):
        """CRC of the stream positions of the unreadable beats over both fill passes, from all
        ones and without the final inversion, so that a loss at position 0 counts too."""
        starts = [0]
        for hull in self.hulls:
            starts.append(starts[-1] + len(hull))
        positions = sorted(starts[k] + i for k, i in beats if i < len(self.hulls[k]))
        data = b''.join(position.to_bytes(3, 'little') for position in positions) * 2
        return zlib.crc32(data) ^ 0xFFFFFFFF

    def search(self):
        bins, histogram, lost = self.damage()
        last = self.budgeted - 1
        targets = [reach + correction
                   for reach, correction in zip(self.reachable, self.corrections)]
        keys, rooms, estimates = key_walk(histogram, targets, last, self.empty_layer)
        self.counts, spent, _ = fill(self.hulls, bins, keys, rooms, last)
        self.trace.estimates.append([e + s for e, s in zip(estimates, spent)])
        return Search(keys, rooms, self.trace.estimates[-1], self.counts, lost)

    def rewrite(self, search):
        """Fill again with the keys and rooms of an earlier search; False when the fill could
        not read exactly the beats that the search could not read."""
        bins, _, lost = self.damage()
        if lost != search.lost:
            return False
        self.counts, _, _ = fill(self.hulls, bins, search.keys, search.rooms, self.budgeted - 1)
        assert self.counts == search.counts, 'a rewrite gave other records'
        return True

    def allocation(self):
        rows = []
        for k, hull in enumerate(self.hulls):
            row = [hull[self.counts[layer][k] - 1].passes if self.counts[layer][k] else 0
                   for layer in range(self.budgeted)]
            rows.append(row + [self.totals[k]] * (self.layers - self.budgeted))
        return rows

    def tile_sizes(self):
        """Exact tile-part length up to each layer, as tier-2 writes it."""
        packets = t2.tile_packets(self.tile.blocks, self.tile.grids, self.config.levels,
                                  self.allocation(), self.layers, self.config.progression,
                                  self.config.style, self.config.sop, self.config.eph)
        sizes = [SOT_SOD_BYTES] * self.layers
        for packet in packets:
            for layer in range(packet.layer, self.layers):
                sizes[layer] += len(packet.data)
        return sizes

    def measure(self):
        self.trace.measurements += 1
        sizes = self.tile_sizes()
        self.trace.runs.append(sizes)
        return sizes

    def send(self, step, keys, sizes=None):
        self.trace.step = step
        self.trace.keys = list(keys)
        self.trace.corrections = list(self.corrections)
        self.trace.sizes = sizes if sizes is not None else self.tile_sizes()
        return self.allocation()

    def empty(self):
        self.counts = [[0] * len(self.hulls) for _ in range(self.budgeted)]
        return self.send('emptied', [KEYS] * self.budgeted)

    def run(self):
        if not self.budgeted:
            return self.send('sent', [])
        if self.starved:
            self.trace.budget_low = max(layer for layer, budget in enumerate(self.budgets)
                                        if budget < empty_size(layer, self.empty_layer))
        judged = [layer for layer in range(self.budgeted) if layer not in self.starved]

        # search and measure up to three times
        fitting = None
        ceilings = {}
        for number in range(1, SIZING_RUNS + 1):
            search = self.search()
            sizes = self.measure()
            over = [l for l in judged if sizes[l] > self.reachable[l]]

            # Keep every correction below the lowest one at which its layer was over, so that
            # a layer short after an over run is not raised back to where it was over.
            for layer in over:
                ceilings[layer] = min(ceilings.get(layer, self.corrections[layer]),
                                      self.corrections[layer])
            proposed = {l: search.estimates[l] - sizes[l] - self.reachable[l] // 128
                        for l in judged}
            for layer in ceilings:
                proposed[layer] = min(proposed[layer], ceilings[layer] - 1)
            short = [l for l in judged if 64 * sizes[l] < 63 * self.reachable[l]
                     and proposed[l] > self.corrections[l]]
            if not over:
                fitting = search, list(self.corrections), sizes
                if not short or number == SIZING_RUNS:
                    return self.send('sent', search.keys, sizes)
            if number < SIZING_RUNS:
                for layer in over + short:
                    self.corrections[layer] = proposed[layer]

        # write the latest run that fitted again
        if fitting is not None:
            search, self.corrections, sizes = fitting
            if not self.rewrite(search):
                return self.empty()
            return self.send('refit', search.keys, sizes)

        # Repeat the highest layer below the first overfull one that is within its reachable
        # size in every layer above it. That keeps every layer inside its budget.
        first = over[0]
        while first > 0 and (sizes[first - 1] > self.reachable[first - 1]
                             or first - 1 in self.starved):
            first -= 1
        if first and not self.rewrite(search):
            return self.empty()
        kept = self.counts[first - 1] if first else [0] * len(self.hulls)
        keys = list(search.keys)
        for layer in range(first, self.budgeted):
            self.counts[layer] = list(kept)
            keys[layer] = keys[first - 1] if first else KEYS
        self.trace.fallback_layer = first
        return self.send('fallback', keys)


# ---------------------------------------------------------------- floating-point reference

def float_hull(block):
    """Convex hull of (length, weighted distortion) as (passes, slope) pairs."""
    points = [(0, 0, 0.0)]
    total = 0.0
    for index, entry in enumerate(block.code.passes):
        total += entry.distortion * 4.0 ** entry.plane / 8192.0 * block.weight
        points.append((index + 1, entry.length, total))

    def slope(a, b):
        if b[1] == a[1]:
            return float('inf')
        return (b[2] - a[2]) / (b[1] - a[1])

    hull = [points[0]]
    for point in points[1:]:
        if point[2] <= hull[-1][2]:
            continue
        while len(hull) >= 2 and slope(hull[-2], hull[-1]) <= slope(hull[-1], point):
            hull.pop()
        hull.append(point)
    return [(hull[i][0], slope(hull[i - 1], hull[i])) for i in range(1, len(hull))]


def passes_at(hull, slope_threshold):
    taken = 0
    for passes, slope in hull:
        if slope < slope_threshold:
            break
        taken = passes
    return taken


def allocate_exact(tile, config, zero_blocks=()):
    """Allocation by exact tier-2 trials on floating-point hulls, the accuracy reference."""
    samples = tile.width * tile.height
    budgets = layer_budgets(config.layer_rates(), samples)
    hulls = [[] if b.k in zero_blocks else float_hull(b) for b in tile.blocks]
    totals = [0 if b.k in zero_blocks else len(b.code.passes) for b in tile.blocks]
    empty_packets = (config.levels + 1) * (1 + 6 * config.sop + 2 * config.eph)
    previous = [0] * len(tile.blocks)
    allocation = [[0] * config.layers for _ in tile.blocks]
    trace = RateTrace(budgets=[b for b in budgets if b is not None])

    def trial(layer, counts):
        trace.measurements += 1
        for k, count in enumerate(counts):
            for later in range(layer, config.layers):
                allocation[k][later] = count
        packets = t2.tile_packets(tile.blocks, tile.grids, config.levels, allocation,
                                  config.layers, config.progression, config.style,
                                  config.sop, config.eph)
        return SOT_SOD_BYTES + sum(len(p.data) for p in packets if p.layer <= layer)

    budgeted = budgets.index(None) if None in budgets else len(budgets)
    for layer in range(config.layers):
        if layer >= budgeted:
            trial(layer, totals)
            continue

        # leave every later budgeted layer room for its empty packets
        target = min(budgets[m] - (m - layer) * empty_packets for m in range(layer, budgeted))

        # bisect the hull slopes for the most passes that still fit
        slopes = sorted({s for hull in hulls for _, s in hull}, reverse=True)
        best = list(previous)
        low, high = 0, len(slopes) - 1
        while low <= high:
            middle = (low + high) // 2
            counts = [max(p, passes_at(h, slopes[middle])) for p, h in zip(previous, hulls)]
            if trial(layer, counts) <= target:
                best = counts
                low = middle + 1
            else:
                high = middle - 1
        counts = best

        # add following hull points in block order until a whole round adds none
        size = trial(layer, counts)
        grown = True
        while grown:
            grown = False
            for k, hull in enumerate(hulls):
                following = [p for p, _ in hull if p > counts[k]]
                if not following:
                    continue
                extended = list(counts)
                extended[k] = following[0]
                extended_size = trial(layer, extended)
                if extended_size <= target:
                    counts = extended
                    size = extended_size
                    grown = True
        trace.sizes.append(size)
        trial(layer, counts)
        previous = list(counts)
    tile.rate = trace
    return allocation


def allocate(tile, config, zero_blocks=()):
    """Per-block cumulative passes of every layer under the layer budgets."""
    if config.wavelet == '97f':
        return allocate_exact(tile, config, zero_blocks)
    allocator = Allocator(tile, config, zero_blocks)
    allocation = allocator.run()
    tile.rate = allocator.trace
    return allocation
