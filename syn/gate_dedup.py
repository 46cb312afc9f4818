#!/usr/bin/env python3
"""Identical module copies of an RTLIL design."""

import collections
import re
import sys

MODULE = re.compile(r"^module (\S+)\n(.*?)^end\n", re.M | re.S)
CELL_TYPE = re.compile(r"^(\s*cell )(\S+)", re.M)
PRIVATE_NAME = re.compile(r"(?<!cell )(?<!\S)\$\S*")
NUMBER = re.compile(r"\d+")


def canonical(body):
    # Number private names in order of appearance, because Yosys numbers them
    # across the whole design. Cell types are left as written.
    ranks = {}

    def rank(match):
        return str(ranks.setdefault(match.group(0), len(ranks)))

    return PRIVATE_NAME.sub(lambda match: NUMBER.sub(rank, match.group(0)), body)


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gate_dedup.py DESIGN.il")
    with open(sys.argv[1]) as design:
        bodies = {name: body for name, body in MODULE.findall(design.read())}

    # Merge copies of one source module bottom up, until no copy is left
    copies = {}
    while True:
        groups = collections.defaultdict(list)
        for name, body in bodies.items():
            body = CELL_TYPE.sub(lambda match: match.group(1) + copies.get(match.group(2), match.group(2)), body)
            groups[(name.split("$", 1)[0], canonical(body))].append(name)
        found = {copy: names[0] for names in groups.values() for copy in names[1:]}
        if not found:
            break
        copies.update(found)
        bodies = {name: body for name, body in bodies.items() if name not in copies}
        print(f"gate_dedup: {len(found)} copies merged, {len(bodies)} modules left", file=sys.stderr)

    for copy, kept in copies.items():
        print(copy.removeprefix("\\"), kept.removeprefix("\\"))


if __name__ == "__main__":
    main()
