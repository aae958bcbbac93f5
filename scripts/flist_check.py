#!/usr/bin/env python3
# ============================================================================
# flist_check.py : every file of a file list is present
# ============================================================================

import argparse
import os
import shutil
import sys


def words_of(path):
    words = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line and not line.startswith("#"):
                words.extend(line.split())
    return words


def expand(word, where, problems):
    value = os.path.expandvars(word)
    if "$" in value:
        problems.append(f"{where}: {word}: environment variable not set")
        return None
    return value


# Source files and include folders of a list, following -f and -F
def walk(path, seen, files, folders, problems):
    if path in seen:
        return
    seen.add(path)
    if not os.path.isfile(path):
        problems.append(f"file list {path} not found")
        return
    words = words_of(path)
    index = 0
    while index < len(words):
        word = words[index]
        index += 1
        if word in ("-f", "-F"):
            if index >= len(words):
                problems.append(f"{path}: {word} without a file")
                break
            name = expand(words[index], path, problems)
            index += 1
            if name is None:
                continue
            if word == "-F":
                name = os.path.join(os.path.dirname(path), name)
            walk(name, seen, files, folders, problems)
        elif word.startswith("+incdir+"):
            for folder in word[len("+incdir+"):].split("+"):
                folder = expand(folder, path, problems) if folder else None
                if folder:
                    folders.append((path, folder))
        elif word.startswith(("+", "-")):
            continue
        else:
            name = expand(word, path, problems)
            if name is not None:
                files.append((path, name))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--program", action="append", default=[], help="program needed on PATH")
    parser.add_argument("flists", nargs="+")
    args = parser.parse_args()

    problems = []
    for program in args.program:
        if shutil.which(program) is None:
            problems.append(f"program {program} not on PATH")

    for flist in args.flists:
        files = []
        folders = []
        walk(flist, set(), files, folders, problems)
        missing = 0
        for where, name in files:
            if not os.path.isfile(name):
                problems.append(f"{where}: {name} not found")
                missing += 1
        for where, name in folders:
            if not os.path.isdir(name):
                problems.append(f"{where}: include folder {name} not found")
                missing += 1
        print(f"{flist}: {len(files)} files and {len(folders)} include folders, {missing} missing")

    for problem in problems:
        print(problem)
    if problems:
        sys.exit(1)
    if args.program:
        print("on PATH: " + " ".join(args.program))


if __name__ == "__main__":
    main()
