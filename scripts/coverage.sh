#!/usr/bin/env bash
# Coverage run over the unit and top-level tests
set -u
cd "$(dirname "$0")/.."

export BUILD=build/coverage
export VEXTRA="--coverage-line --coverage-user"
known=dv/tests/known_failures.txt

# Run the tests of make test on coverage builds
rm -rf "$BUILD"
echo "coverage: running make test with coverage builds"
if ! bash scripts/run_tests.sh all; then
  echo "coverage: the tests failed on the coverage builds"
  echo "0 passed, 1 failed"
  exit 1
fi

# Summarize against the targets
python3 scripts/coverage.py "$BUILD" dv/coverage/waivers.txt
status=$?
if [ $status = 2 ] && grep -q "^coverage " "$known"; then
  echo "FAIL  coverage (known issue: $(grep "^coverage " "$known" | cut -d' ' -f2-))"
  exit 0
fi
exit $status
