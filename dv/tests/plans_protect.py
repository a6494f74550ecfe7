# Protection plans of the top level

import copy
import re
from dataclasses import dataclass

import plans_rate
import plans_recovery

# COR_COUNT sources
COR_FRONT = 0
COR_ENGINE = 1
COR_BACK = 3
COR_VOTE = 5

# Event codes
PIX_UNC = 0x07
SEG_UNC = 0x0D
REC_UNC = 0x19
ROB_UNC = 0x1A
PCRD_MERR = 0x1C
T2_MERR = 0x20
T2_UNC = 0x22
CRC_MISMATCH = 0x24
CW_RERR = 0x25
REENCODE_FAIL = 0x28
TP_WERR = 0x26
REBUILD = 0x29
CS_CRC_UNC = 0x2A
REPLAY_UNC = 0x2B
CS_VOTE_UNC = 0x2C
REALLOC_SKIP = 0x2D
CST_VOTE = 0x0E
QUEUE_UNC = 0x31
VOTE_UNC = 0x30
IRQ_VOTE_UNC = 4

ID_CS = 13
TP_OFF = 0x10_0000
CW_OFF = 0x4_0000
CW_LOG2 = 14
WIDTH, HEIGHT = 64, 40
WIDE_RATE = 0xFFFF
STYLE_TERMALL = 0x04
LAYER_RATES = (256, 768, 0)
RAM_WAIT = 400_000
RUN_LIMIT = 3_000_000

EVENT_LINE = re.compile(r'host: event ([0-9a-f]{2}) band (\d+) tile (\d+) res (\d+) sb (\d+) block (\d+) '
                        r'engine (\d+) bank (\d+) detail (\d+)')


@dataclass
class Store:
    """A SECDED store, the counter its corrections go to, and what a double flip must give."""
    name: str
    target: str
    source: int
    code: int
    outcome: str
    frame: str = 'plain'
    detail: int = -1
    block_fields: bool = True
    codes: tuple = ()
    quick: bool = False
    double: bool = True


STORES = [
    Store('rob', 'u_disp.u_rob.u_ram', COR_ENGINE, ROB_UNC, 'zero'),
    Store('pass_record', 'g_eng[0].u_engine.u_mq.u_rec.u_rec_ram', COR_ENGINE, REC_UNC, 'same'),
    Store('segment', 'u_cstore.u_seg_ram', COR_FRONT, SEG_UNC, 'zero', quick=True),
    Store('hull_stack', 'u_pcrd.u_hull.u_stack', COR_BACK, PCRD_MERR, 'zero', frame='budget', detail=6),
    Store('block_summary', 'u_pcrd.*u_block_ram', COR_BACK, PCRD_MERR, 'zero', frame='budget',
          detail=7),
    Store('pcrd_records', 'u_pcrd.u_hull.u_rd.u_pass_fifo.store_q', COR_BACK, PCRD_MERR, 'zero',
          frame='budget', detail=8),
    Store('pass_length', 'u_t2.u_seg.u_seg_ram', COR_BACK, T2_UNC, 'closed', frame='termall', detail=2,
          block_fields=False),
    # The star lets the target hold whether ij2_cs keeps this RAM at its top or in a submodule
    Store('prefix_crc', 'u_cs.*u_crc_ram', COR_BACK, CS_CRC_UNC, 'same', frame='layers'),
    Store('replay', 'u_cs.u_writer.u_replay_ram', COR_BACK, REPLAY_UNC, 'same', frame='burst_error',
          block_fields=False, codes=(TP_WERR, REBUILD)),
    # The first token word written is the tile's TILE_START, which is built again
    Store('t2_token_queue', 'u_t2.u_packet.u_header.u_items.u_tok_fifo', COR_BACK, T2_UNC, 'same', detail=5,
          block_fields=False),
    Store('t2_item_queue', 'u_t2.u_packet.u_header.u_hdr.u_item_fifo', COR_BACK, T2_UNC, 'closed', detail=3,
          block_fields=False),
    Store('cs_write_queue', 'u_cs.u_writer.u_write_fifo', COR_BACK, REPLAY_UNC, 'same', detail=1,
          block_fields=False, codes=(REBUILD,)),
    # A slot word that cannot be corrected finishes its job with zero passes, logged at retirement
    Store('disp_slot_word', 'u_disp.u_slots.code_q', COR_ENGINE, ROB_UNC, 'zero', detail=8),
    # The W slices hold a beat for a cycle or two, so only a single flip is in their upset model
    Store('pix_w_slice', 'u_pix.u_wr.u_w_slice.main_code_q', COR_FRONT, PIX_UNC, 'same', double=False),
    Store('mem_w_slice', 'u_mem.u_wr.u_w_slice.main_code_q', COR_VOTE, 0, 'same', double=False),
    # The first word read is a codeword beat, which then counts as a read error of its block
    Store('cs_read_queue', 'u_cs.u_back.u_reader.u_read_fifo.store_q', COR_BACK, CW_RERR, 'same'),
    # Coded queue heads, flipped while they hold a word; an engine retries the job of a lost word
    Store('engine_coef_head', 'g_eng[0].u_engine.u_t1cm.u_fetch.u_quad_fifo.g_head', COR_ENGINE,
          QUEUE_UNC, 'same', quick=True),
    Store('engine_edge_head', 'g_eng[0].u_engine.u_t1cm.u_fetch.u_edge_fifo.g_head', COR_ENGINE,
          QUEUE_UNC, 'same'),
    Store('engine_item_head', 'g_eng[0].u_engine.u_mq.u_item_fifo.g_head', COR_ENGINE, QUEUE_UNC,
          'same'),
    # A lost completion spoils the rest of its tile, so its double flip has a plan of its own
    Store('cstore_done_head', 'u_cstore.u_wr.u_done_fifo.g_head', COR_FRONT, CST_VOTE, 'zero',
          double=False),
    # The first token held is the tile's TILE_START, which is built again
    Store('t2_token_held', 'u_t2.u_packet.u_header.u_items.head_code_q', COR_BACK, T2_UNC, 'same', detail=5,
          block_fields=False),
    Store('cs_read_head', 'u_cs.u_back.u_reader.u_read_fifo.g_head', COR_BACK, CW_RERR, 'same'),
    Store('cs_read_held', 'u_cs.u_back.u_reader.head_code_q', COR_BACK, CW_RERR, 'same'),
    # The first hull beat of the frame is a block's header, written again as an empty hull
    Store('pcrd_hull_beats', 'u_pcrd.u_hull.u_wr.u_hull_fifo.store_q', COR_BACK, PCRD_MERR, 'zero',
          frame='budget', detail=9),
    # The coefficient store's input queue head, read by the quantizer from its corrected copy
    Store('cstore_in_head', 'u_cstore.u_in_fifo.g_head', COR_FRONT, CST_VOTE, 'zero', double=False),
    Store('cs_strobe_queue', 'u_cs.u_writer.u_strobe_fifo', COR_BACK, REPLAY_UNC, 'same', detail=1,
          block_fields=False, codes=(REBUILD,)),
]


@dataclass
class Voter:
    """A voted FSM state and the cycles after the first sample at which it is flipped."""
    name: str
    target: str
    delay: int
    frame: str = 'plain'
    word: bool = False
    quick: bool = False


VOTERS = [
    Voter('pix_lane', 'u_pix.g_lane[0].u_lane.u_lane_state', 1000),
    Voter('pix_writer', 'u_pix.u_wr.u_issue.u_issue', 1500),
    Voter('dwt_sched', 'u_dwt.u_sched.u_sched_state', 3000),
    Voter('dwt_stage', 'u_dwt.u_stage.u_reader', 3000),
    Voter('cstore_geometry', 'u_cstore.u_geom.u_seq', 4000),
    Voter('cstore_writer', 'u_cstore.u_wr.u_copy', 5000),
    Voter('mem_writer', 'u_mem.u_wr.u_ctl', 5000),
    Voter('mem_aw_slice', 'u_mem.u_wr.u_aw_slice.u_state', 5000),
    Voter('mem_ar_slice', 'u_mem.u_rd.u_ar_slice.u_state', 5000),
    Voter('disp', 'u_disp.u_ctl', 7000),
    Voter('disp_slot', 'u_disp.u_slots.g_slot[0].u_ctl', 7000),
    Voter('rob_pointers', 'u_disp.u_rob.u_ctl', 7000),
    Voter('engine_slot', 'g_eng[0].u_engine.g_slot[0].u_slot_vote', 8000),
    Voter('t1cm_fetch', 'g_eng[0].u_engine.u_t1cm.u_fetch.u_seq', 8000),
    Voter('mq_writer', 'g_eng[0].u_engine.u_mq.u_wr.u_ctl', 8000),
    Voter('mq_record', 'g_eng[0].u_engine.u_mq.u_rec.u_ctl', 8000),
    Voter('pcrd_ret', 'u_pcrd.u_ret.u_state_vote', 12000),
    Voter('pcrd_hull', 'u_pcrd.u_hull.u_state_vote', 12000, frame='budget'),
    Voter('pcrd_alloc', 'u_pcrd.u_alloc.u_state_vote', 12000, frame='budget'),
    Voter('t2_sequencer', 'u_t2.u_packet.u_seq.u_state_vote', 14000),
    Voter('t2_geometry', 'u_t2.u_geom.u_seq', 14000),
    # The star lets the target hold whether ij2_cs keeps its sequencer at its top or in a submodule
    Voter('cs', 'u_cs.*u_state_vote', 16000, quick=True),
    Voter('cs_writer', 'u_cs.u_writer.u_rp_state_vote', 16000),
    Voter('regs_frame', 'u_regs.u_frame.u_state', 0, word=True),
    Voter('regs_log', 'u_regs.u_log.u_state', 0, word=True),
    # Routing flags of the memory master's read beats and write responses, and the request slice
    # of the codestream unit, the client with the most traffic
    Voter('mem_r_route', 'u_mem.u_rd.u_route', 5000),
    Voter('mem_b_route', 'u_mem.u_wr.u_route', 5000),
    Voter('mem_ar_request', 'u_mem.u_rd.u_req.g_request[13].u_request.u_state', 5000),
    Voter('mem_aw_request', 'u_mem.u_wr.u_req.g_request[13].u_request.u_state', 5000),
    # The job word of an engine's first slot, flipped while the engine codes the frame's blocks
    Voter('engine_job_word', 'g_eng[0].u_engine.g_slot[0].u_job_vote', 8000),
    # The interrupt output and the end-of-codestream stage of the top
    Voter('top_irq', 'u_dut.u_irq', 9000),
    Voter('top_eoc', 'u_dut.u_eoc', 9000),
]

# Word numbers of the register unit's voted control state, which VOTE_UNC names in its detail.
# Two copies of the frame state are flipped, which leaves it without a majority.
WORD_NUMBERS = {'regs_frame': 128}


@dataclass
class EdgeFlip:
    """A handshake flag of a port slice at the block's edge, flipped in one copy in the state in
    which a single flop lost or doubled a word, and the counter of its correction."""
    name: str
    target: str
    flag: str
    source: int
    beats: int = 0


# The codestream output's slice counts with the codestream unit's read queue, and its valid copy
# is flipped once output has left, so the stale word it holds is a codestream beat
EDGE_FLIPS = [
    EdgeFlip('pix_ready', 'g_pix_port[0].u_lane', 'ready', COR_VOTE),
    EdgeFlip('cs_ready', 'u_cs.*u_port', 'ready', COR_BACK),
    EdgeFlip('cs_valid', 'u_cs.*u_port', 'valid', COR_BACK, beats=4),
]
EDGE_RESET_DELAY = 9000


@dataclass
class VotedQueue:
    """A queue held in a bitwise voter, the counter of its corrections, and when to flip it."""
    name: str
    target: str
    source: int
    delay: int
    frame: str = 'plain'


# Two neighbouring bits of one copy are flipped, the case that SECDED could not correct
VOTED_QUEUES = [
    VotedQueue('pix_rows', 'u_pix.u_wr.g_band[0].u_rows.u_state', COR_FRONT, 1000),
    VotedQueue('pix_w_bursts', 'u_pix.u_wr.u_wq.u_state', COR_FRONT, 1500),
    VotedQueue('pix_tracking', 'u_pix.u_wr.u_track.u_state', COR_FRONT, 1500),
    VotedQueue('pix_row_messages', 'u_pix.u_wr.u_msg.u_state', COR_FRONT, 3000),
    VotedQueue('pcrd_jobs', 'u_pcrd.u_ret.u_job_fifo.u_state', COR_BACK, 12000),
    VotedQueue('pcrd_tiles', 'u_pcrd.u_hull.u_out.u_tile_fifo.u_state', COR_BACK, 12000),
    VotedQueue('pcrd_rewrites', 'u_pcrd.u_ret.u_rewrite_fifo.u_state', COR_BACK, 12000),
    VotedQueue('pcrd_record_tags', 'u_pcrd.u_ret.u_tag_fifo.u_state', COR_BACK, 12000),
    VotedQueue('pcrd_hull_tags', 'u_pcrd.u_hull.u_wr.u_burst_tag_fifo.u_state', COR_BACK, 12000, 'budget'),
    VotedQueue('pcrd_port_tags', 'u_pcrd.u_port.u_wtag.u_state', COR_BACK, 12000),
    VotedQueue('pcrd_records', 'u_pcrd.u_alloc.u_run.u_pass.u_rec.u_record_fifo.u_state', COR_BACK, 12000,
               'budget'),
    VotedQueue('pcrd_markers', 'u_pcrd.u_alloc.u_run.u_pass.u_marker_fifo.u_state', COR_BACK, 12000,
               'budget'),
]


# Beat queue halves of band 0 in the pixel input. A lost lower half zeroes the beat's line group,
# a lost upper half the whole tile row, because the group field lies in it.
PIX_QUEUES = [('pix_beats_lo', 'u_pix.u_wr.g_band[0].u_beats_lo.store_q', False),
              ('pix_beats_hi', 'u_pix.u_wr.g_band[0].u_beats_hi.store_q', True)]
GROUP_LINES = 8
PIX_WAIT = 20_000

# Queue words of tier-2 and the codestream unit that only fill after a fault, flipped while the
# fault is handled
QUEUE_WAIT = 3_000_000
FAILING_BLOCK = plans_recovery.BLOCK
TWO_TILES = (300, 40)

# Codeword bytes changed after the engine's CRC, as block, byte and bit; the first is the case of
# the acceptance run datapath_000
CODEWORD_FLIPS = [(13, 265, 1), (0, 3, 6), (5, 8, 3), (10, 100, 0), (15, 500, 7)]

# Cycles from the frame start to a token queue write in the middle of tier-2's first tile
LATE_TOKEN_WAIT = 17_600


def logged(text, code):
    """Every event of one code printed by the host model, as dictionaries of their fields."""
    names = ('band', 'tile', 'res', 'sb', 'block', 'engine', 'bank', 'detail')
    return [dict(zip(names, (int(v) for v in match.groups()[1:])))
            for match in EVENT_LINE.finditer(text) if int(match.group(1), 16) == code]


def plans(top):
    """Plan table entries; top is the run_top module, passed in to avoid a circular import."""
    import ij2model

    def settings_for(frame, **options):
        if frame == 'budget':
            return lossy(plans_rate.rated_settings(WIDTH, HEIGHT, rates=(WIDE_RATE,), **options))
        if frame == 'layers':
            return plans_rate.rated_settings(WIDTH, HEIGHT, layers=len(LAYER_RATES), rates=LAYER_RATES,
                                             **options)
        if frame == 'termall':
            return top.Settings(WIDTH, HEIGHT, style=STYLE_TERMALL, **options)
        return top.Settings(WIDTH, HEIGHT, **options)

    def lossy(settings):
        """A budget ends every block at its last hull point, so passes beyond it are dropped and
        the frame only has to decode above the PSNR floor."""
        class Budgeted(type(settings)):
            lossless = False

        result = copy.copy(settings)
        result.__class__ = Budgeted
        return result

    def encode(settings, image, zero=(), close=None):
        config = settings.model_config()
        config.zero_blocks = {(0, k) for k in zero}
        if close is not None:
            config.closed_tiles = {0: close}
        return ij2model.encode(image, config)

    def searched(settings, outcome):
        """Settings whose expected codestream is the model's with one block at zero passes, or the
        tile closed at one packet, whichever the received codestream shows. The check of the plan
        then requires the logged event to name that block."""
        class Searched(type(settings)):
            def reference(self, image, seen):
                plain = encode(self, image)
                if outcome == 'zero':
                    candidates = [dict(zero=(block.k,)) for block in plain.tiles[0].blocks]
                else:
                    candidates = [dict(close=index) for index in range(len(plain.tiles[0].packets))]
                for candidate in candidates:
                    stream = encode(self, image, **candidate).codestream
                    if stream == seen:
                        print(f'  received equals the model with {candidate}', flush=True)
                        return stream
                print(f'  received equals no model output with one {outcome} case', flush=True)
                return plain.codestream

        result = copy.copy(settings)
        result.__class__ = Searched

        # Any entry marks the stream as lossy for the decoder check, and -1 names no block
        result.zero_blocks = ((0, -1),)
        return result

    def start(name, quick, seed, frame):
        plan = top.Plan(name, 'top', quick)
        plan.add(f'seed {seed}')
        plan.add('sink 30')
        plan.program_memory()
        settings = settings_for(frame)
        plan.program(settings)
        if frame == 'burst_error':
            low = top.SLOT_BASE + TP_OFF + 0x40
            plan.add(f'mem_error write {low:08x} {low + 15:08x} slverr {ID_CS} 0 1')
        return plan, settings

    def run_out(plan, streams=1):
        plan.add(f'wait_sensors {RUN_LIMIT}')
        plan.add(f'wait_streams {streams} {RUN_LIMIT}')
        plan.add('wait 2000')
        plan.max_cycles = 2 * RUN_LIMIT

    def field_check(plan, store, image, settings):
        """Every event of the store's code names band 0 and tile 0, the detail of the table, and
        for a block the resolution and subband of the model's partition. A zero-pass or closing
        outcome must also be the model's for the block or packet the event names."""
        def check(work, text):
            problems = []
            events = logged(text, store.code)
            if len(events) != 1:
                return [f'{len(events)} events {store.code:02x}, one expected']
            event = events[0]
            model = encode(settings, image)
            blocks = {block.k: block for block in model.tiles[0].blocks}
            if event['band'] != 0 or event['tile'] != 0:
                problems.append(f'event {store.code:02x} names band {event["band"]} tile {event["tile"]}')
            if store.detail >= 0 and event['detail'] != store.detail:
                problems.append(f'event {store.code:02x} detail {event["detail"]}, {store.detail} expected')
            if store.block_fields:
                block = blocks.get(event['block'])
                if block is None:
                    problems.append(f'event {store.code:02x} names block {event["block"]}, not in the tile')
                elif (event['res'], event['sb']) != (block.res, block.orient):
                    problems.append(f'event {store.code:02x} block {block.k} names res {event["res"]} sb '
                                    f'{event["sb"]}, the model res {block.res} sb {block.orient}')
            received = work / 'cs_b0_0.j2c'
            if store.outcome == 'zero' and received.exists() and event['block'] in blocks:
                if received.read_bytes() != encode(settings, image, zero=(event['block'],)).codestream:
                    problems.append(f'output is not the model\'s with block {event["block"]} at zero passes')
            return problems
        plan.checks.append(('event_fields', check))

    def plan_ram(work, store, bits):
        double = bits == 2
        name = f'protect_{"unc" if double else "ram"}_{store.name}'
        plan, settings = start(name, store.quick, 131 + 2 * STORES.index(store) + double, store.frame)
        _, image = top.case_image('texture', WIDTH, HEIGHT, 6)
        expected = searched(settings, store.outcome) if double and store.outcome != 'same' else settings
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=expected)

        # Flip the first word the store takes in this frame, which the design reads back later
        plan.add(f'upset_at {store.target} {bits} {RAM_WAIT}')
        run_out(plan)
        others = store.codes if store.frame == 'burst_error' else ()
        if double:
            plan.add('expect_codes ' + ' '.join(f'{code:02x}' for code in (store.code,) + store.codes))
            plan.add(f'expect_faults {store.code:02x}')
            field_check(plan, store, image, settings)
        else:
            plan.add(f'expect_cor_at {store.source} 1')
            if others:
                plan.add('expect_codes ' + ' '.join(f'{code:02x}' for code in others[:1]))
            else:
                plan.add('expect_no_events')
        if store.frame == 'burst_error':
            plan.add('expect_mem_errors 1')
        plan.add('end')
        return plan

    def plan_vote(work, voter, copies=1):
        double = copies == 2
        name = f'protect_{"unc" if double else "vote"}_{voter.name}'
        seed = (211 if double else 171) + VOTERS.index(voter)
        plan, settings = start(name, voter.quick or double, seed, voter.frame)
        _, image = top.case_image('texture', WIDTH, HEIGHT, 7)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=settings)
        if voter.word:
            # A word voter is rewritten on every change of state, which can hide the flip from the
            # scrubber, so flip it between frames, while the state holds still
            run_out(plan)
            plan.add(f'{"upset_copies" if double else "upset_at"} {voter.target}')
            plan.add('wait 5000')
            plan.program(settings)
            _, second = top.case_image('scene', WIDTH, HEIGHT, 8)
            plan.frame(0, second, top.hex_file(work, second, 'b0s'), settings=settings)
            run_out(plan, 2)
        else:
            plan.add(f'wait {voter.delay}')
            plan.add(f'upset_at {voter.target}')
            run_out(plan)
        if double:
            plan.add(f'expect_event {VOTE_UNC:02x} 1')
            plan.add(f'expect_codes {VOTE_UNC:02x}')
            plan.add(f'expect_irq {IRQ_VOTE_UNC} 1')
            plan.add(f'read {top.REG["FRAME_COUNT"]:03x} 00000002')
            plan.checks.append(('event_fields', word_number_check(WORD_NUMBERS[voter.name])))
        else:
            plan.add(f'expect_cor_at {COR_VOTE} 1')
            plan.add('expect_no_events')
        plan.add('end')
        return plan

    def word_number_check(number):
        def check(work, text):
            details = [event['detail'] for event in logged(text, VOTE_UNC)]
            if details != [number]:
                return [f'VOTE_UNC details {details}, one of {number} expected']
            return []
        return check

    def plan_voted_queue(work, queue):
        plan, settings = start(f'protect_queue_{queue.name}', False, 231 + VOTED_QUEUES.index(queue),
                               queue.frame)
        _, image = top.case_image('texture', WIDTH, HEIGHT, 7)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=settings)
        plan.add(f'wait {queue.delay}')
        plan.add(f'upset_at {queue.target} 2')
        run_out(plan)
        plan.add(f'expect_cor_at {queue.source} 1')
        plan.add('expect_no_events')
        plan.add('end')
        return plan

    def plan_codeword(work, block, byte, bit):
        """A codeword byte of the block is changed in memory once every block of the tile is coded,
        so the copy fails its CRC and the block is coded again."""
        plan, settings = start(f'crc_mismatch_{block}', block == CODEWORD_FLIPS[0][0],
                               211 + block, 'plain')
        _, image = top.case_image('texture', WIDTH, HEIGHT, 6)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=settings)
        model = encode(settings, image)
        blocks = model.tiles[0].blocks
        length = len(blocks[block].code.codeword)
        if byte >= length:
            raise ValueError(f'block {block} has only {length} codeword bytes')

        # Every DONE follows the acknowledgement of its writes, and assembly waits for the whole tile
        plan.add(f'wait_codewords {len(blocks)} {RUN_LIMIT}')
        address = top.SLOT_BASE + CW_OFF + (block << CW_LOG2) + byte
        plan.add(f'flip_mem {address:08x} {bit}')
        run_out(plan)
        plan.add(f'expect_log {CRC_MISMATCH:02x} 1 1 0 0 {blocks[block].res} {blocks[block].orient} {block}')
        plan.add(f'expect_codes {CRC_MISMATCH:02x}')
        plan.add('end')
        return plan

    def zeroed(settings, image, rows):
        config = settings.model_config()
        config.zero_rows = [rows]
        return ij2model.encode(image, config).codestream

    def row_candidates():
        groups = [(first, min(first + GROUP_LINES - 1, HEIGHT - 1))
                  for first in range(0, HEIGHT, GROUP_LINES)]
        return groups + [(0, HEIGHT - 1)]

    def plan_pix_queue(work, name, target, whole_row):
        """A double flip in a beat of band 0's staging queue. The expected codestream is the model's
        with the lost lines at zero, and the event must name those lines."""
        plan, settings = start(f'protect_unc_{name}', False, 191 + whole_row, 'plain')
        _, image = top.case_image('texture', WIDTH, HEIGHT, 6)

        class Spoiled(type(settings)):
            def reference(self, image, seen):
                for rows in row_candidates():
                    stream = zeroed(self, image, rows)
                    if stream == seen:
                        print(f'  received equals the model with lines {rows[0]} to {rows[1]} at zero',
                              flush=True)
                        return stream
                print('  received equals no model output with one line group or the row at zero', flush=True)
                return encode(self, image).codestream

        expected = copy.copy(settings)
        expected.__class__ = Spoiled

        # Any entry marks the stream as lossy for the decoder check, and -1 names no block
        expected.zero_blocks = ((0, -1),)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=expected)
        plan.add(f'upset_at {target} 2 {PIX_WAIT}')
        run_out(plan)
        plan.add(f'expect_codes {PIX_UNC:02x}')
        plan.add(f'expect_faults {PIX_UNC:02x}')

        def check(work, text):
            events = logged(text, PIX_UNC)
            if len(events) != 1:
                return [f'{len(events)} events {PIX_UNC:02x}, one expected']
            event = events[0]
            problems = []
            detail = event['detail']
            line = detail & 0x7FFF
            if event['band'] != 0 or event['tile'] != 0 or event['block'] != 0:
                problems.append(f'event {PIX_UNC:02x} names band {event["band"]} tile {event["tile"]} '
                                f'block {event["block"]}')
            if (detail >> 16) & 3 != 0:
                problems.append(f'event {PIX_UNC:02x} detail {detail:#x} names another queue')
            if bool(detail >> 15 & 1) != whole_row:
                problems.append(f'event {PIX_UNC:02x} detail {detail:#x}, whole row {whole_row} expected')
            rows = (0, HEIGHT - 1) if whole_row else (line, min(line + GROUP_LINES - 1, HEIGHT - 1))
            if line % GROUP_LINES or line >= HEIGHT:
                problems.append(f'event {PIX_UNC:02x} names line {line}, not the start of a group')
            received = work / 'cs_b0_0.j2c'
            if received.exists() and received.read_bytes() != zeroed(settings, image, rows):
                problems.append(f'output is not the model\'s with lines {rows[0]} to {rows[1]} at zero')
            return problems
        plan.checks.append(('event_fields', check))
        plan.add('end')
        return plan

    def fields_of(settings, image, k):
        res, subband, _ = plans_recovery.block_fields(settings, image, k)
        return res, subband

    def expect_events(plan, wanted):
        """The events of the listed codes, as (code, band, tile, res, sb, block, detail) with -1
        for a field that is not compared, must be exactly the wanted ones."""
        codes = sorted({entry[0] for entry in wanted})

        def check(work, text):
            seen = []
            for code in codes:
                seen += [(code, e['band'], e['tile'], e['res'], e['sb'], e['block'], e['detail'])
                         for e in logged(text, code)]
            problems = []
            left = list(seen)
            for entry in wanted:
                match = next((event for event in left
                              if all(w < 0 or w == v for w, v in zip(entry, event))), None)
                if match is None:
                    problems.append(f'no event matches {entry}')
                else:
                    left.remove(match)
            if left:
                problems.append(f'events not expected: {left}')
            return problems
        plan.checks.append(('events', check))

    def plan_locate_queue(work):
        """A record read of one block fails in tier-2's pre-pass, and its word in the locate queue
        is broken. The block gets zero passes as for any lost record read, and its T2_MERR is
        followed by T2_UNC with detail 4."""
        plan, settings = start('protect_unc_t2_locate_queue', False, 221, 'plain')
        _, image = top.case_image('texture', WIDTH, HEIGHT, 6)
        low, high = plans_recovery.Areas(top.SLOT_BASE, 0).record(
            FAILING_BLOCK, plans_recovery.RECORD_ALLOCATION, plans_recovery.RECORD_ALLOCATION + 15)
        plan.add(f'mem_error read {low:08x} {high:08x} slverr {plans_recovery.ID_T2}')
        lost = top.Settings(WIDTH, HEIGHT, zero_blocks=((0, FAILING_BLOCK),))
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
        plan.add(f'upset_at u_t2.u_locate.u_fail_fifo 2 {QUEUE_WAIT}')
        run_out(plan)
        plan.add(f'expect_codes {T2_MERR:02x} {T2_UNC:02x}')
        plan.add(f'expect_faults {T2_UNC:02x}')
        plan.add('expect_mem_errors 1')
        expect_events(plan, [(T2_MERR, 0, 0, -1, -1, -1, 0), (T2_UNC, 0, 0, 0, 0, 0, 4)])
        plan.add('end')
        return plan

    def start_with(name, seed, settings):
        plan = top.Plan(name, 'top', False)
        plan.add(f'seed {seed}')
        plan.add('sink 30')
        plan.program_memory()
        plan.program(settings)
        return plan

    def budgeted(width, height, **options):
        return plans_rate.rated_settings(width, height, wavelet='97', layers=2, rates=(160, 480),
                                         **options)

    def failing_reads(plan):
        low, high = plans_recovery.Areas(top.SLOT_BASE, 0).codeword(FAILING_BLOCK)
        plan.add(f'mem_error read {low:08x} {high:08x} slverr {ID_CS}')

    def expect_second_failure(plan, settings, image, event):
        """Two read errors and the second failure of the block, then the event of the queue."""
        res, subband = fields_of(settings, image, FAILING_BLOCK)
        plan.add(f'expect_codes {CW_RERR:02x} {REENCODE_FAIL:02x} {event[0]:02x}')
        plan.add(f'expect_faults {event[0]:02x}')
        expect_events(plan, [(CW_RERR, 0, 0, res, subband, FAILING_BLOCK, -1)] * 2 +
                      [(REENCODE_FAIL, 0, 0, res, subband, FAILING_BLOCK, -1), event])

    def plan_zero_list(work):
        """A budgeted block fails twice, and its zero-pass list entry is broken. No reallocation is
        requested, and the tile is emitted again from its first allocation with the block empty."""
        settings = budgeted(WIDTH, HEIGHT)
        plan = start_with('protect_unc_cs_zero_list', 223, settings)
        _, image = top.case_image('texture', WIDTH, HEIGHT, 15)
        failing_reads(plan)

        class FirstAllocation(type(settings)):
            def reference(self, image, seen):
                config = settings.model_config()
                allocation = [list(layers) for layers in ij2model.encode(image, config).tiles[0].allocation]
                allocation[FAILING_BLOCK] = [0] * len(allocation[FAILING_BLOCK])
                config.zero_blocks = {(0, FAILING_BLOCK)}
                config.allocation_of = lambda index, tile: allocation
                return ij2model.encode(image, config).codestream

        expected = copy.copy(settings)
        expected.__class__ = FirstAllocation
        expected.zero_blocks = ((0, FAILING_BLOCK),)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=expected)
        plan.add(f'upset_at u_cs.u_recovery.u_rebuild.u_list_fifo 2 {QUEUE_WAIT}')
        run_out(plan)
        expect_second_failure(plan, settings, image, (REALLOC_SKIP, 0, 0, 0, 0, 0, 2))
        plan.add('end')
        return plan

    def plan_park_queue(work):
        """A budgeted block of tile 0 fails twice, so the tile is allocated again while the emit
        message of tile 1 is parked, and one copy of the parked message is broken. The other copy
        is used, so the output is the model's with the block at zero passes."""
        width, height = TWO_TILES
        settings = budgeted(width, height)
        plan = start_with('protect_unc_cs_park_queue', 225, settings)
        _, image = top.case_image('texture', width, height, 15)
        failing_reads(plan)
        lost = budgeted(width, height, zero_blocks=((0, FAILING_BLOCK),))
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
        plan.add(f'upset_at u_cs.u_recovery.u_rebuild.u_park.g_copy[0].u_ram 2 {QUEUE_WAIT}')
        run_out(plan)
        expect_second_failure(plan, settings, image, (CS_VOTE_UNC, 0, 1, 0, 0, 0, 4))
        plan.max_cycles = 4 * RUN_LIMIT
        plan.add('end')
        return plan

    entries = []
    entries.append(('protect_unc_t2_locate_queue', 'top', False, plan_locate_queue))
    entries.append(('protect_unc_cs_zero_list', 'top', False, plan_zero_list))
    entries.append(('protect_unc_cs_park_queue', 'top', False, plan_park_queue))
    for name, target, whole_row in PIX_QUEUES:
        entries.append((f'protect_unc_{name}', 'top', False,
                        lambda work, name=name, target=target, whole_row=whole_row:
                        plan_pix_queue(work, name, target, whole_row)))
    for block, byte, bit in CODEWORD_FLIPS:
        entries.append((f'crc_mismatch_{block}', 'top', block == CODEWORD_FLIPS[0][0],
                        lambda work, block=block, byte=byte, bit=bit: plan_codeword(work, block, byte, bit)))
    for store in STORES:
        for bits in (1, 2) if store.double else (1,):
            name = f'protect_{"unc" if bits == 2 else "ram"}_{store.name}'
            entries.append((name, 'top', store.quick,
                            lambda work, store=store, bits=bits: plan_ram(work, store, bits)))
    for voter in VOTERS:
        entries.append((f'protect_vote_{voter.name}', 'top', voter.quick,
                        lambda work, voter=voter: plan_vote(work, voter)))
        if voter.name in WORD_NUMBERS:
            entries.append((f'protect_unc_{voter.name}', 'top', True,
                            lambda work, voter=voter: plan_vote(work, voter, 2)))
    for queue in VOTED_QUEUES:
        entries.append((f'protect_queue_{queue.name}', 'top', False,
                        lambda work, queue=queue: plan_voted_queue(work, queue)))

    # Blocks whose record reads fail in tier-2's pre-pass, so that it logs two T2_MERR entries
    event_blocks = (FAILING_BLOCK, FAILING_BLOCK + 4)

    def plan_event_queue(work):
        """Two record reads of tier-2's pre-pass fail, and the first T2_MERR entry written to the
        unit's event queue is broken. The queue drops that entry and counts it as lost, so exactly
        one T2_MERR reaches the log, and both blocks get zero passes as for any lost record read."""
        plan, settings = start('protect_unc_t2_event_queue', False, 227, 'plain')
        _, image = top.case_image('texture', WIDTH, HEIGHT, 6)
        areas = plans_recovery.Areas(top.SLOT_BASE, 0)
        for block in event_blocks:
            low, high = areas.record(block, plans_recovery.RECORD_ALLOCATION,
                                     plans_recovery.RECORD_ALLOCATION + 15)
            plan.add(f'mem_error read {low:08x} {high:08x} slverr {plans_recovery.ID_T2}')
        lost = top.Settings(WIDTH, HEIGHT, zero_blocks=tuple((0, block) for block in event_blocks))
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
        plan.add(f'upset_at u_t2.u_event.u_queue.u_ev_fifo 2 {QUEUE_WAIT}')
        run_out(plan)
        plan.add(f'expect_codes {T2_MERR:02x}')
        plan.add(f'expect_event {T2_MERR:02x} 1')
        plan.add(f'expect_mem_errors {len(event_blocks)}')
        expect_events(plan, [(T2_MERR, 0, 0, -1, -1, -1, 0)])
        plan.add('end')
        return plan

    entries.append(('protect_unc_t2_event_queue', 'top', False, plan_event_queue))

    def plan_edge(work, edge):
        plan, settings = start(f'protect_edge_{edge.name}', False, 261 + EDGE_FLIPS.index(edge), 'plain')
        _, image = top.case_image('texture', WIDTH, HEIGHT, 7)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=settings)
        if edge.beats:
            plan.add(f'wait_output {edge.beats} {RUN_LIMIT}')
        plan.add(f'upset_port {edge.target} {edge.flag} {RAM_WAIT}')
        run_out(plan)
        plan.add(f'expect_cor_at {edge.source} 1')
        plan.add('expect_no_events')
        plan.add('end')
        return plan

    def plan_edge_reset(work):
        """One stage of one reset synchronizer chain is flipped in mid-frame. The block must not
        reset, so the frame ends equal to the model with nothing logged. The chains count no
        disagreement, so no correction is expected."""
        plan, settings = start('protect_edge_reset_sync', False, 260, 'plain')
        _, image = top.case_image('texture', WIDTH, HEIGHT, 7)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=settings)
        plan.add(f'wait {EDGE_RESET_DELAY}')
        plan.add('upset_at u_rst_sync')
        run_out(plan)
        plan.add('expect_no_events')
        plan.add('end')
        return plan

    entries.append(('protect_edge_reset_sync', 'top', False, plan_edge_reset))
    for edge in EDGE_FLIPS:
        entries.append((f'protect_edge_{edge.name}', 'top', False, lambda work, edge=edge: plan_edge(work, edge)))

    def head_name(name, bits):
        return f'protect_unc_{name}_head' if bits == 2 else f'protect_head_{name}'

    def plan_park_head(work, bits):
        """As the park queue plan, but the flip lands in the first copy of the head while it holds
        the parked message of tile 1. A single flip is corrected and counted, a double flip makes
        the other copy be used."""
        double = bits == 2
        width, height = TWO_TILES
        settings = budgeted(width, height)
        plan = start_with(head_name('cs_park', bits), 227 + double, settings)
        _, image = top.case_image('texture', width, height, 15)
        failing_reads(plan)
        lost = budgeted(width, height, zero_blocks=((0, FAILING_BLOCK),))
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=lost)
        plan.add(f'upset_at u_cs.u_recovery.u_rebuild.u_park.g_copy[0].head_code_q {bits} {QUEUE_WAIT}')
        run_out(plan)
        if double:
            expect_second_failure(plan, settings, image, (CS_VOTE_UNC, 0, 1, 0, 0, 0, 4))
        else:
            res, subband = fields_of(settings, image, FAILING_BLOCK)
            plan.add(f'expect_cor_at {COR_BACK} 1')
            plan.add(f'expect_codes {CW_RERR:02x} {REENCODE_FAIL:02x}')
            expect_events(plan, [(CW_RERR, 0, 0, res, subband, FAILING_BLOCK, -1)] * 2 +
                          [(REENCODE_FAIL, 0, 0, res, subband, FAILING_BLOCK, -1)])
        plan.max_cycles = 4 * RUN_LIMIT
        plan.add('end')
        return plan

    for bits in (1, 2):
        entries.append((head_name('cs_park', bits), 'top', False,
                        lambda work, bits=bits: plan_park_head(work, bits)))
    def plan_cstore_done_head(work):
        """Two bits of the coefficient store's completion queue head are flipped while it holds the
        frame's first completion, so every block of the tile is released afterwards. Each must log
        CST_VOTE once with the model's resolution and subband and retire with zero passes."""
        plan, settings = start('protect_unc_cstore_done_head', False, 229, 'plain')
        _, image = top.case_image('texture', WIDTH, HEIGHT, 6)
        blocks = encode(settings, image).tiles[0].blocks
        spoiled = top.Settings(WIDTH, HEIGHT, zero_blocks=tuple((0, block.k) for block in blocks))
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=spoiled)
        plan.add(f'upset_at u_cstore.u_wr.u_done_fifo.g_head 2 {RAM_WAIT}')
        run_out(plan)
        plan.add(f'expect_codes {CST_VOTE:02x}')
        plan.add(f'expect_faults {CST_VOTE:02x}')
        expect_events(plan, [(CST_VOTE, 0, 0, block.res, block.orient, block.k, -1) for block in blocks])
        plan.add('end')
        return plan

    entries.append(('protect_unc_cstore_done_head', 'top', False, plan_cstore_done_head))

    def plan_late_token(work):
        """Two bits of a token queue word written in the middle of the tile are flipped, after the
        TILE_START has left. The tile must close at a packet (T2_UNC, detail 3) and the output must
        equal the model's tile closed there."""
        store = Store('t2_token_late', 'u_t2.u_packet.u_header.u_items.u_tok_fifo.store_q', COR_BACK, T2_UNC,
                      'closed', detail=3, block_fields=False)
        plan, settings = start('protect_unc_t2_token_late', False, 230, 'plain')
        _, image = top.case_image('texture', WIDTH, HEIGHT, 6)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=searched(settings, 'closed'))
        plan.add(f'wait {LATE_TOKEN_WAIT}')
        plan.add(f'upset_at {store.target} 2 {RAM_WAIT}')
        run_out(plan)
        plan.add(f'expect_codes {T2_UNC:02x}')
        plan.add(f'expect_faults {T2_UNC:02x}')
        field_check(plan, store, image, settings)
        plan.add('end')
        return plan

    entries.append(('protect_unc_t2_token_late', 'top', False, plan_late_token))

    # The codestream packer's accumulator, flipped in a filled byte lane while body bytes are packed
    pack_store = Store('cs_pack', 'u_cs.u_pack.pack_acc_q', COR_BACK, REPLAY_UNC, 'same', detail=2,
                       block_fields=False, codes=(REBUILD,))

    def plan_pack(work, bits):
        """One flipped bit of a lane is corrected as its beat leaves, with no event. Two make the
        beat uncorrectable, so the tile-part is rebuilt in the spare area and the output is still
        the model's."""
        double = bits == 2
        plan, settings = start(f'protect_{"unc" if double else "ram"}_{pack_store.name}', False,
                               251 + double, 'plain')
        _, image = top.case_image('texture', WIDTH, HEIGHT, 6)
        plan.frame(0, image, top.hex_file(work, image, 'b0'), settings=settings)
        plan.add(f'upset_at {pack_store.target} {bits} {RAM_WAIT}')
        run_out(plan)
        if double:
            plan.add(f'expect_codes {REPLAY_UNC:02x} {REBUILD:02x}')
            plan.add(f'expect_faults {REPLAY_UNC:02x}')
            field_check(plan, pack_store, image, settings)
            expect_events(plan, [(REPLAY_UNC, 0, 0, 0, 0, 0, 2), (REBUILD, 0, 0, 0, 0, 0, 4)])
        else:
            plan.add(f'expect_cor_at {COR_BACK} 1')
            plan.add('expect_no_events')
        plan.add('end')
        return plan

    for bits in (1, 2):
        entries.append((f'protect_{"unc" if bits == 2 else "ram"}_{pack_store.name}', 'top', False,
                        lambda work, bits=bits: plan_pack(work, bits)))
    return entries
