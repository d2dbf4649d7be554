# Scans checked against the specification

proc expect {what seen expected} {
  if {[expr 0x$seen] != $expected} {
    echo "SCAN MISMATCH $what: seen 0x$seen, expected [format 0x%x $expected]"
    return 1
  }
  echo "scan $what: 0x$seen"
  return 0
}

init
set failures 0

# Read IDCODE
irscan wm.tap 0x1
incr failures [expect "IDCODE" [drscan wm.tap 32 0] $wm_idcode]

# Write SEGSEL, one bit per cluster, then read it back while writing the reset value
set segsel_bits $::env(WM_CLUSTERS)
irscan wm.tap 0x4
incr failures [expect "SEGSEL reset value" [drscan wm.tap $segsel_bits 0x5] 0x1]
incr failures [expect "SEGSEL written" [drscan wm.tap $segsel_bits 0x1] 0x5]

# Shift a byte through BYPASS
irscan wm.tap 0xf
incr failures [expect "BYPASS" [drscan wm.tap 9 0x1a5] 0x14a]

if {$failures == 0} {
  echo "SCANS PASSED"
} else {
  echo "SCANS FAILED $failures"
}
shutdown
