# prints each file of Verilator's output whose function bodies are mostly coroutines
function judge() {
  if (file != "" && total > 0 && inside * 2 > total) print file
}

FNR == 1 {
  judge()
  file = FILENAME
  total = 0
  inside = 0
  coroutine = 0
}

/^[A-Za-z].*\) \{$/ { coroutine = ($0 ~ /^VlCoroutine /) }

/^}$/ { coroutine = 0 }

{
  total += length($0)
  if (coroutine) inside += length($0)
}

END { judge() }
