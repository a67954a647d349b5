# Expands nested -f file lists into one source per line, first occurrence only
function expand(list, line, words) {
  while ((getline line < list) > 0) {
    split(line, words, " ")
    if (words[1] == "-f") expand(words[2])
    else if (words[1] ~ /\.s?v$/ && !seen[words[1]]++) print words[1]
  }
  close(list)
}

BEGIN {
  expand(ARGV[1])
  exit
}
