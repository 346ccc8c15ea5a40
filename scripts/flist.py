#!/usr/bin/env python3
"""Print the source files of a .f list, nested lists expanded, as absolute paths."""

import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def expand(path):
    files = []
    with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
        for line in handle:
            words = line.split("//")[0].split()
            if not words:
                continue
            if words[0] == "-f":
                files += expand(words[1])
            elif not words[0].startswith(("-", "+")):
                files.append(os.path.join(ROOT, words[0]))
    return files


if __name__ == "__main__":
    print(" ".join(file for name in sys.argv[1:] for file in expand(name)))
