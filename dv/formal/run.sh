#!/bin/sh
# Every property gets its own line. The run fails unless every task ends in
# PASS, so an undecided or timed-out proof counts as a failure. make runs the
# proofs JOBS at a time, each in a call of this script with --one, and --check
# then reads the status that each left.

if [ "$1" = --one ]; then
    out=$2
    property=$3
    file=${property%%:*}
    task=${property#*:}
    dir=$out/${file}_$task
    rm -rf "$dir" "$dir.status"
    start=$(date +%s)
    timeout 600 sby -f -d "$dir" "dv/formal/$file.sby" "$task" > "$dir.log" 2>&1
    seconds=$(( $(date +%s) - start ))
    status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null)
    kind=$(sed -n 's/^mode *//p' "dv/formal/$file.sby")
    depth=$(sed -n 's/^depth *//p' "dv/formal/$file.sby")
    [ "$kind" = bmc ] && kind="bmc depth $depth"
    printf 'formal: %-24s %-16s %-5s %4d s\n' "$file.$task" "$kind" "${status:-ERROR}" "$seconds"
    echo "${status:-ERROR}" > "$dir.status"
    exit 0
fi

if [ "$1" != --check ]; then
    echo "usage: $0 --one <folder> <file:task> | --check <folder> <file:task>..." >&2
    exit 1
fi
out=$2
shift 2
failed=0
for property in "$@"; do
    file=${property%%:*}
    task=${property#*:}
    [ "$(cat "$out/${file}_$task.status" 2>/dev/null)" = PASS ] || failed=1
done
exit $failed
