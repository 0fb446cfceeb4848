#!/usr/bin/env bash
# Print the closing count over every recorded result.
build=$(realpath -m "${BUILD:-build}")
cat "$build"/results/*.txt 2>/dev/null > "$build/results.all"
pass=$(grep -c '^PASS' "$build/results.all")
fail=$(grep -c '^FAIL' "$build/results.all")
known=$(grep -c '^KNOWN' "$build/results.all")
grep '^FAIL' "$build/results.all"
grep '^KNOWN' "$build/results.all" | sed 's/^KNOWN/known issue, fails:/'
echo "known failing tests (listed in doc/known_issues.rst): $known"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
