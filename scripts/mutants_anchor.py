#!/usr/bin/env python3
"""Anchor of a mutant's line: mutants_anchor.py FILE LINE prints it for the table.

The anchor REACH:HASH hashes the line's stripped text with the REACH non-blank lines on each
side, REACH the smallest that sets the line apart from every other line of the same text."""
import hashlib
import sys


def window(lines, index, reach):
    before = [line.strip() for line in lines[:index] if line.strip()][-reach:] if reach else []
    after = [line.strip() for line in lines[index + 1:] if line.strip()][:reach]
    text = "\n".join(before + [">" + lines[index].strip()] + after)
    return hashlib.sha1(text.encode()).hexdigest()[:8]


def anchor(lines, number):
    index = number - 1
    twins = [i for i, line in enumerate(lines)
             if i != index and line.strip() == lines[index].strip()]
    reach = 0
    while any(window(lines, i, reach) == window(lines, index, reach) for i in twins):
        reach += 1
    return f"{reach}:{window(lines, index, reach)}"


def find(lines, text, anchor):
    """Numbers of the lines whose text and anchor both match."""
    reach, _, digest = anchor.partition(":")
    return [i + 1 for i, line in enumerate(lines)
            if line.strip() == text and window(lines, i, int(reach)) == digest]


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: mutants_anchor.py FILE LINE")
    with open(sys.argv[1]) as handle:
        lines = handle.readlines()
    print(anchor(lines, int(sys.argv[2])))
