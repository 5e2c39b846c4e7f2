#!/usr/bin/env python3
# First bundle whose mandatory-mode timing leaves off mode plus one cycle per split

import argparse
import sys


def read_log(path):
    """Completed bundles of a commit log: (cycle, bundle PC, split)."""
    bundles = []
    for number, line in enumerate(open(path), 1):
        fields = line.split()
        if len(fields) != 3:
            sys.exit("mode_compare: %s line %d is not 'CYCLE PC SPLIT'" % (path, number))
        bundles.append((int(fields[0]), int(fields[1], 16), fields[2] == "1"))
    return bundles


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("off", help="commit log of the off-mode run")
    parser.add_argument("mand", help="commit log of the mandatory-mode run")
    parser.add_argument("--count", type=int, default=3, help="departures to list")
    args = parser.parse_args()

    off = read_log(args.off)
    mand = read_log(args.mand)
    print("mode_compare: %d bundles in off mode, %d in mandatory mode" % (len(off), len(mand)))

    # Compare each bundle's completion against off mode plus the splits so far
    splits = 0
    shift = 0
    listed = 0
    for index, (plain, checked) in enumerate(zip(off, mand)):
        if plain[1] != checked[1]:
            print("mode_compare: bundle %d is %08x in off mode and %08x in mandatory mode" %
                  (index, plain[1], checked[1]))
            return 1
        splits += checked[2]
        departure = checked[0] - plain[0] - splits
        if departure != shift:
            print("mode_compare: bundle %d at %08x completes at cycle %d in off mode and %d in mandatory "
                  "mode, %+d against off mode plus %d splits" % (index, plain[1], plain[0], checked[0],
                                                                departure, splits))
            shift = departure
            listed += 1
            if listed >= args.count:
                break
    if not listed:
        print("mode_compare: every common bundle keeps the cycle rule")
    return 0


if __name__ == "__main__":
    sys.exit(main())
