# Replace the old text of a mutant (ENVIRON OLD) by its new text (ENVIRON NEW)
# on the nearest line to n that holds it, comments and indentation aside. The
# line taken is written to the file named by moved when it is not n. Exits 3
# when no line holds the old text.
{
  text[NR] = $0
  code = $0; sub(/ *\/\/.*$/, "", code); sub(/^ +/, "", code); sub(/ +$/, "", code)
  if (code == ENVIRON["OLD"]) {
    distance = NR > n ? NR - n : n - NR
    if (!found || distance < best) { found = 1; best = distance; at = NR }
  }
}
END {
  if (!found) exit 3
  if (at != n && moved != "") print at > moved
  match(text[at], /^ */)
  text[at] = substr(text[at], 1, RLENGTH) ENVIRON["NEW"]
  for (i = 1; i <= NR; i++) print text[i]
}
