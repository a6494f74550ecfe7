#!/usr/bin/env python3
"""Hand-built token streams for the codestream unit, with the bytes they must give."""

import argparse
import io
import os
import struct
import random
import sys
import types
import zlib

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'model'))

from ij2model import codestream, quant  # noqa: E402


# Directed tiles by band and tile. The park set has voters without a majority in quiet tiles, and
# in the budgeted band a reallocation with three damaged parked messages, a list entry that cannot
# be read and a reallocation that fills the park queue. The overflow set has a list that
# overflows, then a reallocation for one block in the next tile.
PARK_ROLES = {(0, 0): 'tilevote', (1, 1): 'blockvote', (2, 0): 'park', (2, 1): 'listerr',
              (2, 2): 'fill'}
OVERFLOW_ROLES = {(2, 0): 'overflow', (2, 1): 'realloc'}

# cycles the write channels are held at the start of a tile-part
WSTALL_CYCLES = 600

# log2 of the codeword area of a block in the testbench
CW_LOG2 = 14


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    parser.add_argument('--carry', action='store_true',
                        help='a lost descriptor ends the first tile of band 2, and the same block '
                             'fails once in the next tile')
    parser.add_argument('--coding', action='store_true',
                        help='9/7 steps, ROI shifts and block styles in the main headers, and '
                             'uncorrectable prefix CRCs')
    parser.add_argument('--lost-burst', action='store_true',
                        help='the first data burst of band 0 fails twice, so its tile-part is '
                             'rebuilt in the spare area')
    parser.add_argument('--park', action='store_true',
                        help='tile message and block number voters without a majority, budgeted '
                             'tiles allocated again with damaged parked messages and a full park '
                             'queue, and a reallocation skipped for a damaged list entry')
    parser.add_argument('--overflow', action='store_true',
                        help='a budgeted tile with five zero-pass blocks, whose reallocation is '
                             'skipped, then a tile allocated again for one block')
    parser.add_argument('--wstall', action='store_true',
                        help='the write channels are held while each tile-part starts, so the '
                             'write queue fills, and a long body follows the first packet header')
    parser.add_argument('--outside', action='store_true',
                        help='a piece of band 0 ends past its block\'s codeword area, so it is '
                             'never read and its block gets zero passes')
    parser.add_argument('--piece-end', action='store_true',
                        help='the tile-part area of band 0 ends inside its last piece, so the '
                             'block gets zero passes')
    parser.add_argument('--header-end', action='store_true',
                        help='the tile-part area of band 1 tile 0 ends inside its main header, so '
                             'the bytes past the end are dropped and read back as zeros')
    parser.add_argument('--undefined', action='store_true',
                        help='the first data burst of band 0 fails twice, and in the replay '
                             'one piece runs past its block\'s codeword area, so the rebuild '
                             'copies it as zero bytes')
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # image sizes: one tile, a row of two, and a two by two grid of 256 tiles
    images = [(200, 120, 0), (300, 256, 0), (512, 300, 0)]
    slot = 0
    with open(os.path.join(args.out, 'tokens.txt'), 'w') as out:
        for band, (width, height, tile_code) in enumerate(images):
            size = 256 << tile_code
            config = types.SimpleNamespace(
                width=width, height=height, tile=size, levels=rng.randint(1, 5),
                layers=rng.randint(1, 3), progression=rng.choice((0, 2)),
                style=0, sop=rng.random() < 0.5, eph=rng.random() < 0.5, wavelet='53',
                roi_enable=False)
            tiles = (-(-width // size)) * (-(-height // size))

            # A bank is budgeted when its first layer has a rate, and only the last layer's is set
            if (args.park or args.overflow) and band == 2:
                config.layers = 1
            columns = -(-width // size)

            # Give bands 0 and 2 random 9/7 steps and bands 0 and 1 an ROI shift, so that
            # every QCD and RGN form of the main header is sent.
            coding_line = ''
            if args.coding:
                config.wavelet = '97' if band != 1 else '53'
                config.roi_enable = band != 2
                config.roi_shift = rng.randint(1, 31) if config.roi_enable else 0
                config.style = rng.randrange(64)
                steps = [(rng.randrange(32), rng.randrange(2048))
                         for _ in range(3 * config.levels + 1)]
                config.quant_steps = lambda steps=steps: steps
                coding_line = 'coding %d %d %d %d\n' % (
                    int(config.wavelet == '97'), int(config.roi_enable), config.roi_shift,
                    config.style)
                for number, (exponent, mantissa) in enumerate(steps):
                    coding_line += 'qstep %d %08x\n' % (
                        number, quant.qstep_word(exponent, mantissa))

            # the last band is padded to the budget of its last layer
            pad = band == 2
            rate = 5000 if pad else 0
            out.write('config %d %d %d %d %d %d %d %d %d %d %d\n' % (
                band, width, height, tile_code, config.levels, config.layers,
                config.progression // 2, int(config.sop), int(config.eph), int(pad), rate))
            out.write(coding_line)
            final_out = out
            for index in range(tiles):
                # Tiles 0 and 1 of band 2 hold one body each, of the same block. The first is
                # given zero passes after its descriptor is lost, and the second must still get
                # its own re-encode.
                carry = args.carry and band == 2 and index < 2

                # The first data burst of band 0 fails twice, and that tile has no other fault.
                lost = (args.lost_burst or args.undefined) and band == 0 and index == 0

                # Directed tiles of the park set. The budgeted ones lose the descriptors of their
                # failing blocks, so every such block gets zero passes.
                role = None
                if args.park:
                    role = PARK_ROLES.get((band, index))
                elif args.overflow:
                    role = OVERFLOW_ROLES.get((band, index))
                if args.outside and band == 0 and index == 0:
                    role = 'outside'
                if args.piece_end and band == 0 and index == 0:
                    role = 'tpend'
                if args.header_end and band == 1 and index == 0:
                    role = 'tiny'
                if args.undefined and band == 0 and index == 0:
                    role = 'undefined'
                budgeted = role in ('park', 'listerr', 'overflow', 'fill', 'realloc')

                # the first data burst of the tile-part fails once
                data_fault = (band != 1 and rng.random() < 0.3 and not carry and not lost and
                              role is None)
                if data_fault:
                    final_out.write('tperr\n')
                if lost:
                    final_out.write('tplost\n')
                out = io.StringIO()
                if args.wstall:
                    out.write('wstall %d\n' % WSTALL_CYCLES)
                packets = []
                zeroed = set()
                written = {}
                actual = {}
                sent = {}
                events = int(data_fault) + 3 * int(lost)
                corrupt_k = None
                listed = []
                # a re-encode repairs the flipped byte, or a stuck byte fails it again
                stuck = False
                # staging area end in bytes from the tile-part start, and the replayed piece
                # whose length runs past its codeword area
                area_end = 16 if role == 'tiny' else None
                undefined = None
                count = (1 if carry or budgeted or role in ('outside', 'tpend') else
                         rng.randint(1, 6))
                crc_unc = False
                # the testbench resets the unit during the first fault-free tile of band 1
                clean = band == 1 and index == 0
                quiet = clean or lost or role is not None
                rewind_at = (None if carry or lost or budgeted or
                             role in ('outside', 'tpend', 'tiny', 'undefined') else
                             rng.choice((None, None, rng.randrange(count))))
                for number in range(count):
                    out.write('pkt %d 0\n' % number)
                    if rewind_at is not None and number > rewind_at:
                        out.write('hdr 00\n')
                        packets.append(types.SimpleNamespace(data=[(None, b'\x00')]))
                        continue
                    data = []
                    for _ in range(rng.randint(1, 4)):
                        chunk = bytes(rng.randrange(256) for _ in range(rng.randint(1, 8)))
                        out.write('hdr %s\n' % chunk.hex())
                        data.append((None, chunk))
                    bodies = 1 if carry else rng.randint(0, 3)
                    if role in ('outside', 'tpend'):
                        bodies = 2
                    if role == 'tiny':
                        bodies = 0
                    if role == 'undefined' and number == 0:
                        bodies = max(bodies, 1)
                    if budgeted:
                        bodies = 5 if role == 'overflow' else 1
                    for piece in range(bodies):
                        k = 17 if carry else rng.randint(0, 40)
                        if budgeted:
                            k = (3, 9, 17, 21, 30)[piece]
                        if role in ('outside', 'tpend'):
                            k = 5 + piece
                        if k not in written:
                            shortest = 200 if role == 'tpend' else 16 if carry or budgeted else 0
                            written[k] = bytes(rng.randrange(256) for _ in range(
                                rng.randint(shortest, 700)))
                            actual[k] = bytearray(written[k])
                            out.write('cw %d %d %s\n' % (slot, k, written[k].hex() or '-'))
                        codeword = written[k]
                        offset = sent.get(k, 0)
                        length = (len(codeword) if carry or budgeted else
                                  rng.randint(0, len(codeword) - offset))
                        sent[k] = offset + length

                        # The last piece of the tile runs past its block's 16 KB codeword area, as
                        # from an undefined record. It fails before any read, and again after its
                        # re-encode.
                        if role == 'outside' and piece == bodies - 1:
                            offset = rng.randrange(len(codeword))
                            length = (1 << CW_LOG2) - offset + rng.randint(1, 4000)
                            listed += [(0x25, 2), (0x25, 2), (0x28, 0)]
                            events += 1
                            zeroed.add(k)

                        # The tile-part area ends inside the last piece of the tile, with room
                        # for EOC in front of the end. The piece fails before any read, and
                        # again after its re-encode.
                        if role == 'tpend' and piece == bodies - 1:
                            length = rng.randint(100, len(codeword))
                            sent[k] = length
                            start = (len(codestream.main_header(config)) + 14 +
                                     sum(len(b) for p in packets for _, b in p.data) +
                                     sum(len(b) for _, b in data))
                            area_end = (start + 2 + 15) // 16 * 16
                            assert start + length > area_end
                            listed += [(0x25, 4), (0x25, 4), (0x28, 0)]
                            events += 1
                            zeroed.add(k)

                        # A stuck byte fails the piece, and its descriptor cannot be read.
                        if budgeted:
                            position = rng.randrange(length)
                            actual[k][position] ^= 1 << rng.randrange(8)
                            out.write('corrupt %d %d %d %d 1 %d\n' % (
                                slot, k, position, actual[k][position], codeword[position]))
                            out.write('descerr %d %d\n' % (slot, k))
                            events += 2
                            listed += [(0x24, 0), (0x28, 1)]
                            zeroed.add(k)

                        # A flipped byte fails its piece once, which is then re-encoded.
                        # When the byte is stuck, the piece fails again and so does every
                        # later piece of that block, each with a REENCODE_FAIL.
                        failing = False

                        # An uncorrectable prefix CRC sends a later piece unchecked. It takes
                        # the tile's one fault, so nothing in that tile reads the block again.
                        if (args.coding and offset and length and corrupt_k is None and
                                not quiet and not data_fault and rewind_at is None):
                            corrupt_k = -2
                            crc_unc = True
                            out.write('crcunc %d %d %d %d\n' % (band, index, k, offset))
                            events += 1

                        # A lost codeword beat fails the piece once; the re-encode clears it.
                        # It takes the tile's one fault, and a failing data burst would be
                        # cleared with it, so those tiles have none.
                        if (length and corrupt_k is None and not quiet and not data_fault and
                                not carry and rng.random() < 0.15):
                            corrupt_k = -1
                            position = rng.randrange(offset, offset + length)
                            out.write('cwerr %d %d %d\n' % (slot, k, position))
                            events += 1
                        if length and corrupt_k is None and not quiet and (
                                carry or rng.random() < 0.15):
                            corrupt_k = k
                            stuck = not carry and rng.random() < 0.5
                            # an unreadable descriptor ends the attempt like a stuck byte
                            lost_desc = (index == 0 if carry else
                                         not stuck and not data_fault and rng.random() < 0.5)
                            position = rng.randrange(offset, offset + length)
                            actual[k][position] ^= 1 << rng.randrange(8)
                            out.write('corrupt %d %d %d %d %d %d\n' % (
                                slot, k, position, actual[k][position], int(stuck),
                                codeword[position]))
                            failing = True
                            if lost_desc:
                                out.write('descerr %d %d\n' % (slot, k))
                                events += 2
                                stuck = True
                            else:
                                events += 3 if stuck else 1
                            if stuck:
                                zeroed.add(k)
                        elif k == corrupt_k and stuck:
                            events += 2
                        line = 'body %d %d %d %08x\n' % (
                            k, offset, length, zlib.crc32(codeword[:offset + length]))
                        out.write(line)

                        # Tier-2 hands the rebuild an undefined length for the first piece, which
                        # runs past the block's codeword area and must be copied as zero bytes.
                        if role == 'undefined' and undefined is None:
                            wrong = (1 << CW_LOG2) - offset + rng.randint(1, 400)
                            undefined = (line, 'body %d %d %d %08x\n' % (
                                k, offset, wrong, zlib.crc32(codeword[:offset + length])))
                            data.append((k, bytes(wrong)))
                        else:
                            data.append((k, bytes(codeword[offset:offset + length])))
                        if failing and not stuck:
                            actual[k] = bytearray(codeword)
                    # A long body fills the held write queue past its 32 beats.
                    if args.wstall and number == 0:
                        k = 45
                        written[k] = bytes(rng.randrange(256) for _ in range(
                            rng.randint(900, 2500)))
                        actual[k] = bytearray(written[k])
                        out.write('cw %d %d %s\n' % (slot, k, written[k].hex()))
                        out.write('body %d 0 %d %08x\n' % (
                            k, len(written[k]), zlib.crc32(written[k])))
                        data.append((k, written[k]))
                    if number == rewind_at:
                        out.write('pkt %d 1\n' % number)
                        out.write('hdr 00\n')
                        data = [(None, b'\x00')]
                    packets.append(types.SimpleNamespace(data=data))
                if not quiet and not carry and not crc_unc and rng.random() < 0.2:
                    out.write('psoterr\n')
                    events += 1
                if not quiet and not carry and not crc_unc and rng.random() < 0.3:
                    out.write('rberr\n')
                    events += 1

                # The park set's events, in the order they are logged. A reallocation that is
                # skipped logs REALLOC_SKIP with the cause as detail, and a damaged parked message
                # logs CS_VOTE_UNC once it leaves the queue.
                if role in ('tilevote', 'blockvote'):
                    out.write('vote %d\n' % int(role == 'blockvote'))
                    listed.append((0x2C, 2 if role == 'blockvote' else 1))
                elif role == 'listerr':
                    out.write('listerr\nskip\n')
                    listed.append((0x2D, 2))
                elif role == 'overflow':
                    out.write('skip\n')
                    listed.append((0x2D, 1))
                elif role in ('park', 'fill'):
                    damage = (1, 3, 2, 0) if role == 'park' else (0,) * 255
                    out.write('park %s\n' % ' '.join(str(d) for d in damage))
                    listed += [(0x2C, 0xC if d == 3 else 4) for d in damage if d]
                elif role == 'tiny':
                    listed.append((0x26, 4))
                events += len(listed) - sum(1 for code, _ in listed if code in (0x24, 0x28))
                if role is not None:
                    for code, detail in listed:
                        out.write('event %x %x\n' % (code, detail))

                # A burst lost twice logs TP_WERR with details 0 and 2. The rebuilt tile-part
                # resumes at byte 0, so the empty prefixes match and REBUILD has detail 4. A
                # piece copied as zero bytes in the rebuild logs CW_RERR with detail 3.
                rebuilt = ((0x26, 0), (0x26, 2), (0x29, 4))
                if undefined:
                    rebuilt = ((0x26, 0), (0x26, 2), (0x25, 3), (0x29, 4))
                    events += 1
                out.write('events %d\n' % events)
                if lost:
                    for code, detail in rebuilt:
                        out.write('event %x %x\n' % (code, detail))

                # A block that fails after its re-encode gets zero passes, and tier-2 sends the
                # tile again without its bodies. The bytes of the first pass never leave.
                body = b''.join(piece for p in packets for k, piece in p.data
                                if k is None or k not in zeroed)
                unpadded = 14 + len(body)
                tx, ty = index % columns, index // columns
                samples = min(size, width - size * tx) * min(size, height - size * ty)
                budget = samples * rate // 2048
                padding = b''
                left = budget - unpadded if pad and budget > unpadded + 5 else 0
                while left:
                    segment = min(left, 65537)
                    if 0 < left - segment < 6:
                        segment = left - 6
                    padding += struct.pack('>HHH', 0xFF64, segment - 2, 0)
                    padding += bytes(segment - 6)
                    left -= segment
                expect = b''
                if index == 0:
                    expect += codestream.main_header(config)
                expect += struct.pack('>HHHIBB', 0xFF90, 10, index, unpadded + len(padding), 0, 1)
                expect += padding + codestream.SOD + body
                if index == tiles - 1:
                    expect += codestream.EOC

                # Bytes past a staging area end that cuts the header are read back as zeros
                if role == 'tiny':
                    expect = expect[:area_end] + bytes(len(expect) - area_end)
                out.write('end\n')
                if zeroed or lost:
                    out.write('replay\n')
                    out.write('tile %d %d %d %d %d\n' % (index, slot, band, unpadded, int(pad)))
                    for line in out.getvalue().splitlines():
                        if line == 'replay':
                            break
                        word = line.split()[0]
                        if word == 'body' and int(line.split()[1]) in zeroed:
                            continue
                        if undefined and line + '\n' == undefined[0]:
                            out.write(undefined[1])
                            undefined = (None, None)
                            continue
                        if word in ('pkt', 'hdr', 'body', 'end'):
                            out.write(line + '\n')
                out.write('expect %d %s\n' % (len(expect), expect.hex()))
                if area_end is not None:
                    final_out.write('areaend %d\n' % area_end)
                final_out.write('tile %d %d %d %d %d\n' % (index, slot, band, unpadded,
                                                           int(pad)))
                final_out.write(out.getvalue())
                out = final_out
                slot = (slot + 1) % 4
            print('cs_case: band %d, %dx%d, %d tiles' % (band, width, height, tiles))


if __name__ == '__main__':
    main()
