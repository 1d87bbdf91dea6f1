#!/usr/bin/env bash
# ============================================================================
# run.sh : run the proofs, or prove that each planted fault fails
# ============================================================================
#
# Usage: dv/formal/run.sh proofs [PROOF...]
#        dv/formal/run.sh faults [FAULT... | sim]
#
# A proof is <sby file>/<task>, or <sby file> without tasks. Every run has its
# own time limit, and anything but PASS fails a proof. A fault is a row of
# dv/formal/faults.tsv, applied to a copy of rtl/ under the build folder, and
# anything but FAIL from its proof leaves it uncaught. A row whose proof is
# sim:<target> [VARIABLE=value...]:<assertion> is applied to a copy of the
# whole tree instead, and is caught only when that make command fails there
# with the assertion failing in one of its logs. The word sim selects every
# such row. FORMAL_JOBS runs are started side by side, and each sby run keeps
# to one process per engine.

set -euo pipefail
cd "$(dirname "$0")/../.."

out=${FORMAL_BUILD:-build/formal}
limit=${FORMAL_TIMEOUT:-240}
jobs=${FORMAL_JOBS:-$(($(nproc) / 2))}
((jobs >= 1)) || jobs=1

# Selection network: rank lemmas of each candidate, then each survivor
list_sort=""
for i in $(seq 0 15); do list_sort+=" list_sort/l$i"; done
for k in $(seq 0 7); do list_sort+=" list_sort/r$k"; done

proofs=${FORMAL_PROOFS:-"$list_sort fifo/d4w3 fifo/d3w2 ratrec_combine sched_endq/d4 sched_endq/d8 sched_enum sched_scan
                        ownership/ue ownership/scan sc_leaf/prove sc_leaf/cover crc_walk/prove crc_walk/cover
                        crc_queue/contract crc_queue/walk crc_queue/fill crc_queue/walk_fill"}
table=dv/formal/faults.tsv
fault_depth=${FORMAL_FAULT_DEPTH:-10}
sim_limit=${FORMAL_SIM_TIMEOUT:-1800}
seed=${FORMAL_SEED:-7}

# Time limits above FORMAL_TIMEOUT. The lemma tasks of the selection network
# are the longest runs, about two minutes each on a loaded machine, and get
# some room above the common limit. A fault run of ratrec_combine unrolls the
# full-size unit for ten cycles and took over four minutes on a loaded machine.
# The leaf and walk proofs took about 100 s in a CI run beside one layout and
# 200 s to over 240 s beside three.
declare -A long_limit=([ratrec_combine]=$((limit * 2)) [sc_leaf/prove]=$((limit * 2)) [sc_leaf/cover]=$((limit * 2))
                       [crc_walk/prove]=$((limit * 2)) [crc_walk/cover]=$((limit * 2)))
for i in $(seq 0 15); do long_limit[list_sort/l$i]=$((limit * 3 / 2)); done

# Base-case depths above FORMAL_FAULT_DEPTH. A fault in the CRC queue shows
# only once a leaf of 13 visits has been followed by several short ones, and
# a fault in the leaf spacing once a leaf has followed another.
declare -A long_fault_depth=([crc_queue/contract]=24 [crc_queue/walk]=32 [crc_walk/prove]=20)

# Runs the command once per word of $2 with at most $jobs at a time
run_parallel() {
  local command=$1 item
  for item in $2; do
    while (($(jobs -rp | wc -l) >= jobs)); do
      wait -n || true
    done
    $command "$item" &
  done
  wait || true
}

# One proof in folder $1 (a tree holding rtl/ and dv/formal/), work in $2.
# Prints status, engine, kind of result and seconds.
run_proof() {
  local tree=$1 work=$2 proof=$3 file task config engine mode depth status start kind
  local allowed=${long_limit[$proof]:-$limit}
  file=${proof%%/*}
  task=${proof#"$file"}
  task=${task#/}
  config=$(cd "$tree" && sby --dumpcfg "dv/formal/$file.sby" $task)
  engine=$(sed -n '/^\[engines\]/{n;p}' <<<"$config")
  mode=$(sed -n 's/^mode //p' <<<"$config")
  depth=$(sed -n 's/^depth //p' <<<"$config")
  work=$(realpath -m "$work")
  rm -rf "$work"
  mkdir -p "$(dirname "$work")"
  start=$SECONDS
  (cd "$tree" && timeout "$allowed" sby -f "dv/formal/$file.sby" -d "$work" $task) > "$work.log" 2>&1 ||
    true
  status=$(cat "$work/status" 2>/dev/null | cut -d' ' -f1 || true)
  grep -q 'DONE' "$work.log" || status=TIMEOUT
  case $mode in
    bmc) kind="bounded, depth $depth" ;;
    prove) if grep -q 'successful proof by k-induction' "$work.log"; then
             kind="unbounded, k-induction depth $depth"
           else
             kind="unbounded"
           fi ;;
    cover) kind="cover, depth $depth" ;;
    *) kind="mode $mode" ;;
  esac
  echo "${status:-ERROR}|$engine|$kind|$((SECONDS - start))"
}

case ${1:-} in
  proofs)
    shift
    [[ $# -gt 0 ]] && proofs="$*"
    start=$SECONDS
    mkdir -p "$out"

    # Each run leaves one result line, and the lines are printed in list order
    prove_one() {
      local proof=$1 work
      work=$out/${proof/\//-}
      rm -f "$work.result"
      run_proof . "$work" "$proof" > "$work.result" 2>&1 || true
    }
    run_parallel prove_one "$proofs"

    failed=0
    for proof in $proofs; do
      work=$out/${proof/\//-}
      IFS='|' read -r status engine kind seconds < "$work.result" || status=ERROR
      if [[ $status == PASS ]]; then
        echo "formal: $proof PASS ($engine, $kind, ${seconds} s)"
      else
        failed=$((failed + 1))
        echo "formal: $proof ${status:-ERROR} ($engine, ${seconds:-?} s), see $work.log"
        grep -h 'failed assertion' "$work.log" | sed 's/^.*summary: */  /' | sort -u || true
      fi
    done
    echo "formal: $(wc -w <<<"$proofs") proofs, $failed failed, $jobs side by side, $((SECONDS - start)) s"
    [[ $failed -eq 0 ]]
    ;;

  faults)
    shift

    # One simulation fault in the copy $1, for row $2 with proof $3. A build
    # error, a time-out or a failure without the assertion is not a catch.
    run_sim() {
      local tree=$1 name=$2 target assertion status start fired first words
      target=${3#sim:}
      assertion=${target#*:}
      target=${target%%:*}
      read -r -a words <<< "$target"
      start=$SECONDS
      env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS -u MAKEOVERRIDES \
        timeout -k 10 "$sim_limit" make -C "$tree" --no-print-directory BUILD=build SEED="$seed" \
        TOP_JOBS=1 CORE_JOBS=1 TOP_STOP_ON_FAIL=1 CORE_STOP_ON_FAIL=1 "${words[@]}" > "$tree/sim.log" 2>&1 &&
        status=0 || status=$?
      fired=$(grep -rlsF --include='*.log' -- ": $assertion failed" "$tree/sim.log" "$tree/build" || true)
      first=$(grep -m 1 -hE '%Error|ERROR|FAIL' "$tree/sim.log" || true)

      # Logs stay, objects go
      find "$tree/build" "$tree/model/build" -type f ! -name '*.log' -delete 2> /dev/null || true

      if ((status == 124 || status == 137)); then
        echo "formal-faults: $name NOT CAUGHT, $target ran past ${sim_limit} s"
      elif ((status == 0)); then
        echo "formal-faults: $name NOT CAUGHT, $target passed, see $tree/sim.log"
      elif [[ -n $fired ]]; then
        echo "formal-faults: $name caught by $target ($assertion, $((SECONDS - start)) s)"
      else
        echo "formal-faults: $name NOT CAUGHT, $target failed without $assertion: ${first:0:120}"
      fi
    }

    # One fault in its own copy, leaving its result line in the copy
    try_fault() {
      local name=$1 proof file old new tree sby_file depth status engine kind seconds caught
      IFS=$'\t' read -r name proof file old new < <(awk -F'\t' -v n="$name" '$1 == n' "$table")
      tree=$out/faults/$name
      rm -f "$tree.result"
      rm -rf "$tree"
      if [[ $proof == sim:* ]]; then
        mkdir -p "$tree"
        rsync -a --exclude=/.git --exclude=/build --exclude=/model/build --exclude=/model/bng_model ./ "$tree/"
      else
        mkdir -p "$tree/dv"
        cp -r rtl "$tree/rtl"
        cp -r dv/formal "$tree/dv/formal"
      fi
      if [[ $(grep -cF -- "$old" "$tree/$file") -ne 1 ]]; then
        echo "formal-faults: $name NOT APPLIED, the text is not once in $file" > "$tree.result"
        return
      fi
      OLD=$old NEW=$new perl -pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$tree/$file"
      if [[ $proof == sim:* ]]; then
        run_sim "$tree" "$name" "$proof" > "$tree.result"
        return
      fi

      # The base case of a k-induction proof is deepened in the copy, so that
      # the fault shows as a counterexample from reset
      sby_file=$tree/dv/formal/${proof%%/*}.sby
      depth=${long_fault_depth[$proof]:-$fault_depth}
      if grep -qE '^([a-z0-9_]+: )?smtbmc' "$sby_file" && grep -qE '^([a-z0-9_]+: )?mode prove' "$sby_file"; then
        sed -i -E "s/^(([a-z0-9_]+: )?depth) [0-9]+$/\1 $depth/" "$sby_file"
      fi
      IFS='|' read -r status engine kind seconds < <(run_proof "$tree" "$tree/work" "$proof") ||
        status=ERROR
      caught=$(grep -h 'failed assertion' "$tree/work.log" | sed -E 's/.*\.([A-Za-z0-9]+) at .*/\1/' |
               sort -u | paste -sd, - || true)

      # abc pdr can find a counterexample that yosys-witness then fails to
      # convert, which sby reports as an error after the engine's FAIL
      if [[ $status == ERROR ]] && grep -q 'summary: engine_0 (abc pdr) returned FAIL' "$tree/work.log"; then
        status=FAIL
        caught=${caught:-no trace written}
      fi

      if [[ $status == FAIL && -n $caught ]]; then
        echo "formal-faults: $name caught by $proof ($caught, ${seconds} s)" > "$tree.result"
      else
        echo "formal-faults: $name NOT CAUGHT, $proof gave $status, see $tree/work.log" > "$tree.result"
      fi
    }

    names=""
    while IFS=$'\t' read -r name proof _; do
      [[ -z $name || $name == \#* ]] && continue
      if [[ $# -gt 0 && " $* " != *" $name "* ]]; then
        [[ " $* " == *" sim "* && $proof == sim:* ]] || continue
      fi
      names+=" $name"
    done < "$table"
    mkdir -p "$out/faults"
    run_parallel try_fault "$names"

    failed=0
    for name in $names; do
      line=$(cat "$out/faults/$name.result" 2>/dev/null || echo "formal-faults: $name NOT RUN")
      echo "$line"
      [[ $line == *" caught by "* ]] || failed=$((failed + 1))
    done
    echo "formal-faults: $(wc -w <<<"$names") faults, $failed not caught"
    [[ -n $names && $failed -eq 0 ]]
    ;;

  *)
    echo "usage: $0 proofs [PROOF...] | faults [FAULT...]" >&2
    exit 2
    ;;
esac
