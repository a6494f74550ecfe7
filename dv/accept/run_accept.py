#!/usr/bin/env python3
"""Acceptance runs of Iisalmi-J2K: throughput, rate control, upsets and their corner cases."""

import argparse
import concurrent.futures
import json
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / 'dv' / 'tests'))
sys.path.insert(0, str(ROOT / 'dv' / 'model'))
sys.path.insert(0, str(ROOT / 'dv' / 'accept'))

import accept_rate  # noqa: E402
import dp_targets  # noqa: E402
import run_top  # noqa: E402
import scenes  # noqa: E402
import ij2model  # noqa: E402
from ij2model import quality  # noqa: E402
from ij2model.encoder import Config  # noqa: E402

ACCEPT = ROOT / 'dv' / 'accept'
REG = run_top.REG
REG_FENCE = 0x028
QSTEP0 = 0x150
SLOT_BASE = 0x0100_0000
SLOT_LOG2 = 21
TILE = 256

# event codes of doc/interface.rst
EVENT_BLKMEM_UNC = 0x10
EVENT_COEF_RERR = 0x13
EVENT_FENCE = 0x17
ZERO_PASS_EVENTS = {0x0C, 0x13, 0x16, 0x1C, 0x20, 0x28}

# One sample every nine cycles is 50 Msample/s at 450 MHz; the sensor draws each cycle with this chance
FULL_RATE_PCT = 12


def log(text):
    print(text, flush=True)


# ---------------------------------------------------------------- settings

@dataclass
class Band:
    """Frame settings of the plans here, as register writes and as a model configuration."""
    width: int
    height: int
    levels: int = 5
    wavelet: str = '53'
    rate: int = 0
    base_step: float = 8.0
    bands: int = 0x1

    def model_config(self, wavelet=None, zero_blocks=()):
        wavelet = wavelet or self.wavelet
        config = Config(width=self.width, height=self.height, tile=TILE, levels=self.levels,
                        wavelet=wavelet, rates=[self.rate] if self.rate else [],
                        zero_blocks=set(zero_blocks))
        if wavelet != '53':
            config.steps = Config(width=1, height=1, levels=self.levels, wavelet='97',
                                  base_step=self.base_step).quant_steps()
        return config

    def qstep_words(self):
        return Config(width=1, height=1, levels=self.levels, wavelet='97',
                      base_step=self.base_step).qstep_words()

    def registers(self):
        tiling = self.levels << 4 | (self.wavelet == '97') << 8 | 1 << 12
        writes = [(REG['IMG_SIZE'], self.width | self.height << 16), (REG['TILING'], tiling),
                  (REG['CODING'], self.bands)]
        writes += [(REG['LAYER_RATE0'] + 4 * layer, self.rate if layer == 0 else 0) for layer in range(8)]
        if self.wavelet == '97':
            writes += [(QSTEP0 + 4 * index, word) for index, word in enumerate(self.qstep_words())]
        return writes


def scene_image(width, height, seed, work):
    """Write the scene as the sensor's hex file and return the samples."""
    image = scenes.scene(width, height, seed)
    path = work / f'scene_{width}x{height}_s{seed}.hex'
    if not path.exists():
        rng = np.random.default_rng(seed + 1000)
        noisy = image.astype(np.uint32) | (rng.integers(0, 16, image.shape, dtype=np.uint32) << 12)
        # Write under a private name first, so that a run started in parallel never reads half a file
        partial = path.with_suffix(f'.{os.getpid()}.tmp')
        partial.write_text(''.join(f'{v:04x}\n' for v in noisy.ravel()))
        partial.replace(path)
    return image, path


# ---------------------------------------------------------------- plans

@dataclass
class Frame:
    band: int
    image: np.ndarray
    settings: Band
    zero_blocks: tuple = ()


@dataclass
class Run:
    name: str
    check: str
    commands: list = field(default_factory=list)
    frames: list = field(default_factory=list)
    plusargs: list = field(default_factory=list)
    max_cycles: int = 20_000_000
    info: dict = field(default_factory=dict)
    reference: 'Run' = None

    def add(self, line):
        self.commands.append(line)

    def program(self, settings):
        for addr, value in settings.registers():
            self.add(f'write {addr:03x} {value:08x}')
        self.add('commit')

    def program_memory(self):
        for addr, value in run_top.memory_map():
            self.add(f'write {addr:03x} {value:08x}')

    def frame(self, band, image, path, settings, zero_blocks=(), gap=0):
        height, width = image.shape
        self.add(f'frame {band} {path} {width} {height} {gap}')
        self.frames.append(Frame(band, image, settings, tuple(zero_blocks)))


def plan_throughput(work, width, height):
    run = Run(f'throughput_{width}x{height}', 'throughput')
    run.add('seed 3')
    run.add('sink 30')
    for band in range(4):
        run.add(f'rate {band} {FULL_RATE_PCT}')
    run.program_memory()
    settings = Band(width, height, bands=0xF)
    run.program(settings)
    for band in range(4):
        image, path = scene_image(width, height, band + 1, work)
        run.frame(band, image, path, settings)
    run.add('wait_sensors 40000000')
    run.add('wait_streams 4 40000000')
    run.add('expect_no_events')
    run.add('end')
    run.max_cycles = 60_000_000
    run.info = dict(size=f'{width} x {height} per band, four bands')
    return run


def plan_rate(work, ratio, width, height):
    rate = int(12 * 256 / ratio)
    run = Run(f'rate_{str(ratio).replace(".", "_")}_{width}x{height}', 'rate')
    run.add('seed 5')
    run.add('sink 30')
    run.program_memory()
    settings = Band(width, height, wavelet='97', rate=rate)
    run.program(settings)
    image, path = scene_image(width, height, 11, work)
    run.frame(0, image, path, settings)
    run.add('wait_sensors 40000000')
    run.add('wait_streams 1 40000000')
    run.add('drain_log')
    run.add('end')
    run.info = dict(ratio=ratio, rate=rate)
    return run


def plan_upsets(work, index, count, width, height, reference=False):
    """One frame on each of the four bands with a seeded share of the campaign; the reference run
    has the same traffic. Odd runs code the fixed-point 9/7 at 3.75:1, so rate control allocates
    every tile."""
    seed = 100 + index
    run = Run(f'upsets_{index:02d}' + ('_ref' if reference else ''), 'reference' if reference else 'upsets')
    run.add(f'seed {seed}')
    run.add('sink 30')
    run.program_memory()
    settings = Band(width, height, wavelet='97', rate=819, bands=0xF) if index % 2 else \
        Band(width, height, bands=0xF)
    run.program(settings)
    for band in range(4):
        image, path = scene_image(width, height, 4 * seed + band, work)
        run.frame(band, image, path, settings)
    if not reference:
        run.add(f'upset {count} {{window}}')
    run.add('wait_sensors 20000000')
    run.add('wait_streams 4 20000000')
    if not reference:
        run.add('wait_upsets')
        run.add('expect_cor 1')
    run.add('drain_log')
    run.add('read 028 00000000')
    run.add('end')
    run.info = dict(seed=seed, upsets=0 if reference else count, wavelet=settings.wavelet)

    # Every run takes the next share of one deck of targets, so the campaign covers them evenly
    run.plusargs = [f'+upset_deck_start={index * count}']
    return run


def plan_mq_interval(work):
    """A flip of one copy of engine 0's interval register A while it codes a pass."""
    run = Run('mq_interval_upset', 'exact')
    run.add('seed 7')
    run.add('sink 30')
    run.program_memory()
    settings = Band(128, 128)
    run.program(settings)
    image, path = scene_image(128, 128, 21, work)
    run.frame(0, image, path, settings)
    run.add('wait_sensors 20000000')
    run.add('wait_streams 1 20000000')
    run.add('expect_cor 1')
    run.add('expect_no_events')
    run.add('end')
    run.plusargs = ['+acc_mq_engine=0', '+acc_mq_delay=400']
    return run


def plan_axi_fenced(work):
    """Fence engines 6 and 7 with two uncorrectable block-memory words each, then lose the last
    coefficient row of the last block of the next frame's second tile."""
    run = Run('axi_error_two_fenced', 'exact')
    run.add('seed 9')
    run.add('sink 30')
    run.program_memory()
    settings = Band(512, 256)
    run.program(settings)
    first, first_path = scene_image(512, 256, 31, work)
    run.frame(0, first, first_path, settings)
    run.add('wait_sensors 20000000')
    run.add('wait_streams 1 20000000')
    run.add(f'read {REG_FENCE:03x} 000000c0')
    run.add(f'expect_event {EVENT_BLKMEM_UNC:02x} 4')
    run.add(f'expect_event {EVENT_FENCE:02x} 2')
    run.add('clear_events')

    # Frame 2 takes slots 2 and 3, so its tile 1 is in slot 3
    second, second_path = scene_image(512, 256, 32, work)
    run.frame(0, second, second_path, settings, zero_blocks=[(1, 24)])
    run.add('wait_sensors 20000000')
    run.add('wait_streams 2 20000000')
    run.add(f'expect_event {EVENT_COEF_RERR:02x} 1')
    run.add(f'read {REG_FENCE:03x} 000000c0')
    run.add('end')
    low = SLOT_BASE + (3 << SLOT_LOG2) + (24 << 13) + 63 * 128
    run.plusargs = ['+acc_double_path=u_t1cm.g_bank[0].g_row[0].u_blk_ram.u_ram.g_macro.g_row[0].g_col[0]',
                    '+acc_double_engines=c0', '+acc_double_count=2',
                    f'+acc_rerr_lo={low:08x}', f'+acc_rerr_hi={low + 127:08x}']
    run.info = dict(lost_block=dict(band=0, tile=1, res=5, sb=3, block=24))
    return run


DATAPATH_SCENES = (('53', 0), ('97', 819))

# A stuck engine is retried only when the slot watchdog expires, after WDOG_BASE plus WDOG_BP per
# bit-plane (about 790,000 cycles at reset), so a datapath run waits that long before it counts as hung
DATAPATH_ALLOWANCE = 1_000_000


def plan_datapath(work, index, references):
    """One flip of an unprotected register during a small frame, the 5/3 and the 9/7 in turn."""
    wavelet, rate = DATAPATH_SCENES[index % len(DATAPATH_SCENES)]
    reference = references.get(wavelet)
    if reference is None:
        reference = references[wavelet] = datapath_frame(work, f'datapath_ref_{wavelet}', wavelet, rate)
        reference.check = 'reference'
    run = datapath_frame(work, f'datapath_{index:03d}', wavelet, rate)
    run.reference = reference
    run.info = dict(seed=500 + index, wavelet=wavelet)
    return run


def datapath_frame(work, name, wavelet, rate):
    run = Run(name, 'datapath')
    run.add('seed 5')
    run.add('sink 30')
    run.program_memory()
    settings = Band(64, 64, wavelet=wavelet, rate=rate)
    run.program(settings)
    image, path = scene_image(64, 64, 51, work)
    run.frame(0, image, path, settings)
    run.add('wait_sensors 400000')
    run.add(f'wait_streams 1 {DATAPATH_ALLOWANCE + 400_000}')
    run.add('drain_log')
    run.add('end')
    run.max_cycles = DATAPATH_ALLOWANCE + 500_000
    return run


def aim_datapath(run, targets):
    """Draw the flip cycle over the fault-free run and eight candidate bits over every listed bit."""
    last = max((cycle for _, _, cycle in run.reference.figures['tileparts']), default=0)
    rng = np.random.default_rng(run.info['seed'])
    reachable = [target for target in targets if target.reachable]
    weights = np.array([target.bits for target in reachable], dtype=np.int64)
    ends = np.cumsum(weights)
    picks = []
    for draw in rng.integers(0, ends[-1], 8):
        index = int(np.searchsorted(ends, draw, side='right'))
        offset = int(draw - (ends[index - 1] if index else 0))
        word, bit = reachable[index].locate(offset)
        picks.append(f'{targets.index(reachable[index])},{word},{bit}')
    cycle = int(rng.integers(1, max(2, last)))
    run.plusargs = [f'+acc_dp_cycle={cycle}', '+acc_dp_targets=' + ';'.join(picks)]
    run.info['cycle'] = cycle


# ---------------------------------------------------------------- simulation

class Simulator:
    def __init__(self, args):
        self.args = args
        run_top.file_list = lambda kind: str(args.file_list)
        self.tools = run_top.Simulators(argparse.Namespace(
            sim=args.sim, sim_seed=args.sim_seed, sim_random=args.sim_random, vlt='', build=args.build))

    def run(self, run):
        work = Path(self.args.build).resolve() / run.name
        if self.args.check_only:
            return work, 0, 0.0
        commands = '\n'.join([f'max_cycles {run.max_cycles}'] + run.commands) + '\n'

        # Take a passed fault-free run of the same commands again when asked to
        if self.args.reuse_reference and run.check == 'reference' and (work / 'sim.log').exists() \
                and (work / 'commands.txt').exists() \
                and (work / 'commands.txt').read_text() == commands \
                and 'TB RESULT: PASS' in (work / 'sim.log').read_text(errors='replace'):
            log(f'  {run.name}: taking the passed run in {work} again')
            return work, 0, 0.0
        work.mkdir(parents=True, exist_ok=True)
        for old in work.glob('cs_b*'):
            old.unlink()
        (work / 'commands.txt').write_text(commands)
        plan = run_top.Plan(run.name, 'top', True)
        command = self.tools.command('sim', plan, work, self.args.seed) + run.plusargs
        started = time.time()
        with open(work / 'sim.log', 'w') as handle:
            try:
                code = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                      timeout=self.args.timeout).returncode
            except subprocess.TimeoutExpired:
                code = None
        seconds = time.time() - started
        return work, code, seconds


def store_of(path):
    """Name a store below the top, with the engines' alike stores counted together."""
    return re.sub(r'g_eng\[\d+\]', 'g_eng[*]', path.replace('tb_top.u_dut.', ''))


def parse_log(work):
    log_path = work / 'sim.log'
    text = log_path.read_text(errors='replace') if log_path.exists() else ''

    # The simulator can start a run again after an internal fault; keep only the last start
    restart = text.rfind('starting anew')
    if restart >= 0 and 'cmd: max_cycles' in text[restart:]:
        text = text[text.index('\n', restart) + 1:]
    figures = dict(text=text, passed='TB RESULT: PASS' in text, tileparts=[], events=[], pixel={},
                   engines={}, errors=[line.strip() for line in text.splitlines() if 'ERROR' in line][:6])
    ends = {}
    for match in re.finditer(r'ACC tilepart band (\d+) index (\d+) cycle (\d+)', text):
        band, index, cycle = (int(v) for v in match.groups())
        ends[(band, index)] = cycle
    figures['tileparts'] = [(band, index, cycle) for (band, index), cycle in sorted(ends.items())]
    for match in re.finditer(r'ACC pixel band (\d+) first_sof (-?\d+) last_sample (-?\d+) samples (\d+) '
                             r'stalls (\d+)', text):
        band, first, last, samples, stalls = (int(v) for v in match.groups())
        figures['pixel'][band] = dict(first=first, last=last, samples=samples, stalls=stalls)
    for match in re.finditer(r'ACC engine (\d) busy (\d+) jobs (\d+)', text):
        figures['engines'][int(match.group(1))] = (int(match.group(2)), int(match.group(3)))
    match = re.search(r'ACC engine window (-?\d+) (-?\d+)', text)
    figures['engine_window'] = (int(match.group(1)), int(match.group(2))) if match else (-1, -1)
    for match in re.finditer(r'host: event ([0-9a-f]+) band (\d+) tile (\d+) res (\d+) sb (\d+) block (\d+) '
                             r'engine (\d+) bank (\d+) detail (\d+)', text):
        code = int(match.group(1), 16)
        band, tile, res, sb, block, engine, bank, detail = (int(v) for v in match.groups()[1:])
        figures['events'].append(dict(code=code, band=band, tile=tile, res=res, sb=sb, block=block,
                                      engine=engine, detail=detail))
    figures['landed'] = {}
    for match in re.finditer(r'upset: landed (\S+) (\S+) in ', text):
        key = f'{match.group(1)} {match.group(2)}'
        figures['landed'][key] = figures['landed'].get(key, 0) + 1
    figures['stores'] = {}
    for match in re.finditer(r'upset: landed \S+ \S+ in (\S+)', text):
        store = store_of(match.group(1))
        figures['stores'][store] = figures['stores'].get(store, 0) + 1
    figures['registered'] = sorted({store_of(path) for path in re.findall(r'upset: registered \S+ (\S+)', text)})
    figures['targets'] = {f'{kind} {unit}': int(count)
                          for kind, unit, count in re.findall(r'upset: targets (\S+) (\S+) (\d+)', text)}
    match = re.search(r'upsets: (\d+) RAM, (\d+) voted word, (\d+) voted bit, (\d+) skipped', text)
    figures['upsets'] = tuple(int(v) for v in match.groups()) if match else (0, 0, 0, 0)
    match = re.search(r'tb: cycles (\d+),', text)
    figures['cycles'] = int(match.group(1)) if match else 0
    return figures


def received(work, band):
    paths = sorted(work.glob(f'cs_b{band}_*.hex'), key=lambda p: int(p.stem.split('_')[-1]))
    streams = []
    for path in paths:
        data = bytes(int(t, 16) for t in path.read_text().split())
        path.with_suffix('.j2c').write_bytes(data)
        streams.append(data)
    return streams


def tile_parts(stream):
    """(tile index, Psot) of every tile-part, walking SOT to SOT by Psot."""
    parts = []
    position = stream.find(b'\xff\x90')
    while 0 <= position < len(stream) - 12 and stream[position:position + 2] == b'\xff\x90':
        index = int.from_bytes(stream[position + 4:position + 6], 'big')
        psot = int.from_bytes(stream[position + 6:position + 10], 'big')
        parts.append((index, psot))
        if psot == 0:
            break
        position += psot
    return parts


def decode_check(stream, frame, work, tag):
    height, width = frame.image.shape
    try:
        decoded = quality.decode(stream, width, height, directory=str(work))
    except RuntimeError as error:
        return None, str(error)
    return decoded, ''


def compare_exact(run, work, problems):
    """Every codestream equal to the model's and decoded by the decoder; True when all are equal.

    Each problem is a (check, text) pair, as in every check here."""
    identical = True
    per_band = {}
    for frame in run.frames:
        per_band.setdefault(frame.band, []).append(frame)
    for band, frames in per_band.items():
        streams = received(work, band)
        if len(streams) != len(frames):
            problems.append(('streams', f'band {band}: {len(streams)} codestreams, expected {len(frames)}'))
            identical = False
        for index, (frame, stream) in enumerate(zip(frames, streams)):
            config = frame.settings.model_config(zero_blocks=frame.zero_blocks)
            want = ij2model.encode(frame.image, config).codestream
            (work / f'model_b{band}_{index}.j2c').write_bytes(want)
            if stream != want:
                identical = False
                where = next((i for i in range(min(len(stream), len(want))) if stream[i] != want[i]),
                             min(len(stream), len(want)))
                problems.append(('model', f'band {band} frame {index}: {len(stream)} bytes against the model\'s '
                                          f'{len(want)}, first difference at byte {where}'))
            decoded, error = decode_check(stream, frame, work, f'b{band}_{index}')
            if decoded is None:
                problems.append(('decoder', f'band {band} frame {index}: decoder failed: {error}'))
            elif frame.settings.wavelet == '53' and not frame.zero_blocks and \
                    not np.array_equal(decoded, frame.image & 0xFFF):
                problems.append(('decoded', f'band {band} frame {index}: decoded image differs from the input'))
            log(f'  {run.name}: band {band} frame {index}, {len(stream)} bytes, '
                f'{"equal to the model" if stream == want else "differs from the model"}')
    return identical


def check_throughput(run, work, figures, problems, results):
    compare_exact(run, work, problems)
    worst = 0.0
    for band, pixel in sorted(figures['pixel'].items()):
        span = pixel['last'] - pixel['first'] + 1
        share = pixel['stalls'] / span if span > 0 else 1.0
        worst = max(worst, share)
        log(f'  band {band}: {pixel["samples"]} samples over {span} cycles, held off {pixel["stalls"]} '
            f'cycles ({100 * share:.3f} %)')
        results[f'stall_band{band}_pct'] = round(100 * share, 4)
        if pixel['samples'] != run.frames[band].image.size:
            problems.append(('samples', f'band {band}: {pixel["samples"]} samples taken, '
                                        f'expected {run.frames[band].image.size}'))
    results['stall_worst_pct'] = round(100 * worst, 4)
    if worst >= 0.01:
        problems.append(('held_off', f'pixel input held off {100 * worst:.3f} % of cycles, target under 1 %'))
    start, end = figures['engine_window']
    if end > start:
        busy = sum(cycles for cycles, _ in figures['engines'].values())
        results['engine_utilization_pct'] = round(100 * busy / (8 * (end - start)), 1)
        results['engine_jobs'] = sum(jobs for _, jobs in figures['engines'].values())
        log(f'  engines: {results["engine_utilization_pct"]} % busy from the first start to the last result, '
            f'{results["engine_jobs"]} jobs')
    results['frame_cycles'] = figures['cycles']


def check_rate(run, work, figures, problems, results):
    frame = run.frames[0]
    streams = received(work, 0)
    if len(streams) != 1:
        problems.append(('streams', f'{len(streams)} codestreams, expected 1'))
        return
    stream = streams[0]
    height, width = frame.image.shape
    used = []
    for tile, psot in tile_parts(stream):
        tile_width = min(TILE, width - (tile % -(-width // TILE)) * TILE)
        tile_height = min(TILE, height - (tile // -(-width // TILE)) * TILE)
        budget = tile_width * tile_height * frame.settings.rate // 2048
        used.append(psot / budget)
        log(f'  tile {tile}: {psot} of {budget} bytes ({100 * psot / budget:.2f} %)')
        if psot > budget:
            problems.append(('budget', f'tile {tile}: {psot} bytes over its budget of {budget}'))
        elif psot < 0.98 * budget:
            problems.append(('budget_use', f'tile {tile}: {psot} bytes, under 98 % of its budget of {budget}'))
    if not used:
        problems.append(('tile_parts', 'no tile-part found in the codestream'))
        return
    results['budget_use_min_pct'] = round(100 * min(used), 2)
    results['budget_use_max_pct'] = round(100 * max(used), 2)
    decoded, error = decode_check(stream, frame, work, 'b0')
    if decoded is None:
        problems.append(('decoder', f'decoder failed: {error}'))
        return
    reference = frame.image.astype(np.int64) & 0xFFF
    measured = quality.psnr(reference, decoded)
    floating = ij2model.encode(frame.image, frame.settings.model_config('97f')).codestream
    float_psnr = quality.psnr(reference, quality.decode(floating, width, height, directory=str(work)))
    fixed = ij2model.encode(frame.image, frame.settings.model_config('97')).codestream
    fixed_psnr = quality.psnr(reference, quality.decode(fixed, width, height, directory=str(work)))
    results['equal_to_model'] = stream == fixed
    if stream != fixed:
        problems.append(('model', f'{len(stream)} bytes differ from the fixed-point model\'s {len(fixed)}'))
    results.update(psnr_db=round(measured, 3), float_model_psnr_db=round(float_psnr, 3),
                   fixed_model_psnr_db=round(fixed_psnr, 3), delta_db=round(measured - float_psnr, 3))
    log(f'  PSNR {measured:.3f} dB, floating-point model {float_psnr:.3f} dB, fixed-point model '
        f'{fixed_psnr:.3f} dB at the same budget')
    if measured < float_psnr - 0.2:
        problems.append(('psnr', f'PSNR {measured:.3f} dB is {float_psnr - measured:.3f} dB below the '
                                 f'floating-point model'))
    low = [event for event in figures['events'] if event['code'] == 0x1D]
    if low:
        problems.append(('budget_low', f'{len(low)} BUDGET_LOW events'))


def check_upsets(run, work, figures, problems, results):
    quiet = []
    identical = compare_exact(run, work, quiet)
    applied = sum(figures['upsets'][:3])
    results.update(requested=run.info['upsets'], applied=applied, redrawn=figures['upsets'][3], identical=identical,
                   events=len(figures['events']), landed=figures['landed'], targets=figures['targets'],
                   stores=figures['stores'], registered=figures['registered'])
    if applied != run.info['upsets']:
        problems.append(('upsets_applied', f'{applied} upsets applied, {run.info["upsets"]} requested'))
    if identical:
        results['affected'] = 0
    else:
        blocks = {(e['tile'], e['res'], e['sb'], e['block']) for e in figures['events']}
        results['affected'] = min(applied, max(1, len(blocks)))
        if not figures['events']:
            problems.append(('unlogged', 'output differs from the model and nothing was logged'))
        problems += [problem for problem in quiet if problem[0] in ('decoder', 'streams')]
        for event in figures['events']:
            log(f'  logged: code {event["code"]:02x} band {event["band"]} tile {event["tile"]} res {event["res"]} '
                f'sb {event["sb"]} block {event["block"]}')
    reference = {(band, index): cycle for band, index, cycle in run.reference.figures['tileparts']}
    slowest = 0.0
    for band, index, cycle in figures['tileparts']:
        if (band, index) in reference:
            slowest = max(slowest, cycle / reference[(band, index)])
    results['slowest_tile_ratio'] = round(slowest, 3)
    if slowest > 1.5:
        problems.append(('slowdown', f'a tile took {slowest:.2f} times its fault-free cycles'))
    if len(figures['tileparts']) != len(reference):
        problems.append(('tile_parts', f'{len(figures["tileparts"])} tile-parts, {len(reference)} without upsets'))
    log(f'  {applied} upsets applied, output {"identical" if identical else "changed"}, '
        f'{len(figures["events"])} events, slowest tile {slowest:.3f} of its fault-free cycles')


def check_exact(run, work, figures, problems, results):
    compare_exact(run, work, problems)
    if 'lost_block' in run.info:
        want = run.info['lost_block']
        lost = [e for e in figures['events'] if e['code'] == EVENT_COEF_RERR]
        if not any(all(e[key] == value for key, value in want.items()) for e in lost):
            problems.append(('lost_block_event', f'no COEF_RERR event naming {want}'))
    flips = re.findall(r'ACC (?:double )?flip .*', figures['text'])
    results['directed_flips'] = len(flips)
    for line in flips:
        log('  ' + line)


def check_datapath(run, work, figures, problems, results):
    """Class the outcome of one flip. Silent corruption is reported, and a hang or a codestream
    that does not decode fails the run, so that it is listed until its register is fixed."""
    flips = re.findall(r'ACC datapath flip (\S+) word (-?\d+) bit (-?\d+) at cycle (\d+)', figures['text'])
    quiet = []
    identical = compare_exact(run, work, quiet)
    stalled = re.search(r'tb: \d+ of \d+ codestreams after', figures['text'])
    hung = not figures['passed'] and ('ERROR watchdog: no end' in figures['text'] or stalled is not None)
    decodes = not any(problem[0] in ('decoder', 'streams') for problem in quiet)
    if not flips:
        outcome = 'not applied'
    elif hung:
        outcome = 'hung'
    elif not decodes:
        outcome = 'undecodable'
    elif identical:
        outcome = 'unchanged'
    elif figures['events']:
        outcome = 'event'
    else:
        outcome = 'silent'
    target = flips[0][0] if flips else 'none'
    results.update(target=target, word=int(flips[0][1]) if flips else -1, bit=int(flips[0][2]) if flips else -1,
                   cycle=int(flips[0][3]) if flips else -1, outcome=outcome, decodes=decodes,
                   events=len(figures['events']), tb_errors=len(figures['errors']))
    if outcome in ('hung', 'undecodable', 'not applied'):
        problems.append(('outcome', f'{outcome} after the flip of {target}'))
    log(f'  {run.name}: {target} bit {results["bit"]} at cycle {results["cycle"]}: {outcome}')


CHECKS = dict(throughput=check_throughput, rate=check_rate, upsets=check_upsets, exact=check_exact,
              datapath=check_datapath,
              rate_throughput=lambda *args: accept_rate.check_layered_throughput(sys.modules[__name__], *args))


def spread_upsets(run):
    """Spread the campaign's upsets over the fault-free run up to its last tile-part.

    The gaps are drawn evenly from 1 to window / count, so the window is twice that span."""
    last = max((cycle for _, _, cycle in run.reference.figures['tileparts']), default=0)
    window = 2 * last if last else 2 * run.reference.figures['cycles']
    run.commands = [line.replace('{window}', str(window)) for line in run.commands]
    run.info['window'] = window


REFERENCE_LOCK = threading.Lock()
REFERENCE_RUNNING = {}


def run_reference(simulator, reference):
    """Simulate a fault-free run once, however many runs share it."""
    with REFERENCE_LOCK:
        done = REFERENCE_RUNNING.setdefault(reference.name, threading.Lock())
    with done:
        if not getattr(reference, 'figures', None):
            work, code, seconds = simulator.run(reference)
            reference.figures = parse_log(work)
    return reference.figures


def execute(simulator, run):
    """Simulate one run and apply its checks; return (name, passed, problems, results)."""
    if run.reference is not None:
        figures = run_reference(simulator, run.reference)
        if not figures['passed']:
            reason = figures['errors'][:2] or figures['text'].strip().splitlines()[:1]
            return run.name, False, [('reference', 'fault-free reference run failed: ' + '; '.join(reason))], {}
        run.max_cycles = max(200_000, 3 * figures['cycles'])
        if run.check == 'datapath':
            run.max_cycles += DATAPATH_ALLOWANCE
        if run.check == 'upsets':
            spread_upsets(run)
        if run.check == 'datapath':
            aim_datapath(run, simulator.targets)
    work, code, seconds = simulator.run(run)
    figures = parse_log(work)
    problems = []
    results = dict(seconds=round(seconds))
    if code is None:
        problems.append(('wall_time', 'no end within the wall-time limit'))
    if 'TB RESULT' not in figures['text']:
        text = figures['text'].strip()
        problems.append(('end', 'the simulation did not run to its end: ' + text.splitlines()[0][:160]
                         if text else 'the simulation wrote nothing'))
        results['ended'] = False
        log(f'  {run.name}: {seconds:.0f} s, log {work / "sim.log"}')
        return run.name, False, problems, results
    if not figures['passed'] and run.check != 'datapath':
        first = ': ' + figures['errors'][0] if figures['errors'] else ''
        problems.append(('testbench', 'testbench did not pass' + first))
        problems += [('testbench', error) for error in figures['errors'][1:4]]
    if code is not None:
        CHECKS[run.check](run, work, figures, problems, results)
    log(f'  {run.name}: {seconds:.0f} s, log {work / "sim.log"}')
    return run.name, not problems, problems, results


# ---------------------------------------------------------------- sets

def build_runs(selection, work):
    runs = []
    quick = selection == 'quick'
    if quick:
        # Two tile rows of quarter-width tiles load the engines as the full width does, in a quarter of the cycles
        runs.append(plan_throughput(work, 64, 512))
        runs.append(plan_rate(work, 3.75, 256, 256))
        runs.append(plan_rate(work, 7.5, 256, 256))
        campaign = (2, 25, 64, 64)
        datapath = 24
    else:
        runs.append(plan_throughput(work, 128, 512))
        runs.append(plan_throughput(work, 256, 512))
        runs.append(plan_throughput(work, 512, 512))
        runs.append(plan_rate(work, 3.75, 512, 512))
        runs.append(plan_rate(work, 7.5, 512, 512))
        runs += accept_rate.layered_runs(sys.modules[__name__], work)
        campaign = (10, 200, 128, 128)
        datapath = 400
    count, per_run, width, height = campaign
    for index in range(count):
        run = plan_upsets(work, index, per_run, width, height)
        run.reference = plan_upsets(work, index, per_run, width, height, reference=True)
        runs.append(run)
    runs.append(plan_mq_interval(work))
    runs.append(plan_axi_fenced(work))
    references = {}
    runs += [plan_datapath(work, index, references) for index in range(datapath)]
    return runs


def summarize(outcomes, selection):
    """Campaign totals over the upset runs."""
    campaign = [(name, results) for name, _, _, results in outcomes if name.startswith('upsets_')]
    if not campaign:
        return {}
    applied = sum(r.get('applied', 0) for _, r in campaign)
    requested = sum(r.get('requested', 0) for _, r in campaign)
    affected = sum(r.get('affected', 0) for _, r in campaign)
    slowest = max((r.get('slowest_tile_ratio', 0) for _, r in campaign), default=0)
    share = 100.0 * (applied - affected) / applied if applied else 0.0
    log(f'upset campaign ({selection}): {applied} upsets in {len(campaign)} runs, {applied - affected} '
        f'({share:.2f} %) with bit-identical output, slowest tile {slowest:.3f} of its fault-free cycles')

    # Share of the upsets by target kind and unit, beside the share of targets each holds
    landed = {}
    targets = {}
    for _, results in campaign:
        for key, count in results.get('landed', {}).items():
            landed[key] = landed.get(key, 0) + count
        targets.update(results.get('targets', {}))
    total = sum(landed.values())
    target_total = sum(targets.values())
    shares = {}
    log(f'  {"kind":10} {"unit":10} {"upsets":>7} {"share":>8} {"targets":>8} {"share":>8}')
    for key in sorted(set(landed) | set(targets)):
        kind, unit = key.split(' ', 1)
        count = landed.get(key, 0)
        pct = 100.0 * count / total if total else 0.0
        target_pct = 100.0 * targets.get(key, 0) / target_total if target_total else 0.0
        shares[key] = dict(upsets=count, pct=round(pct, 2), targets=targets.get(key, 0),
                           target_pct=round(target_pct, 2))
        log(f'  {kind:10} {unit:10} {count:7d} {pct:7.2f}% {targets.get(key, 0):8d} {target_pct:7.2f}%')
    for kind in sorted({key.split(' ', 1)[0] for key in shares}):
        count = sum(v['upsets'] for key, v in shares.items() if key.startswith(kind + ' '))
        log(f'  {kind:10} {"all":10} {count:7d} {100.0 * count / total if total else 0.0:7.2f}%')
    if total != applied:
        log(f'  {applied - total} applied upsets were not reported by kind and unit')
    return dict(requested=requested, applied=applied, affected=affected, identical_pct=round(share, 2), slowest_tile_ratio=slowest,
                runs=len(campaign), shares=shares)


DATAPATH_OUTCOMES = ('unchanged', 'event', 'silent', 'undecodable', 'hung')


def block_of(path):
    """Unit and the instance below it, the engines counted as one and named by their parts."""
    parts = re.sub(r'g_eng\[\d+\]\.u_engine', 'g_eng', path).split('.')
    return '.'.join(parts[:2]) if len(parts) > 2 else parts[0]


def summarize_datapath(outcomes, selection):
    runs = [results for name, _, _, results in outcomes if re.fullmatch(r'datapath_\d+', name)]
    applied = [r for r in runs if r.get('outcome') in DATAPATH_OUTCOMES]
    if not runs:
        return {}
    counts = {kind: sum(1 for r in applied if r['outcome'] == kind) for kind in DATAPATH_OUTCOMES}
    changed = len(applied) - counts['unchanged']
    silent_pct = round(100.0 * counts['silent'] / len(applied), 2) if applied else 0.0
    figures = dict(flips=len(applied), not_applied=len(runs) - len(applied), silent_pct=silent_pct,
                   changed=changed, **counts)
    log(f'datapath campaign ({selection}): {len(applied)} flips, ' +
        ', '.join(f'{counts[kind]} {kind}' for kind in DATAPATH_OUTCOMES) +
        f', silent corruption {silent_pct} %' + (f', {len(runs) - len(applied)} not applied'
                                                 if len(runs) != len(applied) else ''))

    # Outcomes by unit and by the instance below it
    for level, key in (('units', lambda path: block_of(path).split('.')[0]), ('blocks', block_of)):
        table = {}
        for results in applied:
            tally = table.setdefault(key(results['target']), dict(flips=0, **{kind: 0 for kind in DATAPATH_OUTCOMES}))
            tally['flips'] += 1
            tally[results['outcome']] += 1
        for tally in table.values():
            tally['silent_pct'] = round(100.0 * tally['silent'] / tally['flips'], 1)
        figures[level] = table
    log(f'  {"unit":34} {"flips":>5} ' + ' '.join(f'{kind:>11}' for kind in DATAPATH_OUTCOMES) + '   silent')
    for level in ('units', 'blocks'):
        for name, tally in sorted(figures[level].items()):
            log(f'  {name:34} {tally["flips"]:5d} ' + ' '.join(f'{tally[kind]:11d}' for kind in DATAPATH_OUTCOMES) +
                f' {tally["silent_pct"]:7.1f} %')
    for results in applied:
        if results['outcome'] in ('hung', 'undecodable'):
            log(f'  {results["outcome"]}: {results["target"]} bit {results["bit"]}')
    return figures


def summarize_stores(outcomes):
    """Upsets and outcomes per store, the engines' alike stores counted together."""
    stores = {}
    for name, _, _, results in outcomes:
        if not name.startswith('upsets_') or 'stores' not in results:
            continue
        for store, count in results['stores'].items():
            tally = stores.setdefault(store, dict(upsets=0, identical=0, changed=0))
            tally['upsets'] += count
            tally['identical' if results.get('identical') else 'changed'] += count
    return stores


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--set', choices=('quick', 'long'), default='quick')
    parser.add_argument('--test', action='append', help='run only these runs')
    parser.add_argument('--sim', required=True, help='simulator compile-and-run command')
    parser.add_argument('--sim-seed', default='')
    parser.add_argument('--sim-random', default='')
    parser.add_argument('--build', default=str(ROOT / 'build' / 'accept'))
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--timeout', type=int, default=3600)
    parser.add_argument('--jobs', type=int, default=4)
    parser.add_argument('--check-only', action='store_true', help='check the logs of an earlier run again')
    parser.add_argument('--reuse-reference', action='store_true',
                        help='take a passed fault-free run with the same commands again')
    args = parser.parse_args()

    work = Path(args.build).resolve() / 'inputs'
    work.mkdir(parents=True, exist_ok=True)

    # Keep the sets apart, because they share run names
    args.build = str(Path(args.build).resolve() / args.set)
    log(f'making scenes and plans for the {args.set} set')
    runs = build_runs(args.set, work)
    if args.test:
        runs = [run for run in runs if run.name in args.test]

    # Check the datapath target list against the RTL, and write the simulator's flip table from it
    outcomes = []
    listed = subprocess.run([sys.executable, str(ACCEPT / 'dp_targets.py'), '--check'], cwd=ROOT,
                            capture_output=True, text=True)
    for line in listed.stdout.splitlines():
        log(f'  {line}')
    outcomes.append(('datapath_target_list', listed.returncode == 0,
                     [] if listed.returncode == 0 else [('target_list', 'dv/accept/dp_targets.txt is out of date '
                                                                          'with the RTL')], {}))
    Path(args.build).mkdir(parents=True, exist_ok=True)
    table = Path(args.build) / 'ij2_acc_dp_table.sv'
    dp_targets.write_table(table)
    args.file_list = Path(args.build) / 'accept.f'
    args.file_list.write_text(f'-f dv/accept/accept.f\n{table}\n')

    # Start the runs with the most input samples first, a reference run counting twice
    runs.sort(key=lambda run: -sum(frame.image.size for frame in run.frames) * (2 if run.reference else 1))
    missing = run_top.missing_sources()
    if missing:
        log('cannot run, missing: ' + ', '.join(missing))
    log(f'{len(runs)} runs, {args.jobs} at a time')
    simulator = Simulator(args)
    simulator.targets = dp_targets.targets()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(execute, simulator, run): run for run in runs}
        for future in concurrent.futures.as_completed(futures):
            name, passed, problems, results = future.result()
            brief = {key: value for key, value in results.items()
                     if key not in ('registered', 'stores', 'landed', 'tiles')}
            log(f'{"PASS" if passed else "FAIL"} {name} {json.dumps(brief)}')
            for check, problem in problems:
                log(f'    {check}: {problem}')
            outcomes.append((name, passed, problems, results))

    campaign = summarize(outcomes, args.set)
    outcome_names = [name for name, _, _, _ in outcomes]
    if campaign:
        name = f'upset_campaign_{args.set}'
        problems = []
        if campaign['identical_pct'] < 99.5:
            problems.append(('identical_share', f'{campaign["identical_pct"]} % bit-identical, at least 99.5 % '
                                                'required'))
        if campaign['slowest_tile_ratio'] > 1.5:
            problems.append(('slowdown', 'a tile took more than 1.5 times its fault-free cycles'))
        if campaign['applied'] != campaign['requested']:
            problems.append(('upsets_applied', f'{campaign["applied"]} upsets applied, {campaign["requested"]} '
                                               f'requested'))
        campaign['stores'] = summarize_stores(outcomes)
        log(f'  {"store":70} {"upsets":>6} {"changed":>7}')
        for store, tally in sorted(campaign['stores'].items()):
            log(f'  {store:70} {tally["upsets"]:6d} {tally["changed"]:7d}')
        unreached = sorted(set().union(*(r.get('registered', ()) for n, _, _, r in outcomes
                                         if n.startswith('upsets_'))) - set(campaign['stores']))
        campaign['unreached'] = unreached
        for _, _, _, results in outcomes:
            results.pop('registered', None)
        log(f'  {len(campaign["stores"])} stores and voted registers took upsets, {len(unreached)} took none')
        for store in unreached[:40]:
            log(f'    no upset: {store}')
        outcomes.append((name, not problems, problems, campaign))
        log(f'{"PASS" if not problems else "FAIL"} {name} applied {campaign["applied"]} of {campaign["requested"]}, '
            f'{campaign["identical_pct"]} % identical, slowest tile {campaign["slowest_tile_ratio"]}')
        for check, problem in problems:
            log(f'    {check}: {problem}')
        outcome_names.append(name)

    datapath = summarize_datapath(outcomes, args.set)
    if datapath:
        outcomes.append((f'datapath_campaign_{args.set}', True, [], datapath))

    summary = Path(args.build) / 'results.json'
    summary.write_text(json.dumps({name: dict(passed=ok, problems=[f'{check}: {text}' for check, text in problems],
                                              results=results)
                                   for name, ok, problems, results in outcomes}, indent=1))
    passed = sum(1 for _, ok, _, _ in outcomes if ok)
    issues = run_top.known_issues(ACCEPT / 'KNOWN_ISSUES')
    failed = run_top.tally([(name, ok, problems) for name, ok, problems, _ in outcomes], issues)
    log(f'results in {summary}')
    log(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
