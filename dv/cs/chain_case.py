#!/usr/bin/env python3
"""Retired blocks of a model-encoded band for the back-end chain test, and its decode check."""

import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'model'))

from ij2model.encoder import Config, encode  # noqa: E402

SCENES = {
    # name: width, height, levels, progression, sop, eph, zero blocks
    'two_tiles': (300, 200, 3, 0, False, False, ''),
    'rpcl_markers': (256, 256, 5, 2, True, True, ''),
    'edge_grid': (520, 270, 2, 0, False, True, '0:3,2:0'),
    'budgeted': (512, 300, 5, 0, False, True, ''),
    'padded': (512, 300, 5, 2, True, False, ''),
    'flipped_beat': (300, 200, 3, 0, False, False, ''),
    'rebuild_readback': (300, 200, 3, 0, False, False, ''),
    'rebuild_psot': (300, 200, 3, 0, False, False, ''),
    'rebuild_match': (300, 200, 3, 0, False, False, ''),
    'reencode_fail': (300, 200, 3, 0, False, False, ''),
    'realloc_budgeted': (512, 300, 5, 0, False, True, ''),
    'rewrite_fail': (300, 200, 3, 0, False, False, ''),
}

# Staged faults that end in a rebuild in the spare area, and the events the codestream unit must
# log for them (code, detail, tile, block). After 5,000 bytes of tile 0 have left, its staged
# bytes from 5,632 on cannot be read and neither can the codeword of block 3, which lies in the
# bytes already sent. The rebuild resumes there without a CRC match (REBUILD detail 0xA). With
# every codeword readable the rebuilt prefix must match the bytes sent (detail 6).
EVENT_READBACK_ERR = 0x27
EVENT_CW_RERR = 0x25
EVENT_TP_WERR = 0x26
EVENT_REBUILD = 0x29
EVENT_CRC_MISMATCH = 0x24
EVENT_REENCODE_FAIL = 0x28
REBUILD_SENT, REBUILD_FROM, REBUILD_BLOCK = 5000, 5632, 3
FAULTS = {
    'rebuild_readback': (['readback_fault 0 %d %d %d' % (REBUILD_SENT, REBUILD_FROM, REBUILD_BLOCK)],
                         [(EVENT_READBACK_ERR, 0, 0, 0), (EVENT_READBACK_ERR, 1, 0, 0),
                          (EVENT_CW_RERR, 1, 0, REBUILD_BLOCK), (EVENT_REBUILD, 0xA, 0, 0)]),
    'rebuild_match': (['readback_fault 0 %d %d -1' % (REBUILD_SENT, REBUILD_FROM)],
                      [(EVENT_READBACK_ERR, 0, 0, 0), (EVENT_READBACK_ERR, 1, 0, 0),
                       (EVENT_REBUILD, 0x6, 0, 0)]),
    'rebuild_psot': (['psot_fault 1'],
                     [(EVENT_TP_WERR, 1, 1, 0), (EVENT_TP_WERR, 3, 1, 0),
                      (EVENT_REBUILD, 0x5, 1, 0)]),
}

# scenes with one codeword bit flipped in memory after its CRC was taken: the tile, and which of
# its blocks with at least 16 bytes sent
FLIPPED = {'flipped_beat': (1, 3), 'reencode_fail': (1, 3), 'realloc_budgeted': (2, 0)}

# scenes whose flipped bit sticks, so the re-encoded block fails again and gets zero passes
STUCK = ('reencode_fail', 'realloc_budgeted')

# scenes whose record write and zero-pass rewrite of one block both fail, leaving undefined bytes:
# the tile, and which of its blocks with at least 16 bytes sent
WRITE_FAILED = {'rewrite_fail': (1, 3)}

# scenes that end with one block sent empty
EMPTIED = STUCK + tuple(WRITE_FAILED)

# layer rates in 1/256 bit per sample of the scenes that have budgets, and how far in dB the
# decoded band may fall below the reference model's own allocation at the same budgets
BUDGETS = {'budgeted': ((160, 640), 0.2), 'padded': ((2400,), 0.2),
           'realloc_budgeted': ((160, 640), 0.2)}

# scenes padded with COM segments up to the budget of their last layer
PADDED = ('padded',)


def psnr(first, second):
    error = np.mean((first.astype(np.float64) - second.astype(np.float64)) ** 2)
    return float('inf') if error == 0 else 10 * np.log10(4095.0 ** 2 / error)


def decode(data, width, height):
    run = subprocess.run(
        ['ffmpeg', '-nostdin', '-loglevel', 'error', '-f', 'j2k_pipe', '-i', '-',
         '-f', 'rawvideo', '-pix_fmt', 'gray16le', '-'],
        input=data, capture_output=True)
    if run.returncode != 0:
        return None, run.stderr.decode().strip()
    return np.frombuffer(run.stdout, dtype='<u2').reshape(height, width) >> 4, ''


def model_quality(name, zero_blocks=()):
    """PSNR of the reference model's own rate allocation at the scene's budgets."""
    width, height, levels, progression, sop, eph, _ = SCENES[name]
    rates = BUDGETS[name][0]
    config = Config(width=width, height=height, tile=256, levels=levels, layers=len(rates),
                    progression=progression, sop=sop, eph=eph, rates=list(rates),
                    zero_blocks=set(zero_blocks))
    words = scene(width, height, len(name))
    decoded, _ = decode(encode(words, config).codestream, width, height)
    return psnr(words & 0xFFF, decoded)


def tile_parts(data):
    """Tile index, Psot and size of every tile-part of a codestream."""
    parts = []
    position = data.find(b'\xff\x90')
    while position >= 0 and position + 12 <= len(data):
        index = int.from_bytes(data[position + 4:position + 6], 'big')
        length = int.from_bytes(data[position + 6:position + 10], 'big')
        parts.append((index, length))
        position = data.find(b'\xff\x90', position + max(length, 2))
    return parts


def scene(width, height, seed):
    """Smooth ramps with texture and a few edges, 12-bit."""
    rng = np.random.default_rng(seed)
    y, x = np.mgrid[0:height, 0:width]
    image = 2048 + 900 * np.sin(x / 37.0) * np.cos(y / 23.0) + 3 * x - 2 * y
    image += rng.normal(0, 40, size=image.shape)
    image[(x // 50 + y // 40) % 5 == 0] += 500
    return np.clip(image, 0, 4095).astype(np.uint16)


def prepare(name, out):
    width, height, levels, progression, sop, eph, zero_text = SCENES[name]
    zero_blocks = set()
    for item in filter(None, zero_text.split(',')):
        tile, k = item.split(':')
        zero_blocks.add((int(tile), int(k)))
    config = Config(width=width, height=height, tile=256, levels=levels, layers=1,
                    progression=progression, sop=sop, eph=eph, zero_blocks=zero_blocks)
    words = scene(width, height, len(name))
    result = encode(words, config)
    flip_tile, flip_choice = FLIPPED.get(name, (-1, 0))
    stuck_block = None
    failed_tile, failed_choice = WRITE_FAILED.get(name, (-1, 0))
    failed_block = None
    words.astype('<u2').tofile(os.path.join(out, name + '.u16'))
    with open(os.path.join(out, name + '.txt'), 'w') as text:
        rates = BUDGETS.get(name, ((0,), 0))[0]
        # four rate fields always, because Verilator's $sscanf counts a short line differently
        text.write('config %d %d 0 %d %d %d %d %d %d %s\n' % (
            width, height, levels, len(rates), progression // 2, int(sop), int(eph),
            int(name in PADDED), ' '.join(str(r) for r in (list(rates) + [0, 0, 0])[:4])))
        for tile in result.tiles:
            text.write('tile %d %d %d %d\n' % (tile.index, tile.tx, tile.ty, len(tile.blocks)))
            candidates = 0
            for block in tile.blocks:
                code = block.code
                zero = block.k in tile.zero_blocks
                npass = tile.allocation[block.k][-1]
                length = code.passes[npass - 1].length if npass else 0
                if tile.index == failed_tile and length >= 16 and not zero:
                    if candidates == failed_choice:
                        text.write('wfail\n')
                        failed_block = block.k
                    candidates += 1
                text.write('blk %d %d %d %d %d %d %d %08x %d %d\n' % (
                    block.k, block.res, block.orient, code.zbp, int(zero), npass, length,
                    code.passes[npass - 1].crc if npass else 0, block.mb, len(code.passes)))
                for entry in code.passes:
                    text.write('pass %d %d %08x\n' % (entry.length, entry.distortion,
                                                      entry.crc))
                text.write('cw %s\n' % (code.codeword.hex() or '-'))

                # flip one bit in the middle of the sent bytes of the chosen block
                if tile.index == flip_tile and length >= 16 and not zero:
                    if candidates == flip_choice:
                        text.write('flip %d %d %d\n' % (length // 2, block.k % 8,
                                                         int(name in STUCK)))
                        if name in STUCK:
                            stuck_block = block.k
                    candidates += 1
        lines, events = FAULTS.get(name, ([], []))
        for line in lines:
            text.write(line + '\n')
        for code, detail, tile, block in events:
            text.write('event %02x %d %d %d\n' % (code, detail, tile, block))
        if name == 'rebuild_readback':
            # the lost block must lie inside the bytes already sent
            tile = result.tiles[0]
            block = next(b for b in tile.blocks if b.k == REBUILD_BLOCK)
            npass = tile.allocation[block.k][-1]
            length = block.code.passes[npass - 1].length if npass else 0
            position = result.codestream.find(block.code.codeword[:length])
            if length < 16 or position < 0 or position + length > REBUILD_SENT:
                print('chain_case: block %d of tile 0 is not inside the first %d bytes' % (
                    REBUILD_BLOCK, REBUILD_SENT))
                sys.exit(1)
            print('chain_case: block %d sent at bytes %d to %d' % (
                REBUILD_BLOCK, position, position + length))
        if stuck_block is not None:
            # the model sends the failing block with zero passes, as the rebuilt tile must
            for code in (EVENT_CRC_MISMATCH, EVENT_CRC_MISMATCH, EVENT_REENCODE_FAIL):
                text.write('event %02x 0 %d %d\n' % (code, flip_tile, stuck_block))
            config.zero_blocks = {(flip_tile, stuck_block)}
            result = encode(words, config)
            with open(os.path.join(out, name + '.zero'), 'w') as zero:
                zero.write('%d %d\n' % (flip_tile, stuck_block))
        if failed_block is not None:
            # the block is taken with zero passes and its own zbp
            config.zero_blocks = {(failed_tile, failed_block)}
            result = encode(words, config)
        text.write('expect %d\n' % len(result.codestream))
    with open(os.path.join(out, name + '.j2k.expect'), 'wb') as expect:
        expect.write(result.codestream)
    print('chain_case: %s, %dx%d, %d tiles, %d bytes' % (
        name, width, height, len(result.tiles), len(result.codestream)))


def check(name, out):
    """The chain's codestream equals the model's, and decodes to the input."""
    width, height = SCENES[name][:2]
    with open(os.path.join(out, name + '.j2k'), 'rb') as produced:
        data = produced.read()
    with open(os.path.join(out, name + '.j2k.expect'), 'rb') as expected:
        reference = expected.read()
    failures = 0
    budget = BUDGETS.get(name)
    if budget:
        # the allocation is the unit's own, so sizes and quality are checked instead of bytes
        rates, least = budget
        for index, length in tile_parts(data):
            tx, ty = index % (-(-width // 256)), index // (-(-width // 256))
            samples = (min(256, width - 256 * tx)) * (min(256, height - 256 * ty))
            limit = samples * rates[-1] // 2048
            if length > limit or (name in PADDED and length < limit - 5):
                failures += 1
                print('chain_case: %s tile %d is %d bytes, budget %d' % (name, index, length,
                                                                        limit))
            else:
                print('chain_case: %s tile %d uses %d of %d bytes' % (name, index, length,
                                                                     limit))
    elif data != reference:
        failures += 1
        print('chain_case: %s codestream differs from the model (%d bytes, model %d)'
              % (name, len(data), len(reference)))
    run = subprocess.run(
        ['ffmpeg', '-nostdin', '-loglevel', 'error', '-f', 'j2k_pipe', '-i', '-',
         '-f', 'rawvideo', '-pix_fmt', 'gray16le', '-'],
        input=data, capture_output=True)
    if run.returncode != 0:
        failures += 1
        print('chain_case: %s does not decode: %s' % (name, run.stderr.decode().strip()))
    elif budget:
        decoded = np.frombuffer(run.stdout, dtype='<u2').reshape(height, width) >> 4
        source = np.fromfile(os.path.join(out, name + '.u16'), dtype='<u2').reshape(
            height, width) & 0xFFF
        quality = psnr(source, decoded)

        # a block sent empty is left out of the reference allocation too
        zero_blocks = set()
        if name in STUCK:
            with open(os.path.join(out, name + '.zero')) as zero:
                tile, k = zero.read().split()
                zero_blocks.add((int(tile), int(k)))
        reference_quality = model_quality(name, zero_blocks)
        print('chain_case: %s decodes at %.2f dB, the reference model at %.2f dB' % (
            name, quality, reference_quality))
        if quality < reference_quality - budget[1]:
            failures += 1
    elif not SCENES[name][6] and name not in EMPTIED:
        decoded = np.frombuffer(run.stdout, dtype='<u2').reshape(height, width) >> 4
        source = np.fromfile(os.path.join(out, name + '.u16'), dtype='<u2').reshape(
            height, width)
        if not np.array_equal(decoded, source):
            failures += 1
            print('chain_case: %s decodes with %d samples changed' % (
                name, int(np.count_nonzero(decoded != source))))
    if failures:
        outcome = 'FAILED'
    elif budget:
        outcome = 'decoded within every budget'
    elif SCENES[name][6]:
        outcome = 'decoded, blocks %s sent empty' % SCENES[name][6]
    elif name in EMPTIED:
        outcome = 'equal to the model with the failing block sent empty, and decoded'
    else:
        outcome = 'decoded losslessly'
    print('chain_case: %s %s' % (name, outcome))
    print('%d passed, %d failed' % (2 - failures, failures))
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('command', choices=('prepare', 'check'))
    parser.add_argument('--scene', choices=sorted(SCENES), required=True)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if args.command == 'prepare':
        prepare(args.scene, args.out)
        return 0
    return 1 if check(args.scene, args.out) else 0


if __name__ == '__main__':
    sys.exit(main())
