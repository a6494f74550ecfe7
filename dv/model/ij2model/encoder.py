# Band encoder

from dataclasses import dataclass, field

import numpy as np

from . import blocks as blockmod
from . import codestream, dwt, quant, ratecontrol, roi, t1, t2

PROGRESSION_CODES = {'LRCP': 0, 'RPCL': 2}


@dataclass
class Config:
    width: int
    height: int
    tile: int = 256
    levels: int = 5
    layers: int = 1
    layer_passes: list = field(default_factory=list)
    progression: int = 0
    style: int = 0
    sop: bool = False
    eph: bool = False
    roi_enable: bool = False
    roi_shift: int = 0
    vertical_first: bool = True
    zero_blocks: set = field(default_factory=set)
    wavelet: str = '53'
    steps: list = field(default_factory=list)
    reciprocals: list = field(default_factory=list)
    base_step: float = 1.0
    rates: list = field(default_factory=list)
    roi_rects: list = field(default_factory=list)
    omit_hh: bool = False
    drop_planes: int = 0
    zero_rows: list = field(default_factory=list)
    pad: bool = False
    allocation_of: object = None
    closed_tiles: dict = field(default_factory=dict)
    kept_allocation: set = field(default_factory=set)

    def layer_caps(self):
        caps = list(self.layer_passes[:self.layers])
        caps += [0] * (self.layers - len(caps))
        return caps

    def layer_rates(self):
        rates = list(self.rates[:self.layers])
        rates += [0] * (self.layers - len(rates))
        return rates

    def quant_steps(self):
        if self.steps:
            return list(self.steps)
        return quant.default_steps(self.levels, self.wavelet, self.base_step)

    def quant_reciprocals(self):
        """QSTEP[31:16] of every subband, the nominal value where none is given."""
        given = list(self.reciprocals)
        return [given[i] if i < len(given) and given[i] is not None
                else quant.reciprocal(mantissa)
                for i, (_, mantissa) in enumerate(self.quant_steps())]

    def qstep_words(self):
        return [quant.qstep_word(exponent, mantissa, recip) for (exponent, mantissa), recip
                in zip(self.quant_steps(), self.quant_reciprocals())]


class TileResult:
    __slots__ = ('index', 'tx', 'ty', 'x0', 'y0', 'width', 'height', 'samples',
                 'subbands', 'blocks', 'grids', 'allocation', 'zero_blocks',
                 'packets', 'data', 'rate')


class BandResult:
    __slots__ = ('config', 'header', 'tiles', 'codestream')


def allocate(blocks, caps, zero_blocks=()):
    """Cumulative pass counts of every block per layer."""
    allocation = []
    for block in blocks:
        total = 0 if block.k in zero_blocks else len(block.code.passes)
        layers = []
        taken = 0
        for cap in caps:
            taken = total if cap == 0 else max(taken, min(total, cap))
            layers.append(taken)
        allocation.append(layers)
    return allocation


def encode_tile(samples, config, record_decisions=False, zero_blocks=(), origin=(0, 0), index=0):
    tile = TileResult()
    tile.samples = samples
    tile.height, tile.width = samples.shape
    tile.subbands = dwt.decompose(samples, config.levels, config.vertical_first,
                                  config.wavelet)

    # quantize the irreversible path
    weights = []
    mbs = None
    if config.wavelet == '53':
        steps = [1.0] * len(tile.subbands)
    else:
        mbs = []
        steps = []
        for subband, (exponent, mantissa), recip in zip(
                tile.subbands, config.quant_steps(), config.quant_reciprocals()):
            step = quant.decode_step(exponent, mantissa, subband.orient)
            if config.wavelet == '97':
                subband.coefficients = quant.quantize_fixed(subband.transform, exponent,
                                                            recip, subband.orient)
            else:
                subband.coefficients = quant.quantize(subband.transform, step)
            mbs.append(quant.magnitude_bits(exponent))
            steps.append(step)
    for subband, step in zip(tile.subbands, steps):
        norm = quant.synthesis_norm(config.wavelet, subband.level, subband.orient)
        weights.append((step * norm) ** 2)

    tile.blocks, tile.grids = blockmod.partition(tile.subbands, mbs)
    masks = None
    if config.roi_enable:
        masks = roi.subband_masks(tile.subbands, config.levels,
                                  origin + (tile.width, tile.height),
                                  config.roi_rects, config.wavelet)
    failed = set(zero_blocks)
    tile.zero_blocks = set(zero_blocks)
    for block in tile.blocks:
        block.weight = weights[block.subband_index]
        values = block.coefficients
        if masks is not None:
            # ROI samples move up by the shift, above every background plane
            block.roi_mask = masks[block.subband_index][
                block.y0:block.y0 + block.height, block.x0:block.x0 + block.width]
            block.mb += config.roi_shift
            values = np.where(block.roi_mask, values << config.roi_shift, values)
        largest = int(np.abs(values).max()) if values.size else 0
        if largest.bit_length() > block.mb:
            raise ValueError('tile at %d,%d block %d: a magnitude of %d bits exceeds Mb = %d'
                             % (origin + (block.k, largest.bit_length(), block.mb)))
        if config.omit_hh and block.level == 1 and block.orient == t1.SB_HH:
            # an omitted block never reaches an engine, and its descriptor carries zbp = Mb
            # and ROI mode NONE
            tile.zero_blocks.add(block.k)
            values = np.zeros_like(values)
            if block.roi_mask is not None:
                block.roi_mask = np.zeros_like(block.roi_mask)
        block.code = t1.code_block(values, block.orient, block.mb, config.style,
                                   record_decisions, config.drop_planes)
    zero_blocks = tile.zero_blocks
    if config.allocation_of is not None:
        tile.allocation = config.allocation_of(index, tile)
    elif any(config.layer_rates()) and index in config.kept_allocation:
        # Code the tile again from the allocation made before its blocks failed
        first = ratecontrol.allocate(tile, config, zero_blocks - failed)
        tile.allocation = [[0] * len(layers) if k in failed else list(layers)
                           for k, layers in enumerate(first)]
    elif any(config.layer_rates()):
        tile.allocation = ratecontrol.allocate(tile, config, zero_blocks)
    else:
        tile.allocation = allocate(tile.blocks, config.layer_caps(), zero_blocks)
    tile.packets = t2.tile_packets(tile.blocks, tile.grids, config.levels,
                                   tile.allocation, config.layers,
                                   config.progression, config.style,
                                   config.sop, config.eph,
                                   config.closed_tiles.get(index))
    return tile


def padded_budget(config, samples):
    """Tile-part length that fixed-rate padding fills up to, None without padding."""
    rate = config.layer_rates()[-1]
    if not config.pad or rate == 0:
        return None
    return rate * samples // 2048


def encode(words, config, record_decisions=False, progress=None):
    """Encode one band; words is a height x width array of input words."""
    image = dwt.level_shift(words).reshape(config.height, config.width)

    # lost staging lines reach the transform as zero
    for first, last in config.zero_rows:
        image[first:last + 1, :] = 0
    result = BandResult()
    result.config = config
    result.header = codestream.main_header(config)
    result.tiles = []
    stream = bytearray(result.header)
    for index, tx, ty, x0, y0, width, height in dwt.tile_grid(
            config.width, config.height, config.tile):
        zero = {k for t, k in config.zero_blocks if t == index}
        tile = encode_tile(image[y0:y0 + height, x0:x0 + width], config,
                           record_decisions, zero, (x0, y0), index)
        tile.index, tile.tx, tile.ty = index, tx, ty
        tile.x0, tile.y0 = x0, y0
        tile.data = codestream.tile_part(index, tile.packets, padded_budget(config, width * height))
        stream += tile.data
        result.tiles.append(tile)
        if progress:
            progress(tile)
    stream += codestream.EOC
    result.codestream = bytes(stream)
    return result
