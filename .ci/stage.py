#!/usr/bin/env python3
"""Runs one CI stage's command and prints the stage's verdict, wall time and CPU time."""

import resource
import subprocess
import sys
import time


def main():
    stage, command = sys.argv[1], sys.argv[2:]
    start = time.monotonic()
    code = subprocess.run(command).returncode
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    verdict = "passed" if code == 0 else f"FAILED (exit code {code})"
    print(f"== {stage} {verdict}: {time.monotonic() - start:.0f} s wall, "
          f"{cpu / 60:.1f} CPU-minutes", flush=True)
    return 1 if code else 0


if __name__ == "__main__":
    sys.exit(main())
