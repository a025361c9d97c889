# ============================================================================
# seq_pto.sby : no hunting past the preamble timeout
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read -formal -DSEQ_PTO_TASK -I. nvu_seq_ts.v nvu_seq.v seq_abort_fv.sv
prep -top seq_abort_fv

[files]
rtl/include/nvu_params.vh
rtl/include/nvu_regs.vh
rtl/include/nvu_seq_defs.vh
rtl/seq/nvu_seq_ts.v
rtl/seq/nvu_seq.v
dv/formal/seq_abort/seq_abort_fv.sv
