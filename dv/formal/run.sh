#!/bin/sh
# Every property gets its own line. The run fails unless every task ends in
# PASS, so an undecided or timed-out proof counts as a failure.

out=$1
shift
mkdir -p "$out"
failed=0

for property in "$@"; do
    file=${property%%:*}
    task=${property#*:}
    dir=$out/${file}_$task
    start=$(date +%s)
    timeout 600 sby -f -d "$dir" "dv/formal/$file.sby" "$task" > "$dir.log" 2>&1
    seconds=$(( $(date +%s) - start ))
    status=$(cat "$dir/status" 2>/dev/null | cut -d' ' -f1)
    kind=$(sed -n 's/^mode *//p' "dv/formal/$file.sby")
    depth=$(sed -n 's/^depth *//p' "dv/formal/$file.sby")
    [ "$kind" = bmc ] && kind="bmc depth $depth"
    printf 'formal: %-24s %-16s %-5s %4d s\n' "$file.$task" "$kind" "${status:-ERROR}" "$seconds"
    [ "$status" = PASS ] || failed=1
done

exit $failed
