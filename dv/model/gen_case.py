# Write the inputs of one case

import argparse
import json
import os
import sys

from . import ty_model as tm
from .case import Plan, load_case


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write memory image and host script of a case")
    parser.add_argument("case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)

    case = load_case(args.case)
    print(f"gen_case: {args.case} seed {args.seed}", flush=True)
    plan = Plan(case, args.seed)
    os.makedirs(args.out, exist_ok=True)

    # Write memory, host script and the files loaded later
    memory = plan.memory()
    memory.save(os.path.join(args.out, "mem.hex"), f"initial memory, seed {args.seed}")
    for name, image in plan.extra_files.items():
        image.save(os.path.join(args.out, name))
    with open(os.path.join(args.out, "host.txt"), "w") as out:
        out.write(f"# {case.get('title', args.case)}, seed {args.seed}\n")
        out.write("\n".join(plan.host) + "\n")

    # Record what the checker must rebuild
    with open(os.path.join(args.out, "gen.json"), "w") as out:
        json.dump({"case": args.case, "seed": args.seed, "digest": case["_digest"]}, out)
        out.write("\n")
    with open(os.path.join(args.out, "expect.txt"), "w") as out:
        for execution in plan.engine.history:
            out.write(f"count {execution.count} slot {execution.index} job {execution.job} "
                      f"{tm.ERROR_NAMES[execution.code]}"
                      f"{' status-write-failed' if execution.status_failed else ''}\n")
        for label, name, value, mask in plan.stats:
            out.write(f"stat {label} {name} 0x{value:08x} mask 0x{mask:08x}\n")
    print(f"gen_case: {len(memory.beats)} beats, {len(plan.host)} host lines, "
          f"{len(plan.engine.history)} descriptors in the model", flush=True)
    for execution in plan.engine.history:
        print(f"gen_case: count {execution.count} {execution.job} "
              f"{tm.ERROR_NAMES[execution.code]}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
