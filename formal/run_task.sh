#!/usr/bin/env bash
# =============================================================================
# run_task.sh : proof tasks and their summary lines
# =============================================================================
set -u

root=$1
out=$2
shift 2

for entry in "$@"; do
  file=${entry%%:*}
  task=${entry##*:}
  job=$(basename "$file" .sby)
  dir=$root/$(dirname "$file")
  summary=$out/${job}_$task.summary

  # Each task has a prefix of its own, because sby keeps one status database
  # a prefix and tasks run side by side.
  mkdir -p "$out/$job-$task"
  prefix=$out/$job-$task/$job

  # Yosys's abc can hang with a long TMPDIR, so it is set to /tmp
  (cd "$dir" && TMPDIR=/tmp sby -f --prefix "$prefix" "$job.sby" "$task") \
    > "$out/${job}_$task.log" 2>&1

  status=$(cut -d' ' -f1 "${prefix}_$task/status" 2>/dev/null)
  mode=$(awk '$1 == "mode" {print $2}' "${prefix}_$task/config.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" {print $2}' "${prefix}_$task/config.sby" 2>/dev/null)
  case $mode in
    prove) bound=unbounded ;;
    *)     bound="depth ${depth:-20}" ;;
  esac

  # A task whose selection leaves no assertion (or no cover point in cover
  # mode) proves nothing, so it fails as EMPTY.
  table=$(cd "$dir" && sby --prefix "$prefix" "$job.sby" "$task" --statusfmt csv --latest 2>/dev/null)
  case $mode in
    cover) kind=COVER ;;
    *)     kind=ASSERT ;;
  esac
  checks=$(printf '%s\n' "$table" | awk -F, -v kind="$kind" 'NR > 1 && $7 == kind' | wc -l)
  if [ "${status:-ERROR}" = PASS ] && [ "$checks" -eq 0 ]; then
    status=EMPTY
  fi

  {
    printf '%s\n' "$table" |
      awk -F, -v task="$job:$task" -v bound="$bound" \
        'NR > 1 { sub(/^[^.]*\./, "", $5); printf "%-24s %-22s %-8s %s\n", task, $5, $8, bound }'
    printf "%-24s %-22s %-8s %s\n" "$job:$task" "(task)" "${status:-ERROR}" "$bound"
  } > "$summary"

  echo "${status:-ERROR}" > "$out/${job}_$task.result"
done
