# counts result lines; known issues (XFAIL) are listed but do not fail the run
/^PASS / { passed++ }
/^FAIL / { failed++; print }
/^XFAIL / { xfailed++; print }
END {
  if (passed + failed == 0) { print "no test ran"; exit 1 }
  if (xfailed > 0) printf "%d known issues\n", xfailed
  printf "%d passed, %d failed\n", passed, failed
  exit failed > 0
}
