#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
#
# Usage: dv/mutants/run.sh [ID...]
#
# Settings come from dv/mutants/mutants.mk through the environment. With IDs,
# only those rows run.

set -euo pipefail
cd "$(dirname "$0")/../.."

table=$MUTANT_TABLE
out=$MUTANT_BUILD
jobs=$MUTANT_JOBS
limit=$MUTANT_TIMEOUT
seed=$MUTANT_SEED_RUN
snapshot=$out/snapshot
main_build=$MUTANT_MAIN_BUILD
eqy_jobs=${MUTANT_EQY_JOBS:-$jobs}

# Results of make test on this tree and seed, used in place of the
# unmutated runs when set
base_from=${MUTANT_BASE_FROM:-}

# Each copy runs its tests one at a time and stops at the first failure,
# because the mutant runs already fill every core
test_flags=(TOP_JOBS=1 CORE_JOBS=1 TOP_STOP_ON_FAIL=1 CORE_STOP_ON_FAIL=1)

# Build steps in the order their jobs start, slowest first
declare -A step=()
declare -A rank=()
for pair in ${MUTANT_STEPS:-}; do
  step[${pair%%=*}]=${pair#*=}
  rank[${pair%%=*}]=${#rank[@]}
done

# Model folders that an unmutated copy takes from the tree's own build
declare -A reuse=()
for pair in ${MUTANT_REUSE:-}; do
  reuse[${pair%%=*}]=${pair#*=}
done

trim() { sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//'; }

# Line of a row in a file: its own number if the text is there, else the
# only line with exactly that text. Prints nothing when the line is gone.
find_line() {
  local file=$1 line=$2 old=$3
  if [[ $(sed -n "${line}p" "$file" | trim) == "$old" ]]; then
    echo "$line"
    return
  fi
  OLD=$old awk '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { hits[++n] = NR }
    END { if (n == 1) print hits[1] }
  ' "$file"
}

# Equivalence of a copy and the snapshot by eqy, on one module, started in
# the background. Registers (_q) and ports are matched by name, so each
# proof is the logic between them. Wires named after "cut" become matched
# inputs on both sides. This is sound only for wires upstream of the changed
# line, whose drivers are the same.
prove_equivalent() {
  local dir=$1 top=$2 work=$1/eqy side root pattern
  local cuts="" matches=""

  shift 2
  if [[ ${1:-} == cut ]]; then
    shift
    for pattern in "$@"; do
      cuts+="expose -input w:$pattern"$'\n'
      matches+="gold-match $pattern"$'\n'
    done
  fi

  mkdir -p "$work"
  for side in gold gate; do
    root=$(realpath "$snapshot")
    [[ $side == gate ]] && root=$(realpath "$dir")
    sed -e "s:^+incdir+:+incdir+$root/:" -e "s:^rtl/:$root/rtl/:" "$root/rtl/bng_ue.f" > "$work/$side.f"
  done

  cat > "$work/equiv.eqy" << EOF
[gold]
read_slang -D SYNTHESIS -f gold.f --top $top
prep -top $top
${cuts}opt_clean
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -f gate.f --top $top
prep -top $top
${cuts}opt_clean
memory_map
opt_clean

[match *]
nodefault
gold-match *_q
gold-match *_i
gold-match *_ni
gold-match *_o
${matches}
[strategy sby]
use sby
depth 2
engine abc pdr
EOF

  # Run in the background, where the exec leaves the caller the pid of
  # timeout, which passes a kill on to the whole proof
  cd "$work"
  exec timeout -k 10 "$limit" eqy -f -j "$eqy_jobs" equiv.eqy > eqy.log 2>&1
}

# ============================================================================
# One job
# ============================================================================

# A job is a mutant id, or base:TEST for the unmutated copy. Its result goes
# to $out/<job>.result as id, unit, place, status and detail.
run_one() {
  local job=$1
  local id unit kind file line old new test note
  local dir=$out/${job//:/-}
  local result=$out/${job//:/-}.result
  local place=- at target status detail started

  if [[ $job == base:* ]]; then
    id=base unit=- test=${job#base:}
  else
    IFS=$'\t' read -r id unit kind file line old new test note < <(awk -F'\t' -v id="$job" '$1 == id' "$table")
    place=$file:$line
  fi

  report() { printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$place" "$1" "${2:0:160}" > "$result"; }
  stop_prover() {
    if [[ -n $prover ]]; then
      kill -- "$prover" 2> /dev/null || true
      wait "$prover" 2> /dev/null || true
    fi
  }

  rm -rf -- "$dir"
  mkdir -p "$dir"
  cp -a "$snapshot/." "$dir/"

  # The unmutated copy runs the models that the tree's build already holds.
  # Times are kept, so make rebuilds one only if a source is newer.
  if [[ $id == base && -n ${reuse[$test]:-} ]]; then
    local folder
    for folder in ${reuse[$test]//,/ }; do
      if [[ -d $main_build/$folder ]]; then
        mkdir -p "$dir/build/$(dirname "$folder")"
        cp -a "$main_build/$folder" "$dir/build/$folder"
      fi
    done
  fi

  # Plant the fault
  if [[ $id != base ]]; then
    at=$(find_line "$dir/$file" "$line" "$old")
    if [[ -z $at ]]; then
      report "line gone" "no unique line '$old' in $file"
      return
    fi
    place=$file:$at
    NEW=$new AT=$at awk '
      NR == ENVIRON["AT"] { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
      { print }
    ' "$snapshot/$file" > "$dir/$file"
    if [[ $(diff "$snapshot/$file" "$dir/$file" | grep -c '^[<>]') -ne 2 ]]; then
      report "not applied" "the copy of $file differs in more than line $at"
      return
    fi
  fi

  target=${step[$test]:-}
  if [[ -z $target ]]; then
    report "no build step" "mutants.mk names no build step for $test"
    return
  fi

  # A row noted as equivalent is expected to survive its test, so its proof
  # runs beside the build and the test instead of after them
  local proof=() prover=""
  if [[ $id != base && $note == "equivalent: eqy "* ]]; then
    read -r -a proof <<< "${note#equivalent: eqy }"
    prove_equivalent "$dir" "${proof[@]}" &
    prover=$!
  fi

  # Build step, then the test. Variables of the calling make stay out.
  started=$SECONDS
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS -u MAKEOVERRIDES \
    timeout -k 10 "$limit" make -C "$dir" --no-print-directory BUILD=build SEED="$seed" "$target" \
    > "$dir/mutant-build.log" 2>&1 && status=0 || status=$?
  if ((status == 124 || status == 137)); then
    stop_prover
    report "timed out" "build step passed ${limit}s"
    return
  elif ((status != 0)); then
    stop_prover
    report "does not build" "$(grep -m 1 -E '%Error|error' "$dir/mutant-build.log" || tail -n 1 "$dir/mutant-build.log")"
    return
  fi

  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS -u MAKEOVERRIDES \
    timeout -k 10 "$limit" make -C "$dir" --no-print-directory BUILD=build SEED="$seed" "${test_flags[@]}" "$test" \
    > "$dir/mutant-test.log" 2>&1 && status=0 || status=$?
  detail="$test, $((SECONDS - started))s"
  if ((status != 0)); then
    stop_prover
  fi

  if ((status == 124 || status == 137)); then
    report "timed out" "$test ran past ${limit}s"
  elif ((status == 0)); then
    if [[ $id == base ]]; then
      report "passes" "$detail"
    elif [[ $note == waived:* ]]; then
      report "waived" "${note#waived: }"
    elif [[ -n $prover ]]; then
      if wait "$prover"; then
        report "equivalent" "eqy proves ${proof[0]} unchanged, $((SECONDS - started))s"
      else
        report "SURVIVED" "$detail, eqy does not prove it equivalent, see $dir/eqy"
      fi
    elif [[ $note == open:* ]]; then
      report "open" "${note#open: }"
    else
      report "SURVIVED" "$detail"
    fi
  elif [[ $id == base ]]; then
    report "FAILS" "$test fails without a mutant, see $dir/mutant-test.log"
  else
    report "killed" "$((SECONDS - started))s, $(awk '
      function flush() { if (best == "") best = first; if (best != "") { print name best; done = 1; exit } }
      /FAILED, see|FAIL, [0-9]+ s, see/ { flush(); name = ($2 == "FAILED,") ? "" : $2 ": "; first = ""; next }
      /^make/ { next }
      /FAIL cycle|%Error|%Fatal|ERROR/ && best == "" { best = $0 }
      /FAIL/ && first == "" { first = $0 }
      END { if (!done) { if (best == "") best = first; if (best == "") best = "exit status '"$status"'"; print name best } }
    ' "$dir/mutant-test.log")"
  fi
}

# Logs stay, objects go: a copy's build is several hundred megabytes
if [[ ${1:-} == --one ]]; then
  run_one "$2"
  dir=$out/${2//:/-}
  [[ ! -d $dir/build ]] || find "$dir/build" -type f ! -name '*.log' -delete
  exit 0
fi

# ============================================================================
# Table
# ============================================================================

if [[ ! -f $table ]]; then
  echo "mutants: $table not found" >&2
  exit 1
fi

errors=0
bad_rows=$(awk -F'\t' '!/^#/ && $1 != "id" && (NF != 9 || $1 !~ /^M[0-9]+$/)' "$table")
if [[ -n $bad_rows ]]; then
  echo "mutants: rows without nine columns in $table:" >&2
  printf '%s\n' "$bad_rows" >&2
  exit 1
fi
duplicates=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $1 }' "$table" | sort | uniq -d)
if [[ -n $duplicates ]]; then
  echo "mutants: repeated ids in $table: $duplicates" >&2
  exit 1
fi
waivers=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ && $9 ~ /^waived:/' "$table" | wc -l)
if ((waivers > 2)); then
  echo "mutants: $waivers rows are waived, at most 2 may be" >&2
  errors=$((errors + 1))
fi

# Rows to run
selected=" $* "
to_run=()
while IFS=$'\t' read -r id _; do
  [[ $id =~ ^M[0-9]+$ ]] || continue
  if [[ -z ${*} || $selected == *" $id "* ]]; then
    to_run+=("$id")
  fi
done < "$table"
if ((${#to_run[@]} < $#)); then
  echo "mutants: of the ids $*, only ${to_run[*]:-none} are rows of $table" >&2
  exit 1
fi

tests=$(for id in "${to_run[@]}"; do awk -F'\t' -v id="$id" '$1 == id { print $8 }' "$table"; done | sort -u)

# ============================================================================
# Runs
# ============================================================================

started=$SECONDS
mkdir -p "$out"
rm -f "$out"/*.result

# Every copy starts from one snapshot, so edits to the tree during the run
# do not reach some copies and miss others. The build folder is left out
# under any name, because the snapshot lies inside it.
build_folder=$(realpath -m --relative-to=. "$main_build")
rsync -a --delete --exclude=/.git --exclude=/build --exclude="/$build_folder" --exclude=/model/build \
  --exclude=/model/bng_model ./ "$snapshot/"

echo "mutants: ${#to_run[@]} to run, $jobs at a time, seed $seed, copies in $out"

# Rows with an equivalence proof first, because the proof is the longest
# job, then the unmutated copies unless make test stands in for them, then
# the other rows by the rank of their build step, so the slowest builds do
# not start last
if ((${#to_run[@]} > 0)); then
  {
    for id in "${to_run[@]}"; do
      awk -F'\t' -v id="$id" '$1 == id && $9 ~ /^equivalent: eqy / { print id }' "$table"
    done
    if [[ -z $base_from ]]; then
      for test in $tests; do echo "${rank[$test]:-99} base:$test"; done | sort -s -n -k1,1 | cut -d' ' -f2
    fi
    for id in "${to_run[@]}"; do
      awk -F'\t' -v id="$id" '$1 == id && $9 !~ /^equivalent: eqy / { print $8 }' "$table" |
        while read -r test; do echo "${rank[$test]:-99} $id"; done
    done | sort -s -n -k1,1 | cut -d' ' -f2
  } | xargs -P "$jobs" -I '{}' "$0" --one '{}'
fi

# Unmutated results from make test, which may still be running beside this
# script. It touches done at its end, and a test it did not record, or
# recorded on another seed, has no result.
if [[ -n $base_from ]]; then
  waited=0
  while [[ ! -e $base_from/done ]] && ((waited < limit)); do
    sleep 5
    waited=$((waited + 5))
  done
  for test in $tests; do
    result=$out/base-$test.result
    read -r verdict base_seed < "$base_from/$test" 2> /dev/null || verdict=none
    if [[ $verdict == pass && $base_seed == "$seed" ]]; then
      printf 'base\t-\t-\tpasses\t%s in make test, seed %s\n' "$test" "$seed" > "$result"
    elif [[ $verdict == fail && $base_seed == "$seed" ]]; then
      printf 'base\t-\t-\tFAILS\t%s fails in make test, seed %s\n' "$test" "$seed" > "$result"
    else
      printf 'base\t-\t-\tno result\t%s not recorded in %s for seed %s\n' "$test" "$base_from" "$seed" > "$result"
    fi
  done
fi

# ============================================================================
# Report
# ============================================================================

declare -A count=()
tally() { count[$1]=$((${count[$1]:-0} + 1)); }
line_format='%-5s %-12s %-28s %-14s %s\n'

for test in $tests; do
  result=$out/base-$test.result
  if [[ ! -f $result ]]; then
    printf "$line_format" base - - "no result" "$test"
    errors=$((errors + 1))
    continue
  fi
  IFS=$'\t' read -r id unit place status detail < "$result"
  printf "$line_format" "$id" "$unit" "$place" "$status" "$detail"
  [[ $status == passes ]] || errors=$((errors + 1))
done

while IFS=$'\t' read -r id unit kind file line old new test note; do
  [[ $id =~ ^M[0-9]+$ ]] || continue
  [[ " ${to_run[*]} " == *" $id "* ]] || continue

  result=$out/$id.result
  if [[ ! -f $result ]]; then
    printf "$line_format" "$id" "$unit" "$file:$line" "no result" "the job ended without a result"
    tally "no result"
    errors=$((errors + 1))
    continue
  fi
  IFS=$'\t' read -r id unit place status detail < "$result"
  printf "$line_format" "$id" "$unit" "$place" "$status" "$detail"
  tally "$status"
  # An open row is a known survivor, listed in the README's known issues
  case $status in
    killed | equivalent | waived | open) ;;
    *) errors=$((errors + 1)) ;;
  esac
done < "$table"

summary=""
for status in killed equivalent SURVIVED waived open "does not build" "line gone" "timed out" "not applied" \
  "no build step" "no result"; do
  if ((${count[$status]:-0} > 0)); then
    summary+="${summary:+, }${count[$status]} $status"
  fi
done
echo "mutants: ${summary:-nothing run}, $((SECONDS - started))s"

if ((errors > 0)); then
  echo "mutants: FAILED"
  exit 1
fi
echo "mutants: PASS"
