#!/usr/bin/env python3
"""File list expander"""
import os
import sys


# Paths are relative to the list that names them, for -f and -F alike. A file
# named twice is kept once, so every unit list can include common.f and the top
# list can include every unit list.
def expand(path, seen=None, out=None):
    seen = set() if seen is None else seen
    out = [] if out is None else out
    base = os.path.dirname(os.path.abspath(path))
    with open(path) as handle:
        lines = handle.read().splitlines()
    tokens = []
    for line in lines:
        line = line.split("//")[0].split("#")[0].strip()
        tokens += line.split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F", "-v", "-y"):
            if index + 1 >= len(tokens):
                raise SystemExit(f"{path}: {token} without an argument")
            target = os.path.normpath(os.path.join(base, tokens[index + 1]))
            index += 2
            if token in ("-f", "-F"):
                if not os.path.isfile(target):
                    raise SystemExit(f"{path}: missing file list {target}")
                expand(target, seen, out)
            elif (token, target) not in seen:
                seen.add((token, target))
                out += [token, target]
            continue
        index += 1
        if token.startswith("+incdir+"):
            for folder in token[len("+incdir+"):].split("+"):
                folder = os.path.normpath(os.path.join(base, folder))
                if ("+incdir+", folder) not in seen:
                    seen.add(("+incdir+", folder))
                    out.append("+incdir+" + folder)
        elif token.startswith("+define+") or token.startswith("-D"):
            if token not in seen:
                seen.add(token)
                out.append(token)
        elif token.startswith("-") or token.startswith("+"):
            raise SystemExit(f"{path}: unsupported option {token}")
        else:
            target = os.path.normpath(os.path.join(base, token))
            if not os.path.isfile(target):
                raise SystemExit(f"{path}: missing source {target}")
            if target not in seen:
                seen.add(target)
                out.append(target)
    return out


def main():
    if len(sys.argv) < 2:
        raise SystemExit("usage: flist.py LIST.f [LIST.f ...]")
    seen, out = set(), []
    for path in sys.argv[1:]:
        if not os.path.isfile(path):
            raise SystemExit(f"missing file list {path}")
        expand(path, seen, out)
    print("\n".join(out))


if __name__ == "__main__":
    main()
