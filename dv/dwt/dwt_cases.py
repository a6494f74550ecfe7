#!/usr/bin/env python3
"""Staging rows and expected subbands for the DWT testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'model'))

from ij2model import dwt  # noqa: E402
from ij2model.t1 import SB_LL, SB_HL, SB_LH, SB_HH  # noqa: E402


# Q14 multipliers of the fixed-point 9/7 steps: four lifting steps, then K and 1/K
LIFT_97 = ((1, -25987), (0, -868), (1, 14466), (0, 7266))
SCALE_HIGH_97 = 20155
SCALE_LOW_97 = 13318
FRACTION_BITS_97 = 4


def forward_97_fixed(signal, axis):
    """One fixed-point 9/7 analysis step along an axis; returns (low, high)."""
    y = np.moveaxis(np.asarray(signal, dtype=np.int64), axis, 0).copy()
    n = y.shape[0]
    if n == 1:
        return np.moveaxis(y, 0, axis), np.moveaxis(y[:0].copy(), 0, axis)
    for parity, multiplier in LIFT_97:
        for index in range(parity, n, 2):
            left = y[index - 1] if index > 0 else y[index + 1]
            right = y[index + 1] if index + 1 < n else y[index - 1]
            y[index] = y[index] + ((multiplier * (left + right) + 8192) >> 14)
    low = (SCALE_LOW_97 * y[0::2] + 8192) >> 14
    high = (SCALE_HIGH_97 * y[1::2] + 8192) >> 14
    return np.moveaxis(low, 0, axis), np.moveaxis(high, 0, axis)


def decompose_97_fixed(tile_samples, levels):
    """Subbands in codestream order, vertical steps first at every level."""
    band = np.asarray(tile_samples, dtype=np.int64) << FRACTION_BITS_97
    details = []
    for level in range(1, levels + 1):
        low, high = forward_97_fixed(band, 0)
        band, hl = forward_97_fixed(low, 1)
        lh, hh = forward_97_fixed(high, 1)
        details.append((level, hl, lh, hh))
    subbands = [dwt.Subband(0, SB_LL, levels, band)]
    for level, hl, lh, hh in reversed(details):
        res = levels + 1 - level
        subbands.append(dwt.Subband(res, SB_HL, level, hl))
        subbands.append(dwt.Subband(res, SB_LH, level, lh))
        subbands.append(dwt.Subband(res, SB_HH, level, hh))
    return subbands


def tile_rows(width, lines, tile):
    columns = -(-width // tile)
    for tx in range(columns):
        x0 = tx * tile
        yield tx, x0, min(x0 + tile, width) - x0


def write_case(out, name, width, lines, code, levels, rng, bad=0, errors=(), flat=None,
               wave97=False):
    tile = 256 << code
    if flat is None:
        samples = rng.integers(-2048, 2048, size=(lines, width), dtype=np.int64)
    else:
        samples = np.full((lines, width), flat, dtype=np.int64)

    # lines of a bad group and beats with a read error come back as zero
    seen = samples.copy()
    group = tile // 32
    for line in range(lines):
        if bad >> (line // group) & 1:
            seen[line, :] = 0
    for line, column in errors:
        seen[line, column:column + 8] = 0

    out.write('case %s %d %d %d %d %x %d %d\n' % (name, width, lines, code, levels, bad, len(errors),
                                                 int(wave97)))
    for line, column in errors:
        out.write('err %d %d\n' % (line, column))
    for row in samples:
        out.write(' '.join('%x' % (value & 0xFFFF) for value in row) + '\n')

    tiles = list(tile_rows(width, lines, tile))
    out.write('tiles %d\n' % len(tiles))
    for tx, x0, tile_w in tiles:
        if wave97:
            subbands = decompose_97_fixed(seen[:, x0:x0 + tile_w], levels)

            # the reference model's own 9/7 path must agree with the steps above
            if '97' in dwt.ANALYSIS:
                model = dwt.decompose(seen[:, x0:x0 + tile_w], levels, wavelet='97')
                for ours, theirs in zip(subbands, model):
                    if not np.array_equal(ours.coefficients, theirs.coefficients):
                        raise SystemExit('%s tile %d: 9/7 subbands differ from the model'
                                         % (name, tx))
        else:
            subbands = dwt.decompose(seen[:, x0:x0 + tile_w], levels)
        count = sum(band.coefficients.size for band in subbands)
        out.write('tile %d %d %d %d\n' % (tx, tile_w, lines, count))
        for band in subbands:
            for y in range(band.height):
                for x in range(band.width):
                    out.write('c %d %d %d %d %d\n' % (band.level, band.orient, x, y,
                                                       band.coefficients[y, x]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--set', required=True,
                        choices=['random', 'edge', 'wide', 'errors', 'throughput', 'upset',
                                 'bands', 'random97', 'edge97', 'wide97', 'mixed', 'throughput97',
                                 'upset97', 'flood'])
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    with open(args.out, 'w') as out:
        if args.set == 'random':
            # whole and partial tiles of 256, every level count
            write_case(out, 'r0', 256, 64, 0, 5, rng)
            for index in range(5):
                width = int(rng.integers(257, 700))
                lines = int(rng.integers(1, 48))
                levels = int(rng.integers(1, 6))
                write_case(out, 'r%d' % (index + 1), width, lines, 0, levels, rng)
            write_case(out, 'full', 300, 256, 0, 5, rng)
        elif args.set == 'edge':
            # every edge tile from 1x1 to 8x8, five levels
            for height in range(1, 9):
                for width in range(1, 9):
                    write_case(out, 'e%dx%d' % (width, height), width, height, 0, 5, rng)
        elif args.set == 'wide':
            write_case(out, 'w2047', 2047, 6, 3, 5, rng)
            write_case(out, 'w1029', 1029, 5, 2, 4, rng)
        elif args.set == 'errors':
            write_case(out, 'bad', 300, 64, 0, 5, rng, bad=0x00000105)
            write_case(out, 'rerr', 300, 40, 0, 3, rng, errors=[(3, 16), (17, 264), (39, 0)])
            write_case(out, 'both', 520, 33, 0, 5, rng, bad=0x2, errors=[(20, 512)])
        elif args.set == 'bands':
            # rows of every band queued at once, as the four inputs stage them
            for index in range(12):
                write_case(out, 'b%d' % index, 520, 24, 0, 5, rng)
        elif args.set == 'upset':
            write_case(out, 'upset', 256, 64, 0, 5, rng)
            write_case(out, 'after', 200, 40, 0, 5, rng)
        elif args.set == 'upset97':
            write_case(out, 'upset97', 256, 64, 0, 5, rng, wave97=True)
            write_case(out, 'after97', 200, 40, 0, 5, rng, wave97=True)
        elif args.set == 'random97':
            write_case(out, 'q0', 256, 64, 0, 5, rng, wave97=True)
            write_case(out, 'q0max', 256, 32, 0, 5, rng, wave97=True, flat=2047)
            for index in range(5):
                width = int(rng.integers(257, 700))
                lines = int(rng.integers(1, 48))
                levels = int(rng.integers(1, 6))
                write_case(out, 'q%d' % (index + 1), width, lines, 0, levels, rng, wave97=True)
            write_case(out, 'qfull', 300, 256, 0, 5, rng, wave97=True)
        elif args.set == 'edge97':
            for height in range(1, 9):
                for width in range(1, 9):
                    write_case(out, 'f%dx%d' % (width, height), width, height, 0, 5, rng,
                               wave97=True)
        elif args.set == 'wide97':
            write_case(out, 'v2047', 2047, 6, 3, 5, rng, wave97=True)
            write_case(out, 'v1029', 1029, 5, 2, 4, rng, wave97=True)
        elif args.set == 'mixed':
            # the wavelet changes from one row to the next, in both banks
            for index in range(8):
                width = int(rng.integers(250, 530))
                lines = int(rng.integers(9, 30))
                write_case(out, 'm%d' % index, width, lines, 0, 5, rng,
                           wave97=bool(rng.integers(0, 2)))
        elif args.set == 'flood':
            # every beat of tile 0 in five lines is lost, then one beat of the next row
            lost = [(line, column) for line in range(5) for column in range(0, 256, 8)]
            write_case(out, 'flood', 300, 8, 0, 3, rng, errors=lost)
            write_case(out, 'after', 200, 40, 0, 5, rng, errors=[(5, 16)])
        elif args.set == 'throughput97':
            write_case(out, 'speed97', 256, 256, 0, 5, rng, wave97=True)
        else:
            write_case(out, 'speed', 256, 256, 0, 5, rng)
    return 0


if __name__ == '__main__':
    sys.exit(main())
