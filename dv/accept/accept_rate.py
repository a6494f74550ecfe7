# Rate control at the full input rate

import re
import struct
from dataclasses import dataclass

from ij2model import frame as model_frame
from ij2model.encoder import Config

# Cumulative rates of the eight layers in 1/256 bit per sample, from 236:1 down to 3.75:1
EIGHT_RATES = (13, 26, 51, 102, 205, 307, 409, 819)
LEVELS = 5
TILE_CODES = {256: 0, 2048: 3}

# Four bands of 50 Msample/s share one 450 MHz allocator
CYCLES_PER_SAMPLE = 2.25

SOP_MARKER = b'\xff\x91\x00\x04'


@dataclass
class Layered:
    """A 9/7 frame with budgeted layers, LRCP and SOP, on four bands."""
    width: int
    height: int
    tile: int
    rates: tuple = EIGHT_RATES
    wavelet: str = '97'
    bands: int = 0xF

    def registers(self, reg):
        tiling = TILE_CODES[self.tile] | LEVELS << 4 | 1 << 8 | len(self.rates) << 12
        writes = [(reg['IMG_SIZE'], self.width | self.height << 16), (reg['TILING'], tiling),
                  (reg['CODING'], self.bands | 1 << 16)]
        writes += [(reg['LAYER_RATE0'] + 4 * layer, self.rates[layer] if layer < len(self.rates) else 0)
                   for layer in range(8)]
        steps = Config(width=1, height=1, levels=LEVELS, wavelet='97', base_step=8.0).qstep_words()
        writes += [(reg['QSTEP0'] + 4 * index, word) for index, word in enumerate(steps)]
        return writes

    def model_config(self, zero_blocks=()):
        from run_top import REG
        config = model_frame.FrameSettings(self.registers(REG)).config()
        config.zero_blocks = set(zero_blocks)
        return config


def memory_writes(reg, tile, width):
    """Slots and staging buffers big enough for one tile of the given size."""
    if tile == 256:
        from run_top import memory_map
        return memory_map()

    # Size each staging buffer for T lines of the image, above the eight 4 MB slots
    stride = 16 * -(-width // 8)
    stage_log2 = (tile * stride - 1).bit_length()
    return [(reg['STAGE_BASE'], 0x1000_0000), (reg['STAGE_LOG2'], stage_log2),
            (reg['SLOT_BASE'], 0x0100_0000), (reg['SLOT_CFG'], 8 | 22 << 8 | 14 << 16),
            (reg['CW_OFF'], 0x10_0000), (reg['REC_OFF'], 0x28_0000), (reg['HULL_OFF'], 0x30_0000),
            (reg['ROI_OFF'], 0x34_0000), (reg['TP_OFF'], 0x36_0000), (reg['SPARE_OFF'], 0x3B_0000),
            (reg['IRQ_ENABLE'], 0x1F)]


def plan_layered_throughput(accept, work, name, tile, width, height):
    run = accept.Run(name, 'rate_throughput')
    run.add('seed 13')
    run.add('sink 30')
    for band in range(4):
        run.add(f'rate {band} {accept.FULL_RATE_PCT}')
    for addr, value in memory_writes(accept.REG, tile, width):
        run.add(f'write {addr:03x} {value:08x}')
    settings = Layered(width, height, tile)
    for addr, value in settings.registers(accept.REG):
        run.add(f'write {addr:03x} {value:08x}')
    run.add('commit')
    for band in range(4):
        image, path = accept.scene_image(width, height, 40 + band, work)
        run.frame(band, image, path, settings)
    run.add('wait_sensors 40000000')
    run.add('wait_streams 4 40000000')
    run.add('expect_no_events')
    run.add('end')
    run.max_cycles = 30_000_000
    run.info = dict(tile=tile, size=f'{width} x {height} per band, four bands')
    return run


def layered_runs(accept, work):
    strip = plan_layered_throughput(accept, work, 'rate_throughput_strip', 2048, 16384, 32)
    strip.max_cycles = 40_000_000
    return [plan_layered_throughput(accept, work, 'rate_throughput_256', 256, 256, 256),
            plan_layered_throughput(accept, work, 'rate_throughput_2048', 2048, 2048, 32),
            strip]


def layer_sizes(stream, layers):
    """(tile index, tile-part length up to each layer) from the SOP markers of an LRCP stream."""
    parts = []
    packets = LEVELS + 1
    position = stream.find(b'\xff\x90')
    while 0 <= position < len(stream) - 12 and stream[position:position + 2] == b'\xff\x90':
        index, psot = struct.unpack_from('>HI', stream, position + 4)
        body = stream[position:position + psot]
        starts = {}
        offset = body.find(SOP_MARKER)
        while offset >= 0:
            starts[struct.unpack_from('>H', body, offset + 4)[0]] = offset
            offset = body.find(SOP_MARKER, offset + 6)
        sizes = [starts.get((layer + 1) * packets) for layer in range(layers - 1)] + [psot]
        parts.append((index, sizes))
        if psot == 0:
            break
        position += psot
    return parts


def check_layered_throughput(accept, run, work, figures, problems, results):
    accept.compare_exact(run, work, problems)
    settings = run.frames[0].settings
    tile = settings.tile
    columns = -(-settings.width // tile)
    period = CYCLES_PER_SAMPLE * tile * min(tile, settings.height)

    # Pixel inputs held off
    worst = 0.0
    for band, pixel in sorted(figures['pixel'].items()):
        span = pixel['last'] - pixel['first'] + 1
        share = pixel['stalls'] / span if span > 0 else 1.0
        worst = max(worst, share)
        results[f'stall_band{band}_pct'] = round(100 * share, 4)
        accept.log(f'  band {band}: held off {pixel["stalls"]} of {span} cycles ({100 * share:.3f} %)')
        if pixel['samples'] != settings.width * settings.height:
            problems.append(('samples', f'band {band}: {pixel["samples"]} samples taken, expected '
                                        f'{settings.width * settings.height}'))
    results['stall_worst_pct'] = round(100 * worst, 4)
    if len(figures['pixel']) != 4 or worst >= 0.01:
        problems.append(('held_off', f'pixel input held off {100 * worst:.3f} % of cycles, target under 1 %'))

    # Check every layer of every tile against its budget
    lowest = [None] * len(settings.rates)
    highest = [None] * len(settings.rates)
    for band in range(4):
        streams = accept.received(work, band)
        if len(streams) != 1:
            continue
        for index, sizes in layer_sizes(streams[0], len(settings.rates)):
            width = min(tile, settings.width - index % columns * tile)
            height = min(tile, settings.height - index // columns * tile)
            used = []
            for layer, (size, rate) in enumerate(zip(sizes, settings.rates)):
                budget = width * height * rate // 2048
                if size is None:
                    problems.append(('sop_markers', f'band {band} tile {index}: no SOP marker ends layer {layer}'))
                    used.append('none')
                    continue
                share = size / budget
                lowest[layer] = share if lowest[layer] is None else min(lowest[layer], share)
                highest[layer] = share if highest[layer] is None else max(highest[layer], share)
                used.append(f'{size}/{budget}')
                if size > budget:
                    problems.append(('layer_budget', f'band {band} tile {index} layer {layer}: {size} bytes over '
                                                     f'its budget of {budget}'))
            accept.log(f'  band {band} tile {index}, bytes of budget up to each layer: ' + ' '.join(used))
    if None in lowest:
        problems.append(('layers_found', 'a layer was found in no tile'))
    results['budget_use_min_pct'] = [round(100 * share, 2) for share in lowest if share is not None]
    results['budget_use_max_pct'] = [round(100 * share, 2) for share in highest if share is not None]
    for bound in ('min', 'max'):
        shares = ', '.join(f'{share:.2f} %' for share in results[f'budget_use_{bound}_pct'])
        accept.log(f'  budget use per layer, {"lowest" if bound == "min" else "highest"}: {shares}')

    # Time each allocation against the band-tile period. A tile that waits for the one before it
    # is charged only from that tile's message on, because tiles of four bands end together.
    times = sorted((int(at), int(band), int(index), int(cycles), int(runs), int(first), int(held))
                   for band, index, cycles, runs, at, first, held in re.findall(
                       r'ACC alloc band (\d+) tile (\d+) slot \d+ cycles (\d+) sizing (\d+) at (\d+) '
                       r'first_size (\d+) held (\d+)', figures['text']))
    tiles = 4 * columns * -(-settings.height // tile)
    if len(times) != tiles:
        problems.append(('alloc_log', f'{len(times)} allocation times logged, expected {tiles}'))
    previous = 0
    results['tiles'] = []
    for at, band, index, cycles, runs, first, held in times:
        start = max(at - cycles, previous)
        busy = at - start
        previous = at
        results['tiles'].append(dict(band=band, tile=index, latency=cycles, cycles=busy, sizing=runs,
                                     first_search=first - start if first else None, tier2_held=held))
        accept.log(f'  band {band} tile {index}: {busy} allocation cycles against the period of {period:.0f}, '
                   f'{cycles} from its end-of-tile token, {runs} sizing runs, first sizing message after '
                   f'{first - start if first else "none"}, {held} cycles held by tier-2')
    if times:
        busy = [entry['cycles'] for entry in results['tiles']]
        results.update(alloc_latency_max=max(t[3] for t in times), alloc_cycles_min=min(busy),
                       alloc_cycles_max=max(busy), alloc_cycles_mean=round(sum(busy) / len(busy)),
                       sizing_runs_max=max(t[4] for t in times), band_tile_period=round(period))
        over = sum(1 for cycles in busy if cycles > period)
        if over:
            problems.append(('alloc_time', f'{over} of {len(busy)} tiles took longer than the band-tile period of '
                                           f'{period:.0f} cycles, at most {max(busy)}'))

    # Report how far the output trails the inputs
    inputs_end = max((pixel['last'] for pixel in figures['pixel'].values()), default=0)
    output_end = max((cycle for _, _, cycle in figures['tileparts']), default=0)
    results.update(frame_cycles=figures['cycles'], inputs_end=inputs_end, output_end=output_end)
    accept.log(f'  inputs end at cycle {inputs_end}, the last tile-part leaves at cycle {output_end}')
