# Command-line entry

import argparse
import os
import sys
import time

import numpy as np

from . import compare, dump, frame, quality
from .encoder import Config, PROGRESSION_CODES, encode
from .t1 import CBS_PTERM, CBS_RESET, CBS_SEGSYM, CBS_TERMALL, CBS_VCAUSAL

STYLE_NAMES = {
    'reset': CBS_RESET,
    'termall': CBS_TERMALL,
    'vcausal': CBS_VCAUSAL,
    'pterm': CBS_PTERM,
    'segsym': CBS_SEGSYM,
}


def parse_style(text):
    style = 0
    for name in filter(None, text.split(',')):
        if name in STYLE_NAMES:
            style |= STYLE_NAMES[name]
        else:
            style |= int(name, 0)
    return style


def parse_zero_blocks(text):
    blocks = set()
    for item in filter(None, text.split(',')):
        tile, k = item.split(':')
        blocks.add((int(tile), int(k)))
    return blocks


def parse_ranges(text):
    ranges = []
    for item in filter(None, text.split(',')):
        first, _, last = item.partition('-')
        ranges.append((int(first), int(last or first)))
    return ranges


def read_samples(path, width, height):
    words = np.fromfile(path, dtype='<u2')
    if words.size != width * height:
        sys.exit('%s holds %d samples, expected %d' % (path, words.size,
                                                      width * height))
    return words.reshape(height, width)


def check_tile_size(tile, levels):
    if tile & (tile - 1) or tile < (1 << levels):
        sys.exit('tile size %d must be a power of two of at least %d'
                 % (tile, 1 << levels))


def config_from(args):
    check_tile_size(args.tile, args.levels)
    qsteps = [int(n, 0) for n in args.qsteps.split(',') if n]
    layer_passes = [int(n) for n in args.layer_passes.split(',') if n]
    config = Config(width=args.width, height=args.height, tile=args.tile,
                    levels=args.levels, layers=args.layers,
                    layer_passes=layer_passes,
                    progression=PROGRESSION_CODES[args.progression],
                    style=parse_style(args.style), sop=args.sop, eph=args.eph,
                    zero_blocks=parse_zero_blocks(args.zero_blocks),
                    wavelet=args.wavelet, base_step=args.base_step,
                    steps=[(word >> 11 & 0x1F, word & 0x7FF) for word in qsteps],
                    reciprocals=[word >> 16 or None for word in qsteps],
                    rates=[int(n, 0) for n in args.rates.split(',') if n],
                    roi_enable=bool(args.roi), roi_shift=args.roi_shift,
                    roi_rects=[tuple(int(v) for v in r.split(',')) for r in args.roi],
                    omit_hh=args.omit_hh, drop_planes=args.drop_planes,
                    zero_rows=parse_ranges(args.zero_rows))
    if config.steps and len(config.steps) != 3 * config.levels + 1:
        sys.exit('--qsteps needs %d words' % (3 * config.levels + 1))
    return config


def command_encode(args):
    config = config_from(args)
    words = read_samples(args.input, args.width, args.height)
    start = time.time()

    def progress(tile):
        if not args.quiet:
            print('tile %d: %d blocks, %d bytes, %.1f s' % (
                tile.index, len(tile.blocks), len(tile.data), time.time() - start))

    result = encode(words, config, record_decisions=args.decisions,
                    progress=progress)
    if args.output:
        with open(args.output, 'wb') as out:
            out.write(result.codestream)
    if args.dump:
        dump.write_band(result, args.dump, args.decisions)
    if not args.quiet:
        print('codestream: %d bytes' % len(result.codestream))
    return 0


def command_compare(args):
    config = config_from(args)
    words = read_samples(args.input, args.width, args.height)
    result = encode(words, config)
    with open(args.codestream, 'rb') as stream:
        actual = stream.read()
    report = compare.compare(result, actual)
    for line in report:
        print(line)
    print('codestream %s the model' % ('differs from' if report else 'matches'))
    return 1 if report else 0


def command_frame(args):
    with open(args.registers) as text:
        settings = frame.FrameSettings(frame.parse_writes(text.read()))
    config = settings.config()
    bands = settings.bands
    if args.tdata:
        words = np.fromfile(args.tdata, dtype='<u8')
        if words.size != config.width * config.height:
            sys.exit('%s holds %d words, expected %d' % (args.tdata, words.size,
                                                         config.width * config.height))
        band_words = frame.split_pixel_words(words, config.width, config.height)
    else:
        if len(args.input) != len(bands):
            sys.exit('%d input files for the %d enabled bands' % (len(args.input), len(bands)))
        band_words = {band: read_samples(path, config.width, config.height)
                      for band, path in zip(bands, args.input)}
    os.makedirs(args.out_dir, exist_ok=True)
    start = time.time()
    for band in bands:
        def progress(tile, band=band):
            if not args.quiet:
                print('band %d tile %d: %d bytes, %.1f s' % (
                    band, tile.index, len(tile.data), time.time() - start), flush=True)

        result = encode(band_words[band], config, progress=progress)
        name = os.path.join(args.out_dir, 'band%d' % band)
        with open(name + '.j2k', 'wb') as out:
            out.write(result.codestream)
        with open(name + '.transfers', 'w') as out:
            out.write(''.join(line + '\n' for line in frame.transfer_lines(result)))
        if args.dump:
            dump.write_band(result, os.path.join(args.dump, 'band%d' % band))
        if not args.quiet:
            print('band %d: %d tiles, %d bytes' % (
                band, len(result.tiles), len(result.codestream)), flush=True)
    return 0


def command_accuracy(args):
    config = config_from(args)
    if config.wavelet == '53':
        sys.exit('accuracy compares the 9/7 paths; give --wavelet 97 or 97f')
    words = read_samples(args.input, args.width, args.height)
    reference = words.astype(np.int64) & 0xFFF
    results = []
    for wavelet in ('97', '97f'):
        config.wavelet = wavelet
        stream = encode(words, config).codestream
        value = quality.psnr(reference, quality.decode(stream, args.width, args.height))
        results.append(value)
        print('model %-4s %8d bytes  psnr %.3f dB' % (wavelet, len(stream), value), flush=True)
    if args.codestream:
        with open(args.codestream, 'rb') as stream:
            decoded = quality.decode(stream.read(), args.width, args.height)
        value = quality.psnr(reference, decoded)
        print('%s psnr %.3f dB, %+.3f dB from the floating-point model'
              % (args.codestream, value, value - results[1]))
    else:
        print('fixed-point path %+.3f dB from the floating-point model'
              % (results[0] - results[1]))
    return 0


def command_psnr(args):
    first = read_samples(args.first, args.width, args.height).astype(np.int64) & 0xFFF
    second = read_samples(args.second, args.width, args.height).astype(np.int64)
    second >>= args.shift
    value = quality.psnr(first, second)
    print('psnr inf' if value == float('inf') else 'psnr %.3f' % value)
    return 0


def add_band_options(command):
    command.add_argument('--width', type=int, required=True)
    command.add_argument('--height', type=int, required=True)
    command.add_argument('--tile', type=int, default=256)
    command.add_argument('--levels', type=int, default=5, choices=range(1, 6))
    command.add_argument('--layers', type=int, default=1, choices=range(1, 9))
    command.add_argument('--layer-passes', default='',
                         help='cumulative pass limit per layer, 0 for all remaining')
    command.add_argument('--progression', default='LRCP', choices=PROGRESSION_CODES)
    command.add_argument('--wavelet', default='53', choices=('53', '97', '97f'),
                         help='reversible 5/3, fixed-point 9/7 or floating-point 9/7')
    command.add_argument('--base-step', type=float, default=1.0,
                         help='9/7 step of a unit-norm subband')
    command.add_argument('--qsteps', default='',
                         help='QSTEP words (exponent in 15:11, mantissa in 10:0, reciprocal '
                         'in 31:16 or 0 for the nominal one), one per subband in QCD order')
    command.add_argument('--rates', default='',
                         help='cumulative rate of each layer in 1/256 bit per sample, 0 for all')
    command.add_argument('--style', default='',
                         help='code-block style: a number or names ' + ','.join(STYLE_NAMES))
    command.add_argument('--sop', action='store_true')
    command.add_argument('--eph', action='store_true')
    command.add_argument('--roi', action='append', default=[],
                         help='ROI rectangle x0,y0,x1,y1 (x1, y1 exclusive), up to four')
    command.add_argument('--roi-shift', type=int, default=15)
    command.add_argument('--omit-hh', action='store_true',
                         help='send level-1 HH blocks with zero passes')
    command.add_argument('--drop-planes', type=int, default=0,
                         help='code no pass below this bit-plane')
    command.add_argument('--zero-rows', default='',
                         help='image rows staged as zero, as first-last,...')
    command.add_argument('--zero-blocks', default='',
                         help='blocks sent with zero passes, as tile:k,...')
    command.add_argument('--in', dest='input', required=True)


def main(argv=None):
    parser = argparse.ArgumentParser(prog='ij2model')
    commands = parser.add_subparsers(dest='command', required=True)

    encoding = commands.add_parser('encode', help='encode one band')
    add_band_options(encoding)
    encoding.add_argument('--out', dest='output')
    encoding.add_argument('--dump', help='directory for intermediate results')
    encoding.add_argument('--decisions', action='store_true',
                          help='also dump the MQ decisions of every block')
    encoding.add_argument('--quiet', action='store_true')
    encoding.set_defaults(run=command_encode)

    comparison = commands.add_parser('compare', help='compare a codestream with the model')
    add_band_options(comparison)
    comparison.add_argument('codestream', help='codestream to check')
    comparison.set_defaults(run=command_compare)

    framing = commands.add_parser(
        'frame', help='expected codestreams of a frame from its register settings')
    framing.add_argument('--regs', dest='registers', required=True,
                         help='register writes, one name or offset and value per line')
    framing.add_argument('--in', dest='input', action='append', default=[],
                         help='16-bit words of an enabled band, in band order')
    framing.add_argument('--tdata', help='64-bit pixel input words of all four bands')
    framing.add_argument('--out-dir', required=True)
    framing.add_argument('--dump', help='directory for the dumps of every band')
    framing.add_argument('--quiet', action='store_true')
    framing.set_defaults(run=command_frame)

    accuracy = commands.add_parser(
        'accuracy', help='PSNR of the fixed-point and floating-point 9/7 after decoding')
    add_band_options(accuracy)
    accuracy.add_argument('codestream', nargs='?', help='codestream to rate as well')
    accuracy.set_defaults(run=command_accuracy)

    psnr = commands.add_parser('psnr', help='PSNR of a decoded band')
    psnr.add_argument('--width', type=int, required=True)
    psnr.add_argument('--height', type=int, required=True)
    psnr.add_argument('--shift', type=int, default=4,
                      help='right shift of the decoded words (4 for 16-bit output)')
    psnr.add_argument('first')
    psnr.add_argument('second')
    psnr.set_defaults(run=command_psnr)

    args = parser.parse_args(argv)
    return args.run(args)
