#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw one unit's mutant lines into the table
# ============================================================================
#
# Usage: dv/mutants/draw.sh UNIT TEST CONTROL DATA SEED FILE[=TEST]...
#
# Draws the unit's missing rows, CONTROL from control logic and DATA from the
# datapath, minus the rows of each kind the table already holds, so a second
# run adds nothing. FILE=TEST names another test for lines of that file.

set -euo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}

unit=$1 default_test=$2 want_control=$3 want_data=$4 seed=$5
shift 5

if [[ ! -f $table ]]; then
  echo "draw: $table not found" >&2
  exit 1
fi

existing() { awk -F'\t' -v unit="$unit" -v kind="$1" '$2 == unit && $3 == kind' "$table" | wc -l; }
need_control=$((want_control - $(existing control)))
need_data=$((want_data - $(existing data)))
((need_control < 0)) && need_control=0
((need_data < 0)) && need_data=0
if ((need_control + need_data == 0)); then
  echo "draw: $unit has its $want_control control and $want_data data rows"
  exit 0
fi

declare -A file_test=()
files=()
for spec in "$@"; do
  file=${spec%%=*}
  [[ $spec == *=* ]] && file_test[$file]=${spec#*=}
  if [[ ! -f $file ]]; then
    echo "draw: $file not found, $unit is not drawn" >&2
    exit 1
  fi
  files+=("$file")
done

# ----------------------------------------------------------------------------
# Candidate lines and their faults
# ----------------------------------------------------------------------------

# One output line per candidate: kind, file, line, old text and every fault
# of the line, the faults separated by US (0x1f). Left out are comments,
# declarations, loop headers, generate conditions (begin : gen_*), reset
# tests, lint sinks and assertions with their helpers (anything below a
# module's Assertions title, inside `ifdef BNG_ASSERT_ON or `ifndef
# SYNTHESIS, or inside an assertion macro). So are branches that the ue build
# never takes: if (Build == BUILD_SCAN) and the else branch of the opposite
# tests.
candidates() {
  awk -v file="$1" '
    function count_words(text, word,    n, i, c, parts) {
      n = split(text, parts, /[^A-Za-z0-9_]+/)
      c = 0
      for (i = 1; i <= n; i++) if (parts[i] == word) c++
      return c
    }

    # Every placement of one operator: pattern in, replacement out
    function each(code, pattern, replacement,    start, at, before, after) {
      start = 1
      while ((at = index(substr(code, start), pattern)) > 0) {
        at += start - 1
        before = (at > 1) ? substr(code, at - 1, 1) : ""
        after = substr(code, at + length(pattern), 1)
        if (accept(pattern, before, after)) {
          faults[++nfaults] = substr(code, 1, at - 1) replacement substr(code, at + length(pattern))
        }
        start = at + 1
      }
    }

    function accept(pattern, before, after) {
      if (pattern == "!") return after != "=" && after != "!"
      if (pattern == "~") return after != "^" && after != "&" && after != "|"
      if (pattern == "1'\''b0" || pattern == "1'\''b1") return before !~ /[0-9A-Za-z_]/
      if (pattern == "'\''0") return before ~ /[ (=:?{,]/ && after ~ /[;),}]/
      return 1
    }

    # if (X) becomes if (!(X)), with X up to the matching parenthesis
    function negate_if(code,    start, at, i, depth, ch) {
      start = 1
      while ((at = index(substr(code, start), "if (")) > 0) {
        at += start - 1
        depth = 0
        for (i = at + 3; i <= length(code); i++) {
          ch = substr(code, i, 1)
          if (ch == "(") depth++
          if (ch == ")" && --depth == 0) break
        }
        if (depth == 0 && i <= length(code)) {
          faults[++nfaults] = substr(code, 1, at + 3) "!(" substr(code, at + 4, i - at - 4) ")" substr(code, i)
        }
        start = at + 1
      }
    }

    # Control: a condition, a state machine line or state decode, a flag set
    # to a constant bit, a step by one, or a target named as a handshake,
    # counter or pointer. Anything else is datapath.
    function classify(code,    target, n, i, parts) {
      if (code ~ /(^|[^A-Za-z0-9_])(if|case) \(/ || in_fsm > 0) return "control"
      if (code ~ /(<=|=) *1'\''b[01];/ || code ~ /state/) return "control"
      if (code ~ /[ \t][+-] 1'\''b1;/) return "control"
      target = code
      sub(/^[ \t]*(assign[ \t]+)?/, "", target)
      if (target ~ /^\.[A-Za-z0-9_]+[ \t]*\(/) sub(/\(.*/, "", target)
      else if (match(target, /[ \t](<=|\|=|&=|\^=|=)[ \t]/)) target = substr(target, 1, RSTART - 1)
      n = split(target, parts, /[^A-Za-z0-9]+/)
      for (i = 1; i <= n; i++) if (parts[i] in control_words) return "control"
      return "data"
    }

    BEGIN {
      n = split("state valid ready busy start done count cnt pending flag release credit owner owned " \
                "ptr issue kill latch load wait idle last first step abort halt irq full empty we en " \
                "grant ack go stall active accept end", words, " ")
      for (i = 1; i <= n; i++) control_words[words[i]] = 1
      in_fsm = 0
      depth = 0
      dead_depth = -1
      live_if_depth = -1
      in_asserts = 0
      in_macro = 0
      skip_ifdef = 0
    }

    {
      line = $0
      code = line
      comment = ""
      if ((at = index(line, "//")) > 0) {
        code = substr(line, 1, at - 1)
        comment = substr(line, at)
      }

      # Nesting of generate and procedural blocks, ends before begins
      closes = count_words(code, "end")
      opens = count_words(code, "begin")
      middle = depth - closes
      if (dead_depth >= 0 && middle <= dead_depth) dead_depth = -1
      if (dead_depth < 0 && live_if_depth >= 0 && middle == live_if_depth && code ~ /^[ \t]*end else begin/) {
        dead_depth = live_if_depth
        live_if_depth = -1
      } else if (live_if_depth >= 0 && middle <= live_if_depth) {
        live_if_depth = -1
      }
      before_depth = middle
      depth = middle + opens

      scan_false = "Build == BUILD_SCAN|Build != BUILD_UE"
      scan_true = "Build == BUILD_UE|Build != BUILD_SCAN"
      if (dead_depth < 0 && code ~ ("if \\((" scan_false ")\\) begin")) dead_depth = before_depth
      if (dead_depth < 0 && code ~ ("if \\((" scan_true ")\\) begin")) live_if_depth = before_depth

      # State machine case blocks
      if (in_fsm > 0) in_fsm += count_words(code, "case") - count_words(code, "endcase")
      else if (code ~ /case \([A-Za-z0-9_]*state/) in_fsm = 1

      # Assertion code and simulation-only blocks
      if (code ~ /^[ \t]*`(ifdef BNG_ASSERT_ON|ifndef SYNTHESIS)/) { skip_ifdef++; next }
      if (skip_ifdef > 0) {
        if (code ~ /^[ \t]*`if(n)?def/) skip_ifdef++
        if (code ~ /^[ \t]*`endif/) skip_ifdef--
        next
      }
      if (line ~ /^[ \t]*\/\/ Assertions[ \t]*$/) in_asserts = 1
      if (line ~ /^endmodule/) in_asserts = 0
      if (in_asserts) next
      if (in_macro || code ~ /`BNG_/) {
        in_macro += gsub(/\(/, "(", code) - gsub(/\)/, ")", code)
        if (in_macro < 0) in_macro = 0
        next
      }
      if (code ~ /(assert|assume|cover)[ \t(]|\$(error|fatal|warning|info|display)/) next

      if (dead_depth >= 0) next
      if (code ~ /^[ \t]*$/ || code ~ /^[ \t]*\/?\*/) next
      if (code ~ /^[ \t]*(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|input|output|inout|localparam|parameter|typedef|import|automatic|static|var|module|function|task|struct|enum)[ \t[]/) next
      if (code ~ /^[ \t]*[A-Za-z_][A-Za-z0-9_]*_[te][ \t[]/) next
      if (code ~ /(^|[^A-Za-z0-9_])for \(/) next
      if (code ~ /begin : gen_/) next
      if (code ~ /rst_n|unused/) next

      nfaults = 0
      each(code, " == ", " != ")
      each(code, " != ", " == ")
      each(code, " < ", " <= ")
      each(code, " > ", " >= ")
      each(code, " >= ", " > ")
      each(code, " && ", " || ")
      each(code, " || ", " && ")
      each(code, " + ", " - ")
      each(code, " - ", " + ")
      each(code, " & ", " | ")
      each(code, " | ", " & ")
      each(code, " ^ ", " ~^ ")
      each(code, "1'\''b0", "1'\''b1")
      each(code, "1'\''b1", "1'\''b0")
      each(code, "'\''0", "'\''1")
      each(code, "!", "")
      each(code, "~", "")
      negate_if(code)
      if (nfaults == 0) next

      old = code comment
      sub(/^[ \t]+/, "", old)
      sub(/[ \t]+$/, "", old)
      list = ""
      for (i = 1; i <= nfaults; i++) {
        new = faults[i] comment
        sub(/^[ \t]+/, "", new)
        sub(/[ \t]+$/, "", new)
        if (new != old) list = list (list == "" ? "" : "\037") new
      }
      if (list == "") next

      kind = classify(code)
      print kind "\t" file "\t" NR "\t" old "\t" list
    }
  ' "$1"
}

# Lines already in the table are not drawn again
taken=$(awk -F'\t' '!/^#/ && $1 != "id" { print $4 "\t" $6 }' "$table")
all=$(for file in "${files[@]}"; do candidates "$file"; done |
  awk -F'\t' -v taken="$taken" '
    BEGIN { n = split(taken, rows, "\n"); for (i = 1; i <= n; i++) seen[rows[i]] = 1 }
    !(($2 "\t" $4) in seen)
  ')

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

# A keyed stream, so the same seed gives the same draw on any machine
random_source() {
  openssl enc -aes-128-ctr -nosalt -pbkdf2 -pass "pass:$seed/$unit/$1" -in /dev/zero 2> /dev/null |
    head -c 1048576
}

draw() {
  local kind=$1 count=$2
  ((count > 0)) || return 0
  printf '%s\n' "$all" | awk -F'\t' -v kind="$kind" '$1 == kind' |
    shuf -n "$count" --random-source=<(random_source "$kind")
}

drawn=$({
  draw control "$need_control"
  draw data "$need_data"
})

got_control=$(printf '%s\n' "$drawn" | grep -c '^control' || true)
got_data=$(printf '%s\n' "$drawn" | grep -c '^data' || true)
if ((got_control < need_control || got_data < need_data)); then
  echo "draw: $unit has $got_control control and $got_data data lines left," \
    "$need_control and $need_data needed" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Rows
# ----------------------------------------------------------------------------

last=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")

while IFS=$'\t' read -r kind file line old faults; do
  IFS=$'\x1f' read -r -a choices <<< "$faults"
  hash=$(printf '%s\t%s\t%s' "$seed" "$file" "$old" | cksum | cut -d' ' -f1)
  new=${choices[hash % ${#choices[@]}]}
  test=${file_test[$file]:-$default_test}
  last=$((last + 1))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$last" "$unit" "$kind" "$file" "$line" "$old" "$new" "$test" >> "$table"
  printf 'draw: M%02d %s %s %s:%s\n' "$last" "$unit" "$kind" "$file" "$line"
done <<< "$drawn"
