# Clock tree hook of the stock flow
# The SDC keeps the trace port's clock buffer through placement, where the
# flow would otherwise remove it as a plain buffer. The clock tree must drive
# its input, so the mark is taken off here.
foreach inst [[ord::get_db_block] getInsts] {
  if {[string match *u_clk_buf* [$inst getName]]} {
    $inst setDoNotTouch false
    puts "released [$inst getName] for clock tree synthesis"
  }
}
