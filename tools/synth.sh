#!/usr/bin/env bash
# Synthesis of one build by synth.tcl, failing on constraint warnings
# Usage, from the repository root: tools/synth.sh THREADS BUILD OUTDIR
set -u -o pipefail

if [ $# -ne 3 ]; then
  echo "usage: tools/synth.sh THREADS BUILD OUTDIR" >&2
  exit 2
fi
out=$3
mkdir -p "$out"
record=$out/run.json
rm -f "$record"

status=0
gatesyn --run-record "$record" tools/synth.tcl "$@" || status=$?

# gatesyn only warns where an SDC line fails or matches nothing (SDC-002) and
# where no clock reaches a register (SDC-003), and goes on with those paths
# untimed. The run record counts every warning by its code.
python3 - "$record" "$status" "$out/summary.txt" <<'EOF'
import json
import sys
from pathlib import Path

record_path, status, summary_path = Path(sys.argv[1]), int(sys.argv[2]), Path(sys.argv[3])
problems = []
try:
    record = json.loads(record_path.read_text())
    if record.get("exit_code") != status:
        problems.append(f"run record {record_path} does not match the exit status {status}")
    codes = record["counts"]["warnings_by_code"]
    for code, count in sorted(codes.items()):
        if code.startswith("SDC-"):
            problems.append(f"{count} constraint warnings {code} (see synth.log)")
except (OSError, ValueError, KeyError, TypeError) as error:
    problems.append(f"no readable run record {record_path}: {error}")

for problem in problems:
    print(f"synthesis: {problem}", file=sys.stderr)
if problems and summary_path.exists():
    with summary_path.open("a") as summary:
        for problem in problems:
            summary.write(f"FAILED: {problem}\n")
sys.exit(1 if problems else 0)
EOF
check=$?

if [ "$status" -ne 0 ] || [ "$check" -ne 0 ]; then
  exit 1
fi
