#!/usr/bin/env python3
"""Flatten nested file lists into one list of absolute paths."""

import os
import sys


def walk(path, out):
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#") or line.startswith("//"):
                continue
            if line.startswith("-f "):
                walk(line[3:].strip(), out)
            elif line.startswith(("-", "+")):
                out.append(line)
            else:
                out.append(os.path.abspath(line))


def main():
    out = []
    for path in sys.argv[1:]:
        walk(path, out)
    print("\n".join(out))


if __name__ == "__main__":
    main()
