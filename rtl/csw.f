csw_pkg.sv
csw_rr_arb.sv
csw_fifo.sv
csw_ram_sp.sv
csw_store.sv
csw_queue.sv
csw_fc.sv
csw_ingress.sv
csw_egress.sv
csw_cfg.sv
csw_err.sv
csw_top.sv
