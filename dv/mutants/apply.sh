#!/usr/bin/env bash
# Prints a file with one line replaced: dv/mutants/apply.sh <file> <line> <old> <new>.
# The line is found by number, or by its text if it has moved since the draw. The exit status is 3
# when the text is gone or stands more than once.
set -u
OLD=$3 NEW=$4 exec awk -v number="$2" '
  { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); lines[NR] = $0; trimmed[NR] = text }
  END {
    target = 0
    if (trimmed[number] == ENVIRON["OLD"]) target = number
    else for (i = 1; i <= NR; i++) if (trimmed[i] == ENVIRON["OLD"]) { hits++; target = i }
    if (target == 0 || hits > 1) exit 3
    for (i = 1; i <= NR; i++) {
      if (i == target) { match(lines[i], /^[ \t]*/); print substr(lines[i], 1, RLENGTH) ENVIRON["NEW"] }
      else print lines[i]
    }
  }' "$1"
