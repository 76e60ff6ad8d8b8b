#!/usr/bin/env bash
# Build and run a testbench in Poppy ("sim", the team's simulator) or Verilator.
# usage: sim.sh build sim|verilator MODEL_DIR TOP FILE_LIST [C_FILE...] [-GNAME=VALUE...] [+define+NAME...]
#        sim.sh run sim|verilator MODEL_DIR TOP SEED FILE_LIST [C_FILE...] [-G...] [+define+...] [+PLUSARG...]
# A run takes the row's whole line; Verilator keeps only the plusargs, Poppy compiles again.
# +RANDOM_START=MODULE starts every variable under MODULE from a value drawn from the seed.
set -euo pipefail

step=$1
simulator=$2
model=$3
top=$4
shift 4
seed=""
if [[ "$step" == run ]]; then
  seed=$1
  shift
fi
file_list=$1
shift

c_files=()
plusargs=()
params=()
defines=()
random_start=""
for word in "$@"; do
  case "$word" in
    +RANDOM_START=*) random_start=${word#+RANDOM_START=} ;;
    +define+*) defines+=("$word") ;;
    +*) plusargs+=("$word") ;;
    -G*) params+=("$word") ;;
    *) c_files+=("$word") ;;
  esac
done

mkdir -p "$model"
root=$(pwd)
c_include=(-I"$root/sw/include" -I"$root/dv/model")
jobs=${SIM_BUILD_JOBS:-$(nproc)}
# Extra Verilator options of a build, such as the coverage counters
read -r -a verilator_extra <<<"${SIM_VERILATOR_OPTIONS:-}"

# Poppy starts a simulation thread per core unless told otherwise. With one run
# per core, as the test runner schedules them, those threads only contend: the
# reduced strided layer took 104 CPU-s on one thread and 140 on eight over two cores.
# Its compiler also starts a thread per core but one, which compiles in the
# background while the run goes on: with one run per core, capping them too
# took the reduced depthwise layer from 71-81 to 56-58 CPU-seconds on eight cores.
poppy_threads=()
if [[ "${SIM_THREADS:-0}" -gt 0 ]]; then
  poppy_threads=(--threads "$SIM_THREADS" --build-threads "$SIM_THREADS")
fi

# A Poppy run compiles the row's C files again unless the build left them in a
# library, which saves about 2 of the 4 CPU-seconds of a short top-level run.
# The library is built as Poppy builds it (cc -w -O1), with the standard svdpi.h.
dpi_library="$model/dpi"

# SIM_FIRST_FAILURE=1 ends a Poppy run at its first error or failed assertion.
# The mutant runs set it, because that first failure already kills the mutant.
poppy_stop=()
if [[ "${SIM_FIRST_FAILURE:-0}" -eq 1 ]]; then
  poppy_stop=(--stop-after-errors 1)
fi

case "$simulator:$step" in
  sim:build | poppy:build)
    # Poppy compiles the design at every run in a few seconds; this catches a compile
    # error once, and compiles the C files once for every run of the build
    rm -f "$dpi_library.so"
    library=()
    if [[ ${#c_files[@]} -gt 0 ]]; then
      cc -w -O1 -shared -fPIC -I"$(verilator --getenv VERILATOR_ROOT)/include/vltstd" "${c_include[@]}" \
        -o "$dpi_library.so" "${c_files[@]}"
      library=(-sv_lib "$dpi_library")
    fi
    poppy elab --top "$top" "${params[@]}" "${defines[@]}" -f "$file_list" "${library[@]}"
    ;;
  sim:run | poppy:run)
    start_options=()
    if [[ -n "$random_start" ]]; then
      start_options=(--two-state=random:"$seed" --two-state-module "$random_start")
    fi
    c_sources=(--c-include "$root/sw/include" --c-include "$root/dv/model" "${c_files[@]}")
    if [[ ${#c_files[@]} -gt 0 && -f "$dpi_library.so" ]]; then
      c_sources=(-sv_lib "$dpi_library")
    fi
    poppy sim "${poppy_threads[@]}" "${poppy_stop[@]}" --top "$top" --seed "$seed" \
      "${start_options[@]}" "${params[@]}" "${defines[@]}" -f "$file_list" "${c_sources[@]}" \
      "${plusargs[@]}" +SEED="$seed"
    ;;
  verilator:build)
    # Split long functions and keep wide copies as loops: the C++ compile of the
    # full top took a third less CPU time with these three options. SIM_OPTIMIZE=0
    # compiles the C++ at -O0, which halved the coverage build of unit-cmd (242 to
    # 119 CPU-s), for a build whose runs take a second. The code that runs once
    # (constructors, initial values: Verilator's "slow" files) is always compiled
    # at -O0, as Verilator's own makefile does: at -O1 it took 409 of the full top's
    # CPU-seconds and at -O0 44, and its rows ran in the same time.
    optimize=-O${SIM_OPTIMIZE:-1}
    verilator --binary --timing --assert -O2 -j "$jobs" \
      -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
      --output-split-cfuncs 3000 --expand-limit 8 --reloop-limit 8 \
      --x-assign unique --x-initial unique "${verilator_extra[@]}" \
      --top-module "$top" -Mdir "$model/obj" \
      -CFLAGS "${c_include[*]}" \
      -MAKEFLAGS "OPT_FAST=$optimize" -MAKEFLAGS "OPT_GLOBAL=$optimize" -MAKEFLAGS "OPT_SLOW=-O0" \
      "${params[@]}" "${defines[@]}" -f "$file_list" "${c_files[@]}"
    ;;
  verilator:run)
    # Verilator starts every run from random values, whatever RANDOM_START says
    "$model/obj/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 "${plusargs[@]}" +SEED="$seed"
    ;;
  *)
    echo "sim.sh: unknown simulator or step $simulator $step" >&2
    exit 2
    ;;
esac
