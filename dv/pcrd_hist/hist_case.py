#!/usr/bin/env python3
"""Segment streams and walks for the prefix bin and histogram testbenches, with expected results."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'model'))

from ij2model.ratecontrol import floating, threshold  # noqa: E402

BINS = 1024
LAYERS = 8
LARGEST = 255 << 16 | 0xFFFF
DLEN_MAX = (1 << 20) - 1
TGT_W = 36
TGT_MIN = -(1 << (TGT_W - 1))
TGT_MAX = (1 << (TGT_W - 1)) - 1
HEADER_BYTES = 14


# ---------------------------------------------------------------- bins

def passes(weighted, dlen, key):
    """Segment passes key K < 1024, written with the 19-bit threshold of the coding rules."""
    return weighted >= threshold(key << 9, dlen)


def passes_direct(weighted, dlen, key):
    """The same test in the form of the new rules, for a cross-check of the two forms."""
    return weighted >= floating((1 << 13) * (4 + key % 4) * dlen, key // 4)


def exponent_limit(weighted, dlen, residue):
    """Largest exponent e with key 4e + f passed, -1 for none (passing is monotone in e)."""
    if not passes(weighted, dlen, residue):
        return -1
    low, high = 0, BINS // 4 - 1
    while low < high:
        middle = (low + high + 1) // 2
        if passes(weighted, dlen, 4 * middle + residue):
            low = middle
        else:
            high = middle - 1
    return low


def own_bin(weighted, dlen, bad=False):
    """Largest key below 1024 that the segment passes, -1 for none, as the max over f of 4 e_f + f."""
    if bad:
        return -1
    keys = [4 * limit + residue for residue in range(4)
            for limit in [exponent_limit(weighted, dlen, residue)] if limit >= 0]
    return max(keys, default=-1)


def own_bin_scan(weighted, dlen):
    """Every key tried from the top, for a subset of the stream."""
    for key in range(BINS - 1, -1, -1):
        if passes_direct(weighted, dlen, key):
            return key
    return -1


def prefix_bins(segments):
    """Own and prefix bins of a stream of (first, bad, weighted, dlen)."""
    result = []
    prefix = None
    for first, bad, weighted, dlen in segments:
        raw = own_bin(weighted, dlen, bad)
        prefix = raw if first or prefix is None else min(prefix, raw)
        result.append((raw, prefix))
    return result


def weighted_near(dlen, key, rng):
    """A weighted step at, just below or near the threshold of a key."""
    edge = threshold(key << 9, dlen)
    pick = rng.randrange(4)
    if pick == 0:
        return edge
    if pick == 1:
        return max(edge - 1, 0)
    if pick == 2:
        return min(edge + 1, LARGEST)
    return min(max(edge + rng.randint(-3, 3) * 65536, 0), LARGEST)


def random_dlen(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return rng.choice([0, 1, 2, 3, DLEN_MAX, DLEN_MAX - 1, 1 << 19, (1 << 15) - 1, 1 << 15])
    if kind == 1:
        return rng.randint(1, 255)
    return rng.getrandbits(rng.randint(1, 20))


def random_weighted(dlen, rng):
    kind = rng.randrange(8)
    if kind == 0:
        return rng.choice([0, LARGEST, LARGEST - 1, 0x010000, 0x00FFFF, 0x018000, 0x01FFFF,
                           0x020000, 0xFE0000, 0xFEFFFF, 0xFF0000, 0xFF8000])
    if kind == 1:
        exponent = rng.choice([0, 1, 2, 3, 253, 254, 255])
        return exponent << 16 | rng.getrandbits(16)
    if kind in (2, 3, 4):
        return weighted_near(dlen, rng.randrange(BINS), rng)
    return rng.getrandbits(24)


def clip_corners():
    """Small lengths against weighted steps at exponents 0 to 2, where F clips to {1, m}."""
    segments = []
    for dlen in (1, 2, 3, 5, 6, 7, 9, 11, 13):
        for exponent in (0, 1, 2):
            for mantissa in range(0, 0x10000, 0x1000):
                for offset in (0, 0x800, 0xFFF):
                    segments.append((True, False, exponent << 16 | (mantissa + offset), dlen))
    return segments


def bin_stream(rng, count):
    """Blocks of random length, some long runs, bad beats and every corner of F."""
    segments = clip_corners()
    while len(segments) < count:
        length = rng.choice([1, 1, 2, 3, 5, 8, 20, rng.randint(1, 64)])
        for index in range(length):
            dlen = random_dlen(rng)
            weighted = random_weighted(dlen, rng)
            bad = rng.random() < 0.03
            segments.append((index == 0, bad, weighted, dlen))
    return segments[:count]


def write_bin_case(path, rng, count, scan_every):
    segments = bin_stream(rng, count)
    bins = prefix_bins(segments)
    checked = 0
    corners = len(clip_corners())
    for position in [*range(corners), *range(corners, count, scan_every)]:
        first, bad, weighted, dlen = segments[position]
        if not bad and own_bin_scan(weighted, dlen) != bins[position][0]:
            raise SystemExit(f'hist_case: key scan and search disagree at segment {position}')
        checked += 1
    with open(path, 'w') as out:
        out.write(f'{count}\n')
        for (first, bad, weighted, dlen), (raw, prefix) in zip(segments, bins):
            out.write(f'{int(first)} {int(bad)} {weighted:06x} {dlen:05x} '
                      f'{raw & 0x7FF:03x} {prefix & 0x7FF:03x}\n')
    spread = len({raw for raw, _ in bins})
    print(f'hist_case: {count} segments, {spread} distinct own bins, {checked} checked by a full scan')


# ---------------------------------------------------------------- histogram and walk

def histogram(adds):
    """Length and block sums per bin from (bin, first, dlen) adds; bin -1 adds nothing."""
    lengths = [0] * BINS
    blocks = [0] * BINS
    for bin_index, first, dlen in adds:
        if bin_index < 0:
            continue
        lengths[bin_index] += dlen
        blocks[bin_index] += int(first)
    return lengths, blocks


def walk(lengths, blocks, last, packets, targets):
    """Keys, rooms and estimates of layers 0..last, straight from the estimate E_l(K)."""
    length_sum = [0] * (BINS + 1)
    block_sum = [0] * (BINS + 1)
    for key in range(BINS - 1, -1, -1):
        length_sum[key] = length_sum[key + 1] + lengths[key]
        block_sum[key] = block_sum[key + 1] + blocks[key]

    keys, rooms, estimates = [], [], []
    upper = BINS
    included = 0
    for layer in range(last + 1):
        def estimate(key):
            return (HEADER_BYTES + (layer + 1) * packets + length_sum[key] + 3 * block_sum[key] +
                    2 * included)
        key = upper
        for candidate in range(upper + 1):
            if estimate(candidate) <= targets[layer]:
                key = candidate
                break
        keys.append(key)
        estimates.append(estimate(key))
        rooms.append(max(0, targets[layer] - estimate(key)))
        included += block_sum[key]
        upper = key
    return keys, rooms, estimates


def random_adds(rng, style):
    """A histogram pass as (bin, first, dlen) in stream order; prefix bins never grow in a block."""
    adds = []
    blocks = {'empty': 0, 'small': rng.randint(1, 8), 'one_bin': rng.randint(20, 60),
              'wide': rng.randint(50, 300)}.get(style, rng.randint(10, 200))
    for _ in range(blocks):
        length = rng.choice([1, 2, 4, 9, rng.randint(1, 40)])
        if style == 'one_bin':
            fixed = rng.choice([0, 1, 511, 1022, 1023])
        top = rng.choice([1023, rng.randrange(BINS), rng.randrange(BINS)])
        current = top
        for index in range(length):
            if style == 'one_bin':
                current = fixed
            elif rng.random() < 0.5:
                current = current - rng.choice([0, 0, 1, 2, rng.randint(1, 200)])
            if current < 0 or rng.random() < 0.02:
                current = -1
            dlen = rng.choice([0, 1, DLEN_MAX, rng.getrandbits(rng.randint(1, 20))])
            adds.append((current, index == 0, dlen))
    return adds


def paired_adds(rng):
    """Wide adds with one-segment blocks added in pairs to a bin that no other add uses, and
    one add of every pair."""
    adds = random_adds(rng, 'wide')
    used = {bin_index for bin_index, _, _ in adds}
    free = [key for key in range(BINS) if key not in used]
    if not free:
        raise SystemExit('hist_case: no free bin for the paired adds')
    upset_bin = rng.choice(free)
    starts = [index for index, (_, first, _) in enumerate(adds) if first] + [len(adds)]
    halves = []
    for start in sorted(rng.sample(starts, 3), reverse=True):
        dlen = rng.randint(1, DLEN_MAX)
        adds[start:start] = [(upset_bin, True, dlen)] * 2
        halves.append((upset_bin, True, dlen))
    return adds, upset_bin, halves


def surviving_histogram(adds, lost):
    """Histogram of the adds less the lost ones."""
    lengths, blocks = histogram(adds)
    for bin_index, first, dlen in lost:
        lengths[bin_index] -= dlen
        blocks[bin_index] -= int(first)
    return lengths, blocks


def estimate_bounds(lengths, blocks, packets, layer):
    total = HEADER_BYTES + (layer + 1) * packets
    return total, total + sum(lengths) + 3 * sum(blocks)


def random_targets(rng, lengths, blocks, packets, style):
    """Targets around the estimates, with targets below E(1024), above the tile and forced empty."""
    targets = []
    for layer in range(LAYERS):
        low, high = estimate_bounds(lengths, blocks, packets, layer)
        pick = rng.randrange(10) if style == 'random' else -1
        if style == 'below' or pick == 0:
            value = low - rng.randint(1, 50)
        elif style == 'above' or pick == 1:
            value = high + 2 * LAYERS * sum(blocks) + rng.randint(0, 1 << 20)
        elif pick == 2:
            value = TGT_MIN
        elif pick == 3:
            value = rng.choice([TGT_MAX, -1, 0, low, low - 1])
        else:
            value = rng.randint(low, high + 2 * LAYERS * sum(blocks))
        targets.append(max(TGT_MIN, min(TGT_MAX, value)))
    if style == 'random' and rng.random() < 0.7:
        targets[:8] = sorted(targets)
    return targets


def same_bin_targets(rng, lengths, blocks, packets):
    """Targets that stop every layer just above one bin that costs something."""
    costly = [key for key in range(BINS) if lengths[key] + 3 * blocks[key] > 0]
    stop = rng.choice(costly) + 1 if costly else BINS
    return stop_targets(rng, lengths, blocks, packets, stop, bool(costly))


def stop_targets(rng, lengths, blocks, packets, stop, costly=True):
    """Targets that take every bin from key stop up and stop short of the next costly bin below."""
    length_above = sum(lengths[stop:])
    blocks_above = sum(blocks[stop:])
    below = [key for key in range(stop - 1, -1, -1) if lengths[key] + 3 * blocks[key] > 0]
    slack = lengths[below[0]] + 3 * blocks[below[0]] - 1 if below and costly else 0
    targets = []
    included = 0
    for layer in range(LAYERS):
        value = HEADER_BYTES + (layer + 1) * packets + length_above + 3 * blocks_above + 2 * included
        targets.append(value + rng.randint(0, max(slack, 0)))
        included += blocks_above
    return targets


def write_pass(out, adds, last, packets, targets, flags, upset_bin=-1, lost=()):
    lengths, blocks = surviving_histogram(adds, lost)
    if 'unc' in flags:
        lengths[upset_bin] = 0
        blocks[upset_bin] = 0
    keys, rooms, estimates = walk(lengths, blocks, last, packets, targets)
    out.write(f'pass {len(adds)} {last} {packets} {" ".join(flags) or "plain"} {upset_bin}\n')
    for bin_index, first, dlen in adds:
        out.write(f'{bin_index & 0x7FF:03x} {int(first)} {dlen:05x}\n')
    out.write('targets ' + ' '.join(f'{target & ((1 << TGT_W) - 1):09x}' for target in targets) + '\n')
    out.write('expect')
    for layer in range(LAYERS):
        if layer <= last:
            out.write(f' {keys[layer]:03x} {rooms[layer]:09x} {estimates[layer]:09x}')
        else:
            out.write(f' {BINS:03x} {0:09x} {0:09x}')
    out.write('\n')
    return keys


def write_hist_case(path, rng, passes_count):
    styles = []
    # corner passes first, then random ones
    for last in range(LAYERS):
        styles.append(('random', last, ()))
    styles += [('empty', 7, ()), ('one_bin', 7, ()), ('one_bin', 3, ()), ('below', 7, ()),
               ('above', 7, ()), ('same', 7, ()), ('same', 4, ()), ('wide', 7, ('cor',)),
               ('wide', 7, ('unc',)), ('wide', 7, ('unc_add',)), ('pairs', 7, ('unc_copy0',)),
               ('pairs', 7, ('unc_copy1',)), ('wide', 7, ('reset',)),
               ('wide', 7, ('gap',)),
               ('small', 0, ())]
    while len(styles) < passes_count:
        styles.append((rng.choice(['random', 'wide', 'small', 'one_bin']), rng.randrange(LAYERS),
                       rng.choice([(), (), ('gap',)])))
    with open(path, 'w') as out:
        resolved_same = 0
        for style, last, flags in styles:
            # The adds of a pair take consecutive cycles, so each copy holds one of them. An
            # uncorrectable word in one copy then loses half of every pair.
            if style == 'pairs':
                adds, upset_bin, lost = paired_adds(rng)
                lengths, blocks = surviving_histogram(adds, lost)
                packets = rng.choice([0, 1, 3, 45, 255, rng.randrange(256)])
                targets = stop_targets(rng, lengths, blocks, packets, upset_bin)
                write_pass(out, adds, last, packets, targets, list(flags), upset_bin, lost)
                continue

            adds = random_adds(rng, style if style != 'same' else 'wide')
            if style in ('below', 'above', 'same'):
                adds = random_adds(rng, 'wide')
            lengths, blocks = histogram(adds)
            packets = rng.choice([0, 1, 3, 45, 255, rng.randrange(256)])
            if style == 'same':
                targets = same_bin_targets(rng, lengths, blocks, packets)
            else:
                targets = random_targets(rng, lengths, blocks, packets,
                                         style if style in ('below', 'above') else 'random')
            upset_bin = -1
            if {'cor', 'unc', 'unc_add'} & set(flags):
                used = sorted({bin_index for bin_index, _, _ in adds if bin_index >= 0})
                upset_bin = rng.choice(used) if used else 5
            keys = write_pass(out, adds, last, packets, targets, list(flags), upset_bin)
            if last > 0 and len(set(keys)) == 1:
                resolved_same += 1
    print(f'hist_case: {len(styles)} passes, {resolved_same} with every layer at one key')


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('kind', choices=['bins', 'hist'])
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--count', type=int, default=4000)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    if args.kind == 'bins':
        write_bin_case(os.path.join(args.out, 'bins.txt'), rng, args.count, 7)
    else:
        write_hist_case(os.path.join(args.out, 'hist.txt'), rng, args.count)


if __name__ == '__main__':
    main()
