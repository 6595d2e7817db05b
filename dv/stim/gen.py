# Stimulus generator command line

import argparse
import json
import os
import sys
import time

from . import files, random_jobs, scene, trials


def apply_setting(config, setting):
    """Apply one dotted path=value override, the value in JSON."""
    path, _, text = setting.partition("=")
    try:
        value = json.loads(text)
    except json.JSONDecodeError:
        value = text
    keys = path.split(".")
    node = config
    for key in keys[:-1]:
        node = node[int(key)] if isinstance(node, list) else node.setdefault(key, {})
    last = keys[-1]
    if isinstance(node, list):
        node[int(last)] = value
    else:
        node[last] = value


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.stim.gen",
                                     description="Write a sample stream for the top-level testbench.")
    parser.add_argument("config", help="scene in JSON")
    parser.add_argument("--out", required=True, help="output prefix, for example build/stim/pdsch")
    parser.add_argument("--seed", type=int, help="override the scene seed")
    parser.add_argument("--set", action="append", default=[], metavar="PATH=VALUE",
                        help="override a config field, for example cells.0.channel.cfo_hz=1500")
    parser.add_argument("--no-pre", action="store_true", help="skip the pre-gain file")
    args = parser.parse_args(argv)

    with open(args.config) as handle:
        config = json.load(handle)
    if args.seed is not None:
        config["seed"] = args.seed
    for setting in args.set:
        apply_setting(config, setting)
    if "random" in config:
        config = random_jobs.expand(config)
    if "trial" in config:
        config = trials.expand(config)

    started = time.time()
    print(f"stim: building {args.config} seed {config.get('seed')}", flush=True)
    result = scene.build(config)
    print(f"stim: {result['adc'].shape[2]} samples, scale {result['scale']:.2f} LSB, "
          f"{result['clipped']} clipped words", flush=True)

    folder = os.path.dirname(args.out)
    if folder:
        os.makedirs(folder, exist_ok=True)
    names = files.write_all(args.out, result, with_pre=not args.no_pre)
    print(f"stim: wrote {', '.join(names.values())} in {time.time() - started:.1f} s", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
