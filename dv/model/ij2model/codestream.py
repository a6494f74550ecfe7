# Main header and tile-parts

import struct

from .blocks import exponent
from .t1 import SB_LL, SB_HL, SB_LH, SB_HH

SOC = b'\xff\x4f'
SOD = b'\xff\x93'
EOC = b'\xff\xd9'
COM_MAX = 65537


def marker_segment(code, body):
    return struct.pack('>HH', code, len(body) + 2) + body


def siz(config):
    body = struct.pack('>HIIIIIIIIH', 0, config.width, config.height, 0, 0,
                       config.tile, config.tile, 0, 0, 1)
    body += bytes((0x0B, 1, 1))
    return marker_segment(0xFF51, body)


def cod(config):
    scod = (0x02 if config.sop else 0) | (0x04 if config.eph else 0)
    body = struct.pack('>BBHB', scod, config.progression, config.layers, 0)
    reversible = getattr(config, 'wavelet', '53') == "53"
    body += bytes((config.levels, 4, 4, config.style, int(reversible)))
    return marker_segment(0xFF52, body)


def qcd(config):
    if getattr(config, 'wavelet', '53') != '53':
        body = bytes([0x42])
        for step_exponent, mantissa in config.quant_steps():
            body += struct.pack('>H', (step_exponent << 11) | mantissa)
        return marker_segment(0xFF5C, body)
    orients = [SB_LL] + [SB_HL, SB_LH, SB_HH] * config.levels
    body = bytes([0x40] + [exponent(o) << 3 for o in orients])
    return marker_segment(0xFF5C, body)


def rgn(config):
    return marker_segment(0xFF5E, bytes((0, 0, config.roi_shift)))


def main_header(config):
    header = SOC + siz(config) + cod(config) + qcd(config)
    if getattr(config, 'roi_enable', False):
        header += rgn(config)
    return header


def padding(length, budget):
    """COM segments that fill a tile-part of this length up to its budget."""
    left = budget - length if budget is not None and budget - length >= 6 else 0
    segments = b''
    while left:
        size = min(left, COM_MAX)

        # Never leave a remainder shorter than a segment header
        if 0 < left - size < 6:
            size = left - 6
        segments += struct.pack('>HHH', 0xFF64, size - 2, 0) + bytes(size - 6)
        left -= size
    return segments


def tile_part(index, packets, budget=None):
    body = b''.join(p.data for p in packets)
    fill = padding(12 + 2 + len(body), budget)
    length = 12 + len(fill) + 2 + len(body)
    sot = struct.pack('>HHHIBB', 0xFF90, 10, index, length, 0, 1)
    return sot + fill + SOD + body
