# ============================================================================
# cir_banks.sby : CIR bank arbitration loses no sample, small size
# ============================================================================
[options]
mode bmc
depth 11

[engines]
smtbmc boolector

[script]
read -formal -I. nvu_ram_2p.v nvu_cir_route.v nvu_cir_bank.v cir_banks_fv.sv
prep -top cir_banks_fv
memory_map
opt -fast

[files]
rtl/lib/sim/nvu_ram_2p.v
rtl/cir/nvu_cir_route.v
rtl/cir/nvu_cir_bank.v
dv/formal/cir_banks/cir_banks_fv.sv
