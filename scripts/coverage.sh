#!/usr/bin/env bash
# Coverage summary of the unit and top-level tests
set -u
cd "$(dirname "$0")/.."

build=${BUILD:-build}
known=dv/tests/known_failures.txt

# Run make test first when it has left no results, since its builds collect the coverage
if [ ! -f "$build/logs/top-build.status" ]; then
  echo "coverage: no results of make test, running it"
  if ! make --no-print-directory test; then
    echo "coverage: the tests failed"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

# Summarize against the targets
python3 scripts/coverage.py "$build" dv/coverage/waivers.txt
status=$?
if [ $status = 2 ] && grep -q "^coverage " "$known"; then
  echo "FAIL  coverage (known issue: $(grep "^coverage " "$known" | cut -d' ' -f2-))"
  exit 0
fi
exit $status
