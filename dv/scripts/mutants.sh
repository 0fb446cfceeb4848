#!/usr/bin/env bash
# Usage: mutants.sh draw [SEED [FILE...]] | run [ID...]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=$(realpath -m "${BUILD:-build}")
jobs=${JOBS:-$(($(nproc) / 2))}
# On a machine at a load average of about 19, a top-level copy with many changed
# objects took over 900 s to build.
limit=${MUTANT_TIMEOUT:-1800}
# shellcheck source=dv/scripts/sim_env.sh
. "$root/dv/scripts/sim_env.sh"

read -r -d '' helper << 'EOF'
import os, re, sys

OPS = [("==", r"(?<![=!<>])==(?!=)", "!="), ("!=", r"!=(?!=)", "=="),
       ("&&", r"&&", "||"), ("||", r"\|\|", "&&"),
       ("&", r"(?<![&~])&(?!&)", "|"), ("|", r"(?<![|~])\|(?!\|)", "&"),
       ("+", r"\+", "-"), ("-", r"-(?!>)", "+"),
       ("<", r"(?<![<])<(?![<=])", "<="), (">=", r"(?<![>])>=", ">"),
       ("~", r"~(?![&|^])", ""), ("!", r"!(?!=)", ""),
       ("1'b1", r"(?<![\w'])1'b1(?!\w)", "1'b0"), ("1'b0", r"(?<![\w'])1'b0(?!\w)", "1'b1"),
       ("^", r"(?<!~)\^(?!~)", "~^")]
SKIP = re.compile(r"\s*(input|output|inout|localparam|parameter|integer|genvar|module|"
                  r"endmodule|function|task|for\b|`)")
DATA = re.compile(r"ldsp_(scalar|srf|agu|lsu_align|secded_\w+|sram_1p|v\w+|acc)\.v$")
UNIT_TB = [(r"ctrl/ldsp_(repair|errctl|ctrl_regs)\.v$", "ctrl"),
           (r"ctrl/ldsp_(scrub|scrub_walk|inject)\.v$", "scrub"), (r"front/", "fetch"), (r"mem/", "lsu"), (r"vector/ldsp_(vmac|acc|vslot)", "vmac"),
           (r"vector/", "vector"), (r"secded", "secded"), (r"fifo|bus/ldsp_axi", "axi"),
           (r"common/", "common"), (r"apb", "apb")]
TOP = {"decode": "scalar_bundles scalar_illegal", "issue": "scalar_hazard vec_hazard",
       "scoreboard": "scalar_hazard vec_hazard", "fwd": "scalar_hazard vec_hazard",
       "read_err": "scalar_ecc_srf vec_ecc", "scalar": "scalar_alu scalar_branch scalar_loops",
       "srf": "scalar_alu scalar_ecc_srf", "commit": "scalar_exceptions scalar_loops scalar_irq",
       "ctrl_regs": "mem_agu scalar_exceptions", "errctl": "scalar_ecc_srf scalar_ecc_fetch",
       "errctl_count": "scalar_ecc_srf scalar_ecc_fetch"}

def code(text):
    # comments and part-selects are never mutated
    text, out, depth = text.split("//")[0], "", 0
    for ch in text:
        depth += (ch == "[") - (ch == "]")
        out += " " if depth or ch == "]" else ch
    return out

def sites(text):
    masked = code(text)
    return [(name, m, new) for name, pattern, new in OPS for m in re.finditer(pattern, masked)]

def rows(path):
    if not os.path.exists(path):
        return []
    return [l.rstrip("\n").split("\t") for l in open(path) if l[0].isdigit()]

def chosen(path, only):
    return not only or any(path == f or path.startswith(f.rstrip("/") + "/") for f in only)

mode = sys.argv[1]
if mode == "candidates":
    files = sorted(os.popen("find rtl -name '*.v' -not -path 'rtl/top/*'").read().split())
    for path in [f for f in files if chosen(f, sys.argv[2:])]:
        unit = os.path.basename(path)[5:-2]
        test = next((f"dv/unit/{tb}" for key, tb in UNIT_TB if re.search(key, path)),
                    TOP.get(unit, ""))
        kind = "data" if DATA.search(path) else "control"
        # Reset tests are left out because every flop process has one and
        # inverting it says nothing about the tests.
        carry = False
        for number, text in enumerate(open(path), 1):
            text = text.rstrip("\n")
            skip = carry or SKIP.match(text) or text.endswith("\\") or "(!rst_n)" in text
            carry = bool(re.match(r"\s*(localparam|parameter)", text) or carry) and ";" not in text
            if not skip and sites(text):
                print("\t".join([path, str(number), kind, unit, test, text]))
elif mode == "pick":
    old = rows(sys.argv[2])
    taken = {(r[2], r[6]) for r in old}
    ident = max([int(r[0]) for r in old] + [0])
    # The class and file limits count every row that is still run, so that a
    # draw over new files tops the table up to fifteen of each class.
    count, per_file = {"control": 0, "data": 0}, {}
    for r in old:
        per_file[r[2]] = per_file.get(r[2], 0) + 1
        if r[9] != "waived":
            count[r[4]] += 1
    for line in sys.stdin:
        path, number, kind, unit, test, text = line.rstrip("\n").split("\t")
        if count[kind] == 15 or per_file.get(path, 0) == 2 or (path, text) in taken:
            continue
        ident += 1
        found = sites(text)
        names = [name for name, _, _ in found]
        name = next(OPS[(ident + k) % len(OPS)][0] for k in range(len(OPS))
                    if OPS[(ident + k) % len(OPS)][0] in names)
        choice = [s for s in found if s[0] == name]
        _, match, new = choice[ident % len(choice)]
        mutated = text[:match.start()] + new + text[match.end():]
        print("\t".join([f"{ident:02d}", unit, path, number, kind,
                         f"{name} -> {new or 'removed'}", text, mutated, test, "waiting", ""]))
        count[kind] += 1
        per_file[path] = per_file.get(path, 0) + 1
elif mode == "missing":
    for row in rows(sys.argv[2]):
        target = os.path.join(sys.argv[3], row[2])
        if not os.path.exists(target) or row[6] not in open(target).read().split("\n"):
            print(row[0], row[9], row[2])
elif mode == "apply":
    row = next(r for r in rows(sys.argv[2]) if r[0] == sys.argv[3])
    target = os.path.join(sys.argv[4], row[2])
    lines = open(target).read().split("\n") if os.path.exists(target) else []
    hits = [i for i, l in enumerate(lines) if l == row[6]]
    if not hits:
        sys.exit(3)
    at = min(hits, key=lambda i: abs(i + 1 - int(row[3])))
    lines[at] = row[7]
    open(target, "w").write("\n".join(lines))
    print(row[9], row[8])
EOF

# seeded byte stream for shuf
stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

draw() {
  local seed=$1 files=() file
  shift
  for file in "$@"; do
    files+=("$(realpath -m --relative-to="$root" "$file")")
  done
  if [ -f "$table" ] && grep -qx "# seed $seed" "$table"; then
    echo "seed $seed is already in the table" >&2
    exit 1
  fi
  cd "$root" || exit 1
  if [ ! -f "$table" ]; then
    mkdir -p "$(dirname "$table")"
    {
      echo "# Deliberate test bugs. Each row is applied to a copy of the RTL, never to the product."
      echo "# A joined row must be killed by its test (a unit testbench folder or top-level test names)."
      echo "# A waiting row joins once its tests pass on the unmutated design."
      echo "# An equivalent row is proved again on every run by its own eqy file (mutant_<id>.eqy)."
      echo "# A waived row gives its reason in the note and is not run. At most two rows are waived."
      echo "# A row is removed only when its mutant does not build or its line is gone."
      echo "# Later draws only add rows, each draw under its own seed line."
      printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tstatus\tnote\n'
    } > "$table"
  fi
  echo "# seed $seed" >> "$table"
  /usr/bin/python3 -c "$helper" candidates "${files[@]}" | shuf --random-source=<(stream "$seed") \
    | /usr/bin/python3 -c "$helper" pick "$table" >> "$table"
}

# one mutant in its own copy of the tree
mutant() {
  local id=$1 work=$build/mutants/$1 tests test bin status result=survived ran=0 seed flags last
  SECONDS=0
  rm -rf "$work"
  mkdir -p "$work"
  rsync -a --exclude /.git --exclude /build --exclude "/${build#"$root"/}" "$root/" "$work/tree/"
  if ! tests=$(/usr/bin/python3 -c "$helper" apply "$table" "$id" "$work/tree"); then
    echo "gone $id 0s: its old line is no longer in the file, so the row must leave the table and be redrawn"
    return
  fi

  # SymbiYosys proof of an equivalent mutant, run in place of eqy where the
  # row has its own sby file. Every task must pass.
  if [ "${tests%% *}" = equivalent ] && [ -f "$root/dv/mutants/mutant_$id.sby" ]; then
    ln -s "$root" "$work/gold"
    ln -s tree "$work/gate"
    if (cd "$work" && timeout "$limit" sby -f -j 2 --prefix "$work/sby" "$root/dv/mutants/mutant_$id.sby") \
         > "$work/sby.log" 2>&1 && grep -q "DONE (PASS" "$work/sby.log" \
       && ! grep -q "DONE (\(FAIL\|ERROR\|UNKNOWN\|TIMEOUT\)" "$work/sby.log"; then
      echo "equivalent $id ${SECONDS}s sby"
    else
      echo "unproved $id ${SECONDS}s sby"
    fi
    return
  fi

  # proof of an equivalent mutant
  if [ "${tests%% *}" = equivalent ]; then
    ln -s "$root" "$work/gold"
    ln -s tree "$work/gate"
    if [ ! -f "$root/dv/mutants/mutant_$id.eqy" ]; then
      echo "unproved $id ${SECONDS}s no dv/mutants/mutant_$id.eqy"
    elif (cd "$work" && timeout "$limit" eqy -f -j 2 "$root/dv/mutants/mutant_$id.eqy") > "$work/eqy.log" 2>&1 \
       && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
      echo "equivalent $id ${SECONDS}s eqy"
    else
      echo "unproved $id ${SECONDS}s eqy"
    fi
    return
  fi
  tests=${tests#* }

  # The tests run in the order of the row, the killing test first, and the
  # first kill ends the row. A test that killed the row in an earlier run in
  # this build folder goes first.
  last=$(awk -v id="$id" '$1 == id {print $2}' "$build/mutants/killers.txt" 2> /dev/null)
  if [ -n "$last" ] && [[ " $tests " == *" $last "* ]]; then
    tests="$last $(tr ' ' '\n' <<< "$tests" | grep -vxF "$last" | xargs)"
  fi
  for test in $tests; do
    # A listed failure fails on the design itself, so it would kill every mutant
    if sed 's/[[:space:]]*#.*//' "$root/dv/tests/known_fail.list" 2> /dev/null | grep -qx "$test"; then
      continue
    fi
    ran=1
    if [ "${test#dv/unit/}" != "$test" ]; then
      bin=$work/${test##*/}
      flags=$(ldsp_verilator_flags "${test##*/}")
      mkdir -p "$bin"
      (cd "$bin" && LDSP_VERILATOR_FLAGS=$flags ldsp_with_core timeout "$limit" bash "$work/tree/$test/run.sh" "$bin") \
        > "$bin.log" 2>&1
      status=$?
    else
      bin=$work/tb
      if [ ! -d "$bin" ]; then
        (cd "$work/tree" && ldsp_with_token "${LDSP_BUILD_TOKENS:-}" ldsp_with_core \
          timeout "$limit" bash -c 'build_copy "$0"' "$bin") > "$bin.log" 2>&1 || [ $? -ne 124 ] \
          || { result=timeout; break; }
      fi
      seed=$(sed 's/[[:space:]]*#.*//' "$root/dv/tests/ldsp_tests.list" | awk -v t="$test" '$1 == t {print ($2 == "" ? 1 : $2); exit}')
      (cd "$work" && ldsp_with_core timeout "$limit" "$bin/Vldsp_tb" +TEST="$test" +verilator+seed+"${seed:-1}" \
        +verilator+rand+reset+2 +sram_seed="${seed:-1}") > "$work/$test.log" 2>&1
      status=$?
      [ $status -eq 0 ] && ! grep -q "TEST $test PASS" "$work/$test.log" && status=1
      grep -q "unknown test" "$work/$test.log" && status=127
    fi

    # classify, a missing executable meaning a failed build
    if [ $status -eq 124 ]; then
      result=timeout
    elif ! find "$bin" -type f -perm -u+x -name 'V*' 2> /dev/null | grep -q .; then
      result=no-build
    elif [ $status -eq 127 ]; then
      result=no-test
    elif [ $status -ne 0 ]; then
      result=killed
    fi
    [ "$result" = survived ] || break
  done
  [ $ran -eq 1 ] || result=no-test
  echo "$result $id ${SECONDS}s $test"
}

# The top-level testbench of a copy, of which only the executable is kept
build_copy() {  # folder
  local status
  ldsp_build_tb "$1" 4
  status=$?
  find "$1" -maxdepth 1 -type f ! -name Vldsp_tb -delete
  return $status
}

# Once a row has its verdict, its copy of the tree and its objects are deleted
# and only its logs are kept.
row() {  # id
  local work=$build/mutants/$1
  mutant "$1"
  rm -rf "$work/tree" "$work/tb"
  find "$work" -mindepth 2 -maxdepth 2 -type d -name 'obj*' -exec rm -rf {} +
}

run() {
  local out=$build/results/mutants.txt result id time test failed=0 waived joined order
  mkdir -p "$build/results" "$build/mutants"
  : > "$out"
  rm -f "$build/mutants/killers.new"
  if [ ! -f "$table" ]; then
    echo "FAIL mutant_table" | tee -a "$out"
    return 1
  fi
  export -f row mutant build_copy ldsp_verilator_flags ldsp_build_tb ldsp_with_core ldsp_with_token
  export helper table build root limit ldsp_cover_waivers ldsp_uncovered_units

  # The table must keep thirty rows that are run and at most two waived.
  waived=$(awk -F'\t' '/^[0-9]/ && $10 == "waived"' "$table" | wc -l)
  joined=$(awk -F'\t' '/^[0-9]/ && $10 ~ /^(joined|equivalent)$/' "$table" | wc -l)
  if [ "$waived" -gt 2 ] || [ "$joined" -ne 30 ]; then
    echo "FAIL mutant_table: $joined rows are run and $waived waived, where 30 and at most 2 are required" \
      | tee -a "$out"
    failed=1
  fi
  awk -F'\t' '/^[0-9]/ && $10 !~ /^(joined|equivalent)$/ { print $10, $1, $9 }' "$table"

  # A row whose old line has changed no longer applies. A run row fails below
  # when its copy is made, and a row that is not run fails here.
  while read -r id status file; do
    case $status in
      joined | equivalent) ;;
      *)
        echo "gone $id: its old line is no longer in $file, so the row must leave the table and be redrawn"
        echo "FAIL mutant_$id" >> "$out"
        failed=1
        ;;
    esac
  done < <(/usr/bin/python3 -c "$helper" missing "$table" "$root")

  # The MAC testbench first, then the top-level rows and proofs, because they
  # take longest. A MAC copy spends minutes in Verilator alone.
  order=$(awk -F'\t' -v only=" $* " '/^[0-9]/ && $10 ~ /^(joined|equivalent)$/ && (only == "  " || index(only, " " $1 " ")) {
            print $9 ~ /vmac/ ? 0 : (($9 !~ /^dv\/unit/ || $10 == "equivalent") ? 1 : 2), $1 }' "$table" \
    | sort -s -k1,1n | cut -d' ' -f2)

  SECONDS=0
  while read -r result id time test; do
    echo "$result $id $time $test"
    [ "$result" = killed ] && echo "$id $test" >> "$build/mutants/killers.new"
    if [ "$result" = killed ] || [ "$result" = equivalent ]; then
      echo "PASS mutant_$id" >> "$out"
    elif [ "$result" = survived ] && sed 's/[[:space:]]*#.*//' "$root/dv/tests/known_fail.list" \
         2> /dev/null | grep -qx "mutant_$id"; then
      echo "KNOWN mutant_$id" >> "$out"
    else
      echo "FAIL mutant_$id" >> "$out"
      failed=1
    fi
  done < <(echo "$order" | xargs -r -P "$jobs" -n 1 bash -c 'row "$0"')
  echo "mutants done in ${SECONDS}s"

  # killing tests of this run ahead of older ones
  cat "$build/mutants/killers.new" "$build/mutants/killers.txt" 2> /dev/null | awk '!seen[$1]++' \
    > "$build/mutants/killers.tmp"
  mv "$build/mutants/killers.tmp" "$build/mutants/killers.txt"
  rm -f "$build/mutants/killers.new"
  return $failed
}

case ${1:-} in
  draw)
    shift
    draw "${1:-loughor-mutants-1}" "${@:2}"
    ;;
  run)
    shift
    run "$@"
    ;;
  *)
    echo "usage: $0 draw [SEED [FILE...]] | run [ID...]" >&2
    exit 2
    ;;
esac
