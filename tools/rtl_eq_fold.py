#!/usr/bin/env python3
"""Fold instance levels out of the register names of a gatesyn reference.

A file split moves registers into a new instance, so the reference of the
split RTL names them u_new.x where the stages of the earlier synthesis name
them x, and eqcheck's ladder then finds no relation for them. Renaming the
nets that the registers drive changes no logic. A new name that the
reference already holds is refused, as is a level that names no register.
"""

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reference")
    parser.add_argument("levels", nargs="+", help="instance names to fold, such as u_hint")
    args = parser.parse_args()

    with open(args.reference) as handle:
        text = handle.read()

    # Nets on the Q pin of a register cell, as gatesyn ref writes them
    registers = set(re.findall(r"\.Q\((\\\S+) \)", text))
    names = set(re.findall(r"\\\S+|[A-Za-z_][\w$]*", text))
    renames = {}
    for level in args.levels:
        pattern = re.compile(r"(^\\|\.)" + re.escape(level) + r"\.")
        found = [net for net in registers if pattern.search(net)]
        if not found:
            sys.exit(f"rtl_eq_fold.py: no register under {level} in {args.reference}")
        for net in found:
            new = pattern.sub(lambda match: match.group(1), net, count=1)
            if new.startswith("\\") and re.fullmatch(r"\\[A-Za-z_][\w$]*", new):
                new = new[1:]
            if new in names or new in renames.values():
                sys.exit(f"rtl_eq_fold.py: {net} would take {new}, which the reference holds")
            renames[net] = new

    # Escaped names end at a blank
    text = re.sub(r"\\\S+ ", lambda match: renames.get(match.group(0)[:-1], match.group(0)[:-1]) + " ", text)
    with open(args.reference, "w") as handle:
        handle.write(text)
    print(f"rtl_eq_fold.py: {len(renames)} register nets renamed under {', '.join(args.levels)}")


if __name__ == "__main__":
    main()
