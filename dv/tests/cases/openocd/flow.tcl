# IDCODE, register window, stop on a filter, trace read-back and continue

source [file join [file dirname [info script]] nd_window.tcl]

init
expect_eq "IDCODE found by the chain examination after Test-Logic-Reset" [jtag cget $TAP -idcode] $IDCODE_EXPECT
check_idcode

# BYPASS, for its own code and an unused one: one bit that captures 0
foreach code {0xF 0x3} {
  irscan $TAP $code
  expect_eq "BYPASS with IR [hex $code]" [num [drscan $TAP 8 0xA5]] 0x4A
}

# The first capture after the debug reset has no access behind it and shows ERROR
select_window
lassign [wscan 0 0 0 0] busy error
expect_true "first window capture not busy, with ERROR" {$busy == 0 && $error == 1}
runtest $RTI

expect_eq "ID" [rd $REG_ID] 0x4E440100

# write and read back
wr $REG_RC_STEP_MASK 0x2
expect_eq "RC_STEP_MASK after write 0x2" [rd $REG_RC_STEP_MASK] 0x2
wr $REG_RC_STEP_MASK 0x1
expect_eq "RC_STEP_MASK after write 0x1" [rd $REG_RC_STEP_MASK] 0x1
wr $REG_SNK_BUF_ADDR 0xFFFFF123
expect_eq "SNK_BUF_ADDR after write 0xFFFFF123" [rd $REG_SNK_BUF_ADDR] 0x123
wr $REG_SNK_SHARE 0xFFFFF7FF
expect_eq "SNK_SHARE after write 0xFFFFF7FF" [rd $REG_SNK_SHARE] 0x7FF
wr $REG_SNK_SHARE 256
wr $REG_SNK_RING_BASE 0xDEADBEEF
expect_eq "SNK_RING_BASE after write 0xDEADBEEF" [rd $REG_SNK_RING_BASE] 0xDEADB000
wr $REG_SNK_RING_BASE 0
wr $REG_SNK_RING_SIZE 5
expect_eq "SNK_RING_SIZE after write 5" [rd $REG_SNK_RING_SIZE] 12
wr $REG_SNK_RING_SIZE 30
expect_eq "SNK_RING_SIZE after write 30" [rd $REG_SNK_RING_SIZE] 24
wr $REG_SNK_RING_SIZE 12
wr [filter_reg 1 3 0x04] 0x13572468
expect_eq "FLT_ADDR_LO port 1 filter 3" [rd [filter_reg 1 3 0x04]] 0x13572468
wr [filter_reg 1 3 0x04] 0

# Straight from Update-DR to Select-DR-Scan the next capture is BUSY with zero
# RDATA, and that scan issues nothing although it carries GO.
wr $REG_RC_STEP_MASK 0
drscan $TAP 1 0x1 1 0x1 16 [format 0x%04x $REG_RC_STEP_MASK] 32 0x1 -endstate DRPAUSE
pathmove DRPAUSE DREXIT2 DRUPDATE DRSELECT DRCAPTURE DREXIT1 DRPAUSE
set fields [drscan $TAP 1 0x1 1 0x1 16 [format 0x%04x $REG_RC_STEP_MASK] 32 0x2]
incr scans 2
incr accesses
runtest $RTI
expect_true "capture straight after Update-DR is BUSY with zero RDATA" \
  {[num [lindex $fields 0]] == 1 && [num [lindex $fields 3]] == 0}
lassign [wscan 0 0 0 0] busy error
expect_true "status of the access before the busy scan" {$busy == 0 && $error == 0}
runtest $RTI
expect_eq "RC_STEP_MASK keeps the write before the busy scan" [rd $REG_RC_STEP_MASK] 0x1
wr $REG_RC_STEP_MASK 0

# fewest Run-Test/Idle cycles without busy, printed only
set needed -1
for {set n 0} {$n <= $RTI} {incr n} {
  lassign [wscan 1 0 $REG_ID 0] busy
  expect_true "sweep access with [expr {$n + 1}] Run-Test/Idle cycles issued" {$busy == 0}
  runtest $n
  lassign [wscan 0 0 0 0] busy error rdata
  echo "ND info [expr {$n + 1}] Run-Test/Idle cycles: busy $busy"
  if {!$busy} {
    expect_eq "ID with [expr {$n + 1}] Run-Test/Idle cycles" $rdata 0x4E440100
    if {$needed < 0} {
      set needed [expr {$n + 1}]
    }
  }
  runtest $RTI
}
echo "ND info fewest Run-Test/Idle cycles without busy: $needed"
expect_true "no busy with [expr {$RTI + 1}] Run-Test/Idle cycles" {$needed >= 0}

# sink in buffer mode, wrap
wr $REG_SNK_CTRL 0x8
wr $REG_SNK_CTRL 0x1
expect_eq "SNK_CTRL" [rd $REG_SNK_CTRL] 0x1

# port 0 filter 0: traced, stops at the eighth transaction in 0x1000_0000..0x1FFF_FFFF
set threshold 8
wr [filter_reg 0 0 0x04] 0x10000000
wr [filter_reg 0 0 0x08] 0x1FFFFFFF
wr [filter_reg 0 0 0x1C] $threshold
wr [filter_reg 0 0 0x20] 0x1
wr [filter_reg 0 0 0x00] 0x3
wr [port_reg 0 0x08] 0x1
wr $REG_COMMIT 0x1
set pending 1
for {set i 0} {$i < 20 && $pending} {incr i} {
  set pending [rd $REG_COMMIT_PENDING]
  if {$pending} {
    runtest 200
  }
}
expect_eq "COMMIT_PENDING after commit" $pending 0
expect_eq "PORT_TRACE port 0" [rd [port_reg 0 0x08]] 0x1
expect_eq "FLT_CTRL port 0 filter 0" [rd [filter_reg 0 0 0x00]] 0x3

# A TAP write never sets SEC_EN
wr $REG_DBG_CTRL 0x3
expect_eq "DBG_CTRL after TAP write 0x3" [rd $REG_DBG_CTRL] 0x1
expect_eq "DBG_STATUS with debug enabled" [rd $REG_DBG_STATUS] 0x7

# let the traffic reach the threshold
runtest 3000

expect_eq "RC_STATUS stopped, all stopped, all settled" [rd $REG_RC_STATUS] 0x7
expect_eq "RC_STOPPED" [rd $REG_RC_STOPPED] 0x3
expect_eq "RC_SETTLED" [rd $REG_RC_SETTLED] 0x3
expect_eq "RC_STOP_SRC" [rd $REG_RC_STOP_SRC] 0x1
expect_eq "EV_TRIG_STATUS port 0" [rd [port_reg 0 0x150]] 0x1
set stop_lo [rd $REG_RC_STOP_TIME_LO]
set stop_hi [rd $REG_RC_STOP_TIME_HI]
set stop_time [expr {($stop_hi << 32) | $stop_lo}]
echo "ND info stop time $stop_time"
expect_true "stop time after reset" {$stop_time > 0}
set matches [rd [port_reg 0 0x104]]
expect_true "EV_MATCH0 $matches at or just above the threshold" {$matches >= $threshold && $matches <= $threshold + 4}

# nothing moves while stopped
runtest 500
expect_eq "EV_MATCH0 while stopped" [rd [port_reg 0 0x104]] $matches
set records [rd [expr {$REG_FN_RECORDS + 0}]]
expect_eq "FN_LOSS0" [rd $REG_FN_LOSS] 0
expect_eq "FN_RECORDS1" [rd [expr {$REG_FN_RECORDS + 4}]] 0
expect_true "records $records for $matches matches" {$records >= $matches - 1 && $records <= $matches}
set wrptr [rd $REG_SNK_WRPTR]
expect_eq "SNK_WORDS" [rd $REG_SNK_WORDS] $wrptr
expect_true "SNK_WRPTR $wrptr holds the records" {$wrptr >= 3 && $wrptr <= 4 * $records + 64}
set time_lo [rd $REG_TIME_LO]
set time_hi [rd $REG_TIME_HI]
set now [expr {($time_hi << 32) | $time_lo}]
expect_true "time $now after the stop" {$now > $stop_time}

# read the buffer
wr $REG_SNK_BUF_ADDR 0
set words {}
for {set i 0} {$i < $wrptr} {incr i} {
  set lo [rd $REG_SNK_BUF_DATA_LO]
  set hi [rd $REG_SNK_BUF_DATA_HI]
  echo [format "ND trace word %3d 0x%08x%08x" $i $hi $lo]
  lappend words [list $lo $hi]
}
expect_eq "SNK_BUF_ADDR after the read" [rd $REG_SNK_BUF_ADDR] $wrptr

# Decode. The master puts ID, write, length and a sequence number per
# direction into the address, so every field can be checked against it.
set i 0
set count 0
set time_base -1
set addr_base 0
set last_time 0
set last_seq(0) -1
set last_seq(1) -1
while {$i < $wrptr} {
  lassign [lindex $words $i] lo hi
  if {$lo == 0 && $hi == 0} {
    incr i
    continue
  }
  set type [expr {$lo & 0xF}]
  set port [expr {($lo >> 4) & 0xF}]
  set nwords [expr {(($lo >> 8) & 0x3) + 1}]
  set secure [expr {($lo >> 10) & 1}]
  set write [expr {($lo >> 11) & 1}]
  set data [expr {($lo >> 12) & 1}]
  set redacted [expr {($lo >> 13) & 1}]
  set resp [expr {($lo >> 14) & 3}]
  set len [expr {($lo >> 16) & 0xFF}]
  set size [expr {($lo >> 24) & 7}]
  set burst [expr {($lo >> 27) & 3}]
  set id [expr {(($lo >> 29) & 7) | (($hi & 7) << 3)}]
  set tail [expr {$hi >> 3}]
  set what "record $count at word $i"
  if {$type != 1 && $type != 2} {
    fail "$what: type $type, expected a compact or full record"
  }
  if {$count == 0 && $type != 2} {
    fail "$what: the first record after debug enable is not full"
  }
  if {$i / 64 != ($i + $nwords - 1) / 64} {
    fail "$what: crosses a block boundary"
  }
  if {$i + $nwords > $wrptr} {
    fail "$what: runs past SNK_WRPTR"
  }
  set w1 [lindex $words [expr {$i + 1}]]
  if {$type == 2} {
    expect_true "$what: full record of 3 words" {$nwords == 3}
    expect_true "$what: no loss count" {$tail == 0}
    set time [expr {[lindex $w1 0] | (([lindex $w1 1] & 0xFFFF) << 32)}]
    set w2 [lindex $words [expr {$i + 2}]]
    set addr [lindex $w2 0]
    set latency [lindex $w2 1]
  } else {
    expect_true "$what: compact record of 2 words" {$nwords == 2}
    expect_true "$what: compact record after a full one" {$time_base >= 0}
    set time [expr {$time_base + $tail}]
    set addr [expr {($addr_base + [lindex $w1 0]) & 0xFFFFFFFF}]
    set latency [lindex $w1 1]
  }
  echo [format "ND record %d type %d port %d write %d id %d len %d addr 0x%08x time %d latency %d" \
          $count $type $port $write $id $len $addr $time $latency]
  expect_true "$what: port 0, not secure, no data, not redacted" \
    {$port == 0 && $secure == 0 && $data == 0 && $redacted == 0}
  expect_true "$what: OKAY, 8-byte INCR" {$resp == 0 && $size == 3 && $burst == 1}
  expect_true "$what: address in the filter range" {$addr >= 0x10000000 && $addr <= 0x1FFFFFFF}
  expect_true "$what: ID, direction and length match the address" \
    {$id == (($addr >> 3) & 7) && $write == (($addr >> 7) & 1) && $len == (($addr >> 8) & 0xF) && ($addr & 0x47) == 0}
  set seq [expr {($addr >> 12) & 0xFFF}]
  if {$last_seq($write) >= 0} {
    expect_true "$what: sequence $seq follows $last_seq($write)" {$seq == (($last_seq($write) + 1) & 0xFFF)}
  }
  set last_seq($write) $seq
  expect_true "$what: completion in order and before now" {$time >= $last_time && $time < $now}
  expect_true "$what: latency $latency plausible" {$latency >= 1 && $latency < 1000}
  set last_time $time
  set time_base $time
  set addr_base $addr
  incr count
  incr i $nwords
}
expect_eq "records decoded" $count $records

# continue, and the traffic moves again
wr $REG_RC_CMD 0x2
expect_eq "RC_STATUS after continue" [expr {[rd $REG_RC_STATUS] & 0x3}] 0
expect_eq "RC_STOPPED after continue" [rd $REG_RC_STOPPED] 0
runtest 1000
set matches_after [rd [port_reg 0 0x104]]
expect_true "EV_MATCH0 grows after continue ($matches to $matches_after)" {$matches_after > $matches}
set records_after [rd $REG_FN_RECORDS]
expect_true "FN_RECORDS0 grows after continue ($records to $records_after)" {$records_after > $records}
expect_eq "RC_STATUS still running" [expr {[rd $REG_RC_STATUS] & 0x3}] 0

# unmapped addresses report an error, and the error does not stick
foreach addr {0x0800 0x0600 0x1400 0xFFFC} {
  lassign [access 0 $addr 0] error rdata
  expect_eq "error status of a read of unmapped [hex $addr]" $error 1
}
lassign [access 1 0x0800 0x12345678] error
expect_eq "error status of a write to unmapped 0x0800" $error 1
expect_eq "ID after the errors" [rd $REG_ID] 0x4E440100

finish flow
