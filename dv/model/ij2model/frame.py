# Frame settings from registers

import re
import zlib

import numpy as np

from .encoder import Config, encode

# shadow set offsets
IMG_SIZE = 0x100
TILING = 0x104
CODING = 0x108
ROI_SHIFT = 0x10C
ROI_RECT = 0x110
LAYER_RATE = 0x130
QSTEP = 0x150
NUM_BANDS = 4
NUM_RECTS = 4
NUM_LAYER_RATES = 8
NUM_QSTEPS = 16

RESET_VALUES = {IMG_SIZE: 256 | 256 << 16, TILING: 1 << 12 | 5 << 4, CODING: 0x1}
NAMES = {'IMG_SIZE': IMG_SIZE, 'TILING': TILING, 'CODING': CODING, 'ROI_SHIFT': ROI_SHIFT}
ARRAYS = {'ROI_RECT': (ROI_RECT, 8, NUM_RECTS), 'LAYER_RATE': (LAYER_RATE, 4, NUM_LAYER_RATES),
          'QSTEP': (QSTEP, 4, NUM_QSTEPS)}


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


class FrameSettings:
    """The shadow set of one frame, from reset values and register writes."""

    def __init__(self, writes=()):
        self.registers = dict(RESET_VALUES)
        items = writes.items() if isinstance(writes, dict) else writes
        for offset, value in items:
            self.registers[offset] = value & 0xFFFFFFFF

    def read(self, offset):
        return self.registers.get(offset, 0)

    @property
    def bands(self):
        coding = self.read(CODING)
        return [band for band in range(NUM_BANDS) if coding >> band & 1]

    def config(self):
        size = self.read(IMG_SIZE)
        tiling = self.read(TILING)
        coding = self.read(CODING)
        levels = field(tiling, 4, 3)
        layers = field(tiling, 12, 4)
        width, height = field(size, 0, 15), field(size, 16, 15)
        if not 1 <= levels <= 5 or not 1 <= layers <= 8:
            raise ValueError('TILING gives %d levels and %d layers' % (levels, layers))
        if not (1 <= width <= 16384 and 1 <= height <= 16384):
            raise ValueError('IMG_SIZE gives %d x %d' % (width, height))
        wavelet = '97' if field(tiling, 8, 1) else '53'
        rectangles = []
        for index in range(NUM_RECTS):
            start = self.read(ROI_RECT + 8 * index)
            end = self.read(ROI_RECT + 8 * index + 4)
            rectangles.append((field(start, 0, 15), field(start, 16, 15),
                               field(end, 0, 15), field(end, 16, 15)))
        qsteps = [self.read(QSTEP + 4 * index) for index in range(3 * levels + 1)]
        return Config(
            width=width, height=height,
            tile=256 << field(tiling, 0, 2), levels=levels, layers=layers,
            progression=2 if field(tiling, 9, 1) else 0,
            style=field(coding, 8, 6), sop=bool(field(coding, 16, 1)),
            eph=bool(field(coding, 17, 1)), drop_planes=field(coding, 20, 4),
            omit_hh=bool(field(coding, 24, 1)), pad=bool(field(coding, 25, 1)),
            roi_enable=bool(field(coding, 26, 1)),
            roi_shift=field(self.read(ROI_SHIFT), 0, 5), roi_rects=rectangles,
            rates=[field(self.read(LAYER_RATE + 4 * layer), 0, 16) for layer in range(layers)],
            wavelet=wavelet,
            steps=[(field(word, 11, 5), field(word, 0, 11)) for word in qsteps]
            if wavelet == '97' else [],
            reciprocals=[field(word, 16, 16) for word in qsteps] if wavelet == '97' else [])


def parse_writes(text):
    """Register writes from text lines of a name or offset and a value."""
    writes = []
    for line in text.splitlines():
        tokens = line.split('#', 1)[0].split()
        if not tokens:
            continue
        name, values = tokens[0].upper(), [int(v, 0) for v in tokens[1:]]
        match = re.fullmatch(r'([A-Z_]+?)(\d+)', name)
        if name in NAMES:
            offsets = [NAMES[name]]
        elif match and match.group(1) in ARRAYS:
            base, stride, count = ARRAYS[match.group(1)]
            index = int(match.group(2))
            if index >= count:
                raise ValueError('%s has %d entries' % (match.group(1), count))
            offsets = [base + stride * index]
            if match.group(1) == 'ROI_RECT':
                offsets.append(offsets[0] + 4)
        else:
            offsets = [int(tokens[0], 0)]
        if len(values) != len(offsets):
            raise ValueError('%s takes %d value(s): %s' % (tokens[0], len(offsets), line))
        writes += zip(offsets, values)
    return writes


def split_pixel_words(words, width, height):
    """Per-band sample words from 64-bit input words, band b in bits 16b+15:16b."""
    words = np.asarray(words, dtype=np.uint64).reshape(height, width)
    return [((words >> np.uint64(16 * band)) & np.uint64(0xFFFF)).astype(np.uint16)
            for band in range(NUM_BANDS)]


def transfers(codestream, result):
    """The output transfers of a band, one per tile-part, as tlast delimits them."""
    pieces = [tile.data for tile in result.tiles]
    pieces[0] = result.header + pieces[0]
    pieces[-1] = pieces[-1] + codestream[-2:]
    return pieces


def encode_frame(writes, band_words, progress=None):
    """Expected results of every enabled band; band_words maps a band to its words."""
    settings = FrameSettings(writes)
    config = settings.config()
    results = {}
    for band in settings.bands:
        words = np.asarray(band_words[band]).reshape(config.height, config.width)
        results[band] = encode(words, config, progress=progress)
    return results


def transfer_lines(result):
    lines = []
    for index, piece in enumerate(transfers(result.codestream, result)):
        lines.append('transfer %d %d %08x' % (index, len(piece), zlib.crc32(piece)))
    return lines
