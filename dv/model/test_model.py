# Reference model self-check

import argparse
import math
import os
import re
import shutil
import struct
import subprocess
import sys
import time
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ij2model import codestream, dwt as dwt_module, mq, t1, t2  # noqa: E402
from ij2model.compare import split_tile_parts  # noqa: E402
from ij2model.blocks import BLOCK_SIZE  # noqa: E402
from ij2model.dwt import decompose, level_shift, reconstruct  # noqa: E402
from ij2model.encoder import Config, encode  # noqa: E402

WORK = 'build/model'
TESTS = []


def test(function):
    TESTS.append(function)
    return function


class CheckFailure(AssertionError):
    """A failed check with the name that a KNOWN_ISSUES entry gives it."""

    def __init__(self, check, text):
        super().__init__(text)
        self.check = check


# Image generators

def noise(width, height, seed):
    rng = np.random.default_rng(seed)
    return rng.integers(0, 4096, (height, width)).astype(np.uint16)


def gradient(width, height):
    y, x = np.mgrid[0:height, 0:width]
    return ((x * 7 + y * 3) % 4096).astype(np.uint16)


def smooth(width, height, seed):
    rng = np.random.default_rng(seed)
    y, x = np.mgrid[0:height, 0:width]
    scene = (2048 + 1500 * np.sin(x / 37.0) * np.cos(y / 23.0)
             + 300 * np.sin((x + 2 * y) / 5.0) + rng.normal(0, 12, (height, width)))
    return scene.clip(0, 4095).astype(np.uint16)


def flat(width, height, value):
    return np.full((height, width), value, dtype=np.uint16)


# Decoding and checks

def decode(codestream, width, height, name):
    """Decode with the ffmpeg JPEG2000 decoder; returns 12-bit samples."""
    os.makedirs(WORK, exist_ok=True)
    source = os.path.join(WORK, name + '.j2k')
    target = os.path.join(WORK, name + '.raw')
    with open(source, 'wb') as out:
        out.write(codestream)
    if os.path.exists(target):
        os.remove(target)
    run = subprocess.run(
        ['ffmpeg', '-nostdin', '-loglevel', 'error', '-y', '-f', 'j2k_pipe',
         '-c:v', 'jpeg2000', '-i', source, '-f', 'rawvideo', '-pix_fmt',
         'gray16le', target], capture_output=True, text=True)
    assert run.returncode == 0, 'ffmpeg failed: ' + run.stderr.strip()
    words = np.fromfile(target, dtype='<u2')
    assert words.size == width * height, 'decoded %d samples, expected %d' % (
        words.size, width * height)

    # ffmpeg places the 12 bits at the top of its 16-bit output
    assert not (words & 0xF).any(), 'decoded words have low bits set'
    return (words >> 4).reshape(height, width)


def check_codeword(block, shift=0, lowest_plane=0):
    code = block.code
    codeword = code.codeword
    values = np.abs(block.coefficients)
    if block.roi_mask is not None:
        values = np.where(block.roi_mask, values << shift, values)
    magnitude = int(values.max()) if values.size else 0
    assert code.zbp == block.mb - magnitude.bit_length(), 'block %d zbp' % block.k
    planes = max(magnitude.bit_length() - lowest_plane, 0)
    if planes == 0:
        assert not code.passes and not codeword, 'block %d coded passes' % block.k
        return
    assert len(code.passes) == 3 * planes - 2, (
        'block %d has %d passes' % (block.k, len(code.passes)))
    assert codeword[-1] != 0xFF, 'block %d codeword ends with 0xFF' % block.k
    for position in range(len(codeword) - 1):
        if codeword[position] == 0xFF:
            assert codeword[position + 1] <= 0x8F, (
                'block %d byte 0x%02x after 0xFF at %d'
                % (block.k, codeword[position + 1], position))
    lengths = [entry.length for entry in code.passes]
    assert all(a <= b for a, b in zip(lengths, lengths[1:])), (
        'block %d pass lengths decrease' % block.k)
    assert lengths[-1] == len(codeword), 'block %d last length' % block.k
    for p, length in enumerate(lengths[:-1]):
        assert length == 0 or codeword[length - 1] != 0xFF, (
            'block %d pass %d length %d ends on 0xFF' % (block.k, p, length))
    for entry in code.passes:
        assert entry.crc == zlib.crc32(codeword[:entry.length]), (
            'block %d pass CRC' % block.k)


def check_distortion(block):
    """Below 128 the tables are exact, so the decrements add up to the energy."""
    magnitudes = np.abs(block.coefficients).astype(np.int64)
    if not magnitudes.any() or magnitudes.max() >= 128:
        return False
    total = sum(entry.distortion << (2 * entry.plane) for entry in block.code.passes)
    expected = 8192 * int((magnitudes ** 2).sum()) - 2048 * int(np.count_nonzero(magnitudes))
    assert total == expected, 'block %d distortion %d, expected %d' % (
        block.k, total, expected)
    return True


def parse_codestream(codestream, config):
    """Walk the markers and check the main header and every tile-part."""
    assert codestream[:2] == b'\xff\x4f', 'no SOC'
    position = 2
    markers = []
    while True:
        marker, length = struct.unpack_from('>HH', codestream, position)
        if marker == 0xFF90:
            break
        markers.append((marker, codestream[position + 4:position + 2 + length]))
        position += 2 + length
    assert [m for m, _ in markers][:3] == [0xFF51, 0xFF52, 0xFF5C], 'main header order'
    siz = struct.unpack_from('>HIIIIIIIIH', markers[0][1])
    assert siz == (0, config.width, config.height, 0, 0, config.tile, config.tile,
                   0, 0, 1), 'SIZ %r' % (siz,)
    assert markers[0][1][-3:] == b'\x0b\x01\x01', 'SIZ component'
    cod = markers[1][1]
    assert cod[0] == (2 if config.sop else 0) | (4 if config.eph else 0), 'Scod'
    assert cod[1] == config.progression and struct.unpack_from('>H', cod, 2)[0] == config.layers
    reversible = config.wavelet == '53'
    assert tuple(cod[5:10]) == (config.levels, 4, 4, config.style, int(reversible)), 'SPcod'
    qcd = markers[2][1]
    if reversible:
        assert len(qcd) == 2 + 3 * config.levels and qcd[0] == 0x40, 'QCD length'
        assert qcd[1] == 12 << 3 and set(qcd[2::3]) == {13 << 3}, 'QCD exponents'
        assert set(qcd[4::3]) == {14 << 3}, 'QCD HH exponents'
    else:
        assert len(qcd) == 3 + 6 * config.levels and qcd[0] == 0x42, 'QCD length'
        steps = [(word >> 11, word & 0x7FF) for word in struct.unpack('>%dH' % (len(qcd) // 2),
                                                                     qcd[1:])]
        assert steps == config.quant_steps(), 'QCD steps'

    tiles = 0
    columns = -(-config.width // config.tile)
    rows = -(-config.height // config.tile)
    while codestream[position:position + 2] == b'\xff\x90':
        _, lsot, isot, psot, tpsot, tnsot = struct.unpack_from('>HHHIBB', codestream,
                                                             position)
        assert (lsot, isot, tpsot, tnsot) == (10, tiles, 0, 1), 'SOT fields'
        assert codestream[position + 12:position + 14] == b'\xff\x93', 'no SOD'
        body = codestream[position + 14:position + psot]
        if config.sop:
            count = 0
            offset = 0
            while True:
                offset = body.find(b'\xff\x91\x00\x04', offset)
                if offset < 0:
                    break
                assert struct.unpack_from('>H', body, offset + 4)[0] == count, 'Nsop'
                count += 1
                offset += 6
            assert count == config.layers * (config.levels + 1), 'SOP count %d' % count
        position += psot
        tiles += 1
    assert tiles == columns * rows, 'tile-part count %d' % tiles
    assert codestream[position:] == b'\xff\xd9', 'EOC not at the end'


def lossless_case(name, image, **options):
    height, width = image.shape
    config = Config(width=width, height=height, **options)
    start = time.time()
    result = encode(image, config)
    elapsed = time.time() - start
    parse_codestream(result.codestream, config)
    exact = 0
    for tile in result.tiles:
        for block in tile.blocks:
            check_codeword(block, config.roi_shift)
            if block.roi_mask is None:
                exact += check_distortion(block)
    decoded = decode(result.codestream, width, height, name)
    wrong = int(np.count_nonzero(decoded != (image & 0xFFF)))
    assert wrong == 0, '%d of %d samples differ after decoding' % (wrong, image.size)
    return '%d bytes, %d tiles, encode %.1f s, %d blocks with exact distortion' % (
        len(result.codestream), len(result.tiles), elapsed, exact)


class MQDecoder:
    """Decoder of T.800 Annex C.3, reading 0xFF bytes past the end of its segment."""

    def __init__(self, data):
        self.data = data
        self.position = 0
        self.index = mq.initial_states()
        self.mps = [0] * mq.NUM_CONTEXTS

    def byte(self, position):
        return self.data[position] if position < len(self.data) else 0xFF

    def start(self, segment_start):
        self.position = segment_start
        self.c = self.byte(self.position) << 16
        self.byte_in()
        self.c <<= 7
        self.ct -= 7
        self.a = 0x8000

    def byte_in(self):
        if self.byte(self.position) == 0xFF:
            if self.byte(self.position + 1) > 0x8F:
                self.c += 0xFF00
                self.ct = 8
            else:
                self.position += 1
                self.c += self.byte(self.position) << 9
                self.ct = 7
        else:
            self.position += 1
            self.c += self.byte(self.position) << 8
            self.ct = 8

    def decode(self, cx):
        i = self.index[cx]
        qe = mq.QE[i]
        self.a -= qe
        if (self.c >> 16) < qe:
            if self.a < qe:
                bit = self.mps[cx]
                self.index[cx] = mq.NMPS[i]
            else:
                bit = 1 - self.mps[cx]
                if mq.SWITCH[i]:
                    self.mps[cx] = 1 - self.mps[cx]
                self.index[cx] = mq.NLPS[i]
            self.a = qe
        else:
            self.c -= qe << 16
            if self.a & 0x8000:
                return self.mps[cx]
            if self.a < qe:
                bit = 1 - self.mps[cx]
                if mq.SWITCH[i]:
                    self.mps[cx] = 1 - self.mps[cx]
                self.index[cx] = mq.NLPS[i]
            else:
                bit = self.mps[cx]
                self.index[cx] = mq.NMPS[i]
        while True:
            if self.ct == 0:
                self.byte_in()
            self.a <<= 1
            self.c = (self.c << 1) & 0xFFFFFFFF
            self.ct -= 1
            if self.a & 0x8000:
                return bit


def check_decisions(code, style):
    """Decode the codeword segment by segment and compare with the decisions."""
    decoder = MQDecoder(code.codeword)
    terminated = style & t1.CBS_TERMALL
    decoder.start(0)
    decision = 0
    segment_start = 0
    for p, entry in enumerate(code.passes):
        if terminated:
            decoder.data = code.codeword[:entry.length]
            decoder.start(segment_start)
            segment_start = entry.length
        while decision < entry.decisions:
            cx, bit = code.decisions[decision]
            assert decoder.decode(cx) == bit, 'style 0x%02x decision %d of pass %d' % (
                style, decision, p)
            decision += 1
        if style & t1.CBS_RESET:
            decoder.index = mq.initial_states()
            decoder.mps = [0] * mq.NUM_CONTEXTS
    assert decision == len(code.decisions)


# Unit checks

@test
def mq_reference_sequence():
    # the arithmetic coder test sequence of ITU-T T.88, Annex H.2, one context from state 0
    data = bytes.fromhex('00020051000000c0035287 2aaaaaaaaa82c02000fcd79ef6bf7fed904f46a3bf'
                         .replace(' ', ''))
    expected = bytes.fromhex('84c73bfce1a1430402200000410dbb86f4317fff88ff37471adb6adf')
    coder = mq.MQEncoder()
    coder.index[0] = 0
    for byte in data:
        for shift in range(7, -1, -1):
            coder.encode((byte >> shift) & 1, 0)
    coder.flush()
    assert bytes(coder.out) == expected, bytes(coder.out).hex()


@test
def mq_decoder_agrees():
    image = smooth(140, 130, 60)
    styles = (0, t1.CBS_TERMALL, t1.CBS_PTERM, t1.CBS_TERMALL | t1.CBS_PTERM,
              t1.CBS_SEGSYM | t1.CBS_RESET | t1.CBS_VCAUSAL, 0x3E)
    blocks = decisions = 0
    for style in styles:
        config = Config(width=140, height=130, levels=2, style=style)
        for tile in encode(image, config, record_decisions=True).tiles:
            for block in tile.blocks:
                check_decisions(block.code, style)
                blocks += 1
                decisions += len(block.code.decisions)
    return '%d blocks, %d decisions in %d styles' % (blocks, decisions, len(styles))


@test
def truncated_passes_decode():
    # every prefix of L_p bytes, padded with 0xFF, must give back the passes up to p
    checked = backed_off = 0
    cases = ((61, noise(64, 64, 61), 0), (62, smooth(128, 64, 62), 0),
             (20, noise(64, 64, 20), 0), (22, noise(64, 64, 22), t1.CBS_PTERM),
             (26, noise(64, 64, 26), t1.CBS_SEGSYM), (27, noise(64, 64, 27), t1.CBS_VCAUSAL))
    for seed, image, style in cases:
        result = encode(image, Config(width=image.shape[1], height=image.shape[0],
                                      levels=1, style=style), record_decisions=True)
        for block in result.tiles[0].blocks:
            code = block.code
            for p, entry in enumerate(code.passes[:-1]):
                natural = min(entry.bytes_out + 3, len(code.codeword))
                if entry.length != natural:
                    assert entry.length == natural - 1 and code.codeword[natural - 1] == 0xFF, (
                        'seed %d block %d pass %d length %d' % (seed, block.k, p, entry.length))
                    backed_off += 1
                decoder = MQDecoder(code.codeword[:entry.length])
                decoder.start(0)
                for number, (cx, bit) in enumerate(code.decisions[:entry.decisions]):
                    assert decoder.decode(cx) == bit, (
                        'seed %d block %d truncated after pass %d: decision %d'
                        % (seed, block.k, p, number))
                checked += 1
    assert backed_off, 'no pass length backed off from a 0xFF byte'
    return '%d truncation points, %d backed off from 0xFF' % (checked, backed_off)


@test
def mq_tables():
    for table in (mq.QE, mq.NMPS, mq.NLPS, mq.SWITCH):
        assert len(table) == 47
    assert all(0 <= n < 47 for n in mq.NMPS + mq.NLPS)
    assert [i for i, s in enumerate(mq.SWITCH) if s] == [0, 6, 14]
    assert mq.initial_states() == [4] + [0] * 16 + [3, 46]


@test
def distortion_tables():
    def round_away(value):
        return int(math.copysign(math.floor(abs(value) + 0.5), value))

    for i in range(128):
        x = 1 + i / 128
        assert t1.SIG_DIST[i] == round_away(8192 * (x * x - (x - 1.5) ** 2)), i
    for i in range(256):
        x = i / 128
        b = i >> 7
        assert t1.REF_DIST[i] == round_away(8192 * ((x - 1) ** 2 - (x - 0.5 - b) ** 2)), i


@test
def dwt_inverse():
    rng = np.random.default_rng(5)
    shapes = [(1, 1), (1, 2), (2, 1), (3, 5), (17, 1), (1, 33), (64, 64), (65, 63),
              (257, 130), (31, 256)]
    for height, width in shapes:
        for levels in (1, 3, 5):
            tile = rng.integers(-2048, 2048, (height, width))
            subbands = decompose(tile, levels)
            assert np.array_equal(reconstruct(subbands, levels), tile), (height, width)
    return '%d shapes at 1, 3 and 5 levels' % len(shapes)


@test
def subband_sizes():
    for width, height, levels in ((256, 256, 5), (1, 7, 5), (13, 1, 3), (129, 67, 4)):
        subbands = decompose(np.zeros((height, width), dtype=np.int64), levels)
        w, h = width, height
        expected = []
        for level in range(1, levels + 1):
            expected.append([(w // 2, (h + 1) // 2), ((w + 1) // 2, h // 2), (w // 2, h // 2)])
            w, h = (w + 1) // 2, (h + 1) // 2
        sizes = [(w, h)] + [size for group in reversed(expected) for size in group]
        assert [(s.width, s.height) for s in subbands] == sizes, (width, height)
        assert [s.res for s in subbands] == [0] + [r for r in range(1, levels + 1) for _ in range(3)]


@test
def block_numbering():
    from ij2model.blocks import partition
    subbands = decompose(np.zeros((256, 200), dtype=np.int64), 2)
    blocks, _ = partition(subbands)
    k = 0
    for subband in subbands:
        for by in range(-(-subband.height // BLOCK_SIZE)):
            for bx in range(-(-subband.width // BLOCK_SIZE)):
                block = blocks[k]
                assert (block.k, block.res, block.orient, block.x0, block.y0) == (
                    k, subband.res, subband.orient, bx * 64, by * 64)
                assert block.width == min(64, subband.width - bx * 64)
                k += 1
    assert k == len(blocks)
    return '%d blocks' % k


@test
def level_shift_ignores_upper_bits():
    words = np.array([0x0000, 0x0800, 0x0FFF, 0xF000, 0xABCD], dtype=np.uint16)
    assert level_shift(words).tolist() == [-2048, 0, 2047, -2048, 0xBCD - 2048]


# Lossless through the decoder

@test
def noise_one_level():
    return lossless_case('noise_64', noise(64, 64, 1), levels=1)


@test
def noise_512_five_levels():
    start = time.time()
    summary = lossless_case('noise_512', noise(512, 512, 2), levels=5)
    assert time.time() - start < 60, 'a 512 x 512 band took over a minute'
    return summary


@test
def gradient_512():
    return lossless_case('gradient_512', gradient(512, 512), levels=5)


@test
def smooth_scene():
    return lossless_case('smooth', smooth(300, 260, 3), levels=5)


@test
def flat_mid_scale():
    return lossless_case('flat', flat(300, 300, 2048), levels=5)


@test
def all_zero_words():
    return lossless_case('zero', flat(128, 96, 0), levels=3)


@test
def upper_bits_ignored():
    rng = np.random.default_rng(7)
    return lossless_case('upper', rng.integers(0, 65536, (40, 70)).astype(np.uint16), levels=2)


@test
def edge_tiles_down_to_one_sample():
    return lossless_case('edges', smooth(513, 257, 4), levels=5, tile=256)


@test
def one_sample():
    return lossless_case('one', noise(1, 1, 8), levels=5)


@test
def one_column():
    return lossless_case('column', noise(1, 300, 9), levels=5)


@test
def one_row():
    return lossless_case('row', noise(300, 1, 10), levels=5)


@test
def odd_size_one_level():
    return lossless_case('odd', smooth(257, 300, 11), levels=1)


@test
def tile_512():
    return lossless_case('tile512', smooth(600, 520, 12), levels=3, tile=512)


@test
def small_tiles():
    return lossless_case('small_tiles', smooth(100, 90, 13), levels=5, tile=32)


# Packet options

@test
def sop_eph():
    return lossless_case('sop_eph', smooth(300, 200, 14), levels=5, sop=True, eph=True)


@test
def rpcl():
    return lossless_case('rpcl', smooth(300, 200, 15), levels=4, progression=2)


@test
def three_layers_lrcp():
    return lossless_case('layers_lrcp', smooth(300, 200, 16), levels=5, layers=3,
                         layer_passes=[1, 4, 0])


@test
def three_layers_rpcl_sop_eph():
    return lossless_case('layers_rpcl', smooth(300, 200, 17), levels=5, layers=3,
                         layer_passes=[2, 7, 0], progression=2, sop=True, eph=True)


@test
def eight_layers():
    return lossless_case('layers8', noise(150, 140, 18), levels=3, layers=8,
                         layer_passes=[1, 2, 3, 5, 8, 13, 21, 0])


# Code-block styles

@test
def style_termall():
    return lossless_case('termall', smooth(200, 150, 19), levels=3, style=t1.CBS_TERMALL)


@test
def style_vcausal():
    return lossless_case('vcausal', smooth(200, 150, 20), levels=3, style=t1.CBS_VCAUSAL)


@test
def style_segsym():
    return lossless_case('segsym', smooth(200, 150, 21), levels=3, style=t1.CBS_SEGSYM)


@test
def style_reset():
    return lossless_case('reset', smooth(200, 150, 22), levels=3, style=t1.CBS_RESET)


@test
def style_pterm():
    return lossless_case('pterm', noise(120, 100, 23), levels=2, style=t1.CBS_PTERM)


@test
def style_all_layers():
    style = t1.CBS_TERMALL | t1.CBS_PTERM | t1.CBS_SEGSYM | t1.CBS_VCAUSAL
    return lossless_case('styles', smooth(200, 150, 24), levels=4, style=style,
                         layers=2, layer_passes=[3, 0], sop=True, eph=True)


# Irreversible path and rate control

def psnr(reference, decoded):
    error = np.mean((reference.astype(np.float64) - decoded) ** 2)
    return float('inf') if error == 0 else 10 * math.log10(4095.0 ** 2 / error)


def last_hull_point(block, zero_blocks):
    from ij2model.ratecontrol import block_hull
    hull = [] if block.k in zero_blocks else block_hull(block)
    return hull[-1].passes if hull else 0


def rate_case(name, image, minimum_psnr, region_psnr=None, **options):
    from ij2model.ratecontrol import layer_budgets
    height, width = image.shape
    config = Config(width=width, height=height, **options)
    result = encode(image, config)
    parse_codestream(result.codestream, config)
    used = []
    small = []
    runs = []
    for tile in result.tiles:
        for block in tile.blocks:
            if config.omit_hh and block.level == 1 and block.orient == t1.SB_HH:
                assert block.code.zbp == block.mb and not block.code.passes, 'omitted block'
                continue
            check_codeword(block, config.roi_shift, config.drop_planes)
        budgets = layer_budgets(config.layer_rates(), tile.width * tile.height)
        if config.wavelet != '97f' and any(config.layer_rates()):
            runs.append(tile.rate.measurements)
            assert tile.rate.measurements <= 3 and tile.rate.searches <= 4, (
                'tile %d: %d sizing runs, %d searches' % (
                    tile.index, tile.rate.measurements, tile.rate.searches))
        for layer, budget in enumerate(budgets):
            size = 14 + sum(len(p.data) for p in tile.packets if p.layer <= layer)
            if budget is None:
                continue
            assert size <= budget, 'tile %d layer %d: %d bytes over %d' % (
                tile.index, layer, size, budget)

            # A layer with every hull point taken cannot fill its budget. Below 1,000 bytes 2 %
            # is less than the header cost of one segment, so those layers are only reported.
            complete = all(tile.allocation[b.k][layer] >= last_hull_point(b, tile.zero_blocks)
                           for b in tile.blocks)
            if not complete:
                (used if budget >= 1000 else small).append(size / budget)
    decoded = decode(result.codestream, width, height, name)
    quality = psnr(image & 0xFFF, decoded)
    assert quality >= minimum_psnr, 'PSNR %.2f dB below %.1f' % (quality, minimum_psnr)
    if region_psnr:
        x0, y0, x1, y1 = config.roi_rects[0]
        inside = psnr(image[y0:y1, x0:x1] & 0xFFF, decoded[y0:y1, x0:x1])
        assert inside >= region_psnr, 'ROI PSNR %.2f dB below %.1f' % (inside, region_psnr)
    if used and min(used) < 0.98:
        raise CheckFailure('budget_use', 'a layer uses only %.1f %% of its budget' % (100 * min(used)))
    detail = '%d bytes, PSNR %.2f dB, budget use %s' % (
        len(result.codestream), quality,
        'none' if not used else '%.1f to %.1f %%' % (100 * min(used), 100 * max(used)))
    if small:
        detail += ', layers under 1,000 bytes %.1f to %.1f %%' % (100 * min(small),
                                                                  100 * max(small))
    if runs:
        detail += ', up to %d sizing runs' % max(runs)
    return detail


@test
def irreversible_all_passes():
    return rate_case('i97_all', smooth(300, 260, 30), 75.0, levels=5, wavelet='97f')


@test
def irreversible_3_75():
    return rate_case('i97_375', smooth(512, 512, 31), 60.0, levels=5, wavelet='97f',
                     rates=[int(12 * 256 / 3.75)])


@test
def irreversible_7_5():
    return rate_case('i97_75', smooth(512, 300, 32), 50.0, levels=5, wavelet='97f',
                     rates=[int(12 * 256 / 7.5)])


@test
def irreversible_layers():
    return rate_case('i97_layers', smooth(300, 300, 33), 75.0, levels=4, wavelet='97f',
                     layers=3, rates=[100, 400, 0], sop=True, eph=True, progression=2)


@test
def reversible_at_a_rate():
    return rate_case('r53_rate', smooth(300, 260, 34), 45.0, levels=5, rates=[400])


@test
def irreversible_one_sample_edges():
    return rate_case('i97_edges', noise(257, 129, 35), 15.0, levels=5, wavelet='97f',
                     rates=[600])


# Fixed-point 9/7 path

Q14_STEPS = ((-25987, 'odd'), (-868, 'even'), (14466, 'odd'), (7266, 'even'))


def lift_fixed_reference(values, largest=None):
    """One 9/7 analysis step written sample by sample from the specification."""
    y = list(values)
    n = len(y)
    if n == 1:
        return y, []

    def at(i):
        # whole-sample symmetric extension
        if i < 0:
            i = -i
        if i >= n:
            i = 2 * (n - 1) - i
        return y[i]

    for multiplier, parity in Q14_STEPS:
        for i in range(1 if parity == 'odd' else 0, n, 2):
            total = at(i - 1) + at(i + 1)
            y[i] = y[i] + ((multiplier * total + 8192) >> 14)
            if largest is not None:
                largest['sum'] = max(largest['sum'], abs(total))
                largest['value'] = max(largest['value'], abs(y[i]))
    for i in range(n):
        y[i] = (((20155 if i % 2 else 13318) * y[i]) + 8192) >> 14
    return y[0::2], y[1::2]


def decompose_fixed_reference(samples, levels, largest=None):
    """Subbands in codestream order, vertical steps first at every level."""
    band = [[int(v) * 16 for v in row] for row in samples]
    details = []
    for _ in range(levels):
        height, width = len(band), len(band[0])
        low = [[0] * width for _ in range((height + 1) // 2)]
        high = [[0] * width for _ in range(height // 2)]
        for x in range(width):
            column_low, column_high = lift_fixed_reference([band[y][x] for y in range(height)],
                                                           largest)
            for y, value in enumerate(column_low):
                low[y][x] = value
            for y, value in enumerate(column_high):
                high[y][x] = value
        ll, hl = zip(*(lift_fixed_reference(row, largest) for row in low))
        lh, hh = zip(*(lift_fixed_reference(row, largest) for row in high)) if high else ((), ())
        details.append((hl, lh, hh))
        band = [list(row) for row in ll]
    subbands = [band]
    for hl, lh, hh in reversed(details):
        subbands += [[list(row) for row in hl], [list(row) for row in lh],
                     [list(row) for row in hh]]
    return subbands


@test
def fixed_97_lifting():
    rng = np.random.default_rng(70)
    shapes = [(1, 1), (1, 2), (2, 1), (3, 5), (17, 1), (1, 33), (64, 65), (33, 18), (40, 7)]
    largest_error = 0.0
    for height, width in shapes:
        for levels in (1, 2, 5):
            tile = rng.integers(-2048, 2048, (height, width))
            model = decompose(tile, levels, wavelet='97')
            reference = decompose_fixed_reference(tile.tolist(), levels)
            for number, (subband, expected) in enumerate(zip(model, reference)):
                values = subband.transform.tolist()
                if subband.transform.size == 0:
                    continue
                assert values == expected, 'shape %dx%d, %d levels, subband %d' % (
                    width, height, levels, number)
            floating = decompose(tile, levels, wavelet='97f')
            for fixed, exact in zip(model, floating):
                if fixed.transform.size:
                    largest_error = max(largest_error, float(
                        np.abs(fixed.transform / 16.0 - exact.transform).max()))
    assert largest_error < 1.0, 'fixed-point transform %.3f from floating point' % largest_error
    return '%d shapes bit-exact, largest distance from floating point %.3f' % (
        len(shapes), largest_error)


def lifting_bounds(length, levels):
    """Largest L1 norm of any lifting value and neighbor sum at each level, per input."""
    low = np.eye(length)
    values = []
    sums = []
    finals = []
    weights = ((dwt_module.ALPHA, dwt_module.BETA), (dwt_module.GAMMA, dwt_module.DELTA))
    for _ in range(levels):
        n = low.shape[0]
        even = low[0::2].copy()
        odd = low[1::2].copy()
        level_values = [np.abs(low).sum(axis=1).max()]
        level_sums = []
        for odd_weight, even_weight in weights:
            left, right = dwt_module._neighbors_of_odd(even, n)
            level_sums.append(np.abs(left + right).sum(axis=1).max())
            odd = odd + odd_weight * (left + right)
            level_values.append(np.abs(odd).sum(axis=1).max())
            left, right = dwt_module._neighbors_of_even(odd, n)
            level_sums.append(np.abs(left + right).sum(axis=1).max())
            even = even + even_weight * (left + right)
            level_values.append(np.abs(even).sum(axis=1).max())
        odd = odd * dwt_module.KAPPA
        even = even / dwt_module.KAPPA
        level_values += [np.abs(odd).sum(axis=1).max(), np.abs(even).sum(axis=1).max()]
        values.append(max(level_values))
        sums.append(max(level_sums))
        finals.append(max(np.abs(even).sum(axis=1).max(), np.abs(odd).sum(axis=1).max()))
        low = even
    return values, sums, finals


@test
def fixed_97_value_range():
    # bound every lifting value over all inputs by the L1 norm of its linear function
    levels = 5
    values, sums, finals = lifting_bounds(1024, levels)
    peak = 2048 * 16
    slack = 64
    largest_value = largest_sum = 0.0
    low_norm = 1.0
    for level in range(levels):
        # vertical steps act on columns of the previous LL, horizontal on rows of their result
        vertical_value = values[level] * low_norm
        vertical_sum = sums[level] * low_norm
        horizontal_value = finals[level] * values[level]
        horizontal_sum = finals[level] * sums[level]
        largest_value = max(largest_value, vertical_value, horizontal_value)
        largest_sum = max(largest_sum, vertical_sum, horizontal_sum)
        low_norm = np.abs(lifting_low_rows(1024, level + 1)).sum(axis=1).max()
    largest_value = peak * largest_value + slack
    largest_sum = peak * largest_sum + slack
    assert largest_value < 1 << 20, 'a lifting value can reach %d' % largest_value
    assert largest_sum < 1 << 20, 'a neighbor sum can reach %d' % largest_sum

    # a full-scale tile with the signs of the worst level-1 neighbor sum nearly reaches the bound
    signs = worst_case_signs(48, 1)
    tile = np.where(signs > 0, 2047, -2048)
    reached = {'sum': 0, 'value': 0}
    decompose_fixed_reference(tile.tolist(), 1, reached)
    assert reached['sum'] > 0.99 * (finals[0] * sums[0] * peak), 'worst case %d' % reached['sum']
    return ('lifting values below %d (%.2f bits), neighbor sums below %d (%.2f bits), '
            'a 48 x 48 level-1 tile reaches a sum of %d' % (
                largest_value, math.log2(largest_value), largest_sum, math.log2(largest_sum),
                reached['sum']))


def worst_case_signs(length, level):
    """Input signs that drive the largest neighbor sum of a horizontal step at a level."""
    low = np.eye(length)
    for _ in range(level - 1):
        low, _ = dwt_module.forward_97(low, 0)
    n = low.shape[0]
    even = low[0::2].copy()
    odd = low[1::2].copy()
    candidates = []
    for odd_weight, even_weight in ((dwt_module.ALPHA, dwt_module.BETA),
                                    (dwt_module.GAMMA, dwt_module.DELTA)):
        left, right = dwt_module._neighbors_of_odd(even, n)
        candidates.append(left + right)
        odd = odd + odd_weight * (left + right)
        left, right = dwt_module._neighbors_of_even(odd, n)
        candidates.append(left + right)
        even = even + even_weight * (left + right)
    sums = max(candidates, key=lambda m: np.abs(m).sum(axis=1).max())
    row_signs = np.sign(sums[np.abs(sums).sum(axis=1).argmax()])
    finals = np.concatenate((even / dwt_module.KAPPA, odd * dwt_module.KAPPA))
    column_signs = np.sign(finals[np.abs(finals).sum(axis=1).argmax()])
    return np.outer(column_signs, row_signs)


def lifting_low_rows(length, levels):
    low = np.eye(length)
    for _ in range(levels):
        low, _ = dwt_module.forward_97(low, 0)
    return low


@test
def fixed_97_quantizer():
    from ij2model import quant
    for mantissa in range(2048):
        nominal = 2 ** 15 / (1 + mantissa / 2048)
        assert quant.reciprocal(mantissa) == math.floor(nominal + 0.5), mantissa
    rng = np.random.default_rng(71)
    values = np.concatenate((rng.integers(-1 << 20, 1 << 20, 4000), [0, 1, -1, 1 << 20]))
    saturated = 0
    for orient in (t1.SB_LL, t1.SB_HL, t1.SB_HH):
        for exponent in (0, 3, 8, 12, 14, 17, 20, 25, 31):
            for mantissa in (0, 1, 1000, 2047):
                recip = quant.reciprocal(mantissa)
                got = quant.quantize_fixed(values, exponent, recip, orient).tolist()
                nominal_range = 12 + (0 if orient == t1.SB_LL else 2 if orient == t1.SB_HH else 1)
                shift = 19 + nominal_range - exponent
                for value, q in zip(values.tolist(), got):
                    product = abs(value) * recip
                    magnitude = product >> shift if shift >= 0 else product << -shift
                    if magnitude > 32767:
                        magnitude = 32767
                        saturated += 1
                    assert q == (-magnitude if value < 0 else magnitude), (
                        value, exponent, mantissa, orient)

                # away from saturation the step matches the one QCD signals within one
                step = quant.decode_step(exponent, mantissa, orient)
                exact = np.floor(np.abs(values) / 16.0 / step)
                usable = exact < 32767
                assert (np.abs(np.abs(got) - exact)[usable] <= 1).all(), (exponent, mantissa)
    assert saturated, 'no magnitude saturated'
    return '%d saturated magnitudes' % saturated


def fixed_and_float(name, image, **options):
    height, width = image.shape
    figures = []
    for wavelet in ('97', '97f'):
        config = Config(width=width, height=height, wavelet=wavelet, **options)
        result = encode(image, config)
        parse_codestream(result.codestream, config)
        for tile in result.tiles:
            for block in tile.blocks:
                check_codeword(block)
        decoded = decode(result.codestream, width, height, '%s_%s' % (name, wavelet))
        figures.append((len(result.codestream), psnr(image & 0xFFF, decoded)))
    return figures


@test
def fixed_97_psnr_at_equal_steps():
    # the same QSTEP words on both paths, every pass sent
    report = []
    worst = 0.0
    for name, image in (('smooth', smooth(300, 260, 72)), ('noise', noise(200, 160, 73))):
        for base in (8.0, 64.0):
            fixed, exact = fixed_and_float('steps_%s_%d' % (name, base), image, levels=5,
                                           base_step=base)
            difference = fixed[1] - exact[1]
            worst = max(worst, abs(difference))
            report.append('%s step %g: %.2f / %.2f dB' % (name, base, fixed[1], exact[1]))
    assert worst < 0.05, 'fixed-point path %.3f dB from floating point' % worst
    return '; '.join(report) + ' (fixed / float)'


@test
def fixed_97_psnr_at_equal_budgets():
    report = []
    image = smooth(384, 320, 74)
    for ratio in (3.75, 7.5):
        rate = int(12 * 256 / ratio)
        (fixed_bytes, fixed), (exact_bytes, exact) = fixed_and_float(
            'budget_%g' % ratio, image, levels=5, base_step=8.0, rates=[rate])
        assert abs(fixed - exact) < 0.2, '%g:1 fixed %.2f dB, float %.2f dB' % (
            ratio, fixed, exact)
        report.append('%g:1 %.2f / %.2f dB (%d / %d bytes)' % (
            ratio, fixed, exact, fixed_bytes, exact_bytes))
    return '; '.join(report) + ' (fixed / float)'


@test
def fixed_97_edges_and_styles():
    style = t1.CBS_TERMALL | t1.CBS_PTERM | t1.CBS_SEGSYM | t1.CBS_VCAUSAL
    return rate_case('i97x_edges', smooth(257, 129, 36), 45.0, levels=5, wavelet='97',
                     base_step=8.0, rates=[400, 800], layers=2, style=style, omit_hh=True)


@test
def eight_budgeted_layers():
    return rate_case('eight_layers_rate', smooth(256, 256, 37), 40.0, levels=5, wavelet='97',
                     base_step=8.0, layers=8, rates=[13, 26, 51, 102, 205, 307, 409, 819],
                     sop=True)


@test
def fill_with_coarse_hulls():
    style = t1.CBS_TERMALL | t1.CBS_PTERM | t1.CBS_SEGSYM | t1.CBS_VCAUSAL
    return rate_case('coarse_hulls', noise(257, 129, 36), 15.0, levels=5, wavelet='97',
                     base_step=8.0, rates=[400, 800], layers=2, style=style, omit_hh=True)


# Rate control rules

def designed_segment(key, length_step):
    """A hull segment whose weighted step sits exactly on a key's threshold."""
    from ij2model import ratecontrol
    segment = ratecontrol.Segment(1, length_step, 0, 0, length_step)
    segment.weighted = ratecontrol.threshold(key << 9, length_step)
    return segment


@test
def segment_bins_match_a_scan():
    from ij2model import ratecontrol
    rng = np.random.default_rng(80)
    image = smooth(128, 128, 80)
    config = Config(width=128, height=128, levels=4, wavelet='97', base_step=8.0, rates=[200])
    tile = encode(image, config).tiles[0]
    segments = [s for b in tile.blocks if b.code.passes for s in ratecontrol.block_hull(b, config)]
    hull_segments = len(segments)
    for _ in range(200):
        weighted = int(rng.integers(1, 256)) << 16 | int(rng.integers(0x8000, 0x10000))
        segments.append(ratecontrol.Segment(1, 0, 0, 0, int(rng.integers(0, 1 << 20)), weighted))

    # Small exponents and length steps reach the clip of F at {1, m}
    for _ in range(300):
        weighted = int(rng.integers(0, 3)) << 16 | int(rng.integers(0, 0x10000))
        segments.append(ratecontrol.Segment(1, 0, 0, 0, int(rng.integers(1, 8)), weighted))
    segments += [ratecontrol.Segment(1, 0, 0, 0, 0, 1 << 16 | 0x8000),
                 ratecontrol.Segment(1, 0, 0, 0, 0xFFFFF, 1 << 16 | 0x8000)]

    # Scan every key with the rule written out
    found_bins = []
    gaps = 0
    for segment in segments:
        passed = [segment.weighted >= ratecontrol.floating(
            (1 << 13) * (4 + key % 4) * segment.length_step, key // 4) for key in range(1024)]
        expected = max((key for key in range(1024) if passed[key]), default=-1)
        for fraction in range(4):
            column = passed[fraction::4]
            assert column == sorted(column, reverse=True), 'not monotone in the exponent'
        gaps += passed != [key <= expected for key in range(1024)]
        found = ratecontrol.segment_bin(segment)
        assert found == expected, 'bin %d, scan %d for %s' % (found, expected, segment)
        if segment.length_step == 0:
            assert found == 1023, 'a segment without length has bin %d' % found
        found_bins.append(found)
    assert -1 in found_bins and 1023 in found_bins, 'no segment at either end of the bins'
    assert gaps, 'no segment passes a set of keys with a gap'
    return '%d segments, %d from hulls, %d passing no key, %d with a gap in their keys' % (
        len(segments), hull_segments, found_bins.count(-1), gaps)


@test
def key_walk_by_hand():
    from ij2model import ratecontrol
    plan = [[(700, 100), (500, 50), (600, 40)], [(650, 80), (300, 30)], [(200, 20)], [(498, 1)]]
    hulls = [[designed_segment(key, length) for key, length in block] for block in plan]
    bins = [ratecontrol.prefix_bins(hull) for hull in hulls]
    assert bins == [[700, 500, 500], [650, 300], [200], [498]], 'prefix bins %s' % bins
    assert ratecontrol.prefix_bins(hulls[0], lost={1}) == [700, -1, -1], 'lost segment'
    histogram = ratecontrol.tile_histogram(hulls, bins)
    lengths, firsts = histogram
    assert {b: n for b, n in enumerate(lengths) if n} == {200: 20, 300: 30, 498: 1, 500: 90,
                                                           650: 80, 700: 100}, 'length sums'
    assert {b: n for b, n in enumerate(firsts) if n} == {200: 1, 498: 1, 650: 1, 700: 1}
    assert ratecontrol.tile_histogram(hulls, bins, {500})[0][500] == 0, 'lost bin'

    # With 6 bytes of empty packets a layer, E_0 is 206 from key 501 to 650 and 296 at key 500,
    # so a target of 260 stops at 501 with 54 bytes of room. Two blocks are in at 501, so layer 1
    # adds 12 + 4 bytes: 216 at 501, 306 at 500, and key 501 again. Layer 2 reaches key 0, where
    # 40 + 321 bytes and 4 blocks give 373.
    keys, rooms, estimates = ratecontrol.key_walk(histogram, [260, 240, 400, 9999], 2, 6)
    assert keys == [501, 501, 0, 1024], 'keys %s' % keys
    assert rooms == [54, 24, 27, 0], 'rooms %s' % rooms
    assert estimates[:3] == [206, 216, 373], 'estimates %s' % estimates

    # Layers 0 and 1 fill down to bin 497, one octave below the key, as layer 2 has key 0.
    # Layer 1 shares the key of layer 0 and keeps its 54 bytes back, so it fills from nothing.
    # Block 0 takes its 50-byte segment and block 3 its first segment at 4 bytes with the header,
    # and both come into layer 1 without charging its room.
    assert ratecontrol.fill_windows(keys, 2) == [497, 497, 0]
    assert ratecontrol.fill_rooms(keys, rooms, 2) == [54, 0, 27]
    counts, spent, left = ratecontrol.fill(hulls, bins, keys, rooms, 2)
    assert counts == [[2, 1, 0, 1], [2, 1, 0, 1], [3, 2, 1, 1]], 'counts %s' % counts
    assert spent == [54, 54, 0] and left == [0, 0, 27], 'spent %s, left %s' % (spent, left)

    # A target of 308 gives layer 1 key 499 (306 bytes), which bounds the fill of layer 0 there
    keys, rooms, _ = ratecontrol.key_walk(histogram, [260, 308], 1, 6)
    assert keys == [501, 499] and rooms == [54, 2], 'keys %s, rooms %s' % (keys, rooms)
    assert ratecontrol.fill_windows(keys, 1) == [499, 495]
    counts, spent, left = ratecontrol.fill(hulls, bins, keys, rooms, 1)
    assert counts == [[2, 1, 0, 0], [3, 1, 0, 0]], 'counts %s' % counts
    assert spent == [50, 0] and left == [4, 2], 'spent %s, left %s' % (spent, left)

    # Layer 0 below its empty size of 20 bytes adds nothing, and layer 1 starts over from key
    # 1024 without blocks in layer 0: 212 bytes at 501, 306 at 500
    keys, rooms, _ = ratecontrol.key_walk(histogram, [19, 240], 1, 6)
    assert keys == [1024, 501] and rooms == [0, 28], 'keys %s, rooms %s' % (keys, rooms)
    counts, _, left = ratecontrol.fill(hulls, bins, keys, rooms, 1)
    assert counts == [[0] * 4, [1, 1, 0, 1]] and left == [0, 24], 'counts %s' % counts

    # Three blocks of 10 bytes in bin 700 give 59 bytes from key 501 to 700 and 94 at 500, so a
    # target of 75 leaves 16 bytes. The next bin goes first: block 1 takes its 15 bytes of bin
    # 500, and the 12 bytes of bin 498 that block 0 offers earlier no longer fit.
    plan = [[(700, 10), (498, 12)], [(700, 10), (500, 15)], [(700, 10), (500, 20)]]
    hulls = [[designed_segment(key, length) for key, length in block] for block in plan]
    bins = [ratecontrol.prefix_bins(hull) for hull in hulls]
    histogram = ratecontrol.tile_histogram(hulls, bins)
    keys, rooms, estimates = ratecontrol.key_walk(histogram, [75], 0, 6)
    assert (keys, rooms, estimates) == ([501], [16], [59]), (keys, rooms, estimates)
    counts, spent, left = ratecontrol.fill(hulls, bins, keys, rooms, 0)
    assert counts == [[1, 2, 1]] and spent == [15] and left == [1], (counts, spent, left)


@test
def key_walk_matches_direct_search():
    from ij2model import ratecontrol
    config = Config(width=256, height=256, levels=5, wavelet='97', base_step=8.0, layers=8,
                    rates=[13, 26, 51, 102, 205, 307, 409, 819], sop=True)
    tile = encode(smooth(256, 256, 81), config).tiles[0]
    allocator = ratecontrol.Allocator(tile, config, set())
    hulls, bins = allocator.hulls, allocator.bins
    empty_layer = allocator.empty_layer
    rng = np.random.default_rng(81)
    cases = 0
    for _ in range(12):
        targets = [reach + int(rng.integers(-300, 300)) for reach in allocator.reachable]
        keys, rooms, estimates = ratecontrol.key_walk(allocator.histogram, targets, 7, empty_layer)

        # Estimate each key from the blocks' own segment counts
        upper = 1024
        included = 0
        for layer, target in enumerate(targets):
            def estimate(key):
                taken = [ratecontrol.taken_at(b, key) for b in bins]
                lengths = sum(sum(s.length_step for s in hull[:n]) for hull, n in zip(hulls, taken))
                blocks = sum(1 for n in taken if n)
                return (14 + (layer + 1) * empty_layer + lengths + 3 * blocks + 2 * included,
                        blocks)

            fitting = [key for key in range(upper + 1) if estimate(key)[0] <= target]
            key = fitting[0] if fitting else upper
            assert keys[layer] == key, 'layer %d key %d, direct %d' % (layer, keys[layer], key)
            size, blocks = estimate(key)
            assert estimates[layer] == size and rooms[layer] == max(0, target - size), 'room'
            included += blocks
            upper = key
            cases += 1
    return '%d layer searches' % cases


def scripted_allocator(tile, config, runs, lost_beats=None):
    """An allocator whose searches give the estimates and sizing runs the sizes of a script.

    Every search keeps the keys, rooms and records of the tile's own first search, which loses
    the beats that the script loses in search 1.
    """
    from ij2model import ratecontrol
    first = ratecontrol.Allocator(tile, config, set(), lost_beats).search()

    class Scripted(ratecontrol.Allocator):
        def search(self):
            _, _, lost = self.damage()
            estimates = runs[self.trace.searches - 1][0]
            self.counts = [list(layer) for layer in first.counts]
            return ratecontrol.Search(first.keys, first.rooms, estimates, self.counts, lost)

        def measure(self):
            sizes = runs[self.trace.measurements][1]
            self.trace.measurements += 1
            self.trace.runs.append(sizes)
            return sizes

    return Scripted(tile, config, set(), lost_beats), first


@test
def sizing_loop_steps():
    from ij2model import ratecontrol
    config = Config(**BUDGETED_TILE)
    tile = encode(smooth(128, 128, 82), config).tiles[0]

    # Budgets 320, 800 and 2,000 bytes are all reachable with 35 bytes of empty packets a layer.
    # Every run below estimates its records at 318, 795 and 1,990 bytes unless given otherwise,
    # so a layer's correction becomes 318 - S_0 - 2, 795 - S_1 - 6 or 1,990 - S_2 - 15.
    allocator = ratecontrol.Allocator(tile, config, set())
    assert allocator.budgets == [320, 800, 2000] and allocator.reachable == [320, 800, 2000]
    estimate = [318, 795, 1990]

    # Layer 0 short (a' = 16) and then over (a' = -5). The third run is over again, so the first
    # run is written again with its own corrections.
    allocator, first = scripted_allocator(tile, config, [
        (estimate, [300, 790, 1990]), (estimate, [321, 790, 1990]), (estimate, [322, 790, 1990])])
    allocator.run()
    trace = allocator.trace
    assert (trace.step, trace.measurements, trace.searches) == ('refit', 3, 4), trace
    assert trace.corrections == [0, 0, 0] and trace.sizes == [300, 790, 1990], trace
    assert allocator.counts == first.counts, 'refit records differ from the first search'

    # Over in every run: -14, -111, -125, then -15 and -112, because a layer over again must go
    # below the correction at which it was over. The third run has layer 1 over first, and
    # layer 0 is within its reachable size, so layers 1 and 2 repeat it.
    allocator, first = scripted_allocator(tile, config, [
        (estimate, [330, 900, 2100]), (estimate, [325, 810, 1990]), (estimate, [310, 820, 2010])])
    rows = allocator.run()
    trace = allocator.trace
    assert (trace.step, trace.fallback_layer, trace.searches) == ('fallback', 1, 4), trace
    assert trace.corrections == [-15, -112, -125], 'corrections %s' % trace.corrections
    assert all(row[1] == row[2] == row[0] for row in rows), 'layers 1 and 2 add passes'
    assert allocator.counts[0] == first.counts[0], 'layer 0 differs from the last run'
    sizes = trace.sizes
    assert sizes[1] == sizes[0] + 35 and sizes[2] == sizes[0] + 70, 'fallback sizes %s' % sizes

    # Layer 0 over its reachable size in the third run empties the tile
    allocator, _ = scripted_allocator(tile, config, [
        (estimate, [330, 900, 2100]), (estimate, [330, 900, 2100]), (estimate, [325, 790, 1990])])
    rows = allocator.run()
    assert (allocator.trace.step, allocator.trace.fallback_layer) == ('fallback', 0)
    assert all(row == [0, 0, 0] for row in rows) and allocator.trace.sizes == [49, 84, 119]
    assert allocator.trace.searches == 3, 'a fallback to layer 0 wrote records again'

    # A short layer whose proposed correction is no larger than its own is not short again
    allocator, _ = scripted_allocator(tile, config, [(estimate, [300, 790, 1990])] * 2)
    allocator.run()
    trace = allocator.trace
    assert (trace.step, trace.measurements, trace.corrections) == ('sent', 2, [16, 0, 0]), trace

    # Over and then short: a' is -1 and then 16, but layer 0 was over at 0, so it stays at -1
    # and the tile is sent after the second run
    allocator, _ = scripted_allocator(tile, config, [
        ([322, 795, 1990], [321, 790, 1990]), (estimate, [300, 790, 1990])])
    allocator.run()
    trace = allocator.trace
    assert (trace.step, trace.measurements, trace.corrections) == ('sent', 2, [-1, 0, 0]), trace

    # Over and then short twice: layer 0 grows from -14 only to -1, below the correction of the
    # over run
    allocator, _ = scripted_allocator(tile, config, [
        (estimate, [330, 790, 1990]), (estimate, [300, 790, 1990]),
        (estimate, [300, 790, 1990])])
    allocator.run()
    trace = allocator.trace
    assert (trace.step, trace.measurements, trace.corrections) == ('sent', 3, [-1, 0, 0]), trace

    # Short in every run is accepted at the third: a' is 16, then 28, and 38 is not taken
    allocator, _ = scripted_allocator(tile, config, [
        ([318, 795, 1990], [300, 790, 1990]), ([330, 795, 1990], [300, 790, 1990]),
        ([340, 795, 1990], [300, 790, 1990])])
    allocator.run()
    trace = allocator.trace
    assert (trace.step, trace.measurements, trace.corrections) == ('sent', 3, [28, 0, 0]), trace

    # A run with a lost beat is written again only when the rewrite loses the same beat. Here
    # the rewrite reads it, so every layer is emptied.
    runs = [(estimate, [300, 790, 1990]), (estimate, [321, 790, 1990]),
            (estimate, [322, 790, 1990])]
    allocator, _ = scripted_allocator(tile, config, runs, lost_beats={1: {(0, 0)}})
    rows = allocator.run()
    assert allocator.trace.step == 'emptied' and all(row == [0, 0, 0] for row in rows)
    assert allocator.trace.damaged == [1], allocator.trace

    # The same beat lost in every search and in the rewrite gives the first run again
    allocator, first = scripted_allocator(tile, config, runs,
                                          lost_beats={n: {(0, 0)} for n in range(1, 5)})
    allocator.run()
    assert (allocator.trace.step, allocator.trace.damaged) == ('refit', [1, 2, 3, 4]), allocator.trace
    assert allocator.counts == first.counts, 'refit records differ from the first search'

    # A beat lost in another block in the rewrite empties every layer
    allocator, _ = scripted_allocator(tile, config, runs, lost_beats={
        1: {(0, 0)}, 2: {(0, 0)}, 3: {(0, 0)}, 4: {(1, 0)}})
    allocator.run()
    assert allocator.trace.step == 'emptied', allocator.trace

    # A lost beat in the rewrite, or in a last run that falls back, empties every layer
    for lost in ({4: {(0, 0)}}, {3: {(0, 0)}}):
        allocator, _ = scripted_allocator(tile, config, [
            (estimate, [330, 900, 2100]), (estimate, [330, 900, 2100]),
            (estimate, [310, 820, 2010])], lost_beats=lost)
        rows = allocator.run()
        assert allocator.trace.step == 'emptied' and all(row == [0, 0, 0] for row in rows)
    allocator, _ = scripted_allocator(tile, config, [
        (estimate, [300, 790, 1990]), (estimate, [321, 790, 1990]), (estimate, [322, 790, 1990])],
        lost_beats={4: {(0, 0)}})
    allocator.run()
    assert allocator.trace.step == 'emptied', allocator.trace

    # Fitting at once sends the first search
    allocator, _ = scripted_allocator(tile, config, [(estimate, [318, 795, 1999])])
    allocator.run()
    assert (allocator.trace.step, allocator.trace.measurements) == ('sent', 1)
    return ('refit, fallback to layers 1 and 0, short judged by the correction, bounded by an '
            'over run, lost beats')


@test
def starved_layers_sent_empty():
    config = Config(width=128, height=128, levels=3, layers=3, rates=[7, 10, 100], sop=True,
                    eph=True, progression=2)
    result = encode(smooth(128, 128, 83), config)
    tile = result.tiles[0]

    # Budgets 56, 80 and 800 bytes with 36 bytes of empty packets a layer reach 44, 80 and 800,
    # against 50, 86 and 122 bytes of empty tile-part. Layer 0 is starved by its reachable size
    # only, so BUDGET_LOW names layer 1, the highest one below by its budget.
    trace = tile.rate
    assert trace.budgets == [56, 80, 800] and trace.budget_low == 1, trace
    assert all(layers[0] == layers[1] == 0 for layers in tile.allocation), 'starved passes'
    size = 14 + sum(len(p.data) for p in tile.packets)
    assert size <= 800, '%d bytes over 800' % size
    decode(result.codestream, 128, 128, 'starved')
    return 'layer 2 at %d of 800 bytes after %d sizing runs' % (size, trace.measurements)


# Region of interest and simple lossy modes

@test
def roi_lossless():
    return lossless_case('roi', smooth(300, 260, 40), levels=5, roi_enable=True,
                         roi_shift=15, roi_rects=[(40, 50, 120, 100), (255, 0, 300, 1)])


@test
def roi_at_a_low_rate():
    return rate_case('roi_rate', smooth(300, 260, 41), 20.0, region_psnr=90.0, levels=5,
                     roi_enable=True, roi_shift=15, rates=[300],
                     roi_rects=[(40, 50, 120, 100), (250, 200, 300, 260)])


@test
def roi_fixed_97_at_a_low_rate():
    return rate_case('roi_97', smooth(300, 260, 41), 20.0, region_psnr=50.0, levels=5,
                     wavelet='97', base_step=16.0, roi_enable=True, roi_shift=15, rates=[300],
                     roi_rects=[(40, 50, 120, 100), (250, 200, 300, 260)])


@test
def roi_whole_tile_top_plane():
    # a full-range LL coefficient shifted by 15 fills every plane of its block
    y, x = np.mgrid[0:64, 0:64]
    image = np.where((x % 4 != 0) ^ (y % 4 != 0), 4095, 0).astype(np.uint16)
    image[40:, 40:] = noise(24, 24, 42)[:, :]
    options = dict(levels=1, roi_enable=True, roi_shift=15, roi_rects=[(0, 0, 64, 64)])
    result = encode(image, Config(width=64, height=64, **options))
    top = [b.k for b in result.tiles[0].blocks if b.code.zbp == 0]
    assert top, 'no block reaches its top bit-plane'
    return lossless_case('roi_all', image, **options) + ', blocks %s at zbp 0' % top


@test
def roi_mask_matches_synthesis():
    # a coefficient is in the mask exactly when its synthesis impulse touches a rectangle
    from ij2model import roi
    rng = np.random.default_rng(76)
    checked = 0
    for wavelet in ('53', '97', '97f'):
        for width, height, levels in ((21, 19, 3), (16, 9, 2), (1, 12, 2), (2, 2, 1),
                                      (35, 6, 5)):
            x0, y0 = 512, 256
            rectangles = []
            for _ in range(4):
                left = int(rng.integers(x0 - 4, x0 + width))
                top = int(rng.integers(y0 - 4, y0 + height))
                rectangles.append((left, top, left + int(rng.integers(1, 6)),
                                   top + int(rng.integers(1, 6))))
            inside = np.zeros((height, width), dtype=bool)
            for left, top, right, bottom in rectangles:
                rows = slice(max(top - y0, 0), max(bottom - y0, 0))
                inside[rows, max(left - x0, 0):max(right - x0, 0)] = True
            # the 5/3 synthesis rounds, so its impulse is large enough to stay visible
            linear = '53' if wavelet == '53' else '97f'
            subbands = decompose(np.zeros((height, width), dtype=np.int64), levels,
                                 wavelet=linear)
            masks = roi.subband_masks(subbands, levels, (x0, y0, width, height), rectangles,
                                      wavelet)
            for index, subband in enumerate(subbands):
                for y in range(subband.height):
                    for x in range(subband.width):
                        for other in subbands:
                            other.coefficients = np.zeros_like(other.transform)
                        subband.coefficients[y, x] = 1 << 20
                        support = reconstruct(subbands, levels, linear) != 0
                        expected = bool((support & inside).any())
                        assert masks[index][y, x] == expected, (
                            '%s %dx%d subband %d coefficient %d,%d: mask %d' % (
                                wavelet, width, height, index, x, y, masks[index][y, x]))
                        checked += 1
    return '%d coefficients' % checked


@test
def roi_background_blocks_raised():
    # blocks without a region coefficient must code against Mb + s as well
    from ij2model import codestream, t2
    image = smooth(256, 256, 77)
    config = Config(width=256, height=256, levels=1, roi_enable=True, roi_shift=12,
                    roi_rects=[(0, 0, 20, 20)])
    result = encode(image, config)
    tile = result.tiles[0]
    background = [b for b in tile.blocks if not b.roi_mask.any() and b.code.passes]
    assert background and all(b.mb == b.code.zbp + b.code.num_planes for b in background)
    assert all(b.code.zbp >= config.roi_shift for b in background), 'background zbp'
    assert all(b.mb == 13 + 12 + (b.orient != t1.SB_LL) + (b.orient == t1.SB_HH)
               for b in tile.blocks), 'Mb of a block'
    decoded = decode(result.codestream, 256, 256, 'roi_raised')
    assert np.array_equal(decoded, image & 0xFFF), 'not lossless'

    # background blocks left at their own Mb give another stream that the decoder cannot tell
    # apart, so only the byte comparison with the model checks the rule
    for block in background:
        block.mb -= config.roi_shift
        block.code = t1.code_block(block.coefficients, block.orient, block.mb)
    packets = t2.tile_packets(tile.blocks, tile.grids, 1, tile.allocation, 1, 0)
    stream = result.header + codestream.tile_part(0, packets) + codestream.EOC
    assert stream != result.codestream, 'the raised Mb changed no byte'
    decoded = decode(stream, 256, 256, 'roi_unraised')
    assert np.array_equal(decoded, image & 0xFFF), 'unraised stream not lossless'
    return '%d background blocks with zbp of at least %d' % (len(background), config.roi_shift)


@test
def roi_omitted_blocks():
    image = smooth(300, 200, 79)
    config = Config(width=300, height=200, levels=2, omit_hh=True, roi_enable=True,
                    roi_shift=15, roi_rects=[(0, 0, 300, 200)])
    result = encode(image, config)
    omitted = 0
    for tile in result.tiles:
        for block in tile.blocks:
            if block.level == 1 and block.orient == t1.SB_HH:
                assert not block.roi_mask.any(), 'omitted block %d has ROI samples' % block.k
                assert block.code.zbp == block.mb == 15 + 15, 'omitted block %d zbp' % block.k
                omitted += 1
            else:
                assert block.roi_mask.all(), 'block %d outside the region' % block.k
    decoded = decode(result.codestream, 300, 200, 'roi_omitted')
    quality = psnr(image & 0xFFF, decoded)
    assert quality > 40.0, 'PSNR %.2f dB' % quality
    return '%d omitted blocks in ROI mode NONE, PSNR %.2f dB' % (omitted, quality)


@test
def omit_level_one_hh():
    image = smooth(300, 200, 43)
    config = Config(width=300, height=200, levels=3, omit_hh=True)
    result = encode(image, config)
    decoded = decode(result.codestream, 300, 200, 'omit_hh')
    expected = level_shift(image)
    for tile in result.tiles:
        omitted = {b.k for b in tile.blocks if b.level == 1 and b.orient == t1.SB_HH}
        assert omitted and tile.zero_blocks == omitted, 'omitted blocks'
        assert all(b.code.zbp == b.mb for b in tile.blocks if b.k in omitted), 'omitted zbp'
        tile.subbands[-1].coefficients[...] = 0
        samples = reconstruct(tile.subbands, config.levels)
        expected[tile.y0:tile.y0 + tile.height, tile.x0:tile.x0 + tile.width] = samples
    wrong = int(np.count_nonzero(decoded != np.clip(expected + 2048, 0, 4095)))
    assert wrong == 0, '%d samples differ from the model without level-1 HH' % wrong


@test
def drop_two_planes():
    return rate_case('drop2', smooth(300, 200, 44), 55.0, levels=5, drop_planes=2)


# Recovery and ordering

@test
def zero_pass_blocks():
    image = smooth(300, 200, 25)
    config = Config(width=300, height=200, levels=3, zero_blocks={(0, 2), (0, 9), (1, 0)})
    result = encode(image, config)
    decoded = decode(result.codestream, 300, 200, 'zero_blocks')
    expected = level_shift(image)
    for tile in result.tiles:
        for block in tile.blocks:
            if block.k in tile.zero_blocks:
                block.coefficients[...] = 0
        samples = reconstruct(tile.subbands, config.levels)
        expected[tile.y0:tile.y0 + tile.height, tile.x0:tile.x0 + tile.width] = samples
    expected = np.clip(expected + 2048, 0, 4095)
    wrong = int(np.count_nonzero(decoded != expected))
    assert wrong == 0, '%d samples differ from the model with the blocks zeroed' % wrong


BUDGETED_TILE = dict(width=128, height=128, levels=4, wavelet='97', base_step=8.0, layers=3,
                     rates=[40, 100, 250], sop=True)


def check_layer_budgets(tile, options):
    from ij2model.ratecontrol import layer_budgets
    budgets = layer_budgets(options['rates'], options['width'] * options['height'])
    for layer, budget in enumerate(budgets):
        size = 14 + sum(len(p.data) for p in tile.packets if p.layer <= layer)
        assert size <= budget, 'layer %d: %d bytes over %d' % (layer, size, budget)


@test
def budgeted_tile_reallocated():
    import copy
    from ij2model import ratecontrol
    image = smooth(128, 128, 47)
    options = BUDGETED_TILE
    first = encode(image, Config(**options)).tiles[0]
    lost = max(first.blocks, key=lambda block: len(block.code.codeword)).k
    result = encode(image, Config(zero_blocks={(0, lost)}, **options))
    tile = result.tiles[0]
    assert all(count == 0 for count in tile.allocation[lost]), 'block %d keeps passes' % lost

    # Allocate again from a copy in which the block has no pass at all
    emptied = copy.copy(tile)
    emptied.blocks = [copy.copy(block) for block in tile.blocks]
    emptied.blocks[lost].code = copy.copy(tile.blocks[lost].code)
    emptied.blocks[lost].code.passes = []
    again = ratecontrol.allocate(emptied, Config(**options))
    same = [list(layers) for layers in again] == [list(layers) for layers in tile.allocation]
    assert same, 'not the allocation of the tile without the block'

    # Check every layer's budget and report the passes the other blocks gained
    gained = sum(tile.allocation[k][-1] - first.allocation[k][-1]
                 for k in range(len(tile.blocks)) if k != lost)
    check_layer_budgets(tile, options)
    decode(result.codestream, 128, 128, 'reallocated')
    return 'block %d at zero passes, %+d passes in the other blocks' % (lost, gained)


@test
def budgeted_tile_kept_allocation():
    image = smooth(128, 128, 47)
    options = BUDGETED_TILE
    first = encode(image, Config(**options)).tiles[0]
    lost = sorted(first.blocks, key=lambda block: -len(block.code.codeword))[:5]
    lost = {block.k for block in lost}
    result = encode(image, Config(zero_blocks={(0, k) for k in lost}, kept_allocation={0}, **options))
    tile = result.tiles[0]

    # Check the failed blocks empty and every other block on its first allocation
    for k, layers in enumerate(tile.allocation):
        wanted = [0] * len(layers) if k in lost else list(first.allocation[k])
        assert list(layers) == wanted, 'block %d: %s, expected %s' % (k, list(layers), wanted)
    check_layer_budgets(tile, options)
    decode(result.codestream, 128, 128, 'kept_allocation')
    return 'blocks %s at zero passes, %d bytes' % (sorted(lost), len(tile.data))


@test
def closed_tile():
    image = smooth(128, 64, 46)
    config = Config(width=128, height=64, levels=4, closed_tiles={0: 3})
    result = encode(image, config)
    tile = result.tiles[0]
    assert all(packet.data == bytes(1) for packet in tile.packets[3:]), 'packets after the close'

    # Packets of LRCP with one layer are the resolutions, so the close drops resolutions 3 and 4
    lost = {(0, block.k) for block in tile.blocks if block.res >= 3}
    expected = encode(image, Config(width=128, height=64, levels=4, zero_blocks=lost))
    decoded = decode(result.codestream, 128, 64, 'closed')
    wanted = decode(expected.codestream, 128, 64, 'closed_zero')
    wrong = int(np.count_nonzero(decoded != wanted))
    assert wrong == 0, '%d samples differ from the tile with those blocks at zero passes' % wrong
    return '%d of %d packets empty' % (len(tile.packets) - 3, len(tile.packets))


@test
def lost_staging_rows():
    image = smooth(300, 200, 45)
    config = Config(width=300, height=200, levels=4, zero_rows=[(8, 15), (199, 199)])
    decoded = decode(encode(image, config).codestream, 300, 200, 'zero_rows')
    expected = (image & 0xFFF).astype(np.int64)
    expected[8:16] = 2048
    expected[199] = 2048
    wrong = int(np.count_nonzero(decoded != expected))
    assert wrong == 0, '%d samples differ' % wrong


@test
def horizontal_first_fails():
    image = smooth(300, 260, 3)
    config = Config(width=300, height=260, levels=5, vertical_first=False)
    decoded = decode(encode(image, config).codestream, 300, 260, 'horizontal_first')
    wrong = int(np.count_nonzero(decoded != image))
    assert wrong > 0, 'horizontal-first order decoded losslessly'
    return '%d of %d samples differ with the horizontal steps first' % (wrong, image.size)


@test
def layer_boundary_marker_free():
    # pass 5 of block 0 of this noise tile would end on a 0xFF byte without the back-off
    image = noise(64, 64, 20)
    config = Config(width=64, height=64, levels=1, layers=2, layer_passes=[5, 0])
    result = encode(image, config)
    code = result.tiles[0].blocks[0].code
    entry = code.passes[4]
    natural = min(entry.bytes_out + 3, len(code.codeword))
    assert code.codeword[natural - 1] == 0xFF, 'case lost its 0xFF'
    assert entry.length == natural - 1, 'pass 4 length %d, expected %d' % (entry.length,
                                                                          natural - 1)
    decoded = decode(result.codestream, 64, 64, 'layer_boundary')
    assert np.array_equal(decoded, image & 0xFFF), 'not lossless'
    body = result.tiles[0].data[14:]
    emulated = [i for i in range(len(body) - 1) if body[i] == 0xFF and body[i + 1] > 0x8F]
    assert not emulated, 'marker code 0xFF%02X inside packet data at byte %d' % (
        body[emulated[0] + 1], emulated[0])
    return 'pass 4 ends at byte %d instead of %d' % (entry.length, natural)


# Command line and dumps

def read_tokens(path):
    with open(path) as text:
        return text.read().split()


@test
def command_line_dump():
    width, height = 260, 70
    image = smooth(width, height, 26)
    directory = os.path.join(WORK, 'dump')
    shutil.rmtree(directory, ignore_errors=True)
    os.makedirs(directory)
    samples = os.path.join(directory, 'in.u16')
    image.astype('<u2').tofile(samples)
    output = os.path.join(directory, 'out.j2k')
    run = subprocess.run(
        [sys.executable, '-m', 'ij2model', 'encode', '--width', str(width), '--height',
         str(height), '--levels', '4', '--layers', '2', '--layer-passes', '4,0',
         '--sop', '--eph', '--zero-blocks', '1:3', '--roi', '30,10,90,40', '--roi',
         '256,0,260,70', '--roi-shift',
         '15', '--in', samples, '--out', output,
         '--dump', directory, '--decisions', '--quiet'],
        cwd=os.path.dirname(os.path.abspath(__file__)), capture_output=True, text=True)
    assert run.returncode == 0, run.stderr
    config = Config(width=width, height=height, levels=4, layers=2, layer_passes=[4, 0],
                    sop=True, eph=True, zero_blocks={(1, 3)}, roi_enable=True,
                    roi_shift=15, roi_rects=[(30, 10, 90, 40), (256, 0, 260, 70)])
    result = encode(image, config, record_decisions=True)
    with open(output, 'rb') as stream:
        assert stream.read() == result.codestream, 'command line codestream differs'

    modes = set()
    for tile in result.tiles:
        folder = os.path.join(directory, 'tile_%04d' % tile.index)

        # subbands
        tokens = read_tokens(os.path.join(folder, 'subbands.txt'))
        position = 0
        for subband in tile.subbands:
            assert tokens[position] == 'subband'
            fields = [int(v) for v in tokens[position + 1:position + 7]]
            assert fields == [subband.res, subband.orient, subband.level, subband.width,
                              subband.height, 0]
            count = subband.width * subband.height
            values = [int(v) for v in tokens[position + 7:position + 7 + count]]
            assert values == subband.coefficients.ravel().tolist()
            position += 7 + count

        # blocks and records
        tokens = read_tokens(os.path.join(folder, 'blocks.txt'))
        with open(os.path.join(folder, 'records.bin'), 'rb') as binary:
            records = binary.read()
        with open(os.path.join(folder, 'coefficients.bin'), 'rb') as binary:
            areas = binary.read()
        with open(os.path.join(folder, 'roi.bin'), 'rb') as binary:
            rois = binary.read()
        position = 0
        for block in tile.blocks:
            code = block.code
            assert tokens[position] == 'block'
            header = [int(v) for v in tokens[position + 1:position + 12]]
            assert header == [block.k, block.res, block.orient, block.x0, block.y0,
                              block.width, block.height, block.mb, code.zbp,
                              len(code.passes), code.length]
            assert int(tokens[position + 12], 16) == code.crc
            position += 13
            assert tokens[position] == 'coef'
            count = block.width * block.height
            words = [int(v, 16) for v in tokens[position + 1:position + 1 + count]]
            position += 1 + count
            signed = [-(w & 0x7FFF) if w & 0x8000 else w for w in words]
            assert signed == block.coefficients.ravel().tolist()
            area = np.frombuffer(areas[block.k * 8192:(block.k + 1) * 8192], dtype='<u2')
            area = area.reshape(64, 64)[:block.height, :block.width].ravel().tolist()
            assert area == words, 'coefficient area of block %d' % block.k
            assert tokens[position] == 'codeword'
            codeword = bytes(int(v, 16) for v in tokens[position + 1:position + 1 + code.length])
            assert codeword == code.codeword
            position += 1 + code.length
            record = records[block.k * 2048:(block.k + 1) * 2048]
            zero = block.k in tile.zero_blocks
            for p, entry in enumerate(code.passes):
                assert tokens[position] == 'pass'
                assert [int(v) for v in tokens[position + 1:position + 4]] == [
                    p, entry.length, entry.distortion]
                assert int(tokens[position + 4], 16) == entry.crc
                position += 5
                stored = struct.unpack_from('<IiI', record, 16 + 16 * p)
                assert stored == ((0, 0, 0) if zero else
                                  (entry.length, entry.distortion, entry.crc))
            assert tokens[position] == 'alloc'
            allocation = [int(v) for v in tokens[position + 1:position + 2 + config.layers]]
            assert allocation == [int(zero)] + tile.allocation[block.k]
            position += 2 + config.layers
            assert tokens[position] == 'roi'
            mode = int(tokens[position + 1])
            assert mode == (0 if not block.roi_mask.any() else 1 if block.roi_mask.all() else 2)
            position += 2
            modes.add(mode)
            bitmap = np.unpackbits(np.frombuffer(rois[block.k * 512:(block.k + 1) * 512],
                                                 dtype=np.uint8), bitorder='little')
            bitmap = bitmap.reshape(64, 64)[:block.height, :block.width]
            assert np.array_equal(bitmap.astype(bool), block.roi_mask), 'ROI bitmap'
            alloc_word = struct.unpack_from('<I', record, 1536)[0]
            total = 0 if zero else len(code.passes)
            assert alloc_word == code.zbp | (total << 8) | (zero << 16)
            if zero:
                assert tile.allocation[block.k] == [0, 0]
        assert position == len(tokens)

        # packets and the tile-part
        tokens = read_tokens(os.path.join(folder, 'packets.txt'))
        assert tokens.count('packet') == len(tile.packets) == 2 * 5
        with open(os.path.join(folder, 'tilepart.bin'), 'rb') as binary:
            assert binary.read() == tile.data

        # decisions
        tokens = read_tokens(os.path.join(folder, 'decisions.txt'))
        assert tokens.count('block') == len(tile.blocks)
        pairs = sum(len(b.code.decisions) for b in tile.blocks)
        passes = sum(len(b.code.passes) for b in tile.blocks)
        assert len(tokens) == 4 * len(tile.blocks) + 3 * passes + 2 * pairs

    assert (result.header + b''.join(t.data for t in result.tiles) + b'\xff\xd9'
            == result.codestream)
    with open(os.path.join(directory, 'header.bin'), 'rb') as binary:
        assert binary.read() == result.header
    assert modes == {0, 1, 2}, 'ROI modes %s' % sorted(modes)
    return '%d tiles dumped' % len(result.tiles)


@test
def fixed_97_dump():
    from ij2model import quant
    width, height, levels = 200, 90, 3
    image = smooth(width, height, 75)
    directory = os.path.join(WORK, 'dump97')
    shutil.rmtree(directory, ignore_errors=True)
    os.makedirs(directory)
    samples = os.path.join(directory, 'in.u16')
    image.astype('<u2').tofile(samples)

    # a reciprocal below the nominal one in the last word must reach the quantizer
    words = Config(width=width, height=height, levels=levels, wavelet='97',
                   base_step=4.0).qstep_words()
    words[-1] -= 37 << 16
    run = subprocess.run(
        [sys.executable, '-m', 'ij2model', 'encode', '--width', str(width), '--height',
         str(height), '--levels', str(levels), '--wavelet', '97', '--qsteps',
         ','.join('0x%08x' % w for w in words), '--in', samples, '--dump', directory,
         '--quiet'], cwd=os.path.dirname(os.path.abspath(__file__)),
        capture_output=True, text=True)
    assert run.returncode == 0, run.stderr
    tokens = read_tokens(os.path.join(directory, 'band.txt'))
    assert tokens[:12] == ['config'] + [str(v) for v in (width, height, 256, levels, 1, 0, 0,
                                                          0, 0, 1, 0)], tokens[:12]
    at = tokens.index('qstep')
    assert [int(v, 16) for v in tokens[at + 2::3]] == words, 'qstep records'

    level_shifted = level_shift(image)
    subbands = decompose(level_shifted, levels, wavelet='97')
    tokens = read_tokens(os.path.join(directory, 'tile_0000', 'subbands.txt'))
    position = 0
    for subband in subbands:
        assert tokens[position] == 'subband' and tokens[position + 6] == '4', 'subband record'
        count = subband.width * subband.height
        values = [int(v) for v in tokens[position + 7:position + 7 + count]]
        assert values == subband.transform.ravel().tolist(), 'subband %d,%d' % (
            subband.level, subband.orient)
        position += 7 + count

    # quantized blocks as sign-magnitude words
    tokens = read_tokens(os.path.join(directory, 'tile_0000', 'blocks.txt'))
    changed = 0
    checked = 0
    for index, word in enumerate(words):
        subband = subbands[index]
        exponent = word >> 11 & 0x1F
        quantized = quant.quantize_fixed(subband.transform, exponent, word >> 16, subband.orient)
        nominal = quant.quantize_fixed(subband.transform, exponent,
                                       quant.reciprocal(word & 0x7FF), subband.orient)
        changed += int(np.count_nonzero(quantized != nominal))
        position = 0
        while position < len(tokens):
            assert tokens[position] == 'block'
            fields = [int(v) for v in tokens[position + 1:position + 12]]
            k, res, orient, x0, y0, block_width, block_height, mb = fields[:8]
            count = block_width * block_height
            if (res, orient) == (subband.res, subband.orient):
                assert mb == quant.magnitude_bits(exponent), 'block %d Mb' % k
                values = quantized[y0:y0 + block_height, x0:x0 + block_width]
                coded = [int(v, 16) for v in tokens[position + 14:position + 14 + count]]
                assert coded == t1.to_sign_magnitude(values).ravel().tolist(), (
                    'block %d coefficients' % k)
                checked += 1
            position = tokens.index('block', position + 1) if 'block' in tokens[
                position + 1:] else len(tokens)
    assert changed, 'the given reciprocal changed nothing'
    return '%d blocks, %d magnitudes moved by the given reciprocal' % (checked, changed)


@test
def frame_from_registers():
    from ij2model import frame
    width, height = 300, 140
    directory = os.path.join(WORK, 'frame')
    shutil.rmtree(directory, ignore_errors=True)
    os.makedirs(directory)
    images = [smooth(width, height, 80 + band) for band in range(4)]
    tdata = np.zeros((height, width), dtype='<u8')
    for band, image in enumerate(images):
        tdata |= image.astype(np.uint64) << np.uint64(16 * band)
    tdata.tofile(os.path.join(directory, 'pixels.u64'))

    # 9/7 frame on bands 0 and 2, written by name and by offset
    steps = Config(width=width, height=height, levels=3, wavelet='97',
                   base_step=8.0).qstep_words()
    lines = ['IMG_SIZE 0x%08x' % (width | height << 16),
             'TILING 0x%x  # 256 tiles, 3 levels, 9/7, RPCL, 2 layers' % (
                 3 << 4 | 1 << 8 | 1 << 9 | 2 << 12),
             '0x108 0x%x' % (0x5 | t1.CBS_VCAUSAL << 8 | 1 << 16 | 1 << 26),
             'ROI_SHIFT 14', 'ROI_RECT1 0x%08x 0x%08x' % (40 | 30 << 16, 90 | 70 << 16),
             'LAYER_RATE0 0', 'LAYER_RATE1 0']
    lines += ['QSTEP%d 0x%08x' % (index, word) for index, word in enumerate(steps)]
    registers = os.path.join(directory, 'frame97.txt')
    with open(registers, 'w') as out:
        out.write('\n'.join(lines) + '\n')
    output = os.path.join(directory, 'out97')
    run = subprocess.run(
        [sys.executable, '-m', 'ij2model', 'frame', '--regs', registers, '--tdata',
         os.path.join(directory, 'pixels.u64'), '--out-dir', output, '--dump',
         os.path.join(directory, 'dump97')],
        cwd=os.path.dirname(os.path.abspath(__file__)), capture_output=True, text=True)
    assert run.returncode == 0, run.stderr
    assert sum(1 for line in run.stdout.splitlines() if re.match(r'band [02]: \d+ tiles', line)) == 2, \
        run.stdout
    config = Config(width=width, height=height, levels=3, layers=2, progression=2,
                    wavelet='97', steps=[(w >> 11 & 0x1F, w & 0x7FF) for w in steps],
                    style=t1.CBS_VCAUSAL, sop=True, roi_enable=True, roi_shift=14,
                    roi_rects=[(0, 0, 0, 0), (40, 30, 90, 70), (0, 0, 0, 0), (0, 0, 0, 0)],
                    rates=[0, 0])
    for band in (0, 2):
        result = encode(images[band], config)
        with open(os.path.join(output, 'band%d.j2k' % band), 'rb') as stream:
            assert stream.read() == result.codestream, 'band %d codestream' % band
        tokens = read_tokens(os.path.join(output, 'band%d.transfers' % band))
        lengths = [int(v) for v in tokens[2::4]]
        assert len(lengths) == len(result.tiles) and sum(lengths) == len(result.codestream)
        assert lengths[0] == len(result.header) + len(result.tiles[0].data), 'first transfer'
    assert sorted(os.listdir(output)) == ['band0.j2k', 'band0.transfers', 'band2.j2k',
                                          'band2.transfers']
    assert sorted(os.listdir(os.path.join(directory, 'dump97'))) == ['band0', 'band2']
    tokens = read_tokens(os.path.join(directory, 'dump97', 'band2', 'band.txt'))
    assert tokens[10:12] == ['1', '14'], 'dumped wavelet and ROI shift %s' % tokens[10:12]
    with open(os.path.join(directory, 'dump97', 'band2', 'band.j2k'), 'rb') as stream:
        assert stream.read() == result.codestream, 'dumped band 2 codestream'
    quality = psnr(images[2] & 0xFFF, decode(result.codestream, width, height, 'frame97'))
    assert quality > 55.0, 'band 2 PSNR %.2f dB' % quality

    # reset values with a new size give one lossless 5/3 band from a band file
    samples = os.path.join(directory, 'band0.u16')
    images[3].astype('<u2').tofile(samples)
    registers = os.path.join(directory, 'frame53.txt')
    with open(registers, 'w') as out:
        out.write('0x100 0x%08x\n' % (width | height << 16))
    output = os.path.join(directory, 'out53')
    run = subprocess.run(
        [sys.executable, '-m', 'ij2model', 'frame', '--regs', registers, '--in', samples,
         '--out-dir', output, '--quiet'],
        cwd=os.path.dirname(os.path.abspath(__file__)), capture_output=True, text=True)
    assert run.returncode == 0, run.stderr
    with open(os.path.join(output, 'band0.j2k'), 'rb') as stream:
        assert stream.read() == encode(images[3], Config(width=width, height=height)).codestream

    # take the layer rates, and carry the padding bit to the config
    settings = frame.FrameSettings([(0x130, 300)])
    assert settings.config().rates == [300]
    assert frame.FrameSettings([(0x108, 1 | 1 << 25)]).config().pad, 'padding bit lost'
    return 'bands 0 and 2 of a 9/7 frame, PSNR of band 2 %.2f dB, one 5/3 band' % quality


@test
def fixed_rate_padding():
    width, height = 300, 260
    image = smooth(width, height, 91)
    config = Config(width=width, height=height, layers=2, rates=[200, 700], pad=True)
    result = encode(image, config)
    _, parts, _ = split_tile_parts(result.codestream)
    padded = 0
    for tile, part in zip(result.tiles, parts):
        budget = tile.width * tile.height * 700 // 2048
        unpadded = 14 + sum(len(p.data) for p in tile.packets)
        position = 12
        while part[position:position + 2] == b'\xff\x64':
            size = 2 + struct.unpack_from('>H', part, position + 2)[0]
            assert size >= 6 and part[position + 4:position + 6] == b'\0\0', 'COM header'
            assert not any(part[position + 6:position + size]), 'COM payload not zero'
            position += size
        assert part[position:position + 2] == b'\xff\x93', 'SOD after the COM segments'
        assert len(part) == (budget if budget - unpadded >= 6 else unpadded), 'tile %d' % tile.index
        padded += position > 12

    # the segments split at 65,537 bytes and never leave a remainder under six
    for left in (6, 65537, 65538, 65543, 65544, 200000):
        fill = codestream.padding(0, left)
        assert len(fill) == left, 'padding of %d bytes' % left
        sizes = []
        position = 0
        while position < len(fill):
            sizes.append(2 + struct.unpack_from('>H', fill, position + 2)[0])
            position += sizes[-1]
        assert position == left and min(sizes) >= 6 and max(sizes) <= 65537, sizes
    assert codestream.padding(100, 105) == b'', 'a tile-part 5 bytes short is padded'
    decoded = decode(result.codestream, width, height, 'padded')
    quality = psnr(image, decoded)
    assert quality > 30.0, 'padded codestream PSNR %.2f dB' % quality
    return '%d of %d tile-parts padded, PSNR %.2f dB' % (padded, len(parts), quality)


@test
def allocation_read_back():
    width, height = 300, 260
    image = smooth(width, height, 92)
    checked = 0
    for style, progression, sop, eph in ((0, 0, True, False), (t1.CBS_TERMALL, 2, False, True),
                                         (0x3E, 2, True, True)):
        config = Config(width=width, height=height, layers=8, progression=progression, style=style,
                        sop=sop, eph=eph, rates=[60, 120, 200, 300, 450, 650, 900, 0])
        result = encode(image, config)
        _, parts, _ = split_tile_parts(result.codestream)
        allocations = {}
        for tile, part in zip(result.tiles, parts):
            allocation, layer_bytes = t2.read_tile_allocation(
                part, tile.blocks, tile.grids, config.levels, config.layers, progression, style, sop, eph)
            assert allocation == [list(layers) for layers in tile.allocation], 'tile %d' % tile.index
            assert 14 + sum(layer_bytes) == len(part), 'tile %d layer bytes' % tile.index
            allocations[tile.index] = allocation
            checked += 1

        # the read-back allocation gives the same codestream again
        config.allocation_of = lambda index, tile: allocations[index]
        assert encode(image, config).codestream == result.codestream, 'style 0x%02x' % style
    return '%d tile-parts read back' % checked


@test
def accuracy_command():
    width, height = 160, 120
    directory = os.path.join(WORK, 'accuracy')
    shutil.rmtree(directory, ignore_errors=True)
    os.makedirs(directory)
    image = smooth(width, height, 78)
    samples = os.path.join(directory, 'in.u16')
    image.astype('<u2').tofile(samples)
    config = Config(width=width, height=height, wavelet='97', base_step=8.0, rates=[819])
    stream = os.path.join(directory, 'band.j2k')
    with open(stream, 'wb') as out:
        out.write(encode(image, config).codestream)
    run = subprocess.run(
        [sys.executable, '-m', 'ij2model', 'accuracy', '--width', str(width), '--height',
         str(height), '--wavelet', '97', '--base-step', '8', '--rates', '819', '--in', samples,
         stream], cwd=os.path.dirname(os.path.abspath(__file__)), capture_output=True, text=True)
    assert run.returncode == 0, run.stderr
    lines = run.stdout.splitlines()
    assert len(lines) == 3 and lines[0].startswith('model 97 ') and lines[1].startswith(
        'model 97f'), run.stdout
    fixed = float(lines[0].split()[-2])
    rated = float(lines[2].split()[2])
    assert rated == fixed, 'the model codestream rated %.3f dB, expected %.3f' % (rated, fixed)
    return 'codestream ' + lines[2].split(' ', 1)[1]


@test
def compare_locates_differences():
    from ij2model.compare import compare
    image = smooth(300, 200, 50)
    config = Config(width=300, height=200, levels=3, layers=2, layer_passes=[3, 0],
                    sop=True, eph=True)
    result = encode(image, config)
    assert compare(result, result.codestream) == []
    tile = result.tiles[1]
    packet = next(p for p in tile.packets if p.pieces)
    k, start, length = packet.pieces[0]
    offset = (len(result.header) + len(result.tiles[0].data) + 14
              + sum(len(p.data) for p in tile.packets[:packet.index])
              + 6 + len(packet.header) + 2 + length // 2)
    broken = bytearray(result.codestream)
    broken[offset] ^= 0x10
    report = compare(result, bytes(broken))
    assert len(report) == 1 and 'tile 1:' in report[0], report
    assert 'body of block %d, codeword byte %d' % (k, start + length // 2) in report[0], report
    assert compare(result, result.codestream[:-2]) == [
        'codestream does not end with EOC after the last tile-part']
    return report[0]


def main():
    global WORK
    parser = argparse.ArgumentParser()
    parser.add_argument('--work', default=WORK, help='directory for scratch files')
    parser.add_argument('names', nargs='*', help='run only these tests')
    args = parser.parse_args()
    WORK = os.path.abspath(args.work)
    os.makedirs(WORK, exist_ok=True)

    selected = [t for t in TESTS if not args.names or t.__name__ in args.names]
    known = {}
    listing = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'KNOWN_ISSUES')
    if os.path.exists(listing):
        with open(listing) as text:
            for line in text:
                if line.strip() and not line.startswith('#'):
                    head, _, reason = line.partition(':')
                    name, _, checks = head.partition(',')
                    known[name.strip()] = (checks.split(), reason.strip())
    passed = failed = 0
    known_failures = 0
    for number, function in enumerate(selected, 1):
        start = time.time()
        try:
            detail = function()
        except Exception as error:  # noqa: BLE001
            # Excuse only the check that the test's entry names; any other failure of it counts
            check = getattr(error, 'check', type(error).__name__)
            checks, reason = known.get(function.__name__, ([], ''))
            if check in checks:
                known_failures += 1
                print('[%2d/%d] known issue %s, %s: %s (%s)' % (
                    number, len(selected), function.__name__, check, error, reason), flush=True)
                continue
            failed += 1
            print('[%2d/%d] FAIL %s: %s: %s' % (number, len(selected), function.__name__,
                                               check, error), flush=True)
            continue
        if function.__name__ in known:
            print('[%2d/%d] %s passes now and can leave KNOWN_ISSUES' % (
                number, len(selected), function.__name__), flush=True)
        passed += 1
        print('[%2d/%d] pass %s (%.1f s)%s' % (number, len(selected), function.__name__,
                                               time.time() - start,
                                               ': ' + detail if detail else ''), flush=True)
    if known_failures:
        print('%d known issues from KNOWN_ISSUES' % known_failures)
    print('%d passed, %d failed' % (passed, failed))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
