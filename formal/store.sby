# =============================================================================
# store.sby : store cell conservation at two ports and four cells
# =============================================================================

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS -D FORMAL --top csw_store_formal csw_pkg.sv csw_store_arb.sv csw_store_bank.sv csw_store_free.sv csw_store_discard.sv csw_store.sv csw_store_formal.sv
prep -top csw_store_formal

[files]
../rtl/csw_pkg.sv
../rtl/csw_ram_sp.sv
../rtl/csw_store_arb.sv
../rtl/csw_store_bank.sv
../rtl/csw_store_free.sv
../rtl/csw_store_discard.sv
../rtl/csw_store.sv
csw_store_formal.sv
