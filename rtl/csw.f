// =============================================================================
// csw.f : source list, paths relative to this file
// =============================================================================

csw_pkg.sv
csw_ram_sp.sv
csw_store_arb.sv
csw_store_bank.sv
csw_store_free.sv
csw_store_discard.sv
csw_store.sv
csw_queue_enq.sv
csw_queue_stamp.sv
csw_queue_ram.sv
csw_queue.sv
csw_fc_pool.sv
csw_fc_update.sv
csw_fc_partner.sv
csw_fc.sv
csw_ingress_pkg.sv
csw_ingress_decode.sv
csw_ingress_wbuf.sv
csw_ingress_bcast.sv
csw_ingress_decide.sv
csw_ingress_port.sv
csw_ingress.sv
csw_egress_launch.sv
csw_egress_reader.sv
csw_egress_slots.sv
csw_egress.sv
csw_cfg_pkg.sv
csw_cfg_bridge.sv
csw_cfg.sv
csw_err_report.sv
csw_err_writer.sv
csw_err_flush.sv
csw_err.sv
csw_rst.sv
csw_sync.sv
csw_svc.sv
csw_top.sv
