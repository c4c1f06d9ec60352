# Network interface read-out of one stopped port, walked through the TAP window

source [file join [file dirname [info script]] nd_window.tcl]

# read-out offsets in a port block
set NI_INDEX 0x014
set NI_CHANGE 0x018
set NI_CAP_CHANGE 0x01C
set NI_ENT_CTRL 0x020
set NI_ENT_ADDR 0x024
set NI_ENT_ISSUE_LO 0x028
set NI_ENT_ISSUE_HI 0x02C
set NI_ENT_LINKS 0x030
set NI_SUM_OPEN 0x034
set NI_SUM_UNTR 0x038
set NI_SUM_HEADS 0x03C
set NI_AW_CTRL 0x064
set NI_AW_ADDR 0x068
set NI_AR_CTRL 0x094
set NI_AR_ADDR 0x098
set NI_W_CTRL 0x0C4
set NI_W_DATA_LO 0x0C8
set NI_W_DATA_HI 0x0CC
set REG_PORT_RC 0x000
set REG_PORT_STATUS 0x004

set ENTRIES 38
set MAX_WALKS 4

proc ni {offset} {
  return [port_reg $::ni_port $offset]
}

proc put {format args} {
  puts $::walk_out [format $format {*}$args]
}

# An access that the port must refuse, with ERROR and for a read zero data
proc refused {what write addr data} {
  lassign [access $write $addr $data] error rdata
  if {$write} {
    expect_eq "$what: ERROR" $error 1
  } else {
    expect_true "$what refused with ERROR and zero data" {$error == 1 && $rdata == 0}
  }
}

# Pipelined accesses. Each scan issues the next access and returns the status
# of the one before, so a walk takes about half the scans of rd and wr.
set in_flight ""

proc pipe {write addr {data 0}} {
  lassign [wscan 1 $write $addr $data] busy error rdata
  if {$busy} {
    fail "access to [hex $addr] met a busy window after [expr {$::RTI + 1}] Run-Test/Idle cycles"
  }
  incr ::accesses
  runtest $::RTI
  set previous $::in_flight
  set ::in_flight $addr
  if {$previous ne "" && $error} {
    fail "access to [hex $previous] reported an error"
  }
  return $rdata
}

proc drain {} {
  lassign [wscan 0 0 0 0] busy error rdata
  if {$busy} {
    fail "status scan after access to [hex $::in_flight] reported busy"
  }
  runtest $::RTI
  if {$error} {
    fail "access to [hex $::in_flight] reported an error"
  }
  set ::in_flight ""
  return $rdata
}

# Runs a list of {write addr data} accesses and returns every read value
proc batch {accesses} {
  set values {}
  set first 1
  foreach item $accesses {
    lassign $item write addr data
    set value [pipe $write $addr $data]
    if {!$first} {
      lappend values $value
    }
    set first 0
  }
  lappend values [drain]
  return $values
}

# One walk: the change count, every entry, the list heads of each ID, the
# summary and the withheld requests, and the change count again. Returns 1
# when the count did not move.
proc walk {number} {
  set before [rd [ni $::NI_CHANGE]]
  put "walk %d %x" $number $before

  # An entry's address is read before its VALID is known. For an invalid
  # entry the next entry's index write collects it.
  set owner ""
  for {set entry 0} {$entry < $::ENTRIES} {incr entry} {
    set value [pipe 1 [ni $::NI_INDEX] $entry]
    if {$owner ne ""} {
      set field($owner) $value
    }
    pipe 0 [ni $::NI_CAP_CHANGE]
    set field($entry,cap) [pipe 0 [ni $::NI_ENT_CTRL]]
    set field($entry,ctrl) [pipe 0 [ni $::NI_ENT_ADDR]]
    set field($entry,issue_lo) 0
    set field($entry,issue_hi) 0
    set field($entry,links) 0
    if {$field($entry,ctrl) & 1} {
      set field($entry,addr) [pipe 0 [ni $::NI_ENT_ISSUE_LO]]
      set field($entry,issue_lo) [pipe 0 [ni $::NI_ENT_ISSUE_HI]]
      set field($entry,issue_hi) [pipe 0 [ni $::NI_ENT_LINKS]]
      set owner $entry,links
    } else {
      set owner $entry,addr
    }
  }
  set field($owner) [drain]
  for {set entry 0} {$entry < $::ENTRIES} {incr entry} {
    put "entry %d %x %x %x %x %x %x" $entry $field($entry,cap) $field($entry,ctrl) \
      $field($entry,addr) $field($entry,issue_lo) $field($entry,issue_hi) $field($entry,links)
    if {$field($entry,ctrl) & 1} {
      echo [format "ND entry %2d ctrl 0x%08x addr 0x%08x links 0x%08x" $entry $field($entry,ctrl) \
              $field($entry,addr) $field($entry,links)]
    }
  }

  # list heads, with an ENTRY past the table, whose entry reads as zero
  set accesses {}
  set entry $::ENTRIES
  foreach id $::ni_ids {
    lappend accesses [list 1 [ni $::NI_INDEX] [expr {$entry | ($id << 8)}]]
    lappend accesses [list 0 [ni $::NI_CAP_CHANGE] 0]
    lappend accesses [list 0 [ni $::NI_SUM_HEADS] 0]
    lappend accesses [list 0 [ni $::NI_ENT_CTRL] 0]
    incr entry
  }
  set values [batch $accesses]
  set entry $::ENTRIES
  foreach id $::ni_ids {
    lassign [lrange $values 1 3] cap heads ctrl
    set values [lrange $values 4 end]
    expect_eq "NI_ENT_CTRL with ENTRY $entry" $ctrl 0
    put "heads %d %x %x" $id $cap $heads
    incr entry
  }

  # summary and withheld requests, with ENTRY 63
  set names {NI_INDEX NI_CAP_CHANGE NI_ENT_ADDR NI_ENT_LINKS NI_SUM_OPEN NI_SUM_UNTR NI_AW_CTRL
    NI_AW_ADDR NI_AR_CTRL NI_AR_ADDR NI_W_CTRL NI_W_DATA_LO NI_W_DATA_HI}
  set accesses [list [list 1 [ni $::NI_INDEX] 63]]
  foreach name $names {
    lappend accesses [list 0 [ni [set ::$name]] 0]
  }
  lassign [lrange [batch $accesses] 1 end] index cap addr links open untracked aw_ctrl aw_addr \
    ar_ctrl ar_addr w_ctrl w_lo w_hi
  expect_eq "NI_INDEX read back" $index 63
  expect_eq "NI_ENT_ADDR with ENTRY 63" $addr 0
  expect_eq "NI_ENT_LINKS with ENTRY 63" $links 0
  put "sum %x %x %x" $cap $open $untracked
  put "aw %x %x" $aw_ctrl $aw_addr
  put "ar %x %x" $ar_ctrl $ar_addr
  put "w %x %x %x" $w_ctrl $w_lo $w_hi

  set after [rd [ni $::NI_CHANGE]]
  put "end %x" $after
  echo "ND info walk $number: NI_CHANGE $before before, $after after"
  return [expr {$before == $after}]
}

# The bench's setup file sets ni_port, ni_port_only, ni_gran, ni_ids (four IDs
# in use and a spare one) and ni_out. It compares the steady walk in ni_out
# with its own picture of the port.
set walk_out [open $ni_out w]
set other_port [expr {1 - $ni_port}]
if {$ni_port_only} {
  set stopped [expr {1 << $ni_port}]
} else {
  set stopped 0x3
}

init
check_idcode
select_window
wscan 0 0 0 0
runtest $RTI

wr $REG_DBG_CTRL 0x1
wr [ni $REG_PORT_RC] $ni_gran
if {$ni_port_only} {
  wr $REG_RC_PORT_EN $stopped
}

# refused while the port runs, and the write takes no capture
refused "NI_CHANGE read while the port runs" 0 [ni $NI_CHANGE] 0
refused "NI_INDEX write while the port runs" 1 [ni $NI_INDEX] 0x0105

runtest 1000
wr $REG_RC_CMD 0x1
expect_eq "RC_STOPPED after the stop" [rd $REG_RC_STOPPED] $stopped
expect_eq "PORT_STATUS.STOPPED of port $ni_port" [expr {[rd [ni $REG_PORT_STATUS]] & 1}] 1
if {$ni_port_only} {
  refused "NI_CHANGE read of running port $other_port" 0 [port_reg $other_port $NI_CHANGE] 0
}
expect_eq "NI_INDEX after the refused write" [rd [ni $NI_INDEX]] 0
expect_eq "NI_CAP_CHANGE before the first capture" [rd [ni $NI_CAP_CHANGE]] 0
expect_eq "NI_ENT_CTRL before the first capture" [rd [ni $NI_ENT_CTRL]] 0

# From this TAP reset on the bench releases held responses, so the first walk
# usually sees the port move.
adapter assert trst
adapter deassert trst
check_idcode
select_window

set walks 0
set steady 0
while {!$steady && $walks < $MAX_WALKS} {
  incr walks
  set steady [walk $walks]
}
close $walk_out
expect_true "change count steady over one of $walks walks" {$steady}

# continue, and the first access after it is refused
wr $REG_RC_CMD 0x2
refused "first NI_CHANGE read after continue" 0 [ni $NI_CHANGE] 0
expect_eq "PORT_STATUS.STOPPED after continue" [expr {[rd [ni $REG_PORT_STATUS]] & 1}] 0

finish ni_walk
