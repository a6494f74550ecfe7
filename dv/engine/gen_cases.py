#!/usr/bin/env python3
"""Block cases for the engine testbench, with the reference model's codewords and pass records."""

import argparse
import glob
import os
import subprocess
import sys
import zlib

import numpy as np

MODEL_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'model')
sys.path.insert(0, MODEL_DIR)

from ij2model import dwt, t1  # noqa: E402
from ij2model.blocks import magnitude_bits  # noqa: E402

STYLE_RESET = 0x02
STYLE_TERMALL = 0x04
STYLE_VCAUSAL = 0x08
STYLE_PTERM = 0x10
STYLE_SEGSYM = 0x20


def scene(size, rng):
    """A 12-bit scene with smooth shading, edges, texture and sensor noise."""
    y, x = np.mgrid[0:size, 0:size].astype(np.float64)
    image = 1800 + 600 * np.sin(x / 23.0) * np.cos(y / 31.0) + 3.0 * x - 2.0 * y
    for _ in range(12):
        cx, cy, r = rng.uniform(0, size), rng.uniform(0, size), rng.uniform(6, 40)
        image += rng.uniform(-700, 700) * ((x - cx) ** 2 + (y - cy) ** 2 < r * r)
    image += 90 * np.sin(x * 0.9 + y * 0.4) * (x > size / 2)
    image += rng.normal(0, 6, image.shape)
    return np.clip(np.round(image), 0, 4095).astype(np.int64) - 2048


def natural_blocks(rng):
    """Blocks of the first two wavelet levels of a scene."""
    band = scene(256, rng)
    found = []
    ll = band
    for level in (1, 2):
        ll, hl, lh, hh = dwt.analyze_level(ll)
        for orient, sub in ((t1.SB_HL, hl), (t1.SB_LH, lh), (t1.SB_HH, hh)):
            found.append((orient, np.asarray(sub[:64, :64], dtype=np.int64)))
    found.append((t1.SB_LL, np.asarray(ll[:64, :64], dtype=np.int64)))
    return found


def random_block(rng, width, height, bits):
    """Laplacian-like values whose largest magnitude has exactly the given bit count."""
    scale = max(1.0, (1 << bits) / 24.0)
    values = np.round(rng.laplace(0, scale, (height, width))).astype(np.int64)
    limit = (1 << bits) - 1
    values = np.clip(values, -limit, limit)
    values.flat[rng.integers(values.size)] = limit * (1 if rng.integers(2) else -1)
    return values


def sized_block(rng, length, side, bits, orient, mb):
    """A block whose codeword is exactly the given number of bytes long."""
    for _ in range(20):
        full = random_block(rng, side, side, bits)
        order = rng.permutation(full.size)

        def block(count):
            kept = np.zeros(full.size, dtype=np.int64)
            kept[order[:count]] = full.flat[order[:count]]
            return kept.reshape(full.shape)

        def size(count):
            return len(t1.code_block(block(count), orient, mb).codeword)

        # find the fewest coefficients that reach the length, then look around it for an exact hit
        low, high = 0, full.size
        if size(high) < length:
            continue
        while high - low > 1:
            middle = (low + high) // 2
            if size(middle) < length:
                low = middle
            else:
                high = middle
        for count in range(max(0, high - 8), min(full.size, high + 8) + 1):
            if size(count) == length:
                return block(count)
    raise RuntimeError('no %dx%d block with a %d-byte codeword' % (side, side, length))


ROI_NONE = 0
ROI_ALL = 1
ROI_MAP = 2


def write_case(out, index, name, block, orient, mb, style, decisions=None, roi=None, drop=0):
    # The slot holds the coefficients as they are; the engine shifts the region up.
    mode, shift, mask = roi if roi else (ROI_NONE, 0, None)
    coded = block
    if mode == ROI_ALL:
        coded = block << shift
    elif mode == ROI_MAP:
        coded = np.where(mask, block << shift, block)
    mb_coded = mb + shift
    code = t1.code_block(coded, orient, mb_coded, style=style,
                         record_decisions=decisions is not None, lowest_plane=drop)
    mb = mb_coded
    if decisions is not None:
        with open(decisions, 'w') as listing:
            for context, decision in code.decisions:
                listing.write('%d %d\n' % (context, decision))
    height, width = block.shape
    words = t1.to_sign_magnitude(block).ravel()
    out.write('case %d %s %d %d %d %d %d %d %d %d %08x %d %d %d\n' % (
        index, name, style, orient, mb, code.zbp, width, height, len(code.passes),
        len(code.codeword), zlib.crc32(code.codeword), mode, shift, drop))
    out.write('coef ' + ' '.join('%04x' % w for w in words) + '\n')
    if mode == ROI_MAP:
        rows = [sum(int(bit) << x for x, bit in enumerate(row)) for row in mask]
        out.write('map ' + ' '.join('%016x' % row for row in rows) + '\n')
    out.write('codeword ' + ' '.join('%02x' % b for b in code.codeword) + '\n')
    for number, entry in enumerate(code.passes):
        out.write('pass %d %d %d %08x\n' % (number, entry.length, entry.distortion, entry.crc))
    print('case %3d %-10s %2dx%-2d orient %d mb %2d zbp %2d style %02x: %2d passes, %5d bytes'
          % (index, name, width, height, orient, mb, code.zbp, style, len(code.passes),
             len(code.codeword)))


def band_cases(work, name, width, height, tile, levels, rng, options):
    """Every block of a band coded by the model's command line, read back from its dumps."""
    os.makedirs(work, exist_ok=True)
    words = (scene(max(width, height), rng)[:height, :width] + 2048).astype('<u2')
    source = os.path.join(work, 'band.u16')
    words.tofile(source)
    dump = os.path.join(work, 'dump')
    command = [sys.executable, '-m', 'ij2model', 'encode', '--width', str(width),
               '--height', str(height), '--tile', str(tile), '--levels', str(levels),
               '--in', source, '--dump', dump, '--quiet'] + options
    environment = dict(os.environ, PYTHONPATH=MODEL_DIR)
    subprocess.run(command, check=True, env=environment)
    style = 0
    with open(os.path.join(dump, 'band.txt')) as config:
        style = int(config.read().split()[7])
    found = []
    for path in sorted(glob.glob(os.path.join(dump, 'tile_*', 'blocks.txt'))):
        tokens = open(path).read().split()
        at = 0
        while at < len(tokens):
            assert tokens[at] == 'block'
            fields = tokens[at + 1:at + 13]
            k, res, orient, x0, y0, bw, bh, mb, zbp, npass, length = (int(v) for v in fields[:11])
            at += 13
            assert tokens[at] == 'coef'
            coef = [int(v, 16) for v in tokens[at + 1:at + 1 + bw * bh]]
            at += 1 + bw * bh
            assert tokens[at] == 'codeword'
            codeword = [int(v, 16) for v in tokens[at + 1:at + 1 + length]]
            at += 1 + length
            passes = []
            for _ in range(npass):
                assert tokens[at] == 'pass'
                passes.append((int(tokens[at + 2]), int(tokens[at + 3]), int(tokens[at + 4], 16)))
                at += 5
            assert tokens[at] == 'alloc'
            at += 1
            while at < len(tokens) and tokens[at] != 'block':
                at += 1
            found.append(dict(name=name, style=style, orient=orient, mb=mb, zbp=zbp, width=bw,
                              height=bh, coef=coef, codeword=codeword, passes=passes,
                              crc=int(fields[11], 16)))
    return found


def write_dumped(out, index, case):
    out.write('case %d %s %d %d %d %d %d %d %d %d %08x 0 0 0\n' % (
        index, case['name'], case['style'], case['orient'], case['mb'], case['zbp'],
        case['width'], case['height'], len(case['passes']), len(case['codeword']), case['crc']))
    out.write('coef ' + ' '.join('%04x' % w for w in case['coef']) + '\n')
    out.write('codeword ' + ' '.join('%02x' % b for b in case['codeword']) + '\n')
    for number, (length, distortion, crc) in enumerate(case['passes']):
        out.write('pass %d %d %d %08x\n' % (number, length, distortion, crc))
    print('case %3d %-10s %2dx%-2d orient %d mb %2d zbp %2d style %02x: %2d passes, %5d bytes'
          % (index, case['name'], case['width'], case['height'], case['orient'], case['mb'],
             case['zbp'], case['style'], len(case['passes']), len(case['codeword'])))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=7)
    parser.add_argument('--decisions', type=int, default=-1,
                        help='write the MQ decisions of this case to decisions.txt')
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    cases = []
    for orient, block in natural_blocks(rng):
        cases.append(('natural', block, orient, magnitude_bits(orient), 0))
    for bits in range(1, 16):
        orient = int(rng.integers(4))
        side = 64 if bits in (4, 9, 15) else 32
        cases.append(('depth%d' % bits, random_block(rng, side, side, bits), orient, 15, 0))
    cases.append(('zero', np.zeros((64, 64), dtype=np.int64), t1.SB_HL, 14, 0))
    for width, height in ((1, 1), (1, 7), (7, 1), (5, 3), (64, 1), (1, 64), (13, 29), (63, 61)):
        block = random_block(rng, width, height, int(rng.integers(1, 13)))
        cases.append(('edge', block, int(rng.integers(4)), 14, 0))
    cases.append(('roi', random_block(rng, 48, 40, 15), t1.SB_LL, 20, 0))
    natural = natural_blocks(rng)
    cases.append(('vcausal', natural[0][1], natural[0][0], magnitude_bits(natural[0][0]),
                  STYLE_VCAUSAL))
    cases.append(('segsym', natural[4][1], natural[4][0], magnitude_bits(natural[4][0]),
                  STYLE_SEGSYM))
    cases.append(('reset', natural[2][1], natural[2][0], magnitude_bits(natural[2][0]),
                  STYLE_RESET))
    cases.append(('termall', natural[1][1], natural[1][0], magnitude_bits(natural[1][0]),
                  STYLE_TERMALL))
    cases.append(('pterm', natural[3][1], natural[3][0], magnitude_bits(natural[3][0]),
                  STYLE_PTERM))
    cases.append(('termpterm', natural[5][1], natural[5][0], magnitude_bits(natural[5][0]),
                  STYLE_TERMALL | STYLE_PTERM))
    cases.append(('allstyle', random_block(rng, 24, 17, 9), t1.SB_HH, 15,
                  STYLE_RESET | STYLE_VCAUSAL | STYLE_SEGSYM))
    cases.append(('allterm', random_block(rng, 33, 9, 11), t1.SB_LH, 15,
                  STYLE_RESET | STYLE_TERMALL | STYLE_VCAUSAL | STYLE_PTERM | STYLE_SEGSYM))

    # whole bands through the model's command line and its per-block dumps
    work = os.path.dirname(os.path.abspath(args.out))
    dumped = band_cases(os.path.join(work, 'band_plain'), 'band', 192, 160, 128, 3, rng, [])
    dumped += band_cases(os.path.join(work, 'band_styles'), 'bandstyle', 96, 72, 64, 2, rng,
                         ['--style', 'segsym,vcausal'])

    # region of interest: whole block, a rectangle, none, and a shift to the top plane
    roi_cases = []
    block = random_block(rng, 32, 32, 10)
    roi_cases.append(('roiall', block, t1.SB_HL, 14, 0, (ROI_ALL, 5, None)))
    block = random_block(rng, 40, 36, 12)
    mask = np.zeros(block.shape, dtype=bool)
    mask[5:23, 9:31] = True
    roi_cases.append(('roimap', block, t1.SB_LL, 13, 0, (ROI_MAP, 5, mask)))
    roi_cases.append(('roinone', random_block(rng, 24, 20, 9), t1.SB_HH, 15, 0,
                      (ROI_NONE, 5, None)))
    block = random_block(rng, 16, 24, 14)
    roi_cases.append(('roitop', block, t1.SB_LH, 14, 0, (ROI_ALL, 16, None)))
    block = random_block(rng, 64, 64, 13)
    mask = rng.random(block.shape) < 0.3
    roi_cases.append(('roitopmap', block, t1.SB_HH, 15, 0, (ROI_MAP, 16, mask)))

    # planes below CODING.DROP left out
    drop_cases = [('drop3', natural[6][1], natural[6][0], magnitude_bits(natural[6][0]), 0, 3),
                  ('dropall', random_block(rng, 20, 12, 4), t1.SB_HL, 14, 0, 5),
                  ('dropterm', random_block(rng, 28, 20, 11), t1.SB_LH, 14,
                   STYLE_TERMALL | STYLE_SEGSYM, 2)]

    # random mixes of shape, depth, style, region and dropped planes
    for _ in range(24):
        width, height = int(rng.integers(1, 65)), int(rng.integers(1, 65))
        bits = int(rng.integers(1, 16))
        orient = int(rng.integers(4))
        style = int(rng.choice([0, 0, STYLE_RESET, STYLE_TERMALL, STYLE_VCAUSAL, STYLE_PTERM,
                                STYLE_SEGSYM, STYLE_TERMALL | STYLE_PTERM,
                                STYLE_RESET | STYLE_VCAUSAL | STYLE_SEGSYM]))
        block = random_block(rng, width, height, bits)
        mode = int(rng.choice([ROI_NONE, ROI_NONE, ROI_ALL, ROI_MAP]))
        shift = 5 if rng.integers(2) else int(rng.integers(1, 17))
        mask = rng.random(block.shape) < rng.uniform(0.1, 0.9)
        drop = int(rng.choice([0, 0, 0, 1, 3]))
        mb = max(bits, 14 + (orient == t1.SB_HH) - (orient == t1.SB_LL))
        roi_cases.append(('mix', block, orient, mb, style,
                          (mode, shift if mode != ROI_NONE else 0, mask), drop))

    # Codewords that end in the last beat of a 256-byte and a 1,024-byte area, and one byte past
    # it. They have a generator of their own, so the cases above stay as they were.
    area_rng = np.random.default_rng(args.seed + 1000)
    area_cases = []
    for log2, side, bits in ((8, 20, 8), (10, 36, 10)):
        area = 1 << log2
        for length in (area - 15, area - 8, area, area + 1):
            name = 'areaover' if length > area else 'areafit'
            area_cases.append((name, sized_block(area_rng, length, side, bits, t1.SB_HL, 15),
                               t1.SB_HL, 15, 0))

    with open(args.out, 'w') as out:
        out.write('cases %d\n' % (len(cases) + len(roi_cases) + len(drop_cases) + len(dumped) +
                                  len(area_cases)))
        for index, (name, block, orient, mb, style) in enumerate(cases):
            listing = 'decisions.txt' if index == args.decisions else None
            write_case(out, index, name, block, orient, mb, style, listing)
        for index, (name, block, orient, mb, style, roi, *drop) in enumerate(roi_cases):
            write_case(out, len(cases) + index, name, block, orient, mb, style, roi=roi,
                       drop=drop[0] if drop else 0)
        cases += roi_cases
        for index, (name, block, orient, mb, style, drop) in enumerate(drop_cases):
            write_case(out, len(cases) + index, name, block, orient, mb, style, drop=drop)
        cases += drop_cases
        for index, case in enumerate(dumped):
            write_dumped(out, len(cases) + index, case)
        cases += dumped
        for index, (name, block, orient, mb, style) in enumerate(area_cases):
            write_case(out, len(cases) + index, name, block, orient, mb, style)


if __name__ == '__main__':
    main()
