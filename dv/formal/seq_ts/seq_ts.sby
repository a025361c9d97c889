# ============================================================================
# seq_ts.sby : timestamp rounding and agreement against the formula
# ============================================================================
[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read -formal -I. nvu_seq_ts.v seq_ts_fv.sv
prep -top seq_ts_fv

[files]
rtl/include/nvu_params.vh
rtl/include/nvu_regs.vh
rtl/include/nvu_seq_defs.vh
rtl/seq/nvu_seq_ts.v
dv/formal/seq_ts/seq_ts_fv.sv
