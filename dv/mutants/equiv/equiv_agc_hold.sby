# ============================================================================
# equiv_agc_hold.sby : AGC hold counter counting up, against the original
# ============================================================================
# mutants.py runs this in a mutant copy and places the unmutated file under gold/ in that copy.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -I. gold.v
rename nvu_rfe_agc gold
read_verilog -sv -I. gate.v
rename nvu_rfe_agc gate
proc
miter -equiv -flatten -make_assert gold gate miter
read_verilog -formal equiv_fv.sv
hierarchy -top equiv_fv
proc
flatten
setundef -undriven -anyseq
# Merging the logic that both copies share starts their un-reset flops equal and halves the run.
opt -full -keepdc
prep -top equiv_fv

[files]
gold.v           ../../../gold/rtl/rfe/nvu_rfe_agc.v
gate.v           ../../../rtl/rfe/nvu_rfe_agc.v
equiv_fv.sv
nvu_params.vh    ../../../rtl/include/nvu_params.vh
nvu_regs.vh      ../../../rtl/include/nvu_regs.vh
nvu_rfe_defs.vh  ../../../rtl/include/nvu_rfe_defs.vh
