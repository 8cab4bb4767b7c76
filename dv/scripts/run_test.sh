#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
seed=1
image=""
out=""
verilator=0
build_only=0
while getopts "bvn:i:o:" option; do
  case $option in
    b) build_only=1; verilator=1 ;;
    v) verilator=1 ;;
    n) seed=$OPTARG ;;
    i) image=$(realpath "$OPTARG") ;;
    o) out=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [ $# -lt 1 ] && [ $build_only = 0 ]; then
  echo "usage: $0 [-v] [-n SEED] [-i IMAGE] [-o DIR] TEST [+PLUSARG ...]" >&2
  echo "       $0 -b" >&2
  echo "  TEST runs dv/tests/cases/TEST.s with the plusargs of TEST.args" >&2
  echo "  -v uses Verilator, -i runs a ready image, -b only builds for Verilator" >&2
  exit 2
fi

model=("$root"/dv/model/nd_*.c)

# VERILATOR BUILD
# Runs share one build. It is made under a lock and its binary is replaced
# by a rename, so that runs already going keep theirs. The lock is held only
# to compare dates when the build is current.
objects=$root/build/tb/verilator
binary=$objects/tb_top.run
verilator_build() {
  mkdir -p "$objects"
  exec 9> "$objects/.lock"
  flock 9
  # Sources are compared with the start of the last build, so that a file
  # changed while it ran is built again.
  local stamp=$objects/.started
  local sources
  sources=$(find "$root/rtl" "$root/dv/tb" "$root/dv/bfm" "$root/dv/model" -newer "$stamp" \
    \( -name '*.sv' -o -name '*.svh' -o -name '*.c' -o -name '*.h' -o -name '*.f' \) 2>/dev/null \
    | head -1 || true)
  if [ ! -x "$binary" ] || [ ! -f "$stamp" ] || [ -n "$sources" ]; then
    touch "$stamp.new"
    # The model is C, so it is compiled apart and linked as a library.
    mkdir -p "$objects/model"
    rm -f "$objects/model/"*.o "$objects/libndmodel.a"
    for source in "${model[@]}"; do
      gcc -O2 -c "$source" -o "$objects/model/$(basename "$source" .c).o"
    done
    ar rcs "$objects/libndmodel.a" "$objects/model/"*.o
    # Line, branch and cover-point counts, the bound checkers and a random
    # start state are built in, so every run leaves its own coverage.dat.
    verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --assert -O2 \
      --coverage-line --coverage-user --x-assign unique --x-initial unique \
      -F "$root/rtl/nd_top.f" -F "$root/dv/tb/checkers.f" -F "$root/dv/tb/cover.f" \
      -F "$root/dv/tb/tb.f" "$objects/libndmodel.a" \
      --top-module tb_top -Mdir "$objects" -j "$(nproc)" \
      > "$objects/build.log" 2>&1 || { tail -20 "$objects/build.log"; exit 1; }
    cp "$objects/Vtb_top" "$binary.new"
    mv -f "$binary.new" "$binary"
    mv -f "$stamp.new" "$stamp"
  fi
  flock -u 9
}

if [ $build_only = 1 ]; then
  verilator_build
  exit 0
fi

test=$1
shift

cases=$root/dv/tests/cases
out=$(realpath -m "${out:-$root/build/tb/$test}")
mkdir -p "$out"

# PROGRAM
# A test NAME-VARIANT without its own program runs NAME.s with its own
# settings.
program=$test
[ -f "$cases/$program.s" ] || program=${test%-*}
if [ -z "$image" ]; then
  python3 "$root/dv/scripts/ndasm.py" "$cases/$program.s" -o "$out/$program.img" \
    -m "$out/$program.map"
  image=$out/$program.img
fi

# Settings may name a label as @label, replaced by its address.
settings=()
if [ -f "$cases/$test.args" ]; then
  text=$(sed 's/#.*//' "$cases/$test.args" | tr '\n' ' ')
  while [[ $text =~ @([A-Za-z_][A-Za-z0-9_]*) ]]; do
    label=${BASH_REMATCH[1]}
    address=$(awk -v name="$label" '$1 == name { print $2 }' "$out/$program.map")
    [ -n "$address" ] || { echo "$test: no label $label in $program.s" >&2; exit 2; }
    text=${text//@$label/$address}
  done
  read -r -a settings <<< "$text"
fi

# DEBUG SCRIPT
# +DBG=FILE names a script in the cases folder. Its labels (@label, as in the
# settings) are replaced by 0x and the address, into a copy beside the log.
map=$out/$program.map
[ -f "$map" ] || map=${image%.img}.map
resolve_script() {
  local name=$1
  local source=$cases/$name
  [ -f "$source" ] || source=$name
  [ -f "$source" ] || { echo "$test: no debug script $name" >&2; exit 2; }
  local text
  text=$(cat "$source")
  while [[ $text =~ @([A-Za-z_][A-Za-z0-9_]*) ]]; do
    local label=${BASH_REMATCH[1]}
    local address
    address=$([ -f "$map" ] && awk -v name="$label" '$1 == name { print $2 }' "$map")
    [ -n "$address" ] || { echo "$test: no label $label for $name" >&2; exit 2; }
    text=${text//@$label/0x$address}
  done
  printf '%s\n' "$text" > "$out/$(basename "$name")"
  echo "+DBG=$out/$(basename "$name")"
}
arguments=()
for word in "${settings[@]}" "$@"; do
  case $word in
    +DBG=*) word=$(resolve_script "${word#+DBG=}") || exit 2 ;;
  esac
  arguments+=("$word")
done

plusargs=(+TEST="$test" +IMAGE="$image" +SEED="$seed" "${arguments[@]}")
log=$out/sim.log

# RUN
# The project simulator's command comes from the environment or from the
# tool settings of the Makefile.
if [ $verilator = 1 ]; then
  verilator_build
  rm -f "$out/coverage.dat"
  (cd "$out" && "$binary" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+error+limit+1000 "${plusargs[@]}") \
    > "$log" 2>&1 && status=0 || status=$?
else
  simvar() {
    printf 'include %s\nvalue:\n\t@echo %s\n' "$root/tools/tools.mk" "$1" | make --no-print-directory -s -f -
  }
  sim_run=${SIM_RUN:-$(simvar '$(SIM_RUN)')}
  sim_top=${SIM_TOP:-$(simvar '$(SIM_TOP)')}
  sim_seed=${SIM_SEED:-$(simvar '$(SIM_SEED)')}
  random_init=$(simvar "\$(call SIM_RANDOM_INIT,$seed,nd_top)")
  # shellcheck disable=SC2086
  (cd "$out" && $sim_run -F "$root/rtl/nd_top.f" -F "$root/dv/tb/checkers.f" \
    -F "$root/dv/tb/tb.f" "${model[@]}" \
    $sim_top tb_top $sim_seed "$seed" $random_init "${plusargs[@]}") > "$log" 2>&1 \
    && status=0 || status=$?
fi

# VERDICT
# A run counts as passed only with its own summary line, no failed check and
# a clean exit.
summary=$(grep -E "^$test: [0-9]+ passed, [0-9]+ failed$" "$log" | tail -1 || true)
if [ -z "$summary" ]; then
  tail -20 "$log"
  echo "$test: 0 passed, 1 failed"
  exit 1
fi
grep -E "^(\[[0-9]+\] )?(ERROR|FATAL|%Error|%Fatal)" "$log" | head -10 || true
# Verilator exits with 0 after a failed assertion under its error limit, so
# its error messages are counted too.
errors=0
if [ $verilator = 1 ]; then
  errors=$(grep -cE "^(\[[0-9]+\] )?%(Error|Fatal)" "$log" || true)
fi
echo "$summary"
failed=$(echo "$summary" | sed -E 's/.* ([0-9]+) failed$/\1/')
[ "$status" = 0 ] && [ "$failed" = 0 ] && [ "$errors" = 0 ]
