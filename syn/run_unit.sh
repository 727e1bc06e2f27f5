#!/usr/bin/env bash
# Synthesize and time one unit: run_unit.sh UNIT BUILD OUT_DIR TIMEOUT_SECONDS
# UNIT is a module name, with a .tx suffix for the TX instance of a shared unit.
# Environment: HUM_LIBS, HUM_MACRO_LIBS and HUM_LEFS, as for syn/synth.tcl and syn/sta.tcl.
set -euo pipefail

export HUM_UNIT=$1
export HUM_TOP=${1%.tx}
export HUM_BUILD=$2
export HUM_OUT=$3
limit=$4
export HUM_ABC_CONSTR=syn/abc.constr
export TMPDIR=/tmp

rm -rf "$HUM_OUT"
mkdir -p "$HUM_OUT"

# Each step leaves its exit status and run time, so the table can tell a
# failure or a timeout from a result.
step() {
  local name=$1
  shift
  local start=$SECONDS
  local rc=0
  timeout "$limit" "$@" >"$HUM_OUT/$name.out" 2>&1 || rc=$?
  echo "$rc $((SECONDS - start))" >"$HUM_OUT/$name.status"
  if [ "$rc" -ne 0 ]; then
    if [ "$rc" -eq 124 ]; then
      echo "$HUM_BUILD $HUM_UNIT: $name timed out after $limit s" >&2
    else
      echo "$HUM_BUILD $HUM_UNIT: $name failed with exit $rc, see $HUM_OUT/$name.out" >&2
    fi
    exit "$rc"
  fi
}

step synth yosys -q -l "$HUM_OUT/synth.log" -c syn/synth.tcl
step sta openroad -no_init -no_splash -exit syn/sta.tcl
