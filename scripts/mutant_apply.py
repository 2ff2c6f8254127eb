#!/usr/bin/env python3
"""Applies one mutant row to a file: mutant_apply.py FILE LINE OLD NEW.

The first match of OLD on line LINE is replaced by NEW. Exit status 1 if the line no longer holds OLD.
"""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
index = line - 1
if index >= len(lines) or old not in lines[index]:
    sys.exit(1)
lines[index] = lines[index].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
