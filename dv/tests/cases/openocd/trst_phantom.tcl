# TAP reset alone after an odd number of window accesses creates no access.
# The last access before each reset reads SNK_BUF_DATA_HI, which advances
# SNK_BUF_ADDR, so a repeated access would show in SNK_BUF_ADDR.

source [file join [file dirname [info script]] nd_window.tcl]

init
check_idcode
select_window
wscan 0 0 0 0
runtest $RTI

proc buffer_reads {start} {
  wr $::REG_SNK_BUF_ADDR $start
  rd $::REG_SNK_BUF_DATA_LO
  rd $::REG_SNK_BUF_DATA_HI
}

proc trst_pulse {} {
  expect_true "odd number of accesses ($::accesses) before the TAP reset" {$::accesses % 2 == 1}
  adapter assert trst
  adapter deassert trst
}

# Issues a read of SNK_BUF_ADDR as the first DR scan on the window and
# checks the value.
proc check_buffer_address {what want} {
  lassign [wscan 1 0 $::REG_SNK_BUF_ADDR 0] busy
  expect_true "$what: first window scan not busy" {$busy == 0}
  incr ::accesses
  runtest $::RTI
  lassign [wscan 0 0 0 0] busy error rdata
  expect_true "$what: status scan not busy, no error" {$busy == 0 && $error == 0}
  runtest $::RTI
  expect_eq "$what: SNK_BUF_ADDR" $rdata $want
}

# window first, straight after the reset
buffer_reads 0x10
trst_pulse
select_window
check_buffer_address "after TAP reset, window scan first" 0x11

# IDCODE first. OpenOCD 0.12 aborts on a DR scan straight after TRST, so the
# scan loads IDCODE into the instruction register first.
buffer_reads 0x20
trst_pulse
check_idcode
select_window
check_buffer_address "after TAP reset, IDCODE scan first" 0x21

# nothing turns up later either
runtest 2000
expect_eq "SNK_BUF_ADDR after waiting" [rd $REG_SNK_BUF_ADDR] 0x21

# Reset in the middle of a window scan, which must not issue it
wr $REG_SNK_BUF_ADDR 0x30
wr $REG_RC_STEP_MASK 0x1
irscan $TAP $IR_ACCESS
drscan $TAP 1 0x1 1 0x1 16 [format 0x%04x $REG_RC_STEP_MASK] 32 0x2 -endstate DRPAUSE
adapter assert trst
adapter deassert trst
select_window
expect_eq "RC_STEP_MASK after a reset in Pause-DR" [rd $REG_RC_STEP_MASK] 0x1
expect_eq "SNK_BUF_ADDR after a reset in Pause-DR" [rd $REG_SNK_BUF_ADDR] 0x30

# Reset while an access is in flight: it completes once and is not repeated
wr $REG_SNK_BUF_ADDR 0x40
rd $REG_SNK_BUF_DATA_LO
lassign [wscan 1 0 $REG_SNK_BUF_DATA_HI 0] busy
expect_true "access before the reset in flight not busy" {$busy == 0}
incr accesses
echo "ND info reset with access $accesses in flight"
adapter assert trst
adapter deassert trst
select_window
check_buffer_address "after TAP reset with an access in flight" 0x41

finish trst_phantom
