#!/usr/bin/env python3
"""Top-level tests of Iisalmi-J2K: make inputs, simulate, compare with the model and the decoder."""

import argparse
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

import plans_codeword
import plans_frames
import plans_protect
import plans_rate
import plans_recovery

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / 'dv' / 'tests' / 'cases'
TB = ROOT / 'dv' / 'tb'
sys.path.insert(0, str(ROOT / 'dv' / 'model'))

import plans_coding  # noqa: E402
import plans_void  # noqa: E402

# Units the top level instantiates, and the shared testbench models it needs
TOP_SOURCES = ['rtl/ij2_top.f', 'dv/common/ij2_axi_mem.sv', 'dv/common/ij2_axi_chk.sv']
TOP_UNITS = ['ij2_rst_sync', 'ij2_regs', 'ij2_pix', 'ij2_dwt', 'ij2_cstore', 'ij2_disp', 'ij2_engine',
             'ij2_pcrd', 'ij2_t2', 'ij2_cs', 'ij2_mem']

# Register offsets of doc/interface.rst
REG = dict(CTRL=0x008, STATUS=0x00C, IRQ_ENABLE=0x014, FRAME_COUNT=0x02C, STAGE_BASE=0x060,
           STAGE_LOG2=0x064,
           SLOT_BASE=0x068, SLOT_CFG=0x06C, CW_OFF=0x070, REC_OFF=0x074, HULL_OFF=0x078,
           TP_OFF=0x07C, SPARE_OFF=0x080, ROI_OFF=0x084, IMG_SIZE=0x100, TILING=0x104,
           CODING=0x108, ROI_SHIFT=0x10C, LAYER_RATE0=0x130, QSTEP0=0x150)
EVENT_NO_SOF = 0x04
IRQ_FRAME_DONE = 2
EVENT_COEF_RERR = 0x13
SLOT_BASE = 0x0100_0000
LOSSY_PSNR_FLOOR = 30.0
STYLE_TERMALL = 0x04


def log(text):
    print(text, flush=True)


# ---------------------------------------------------------------- images

def scene(kind, width, height, seed=1):
    """Synthetic 12-bit scene, deterministic for its arguments."""
    rng = np.random.default_rng(seed)
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    if kind == 'gradient':
        image = (x * 4095 / max(width - 1, 1) * 0.6 + y * 4095 / max(height - 1, 1) * 0.4)
    elif kind == 'texture':
        image = 2048 + 900 * np.sin(x / 5.0) * np.cos(y / 7.0) + 400 * np.sin((x + 2 * y) / 3.0)
        image += rng.normal(0, 30, (height, width))
    elif kind == 'noise':
        image = rng.integers(0, 4096, (height, width))
    elif kind == 'flat':
        image = np.full((height, width), 1234)
    elif kind == 'zero':
        image = np.zeros((height, width))
    elif kind == 'scene':
        # Land, cloud and sea with sensor noise, and a zero patch for all-zero tiles
        image = 1500 + 600 * np.sin(x / 23.0) + 500 * np.cos(y / 17.0) + 200 * np.sin((x * y) / 900.0)
        image += rng.normal(0, 12, (height, width))
        image[: height // 3, width // 2:] = 3900
        if width >= 256 and height >= 128:
            image[height - 64:, :256] = 0
    else:
        raise ValueError(kind)
    return np.clip(np.rint(image), 0, 4095).astype(np.uint16)


def case_image(kind, width, height, seed=1):
    """Read the case image from dv/tests/cases, writing it on first use."""
    CASES.mkdir(parents=True, exist_ok=True)
    path = CASES / f'{kind}_{width}x{height}_s{seed}.pgm'
    if not path.exists():
        image = scene(kind, width, height, seed)
        with open(path, 'wb') as handle:
            handle.write(f'P5\n{width} {height}\n4095\n'.encode())
            handle.write(image.astype('>u2').tobytes())
    with open(path, 'rb') as handle:
        data = handle.read()
    header = data.split(b'\n', 3)
    width, height = (int(v) for v in header[1].split())
    image = np.frombuffer(header[3], dtype='>u2').reshape(height, width).astype(np.uint16)
    return path, image


# ---------------------------------------------------------------- settings

@dataclass
class Settings:
    width: int
    height: int
    tile_code: int = 0
    levels: int = 5
    layers: int = 1
    progression: str = 'LRCP'
    bands: int = 0x1
    style: int = 0
    sop: bool = False
    eph: bool = False
    wavelet: str = '53'
    zero_blocks: tuple = ()

    @property
    def lossless(self):
        return self.wavelet == '53' and not self.zero_blocks

    def model_config(self):
        from ij2model import frame
        config = frame.FrameSettings(self.registers()).config()
        config.zero_blocks = set(self.zero_blocks)
        return config

    def registers(self):
        tiling = (self.tile_code | self.levels << 4 | (self.wavelet == '97') << 8
                  | (self.progression == 'RPCL') << 9 | self.layers << 12)
        coding = self.bands | self.style << 8 | self.sop << 16 | self.eph << 17
        writes = [(REG['IMG_SIZE'], self.width | self.height << 16), (REG['TILING'], tiling),
                  (REG['CODING'], coding)]
        writes += [(REG['LAYER_RATE0'] + 4 * layer, 0) for layer in range(8)]
        if self.wavelet == '97':
            from ij2model import quant
            # A base step of 1 saturates the LL magnitudes of a full-range gradient, so use 2
            steps = quant.default_steps(self.levels, base=2.0)
            writes += [(REG['QSTEP0'] + 4 * index, quant.qstep_word(exponent, mantissa))
                       for index, (exponent, mantissa) in enumerate(steps)]
        return writes


def memory_map():
    """Staging buffers of 256 KB and eight 2 MB tile slots, enough for 256-sample tiles."""
    return [(REG['STAGE_BASE'], 0x0010_0000), (REG['STAGE_LOG2'], 18),
            (REG['SLOT_BASE'], SLOT_BASE), (REG['SLOT_CFG'], 8 | 21 << 8 | 14 << 16),
            (REG['CW_OFF'], 0x4_0000), (REG['REC_OFF'], 0xC_0000), (REG['HULL_OFF'], 0xD_0000),
            (REG['ROI_OFF'], 0xE_0000), (REG['TP_OFF'], 0x10_0000), (REG['SPARE_OFF'], 0x14_0000),
            (REG['IRQ_ENABLE'], 0x1F)]


# ---------------------------------------------------------------- test plans

@dataclass
class Expected:
    band: int
    image: np.ndarray
    settings: Settings = None


@dataclass
class Plan:
    name: str
    kind: str
    quick: bool
    commands: list = field(default_factory=list)
    expected: list = field(default_factory=list)
    max_cycles: int = 20_000_000
    checks: list = field(default_factory=list)
    starts: tuple = ()

    def add(self, line):
        self.commands.append(line)

    def program(self, settings, commit=True):
        for addr, value in settings.registers():
            self.add(f'write {addr:03x} {value:08x}')
        if commit:
            self.add('commit')

    def program_memory(self):
        for addr, value in memory_map():
            self.add(f'write {addr:03x} {value:08x}')

    def frame(self, band, image, hex_path, gap=0, settings=None, expect=True):
        height, width = image.shape
        self.add(f'frame {band} {hex_path} {width} {height} {gap}')
        if expect:
            self.expected.append(Expected(band, image, settings))


def hex_file(work, image, tag):
    path = work / f'in_{tag}.hex'
    rng = np.random.default_rng(image.size)
    noisy = image.astype(np.uint32) | (rng.integers(0, 16, image.shape, dtype=np.uint32) << 12)
    path.write_text(''.join(f'{v:04x}\n' for v in noisy.ravel()))
    return path


def plan_selftest_streams(work):
    """Sensor, sink and host against the loopback stand-in: four skewed bands, two frames each."""
    plan = Plan('tb_selftest_streams', 'loopback', True)
    plan.add('seed 11')
    plan.add('read 000 494a3200')
    plan.add('read 004 00010000')
    for index, band_rate in enumerate((100, 70, 40, 90)):
        plan.add(f'rate {index} {band_rate}')
    plan.add('line_gap 2 3')
    plan.add('sink 30')
    first = Settings(37, 9)
    plan.program(first)
    plan.add('write_refused 104 00000051')
    images = [scene('noise', 37, 9, band + 1) for band in range(4)]
    for band in range(4):
        path = hex_file(work, images[band], f'b{band}f0')
        plan.frame(band, images[band], path, gap=band * 150, settings=first)
    plan.add('wait_commit')
    second = Settings(16, 5)
    plan.program(second)
    for band in range(4):
        image = scene('gradient', 16, 5)
        plan.frame(band, image, hex_file(work, image, f'b{band}f1'), settings=second)
    plan.add('wait_commit')

    # Generated frames need no file
    third = Settings(16, 5)
    plan.program(third)
    ramp = np.tile((np.arange(16) * 4095 // 15).astype(np.uint16), (5, 1))
    plan.frame(1, ramp, 'ramp', settings=third)
    plan.frame(2, np.zeros((5, 16), dtype=np.uint16), 'zero', settings=third)
    plan.frame(3, np.full((5, 16), 2048, dtype=np.uint16), 'mid', settings=third)
    plan.add('wait_streams 11 200000')
    plan.add('end')
    return plan


def plan_selftest_reset(work):
    """Reset in mid-traffic, first-cycle transfers, then a clean frame."""
    plan = Plan('tb_selftest_reset', 'loopback', True)
    plan.add('seed 5')
    settings = Settings(64, 40)
    plan.program(settings)
    image = scene('texture', 64, 40)
    plan.frame(0, image, hex_file(work, image, 'cut'), expect=False)
    plan.add('wait_output 20 100000')
    plan.add('reset 7 first')
    plan.program(settings)
    plan.frame(0, image, hex_file(work, image, 'after'), settings=settings)
    plan.add('wait_streams 1 100000')
    plan.add('end')
    return plan


def plan_one_band(work, name, image_kind, width, height, quick, seed=1, kind='top'):
    """One band, 5/3, one layer, five levels."""
    plan = Plan(name, kind, quick)
    plan.add(f'seed {seed}')
    plan.add('sink 30')
    plan.program_memory()
    settings = Settings(width, height)
    plan.program(settings)
    _, image = case_image(image_kind, width, height, seed)
    plan.frame(0, image, hex_file(work, image, 'b0'), settings=settings)
    plan.add('wait_sensors 20000000')
    plan.add('wait_streams 1 20000000')
    plan.add(f'expect_irq {IRQ_FRAME_DONE} 1')
    plan.add(f'read {REG["FRAME_COUNT"]:03x} 00000001')
    plan.add('expect_no_events')
    plan.add('end')
    return plan


def plan_four_bands(work, quick):
    """Four skewed bands with settings changed every frame."""
    plan = Plan('four_bands_settings' if quick else 'four_bands_settings_long', 'top', quick)
    plan.add('seed 21')
    plan.add('sink 30')
    for band, band_rate in enumerate((100, 80, 60, 95)):
        plan.add(f'rate {band} {band_rate}')
    plan.program_memory()
    size = (64, 40) if quick else (300, 260)
    frames = [Settings(*size, levels=5, bands=0xF),
              Settings(*size, levels=3, progression='RPCL', sop=True, eph=True, bands=0xF),
              Settings(*size, levels=2, layers=3, bands=0x5)]
    skew = (0, 700, 2500, 5000)
    for index, settings in enumerate(frames):
        plan.program(settings)
        for band in range(4):
            _, image = case_image(('scene', 'texture', 'noise', 'gradient')[(band + index) % 4], *size,
                                  seed=band + 1)
            enabled = bool(settings.bands >> band & 1)
            plan.frame(band, image, hex_file(work, image, f'b{band}f{index}'),
                       gap=skew[band] if index == 0 else 0, settings=settings, expect=enabled)
        plan.add('wait_commit')
    plan.add('wait_sensors 40000000')
    plan.add(f'wait_streams {len(plan.expected)} 40000000')
    plan.add(f'expect_irq {IRQ_FRAME_DONE} 1')
    plan.add(f'read {REG["FRAME_COUNT"]:03x} {len(frames):08x}')
    plan.add('expect_no_events')
    plan.add('end')
    return plan


def plan_review_settings(work):
    """The review's case: a 9/7 frame with three layers and TERMALL follows a 5/3 frame while
    the earlier frame is still in flight, on four skewed bands."""
    plan = Plan('frame_settings_97', 'top', True)
    plan.add('seed 23')
    plan.add('sink 30')
    plan.program_memory()
    frames = [Settings(64, 40, bands=0xF),
              Settings(64, 40, bands=0xF, wavelet='97', layers=3, style=STYLE_TERMALL),
              Settings(64, 40, bands=0xF, levels=4, progression='RPCL')]
    skew = (0, 400, 1200, 2400)
    for index, settings in enumerate(frames):
        plan.program(settings)
        for band in range(4):
            _, image = case_image(('texture', 'scene', 'gradient', 'noise')[(band + index) % 4], 64, 40,
                                  seed=band + 1)
            plan.frame(band, image, hex_file(work, image, f'b{band}f{index}'),
                       gap=skew[band] if index == 0 else 0, settings=settings)
        plan.add('wait_commit')
    plan.add('wait_sensors 40000000')
    plan.add(f'wait_streams {len(plan.expected)} 40000000')
    plan.add('expect_no_events')
    plan.add('end')
    return plan


def plan_lost_block(work):
    """A poisoned coefficient read sends that block with zero passes and logs the block."""
    plan = Plan('lost_block', 'top', True)
    plan.add('seed 81')
    plan.program_memory()
    block = 5
    settings = Settings(64, 40, zero_blocks=((0, block),))
    plan.program(settings)

    # Poison every read of block 5's coefficients in slot 0, which the first band-tile takes
    base = SLOT_BASE + (block << 13)
    plan.add(f'mem_error read {base:08x} {base + (1 << 13) - 1:08x} poison')
    _, image = case_image('texture', 64, 40, 6)
    plan.frame(0, image, hex_file(work, image, 'b0'), settings=settings)
    plan.add('wait_sensors 5000000')
    plan.add('wait_streams 1 5000000')
    plan.add(f'expect_event {EVENT_COEF_RERR:02x} 1 {block}')
    plan.add('end')
    return plan


def plan_edge_tiles(work):
    """Edge tiles one sample wide and tall, then a frame with all-zero tiles."""
    plan = Plan('edge_and_zero_tiles', 'top', True)
    plan.add('seed 31')
    plan.program_memory()
    first = Settings(257, 257)
    plan.program(first)
    _, noise = case_image('noise', 257, 257, 3)
    plan.frame(0, noise, hex_file(work, noise, 'edge'), settings=first)
    plan.add('wait_commit')
    second = Settings(300, 260, levels=5)
    plan.program(second)
    _, zero = case_image('zero', 300, 260)
    plan.frame(0, zero, hex_file(work, zero, 'zero'), settings=second)
    plan.add('wait_sensors 20000000')
    plan.add('wait_streams 2 20000000')
    plan.add('expect_no_events')
    plan.add('end')
    return plan


def plan_reset(work):
    """Reset under traffic, a transfer on every port in the first cycle, then a good frame."""
    plan = Plan('reset_mid_traffic', 'top', True)
    plan.add('seed 41')
    plan.program_memory()
    settings = Settings(128, 96, bands=0xF)
    plan.program(settings)
    for band in range(4):
        _, image = case_image('noise', 128, 96, band + 7)
        plan.frame(band, image, hex_file(work, image, f'cut{band}'), gap=band * 300, expect=False)
    plan.add('wait_output 64 5000000')
    plan.add('reset 9 first')
    plan.add('wait 200')
    plan.add('drain_log')
    plan.add('clear_events')
    plan.program_memory()
    after = Settings(64, 40)
    plan.program(after)
    _, image = case_image('scene', 64, 40, 2)
    plan.frame(0, image, hex_file(work, image, 'after'), settings=after)
    plan.add('wait_sensors 5000000')
    plan.add('wait_streams 1 5000000')
    plan.add('expect_no_events')
    plan.add('end')
    return plan


def plan_reset_events(work):
    """Samples in the first cycle after reset are dropped silently while the block is disabled;
    once it is enabled, samples without a SOF are logged."""
    plan = Plan('stray_samples', 'top', True)
    plan.add('seed 43')
    plan.add('wait 100')
    plan.add('reset 5 first')
    plan.add('wait 200')
    plan.add(f'expect_event {EVENT_NO_SOF:02x} 0')
    plan.add('write 008 00000001')
    plan.add('frame 2 zero 16 2 0')
    plan.add('fault 2 no_sof 0 0')
    plan.add('wait_sensors 100000')
    plan.add('wait 200')
    plan.add(f'expect_event {EVENT_NO_SOF:02x} 1')
    plan.add('end')
    return plan


def plan_upsets(work, quick):
    """Single-bit upsets in SECDED RAMs and voted registers leave the output unchanged."""
    plan = Plan('upsets' if quick else 'upsets_long', 'top', quick)
    plan.add('seed 51')
    plan.program_memory()
    size = (64, 40) if quick else (300, 260)
    settings = Settings(*size)
    plan.program(settings)
    _, image = case_image('texture', *size, 4)
    plan.frame(0, image, hex_file(work, image, 'b0'), settings=settings)
    count = 6 if quick else 40
    plan.add(f'upset {count} {20000 if quick else 300000}')
    plan.add('wait_sensors 20000000')
    plan.add('wait_streams 1 20000000')
    plan.add('wait_upsets')
    plan.add('expect_cor 1')
    plan.add('end')
    return plan


def plan_registers(work):
    """Reset values, partial writes, undefined offsets and the commit protocol at the top ports."""
    plan = Plan('registers', 'top', True)
    plan.add('seed 71')
    full = 0xFFFFFFFF
    for addr, value, mask in ((0x000, 0x494A3200, full), (0x004, 0x00010000, full), (0x008, 0, full),
                              (0x014, 0, full), (0x06C, 0x000E0004, 0x001F00FF), (0x088, 0x00040000, full),
                              (0x08C, 0x8000, 0xFFFF), (0x090, 64, 0xFF), (0x094, 16, 0xFFFF),
                              (0x100, 0x01000100, 0x7FFF7FFF), (0x104, 0x1050, 0xF373),
                              (0x108, 0x1, 0x07F3FF0F), (0x130, 0, 0xFFFF), (0x150, 0, full),
                              (0x1FC, 0, full), (0xFFC, 0, full)):
        plan.add(f'read {addr:03x} {value:08x} {mask:08x}')

    # Update only the enabled bytes
    plan.add('write 070 11223344')
    plan.add('write_strb 070 aabbccdd 5')
    plan.add('read 070 11bb33dd')

    # Ignore writes to undefined offsets
    plan.add('write 1fc 12345678')
    plan.add('read 1fc 00000000')

    # Refuse shadow writes while a commit is pending, then withdraw it
    plan.add('write 100 00200040')
    plan.add('commit')
    plan.add('read 00c 00000004 00000004')
    plan.add('write_refused 100 00100010')
    plan.add('read 100 00200040')
    plan.add('write 008 00000005')
    plan.add('read 00c 00000000 00000004')
    plan.add('write 100 00100010')
    plan.add('read 100 00100010')
    plan.add('end')
    return plan


def plan_sensor_faults(work):
    """Line-length and sync faults on one band, each followed by a clean frame."""
    plan = Plan('sensor_faults', 'top', False)
    plan.add('seed 61')
    plan.program_memory()
    settings = Settings(64, 40)
    plan.program(settings)
    _, image = case_image('texture', 64, 40, 5)
    path = hex_file(work, image, 'b0')

    # Pad a short line with mid-scale samples
    short = image.copy()
    short[5, 64 - 7:] = 2048
    plan.frame(0, short, path, settings=settings)
    plan.add('fault 0 short 5 7')

    # Drop the excess of a long line
    plan.frame(0, image, path, settings=settings)
    plan.add('fault 0 long 9 5')

    # Finish a frame cut by an early SOF with mid-scale lines
    early = image.copy()
    early[20:, :] = 2048
    plan.frame(0, early, path, settings=settings)
    plan.add('fault 0 sof_early 20 0')
    plan.frame(0, image, path, settings=settings)

    # Drop a frame that never had a SOF
    plan.frame(0, image, path, expect=False)
    plan.add('fault 0 no_sof 0 0')
    plan.frame(0, image, path, settings=settings)
    plan.add('wait_sensors 20000000')
    plan.add(f'wait_streams {len(plan.expected)} 20000000')
    for code in (0x01, 0x02, 0x03, EVENT_NO_SOF):
        plan.add(f'expect_event {code:02x} 1')
    plan.add('end')
    return plan


def plan_netlist_voted_copies(work):
    """One copy of each listed voted register flipped in the netlist mid-frame: the output stays the
    model's and every flip is counted, which fails if synthesis merged the copies."""
    plan = Plan('netlist_voted_copies', 'netlist', False)
    plan.add('seed 3')
    plan.add('sink 30')
    plan.program_memory()
    settings = Settings(64, 40)
    plan.program(settings)
    _, image = case_image('texture', 64, 40, 5)
    plan.frame(0, image, hex_file(work, image, 'b0'), settings=settings)
    flips = [line for line in (ROOT / 'dv' / 'netlist' / 'flip_targets.txt').read_text().splitlines()
             if line and not line.startswith('#')]
    plan.add('wait 3000')
    for index in range(len(flips)):
        plan.add(f'netlist_flip {index}')
        plan.add('wait 400')
    plan.add('wait_sensors 20000000')
    plan.add('wait_streams 1 20000000')
    plan.add('wait 4000')
    plan.add(f'expect_cor {len(flips)}')
    plan.add('expect_no_events')
    plan.add('end')
    return plan


# name, kind, quick set, builder
PLANS = [
    ('tb_selftest_streams', 'loopback', True, plan_selftest_streams),
    ('tb_selftest_reset', 'loopback', True, plan_selftest_reset),
    ('registers', 'top', True, plan_registers),
    ('one_band_single_tile', 'top', True,
     lambda work: plan_one_band(work, 'one_band_single_tile', 'scene', 64, 40, True)),
    ('one_band_tiles', 'top', True, lambda work: plan_one_band(work, 'one_band_tiles', 'scene', 300, 260, True)),
    ('four_bands_settings', 'top', True, lambda work: plan_four_bands(work, True)),
    ('frame_settings_97', 'top', True, plan_review_settings),
    ('edge_and_zero_tiles', 'top', True, plan_edge_tiles),
    ('lost_block', 'top', True, plan_lost_block),
    ('reset_mid_traffic', 'top', True, plan_reset),
    ('stray_samples', 'top', True, plan_reset_events),
    ('upsets', 'top', True, lambda work: plan_upsets(work, True)),
    ('budget_layers', 'top', True, plans_rate.plan_budget_layers),
    ('one_band_texture_long', 'top', False,
     lambda work: plan_one_band(work, 'one_band_texture_long', 'texture', 512, 300, False)),
    ('four_bands_settings_long', 'top', False, lambda work: plan_four_bands(work, False)),
    ('upsets_long', 'top', False, lambda work: plan_upsets(work, False)),
    ('sensor_faults', 'top', False, plan_sensor_faults),
    ('netlist_one_band', 'netlist', False,
     lambda work: plan_one_band(work, 'netlist_one_band', 'scene', 64, 40, False, kind='netlist')),
    ('netlist_voted_copies', 'netlist', False, plan_netlist_voted_copies),
    ('budget_eight_layers', 'top', False, plans_rate.plan_budget_eight_layers),
    ('budget_clean_corrections', 'top', False, plans_rate.plan_clean_corrections),
]
PLANS += plans_coding.plans(sys.modules[__name__])
PLANS += plans_recovery.plans(sys.modules[__name__])
PLANS += plans_protect.plans(sys.modules[__name__])
PLANS += plans_codeword.plans(sys.modules[__name__])
PLANS += plans_void.plans(sys.modules[__name__])
PLANS += plans_frames.plans(sys.modules[__name__])


def build_plan(name, build):
    for plan_name, _, _, builder in PLANS:
        if plan_name == name:
            work = Path(build).resolve() / name
            work.mkdir(parents=True, exist_ok=True)
            return builder(work)
    raise KeyError(name)


# ---------------------------------------------------------------- expected output

MODEL_CACHE = {}


def expected_stream(item, kind):
    key = (kind, item.image.tobytes(), item.image.shape, repr(item.settings))
    if key not in MODEL_CACHE:
        MODEL_CACHE[key] = encode_expected(item, kind)
    return MODEL_CACHE[key]


def encode_expected(item, kind):
    if kind == 'loopback':
        body = bytearray(b'\xff\x4f')
        for value in item.image.ravel():
            body += int(value & 0xFFF).to_bytes(2, 'little')
        return bytes(body + b'\xff\xd9')
    import ij2model
    return ij2model.encode(item.image, item.settings.model_config()).codestream


def decode(path, width, height, work):
    raw = work / (path.stem + '.raw')
    result = subprocess.run(['ffmpeg', '-loglevel', 'error', '-y', '-f', 'j2k_pipe', '-c:v', 'jpeg2000',
                             '-i', str(path), '-f', 'rawvideo', '-pix_fmt', 'gray16le', str(raw)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not raw.exists():
        return None, result.stderr.strip()
    data = np.fromfile(raw, dtype='<u2')
    if data.size != width * height:
        return None, f'decoded {data.size} samples, expected {width * height}'
    return (data >> 4).reshape(height, width), ''


def compare(plan, work):
    """Compare every output codestream with the model and decode it; return (check, problem) pairs."""
    problems = []
    per_band = {}
    for item in plan.expected:
        per_band.setdefault(item.band, []).append(item)
    for band in range(4):
        produced = sorted(work.glob(f'cs_b{band}_*.hex'), key=lambda p: int(p.stem.split('_')[-1]))
        wanted = per_band.get(band, [])
        if len(produced) != len(wanted):
            problems.append(('streams', f'band {band}: {len(produced)} codestreams, expected {len(wanted)}'))
        for index, (item, path) in enumerate(zip(wanted, produced)):
            seen = bytes(int(t, 16) for t in path.read_text().split())
            binary = path.with_suffix('.j2c')
            binary.write_bytes(seen)
            if hasattr(item.settings, 'reference'):
                want = item.settings.reference(item.image, seen)
            else:
                want = expected_stream(item, plan.kind)
            (work / f'model_b{band}_{index}.j2c').write_bytes(want)
            if seen != want:
                where = next((i for i in range(min(len(seen), len(want))) if seen[i] != want[i]),
                             min(len(seen), len(want)))
                problems.append(('model', f'band {band} frame {index}: {len(seen)} bytes against the model\'s '
                                          f'{len(want)}, first difference at byte {where}'))
            if plan.kind != 'loopback':
                height, width = item.image.shape
                decoded, error = decode(binary, width, height, work)
                if decoded is None:
                    problems.append(('decoder', f'band {band} frame {index}: decoder failed: {error}'))
                elif item.settings.zero_blocks:
                    log(f'  band {band} frame {index}: decoded with blocks {item.settings.zero_blocks} lost')
                elif not item.settings.lossless:
                    error = decoded.astype(np.float64) - (item.image & 0xFFF)
                    mse = float(np.mean(error * error))
                    psnr = 99.0 if mse == 0 else 10 * np.log10(4095.0 ** 2 / mse)
                    log(f'  band {band} frame {index}: {psnr:.1f} dB after decoding')
                    if psnr < getattr(item.settings, 'psnr_floor', LOSSY_PSNR_FLOOR):
                        problems.append(('psnr', f'band {band} frame {index}: {psnr:.1f} dB after decoding'))
                elif not np.array_equal(decoded, item.image & 0xFFF):
                    wrong = int(np.count_nonzero(decoded != (item.image & 0xFFF)))
                    problems.append(('decoder', f'band {band} frame {index}: decoded image differs in {wrong} '
                                                f'samples'))
            log(f'  band {band} frame {index}: {len(seen)} bytes checked')
    return problems


# ---------------------------------------------------------------- simulation

def missing_sources():
    missing = [s for s in TOP_SOURCES if not (ROOT / s).exists()]
    missing += [f'rtl/{u}.v' for u in TOP_UNITS if not (ROOT / 'rtl' / f'{u}.v').exists()]
    return missing


def file_list(kind):
    return {'loopback': 'dv/tb/selftest.f', 'netlist': 'dv/tb/netlist.f'}.get(kind, 'dv/tb/top.f')


def dut_module(kind):
    return 'ij2_tb_loopback' if kind == 'loopback' else 'ij2_top'


class Simulators:
    def __init__(self, args):
        self.args = args
        self.built = {}
        self.lock = threading.Lock()
        self.kind_locks = {}

    def command(self, simulator, plan, work, seed):
        plusargs = [f'+COMMANDS={work / "commands.txt"}', f'+OUT={work}', f'+SEED={seed}']
        plusargs += reset_edge_plusargs()
        if simulator == 'sim':
            command = shlex.split(self.args.sim) + ['-f', file_list(plan.kind), '--top', 'tb_top']
            if plan.kind == 'netlist':
                command += shlex.split(self.args.netlist)
            command += shlex.split(self.args.sim_seed.format(seed=seed))
            command += shlex.split(self.args.sim_random.format(seed=seed, module=dut_module(plan.kind)))
            return command + plusargs
        binary = self.build_verilator(plan.kind)
        if binary is None:
            return None
        return [str(binary), f'+verilator+seed+{seed}', '+verilator+rand+reset+2'] + plusargs

    def build_verilator(self, kind):
        with self.lock:
            kind_lock = self.kind_locks.setdefault(kind, threading.Lock())
        with kind_lock:
            return self.build_locked(kind)

    def build_locked(self, kind):
        if kind in self.built:
            return self.built[kind]
        directory = Path(self.args.build) / f'vlt_{kind}'
        directory.mkdir(parents=True, exist_ok=True)
        log(f'building the {kind} testbench for Verilator')
        command = shlex.split(self.args.vlt) + ['-f', file_list(kind), '--top-module', 'tb_top',
                                                '--Mdir', str(directory), '-o', 'tb_top',
                                                '--timescale', '1ns/1ps', '--x-initial', 'unique', '--x-assign', 'unique',
                                                '-Wno-lint', '-Wno-style']
        with open(directory / 'build.log', 'w') as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        binary = directory / 'tb_top' if result.returncode == 0 else None
        if binary is None:
            log(f'Verilator build failed, see {directory / "build.log"}')
        self.built[kind] = binary
        return binary


def run_plan(plan, simulator, simulators, args):
    """Run one plan in one simulator, once from each of its random starts; return (name, passed, problems), each problem a (check, text) pair."""
    name = f'{plan.name}[{simulator}]'
    work = Path(args.build).resolve() / plan.name / simulator
    if work.exists():
        shutil.rmtree(work)
    started = time.time()
    if not plan.starts:
        problems = run_start(plan, simulator, simulators, args, work, args.seed)
    else:
        problems = []
        for seed in plan.starts:
            found = run_start(plan, simulator, simulators, args, work / f'start_{seed}', seed)
            log(f'  {name} start {seed}: {"fail" if found else "pass"}')
            problems += [(check, f'start {seed}: {problem}') for check, problem in found]
    log(f'  {name}: {time.time() - started:.0f} s, log {work / "sim.log" if not plan.starts else work}')
    return name, not problems, problems


def run_start(plan, simulator, simulators, args, work, seed):
    """Simulate the plan from one random start and check its results; return the (check, text) problems."""
    work.mkdir(parents=True)
    commands = [f'max_cycles {plan.max_cycles}'] + plan.commands
    (work / 'commands.txt').write_text('\n'.join(commands) + '\n')
    if plan.kind == 'top':
        missing = missing_sources()
        if missing:
            return [('sources', 'cannot run, missing: ' + ', '.join(missing))]
    if plan.kind == 'netlist':
        missing = [path for path in shlex.split(simulators.args.netlist)
                   if not path.startswith(('-', '+')) and not Path(path).exists()]
        if missing or not simulators.args.netlist:
            return [('netlist', 'cannot run, no netlist: ' + ', '.join(missing))]
    command = simulators.command(simulator, plan, work, seed)
    if command is None:
        return [('build', 'Verilator build failed')]
    with open(work / 'sim.log', 'w') as handle:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=args.timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    text = (work / 'sim.log').read_text(errors='replace')
    problems = []
    if code is None:
        problems.append(('wall_time', f'no end after {args.timeout} s of wall time'))
    elif code != 0:
        problems.append(('exit_code', f'simulator exit code {code}'))
    if 'TB RESULT: PASS' not in text:
        errors = [line for line in text.splitlines() if 'ERROR' in line or 'Error' in line]
        problems.append(('testbench', 'testbench did not pass' + (': ' + errors[0].strip() if errors else '')))
        problems += [('testbench', error.strip()) for error in errors[1:4]]
    problems += compare(plan, work)
    for check, function in plan.checks:
        problems += [(check, problem) for problem in function(work, text)]
    return problems


def plan_samples(plan):
    """Input samples of a plan, which orders the runs longest first."""
    samples = 0
    for line in plan.commands:
        words = line.split()
        if words and words[0] == 'frame' and len(words) >= 5:
            samples += int(words[3]) * int(words[4])
    return samples


def known_issues(path):
    """Listed runs as {name: (checks that may fail, reason)}, from lines "name, check ...: reason"."""
    issues = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if ':' in line and not line.startswith('#'):
                head, reason = line.split(':', 1)
                name, _, checks = head.partition(',')
                issues[name.strip()] = (set(checks.split()), reason.strip())
    return issues


def tally(results, issues):
    """Log the listed runs and return the count of failures.

    A listed run is a known issue only when every check it failed is listed for it."""
    failed = 0
    for name, passed, problems in sorted(results):
        checks, reason = issues.get(name.split('[')[0], (set(), ''))
        failing = {check for check, _ in problems}
        if passed and checks:
            log(f'{name} passes now and can leave its KNOWN_ISSUES entry')
        elif not passed and checks and failing <= checks:
            log(f'known issue {name}, {" ".join(sorted(failing))}: {reason}')
        elif not passed:
            failed += 1
            if checks:
                log(f'{name} failed {" ".join(sorted(failing - checks))}, outside its known issue '
                    f'({" ".join(sorted(checks))})')
    return failed


# Rows of the reset table in doc/interface.rst, by the plusarg that carries their edge
RESET_ROWS = {'AXI4-Lite AW, W and AR': 'AXIL', 'AXI4-Lite B and R': 'AXIL_RESP',
              'each pixel input': 'PIX', 'AXI4 master R and B': 'MEM_RESP',
              'AXI4 master AW and AR': 'MEM_REQ', 'AXI4 master W': 'MEM_W', 'codestream output': 'CS'}


def reset_edges(path=ROOT / 'doc' / 'interface.rst'):
    """First edge of every port after the release of rst_n, read from the reset table."""
    text = path.read_text()
    start = text.index('\nReset\n-----')
    section = text[start:text.index('\n-----', start + 12)]
    edges = {}
    for line in section.splitlines():
        for label, key in RESET_ROWS.items():
            if line.startswith(label + '  '):
                edges[key] = int(line.split()[-1])
    missing = [label for label, key in RESET_ROWS.items() if key not in edges]
    if missing:
        raise SystemExit(f'{path}: no reset edge for ' + ', '.join(missing))
    return edges


def reset_edge_plusargs():
    return [f'+RESET_EDGE_{key}={value}' for key, value in reset_edges().items()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--set', choices=('quick', 'long', 'all', 'selftest', 'netlist'), default='quick')
    parser.add_argument('--test', action='append', help='run only these plans')
    parser.add_argument('--simulators', default='sim,verilator')
    parser.add_argument('--sim', default=os.environ.get('SIM', ''), help='simulator compile-and-run command')
    parser.add_argument('--sim-seed', default=os.environ.get('SIM_SEED_ARGS', ''))
    parser.add_argument('--sim-random', default=os.environ.get('SIM_RANDOM_ARGS', ''))
    parser.add_argument('--vlt', default=os.environ.get('VLT_BIN', ''), help='Verilator build command')
    parser.add_argument('--build', default=str(ROOT / 'build' / 'top'))
    parser.add_argument('--netlist', default='', help='netlist and cell model files of the netlist plans')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--timeout', type=int, default=3600, help='wall-time limit of one run in seconds')
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--verilator-top', action='store_true',
                        help='also run the top-level plans in Verilator (its build takes minutes)')
    args = parser.parse_args()

    if args.test:
        wanted = [name for entry in args.test for name in entry.split(',') if name]
        names = [name for name, _, _, _ in PLANS if name in wanted]
        unknown = sorted(set(wanted) - set(names))
        if unknown:
            parser.error('no such plan: ' + ', '.join(unknown))
    elif args.set == 'quick':
        names = [name for name, kind, quick, _ in PLANS if quick and kind != 'netlist']
    elif args.set == 'long':
        names = [name for name, kind, quick, _ in PLANS if not quick and kind != 'netlist']
    elif args.set == 'selftest':
        names = [name for name, kind, _, _ in PLANS if kind == 'loopback']
    elif args.set == 'netlist':
        names = [name for name, kind, _, _ in PLANS if kind == 'netlist']
    else:
        names = [name for name, kind, _, _ in PLANS if kind != 'netlist']
    # Fail a selection that runs nothing, so an empty set never passes
    if not names:
        parser.error('no plan selected')
    log('making inputs: ' + ', '.join(names))
    plans = [build_plan(name, args.build) for name in names]
    simulators = [s for s in args.simulators.split(',') if s]
    if 'sim' in simulators and not args.sim:
        parser.error('no simulator command given (--sim or SIM)')
    if 'verilator' in simulators and not args.vlt:
        parser.error('no Verilator command given (--vlt or VLT_BIN)')

    missing = missing_sources()
    if missing and any(p.kind == 'top' for p in plans):
        log('top-level tests cannot run yet, missing: ' + ', '.join(missing))

    log(f'{len(plans)} plans x {len(simulators)} simulators')
    tools = Simulators(args)
    jobs = [(plan, sim) for sim in simulators for plan in plans
            if sim != 'verilator' or plan.kind == 'loopback' or args.verilator_top]
    jobs.sort(key=lambda job: -plan_samples(job[0]))

    # Build each Verilator testbench in its own thread, the top level first, while the simulator runs go ahead
    kinds = sorted({plan.kind for plan, sim in jobs if sim == 'verilator'}, key=lambda kind: kind != 'top')
    kinds = [kind for kind in kinds if kind == 'loopback' or not missing]
    builders = [threading.Thread(target=tools.build_verilator, args=(kind,)) for kind in kinds]
    for builder in builders:
        builder.start()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_plan, plan, sim, tools, args): (plan, sim) for plan, sim in jobs}
        for future in concurrent.futures.as_completed(futures):
            name, passed, problems = future.result()
            log(f'{"PASS" if passed else "FAIL"} {name}')
            for check, problem in problems:
                log(f'    {check}: {problem}')
            results.append((name, passed, problems))
    for builder in builders:
        builder.join()

    passed = sum(1 for _, ok, _ in results if ok)
    failed = tally(results, known_issues(TB / 'KNOWN_ISSUES'))
    log(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
