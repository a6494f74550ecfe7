# Coding feature plans

import math
import re
from dataclasses import dataclass

import numpy as np

from ij2model import compare as model_compare
from ij2model import dwt, encoder, frame, quant, t1, t2

import plans_frames

# Register offsets and fields
ROI_SHIFT = 0x10C
ROI_RECT0 = 0x110
STYLES = dict(reset=t1.CBS_RESET, termall=t1.CBS_TERMALL, vcausal=t1.CBS_VCAUSAL,
              pterm=t1.CBS_PTERM, segsym=t1.CBS_SEGSYM)
ALL_STYLES = sum(STYLES.values())
TILE_CODES = {256: 0, 512: 1, 1024: 2, 2048: 3}
MAX_PLANES = 30
HELD_OFF_LIMIT = 0.01
SENSOR_RATE_PCT = 12
SLOT_BASE = 0x0100_0000
SLOT_COUNT = 8
STAGE_BASE = 0x4000_0000


@dataclass
class Coding:
    width: int
    height: int
    tile: int = 256
    levels: int = 5
    layers: int = 1
    progression: str = 'LRCP'
    bands: int = 0x1
    style: int = 0
    sop: bool = False
    eph: bool = False
    wavelet: str = '53'
    drop: int = 0
    omit_hh: bool = False
    pad: bool = False
    roi_shift: int = 0
    rects: tuple = ()
    rates: tuple = ()
    base_step: float = 2.0
    zero_blocks: tuple = ()

    @property
    def lossless(self):
        full = not self.rates or self.rates[self.layers - 1] == 0
        return self.wavelet == '53' and self.drop == 0 and not self.omit_hh and full

    @property
    def psnr_floor(self):
        # Dropped planes lose up to 2^n of every coefficient, so only ask for a plausible image
        if self.drop:
            return max(0.0, 20 * math.log10(4095 / 2 ** self.drop) - 12)

        # A budget spent on the region first can starve the background, which roi_check covers
        if self.rects and any(self.rates):
            return 0.0
        return 30.0

    def region(self):
        mask = np.zeros((self.height, self.width), dtype=bool)
        for x0, y0, x1, y1 in self.rects:
            mask[y0:y1, x0:x1] = True
        return mask

    def registers(self):
        tiling = (TILE_CODES[self.tile] | self.levels << 4 | (self.wavelet == '97') << 8
                  | (self.progression == 'RPCL') << 9 | self.layers << 12)
        coding = (self.bands | self.style << 8 | self.sop << 16 | self.eph << 17 | self.drop << 20
                  | self.omit_hh << 24 | self.pad << 25 | bool(self.rects) << 26)
        writes = [(0x100, self.width | self.height << 16), (0x104, tiling), (0x108, coding),
                  (ROI_SHIFT, self.roi_shift)]
        rects = list(self.rects) + [(0, 0, 0, 0)] * (4 - len(self.rects))
        for index, (x0, y0, x1, y1) in enumerate(rects):
            writes += [(ROI_RECT0 + 8 * index, x0 | y0 << 16), (ROI_RECT0 + 8 * index + 4, x1 | y1 << 16)]
        rates = list(self.rates) + [0] * (8 - len(self.rates))
        writes += [(0x130 + 4 * layer, rate) for layer, rate in enumerate(rates)]
        if self.wavelet == '97':
            steps = quant.default_steps(self.levels, base=self.base_step)
            writes += [(0x150 + 4 * index, quant.qstep_word(exponent, mantissa))
                       for index, (exponent, mantissa) in enumerate(steps)]
        return writes

    def model_config(self):
        config = frame.FrameSettings(self.registers()).config()
        config.zero_blocks = set(self.zero_blocks)
        return config

    def reference(self, image, seen):
        """The model's codestream, with the received pass allocation when a layer has a budget."""
        if not any(self.rates):
            return model_result(image, self).codestream
        config = self.model_config()
        allocations = received_allocations(seen, model_result(image, self), config)
        if allocations is None:
            print('  the received packets do not parse, so the model keeps its own allocation', flush=True)
            return model_result(image, self).codestream
        config.allocation_of = lambda index, tile: allocations[index]
        return encoder.encode(image, config).codestream


MODEL_RESULTS = {}


def model_result(image, settings):
    key = (image.tobytes(), image.shape, repr(settings))
    if key not in MODEL_RESULTS:
        MODEL_RESULTS[key] = encoder.encode(image, settings.model_config())
    return MODEL_RESULTS[key]


def received_allocations(seen, model, config):
    """Per-tile allocation read from a received codestream, None when it cannot be parsed."""
    _, parts, _ = model_compare.split_tile_parts(seen)
    if len(parts) != len(model.tiles):
        return None
    allocations = {}
    try:
        for tile, part in zip(model.tiles, parts):
            allocations[tile.index], _ = t2.read_tile_allocation(
                part, tile.blocks, tile.grids, config.levels, config.layers, config.progression,
                config.style, config.sop, config.eph)
    except (ValueError, IndexError):
        return None
    return allocations


def empty_bytes(settings, layer):
    """Tile-part length through a layer when every packet up to it is empty."""
    packet = 1 + 6 * settings.sop + 2 * settings.eph
    return 14 + (layer + 1) * (settings.levels + 1) * packet


def starved_layers(settings, samples):
    """Layers whose budget is below the empty tile-part, which are sent empty with BUDGET_LOW."""
    return [layer for layer, rate in enumerate(settings.rates[:settings.layers])
            if rate and rate * samples // 2048 < empty_bytes(settings, layer)]


def budget_low_tiles(settings):
    return sum(1 for _, _, _, _, _, width, height in dwt.tile_grid(settings.width, settings.height, settings.tile)
               if starved_layers(settings, width * height))


def budget_problems(seen, image, settings):
    """Layers of every tile-part over their budgets, or a padded tile-part short of its own."""
    config = settings.model_config()
    model = model_result(image, settings)
    _, parts, _ = model_compare.split_tile_parts(seen)
    problems = []
    if len(parts) != len(model.tiles):
        problems.append(f'{len(parts)} tile-parts, expected {len(model.tiles)}')
    for tile, part in zip(model.tiles, parts):
        samples = tile.width * tile.height
        try:
            _, layer_bytes = t2.read_tile_allocation(
                part, tile.blocks, tile.grids, config.levels, config.layers, config.progression,
                config.style, config.sop, config.eph)
        except (ValueError, IndexError) as error:
            problems.append(f'tile {tile.index}: packets do not parse: {error}')
            continue
        total = 14
        starved = starved_layers(settings, samples)
        for layer, rate in enumerate(config.layer_rates()):
            total += layer_bytes[layer]
            budget = rate * samples // 2048
            if layer in starved or layer < max(starved, default=-1):
                if total != empty_bytes(settings, layer):
                    problems.append(f'tile {tile.index} layer {layer}: {total} bytes, but a starved layer '
                                    f'must be empty ({empty_bytes(settings, layer)})')
            elif rate and total > budget:
                problems.append(f'tile {tile.index} layer {layer}: {total} bytes over the budget of {budget}')
        budget = encoder.padded_budget(config, samples)
        if budget is not None and len(part) != max(budget if budget - total >= 6 else total, total):
            problems.append(f'tile {tile.index}: padded to {len(part)} bytes, budget {budget}')
    return problems


# ---------------------------------------------------------------- plan helpers

def memory_writes(tile, width, slots=SLOT_COUNT):
    """Staging and slot areas sized for the tile size and image width."""
    stride = 16 * -(-width // 8)
    stage_log2 = max(18, (tile * stride - 1).bit_length())
    blocks = tile * tile // 4096 + 16
    areas = [('coefficients', blocks << 13), ('codewords', blocks << 14), ('records', blocks << 11),
             ('hulls', blocks << 11), ('roi', blocks << 9), ('tilepart', 2 * tile * tile + 65536),
             ('spare', 2 * tile * tile + 65536)]
    offsets = {}
    position = 0
    for name, size in areas:
        offsets[name] = position
        position += -(-size // 65536) * 65536
    slot_log2 = (position - 1).bit_length()
    assert SLOT_BASE + (slots << slot_log2) <= STAGE_BASE
    assert STAGE_BASE + ((12 << stage_log2)) <= 1 << 32
    return [(0x060, STAGE_BASE), (0x064, stage_log2), (0x068, SLOT_BASE),
            (0x06C, slots | slot_log2 << 8 | 14 << 16), (0x070, offsets['codewords']),
            (0x074, offsets['records']), (0x078, offsets['hulls']), (0x07C, offsets['tilepart']),
            (0x080, offsets['spare']), (0x084, offsets['roi']), (0x014, 0x1F)]


def largest_mb(settings):
    if settings.wavelet == '53':
        return 15
    return max(quant.magnitude_bits(exponent)
               for exponent, _ in quant.default_steps(settings.levels, base=settings.base_step))


def roi_to_top(settings):
    """Set the shift that brings the largest Mb of the frame to the engine's plane limit."""

    # Coarsen the 9/7 steps until the max-shift rule fits under the limit
    while largest_mb(settings) > MAX_PLANES // 2:
        settings.base_step *= 2
    settings.roi_shift = MAX_PLANES - largest_mb(settings)
    return settings


def held_off_check(bands):
    """Held-off share of every listed pixel input, from the testbench summary."""
    def check(work, text):
        problems = []
        seen = {}
        for match in re.finditer(r'pixel band (\d) held off (\d+) of (\d+) cycles', text):
            seen[int(match.group(1))] = (int(match.group(2)), int(match.group(3)))
        for band in bands:
            if band not in seen:
                problems.append(f'band {band}: no held-off figure in the log')
                continue
            stalls, span = seen[band]
            share = stalls / span
            print(f'  band {band}: held off {stalls} of {span} cycles ({100 * share:.3f} %)', flush=True)
            if share >= HELD_OFF_LIMIT:
                problems.append(f'band {band}: held off {100 * share:.3f} % of cycles, limit 1 %')
        return problems
    return check


def received(plan, work, wanted):
    """Expected frames that pass the filter, with their frame number and received codestream."""
    counts = {}
    for item in plan.expected:
        index = counts.get(item.band, 0)
        counts[item.band] = index + 1
        path = work / f'cs_b{item.band}_{index}.j2c'
        if wanted(item.settings) and path.exists():
            yield item, index, path


def budget_check(plan):
    """Budgets of every received codestream whose frame has layer rates."""
    def check(work, text):
        problems = []
        for item, index, path in received(plan, work, lambda settings: any(settings.rates)):
            found = budget_problems(path.read_bytes(), item.image, item.settings)
            problems += [f'band {item.band} frame {index}: {p}' for p in found]
            if not found:
                print(f'  band {item.band} frame {index}: every layer within its budget', flush=True)
        return problems
    return check


def roi_check(top, plan):
    """Region PSNR of every budgeted ROI frame after decoding."""
    def check(work, text):
        problems = []
        for item, index, path in received(plan, work, lambda settings: settings.rects and any(settings.rates)):
            height, width = item.image.shape
            decoded, error = top.decode(path, width, height, work)
            if decoded is None:
                problems.append(f'band {item.band} frame {index}: decoder failed: {error}')
                continue
            region = item.settings.region()
            difference = (decoded.astype(np.float64) - (item.image & 0xFFF))[region]
            mse = float(np.mean(difference * difference))
            psnr = 99.0 if mse == 0 else 10 * np.log10(4095.0 ** 2 / mse)
            print(f'  band {item.band} frame {index}: {psnr:.1f} dB inside the region', flush=True)
            if psnr < 30.0:
                problems.append(f'band {item.band} frame {index}: {psnr:.1f} dB inside the region')
        return problems
    return check


class Builder:
    """Plan writer on top of the top-level script's plan and image helpers."""

    def __init__(self, top, work, name, quick, seed):
        self.top = top
        self.work = work
        self.plan = top.Plan(name, 'top', quick)
        self.plan.add(f'seed {seed}')
        self.plan.add('sink 30')
        self.frames = 0
        self.commit_polls = None

    def memory(self, tile, width):
        for addr, value in memory_writes(tile, width):
            self.plan.add(f'write {addr:03x} {value:08x}')

    def frame(self, settings, kinds, seed=1, skew=(0, 0, 0, 0)):
        """Program one frame and queue its image on every enabled band."""
        self.plan.program(settings)
        for band in range(4):
            if not settings.bands >> band & 1:
                continue
            kind = kinds[(band + self.frames) % len(kinds)]
            _, image = self.top.case_image(kind, settings.width, settings.height, seed + band)
            path = self.top.hex_file(self.work, image, f'b{band}f{self.frames}')
            self.plan.frame(band, image, path, gap=skew[band], settings=settings)
        self.plan.add(f'wait_commit {self.commit_polls}' if self.commit_polls else 'wait_commit')
        self.frames += 1

    def finish(self, limit=40_000_000, events=True, closing=()):
        self.plan.add(f'wait_sensors {limit}')
        self.plan.add(f'wait_streams {len(self.plan.expected)} {limit}')
        starved = sum(budget_low_tiles(item.settings) for item in self.plan.expected if any(item.settings.rates))
        if events and starved:
            self.plan.add(f'expect_event 1d {starved}')
        elif events:
            self.plan.add('expect_no_events')
        for line in closing:
            self.plan.add(line)
        self.plan.add('end')
        self.plan.max_cycles = limit + 1_000_000
        if any(any(item.settings.rates) for item in self.plan.expected):
            self.plan.checks.append(('layer_budget', budget_check(self.plan)))
        if any(item.settings.rects and any(item.settings.rates) for item in self.plan.expected):
            self.plan.checks.append(('roi_psnr', roi_check(self.top, self.plan)))
        return self.plan


# ---------------------------------------------------------------- plans

SMOOTH = ('texture', 'scene', 'gradient')


def plan_roi_small(top, work):
    builder = Builder(top, work, 'roi_single_tile', True, 101)
    builder.memory(256, 64)
    overlapping = ((4, 3, 30, 22), (20, 12, 50, 36), (0, 30, 10, 40), (56, 0, 64, 8))
    for wavelet in ('53', '97'):
        builder.frame(roi_to_top(Coding(64, 40, wavelet=wavelet, rects=overlapping)), SMOOTH, seed=3)
    builder.frame(Coding(64, 40, rects=((0, 0, 64, 40),), roi_shift=15, levels=3), SMOOTH, seed=5)
    return builder.finish()


def plan_roi_tiles(top, work):
    builder = Builder(top, work, 'roi_tiles_long', False, 103)
    builder.memory(256, 300)

    # Overlap in tile 0, cross the tile corner, cover tile 1 whole, touch the bottom edge
    rects = ((30, 40, 120, 130), (100, 100, 180, 200), (200, 180, 290, 259), (256, 0, 300, 256))
    for wavelet in ('53', '97'):
        settings = Coding(300, 260, wavelet=wavelet, rects=rects, levels=5 if wavelet == '53' else 4)
        builder.frame(roi_to_top(settings), ('scene', 'texture'), seed=7)
    return builder.finish()


def style_frames(wavelet, budget):
    frames = []
    for style in list(STYLES.values()) + [ALL_STYLES]:
        rates = ((320, 0) if wavelet == '53' else (320, 1536)) if budget else ()
        frames.append(Coding(64, 40, wavelet=wavelet, style=style, layers=2 if budget else 1, rates=rates,
                             sop=budget, eph=budget))
    return frames


def plan_styles(top, work, wavelet):
    builder = Builder(top, work, f'styles_{wavelet}', True, 111 if wavelet == '53' else 113)
    builder.memory(256, 64)
    for budget in (False, True):
        for settings in style_frames(wavelet, budget):
            builder.frame(settings, SMOOTH, seed=11)
    return builder.finish()


def plan_simple_modes(top, work):
    builder = Builder(top, work, 'simple_modes', True, 121)
    builder.memory(256, 64)
    for drop in range(16):
        builder.frame(Coding(64, 40, drop=drop), SMOOTH, seed=13)
    builder.frame(Coding(64, 40, omit_hh=True), SMOOTH, seed=13)
    builder.frame(Coding(64, 40, omit_hh=True, drop=3, layers=2, rates=(256, 1024)), SMOOTH, seed=13)
    builder.frame(Coding(64, 40, wavelet='97', omit_hh=True, drop=2, layers=2, rates=(256, 1024)), SMOOTH,
                  seed=13)
    return builder.finish()


# Keep every layer budget above the empty tile-part with SOP and EPH, or BUDGET_LOW is expected
LAYER_RATES = (96, 192, 288, 384, 512, 768, 1024)


def plan_layers(top, work, quick):
    size = (64, 40) if quick else (256, 256)
    builder = Builder(top, work, 'eight_layers' if quick else 'eight_layers_long', quick, 131)
    builder.memory(256, size[0])
    bands = 0x1 if quick else 0xF
    frames = [Coding(*size, bands=bands, layers=8, rates=LAYER_RATES + (0,), sop=True, eph=True),
              Coding(*size, bands=bands, layers=8, rates=LAYER_RATES + (0,), progression='RPCL', sop=True,
                     eph=True),
              Coding(*size, bands=bands, layers=8, rates=LAYER_RATES + (1536,), wavelet='97', pad=True),
              Coding(*size, bands=bands, layers=8, rates=LAYER_RATES + (2048,), progression='RPCL', sop=True,
                     pad=True)]
    for settings in frames:
        builder.frame(settings, SMOOTH, seed=17)
    return builder.finish()


def plan_tiles(top, work, name, tile, width, height, quick):
    builder = Builder(top, work, name, quick, 141 + tile // 256)
    builder.memory(tile, width)
    builder.frame(Coding(width, height, tile=tile, bands=0xF), ('scene', 'texture', 'gradient', 'noise'),
                  seed=19, skew=(0, 300, 900, 1500))
    return builder.finish(limit=80_000_000)


def plan_short_row(top, work, name, width, quick):
    builder = Builder(top, work, name, quick, 151)
    for band in range(4):
        builder.plan.add(f'rate {band} {SENSOR_RATE_PCT}')
    builder.memory(256, width)
    for index in range(3):
        builder.frame(Coding(width, 257, bands=0xF), ('scene', 'texture', 'gradient', 'noise'),
                      seed=23 + index)
    builder.plan.checks.append(('held_off', held_off_check(range(4))))
    return builder.finish(limit=80_000_000)


def plan_mixed(top, work, name, quick, small=True, skew=(0, 800, 2600, 5200)):
    size = (64, 40) if small else (300, 260)
    builder = Builder(top, work, name, quick, 161)

    # The third frame's SOF waits for the first frame's bank, which on 300 x 260 takes longer than the
    # default commit wait
    if not small:
        builder.commit_polls = 200_000
    for band, rate in enumerate((100, 70, 45, 90)):
        builder.plan.add(f'rate {band} {rate}')
    builder.memory(1024, size[0])
    rects = ((8, 4, 40, 30), (30, 20, 64, 40))
    frames = [Coding(*size, bands=0xF),
              roi_to_top(Coding(*size, bands=0xF, wavelet='97', levels=3, tile=512,
                                style=STYLES['reset'] | STYLES['segsym'], rects=rects, layers=4,
                                rates=(128, 384, 768, 1536))),
              Coding(*size, bands=0xF, levels=2, tile=1024, layers=8, progression='RPCL', eph=True,
                     style=STYLES['termall'] | STYLES['pterm'] | STYLES['vcausal'], rects=rects[:1],
                     roi_shift=15),
              Coding(*size, bands=0xB, wavelet='97', levels=4, style=ALL_STYLES, layers=2, rates=(512, 0),
                     sop=True)]
    for index, settings in enumerate(frames):
        builder.frame(settings, ('scene', 'texture', 'gradient', 'noise'), seed=29,
                      skew=skew if index == 0 else (0, 0, 0, 0))
    plan = builder.finish(limit=800_000 if small else 20_000_000)
    plan.max_cycles = 850_000 if small else 21_000_000
    return plan


def plan_lagging_band(top, work):
    builder = Builder(top, work, 'lagging_band', True, 171)
    builder.memory(256, 64)

    # Start band 1 once band 0 has sent two whole frames and asks for a third, which waits for bank
    # 0. Each frame has its own settings, so a band that joins the wrong frame shows in its output.
    frames = [Coding(64, 40, bands=0x3), Coding(64, 40, bands=0x3, levels=3, progression='RPCL', sop=True),
              Coding(64, 40, bands=0x3, levels=2, layers=3, eph=True)]
    for index, settings in enumerate(frames):
        builder.plan.program(settings)
        for band in range(2):
            _, image = top.case_image(SMOOTH[index], 64, 40, 31 + band)
            path = top.hex_file(work, image, f'b{band}f{index}')
            builder.plan.frame(band, image, path, gap=40000 if band and not index else 0, settings=settings)
        builder.plan.add('wait_commit')
    closing = ['wait 2000', f'expect_irq {plans_frames.IRQ_SOF_HELD} 1',
               f'read {top.REG["FRAME_COUNT"]:03x} {len(frames):08x}', plans_frames.IDLE_READ]
    plan = builder.finish(limit=200_000, closing=closing)
    plan.max_cycles = 220_000
    return plan


def plans(top):
    """Entries for the top-level plan list: name, kind, quick set, builder."""
    entries = [
        ('roi_single_tile', True, plan_roi_small),
        ('roi_tiles_long', False, plan_roi_tiles),
        ('styles_53', True, lambda t, w: plan_styles(t, w, '53')),
        ('styles_97', True, lambda t, w: plan_styles(t, w, '97')),
        ('simple_modes', True, plan_simple_modes),
        ('eight_layers', True, lambda t, w: plan_layers(t, w, True)),
        ('eight_layers_long', False, lambda t, w: plan_layers(t, w, False)),
        ('tiles_512', True, lambda t, w: plan_tiles(t, w, 'tiles_512', 512, 1100, 24, True)),
        ('tiles_1024', False, lambda t, w: plan_tiles(t, w, 'tiles_1024', 1024, 2100, 12, False)),
        ('tiles_2048', False, lambda t, w: plan_tiles(t, w, 'tiles_2048', 2048, 4200, 8, False)),
        ('wide_16384', False, lambda t, w: plan_tiles(t, w, 'wide_16384', 512, 16384, 5, False)),
        ('short_row_frames', False, lambda t, w: plan_short_row(t, w, 'short_row_frames', 64, False)),
        ('short_row_frames_long', False, lambda t, w: plan_short_row(t, w, 'short_row_frames_long', 256, False)),
        ('settings_mixed', False, lambda t, w: plan_mixed(t, w, 'settings_mixed', False)),
        ('settings_mixed_near', True,
         lambda t, w: plan_mixed(t, w, 'settings_mixed_near', True, skew=(0, 300, 900, 1500))),
        ('settings_mixed_long', False, lambda t, w: plan_mixed(t, w, 'settings_mixed_long', False, small=False)),
        ('lagging_band', True, plan_lagging_band),
    ]
    return [(name, 'top', quick, lambda work, build=build: build(top, work)) for name, quick, build in entries]
