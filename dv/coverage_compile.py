#!/usr/bin/env python3
"""Compiler wrapper of the coverage build."""

import fcntl
import os
import subprocess
import sys
import time

# A source of more than this many bytes is compiled only while it holds one of the memory slots
LARGE_SOURCE = 4_000_000


def large_source(arguments):
    for argument in arguments:
        if argument.endswith(".cpp") and os.path.isfile(argument) and os.path.getsize(argument) > LARGE_SOURCE:
            return True
    return False


def main():
    command = sys.argv[1:]
    if not command:
        print("coverage_compile: no compiler command", file=sys.stderr)
        return 2
    if not large_source(command):
        os.execvp(command[0], command)

    # Wait for a free slot, which the lock holds until the compiler ends
    slots = int(os.environ["TDM_COMPILE_SLOTS"])
    folder = os.environ["TDM_COMPILE_SLOT_DIR"]
    while True:
        for slot in range(slots):
            handle = open(os.path.join(folder, f"slot{slot}"), "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                handle.close()
                continue
            try:
                return subprocess.call(command)
            finally:
                handle.close()
        time.sleep(1)


if __name__ == "__main__":
    sys.exit(main())
