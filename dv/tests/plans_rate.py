# Top-level plans with layer budgets

from dataclasses import dataclass

EVENT_BUDGET_LOW = 0x1D


def rated_settings(*args, rates=(), **options):
    """Frame settings whose layers carry byte budgets."""
    from run_top import REG, Settings

    @dataclass
    class Rated(Settings):
        rates: tuple = ()
        kept_tiles: tuple = ()

        def registers(self):
            writes = super().registers()
            return writes + [(REG['LAYER_RATE0'] + 4 * layer, rate) for layer, rate in enumerate(self.rates)]

        def model_config(self):
            config = super().model_config()
            config.kept_allocation = set(self.kept_tiles)
            return config

    return Rated(*args, rates=tuple(rates), **options)


def plan_budget_layers(work):
    """Two bands of 9/7 with three budgeted layers, then an unlimited last layer on RPCL with EPH."""
    from run_top import Plan, case_image, hex_file
    plan = Plan('budget_layers', 'top', True)
    plan.add('seed 91')
    plan.add('sink 30')
    plan.program_memory()
    frames = [rated_settings(128, 96, wavelet='97', layers=3, bands=0x5, sop=True, rates=(40, 160, 480)),
              rated_settings(128, 96, wavelet='97', layers=3, bands=0x5, eph=True, progression='RPCL',
                             levels=4, rates=(24, 200, 0))]
    for index, settings in enumerate(frames):
        plan.program(settings)
        for band in (0, 2):
            _, image = case_image(('texture', 'scene')[(band // 2 + index) % 2], 128, 96, seed=band + 3)
            plan.frame(band, image, hex_file(work, image, f'b{band}f{index}'), settings=settings)
        plan.add('wait_commit')
    plan.add('wait_sensors 10000000')
    plan.add(f'wait_streams {len(plan.expected)} 10000000')
    plan.add('expect_no_events')
    plan.add('end')
    return plan


def plan_budget_eight_layers(work):
    """Eight budgeted layers on two tiles of one band, with SOP and EPH, the edge tile starved."""
    from run_top import Plan, case_image, hex_file
    plan = Plan('budget_eight_layers', 'top', False)
    plan.add('seed 93')
    plan.add('sink 30')
    plan.program_memory()
    settings = rated_settings(300, 200, wavelet='97', layers=8, sop=True, eph=True,
                              rates=(13, 26, 51, 102, 205, 307, 409, 819))
    plan.program(settings)
    _, image = case_image('scene', 300, 200, 5)
    plan.frame(0, image, hex_file(work, image, 'b0'), settings=settings)
    plan.add('wait_sensors 20000000')
    plan.add('wait_streams 1 20000000')

    # The 44 x 200 edge tile's first budget (55 bytes) is below its empty tile-part (68 bytes)
    plan.add(f'expect_event {EVENT_BUDGET_LOW:02x} 1')
    plan.add('end')
    return plan


# Random starts of the phantom-correction plan; the hull stack words read too early hold
# whatever the start left, so one start shows the fault and another does not
CLEAN_START_SEEDS = (1, 2, 3, 4, 5, 6, 7, 8)
COR_COUNT0 = 0x030
COR_SOURCES = 6


def plan_clean_corrections(work):
    """A budgeted 9/7 frame from random starts of every RAM, without an upset: every COR_COUNT
    source must still read 0, the output must equal the model's and nothing may be logged."""
    from run_top import REG, Plan, case_image, hex_file
    plan = Plan('budget_clean_corrections', 'top', False)
    plan.starts = CLEAN_START_SEEDS
    plan.add('seed 95')
    plan.add('sink 30')
    plan.program_memory()
    settings = rated_settings(96, 64, wavelet='97', layers=1, rates=(800,))
    plan.program(settings)
    _, image = case_image('texture', 96, 64, 9)
    plan.frame(0, image, hex_file(work, image, 'b0'), settings=settings)
    plan.add('wait_sensors 5000000')
    plan.add('wait_streams 1 5000000')
    plan.add('wait 2000')
    for source in range(COR_SOURCES):
        plan.add(f'read {COR_COUNT0 + 4 * source:03x} 00000000')
    plan.add(f'read {REG["FRAME_COUNT"]:03x} 00000001')
    plan.add('expect_no_events')
    plan.add('end')
    plan.max_cycles = 6_000_000
    return plan
