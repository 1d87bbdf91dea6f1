#!/usr/bin/env bash
# ============================================================================
# run.sh : run the proofs, or prove that each planted fault fails
# ============================================================================
#
# Usage: dv/formal/run.sh proofs [PROOF...]
#        dv/formal/run.sh faults [FAULT...]
#
# A proof is <sby file>/<task>, or <sby file> without tasks. Every run has its
# own time limit, and anything but PASS fails a proof. A fault is a row of
# dv/formal/faults.tsv, applied to a copy of rtl/ under the build folder, and
# anything but FAIL from its proof leaves it uncaught.

set -euo pipefail
cd "$(dirname "$0")/../.."

out=${FORMAL_BUILD:-build/formal}
limit=${FORMAL_TIMEOUT:-240}
proofs=${FORMAL_PROOFS:-"fifo/d4w3 fifo/d3w2 ratrec_combine sched_endq/d4 sched_endq/d8 ownership sc_leaf/prove
                        sc_leaf/cover"}
table=dv/formal/faults.tsv
fault_depth=${FORMAL_FAULT_DEPTH:-10}

# One proof in folder $1 (a tree holding rtl/ and dv/formal/), work in $2.
# Prints status, engine, kind of result and seconds.
run_proof() {
  local tree=$1 work=$2 proof=$3 file task config engine mode depth status start kind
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
  (cd "$tree" && timeout "$limit" sby -f "dv/formal/$file.sby" -d "$work" $task) > "$work.log" 2>&1 ||
    true
  status=$(cat "$work/status" 2>/dev/null | cut -d' ' -f1 || true)
  grep -q 'DONE' "$work.log" || status=TIMEOUT
  case $mode in
    bmc) kind="bounded, depth $depth" ;;
    prove) if grep -q 'successful proof by k-induction' "$work.log"; then
             kind="k-induction, depth $depth"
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
    failed=0
    for proof in $proofs; do
      IFS='|' read -r status engine kind seconds < <(run_proof . "$out/${proof/\//-}" "$proof") ||
        status=ERROR
      if [[ $status == PASS ]]; then
        echo "formal: $proof PASS ($engine, $kind, ${seconds} s)"
      else
        failed=$((failed + 1))
        echo "formal: $proof $status ($engine, ${seconds} s), see $out/${proof/\//-}.log"
        grep -h 'failed assertion' "$out/${proof/\//-}.log" | sed 's/^.*summary: */  /' | sort -u || true
      fi
    done
    echo "formal: $(wc -w <<<"$proofs") proofs, $failed failed"
    [[ $failed -eq 0 ]]
    ;;

  faults)
    shift
    failed=0
    count=0
    while IFS=$'\t' read -r name proof file old new; do
      [[ -z $name || $name == \#* ]] && continue
      [[ $# -gt 0 && " $* " != *" $name "* ]] && continue
      count=$((count + 1))
      tree=$out/faults/$name
      rm -rf "$tree"
      mkdir -p "$tree/dv"
      cp -r rtl "$tree/rtl"
      cp -r dv/formal "$tree/dv/formal"
      if [[ $(grep -cF -- "$old" "$tree/$file") -ne 1 ]]; then
        failed=$((failed + 1))
        echo "formal-faults: $name NOT APPLIED, the text is not once in $file"
        continue
      fi
      OLD=$old NEW=$new perl -pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$tree/$file"

      # The base case of a k-induction proof is deepened in the copy, so that
      # the fault shows as a counterexample from reset
      sby_file=$tree/dv/formal/${proof%%/*}.sby
      if grep -q '^smtbmc' "$sby_file" && grep -qE '^([a-z0-9]+: )?mode prove' "$sby_file"; then
        sed -i -E "s/^(([a-z0-9]+: )?depth) [0-9]+$/\1 $fault_depth/" "$sby_file"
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
        echo "formal-faults: $name caught by $proof ($caught, ${seconds} s)"
      else
        failed=$((failed + 1))
        echo "formal-faults: $name NOT CAUGHT, $proof gave $status, see $tree/work.log"
      fi
    done < "$table"
    echo "formal-faults: $count faults, $failed not caught"
    [[ $count -gt 0 && $failed -eq 0 ]]
    ;;

  *)
    echo "usage: $0 proofs [PROOF...] | faults [FAULT...]" >&2
    exit 2
    ;;
esac
