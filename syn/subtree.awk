{
  for (i = 2; i <= NF; i += 2) {
    children[$1] = children[$1] " " $i
  }
}

END {
  queue[1] = top
  count = 1
  seen[top] = 1
  for (k = 1; k <= count; k++) {
    found = split(children[queue[k]], list, " ")
    for (j = 1; j <= found; j++) {
      if (!(list[j] in seen)) {
        seen[list[j]] = 1
        queue[++count] = list[j]
      }
    }
  }
  for (k = 1; k <= count; k++) {
    print net "/" queue[k] ".v"
  }
}
