#!/bin/bash
# Recipe shell of make ci: runs one recipe and logs its CPU time under its stage
log=${FM_CI_CPU:-}
unset FM_CI_CPU
/bin/bash "$@"
status=$?
if [ -n "$log" ] && [ -n "${FM_CI_STAGE:-}" ]; then
  # times runs in this shell, so that its second line holds the user and
  # system time of every child the recipe waited for
  times > "$log.$$"
  awk -v stage="$FM_CI_STAGE" 'NR == 2 {
    total = 0
    for (field = 1; field <= 2; field++) {
      split($field, part, "m"); sub("s", "", part[2]); total += part[1] * 60 + part[2]
    }
    printf "%s %.2f\n", stage, total }' "$log.$$" >> "$log"
  rm -f "$log.$$"
fi
exit $status
