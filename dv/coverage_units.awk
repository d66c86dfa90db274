# ============================================================================
# coverage_units.awk  Line and branch coverage of each RTL unit
# ============================================================================

# Usage: awk -f coverage_units.awk merged.dat coverage.info
# A point or line is counted once however many instances or tests hold it,
# and is covered when any of them reached it. The unit is the word after
# aud_ in the file name, so aud_ram_sp.sv and aud_ram_1r1w.sv form "ram".

function unit_of(path,    name) {
    name = path
    sub(/.*\//, "", name)
    sub(/^aud_/, "", name)
    sub(/[_.].*/, "", name)
    return name
}

# Branch points of the merged data
FNR == NR {
    if ($0 !~ /^C '/) next
    count = $NF
    key = $0
    sub(/^C '/, "", key)
    sub(/' [0-9]+$/, "", key)
    split(key, parts, "\001")
    delete field
    for (i in parts) {
        split(parts[i], pair, "\002")
        field[pair[1]] = pair[2]
    }
    if (field["t"] != "branch" || field["f"] !~ /^rtl\//) next
    point = field["f"] ":" field["l"] ":" field["n"] ":" field["o"]
    branch[point] = unit_of(field["f"])
    if (count > 0) branch_hit[point] = 1
    next
}

# Source lines of the lcov file
/^SF:/ {
    file = substr($0, 4)
    next
}
/^DA:/ && file ~ /^rtl\// {
    split(substr($0, 4), entry, ",")
    line = file ":" entry[1]
    source[line] = unit_of(file)
    if (entry[2] > 0) line_hit[line] = 1
}

# Table
function percent(hit, total) {
    return total ? sprintf("%5.1f%%", 100 * hit / total) : "     -"
}

END {
    for (line in source) {
        units[source[line]] = 1
        lines[source[line]]++
        if (line in line_hit) lines_hit[source[line]]++
    }
    for (point in branch) {
        units[branch[point]] = 1
        branches[branch[point]]++
        if (point in branch_hit) branches_hit[branch[point]]++
    }

    count = 0
    for (unit in units) order[++count] = unit
    for (i = 2; i <= count; i++)
        for (j = i; j > 1 && order[j - 1] > order[j]; j--) {
            swap = order[j]
            order[j] = order[j - 1]
            order[j - 1] = swap
        }

    format = "%-8s %7s %7s %7s   %7s %7s %7s\n"
    printf format, "Unit", "Lines", "Hit", "Cover", "Branch", "Hit", "Cover"
    for (i = 1; i <= count; i++) {
        unit = order[i]
        printf format, unit, lines[unit] + 0, lines_hit[unit] + 0,
            percent(lines_hit[unit], lines[unit]), branches[unit] + 0, branches_hit[unit] + 0,
            percent(branches_hit[unit], branches[unit])
        total_lines += lines[unit]
        total_lines_hit += lines_hit[unit]
        total_branches += branches[unit]
        total_branches_hit += branches_hit[unit]
    }
    printf format, "all", total_lines, total_lines_hit, percent(total_lines_hit, total_lines),
        total_branches, total_branches_hit, percent(total_branches_hit, total_branches)
}
