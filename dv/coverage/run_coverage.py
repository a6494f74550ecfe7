#!/usr/bin/env python3
# Coverage runs and report

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / 'dv' / 'coverage'
GOAL = 90.0
PASS_LINE = re.compile(r'(^|: )\d+ passed, 0 failed', re.M)

PRIMS = ['-f', 'rtl/ij2_prims.f', 'dv/common/ij2_vr_chk.sv', 'dv/prims/ij2_fifo_chk.sv']
CLIENT_MEM = ['dv/common/ij2_client_mem.sv']


@dataclass
class Bench:
    top: str
    sources: list


@dataclass
class Run:
    bench: str
    name: str
    seed: int = 1
    plusargs: list = field(default_factory=list)
    prepare: list = field(default_factory=list)
    check: list = field(default_factory=list)
    random_start: bool = False


BENCHES = {
    'fifo': Bench('tb_fifo', PRIMS + ['dv/prims/tb_fifo.sv']),
    'secded': Bench('tb_secded', PRIMS + ['dv/prims/tb_secded.sv']),
    'vote': Bench('tb_vote', PRIMS + ['dv/prims/tb_vote.sv']),
    'crc32': Bench('tb_crc32', PRIMS + ['dv/prims/tb_crc32.sv']),
    'ram': Bench('tb_ram', PRIMS + ['dv/prims/tb_ram.sv']),
    'mem': Bench('tb_mem', ['-f', 'rtl/ij2_mem.f', 'dv/common/ij2_axi_mem.sv', 'dv/common/ij2_axi_chk.sv',
                            'dv/mem/ij2_mem_chk.sv', 'dv/mem/tb_mem.sv']),
    'geom': Bench('tb_band_geom', ['+incdir+rtl/include', 'rtl/ij2_vote_bit.v', 'rtl/ij2_vote_word.v',
                                   'rtl/ij2_band_geom.v', 'dv/geom/tb_band_geom.sv']),
    'regs': Bench('tb_regs', ['-f', 'rtl/ij2_regs.f', 'dv/regs/ij2_regs_chk.sv', 'dv/regs/tb_regs.sv']),
    'frames': Bench('tb_frames', ['-f', 'rtl/ij2_regs.f', '-f', 'rtl/ij2_pix.f'] + CLIENT_MEM +
                    ['dv/regs/ij2_regs_chk.sv', 'dv/pix/ij2_pix_chk.sv', 'dv/regs/tb_frames.sv']),
    'pix': Bench('tb_pix', ['-f', 'rtl/ij2_pix.f'] + CLIENT_MEM + ['dv/pix/ij2_pix_chk.sv', 'dv/pix/tb_pix.sv']),
    'dwt': Bench('tb_dwt', ['-f', 'rtl/ij2_dwt.f'] + CLIENT_MEM +
                 ['dv/common/ij2_vr_chk.sv', 'dv/dwt/ij2_dwt_chk.sv', 'dv/dwt/tb_dwt.sv']),
    'cstore': Bench('tb_cstore', ['-f', 'rtl/ij2_cstore.f'] + CLIENT_MEM +
                    ['dv/common/ij2_vr_chk.sv', 'dv/cstore/ij2_cstore_chk.sv', 'dv/cstore/tb_cstore.sv']),
    'disp': Bench('tb_disp', ['-f', 'rtl/ij2_disp.f', '+incdir+dv/disp', 'dv/disp/ij2_disp_chk.sv',
                              'dv/disp/tb_disp.sv']),
    'engine': Bench('tb_engine', ['-f', 'rtl/ij2_engine.f'] + CLIENT_MEM +
                    ['dv/engine/ij2_engine_chk.sv', 'dv/engine/tb_engine.sv']),
    'pcrd': Bench('tb_pcrd', ['-f', 'rtl/ij2_pcrd.f'] + CLIENT_MEM + ['dv/pcrd/ij2_pcrd_chk.sv', 'dv/pcrd/tb_pcrd.sv']),
    'pcrd_rate': Bench('tb_pcrd_rate', ['-f', 'rtl/ij2_pcrd.f', '-f', 'rtl/ij2_t2.f'] + CLIENT_MEM +
                       ['dv/pcrd/ij2_pcrd_chk.sv', 'dv/t2/ij2_t2_chk.sv', 'dv/pcrd/tb_pcrd_rate.sv']),
    't2': Bench('tb_t2', ['-f', 'rtl/ij2_t2.f'] + CLIENT_MEM + ['dv/t2/ij2_t2_chk.sv', 'dv/t2/tb_t2.sv']),
    'cs': Bench('tb_cs', ['-f', 'rtl/ij2_cs.f'] + CLIENT_MEM + ['dv/cs/ij2_cs_chk.sv', 'dv/cs/tb_cs.sv']),
    'chain': Bench('tb_chain', ['-f', 'rtl/ij2_pcrd.f', '-f', 'rtl/ij2_t2.f', '-f', 'rtl/ij2_cs.f'] + CLIENT_MEM +
                   ['dv/pcrd/ij2_pcrd_chk.sv', 'dv/t2/ij2_t2_chk.sv', 'dv/cs/ij2_cs_chk.sv', 'dv/cs/tb_chain.sv']),
    'pcrd_bin': Bench('tb_pcrd_bin', PRIMS + ['rtl/ij2_pcrd_bin.v', 'dv/pcrd_hist/ij2_pcrd_hist_chk.sv',
                                              'dv/pcrd_hist/tb_pcrd_bin.sv']),
    'pcrd_hist': Bench('tb_pcrd_hist', PRIMS + ['rtl/ij2_pcrd_hist.v', 'dv/pcrd_hist/ij2_pcrd_hist_chk.sv',
                                                'dv/pcrd_hist/tb_pcrd_hist.sv']),
}


def dwt_run(name, case_set, seed, options='', random_start=False):
    return Run('dwt', name, seed, [f'+cases={{run}}/{name}.txt'] + options.split(),
               [['python3', 'dv/dwt/dwt_cases.py', '--set', case_set, '--seed', str(seed),
                 '--out', f'{{run}}/{name}.txt']], random_start=random_start)


def cstore_run(name, seed, options='', random_start=False):
    return Run('cstore', name, seed, options.split(), random_start=random_start)


def rate_run(case):
    return Run('pcrd_rate', case, 1, [f'+case={case}'],
               [['python3', 'dv/pcrd/rate_case.py', 'prepare', '--case', case, '--out', '{run}']],
               [['python3', 'dv/pcrd/rate_case.py', 'check', '--case', case, '--out', '{run}']])


def chain_run(scene):
    return Run('chain', scene, 1, [f'+scene={scene}'],
               [['python3', 'dv/cs/chain_case.py', 'prepare', '--scene', scene, '--out', '{run}']],
               [['python3', 'dv/cs/chain_case.py', 'check', '--scene', scene, '--out', '{run}']])


def t2_run(name, seed, tiles, *flags, random_start=False):
    return Run('t2', name, seed, [], [['python3', 'dv/t2/t2_case.py', '--seed', str(seed), '--tiles', str(tiles),
                                       *flags, '--out', '{run}']], random_start=random_start)


ENGINE_CASES = [['python3', 'dv/engine/gen_cases.py', '--out', '{run}/cases.txt']]

# The runs of each unit's own test target, in the same order, without the runs that its
# KNOWN_ISSUES lists as failing
RUNS = [
    Run('fifo', 'fifo'), Run('fifo', 'fifo_random_start', 1, random_start=True),
    Run('secded', 'secded'), Run('vote', 'vote'), Run('crc32', 'crc32'), Run('ram', 'ram'),
    Run('mem', 'seed1', 1), Run('mem', 'seed2_random_start', 2, random_start=True),
    Run('geom', 'geom'),
    Run('regs', 'seed1', 1), Run('regs', 'seed2_random_start', 2, random_start=True), Run('frames', 'frames'),
    Run('pix', 'seed1', 1), Run('pix', 'seed2_random_start', 2, random_start=True),
    dwt_run('edge', 'edge', 1), dwt_run('random', 'random', 1),
    dwt_run('backpressure', 'random', 2, '+ready_pct=60 +ev_ready_pct=40', True),
    dwt_run('wide', 'wide', 3),
    dwt_run('bands', 'bands', 11, '+ij2_mem_ready_pct=50 +ij2_mem_gap_pct=30 +ready_pct=90'),
    dwt_run('errors', 'errors', 4, '+ev_ready_pct=30'),
    dwt_run('upset_single', 'upset', 6, '+upset=1'), dwt_run('upset_double', 'upset', 7, '+upset=2 +ev_ready_pct=50'),
    dwt_run('lb_upset_single', 'upset', 9, '+lb_upset=1'),
    dwt_run('lb_upset_double', 'upset', 10, '+lb_upset=2 +ready_pct=70'),
    dwt_run('reset', 'random', 8, '+reset_case=2 +ready_pct=80'),
    dwt_run('edge97', 'edge97', 12), dwt_run('random97', 'random97', 13),
    dwt_run('backpressure97', 'random97', 14, '+ready_pct=60 +ev_ready_pct=40', True),
    dwt_run('wide97', 'wide97', 15), dwt_run('mixed', 'mixed', 16, '+ij2_mem_ready_pct=70 +ready_pct=85'),
    dwt_run('upset97_single', 'upset97', 18, '+upset=1'),
    dwt_run('lb_upset97_single', 'upset97', 19, '+lb_upset=1'),
    dwt_run('lb_upset97_double', 'upset97', 20, '+lb_upset=2 +ready_pct=70'),
    dwt_run('reset97', 'random97', 21, '+reset_case=2 +ready_pct=80'),
    dwt_run('vote_single', 'random', 22, '+vote_upset +ready_pct=80'),
    dwt_run('vote97_single', 'random97', 23, '+vote_upset +ev_ready_pct=60'),
    dwt_run('flood', 'flood', 25, '+ev_hold=flood'),
    cstore_run('directed', 1, '+tiles=6 +rate'),
    cstore_run('backpressure', 2, '+tiles=10 +slot_offset=16 +desc_ready_pct=40 +ev_ready_pct=30 '
               '+ij2_mem_ready_pct=50'),
    cstore_run('random_start', 3, '+tiles=8', True),
    cstore_run('write_errors', 4, '+tiles=12 +ij2_mem_werr_ppm=20000 +werr_any'),
    cstore_run('options', 5, '+tiles=14 +options'),
    cstore_run('options_backpressure', 6, '+tiles=10 +options +slot_offset=16 +desc_ready_pct=40 '
               '+ij2_mem_ready_pct=50', True),
    cstore_run('options_write_errors', 7, '+tiles=10 +options +ij2_mem_werr_ppm=20000 +werr_any'),
    Run('cstore', 'model', 8, ['+model={run}/model.txt', '+desc_ready_pct=70'],
        [['python3', 'dv/cstore/cstore_cases.py', '--seed', '1', '--count', '12', '--out', '{run}/model.txt']]),
    Run('disp', 'seed1', 1), Run('disp', 'seed2_random_start', 2, random_start=True),
    Run('engine', 'fast', 1, ['+cases={run}/cases.txt'], ENGINE_CASES, random_start=True),
    Run('engine', 'slow', 2, ['+cases={run}/cases.txt', '+ready_pct=30', '+read_latency=120',
                              '+write_latency=90'], ENGINE_CASES, random_start=True),
    Run('pcrd', 'seed1', 1), Run('pcrd', 'seed2_random_start', 2, random_start=True),
    *[rate_run(case) for case in ('three_layers', 'tight_markers', 'last_unlimited', 'near_full', 'one_level',
                                  'two_tiles_flat', 'slow_growth', 'starved', 'events_held', 'lost_passes',
                                  'lost_hull', 'lost_header', 'lost_record', 'lost_header_write', 'eight_layers', 'realloc',
                                  'key_steps', 'lost_beat', 'lost_bin', 'edge_2048x32', 'raised_target_overshoot',
                                  'stranded_room', 'slow_growth_reach', 'flat_one_run', 'equal_keys_forced',
                                  'lost_beat_research', 'lost_beat_rewrite', 'refit_after_over',
                                  'fallback_after_over', 'short_after_over', 'lost_beat_persistent', 'lost_queue',
                                  'hull_events_held', 'zero_length_pass', 'few_segments', 'hull_events_collide')],
    t2_run('seed1', 1, 10), t2_run('faults', 4, 8, '--faults'), t2_run('termall', 5, 8, '--termall'),
    t2_run('upsets', 6, 8, '--upsets'), t2_run('record', 7, 8, '--record'),
    t2_run('protect', 16, 18, '--protect'), t2_run('corners', 21, 12, '--corners'),
    t2_run('tokens', 23, 6, '--tokens'), t2_run('late', 24, 12, '--late'), t2_run('void', 25, 10, '--void'),
    t2_run('seed2_random_start', 2, 6, random_start=True),
    Run('cs', 'seed1', 1, [], [['python3', 'dv/cs/cs_case.py', '--seed', '1', '--out', '{run}']]),
    Run('cs', 'seed2_random_start', 2, [], [['python3', 'dv/cs/cs_case.py', '--seed', '2', '--out', '{run}']],
        random_start=True),
    Run('cs', 'seed6', 6, [], [['python3', 'dv/cs/cs_case.py', '--seed', '6', '--out', '{run}']]),
    Run('cs', 'seed7_carry', 7, [], [['python3', 'dv/cs/cs_case.py', '--seed', '7', '--carry', '--out', '{run}']]),
    Run('cs', 'seed9_coding', 9, [], [['python3', 'dv/cs/cs_case.py', '--seed', '9', '--coding', '--out', '{run}']]),
    Run('cs', 'seed3_lost_burst', 3, [],
        [['python3', 'dv/cs/cs_case.py', '--seed', '3', '--lost-burst', '--out', '{run}']]),
    Run('cs', 'seed13_park', 13, [], [['python3', 'dv/cs/cs_case.py', '--seed', '13', '--park', '--out', '{run}']]),
    Run('cs', 'seed12_overflow', 12, [],
        [['python3', 'dv/cs/cs_case.py', '--seed', '12', '--overflow', '--out', '{run}']]),
    Run('cs', 'seed15_outside', 15, [],
        [['python3', 'dv/cs/cs_case.py', '--seed', '15', '--outside', '--out', '{run}']]),
    Run('cs', 'seed16_piece_end', 16, [],
        [['python3', 'dv/cs/cs_case.py', '--seed', '16', '--piece-end', '--out', '{run}']]),
    Run('cs', 'seed20_header_end', 20, [],
        [['python3', 'dv/cs/cs_case.py', '--seed', '20', '--header-end', '--out', '{run}']]),
    Run('cs', 'seed17_undefined', 17, [],
        [['python3', 'dv/cs/cs_case.py', '--seed', '17', '--undefined', '--out', '{run}']]),
    *[chain_run(scene) for scene in ('two_tiles', 'rpcl_markers', 'edge_grid', 'budgeted', 'padded', 'flipped_beat',
                                     'rebuild_readback', 'rebuild_match', 'rebuild_psot', 'reencode_fail',
                                     'realloc_budgeted', 'rewrite_fail')],
    *[Run('pcrd_bin', f'seed{seed}', seed, ['+cases={run}/bins.txt'],
          [['python3', 'dv/pcrd_hist/hist_case.py', 'bins', '--seed', str(seed), '--count', '10000',
            '--out', '{run}']]) for seed in (1, 2, 3)],
    Run('pcrd_hist', 'seed1', 1, ['+cases={run}/hist.txt'],
        [['python3', 'dv/pcrd_hist/hist_case.py', 'hist', '--seed', '1', '--count', '150', '--out', '{run}']]),
    Run('pcrd_hist', 'seed2_random_start', 2, ['+cases={run}/hist.txt'],
        [['python3', 'dv/pcrd_hist/hist_case.py', 'hist', '--seed', '2', '--count', '150', '--out', '{run}']],
        random_start=True),
]


def log(text):
    print(text, flush=True)


# Cover point files and the unit file list whose build they are bound into
COVER_FILES = {
    'dv/coverage/ij2_cov_disp.sv': 'rtl/ij2_disp.f',
    'dv/coverage/ij2_cov_mem.sv': 'rtl/ij2_mem.f',
    'dv/coverage/ij2_cov_engine.sv': 'rtl/ij2_engine.f',
}


def covers_for(sources):
    """Cover point files whose unit is in this build."""
    return [path for path, unit in COVER_FILES.items() if unit in sources or 'rtl/ij2_top.f' in sources]


# ---------------------------------------------------------------- unit runs

def build(bench_name, args):
    bench = BENCHES[bench_name]
    directory = Path(args.build).resolve() / bench_name
    directory.mkdir(parents=True, exist_ok=True)
    sources = bench.sources + covers_for(bench.sources)
    command = shlex.split(args.vlt) + ['-j', str(args.build_jobs), '--build-jobs', str(args.build_jobs), '--top-module', bench.top,
                                       '--Mdir', str(directory / 'obj'), '-o', bench.top] + sources
    started = time.time()
    with open(directory / 'build.log', 'w') as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    binary = directory / 'obj' / bench.top
    ok = result.returncode == 0 and binary.exists()
    log(f'coverage: built {bench_name} in {time.time() - started:.0f} s' if ok else
        f'coverage: build of {bench_name} FAILED, see {directory / "build.log"}')
    return binary if ok else None


def run_one(run, binary, args):
    work = Path(args.build).resolve() / run.bench / run.name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    fill = {'run': str(work)}
    label = f'{run.bench}/{run.name}'
    if binary is None:
        return label, False, 'testbench did not build'
    for step in run.prepare:
        step = [part.format(**fill) for part in step]
        if subprocess.run(step, cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode:
            return label, False, 'case preparation failed'
    command = [str(binary), f'+verilator+coverage+file+{work}/coverage.dat', f'+verilator+seed+{run.seed}',
               f'+verilator+rand+reset+{2 if run.random_start else 0}']
    command += [part.format(**fill) for part in run.plusargs]
    started = time.time()
    with open(work / 'sim.log', 'w') as handle:
        try:
            code = subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            code = None
    text = (work / 'sim.log').read_text(errors='replace')
    if code is None:
        return label, False, f'no end after {args.timeout} s'
    if code != 0 or not PASS_LINE.search(text):
        return label, False, f'testbench did not pass, see {work / "sim.log"}'
    for step in run.check:
        step = [part.format(**fill) for part in step]
        if subprocess.run(step, cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode:
            return label, False, 'output check failed'
    return label, True, f'{time.time() - started:.0f} s'


def source_bytes(bench_name):
    """Size of a bench's RTL and testbench sources, which orders the builds largest first."""
    words = iter(BENCHES[bench_name].sources)
    files = []
    for word in words:
        if word == '-f':
            files += read_file_list(next(words))
        elif word.endswith(('.v', '.sv')):
            files.append(word)
    return sum((ROOT / name).stat().st_size for name in set(files) if (ROOT / name).exists())


def unit_runs(args, only):
    runs = [run for run in RUNS if not only or run.bench in only]
    benches = sorted({run.bench for run in runs}, key=source_bytes, reverse=True)
    results = []

    # Queue each bench's runs as soon as its own build ends
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        builds = {pool.submit(build, name, args): name for name in benches}
        pending = []
        for done in concurrent.futures.as_completed(builds):
            name = builds[done]
            pending += [pool.submit(run_one, run, done.result(), args) for run in runs if run.bench == name]
        for future in concurrent.futures.as_completed(pending):
            label, ok, note = future.result()
            log(f'coverage: {"PASS" if ok else "FAIL"} {label} ({note})')
            results.append((label, ok, note))
    return results


# ---------------------------------------------------------------- top level

def top_runs(args):
    """Top-level plans through their own runner, built with coverage and a launcher."""
    wrapper = f'{shlex.quote(sys.executable)} {shlex.quote(str(Path(__file__).resolve()))} --launcher-build ' \
              f'-- {args.vlt} -j {max(args.build_jobs, args.jobs // 2)} --build-jobs {args.build_jobs} ' + \
              ' '.join(covers_for(['rtl/ij2_top.f']))
    command = [sys.executable, 'dv/tests/run_top.py', '--simulators', 'verilator', '--verilator-top',
               '--set', args.top_set, '--build', str(Path(args.build) / 'top'), '--vlt', wrapper,
               '--jobs', str(args.jobs), '--timeout', str(args.timeout)]
    log('coverage: top-level plans, ' + args.top_set + ' set')
    process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    results = []
    for line in process.stdout:
        line = line.rstrip('\n')
        log('  ' + line)
        match = re.match(r'(PASS|FAIL) (\S+)', line)
        if match:
            results.append(('top/' + match.group(2), match.group(1) == 'PASS', ''))
    process.wait()
    if not results:
        results.append(('top', False, 'the top-level runner reported nothing'))
    return results


def launcher_build(command):
    """Build as asked, then put a launcher in place of the binary.

    The top-level runner starts every plan from the repository root, where
    each run would overwrite the last one's coverage file. The launcher gives
    each run its own file in the plan's output folder instead.
    """
    directory = Path(command[command.index('--Mdir') + 1])
    binary = directory / command[command.index('-o') + 1]
    real = binary.with_name(binary.name + '.bin')

    # Drop the launcher of an earlier build, or the build finds it up to date and never relinks
    if real.exists() and binary.exists():
        binary.unlink()
    result = subprocess.run(command)
    if result.returncode:
        return result.returncode
    os.replace(binary, real)
    binary.write_text('#!/bin/sh\n'
                      'out=.\n'
                      'for arg in "$@"; do case "$arg" in +OUT=*) out="${arg#+OUT=}";; esac; done\n'
                      f'exec "{real}" "+verilator+coverage+file+$out/coverage.dat" "$@"\n')
    binary.chmod(0o755)
    return 0


# ---------------------------------------------------------------- report

KEY = re.compile(r"C '(.*)' (\d+)")
FIELD = re.compile(r'\x01(\w+)\x02([^\x01]*)')


def parse_points(path):
    """Merged coverage points as (file, line, column, type, comment) -> count."""
    points = {}
    for line in open(path, errors='replace'):
        match = KEY.match(line)
        if not match:
            continue
        fields = dict(FIELD.findall(match.group(1)))
        kind = fields.get('page', '').split('/')[0].replace('v_', '') or fields.get('t', '')
        source = fields.get('f', '')
        key = (source, int(fields.get('l', 0)), fields.get('n', ''), kind, fields.get('o', ''), '')
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def parse_lines(path):
    """Per-line counts of the lcov form, as file -> {line: count}."""
    lines = {}
    source = None
    for text in open(path, errors='replace'):
        if text.startswith('SF:'):
            source = text[3:].strip()
        elif text.startswith('DA:') and source:
            number, count = text[3:].strip().split(',')[:2]
            table = lines.setdefault(source, {})
            table[int(number)] = max(table.get(int(number), 0), int(count))
    return lines


def read_exclusions():
    """Whole files or line ranges left out of the figures, each with its reason."""
    rules = []
    for line in (HERE / 'exclusions.txt').read_text().splitlines():
        if not line.strip() or line.startswith('#'):
            continue
        where, _, reason = line.strip().partition(' ')
        path, _, span = where.partition(':')
        first, _, last = span.partition('-')
        rules.append((path, int(first) if first else 0, int(last or first or 10 ** 9), reason.strip()))
    return rules


def excluded(rules, source, line):
    for path, first, last, _ in rules:
        if (source == path or (path.endswith('/') and source.startswith(path))) and first <= line <= last:
            return True
    return False


def read_file_list(path, seen=None):
    """RTL files of a file list, following its nested lists."""
    seen = seen if seen is not None else set()
    files = []
    for word in (ROOT / path).read_text().split():
        if word.startswith('+'):
            continue
        if word == '-f':
            continue
        if word.endswith('.f'):
            if word not in seen:
                seen.add(word)
                files += read_file_list(word, seen)
        elif word.endswith('.v') and word not in files:
            files.append(word)
    return files


def unit_files():
    """Each unit's own RTL files, with the primitives as a unit of their own.

    A unit owns the files of its file list that are not primitives. The top
    level owns what only its own list names.
    """
    primitives = set(read_file_list('rtl/ij2_prims.f'))
    units = {'prims': sorted(primitives)}
    claimed = set(primitives)
    for path in sorted((ROOT / 'rtl').glob('ij2_*.f')):
        name = path.stem[len('ij2_'):]
        if name in ('prims', 'macros', 'top'):
            continue
        own = [f for f in read_file_list(f'rtl/{path.name}') if f not in primitives and not f.startswith('rtl/macros/')]
        units[name] = sorted(own)
        claimed.update(own)
    units['top'] = sorted(f for f in read_file_list('rtl/ij2_top.f') if f not in claimed)
    return units


def built_files(build_dir):
    """RTL files of every testbench whose coverage build produced a binary."""
    files = set()
    for name, bench in BENCHES.items():
        if (build_dir / name / 'obj' / bench.top).exists():
            words = iter(bench.sources)
            for word in words:
                if word == '-f':
                    files.update(read_file_list(next(words)))
                elif word.endswith('.v'):
                    files.add(word)
    if (build_dir / 'top' / 'vlt_top' / 'tb_top.bin').exists():
        files.update(read_file_list('rtl/ij2_top.f'))
    return files


def plan_cover_points():
    """Cover point labels of the test plan, as (file, name, first line, last line)."""
    points = []
    for path in sorted(COVER_FILES):
        text = (ROOT / path).read_text().splitlines()
        for number, line in enumerate(text, 1):
            match = re.match(r'\s*(\w+)\s*:\s*(cover\s+property.*)?$', line)
            if not match:
                continue
            following = ' '.join(text[number - 1:number + 1])
            if re.search(r':\s*cover\s+property', following):
                points.append((path, match.group(1), number, number + 1))
    return points


def read_known_issues():
    """Known coverage failures, as check name -> note."""
    path = HERE / 'KNOWN_ISSUES'
    issues = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith('#') and ' ' in line:
                name, note = line.split(None, 1)
                issues[name] = note.strip()
    return issues


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(merged, info, results, out):
    points = parse_points(merged)
    rules = read_exclusions()
    issues = read_known_issues()
    files = {}
    covers = []
    seen = set()
    for (source, line, _, kind, comment, _), count in sorted(points.items()):
        if kind == 'user':
            covers.append((comment, source, line, count))
            continue
        seen.add(source)
        if kind != 'branch' or not source.startswith('rtl/') or excluded(rules, source, line):
            continue
        entry = files.setdefault(source, {'line': [0, 0], 'branch': [0, 0]})
        entry['branch'][0] += count > 0
        entry['branch'][1] += 1
    for source, table in parse_lines(info).items():
        if not source.startswith('rtl/'):
            continue
        for line, count in table.items():
            if not excluded(rules, source, line):
                entry = files.setdefault(source, {'line': [0, 0], 'branch': [0, 0]})
                entry['line'][0] += count > 0
                entry['line'][1] += 1
    rtl = sorted(str(p.relative_to(ROOT)) for p in (ROOT / 'rtl').rglob('*.v'))

    built = built_files(Path(out).parent)

    # Checks as (name, passed, detail)
    checks = [(f'run:{label}', ok, note) for label, ok, note in sorted(results)]

    # Per-file figures
    lines = ['Coverage by RTL file (lines and branch points hit, merged over every run)', '',
             f'{"file":34} {"lines":>15} {"branches":>15}  status']
    counted = {}
    low_files = []
    totals = {'line': [0, 0], 'branch': [0, 0]}
    for source in rtl:
        if any(source == path and first == 0 and last == 10 ** 9 for path, first, last, _ in rules) or \
                any(path.endswith('/') and source.startswith(path) for path, _, _, _ in rules):
            lines.append(f'{source:34} {"excluded":>15}')
            continue
        entry = files.get(source)
        if entry is None and source in seen:
            lines.append(f'{source:34} {"no points left":>15} {"":>15}  every point excluded')
            counted[source] = {'line': [0, 0], 'branch': [0, 0]}
            continue
        if entry is None and source in built:
            lines.append(f'{source:34} {"no points":>15} {"":>15}  built, nothing to measure')
            checks.append((f'file:{source}', True, 'built, no line or branch points'))
            counted[source] = {'line': [0, 0], 'branch': [0, 0]}
            continue
        if entry is None:
            lines.append(f'{source:34} {"no points":>15} {"":>15}  BELOW GOAL (never built)')
            checks.append((f'file:{source}', False, 'never built'))
            counted[source] = None
            continue
        counted[source] = entry
        cells = []
        ok = True
        for kind in ('line', 'branch'):
            hit, total = entry[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f'{hit}/{total} {percent(hit, total):5.1f}%')
            ok = ok and percent(hit, total) >= GOAL
        # The goal binds each unit and the design, so a file below it is reported, not failed
        if not ok:
            low_files.append(f'{source} (lines {cells[0]}, branches {cells[1]})')
        lines.append(f'{source:34} {cells[0]:>15} {cells[1]:>15}  {"meets goal" if ok else "below goal"}')

    # Per-unit and whole-design figures
    lines += ['', 'Coverage by unit (own RTL files) and of the whole design', '',
              f'{"unit":34} {"lines":>15} {"branches":>15}  status']
    groups = list(unit_files().items()) + [('design', [f for f in rtl if f in counted])]
    for name, members in groups:
        members = [f for f in members if f in counted]
        if not members:
            continue
        sums = {'line': [0, 0], 'branch': [0, 0]}
        unbuilt = [f for f in members if counted[f] is None]
        for source in members:
            for kind in ('line', 'branch'):
                if counted[source] is not None:
                    sums[kind][0] += counted[source][kind][0]
                    sums[kind][1] += counted[source][kind][1]
        cells = [f'{sums[k][0]}/{sums[k][1]} {percent(*sums[k]):5.1f}%' for k in ('line', 'branch')]
        ok = not unbuilt and all(percent(*sums[k]) >= GOAL for k in ('line', 'branch'))
        detail = f'lines {cells[0]}, branches {cells[1]}' + (f', {len(unbuilt)} files never built' if unbuilt else '')
        checks.append((f'unit:{name}', ok, detail))
        lines.append(f'{name:34} {cells[0]:>15} {cells[1]:>15}  {"meets goal" if ok else "BELOW GOAL"}')

    lines += ['', 'Files below the goal (reported): ' + (', '.join(low_files) if low_files else 'none')]
    lines.append('')
    for kind in ('line', 'branch'):
        hit, total = totals[kind]
        lines.append(f'total {kind} coverage: {hit}/{total} {percent(hit, total):.1f}%')
    lines += ['', 'Exclusions', '']
    for path, first, last, reason in rules:
        span = '' if first == 0 and last == 10 ** 9 else f':{first}' if first == last else f':{first}-{last}'
        lines.append(f'{path}{span}: {reason}')
        if not reason.strip():
            checks.append((f'exclusion:{path}{span}', False, 'no reason given'))

        # Check that a range still holds whole functions and a single line a one-line default
        # arm, because edits above them move the lines
        text = (ROOT / path).read_text().splitlines() if span and (ROOT / path).exists() else []
        if span and first == last:
            arm = len(text) >= first and re.match(r'\s*default\s*:\s*[^\s].*;\s*$', text[first - 1])
            checks.append((f'exclusion:{path}{span}', bool(arm),
                           'one-line default arm' if arm else 'line no longer holds a one-line default arm'))
        elif span:
            whole = len(text) >= last and re.match(r'\s*function\b', text[first - 1]) and \
                re.match(r'\s*endfunction\b', text[last - 1])
            checks.append((f'exclusion:{path}{span}', bool(whole),
                           'whole functions' if whole else 'range no longer spans whole functions'))

    # Cover points of the plan, a point that was never built counts as missed
    lines += ['', 'Cover points (hits)', '']
    for path, name, first, last in plan_cover_points():
        count = sum(c for comment, source, line, c in covers
                    if source == path and (comment == name or first <= line <= last))
        built = any(source == path and (comment == name or first <= line <= last) for comment, source, line, _ in covers)
        checks.append((f'cover:{name}', count > 0, f'{count} hits' if built else 'never built'))
        lines.append(f'{count:10d}  {path}:{first} {name}' + ('' if built else '  (never built)'))

    # Results, known issues still count as failures
    lines += ['', 'Checks', '']
    for name, ok, detail in checks:
        note = f'  [known issue: {issues[name]}]' if not ok and name in issues else ''
        lines.append(f'{"PASS" if ok else "FAIL"} {name} ({detail}){note}')
    failed = [name for name, ok, _ in checks if not ok]
    lines += ['', f'{len(checks) - len(failed)} passed, {len(failed)} failed']
    out.write_text('\n'.join(lines) + '\n')
    log('\n'.join(lines))
    return not failed


def write_results(build_dir, part, results):
    (build_dir / f'results-{part}.txt').write_text(''.join(f'{"PASS" if ok else "FAIL"} {label} {note}\n'
                                                          for label, ok, note in results))


def read_results(build_dir, part):
    return [(line.split()[1], line.split()[0] == 'PASS', ' '.join(line.split()[2:]))
            for line in (build_dir / f'results-{part}.txt').read_text().splitlines() if line]


def main():
    if len(sys.argv) > 2 and sys.argv[1] == '--launcher-build':
        return launcher_build(sys.argv[3:] if sys.argv[2] == '--' else sys.argv[2:])
    parser = argparse.ArgumentParser(description='Coverage runs and report')
    parser.add_argument('--vlt', required=True, help='coverage build command')
    parser.add_argument('--merge', default='verilator_coverage', help='coverage merge command')
    parser.add_argument('--build', default=str(ROOT / 'build' / 'coverage'))
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--build-jobs', type=int, default=2)
    parser.add_argument('--timeout', type=int, default=1200)
    parser.add_argument('--units', action='append', help='run only these testbenches')
    parser.add_argument('--top-set', default='quick', help='top-level plan set, or none')
    parser.add_argument('--part', choices=('all', 'units', 'top'), default='all',
                        help='run the unit benches, the top-level plans or both, and report only for all')
    parser.add_argument('--report-only', action='store_true')
    args = parser.parse_args()
    build_dir = Path(args.build)
    build_dir.mkdir(parents=True, exist_ok=True)
    started = time.time()

    parts = ['units'] + (['top'] if args.top_set != 'none' else [])
    if not args.report_only:
        # The top-level build is the longest step, so it starts beside the unit runs
        with concurrent.futures.ThreadPoolExecutor(max_workers=1) as side:
            top = side.submit(top_runs, args) if args.part in ('all', 'top') and 'top' in parts else None
            if args.part in ('all', 'units'):
                write_results(build_dir, 'units', unit_runs(args, args.units))
            if top is not None:
                write_results(build_dir, 'top', top.result())
        if args.part != 'all':
            log(f'coverage: {args.part} part finished in {(time.time() - started) / 60:.1f} minutes')
            return 0 if all(ok for _, ok, _ in read_results(build_dir, args.part)) else 1

    # A part whose results are missing did not run, so it fails the report
    results = []
    for part in parts:
        if (build_dir / f'results-{part}.txt').exists():
            results += read_results(build_dir, part)
        else:
            results.append((part, False, 'no results, the part did not run'))

    data = sorted(str(p) for p in build_dir.rglob('coverage.dat'))
    log(f'coverage: merging {len(data)} coverage files')
    merged = build_dir / 'merged.dat'
    if not data or subprocess.run(shlex.split(args.merge) + ['--write', str(merged)] + data).returncode:
        log('coverage: merge FAILED')
        return 1
    info = build_dir / 'merged.info'
    if subprocess.run(shlex.split(args.merge) + ['--write-info', str(info), str(merged)]).returncode:
        log('coverage: lcov output FAILED')
        return 1
    ok = report(merged, info, results, build_dir / 'report.txt')
    log(f'coverage: finished in {(time.time() - started) / 60:.1f} minutes, report in {build_dir / "report.txt"}')
    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
