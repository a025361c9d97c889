# ============================================================================
# equiv_cfo_integrator.sby : loop integrator start value, against the original
# ============================================================================
# mutants.py runs this in a mutant copy and places the unmutated file under gold/ in that copy.
# The two copies of nvu_cfo are compared at the ports of u_loop, which is the only block that
# differs, so every other block sees equal inputs. The CORDIC outputs become one free input of
# both copies, and its inputs are compared instead, because its pipeline holds most of the state.
# The fit outputs that return to u_loop are cut the same way, and the fit updates are compared.

[options]
mode prove

[engines]
abc scorr; fraig; pdr

[script]
read_verilog -sv -I. nvu_ram_2p.v nvu_cfo_cordic.v gold_loop.v nvu_cfo_drift.v nvu_cfo_mean.v nvu_cfo_width.v nvu_cfo_res.v nvu_cfo_fit.v nvu_cfo_time.v nvu_cfo_term.v nvu_cfo.v
hierarchy -top nvu_cfo
proc
flatten
delete -port nvu_cfo/o:*
expose -cut w:u_loop.u_cordic.out_valid w:u_loop.u_cordic.out_tag w:u_loop.u_cordic.out_angle w:u_loop.u_cordic.out_mag
expose w:u_loop.u_cordic.flush w:u_loop.u_cordic.in_valid w:u_loop.u_cordic.in_tag w:u_loop.u_cordic.in_x w:u_loop.u_cordic.in_y
expose w:u_loop.loop_word_f w:u_loop.loop_coarse_load w:u_loop.cfo_nco_word w:u_loop.cfo_nco_load
expose -cut w:fit_load w:fit_word
expose w:u_loop.fit_take w:u_loop.fit_source w:u_loop.fit_angle w:u_loop.fit_weight_h w:u_loop.fit_weight_g
rename nvu_cfo gold
design -stash gold

read_verilog -sv -I. nvu_ram_2p.v nvu_cfo_cordic.v gate_loop.v nvu_cfo_drift.v nvu_cfo_mean.v nvu_cfo_width.v nvu_cfo_res.v nvu_cfo_fit.v nvu_cfo_time.v nvu_cfo_term.v nvu_cfo.v
hierarchy -top nvu_cfo
proc
flatten
delete -port nvu_cfo/o:*
expose -cut w:u_loop.u_cordic.out_valid w:u_loop.u_cordic.out_tag w:u_loop.u_cordic.out_angle w:u_loop.u_cordic.out_mag
expose w:u_loop.u_cordic.flush w:u_loop.u_cordic.in_valid w:u_loop.u_cordic.in_tag w:u_loop.u_cordic.in_x w:u_loop.u_cordic.in_y
expose w:u_loop.loop_word_f w:u_loop.loop_coarse_load w:u_loop.cfo_nco_word w:u_loop.cfo_nco_load
expose -cut w:fit_load w:fit_word
expose w:u_loop.fit_take w:u_loop.fit_source w:u_loop.fit_angle w:u_loop.fit_weight_h w:u_loop.fit_weight_g
rename nvu_cfo gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
read_verilog -formal equiv_fv.sv
hierarchy -top equiv_fv
proc
flatten
setundef -undriven -anyseq
# Un-reset flops and the residual RAM start at zero in both copies.
memory_map
setundef -zero -init
opt -full -keepdc
prep -top equiv_fv

[files]
gold_loop.v       ../../../gold/rtl/cfo/nvu_cfo_loop.v
gate_loop.v       ../../../rtl/cfo/nvu_cfo_loop.v
nvu_cfo_cordic.v  ../../../rtl/cfo/nvu_cfo_cordic.v
nvu_cfo_drift.v   ../../../rtl/cfo/nvu_cfo_drift.v
nvu_cfo_mean.v    ../../../rtl/cfo/nvu_cfo_mean.v
nvu_cfo_width.v   ../../../rtl/cfo/nvu_cfo_width.v
nvu_cfo_res.v     ../../../rtl/cfo/nvu_cfo_res.v
nvu_cfo_fit.v     ../../../rtl/cfo/nvu_cfo_fit.v
nvu_cfo_time.v    ../../../rtl/cfo/nvu_cfo_time.v
nvu_cfo_term.v    ../../../rtl/cfo/nvu_cfo_term.v
nvu_cfo.v         ../../../rtl/cfo/nvu_cfo.v
nvu_ram_2p.v      ../../../rtl/lib/sim/nvu_ram_2p.v
equiv_fv.sv
nvu_params.vh     ../../../rtl/include/nvu_params.vh
nvu_cfo_defs.vh   ../../../rtl/include/nvu_cfo_defs.vh
nvu_cfo_weights.vh ../../../rtl/include/nvu_cfo_weights.vh
nvu_rfe_defs.vh   ../../../rtl/include/nvu_rfe_defs.vh
nvu_sfd_defs.vh   ../../../rtl/include/nvu_sfd_defs.vh
