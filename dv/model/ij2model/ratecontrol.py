# Post-compression rate allocation

from dataclasses import dataclass, field

from . import t2
from .blocks import subband_gain
from .t1 import SB_LL, SB_HH

SOT_SOD_BYTES = 14
MASK64 = (1 << 64) - 1
KEY_LIMIT = (1 << 19) - 1
LARGEST = 255 << 16 | 0xFFFF
RETRIES = 3
FIRST_KEY_STEP = 512
STEP_LIMIT = (1 << 23) - 1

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


def passing(hull, key):
    """Segments before the first one that fails the key."""
    count = 0
    for segment in hull:
        if segment.weighted < threshold(key, segment.length_step):
            break
        count += 1
    return count


# ---------------------------------------------------------------- allocation

@dataclass
class RateTrace:
    """What the allocation of one tile did, for reports and comparisons."""
    keys: list = field(default_factory=list)
    sizes: list = field(default_factory=list)
    budgets: list = field(default_factory=list)
    measurements: int = 0
    retries: int = 0
    key_steps: int = 0
    refills: int = 0
    budget_low: int = None


class Allocator:
    def __init__(self, tile, config, zero_blocks):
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
        self.corrections = [0] * self.budgeted
        self.empty_packets = (config.levels + 1) * (1 + 6 * config.sop + 2 * config.eph)
        self.keys = [KEY_LIMIT] * self.budgeted
        self.counts = [[0] * len(self.hulls) for _ in range(self.budgeted)]
        self.headers = [0] * self.budgeted
        self.left = [0] * self.budgeted
        self.trace = RateTrace(budgets=list(self.budgets))

    def upper(self, layer):
        return KEY_LIMIT if layer == 0 else self.keys[layer - 1]

    def floor(self, layer):
        return self.counts[layer - 1] if layer else [0] * len(self.hulls)

    def at_key(self, layer, key):
        return [max(low, passing(hull, key)) for low, hull in zip(self.floor(layer), self.hulls)]

    def estimate(self, layer, counts):
        lengths = sum(hull[s - 1].length for s, hull in zip(counts, self.hulls) if s)
        adding = sum(1 for s, low in zip(counts, self.floor(layer)) if s > low)
        earlier = self.headers[layer - 1] if layer else 0
        return SOT_SOD_BYTES + lengths + (layer + 1) * self.empty_packets + earlier + 3 * adding

    def write(self, layer, counts):
        """Records of one layer, and the header bytes counted up to it."""
        self.counts[layer] = counts
        adding = sum(1 for s, low in zip(counts, self.floor(layer)) if s > low)
        self.headers[layer] = (self.headers[layer - 1] if layer else 0) + 3 * adding

    def effective_target(self, layer):
        return self.reachable()[layer] + self.corrections[layer]

    def search(self, layer):
        """Smallest key up to the layer's limit whose estimate meets the effective target."""
        target = self.effective_target(layer)
        low, high = 0, self.upper(layer)
        if self.estimate(layer, self.at_key(layer, high)) > target:
            return high, target
        while low < high:
            middle = (low + high) // 2
            if self.estimate(layer, self.at_key(layer, middle)) <= target:
                high = middle
            else:
                low = middle + 1
        return low, target

    def fill(self, layer, counts, room):
        """Offer every block its next segment, round after round, while any fits."""
        floor = self.floor(layer)
        filled = list(counts)
        taken = True
        while taken:
            taken = False
            for k, hull in enumerate(self.hulls):
                if filled[k] == len(hull):
                    continue
                cost = hull[filled[k]].length_step + (2 if filled[k] > floor[k] else 5)
                if cost <= room:
                    room -= cost
                    filled[k] += 1
                    taken = True
        return filled, room

    def search_from(self, first):
        for layer in range(first, self.budgeted):
            key, target = self.search(layer)
            self.keys[layer] = key
            counts = self.at_key(layer, key)
            room = max(0, target - self.estimate(layer, counts))
            filled, self.left[layer] = self.fill(layer, counts, room)
            self.write(layer, filled)

    def allocation(self):
        rows = []
        for k, hull in enumerate(self.hulls):
            row = [hull[self.counts[layer][k] - 1].passes if self.counts[layer][k] else 0
                   for layer in range(self.budgeted)]
            rows.append(row + [self.totals[k]] * (self.layers - self.budgeted))
        return rows

    def measure(self):
        """Exact tile-part length up to each layer, as tier-2 writes it."""
        self.trace.measurements += 1
        packets = t2.tile_packets(self.tile.blocks, self.tile.grids, self.config.levels,
                                  self.allocation(), self.layers, self.config.progression,
                                  self.config.style, self.config.sop, self.config.eph)
        sizes = [SOT_SOD_BYTES] * self.layers
        for packet in packets:
            for layer in range(packet.layer, self.layers):
                sizes[layer] += len(packet.data)
        return sizes

    def reachable(self):
        """Largest size of each budgeted layer that leaves later layers their empty packets."""
        sizes = [0] * self.budgeted
        sizes[-1] = self.budgets[-1]
        for layer in range(self.budgeted - 2, -1, -1):
            sizes[layer] = min(self.budgets[layer], sizes[layer + 1] - self.empty_packets)
        return sizes

    def run(self):
        if not self.budgeted:
            return self.allocation()
        retries = [0] * self.budgeted
        step = FIRST_KEY_STEP
        refilled = False
        starved = -1
        self.search_from(0)
        sizes = self.measure()

        # retry or step the key of an overfull layer, and refill short layers once
        while True:
            over = [l for l in range(starved + 1, self.budgeted) if sizes[l] > self.budgets[l]]
            if not over:
                if refilled:
                    break
                refilled = True
                short = []
                for layer, reach in enumerate(self.reachable()):
                    gain = reach - sizes[layer] - reach // 128
                    if 64 * sizes[layer] < 63 * reach and gain > 0:
                        self.corrections[layer] += min(gain, STEP_LIMIT)
                        short.append(layer)
                if not short:
                    break
                retries = [0] * self.budgeted
                self.trace.refills += 1
                self.search_from(short[0])
                sizes = self.measure()
                continue
            failing = over[0]
            movable = [j for j in range(failing + 1) if self.keys[j] < self.upper(j)]
            if not movable:
                # count the starved layers as fitting and judge the rest again
                if self.trace.budget_low is None:
                    self.trace.budget_low = failing
                starved = failing
                continue
            chosen = movable[-1]
            if retries[chosen] < RETRIES:
                retries[chosen] += 1
                self.trace.retries += 1
                decrement = min(sizes[failing] - self.budgets[failing] + self.left[chosen], STEP_LIMIT)
                for layer in range(chosen, failing + 1):
                    self.corrections[layer] -= decrement
                self.search_from(chosen)
            else:
                self.trace.key_steps += 1
                self.keys[chosen] = min(self.keys[chosen] + step, self.upper(chosen))
                step *= 2
                self.left[chosen] = 0
                self.write(chosen, self.at_key(chosen, self.keys[chosen]))
            sizes = self.measure()
        self.trace.sizes = sizes
        self.trace.keys = list(self.keys)
        return self.allocation()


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
