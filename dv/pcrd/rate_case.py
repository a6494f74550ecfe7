#!/usr/bin/env python3
"""Rate allocation cases: model-coded tiles to retire, and the budget check of the result."""

import argparse
import math
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'model'))

from ij2model import quant  # noqa: E402
from ij2model import ratecontrol  # noqa: E402
from ij2model import t2 as model_t2  # noqa: E402
from ij2model.encoder import Config, encode  # noqa: E402

SOT_SOD_BYTES = 14

CASES = {
    # name: width, height, levels, rates per layer (1/256 bit per sample), progression, sop, eph
    'three_layers': (256, 256, 5, (64, 256, 640), 0, False, False),
    'tight_markers': (300, 200, 3, (16, 96), 2, True, True),
    'last_unlimited': (256, 128, 4, (128, 0), 0, False, True),
    'near_full': (256, 256, 5, (1100, 1300), 0, True, False),
    'starved': (256, 256, 3, (1, 40), 2, True, True),
    'events_held': (1024, 512, 3, (1, 40), 2, True, True),
    'one_level': (256, 256, 1, (30, 60, 90), 0, True, True),
    'two_tiles_flat': (512, 256, 2, (200, 201), 2, False, True),
    'slow_growth': (256, 256, 5, (8, 9, 10, 11), 0, True, True),
    'lost_passes': (256, 256, 4, (200, 0), 0, False, False),
    'lost_hull': (256, 256, 4, (200, 0), 0, False, False),
    'lost_header': (256, 256, 4, (200, 0), 0, False, False),
    'lost_record': (256, 256, 4, (200, 0), 0, False, False),
    'lost_header_write': (256, 256, 4, (200, 0), 0, False, False),
    'lost_beat': (256, 256, 4, (200, 0), 0, False, False),
    'lost_bin': (256, 256, 4, (200, 0), 0, False, False),
    'eight_layers': (256, 256, 5, (20, 40, 80, 120, 180, 260, 340, 410), 0, False, False),
    'realloc': (256, 256, 5, (64, 256, 640), 0, True, False),
    # five layers of one level on a small tile
    'key_steps': (128, 128, 1, (26, 32, 59, 73, 78), 0, False, False),
    'eight_layers_2048': (2048, 2048, 5, (20, 40, 80, 120, 180, 260, 340, 410), 0, False, False),
    # a short edge tile, with four times the blocks per sample of a square tile
    'edge_2048x32': (2048, 32, 5, (20, 40, 80, 120, 180, 260, 340, 410), 0, True, False),
    # cases of the rule review, each with its own check below
    'raised_target_overshoot': (256, 256, 5, (13, 26, 52), 0, True, False),
    'stranded_room': (256, 256, 5, (13,), 0, True, False),
    'slow_growth_reach': (256, 256, 5, (8, 9, 10, 11), 0, True, True),
    'flat_one_run': (512, 256, 2, (200, 201), 2, False, True),
    'equal_keys_forced': (256, 256, 5, (64, 66, 68, 70), 0, False, False),
    'lost_beat_research': (256, 256, 4, (200, 0), 0, False, False),
    'header_estimate_2048': (2048, 2048, 5, (20, 40, 80, 120, 180, 260, 340, 410), 0, False, False),
    'lost_beat_rewrite': (256, 256, 5, (34,), 0, False, False),
    # the measured sizes of tile 0 are biased to reach the rewrite of a fitting run and the fallback
    'refit_after_over': (256, 256, 5, (64, 256, 640), 0, False, False),
    'fallback_after_over': (256, 256, 5, (64, 256, 640), 0, False, False),
    'short_after_over': (256, 256, 5, (2,), 0, False, False),
    'lost_beat_persistent': (128, 128, 5, (3, 18, 33, 46), 0, False, False),
    # hull builder corners: a damaged pass-record queue word, hull events held until they
    # overflow, a first pass of zero length, and hulls of one or two segments
    'lost_queue': (256, 256, 4, (200, 0), 0, False, False),
    'hull_events_held': (256, 256, 4, (200, 0), 0, False, False),
    'zero_length_pass': (256, 256, 4, (200, 0), 0, False, False),
    'few_segments': (256, 256, 4, (64, 0), 0, False, False),
    'hull_events_collide': (256, 256, 4, (200, 0), 0, False, False),
    # one small band from RAMs whose words all fail their check at power-up
    'poisoned_start': (96, 64, 3, (800,), 0, False, False),
}

# CODING.DROP of the cases that code no pass below a bit-plane. With 7, five blocks of
# few_segments have hulls of two segments and the tile keeps 4,458 bytes.
DROP = {'few_segments': 7}

# Bytes added to the size that the unit sees for a layer in a sizing run of tile 0: {run: {layer:
# bytes}}. The first case has run 1 and run 3 over, so run 2 is written again; the second has
# every run over in layer 1, so the fallback keeps layer 0 and empties the layers above. In the
# third, run 1 is 1 byte over as if a header took 3 bytes more than its estimate, and run 2 is
# short, which must not raise the layer back to the correction of run 1. In the fourth, run 2 is
# short in layer 3, so run 3 is searched and is over, and run 2 is written again.
SIZE_BIAS = {'refit_after_over': {1: {0: 600}, 3: {0: 600}},
             'fallback_after_over': {1: {1: 3000}, 2: {1: 6000}, 3: {1: 9000}},
             'short_after_over': {1: {0: 3}, 3: {0: 3}},
             'lost_beat_persistent': {2: {3: -20}}}

# Biased cases whose records are compared with the model's, allocated with the same bias
MODEL_BIAS = ('short_after_over', 'lost_beat_persistent')

# Hull segment beat (block, segment) of tile 0 that cannot be read in any pass. It is the last
# segment of its block, which no layer takes.
LOST_ALWAYS = {'lost_beat_persistent': (4, 15)}

# tile side of the cases that do not use 256
TILE = {'eight_layers_2048': 2048, 'edge_2048x32': 2048, 'header_estimate_2048': 2048}

# Blocks of tile 0 whose first hull segment beat cannot be read in a fill pass whose records are
# sent unmeasured (the latest fitting run written again, or the fallback).
LOST_FINAL = {'lost_beat_research': (5,)}

# Blocks of tile 0 whose first hull segment beat cannot be read in the search of one sizing run
# only: the latest run without a layer over in the model's allocation, or the first run.
LOST_RUN = {'lost_beat_rewrite': (5,)}

# most sizing runs a tile of a case may take
MAX_RUNS = {'header_estimate_2048': 2, 'short_after_over': 2}

# smallest share of a layer's reachable budget that the allocation must use
USAGE = 0.98

# blocks of tile 0 whose pass records cannot be read
LOST = {'lost_passes': (3, 11), 'hull_events_collide': (5,)}

# blocks of tile 0 whose hull area cannot be written
LOST_HULL = {'lost_hull': (5,), 'hull_events_held': (3, 4, 5, 6, 7), 'hull_events_collide': (4,)}

# Blocks of tile 0 whose failed hull write responses are held back until the header of a later
# block with lost pass records is written, so the first response arrives in that cycle.
COLLIDE = {'hull_events_collide': (4, 5)}

# blocks of tile 0 whose hull header cannot be read
LOST_HEADER = {'lost_header': (5,)}
# Blocks of tile 0 whose first layer 0 record write of the allocation fails. The failed beat is
# left holding every pass of the block, as an undefined location may.
LOST_RECORD = {'lost_record': (5,)}
# Blocks of tile 0 whose hull header cannot be written, neither first nor as an empty hull. The
# header is left claiming one segment that holds every pass of the block.
LOST_HEADER_WRITE = {'lost_header_write': (5,)}
# tile 0 blocks that the testbench memory leaves undefined, in the order that they are listed
VOID_ORDER = ('hull', 'header_write', 'record')
# Blocks of tile 0 whose first hull segment beat is damaged in the write queue. The unit writes
# their headers again as empty hulls, so the model allocates the tile with those blocks left out.
LOST_BEAT = {'lost_beat': (5,)}
# Blocks of tile 0 whose first pass record is damaged in the pass-record queue. The builder
# writes an empty hull for them, so the model allocates the tile with those blocks left out.
LOST_QUEUE = {'lost_queue': (5,)}
LOST_TILES = {'lost_passes': (0,), 'lost_hull': (0,), 'lost_header': (0,), 'lost_record': (0,),
              'lost_bin': (0,), 'lost_beat_research': (0,), 'lost_beat_rewrite': (0,),
              'refit_after_over': (0,), 'fallback_after_over': (0,), 'hull_events_held': (0,),
              'hull_events_collide': (0,)}

# Cases whose first histogram of tile 0 holds a word that cannot be corrected, so the walk takes
# it as zero and one PCRD_MERR of detail 10 is logged.
LOST_BIN = ('lost_bin',)

# Cases whose tile 0 is allocated again after its longest block got zero passes. The model
# allocates that tile with the block left out.
REALLOC = ('realloc',)

# Cases whose rate control events are held until every tile is out. A part's own event queue
# keeps four and the unit's merged queue two, so only the first six events of one part are
# kept and the later ones are dropped without holding up their tiles. The hull builder's queue
# counts the failed hull bursts it drops. In the cases of DROP_HELD two bits of the second held
# entry of the unit's queue are then flipped, so that entry is dropped too.
HOLD_EVENTS = ('events_held', 'hull_events_held')
DROP_HELD = ('events_held',)
EVENTS_KEPT = 4 + 2

# Blocks of tile 0 whose first pass is reported with zero length and CRC 0, as if its bytes
# were all dropped by the truncation. The model codes the tile from the same pass records, and
# every hull area of tile 0 is compared with the model's hull.
ZERO_LENGTH = {'zero_length_pass': (5,)}

# cases whose hull areas of tile 0 are compared with the model's hulls
HULL_DUMP = ('zero_length_pass', 'few_segments')

# Upsets in tile 0: one flipped bit in a hull stack word and in a block summary word, and one
# flipped copy in every voter, are corrected. Two flipped bits leave the block at zero passes.
UPSETS = {'three_layers': 1, 'lost_passes': 2}

# how much more distortion than the reference model's own allocation a tile may keep
QUALITY_DB = 0.2


def listed_blocks(name):
    """Blocks of tile 0 that the unit must list, in listing order, and whether the list
    overflows so that slot 0 is voided."""
    kinds = {'hull': LOST_HULL, 'header_write': LOST_HEADER_WRITE, 'record': LOST_RECORD}
    blocks = [k for kind in VOID_ORDER for k in kinds[kind].get(name, ())]
    return blocks[:4], len(blocks) > 4


def empty_size(tile, levels, layer, sop, eph):
    """Tile-part length up to a layer when no block has a pass."""
    return SOT_SOD_BYTES + (layer + 1) * (levels + 1) * (1 + 6 * sop + 2 * eph)


def infeasible(levels, rates, samples, sop, eph):
    """Layers whose budget is below the empty tile-part."""
    return [layer for layer, rate in enumerate(rates)
            if rate and samples * rate // 2048 < empty_size(None, levels, layer, sop, eph)]


def reachable(budgets, levels, sop, eph):
    """Largest size each layer can reach while every later layer still fits empty."""
    empty_layer = (levels + 1) * (1 + 6 * sop + 2 * eph)
    result = []
    for layer, budget in enumerate(budgets):
        later = [b - (m - layer) * empty_layer for m, b in enumerate(budgets)
                 if m >= layer and b is not None]
        result.append(min(later) if budget is not None else None)
    return result


def scene(width, height, seed):
    rng = np.random.default_rng(seed)
    y, x = np.mgrid[0:height, 0:width]
    image = 2048 + 700 * np.sin(x / 19.0) * np.cos(y / 31.0) + 4 * x - 3 * y
    image += rng.normal(0, 60, size=image.shape)
    image[(x // 40 + y // 30) % 4 == 0] += 600
    return np.clip(image, 0, 4095).astype(np.uint16)


def zero_first_pass(name, index, tile):
    """Report the first pass of the listed blocks of tile 0 with zero length."""
    if index != 0:
        return
    for k in ZERO_LENGTH.get(name, ()):
        first = tile.blocks[k].code.passes[0]
        first.length = 0
        first.crc = 0


def coded(name):
    width, height, levels, rates, progression, sop, eph = CASES[name]
    config = Config(width=width, height=height, tile=TILE.get(name, 256), levels=levels,
                    layers=1, progression=progression, sop=sop, eph=eph,
                    drop_planes=DROP.get(name, 0))
    result = encode(scene(width, height, len(name)), config)
    zero_first_pass(name, 0, result.tiles[0])
    return config, result


def prepare(name, out):
    width, height, levels, rates, progression, sop, eph = CASES[name]
    config, result = coded(name)
    with open(os.path.join(out, name + '.txt'), 'w') as text:
        text.write('config %d %d %d %d %d %d %d %s\n' % (
            width, height, levels, len(rates), progression // 2, int(sop), int(eph),
            ' '.join(str(r) for r in list(rates) + [0] * (8 - len(rates)))))
        text.write('tiling %d\n' % (TILE.get(name, 256).bit_length() - 9))
        low = sum(1 for tile in result.tiles
                  if infeasible(levels, rates, tile.width * tile.height, sop, eph))
        lost = LOST.get(name, ())
        first = result.tiles[0].blocks
        # every failed hull block has its header written again as an empty hull, which fails too
        hull_bursts = sum(-(-(len(ratecontrol.block_hull(first[k])) + 1) // 16) + 1
                          for k in LOST_HULL.get(name, ()))
        hull_bursts += 2 * len(LOST_HEADER_WRITE.get(name, ()))
        upsets = upset_blocks(name, result.tiles[0])
        lost_upsets = len(upsets) if UPSETS.get(name) == 2 else 0
        headers = LOST_HEADER.get(name, ())
        if name in REALLOC:
            text.write('realloc %d\n' % realloc_block(result.tiles[0]))
        records = LOST_RECORD.get(name, ())
        beats = LOST_BEAT.get(name, ())
        queued = LOST_QUEUE.get(name, ())
        events = (low + len(lost) + hull_bursts + lost_upsets + len(headers) + len(records) +
                  len(beats) + len(queued) + (name in LOST_BIN))
        if name in HOLD_EVENTS:
            kept = EVENTS_KEPT - (name in DROP_HELD)
            if name in DROP_HELD:
                text.write('drop_held\n')
            text.write('hold_events\n')
            text.write('hull_events_lost %d\n' % max(0, hull_bursts - EVENTS_KEPT))
            events = min(events, kept)
        text.write('events %d\n' % events)
        text.write('hull_bursts %d\n' % hull_bursts)
        if name in HULL_DUMP:
            text.write('hulldump\n')
        if name in COLLIDE:
            text.write('collide %d %d\n' % COLLIDE[name])
        for k in records:
            text.write('recerr %d\n' % k)
        if name in LOST_BIN:
            text.write('binerr\n')
        for run, layers_bias in SIZE_BIAS.get(name, {}).items():
            for layer, bias in layers_bias.items():
                text.write('bias %d %d %d\n' % (run, layer, bias))
        for k in LOST_RUN.get(name, ()):
            text.write('runerr %d %d\n' % (k, fitting_run(name)))
        for k in LOST_FINAL.get(name, ()):
            text.write('finalerr %d\n' % k)
        if name in LOST_ALWAYS:
            text.write('alwayserr %d %d\n' % LOST_ALWAYS[name])
        for tile in result.tiles:
            text.write('tile %d %d %d %d\n' % (tile.index, tile.tx, tile.ty, len(tile.blocks)))
            if tile.index == 0:
                for k in lost:
                    text.write('rerr %d %d\n' % (k, len(tile.blocks[k].code.passes)))
                for k in LOST_HULL.get(name, ()):
                    text.write('herr %d\n' % k)
                for k in LOST_HEADER_WRITE.get(name, ()):
                    text.write('hdrwerr %d\n' % k)
                for k in headers:
                    block = tile.blocks[k]
                    text.write('hdrerr %d %d %d\n' % (k, block.res, block.orient))
                for k in beats:
                    block = tile.blocks[k]
                    text.write('beaterr %d %d %d\n' % (k, block.res, block.orient))
                for k in queued:
                    block = tile.blocks[k]
                    text.write('queueerr %d %d %d\n' % (k, block.res, block.orient))
                if upsets:
                    stack, summary = upsets
                    text.write('upset %d %d %d %d %d\n' % (UPSETS[name], stack.k, stack.res,
                                                           stack.orient, summary.k))
            for block in tile.blocks:
                code = block.code
                text.write('blk %d %d %d %d %d %d %d %08x\n' % (
                    block.k, block.res, block.orient, block.mb, code.zbp, len(code.passes),
                    code.length, code.crc))
                for entry in code.passes:
                    text.write('pass %d %d %08x\n' % (entry.length, entry.distortion, entry.crc))
    print('rate_case: %s, %dx%d, %d tiles, rates %s' % (name, width, height,
                                                       len(result.tiles), rates))


def fitting_run(name):
    """The latest sizing run of tile 0 without a layer over its reachable size in the model."""
    width, height, levels, rates, progression, sop, eph = CASES[name]
    trace = model_allocation(name).tiles[0].rate
    budgets = [b for b in trace.budgets]
    reach = ratecontrol.reachable_sizes(budgets, (levels + 1) * (1 + 6 * sop + 2 * eph))
    fitting = [n + 1 for n, sizes in enumerate(trace.runs)
               if all(size <= limit for size, limit in zip(sizes, reach))]
    return fitting[-1] if fitting else 1


def realloc_block(tile):
    """The block of a tile with the longest codeword, the one given zero passes."""
    return max(tile.blocks, key=lambda b: (b.code.length, -b.k)).k


def upset_blocks(name, tile):
    """Blocks of tile 0 whose hull stack and summary words take the upsets of a case."""
    if name not in UPSETS:
        return ()
    taken = set(LOST.get(name, ()) + LOST_HULL.get(name, ()))
    # word 1 of the stack holds the first hull vertex below the top two, so the hull needs three
    deep = [b for b in tile.blocks if b.k not in taken and len(ratecontrol.block_hull(b)) >= 3]
    stack = deep[0]
    summary = [b for b in deep if b.k != stack.k][0]
    return stack, summary


def reduction(tile, counts_of, layer):
    """Weighted distortion removed by an allocation up to a layer."""
    total = 0.0
    for block in tile.blocks:
        weight = quant.synthesis_norm('53', block.level, block.orient) ** 2
        for entry in block.code.passes[:counts_of(block.k)[layer]]:
            total += entry.distortion * 4.0 ** entry.plane / 8192.0 * weight
    return total


def model_allocation(name):
    """The reference model's own allocation of the case at the same budgets."""
    width, height, levels, rates, progression, sop, eph = CASES[name]
    zero = {(0, k) for k in LOST_BEAT.get(name, ()) + LOST_QUEUE.get(name, ()) +
            LOST_HEADER_WRITE.get(name, ())}
    if name in REALLOC:
        _, result = coded(name)
        zero = {(0, realloc_block(result.tiles[0]))}
    config = Config(width=width, height=height, tile=TILE.get(name, 256), levels=levels,
                    layers=len(rates), progression=progression, sop=sop, eph=eph,
                    rates=list(rates), zero_blocks=zero, drop_planes=DROP.get(name, 0))
    if name in MODEL_BIAS:
        config.allocation_of = biased_allocation(SIZE_BIAS[name], config, LOST_ALWAYS.get(name))
    if name in ZERO_LENGTH:
        def allocation_of(index, tile):
            zero_first_pass(name, index, tile)
            return ratecontrol.allocate(tile, config, tile.zero_blocks)
        config.allocation_of = allocation_of
    return encode(scene(width, height, len(name)), config)


def biased_allocation(bias, config, lost=None):
    """Model allocation whose sizing runs of tile 0 see the sizes that the testbench biases,
    with one hull beat of tile 0 unreadable in every search and rewrite when lost is given."""

    def allocation_of(index, tile):
        extra = bias if index == 0 else {}
        beats = {number: {lost} for number in range(1, 6)} if lost and index == 0 else None

        class Biased(ratecontrol.Allocator):
            def measure(self):
                sizes = super().measure()
                added = extra.get(self.trace.measurements, {})
                sizes = [size + added.get(layer, 0) for layer, size in enumerate(sizes)]
                self.trace.runs[-1] = sizes
                return sizes

        allocator = Biased(tile, config, tile.zero_blocks, beats)
        rows = allocator.run()
        tile.rate = allocator.trace
        return rows

    return allocation_of


def known_issues(kind):
    """Cases whose shortfall of one kind (quality, usage, match or review) is listed as a known
    issue, each with the checks that its entry names, from lines "kind case[, check ...]: reason"."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'KNOWN_ISSUES')
    cases = {}
    if os.path.exists(path):
        for line in open(path):
            fields = line.split(':', 1)[0].replace(',', ' ').split()
            if len(fields) >= 2 and fields[0] == kind:
                cases[fields[1]] = set(fields[2:])
    return cases


def segments_taken(block, passes):
    """Hull segments of a block that a record of so many passes holds."""
    hull = ratecontrol.block_hull(block)
    return next((i + 1 for i, segment in enumerate(hull) if segment.passes == passes), 0), hull


def review(name, tile, cumulative, sizes, budgets, reach, tile_runs, final_lost, check_one):
    """The checks of the rule review cases, on the final records and the dumped sizing runs."""
    known = known_issues('review').get(name, set())

    # Excuse only a named check that the case's entry lists
    def verdict(ok, text, check=None):
        if not ok and check in known:
            print('rate_case: known issue, %s: %s (dv/pcrd/KNOWN_ISSUES)' % (check, text))
        else:
            check_one(ok, text)

    levels, sop, eph = CASES[name][2], CASES[name][5], CASES[name][6]
    empty_layer = (levels + 1) * (1 + 6 * sop + 2 * eph)
    budgeted = [layer for layer, budget in enumerate(budgets) if budget is not None]
    judged = [layer for layer in budgeted
              if reach[layer] >= SOT_SOD_BYTES + (layer + 1) * empty_layer]
    for index, run in enumerate(tile_runs):
        print('rate_case: %s tile %d sizing run %d: size, key, target, estimate, room left %s' % (
            name, tile.index, index + 1, ' '.join('%d/%d/%d/%d/%d' % (
                r['size'], r['key'], r['target'], r['written'], r['room']) for r in run)))
    limit = MAX_RUNS.get(name, 3)
    verdict(len(tile_runs) <= limit, 'tile %d took %d sizing runs, more than %d' % (
        tile.index, len(tile_runs), limit))

    # After a third run over, the latest fitting run is sent again, or the fallback keeps the
    # layers below j' of the third run and adds nothing from there up.
    bias = SIZE_BIAS.get(name, {}) if tile.index == 0 else {}
    seen = [[run[l]['size'] for l in range(len(run))] for run in tile_runs]
    real = [[size - bias.get(n + 1, {}).get(l, 0) for l, size in enumerate(run)]
            for n, run in enumerate(seen)]
    over_in = [[l for l in judged if run[l] > reach[l]] for run in seen]
    if len(seen) == 3 and over_in[2] and not (name in LOST_RUN and tile.index == 0):
        fitting = [n for n in range(2) if not over_in[n]]
        if fitting:
            expected = real[fitting[-1]]
            print('rate_case: %s tile %d writes run %d again' % (name, tile.index,
                                                                fitting[-1] + 1))
        else:
            lowest = over_in[2][0]
            kept = max([0] + [m for m in range(1, lowest + 1)
                              if m - 1 in judged and seen[2][m - 1] <= reach[m - 1]])
            base = real[2][kept - 1] if kept else SOT_SOD_BYTES
            expected = [real[2][l] if l < kept else base + (l - kept + 1) * empty_layer
                        for l in budgeted]
            print('rate_case: %s tile %d falls back from layer %d' % (name, tile.index, kept))
        verdict(all(sizes[l] == expected[l] for l in budgeted),
                'tile %d sends %s unmeasured, expected %s' % (
                    tile.index, [sizes[l] for l in budgeted], expected))

    if name == 'raised_target_overshoot':
        for before, after in zip(tile_runs, tile_runs[1:]):
            if not any(before[l]['size'] > reach[l] for l in judged):
                verdict(all(after[l]['size'] <= budgets[l] for l in budgeted),
                        'tile %d: a run after one with only short layers is over its budget' %
                        tile.index)
    elif name == 'stranded_room' and tile_runs:
        left, bound = tile_runs[-1][0]['room'], tile_runs[-1][0]['bound']
        config = coded(name)[0]
        costs = []
        for block in tile.blocks:
            count, hull = segments_taken(block, cumulative[block.k][0])
            bins = ratecontrol.prefix_bins(ratecontrol.block_hull(block, config))
            if count < len(hull) and block.k not in tile.zero_blocks and bins[count] >= bound:
                costs.append(hull[count].length_step + (3 if count == 0 else 0))
        verdict(sizes[0] >= USAGE * reach[0] or all(left < cost for cost in costs),
                'tile %d layer 0 uses %d of %d bytes and leaves %d bytes of room that a next '
                'segment fits' % (tile.index, sizes[0], reach[0], left))
    elif name == 'slow_growth_reach':
        for layer in budgeted[:-1]:
            verdict(sizes[layer] <= reach[layer], 'tile %d layer %d ends at %d, above %d' % (
                tile.index, layer, sizes[layer], reach[layer]))
        # a fallback after three runs keeps every layer below the lowest over one
        last = tile_runs[-1] if len(tile_runs) == 3 else None
        over = [layer for layer in judged if last and last[layer]['size'] > reach[layer]]
        if over and not any(all(run[l]['size'] <= reach[l] for l in judged)
                            for run in tile_runs[:2]):
            verdict(all(sizes[layer] == last[layer]['size'] for layer in range(over[0])),
                    'tile %d: the fallback does not keep the layers below layer %d' % (
                        tile.index, over[0]))
    elif name == 'flat_one_run':
        every = all(segments_taken(b, cumulative[b.k][layer])[0] ==
                    len(ratecontrol.block_hull(b)) for b in tile.blocks for layer in budgeted)
        verdict(not every or len(tile_runs) == 1, 'tile %d takes every segment after %d sizing '
                'runs' % (tile.index, len(tile_runs)))
    elif name == 'equal_keys_forced' and tile_runs:
        first = tile_runs[0]
        for layer in budgeted[1:]:
            if first[layer]['key'] == first[layer - 1]['key']:
                verdict(first[layer]['size'] <= budgets[layer], 'tile %d layer %d with the key '
                        'of the layer below is over its budget in the first run' % (
                            tile.index, layer))
    elif name == 'lost_beat_rewrite' and tile.index == 0:
        # The damaged run is written again only after a third run over its reachable size.
        third_over = len(tile_runs) == 3 and any(tile_runs[2][l]['size'] > reach[l] for l in judged)
        verdict(third_over, 'tile 0 was sent without writing the damaged run again', 'rewrite')
        if third_over:
            verdict(all(cumulative[b.k][layer] == 0 for b in tile.blocks for layer in budgeted),
                    'tile 0 writes again a run that lost a beat')
        verdict(all(sizes[layer] <= budgets[layer] for layer in budgeted),
                'tile 0 is over its budget')
    elif name == 'lost_beat_persistent' and tile.index == 0:
        # Every search lost the same beat, so the rewrite of run 2 after a third run over must
        # give the records of run 2, which the sizes check above compares.
        third_over = len(tile_runs) == 3 and any(tile_runs[2][l]['size'] > reach[l] for l in judged)
        verdict(third_over, 'tile 0 was sent without writing a run again')
        verdict(any(cumulative[b.k][layer] for b in tile.blocks for layer in budgeted),
                'tile 0 is sent with every budgeted layer empty')
    elif name == 'lost_beat_research' and tile.index == 0:
        verdict(bool(final_lost), 'tile 0 was sent without a fill pass of unmeasured records, so '
                'the damaged beat was never read', 'fill_pass')
        if final_lost:
            verdict(all(cumulative[b.k][layer] == 0 for b in tile.blocks for layer in budgeted),
                    'tile 0 sends records that rest on an unreadable beat')
    elif name == 'header_estimate_2048' and tile_runs:
        print('rate_case: %s tile %d first run size less estimate per layer: %s' % (
            name, tile.index, ' '.join(str(r['size'] - r['written']) for r in tile_runs[0])))


def check_hulls(tile, hulls, config, verdict):
    """Hull areas of a tile as the unit wrote them against the model's hulls."""
    for block in tile.blocks:
        code = block.code
        expected = [(len(ratecontrol.block_hull(block)), len(code.passes), code.length, code.crc)]
        expected += [(s.length, s.crc, s.passes, s.weighted, s.length_step)
                     for s in ratecontrol.block_hull(block, config)]
        written = hulls.get(block.k, [])
        verdict(written == expected, 'tile 0 block %d hull area %s, expected %s' % (
            block.k, written, expected))
    print('rate_case: %d hull areas of tile %d compared with the model' % (
        len(tile.blocks), tile.index))


def check(name, out):
    """Every layer fits its budget, and every record matches the block's passes."""
    width, height, levels, rates, progression, sop, eph = CASES[name]
    config, result = coded(name)
    layers = len(rates)
    allocation = {}
    runs = {}
    final_lost = set()
    hulls = {}
    entries = []
    voided = set()
    with open(os.path.join(out, name + '.alloc')) as dump:
        for line in dump:
            fields = line.split()
            if fields[0] in ('hull', 'seg'):
                hulls.setdefault(int(fields[1]), []).append(tuple(int(f, 16) for f in fields[2:]))
            elif fields[0] == 'run':
                tile_runs = runs.setdefault(int(fields[1]), [])
                layer = int(fields[2])
                if layer == 0:
                    tile_runs.append([])
                tile_runs[-1].append(dict(zip(('size', 'key', 'target', 'written', 'room', 'bound'),
                                              (int(f) for f in fields[3:9]))))
            elif fields[0] == 'void':
                entries.append((int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4])))
            elif fields[0] == 'voided':
                voided.add(int(fields[1]))
            elif fields[0] in ('lostfinal', 'lostrun'):
                final_lost.add(int(fields[1]))
            elif fields[0] == 'tile':
                current = allocation.setdefault(int(fields[1]), {})
            elif fields[0] == 'rec':
                k, layer, passes, length, crc = (int(fields[1]), int(fields[2]),
                                                 int(fields[3]), int(fields[4]),
                                                 int(fields[5], 16))
                current.setdefault(k, [None] * layers)[layer] = (passes, length, crc)
    passed = failed = 0

    def verdict(ok, text):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print('rate_case: FAIL %s' % text)

    # The list holds the blocks whose header or records the memory left undefined, with their
    # allocation words kept, and a fifth such block voids the slot.
    listed, overflow = listed_blocks(name)
    verdict(sorted(entries) == sorted((0, k, 0, 0) for k in listed),
            'void list entries %s, expected blocks %s of slot 0 with their allocation words' % (
                entries, listed))
    verdict(voided == ({0} if overflow else set()),
            'voided slots %s, expected %s' % (sorted(voided), [0] if overflow else []))
    lost = (LOST.get(name, ()) + LOST_HULL.get(name, ()) + LOST_HEADER.get(name, ()) +
            LOST_BEAT.get(name, ()) + LOST_QUEUE.get(name, ()) + LOST_HEADER_WRITE.get(name, ()))
    if overflow:
        lost = tuple(b.k for b in result.tiles[0].blocks)
    if UPSETS.get(name) == 2:
        lost += tuple(b.k for b in upset_blocks(name, result.tiles[0]))
    if name in REALLOC:
        lost += (realloc_block(result.tiles[0]),)
    if name in HULL_DUMP:
        check_hulls(result.tiles[0], hulls, coded(name)[0], verdict)
    reference = model_allocation(name)
    known = known_issues('quality')
    known_usage = known_issues('usage')
    known_match = known_issues('match')
    for tile in result.tiles:
        records = allocation.get(tile.index, {})
        if tile.index == 0:
            for k in lost:
                verdict(all(r is not None and r[0] == 0 for r in records.get(k, [None])),
                        'tile 0 block %d with lost pass records or hull has passes' % k)
                tile.zero_blocks.add(k)
                for layer in range(layers):
                    records.get(k, [None] * layers)[layer] = (0, 0, 0)

            # Tier-2 takes a block listed for its layer records with zero passes, whatever the
            # records hold.
            for k in LOST_RECORD.get(name, ()):
                tile.zero_blocks.add(k)
                records[k] = [(0, 0, 0)] * layers
        verdict(len(records) == len(tile.blocks), 'tile %d has %d of %d blocks' % (
            tile.index, len(records), len(tile.blocks)))
        cumulative = {}
        for block in tile.blocks:
            layer_records = records.get(block.k, [None] * layers)
            counts = []
            for layer in range(layers):
                record = layer_records[layer]
                if record is None:
                    verdict(False, 'tile %d block %d layer %d has no record' % (
                        tile.index, block.k, layer))
                    counts.append(0)
                    continue
                passes, length, crc = record
                code = block.code
                ok = passes <= len(code.passes)
                if ok and passes:
                    ok = (length == code.passes[passes - 1].length and
                          crc == zlib.crc32(code.codeword[:length]))
                elif ok:
                    ok = length == 0 and crc == 0
                verdict(ok, 'tile %d block %d layer %d record %s' % (
                    tile.index, block.k, layer, record))
                counts.append(passes)
            verdict(all(a <= b for a, b in zip(counts, counts[1:])),
                    'tile %d block %d layers not nested: %s' % (tile.index, block.k, counts))
            cumulative[block.k] = counts
        packets = model_t2.tile_packets(tile.blocks, tile.grids, levels, cumulative, layers,
                                        progression, 0, sop, eph)
        samples = tile.width * tile.height
        usage = []
        starved = infeasible(levels, rates, samples, sop, eph)
        budgets = [samples * rate // 2048 if rate else None for rate in rates]
        if 0 in rates:
            budgets = budgets[:rates.index(0)] + [None] * (len(rates) - rates.index(0))
        reach = reachable(budgets, levels, sop, eph)
        for layer, rate in enumerate(rates):
            size = SOT_SOD_BYTES + sum(len(p.data) for p in packets if p.layer <= layer)
            if starved and layer <= max(starved):
                # below the empty tile-part: the layer is sent empty and logged
                verdict(all(cumulative[b.k][layer] == 0 for b in tile.blocks),
                        'tile %d layer %d below its empty size has passes' % (tile.index, layer))
                usage.append('%d/%d empty' % (size, samples * rate // 2048))
            elif rate:
                budget = samples * rate // 2048
                verdict(size <= budget, 'tile %d layer %d: %d bytes over budget %d' % (
                    tile.index, layer, size, budget))
                usage.append('%d/%d' % (size, budget))
                if reach[layer] < budget:
                    usage[-1] += ' (%d reachable)' % reach[layer]
                short = size < USAGE * reach[layer]
                if short and tile.index == 0 and name in SIZE_BIAS:
                    print('rate_case: tile 0 layer %d uses %.1f %% of the %d bytes it can reach '
                          'after biased sizing runs' % (layer, 100.0 * size / reach[layer],
                                                         reach[layer]))
                elif short and tile.index == 0 and overflow:
                    print('rate_case: tile 0 layer %d is empty, because its slot is voided' % layer)
                elif short and name in known_usage:
                    print('rate_case: known issue, tile %d layer %d uses %.1f %% of the %d bytes '
                          'it can reach (dv/pcrd/KNOWN_ISSUES)' % (
                              tile.index, layer, 100.0 * size / reach[layer], reach[layer]))
                else:
                    verdict(not short, 'tile %d layer %d uses %d of the %d bytes it can reach' % (
                        tile.index, layer, size, reach[layer]))
            else:
                every = all(cumulative[b.k][layer] == len(b.code.passes) for b in tile.blocks
                            if b.k not in tile.zero_blocks)
                verdict(every, 'tile %d layer %d of rate 0 lacks passes' % (tile.index, layer))
                usage.append('%d/all' % size)
        print('rate_case: %s tile %d layers %s' % (name, tile.index, ' '.join(usage)))
        sizes = [SOT_SOD_BYTES + sum(len(p.data) for p in packets if p.layer <= layer)
                 for layer in range(layers)]
        review(name, tile, cumulative, sizes, budgets, reach, runs.get(tile.index, []),
               final_lost, verdict)

        # The last sizing run measures what tier-2 emits, so it must equal the model's tier-2
        # with every listed block empty.
        if tile.index == 0 and (listed or overflow) and runs.get(0):
            measured = [run['size'] for run in runs[0][-1]]
            expected = [sizes[layer] for layer, rate in enumerate(rates) if rate]
            verdict(measured[:len(expected)] == expected,
                    'tile 0 last sizing run measured %s, the model\'s tier-2 gives %s with blocks '
                    '%s empty' % (measured, expected, 'all' if overflow else listed))

        # the records equal the model's allocation under the same rules
        if tile.index not in LOST_TILES.get(name, ()):
            model_tile = reference.tiles[tile.index]
            differ = [b.k for b in tile.blocks
                      if b.k not in tile.zero_blocks
                      and list(cumulative[b.k]) != list(model_tile.allocation[b.k])]
            if differ and name in known_match:
                print('rate_case: known issue, tile %d: %d blocks differ from the model, first '
                      'block %d: %s against %s (dv/pcrd/KNOWN_ISSUES)' % (
                          tile.index, len(differ), differ[0], cumulative[differ[0]],
                          list(model_tile.allocation[differ[0]])))
            else:
                verdict(not differ, 'tile %d: %d blocks differ from the model%s' % (
                    tile.index, len(differ), ', first block %d: %s against %s' % (
                        differ[0], cumulative[differ[0]],
                        list(model_tile.allocation[differ[0]])) if differ else ''))

        # the allocation removes nearly as much distortion as the model's own
        lossy = [layer for layer, rate in enumerate(rates) if rate] or [0]
        last = lossy[-1]
        if not starved and tile.index not in LOST_TILES.get(name, ()):
            model_tile = reference.tiles[tile.index]
            every = reduction(tile, lambda k: [len(tile.blocks[k].code.passes)] * layers, last)
            ours = every - reduction(tile, lambda k: cumulative[k], last)
            theirs = every - reduction(model_tile, lambda k: model_tile.allocation[k], last)
            loss = 10 * math.log10(ours / theirs) if theirs > 0 and ours > 0 else 0.0
            if loss > QUALITY_DB and name in known:
                print('rate_case: known issue, tile %d leaves %.3f dB more distortion than the '
                      'model (dv/pcrd/KNOWN_ISSUES)' % (tile.index, loss))
            else:
                verdict(loss <= QUALITY_DB, 'tile %d leaves %.3f dB more distortion than the '
                        'model' % (tile.index, loss))
            print('rate_case: %s tile %d distortion %.3f dB above the model\'s' % (
                name, tile.index, loss))
    print('%d passed, %d failed' % (passed, failed))
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('command', choices=('prepare', 'check'))
    parser.add_argument('--case', choices=sorted(CASES), required=True)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if args.command == 'prepare':
        prepare(args.case, args.out)
        return 0
    return 1 if check(args.case, args.out) else 0


if __name__ == '__main__':
    sys.exit(main())
