# Register window of the nd_fabric_debug TAP, shared by the OpenOCD tests

set TAP nd.tap
set IDCODE_EXPECT 0x14e44001
set IR_IDCODE 0x1
set IR_ACCESS 0x8

# At 24 MHz TCK the TAP must spend 5 TCK cycles in Run-Test/Idle between
# window scans. A drscan already ends with one of them, so runtest adds four.
set RTI 4

set scans 0
set accesses 0
set failures 0

# register map
set REG_ID 0x0000
set REG_PARAMS 0x0004
set REG_DBG_CTRL 0x0008
set REG_DBG_STATUS 0x000C
set REG_COMMIT 0x0010
set REG_COMMIT_PENDING 0x0014
set REG_RC_CMD 0x0100
set REG_RC_PORT_EN 0x0104
set REG_RC_STEP_MASK 0x0108
set REG_RC_SRC_EN 0x010C
set REG_RC_STATUS 0x0114
set REG_RC_STOP_SRC 0x0118
set REG_RC_STOP_TIME_LO 0x011C
set REG_RC_STOP_TIME_HI 0x0120
set REG_RC_STOPPED 0x0124
set REG_RC_SETTLED 0x0128
set REG_TIME_LO 0x0138
set REG_TIME_HI 0x013C
set REG_FN_WEIGHT 0x0200
set REG_FN_LOSS 0x0240
set REG_FN_RECORDS 0x0280
set REG_SNK_CTRL 0x0400
set REG_SNK_STATUS 0x0404
set REG_SNK_POST_TRIG 0x0408
set REG_SNK_WRPTR 0x040C
set REG_SNK_RING_BASE 0x0410
set REG_SNK_RING_SIZE 0x0414
set REG_SNK_SHARE 0x041C
set REG_SNK_BUF_ADDR 0x0424
set REG_SNK_BUF_DATA_LO 0x0428
set REG_SNK_BUF_DATA_HI 0x042C
set REG_SNK_WORDS 0x0430

proc port_reg {port offset} {
  return [expr {0x1000 + 0x200 * $port + $offset}]
}

proc filter_reg {port filter offset} {
  return [expr {0x1000 + 0x200 * $port + 0x40 + 0x30 * $filter + $offset}]
}

# A failed check is counted and the test goes on. Failures that leave the
# window unusable end the test at once.
proc fail {msg} {
  echo "ND FAIL $msg"
  shutdown error
  error $msg
}

proc report {msg} {
  echo "ND FAIL $msg"
  incr ::failures
}

proc finish {name} {
  echo "ND info $::scans window scans, $::accesses accesses, $::failures failed checks"
  if {$::failures} {
    shutdown error
    error "$::failures failed checks"
  }
  echo "ND DONE $name"
  shutdown
}

proc num {text} {
  if {![string match -nocase 0x* $text]} {
    set text 0x$text
  }
  return [expr {$text + 0}]
}

proc hex {value} {
  return [format 0x%08x $value]
}

proc expect_eq {what seen want} {
  if {$seen != $want} {
    report "$what: expected [hex $want], seen [hex $seen]"
  } else {
    echo "ND ok $what = [hex $seen]"
  }
}

proc expect_true {what cond} {
  if {![uplevel 1 [list expr $cond]]} {
    report $what
  } else {
    echo "ND ok $what"
  }
}

# One DBG_ACCESS scan: shifts in GO, WRITE, ADDR and WDATA, LSB first, and
# returns the captured BUSY, ERROR and RDATA of the previous access.
proc wscan {go write addr data} {
  set fields [drscan $::TAP 1 [format 0x%x $go] 1 [format 0x%x $write] \
                16 [format 0x%04x $addr] 32 [format 0x%08x $data]]
  incr ::scans
  return [list [num [lindex $fields 0]] [num [lindex $fields 1]] [num [lindex $fields 3]]]
}

proc select_window {} {
  irscan $::TAP $::IR_ACCESS
}

# One register access: a scan that issues it and a scan that collects its
# status, each followed by the Run-Test/Idle cycles. Returns {error rdata}.
proc access {write addr data} {
  lassign [wscan 1 $write $addr $data] busy
  if {$busy} {
    fail "access to [hex $addr] reported busy after [expr {$::RTI + 1}] Run-Test/Idle cycles"
  }
  incr ::accesses
  runtest $::RTI
  lassign [wscan 0 0 0 0] busy error rdata
  if {$busy} {
    fail "status scan after access to [hex $addr] reported busy after [expr {$::RTI + 1}] Run-Test/Idle cycles"
  }
  runtest $::RTI
  return [list $error $rdata]
}

proc wr {addr data} {
  lassign [access 1 $addr $data] error
  if {$error} {
    fail "write [hex $data] to [hex $addr] reported an error"
  }
}

proc rd {addr} {
  lassign [access 0 $addr 0] error rdata
  if {$error} {
    fail "read of [hex $addr] reported an error"
  }
  echo "ND read [hex $addr] = [hex $rdata]"
  return $rdata
}

proc check_idcode {} {
  irscan $::TAP $::IR_IDCODE
  set id [num [drscan $::TAP 32 0x0]]
  expect_eq "IDCODE" $id $::IDCODE_EXPECT
}
