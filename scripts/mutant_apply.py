#!/usr/bin/env python3
"""Applies one mutant row to a file: mutant_apply.py FILE LINE OLD NEW.

The line number is the one at draw time. A line that has moved since is found
by its text when that text occurs once in the file. Exits 2 when the text is
gone or not unique, 1 when the change leaves the file as it was.
"""
import sys


def main():
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    lines = open(path).read().split("\n")
    if line > len(lines) or lines[line - 1] != old:
        hits = [number for number, text in enumerate(lines, 1) if text == old]
        if len(hits) != 1:
            print(f"line {line} of {path} is gone or not unique")
            return 2
        line = hits[0]
    if lines[line - 1] == new:
        print(f"the mutant text leaves line {line} of {path} unchanged")
        return 1
    lines[line - 1] = new
    open(path, "w").write("\n".join(lines))
    print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
