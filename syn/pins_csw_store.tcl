# =============================================================================
# pins_csw_store.tcl : scheduler pins of csw_store on one edge
# =============================================================================

# Every grant depends on same-cycle requests and must fit between the input
# and output delays. Spread among the data pins, the wire from pin to
# scheduler and back took about a third of that budget, so the request,
# cell, grant and discard handshake pins share one short stretch in the
# middle of the bottom edge. The data buses are left to the pin placer.
set scheduler_pins {
  i_wr_req i_wr_cell i_wr_pop o_wr_gnt
  i_rd_req i_rd_op i_rd_cell o_rd_gnt
  i_head_free i_head_cell o_head_gnt
  i_disc_valid o_disc_ready
}
set stretch 20

set die    [ord::get_die_area]
set middle [expr {([lindex $die 0] + [lindex $die 2]) / 2.0}]
set begin  [expr {round($middle - $stretch / 2.0)}]
set end    [expr {$begin + $stretch}]

set_io_pin_constraint -pin_names [get_ports $scheduler_pins] -region bottom:$begin-$end
