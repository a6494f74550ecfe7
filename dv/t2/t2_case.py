#!/usr/bin/env python3
"""Random block table for the tier-2 testbench, with the reference model's packets."""

import argparse
import os
import random
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'model'))

from ij2model import blocks as model_blocks  # noqa: E402
from ij2model import dump as model_dump  # noqa: E402
from ij2model import t2 as model_t2  # noqa: E402
from ij2model.t1 import CBS_TERMALL  # noqa: E402


class Subband:
    def __init__(self, res, orient, level, width, height):
        self.res = res
        self.orient = orient
        self.level = level
        self.width = width
        self.height = height
        self.coefficients = np.zeros((height, width), dtype=np.int32)


class Pass:
    def __init__(self, length):
        self.length = length
        self.distortion = 0
        self.crc = 0


class Code:
    def __init__(self, zbp, passes, codeword):
        self.zbp = zbp
        self.passes = passes
        self.codeword = codeword
        self.length = len(codeword)
        self.crc = zlib.crc32(codeword)


def subbands_of(width, height, levels):
    """Subbands in codestream order, as the coding rules split a tile."""
    low_w = [width]
    low_h = [height]
    for _ in range(levels):
        low_w.append((low_w[-1] + 1) // 2)
        low_h.append((low_h[-1] + 1) // 2)
    bands = [Subband(0, 0, levels, low_w[levels], low_h[levels])]
    for res in range(1, levels + 1):
        level = levels + 1 - res
        high_w = low_w[level - 1] - low_w[level]
        high_h = low_h[level - 1] - low_h[level]
        bands.append(Subband(res, 1, level, high_w, low_h[level]))
        bands.append(Subband(res, 2, level, low_w[level], high_h))
        bands.append(Subband(res, 3, level, high_w, high_h))
    return bands


def random_code(rng, block, layers, zero_chance):
    """Passes, codeword and cumulative allocation of one block."""
    mb = block.mb
    zbp = rng.randint(0, mb)
    planes = mb - zbp
    total = 3 * planes - 2 if planes else 0
    zero = total == 0 or rng.random() < zero_chance
    npass = 0 if zero else rng.randint(1, total)
    lengths = []
    length = 0
    for _ in range(npass):
        length += rng.choice((0, 1, 2, 5, 17, 90, 400))
        lengths.append(length)
    if npass and lengths[-1] == 0:
        lengths[-1] = 1
        lengths = [min(l, 1) for l in lengths]
    codeword = bytes(rng.randrange(256) for _ in range(lengths[-1] if npass else 0))
    code = Code(zbp, [Pass(l) for l in lengths], codeword)
    cuts = sorted(rng.randint(0, npass) for _ in range(layers - 1)) + [npass]
    if rng.random() < 0.3:
        cuts = [npass] * layers
    return code, cuts, zero and npass == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    parser.add_argument('--tiles', type=int, default=4)
    parser.add_argument('--faults', action='store_true')
    parser.add_argument('--termall', action='store_true')
    parser.add_argument('--upsets', action='store_true')
    parser.add_argument('--record', action='store_true')
    parser.add_argument('--protect', action='store_true')
    parser.add_argument('--corners', action='store_true')
    parser.add_argument('--tokens', action='store_true')
    parser.add_argument('--late', action='store_true')
    parser.add_argument('--void', action='store_true')
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    flips = 0
    with open(os.path.join(args.out, 'cases.txt'), 'w') as cases:
        for case in range(args.tiles):
            tile_code = rng.choice((0, 0, 1))
            size = 256 << tile_code
            width = rng.choice((size, rng.randint(1, size)))
            height = rng.choice((size, rng.randint(1, size)))
            levels = rng.randint(1, 5)
            layers = rng.choice((1, 1, 2, 3, 5, 8))
            progression = rng.choice((0, 1))
            sop = rng.random() < 0.4
            eph = rng.random() < 0.4
            zero_chance = rng.choice((0.0, 0.2, 0.9))
            style = CBS_TERMALL if (args.termall or args.protect) and rng.random() < 0.6 else 0
            corner = None
            if args.corners:
                # large and tiny tiles, padding and closing-record faults
                shape = case % 6
                tile_code = (3, 2, 0, 0, 2, 1)[shape]
                size = 256 << tile_code
                levels = (1, 2, 5, 5, 3, rng.randint(1, 5))[shape]
                if shape == 0:
                    width, height = size, size
                elif shape == 1:
                    width, height = rng.randint(600, size), rng.randint(300, size)
                elif shape == 2:
                    width, height = rng.choice((1, 2, 3)), rng.randint(1, 70)
                elif shape == 3:
                    width, height = rng.randint(1, size), rng.choice((1, 2, 3, 5))
                else:
                    width, height = rng.randint(1, size), rng.randint(1, size)
                layers = rng.choice((1, 3, 8, 8))
                corner = rng.choice(('pad', 'crerr', 'cwerr', 'serr', 'evfull'))
                style = CBS_TERMALL if corner == 'serr' or rng.random() < 0.3 else 0
                zero_chance = 0.2

            subbands = subbands_of(width, height, levels)
            blocks, grids = model_blocks.partition(subbands)
            allocation = {}
            zero_blocks = set()
            for block in blocks:
                block.code, cuts, zero = random_code(rng, block, layers, zero_chance)
                allocation[block.k] = cuts
                if zero:
                    zero_blocks.add(block.k)
            # the tile is the top-left tile of an image of its own size
            cases.write('case %d %d %d %d %d %d %d %d %d %d %d\n' % (
                case, tile_code, width, height, levels, layers, progression, int(sop),
                int(eph), len(blocks), style))
            for block in blocks:
                record = model_dump.block_record(block, allocation[block.k],
                                                 block.k in zero_blocks)
                offsets = list(range(1536, 1552 + 16 * layers, 16))
                if style:
                    offsets += list(range(16, 16 + 16 * len(block.code.passes), 16))
                for offset in offsets:
                    word = record[offset:offset + 16]
                    cases.write('rec %d %d %s\n' % (block.k, offset,
                                                    word[::-1].hex()))

            # A voided slot makes every record random. Otherwise an entry with alloc makes the
            # whole record random, and one without alloc only the layer words, with the model's
            # allocation word left in place. The random words also fail on reading.
            void_fault = None
            if args.void and case % 3 == 2:
                cases.write('voidslot\n')
                for block in blocks:
                    for offset in range(1536, 1552 + 16 * layers, 16):
                        cases.write('rec %d %d %s\n' % (block.k, offset, rng.randbytes(16).hex()))
                for k in rng.sample(range(len(blocks)), min(len(blocks), 3)):
                    cases.write('voiderr %d %d %d\n' % (k, 1536, 1552 + 16 * layers))
                for block in blocks:
                    allocation[block.k] = [0] * layers
            elif args.void:
                coded_blocks = [block.k for block in blocks if any(allocation[block.k])]
                listed = rng.sample(coded_blocks, min(len(coded_blocks), rng.choice((1, 2, 3))))
                for index, k in enumerate(listed):
                    alloc = (index + case) % 2 == 0
                    first = 1536 if alloc else 1552
                    cases.write('void %d %d %d\n' % (k, blocks[k].code.zbp if alloc else 0,
                                                      int(alloc)))
                    for offset in range(first, 1552 + 16 * layers, 16):
                        cases.write('rec %d %d %s\n' % (k, offset, rng.randbytes(16).hex()))
                    cases.write('voiderr %d %d %d\n' % (k, first, 1552 + 16 * layers))
                    allocation[k] = [0] * layers
                    # an allocation word outside the entry still fails as a lost pre-pass read
                    if not alloc and case % 3 == 1 and void_fault is None:
                        void_fault = k
                others = [k for k in coded_blocks if k not in listed]
                if others:
                    cases.write('voidother %d %d\n' % (rng.choice(others), rng.randrange(32)))
                cases.write('slotother\n')
            if void_fault is not None:
                cases.write('rerr %d %d pre %d %d\n' % (void_fault, 1536, blocks[void_fault].res,
                                                         blocks[void_fault].orient))
                blocks[void_fault].code.zbp = 31

            if corner == 'pad':
                cases.write('pad\n')
            elif corner == 'evfull' and len(blocks) >= 6:
                lost = sorted(rng.sample(range(len(blocks)), 6))
                cases.write('evfull %s\n' % ' '.join(str(k) for k in lost))
                for k in lost:
                    blocks[k].code.zbp = 31
                    allocation[k] = [0] * layers

            # a lost record read: in the pre-pass the block is dropped, later the tile closes
            fault = rng.choice((None, None, 'pre', 'packet')) if args.faults else None
            fault_k = rng.randrange(len(blocks))
            fault_layer = rng.randrange(layers)
            first_empty = None
            if fault == 'pre':
                cases.write('rerr %d %d pre %d %d\n' % (fault_k, 1536, blocks[fault_k].res,
                                                         blocks[fault_k].orient))
                blocks[fault_k].code.zbp = 31
                allocation[fault_k] = [0] * layers
            packets = model_t2.tile_packets(blocks, grids, levels, allocation, layers,
                                            0 if progression == 0 else 2, style, sop, eph)
            if fault == 'packet':
                res = blocks[fault_k].res
                cases.write('rerr %d %d packet %d %d\n' % (fault_k, 1552 + 16 * fault_layer, res,
                                                            blocks[fault_k].orient))
                first_empty = next(p.index for p in packets if p.res == res and
                                   p.layer in (fault_layer, fault_layer + 1))

            # every tag-tree word broken beyond correction, or the voted tile message without a
            # majority, as a packet starts
            upset = rng.choice(('unc', 'vote', None)) if args.upsets and fault is None else None
            coded = [p.index for p in packets if p.header != b'\x00']
            if upset == 'unc' and coded:
                first_empty = rng.choice(coded)
                cases.write('unc %d\n' % first_empty)
            elif upset == 'vote':
                first_empty = rng.randrange(len(packets))
                cases.write('vote %d\n' % first_empty)

            # a broken pass-length word or packet bound, or one wrong copy of a voted register
            protect = rng.choice(('seg', 'bounds', 'flip', 'flip', None)) if args.protect else None
            if protect == 'seg' and style and coded:
                first_empty = rng.choice(coded)
                cases.write('seg %d\n' % first_empty)
            elif protect == 'bounds':
                first_empty = rng.randrange(len(packets))
                cases.write('bounds %d\n' % first_empty)
            elif protect == 'flip':
                cases.write('flip %d %d\n' % (rng.randrange(len(packets)), flips % 7))
                flips += 1

            # The closing record cannot be read back, or its first write fails, so the sizing run
            # closes at packet 0. Or a pass length cannot be read, which closes the tile there.
            if corner in ('crerr', 'cwerr'):
                cases.write('%s\n' % corner)
                cumulative = 14
                for layer in range(layers):
                    cumulative += sum(1 + (6 if sop else 0) + (2 if eph else 0)
                                      for packet in packets if packet.layer == layer)
                    cases.write('size %d %d\n' % (layer, cumulative))
            elif corner == 'serr' and style:
                included = [(packet, k) for packet in packets for k, _, _ in packet.pieces]
                if included:
                    packet, k = rng.choice(included)
                    first_pass = allocation[k][packet.layer - 1] if packet.layer else 0
                    first_empty = packet.index
                    cases.write('serr %d %d %d\n' % (k, 16 + 16 * first_pass, first_empty))

            # a broken token word of a coded packet: its PKT_START (type 3), its first HDR (type 1)
            # or its last BODY (type 2), which closes the tile at that packet
            late = None
            if args.late and coded:
                chosen = rng.choice(coded)
                target = next(p for p in packets if p.index == chosen)
                kind = (2, 3, 1)[case % 3] if target.pieces else (3, 1)[case % 2]
                nth = len(target.pieces) - 1 if kind == 2 else 0
                late = 'tok %d %d %d\n' % (kind, target.index, nth)
                first_empty = target.index

            # the same break once a long header is partly out, in sizing or in emit mode only
            long_headers = [p for p in packets if len(p.header) >= 20]
            if args.record and long_headers:
                target = rng.choice(long_headers)
                first_empty = target.index
                marker_bytes = 6 if sop else 0
                cases.write('mid %d %d %s\n' % (target.index,
                                                 marker_bytes + min(37, len(target.header) // 2),
                                                 rng.choice(('size', 'emit'))))
                cumulative = 14
                for layer in range(layers):
                    for packet in packets:
                        if packet.layer == layer:
                            cumulative += (len(packet.header) + sum(p[2] for p in packet.pieces) +
                                           (6 if sop else 0) + (2 if eph else 0))
                    cases.write('size %d %d\n' % (layer, cumulative))
            for packet in packets:
                if first_empty is not None and packet.index >= first_empty:
                    packet.header = b'\x00'
                    packet.pieces = []
                marker = b''
                if sop:
                    marker = model_t2.SOP + bytes((0, 4, (packet.index >> 8) & 0xFF,
                                                   packet.index & 0xFF))
                tail = model_t2.EPH if eph else b''
                head = marker + packet.header + tail
                cases.write('packet %d %d %d %d %s\n' % (
                    packet.index, packet.layer, packet.res, len(head), head.hex()))
                for k, offset, length in packet.pieces:
                    last = allocation[k][-1] == allocation[k][packet.layer] and (
                        packet.layer == 0 or
                        allocation[k][packet.layer] > allocation[k][packet.layer - 1])
                    cases.write('piece %d %d %d %08x %d\n' % (
                        k, offset, length,
                        zlib.crc32(blocks[k].code.codeword[:offset + length]), int(last)))
            # Break the queue word of the tile's TILE_START (type 0) or TILE_END (type 4). A tile
            # whose TILE_START is broken is padded, so that the size field of its word is known
            # from reset and the decoder flags the word in simulation.
            if args.tokens:
                if case % 2 == 0:
                    cases.write('pad\ntok 0\n')
                else:
                    cases.write('tok 4\n')
            if late:
                cases.write(late)
            cases.write('end %d\n' % len(packets))
            print('t2_case: tile %d, %dx%d, %d levels, %d layers, %d blocks, %d packets'
                  % (case, width, height, levels, layers, len(blocks), len(packets)))
    cases_done = args.tiles
    print('t2_case: wrote %d tiles' % cases_done)


if __name__ == '__main__':
    main()
