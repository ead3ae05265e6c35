# Tychy-LHR photons needed for the detection target

import argparse
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import detect, scenes
from . import lhr_model as lm

SIGMAS = (0.5, 1.0, 1.5, 2.0)
KINDS = ("ground", "boxes", "walls")
PHOTONS = (200, 250, 300, 400, 500, 600, 700, 800, 1000, 1200, 1400, 2000, 2800, 4000)
AMBIENT = 2.0
COLUMNS = 12


def measure(job):
    kind, sigma, photons, seeds = job
    cfg = scenes.sensor_config(sigma)
    records, truth = [], []
    for seed in range(seeds):
        beats, column_truth = scenes.render(kind, np.random.default_rng(1000 + seed), cfg, COLUMNS,
                                            sigma=sigma, ambient=AMBIENT,
                                            photons=(photons, photons))
        records += [r.records for r in lm.run(cfg, scenes.strip_gaps(beats))]
        truth += column_truth

    # Score only returns that take a whole beam, since the parts of a split beam carry less
    minimum = max(detect.MIN_PHOTONS, int(0.8 * photons))
    return detect.score(cfg, records, truth, sigma=sigma, min_photons=minimum)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--seeds", type=int, default=8)
    args = parser.parse_args()

    # Keep the mean peak bin under 900 counts, as the scenes do
    grid = {sigma: [p for p in PHOTONS
                    if p * scenes.pulse_shape(sigma)[lm.TAP_HALF] <= 900] for sigma in SIGMAS}
    jobs = [(kind, sigma, p, args.seeds) for sigma in SIGMAS for p in grid[sigma] for kind in KINDS]
    print(f"photon sweep: {len(jobs)} runs of {args.seeds} x {COLUMNS} columns, "
          f"ambient {AMBIENT} photons a bin", flush=True)

    met = {}
    with ProcessPoolExecutor(args.jobs) as pool:
        for (kind, sigma, photons, _), result in zip(jobs, pool.map(measure, jobs)):
            met[sigma, photons, kind] = result["meets"]
            print(f"  sigma {sigma:3.1f} photons {photons:5} {kind:6} "
                  f"{'meets' if result['meets'] else 'misses'} {detect.format_score(result)}",
                  flush=True)

    # Report the smallest count from which every larger count meets the target on every scene
    status = 0
    for sigma in SIGMAS:
        passing = [all(met[sigma, p, kind] for kind in KINDS) for p in grid[sigma]]
        if not passing[-1]:
            print(f"sigma {sigma:3.1f}: target missed up to {grid[sigma][-1]} photons")
            status = 1
            continue
        first = len(passing)
        while first > 0 and passing[first - 1]:
            first -= 1
        print(f"sigma {sigma:3.1f}: target met from {grid[sigma][first]} photons a return "
              f"up to {grid[sigma][-1]}")
    return status


if __name__ == "__main__":
    raise SystemExit(main())
