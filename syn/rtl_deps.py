#!/usr/bin/env python3
"""Print the source files that a module and everything below it read, for
make-style dependencies of a synthesis run.

A file depends on every other file of the list that defines a name it uses
(a module, package or interface) and on the files it includes. Comments are
dropped first. A name that appears only as a signal is taken as a use, which
can add a file but never leaves one out."""

import argparse
import re
import sys
from pathlib import Path

DEFINITION = re.compile(r"^\s*(?:module|package|interface)\s+(?:automatic\s+|static\s+)?(\w+)", re.M)
INCLUDE = re.compile(r'`include\s+"([^"]+)"')
IDENTIFIER = re.compile(r"\b[A-Za-z_]\w*\b")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)


def read_list(path, sources, lists, include_dirs):
    lists.append(path)
    words = Path(path).read_text().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            index += 1
            read_list(words[index], sources, lists, include_dirs)
        elif word.startswith("+incdir+"):
            include_dirs.append(word[len("+incdir+"):])
        elif not word.startswith("+"):
            sources.append(word)
        index += 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("file_list")
    parser.add_argument("top")
    args = parser.parse_args()

    sources, lists, include_dirs = [], [], []
    read_list(args.file_list, sources, lists, include_dirs)

    texts = {path: COMMENT.sub(" ", Path(path).read_text()) for path in sources}
    defined_in = {}
    for path, text in texts.items():
        for name in DEFINITION.findall(text):
            defined_in[name] = path
    if args.top not in defined_in:
        sys.exit(f"error: {args.top} is defined in no file of {args.file_list}")

    def includes(text):
        found = []
        for name in INCLUDE.findall(text):
            for folder in include_dirs:
                candidate = Path(folder) / name
                if candidate.exists():
                    found.append(str(candidate))
                    break
            else:
                sys.exit(f"error: include {name} not found")
        return found

    needed = set()
    pending = [defined_in[args.top]]
    while pending:
        path = pending.pop()
        if path in needed:
            continue
        needed.add(path)
        text = texts.get(path)
        if text is None:
            text = COMMENT.sub(" ", Path(path).read_text())
        used = set(IDENTIFIER.findall(text))
        pending += [defined_in[name] for name in used & defined_in.keys()]
        pending += includes(text)

    print(" ".join(lists + sorted(needed)))


if __name__ == "__main__":
    main()
