# =============================================================================
# pins_csw_store.tcl : scheduler pins of csw_store on one edge
# =============================================================================

# Every grant depends on same-cycle requests and must fit between the input
# and output delays. Spread among the data pins, the port buffers and their
# wires took about 150 ps of the 667 ps, so the request, cell, grant and
# discard handshake pins share one short stretch in the middle of the
# bottom edge. The data buses are left to the pin placer.
set scheduler_pins {
  i_wr_req i_wr_cell i_wr_pop o_wr_gnt
  i_rd_req i_rd_op i_rd_cell o_rd_gnt
  i_head_free i_head_cell o_head_gnt
  i_disc_valid o_disc_ready
}

# The free lists count and return the granted cells in the grant cycle.
# Their registered outputs go next to the scheduler pins to draw the free
# list logic towards the scheduler.
set free_pins {
  o_pre_cell o_pre_valid o_pre_up_cell o_pre_up_valid o_free_count
}

# Stretches in um
set scheduler_length 20
set free_length      22

set die    [ord::get_die_area]
set middle [expr {([lindex $die 0] + [lindex $die 2]) / 2.0}]
set begin  [expr {round($middle - $scheduler_length / 2.0)}]
set split  [expr {$begin + $scheduler_length}]
set end    [expr {$split + $free_length}]

set_io_pin_constraint -pin_names [get_ports $scheduler_pins] -region bottom:$begin-$split
set_io_pin_constraint -pin_names [get_ports $free_pins]      -region bottom:$split-$end
