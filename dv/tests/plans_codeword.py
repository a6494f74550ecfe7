# Codeword area plans of the top level

import numpy as np

import plans_recovery

# Every frame must end within this many cycles per sample plus a fixed allowance, counted from the
# frame being queued. Both frames stay far below the reset WDOG_BASE (262,144 cycles), so a job
# that only ends through the engine watchdog fails the plan.
CYCLES_PER_SAMPLE = 8
CYCLES_FIXED = 20_000

# One band of 64 x 64 with one level: four 32 x 32 blocks in 1 KB codeword areas
SQUARE_WIDTH, SQUARE_HEIGHT = 64, 64
SQUARE_CW_LOG2 = 10
SQUARE_AMPLITUDES = range(40, 82, 2)
SQUARE_SEEDS = range(4)

# 141 x 44 with one level: the 7-wide LL and LH blocks (1 and 5) take the noise of columns 128 on
EDGE_WIDTH, EDGE_HEIGHT = 141, 44
EDGE_CW_LOG2 = 8
EDGE_NOISE_COLUMN = 128
EDGE_AMPLITUDE = 2047
EDGE_SEEDS = range(16)
EDGE_BLOCKS_WANTED = 2


def noise_image(width, height, seed, amplitude, first_column=0):
    """Mid-scale image with uniform noise of the given amplitude from first_column on."""
    rng = np.random.default_rng(seed)
    image = np.full((height, width), plans_recovery.MID_SCALE, dtype=np.int64)
    image[:, first_column:] += rng.integers(-amplitude, amplitude + 1, (height, width - first_column))
    return np.clip(image, 0, 4095).astype(np.uint16)


def codeword_blocks(settings, image):
    """The model's coded blocks of tile 0, for their codeword lengths, pass counts and CRCs."""
    import ij2model
    return ij2model.encode(image, settings.model_config()).tiles[0].blocks


def find_input(settings, candidates, accept):
    """First candidate image whose codeword lengths the model gives are accepted; None if none is."""
    for label, image in candidates:
        blocks = codeword_blocks(settings, image)
        lengths = [block.code.length for block in blocks]
        if accept(lengths):
            return label, image, blocks
    return None


def plans(top):
    """Plan table entries; top is the run_top module, passed in to avoid a circular import."""

    def frame_limit(width, height):
        return CYCLES_PER_SAMPLE * width * height + CYCLES_FIXED

    def program_areas(plan, cw_log2):
        memory = dict(top.memory_map())
        slot_cfg = memory[top.REG['SLOT_CFG']]
        memory[top.REG['SLOT_CFG']] = slot_cfg & ~(0x1F << 16) | cw_log2 << 16
        for addr, value in memory.items():
            plan.add(f'write {addr:03x} {value:08x}')

    def record_words(plan, blocks):
        """Expect the model's pass count, length and CRC in the record header of every block."""
        for k, block in enumerate(blocks):
            address = plans_recovery.Areas(top.SLOT_BASE, 0).record(k)[0]
            code = block.code
            for offset, value in enumerate((len(code.passes), code.length, code.crc)):
                plan.add(f'expect_mem {address + 4 * offset:08x} {value:08x}')

    def input_check(found, wanted):
        def check(work, text):
            if found is None:
                return [f'no input found with {wanted}']
            label, _, blocks = found
            top.log(f'  input {label}: codeword lengths {[block.code.length for block in blocks]}')
            return []
        return check

    def area_plan(work, name, seed, width, height, cw_log2, found, wanted):
        """One lossless one-level frame in codeword areas of 2^cw_log2 bytes, which must end
        normally, equal to the model's codestream, within the frame limit."""
        plan = top.Plan(name, 'top', True)
        plan.add(f'seed {seed}')
        plan.add('sink 30')

        # Shrink the codeword areas and check every burst against them
        program_areas(plan, cw_log2)
        plan.add('mem_bound 0 0')

        # Queue the frame found in the model
        settings = top.Settings(width, height, levels=1)
        plan.program(settings)
        image = noise_image(width, height, 0, 0) if found is None else found[1]
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=settings)

        # Count the limit from the queued frame, so that it covers the whole encode
        limit = frame_limit(width, height)
        plan.add(f'wait_streams 1 {limit}')
        plan.add('wait 2000')
        plan.max_cycles = 2 * limit

        # Require a normal end with every record written
        plan.add('expect_no_events')
        plan.add(f'expect_irq {top.IRQ_FRAME_DONE} 1')
        plan.add(f'read {top.REG["FRAME_COUNT"]:03x} 00000001')
        if found is not None:
            record_words(plan, found[2])
        plan.add('end')
        plan.checks.append(('input', input_check(found, wanted)))
        return plan

    def square_candidates():
        for amplitude in SQUARE_AMPLITUDES:
            for seed in SQUARE_SEEDS:
                image = noise_image(SQUARE_WIDTH, SQUARE_HEIGHT, seed, amplitude)
                yield f'amplitude {amplitude} seed {seed}', image

    def square_plan(work, name, seed, low, high):
        """The largest block's codeword ends in the last beat of its 1 KB area, every other block's
        is shorter."""
        settings = top.Settings(SQUARE_WIDTH, SQUARE_HEIGHT, levels=1)

        def accept(lengths):
            largest = max(lengths)
            return low <= largest <= high and sorted(lengths)[-2] < largest
        found = find_input(settings, square_candidates(), accept)
        wanted = f'a largest codeword of {low} to {high} bytes'
        return area_plan(work, name, seed, SQUARE_WIDTH, SQUARE_HEIGHT, SQUARE_CW_LOG2, found, wanted)

    def edge_plan(work):
        """Two 7-wide blocks whose codewords end in the last beat of their 256-byte areas, and no
        codeword longer than its area."""
        settings = top.Settings(EDGE_WIDTH, EDGE_HEIGHT, levels=1)
        cap = 1 << EDGE_CW_LOG2

        def accept(lengths):
            ending = [length for length in lengths if cap - 15 <= length <= cap]
            return len(ending) >= EDGE_BLOCKS_WANTED and max(lengths) <= cap
        candidates = ((f'seed {seed}', noise_image(EDGE_WIDTH, EDGE_HEIGHT, seed, EDGE_AMPLITUDE,
                                                              EDGE_NOISE_COLUMN))
                      for seed in EDGE_SEEDS)
        found = find_input(settings, candidates, accept)
        wanted = f'{EDGE_BLOCKS_WANTED} codewords of {cap - 15} to {cap} bytes and none longer'
        return area_plan(work, 'cw_area_edge_blocks', 133, EDGE_WIDTH, EDGE_HEIGHT, EDGE_CW_LOG2, found,
                         wanted)

    cap = 1 << SQUARE_CW_LOG2
    return [('cw_area_last_beat', 'top', True,
             lambda work: square_plan(work, 'cw_area_last_beat', 131, cap - 15, cap - 8)),
            ('cw_area_full', 'top', True,
             lambda work: square_plan(work, 'cw_area_full', 132, cap, cap)),
            ('cw_area_edge_blocks', 'top', True, edge_plan)]
