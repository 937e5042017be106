#!/usr/bin/env python3
"""Flatten .f file lists into one list without repeats."""
import argparse
import os
import sys


class ListError(Exception):
    pass


def words(path):
    if not os.path.isfile(path):
        raise ListError(f"{path}: file list not found")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("//")[0].strip()
            if line.startswith("#"):
                continue
            for word in line.split():
                yield number, word


class Flat:
    def __init__(self, root="."):
        self.root = root
        self.incdirs = []
        self.defines = []
        self.libs = []
        self.files = []
        self.lists = []

    def add(self, bucket, item):
        item_path = os.path.normpath(item)
        if item_path not in bucket:
            bucket.append(item_path)

    def read(self, path, library=False):
        path = os.path.normpath(path)
        if path in self.lists:
            return
        self.lists.append(path)
        stream = words(os.path.join(self.root, path))
        for number, word in stream:
            where = f"{path}:{number}"
            if word in ("-f", "-F", "-v"):
                try:
                    _, name = next(stream)
                except StopIteration:
                    raise ListError(f"{where}: {word} without a file")
                if word == "-F":
                    name = os.path.join(os.path.dirname(path), name)
                if word == "-v":
                    self.add(self.libs, name)
                else:
                    self.read(name, library)
            elif word.startswith("+incdir+"):
                for folder in filter(None, word[len("+incdir+"):].split("+")):
                    self.add(self.incdirs, folder)
            elif word.startswith("+define+"):
                for define in filter(None, word[len("+define+"):].split("+")):
                    if define not in self.defines:
                        self.defines.append(define)
            elif word.startswith(("-", "+")):
                raise ListError(f"{where}: option {word} is not supported in file lists")
            else:
                self.add(self.libs if library else self.files, word)

    def check(self):
        here = lambda p: os.path.join(self.root, p)
        missing = [p for p in self.incdirs if not os.path.isdir(here(p))]
        missing += [p for p in self.libs + self.files if not os.path.isfile(here(p))]
        if missing:
            raise ListError("missing: " + " ".join(missing))

    def text(self, libs_as):
        lines = [f"+incdir+{p}" for p in self.incdirs]
        lines += [f"+define+{d}" for d in self.defines]
        lines += [f"{libs_as} {p}" for p in self.libs if p not in self.files]
        lines += self.files
        return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="+", help="file lists, in order")
    parser.add_argument("--lib", action="append", default=[],
                        help="list of library models, used only where instantiated")
    parser.add_argument("--libs-as", default="-v", help="option that marks a library file")
    parser.add_argument("--files", action="store_true", help="print source files only")
    parser.add_argument("-o", "--output", help="write here instead of stdout")
    args = parser.parse_args()

    flat = Flat()
    try:
        for path in args.lib:
            flat.read(path, library=True)
        for path in args.lists:
            flat.read(path)
        flat.check()
    except ListError as error:
        print(f"flist: {error}", file=sys.stderr)
        return 1

    text = "\n".join(flat.libs + flat.files) + "\n" if args.files else flat.text(args.libs_as)
    if args.output:
        os.makedirs(os.path.dirname(args.output) or ".", exist_ok=True)
        with open(args.output, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
