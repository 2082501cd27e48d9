# =============================================================================
# queue_order.sby : queue ordering at two ports and four cells
# =============================================================================

[options]
mode bmc
depth 9
timeout 600

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS --top csw_queue_formal csw_pkg.sv csw_ram_sp.sv csw_queue_enq.sv csw_queue_stamp.sv csw_queue_ram.sv csw_queue.sv csw_queue_formal.sv
prep -top csw_queue_formal

[files]
../rtl/csw_pkg.sv
../rtl/csw_ram_sp.sv
../rtl/csw_queue_enq.sv
../rtl/csw_queue_stamp.sv
../rtl/csw_queue_ram.sv
../rtl/csw_queue.sv
csw_queue_formal.sv
