# =============================================================================
# posted_progress_up.sby : posted launch turns at port 0 (256-bit stream)
# =============================================================================

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top csw_egress_formal -G PORT_ID=0 -G BEAT_DW=8 csw_pkg.sv csw_egress_launch.sv csw_egress_reader.sv csw_egress_slots.sv csw_egress.sv csw_egress_formal.sv
prep -top csw_egress_formal

[files]
../rtl/csw_pkg.sv
../rtl/csw_egress_launch.sv
../rtl/csw_egress_reader.sv
../rtl/csw_egress_slots.sv
../rtl/csw_egress.sv
csw_egress_formal.sv
