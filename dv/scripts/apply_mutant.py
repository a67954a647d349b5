#!/usr/bin/env python3
"""Replace the one line of FILE equal to OLD with NEW; exit 3 if it is not there once."""
import sys

path, old, new = sys.argv[1:]
lines = open(path).read().split("\n")
hits = [number for number, line in enumerate(lines) if line == old]
if len(hits) != 1:
    sys.exit(3)
lines[hits[0]] = new
open(path, "w").write("\n".join(lines))
