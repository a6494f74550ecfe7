# Recovery plans of the top level

import re
from dataclasses import dataclass

# Memory clients by AXI ID, -1 for any engine
ID_STAGE_WRITE = 0
ID_STAGE_READ = 1
ID_CSTORE = 2
ID_PCRD = 11
ID_T2 = 12
ID_CS = 13

# Event codes
STAGE_WERR = 0x05
BAND_ABORT = 0x06
STAGE_RERR = 0x08
COEF_WERR = 0x0C
COEF_RERR = 0x13
CW_WERR = 0x14
RETRY_LIMIT = 0x16
FENCE = 0x17
BLKMEM_UNC = 0x10
STATE_UNC = 0x11
REC_UNC = 0x19
PCRD_MERR = 0x1C
T2_MERR = 0x20
CW_RERR = 0x25
TP_WERR = 0x26
READBACK_ERR = 0x27
REENCODE_FAIL = 0x28
REBUILD = 0x29
REALLOC_SKIP = 0x2D

EVENT_FIELDS = re.compile(r'host: event ([0-9a-f]{2}) band \d+ tile (\d+) res (\d+) sb (\d+) block (\d+)')
EVENT_DETAIL = re.compile(r'host: event ([0-9a-f]{2}) band (\d+) tile (\d+) .* detail (\d+)')
PCRD_EVENT = re.compile(r'host: event ([0-9a-f]{2}) band \d+ tile (\d+) res (\d+) sb (\d+) block (\d+) '
                        r'engine \d+ bank \d+ detail (\d+)')
PARKED = re.compile(r'TB realloc slot (\d+): (\d+) requests, (\d+) emit messages of other tiles parked')

REG_FENCE = 0x028
REG_FENCE_WIN = 0x090
ROI_RECT0 = 0x110
IRQ_SOF_HELD = 3
CTRL_ENABLE = 0x1
ROI_ENABLE = 1 << 26
MID_SCALE = 2048

# Memory map of memory_map(): staging buffers of 256 KB, slots of 2 MB, codeword areas of 16 KB
STAGE_BASE = 0x0010_0000
STAGE_LOG2 = 18
SLOT_LOG2 = 21
CW_LOG2 = 14
CW_OFF = 0x4_0000
REC_OFF = 0xC_0000
HULL_OFF = 0xD_0000
ROI_OFF = 0xE_0000
TP_OFF = 0x10_0000
RECORD_ALLOCATION = 1536
RECORD_END = 1696

# A budget far above any lossless tile makes the rate unit run its hulls and search
# while every pass is still taken
WIDE_RATE = 0xFFFF

# A write response cannot be poisoned, so the third frame of a write channel repeats SLVERR
READ_KINDS = ('slverr', 'decerr', 'poison')
WRITE_KINDS = ('slverr', 'decerr', 'slverr')


def staging(band, buffer):
    return STAGE_BASE + ((3 * band + buffer) << STAGE_LOG2)


def stride(width):
    return 16 * -(-width // 8)


class Areas:
    """Addresses of one tile slot."""

    def __init__(self, slot_base, slot, psot=0):
        self.base = slot_base + (slot << SLOT_LOG2)
        self.psot = psot

    def coefficients(self, k):
        return self.base + (k << 13), self.base + ((k + 1) << 13) - 1

    def codeword(self, k):
        low = self.base + CW_OFF + (k << CW_LOG2)
        return low, low + (1 << CW_LOG2) - 1

    def record(self, k, first=0, last=2047):
        low = self.base + REC_OFF + (k << 11)
        return low + first, low + last

    def hull(self, k):
        low = self.base + HULL_OFF + (k << 11)
        return low, low + 2047

    def bitmap(self, k):
        low = self.base + ROI_OFF + (k << 9)
        return low, low + 511

    def tilepart(self, first, last):
        return self.base + TP_OFF + first, self.base + TP_OFF + last

    def psot_beat(self):
        return self.tilepart(self.psot, self.psot + 15)


def block_fields(settings, image, k, tile=0):
    """Resolution and subband of block k, from the model's partition."""
    import ij2model
    config = settings.model_config()
    config.zero_blocks = set()
    result = ij2model.encode(image, config)
    block = result.tiles[tile].blocks[k]
    return block.res, block.orient, len(result.tiles[tile].blocks)


def psot_beat(settings):
    """Offset of the beat that holds Psot of a band's first tile-part, behind the main header."""
    from ij2model import codestream
    return (len(codestream.main_header(settings.model_config())) + 6) // 16 * 16


def expect_log(plan, code, low, high, band=-1, tile=-1, res=-1, subband=-1, block=-1):
    plan.add(f'expect_log {code:02x} {low} {high} {band} {tile} {res} {subband} {block}')


WIDTH, HEIGHT = 64, 40
BLOCK = 5

# Zero-pass blocks that the codestream unit lists for a reallocation
REALLOC_LIST = 4

# Budgeted frame of a 256 x 40 tile and a 44 x 40 edge tile
NEXT_TILE_FRAME = (300, 40)
NEXT_TILE_LIMIT = 3_000_000
LIST_QUEUE = 'u_cs.u_recovery.u_rebuild.u_list_fifo'

# A budgeted frame of two 256 x 8 tiles, then a lossless frame of 20 (or 24) tiles, with more slots
# than the park queue covers (17). Tile 1 of the first frame takes slot 1.
MANY_TILES = 20
BACKLOG_TILES = 24
MANY_SLOTS = 32
MANY_SLOTS_TILE = 1
MANY_SLOTS_BLOCK = 4
PARK_ENTRIES_BEFORE = 16
OUTPUT_HOLD = 200_000

# Block 13 (level-1 HL) is cut by the left-half ROI rectangle, so it has a bitmap
ROI_BLOCK = 13

# One-level 256 x 64 tile whose second LL block fails twice; its zbp is not 0
ZBP_FRAME = (256, 64)
ZBP_BLOCK = 1

# A 136 x 6 tile of three levels in eight slots of 512 KB, the areas sized for its 13 blocks
REWRITE_FRAME = (136, 6)
REWRITE_LEVELS = 3
REWRITE_BLOCK = 6
REWRITE_SLOT_LOG2 = 19
REWRITE_OFFSETS = dict(CW_OFF=0x1_A000, REC_OFF=0x4_E000, HULL_OFF=0x5_5000, ROI_OFF=0x5_C000,
                       TP_OFF=0x5_E000, SPARE_OFF=0x6_F000)
REWRITE_LIMIT = 3_000_000

# Codes accepted beside PCRD_MERR after a failed rewrite, None for any; the specification names none yet
REWRITE_OTHER_CODES = None


@dataclass
class Channel:
    """One memory client and direction, the error ranges of a frame and the expected outcome."""
    name: str
    direction: str
    client: int
    area: object
    code: int
    zero_block: bool = False
    zero_rows: object = None
    count: int = 0
    skip: int = 0
    events: tuple = (1, 1)
    extra_codes: tuple = ()
    block_fields: bool = True
    budget: bool = False
    roi: bool = False
    quick: bool = False
    block: int = BLOCK


def one_beat(area):
    return area[0], area[0] + 15


def channels():
    """Every memory client and channel, with the action the recovery table gives it."""
    # A failed staging write loses the whole group of T/32 = 8 lines that its burst touched
    line = 10
    first_group = line // 8 * 8
    return [
        Channel('stage_write', 'write', ID_STAGE_WRITE,
                lambda areas, frame: (staging(0, frame % 3) + line * stride(WIDTH),
                                      staging(0, frame % 3) + (line + 1) * stride(WIDTH) - 1),
                STAGE_WERR, zero_rows=(first_group, first_group + 7), block_fields=False, quick=True),
        Channel('stage_read', 'read', ID_STAGE_READ,
                lambda areas, frame: (staging(0, frame % 3) + line * stride(WIDTH),
                                      staging(0, frame % 3) + (line + 1) * stride(WIDTH) - 1),
                STAGE_RERR, zero_rows=(line, line), events=(1, 8), block_fields=False, quick=True),
        Channel('coef_write', 'write', ID_CSTORE, lambda areas, frame: areas.coefficients(BLOCK),
                COEF_WERR, zero_block=True, quick=True),
        Channel('coef_read', 'read', -1, lambda areas, frame: areas.coefficients(BLOCK),
                COEF_RERR, zero_block=True, quick=True),
        Channel('bitmap_write', 'write', ID_CSTORE, lambda areas, frame: areas.bitmap(ROI_BLOCK),
                COEF_WERR, zero_block=True, roi=True, block=ROI_BLOCK),
        Channel('bitmap_read', 'read', -1, lambda areas, frame: areas.bitmap(ROI_BLOCK),
                COEF_RERR, zero_block=True, roi=True, block=ROI_BLOCK),
        Channel('codeword_write', 'write', -1, lambda areas, frame: areas.codeword(BLOCK),
                CW_WERR, count=1),
        Channel('codeword_write_third', 'write', -1, lambda areas, frame: areas.codeword(BLOCK),
                CW_WERR, zero_block=True, events=(1, 3), extra_codes=(RETRY_LIMIT,)),
        Channel('record_write', 'write', -1,
                lambda areas, frame: areas.record(BLOCK, 0, RECORD_ALLOCATION - 1), CW_WERR, count=1),
        Channel('record_read', 'read', ID_PCRD,
                lambda areas, frame: areas.record(BLOCK, 16, RECORD_ALLOCATION - 1),
                PCRD_MERR, zero_block=True, budget=True, quick=True),
        # The hull burst fails, and so does the header's rewrite as an empty hull, each with detail 3
        Channel('hull_write', 'write', ID_PCRD, lambda areas, frame: areas.hull(BLOCK),
                PCRD_MERR, zero_block=True, events=(2, 2), budget=True),
        Channel('hull_read', 'read', ID_PCRD, lambda areas, frame: areas.hull(BLOCK),
                PCRD_MERR, zero_block=True, budget=True),
        Channel('allocation_write', 'write', ID_PCRD,
                lambda areas, frame: areas.record(BLOCK, RECORD_ALLOCATION, RECORD_END - 1),
                PCRD_MERR, zero_block=True, count=1),
        Channel('t2_record_read', 'read', ID_T2,
                lambda areas, frame: areas.record(BLOCK, RECORD_ALLOCATION, RECORD_ALLOCATION + 15),
                T2_MERR, zero_block=True, quick=True),
        Channel('codeword_read', 'read', ID_CS, lambda areas, frame: one_beat(areas.codeword(BLOCK)),
                CW_RERR, count=1),
        Channel('tilepart_write', 'write', ID_CS, lambda areas, frame: areas.tilepart(0x40, 0x4F),
                TP_WERR, count=1, block_fields=False),
        Channel('psot_write', 'write', ID_CS, lambda areas, frame: areas.psot_beat(),
                TP_WERR, skip=1, count=1, block_fields=False),
        Channel('readback', 'read', ID_CS, lambda areas, frame: areas.tilepart(0x40, 0x4F),
                READBACK_ERR, count=1, block_fields=False, quick=True),
    ]


def plans(top):
    """Plan table entries; top is the run_top module, passed in to avoid a circular import."""

    def start(name, quick, seed):
        plan = top.Plan(name, 'top', quick)
        plan.add(f'seed {seed}')
        plan.add('sink 30')
        plan.program_memory()
        return plan

    def run_out(plan, streams, limit=20000000):
        plan.add(f'wait_sensors {limit}')
        plan.add(f'wait_streams {streams} {limit}')
        plan.add('wait 2000')

    class BandSettings(top.Settings):
        """Settings with the ROI and a layer budget, which the top-level Settings leave at reset."""

        def __init__(self, *args, roi=False, budget=False, zero_rows=None, roi_shift=15, **kwargs):
            super().__init__(*args, **kwargs)
            self.roi = roi
            self.roi_shift = roi_shift
            self.budget = budget
            self.zero_rows = zero_rows

        def __repr__(self):
            return super().__repr__() + f'roi={self.roi}/{self.roi_shift} budget={self.budget} rows={self.zero_rows}'

        def registers(self):
            writes = super().registers()
            if self.roi:
                writes = [(addr, value | ROI_ENABLE) if addr == top.REG['CODING'] else (addr, value)
                          for addr, value in writes]
                writes += [(top.REG['ROI_SHIFT'], self.roi_shift), (ROI_RECT0, 0),
                           (ROI_RECT0 + 4, (self.width // 2) | self.height << 16)]
            if self.budget:
                writes += [(top.REG['LAYER_RATE0'], WIDE_RATE)]
            return writes

        def model_config(self):
            config = super().model_config()
            if self.zero_rows:
                config.zero_rows = [self.zero_rows]
            return config

    def staged(image, rows):
        """The image as the transform reads it after lost staging lines."""
        if rows is None:
            return image
        copy = image.copy()
        copy[rows[0]:rows[1] + 1, :] = MID_SCALE
        return copy

    def plan_channel(work, channel):
        """Three frames, each with one kind of error on the channel, in its own slot or buffer."""
        plan = start(f'axi_{channel.name}', channel.quick, 91)
        plain = BandSettings(WIDTH, HEIGHT, roi=channel.roi, budget=channel.budget)
        plan.program(plain)
        kinds = READ_KINDS if channel.direction == 'read' else WRITE_KINDS
        codes = [channel.code, *channel.extra_codes]
        for frame, kind in enumerate(kinds):
            areas = Areas(top.SLOT_BASE, frame, psot_beat(plain))
            low, high = channel.area(areas, frame)
            plan.add(f'mem_error {channel.direction} {low:08x} {high:08x} {kind} {channel.client} '
                     f'{channel.skip} {channel.count}')
        for frame, kind in enumerate(kinds):
            _, image = top.case_image('texture', WIDTH, HEIGHT, 6 + frame)
            zero = ((0, channel.block),) if channel.zero_block else ()
            settings = BandSettings(WIDTH, HEIGHT, roi=channel.roi, budget=channel.budget,
                                    zero_rows=channel.zero_rows, zero_blocks=zero)
            plan.frame(0, staged(image, channel.zero_rows), top.hex_file(work, image, f'f{frame}'),
                       settings=settings)
        run_out(plan, len(kinds))
        if channel.block_fields:
            res, subband, _ = block_fields(plain, top.case_image('texture', WIDTH, HEIGHT, 6)[1], channel.block)
            fields = (0, 0, res, subband, channel.block)
        elif channel.code == STAGE_WERR:
            fields = (0, 0, 0, 0, 0)
        else:
            fields = (0, 0, -1, -1, -1)
        low, high = channel.events
        expect_log(plan, channel.code, low * len(kinds), high * len(kinds), *fields)
        plan.add(f'expect_mem_errors {len(kinds)}')
        plan.add('expect_codes ' + ' '.join(f'{code:02x}' for code in codes))
        plan.add('end')
        return plan

    def plan_abort(work):
        """Band 0 stops at line 20 and is aborted while bands 1 to 3 run three frames each."""
        plan = start('abort_one_band', True, 93)
        settings = top.Settings(WIDTH, HEIGHT, bands=0xF)
        plan.program(settings)
        stop = HEIGHT // 2

        # Send only the first lines of band 0; the rest of its frame comes from the abort
        _, image = top.case_image('texture', WIDTH, HEIGHT, 1)
        cut = top.hex_file(work, image[:stop], 'b0cut')
        plan.add(f'frame 0 {cut} {WIDTH} {stop} 0')
        ended = image.copy()
        ended[stop:, :] = MID_SCALE
        plan.expected.append(top.Expected(0, ended, settings))

        # Space the other bands' frames so that none waits for a bank in a clean run
        for band in range(1, 4):
            for frame in range(3):
                _, other = top.case_image(('scene', 'noise', 'gradient')[band - 1], WIDTH, HEIGHT, band + 3 * frame)
                plan.frame(band, other, top.hex_file(work, other, f'b{band}f{frame}'),
                           gap=(200 * band if frame == 0 else 40000), settings=settings)
        plan.add('wait 8000')
        plan.add(f'write {top.REG["CTRL"]:03x} {CTRL_ENABLE | 1 << 4:08x}')
        run_out(plan, 10, 40000000)
        expect_log(plan, BAND_ABORT, 1, 1, 0, 0, 0, 0, 0)
        plan.add('expect_codes 06')
        for band in range(1, 4):
            plan.add(f'expect_stalls {band} {3 * WIDTH * HEIGHT // 100}')
        plan.add(f'expect_no_irq {IRQ_SOF_HELD}')
        plan.add(f'read {top.REG["FRAME_COUNT"]:03x} 00000003')
        plan.add('end')
        return plan

    def plan_odd_widths(work):
        """Odd tile widths whose deepest subbands are one sample wide, and a 3 x 5 frame."""
        plan = start('corner_odd_widths', True, 95)
        for index, (width, height) in enumerate(((17, 13), (31, 7), (3, 5))):
            settings = top.Settings(width, height)
            plan.program(settings)
            _, image = top.case_image('noise', width, height, 20 + index)
            plan.frame(0, image, top.hex_file(work, image, f'f{index}'), settings=settings)
            plan.add('wait_commit')
        plan.add('wait_sensors 20000000')
        plan.add('wait_streams 3 20000000')
        plan.add('expect_no_events')
        plan.add('end')
        return plan

    def plan_zero_blocks(work):
        """All-zero blocks beside coded ones, then an all-zero frame."""
        plan = start('corner_zero_blocks', False, 97)
        settings = top.Settings(128, 64, levels=2)
        plan.program(settings)
        _, image = top.case_image('texture', 128, 64, 9)
        half = image.copy()
        half[:, :64] = 0
        plan.frame(0, half, top.hex_file(work, half, 'half'), settings=settings)
        _, zero = top.case_image('zero', 128, 64)
        plan.frame(0, zero, top.hex_file(work, zero, 'zero'), settings=settings)
        plan.add('wait_sensors 20000000')
        plan.add('wait_streams 2 20000000')
        plan.add('expect_no_events')
        plan.add('end')
        return plan

    def plan_roi_top(work):
        """ROI shift 16, the largest that keeps Mb plus the shift within 31, so HH blocks code in
        31 planes."""
        plan = start('corner_roi_top_plane', True, 99)
        settings = BandSettings(WIDTH, HEIGHT, roi=True, roi_shift=16)
        plan.program(settings)
        _, image = top.case_image('noise', WIDTH, HEIGHT, 11)
        plan.frame(0, image, top.hex_file(work, image, 'roi'), settings=settings)
        plan.add('wait_sensors 20000000')
        plan.add('wait_streams 1 20000000')
        plan.add('expect_no_events')
        plan.add('end')
        return plan

    def plan_mq_upset(work):
        """One copy of the MQ interval register of every engine flipped while it codes."""
        plan = start('corner_mq_interval_upset', False, 101)
        settings = top.Settings(128, 128)
        plan.program(settings)
        _, image = top.case_image('noise', 128, 128, 12)
        plan.frame(0, image, top.hex_file(work, image, 'mq'), settings=settings)
        plan.add('wait_sensors 20000000')
        plan.add('wait 3000')
        plan.add('list_targets')
        for _ in range(3):
            for engine in range(8):
                plan.add(f'upset_at g_eng[{engine}].u_engine.u_mq.u_a_vote')
                plan.add('wait 300')
        plan.add('wait_streams 1 20000000')
        plan.add('expect_cor 24')
        plan.add('expect_no_events')
        plan.add('end')
        return plan

    def plan_fenced_last_read(work):
        """Engines 6 and 7 are fenced by two uncorrectable block-memory words each, then the last
        coefficient row of the last block of the next frame is lost. The first frame has two
        tiles, so that both engines still get jobs after the first is fenced."""
        plan = start('corner_axi_error_two_fenced', False, 103)
        wide = top.Settings(512, 256)
        plan.program(wide)
        _, first = top.case_image('texture', 512, 256, 13)
        plan.frame(0, first, top.hex_file(work, first, 'first'), settings=wide)
        plan.add('wait_sensors 20000000')
        memory = 'u_engine.u_t1cm.g_bank[0].g_row[0].u_blk_ram.u_ram.g_macro.g_row[0].g_col[0]'
        faults = 0
        for engine in (6, 7):
            for _ in range(2):
                plan.add(f'upset_at g_eng[{engine}].{memory} 2 400000')
                faults += 1
                plan.add(f'wait_event {BLKMEM_UNC:02x} {faults} 400000')
        run_out(plan, 1)
        plan.add(f'read {REG_FENCE:03x} 000000c0')
        expect_log(plan, BLKMEM_UNC, 4, 4, 0)
        expect_log(plan, FENCE, 2, 2, 0)
        plan.add('clear_events')

        # Lose the last coefficient row of the second frame's last block, in whichever slot the
        # tile takes; the first frame has read all of its coefficients by now
        settings = top.Settings(256, 256)
        plan.program(settings)
        _, second = top.case_image('texture', 256, 256, 14)
        last = block_fields(settings, second, 0)[2] - 1
        res, subband, _ = block_fields(settings, second, last)
        for slot in range(8):
            low = Areas(top.SLOT_BASE, slot).coefficients(last)[0] + 63 * 128
            plan.add(f'mem_error read {low:08x} {low + 127:08x} slverr')
        lost = top.Settings(256, 256, zero_blocks=((0, last),))
        plan.frame(0, second, top.hex_file(work, second, 'second'), settings=lost)
        plan.add('wait_commit')
        run_out(plan, 2)
        expect_log(plan, COEF_RERR, 1, 1, 0, 0, res, subband, last)
        plan.add('expect_mem_errors 1')
        plan.add('expect_codes 13')
        plan.add(f'read {REG_FENCE:03x} 000000c0')
        plan.add('end')
        plan.max_cycles = 40_000_000
        return plan

    def plan_second_failure(work):
        """Every codeword read of block 5 fails: after the re-encode fails too, the block gets zero
        passes and the tile is reallocated."""
        plan = start('reencode_second_failure', True, 105)
        settings = top.Settings(WIDTH, HEIGHT)
        plan.program(settings)
        _, image = top.case_image('texture', WIDTH, HEIGHT, 15)
        low, high = Areas(top.SLOT_BASE, 0).codeword(BLOCK)
        plan.add(f'mem_error read {low:08x} {high:08x} slverr {ID_CS}')
        lost = top.Settings(WIDTH, HEIGHT, zero_blocks=((0, BLOCK),))
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
        res, subband, _ = block_fields(settings, image, BLOCK)
        run_out(plan, 1)
        expect_log(plan, CW_RERR, 1, 2, 0, 0, res, subband, BLOCK)
        expect_log(plan, REENCODE_FAIL, 1, 1, 0, 0, res, subband, BLOCK)
        plan.add(f'expect_codes {CW_RERR:02x} {REENCODE_FAIL:02x}')
        plan.add('end')
        return plan

    def failed_block_events(settings, image, failures):
        """Check that every failing block, given as (tile, block), is named by two CW_RERR and one
        REENCODE_FAIL with its own tile, resolution and subband, and by no other event of those
        codes."""
        wanted = []
        for tile, block in failures:
            res, subband, _ = block_fields(settings, image, block, tile)
            wanted += [(CW_RERR, tile, res, subband, block)] * 2 + [(REENCODE_FAIL, tile, res, subband, block)]

        def check(work, text):
            seen = [(int(code, 16), int(tile), int(res), int(subband), int(block))
                    for code, tile, res, subband, block in EVENT_FIELDS.findall(text)
                    if int(code, 16) in (CW_RERR, REENCODE_FAIL)]
            if sorted(seen) != sorted(wanted):
                return [f'events (code, tile, res, sb, block) {sorted(seen)}, expected {sorted(wanted)}']
            return []
        return check

    def layer_budget_check(plan):
        """Every layer of every received tile-part within its budget, read from the packets."""
        from plans_coding import budget_problems

        def check(work, text):
            problems = []
            for index, item in enumerate(plan.expected):
                path = work / f'cs_b{item.band}_{index}.j2c'
                if not path.exists():
                    continue
                found = budget_problems(path.read_bytes(), item.image, item.settings)
                problems += [f'band {item.band} frame {index}: {p}' for p in found]
                if not found:
                    top.log(f'  band {item.band} frame {index}: every layer within its budget')
            return problems
        return check

    def plan_second_failure_budgeted(work, name, seed, blocks, quick=True):
        """As reencode_second_failure, on 9/7 with two layers whose budgets bind: the tile is
        allocated again without the failing blocks, so the model's allocation without them is
        expected. With two blocks the first new allocation still holds the second block and must
        be dropped. Past the four blocks that the codestream unit lists, the tile is coded again
        from its first allocation with the failing blocks emptied."""
        from plans_rate import rated_settings
        plan = start(name, quick, seed)
        options = dict(wavelet='97', layers=2, rates=(160, 480))
        settings = rated_settings(WIDTH, HEIGHT, **options)
        plan.program(settings)
        _, image = top.case_image('texture', WIDTH, HEIGHT, 15)
        for block in blocks:
            low, high = Areas(top.SLOT_BASE, 0).codeword(block)
            plan.add(f'mem_error read {low:08x} {high:08x} slverr {ID_CS}')
        overflow = len(blocks) > REALLOC_LIST
        lost = rated_settings(WIDTH, HEIGHT, zero_blocks=tuple((0, block) for block in blocks),
                              kept_tiles=(0,) if overflow else (), **options)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
        run_out(plan, 1)
        expect_log(plan, CW_RERR, 2 * len(blocks), 2 * len(blocks), 0, 0)
        expect_log(plan, REENCODE_FAIL, len(blocks), len(blocks), 0, 0)
        if overflow:
            expect_log(plan, REALLOC_SKIP, 1, 1, 0, 0, 0, 0, 0)
            plan.add(f'expect_codes {CW_RERR:02x} {REENCODE_FAIL:02x} {REALLOC_SKIP:02x}')
        else:
            plan.add(f'expect_codes {CW_RERR:02x} {REENCODE_FAIL:02x}')
        plan.add('end')
        plan.checks.append(('block_events', failed_block_events(settings, image, [(0, block) for block in blocks])))
        plan.checks.append(('layer_budget', layer_budget_check(plan)))
        if overflow:
            plan.checks.append(('realloc_skip', skipped_reallocation))
        return plan

    def skipped_reallocation(work, text):
        """No reallocation request, and REALLOC_SKIP with detail bit 0 after every REENCODE_FAIL."""
        problems = []
        if PARKED.search(text):
            problems.append('a reallocation was requested for a tile past the four listed blocks')
        events = EVENT_DETAIL.findall(text)
        codes = [int(code, 16) for code, _, _, _ in events]
        skips = [index for index, code in enumerate(codes) if code == REALLOC_SKIP]
        fails = [index for index, code in enumerate(codes) if code == REENCODE_FAIL]
        if len(skips) != 1:
            return problems + [f'{len(skips)} REALLOC_SKIP events, expected 1']
        if fails and skips[0] < max(fails):
            problems.append('REALLOC_SKIP came before the last REENCODE_FAIL')
        if int(events[skips[0]][3]) != 1:
            problems.append(f'REALLOC_SKIP detail {events[skips[0]][3]}, expected 1 (more than four blocks)')
        return problems

    def plan_realloc_next_tile(work, name, seed, first, later, damaged=False):
        """Tile 0 of a budgeted two-tile frame loses blocks to a second failure and is emitted
        from its first allocation, because its zero-pass list overflows or, with damaged, the one
        entry is broken. Tile 1 then loses blocks of its own, so its list must hold exactly those
        and it must be allocated again without them."""
        from plans_rate import rated_settings
        plan = start(name, True, seed)
        width, height = NEXT_TILE_FRAME
        options = dict(wavelet='97', layers=2, rates=(160, 480))
        settings = rated_settings(width, height, **options)
        plan.program(settings)
        _, image = top.case_image('texture', width, height, 15)

        # Fail every codeword read of the listed blocks, each tile in its own slot
        failures = [(0, block) for block in first] + [(1, block) for block in later]
        for tile, block in failures:
            low, high = Areas(top.SLOT_BASE, tile).codeword(block)
            plan.add(f'mem_error read {low:08x} {high:08x} slverr {ID_CS}')
        lost = rated_settings(width, height, zero_blocks=tuple(failures), kept_tiles=(0,), **options)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)

        # Break tile 0's entry as it is written, the first write the list queue takes
        if damaged:
            plan.add(f'upset_at {LIST_QUEUE} 2 {NEXT_TILE_LIMIT}')
        run_out(plan, 1, NEXT_TILE_LIMIT)
        plan.max_cycles = 2 * NEXT_TILE_LIMIT

        expect_log(plan, CW_RERR, 2 * len(failures), 2 * len(failures), 0)
        expect_log(plan, REENCODE_FAIL, len(failures), len(failures), 0)
        expect_log(plan, REALLOC_SKIP, 1, 1, 0, 0, 0, 0, 0)
        plan.add(f'expect_mem_errors {2 * len(failures)}')
        plan.add(f'expect_codes {CW_RERR:02x} {REENCODE_FAIL:02x} {REALLOC_SKIP:02x}')
        if damaged:
            plan.add(f'expect_faults {REALLOC_SKIP:02x}')
        plan.add('end')
        plan.checks.append(('block_events', failed_block_events(settings, image, failures)))
        plan.checks.append(('layer_budget', layer_budget_check(plan)))
        plan.checks.append(('realloc_next_tile', next_tile_reallocated(2 if damaged else 1, len(later))))
        return plan

    def next_tile_reallocated(detail, requests):
        """One REALLOC_SKIP, for tile 0 with the given detail and after tile 0's last REENCODE_FAIL,
        and one reallocation, of tile 1 in slot 1 with one request for each of its own blocks."""
        def check(work, text):
            problems = []
            if 'watchdog' in text:
                problems.append('the run ended at the watchdog')
            events = [(int(code, 16), int(tile), int(value)) for code, _, tile, value in EVENT_DETAIL.findall(text)]
            skips = [(index, tile, value) for index, (code, tile, value) in enumerate(events)
                     if code == REALLOC_SKIP]
            fails = [index for index, (code, tile, _) in enumerate(events) if code == REENCODE_FAIL and tile == 0]
            if [(tile, value) for _, tile, value in skips] != [(0, detail)]:
                problems.append(f'REALLOC_SKIP as (tile, detail) {[(t, v) for _, t, v in skips]}, '
                                f'expected [(0, {detail})]')
            elif fails and skips[0][0] < max(fails):
                problems.append('REALLOC_SKIP came before the last REENCODE_FAIL of tile 0')
            found = [tuple(int(value) for value in match) for match in PARKED.findall(text)]
            for slot, count, others in found:
                top.log(f'  slot {slot}: {count} requests, {others} emit messages of other tiles parked')
            if [(slot, count) for slot, count, _ in found] != [(1, requests)]:
                problems.append(f'reallocations as (slot, requests) {[(s, c) for s, c, _ in found]}, '
                                f'expected [(1, {requests})]')
            return problems
        return check

    def plan_realloc_many_slots(work, name, tiles):
        """Block 4 of tile 1 of a budgeted two-tile frame fails twice while the output holds tile 0,
        and the tiles of a lossless frame queue up in rate control behind tile 1, so their emit
        messages are parked while tile 1 is allocated again."""
        from plans_coding import memory_writes
        from plans_rate import rated_settings
        plan = top.Plan(name, 'top', False)
        plan.add('seed 115')
        plan.add('sink 100')
        width, height = tiles * 256, 8
        writes = memory_writes(256, width, slots=MANY_SLOTS)
        assert dict(writes)[0x06C] >> 8 & 0x1F == SLOT_LOG2
        for addr, value in writes:
            plan.add(f'write {addr:03x} {value:08x}')

        # Budgeted frame of two tiles, block 4 of tile 1 failing
        options = dict(wavelet='97', layers=2, rates=(160, 480))
        settings = rated_settings(512, height, **options)
        plan.program(settings)
        _, image = top.case_image('texture', 512, height, 18)
        low, high = Areas(top.SLOT_BASE, MANY_SLOTS_TILE).codeword(MANY_SLOTS_BLOCK)
        plan.add(f'mem_error read {low:08x} {high:08x} slverr {ID_CS}')
        lost = rated_settings(512, height, zero_blocks=((MANY_SLOTS_TILE, MANY_SLOTS_BLOCK),), **options)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
        plan.add('wait_commit')

        # Lossless frame of many tiles, which take no hull jobs in rate control
        following = rated_settings(width, height)
        plan.program(following)
        _, second = top.case_image('texture', width, height, 19)
        plan.frame(0, second, top.hex_file(work, second, 'f1'), settings=following)
        plan.add('wait_commit')

        # Release the output once the lossless tiles have retired behind tile 1
        plan.add('wait_sensors 4000000')
        plan.add(f'wait {OUTPUT_HOLD}')
        plan.add('sink 30')

        # Bound the wait well below the default, because a stalled park queue hangs the block
        run_out(plan, 2, 1_500_000)
        plan.max_cycles = 2_000_000
        expect_log(plan, CW_RERR, 2, 2, 0, MANY_SLOTS_TILE)
        expect_log(plan, REENCODE_FAIL, 1, 1, 0, MANY_SLOTS_TILE)
        plan.add(f'expect_codes {CW_RERR:02x} {REENCODE_FAIL:02x}')
        plan.add('end')
        failed = ((MANY_SLOTS_TILE, MANY_SLOTS_BLOCK),)
        plan.checks.append(('block_events', failed_block_events(settings, image, failed)))
        plan.checks.append(('layer_budget', layer_budget_check(plan)))

        def parked(work, text):
            found = PARKED.findall(text)
            if len(found) != 1:
                return [f'{len(found)} reallocations seen by the probe, expected 1']
            slot, requests, others = (int(value) for value in found[0])
            top.log(f'  slot {slot}: {requests} requests, {others} emit messages of other tiles parked')
            if slot != MANY_SLOTS_TILE or requests != 1:
                return [f'reallocation of slot {slot} with {requests} requests, '
                        f'expected slot {MANY_SLOTS_TILE} and 1']
            if others <= PARK_ENTRIES_BEFORE:
                return [f'only {others} emit messages parked, so the case of more than '
                        f'{PARK_ENTRIES_BEFORE} was not reached']
            return []
        plan.checks.append(('parked', parked))
        return plan

    def allocation_words(settings, image, block, address):
        """Expect the model's allocation word and layer 0 beat of a block sent with zero passes."""
        import struct
        from ij2model import dump
        import ij2model
        config = settings.model_config()
        config.zero_blocks = set()
        coded = ij2model.encode(image, config).tiles[0].blocks[block]
        record = dump.block_record(coded, [0] * settings.layers, True)
        words = []
        for offset in (RECORD_ALLOCATION, RECORD_ALLOCATION + 16, RECORD_ALLOCATION + 20, RECORD_ALLOCATION + 24):
            words.append(f'expect_mem {address + offset:08x} {struct.unpack_from("<I", record, offset)[0]:08x}')
        return words

    def plan_zero_pass_zbp(work):
        """The codeword read of block 1 fails on the first beat of its piece, and again after its
        re-encode, so the block is sent with zero passes. Its allocation word must keep the block's
        own zbp, which the zero bit-plane tree of the LL band codes."""
        plan = start('reencode_fail_zbp', True, 119)
        width, height = ZBP_FRAME
        settings = top.Settings(width, height, levels=1)
        plan.program(settings)
        _, image = top.case_image('texture', width, height, 21)
        areas = Areas(top.SLOT_BASE, 0)
        low, high = one_beat(areas.codeword(ZBP_BLOCK))
        plan.add(f'mem_error read {low:08x} {high:08x} slverr {ID_CS} 0 2')
        lost = top.Settings(width, height, levels=1, zero_blocks=((0, ZBP_BLOCK),))
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
        run_out(plan, 1)
        res, subband, _ = block_fields(settings, image, ZBP_BLOCK)
        expect_log(plan, CW_RERR, 2, 2, 0, 0, res, subband, ZBP_BLOCK)
        expect_log(plan, REENCODE_FAIL, 1, 1, 0, 0, res, subband, ZBP_BLOCK)
        plan.add('expect_mem_errors 2')
        plan.add(f'expect_codes {CW_RERR:02x} {REENCODE_FAIL:02x}')
        for line in allocation_words(settings, image, ZBP_BLOCK, areas.record(ZBP_BLOCK)[0]):
            plan.add(line)
        plan.add('end')
        plan.checks.append(('block_events', failed_block_events(settings, image, ((0, ZBP_BLOCK),))))
        return plan

    def rewrite_events(settings, image):
        """One PCRD_MERR of detail 0 and one of detail 1, both for the failing block, detail 0 with
        its resolution and subband."""
        res, subband, _ = block_fields(settings, image, REWRITE_BLOCK)

        def check(work, text):
            events = [tuple(int(value) for value in match[1:]) for match in PCRD_EVENT.findall(text)
                      if int(match[0], 16) == PCRD_MERR]
            found = sorted((detail, tile, block) for tile, _, _, block, detail in events)
            wanted = [(0, 0, REWRITE_BLOCK), (1, 0, REWRITE_BLOCK)]
            problems = []
            if found != wanted:
                problems.append(f'PCRD_MERR as (detail, tile, block) {found}, expected {wanted}')
            for tile, event_res, event_subband, block, detail in events:
                if detail == 0 and (event_res, event_subband) != (res, subband):
                    problems.append(f'PCRD_MERR detail 0 names res {event_res} sb {event_subband}, '
                                    f'the model res {res} sb {subband}')
            return problems
        return check

    def plan_failed_rewrite(work):
        """Rate control's record write of block 6 fails, and so does its zero-pass rewrite. The
        memory leaves random bytes where both writes failed. The block must be taken with zero
        passes as after one failure, and every burst must stay inside the areas of slot 0."""
        plan = top.Plan('record_rewrite_fail', 'top', True)
        plan.add('seed 121')
        plan.add('sink 30')
        memory = dict(top.memory_map())
        memory[top.REG['SLOT_CFG']] = 8 | REWRITE_SLOT_LOG2 << 8 | CW_LOG2 << 16
        for name, offset in REWRITE_OFFSETS.items():
            memory[top.REG[name]] = offset
        for addr, value in memory.items():
            plan.add(f'write {addr:03x} {value:08x}')
        width, height = REWRITE_FRAME
        settings = top.Settings(width, height, levels=REWRITE_LEVELS)
        plan.program(settings)
        _, image = top.case_image('texture', width, height, 22)

        # Fail the record run of the block and its rewrite, ten beats from the allocation word
        record = top.SLOT_BASE + REWRITE_OFFSETS['REC_OFF'] + (REWRITE_BLOCK << 11)
        plan.add('mem_scribble 123')
        plan.add('mem_bound 0 0')
        plan.add(f'mem_error write {record + RECORD_ALLOCATION:08x} {record + RECORD_END - 1:08x} slverr '
                 f'{ID_PCRD} 0 2')
        lost = top.Settings(width, height, levels=REWRITE_LEVELS, zero_blocks=((0, REWRITE_BLOCK),))
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
        run_out(plan, 1, REWRITE_LIMIT)
        plan.max_cycles = 2 * REWRITE_LIMIT
        plan.add('expect_mem_errors 2')
        if REWRITE_OTHER_CODES is not None:
            plan.add('expect_codes ' + ' '.join(f'{code:02x}' for code in (PCRD_MERR, *REWRITE_OTHER_CODES)))
        plan.add('end')
        plan.checks.append(('rewrite_events', rewrite_events(settings, image)))
        return plan

    def plan_rebuild(work, name, direction, area, skip, code):
        """A tile-part burst fails twice, so the tile-part is rebuilt in the spare area, and the
        next frame still finds a free slot."""
        plan = start(name, False, 107)
        settings = top.Settings(128, 64)
        plan.program(settings)
        low, high = area(Areas(top.SLOT_BASE, 0, psot_beat(settings)))
        plan.add(f'mem_error {direction} {low:08x} {high:08x} slverr {ID_CS} {skip} 2')
        for frame in range(2):
            _, image = top.case_image('noise', 128, 64, 30 + frame)
            plan.frame(0, image, top.hex_file(work, image, f'f{frame}'), settings=settings)
        run_out(plan, 2)
        expect_log(plan, code, 2, 2, 0, 0)
        expect_log(plan, REBUILD, 1, 1, 0, 0)
        plan.add('expect_mem_errors 2')
        plan.add(f'expect_codes {code:02x} {REBUILD:02x}')
        plan.add('end')
        return plan

    def plan_review_rebuild(work):
        """5,000 bytes of a tile-part, block 3 among them, have left when the next read-back burst
        fails twice, and block 3's codeword can no longer be read for the rebuild."""
        plan = start('rebuild_review_case', True, 109)
        settings = top.Settings(128, 64)
        plan.program(settings)
        areas = Areas(top.SLOT_BASE, 0)
        sent = 5008
        low, high = areas.tilepart(sent, sent + 15)
        plan.add(f'mem_error read {low:08x} {high:08x} slverr {ID_CS} 0 2')

        # Let the first copy of block 3 through, and fail every later read of it
        low, _ = areas.codeword(3)
        plan.add(f'mem_error read {low:08x} {low + 15:08x} slverr {ID_CS} 1 0')
        for frame in range(2):
            _, image = top.case_image('noise', 128, 64, 40 + frame)
            plan.frame(0, image, top.hex_file(work, image, f'f{frame}'), settings=settings)
        run_out(plan, 2)
        expect_log(plan, READBACK_ERR, 2, 2, 0, 0)
        expect_log(plan, REBUILD, 1, 1, 0, 0)
        plan.add('expect_mem_errors 3')
        plan.add(f'expect_codes {READBACK_ERR:02x} {REBUILD:02x} {CW_RERR:02x} {REENCODE_FAIL:02x}')
        plan.add('end')
        return plan

    def plan_each_target(work):
        """One upset in every SECDED RAM and every voted register the injector has registered."""
        plan = start('upsets_each_target', False, 111)
        settings = top.Settings(256, 256)
        plan.program(settings)
        _, image = top.case_image('texture', 256, 256, 16)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=settings)
        plan.add('list_targets')
        plan.add('wait 20000')
        plan.add('upset_each vote u_dut 1 20')
        plan.add('upset_each ram u_dut 1 0')
        plan.add('wait_sensors 40000000')
        plan.add('wait_streams 1 40000000')
        plan.add('expect_cor 1')
        plan.add('expect_no_events')
        plan.add('end')
        plan.max_cycles = 40_000_000
        return plan

    def plan_engine_uncorrectable(work):
        """Two bits flipped in one word of the first macro of every SECDED RAM of engine 0: each
        word read back is an engine fault, the job is retried elsewhere and the output does not
        change. A one-job fencing window keeps engine 0 in use."""
        plan = start('upsets_engine_uncorrectable', False, 113)
        plan.add(f'write {REG_FENCE_WIN:03x} 00000001')
        settings = top.Settings(256, 256)
        plan.program(settings)
        _, image = top.case_image('texture', 256, 256, 17)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=settings)
        plan.add('wait_sensors 40000000')
        plan.add('wait 40000')
        plan.add('upset_each ram g_eng[0]*g_macro.g_row[0].g_col[0] 2 0 100000')
        run_out(plan, 1, 40000000)
        expect_log(plan, BLKMEM_UNC, 0, 64, 0, 0)
        expect_log(plan, STATE_UNC, 0, 64, 0, 0)
        plan.add(f'expect_faults {BLKMEM_UNC:02x} {STATE_UNC:02x} {REC_UNC:02x}')
        plan.add(f'expect_codes {BLKMEM_UNC:02x} {STATE_UNC:02x} {REC_UNC:02x} {FENCE:02x}')
        plan.add('end')
        plan.max_cycles = 40_000_000
        return plan

    entries = [('abort_one_band', 'top', True, plan_abort),
               ('corner_odd_widths', 'top', True, plan_odd_widths),
               ('corner_zero_blocks', 'top', False, plan_zero_blocks),
               ('corner_roi_top_plane', 'top', True, plan_roi_top),
               ('corner_mq_interval_upset', 'top', False, plan_mq_upset),
               ('corner_axi_error_two_fenced', 'top', False, plan_fenced_last_read),
               ('reencode_second_failure', 'top', True, plan_second_failure),
               ('reencode_budgeted', 'top', True,
                lambda work: plan_second_failure_budgeted(work, 'reencode_budgeted',
                                                          106, (BLOCK,))),
               ('reencode_budgeted_two', 'top', False,
                lambda work: plan_second_failure_budgeted(work, 'reencode_budgeted_two',
                                                          108, (0, BLOCK), quick=False)),
               ('realloc_five_blocks', 'top', True,
                lambda work: plan_second_failure_budgeted(work, 'realloc_five_blocks',
                                                          110, (0, 1, 4, BLOCK, 7))),
               ('realloc_overflow_next_tile', 'top', True,
                lambda work: plan_realloc_next_tile(work, 'realloc_overflow_next_tile', 116,
                                                    (0, 1, 4, BLOCK, 7), (3, 8))),
               ('realloc_damaged_next_tile', 'top', True,
                lambda work: plan_realloc_next_tile(work, 'realloc_damaged_next_tile', 117,
                                                    (BLOCK,), (8,), damaged=True)),
               ('realloc_many_slots', 'top', False,
                lambda work: plan_realloc_many_slots(work, 'realloc_many_slots', MANY_TILES)),
               ('realloc_deep_backlog', 'top', False,
                lambda work: plan_realloc_many_slots(work, 'realloc_deep_backlog', BACKLOG_TILES)),
               ('rebuild_tilepart_write', 'top', False,
                lambda work: plan_rebuild(work, 'rebuild_tilepart_write', 'write',
                                          lambda areas: areas.tilepart(0x100, 0x10F), 0, TP_WERR)),
               ('rebuild_psot_write', 'top', False,
                lambda work: plan_rebuild(work, 'rebuild_psot_write', 'write', Areas.psot_beat, 1, TP_WERR)),
               ('rebuild_readback', 'top', False,
                lambda work: plan_rebuild(work, 'rebuild_readback', 'read',
                                          lambda areas: areas.tilepart(0x1000, 0x100F), 0, READBACK_ERR)),
               ('rebuild_review_case', 'top', True, plan_review_rebuild),
               ('reencode_fail_zbp', 'top', True, plan_zero_pass_zbp),
               ('record_rewrite_fail', 'top', True, plan_failed_rewrite),
               ('upsets_each_target', 'top', False, plan_each_target),
               ('upsets_engine_uncorrectable', 'top', False, plan_engine_uncorrectable)]
    for channel in channels():
        entries.append((f'axi_{channel.name}', 'top', channel.quick,
                        lambda work, channel=channel: plan_channel(work, channel)))
    return entries
