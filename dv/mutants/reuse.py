#!/usr/bin/env python3
# Incremental mutant build
import filecmp
import os
import shutil
import sys

OBJECTS = (".o", ".d", ".gch")


def folder_of(arguments):
    for index, argument in enumerate(arguments):
        if argument == "-C" and index + 1 < len(arguments):
            return arguments[index + 1]
        if argument.startswith("-C") and len(argument) > 2:
            return argument[2:]
    return "."


# Verilator writes every C++ file anew. Give each file that is the same as in the build of
# the unchanged design that build's time stamp, and copy that build's objects, dependency
# files and precompiled headers with theirs, so that make compiles only what the mutant
# changed or what includes a changed header.
def reuse(base, work):
    same = 0
    copied = 0
    for name in sorted(os.listdir(base)):
        source = os.path.join(base, name)
        target = os.path.join(work, name)
        if not os.path.isfile(source):
            continue
        if name.endswith(OBJECTS):
            if not os.path.exists(target):
                shutil.copy2(source, target)
                copied += 1
        elif os.path.isfile(target) and filecmp.cmp(source, target, shallow=False):
            stamp = os.stat(source)
            os.utime(target, ns=(stamp.st_atime_ns, stamp.st_mtime_ns))
            same += 1
    print(f"reuse: {same} files as in {base}, {copied} objects copied", flush=True)


# Run in place of make, which Verilator calls through MAKE
def main():
    arguments = sys.argv[1:]
    base = os.environ.get("MUTANT_BASE_OBJ", "")
    work = folder_of(arguments)
    if base and os.path.isdir(base) and not os.path.samefile(base, work):
        reuse(base, work)
    os.execvp("make", ["make"] + arguments)


if __name__ == "__main__":
    main()
