# lcov records of rtl/ outside rtl/checkers count toward the figure

/^SF:/ {
    keep = ($0 ~ /\/rtl\// || $0 ~ /^SF:rtl\//) && $0 !~ /\/checkers\//
}

/^DA:/ && keep {
    split(substr($0, 4), field, ",")
    lines++
    if (field[2] > 0) lines_hit++
}

/^BRDA:/ && keep {
    split(substr($0, 6), field, ",")
    branches++
    if (field[4] != "-" && field[4] > 0) branches_hit++
}

END {
    line_percent = lines ? 100 * lines_hit / lines : 0
    branch_percent = branches ? 100 * branches_hit / branches : 0
    printf "coverage: lines %d of %d (%.1f %%), branches %d of %d (%.1f %%), minimum %d %%\n", \
        lines_hit, lines, line_percent, branches_hit, branches, branch_percent, min
    if (lines == 0 || line_percent < min || (branches > 0 && branch_percent < min)) {
        print "coverage: FAIL"
        exit 1
    }
    print "coverage: PASS"
}
