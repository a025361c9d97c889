# ============================================================================
# seq_abort.sby : sequencer abort reaches idle within the bound
# ============================================================================
[tasks]
prove default
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. nvu_seq_ts.v nvu_seq.v seq_abort_fv.sv
prep -top seq_abort_fv

[files]
rtl/include/nvu_params.vh
rtl/include/nvu_regs.vh
rtl/include/nvu_seq_defs.vh
rtl/seq/nvu_seq_ts.v
rtl/seq/nvu_seq.v
dv/formal/seq_abort/seq_abort_fv.sv
