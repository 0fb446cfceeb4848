# OBJECT CACHE
# Every testbench is verilated from paths relative to its tree and without
# output groups, so Verilator writes the same C++ files for every copy of the
# tree and a mutant recompiles only the files of the code it changes.
if command -v ccache > /dev/null; then
  export OBJCACHE=$root/dv/scripts/objcache.sh CCACHE_NOHASHDIR=1
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${BUILD:-build}")/ccache}
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-1G}
fi

# The test process of the top-level testbench is about 18 MB of C++, which takes
# many minutes to optimize, and each run is short. The generated makefiles
# assign their own levels, so these go in as make command-line variables.
export OPT_FAST=${OPT_FAST:--O0} OPT_SLOW=${OPT_SLOW:--O0}
case " ${MAKEFLAGS:-} " in
  *" OPT_FAST="*) ;;
  *) export MAKEFLAGS="${MAKEFLAGS:-} OPT_FAST=$OPT_FAST OPT_SLOW=$OPT_SLOW" ;;
esac

# COVERAGE
# With LDSP_COVERAGE=1 every run is instrumented and writes its own data file,
# which make coverage merges. The netlist check of dv/unit/tmr runs no
# Verilator model, and dv/unit/iss runs only the reference model. The MAC
# testbench is built without coverage because its instrumented build alone
# takes longer than CI allows, and the top-level tests already reach every line
# and branch of the MAC files.
ldsp_cover_waivers=dv/coverage/ldsp_coverage.vlt
ldsp_uncovered_units="iss tmr vmac"

# Verilator options of one unit testbench, or of the top level with "top"
ldsp_verilator_flags() {
  local flags="--output-groups 0"
  if [ "${LDSP_COVERAGE:-0}" = 1 ] && ! grep -qw "$1" <<< "$ldsp_uncovered_units"; then
    flags="$flags --coverage-line --coverage-user $ldsp_cover_waivers"
  fi
  echo "$flags"
}

# Builds the top-level testbench of the tree in the current folder into OUT.
ldsp_build_tb() {  # OUT JOBS
  local out=$1 jobs=$2 extra=()
  if [ "${LDSP_COVERAGE:-0}" = 1 ]; then
    extra=(dv/bind/ldsp_cover.sv)
  fi
  # shellcheck disable=SC2046
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
    --x-initial unique --x-assign unique -O2 -j "$jobs" $(ldsp_verilator_flags top) \
    --top-module ldsp_tb -f rtl/ldsp_core.f -f dv/ldsp_tb.f "${extra[@]}" -Mdir "$out" -o Vldsp_tb
}

# CORE TOKENS
# ci.sh runs the tests, the proofs and the mutants side by side and passes a
# pipe of one token per core in LDSP_TOKENS. Every run holds a token, so the
# machine is never oversubscribed and no wall-clock limit is spent waiting for
# a core. Without the pipe the command runs at once.
ldsp_with_token() {  # pipe command...
  local pipe=$1 fd token status
  shift
  if [ -z "$pipe" ] || [ ! -p "$pipe" ]; then
    "$@"
    return
  fi
  exec {fd}<> "$pipe"
  read -r -n 1 -u "$fd" token
  "$@"
  status=$?
  printf '%s' "${token:-x}" >&"$fd"
  exec {fd}>&-
  return $status
}

ldsp_with_core() {  # command...
  ldsp_with_token "${LDSP_TOKENS:-}" "$@"
}
