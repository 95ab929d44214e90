# ============================================================================
# access_test.tcl : IDCODE and ACCESS register checks through OpenOCD
# ============================================================================

set IR_IDCODE 0x1
set IR_ACCESS 0x8
set ST_OK      0
set ST_PENDING 1
set ST_IDLE    8
set WRITE_BIT  [expr {1 << 16}]
set POLL_BIT   [expr {1 << 17}]

proc fail {text} {
  echo "FAIL $text"
  shutdown error
  error $text
}

proc expect {what seen wanted} {
  if {$seen != $wanted} {
    fail [format "%s: 0x%x, expected 0x%x" $what $seen $wanted]
  }
}

# One ACCESS scan. The 50 bits go as 32 data bits and 18 control bits, and
# the capture comes back as rdata, status, overrun and tag.
proc access_scan {control wdata} {
  set fields [drscan sno.tap 32 $wdata 18 $control]
  if {[llength $fields] != 2} {
    fail "drscan answered '$fields'"
  }
  set rdata [expr {"0x[lindex $fields 0]"}]
  set high  [expr {"0x[lindex $fields 1]"}]
  if {($high >> 6) != 0} {
    fail [format "zero field 0x%x" [expr {$high >> 6}]]
  }
  return [list $rdata [expr {$high & 0xf}] [expr {($high >> 4) & 1}] [expr {($high >> 5) & 1}]]
}

proc access_wait {} {
  global POLL_BIT ST_PENDING
  for {set polls 0} {$polls < 200} {incr polls} {
    set result [access_scan $POLL_BIT 0]
    if {[lindex $result 1] != $ST_PENDING} {
      return $result
    }
  }
  fail "access still PENDING after 200 polls"
}

proc access {write addr wdata tag} {
  global WRITE_BIT ST_OK
  set control $addr
  if {$write} {
    set control [expr {$control | $WRITE_BIT}]
  }
  access_scan $control $wdata
  lassign [access_wait] rdata status overrun seen_tag
  expect "status of [format 0x%04x $addr]" $status $ST_OK
  expect "overrun" $overrun 0
  expect "tag" $seen_tag $tag
  return $rdata
}

init

# IDCODE. OpenOCD read it once already at init, against -expected-id. A
# drscan needs an irscan first, or OpenOCD treats the TAP as bypassed.
irscan sno.tap $IR_IDCODE
expect "IDCODE" [expr {"0x[drscan sno.tap 32 0]"}] 0x1534e001
irscan sno.tap 0xf
expect "BYPASS" [expr {"0x[drscan sno.tap 32 0x2b] "}] 0x56

# ACCESS: nothing launched yet, then two round trips
irscan sno.tap $IR_ACCESS
lassign [access_scan $POLL_BIT 0] rdata status overrun tag
expect "first status" $status $ST_IDLE
expect "first tag" $tag 0

access 1 0x0100 0xdeadbeef 1
expect "read back" [access 0 0x0100 0 0] 0xdeadbeef
# Controller 1 needs its lock for a write
access 1 0x0014 0x00000002 1
expect "LOCK_STATUS" [access 0 0x0010 0 0] 0x4
access 1 0x2010 0x0000a5a5 1
expect "read back" [access 0 0x2010 0 0] 0x0000a5a5
access 1 0x0014 0x00000200 1
expect "LOCK_STATUS" [access 0 0x0010 0 0] 0x0

echo "PASS OpenOCD IDCODE and ACCESS checks"
shutdown
