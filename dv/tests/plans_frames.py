# Frame and bank plans of the top level

import re

import plans_recovery
from plans_recovery import CTRL_ENABLE, IRQ_SOF_HELD

REG_STATUS = 0x00C
CTRL_WITHDRAW = 0x4
STATUS_PENDING = 0x4
SLVERR = 2

# Bank busy, commit pending, idle and fenced engines
STATUS_IDLE = 0x0000_0008
STATUS_MASK = 0x0000_FF0F

SHOWN = re.compile(r'host: register 00c reads ([0-9a-f]{8})')
ANSWERED = re.compile(r'host: write 108 = [0-9a-f]{8} answered (\d)')

# Rejoin plan: two bands of 64 x 40, band 0 cut after 20 lines before each abort
WIDTH, HEIGHT = 64, 40
CUT = HEIGHT // 2
ABORT_WAIT = 8000
REJOIN_LIMIT = 400_000

# Sweep plan: a small frame per trial, its SOF GAP cycles after it is queued, and a commit or a
# shadow write DELAY cycles after it is queued
SWEEP_SIZE = (32, 16)
SWEEP_GAP = 40
SWEEP_DELAYS = range(SWEEP_GAP - 8, SWEEP_GAP + 10)
SWEEP_LIMIT = 200_000


IDLE_READ = f'read {REG_STATUS:03x} {STATUS_IDLE:08x} {STATUS_MASK:08x}'


def plans(top):
    """Plan table entries; top is the run_top module, passed in to avoid a circular import."""
    import ij2model

    def encode(settings, image):
        return ij2model.encode(image, settings.model_config()).codestream

    def rejoin_settings():
        """Seven settings that differ in their codestreams, one for each frame."""
        shapes = [dict(), dict(levels=4, progression='RPCL'), dict(levels=3, sop=True),
                  dict(levels=2, eph=True, layers=2), dict(levels=5, progression='RPCL', sop=True, eph=True),
                  dict(levels=1), dict(levels=3, layers=3, progression='RPCL')]
        return [top.Settings(WIDTH, HEIGHT, bands=0x3, **shape) for shape in shapes]

    def abort(plan, band):
        plan.add(f'write {top.REG["CTRL"]:03x} {CTRL_ENABLE | 1 << (4 + band):08x}')

    def plan_abort_rejoin(work):
        """Band 0 is aborted twice in mid-frame. The first time it returns while the newest frame's
        bank is held and must join that frame, with a later commit left pending. The second time
        it returns after that frame was released and must open a new frame, which band 1 joins."""
        plan = top.Plan('abort_rejoin', 'top', True)
        plan.add('seed 181')
        plan.add('sink 30')
        plan.program_memory()
        settings = rejoin_settings()
        streams = 0

        def image(band, index):
            return top.case_image(('scene', 'texture', 'gradient', 'noise')[(band + index) % 4], WIDTH, HEIGHT,
                                  band + 1)[1]

        def send(band, index, gap=0):
            nonlocal streams
            picture = image(band, index)
            plan.frame(band, picture, top.hex_file(work, picture, f'b{band}f{index}'), gap=gap,
                       settings=settings[index])
            streams += 1

        def send_cut(index):
            nonlocal streams
            picture = image(0, index)
            ended = picture.copy()
            ended[CUT:, :] = plans_recovery.MID_SCALE
            cut = top.hex_file(work, picture[:CUT], f'b0f{index}cut')
            plan.add(f'frame 0 {cut} {WIDTH} {CUT} 0')
            plan.expected.append(top.Expected(0, ended, settings[index]))
            streams += 1

        # Frame 0 with band 0 cut and aborted
        plan.program(settings[0])
        send_cut(0)
        send(1, 0, gap=200)
        plan.add(f'wait {ABORT_WAIT}')
        abort(plan, 0)
        plan.add(f'wait_streams {streams} {REJOIN_LIMIT}')

        # Frame 1 without band 0
        plan.program(settings[1])
        send(1, 1)
        plan.add('wait_commit')
        plan.add(f'wait_streams {streams} {REJOIN_LIMIT}')

        # Band 0 returns while frame 2 is held, and the commit of frame 3 stays pending
        plan.program(settings[2])
        send(1, 2)
        plan.add('wait_commit')
        plan.program(settings[3])
        send(0, 2)
        plan.add(f'wait_streams {streams} {REJOIN_LIMIT}')
        plan.add(f'read {REG_STATUS:03x} {STATUS_PENDING:08x} {STATUS_PENDING:08x}')

        # Frame 3 takes that commit
        send(1, 3)
        send(0, 3)
        plan.add('wait_commit')
        plan.add(f'wait_streams {streams} {REJOIN_LIMIT}')

        # Frame 4 with band 0 cut and aborted again
        plan.program(settings[4])
        send_cut(4)
        send(1, 4)
        plan.add('wait_commit')
        plan.add(f'wait {ABORT_WAIT}')
        abort(plan, 0)
        plan.add(f'wait_streams {streams} {REJOIN_LIMIT}')

        # Frame 5 without band 0, released before band 0 returns
        plan.program(settings[5])
        send(1, 5)
        plan.add('wait_commit')
        plan.add(f'wait_streams {streams} {REJOIN_LIMIT}')
        plan.add('wait 2000')
        plan.add(IDLE_READ)

        # Band 0 opens frame 6 and band 1 joins it
        plan.program(settings[6])
        send(0, 6)
        plan.add('wait_commit')
        send(1, 6)
        plan.add(f'wait_sensors {REJOIN_LIMIT}')
        plan.add(f'wait_streams {streams} {REJOIN_LIMIT}')
        plan.add('wait 2000')
        plans_recovery.expect_log(plan, plans_recovery.BAND_ABORT, 2, 2, 0, 0, 0, 0, 0)
        plan.add(f'expect_codes {plans_recovery.BAND_ABORT:02x}')
        plan.add(f'expect_no_irq {IRQ_SOF_HELD}')
        plan.add(f'read {top.REG["FRAME_COUNT"]:03x} {len(settings):08x}')
        plan.add(IDLE_READ)
        plan.add('end')
        plan.max_cycles = 1_000_000
        return plan

    def sweep_settings(count):
        """Distinct lossless settings of the sweep frame, one per trial."""
        found = []
        for layers in (1, 2):
            for levels in (1, 2, 3, 4):
                for progression in ('LRCP', 'RPCL'):
                    for sop in (False, True):
                        for eph in (False, True):
                            found.append(top.Settings(*SWEEP_SIZE, levels=levels, progression=progression,
                                                      sop=sop, eph=eph, layers=layers))
        return found[:count]

    def plan_commit_meets_sof(work):
        """A commit is written at each of 18 cycles around the SOF of a frame, one trial per frame.
        After the frame the host reads whether the commit is still pending and withdraws it. A
        second sweep writes the shadow set at the same cycles while a commit is pending. The last
        commit that its frame takes and the last shadow write refused must come at the same delay,
        because both writes reach the registers alike, a commit is taken by a SOF of the same cycle
        and a shadow write of that cycle is refused."""
        plan = top.Plan('commit_meets_sof', 'top', True)
        plan.add('seed 183')
        plan.add('sink 30')
        plan.program_memory()

        # Keep the host off the bus between commands, so that each delay is exact
        plan.add(f'write {top.REG["IRQ_ENABLE"]:03x} 00000000')
        _, picture = top.case_image('texture', *SWEEP_SIZE, 2)
        path = top.hex_file(work, picture, 'b0')
        trials = len(SWEEP_DELAYS)
        settings = sweep_settings(1 + 2 * trials)
        if len(settings) < 1 + 2 * trials:
            raise ValueError('too few distinct sweep settings')
        plan.program(settings[0])
        plan.frame(0, picture, path, settings=settings[0])
        plan.add('wait_commit')
        plan.add(f'wait_streams 1 {SWEEP_LIMIT}')
        frames = [settings[0]]

        # Commit sweep
        for trial, delay in enumerate(SWEEP_DELAYS):
            plan.program(settings[1 + trial], commit=False)
            plan.frame(0, picture, path, gap=SWEEP_GAP, settings=settings[1 + trial])
            plan.add(f'wait {delay}')
            plan.add('commit')
            plan.add(f'wait_streams {len(frames) + 1} {SWEEP_LIMIT}')
            plan.add(f'show {REG_STATUS:03x}')
            plan.add(f'write {top.REG["CTRL"]:03x} {CTRL_ENABLE | CTRL_WITHDRAW:08x}')
            frames.append(settings[1 + trial])

        # Shadow write sweep, which toggles SOP in CODING
        for trial, delay in enumerate(SWEEP_DELAYS):
            chosen = settings[1 + trials + trial]
            plan.program(chosen)
            plan.frame(0, picture, path, gap=SWEEP_GAP, settings=chosen)
            plan.add(f'wait {delay}')
            coding = dict(chosen.registers())[top.REG['CODING']]
            plan.add(f'write_any {top.REG["CODING"]:03x} {coding ^ 1 << 16:08x}')
            plan.add(f'wait_streams {len(frames) + 1} {SWEEP_LIMIT}')
            plan.add(f'show {REG_STATUS:03x}')
            frames.append(chosen)

        plan.add('wait 2000')
        plan.add('expect_no_events')
        plan.add(f'read {top.REG["FRAME_COUNT"]:03x} {len(frames):08x}')
        plan.add(IDLE_READ)
        plan.add('end')
        plan.max_cycles = 1_000_000

        # The model's codestream for every frame decides which settings a frame took
        for index in range(1, len(plan.expected)):
            plan.expected[index].settings = either(plan.expected[index].settings, frames[:index])
        plan.checks.append(('commit_sweep', sweep_check(picture, frames, trials)))
        return plan

    def either(settings, earlier):
        """Settings whose expected codestream is the model's for them or for an earlier frame's
        settings, whichever the received codestream equals. The sweep check then decides which
        one the frame had to take."""
        class Either(type(settings)):
            def reference(self, image, seen):
                for candidate in [self] + list(reversed(earlier)):
                    stream = encode(candidate, image)
                    if stream == seen:
                        return stream
                return encode(self, image)

        result = Either(**{name: getattr(settings, name) for name in settings.__dataclass_fields__})
        return result

    def sweep_check(picture, frames, trials):
        def check(work, text):
            problems = []
            shown = [int(value, 16) for value in SHOWN.findall(text)]
            answers = [int(value) for value in ANSWERED.findall(text)]
            if len(shown) != 2 * trials or len(answers) != trials:
                return [f'{len(shown)} STATUS reads and {len(answers)} shadow writes seen, '
                        f'{2 * trials} and {trials} expected']
            streams = sorted(work.glob('cs_b0_*.j2c'), key=lambda p: int(p.stem.split('_')[-1]))
            if len(streams) != len(frames):
                return [f'{len(streams)} codestreams, {len(frames)} expected']
            received = [stream.read_bytes() for stream in streams]

            # A frame takes its commit exactly when the request is gone after it
            coded = frames[0]
            taken = []
            for trial in range(trials):
                pending = bool(shown[trial] & STATUS_PENDING)
                wanted = coded if pending else frames[1 + trial]
                if received[1 + trial] != encode(wanted, picture):
                    problems.append(f'commit trial {trial}: the frame is not coded with the '
                                    f'{"previous" if pending else "committed"} settings, though the commit '
                                    f'{"is still pending" if pending else "was taken"}')

                    # Follow the settings the frame did take, so that one fault is reported once
                    wanted = next((settings for settings in frames[:2 + trial]
                                   if received[1 + trial] == encode(settings, picture)), wanted)
                coded = wanted
                taken.append(not pending)

            # Every shadow write up to the SOF is refused, and the frame keeps the committed settings
            refused = []
            for trial in range(trials):
                index = 1 + trials + trial
                if shown[trials + trial] & STATUS_PENDING:
                    problems.append(f'shadow trial {trial}: the commit is still pending after the frame')
                if received[index] != encode(frames[index], picture):
                    problems.append(f'shadow trial {trial}: the frame is not coded with the committed settings')
                refused.append(answers[trial] == SLVERR)

            for name, outcome in (('commit', taken), ('shadow write', refused)):
                edges = sum(1 for before, after in zip(outcome, outcome[1:]) if before != after)
                if not outcome[0] or outcome[-1] or edges != 1:
                    problems.append(f'{name} sweep ' + ''.join('1' if value else '0' for value in outcome)
                                    + ' does not change once from before the SOF to after it')
            if not problems:
                last = taken.index(False) - 1
                print(f'  commit taken and shadow write refused up to delay {SWEEP_DELAYS[last]}', flush=True)
                if refused.index(False) - 1 != last:
                    problems.append(f'last commit taken at delay {SWEEP_DELAYS[last]}, last shadow write '
                                    f'refused at delay {SWEEP_DELAYS[refused.index(False) - 1]}')
            return problems
        return check

    return [('abort_rejoin', 'top', True, plan_abort_rejoin),
            ('commit_meets_sof', 'top', True, plan_commit_meets_sof)]
