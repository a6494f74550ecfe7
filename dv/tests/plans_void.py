# Void record and staging area plans

import struct

from ij2model import ratecontrol

import plans_coding
import plans_rate
from plans_recovery import (CW_LOG2, CW_RERR, ID_PCRD, PCRD_EVENT, PCRD_MERR, REENCODE_FAIL, RECORD_ALLOCATION,
                            RECORD_END, REWRITE_OFFSETS, Areas, block_fields)

RECORD_LAYERS = 1552
LAYER_BEATS = 8
RUN_LIMIT = 3_000_000

# The report's frame: one 256 x 64 tile of 9/7, three levels, one layer at 256/256 bit per sample,
# in eight slots of 512 KB whose last 8 KB hold a 4 KB tile-part area and a 4 KB spare area
LAYER_FRAME = (256, 64)
LAYER_LEVELS = 3
LAYER_RATE = 256
LAYER_SLOT_LOG2 = 19
LAYER_OFFSETS = dict(REWRITE_OFFSETS, TP_OFF=0x7_E000, SPARE_OFF=0x7_F000)
LAYER_BLOCK = 0

# Any value serves, because the layer beat is undefined
STALE_CRC = 0x5A5A_C3C3

# Budgeted 9/7 frame of reencode_budgeted, block 5 (resolution 2, LH) losing its hull area
HULL_FRAME = (64, 40)
HULL_OPTIONS = dict(wavelet='97', layers=2, rates=(160, 480))
HULL_BLOCK = 5

# Lossless 256 x 40 and 44 x 40 tiles; five blocks of tile 0 lose their record and rewrite
VOID_FRAME = (300, 40)
VOID_BLOCKS = (0, 1, 4, 5, 7)
VOID_LIST = 4

# Lossless 64 x 40 tile whose last body piece is cut by the end of the tile-part area
STAGE_FRAME = (64, 40)


def start(top, name, seed, slot_log2=None, offsets=None):
    plan = top.Plan(name, 'top', True)
    plan.add(f'seed {seed}')
    plan.add('sink 30')
    memory = dict(top.memory_map())
    if slot_log2 is not None:
        memory[top.REG['SLOT_CFG']] = 8 | slot_log2 << 8 | CW_LOG2 << 16
    for register, offset in (offsets or {}).items():
        memory[top.REG[register]] = offset
    for addr, value in memory.items():
        plan.add(f'write {addr:03x} {value:08x}')
    return plan


def finish(plan, streams, codes):
    plan.add(f'wait_sensors {RUN_LIMIT}')
    plan.add(f'wait_streams {streams} {RUN_LIMIT}')
    plan.add('wait 2000')
    plan.add('expect_codes ' + ' '.join(f'{code:02x}' for code in codes))
    plan.max_cycles = 2 * RUN_LIMIT


def stale(plan, address, words):
    """Make every failed write leave these words from address on, four to a beat."""
    for beat in range(0, len(words), 4):
        low = address + 4 * beat
        plan.add(f'mem_stale {low:08x} {low + 15:08x} ' + ' '.join(f'{word:08x}' for word in words[beat:beat + 4]))


def events(text):
    """Logged events as (code, tile, res, subband, block, detail), in log order."""
    return [(int(code, 16), *(int(value) for value in fields)) for code, *fields in PCRD_EVENT.findall(text)]


def named(found):
    """Events as text, with the code in hexadecimal as the log prints it."""
    return ', '.join(f'{code:02x} tile {tile} res {res} sb {subband} block {block} detail {detail}'
                     for code, tile, res, subband, block, detail in found) or 'none'


def received(work, index=0):
    path = work / f'cs_b0_{index}.j2c'
    return path.read_bytes() if path.exists() else None


class ReceivedAllocation:
    """Settings whose expected codestream is the model's, coded with the pass allocation read from
    the received packet headers."""

    reference = plans_coding.Coding.reference

    def __init__(self, settings):
        self.settings = settings

    def __getattr__(self, name):
        return getattr(self.settings, name)


def budget_check(image, settings):
    """Every layer of the received tile-part within its budget."""
    def check(work, text):
        seen = received(work)
        if seen is None:
            return ['no codestream received']
        return plans_coding.budget_problems(seen, image, settings)
    return check


def plan_layer_records(top, work):
    """Every layer record write of block 0 fails and leaves a beat that promises the block's own
    pass count and a length 16 bytes short of the codeword area."""
    plan = start(top, 'layer_record_fail', 131, LAYER_SLOT_LOG2, LAYER_OFFSETS)
    width, height = LAYER_FRAME
    settings = plans_rate.rated_settings(width, height, levels=LAYER_LEVELS, wavelet='97', rates=(LAYER_RATE,))
    plan.program(settings)
    _, image = top.case_image('texture', width, height, 1)
    block = plans_coding.model_result(image, settings).tiles[0].blocks[LAYER_BLOCK]
    passes = len(block.code.passes)
    piece = (1 << CW_LOG2) - 16

    # Leave the block's pass count and a long piece in every failed layer beat
    record = top.SLOT_BASE + LAYER_OFFSETS['REC_OFF'] + (LAYER_BLOCK << 11) + RECORD_LAYERS
    stale(plan, record, (passes, piece, STALE_CRC, 0) * LAYER_BEATS)
    plan.add('mem_bound 0 0')

    # Let the allocation burst of the retirement through, because it covers the layer beats too
    plan.add(f'mem_error write {record:08x} {record + 16 * LAYER_BEATS - 1:08x} slverr {ID_PCRD} 1 0')

    # Leave the PSNR open, because block 0 is the LL block
    lost = plans_rate.rated_settings(width, height, levels=LAYER_LEVELS, wavelet='97', rates=(LAYER_RATE,),
                                     zero_blocks=((0, LAYER_BLOCK),))
    plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=ReceivedAllocation(lost))
    finish(plan, 1, (PCRD_MERR,))
    plan.add('expect_mem_errors 1')
    plan.add(f'expect_mem {record:08x} {passes:08x}')
    plan.add(f'expect_mem {record + 4:08x} {piece:08x}')
    plan.add('end')
    top.log(f'  layer_record_fail: failed layer beats of block {LAYER_BLOCK} left with {passes} passes and '
            f'{piece} bytes')

    def only_detail_five(work, text):
        found = events(text)
        wrong = [event for event in found if (event[0], event[1], event[4], event[5]) != (PCRD_MERR, 0, LAYER_BLOCK, 5)]
        top.log(f'  {len(found)} events logged, {len(found) - len(wrong)} of them PCRD_MERR detail 5')
        problems = []
        if wrong:
            problems.append(f'events {named(wrong)}, expected only PCRD_MERR detail 5 for block {LAYER_BLOCK}')
        if not found:
            problems.append('no PCRD_MERR logged')
        return problems

    def block_empty(work, text):
        seen = received(work)
        if seen is None:
            return ['no codestream received']
        model = plans_coding.model_result(image, settings)
        allocations = plans_coding.received_allocations(seen, model, settings.model_config())
        if allocations is None:
            return ['the received packets do not parse']
        taken = allocations[0][LAYER_BLOCK]
        psot = struct.unpack_from('>I', seen, len(model.header) + 6)[0]
        top.log(f'  block {LAYER_BLOCK} sent with {taken} passes per layer, tile-part of {psot} bytes')
        return [] if not any(taken) else [f'block {LAYER_BLOCK} sent with {taken} passes per layer, expected none']

    plan.checks += [('layer_events', only_detail_five), ('block_empty', block_empty),
                    ('layer_budget', budget_check(image, settings))]
    return plan


def hull_words(block, config):
    """The hull area of a block as rate control writes it, header first."""
    code = block.code
    hull = ratecontrol.block_hull(block, config)
    words = [len(hull) | len(code.passes) << 8, code.length, code.crc, 0]
    for segment in hull:
        words += [segment.length, segment.crc, segment.passes | segment.weighted << 8, segment.length_step]
    return words


def plan_hull_header(top, work):
    """Every hull write of block 5 fails, the rewrite of its header as an empty hull too, and the
    memory keeps a header that promises the block's own segments."""
    plan = start(top, 'hull_header_fail', 133)
    width, height = HULL_FRAME
    settings = plans_rate.rated_settings(width, height, **HULL_OPTIONS)
    plan.program(settings)
    _, image = top.case_image('texture', width, height, 15)
    model = plans_coding.model_result(image, settings)
    block = model.tiles[0].blocks[HULL_BLOCK]
    assert any(model.tiles[0].allocation[HULL_BLOCK]), 'the block must take passes in a clean run'

    # Leave the block's own hull wherever a hull write fails
    low, high = Areas(top.SLOT_BASE, 0).hull(HULL_BLOCK)
    words = hull_words(block, settings.model_config())
    stale(plan, low, words)
    plan.add('mem_bound 0 0')
    plan.add(f'mem_error write {low:08x} {high:08x} slverr {ID_PCRD} 0 0')
    lost = plans_rate.rated_settings(width, height, zero_blocks=((0, HULL_BLOCK),), **HULL_OPTIONS)
    plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
    finish(plan, 1, (PCRD_MERR,))
    plan.add('expect_mem_errors 2')
    plan.add(f'expect_mem {low:08x} {words[0]:08x}')
    plan.add('end')

    def header_events(work, text):
        found = events(text)
        wanted = [event for event in found if (event[0], event[1], event[4], event[5]) == (PCRD_MERR, 0, HULL_BLOCK, 3)]
        top.log(f'  {len(wanted)} PCRD_MERR detail 3 for block {HULL_BLOCK}, {len(found)} events in all')
        others = [event for event in found if event not in wanted]
        problems = [f'events {named(others)}, expected only PCRD_MERR detail 3 for block {HULL_BLOCK}'] if others else []
        if len(wanted) < 2:
            problems.append(f'{len(wanted)} PCRD_MERR detail 3, expected one for the hull and one for the '
                            f'header rewrite at least')
        return problems

    plan.checks += [('hull_events', header_events), ('layer_budget', budget_check(image, lost))]
    return plan


def plan_void_slot(top, work):
    """Five blocks of tile 0 lose their record write and zero-pass rewrite. The fifth finds the void
    list full and voids the slot, so tile 0 is sent with empty packets and tile 1 as coded."""
    plan = start(top, 'void_slot_overflow', 135)
    width, height = VOID_FRAME
    settings = top.Settings(width, height)
    plan.program(settings)
    _, image = top.case_image('texture', width, height, 25)
    plan.add('mem_scribble 137')
    plan.add('mem_bound 0 1')
    areas = Areas(top.SLOT_BASE, 0)
    for block in VOID_BLOCKS:
        low, _ = areas.record(block)
        plan.add(f'mem_error write {low + RECORD_ALLOCATION:08x} {low + RECORD_END - 1:08x} slverr {ID_PCRD} 0 2')
    _, _, count = block_fields(settings, image, 0)
    every = tuple((0, block) for block in range(count))
    plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=top.Settings(width, height, zero_blocks=every))
    finish(plan, 1, (PCRD_MERR,))
    plan.add(f'expect_mem_errors {2 * len(VOID_BLOCKS)}')
    plan.add('end')
    fields = {block: block_fields(settings, image, block)[:2] for block in VOID_BLOCKS}

    def void_events(work, text):
        found = events(text)
        problems = []
        own = [event for event in found if event[:2] == (PCRD_MERR, 0)]
        first = sorted((block, res, subband) for _, _, res, subband, block, detail in own if detail == 0)
        wanted = sorted((block, *fields[block]) for block in VOID_BLOCKS)
        if first != wanted:
            problems.append(f'detail 0 events as (block, res, sb) {first}, expected {wanted}')
        later = [(detail, block) for _, _, _, _, block, detail in own if detail != 0]
        top.log(f'  later PCRD_MERR as (detail, block): {later}')
        details = [detail for detail, _ in later]
        blocks = sorted(block for _, block in later)
        if details != [1] * VOID_LIST + [11] or blocks != sorted(VOID_BLOCKS):
            problems.append(f'later PCRD_MERR as (detail, block) {later}, expected detail 1 for four of blocks '
                            f'{VOID_BLOCKS} and then detail 11 for the fifth')
        others = [event for event in found if event not in own]
        if others:
            problems.append(f'events {named(others)} beside PCRD_MERR of tile 0')
        return problems

    plan.checks.append(('void_events', void_events))
    return plan


def piece_offsets(result):
    """Staged offset and length of every body piece of tile 0, behind the main header."""
    position = len(result.header) + 14
    pieces = []
    for packet in result.tiles[0].packets:
        position += len(packet.header)
        for k, _, length in packet.pieces:
            pieces.append((k, position, length))
            position += length
    return pieces


def plan_stage_end(top, work):
    """The spare area starts inside the last body piece, so the tile-part area is too small for it
    alone: the block fails twice as a piece past the area end and is sent with zero passes."""
    width, height = STAGE_FRAME
    settings = top.Settings(width, height)
    _, image = top.case_image('texture', width, height, 6)
    pieces = piece_offsets(plans_coding.model_result(image, settings))
    block, first, length = pieces[-1]
    lost = top.Settings(width, height, zero_blocks=((0, block),))
    shorter = len(plans_coding.model_result(image, lost).codestream)

    # Place the end on a beat boundary halfway through the piece, above the stream without it
    end = (first + length // 2) // 16 * 16
    assert shorter <= end < first + length and pieces[-2][1] + pieces[-2][2] <= end, (shorter, end, pieces[-2:])
    memory = dict(top.memory_map())
    plan = start(top, 'stage_area_end', 139, offsets=dict(SPARE_OFF=memory[top.REG['TP_OFF']] + end))
    plan.program(settings)
    plan.add('mem_bound 0 0')
    plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
    finish(plan, 1, (CW_RERR, REENCODE_FAIL))
    plan.add('end')
    top.log(f'  stage_area_end: piece of block {block} at {first} to {first + length - 1}, area end {end}, '
            f'{shorter} bytes without it')
    res, subband, _ = block_fields(settings, image, block)

    def end_events(work, text):
        found = events(text)
        top.log(f'  events: {named(found)}')
        wanted = [(CW_RERR, 0, res, subband, block, 4)] * 2 + [(REENCODE_FAIL, 0, res, subband, block)]
        if [event if event[0] == CW_RERR else event[:5] for event in found] != wanted:
            return [f'events {named(found)}, expected CW_RERR detail 4 twice and then REENCODE_FAIL, for '
                    f'block {block} (res {res}, sb {subband})']
        return []

    plan.checks.append(('area_end_events', end_events))
    return plan


def plans(top):
    """Plan table entries; top is the run_top module, passed in to avoid a circular import."""
    return [('layer_record_fail', 'top', True, lambda work: plan_layer_records(top, work)),
            ('hull_header_fail', 'top', True, lambda work: plan_hull_header(top, work)),
            ('void_slot_overflow', 'top', True, lambda work: plan_void_slot(top, work)),
            ('stage_area_end', 'top', True, lambda work: plan_stage_end(top, work))]
