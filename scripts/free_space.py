#!/usr/bin/env python3
"""Fails when the file system of build/ has less free space than a run needs."""
import argparse
import shutil
import sys
from pathlib import Path

BUILD = Path(__file__).resolve().parent.parent / "build"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("needed", type=float, help="free space the run needs, in GB")
    parser.add_argument("run", help="name of the run in the message")
    args = parser.parse_args()

    try:
        BUILD.mkdir(exist_ok=True)
        free = shutil.disk_usage(BUILD).free / 1e9
    except OSError as error:
        print(f"{args.run}: the free space of build/ cannot be read ({error})", file=sys.stderr)
        return 1

    # Space that an earlier run holds in build/ counts as used, although a new run overwrites much of it.
    if free < args.needed:
        print(f"{args.run} needs {args.needed:g} GB free in the file system of build/, which has {free:.1f} GB. "
              f"make clean removes what earlier runs left in build/.", file=sys.stderr)
        return 1
    print(f"{args.run}: {free:.1f} GB free in the file system of build/, {args.needed:g} GB needed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
