#!/usr/bin/env python3
"""Fails on any laypnr warning while the layout flow reads its constraints."""
import re
import sys
from pathlib import Path

# The flow echoes read_sdc before it runs, and laypnr ends each file it reads
# with a "read FILE generated-by:" line. An SDC object that matches nothing
# (STA-0349, STA-0351, STA-0363, STA-0366 and more) or a command left with an
# empty list (STA-0471 to STA-0473) is only a warning between the two, and
# the flow goes on with those paths untimed.
READ_START = re.compile(r"read_sdc (\S+)$")
MESSAGE = re.compile(r"\[(WARNING|ERROR) [A-Z]+-\d+\]")

# The step that reads sph_top.sdc as written; later steps read what it wrote
FIRST_READ_STEP = "1_synth.log"


def main():
    if len(sys.argv) != 2:
        print("usage: tools/layout_sdc_check.py LOG_DIR", file=sys.stderr)
        return 2
    log_dir = Path(sys.argv[1])
    problems = []
    reads = 0
    first_step_reads = 0
    logs = sorted(log_dir.glob("*.log"))
    if not (log_dir / FIRST_READ_STEP).exists():
        problems.append(f"missing log {log_dir / FIRST_READ_STEP}")

    for log in logs:
        reading = None
        for number, line in enumerate(log.read_text(errors="replace").splitlines(), 1):
            start = READ_START.match(line)
            if reading is None:
                if start:
                    reading = start[1]
                    reads += 1
                    if log.name == FIRST_READ_STEP:
                        first_step_reads += 1
                continue
            if line.startswith(f"read {reading} generated-by:"):
                reading = None
            elif MESSAGE.search(line):
                problems.append(f"{log.name}:{number}: {line.strip()}")
        if reading is not None:
            problems.append(f"{log.name}: the read of {reading} did not finish")

    if first_step_reads == 0 and (log_dir / FIRST_READ_STEP).exists():
        problems.append(f"{FIRST_READ_STEP} shows no read of the constraints")

    for problem in problems[:40]:
        print(f"constraints: {problem}")
    if problems:
        print(f"constraints: FAILED ({len(problems)} problems)")
        return 1
    print(f"constraints: read {reads} times in {len(logs)} step logs with no warning")
    return 0


if __name__ == "__main__":
    sys.exit(main())
