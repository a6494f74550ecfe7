# Rate control study

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, '..', 'accept'))
sys.path.insert(0, os.path.join(HERE, '..', 'pcrd'))
sys.path.insert(0, os.path.join(HERE, '..', 'tests'))

import scenes  # noqa: E402
from ij2model import quality, ratecontrol  # noqa: E402
from ij2model.encoder import Config  # noqa: E402
from ij2model.encoder import encode  # noqa: E402

RATIOS = (3.75, 7.5)
PCRD_CASES = ('eight_layers', 'key_steps', 'slow_growth', 'tight_markers', 'near_full', 'starved',
              'three_layers', 'one_level', 'realloc')


def log(text):
    print(text, flush=True)


def seeds(text):
    first, _, last = text.partition('-')
    return list(range(int(first), int(last or first) + 1))


def acceptance_config(rate, wavelet):
    steps = Config(width=1, height=1, levels=5, wavelet='97', base_step=8.0).quant_steps()
    return Config(width=512, height=512, levels=5, wavelet=wavelet, steps=steps, rates=[rate])


def acceptance(scene_seeds, work):
    failures = 0
    for ratio in RATIOS:
        rate = int(12 * 256 / ratio)
        lowest, worst, over, runs = 1.0, 0.0, 0, []
        for seed in scene_seeds:
            image = scenes.scene(512, 512, seed)
            reference = image.astype(int) & 0xFFF
            figures = {}
            for wavelet in ('97', '97f'):
                result = encode(image, acceptance_config(rate, wavelet))
                decoded = quality.decode(result.codestream, 512, 512, directory=work)
                figures[wavelet] = result, quality.psnr(reference, decoded)
            result, fixed = figures['97']
            difference = fixed - figures['97f'][1]
            uses = [tile.rate.sizes[0] / tile.rate.budgets[0] for tile in result.tiles]
            runs += [tile.rate.measurements for tile in result.tiles]
            over += sum(use > 1 for use in uses)
            lowest, worst = min(lowest, min(uses)), min(worst, difference)
            log('%g:1 scene %d: budget use %s %%, sizing runs %s, PSNR %.3f dB, %+.3f dB from '
                'floating point' % (ratio, seed, ' '.join('%.2f' % (100 * u) for u in uses),
                                    [tile.rate.measurements for tile in result.tiles], fixed,
                                    difference))
        passed = over == 0 and lowest >= 0.98 and worst >= -0.2
        failures += not passed
        log('%g:1: %d tiles, %d over, lowest use %.2f %%, worst %+.3f dB, up to %d sizing runs: %s'
            % (ratio, len(runs), over, 100 * lowest, worst, max(runs),
               'meets the targets' if passed else 'MISSES the targets'))
    return failures


def layer_use(trace, empty_layer):
    reach = ratecontrol.reachable_sizes(trace.budgets, empty_layer)
    return ' '.join('%d/%d' % (size, limit) for size, limit in zip(trace.sizes, reach))


def pcrd():
    import rate_case
    over = 0
    for name in PCRD_CASES:
        levels, rates, sop, eph = [rate_case.CASES[name][i] for i in (2, 3, 5, 6)]
        empty_layer = (levels + 1) * (1 + 6 * sop + 2 * eph)
        for tile in rate_case.model_allocation(name).tiles:
            trace = tile.rate
            starved = ratecontrol.starved_layers(trace.budgets, empty_layer)
            over += sum(size > budget for layer, (size, budget)
                        in enumerate(zip(trace.sizes, trace.budgets)) if layer not in starved)
            log('%s tile %d: %d sizing runs, %s, S/R %s' % (
                name, tile.index, trace.measurements, trace.step, layer_use(trace, empty_layer)))
    log('%d layers over their budgets' % over)
    return 1 if over else 0


def layers():
    import accept_rate
    over = 0
    for tile_size, width, height in ((256, 256, 256), (2048, 2048, 32)):
        config = accept_rate.Layered(width, height, tile_size).model_config()
        lowest = [1.0] * len(config.rates)
        runs = []
        for band in range(4):
            for tile in encode(scenes.scene(width, height, 40 + band), config).tiles:
                trace = tile.rate
                runs.append(trace.measurements)
                for layer, (size, budget) in enumerate(zip(trace.sizes, trace.budgets)):
                    lowest[layer] = min(lowest[layer], size / budget)
                    over += size > budget
        log('%d x %d tiles: sizing runs %s, lowest use per layer %s %%' % (
            tile_size, min(tile_size, height), runs, ' '.join('%.1f' % (100 * u) for u in lowest)))
    log('%d layers over their budgets' % over)
    return 1 if over else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seeds', type=seeds, default=seeds('11'),
                        help='scene seeds of the 512 x 512 rate runs, for example 1-20')
    parser.add_argument('--work', default='build/model', help='directory for scratch files')
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    failures = acceptance(args.seeds, args.work) + pcrd() + layers()
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
