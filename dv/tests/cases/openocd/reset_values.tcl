# Register values after the debug reset, read through the TAP window

source [file join [file dirname [info script]] nd_window.tcl]

init
check_idcode
select_window
lassign [wscan 0 0 0 0] busy error
expect_true "first window capture not busy, with ERROR" {$busy == 0 && $error == 1}
runtest $RTI

# global control, with 2 ports and 4 clusters
expect_eq "ID" [rd $REG_ID] 0x4E440100
expect_eq "PARAMS" [rd $REG_PARAMS] 0x00304402
expect_eq "DBG_CTRL" [rd $REG_DBG_CTRL] 0
expect_eq "DBG_STATUS" [rd $REG_DBG_STATUS] 0x3
expect_eq "COMMIT_PENDING" [rd $REG_COMMIT_PENDING] 0

# run control and time
expect_eq "RC_PORT_EN" [rd $REG_RC_PORT_EN] 0x3
expect_eq "RC_STEP_MASK" [rd $REG_RC_STEP_MASK] 0x3
expect_eq "RC_SRC_EN" [rd $REG_RC_SRC_EN] 0x3F
expect_eq "RC_HALT_CTRL" [rd 0x0110] 0xF00
expect_eq "RC_STATUS" [rd $REG_RC_STATUS] 0
expect_eq "RC_STOP_SRC" [rd $REG_RC_STOP_SRC] 0
expect_eq "RC_STOPPED" [rd $REG_RC_STOPPED] 0
expect_eq "RC_SETTLED" [rd $REG_RC_SETTLED] 0
expect_eq "RC_STEP_PENDING" [rd 0x012C] 0
expect_eq "RC_IRQ_STATUS" [rd 0x0130] 0
expect_eq "RC_IRQ_EN" [rd 0x0134] 0
set t0 [rd $REG_TIME_LO]
runtest 100
set t1 [rd $REG_TIME_LO]
expect_true "TIME_LO advances ($t0 to $t1)" {$t1 > $t0}
expect_eq "TIME_HI" [rd $REG_TIME_HI] 0

# funnel, weights of absent ports read 0
expect_eq "FN_WEIGHT0" [rd $REG_FN_WEIGHT] 0x00000101
expect_eq "FN_LOSS0" [rd $REG_FN_LOSS] 0
expect_eq "FN_RECORDS0" [rd $REG_FN_RECORDS] 0

# sink
expect_eq "SNK_CTRL" [rd $REG_SNK_CTRL] 0
expect_eq "SNK_STATUS" [rd $REG_SNK_STATUS] 0x80
expect_eq "SNK_POST_TRIG" [rd $REG_SNK_POST_TRIG] 2048
expect_eq "SNK_WRPTR" [rd $REG_SNK_WRPTR] 0
expect_eq "SNK_RING_BASE" [rd $REG_SNK_RING_BASE] 0
expect_eq "SNK_RING_SIZE" [rd $REG_SNK_RING_SIZE] 12
expect_eq "SNK_SHARE" [rd $REG_SNK_SHARE] 256
expect_eq "SNK_BUF_ADDR" [rd $REG_SNK_BUF_ADDR] 0
expect_eq "SNK_WORDS" [rd $REG_SNK_WORDS] 0

# ports
foreach port {0 1} {
  expect_eq "PORT_RC port $port" [rd [port_reg $port 0x000]] 0
  expect_eq "PORT_TRACE port $port" [rd [port_reg $port 0x008]] 0
  expect_eq "PORT_UNTRACKED port $port" [rd [port_reg $port 0x010]] 0
  expect_eq "FLT_CTRL port $port filter 3" [rd [filter_reg $port 3 0x00]] 0
  expect_eq "FLT_THRESH port $port filter 3" [rd [filter_reg $port 3 0x1C]] 0
  expect_eq "EV_MATCH0 port $port" [rd [port_reg $port 0x104]] 0
  expect_eq "EV_RLAT_MIN port $port" [rd [port_reg $port 0x124]] 0xFFFFFFFF
  expect_eq "EV_RLAT_MAX port $port" [rd [port_reg $port 0x128]] 0
  expect_eq "EV_CRC port $port" [rd [port_reg $port 0x14C]] 0
  expect_eq "EV_TRIG_STATUS port $port" [rd [port_reg $port 0x150]] 0
}

finish reset_values
